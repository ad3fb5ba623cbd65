// Triplicated two-flop synchronizer for an asynchronous input.
module gs_sync #(
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    input  logic q_prev_i,  // q_o one cycle earlier, from a voted register
    output logic q_o,
    output logic err_o
);

  // Three independent chains, voted at the output. A shift chain has no hold
  // state to feed back, so an upset leaves within two cycles. Chains may
  // resolve an edge one cycle apart, which the vote absorbs.
  (* keep, async_reg = "true" *) logic [2:0] meta_q;
  (* keep, async_reg = "true" *) logic [2:0] sync_q;

  logic meta_agree;
  logic sync_split;
  logic changing;

  // CHAINS
  // Each chain is a kept process of its own, because synthesis otherwise
  // merges the three identical chains into one.
  for (genvar chain = 0; chain < 3; chain++) begin : g_chain
    (* keep *)
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        meta_q[chain] <= RESET_VALUE;
        sync_q[chain] <= RESET_VALUE;
      end else begin
        meta_q[chain] <= d_i;
        sync_q[chain] <= meta_q[chain];
      end
    end
  end

  // VOTE AND ERROR FLAG
  // A change of d_i inside the aperture of the first flops splits them for
  // one cycle. The split then sits in the second stage while the first stage
  // already agrees on the new level, so that state is not flagged as an upset.
  assign meta_agree = (meta_q == 3'b000) || (meta_q == 3'b111);
  assign sync_split = (sync_q != 3'b000) && (sync_q != 3'b111);
  assign changing   = meta_agree && (meta_q[0] != q_prev_i);

  assign q_o        = (sync_q[0] & sync_q[1]) | (sync_q[1] & sync_q[2]) | (sync_q[0] & sync_q[2]);
  assign err_o      = sync_split && !changing;

endmodule
