// One TCM port: request in a cycle, read data in the next.
interface gs_tcm_if;
  import gs_pkg::*;

  logic      req;
  logic      we;
  tcm_addr_t addr;
  code_t     wdata;
  code_t     rdata;

  modport requester(output req, we, addr, wdata, input rdata);
  modport memory(input req, we, addr, wdata, output rdata);
endinterface
