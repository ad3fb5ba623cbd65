// Assertions on the safety manager, bound into gs_safety.
`ifndef SYNTHESIS
module gs_safety_checker
  import gs_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          psel,
    input logic                          penable,
    input logic                          pwrite,
    input logic         [APB_ADDR_W-1:0] paddr,
    input logic         [           3:0] pstrb,
    input logic         [APB_DATA_W-1:0] pwdata,
    input logic                          pready,
    input logic                          pslverr,
    input logic                          write_strobe,
    input logic                          itcm_req,
    input logic                          itcm_gnt,
    input logic                          dtcm_req,
    input logic                          dtcm_gnt,
    input logic                          window_busy,
    input unit_events_t [ NUM_UNITS-1:0] event_report,
    input logic         [           4:0] log_count,
    input logic         [           3:0] log_head,
    input logic         [           3:0] log_tail,
    input logic                          log_pop,
    input logic         [           4:0] log_pushed,
    input logic         [          31:0] log_lost,
    input logic                          quiesce,
    input logic                          ctrl_reset,
    input logic                          stores_idle,
    input logic                          reset_start,
    input logic                          drain_timeout,
    input logic                          core_run,
    input logic                          init_done,
    input logic                          fatal,
    input logic         [          17:0] fatal_cause,
    input logic                          wdt_enabled,
    input logic         [          31:0] wdt_open,
    input logic         [          31:0] wdt_close,
    input logic         [           1:0] wdt_ctrl,
    input logic         [          31:0] wdt_count
);

  localparam int unsigned RESET_CYCLES = 4;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic access;

  assign access = psel && penable;

  // ---------------------------------------------------------------------------
  // APB HANDSHAKE
  // ---------------------------------------------------------------------------
  pready_low_in_reset :
  assert property (disable iff (1'b0) !rst_ni |-> !pready);

  pslverr_only_with_pready :
  assert property (pslverr |-> pready);

  setup_before_access :
  assert property ($rose(penable) |-> $past(psel && !penable));

  access_held_until_ready :
  assert property (access && !pready |=> access);

  access_stable :
  assert property (access && !pready |=> $stable({pwrite, paddr, pstrb, pwdata}));

  // Every setup cycle must lead into an access cycle, because register writes
  // act then from the setup decode without sampling the bus again
  access_after_setup :
  assert property (psel && !penable |=> access);

  write_strobe_with_answer :
  assert property (write_strobe == (access && pwrite && pready && !pslverr && !window_busy));

  // ---------------------------------------------------------------------------
  // LOAD WINDOW
  // ---------------------------------------------------------------------------
  itcm_req_held :
  assert property (itcm_req && !itcm_gnt |=> itcm_req);

  dtcm_req_held :
  assert property (dtcm_req && !dtcm_gnt |=> dtcm_req);

  one_window_at_a_time :
  assert property (!(itcm_req && dtcm_req));

  window_inside_access :
  assert property (window_busy |-> access);

  window_never_while_running :
  assert property ((itcm_req || dtcm_req) |-> !core_run);

  // ---------------------------------------------------------------------------
  // ERROR INTAKE AND LOG
  // ---------------------------------------------------------------------------
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_report
    for (genvar s = 0; s < EVENT_SLOTS; s++) begin : g_slot
      report_unit_known :
      assert property (event_report[u][s].valid |-> 32'(event_report[u][s].unit) < NUM_UNITS);
    end
  end

  log_bounded :
  assert property (log_count <= 5'(SM_LOG_DEPTH));

  log_pointers_agree :
  assert property (log_head + log_count[3:0] == log_tail);

  log_count_step :
  assert property (log_count == $past(
      log_count
  ) - 5'($past(
      log_pop && log_count != 0
  )) + $past(
      log_pushed
  ));

  log_lost_never_falls :
  assert property (log_lost >= $past(log_lost));

  // ---------------------------------------------------------------------------
  // FATAL AND RUN CONTROL
  // ---------------------------------------------------------------------------
  fatal_sticky :
  assert property (fatal |=> fatal);

  cause_bits_kept :
  assert property (((fatal_cause & $past(fatal_cause)) == $past(fatal_cause)));

  run_needs_all :
  assert property (core_run |-> init_done && !fatal && !quiesce);

  // ---------------------------------------------------------------------------
  // CONTROLLED RESET
  // ---------------------------------------------------------------------------
  quiesce_after_start :
  assert property (reset_start && !quiesce |=> quiesce);

  reset_inside_quiesce :
  assert property (ctrl_reset |-> quiesce);

  reset_pulse_length :
  assert property ($rose(ctrl_reset) |-> ctrl_reset [* RESET_CYCLES] ##1 !ctrl_reset && !quiesce);

  timeout_holds :
  assert property (drain_timeout |=> quiesce && !ctrl_reset);

  quiesce_ends_after_pulse :
  assert property ($fell(quiesce) |-> $past(ctrl_reset));

  pulse_after_drain :
  assert property ($rose(ctrl_reset) |-> $past(stores_idle));

  quiesce_rises_on_start :
  assert property ($rose(quiesce) |-> $past(reset_start));

  // ---------------------------------------------------------------------------
  // WATCHDOG
  // ---------------------------------------------------------------------------
  wdt_locked :
  assert property (wdt_enabled |=> wdt_enabled && $stable({wdt_open, wdt_close, wdt_ctrl}));

  wdt_idle_count :
  assert property (!wdt_enabled |-> wdt_count == 0);

  // ---------------------------------------------------------------------------
  // COVER
  // ---------------------------------------------------------------------------
  cover_log_full :
  cover property (log_count == 5'(SM_LOG_DEPTH) && log_pop && log_pushed != 0);
  cover_timeout :
  cover property (drain_timeout);
  cover_reset_pulse :
  cover property ($rose(ctrl_reset));
  cover_window_read :
  cover property (window_busy && !pwrite && pready);

endmodule

bind gs_safety gs_safety_checker u_safety_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .psel         (apb.psel),
    .penable      (apb.penable),
    .pwrite       (apb.pwrite),
    .paddr        (apb.paddr),
    .pstrb        (apb.pstrb),
    .pwdata       (apb.pwdata),
    .pready       (apb.pready),
    .pslverr      (apb.pslverr),
    .write_strobe (u_apb.strobe_q != '0),
    .itcm_req     (itcm_window.req),
    .itcm_gnt     (itcm_window.gnt),
    .dtcm_req     (dtcm_window.req),
    .dtcm_gnt     (dtcm_window.gnt),
    .window_busy  (u_apb.state_bits != '0),
    .event_report (safety.event_report),
    .log_count    (log_count),
    .log_head     (u_log.head_q),
    .log_tail     (u_log.tail_q),
    .log_pop      (log_pop),
    .log_pushed   (u_log.pushed),
    .log_lost     (log_lost),
    .quiesce      (quiesce),
    .ctrl_reset   (safety.ctrl_reset),
    .stores_idle  (safety.stores_idle),
    .reset_start  (u_reset.start_i),
    .drain_timeout(drain_timeout),
    .core_run     (core_run),
    .init_done    (safety.init_done),
    .fatal        (fatal_q),
    .fatal_cause  (cause_q),
    .wdt_enabled  (wdt_enabled),
    .wdt_open     (wdt_open),
    .wdt_close    (wdt_close),
    .wdt_ctrl     (wdt_ctrl),
    .wdt_count    (wdt_count)
);
`endif
