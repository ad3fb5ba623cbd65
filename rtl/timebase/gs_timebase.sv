// Mission timebase with PPS phase step, mtime, mtimecmp and the time-tag channels.
module gs_timebase
  import gs_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,    // system reset only
    input  logic                             pps_i,     // asynchronous
           gs_dev_if.device                  dev,
           gs_timer_if.timebase              timer,
    output logic                [      63:0] time_o,
    output logic                [NUM_TT-1:0] tt_o,
    output logic                             tmr_err_o
);

  localparam int unsigned FILL_W = $clog2(TT_DEPTH + 1);
  localparam int unsigned FILL_FIELD_W = 4;  // per channel in TT_FILL

  logic              pps_level;
  logic              pps_prev_q;
  logic              pps_edge;
  logic              step_now;

  logic [      63:0] tb_q;
  logic [      63:0] tb_d;
  logic [      63:0] tb_inc_q;
  logic [      63:0] tb_inc_d;
  logic [      31:0] pps_count_q;
  logic [      63:0] pps_capture_q;
  logic [      63:0] mtime_q;
  logic              irq_q;

  logic [      63:0] step;
  logic [      63:0] step_inc;
  logic              armed;
  logic [      63:0] mtimecmp;
  logic [      63:0] tt_time;
  logic [NUM_TT-1:0] push;
  logic              push_level;

  logic [NUM_TT-1:0] tt_level;
  logic [FILL_W-1:0] fill          [NUM_TT];
  logic [      31:0] tt_fill;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_TT-1:0] accept;
  logic [NUM_TT-1:0] fire;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_TT-1:0] late;
  logic [NUM_TT-1:0] overflow;
  logic [NUM_TT-1:0] channel_err;

  logic              sync_err;
  logic              regs_err;
  logic [       6:0] reg_err;

  // PPS SYNCHRONIZER AND EDGE
  // The chains and the edge register reset high, so a pps_i held high through
  // reset gives no edge until it has been sampled low.
  gs_sync #(
      .RESET_VALUE(1'b1)
  ) u_pps_sync (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .d_i     (pps_i),
      .q_prev_i(pps_prev_q),
      .q_o     (pps_level),
      .err_o   (sync_err)
  );

  gs_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_pps_prev_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (pps_level),
      .q_o   (pps_prev_q),
      .err_o (reg_err[0])
  );

  assign pps_edge = pps_level && !pps_prev_q;
  assign step_now = pps_edge && armed;

  // TIMEBASE
  // The timebase plus one is a register of its own, so the next value is a
  // mux and the channel compares see it without an increment in front.
  assign tb_d     = step_now ? step : tb_inc_q;
  assign tb_inc_d = step_now ? step_inc : tb_inc_q + 64'd1;

  gs_tmr_reg #(
      .WIDTH(64)
  ) u_tb_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (tb_d),
      .q_o   (tb_q),
      .err_o (reg_err[1])
  );

  gs_tmr_reg #(
      .WIDTH(64),
      .RESET_VALUE(64'd1)
  ) u_tb_inc_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (tb_inc_d),
      .q_o   (tb_inc_q),
      .err_o (reg_err[2])
  );

  // PPS COUNT AND CAPTURE
  gs_tmr_reg #(
      .WIDTH(32)
  ) u_pps_count_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (pps_edge),
      .d_i   (pps_count_q + 32'd1),
      .q_o   (pps_count_q),
      .err_o (reg_err[3])
  );

  gs_tmr_reg #(
      .WIDTH(64)
  ) u_pps_capture_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (pps_edge),
      .d_i   (tb_q),
      .q_o   (pps_capture_q),
      .err_o (reg_err[4])
  );

  // MTIME AND TIMER INTERRUPT
  gs_tmr_reg #(
      .WIDTH(64)
  ) u_mtime_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (mtime_q + 64'd1),
      .q_o   (mtime_q),
      .err_o (reg_err[5])
  );

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_irq_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (mtime_q >= mtimecmp),
      .q_o   (irq_q),
      .err_o (reg_err[6])
  );

  // REGISTERS
  gs_timebase_regs u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dev          (dev),
      .tb_i         (tb_q),
      .pps_count_i  (pps_count_q),
      .pps_capture_i(pps_capture_q),
      .mtime_i      (mtime_q),
      .tt_level_i   (tt_level),
      .tt_fill_i    (tt_fill),
      .step_apply_i (step_now),
      .late_i       (late),
      .overflow_i   (overflow),
      .step_o       (step),
      .step_inc_o   (step_inc),
      .armed_o      (armed),
      .mtimecmp_o   (mtimecmp),
      .tt_time_o    (tt_time),
      .push_o       (push),
      .push_level_o (push_level),
      .err_o        (regs_err)
  );

  // TIME-TAG CHANNELS
  for (genvar channel = 0; channel < NUM_TT; channel++) begin : g_channel
    gs_tt_channel u_channel (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (push[channel]),
        .push_time_i (tt_time),
        .push_level_i(push_level),
        .tb_inc_i    (tb_inc_q),
        .step_i      (step),
        .step_now_i  (step_now),
        .level_o     (tt_level[channel]),
        .fill_o      (fill[channel]),
        .accept_o    (accept[channel]),
        .fire_o      (fire[channel]),
        .late_o      (late[channel]),
        .overflow_o  (overflow[channel]),
        .err_o       (channel_err[channel])
    );

    assign tt_fill[channel*FILL_FIELD_W+:FILL_FIELD_W] = FILL_FIELD_W'(fill[channel]);
  end

  // OUTPUTS
  assign timer.mtime     = mtime_q;
  assign timer.timer_irq = irq_q;
  assign time_o          = tb_q;
  assign tt_o            = tt_level;
  assign tmr_err_o       = sync_err || regs_err || (|reg_err) || (|channel_err);

endmodule
