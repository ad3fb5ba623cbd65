// Random and corner-operand test of gs_alu against the reference arithmetic.
module tb_gs_alu;
  import gs_pkg::*;
  import tb_execute_pkg::*;

  localparam int unsigned RANDOM_VECTORS = 20000;
  localparam int unsigned NUM_OPS = 11;

  alu_op_e op;
  word_t   a;
  word_t   b;
  word_t   result;
  int      errors;
  int      checks;

  gs_alu u_alu (
      .op_i    (op),
      .a_i     (a),
      .b_i     (b),
      .result_o(result)
  );

  task automatic check_one(alu_op_e check_op, word_t check_a, word_t check_b);
    word_t expected;
    op = check_op;
    a  = check_a;
    b  = check_b;
    #1;
    expected = alu_ref(check_op, check_a, check_b);
    checks++;
    if (result !== expected) begin
      errors++;
      if (errors < 10)
        $display(
            "ALU MISMATCH op=%s a=%h b=%h got=%h expected=%h",
            check_op.name(),
            check_a,
            check_b,
            result,
            expected
        );
    end
  endtask

  initial begin
    tb_random rng;
    errors = 0;
    checks = 0;
    rng = new("alu-operands");

    // Corners
    for (int op_index = 0; op_index < NUM_OPS; op_index++) begin
      for (int i = 0; i < NUM_CORNERS; i++) begin
        for (int j = 0; j < NUM_CORNERS; j++) begin
          check_one(alu_op_e'(op_index), CORNERS[i], CORNERS[j]);
        end
      end
    end

    // Every shift amount
    for (int op_index = 0; op_index < NUM_OPS; op_index++) begin
      for (int shift = 0; shift < 64; shift++) begin
        check_one(alu_op_e'(op_index), 32'hB1E5_0F0F, word_t'(shift));
      end
    end

    // Random
    for (int n = 0; n < RANDOM_VECTORS; n++) begin
      check_one(alu_op_e'(rng.below(NUM_OPS)), rng.operand(), rng.operand());
    end

    if (errors == 0 && checks > 0) $display("PASS tb_gs_alu: %0d checks", checks);
    else $fatal(1, "FAIL tb_gs_alu: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
