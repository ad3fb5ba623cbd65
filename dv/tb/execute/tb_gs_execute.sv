// Random instruction stream through X, M and W against a reference model of the stage.
module tb_gs_execute;
  import gs_pkg::*;
  import tb_execute_pkg::*;

  localparam int unsigned RUN_CYCLES = 30000;
  localparam int unsigned UPSET_FROM_CYCLE = RUN_CYCLES / 2;  // second half runs with upsets
  localparam int unsigned NUM_UPSET_TARGETS = 9;
  localparam int unsigned DIV_STALL_CYCLES = 33;

  typedef enum {
    KIND_ALU_REG,
    KIND_ALU_IMM,
    KIND_LUI,
    KIND_AUIPC,
    KIND_BRANCH,
    KIND_JAL,
    KIND_JALR,
    KIND_LOAD,
    KIND_STORE,
    KIND_MUL,
    KIND_DIV,
    KIND_CSR,
    NUM_KINDS
  } kind_e;

  // One instruction with everything the reference predicts for it
  typedef struct packed {
    bit         valid;
    int         id;
    kind_e      kind;
    issue_pkt_t pkt;
    word_t      rs1;           // operands X must use, bypassed or from the packet
    word_t      rs2;
    int         producer;      // id of the DTCM load a bypassed operand comes from
    int         held_cycles;
    bit         live;
    bit         control;
    bit         taken;
    word_t      npc;
    bit         mispredict;
    bp_kind_e   bp_kind;
    word_t      result;
    bit         check_result;
    word_t      addr;
    exc_t       lsu_exc;
    region_e    lsu_region;
    bit         lsu_uncorr;
    bit         data_ready;    // DTCM load, or a don't-care level for other kinds
    exc_t       exc;
    int         stall_cycles;
  } item_t;

  logic clk;
  logic rst_n;

  gs_pipe_if pipe ();
  gs_issue_if issue ();
  gs_fe_ctrl_if fe ();
  gs_fwd_if fwd ();
  gs_lsu_if lsu ();
  gs_wb_if wb ();

  logic                         stall;
  logic                         redirect;
  word_t                        redirect_pc;
  logic         [BP_META_W-1:0] redirect_bp_meta;
  stage_flags_t                 tmr_err;

  gs_pipe_ctrl u_pipe_ctrl (.pipe(pipe));

  gs_execute u_execute (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .pipe              (pipe),
      .issue             (issue),
      .fe                (fe),
      .fwd               (fwd),
      .lsu               (lsu),
      .wb                (wb),
      .stall_o           (stall),
      .redirect_o        (redirect),
      .redirect_pc_o     (redirect_pc),
      .redirect_bp_meta_o(redirect_bp_meta),
      .tmr_err_o         (tmr_err)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  tb_random rng;
  tb_random env_rng;
  int       errors;
  int       next_id;

  function automatic word_t load_value(word_t addr);
    return {addr[15:0], ~addr[31:16]} ^ 32'h5A5A_0F0F;
  endfunction

  function automatic bit is_link(reg_addr_t register);
    return register == 5'd1 || register == 5'd5;
  endfunction

  // A producer is a DTCM load entering the M-to-W register at the edge where
  // the new item enters X. Its operands may then be marked for the bypass.
  function automatic item_t make_item(input item_t producer);
    item_t item;
    ctrl_t ctrl;
    word_t a;
    word_t b;
    word_t length;
    word_t sequential;
    word_t target;
    word_t predicted;
    bit    condition;

    item                = '0;
    item.valid          = 1'b1;
    item.id             = next_id++;
    item.kind           = kind_e'(rng.below(NUM_KINDS));

    ctrl                = '0;
    ctrl.rd             = reg_addr_t'(rng.below(NUM_REGS));
    ctrl.rs1            = reg_addr_t'(rng.below(NUM_REGS));
    ctrl.rs2            = reg_addr_t'(rng.below(NUM_REGS));
    ctrl.imm            = rng.chance(50) ? word_t'(rng.below(4096)) - word_t'(2048) : rng.word();
    ctrl.alu_op         = ALU_ADD;
    ctrl.opa_sel        = OPA_RS1;
    ctrl.opb_sel        = OPB_IMM;
    ctrl.branch         = BR_NONE;
    ctrl.mem_size       = MEM_WORD;
    ctrl.mul_op         = MUL_MUL;
    ctrl.div_op         = DIV_DIV;
    ctrl.csr_op         = CSR_RW;
    ctrl.result_src     = RES_ALU;

    item.pkt.pc         = rng.word() & ~word_t'(1);
    item.pkt.compressed = rng.chance(30);
    item.pkt.rs1_val    = rng.operand();
    item.pkt.rs2_val    = rng.operand();
    item.pkt.bp_meta    = BP_META_W'(rng.below(256));
    item.pkt.instr      = rng.word();
    item.pkt.parcel     = 16'(rng.word());

    case (item.kind)
      KIND_ALU_REG: begin
        ctrl.alu_op  = alu_op_e'(rng.below(10));
        ctrl.opb_sel = OPB_RS2;
        ctrl.rd_we   = 1'b1;
      end
      KIND_ALU_IMM: begin
        ctrl.alu_op = alu_op_e'(rng.below(10));
        ctrl.rd_we  = 1'b1;
      end
      KIND_LUI: begin
        ctrl.alu_op  = ALU_PASS_B;
        ctrl.opa_sel = OPA_ZERO;
        ctrl.imm     = ctrl.imm & 32'hFFFF_F000;
        ctrl.rd_we   = 1'b1;
      end
      KIND_AUIPC: begin
        ctrl.opa_sel = OPA_PC;
        ctrl.imm     = ctrl.imm & 32'hFFFF_F000;
        ctrl.rd_we   = 1'b1;
      end
      KIND_BRANCH: begin
        ctrl.branch = branch_e'(1 + rng.below(6));
        ctrl.imm    = ctrl.imm & ~word_t'(1);
        ctrl.opb_sel = OPB_RS2;
        if (rng.chance(30)) item.pkt.rs2_val = item.pkt.rs1_val;
        if (rng.chance(10)) ctrl.imm = item.pkt.compressed ? 32'd2 : 32'd4;
      end
      KIND_JAL: begin
        ctrl.jal = 1'b1;
        ctrl.imm = ctrl.imm & ~word_t'(1);
        if (rng.chance(10)) ctrl.imm = item.pkt.compressed ? 32'd2 : 32'd4;
        ctrl.result_src = RES_LINK;
        ctrl.rd_we      = rng.chance(80);
        if (rng.chance(40)) ctrl.rd = rng.chance(50) ? 5'd1 : 5'd5;
      end
      KIND_JALR: begin
        ctrl.jalr       = 1'b1;
        ctrl.result_src = RES_LINK;
        ctrl.rd_we      = rng.chance(60);
        if (rng.chance(40)) ctrl.rd = rng.chance(50) ? 5'd1 : 5'd5;
        if (rng.chance(40)) ctrl.rs1 = rng.chance(50) ? 5'd1 : 5'd5;

        // Target on the sequential PC, with either value of bit 0
        if (rng.chance(15)) begin
          item.pkt.rs1_val = item.pkt.pc + (item.pkt.compressed ? 32'd2 : 32'd4) - ctrl.imm
              + word_t'(rng.below(2));
        end
      end
      KIND_LOAD: begin
        ctrl.load         = 1'b1;
        ctrl.mem_size     = mem_size_e'(rng.below(3));
        ctrl.mem_unsigned = rng.chance(50);
        ctrl.result_src   = RES_LOAD;
        ctrl.rd_we        = 1'b1;
      end
      KIND_STORE: begin
        ctrl.store    = 1'b1;
        ctrl.mem_size = mem_size_e'(rng.below(3));
      end
      KIND_MUL: begin
        ctrl.mul        = 1'b1;
        ctrl.mul_op     = mul_op_e'(rng.below(4));
        ctrl.opb_sel    = OPB_RS2;
        ctrl.result_src = RES_MUL;
        ctrl.rd_we      = 1'b1;
      end
      KIND_DIV: begin
        ctrl.div        = 1'b1;
        ctrl.div_op     = div_op_e'(rng.below(4));
        ctrl.opb_sel    = OPB_RS2;
        ctrl.result_src = RES_DIV;
        ctrl.rd_we      = 1'b1;
      end
      default: begin
        ctrl.csr        = 1'b1;
        ctrl.result_src = RES_CSR;
        ctrl.rd_we      = 1'b1;
      end
    endcase

    // Operands from the DTCM load that has just entered the M-to-W register.
    // The packet value is stale, as decode leaves the address sum there.
    item.producer = -1;
    if (producer.valid) begin
      if (item.kind != KIND_LUI && item.kind != KIND_AUIPC && item.kind != KIND_JAL && rng.chance(
              50
          )) begin
        ctrl.rs1 = producer.pkt.ctrl.rd;
        item.pkt.rs1_bypass = 1'b1;
        item.pkt.rs1_val = producer.result;
        item.producer = producer.id;
      end
      if ((ctrl.opb_sel == OPB_RS2 || item.kind == KIND_STORE) && rng.chance(40)) begin
        ctrl.rs2 = producer.pkt.ctrl.rd;
        item.pkt.rs2_bypass = 1'b1;
        item.pkt.rs2_val = producer.result;
        item.producer = producer.id;
      end
    end

    // Rare fetch exceptions and uncorrectable operands
    if (rng.chance(4)) begin
      item.pkt.exc.valid = 1'b1;
      item.pkt.exc.cause = EXC_INSTR_ACCESS;
      item.pkt.exc.tval  = item.pkt.pc;
    end
    item.pkt.rf_uncorr = rng.chance(3);
    item.pkt.ctrl      = ctrl;
    item.live          = !item.pkt.exc.valid && !item.pkt.rf_uncorr;

    // Outcome
    a                  = item.pkt.rs1_val;
    b                  = item.pkt.rs2_val;
    length             = item.pkt.compressed ? 32'd2 : 32'd4;
    sequential         = item.pkt.pc + length;
    case (ctrl.branch)
      BR_EQ:   condition = a == b;
      BR_NE:   condition = a != b;
      BR_LT:   condition = $signed(a) < $signed(b);
      BR_GE:   condition = $signed(a) >= $signed(b);
      BR_LTU:  condition = a < b;
      BR_GEU:  condition = a >= b;
      default: condition = 1'b0;
    endcase
    target                 = ctrl.jalr ? ((a + ctrl.imm) & ~word_t'(1)) : item.pkt.pc + ctrl.imm;
    item.control           = ctrl.jal || ctrl.jalr || ctrl.branch != BR_NONE;
    item.taken             = ctrl.jal || ctrl.jalr || condition;
    item.npc               = item.taken ? target : sequential;

    // Sums and compares that decode forms ahead of X
    item.pkt.sequential_pc = sequential;
    item.pkt.pc_target     = item.pkt.pc + ctrl.imm;

    // Prediction: mostly right for control transfers, sometimes stale
    case (rng.below(
        4
    ))
      0: begin
        item.pkt.pred_taken  = item.taken;
        item.pkt.pred_target = target;
      end
      1: begin
        item.pkt.pred_taken  = item.control && rng.chance(60);
        item.pkt.pred_target = target;
      end
      2: begin
        item.pkt.pred_taken  = rng.chance(50);
        item.pkt.pred_target = rng.chance(30) ? sequential : rng.word() & ~word_t'(1);
      end
      default: begin
        item.pkt.pred_taken  = item.control ? item.taken : rng.chance(10);
        item.pkt.pred_target = item.control ? target : sequential;
      end
    endcase
    item.pkt.pc_target_predicted   = item.pkt.pc_target == item.pkt.pred_target;
    item.pkt.pc_target_sequential  = item.pkt.pc_target == sequential;
    item.pkt.prediction_sequential = item.pkt.pred_target == sequential;
    predicted                      = item.pkt.pred_taken ? item.pkt.pred_target : sequential;
    item.mispredict                = item.npc != predicted;

    if ((ctrl.jal || ctrl.jalr) && ctrl.rd_we && is_link(ctrl.rd)) item.bp_kind = BP_CALL;
    else if (ctrl.jalr && is_link(ctrl.rs1)) item.bp_kind = BP_RETURN;
    else if (ctrl.branch != BR_NONE) item.bp_kind = BP_BRANCH;
    else item.bp_kind = BP_JUMP;

    // Memory side, decided up front so that the M stage can be checked
    item.addr       = a + ctrl.imm;
    item.lsu_region = (ctrl.load && rng.chance(50)) ? REGION_DTCM : region_e'(rng.below(6));
    item.lsu_uncorr = ctrl.load && rng.chance(5);
    item.data_ready = (item.lsu_region == REGION_DTCM) || rng.chance(80);
    if (rng.chance(10)) begin
      item.lsu_exc.valid = 1'b1;
      item.lsu_exc.cause = ctrl.load ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
      item.lsu_exc.tval  = item.addr;
    end
    item.exc = item.pkt.exc;
    if ((ctrl.load || ctrl.store) && !item.pkt.exc.valid && item.lsu_exc.valid)
      item.exc = item.lsu_exc;

    // Value written to rd
    item.check_result = item.live && !ctrl.csr && !ctrl.store;
    case (ctrl.result_src)
      RES_LINK: item.result = sequential;
      RES_LOAD: item.result = load_value(item.addr);
      RES_MUL:  item.result = mul_ref(ctrl.mul_op, a, b);
      RES_DIV:  item.result = div_ref(ctrl.div_op, a, b);
      default: begin
        word_t operand_a;
        word_t operand_b;
        operand_a   = ctrl.opa_sel == OPA_PC ? item.pkt.pc : ctrl.opa_sel == OPA_ZERO ? '0 : a;
        operand_b   = ctrl.opb_sel == OPB_IMM ? ctrl.imm : b;
        item.result = alu_ref(ctrl.alu_op, operand_a, operand_b);
      end
    endcase

    item.rs1 = item.pkt.rs1_val;
    item.rs2 = item.pkt.rs2_val;
    if (item.pkt.rs1_bypass) item.pkt.rs1_val = ~item.rs1;
    if (item.pkt.rs2_bypass) item.pkt.rs2_val = ~item.rs2;
    return item;
  endfunction

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("%0t EXECUTE %s", $time, message);
  endtask

  function automatic bit writes(item_t item);
    return item.pkt.ctrl.rd_we && item.pkt.ctrl.rd != '0;
  endfunction

  item_t x_item;
  item_t m_item;
  item_t w_item;
  int    divides_checked;
  int    redirects_taken;
  int    trainings;
  int    retired;
  int    bypasses;
  int    bypasses_held;  // X cycles on a bypassed operand after its load left W

  task automatic check_x();
    bit leave;
    leave = x_item.valid && !pipe.hold_x && !pipe.flush;
    if (!x_item.valid) begin
      if (redirect || stall || lsu.x_valid || fe.update_valid || fwd.x.valid)
        fail("X empty but a request is raised");
      return;
    end
    if (redirect !== (x_item.live && x_item.mispredict))
      fail($sformatf(
           "id %0d redirect %b expected %b", x_item.id, redirect, x_item.live && x_item.mispredict
           ));
    if (redirect && (redirect_pc !== x_item.npc || redirect_bp_meta !== x_item.pkt.bp_meta))
      fail($sformatf("id %0d redirect pc %h expected %h", x_item.id, redirect_pc, x_item.npc));
    if (lsu.x_valid !== (!x_item.pkt.exc.valid && (x_item.pkt.ctrl.load || x_item.pkt.ctrl.store)))
      fail($sformatf("id %0d lsu request %b", x_item.id, lsu.x_valid));
    if (lsu.x_valid && (lsu.x_addr !== x_item.addr || lsu.x_store_data !== x_item.rs2
        || lsu.x_uncorr !== x_item.pkt.rf_uncorr || lsu.x_load !== x_item.pkt.ctrl.load
        || lsu.x_size !== x_item.pkt.ctrl.mem_size))
      fail($sformatf("id %0d lsu request fields", x_item.id));
    if (stall !== (x_item.live && x_item.pkt.ctrl.div && x_item.stall_cycles < DIV_STALL_CYCLES))
      fail($sformatf("id %0d stall %b after %0d cycles", x_item.id, stall, x_item.stall_cycles));
    if (fwd.x.valid !== writes(x_item) || (fwd.x.valid && fwd.x.rd !== x_item.pkt.ctrl.rd))
      fail($sformatf("id %0d fwd.x valid", x_item.id));
    if (fwd.x.valid && fwd.x.ready && x_item.check_result && fwd.x.value !== x_item.result)
      fail($sformatf("id %0d fwd.x value %h expected %h", x_item.id, fwd.x.value, x_item.result));
    if (fwd.x.valid && x_item.live) begin
      case (x_item.pkt.ctrl.result_src)
        RES_ALU, RES_LINK: if (!fwd.x.ready) fail("fwd.x not ready for ALU or link");
        RES_DIV: if (fwd.x.ready !== !stall) fail("fwd.x ready before the divide finished");
        default: if (fwd.x.ready) fail("fwd.x ready for a value final later");
      endcase
    end

    // Training only as the instruction leaves X
    if (fe.update_valid !== (x_item.live && leave && (x_item.control || x_item.pkt.pred_taken)))
      fail($sformatf("id %0d update_valid %b", x_item.id, fe.update_valid));
    if (fe.update_valid) begin
      trainings++;
      if (fe.update_pc !== x_item.pkt.pc || fe.update_taken !== x_item.taken
          || fe.update_kind !== x_item.bp_kind || fe.update_bp_meta !== x_item.pkt.bp_meta
          || fe.update_compressed !== x_item.pkt.compressed
          || (x_item.taken && fe.update_target !== x_item.npc))
        fail($sformatf(
             "id %0d training fields kind %s expected %s",
             x_item.id,
             fe.update_kind.name(),
             x_item.bp_kind.name()
             ));
    end
    if (pipe.redirect_x_taken) redirects_taken++;
  endtask

  task automatic check_m();
    if (fwd.m.valid !== (m_item.valid && writes(m_item))) fail("fwd.m valid");
    if (!fwd.m.valid) return;
    if (fwd.m.rd !== m_item.pkt.ctrl.rd) fail("fwd.m rd");
    case (m_item.pkt.ctrl.result_src)
      RES_ALU, RES_LINK, RES_DIV: if (!fwd.m.ready) fail("fwd.m not ready");
      default: if (fwd.m.ready) fail("fwd.m ready for a load, multiply or CSR");
    endcase
    if (fwd.m_dtcm_load !== (m_item.pkt.ctrl.load && m_item.lsu_region == REGION_DTCM))
      fail($sformatf("id %0d fwd.m_dtcm_load %b", m_item.id, fwd.m_dtcm_load));
    if (fwd.m.ready && m_item.check_result && fwd.m.value !== m_item.result)
      fail($sformatf("id %0d fwd.m value %h expected %h", m_item.id, fwd.m.value, m_item.result));
  endtask

  task automatic check_w();
    exec_pkt_t pkt;
    pkt = wb.pkt;
    if (wb.valid !== w_item.valid) begin
      fail($sformatf("wb.valid %b expected %b", wb.valid, w_item.valid));
      return;
    end
    if (!w_item.valid) return;
    if (pkt.pc !== w_item.pkt.pc || pkt.npc !== w_item.npc || pkt.ctrl !== w_item.pkt.ctrl)
      fail($sformatf(
           "id %0d W packet pc %h npc %h expected %h %h",
           w_item.id,
           pkt.pc,
           pkt.npc,
           w_item.pkt.pc,
           w_item.npc
           ));
    if (w_item.check_result && (w_item.data_ready || !w_item.pkt.ctrl.load)
        && pkt.result !== w_item.result)
      fail($sformatf(
           "id %0d W result %h expected %h (%s)",
           w_item.id,
           pkt.result,
           w_item.result,
           w_item.kind.name()
           ));
    if (pkt.instr !== w_item.pkt.instr || pkt.parcel !== w_item.pkt.parcel
        || pkt.compressed !== w_item.pkt.compressed || pkt.rs1_val !== w_item.rs1)
      fail($sformatf("id %0d W instruction fields", w_item.id));
    if (pkt.exc !== w_item.exc || pkt.rf_uncorr !== w_item.pkt.rf_uncorr)
      fail($sformatf("id %0d W exception", w_item.id));
    if ((w_item.pkt.ctrl.load || w_item.pkt.ctrl.store)
        && (pkt.mem_region !== w_item.lsu_region || pkt.mem_addr !== w_item.addr
            || pkt.dtcm_uncorr !== (w_item.pkt.ctrl.load && w_item.lsu_uncorr)))
      fail($sformatf("id %0d W memory fields", w_item.id));
    if (w_item.pkt.ctrl.store && pkt.store_data !== w_item.rs2)
      fail($sformatf("id %0d W store data", w_item.id));
  endtask

  // ---------------------------------------------------------------------------
  // UPSETS
  // ---------------------------------------------------------------------------
  // One replica bit of one voted register is flipped. The outputs must not
  // change and the stage flag must show the disagreement until the next edge.
  tb_random upset_rng;
  int       upsets;

  `define TB_FLIP(path, stage_bit)                                         \
    begin                                                                 \
      int unsigned index;                                                 \
      index = upset_rng.below($bits(path.rep_a_q));                       \
      case (replica)                                                      \
        0: path.rep_a_q[index] = ~path.rep_a_q[index];                    \
        1: path.rep_b_q[index] = ~path.rep_b_q[index];                    \
        default: path.rep_c_q[index] = ~path.rep_c_q[index];              \
      endcase                                                             \
      stage = stage_bit;                                                  \
    end

  task automatic inject_upset();
    int unsigned replica;
    stage_e      stage;
    replica = upset_rng.below(3);
    case (upset_rng.below(
        NUM_UPSET_TARGETS
    ))
      0: `TB_FLIP(u_execute.u_div.u_count_q, STAGE_X)
      1: `TB_FLIP(u_execute.u_div.u_state_q, STAGE_X)
      2: `TB_FLIP(u_execute.u_xm_valid_q, STAGE_M)
      3: `TB_FLIP(u_execute.u_xm_pkt_q, STAGE_M)
      4: `TB_FLIP(u_execute.u_mul.u_m_partial_q, STAGE_M)
      5: `TB_FLIP(u_execute.u_mw_valid_q, STAGE_W)
      6: `TB_FLIP(u_execute.u_mw_pkt_q, STAGE_W)
      7: `TB_FLIP(u_execute.u_bypass_q, STAGE_X)
      default: `TB_FLIP(u_execute.u_mul.u_w_product_q, STAGE_W)
    endcase
    upsets++;
    #1;
    if (!tmr_err[stage]) fail($sformatf("upset in stage %s not flagged", stage.name()));
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // Requests from the other stages are driven at the negedge from the model
  always_comb begin
    issue.valid       = x_item.valid;
    issue.pkt         = x_item.pkt;

    lsu.m_data_ready  = m_item.data_ready;
    lsu.m_load_data   = load_value(m_item.addr);
    lsu.m_exc         = m_item.lsu_exc;
    lsu.m_dtcm_uncorr = m_item.lsu_uncorr;
    lsu.m_region      = m_item.lsu_region;
  end

  logic stall_d;
  logic stall_w;
  logic redirect_w;
  logic x_stall;

  assign pipe.stall_d       = stall_d;
  assign pipe.stall_x       = stall || lsu.x_stall;
  assign pipe.stall_w       = stall_w && wb.valid && !redirect_w;
  assign pipe.redirect_x    = redirect;
  assign pipe.redirect_x_pc = redirect_pc;
  assign pipe.redirect_w    = redirect_w;
  assign pipe.redirect_w_pc = 32'h1000_0000;
  assign lsu.x_stall        = x_stall && lsu.x_valid;

  initial begin
    errors          = 0;
    next_id         = 0;
    divides_checked = 0;
    redirects_taken = 0;
    trainings       = 0;
    retired         = 0;
    bypasses        = 0;
    bypasses_held   = 0;
    rng             = new("execute-instruction-mix");
    upset_rng       = new("execute-replica-upsets");
    upsets          = 0;
    env_rng         = new("execute-pipeline-stalls");
    x_item          = '0;
    m_item          = '0;
    w_item          = '0;
    stall_d         = 1'b0;
    stall_w         = 1'b0;
    redirect_w      = 1'b0;
    x_stall         = 1'b0;
    rst_n           = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      bit x_leaves;
      bit flush;
      bit hold_x;
      bit hold_m;
      bit hold_w;
      bit bubble_x;
      bit bubble_m;
      bit x_stalled;
      item_t producer;

      @(negedge clk);
      stall_d    = env_rng.chance(15);
      stall_w    = env_rng.chance(15);
      redirect_w = env_rng.chance(2);
      x_stall    = env_rng.chance(20);
      #1;
      if (x_item.valid && x_item.producer >= 0 && x_item.held_cycles > 0
          && !(w_item.valid && w_item.id == x_item.producer))
        bypasses_held++;
      check_x();
      check_m();
      check_w();
      if (tmr_err !== '0) fail("replica disagreement left after an edge");
      if (cycle >= UPSET_FROM_CYCLE && upset_rng.chance(30)) inject_upset();

      // Stage rule of the microarchitecture, applied to the model after the
      // edge with the decisions that were settled before it
      flush     = pipe.flush;
      hold_x    = pipe.hold_x;
      hold_m    = pipe.hold_m;
      hold_w    = pipe.hold_w;
      bubble_x  = pipe.bubble_x;
      bubble_m  = pipe.bubble_m;
      x_stalled = stall;
      @(posedge clk);
      #1;
      x_leaves = x_item.valid && !hold_x && !flush;
      if (x_leaves && x_item.live && x_item.pkt.ctrl.div) begin
        divides_checked++;
        if (x_item.stall_cycles != DIV_STALL_CYCLES)
          fail($sformatf("id %0d divide stalled X %0d cycles", x_item.id, x_item.stall_cycles));
      end
      if (w_item.valid && !hold_w) retired++;
      if (flush) begin
        w_item = '0;
        m_item = '0;
        x_item = '0;
      end else begin
        producer = '0;
        if (!hold_w && m_item.valid && m_item.pkt.ctrl.load && m_item.lsu_region == REGION_DTCM
            && writes(
                m_item
            ))
          producer = m_item;
        if (!hold_w) w_item = m_item;
        if (!hold_m) m_item = bubble_m ? '0 : x_item;
        if (x_stalled) x_item.stall_cycles++;
        if (hold_x) x_item.held_cycles++;
        if (!hold_x) begin
          if (bubble_x || env_rng.chance(10)) x_item = '0;
          else x_item = make_item(producer);
          if (x_item.producer >= 0) bypasses++;
        end
      end
    end

    $display(
        "tb_gs_execute: %0d instructions, %0d retired, %0d divides, %0d redirects, %0d trainings, %0d bypasses, %0d held bypass cycles, %0d upsets",
        next_id, retired, divides_checked, redirects_taken, trainings, bypasses, bypasses_held,
        upsets);
    if (errors == 0 && retired > RUN_CYCLES / 4 && divides_checked > 50 && redirects_taken > 100
        && bypasses > 500 && bypasses_held > 100 && upsets > 1000)
      $display("PASS tb_gs_execute");
    else $fatal(1, "FAIL tb_gs_execute: %0d errors", errors);
    $finish;
  end

endmodule
