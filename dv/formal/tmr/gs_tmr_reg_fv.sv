// Formal harness: holds the replicas of an everted gs_tmr_reg and flips them.
module gs_tmr_reg_fv #(
    parameter int unsigned WIDTH = 3,
    parameter logic [WIDTH-1:0] RESET_VALUE = 3'b101
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             en_i,
    input logic [WIDTH-1:0] d_i,
    input logic [WIDTH-1:0] upset_a,
    input logic [WIDTH-1:0] upset_b,
    input logic [WIDTH-1:0] upset_c
);

  logic [WIDTH-1:0] rep_a_q;
  logic [WIDTH-1:0] rep_b_q;
  logic [WIDTH-1:0] rep_c_q;
  logic [WIDTH-1:0] rep_a_d;
  logic [WIDTH-1:0] rep_b_d;
  logic [WIDTH-1:0] rep_c_d;
  logic [WIDTH-1:0] voted;
  logic [WIDTH-1:0] golden_q;
  logic             started_q = 1'b0;

  // Register under proof, its three flop banks turned into ports
  // Parameters are fixed when the register is read: WIDTH 3, RESET_VALUE 5
  gs_tmr_reg dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .en_i        (en_i),
      .d_i         (d_i),
      .q_o         (voted),
      .err_o       (),
      .\rep_a_q.q  (rep_a_q),
      .\rep_a_q.d  (rep_a_d),
      .\rep_a_q.c  (),
      .\rep_b_q.q  (rep_b_q),
      .\rep_b_q.d  (rep_b_d),
      .\rep_b_q.c  (),
      .\rep_c_q.q  (rep_c_q),
      .\rep_c_q.d  (rep_c_d),
      .\rep_c_q.c  ()
  );

  // FAULT MODEL
  // At most one replica of each bit is flipped in any cycle. Different bits,
  // and the same bit in successive cycles, may be hit freely.
`ifndef ALLOW_DOUBLE_UPSET
  always @(*) assume (((upset_a & upset_b) | (upset_b & upset_c) | (upset_a & upset_c)) == '0);
`endif

  // The first edge is a reset edge
  always @(*) if (!started_q) assume (!rst_ni);

  always @(posedge clk_i) begin
    rep_a_q   <= rep_a_d ^ upset_a;
    rep_b_q   <= rep_b_d ^ upset_b;
    rep_c_q   <= rep_c_d ^ upset_c;
    golden_q  <= !rst_ni ? RESET_VALUE : (en_i ? d_i : golden_q);
    started_q <= 1'b1;
  end

  // PROPERTY
  always @(*) if (started_q) assert (voted == golden_q);

endmodule
