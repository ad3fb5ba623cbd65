// Power-on zeroing and background scrub of both TCMs.
module gs_scrubber
  import gs_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,       // system reset only
           gs_scrub_if.scrubber itcm_scrub,   // to the front end's ITCM arbiter
           gs_scrub_if.scrubber dtcm_scrub,   // to the load-store unit's DTCM arbiter
           gs_window_if.slave   itcm_window,  // APB load window from the safety manager
           gs_window_if.slave   dtcm_window,
    output unit_events_t        event_o,      // registered reports, unit UNIT_SCRUBBER
    output logic                tmr_err_o     // OR of every replica disagreement, not registered
);

  localparam int unsigned PHASE_W = 4;  // 16-cycle scrub window
  localparam logic [PHASE_W-1:0] PHASE_LAST = '1;
  localparam logic [PHASE_W-1:0] PHASE_ISSUE_LAST = 4'd11;  // leaves three wait cycles before the next slot

  typedef struct packed {
    logic      init_done;
    tcm_addr_t cycle;      // word zeroed during initialization, phase afterwards
  } timer_t;

  timer_t               timer_q;
  timer_t               timer_d;

  // ---------------------------------------------------------------------------
  // INITIALIZATION AND WINDOW PHASE
  // ---------------------------------------------------------------------------
  logic   [PHASE_W-1:0] phase;
  logic                 init_last;
  logic                 slot_start;
  logic                 issue_open;

  assign phase      = timer_q.cycle[PHASE_W-1:0];
  assign init_last  = !timer_q.init_done && (timer_q.cycle == '1);
  assign slot_start = (phase == PHASE_LAST) && (timer_q.init_done || init_last);
  assign issue_open = timer_q.init_done && (phase <= PHASE_ISSUE_LAST);

  always_comb begin
    timer_d.cycle     = timer_q.cycle + 1'b1;
    timer_d.init_done = timer_q.init_done || init_last;
  end

  // ---------------------------------------------------------------------------
  // LANES
  // ---------------------------------------------------------------------------
  err_event_t itcm_event;
  err_event_t dtcm_event;
  logic       itcm_err;
  logic       dtcm_err;
  logic       timer_err;

  gs_scrub_lane #(
      .BASE        (ITCM_BASE),
      .UNCORR_CLASS(ERR_FATAL)
  ) u_itcm_lane (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_i (timer_q.init_done),
      .init_addr_i (timer_q.cycle),
      .slot_start_i(slot_start),
      .issue_open_i(issue_open),
      .scrub       (itcm_scrub),
      .window      (itcm_window),
      .event_o     (itcm_event),
      .tmr_err_o   (itcm_err)
  );

  gs_scrub_lane #(
      .BASE        (DTCM_BASE),
      .UNCORR_CLASS(ERR_ROLLED_BACK)
  ) u_dtcm_lane (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_i (timer_q.init_done),
      .init_addr_i (timer_q.cycle),
      .slot_start_i(slot_start),
      .issue_open_i(issue_open),
      .scrub       (dtcm_scrub),
      .window      (dtcm_window),
      .event_o     (dtcm_event),
      .tmr_err_o   (dtcm_err)
  );

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  always_comb begin
    event_o    = '0;
    event_o[0] = itcm_event;
    event_o[1] = dtcm_event;
  end

  gs_tmr_reg #(
      .WIDTH($bits(timer_t))
  ) u_timer_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (timer_d),
      .q_o   (timer_q),
      .err_o (timer_err)
  );

  assign tmr_err_o = timer_err || itcm_err || dtcm_err;

endmodule
