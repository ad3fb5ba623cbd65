// Formal harness of the front end's empty signal with free scrubber, redirects and D.
module gs_frontend_fv
  import gs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned EMPTY_BOUND = 8;  // front end specification, stopped fetch
  localparam int unsigned SINCE_W = 4;

  // The inputs of the unit and the array word are left undriven here, and the
  // .sby script makes every undriven net a free input with setundef.
  gs_fe_ctrl_if ctrl ();
  gs_fetch_if fetch ();
  gs_tcm_if itcm ();
  gs_scrub_if scrub ();
  gs_pmp_if pmp ();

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
  code_t itcm_word;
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

  assign held          = !(ctrl.fetch_enable && scrub.init_done);
  assign d_held        = fetch.valid && !fetch.ready && !ctrl.redirect_valid;
  assign fetch_read    = itcm.req && !itcm.we && !scrub.gnt;
  assign fetch_request = u_dut.f1_fire;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    run_q     <= rst_ni;
    empty_q   <= ctrl.empty;
    held_q    <= held;
    d_held_q  <= d_held;
    d_take_q  <= !fetch.valid || fetch.ready || ctrl.redirect_valid;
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
