// Assertions on the checkpoint unit, bound into every gs_checkpoint.
`ifndef SYNTHESIS
module gs_checkpoint_checker (
    input logic                        clk_i,
    input logic                        rst_ni,
          gs_ckpt_if.checkpoint        ckpt,
          gs_rf_if.restorer            rf,
    input logic                        closed_q,
    input logic                        closed_dev_q,
    input logic                        dev_slot_q,
    input logic                        dev_wait_q,
    input logic                 [ 3:0] fill_q,
    input logic                 [ 2:0] head_q,
    input logic                 [ 7:0] head_sel_q,
    input logic                 [31:0] select_q,
    input logic                 [ 4:0] restore_index_q,
    input logic                 [63:0] restore_sel_q,
    input logic                        drain_end,
    input logic                        rollback,
    input logic                        bare_end,
    input logic                        end_at_commit,
    input logic                        restore_busy_q,
    input logic                 [ 4:0] dev_rd_q,
    input logic                        slot_device,
    input logic                        slot_ends,
    input logic                        slot_rollback,
    input logic                        decode_fire,
    input logic                        decode_valid,
    input logic                        head_last,
    input logic                        head_double,
    input logic                        drain_write,
    input logic                        quiesce_i,
    input logic                        idle_o,
    input logic                 [63:0] reported_q,
    input logic                        walk_report,
    input logic                        walk_double,
    input logic                        restore_report,
    input logic                        restore_double,
    input logic                        walk_moved,
    input logic                        fix_q,
    input logic                 [ 5:0] fix_word_q,
    input logic                 [ 5:0] overwrite_word,
    input gs_pkg::code_t               bank_q         [2][32],
    input gs_pkg::unit_events_t        event_o
);
  import gs_pkg::*;

  localparam int unsigned RESTORE_CYCLES = NUM_REGS;
  localparam int unsigned JOURNAL_DEPTH = 8;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // ---------------------------------------------------------------------------
  // WRITEBACK SIDE
  // ---------------------------------------------------------------------------
  no_commit_when_full :
  assert property (ckpt.journal_full |-> !ckpt.commit);
  no_commit_in_rollback :
  assert property (ckpt.rollback |-> !ckpt.commit);
  no_commit_during_restore :
  assert property (ckpt.restore_busy |-> !ckpt.commit);
  device_load_when_quiesced :
  assert property (ckpt.commit && ckpt.commit_dev_load |-> ckpt.quiesced && !dev_slot_q);
  no_rollback_request_during_restore :
  assert property (ckpt.restore_busy |-> !ckpt.rollback_req);
  return_only_when_owed :
  assert property (ckpt.dev_ret_valid |-> dev_wait_q);

  // ---------------------------------------------------------------------------
  // INTERVALS AND JOURNAL
  // ---------------------------------------------------------------------------
  one_closed_interval :
  assert property ((bare_end || end_at_commit) |-> !closed_q);
  end_only_for_closed :
  assert property (ckpt.release_valid |-> closed_q);
  release_port_matches :
  assert property (ckpt.release_valid == drain_end);
  rollback_port_matches :
  assert property (ckpt.rollback == rollback);
  journal_bounded :
  assert property (fill_q <= 4'(JOURNAL_DEPTH));
  device_slot_in_journal :
  assert property (dev_slot_q |-> (fill_q != '0 || slot_device) && closed_q && closed_dev_q);
  quiesced_means_empty :
  assert property (ckpt.quiesced |-> fill_q == '0);
  // A release meets a rollback only from W, and then the released interval
  // is the target
  release_not_in_journal_rollback :
  assert property (slot_rollback |-> !ckpt.release_valid);
  release_in_rollback_targets_it :
  assert property (ckpt.release_valid && ckpt.rollback |-> ckpt.rollback_req);
  // A double-bit entry rolls back when it is applied, writes no bank word,
  // releases nothing and is reported in the next cycle
  journal_double_rolls_back :
  assert property (decode_fire && head_double && !(dev_slot_q && !slot_device) |=>
      ckpt.rollback && !ckpt.release_valid && !drain_write);
  journal_rollback_reported :
  assert property (slot_rollback |=> event_o[0].valid && event_o[0].err_class == ERR_ROLLED_BACK);
  decisions_from_slot :
  assert property (ckpt.release_valid == slot_ends && (!slot_rollback || ckpt.rollback));
  slot_only_after_decode :
  assert property (slot_ends || slot_rollback || slot_device |-> $past(decode_fire));
  discard_with_rollback :
  assert property (ckpt.discard == ckpt.rollback);
  slot_committed_releases :
  assert property (ckpt.dev_slot_committed |-> ckpt.release_valid);
  device_interval_kept :
  assert property (ckpt.rollback && dev_slot_q && !slot_device |=> closed_q && dev_slot_q);
  device_slot_applied :
  assert property (ckpt.rollback && slot_device |-> ckpt.release_valid && ckpt.dev_slot_committed);
  head_select_follows_pointer :
  assert property (head_sel_q == 8'(1) << head_q);

  // ---------------------------------------------------------------------------
  // RESTORE
  // ---------------------------------------------------------------------------
  restore_starts :
  assert property (ckpt.rollback |=> ckpt.restore_busy && rf.restore_addr == '0);
  restore_constant :
  assert property (ckpt.rollback |=> ckpt.restore_busy [* RESTORE_CYCLES] ##1 !ckpt.restore_busy);
  restore_steps :
  assert property (ckpt.restore_busy && $past(
      ckpt.restore_busy
  ) |-> rf.restore_addr == $past(
      rf.restore_addr
  ) + 1'b1);
  restore_only_when_busy :
  assert property (rf.restore_en |-> ckpt.restore_busy);
  restore_busy_matches :
  assert property (ckpt.restore_busy == restore_busy_q);
  restore_copies_every_register :
  assert property (rf.restore_en == (restore_busy_q && !(dev_slot_q && dev_rd_q == rf.restore_addr)));
  no_rollback_during_restore :
  assert property (ckpt.restore_busy |-> !ckpt.rollback);
  restore_journal_holds_device_entry :
  assert property (ckpt.restore_busy |-> fill_q == '0 || (fill_q == 4'd1 && dev_slot_q && !slot_device));
  wait_needs_slot :
  assert property (dev_wait_q |-> dev_slot_q);
  restore_select_follows_index :
  assert property (restore_sel_q == 64'(1) << {select_q[restore_index_q], restore_index_q});

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  for (genvar slot = 0; slot < EVENT_SLOTS; slot++) begin : g_slot
    event_unit :
    assert property (event_o[slot].valid |-> event_o[slot].unit == UNIT_CHECKPOINT);
    event_address :
    assert property (event_o[slot].valid |-> event_o[slot].addr < 32'h0000_0200);
  end

  // A device load entry is reported when it is applied. Only a double-bit
  // error leaves a bank word marked.
  logic        slot_committed_before;
  logic        double_reported_before;
  logic [63:0] marks_before;

  always_ff @(posedge clk_i) begin
    slot_committed_before  <= ckpt.dev_slot_committed;
    double_reported_before <= (walk_report && walk_double) || (restore_report && restore_double);
    marks_before           <= reported_q;
  end

  device_entry_fatal_when_drained :
  assert property (event_o[0].valid && event_o[0].err_class == ERR_FATAL |-> slot_committed_before);
  marked_only_for_double :
  assert property ((reported_q & ~marks_before) != '0 |-> double_reported_before);
  bank_slots_hold_bank_words :
  assert property (event_o[1].valid || event_o[2].valid |->
      (!event_o[1].valid || event_o[1].addr < 32'h0000_0040)
      && (!event_o[2].valid || event_o[2].addr < 32'h0000_0040));

  // The restore copy's write-back comes a cycle after its read. No drain
  // writes that word in between, and the copy has moved on to another word.
  writeback_word_not_drained :
  assert property (fix_q && drain_write |-> overwrite_word != fix_word_q);
  logic [5:0] copy_word;
  assign copy_word = {select_q[rf.restore_addr], rf.restore_addr};
  writeback_after_copy :
  assert property (fix_q |-> $past(rf.restore_en) && fix_word_q == $past(copy_word));

  // ---------------------------------------------------------------------------
  // FATAL BOUND
  // ---------------------------------------------------------------------------
  // A bank word must not decode as a double-bit error without its mark for
  // more than 64 cycles, because the report sets the mark in the same edge.
  localparam int unsigned FATAL_BOUND = 64;
  localparam int unsigned AGE_W = 7;

  for (genvar word = 0; word < 2 * NUM_REGS; word++) begin : g_word
    logic              found_double;
    logic              unreported;
    logic  [AGE_W-1:0] age_q;
    word_t             unused_data;
    code_t             unused_fixed;
    logic              unused_single;

    gs_secded_dec #(
        .DATA_W(XLEN)
    ) u_dec (
        .code_i  (bank_q[word/NUM_REGS][word%NUM_REGS]),
        .data_o  (unused_data),
        .code_o  (unused_fixed),
        .single_o(unused_single),
        .double_o(found_double)
    );

    assign unreported = found_double && !reported_q[word];

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !unreported) age_q <= '0;
      else if (age_q != '1) age_q <= age_q + 1'b1;
    end

    bank_double_reported_in_bound :
    assert property (unreported |-> age_q < AGE_W'(FATAL_BOUND));
  end

  // ---------------------------------------------------------------------------
  // QUIESCE
  // ---------------------------------------------------------------------------
  no_close_under_quiesce :
  assert property (quiesce_i |-> !bare_end);
  idle_holds_under_quiesce :
  assert property (quiesce_i && idle_o && !ckpt.commit |=> !quiesce_i || idle_o);

  cover_device_load_rollback :
  cover property (ckpt.rollback && dev_slot_q);
  cover_rollback_at_release :
  cover property (ckpt.rollback_req && ckpt.release_valid && !slot_device);
  cover_rollback_after_release :
  cover property (ckpt.rollback_req && $past(ckpt.release_valid && !slot_device && !ckpt.rollback));
  cover_rollback_at_end_decode :
  cover property (ckpt.rollback_req && !restore_busy_q && decode_valid && head_last && closed_q && !dev_slot_q);
  cover_rollback_at_device_decode :
  cover property (ckpt.rollback && decode_fire && dev_slot_q && !slot_device);
  cover_full_journal :
  cover property (ckpt.journal_full);
  cover_fatal :
  cover property (event_o[1].valid && event_o[1].err_class == ERR_FATAL);
  cover_restore_report :
  cover property (event_o[2].valid);
  cover_walker_moved :
  cover property (walk_moved);
  cover_restore_writeback :
  cover property (fix_q);
  cover_three_reports :
  cover property (event_o[0].valid && event_o[1].valid && event_o[2].valid);

endmodule

bind gs_checkpoint gs_checkpoint_checker u_checkpoint_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ckpt           (ckpt),
    .rf             (rf),
    .closed_q       (closed_q),
    .closed_dev_q   (closed_dev_q),
    .dev_slot_q     (dev_slot_q),
    .dev_wait_q     (dev_wait_q),
    .fill_q         (fill_q),
    .head_q         (head_q),
    .head_sel_q     (head_sel_q),
    .select_q       (select_q),
    .restore_index_q(restore_index_q),
    .restore_sel_q  (restore_sel_q),
    .drain_end      (drain_end),
    .rollback       (rollback),
    .bare_end       (bare_end),
    .end_at_commit  (end_at_commit),
    .restore_busy_q (restore_busy_q),
    .dev_rd_q       (dev_rd_q),
    .slot_device    (slot_q.device),
    .slot_ends      (slot_q.ends),
    .slot_rollback  (slot_q.rollback),
    .decode_fire    (decode_fire),
    .decode_valid   (decode_valid),
    .head_last      (head_entry.last && !head_double),
    .head_double    (head_double),
    .drain_write    (drain_write),
    .quiesce_i      (quiesce_i),
    .idle_o         (idle_o),
    .reported_q     (reported_q),
    .walk_report    (walk_report),
    .walk_double    (walk_double),
    .restore_report (restore_report),
    .restore_double (restore_double),
    .walk_moved     (walk_moved),
    .fix_q          (fix_q),
    .fix_word_q     (fix_word_q),
    .overwrite_word (overwrite_word),
    .bank_q         (bank_q),
    .event_o        (event_o)
);
`endif
