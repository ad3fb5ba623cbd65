// Test of a jump target, a + b with bit 0 cleared, against c without a carry chain.
(* keep_hierarchy *)
module gs_target_equal (
    input  gs_pkg::word_t a_i,
    input  gs_pkg::word_t b_i,
    input  gs_pkg::word_t c_i,
    output logic          equal_o
);
  import gs_pkg::*;

  // Each bit of c fixes the carry that must enter it and the carry it then
  // sends on, and the sum matches when every bit receives the carry that its
  // neighbour below sends. Bit 0 of the sum is dropped, so bit 1 receives
  // the plain carry of bit 0 and c must have bit 0 clear. The module keeps
  // its own hierarchy so that the mapper builds the reduction as a tree.
  logic [XLEN-1:1] carry_needed;
  logic [XLEN-1:1] carry_received;

  assign carry_needed = a_i[XLEN-1:1] ^ b_i[XLEN-1:1] ^ c_i[XLEN-1:1];
  assign carry_received = {
    (a_i[XLEN-2:1] & b_i[XLEN-2:1]) | ((a_i[XLEN-2:1] | b_i[XLEN-2:1]) & ~c_i[XLEN-2:1]),
    a_i[0] & b_i[0]
  };
  assign equal_o = !c_i[0] && (carry_needed == carry_received);

endmodule
