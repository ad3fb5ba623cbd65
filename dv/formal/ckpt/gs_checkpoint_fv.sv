// Formal harness of the checkpoint unit: the restore length and journal upsets.
module gs_checkpoint_fv
  import gs_pkg::*;
#(
    parameter int unsigned UPSET_BITS = 0  // bits one journal upset flips, 0 for none
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            quiesce_i,
    input logic            stopped_i,
    input logic            commit,
    input logic            commit_rd_we,
    input reg_addr_t       commit_rd,
    input word_t           commit_rd_data,
    input logic            commit_close,
    input logic            commit_dev_load,
    input reg_addr_t       commit_dev_rd,
    input logic            close_req,
    input snapshot_t       arch_state,
    input logic            sb_full,
    input logic            dev_ret_valid,
    input word_t           dev_ret_data,
    input logic            rollback_req,
    input logic            upset,
    input logic      [2:0] upset_entry,
    input logic      [5:0] upset_first,
    input logic      [5:0] upset_second
);

  localparam int unsigned RESTORE_CYCLES = NUM_REGS;
  localparam int unsigned SINCE_W = 6;
  localparam int unsigned JOURNAL_DEPTH = 8;
  localparam int unsigned CODE_INDEX_W = 6;

  typedef logic [JOURNAL_CODE_W-1:0] journal_code_t;

  gs_ckpt_if ckpt ();
  gs_rf_if rf ();

  logic         idle;
  unit_events_t events;
  stage_flags_t tmr_err;

  assign ckpt.commit          = commit;
  assign ckpt.commit_rd_we    = commit_rd_we;
  assign ckpt.commit_rd       = commit_rd;
  assign ckpt.commit_rd_data  = commit_rd_data;
  assign ckpt.commit_close    = commit_close;
  assign ckpt.commit_dev_load = commit_dev_load;
  assign ckpt.commit_dev_rd   = commit_dev_rd;
  assign ckpt.close_req       = close_req;
  assign ckpt.arch_state      = arch_state;
  assign ckpt.sb_full         = sb_full;
  assign ckpt.dev_ret_valid   = dev_ret_valid;
  assign ckpt.dev_ret_data    = dev_ret_data;
  assign ckpt.rollback_req    = rollback_req;

  gs_checkpoint dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .quiesce_i(quiesce_i),
      .stopped_i(stopped_i),
      .ckpt     (ckpt),
      .rf       (rf),
      .idle_o   (idle),
      .event_o  (events),
      .tmr_err_o(tmr_err)
  );

  // WRITEBACK RULES
  // The same rules the bound checker asserts on the writeback side
  logic started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;
  always @(*) if (!started_q) assume (!rst_ni);

  always @(*) if (ckpt.journal_full || ckpt.rollback || ckpt.restore_busy) assume (!commit);
  always @(*) if (commit && commit_dev_load) assume (ckpt.quiesced && !dut.dev_slot_q);
`ifndef REQUEST_DURING_COPY
  always @(*) if (ckpt.restore_busy) assume (!rollback_req);
`endif
  always @(*) if (dev_ret_valid) assume (dut.dev_wait_q);

  // ---------------------------------------------------------------------------
  // JOURNAL UPSETS
  // ---------------------------------------------------------------------------
  // A flip lasts until its entry is written again, as an upset of the array
  // would, and it is first present in the cycle after its edge. The upset
  // tasks cut the outputs of the journal entry decoders and give them the
  // decoded value of the stored word with the flips of that entry, as
  // test-formal-ckpt proves of gs_secded_dec for every codeword and every one
  // or two flipped bits. Entries not stored as codewords are never in use.
  journal_code_t                     mask_q       [JOURNAL_DEPTH];
  journal_code_t                     flip;
  logic          [JOURNAL_DEPTH-1:0] written;
  logic          [JOURNAL_DEPTH-1:0] in_use;
  logic          [JOURNAL_DEPTH-1:0] stored_valid;
  logic          [JOURNAL_DEPTH-1:0] upset_hits;

  function automatic logic decoded_as_stored(journal_code_t stored, journal_code_t mask,
                                             logic [JOURNAL_DATA_W-1:0] data, logic single,
                                             logic double);
    logic same;

    same = data == stored[JOURNAL_DATA_W-1:0];
    if (mask == '0) return same && !single && !double;
    if ((mask & (mask - 1'b1)) == '0) return same && single && !double;
    return double && !single;
  endfunction

  assign flip = (UPSET_BITS == 0) ? '0 : (journal_code_t'(1) << upset_first)
      | ((UPSET_BITS == 2) ? journal_code_t'(1) << upset_second : '0);

  always @(*) assume (upset_first < CODE_INDEX_W'(JOURNAL_CODE_W));
  always @(*) assume (upset_second < CODE_INDEX_W'(JOURNAL_CODE_W));
  always @(*) assume (upset_first != upset_second);
  always @(*) if (!started_q) assume (!upset);

  for (genvar entry = 0; entry < JOURNAL_DEPTH; entry++) begin : g_upset
    journal_code_t encoded;

    gs_secded_enc #(
        .DATA_W(JOURNAL_DATA_W)
    ) u_enc (
        .data_i(dut.journal_q[entry][JOURNAL_DATA_W-1:0]),
        .code_o(encoded)
    );

    assign stored_valid[entry] = encoded == dut.journal_q[entry];
    assign written[entry] = (dut.fill && dut.head_sel_q[entry]) || (dut.append && dut.tail_sel[entry]);
    assign in_use[entry] = 4'(3'(entry - dut.head_q)) < dut.fill_q;
    assign upset_hits[entry] = upset && (upset_entry == 3'(entry));

    initial mask_q[entry] = '0;

    always @(posedge clk_i)
      mask_q[entry] <= (written[entry] ? '0 : mask_q[entry]) ^ (upset_hits[entry] ? flip : '0);

    if (UPSET_BITS != 0) begin : g_cut
      always @(*)
        if (stored_valid[entry])
          assume (decoded_as_stored(
              dut.journal_q[entry],
              mask_q[entry],
              dut.g_entry[entry].u_dec.data_o,
              dut.g_entry[entry].u_dec.single_o,
              dut.g_entry[entry].u_dec.double_o
          ));
    end
  end

  // First cycle of an upset, with the entry's place in the journal then
  logic       fresh_q = 1'b0;
  logic [2:0] fresh_entry_q;
  logic       fresh_at_release_q;
  logic       fresh_in_use;
  logic [2:0] fresh_position;

  always @(posedge clk_i) begin
    fresh_q            <= upset && rst_ni;
    fresh_entry_q      <= upset_entry;
    fresh_at_release_q <= ckpt.release_valid;
  end

  assign fresh_in_use   = fresh_q && in_use[fresh_entry_q];
  assign fresh_position = fresh_entry_q - dut.head_q;

  // CYCLES SINCE THE ROLLBACK
  // One in the first cycle of the copy, saturating past its end
  logic [SINCE_W-1:0] since_q;

  always @(posedge clk_i) begin
    if (!rst_ni) since_q <= '0;
    else if (ckpt.rollback) since_q <= SINCE_W'(1);
    else if (since_q != '0 && since_q != '1) since_q <= since_q + 1'b1;
  end

  // PROPERTIES
  logic checked;
  logic in_copy;
  logic skipped;

  assign checked = started_q && rst_ni;
  assign in_copy = since_q >= SINCE_W'(1) && since_q <= SINCE_W'(RESTORE_CYCLES);
  assign skipped = dut.dev_slot_q && dut.dev_rd_q == rf.restore_addr;

  // The copy runs for 32 cycles after the rollback cycle, one register a cycle
  always @(*) if (checked) restore_length : assert (ckpt.restore_busy == in_copy);
  always @(*) if (checked && in_copy) assert (rf.restore_addr == reg_addr_t'(since_q - 1'b1));
  always @(*) if (checked) assert (rf.restore_en == (in_copy && !skipped));

  // Nothing starts a second rollback during the copy
  always @(*) if (checked && ckpt.restore_busy) assert (!ckpt.rollback);

  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  // During the copy the journal and the slot hold at most the kept device
  // load entry, and the open interval is empty, so no entry can be appended
  // or applied into a rollback.
  always @(*)
    if (checked && ckpt.restore_busy)
      assert (dut.fill_q == '0 || (dut.fill_q == 4'd1 && dut.dev_slot_q && !dut.slot_q.device));
  always @(*)
    if (checked && ckpt.restore_busy && !dut.slot_q.device)
      assert (!dut.slot_q.ends && !dut.slot_q.rollback && !dut.slot_q.write);
  always @(*) if (checked && ckpt.restore_busy) assert (dut.u_interval.open_count_q == '0);
  always @(*) if (checked) assert (dut.fill_q <= 4'd8 && dut.u_interval.open_count_q <= 7'd64);
  always @(*) if (checked && dut.dev_wait_q) assert (dut.dev_slot_q && !dut.slot_q.device);
  always @(*) if (checked && dut.slot_q.device) assert (dut.dev_slot_q && dut.slot_q.ends);
  always @(*) if (checked && dut.slot_q.rollback) assert (!dut.slot_q.ends && !dut.slot_q.write);
  always @(*) if (checked && dut.closed_q && dut.closed_dev_q) assert (dut.dev_slot_q);
  always @(*)
    if (checked && dut.dev_slot_q)
      assert ((dut.fill_q != '0 || dut.slot_q.device) && dut.closed_q && dut.closed_dev_q);

  // Every entry in use is stored as a codeword. The end flags are read from
  // the stored words, because an upset entry decodes to a wrong flag.
  logic [JOURNAL_DEPTH-1:0] stored_last;

  for (genvar entry = 0; entry < JOURNAL_DEPTH; entry++) begin : g_stored
    assign stored_last[entry] = dut.journal_q[entry][JOURNAL_DATA_W-1];

    always @(*) if (checked && in_use[entry]) assert (stored_valid[entry]);
  end

  // The closed interval and only it has its end entry in the journal or the
  // slot, and with no commit in the open interval the youngest journal entry
  // is that end entry
  logic [7:0] held_end;
  logic [2:0] youngest;

  assign held_end = in_use & stored_last;
  assign youngest = dut.head_q + 3'(dut.fill_q) - 3'd1;

  always @(*)
    if (checked && !dut.slot_q.rollback)
      assert (dut.closed_q == (held_end != '0 || dut.slot_q.ends));
  always @(*) if (checked && held_end != '0) assert (dut.closed_q);
  always @(*) if (checked) assert ((held_end & (held_end - 1'b1)) == '0);
  always @(*) if (checked && dut.slot_q.ends) assert (held_end == '0);
  always @(*)
    if (checked && dut.dev_slot_q && !dut.slot_q.device)
      assert (held_end == dut.head_sel_q);
  always @(*)
    if (checked && dut.u_interval.open_count_q == '0 && dut.fill_q != '0)
      assert (held_end[youngest]);

  // Port copies
  always @(*)
    if (checked)
      assert (dut.port_q.rollback == dut.slot_q.rollback && dut.port_q.ends == dut.slot_q.ends);
`ifndef REQUEST_DURING_COPY
  always @(*) if (checked) assert (ckpt.rollback == dut.rollback && ckpt.discard == dut.rollback);
  always @(*) if (checked) assert (ckpt.release_valid == dut.drain_end);
`endif

  // The decoded select registers follow the pointers they stand for
  always @(*) if (checked) assert (dut.head_sel_q == 8'(1) << dut.head_q);
  always @(*)
    if (checked)
      assert (dut.restore_sel_q == 64'(1) << {dut.select_q[dut.restore_index_q], dut.restore_index_q});

  // ---------------------------------------------------------------------------
  // FAULT-FREE JOURNAL
  // ---------------------------------------------------------------------------
  if (UPSET_BITS == 0) begin : g_no_upset
    always @(*) assume (!upset);

    for (genvar entry = 0; entry < JOURNAL_DEPTH; entry++) begin : g_clean_entry
      always @(*) assert (mask_q[entry] == '0);
    end
    always @(*) if (checked) assert (!dut.slot_q.rollback && !dut.slot_q.fatal);
  end

  // ---------------------------------------------------------------------------
  // SINGLE-BIT UPSETS
  // ---------------------------------------------------------------------------
  // A second instance sees the same inputs and no upset. Every entry may
  // carry one flipped bit at a time, and every output must match the clean
  // instance in every cycle, apart from the correction report itself.
  if (UPSET_BITS == 1) begin : g_single
    gs_ckpt_if ckpt_clean ();
    gs_rf_if rf_clean ();

    logic         idle_clean;
    unit_events_t events_clean;
    stage_flags_t tmr_err_clean;

    assign ckpt_clean.commit          = commit;
    assign ckpt_clean.commit_rd_we    = commit_rd_we;
    assign ckpt_clean.commit_rd       = commit_rd;
    assign ckpt_clean.commit_rd_data  = commit_rd_data;
    assign ckpt_clean.commit_close    = commit_close;
    assign ckpt_clean.commit_dev_load = commit_dev_load;
    assign ckpt_clean.commit_dev_rd   = commit_dev_rd;
    assign ckpt_clean.close_req       = close_req;
    assign ckpt_clean.arch_state      = arch_state;
    assign ckpt_clean.sb_full         = sb_full;
    assign ckpt_clean.dev_ret_valid   = dev_ret_valid;
    assign ckpt_clean.dev_ret_data    = dev_ret_data;
    assign ckpt_clean.rollback_req    = rollback_req;

    gs_checkpoint clean (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .quiesce_i(quiesce_i),
        .stopped_i(stopped_i),
        .ckpt     (ckpt_clean),
        .rf       (rf_clean),
        .idle_o   (idle_clean),
        .event_o  (events_clean),
        .tmr_err_o(tmr_err_clean)
    );

    // The clean instance takes its journal words from the coders of the
    // instance under test, so that no XOR tree is compared with its twin
    always @(*)
      if (clean.u_append_enc.data_i == dut.u_append_enc.data_i)
        assume (clean.u_append_enc.code_o == dut.u_append_enc.code_o);
    always @(*)
      if (clean.u_fill_enc.data_i == dut.u_fill_enc.data_i)
        assume (clean.u_fill_enc.code_o == dut.u_fill_enc.code_o);

    for (genvar entry = 0; entry < JOURNAL_DEPTH; entry++) begin : g_clean_decode
      always @(*)
        if (stored_valid[entry] && clean.journal_q[entry] == dut.journal_q[entry])
          assume (decoded_as_stored(
              clean.journal_q[entry],
              '0,
              clean.g_entry[entry].u_dec.data_o,
              clean.g_entry[entry].u_dec.single_o,
              clean.g_entry[entry].u_dec.double_o
          ));
    end

    for (genvar entry = 0; entry < JOURNAL_DEPTH; entry++) begin : g_one_bit
      always @(*) if (upset_hits[entry]) assume (written[entry] || mask_q[entry] == '0);
      always @(*) assert ((mask_q[entry] & (mask_q[entry] - 1'b1)) == '0);
    end

    // Correction report of an upset entry, in the cycle after it is applied
    logic             applied_q = 1'b0;
    logic             reported_q = 1'b0;
    logic       [2:0] applied_entry_q;
    logic       [2:0] reported_entry_q;
    err_event_t       expected_report;

    always @(posedge clk_i) begin
      applied_q        <= rst_ni && clean.decode_fire && (mask_q[clean.head_q] != '0);
      applied_entry_q  <= clean.head_q;
      reported_q       <= rst_ni && applied_q;
      reported_entry_q <= applied_entry_q;
    end

    always_comb begin
      expected_report = events_clean[0];
      if (reported_q) begin
        expected_report.valid     = 1'b1;
        expected_report.err_class = ERR_CORRECTED;
        expected_report.unit      = UNIT_CHECKPOINT;
        expected_report.addr      = 32'h0000_0100 | word_t'(reported_entry_q);
      end
    end

    // Outputs of the two instances
    logic same_ckpt;
    logic same_rf;

    assign same_ckpt = ckpt.journal_full == ckpt_clean.journal_full
        && ckpt.quiesced == ckpt_clean.quiesced && ckpt.open_seq == ckpt_clean.open_seq
        && ckpt.release_valid == ckpt_clean.release_valid
        && ckpt.release_seq == ckpt_clean.release_seq && ckpt.discard == ckpt_clean.discard
        && ckpt.dev_slot_committed == ckpt_clean.dev_slot_committed
        && ckpt.rollback == ckpt_clean.rollback && ckpt.target == ckpt_clean.target
        && ckpt.restore_busy == ckpt_clean.restore_busy;
    assign same_rf = rf.restore_en == rf_clean.restore_en
        && rf.restore_addr == rf_clean.restore_addr && rf.restore_data == rf_clean.restore_data;

    logic same_outputs;

    assign same_outputs = same_ckpt && same_rf && idle == idle_clean && tmr_err == tmr_err_clean
        && events[2:1] == events_clean[2:1];

    always @(*) if (checked) single_outputs_unchanged : assert (same_outputs);
    always @(*) if (checked) single_corrected_report : assert (events[0] == expected_report);

    // Relational invariants: both instances start from the same state and
    // keep it, apart from the correction flag of the slot and the words of
    // entries not in use. They are asserted in every cycle, reset included,
    // so the induction can take each equality as it stands.
    logic                     same_slot;
    logic                     same_registers;
    logic                     same_interval;
    logic [JOURNAL_DEPTH-1:0] same_entry;
    logic [   2*NUM_REGS-1:0] same_word;
    logic                     same_state;

    assign same_slot = dut.slot_q.rollback == clean.slot_q.rollback
        && dut.slot_q.ends == clean.slot_q.ends && dut.slot_q.write == clean.slot_q.write
        && dut.slot_q.device == clean.slot_q.device && dut.slot_q.fatal == clean.slot_q.fatal
        && dut.slot_q.index == clean.slot_q.index
        && (!clean.slot_q.write || (dut.slot_q.rd == clean.slot_q.rd
            && dut.slot_q.value == clean.slot_q.value));
    assign same_registers = dut.head_q == clean.head_q && dut.head_sel_q == clean.head_sel_q
        && dut.fill_q == clean.fill_q && dut.dev_slot_q == clean.dev_slot_q
        && dut.dev_wait_q == clean.dev_wait_q && dut.dev_rd_q == clean.dev_rd_q
        && dut.select_q == clean.select_q && dut.pending_q == clean.pending_q
        && dut.restore_busy_q == clean.restore_busy_q
        && dut.restore_index_q == clean.restore_index_q
        && dut.restore_sel_q == clean.restore_sel_q && same_slot && dut.port_q == clean.port_q
        && dut.walk_q == clean.walk_q && dut.reported_q == clean.reported_q
        && dut.event_q[2:1] == clean.event_q[2:1];
    assign same_interval = dut.u_interval.open_seq_q == clean.u_interval.open_seq_q
        && dut.u_interval.open_count_q == clean.u_interval.open_count_q
        && dut.u_interval.owed_close_q == clean.u_interval.owed_close_q
        && dut.u_interval.stopped_q == clean.u_interval.stopped_q
        && dut.u_interval.closed_q == clean.u_interval.closed_q
        && dut.u_interval.closed_seq_q == clean.u_interval.closed_seq_q
        && dut.u_interval.closed_dev_q == clean.u_interval.closed_dev_q
        && dut.u_interval.capture_q == clean.u_interval.capture_q
        && dut.u_interval.pending_snapshot_q == clean.u_interval.pending_snapshot_q
        && dut.u_interval.committed_snapshot_q == clean.u_interval.committed_snapshot_q;

    for (genvar entry = 0; entry < JOURNAL_DEPTH; entry++) begin : g_same_journal
      assign same_entry[entry] = !in_use[entry] || dut.journal_q[entry] == clean.journal_q[entry];
    end
    for (genvar word = 0; word < 2 * NUM_REGS; word++) begin : g_same_bank
      assign same_word[word] =
          dut.bank_q[word/NUM_REGS][word%NUM_REGS] == clean.bank_q[word/NUM_REGS][word%NUM_REGS];
    end

    assign same_state = same_registers && same_interval && (&same_entry) && (&same_word);

    // The bank coders of both instances are cut as well and only give equal
    // outputs for equal inputs, which every real coder does. This keeps the
    // XOR trees out of the comparison, and the bank behaviour of the design
    // is one of those allowed.
    logic same_drain_code;

    assign same_drain_code = dut.u_drain_enc.code_o == clean.u_drain_enc.code_o;

    always @(*) if (dut.u_drain_enc.data_i == clean.u_drain_enc.data_i) assume (same_drain_code);
    always @(*)
      if (dut.u_overwrite_dec.code_i == clean.u_overwrite_dec.code_i)
        assume (dut.u_overwrite_dec.single_o == clean.u_overwrite_dec.single_o
            && dut.u_overwrite_dec.double_o == clean.u_overwrite_dec.double_o);
    always @(*)
      if (dut.u_walk_dec.code_i == clean.u_walk_dec.code_i)
        assume (dut.u_walk_dec.code_o == clean.u_walk_dec.code_o
            && dut.u_walk_dec.single_o == clean.u_walk_dec.single_o
            && dut.u_walk_dec.double_o == clean.u_walk_dec.double_o);
    always @(*)
      if (dut.u_restore_dec.code_i == clean.u_restore_dec.code_i)
        assume (dut.u_restore_dec.data_o == clean.u_restore_dec.data_o
            && dut.u_restore_dec.code_o == clean.u_restore_dec.code_o
            && dut.u_restore_dec.single_o == clean.u_restore_dec.single_o
            && dut.u_restore_dec.double_o == clean.u_restore_dec.double_o);

    always @(*) if (!started_q) assume (same_state);
    always @(*) assert (same_state);
    always @(*) if (checked) assert (dut.slot_q.corrected == applied_q);
    always @(*) if (checked && applied_q) assert (dut.slot_q.index == applied_entry_q);
    always @(*) if (checked) assert (!clean.slot_q.corrected && !events_clean[0].valid);

    cover_single_head :
    cover property (@(posedge clk_i) checked && fresh_in_use && fresh_position == '0
        && clean.decode_fire);
    cover_single_at_release :
    cover property (@(posedge clk_i) checked && fresh_in_use && fresh_at_release_q);
    cover_single_end_entry :
    cover property (@(posedge clk_i) checked && applied_q && ckpt.release_valid);
    cover_single_device_entry :
    cover property (@(posedge clk_i) checked && applied_q && ckpt.dev_slot_committed);
    cover_single_in_restore :
    cover property (@(posedge clk_i) checked && reported_q && ckpt.restore_busy);
  end

  // ---------------------------------------------------------------------------
  // DOUBLE-BIT UPSETS
  // ---------------------------------------------------------------------------
  // One upset flips two bits of one entry. In the cycle it is first present
  // the entry's position p among the entries in use is read from the journal
  // pointers, before the error can have acted. The entry must then be
  // applied p + 1 cycles later, not counting cycles in which the head waits
  // for device load data, and roll back without writing the bank, releasing
  // or ending an interval, unless a rollback from W drops it first. A filled
  // device load entry is applied as a fatal error instead.
  if (UPSET_BITS == 2) begin : g_double
    logic                     upset_done_q = 1'b0;
    logic                     bad_q = 1'b0;
    logic                     bad_device_q;
    logic      [         2:0] bad_entry_q;
    logic      [         3:0] due_q;
    logic                     owed_q = 1'b0;
    logic                     report_q = 1'b0;
    logic                     report_fatal_q;
    logic      [         2:0] report_entry_q;
    logic                     applied_q = 1'b0;
    logic      [NUM_REGS-1:0] select_before_q;
    snapshot_t                committed_before_q;

    always @(*) if (upset) assume (!upset_done_q);

    // Tracked entry in this cycle
    logic       tracking;
    logic       device;
    logic [2:0] entry;
    logic [3:0] due;
    logic       applied_now;
    logic       dropped;

    assign tracking = bad_q || fresh_in_use;
    assign entry = bad_q ? bad_entry_q : fresh_entry_q;
    assign device = bad_q ? bad_device_q
        : dut.dev_slot_q && !dut.slot_q.device && fresh_entry_q == dut.head_q;
    assign due = bad_q ? due_q : 4'(fresh_position) + 4'd1;
    assign applied_now = tracking && due == '0;
    assign dropped = tracking && !applied_now && !device && ckpt.rollback;

    always @(posedge clk_i) begin
      if (upset) upset_done_q <= 1'b1;
      bad_q              <= rst_ni && tracking && !applied_now && !dropped && !written[entry];
      bad_device_q       <= device;
      bad_entry_q        <= entry;
      due_q              <= due - 4'(!owed_q);
      report_q           <= rst_ni && applied_now;
      report_fatal_q     <= device;
      report_entry_q     <= entry;
      applied_q          <= rst_ni && applied_now && !device;
      select_before_q    <= dut.select_q;
      committed_before_q <= dut.u_interval.committed_snapshot_q;
    end

    always @(posedge clk_i) begin
      if (!rst_ni) owed_q <= 1'b0;
      else if (commit && commit_dev_load) owed_q <= 1'b1;
      else if (dev_ret_valid) owed_q <= 1'b0;
    end

    // Report of the applied entry in the next cycle, and no other
    err_event_t expected_report;

    always_comb begin
      expected_report = '0;
      if (report_q) begin
        expected_report.valid     = 1'b1;
        expected_report.err_class = report_fatal_q ? ERR_FATAL : ERR_ROLLED_BACK;
        expected_report.unit      = UNIT_CHECKPOINT;
        expected_report.addr      = 32'h0000_0100 | word_t'(report_entry_q);
      end
    end

    // Outcome of the applied entry
    logic interval_kept;
    logic selects_kept;
    logic device_applied;

    assign interval_kept = dut.u_interval.committed_snapshot_q == committed_before_q;
    assign selects_kept = dut.select_q == select_before_q;
    assign device_applied = ckpt.dev_slot_committed && ckpt.release_valid
        && ckpt.rollback == rollback_req && !dut.drain_write;

    always @(*)
      if (checked)
        double_rollback_in_bound : assert (!applied_now || device || ckpt.rollback);
    always @(*)
      if (checked)
        double_no_other_rollback :
        assert (!ckpt.rollback || rollback_req || (applied_now && !device));
    always @(*)
      if (checked)
        double_no_release :
        assert (!applied_now || device || (!ckpt.release_valid && !ckpt.dev_slot_committed));
    always @(*)
      if (checked)
        double_no_bank_write : assert (!applied_now || device || !dut.drain_write);
    always @(*)
      if (checked)
        double_no_interval_end : assert (!applied_q || (interval_kept && selects_kept));
    always @(*) if (checked) double_report : assert (events[0] == expected_report);
    always @(*)
      if (checked)
        double_device_fatal : assert (!applied_now || !device || device_applied);

    // Invariants of the tracked entry and the masks
    logic [JOURNAL_DEPTH-1:0] masked;

    for (genvar index = 0; index < JOURNAL_DEPTH; index++) begin : g_mask
      logic [JOURNAL_CODE_W-1:0] rest;

      assign masked[index] = mask_q[index] != '0;
      assign rest = mask_q[index] & (mask_q[index] - 1'b1);

      always @(*)
        if (masked[index])
          assert (upset_done_q && rest != '0 && (rest & (rest - 1'b1)) == '0);
      always @(*)
        if (checked && masked[index] && in_use[index])
          assert ((bad_q && bad_entry_q == 3'(index)) || (fresh_q && fresh_entry_q == 3'(index)));
    end

    always @(*) assert ((masked & (masked - 1'b1)) == '0);
    always @(*)
      if (!started_q)
        assert (!upset_done_q && !fresh_q && !bad_q && !report_q && !applied_q);
    always @(*) if (checked) assert (owed_q == dut.dev_wait_q);
    always @(*) if (fresh_q) assert (upset_done_q && !bad_q && masked[fresh_entry_q]);
    always @(*) if (bad_q) assert (upset_done_q && masked[bad_entry_q]);
    always @(*) if (checked && bad_q) assert (due_q <= 4'd8);
    always @(*)
      if (checked && bad_q && !bad_device_q && due_q != '0)
        assert (in_use[bad_entry_q] && 4'(3'(bad_entry_q - dut.head_q)) + 4'd1 == due_q);
    always @(*)
      if (checked && bad_q && !bad_device_q && due_q == '0)
        assert (dut.slot_q.rollback && dut.slot_q.index == bad_entry_q && !in_use[bad_entry_q]);
    always @(*)
      if (checked && bad_q && !bad_device_q)
        assert (!(dut.dev_slot_q && !dut.slot_q.device && bad_entry_q == dut.head_q));
    always @(*) if (checked && bad_q && bad_device_q) assert (due_q <= 4'd1);
    always @(*)
      if (checked && bad_q && bad_device_q && due_q == 4'd1)
        assert (bad_entry_q == dut.head_q && dut.dev_slot_q && !dut.slot_q.device && in_use[bad_entry_q]);
    always @(*)
      if (checked && bad_q && bad_device_q && due_q == '0)
        assert (dut.slot_q.device && dut.slot_q.fatal && dut.slot_q.index == bad_entry_q);
    always @(*) if (checked && dut.slot_q.rollback) assert (bad_q && !bad_device_q && due_q == '0);
    always @(*) if (checked && dut.slot_q.fatal) assert (bad_q && bad_device_q && due_q == '0);
    always @(*) if (checked) assert (!dut.slot_q.corrected);

    // Where the tracked entry started, and what it met on the way
    logic [3:0] start_due_q;
    logic       start_at_release_q;
    logic       waited_q;

    always @(posedge clk_i) begin
      start_due_q        <= bad_q ? start_due_q : due;
      start_at_release_q <= bad_q ? start_at_release_q : fresh_at_release_q;
      waited_q           <= (bad_q && waited_q) || (tracking && owed_q);
    end

    logic journal_applied;

    assign journal_applied = checked && applied_now && !device;

    cover_double_head :
    cover property (@(posedge clk_i) journal_applied && start_due_q == 4'd1);
    cover_double_deepest :
    cover property (@(posedge clk_i) checked && fresh_in_use && fresh_position == 3'd7);
    cover_double_at_release :
    cover property (@(posedge clk_i) journal_applied && start_at_release_q);
    cover_double_end_entry :
    cover property (@(posedge clk_i) journal_applied && stored_last[entry]);
    cover_double_behind_device :
    cover property (@(posedge clk_i) journal_applied && waited_q);
    cover_double_with_request :
    cover property (@(posedge clk_i) journal_applied && rollback_req);
    cover_double_dropped_at_decode :
    cover property (@(posedge clk_i) checked && dropped && due == 4'd1);
    cover_double_device_fatal :
    cover property (@(posedge clk_i) checked && applied_now && device);
  end

endmodule
