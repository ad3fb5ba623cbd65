// Unit testbench of the checkpoint unit against a cycle reference written from its rules.
module tb_checkpoint;
  import gs_pkg::*;

  // ---------------------------------------------------------------------------
  // CONSTANTS
  // ---------------------------------------------------------------------------
  localparam int unsigned JOURNAL_DEPTH = 8;
  localparam int unsigned INTERVAL_COMMITS = 64;
  localparam int unsigned RESTORE_CYCLES = 32;
  localparam int unsigned FATAL_BOUND = 64;
  localparam int unsigned SB_DEPTH_TB = 16;
  localparam int unsigned RUN_CYCLES = 12000;
  localparam logic [31:0] JOURNAL_ADDR_BASE = 32'h100;
  localparam int unsigned BANK_WORDS = 2 * NUM_REGS;

  typedef enum int {
    UPSET_NONE,
    UPSET_SINGLE,
    UPSET_DOUBLE
  } upset_e;

  typedef struct {
    logic      last;
    reg_addr_t rd;
    word_t     value;
    logic      dev;
    logic      filled;
    upset_e    upset;
  } entry_t;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET, DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  gs_ckpt_if ckpt ();
  gs_rf_if rf ();
  unit_events_t event_o;
  stage_flags_t tmr_err;
  logic quiesce;
  logic quiesce_request;  // applied after the next edge
  logic stopped;
  logic held;  // no new commits, as with fetch stopped
  logic idle;

  gs_checkpoint dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .quiesce_i(quiesce),
      .stopped_i(stopped),
      .ckpt     (ckpt),
      .rf       (rf),
      .idle_o   (idle),
      .event_o  (event_o),
      .tmr_err_o(tmr_err)
  );

  // ---------------------------------------------------------------------------
  // SEEDED GENERATOR
  // ---------------------------------------------------------------------------
  string seed_name;
  longint unsigned state64;

  function automatic longint unsigned fnv1a(string text);
    longint unsigned hash = 64'hcbf29ce484222325;
    for (int index = 0; index < text.len(); index++) begin
      hash = (hash ^ longint'(text[index])) * 64'h100000001b3;
    end
    return hash;
  endfunction

  function automatic int unsigned next_random();
    state64 ^= state64 << 13;
    state64 ^= state64 >> 7;
    state64 ^= state64 << 17;
    return state64[47:16];
  endfunction

  function automatic logic chance(int unsigned per_thousand);
    return (next_random() % 1000) < per_thousand;
  endfunction

  // Knobs per named seed, in per mille per cycle
  int unsigned p_commit;
  int unsigned p_write;
  int unsigned p_store;
  int unsigned p_close;
  int unsigned p_device_load;
  int unsigned p_fence;
  int unsigned p_rollback;
  int unsigned p_rollback_at_release;
  int unsigned p_rollback_at_decode;
  int unsigned p_rollback_after_release;
  int unsigned p_rollback_at_device_slot;
  int unsigned p_journal_upset;
  int unsigned p_double_at_release;
  int unsigned p_bank_upset;
  int unsigned p_sb_drain;
  int unsigned p_quiesce;
  int unsigned p_hold;
  int unsigned p_dev_upset;
  int unsigned p_dev_upset_rollback;
  int unsigned p_reupset;
  int unsigned p_walker_meets_drain;
  int unsigned p_three_readers;
  int unsigned p_window_upset;
  int unsigned p_window_same_bit;
  logic three_journal;  // the drained entry of three-readers is upset too
  int unsigned max_latency;

  // ---------------------------------------------------------------------------
  // REFERENCE STATE
  // ---------------------------------------------------------------------------
  seq_t m_open_seq;
  int m_open_count;
  logic m_owed;
  logic m_stopped;
  logic m_closed;
  seq_t m_closed_seq;
  logic m_closed_dev;
  snapshot_t m_closed_snapshot;
  snapshot_t m_committed_snapshot;
  entry_t m_journal[$];
  int m_head;
  logic m_slot_valid;  // head entry decoded in the cycle before
  entry_t m_slot;
  int m_slot_index;
  word_t m_committed[NUM_REGS];
  word_t m_pending_value[NUM_REGS];
  logic m_pending[NUM_REGS];
  logic m_select[NUM_REGS];
  logic m_dev_slot;
  reg_addr_t m_dev_rd;
  logic m_busy;
  int m_restore_index;
  err_event_t m_event;

  // ---------------------------------------------------------------------------
  // ENVIRONMENT STATE (W STAGE, STORE BUFFER, DEVICE)
  // ---------------------------------------------------------------------------
  snapshot_t arch;
  word_t arch_regs[NUM_REGS];
  word_t closed_regs[NUM_REGS];  // register state at the close of the closed interval
  seq_t sb_seq[$];
  logic sb_released[$];
  logic w_device_load;  // W holds a device load waiting for quiesced
  logic w_fence;
  logic dev_busy;  // load issued, data owed
  int dev_countdown;
  reg_addr_t dev_rd;
  logic scoreboard;
  int rollback_countdown;
  int restore_length;
  int cycle;

  // Bank upsets waiting for their report, oldest first, by word {bank, register}
  upset_e bank_watch_kind[BANK_WORDS][$];
  int bank_watch_start[BANK_WORDS][$];
  int bank_watches;  // upsets waiting, over all words
  logic bank_poisoned[2][NUM_REGS];
  logic reupset_pending;  // restore copy corrected this word, upset it again
  int reupset_bank;
  int reupset_rd;

  // Walker read of a double-bit word in the cycle the drain overwrites a bad word
  logic meet_armed;
  int meet_cycle;  // walker reads the word and the drain overwrites
  int meet_word;
  reg_addr_t meet_rd;
  int meet_overwrite_word;
  int meets;

  // Second upset while the restore copy owes its write-back
  logic window_armed;  // the copy reads the upset word in this cycle
  logic window_check;  // the write-back edge has passed
  int window_word;
  int window_bit;
  code_t window_clean;
  code_t window_expected;
  int window_hits;
  int window_same_bit;
  int window_walker;  // walker on the word in the write-back cycle

  // Results
  int errors;
  int commits;
  int releases;
  int rollbacks;
  int drain_rollbacks;
  int device_loads;
  int device_rollbacks;
  int double_at_release;
  int rollback_at_release;
  int rollback_at_decode;
  int rollback_after_release;
  int device_slot_rollbacks;
  logic released_before;  // a release without a rollback in the cycle before
  int journal_corrected;
  int bank_fatal;
  int bank_corrected;
  int worst_fatal_latency;
  int owed_closes;
  int restore_reports;
  int ctrl_resets;
  int hold_closes;
  int dev_upsets;
  int dev_upsets_at_rollback;
  int reupsets;
  int meets_reached;
  logic three_armed;  // three bad words read in the previous cycle
  logic three_pending;  // device load entry decoded, applied in the next cycle
  logic three_now;
  int three_overwrite_word;
  int three_walk_word;
  int three_words[3];
  int three_cases;
  int three_reached;
  int three_reports;  // cycles with all three report slots valid
  logic idle_seen;  // idle already seen in this quiesce
  int full_cycles;

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE RESET
  // ---------------------------------------------------------------------------
  function automatic snapshot_t reset_snapshot();
    snapshot_t value = '0;
    value.pc   = RESET_PC;
    value.priv = PRIV_M;
    return value;
  endfunction

  function automatic void reference_reset();
    m_open_seq = 4'd1;
    m_open_count = 0;
    m_owed = 1'b0;
    m_stopped = 1'b0;
    m_closed = 1'b0;
    m_closed_seq = '0;
    m_closed_dev = 1'b0;
    m_closed_snapshot = reset_snapshot();
    m_committed_snapshot = reset_snapshot();
    m_journal.delete();
    m_head = 0;
    m_slot_valid = 1'b0;
    released_before = 1'b0;
    for (int index = 0; index < NUM_REGS; index++) begin
      m_committed[index] = '0;
      m_pending[index] = 1'b0;
      m_pending_value[index] = '0;
      m_select[index] = 1'b0;
      arch_regs[index] = '0;
      bank_poisoned[0][index] = 1'b0;
      bank_poisoned[1][index] = 1'b0;
    end
    m_dev_slot = 1'b0;
    m_dev_rd = '0;
    m_busy = 1'b0;
    m_restore_index = 0;
    m_event = '0;
    arch = reset_snapshot();
    sb_seq.delete();
    sb_released.delete();
    w_device_load = 1'b0;
    w_fence = 1'b0;
    dev_busy = 1'b0;
    scoreboard = 1'b0;
    for (int word = 0; word < BANK_WORDS; word++) begin
      bank_watch_kind[word].delete();
      bank_watch_start[word].delete();
    end
    bank_watches = 0;
    window_armed = 1'b0;
    window_check = 1'b0;
    reupset_pending = 1'b0;
    meet_armed = 1'b0;
    idle_seen = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // INPUT DRIVE
  // ---------------------------------------------------------------------------
  function automatic void drive_idle();
    ckpt.commit = 1'b0;
    ckpt.commit_rd_we = 1'b0;
    ckpt.commit_rd = '0;
    ckpt.commit_rd_data = '0;
    ckpt.commit_close = 1'b0;
    ckpt.commit_dev_load = 1'b0;
    ckpt.commit_dev_rd = '0;
    ckpt.close_req = 1'b0;
    ckpt.rollback_req = 1'b0;
    ckpt.sb_full = 1'b0;
    ckpt.dev_ret_valid = 1'b0;
    ckpt.dev_ret_data = '0;
    ckpt.arch_state = arch;
  endfunction

  function automatic reg_addr_t random_rd();
    reg_addr_t rd;
    do rd = reg_addr_t'(next_random()); while (scoreboard && rd == dev_rd);
    return rd;
  endfunction

  // Next architectural state after one commit
  function automatic snapshot_t advance(snapshot_t state);
    snapshot_t value = state;
    value.pc       = state.pc + 32'd4;
    value.minstret = state.minstret + 64'd1;
    value.mscratch = next_random();
    if (chance(50)) value.mstatus_mie = !state.mstatus_mie;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // JOURNAL AND BANK UPSETS
  // ---------------------------------------------------------------------------
  function automatic void flip_journal(int position, upset_e kind);
    int slot = (m_head + position) % JOURNAL_DEPTH;
    int first = next_random() % JOURNAL_CODE_W;
    int second = (first + 1 + next_random() % (JOURNAL_CODE_W - 1)) % JOURNAL_CODE_W;
    dut.journal_q[slot][first] = !dut.journal_q[slot][first];
    if (kind == UPSET_DOUBLE) dut.journal_q[slot][second] = !dut.journal_q[slot][second];
    if (m_journal[position].upset == UPSET_NONE || kind == UPSET_DOUBLE)
      m_journal[position].upset = kind;
    else m_journal[position].upset = UPSET_DOUBLE;
  endfunction

  function automatic logic watched(int word);
    return bank_watch_kind[word].size() != 0;
  endfunction

  function automatic void watch_bank(int word, upset_e kind);
    bank_watch_kind[word].push_back(kind);
    bank_watch_start[word].push_back(cycle);
    bank_watches++;
  endfunction

  function automatic void unwatch_bank(int word);
    void'(bank_watch_kind[word].pop_front());
    void'(bank_watch_start[word].pop_front());
    bank_watches--;
  endfunction

  function automatic void flip_bank(int bank, int rd, upset_e kind);
    int first = next_random() % CODE_W;
    int second = (first + 1 + next_random() % (CODE_W - 1)) % CODE_W;
    dut.bank_q[bank][rd][first] = !dut.bank_q[bank][rd][first];
    if (kind == UPSET_DOUBLE) begin
      dut.bank_q[bank][rd][second] = !dut.bank_q[bank][rd][second];
      bank_poisoned[bank][rd] = 1'b1;
    end
    watch_bank(bank * NUM_REGS + rd, kind);
  endfunction

  function automatic void flip_bank_bit(int word, int position);
    dut.bank_q[word/NUM_REGS][word%NUM_REGS][position] =
        !dut.bank_q[word/NUM_REGS][word%NUM_REGS][position];
    watch_bank(word, UPSET_SINGLE);
  endfunction

  // ---------------------------------------------------------------------------
  // ONE CYCLE OF THE REFERENCE
  // ---------------------------------------------------------------------------
  // Inputs are on the interface. Checks every output, then moves the
  // reference to the state after the clock edge.
  function automatic void reference_cycle(snapshot_t arch_next);
    logic       commit = ckpt.commit;
    logic       has_write;
    logic       close_due;
    logic       end_at_commit;
    logic       bare_end;
    logic       decode_valid;
    logic       decode_fire;
    logic       head_double;
    logic       slot_double;
    logic       dev_lost;
    logic       rollback;
    logic       keep;
    logic       drain_end;
    logic       journal_full;
    snapshot_t  target;
    entry_t     head;
    err_event_t event_next;
    logic       restore_en;

    journal_full = (m_journal.size() == JOURNAL_DEPTH);
    has_write = ckpt.commit_rd_we && ckpt.commit_rd != '0 && !ckpt.commit_dev_load;
    close_due = m_owed || ckpt.sb_full || ckpt.close_req || (stopped && m_stopped) ||
        m_open_count >= INTERVAL_COMMITS;

    // The slot holds the entry decoded in the cycle before, and every
    // decision about it is taken now
    slot_double = m_slot_valid && m_slot.upset == UPSET_DOUBLE;
    dev_lost = slot_double && m_slot.dev;
    rollback = ckpt.rollback_req || (slot_double && !m_slot.dev);
    drain_end = m_slot_valid && (m_slot.dev || (m_slot.last && !slot_double));
    keep = m_closed && m_closed_dev;

    decode_valid = m_journal.size() != 0 && m_journal[0].filled;
    if (decode_valid) head = m_journal[0];
    head_double = decode_valid && head.upset == UPSET_DOUBLE;
    decode_fire = decode_valid && (!rollback || head.dev);

    end_at_commit = commit && !m_closed &&
        (close_due || ckpt.commit_close || ckpt.commit_dev_load || m_open_count == INTERVAL_COMMITS - 1);
    bare_end = !commit && !rollback && close_due && m_open_count != 0 && !m_closed && !journal_full &&
               !quiesce;
    target = (keep || drain_end) ? m_closed_snapshot : m_committed_snapshot;
    restore_en = m_busy && !(m_dev_slot && m_dev_rd == reg_addr_t'(m_restore_index));

    // OUTPUT CHECKS
    if (ckpt.journal_full !== journal_full) fail($sformatf("journal_full %0b", ckpt.journal_full));
    if (ckpt.quiesced !== (m_open_count == 0 && !m_closed)) fail("quiesced");
    if (ckpt.open_seq !== m_open_seq)
      fail($sformatf("open_seq %0d, expected %0d", ckpt.open_seq, m_open_seq));
    if (ckpt.release_valid !== drain_end) fail($sformatf("release_valid %0b", ckpt.release_valid));
    if (drain_end && ckpt.release_seq !== m_closed_seq)
      fail($sformatf("release_seq %0d, expected %0d", ckpt.release_seq, m_closed_seq));
    if (ckpt.discard !== rollback) fail("discard");
    if (ckpt.rollback !== rollback) fail("rollback");
    if (rollback && ckpt.target !== target)
      fail($sformatf("target pc %h, expected %h", ckpt.target.pc, target.pc));
    if (ckpt.dev_slot_committed !== (m_slot_valid && m_slot.dev)) fail("dev_slot_committed");
    if (ckpt.restore_busy !== m_busy) fail("restore_busy");
    if (rf.restore_en !== restore_en) fail($sformatf("restore_en at index %0d", m_restore_index));
    if (restore_en) begin
      if (rf.restore_addr !== reg_addr_t'(m_restore_index)) fail("restore_addr");
      if (!bank_poisoned[m_select[m_restore_index]][m_restore_index] &&
          rf.restore_data !== m_committed[m_restore_index])
        fail($sformatf(
             "restore x%0d = %h, expected %h",
             m_restore_index,
             rf.restore_data,
             m_committed[m_restore_index]
             ));
    end

    if (idle !== !m_closed) fail($sformatf("idle %0b with closed %0b", idle, m_closed));
    if (quiesce && idle_seen && !idle) fail("idle dropped under quiesce");
    if (quiesce && idle) idle_seen = 1'b1;

    // Journal events are exact. Bank words are reported once each, within
    // the walker bound, from the bank slot or the restore slot.
    if (event_o[0] !== m_event)
      fail($sformatf("journal event %p, expected %p", event_o[0], m_event));
    if (m_event.valid && m_event.err_class == ERR_CORRECTED) journal_corrected++;
    for (int slot = 1; slot < EVENT_SLOTS; slot++) begin
      if (!event_o[slot].valid) continue;
      if (event_o[slot].unit != UNIT_CHECKPOINT || event_o[slot].addr >= 32'(2 * NUM_REGS)) begin
        fail($sformatf("bad bank event %p", event_o[slot]));
      end else if (!watched(event_o[slot].addr)) begin
        fail($sformatf("unexpected or repeated bank event %p in slot %0d", event_o[slot], slot));
      end else begin
        int word = int'(event_o[slot].addr);
        upset_e kind = bank_watch_kind[word][0];
        int start = bank_watch_start[word][0];
        if (kind == UPSET_DOUBLE && event_o[slot].err_class != ERR_FATAL)
          fail("bank double error not fatal");
        if (kind == UPSET_SINGLE && event_o[slot].err_class != ERR_CORRECTED)
          fail("bank single error not corrected");
        if (kind == UPSET_DOUBLE) bank_fatal++;
        else bank_corrected++;
        if (slot == 2) restore_reports++;
        if (slot == 2 && kind == UPSET_SINGLE && p_reupset != 0 && chance(p_reupset)) begin
          reupset_pending = 1'b1;
          reupset_bank = word / NUM_REGS;
          reupset_rd = word % NUM_REGS;
        end
        if (cycle - start > worst_fatal_latency) worst_fatal_latency = cycle - start;
        unwatch_bank(word);
      end
    end

    // NEXT EVENT
    // The applied entry is reported in the cycle after
    event_next = '0;
    event_next.unit = UNIT_CHECKPOINT;
    if (dev_lost) begin
      event_next.valid = 1'b1;
      event_next.err_class = ERR_FATAL;
    end else if (slot_double) begin
      event_next.valid = 1'b1;
      event_next.err_class = ERR_ROLLED_BACK;
    end else if (m_slot_valid && m_slot.upset == UPSET_SINGLE) begin
      event_next.valid = 1'b1;
      event_next.err_class = ERR_CORRECTED;
    end
    event_next.addr = event_next.valid ? JOURNAL_ADDR_BASE | 32'(m_slot_index) : '0;
    if (!event_next.valid) event_next = '0;
    m_event = event_next;

    // RESTORE COPY
    if (m_busy) begin
      if (restore_en) arch_regs[m_restore_index] = m_committed[m_restore_index];
      m_restore_index++;
      if (m_restore_index == RESTORE_CYCLES) m_busy = 1'b0;
      restore_length++;
    end

    // APPLY AND FLIP
    if (m_slot_valid) begin
      if (!slot_double && m_slot.rd != '0) begin
        m_pending[m_slot.rd] = 1'b1;
        m_pending_value[m_slot.rd] = m_slot.value;
        bank_poisoned[!m_select[m_slot.rd]][m_slot.rd] = 1'b0;
      end
      if (dev_lost && m_slot.rd != '0) begin
        arch_regs[m_slot.rd]   = m_committed[m_slot.rd];
        closed_regs[m_slot.rd] = m_committed[m_slot.rd];
      end
      if (drain_end) begin
        if (!m_closed) fail("end entry without a closed interval");
        for (int index = 0; index < NUM_REGS; index++) begin
          if (m_pending[index]) begin
            m_committed[index] = m_pending_value[index];
            m_select[index] = !m_select[index];
            m_pending[index] = 1'b0;
          end
        end
        m_committed_snapshot = m_closed_snapshot;
        for (int index = 1; index < NUM_REGS; index++) begin
          if (m_committed[index] !== closed_regs[index])
            fail($sformatf(
                 "committed x%0d = %h, register state at close %h",
                 index,
                 m_committed[index],
                 closed_regs[index]
                 ));
        end
        m_closed = 1'b0;
        releases++;
        for (int index = 0; index < sb_seq.size(); index++) begin
          if (sb_seq[index] == m_closed_seq && !sb_released[index]) sb_released[index] = 1'b1;
        end
      end
      if (m_slot.dev) begin
        m_dev_slot = 1'b0;
        scoreboard = 1'b0;
      end
    end

    // DECODE AHEAD
    m_slot_valid = decode_fire;
    if (decode_fire) begin
      m_slot = head;
      m_slot_index = m_head;
      void'(m_journal.pop_front());
      m_head = (m_head + 1) % JOURNAL_DEPTH;
    end

    // DEVICE LOAD RETURN
    if (ckpt.dev_ret_valid) begin
      if (!(m_journal.size() != 0 && m_journal[0].dev && !m_journal[0].filled))
        fail("return without a slot");
      else begin
        m_journal[0].filled = 1'b1;
        m_journal[0].value  = ckpt.dev_ret_data;
        m_journal[0].upset  = UPSET_NONE;
      end
      arch_regs[dev_rd] = (dev_rd == '0) ? '0 : ckpt.dev_ret_data;
      if (m_dev_slot && m_closed && m_closed_dev) closed_regs[dev_rd] = arch_regs[dev_rd];
    end

    // COMMIT AND APPEND
    if (commit || bare_end) begin
      entry_t entry;
      entry.last = end_at_commit || bare_end || (commit && ckpt.commit_dev_load);
      entry.rd = '0;
      entry.value = '0;
      entry.dev = commit && ckpt.commit_dev_load;
      entry.filled = !entry.dev;
      entry.upset = UPSET_NONE;
      if (entry.dev) entry.rd = ckpt.commit_dev_rd;
      else if (commit && has_write) begin
        entry.rd = ckpt.commit_rd;
        entry.value = ckpt.commit_rd_data;
      end
      if (entry.dev) begin
        m_dev_slot = 1'b1;
        m_dev_rd   = ckpt.commit_dev_rd;
      end
      if (entry.dev || has_write || end_at_commit || bare_end) m_journal.push_back(entry);
    end
    if (bare_end && stopped && m_stopped && !m_owed && !ckpt.sb_full && !ckpt.close_req &&
        m_open_count < INTERVAL_COMMITS)
      hold_closes++;
    m_stopped = stopped;
    if (end_at_commit || bare_end) begin
      m_closed = 1'b1;
      m_closed_seq = m_open_seq;
      m_closed_dev = commit && ckpt.commit_dev_load;
      m_closed_snapshot = end_at_commit ? arch_next : arch;
      closed_regs = arch_regs;
      m_open_seq = m_open_seq + 1'b1;
      m_open_count = 0;
      m_owed = 1'b0;
    end else if (commit) begin
      if (m_open_count != INTERVAL_COMMITS) m_open_count++;
      if (ckpt.commit_close) begin
        if (!m_owed) owed_closes++;
        m_owed = 1'b1;
      end
    end

    // ROLLBACK
    if (rollback) begin
      rollbacks++;
      if (!ckpt.rollback_req) drain_rollbacks++;
      if (keep) device_rollbacks++;
      if (keep && m_slot_valid && m_slot.dev) device_slot_rollbacks++;
      while (m_journal.size() > ((m_journal.size() != 0 && m_journal[0].dev) ? 1 : 0))
      void'(m_journal.pop_back());
      for (int index = 0; index < NUM_REGS; index++) m_pending[index] = 1'b0;
      if (!keep) m_closed = 1'b0;
      m_open_count = 0;
      m_owed = 1'b0;
      m_busy = 1'b1;
      m_restore_index = 0;
      restore_length = 0;
      for (int index = sb_seq.size() - 1; index >= 0; index--) begin
        if (!sb_released[index]) begin
          sb_seq.delete(index);
          sb_released.delete(index);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  task automatic run_cycle();
    snapshot_t arch_next;
    logic      want;
    logic      journal_slot_double;
    logic      dev_upset_rollback;

    @(posedge clk);
    #1;
    cycle++;
    drive_idle();
    quiesce = quiesce_request;

    // Upsets land after the edge, before the drain reads the head
    if (m_journal.size() != 0 && chance(p_journal_upset)) begin
      int position = next_random() % m_journal.size();
      if (m_journal[position].filled && !m_journal[position].dev)
        flip_journal(position, chance(400) ? UPSET_DOUBLE : UPSET_SINGLE);
    end
    journal_slot_double = m_journal.size() != 0 && m_journal[0].filled && m_journal[0].last &&
                          !m_journal[0].dev && !m_busy;
    if (journal_slot_double && chance(p_double_at_release)) begin
      flip_journal(0, UPSET_DOUBLE);
      double_at_release++;
    end
    // Double error in a filled device load entry, in the cycle the drain
    // would take it, sometimes with a rollback request in the same cycle
    dev_upset_rollback = 1'b0;
    if (p_dev_upset != 0 && m_journal.size() != 0 && m_journal[0].dev && m_journal[0].filled &&
        m_journal[0].upset == UPSET_NONE && chance(
            p_dev_upset
        )) begin
      flip_journal(0, UPSET_DOUBLE);
      dev_upsets++;
      dev_upset_rollback = !m_busy && !quiesce && chance(p_dev_upset_rollback);
    end
    // Second upset of a word whose single error the restore copy reported
    if (reupset_pending && bank_watches == 0) begin
      flip_bank(reupset_bank, reupset_rd, UPSET_SINGLE);
      reupset_pending = 1'b0;
      reupsets++;
    end
    // A word whose error is reported and not yet repaired gives no new event,
    // so upsets land on other words only
    if (bank_watches == 0 && chance(p_bank_upset)) begin
      int bank = next_random() % 2;
      int rd = 1 + next_random() % (NUM_REGS - 1);
      if (!bank_poisoned[bank][rd] && !dut.reported_q[bank*NUM_REGS+rd])
        flip_bank(bank, rd, chance(300) ? UPSET_DOUBLE : UPSET_SINGLE);
    end

    // RESTORE WRITE-BACK WINDOW
    // The copy reads a word with a single-bit error and writes its correction
    // back at the next edge by flipping that bit again. A second upset of the
    // word in between, on another bit or on the same one, must survive the
    // flip as one more single-bit error for the walker, and the copy report of
    // the first stays as it was.
    if (window_check) begin
      code_t residue = dut.bank_q[window_word/NUM_REGS][window_word%NUM_REGS] ^ window_clean;
      logic  repaired = 1'b0;
      window_check = 1'b0;
      for (int slot = 1; slot < EVENT_SLOTS; slot++) begin
        if (event_o[slot].valid && int'(event_o[slot].addr) == window_word) repaired = 1'b1;
      end
      if (residue !== window_expected && !(residue == '0 && repaired))
        fail($sformatf(
             "word %0d/%0d after the write-back differs from its clean value by %h, expected %h",
             window_word / NUM_REGS,
             window_word % NUM_REGS,
             residue,
             window_expected
             ));
    end
    if (window_armed) begin
      window_armed = 1'b0;
      if (dut.fix_q && int'(dut.fix_word_q) == window_word) begin
        int second = window_bit;
        window_hits++;
        if (!(event_o[2].valid && event_o[2].err_class == ERR_CORRECTED &&
              int'(event_o[2].addr) == window_word))
          fail($sformatf(
               "copy correction of word %0d/%0d not reported in slot 2: %p",
               window_word / NUM_REGS,
               window_word % NUM_REGS,
               event_o[2]
               ));
        if (chance(p_window_same_bit)) window_same_bit++;
        else second = (window_bit + 1 + next_random() % (CODE_W - 1)) % CODE_W;
        if (int'(dut.walk_q) == window_word) window_walker++;
        flip_bank_bit(window_word, second);
        window_expected = code_t'(1) << second;
        window_check = 1'b1;
      end
    end else if (p_window_upset != 0 && m_busy && m_restore_index != 0 &&
                 !(m_dev_slot && m_dev_rd == reg_addr_t'(m_restore_index))) begin
      int word = int'(m_select[m_restore_index]) * NUM_REGS + m_restore_index;
      // The walker one word behind the copy reads the word in the write-back cycle
      logic trailing = (int'(dut.walk_q) + 1) % BANK_WORDS == word;
      logic clean = !watched(
          word
      ) && !bank_poisoned[word/NUM_REGS][word%NUM_REGS] && !dut.reported_q[word];
      if (clean && (trailing || chance(p_window_upset))) begin
        window_word  = word;
        window_clean = dut.bank_q[word/NUM_REGS][word%NUM_REGS];
        window_bit   = next_random() % CODE_W;
        flip_bank_bit(word, window_bit);
        window_armed = 1'b1;
      end
    end
    for (int word = 0; word < BANK_WORDS; word++) begin
      if (watched(word) && cycle - bank_watch_start[word][0] > FATAL_BOUND) begin
        fail($sformatf(
             "bank upset at %0d/%0d not reported within %0d cycles",
             word / NUM_REGS,
             word % NUM_REGS,
             FATAL_BOUND
             ));
        unwatch_bank(word);
      end
    end

    // THREE READERS IN ONE CYCLE
    // A kept device load entry drains during the copy while the walker and
    // the restore copy each read another bad word. The overwrite and walker
    // reports take both slots, and the restore copy leaves its word to the
    // walker, which must still report it within the bound.
    if (three_armed) begin
      three_armed = 1'b0;
      if (event_o[1].valid && int'(event_o[1].addr) == three_overwrite_word &&
          event_o[2].valid && int'(event_o[2].addr) == three_walk_word)
        three_reached++;
      if (three_journal && !(event_o[0].valid && event_o[0].err_class == ERR_CORRECTED))
        fail("drained entry with a single-bit error not reported beside the two bank reports");
    end
    if (event_o[0].valid && event_o[1].valid && event_o[2].valid) three_reports++;
    three_now = three_pending;
    three_pending = 1'b0;
    if (p_three_readers != 0 && bank_watches == 0 && m_busy && m_journal.size() == 1 &&
        m_journal[0].dev && m_journal[0].filled && m_journal[0].upset == UPSET_NONE &&
        m_journal[0].rd != '0 && chance(
            p_three_readers
        )) begin
      // The entry is decoded in this cycle and applied in the next
      three_pending = 1'b1;
      if (three_journal) flip_journal(0, UPSET_SINGLE);
    end else if (three_now && m_busy && m_slot_valid && m_slot.dev &&
                 m_slot.upset != UPSET_DOUBLE &&
                 !(m_dev_slot && m_dev_rd == reg_addr_t'(m_restore_index))) begin
      int   overwrite_word = int'(!dut.select_q[m_slot.rd]) * NUM_REGS + int'(m_slot.rd);
      int   restore_word = int'(dut.select_q[m_restore_index]) * NUM_REGS + m_restore_index;
      int   walk_word = int'(dut.walk_q);
      logic words_clean = 1'b1;
      // A poisoned or marked word takes no second upset, as elsewhere in the bench
      three_words[0] = overwrite_word;
      three_words[1] = restore_word;
      three_words[2] = walk_word;
      foreach (three_words[index]) begin
        if (bank_poisoned[three_words[index]/NUM_REGS][three_words[index]%NUM_REGS] ||
            dut.reported_q[three_words[index]])
          words_clean = 1'b0;
      end
      if (words_clean && walk_word % NUM_REGS != 0 && m_restore_index != 0 &&
          walk_word != overwrite_word && walk_word != restore_word &&
          restore_word != overwrite_word) begin
        flip_bank(overwrite_word / NUM_REGS, overwrite_word % NUM_REGS, UPSET_SINGLE);
        flip_bank(restore_word / NUM_REGS, restore_word % NUM_REGS, chance(500
                  ) ? UPSET_DOUBLE : UPSET_SINGLE);
        flip_bank(walk_word / NUM_REGS, walk_word % NUM_REGS, chance(500
                  ) ? UPSET_DOUBLE : UPSET_SINGLE);
        three_armed = 1'b1;
        three_overwrite_word = overwrite_word;
        three_walk_word = walk_word;
        three_cases++;
      end
    end

    // WALKER MEETS AN OVERWRITE REPORT
    // The double-bit word is the one the walker read last, so it is read
    // again 63 cycles later, when a forced write drains over a word with a
    // single-bit error. Both must be reported in that cycle.
    if (meet_armed && cycle == meet_cycle + 1) begin
      meet_armed = 1'b0;
      if (event_o[1].valid && int'(event_o[1].addr) == meet_overwrite_word) meets_reached++;
    end
    if (meet_armed && cycle == meet_cycle) begin
      logic meet_watched = watched(meet_word);
      meet_overwrite_word = int'(!dut.select_q[meet_rd]) * NUM_REGS + int'(meet_rd);
      if (!meet_watched || m_busy || m_journal.size() != 1 || !m_journal[0].filled ||
          m_journal[0].rd != meet_rd || bank_poisoned[meet_overwrite_word/NUM_REGS][meet_rd] ||
          dut.reported_q[meet_overwrite_word]) begin
        meet_armed = 1'b0;
      end else begin
        flip_bank(meet_overwrite_word / NUM_REGS, int'(meet_rd), UPSET_SINGLE);
        meets++;
      end
    end
    if (p_walker_meets_drain != 0 && !meet_armed && bank_watches == 0 && !m_busy && chance(
            p_walker_meets_drain
        )) begin
      meet_word = (int'(dut.walk_q) + BANK_WORDS - 1) % BANK_WORDS;
      if (meet_word % NUM_REGS != 0 && !bank_poisoned[meet_word/NUM_REGS][meet_word%NUM_REGS] &&
          !dut.reported_q[meet_word]) begin
        flip_bank(meet_word / NUM_REGS, meet_word % NUM_REGS, UPSET_DOUBLE);
        meet_armed = 1'b1;
        meet_cycle = cycle + BANK_WORDS - 1;
        meet_rd = reg_addr_t'(1 + next_random() % (NUM_REGS - 1));
        if (int'(meet_rd) == meet_word % NUM_REGS)
          meet_rd = (meet_rd == 5'd31) ? 5'd1 : meet_rd + 1'b1;
      end
    end

    // STORE BUFFER
    if (sb_seq.size() != 0 && sb_released[0] && chance(p_sb_drain)) begin
      void'(sb_seq.pop_front());
      void'(sb_released.pop_front());
    end
    ckpt.sb_full = (sb_seq.size() == SB_DEPTH_TB);

    // DEVICE RETURN
    if (dev_busy) begin
      if (dev_countdown == 0) begin
        ckpt.dev_ret_valid = 1'b1;
        ckpt.dev_ret_data = next_random();
        dev_busy = 1'b0;
      end else dev_countdown--;
    end

    // HOLD
    // W empties and then stays empty while held, so stopped never meets a commit
    if (p_hold != 0 && chance(p_hold)) held = !held;
    stopped = held && !w_device_load && !w_fence;

    // W STAGE
    want = !m_busy && !quiesce && !held && chance(p_commit);
    if (!w_device_load && !w_fence && want && !dev_busy && !scoreboard && chance(p_device_load))
      w_device_load = 1'b1;
    if (!w_device_load && !w_fence && want && chance(p_fence)) w_fence = 1'b1;
    ckpt.close_req = w_device_load || w_fence;

    if (!m_busy && !quiesce && (want || w_device_load || w_fence)) begin
      if (chance(p_rollback)) ckpt.rollback_req = 1'b1;
      // Around a clean end entry: in its decode cycle the interval is still
      // dropped, in the cycle it is applied and after it it is the target
      if (m_closed && !m_closed_dev && m_journal.size() != 0 && m_journal[0].last &&
          m_journal[0].filled && m_journal[0].upset == UPSET_NONE &&
          !(m_slot_valid && m_slot.upset == UPSET_DOUBLE) && chance(
              p_rollback_at_decode
          )) begin
        ckpt.rollback_req = 1'b1;
        rollback_at_decode++;
      end
      if (m_slot_valid && m_slot.last && !m_slot.dev && m_slot.upset != UPSET_DOUBLE && chance(
              p_rollback_at_release
          )) begin
        ckpt.rollback_req = 1'b1;
        rollback_at_release++;
      end
      if (released_before && chance(p_rollback_after_release)) begin
        ckpt.rollback_req = 1'b1;
        rollback_after_release++;
      end
    end
    // The device load entry in its decode cycle, which must move on
    if (!m_busy && !quiesce && m_journal.size() != 0 && m_journal[0].dev && m_journal[0].filled &&
        chance(
            p_rollback_at_device_slot
        ))
      ckpt.rollback_req = 1'b1;
    if (dev_upset_rollback) begin
      ckpt.rollback_req = 1'b1;
      dev_upsets_at_rollback++;
    end
    #1;

    if (!ckpt.rollback && !ckpt.journal_full && !ckpt.restore_busy && !quiesce) begin
      if (w_device_load) begin
        if (ckpt.quiesced && !ckpt.dev_ret_valid) begin
          ckpt.commit = 1'b1;
          ckpt.commit_dev_load = 1'b1;
          ckpt.commit_close = 1'b1;
          ckpt.commit_dev_rd = reg_addr_t'(next_random());
          dev_rd = ckpt.commit_dev_rd;
          dev_busy = 1'b1;
          dev_countdown = 1 + next_random() % max_latency;
          scoreboard = 1'b1;
          w_device_load = 1'b0;
          device_loads++;
        end
      end else if (w_fence) begin
        if (ckpt.quiesced) begin
          ckpt.commit = 1'b1;
          w_fence = 1'b0;
        end
      end else if (meet_armed && !held && cycle == meet_cycle - 1 && m_journal.size() <= 1) begin
        ckpt.commit = 1'b1;
        ckpt.commit_rd_we = 1'b1;
        ckpt.commit_rd = meet_rd;
        ckpt.commit_rd_data = next_random();
      end else if (want) begin
        logic store = chance(p_store);
        if (!(store && ckpt.sb_full)) begin
          ckpt.commit = 1'b1;
          ckpt.commit_rd_we = !store && chance(p_write);
          ckpt.commit_rd = random_rd();
          ckpt.commit_rd_data = next_random();
          ckpt.commit_close = chance(p_close);
          if (store) begin
            sb_seq.push_back(ckpt.open_seq);
            sb_released.push_back(1'b0);
          end
        end
      end
    end
    if (ckpt.rollback) begin
      w_device_load = 1'b0;
      w_fence = 1'b0;
    end
    if (ckpt.journal_full) full_cycles++;
    #1;

    // Register file and architectural state after the edge
    arch_next = ckpt.commit ? advance(arch) : arch;
    if (ckpt.commit) begin
      commits++;
      if (ckpt.commit_rd_we && ckpt.commit_rd != '0 && !ckpt.commit_dev_load)
        arch_regs[ckpt.commit_rd] = ckpt.commit_rd_data;
    end
    reference_cycle(arch_next);
    released_before = ckpt.release_valid && !ckpt.rollback;
    if (ckpt.rollback) arch = ckpt.target;
    else arch = arch_next;
  endtask

  // ---------------------------------------------------------------------------
  // CONTROLLED RESET
  // ---------------------------------------------------------------------------
  // Quiesce until the closed interval has committed, then hold reset for a
  // few cycles. Both banks must come out as zero codewords with interval 0
  // committed, whatever was in flight.
  task automatic controlled_reset();
    int wait_cycles = 0;
    quiesce_request = 1'b1;
    idle_seen = 1'b0;
    while (!(idle && idle_seen)) begin
      run_cycle();
      wait_cycles++;
      if (wait_cycles > 400) begin
        fail("idle not reached under quiesce");
        break;
      end
    end
    repeat (next_random() % 4) run_cycle();
    rst_n = 1'b0;
    repeat (2 + next_random() % 3) @(posedge clk);
    #1 rst_n = 1'b1;
    quiesce = 1'b0;
    quiesce_request = 1'b0;
    reference_reset();
    drive_idle();
    ctrl_resets++;
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < NUM_REGS; index++) begin
        if (dut.bank_q[bank][index] !== ZERO_CODEWORD)
          fail($sformatf("bank %0d x%0d not zero after reset", bank, index));
      end
    end
    if (ckpt.quiesced !== 1'b1 || ckpt.open_seq !== 4'd1 || idle !== 1'b1 || ckpt.restore_busy !== 1'b0)
      fail("interval 0 not committed after reset");
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "store-burst";
    state64 = fnv1a(seed_name) | 64'h1;

    p_commit = 700;
    p_write = 700;
    p_store = 150;
    p_close = 10;
    p_device_load = 3;
    p_fence = 2;
    p_rollback = 2;
    p_rollback_at_release = 0;
    p_rollback_at_decode = 0;
    p_rollback_after_release = 0;
    p_rollback_at_device_slot = 0;
    p_journal_upset = 0;
    p_double_at_release = 0;
    p_bank_upset = 0;
    p_sb_drain = 500;
    p_quiesce = 0;
    p_hold = 0;
    p_dev_upset = 0;
    p_dev_upset_rollback = 0;
    p_reupset = 0;
    p_walker_meets_drain = 0;
    p_three_readers = 0;
    p_window_upset = 0;
    p_window_same_bit = 0;
    three_journal = 1'b0;
    max_latency = 12;
    case (seed_name)
      "store-burst": begin
        p_store = 600;
        p_sb_drain = 150;
      end
      "device-load-rollback": begin
        p_device_load = 40;
        max_latency = 40;
        p_rollback = 10;
        p_store = 400;
        p_sb_drain = 100;
        p_dev_upset = 150;
        p_dev_upset_rollback = 500;
        p_rollback_at_device_slot = 200;
      end
      "end-decode-rollback": begin
        p_store = 400;
        p_close = 100;
        p_sb_drain = 200;
        p_rollback = 0;
        p_rollback_at_decode = 100;
        p_rollback_at_release = 100;
        p_rollback_after_release = 100;
      end
      "close-storm": begin
        p_close = 150;
        p_fence = 20;
        p_rollback_at_release = 100;
      end
      "journal-upset": begin
        p_journal_upset = 15;
        p_double_at_release = 30;
        p_rollback_at_release = 50;
      end
      "bank-upset": begin
        p_bank_upset = 20;
      end
      "restore-upset": begin
        p_rollback = 25;
        p_bank_upset = 60;
        p_journal_upset = 5;
        p_reupset = 1000;
      end
      "restore-writeback-upset": begin
        p_rollback = 25;
        p_window_upset = 150;
        p_window_same_bit = 300;
      end
      "walker-meets-drain": begin
        p_rollback = 0;
        p_device_load = 0;
        p_fence = 0;
        p_walker_meets_drain = 20;
      end
      "three-readers": begin
        p_device_load = 40;
        max_latency = 40;
        p_rollback = 25;
        p_three_readers = 1000;
      end
      "three-reports": begin
        p_device_load = 40;
        max_latency = 40;
        p_rollback = 25;
        p_three_readers = 1000;
        three_journal = 1'b1;
      end
      "ctrl-reset": begin
        p_quiesce = 4;
        p_device_load = 30;
        max_latency = 40;
        p_store = 400;
        p_sb_drain = 100;
        p_bank_upset = 5;
      end
      "hold-close": begin
        p_hold = 30;
        p_quiesce = 2;
        p_device_load = 20;
        max_latency = 40;
        p_store = 400;
        p_sb_drain = 100;
        p_rollback_at_release = 50;
      end
      default: $display("unknown seed name %s, defaults used", seed_name);
    endcase

    rst_n = 1'b0;
    quiesce = 1'b0;
    quiesce_request = 1'b0;
    held = 1'b0;
    stopped = 1'b0;
    hold_closes = 0;
    reference_reset();
    drive_idle();
    errors = 0;
    cycle = 0;
    dev_upsets = 0;
    dev_upsets_at_rollback = 0;
    reupsets = 0;
    meets = 0;
    meets_reached = 0;
    three_armed = 1'b0;
    three_pending = 1'b0;
    three_cases = 0;
    three_reached = 0;
    three_reports = 0;
    window_hits = 0;
    window_same_bit = 0;
    window_walker = 0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int step = 0; step < RUN_CYCLES; step++) begin
      run_cycle();
      if (chance(p_quiesce)) controlled_reset();
    end

    $display(
        "seed %s: %0d cycles, %0d commits, %0d releases, %0d rollbacks (%0d from the drain, %0d keeping a device load)",
        seed_name, cycle, commits, releases, rollbacks, drain_rollbacks, device_rollbacks);
    $display(
        "device loads %0d, owed closes %0d, rollback at release %0d, double error at release %0d, journal corrected %0d",
        device_loads, owed_closes, rollback_at_release, double_at_release, journal_corrected);
    $display(
        "bank fatal %0d, bank corrected %0d (%0d in the restore slot), worst bank report latency %0d cycles, journal full %0d cycles",
        bank_fatal, bank_corrected, restore_reports, worst_fatal_latency, full_cycles);
    $display("controlled resets %0d, closes of a held core %0d", ctrl_resets, hold_closes);
    $display(
        "rollback requests at an end entry decode %0d, at its release %0d, after its release %0d, at a device entry decode %0d",
        rollback_at_decode, rollback_at_release, rollback_after_release, device_slot_rollbacks);
    $display("bank walker read a double-bit word beside an overwrite report %0d times (%0d set up)",
             meets_reached, meets);
    $display(
        "bank words read by the drain, the walker and the restore copy in one cycle %0d times (%0d set up)",
        three_reached, three_cases);
    $display("cycles with three reports %0d", three_reports);
    $display(
        "device entry double errors %0d (%0d with a rollback request), second upsets after a restore correction %0d",
        dev_upsets, dev_upsets_at_rollback, reupsets);
    $display(
        "bank upsets in the restore write-back window %0d (%0d on the same bit, %0d with the walker on the word)",
        window_hits, window_same_bit, window_walker);
    if (commits == 0 || releases == 0) fail("no traffic");
    if (seed_name == "device-load-rollback" && device_rollbacks == 0)
      fail("no rollback with a device load outstanding");
    if (seed_name == "journal-upset" && (double_at_release == 0 || drain_rollbacks == 0))
      fail("no double error at release");
    if (seed_name == "end-decode-rollback" &&
        (rollback_at_decode == 0 || rollback_at_release == 0 || rollback_after_release == 0))
      fail("no rollback request in each cycle around an end entry");
    if (seed_name == "device-load-rollback" && device_slot_rollbacks == 0)
      fail("no rollback in the decode cycle of a device load entry");
    if (seed_name == "close-storm" && (rollback_at_release == 0 || owed_closes == 0))
      fail("no rollback at release or owed close");
    if (seed_name == "bank-upset" && (bank_fatal == 0 || bank_corrected == 0))
      fail("no bank upset reported");
    if (seed_name == "restore-upset" && (restore_reports == 0 || reupsets == 0))
      fail("no bank error reported by the restore copy");
    if (seed_name == "device-load-rollback" && dev_upsets_at_rollback == 0)
      fail("no device entry double error with a rollback request");
    if (seed_name == "ctrl-reset" && ctrl_resets == 0) fail("no controlled reset");
    if (seed_name == "hold-close" && (hold_closes == 0 || ctrl_resets == 0))
      fail("no close of a held core or no controlled reset");
    if (seed_name == "three-readers" && three_reached == 0)
      fail("no cycle with a bad word for each of the three readers");
    if (seed_name == "three-reports" && (three_reached == 0 || three_reports == 0))
      fail("no cycle with a report in each of the three slots");
    if (seed_name == "restore-writeback-upset" &&
        (window_same_bit == 0 || window_hits == window_same_bit || window_walker == 0))
      fail("window not hit on the same bit, on another bit and with the walker on the word");
    if (seed_name == "walker-meets-drain" && meets_reached == 0)
      fail("walker never read a double-bit word beside an overwrite report");
    if (errors == 0) $display("PASS %s", seed_name);
    else $display("FAIL %s with %0d errors", seed_name, errors);
    $finish;
  end

endmodule
