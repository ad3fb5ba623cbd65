// Registered OR of replica disagreement flags, one bit per group.
module gs_tmr_flags #(
    parameter int unsigned GROUPS = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [GROUPS-1:0] err_i,
    output logic [GROUPS-1:0] flag_o,
    output logic              err_o    // own replica disagreement, not registered
);

  // The own disagreement is left to the parent, which returns it as the
  // input of exactly one group, so one upset here is one event.
  gs_tmr_reg #(
      .WIDTH(GROUPS)
  ) u_flag_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (err_i),
      .q_o   (flag_o),
      .err_o (err_o)
  );

endmodule
