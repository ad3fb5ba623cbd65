// Quiet signal of gs_core with fetch stopped around a wfi, a store and a drain time-out.
module tb_core_quiet;
  import gs_pkg::*;

  localparam int RESET_CYCLES = 3;
  localparam int CASE_CYCLES = 160;
  localparam int FIRST_OFFSET = -3;
  localparam int LAST_OFFSET = 8;
  localparam int LOOP_CYCLES = 500;
  localparam int FIRST_HOLD = 40;
  localparam int HOLD_STARTS = 96;
  localparam int HOLD_LENGTHS[6] = '{1, 2, 3, 4, 7, 12};
  localparam int STORE_FIRST_STOP = 4;
  localparam int STORE_LAST_STOP = 24;
  localparam int TIMEOUT_QUIESCE_DELAY = 12;
  localparam int TIMEOUT_OWED_CYCLES = 60;
  localparam int TIMEOUT_DRAIN_CYCLES = 40;

  // sw a0 into the DTCM, then a jump that the BTB misses onto a wfi, so the
  // wfi reaches M with X and W empty behind the redirect bubbles
  localparam int PROGRAM_WORDS = 7;
  localparam word_t PROGRAM[PROGRAM_WORDS] = '{
      32'h2000_05b7,  // lui  a1, 0x20000
      32'h0550_0513,  // addi a0, x0, 0x55
      32'h00a5_a023,  // sw   a0, 0(a1)
      32'h0080_006f,  // jal  x0, +8
      32'h0000_0013,  // nop
      32'h1050_0073,  // wfi
      32'h0000_0013  // nop
  };
  localparam int WFI_WORD = 5;

  // A DTCM store followed by nops, so nothing closes its interval
  localparam int STORE_WORDS = 3;
  localparam word_t STORE[STORE_WORDS] = '{
      32'h2000_05b7,  // lui  a1, 0x20000
      32'h0550_0513,  // addi a0, x0, 0x55
      32'h04a5_a023  // sw   a0, 0x40(a1)
  };
  localparam word_t STORE_ADDR = 32'h2000_0040;

  // An AXI memory store, then a loop of DTCM stores that keeps W busy
  localparam int SPIN_WORDS = 7;
  localparam word_t SPIN[SPIN_WORDS] = '{
      32'h4000_15b7,  // lui  a1, 0x40001
      32'h2000_06b7,  // lui  a3, 0x20000
      32'h0550_0513,  // addi a0, x0, 0x55
      32'h10a5_a023,  // sw   a0, 0x100(a1)
      32'h04c6_a023,  // spin: sw a2, 0x40(a3)
      32'h0016_0613,  // addi a2, a2, 1
      32'hff9f_f06f  // jal  x0, spin
  };

  typedef enum int {
    PROGRAM_WFI,
    PROGRAM_LOOP,
    PROGRAM_STORE,
    PROGRAM_SPIN
  } program_e;

  // A loop of compressed and 32-bit instructions, every 32-bit one at an odd
  // halfword, with a DTCM store and load, a forward branch, a call and a
  // return (rv32imc, built with the GNU assembler)
  localparam int LOOP_WORDS = 17;
  localparam word_t LOOP[LOOP_WORDS] = '{
      32'h2000_05b7,  // 00 lui a1,0x20000
      32'h0293_4501,  // 04 c.li a0,0 / 06 addi t0,zero,3
      32'h4781_0030,  // 0a c.li a5,0
      32'h0613_0505,  // 0c loop: c.addi a0,1 / 0e addi a2,a0,0x123
      32'h86b2_1235,  // 12 c.mv a3,a2
      32'h00d5_a023,  // 14 sw a3,0(a1)
      32'ha703_0591,  // 18 c.addi a1,4 / 1a lw a4,-4(a1)
      32'h87b3_ffc5,  // 1e add a5,a5,a4
      32'h8b1d_00e7,  // 22 c.andi a4,7
      32'hc793_c319,  // 24 c.beqz a4,skip / 26 xori a5,a5,0x55
      32'h0001_0557,  // 2a skip: c.nop
      32'hfff2_8293,  // 2c addi t0,t0,-1
      32'hfc02_9ee3,  // 30 bnez t0,loop
      32'h0060_00ef,  // 34 jal ra,sub
      32'h8813_b7e1,  // 38 c.j 0 / 3a sub: addi a6,a5,1
      32'h080a_0017,  // 3e c.slli a6,2
      32'h0000_8082  // 40 c.jr ra
  };

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic fetch_enable = 1'b0;
  logic quiesce = 1'b0;
  always #1 clk = ~clk;

  gs_tcm_if itcm ();
  gs_tcm_if dtcm ();
  gs_scrub_if itcm_scrub ();
  gs_scrub_if dtcm_scrub ();
  gs_axi_if axi ();
  gs_dev_if dev ();
  gs_timer_if timer ();

  unit_events_t [NUM_UNITS-1:0] events;
  stage_flags_t                 stage_flags;
  unit_flags_t                  unit_flags;
  logic                         stores_idle;
  logic                         quiet;

  gs_core u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .core_rst_ni   (rst_n),
      .hart_id_i     (32'h0),
      .irq_i         ('0),
      .itcm          (itcm),
      .dtcm          (dtcm),
      .itcm_scrub    (itcm_scrub),
      .dtcm_scrub    (dtcm_scrub),
      .axi           (axi),
      .dev           (dev),
      .timer         (timer),
      .fetch_enable_i(fetch_enable),
      .quiesce_i     (quiesce),
      .event_o       (events),
      .stage_flag_o  (stage_flags),
      .unit_flag_o   (unit_flags),
      .stores_idle_o (stores_idle),
      .quiet_o       (quiet)
  );

  // IDLE PORTS
  assign itcm_scrub.req       = 1'b0;
  assign itcm_scrub.we        = 1'b0;
  assign itcm_scrub.window    = 1'b0;
  assign itcm_scrub.addr      = '0;
  assign itcm_scrub.wdata     = '0;
  assign itcm_scrub.init_done = 1'b1;
  assign dtcm_scrub.req       = 1'b0;
  assign dtcm_scrub.we        = 1'b0;
  assign dtcm_scrub.window    = 1'b0;
  assign dtcm_scrub.addr      = '0;
  assign dtcm_scrub.wdata     = '0;
  assign dtcm_scrub.init_done = 1'b1;

  assign axi.awready          = 1'b1;
  assign axi.wready           = 1'b1;
  assign axi.bresp            = '0;
  assign axi.arready          = 1'b1;
  assign axi.rid              = '0;
  assign axi.rdata            = '0;
  assign axi.rresp            = '0;
  assign axi.rlast            = 1'b0;
  assign axi.rvalid           = 1'b0;
  assign dev.req_ready        = 1'b1;
  assign dev.rsp_valid        = 1'b0;
  assign dev.rsp_rdata        = '0;
  assign dev.rsp_err          = 1'b0;
  assign timer.mtime          = '0;
  assign timer.timer_irq      = 1'b0;

  // AXI WRITE RESPONSE
  // Write responses are owed until answer_writes is set
  logic                answer_writes;
  int                  writes_owed;
  int                  write_cycle;
  logic [AXI_ID_W-1:0] write_id;

  assign axi.bvalid = answer_writes && (writes_owed != 0);
  assign axi.bid    = write_id;

  always @(posedge clk) begin
    if (!rst_n) begin
      writes_owed = 0;
    end else begin
      if (axi.awvalid && axi.awready) begin
        writes_owed++;
        write_id = axi.awid;
        if (write_cycle < 0) write_cycle = cycle;
      end
      if (axi.bvalid && axi.bready) writes_owed--;
    end
  end

  // ---------------------------------------------------------------------------
  // TCM MODELS
  // ---------------------------------------------------------------------------
  code_t itcm_mem[TCM_WORDS];
  code_t dtcm_mem[TCM_WORDS];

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
      if (itcm.we) itcm_mem[itcm.addr] <= itcm.wdata;
      itcm.rdata <= itcm_mem[itcm.addr];
    end
    if (dtcm.req) begin
      if (dtcm.we) dtcm_mem[dtcm.addr] <= dtcm.wdata;
      dtcm.rdata <= dtcm_mem[dtcm.addr];
    end
  end

  task automatic load_memories(input program_e image);
    for (int word = 0; word < TCM_WORDS; word++) begin
      word_t instr;
      instr = 32'h0000_0013;
      case (image)
        PROGRAM_LOOP:  if (word < LOOP_WORDS) instr = LOOP[word];
        PROGRAM_STORE: if (word < STORE_WORDS) instr = STORE[word];
        PROGRAM_SPIN:  if (word < SPIN_WORDS) instr = SPIN[word];
        default:       if (word < PROGRAM_WORDS) instr = PROGRAM[word];
      endcase
      itcm_mem[word] = encode(instr);
      dtcm_mem[word] = encode('0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // DRAINED RULE
  // ---------------------------------------------------------------------------
  // The load window opens in the second of two quiet cycles with fetch stopped.
  // From then on nothing may commit or be released, and quiet_o must stay high.
  // Without quiesce every committed DTCM store must be in the DTCM by then,
  // because a window write must be newer than every store of the core.
  int cycle;
  int errors;
  int case_errors;
  int redirect_cycle;
  int wfi_request_cycle;
  int drained_cycle;
  int wfi_in_w_cycle;
  bit quiet_q;
  bit checking;

  always @(posedge clk) begin
    if (!rst_n || !checking) begin
      quiet_q = 1'b0;
    end else begin
      bit drained;
      drained = quiet && quiet_q && !fetch_enable;
      if (fetch_enable) drained_cycle = -1;
      if (drained && drained_cycle < 0) begin
        drained_cycle = cycle;
        if (!quiesce) check_committed_stores();
      end
      if (wfi_in_w_cycle < 0 && u_dut.wb.valid && u_dut.wb.pkt.ctrl.wfi) wfi_in_w_cycle = cycle;
      if (redirect_cycle < 0 && u_dut.fe_ctrl.redirect_valid) redirect_cycle = cycle;
      if (itcm.req && !itcm.we && itcm.addr == tcm_addr_t'(WFI_WORD) && redirect_cycle >= 0
          && wfi_request_cycle < 0) begin
        wfi_request_cycle = cycle;
      end
      if (drained_cycle >= 0 && cycle > drained_cycle) begin
        if (!quiet) case_error("quiet_o fell");
        if (u_dut.ckpt.release_valid) case_error("interval released");
        if (u_dut.ckpt.commit) case_error("commit");
        if (u_dut.u_lsu.u_dtcm.store_write_o) case_error("store written to the DTCM");
      end
      quiet_q = quiet;
    end
    cycle++;
  end

  // Committed DTCM words, as the trace reports them
  word_t committed_store[tcm_addr_t];

  always @(posedge clk) begin
    if (!rst_n || !checking) begin
      committed_store.delete();
    end else if (u_dut.trace.commit && u_dut.trace.mem_we
                 && addr_region(u_dut.trace.mem_addr) == REGION_DTCM) begin
      tcm_addr_t word;
      word_t     value;
      word  = tcm_addr_t'(u_dut.trace.mem_addr[31:2]);
      value = committed_store.exists(word) ? committed_store[word] : '0;
      for (int lane = 0; lane < 4; lane++) begin
        if (u_dut.trace.mem_strb[lane]) value[lane*8+:8] = u_dut.trace.mem_wdata[lane*8+:8];
      end
      committed_store[word] = value;
    end
  end

  function automatic void check_committed_stores();
    foreach (committed_store[word]) begin
      if (dtcm_mem[word][XLEN-1:0] != committed_store[word]) begin
        case_error($sformatf("DTCM word %h holds %h, a committed store wrote %h", word,
                             dtcm_mem[word][XLEN-1:0], committed_store[word]));
      end
    end
  endfunction

  function automatic void case_error(input string what);
    $display(
        "ERROR: %s at cycle %0d, %0d cycles after the core counted as drained (wfi in W at %0d)",
        what, cycle, cycle - drained_cycle, wfi_in_w_cycle);
    case_errors++;
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // CASES
  // ---------------------------------------------------------------------------
  // Fetch stops OFFSET cycles after the ITCM request of the wfi on the
  // redirected path, and stays stopped. At offset 0 nothing is fetched behind
  // the wfi, so it sits in M with D, X and W empty while the core is quiet and
  // then parks in W, where its close request closes the open interval. The
  // drain must wait for that interval's store.
  task automatic run_case(input int offset);
    int stop_cycle;
    @(negedge clk);
    checking = 1'b0;
    rst_n = 1'b0;
    fetch_enable = 1'b0;
    quiesce = 1'b0;
    load_memories(PROGRAM_WFI);
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    fetch_enable = 1'b1;
    cycle = 0;
    case_errors = 0;
    redirect_cycle = -1;
    wfi_request_cycle = -1;
    drained_cycle = -1;
    wfi_in_w_cycle = -1;
    checking = 1'b1;
    stop_cycle = -1;

    while (cycle < CASE_CYCLES) begin
      @(negedge clk);
      if (stop_cycle < 0 && wfi_request_cycle >= 0) stop_cycle = wfi_request_cycle + 1 + offset;
      if (stop_cycle < 0 && redirect_cycle >= 0 && offset < 0)
        stop_cycle = redirect_cycle + 2 + offset;
      if (stop_cycle >= 0 && cycle >= stop_cycle) fetch_enable = 1'b0;
    end

    if (redirect_cycle < 0) begin
      $display("ERROR: offset %0d: the jump never redirected", offset);
      errors++;
      case_errors++;
    end
    $display("offset %3d  stop %3d  redirect %3d  wfi read %3d  wfi in W %3d  drained %3d  %s",
             offset, stop_cycle, redirect_cycle, wfi_request_cycle, wfi_in_w_cycle, drained_cycle,
             (case_errors == 0) ? "PASS" : "FAIL");
  endtask

  // ---------------------------------------------------------------------------
  // HOLD SWEEP
  // ---------------------------------------------------------------------------
  // Fetch is held for a few cycles at every start cycle in turn. The commits
  // must equal those of the run without a hold, and the drained rule holds
  // in every hold.
  typedef struct packed {
    word_t pc;
    word_t instr;
    logic  rd_we;
    word_t rd_data;
    logic  mem_we;
    word_t mem_addr;
    word_t mem_wdata;
  } commit_t;

  commit_t clean          [     $];
  commit_t seen           [     $];
  int      stranded_drops;
  int      dropped_at     [word_t];  // drops by address of the refetched instruction

  always @(posedge clk) begin
    if (rst_n && checking && u_dut.trace.commit) begin
      seen.push_back('{u_dut.trace.pc, u_dut.trace.instr, u_dut.trace.rd_we,
                     u_dut.trace.rd_we ? u_dut.trace.rd_data : '0, u_dut.trace.mem_we,
                     u_dut.trace.mem_we ? u_dut.trace.mem_addr : '0,
                     u_dut.trace.mem_we ? u_dut.trace.mem_wdata : '0});
    end
    if (rst_n && checking && u_dut.u_frontend.stranded) begin
      stranded_drops++;
      if (dropped_at.exists(u_dut.u_frontend.cur_pc_q)) dropped_at[u_dut.u_frontend.cur_pc_q]++;
      else dropped_at[u_dut.u_frontend.cur_pc_q] = 1;
    end
  end

  task automatic run_loop(input int hold_start, input int hold_length);
    restart(PROGRAM_LOOP);
    seen.delete();
    while (cycle < LOOP_CYCLES + hold_length) begin
      fetch_enable = !(cycle >= hold_start && cycle < hold_start + hold_length);
      @(negedge clk);
    end
  endtask

  task automatic hold_sweep();
    int runs;
    int failed;
    run_loop(-1, 0);
    clean = seen;
    runs = 0;
    failed = 0;
    stranded_drops = 0;
    dropped_at.delete();
    foreach (HOLD_LENGTHS[length_index]) begin
      for (int start = FIRST_HOLD; start < FIRST_HOLD + HOLD_STARTS; start++) begin
        int length;
        int mismatch;
        length = HOLD_LENGTHS[length_index];
        run_loop(start, length);
        runs++;
        mismatch = -1;
        if (seen.size() + 2 * length + 8 < clean.size()) mismatch = seen.size();
        for (
            int index = 0; index < seen.size() && index < clean.size() && mismatch < 0; index++
        ) begin
          if (seen[index] != clean[index]) mismatch = index;
        end
        if (mismatch >= 0) begin
          $display(
              "ERROR: hold of %0d cycles from cycle %0d: commit %0d differs (%0d commits, %0d without the hold)",
              length, start, mismatch, seen.size(), clean.size());
          if (mismatch < seen.size() && mismatch < clean.size()) begin
            $display("  pc %h instr %h rd %h, without the hold pc %h instr %h rd %h",
                     seen[mismatch].pc, seen[mismatch].instr, seen[mismatch].rd_data,
                     clean[mismatch].pc, clean[mismatch].instr, clean[mismatch].rd_data);
          end
          errors++;
          case_errors++;
        end
        if (case_errors != 0) failed++;
      end
    end
    if (stranded_drops == 0) begin
      $display("ERROR: no hold dropped the lone first parcel of a 32-bit instruction");
      errors++;
    end
    $display(
        "hold sweep: %0d runs, %0d failing, %0d commits without a hold, %0d lone parcels dropped",
        runs, failed, clean.size(), stranded_drops);
    foreach (dropped_at[address]) $display("  %0d drops before %h", dropped_at[address], address);
  endtask

  // ---------------------------------------------------------------------------
  // OPEN INTERVAL AT A HOLD
  // ---------------------------------------------------------------------------
  // Fetch stops for good while the store sits anywhere between F1 and a few
  // cycles past its commit. Nothing closes its interval but the hold, and the
  // core must not count as drained before the store is in the DTCM.
  task automatic restart(input program_e image);
    @(negedge clk);
    checking = 1'b0;
    rst_n = 1'b0;
    fetch_enable = 1'b0;
    quiesce = 1'b0;
    answer_writes = 1'b1;
    load_memories(image);
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    case_errors = 0;
    drained_cycle = -1;
    wfi_in_w_cycle = -1;
    redirect_cycle = 0;
    wfi_request_cycle = 0;
    write_cycle = -1;
    fetch_enable = 1'b1;
    checking = 1'b1;
  endtask

  task automatic run_store_case(input int stop);
    bit store_committed;
    restart(PROGRAM_STORE);
    store_committed = 1'b0;
    while (cycle < CASE_CYCLES) begin
      if (cycle >= stop) fetch_enable = 1'b0;
      @(negedge clk);
      if (committed_store.exists(tcm_addr_t'(STORE_ADDR[31:2]))) store_committed = 1'b1;
    end
    if (drained_cycle < 0) case_error("never drained");
    $display("store, fetch stopped at %3d  stored %0d  drained %3d  %s", stop, store_committed,
             drained_cycle, (case_errors == 0) ? "PASS" : "FAIL");
  endtask

  // ---------------------------------------------------------------------------
  // DRAIN TIME-OUT
  // ---------------------------------------------------------------------------
  // A controlled reset quiesces the running core while its AXI write waits
  // for the response, and the drain times out, so quiesce stays high and W
  // keeps its instruction for good. The core must count as drained once the
  // response has come.
  task automatic run_timeout_case();
    int answer_cycle;
    int quiesce_cycle;
    restart(PROGRAM_SPIN);
    answer_writes = 1'b0;
    quiesce_cycle = -1;
    answer_cycle = -1;
    while (cycle < CASE_CYCLES * 4 && (answer_cycle < 0 || cycle < answer_cycle + TIMEOUT_DRAIN_CYCLES)) begin
      if (quiesce_cycle < 0 && write_cycle >= 0) quiesce_cycle = write_cycle + TIMEOUT_QUIESCE_DELAY;
      if (quiesce_cycle >= 0 && cycle >= quiesce_cycle) begin
        quiesce = 1'b1;
        fetch_enable = 1'b0;
      end
      if (quiesce_cycle >= 0 && answer_cycle < 0 && cycle >= quiesce_cycle + TIMEOUT_OWED_CYCLES) begin
        answer_cycle = cycle;
        answer_writes = 1'b1;
      end
      @(negedge clk);
      if (answer_cycle < 0 && drained_cycle >= 0) case_error("drained with a write response owed");
    end
    if (write_cycle < 0) case_error("no AXI write");
    else if (!u_dut.wb.valid) case_error("W was empty under quiesce");
    if (drained_cycle < 0) case_error("never drained after the write response");
    $display("drain time-out: write %0d  quiesce %0d  response %0d  drained %0d  %s", write_cycle,
             quiesce_cycle, answer_cycle, drained_cycle, (case_errors == 0) ? "PASS" : "FAIL");
  endtask

  initial begin
    errors   = 0;
    checking = 1'b0;
    answer_writes = 1'b1;
    write_cycle = -1;
    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) run_case(offset);
    for (int stop = STORE_FIRST_STOP; stop <= STORE_LAST_STOP; stop++) run_store_case(stop);
    run_timeout_case();
    hold_sweep();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
