// Unit testbench of the timebase against a cycle model of its register and time-tag rules.
module tb_timebase;
  import gs_pkg::*;

  // The model updates its own state with blocking assignments at the clock
  // edge; the DUT sees only inputs driven at the falling edge.
  /* verilator lint_off BLKSEQ */

  // ---------------------------------------------------------------------------
  // CONSTANTS AND TYPES
  // ---------------------------------------------------------------------------
  localparam int unsigned HALF_PERIOD_PS = 5000;
  localparam int unsigned MAX_TRACE = 1024;  // golden is indexed with ten cycle bits
  localparam int unsigned TIMEOUT_CYCLES = 100000;
  localparam int unsigned NUM_UPSET_TARGETS = 18;
  localparam int UPSET_WINDOW = 3;  // cycles either side of the focus cycle

  typedef enum int {
    KIND_NONE,
    KIND_RO,
    KIND_RW,
    KIND_WO
  } reg_kind_e;

  typedef struct {
    logic [63:0] fire_time;
    bit          level;
    longint      push_cycle;
  } entry_t;

  typedef struct packed {
    logic [63:0]       tb;
    logic [63:0]       mtime;
    logic              irq;
    logic [NUM_TT-1:0] tt;
    logic              rsp_valid;
    logic              rsp_err;
    word_t             rsp_rdata;
  } trace_t;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET, DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_ni;
  logic pps_i;

  initial begin
    clk = 1'b0;
    forever #5ns clk = !clk;
  end

  gs_dev_if dev ();
  gs_timer_if timer ();
  logic [63:0] time_o;
  logic [NUM_TT-1:0] tt_o;
  logic tmr_err_o;

  gs_timebase dut (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .pps_i    (pps_i),
      .dev      (dev),
      .timer    (timer),
      .time_o   (time_o),
      .tt_o     (tt_o),
      .tmr_err_o(tmr_err_o)
  );

  // ---------------------------------------------------------------------------
  // SETTINGS AND BOOKKEEPING
  // ---------------------------------------------------------------------------
  string  test_name;
  int     seed;
  int     errors;
  longint cycle;  // model cycle, 0 is the first cycle out of reset
  bit     model_live;

  int     count_checks;
  int     count_fires;
  int     count_late;
  int     count_overflow;
  int     count_steps;
  int     count_edges;
  int     count_irq_rises;
  int     count_reads;
  int     count_err_rsp;
  int     count_err_cycles;  // cycles with tmr_err_o high before the next edge
  longint err_allowed_cycle;  // cycle whose tmr_err_o follows a first-stage flip

  task automatic fail(input string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  logic [63:0] m_tb;
  logic [63:0] m_mtime;
  logic [63:0] m_mtimecmp;
  logic m_irq;
  logic [63:0] m_step;
  logic m_armed;
  logic [31:0] m_pps_count;
  logic [63:0] m_pps_capture;
  logic [63:0] m_tt_time;
  logic [NUM_TT-1:0] m_late;
  logic [NUM_TT-1:0] m_overflow;
  logic [NUM_TT-1:0] m_level;
  entry_t m_queue[NUM_TT][$];
  longint m_last_fire[NUM_TT];
  bit m_edge;  // the current cycle is a synchronized PPS edge cycle
  bit m_sample_1;  // pps_i at the edge that started this cycle
  bit m_sample_2;  // pps_i one edge earlier
  logic m_rsp_valid;
  logic m_rsp_err;
  word_t m_rsp_rdata;
  longint m_fire_cycle[NUM_TT];  // last fire, for directed checks
  bit m_fire_late[NUM_TT];

  function automatic reg_kind_e reg_kind(input logic [15:0] offset);
    if (offset >= 16'h0060 && offset <= 16'h007C && offset[1:0] == 2'b00) return KIND_WO;
    case (offset)
      16'h0000, 16'h0004, 16'h0014, 16'h0018, 16'h001C, 16'h0020, 16'h0024, 16'h0030, 16'h0034:
      return KIND_RO;
      16'h0008, 16'h000C, 16'h0010, 16'h0028, 16'h002C, 16'h0038, 16'h0040, 16'h0044:
      return KIND_RW;
      default: return KIND_NONE;
    endcase
  endfunction

  function automatic word_t model_read(input logic [15:0] offset);
    word_t fill;
    fill = '0;
    for (int c = 0; c < NUM_TT; c++) fill[4*c+:4] = 4'(m_queue[c].size());
    case (offset)
      16'h0000: return m_tb[31:0];
      16'h0004: return m_tb[63:32];
      16'h0008: return m_step[31:0];
      16'h000C: return m_step[63:32];
      16'h0010: return {31'd0, m_armed};
      16'h0014: return m_pps_count;
      16'h0018: return m_pps_capture[31:0];
      16'h001C: return m_pps_capture[63:32];
      16'h0020: return m_mtime[31:0];
      16'h0024: return m_mtime[63:32];
      16'h0028: return m_mtimecmp[31:0];
      16'h002C: return m_mtimecmp[63:32];
      16'h0030: return {24'd0, m_level};
      16'h0034: return fill;
      16'h0038: return {16'd0, m_overflow, m_late};
      16'h0040: return m_tt_time[31:0];
      16'h0044: return m_tt_time[63:32];
      default:  return '0;
    endcase
  endfunction

  task automatic model_reset();
    m_tb          = '0;
    m_mtime       = '0;
    m_mtimecmp    = '1;
    m_irq         = 1'b0;
    m_step        = '0;
    m_armed       = 1'b0;
    m_pps_count   = '0;
    m_pps_capture = '0;
    m_tt_time     = '0;
    m_late        = '0;
    m_overflow    = '0;
    m_level       = '0;
    m_edge        = 0;
    m_sample_1    = 1;  // a reset is no low sample
    m_sample_2    = 1;
    m_rsp_valid   = 1'b0;
    m_rsp_err     = 1'b0;
    m_rsp_rdata   = '0;
    for (int c = 0; c < NUM_TT; c++) begin
      m_queue[c].delete();
      m_last_fire[c]  = -100;
      m_fire_cycle[c] = -1;
      m_fire_late[c]  = 0;
    end
    cycle      = 0;
    model_live = 1;
  endtask

  // One clock edge: the request and PPS edge of the cycle that ends here act
  // on the state, then the queues fire against the new timebase.
  task automatic model_edge();
    logic                   req;
    logic                   write;
    logic      [      15:0] offset;
    word_t                  wdata;
    reg_kind_e              kind;
    bit                     bad;
    bit                     write_ok;
    bit                     stepped;
    logic      [      63:0] tb_next;
    logic      [NUM_TT-1:0] clear_late;
    logic      [NUM_TT-1:0] clear_overflow;
    logic      [NUM_TT-1:0] set_late;
    logic      [NUM_TT-1:0] set_overflow;

    req    = dev.req_valid;
    write  = dev.req_write;
    offset = dev.req_addr;
    wdata  = dev.req_wdata;
    kind   = reg_kind(offset);
    bad    = (dev.req_strb != 4'hF) || kind == KIND_NONE || (write && kind == KIND_RO);
    write_ok = req && write && !bad;

    // Response to the request of the ending cycle
    m_rsp_valid = req;
    m_rsp_err   = req && bad;
    m_rsp_rdata = (req && !write && !bad) ? model_read(offset) : '0;
    if (req && !write && !bad) count_reads++;
    if (req && bad) count_err_rsp++;

    // Timebase, PPS capture and count
    stepped = m_edge && m_armed;
    tb_next = stepped ? m_step : m_tb + 64'd1;
    if (m_edge) begin
      m_pps_capture = m_tb;
      m_pps_count++;
      count_edges++;
    end
    if (stepped) count_steps++;

    // Timer, compared before the write lands
    if (!m_irq && m_mtime >= m_mtimecmp) count_irq_rises++;
    m_irq          = (m_mtime >= m_mtimecmp);
    m_mtime        = m_mtime + 64'd1;

    // Flags cleared by a write and set by this edge
    clear_late     = '0;
    clear_overflow = '0;
    set_late       = '0;
    set_overflow   = '0;

    // Pushes check the fill of the ending cycle
    if (write_ok && kind == KIND_WO) begin
      logic [2:0] channel;
      channel = offset[4:2];
      if (m_queue[channel].size() >= TT_DEPTH) begin
        set_overflow[channel] = 1'b1;
        count_overflow++;
      end else begin
        m_queue[channel].push_back('{m_tt_time, wdata[0], cycle});
      end
    end

    // Register writes
    if (write_ok) begin
      case (offset)
        16'h0008: m_step[31:0] = wdata;
        16'h000C: m_step[63:32] = wdata;
        16'h0028: m_mtimecmp[31:0] = wdata;
        16'h002C: m_mtimecmp[63:32] = wdata;
        16'h0040: m_tt_time[31:0] = wdata;
        16'h0044: m_tt_time[63:32] = wdata;
        16'h0038: begin
          clear_late     = wdata[7:0];
          clear_overflow = wdata[15:8];
        end
        default:  ;
      endcase
    end
    if (write_ok && offset == 16'h0010) m_armed = wdata[0];
    else if (stepped) m_armed = 1'b0;

    m_tb = tb_next;
    cycle++;

    // Heads fire against the new timebase
    for (int c = 0; c < NUM_TT; c++) begin
      if (m_queue[c].size() != 0) begin
        entry_t head;
        longint eligible;
        head     = m_queue[c][0];
        eligible = head.push_cycle + 2;
        if (m_last_fire[c] + 1 > eligible) eligible = m_last_fire[c] + 1;
        if (cycle >= eligible && head.fire_time <= m_tb) begin
          void'(m_queue[c].pop_front());
          m_level[c]      = head.level;
          m_last_fire[c]  = cycle;
          m_fire_cycle[c] = cycle;
          m_fire_late[c]  = head.fire_time < m_tb;
          count_fires++;
          if (head.fire_time < m_tb) begin
            set_late[c] = 1'b1;
            count_late++;
          end
        end
      end
    end
    m_late     = (m_late & ~clear_late) | set_late;
    m_overflow = (m_overflow & ~clear_overflow) | set_overflow;

    // Synchronizer for the next cycle
    m_edge     = m_sample_1 && !m_sample_2;
    m_sample_2 = m_sample_1;
    m_sample_1 = pps_i;
  endtask

  always @(posedge clk) begin
    if (!rst_ni) model_reset();
    else if (model_live) model_edge();
  end

  // ---------------------------------------------------------------------------
  // OUTPUT CHECKS
  // ---------------------------------------------------------------------------
  trace_t              golden          [MAX_TRACE];
  bit                  recording;
  bit                  replaying;
  int                  golden_length;
  longint              dut_change_cycle[   NUM_TT];
  longint              dut_changes     [   NUM_TT] [$];
  logic   [NUM_TT-1:0] tt_seen;

  function automatic trace_t sample_dut();
    return
    '{
        tb: time_o,
        mtime: timer.mtime,
        irq: timer.timer_irq,
        tt: tt_o,
        rsp_valid: dev.rsp_valid,
        rsp_err: dev.rsp_err,
        rsp_rdata: dev.rsp_rdata
    }
    ;
  endfunction

  // Outputs are compared shortly after the rising edge, when the DUT and the
  // model have both settled and before the stimulus moves at the falling edge.
  // Reset cycles are compared too, against the model's reset state.
  always @(posedge clk) begin
    #2ns;
    if (model_live) begin
      trace_t seen;
      seen = sample_dut();
      count_checks++;
      if (seen.tb !== m_tb) fail($sformatf("time_o %h, expected %h", seen.tb, m_tb));
      if (seen.mtime !== m_mtime) fail($sformatf("mtime %h, expected %h", seen.mtime, m_mtime));
      if (seen.irq !== m_irq) fail($sformatf("timer_irq %b, expected %b", seen.irq, m_irq));
      if (seen.tt !== m_level) fail($sformatf("tt_o %b, expected %b", seen.tt, m_level));
      if (dev.req_ready !== 1'b1) fail("req_ready low");
      if (seen.rsp_valid !== m_rsp_valid) begin
        fail($sformatf("rsp_valid %b, expected %b", seen.rsp_valid, m_rsp_valid));
      end
      if (m_rsp_valid && seen.rsp_err !== m_rsp_err) begin
        fail($sformatf("rsp_err %b, expected %b", seen.rsp_err, m_rsp_err));
      end
      if (m_rsp_valid && !m_rsp_err && seen.rsp_rdata !== m_rsp_rdata) begin
        fail($sformatf("rsp_rdata %h, expected %h", seen.rsp_rdata, m_rsp_rdata));
      end
      if (tmr_err_o !== 1'b0 && cycle != err_allowed_cycle) fail("tmr_err_o without an upset");
      for (int c = 0; c < NUM_TT; c++) begin
        if (seen.tt[c] !== tt_seen[c]) begin
          dut_change_cycle[c] = cycle;
          if (rst_ni) dut_changes[c].push_back(cycle);
        end
      end
      tt_seen = seen.tt;
      if (recording && cycle < longint'(MAX_TRACE)) begin
        golden[10'(cycle)] = seen;
        golden_length = int'(cycle) + 1;
      end
      if (replaying && cycle < longint'(golden_length) && seen !== golden[10'(cycle)]) begin
        fail($sformatf(
             "trace differs from the fault-free run: %p, expected %p", seen, golden[10'(cycle)]));
      end
    end
  end

  // The safety manager takes tmr_err_o at the rising edge, so a flag is
  // counted late in the cycle, after any flip made at the falling edge.
  always @(negedge clk) begin
    #3ns;
    if (model_live && rst_ni && tmr_err_o === 1'b1) count_err_cycles++;
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // Every task starts and ends at a falling edge.
  task automatic idle(input int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic request(input bit write, input logic [15:0] offset, input word_t wdata = '0,
                         input logic [3:0] strb = 4'hF);
    dev.req_valid = 1'b1;
    dev.req_write = write;
    dev.req_addr  = offset;
    dev.req_wdata = wdata;
    dev.req_strb  = strb;
    @(negedge clk);
    dev.req_valid = 1'b0;
    dev.req_write = 1'b0;
    dev.req_addr  = '0;
    dev.req_wdata = '0;
    dev.req_strb  = '0;
  endtask

  task automatic write_reg(input logic [15:0] offset, input word_t wdata);
    request(1'b1, offset, wdata);
  endtask

  task automatic read_reg(input logic [15:0] offset);
    request(1'b0, offset);
  endtask

  task automatic write64(input logic [15:0] offset, input logic [63:0] value);
    write_reg(offset, value[31:0]);
    write_reg(offset + 16'd4, value[63:32]);
  endtask

  task automatic push(input int channel, input logic [63:0] fire_time, input bit level);
    write64(TB_TT_TIME_LO, fire_time);
    write_reg(TB_TT_PUSH + 16'(4 * channel), word_t'(level));
  endtask

  // PPS phases are drawn from 1 ps up, never zero
  /* verilator lint_off ZERODLY */
  // pps_i changes phase_ps after the falling edge, so a phase below half a
  // period is sampled by the next rising edge
  task automatic pps_change(input bit level, input int phase_ps);
    fork
      begin
        #(phase_ps * 1ps);
        pps_i = level;
      end
    join_none
  endtask

  function automatic int random_phase();
    int phase;
    phase = $urandom_range(1, 2 * HALF_PERIOD_PS - 1);
    if (phase == HALF_PERIOD_PS) phase++;
    return phase;
  endfunction

  task automatic reset_dut();
    rst_ni = 1'b0;
    pps_i  = 1'b0;
    idle(4);
    rst_ni = 1'b1;
    idle(1);
  endtask

  task automatic expect_fire(input int channel, input longint fire_cycle, input bit late,
                             input string what);
    if (m_fire_cycle[channel] != fire_cycle || m_fire_late[channel] != late) begin
      fail($sformatf(
           "%s: model fired channel %0d in cycle %0d late %0d, rule says %0d late %0d",
           what,
           channel,
           m_fire_cycle[channel],
           m_fire_late[channel],
           fire_cycle,
           late
           ));
    end
    if (dut_change_cycle[channel] != fire_cycle) begin
      fail($sformatf(
           "%s: tt_o[%0d] moved in cycle %0d, expected %0d",
           what,
           channel,
           dut_change_cycle[channel],
           fire_cycle
           ));
    end
  endtask

  task automatic expect_min(input string what, input int seen, input int wanted);
    if (seen < wanted) fail($sformatf("%s: %0d seen, at least %0d wanted", what, seen, wanted));
  endtask

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  // Timebase value in k cycles, with no step on the way
  function automatic logic [63:0] tb_in(input int k);
    return m_tb + 64'(k);
  endfunction

  // Reads a register and checks the response against a value worked out by
  // the case itself, beside the model check.
  task automatic read_expect(input logic [15:0] offset, input word_t value, input string what);
    read_reg(offset);
    if (dev.rsp_valid !== 1'b1 || dev.rsp_err !== 1'b0 || dev.rsp_rdata !== value) begin
      fail($sformatf(
           "%s: read %h gave valid %b err %b data %h, expected %h",
           what,
           offset,
           dev.rsp_valid,
           dev.rsp_err,
           dev.rsp_rdata,
           value
           ));
    end
  endtask

  task automatic access_expect_err(input bit write, input logic [15:0] offset,
                                   input logic [3:0] strb, input string what);
    request(write, offset, 32'hDEAD_BEEF, strb);
    if (dev.rsp_valid !== 1'b1 || dev.rsp_err !== 1'b1) begin
      fail($sformatf(
           "%s: %s %h strobes %b gave valid %b err %b",
           what,
           write ? "write" : "read",
           offset,
           strb,
           dev.rsp_valid,
           dev.rsp_err
           ));
    end
  endtask

  // A PPS pulse whose rising change lands phase_ps after this falling edge
  task automatic pps_pulse(input int phase_ps, input int high_cycles);
    fork
      begin
        #(phase_ps * 1ps);
        pps_i = 1'b1;
        repeat (high_cycles) @(negedge clk);
        #(phase_ps * 1ps);
        pps_i = 1'b0;
      end
    join_none
  endtask

  task automatic wait_drained(input int limit = 400);
    int waited;
    waited = 0;
    while (waited < limit) begin
      bit empty;
      empty = 1;
      for (int c = 0; c < NUM_TT; c++) if (m_queue[c].size() != 0) empty = 0;
      if (empty) break;
      idle(1);
      waited++;
    end
  endtask

  function automatic bit same_cycles(input longint seen[$], input longint wanted[$]);
    if (seen.size() != wanted.size()) return 0;
    foreach (wanted[i]) if (seen[i] != wanted[i]) return 0;
    return 1;
  endfunction

  task automatic expect_changes(input int channel, input longint wanted[$], input string what);
    if (!same_cycles(dut_changes[channel], wanted)) begin
      fail($sformatf(
           "%s: tt_o[%0d] changed in cycles %p, expected %p",
           what,
           channel,
           dut_changes[channel],
           wanted
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  task automatic run_regs();
    logic  [15:0] listed   [$];
    logic  [15:0] read_only[$];
    logic  [15:0] unlisted [$];
    word_t        tb_now;

    listed = '{
        TB_TIME_LO,
        TB_TIME_HI,
        TB_STEP_LO,
        TB_STEP_HI,
        TB_STEP_CTRL,
        TB_PPS_COUNT,
        TB_PPS_CAPTURE_LO,
        TB_PPS_CAPTURE_HI,
        TB_MTIME_LO,
        TB_MTIME_HI,
        TB_MTIMECMP_LO,
        TB_MTIMECMP_HI,
        TB_TT_LEVEL,
        TB_TT_FILL,
        TB_TT_FLAGS,
        TB_TT_TIME_LO,
        TB_TT_TIME_HI
    };
    read_only = '{
        TB_TIME_LO,
        TB_TIME_HI,
        TB_PPS_COUNT,
        TB_PPS_CAPTURE_LO,
        TB_PPS_CAPTURE_HI,
        TB_MTIME_LO,
        TB_MTIME_HI,
        TB_TT_LEVEL,
        TB_TT_FILL
    };
    unlisted = '{
        16'h003C,
        16'h0048,
        16'h004C,
        16'h0058,
        16'h005C,
        16'h0080,
        16'h00FC,
        16'h0100,
        16'h1000,
        16'hFFFC,
        16'h0002,
        16'h0061,
        16'h0066
    };

    // Reset values
    read_expect(TB_MTIMECMP_LO, 32'hFFFF_FFFF, "mtimecmp reset");
    read_expect(TB_MTIMECMP_HI, 32'hFFFF_FFFF, "mtimecmp reset");
    read_expect(TB_STEP_CTRL, 32'd0, "step_ctrl reset");
    read_expect(TB_TT_FILL, 32'd0, "fill reset");
    read_expect(TB_TT_FLAGS, 32'd0, "flags reset");
    read_expect(TB_PPS_COUNT, 32'd0, "pps count reset");
    tb_now = m_tb[31:0];
    read_expect(TB_TIME_LO, tb_now, "time read returns the value of its cycle");
    read_expect(TB_MTIME_LO, tb_now + 32'd1, "mtime equals the timebase before any step");
    foreach (listed[i]) read_reg(listed[i]);

    // Write and read back, the read right after the write
    write_reg(TB_STEP_LO, 32'h1234_5678);
    read_expect(TB_STEP_LO, 32'h1234_5678, "step_lo");
    write_reg(TB_STEP_HI, 32'h9ABC_DEF0);
    read_expect(TB_STEP_HI, 32'h9ABC_DEF0, "step_hi");
    write_reg(TB_STEP_CTRL, 32'hFFFF_FFFF);
    read_expect(TB_STEP_CTRL, 32'd1, "step_ctrl arms on bit 0 only");
    write_reg(TB_STEP_CTRL, 32'hFFFF_FFFE);
    read_expect(TB_STEP_CTRL, 32'd0, "step_ctrl disarms");
    write_reg(TB_MTIMECMP_LO, 32'hCAFE_0001);
    write_reg(TB_MTIMECMP_HI, 32'h0000_7777);
    read_expect(TB_MTIMECMP_LO, 32'hCAFE_0001, "mtimecmp_lo");
    read_expect(TB_MTIMECMP_HI, 32'h0000_7777, "mtimecmp_hi");
    write_reg(TB_TT_TIME_LO, 32'h0BAD_F00D);
    write_reg(TB_TT_TIME_HI, 32'h0000_0042);
    read_expect(TB_TT_TIME_LO, 32'h0BAD_F00D, "tt_time_lo");
    read_expect(TB_TT_TIME_HI, 32'h0000_0042, "tt_time_hi");
    write_reg(TB_TT_FLAGS, 32'hFFFF_FFFF);
    read_expect(TB_TT_FLAGS, 32'd0, "clearing clear flags");

    // Write-only push reads zero and pushes nothing
    for (int c = 0; c < NUM_TT; c++) read_expect(TB_TT_PUSH + 16'(4 * c), 32'd0, "push read");
    read_expect(TB_TT_FILL, 32'd0, "push read leaves the queues");

    // Errors change nothing
    foreach (read_only[i]) access_expect_err(1'b1, read_only[i], 4'hF, "write to read-only");
    foreach (unlisted[i]) begin
      access_expect_err(1'b0, unlisted[i], 4'hF, "unlisted read");
      access_expect_err(1'b1, unlisted[i], 4'hF, "unlisted write");
    end
    foreach (listed[i]) begin
      access_expect_err(1'b0, listed[i], 4'h1, "byte read");
      access_expect_err(1'b1, listed[i], 4'h3, "halfword write");
      access_expect_err(1'b1, listed[i], 4'hE, "three-lane write");
    end
    for (int c = 0; c < NUM_TT; c++) begin
      access_expect_err(1'b1, TB_TT_PUSH + 16'(4 * c), 4'h1, "byte push");
    end
    read_expect(TB_TT_FILL, 32'd0, "refused pushes");
    read_expect(TB_STEP_CTRL, 32'd0, "refused step_ctrl write");
    read_expect(TB_MTIMECMP_HI, 32'h0000_7777, "refused mtimecmp write");
    read_expect(TB_TT_TIME_LO, 32'h0BAD_F00D, "refused tt_time write");

    // Back-to-back requests of every kind
    foreach (listed[i]) begin
      write_reg(listed[i], 32'h5555_AAAA ^ word_t'(i));
      read_reg(listed[i]);
    end
    expect_min("error responses", count_err_rsp, 90);
  endtask

  // ---------------------------------------------------------------------------
  // QUEUE FULL AND EMPTY
  // ---------------------------------------------------------------------------
  task automatic run_queue_full_empty();
    logic   [63:0] base;
    longint        wanted     [$];
    longint        push_cycle;

    // Four entries fill the queue, the fifth is dropped
    base = tb_in(60);
    for (int i = 0; i < TT_DEPTH; i++) push(1, base + 64'(10 * i), i[0] ? 1'b0 : 1'b1);
    read_expect(TB_TT_FILL, 32'h0000_0040, "four entries");
    write_reg(TB_TT_TIME_LO, base[31:0] + 32'd5);
    write_reg(TB_TT_PUSH + 16'd4, 32'd0);
    read_expect(TB_TT_FILL, 32'h0000_0040, "push to a full queue dropped");
    read_expect(TB_TT_FLAGS, 32'h0000_0200, "overflow of channel 1");
    write_reg(TB_TT_FLAGS, 32'h0000_0200);

    // A push in the cycle before the head fires still finds the queue full
    write64(TB_TT_TIME_LO, base + 64'd50);
    while (m_tb != base - 64'd1) idle(1);
    push_cycle = cycle;
    write_reg(TB_TT_PUSH + 16'd4, 32'd1);
    read_expect(TB_TT_FLAGS, 32'h0000_0200, "pop at the next edge does not make room");
    if (m_fire_cycle[1] != push_cycle + 1) fail("head did not fire in the cycle after the push");
    read_expect(TB_TT_FILL, 32'h0000_0030, "three left after the pop");

    // Drain to empty
    wait_drained();
    read_expect(TB_TT_FILL, 32'h0000_0000, "queue empty");
    wanted = '{base, base + 10, base + 20, base + 30};
    foreach (wanted[i]) wanted[i] = wanted[i] - longint'(base) + push_cycle + 1;
    expect_changes(1, wanted, "four entries on time");

    // A push to an empty queue is eligible two cycles later
    write64(TB_TT_TIME_LO, tb_in(4));
    push_cycle = cycle;
    write_reg(TB_TT_PUSH + 16'd4, 32'd1);
    idle(3);
    expect_fire(1, push_cycle + 2, 1'b0, "push to empty, time reached at eligibility");
    write64(TB_TT_TIME_LO, tb_in(3));
    push_cycle = cycle;
    write_reg(TB_TT_PUSH + 16'd4, 32'd0);
    idle(3);
    expect_fire(1, push_cycle + 2, 1'b1, "push to empty, time one cycle early");

    // Fill every channel and drain them together
    for (int c = 0; c < NUM_TT; c++) begin
      for (int i = 0; i < TT_DEPTH; i++) push(c, tb_in(200 + 4 * c + i), i[0]);
    end
    for (int c = 0; c < NUM_TT; c++) write_reg(TB_TT_PUSH + 16'(4 * c), 32'd1);
    read_expect(TB_TT_FLAGS, 32'h0000_FF02, "every channel overflowed, late 1 kept");
    wait_drained();
    read_expect(TB_TT_FILL, 32'h0000_0000, "all empty");
    expect_min("fires", count_fires, 38);
    expect_min("overflows", count_overflow, 9);
  endtask

  // ---------------------------------------------------------------------------
  // FLAGS
  // ---------------------------------------------------------------------------
  task automatic run_flags();
    longint push_cycle;

    // Late entry and its clear
    push(2, tb_in(1), 1'b1);
    idle(3);
    read_expect(TB_TT_FLAGS, 32'h0000_0004, "late flag of channel 2");
    write_reg(TB_TT_FLAGS, 32'h0000_0004);
    read_expect(TB_TT_FLAGS, 32'h0000_0000, "late flag cleared");

    // Overflow and its clear, other flags kept
    for (int i = 0; i < TT_DEPTH + 1; i++) push(3, tb_in(200), 1'b1);
    push(4, 64'd0, 1'b1);
    idle(3);
    read_expect(TB_TT_FLAGS, 32'h0000_0810, "overflow 3 and late 4");
    write_reg(TB_TT_FLAGS, 32'h0000_0800);
    read_expect(TB_TT_FLAGS, 32'h0000_0010, "overflow cleared, late kept");
    write_reg(TB_TT_FLAGS, 32'h0000_0000);
    read_expect(TB_TT_FLAGS, 32'h0000_0010, "writing zero clears nothing");

    // Clear written in the cycle before a late fire sets the same flag
    write64(TB_TT_TIME_LO, 64'd5);
    push_cycle = cycle;
    write_reg(TB_TT_PUSH + 16'd16, 32'd0);
    write_reg(TB_TT_FLAGS, 32'h0000_0010);
    if (m_fire_cycle[4] != push_cycle + 2) fail("late entry did not fire with the clear");
    read_expect(TB_TT_FLAGS, 32'h0000_0010, "set and clear in one cycle leave the flag set");
    write_reg(TB_TT_FLAGS, 32'h0000_0010);
    read_expect(TB_TT_FLAGS, 32'h0000_0000, "late 4 cleared");

    // Clear written in the cycle of the late fire itself
    write64(TB_TT_TIME_LO, 64'd6);
    push_cycle = cycle;
    write_reg(TB_TT_PUSH + 16'd16, 32'd1);
    idle(1);
    write_reg(TB_TT_FLAGS, 32'h0000_0010);
    read_expect(TB_TT_FLAGS, 32'h0000_0000, "clear after the set");

    // An on-time entry sets no flag
    push(5, tb_in(8), 1'b1);
    idle(8);
    read_expect(TB_TT_FLAGS, 32'h0000_0000, "on time, no flag");
    wait_drained(300);
    expect_min("late fires", count_late, 4);
    expect_min("overflows", count_overflow, 1);
  endtask

  // ---------------------------------------------------------------------------
  // STEPS
  // ---------------------------------------------------------------------------
  // A change 2.5 ns after the falling edge of cycle n is sampled at edge n+1,
  // so the edge cycle is n+2 and the stepped value is held from n+3.
  localparam int PPS_PHASE_EARLY = 2500;

  task automatic run_step_skip();
    longint        start;
    longint        step_cycle;
    logic   [63:0] start_tb;
    logic   [63:0] step_value;
    word_t         tb_edge;

    // Three entries on one channel all skipped, one behind the step value,
    // one matched before the step and one landed on
    start      = cycle;
    start_tb   = m_tb;
    step_value = start_tb + 64'd1000;
    push(3, start_tb + 64'd15, 1'b1);
    for (int i = 0; i < 3; i++) push(0, start_tb + 64'(40 + i), !i[0]);
    push(0, step_value + 64'd5, 1'b0);
    push(1, start_tb + 64'd45, 1'b1);
    push(2, step_value, 1'b1);
    write64(TB_STEP_LO, step_value);
    write_reg(TB_STEP_CTRL, 32'd1);
    step_cycle = cycle + 3;
    tb_edge    = m_tb[31:0] + 32'd2;
    pps_pulse(PPS_PHASE_EARLY, 3);
    idle(6);
    if (m_tb != step_value + (cycle - step_cycle)) fail("model did not step where the rule says");
    expect_changes(0, '{step_cycle, step_cycle + 1, step_cycle + 2}, "skipped entries");
    expect_changes(1, '{step_cycle}, "skipped entry on its own channel");
    expect_changes(2, '{step_cycle}, "entry landed on by the step");
    expect_changes(3, '{start + 15}, "entry before the step");
    read_expect(TB_PPS_CAPTURE_LO, tb_edge, "capture holds the edge-cycle timebase");
    read_expect(TB_PPS_COUNT, 32'd1, "one edge");
    read_expect(TB_STEP_CTRL, 32'd0, "armed cleared by the step");
    read_expect(TB_TT_FLAGS, 32'h0000_0003, "late on channels 0 and 1");
    wait_drained();
    expect_changes(0, '{step_cycle, step_cycle + 1, step_cycle + 2, step_cycle + 5},
                   "entry behind the step value");

    // A backward step replays time, entries wait for it
    idle(10);
    step_value = tb_in(-200);
    push(6, tb_in(20), 1'b1);
    write64(TB_STEP_LO, step_value);
    write_reg(TB_STEP_CTRL, 32'd1);
    step_cycle = cycle + 3;
    pps_pulse(PPS_PHASE_EARLY, 2);
    idle(40);
    if (dut_changes[6].size() != 0) fail("backward step: entry fired before time came back");
    wait_drained(400);
    expect_min("steps", count_steps, 2);
    expect_min("late fires", count_late, 4);
  endtask

  // Step lands in the cycle of the match, one cycle before and one after,
  // with a step over the entry, onto it and back behind it.
  task automatic run_step_match();
    int channel;
    channel = 0;
    for (int variant = 0; variant < 3; variant++) begin
      for (int offset = -2; offset <= 2; offset++) begin
        longint        step_cycle;
        longint        fire_cycle;
        logic   [63:0] entry_time;
        logic   [63:0] step_value;
        bit            level;
        bit            late;
        int            lead;

        lead       = 10;
        step_cycle = cycle + longint'(lead) + 64'sd3;
        entry_time = tb_in(lead + 3 + offset);
        case (variant)
          0:       step_value = entry_time + 64'd50;
          1:       step_value = entry_time;
          default: step_value = entry_time - 64'd20;
        endcase
        level = !m_level[channel];
        fork
          begin
            idle(lead);
            pps_pulse(PPS_PHASE_EARLY, 2);
          end
        join_none
        push(channel, entry_time, level);
        write64(TB_STEP_LO, step_value);
        write_reg(TB_STEP_CTRL, 32'd1);
        idle(lead);

        // Fire cycle from the rules
        if (offset < 0) begin
          fire_cycle = step_cycle + longint'(offset);
          late       = 0;
        end else if (variant == 0) begin
          fire_cycle = step_cycle;
          late       = 1;
        end else if (variant == 1) begin
          fire_cycle = step_cycle;
          late       = 0;
        end else begin
          fire_cycle = step_cycle + 20;
          late       = 0;
        end
        idle(30);
        expect_fire(channel, fire_cycle, late, $sformatf("variant %0d offset %0d", variant, offset
                    ));
        write_reg(TB_TT_FLAGS, 32'hFFFF);
        channel = (channel + 1) % NUM_TT;
      end
    end
    expect_min("steps", count_steps, 15);
  endtask

  // Writes to STEP and STEP_CTRL around the edge cycle e: only a write
  // accepted before e takes part in the edge.
  task automatic edge_with_write(input int relative, input logic [15:0] offset, input word_t wdata,
                                 output longint edge_cycle);
    edge_cycle = cycle + 2;
    pps_pulse(PPS_PHASE_EARLY, 3);
    while (cycle < edge_cycle + longint'(relative)) idle(1);
    write_reg(offset, wdata);
    idle(8);
  endtask

  task automatic run_step_arm_edge();
    longint edge_cycle;
    word_t  step_low;

    // Armed before e, re-armed by a write in e: steps now and stays armed
    step_low = m_tb[31:0] + 32'd5000;
    write64(TB_STEP_LO, {32'd0, step_low});
    write_reg(TB_STEP_CTRL, 32'd1);
    edge_with_write(0, TB_STEP_CTRL, 32'd1, edge_cycle);
    read_expect(TB_TIME_LO, step_low + 32'(cycle - edge_cycle - 1), "step with a re-arm in e");
    read_expect(TB_STEP_CTRL, 32'd1, "re-arm in e survives the hardware clear");

    // Still armed: a write of zero in e does not stop the step
    step_low = m_tb[31:0] + 32'd5000;
    write_reg(TB_STEP_LO, step_low);
    edge_with_write(0, TB_STEP_CTRL, 32'd0, edge_cycle);
    read_expect(TB_TIME_LO, step_low + 32'(cycle - edge_cycle - 1), "disarm in e too late");
    read_expect(TB_STEP_CTRL, 32'd0, "disarmed after the step");

    // Not armed, armed by a write in e: no step at this edge
    step_low = m_tb[31:0] + 32'd5000;
    write_reg(TB_STEP_LO, step_low);
    edge_with_write(0, TB_STEP_CTRL, 32'd1, edge_cycle);
    read_expect(TB_TIME_LO, m_tb[31:0], "arm in e waits for the next edge");
    read_expect(TB_STEP_CTRL, 32'd1, "armed for the next edge");

    // Armed, a new step value written in e: the edge takes the old value
    edge_with_write(0, TB_STEP_LO, step_low + 32'd7777, edge_cycle);
    read_expect(TB_TIME_LO, step_low + 32'(cycle - edge_cycle - 1), "step value written in e");
    read_expect(TB_STEP_LO, step_low + 32'd7777, "new step value kept");

    // Armed by a write in e-1: takes part
    edge_with_write(-1, TB_STEP_CTRL, 32'd1, edge_cycle);
    read_expect(TB_TIME_LO, step_low + 32'd7777 + 32'(cycle - edge_cycle - 1),
                "arm in e-1 takes part");
    read_expect(TB_STEP_CTRL, 32'd0, "cleared by the step");

    // Disarmed by a write in e-1: no step
    write_reg(TB_STEP_CTRL, 32'd1);
    edge_with_write(-1, TB_STEP_CTRL, 32'd0, edge_cycle);
    read_expect(TB_TIME_LO, m_tb[31:0], "disarm in e-1 stops the step");
    expect_min("steps", count_steps, 4);
    expect_min("PPS edges", count_edges, 6);
  endtask

  // Other accesses in the edge cycle e, each with bit 0 set: none of them
  // keeps the step armed past its edge.
  task automatic run_step_clear();
    logic   [15:0] offsets    [5];
    word_t         values     [5];
    logic   [ 3:0] strobes    [5];
    string         names      [5];
    longint        edge_cycle;
    word_t         step_low;

    offsets = '{TB_STEP_LO, TB_TT_TIME_LO, TB_MTIMECMP_HI, TB_TT_FLAGS, TB_STEP_CTRL};
    values = '{32'd0, 32'h0000_0101, 32'hFFFF_FFFF, 32'h0000_0001, 32'h0000_0001};
    strobes = '{4'hF, 4'hF, 4'hF, 4'hF, 4'h1};
    names = '{
        "STEP_LO write",
        "TT_TIME_LO write",
        "MTIMECMP_HI write",
        "TT_FLAGS write",
        "sub-word STEP_CTRL write"
    };

    foreach (offsets[i]) begin
      step_low = m_tb[31:0] + 32'd5000;
      write64(TB_STEP_LO, {32'd0, step_low});
      write_reg(TB_STEP_CTRL, 32'd1);
      if (offsets[i] == TB_STEP_LO) values[i] = (step_low + 32'd4001) | 32'd1;

      // Step at the edge with the access in e
      edge_cycle = cycle + 2;
      pps_pulse(PPS_PHASE_EARLY, 3);
      while (cycle < edge_cycle) idle(1);
      request(1'b1, offsets[i], values[i], strobes[i]);
      idle(8);
      read_expect(TB_TIME_LO, step_low + 32'(cycle - edge_cycle - 1), {"step beside a ", names[i]});
      read_expect(TB_STEP_CTRL, 32'd0, {"armed cleared beside a ", names[i]});

      // The next edge counts on
      pps_pulse(PPS_PHASE_EARLY, 3);
      idle(10);
      read_expect(TB_TIME_LO, step_low + 32'(cycle - edge_cycle - 1), {
                  "no second step after a ", names[i]});
    end
    expect_min("steps", count_steps, 5);
    expect_min("PPS edges", count_edges, 10);
  endtask

  // ---------------------------------------------------------------------------
  // BACK TO BACK
  // ---------------------------------------------------------------------------
  task automatic run_back_to_back();
    logic   [63:0] t;
    longint        first;

    t = tb_in(60);
    push(6, t, 1'b1);
    push(6, t + 64'd1, 1'b0);
    push(6, t + 64'd2, 1'b1);
    push(6, t + 64'd3, 1'b0);
    push(7, t, 1'b1);
    push(7, t, 1'b0);
    push(7, t + 64'd1, 1'b1);
    first = cycle + longint'(t - m_tb);
    wait_drained();
    expect_changes(6, '{first, first + 1, first + 2, first + 3}, "T to T+3 on consecutive cycles");
    expect_changes(7, '{first, first + 1, first + 2}, "equal times, second one late");
    read_expect(TB_TT_FLAGS, 32'h0000_0080, "late on channel 7 only");

    // Entries pushed back to back while the queue drains
    t = tb_in(12);
    write64(TB_TT_TIME_LO, t);
    for (int i = 0; i < 6; i++) write_reg(TB_TT_PUSH + 16'd8, word_t'(i[0]));
    wait_drained();
    expect_min("fires", count_fires, 11);
  endtask

  // ---------------------------------------------------------------------------
  // PPS AT RANDOM PHASE
  // ---------------------------------------------------------------------------
  task automatic run_pps_phase();
    for (int pulse = 0; pulse < 60; pulse++) begin
      int phase;
      int high_cycles;
      int low_cycles;
      phase       = random_phase();
      high_cycles = $urandom_range(1, 5);
      low_cycles  = $urandom_range(2, 12);
      if (pulse % 4 == 0) begin
        write64(TB_STEP_LO, tb_in($urandom_range(0, 4000)));
        write_reg(TB_STEP_CTRL, 32'd1);
      end
      fork
        begin
          #(phase * 1ps);
          pps_i = 1'b1;
        end
      join_none
      repeat (high_cycles) begin
        read_reg(TB_PPS_COUNT);
      end
      phase = random_phase();
      fork
        begin
          #(phase * 1ps);
          pps_i = 1'b0;
        end
      join_none
      repeat (low_cycles) begin
        case ($urandom_range(
            0, 3
        ))
          0: read_reg(TB_PPS_CAPTURE_LO);
          1: read_reg(TB_PPS_CAPTURE_HI);
          2: read_reg(TB_PPS_COUNT);
          default: read_reg(TB_STEP_CTRL);
        endcase
      end
    end
    idle(4);
    read_reg(TB_PPS_COUNT);
    expect_min("PPS edges", count_edges, 50);
    expect_min("steps", count_steps, 10);
  endtask

  // ---------------------------------------------------------------------------
  // PPS SYNCHRONIZER
  // ---------------------------------------------------------------------------
  function automatic bit majority(input logic [2:0] bits);
    return (bits[0] & bits[1]) | (bits[1] & bits[2]) | (bits[0] & bits[2]);
  endfunction

  // Every split of the first flops that a pps_i change inside their aperture
  // can leave, on rising and falling changes. The flops are overwritten after
  // the edge that first samples the new level, and the model takes the level
  // the split votes to, so the edge cycle is k+1 or k+2 as the split decides.
  task automatic run_pps_aperture();
    logic [2:0] splits[6];
    int         rises;
    splits = '{3'b001, 3'b010, 3'b100, 3'b011, 3'b101, 3'b110};
    rises  = 0;
    idle(4);
    foreach (splits[i]) begin
      for (int level = 1; level >= 0; level--) begin
        if (level == 1 && i % 2 == 0) begin
          write64(TB_STEP_LO, tb_in(1000));
          write_reg(TB_STEP_CTRL, 32'd1);
        end
        pps_change(level[0], PPS_PHASE_EARLY);
        idle(1);
        #1ns;
        dut.u_pps_sync.meta_q = splits[i];
        m_sample_1 = majority(splits[i]);
        if (level == 1) rises++;
        idle(1);
        read_reg(TB_PPS_COUNT);
        repeat (4) read_reg(TB_PPS_CAPTURE_LO);
      end
    end
    idle(4);
    read_expect(TB_PPS_COUNT, word_t'(rises), "one count per pulse");
    if (count_edges != rises) fail($sformatf("%0d edges for %0d pulses", count_edges, rises));
    if (count_err_cycles != 0) begin
      fail($sformatf("%0d cycles with tmr_err_o from changes in the aperture", count_err_cycles));
    end
    expect_min("steps", count_steps, 3);
  endtask

  // One flip of each synchronizer flop with pps_i steady low and steady high
  // must raise tmr_err_o in exactly one cycle and leave the outputs alone.
  task automatic run_sync_upset();
    int flips;
    flips = 0;
    for (int level = 0; level <= 1; level++) begin
      pps_change(level[0], PPS_PHASE_EARLY);
      idle(6);
      for (int stage = 0; stage < 2; stage++) begin
        for (int chain = 0; chain < 3; chain++) begin
          int flagged_before;
          flagged_before = count_err_cycles;
          #1ns;
          if (stage == 0) begin
            dut.u_pps_sync.meta_q[chain] = !dut.u_pps_sync.meta_q[chain];
            err_allowed_cycle = cycle + 1;
          end else begin
            dut.u_pps_sync.sync_q[chain] = !dut.u_pps_sync.sync_q[chain];
          end
          flips++;
          idle(1);
          read_reg(TB_PPS_COUNT);
          idle(3);
          if (count_err_cycles - flagged_before != 1) begin
            fail($sformatf("flip of %s[%0d] at level %0d flagged in %0d cycles",
                           stage == 0 ? "meta_q" : "sync_q", chain, level,
                           count_err_cycles - flagged_before));
          end
        end
      end
    end
    read_expect(TB_PPS_COUNT, 32'd1, "flips add no edge");
    expect_min("flips", flips, 12);
  endtask

  // pps_i high through reset gives no edge until it has been sampled low, and
  // a rise sampled first at edge 1 is no edge either. Sampled low at edge 1
  // and high at edge 2, it gives the edge cycle 3.
  task automatic reset_with_pps(input bit level_in_reset, input int rise_delay);
    rst_ni = 1'b0;
    pps_i  = level_in_reset;
    idle(4);
    rst_ni = 1'b1;
    if (rise_delay == 0) pps_i = 1'b1;
    idle(1);
    if (rise_delay == 1) pps_i = 1'b1;
  endtask

  task automatic run_pps_reset_high();
    reset_with_pps(1'b1, 0);
    idle(8);
    read_expect(TB_PPS_COUNT, 32'd0, "pps_i high through reset");
    read_expect(TB_PPS_CAPTURE_LO, 32'd0, "pps_i high through reset");
    read_expect(TB_PPS_CAPTURE_HI, 32'd0, "pps_i high through reset");
    pps_change(1'b0, PPS_PHASE_EARLY);
    idle(3);
    pps_change(1'b1, PPS_PHASE_EARLY);
    idle(5);
    read_expect(TB_PPS_COUNT, 32'd1, "fall and rise after reset");
    read_expect(TB_PPS_CAPTURE_LO, m_pps_capture[31:0], "fall and rise after reset");

    reset_with_pps(1'b0, 0);
    idle(8);
    read_expect(TB_PPS_COUNT, 32'd0, "rise sampled first at edge 1");

    reset_with_pps(1'b0, 1);
    idle(8);
    read_expect(TB_PPS_COUNT, 32'd1, "rise sampled first at edge 2");
    read_expect(TB_PPS_CAPTURE_LO, 32'd3, "rise sampled first at edge 2");
    read_expect(TB_PPS_CAPTURE_HI, 32'd0, "rise sampled first at edge 2");
    expect_min("PPS edges", count_edges, 2);
  endtask

  // ---------------------------------------------------------------------------
  // MTIMECMP
  // ---------------------------------------------------------------------------
  task automatic run_mtimecmp();
    logic   [63:0] compare;
    longint        match_cycle;

    // Plain match: high from the cycle after mtime reaches mtimecmp
    compare = m_mtime + 64'd30;
    write_reg(TB_MTIMECMP_HI, compare[63:32]);
    write_reg(TB_MTIMECMP_LO, compare[31:0]);
    match_cycle = cycle + longint'(compare - m_mtime);
    while (cycle < match_cycle) begin
      if (timer.timer_irq !== 1'b0) fail("timer_irq before the match");
      idle(1);
    end
    if (timer.timer_irq !== 1'b0) fail("timer_irq in the match cycle");
    idle(1);
    if (timer.timer_irq !== 1'b1) fail("timer_irq not high in the cycle after the match");

    // Moving mtimecmp ahead: low again two cycles after the write
    write_reg(TB_MTIMECMP_LO, compare[31:0] + 32'd100);
    if (timer.timer_irq !== 1'b1) fail("timer_irq dropped in the cycle after the write");
    idle(1);
    if (timer.timer_irq !== 1'b0) fail("timer_irq still high two cycles after the write");

    // Write in the cycle the old value would match: the match still shows
    compare = m_mtime + 64'd20;
    write_reg(TB_MTIMECMP_LO, compare[31:0]);
    while (m_mtime != compare) idle(1);
    match_cycle = cycle;
    write_reg(TB_MTIMECMP_LO, compare[31:0] + 32'd50);
    if (timer.timer_irq !== 1'b1) fail("match in the write cycle lost");
    idle(1);
    if (timer.timer_irq !== 1'b0) fail("new mtimecmp not seen two cycles after its write");

    // Write in the cycle before it would match: the old value never shows
    compare = m_mtime + 64'd10;
    write_reg(TB_MTIMECMP_LO, compare[31:0]);
    while (m_mtime != compare - 64'd1) idle(1);
    write_reg(TB_MTIMECMP_LO, compare[31:0] + 32'd40);
    repeat (4) begin
      if (timer.timer_irq !== 1'b0) fail("timer_irq from a value already replaced");
      idle(1);
    end

    // Lowering mtimecmp below mtime
    write_reg(TB_MTIMECMP_LO, 32'd0);
    if (timer.timer_irq !== 1'b0) fail("timer_irq too early after lowering");
    idle(1);
    if (timer.timer_irq !== 1'b1) fail("timer_irq not high two cycles after lowering");
    write_reg(TB_MTIMECMP_HI, 32'hFFFF_FFFF);
    idle(2);
    if (timer.timer_irq !== 1'b0) fail("timer_irq high with mtimecmp far ahead");

    // mtime is never stepped
    write64(TB_STEP_LO, 64'h0000_0001_0000_0000);
    write_reg(TB_STEP_CTRL, 32'd1);
    pps_pulse(PPS_PHASE_EARLY, 2);
    idle(6);
    read_reg(TB_MTIME_LO);
    read_reg(TB_TIME_HI);
    if (timer.mtime == time_o) fail("mtime followed the step");
    expect_min("interrupt rises", count_irq_rises, 3);
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM STREAMS
  // ---------------------------------------------------------------------------
  bit random_running;

  task automatic random_pps();
    while (random_running) begin
      int phase;
      repeat ($urandom_range(2, 40)) @(negedge clk);
      phase = random_phase();
      #(phase * 1ps);
      pps_i = 1'b1;
      @(negedge clk);
      repeat ($urandom_range(0, 5)) @(negedge clk);
      phase = random_phase();
      #(phase * 1ps);
      pps_i = 1'b0;
    end
  endtask

  function automatic logic [63:0] random_step_value();
    case ($urandom_range(
        0, 9
    ))
      0:       return {32'd0, 32'hFFFF_FF00} + 64'($urandom_range(0, 200));
      1:       return {32'h0000_0001, 32'h0} + 64'($urandom_range(0, 100));
      default: return tb_in(int'($urandom_range(0, 3000)) - 1000);
    endcase
  endfunction

  task automatic random_request(input int push_weight, input int step_weight,
                                input int other_weight);
    int pick;
    pick = $urandom_range(0, push_weight + step_weight + other_weight - 1);
    if (pick < push_weight) begin
      if ($urandom_range(0, 2) == 0)
        write64(TB_TT_TIME_LO, tb_in(int'($urandom_range(0, 90)) - 20));
      else write_reg(TB_TT_PUSH + 16'(4 * $urandom_range(0, NUM_TT - 1)), $urandom());
    end else if (pick < push_weight + step_weight) begin
      case ($urandom_range(
          0, 4
      ))
        0: write64(TB_STEP_LO, random_step_value());
        1: write_reg(TB_STEP_CTRL, ($urandom_range(0, 4) != 0) ? 32'd1 : 32'd0);
        2: write_reg(TB_MTIMECMP_LO, m_mtime[31:0] + $urandom_range(0, 60) - 32'd10);
        3:
        write_reg(TB_MTIMECMP_HI, m_mtime[63:32] + (($urandom_range(0, 3) == 0) ? 32'd1 : 32'd0));
        default: write_reg(TB_STEP_HI, m_tb[63:32]);
      endcase
    end else begin
      case ($urandom_range(
          0, 5
      ))
        0: write_reg(TB_TT_FLAGS, $urandom());
        1:
        request(1'($urandom_range(0, 1)), 16'($urandom_range(0, 16'h90)), $urandom(),
                4'($urandom_range(0, 15)));
        2: request(1'b1, TB_TIME_LO + 16'(4 * $urandom_range(0, 13)), $urandom());
        default: read_reg(16'(4 * $urandom_range(0, 17)));
      endcase
    end
  endtask

  task automatic run_random(input int cycles, input int push_weight, input int step_weight,
                            input int other_weight);
    random_running = 1;
    fork
      random_pps();
    join_none
    while (cycle < longint'(cycles)) begin
      if ($urandom_range(0, 99) < 55) random_request(push_weight, step_weight, other_weight);
      else idle(1);
    end
    random_running = 0;
    idle(50);
    expect_min("fires", count_fires, 200);
    expect_min("late fires", count_late, 10);
    expect_min("overflows", count_overflow, 1);
    expect_min("steps", count_steps, 5);
    expect_min("PPS edges", count_edges, 50);
    expect_min("interrupt rises", count_irq_rises, 1);
    expect_min("reads", count_reads, 100);
    expect_min("error responses", count_err_rsp, 10);
  endtask

  // ---------------------------------------------------------------------------
  // REPLICA UPSETS
  // ---------------------------------------------------------------------------
  // The same scenario runs once fault-free, then once per target register and
  // cycle around the focus with one replica bit flipped after the falling edge.
  localparam int UPSET_CHANNEL = 5;

  bit     upset_armed;
  longint upset_cycle;
  int     upset_target;
  int     upsets_done;
  int     upsets_flagged;
  longint focus_cycle;

  `define TB_FLIP(path)                                             \
    begin                                                           \
      index = index % $bits(path.rep_a_q);                          \
      case (replica)                                                \
        0: path.rep_a_q[index] = !path.rep_a_q[index];              \
        1: path.rep_b_q[index] = !path.rep_b_q[index];              \
        default: path.rep_c_q[index] = !path.rep_c_q[index];        \
      endcase                                                       \
    end

  task automatic inject(input int target);
    int unsigned index;
    int unsigned replica;
    replica = $urandom_range(0, 2);
    index   = ($urandom_range(0, 1) != 0) ? $urandom_range(0, 7) : $urandom_range(0, 127);
    case (target)
      0: `TB_FLIP(dut.u_tb_q)
      1: `TB_FLIP(dut.u_tb_inc_q)
      2: `TB_FLIP(dut.u_regs.u_step_q)
      3: `TB_FLIP(dut.u_regs.u_step_inc_q)
      4: `TB_FLIP(dut.u_regs.u_armed_q)
      5: `TB_FLIP(dut.u_pps_prev_q)
      6: `TB_FLIP(dut.u_pps_count_q)
      7: `TB_FLIP(dut.u_pps_capture_q)
      8: `TB_FLIP(dut.u_mtime_q)
      9: `TB_FLIP(dut.u_irq_q)
      10: `TB_FLIP(dut.u_regs.u_mtimecmp_q)
      11: `TB_FLIP(dut.u_regs.u_flags_q)
      12: `TB_FLIP(dut.u_regs.u_response_q)
      13: `TB_FLIP(dut.u_regs.u_tt_time_q)
      14: `TB_FLIP(dut.g_channel[UPSET_CHANNEL].u_channel.u_fill_q)
      15: `TB_FLIP(dut.g_channel[UPSET_CHANNEL].u_channel.g_slot[0].u_entry_q)
      16: `TB_FLIP(dut.g_channel[UPSET_CHANNEL].u_channel.g_slot[1].u_entry_q)
      default: `TB_FLIP(dut.g_channel[UPSET_CHANNEL].u_channel.u_level_q)
    endcase
  endtask

  always @(negedge clk) begin
    if (upset_armed && rst_ni && model_live && cycle == upset_cycle) begin
      upset_armed = 0;
      #1ns;
      inject(upset_target);
      upsets_done++;
      #1ns;
      if (tmr_err_o === 1'b1) upsets_flagged++;
      else fail($sformatf("upset of target %0d not flagged", upset_target));
    end
  end

  // Entries matched back to back, a timer match and reads around the focus
  task automatic scenario_match();
    push(UPSET_CHANNEL, 64'd60, 1'b1);
    push(UPSET_CHANNEL, 64'd61, 1'b0);
    push(UPSET_CHANNEL, 64'd63, 1'b1);
    push(UPSET_CHANNEL, 64'd64, 1'b1);
    push(2, 64'd61, 1'b1);
    write64(TB_MTIMECMP_LO, 64'd60);
    focus_cycle = 60;
    while (cycle < focus_cycle - 8) idle(1);
    for (int i = 0; i < 16; i++) begin
      case (i % 5)
        0: read_reg(TB_TT_FILL);
        1: read_reg(TB_TIME_LO);
        2: read_reg(TB_TT_LEVEL);
        3: read_reg(TB_TT_FLAGS);
        default: read_reg(TB_MTIME_LO);
      endcase
    end
    idle(6);
  endtask

  // A step over one entry and onto another, with entries on either side
  task automatic scenario_step();
    push(UPSET_CHANNEL, 64'd56, 1'b1);
    push(UPSET_CHANNEL, 64'd152, 1'b0);
    push(UPSET_CHANNEL, 64'd153, 1'b1);
    push(2, 64'd54, 1'b1);
    push(3, 64'd52, 1'b1);
    push(4, 64'd150, 1'b1);
    write64(TB_STEP_LO, 64'd150);
    write_reg(TB_STEP_CTRL, 32'd1);
    focus_cycle = 53;
    while (cycle < focus_cycle - 8) idle(1);
    if (cycle != focus_cycle - 8) fail("step scenario too long for its focus");
    for (int i = 0; i < 16; i++) begin
      if (i == 5) pps_pulse(PPS_PHASE_EARLY, 3);
      case (i % 5)
        0: read_reg(TB_TT_FILL);
        1: read_reg(TB_TIME_LO);
        2: read_reg(TB_PPS_CAPTURE_LO);
        3: read_reg(TB_TT_FLAGS);
        default: read_reg(TB_STEP_CTRL);
      endcase
    end
    idle(6);
  endtask

  task automatic run_scenario(input int which);
    if (which == 0) scenario_match();
    else scenario_step();
  endtask

  task automatic run_upsets(input int which);
    int first_fires;

    recording = 1;
    reset_dut();
    run_scenario(which);
    recording   = 0;
    first_fires = count_fires;
    if (which == 1 && m_tb != 64'd150 + (cycle - focus_cycle)) begin
      fail("step scenario did not step in its focus cycle");
    end
    if (first_fires < 5) fail("scenario fired too little");

    replaying = 1;
    for (int offset = -UPSET_WINDOW; offset <= UPSET_WINDOW; offset++) begin
      for (int target = 0; target < NUM_UPSET_TARGETS; target++) begin
        reset_dut();
        upset_armed  = 1;
        upset_cycle  = focus_cycle + longint'(offset);
        upset_target = target;
        run_scenario(which);
        if (upset_armed) fail("upset never injected");
        upset_armed = 0;
      end
    end
    replaying = 0;
    $display("%0d upsets injected, %0d flagged", upsets_done, upsets_flagged);
    expect_min("upsets", upsets_done, (2 * UPSET_WINDOW + 1) * NUM_UPSET_TARGETS);
  endtask


  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors        = 0;
    model_live    = 0;
    recording     = 0;
    replaying     = 0;
    golden_length = 0;
    count_err_cycles  = 0;
    err_allowed_cycle = -1;
    tt_seen       = '0;
    rst_ni        = 1'b0;
    pps_i         = 1'b0;
    dev.req_valid = 1'b0;
    dev.req_write = 1'b0;
    dev.req_addr  = '0;
    dev.req_wdata = '0;
    dev.req_strb  = '0;
    foreach (dut_change_cycle[c]) dut_change_cycle[c] = -1;
    @(negedge clk);
    reset_dut();

    case (test_name)
      "regs":             run_regs();
      "queue_full_empty": run_queue_full_empty();
      "flags":            run_flags();
      "step_skip":        run_step_skip();
      "step_match":       run_step_match();
      "step_arm_edge":    run_step_arm_edge();
      "step_clear":       run_step_clear();
      "back_to_back":     run_back_to_back();
      "pps_phase":        run_pps_phase();
      "pps_aperture":     run_pps_aperture();
      "sync_upset":       run_sync_upset();
      "pps_reset_high":   run_pps_reset_high();
      "mtimecmp":         run_mtimecmp();
      "random_mixed":     run_random(6000, 40, 30, 30);
      "random_push":      run_random(6000, 70, 10, 10);
      "random_step":      run_random(6000, 30, 60, 20);
      "upset_match":      run_upsets(0);
      "upset_step":       run_upsets(1);
      default:            fail($sformatf("unknown test %s", test_name));
    endcase
    idle(8);

    $display("%s seed %0d: %0d cycles checked, %0d fires, %0d late, %0d overflows, %0d steps,",
             test_name, seed, count_checks, count_fires, count_late, count_overflow, count_steps);
    $display("  %0d PPS edges, %0d interrupt rises, %0d reads, %0d error responses", count_edges,
             count_irq_rises, count_reads, count_err_rsp);
    if (count_checks == 0) fail("nothing checked");
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s with %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #(TIMEOUT_CYCLES * 10ns);
    $display("FAIL %s: time-out", test_name);
    $finish;
  end

endmodule
