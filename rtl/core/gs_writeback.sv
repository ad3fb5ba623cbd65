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
  // INSTRUCTION IN W
  // ---------------------------------------------------------------------------
  // Only the fields that W acts on are read
  /* verilator lint_off UNUSEDSIGNAL */
  exec_pkt_t pkt;
  ctrl_t     ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      live;
  logic      device_access;
  logic      device_load;
  logic      device_store;
  logic      axi_load;
  logic      uncorr;
  logic      writes_rd;
  logic      csr_write;
  word_t     csr_operand;

  assign pkt           = wb.pkt;
  assign ctrl          = pkt.ctrl;
  assign live          = wb.valid;
  assign device_access = region_is_device(pkt.mem_region);
  assign device_load   = ctrl.load && device_access;
  assign device_store  = ctrl.store && device_access;
  assign axi_load      = ctrl.load && (pkt.mem_region == REGION_AXIMEM);
  assign uncorr        = pkt.rf_uncorr || pkt.dtcm_uncorr;
  assign writes_rd     = ctrl.rd_we && (ctrl.rd != '0) && !device_load;

  // CSRRS and CSRRC with a zero source only read
  assign csr_write     = ctrl.csr && ((ctrl.csr_op == CSR_RW) || (ctrl.rs1 != '0));
  assign csr_operand   = ctrl.csr_imm ? {27'd0, ctrl.rs1} : pkt.rs1_val;

  // ---------------------------------------------------------------------------
  // CSR FILE
  // ---------------------------------------------------------------------------
  logic                         csr_illegal;
  logic                         csr_side_effect;
  logic                         csr_refetch;
  word_t                        csr_read_data;
  priv_e                        priv;
  word_t                        mepc;
  word_t                        trap_vector;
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

  gs_csr u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hart_id_i       (hart_id_i),
      .irq_i           (irq_i),
      .timer           (timer),
      .pmp             (pmp),
      .bus_error_irq_i (lsu.bus_error_irq),
      .bus_error_addr_i(lsu.bus_error_addr),
      .bus_error_ack_o (lsu.bus_error_ack),
      .access_addr_i   (pkt.instr[31:20]),
      .access_op_i     (ctrl.csr_op),
      .access_operand_i(csr_operand),
      .access_write_i  (ctrl.csr && csr_write),
      .access_commit_i (commit && ctrl.csr),
      .read_data_o     (csr_read_data),
      .illegal_o       (csr_illegal),
      .side_effect_o   (csr_side_effect),
      .refetch_o       (csr_refetch),
      .retire_i        (commit),
      .mret_i          (commit && ctrl.mret),
      .trap_i          (trap),
      .trap_interrupt_i(trap_interrupt),
      .trap_code_i     (trap_code),
      .trap_epc_i      (trap_epc),
      .trap_tval_i     (trap_tval),
      .rollback_i      (ckpt.rollback),
      .target_i        (ckpt.target),
      .quiesced_i      (ckpt.quiesced),
      .priv_o          (priv),
      .mepc_o          (mepc),
      .trap_vector_o   (trap_vector),
      .state_o         (csr_state),
      .irq_valid_o     (irq_valid),
      .irq_code_o      (irq_code),
      .wake_o          (wake),
      .pmp_pending_o   (pmp_pending),
      .pmp_apply_o     (pmp_apply),
      .tmr_err_o       (csr_err)
  );

  // ---------------------------------------------------------------------------
  // EXCEPTIONS
  // ---------------------------------------------------------------------------
  // Fetch faults first, then what decode and M recorded in program order,
  // then the faults found here, then the AXI load response.
  logic       exception;
  exc_cause_e exc_cause;
  word_t      exc_tval;
  logic       fetch_fault;
  logic       illegal_here;

  assign fetch_fault  = pkt.itcm_fatal || (pkt.exc.valid && pkt.exc.cause == EXC_INSTR_ACCESS);
  assign illegal_here = ctrl.illegal || (ctrl.csr && csr_illegal) || (ctrl.mret && priv != PRIV_M);

  always_comb begin
    exception = 1'b1;
    exc_cause = EXC_ILLEGAL;
    exc_tval  = '0;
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
    end else if (ctrl.ebreak) begin
      exc_cause = EXC_BREAKPOINT;
      exc_tval  = pkt.pc;
    end else if (axi_load && !lsu.w_wait && lsu.w_exc.valid) begin
      exc_cause = lsu.w_exc.cause;
      exc_tval  = lsu.w_exc.tval;
    end else begin
      exception = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // COMMIT DECISION
  // ---------------------------------------------------------------------------
  logic needs_quiesce;
  logic side_effect_write;
  logic waits;
  logic irq_trap;
  logic exc_trap;
  logic rollback;
  logic commit_redirect;

  assign side_effect_write = ctrl.csr && csr_side_effect;
  assign needs_quiesce     = device_load || side_effect_write || ctrl.fence;

  // Every reason the instruction in W cannot commit yet. A device return
  // takes the register write port, so a commit that writes waits a cycle.
  always_comb begin
    waits = 1'b0;
    if ((ctrl.load || ctrl.store) && lsu.w_wait) waits = 1'b1;
    if (ckpt.journal_full) waits = 1'b1;
    if (needs_quiesce && !ckpt.quiesced) waits = 1'b1;
    if (ctrl.fence && !lsu.stores_idle) waits = 1'b1;
    if (ctrl.wfi && !wake) waits = 1'b1;
    if (lsu.dev_ret_valid && writes_rd) waits = 1'b1;
  end

  // A pending PMP write holds W, and exceptions wait with it, so that the
  // handler is fetched under the new configuration. A wfi commits with the
  // interrupt trap that wakes it, so mepc points after it as on Spike.
  assign rollback = ckpt.rollback;
  assign irq_trap = irq_valid && !quiesce_i;
  assign exc_trap = live && exception && !uncorr && !pmp_pending && !irq_trap && !rollback
      && !quiesce_i;
  assign commit = live && !exception && !uncorr && !waits && !pmp_pending && (!irq_trap || ctrl.wfi)
      && !rollback && !quiesce_i;

  assign commit_redirect = commit && (ctrl.mret || ctrl.fence_i || (ctrl.csr && csr_refetch));

  assign stall_o = live && !redirect_o && (uncorr || pmp_pending || quiesce_i || (!exception && waits));

  // ---------------------------------------------------------------------------
  // TRAP AND REDIRECT
  // ---------------------------------------------------------------------------
  // mepc is the next PC to commit, which is the PC of the instruction in W
  // whenever W holds one, or the rollback target
  assign trap = irq_trap || exc_trap;
  assign trap_interrupt = irq_trap;
  assign trap_code = irq_trap ? irq_code : CAUSE_CODE_W'(exc_cause);
  assign trap_epc = rollback ? ckpt.target.pc : (commit ? pkt.npc : arch_pc_q);
  assign trap_tval = irq_trap ? '0 : exc_tval;

  assign redirect_o = rollback || trap || pmp_apply || commit_redirect;

  always_comb begin
    if (trap) redirect_pc_o = trap_vector;
    else if (rollback) redirect_pc_o = ckpt.target.pc;
    else if (pmp_apply) redirect_pc_o = arch_pc_q;
    else if (ctrl.mret) redirect_pc_o = mepc;
    else redirect_pc_o = pkt.npc;
  end

  // NEXT PC TO COMMIT
  word_t arch_pc_d;
  logic  pc_err;

  always_comb begin
    arch_pc_d = arch_pc_q;
    if (trap) arch_pc_d = trap_vector;
    else if (rollback) arch_pc_d = ckpt.target.pc;
    else if (commit) arch_pc_d = ctrl.mret ? mepc : pkt.npc;
  end

  gs_tmr_reg #(
      .WIDTH      (XLEN),
      .RESET_VALUE(RESET_PC)
  ) u_arch_pc_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (arch_pc_d),
      .q_o   (arch_pc_q),
      .err_o (pc_err)
  );

  // ---------------------------------------------------------------------------
  // RESULT AND REGISTER WRITE
  // ---------------------------------------------------------------------------
  word_t result;

  always_comb begin
    if (ctrl.csr) result = csr_read_data;
    else if (axi_load) result = lsu.w_load_data;
    else result = pkt.result;
  end

  assign fwd.w.valid = live && ctrl.rd_we && (ctrl.rd != '0);
  assign fwd.w.rd    = ctrl.rd;
  assign fwd.w.ready = !device_load && !(axi_load && lsu.w_wait);
  assign fwd.w.value = result;

  always_comb begin
    if (lsu.dev_ret_valid) begin
      rf.wen   = (lsu.dev_ret_rd != '0);
      rf.waddr = lsu.dev_ret_rd;
      rf.wdata = lsu.dev_ret_data;
    end else begin
      rf.wen   = commit && writes_rd;
      rf.waddr = ctrl.rd;
      rf.wdata = result;
    end
  end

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
  assign ckpt.close_req       = live && !exception && !uncorr && (needs_quiesce || ctrl.wfi);
  assign ckpt.rollback_req    = live && uncorr;

  always_comb begin
    ckpt.arch_state    = csr_state;
    ckpt.arch_state.pc = arch_pc_q;
  end

  assign lsu.w_commit = commit && (ctrl.load || ctrl.store);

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
  assign trace.trap_interrupt = trap_interrupt;
  assign trace.trap_cause     = {trap_interrupt, {(XLEN - 1 - CAUSE_CODE_W) {1'b0}}, trap_code};
  assign trace.trap_epc       = trap_epc;
  assign trace.trap_tval      = trap_tval;
  assign trace.rollback       = rollback;
  assign trace.rollback_pc    = ckpt.target.pc;
  assign trace.ckpt_stall     = stall_o && !uncorr && !pmp_pending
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
    tmr_err_o[STAGE_W] = csr_err || pc_err;
  end

endmodule
