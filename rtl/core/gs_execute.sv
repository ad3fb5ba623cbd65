// Execute and memory stages of the pipeline with the X-to-M and M-to-W registers.
module gs_execute (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
           gs_pipe_if.stage                              pipe,
           gs_issue_if.execute                           issue,
           gs_fe_ctrl_if.execute                         fe,
           gs_fwd_if.execute                             fwd,
           gs_lsu_if.execute                             lsu,
           gs_wb_if.execute                              wb,
    output logic                                         stall_o,
    output logic                                         redirect_o,
    output gs_pkg::word_t                                redirect_pc_o,
    output logic                 [gs_pkg::BP_META_W-1:0] redirect_bp_meta_o,
    output gs_pkg::stage_flags_t                         tmr_err_o
);
  import gs_pkg::*;

  // ---------------------------------------------------------------------------
  // PIPELINE DECISIONS
  // ---------------------------------------------------------------------------
  logic flush;
  logic hold_x;
  logic hold_m;
  logic hold_w;
  logic bubble_m;
  logic redirect_taken;

  assign flush          = pipe.flush;
  assign hold_x         = pipe.hold_x;
  assign hold_m         = pipe.hold_m;
  assign hold_w         = pipe.hold_w;
  assign bubble_m       = pipe.bubble_m;
  assign redirect_taken = pipe.redirect_x_taken;

  // ---------------------------------------------------------------------------
  // X: INSTRUCTION
  // ---------------------------------------------------------------------------
  issue_pkt_t x_pkt;
  ctrl_t      x_ctrl;
  logic       x_valid;
  logic       x_live;  // may redirect, train and access memory
  logic       x_leave;  // leaves X at this edge

  assign x_pkt   = issue.pkt;
  assign x_ctrl  = x_pkt.ctrl;
  assign x_valid = issue.valid;
  assign x_live  = x_valid && !x_pkt.exc.valid && !x_pkt.rf_uncorr && !x_pkt.itcm_fatal;
  assign x_leave = x_valid && !hold_x && !flush;

  // ---------------------------------------------------------------------------
  // X: OPERANDS
  // ---------------------------------------------------------------------------
  word_t m_result;  // result of the packet entering the M-to-W register
  word_t bypass_q;  // result field of the M-to-W register, kept while X holds
  word_t x_rs1;
  word_t x_rs2;
  logic  bypass_err;

  // A copy of the result field of the M-to-W register, loaded at the same
  // edges as X. In the first X cycle it equals the M-to-W register, which
  // then holds the load. It keeps the value while X is held, because W can
  // pass the load on first (divider, W waiting for a younger AXI load).
  // Reading the copy keeps the first-cycle select off the operand paths.
  gs_tmr_reg #(
      .WIDTH(XLEN)
  ) u_bypass_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (!hold_x),
      .d_i   (m_result),
      .q_o   (bypass_q),
      .err_o (bypass_err)
  );

  assign x_rs1 = x_pkt.rs1_bypass ? bypass_q : x_pkt.rs1_val;
  assign x_rs2 = x_pkt.rs2_bypass ? bypass_q : x_pkt.rs2_val;

  // ---------------------------------------------------------------------------
  // X: ALU
  // ---------------------------------------------------------------------------
  word_t alu_a;
  word_t alu_b;
  word_t alu_result;

  always_comb begin
    case (x_ctrl.opa_sel)
      OPA_PC:   alu_a = x_pkt.pc;
      OPA_ZERO: alu_a = '0;
      default:  alu_a = x_rs1;
    endcase
  end

  assign alu_b = (x_ctrl.opb_sel == OPB_IMM) ? x_ctrl.imm : x_rs2;

  gs_alu u_alu (
      .op_i    (x_ctrl.alu_op),
      .a_i     (alu_a),
      .b_i     (alu_b),
      .result_o(alu_result)
  );

  // ---------------------------------------------------------------------------
  // X: TARGETS
  // ---------------------------------------------------------------------------
  word_t x_packet_sum;
  word_t x_bypass_sum;
  word_t x_register_sum;
  word_t x_register_target;
  word_t x_target;
  // The address wraps like the PC
  /* verilator lint_off UNUSEDSIGNAL */
  logic  x_packet_carry;
  logic  x_bypass_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Also the load-store address. The bypassed value has an adder of its own,
  // so that the late bypass select only picks a sum and stays off the carry
  // chain of lsu.x_addr.
  gs_prefix_adder u_register_adder (
      .a_i    (x_pkt.rs1_val),
      .b_i    (x_ctrl.imm),
      .carry_i(1'b0),
      .sum_o  (x_packet_sum),
      .carry_o(x_packet_carry)
  );

  gs_prefix_adder u_bypass_adder (
      .a_i    (bypass_q),
      .b_i    (x_ctrl.imm),
      .carry_i(1'b0),
      .sum_o  (x_bypass_sum),
      .carry_o(x_bypass_carry)
  );

  assign x_register_sum = x_pkt.rs1_bypass ? x_bypass_sum : x_packet_sum;

  assign x_register_target = {x_register_sum[XLEN-1:1], 1'b0};
  assign x_target = x_ctrl.jalr ? x_register_target : x_pkt.pc_target;

  // JALR target compares
  logic register_target_predicted;
  logic register_target_sequential;

  gs_target_equal u_predicted_equal (
      .a_i    (x_rs1),
      .b_i    (x_ctrl.imm),
      .c_i    (x_pkt.pred_target),
      .equal_o(register_target_predicted)
  );

  gs_target_equal u_sequential_equal (
      .a_i    (x_rs1),
      .b_i    (x_ctrl.imm),
      .c_i    (x_pkt.sequential_pc),
      .equal_o(register_target_sequential)
  );

  // Mispredict for either outcome, npc != predicted next PC
  logic target_missed;
  logic target_unpredicted;
  logic miss_if_taken;
  logic miss_if_not_taken;

  assign target_missed = x_ctrl.jalr ? !register_target_predicted : !x_pkt.pc_target_predicted;
  assign target_unpredicted = x_ctrl.jalr ? !register_target_sequential : !x_pkt.pc_target_sequential;
  assign miss_if_taken = x_pkt.pred_taken ? target_missed : target_unpredicted;
  assign miss_if_not_taken = x_pkt.pred_taken && !x_pkt.prediction_sequential;

  // ---------------------------------------------------------------------------
  // X: BRANCH OUTCOME
  // ---------------------------------------------------------------------------
  logic x_jump;
  logic x_control;
  logic x_taken;

  assign x_jump    = x_ctrl.jal || x_ctrl.jalr;
  assign x_control = x_jump || (x_ctrl.branch != BR_NONE);

  gs_branch_select u_branch_select (
      .branch_i      (x_ctrl.branch),
      .jump_i        (x_jump),
      .a_i           (x_rs1),
      .b_i           (x_rs2),
      .if_taken_i    ({1'b1, x_live && miss_if_taken}),
      .if_not_taken_i({1'b0, x_live && miss_if_not_taken}),
      .select_o      ({x_taken, redirect_o})
  );

  word_t x_npc;

  assign x_npc = x_taken ? x_target : x_pkt.sequential_pc;

  assign redirect_pc_o = x_npc;
  assign redirect_bp_meta_o = x_pkt.bp_meta;

  // ---------------------------------------------------------------------------
  // X: PREDICTOR TRAINING
  // ---------------------------------------------------------------------------
  logic link_rd;
  logic link_rs1;

  assign link_rd  = x_ctrl.rd_we && (x_ctrl.rd == reg_addr_t'(1) || x_ctrl.rd == reg_addr_t'(5));
  assign link_rs1 = x_ctrl.rs1 == reg_addr_t'(1) || x_ctrl.rs1 == reg_addr_t'(5);

  // A non-control instruction that was predicted taken is reported as a jump
  // that was not taken, which no real jump can be, so the front end drops it.
  always_comb begin
    if ((x_ctrl.jal || x_ctrl.jalr) && link_rd) fe.update_kind = BP_CALL;
    else if (x_ctrl.jalr && link_rs1) fe.update_kind = BP_RETURN;
    else if (x_ctrl.branch != BR_NONE) fe.update_kind = BP_BRANCH;
    else fe.update_kind = BP_JUMP;
  end

  assign fe.update_valid      = x_live && x_leave && (x_control || x_pkt.pred_taken);
  assign fe.update_pc         = x_pkt.pc;
  assign fe.update_target     = x_control ? x_target : x_pkt.sequential_pc;
  assign fe.update_taken      = x_taken;
  assign fe.update_compressed = x_pkt.compressed;
  assign fe.update_bp_meta    = x_pkt.bp_meta;

  // ---------------------------------------------------------------------------
  // X: LOAD-STORE REQUEST
  // ---------------------------------------------------------------------------
  word_t x_mem_addr;

  assign x_mem_addr = x_register_sum;

  assign lsu.x_valid = x_valid && !x_pkt.exc.valid && !x_pkt.itcm_fatal
      && (x_ctrl.load || x_ctrl.store);
  assign lsu.x_load = x_ctrl.load;
  assign lsu.x_store = x_ctrl.store;
  assign lsu.x_addr = x_mem_addr;
  assign lsu.x_size = x_ctrl.mem_size;
  assign lsu.x_unsigned = x_ctrl.mem_unsigned;
  assign lsu.x_store_data = x_rs2;
  assign lsu.x_uncorr = x_pkt.rf_uncorr;

  // ---------------------------------------------------------------------------
  // X: DIVIDER
  // ---------------------------------------------------------------------------
  logic  div_live;
  logic  div_done;
  word_t div_result;
  logic  div_err;

  assign div_live = x_live && x_ctrl.div;

  gs_div u_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (div_live),
      .flush_i   (flush),
      .leave_i   (!hold_x),
      .op_i      (x_ctrl.div_op),
      .dividend_i(x_rs1),
      .divisor_i (x_rs2),
      .stall_o   (stall_o),
      .done_o    (div_done),
      .result_o  (div_result),
      .err_o     (div_err)
  );

  // ---------------------------------------------------------------------------
  // X: RESULT AND PACKET
  // ---------------------------------------------------------------------------
  word_t     x_result;
  exec_pkt_t x_out;

  always_comb begin
    case (x_ctrl.result_src)
      RES_LINK: x_result = x_pkt.sequential_pc;
      RES_DIV:  x_result = div_result;
      default:  x_result = alu_result;
    endcase
  end

  always_comb begin
    x_out             = '0;
    x_out.pc          = x_pkt.pc;
    x_out.npc         = x_npc;
    x_out.instr       = x_pkt.instr;
    x_out.compressed  = x_pkt.compressed;
    x_out.ctrl        = x_ctrl;
    x_out.result      = x_result;
    x_out.rs1_val     = x_rs1;
    x_out.store_data  = x_rs2;
    x_out.mem_addr    = x_mem_addr;
    x_out.mem_region  = REGION_NONE;
    x_out.exc         = x_pkt.exc;
    x_out.itcm_fatal  = x_pkt.itcm_fatal;
    x_out.rf_uncorr   = x_pkt.rf_uncorr;
    x_out.dtcm_uncorr = 1'b0;
    x_out.parcel      = x_pkt.parcel;
  end

  // ---------------------------------------------------------------------------
  // X-TO-M REGISTER
  // ---------------------------------------------------------------------------
  logic      xm_take;
  logic      xm_valid_q;
  exec_pkt_t xm_pkt_q;
  logic      xm_valid_err;
  logic      xm_pkt_err;

  assign xm_take = x_valid && !flush && !hold_m && !bubble_m;

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_xm_valid_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (flush || !hold_m),
      .d_i   (xm_take),
      .q_o   (xm_valid_q),
      .err_o (xm_valid_err)
  );

  gs_tmr_reg #(
      .WIDTH($bits(exec_pkt_t))
  ) u_xm_pkt_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (xm_take),
      .d_i   (x_out),
      .q_o   (xm_pkt_q),
      .err_o (xm_pkt_err)
  );

  // ---------------------------------------------------------------------------
  // M: LOAD-STORE RESULT
  // ---------------------------------------------------------------------------
  logic      m_memory;
  exec_pkt_t m_out;

  assign m_memory = xm_pkt_q.ctrl.load || xm_pkt_q.ctrl.store;

  always_comb begin
    m_out = xm_pkt_q;
    if (m_memory) begin
      m_out.mem_region  = lsu.m_region;
      m_out.dtcm_uncorr = xm_pkt_q.ctrl.load && lsu.m_dtcm_uncorr;
      if (lsu.m_exc.valid && !xm_pkt_q.exc.valid) m_out.exc = lsu.m_exc;
    end
    if (xm_pkt_q.ctrl.load && lsu.m_data_ready) m_out.result = lsu.m_load_data;
  end

  assign m_result = m_out.result;

  // ---------------------------------------------------------------------------
  // M-TO-W REGISTER
  // ---------------------------------------------------------------------------
  logic      mw_take;
  logic      mw_valid_q;
  exec_pkt_t mw_pkt_q;
  logic      mw_valid_err;
  logic      mw_pkt_err;

  assign mw_take = xm_valid_q && !flush && !hold_w;

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_mw_valid_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (flush || !hold_w),
      .d_i   (mw_take),
      .q_o   (mw_valid_q),
      .err_o (mw_valid_err)
  );

  gs_tmr_reg #(
      .WIDTH($bits(exec_pkt_t))
  ) u_mw_pkt_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (mw_take),
      .d_i   (m_out),
      .q_o   (mw_pkt_q),
      .err_o (mw_pkt_err)
  );

  // ---------------------------------------------------------------------------
  // MULTIPLIER
  // ---------------------------------------------------------------------------
  word_t w_mul_result;
  logic  mul_m_err;
  logic  mul_w_err;

  gs_mul u_mul (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .x_take_i  (xm_take && x_ctrl.mul),
      .x_op_i    (x_ctrl.mul_op),
      .x_a_i     (x_rs1),
      .x_b_i     (x_rs2),
      .m_take_i  (mw_take && xm_pkt_q.ctrl.mul),
      .w_op_i    (mw_pkt_q.ctrl.mul_op),
      .w_result_o(w_mul_result),
      .m_err_o   (mul_m_err),
      .w_err_o   (mul_w_err)
  );

  // ---------------------------------------------------------------------------
  // W: RESULT SELECT
  // ---------------------------------------------------------------------------
  always_comb begin
    wb.pkt = mw_pkt_q;
    if (mw_pkt_q.ctrl.mul) wb.pkt.result = w_mul_result;
  end

  assign wb.valid = mw_valid_q;

  assign wb.m_take = mw_take;
  assign wb.m_pkt  = m_out;

  // ---------------------------------------------------------------------------
  // FORWARDING
  // ---------------------------------------------------------------------------
  function automatic logic writes_register(input logic rd_we, input reg_addr_t rd);
    return rd_we && (rd != '0);
  endfunction

  assign fwd.x.valid = x_valid && writes_register(x_ctrl.rd_we, x_ctrl.rd);
  assign fwd.x.rd = x_ctrl.rd;
  assign fwd.x.ready = (x_ctrl.result_src == RES_ALU) || (x_ctrl.result_src == RES_LINK)
      || (x_ctrl.result_src == RES_DIV && div_done);
  assign fwd.x.value = x_result;

  // Load data is never forwarded from M. A DTCM load is flagged instead, and
  // its consumer takes the value in X from the M-to-W register.
  assign fwd.m.valid = xm_valid_q && writes_register(xm_pkt_q.ctrl.rd_we, xm_pkt_q.ctrl.rd);
  assign fwd.m.rd = xm_pkt_q.ctrl.rd;
  assign fwd.m.ready = (xm_pkt_q.ctrl.result_src == RES_ALU) || (xm_pkt_q.ctrl.result_src == RES_LINK)
      || (xm_pkt_q.ctrl.result_src == RES_DIV);
  assign fwd.m.value = xm_pkt_q.result;
  assign fwd.m_dtcm_load = xm_valid_q && xm_pkt_q.ctrl.load && (lsu.m_region == REGION_DTCM);

  // ---------------------------------------------------------------------------
  // DISAGREEMENT FLAGS
  // ---------------------------------------------------------------------------
  always_comb begin
    tmr_err_o          = '0;
    tmr_err_o[STAGE_X] = div_err || bypass_err;
    tmr_err_o[STAGE_M] = xm_valid_err || xm_pkt_err || mul_m_err;
    tmr_err_o[STAGE_W] = mw_valid_err || mw_pkt_err || mul_w_err;
  end

endmodule
