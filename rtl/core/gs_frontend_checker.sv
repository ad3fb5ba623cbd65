// Assertions on the front end, bound into gs_frontend.
`ifndef SYNTHESIS
module gs_frontend_checker #(
    parameter int unsigned BTB_ENTRIES = 64,
    // Entry width of gs_btb
    parameter int unsigned BTB_ENTRY_W = 1 + 8 + 1 + 15 + $bits(gs_pkg::bp_kind_e) + 2
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     redirect_valid,
    input gs_pkg::word_t            redirect_pc,
    input logic                     fetch_enable,
    input logic                     init_done,
    input logic                     itcm_req,
    input logic                     itcm_we,
    input gs_pkg::tcm_addr_t        itcm_addr,
    input gs_pkg::code_t            itcm_wdata,
    input logic                     scrub_req,
    input logic                     scrub_gnt,
    input logic                     scrub_we,
    input logic                     scrub_window,
    input gs_pkg::tcm_addr_t        scrub_addr,
    input gs_pkg::code_t            scrub_wdata,
    input logic                     fetch_port,
    input logic                     wb_fire,
    input logic                     fetch_valid,
    input logic                     fetch_ready,
    input gs_pkg::fetch_pkt_t       fetch_pkt,
    input logic               [3:0] queue_count,
    input logic               [1:0] push_count,
    input logic               [1:0] pop_count,
    input logic                     halted,
    input gs_pkg::err_event_t       event_o,
    input logic                     f1_fire,
    input logic                     f2_valid,
    input logic                     f2_sent,
    input logic                     head_wide,
    input logic                     empty,

    // BTB lookup and the write pending for its array
    input gs_pkg::tcm_addr_t                   btb_lookup_word,
    input logic              [BTB_ENTRY_W-1:0] btb_lookup_entry,
    input logic                                btb_update_valid,
    input gs_pkg::tcm_addr_t                   btb_update_word,
    input logic                                btb_next_update_valid,
    input gs_pkg::tcm_addr_t                   btb_next_update_word,
    input logic                                btb_invalidate_valid,
    input gs_pkg::tcm_addr_t                   btb_invalidate_word,
    input logic                                btb_invalidate_offset,
    input logic                                btb_update_write,
    input logic                                btb_invalidate_write,
    input logic              [BTB_ENTRY_W-1:0] btb_entry            [BTB_ENTRIES]
);
  import gs_pkg::*;

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned BTB_INDEX_W = $clog2(BTB_ENTRIES);
  localparam tcm_addr_t BTB_INDEX_MASK = tcm_addr_t'(BTB_ENTRIES - 1);
  localparam int unsigned BTB_TAG_W = TCM_ADDR_W - BTB_INDEX_W;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // First cycle with fetch enabled after the unit was held or in reset
  logic go_q;
  logic restart;
  logic reset_held_q;

  always_ff @(posedge clk_i) go_q <= rst_ni && fetch_enable && init_done;

  // Checker state, so it starts known even with random initial state. The
  // first cycle of a reset still shows the registers from before it.
  initial reset_held_q = 1'b0;
  always @(posedge clk_i) reset_held_q <= !rst_ni;

  assign restart = fetch_enable && init_done && !go_q;

  // Last walk read and the fetch correction of its word since
  tcm_addr_t walk_read_addr_q;
  logic      walk_read_fixed_q;
  code_t     walk_read_fix_code_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walk_read_addr_q     <= '0;
      walk_read_fixed_q    <= 1'b0;
      walk_read_fix_code_q <= '0;
    end else if (init_done && scrub_gnt && !scrub_we && !scrub_window) begin
      walk_read_addr_q  <= scrub_addr;
      walk_read_fixed_q <= 1'b0;
    end else if (wb_fire && (itcm_addr == walk_read_addr_q)) begin
      walk_read_fixed_q    <= 1'b1;
      walk_read_fix_code_q <= itcm_wdata;
    end
  end

  // ---------------------------------------------------------------------------
  // ITCM PORT
  // ---------------------------------------------------------------------------
  // The target of a redirect is requested in the next cycle, ahead of the
  // scrubber and the write-back buffer.
  redirect_gets_port :
  assert property (redirect_valid ##1 (fetch_enable && init_done && ((($past(
      redirect_pc
  ) & ITCM_MASK) == ITCM_BASE))) |-> itcm_req && !itcm_we && (itcm_addr == $past(
      redirect_pc[TCM_ADDR_W+1:2]
  )));

  no_scrub_after_redirect :
  assert property (redirect_valid |=> !scrub_gnt);

  scrub_grant_on_request :
  assert property (scrub_gnt == (scrub_req && !$past(redirect_valid) && !restart));

  // The reset PC is requested in the first cycle out of reset, whatever the scrubber does
  reset_pc_gets_port :
  assert property (restart && $past(
      !rst_ni
  ) |-> fetch_port && (itcm_addr == RESET_PC[TCM_ADDR_W+1:2]) && !scrub_gnt);

  scrub_grant_while_reset :
  assert property (@(posedge clk_i) disable iff (1'b0) !rst_ni && reset_held_q
      |-> scrub_gnt == scrub_req);

  one_port_user :
  assert property ($onehot0({fetch_port, scrub_gnt, wb_fire}));

  port_use_granted :
  assert property (itcm_req |-> fetch_port || scrub_gnt || wb_fire);

  write_back_in_idle_slot :
  assert property (wb_fire |-> !scrub_req && !fetch_port && itcm_we);

  scrub_slot_performed :
  assert property (scrub_gnt |-> itcm_req && (itcm_we == scrub_we) && (itcm_addr == scrub_addr)
      && (!scrub_we || (itcm_wdata == scrub_wdata)));

  // The ITCM owner performs every scrub write-back. One that follows a fetch
  // correction of its word must store the same codeword, so no data changes.
  write_back_matches_fetch_fix :
  assert property (init_done && scrub_gnt && scrub_we && !scrub_window && walk_read_fixed_q
      && (scrub_addr == walk_read_addr_q) |-> scrub_wdata == walk_read_fix_code_q);

  // ---------------------------------------------------------------------------
  // PARCEL QUEUE
  // ---------------------------------------------------------------------------
  queue_bounded :
  assert property (queue_count <= 4'(QUEUE_DEPTH));

  pop_within_count :
  assert property ({2'b00, pop_count} <= queue_count);

  no_overflow :
  assert property (5'(queue_count) + 5'(push_count) - 5'(pop_count) <= 5'(QUEUE_DEPTH));

  no_fetch_when_halted :
  assert property (halted |-> !fetch_port && (pop_count == '0));

  // ---------------------------------------------------------------------------
  // EMPTY FRONT END
  // ---------------------------------------------------------------------------
  localparam int unsigned EMPTY_BOUND = 8;  // cycles from the last fetch request

  logic        held;
  logic        fetch_read;  // fetch read on the ITCM port
  int unsigned since_request;
  logic        bound_applies;  // fetch and D held in every cycle since the request

  assign held = !(fetch_enable && init_done);
  assign fetch_read = itcm_req && !itcm_we && !scrub_gnt;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_request <= 0;
      bound_applies <= 1'b0;
    end else if (f1_fire) begin
      since_request <= 1;
      bound_applies <= !(fetch_valid && !fetch_ready);
    end else begin
      since_request <= (since_request < EMPTY_BOUND) ? since_request + 1 : since_request;
      bound_applies <= bound_applies && held && !(fetch_valid && !fetch_ready);
    end
  end

  empty_has_nothing_left :
  assert property (empty |-> !f2_valid && !f2_sent && (halted || (queue_count == '0)));

  empty_moves_nothing :
  assert property (empty |-> (push_count == '0) && (pop_count == '0));

  empty_no_read_in_flight :
  assert property (fetch_read |=> !empty);

  empty_no_read_while_held :
  assert property (empty && held |-> !fetch_read);

  empty_while_held :
  assert property (empty && held |=> empty);

  empty_loads_nothing_into_d :
  assert property (empty && (!fetch_valid || fetch_ready || redirect_valid) |=> !fetch_valid);

  empty_keeps_d :
  assert property (empty && fetch_valid && !fetch_ready && !redirect_valid
      |=> fetch_valid && $stable(
      fetch_pkt
  ));

  stranded_parcel_dropped :
  assert property (held && !f2_valid && !halted && (queue_count == 4'd1) && head_wide
      |=> queue_count == '0);

  empty_within_bound :
  assert property (bound_applies && (since_request >= EMPTY_BOUND) |-> empty);

  // ---------------------------------------------------------------------------
  // INSTRUCTION IN D
  // ---------------------------------------------------------------------------
  redirect_empties_d :
  assert property (redirect_valid |=> !fetch_valid);

  d_held_when_not_ready :
  assert property (fetch_valid && !fetch_ready && !redirect_valid |=> fetch_valid && $stable(
      fetch_pkt
  ));

  prediction_on_transfers_only :
  assert property (fetch_valid && fetch_pkt.pred_taken
      |-> fetch_pkt.instr[6:0] inside {7'b1100011, 7'b1101111, 7'b1100111});

  compressed_parcel_matches :
  assert property (fetch_valid && !fetch_pkt.compressed |-> fetch_pkt.instr[1:0] == 2'b11
      || fetch_pkt.exc.valid || fetch_pkt.itcm_fatal);

  fault_is_access_fault :
  assert property (fetch_valid && fetch_pkt.exc.valid |-> fetch_pkt.exc.cause == EXC_INSTR_ACCESS);

  events_are_front_end :
  assert property (event_o.valid |-> event_o.unit == UNIT_FRONTEND
      && event_o.err_class inside {ERR_CORRECTED, ERR_FATAL}
      && ((event_o.addr & ITCM_MASK) == ITCM_BASE) && (event_o.addr[1:0] == 2'b00));

  // ---------------------------------------------------------------------------
  // BTB LOOKUP
  // ---------------------------------------------------------------------------
  // The array is written a cycle after a training request or a removal, so
  // every lookup must read the entry as it stands once the pending write is in.
  logic [BTB_INDEX_W-1:0] btb_written_index;

  assign btb_written_index = $past(btb_lookup_word[BTB_INDEX_W-1:0]);

  btb_lookup_sees_pending_write :
  assert property (1'b1 |=> btb_entry[btb_written_index] == $past(btb_lookup_entry));

  // A removal leaves its entry unable to hit the removed halfword, unless an
  // update of the same entry wins. Valid, tag and offset are the top bits.
  logic [BTB_INDEX_W-1:0] btb_removed_index;
  logic [    BTB_TAG_W:0] btb_removed_key;  // tag and offset
  logic [BTB_ENTRY_W-1:0] btb_removed_entry;
  logic                   btb_removed_hit;
  logic                   btb_removal_alone;

  assign btb_removed_index = $past(btb_invalidate_word[BTB_INDEX_W-1:0]);
  assign btb_removed_key = $past(
      {btb_invalidate_word[TCM_ADDR_W-1:BTB_INDEX_W], btb_invalidate_offset}
  );
  assign btb_removed_entry = btb_entry[btb_removed_index];
  assign btb_removed_hit = btb_removed_entry[BTB_ENTRY_W-1]
      && (btb_removed_entry[BTB_ENTRY_W-2-:BTB_TAG_W+1] == btb_removed_key);
  assign btb_removal_alone = btb_invalidate_valid && !(btb_update_valid
      && (((btb_update_word ^ btb_invalidate_word) & BTB_INDEX_MASK) == '0));

  btb_removal_takes_effect :
  assert property (btb_removal_alone |=> !btb_removed_hit);

  // ---------------------------------------------------------------------------
  // COVERAGE
  // ---------------------------------------------------------------------------
  cover_predicted_taken :
  cover property (fetch_valid && fetch_ready && fetch_pkt.pred_taken);

  cover_scrub_refused :
  cover property (scrub_req && !scrub_gnt);

  cover_scrub_refused_on_restart :
  cover property (scrub_req && restart);

  cover_write_back :
  cover property (wb_fire);

  cover_window_write :
  cover property (scrub_gnt && scrub_we && scrub_window);

  cover_queue_full :
  cover property (queue_count == 4'(QUEUE_DEPTH));

  cover_stranded_parcel :
  cover property (held && !f2_valid && !halted && (queue_count == 4'd1) && head_wide);

  cover_btb_lookup_pending_update :
  cover property (btb_update_valid && (btb_update_word == btb_lookup_word));

  cover_btb_update_behind_pending :
  cover property (btb_update_valid && btb_next_update_valid
      && (((btb_next_update_word ^ btb_update_word) & BTB_INDEX_MASK) == '0));

  cover_btb_lookup_pending_removal :
  cover property (btb_invalidate_valid && (btb_invalidate_word == btb_lookup_word));

  cover_btb_removal_beside_update :
  cover property (btb_update_write && btb_invalidate_write
      && (((btb_update_word ^ btb_invalidate_word) & BTB_INDEX_MASK) != '0));

endmodule

bind gs_frontend gs_frontend_checker u_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .redirect_valid       (ctrl.redirect_valid),
    .redirect_pc          (ctrl.redirect_pc),
    .fetch_enable         (ctrl.fetch_enable),
    .init_done            (scrub.init_done),
    .itcm_req             (itcm.req),
    .itcm_we              (itcm.we),
    .itcm_addr            (itcm.addr),
    .itcm_wdata           (itcm.wdata),
    .scrub_req            (scrub.req),
    .scrub_gnt            (scrub.gnt),
    .scrub_we             (scrub.we),
    .scrub_window         (scrub.window),
    .scrub_addr           (scrub.addr),
    .scrub_wdata          (scrub.wdata),
    .fetch_port           (fetch_port),
    .wb_fire              (wb_fire),
    .fetch_valid          (fetch.valid),
    .fetch_ready          (fetch.ready),
    .fetch_pkt            (fetch.pkt),
    .queue_count          (queue_count),
    .push_count           (push_count),
    .pop_count            (pop_count),
    .halted               (halted_q),
    .event_o              (event_o),
    .f1_fire              (f1_fire),
    .f2_valid             (f2_q.valid),
    .f2_sent              (f2_q.sent),
    .head_wide            (is_wide),
    .empty                (ctrl.empty),
    .btb_lookup_word      (pc_q[TCM_ADDR_W+1:2]),
    .btb_lookup_entry     (u_btb.lookup_entry),
    .btb_update_valid     (btb_write_q.update_valid),
    .btb_update_word      (btb_write_q.update_half[HALF_W-1:1]),
    .btb_next_update_valid(btb_write_d.update_valid),
    .btb_next_update_word (btb_write_d.update_half[HALF_W-1:1]),
    .btb_invalidate_valid (btb_write_q.invalidate_valid),
    .btb_invalidate_word  (btb_write_q.invalidate_half[HALF_W-1:1]),
    .btb_invalidate_offset(btb_write_q.invalidate_half[0]),
    .btb_update_write     (u_btb.update_write),
    .btb_invalidate_write (u_btb.invalidate_write),
    .btb_entry            (u_btb.entry_q)
);
`endif
