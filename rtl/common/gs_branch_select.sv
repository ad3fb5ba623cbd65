// Branch condition that selects between results formed for either outcome.
(* keep_hierarchy *)
module gs_branch_select #(
    parameter int unsigned WIDTH = 2
) (
    input  gs_pkg::branch_e             branch_i,
    input  logic                        jump_i,          // taken whatever the operands
    input  gs_pkg::word_t               a_i,
    input  gs_pkg::word_t               b_i,
    input  logic            [WIDTH-1:0] if_taken_i,
    input  logic            [WIDTH-1:0] if_not_taken_i,
    output logic            [WIDTH-1:0] select_o
);
  import gs_pkg::*;

  // The operands arrive late and the condition settles last, so the results
  // for both outcomes come in formed and the condition only selects. The
  // module keeps its own hierarchy so that the mapper keeps the select at the
  // end of the path and the compares as trees.

  // CARRY OF A - B
  word_t generate_bits;
  word_t propagate_bits;
  logic  no_borrow;  // a >= b as unsigned numbers

  always_comb begin
    generate_bits    = a_i & ~b_i;
    propagate_bits   = a_i ^ ~b_i;
    generate_bits[0] = generate_bits[0] | propagate_bits[0];

    for (int span = 1; span < XLEN; span = span * 2) begin
      generate_bits  = generate_bits | (propagate_bits & (generate_bits << span));
      propagate_bits = propagate_bits & (propagate_bits << span);
    end
  end

  assign no_borrow = generate_bits[XLEN-1];

  // CONDITION
  logic equal;
  logic less_unsigned;
  logic less_signed;
  logic taken;

  assign equal         = a_i == b_i;
  assign less_unsigned = !no_borrow;

  // Operands of equal sign order as unsigned numbers
  assign less_signed   = (a_i[XLEN-1] != b_i[XLEN-1]) ? a_i[XLEN-1] : less_unsigned;

  always_comb begin
    case (branch_i)
      BR_EQ:   taken = equal;
      BR_NE:   taken = !equal;
      BR_LT:   taken = less_signed;
      BR_GE:   taken = !less_signed;
      BR_LTU:  taken = less_unsigned;
      BR_GEU:  taken = !less_unsigned;
      default: taken = 1'b0;
    endcase
  end

  assign select_o = (jump_i || taken) ? if_taken_i : if_not_taken_i;

endmodule
