// Kogge-Stone adder for the late paths of the D and X stages.
(* keep_hierarchy *)
module gs_prefix_adder (
    input  gs_pkg::word_t a_i,
    input  gs_pkg::word_t b_i,
    input  logic          carry_i,
    output gs_pkg::word_t sum_o,
    output logic          carry_o
);
  import gs_pkg::*;

  // The module keeps its own hierarchy because the mapper otherwise trades
  // the prefix tree back for a ripple carry (about 1.1 ns over 32 bits at the
  // slow corner) wherever the unit has a longer path from a flop, and it
  // cannot see the late arrival of the operands at the unit ports.
  word_t generate_bits;  // carry out of every bit
  word_t propagate_bits;

  always_comb begin
    generate_bits    = a_i & b_i;
    propagate_bits   = a_i ^ b_i;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_i);

    for (int span = 1; span < XLEN; span = span * 2) begin
      generate_bits  = generate_bits | (propagate_bits & (generate_bits << span));
      propagate_bits = propagate_bits & (propagate_bits << span);
    end
  end

  assign sum_o   = a_i ^ b_i ^ {generate_bits[XLEN-2:0], carry_i};
  assign carry_o = generate_bits[XLEN-1];

endmodule
