// Pipelined test of gs_mul under random stalls against the reference arithmetic.
module tb_gs_mul;
  import gs_pkg::*;
  import tb_execute_pkg::*;

  localparam int unsigned RANDOM_VECTORS = 20000;
  localparam int unsigned NUM_OPS = 4;
  localparam int unsigned TIMEOUT_CYCLES = 200000;

  typedef struct {
    bit      valid;
    mul_op_e op;
    word_t   a;
    word_t   b;
  } stage_t;

  logic    clk;
  logic    rst_n;
  logic    x_take;
  mul_op_e x_op;
  word_t   x_a;
  word_t   x_b;
  logic    m_take;
  mul_op_e w_op;
  word_t   w_result;
  logic    m_err;
  logic    w_err;

  gs_mul u_mul (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .x_take_i  (x_take),
      .x_op_i    (x_op),
      .x_a_i     (x_a),
      .x_b_i     (x_b),
      .m_take_i  (m_take),
      .w_op_i    (w_op),
      .w_result_o(w_result),
      .m_err_o   (m_err),
      .w_err_o   (w_err)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Operand list: every corner pair for every op, then random operands
  stage_t vectors [$];
  stage_t m_stage;
  stage_t w_stage;
  int     errors;
  int     checks;

  initial begin
    tb_random rng;
    tb_random stall_rng;
    int       next_vector;
    bit       advance;
    word_t    expected;

    rng       = new("mul-operands");
    stall_rng = new("mul-writeback-stalls");
    errors    = 0;
    checks    = 0;

    for (int op_index = 0; op_index < NUM_OPS; op_index++) begin
      for (int i = 0; i < NUM_CORNERS; i++) begin
        for (int j = 0; j < NUM_CORNERS; j++) begin
          vectors.push_back('{1'b1, mul_op_e'(op_index), CORNERS[i], CORNERS[j]});
        end
      end
    end
    for (int n = 0; n < RANDOM_VECTORS; n++) begin
      vectors.push_back('{1'b1, mul_op_e'(rng.below(NUM_OPS)), rng.operand(), rng.operand()});
    end

    rst_n   = 1'b0;
    x_take  = 1'b0;
    m_take  = 1'b0;
    x_op    = MUL_MUL;
    x_a     = '0;
    x_b     = '0;
    w_op    = MUL_MUL;
    m_stage = '{1'b0, MUL_MUL, '0, '0};
    w_stage = '{1'b0, MUL_MUL, '0, '0};
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    next_vector = 0;
    for (int cycle = 0; cycle < TIMEOUT_CYCLES; cycle++) begin
      @(negedge clk);

      // W holds the oldest product until the stage advances
      w_op = w_stage.op;
      #1;
      if (w_stage.valid) begin
        expected = mul_ref(w_stage.op, w_stage.a, w_stage.b);
        checks++;
        if (w_result !== expected) begin
          errors++;
          if (errors < 10)
            $display(
                "MUL MISMATCH op=%s a=%h b=%h got=%h expected=%h",
                w_stage.op.name(),
                w_stage.a,
                w_stage.b,
                w_result,
                expected
            );
        end
      end
      if (m_err || w_err) begin
        errors++;
        $display("MUL replica disagreement without an upset");
      end

      // Stall about one cycle in five, issue a bubble about one in eight
      advance = !stall_rng.chance(20);
      x_take  = 1'b0;
      m_take  = 1'b0;
      if (advance) begin
        m_take = m_stage.valid;
        if (next_vector < vectors.size() && !stall_rng.chance(12)) begin
          x_take = 1'b1;
          x_op   = vectors[next_vector].op;
          x_a    = vectors[next_vector].a;
          x_b    = vectors[next_vector].b;
        end
      end

      @(posedge clk);
      if (advance) begin
        w_stage = m_stage;
        m_stage = '{1'b0, MUL_MUL, '0, '0};
        if (x_take) begin
          m_stage = vectors[next_vector];
          next_vector++;
        end
      end
      if (next_vector == vectors.size() && !m_stage.valid && !w_stage.valid) break;
    end

    if (next_vector != vectors.size()) $fatal(1, "FAIL tb_gs_mul: ran out of cycles");
    if (errors == 0 && checks >= vectors.size())
      $display("PASS tb_gs_mul: %0d products, %0d checks", vectors.size(), checks);
    else $fatal(1, "FAIL tb_gs_mul: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
