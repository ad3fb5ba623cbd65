// Decode stage: register read, forwarding, hazards and the D-to-X register.
module gs_decode (
    input  logic                 clk_i,
    input  logic                 rst_ni,
           gs_fetch_if.decode    fetch,
           gs_rf_if.reader       rf,
           gs_fwd_if.decode      fwd,
           gs_ckpt_if.decode     ckpt,
           gs_pipe_if.stage      pipe,
           gs_issue_if.decode    issue,
    output logic                 stall_o,
    output gs_pkg::stage_flags_t tmr_err_o
);
  import gs_pkg::*;

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  ctrl_t ctrl;
  logic  fetch_fault;

  // An instruction that already carries a fetch fault is trapped at W, so it
  // must not read, write or wait on any register.
  assign fetch_fault = fetch.pkt.exc.valid || fetch.pkt.itcm_fatal;

  gs_decoder u_decoder (
      .instr_i(fetch.pkt.instr),
      .fault_i(fetch_fault),
      .ctrl_o (ctrl)
  );

  // ---------------------------------------------------------------------------
  // OPERANDS
  // ---------------------------------------------------------------------------
  assign rf.raddr_a = ctrl.rs1;
  assign rf.raddr_b = ctrl.rs2;

  typedef struct packed {
    word_t value;
    logic  waiting;  // youngest producer has no final value yet
    logic  bypass;   // youngest producer is a DTCM load in M
    logic  uncorr;   // value came from a register with a double-bit error
  } operand_t;

  // Youngest producer wins, x0 reads zero and is never forwarded
  function automatic operand_t resolve(input reg_addr_t addr, input fwd_t fwd_x, input fwd_t fwd_m,
                                       input logic m_dtcm_load, input fwd_t fwd_w,
                                       input word_t rf_data, input logic rf_uncorr);
    operand_t result;
    result = '0;
    if (addr == '0) begin
      result.value = '0;
    end else if (fwd_x.valid && (fwd_x.rd == addr)) begin
      result.value   = fwd_x.value;
      result.waiting = !fwd_x.ready;
    end else if (fwd_m.valid && (fwd_m.rd == addr)) begin
      result.value   = fwd_m.value;
      result.bypass  = m_dtcm_load;
      result.waiting = !fwd_m.ready && !m_dtcm_load;
    end else if (fwd_w.valid && (fwd_w.rd == addr)) begin
      result.value   = fwd_w.value;
      result.waiting = !fwd_w.ready;
    end else begin
      result.value  = rf_data;
      result.uncorr = rf_uncorr;
    end
    return result;
  endfunction

  operand_t rs1;
  operand_t rs2;

  assign rs1 = resolve(ctrl.rs1, fwd.x, fwd.m, fwd.m_dtcm_load, fwd.w, rf.rdata_a, rf.uncorr_a);
  assign rs2 = resolve(ctrl.rs2, fwd.x, fwd.m, fwd.m_dtcm_load, fwd.w, rf.rdata_b, rf.uncorr_b);

  // ---------------------------------------------------------------------------
  // HAZARDS
  // ---------------------------------------------------------------------------
  logic operand_wait;
  logic device_wait;
  logic write_wait;
  logic rs1_bypass;
  logic rs2_bypass;
  logic bypass_wait;

  assign operand_wait = (ctrl.rs1_used && rs1.waiting) || (ctrl.rs2_used && rs2.waiting);

  // X takes a DTCM load operand from the M-to-W register in its first cycle,
  // so its consumer may leave D only at the edge where M passes the load to
  // W. While M or W holds, it waits here even if X is empty.
  assign rs1_bypass = ctrl.rs1_used && rs1.bypass;
  assign rs2_bypass = ctrl.rs2_used && rs2.bypass;
  assign bypass_wait = (rs1_bypass || rs2_bypass) && (pipe.hold_m || pipe.hold_w);

  assign device_wait = fwd.dev_pending && (fwd.dev_pending_rd != '0)
                    && ((ctrl.rs1_used && (ctrl.rs1 == fwd.dev_pending_rd))
                     || (ctrl.rs2_used && (ctrl.rs2 == fwd.dev_pending_rd))
                     || (ctrl.rd_we && (ctrl.rd == fwd.dev_pending_rd)));

  // A device load writes its register after it commits, so a younger writer of
  // the same register must not pass an older producer that is not final yet.
  // Otherwise the late return overwrites the younger value.
  assign write_wait = ctrl.rd_we && (ctrl.rd != '0)
                   && ((fwd.x.valid && (fwd.x.rd == ctrl.rd) && !fwd.x.ready)
                    || (fwd.m.valid && (fwd.m.rd == ctrl.rd) && !fwd.m.ready && !fwd.m_dtcm_load)
                    || (fwd.w.valid && (fwd.w.rd == ctrl.rd) && !fwd.w.ready));

  assign stall_o = ckpt.restore_busy
      || (fetch.valid && (operand_wait || device_wait || write_wait || bypass_wait));

  assign fetch.ready = !pipe.hold_d;

  // ---------------------------------------------------------------------------
  // PC-RELATIVE TARGETS
  // ---------------------------------------------------------------------------
  // X has no time for an adder in front of its target compares, so the sums
  // and compares that need no register operand are formed here.
  localparam word_t LENGTH_FULL = word_t'(4);
  localparam word_t LENGTH_COMPRESSED = word_t'(2);

  word_t length;
  word_t jump_offset;
  word_t branch_offset;
  word_t offset;
  word_t sequential_pc;
  word_t pc_target;
  // Both sums wrap around the address space, as the PC does
  /* verilator lint_off UNUSEDSIGNAL */
  logic  sequential_carry;
  logic  pc_target_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign length = fetch.pkt.compressed ? LENGTH_COMPRESSED : LENGTH_FULL;

  // The offset is cut from the instruction beside the decoder, not taken from
  // ctrl.imm, because more load on the decoder's immediate select slows the
  // hazard stall. Bit 3 of the opcode is set for JAL and clear for BRANCH.
  assign jump_offset = {
    {12{fetch.pkt.instr[31]}},
    fetch.pkt.instr[19:12],
    fetch.pkt.instr[20],
    fetch.pkt.instr[30:21],
    1'b0
  };
  assign branch_offset = {
    {20{fetch.pkt.instr[31]}},
    fetch.pkt.instr[7],
    fetch.pkt.instr[30:25],
    fetch.pkt.instr[11:8],
    1'b0
  };
  assign offset = fetch.pkt.instr[3] ? jump_offset : branch_offset;

  gs_prefix_adder u_sequential_adder (
      .a_i    (fetch.pkt.pc),
      .b_i    (length),
      .carry_i(1'b0),
      .sum_o  (sequential_pc),
      .carry_o(sequential_carry)
  );

  gs_prefix_adder u_target_adder (
      .a_i    (fetch.pkt.pc),
      .b_i    (offset),
      .carry_i(1'b0),
      .sum_o  (pc_target),
      .carry_o(pc_target_carry)
  );

  // ---------------------------------------------------------------------------
  // ISSUE PACKET
  // ---------------------------------------------------------------------------
  issue_pkt_t next_pkt;

  always_comb begin
    next_pkt                       = '0;
    next_pkt.pc                    = fetch.pkt.pc;
    next_pkt.instr                 = fetch.pkt.instr;
    next_pkt.compressed            = fetch.pkt.compressed;
    next_pkt.parcel                = fetch.pkt.parcel;
    next_pkt.ctrl                  = ctrl;
    next_pkt.rs1_val               = ctrl.csr_imm ? word_t'(ctrl.rs1) : rs1.value;
    next_pkt.rs2_val               = rs2.value;
    next_pkt.pred_taken            = fetch.pkt.pred_taken;
    next_pkt.pred_target           = fetch.pkt.pred_target;
    next_pkt.bp_meta               = fetch.pkt.bp_meta;
    next_pkt.itcm_fatal            = fetch.pkt.itcm_fatal;
    next_pkt.rf_uncorr             = (ctrl.rs1_used && rs1.uncorr) || (ctrl.rs2_used && rs2.uncorr);
    next_pkt.rs1_bypass            = rs1_bypass;
    next_pkt.rs2_bypass            = rs2_bypass;
    next_pkt.exc                   = fetch.pkt.exc;
    next_pkt.sequential_pc         = sequential_pc;
    next_pkt.pc_target             = pc_target;
    next_pkt.pc_target_predicted   = pc_target == fetch.pkt.pred_target;
    next_pkt.pc_target_sequential  = pc_target == sequential_pc;
    next_pkt.prediction_sequential = sequential_pc == fetch.pkt.pred_target;
    if (!fetch_fault && ctrl.illegal) begin
      next_pkt.exc.valid = 1'b1;
      next_pkt.exc.cause = EXC_ILLEGAL;
      next_pkt.exc.tval  = fetch.pkt.compressed ? word_t'(fetch.pkt.parcel) : fetch.pkt.instr;
    end
  end

  // ---------------------------------------------------------------------------
  // D-TO-X REGISTER
  // ---------------------------------------------------------------------------
  logic take_d;
  logic valid_d;
  logic valid_err;
  logic pkt_err;

  // Flush first, then hold, then bubble, then take D
  assign take_d  = !pipe.flush && !pipe.hold_x && !pipe.bubble_x;
  assign valid_d = take_d && fetch.valid;

  // The packet loads whenever X does not hold, even behind a bubble or a
  // flush, so the late stall and bubble decisions reach only the valid flop.

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_valid_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (pipe.flush || !pipe.hold_x),
      .d_i   (valid_d),
      .q_o   (issue.valid),
      .err_o (valid_err)
  );

  gs_tmr_reg #(
      .WIDTH($bits(issue_pkt_t))
  ) u_pkt_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (!pipe.hold_x),
      .d_i   (next_pkt),
      .q_o   (issue.pkt),
      .err_o (pkt_err)
  );

  always_comb begin
    tmr_err_o          = '0;
    tmr_err_o[STAGE_D] = valid_err || pkt_err;
  end

endmodule
