// Assertions on the safety manager, bound into gs_safety.
`ifndef SYNTHESIS
module gs_safety_checker
  import gs_pkg::*;
#(
    parameter int unsigned LOG_TAKE = 2,
    parameter int unsigned COUNT_W  = 6,
    parameter int unsigned COUNTS_W = NUM_UNITS * 4 * SM_COUNTER_W
) (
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
    input logic                          itcm_we,
    input tcm_addr_t                     itcm_addr,
    input word_t                         itcm_wdata,
    input logic                          itcm_rvalid,
    input logic                          dtcm_req,
    input logic                          dtcm_gnt,
    input logic                          dtcm_we,
    input tcm_addr_t                     dtcm_addr,
    input word_t                         dtcm_wdata,
    input logic                          dtcm_rvalid,
    input logic                          window_busy,
    input logic                          window_capture,
    input logic                          window_to_dtcm,
    input unit_events_t [ NUM_UNITS-1:0] event_report,
    input logic         [ NUM_UNITS-1:0] tmr_flag,
    input logic         [  COUNTS_W-1:0] counters,        // unit u, class k at 16 (4u + k)
    input logic         [           7:0] write_strobes,   // RUN, reset, DRAIN_LIMIT, WDT_*, LOG_POP
    input logic         [APB_DATA_W-1:0] write_data,
    input logic         [           4:0] log_count,
    input logic         [           3:0] log_head,
    input logic         [           3:0] log_tail,
    input logic                          log_pop,
    input logic         [           4:0] log_pushed,
    input logic         [  LOG_TAKE-1:0] log_offered,
    input logic         [   COUNT_W-1:0] log_excess,
    input logic                          log_head_valid,
    input logic         [          31:0] log_lost,
    input logic                          quiesce,
    input logic                          ctrl_reset,
    input logic                          stores_idle,
    input logic                          core_quiet,
    input logic                          core_drained,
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

  pready_only_in_access :
  assert property (pready |-> access);

  register_answer_in_first_access :
  assert property (psel && !penable && paddr[APB_ADDR_W-1-:3] != SM_ITCM_WINDOW[APB_ADDR_W-1-:3]
                   |=> pready);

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
  // WRITES PERFORMED OR REFUSED
  // ---------------------------------------------------------------------------
  // A register write is performed when exactly the strobe of its register
  // fires with its data. A well-formed reset command whose access cycle meets
  // the start of a controlled reset is dropped without an error and counts as
  // performed. A window write is performed when its request is granted.
  logic [7:0] write_expected;
  logic in_window;
  logic done;
  logic reset_absorbed;
  logic register_performed;
  logic window_granted;
  logic window_performed_q;
  logic window_requested_q;
  logic quiesce_q;

  assign in_window = paddr[APB_ADDR_W-1-:3] == SM_ITCM_WINDOW[APB_ADDR_W-1-:3];
  assign done = access && pready;

  always_comb begin
    write_expected    = '0;
    write_expected[7] = paddr == SM_COMMAND && pwdata[1:0] == SM_CMD_RUN;
    write_expected[6] = paddr == SM_COMMAND && pwdata[1:0] == SM_CMD_RESET;
    write_expected[5] = paddr == SM_DRAIN_LIMIT;
    write_expected[4] = paddr == SM_WDT_OPEN;
    write_expected[3] = paddr == SM_WDT_CLOSE;
    write_expected[2] = paddr == SM_WDT_CTRL;
    write_expected[1] = paddr == SM_WDT_KICK;
    write_expected[0] = paddr == SM_LOG_POP;
  end

  assign reset_absorbed = write_expected[6] && pwdata[31:16] == SM_COMMAND_KEY && pwdata[15:2] == '0
      && pstrb == 4'hF && quiesce && !quiesce_q && write_strobes == '0;
  assign register_performed = write_expected != '0 && write_data == pwdata
      && (write_strobes == write_expected || reset_absorbed);
  assign window_granted = paddr[16] ? (dtcm_gnt && dtcm_we && dtcm_addr == paddr[15:2] && dtcm_wdata == pwdata)
      : (itcm_gnt && itcm_we && itcm_addr == paddr[15:2] && itcm_wdata == pwdata);

  always_ff @(posedge clk_i) quiesce_q <= quiesce;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !access || pready) begin
      window_performed_q <= 1'b0;
      window_requested_q <= 1'b0;
    end else begin
      window_performed_q <= window_performed_q || window_granted;
      window_requested_q <= window_requested_q || itcm_req || dtcm_req;
    end
  end

  write_performed_or_refused :
  assert property (done && pwrite |-> pslverr != (in_window ? window_performed_q : register_performed));

  strobes_only_when_accepted :
  assert property (write_strobes != '0 |-> done && pwrite && !pslverr && !in_window);

  refused_write_never_requested :
  assert property (done && pwrite && pslverr |-> !window_requested_q);

  // A transfer waits only on its window request or read data, and completes
  // in the cycle after the write grant or the read data
  transfer_waits_on_window :
  assert property (access && !pready |=> window_busy);

  window_write_completes :
  assert property ((itcm_gnt && itcm_we || dtcm_gnt && dtcm_we) |=> pready);

  window_read_completes :
  assert property (window_capture |=> pready);

  // ---------------------------------------------------------------------------
  // LOAD WINDOW
  // ---------------------------------------------------------------------------
  itcm_req_held :
  assert property (itcm_req && !itcm_gnt |=> itcm_req);

  dtcm_req_held :
  assert property (dtcm_req && !dtcm_gnt |=> dtcm_req);

  itcm_request_stable :
  assert property (itcm_req && !itcm_gnt |=> $stable({itcm_we, itcm_addr, itcm_wdata}));

  dtcm_request_stable :
  assert property (dtcm_req && !dtcm_gnt |=> $stable({dtcm_we, dtcm_addr, dtcm_wdata}));

  // Grants answer requests, and read data comes only while a window read
  // waits for it
  itcm_gnt_with_req :
  assert property (itcm_gnt |-> itcm_req);

  dtcm_gnt_with_req :
  assert property (dtcm_gnt |-> dtcm_req);

  itcm_rvalid_awaited :
  assert property (itcm_rvalid |-> window_capture && !window_to_dtcm);

  dtcm_rvalid_awaited :
  assert property (dtcm_rvalid |-> window_capture && window_to_dtcm);

  one_window_at_a_time :
  assert property (!(itcm_req && dtcm_req));

  window_inside_access :
  assert property (window_busy |-> access);

  window_never_while_running :
  assert property ((itcm_req || dtcm_req) |-> !core_run);

  // A window request rises in the cycle after its first access cycle, and
  // that cycle must have found the core drained, so no store of the core can
  // reach a TCM after the request
  window_only_after_drain :
  assert property ($past(rst_ni) && $rose(itcm_req || dtcm_req) |-> $past(core_drained));

  drained_needs_quiet_core :
  assert property (core_drained |-> core_quiet && !core_run);

  // The front end is part of core_quiet, so two quiet cycles are enough
  drained_after_two_quiet_cycles :
  assert property ($past(rst_ni) && $past(core_quiet) && core_quiet && !core_run |-> core_drained);

  drained_needs_quiet_cycle_before :
  assert property ($past(rst_ni) && core_drained |-> $past(core_quiet));

  // ---------------------------------------------------------------------------
  // ERROR INTAKE AND LOG
  // ---------------------------------------------------------------------------
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_report
    for (genvar s = 0; s < EVENT_SLOTS; s++) begin : g_slot
      report_unit_known :
      assert property (event_report[u][s].valid |-> 32'(event_report[u][s].unit) < NUM_UNITS);
    end
  end

  // Each raised flag is one ERR_CORRECTED event of its own unit, in the
  // counter two cycles later
  logic [NUM_UNITS-1:0][     COUNT_W-1:0] corrected_in;
  logic [NUM_UNITS-1:0][     COUNT_W-1:0] corrected_in_q;
  logic [NUM_UNITS-1:0][SM_COUNTER_W-1:0] corrected_count;
  logic [NUM_UNITS-1:0][  SM_COUNTER_W:0] corrected_sum;

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      corrected_in[u] = COUNT_W'(tmr_flag[u]);
      for (int r = 0; r < NUM_UNITS; r++) begin
        for (int s = 0; s < EVENT_SLOTS; s++) begin
          if (event_report[r][s].valid && 32'(event_report[r][s].unit) == u
              && event_report[r][s].err_class == ERR_CORRECTED) begin
            corrected_in[u] = corrected_in[u] + COUNT_W'(1);
          end
        end
      end
      corrected_count[u] = counters[(4*u+int'(ERR_CORRECTED))*SM_COUNTER_W+:SM_COUNTER_W];
      corrected_sum[u]   = {1'b0, corrected_count[u]} + (SM_COUNTER_W + 1)'(corrected_in_q[u]);
    end
  end

  always_ff @(posedge clk_i) corrected_in_q <= corrected_in;

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_corrected
    corrected_counted :
    assert property ($past(
        rst_ni
    ) && $past(
        rst_ni, 2
    ) |-> corrected_count[u] == ($past(
        corrected_sum[u][SM_COUNTER_W]
    ) ? '1 : $past(
        corrected_sum[u][SM_COUNTER_W-1:0]
    )));
  end

  log_bounded :
  assert property (log_count <= 5'(SM_LOG_DEPTH));

  log_pointers_agree :
  assert property (log_head + log_count[3:0] == log_tail);

  // Properties that look one cycle back start in the second cycle after a
  // reset, because a reset of one cycle leaves the pre-reset values in $past
  log_count_step :
  assert property ($past(
      rst_ni
  ) |-> log_count == $past(
      log_count
  ) - 5'($past(
      log_pop && log_count != 0
  )) + $past(
      log_pushed
  ));

  // An offered event is dropped only when no entry is free after the pop
  logic [COUNT_W-1:0] log_offered_count;
  logic [COUNT_W-1:0] log_room;
  logic [33:0] log_lost_sum;

  assign log_offered_count = COUNT_W'($countones(log_offered));
  assign log_room = COUNT_W'(SM_LOG_DEPTH) - COUNT_W'(log_count) + COUNT_W'(log_pop && log_count != 0);
  assign log_lost_sum = 34'(log_lost) + 34'(log_excess) + 34'(log_offered_count) - 34'(log_pushed);

  log_takes_room :
  assert property (COUNT_W'(log_pushed) == ((log_offered_count < log_room) ? log_offered_count : log_room));

  log_lost_step :
  assert property ($past(
      rst_ni
  ) |-> log_lost == (($past(
      log_lost_sum
  ) > 34'hFFFF_FFFF) ? 32'hFFFF_FFFF : $past(
      log_lost_sum[31:0]
  )));

  log_head_valid_when_held :
  assert property (log_head_valid == (log_count != 0));

  log_lost_never_falls :
  assert property ($past(rst_ni) |-> log_lost >= $past(log_lost));

  // ---------------------------------------------------------------------------
  // FATAL AND RUN CONTROL
  // ---------------------------------------------------------------------------
  fatal_sticky :
  assert property (fatal |=> fatal);

  cause_bits_kept :
  assert property ($past(rst_ni) |-> (fatal_cause & $past(fatal_cause)) == $past(fatal_cause));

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
  assert property ($past(rst_ni) && $fell(quiesce) |-> $past(ctrl_reset));

  pulse_after_drain :
  assert property ($rose(ctrl_reset) |-> $past(stores_idle));

  window_after_drain :
  assert property ((itcm_req && !$past(itcm_req)) || (dtcm_req && !$past(dtcm_req)) |-> $past(stores_idle));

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
  cover_window_after_fatal :
  cover property (fatal && $rose(dtcm_req && dtcm_we));

endmodule

bind gs_safety gs_safety_checker #(
    .LOG_TAKE(LOG_TAKE),
    .COUNT_W (COUNT_W)
) u_safety_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .psel          (apb.psel),
    .penable       (apb.penable),
    .pwrite        (apb.pwrite),
    .paddr         (apb.paddr),
    .pstrb         (apb.pstrb),
    .pwdata        (apb.pwdata),
    .pready        (apb.pready),
    .pslverr       (apb.pslverr),
    .write_strobe  (u_apb.strobe_q != '0),
    .write_strobes ({u_apb.strobe_q.cmd_run, cmd_reset, u_apb.strobe_q[5:0]}),
    .write_data    (wdata),
    .itcm_req      (itcm_window.req),
    .itcm_gnt      (itcm_window.gnt),
    .itcm_we       (itcm_window.we),
    .itcm_addr     (itcm_window.addr),
    .itcm_wdata    (itcm_window.wdata),
    .itcm_rvalid   (itcm_window.rvalid),
    .dtcm_req      (dtcm_window.req),
    .dtcm_gnt      (dtcm_window.gnt),
    .dtcm_we       (dtcm_window.we),
    .dtcm_addr     (dtcm_window.addr),
    .dtcm_wdata    (dtcm_window.wdata),
    .dtcm_rvalid   (dtcm_window.rvalid),
    .window_busy   (u_apb.state_bits != '0),
    .window_capture(u_apb.capture),
    .window_to_dtcm(u_apb.request_q.to_dtcm),
    .event_report  (safety.event_report),
    .tmr_flag      (safety.tmr_flag),
    .counters      (counters),
    .log_count     (log_count),
    .log_head      (u_log.head_q),
    .log_tail      (u_log.tail_q),
    .log_pop       (log_pop),
    .log_pushed    (u_log.pushed),
    .log_offered   ({u_log.take_i[1].valid, u_log.take_i[0].valid}),
    .log_excess    (u_log.excess_i),
    .log_head_valid(u_log.head_o.valid),
    .log_lost      (log_lost),
    .quiesce       (quiesce),
    .ctrl_reset    (safety.ctrl_reset),
    .stores_idle   (safety.stores_idle),
    .core_quiet    (safety.core_quiet),
    .core_drained  (core_drained),
    .reset_start   (u_reset.start_i),
    .drain_timeout (drain_timeout),
    .core_run      (core_run),
    .init_done     (safety.init_done),
    .fatal         (fatal_q),
    .fatal_cause   (cause_q),
    .wdt_enabled   (wdt_enabled),
    .wdt_open      (wdt_open),
    .wdt_close     (wdt_close),
    .wdt_ctrl      (wdt_ctrl),
    .wdt_count     (wdt_count)
);
`endif
