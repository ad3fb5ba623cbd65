// Integer ALU of the execute stage.
module gs_alu (
    input  gs_pkg::alu_op_e op_i,
    input  gs_pkg::word_t   a_i,
    input  gs_pkg::word_t   b_i,
    output gs_pkg::word_t   result_o
);
  import gs_pkg::*;

  localparam int unsigned SHAMT_W = 5;

  logic  [SHAMT_W-1:0] shamt;
  logic                subtract;
  word_t               sum;
  logic                carry;
  logic                less_signed;
  logic                less_unsigned;

  assign shamt    = b_i[SHAMT_W-1:0];
  assign subtract = (op_i == ALU_SUB) || (op_i == ALU_SLT) || (op_i == ALU_SLTU);

  gs_prefix_adder u_adder (
      .a_i    (a_i),
      .b_i    (subtract ? ~b_i : b_i),
      .carry_i(subtract),
      .sum_o  (sum),
      .carry_o(carry)
  );

  // Operands of equal sign order as unsigned numbers
  assign less_unsigned = !carry;
  assign less_signed   = (a_i[XLEN-1] != b_i[XLEN-1]) ? a_i[XLEN-1] : less_unsigned;

  always_comb begin
    case (op_i)
      ALU_ADD, ALU_SUB: result_o = sum;
      ALU_SLL:          result_o = a_i << shamt;
      ALU_SLT:          result_o = {{(XLEN - 1) {1'b0}}, less_signed};
      ALU_SLTU:         result_o = {{(XLEN - 1) {1'b0}}, less_unsigned};
      ALU_XOR:          result_o = a_i ^ b_i;
      ALU_SRL:          result_o = a_i >> shamt;
      ALU_SRA:          result_o = $unsigned($signed(a_i) >>> shamt);
      ALU_OR:           result_o = a_i | b_i;
      ALU_AND:          result_o = a_i & b_i;
      ALU_PASS_B:       result_o = b_i;
      default:          result_o = '0;
    endcase
  end

endmodule
