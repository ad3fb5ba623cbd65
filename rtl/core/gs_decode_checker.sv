// Assertions on the decode stage, bound into every gs_decode.
`ifndef SYNTHESIS
module gs_decode_checker (
    input logic              clk_i,
    input logic              rst_ni,
          gs_fetch_if.decode fetch,
          gs_fwd_if.decode   fwd,
          gs_ckpt_if.decode  ckpt,
          gs_pipe_if.stage   pipe,
          gs_issue_if.decode issue,
    input logic              stall_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input gs_pkg::ctrl_t     ctrl      // only the operand and action fields are checked
    /* verilator lint_on UNUSEDSIGNAL */
);
  import gs_pkg::*;

  logic leaves_d;
  logic issues;
  logic rs1_live;
  logic rs2_live;
  logic x_for_rs1;
  logic m_for_rs1;
  logic w_for_rs1;
  logic x_for_rs2;
  logic m_for_rs2;
  logic w_for_rs2;
  logic m_passes;

  assign leaves_d  = fetch.valid && !pipe.hold_d && !pipe.flush;
  assign issues    = leaves_d && !pipe.bubble_x;
  assign rs1_live  = ctrl.rs1_used && ctrl.rs1 != '0;
  assign rs2_live  = ctrl.rs2_used && ctrl.rs2 != '0;
  assign x_for_rs1 = fwd.x.valid && fwd.x.rd == ctrl.rs1;
  assign m_for_rs1 = fwd.m.valid && fwd.m.rd == ctrl.rs1;
  assign w_for_rs1 = fwd.w.valid && fwd.w.rd == ctrl.rs1;
  assign x_for_rs2 = fwd.x.valid && fwd.x.rd == ctrl.rs2;
  assign m_for_rs2 = fwd.m.valid && fwd.m.rd == ctrl.rs2;
  assign w_for_rs2 = fwd.w.valid && fwd.w.rd == ctrl.rs2;
  assign m_passes  = !pipe.hold_m && !pipe.hold_w;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // HANDSHAKE
  ready_follows_hold :
  assert property (fetch.ready == !pipe.hold_d);
  stall_known :
  assert property (!$isunknown(stall_o));
  front_end_holds_d :
  assert property (fetch.valid && !fetch.ready && !pipe.flush && !pipe.redirect_x_taken
                   |=> fetch.valid && $stable(
      fetch.pkt
  ));

  // D-TO-X REGISTER
  flush_empties :
  assert property (pipe.flush |=> !issue.valid);
  hold_keeps :
  assert property (!pipe.flush && pipe.hold_x |=> $stable(issue.valid) && $stable(issue.pkt));
  bubble_empties :
  assert property (!pipe.flush && !pipe.hold_x && pipe.bubble_x |=> !issue.valid);
  takes_d :
  assert property (issues |=> issue.valid);
  no_x0_write :
  assert property (issue.valid |-> !(issue.pkt.ctrl.rd_we && issue.pkt.ctrl.rd == '0));
  uncorr_needs_operand :
  assert property (issue.valid && issue.pkt.rf_uncorr
                   |-> issue.pkt.ctrl.rs1_used || issue.pkt.ctrl.rs2_used);
  illegal_trapped :
  assert property (issue.valid && issue.pkt.ctrl.illegal && !issue.pkt.itcm_fatal |-> issue.pkt.exc.valid);
  fatal_word_not_illegal :
  assert property (issue.valid && issue.pkt.itcm_fatal && issue.pkt.exc.valid |-> issue.pkt.exc.cause != EXC_ILLEGAL);

  // HAZARDS
  restore_holds_d :
  assert property (ckpt.restore_busy |-> stall_o);
  rs1_not_early :
  assert property (leaves_d && rs1_live
                   |-> (x_for_rs1 ? fwd.x.ready : m_for_rs1 ? fwd.m.ready || (fwd.m_dtcm_load && m_passes)
                        : w_for_rs1 ? fwd.w.ready : 1'b1));
  rs2_not_early :
  assert property (leaves_d && rs2_live
                   |-> (x_for_rs2 ? fwd.x.ready : m_for_rs2 ? fwd.m.ready || (fwd.m_dtcm_load && m_passes)
                        : w_for_rs2 ? fwd.w.ready : 1'b1));
  marked_from_dtcm_load :
  assert property (issues |=> issue.pkt.rs1_bypass == $past(
      rs1_live && !x_for_rs1 && m_for_rs1 && fwd.m_dtcm_load
  ) && issue.pkt.rs2_bypass == $past(
      rs2_live && !x_for_rs2 && m_for_rs2 && fwd.m_dtcm_load
  ));
  device_register_held :
  assert property (leaves_d && fwd.dev_pending && fwd.dev_pending_rd != '0
                   |-> !(rs1_live && ctrl.rs1 == fwd.dev_pending_rd)
                       && !(rs2_live && ctrl.rs2 == fwd.dev_pending_rd)
                       && !(ctrl.rd_we && ctrl.rd == fwd.dev_pending_rd));
  fault_has_no_action :
  assert property (fetch.valid && (fetch.pkt.exc.valid || fetch.pkt.itcm_fatal)
                   |-> !ctrl.rd_we && !ctrl.load && !ctrl.store && !ctrl.csr
                       && !ctrl.jal && !ctrl.jalr && ctrl.branch == BR_NONE);

  // FORWARDED VALUES
  x0_reads_zero :
  assert property (issues && ctrl.rs1_used && ctrl.rs1 == '0 |=> issue.pkt.rs1_val == '0);
  rs1_from_x :
  assert property (issues && rs1_live && x_for_rs1 |=> issue.pkt.rs1_val == $past(fwd.x.value));
  rs1_from_m :
  assert property (issues && rs1_live && !x_for_rs1 && m_for_rs1 |=> issue.pkt.rs1_val == $past(
      fwd.m.value
  ));
  rs1_from_w :
  assert property (issues && rs1_live && !x_for_rs1 && !m_for_rs1 && w_for_rs1
                   |=> issue.pkt.rs1_val == $past(
      fwd.w.value
  ));
  rs2_from_x :
  assert property (issues && rs2_live && x_for_rs2 |=> issue.pkt.rs2_val == $past(fwd.x.value));
  rs2_from_m :
  assert property (issues && rs2_live && !x_for_rs2 && m_for_rs2 |=> issue.pkt.rs2_val == $past(
      fwd.m.value
  ));
  rs2_from_w :
  assert property (issues && rs2_live && !x_for_rs2 && !m_for_rs2 && w_for_rs2
                   |=> issue.pkt.rs2_val == $past(
      fwd.w.value
  ));

  cover_forward_x :
  cover property (leaves_d && rs1_live && x_for_rs1);
  cover_load_use_stall :
  cover property (fetch.valid && stall_o && m_for_rs1 && !fwd.m.ready);
  cover_bypass_issue :
  cover property (issues && rs1_live && !x_for_rs1 && m_for_rs1 && fwd.m_dtcm_load);
  cover_bypass_wait :
  cover property (fetch.valid && stall_o && m_for_rs1 && fwd.m_dtcm_load && !m_passes);
  cover_device_stall :
  cover property (fetch.valid && stall_o && fwd.dev_pending);
  cover_illegal :
  cover property (leaves_d && ctrl.illegal);

endmodule

bind gs_decode gs_decode_checker u_decode_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .fetch  (fetch),
    .fwd    (fwd),
    .ckpt   (ckpt),
    .pipe   (pipe),
    .issue  (issue),
    .stall_o(stall_o),
    .ctrl   (ctrl)
);
`endif
