// Stage W: commit, traps, interrupts and rollback entry.
module gs_writeback (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                 [               31:0] hart_id_i,
    input  logic                 [gs_pkg::NUM_IRQ-1:0] irq_i,
    input  logic                                       quiesce_i,      // hold W: no commit, no trap
           gs_pipe_if.stage                            pipe,
           gs_wb_if.writeback                          wb,
           gs_rf_if.writer                             rf,
           gs_fwd_if.writeback                         fwd,
           gs_lsu_if.writeback                         lsu,
           gs_ckpt_if.writeback                        ckpt,
           gs_timer_if.csr                             timer,
           gs_pmp_if.csr                               pmp,
           gs_trace_if.source                          trace,
    output logic                                       stall_o,
    output logic                                       redirect_o,
    output gs_pkg::word_t                              redirect_pc_o,
    output gs_pkg::err_event_t                         event_o,
    output gs_pkg::stage_flags_t                       tmr_err_o
);
  import gs_pkg::*;

  localparam int unsigned CAUSE_CODE_W = 6;

  // ---------------------------------------------------------------------------
  // INSTRUCTION ENTERING W
  // ---------------------------------------------------------------------------
  // Everything that depends only on the instruction is decoded from the packet
  // leaving M and loaded beside the M-to-W register under the same rules, so
  // the commit, stall and redirect decisions in W start from flops and the
  // late inputs of the cycle meet them only at the end of the cone.
  typedef struct packed {
    logic        memory;         // load or store
    logic        axi_load;
    logic        device_load;
    logic        device_store;
    logic        writes_rd;      // not x0, and not a device load
    logic        forwards;       // rd_we to a register other than x0
    logic        uncorr;
    logic        illegal;        // illegal instruction, CSR access or mret
    logic        early_exc;      // every exception but the AXI load fault
    logic        needs_quiesce;  // device load, PMP write or fence
    logic        pmp_write;
    logic        redirect_kind;  // mret, fence.i or a refetching CSR write
    logic        fence;
    logic        wfi;
    logic        mret;
    logic        csr;
    logic        csr_write;
    logic [11:0] csr_addr;
    csr_op_e     csr_op;
    word_t       csr_operand;
  } w_flags_t;

  /* verilator lint_off UNUSEDSIGNAL */
  exec_pkt_t m_pkt;
  ctrl_t     m_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      m_device_access;
  logic      m_fetch_fault;
  logic      m_csr_illegal;
  logic      m_csr_side_effect;
  logic      m_csr_refetch;
  priv_e     priv;
  w_flags_t  flags_d;
  w_flags_t  flags;
  logic      live;
  logic      live_err;
  logic      flags_err;

  assign m_pkt           = wb.m_pkt;
  assign m_ctrl          = m_pkt.ctrl;
  assign m_device_access = region_is_device(m_pkt.mem_region);
  assign m_fetch_fault   = m_pkt.itcm_fatal || (m_pkt.exc.valid && m_pkt.exc.cause == EXC_INSTR_ACCESS);

  always_comb begin
    flags_d              = '0;
    flags_d.memory       = m_ctrl.load || m_ctrl.store;
    flags_d.axi_load     = m_ctrl.load && (m_pkt.mem_region == REGION_AXIMEM);
    flags_d.device_load  = m_ctrl.load && m_device_access;
    flags_d.device_store = m_ctrl.store && m_device_access;
    flags_d.forwards     = m_ctrl.rd_we && (m_ctrl.rd != '0);
    flags_d.writes_rd    = flags_d.forwards && !flags_d.device_load;
    flags_d.uncorr       = m_pkt.rf_uncorr || m_pkt.dtcm_uncorr;
    flags_d.fence        = m_ctrl.fence;
    flags_d.wfi          = m_ctrl.wfi;
    flags_d.mret         = m_ctrl.mret;
    flags_d.csr          = m_ctrl.csr;

    // CSRRS and CSRRC with a zero source only read
    flags_d.csr_write    = m_ctrl.csr && ((m_ctrl.csr_op == CSR_RW) || (m_ctrl.rs1 != '0));
    flags_d.csr_addr     = m_pkt.instr[31:20];
    flags_d.csr_op       = m_ctrl.csr_op;
    flags_d.csr_operand  = m_ctrl.csr_imm ? {27'd0, m_ctrl.rs1} : m_pkt.rs1_val;

    // The mode only changes with a redirect, which flushes M
    flags_d.illegal       = m_ctrl.illegal || (m_ctrl.csr && m_csr_illegal)
        || (m_ctrl.mret && priv != PRIV_M);
    flags_d.early_exc     = m_fetch_fault || m_pkt.exc.valid || flags_d.illegal || m_ctrl.ecall
        || m_ctrl.ebreak;
    flags_d.pmp_write     = m_ctrl.csr && m_csr_side_effect;
    flags_d.needs_quiesce = flags_d.device_load || flags_d.pmp_write || m_ctrl.fence;
    flags_d.redirect_kind = m_ctrl.mret || m_ctrl.fence_i || (m_ctrl.csr && m_csr_refetch);
  end

  // The valid bit and the flags it gates most often
  typedef struct packed {
    logic live;
    logic ready;        // no exception known yet and no uncorrectable flag
    logic exc_ready;    // an exception known before W and no uncorrectable flag
    logic load_ready;   // AXI memory load without an uncorrectable flag
  } w_live_t;

  w_live_t live_d;
  w_live_t live_q;

  always_comb begin
    live_d            = '0;
    live_d.live       = wb.m_take;
    live_d.ready      = wb.m_take && !flags_d.early_exc && !flags_d.uncorr;
    live_d.exc_ready  = wb.m_take && flags_d.early_exc && !flags_d.uncorr;
    live_d.load_ready = wb.m_take && flags_d.axi_load && !flags_d.uncorr;
  end

  gs_tmr_reg #(
      .WIDTH($bits(w_live_t))
  ) u_live_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (pipe.flush || !pipe.hold_w),
      .d_i   (live_d),
      .q_o   (live_q),
      .err_o (live_err)
  );

  assign live = live_q.live;

  gs_tmr_reg #(
      .WIDTH($bits(w_flags_t))
  ) u_flags_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (wb.m_take),
      .d_i   (flags_d),
      .q_o   (flags),
      .err_o (flags_err)
  );

  // ---------------------------------------------------------------------------
  // INSTRUCTION IN W
  // ---------------------------------------------------------------------------
  // The packet still supplies the data: PC, result, addresses and the trace
  /* verilator lint_off UNUSEDSIGNAL */
  exec_pkt_t pkt;
  ctrl_t     ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      device_load;
  logic      device_store;
  logic      axi_load;
  logic      uncorr;
  logic      writes_rd;

  assign pkt          = wb.pkt;
  assign ctrl         = pkt.ctrl;
  assign device_load  = flags.device_load;
  assign device_store = flags.device_store;
  assign axi_load     = flags.axi_load;
  assign uncorr       = flags.uncorr;
  assign writes_rd    = flags.writes_rd;

  // ---------------------------------------------------------------------------
  // CSR FILE
  // ---------------------------------------------------------------------------
  word_t                        csr_read_data;
  word_t                        mepc;
  word_t                        trap_vector;
  logic                         restore_valid;
  logic      [CAUSE_CODE_W-1:0] restore_code;
  word_t                        restore_vector;
  snapshot_t                    csr_state;
  logic                         irq_valid;
  logic      [CAUSE_CODE_W-1:0] irq_code;
  logic                         wake;
  logic                         pmp_pending;
  logic                         pmp_apply;
  logic                         csr_err;

  logic                         commit;
  logic                         trap;
  logic                         trap_interrupt;
  logic      [CAUSE_CODE_W-1:0] trap_code;
  word_t                        trap_epc;
  word_t                        trap_tval;
  word_t                        arch_pc_q;
  word_t                        arch_pc;
  logic                         restore_irq;  // interrupt taken on top of a rollback
  logic                         irq_taken;
  logic                         wfi_wakes;    // a wfi commits with the interrupt trap

  gs_csr u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .hart_id_i         (hart_id_i),
      .irq_i             (irq_i),
      .timer             (timer),
      .pmp               (pmp),
      .bus_error_irq_i   (lsu.bus_error_irq),
      .bus_error_addr_i  (lsu.bus_error_addr),
      .bus_error_ack_o   (lsu.bus_error_ack),
      .access_addr_i     (flags.csr_addr),
      .access_op_i       (flags.csr_op),
      .access_operand_i  (flags.csr_operand),
      .access_write_i    (flags.csr_write),
      .access_commit_i   (commit && flags.csr),
      .read_data_o       (csr_read_data),
      .next_addr_i       (m_pkt.instr[31:20]),
      .next_op_i         (m_ctrl.csr_op),
      .next_operand_i    (flags_d.csr_operand),
      .next_write_i      (flags_d.csr_write),
      .next_illegal_o    (m_csr_illegal),
      .next_side_effect_o(m_csr_side_effect),
      .next_refetch_o    (m_csr_refetch),
      .retire_i          (commit),
      .mret_i            (commit && flags.mret),
      .trap_i            (trap),
      .trap_interrupt_i  (trap_interrupt),
      .trap_code_i       (trap_code),
      .trap_epc_i        (trap_epc),
      .trap_tval_i       (trap_tval),
      .rollback_i        (ckpt.rollback),
      .target_i          (ckpt.target),
      .quiesced_i        (ckpt.quiesced),
      .priv_o            (priv),
      .mepc_o            (mepc),
      .trap_vector_o     (trap_vector),
      .restore_irq_o     (restore_valid),
      .restore_code_o    (restore_code),
      .restore_vector_o  (restore_vector),
      .state_o           (csr_state),
      .irq_valid_o       (irq_valid),
      .irq_code_o        (irq_code),
      .wake_o            (wake),
      .pmp_pending_o     (pmp_pending),
      .pmp_apply_o       (pmp_apply),
      .tmr_err_o         (csr_err)
  );

  // ---------------------------------------------------------------------------
  // EXCEPTIONS
  // ---------------------------------------------------------------------------
  // Fetch faults first, then what decode and M recorded in program order,
  // then the faults found here, then the AXI load response. Only the last
  // depends on an input of this cycle.
  logic       early_exception;
  logic       load_fault;
  logic       exception;
  exc_cause_e exc_cause;
  word_t      exc_tval;
  logic       fetch_fault;
  logic       illegal_here;

  assign fetch_fault     = pkt.itcm_fatal || (pkt.exc.valid && pkt.exc.cause == EXC_INSTR_ACCESS);
  assign illegal_here    = flags.illegal;
  assign early_exception = flags.early_exc;
  assign load_fault      = axi_load && !lsu.w_wait && lsu.w_exc.valid;
  assign exception       = early_exception || load_fault;

  // Without an earlier cause the exception can only be the load fault
  always_comb begin
    exc_cause = lsu.w_exc.cause;
    exc_tval  = lsu.w_exc.tval;
    if (fetch_fault) begin
      exc_cause = EXC_INSTR_ACCESS;
      exc_tval  = pkt.exc.valid ? pkt.exc.tval : pkt.pc;
    end else if (pkt.exc.valid) begin
      exc_cause = pkt.exc.cause;
      exc_tval  = pkt.exc.tval;
    end else if (illegal_here) begin
      exc_cause = EXC_ILLEGAL;
      exc_tval  = pkt.compressed ? word_t'(pkt.parcel) : pkt.instr;
    end else if (ctrl.ecall) begin
      exc_cause = (priv == PRIV_M) ? EXC_ECALL_M : EXC_ECALL_U;
      exc_tval  = '0;
    end else if (ctrl.ebreak) begin
      exc_cause = EXC_BREAKPOINT;
      exc_tval  = pkt.pc;
    end
  end

  // ---------------------------------------------------------------------------
  // COMMIT DECISION
  // ---------------------------------------------------------------------------
  logic needs_quiesce;
  logic side_effect_write;
  logic waits;
  logic holds;
  logic irq_trap;
  logic exc_trap;
  logic rollback;
  logic commit_redirect;
  logic exc_ready;
  logic commit_ready;

  assign side_effect_write = flags.pmp_write;
  assign needs_quiesce     = flags.needs_quiesce;

  // Every reason the instruction in W cannot commit yet. A device return
  // takes the register write port, so a commit that writes waits a cycle.
  always_comb begin
    waits = 1'b0;
    if (flags.memory && lsu.w_wait) waits = 1'b1;
    if (ckpt.journal_full) waits = 1'b1;
    if (needs_quiesce && !ckpt.quiesced) waits = 1'b1;
    if (flags.fence && !lsu.stores_idle) waits = 1'b1;
    if (flags.wfi && !wake) waits = 1'b1;
    if (lsu.dev_ret_valid && writes_rd) waits = 1'b1;
  end

  // A pending PMP write holds W, and exceptions wait with it, so that the
  // handler is fetched under the new configuration. A wfi commits with the
  // interrupt trap that wakes it, so mepc points after it as on Spike.
  assign rollback = ckpt.rollback;
  assign irq_trap = irq_valid && !quiesce_i;
  assign exc_ready = (live_q.exc_ready || (live_q.load_ready && load_fault)) && !pmp_pending
      && !irq_trap && !quiesce_i;
  assign commit_ready = live_q.ready && !load_fault && !waits && !pmp_pending
      && (!irq_trap || flags.wfi) && !quiesce_i;
  assign exc_trap = exc_ready && !rollback;
  assign commit = commit_ready && !rollback;

  // A rollback redirects anyway, so the redirect terms leave it out
  assign commit_redirect = commit_ready && flags.redirect_kind;

  // Every hold reason rules out a commit and an exception trap, so W stalls
  // unless one of the other redirects fires. Masking only those keeps the
  // commit cone out of stall_o, which gates every stage register.
  assign holds   = uncorr || pmp_pending || quiesce_i || (!exception && waits);
  assign stall_o = live && holds && !rollback && !irq_trap && !pmp_apply;

  // ---------------------------------------------------------------------------
  // TRAP AND REDIRECT
  // ---------------------------------------------------------------------------
  // Without a rollback an interrupt trap is taken whenever the sample is
  // valid and quiesce is low, and quiesce also blocks an exception trap, so
  // the sample alone tells the two kinds apart in any cycle that traps. At a
  // rollback only the restored state's own sample counts. It depends on
  // ckpt.target, which comes late, so it reaches the CSR file, the PC event
  // and the rollback leg of the redirect PC, but never the commit, stall or
  // redirect decisions, which a rollback settles alone.
  logic  w_vector;
  word_t w_target;
  logic  take_arch_pc;

  assign restore_irq    = rollback && restore_valid && !quiesce_i;
  assign irq_taken      = rollback ? restore_irq : irq_trap;
  assign trap           = irq_taken || exc_trap;
  assign trap_interrupt = irq_valid;
  assign trap_code      = irq_valid ? irq_code : CAUSE_CODE_W'(exc_cause);
  assign trap_tval      = irq_valid ? '0 : exc_tval;
  assign wfi_wakes      = live_q.ready && flags.wfi && !ckpt.journal_full && !pmp_pending;

  assign redirect_o = irq_trap || exc_ready || (pmp_pending && ckpt.quiesced) || commit_redirect
      || rollback;

  // The redirect PC is chosen by flops wherever it can be. An instruction
  // that redirects on commit has no late exception, so W goes to the trap
  // vector unless it is such an instruction without an early exception.
  assign w_vector     = irq_valid || early_exception || !flags.redirect_kind;
  assign w_target     = w_vector ? trap_vector : (flags.mret ? mepc : pkt.npc);
  assign take_arch_pc = pmp_apply && !irq_trap;

  always_comb begin
    if (rollback) redirect_pc_o = restore_irq ? restore_vector : ckpt.target.pc;
    else if (take_arch_pc) redirect_pc_o = arch_pc;
    else redirect_pc_o = w_target;
  end

  // NEXT PC TO COMMIT
  // Loaded like the CSRs: the decision and its candidates are kept, and the
  // PC is formed in the next cycle.
  typedef struct packed {
    logic            trap;
    logic            rollback;
    logic            commit;
    logic [XLEN-1:2] vector;  // trap vectors are word aligned
    word_t           target;
    word_t           next;
  } pc_event_t;

  pc_event_t pc_event_d;
  pc_event_t pc_event_q;
  logic      pc_err;
  logic      pc_event_err;

  always_comb begin
    pc_event_d          = '0;
    pc_event_d.trap     = trap;
    pc_event_d.rollback = rollback;
    pc_event_d.commit   = commit;
    pc_event_d.vector   = rollback ? restore_vector[XLEN-1:2] : trap_vector[XLEN-1:2];
    pc_event_d.target   = ckpt.target.pc;
    pc_event_d.next     = flags.mret ? mepc : pkt.npc;
  end

  gs_tmr_reg #(
      .WIDTH($bits(pc_event_t))
  ) u_pc_event_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (pc_event_d),
      .q_o   (pc_event_q),
      .err_o (pc_event_err)
  );

  // The CSR file applies a trap in the next cycle and takes mepc from here
  assign trap_epc = pc_event_q.commit ? pc_event_q.next : arch_pc_q;

  always_comb begin
    arch_pc = arch_pc_q;
    if (pc_event_q.trap) arch_pc = {pc_event_q.vector, 2'b00};
    else if (pc_event_q.rollback) arch_pc = pc_event_q.target;
    else if (pc_event_q.commit) arch_pc = pc_event_q.next;
  end

  gs_tmr_reg #(
      .WIDTH      (XLEN),
      .RESET_VALUE(RESET_PC)
  ) u_arch_pc_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (arch_pc),
      .q_o   (arch_pc_q),
      .err_o (pc_err)
  );

  // ---------------------------------------------------------------------------
  // RESULT AND REGISTER WRITE
  // ---------------------------------------------------------------------------
  word_t result;

  always_comb begin
    if (flags.csr) result = csr_read_data;
    else if (axi_load) result = lsu.w_load_data;
    else result = pkt.result;
  end

  assign fwd.w.valid = live && flags.forwards;
  assign fwd.w.rd    = ctrl.rd;
  assign fwd.w.ready = !device_load && !(axi_load && lsu.w_wait);
  assign fwd.w.value = result;

  // A device return takes the port, and a commit that writes waits for it,
  // so the address and data follow the early flag and not the commit
  logic write_result;

  assign write_result = writes_rd && !lsu.dev_ret_valid;
  assign rf.wen       = lsu.dev_ret_valid ? (lsu.dev_ret_rd != '0) : (commit && writes_rd);
  assign rf.waddr     = write_result ? ctrl.rd : lsu.dev_ret_rd;
  assign rf.wdata     = write_result ? result : lsu.dev_ret_data;

  // ---------------------------------------------------------------------------
  // CHECKPOINT AND LOAD-STORE
  // ---------------------------------------------------------------------------
  assign ckpt.commit          = commit;
  assign ckpt.commit_rd_we    = writes_rd;
  assign ckpt.commit_rd       = ctrl.rd;
  assign ckpt.commit_rd_data  = result;
  assign ckpt.commit_close    = device_load || device_store || side_effect_write;
  assign ckpt.commit_dev_load = device_load;
  assign ckpt.commit_dev_rd   = ctrl.rd;
  assign ckpt.close_req       = live && !exception && !uncorr && (needs_quiesce || flags.wfi);
  assign ckpt.rollback_req    = live && uncorr;

  always_comb begin
    ckpt.arch_state    = csr_state;
    ckpt.arch_state.pc = arch_pc;
  end

  assign lsu.w_commit = commit && flags.memory;

  // ---------------------------------------------------------------------------
  // TRACE
  // ---------------------------------------------------------------------------
  logic [3:0] strobe;

  always_comb begin
    case (ctrl.mem_size)
      MEM_BYTE: strobe = 4'b0001 << pkt.mem_addr[1:0];
      MEM_HALF: strobe = 4'b0011 << pkt.mem_addr[1:0];
      default:  strobe = 4'b1111;
    endcase
  end

  assign trace.commit         = commit;
  assign trace.pc             = pkt.pc;
  assign trace.instr          = pkt.compressed ? word_t'(pkt.parcel) : pkt.instr;
  assign trace.rd_we          = commit && writes_rd;
  assign trace.rd             = ctrl.rd;
  assign trace.rd_data        = result;
  assign trace.priv           = priv;
  assign trace.mem_we         = commit && ctrl.store;
  assign trace.mem_addr       = pkt.mem_addr;
  assign trace.mem_wdata      = pkt.store_data;
  assign trace.mem_strb       = strobe;
  assign trace.dev_load       = commit && device_load;
  assign trace.dev_ret        = lsu.dev_ret_valid;
  assign trace.dev_ret_rd     = lsu.dev_ret_rd;
  assign trace.dev_ret_data   = lsu.dev_ret_data;
  assign trace.trap           = trap;
  assign trace.trap_interrupt = irq_taken;
  assign trace.trap_cause     = rollback ? {1'b1, {(XLEN - 1 - CAUSE_CODE_W) {1'b0}}, restore_code}
      : {trap_interrupt, {(XLEN - 1 - CAUSE_CODE_W) {1'b0}}, trap_code};
  assign trace.trap_epc       = restore_irq ? ckpt.target.pc : (wfi_wakes ? pkt.npc : arch_pc);
  assign trace.trap_tval      = trap_tval;
  assign trace.rollback       = rollback;
  assign trace.rollback_pc    = ckpt.target.pc;
  assign trace.ckpt_stall     = live && !uncorr && !pmp_pending && !rollback && !irq_trap
                                && (quiesce_i || !exception)
                                && (ckpt.journal_full || (needs_quiesce && !ckpt.quiesced));

  // ---------------------------------------------------------------------------
  // ERROR REPORT AND FLAGS
  // ---------------------------------------------------------------------------
  // The rollback that W requested is reported under the unit that found the
  // error. A register file operand gives the instruction PC, DTCM load data
  // gives the load address.
  always_comb begin
    event_o           = '0;
    event_o.valid     = rollback && live && uncorr;
    event_o.err_class = ERR_ROLLED_BACK;
    event_o.unit      = pkt.rf_uncorr ? UNIT_DECODE : UNIT_LSU;
    event_o.addr      = pkt.rf_uncorr ? pkt.pc : pkt.mem_addr;
  end

  always_comb begin
    tmr_err_o          = '0;
    tmr_err_o[STAGE_W] = live_err || flags_err || csr_err || pc_err || pc_event_err;
  end

endmodule
