// Fetch stages F1 to F3 and the instruction register of D.
module gs_frontend (
    input  logic                  clk_i,
    input  logic                  rst_ni,
           gs_fe_ctrl_if.frontend ctrl,
           gs_fetch_if.frontend   fetch,
           gs_tcm_if.requester    itcm,
           gs_scrub_if.owner      scrub,
           gs_pmp_if.checker_port pmp,
    output gs_pkg::err_event_t    event_o,
    output gs_pkg::stage_flags_t  tmr_err_o
);
  import gs_pkg::*;

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam int unsigned RAS_DEPTH = 4;
  localparam int unsigned RAS_PTR_W = $clog2(RAS_DEPTH);
  localparam int unsigned HALF_W = 15;  // halfword offset inside the ITCM

  localparam logic [6:0] OP_BRANCH = 7'b1100011;
  localparam logic [6:0] OP_JAL = 7'b1101111;
  localparam logic [6:0] OP_JALR = 7'b1100111;

  typedef logic [HALF_W-1:0] half_addr_t;
  typedef logic [RAS_PTR_W-1:0] ras_ptr_t;

  // Prediction state of one parcel
  typedef struct packed {
    ras_ptr_t   ras_ptr;      // stack pointer before this word's prediction
    logic       mark;         // last parcel of a predicted-taken transfer
    logic       mark_branch;  // prediction came from a conditional branch entry
    logic       mark_push;
    logic       mark_pop;
    half_addr_t target;
  } parcel_pred_t;

  // One 16-bit parcel in the F3 queue
  typedef struct packed {
    logic [15:0]  data;
    logic         fault;  // fetch not permitted
    logic         fatal;  // uncorrectable ITCM word
    parcel_pred_t pred;
  } parcel_t;

  localparam int unsigned PARCEL_W = $bits(parcel_t);

  // Word in F2
  typedef struct packed {
    logic       valid;
    logic       itcm;         // address inside the ITCM
    logic       sent;         // read sent to the ITCM, even if dropped since
    word_t      pc;
    logic       pred;
    logic       pred_offset;
    logic       pred_branch;
    logic       pred_push;
    logic       pred_pop;
    half_addr_t target;
    ras_ptr_t   ras_ptr;
  } f2_t;

  localparam int unsigned F2_W = $bits(f2_t);

  // BTB training and removal, written into the array in the next cycle
  typedef struct packed {
    logic       update_valid;
    half_addr_t update_half;       // halfword of the last parcel
    logic       update_taken;
    half_addr_t update_target;
    bp_kind_e   update_kind;
    logic       invalidate_valid;
    half_addr_t invalidate_half;
  } btb_write_t;

  // Predictor metadata carried with every instruction
  typedef struct packed {
    logic [3:0] reserved;
    logic       ras_used;
    logic       predicted;
    logic [1:0] ras_ptr;    // pointer after this instruction's own stack effect
  } bp_meta_t;

  // ---------------------------------------------------------------------------
  // DECLARATIONS
  // ---------------------------------------------------------------------------
  // F1
  word_t                       pc_q;
  word_t                       pc_d;
  logic                        redirect_first_q;
  logic                        held_q;
  logic                        fetch_go;
  logic                        restart_first;
  logic                        in_itcm;
  logic                        credit_ok;
  logic                        fetch_want;
  logic                        port_free;
  logic                        f1_fire;
  logic                        fetch_port;
  logic                        btb_hit;
  logic                        btb_offset;
  half_addr_t                  btb_target;
  bp_kind_e                    btb_kind;
  logic                        btb_taken;
  logic                        pred_hit;
  logic                        pred_taken;
  half_addr_t                  pred_target;
  half_addr_t                  call_return;
  word_t                       seq_pc;
  ras_ptr_t                    ras_ptr;
  half_addr_t                  ras_top;
  logic                        ras_repair;
  ras_ptr_t                    ras_repair_ptr;
  logic                        ras_push;
  logic                        ras_pop;
  ras_ptr_t                    ras_base;
  half_addr_t                  ras_push_addr;
  logic                        update_valid;
  word_t                       update_last;
  btb_write_t                  btb_write_q;
  btb_write_t                  btb_write_d;

  // F2
  f2_t                         f2_q;
  f2_t                         f2_d;
  word_t                       f2_data;
  code_t                       f2_code;
  logic                        f2_single;
  logic                        f2_double;
  logic                        pmp_allow;
  logic                        f2_fault;
  logic                        f2_fatal;
  logic                        f2_read;
  logic         [         1:0] half_valid;
  parcel_t                     half_parcel        [2];
  logic         [         1:0] push_count;
  logic         [PARCEL_W-1:0] push_data          [2];
  err_event_t                  event_d;
  logic                        scrub_gnt;
  logic                        wb_valid_q;
  tcm_addr_t                   wb_addr_q;
  code_t                       wb_code_q;
  logic                        wb_fire;
  logic                        wb_scrub_hit;
  logic                        wb_capture;
  logic                        wb_valid_d;
  logic                        wb_pending_same;

  // F3
  logic         [PARCEL_W-1:0] head_raw           [2];
  parcel_t                     head               [2];
  logic         [ COUNT_W-1:0] queue_count;
  logic         [         1:0] pop_count;
  word_t                       cur_pc_q;
  word_t                       cur_pc_d;
  logic                        halted_q;
  logic                        halted_d;
  logic                        is_wide;
  logic                        complete;
  parcel_pred_t                last_parcel;
  word_t                       expanded;
  word_t                       instr;
  logic                        trap_fault;
  logic                        trap_fatal;
  logic                        trap;
  logic         [         6:0] opcode;
  logic                        is_branch;
  logic                        is_jump;
  logic                        is_call;
  logic                        is_return;
  logic                        misparse;
  logic                        mark_here;
  logic                        class_ok;
  logic                        fix;
  logic                        emit;
  logic                        f3_pred;
  word_t                       f3_target;
  word_t                       f3_next;
  word_t                       f3_last_addr;
  half_addr_t                  f3_mark_half;
  ras_ptr_t                    f3_mark_ptr;
  logic                        f3_push;
  logic                        f3_pop;
  bp_meta_t                    f3_meta;
  exc_t                        f3_exc;
  logic                        halt_set;
  logic                        fe_flush;
  logic                        stranded;

  // D
  logic                        d_valid_q;
  logic                        d_load;
  fetch_pkt_t                  d_pkt_q;
  fetch_pkt_t                  d_pkt_d;

  logic                        pc_err;
  logic                        redirect_first_err;
  logic                        held_err;
  logic                        btb_err;
  logic                        btb_write_err;
  logic                        ras_err;
  logic                        predictor_err;
  logic                        f2_err;
  logic                        queue_err;
  logic         [         4:0] f3_err;
  logic         [         1:0] d_err;

  // ---------------------------------------------------------------------------
  // F1: NEXT PC AND ITCM REQUEST
  // ---------------------------------------------------------------------------
  assign in_itcm = (pc_q & ITCM_MASK) == ITCM_BASE;

  // Room for everything already in flight plus this word
  assign credit_ok = queue_count <= COUNT_W'(QUEUE_DEPTH - 2 - (f2_q.valid ? 2 : 0));
  // No fetch request leaves while the unit is held in reset
  assign fetch_go = rst_ni && ctrl.fetch_enable && scrub.init_done;
  assign fetch_want = fetch_go && !halted_q && credit_ok;

  // The first cycle out of reset or hold has the port like the first one after
  // a redirect, so the restart latency does not depend on the scrub phase.
  assign restart_first = held_q && fetch_go;
  assign port_free = redirect_first_q || restart_first || !scrub.req;
  assign f1_fire = fetch_want && (!in_itcm || port_free);
  assign fetch_port = f1_fire && in_itcm;

  gs_btb u_btb (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lookup_word_i      (pc_q[TCM_ADDR_W+1:2]),
      .lookup_hit_o       (btb_hit),
      .lookup_offset_o    (btb_offset),
      .lookup_target_o    (btb_target),
      .lookup_kind_o      (btb_kind),
      .lookup_taken_o     (btb_taken),
      .update_valid_i     (btb_write_q.update_valid),
      .update_word_i      (btb_write_q.update_half[HALF_W-1:1]),
      .update_offset_i    (btb_write_q.update_half[0]),
      .update_taken_i     (btb_write_q.update_taken),
      .update_target_i    (btb_write_q.update_target),
      .update_kind_i      (btb_write_q.update_kind),
      .invalidate_valid_i (btb_write_q.invalidate_valid),
      .invalidate_word_i  (btb_write_q.invalidate_half[HALF_W-1:1]),
      .invalidate_offset_i(btb_write_q.invalidate_half[0]),
      .err_o              (btb_err)
  );

  // An entry before the first fetched halfword belongs to another path
  assign pred_hit = in_itcm && btb_hit && (btb_offset >= pc_q[1]);
  assign pred_taken = pred_hit && ((btb_kind != BP_BRANCH) || btb_taken);
  assign pred_target = (btb_kind == BP_RETURN) ? ras_top : btb_target;
  assign call_return = {pc_q[HALF_W:2], btb_offset} + HALF_W'(1);
  assign seq_pc = {pc_q[31:2] + 30'd1, 2'b00};

  always_comb begin
    if (ctrl.redirect_valid) pc_d = {ctrl.redirect_pc[31:1], 1'b0};
    else if (fix || stranded) pc_d = cur_pc_q;
    else if (f1_fire && pred_taken) pc_d = ITCM_BASE | {16'b0, pred_target, 1'b0};
    else if (f1_fire) pc_d = seq_pc;
    else pc_d = pc_q;
  end

  gs_tmr_reg #(
      .WIDTH      (XLEN),
      .RESET_VALUE(RESET_PC)
  ) u_pc_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (pc_d),
      .q_o   (pc_q),
      .err_o (pc_err)
  );

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_redirect_first_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (ctrl.redirect_valid),
      .q_o   (redirect_first_q),
      .err_o (redirect_first_err)
  );

  gs_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_held_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (!(ctrl.fetch_enable && scrub.init_done)),
      .q_o   (held_q),
      .err_o (held_err)
  );

  // Training keys on the halfword of the last parcel, the one F1 sees first
  assign update_last = ctrl.update_pc + (ctrl.update_compressed ? 32'd0 : 32'd2);
  assign update_valid = ctrl.update_valid
      && ((update_last & ITCM_MASK) == ITCM_BASE)
      && (!ctrl.update_taken || ((ctrl.update_target & ITCM_MASK) == ITCM_BASE));

  // ---------------------------------------------------------------------------
  // BTB WRITE REGISTER
  // ---------------------------------------------------------------------------
  // Training from X reaches the BTB a cycle late, because it arrives too late
  // in the cycle for the entries. Removals from F3 wait with it, so the two
  // keep their order, and the lookup sees the pending write.
  always_comb begin
    btb_write_d                  = '0;
    btb_write_d.update_valid     = update_valid;
    btb_write_d.update_half      = update_last[HALF_W:1];
    btb_write_d.update_taken     = ctrl.update_taken;
    btb_write_d.update_target    = ctrl.update_target[HALF_W:1];
    btb_write_d.update_kind      = ctrl.update_kind;
    btb_write_d.invalidate_valid = fix;
    btb_write_d.invalidate_half  = f3_mark_half;
  end

  gs_tmr_reg #(
      .WIDTH($bits(btb_write_t))
  ) u_btb_write_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (btb_write_d),
      .q_o   (btb_write_q),
      .err_o (btb_write_err)
  );

  // ---------------------------------------------------------------------------
  // RETURN STACK
  // ---------------------------------------------------------------------------
  // A W redirect leaves the pointer alone; its metadata is not meaningful.
  assign ras_repair = (ctrl.redirect_valid && ctrl.redirect_from_x) || (!ctrl.redirect_valid && fix);
  assign ras_repair_ptr = ctrl.redirect_valid ? ctrl.redirect_bp_meta[RAS_PTR_W-1:0] : f3_mark_ptr;

  always_comb begin
    ras_push      = 1'b0;
    ras_pop       = 1'b0;
    ras_base      = ras_ptr;
    ras_push_addr = call_return;
    if (f3_push || f3_pop) begin
      ras_push      = f3_push;
      ras_pop       = f3_pop;
      ras_base      = head[0].pred.ras_ptr;
      ras_push_addr = f3_next[HALF_W:1];
    end else if (f1_fire && pred_taken && !fe_flush) begin
      ras_push = (btb_kind == BP_CALL);
      ras_pop  = (btb_kind == BP_RETURN);
    end
  end

  gs_ras #(
      .DEPTH (RAS_DEPTH),
      .ADDR_W(HALF_W)
  ) u_ras (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .top_o         (ras_top),
      .ptr_o         (ras_ptr),
      .repair_valid_i(ras_repair),
      .repair_ptr_i  (ras_repair_ptr),
      .push_i        (ras_push),
      .pop_i         (ras_pop),
      .base_ptr_i    (ras_base),
      .push_addr_i   (ras_push_addr),
      .err_o         (ras_err)
  );

  // ---------------------------------------------------------------------------
  // F1 TO F2
  // ---------------------------------------------------------------------------
  always_comb begin
    f2_d             = '0;
    f2_d.valid       = f1_fire && !fe_flush;
    f2_d.itcm        = in_itcm;
    f2_d.sent        = fetch_port;
    f2_d.pc          = pc_q;
    f2_d.pred        = pred_taken;
    f2_d.pred_offset = btb_offset;
    f2_d.pred_branch = (btb_kind == BP_BRANCH);
    f2_d.pred_push   = (btb_kind == BP_CALL);
    f2_d.pred_pop    = (btb_kind == BP_RETURN);
    f2_d.target      = pred_target;
    f2_d.ras_ptr     = ras_ptr;
  end

  gs_tmr_reg #(
      .WIDTH(F2_W)
  ) u_f2_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (f2_d),
      .q_o   (f2_q),
      .err_o (f2_err)
  );

  // ---------------------------------------------------------------------------
  // F2: SEC-DED CHECK AND PMP
  // ---------------------------------------------------------------------------
  gs_secded_dec #(
      .DATA_W(XLEN)
  ) u_secded_dec (
      .code_i  (itcm.rdata),
      .data_o  (f2_data),
      .code_o  (f2_code),
      .single_o(f2_single),
      .double_o(f2_double)
  );

  gs_pmp u_pmp_fetch (
      .pmp    (pmp),
      .addr_i ({f2_q.pc[31:2], 2'b00}),
      .priv_i (pmp.fetch_priv),
      .read_i (1'b0),
      .write_i(1'b0),
      .exec_i (1'b1),
      .allow_o(pmp_allow)
  );

  // Every fetch read is checked, also one that a redirect has since dropped
  assign f2_read  = f2_q.sent;
  assign f2_fault = !f2_q.itcm || !pmp_allow;
  assign f2_fatal = f2_read && f2_double;

  // Parcels from the first fetched halfword up to a predicted-taken transfer
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      half_valid[half] = f2_q.valid && (f2_q.pc[1] <= 1'(half))
          && (!f2_q.pred || (1'(half) <= f2_q.pred_offset));
      half_parcel[half] = '0;
      half_parcel[half].data = f2_fault ? 16'b0 : f2_data[16*half+:16];
      half_parcel[half].fault = f2_fault;
      half_parcel[half].fatal = f2_fatal;
      half_parcel[half].pred.ras_ptr = f2_q.ras_ptr;
      half_parcel[half].pred.mark = f2_q.pred && (f2_q.pred_offset == 1'(half));
      half_parcel[half].pred.mark_branch = f2_q.pred_branch;
      half_parcel[half].pred.mark_push = f2_q.pred_push;
      half_parcel[half].pred.mark_pop = f2_q.pred_pop;
      half_parcel[half].pred.target = f2_q.target;
    end
  end

  assign push_count = fe_flush ? 2'd0 : 2'(half_valid[0]) + 2'(half_valid[1]);
  assign push_data[0] = half_valid[0] ? half_parcel[0] : half_parcel[1];
  assign push_data[1] = half_parcel[1];

  // ---------------------------------------------------------------------------
  // ITCM PORT AND WRITE-BACK BUFFER
  // ---------------------------------------------------------------------------
  // The scrubber wins every slot except the first one after a redirect or a restart
  assign scrub_gnt = scrub.req && !redirect_first_q && !restart_first;
  assign wb_fire = rst_ni && wb_valid_q && !fetch_port && !scrub_gnt;
  assign wb_scrub_hit = wb_valid_q && scrub_gnt && scrub.we && (scrub.addr == wb_addr_q);
  assign wb_pending_same = wb_valid_q && (wb_addr_q == f2_q.pc[TCM_ADDR_W+1:2]);

  // A scrub write to the word just read is newer than the corrected copy
  assign wb_capture = f2_read && f2_single && !wb_pending_same
      && (!wb_valid_q || wb_fire || wb_scrub_hit)
      && !(scrub_gnt && scrub.we && (scrub.addr == f2_q.pc[TCM_ADDR_W+1:2]));

  always_comb begin
    if (wb_capture) wb_valid_d = 1'b1;
    else if (wb_fire || wb_scrub_hit) wb_valid_d = 1'b0;
    else wb_valid_d = wb_valid_q;
  end

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_wb_valid_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (wb_valid_d),
      .q_o   (wb_valid_q),
      .err_o (f3_err[0])
  );

  gs_tmr_reg #(
      .WIDTH(TCM_ADDR_W + CODE_W)
  ) u_wb_entry_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (wb_capture),
      .d_i   ({f2_q.pc[TCM_ADDR_W+1:2], f2_code}),
      .q_o   ({wb_addr_q, wb_code_q}),
      .err_o (f3_err[1])
  );

  assign itcm.req    = fetch_port || scrub_gnt || wb_fire;
  assign itcm.we     = scrub_gnt ? scrub.we : wb_fire;
  assign itcm.addr   = scrub_gnt ? scrub.addr : (wb_fire ? wb_addr_q : pc_q[TCM_ADDR_W+1:2]);
  assign itcm.wdata  = scrub_gnt ? scrub.wdata : wb_code_q;
  assign scrub.gnt   = scrub_gnt;
  assign scrub.rdata = itcm.rdata;

  // ---------------------------------------------------------------------------
  // ERROR EVENTS
  // ---------------------------------------------------------------------------
  // A word already waiting for write-back is not reported again.
  always_comb begin
    event_d           = '0;
    event_d.valid     = f2_read && (f2_double || (f2_single && !wb_pending_same));
    event_d.err_class = f2_double ? ERR_FATAL : ERR_CORRECTED;
    event_d.unit      = UNIT_FRONTEND;
    event_d.addr      = {f2_q.pc[31:2], 2'b00};
  end

  gs_tmr_reg #(
      .WIDTH($bits(err_event_t))
  ) u_event_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (event_d),
      .q_o   (event_o),
      .err_o (f3_err[2])
  );

  // ---------------------------------------------------------------------------
  // F3: PARCEL QUEUE
  // ---------------------------------------------------------------------------
  gs_fe_queue #(
      .WIDTH(PARCEL_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (fe_flush || stranded),
      .push_count_i(push_count),
      .push_data_i (push_data),
      .pop_count_i (pop_count),
      .head_o      (head_raw),
      .count_o     (queue_count),
      .err_o       (queue_err)
  );

  assign head[0] = head_raw[0];
  assign head[1] = head_raw[1];

  // ---------------------------------------------------------------------------
  // F3: ALIGNMENT AND EXPANSION
  // ---------------------------------------------------------------------------
  assign is_wide = (head[0].data[1:0] == 2'b11) && !head[0].fault;
  assign complete = !halted_q && (queue_count != '0) && (!is_wide || (queue_count >= COUNT_W'(2)));
  assign last_parcel = is_wide ? head[1].pred : head[0].pred;

  gs_rvc_expand u_rvc_expand (
      .parcel_i(head[0].data),
      .instr_o (expanded)
  );

  assign instr = is_wide ? {head[1].data, head[0].data} : expanded;
  assign trap_fault = head[0].fault || (is_wide && head[1].fault);
  assign trap_fatal = head[0].fatal || (is_wide && head[1].fatal);
  assign trap = trap_fault || trap_fatal;

  // Control transfer class and the link-register rules for the stack
  assign opcode = instr[6:0];
  assign is_branch = (opcode == OP_BRANCH);
  assign is_jump = (opcode == OP_JAL) || ((opcode == OP_JALR) && (instr[14:12] == 3'b000));
  assign is_call = is_jump && ((instr[11:7] == 5'd1) || (instr[11:7] == 5'd5));
  assign is_return = is_jump && (opcode == OP_JALR) && !is_call
      && ((instr[19:15] == 5'd1) || (instr[19:15] == 5'd5));

  // A prediction must end on the last parcel of a transfer of its own class,
  // otherwise F3 refetches the instruction and drops the entry.
  assign misparse = is_wide && head[0].pred.mark;
  assign mark_here = last_parcel.mark && !misparse;
  assign class_ok = last_parcel.mark_branch ? is_branch : is_jump;
  // A misparse is acted on without waiting for the parcel after the mark,
  // which comes from the predicted target and may never arrive.
  assign fix = !halted_q && (queue_count != '0) && ((misparse && !head[0].fatal)
      || (complete && !trap && mark_here && !class_ok));

  // The first parcel of a 32-bit instruction cannot complete while fetch is
  // held. It is dropped and the instruction fetched again on release, so that
  // the front end empties and no half of it is kept across a window write.
  assign stranded = !fetch_go && !f2_q.valid && !halted_q && (queue_count == COUNT_W'(1)) && is_wide;

  assign emit = complete && !fix && d_load;
  assign pop_count = emit ? (is_wide ? 2'd2 : 2'd1) : 2'd0;
  assign halt_set = emit && trap;
  assign fe_flush = ctrl.redirect_valid || fix || halt_set;

  assign f3_pred = mark_here && !trap;
  assign f3_target = ITCM_BASE | {16'b0, last_parcel.target, 1'b0};
  assign f3_next = cur_pc_q + (is_wide ? 32'd4 : 32'd2);
  assign f3_last_addr = cur_pc_q + (is_wide ? 32'd2 : 32'd0);
  assign f3_mark_half = misparse ? cur_pc_q[HALF_W:1] : f3_last_addr[HALF_W:1];
  assign f3_mark_ptr = misparse ? head[0].pred.ras_ptr : last_parcel.ras_ptr;

  // Calls and returns the BTB did not predict update the stack here
  assign f3_push = emit && !ctrl.redirect_valid && !trap && !f3_pred && is_call;
  assign f3_pop = emit && !ctrl.redirect_valid && !trap && !f3_pred && is_return;

  always_comb begin
    f3_meta = '0;
    f3_meta.predicted = f3_pred;
    f3_meta.ras_used = f3_pred && last_parcel.mark_pop;
    if (f3_pred) begin
      f3_meta.ras_ptr = last_parcel.ras_ptr + ras_ptr_t'(last_parcel.mark_push)
          - ras_ptr_t'(last_parcel.mark_pop);
    end else begin
      f3_meta.ras_ptr = head[0].pred.ras_ptr + ras_ptr_t'(is_call) - ras_ptr_t'(is_return);
    end
  end

  always_comb begin
    f3_exc       = '0;
    f3_exc.valid = trap_fault;
    f3_exc.cause = EXC_INSTR_ACCESS;
    f3_exc.tval  = head[0].fault ? cur_pc_q : f3_last_addr;
  end

  always_comb begin
    if (ctrl.redirect_valid) cur_pc_d = {ctrl.redirect_pc[31:1], 1'b0};
    else if (emit && f3_pred) cur_pc_d = f3_target;
    else if (emit) cur_pc_d = f3_next;
    else cur_pc_d = cur_pc_q;
  end

  gs_tmr_reg #(
      .WIDTH      (XLEN),
      .RESET_VALUE(RESET_PC)
  ) u_cur_pc_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (cur_pc_d),
      .q_o   (cur_pc_q),
      .err_o (f3_err[3])
  );

  // After a faulting or fatal instruction nothing is fetched until a redirect
  assign halted_d = !ctrl.redirect_valid && (halted_q || halt_set);

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_halted_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (halted_d),
      .q_o   (halted_q),
      .err_o (f3_err[4])
  );

  // Nothing in flight or queued can reach D. A halted queue never completes
  // and the redirect that ends the halt flushes it.
  assign ctrl.empty = !f2_q.valid && !f2_q.sent && (halted_q || (queue_count == '0));

  // ---------------------------------------------------------------------------
  // D: INSTRUCTION REGISTER
  // ---------------------------------------------------------------------------
  assign d_load = !d_valid_q || fetch.ready;

  always_comb begin
    d_pkt_d             = '0;
    d_pkt_d.pc          = cur_pc_q;
    d_pkt_d.instr       = instr;
    d_pkt_d.compressed  = !is_wide;
    d_pkt_d.parcel      = head[0].data;
    d_pkt_d.pred_taken  = f3_pred;
    d_pkt_d.pred_target = f3_pred ? f3_target : f3_next;
    d_pkt_d.bp_meta     = f3_meta;
    d_pkt_d.exc         = f3_exc;
    d_pkt_d.itcm_fatal  = trap_fatal;
  end

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_d_valid_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (!ctrl.redirect_valid && (d_load ? emit : d_valid_q)),
      .q_o   (d_valid_q),
      .err_o (d_err[0])
  );

  gs_tmr_reg #(
      .WIDTH($bits(fetch_pkt_t))
  ) u_d_pkt_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (emit),
      .d_i   (d_pkt_d),
      .q_o   (d_pkt_q),
      .err_o (d_err[1])
  );

  assign fetch.valid = d_valid_q;
  assign fetch.pkt   = d_pkt_q;

  // ---------------------------------------------------------------------------
  // DISAGREEMENT FLAGS
  // ---------------------------------------------------------------------------
  always_comb begin
    tmr_err_o           = '0;
    tmr_err_o[STAGE_F1] = pc_err || redirect_first_err || held_err || predictor_err;
    tmr_err_o[STAGE_F2] = f2_err;
    tmr_err_o[STAGE_F3] = queue_err || (|f3_err);
    tmr_err_o[STAGE_D]  = |d_err;
  end

  assign predictor_err = btb_err || btb_write_err || ras_err;

endmodule
