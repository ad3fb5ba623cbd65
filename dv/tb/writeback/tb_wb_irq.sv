// Interrupt priority, entry latency and trap state of the W stage.
module tb_wb_irq;
  import gs_pkg::*;

  localparam word_t HANDLER_BASE = 32'h1000_0400;
  localparam int unsigned RANDOM_ROUNDS = 300;
  localparam logic [11:0] ADDR_MSTATUS = 12'h300;
  localparam logic [11:0] ADDR_MIE = 12'h304;
  localparam logic [11:0] ADDR_MTVEC = 12'h305;
  localparam logic [11:0] ADDR_MEPC = 12'h341;
  localparam logic [11:0] ADDR_MCAUSE = 12'h342;
  localparam word_t MSTATUS_MIE = 32'h0000_0008;
  localparam word_t MIE_MTIE = 32'h0000_0080;
  localparam word_t MIE_MEIE = 32'h0000_0800;

  logic               clk;
  logic               rst_n;
  logic [NUM_IRQ-1:0] irq;

  gs_pipe_if  pipe ();
  gs_wb_if    wb ();
  gs_rf_if    rf ();
  gs_fwd_if   fwd ();
  gs_lsu_if   lsu ();
  gs_ckpt_if  ckpt ();
  gs_timer_if timer ();
  gs_pmp_if   pmp ();
  gs_trace_if trace ();

  logic         stall;
  logic         redirect;
  word_t        redirect_pc;
  err_event_t   event_report;
  stage_flags_t tmr_err;

  gs_writeback u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .hart_id_i    (32'h0000_0003),
      .irq_i        (irq),
      .quiesce_i    (quiesce),
      .pipe         (pipe),
      .wb           (wb),
      .rf           (rf),
      .fwd          (fwd),
      .lsu          (lsu),
      .ckpt         (ckpt),
      .timer        (timer),
      .pmp          (pmp),
      .trace        (trace),
      .stall_o      (stall),
      .redirect_o   (redirect),
      .redirect_pc_o(redirect_pc),
      .event_o      (event_report),
      .tmr_err_o    (tmr_err)
  );

  // Unused pipeline decisions
  assign pipe.hold_d           = 1'b0;
  assign pipe.hold_x           = 1'b0;
  assign pipe.hold_m           = 1'b0;
  assign pipe.hold_w           = stall;
  assign pipe.bubble_x         = 1'b0;
  assign pipe.bubble_m         = 1'b0;
  assign pipe.flush            = redirect;
  assign pipe.redirect_x_taken = 1'b0;

  // M-to-W register as gs_execute keeps it. A packet waits in M while W
  // holds and is dropped by a flush, as in the pipeline.
  logic      m_valid;
  exec_pkt_t m_packet;

  assign wb.m_take = m_valid && !stall && !redirect;
  assign wb.m_pkt  = m_packet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb.valid <= 1'b0;
      wb.pkt   <= '0;
    end else begin
      if (redirect || !stall) wb.valid <= wb.m_take;
      if (wb.m_take) wb.pkt <= m_packet;
    end
  end

  logic quiesce;

  // Checkpoint unit answers a rollback request in the same cycle
  logic      force_rollback;
  snapshot_t rollback_target;

  assign ckpt.journal_full = 1'b0;
  assign ckpt.quiesced     = 1'b1;
  assign ckpt.rollback     = ckpt.rollback_req || force_rollback;
  assign ckpt.target       = rollback_target;
  assign ckpt.restore_busy = 1'b0;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // MODEL STATE
  int unsigned errors;
  int unsigned checks;
  int unsigned cycle;
  word_t       model_pc;  // next PC to commit
  word_t       model_mtvec;
  logic        model_enabled;  // M mode with MIE set, or U mode
  logic [63:0] rng_state;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [63:0] seed_of(input string name);
    logic [63:0] hash;
    hash = 64'hcbf2_9ce4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      hash = (hash ^ 64'(name[i])) * 64'h0000_0100_0000_01b3;
    end
    return hash;
  endfunction

  function automatic logic [31:0] next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[63:32];
  endfunction

  task automatic expect_true(input logic condition, input string label);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("FAIL cycle %0d: %s", cycle, label);
    end
  endtask

  // REFERENCE PRIORITY
  // Line 0 first, then the bus error, then the timer.
  function automatic int expected_code(input logic [NUM_IRQ-1:0] lines, input logic [31:0] enables,
                                       input logic meie, input logic bus_error,
                                       input logic timer_pending);
    if (meie) begin
      for (int line = 0; line < NUM_IRQ; line++) begin
        if (lines[line] && enables[line]) return 16 + line;
      end
    end
    if (bus_error) return 48;
    if (timer_pending) return 7;
    return -1;
  endfunction

  function automatic word_t handler_for(input int code, input logic interrupt);
    if (interrupt && model_mtvec[0]) return {model_mtvec[31:2], 2'b00} + 4 * code;
    return {model_mtvec[31:2], 2'b00};
  endfunction

  // PACKETS
  function automatic exec_pkt_t nop_packet(input word_t pc);
    exec_pkt_t packet;
    packet                 = '0;
    packet.pc              = pc;
    packet.npc             = pc + 4;
    packet.instr           = 32'h0000_0013;
    packet.mem_region      = REGION_NONE;
    packet.ctrl.result_src = RES_ALU;
    return packet;
  endfunction

  function automatic exec_pkt_t csr_packet(input word_t pc, input logic [11:0] address,
                                           input csr_op_e op, input word_t operand,
                                           input reg_addr_t rd);
    exec_pkt_t packet;
    reg_addr_t source;
    source                 = (op != CSR_RW && operand == '0) ? 5'd0 : 5'd1;
    packet                 = nop_packet(pc);
    packet.instr           = {address, source, 1'b0, op, rd, 7'b1110011};
    packet.ctrl.csr        = 1'b1;
    packet.ctrl.csr_op     = op;
    packet.ctrl.rs1        = source;
    packet.ctrl.rd         = rd;
    packet.ctrl.rd_we      = (rd != '0);
    packet.ctrl.result_src = RES_CSR;
    packet.rs1_val         = operand;
    return packet;
  endfunction

  // A packet given to load_w enters W at the next step, which moves to just
  // after the edge that takes it (one more edge when a redirect flushes it)
  // and lets the combinational outputs settle
  task automatic load_w(input logic valid, input exec_pkt_t packet);
    m_valid  = valid;
    m_packet = packet;
  endtask

  task automatic step();
    logic flushed;
    do begin
      flushed = m_valid && redirect;
      @(posedge clk);
      #1;
    end while (flushed);
    m_valid = 1'b0;
  endtask

  task automatic present(input logic valid, input exec_pkt_t packet);
    load_w(valid, packet);
    step();
    #1;
  endtask

  task automatic idle();
    present(1'b0, nop_packet(model_pc));
  endtask

  // Commit one instruction that must not stall or trap
  task automatic commit_one(input exec_pkt_t packet, input string label);
    present(1'b1, packet);
    expect_true(trace.commit && !stall, {label, ": commits"});
    if (redirect && packet.ctrl.mret) model_pc = redirect_pc;
    else model_pc = packet.npc;
  endtask

  task automatic csr_write(input logic [11:0] address, input word_t value);
    commit_one(csr_packet(model_pc, address, CSR_RW, value, 5'd0), "CSR write");
  endtask

  task automatic csr_read_check(input logic [11:0] address, input word_t expected,
                                input string label);
    present(1'b1, csr_packet(model_pc, address, CSR_RS, 32'd0, 5'd5));
    expect_true(trace.commit && rf.wen && rf.wdata == expected, label);
    if (rf.wdata != expected) $display("  read %h expected %h", rf.wdata, expected);
    model_pc = model_pc + 4;
  endtask

  task automatic mret();
    exec_pkt_t packet;
    packet           = nop_packet(model_pc);
    packet.instr     = 32'h3020_0073;
    packet.ctrl.mret = 1'b1;
    commit_one(packet, "mret");
  endtask

  // Raise the lines at the start of cycle t and check the trap in t+1,
  // with W holding either nothing or an instruction that waits
  task automatic check_entry(input logic [NUM_IRQ-1:0] lines, input logic [31:0] enables,
                             input logic bus_error, input logic timer_pending,
                             input logic hold_load, input string label);
    int        code;
    exec_pkt_t load;
    word_t     epc;
    code                = expected_code(lines, enables, 1'b1, bus_error, timer_pending);
    if (!model_enabled) code = -1;
    load                = nop_packet(model_pc);
    load.ctrl.load      = 1'b1;
    load.ctrl.rd        = 5'd7;
    load.ctrl.rd_we     = 1'b1;
    load.ctrl.result_src = RES_LOAD;
    load.mem_region     = REGION_AXIMEM;
    epc                 = model_pc;

    load_w(hold_load, load);
    step();
    irq               = lines;
    timer.timer_irq   = timer_pending;
    lsu.w_wait        = hold_load;
    #1;
    expect_true(!redirect && !trace.trap, {label, ": no trap in the cycle the line rises"});
    if (hold_load) expect_true(stall, {label, ": load waits"});

    step();
    #1;
    if (code < 0) begin
      expect_true(!trace.trap && !redirect, {label, ": nothing enabled, no trap"});
    end else begin
      expect_true(trace.trap && redirect && !stall, {label, ": trap one cycle after the line"});
      expect_true(trace.trap_interrupt && trace.trap_cause == {1'b1, 25'd0, 6'(code)},
                  $sformatf("%s: cause %0d, got %h", label, code, trace.trap_cause));
      expect_true(trace.trap_epc == epc, {label, ": mepc is the next PC to commit"});
      expect_true(redirect_pc == handler_for(code, 1'b1),
                  $sformatf("%s: handler %h expected %h", label, redirect_pc, handler_for(code, 1'b1)));
      expect_true(!trace.commit && !lsu.w_commit, {label, ": W does not commit"});
      model_pc = redirect_pc;
    end

    // Drop everything, then check that no second trap follows
    load_w(1'b0, load);
    step();
    irq             = '0;
    timer.timer_irq = 1'b0;
    lsu.w_wait      = 1'b0;
    #1;
    if (code >= 0) expect_true(!trace.trap, {label, ": one trap per event"});
  endtask

  task automatic return_from_handler(input logic bus_error_taken);
    if (bus_error_taken) csr_write(CSR_MBUSERR, 32'h0000_0003);  // clear, keep enabled
    mret();
  endtask

  task automatic reset_all();
    rst_n               = 1'b0;
    quiesce             = 1'b0;
    irq                 = '0;
    m_valid             = 1'b0;
    m_packet            = '0;
    lsu.w_wait          = 1'b0;
    lsu.w_load_data     = '0;
    lsu.w_exc           = '0;
    lsu.dev_ret_valid   = 1'b0;
    lsu.dev_ret_rd      = '0;
    lsu.dev_ret_data    = '0;
    lsu.bus_error_irq   = 1'b0;
    lsu.bus_error_addr  = '0;
    lsu.stores_idle     = 1'b1;
    timer.mtime         = '0;
    timer.timer_irq     = 1'b0;
    force_rollback      = 1'b0;
    rollback_target     = '0;
    model_pc            = RESET_PC;
    model_mtvec         = '0;
    model_enabled       = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic enable_all(input word_t mtvec);
    csr_write(ADDR_MTVEC, mtvec);
    model_mtvec = {mtvec[31:2], 1'b0, mtvec[0]};
    csr_write(CSR_MXIE, 32'hffff_ffff);
    csr_write(ADDR_MIE, MIE_MEIE | MIE_MTIE);
    csr_write(CSR_MBUSERR, 32'h0000_0001);
    csr_write(ADDR_MSTATUS, MSTATUS_MIE | 32'h0000_1800);
    model_enabled = 1'b1;
  endtask

  // DIRECTED
  task automatic directed();
    reset_all();
    csr_read_check(CSR_MHARTID_ADDR, 32'h0000_0003, "mhartid");
    csr_read_check(12'h301, 32'h4010_1104, "misa");
    enable_all(HANDLER_BASE);
    csr_read_check(ADDR_MTVEC, HANDLER_BASE, "mtvec read back");

    for (int line = 0; line < NUM_IRQ; line += 5) begin
      check_entry(32'(1) << line, '1, 1'b0, 1'b0, 1'b0, $sformatf("line %0d", line));
      csr_read_check(ADDR_MCAUSE, 32'h8000_0000 | (16 + line), "mcause after entry");
      return_from_handler(1'b0);
    end

    check_entry(32'h8000_0010, '1, 1'b0, 1'b1, 1'b0, "line 4 over line 31 and timer");
    return_from_handler(1'b0);
    check_entry('0, '1, 1'b0, 1'b1, 1'b1, "timer during an AXI load");
    return_from_handler(1'b0);

    // Bus error: pending bit set by the load-store unit, above the timer
    load_w(1'b0, nop_packet(model_pc));
    step();
    lsu.bus_error_irq  = 1'b1;
    lsu.bus_error_addr = 32'h8000_1234;
    #1;
    expect_true(lsu.bus_error_ack, "bus error acknowledged");
    step();
    lsu.bus_error_irq = 1'b0;
    #1;
    expect_true(trace.trap && trace.trap_cause == 32'h8000_0030, "bus error trap");
    model_pc = redirect_pc;
    csr_read_check(CSR_MBUSERRADDR, 32'h8000_1234, "bus error address");
    return_from_handler(1'b1);

    // Vectored mode
    csr_write(ADDR_MTVEC, HANDLER_BASE | 32'd1);
    model_mtvec = HANDLER_BASE | 32'd1;
    check_entry(32'h0000_0200, '1, 1'b0, 1'b0, 1'b1, "vectored line 9 during a load");
    return_from_handler(1'b0);

    // Globally disabled in M mode: nothing, and WFI still wakes
    csr_write(ADDR_MSTATUS, 32'h0000_1800);
    model_enabled = 1'b0;
    check_entry(32'h0000_0001, '1, 1'b0, 1'b0, 1'b0, "disabled in M mode");
    begin
      exec_pkt_t wfi;
      wfi          = nop_packet(model_pc);
      wfi.instr    = 32'h1050_0073;
      wfi.ctrl.wfi = 1'b1;
      present(1'b1, wfi);
      expect_true(stall && !trace.commit, "WFI waits");
      irq[3] = 1'b1;
      #1;
      expect_true(stall && !trace.commit, "WFI still waits in the cycle the line rises");
      step();
      #1;
      expect_true(trace.commit && !stall, "WFI wakes a cycle after an enabled line with MIE clear");
      model_pc = wfi.npc;
      idle();
      expect_true(!trace.trap, "no trap with MIE clear");
      irq = '0;
    end

    // An instruction that clears MIE in the cycle the line rises wins
    csr_write(ADDR_MSTATUS, MSTATUS_MIE | 32'h0000_1800);
    model_enabled = 1'b1;
    load_w(1'b1, csr_packet(model_pc, ADDR_MSTATUS, CSR_RC, MSTATUS_MIE, 5'd0));
    step();
    irq[0]   = 1'b1;
    #1;
    expect_true(trace.commit, "MIE clear commits");
    model_pc = model_pc + 4;
    idle();
    expect_true(!trace.trap, "no trap after MIE is cleared");
    irq = '0;

    // U mode takes interrupts whatever MIE says
    csr_write(ADDR_MEPC, 32'h1000_2000);
    csr_write(ADDR_MSTATUS, 32'h0000_0000);  // MPP = U, MIE clear
    mret();
    model_enabled = 1'b1;
    expect_true(model_pc == 32'h1000_2000, "mret to U mode");
    check_entry(32'h0001_0000, '1, 1'b0, 1'b0, 1'b0, "U mode with MIE clear");
    expect_true(trace.priv == PRIV_M, "trap enters M mode");
    csr_write(ADDR_MSTATUS, 32'h0000_1888);  // MPIE set, so mret enables
    return_from_handler(1'b0);
    model_enabled = 1'b1;

    // Rollback and interrupt in the same cycle: the trap lands on the target
    load_w(1'b0, nop_packet(model_pc));
    step();
    irq      = 32'h0000_0004;
    #1;
    step();
    force_rollback                  = 1'b1;
    rollback_target                 = '0;
    rollback_target.pc              = 32'h1000_0800;
    rollback_target.priv            = PRIV_M;
    rollback_target.mstatus_mie     = 1'b1;
    rollback_target.mstatus_mpp     = PRIV_M;
    rollback_target.mtvec           = 32'h1000_0c00;
    rollback_target.mie             = MIE_MEIE;
    rollback_target.mxie            = 32'hffff_ffff;
    rollback_target.mbuserr_en      = 1'b1;
    #1;
    expect_true(trace.rollback && trace.trap && redirect, "rollback and trap together");
    expect_true(trace.trap_epc == 32'h1000_0800, "mepc is the rollback target");
    expect_true(redirect_pc == 32'h1000_0c00, "handler from the restored mtvec");
    model_pc    = redirect_pc;
    model_mtvec = 32'h1000_0c00;
    step();
    force_rollback = 1'b0;
    irq            = '0;
    #1;
    expect_true(!trace.trap, "one trap after the rollback");
    csr_read_check(ADDR_MEPC, 32'h1000_0800, "mepc read back");
    return_from_handler(1'b0);
  endtask

  // RANDOM LINES AND ENABLES
  task automatic random_lines(input string seed_name);
    rng_state = seed_of(seed_name);
    reset_all();
    enable_all(HANDLER_BASE | 32'd1);
    for (int round = 0; round < RANDOM_ROUNDS; round++) begin
      logic [31:0] lines;
      logic [31:0] enables;
      logic [31:0] pick;
      int          code;
      lines   = next_random() & next_random();
      enables = next_random() | next_random();
      pick    = next_random();
      csr_write(CSR_MXIE, enables);
      code = expected_code(lines, enables, 1'b1, 1'b0, pick[0]);
      check_entry(lines, enables, 1'b0, pick[0], pick[1], $sformatf("%s round %0d", seed_name,
                                                                       round));
      if (code >= 0) return_from_handler(1'b0);
    end
  endtask

  localparam logic [11:0] CSR_MHARTID_ADDR = 12'hF14;

  // ROLLBACK AND INTERRUPT IN ONE CYCLE
  // The sources rise in cycle t under the enables before the rollback, and
  // the rollback comes in t+1, from W or from the journal. The trap in t+1
  // must follow the target's own enables, cause and mtvec.
  function automatic snapshot_t restore_point(input word_t pc, input logic mie, input logic mpie,
                                              input word_t enables, input word_t mtvec,
                                              input word_t mepc);
    snapshot_t target;
    target              = '0;
    target.pc           = pc;
    target.priv         = PRIV_M;
    target.mstatus_mie  = mie;
    target.mstatus_mpie = mpie;
    target.mstatus_mpp  = PRIV_M;
    target.mtvec        = mtvec;
    target.mepc         = mepc;
    target.mcause       = 32'h8000_0007;
    target.mie          = MIE_MEIE | MIE_MTIE;
    target.mxie         = enables;
    target.mbuserr_en   = 1'b1;
    return target;
  endfunction

  task automatic rollback_trap(input logic from_w, input logic [NUM_IRQ-1:0] lines,
                               input logic timer_pending, input snapshot_t target,
                               input string label);
    int        code;
    word_t     handler;
    exec_pkt_t packet;
    code = expected_code(lines, target.mxie, target.mie[11], 1'b0, target.mie[7] && timer_pending);
    if (!(target.priv == PRIV_U || target.mstatus_mie)) code = -1;
    handler = {target.mtvec[31:2], 2'b00};
    if (code >= 0 && target.mtvec[0]) handler = handler + 4 * code;

    // Cycle t: the sources rise, and the instruction that meets the rollback waits in M
    packet = nop_packet(model_pc);
    if (from_w) packet.rf_uncorr = 1'b1;
    load_w(1'b0, packet);
    step();
    irq             = lines;
    timer.timer_irq = timer_pending;
    rollback_target = target;
    load_w(1'b1, packet);
    #1;
    expect_true(!trace.trap && !redirect, {label, ": nothing in the cycle the sources rise"});

    // Cycle t+1: the rollback
    step();
    force_rollback = !from_w;
    #1;
    expect_true(trace.rollback && redirect && !trace.commit, {label, ": rollback kills W"});
    if (code < 0) begin
      expect_true(!trace.trap, {label, ": no trap under the restored enables"});
      expect_true(redirect_pc == target.pc,
                  $sformatf("%s: refetch from %h, got %h", label, target.pc, redirect_pc));
      model_pc = target.pc;
    end else begin
      expect_true(trace.trap && trace.trap_interrupt, {label, ": trap with the rollback"});
      expect_true(trace.trap_cause == {1'b1, 25'd0, 6'(code)},
                  $sformatf("%s: cause %0d, got %h", label, code, trace.trap_cause));
      expect_true(trace.trap_epc == target.pc, {label, ": mepc is the rollback target"});
      expect_true(redirect_pc == handler,
                  $sformatf("%s: handler %h expected %h", label, handler, redirect_pc));
      model_pc = handler;
    end
    model_mtvec   = target.mtvec;
    model_enabled = (code < 0) && target.mstatus_mie;

    step();
    force_rollback = 1'b0;
    #1;
    expect_true(!trace.trap && !redirect, {label, ": nothing in the cycle after"});
    if (code >= 0) begin
      csr_read_check(ADDR_MEPC, target.pc, {label, ": mepc read back"});
      csr_read_check(ADDR_MCAUSE, 32'h8000_0000 | code, {label, ": mcause read back"});
      csr_read_check(ADDR_MSTATUS, 32'h0000_1800 | (target.mstatus_mie ? 32'h80 : 32'h0),
                     {label, ": MPIE holds the restored MIE"});
    end else begin
      csr_read_check(ADDR_MEPC, target.mepc, {label, ": restored mepc kept"});
      csr_read_check(ADDR_MCAUSE, target.mcause, {label, ": restored mcause kept"});
    end
  endtask

  task automatic rollback_enables();
    snapshot_t target;
    for (int from_w = 0; from_w < 2; from_w++) begin
      string source;
      source = (from_w != 0) ? "W rollback" : "journal rollback";
      reset_all();
      enable_all(HANDLER_BASE);

      // Restored MIE clear with the timer pending: the rollback alone, then
      // the timer trap once the restored handler's mret enables it
      target = restore_point(32'h1000_03a6, 1'b0, 1'b1, '1, HANDLER_BASE, 32'h1000_0202);
      rollback_trap(from_w[0], '0, 1'b1, target, {source, ", MIE restored clear, timer"});
      repeat (3) begin
        idle();
        expect_true(!trace.trap, {source, ": timer waits while MIE is clear"});
      end
      mret();
      expect_true(model_pc == 32'h1000_0202, {source, ": mret to the restored mepc"});
      idle();
      expect_true(trace.trap && trace.trap_cause == 32'h8000_0007 && trace.trap_epc == 32'h1000_0202,
                  {source, ": timer trap after the mret"});
      model_pc = redirect_pc;
      timer.timer_irq = 1'b0;
      return_from_handler(1'b0);

      // Restored MIE set with a line pending, from a handler with MIE clear
      csr_write(ADDR_MSTATUS, 32'h0000_1800);
      model_enabled = 1'b0;
      target = restore_point(32'h1000_0810, 1'b1, 1'b0, '1, 32'h1000_0c01, 32'h0);
      rollback_trap(from_w[0], 32'h0000_0020, 1'b0, target, {source, ", MIE restored set, line 5"});
      irq = '0;
      return_from_handler(1'b0);

      // Another source is the highest enabled one in the restored state
      csr_write(CSR_MXIE, 32'h0000_0008);
      csr_write(ADDR_MSTATUS, 32'h0000_1808);
      model_enabled = 1'b1;
      target = restore_point(32'h1000_0820, 1'b1, 1'b0, 32'h0000_0200, 32'h1000_0d01, 32'h0);
      rollback_trap(from_w[0], 32'h0000_0208, 1'b1, target, {source, ", line 9 over line 3"});
      irq             = '0;
      timer.timer_irq = 1'b0;
      return_from_handler(1'b0);

      // Only the timer is enabled in the restored state
      target = restore_point(32'h1000_0830, 1'b1, 1'b0, '1, 32'h1000_0d01, 32'h0);
      target.mie = MIE_MTIE;
      rollback_trap(from_w[0], 32'h0000_0200, 1'b1, target, {source, ", timer with MEIE restored clear"});
      irq             = '0;
      timer.timer_irq = 1'b0;
      return_from_handler(1'b0);
    end
  endtask

  // An interrupt that rises under quiesce waits, and is taken in the cycle
  // quiesce drops
  task automatic quiesce_wait();
    reset_all();
    enable_all(HANDLER_BASE);
    load_w(1'b1, nop_packet(model_pc));
    step();
    quiesce  = 1'b1;
    irq      = 32'h0000_0010;
    #1;
    repeat (4) begin
      step();
      #1;
      expect_true(!trace.trap && !redirect && !trace.commit && stall, "interrupt waits under quiesce");
    end
    step();
    quiesce = 1'b0;
    #1;
    expect_true(trace.trap && trace.trap_cause == {1'b1, 25'd0, 6'd20} && trace.trap_epc == model_pc,
                "interrupt taken once quiesce drops");
    model_pc = redirect_pc;
    load_w(1'b0, nop_packet(model_pc));
    step();
    irq      = '0;
    #1;
    expect_true(!trace.trap, "one trap after quiesce");
  endtask

  // A wfi whose wake sample meets the first cycle of a park, as when fetch
  // stops while it waits in W, stays in W without a trap but asks for its
  // interval to close. It commits with the trap, mepc after it, in the cycle
  // the park ends.
  task automatic wfi_parked_wake();
    exec_pkt_t wfi;
    reset_all();
    enable_all(HANDLER_BASE);
    wfi          = nop_packet(model_pc);
    wfi.instr    = 32'h1050_0073;
    wfi.ctrl.wfi = 1'b1;
    present(1'b1, wfi);
    expect_true(stall && !trace.commit && ckpt.close_req, "wfi waits and asks for a close");
    irq[2] = 1'b1;
    step();
    quiesce = 1'b1;
    #1;
    expect_true(stall && !trace.commit && !trace.trap && !redirect && ckpt.close_req,
                "wfi held in the cycle its wake sample meets the park");
    repeat (3) begin
      step();
      #1;
      expect_true(stall && !trace.commit && !trace.trap && !redirect, "wfi stays parked");
    end
    quiesce = 1'b0;
    #1;
    expect_true(trace.trap && trace.commit && trace.trap_epc == wfi.npc,
                "wfi commits with the trap in the cycle the park ends");
    model_pc = redirect_pc;
    load_w(1'b0, nop_packet(model_pc));
    step();
    irq = '0;
    #1;
    expect_true(!trace.trap, "one trap after the park");
  endtask

  // mip.MEIP follows the lines masked by mxie, with MIE clear so nothing traps
  task automatic mip_meip();
    reset_all();
    csr_write(CSR_MXIE, 32'h0000_00ff);
    irq = 32'h0000_0100;
    csr_read_check(12'h344, 32'h0000_0000, "MEIP clear for a line outside mxie");
    irq = 32'h0000_0001;
    csr_read_check(12'h344, 32'h0000_0800, "MEIP set for a line inside mxie");
    irq = '0;
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle  = 0;
    directed();
    random_lines("irq-random-lines");
    random_lines("irq-timer-mix");
    quiesce_wait();
    wfi_parked_wake();
    rollback_enables();
    mip_meip();
    if (errors == 0 && checks > 1000) begin
      $display("PASS tb_wb_irq: %0d checks, trap 1 cycle after the line, redirect in that cycle",
               checks);
    end else begin
      $display("FAIL tb_wb_irq: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
