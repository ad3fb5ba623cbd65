// Register file testbench: writes, write-behind bypass, correction, write-back and error detection.
module tb_regfile;
  import gs_pkg::*;

  localparam int unsigned BITS = CODE_W;
  localparam time PERIOD = 10ns;

  logic clk;
  logic rst_n;
  unit_events_t event_out;
  logic tmr_err;

  gs_rf_if rf ();

  gs_regfile dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .rf       (rf),
      .event_o  (event_out),
      .tmr_err_o(tmr_err)
  );

  function automatic logic event_any();
    return event_out[0].valid || event_out[1].valid || event_out[2].valid;
  endfunction

  function automatic logic event_is(input int unsigned slot, input reg_addr_t addr);
    return event_out[slot].valid && event_out[slot].err_class == ERR_CORRECTED
        && event_out[slot].unit == UNIT_DECODE && event_out[slot].addr == word_t'(addr);
  endfunction

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  // ---------------------------------------------------------------------------
  // REFERENCE CODE
  // ---------------------------------------------------------------------------
  localparam int WEIGHTS[3] = '{3, 5, 7};

  // Hsiao columns: weight-3 check patterns in increasing value, then weight 5,
  // then weight 7, one per data bit; check bit j has the unit column.
  function automatic logic [6:0] ref_column(input int unsigned data_bit);
    int unsigned seen;
    seen = 0;
    foreach (WEIGHTS[w]) begin
      for (int pattern = 0; pattern < 128; pattern++) begin
        if ($countones(7'(pattern)) == WEIGHTS[w]) begin
          if (seen == data_bit) return 7'(pattern);
          seen++;
        end
      end
    end
    return 7'h0;
  endfunction

  function automatic code_t ref_encode(input word_t data);
    logic [6:0] check;
    check = '0;
    for (int unsigned index = 0; index < XLEN; index++) begin
      if (data[index]) check ^= ref_column(index);
    end
    return {check, data};
  endfunction

  // ---------------------------------------------------------------------------
  // CHECKING
  // ---------------------------------------------------------------------------
  int unsigned checks;
  int unsigned failures;

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // Readable seed names hashed with FNV-1a
  function automatic int unsigned seed_of(input string name);
    int unsigned hash;
    hash = 32'h811C_9DC5;
    for (int index = 0; index < name.len(); index++) begin
      hash = (hash ^ int'(name[index])) * 32'h0100_0193;
    end
    return hash;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS HELPERS
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    rf.raddr_a      = '0;
    rf.raddr_b      = '0;
    rf.wen          = 1'b0;
    rf.waddr        = '0;
    rf.wdata        = '0;
    rf.restore_en   = 1'b0;
    rf.restore_addr = '0;
    rf.restore_data = '0;
  endtask

  // Inputs change just after the rising edge; checks run before the next one
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // One cycle on the architectural port
  task automatic drive_write(input reg_addr_t addr, input word_t data);
    rf.wen   = 1'b1;
    rf.waddr = addr;
    rf.wdata = data;
    tick();
    rf.wen = 1'b0;
  endtask

  // The array takes the word one edge after the port
  task automatic write_reg(input reg_addr_t addr, input word_t data);
    drive_write(addr, data);
    tick();
  endtask

  task automatic drive_restore(input reg_addr_t addr, input word_t data);
    rf.restore_en   = 1'b1;
    rf.restore_addr = addr;
    rf.restore_data = data;
  endtask

  task automatic flip(input reg_addr_t addr, input int unsigned bit_index);
    dut.word_q[addr][bit_index] = !dut.word_q[addr][bit_index];
  endtask

  task automatic read_port(input logic port_b, input reg_addr_t addr);
    if (port_b) rf.raddr_b = addr;
    else rf.raddr_a = addr;
    #1;
  endtask

  function automatic word_t port_data(input logic port_b);
    return port_b ? rf.rdata_b : rf.rdata_a;
  endfunction

  function automatic logic port_corr(input logic port_b);
    return port_b ? rf.corr_b : rf.corr_a;
  endfunction

  function automatic logic port_uncorr(input logic port_b);
    return port_b ? rf.uncorr_b : rf.uncorr_a;
  endfunction

  function automatic logic reads_clean(input logic port_b, input word_t value);
    return port_data(port_b) == value && !port_corr(port_b) && !port_uncorr(port_b);
  endfunction

  function automatic reg_addr_t random_reg();
    return reg_addr_t'($urandom_range(NUM_REGS - 1, 1));
  endfunction

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_reset();
    // Random contents before reset stand in for the power-up state
    for (int index = 0; index < NUM_REGS; index++) begin
      dut.word_q[index] = code_t'({$urandom(), $urandom()});
    end
    rst_n = 1'b0;
    for (int cycle = 0; cycle < 2; cycle++) begin
      rf.raddr_a = random_reg();
      rf.raddr_b = random_reg();
      #1;
      check(!event_any(), "no error report during reset");
      tick();
    end
    rst_n = 1'b1;
    for (int index = 0; index < NUM_REGS; index++) begin
      check(dut.word_q[index] == '0, $sformatf("x%0d holds the zero codeword after reset", index));
    end
    for (int index = 0; index < NUM_REGS; index++) begin
      rf.raddr_a = reg_addr_t'(index);
      rf.raddr_b = reg_addr_t'(NUM_REGS - 1 - index);
      #1;
      check(rf.rdata_a == '0 && rf.rdata_b == '0, "reads zero after reset");
      check(!rf.corr_a && !rf.corr_b && !rf.uncorr_a && !rf.uncorr_b, "no flags after reset");
      check(!event_any(), "no report after reset");
    end
    idle_inputs();
  endtask

  task automatic test_writes();
    word_t expected[NUM_REGS];
    expected[0] = '0;
    for (int index = 1; index < NUM_REGS; index++) begin
      expected[index] = $urandom();
      write_reg(reg_addr_t'(index), expected[index]);
      check(dut.word_q[index] == ref_encode(expected[index]), $sformatf(
            "x%0d stores the Hsiao codeword", index));
    end
    write_reg('0, 32'hDEAD_BEEF);
    for (int index = 0; index < NUM_REGS; index++) begin
      rf.raddr_a = reg_addr_t'(index);
      rf.raddr_b = reg_addr_t'(index ^ 5);
      #1;
      check(rf.rdata_a == expected[index], $sformatf("port A reads x%0d", index));
      check(rf.rdata_b == expected[index^5], $sformatf("port B reads x%0d", index ^ 5));
      check(!rf.corr_a && !rf.uncorr_a && !rf.corr_b && !rf.uncorr_b, "clean words raise no flag");
    end

    // An upset in the unused x0 word must stay invisible
    flip('0, 0);
    flip('0, 17);
    rf.raddr_a = '0;
    rf.raddr_b = '0;
    #1;
    check(rf.rdata_a == '0 && rf.rdata_b == '0, "x0 reads zero over an upset word");
    check(!rf.corr_a && !rf.uncorr_a && !rf.corr_b && !rf.uncorr_b && !event_any(),
          "x0 never flags an error");

    // A write to x0 is not even visible while pending
    drive_write('0, 32'hDEAD_BEEF);
    rf.raddr_a = '0;
    rf.raddr_b = '0;
    #1;
    check(rf.rdata_a == '0 && rf.rdata_b == '0 && !rf.corr_a && !rf.uncorr_a,
          "x0 reads zero while a write to it would be pending");
    idle_inputs();

    // Restore port, and a commit in the same cycle landing an edge later
    for (int index = 1; index < NUM_REGS; index++) begin
      word_t restored;
      restored        = $urandom();
      rf.restore_en   = 1'b1;
      rf.restore_addr = reg_addr_t'(index);
      rf.restore_data = restored;
      tick();
      check(dut.word_q[index] == ref_encode(restored), $sformatf("restore writes x%0d", index));
    end
    begin
      word_t arch_value;
      word_t restore_value;
      reg_addr_t addr;
      arch_value      = $urandom();
      restore_value   = $urandom();
      addr            = random_reg();
      rf.wen          = 1'b1;
      rf.waddr        = addr;
      rf.wdata        = arch_value;
      rf.restore_en   = 1'b1;
      rf.restore_addr = addr;
      rf.restore_data = restore_value;
      tick();
      idle_inputs();
      check(dut.word_q[addr] == ref_encode(restore_value), "restore lands first");
      rf.raddr_a = addr;
      #1;
      check(reads_clean(1'b0, arch_value), "pending commit read back");
      tick();
      check(dut.word_q[addr] == ref_encode(arch_value), "commit lands over the restore");
    end
    rf.restore_en   = 1'b0;
    rf.restore_addr = '0;
    rf.restore_data = 32'hFFFF_FFFF;
    rf.restore_en   = 1'b1;
    tick();
    rf.raddr_a = '0;
    #1;
    check(rf.rdata_a == '0, "restore of x0 is ignored");
    idle_inputs();
  endtask

  task automatic test_single_bit();
    for (int addr = 1; addr < NUM_REGS; addr++) begin
      for (int bit_index = 0; bit_index < BITS; bit_index++) begin
        word_t value;
        code_t clean;
        logic  port_b;
        value  = $urandom();
        port_b = 1'((addr + bit_index) % 2);
        write_reg(reg_addr_t'(addr), value);
        clean = ref_encode(value);
        flip(reg_addr_t'(addr), bit_index);
        read_port(port_b, reg_addr_t'(addr));
        check(port_data(port_b) == value, $sformatf(
              "x%0d bit %0d corrected on read", addr, bit_index));
        check(port_corr(port_b) && !port_uncorr(port_b), "single error flagged as corrected");
        check(!event_any(), "no report in the cycle of the read");
        tick();
        check(event_is(32'(port_b), reg_addr_t'(addr)), "single error reported in the next cycle");
        check(!event_out[!port_b].valid && !event_out[2].valid, "report in its own port slot only");
        check(dut.word_q[addr] == clean, $sformatf("x%0d bit %0d written back", addr, bit_index));
        check(!port_corr(port_b), "word clean after write-back");
        tick();
        check(!event_any(), "one report for one error");
        idle_inputs();
      end
    end
  endtask

  task automatic test_cancel();
    for (int round = 0; round < 64; round++) begin
      reg_addr_t addr;
      reg_addr_t other;
      word_t     value;
      word_t     arch_value;
      word_t     restore_value;
      int        bit_index;
      int        mode;
      addr          = random_reg();
      other         = reg_addr_t'((int'(addr) % (NUM_REGS - 1)) + 1);
      value         = $urandom();
      arch_value    = $urandom();
      restore_value = $urandom();
      bit_index     = $urandom_range(BITS - 1, 0);
      mode          = round % 4;
      write_reg(addr, value);
      flip(addr, bit_index);
      rf.raddr_a = addr;
      unique case (mode)
        0: begin
          rf.wen   = 1'b1;
          rf.waddr = addr;
          rf.wdata = arch_value;
        end
        1: begin
          rf.restore_en   = 1'b1;
          rf.restore_addr = addr;
          rf.restore_data = restore_value;
        end
        2: begin
          rf.wen          = 1'b1;
          rf.waddr        = addr;
          rf.wdata        = arch_value;
          rf.restore_en   = 1'b1;
          rf.restore_addr = addr;
          rf.restore_data = restore_value;
        end
        default: begin
          rf.wen          = 1'b1;
          rf.waddr        = other;
          rf.wdata        = arch_value;
          rf.restore_en   = 1'b1;
          rf.restore_addr = other;
          rf.restore_data = restore_value;
        end
      endcase
      #1;
      check(rf.rdata_a == value && rf.corr_a, "corrected read beside a write");
      tick();
      rf.wen        = 1'b0;
      rf.restore_en = 1'b0;
      check(event_is(0, addr) && !event_out[1].valid, "correction reported beside a write");
      unique case (mode)
        0: check(dut.word_q[addr] == ref_encode(value), "write-back lands before the commit");
        1:
        check(dut.word_q[addr] == ref_encode(restore_value), "write-back cancelled by a restore");
        2: check(dut.word_q[addr] == ref_encode(restore_value), "restore wins over write-back");
        default: begin
          check(dut.word_q[addr] == ref_encode(value), "write-back beside a write elsewhere");
          check(dut.word_q[other] == ref_encode(restore_value), "other register restored first");
        end
      endcase
      #1;
      if (mode == 1) begin
        check(reads_clean(1'b0, restore_value), "restored word read back");
      end else if (mode == 3) begin
        check(reads_clean(1'b0, value), "written-back word read back");
      end else begin
        check(reads_clean(1'b0, arch_value), "pending commit read back");
      end
      tick();
      check(!event_any(), "one report for one correction");
      unique case (mode)
        0, 2: check(dut.word_q[addr] == ref_encode(arch_value), "commit lands an edge later");
        1: check(dut.word_q[addr] == ref_encode(restore_value), "restored word kept");
        default: begin
          check(dut.word_q[addr] == ref_encode(value), "written-back word kept");
          check(dut.word_q[other] == ref_encode(arch_value), "other register takes the commit");
        end
      endcase
      idle_inputs();
    end
  endtask

  task automatic test_both_ports();
    for (int round = 0; round < 32; round++) begin
      reg_addr_t addr_a;
      reg_addr_t addr_b;
      word_t     value_a;
      word_t     value_b;
      code_t     broken_b;
      addr_a  = random_reg();
      addr_b  = reg_addr_t'((int'(addr_a) % (NUM_REGS - 1)) + 1);
      value_a = $urandom();
      value_b = $urandom();
      write_reg(addr_a, value_a);
      write_reg(addr_b, value_b);
      flip(addr_a, $urandom_range(BITS - 1, 0));
      flip(addr_b, $urandom_range(BITS - 1, 0));
      broken_b   = dut.word_q[addr_b];
      rf.raddr_a = addr_a;
      rf.raddr_b = addr_b;
      #1;
      check(rf.rdata_a == value_a && rf.rdata_b == value_b, "both ports corrected in line");
      check(rf.corr_a && rf.corr_b, "both ports flag a correction");
      tick();
      check(event_is(0, addr_a) && event_is(1, addr_b) && !event_out[2].valid,
            "both corrections reported in the next cycle");
      check(dut.word_q[addr_a] == ref_encode(value_a), "port A word written back");
      check(dut.word_q[addr_b] == broken_b, "port B word waits for its next read");
      // The marked word is read again on port B or on port A
      if (round % 2 == 0) begin
        rf.raddr_a = '0;
      end else begin
        rf.raddr_a = addr_b;
        rf.raddr_b = '0;
      end
      #1;
      check(rf.corr_a || rf.corr_b, "port B word still corrected on read");
      tick();
      check(!event_any(), "port B word not reported a second time");
      check(dut.word_q[addr_b] == ref_encode(value_b), "port B word written back");
      #1;
      check(!rf.corr_a && !rf.corr_b, "port B word clean");
      tick();
      check(!event_any(), "no report after the late write-back");
      idle_inputs();

      // Both ports on one word give one report
      write_reg(addr_a, value_a);
      flip(addr_a, $urandom_range(BITS - 1, 0));
      rf.raddr_a = addr_a;
      rf.raddr_b = addr_a;
      #1;
      check(rf.corr_a && rf.corr_b, "both ports flag the shared word");
      tick();
      check(event_is(0, addr_a) && !event_out[1].valid, "one report for one word on both ports");
      check(dut.word_q[addr_a] == ref_encode(value_a), "shared word written back");
      idle_inputs();

      // A lost write-back that is overwritten leaves no stale mark behind
      write_reg(addr_a, value_a);
      write_reg(addr_b, value_b);
      flip(addr_a, $urandom_range(BITS - 1, 0));
      flip(addr_b, $urandom_range(BITS - 1, 0));
      rf.raddr_a = addr_a;
      rf.raddr_b = addr_b;
      tick();
      idle_inputs();
      check(event_is(0, addr_a) && event_is(1, addr_b), "both reported before the overwrite");
      write_reg(addr_b, value_b);
      flip(addr_b, $urandom_range(BITS - 1, 0));
      rf.raddr_b = addr_b;
      tick();
      check(event_is(1, addr_b), "new upset after a write is reported");
      idle_inputs();
    end
  endtask

  task automatic test_double_bit();
    int unsigned pairs;
    pairs = 0;
    for (int first = 0; first < BITS; first++) begin
      for (int second = first + 1; second < BITS; second++) begin
        reg_addr_t addr;
        word_t     value;
        code_t     broken;
        logic      port_b;
        addr   = random_reg();
        value  = $urandom();
        port_b = 1'(pairs % 2);
        write_reg(addr, value);
        flip(addr, first);
        flip(addr, second);
        broken = dut.word_q[addr];
        read_port(port_b, addr);
        check(port_uncorr(port_b) && !port_corr(port_b), $sformatf(
              "bits %0d and %0d flagged uncorrectable", first, second));
        tick();
        check(!event_any(), "double error is not reported as corrected");
        check(dut.word_q[addr] == broken, "double error is never written back");
        pairs++;
        idle_inputs();
      end
    end
    check(pairs == BITS * (BITS - 1) / 2, "every bit pair tried");
  endtask

  // Three flips whose syndrome aliased no column are detected and left alone
  function automatic logic [6:0] position_column(input int unsigned position);
    if (position < XLEN) return ref_column(position);
    return 7'(1 << (position - XLEN));
  endfunction

  task automatic test_triple_bit();
    int unsigned tried;
    tried = 0;
    while (tried < 200) begin
      int unsigned       first;
      int unsigned       second;
      int unsigned       third;
      logic        [6:0] syndrome;
      logic              aliased;
      first    = $urandom_range(BITS - 1, 0);
      second   = $urandom_range(BITS - 1, 0);
      third    = $urandom_range(BITS - 1, 0);
      syndrome = position_column(first) ^ position_column(second) ^ position_column(third);
      aliased  = 1'b0;
      for (int unsigned position = 0; position < BITS; position++) begin
        if (position_column(position) == syndrome) aliased = 1'b1;
      end
      if (first != second && second != third && first != third && !aliased) begin
        reg_addr_t addr;
        code_t     broken;
        addr = random_reg();
        write_reg(addr, $urandom());
        flip(addr, first);
        flip(addr, second);
        flip(addr, third);
        broken = dut.word_q[addr];
        read_port(tried[0], addr);
        check(port_uncorr(tried[0]) && !port_corr(tried[0]), "triple error flagged uncorrectable");
        tick();
        check(!event_any(), "triple error not reported as corrected");
        check(dut.word_q[addr] == broken, "triple error left as stored");
        idle_inputs();
        tried++;
      end
    end
  endtask

  // A correction found in the last cycle before a reset leaves in the first
  // reset cycle, and a read while the reset is held is never reported
  task automatic test_report_across_reset();
    for (int round = 0; round < 8; round++) begin
      reg_addr_t addr;
      logic      port_b;
      addr   = random_reg();
      port_b = 1'(round % 2);
      write_reg(addr, $urandom());
      flip(addr, $urandom_range(BITS - 1, 0));
      read_port(port_b, addr);
      check(port_corr(port_b) && !event_any(), "correction read in the last cycle before reset");
      tick();

      rst_n = 1'b0;
      check(event_is(32'(port_b), addr) && !event_out[!port_b].valid && !event_out[2].valid,
            "report leaves in the first reset cycle");
      flip(addr, 5);
      #1;
      check(port_corr(port_b), "upset read in the first reset cycle");
      tick();
      check(!event_any(), "no report from a read in the first reset cycle");
      flip(addr, 9);
      #1;
      check(port_corr(port_b), "upset read in the last reset cycle");
      tick();

      rst_n = 1'b1;
      check(!event_any(), "no report from a read in the last reset cycle");
      check(!port_corr(port_b), "word cleared by the reset");
      tick();
      check(!event_any(), "no late report after reset");
      idle_inputs();
    end
  endtask

  // A restore that lands on a word while its report is in flight neither
  // drops nor repeats the report, and clears the mark of a lost write-back
  task automatic test_report_beside_restore();
    for (int round = 0; round < 16; round++) begin
      reg_addr_t addr_a;
      reg_addr_t addr_b;
      word_t     restored;
      addr_a   = random_reg();
      addr_b   = reg_addr_t'((int'(addr_a) % (NUM_REGS - 1)) + 1);
      restored = $urandom();
      write_reg(addr_a, $urandom());
      write_reg(addr_b, $urandom());
      flip(addr_a, $urandom_range(BITS - 1, 0));
      flip(addr_b, $urandom_range(BITS - 1, 0));
      rf.raddr_a = addr_a;
      rf.raddr_b = addr_b;
      tick();

      rf.raddr_a      = '0;
      rf.restore_en   = 1'b1;
      rf.restore_addr = addr_b;
      rf.restore_data = restored;
      #1;
      check(event_is(0, addr_a) && event_is(1, addr_b), "both reports leave beside the restore");
      check(rf.corr_b, "marked word still corrected on read");
      tick();
      check(!event_any(), "marked word not reported again in the restore cycle");
      check(dut.word_q[addr_b] == ref_encode(restored), "restore lands on the marked word");

      rf.restore_en = 1'b0;
      flip(addr_b, $urandom_range(BITS - 1, 0));
      #1;
      check(rf.corr_b, "new upset after the restore read");
      tick();
      check(event_is(1, addr_b), "restore clears the mark, so the new upset is reported");
      idle_inputs();
      tick();
    end
  endtask

  task automatic test_reset_in_traffic();
    reg_addr_t reset_addr;
    reset_addr = reg_addr_t'($urandom_range(NUM_REGS - 1, 8));
    rf.wen = 1'b1;
    rf.waddr = reset_addr;
    rf.wdata = $urandom();
    rf.restore_en = 1'b1;
    rf.restore_addr = random_reg();
    rf.restore_data = $urandom();
    flip(random_reg(), 3);
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    idle_inputs();
    for (int index = 0; index < NUM_REGS; index++) begin
      check(dut.word_q[index] == '0, "reset during writes leaves zero codewords");
    end
    rf.wen   = 1'b1;
    rf.waddr = 5'd7;
    rf.wdata = 32'h1234_5678;
    tick();
    idle_inputs();
    check(dut.word_q[reset_addr] == '0, "reset drops the write captured during reset");
    rf.raddr_a = 5'd7;
    rf.raddr_b = reset_addr;
    #1;
    check(rf.rdata_a == 32'h1234_5678, "write in the first cycle after reset is read back");
    check(rf.rdata_b == '0, "write driven during reset never lands");
    tick();
    check(dut.word_q[7] == ref_encode(32'h1234_5678), "write in the first cycle after reset lands");
  endtask

  // ---------------------------------------------------------------------------
  // WRITE-BEHIND REGISTER
  // ---------------------------------------------------------------------------
  // Both ports read the register in every cycle of a run of writes to it
  task automatic test_back_to_back();
    for (int round = 0; round < 16; round++) begin
      reg_addr_t addr;
      word_t     previous;
      int        length;
      addr     = random_reg();
      previous = $urandom();
      length   = 2 + round % 5;
      write_reg(addr, previous);
      rf.raddr_a = addr;
      rf.raddr_b = addr;
      for (int index = 0; index < length; index++) begin
        word_t value;
        value    = $urandom();
        rf.wen   = 1'b1;
        rf.waddr = addr;
        rf.wdata = value;
        #1;
        check(rf.rdata_a == previous && rf.rdata_b == previous, $sformatf(
              "write %0d of x%0d: both ports read the previous value", index, addr));
        check(!rf.corr_a && !rf.uncorr_a && !rf.corr_b && !rf.uncorr_b,
              "no flag during back-to-back writes");
        tick();
        check(!event_any(), "no report during back-to-back writes");
        previous = value;
      end
      rf.wen = 1'b0;
      #1;
      check(rf.rdata_a == previous && rf.rdata_b == previous, "last write read while pending");
      tick();
      check(dut.word_q[addr] == ref_encode(previous), "last of the back-to-back writes lands");
      #1;
      check(reads_clean(1'b0, previous), "last write read from the array");
      idle_inputs();
    end
  endtask

  // Upsets planted in the array word in the write cycle and in the pending cycle
  task automatic test_upset_around_write();
    for (int round = 0; round < 64; round++) begin
      reg_addr_t addr;
      word_t     old_value;
      word_t     new_value;
      logic      two_bits;
      logic      in_pending_cycle;
      int        first;
      int        second;
      addr             = random_reg();
      old_value        = $urandom();
      new_value        = $urandom();
      two_bits         = 1'(round % 2);
      in_pending_cycle = 1'((round / 2) % 2);
      first            = $urandom_range(BITS - 1, 0);
      second           = (first + 1 + $urandom_range(BITS - 2, 0)) % BITS;
      write_reg(addr, old_value);

      // Write cycle, port B looks at the stored word
      rf.wen     = 1'b1;
      rf.waddr   = addr;
      rf.wdata   = new_value;
      rf.raddr_b = addr;
      if (!in_pending_cycle) begin
        flip(addr, first);
        if (two_bits) flip(addr, second);
      end
      #1;
      if (in_pending_cycle) begin
        check(reads_clean(1'b1, old_value), "clean read in the write cycle");
      end else if (two_bits) begin
        check(rf.uncorr_b && !rf.corr_b, "double error seen in the write cycle");
      end else begin
        check(rf.rdata_b == old_value && rf.corr_b, "single error corrected in the write cycle");
      end
      tick();
      rf.wen     = 1'b0;
      rf.raddr_a = addr;
      rf.raddr_b = '0;
      if (in_pending_cycle) begin
        flip(addr, first);
        if (two_bits) flip(addr, second);
      end
      check(event_out[1].valid == (!in_pending_cycle && !two_bits),
            "report only for the write-cycle single error");
      check(!event_out[0].valid, "nothing reported on port A");

      // Pending cycle, port A reads the new value whatever the word holds
      #1;
      check(reads_clean(1'b0, new_value), $sformatf(
            "x%0d read while pending, upset %0s",
            addr,
            in_pending_cycle ? "in the pending cycle" : "in the write cycle"
            ));
      tick();
      check(!event_any(), "pending read is never reported");
      check(dut.word_q[addr] == ref_encode(new_value), "write replaces the upset word");
      #1;
      check(reads_clean(1'b0, new_value), "clean read after the write");
      idle_inputs();
    end
  endtask

  // Restore and commit of one register in adjacent cycles, in both orders
  task automatic test_restore_adjacent();
    for (int round = 0; round < 16; round++) begin
      reg_addr_t addr;
      word_t     arch_value;
      word_t     restore_value;
      addr          = random_reg();
      arch_value    = $urandom();
      restore_value = $urandom();
      write_reg(addr, $urandom());
      rf.raddr_a = addr;

      if (round % 2 == 0) begin
        drive_write(addr, arch_value);
        drive_restore(addr, restore_value);
        #1;
        check(rf.rdata_a == arch_value, "commit read while pending beside the restore");
        tick();
        rf.restore_en = 1'b0;
        check(dut.word_q[addr] == ref_encode(restore_value),
              "later restore wins over the pending commit");
        #1;
        check(reads_clean(1'b0, restore_value), "restored value read after the commit");
        tick();
        check(dut.word_q[addr] == ref_encode(restore_value), "restored value kept");
      end else begin
        drive_restore(addr, restore_value);
        tick();
        rf.restore_en = 1'b0;
        check(dut.word_q[addr] == ref_encode(restore_value), "restore lands");
        drive_write(addr, arch_value);
        check(dut.word_q[addr] == ref_encode(restore_value), "commit still pending");
        #1;
        check(reads_clean(1'b0, arch_value), "later commit read while pending");
        tick();
        check(dut.word_q[addr] == ref_encode(arch_value), "later commit lands over the restore");
      end
      idle_inputs();
    end
  endtask

  // A device-load return during the register copy, then the copy of its register
  task automatic test_load_return_then_restore();
    for (int round = 0; round < 16; round++) begin
      reg_addr_t addr;
      reg_addr_t other;
      word_t     load_value;
      word_t     other_value;
      word_t     restore_value;
      addr          = random_reg();
      other         = reg_addr_t'((int'(addr) % (NUM_REGS - 1)) + 1);
      load_value    = $urandom();
      other_value   = $urandom();
      restore_value = $urandom();
      write_reg(addr, $urandom());

      drive_restore(other, other_value);
      drive_write(addr, load_value);
      drive_restore(addr, restore_value);
      check(dut.word_q[other] == ref_encode(other_value),
            "copy of another register beside the return");
      tick();
      idle_inputs();
      check(dut.word_q[addr] == ref_encode(restore_value), "copy after the return wins");
      tick();
      check(dut.word_q[addr] == ref_encode(restore_value), "returned value never lands later");
      check(dut.word_q[other] == ref_encode(other_value), "other register keeps its copy");
    end
  endtask

  // The pending register never takes the write-back slot or reports
  task automatic test_fix_beside_pending();
    for (int round = 0; round < 48; round++) begin
      reg_addr_t pending;
      reg_addr_t other;
      word_t     old_value;
      word_t     new_value;
      word_t     other_value;
      code_t     other_code;
      code_t     other_broken;
      int        mode;
      pending     = random_reg();
      other       = reg_addr_t'((int'(pending) % (NUM_REGS - 1)) + 1);
      old_value   = $urandom();
      new_value   = $urandom();
      other_value = $urandom();
      mode        = round % 3;
      write_reg(pending, old_value);
      write_reg(other, other_value);
      other_code = dut.word_q[other];

      drive_write(pending, new_value);
      flip(pending, $urandom_range(BITS - 1, 0));
      flip(other, $urandom_range(BITS - 1, 0));
      other_broken = dut.word_q[other];
      unique case (mode)
        0: begin
          rf.raddr_a = pending;
          rf.raddr_b = other;
        end
        1: begin
          rf.raddr_a = other;
          rf.raddr_b = pending;
        end
        default: begin
          rf.raddr_a = pending;
          rf.raddr_b = pending;
        end
      endcase
      #1;
      if (mode == 0) begin
        check(reads_clean(1'b0, new_value), "port A bypassed");
        check(rf.rdata_b == other_value && rf.corr_b, "port B corrected");
      end else if (mode == 1) begin
        check(rf.rdata_a == other_value && rf.corr_a, "port A corrected");
        check(reads_clean(1'b1, new_value), "port B bypassed");
      end else begin
        check(rf.rdata_a == new_value && rf.rdata_b == new_value, "both ports bypassed");
        check(!rf.corr_a && !rf.uncorr_a && !rf.corr_b && !rf.uncorr_b,
              "no flag on a bypassed read");
      end
      tick();
      idle_inputs();
      check(dut.word_q[pending] == ref_encode(new_value),
            "pending write lands over the upset word");
      unique case (mode)
        0: begin
          check(event_is(1, other) && !event_out[0].valid, "only port B reports");
          check(dut.word_q[other] == other_code, "port B takes the write-back slot");
        end
        1: begin
          check(event_is(0, other) && !event_out[1].valid, "only port A reports");
          check(dut.word_q[other] == other_code, "port A takes the write-back slot");
        end
        default: begin
          check(!event_any(), "bypassed reads never report");
          check(dut.word_q[other] == other_broken, "unread word left alone");
        end
      endcase

      // A word that took the slot carries no mark, so a new upset is reported
      if (mode != 2) begin
        flip(other, $urandom_range(BITS - 1, 0));
        rf.raddr_b = other;
        tick();
        check(event_is(1, other), "new upset of the written-back word reported");
        idle_inputs();
      end
      tick();
    end
  endtask

  initial begin
    int unsigned seed;
    seed = seed_of("regfile-upsets");
    void'($urandom(seed));
    checks   = 0;
    failures = 0;
    rst_n    = 1'b0;
    idle_inputs();
    tick();

    test_reset();
    test_writes();
    test_single_bit();
    test_cancel();
    test_both_ports();
    test_double_bit();
    test_triple_bit();
    test_report_across_reset();
    test_report_beside_restore();
    test_reset_in_traffic();
    test_back_to_back();
    test_upset_around_write();
    test_restore_adjacent();
    test_load_return_then_restore();
    test_fix_beside_pending();

    $display("tb_regfile: %0d checks, %0d failures", checks, failures);
    if (failures != 0 || checks == 0) $fatal(1, "tb_regfile FAILED");
    $display("tb_regfile PASSED");
    $finish;
  end

endmodule
