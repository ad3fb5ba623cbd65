// Formal harness of the checkpoint unit: the restore length from any state in which a rollback starts.
module gs_checkpoint_fv
  import gs_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      quiesce_i,
    input logic      commit,
    input logic      commit_rd_we,
    input reg_addr_t commit_rd,
    input word_t     commit_rd_data,
    input logic      commit_close,
    input logic      commit_dev_load,
    input reg_addr_t commit_dev_rd,
    input logic      close_req,
    input snapshot_t arch_state,
    input logic      sb_full,
    input logic      dev_ret_valid,
    input word_t     dev_ret_data,
    input logic      rollback_req
);

  localparam int unsigned RESTORE_CYCLES = NUM_REGS;
  localparam int unsigned SINCE_W = 6;

  gs_ckpt_if ckpt ();
  gs_rf_if rf ();

  logic         idle;
  unit_events_t unused_event;
  stage_flags_t unused_tmr_err;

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
      .ckpt     (ckpt),
      .rf       (rf),
      .idle_o   (idle),
      .event_o  (unused_event),
      .tmr_err_o(unused_tmr_err)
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
  always @(*) if (checked) assert (ckpt.restore_busy == in_copy);
  always @(*) if (checked && in_copy) assert (rf.restore_addr == reg_addr_t'(since_q - 1'b1));
  always @(*) if (checked) assert (rf.restore_en == (in_copy && !skipped));

  // Nothing starts a second rollback during the copy
  always @(*) if (checked && ckpt.restore_busy) assert (!ckpt.rollback);

  // INDUCTION INVARIANTS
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

  // The closed interval and only it has its end entry in the journal or the
  // slot, and with no commit in the open interval the youngest journal entry
  // is that end entry
  logic [7:0] held_end;
  logic [2:0] youngest;

  for (genvar entry = 0; entry < 8; entry++) begin : g_end_entry
    assign held_end[entry] = (4'(3'(entry - dut.head_q)) < dut.fill_q) && dut.entry_data[entry].last;
  end

  assign youngest = dut.head_q + 3'(dut.fill_q) - 3'd1;

  // The harness flips no journal bit, so every entry in use decodes clean and
  // the slot never holds an uncorrectable entry
  for (genvar entry = 0; entry < 8; entry++) begin : g_clean_entry
    always @(*)
      if (checked && (4'(3'(entry - dut.head_q)) < dut.fill_q))
        assert (!dut.entry_double[entry]);
  end
  always @(*) if (checked) assert (!dut.slot_q.rollback && !dut.slot_q.fatal);

  always @(*) if (checked) assert (dut.closed_q == (held_end != '0 || dut.slot_q.ends));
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

endmodule
