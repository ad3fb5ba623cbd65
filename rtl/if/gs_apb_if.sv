// APB4 bus.
interface gs_apb_if;
  import gs_pkg::*;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [2:0]            pprot;
  logic [3:0]            pstrb;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

  modport master(output psel, penable, pwrite, paddr, pprot, pstrb, pwdata, input prdata, pready, pslverr);
  modport slave(input psel, penable, pwrite, paddr, pprot, pstrb, pwdata, output prdata, pready, pslverr);
endinterface
