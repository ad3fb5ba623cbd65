// Assertions on the execute stages, bound into gs_execute.
`ifndef SYNTHESIS
module gs_execute_checker (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               flush,
    input logic               hold_x,
    input logic               hold_m,
    input logic               hold_w,
    input logic               bubble_m,
    input logic               redirect_taken,
    input logic               x_valid,
    input gs_pkg::word_t      x_pc,
    /* verilator lint_off UNUSEDSIGNAL */
    input gs_pkg::issue_pkt_t x_pkt,           // only the fields that decode forms for X
    /* verilator lint_on UNUSEDSIGNAL */
    input gs_pkg::word_t      x_rs1,
    input gs_pkg::word_t      x_rs2,
    input gs_pkg::word_t      bypass_q,
    input logic               x_live,
    input logic               x_leave,
    input logic               x_memory,
    input logic               div_live,
    input logic               div_setup,
    input logic               div_done,
    input logic               stall_o,
    input logic               redirect_o,
    input logic               update_valid,
    input logic               lsu_x_valid,
    input logic               xm_valid_q,
    input gs_pkg::exec_pkt_t  xm_pkt_q,
    input logic               mw_valid_q,
    input gs_pkg::exec_pkt_t  mw_pkt_q
);
  import gs_pkg::*;

  localparam int unsigned DIV_STALL_CYCLES = XLEN + 1;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ---------------------------------------------------------------------------
  // X STAGE
  // ---------------------------------------------------------------------------
  redirect_needs_live :
  assert property (redirect_o |-> x_live);

  redirect_taken_needs_request :
  assert property (redirect_taken |-> redirect_o && x_leave);

  training_on_leave :
  assert property (update_valid |-> x_live && x_leave);

  memory_request_needs_memory_op :
  assert property (lsu_x_valid |-> x_valid && x_memory);

  // Decode forms these for X, which trusts them without a second adder
  decode_sequential_pc_formed :
  assert property (x_valid |-> x_pkt.sequential_pc == x_pkt.pc + (x_pkt.compressed ? 2 : 4));

  decode_pc_target_formed :
  assert property (x_valid && !x_pkt.exc.valid && (x_pkt.ctrl.jal || x_pkt.ctrl.branch != BR_NONE)
                   |-> x_pkt.pc_target == x_pkt.pc + x_pkt.ctrl.imm);

  decode_compares_formed :
  assert property (x_valid |-> x_pkt.pc_target_predicted == (x_pkt.pc_target == x_pkt.pred_target)
      && x_pkt.pc_target_sequential == (x_pkt.pc_target == x_pkt.sequential_pc)
      && x_pkt.prediction_sequential == (x_pkt.pred_target == x_pkt.sequential_pc));

  // X took its instruction at the last edge
  logic x_first;

  always_ff @(posedge clk_i) x_first <= !hold_x || flush;

  // A bypassed operand comes from its own producer, a DTCM load that has just
  // entered the M-to-W register, and stays with X while X is held
  bypass_rs1_from_producer :
  assert property (x_valid && x_first && x_pkt.rs1_bypass
                   |-> mw_valid_q && mw_pkt_q.ctrl.load && mw_pkt_q.mem_region == REGION_DTCM
                       && mw_pkt_q.ctrl.rd_we && mw_pkt_q.ctrl.rd == x_pkt.ctrl.rs1
                       && x_rs1 == mw_pkt_q.result);

  bypass_rs2_from_producer :
  assert property (x_valid && x_first && x_pkt.rs2_bypass
                   |-> mw_valid_q && mw_pkt_q.ctrl.load && mw_pkt_q.mem_region == REGION_DTCM
                       && mw_pkt_q.ctrl.rd_we && mw_pkt_q.ctrl.rd == x_pkt.ctrl.rs2
                       && x_rs2 == mw_pkt_q.result);

  bypass_kept_while_held :
  assert property (x_valid && (x_pkt.rs1_bypass || x_pkt.rs2_bypass) && hold_x && !flush
                   |=> $stable(
      bypass_q
  ));

  stall_only_for_divide :
  assert property (stall_o |-> div_live && !div_done);

  // A divide holds X for the same count whatever its operands, unless a
  // flush aborts it.
  divide_fixed_latency :
  assert property (disable iff (!rst_ni || flush)
      div_setup |-> stall_o [* DIV_STALL_CYCLES] ##1 div_done);

  divide_restarts_after_flush :
  assert property (flush |=> !div_done);

  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  flush_empties_m_and_w :
  assert property (flush |=> !xm_valid_q && !mw_valid_q);

  bubble_empties_m :
  assert property (bubble_m && !flush |=> !xm_valid_q);

  hold_keeps_m :
  assert property (hold_m && !flush |=> $stable(xm_valid_q) && (!xm_valid_q || $stable(xm_pkt_q)));

  hold_keeps_w :
  assert property (hold_w && !flush |=> $stable(mw_valid_q) && (!mw_valid_q || $stable(mw_pkt_q)));

  m_moves_to_w :
  assert property (!flush && !hold_w |=> mw_valid_q == $past(xm_valid_q));

  x_moves_to_m :
  assert property (x_leave && !bubble_m |=> xm_valid_q && xm_pkt_q.pc == $past(x_pc));

  // ---------------------------------------------------------------------------
  // COVERAGE
  // ---------------------------------------------------------------------------
  divide_completed :
  cover property (div_done && x_leave);

  divide_aborted :
  cover property (stall_o && flush);

  redirect_accepted :
  cover property (redirect_taken);

  redirect_waits_in_x :
  cover property (redirect_o && !x_leave);

  bypass_taken :
  cover property (x_valid && x_first && (x_pkt.rs1_bypass || x_pkt.rs2_bypass));

  bypass_held_after_load_left :
  cover property (x_valid && !x_first && (x_pkt.rs1_bypass || x_pkt.rs2_bypass)
                  && !(mw_valid_q && mw_pkt_q.ctrl.load));

endmodule

bind gs_execute gs_execute_checker u_execute_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush         (flush),
    .hold_x        (hold_x),
    .hold_m        (hold_m),
    .hold_w        (hold_w),
    .bubble_m      (bubble_m),
    .redirect_taken(redirect_taken),
    .x_valid       (x_valid),
    .x_pc          (x_pkt.pc),
    .x_pkt         (x_pkt),
    .x_rs1         (x_rs1),
    .x_rs2         (x_rs2),
    .bypass_q      (bypass_q),
    .x_live        (x_live),
    .x_leave       (x_leave),
    .x_memory      (x_ctrl.load || x_ctrl.store),
    .div_live      (div_live),
    .div_setup     (u_div.setup),
    .div_done      (div_done),
    .stall_o       (stall_o),
    .redirect_o    (redirect_o),
    .update_valid  (fe.update_valid),
    .lsu_x_valid   (lsu.x_valid),
    .xm_valid_q    (xm_valid_q),
    .xm_pkt_q      (xm_pkt_q),
    .mw_valid_q    (mw_valid_q),
    .mw_pkt_q      (mw_pkt_q)
);
`endif
