// Checkpoint intervals, register journal, two-bank checkpoint register file and rollback.
module gs_checkpoint (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 quiesce_i,  // no new interval closes
    input  logic                 stopped_i,  // fetch stopped, front end, D, X and W empty
           gs_ckpt_if.checkpoint ckpt,
           gs_rf_if.restorer     rf,
    output logic                 idle_o,     // no closed interval left to commit
    output gs_pkg::unit_events_t event_o,
    output gs_pkg::stage_flags_t tmr_err_o
);
  import gs_pkg::*;

  // ---------------------------------------------------------------------------
  // PARAMETERS AND TYPES
  // ---------------------------------------------------------------------------
  localparam int unsigned JOURNAL_DEPTH = 8;
  localparam int unsigned JOURNAL_PTR_W = $clog2(JOURNAL_DEPTH);
  localparam int unsigned JOURNAL_FILL_W = JOURNAL_PTR_W + 1;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned WALK_W = REG_ADDR_W + 1;  // {bank, register}
  localparam int unsigned BANK_WORDS = NUM_BANKS * NUM_REGS;
  localparam logic [31:0] JOURNAL_ADDR_BASE = 32'h0000_0100;

  typedef logic [JOURNAL_PTR_W-1:0] journal_ptr_t;
  typedef logic [JOURNAL_FILL_W-1:0] journal_fill_t;
  typedef logic [JOURNAL_CODE_W-1:0] journal_code_t;
  typedef logic [WALK_W-1:0] walk_t;
  typedef logic [JOURNAL_DEPTH-1:0] journal_sel_t;
  typedef logic [BANK_WORDS-1:0] word_sel_t;

  typedef struct packed {
    logic      last;   // end flag of the interval
    reg_addr_t rd;     // zero for an entry without a register write
    word_t     value;
  } journal_entry_t;

  // Head entry decoded a cycle ahead, with the decisions it will take
  typedef struct packed {
    logic         rollback;   // uncorrectable, not a device load entry
    logic         ends;       // clean end entry, or the device load entry
    logic         write;      // clean, with a register write
    logic         device;     // the device load entry
    logic         corrected;
    logic         fatal;      // uncorrectable device load entry
    journal_ptr_t index;
    reg_addr_t    rd;
    word_t        value;
  } drain_slot_t;

  // Port copies of the slot decisions
  typedef struct packed {
    logic rollback;
    logic ends;
  } drain_port_t;

  // ---------------------------------------------------------------------------
  // ARRAYS
  // ---------------------------------------------------------------------------
  journal_code_t journal_q[JOURNAL_DEPTH];
  code_t bank_q[NUM_BANKS][NUM_REGS];

  // ---------------------------------------------------------------------------
  // REGISTERED STATE
  // ---------------------------------------------------------------------------
  journal_ptr_t head_q;
  journal_sel_t head_sel_q;  // head_q decoded
  journal_fill_t fill_q;
  logic dev_slot_q;  // reserved slot not yet applied to the bank
  logic dev_wait_q;  // reserved slot not yet filled
  reg_addr_t dev_rd_q;
  logic [NUM_REGS-1:0] select_q;  // bank holding the committed word
  logic [NUM_REGS-1:0] pending_q;  // drained word waits in the other bank
  logic restore_busy_q;
  reg_addr_t restore_index_q;
  word_sel_t restore_sel_q;  // bank word {select_q[restore_index_q], restore_index_q}
  drain_slot_t slot_q;
  drain_port_t port_q;
  walk_t walk_q;
  logic fix_q;  // restore copy write-back owed
  walk_t fix_word_q;
  code_t fix_mask_q;  // bit that the write-back flips
  logic [NUM_BANKS*NUM_REGS-1:0] reported_q;  // bank word error already reported
  unit_events_t event_q;

  // ---------------------------------------------------------------------------
  // DRAIN
  // ---------------------------------------------------------------------------
  // Every entry is decoded where it sits and the head picks among the decoded
  // entries, so the head select meets the data only at the last gate.
  journal_entry_t entry_data[JOURNAL_DEPTH];
  journal_sel_t entry_single;
  journal_sel_t entry_double;

  for (genvar entry = 0; entry < JOURNAL_DEPTH; entry++) begin : g_entry
    logic          [JOURNAL_DATA_W-1:0] data;
    journal_code_t                      unused_fixed;

    gs_secded_dec #(
        .DATA_W(JOURNAL_DATA_W)
    ) u_dec (
        .code_i  (journal_q[entry]),
        .data_o  (data),
        .code_o  (unused_fixed),
        .single_o(entry_single[entry]),
        .double_o(entry_double[entry])
    );

    assign entry_data[entry] = journal_entry_t'(data);
  end

  journal_entry_t head_entry;
  logic           head_single;
  logic           head_double;

  always_comb begin
    head_entry  = '0;
    head_single = 1'b0;
    head_double = 1'b0;
    for (int entry = 0; entry < JOURNAL_DEPTH; entry++) begin
      if (head_sel_q[entry]) begin
        head_entry  = head_entry | entry_data[entry];
        head_single = head_single | entry_single[entry];
        head_double = head_double | entry_double[entry];
      end
    end
  end

  logic decode_valid;
  logic head_device;
  logic decode_fire;
  logic rollback;
  logic drain_end;
  logic drain_write;
  logic closed_q;
  logic rollback_out;
  logic release_out;

  // DECODE AHEAD
  // The head is decoded in the cycle before it is applied, and the slot
  // register carries the decisions, so the rollback, release and bank write
  // start from flops. The reserved slot of a device load is always the head
  // while it is in the journal, because the load issues only into an empty
  // journal, and a rollback moves it on like any other cycle.
  assign head_device  = dev_slot_q && !slot_q.device;
  assign decode_valid = (fill_q != '0) && !dev_wait_q;
  assign decode_fire  = decode_valid && (!rollback || head_device);

  drain_slot_t slot_d;
  drain_port_t port_d;

  always_comb begin
    slot_d           = '0;
    slot_d.rollback  = decode_fire && head_double && !head_device;
    slot_d.ends      = decode_fire && (head_device || (head_entry.last && !head_double));
    slot_d.write     = decode_fire && !head_double && (head_entry.rd != '0);
    slot_d.device    = decode_fire && head_device;
    slot_d.corrected = decode_fire && head_single;
    slot_d.fatal     = decode_fire && head_device && head_double;
    slot_d.index     = head_q;
    slot_d.rd        = head_entry.rd;
    slot_d.value     = head_entry.value;
    port_d.rollback  = slot_d.rollback;
    port_d.ends      = slot_d.ends;
  end

  // APPLY
  // A clean end entry is applied even in a rollback cycle, because its
  // interval counts as committed from its decode and becomes the target.
  // An entry of a dropped interval may still write the other bank, which a
  // rollback never reads because it clears the pending bits.
  assign rollback    = (ckpt.rollback_req && !restore_busy_q) || slot_q.rollback;
  assign drain_end   = slot_q.ends && closed_q;
  assign drain_write = slot_q.write;

  // PORT COPIES
  // The ports take their own copy of the slot decisions, and the request
  // without the restore_busy_q term, which never changes the result because
  // no request comes during the copy. This keeps synthesis from merging the
  // ports with the wide internal fanout.
  assign rollback_out = ckpt.rollback_req || port_q.rollback;
  assign release_out  = port_q.ends;

  // Drained word and the word it overwrites
  code_t drain_code;
  logic  drain_bank;
  code_t overwrite_code;
  word_t unused_overwrite_data;
  code_t unused_overwrite_fixed;
  logic  overwrite_single;
  logic  overwrite_double;

  gs_secded_enc #(
      .DATA_W(XLEN)
  ) u_drain_enc (
      .data_i(slot_q.value),
      .code_o(drain_code)
  );

  assign drain_bank     = !select_q[slot_q.rd];
  assign overwrite_code = bank_q[drain_bank][slot_q.rd];

  gs_secded_dec #(
      .DATA_W(XLEN)
  ) u_overwrite_dec (
      .code_i  (overwrite_code),
      .data_o  (unused_overwrite_data),
      .code_o  (unused_overwrite_fixed),
      .single_o(overwrite_single),
      .double_o(overwrite_double)
  );

  // ---------------------------------------------------------------------------
  // INTERVALS
  // ---------------------------------------------------------------------------
  logic      commit;
  logic      has_write;
  logic      journal_full;
  logic      end_at_commit;
  logic      bare_end;
  logic      close_now;
  logic      closed_dev_q;
  logic      quiesced;
  seq_t      open_seq;
  seq_t      closed_seq;
  snapshot_t target;
  logic      interval_err;
  logic      append;

  assign commit = ckpt.commit;
  assign has_write = ckpt.commit_rd_we && (ckpt.commit_rd != '0) && !ckpt.commit_dev_load;
  assign journal_full = (fill_q == journal_fill_t'(JOURNAL_DEPTH));

  gs_checkpoint_interval u_interval (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .quiesce_i        (quiesce_i),
      .stopped_i        (stopped_i),
      .commit_i         (commit),
      .commit_close_i   (ckpt.commit_close),
      .commit_dev_load_i(ckpt.commit_dev_load),
      .close_req_i      (ckpt.close_req),
      .sb_full_i        (ckpt.sb_full),
      .arch_state_i     (ckpt.arch_state),
      .journal_full_i   (journal_full),
      .rollback_i       (rollback),
      .drain_end_i      (drain_end),
      .end_at_commit_o  (end_at_commit),
      .bare_end_o       (bare_end),
      .close_now_o      (close_now),
      .closed_o         (closed_q),
      .closed_dev_o     (closed_dev_q),
      .quiesced_o       (quiesced),
      .open_seq_o       (open_seq),
      .closed_seq_o     (closed_seq),
      .target_o         (target),
      .tmr_err_o        (interval_err)
  );

  assign append = (commit && (has_write || end_at_commit || ckpt.commit_dev_load)) || bare_end;

  // ---------------------------------------------------------------------------
  // JOURNAL WRITE
  // ---------------------------------------------------------------------------
  journal_entry_t append_entry;
  journal_code_t  append_code;
  journal_entry_t fill_entry;
  journal_code_t  fill_code;
  logic           fill;

  // The value field is taken from the commit port even for an entry without a
  // register write, whose value is never read. This keeps the register write
  // decode off the path from the commit port into the check bits.
  always_comb begin
    append_entry.last  = close_now || ckpt.commit_dev_load;
    append_entry.rd    = '0;
    append_entry.value = ckpt.commit_rd_data;
    if (commit && ckpt.commit_dev_load) begin
      append_entry.rd = ckpt.commit_dev_rd;
    end else if (commit && ckpt.commit_rd_we) begin
      append_entry.rd = ckpt.commit_rd;
    end
  end

  gs_secded_enc #(
      .DATA_W(JOURNAL_DATA_W)
  ) u_append_enc (
      .data_i(append_entry),
      .code_o(append_code)
  );

  assign fill             = ckpt.dev_ret_valid && dev_wait_q;
  assign fill_entry.last  = 1'b1;
  assign fill_entry.rd    = dev_rd_q;
  assign fill_entry.value = ckpt.dev_ret_data;

  gs_secded_enc #(
      .DATA_W(JOURNAL_DATA_W)
  ) u_fill_enc (
      .data_i(fill_entry),
      .code_o(fill_code)
  );

  // The tail is always head_q plus fill_q, so it is decoded from those
  // registers instead of having a register of its own
  journal_sel_t tail_sel;

  always_comb begin
    tail_sel = '0;
    tail_sel[head_q+journal_ptr_t'(fill_q)] = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < JOURNAL_DEPTH; entry++) begin
      if (fill && head_sel_q[entry]) journal_q[entry] <= fill_code;
      else if (append && tail_sel[entry]) journal_q[entry] <= append_code;
    end
  end

  // POINTERS AND FILL
  // The append arrives late from the commit port, so it is added after the
  // rollback choice. An append never meets a rollback, because W does not
  // commit in a rollback cycle and a bare end is never taken in one.
  journal_ptr_t  head_d;
  journal_sel_t  head_sel_d;
  journal_sel_t  head_sel_next;
  journal_fill_t fill_base;
  journal_fill_t fill_d;

  assign head_sel_next = {head_sel_q[JOURNAL_DEPTH-2:0], head_sel_q[JOURNAL_DEPTH-1]};

  always_comb begin
    head_d     = head_q;
    head_sel_d = head_sel_q;
    if (decode_fire) begin
      head_d     = head_q + 1'b1;
      head_sel_d = head_sel_next;
    end
  end

  always_comb begin
    if (rollback) fill_base = journal_fill_t'(head_device && !decode_fire);
    else fill_base = fill_q - journal_fill_t'(decode_fire);
    fill_d = fill_base + journal_fill_t'(append);
  end

  // ---------------------------------------------------------------------------
  // DEVICE LOAD SLOT
  // ---------------------------------------------------------------------------
  logic dev_issue;
  logic dev_slot_d;
  logic dev_wait_d;

  assign dev_issue = commit && ckpt.commit_dev_load;

  always_comb begin
    dev_slot_d = dev_slot_q;
    if (dev_issue) dev_slot_d = 1'b1;
    else if (slot_q.device) dev_slot_d = 1'b0;
  end

  always_comb begin
    dev_wait_d = dev_wait_q;
    if (dev_issue) dev_wait_d = 1'b1;
    else if (fill) dev_wait_d = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // BANK SELECT AND PENDING BITS
  // ---------------------------------------------------------------------------
  logic [NUM_REGS-1:0] drain_onehot;
  logic [NUM_REGS-1:0] select_d;
  logic [NUM_REGS-1:0] pending_d;

  always_comb begin
    drain_onehot = '0;
    drain_onehot[slot_q.rd] = drain_write;
  end

  always_comb begin
    select_d  = select_q;
    pending_d = pending_q | drain_onehot;
    if (drain_end) begin
      select_d  = select_q ^ pending_d;
      pending_d = '0;
    end else if (rollback) begin
      pending_d = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // WALKER AND RESTORE READ
  // ---------------------------------------------------------------------------
  logic      walk_bank;
  reg_addr_t walk_rd;
  code_t     walk_code;
  code_t     walk_fixed;
  logic      walk_single;
  logic      walk_double;
  word_t     unused_walk_data;
  logic      walk_collide;
  logic      walk_fix;
  logic      walk_owed;  // the walker's word still owes the restore write-back

  // A word that owes the restore write-back is read as it will be after the
  // flip. Skipping it instead would leave an upset of that cycle unread for 64
  // more cycles, one past the bound.
  assign {walk_bank, walk_rd} = walk_q;
  assign walk_owed = fix_q && (fix_word_q == walk_q);
  assign walk_code = bank_q[walk_bank][walk_rd] ^ (walk_owed ? fix_mask_q : '0);

  gs_secded_dec #(
      .DATA_W(XLEN)
  ) u_walk_dec (
      .code_i  (walk_code),
      .data_o  (unused_walk_data),
      .code_o  (walk_fixed),
      .single_o(walk_single),
      .double_o(walk_double)
  );

  assign walk_collide = drain_write && (walk_bank == drain_bank) && (walk_rd == slot_q.rd);

  word_t restore_data;
  code_t restore_code;
  code_t restore_fixed;
  logic  restore_single;
  logic  restore_double;
  walk_t restore_word;
  logic  restore_en;
  logic  restore_fix;

  assign restore_word = {|restore_sel_q[BANK_WORDS-1:NUM_REGS], restore_index_q};
  assign restore_en   = restore_busy_q && !(dev_slot_q && (dev_rd_q == restore_index_q));

  always_comb begin
    restore_code = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int index = 0; index < NUM_REGS; index++) begin
        if (restore_sel_q[bank*NUM_REGS+index]) restore_code = restore_code | bank_q[bank][index];
      end
    end
  end

  gs_secded_dec #(
      .DATA_W(XLEN)
  ) u_restore_dec (
      .code_i  (restore_code),
      .data_o  (restore_data),
      .code_o  (restore_fixed),
      .single_o(restore_single),
      .double_o(restore_double)
  );

  // BANK ERROR REPORTS
  // The overwrite check takes the bank slot. A walker report that meets it
  // moves to the restore slot, and a restore copy report there gives way and
  // leaves its word to the walker, which reads every word within 64 cycles.
  // The walker never yields, so its bound holds whatever the drain does.
  walk_t overwrite_word;
  logic  overwrite_report;
  logic  walk_restored;  // the restore copy reads the walker's word
  logic  walk_silent;
  logic  walk_report;
  logic  walk_moved;
  logic  restore_found;
  logic  restore_report;

  assign overwrite_word = {drain_bank, slot_q.rd};
  assign overwrite_report = drain_write && (overwrite_single || overwrite_double)
      && !reported_q[overwrite_word];
  assign walk_restored = restore_en && (restore_word == walk_q);
  assign walk_silent = reported_q[walk_q] || walk_restored;
  assign walk_fix = walk_single && !walk_collide && !walk_restored;
  assign walk_report = (walk_single || walk_double) && !walk_collide && !walk_silent;
  assign walk_moved = walk_report && overwrite_report;
  assign restore_found = restore_en && (restore_single || restore_double)
      && !reported_q[restore_word];
  assign restore_report = restore_found && !walk_moved;

  // The restore copy writes back what it corrects. A single-bit error left
  // marked in the bank would turn into an unreported double-bit error at the
  // next upset of the same word.
  assign restore_fix = restore_en && restore_single && !walk_moved;

  // RESTORE WRITE-BACK
  // The correction is written back one cycle after the read, from registers,
  // so that the bank write enables do not wait for the report arbitration,
  // which follows the overwrite check of the drained word. The registers hold
  // the word and the corrected bit, and the write-back flips that bit again,
  // so that an upset of another bit of the word in between stays in the word.
  // The walker leaves the word that the copy reads to the copy. In the
  // write-back cycle it reads the word with the flip applied, and a repair of
  // its own then replaces the flip. No drain writes that word in between:
  // during a restore only the device load entry drains, into a register that
  // the copy skips.
  logic  fix_d;
  code_t fix_mask_d;

  assign fix_d      = restore_fix;
  assign fix_mask_d = restore_code ^ restore_fixed;

  // A word whose error was reported but not repaired stays marked until it is
  // written, so the walker and the drain do not report the same fault again.
  logic [NUM_BANKS*NUM_REGS-1:0] reported_d;

  always_comb begin
    reported_d = reported_q;
    if (walk_report && walk_double) reported_d[walk_q] = 1'b1;
    if (restore_report && restore_double) reported_d[restore_word] = 1'b1;
    if (restore_fix) reported_d[restore_word] = 1'b0;
    if (walk_fix) reported_d[walk_q] = 1'b0;
    if (drain_write) reported_d[overwrite_word] = 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int index = 0; index < NUM_REGS; index++) bank_q[bank][index] <= ZERO_CODEWORD;
      end
    end else begin
      if (fix_q)
        bank_q[fix_word_q[REG_ADDR_W]][fix_word_q[REG_ADDR_W-1:0]]
          <= bank_q[fix_word_q[REG_ADDR_W]][fix_word_q[REG_ADDR_W-1:0]] ^ fix_mask_q;
      if (walk_fix) bank_q[walk_bank][walk_rd] <= walk_fixed;
      if (drain_write) bank_q[drain_bank][slot_q.rd] <= drain_code;
    end
  end

  // ---------------------------------------------------------------------------
  // RESTORE SEQUENCER
  // ---------------------------------------------------------------------------
  logic      restore_last;
  logic      restore_busy_d;
  reg_addr_t restore_index_d;

  assign restore_last = restore_busy_q && (restore_index_q == reg_addr_t'(NUM_REGS - 1));

  always_comb begin
    restore_busy_d  = restore_busy_q;
    restore_index_d = restore_index_q;
    if (rollback) begin
      restore_busy_d  = 1'b1;
      restore_index_d = '0;
    end else if (restore_busy_q) begin
      restore_busy_d  = !restore_last;
      restore_index_d = restore_index_q + 1'b1;
    end
  end

  // The bank word of the next copy step is decoded a cycle ahead, from the
  // select bits as they will be after this edge
  word_sel_t restore_sel_d;

  always_comb begin
    restore_sel_d = '0;
    restore_sel_d[{select_d[restore_index_d], restore_index_d}] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // ERROR EVENTS
  // ---------------------------------------------------------------------------
  localparam int unsigned SLOT_JOURNAL = 0;
  localparam int unsigned SLOT_BANK = 1;
  localparam int unsigned SLOT_RESTORE = 2;

  unit_events_t event_d;
  word_t        journal_addr;

  assign journal_addr = JOURNAL_ADDR_BASE | word_t'(slot_q.index);

  always_comb begin
    event_d = '0;
    for (int slot = 0; slot < EVENT_SLOTS; slot++) event_d[slot].unit = UNIT_CHECKPOINT;

    // Applied journal entry
    event_d[SLOT_JOURNAL].addr = journal_addr;
    if (slot_q.fatal) begin
      event_d[SLOT_JOURNAL].valid     = 1'b1;
      event_d[SLOT_JOURNAL].err_class = ERR_FATAL;
    end else if (slot_q.rollback) begin
      event_d[SLOT_JOURNAL].valid     = 1'b1;
      event_d[SLOT_JOURNAL].err_class = ERR_ROLLED_BACK;
    end else if (slot_q.corrected) begin
      event_d[SLOT_JOURNAL].valid     = 1'b1;
      event_d[SLOT_JOURNAL].err_class = ERR_CORRECTED;
    end

    // Overwritten word, else the walker
    if (overwrite_report) begin
      event_d[SLOT_BANK].valid     = 1'b1;
      event_d[SLOT_BANK].err_class = overwrite_double ? ERR_FATAL : ERR_CORRECTED;
      event_d[SLOT_BANK].addr      = word_t'(overwrite_word);
    end else if (walk_report) begin
      event_d[SLOT_BANK].valid     = 1'b1;
      event_d[SLOT_BANK].err_class = walk_double ? ERR_FATAL : ERR_CORRECTED;
      event_d[SLOT_BANK].addr      = word_t'(walk_q);
    end

    // Walker report moved out of the bank slot, else the restore copy
    if (walk_moved) begin
      event_d[SLOT_RESTORE].valid     = 1'b1;
      event_d[SLOT_RESTORE].err_class = walk_double ? ERR_FATAL : ERR_CORRECTED;
      event_d[SLOT_RESTORE].addr      = word_t'(walk_q);
    end else if (restore_report) begin
      event_d[SLOT_RESTORE].valid     = 1'b1;
      event_d[SLOT_RESTORE].err_class = restore_double ? ERR_FATAL : ERR_CORRECTED;
      event_d[SLOT_RESTORE].addr      = word_t'(restore_word);
    end

    for (int slot = 0; slot < EVENT_SLOTS; slot++) begin
      if (!event_d[slot].valid) event_d[slot] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // VOTED REGISTERS
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_W_REGS = 18;
  logic [NUM_W_REGS-1:0] w_err;
  logic walk_err;

  gs_tmr_reg #(
      .WIDTH(JOURNAL_PTR_W)
  ) u_head_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (head_d),
      .q_o   (head_q),
      .err_o (w_err[0])
  );

  gs_tmr_reg #(
      .WIDTH      (JOURNAL_DEPTH),
      .RESET_VALUE(journal_sel_t'(1))
  ) u_head_sel_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (head_sel_d),
      .q_o   (head_sel_q),
      .err_o (w_err[1])
  );

  gs_tmr_reg #(
      .WIDTH(JOURNAL_FILL_W)
  ) u_fill_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (fill_d),
      .q_o   (fill_q),
      .err_o (w_err[2])
  );

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_dev_slot_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (dev_slot_d),
      .q_o   (dev_slot_q),
      .err_o (w_err[3])
  );

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_dev_wait_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (dev_wait_d),
      .q_o   (dev_wait_q),
      .err_o (w_err[4])
  );

  gs_tmr_reg #(
      .WIDTH(REG_ADDR_W)
  ) u_dev_rd_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (dev_issue),
      .d_i   (ckpt.commit_dev_rd),
      .q_o   (dev_rd_q),
      .err_o (w_err[5])
  );

  gs_tmr_reg #(
      .WIDTH(NUM_REGS)
  ) u_select_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (select_d),
      .q_o   (select_q),
      .err_o (w_err[6])
  );

  gs_tmr_reg #(
      .WIDTH(NUM_REGS)
  ) u_pending_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (pending_d),
      .q_o   (pending_q),
      .err_o (w_err[7])
  );

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_restore_busy_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (restore_busy_d),
      .q_o   (restore_busy_q),
      .err_o (w_err[8])
  );

  gs_tmr_reg #(
      .WIDTH(REG_ADDR_W)
  ) u_restore_index_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (restore_index_d),
      .q_o   (restore_index_q),
      .err_o (w_err[9])
  );

  gs_tmr_reg #(
      .WIDTH      (BANK_WORDS),
      .RESET_VALUE(word_sel_t'(1))
  ) u_restore_sel_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (restore_sel_d),
      .q_o   (restore_sel_q),
      .err_o (w_err[10])
  );

  gs_tmr_reg #(
      .WIDTH($bits(drain_slot_t))
  ) u_slot_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (slot_d),
      .q_o   (slot_q),
      .err_o (w_err[11])
  );

  gs_tmr_reg #(
      .WIDTH($bits(drain_port_t))
  ) u_port_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (port_d),
      .q_o   (port_q),
      .err_o (w_err[12])
  );

  gs_tmr_reg #(
      .WIDTH($bits(unit_events_t))
  ) u_event_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (event_d),
      .q_o   (event_q),
      .err_o (w_err[13])
  );

  gs_tmr_reg #(
      .WIDTH(NUM_BANKS * NUM_REGS)
  ) u_reported_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (reported_d),
      .q_o   (reported_q),
      .err_o (w_err[14])
  );

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_fix_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (fix_d),
      .q_o   (fix_q),
      .err_o (w_err[15])
  );

  gs_tmr_reg #(
      .WIDTH(WALK_W)
  ) u_fix_word_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (restore_word),
      .q_o   (fix_word_q),
      .err_o (w_err[16])
  );

  gs_tmr_reg #(
      .WIDTH($bits(code_t))
  ) u_fix_mask_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (fix_mask_d),
      .q_o   (fix_mask_q),
      .err_o (w_err[17])
  );

  gs_tmr_reg #(
      .WIDTH(WALK_W)
  ) u_walk_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (walk_q + 1'b1),
      .q_o   (walk_q),
      .err_o (walk_err)
  );

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign ckpt.journal_full = journal_full;
  assign ckpt.quiesced = quiesced;
  assign ckpt.open_seq = open_seq;
  assign ckpt.release_valid = release_out;
  assign ckpt.release_seq = closed_seq;
  assign ckpt.discard = rollback_out;
  assign ckpt.dev_slot_committed = slot_q.device;
  assign ckpt.rollback = rollback_out;
  assign ckpt.target = target;
  assign ckpt.restore_busy = restore_busy_q;

  assign rf.restore_en = restore_en;
  assign rf.restore_addr = restore_index_q;
  assign rf.restore_data = restore_data;

  assign idle_o = !closed_q;
  assign event_o = event_q;

  always_comb begin
    tmr_err_o            = '0;
    tmr_err_o[STAGE_W]   = |w_err || interval_err;
    tmr_err_o[STAGE_SYS] = walk_err;
  end

endmodule
