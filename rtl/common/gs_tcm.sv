// 64 KiB single-port SEC-DED memory over eight 2048x39 macros.
module gs_tcm (
    input  logic clk_i,
    input  logic rst_ni,
    output logic tmr_err_o,
    gs_tcm_if.memory port
);
  import gs_pkg::*;

  localparam int unsigned BANK_SEL_W = TCM_ADDR_W - TCM_BANK_ADDR_W;

  logic [BANK_SEL_W-1:0] bank_sel;
  logic [BANK_SEL_W-1:0] read_bank_q;
  code_t                 bank_rdata[TCM_BANKS];

  assign bank_sel = port.addr[TCM_ADDR_W-1:TCM_BANK_ADDR_W];

  // BANKS
  for (genvar bank = 0; bank < TCM_BANKS; bank++) begin : g_bank
    fakeram7_2048x39 u_ram (
        .clk    (clk_i),
        .ce_in  (port.req && (bank_sel == BANK_SEL_W'(bank))),
        .we_in  (port.we),
        .addr_in(port.addr[TCM_BANK_ADDR_W-1:0]),
        .wd_in  (port.wdata),
        .rd_out (bank_rdata[bank])
    );
  end

  // READ MUX
  gs_tmr_reg #(
      .WIDTH(BANK_SEL_W)
  ) u_read_bank_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (port.req),
      .d_i   (bank_sel),
      .q_o   (read_bank_q),
      .err_o (tmr_err_o)
  );

  assign port.rdata = bank_rdata[read_bank_q];

endmodule
