// SEC-DED register file with in-line correction, write-back and a write-behind register.
module gs_regfile (
    input  logic                 clk_i,
    input  logic                 rst_ni,
           gs_rf_if.regfile      rf,
    output gs_pkg::unit_events_t event_o,
    output logic                 tmr_err_o
);
  import gs_pkg::*;

  // Flipped by the fault-injection harness through public access
  code_t word_q[NUM_REGS];

  // ---------------------------------------------------------------------------
  // WRITE-BEHIND REGISTER
  // ---------------------------------------------------------------------------
  // The architectural write is captured here and reaches the array one edge
  // later, because rf.wdata settles too late for the encode and array write.
  typedef struct packed {
    logic      valid;
    reg_addr_t addr;
    word_t     data;
  } pending_t;

  pending_t pending_d;
  pending_t pending_q;
  logic     pending_err;
  logic     pending_write;

  // The x0 check sits behind the register, so the port drives D pins only
  assign pending_d.valid = rf.wen;
  assign pending_d.addr  = rf.waddr;
  assign pending_d.data  = rf.wdata;

  gs_tmr_reg #(
      .WIDTH($bits(pending_t))
  ) u_pending_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (pending_d),
      .q_o   (pending_q),
      .err_o (pending_err)
  );

  assign pending_write = pending_q.valid && (pending_q.addr != '0);

  // ---------------------------------------------------------------------------
  // READ PORTS
  // ---------------------------------------------------------------------------
  code_t read_code_a;
  code_t read_code_b;
  code_t fixed_code_a;
  code_t fixed_code_b;
  word_t data_a;
  word_t data_b;
  logic  single_a;
  logic  single_b;
  logic  double_a;
  logic  double_b;
  logic  zero_a;
  logic  zero_b;
  logic  bypass_a;
  logic  bypass_b;

  // Both compares use addresses only, so they settle long before the decoder
  assign bypass_a    = pending_write && (pending_q.addr == rf.raddr_a);
  assign bypass_b    = pending_write && (pending_q.addr == rf.raddr_b);

  assign zero_a      = (rf.raddr_a == '0);
  assign zero_b      = (rf.raddr_b == '0);
  assign read_code_a = zero_a ? ZERO_CODEWORD : word_q[rf.raddr_a];
  assign read_code_b = zero_b ? ZERO_CODEWORD : word_q[rf.raddr_b];

  gs_secded_dec #(
      .DATA_W(XLEN)
  ) u_dec_a (
      .code_i  (read_code_a),
      .data_o  (data_a),
      .code_o  (fixed_code_a),
      .single_o(single_a),
      .double_o(double_a)
  );

  gs_secded_dec #(
      .DATA_W(XLEN)
  ) u_dec_b (
      .code_i  (read_code_b),
      .data_o  (data_b),
      .code_o  (fixed_code_b),
      .single_o(single_b),
      .double_o(double_b)
  );

  // BYPASS
  logic corr_a;
  logic corr_b;

  assign corr_a      = single_a && !bypass_a;
  assign corr_b      = single_b && !bypass_b;

  assign rf.rdata_a  = bypass_a ? pending_q.data : data_a;
  assign rf.rdata_b  = bypass_b ? pending_q.data : data_b;
  assign rf.corr_a   = corr_a;
  assign rf.corr_b   = corr_b;
  assign rf.uncorr_a = double_a && !bypass_a;
  assign rf.uncorr_b = double_b && !bypass_b;

  // ---------------------------------------------------------------------------
  // WRITE PORTS
  // ---------------------------------------------------------------------------
  code_t     pending_code;
  code_t     restore_code;
  logic      fix_valid;
  reg_addr_t fix_addr;
  code_t     fix_code;

  gs_secded_enc #(
      .DATA_W(XLEN)
  ) u_enc_pending (
      .data_i(pending_q.data),
      .code_o(pending_code)
  );

  gs_secded_enc #(
      .DATA_W(XLEN)
  ) u_enc_restore (
      .data_i(rf.restore_data),
      .code_o(restore_code)
  );

  // Every Hsiao column has odd weight, so the parity of a stored word equals
  // the parity of its syndrome. An odd word has one bit in error or at least
  // three, and the write-back is keyed on that parity, which settles well
  // before the decoder's single-error flag. A word with three or more errors
  // is not changed by the decoder, so writing it back is harmless. A bypassed
  // port counts as even, so no write-back ever lands on the pending register.
  logic odd_a;
  logic odd_b;
  logic fix_port_b;

  assign odd_a = ^read_code_a && !bypass_a;
  assign odd_b = ^read_code_b && !bypass_b;

  // Port A takes the write-back slot when both ports are odd. A word that
  // loses the slot stays correctable and is fixed on a later read.
  assign fix_port_b = !odd_a;
  assign fix_valid = corr_a || (fix_port_b && corr_b);
  assign fix_addr = fix_port_b ? rf.raddr_b : rf.raddr_a;
  assign fix_code = fix_port_b ? fixed_code_b : fixed_code_a;

  // Word selects are decoded from the read addresses, in parallel with the
  // array read, so only the parity remains on the late write-back path.
  logic [NUM_REGS-1:0] select_a;
  logic [NUM_REGS-1:0] select_b;
  logic [NUM_REGS-1:0] fix_select;

  always_comb begin
    for (int unsigned index = 0; index < NUM_REGS; index++) begin
      select_a[index] = (rf.raddr_a == reg_addr_t'(index));
      select_b[index] = (rf.raddr_b == reg_addr_t'(index));
    end
  end

  assign fix_select = odd_a ? select_a : (odd_b ? select_b : '0);

  // ARRAY
  // The restore port wins over the write-behind register, because the pending
  // write was driven a cycle before any restore of the same register.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < NUM_REGS; index++) begin
        word_q[index] <= ZERO_CODEWORD;
      end
    end else begin
      for (int unsigned index = 1; index < NUM_REGS; index++) begin
        if (rf.restore_en && (rf.restore_addr == reg_addr_t'(index))) begin
          word_q[index] <= restore_code;
        end else if (pending_write && (pending_q.addr == reg_addr_t'(index))) begin
          word_q[index] <= pending_code;
        end else if (fix_select[index]) begin
          word_q[index] <= fix_code;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ERROR REPORT
  // ---------------------------------------------------------------------------
  // Each port reports its own correction, and both ports reading one word
  // give one report. A word that lost the write-back slot is marked as
  // reported until it is written, so its next read does not report it again.
  logic [NUM_REGS-1:0] reported_q;
  logic [NUM_REGS-1:0] reported_d;
  logic [NUM_REGS-1:0] written;
  logic                report_a;
  logic                report_b;
  logic                reported_err;

  assign report_a = corr_a && !reported_q[rf.raddr_a];
  assign report_b = corr_b && (rf.raddr_b != rf.raddr_a) && !reported_q[rf.raddr_b];

  always_comb begin
    for (int unsigned index = 0; index < NUM_REGS; index++) begin
      written[index] = (pending_write && (pending_q.addr == reg_addr_t'(index)))
          || (rf.restore_en && (rf.restore_addr == reg_addr_t'(index))) || fix_select[index];
    end
  end

  assign reported_d = (reported_q | ((report_b && odd_a) ? select_b : '0)) & ~written;

  gs_tmr_reg #(
      .WIDTH(NUM_REGS)
  ) u_reported_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (reported_d),
      .q_o   (reported_q),
      .err_o (reported_err)
  );

  // REPORT REGISTER
  // The report is registered, because the read path leaves no time for the
  // safety manager's intake. Its output is not masked with rst_ni, so a
  // correction found in the last cycle before a reset still leaves in the
  // first reset cycle.
  localparam int unsigned REPORT_PORTS = 2;

  typedef struct packed {
    logic      valid;
    reg_addr_t addr;
  } report_t;

  report_t [REPORT_PORTS-1:0] report_d;
  report_t [REPORT_PORTS-1:0] report_q;
  logic                       report_err;

  assign report_d[0].valid = report_a;
  assign report_d[0].addr  = rf.raddr_a;
  assign report_d[1].valid = report_b;
  assign report_d[1].addr  = rf.raddr_b;

  gs_tmr_reg #(
      .WIDTH($bits(report_d))
  ) u_report_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (report_d),
      .q_o   (report_q),
      .err_o (report_err)
  );

  always_comb begin
    event_o = '0;
    for (int unsigned port = 0; port < REPORT_PORTS; port++) begin
      if (report_q[port].valid) begin
        event_o[port].valid     = 1'b1;
        event_o[port].err_class = ERR_CORRECTED;
        event_o[port].unit      = UNIT_DECODE;
        event_o[port].addr      = word_t'(report_q[port].addr);
      end
    end
  end

  assign tmr_err_o = pending_err || reported_err || report_err;

endmodule
