// Decode stage testbench: forwarding, hazards, scoreboard, errors and the D-to-X register.
module tb_decode;
  import gs_pkg::*;

  localparam time PERIOD = 10ns;
  localparam int unsigned CYCLES = 20000;

  logic         clk;
  logic         rst_n;
  logic         stall;
  stage_flags_t tmr_err;
  unit_events_t rf_event;
  logic         rf_tmr_err;

  gs_fetch_if fetch ();
  gs_rf_if rf ();
  gs_fwd_if fwd ();
  gs_ckpt_if ckpt ();
  gs_pipe_if pipe ();
  gs_issue_if issue ();

  gs_decode dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .fetch    (fetch),
      .rf       (rf),
      .fwd      (fwd),
      .ckpt     (ckpt),
      .pipe     (pipe),
      .issue    (issue),
      .stall_o  (stall),
      .tmr_err_o(tmr_err)
  );

  gs_regfile u_regfile (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .rf       (rf),
      .event_o  (rf_event),
      .tmr_err_o(rf_tmr_err)
  );

  assign pipe.stall_d = stall;

  gs_pipe_ctrl u_pipe_ctrl (.pipe(pipe));

  // Second stage whose hold, bubble and flush decisions the testbench drives
  // itself, so that X can be empty and take D while M or W holds
  logic         marked_stall;
  stage_flags_t marked_tmr_err;

  gs_fetch_if marked_fetch ();
  gs_rf_if marked_rf ();
  gs_fwd_if marked_fwd ();
  gs_ckpt_if marked_ckpt ();
  gs_pipe_if marked_pipe ();
  gs_issue_if marked_issue ();

  gs_decode u_marked (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .fetch    (marked_fetch),
      .rf       (marked_rf),
      .fwd      (marked_fwd),
      .ckpt     (marked_ckpt),
      .pipe     (marked_pipe),
      .issue    (marked_issue),
      .stall_o  (marked_stall),
      .tmr_err_o(marked_tmr_err)
  );

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  // ---------------------------------------------------------------------------
  // CHECKING
  // ---------------------------------------------------------------------------
  int unsigned checks;
  int unsigned failures;

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      if (failures < 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  function automatic int unsigned seed_of(input string name);
    int unsigned hash;
    hash = 32'h811C_9DC5;
    for (int index = 0; index < name.len(); index++) begin
      hash = (hash ^ int'(name[index])) * 32'h0100_0193;
    end
    return hash;
  endfunction

  // ---------------------------------------------------------------------------
  // INSTRUCTION MIX
  // ---------------------------------------------------------------------------
  // Each entry states the operand use that the RISC-V specification gives it
  typedef struct {
    word_t       word;
    logic        rs1_used;
    logic        rs2_used;
    logic        rd_writes;
    logic        zimm;
    logic        illegal;
    logic        compressed;
    logic [15:0] parcel;
    logic        fault;
    logic        fatal;
    word_t       imm;
    logic        pc_relative;  // branch or jal, whose target decode forms
  } instr_t;

  function automatic reg_addr_t pick_reg();
    // Half of the picks come from x0 to x3 so that producers collide often
    return ($urandom_range(
        1, 0
    ) == 0) ? reg_addr_t'($urandom_range(
        3, 0
    )) : reg_addr_t'($urandom());
  endfunction

  function automatic instr_t random_instr();
    instr_t    item;
    reg_addr_t rd;
    reg_addr_t rs1;
    reg_addr_t rs2;
    logic [11:0] short_imm;
    logic [19:0] upper_imm;
    logic [12:0] branch_imm;
    logic [20:0] jump_imm;
    item       = '{default: '0};
    rd         = pick_reg();
    rs1        = pick_reg();
    rs2        = pick_reg();
    short_imm  = 12'($urandom());
    upper_imm  = 20'($urandom());
    branch_imm = {12'($urandom()), 1'b0};
    jump_imm   = {20'($urandom()), 1'b0};
    unique case ($urandom_range(
        9, 0
    ))
      0: begin
        item.word      = {7'h00, rs2, rs1, 3'b000, rd, 7'h33};  // add
        item.rs1_used  = 1'b1;
        item.rs2_used  = 1'b1;
        item.rd_writes = 1'b1;
      end
      1: begin
        item.word      = {short_imm, rs1, 3'b000, rd, 7'h13};  // addi
        item.rs1_used  = 1'b1;
        item.rd_writes = 1'b1;
        item.imm       = word_t'($signed(short_imm));
      end
      2: begin
        item.word     = {7'h00, rs2, rs1, 3'b010, 5'd4, 7'h23};  // sw
        item.rs1_used = 1'b1;
        item.rs2_used = 1'b1;
        item.imm      = 32'd4;
      end
      3: begin
        item.word      = {short_imm, rs1, 3'b010, rd, 7'h03};  // lw
        item.rs1_used  = 1'b1;
        item.rd_writes = 1'b1;
        item.imm       = word_t'($signed(short_imm));
      end
      4: begin
        item.word      = {12'h340, rs1, 3'b101, rd, 7'h73};  // csrrwi
        item.zimm      = 1'b1;
        item.rd_writes = 1'b1;
        item.imm       = 32'h340;
      end
      5: begin
        item.word      = {upper_imm, rd, 7'h37};  // lui
        item.rd_writes = 1'b1;
        item.imm       = {upper_imm, 12'b0};
      end
      6: begin
        item.word = {
          branch_imm[12], branch_imm[10:5], rs2, rs1, 3'b001, branch_imm[4:1], branch_imm[11], 7'h63
        };  // bne
        item.rs1_used = 1'b1;
        item.rs2_used = 1'b1;
        item.imm = word_t'($signed(branch_imm));
        item.pc_relative = 1'b1;
      end
      8: begin
        item.word = {
          jump_imm[20], jump_imm[10:1], jump_imm[11], jump_imm[19:12], rd, 7'h6F
        };  // jal
        item.rd_writes = 1'b1;
        item.imm = word_t'($signed(jump_imm));
        item.pc_relative = 1'b1;
      end
      7: begin
        item.word = ($urandom_range(1, 0) == 0) ?
            32'h0000_0000 : {7'h00, rs2, rs1, 3'b010, rd, 7'h2F};
        item.illegal = 1'b1;
        if ($urandom_range(1, 0) == 0) begin
          item.compressed = 1'b1;
          item.parcel     = 16'($urandom());
        end
      end
      // Fetch access fault or uncorrectable ITCM word on an add
      default: begin
        item.word = {7'h00, rs2, rs1, 3'b000, rd, 7'h33};
        if ($urandom_range(1, 0) == 0) item.fault = 1'b1;
        else item.fatal = 1'b1;
      end
    endcase

    // Legal words may stand for an expanded parcel too
    if (!item.illegal && $urandom_range(3, 0) == 0) begin
      item.compressed = 1'b1;
      item.parcel     = 16'($urandom());
    end
    return item;
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE STATE
  // ---------------------------------------------------------------------------
  word_t  arch          [NUM_REGS];  // values written through the write port
  logic   broken        [NUM_REGS];  // double-bit error injected and not yet rewritten
  logic   touched       [NUM_REGS];  // any injection since the last write
  instr_t in_d;
  logic   d_valid;
  word_t  d_pc;
  word_t  d_pred_target;

  typedef struct {
    word_t value;
    logic  waiting;
    logic  bypass;   // DTCM load in M, taken by X from the M-to-W register
    logic  uncorr;
  } operand_t;

  function automatic operand_t resolve(input reg_addr_t addr);
    operand_t result;
    result = '{value: '0, waiting: 1'b0, bypass: 1'b0, uncorr: 1'b0};
    if (addr == 0) return result;
    if (fwd.x.valid && fwd.x.rd == addr) begin
      result.value   = fwd.x.value;
      result.waiting = !fwd.x.ready;
    end else if (fwd.m.valid && fwd.m.rd == addr) begin
      result.value   = fwd.m.value;
      result.bypass  = fwd.m_dtcm_load;
      result.waiting = !fwd.m.ready && !fwd.m_dtcm_load;
    end else if (fwd.w.valid && fwd.w.rd == addr) begin
      result.value   = fwd.w.value;
      result.waiting = !fwd.w.ready;
    end else begin
      result.value  = arch[addr];
      result.uncorr = broken[addr];
    end
    return result;
  endfunction

  function automatic fwd_t random_fwd();
    fwd_t item;
    item.valid = ($urandom_range(2, 0) != 0);
    item.rd    = pick_reg();
    if (item.rd == 0) item.valid = 1'b0;
    item.ready = ($urandom_range(3, 0) != 0);
    item.value = $urandom();
    return item;
  endfunction

  // Write captured at the last edge and not yet in the array
  logic      pending_enable;
  reg_addr_t pending_addr;

  // Flip one or two bits of a stored word behind the write port
  task automatic inject(input reg_addr_t addr, input logic two_bits);
    int first;
    int second;
    first = $urandom_range(CODE_W - 1, 0);
    second = (first + 1 + $urandom_range(CODE_W - 2, 0)) % CODE_W;
    u_regfile.word_q[addr][first] = !u_regfile.word_q[addr][first];
    if (two_bits) u_regfile.word_q[addr][second] = !u_regfile.word_q[addr][second];
  endtask

  task automatic new_instr();
    d_valid = ($urandom_range(4, 0) != 0);
    in_d    = random_instr();
    d_pc    = $urandom() & ~32'h1;

    // The target compares in the packet need hits as well as misses
    case ($urandom_range(
        3, 0
    ))
      0:       d_pred_target = d_pc + in_d.imm;
      1:       d_pred_target = d_pc + (in_d.compressed ? 32'd2 : 32'd4);
      default: d_pred_target = ~d_pc;
    endcase
  endtask

  task automatic drive_fetch();
    fetch.valid           = d_valid;
    fetch.pkt             = '0;
    fetch.pkt.pc          = d_pc;
    fetch.pkt.instr       = in_d.word;
    fetch.pkt.compressed  = in_d.compressed;
    fetch.pkt.parcel      = in_d.parcel;
    fetch.pkt.pred_taken  = d_pc[2];
    fetch.pkt.pred_target = d_pred_target;
    fetch.pkt.bp_meta     = d_pc[10:3];
    fetch.pkt.exc.valid   = in_d.fault;
    fetch.pkt.exc.cause   = EXC_INSTR_ACCESS;
    fetch.pkt.exc.tval    = d_pc;
    fetch.pkt.itcm_fatal  = in_d.fatal;
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM TRAFFIC
  // ---------------------------------------------------------------------------
  task automatic run_traffic(input int unsigned cycles);
    logic        expect_valid;
    issue_pkt_t  expect_pkt;
    logic        expect_zimm;
    logic        expect_relative;
    int unsigned stalls;
    int unsigned forwards;
    int unsigned uncorr_seen;
    int unsigned issued;
    int unsigned reports;
    int unsigned upsets;
    int unsigned marks;
    int unsigned mark_waits;
    marks           = 0;
    mark_waits      = 0;
    reports         = 0;
    upsets          = 0;
    stalls          = 0;
    forwards        = 0;
    uncorr_seen     = 0;
    issued          = 0;
    expect_valid    = 1'b0;
    expect_zimm     = 1'b0;
    expect_relative = 1'b0;
    expect_pkt      = '0;
    new_instr();

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      operand_t  rs1;
      operand_t  rs2;
      logic      want_stall;
      logic      mark_wait;
      logic      write_hit;
      logic      hold_x;
      logic      hold_d;
      logic      bubble_x;
      logic      flush;
      logic      taken_x;
      logic      device_hit;
      reg_addr_t rs1_addr;
      reg_addr_t rs2_addr;
      reg_addr_t rd_addr;
      reg_addr_t write_addr;
      word_t     write_value;
      logic      write_enable;
      reg_addr_t restore_addr;
      word_t     restore_value;
      logic      restore_enable;
      logic      read_corr_a;
      logic      read_corr_b;
      reg_addr_t read_addr_a;
      reg_addr_t read_addr_b;

      // Stimulus for this cycle
      drive_fetch();
      fwd.x           = random_fwd();
      fwd.m           = random_fwd();
      fwd.m_dtcm_load = ($urandom_range(2, 0) == 0);
      if (fwd.m_dtcm_load) fwd.m.ready = 1'b0;
      fwd.w              = random_fwd();
      fwd.dev_pending    = ($urandom_range(5, 0) == 0);
      fwd.dev_pending_rd = pick_reg();
      ckpt.restore_busy  = ($urandom_range(40, 0) == 0);
      ckpt.rollback      = 1'b0;
      pipe.stall_x       = ($urandom_range(5, 0) == 0);
      pipe.stall_w       = ($urandom_range(7, 0) == 0);
      pipe.redirect_x    = ($urandom_range(9, 0) == 0);
      pipe.redirect_x_pc = '0;
      pipe.redirect_w    = ($urandom_range(29, 0) == 0);
      pipe.redirect_w_pc = '0;
      if (pipe.redirect_w) pipe.stall_w = 1'b0;
      write_enable    = ($urandom_range(2, 0) == 0);
      write_addr      = pick_reg();
      write_value     = $urandom();
      rf.wen          = write_enable;
      rf.waddr        = write_addr;
      rf.wdata        = write_value;
      restore_enable  = ckpt.restore_busy && ($urandom_range(1, 0) == 0);
      restore_addr    = pick_reg();
      restore_value   = $urandom();
      rf.restore_en   = restore_enable;
      rf.restore_addr = restore_addr;
      rf.restore_data = restore_value;
      if (cycle > 0 && $urandom_range(15, 0) == 0) begin
        reg_addr_t target;
        logic      two_bits;
        target   = reg_addr_t'($urandom_range(NUM_REGS - 1, 1));
        two_bits = ($urandom_range(1, 0) == 0);
        // One injection per word between writes, so no word carries three
        // flips. An upset of the word that the pending write replaces at this
        // edge is never seen.
        if (!touched[target]) begin
          inject(target, two_bits);
          if (!(pending_enable && pending_addr == target)) begin
            touched[target] = 1'b1;
            broken[target]  = two_bits;
          end
        end
      end
      #1;

      // Expected stall
      rs1_addr = in_d.word[19:15];
      rs2_addr = in_d.word[24:20];
      rd_addr = in_d.word[11:7];
      rs1 = resolve(rs1_addr);
      rs2 = resolve(rs2_addr);
      device_hit = fwd.dev_pending && fwd.dev_pending_rd != 0
                && ((in_d.rs1_used && rs1_addr == fwd.dev_pending_rd)
                 || (in_d.rs2_used && rs2_addr == fwd.dev_pending_rd)
                 || (in_d.rd_writes && rd_addr == fwd.dev_pending_rd));
      // A writer waits behind an older producer of its register that is not final
      write_hit = in_d.rd_writes && rd_addr != 0
               && ((fwd.x.valid && fwd.x.rd == rd_addr && !fwd.x.ready)
                || (fwd.m.valid && fwd.m.rd == rd_addr && !fwd.m.ready && !fwd.m_dtcm_load)
                || (fwd.w.valid && fwd.w.rd == rd_addr && !fwd.w.ready));
      // A consumer of a DTCM load in M leaves D only when M passes the load to
      // W. Here M and W hold exactly when stall_w is high.
      mark_wait = ((in_d.rs1_used && rs1.bypass) || (in_d.rs2_used && rs2.bypass)) && pipe.stall_w;
      want_stall = ckpt.restore_busy
                || (d_valid && ((in_d.rs1_used && rs1.waiting) || (in_d.rs2_used && rs2.waiting)
                                || device_hit || write_hit || mark_wait));
      if (d_valid && mark_wait) mark_waits++;
      check(stall == want_stall, $sformatf(
            "stall %0b expected %0b for %08h", stall, want_stall, in_d.word));
      if (stall) stalls++;

      // Expected stage decisions
      flush    = pipe.redirect_w;
      hold_x   = pipe.stall_w || pipe.stall_x;
      hold_d   = hold_x || want_stall;
      bubble_x = !hold_x && (want_stall || pipe.redirect_x);
      taken_x  = pipe.redirect_x && !hold_x && !pipe.redirect_w;
      check(fetch.ready == !hold_d, "fetch.ready is the inverse of hold_d");

      // Packet that D should hand to X
      if (flush) begin
        expect_valid = 1'b0;
      end else if (hold_x) begin
        expect_valid = expect_valid;
      end else if (bubble_x) begin
        expect_valid = 1'b0;
      end else begin
        expect_valid = d_valid;
        expect_zimm = in_d.zimm;
        expect_relative = in_d.pc_relative;
        expect_pkt = '0;
        expect_pkt.pc = d_pc;
        expect_pkt.instr = in_d.word;
        expect_pkt.compressed = in_d.compressed;
        expect_pkt.parcel = in_d.parcel;
        expect_pkt.pred_taken = d_pc[2];
        expect_pkt.pred_target = d_pred_target;
        expect_pkt.sequential_pc = d_pc + (in_d.compressed ? 32'd2 : 32'd4);
        expect_pkt.pc_target = d_pc + in_d.imm;
        expect_pkt.pc_target_predicted = expect_pkt.pc_target == d_pred_target;
        expect_pkt.pc_target_sequential = expect_pkt.pc_target == expect_pkt.sequential_pc;
        expect_pkt.prediction_sequential = d_pred_target == expect_pkt.sequential_pc;
        expect_pkt.bp_meta = d_pc[10:3];
        expect_pkt.rs1_val = in_d.zimm ? word_t'(rs1_addr) : rs1.value;
        expect_pkt.rs2_val = rs2.value;
        expect_pkt.rf_uncorr = (in_d.rs1_used && rs1.uncorr) || (in_d.rs2_used && rs2.uncorr);
        expect_pkt.rs1_bypass = in_d.rs1_used && rs1.bypass;
        expect_pkt.rs2_bypass = in_d.rs2_used && rs2.bypass;
        if (d_valid && (expect_pkt.rs1_bypass || expect_pkt.rs2_bypass)) marks++;
        expect_pkt.ctrl.rs1_used = in_d.rs1_used;
        expect_pkt.ctrl.rs2_used = in_d.rs2_used;
        expect_pkt.ctrl.rd_we = in_d.rd_writes && rd_addr != 0;
        expect_pkt.ctrl.illegal = in_d.illegal;
        expect_pkt.itcm_fatal = in_d.fatal;
        if (in_d.fault) begin
          expect_pkt.exc.valid = 1'b1;
          expect_pkt.exc.cause = EXC_INSTR_ACCESS;
          expect_pkt.exc.tval  = d_pc;
        end else if (in_d.illegal) begin
          expect_pkt.exc.valid = 1'b1;
          expect_pkt.exc.cause = EXC_ILLEGAL;
          expect_pkt.exc.tval  = in_d.compressed ? word_t'(in_d.parcel) : in_d.word;
        end
        if (d_valid && (in_d.rs1_used || in_d.rs2_used)) begin
          if ((in_d.rs1_used && rs1_addr != 0 && !rs1.uncorr && rs1.value != arch[rs1_addr])
              || (in_d.rs2_used && rs2_addr != 0 && !rs2.uncorr && rs2.value != arch[rs2_addr])) begin
            forwards++;
          end
        end
        if (d_valid) issued++;
        if (d_valid && expect_pkt.rf_uncorr) uncorr_seen++;
      end

      // Register file reports leave one cycle after the read
      read_corr_a = rf.corr_a;
      read_corr_b = rf.corr_b && rf.raddr_b != rf.raddr_a;
      read_addr_a = rf.raddr_a;
      read_addr_b = rf.raddr_b;

      // Edge
      @(posedge clk);
      if (restore_enable && restore_addr != 0 && !(write_enable && write_addr == restore_addr)) begin
        arch[restore_addr]    = restore_value;
        broken[restore_addr]  = 1'b0;
        touched[restore_addr] = 1'b0;
      end
      if (write_enable && write_addr != 0) begin
        arch[write_addr]    = write_value;
        broken[write_addr]  = 1'b0;
        touched[write_addr] = 1'b0;
      end
      pending_enable = write_enable && write_addr != 0;
      pending_addr   = write_addr;
      #1;

      if (rf_event[0].valid) begin
        reports++;
        check(read_corr_a && rf_event[0].addr == word_t'(read_addr_a),
              "port A reports only its corrections, one cycle after the read");
      end
      if (rf_event[1].valid) begin
        reports++;
        check(read_corr_b && rf_event[1].addr == word_t'(read_addr_b),
              "port B reports only its own corrections, one cycle after the read");
      end
      check(!rf_event[2].valid, "third report slot unused");

      check(issue.valid == expect_valid, $sformatf(
            "issue.valid %0b expected %0b", issue.valid, expect_valid));
      if (issue.valid && expect_valid) begin
        check(
            issue.pkt.pc == expect_pkt.pc && issue.pkt.instr == expect_pkt.instr
              && issue.pkt.compressed == expect_pkt.compressed
              && issue.pkt.parcel == expect_pkt.parcel
              && issue.pkt.pred_taken == expect_pkt.pred_taken
              && issue.pkt.pred_target == expect_pkt.pred_target
              && issue.pkt.bp_meta == expect_pkt.bp_meta,
            "packet carries the fetch fields");
        check(
            issue.pkt.sequential_pc == expect_pkt.sequential_pc
                && issue.pkt.prediction_sequential == expect_pkt.prediction_sequential,
            $sformatf(
            "sequential PC %08h expected %08h", issue.pkt.sequential_pc, expect_pkt.sequential_pc));
        if (!expect_pkt.exc.valid && expect_relative) begin
          check(
              issue.pkt.pc_target == expect_pkt.pc_target
                  && issue.pkt.pc_target_predicted == expect_pkt.pc_target_predicted
                  && issue.pkt.pc_target_sequential == expect_pkt.pc_target_sequential,
              $sformatf("PC target %08h expected %08h", issue.pkt.pc_target, expect_pkt.pc_target));
        end
        check(issue.pkt.exc.valid == expect_pkt.exc.valid, "exception flag");
        if (expect_pkt.exc.valid) begin
          check(
              issue.pkt.exc.cause == expect_pkt.exc.cause && issue.pkt.exc.tval == expect_pkt.exc.tval,
              $sformatf(
              "exception %0d/%08h expected %0d/%08h",
              issue.pkt.exc.cause,
              issue.pkt.exc.tval,
              expect_pkt.exc.cause,
              expect_pkt.exc.tval
              ));
        end
        check(issue.pkt.ctrl.illegal == expect_pkt.ctrl.illegal, "illegal flag");
        check(issue.pkt.itcm_fatal == expect_pkt.itcm_fatal, "ITCM fatal flag passes through");
        check(issue.pkt.ctrl.rd_we == (expect_pkt.ctrl.rd_we && !expect_pkt.exc.valid),
              "rd_we only for a writing, trap-free instruction");
        check(issue.pkt.rf_uncorr == (expect_pkt.rf_uncorr && !expect_pkt.exc.valid),
              "uncorrectable operand flag");
        check(
            issue.pkt.rs1_bypass == expect_pkt.rs1_bypass
                  && issue.pkt.rs2_bypass == expect_pkt.rs2_bypass,
            $sformatf(
            "marks %0b%0b expected %0b%0b",
            issue.pkt.rs1_bypass,
            issue.pkt.rs2_bypass,
            expect_pkt.rs1_bypass,
            expect_pkt.rs2_bypass
            ));
        if (!expect_pkt.exc.valid && (expect_pkt.ctrl.rs1_used || expect_zimm) && !expect_pkt.rs1_bypass) begin
          check(issue.pkt.rs1_val == expect_pkt.rs1_val || expect_pkt.rf_uncorr, $sformatf(
                "rs1 %08h expected %08h", issue.pkt.rs1_val, expect_pkt.rs1_val));
        end
        if (!expect_pkt.exc.valid && expect_pkt.ctrl.rs2_used && !expect_pkt.rs2_bypass) begin
          check(issue.pkt.rs2_val == expect_pkt.rs2_val || expect_pkt.rf_uncorr, $sformatf(
                "rs2 %08h expected %08h", issue.pkt.rs2_val, expect_pkt.rs2_val));
        end
      end
      check(tmr_err == '0, "no replica disagreement without upsets");

      // One replica upset in the D-to-X register is outvoted and flagged
      if ($urandom_range(49, 0) == 0) begin
        logic       valid_before;
        issue_pkt_t pkt_before;
        int         bit_index;
        valid_before = issue.valid;
        pkt_before   = issue.pkt;
        bit_index    = $urandom_range($bits(issue_pkt_t), 0);
        if (bit_index == $bits(issue_pkt_t)) begin
          dut.u_valid_q.rep_b_q[0] = !dut.u_valid_q.rep_b_q[0];
        end else if (bit_index % 2 == 0) begin
          dut.u_pkt_q.rep_a_q[bit_index] = !dut.u_pkt_q.rep_a_q[bit_index];
        end else begin
          dut.u_pkt_q.rep_b_q[bit_index] = !dut.u_pkt_q.rep_b_q[bit_index];
        end
        #1;
        check(tmr_err == (1 << STAGE_D), "replica upset flagged on STAGE_D only");
        check(issue.valid == valid_before && issue.pkt == pkt_before, "replica upset outvoted");
        upsets++;
      end

      // Front end: a new instruction when D moved, was dropped or flushed
      if (flush || taken_x || !hold_d) new_instr();
    end

    $display(
        "traffic: %0d cycles, %0d issued, %0d stall cycles, %0d forwarded, %0d marked, %0d mark waits, %0d uncorrectable, %0d corrected",
        cycles, issued, stalls, forwards, marks, mark_waits, uncorr_seen, reports);
    check(marks > cycles / 400, "traffic produced marked operands");
    check(mark_waits > cycles / 4000, "traffic produced waits of marked consumers");
    check(stalls > cycles / 20, "traffic produced stalls");
    check(forwards > cycles / 50, "traffic produced forwarding");
    check(uncorr_seen > 0, "traffic produced uncorrectable operands");
    check(reports > 0, "traffic produced corrected reads");
    check(upsets > 0, "traffic produced replica upsets");
  endtask

  // ---------------------------------------------------------------------------
  // MARKED CONSUMERS
  // ---------------------------------------------------------------------------
  localparam word_t ADD_X3_X1_X2 = {7'h00, 5'd2, 5'd1, 3'b000, 5'd3, 7'h33};
  localparam word_t ADD_X3_X2_X1 = {7'h00, 5'd1, 5'd2, 3'b000, 5'd3, 7'h33};
  localparam word_t SW_X1_0_X2 = {7'h00, 5'd1, 5'd2, 3'b010, 5'd0, 7'h23};
  localparam word_t LUI_X1 = {20'h12345, 5'd1, 7'h37};
  localparam word_t LOAD_VALUE = 32'hC0DE_0042;  // address sum in M, never the load data

  // One cycle of the second stage. X is empty and takes D unless D stalls.
  task automatic marked_cycle(input word_t instr, input logic hold_m, input logic hold_w,
                              input logic want_stall, input logic want_rs1, input logic want_rs2,
                              input string what);
    marked_fetch.valid     = 1'b1;
    marked_fetch.pkt       = '0;
    marked_fetch.pkt.pc    = 32'h1000_0100;
    marked_fetch.pkt.instr = instr;
    marked_pipe.hold_m     = hold_m;
    marked_pipe.hold_w     = hold_w;
    #1;
    check(marked_stall == want_stall, $sformatf(
          "%s: stall %0b expected %0b", what, marked_stall, want_stall));
    marked_pipe.hold_d   = marked_stall;
    marked_pipe.bubble_x = marked_stall;
    @(posedge clk);
    #1;
    check(marked_issue.valid == !want_stall, $sformatf(
          "%s: issue.valid %0b expected %0b", what, marked_issue.valid, !want_stall));
    if (!want_stall) begin
      check(marked_issue.pkt.rs1_bypass == want_rs1 && marked_issue.pkt.rs2_bypass == want_rs2,
            $sformatf(
            "%s: marks %0b%0b expected %0b%0b",
            what,
            marked_issue.pkt.rs1_bypass,
            marked_issue.pkt.rs2_bypass,
            want_rs1,
            want_rs2
            ));
    end
  endtask

  task automatic idle_marked();
    marked_fetch.valid           = 1'b0;
    marked_fetch.pkt             = '0;
    marked_fwd.x                 = '0;
    marked_fwd.m                 = '0;
    marked_fwd.m_dtcm_load       = 1'b0;
    marked_fwd.w                 = '0;
    marked_fwd.dev_pending       = 1'b0;
    marked_fwd.dev_pending_rd    = '0;
    marked_ckpt.restore_busy     = 1'b0;
    marked_ckpt.rollback         = 1'b0;
    marked_rf.rdata_a            = '0;
    marked_rf.rdata_b            = '0;
    marked_rf.uncorr_a           = 1'b0;
    marked_rf.uncorr_b           = 1'b0;
    marked_rf.corr_a             = 1'b0;
    marked_rf.corr_b             = 1'b0;
    marked_pipe.hold_d           = 1'b0;
    marked_pipe.hold_x           = 1'b0;
    marked_pipe.hold_m           = 1'b0;
    marked_pipe.hold_w           = 1'b0;
    marked_pipe.bubble_x         = 1'b0;
    marked_pipe.bubble_m         = 1'b0;
    marked_pipe.flush            = 1'b0;
    marked_pipe.redirect_x_taken = 1'b0;
  endtask

  task automatic run_marked_cases();
    marked_fwd.m.valid     = 1'b1;
    marked_fwd.m.rd        = 5'd1;
    marked_fwd.m.value     = LOAD_VALUE;
    marked_fwd.m_dtcm_load = 1'b1;

    // DTCM load of x1 in M: the consumer waits while M or W holds
    marked_cycle(ADD_X3_X1_X2, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0, "rs1, M and W hold");
    marked_cycle(ADD_X3_X1_X2, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, "rs1, M holds");
    marked_cycle(ADD_X3_X1_X2, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, "rs1, W holds");
    marked_cycle(ADD_X3_X1_X2, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, "rs1, M passes the load");
    check(marked_issue.pkt.rs1_val == LOAD_VALUE, "marked operand carries the M value");
    marked_cycle(ADD_X3_X2_X1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, "rs2, W holds");
    marked_cycle(ADD_X3_X2_X1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, "rs2, M passes the load");
    marked_cycle(SW_X1_0_X2, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, "store data, M holds");
    marked_cycle(SW_X1_0_X2, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, "store data, M passes the load");
    marked_cycle(LUI_X1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, "no source, M and W hold");

    // A younger producer of x1 in X hides the load
    marked_fwd.x.valid = 1'b1;
    marked_fwd.x.rd    = 5'd1;
    marked_fwd.x.ready = 1'b1;
    marked_cycle(ADD_X3_X1_X2, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, "load hidden by X");
    marked_fwd.x = '0;

    // Load, load, use of both: the older load is in W and is forwarded
    marked_fwd.m.rd    = 5'd2;
    marked_fwd.w.valid = 1'b1;
    marked_fwd.w.rd    = 5'd1;
    marked_fwd.w.ready = 1'b1;
    marked_fwd.w.value = ~LOAD_VALUE;
    marked_cycle(ADD_X3_X1_X2, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, "older load in W, younger in M");
    check(marked_issue.pkt.rs1_val == ~LOAD_VALUE, "older load forwarded from W");
    marked_fwd.w    = '0;
    marked_fwd.m.rd = 5'd1;

    // A load from elsewhere in M is not final there
    marked_fwd.m_dtcm_load = 1'b0;
    marked_cycle(ADD_X3_X1_X2, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, "AXI load in M");
    marked_fwd.m = '0;
    marked_cycle(ADD_X3_X1_X2, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, "load gone");
    check(marked_tmr_err == '0, "no replica disagreement in the second stage");
  endtask

  // ---------------------------------------------------------------------------
  // TEST SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(seed_of("decode-forwarding")));
    checks   = 0;
    failures = 0;
    foreach (arch[index]) begin
      arch[index]    = '0;
      broken[index]  = 1'b0;
      touched[index] = 1'b0;
    end
    pending_enable = 1'b0;
    pending_addr   = '0;
    in_d    = '{default: '0};
    d_valid = 1'b0;
    d_pc    = '0;
    drive_fetch();
    fwd.x              = '0;
    fwd.m              = '0;
    fwd.m_dtcm_load    = 1'b0;
    fwd.w              = '0;
    fwd.dev_pending    = 1'b0;
    fwd.dev_pending_rd = '0;
    ckpt.restore_busy  = 1'b0;
    ckpt.rollback      = 1'b0;
    pipe.stall_x       = 1'b0;
    pipe.stall_w       = 1'b0;
    pipe.redirect_x    = 1'b0;
    pipe.redirect_x_pc = '0;
    pipe.redirect_w    = 1'b0;
    pipe.redirect_w_pc = '0;
    rf.wen             = 1'b0;
    rf.waddr           = '0;
    rf.wdata           = '0;
    rf.restore_en      = 1'b0;
    rf.restore_addr    = '0;
    rf.restore_data    = '0;

    idle_marked();

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    check(!issue.valid, "D-to-X register empty during reset");
    rst_n = 1'b1;
    #1;
    check(!issue.valid, "D-to-X register empty after reset");

    run_marked_cases();
    run_traffic(CYCLES);

    $display("tb_decode: %0d checks, %0d failures", checks, failures);
    if (failures != 0 || checks == 0) $fatal(1, "tb_decode FAILED");
    $display("tb_decode PASSED");
    $finish;
  end

endmodule
