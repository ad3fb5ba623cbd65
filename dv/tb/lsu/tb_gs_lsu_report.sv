// Report slots of the load-store unit against a reference queue, with controlled resets.
module tb_gs_lsu_report;
  import gs_pkg::*;

  localparam int unsigned RUN_CYCLES = 20000;
  localparam int unsigned QUEUE_DEPTH = 4;

  logic              clk;
  logic              rst_n;
  logic              core_rst_n;
  logic              load_corrected;
  tcm_addr_t         load_addr;
  logic              rmw_corrected;
  logic              rmw_uncorr;
  tcm_addr_t         rmw_addr;
  logic              write_error;
  word_t             write_addr;
  logic              read_error;
  word_t             read_addr;
  logic              bus_error_ack;
  logic              bus_error_irq;
  word_t             bus_error_addr;
  unit_events_t      event_o;
  logic              tmr_err;

  gs_lsu_report dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .core_rst_ni     (core_rst_n),
      .load_corrected_i(load_corrected),
      .load_addr_i     (load_addr),
      .rmw_corrected_i (rmw_corrected),
      .rmw_uncorr_i    (rmw_uncorr),
      .rmw_addr_i      (rmw_addr),
      .write_error_i   (write_error),
      .write_addr_i    (write_addr),
      .read_error_i    (read_error),
      .read_addr_i     (read_addr),
      .bus_error_ack_i (bus_error_ack),
      .bus_error_irq_o (bus_error_irq),
      .bus_error_addr_o(bus_error_addr),
      .event_o         (event_o),
      .tmr_err_o       (tmr_err)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // SEEDED GENERATOR
  // ---------------------------------------------------------------------------
  string           seed_name;
  longint unsigned state64;

  function automatic int unsigned next_random();
    state64 ^= state64 << 13;
    state64 ^= state64 >> 7;
    state64 ^= state64 << 17;
    return state64[47:16];
  endfunction

  function automatic logic chance(int unsigned per_thousand);
    return (next_random() % 1000) < per_thousand;
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  word_t ref_queue[$];
  logic  ref_irq;
  word_t ref_irq_addr;
  int    errors;
  int    injected;
  int    reported;
  int    dropped;
  int    dtcm_reports;
  int    busy_cycles;  // cycles with all three slots valid
  int    resets;

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR: %s", message);
  endfunction

  function automatic err_event_t make_event(err_class_e err_class, word_t addr);
    err_event_t report;
    report           = '0;
    report.valid     = 1'b1;
    report.err_class = err_class;
    report.unit      = UNIT_LSU;
    report.addr      = addr;
    return report;
  endfunction

  // Inputs are on the ports. Checks the slots, then moves the reference past
  // the edge.
  function automatic void reference_cycle();
    unit_events_t expected;
    int           popped;
    expected = '0;
    popped   = 0;
    if (rmw_uncorr || rmw_corrected) begin
      expected[0] = make_event(rmw_uncorr ? ERR_ROLLED_BACK : ERR_CORRECTED,
                               DTCM_BASE | word_t'({rmw_addr, 2'b00}));
      dtcm_reports++;
    end
    if (load_corrected) begin
      expected[1] = make_event(ERR_CORRECTED, DTCM_BASE | word_t'({load_addr, 2'b00}));
      dtcm_reports++;
    end
    for (int slot = 0; slot < EVENT_SLOTS; slot++) begin
      if (!expected[slot].valid && popped < ref_queue.size()) begin
        expected[slot] = make_event(ERR_BUS, ref_queue[popped]);
        popped++;
      end
    end
    if (event_o !== expected) fail($sformatf("slots %p, expected %p", event_o, expected));
    if (bus_error_irq !== ref_irq || (ref_irq && bus_error_addr !== ref_irq_addr))
      fail("bus error interrupt");
    if (expected[0].valid && expected[1].valid && expected[2].valid) busy_cycles++;
    reported += popped;
    repeat (popped) void'(ref_queue.pop_front());

    // Arrivals, a write response ahead of a device read
    if (write_error) begin
      injected++;
      if (ref_queue.size() < QUEUE_DEPTH) ref_queue.push_back(write_addr);
      else dropped++;
    end
    if (read_error) begin
      injected++;
      if (ref_queue.size() < QUEUE_DEPTH) ref_queue.push_back(read_addr);
      else dropped++;
    end
    if (bus_error_ack) ref_irq = 1'b0;
    if (write_error || read_error) begin
      ref_irq      = 1'b1;
      ref_irq_addr = write_error ? write_addr : read_addr;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  int unsigned p_dtcm;
  int unsigned p_bus;
  int unsigned p_reset;
  logic        rmw_last;  // a read-modify-write holds the port for two cycles

  task automatic drive();
    load_corrected = chance(p_dtcm);
    load_addr      = tcm_addr_t'(next_random());
    rmw_corrected  = 1'b0;
    rmw_uncorr     = 1'b0;
    if (!rmw_last && chance(p_dtcm)) begin
      if (chance(300)) rmw_uncorr = 1'b1;
      else rmw_corrected = 1'b1;
    end
    rmw_last      = rmw_corrected || rmw_uncorr;
    rmw_addr      = tcm_addr_t'(next_random());
    write_error   = chance(p_bus);
    write_addr    = 32'h4000_0000 | word_t'(next_random() & 32'h00FF_FFFC);
    read_error    = chance(p_bus);
    read_addr     = 32'h8000_0000 | word_t'(next_random() & 32'h00FF_FFFC);
    bus_error_ack = chance(200);
  endtask

  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "report-mix";
    state64 = 64'hcbf29ce484222325;
    for (int index = 0; index < seed_name.len(); index++) begin
      state64 = (state64 ^ longint'(seed_name[index])) * 64'h100000001b3;
    end
    state64 |= 64'h1;
    case (seed_name)
      "report-mix": begin
        p_dtcm  = 150;
        p_bus   = 150;
        p_reset = 3;
      end
      "report-flood": begin
        p_dtcm  = 700;
        p_bus   = 800;
        p_reset = 2;
      end
      default: begin
        p_dtcm  = 100;
        p_bus   = 100;
        p_reset = 0;
        $display("unknown seed name %s, defaults used", seed_name);
      end
    endcase

    errors     = 0;
    rmw_last   = 1'b0;
    rst_n      = 1'b0;
    core_rst_n = 1'b0;
    drive();
    repeat (3) @(posedge clk);
    #1;
    rst_n      = 1'b1;
    core_rst_n = 1'b1;
    ref_irq    = 1'b0;

    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      drive();
      // A controlled reset clears the interrupt and keeps the queued reports
      if (chance(p_reset)) begin
        core_rst_n = 1'b0;
        resets++;
      end else begin
        core_rst_n = 1'b1;
      end
      #1;
      reference_cycle();
      if (!core_rst_n) ref_irq = 1'b0;
      @(posedge clk);
      #1;
    end

    // Drain what is left
    load_corrected = 1'b0;
    rmw_corrected  = 1'b0;
    rmw_uncorr     = 1'b0;
    write_error    = 1'b0;
    read_error     = 1'b0;
    core_rst_n     = 1'b1;
    repeat (4) begin
      #1;
      reference_cycle();
      @(posedge clk);
      #1;
    end

    $display("seed %s: %0d bus errors, %0d reported, %0d dropped, %0d DTCM reports, %0d cycles with three reports, %0d controlled resets",
             seed_name, injected, reported, dropped, dtcm_reports, busy_cycles, resets);
    if (reported + dropped != injected || ref_queue.size() != 0) fail("bus errors not accounted for");
    if (seed_name == "report-mix" && dropped != 0) fail("bus errors dropped at a moderate rate");
    if (busy_cycles == 0 || resets == 0) fail("three reports in a cycle or a controlled reset not reached");
    if (errors == 0) $display("PASS %s", seed_name);
    else $display("FAIL %s with %0d errors", seed_name, errors);
    $finish;
  end

endmodule
