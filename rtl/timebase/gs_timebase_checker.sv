// Assertions on the timebase, bound into gs_timebase.
`ifndef SYNTHESIS
module gs_timebase_checker
  import gs_pkg::*;
#(
    parameter int unsigned FILL_W = 4  // per channel in TT_FILL
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     req_valid,
    input logic                     req_ready,
    input logic                     rsp_valid,
    input logic                     rsp_err,
    input logic [             31:0] rsp_rdata,
    input logic [             63:0] tb,
    input logic [             63:0] tb_inc,
    input logic [             63:0] step,
    input logic [             63:0] step_inc,
    input logic                     step_now,
    input logic                     armed,
    input logic                     pps_edge,
    input logic [             31:0] pps_count,
    input logic [             63:0] mtime,
    input logic [             63:0] mtimecmp,
    input logic                     irq,
    input logic [NUM_TT*FILL_W-1:0] tt_fill,
    input logic [       NUM_TT-1:0] push,
    input logic [             63:0] push_time,
    input logic                     push_level,
    input logic [       NUM_TT-1:0] accept,
    input logic [       NUM_TT-1:0] fire,
    input logic [       NUM_TT-1:0] late,
    input logic [       NUM_TT-1:0] overflow,
    input logic [       NUM_TT-1:0] tt
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic        out_of_reset_q;
  logic [63:0] tb_next;  // TB of the next cycle, which a fire in this cycle shows

  assign tb_next = step_now ? step : tb_inc;

  always_ff @(posedge clk_i) begin
    out_of_reset_q <= rst_ni;
  end

  // DEVICE PORT
  always_ready :
  assert property (req_ready);

  response_next_cycle :
  assert property (out_of_reset_q |-> rsp_valid == $past(req_valid));

  quiet_when_idle :
  assert property (!rsp_valid |-> !rsp_err && rsp_rdata == '0);

  error_has_no_data :
  assert property (rsp_err |-> rsp_rdata == '0);

  // TIMEBASE
  tb_inc_follows :
  assert property (tb_inc == tb + 64'd1);

  step_inc_follows :
  assert property (step_inc == step + 64'd1);

  tb_counts :
  assert property (out_of_reset_q && !step_now |=> tb == $past(tb) + 64'd1);

  tb_steps :
  assert property (step_now |=> tb == $past(step));

  step_needs_edge :
  assert property (step_now |-> pps_edge && armed);

  pps_counts :
  assert property (pps_edge |=> pps_count == $past(pps_count) + 32'd1);

  // MTIME AND TIMER
  mtime_counts :
  assert property (out_of_reset_q |=> mtime == $past(mtime) + 64'd1);

  irq_registered :
  assert property (out_of_reset_q |=> irq == ($past(mtime) >= $past(mtimecmp)));

  // QUEUES
  for (genvar c = 0; c < NUM_TT; c++) begin : g_queue
    logic [FILL_W-1:0] level;

    assign level = tt_fill[c*FILL_W+:FILL_W];

    fill_bounded :
    assert property (level <= FILL_W'(TT_DEPTH));

    fire_needs_entry :
    assert property (fire[c] |-> level != '0);

    late_only_on_fire :
    assert property (late[c] |-> fire[c]);

    push_splits :
    assert property (push[c] |-> accept[c] != overflow[c]);

    overflow_only_full :
    assert property (overflow[c] |-> level == FILL_W'(TT_DEPTH));

    accept_needs_push :
    assert property (accept[c] |-> push[c]);

    // Previous cycle, kept here to avoid $past on bound combinational nets
    logic [FILL_W-1:0] level_q;
    logic              accept_q;
    logic              fire_q;

    always_ff @(posedge clk_i) begin
      level_q  <= level;
      accept_q <= accept[c];
      fire_q   <= fire[c];
    end

    fill_tracks :
    assert property (out_of_reset_q |-> level == level_q + FILL_W'(accept_q) - FILL_W'(fire_q))
    else
      $error(
          "channel %0d fill %0d, was %0d, accept %b, fire %b", c, level, level_q, accept_q, fire_q
      );

    output_moves_on_fire :
    assert property (out_of_reset_q && !fire[c] |=> $stable(tt[c]));

    // Queue model in push order, the head in slot 0
    logic [63:0] model_time  [TT_DEPTH];
    logic        model_level [TT_DEPTH];
    logic [ 2:0] model_count;
    logic        model_out;
    logic        model_full;
    logic        model_fire;
    logic [ 2:0] model_slot;

    assign model_full = model_count == 3'(TT_DEPTH);
    assign model_fire = model_count != '0 && model_time[0] <= tb_next;
    assign model_slot = model_count - 3'(model_fire);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        model_count <= '0;
        model_out   <= 1'b0;
      end else begin
        model_count <= model_count + 3'(push[c] && !model_full) - 3'(model_fire);
        if (model_fire) model_out <= model_level[0];
        for (int slot = 0; slot < TT_DEPTH; slot++) begin
          if (model_fire && slot < TT_DEPTH - 1) begin
            model_time[slot]  <= model_time[slot+1];
            model_level[slot] <= model_level[slot+1];
          end
          if (push[c] && !model_full && model_slot == 3'(slot)) begin
            model_time[slot]  <= push_time;
            model_level[slot] <= push_level;
          end
        end
      end
    end

    head_fires_at_its_time :
    assert property (model_count != '0 && model_time[0] == tb_next |-> fire[c] && !late[c]);

    head_never_early :
    assert property (fire[c] |-> model_count != '0 && model_time[0] <= tb_next);

    head_never_held_past :
    assert property (model_count != '0 && model_time[0] <= tb_next |-> fire[c]);

    late_only_when_past :
    assert property (fire[c] |-> late[c] == (model_time[0] < tb_next));

    leaves_in_push_order :
    assert property (out_of_reset_q |-> tt[c] == model_out);

    nothing_lost :
    assert property (level == FILL_W'(model_count));

    lost_only_with_overflow :
    assert property (overflow[c] == (push[c] && model_full));
  end

endmodule

bind gs_timebase gs_timebase_checker u_timebase_checker (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_valid (dev.req_valid),
    .req_ready (dev.req_ready),
    .rsp_valid (dev.rsp_valid),
    .rsp_err   (dev.rsp_err),
    .rsp_rdata (dev.rsp_rdata),
    .tb        (tb_q),
    .tb_inc    (tb_inc_q),
    .step      (step),
    .step_inc  (step_inc),
    .step_now  (step_now),
    .armed     (armed),
    .pps_edge  (pps_edge),
    .pps_count (pps_count_q),
    .mtime     (mtime_q),
    .mtimecmp  (mtimecmp),
    .irq       (irq_q),
    .tt_fill   (tt_fill),
    .push      (push),
    .push_time (tt_time),
    .push_level(push_level),
    .accept    (accept),
    .fire      (fire),
    .late      (late),
    .overflow  (overflow),
    .tt        (tt_o)
);
`endif
