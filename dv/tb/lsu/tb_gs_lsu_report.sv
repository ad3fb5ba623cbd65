// Report slots and AXI response hold of the load-store unit against a reference queue.
module tb_gs_lsu_report;
  import gs_pkg::*;

  localparam int unsigned RUN_CYCLES = 20000;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned MAX_HOLD_RUN = 1;  // longest run of held cycles

  logic         clk;
  logic         rst_n;
  logic         core_rst_n;
  logic         load_corrected;
  tcm_addr_t    load_addr;
  logic         rmw_corrected;
  logic         rmw_uncorr;
  tcm_addr_t    rmw_addr;
  logic         write_error;
  word_t        write_addr;
  logic         read_error;
  word_t        read_addr;
  logic         bus_error_ack;
  logic         bus_error_irq;
  word_t        bus_error_addr;
  logic         bus_hold;
  unit_events_t event_o;
  logic         tmr_err;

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
      .bus_hold_o      (bus_hold),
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
  int    held_cycles;
  int    held_arrivals;  // device port errors taken while AXI is held
  int    hold_run;
  int    longest_hold_run;
  int    longest_wait;  // cycles an AXI error response waited for ready

  unit_events_t ref_slots;  // reports found in the last cycle, on event_o now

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

  function automatic void arrive(word_t addr);
    injected++;
    if (ref_queue.size() < QUEUE_DEPTH) begin
      ref_queue.push_back(addr);
    end else begin
      dropped++;
      fail($sformatf("bus error at %h finds the queue full", addr));
    end
  endfunction

  // Inputs are on the ports. Checks the slots found a cycle ago, then moves
  // the reference past the edge.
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
    if (event_o !== ref_slots) fail($sformatf("slots %p, expected %p", event_o, ref_slots));
    ref_slots = expected;
    if (bus_error_irq !== ref_irq || (ref_irq && bus_error_addr !== ref_irq_addr))
      fail("bus error interrupt");
    if (bus_hold !== (ref_queue.size() == QUEUE_DEPTH))
      fail($sformatf("bus_hold %b with %0d reports queued", bus_hold, ref_queue.size()));
    if (ref_queue.size() == QUEUE_DEPTH) begin
      held_cycles++;
      hold_run++;
      if (hold_run > longest_hold_run) longest_hold_run = hold_run;
      if (write_error || read_error) held_arrivals++;
    end else begin
      hold_run = 0;
    end
    if (expected[0].valid && expected[1].valid && expected[2].valid) busy_cycles++;
    reported += popped;
    repeat (popped) void'(ref_queue.pop_front());

    // Arrivals, a write response ahead of a device read
    if (write_error) arrive(write_addr);
    if (read_error) arrive(read_addr);
    if (bus_error_ack) ref_irq = 1'b0;
    if (write_error || read_error) begin
      ref_irq      = 1'b1;
      ref_irq_addr = write_error ? write_addr : read_addr;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // An AXI error response stays on its channel until a cycle without hold.
  // The local device port has no ready, so its errors also arrive in held
  // cycles. They are drawn in any cycle, more often than the port can answer.
  typedef struct {
    logic  valid;
    word_t addr;
    int    waited;
  } axi_error_t;

  int unsigned p_dtcm;
  int unsigned p_bus;
  int unsigned p_device;
  int unsigned p_reset;
  logic        rmw_last;  // a read-modify-write holds the port for two cycles
  logic        bus_quiet;  // no new bus errors while draining
  axi_error_t  b_error;
  axi_error_t  r_error;
  logic        axi_taken;  // AXI errors accepted at the coming edge

  function automatic word_t write_error_addr();
    return 32'h4000_0000 | word_t'(next_random() & 32'h00FF_FFFC);
  endfunction

  function automatic word_t read_error_addr();
    return 32'h8000_0000 | word_t'(next_random() & 32'h00FF_FFFC);
  endfunction

  task automatic drive();
    logic device_write;
    logic device_read;

    load_corrected = chance(p_dtcm);
    load_addr      = tcm_addr_t'(next_random());
    rmw_corrected  = 1'b0;
    rmw_uncorr     = 1'b0;
    if (!rmw_last && chance(p_dtcm)) begin
      if (chance(300)) rmw_uncorr = 1'b1;
      else rmw_corrected = 1'b1;
    end
    rmw_last = rmw_corrected || rmw_uncorr;
    rmw_addr = tcm_addr_t'(next_random());

    // AXI responses
    if (!b_error.valid && !bus_quiet && chance(p_bus)) b_error = '{1'b1, write_error_addr(), 0};
    if (!r_error.valid && !bus_quiet && chance(p_bus)) r_error = '{1'b1, read_error_addr(), 0};
    axi_taken = !bus_hold;
    write_error = b_error.valid && axi_taken;
    write_addr = b_error.addr;
    read_error = r_error.valid && axi_taken;
    read_addr = r_error.addr;

    // Device port, on the side that AXI leaves free
    device_write = 1'b0;
    device_read = 1'b0;
    if (!bus_quiet && chance(p_device)) begin
      if (chance(500)) device_write = !write_error;
      else device_read = !read_error;
    end
    if (device_write) begin
      write_error = 1'b1;
      write_addr  = write_error_addr();
    end
    if (device_read) begin
      read_error = 1'b1;
      read_addr  = read_error_addr();
    end

    bus_error_ack = chance(200);
  endtask

  task automatic settle_axi();
    if (axi_taken) begin
      b_error.valid = 1'b0;
      r_error.valid = 1'b0;
    end
    if (b_error.valid) b_error.waited++;
    if (r_error.valid) r_error.waited++;
    if (b_error.waited > longest_wait) longest_wait = b_error.waited;
    if (r_error.waited > longest_wait) longest_wait = r_error.waited;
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
        p_dtcm   = 150;
        p_bus    = 150;
        p_device = 100;
        p_reset  = 3;
      end
      "report-flood": begin
        p_dtcm   = 700;
        p_bus    = 800;
        p_device = 600;
        p_reset  = 2;
      end
      default: begin
        p_dtcm   = 100;
        p_bus    = 100;
        p_device = 100;
        p_reset  = 0;
        $display("unknown seed name %s, defaults used", seed_name);
      end
    endcase

    errors         = 0;
    rmw_last       = 1'b0;
    bus_quiet      = 1'b0;
    b_error        = '{1'b0, '0, 0};
    r_error        = '{1'b0, '0, 0};
    rst_n          = 1'b0;
    core_rst_n     = 1'b0;
    load_corrected = 1'b0;
    rmw_corrected  = 1'b0;
    rmw_uncorr     = 1'b0;
    write_error    = 1'b0;
    read_error     = 1'b0;
    bus_error_ack  = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n      = 1'b1;
    core_rst_n = 1'b1;
    ref_irq    = 1'b0;
    ref_slots  = '0;

    for (int cycle = 0; cycle < RUN_CYCLES + 16; cycle++) begin
      // Drain what is left at the end
      if (cycle >= RUN_CYCLES) begin
        bus_quiet = 1'b1;
        p_dtcm    = 0;
        p_reset   = 0;
      end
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
      settle_axi();
    end
    if (event_o !== ref_slots) fail($sformatf("last slots %p, expected %p", event_o, ref_slots));

    $display(
        "seed %s: %0d bus errors, %0d reported, %0d dropped, %0d DTCM reports, %0d cycles with three reports, %0d controlled resets",
        seed_name, injected, reported, dropped, dtcm_reports, busy_cycles, resets);
    $display(
        "seed %s: %0d cycles held, %0d device errors taken while held, longest hold %0d cycles, longest AXI wait %0d cycles",
        seed_name, held_cycles, held_arrivals, longest_hold_run, longest_wait);
    if (dropped != 0) fail("bus errors dropped");
    if (reported != injected || ref_queue.size() != 0 || b_error.valid || r_error.valid)
      fail("bus errors not accounted for");
    if (longest_hold_run > MAX_HOLD_RUN || longest_wait > MAX_HOLD_RUN)
      fail($sformatf("responses held for %0d cycles in a row", longest_hold_run));
    if (busy_cycles == 0 || resets == 0)
      fail("three reports in a cycle or a controlled reset not reached");
    if (seed_name == "report-flood" && (held_cycles == 0 || held_arrivals == 0))
      fail("a full queue or a device error while held not reached");
    if (errors == 0) $display("PASS %s", seed_name);
    else $display("FAIL %s with %0d errors", seed_name, errors);
    $finish;
  end

endmodule
