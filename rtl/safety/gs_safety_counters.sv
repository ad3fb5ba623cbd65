// Saturating event counters, one per unit and error class.
module gs_safety_counters
  import gs_pkg::*;
#(
    parameter int unsigned COUNT_W = 6
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic [NUM_UNITS-1:0][3:0][     COUNT_W-1:0] incr_i,
    output logic [NUM_UNITS-1:0][3:0][SM_COUNTER_W-1:0] count_o,
    output logic                                        tmr_err_o
);

  localparam int unsigned NUM_CLASSES = 4;

  logic [NUM_UNITS-1:0][NUM_CLASSES-1:0] err;

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    for (genvar k = 0; k < NUM_CLASSES; k++) begin : g_class
      logic [  SM_COUNTER_W:0] sum;
      logic [SM_COUNTER_W-1:0] next;

      assign sum  = {1'b0, count_o[u][k]} + (SM_COUNTER_W + 1)'(incr_i[u][k]);
      assign next = sum[SM_COUNTER_W] ? '1 : sum[SM_COUNTER_W-1:0];

      gs_tmr_reg #(
          .WIDTH(SM_COUNTER_W)
      ) u_count_q (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .en_i  (|incr_i[u][k]),
          .d_i   (next),
          .q_o   (count_o[u][k]),
          .err_o (err[u][k])
      );
    end
  end

  assign tmr_err_o = |err;

endmodule
