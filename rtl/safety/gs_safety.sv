// Safety manager: error intake, log, watchdog, controlled reset and APB access.
module gs_safety
  import gs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,  // system reset
    input logic boot_run_i,  // strap: run after initialization
    input logic [63:0] time_i,  // timebase, for log stamps
    gs_apb_if.slave apb,
    gs_safety_if.safety safety,
    gs_window_if.master itcm_window,
    gs_window_if.master dtcm_window,
    output logic fatal_o,
    output logic tmr_err_o  // OR of its own replica disagreements, not registered
);

  localparam int unsigned LOG_TAKE = 2;  // events entering the log per cycle
  localparam int unsigned SOURCES = 2 + NUM_UNITS * EVENT_SLOTS + NUM_UNITS;
  localparam int unsigned COUNT_W = $clog2(SOURCES + 1);
  localparam int unsigned CAUSE_W = 18;
  localparam int unsigned CAUSE_WATCHDOG = 16;
  localparam int unsigned CAUSE_DRAIN = 17;

  // APB STROBES
  logic [31:0] wdata;
  logic cmd_run;
  logic cmd_reset;
  logic drain_limit_we;
  logic wdt_open_we;
  logic wdt_close_we;
  logic wdt_ctrl_we;
  logic wdt_kick;
  logic log_pop;

  // STATE OF THE PARTS
  logic [NUM_UNITS-1:0][3:0][COUNT_W-1:0] incr;
  logic [NUM_UNITS-1:0][3:0][SM_COUNTER_W-1:0] counters;
  err_event_t [LOG_TAKE-1:0] take;
  logic [63:0] stamp;
  logic [COUNT_W-1:0] excess;
  logic report_fatal;
  logic [NUM_UNITS-1:0] fatal_unit;
  logic [4:0] log_count;
  logic [31:0] log_lost;
  err_event_t log_head;
  logic [63:0] log_stamp;
  logic [31:0] wdt_open;
  logic [31:0] wdt_close;
  logic [1:0] wdt_ctrl;
  logic [31:0] wdt_count;
  logic wdt_enabled;
  logic wdt_fault;
  logic wdt_action_reset;
  logic [31:0] drain_limit;
  logic drain_timeout;
  logic quiesce;
  logic run_seen_q;
  logic boot_run_q;
  logic fatal_q;
  logic [CAUSE_W-1:0] cause_q;
  logic released;
  logic core_run;
  logic quiet_q;
  logic core_drained;
  logic window_busy;
  logic [9:0] err;

  // INTAKE AND COUNTERS
  gs_safety_intake #(
      .TAKE   (LOG_TAKE),
      .SOURCES(SOURCES),
      .COUNT_W(COUNT_W)
  ) u_intake (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .report_i       (safety.event_report),
      .tmr_flag_i     (safety.tmr_flag),
      .wdt_fault_i    (wdt_fault),
      .drain_timeout_i(drain_timeout),
      .time_i         (time_i),
      .incr_o         (incr),
      .take_o         (take),
      .stamp_o        (stamp),
      .excess_o       (excess),
      .fatal_o        (report_fatal),
      .fatal_unit_o   (fatal_unit),
      .tmr_err_o      (err[0])
  );

  gs_safety_counters #(
      .COUNT_W(COUNT_W)
  ) u_counters (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .incr_i   (incr),
      .count_o  (counters),
      .tmr_err_o(err[1])
  );

  // LOG
  gs_safety_log #(
      .TAKE   (LOG_TAKE),
      .COUNT_W(COUNT_W)
  ) u_log (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .take_i      (take),
      .stamp_i     (stamp),
      .excess_i    (excess),
      .pop_i       (log_pop),
      .count_o     (log_count),
      .lost_o      (log_lost),
      .head_o      (log_head),
      .head_stamp_o(log_stamp),
      .tmr_err_o   (err[2])
  );

  // WATCHDOG
  gs_safety_wdt u_wdt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wdata_i       (wdata),
      .open_we_i     (wdt_open_we),
      .close_we_i    (wdt_close_we),
      .ctrl_we_i     (wdt_ctrl_we),
      .kick_i        (wdt_kick),
      .open_o        (wdt_open),
      .close_o       (wdt_close),
      .ctrl_o        (wdt_ctrl),
      .count_o       (wdt_count),
      .enabled_o     (wdt_enabled),
      .fault_o       (wdt_fault),
      .action_reset_o(wdt_action_reset),
      .tmr_err_o     (err[3])
  );

  // CONTROLLED RESET
  gs_safety_reset u_reset (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (cmd_reset || (wdt_fault && wdt_action_reset)),
      .stores_idle_i(safety.stores_idle),
      .limit_we_i   (drain_limit_we),
      .wdata_i      (wdata),
      .limit_o      (drain_limit),
      .quiesce_o    (quiesce),
      .ctrl_reset_o (safety.ctrl_reset),
      .timeout_o    (drain_timeout),
      .tmr_err_o    (err[4])
  );

  assign safety.quiesce = quiesce;

  // FATAL AND RUN STATE
  logic fatal_now;
  logic [CAUSE_W-1:0] cause_now;

  assign fatal_now = report_fatal || (wdt_fault && !wdt_action_reset) || drain_timeout;

  always_comb begin
    cause_now = '0;
    cause_now[NUM_UNITS-1:0] = fatal_unit;
    cause_now[CAUSE_WATCHDOG] = wdt_fault && !wdt_action_reset;
    cause_now[CAUSE_DRAIN] = drain_timeout;
  end

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_fatal_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (fatal_now),
      .d_i   (1'b1),
      .q_o   (fatal_q),
      .err_o (err[5])
  );

  gs_tmr_reg #(
      .WIDTH(CAUSE_W)
  ) u_cause_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (fatal_now),
      .d_i   (cause_q | cause_now),
      .q_o   (cause_q),
      .err_o (err[6])
  );

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_run_seen_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (cmd_run),
      .d_i   (1'b1),
      .q_o   (run_seen_q),
      .err_o (err[7])
  );

  // The strap is registered before core_run, because it arrives with the
  // fabric's share of the cycle and the front end gates its ITCM request with
  // core_run. init_done is still low when the register first loads.
  gs_tmr_reg #(
      .WIDTH(1)
  ) u_boot_run_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (boot_run_i),
      .q_o   (boot_run_q),
      .err_o (err[8])
  );

  // A window transfer holds the core, so that a strap rising while an ITCM
  // write waits for its grant cannot restart fetch ahead of the write
  assign released        = run_seen_q || boot_run_i;
  assign core_run        = safety.init_done && (run_seen_q || boot_run_q) && !fatal_q && !quiesce
      && !window_busy;
  assign safety.core_run = core_run;
  assign fatal_o         = fatal_q;

  // CORE DRAINED
  // The instruction in M and an interval that closes in the first cycle
  // without commits are not in the quiet signal, so it must hold for two
  // cycles. The front end is in it, ITCM reads in flight included, so no
  // count of stopped cycles is needed.
  gs_tmr_reg #(
      .WIDTH(1)
  ) u_quiet_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (safety.core_quiet),
      .q_o   (quiet_q),
      .err_o (err[9])
  );

  assign core_drained = safety.core_quiet && quiet_q && !core_run;

  // APB
  // The window also stays closed while a released core sits in a controlled
  // reset, because the core restarts when the sequence ends and a window
  // request could still be waiting for its grant then.
  logic apb_err;

  // The window waits until the core can commit nothing more and every store
  // released before has drained, so no store of the core can overwrite a
  // window write
  logic window_closed;

  assign window_closed = (released && !fatal_q) || !core_drained;

  gs_safety_apb u_apb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb             (apb),
      .itcm_window     (itcm_window),
      .dtcm_window     (dtcm_window),
      .released_i      (released),
      .fatal_i         (fatal_q),
      .init_done_i     (safety.init_done),
      .resetting_i     (quiesce),
      .window_closed_i (window_closed),
      .wdt_enabled_i   (wdt_enabled),
      .fatal_cause_i   (cause_q),
      .drain_limit_i   (drain_limit),
      .wdt_open_i      (wdt_open),
      .wdt_close_i     (wdt_close),
      .wdt_ctrl_i      (wdt_ctrl),
      .wdt_count_i     (wdt_count),
      .log_count_i     (log_count),
      .log_lost_i      (log_lost),
      .log_head_i      (log_head),
      .log_stamp_i     (log_stamp),
      .counters_i      (counters),
      .wdata_o         (wdata),
      .cmd_run_o       (cmd_run),
      .cmd_reset_o     (cmd_reset),
      .drain_limit_we_o(drain_limit_we),
      .wdt_open_we_o   (wdt_open_we),
      .wdt_close_we_o  (wdt_close_we),
      .wdt_ctrl_we_o   (wdt_ctrl_we),
      .wdt_kick_o      (wdt_kick),
      .log_pop_o       (log_pop),
      .window_busy_o   (window_busy),
      .tmr_err_o       (apb_err)
  );

  assign tmr_err_o = |{err, apb_err};

endmodule
