// Assertions on commit, traps and interrupt entry, bound into gs_writeback.
`ifndef SYNTHESIS
module gs_writeback_checker (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              live,
    input logic              wb_valid,
    input logic              flags_match,
    input logic              m_take,
    input gs_pkg::priv_e     priv,
    input gs_pkg::word_t     pc,
    input gs_pkg::word_t     arch_pc,
    input logic              uncorr,
    input logic              commit,
    input logic              trap,
    input logic              trap_interrupt,
    input logic              wfi,
    input logic              irq_valid,
    input logic              rollback,
    input logic              rollback_req,
    input logic              target_enabled,  // restored state takes interrupts
    input logic              pmp_pending,
    input logic              quiesced,
    input logic              stall_o,
    input logic              redirect_o,
    input logic              rf_wen,
    input gs_pkg::reg_addr_t rf_waddr,
    input logic              dev_ret_valid,
    input gs_pkg::reg_addr_t dev_ret_rd,
    input logic              commit_rd_we,
    input logic              lsu_commit,
    input logic              ckpt_commit,
    input logic              close_req,
    input logic              quiesce_i,
    input gs_pkg::priv_e     fetch_priv,
    input gs_pkg::priv_e     data_priv,
    input gs_pkg::priv_e     state_priv,
    input gs_pkg::priv_e     state_mpp,
    input logic              state_mprv
);
  import gs_pkg::*;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ---------------------------------------------------------------------------
  // FLAGS OF THE INSTRUCTION IN W
  // ---------------------------------------------------------------------------
  // The copy of the valid bit and the flags decoded in M load with the M-to-W
  // register, so they always describe the packet it holds
  live_follows_register :
  assert property (live == wb_valid);

  flags_follow_packet :
  assert property (live |-> flags_match);

  // The CSR legality of the instruction is judged in M with the mode before
  // the edge, which holds because only a redirect changes the mode
  mode_stable_into_w :
  assert property (m_take |=> priv == $past(priv));

  // ---------------------------------------------------------------------------
  // STALL AND REDIRECT
  // ---------------------------------------------------------------------------
  stall_needs_live :
  assert property (stall_o |-> live);

  stall_never_with_redirect :
  assert property (!(stall_o && redirect_o));

  // W only ever holds the next instruction to commit
  w_holds_next_pc :
  assert property (live |-> pc == arch_pc);

  // ---------------------------------------------------------------------------
  // COMMIT
  // ---------------------------------------------------------------------------
  commit_needs_live :
  assert property (commit |-> live && !stall_o);

  // Only a wfi commits with a trap, the interrupt that wakes it
  commit_never_with_trap :
  assert property (!(commit && ((trap && !(wfi && trap_interrupt)) || rollback)));

  uncorrectable_never_commits :
  assert property (uncorr |-> !commit);

  pmp_pending_blocks_commit :
  assert property (pmp_pending |-> !commit);

  load_store_commit_is_commit :
  assert property (lsu_commit |-> ckpt_commit && commit);

  no_write_to_zero :
  assert property (rf_wen |-> rf_waddr != '0);

  device_return_owns_port :
  assert property (dev_ret_valid |-> rf_waddr == dev_ret_rd && !(commit && commit_rd_we));

  close_req_needs_live :
  assert property (close_req |-> live);

  rollback_request_held :
  assert property (rollback_req && !rollback && !trap |=> rollback_req || !live);

  // ---------------------------------------------------------------------------
  // INTERRUPTS
  // ---------------------------------------------------------------------------
  // A sampled interrupt is taken in the next cycle, whatever W holds,
  // unless quiesce holds it back or a rollback replaces its enables
  sampled_interrupt_taken :
  assert property (irq_valid && !quiesce_i && !rollback |-> trap && trap_interrupt && redirect_o);

  trap_at_rollback_is_interrupt :
  assert property (rollback && trap |-> trap_interrupt);

  trap_at_rollback_needs_restored_enable :
  assert property (rollback && trap |-> target_enabled);

  // ---------------------------------------------------------------------------
  // QUIESCE
  // ---------------------------------------------------------------------------
  nothing_leaves_w_under_quiesce :
  assert property (quiesce_i |-> !commit && !trap && !lsu_commit && !ckpt_commit);

  quiesce_holds_w :
  assert property (quiesce_i && live && !rollback |-> stall_o);

  one_interrupt_per_event :
  assert property (trap && trap_interrupt |=> !irq_valid);

  // The checkpoint unit drops quiesced once a closing commit is in flight,
  // which the PMP write relies on to wait for its own interval
  quiesced_drops_after_pmp_write :
  assert property ($rose(pmp_pending) |-> !quiesced);

  // ---------------------------------------------------------------------------
  // PMP PRIVILEGE
  // ---------------------------------------------------------------------------
  // The checker privilege has its own register and must track the CSR state
  fetch_priv_follows_state :
  assert property (fetch_priv == state_priv);

  data_priv_follows_state :
  assert property (data_priv == ((state_priv == PRIV_M && state_mprv) ? state_mpp : state_priv));

  // ---------------------------------------------------------------------------
  // COVERAGE
  // ---------------------------------------------------------------------------
  interrupt_kills_waiting_instruction :
  cover property (irq_valid && live);

  interrupt_with_rollback :
  cover property (irq_valid && rollback && trap);

  sample_dropped_by_rollback :
  cover property (irq_valid && rollback && !trap);

  interrupt_enabled_by_rollback :
  cover property (!irq_valid && rollback && trap);

  pmp_write_applied :
  cover property (pmp_pending ##1 !pmp_pending && !rollback);

endmodule

bind gs_writeback gs_writeback_checker u_writeback_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .live(live),
    .wb_valid(wb.valid),
    .m_take(wb.m_take),
    .priv(priv),
    .flags_match   (flags.memory == (pkt.ctrl.load || pkt.ctrl.store)
                    && flags.uncorr == (pkt.rf_uncorr || pkt.dtcm_uncorr)
                    && flags.device_load == (pkt.ctrl.load && region_is_device(
        pkt.mem_region
    )) && flags.csr == pkt.ctrl.csr && flags.mret == pkt.ctrl.mret && flags.wfi == pkt.ctrl.wfi &&
        flags.fence == pkt.ctrl.fence && flags.csr_addr == pkt.instr[31:20]),
    .pc(pkt.pc),
    .arch_pc(arch_pc),
    .uncorr(uncorr),
    .commit(commit),
    .trap(trap),
    .trap_interrupt(irq_taken),
    .wfi(ctrl.wfi),
    .irq_valid(irq_valid),
    .rollback(rollback),
    .rollback_req(ckpt.rollback_req),
    .target_enabled(ckpt.target.priv == PRIV_U || ckpt.target.mstatus_mie),
    .pmp_pending(pmp_pending),
    .quiesced(ckpt.quiesced),
    .stall_o(stall_o),
    .redirect_o(redirect_o),
    .rf_wen(rf.wen),
    .rf_waddr(rf.waddr),
    .dev_ret_valid(lsu.dev_ret_valid),
    .dev_ret_rd(lsu.dev_ret_rd),
    .commit_rd_we(ckpt.commit_rd_we),
    .lsu_commit(lsu.w_commit),
    .ckpt_commit(ckpt.commit),
    .close_req(ckpt.close_req),
    .quiesce_i(quiesce_i),
    .fetch_priv(pmp.fetch_priv),
    .data_priv(pmp.data_priv),
    .state_priv(csr_state.priv),
    .state_mpp(csr_state.mstatus_mpp),
    .state_mprv(csr_state.mstatus_mprv)
);
`endif
