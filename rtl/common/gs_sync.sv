// Triplicated two-flop synchronizer for an asynchronous input.
module gs_sync #(
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o,
    output logic err_o
);

  // Three independent chains, voted at the output. A shift chain has no hold
  // state to feed back, so an upset leaves within two cycles. Chains may
  // resolve an edge one cycle apart, which the vote absorbs.
  (* keep, async_reg = "true" *) logic [2:0] meta_q;
  (* keep, async_reg = "true" *) logic [2:0] sync_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      meta_q <= {3{RESET_VALUE}};
      sync_q <= {3{RESET_VALUE}};
    end else begin
      meta_q <= {3{d_i}};
      sync_q <= meta_q;
    end
  end

  assign q_o   = (sync_q[0] & sync_q[1]) | (sync_q[1] & sync_q[2]) | (sync_q[0] & sync_q[2]);
  assign err_o = (sync_q[0] ^ sync_q[1]) | (sync_q[1] ^ sync_q[2]);

endmodule
