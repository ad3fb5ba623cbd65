// 64 KiB single-port SEC-DED memory over eight 2048x39 macros.
module gs_tcm (
    input logic clk_i,
    input logic rst_ni,
    output logic tmr_err_o,
    gs_tcm_if.memory port
);
  import gs_pkg::*;

  localparam int unsigned BANK_SEL_W = TCM_ADDR_W - TCM_BANK_ADDR_W;

  // The read select is kept one-hot and once per slice of the data bits, so
  // each voted select bit drives only its own slice of the AND-OR mux and
  // nothing is decoded between the flops and port.rdata.
  localparam int unsigned READ_SLICES = 3;
  localparam int unsigned SLICE_W = (CODE_W + READ_SLICES - 1) / READ_SLICES;
  localparam int unsigned READ_SEL_W = READ_SLICES * TCM_BANKS;
  localparam logic [TCM_BANKS-1:0] BANK_ZERO = TCM_BANKS'(1);

  logic  [BANK_SEL_W-1:0] bank_sel;
  logic  [ TCM_BANKS-1:0] bank_onehot;
  logic  [READ_SEL_W-1:0] read_sel_q;
  code_t                  bank_rdata  [TCM_BANKS];

  assign bank_sel = port.addr[TCM_ADDR_W-1:TCM_BANK_ADDR_W];

  // BANK DECODE
  always_comb begin
    bank_onehot = '0;
    bank_onehot[bank_sel] = 1'b1;
  end

  // BANKS
  for (genvar bank = 0; bank < TCM_BANKS; bank++) begin : g_bank
    fakeram7_2048x39 u_ram (
        .clk    (clk_i),
        .ce_in  (port.req && bank_onehot[bank]),
        .we_in  (port.we),
        .addr_in(port.addr[TCM_BANK_ADDR_W-1:0]),
        .wd_in  (port.wdata),
        .rd_out (bank_rdata[bank])
    );
  end

  // READ SELECT
  gs_tmr_reg #(
      .WIDTH      (READ_SEL_W),
      .RESET_VALUE({READ_SLICES{BANK_ZERO}})
  ) u_read_bank_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (port.req),
      .d_i   ({READ_SLICES{bank_onehot}}),
      .q_o   (read_sel_q),
      .err_o (tmr_err_o)
  );

  // READ MUX
  for (genvar bit_index = 0; bit_index < CODE_W; bit_index++) begin : g_read_bit
    localparam int unsigned SLICE = bit_index / SLICE_W;

    logic [TCM_BANKS-1:0] column;

    for (genvar bank = 0; bank < TCM_BANKS; bank++) begin : g_column
      assign column[bank] = bank_rdata[bank][bit_index];
    end

    assign port.rdata[bit_index] = |(column & read_sel_q[SLICE*TCM_BANKS+:TCM_BANKS]);
  end

endmodule
