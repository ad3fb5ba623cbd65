// Seven-stage voted RV32IMC pipeline with its checkpoint unit.
module gs_core (
    input  logic                              clk_i,
    input  logic                              rst_ni,        // system reset
    input  logic                              core_rst_ni,   // system or controlled reset
    input  logic [31:0]                       hart_id_i,
    input  logic [gs_pkg::NUM_IRQ-1:0]        irq_i,
    gs_tcm_if.requester                       itcm,
    gs_tcm_if.requester                       dtcm,
    gs_scrub_if.owner                         itcm_scrub,
    gs_scrub_if.owner                         dtcm_scrub,
    gs_axi_if.master                          axi,
    gs_dev_if.requester                       dev,
    gs_timer_if.csr                           timer,
    input  logic                              fetch_enable_i,
    input  logic                              quiesce_i,     // stop fetch and commit, drain released stores
    output gs_pkg::unit_events_t [gs_pkg::NUM_UNITS-1:0] event_o,
    output gs_pkg::stage_flags_t              stage_flag_o,  // registered, per stage
    output gs_pkg::unit_flags_t               unit_flag_o,   // registered, per unit
    output logic                              stores_idle_o,
    output logic                              quiet_o        // fetch stopped, nothing can commit or drain
);
  import gs_pkg::*;

  // ---------------------------------------------------------------------------
  // INTERFACES
  // ---------------------------------------------------------------------------
  gs_pipe_if    pipe ();
  gs_fe_ctrl_if fe_ctrl ();
  gs_fetch_if   fetch ();
  gs_issue_if   issue ();
  gs_wb_if      wb ();
  gs_fwd_if     fwd ();
  gs_rf_if      rf ();
  gs_lsu_if     lsu ();
  gs_ckpt_if    ckpt ();
  gs_pmp_if     pmp ();
  gs_trace_if   trace ();

  logic                 decode_stall;
  logic                 execute_stall;
  logic                 execute_redirect;
  word_t                execute_redirect_pc;
  logic [BP_META_W-1:0] execute_redirect_bp_meta;
  logic                 writeback_stall;
  logic                 writeback_redirect;
  word_t                writeback_redirect_pc;

  stage_flags_t frontend_err;
  stage_flags_t decode_err;
  stage_flags_t execute_err;
  stage_flags_t lsu_err;
  stage_flags_t writeback_err;
  stage_flags_t checkpoint_err;
  logic         regfile_err;
  logic         lsu_stores_idle;
  logic         checkpoint_idle;
  logic         wfi_parked;
  logic         wfi_parked_q;
  logic         wfi_parked_err;
  logic         stopped;

  // ---------------------------------------------------------------------------
  // PIPELINE CONTROL
  // ---------------------------------------------------------------------------
  assign pipe.stall_d       = decode_stall;
  assign pipe.stall_x       = execute_stall || lsu.x_stall;
  assign pipe.stall_w       = writeback_stall;
  assign pipe.redirect_x    = execute_redirect;
  assign pipe.redirect_x_pc = execute_redirect_pc;
  assign pipe.redirect_w    = writeback_redirect;
  assign pipe.redirect_w_pc = writeback_redirect_pc;

  gs_pipe_ctrl u_pipe_ctrl (.pipe(pipe));

  assign fe_ctrl.redirect_valid   = pipe.redirect_w || pipe.redirect_x_taken;
  assign fe_ctrl.redirect_pc      = pipe.redirect_w ? pipe.redirect_w_pc : pipe.redirect_x_pc;
  assign fe_ctrl.redirect_from_x  = !pipe.redirect_w;
  assign fe_ctrl.redirect_bp_meta = execute_redirect_bp_meta;
  assign fe_ctrl.fetch_enable     = fetch_enable_i && !quiesce_i;

  // A wfi is held in W while fetch is stopped, because a wake without a trap
  // would let the instructions fetched behind it commit after a fatal error
  assign wfi_parked = !fetch_enable_i && wb.valid && wb.pkt.ctrl.wfi;

  // The LSU holds back reads from M behind a waiting fence
  assign lsu.w_fence = wb.valid && wb.pkt.ctrl.fence;

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  gs_frontend u_frontend (
      .clk_i    (clk_i),
      .rst_ni   (core_rst_ni),
      .ctrl     (fe_ctrl),
      .fetch    (fetch),
      .itcm     (itcm),
      .scrub    (itcm_scrub),
      .pmp      (pmp),
      .event_o  (event_o[UNIT_FRONTEND][0]),
      .tmr_err_o(frontend_err)
  );

  gs_decode u_decode (
      .clk_i    (clk_i),
      .rst_ni   (core_rst_ni),
      .fetch    (fetch),
      .rf       (rf),
      .fwd      (fwd),
      .ckpt     (ckpt),
      .pipe     (pipe),
      .issue    (issue),
      .stall_o  (decode_stall),
      .tmr_err_o(decode_err)
  );

  gs_regfile u_regfile (
      .clk_i    (clk_i),
      .rst_ni   (core_rst_ni),
      .rf       (rf),
      .event_o  (event_o[UNIT_DECODE]),
      .tmr_err_o(regfile_err)
  );

  gs_execute u_execute (
      .clk_i               (clk_i),
      .rst_ni              (core_rst_ni),
      .pipe                (pipe),
      .issue               (issue),
      .fe                  (fe_ctrl),
      .fwd                 (fwd),
      .lsu                 (lsu),
      .wb                  (wb),
      .stall_o             (execute_stall),
      .redirect_o          (execute_redirect),
      .redirect_pc_o       (execute_redirect_pc),
      .redirect_bp_meta_o  (execute_redirect_bp_meta),
      .tmr_err_o           (execute_err)
  );

  gs_lsu u_lsu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .core_rst_ni(core_rst_ni),
      .quiesce_i  (quiesce_i),
      .pipe       (pipe),
      .lsu        (lsu),
      .fwd        (fwd),
      .ckpt       (ckpt),
      .pmp        (pmp),
      .dtcm       (dtcm),
      .scrub      (dtcm_scrub),
      .axi        (axi),
      .dev        (dev),
      .stores_idle_o(lsu_stores_idle),
      .event_o    (event_o[UNIT_LSU]),
      .tmr_err_o  (lsu_err)
  );

  gs_writeback u_writeback (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_ni),
      .hart_id_i    (hart_id_i),
      .irq_i        (irq_i),
      .quiesce_i    (quiesce_i || wfi_parked),
      .pipe         (pipe),
      .wb           (wb),
      .rf           (rf),
      .fwd          (fwd),
      .lsu          (lsu),
      .ckpt         (ckpt),
      .timer        (timer),
      .pmp          (pmp),
      .trace        (trace),
      .stall_o      (writeback_stall),
      .redirect_o   (writeback_redirect),
      .redirect_pc_o(writeback_redirect_pc),
      .event_o      (event_o[UNIT_CSR][0]),
      .tmr_err_o    (writeback_err)
  );

  gs_checkpoint u_checkpoint (
      .clk_i    (clk_i),
      .rst_ni   (core_rst_ni),
      .quiesce_i(quiesce_i),
      .stopped_i(stopped),
      .ckpt     (ckpt),
      .rf       (rf),
      .idle_o   (checkpoint_idle),
      .event_o  (event_o[UNIT_CHECKPOINT]),
      .tmr_err_o(checkpoint_err)
  );

  // ---------------------------------------------------------------------------
  // REPORTS AND IDLE
  // ---------------------------------------------------------------------------
  // The front end and W raise at most one report a cycle. W reports its
  // rollbacks under the unit that found the error.
  for (genvar slot = 1; slot < EVENT_SLOTS; slot++) begin : g_single_report
    assign event_o[UNIT_FRONTEND][slot] = '0;
    assign event_o[UNIT_CSR][slot]      = '0;
  end

  assign event_o[UNIT_EXECUTE]  = '0;
  assign event_o[UNIT_SCRUBBER] = '0;
  assign event_o[UNIT_TIMEBASE] = '0;
  assign event_o[UNIT_SAFETY]   = '0;

  assign stores_idle_o          = lsu_stores_idle && checkpoint_idle;

  // A wfi closes its interval in its first cycle in W, and it can come from
  // an M that the quiet signal does not see, so a parked wfi counts only from
  // its second cycle, when the close shows in stores_idle_o
  gs_tmr_reg #(
      .WIDTH(1)
  ) u_wfi_parked_q (
      .clk_i (clk_i),
      .rst_ni(core_rst_ni),
      .en_i  (1'b1),
      .d_i   (wfi_parked),
      .q_o   (wfi_parked_q),
      .err_o (wfi_parked_err)
  );

  // Held, and empty apart from M
  assign stopped = !fetch_enable_i && fe_ctrl.empty && !fetch.valid && !issue.valid && !wb.valid;

  // M is left out, and the safety manager's two quiet cycles leave it empty
  // unless a wfi is parked. Nothing behind a parked wfi commits, so M and the
  // front end may still hold instructions then. A held core also needs its
  // open interval closed and committed, so that its stores have drained. Under
  // quiesce W commits nothing until the core is reset, and the stores that
  // were not released are dropped then, so only the released ones count.
  assign quiet_o = !fetch_enable_i && stores_idle_o
      && (quiesce_i
          || (ckpt.quiesced && ((wfi_parked && wfi_parked_q) || stopped)));

  // ---------------------------------------------------------------------------
  // DISAGREEMENT FLAGS
  // ---------------------------------------------------------------------------
  stage_flags_t stage_err;
  unit_flags_t  unit_err;
  logic         stage_flags_err;
  logic         unit_flags_err;

  assign stage_err = frontend_err | decode_err | execute_err | lsu_err | writeback_err | checkpoint_err
      | (stage_flags_t'(regfile_err) << STAGE_D) | (stage_flags_t'(wfi_parked_err) << STAGE_W);

  // Both flag registers report their own disagreement as UNIT_SAFETY, the
  // unit that counts the flags, and nowhere else
  always_comb begin
    unit_err                  = '0;
    unit_err[UNIT_FRONTEND]   = |frontend_err;
    unit_err[UNIT_DECODE]     = |decode_err || regfile_err;
    unit_err[UNIT_EXECUTE]    = |execute_err;
    unit_err[UNIT_LSU]        = |lsu_err;
    unit_err[UNIT_CSR]        = |writeback_err || wfi_parked_err;
    unit_err[UNIT_CHECKPOINT] = |checkpoint_err;
    unit_err[UNIT_SAFETY]     = stage_flags_err || unit_flags_err;
  end

  gs_tmr_flags #(
      .GROUPS(NUM_STAGES)
  ) u_stage_flags (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .err_i (stage_err),
      .flag_o(stage_flag_o),
      .err_o (stage_flags_err)
  );

  gs_tmr_flags #(
      .GROUPS(NUM_UNITS)
  ) u_unit_flags (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .err_i (unit_err),
      .flag_o(unit_flag_o),
      .err_o (unit_flags_err)
  );

endmodule
