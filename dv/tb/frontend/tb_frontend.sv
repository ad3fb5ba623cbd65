// Unit testbench for the front end against a program-order reference.
module tb_frontend;
  import gs_pkg::*;

  `include "tb_frontend_prog.svh"

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  gs_fe_ctrl_if ctrl ();
  gs_fetch_if fetch ();
  gs_tcm_if itcm ();
  gs_scrub_if scrub ();
  gs_pmp_if pmp ();
  err_event_t   event_out;
  stage_flags_t tmr_err;

  gs_frontend u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .ctrl     (ctrl),
      .fetch    (fetch),
      .itcm     (itcm),
      .scrub    (scrub),
      .pmp      (pmp),
      .event_o  (event_out),
      .tmr_err_o(tmr_err)
  );

  // ---------------------------------------------------------------------------
  // ITCM MODEL
  // ---------------------------------------------------------------------------
  code_t itcm_mem   [TCM_WORDS];
  code_t itcm_golden[TCM_WORDS];
  bit    read_while_single[TCM_WORDS];
  int    wb_writes;
  int    errors;

  function automatic code_t encode(input word_t data);
    logic [CHECK_W-1:0] check;
    check = '0;
    for (int bit_index = 0; bit_index < XLEN; bit_index++) begin
      if (data[bit_index]) check ^= secded_column(bit_index);
    end
    return {check, data};
  endfunction

  always @(posedge clk) begin
    if (itcm.req) begin
      if (itcm.we) begin
        itcm_mem[itcm.addr] <= itcm.wdata;
        if (!scrub.gnt) begin
          wb_writes++;
          if (itcm.wdata != itcm_golden[itcm.addr]) begin
            $display("ERROR: write-back of word %0d is not the clean codeword", itcm.addr);
            errors++;
          end
        end
      end else if (count_reads && !scrub.gnt && $countones(
              itcm_mem[itcm.addr] ^ itcm_golden[itcm.addr]
          ) == 1) begin
        read_while_single[itcm.addr] = 1'b1;
        if (trace_injection)
          $display("read word %0d with one bit flipped at edge %0d", itcm.addr, edge_count);
      end
      itcm.rdata <= itcm_mem[itcm.addr];
    end
  end

  task automatic load_image();
    for (int word = 0; word < TCM_WORDS; word++) begin
      if (word < IMAGE_HALVES / 2) itcm_golden[word] = encode({image[2*word+1], image[2*word]});
      else itcm_golden[word] = encode('0);
      itcm_mem[word] = itcm_golden[word];
      read_while_single[word] = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // SCENARIO SETTINGS
  // ---------------------------------------------------------------------------
  typedef struct {
    string name;
    int    commits;
    int    ready_percent;
    bit    w_sweep;        // W redirects at every offset 1 to 12 cycles apart
    bit    timing_check;
    bit    pred_check;     // strict prediction check against the reference
    bit    inject_single;
    bit    inject_double;
    bit    pmp_deny;
    bit    outside_fetch;
    bit    reset_mid;
    bit    scrub_traffic;
    bit    stale_code;     // a trained branch is overwritten
    bit    btb_upsets;     // single replica flips in BTB entries
    bit    removal_pair;   // F3 removal in the cycle X trains another entry
    bit    fetch_holds;    // fetch held for 1 to 20 cycles now and then
  } scenario_t;

  scenario_t cfg;

  // ---------------------------------------------------------------------------
  // REFERENCE STREAM AND PREDICTOR
  // ---------------------------------------------------------------------------
  expect_t   expected[$];

  function automatic expect_t expect_at(input int index);
    while (expected.size() <= index) expected.push_back(walk_step());
    return expected[index];
  endfunction

  function automatic word_t half_to_byte(input int half);
    return ITCM_BASE + word_t'(half) * 2;
  endfunction

  bit       ref_valid   [64];
  int       ref_tag     [64];
  int       ref_offset  [64];
  int       ref_target  [64];
  bp_kind_e ref_kind    [64];
  int       ref_counter [64];
  int       ref_ras     [ 4];
  int       ref_ras_ptr;

  function automatic void ref_reset();
    for (int index = 0; index < 64; index++) begin
      ref_valid[index]   = 1'b0;
      ref_tag[index]     = 0;
      ref_offset[index]  = 0;
      ref_target[index]  = 0;
      ref_kind[index]    = BP_BRANCH;
      ref_counter[index] = 0;
    end
    for (int index = 0; index < 4; index++) ref_ras[index] = 0;
    ref_ras_ptr = 0;
  endfunction

  function automatic bp_kind_e kind_of(input cti_e cti);
    case (cti)
      CTI_JUMP:   return BP_JUMP;
      CTI_CALL:   return BP_CALL;
      CTI_RETURN: return BP_RETURN;
      default:    return BP_BRANCH;
    endcase
  endfunction

  // Prediction for one instruction in program order, then its training
  function automatic void ref_step(input expect_t record, output bit taken, output int target);
    int last_half;
    int index;
    bit hit;
    last_half = record.pc_half + (record.compressed ? 0 : 1);
    index = (last_half >> 1) & 63;
    hit = ref_valid[index] && (ref_tag[index] == (last_half >> 7)) && (ref_offset[index] == (last_half & 1));
    taken = hit && ((ref_kind[index] != BP_BRANCH) || (ref_counter[index] >= 2));
    target = (ref_kind[index] == BP_RETURN) ? ref_ras[ref_ras_ptr] : ref_target[index];

    // F3 drops a taken prediction that ends on no transfer of the entry's
    // class, and the instruction reaches X unpredicted. Only code written
    // over a trained transfer gets here.
    if (taken && ((ref_kind[index] == BP_BRANCH) ? (record.cti != CTI_BRANCH)
        : (record.cti inside {CTI_NONE, CTI_BRANCH}))) begin
      ref_valid[index] = 1'b0;
      hit = 1'b0;
      taken = 1'b0;
    end

    if (taken && ref_kind[index] == BP_CALL) begin
      ref_ras_ptr = (ref_ras_ptr + 1) & 3;
      ref_ras[ref_ras_ptr] = last_half + 1;
    end else if (taken && ref_kind[index] == BP_RETURN) begin
      ref_ras_ptr = (ref_ras_ptr + 3) & 3;
    end else if (!taken && record.cti == CTI_CALL) begin
      ref_ras_ptr = (ref_ras_ptr + 1) & 3;
      ref_ras[ref_ras_ptr] = last_half + 1;
    end else if (!taken && record.cti == CTI_RETURN) begin
      ref_ras_ptr = (ref_ras_ptr + 3) & 3;
    end

    if (record.cti != CTI_NONE) begin
      if (hit) begin
        if (record.taken) begin
          ref_target[index] = record.next_half;
          ref_kind[index]   = kind_of(record.cti);
          if (ref_counter[index] < 3) ref_counter[index]++;
        end else if (ref_counter[index] > 0) begin
          ref_counter[index]--;
        end
      end else if (record.taken) begin
        ref_valid[index]   = 1'b1;
        ref_tag[index]     = last_half >> 7;
        ref_offset[index]  = last_half & 1;
        ref_target[index]  = record.next_half;
        ref_kind[index]    = kind_of(record.cti);
        ref_counter[index] = 2;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // X AND W STAGE MODEL
  // ---------------------------------------------------------------------------
  int         edge_count;
  int         next_index;
  bit         x_valid;
  int         x_index;
  fetch_pkt_t x_pkt;
  bit         x_redirected;
  int         last_enter_edge;
  bit         last_redirected;
  bit         last_taken;
  bit         first_after_reset;
  int         release_edge;
  int         commits;
  int         x_redirects;
  int         pred_mismatches;
  int         w_gap;
  int         w_wait;
  word_t      bad_pc;
  bit         bad_pending;
  int         pending_word;
  int         double_word;
  bit         double_hit;
  int         deny_word;
  bit         deny_hit;
  int         inject_wait;
  int         single_events      [int];
  int         reported_words;
  int         fatal_events;
  bit         last_redirect;
  bit         last_go;
  bit         scrub_read_pending;
  int         scrub_read_word;
  int         scrub_grants;
  string      trace              [$];
  string      trace_clean        [$];
  bit         running;
  bit         trace_injection;
  bit         count_reads;
  bit         count_events;
  int         flip_bit;
  int         stale_half;
  int         stale_fixes;
  int         stale_runs;
  int         stale_gap;
  int         wide_half;
  int         wide_runs;
  int         wide_gap;
  int         misparse_fixes;
  int         pair_head;
  int         pair_half;
  int         pair_body;
  int         pair_branch;
  int         pair_visits;
  bit         pair_stale;
  int         pair_overwrites;
  int         pair_runs;
  int         pair_events;
  int         pair_checks;
  bit         pair_check;

  function automatic void stage_reset();
    expected.delete();
    walk_reset(0);
    ref_reset();
    next_index        = 0;
    x_valid           = 1'b0;
    x_redirected      = 1'b0;
    last_redirected   = 1'b0;
    last_taken        = 1'b0;
    first_after_reset = 1'b1;
    bad_pending       = 1'b0;
  endfunction

  // Every corrected word is reported exactly once per upset
  function automatic void check_word(input int word);
    int count;
    count = single_events.exists(word) ? single_events[word] : 0;
    if (read_while_single[word] ? (count != 1) : (count != 0)) begin
      $display("ERROR: corrected word %0d read %0b and reported %0d times", word,
               read_while_single[word], count);
      errors++;
    end
    if (count != 0) reported_words++;
    single_events.delete(word);
    read_while_single[word] = 1'b0;
  endfunction

  function automatic word_t predicted_next(input fetch_pkt_t pkt);
    if (pkt.pred_taken) return pkt.pred_target;
    return pkt.pc + (pkt.compressed ? 32'd2 : 32'd4);
  endfunction

  // A trap packet in X: check it, remove its cause and replay from it
  function automatic void handle_trap(output word_t replay_pc);
    expect_t record;
    if (x_index < 0) begin
      record = expect_at(next_index);
      replay_pc = half_to_byte(record.pc_half);
      return;
    end
    record = expect_at(x_index);
    replay_pc = half_to_byte(record.pc_half);
    if (x_pkt.itcm_fatal) begin
      itcm_mem[double_word] = itcm_golden[double_word];
      double_hit = 1'b1;
    end
    if (x_pkt.exc.valid) begin
      pmp.cfg  = '0;
      deny_hit = 1'b1;
    end
  endfunction

  // No redirect and no predictor update this cycle
  function automatic void ctrl_idle();
    ctrl.redirect_valid    = 1'b0;
    ctrl.redirect_pc       = '0;
    ctrl.redirect_from_x   = 1'b0;
    ctrl.redirect_bp_meta  = '0;
    ctrl.update_valid      = 1'b0;
    ctrl.update_pc         = '0;
    ctrl.update_target     = '0;
    ctrl.update_taken      = 1'b0;
    ctrl.update_kind       = BP_BRANCH;
    ctrl.update_compressed = 1'b0;
    ctrl.update_bp_meta    = '0;
  endfunction

  // DRIVE
  task automatic drive();
    word_t replay_pc;
    bit    w_redirect;
    word_t w_pc;

    if (restart_sweep) begin
      drive_restart();
      return;
    end

    ctrl_idle();
    // Fetch held now and then under heavy backpressure
    ctrl.fetch_enable = (cfg.ready_percent >= 50) || (rand_range(0, 9) != 0);
    fetch.ready       = (rand_range(0, 99) < cfg.ready_percent);
    x_redirected      = 1'b0;
    w_redirect        = 1'b0;
    w_pc              = '0;
    if (cfg.fetch_holds && running && commits > 50) begin
      if (hold_left > 0) begin
        ctrl.fetch_enable = 1'b0;
        hold_left--;
      end else if (rand_range(0, 39) == 0) begin
        ctrl.fetch_enable = 1'b0;
        hold_left = (rand_range(0, 3) == 0) ? rand_range(0, 2) : rand_range(9, 19);
        holds++;
      end
    end

    if (!running) begin
      scrub.req = 1'b0;
      scrub.we = 1'b0;
      scrub.window = 1'b0;
      scrub.addr = '0;
      scrub.wdata = '0;
      return;
    end

    // X: resolve and train
    if (x_valid && !(x_pkt.exc.valid || x_pkt.itcm_fatal)) begin
      expect_t record;
      word_t   actual_next;
      record = expect_at(x_index);
      actual_next = half_to_byte(record.next_half);
      if (predicted_next(x_pkt) != actual_next) begin
        ctrl.redirect_valid   = 1'b1;
        ctrl.redirect_pc      = actual_next;
        ctrl.redirect_from_x  = 1'b1;
        ctrl.redirect_bp_meta = x_pkt.bp_meta;
        x_redirected          = 1'b1;
      end
      if (record.cti != CTI_NONE) begin
        ctrl.update_valid = 1'b1;
        ctrl.update_pc = x_pkt.pc;
        ctrl.update_target = record.taken ? actual_next : half_to_byte(ins_target[record.pc_half]);
        ctrl.update_taken = record.taken;
        ctrl.update_kind = kind_of(record.cti);
        ctrl.update_compressed = x_pkt.compressed;
        ctrl.update_bp_meta = x_pkt.bp_meta;
      end
    end

    // W: traps, sweeps and a fetch outside the ITCM
    if (x_valid && (x_pkt.exc.valid || x_pkt.itcm_fatal)) begin
      handle_trap(replay_pc);
      w_redirect = 1'b1;
      w_pc = replay_pc;
    end else if (cfg.w_sweep && w_wait == 0) begin
      w_redirect = 1'b1;
      w_pc = half_to_byte(expect_at(x_valid ? x_index : next_index).pc_half);
      w_gap = (w_gap % 12) + 1;
      w_wait = w_gap + rand_range(0, 1) * 7;
    end else if (cfg.outside_fetch && commits > 200 && !bad_pending && bad_pc == '0) begin
      w_redirect = 1'b1;
      w_pc = 32'h2000_0000;
      bad_pc = w_pc;
    end
    if (w_wait > 0) w_wait--;

    // A 32-bit instruction over a trained compressed branch and its neighbour
    if (cfg.stale_code && !w_redirect && stale_half >= 0 && wide_half < 0 && commits > 1500
        && expected.size() == next_index) begin
      for (int half = 0; half + 1 < cursor; half++) begin
        int index;
        bit target_next;
        index = (half >> 1) & 63;
        target_next = 1'b0;
        for (int other = 0; other < cursor; other++) begin
          if (ins_cti[other] != CTI_NONE && ins_target[other] == half + 1) target_next = 1'b1;
        end
        if (wide_half < 0 && ins_cti[half] == CTI_BRANCH && ins_len[half] == 2
            && ins_len[half+1] == 2 && ins_cti[half+1] == CTI_NONE && !target_next
            && ref_valid[index] && ref_tag[index] == (half >> 7) && ref_offset[index] == (half & 1)
            && ref_counter[index] >= 2 && !(x_valid && expect_at(
                x_index
            ).pc_half == half) && !(x_valid && expect_at(
                x_index
            ).pc_half == half + 1)) begin
          wide_half = half;
        end
      end
      if (wide_half >= 0) begin
        ins_cti[wide_half] = CTI_NONE;
        ins_len[wide_half] = 4;
        ins_len[wide_half+1] = 0;
        ins_expect[wide_half] = enc_i(0, 0, 0, 0, OPC_IMM);
        image[wide_half] = 16'h0013;
        image[wide_half+1] = 16'h0000;
        for (int word = wide_half >> 1; word <= (wide_half + 1) >> 1; word++) begin
          itcm_golden[word] = encode({image[2*word+1], image[2*word]});
          itcm_mem[word] = itcm_golden[word];
        end
        w_redirect            = 1'b1;
        w_pc                  = half_to_byte(expect_at(x_valid ? x_index : next_index).pc_half);
        ctrl.redirect_valid   = 1'b1;
        ctrl.redirect_pc      = w_pc;
        ctrl.redirect_from_x  = 1'b0;
        ctrl.redirect_bp_meta = '0;
        ctrl.update_valid     = 1'b0;
        x_redirected          = 1'b0;
      end
    end

    // The jump at the loop head alternates with a no-op. Verilator calls a
    // function that returns a struct even when the && before it is false, so
    // the guard is an outer if.
    if (cfg.removal_pair && x_valid && expected.size() == next_index) begin
      if (expect_at(x_index).pc_half == pair_body) begin
        pair_visits++;
        if (pair_visits % 6 == 0) pair_toggle();
      end
    end

    // New code over a trained branch, made visible by a W redirect
    if (cfg.stale_code && !w_redirect && stale_half < 0 && commits > 600
        && expected.size() == next_index) begin
      for (int half = 0; half < cursor; half++) begin
        int last_half;
        int index;
        last_half = half + 1;
        index = (last_half >> 1) & 63;
        if (stale_half < 0 && ins_cti[half] == CTI_BRANCH && ins_len[half] == 4 && ref_valid[index]
            && ref_tag[index] == (last_half >> 7) && ref_offset[index] == (last_half & 1)
            && ref_counter[index] >= 2 && !(x_valid && expect_at(
                x_index
            ).pc_half == half)) begin
          stale_half = half;
        end
      end
      if (stale_half >= 0) begin
        ins_cti[stale_half] = CTI_NONE;
        ins_expect[stale_half] = enc_i(0, 0, 0, 0, OPC_IMM);
        image[stale_half] = 16'h0013;
        image[stale_half+1] = 16'h0000;
        for (int word = stale_half >> 1; word <= (stale_half + 1) >> 1; word++) begin
          itcm_golden[word] = encode({image[2*word+1], image[2*word]});
          itcm_mem[word] = itcm_golden[word];
        end
        w_redirect            = 1'b1;
        w_pc                  = half_to_byte(expect_at(x_valid ? x_index : next_index).pc_half);
        ctrl.redirect_valid   = 1'b1;
        ctrl.redirect_pc      = w_pc;
        ctrl.redirect_from_x  = 1'b0;
        ctrl.redirect_bp_meta = '0;
        ctrl.update_valid     = 1'b0;
        x_redirected          = 1'b0;
      end
    end

    if (w_redirect) begin
      ctrl.redirect_valid   = 1'b1;
      ctrl.redirect_pc      = w_pc;
      ctrl.redirect_from_x  = 1'b0;
      ctrl.redirect_bp_meta = '0;
      ctrl.update_valid     = 1'b0;
      x_redirected          = 1'b0;
    end

    // Upsets in the ITCM
    if (cfg.inject_single && rst_n) begin
      if (pending_word >= 0 && itcm_mem[pending_word] == itcm_golden[pending_word])
        pending_word = -1;
      if (inject_wait > 0) inject_wait--;
      else if (pending_word < 0) begin
        pending_word = expected[rand_range(0, expected.size()-1)].pc_half >> 1;
        check_word(pending_word);
        if (trace_injection) $display("inject word %0d at edge %0d", pending_word, edge_count);
        flip_bit = rand_range(0, CODE_W - 1);
        itcm_mem[pending_word][flip_bit] = !itcm_mem[pending_word][flip_bit];
        inject_wait = rand_range(60, 200);
      end
    end
    if (cfg.inject_double && rst_n && double_word < 0 && commits > 100 && x_valid) begin
      double_word = (expect_at(next_index + 4).pc_half) >> 1;
      itcm_mem[double_word][3] ^= 1'b1;
      itcm_mem[double_word][30] ^= 1'b1;
    end
    // The PMP write is followed by a W redirect, so every later fetch sees it
    if (cfg.pmp_deny && rst_n && deny_word < 0 && commits > 150 && x_valid && !w_redirect
        && !x_pkt.exc.valid && !x_pkt.itcm_fatal) begin
      deny_word             = ((expect_at(next_index + 5).pc_half) >> 1);
      pmp.addr[0]           = (ITCM_BASE + 32'(deny_word) * 4) >> 2;
      pmp.addr[1]           = (ITCM_BASE + 32'(deny_word) * 4 + 4) >> 2;
      pmp.cfg[1]            = 8'b1000_1000;  // locked TOR, no permissions
      ctrl.redirect_valid   = 1'b1;
      ctrl.redirect_pc      = half_to_byte(expect_at(x_index).pc_half);
      ctrl.redirect_from_x  = 1'b0;
      ctrl.redirect_bp_meta = '0;
      ctrl.update_valid     = 1'b0;
      x_redirected          = 1'b0;
    end

    // Scrubber traffic: a read or a clean rewrite every 16 cycles
    scrub.req = 1'b0;
    scrub.we = 1'b0;
    scrub.window = 1'b0;
    scrub.addr = '0;
    scrub.wdata = '0;
    if (cfg.scrub_traffic && (edge_count % 16) == 5) begin
      scrub.req = 1'b1;
      scrub.addr = tcm_addr_t'(rand_range(0, cursor / 2));
      scrub.we = (rand_range(0, 3) == 0);
      scrub.window = scrub.we && scrub.addr[0];
      scrub.wdata = itcm_golden[scrub.addr];
    end
  endtask

  always @(negedge clk) drive();

  // SAMPLE
  always @(posedge clk) last_go <= rst_n && ctrl.fetch_enable && scrub.init_done;

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      release_edge = edge_count + 1;
    end else begin
      // Scrub port
      if (scrub_read_pending) begin
        if (scrub.rdata != itcm_mem[scrub_read_word] && scrub.rdata != itcm_golden[scrub_read_word]) begin
          $display("ERROR: scrub read data of word %0d is wrong", scrub_read_word);
          errors++;
        end
        scrub_read_pending = 1'b0;
      end
      if (scrub.gnt != (scrub.req && !last_redirect
          && !(!last_go && ctrl.fetch_enable && scrub.init_done))) begin
        $display("ERROR: scrub grant %0b with request %0b after redirect %0b, restart %0b",
                 scrub.gnt, scrub.req, last_redirect, !last_go && ctrl.fetch_enable);
        errors++;
      end
      if (scrub.gnt) begin
        scrub_grants++;
        if (!scrub.we) begin
          scrub_read_pending = 1'b1;
          scrub_read_word = scrub.addr;
        end
      end
      last_redirect = ctrl.redirect_valid;
      if (u_dut.fix) stale_fixes++;
      if (u_dut.fix && u_dut.misparse) misparse_fixes++;

      // Error events
      if (event_out.valid) begin
        int word;
        word = (event_out.addr - ITCM_BASE) >> 2;
        if (event_out.unit != UNIT_FRONTEND) begin
          $display("ERROR: event with unit %0d", event_out.unit);
          errors++;
        end
        if (trace_injection) begin
          $display("event class %0d word %0d at edge %0d", event_out.err_class, word, edge_count);
        end
        if (event_out.err_class == ERR_CORRECTED && count_events) begin
          if (single_events.exists(word)) single_events[word]++;
          else single_events[word] = 1;
        end else if (event_out.err_class == ERR_FATAL) begin
          fatal_events++;
          if (word != double_word) begin
            $display("ERROR: fatal event at word %0d, double error placed at %0d", word,
                     double_word);
            errors++;
          end
        end
      end

      // X leaves: commit, or killed by a W redirect
      if (ctrl.redirect_valid && !ctrl.redirect_from_x) begin
        if (x_valid && x_index >= 0) next_index = x_index;
        x_valid = 1'b0;
      end else if (x_valid) begin
        commits++;
        if (x_redirected) x_redirects++;
        last_redirected = x_redirected;
        last_taken = (x_index >= 0) && expect_at(x_index).taken;
        x_valid = 1'b0;
      end

      // D enters X
      if (!ctrl.redirect_valid && fetch.valid && fetch.ready) enter(fetch.pkt);
      edge_count++;
    end
  end

  task automatic enter(input fetch_pkt_t pkt);
    bit      trap_packet;
    expect_t record;
    int      gap;
    bit      odd_wide;
    bit      ref_taken;
    int      ref_target;

    if (bad_pc != '0 && !bad_pending && pkt.pc == bad_pc) begin
      // The only packet from outside the ITCM is its access fault
      if (!pkt.exc.valid || pkt.exc.cause != EXC_INSTR_ACCESS || pkt.exc.tval != bad_pc) begin
        $display("ERROR: fetch at %h gave no access fault", bad_pc);
        errors++;
      end
      bad_pending = 1'b1;
      x_valid = 1'b1;
      x_index = -1;
      x_pkt = pkt;
      return;
    end

    record = expect_at(next_index);
    if (stale_half >= 0 && record.pc_half == stale_half) begin
      // The first run refetches after the stale prediction, three bubbles and
      // one more for a 32-bit instruction at an odd halfword
      if (stale_runs == 0 && !last_redirected && !last_taken && !first_after_reset) begin
        stale_gap = edge_count - last_enter_edge;
        if (stale_gap != 4 + (record.pc_half % 2)) begin
          $display("ERROR: %0d bubbles before the overwritten branch, expected %0d", stale_gap - 1,
                   3 + (record.pc_half % 2));
          errors++;
        end
      end
      stale_runs++;
    end
    if (cfg.removal_pair && pair_stale && record.pc_half == pair_half) begin
      // The first run costs three bubbles for the one F3 refetch
      if (!last_redirected && !last_taken && !first_after_reset) begin
        gap = edge_count - last_enter_edge;
        if (gap != 4) begin
          $display("ERROR: %0d bubbles before the no-op over the jump, expected 3", gap - 1);
          errors++;
        end
        pair_runs++;
      end
      pair_stale = 1'b0;
    end
    if (wide_half >= 0 && record.pc_half == wide_half) begin
      if (wide_runs == 0 && !last_redirected && !last_taken && !first_after_reset) begin
        wide_gap = edge_count - last_enter_edge;
        if (wide_gap != 4 + (record.pc_half % 2)) begin
          $display("ERROR: %0d bubbles before the instruction over the branch, expected %0d",
                   wide_gap - 1, 3 + (record.pc_half % 2));
          errors++;
        end
      end
      wide_runs++;
    end
    // A trap packet carries its pc, its other fields are not defined
    trap_packet = pkt.itcm_fatal || pkt.exc.valid;
    if (pkt.pc != half_to_byte(
            record.pc_half
        ) || (!trap_packet && pkt.instr != record.instr) ||
            (!trap_packet && pkt.compressed != record.compressed) ||
            (!trap_packet && pkt.compressed && pkt.parcel != record.parcel)) begin
      $display(
          "ERROR: %s entry %0d at edge %0d: got pc %h instr %h c%0b, expected pc %h instr %h c%0b",
          cfg.name, next_index, edge_count, pkt.pc, pkt.instr, pkt.compressed, half_to_byte(
          record.pc_half), record.instr, record.compressed);
      errors++;
    end

    // Trap packets must match the placed fault
    if (pkt.itcm_fatal) begin
      int first_word;
      int last_word;
      first_word = record.pc_half >> 1;
      last_word  = (record.pc_half + (record.compressed ? 0 : 1)) >> 1;
      if (double_word != first_word && double_word != last_word) begin
        $display("ERROR: itcm_fatal on pc %h, double error at word %0d", pkt.pc, double_word);
        errors++;
      end
    end
    if (pkt.exc.valid) begin
      word_t expect_tval;
      expect_tval = ((record.pc_half >> 1) == deny_word) ? pkt.pc : pkt.pc + 2;
      if (!cfg.pmp_deny || pkt.exc.cause != EXC_INSTR_ACCESS || pkt.exc.tval != expect_tval) begin
        $display("ERROR: access fault on pc %h tval %h, expected tval %h", pkt.pc, pkt.exc.tval,
                 expect_tval);
        errors++;
      end
    end else if (cfg.pmp_deny && deny_word >= 0 && !deny_hit
        && ((record.pc_half >> 1) == deny_word
            || ((record.pc_half + (record.compressed ? 0 : 1)) >> 1) == deny_word)) begin
      $display("ERROR: pc %h in the denied word fetched without a fault", pkt.pc);
      errors++;
    end

    // Timing against the fixed redirect and prediction costs
    odd_wide = (record.pc_half % 2 == 1) && !record.compressed;
    gap = edge_count - last_enter_edge;
    if (cfg.timing_check) begin
      if (first_after_reset) begin
        if (edge_count - release_edge != 2) begin
          $display("ERROR: first instruction entered X at edge %0d after reset, expected 4",
                   edge_count - release_edge + 2);
          errors++;
        end
      end else if (last_redirected) begin
        if (gap != 5 + int'(odd_wide)) begin
          $display("ERROR: %0d bubbles after a redirect at pc %h, expected %0d", gap - 1, pkt.pc,
                   4 + int'(odd_wide));
          errors++;
        end
      end else if (!(gap == 1 || (gap == 2 && last_taken && odd_wide))) begin
        $display("ERROR: %0d bubbles before pc %h after a %s transfer", gap - 1, pkt.pc,
                 last_taken ? "taken" : "sequential");
        errors++;
      end
    end
    first_after_reset = 1'b0;
    last_enter_edge   = edge_count;

    // Prediction against the program-order predictor
    if (!pkt.exc.valid && !pkt.itcm_fatal) begin
      ref_step(record, ref_taken, ref_target);
      if (pkt.pred_taken != ref_taken || (ref_taken && pkt.pred_target != half_to_byte(
              ref_target
          ))) begin
        pred_mismatches++;
        if (cfg.pred_check) begin
          $display("ERROR: prediction at pc %h: got %0b %h, reference %0b %h", pkt.pc,
                   pkt.pred_taken, pkt.pred_target, ref_taken, half_to_byte(ref_target));
          errors++;
        end
      end
    end

    trace.push_back($sformatf(
                    "%0d %h %h %0b %h",
                    edge_count - release_edge,
                    pkt.pc,
                    pkt.instr,
                    pkt.pred_taken,
                    pkt.bp_meta
                    ));
    x_valid = 1'b1;
    x_index = next_index;
    x_pkt   = pkt;
    next_index++;
  endtask

  // ---------------------------------------------------------------------------
  // BTB REPLICA UPSETS
  // ---------------------------------------------------------------------------
  // A flip is chosen at a rising edge and made at the falling edge after it.
  // The F1 flag alone must be raised at the next rising edge, and the
  // feedback vote must have cleared it one edge later. One flip in four hits
  // the register that holds the BTB write of the next edge.
  localparam int BTB_ENTRY_W = 1 + 8 + 1 + 15 + $bits(
      bp_kind_e
  ) + 2;  // valid tag offset target kind counter
  localparam int BTB_WRITE_W = 1 + 15 + 1 + 15 + $bits(
      bp_kind_e
  ) + 1 + 15;  // training request and removal
  localparam int BTB_WRITE_REGISTER = 64;

  int unsigned upset_state;  // kept apart from the stream generator
  int          btb_flip_entry;
  int          btb_flip_replica;
  int          btb_flip_bit;
  bit          btb_flip_armed;
  bit          btb_repair_check;
  int          btb_flips;
  int          btb_flagged;
  int          btb_write_flips;  // made while a training request was pending

  function automatic int unsigned upset_range(input int unsigned low, input int unsigned high);
    upset_state ^= upset_state << 13;
    upset_state ^= upset_state >> 17;
    upset_state ^= upset_state << 5;
    return low + (upset_state % (high - low + 1));
  endfunction

  for (genvar entry = 0; entry < 64; entry++) begin : g_btb_upset
    always @(negedge clk) begin
      if (btb_flip_armed && btb_flip_entry == entry) begin
        case (btb_flip_replica)
          0: u_dut.u_btb.g_entry[entry].u_entry_q.rep_a_q[btb_flip_bit] ^= 1'b1;
          1: u_dut.u_btb.g_entry[entry].u_entry_q.rep_b_q[btb_flip_bit] ^= 1'b1;
          default: u_dut.u_btb.g_entry[entry].u_entry_q.rep_c_q[btb_flip_bit] ^= 1'b1;
        endcase
      end
    end
  end

  always @(negedge clk) begin
    if (btb_flip_armed && btb_flip_entry == BTB_WRITE_REGISTER) begin
      if (u_dut.btb_write_q.update_valid) btb_write_flips++;
      case (btb_flip_replica)
        0: u_dut.u_btb_write_q.rep_a_q[btb_flip_bit] ^= 1'b1;
        1: u_dut.u_btb_write_q.rep_b_q[btb_flip_bit] ^= 1'b1;
        default: u_dut.u_btb_write_q.rep_c_q[btb_flip_bit] ^= 1'b1;
      endcase
    end
  end

  // Flips stop with event counting, two cycles before the final flag check
  always @(posedge clk) begin
    if (btb_repair_check && tmr_err != '0) begin
      $display("ERROR: flags %b one edge after a flip in BTB entry %0d", tmr_err, btb_flip_entry);
      errors++;
    end
    btb_repair_check = 1'b0;
    if (btb_flip_armed) begin
      btb_flips++;
      if (tmr_err != (stage_flags_t'(1) << STAGE_F1)) begin
        $display("ERROR: flags %b after a flip of replica %0d bit %0d in BTB entry %0d", tmr_err,
                 btb_flip_replica, btb_flip_bit, btb_flip_entry);
        errors++;
      end else begin
        btb_flagged++;
      end
      btb_flip_armed   = 1'b0;
      btb_repair_check = 1'b1;
    end else if (cfg.btb_upsets && running && rst_n && count_events && upset_range(0, 3) == 0) begin
      if (upset_range(0, 3) == 0) begin
        btb_flip_entry = BTB_WRITE_REGISTER;
        btb_flip_bit   = upset_range(0, BTB_WRITE_W - 1);
      end else begin
        btb_flip_entry = upset_range(0, 63);
        btb_flip_bit   = upset_range(0, BTB_ENTRY_W - 1);
      end
      btb_flip_replica = upset_range(0, 2);
      btb_flip_armed   = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // REMOVAL BESIDE A TRAINING
  // ---------------------------------------------------------------------------
  // A 32-bit jump sits one instruction after the head of a loop. While it is a
  // no-op with its entry still valid, F3 drops that entry in the cycle the
  // loop branch, two instructions before it, trains its own entry from X.
  logic [15:0] pair_jump[2];
  logic [31:0] pair_jump_expect;

  function automatic void build_removal_pair();
    image_clear();
    emit_fillers(12, 50);
    if (cursor % 2 != 0) emit16(16'h0001, enc_i(0, 0, 0, 0, OPC_IMM));
    pair_head = cursor;
    emit_filler(0);
    pair_half = cursor;
    emit_direct(CTI_JUMP, 1, 0);
    emit_fillers(3, 50);
    labels[1] = cursor;
    pair_body = cursor;
    emit_fillers(16, 0);
    pair_branch = cursor;
    emit_branch(pair_head, 40, rand_range(0, 1) == 1);
    emit_fillers(4, 50);
    labels[10] = 0;
    emit_direct(CTI_JUMP, 10, 0);
    emit_fillers(2, 50);
    foreach (fixups[index]) patch_direct(fixups[index].position, labels[fixups[index].label]);
    pair_jump[0] = image[pair_half];
    pair_jump[1] = image[pair_half+1];
    pair_jump_expect = ins_expect[pair_half];
  endfunction

  // X is at the start of the loop body, so no parcel of the jump is in flight
  function automatic void pair_toggle();
    int word;
    word = pair_half >> 1;
    if (ins_cti[pair_half] == CTI_JUMP) begin
      ins_cti[pair_half]    = CTI_NONE;
      ins_expect[pair_half] = enc_i(0, 0, 0, 0, OPC_IMM);
      image[pair_half]      = 16'h0013;
      image[pair_half+1]    = 16'h0000;
      pair_stale            = 1'b1;
      pair_overwrites++;
    end else begin
      ins_cti[pair_half]    = CTI_JUMP;
      ins_expect[pair_half] = pair_jump_expect;
      image[pair_half]      = pair_jump[0];
      image[pair_half+1]    = pair_jump[1];
      pair_stale            = 1'b0;
    end
    itcm_golden[word] = encode({image[2*word+1], image[2*word]});
    itcm_mem[word] = itcm_golden[word];
  endfunction

  function automatic int last_half_of(input int half);
    return half + ins_len[half] / 2 - 1;
  endfunction

  // The pair is pending in the BTB write register at one falling edge, and
  // the entries are compared at the next, after the write.
  always @(negedge clk) begin
    if (pair_check) begin
      int branch_index;
      int removed_index;
      branch_index  = (last_half_of(pair_branch) >> 1) & 63;
      removed_index = (last_half_of(pair_half) >> 1) & 63;
      pair_checks++;
      if (u_dut.u_btb.entry_q[removed_index].valid) begin
        $display("ERROR: removed entry %0d still valid with tag %0d target %h", removed_index,
                 u_dut.u_btb.entry_q[removed_index].tag, u_dut.u_btb.entry_q[removed_index].target);
        errors++;
      end
      if (!u_dut.u_btb.entry_q[branch_index].valid
          || (int'(u_dut.u_btb.entry_q[branch_index].tag) != ref_tag[branch_index])
          || (int'(u_dut.u_btb.entry_q[branch_index].offset) != ref_offset[branch_index])
          || (int'(u_dut.u_btb.entry_q[branch_index].target) != ref_target[branch_index])
          || (u_dut.u_btb.entry_q[branch_index].kind != ref_kind[branch_index])
          || (int'(u_dut.u_btb.entry_q[branch_index].counter) != ref_counter[branch_index])
          || !ref_valid[branch_index]) begin
        $display(
            "ERROR: trained entry %0d is %0b/%0d/%0d/%h/%0d/%0d, reference %0b/%0d/%0d/%h/%0d/%0d",
            branch_index, u_dut.u_btb.entry_q[branch_index].valid,
            u_dut.u_btb.entry_q[branch_index].tag, u_dut.u_btb.entry_q[branch_index].offset,
            u_dut.u_btb.entry_q[branch_index].target, u_dut.u_btb.entry_q[branch_index].kind,
            u_dut.u_btb.entry_q[branch_index].counter, ref_valid[branch_index],
            ref_tag[branch_index], ref_offset[branch_index], ref_target[branch_index],
            ref_kind[branch_index], ref_counter[branch_index]);
        errors++;
      end
      pair_check = 1'b0;
    end
    if (cfg.removal_pair && running && rst_n && u_dut.btb_write_q.update_valid
        && u_dut.btb_write_q.invalidate_valid) begin
      int trained_half;
      int removed_half;
      trained_half = int'(u_dut.btb_write_q.update_half);
      removed_half = int'(u_dut.btb_write_q.invalidate_half);
      if (trained_half != last_half_of(
              pair_branch
          ) || removed_half != last_half_of(
              pair_half
          )) begin
        $display("ERROR: removal of half %0d beside training of half %0d", removed_half,
                 trained_half);
        errors++;
      end else begin
        pair_check = 1'b1;
        pair_events++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // EMPTY FRONT END
  // ---------------------------------------------------------------------------
  // Once ctrl.empty is high with fetch held, nothing more is loaded into D.
  // With fetch and D held since the last fetch read, it is high eight cycles
  // after that read at the latest. The fetch outside the ITCM is not seen on
  // the port, so the bound is not checked in that scenario.
  localparam int EMPTY_BOUND = 8;

  int hold_left;
  int holds;
  int bound_checks;
  int stranded_drops;
  int since_fetch;
  bit bound_applies;
  bit empty_load_check;
  bit empty_stay_check;

  // Release timing. When the last hold cycle t finds the front end and D
  // empty and no redirect, the held address is read in t+1 and its
  // instruction is in D in t+4, or in t+5 when it is a 32-bit instruction at
  // an address with bit 1 set, as after a redirect. That includes the
  // instruction whose lone first parcel the hold dropped.
  int release_wait;  // cycles since the last hold cycle, 0 when no check is armed
  int release_checks;
  int release_drops;  // checks after a hold that dropped a lone parcel
  bit hold_dropped;
  word_t dropped_pc;
  bit last_held;
  bit last_release_ready;

  always @(posedge clk) begin
    if (!rst_n || !running || restart_sweep) begin
      since_fetch      = 0;
      bound_applies    = 1'b0;
      empty_load_check = 1'b0;
      empty_stay_check = 1'b0;
      release_wait     = 0;
      last_held        = 1'b0;
      hold_dropped     = 1'b0;
    end else begin
      bit held;
      bit d_held;
      held   = !(ctrl.fetch_enable && scrub.init_done);
      d_held = fetch.valid && !fetch.ready;

      if (empty_load_check && fetch.valid) begin
        $display("ERROR: instruction at pc %h loaded into D after ctrl.empty at edge %0d",
                 fetch.pkt.pc, edge_count);
        errors++;
      end
      if (empty_stay_check && !ctrl.empty) begin
        $display("ERROR: ctrl.empty fell with fetch held at edge %0d", edge_count);
        errors++;
      end
      if (!cfg.outside_fetch && bound_applies && since_fetch >= EMPTY_BOUND) begin
        if (since_fetch == EMPTY_BOUND) bound_checks++;
        if (!ctrl.empty) begin
          $display("ERROR: ctrl.empty low %0d cycles after the last fetch read at edge %0d",
                   since_fetch, edge_count);
          errors++;
        end
      end
      if (u_dut.stranded) stranded_drops++;

      if (cfg.fetch_holds) begin
        if (!held && last_held && last_release_ready) release_wait = 1;
        else if (release_wait > 0) release_wait++;
        if (release_wait > 0 && (held || ctrl.redirect_valid)) begin
          release_wait = 0;
        end else if (release_wait > 0 && fetch.valid) begin
          int expected;
          expected = (fetch.pkt.pc[1] && !fetch.pkt.compressed) ? 5 : 4;
          if (release_wait != expected || (hold_dropped && fetch.pkt.pc != dropped_pc)) begin
            $display(
                "ERROR: pc %h in D %0d cycles after the last hold cycle, expected %0d, drop %0b at %h",
                fetch.pkt.pc, release_wait, expected, hold_dropped, dropped_pc);
            errors++;
          end
          release_checks++;
          if (hold_dropped) release_drops++;
          release_wait = 0;
        end
        if (held && (!last_held || ctrl.redirect_valid)) hold_dropped = 1'b0;
        if (held && u_dut.stranded && !ctrl.redirect_valid) begin
          hold_dropped = 1'b1;
          dropped_pc   = u_dut.cur_pc_q;
        end
        last_release_ready = held && ctrl.empty && !fetch.valid && !ctrl.redirect_valid;
        last_held = held;
      end

      empty_load_check = ctrl.empty && held && !d_held;
      empty_stay_check = ctrl.empty && held;
      if (itcm.req && !itcm.we && !scrub.gnt) begin
        since_fetch   = 1;
        bound_applies = !d_held;
      end else begin
        if (since_fetch > 0 && since_fetch <= EMPTY_BOUND) since_fetch++;
        bound_applies = bound_applies && held && !d_held;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RESTART AGAINST THE SCRUB PHASE
  // ---------------------------------------------------------------------------
  // The unit leaves reset or hold in cycle RESTART_CYCLE of a case, with the
  // scrub window at every phase. The scrubber model raises its request in the
  // first cycle of a window and holds it until granted, as the scrubber does.
  localparam int RESTART_CYCLE = 40;
  localparam int RESTART_CASE_CYCLES = RESTART_CYCLE + 40;
  localparam int RESTART_KINDS = 5;

  typedef enum int {
    RESTART_RESET,       // reset ends with fetch enabled
    RESTART_RUN,         // fetch enable rises after reset
    RESTART_INIT,        // init_done rises with fetch enabled
    RESTART_CONTROLLED,  // reset and fetch enable end together after a running stretch
    RESTART_REDIRECT     // as RESTART_RUN, with a redirect two cycles before the release
  } restart_kind_e;

  bit            restart_sweep;
  restart_kind_e sweep_kind;
  int            sweep_phase;
  int            sweep_cycle;
  int            sweep_driven;
  int            sweep_errors;
  bit            sweep_req;
  bit            sweep_we;
  tcm_addr_t     sweep_addr;
  int            sweep_window;
  int            sweep_windows;
  int            sweep_late_grants;
  bit            sweep_last_redirect;
  bit            sweep_last_go;
  bit            sweep_request_at_release;
  int            sweep_first_d;
  int            sweep_conflicts;

  function automatic void sweep_error(input string text);
    $display("ERROR: restart %s phase %0d cycle %0d: %s", sweep_kind.name(), sweep_phase,
             sweep_cycle - RESTART_CYCLE, text);
    errors++;
    sweep_errors++;
  endfunction

  // Ports for cycle sweep_cycle, set at the falling edge before it
  function automatic void drive_restart();
    int cycle;
    cycle = sweep_cycle;
    // The case start and the falling-edge driver can both call this
    if (cycle == sweep_driven) return;
    sweep_driven = cycle;

    ctrl_idle();
    fetch.ready = 1'b1;

    case (sweep_kind)
      RESTART_RESET: begin
        rst_n = (cycle >= RESTART_CYCLE);
        ctrl.fetch_enable = 1'b1;
        scrub.init_done = 1'b1;
      end
      RESTART_RUN, RESTART_REDIRECT: begin
        rst_n = (cycle >= 3);
        ctrl.fetch_enable = (cycle >= RESTART_CYCLE);
        scrub.init_done = 1'b1;
        if (sweep_kind == RESTART_REDIRECT && cycle == RESTART_CYCLE - 2) begin
          ctrl.redirect_valid = 1'b1;
          ctrl.redirect_pc    = RESET_PC;
        end
      end
      RESTART_INIT: begin
        rst_n = (cycle >= 3);
        ctrl.fetch_enable = 1'b1;
        scrub.init_done = (cycle >= RESTART_CYCLE);
      end
      default: begin
        // Quiesce, then the reset pulse, as in a controlled reset
        rst_n = (cycle < RESTART_CYCLE - 4) || (cycle >= RESTART_CYCLE);
        ctrl.fetch_enable = (cycle >= 3) && ((cycle < RESTART_CYCLE - 9) || (cycle >= RESTART_CYCLE));
        scrub.init_done = 1'b1;
      end
    endcase

    // Scrubber: zeroing writes before init_done, then one walk slot per window
    if (!scrub.init_done) begin
      sweep_req  = rst_n;
      sweep_we   = 1'b1;
      sweep_addr = tcm_addr_t'(cycle);
    end else if ((cycle - RESTART_CYCLE + sweep_phase) % 16 == 0) begin
      if (sweep_req) sweep_error("walk request of the last window never granted");
      sweep_req = 1'b1;
      sweep_we = 1'b0;
      sweep_addr = tcm_addr_t'(rand_range(0, cursor / 2));
      sweep_window = cycle;
      sweep_windows++;
    end
    scrub.req   = sweep_req;
    scrub.we    = sweep_we;
    scrub.window = 1'b0;
    scrub.addr  = sweep_addr;
    scrub.wdata = itcm_golden[sweep_addr];
  endfunction

  always @(posedge clk) begin
    if (restart_sweep) begin
      bit go;
      bit expect_gnt;
      go = rst_n && ctrl.fetch_enable && scrub.init_done;

      // Grant rule of the port, from the previous cycle's redirect and hold
      expect_gnt = scrub.req && !sweep_last_redirect && !(go && !sweep_last_go);
      if (scrub.gnt != expect_gnt) begin
        sweep_error($sformatf("scrub grant %0b, expected %0b", scrub.gnt, expect_gnt));
      end
      if (!go && itcm.req && !itcm.we && !scrub.gnt) sweep_error("fetch read while held");

      // The reset PC is read in the release cycle and the scrubber follows
      if (sweep_cycle == RESTART_CYCLE) begin
        sweep_request_at_release = scrub.req;
        if (scrub.req) sweep_conflicts++;
        if (!(itcm.req && !itcm.we && !scrub.gnt && itcm.addr == RESET_PC[TCM_ADDR_W+1:2])) begin
          sweep_error("no fetch of the reset PC in the release cycle");
        end
      end
      if (sweep_cycle == RESTART_CYCLE + 1 && sweep_request_at_release && !scrub.gnt) begin
        sweep_error("scrub request of the release cycle not granted in the next one");
      end

      if (scrub.gnt && scrub.init_done) begin
        if (sweep_cycle - sweep_window > 15) begin
          sweep_error($sformatf(
                      "walk slot granted %0d cycles into its window", sweep_cycle - sweep_window));
          sweep_late_grants++;
        end
        sweep_req = 1'b0;
      end
      if (scrub.gnt && !scrub.init_done) sweep_req = 1'b0;

      // Constant restart latency: the reset PC in D three cycles later
      if (sweep_cycle >= RESTART_CYCLE && fetch.valid && sweep_first_d < 0) begin
        sweep_first_d = sweep_cycle - RESTART_CYCLE;
        if (sweep_first_d != 3 || fetch.pkt.pc != RESET_PC) begin
          sweep_error($sformatf(
                      "first instruction in D %0d cycles after the release, pc %h",
                      sweep_first_d,
                      fetch.pkt.pc
                      ));
        end
      end

      sweep_last_redirect = ctrl.redirect_valid;
      sweep_last_go = go;
      sweep_cycle++;
    end
  end

  task automatic run_restart_sweep();
    int start_errors;
    int cases;
    @(negedge clk);
    running = 1'b0;
    rst_n   = 1'b0;
    stage_reset();
    rng_state = seed_of({"restart-scrub", seed_suffix});
    build_random(24, 55, 0);
    load_image();
    pmp.cfg = '0;
    pmp.addr = '0;
    pmp.fetch_priv = PRIV_M;
    pmp.data_priv = PRIV_M;
    start_errors = errors;
    sweep_conflicts = 0;
    sweep_windows = 0;
    sweep_late_grants = 0;
    cases = 0;
    for (int kind = 0; kind < RESTART_KINDS; kind++) begin
      for (int phase = 0; phase < 16; phase++) begin
        @(negedge clk);
        sweep_kind = restart_kind_e'(kind);
        sweep_phase = phase;
        sweep_cycle = 0;
        sweep_driven = -1;
        sweep_errors = 0;
        sweep_req = 1'b0;
        sweep_we = 1'b0;
        sweep_addr = '0;
        sweep_window = 0;
        sweep_last_redirect = 1'b0;
        sweep_last_go = 1'b0;
        sweep_request_at_release = 1'b0;
        sweep_first_d = -1;
        restart_sweep = 1'b1;
        drive_restart();
        wait (sweep_cycle == RESTART_CASE_CYCLES);
        @(negedge clk);
        restart_sweep = 1'b0;
        rst_n = 1'b0;
        scrub.req = 1'b0;
        if (sweep_first_d < 0) sweep_error("nothing reached D after the release");
        cases++;
      end
    end
    // Phase 0 of every kind, and phase 1 behind the redirect
    if (sweep_conflicts != RESTART_KINDS + 1) begin
      $display("ERROR: a scrub request met the release in %0d cases, expected %0d",
               sweep_conflicts, RESTART_KINDS + 1);
      errors++;
    end
    $display("%-16s cases %4d  requests at the release %3d  walk slots %4d  %s", "restart-scrub",
             cases, sweep_conflicts, sweep_windows, (errors == start_errors) ? "PASS" : "FAIL");
  endtask

  // ---------------------------------------------------------------------------
  // SCENARIO RUNNER
  // ---------------------------------------------------------------------------
  task automatic run_scenario(input scenario_t settings, input string program_kind,
                              input int min_gap);
    int start_errors;
    int limit;
    int reset_at;
    @(negedge clk);
    running = 1'b0;
    rst_n   = 1'b0;
    stage_reset();
    cfg = settings;
    rng_state = seed_of({settings.name, seed_suffix});
    upset_state = seed_of({settings.name, seed_suffix, "/upsets"});
    btb_flips = 0;
    btb_flagged = 0;
    btb_write_flips = 0;
    btb_flip_armed = 1'b0;
    btb_repair_check = 1'b0;
    if (program_kind == "chain") build_call_chain(min_gap);
    else if (program_kind == "ras") build_ras_repair();
    else if (program_kind == "stale") build_stale();
    else if (program_kind == "pair") build_removal_pair();
    else build_random(program_kind == "long" ? 30 : 24, program_kind == "wide" ? 10 : 55, min_gap);
    load_image();

    pmp.cfg = '0;
    pmp.addr = '0;
    pmp.fetch_priv = PRIV_M;
    pmp.data_priv = PRIV_M;
    scrub.init_done = 1'b1;
    start_errors = errors;
    trace.delete();
    commits = 0;
    x_redirects = 0;
    pred_mismatches = 0;
    pending_word = -1;
    double_word = -1;
    double_hit = 1'b0;
    deny_word = -1;
    deny_hit = 1'b0;
    inject_wait = 30;
    single_events.delete();
    reported_words = 0;
    fatal_events = 0;
    bad_pc = '0;
    stale_half = -1;
    stale_fixes = 0;
    stale_runs = 0;
    stale_gap = 0;
    wide_half = -1;
    wide_runs = 0;
    wide_gap = 0;
    misparse_fixes = 0;
    pair_visits = 0;
    pair_stale = 1'b0;
    pair_overwrites = 0;
    pair_runs = 0;
    pair_events = 0;
    pair_checks = 0;
    pair_check = 1'b0;
    hold_left = 0;
    holds = 0;
    bound_checks = 0;
    stranded_drops = 0;
    release_checks = 0;
    release_drops = 0;
    w_gap = 0;
    w_wait = 20;
    wb_writes = 0;
    scrub_grants = 0;
    scrub_read_pending = 1'b0;
    last_redirect = 1'b0;
    reset_at = settings.reset_mid ? int'(rand_range(150, 400)) : -1;

    repeat (3) @(negedge clk);
    rst_n        = 1'b1;
    running      = 1'b1;
    count_reads  = 1'b1;
    count_events = 1'b1;

    limit        = 0;
    while (commits < settings.commits && limit < settings.commits * 20) begin
      @(negedge clk);
      limit++;
      if (limit == reset_at) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        stage_reset();
        rst_n = 1'b1;
      end
    end
    // Reads from here on are not counted, events still in flight are
    count_reads = 1'b0;
    repeat (2) @(negedge clk);
    count_events = 1'b0;
    repeat (2) @(negedge clk);

    if (commits < settings.commits) begin
      $display("ERROR: %s stalled after %0d commits", settings.name, commits);
      errors++;
    end
    if (settings.inject_single) begin
      for (int word = 0; word < TCM_WORDS; word++) check_word(word);
      if (reported_words == 0 || wb_writes == 0) begin
        $display("ERROR: no corrected word was reported or written back");
        errors++;
      end
    end
    if (settings.inject_double && (!double_hit || fatal_events == 0)) begin
      $display("ERROR: the double error was not flagged");
      errors++;
    end
    if (settings.pmp_deny && !deny_hit) begin
      $display("ERROR: the denied word raised no access fault");
      errors++;
    end
    if (settings.outside_fetch && !bad_pending) begin
      $display("ERROR: the fetch outside the ITCM raised no access fault");
      errors++;
    end
    if (settings.stale_code) begin
      $display("stale entry at %h: %0d runs, %0d refetches, gap %0d", half_to_byte(stale_half),
               stale_runs, stale_fixes, stale_gap);
    end
    if (settings.stale_code) begin
      $display("misparse at %h: %0d runs, %0d refetches, gap %0d", half_to_byte(wide_half),
               wide_runs, misparse_fixes, wide_gap);
    end
    if (settings.stale_code && (wide_runs == 0 || misparse_fixes == 0 || wide_gap == 0)) begin
      $display("ERROR: the instruction written over a predicted parcel was not refetched");
      errors++;
    end
    if (settings.stale_code && (stale_runs == 0 || stale_fixes == 0 || stale_gap == 0)) begin
      $display("ERROR: the overwritten branch ran %0d times with %0d refetches", stale_runs,
               stale_fixes);
      errors++;
    end
    if (settings.btb_upsets) begin
      $display("BTB upsets: %0d flips, %0d flagged on F1, %0d with a training request pending",
               btb_flips, btb_flagged, btb_write_flips);
    end
    if (settings.btb_upsets && (btb_flips == 0 || btb_flagged != btb_flips)) begin
      $display("ERROR: %0d BTB replica flips, %0d flagged on F1", btb_flips, btb_flagged);
      errors++;
    end
    if (settings.btb_upsets && btb_write_flips == 0) begin
      $display("ERROR: no flip while a BTB training request was pending");
      errors++;
    end
    if (settings.removal_pair) begin
      $display("removal beside training: %0d no-ops written, %0d run, %0d pairs, %0d checked",
               pair_overwrites, pair_runs, pair_events, pair_checks);
    end
    if (settings.removal_pair && (pair_events == 0 || pair_checks != pair_events)) begin
      $display("ERROR: no removal met a training of another entry");
      errors++;
    end
    if (settings.fetch_holds) begin
      $display("fetch holds: %0d holds, %0d bound checks, %0d stranded parcels dropped", holds,
               bound_checks, stranded_drops);
      $display("release timing: %0d checks, %0d after a dropped lone parcel", release_checks,
               release_drops);
    end
    if (settings.fetch_holds && (release_checks == 0 || release_drops == 0)) begin
      $display("ERROR: no release timing was checked after a dropped lone parcel");
      errors++;
    end
    if (settings.fetch_holds && (bound_checks == 0 || stranded_drops == 0)) begin
      $display("ERROR: no hold reached the empty bound or dropped a stranded parcel");
      errors++;
    end
    if (settings.scrub_traffic && scrub_grants == 0) begin
      $display("ERROR: the scrubber was never granted");
      errors++;
    end
    if (tmr_err != '0) begin
      $display("ERROR: replica disagreement without an upset");
      errors++;
    end
    $display(
        "%-16s commits %5d  X redirects %4d  prediction mismatches %4d  events %0d/%0d  write-backs %0d  %s",
        settings.name, commits, x_redirects, pred_mismatches, reported_words, fatal_events,
        wb_writes, (errors == start_errors) ? "PASS" : "FAIL");
  endtask

  // The scenario body with the program generators is too large to be copied
  // for each scenario, as Verilator does when it inlines a task at every call.
  // It is called once, here, by a process that run() hands each scenario to
  // and waits for within the same time step.
  scenario_t request_settings;
  string     request_program;
  int        request_gap;
  bit        request_pending;

  task automatic run(input scenario_t settings, input string program_kind, input int min_gap);
    request_settings = settings;
    request_program  = program_kind;
    request_gap      = min_gap;
    request_pending  = 1'b1;
    wait (!request_pending);
  endtask

  initial begin
    forever begin
      wait (request_pending);
      run_scenario(request_settings, request_program, request_gap);
      request_pending = 1'b0;
    end
  end

  function automatic void compare_traces(input string name);
    int length;
    length = (trace.size() < trace_clean.size()) ? trace.size() : trace_clean.size();
    for (int index = 0; index < length; index++) begin
      if (trace[index] != trace_clean[index]) begin
        $display("ERROR: %s with ITCM upsets differs at entry %0d: '%s' against clean '%s'", name,
                 index, trace[index], trace_clean[index]);
        errors++;
        return;
      end
    end
  endfunction

  function automatic scenario_t plain(input string name);
    scenario_t settings;
    settings.name          = name;
    settings.commits       = 3000;
    settings.ready_percent = 100;
    settings.w_sweep       = 1'b0;
    settings.timing_check  = 1'b1;
    settings.pred_check    = 1'b0;
    settings.inject_single = 1'b0;
    settings.inject_double = 1'b0;
    settings.pmp_deny      = 1'b0;
    settings.outside_fetch = 1'b0;
    settings.reset_mid     = 1'b0;
    settings.scrub_traffic = 1'b0;
    settings.stale_code    = 1'b0;
    settings.btb_upsets    = 1'b0;
    settings.removal_pair  = 1'b0;
    settings.fetch_holds   = 1'b0;
    return settings;
  endfunction

  // Other seeds are named on the command line (+seed=NAME)
  string seed_suffix;

  initial begin
    scenario_t settings;
    if (!$value$plusargs("seed=%s", seed_suffix)) seed_suffix = "";
    trace_injection = $test$plusargs("trace_injection");
    errors = 0;
    running = 1'b0;
    restart_sweep = 1'b0;
    edge_count = 0;
    last_enter_edge = 0;

    // Mixed stream with fixed costs, then the same with ITCM upsets
    settings = plain("rvc-mix");
    run(settings, "random", 0);
    trace_clean = trace;
    settings.inject_single = 1'b1;
    run(settings, "random", 0);
    compare_traces("rvc-mix");

    settings = plain("wide-stream");
    run(settings, "wide", 0);
    trace_clean = trace;
    settings.inject_single = 1'b1;
    run(settings, "wide", 0);
    compare_traces("wide-stream");

    // Predictor against the program-order reference
    settings = plain("predictor");
    settings.pred_check = 1'b1;
    run(settings, "long", 16);
    settings = plain("call-chain");
    settings.pred_check = 1'b1;
    run(settings, "chain", 16);
    settings = plain("ras-repair");
    settings.pred_check = 1'b1;
    run(settings, "ras", 0);

    // BTB replica flips are masked and flagged on F1
    settings = plain("btb-upsets");
    settings.pred_check = 1'b1;
    run(settings, "long", 16);
    trace_clean = trace;
    settings.btb_upsets = 1'b1;
    run(settings, "long", 16);
    compare_traces("btb-upsets");

    // Backpressure, redirects at every offset, reset in mid-stream
    settings = plain("redirect-sweep");
    settings.timing_check = 1'b0;
    settings.w_sweep = 1'b1;
    settings.ready_percent = 70;
    run(settings, "random", 0);
    settings = plain("reset-mid");
    settings.reset_mid = 1'b1;
    run(settings, "random", 0);
    settings = plain("backpressure");
    settings.timing_check = 1'b0;
    settings.ready_percent = 40;
    run(settings, "long", 0);

    // Faults
    settings = plain("double-bit");
    settings.timing_check = 1'b0;
    settings.inject_double = 1'b1;
    run(settings, "random", 0);
    settings = plain("pmp-deny");
    settings.timing_check = 1'b0;
    settings.pmp_deny = 1'b1;
    run(settings, "random", 0);
    settings = plain("outside-itcm");
    settings.timing_check = 1'b0;
    settings.outside_fetch = 1'b1;
    run(settings, "random", 0);
    settings = plain("scrub-slots");
    settings.timing_check = 1'b0;
    settings.scrub_traffic = 1'b1;
    settings.ready_percent = 80;
    run(settings, "random", 0);

    // Fetch held with instructions still queued
    settings = plain("fetch-holds");
    settings.timing_check = 1'b0;
    settings.fetch_holds = 1'b1;
    run(settings, "random", 0);

    // First fetch after reset or hold against a scrub slot in every phase
    run_restart_sweep();

    settings = plain("stale-entry");
    settings.timing_check = 1'b0;
    settings.stale_code = 1'b1;
    run(settings, "stale", 0);

    // F3 removal and X training of different entries in one cycle
    settings = plain("removal-pair");
    settings.timing_check = 1'b0;
    settings.pred_check = 1'b1;
    settings.removal_pair = 1'b1;
    run(settings, "pair", 0);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
