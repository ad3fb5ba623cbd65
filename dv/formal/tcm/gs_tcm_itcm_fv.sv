// Formal harness of the ITCM port owner with a scrubber lane on its scrub port.
module gs_tcm_itcm_fv
  import gs_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            core_rst_ni,
    input logic                            redirect_valid,
    input word_t                           redirect_pc,
    input logic                            redirect_from_x,
    input logic      [BP_META_W-1:0]       redirect_bp_meta,
    input logic                            update_valid,
    input word_t                           update_pc,
    input word_t                           update_target,
    input logic                            update_taken,
    input bp_kind_e                        update_kind,
    input logic                            update_compressed,
    input logic      [BP_META_W-1:0]       update_bp_meta,
    input logic                            fetch_enable,
    input logic                            fetch_ready,
    input code_t                           itcm_rdata,
    input logic      [  NUM_PMP-1:0][ 7:0] pmp_cfg,
    input logic      [  NUM_PMP-1:0][31:0] pmp_addr,
    input priv_e                           fetch_priv,
    input logic                            window_req,
    input logic                            window_we,
    input tcm_addr_t                       window_addr,
    input word_t                           window_wdata,
    input tcm_addr_t                       watch_addr
);

  localparam int unsigned PHASE_W = 4;
  localparam logic [PHASE_W-1:0] PHASE_ISSUE_LAST = 4'd11;
  localparam int unsigned RUN_W = 5;
`ifdef LONG_REFUSALS
  localparam logic [RUN_W-1:0] REFUSAL_RUN_MAX = 5'd16;
`else
  localparam logic [RUN_W-1:0] REFUSAL_RUN_MAX = 5'd15;  // longest run the front end allows
`endif

  // ---------------------------------------------------------------------------
  // SCRUB TIMER
  // ---------------------------------------------------------------------------
  // Initialization is cut to one scrub window so that the proof reaches the
  // walk within a few windows. Window phases follow gs_scrubber.
  logic               init_done_q;
  logic [PHASE_W-1:0] cycle_q;
  logic               slot_start;
  logic               issue_open;

  assign slot_start = (cycle_q == '1);
  assign issue_open = init_done_q && (cycle_q <= PHASE_ISSUE_LAST);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      cycle_q     <= '0;
    end else begin
      init_done_q <= init_done_q || (cycle_q == '1);
      cycle_q     <= cycle_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  gs_scrub_if scrub ();
  gs_window_if window ();
  gs_tcm_if itcm ();
  gs_fe_ctrl_if ctrl ();
  gs_fetch_if fetch ();
  gs_pmp_if pmp ();

  assign window.req             = window_req;
  assign window.we              = window_we;
  assign window.addr            = window_addr;
  assign window.wdata           = window_wdata;
  assign itcm.rdata             = itcm_rdata;

  assign ctrl.redirect_valid    = redirect_valid;
  assign ctrl.redirect_pc       = redirect_pc;
  assign ctrl.redirect_from_x   = redirect_from_x;
  assign ctrl.redirect_bp_meta  = redirect_bp_meta;
  assign ctrl.update_valid      = update_valid;
  assign ctrl.update_pc         = update_pc;
  assign ctrl.update_target     = update_target;
  assign ctrl.update_taken      = update_taken;
  assign ctrl.update_kind       = update_kind;
  assign ctrl.update_compressed = update_compressed;
  assign ctrl.update_bp_meta    = update_bp_meta;
  assign ctrl.fetch_enable      = fetch_enable;
  assign fetch.ready            = fetch_ready;

  assign pmp.cfg                = pmp_cfg;
  assign pmp.addr               = pmp_addr;
  assign pmp.fetch_priv         = fetch_priv;
  assign pmp.data_priv          = fetch_priv;

  gs_scrub_lane #(
      .BASE        (ITCM_BASE),
      .UNCORR_CLASS(ERR_FATAL)
  ) u_lane (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_i (init_done_q),
      .init_addr_i (tcm_addr_t'(cycle_q)),
      .slot_start_i(slot_start),
      .issue_open_i(issue_open),
      .scrub       (scrub),
      .window      (window),
      .event_o     (),
      .tmr_err_o   ()
  );

  gs_frontend u_owner (
      .clk_i    (clk_i),
      .rst_ni   (core_rst_ni),
      .ctrl     (ctrl),
      .fetch    (fetch),
      .itcm     (itcm),
      .scrub    (scrub),
      .pmp      (pmp),
      .event_o  (),
      .tmr_err_o()
  );

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  logic                  started_q = 1'b0;
  logic                  window_wait_q;  // window request refused in the last cycle
  logic                  window_we_q;
  tcm_addr_t             window_addr_q;
  word_t                 window_wdata_q;
  logic                  redirect_q;
  logic                  go_q;
  logic                  refusal;  // the front end may refuse the scrubber this cycle
  logic      [RUN_W-1:0] refusal_run_q;
  tcm_addr_t             watch_addr_q;

  assign refusal = redirect_q || (core_rst_ni && fetch_enable && init_done_q && !go_q);

  always_ff @(posedge clk_i) begin
    started_q      <= 1'b1;
    window_wait_q  <= rst_ni && window_req && !window.gnt;
    window_we_q    <= window_we;
    window_addr_q  <= window_addr;
    window_wdata_q <= window_wdata;
    redirect_q     <= core_rst_ni && redirect_valid;
    go_q           <= core_rst_ni && fetch_enable && init_done_q;
    if (!rst_ni) refusal_run_q <= '0;
    else if (refusal && (refusal_run_q != '1)) refusal_run_q <= refusal_run_q + 1'b1;
    else if (!refusal) refusal_run_q <= '0;
    watch_addr_q <= watch_addr;
  end

  // The first edge resets, and the core is reset with the system. No
  // redirect comes before the end of initialization, and none while a window
  // access waits, because the window is open only while the core is held.
  // Refusals come in runs of at most 15 cycles. The watched word stays the
  // same.
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) assume (watch_addr == watch_addr_q);
    if (!rst_ni) assume (!core_rst_ni);
    if (!init_done_q) assume (!redirect_valid);
    if (window_req || (scrub.req && scrub.window)) assume (!fetch_enable && !redirect_valid);
    if (window_wait_q) begin
      assume (window_req && (window_we == window_we_q) && (window_addr == window_addr_q)
              && (window_wdata == window_wdata_q));
    end
    if (rst_ni && refusal) assume (refusal_run_q < REFUSAL_RUN_MAX);
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic       walk_gnt;
  logic [1:0] walk_grants_q;  // in the current scrub window
  logic       window_seen_q;  // a full scrub window has started

  assign walk_gnt = scrub.req && scrub.gnt && !scrub.window && init_done_q;

  // The watched word counts as written from reset until its first walk read
  logic watch_walk_read;
  logic watch_walk_write;
  logic watch_window_write;
  logic window_written_q;  // by a window write since its last walk read
  logic lane_write_back;  // the lane holds a write-back on its port

  assign watch_walk_read = walk_gnt && !scrub.we && (scrub.addr == watch_addr);
  assign watch_walk_write = walk_gnt && scrub.we && (scrub.addr == watch_addr);
  assign watch_window_write = scrub.gnt && scrub.window && scrub.we && (scrub.addr == watch_addr);
  assign lane_write_back = u_lane.port_q.req && u_lane.port_q.we && !u_lane.holds_window;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) window_written_q <= 1'b1;
    else if (watch_walk_read) window_written_q <= 1'b0;
    else if (watch_window_write) window_written_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walk_grants_q <= '0;
      window_seen_q <= 1'b0;
    end else if (slot_start) begin
      walk_grants_q <= '0;
      window_seen_q <= 1'b1;
    end else if (walk_gnt && (walk_grants_q != '1)) begin
      walk_grants_q <= walk_grants_q + 1'b1;
    end
  end

  always_comb begin
    // Scrubber refused only in a refusal cycle, also while the front end is in reset
    if (started_q) assert (scrub.gnt == (scrub.req && !refusal));
    if (started_q && rst_ni) begin
      // At most one walk slot in each scrub window, and every window's slot in it
      assert (!(walk_gnt && (walk_grants_q != '0)));
      assert (!(slot_start && window_seen_q) || ((walk_grants_q + 2'(walk_gnt)) == 2'd1));

      // A window write granted by the owner reaches the array
      assert (!(scrub.gnt && scrub.we && scrub.window) || (itcm.req && itcm.we
              && (itcm.addr == scrub.addr) && (itcm.wdata == scrub.wdata)));

      // A walk write-back never lands on a word that a window write changed
      // since its walk read
      write_back_after_window_write : assert (!(watch_walk_write && window_written_q));

      // Induction helpers: no window write has reached a word whose
      // write-back is on its way
      if (u_lane.read_q.walk && (u_lane.read_q.addr == watch_addr)) assert (!window_written_q);
      if (u_lane.write_back_q.valid && (u_lane.write_back_q.addr == watch_addr)) begin
        assert (!window_written_q);
      end
      if (lane_write_back && (u_lane.port_q.addr == watch_addr)) assert (!window_written_q);
    end
  end

endmodule
