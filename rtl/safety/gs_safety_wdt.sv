// Windowed watchdog with a lock on its configuration.
module gs_safety_wdt (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] wdata_i,
    input  logic        open_we_i,
    input  logic        close_we_i,
    input  logic        ctrl_we_i,
    input  logic        kick_i,          // accepted kick with the right key
    output logic [31:0] open_o,
    output logic [31:0] close_o,
    output logic [ 1:0] ctrl_o,
    output logic [31:0] count_o,
    output logic        enabled_o,
    output logic        fault_o,
    output logic        action_reset_o,
    output logic        tmr_err_o
);

  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_ACTION = 1;

  logic [31:0] open_q;
  logic [31:0] close_q;
  logic [1:0] ctrl_q;
  logic [31:0] count_q;
  logic stopped_q;

  // WINDOW CHECK
  logic running;
  logic early;
  logic late;
  logic enable;
  logic [31:0] count_next;
  logic below_open_q;  // count_q < open_q
  logic at_close_q;  // count_q == close_q

  assign running = ctrl_q[CTRL_ENABLE] && !stopped_q;
  assign early   = running && kick_i && below_open_q;
  assign late    = running && !kick_i && at_close_q;
  assign fault_o = early || late;
  assign enable  = ctrl_we_i && wdata_i[CTRL_ENABLE];

  always_comb begin
    count_next = count_q;
    if (enable || (running && (kick_i || fault_o))) count_next = '0;
    else if (running) count_next = count_q + 32'd1;
  end

  // WINDOW COMPARES
  // Both compares are made a cycle early on the next count, so a fault
  // leaves its cycle after the kick decode and a gate, not a 32-bit compare.
  logic [31:0] open_next;
  logic [31:0] close_next;

  assign open_next  = open_we_i ? wdata_i : open_q;
  assign close_next = close_we_i ? wdata_i : close_q;

  // REGISTERS
  logic [6:0] err;

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_below_open_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (count_next < open_next),
      .q_o   (below_open_q),
      .err_o (err[5])
  );

  gs_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_at_close_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (count_next == close_next),
      .q_o   (at_close_q),
      .err_o (err[6])
  );

  gs_tmr_reg #(
      .WIDTH(32)
  ) u_open_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (open_we_i),
      .d_i   (wdata_i),
      .q_o   (open_q),
      .err_o (err[0])
  );

  gs_tmr_reg #(
      .WIDTH(32)
  ) u_close_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (close_we_i),
      .d_i   (wdata_i),
      .q_o   (close_q),
      .err_o (err[1])
  );

  gs_tmr_reg #(
      .WIDTH(2)
  ) u_ctrl_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (ctrl_we_i),
      .d_i   (wdata_i[1:0]),
      .q_o   (ctrl_q),
      .err_o (err[2])
  );

  gs_tmr_reg #(
      .WIDTH(32)
  ) u_count_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (count_next),
      .q_o   (count_q),
      .err_o (err[3])
  );

  // A fault with action fatal stops the watchdog, so it does not refill the
  // log while the core is held for good.
  gs_tmr_reg #(
      .WIDTH(1)
  ) u_stopped_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (fault_o && !ctrl_q[CTRL_ACTION]),
      .d_i   (1'b1),
      .q_o   (stopped_q),
      .err_o (err[4])
  );

  assign open_o         = open_q;
  assign close_o        = close_q;
  assign ctrl_o         = ctrl_q;
  assign count_o        = count_q;
  assign enabled_o      = ctrl_q[CTRL_ENABLE];
  assign action_reset_o = ctrl_q[CTRL_ACTION];
  assign tmr_err_o      = |err;

endmodule
