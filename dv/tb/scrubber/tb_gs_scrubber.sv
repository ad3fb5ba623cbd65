// Scrubber testbench with TCM owner models, a load window master and a slot model.
module tb_gs_scrubber;
  import gs_pkg::*;

  localparam int unsigned NUM_TCMS = 2;
  localparam int unsigned ITCM = 0;
  localparam int unsigned DTCM = 1;
  localparam longint INIT_CYCLES = longint'(TCM_WORDS);
  localparam longint SCRUB_WINDOW = 16;
  localparam longint REVISIT_LIMIT = 64'd1 << 19;  // requirement
  localparam longint REVISIT_BOUND = 64'd393231;  // longest revisit interval of the specification
  localparam longint PASS_CYCLES = INIT_CYCLES * SCRUB_WINDOW;
  localparam int unsigned WINDOW_WAIT_LIMIT = 27;  // longest window wait of the specification
  localparam int unsigned UNCORR_ENTRIES = 4;
  localparam longint READ_LATENCY = 2;

  // The models update their own state with blocking assignments at the clock
  // edge, and everything the DUT samples is driven by nonblocking ones.
  /* verilator lint_off BLKSEQ */

  typedef struct {
    bit        valid;
    tcm_addr_t addr;
  } listed_t;

  typedef struct {
    longint     cycle;
    err_class_e err_class;
    word_t      addr;
  } expected_event_t;

  typedef struct {
    longint cycle;
    word_t  data;
    bit     err;
  } expected_read_t;

  typedef struct {
    bit    clean;
    bit    single;
    bit    double;
    code_t code;    // corrected
  } decoded_t;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_ni;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  gs_scrub_if itcm_scrub ();
  gs_scrub_if dtcm_scrub ();
  gs_window_if itcm_window ();
  gs_window_if dtcm_window ();

  unit_events_t event_o;
  logic         tmr_err_o;

  gs_scrubber dut (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .itcm_scrub (itcm_scrub),
      .dtcm_scrub (dtcm_scrub),
      .itcm_window(itcm_window),
      .dtcm_window(dtcm_window),
      .event_o    (event_o),
      .tmr_err_o  (tmr_err_o)
  );

  // ---------------------------------------------------------------------------
  // PORT SIGNALS BY TCM
  // ---------------------------------------------------------------------------
  logic      req           [NUM_TCMS];
  logic      we            [NUM_TCMS];
  logic      window_slot   [NUM_TCMS];
  tcm_addr_t addr          [NUM_TCMS];
  code_t     wdata         [NUM_TCMS];
  logic      init_done     [NUM_TCMS];
  logic      gnt           [NUM_TCMS];
  code_t     rdata_q       [NUM_TCMS];

  logic      win_req_q     [NUM_TCMS];
  logic      win_we_q      [NUM_TCMS];
  tcm_addr_t win_addr_q    [NUM_TCMS];
  word_t     win_wdata_q   [NUM_TCMS];
  logic      win_gnt       [NUM_TCMS];
  logic      win_rvalid    [NUM_TCMS];
  word_t     win_rdata     [NUM_TCMS];
  logic      win_rerr      [NUM_TCMS];
  logic      win_init      [NUM_TCMS];

  logic      itcm_refuse_q;
  int        dtcm_waited_q;
  int        dtcm_target_q;

  assign req[ITCM]         = itcm_scrub.req;
  assign we[ITCM]          = itcm_scrub.we;
  assign window_slot[ITCM] = itcm_scrub.window;
  assign addr[ITCM]        = itcm_scrub.addr;
  assign wdata[ITCM]       = itcm_scrub.wdata;
  assign init_done[ITCM]   = itcm_scrub.init_done;
  assign req[DTCM]         = dtcm_scrub.req;
  assign we[DTCM]          = dtcm_scrub.we;
  assign window_slot[DTCM] = dtcm_scrub.window;
  assign addr[DTCM]        = dtcm_scrub.addr;
  assign wdata[DTCM]       = dtcm_scrub.wdata;
  assign init_done[DTCM]   = dtcm_scrub.init_done;

  // Owners grant every request during initialization. Afterwards the ITCM
  // owner refuses in the first cycle after a redirect, and the DTCM owner
  // grants once the request has waited its drawn number of cycles.
  assign gnt[ITCM]         = req[ITCM] && (!init_done[ITCM] || !itcm_refuse_q);
  assign gnt[DTCM]         = req[DTCM] && (!init_done[DTCM] || (dtcm_waited_q >= dtcm_target_q));

  assign itcm_scrub.gnt    = gnt[ITCM];
  assign itcm_scrub.rdata  = rdata_q[ITCM];
  assign dtcm_scrub.gnt    = gnt[DTCM];
  assign dtcm_scrub.rdata  = rdata_q[DTCM];

  assign itcm_window.req   = win_req_q[ITCM];
  assign itcm_window.we    = win_we_q[ITCM];
  assign itcm_window.addr  = win_addr_q[ITCM];
  assign itcm_window.wdata = win_wdata_q[ITCM];
  assign dtcm_window.req   = win_req_q[DTCM];
  assign dtcm_window.we    = win_we_q[DTCM];
  assign dtcm_window.addr  = win_addr_q[DTCM];
  assign dtcm_window.wdata = win_wdata_q[DTCM];

  assign win_gnt[ITCM]     = itcm_window.gnt;
  assign win_rvalid[ITCM]  = itcm_window.rvalid;
  assign win_rdata[ITCM]   = itcm_window.rdata;
  assign win_rerr[ITCM]    = itcm_window.rerr;
  assign win_init[ITCM]    = itcm_window.init_done;
  assign win_gnt[DTCM]     = dtcm_window.gnt;
  assign win_rvalid[DTCM]  = dtcm_window.rvalid;
  assign win_rdata[DTCM]   = dtcm_window.rdata;
  assign win_rerr[DTCM]    = dtcm_window.rerr;
  assign win_init[DTCM]    = dtcm_window.init_done;

  // ---------------------------------------------------------------------------
  // SEC-DED REFERENCE
  // ---------------------------------------------------------------------------
  logic [CHECK_W-1:0] column[CODE_W];

  initial begin
    for (int index = 0; index < CODE_W; index++) begin
      column[index] = (index < XLEN) ? secded_column(index) : CHECK_W'(1 << (index - XLEN));
    end
  end

  function automatic code_t encode(word_t data);
    logic [CHECK_W-1:0] check = '0;
    for (int index = 0; index < XLEN; index++) if (data[index]) check ^= column[index];
    return {check, data};
  endfunction

  function automatic decoded_t decode(code_t code);
    decoded_t result;
    logic [CHECK_W-1:0] syndrome = '0;
    for (int index = 0; index < CODE_W; index++) if (code[index]) syndrome ^= column[index];
    result.clean  = (syndrome == '0);
    result.single = 1'b0;
    result.double = 1'b0;
    result.code   = code;
    if (!result.clean) begin
      for (int index = 0; index < CODE_W; index++) begin
        if (column[index] == syndrome) begin
          result.single = 1'b1;
          result.code   = code ^ (code_t'(1) << index);
        end
      end
      result.double = !result.single;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // TEST SETTINGS
  // ---------------------------------------------------------------------------
  string test_name;
  int seed;
  string trace_name;
  int trace_fd;
  bit upsets_on;

  int itcm_refuse_pct;  // chance of a redirect cycle
  int itcm_refuse_run;  // longest run of refused cycles
  int dtcm_wait_max;
  bit dtcm_wait_always;  // every request waits the longest
  int owner_write_pct;  // fix write-backs and store drains in free cycles
  int window_pct;  // chance a window master starts a request
  int window_write_pct;
  int window_target_pct;  // window writes aimed at a pending write-back
  int flip_ahead_pm;  // single flips just ahead of the walk, per mille per cycle
  int double_ahead_pm;
  bit flip_every_read;  // a single flip two words ahead of every walk read
  bit same_index;  // flips land the same distance ahead of both walks
  bit check_share;  // no window traffic, so every grant counts against the share

  // ---------------------------------------------------------------------------
  // MEMORIES AND MODEL STATE
  // ---------------------------------------------------------------------------
  code_t mem[NUM_TCMS][TCM_WORDS];
  word_t golden[NUM_TCMS][TCM_WORDS];  // data last written by a store, the window or the zeroing
  longint last_read[NUM_TCMS][TCM_WORDS];
  longint cycle;
  int reset_cycles;
  int errors;

  // slot model
  tcm_addr_t m_walk_addr[NUM_TCMS];
  bit m_wb_valid[NUM_TCMS];
  tcm_addr_t m_wb_addr[NUM_TCMS];
  code_t m_wb_code[NUM_TCMS];
  int m_since[NUM_TCMS];
  listed_t m_listed[NUM_TCMS][UNCORR_ENTRIES];
  int m_listed_ptr[NUM_TCMS];
  bit exp_we[NUM_TCMS];
  tcm_addr_t exp_addr[NUM_TCMS];
  code_t exp_wdata[NUM_TCMS];
  bit walk_active[NUM_TCMS];
  int grants_in_window[NUM_TCMS];
  bit read_due[NUM_TCMS];
  tcm_addr_t read_due_addr[NUM_TCMS];
  code_t read_due_code[NUM_TCMS];
  expected_event_t exp_events[NUM_TCMS][$];
  expected_read_t exp_reads[NUM_TCMS][$];

  // DTCM owner record of the last scrub read
  bit seen_valid;
  bit seen_dirty;
  tcm_addr_t seen_addr;
  int refuse_run_q;
  int win_wait[NUM_TCMS];

  // measurements
  longint max_revisit[NUM_TCMS];
  int revisits[NUM_TCMS];
  int wraps[NUM_TCMS];
  int walk_reads[NUM_TCMS];
  int write_backs[NUM_TCMS];
  int owner_drops;
  int window_drops[NUM_TCMS];
  int cap_skips[NUM_TCMS];
  int fix_races;
  int corrected_events[NUM_TCMS];
  int uncorr_events[NUM_TCMS];
  int suppressed[NUM_TCMS];
  int same_cycle_reports;
  int window_reads[NUM_TCMS];
  int window_writes[NUM_TCMS];
  int window_rerrs;
  int window_fixed_reads;
  int refused_walks;
  int upsets_done;
  int upsets_seen;
  int events_at[word_t];

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic string tcm_name(int tcm);
    return (tcm == ITCM) ? "ITCM" : "DTCM";
  endfunction

  function automatic word_t byte_addr(int tcm, tcm_addr_t word);
    return ((tcm == ITCM) ? ITCM_BASE : DTCM_BASE) | {16'd0, word, 2'b00};
  endfunction

  function automatic void model_reset();
    cycle = 0;
    seen_valid = 0;
    seen_dirty = 0;
    seen_addr = '0;
    for (int tcm = 0; tcm < NUM_TCMS; tcm++) begin
      m_walk_addr[tcm] = '0;
      m_wb_valid[tcm] = 0;
      m_since[tcm] = 2;
      m_listed_ptr[tcm] = 0;
      foreach (m_listed[tcm][entry]) m_listed[tcm][entry].valid = 0;
      walk_active[tcm] = 0;
      grants_in_window[tcm] = 0;
      read_due[tcm] = 0;
      exp_events[tcm].delete();
      exp_reads[tcm].delete();
      foreach (last_read[tcm][word]) last_read[tcm][word] = -1;
      win_wait[tcm] = 0;
    end
  endfunction

  // Next walk request, decided in the last cycle before each scrub window
  function automatic void plan_slot(int tcm);
    if (m_wb_valid[tcm]) begin
      exp_we[tcm] = 1;
      exp_addr[tcm] = m_wb_addr[tcm];
      exp_wdata[tcm] = m_wb_code[tcm];
      m_wb_valid[tcm] = 0;
      m_since[tcm] = 0;
    end else begin
      exp_we[tcm] = 0;
      exp_addr[tcm] = m_walk_addr[tcm];
      exp_wdata[tcm] = ZERO_CODEWORD;
      m_walk_addr[tcm] = m_walk_addr[tcm] + 1'b1;
      if (m_since[tcm] < 2) m_since[tcm]++;
    end
  endfunction

  // Read data of a walk slot granted in the previous cycle
  function automatic void walk_result(int tcm, bit buffer_was_valid, bit window_write_same);
    decoded_t result = decode(read_due_code[tcm]);
    bit listed = 0;
    tcm_addr_t word = read_due_addr[tcm];
    foreach (m_listed[tcm][entry]) begin
      if (m_listed[tcm][entry].valid && m_listed[tcm][entry].addr == word) listed = 1;
    end
    if (result.single) begin
      exp_events[tcm].push_back('{cycle + 1, ERR_CORRECTED, byte_addr(tcm, word)});
      if (buffer_was_valid) begin
        fail($sformatf("%s walk read while a write-back is pending", tcm_name(tcm)));
      end else if (m_since[tcm] < 2) begin
        cap_skips[tcm]++;
      end else if (!window_write_same) begin
        m_wb_valid[tcm] = 1;
        m_wb_addr[tcm]  = word;
        m_wb_code[tcm]  = result.code;
      end
    end
    if (result.double && !listed) begin
      exp_events[tcm].push_back('{cycle + 1, (tcm == ITCM) ? ERR_FATAL : ERR_ROLLED_BACK,
                                byte_addr(tcm, word)});
      m_listed[tcm][m_listed_ptr[tcm]].valid = 1;
      m_listed[tcm][m_listed_ptr[tcm]].addr = word;
      m_listed_ptr[tcm] = (m_listed_ptr[tcm] + 1) % UNCORR_ENTRIES;
    end else if (result.double) begin
      suppressed[tcm]++;
    end else begin
      foreach (m_listed[tcm][entry]) begin
        if (m_listed[tcm][entry].addr == word) m_listed[tcm][entry].valid = 0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // ERROR INJECTION
  // ---------------------------------------------------------------------------
  function automatic void flip(int tcm, tcm_addr_t word, int bits);
    int first = $urandom_range(0, CODE_W - 1);
    int second = (first + $urandom_range(1, CODE_W - 1)) % CODE_W;
    decoded_t prior = decode(mem[tcm][word]);
    // Keep to one upset per word so that a flip never cancels a correction
    if (!prior.clean) return;
    mem[tcm][word][first] ^= 1'b1;
    if (bits == 2) mem[tcm][word][second] ^= 1'b1;
  endfunction

  function automatic void inject();
    tcm_addr_t ahead = tcm_addr_t'($urandom_range(1, 3));
    for (int tcm = 0; tcm < NUM_TCMS; tcm++) begin
      tcm_addr_t word = m_walk_addr[tcm] + (same_index ? ahead : tcm_addr_t'($urandom_range(1, 3)));
      if ($urandom_range(0, 999) < flip_ahead_pm) flip(tcm, word, 1);
      else if ($urandom_range(0, 999) < double_ahead_pm) flip(tcm, word, 2);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // OWNER WRITES
  // ---------------------------------------------------------------------------
  function automatic void owner_write(int tcm);
    tcm_addr_t word;
    decoded_t  current;
    int        choice = $urandom_range(0, 2);
    if (choice == 0) word = tcm_addr_t'($urandom());
    else if (choice == 1 && tcm == DTCM && seen_valid) word = seen_addr;
    else if (m_wb_valid[tcm]) word = m_wb_addr[tcm];
    else word = m_walk_addr[tcm] - 1'b1;
    current = decode(mem[tcm][word]);

    if (tcm == ITCM) begin
      // A fetch correction write-back carries the same corrected codeword
      if (current.single) begin
        if (m_wb_valid[ITCM] && m_wb_addr[ITCM] == word) fix_races++;
        mem[ITCM][word] = current.code;
      end
    end else begin
      if ($urandom_range(0, 1) == 0) begin
        golden[DTCM][word] = $urandom();
        mem[DTCM][word] = encode(golden[DTCM][word]);
      end else if (current.single) mem[DTCM][word] = current.code;
      else return;
      if (seen_valid && seen_addr == word) seen_dirty = 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_ni) begin
      // Registers hold their power-up values until the first reset edge
      if (reset_cycles > 0 && (req[ITCM] || req[DTCM] || win_gnt[ITCM] || win_gnt[DTCM]
                               || win_rvalid[ITCM] || win_rvalid[DTCM]))
        fail("port active during reset");
      reset_cycles++;
      model_reset();
      for (int tcm = 0; tcm < NUM_TCMS; tcm++) rdata_q[tcm] <= code_t'($urandom());
      itcm_refuse_q <= 0;
      dtcm_waited_q <= 0;
      dtcm_target_q <= 0;
      refuse_run_q  <= 0;
    end else begin
      bit     buffer_was_valid    [NUM_TCMS];
      bit     window_write_same   [NUM_TCMS];
      bit     both_reported;
      bit     walk_active_at_grant[NUM_TCMS];
      longint phase;

      reset_cycles = 0;
      phase = (cycle >= INIT_CYCLES) ? (cycle - INIT_CYCLES) % SCRUB_WINDOW : -1;
      if (trace_fd != 0) begin
        $fdisplay(trace_fd, "%0d %b %b %h %h %b | %b %b %h %h %b | %h %h %h | %b %h %b %b %h %b",
                  cycle, req[0], we[0], addr[0], wdata[0], gnt[0], req[1], we[1], addr[1],
                  wdata[1], gnt[1], event_o[0], event_o[1], event_o[2], win_rvalid[0],
                  win_rdata[0], win_rerr[0], win_rvalid[1], win_rdata[1], win_rerr[1]);
      end

      // INITIALIZATION
      for (int tcm = 0; tcm < NUM_TCMS; tcm++) begin
        if (cycle < INIT_CYCLES) begin
          if (!(req[tcm] && we[tcm] && addr[tcm] == tcm_addr_t'(cycle) && wdata[tcm] == ZERO_CODEWORD))
            fail($sformatf("%s initialization write missing or wrong", tcm_name(tcm)));
          if (init_done[tcm] || win_init[tcm]) fail($sformatf("%s init_done early", tcm_name(tcm)));
          if (win_gnt[tcm] || win_rvalid[tcm]) fail("window served during initialization");
          if (event_o[tcm].valid) fail("report during initialization");
        end else if (!init_done[tcm] || !win_init[tcm]) begin
          fail($sformatf("%s init_done low after cycle %0d", tcm_name(tcm), INIT_CYCLES));
        end
      end
      if (cycle == INIT_CYCLES) begin
        for (int tcm = 0; tcm < NUM_TCMS; tcm++) begin
          foreach (mem[tcm][word]) begin
            if (mem[tcm][word] != ZERO_CODEWORD) begin
              fail($sformatf("%s word %0d not zeroed", tcm_name(tcm), word));
              break;
            end
          end
        end
      end

      // REPORTS
      both_reported = 1;
      for (int tcm = 0; tcm < NUM_TCMS; tcm++) begin
        if (exp_events[tcm].size() > 0 && exp_events[tcm][0].cycle == cycle) begin
          automatic expected_event_t expected = exp_events[tcm].pop_front();
          if (!(event_o[tcm].valid && event_o[tcm].err_class == expected.err_class
                && event_o[tcm].unit == UNIT_SCRUBBER && event_o[tcm].addr == expected.addr)) begin
            fail($sformatf(
                 "%s report: expected class %0d addr %h, seen valid %b class %0d addr %h",
                 tcm_name(
                     tcm
                 ),
                 expected.err_class,
                 expected.addr,
                 event_o[tcm].valid,
                 event_o[tcm].err_class,
                 event_o[tcm].addr
                 ));
          end
          if (expected.err_class == ERR_CORRECTED) corrected_events[tcm]++;
          else uncorr_events[tcm]++;
          if (events_at.exists(expected.addr)) events_at[expected.addr]++;
          else events_at[expected.addr] = 1;
        end else begin
          both_reported = 0;
          if (event_o[tcm].valid)
            fail($sformatf("%s unexpected report %h", tcm_name(tcm), event_o[tcm].addr));
        end
      end
      if (both_reported) same_cycle_reports++;
      if (event_o[2].valid) fail("report in the third event slot");

      // WINDOW READ DATA
      for (int tcm = 0; tcm < NUM_TCMS; tcm++) begin
        if (exp_reads[tcm].size() > 0 && exp_reads[tcm][0].cycle == cycle) begin
          automatic expected_read_t expected = exp_reads[tcm].pop_front();
          if (!win_rvalid[tcm] || win_rerr[tcm] != expected.err
              || (!expected.err && win_rdata[tcm] != expected.data)) begin
            fail($sformatf(
                 "%s window read: expected %h err %b, seen valid %b %h err %b",
                 tcm_name(
                     tcm
                 ),
                 expected.data,
                 expected.err,
                 win_rvalid[tcm],
                 win_rdata[tcm],
                 win_rerr[tcm]
                 ));
          end
        end else if (win_rvalid[tcm]) begin
          fail($sformatf("%s window rvalid without a read", tcm_name(tcm)));
        end
      end

      // SLOTS
      for (int tcm = 0; tcm < NUM_TCMS; tcm++) begin
        buffer_was_valid[tcm] = m_wb_valid[tcm];
        walk_active_at_grant[tcm] = 0;
        window_write_same[tcm] = 0;
        if (phase == 0) begin
          if (walk_active[tcm])
            fail($sformatf("%s walk slot not granted in its window", tcm_name(tcm)));
          walk_active[tcm] = 1;
          grants_in_window[tcm] = 0;
        end
        if (walk_active[tcm]) begin
          if (!(req[tcm] && we[tcm] == exp_we[tcm] && addr[tcm] == exp_addr[tcm]
                && (!exp_we[tcm] || wdata[tcm] == exp_wdata[tcm]))) begin
            fail($sformatf(
                 "%s walk request: expected we %b addr %0d, seen req %b we %b addr %0d",
                 tcm_name(
                     tcm
                 ),
                 exp_we[tcm],
                 exp_addr[tcm],
                 req[tcm],
                 we[tcm],
                 addr[tcm]
                 ));
          end
          if (!gnt[tcm]) refused_walks++;
        end
        if (cycle >= INIT_CYCLES && req[tcm] && gnt[tcm]) begin
          grants_in_window[tcm]++;
          if (check_share && grants_in_window[tcm] > 1)
            fail($sformatf("%s second port slot in one scrub window", tcm_name(tcm)));
          if (walk_active[tcm]) begin
            walk_active[tcm] = 0;
            walk_active_at_grant[tcm] = 1;
            if (win_gnt[tcm]) fail("window granted on the walk slot");
            if (window_slot[tcm])
              fail($sformatf("%s walk slot marked as a window access", tcm_name(tcm)));
            if (we[tcm]) begin
              write_backs[tcm]++;
            end else begin
              read_due[tcm] = 1;
              read_due_addr[tcm] = addr[tcm];
              read_due_code[tcm] = mem[tcm][addr[tcm]];
              walk_reads[tcm]++;
              if (addr[tcm] == '0 && last_read[tcm][TCM_WORDS-1] >= 0) wraps[tcm]++;
              if (last_read[tcm][addr[tcm]] >= 0) begin
                automatic longint interval = cycle - last_read[tcm][addr[tcm]];
                revisits[tcm]++;
                if (interval > max_revisit[tcm]) max_revisit[tcm] = interval;
              end
              last_read[tcm][addr[tcm]] = cycle;
            end
          end else begin
            if (!win_gnt[tcm] || !win_req_q[tcm])
              fail($sformatf("%s grant outside walk and window", tcm_name(tcm)));
            if (addr[tcm] != win_addr_q[tcm] || we[tcm] != win_we_q[tcm]
                || (we[tcm] && wdata[tcm] != encode(
                    win_wdata_q[tcm]
                )))
              fail($sformatf("%s window access carried wrongly", tcm_name(tcm)));
            if (!window_slot[tcm]) fail($sformatf("%s window access not marked", tcm_name(tcm)));
            if (we[tcm]) begin
              window_writes[tcm]++;
              if (m_wb_valid[tcm] && m_wb_addr[tcm] == addr[tcm]) begin
                m_wb_valid[tcm] = 0;
                window_drops[tcm]++;
              end
              if (read_due[tcm] && read_due_addr[tcm] == addr[tcm]) window_write_same[tcm] = 1;
            end else begin
              automatic decoded_t result = decode(mem[tcm][addr[tcm]]);
              exp_reads[tcm].push_back('{cycle + READ_LATENCY, result.code[XLEN-1:0], result.double
                                       });
              window_reads[tcm]++;
              if (result.double) window_rerrs++;
              if (result.single) window_fixed_reads++;
            end
          end
        end else if (win_gnt[tcm]) begin
          fail($sformatf("%s window gnt without a port grant", tcm_name(tcm)));
        end
      end

      // WALK READ RESULTS
      for (int tcm = 0; tcm < NUM_TCMS; tcm++) begin
        if (read_due[tcm] && last_read[tcm][read_due_addr[tcm]] != cycle) begin
          walk_result(tcm, buffer_was_valid[tcm], window_write_same[tcm]);
          read_due[tcm] = 0;
        end
      end

      if (phase == SCRUB_WINDOW - 1 || cycle == INIT_CYCLES - 1) begin
        for (int tcm = 0; tcm < NUM_TCMS; tcm++) plan_slot(tcm);
      end

      // OWNERS
      for (int tcm = 0; tcm < NUM_TCMS; tcm++) begin
        if (req[tcm] && gnt[tcm] && !we[tcm]) rdata_q[tcm] <= mem[tcm][addr[tcm]];
        if (req[tcm] && gnt[tcm] && we[tcm]) begin
          if (tcm == DTCM && init_done[tcm] && walk_active_at_grant[tcm] && seen_valid && seen_dirty
              && seen_addr == addr[tcm]) begin
            owner_drops++;
          end else begin
            // A write-back must never bring back data older than the last write
            if (init_done[tcm] && walk_active_at_grant[tcm] && wdata[tcm][XLEN-1:0] != golden[tcm][addr[tcm]])
              fail($sformatf(
                   "%s write-back of stale data to word %0d: %h, last written %h",
                   tcm_name(
                       tcm
                   ),
                   addr[tcm],
                   wdata[tcm][XLEN-1:0],
                   golden[tcm][addr[tcm]]
                   ));
            mem[tcm][addr[tcm]] = wdata[tcm];
            if (!walk_active_at_grant[tcm]) golden[tcm][addr[tcm]] = wdata[tcm][XLEN-1:0];
            if (tcm == DTCM && init_done[tcm] && !walk_active_at_grant[tcm] && seen_valid
                && seen_addr == addr[tcm]) begin
              seen_dirty = 1;
            end
          end
        end
        if (tcm == DTCM && req[tcm] && gnt[tcm] && !we[tcm]) begin
          seen_valid = 1;
          seen_dirty = 0;
          seen_addr  = addr[tcm];
        end
        if (cycle >= INIT_CYCLES && !(req[tcm] && gnt[tcm]) && $urandom_range(
                0, 99
            ) < owner_write_pct) begin
          owner_write(tcm);
        end
      end

      if (cycle >= INIT_CYCLES) inject();

      if (itcm_refuse_q) refuse_run_q <= refuse_run_q + 1;
      else refuse_run_q <= 0;
      itcm_refuse_q <= ($urandom_range(
          0, 99
      ) < itcm_refuse_pct) && !(itcm_refuse_q && refuse_run_q + 1 >= itcm_refuse_run);
      if (req[DTCM] && !gnt[DTCM]) begin
        dtcm_waited_q <= dtcm_waited_q + 1;
      end else begin
        dtcm_waited_q <= 0;
        dtcm_target_q <= dtcm_wait_always ? dtcm_wait_max : $urandom_range(0, dtcm_wait_max);
      end

      // WINDOW MASTERS
      for (int tcm = 0; tcm < NUM_TCMS; tcm++) begin
        if (!init_done[tcm]) win_wait[tcm] = 0;
        if (win_req_q[tcm] && !win_gnt[tcm]) begin
          win_wait[tcm]++;
          if (init_done[tcm] && win_wait[tcm] > WINDOW_WAIT_LIMIT)
            fail($sformatf("%s window request waits too long", tcm_name(tcm)));
        end else if ($urandom_range(0, 99) < window_pct) begin
          automatic bit write = $urandom_range(0, 99) < window_write_pct;
          automatic tcm_addr_t word = tcm_addr_t'($urandom());
          if (write && m_wb_valid[tcm] && $urandom_range(0, 99) < window_target_pct)
            word = m_wb_addr[tcm];
          else if ($urandom_range(0, 1) == 0)
            word = m_walk_addr[tcm] - tcm_addr_t'($urandom_range(1, 3));
          win_req_q[tcm]   <= 1;
          win_we_q[tcm]    <= write;
          win_addr_q[tcm]  <= word;
          win_wdata_q[tcm] <= $urandom();
          win_wait[tcm] = 0;
        end else begin
          win_req_q[tcm]   <= 0;
          win_we_q[tcm]    <= 0;
          win_addr_q[tcm]  <= tcm_addr_t'($urandom());
          win_wdata_q[tcm] <= $urandom();
        end
      end

      // Each walk read plants a single-bit error two words ahead when asked to
      if (flip_every_read) begin
        for (int tcm = 0; tcm < NUM_TCMS; tcm++) begin
          if (req[tcm] && gnt[tcm] && !we[tcm] && cycle >= INIT_CYCLES)
            flip(tcm, addr[tcm] + tcm_addr_t'(2), 1);
        end
      end

      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // REPLICA UPSETS
  // ---------------------------------------------------------------------------
  // Drawn from their own generator, so a run with upsets sees the same owner
  // and window traffic as the run without them.
  int unsigned upset_state;

  function automatic int unsigned upset_draw(int unsigned range);
    upset_state = upset_state * 32'd1664525 + 32'd1013904223;
    return (upset_state >> 8) % range;
  endfunction

  // One bit of one replica, addressed by a running index
  `define FLIP_REPLICA(register) \
  case (replica) \
    0: register.rep_a_q[index%$bits(register.rep_a_q)] ^= 1'b1; \
    1: register.rep_b_q[index%$bits(register.rep_b_q)] ^= 1'b1; \
    default: register.rep_c_q[index%$bits(register.rep_c_q)] ^= 1'b1; \
  endcase

  always @(negedge clk) begin
    if (upsets_on && rst_ni && upset_draw(8) == 0) begin
      automatic int unsigned index = upset_draw(1024);
      automatic int unsigned replica = upset_draw(3);
      case (upset_draw(
          19
      ))
        0: `FLIP_REPLICA(dut.u_timer_q)
        1: `FLIP_REPLICA(dut.u_itcm_lane.u_port_q)
        2: `FLIP_REPLICA(dut.u_itcm_lane.u_write_back_q)
        3: `FLIP_REPLICA(dut.u_itcm_lane.u_read_q)
        4: `FLIP_REPLICA(dut.u_itcm_lane.u_walk_addr_q)
        5: `FLIP_REPLICA(dut.u_itcm_lane.u_since_q)
        6: `FLIP_REPLICA(dut.u_itcm_lane.u_uncorr_q)
        7: `FLIP_REPLICA(dut.u_itcm_lane.u_uncorr_ptr_q)
        8: `FLIP_REPLICA(dut.u_itcm_lane.u_event_q)
        9: `FLIP_REPLICA(dut.u_itcm_lane.u_window_read_q)
        10: `FLIP_REPLICA(dut.u_dtcm_lane.u_port_q)
        11: `FLIP_REPLICA(dut.u_dtcm_lane.u_write_back_q)
        12: `FLIP_REPLICA(dut.u_dtcm_lane.u_read_q)
        13: `FLIP_REPLICA(dut.u_dtcm_lane.u_walk_addr_q)
        14: `FLIP_REPLICA(dut.u_dtcm_lane.u_since_q)
        15: `FLIP_REPLICA(dut.u_dtcm_lane.u_uncorr_q)
        16: `FLIP_REPLICA(dut.u_dtcm_lane.u_uncorr_ptr_q)
        17: `FLIP_REPLICA(dut.u_dtcm_lane.u_event_q)
        default: `FLIP_REPLICA(dut.u_dtcm_lane.u_window_read_q)
      endcase
      upsets_done++;
      #1;
      if (tmr_err_o) upsets_seen++;
      else fail("replica upset not flagged");
    end
  end

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic run_cycles(longint count);
    for (longint step = 0; step < count; step++) @(negedge clk);
  endtask

  // With ask_window set, both window masters ask from the first cycle after reset
  task automatic system_reset(int cycles, bit ask_window);
    rst_ni = 1'b0;
    repeat (cycles) @(negedge clk);
    if (ask_window) begin
      for (int tcm = 0; tcm < NUM_TCMS; tcm++) begin
        win_req_q[tcm]   = 1'b1;
        win_we_q[tcm]    = (tcm == DTCM);
        win_addr_q[tcm]  = tcm_addr_t'($urandom());
        win_wdata_q[tcm] = $urandom();
      end
    end
    rst_ni = 1'b1;
  endtask

  function automatic void defaults();
    itcm_refuse_pct   = 0;
    itcm_refuse_run   = 2;
    dtcm_wait_max     = 3;
    dtcm_wait_always  = 0;
    owner_write_pct   = 0;
    window_pct        = 0;
    window_write_pct  = 50;
    window_target_pct = 0;
    flip_ahead_pm     = 0;
    double_ahead_pm   = 0;
    flip_every_read   = 0;
    same_index        = 0;
    check_share       = 0;
  endfunction

  task automatic busy_owners();
    itcm_refuse_pct = 30;
    owner_write_pct = 20;
  endtask

  function automatic void expect_count(string what, int count);
    $display("  %-40s %0d", what, count);
    if (count <= 0) fail($sformatf("nothing reached: %s", what));
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "walk";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace=%s", trace_name)) trace_name = "";
    upsets_on = $test$plusargs("upsets");
    void'($urandom(seed));
    upset_state = $unsigned(seed) ^ 32'h5a5a_1234;
    trace_fd = (trace_name != "") ? $fopen(trace_name, "w") : 0;
    errors = 0;
    reset_cycles = 0;
    defaults();

    // Random contents stand for the power-up state of the macros
    foreach (mem[tcm, word]) mem[tcm][word] = {$urandom(), 7'($urandom())};
    for (int tcm = 0; tcm < NUM_TCMS; tcm++) begin
      max_revisit[tcm] = 0;
      win_req_q[tcm]   = 0;
      win_we_q[tcm]    = 0;
      win_addr_q[tcm]  = '0;
      win_wdata_q[tcm] = '0;
    end

    system_reset(3, test_name == "init");

    case (test_name)
      "init": begin
        // Window requests from the first cycle after reset are held off
        window_pct = 50;
        run_cycles(INIT_CYCLES + 3000);
        busy_owners();
        flip_ahead_pm = 100;
        run_cycles(longint'($urandom_range(100, 2000)));
        foreach (mem[tcm, word]) mem[tcm][word] = {$urandom(), 7'($urandom())};
        system_reset($urandom_range(1, 5), 1);
        defaults();
        window_pct = 50;
        run_cycles(INIT_CYCLES + 3000);
        expect_count("ITCM walk reads after the second reset", walk_reads[ITCM]);
      end

      "walk": begin
        owner_write_pct = 10;
        run_cycles(INIT_CYCLES + PASS_CYCLES + 4000);
        expect_count("ITCM walk wraps", wraps[ITCM]);
        expect_count("DTCM walk wraps", wraps[DTCM]);
        if (walk_reads[ITCM] < TCM_WORDS || walk_reads[DTCM] < TCM_WORDS)
          fail("walk short of a pass");
      end

      "slots": begin
        busy_owners();
        itcm_refuse_pct = 50;
        check_share = 1;
        flip_ahead_pm = 20;
        double_ahead_pm = 5;
        run_cycles(INIT_CYCLES + 80000);
        expect_count("refused or waiting walk cycles", refused_walks);
        expect_count("ITCM write-backs", write_backs[ITCM]);
        expect_count("DTCM write-backs", write_backs[DTCM]);
      end

      "revisit": begin
        // Busiest owners and a single-bit error in every word the walk reads
        itcm_refuse_pct = 70;
        itcm_refuse_run = 2;
        dtcm_wait_always = 1;
        owner_write_pct = 30;
        check_share = 1;
        flip_every_read = 1;
        run_cycles(INIT_CYCLES + 2 * (REVISIT_BOUND + 4000));
        for (int tcm = 0; tcm < NUM_TCMS; tcm++) begin
          $display("  %s longest revisit interval %0d cycles over %0d revisits", tcm_name(tcm),
                   max_revisit[tcm], revisits[tcm]);
          if (revisits[tcm] < TCM_WORDS)
            fail($sformatf("%s not every word revisited", tcm_name(tcm)));
          if (max_revisit[tcm] >= REVISIT_LIMIT) fail("revisit interval reaches 2^19");
          if (max_revisit[tcm] > REVISIT_BOUND) fail("revisit interval above the stated bound");
        end
        expect_count("ITCM reads not written back", cap_skips[ITCM]);
      end

      "writeback": begin
        busy_owners();
        owner_write_pct = 40;
        window_pct = 10;
        window_write_pct = 80;
        window_target_pct = 90;
        flip_ahead_pm = 60;
        run_cycles(INIT_CYCLES + 150000);
        expect_count("ITCM write-backs", write_backs[ITCM]);
        expect_count("DTCM write-backs", write_backs[DTCM]);
        expect_count("DTCM write-backs dropped by the owner", owner_drops);
        expect_count("ITCM write-backs dropped by a window write", window_drops[ITCM]);
        expect_count("DTCM write-backs dropped by a window write", window_drops[DTCM]);
        expect_count("ITCM fetch corrections of a buffered word", fix_races);
        expect_count("DTCM reads not written back", cap_skips[DTCM]);
      end

      "reports": begin
        dtcm_wait_max = 0;
        same_index = 1;
        flip_ahead_pm = 40;
        double_ahead_pm = 40;
        run_cycles(INIT_CYCLES + 60000);
        expect_count("ITCM corrected reports", corrected_events[ITCM]);
        expect_count("DTCM corrected reports", corrected_events[DTCM]);
        expect_count("ITCM fatal reports", uncorr_events[ITCM]);
        expect_count("DTCM rolled-back reports", uncorr_events[DTCM]);
        expect_count("cycles with reports from both TCMs", same_cycle_reports);
      end

      "once_only": begin
        automatic tcm_addr_t itcm_words[3] = '{14'd100, 14'd5000, 14'd16000};
        tcm_addr_t rewrite;
        run_cycles(INIT_CYCLES + 4);
        foreach (itcm_words[index]) flip(ITCM, itcm_words[index], 2);
        for (int index = 0; index < 3; index++) flip(DTCM, tcm_addr_t'(2000 * index + 7), 2);
        run_cycles(PASS_CYCLES + 1000);
        // A rewritten word reads clean once, leaves the list and is reported
        // again when it breaks a second time
        rewrite = tcm_addr_t'(2000 * 2 + 7);
        golden[DTCM][rewrite] = $urandom();
        mem[DTCM][rewrite] = encode(golden[DTCM][rewrite]);
        run_cycles(PASS_CYCLES);
        flip(DTCM, rewrite, 2);
        run_cycles(PASS_CYCLES);
        foreach (itcm_words[index]) begin
          automatic word_t where = byte_addr(ITCM, itcm_words[index]);
          if (!events_at.exists(where) || events_at[where] != 1)
            fail($sformatf("ITCM word %h reported other than once", where));
        end
        for (int index = 0; index < 2; index++) begin
          automatic word_t where = byte_addr(DTCM, tcm_addr_t'(2000 * index + 7));
          if (!events_at.exists(where) || events_at[where] != 1)
            fail($sformatf("DTCM word %h reported other than once", where));
        end
        if (!events_at.exists(byte_addr(DTCM, rewrite)) || events_at[byte_addr(DTCM, rewrite)] < 2)
          fail("rewritten DTCM word not reported again");
        expect_count("ITCM repeated reads not reported", suppressed[ITCM]);
        expect_count("DTCM repeated reads not reported", suppressed[DTCM]);
      end

      "window": begin
        // Core held: no redirects and no fetch write-backs, stores still drain
        owner_write_pct = 10;
        window_pct = 40;
        window_write_pct = 40;
        window_target_pct = 50;
        flip_ahead_pm = 30;
        double_ahead_pm = 10;
        run_cycles(INIT_CYCLES + 80000);
        expect_count("ITCM window reads", window_reads[ITCM]);
        expect_count("DTCM window reads", window_reads[DTCM]);
        expect_count("ITCM window writes", window_writes[ITCM]);
        expect_count("DTCM window writes", window_writes[DTCM]);
        expect_count("window reads of uncorrectable words", window_rerrs);
        expect_count("window reads of corrected words", window_fixed_reads);
        expect_count("write-backs dropped by a window write",
                     window_drops[ITCM] + window_drops[DTCM]);
      end

      "replica_upsets": begin
        busy_owners();
        window_pct = 10;
        window_target_pct = 50;
        flip_ahead_pm = 40;
        double_ahead_pm = 10;
        run_cycles(INIT_CYCLES + 60000);
        if (upsets_on) begin
          expect_count("replica upsets", upsets_done);
          if (upsets_seen != upsets_done) fail("an upset went unflagged");
        end
      end

      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (trace_fd != 0) $fclose(trace_fd);
    if (errors == 0) $display("PASS %s seed %0d after %0d cycles", test_name, seed, cycle);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule
