// Commit, stall, exception and PMP write rules of the W stage.
module tb_wb_commit;
  import gs_pkg::*;

  localparam word_t HANDLER = 32'h1000_0400;
  localparam logic [11:0] ADDR_MSTATUS = 12'h300;
  localparam logic [11:0] ADDR_MTVEC = 12'h305;
  localparam logic [11:0] ADDR_MEPC = 12'h341;
  localparam logic [11:0] ADDR_MCAUSE = 12'h342;
  localparam logic [11:0] ADDR_MTVAL = 12'h343;
  localparam logic [11:0] ADDR_PMPCFG0 = 12'h3A0;
  localparam logic [11:0] ADDR_PMPADDR0 = 12'h3B0;
  localparam logic [11:0] ADDR_MINSTRET = 12'hB02;
  localparam logic [11:0] ADDR_MSCRATCH = 12'h340;
  localparam logic [11:0] ADDR_MHARTID = 12'hF14;

  logic clk;
  logic rst_n;

  gs_pipe_if pipe ();
  gs_wb_if wb ();
  gs_rf_if rf ();
  gs_fwd_if fwd ();
  gs_lsu_if lsu ();
  gs_ckpt_if ckpt ();
  gs_timer_if timer ();
  gs_pmp_if pmp ();
  gs_trace_if trace ();

  logic         stall;
  logic         redirect;
  word_t        redirect_pc;
  err_event_t   event_report;
  stage_flags_t tmr_err;
  logic         quiesce;

  gs_writeback u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .hart_id_i    (32'h0000_0001),
      .irq_i        ('0),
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

  // The testbench plays the checkpoint unit
  logic answer_rollback;
  logic journal_rollback;  // rollback from the slot register of the drain

  assign ckpt.rollback     = (ckpt.rollback_req && answer_rollback) || journal_rollback;
  assign ckpt.restore_busy = 1'b0;

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned errors;
  int unsigned checks;
  word_t       model_pc;

  task automatic expect_true(input logic condition, input string label);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("FAIL %s", label);
    end
  endtask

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

  function automatic exec_pkt_t alu_packet(input word_t pc, input reg_addr_t rd,
                                           input word_t value);
    exec_pkt_t packet;
    packet            = nop_packet(pc);
    packet.ctrl.rd    = rd;
    packet.ctrl.rd_we = 1'b1;
    packet.result     = value;
    return packet;
  endfunction

  function automatic exec_pkt_t csr_packet(input word_t pc, input logic [11:0] address,
                                           input csr_op_e op, input reg_addr_t source,
                                           input word_t operand, input reg_addr_t rd);
    exec_pkt_t packet;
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

  // The packet enters W at the next edge without a redirect, and the checks
  // run after it. A flushed packet is offered again.
  task automatic present(input logic valid, input exec_pkt_t packet);
    logic flushed;
    m_valid  = valid;
    m_packet = packet;
    do begin
      flushed = redirect;
      @(posedge clk);
      #1;
    end while (valid && flushed);
    m_valid = 1'b0;
    #1;
  endtask

  // Let a commit decided in mid-cycle take its edge before the next stimulus
  task automatic settle();
    @(posedge clk);
    #1;
  endtask

  task automatic commit_one(input exec_pkt_t packet, input string label);
    present(1'b1, packet);
    expect_true(trace.commit && !stall, {label, ": commits"});
    model_pc = redirect && !trace.trap ? redirect_pc : packet.npc;
  endtask

  task automatic csr_write(input logic [11:0] address, input word_t value);
    commit_one(csr_packet(model_pc, address, CSR_RW, 5'd1, value, 5'd0), "CSR write");
  endtask

  task automatic csr_expect(input logic [11:0] address, input word_t expected, input string label);
    present(1'b1, csr_packet(model_pc, address, CSR_RS, 5'd0, 32'd0, 5'd6));
    expect_true(trace.commit && rf.wen && rf.waddr == 5'd6 && rf.wdata == expected, $sformatf(
                "%s: read %h expected %h", label, rf.wdata, expected));
    model_pc = model_pc + 4;
  endtask

  // Check one exception and return to the next instruction
  task automatic expect_trap(input exec_pkt_t packet, input exc_cause_e cause, input word_t tval,
                             input string label);
    present(1'b1, packet);
    expect_true(trace.trap && !trace.trap_interrupt && redirect && !trace.commit && !stall, {
                label, ": traps"});
    expect_true(trace.trap_cause == 32'(cause), $sformatf(
                "%s: cause %h expected %0d", label, trace.trap_cause, cause));
    expect_true(trace.trap_tval == tval, $sformatf(
                "%s: tval %h expected %h", label, trace.trap_tval, tval));
    expect_true(trace.trap_epc == packet.pc && redirect_pc == HANDLER, {label, ": epc, handler"});
    model_pc = HANDLER;
  endtask

  task automatic reset_all();
    rst_n              = 1'b0;
    quiesce            = 1'b0;
    m_valid            = 1'b0;
    m_packet           = '0;
    lsu.w_wait         = 1'b0;
    lsu.w_load_data    = '0;
    lsu.w_exc          = '0;
    lsu.dev_ret_valid  = 1'b0;
    lsu.dev_ret_rd     = '0;
    lsu.dev_ret_data   = '0;
    lsu.bus_error_irq  = 1'b0;
    lsu.bus_error_addr = '0;
    lsu.stores_idle    = 1'b1;
    ckpt.journal_full  = 1'b0;
    ckpt.quiesced      = 1'b1;
    ckpt.target        = '0;
    answer_rollback    = 1'b1;
    journal_rollback   = 1'b0;
    timer.mtime        = 64'd1234;
    timer.timer_irq    = 1'b0;
    model_pc           = RESET_PC;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // CASES
  // ---------------------------------------------------------------------------
  task automatic basic_commit();
    exec_pkt_t packet;
    packet = alu_packet(model_pc, 5'd3, 32'hcafe_0001);
    commit_one(packet, "ALU");
    expect_true(rf.wen && rf.waddr == 5'd3 && rf.wdata == 32'hcafe_0001, "ALU writes rd");
    expect_true(ckpt.commit && ckpt.commit_rd_we && ckpt.commit_rd_data == 32'hcafe_0001,
                "ALU reaches the journal");
    expect_true(fwd.w.valid && fwd.w.ready && fwd.w.value == 32'hcafe_0001, "ALU forwards");

    packet = alu_packet(model_pc, 5'd0, 32'h1);
    commit_one(packet, "write to x0");
    expect_true(!rf.wen && !ckpt.commit_rd_we, "x0 is never written");

    csr_expect(ADDR_MHARTID, 32'h1, "mhartid");
    csr_expect(12'hC01, 32'd1234, "time");
    csr_expect(ADDR_MINSTRET, 32'd4, "minstret counts commits");
    csr_write(ADDR_MTVEC, HANDLER);
  endtask

  // Unimplemented counters and events read zero in M mode and ignore writes
  task automatic counter_views();
    logic [11:0] addresses[6];
    addresses = '{12'hB03, 12'hB1F, 12'hB83, 12'hB9F, 12'h323, 12'h33F};
    foreach (addresses[i]) begin
      csr_write(addresses[i], 32'h5A5A_0001);
      csr_expect(addresses[i], 32'd0, $sformatf("counter view %h", addresses[i]));
    end
  endtask

  task automatic stall_rules();
    exec_pkt_t packet;

    // AXI memory load waits for its data, then returns it
    packet                 = alu_packet(model_pc, 5'd8, 32'h0);
    packet.ctrl.load       = 1'b1;
    packet.ctrl.result_src = RES_LOAD;
    packet.mem_region      = REGION_AXIMEM;
    lsu.w_wait             = 1'b1;
    present(1'b1, packet);
    expect_true(stall && !trace.commit && !lsu.w_commit, "AXI load waits");
    expect_true(fwd.w.valid && !fwd.w.ready, "AXI load not ready while waiting");
    lsu.w_wait      = 1'b0;
    lsu.w_load_data = 32'h5555_aaaa;
    #1;
    expect_true(trace.commit && lsu.w_commit && rf.wdata == 32'h5555_aaaa, "AXI load data");
    model_pc = packet.npc;
    settle();

    // Full journal
    ckpt.journal_full = 1'b1;
    present(1'b1, alu_packet(model_pc, 5'd9, 32'h9));
    expect_true(stall && !trace.commit, "journal full stalls");
    ckpt.journal_full = 1'b0;
    #1;
    expect_true(trace.commit, "journal drained");
    model_pc = model_pc + 4;
    settle();

    // Device return takes the write port for one cycle
    lsu.dev_ret_valid = 1'b1;
    lsu.dev_ret_rd    = 5'd12;
    lsu.dev_ret_data  = 32'h0bad_cafe;
    present(1'b1, alu_packet(model_pc, 5'd13, 32'h13));
    expect_true(stall && rf.wen && rf.waddr == 5'd12 && rf.wdata == 32'h0bad_cafe,
                "device return wins the port");
    lsu.dev_ret_valid = 1'b0;
    #1;
    expect_true(trace.commit && rf.waddr == 5'd13, "commit after the device return");
    model_pc = model_pc + 4;
    settle();

    // Device load waits for quiesced, closes its interval, writes no register
    packet                 = alu_packet(model_pc, 5'd14, 32'h0);
    packet.ctrl.load       = 1'b1;
    packet.ctrl.result_src = RES_LOAD;
    packet.mem_region      = REGION_AXIDEV;
    ckpt.quiesced          = 1'b0;
    present(1'b1, packet);
    expect_true(stall && ckpt.close_req && !lsu.w_commit, "device load waits for quiesced");
    expect_true(fwd.w.valid && !fwd.w.ready, "device load never forwards");
    ckpt.quiesced = 1'b1;
    #1;
    expect_true(
        trace.commit && lsu.w_commit && ckpt.commit_dev_load && ckpt.commit_close
                && ckpt.commit_dev_rd == 5'd14 && !rf.wen && !ckpt.commit_rd_we,
        "device load issues at commit");
    model_pc = packet.npc;
    settle();

    // Fence waits for the stores
    packet            = nop_packet(model_pc);
    packet.ctrl.fence = 1'b1;
    lsu.stores_idle   = 1'b0;
    present(1'b1, packet);
    expect_true(stall && ckpt.close_req, "fence waits for stores");
    lsu.stores_idle = 1'b1;
    #1;
    expect_true(trace.commit && !redirect, "fence commits");
    model_pc = packet.npc;
    settle();

    // fence.i refetches the next instruction
    packet              = nop_packet(model_pc);
    packet.ctrl.fence_i = 1'b1;
    present(1'b1, packet);
    expect_true(trace.commit && redirect && redirect_pc == packet.npc, "fence.i refetches");
    model_pc = packet.npc;
  endtask

  task automatic exceptions();
    exec_pkt_t packet;

    packet            = nop_packet(model_pc);
    packet.exc        = '{valid: 1'b1, cause: EXC_INSTR_ACCESS, tval: model_pc};
    packet.ctrl.ecall = 1'b1;
    expect_trap(packet, EXC_INSTR_ACCESS, packet.pc, "fetch fault over ecall");
    csr_expect(ADDR_MCAUSE, 32'd1, "mcause fetch fault");

    packet            = nop_packet(model_pc);
    packet.itcm_fatal = 1'b1;
    expect_trap(packet, EXC_INSTR_ACCESS, packet.pc, "uncorrectable ITCM word");

    // The load-store unit may leave an old fault on w_exc, which ecall ignores
    packet            = nop_packet(model_pc);
    packet.ctrl.ecall = 1'b1;
    lsu.w_exc         = '{valid: 1'b0, cause: EXC_LOAD_ACCESS, tval: 32'h4000_0104};
    expect_trap(packet, EXC_ECALL_M, 32'd0, "ecall in M mode");
    csr_expect(ADDR_MEPC, HANDLER, "mepc of ecall");
    csr_expect(ADDR_MTVAL, 32'd0, "mtval of ecall");
    lsu.w_exc          = '0;

    packet             = nop_packet(model_pc);
    packet.compressed  = 1'b1;
    packet.parcel      = 16'h9002;
    packet.npc         = packet.pc + 2;
    packet.ctrl.ebreak = 1'b1;
    expect_trap(packet, EXC_BREAKPOINT, packet.pc, "c.ebreak");

    // Write to a read-only CSR and an unknown address
    expect_trap(csr_packet(model_pc, ADDR_MHARTID, CSR_RW, 5'd2, 32'd0, 5'd1), EXC_ILLEGAL, {
                ADDR_MHARTID, 5'd2, 1'b0, CSR_RW, 5'd1, 7'b1110011}, "write to mhartid");
    expect_trap(csr_packet(model_pc, 12'h7FF, CSR_RS, 5'd0, 32'd0, 5'd1), EXC_ILLEGAL, {
                12'h7FF, 5'd0, 1'b0, CSR_RS, 5'd1, 7'b1110011}, "unknown CSR");
    csr_expect(ADDR_MTVAL, {12'h7FF, 5'd0, 1'b0, CSR_RS, 5'd1, 7'b1110011}, "mtval holds bits");

    // Misaligned store recorded by M
    packet            = nop_packet(model_pc);
    packet.ctrl.store = 1'b1;
    packet.mem_addr   = 32'h2000_0003;
    packet.exc        = '{valid: 1'b1, cause: EXC_STORE_MISALIGNED, tval: 32'h2000_0003};
    expect_trap(packet, EXC_STORE_MISALIGNED, 32'h2000_0003, "misaligned store");
    expect_true(!lsu.w_commit, "faulting store does not enter the buffer");

    // AXI error on a memory load once its response is in
    packet                 = alu_packet(model_pc, 5'd8, 32'h0);
    packet.ctrl.load       = 1'b1;
    packet.ctrl.result_src = RES_LOAD;
    packet.mem_region      = REGION_AXIMEM;
    packet.mem_addr        = 32'h4000_0100;
    lsu.w_exc              = '{valid: 1'b1, cause: EXC_LOAD_ACCESS, tval: 32'h4000_0100};
    expect_trap(packet, EXC_LOAD_ACCESS, 32'h4000_0100, "AXI load error");
    settle();
    lsu.w_exc = '0;
  endtask

  task automatic privilege();
    exec_pkt_t packet;

    // Drop to U mode, then check CSR and mret privilege
    csr_write(ADDR_MEPC, 32'h1000_2000);
    csr_write(ADDR_MSTATUS, 32'h0000_0000);
    packet           = nop_packet(model_pc);
    packet.ctrl.mret = 1'b1;
    present(1'b1, packet);
    expect_true(trace.commit && redirect && redirect_pc == 32'h1000_2000, "mret");
    model_pc = 32'h1000_2000;
    present(1'b0, nop_packet(model_pc));
    expect_true(pmp.fetch_priv == PRIV_U && pmp.data_priv == PRIV_U, "U mode after mret");

    expect_trap(csr_packet(model_pc, ADDR_MSTATUS, CSR_RS, 5'd0, 32'd0, 5'd1), EXC_ILLEGAL, {
                ADDR_MSTATUS, 5'd0, 1'b0, CSR_RS, 5'd1, 7'b1110011}, "mstatus from U mode");
    csr_expect(ADDR_MCAUSE, 32'd2, "back in M mode");

    packet            = nop_packet(model_pc);
    packet.ctrl.ecall = 1'b1;
    csr_write(ADDR_MEPC, 32'h1000_3000);
    commit_one(packet_mret(), "mret again");
    packet.pc  = model_pc;
    packet.npc = model_pc + 4;
    expect_trap(packet, EXC_ECALL_U, 32'd0, "ecall in U mode");

    // MPRV with MPP = U moves data accesses to U and refetches
    present(1'b1, csr_packet(model_pc, ADDR_MSTATUS, CSR_RW, 5'd1, 32'h0002_0000, 5'd0));
    expect_true(trace.commit && redirect && redirect_pc == model_pc + 4, "MPRV write refetches");
    model_pc = model_pc + 4;
    present(1'b0, nop_packet(model_pc));
    expect_true(pmp.data_priv == PRIV_U && pmp.fetch_priv == PRIV_M, "MPRV data privilege");
    csr_write(ADDR_MSTATUS, 32'h0000_1800);
  endtask

  function automatic exec_pkt_t packet_mret();
    exec_pkt_t packet;
    packet           = nop_packet(model_pc);
    packet.ctrl.mret = 1'b1;
    return packet;
  endfunction

  task automatic pmp_write();
    exec_pkt_t packet;

    // First write: takes effect once quiesced returns, with a refetch
    packet = csr_packet(model_pc, ADDR_PMPADDR0, CSR_RW, 5'd1, 32'h0400_0000, 5'd0);
    present(1'b1, packet);
    expect_true(trace.commit && ckpt.commit_close && !redirect, "pmpaddr0 write commits");
    model_pc = packet.npc;
    settle();
    ckpt.quiesced = 1'b0;
    present(1'b0, nop_packet(model_pc));
    expect_true(!redirect && pmp.addr[0] == 32'd0, "pmpaddr0 pending");
    present(1'b0, nop_packet(model_pc));
    ckpt.quiesced = 1'b1;
    #1;
    expect_true(redirect && redirect_pc == model_pc, "pmpaddr0 applied with W empty");
    settle();
    expect_true(pmp.addr[0] == 32'h0400_0000 && !redirect, "pmpaddr0 in effect");

    // The write waits for quiesced and returns the old value
    ckpt.quiesced = 1'b0;
    packet = csr_packet(model_pc, ADDR_PMPCFG0, CSR_RW, 5'd1, 32'h0000_000b, 5'd7);
    present(1'b1, packet);
    expect_true(stall && ckpt.close_req, "PMP write waits for quiesced");
    ckpt.quiesced = 1'b1;
    #1;
    expect_true(trace.commit && ckpt.commit_close && rf.wdata == 32'd0 && !redirect,
                "PMP write commits with close");
    model_pc = packet.npc;
    settle();
    ckpt.quiesced = 1'b0;

    // Younger instructions wait until the interval has committed
    present(1'b1, alu_packet(model_pc, 5'd1, 32'd1));
    expect_true(stall && !trace.commit && pmp.cfg[0] == 8'h00, "younger waits");
    present(1'b1, alu_packet(model_pc, 5'd1, 32'd1));
    expect_true(stall && pmp.cfg[0] == 8'h00, "still waiting");
    ckpt.quiesced = 1'b1;
    #1;
    expect_true(redirect && redirect_pc == model_pc && !trace.commit && !stall,
                "applied, younger refetched");
    settle();
    expect_true(pmp.cfg[0] == 8'h0b && pmp.addr[0] == 32'h0400_0000, "new value in effect");
    present(1'b1, alu_packet(model_pc, 5'd1, 32'd1));
    expect_true(trace.commit, "refetched instruction commits");
    model_pc = model_pc + 4;
    settle();

    // A rollback before the interval commits drops the write
    ckpt.target       = '0;
    ckpt.target.pc    = 32'h1000_0040;
    ckpt.target.priv  = PRIV_M;
    ckpt.target.mtvec = HANDLER;
    packet            = csr_packet(model_pc, ADDR_PMPADDR0, CSR_RW, 5'd1, 32'h0800_0000, 5'd0);
    present(1'b1, packet);
    expect_true(trace.commit, "second PMP write commits");
    model_pc = packet.npc;
    settle();
    ckpt.quiesced    = 1'b0;
    answer_rollback  = 1'b0;
    packet           = alu_packet(model_pc, 5'd2, 32'd2);
    packet.rf_uncorr = 1'b1;
    present(1'b1, packet);
    expect_true(stall && ckpt.rollback_req && !trace.commit, "rollback requested and held");
    answer_rollback = 1'b1;
    #1;
    expect_true(trace.rollback && redirect && redirect_pc == 32'h1000_0040 && !trace.commit,
                "rollback redirects to the target");
    expect_true(
        event_report.valid && event_report.err_class == ERR_ROLLED_BACK
                && event_report.unit == UNIT_DECODE && event_report.addr == packet.pc,
        "register file rollback reported under decode with its PC");
    model_pc = 32'h1000_0040;
    settle();
    ckpt.quiesced = 1'b1;
    present(1'b0, nop_packet(model_pc));
    expect_true(!redirect && pmp.addr[0] == 32'h0400_0000, "dropped write never applies");
    present(1'b1, alu_packet(model_pc, 5'd1, 32'd1));
    expect_true(trace.commit && trace.pc == 32'h1000_0040, "commits resume at the target");
    model_pc = model_pc + 4;
    settle();
  endtask

  // W holds under quiesce: no commit, no exception trap, no store or device
  // issue. A rollback still goes ahead and is reported under the LSU for DTCM
  // load data.
  task automatic quiesce_hold();
    exec_pkt_t packet;
    ckpt.quiesced = 1'b1;
    quiesce       = 1'b1;
    packet        = alu_packet(model_pc, 5'd4, 32'h4444_0004);
    present(1'b1, packet);
    expect_true(stall && !trace.commit && !ckpt.commit && !rf.wen && !redirect,
                "quiesce holds an ALU instruction");
    settle();
    expect_true(stall && !trace.commit, "still held a cycle later");
    quiesce = 1'b0;
    #1;
    expect_true(trace.commit && rf.wen && rf.waddr == 5'd4, "commits once quiesce drops");
    model_pc = packet.npc;
    settle();

    packet            = alu_packet(model_pc, 5'd5, 32'h0);
    packet.ctrl.store = 1'b1;
    packet.mem_region = REGION_AXIDEV;
    quiesce           = 1'b1;
    present(1'b1, packet);
    expect_true(stall && !lsu.w_commit && !ckpt.commit, "device store held");
    quiesce = 1'b0;
    #1;
    expect_true(lsu.w_commit && ckpt.commit && ckpt.commit_close, "device store commits after");
    model_pc = packet.npc;
    settle();

    packet              = alu_packet(model_pc, 5'd0, 32'h0);
    packet.ctrl.illegal = 1'b1;
    quiesce             = 1'b1;
    present(1'b1, packet);
    expect_true(stall && !trace.trap && !redirect, "exception waits under quiesce");
    quiesce = 1'b0;
    #1;
    expect_true(trace.trap && redirect && redirect_pc == HANDLER, "exception taken after");
    model_pc = HANDLER;
    settle();

    ckpt.target        = '0;
    ckpt.target.pc     = 32'h1000_0080;
    ckpt.target.priv   = PRIV_M;
    ckpt.target.mtvec  = HANDLER;
    packet             = alu_packet(model_pc, 5'd6, 32'h0);
    packet.ctrl.load   = 1'b1;
    packet.mem_region  = REGION_DTCM;
    packet.mem_addr    = 32'h2000_0124;
    packet.dtcm_uncorr = 1'b1;
    quiesce            = 1'b1;
    present(1'b1, packet);
    expect_true(trace.rollback && redirect && redirect_pc == 32'h1000_0080 && !trace.commit,
                "rollback goes ahead under quiesce");
    expect_true(
        event_report.valid && event_report.err_class == ERR_ROLLED_BACK
                && event_report.unit == UNIT_LSU && event_report.addr == 32'h2000_0124,
        "DTCM rollback reported under the LSU with the load address");
    model_pc = 32'h1000_0080;
    settle();
    quiesce = 1'b0;
    present(1'b0, nop_packet(model_pc));
    expect_true(!event_report.valid, "one report per rollback");
  endtask

  // ROLLBACK SOURCES
  // A journal rollback comes from a register of the checkpoint unit and can
  // meet an instruction that is about to commit. The target is whatever the
  // checkpoint unit shows in the rollback cycle, which is the interval that
  // commits in that very cycle when W requests at its end entry. A device
  // return in a rollback cycle still writes the register file, because the
  // restore copy skips that register.
  function automatic snapshot_t target_at(input word_t pc, input word_t scratch);
    snapshot_t value;
    value          = '0;
    value.pc       = pc;
    value.priv     = PRIV_M;
    value.mtvec    = HANDLER;
    value.mscratch = scratch;
    return value;
  endfunction

  task automatic rollback_sources();
    exec_pkt_t packet;

    // Decode-ahead rollback from the journal kills a ready commit
    ckpt.target = target_at(32'h1000_0100, 32'h5a5a_0001);
    packet = alu_packet(model_pc, 5'd8, 32'h0808_0808);
    m_valid = 1'b1;
    m_packet = packet;
    @(posedge clk);
    #1;
    m_valid = 1'b0;
    journal_rollback = 1'b1;
    #1;
    expect_true(trace.rollback && redirect && redirect_pc == 32'h1000_0100,
                "journal rollback redirects to the target");
    expect_true(!trace.commit && !ckpt.commit && !rf.wen && !lsu.w_commit,
                "journal rollback kills the instruction ready to commit");
    expect_true(!event_report.valid, "journal rollback not reported by writeback");
    model_pc = 32'h1000_0100;
    settle();
    journal_rollback = 1'b0;
    #1;
    csr_expect(ADDR_MSCRATCH, 32'h5a5a_0001, "journal rollback restores the target CSRs");

    // W request in the cycle the closed interval commits: the target shown
    // in that cycle is taken
    packet = alu_packet(model_pc, 5'd9, 32'h0909_0909);
    packet.rf_uncorr = 1'b1;
    ckpt.target = target_at(32'h1000_0140, 32'h5a5a_0002);
    present(1'b1, packet);
    expect_true(
        trace.rollback && redirect_pc == 32'h1000_0140 && trace.rollback_pc == 32'h1000_0140,
        "request at an end entry takes the interval committing now");
    model_pc = 32'h1000_0140;
    settle();
    ckpt.target = target_at(32'h1000_0180, 32'h5a5a_0003);
    csr_expect(ADDR_MSCRATCH, 32'h5a5a_0002, "target of the rollback cycle restored");

    // W request in the cycle after: the new target is taken
    packet = alu_packet(model_pc, 5'd9, 32'h0909_0909);
    packet.rf_uncorr = 1'b1;
    present(1'b1, packet);
    expect_true(trace.rollback && redirect_pc == 32'h1000_0180,
                "request after the release takes the committed interval");
    model_pc = 32'h1000_0180;
    settle();
    csr_expect(ADDR_MSCRATCH, 32'h5a5a_0003, "committed target restored");

    // Device load data returning in a rollback cycle is still written
    packet = alu_packet(model_pc, 5'd10, 32'h0a0a_0a0a);
    packet.rf_uncorr = 1'b1;
    ckpt.target = target_at(32'h1000_01c0, 32'h5a5a_0004);
    m_valid = 1'b1;
    m_packet = packet;
    @(posedge clk);
    #1;
    m_valid = 1'b0;
    lsu.dev_ret_valid = 1'b1;
    lsu.dev_ret_rd = 5'd11;
    lsu.dev_ret_data = 32'hd00d_0011;
    #1;
    expect_true(trace.rollback && rf.wen && rf.waddr == 5'd11 && rf.wdata == 32'hd00d_0011,
                "device return in the rollback cycle writes the register file");
    model_pc = 32'h1000_01c0;
    settle();
    lsu.dev_ret_valid = 1'b0;
    #1;
    present(1'b1, alu_packet(model_pc, 5'd1, 32'd1));
    expect_true(trace.commit && trace.pc == 32'h1000_01c0, "commits resume at the target");
    model_pc = model_pc + 4;
    settle();
  endtask

  initial begin
    errors = 0;
    checks = 0;
    reset_all();
    basic_commit();
    counter_views();
    stall_rules();
    exceptions();
    privilege();
    pmp_write();
    quiesce_hold();
    rollback_sources();
    if (errors == 0 && checks > 50) begin
      $display("PASS tb_wb_commit: %0d checks", checks);
    end else begin
      $display("FAIL tb_wb_commit: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
