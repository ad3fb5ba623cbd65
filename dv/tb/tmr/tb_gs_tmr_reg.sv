// Unit test top for gs_tmr_reg, driven from C++.
module tb_gs_tmr_reg (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       en_i,
    input  logic [7:0] d_i,
    output logic [7:0] q_o,
    output logic       err_o
);

  gs_tmr_reg #(
      .WIDTH(8),
      .RESET_VALUE(8'hA5)
  ) dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en_i),
      .d_i   (d_i),
      .q_o   (q_o),
      .err_o (err_o)
  );

endmodule
