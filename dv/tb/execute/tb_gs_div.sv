// Fixed-latency, result and abort test of gs_div against the reference arithmetic.
module tb_gs_div;
  import gs_pkg::*;
  import tb_execute_pkg::*;

  localparam int unsigned RANDOM_VECTORS = 3000;
  localparam int unsigned ABORT_VECTORS = 300;
  localparam int unsigned NUM_OPS = 4;
  localparam int unsigned DIV_CYCLES = 34;  // cycles a divide occupies X
  localparam int unsigned LIMIT_CYCLES = 100;

  logic    clk;
  logic    rst_n;
  logic    valid;
  logic    flush;
  logic    leave;
  div_op_e op;
  word_t   dividend;
  word_t   divisor;
  logic    stall;
  logic    done;
  word_t   result;
  logic    err;

  gs_div u_div (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .valid_i   (valid),
      .flush_i   (flush),
      .leave_i   (leave),
      .op_i      (op),
      .dividend_i(dividend),
      .divisor_i (divisor),
      .stall_o   (stall),
      .done_o    (done),
      .result_o  (result),
      .err_o     (err)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int errors;
  int divides;

  task automatic fail(string message);
    errors++;
    if (errors < 10) $display("DIV %s", message);
  endtask

  // Presents one divide from the negedge before its first X cycle and keeps
  // it there through any extra hold cycles once done. Leaves valid high, so
  // the next call runs back to back.
  task automatic run_divide(div_op_e run_op, word_t a, word_t b, int unsigned extra_hold);
    int unsigned cycles;
    word_t       expected;
    word_t       held;
    expected = div_ref(run_op, a, b);
    valid    = 1'b1;
    flush    = 1'b0;
    leave    = 1'b0;
    op       = run_op;
    dividend = a;
    divisor  = b;
    cycles   = 0;
    forever begin
      #1;
      cycles++;
      if (done) break;
      if (!stall) fail($sformatf("stall low before done, cycle %0d", cycles));
      if (cycles > LIMIT_CYCLES) begin
        fail("never finished");
        return;
      end
      @(negedge clk);
    end
    divides++;
    if (cycles != DIV_CYCLES)
      fail($sformatf(
           "%s %h %h took %0d cycles, expected %0d", run_op.name(), a, b, cycles, DIV_CYCLES));
    if (result !== expected)
      fail($sformatf("%s %h %h got %h expected %h", run_op.name(), a, b, result, expected));
    if (stall) fail("stall high while done");

    // Held in X by a later stage, the result must not move
    held = result;
    for (int i = 0; i < extra_hold; i++) begin
      @(negedge clk);
      #1;
      if (!done || stall || result !== held) fail("result moved while held at done");
    end
    leave = 1'b1;
    @(negedge clk);
    leave = 1'b0;
  endtask

  initial begin
    tb_random rng;
    int unsigned abort_cycle;

    rng      = new("div-operands");
    errors   = 0;
    divides  = 0;
    rst_n    = 1'b0;
    valid    = 1'b0;
    flush    = 1'b0;
    leave    = 1'b0;
    op       = DIV_DIV;
    dividend = '0;
    divisor  = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Corners, including divide by zero and INT_MIN / -1, back to back
    for (int op_index = 0; op_index < NUM_OPS; op_index++) begin
      for (int i = 0; i < NUM_CORNERS; i++) begin
        for (int j = 0; j < NUM_CORNERS; j++) begin
          run_divide(div_op_e'(op_index), CORNERS[i], CORNERS[j], 0);
        end
      end
    end

    // Random operands, random gaps and holds at done
    for (int n = 0; n < RANDOM_VECTORS; n++) begin
      if (rng.chance(30)) begin
        valid = 1'b0;
        repeat (1 + rng.below(3)) @(negedge clk);
      end
      run_divide(div_op_e'(rng.below(NUM_OPS)), rng.operand(), rng.operand(), rng.chance(20
                 ) ? rng.below(4) : 0);
    end

    // Abort by flush at every point of a divide, then a full divide after it
    for (int n = 0; n < ABORT_VECTORS; n++) begin
      abort_cycle = rng.below(DIV_CYCLES);
      valid       = 1'b1;
      op          = div_op_e'(rng.below(NUM_OPS));
      dividend    = rng.operand();
      divisor     = rng.operand();
      repeat (abort_cycle) @(negedge clk);
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      if (rng.chance(50)) begin
        valid = 1'b0;
        @(negedge clk);
      end
      run_divide(div_op_e'(rng.below(NUM_OPS)), rng.operand(), rng.operand(), 0);
    end
    valid = 1'b0;

    @(negedge clk);
    if (stall || done) fail("busy with X empty");
    if (err) fail("replica disagreement without an upset");

    if (errors == 0 && divides == NUM_OPS * NUM_CORNERS * NUM_CORNERS + RANDOM_VECTORS + ABORT_VECTORS)
      $display("PASS tb_gs_div: %0d divides, each %0d cycles in X", divides, DIV_CYCLES);
    else $fatal(1, "FAIL tb_gs_div: %0d errors, %0d divides", errors, divides);
    $finish;
  end

endmodule
