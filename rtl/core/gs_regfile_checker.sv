// Assertions on the register file, bound into every gs_regfile.
`ifndef SYNTHESIS
module gs_regfile_checker (
    input logic                                        clk_i,
    input logic                                        rst_ni,
          gs_rf_if.regfile                             rf,
    input gs_pkg::code_t                               word_q    [gs_pkg::NUM_REGS],
    input logic                                        fix_valid,
    input logic                                        fix_port_b,
    input gs_pkg::reg_addr_t                           fix_addr,
    input gs_pkg::code_t                               fix_code,
    input logic                 [gs_pkg::NUM_REGS-1:0] reported_q,
    input gs_pkg::unit_events_t                        event_o
);
  import gs_pkg::*;

  // Array words are compared after decoding, and a word that decodes as a
  // double error is skipped, because the fault-injection harness may flip
  // stored bits in any cycle while these checks run.

  // ---------------------------------------------------------------------------
  // LAST WRITE
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    WROTE_NONE,
    WROTE_ARCH,
    WROTE_RESTORE,
    WROTE_FIX
  } write_kind_e;

  write_kind_e last_kind;
  reg_addr_t   last_addr;
  word_t       last_data;
  word_t       landed_data;
  /* verilator lint_off UNUSEDSIGNAL */
  code_t       landed_code;  // only the decoded data is compared
  /* verilator lint_on UNUSEDSIGNAL */
  logic        landed_single;
  logic        landed_double;
  code_t       stored_a;
  code_t       stored_b;
  logic        fix_cancel;
  logic        all_zero;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_kind <= WROTE_NONE;
    end else if (rf.wen && rf.waddr != '0) begin
      last_kind <= WROTE_ARCH;
      last_addr <= rf.waddr;
      last_data <= rf.wdata;
    end else if (rf.restore_en && rf.restore_addr != '0) begin
      last_kind <= WROTE_RESTORE;
      last_addr <= rf.restore_addr;
      last_data <= rf.restore_data;
    end else if (fix_valid && !fix_cancel) begin
      last_kind <= WROTE_FIX;
      last_addr <= fix_addr;
      last_data <= rf.corr_a ? rf.rdata_a : rf.rdata_b;
    end else begin
      last_kind <= WROTE_NONE;
    end
  end

  gs_secded_dec #(
      .DATA_W(XLEN)
  ) u_dec_landed (
      .code_i  (word_q[last_addr]),
      .data_o  (landed_data),
      .code_o  (landed_code),
      .single_o(landed_single),
      .double_o(landed_double)
  );

  assign stored_a = (rf.raddr_a == '0) ? ZERO_CODEWORD : word_q[rf.raddr_a];
  assign stored_b = (rf.raddr_b == '0) ? ZERO_CODEWORD : word_q[rf.raddr_b];
  assign fix_cancel = (rf.wen && rf.waddr == fix_addr) || (rf.restore_en && rf.restore_addr == fix_addr);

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

  // WRITE PORTS
  write_lands :
  assert property (last_kind != WROTE_NONE && !landed_double |-> landed_data == last_data)
  else $error("x%0d does not hold the value last written", last_addr);
  write_wins_over_restore :
  assert property (rf.wen && rf.restore_en && rf.waddr == rf.restore_addr && rf.waddr != '0
                   |=> last_kind == WROTE_ARCH);
  uncorrectable_kept_a :
  assert property (!fix_port_b && rf.uncorr_a |-> fix_code == stored_a);
  uncorrectable_kept_b :
  assert property (fix_port_b && rf.uncorr_b |-> fix_code == stored_b);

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

  cover_write_back_cancelled :
  cover property (fix_valid && fix_cancel);
  cover_upset_after_write :
  cover property (last_kind != WROTE_NONE && landed_single);
  cover_both_ports_correct :
  cover property (rf.corr_a && rf.corr_b && rf.raddr_a != rf.raddr_b);

endmodule

bind gs_regfile gs_regfile_checker u_regfile_checker (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rf        (rf),
    .word_q    (word_q),
    .fix_valid (fix_valid),
    .fix_port_b(fix_port_b),
    .fix_addr  (fix_addr),
    .fix_code  (fix_code),
    .reported_q(reported_q),
    .event_o   (event_o)
);
`endif
