// Formal harness of one time-tag channel against a queue model and a counting or stepped timebase.
module gs_tt_channel_fv
  import gs_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        push_i,
    input logic [63:0] push_time_i,
    input logic        push_level_i,
    input logic [63:0] step_i,
    input logic        step_now_i,
    input logic        skip_i
);

  localparam int unsigned FILL_W = $clog2(TT_DEPTH + 1);

  logic [      63:0] tb_q;  // TB(n)
  logic [      63:0] tb_inc;
  logic [      63:0] tb_next;  // TB(n+1)
  logic              started_q = 1'b0;

  logic              level;
  logic [FILL_W-1:0] fill;
  logic              accept;
  logic              fire;
  logic              late;
  logic              overflow;
  logic              unused_err;

  gs_tt_channel dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i),
      .push_time_i (push_time_i),
      .push_level_i(push_level_i),
      .tb_inc_i    (tb_inc),
      .step_i      (step_i),
      .step_now_i  (step_now_i),
      .level_o     (level),
      .fill_o      (fill),
      .accept_o    (accept),
      .fire_o      (fire),
      .late_o      (late),
      .overflow_o  (overflow),
      .err_o       (unused_err)
  );

  // TIMEBASE
  // The timebase counts by one or takes the step value. With TIMEBASE_SKIPS
  // it may also jump by two without a step, which the channel is not told.
  assign tb_inc = tb_q + 64'd1;

`ifdef TIMEBASE_SKIPS
  assign tb_next = step_now_i ? step_i : (skip_i ? tb_q + 64'd2 : tb_inc);
`else
  assign tb_next = step_now_i ? step_i : tb_inc;
`endif

  always @(posedge clk_i) begin
    tb_q      <= !rst_ni ? 64'd0 : tb_next;
    started_q <= 1'b1;
  end

  // The first edge is a reset edge
  always @(*) if (!started_q) assume (!rst_ni);

  // QUEUE MODEL
  // Entries in push order, the head in slot 0
  logic [      63:0] model_time [TT_DEPTH];
  logic              model_level[TT_DEPTH];
  logic [FILL_W-1:0] model_count;
  logic              model_out;
  logic              model_full;
  logic              model_fire;
  logic              model_late;
  logic [FILL_W-1:0] model_slot;

  assign model_full = model_count == FILL_W'(TT_DEPTH);
  assign model_fire = model_count != '0 && model_time[0] <= tb_next;
  assign model_late = model_fire && model_time[0] < tb_next;
  assign model_slot = model_count - FILL_W'(model_fire);

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      model_count <= '0;
      model_out   <= 1'b0;
    end else begin
      model_count <= model_count + FILL_W'(push_i && !model_full) - FILL_W'(model_fire);
      if (model_fire) model_out <= model_level[0];
      for (int slot = 0; slot < TT_DEPTH; slot++) begin
        if (model_fire && slot < TT_DEPTH - 1) begin
          model_time[slot]  <= model_time[slot+1];
          model_level[slot] <= model_level[slot+1];
        end
        if (push_i && !model_full && model_slot == FILL_W'(slot)) begin
          model_time[slot]  <= push_time_i;
          model_level[slot] <= push_level_i;
        end
      end
    end
  end

  // PROPERTIES
  logic checked;
  assign checked = started_q && rst_ni;

  // The head fires in the cycle before the timebase reaches its time, so
  // the output changes in the cycle that holds that time
  always @(*) if (checked && model_count != '0 && model_time[0] == tb_next) assert (fire && !late);
  always @(*) if (checked && fire) assert (model_count != '0 && model_time[0] <= tb_next);
  always @(*) if (checked && model_count != '0 && model_time[0] <= tb_next) assert (fire);
  always @(*) if (checked) assert (late == (fire && model_time[0] < tb_next));

  // Entries leave in push order
  always @(*) if (checked) assert (level == model_out);

  // A push is kept or flagged, and a kept entry leaves only by firing
  always @(*) if (checked) assert (fill == model_count);
  always @(*) if (checked && push_i) assert (accept != overflow);
  always @(*) if (checked) assert (overflow == (push_i && model_full));

  // The queue holds the model entries, which closes the induction
  for (genvar slot = 0; slot < TT_DEPTH; slot++) begin : g_slot
    always @(*)
      if (checked && FILL_W'(slot) < model_count)
        assert (dut.entry_q[slot].fire_time == model_time[slot]
            && dut.entry_q[slot].level == model_level[slot]);
  end

endmodule
