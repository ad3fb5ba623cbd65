// Gate-level testbench of the synthesized subsystem: reset from X, APB load and one program.
`timescale 1ns / 10ps

module gs_gls_tb;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned ResetSettleCycles = 4;  // edges of rst_ni low before the reset check
  localparam int unsigned InitTimeout = 17000;
  localparam int unsigned MaxCycles = 20000;
  localparam int unsigned ProgramWords = 16384;
  localparam int unsigned MemoryWords = 1024;
  localparam int unsigned TraceDepth = 64;

  localparam logic [19:0] SmStatus = 20'h00004;
  localparam logic [19:0] SmCommand = 20'h00008;
  localparam logic [19:0] SmItcmWindow = 20'h40000;
  localparam logic [31:0] SmRunCommand = 32'hA5C3_0001;
  localparam int unsigned SmStatusInit = 2;

  localparam logic [31:0] MemoryBase = 32'h4000_0000;
  localparam logic [31:0] DeviceBase = 32'h8000_0000;
  localparam logic [31:0] Tohost = 32'h8000_0000;
  localparam logic [31:0] Scratch = 32'h8000_0014;

  // DUT PORTS
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [31:0] irq = '0;
  logic        pps = 1'b0;

  logic [ 3:0] awid;
  logic [31:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic        awlock;
  logic [ 3:0] awcache;
  logic [ 2:0] awprot;
  logic        awvalid;
  logic        awready = 1'b0;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready = 1'b0;
  logic [ 3:0] bid = '0;
  logic [ 1:0] bresp = '0;
  logic        bvalid = 1'b0;
  logic        bready;
  logic [ 3:0] arid;
  logic [31:0] araddr;
  logic [ 7:0] arlen;
  logic [ 2:0] arsize;
  logic [ 1:0] arburst;
  logic        arlock;
  logic [ 3:0] arcache;
  logic [ 2:0] arprot;
  logic        arvalid;
  logic        arready = 1'b0;
  logic [ 3:0] rid = '0;
  logic [31:0] rdata = '0;
  logic [ 1:0] rresp = '0;
  logic        rlast = 1'b0;
  logic        rvalid = 1'b0;
  logic        rready;

  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [19:0] paddr = '0;
  logic [ 3:0] pstrb = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  logic [ 7:0] tt;
  logic        fatal;

  gs_subsystem dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .boot_run_i   (1'b0),
      .hart_id_i    (32'd0),
      .irq_i        (irq),
      .pps_i        (pps),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock (awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock (arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .s_apb_psel   (psel),
      .s_apb_penable(penable),
      .s_apb_pwrite (pwrite),
      .s_apb_paddr  (paddr),
      .s_apb_pprot  (3'd0),
      .s_apb_pstrb  (pstrb),
      .s_apb_pwdata (pwdata),
      .s_apb_prdata (prdata),
      .s_apb_pready (pready),
      .s_apb_pslverr(pslverr),
      .tt_o         (tt),
      .fatal_o      (fatal)
  );

  always #1.175 clk = ~clk;

  // CYCLE COUNT
  int unsigned cycle = 0;
  logic        released = 1'b0;
  int unsigned failures = 0;
  int unsigned first_failure_cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 4096 == 4095) $display("cycle %0d", cycle + 1);
  end

  // CONTROL OUTPUTS KNOWN
  // Sampled at the falling edge, when the outputs have settled after the
  // rising edge and the inputs driven after it. While rst_ni is low the AXI
  // valids and pready must also be low.
  logic [7:0] control;
  assign control = {awvalid, wvalid, bready, arvalid, rready, pready, pslverr, fatal};

  always @(negedge clk) begin
    if (released || cycle >= ResetSettleCycles) begin
      if ($isunknown(control) || $isunknown(tt)) begin
        if (failures == 0) first_failure_cycle = cycle;
        if (failures < 4)
          $display(
              "FAIL cycle %0d: control output unknown (awvalid wvalid bready arvalid rready pready pslverr fatal = %b, tt_o = %b)",
              cycle,
              control,
              tt
          );
        failures++;
      end else if (!released && (awvalid || wvalid || arvalid || pready)) begin
        if (failures == 0) first_failure_cycle = cycle;
        $display(
            "FAIL cycle %0d: valid or pready high in reset (awvalid wvalid arvalid pready = %b%b%b%b)",
            cycle, awvalid, wvalid, arvalid, pready);
        failures++;
      end
    end
  end

  // TIME-OUT
  int unsigned max_cycles = MaxCycles;

  initial void'($value$plusargs("max_cycles=%d", max_cycles));

  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      $display("FAIL time-out at cycle %0d", cycle);
      $finish;
    end
  end

  // WAVEFORM WINDOW
  // Only the nets of the flat netlist are dumped, not those inside the cells
  int unsigned dump_from;
  int unsigned dump_to;

  initial begin
    if ($value$plusargs("dump_from=%d", dump_from)) begin
      if (!$value$plusargs("dump_to=%d", dump_to)) dump_to = dump_from + 8;
      wait (cycle == dump_from);
      $dumpfile("gls.vcd");
      $dumpvars(1, dut);
      wait (cycle == dump_to);
      $dumpoff;
    end
  end

  // AXI SLAVE
  // One transaction at a time per channel. Handshakes are decided at the
  // falling edge from settled values and the responses change just after
  // the rising edge, so no value races the flops of the netlist.
  logic [31:0] memory[MemoryWords];
  logic [31:0] scratch = '0;
  logic [31:0] tohost = '0;
  logic tohost_written = 1'b0;
  logic [68:0] device_trace[TraceDepth];  // {write, address, written bytes, strobe}
  int unsigned device_count = 0;
  int unsigned bus_failures = 0;

  logic [31:0] write_address;
  logic [3:0] write_id;
  logic write_open = 1'b0;
  logic [31:0] read_address;
  logic [3:0] read_id;
  logic [8:0] read_beats = '0;

  function automatic void record_device_access(input logic [68:0] access);
    if (device_count < TraceDepth) device_trace[device_count] = access;
    device_count++;
  endfunction

  function automatic logic [31:0] read_word(input logic [31:0] address);
    if (address >= MemoryBase && address < MemoryBase + 4 * MemoryWords)
      return memory[(address-MemoryBase)>>2];
    if ((address & ~32'd3) == Scratch) return scratch;
    return '0;
  endfunction

  task automatic write_word(input logic [31:0] address, input logic [31:0] data,
                            input logic [3:0] strobe);
    logic [31:0] mask;
    mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    if (address >= DeviceBase) record_device_access({1'b1, address, data & mask, strobe});
    if (address >= MemoryBase && address < MemoryBase + 4 * MemoryWords)
      memory[(address-MemoryBase)>>2] = (memory[(address-MemoryBase)>>2] & ~mask) | (data & mask);
    else if ((address & ~32'd3) == Scratch) scratch = (scratch & ~mask) | (data & mask);
    else if ((address & ~32'd3) == Tohost && strobe[0] && data[0]) begin
      tohost = data & mask;
      tohost_written = 1'b1;
    end
  endtask

  initial begin
    for (int word = 0; word < MemoryWords; word++) memory[word] = '0;
    forever begin
      logic aw_fire, w_fire, b_fire, ar_fire, r_fire;
      logic unknown_request;
      logic [31:0] w_data;
      logic [3:0] w_strobe;
      logic w_last;
      @(negedge clk);
      aw_fire = awvalid === 1'b1 && awready;
      w_fire = wvalid === 1'b1 && wready;
      b_fire = bvalid && bready === 1'b1;
      ar_fire = arvalid === 1'b1 && arready;
      r_fire = rvalid && rready === 1'b1;
      w_data = wdata;
      w_strobe = wstrb;
      w_last = wlast;
      unknown_request = aw_fire && $isunknown(awaddr);
      unknown_request |= ar_fire && $isunknown(araddr);
      unknown_request |= w_fire && $isunknown({wstrb, wlast});
      if (unknown_request) begin
        $display("FAIL cycle %0d: unknown AXI address or strobe in a handshake", cycle);
        bus_failures++;
      end
      if (aw_fire) begin
        write_address = awaddr;
        write_id = awid;
      end
      if (ar_fire) begin
        read_address = araddr;
        read_id = arid;
        if (araddr >= DeviceBase) record_device_access({1'b0, araddr, 32'd0, 4'd0});
      end
      @(posedge clk);
      #0.1;
      if (!rst_n) begin
        awready = 1'b0;
        wready = 1'b0;
        bvalid = 1'b0;
        arready = 1'b0;
        rvalid = 1'b0;
        write_open = 1'b0;
        read_beats = '0;
        continue;
      end

      // WRITE CHANNELS
      if (aw_fire) write_open = 1'b1;
      if (w_fire) begin
        write_word(write_address, w_data, w_strobe);
        write_address = write_address + 4;
        if (w_last) begin
          write_open = 1'b0;
          bvalid = 1'b1;
          bid = write_id;
          bresp = 2'b00;
        end
      end
      if (b_fire) bvalid = 1'b0;
      awready = !write_open && !bvalid;
      wready  = write_open;

      // READ CHANNELS
      if (ar_fire) read_beats = {1'b0, arlen} + 9'd1;
      if (r_fire) begin
        read_address = read_address + 4;
        read_beats   = read_beats - 1;
      end
      rvalid = read_beats != 0;
      rid = read_id;
      rdata = read_word(read_address);
      rlast = read_beats == 1;
      rresp = 2'b00;
      arready = read_beats == 0 && !ar_fire;
    end
  end

  // APB MASTER
  task automatic apb_transfer(input logic write, input logic [19:0] address,
                              input logic [31:0] data, output logic [31:0] read_data,
                              output logic error);
    @(posedge clk);
    #0.1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
    @(posedge clk);
    #0.1;
    penable = 1'b1;
    forever begin
      @(negedge clk);
      if ($isunknown(pready)) begin
        $display("FAIL cycle %0d: pready unknown in an APB access", cycle);
        $finish;
      end
      if (pready) break;
    end
    read_data = prdata;
    error = pslverr;
    @(posedge clk);
    #0.1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pstrb = '0;
  endtask

  // TEST
  logic        [31:0] program_image [ProgramWords];
  string              image_file;
  int unsigned        release_cycle;

  initial begin
    logic [31:0] status;
    logic error;
    int unsigned loaded;
    int image;
    int scanned;
    int unsigned image_words;
    logic [31:0] image_word;

    if (!$value$plusargs("image=%s", image_file)) begin
      $display("FAIL no program image (+image=<file>)");
      $finish;
    end
    for (int word = 0; word < ProgramWords; word++) program_image[word] = '0;
    image = $fopen(image_file, "r");
    if (image == 0) begin
      $display("FAIL cannot open %s", image_file);
      $finish;
    end
    image_words = 0;
    forever begin
      scanned = $fscanf(image, "%h", image_word);
      if (scanned != 1) break;
      if (image_words == ProgramWords) begin
        $display("FAIL %s is larger than the ITCM", image_file);
        $finish;
      end
      program_image[image_words] = image_word;
      image_words++;
    end
    $fclose(image);

    // RESET FROM X
    repeat (ResetCycles) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    released = 1'b1;
    release_cycle = cycle;
    $display("reset released at cycle %0d", release_cycle);

    // WAIT FOR THE SCRUBBER INITIALIZATION
    status = '0;
    while (!status[SmStatusInit]) begin
      if (cycle - release_cycle > InitTimeout) begin
        $display("FAIL STATUS.INIT still clear %0d cycles after the reset", cycle - release_cycle);
        $finish;
      end
      repeat (64) @(posedge clk);
      apb_transfer(1'b0, SmStatus, '0, status, error);
      if ($isunknown(status)) begin
        $display("FAIL cycle %0d: STATUS reads %h", cycle, status);
        $finish;
      end
    end
    $display("initialization done by cycle %0d", cycle);

    // LOAD OVER THE ITCM WINDOW
    loaded = 0;
    for (int word = 0; word < ProgramWords; word++) begin
      if (program_image[word] === '0 || $isunknown(program_image[word])) continue;
      apb_transfer(1'b1, SmItcmWindow + 20'(4 * word), program_image[word], status, error);
      if (error) begin
        $display("FAIL APB load: error response at word %0d", word);
        $finish;
      end
      loaded++;
    end
    apb_transfer(1'b1, SmCommand, SmRunCommand, status, error);
    if (error) begin
      $display("FAIL RUN command: error response");
      $finish;
    end
    $display("%0d words loaded, RUN at cycle %0d", loaded, cycle);

    // RUN TO THE PROGRAM RESULT
    while (!tohost_written) @(posedge clk);
    repeat (4) @(posedge clk);
    check_results();
    $finish;
  end

  // RESULTS
  // Device accesses, AXI memory and result words of the gate-level program,
  // computed from its source, not from a run
  localparam int unsigned ExpectedCount = 9;
  localparam int unsigned ResultFirst = 'h20;  // word of 0x4000_0080
  localparam int unsigned ResultWords = 13;
  logic [68:0] expected_trace [ExpectedCount];
  logic [31:0] expected_memory[  MemoryWords];
  logic [31:0] expected_result[  ResultWords];

  task automatic check_results;
    int unsigned errors;

    expected_trace[0] = {1'b1, Scratch, 32'h1234_5685, 4'hF};
    expected_trace[1] = {1'b0, Scratch, 32'd0, 4'd0};
    expected_trace[2] = {1'b0, DeviceBase + 32'h10, 32'd0, 4'd0};
    expected_trace[3] = {1'b0, DeviceBase + 32'h10, 32'd0, 4'd0};
    expected_trace[4] = {1'b0, DeviceBase + 32'h18, 32'd0, 4'd0};
    expected_trace[5] = {1'b1, DeviceBase + 32'h4, 32'h0000_006F, 4'h1};
    expected_trace[6] = {1'b1, DeviceBase + 32'h4, 32'h0000_006B, 4'h1};
    expected_trace[7] = {1'b1, DeviceBase + 32'h4, 32'h0000_000A, 4'h1};
    expected_trace[8] = {1'b1, Tohost, 32'd1, 4'hF};
    for (int word = 0; word < MemoryWords; word++) expected_memory[word] = '0;
    expected_memory['h10] = 32'h1234_5678;
    expected_memory['h11] = 32'd13;

    // mul, div and remu of 5 and 7, the DTCM readback, the loop sum
    expected_result[0] = 32'd35;
    expected_result[1] = 32'd1;
    expected_result[2] = 32'd2;
    expected_result[3] = 32'd13;
    expected_result[4] = 32'h0001_2300;
    expected_result[5] = 32'h0000_0023;
    expected_result[6] = 32'd1;
    expected_result[7] = 32'h0000_0120;

    // mulh and mulhu of -300000 and 70000, div, rem and divu of -300000 by 7
    expected_result[8] = 32'hFFFF_FFFB;
    expected_result[9] = 32'h0001_116B;
    expected_result[10] = 32'hFFFF_5897;
    expected_result[11] = 32'hFFFF_FFFF;
    expected_result[12] = 32'h2491_A1BB;

    errors = 0;
    if (tohost != 32'd1) begin
      $display("FAIL tohost = %0d at cycle %0d", tohost, cycle);
      errors++;
    end

    if (device_count != ExpectedCount) begin
      $display("FAIL %0d device accesses, expected %0d", device_count, ExpectedCount);
      errors++;
    end
    for (int index = 0; index < device_count && index < ExpectedCount; index++) begin
      if (device_trace[index] !== expected_trace[index]) begin
        $display(
            "FAIL device access %0d: write %b address %h data %h strobe %h, expected %b %h %h %h",
            index, device_trace[index][68], device_trace[index][67:36], device_trace[index][35:4],
            device_trace[index][3:0], expected_trace[index][68], expected_trace[index][67:36],
            expected_trace[index][35:4], expected_trace[index][3:0]);
        errors++;
      end
    end

    for (int index = 0; index < ResultWords; index++) begin
      if (memory[ResultFirst+index] !== expected_result[index]) begin
        $display("FAIL result word %0d at %h holds %h, expected %h", index,
                 MemoryBase + 4 * (ResultFirst + index), memory[ResultFirst+index],
                 expected_result[index]);
        errors++;
      end
    end

    for (int word = 0; word < MemoryWords; word++) begin
      if (word >= ResultFirst && word < ResultFirst + ResultWords) continue;
      if (memory[word] !== expected_memory[word]) begin
        $display("FAIL AXI memory at %h holds %h, expected %h", MemoryBase + 4 * word,
                 memory[word], expected_memory[word]);
        errors++;
      end
    end

    if (bus_failures != 0) errors++;
    if (failures != 0) begin
      $display(
          "FAIL %0d cycles with a control output unknown or active in reset, the first at cycle %0d",
          failures, first_failure_cycle);
      errors++;
    end

    if (errors == 0)
      $display(
          "PASS program passed at cycle %0d with its expected bus traffic and results, control outputs known from cycle %0d",
          cycle,
          ResetSettleCycles
      );
  endtask

endmodule
