// Safety manager testbench with an APB master, event sources, window stand-ins and a reference model.
module tb_gs_safety;
  import gs_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned LOG_TAKE = 2;
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned MAX_CYCLES = 400000;
  localparam int unsigned COUNTER_MAX = (1 << SM_COUNTER_W) - 1;

  typedef struct {
    int    cls;
    int    unit;
    word_t addr;
  } event_t;

  typedef struct {
    int          cls;
    int          unit;
    word_t       addr;
    logic [63:0] stamp;
  } entry_t;

  typedef enum int {
    SEQ_IDLE,
    SEQ_DRAIN,
    SEQ_RESET,
    SEQ_HALT
  } seq_e;

  // ---------------------------------------------------------------------------
  // CLOCK, SETTINGS, DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_ni;
  logic boot_run;
  logic [63:0] time_q;
  logic fatal;
  logic tmr_err;
  logic flags_err;  // own disagreement of the flag register
  unit_flags_t system_err;
  unit_flags_t system_flag;

  string test_name;
  int seed;
  int errors;
  int cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  gs_apb_if apb ();
  gs_safety_if safety ();
  gs_window_if itcm_window ();
  gs_window_if dtcm_window ();

  gs_safety dut (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .boot_run_i (boot_run),
      .time_i     (time_q),
      .apb        (apb),
      .safety     (safety),
      .itcm_window(itcm_window),
      .dtcm_window(dtcm_window),
      .fatal_o    (fatal),
      .tmr_err_o  (tmr_err)
  );

  task automatic fail(input string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic step(input int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // EVENT SOURCES
  // ---------------------------------------------------------------------------
  unit_events_t [NUM_UNITS-1:0] report;
  unit_flags_t flag_stim;
  int report_permille;
  int flag_permille;
  bit fatal_allowed;
  bit flood_on;  // every slot and flag, one unit and class
  int flood_unit;
  int flood_class;
  bit burst_all;  // one cycle with every slot and flag
  bit one_shot;  // one given report in the next cycle
  err_event_t one_shot_event;
  int one_shot_unit;
  int one_shot_slot;
  bit noise_payload;  // invalid slots carry a random unit and class
  int events_driven;

  assign safety.event_report = report;
  assign safety.tmr_flag = flag_stim | system_flag;

  // Flag register wired as in the top, so upsets of its replicas reach the
  // safety manager the way they do there
  always_comb begin
    system_err = '0;
    system_err[UNIT_SAFETY] = tmr_err || flags_err;
  end

  gs_tmr_flags #(
      .GROUPS(NUM_UNITS)
  ) u_system_flags (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .err_i (system_err),
      .flag_o(system_flag),
      .err_o (flags_err)
  );

  function automatic err_event_t random_event();
    err_event_t value;
    value.valid = 1'b1;
    value.unit = unit_e'($urandom_range(0, NUM_UNITS - 1));
    value.err_class = err_class_e'($urandom_range(0, NUM_CLASSES - 1));
    if (!fatal_allowed && value.err_class == ERR_FATAL) value.err_class = ERR_ROLLED_BACK;
    value.addr = $urandom;
    return value;
  endfunction

  // Sources change just after the falling edge, so settings made by the
  // test at that edge take effect in the same cycle.
  always @(negedge clk) begin
    #1;
    report = '0;
    flag_stim = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      for (int s = 0; s < EVENT_SLOTS; s++) begin
        report[u][s].addr = $urandom;  // payload of invalid slots is noise
        if (noise_payload) begin
          report[u][s].unit = unit_e'($urandom_range(0, NUM_UNITS - 1));
          report[u][s].err_class = err_class_e'($urandom_range(0, NUM_CLASSES - 1));
        end
        if (burst_all || $urandom_range(0, 999) < report_permille) report[u][s] = random_event();
        if (flood_on) begin
          report[u][s].valid = 1'b1;
          report[u][s].unit = unit_e'(flood_unit);
          report[u][s].err_class = err_class_e'(flood_class);
        end
      end
      if (burst_all || flood_on || $urandom_range(0, 999) < flag_permille) begin
        flag_stim[u] = (u != UNIT_SAFETY) || burst_all || flood_on;
      end
    end
    if (one_shot) report[one_shot_unit][one_shot_slot] = one_shot_event;
    burst_all = 1'b0;
    one_shot  = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // TIMEBASE, INITIALIZATION, DRAIN
  // ---------------------------------------------------------------------------
  int init_delay;
  int since_reset;
  int idle_mode;  // 0 idle at once, 1 after idle_delay quiesce cycles, 2 never, 3 random
  int idle_delay;
  int quiesce_cycles;
  int quiet_mode;  // 0 quiet whenever idle and stopped, 1 one cycle in three, 2 never, 3 random
  int quiet_phase;

  always @(negedge clk) begin
    #1;
    time_q = ($urandom_range(0, 999) < 3) ? {$urandom, $urandom} : time_q + 64'd1;
    since_reset = rst_ni ? since_reset + 1 : 0;
    safety.init_done = rst_ni && (since_reset > init_delay);
    quiesce_cycles = safety.quiesce ? quiesce_cycles + 1 : 0;
    case (idle_mode)
      0: safety.stores_idle = 1'b1;
      1: safety.stores_idle = safety.quiesce && (quiesce_cycles > idle_delay);
      2: safety.stores_idle = 1'b0;
      default: safety.stores_idle = $urandom_range(0, 3) == 0;
    endcase

    // The core is quiet only while its fetch is stopped and its stores idle
    quiet_phase = (quiet_phase + 1) % 3;
    case (quiet_mode)
      0: safety.core_quiet = 1'b1;
      1: safety.core_quiet = quiet_phase == 0;
      2: safety.core_quiet = 1'b0;
      default: safety.core_quiet = $urandom_range(0, 3) != 0;
    endcase
    safety.core_quiet = safety.core_quiet && safety.stores_idle && !safety.core_run;
  end

  // ---------------------------------------------------------------------------
  // WINDOW STAND-INS
  // ---------------------------------------------------------------------------
  // Each stand-in grants after a random wait and returns read data
  // READ_LATENCY cycles after the grant, like the scrubber side of the window.
  word_t tcm_mem[2][int];
  bit tcm_poison[2][int];
  int gnt_percent;
  bit read_pending[2];
  int read_due[2];
  word_t read_word[2];
  bit read_err[2];
  int grants;  // in the current window transfer
  word_t grant_word;
  bit grant_err;
  int window_writes;
  int window_reads;
  int window_read_errors;

  function automatic word_t tcm_word(input int target, input int addr);
    if (tcm_mem[target].exists(addr)) return tcm_mem[target][addr];
    return 32'h0;  // initialization writes zero everywhere
  endfunction

  always @(negedge clk) begin
    #1;
    itcm_window.gnt = itcm_window.req && ($urandom_range(0, 99) < gnt_percent);
    dtcm_window.gnt = dtcm_window.req && ($urandom_range(0, 99) < gnt_percent);
    itcm_window.rvalid = read_pending[0] && (cycle == read_due[0]);
    dtcm_window.rvalid = read_pending[1] && (cycle == read_due[1]);
    itcm_window.rdata = itcm_window.rvalid ? read_word[0] : $urandom;
    dtcm_window.rdata = dtcm_window.rvalid ? read_word[1] : $urandom;
    itcm_window.rerr = itcm_window.rvalid ? read_err[0] : 1'($urandom);
    dtcm_window.rerr = dtcm_window.rvalid ? read_err[1] : 1'($urandom);
  end

  // Continuous, so that the windows never see initialization end a cycle
  // after the safety manager does
  assign itcm_window.init_done = safety.init_done;
  assign dtcm_window.init_done = safety.init_done;

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  int unsigned m_counter[NUM_UNITS][NUM_CLASSES];
  longint unsigned m_lost;
  longint unsigned m_logged;  // entries ever written
  int resets_seen;
  entry_t m_log[$];
  event_t m_pending[$];
  logic [63:0] m_pending_stamp;
  bit m_fatal;
  logic [17:0] m_cause;
  bit m_run_seen;
  bit m_boot_run_q;  // strap as core_run sees it
  word_t m_open;
  word_t m_close;
  logic [1:0] m_ctrl;
  word_t m_count;
  bit m_stopped;
  seq_e m_seq;
  word_t m_seq_count;
  word_t m_limit;
  bit m_in_xfer;
  bit m_reset_seen;
  bit m_quiet_q;  // core_quiet in the cycle before

  // Statistics
  int apb_done;
  int apb_errors;
  int wdt_faults;
  int drain_timeouts;
  int ctrl_resets;
  int upsets_done;
  int cmd_rejected;

  task automatic model_reset();
    foreach (m_counter[u, k]) m_counter[u][k] = 0;
    m_lost = 0;
    m_logged = 0;
    events_driven = 0;
    m_log.delete();
    m_pending.delete();
    m_fatal = 0;
    m_cause = '0;
    m_run_seen = 0;
    m_boot_run_q = 0;
    m_open = 0;
    m_close = 0;
    m_ctrl = 0;
    m_count = 0;
    m_stopped = 0;
    m_seq = SEQ_IDLE;
    m_seq_count = 0;
    m_limit = SM_DRAIN_LIMIT_RESET;
    m_in_xfer = 0;
    m_quiet_q = 0;
    tcm_mem[0].delete();
    tcm_mem[1].delete();
    tcm_poison[0].delete();
    tcm_poison[1].delete();
    read_pending[0] = 0;
    read_pending[1] = 0;
  endtask

  function automatic event_t make_event(input int cls, input int unit, input word_t addr);
    event_t value;
    value.cls  = cls;
    value.unit = unit;
    value.addr = addr;
    return value;
  endfunction

  function automatic bit m_released();
    return m_run_seen || boot_run;
  endfunction

  function automatic bit m_core_run();
    return safety.init_done && (m_run_seen || m_boot_run_q) && !m_fatal && (m_seq == SEQ_IDLE)
        && !m_in_xfer;
  endfunction

  // Quiet in this cycle and the one before, with fetch stopped in this one
  function automatic bit m_drained();
    return safety.core_quiet && m_quiet_q && !m_core_run();
  endfunction

  function automatic bit is_window(input logic [19:0] addr);
    return addr[19:17] == 3'b010;
  endfunction

  // Register access from the contract: error flag and read value
  function automatic void model_access(input bit write, input logic [19:0] addr, input word_t wdata,
                                       input logic [3:0] strb, output bit error,
                                       output word_t value);
    bit mapped;
    bit writable;
    bit locked;
    bit bad_data;
    mapped = 1;
    writable = 0;
    locked = 0;
    bad_data = 0;
    value = 0;
    case (addr)
      SM_ID: value = SM_ID_VALUE;
      SM_STATUS:
      value = {27'b0, m_ctrl[0], m_seq != SEQ_IDLE, safety.init_done, m_fatal, m_released()};
      SM_COMMAND: begin
        writable = 1;
        bad_data = wdata[31:16] != SM_COMMAND_KEY || wdata[15:2] != 0
            || !(wdata[1:0] == SM_CMD_RUN || wdata[1:0] == SM_CMD_RESET)
            || (wdata[1:0] == SM_CMD_RESET && m_seq != SEQ_IDLE);
      end
      SM_FATAL_CAUSE: value = 32'(m_cause);
      SM_DRAIN_LIMIT: begin
        writable = 1;
        value = m_limit;
      end
      SM_WDT_OPEN: begin
        writable = 1;
        locked = m_ctrl[0];
        value = m_open;
      end
      SM_WDT_CLOSE: begin
        writable = 1;
        locked = m_ctrl[0];
        value = m_close;
      end
      SM_WDT_CTRL: begin
        writable = 1;
        locked = m_ctrl[0];
        value = 32'(m_ctrl);
      end
      SM_WDT_KICK: begin
        writable = 1;
        bad_data = wdata != SM_WDT_KEY || !m_ctrl[0];
      end
      SM_WDT_COUNT: value = m_count;
      SM_LOG_COUNT: value = m_log.size();
      SM_LOG_LOST: value = m_lost[31:0];
      SM_LOG_POP: writable = 1;
      SM_LOG_INFO:
      if (m_log.size() > 0) value = {1'b1, 21'b0, 2'(m_log[0].cls), 4'b0, 4'(m_log[0].unit)};
      SM_LOG_ADDR: if (m_log.size() > 0) value = m_log[0].addr;
      SM_LOG_STAMP_LO: if (m_log.size() > 0) value = m_log[0].stamp[31:0];
      SM_LOG_STAMP_HI: if (m_log.size() > 0) value = m_log[0].stamp[63:32];
      default: begin
        mapped = addr[19:8] == 12'h001 && addr[7:4] < NUM_UNITS && addr[1:0] == 0;
        if (mapped) value = m_counter[addr[7:4]][addr[3:2]];
      end
    endcase
    error = !mapped || (write && (strb != 4'hF || !writable || locked || bad_data));
  endfunction

  function automatic bit window_error(input bit write, input logic [19:0] addr,
                                      input logic [3:0] strb);
    return (write && strb != 4'hF) || (m_released() && !m_fatal) || !m_drained()
        || !safety.init_done || addr[1:0] != 0;
  endfunction

  // Window side at the clock edge: grants and read returns
  task automatic model_window();
    for (int w = 0; w < 2; w++) begin
      logic req;
      logic gnt;
      logic we;
      tcm_addr_t addr;
      word_t wdata;
      req   = (w == 0) ? itcm_window.req : dtcm_window.req;
      gnt   = (w == 0) ? itcm_window.gnt : dtcm_window.gnt;
      we    = (w == 0) ? itcm_window.we : dtcm_window.we;
      addr  = (w == 0) ? itcm_window.addr : dtcm_window.addr;
      wdata = (w == 0) ? itcm_window.wdata : dtcm_window.wdata;
      if (req && !m_in_xfer) fail($sformatf("window %0d request outside a window transfer", w));
      if (req && gnt) begin
        grants++;
        if (int'(apb.paddr[16]) != w)
          fail($sformatf("transfer to window %0d went to %0d", apb.paddr[16], w));
        if (addr != apb.paddr[15:2])
          fail($sformatf("window address %h for paddr %h", addr, apb.paddr));
        if (we != apb.pwrite) fail("window direction differs from the transfer");
        if (we) begin
          if (wdata != apb.pwdata)
            fail($sformatf("window write data %h, expected %h", wdata, apb.pwdata));
          tcm_mem[w][int'(addr)] = wdata;
          if (tcm_poison[w].exists(int'(addr))) tcm_poison[w].delete(int'(addr));
        end else begin
          read_pending[w] = 1;
          read_due[w] = cycle + READ_LATENCY;
          read_word[w] = tcm_word(w, int'(addr));
          read_err[w] = tcm_poison[w].exists(int'(addr));
          grant_word = read_word[w];
          grant_err = read_err[w];
        end
      end
      if (read_pending[w] && ((w == 0) ? itcm_window.rvalid : dtcm_window.rvalid))
        read_pending[w] = 0;
    end
  endtask

  task automatic model_step();
    bit access;
    bit cmd_run;
    bit cmd_reset;
    bit kick;
    bit pop;
    bit enable;
    bit running;
    bit fault;
    bit timeout;
    bit start;
    event_t arrived[$];
    bit report_fatal;
    logic [17:0] cause_now;
    word_t limit;

    // A DRAIN_LIMIT write is compared from the cycle after its access
    limit = m_limit;
    cmd_run = 0;
    cmd_reset = 0;
    kick = 0;
    pop = 0;
    enable = 0;

    // APB completion against the model
    access = apb.psel && apb.penable;
    if (access) begin
      if (is_window(apb.paddr)) begin
        if (!m_in_xfer) begin
          if (window_error(apb.pwrite, apb.paddr, apb.pstrb)) begin
            if (!apb.pready || !apb.pslverr)
              fail($sformatf("window access %h not refused", apb.paddr));
            apb_done++;
            apb_errors++;
          end else begin
            if (apb.pready)
              fail($sformatf("window access %h completed without a grant", apb.paddr));
            m_in_xfer = 1;
            grants = 0;
          end
        end else if (apb.pready) begin
          apb_done++;
          m_in_xfer = 0;
          if (grants != 1) fail($sformatf("window transfer with %0d grants", grants));
          if (apb.pwrite) begin
            window_writes++;
            if (apb.pslverr) fail("window write answered with an error");
          end else begin
            window_reads++;
            if (grant_err) window_read_errors++;
            if (grant_err) apb_errors++;
            if (apb.pslverr != grant_err)
              fail($sformatf(
                   "window read %h pslverr %0b, expected %0b", apb.paddr, apb.pslverr, grant_err));
            if (apb.prdata != (grant_err ? 32'h0 : grant_word)) begin
              fail($sformatf(
                   "window read %h gave %h, expected %h",
                   apb.paddr,
                   apb.prdata,
                   grant_err ? 32'h0 : grant_word
                   ));
            end
          end
        end
      end else begin
        bit error;
        word_t value;
        error = answer_error;
        value = answer_value;
        apb_done++;
        if (error) apb_errors++;
        if (!apb.pready) fail($sformatf("register access %h waits", apb.paddr));
        if (apb.pslverr != error) begin
          fail($sformatf(
               "%s %h data %h strb %h: pslverr %0b, expected %0b",
               apb.pwrite ? "write" : "read",
               apb.paddr,
               apb.pwdata,
               apb.pstrb,
               apb.pslverr,
               error
               ));
        end
        if (!apb.pwrite && !error && apb.prdata != value) begin
          fail($sformatf("read %h gave %h, expected %h", apb.paddr, apb.prdata, value));
        end
        if (apb.pwrite && !error) begin
          case (apb.paddr)
            SM_COMMAND: begin
              cmd_run   = apb.pwdata[1:0] == SM_CMD_RUN;
              cmd_reset = apb.pwdata[1:0] == SM_CMD_RESET;
            end
            SM_DRAIN_LIMIT: m_limit = apb.pwdata;
            SM_WDT_OPEN: m_open = apb.pwdata;
            SM_WDT_CLOSE: m_close = apb.pwdata;
            SM_WDT_CTRL: begin
              m_ctrl = apb.pwdata[1:0];
              enable = apb.pwdata[0];
            end
            SM_WDT_KICK: kick = 1;
            SM_LOG_POP: pop = 1;
            default: ;
          endcase
        end
        if (apb.pwrite && error && apb.paddr == SM_COMMAND) cmd_rejected++;
      end
    end else if (m_in_xfer) begin
      fail("window transfer abandoned");
    end

    // Watchdog, with the configuration before this edge
    running = m_ctrl[0] && !m_stopped && !enable;
    fault   = running && ((kick && m_count < m_open) || (!kick && m_count == m_close));
    if (enable || (running && (kick || fault))) m_count = 0;
    else if (running) m_count++;
    if (fault) wdt_faults++;
    if (fault && !m_ctrl[1]) m_stopped = 1;

    // Controlled reset sequence
    start   = cmd_reset || (fault && m_ctrl[1]);
    timeout = 0;
    case (m_seq)
      SEQ_IDLE: begin
        if (start) m_seq = SEQ_DRAIN;
        m_seq_count = 1;
      end
      SEQ_DRAIN: begin
        if (safety.stores_idle) begin
          m_seq = SEQ_RESET;
          m_seq_count = 1;
          ctrl_resets++;
        end else if (m_seq_count >= limit) begin
          m_seq   = SEQ_HALT;
          timeout = 1;
          drain_timeouts++;
        end else begin
          m_seq_count++;
        end
      end
      SEQ_RESET: begin
        if (m_seq_count == RESET_CYCLES) m_seq = SEQ_IDLE;
        else m_seq_count++;
      end
      default: ;
    endcase
    if (cmd_run) m_run_seen = 1;
    m_boot_run_q = boot_run;

    // Events of this cycle in intake order
    report_fatal = 0;
    cause_now = '0;
    if (fault) arrived.push_back(make_event(ERR_FATAL, UNIT_SAFETY, 0));
    if (timeout) arrived.push_back(make_event(ERR_FATAL, UNIT_SAFETY, 0));
    for (int u = 0; u < NUM_UNITS; u++) begin
      for (int s = 0; s < EVENT_SLOTS; s++) begin
        err_event_t r;
        r = safety.event_report[u][s];
        if (r.valid) begin
          arrived.push_back(make_event(int'(r.err_class), int'(r.unit), r.addr));
          if (r.err_class == ERR_FATAL) begin
            report_fatal = 1;
            cause_now[r.unit] = 1'b1;
          end
        end
      end
    end
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (safety.tmr_flag[u]) arrived.push_back(make_event(ERR_CORRECTED, u, 0));
    end
    events_driven += arrived.size();

    // Events of the previous cycle reach the counters and the log
    foreach (m_pending[i]) begin
      if (m_counter[m_pending[i].unit][m_pending[i].cls] < COUNTER_MAX) begin
        m_counter[m_pending[i].unit][m_pending[i].cls]++;
      end
    end
    if (pop && m_log.size() > 0) void'(m_log.pop_front());
    foreach (m_pending[i]) begin
      if (i < LOG_TAKE && m_log.size() < SM_LOG_DEPTH) begin
        m_log.push_back('{m_pending[i].cls, m_pending[i].unit, m_pending[i].addr, m_pending_stamp});
        m_logged++;
      end else if (m_lost < 64'hFFFF_FFFF) begin
        m_lost++;
      end
    end
    m_pending = arrived;
    m_pending_stamp = time_q;

    // Fatal state
    if (fault && !m_ctrl[1]) cause_now[16] = 1'b1;
    if (timeout) cause_now[17] = 1'b1;
    if (report_fatal || cause_now[16] || timeout) m_fatal = 1;
    m_cause |= cause_now;

    // Drain history
    m_quiet_q = safety.core_quiet;
  endtask

  // Output checks, every cycle before the edge takes effect
  bit flip_now;
  bit flag_flip_now;  // upset in the flag register
  unit_flags_t flag_expect;

  task automatic model_check();
    if (fatal !== m_fatal) fail($sformatf("fatal_o %b, expected %b", fatal, m_fatal));
    if (safety.quiesce !== (m_seq != SEQ_IDLE))
      fail($sformatf("quiesce %b, sequence %s", safety.quiesce, m_seq.name()));
    if (safety.ctrl_reset !== (m_seq == SEQ_RESET))
      fail($sformatf("ctrl_reset %b, sequence %s", safety.ctrl_reset, m_seq.name()));
    if (safety.core_run !== m_core_run())
      fail($sformatf("core_run %b, expected %b", safety.core_run, m_core_run()));
    if (tmr_err !== flip_now)
      fail($sformatf("tmr_err_o %b with %0d upsets this cycle", tmr_err, flip_now));
    if (flags_err !== flag_flip_now)
      fail($sformatf("flag register err_o %b with %0d upsets in it", flags_err, flag_flip_now));
    if (system_flag !== flag_expect)
      fail($sformatf("unit flags %b, expected %b", system_flag, flag_expect));
  endtask

  // A register access is answered from the decode of the cycle before it,
  // and one held across a reset is refused
  bit    answer_error;
  word_t answer_value;

  always @(posedge clk) begin
    bit    next_error;
    word_t next_value;
    cycle++;
    model_access(apb.pwrite, apb.paddr, apb.pwdata, apb.pstrb, next_error, next_value);
    if (!rst_ni) begin
      if (apb.pready !== 1'b0) fail("pready high in reset");
      model_reset();
      m_reset_seen = 1;
    end else if (m_reset_seen) begin
      model_check();
      model_window();
      model_step();
    end
    answer_error = next_error || !rst_ni;
    answer_value = rst_ni ? next_value : '0;

    // One upset anywhere is one UNIT_SAFETY flag in the next cycle
    flag_expect = '0;
    flag_expect[UNIT_SAFETY] = rst_ni && (flip_now || flag_flip_now);
    flip_now = 0;
    flag_flip_now = 0;
    if (cycle > MAX_CYCLES) begin
      fail("time-out");
      finish_run();
    end
  end

  // ---------------------------------------------------------------------------
  // REPLICA UPSETS
  // ---------------------------------------------------------------------------
  int flip_permille;
  int flag_flip_percent;  // share of the upsets that hit the flag register
  int flag_upsets_done;

  always @(negedge clk) begin
    if (flip_permille > 0 && rst_ni && m_reset_seen && $urandom_range(0, 999) < flip_permille) begin
      int unsigned pick;
      int unsigned index;
      pick  = $urandom_range(0, 24);
      index = $urandom_range(0, 1023);
      if (flag_flip_percent > 0 && $urandom_range(0, 99) < flag_flip_percent) begin
        case (index % 3)
          0: u_system_flags.u_flag_q.rep_a_q[pick%NUM_UNITS] ^= 1'b1;
          1: u_system_flags.u_flag_q.rep_b_q[pick%NUM_UNITS] ^= 1'b1;
          default: u_system_flags.u_flag_q.rep_c_q[pick%NUM_UNITS] ^= 1'b1;
        endcase
        flag_upsets_done++;
        flag_flip_now = 1;
      end else begin
        case (pick)
          0: dut.u_counters.g_unit[0].g_class[0].u_count_q.rep_a_q[index%SM_COUNTER_W] ^= 1'b1;
          1: dut.u_counters.g_unit[8].g_class[2].u_count_q.rep_b_q[index%SM_COUNTER_W] ^= 1'b1;
          2: dut.u_counters.g_unit[4].g_class[1].u_count_q.rep_c_q[index%SM_COUNTER_W] ^= 1'b1;
          3: dut.u_log.g_entry[0].u_entry_q.rep_a_q[index%102] ^= 1'b1;
          4: dut.u_log.g_entry[9].u_entry_q.rep_b_q[index%102] ^= 1'b1;
          5: dut.u_log.g_entry[15].u_entry_q.rep_c_q[index%102] ^= 1'b1;
          6: dut.u_log.u_head_q.rep_a_q[index%4] ^= 1'b1;
          7: dut.u_log.u_tail_q.rep_b_q[index%4] ^= 1'b1;
          8: dut.u_log.u_count_q.rep_c_q[index%5] ^= 1'b1;
          9: dut.u_log.u_lost_q.rep_a_q[index%32] ^= 1'b1;
          10: dut.u_intake.u_incr_q.rep_b_q[index%216] ^= 1'b1;
          11: dut.u_intake.u_take_q.rep_c_q[index%78] ^= 1'b1;
          12: dut.u_intake.u_stamp_q.rep_a_q[index%64] ^= 1'b1;
          13: dut.u_wdt.u_count_q.rep_b_q[index%32] ^= 1'b1;
          14: dut.u_wdt.u_ctrl_q.rep_c_q[index%2] ^= 1'b1;
          15: dut.u_reset.u_state_q.rep_a_q[index%2] ^= 1'b1;
          16: dut.u_reset.u_count_q.rep_b_q[index%32] ^= 1'b1;
          17: dut.u_apb.u_state_q.rep_c_q[index%2] ^= 1'b1;
          18: dut.u_fatal_q.rep_a_q[0] ^= 1'b1;
          19: dut.u_wdt.u_below_open_q.rep_a_q[0] ^= 1'b1;
          20: dut.u_wdt.u_at_close_q.rep_b_q[0] ^= 1'b1;
          21: dut.u_reset.u_reached_q.rep_c_q[0] ^= 1'b1;
          22: dut.u_boot_run_q.rep_c_q[0] ^= 1'b1;
          23: dut.u_quiet_q.rep_b_q[0] ^= 1'b1;
          default: dut.u_run_seen_q.rep_b_q[0] ^= 1'b1;
        endcase
        flip_now = 1;
      end
      upsets_done++;
    end
  end

  // ---------------------------------------------------------------------------
  // APB MASTER
  // ---------------------------------------------------------------------------
  int gap_max;  // idle cycles between transfers, drawn from 0 to gap_max

  task automatic apb_idle();
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'($urandom);
    apb.paddr = 20'($urandom);
    apb.pwdata = $urandom;
    apb.pstrb = 4'($urandom);
    apb.pprot = 3'($urandom);
  endtask

  // Starts at a falling edge and returns at the falling edge after completion
  task automatic apb_xfer(input bit write, input logic [19:0] addr, input word_t wdata,
                          input logic [3:0] strb, output word_t rdata, output bit slverr);
    bit done;
    bit to_window;
    int gap;
    // The body is forked so that Verilator builds it as a function of its own.
    // Inlined at every call, the transfers formed one coroutine that gcc took
    // many minutes to compile.
    fork
      begin
        to_window = (addr >= SM_ITCM_WINDOW) && (addr < SM_DTCM_WINDOW + 20'h1_0000);
        gap = $urandom_range(0, gap_max);
        repeat (gap) begin
          apb_idle();
          step();
        end
        apb.psel = 1'b1;
        apb.penable = 1'b0;
        apb.pwrite = write;
        apb.paddr = addr;
        apb.pwdata = wdata;
        apb.pstrb = write ? strb : 4'h0;
        apb.pprot = 3'($urandom);
        step();
        apb.penable = 1'b1;
        do begin
          @(posedge clk);
          done   = apb.pready;
          rdata  = apb.prdata;
          slverr = apb.pslverr;

          // A register access that waits is stopped here, because it would
          // otherwise hang until the cycle limit
          if (!done && rst_ni && !to_window) begin
            fail($sformatf("register access %h not ready in its access cycle", addr));
            ->stop_run;
          end
          step();
        end while (!done);
        apb.psel = 1'b0;
        apb.penable = 1'b0;
      end
    join
  endtask

  task automatic apb_read(input logic [19:0] addr, output word_t rdata);
    bit slverr;
    apb_xfer(0, addr, 0, 0, rdata, slverr);
  endtask

  task automatic apb_write(input logic [19:0] addr, input word_t wdata);
    word_t rdata;
    bit slverr;
    apb_xfer(1, addr, wdata, 4'hF, rdata, slverr);
  endtask

  task automatic apb_write_strb(input logic [19:0] addr, input word_t wdata,
                                input logic [3:0] strb);
    word_t rdata;
    bit slverr;
    apb_xfer(1, addr, wdata, strb, rdata, slverr);
  endtask

  task automatic read_reg(input logic [19:0] addr);
    word_t rdata;
    apb_read(addr, rdata);
  endtask

  function automatic logic [19:0] counter_addr(input int unit, input int cls);
    return SM_COUNTERS + 20'(16 * unit + 4 * cls);
  endfunction

  logic [19:0] register_list[$] = '{
      SM_ID,
      SM_STATUS,
      SM_COMMAND,
      SM_FATAL_CAUSE,
      SM_DRAIN_LIMIT,
      SM_WDT_OPEN,
      SM_WDT_CLOSE,
      SM_WDT_CTRL,
      SM_WDT_KICK,
      SM_WDT_COUNT,
      SM_LOG_COUNT,
      SM_LOG_LOST,
      SM_LOG_POP,
      SM_LOG_INFO,
      SM_LOG_ADDR,
      SM_LOG_STAMP_LO,
      SM_LOG_STAMP_HI
  };

  // Every register and counter, then the log read out and popped
  task automatic dump_all();
    foreach (register_list[i]) read_reg(register_list[i]);
    for (int u = 0; u < NUM_UNITS; u++) begin
      for (int k = 0; k < NUM_CLASSES; k++) read_reg(counter_addr(u, k));
    end
    for (int i = 0; i < SM_LOG_DEPTH + 2; i++) begin
      read_reg(SM_LOG_INFO);
      read_reg(SM_LOG_ADDR);
      read_reg(SM_LOG_STAMP_LO);
      read_reg(SM_LOG_STAMP_HI);
      apb_write(SM_LOG_POP, $urandom);
    end
    read_reg(SM_LOG_COUNT);
    read_reg(SM_LOG_LOST);
  endtask

  task automatic command(input logic [1:0] cmd);
    apb_write(SM_COMMAND, {SM_COMMAND_KEY, 14'b0, cmd});
  endtask

  task automatic system_reset(input bit boot, input int init);
    rst_ni = 1'b0;
    boot_run = boot;
    init_delay = init;
    apb_idle();
    step($urandom_range(2, 4));
    rst_ni = 1'b1;
  endtask

  // Starts the setup phase so that the access falls in the cycle where the
  // watchdog count equals target
  task automatic kick_at(input word_t target, input word_t key);
    word_t rdata;
    bit slverr;
    int saved_gap;
    while (m_count + 1 != target) step();
    saved_gap = gap_max;
    gap_max   = 0;
    apb_xfer(1, SM_WDT_KICK, key, 4'hF, rdata, slverr);
    gap_max = saved_gap;
  endtask

  task automatic wait_idle_sequence(input int limit);
    int waited;
    waited = 0;
    while (m_seq != SEQ_IDLE && waited < limit) begin
      step();
      waited++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_apb_registers();
    word_t rdata;
    bit slverr;
    logic [19:0] unmapped[$] = '{
        20'h0_0014,
        20'h0_0018,
        20'h0_001C,
        20'h0_0034,
        20'h0_0060,
        20'h0_00FC,
        20'h0_0190,
        20'h0_01F0,
        20'h0_0102,
        20'h0_0101,
        20'h0_0200,
        20'h3_FFFC,
        20'h6_0000,
        20'hF_FFFC,
        20'h0_0006
    };
    system_reset(0, 30);
    foreach (register_list[i]) read_reg(register_list[i]);

    // Read-write registers
    for (int i = 0; i < 6; i++) begin
      apb_write(SM_DRAIN_LIMIT, $urandom);
      read_reg(SM_DRAIN_LIMIT);
      apb_write(SM_WDT_OPEN, $urandom);
      read_reg(SM_WDT_OPEN);
      apb_write(SM_WDT_CLOSE, $urandom);
      read_reg(SM_WDT_CLOSE);
      apb_write(SM_WDT_CTRL, $urandom & 32'hFFFF_FFFE);
      read_reg(SM_WDT_CTRL);
    end
    apb_write(SM_DRAIN_LIMIT, SM_DRAIN_LIMIT_RESET);

    // Error responses
    foreach (unmapped[i]) begin
      apb_xfer(0, unmapped[i], 0, 0, rdata, slverr);
      apb_xfer(1, unmapped[i], $urandom, 4'hF, rdata, slverr);
    end
    for (int i = 0; i < 20; i++) begin
      logic [19:0] addr;
      addr = 20'($urandom) & 20'h3_FFFF;
      apb_xfer(0, addr, 0, 0, rdata, slverr);
    end
    foreach (register_list[i]) begin
      apb_write(register_list[i], (register_list[i] == SM_WDT_CTRL) ? $urandom & ~32'h1 : $urandom);
    end
    for (int u = 0; u < NUM_UNITS; u++) apb_write(counter_addr(u, $urandom_range(0, 3)), $urandom);
    apb_write_strb(SM_DRAIN_LIMIT, $urandom, 4'h7);
    apb_write_strb(SM_WDT_OPEN, $urandom, 4'h0);
    apb_write_strb(SM_COMMAND, {SM_COMMAND_KEY, 14'b0, SM_CMD_RUN}, 4'hE);
    apb_write(SM_COMMAND, {16'h5A3C, 14'b0, SM_CMD_RUN});
    apb_write(SM_COMMAND, {SM_COMMAND_KEY, 14'b0, 2'd0});
    apb_write(SM_COMMAND, {SM_COMMAND_KEY, 14'b0, 2'd3});
    apb_write(SM_COMMAND, {SM_COMMAND_KEY, 14'h0100, SM_CMD_RUN});
    apb_write(SM_WDT_KICK, SM_WDT_KEY);
    apb_write(SM_LOG_POP, 0);
    read_reg(SM_STATUS);

    // Watchdog lock, with a window wide enough to never fire
    apb_write(SM_WDT_OPEN, 0);
    apb_write(SM_WDT_CLOSE, 32'hFFFF_FFF0);
    apb_write(SM_WDT_CTRL, 32'h1);
    apb_write(SM_WDT_OPEN, 5);
    apb_write(SM_WDT_CLOSE, 7);
    apb_write(SM_WDT_CTRL, 0);
    apb_write(SM_WDT_KICK, SM_WDT_KEY ^ 32'h100);
    apb_write(SM_WDT_KICK, SM_WDT_KEY);
    read_reg(SM_WDT_COUNT);
    read_reg(SM_STATUS);

    // Run and a controlled reset
    step(40);
    command(SM_CMD_RUN);
    read_reg(SM_STATUS);
    command(SM_CMD_RESET);
    command(SM_CMD_RESET);
    wait_idle_sequence(100);
    dump_all();
    if (apb_errors < 60) fail($sformatf("only %0d error responses", apb_errors));
  endtask

  task automatic test_counters_saturate();
    system_reset(1, 10);
    step(15);
    flood_unit = UNIT_LSU;
    flood_class = ERR_CORRECTED;
    flood_on = 1;
    for (int i = 0; i < 80; i++) begin
      read_reg(counter_addr(UNIT_LSU, ERR_CORRECTED));
      read_reg(SM_LOG_LOST);
      step(30);
    end
    flood_on = 0;
    step(3);
    flood_unit = UNIT_CHECKPOINT;
    flood_class = ERR_BUS;
    flood_on = 1;
    step(2500);
    flood_on = 0;
    report_permille = 30;
    flag_permille = 20;
    step(300);
    report_permille = 0;
    flag_permille   = 0;
    step(3);
    dump_all();
    if (m_counter[UNIT_LSU][ERR_CORRECTED] != COUNTER_MAX)
      fail("flooded counter did not reach saturation");
  endtask

  task automatic test_log_full();
    system_reset(1, 5);
    step(10);

    // Fill the log one event at a time
    for (int i = 0; i < SM_LOG_DEPTH + 4; i++) begin
      one_shot_event = random_event();
      one_shot_unit = $urandom_range(0, NUM_UNITS - 1);
      one_shot_slot = $urandom_range(0, EVENT_SLOTS - 1);
      one_shot = 1;
      step($urandom_range(1, 4));
      read_reg(SM_LOG_COUNT);
    end
    read_reg(SM_LOG_LOST);

    // A pop in the cycle a new event meets the full log
    for (int i = 0; i < 6; i++) begin
      word_t rdata;
      bit slverr;
      step(3);
      one_shot_event = random_event();
      one_shot_unit = $urandom_range(0, NUM_UNITS - 1);
      one_shot_slot = $urandom_range(0, EVENT_SLOTS - 1);
      one_shot = 1;
      gap_max = 0;
      apb_xfer(1, SM_LOG_POP, 0, 4'hF, rdata, slverr);
      read_reg(SM_LOG_COUNT);
      read_reg(SM_LOG_LOST);
      read_reg(SM_LOG_INFO);
    end

    // Two events with one entry free
    apb_write(SM_LOG_POP, 0);
    step(2);
    one_shot_event = random_event();
    one_shot_unit = 2;
    one_shot_slot = 0;
    one_shot = 1;
    step();
    one_shot_event = random_event();
    one_shot_unit = 5;
    one_shot_slot = 1;
    one_shot = 1;
    step(3);
    read_reg(SM_LOG_COUNT);
    read_reg(SM_LOG_LOST);

    // Random traffic with pops
    gap_max = 3;
    report_permille = 8;
    flag_permille = 5;
    for (int i = 0; i < 200; i++) begin
      if ($urandom_range(0, 2) == 0) apb_write(SM_LOG_POP, $urandom);
      else read_reg(register_list[$urandom_range(10, 16)]);
    end
    report_permille = 0;
    flag_permille   = 0;
    step(3);
    dump_all();
  endtask

  task automatic test_all_sources();
    system_reset(1, 5);
    step(10);
    fatal_allowed = 1;
    for (int i = 0; i < 4; i++) begin
      burst_all = 1;
      step($urandom_range(1, 3));
      read_reg(SM_LOG_COUNT);
      read_reg(SM_LOG_LOST);
      read_reg(SM_FATAL_CAUSE);
      read_reg(SM_STATUS);
    end
    step(3);
    dump_all();
    if (events_driven < 4 * 36) fail($sformatf("only %0d events driven", events_driven));
  endtask

  task automatic test_fatal();
    system_reset(1, 20);
    step(40);
    report_permille = 5;
    flag_permille   = 5;
    step(200);
    read_reg(SM_STATUS);
    fatal_allowed = 1;
    one_shot_event = random_event();
    one_shot_event.err_class = ERR_FATAL;
    one_shot_unit = $urandom_range(0, NUM_UNITS - 1);
    one_shot_slot = $urandom_range(0, EVENT_SLOTS - 1);
    one_shot = 1;
    #2;
    if (fatal) fail("fatal_o high in the cycle of the report");
    step();
    #2;
    if (!fatal) fail("fatal_o low one cycle after the report");
    step();
    read_reg(SM_STATUS);
    read_reg(SM_FATAL_CAUSE);
    command(SM_CMD_RUN);
    read_reg(SM_STATUS);
    apb_write(SM_DRAIN_LIMIT, 77);
    read_reg(SM_DRAIN_LIMIT);
    step(100);
    read_reg(SM_LOG_LOST);

    // A one-cycle system reset clears the fatal state, the log and LOG_LOST
    reset_with_held_access(1);
    read_reg(SM_STATUS);
    read_reg(SM_FATAL_CAUSE);
    step(100);
    report_permille = 0;
    flag_permille   = 0;
    step(3);
    dump_all();
  endtask

  // Fatal class in slots without valid, beside valid traffic that carries none
  task automatic test_invalid_noise();
    system_reset(1, 5);
    step(10);
    noise_payload   = 1;
    report_permille = 20;
    flag_permille   = 5;
    fatal_allowed   = 0;
    for (int i = 0; i < 150; i++) begin
      if ($urandom_range(0, 3) == 0) apb_write(SM_LOG_POP, $urandom);
      else read_reg(register_list[$urandom_range(0, register_list.size()-1)]);
    end
    report_permille = 0;
    flag_permille   = 0;
    step(3);
    noise_payload = 0;
    read_reg(SM_STATUS);
    read_reg(SM_FATAL_CAUSE);
    if (fatal !== 1'b0 || m_fatal) fail("fatal raised by slots without valid");
    dump_all();
  endtask

  task automatic wdt_setup(input word_t open, input word_t close, input bit reset_action);
    apb_write(SM_WDT_OPEN, open);
    apb_write(SM_WDT_CLOSE, close);
    apb_write(SM_WDT_CTRL, {30'b0, reset_action, 1'b1});
  endtask

  task automatic test_wdt_in_window();
    system_reset(1, 10);
    step(20);
    wdt_setup(20, 60, 0);
    kick_at(20, SM_WDT_KEY);
    kick_at(60, SM_WDT_KEY);
    for (int i = 0; i < 20; i++) kick_at($urandom_range(20, 60), SM_WDT_KEY);
    kick_at(30, SM_WDT_KEY ^ 1);
    read_reg(SM_WDT_COUNT);
    kick_at(45, SM_WDT_KEY);
    read_reg(SM_STATUS);
    if (m_fatal || wdt_faults != 0) fail("in-window kicks gave a fault");
    dump_all();
  endtask

  task automatic test_wdt_fatal(input bit early);
    system_reset(1, 10);
    step(20);
    wdt_setup(20, 50, 0);
    kick_at(35, SM_WDT_KEY);
    if (early) kick_at(19, SM_WDT_KEY);
    else step(60);
    step(2);
    if (!m_fatal || wdt_faults != 1) fail("watchdog fault missing");
    read_reg(SM_STATUS);
    read_reg(SM_FATAL_CAUSE);
    read_reg(SM_WDT_COUNT);
    step(200);
    apb_write(SM_WDT_KICK, SM_WDT_KEY);
    read_reg(SM_WDT_COUNT);
    step(3);
    dump_all();
  endtask

  task automatic test_wdt_reset();
    system_reset(1, 10);
    step(20);
    idle_mode  = 1;
    idle_delay = 6;
    wdt_setup(10, 40, 1);

    // Late, then early, then in the cycle the window closes
    step(50);
    read_reg(SM_STATUS);
    wait_idle_sequence(100);
    kick_at(5, SM_WDT_KEY);
    wait_idle_sequence(100);
    kick_at(40, SM_WDT_KEY);
    read_reg(SM_STATUS);

    // A fault while a controlled reset is running
    idle_delay = 70;
    kick_at(3, SM_WDT_KEY);
    step(60);
    read_reg(SM_STATUS);
    wait_idle_sequence(200);
    read_reg(SM_FATAL_CAUSE);
    if (m_fatal) fail("watchdog with reset action raised fatal");
    if (wdt_faults < 4) fail($sformatf("only %0d watchdog faults", wdt_faults));
    kick_at(20, SM_WDT_KEY);
    dump_all();
  endtask

  task automatic test_ctrl_reset(input int mode);
    system_reset(1, 10);
    step(20);
    report_permille = 3;
    idle_mode = (mode == 0) ? 0 : (mode == 1) ? 1 : 2;
    idle_delay = 37;
    if (mode == 2) apb_write(SM_DRAIN_LIMIT, 50);
    for (int i = 0; i < 3; i++) begin
      command(SM_CMD_RESET);
      read_reg(SM_STATUS);
      command(SM_CMD_RUN);
      command(SM_CMD_RESET);
      if (mode == 1) apb_write(SM_DRAIN_LIMIT, 1000 + $urandom_range(0, 100));
      wait_idle_sequence(200);
      read_reg(SM_STATUS);
      step($urandom_range(0, 5));
    end
    if (mode == 2) begin
      if (!m_fatal || !m_cause[17]) fail("drain time-out not fatal");
      if (m_seq != SEQ_HALT) fail("sequence left the halt state");
    end else if (ctrl_resets < 3) begin
      fail($sformatf("%0d reset pulses for three commands", ctrl_resets));
    end
    report_permille = 0;
    step(3);
    dump_all();
  endtask

  task automatic test_run_control(input bit boot);
    system_reset(boot, 60);
    step(10);
    read_reg(SM_STATUS);
    step(80);
    if (!boot) begin
      if (safety.core_run) fail("core runs without RUN");
      command(SM_CMD_RUN);
    end
    step(10);
    read_reg(SM_STATUS);
    if (!safety.core_run) fail("core held after release");

    // RUN before initialization ends
    system_reset(boot, 60);
    step(5);
    if (!boot) command(SM_CMD_RUN);
    step(80);
    if (!safety.core_run) fail("core held after initialization");
    idle_mode  = 1;
    idle_delay = 3;
    command(SM_CMD_RESET);
    wait_idle_sequence(100);
    step(2);
    if (!safety.core_run) fail("core held after a controlled reset");
    dump_all();
  endtask

  task automatic window_access(input bit write, input int target, input int word,
                               input logic [3:0] strb, input bit misalign);
    word_t rdata;
    bit slverr;
    logic [19:0] addr;
    addr = (target == 0 ? SM_ITCM_WINDOW : SM_DTCM_WINDOW) + 20'(word * 4);
    if (misalign) addr = addr + 20'($urandom_range(1, 3));
    apb_xfer(write, addr, $urandom, strb, rdata, slverr);
  endtask

  task automatic test_window();
    system_reset(0, 300);
    step(5);
    window_access(0, 0, 10, 0, 0);
    window_access(1, 1, 10, 4'hF, 0);
    step(300);
    for (int i = 0; i < 30; i++) tcm_poison[$urandom_range(0, 1)][$urandom_range(0, 63)] = 1;
    for (int i = 0; i < 400; i++) begin
      int kind;
      gnt_percent = $urandom_range(20, 100);
      gap_max = $urandom_range(0, 2) == 0 ? 0 : 3;
      kind = $urandom_range(0, 19);
      case (kind)
        0:
        window_access(1, $urandom_range(0, 1), $urandom_range(0, 63), 4'($urandom_range(0, 14)), 0);
        1:
        window_access($urandom_range(0, 1), $urandom_range(0, 1), $urandom_range(0, 63), 4'hF, 1);
        2: read_reg(SM_STATUS);
        3: window_access(1, $urandom_range(0, 1), $urandom_range(0, TCM_WORDS - 1), 4'hF, 0);
        default:
        window_access($urandom_range(0, 1), $urandom_range(0, 1), $urandom_range(0, 63), 4'hF, 0);
      endcase
    end

    // Watchdog faults with action controlled reset while window transfers
    // wait for their grants, which leaves the held core held. The window is
    // refused while stores_idle is low, so more transfers are needed.
    idle_mode = 3;
    quiet_mode = 3;
    wdt_setup(0, 25, 1);
    for (int i = 0; i < 150; i++) begin
      gnt_percent = 4;
      window_access($urandom_range(0, 1), $urandom_range(0, 1), $urandom_range(0, 63), 4'hF, 0);
    end
    if (wdt_faults < 20) fail($sformatf("only %0d watchdog faults beside the window", wdt_faults));

    command(SM_CMD_RUN);
    window_access(0, 0, 3, 0, 0);
    window_access(1, 1, 3, 4'hF, 0);
    if (window_reads < 100 || window_writes < 50 || window_read_errors == 0) begin
      fail($sformatf(
           "window traffic too thin: %0d reads, %0d writes, %0d read errors",
           window_reads,
           window_writes,
           window_read_errors
           ));
    end
    dump_all();
  endtask

  // Window writes back to back from the fatal error on, first with the core
  // quiet at once, then quiet only one cycle in three, then never and again
  // for good. The model refuses every access until the core has been quiet
  // for two cycles.
  task automatic test_window_drain();
    int refused;
    int accepted;
    int first_accept;
    system_reset(1, 10);
    step(40);
    idle_mode = 0;
    quiet_mode = 0;
    for (int round = 0; round < 3; round++) begin
      if (round > 0) begin
        system_reset(1, 10);
        step(40);
        quiet_mode = (round == 1) ? 1 : 2;
      end
      gap_max = 0;
      gnt_percent = 100;
      step($urandom_range(0, 3));
      report_next(UNIT_CHECKPOINT, ERR_FATAL);
      fatal_allowed = 1;
      refused = apb_errors;
      accepted = window_writes;
      first_accept = 0;
      for (int i = 0; i < 12; i++) begin
        window_access(1, 1, i, 4'hF, 0);
        if (first_accept == 0 && window_writes > accepted) first_accept = i + 1;
      end
      if (round == 0 && (apb_errors == refused || first_accept == 0)) begin
        fail($sformatf("quiet core after fatal: %0d refused, first accepted write %0d",
                       apb_errors - refused, first_accept));
      end
      if (round > 0 && window_writes != accepted) begin
        fail($sformatf("%0d window writes accepted with the core never quiet for two cycles",
                       window_writes - accepted));
      end
      if (round == 2) begin
        quiet_mode = 0;
        accepted = window_writes;
        for (int i = 0; i < 4; i++) window_access(1, 1, i, 4'hF, 0);
        if (window_writes == accepted) fail("window still refused with the core quiet for good");
      end
    end
    window_access(0, 1, 3, 4'hF, 0);
    dump_all();
  endtask

  // The strap rises while an accepted ITCM window write waits for its grant,
  // and the core must stay held until the write is answered
  task automatic test_window_strap();
    int released_waits;
    system_reset(0, 10);
    step(40);
    idle_mode = 0;
    quiet_mode = 0;
    gap_max = 0;
    for (int delay = 0; delay < 4; delay++) begin
      gnt_percent = 0;
      released_waits = 0;
      fork
        window_access(1, 0, 8 + delay, 4'hF, 0);
        begin
          wait (itcm_window.req);
          step(delay);
          boot_run = 1'b1;
          repeat (6) begin
            step();
            if (safety.core_run && itcm_window.req) released_waits++;
          end
          gnt_percent = 100;
        end
      join
      if (released_waits != 0) begin
        fail($sformatf(
             "strap raised %0d cycles into the wait: core_run high in %0d cycles of a waiting window request",
             delay,
             released_waits
             ));
      end
      boot_run = 1'b0;
      step(5);
    end
    dump_all();
  endtask

  // Report of one unit and class in the next cycle
  task automatic report_next(input int unit, input int cls);
    one_shot_event = random_event();
    one_shot_event.unit = unit_e'(unit);
    one_shot_event.err_class = err_class_e'(cls);
    one_shot_unit = $urandom_range(0, NUM_UNITS - 1);
    one_shot_slot = $urandom_range(0, EVENT_SLOTS - 1);
    one_shot = 1;
  endtask

  task automatic test_meetings();
    system_reset(1, 10);
    step(20);
    gap_max = 0;
    idle_mode = 1;
    idle_delay = 10;

    // Counter write in the cycle an event reaches that counter
    for (int i = 0; i < 4; i++) begin
      int unit;
      int cls;
      unit = $urandom_range(0, NUM_UNITS - 1);
      cls  = $urandom_range(0, 1);
      fork
        apb_write(counter_addr(unit, cls), $urandom);
        begin
          step();
          report_next(unit, cls);
        end
      join
      step(3);
      read_reg(counter_addr(unit, cls));
    end

    // Pop of an empty log in the cycle an event is written
    while (m_log.size() > 0) apb_write(SM_LOG_POP, 0);
    step(3);
    report_next(UNIT_EXECUTE, ERR_ROLLED_BACK);
    apb_write(SM_LOG_POP, 0);
    read_reg(SM_LOG_COUNT);
    read_reg(SM_LOG_INFO);

    // Kick where the window closes while WDT_OPEN lies above WDT_CLOSE
    wdt_setup(50, 30, 1);
    kick_at(30, SM_WDT_KEY);
    if (wdt_faults != 1) fail("kick at WDT_CLOSE below WDT_OPEN was not early");
    wait_idle_sequence(100);

    // Late fault in the cycle a reset command completes
    while (m_count + 1 != 30) step();
    command(SM_CMD_RESET);
    if (wdt_faults != 2) fail("late fault missing");
    read_reg(SM_STATUS);
    wait_idle_sequence(100);
    read_reg(SM_STATUS);

    // Fatal report while a controlled reset drains
    idle_delay = 20;
    while (m_count + 1 != 25) step();
    command(SM_CMD_RESET);
    step(5);
    fatal_allowed = 1;
    report_next(UNIT_CHECKPOINT, ERR_FATAL);
    wait_idle_sequence(100);
    read_reg(SM_STATUS);
    read_reg(SM_FATAL_CAUSE);
    if (!m_fatal || ctrl_resets < 3) fail("fatal during a controlled reset stopped the sequence");

    // Drain limit written below the current drain cycle
    wait_idle_sequence(100);
    idle_mode = 2;
    apb_write(SM_DRAIN_LIMIT, SM_DRAIN_LIMIT_RESET);
    if (m_seq == SEQ_IDLE) command(SM_CMD_RESET);
    step(30);
    apb_write(SM_DRAIN_LIMIT, 10);
    step(2);
    if (m_seq != SEQ_HALT || drain_timeouts != 1) fail("lowered drain limit did not time out");
    read_reg(SM_STATUS);
    read_reg(SM_FATAL_CAUSE);
    dump_all();
  endtask

  // Random register, command, watchdog and window traffic
  task automatic random_traffic(input int transfers);
    for (int i = 0; i < transfers; i++) begin
      int kind;
      gap_max = $urandom_range(0, 3);
      gnt_percent = $urandom_range(30, 100);
      kind = $urandom_range(0, 29);
      case (kind)
        0: command(SM_CMD_RUN);
        1: if ($urandom_range(0, 3) == 0) command(SM_CMD_RESET);
        2: apb_write(SM_LOG_POP, $urandom);
        3: begin
          if (m_ctrl[0] && !m_stopped && m_count + 1 >= m_open && m_count + 2 <= m_close) begin
            kick_at(m_count + 2, SM_WDT_KEY);
          end
        end
        4: apb_write(SM_DRAIN_LIMIT, $urandom_range(20, 200));
        5:
        window_access($urandom_range(0, 1), $urandom_range(0, 1), $urandom_range(0, 31), 4'hF, 0);
        6: apb_write(20'($urandom) & 20'h0_01FC, $urandom);
        7: read_reg(20'($urandom) & 20'h0_01FC);
        8: if (!m_ctrl[0]) wdt_setup($urandom_range(0, 40), $urandom_range(60, 200), 1'($urandom));
        default: read_reg(register_list[$urandom_range(0, register_list.size()-1)]);
      endcase
    end
  endtask

  task automatic test_replica_upsets();
    system_reset(1, 20);
    step(25);
    report_permille = 10;
    flag_permille = 10;
    fatal_allowed = 0;
    idle_mode = 3;
    flip_permille = 100;
    apb_write(SM_DRAIN_LIMIT, 100);
    wdt_setup(0, 400, 1);
    random_traffic(2500);
    flip_permille   = 0;
    report_permille = 0;
    flag_permille   = 0;
    step(5);
    dump_all();
    if (upsets_done < 500) fail($sformatf("only %0d upsets", upsets_done));
  endtask

  // System reset of the given length with a register read held across it
  // Upsets of the flag register and of the unit, no other event source. Each
  // upset must be one ERR_CORRECTED event of UNIT_SAFETY and nothing else.
  task automatic test_flag_upsets();
    word_t value;
    system_reset(1, 20);
    step(25);
    report_permille = 0;
    flag_permille = 0;
    fatal_allowed = 0;
    idle_mode = 3;
    flip_permille = 150;
    flag_flip_percent = 50;
    apb_write(SM_DRAIN_LIMIT, 100);
    random_traffic(1500);
    flip_permille = 0;
    step(5);
    for (int u = 0; u < NUM_UNITS; u++) begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        int expected;
        expected = (k == ERR_CORRECTED) ? ((u == UNIT_SAFETY) ? upsets_done : 0) : m_counter[u][k];
        apb_read(counter_addr(u, k), value);
        if (value != word_t'(expected))
          fail($sformatf(
               "COUNTER(%0d, %0d) reads %0d after %0d upsets, expected %0d",
               u,
               k,
               value,
               upsets_done,
               expected
               ));
      end
    end
    dump_all();
    if (flag_upsets_done < 100 || upsets_done - flag_upsets_done < 100)
      fail($sformatf("only %0d flag register upsets of %0d", flag_upsets_done, upsets_done));
  endtask

  task automatic reset_with_held_access(input int length);
    bit ready;
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = register_list[$urandom_range(0, register_list.size()-1)];
    apb.pstrb = 4'h0;
    step();
    apb.penable = 1'b1;
    rst_ni = 1'b0;
    boot_run = 1'($urandom);
    init_delay = $urandom_range(0, 100);
    step(length);
    rst_ni = 1'b1;
    do begin
      @(posedge clk);
      ready = apb.pready;
      step();
    end while (!ready);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
  endtask

  task automatic test_random_mix();
    system_reset(1'($urandom), $urandom_range(0, 100));
    step(10);
    report_permille = $urandom_range(2, 30);
    flag_permille = $urandom_range(0, 20);
    fatal_allowed = $urandom_range(0, 3) == 0;
    idle_mode = 3;
    quiet_mode = 3;
    for (int round = 0; round < 4; round++) begin
      random_traffic(400);

      // System reset in mid-traffic, with an access held across it. The
      // first one lasts a single cycle.
      reset_with_held_access((round == 0) ? 1 : $urandom_range(2, 5));
    end
    random_traffic(300);
    report_permille = 0;
    flag_permille   = 0;
    step(3);
    dump_all();
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  // Counters, lost events and entries written account for every event
  // since the last reset, unless a count saturated
  task automatic check_accounting();
    longint unsigned counted;
    bit saturated;
    counted   = 0;
    saturated = m_lost >= 64'hFFFF_FFFF;
    foreach (m_counter[u, k]) begin
      counted += m_counter[u][k];
      if (m_counter[u][k] == COUNTER_MAX) saturated = 1;
    end
    if (!saturated && counted + m_pending.size() != events_driven) begin
      fail($sformatf("counters hold %0d of %0d events", counted + m_pending.size(), events_driven));
    end
    if (m_lost + m_logged + m_pending.size() != events_driven) begin
      fail($sformatf("%0d logged and %0d lost of %0d events", m_logged, m_lost, events_driven));
    end
  endtask

  // A register access that waits ends the run from this process, which keeps
  // the final accounting out of the code of every transfer
  event stop_run;

  always @(stop_run) finish_run();

  task automatic finish_run();
    check_accounting();
    $display(
        "%s seed %0d: %0d cycles, %0d transfers, %0d error responses, %0d events, %0d log lost",
        test_name, seed, cycle, apb_done, apb_errors, events_driven, m_lost);
    $display("  %0d window reads (%0d uncorrectable), %0d window writes, %0d watchdog faults",
             window_reads, window_read_errors, window_writes, wdt_faults);
    $display("  %0d reset pulses, %0d drain time-outs, %0d rejected commands, %0d replica upsets",
             ctrl_resets, drain_timeouts, cmd_rejected, upsets_done);
    $display("  %0d of them in the flag register", flag_upsets_done);
    if (errors == 0 && apb_done > 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_mix";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    rst_ni = 1'b0;
    boot_run = 1'b0;
    time_q = {$urandom, $urandom};
    report_permille = 0;
    flag_permille = 0;
    fatal_allowed = 0;
    flood_on = 0;
    burst_all = 0;
    one_shot = 0;
    noise_payload = 0;
    init_delay = 10;
    idle_mode = 0;
    idle_delay = 0;
    quiet_mode = 0;
    gnt_percent = 60;
    gap_max = 2;
    flip_permille = 0;
    flag_flip_percent = 0;
    m_reset_seen = 0;
    apb_idle();
    step(2);
    case (test_name)
      "apb_back_to_back": begin
        gap_max = 0;
        test_apb_registers();
      end
      "apb_gaps": begin
        gap_max = 4;
        test_apb_registers();
      end
      "counters_saturate": test_counters_saturate();
      "log_full": test_log_full();
      "all_sources": test_all_sources();
      "fatal": test_fatal();
      "invalid_noise": test_invalid_noise();
      "wdt_in_window": test_wdt_in_window();
      "wdt_early": test_wdt_fatal(1);
      "wdt_late": test_wdt_fatal(0);
      "wdt_reset": test_wdt_reset();
      "reset_idle_early": test_ctrl_reset(0);
      "reset_idle_late": test_ctrl_reset(1);
      "reset_idle_never": test_ctrl_reset(2);
      "run_boot_low": test_run_control(0);
      "run_boot_high": test_run_control(1);
      "window": test_window();
      "window_drain": test_window_drain();
      "window_strap": test_window_strap();
      "replica_upsets": test_replica_upsets();
      "flag_upsets": test_flag_upsets();
      "meetings": test_meetings();
      "random_mix": test_random_mix();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    step(5);
    finish_run();
  end

endmodule
