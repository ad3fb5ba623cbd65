// Registered OR of replica disagreement flags, one bit per group.
module gs_tmr_flags #(
    parameter int unsigned GROUPS = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [GROUPS-1:0] err_i,
    output logic [GROUPS-1:0] flag_o
);

  logic own_err;

  // The flag register's own disagreement is reported with every group, so
  // an upset here shows up as an event instead of vanishing.
  gs_tmr_reg #(
      .WIDTH(GROUPS)
  ) u_flag_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (err_i | {GROUPS{own_err}}),
      .q_o   (flag_o),
      .err_o (own_err)
  );

endmodule
