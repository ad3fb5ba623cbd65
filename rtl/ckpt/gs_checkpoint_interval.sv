// Interval counting, close decision and snapshots of the checkpoint unit.
module gs_checkpoint_interval (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              quiesce_i,
    input  logic              stopped_i,          // fetch stopped, front end, D, X and W empty
    input  logic              commit_i,
    input  logic              commit_close_i,
    input  logic              commit_dev_load_i,
    input  logic              close_req_i,
    input  logic              sb_full_i,
    input  gs_pkg::snapshot_t arch_state_i,
    input  logic              journal_full_i,
    input  logic              rollback_i,
    input  logic              drain_end_i,
    output logic              end_at_commit_o,
    output logic              bare_end_o,
    output logic              close_now_o,
    output logic              closed_o,
    output logic              closed_dev_o,
    output logic              quiesced_o,
    output gs_pkg::seq_t      open_seq_o,
    output gs_pkg::seq_t      closed_seq_o,
    output gs_pkg::snapshot_t target_o,
    output logic              tmr_err_o
);
  import gs_pkg::*;

  // ---------------------------------------------------------------------------
  // PARAMETERS AND TYPES
  // ---------------------------------------------------------------------------
  localparam int unsigned INTERVAL_COMMITS = 64;
  localparam int unsigned COUNT_W = $clog2(INTERVAL_COMMITS + 1);

  typedef logic [COUNT_W-1:0] count_t;

  localparam snapshot_t RESET_SNAPSHOT = '{
      pc: RESET_PC,
      priv: PRIV_M,
      mstatus_mpp: PRIV_U,
      default: '0
  };

  // ---------------------------------------------------------------------------
  // REGISTERED STATE
  // ---------------------------------------------------------------------------
  seq_t open_seq_q;
  count_t open_count_q;
  logic owed_close_q;
  logic stopped_q;
  logic closed_q;
  seq_t closed_seq_q;
  logic closed_dev_q;
  logic capture_q;
  snapshot_t pending_snapshot_q;
  snapshot_t committed_snapshot_q;

  // ---------------------------------------------------------------------------
  // CLOSE DECISION
  // ---------------------------------------------------------------------------
  logic dev_issue;
  logic keep_closed;
  logic held_empty;
  logic close_due;
  logic end_at_commit;
  logic bare_end;
  logic close_now;

  assign dev_issue = commit_i && commit_dev_load_i;
  assign keep_closed = closed_q && closed_dev_q;

  // A core held with fetch stopped closes its open interval once M has
  // emptied too, which the second stopped cycle in a row shows. Its
  // committed stores are then released and drained before the core counts
  // as drained, instead of waiting in the buffer across the hold.
  assign held_empty = stopped_i && stopped_q;
  assign close_due = owed_close_q || sb_full_i || close_req_i || held_empty ||
                     (open_count_q >= count_t'(INTERVAL_COMMITS));

  // A second close waits for the closed interval to commit. Commits keep
  // joining the open interval meanwhile, and a device store or CSR write
  // that could not end its own interval leaves an owed close behind.
  assign end_at_commit = commit_i && !closed_q &&
                         (close_due || commit_close_i || commit_dev_load_i ||
                          (open_count_q == count_t'(INTERVAL_COMMITS - 1)));
  assign bare_end = !commit_i && !rollback_i && close_due && (open_count_q != '0) && !closed_q &&
                    !journal_full_i && !quiesce_i;
  assign close_now = end_at_commit || bare_end;

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------
  count_t open_count_d;
  logic   owed_close_d;
  logic   closed_d;

  always_comb begin
    open_count_d = open_count_q;
    if (rollback_i || close_now) open_count_d = '0;
    else if (commit_i && (open_count_q != count_t'(INTERVAL_COMMITS)))
      open_count_d = open_count_q + 1'b1;
  end

  always_comb begin
    owed_close_d = owed_close_q;
    if (rollback_i || close_now) owed_close_d = 1'b0;
    else if (commit_i && commit_close_i) owed_close_d = 1'b1;
  end

  always_comb begin
    closed_d = closed_q;
    if (close_now) closed_d = 1'b1;
    else if (drain_end_i) closed_d = 1'b0;
    else if (rollback_i && !keep_closed) closed_d = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // SNAPSHOTS
  // ---------------------------------------------------------------------------
  // The closed snapshot is taken one cycle after the close, when arch_state
  // includes the closing commit. A drain or rollback in that cycle bypasses it.
  // A rollback in the cycle the end entry is applied targets the closed
  // interval, because its release goes ahead in that cycle.
  snapshot_t closed_snapshot;

  assign closed_snapshot = capture_q ? arch_state_i : pending_snapshot_q;

  // ---------------------------------------------------------------------------
  // VOTED REGISTERS
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_W_REGS = 10;
  logic [NUM_W_REGS-1:0] w_err;

  gs_tmr_reg #(
      .WIDTH      (SEQ_W),
      .RESET_VALUE(SEQ_W'(1))
  ) u_open_seq_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (close_now),
      .d_i   (open_seq_q + 1'b1),
      .q_o   (open_seq_q),
      .err_o (w_err[0])
  );

  gs_tmr_reg #(
      .WIDTH(COUNT_W)
  ) u_open_count_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (open_count_d),
      .q_o   (open_count_q),
      .err_o (w_err[1])
  );

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_owed_close_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (owed_close_d),
      .q_o   (owed_close_q),
      .err_o (w_err[2])
  );

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_closed_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (closed_d),
      .q_o   (closed_q),
      .err_o (w_err[3])
  );

  gs_tmr_reg #(
      .WIDTH(SEQ_W)
  ) u_closed_seq_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (close_now),
      .d_i   (open_seq_q),
      .q_o   (closed_seq_q),
      .err_o (w_err[4])
  );

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_closed_dev_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (close_now),
      .d_i   (dev_issue),
      .q_o   (closed_dev_q),
      .err_o (w_err[5])
  );

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_capture_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (close_now),
      .q_o   (capture_q),
      .err_o (w_err[6])
  );

  gs_tmr_reg #(
      .WIDTH      ($bits(snapshot_t)),
      .RESET_VALUE(RESET_SNAPSHOT)
  ) u_pending_snapshot_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (capture_q),
      .d_i   (arch_state_i),
      .q_o   (pending_snapshot_q),
      .err_o (w_err[7])
  );

  gs_tmr_reg #(
      .WIDTH      ($bits(snapshot_t)),
      .RESET_VALUE(RESET_SNAPSHOT)
  ) u_committed_snapshot_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (drain_end_i),
      .d_i   (closed_snapshot),
      .q_o   (committed_snapshot_q),
      .err_o (w_err[8])
  );

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_stopped_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (stopped_i),
      .q_o   (stopped_q),
      .err_o (w_err[9])
  );

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign end_at_commit_o = end_at_commit;
  assign bare_end_o      = bare_end;
  assign close_now_o     = close_now;
  assign closed_o        = closed_q;
  assign closed_dev_o    = closed_dev_q;
  assign quiesced_o      = (open_count_q == '0) && !closed_q;
  assign open_seq_o      = open_seq_q;
  assign closed_seq_o    = closed_seq_q;
  assign target_o        = (keep_closed || drain_end_i) ? closed_snapshot : committed_snapshot_q;
  assign tmr_err_o       = |w_err;

endmodule
