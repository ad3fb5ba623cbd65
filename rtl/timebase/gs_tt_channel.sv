// Time-tag channel with a 4-deep queue of {time, level} and its output register.
module gs_tt_channel
  import gs_pkg::*;
#(
    parameter int unsigned FILL_W = $clog2(TT_DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [      63:0] push_time_i,
    input  logic              push_level_i,
    input  logic [      63:0] tb_inc_i,      // timebase of the next cycle without a step
    input  logic [      63:0] step_i,
    input  logic              step_now_i,
    output logic              level_o,
    output logic [FILL_W-1:0] fill_o,
    output logic              accept_o,
    output logic              fire_o,        // head leaves at the next edge
    output logic              late_o,
    output logic              overflow_o,
    output logic              err_o
);

  typedef struct packed {
    logic [63:0] fire_time;
    logic        level;
  } entry_t;

  logic   [  FILL_W-1:0] fill_q;
  logic   [  FILL_W-1:0] fill_d;
  logic   [  FILL_W-1:0] write_slot;
  entry_t                entry_q    [TT_DEPTH];
  entry_t                entry_d    [TT_DEPTH];
  entry_t                push_entry;
  logic                  full;
  logic                  accept;
  logic                  due_inc;
  logic                  due_step;
  logic                  past_inc;
  logic                  past_step;
  logic                  fire;
  logic                  late;
  logic                  level_q;
  logic                  fill_err;
  logic                  level_err;
  logic   [TT_DEPTH-1:0] entry_err;

  // ACCEPT OR DROP
  assign full       = (fill_q == FILL_W'(TT_DEPTH));
  assign accept     = push_i && !full;
  assign overflow_o = push_i && full;
  assign push_entry = '{fire_time: push_time_i, level: push_level_i};

  // HEAD COMPARE
  // The head is compared against both values the timebase can take at the
  // next edge, so the pop and the output register need no increment in front
  // of the compare.
  assign due_inc    = entry_q[0].fire_time <= tb_inc_i;
  assign past_inc   = entry_q[0].fire_time < tb_inc_i;
  assign due_step   = entry_q[0].fire_time <= step_i;
  assign past_step  = entry_q[0].fire_time < step_i;

  assign fire       = (fill_q != '0) && (step_now_i ? due_step : due_inc);
  assign late       = fire && (step_now_i ? past_step : past_inc);

  // QUEUE UPDATE
  assign fill_d     = fill_q + FILL_W'(accept) - FILL_W'(fire);
  assign write_slot = fill_q - FILL_W'(fire);

  always_comb begin
    for (int slot = 0; slot < TT_DEPTH; slot++) begin
      if (fire && slot < TT_DEPTH - 1) entry_d[slot] = entry_q[slot+1];
      else entry_d[slot] = entry_q[slot];
      if (accept && write_slot == FILL_W'(slot)) entry_d[slot] = push_entry;
    end
  end

  gs_tmr_reg #(
      .WIDTH(FILL_W)
  ) u_fill_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (fill_d),
      .q_o   (fill_q),
      .err_o (fill_err)
  );

  for (genvar slot = 0; slot < TT_DEPTH; slot++) begin : g_slot
    gs_tmr_reg #(
        .WIDTH($bits(entry_t))
    ) u_entry_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (accept || fire),
        .d_i   (entry_d[slot]),
        .q_o   (entry_q[slot]),
        .err_o (entry_err[slot])
    );
  end

  // OUTPUT LEVEL
  gs_tmr_reg #(
      .WIDTH(1)
  ) u_level_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (fire),
      .d_i   (entry_q[0].level),
      .q_o   (level_q),
      .err_o (level_err)
  );

  assign level_o  = level_q;
  assign fill_o   = fill_q;
  assign accept_o = accept;
  assign fire_o   = fire;
  assign late_o   = late;
  assign err_o    = fill_err || level_err || (|entry_err);

endmodule
