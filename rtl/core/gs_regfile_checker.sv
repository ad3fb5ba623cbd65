// Assertions on the register file, bound into every gs_regfile.
`ifndef SYNTHESIS
module gs_regfile_checker (
    input logic                                        clk_i,
    input logic                                        rst_ni,
          gs_rf_if.regfile                             rf,
    input gs_pkg::code_t                               word_q       [gs_pkg::NUM_REGS],
    input logic                                        fix_valid,
    input logic                                        fix_port_b,
    input gs_pkg::reg_addr_t                           fix_addr,
    input gs_pkg::code_t                               fix_code,
    input logic                                        pending_write,
    input gs_pkg::reg_addr_t                           pending_addr,
    input gs_pkg::word_t                               pending_data,
    input logic                 [gs_pkg::NUM_REGS-1:0] fix_select,
    input logic                 [gs_pkg::NUM_REGS-1:0] reported_q,
    input gs_pkg::unit_events_t                        event_o
);
  import gs_pkg::*;

  // Array words are compared after decoding, and a word that decodes as a
  // double error is skipped, because the fault-injection harness may flip
  // stored bits in any cycle while these checks run.

  // ---------------------------------------------------------------------------
  // LAST WRITES
  // ---------------------------------------------------------------------------
  // The write-back of an edge can land beside a restore and a pending write of
  // other words, so each source is followed on its own.
  logic      restore_done;
  reg_addr_t restore_addr_q;
  word_t     restore_data_q;
  logic      pending_done;
  reg_addr_t pending_addr_q;
  word_t     pending_data_q;
  logic      fix_done;
  reg_addr_t fix_addr_q;
  word_t     fix_data_q;
  logic      fix_cancel;

  // Architectural writes of the last two cycles, for the bypass and landing
  logic      arch_valid_q;
  reg_addr_t arch_addr_q;
  word_t     arch_data_q;
  logic      arch_valid_qq;
  reg_addr_t arch_addr_qq;
  word_t     arch_data_qq;
  logic      restore_hit_q;

  assign fix_cancel = rf.restore_en && rf.restore_addr == fix_addr;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      restore_done  <= 1'b0;
      pending_done  <= 1'b0;
      fix_done      <= 1'b0;
      arch_valid_q  <= 1'b0;
      arch_valid_qq <= 1'b0;
    end else begin
      restore_done   <= rf.restore_en && rf.restore_addr != '0;
      restore_addr_q <= rf.restore_addr;
      restore_data_q <= rf.restore_data;
      pending_done   <= pending_write && !(rf.restore_en && rf.restore_addr == pending_addr);
      pending_addr_q <= pending_addr;
      pending_data_q <= pending_data;
      fix_done       <= fix_valid && !fix_cancel;
      fix_addr_q     <= fix_addr;
      fix_data_q     <= rf.corr_a ? rf.rdata_a : rf.rdata_b;
      arch_valid_q   <= rf.wen && rf.waddr != '0;
      arch_addr_q    <= rf.waddr;
      arch_data_q    <= rf.wdata;
      arch_valid_qq  <= arch_valid_q;
      arch_addr_qq   <= arch_addr_q;
      arch_data_qq   <= arch_data_q;
      restore_hit_q  <= rf.restore_en && rf.restore_addr == arch_addr_q;
    end
  end

  // WORD DECODERS
  localparam int unsigned WATCHED = 6;
  localparam int unsigned WATCH_RESTORE = 0;
  localparam int unsigned WATCH_PENDING = 1;
  localparam int unsigned WATCH_FIX = 2;
  localparam int unsigned WATCH_ARCH = 3;
  localparam int unsigned WATCH_READ_A = 4;
  localparam int unsigned WATCH_READ_B = 5;

  code_t watched_code  [WATCHED];
  word_t watched_data  [WATCHED];
  logic  watched_single[WATCHED];
  logic  watched_double[WATCHED];
  code_t stored_a;
  code_t stored_b;
  logic  all_zero;

  assign stored_a                    = (rf.raddr_a == '0) ? ZERO_CODEWORD : word_q[rf.raddr_a];
  assign stored_b                    = (rf.raddr_b == '0) ? ZERO_CODEWORD : word_q[rf.raddr_b];

  assign watched_code[WATCH_RESTORE] = word_q[restore_addr_q];
  assign watched_code[WATCH_PENDING] = word_q[pending_addr_q];
  assign watched_code[WATCH_FIX]     = word_q[fix_addr_q];
  assign watched_code[WATCH_ARCH]    = word_q[arch_addr_qq];
  assign watched_code[WATCH_READ_A]  = stored_a;
  assign watched_code[WATCH_READ_B]  = stored_b;

  for (genvar word = 0; word < WATCHED; word++) begin : g_watched
    /* verilator lint_off UNUSEDSIGNAL */
    code_t fixed_code;  // only the decoded data is compared
    /* verilator lint_on UNUSEDSIGNAL */

    gs_secded_dec #(
        .DATA_W(XLEN)
    ) u_dec (
        .code_i  (watched_code[word]),
        .data_o  (watched_data[word]),
        .code_o  (fixed_code),
        .single_o(watched_single[word]),
        .double_o(watched_double[word])
    );
  end

  // A word within one bit of the zero codeword still decodes to zero
  always_comb begin
    all_zero = 1'b1;
    for (int unsigned index = 0; index < NUM_REGS; index++) begin
      if ($countones(word_q[index]) > 1) all_zero = 1'b0;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // RESET
  reset_zero :
  assert property ($rose(rst_ni) |-> all_zero)
  else $error("register file not all zero codewords after reset");
  reset_clears_pending :
  assert property ($rose(rst_ni) |-> !pending_write);

  // READ PORTS
  x0_read_a :
  assert property (rf.raddr_a == '0 |-> rf.rdata_a == '0 && !rf.corr_a && !rf.uncorr_a);
  x0_read_b :
  assert property (rf.raddr_b == '0 |-> rf.rdata_b == '0 && !rf.corr_b && !rf.uncorr_b);
  flags_exclusive_a :
  assert property (!(rf.corr_a && rf.uncorr_a));
  flags_exclusive_b :
  assert property (!(rf.corr_b && rf.uncorr_b));
  flags_known :
  assert property (!$isunknown({rf.corr_a, rf.corr_b, rf.uncorr_a, rf.uncorr_b}));
  pending_read_a :
  assert property (arch_valid_q && rf.raddr_a == arch_addr_q
                   |-> rf.rdata_a == arch_data_q && !rf.corr_a && !rf.uncorr_a)
  else $error("port A read of pending x%0d is not its write data", arch_addr_q);
  pending_read_b :
  assert property (arch_valid_q && rf.raddr_b == arch_addr_q
                   |-> rf.rdata_b == arch_data_q && !rf.corr_b && !rf.uncorr_b)
  else $error("port B read of pending x%0d is not its write data", arch_addr_q);
  array_read_a :
  assert property (!(arch_valid_q && rf.raddr_a == arch_addr_q) && !rf.uncorr_a
                   |-> rf.rdata_a == watched_data[WATCH_READ_A]);
  array_read_b :
  assert property (!(arch_valid_q && rf.raddr_b == arch_addr_q) && !rf.uncorr_b
                   |-> rf.rdata_b == watched_data[WATCH_READ_B]);

  // WRITE PORTS
  restore_lands :
  assert property (restore_done && !watched_double[WATCH_RESTORE]
                   |-> watched_data[WATCH_RESTORE] == restore_data_q)
  else $error("x%0d does not hold its restored value", restore_addr_q);
  pending_lands :
  assert property (pending_done && !watched_double[WATCH_PENDING]
                   |-> watched_data[WATCH_PENDING] == pending_data_q)
  else $error("x%0d does not hold its pending write", pending_addr_q);
  fix_lands :
  assert property (fix_done && !watched_double[WATCH_FIX] |-> watched_data[WATCH_FIX] == fix_data_q)
  else $error("x%0d does not hold its corrected value", fix_addr_q);
  arch_lands :
  assert property (arch_valid_qq && !restore_hit_q && !watched_double[WATCH_ARCH]
                   |-> watched_data[WATCH_ARCH] == arch_data_qq)
  else $error("x%0d does not hold the value written two edges ago", arch_addr_qq);
  pending_follows_write :
  assert property (pending_write == arch_valid_q
                   && (!pending_write
                       || {pending_addr, pending_data} == {arch_addr_q, arch_data_q}));
  no_fix_on_pending :
  assert property (pending_write |-> !fix_select[pending_addr])
  else $error("write-back aimed at pending x%0d", pending_addr);
  uncorrectable_kept_a :
  assert property (!fix_port_b && rf.uncorr_a |-> fix_code == stored_a);
  uncorrectable_kept_b :
  assert property (fix_port_b && rf.uncorr_b |-> fix_code == stored_b);

  cover_restore_over_pending :
  cover property (pending_write && rf.restore_en && rf.restore_addr == pending_addr);
  cover_restore_after_pending :
  cover property (arch_valid_q && rf.restore_en && rf.restore_addr == arch_addr_q);
  cover_pending_read_over_upset :
  cover property (pending_write && rf.raddr_a == pending_addr && ^stored_a);
  cover_upset_after_write :
  cover property (arch_valid_qq && !restore_hit_q && watched_single[WATCH_ARCH]);

  // ERROR REPORT
  // The first four are checked through reset, because a correction read in
  // the last cycle before a reset is reported in the first reset cycle.
  logic      report_due_a;
  logic      report_due_b;
  reg_addr_t read_addr_a_q;
  reg_addr_t read_addr_b_q;

  always_ff @(posedge clk_i) begin
    read_addr_a_q <= rf.raddr_a;
    read_addr_b_q <= rf.raddr_b;
  end

  assign report_due_a = rst_ni && rf.corr_a && !reported_q[rf.raddr_a];
  assign report_due_b = rst_ni && rf.corr_b && rf.raddr_b != rf.raddr_a && !reported_q[rf.raddr_b];

  report_port_a :
  assert property (disable iff (1'b0) report_due_a
                   |=> event_o[0].valid && event_o[0].addr == word_t'(read_addr_a_q));
  report_port_b :
  assert property (disable iff (1'b0) report_due_b
                   |=> event_o[1].valid && event_o[1].addr == word_t'(read_addr_b_q));
  report_only_correction_a :
  assert property (disable iff (1'b0) !report_due_a |=> !event_o[0].valid);
  report_only_correction_b :
  assert property (disable iff (1'b0) !report_due_b |=> !event_o[1].valid);
  report_class_a :
  assert property (event_o[0].valid
                   |-> event_o[0].err_class == ERR_CORRECTED && event_o[0].unit == UNIT_DECODE);
  report_class_b :
  assert property (event_o[1].valid
                   |-> event_o[1].err_class == ERR_CORRECTED && event_o[1].unit == UNIT_DECODE);
  third_slot_unused :
  assert property (!event_o[2].valid);
  reported_only_without_write_back :
  assert property (fix_valid |=> !reported_q[$past(fix_addr)] || !$past(rst_ni));
  mark_cleared_by_pending :
  assert property (pending_write |=> !reported_q[$past(pending_addr)]);
  mark_cleared_by_restore :
  assert property (rf.restore_en |=> !reported_q[$past(rf.restore_addr)]);

  cover_write_back_cancelled :
  cover property (fix_valid && fix_cancel);
  cover_both_ports_correct :
  cover property (rf.corr_a && rf.corr_b && rf.raddr_a != rf.raddr_b);

endmodule

bind gs_regfile gs_regfile_checker u_regfile_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rf           (rf),
    .word_q       (word_q),
    .fix_valid    (fix_valid),
    .fix_port_b   (fix_port_b),
    .fix_addr     (fix_addr),
    .fix_code     (fix_code),
    .pending_write(pending_write),
    .pending_addr (pending_q.addr),
    .pending_data (pending_q.data),
    .fix_select   (fix_select),
    .reported_q   (reported_q),
    .event_o      (event_o)
);
`endif
