// Formal harness of the front end's empty signal with free scrubber, redirects and D.
module gs_frontend_fv
  import gs_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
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
    input code_t                           itcm_word,          // array word of this cycle's read
    input logic      [  NUM_PMP-1:0][ 7:0] pmp_cfg,
    input logic      [  NUM_PMP-1:0][31:0] pmp_addr,
    input priv_e                           fetch_priv,
    input logic                            scrub_req,
    input logic                            scrub_we,
    input logic                            scrub_window,
    input tcm_addr_t                       scrub_addr,
    input code_t                           scrub_wdata,
    input logic                            init_done
);

  localparam int unsigned EMPTY_BOUND = 8;  // front end specification, stopped fetch
  localparam int unsigned SINCE_W = 4;

  gs_fe_ctrl_if ctrl ();
  gs_fetch_if fetch ();
  gs_tcm_if itcm ();
  gs_scrub_if scrub ();
  gs_pmp_if pmp ();

  // ---------------------------------------------------------------------------
  // FREE INPUTS
  // ---------------------------------------------------------------------------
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

  assign scrub.req              = scrub_req;
  assign scrub.we               = scrub_we;
  assign scrub.window           = scrub_window;
  assign scrub.addr             = scrub_addr;
  assign scrub.wdata            = scrub_wdata;
  assign scrub.init_done        = init_done;

  gs_frontend u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .ctrl     (ctrl),
      .fetch    (fetch),
      .itcm     (itcm),
      .scrub    (scrub),
      .pmp      (pmp),
      .event_o  (),
      .tmr_err_o()
  );

  // ---------------------------------------------------------------------------
  // ITCM PORT
  // ---------------------------------------------------------------------------
  // Any word can be read, and it appears in the cycle after the request, as
  // the TCM port gives it
  code_t rdata_q;

  always_ff @(posedge clk_i) begin
    if (itcm.req && !itcm.we) rdata_q <= itcm_word;
  end

  assign itcm.rdata = rdata_q;

  // ---------------------------------------------------------------------------
  // HISTORY
  // ---------------------------------------------------------------------------
  logic                     started_q = 1'b0;
  logic                     run_q;  // out of reset in the last cycle
  logic                     held;
  logic                     d_held;  // D keeps its instruction at this edge
  logic                     fetch_read;  // fetch read on the ITCM port
  logic                     fetch_request;  // F1 request, inside the ITCM or not
  logic                     empty_q;
  logic                     held_q;
  logic                     d_held_q;
  logic                     d_take_q;
  logic                     read_q;
  fetch_pkt_t               pkt_q;
  logic       [SINCE_W-1:0] since_q;  // cycles since the last F1 request, saturating
  logic                     bound_q;  // fetch held and D never held since that request

  assign held          = !(fetch_enable && init_done);
  assign d_held        = fetch.valid && !fetch.ready && !redirect_valid;
  assign fetch_read    = itcm.req && !itcm.we && !scrub.gnt;
  assign fetch_request = u_dut.f1_fire;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    run_q     <= rst_ni;
    empty_q   <= ctrl.empty;
    held_q    <= held;
    d_held_q  <= d_held;
    d_take_q  <= !fetch.valid || fetch.ready || redirect_valid;
    read_q    <= fetch_read;
    pkt_q     <= fetch.pkt;
    if (!rst_ni) begin
      since_q <= '0;
      bound_q <= 1'b0;
    end else if (fetch_request) begin
      since_q <= SINCE_W'(1);
      bound_q <= !(fetch.valid && !fetch.ready);
    end else begin
      if (since_q < SINCE_W'(EMPTY_BOUND)) since_q <= since_q + SINCE_W'(1);
      bound_q <= bound_q && held && !(fetch.valid && !fetch.ready);
    end
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  // The first edge resets, and every other input is free
  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started_q) begin
      // No fetch read is in flight while empty, and none is sent while held
      empty_no_read_in_flight : assert (!(ctrl.empty && read_q));
      empty_no_read_while_held : assert (!(ctrl.empty && held && fetch_read));

      // Nothing new reaches D in the cycle after empty
      empty_loads_nothing_into_d : assert (!(empty_q && d_take_q && fetch.valid));
      empty_keeps_d :
      assert (!(run_q && empty_q && d_held_q) || (fetch.valid && (fetch.pkt == pkt_q)));

      // Empty stays high while fetch is held
      empty_while_held : assert (!(empty_q && held_q) || ctrl.empty);

      // Empty within the bound of the last request
      empty_within_bound : assert (!(bound_q && (since_q >= SINCE_W'(EMPTY_BOUND))) || ctrl.empty);
    end
  end

  // ---------------------------------------------------------------------------
  // COVERAGE
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started_q && rst_ni) begin
      // Empty rises exactly at the bound
      cover_bound_reached :
      cover (bound_q && (since_q == SINCE_W'(EMPTY_BOUND)) && !empty_q && ctrl.empty);
      cover_dropped_read : cover (read_q && !u_dut.f2_q.valid && !ctrl.empty);
      cover_stranded_parcel : cover (held && u_dut.stranded);
      cover_halted_empty : cover (ctrl.empty && u_dut.halted_q);
      cover_empty_with_d_held : cover (ctrl.empty && held && d_held);
    end
  end

endmodule
