// Load-store unit testbench with pipeline, checkpoint, AXI slave and device stand-ins.
module tb_gs_lsu;
  import gs_pkg::*;

  // The reference model updates its own state with blocking assignments at
  // the clock edge; everything the DUT samples is driven by nonblocking ones.
  /* verilator lint_off BLKSEQ */

  localparam word_t DTCM_POISON_WORD = 32'h2000_0100;  // loads only, double-bit errors land here
  localparam word_t AXIMEM_ERR_WORD = 32'h4000_0F00;
  localparam word_t AXIDEV_ERR_WORD = 32'h8000_0F00;
  localparam word_t LDEV_ERR_WORD = 32'h0300_0F00;
  localparam int unsigned TIMEOUT_CYCLES = 200000;

  typedef enum int {
    OP_NOP,
    OP_LOAD,
    OP_STORE,
    OP_FENCE
  } op_e;

  typedef struct {
    bit        valid;
    int        id;
    op_e       op;
    word_t     addr;
    mem_size_e size;
    bit        zext;
    word_t     data;
    bit        uncorr;
    priv_e     priv;
    reg_addr_t rd;
    bit        replay;         // re-execution after a rollback
    bit        trap_on_read;   // directed: interrupt in the cycle it reads the DTCM
    bit        persist_fault;  // first read of the poisoned word after its rollback
    // filled at the M-to-W edge
    bit        m_ready;
    word_t     m_data;
    exc_t      m_exc;
    bit        dtcm_uncorr;
  } instr_t;

  typedef struct {
    seq_t seq;
    word_t addr;
    logic [3:0] strb;
    word_t data;  // on its lanes
    priv_e priv;
  } store_t;

  typedef struct {
    bit    write;
    word_t addr;
  } dev_access_t;

  typedef struct {
    seq_t seq;
    int   delay;
    bit   dev_load;  // waits for the device load return
  } interval_t;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET, SETTINGS
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_ni;
  logic core_rst_ni;

  string test_name;
  int    seed;
  int    errors;
  int    cycle;
  int    axi_ready_pct;    // channel ready probability
  int    axi_max_latency;
  int    irq_permille;
  int    rollback_permille;
  int    flip_permille;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  gs_pipe_if pipe ();
  gs_lsu_if lsu ();
  gs_fwd_if fwd ();
  gs_ckpt_if ckpt ();
  gs_pmp_if pmp ();
  gs_tcm_if dtcm ();
  gs_scrub_if scrub ();
  gs_axi_if axi ();
  gs_dev_if dev ();
  unit_events_t event_o;
  stage_flags_t tmr_err;
  logic         quiesce;
  logic         stores_idle;

  gs_pipe_ctrl u_pipe_ctrl (.pipe(pipe));

  gs_lsu dut (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .core_rst_ni  (core_rst_ni),
      .quiesce_i    (quiesce),
      .pipe         (pipe),
      .lsu          (lsu),
      .fwd          (fwd),
      .ckpt         (ckpt),
      .pmp          (pmp),
      .dtcm         (dtcm),
      .scrub        (scrub),
      .axi          (axi),
      .dev          (dev),
      .stores_idle_o(stores_idle),
      .event_o      (event_o),
      .tmr_err_o    (tmr_err)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE MEMORY
  // ---------------------------------------------------------------------------
  // Bytes never written read as a function of their address
  function automatic logic [7:0] initial_byte(input word_t addr);
    if ((addr & DTCM_MASK) == DTCM_BASE) return 8'h00;
    if (region_is_device(addr_region(addr))) return 8'h00;
    return addr[7:0] ^ addr[15:8] ^ 8'h5A;
  endfunction

  logic        [7:0] released_img   [word_t];  // released stores, program order
  store_t            pending        [     $];  // committed, not yet released
  store_t            exp_axi_wr     [     $];
  dev_access_t       exp_dev        [     $];
  store_t            exp_ldev_wr    [     $];
  int                exp_bus_errors;
  int                got_bus_errors;

  function automatic logic [7:0] ref_byte(input word_t addr);
    logic [7:0] value;
    value = released_img.exists(addr) ? released_img[addr] : initial_byte(addr);
    foreach (pending[i]) begin
      if ((pending[i].addr[31:2] == addr[31:2]) && pending[i].strb[addr[1:0]]) begin
        value = pending[i].data[addr[1:0]*8+:8];
      end
    end
    return value;
  endfunction

  function automatic word_t ref_load(input word_t addr, input mem_size_e size, input bit zext);
    word_t value;
    int    bytes;
    value = '0;
    bytes = 1 << size;
    for (int i = 0; i < bytes; i++) value[i*8+:8] = ref_byte(addr + word_t'(i));
    if (!zext && size == MEM_BYTE) value = {{24{value[7]}}, value[7:0]};
    if (!zext && size == MEM_HALF) value = {{16{value[15]}}, value[15:0]};
    return value;
  endfunction

  function automatic logic [3:0] lanes(input logic [1:0] offset, input mem_size_e size);
    case (size)
      MEM_BYTE: return 4'b0001 << offset;
      MEM_HALF: return 4'b0011 << offset;
      default:  return 4'b1111;
    endcase
  endfunction

  function automatic exc_t expected_exc(input instr_t instr);
    exc_t    exc;
    region_e region;
    bit      misaligned;
    region = addr_region(instr.addr);
    misaligned = (instr.size == MEM_HALF && instr.addr[0])
        || (instr.size == MEM_WORD && instr.addr[1:0] != 0);
    exc = '0;
    exc.tval = instr.addr;
    if (instr.op == OP_FENCE) return exc;
    if (misaligned) begin
      exc.valid = 1'b1;
      exc.cause = (instr.op == OP_STORE) ? EXC_STORE_MISALIGNED : EXC_LOAD_MISALIGNED;
    end else if (region == REGION_NONE || region == REGION_ITCM || instr.priv == PRIV_U) begin
      exc.valid = 1'b1;
      exc.cause = (instr.op == OP_STORE) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
    end
    return exc;
  endfunction

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // ---------------------------------------------------------------------------
  // DTCM MODEL
  // ---------------------------------------------------------------------------
  code_t dtcm_mem[TCM_WORDS];
  code_t dtcm_rdata_q;
  bit    dtcm_flipped[tcm_addr_t];

  function automatic code_t encode(input word_t data);
    logic [CHECK_W-1:0] check;
    check = '0;
    for (int i = 0; i < XLEN; i++) if (data[i]) check ^= secded_column(i);
    return {check, data};
  endfunction

  // The array is read and written inside the main cycle process below,
  // which also injects upsets into it
  assign dtcm.rdata = dtcm_rdata_q;

  // ---------------------------------------------------------------------------
  // SCRUBBER STAND-IN
  // ---------------------------------------------------------------------------
  // One slot in 16: a read of a random word, and in a later window a write of
  // the corrected word it read, which must never undo a store in between.
  // Directed cases queue their own requests, which go first.
  typedef struct {
    bit        we;
    bit        window;
    tcm_addr_t addr;
    code_t     wdata;
  } scrub_request_t;

  int             scrub_phase;
  bit             scrub_have;
  bit             scrub_reading;
  bit             scrub_window_read;
  code_t          scrub_code;
  scrub_request_t scrub_script                                     [$];
  bit             scrub_pause;  // directed: no requests of its own
  code_t          window_rdata;
  int             window_reads;

  function automatic code_t correct(input code_t code);
    logic [CHECK_W-1:0] syndrome;
    syndrome = code[CODE_W-1:XLEN];
    for (int i = 0; i < XLEN; i++) if (code[i]) syndrome ^= secded_column(i);
    for (int i = 0; i < XLEN; i++) if (syndrome == secded_column(i)) code[i] ^= 1'b1;
    for (int j = 0; j < CHECK_W; j++) if (syndrome == CHECK_W'(1 << j)) code[XLEN+j] ^= 1'b1;
    return code;
  endfunction

  assign scrub.init_done = 1'b1;

  always @(posedge clk) begin
    if (!rst_ni) begin
      scrub_phase   <= 0;
      scrub_have    <= 0;
      scrub_reading <= 0;
      window_reads  <= 0;
      scrub.req     <= 1'b0;
      scrub.we      <= 1'b0;
      scrub.window  <= 1'b0;
      scrub.addr    <= '0;
      scrub.wdata   <= '0;
    end else begin
      if (scrub_reading && scrub_window_read) begin
        window_rdata  <= scrub.rdata;
        window_reads  <= window_reads + 1;
        scrub_reading <= 0;
      end else if (scrub_reading) begin
        scrub_code    <= correct(scrub.rdata);
        scrub_have    <= 1;
        scrub_reading <= 0;
      end
      if (scrub.req && scrub.gnt) begin
        scrub.req <= 1'b0;
        if (!scrub.we) begin
          scrub_reading     <= 1;
          scrub_window_read <= scrub.window;
        end else if (!scrub.window) begin
          scrub_have <= 0;
        end
      end
      scrub_phase <= (scrub_phase + 1) % 16;
      if (scrub_phase == 0 && !scrub.req && !scrub_reading && scrub_script.size() != 0) begin
        scrub.req    <= 1'b1;
        scrub.we     <= scrub_script[0].we;
        scrub.window <= scrub_script[0].window;
        scrub.addr   <= scrub_script[0].addr;
        scrub.wdata  <= scrub_script[0].wdata;
        void'(scrub_script.pop_front());
      end else if (scrub_phase == 0 && !scrub.req && !scrub_reading && !scrub_pause) begin
        scrub.req    <= 1'b1;
        scrub.we     <= scrub_have;
        scrub.window <= 1'b0;
        scrub.wdata  <= scrub_code;
        if (!scrub_have) scrub.addr <= tcm_addr_t'($urandom_range(0, 15));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI SLAVE
  // ---------------------------------------------------------------------------
  typedef struct {
    word_t      addr;
    logic [2:0] size;
    logic [2:0] prot;
    logic [3:0] cache;
  } axi_addr_t;

  typedef struct {
    logic [3:0] strb;
    word_t      data;
  } axi_beat_t;

  typedef struct {
    int    ready_at;
    word_t data;
    logic [1:0] resp;
  } axi_rsp_t;

  logic      [7:0] axi_mem                              [word_t];
  axi_addr_t       aw_queue                             [     $];
  axi_beat_t       w_queue                              [     $];
  axi_rsp_t        b_queue                              [     $];
  axi_rsp_t        r_queue                              [     $];
  bit              hold_w;  // directed: keep wready low
  bit              hold_r;  // directed: keep rvalid low
  bit              hold_b;  // directed: keep bvalid low
  int              aw_count;
  int              w_count;
  int              ar_count;
  int              r_count;
  int              b_count;

  typedef struct {
    word_t     addr;
    mem_size_e size;
  } axi_load_t;

  axi_load_t axi_loads[$];  // AXI loads that entered M, read not yet seen

  // Ordering at the ports
  logic [29:0] write_words[$];  // words of accepted writes owed their response
  bit ar_waiting;  // arvalid was up without arready, so arvalid is not a new read
  bit fence_blocks;  // a fence waited in W in the cycle before

  task automatic check_read_order();
    logic [29:0] word;
    word = axi.araddr[31:2];
    if (!axi.arvalid || ar_waiting || addr_region(axi.araddr) != REGION_AXIMEM) return;
    if (axi.awvalid && axi.awaddr[31:2] == word)
      fail($sformatf("AXI read of %h sent beside the write to its word", axi.araddr));
    foreach (write_words[i]) begin
      if (write_words[i] == word)
        fail($sformatf("AXI read of %h sent while a write to its word is owed", axi.araddr));
    end
    if (fence_blocks) begin
      fail($sformatf("AXI read of %h sent while an older fence waits", axi.araddr));
    end
  endtask

  function automatic logic [2:0] strobe_size(input logic [3:0] strb);
    int lanes_set;
    lanes_set = $countones(strb);
    return (lanes_set == 4) ? 3'(MEM_WORD) : (lanes_set == 2) ? 3'(MEM_HALF) : 3'(MEM_BYTE);
  endfunction

  // Some of these loads never send a read (forwarded, flushed or faulted), so
  // the oldest ones are dropped past a bound rather than required
  function automatic void note_axi_load(input instr_t instr);
    region_e region;
    region = addr_region(instr.addr);
    if (!instr.valid || instr.op != OP_LOAD) return;
    if (region != REGION_AXIMEM && region != REGION_AXIDEV) return;
    axi_loads.push_back('{instr.addr, instr.size});
    if (axi_loads.size() > 64) void'(axi_loads.pop_front());
  endfunction

  task automatic check_read_size(input word_t addr, input logic [2:0] size);
    foreach (axi_loads[i]) begin
      if (axi_loads[i].addr == addr && 3'(axi_loads[i].size) == size) begin
        axi_loads.delete(i);
        return;
      end
    end
    fail($sformatf("AXI read %h arsize %0d matches no load of that address and size", addr, size));
  endtask

  function automatic logic [7:0] axi_byte(input word_t addr);
    return axi_mem.exists(addr) ? axi_mem[addr] : initial_byte(addr);
  endfunction

  function automatic bit is_error_word(input logic [29:0] word);
    return (word == AXIMEM_ERR_WORD[31:2]) || (word == AXIDEV_ERR_WORD[31:2])
        || (word == LDEV_ERR_WORD[31:2]);
  endfunction

  task automatic check_device_order(input bit write, input word_t addr);
    dev_access_t expected;
    if (exp_dev.size() == 0) begin
      fail($sformatf("unexpected device %s at %h", write ? "write" : "read", addr));
      return;
    end
    expected = exp_dev.pop_front();
    if (expected.write != write || expected.addr != addr) begin
      fail($sformatf(
           "device access %s %h, expected %s %h",
           write ? "write" : "read",
           addr,
           expected.write ? "write" : "read",
           expected.addr
           ));
    end
  endtask

  task automatic axi_write_pair();
    axi_addr_t a;
    axi_beat_t w;
    store_t    expected;
    a = aw_queue.pop_front();
    w = w_queue.pop_front();
    if (exp_axi_wr.size() == 0) begin
      fail($sformatf("AXI write to %h with nothing released", a.addr));
    end else begin
      expected = exp_axi_wr.pop_front();
      if (expected.addr != a.addr || (w.strb != 0 && (expected.strb != w.strb
          || (expected.data & {{8{w.strb[3]}}, {8{w.strb[2]}}, {8{w.strb[1]}}, {8{w.strb[0]}}})
          != (w.data & {{8{w.strb[3]}}, {8{w.strb[2]}}, {8{w.strb[1]}}, {8{w.strb[0]}}})))) begin
        fail($sformatf(
             "AXI write %h strb %b data %h, expected %h strb %b data %h",
             a.addr,
             w.strb,
             w.data,
             expected.addr,
             expected.strb,
             expected.data
             ));
      end
      if (a.prot[0] != (expected.priv == PRIV_M)) fail("AXI write prot");
      if (a.size != strobe_size(expected.strb)) begin
        fail($sformatf(
             "AXI write %h awsize %0d, expected %0d", a.addr, a.size, strobe_size(expected.strb)));
      end
      if (w.strb != 0 && $countones(w.strb) != (1 << a.size))
        fail("AXI write size and strobes disagree");
    end
    if (a.cache != (region_is_device(addr_region(a.addr)) ? AXI_CACHE_DEVICE : AXI_CACHE_MEMORY))
      fail("AXI write cache");
    for (int i = 0; i < 4; i++) begin
      if (w.strb[i]) axi_mem[{a.addr[31:2], 2'(i)}] = w.data[i*8+:8];
    end
    b_queue.push_back('{cycle + $urandom_range(0, axi_max_latency), '0,
                      is_error_word(a.addr[31:2]) ? AXI_RESP_SLVERR : AXI_RESP_OKAY});
  endtask

  always @(posedge clk) begin
    if (!rst_ni) begin
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.arready <= 1'b0;
      axi.bvalid  <= 1'b0;
      axi.rvalid  <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      r_queue.delete();
      write_words.delete();
      ar_waiting   <= 0;
      fence_blocks <= 0;
    end else begin
      check_read_order();
      ar_waiting   <= axi.arvalid && !axi.arready;
      fence_blocks <= w_fence && !w_commit;

      // Address and data
      if (axi.awvalid && axi.awready) begin
        aw_count++;
        write_words.push_back(axi.awaddr[31:2]);
        aw_queue.push_back('{axi.awaddr, axi.awsize, axi.awprot, axi.awcache});
        if (region_is_device(addr_region(axi.awaddr))) check_device_order(1, axi.awaddr);
        if (axi.awlen != 0 || axi.awburst != AXI_BURST_INCR || axi.awid != 0) fail("AW attributes");
      end
      if (axi.wvalid && axi.wready) begin
        w_count++;
        w_queue.push_back('{axi.wstrb, axi.wdata});
        if (!axi.wlast) fail("wlast low");
      end
      if (aw_queue.size() != 0 && w_queue.size() != 0) axi_write_pair();
      if (axi.arvalid && axi.arready) begin
        word_t data;
        ar_count++;
        for (int i = 0; i < 4; i++) data[i*8+:8] = axi_byte({axi.araddr[31:2], 2'(i)});
        if (region_is_device(addr_region(axi.araddr))) check_device_order(0, axi.araddr);
        if (axi.arlen != 0 || axi.arburst != AXI_BURST_INCR || axi.arid != 0) fail("AR attributes");
        check_read_size(axi.araddr, axi.arsize);
        if (axi.arcache != (region_is_device(
                addr_region(axi.araddr)
            ) ? AXI_CACHE_DEVICE : AXI_CACHE_MEMORY))
          fail("AR cache");
        r_queue.push_back('{cycle + $urandom_range(1, axi_max_latency + 1), data,
                          is_error_word(axi.araddr[31:2]) ? AXI_RESP_SLVERR : AXI_RESP_OKAY});
      end

      // Responses in order
      if (axi.bvalid && axi.bready) begin
        b_count++;
        void'(b_queue.pop_front());
        void'(write_words.pop_front());
      end
      if (axi.rvalid && axi.rready) begin
        r_count++;
        void'(r_queue.pop_front());
      end
      axi.bvalid <= 1'b0;
      if (b_queue.size() != 0 && !hold_b && b_queue[0].ready_at <= cycle) begin
        axi.bvalid <= 1'b1;
        axi.bresp  <= b_queue[0].resp;
      end
      axi.rvalid <= 1'b0;
      if (r_queue.size() != 0 && !hold_r && r_queue[0].ready_at <= cycle) begin
        axi.rvalid <= 1'b1;
        axi.rdata  <= r_queue[0].data;
        axi.rresp  <= r_queue[0].resp;
      end

      axi.awready <= ($urandom_range(0, 99) < axi_ready_pct);
      axi.wready  <= !hold_w && ($urandom_range(0, 99) < axi_ready_pct);
      axi.arready <= ($urandom_range(0, 99) < axi_ready_pct);
    end
  end

  assign axi.bid   = '0;
  assign axi.rid   = '0;
  assign axi.rlast = 1'b1;

  // ---------------------------------------------------------------------------
  // LOCAL DEVICE
  // ---------------------------------------------------------------------------
  int         dev_busy_until;
  bit         dev_owed;
  logic [7:0] dev_mem        [word_t];

  always @(posedge clk) begin
    if (!rst_ni) begin
      dev.req_ready <= 1'b0;
      dev.rsp_valid <= 1'b0;
      dev_owed      <= 0;
    end else begin
      dev.rsp_valid <= 1'b0;
      if (dev.req_valid && dev.req_ready) begin
        word_t addr;
        word_t data;
        addr = LDEV_BASE | word_t'(dev.req_addr);
        check_device_order(dev.req_write, addr);
        if (dev_owed) fail("second local device request while one is owed");
        if (dev.req_write) begin
          store_t expected;
          if (exp_ldev_wr.size() == 0) fail("local device write with nothing released");
          else begin
            expected = exp_ldev_wr.pop_front();
            if (expected.strb != dev.req_strb || expected.addr[15:0] != dev.req_addr
                || (expected.data & {{8{dev.req_strb[3]}}, {8{dev.req_strb[2]}},
                {8{dev.req_strb[1]}}, {8{dev.req_strb[0]}}}) != (dev.req_wdata &
                {{8{dev.req_strb[3]}}, {8{dev.req_strb[2]}}, {8{dev.req_strb[1]}},
                {8{dev.req_strb[0]}}})) begin
              fail($sformatf("local device write %h %b %h", addr, dev.req_strb, dev.req_wdata));
            end
          end
          for (int i = 0; i < 4; i++)
          if (dev.req_strb[i]) dev_mem[{addr[31:2], 2'(i)}] = dev.req_wdata[i*8+:8];
        end
        for (int i = 0; i < 4; i++) begin
          data[i*8+:8] = dev_mem.exists({addr[31:2], 2'(i)}) ? dev_mem[{addr[31:2], 2'(i)}] : 8'h00;
        end
        dev.rsp_rdata  <= data;
        dev.rsp_err    <= is_error_word(addr[31:2]);
        dev_owed       <= 1;
        dev_busy_until <= cycle + $urandom_range(1, axi_max_latency + 1);
      end else if (dev_owed && cycle >= dev_busy_until) begin
        dev.rsp_valid <= 1'b1;
        dev_owed      <= 0;
      end
      dev.req_ready <= ($urandom_range(0, 99) < axi_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKPOINT STAND-IN
  // ---------------------------------------------------------------------------
  seq_t      open_seq;
  int        open_count;
  interval_t closed          [$];
  bit        dev_returned;
  bit        release_now;
  seq_t      release_seq_now;
  bit        slot_commit_now;
  bit        quiesced;

  seq_t      open_seq_drive;

  // The stand-in changes its state inside the clock edge, so what the DUT
  // sees is copied at the falling edge to keep the two apart
  always @(negedge clk) begin
    open_seq_drive <= open_seq;
    quiesced       <= (open_count == 0) && (closed.size() == 0);
    closed_busy    <= closed.size() >= 4;
  end

  assign ckpt.open_seq           = open_seq_drive;
  assign ckpt.quiesced           = quiesced;
  assign ckpt.release_valid      = release_now;
  assign ckpt.release_seq        = release_seq_now;
  assign ckpt.dev_slot_committed = slot_commit_now;

  // ---------------------------------------------------------------------------
  // PIPELINE AND WRITEBACK STAND-IN
  // ---------------------------------------------------------------------------
  instr_t x_i;
  instr_t m_i;
  instr_t w_i;
  int     next_id;
  int     committed;
  bit     irq_now;
  bit     rollback_now;  // random rollback from the journal drain
  bit     stall_d_now;
  bit     force_w_stall;  // directed: W waits
  bit     hold_close;  // directed: the open interval does not close
  bit     force_close;  // directed: the open interval closes at this edge

  typedef instr_t instr_queue_t[$];
  typedef int int_queue_t[$];
  typedef word_t word_queue_t[$];

  instr_queue_t program_q;
  int_queue_t   dev_ret_expected;
  word_queue_t  dev_ret_value;

  logic         w_exc_trap;
  logic         w_trap;
  logic         w_rollback;
  logic         w_stall;
  logic         w_commit;
  logic         w_device_load;
  logic         w_axi_load;
  logic         w_device_store;
  logic         w_fence;
  logic         irq_issue;  // an interrupt in the cycle a device load would issue
  logic         read_trap;  // an interrupt in the cycle a marked load reads the DTCM
  bit           closed_busy;  // keeps sequence numbers from wrapping onto a closed interval

  always_comb begin
    w_device_load = w_i.valid && w_i.op == OP_LOAD && region_is_device(addr_region(w_i.addr));
    w_axi_load = w_i.valid && w_i.op == OP_LOAD && addr_region(w_i.addr) == REGION_AXIMEM;
    w_device_store = w_i.valid && w_i.op == OP_STORE && region_is_device(addr_region(w_i.addr));
    w_fence = w_i.valid && w_i.op == OP_FENCE;
    w_exc_trap    = w_i.valid && !w_i.uncorr && !w_i.dtcm_uncorr
        && (w_i.m_exc.valid || (w_axi_load && !lsu.w_wait && lsu.w_exc.valid));
    w_rollback = (w_i.valid && (w_i.uncorr || w_i.dtcm_uncorr)) || rollback_now;
    irq_issue = irq_at_issue && w_device_load && !lsu.w_wait && quiesced;
    read_trap = x_i.valid && x_i.trap_on_read && dtcm.req && !dtcm.we
        && (dtcm.addr == x_i.addr[TCM_ADDR_W+1:2]);
    w_trap = (!quiesce && (w_exc_trap || irq_now || irq_issue || read_trap)) || w_rollback;
    w_stall       = w_i.valid && !w_trap && (lsu.w_wait || (w_device_load && !quiesced)
        || (w_device_store && closed_busy) || (w_fence && (!lsu.stores_idle || !quiesced))
        || quiesce || force_w_stall);
    w_commit = w_i.valid && !w_trap && !w_stall;
  end

  assign pipe.stall_d       = stall_d_now;
  assign pipe.stall_x       = lsu.x_stall;
  assign pipe.stall_w       = w_stall;
  assign pipe.redirect_x    = 1'b0;
  assign pipe.redirect_x_pc = '0;
  assign pipe.redirect_w    = w_trap;
  assign pipe.redirect_w_pc = '0;

  assign lsu.x_valid        = x_i.valid && x_i.op != OP_FENCE;
  assign lsu.x_load         = x_i.op == OP_LOAD;
  assign lsu.x_store        = x_i.op == OP_STORE;
  assign lsu.x_addr         = x_i.addr;
  assign lsu.x_size         = x_i.size;
  assign lsu.x_unsigned     = x_i.zext;
  assign lsu.x_store_data   = x_i.data;
  assign lsu.x_uncorr       = x_i.uncorr;
  assign lsu.w_commit       = w_commit;
  assign lsu.w_fence        = w_fence;
  assign pmp.data_priv      = x_i.valid ? x_i.priv : PRIV_M;
  assign pmp.fetch_priv     = PRIV_M;
  assign pmp.cfg            = '0;
  assign pmp.addr           = '0;
  assign ckpt.rollback      = w_rollback;
  assign ckpt.discard       = w_rollback;
  assign ckpt.commit_dev_rd = w_i.rd;
  assign lsu.bus_error_ack  = lsu.bus_error_irq;

  // ---------------------------------------------------------------------------
  // INSTRUCTION GENERATOR
  // ---------------------------------------------------------------------------
  function automatic word_t pick_addr(input int kind);
    case (kind)
      0: return DTCM_BASE + word_t'(4 * $urandom_range(0, 7));
      1: return AXIMEM_BASE + word_t'(4 * $urandom_range(0, 7));
      2: return AXIDEV_BASE + word_t'(4 * $urandom_range(0, 3));
      3: return LDEV_BASE + word_t'(4 * $urandom_range(0, 3));
      4: return DTCM_POISON_WORD;
      5: return AXIMEM_ERR_WORD;
      6: return ($urandom_range(0, 1) != 0) ? AXIDEV_ERR_WORD : LDEV_ERR_WORD;
      default: return ($urandom_range(0, 1) != 0) ? ITCM_BASE : 32'h0000_1000;
    endcase
  endfunction

  function automatic instr_t make_instr(input op_e op, input word_t addr, input mem_size_e size,
                                        input bit zext, input word_t data);
    instr_t instr;
    instr       = nop();
    instr.valid = 1;
    instr.op    = op;
    instr.addr  = addr;
    instr.size  = size;
    instr.zext  = zext;
    instr.data  = data;
    instr.priv  = PRIV_M;
    instr.rd    = reg_addr_t'($urandom_range(1, 31));
    return instr;
  endfunction

  function automatic instr_t random_instr();
    instr_t    instr;
    int        kind;
    int        pick;
    mem_size_e size;
    word_t     addr;
    pick = $urandom_range(0, 99);
    if (pick < 40) kind = 0;
    else if (pick < 70) kind = 1;
    else if (pick < 78) kind = 2;
    else if (pick < 86) kind = 3;
    else if (pick < 90) kind = 4;
    else if (pick < 93) kind = 5;
    else if (pick < 95) kind = 6;
    else kind = 7;
    size = mem_size_e'($urandom_range(0, 2));
    addr = pick_addr(kind);
    if ($urandom_range(0, 19) == 0) addr += word_t'($urandom_range(1, 3));
    else addr += word_t'(($urandom_range(0, 3) >> size) << size);
    instr = make_instr(
        (kind == 4 || $urandom_range(
            0, 1
        ) == 0) ? OP_LOAD : OP_STORE,
        addr,
        size,
        $urandom_range(
            0, 1
        ) != 0,
        $urandom()
    );
    if ($urandom_range(0, 99) == 0) instr.uncorr = 1;
    if ($urandom_range(0, 199) == 0) instr.priv = PRIV_U;
    return instr;
  endfunction

  // ---------------------------------------------------------------------------
  // COMMIT CHECKS
  // ---------------------------------------------------------------------------
  int poison_state;  // 0 clean, 1 poisoned, 2 rolled back once on it, 3 repair store sent
  bit persist_armed;  // the next load that reads the poisoned word must fault

  // The first load to read the word after its rollback takes the fault, and
  // an uncorrectable operand only clears the mark
  function automatic bit reads_poison_word(input instr_t instr);
    return instr.valid && instr.op == OP_LOAD && instr.addr[31:2] == DTCM_POISON_WORD[31:2]
        && !(expected_exc(instr).valid && expected_exc(instr).cause == EXC_LOAD_MISALIGNED);
  endfunction

  function automatic word_t device_value(input word_t addr, input mem_size_e size, input bit zext);
    return ref_load(addr, size, zext);
  endfunction

  task automatic close_interval(input bit dev_load);
    interval_t interval;
    interval.seq      = open_seq;
    interval.delay    = $urandom_range(2, 12);
    interval.dev_load = dev_load;
    closed.push_back(interval);
    open_seq   = open_seq + 1'b1;
    open_count = 0;
  endtask

  task automatic commit_instr(input instr_t instr);
    word_t   got;
    word_t   expected;
    region_e region;
    region = addr_region(instr.addr);
    committed++;
    open_count++;
    if (instr.op == OP_FENCE) begin
    end else if (instr.op == OP_STORE) begin
      store_t store;
      store.seq  = open_seq;
      store.addr = instr.addr;
      store.strb = lanes(instr.addr[1:0], instr.size);
      store.data = instr.data << (8 * instr.addr[1:0]);
      store.priv = instr.priv;
      pending.push_back(store);
      if (region_is_device(region)) close_interval(0);
    end else if (region_is_device(region)) begin
      dev_access_t access;
      access.write = 0;
      access.addr  = instr.addr;
      exp_dev.push_back(access);
      if (is_error_word(instr.addr[31:2])) exp_bus_errors++;
      dev_ret_expected.push_back(int'(instr.rd));
      dev_ret_value.push_back(device_value(instr.addr, instr.size, instr.zext));
      dev_returned = 0;
      close_interval(1);
    end else begin
      got      = instr.m_ready ? instr.m_data : lsu.w_load_data;
      expected = ref_load(instr.addr, instr.size, instr.zext);
      if (got !== expected) begin
        fail($sformatf(
             "load %0d %h size %0d got %h expected %h",
             instr.id,
             instr.addr,
             instr.size,
             got,
             expected
             ));
      end
      if (region == REGION_DTCM && !instr.m_ready) fail("DTCM load not ready in M");
    end
  endtask

  task automatic release_interval(input seq_t seq);
    store_t kept[$];
    foreach (pending[i]) begin
      if (pending[i].seq == seq) begin
        region_e region;
        region = addr_region(pending[i].addr);
        for (int b = 0; b < 4; b++) begin
          if (pending[i].strb[b]) begin
            released_img[{pending[i].addr[31:2], 2'(b)}] = pending[i].data[b*8+:8];
          end
        end
        if (region == REGION_AXIMEM || region == REGION_AXIDEV) exp_axi_wr.push_back(pending[i]);
        if (region == REGION_LDEV) exp_ldev_wr.push_back(pending[i]);
        if (region_is_device(region)) exp_dev.push_back('{1, pending[i].addr});
        if (is_error_word(pending[i].addr[31:2])) exp_bus_errors++;
        if (pending[i].addr[31:2] == DTCM_POISON_WORD[31:2] && poison_state == 3) poison_state = 0;
      end else begin
        kept.push_back(pending[i]);
      end
    end
    pending = kept;
  endtask

  // Rollback drops the open interval and every closed one except an issued device load
  task automatic discard_intervals();
    interval_t kept[$];
    foreach (closed[i]) if (closed[i].dev_load) kept.push_back(closed[i]);
    closed = kept;
    pending.delete();
    open_count = 0;
    open_seq   = open_seq + 1'b1;
    if (poison_state == 3) poison_state = 1;
  endtask

  task automatic check_trap(input instr_t instr);
    exc_t expected;
    expected = expected_exc(instr);
    if (instr.uncorr) return;
    if (instr.dtcm_uncorr) begin
    end else if (w_axi_load && lsu.w_exc.valid) begin
      if (!is_error_word(instr.addr[31:2])) fail("AXI load error on a clean word");
      if (lsu.w_exc.cause != EXC_LOAD_ACCESS || lsu.w_exc.tval != instr.addr)
        fail("AXI load fault");
    end else if (instr.m_exc.valid && !expected.valid) begin
      if (instr.op == OP_LOAD && instr.m_exc.cause == EXC_LOAD_ACCESS
          && instr.addr[31:2] == DTCM_POISON_WORD[31:2] && poison_state == 2) begin
        // The handler rewrites the word, as software would
        program_q.push_front(
            make_instr(
            OP_STORE, DTCM_POISON_WORD, MEM_WORD, 0, ref_load(DTCM_POISON_WORD, MEM_WORD, 1)));
        poison_state = 3;
      end else begin
        fail($sformatf("unexpected exception at %h cause %0d", instr.addr, instr.m_exc.cause));
      end
    end else if (instr.m_exc != expected) begin
      fail($sformatf(
           "exception at %h cause %0d, expected valid %0d cause %0d",
           instr.addr,
           instr.m_exc.cause,
           expected.valid,
           expected.cause
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // CYCLE
  // ---------------------------------------------------------------------------
  instr_t x_after_reset;
  bit     drain_all;  // close and release everything, end of test

  always @(posedge clk) begin
    cycle++;
    if (dtcm.req) begin
      dtcm_rdata_q <= dtcm_mem[dtcm.addr];
      if (dtcm.we) begin
        dtcm_mem[dtcm.addr] = dtcm.wdata;
        if (dtcm_flipped.exists(dtcm.addr)) dtcm_flipped.delete(dtcm.addr);
      end
    end
    if (!rst_ni) begin
      if (axi.awvalid || axi.wvalid || axi.arvalid || dev.req_valid) fail("valid during reset");
    end

    if (rst_ni && lsu.bus_error_irq && !is_error_word(lsu.bus_error_addr[31:2])) begin
      fail($sformatf("bus error interrupt with address %h", lsu.bus_error_addr));
    end
    if (rst_ni && cycle > 8 && tmr_err != '0 && !upset_recent) begin
      fail("replica disagreement without an upset");
    end
    if (upset_recent && tmr_err != '0) upsets_seen++;
    for (int slot = 0; slot < EVENT_SLOTS; slot++) begin
      if (event_o[slot].valid && rst_ni) begin
        if (event_o[slot].unit != UNIT_LSU) fail("event unit");
        if (event_o[slot].err_class == ERR_BUS) begin
          got_bus_errors++;
          if (!is_error_word(event_o[slot].addr[31:2]))
            fail($sformatf("bus error reported at %h", event_o[slot].addr));
        end
        if (event_o[slot].err_class == ERR_CORRECTED && (event_o[slot].addr & DTCM_MASK) != DTCM_BASE)
          fail("corrected event outside the DTCM");
      end
    end

    if (!core_rst_ni) begin
      x_i             <= x_after_reset;
      m_i             <= nop();
      w_i             <= nop();
      irq_now         <= 0;
      rollback_now    <= 0;
      stall_d_now     <= 0;
      release_now     <= 0;
      slot_commit_now <= 0;
      pending.delete();
      closed.delete();
      open_count    = 0;
      persist_armed = 0;
      dev_ret_expected.delete();
      dev_ret_value.delete();
    end else begin
      instr_t new_m;

      // Device load return
      if (lsu.dev_ret_valid) begin
        if (dev_ret_expected.size() == 0) fail("device return not owed");
        else begin
          reg_addr_t rd;
          word_t     value;
          rd    = reg_addr_t'(dev_ret_expected.pop_front());
          value = dev_ret_value.pop_front();
          if (lsu.dev_ret_rd != rd || lsu.dev_ret_data !== value) begin
            fail($sformatf(
                 "device return x%0d=%h, expected x%0d=%h",
                 lsu.dev_ret_rd,
                 lsu.dev_ret_data,
                 rd,
                 value
                 ));
          end
        end
        if (ckpt.dev_ret_valid !== 1'b1 || ckpt.dev_ret_data !== lsu.dev_ret_data)
          fail("checkpoint return");
        dev_returned = 1;
      end

      // Checkpoint: release the oldest closed interval after its delay
      release_now     <= 0;
      slot_commit_now <= 0;
      if (closed.size() != 0 && !w_rollback) begin
        if (closed[0].delay > 0) closed[0].delay--;
        else if (!closed[0].dev_load || dev_returned) begin
          release_now     <= 1;
          release_seq_now <= closed[0].seq;
          slot_commit_now <= closed[0].dev_load;
          release_interval(closed[0].seq);
          void'(closed.pop_front());
        end
      end

      // W outcome
      if (w_i.valid && w_rollback && w_i.dtcm_uncorr && !w_i.uncorr) begin
        persist_armed = 1;
        if (w_i.addr[31:2] != DTCM_POISON_WORD[31:2]) fail("uncorrectable flag on a clean word");
        else if (poison_state == 0) fail("uncorrectable flag not expected");
        else if (poison_state == 1 || poison_state == 3) begin
          instr_t replay;
          poison_state  = 2;
          replay        = w_i;
          replay.replay = 1;
          program_q.push_front(replay);
        end
      end
      if (w_i.valid && w_commit) commit_instr(w_i);
      else if (w_i.valid && w_trap && !irq_now && !irq_issue && !read_trap && !rollback_now)
        check_trap(w_i);
      if (w_i.valid && w_commit && expected_exc(w_i).valid) fail("committed past an exception");
      if (w_rollback) discard_intervals();

      // Interval closes
      if (open_count > 0 && !w_rollback && closed.size() == 0 && (force_close || (!quiesce
          && !hold_close && (ckpt.sb_full || open_count >= 64 || drain_all
          || $urandom_range(
              0, 15
          ) == 0 || (w_device_load && !w_commit) || (w_fence && !w_commit))))) begin
        close_interval(0);
      end

      // Stage registers, by the pipeline rules
      new_m             = m_i;
      new_m.m_ready     = lsu.m_data_ready;
      new_m.m_data      = lsu.m_load_data;
      new_m.m_exc       = lsu.m_exc;
      new_m.dtcm_uncorr = (m_i.op == OP_LOAD) && lsu.m_dtcm_uncorr;
      if (pipe.flush) begin
        w_i <= nop();
        m_i <= nop();
        x_i <= nop();
      end else begin
        instr_t next_x;
        instr_t next_m;
        if (!pipe.hold_w) begin
          if (m_i.persist_fault && (!new_m.m_exc.valid || new_m.m_exc.cause != EXC_LOAD_ACCESS
              || new_m.dtcm_uncorr)) begin
            fail($sformatf(
                 "load %0d at %h after its rollback: exception %0d cause %0d, uncorrectable %0d",
                 m_i.id,
                 m_i.addr,
                 new_m.m_exc.valid,
                 new_m.m_exc.cause,
                 new_m.dtcm_uncorr
                 ));
          end
          w_i <= new_m;
        end
        if (!pipe.hold_m) begin
          next_m = pipe.bubble_m ? nop() : x_i;
          note_axi_load(next_m);
          if (reads_poison_word(next_m)) begin
            next_m.persist_fault = persist_armed && !next_m.uncorr;
            persist_armed = 0;
          end
          m_i <= next_m;
        end
        if (!pipe.hold_x) begin
          next_x = nop();
          if (!pipe.bubble_x && program_q.size() != 0) next_x = program_q.pop_front();
          next_x.id = next_id++;
          x_i <= next_x;
        end
      end

      irq_now <= force_irq || (!drain_all && ($urandom_range(0, 999) < irq_permille));
      rollback_now <= force_rollback || (!drain_all && ($urandom_range(
          0, 999
      ) < rollback_permille));
      stall_d_now <= !steady_issue && ($urandom_range(0, 9) == 0);

      // Upsets in the DTCM array
      if ($urandom_range(0, 999) < flip_permille) begin
        tcm_addr_t word;
        word = tcm_addr_t'($urandom_range(0, 7));
        if (!dtcm_flipped.exists(word)) begin
          dtcm_mem[word] ^= code_t'(1) << $urandom_range(0, CODE_W - 1);
          dtcm_flipped[word] = 1;
        end
      end
      if (poison_state == 0 && flip_permille > 0 && $urandom_range(0, 299) == 0) begin
        dtcm_mem[DTCM_POISON_WORD[15:2]] ^= code_t'(3);
        poison_state = 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCES
  // ---------------------------------------------------------------------------
  function automatic instr_t nop();
    instr_t instr;
    instr.valid         = 0;
    instr.id            = 0;
    instr.op            = OP_NOP;
    instr.addr          = '0;
    instr.size          = MEM_BYTE;
    instr.zext          = 0;
    instr.data          = '0;
    instr.uncorr        = 0;
    instr.priv          = PRIV_M;
    instr.rd            = '0;
    instr.replay        = 0;
    instr.trap_on_read  = 0;
    instr.persist_fault = 0;
    instr.m_ready       = 0;
    instr.m_data        = '0;
    instr.m_exc         = '0;
    instr.dtcm_uncorr   = 0;
    return instr;
  endfunction

  task automatic add_gap(input int count);
    repeat (count) program_q.push_back(nop());
  endtask

  // Store then load the same word for every size and byte offset
  task automatic build_store_load(input word_t base);
    for (int store_size = 0; store_size < 3; store_size++) begin
      for (int store_offset = 0; store_offset < 4; store_offset += (1 << store_size)) begin
        for (int load_size = 0; load_size < 3; load_size++) begin
          for (int load_offset = 0; load_offset < 4; load_offset += (1 << load_size)) begin
            for (int gap = 0; gap < 4; gap++) begin
              word_t addr;
              addr = base + word_t'(4 * $urandom_range(0, 3));
              program_q.push_back(
                  make_instr(
                  OP_STORE, addr + word_t'(store_offset), mem_size_e'(store_size), 0, $urandom()));
              add_gap(gap);
              program_q.push_back(
                  make_instr(OP_LOAD, addr + word_t'(load_offset), mem_size_e'(load_size), gap[0], 0
                  ));
            end
          end
        end
      end
    end
  endtask

  task automatic build_device(input word_t base);
    for (int i = 0; i < 60; i++) begin
      word_t     first;
      word_t     second;
      mem_size_e size;
      first  = base + word_t'(4 * $urandom_range(0, 3));
      second = ($urandom_range(0, 1) != 0) ? first : base + word_t'(4 * $urandom_range(0, 3));
      size   = mem_size_e'($urandom_range(0, 2));
      program_q.push_back(make_instr(OP_STORE, first, size, 0, $urandom()));
      add_gap($urandom_range(0, 2));
      program_q.push_back(make_instr(OP_LOAD, second, MEM_WORD, 0, 0));
      add_gap($urandom_range(0, 2));
    end
  endtask

  task automatic build_axi_store_load();
    for (int i = 0; i < 300; i++) begin
      word_t addr;
      addr = AXIMEM_BASE + word_t'(4 * $urandom_range(0, 3));
      program_q.push_back(make_instr(
                          OP_STORE, addr + word_t'($urandom_range(0, 3)), MEM_BYTE, 0, $urandom()));
      if ($urandom_range(0, 1) != 0)
        program_q.push_back(make_instr(OP_STORE, addr, MEM_WORD, 0, $urandom()));
      add_gap($urandom_range(0, 3));
      program_q.push_back(make_instr(OP_LOAD, addr, MEM_WORD, 0, 0));
    end
  endtask

  task automatic build_uncorr_device();
    for (int i = 0; i < 80; i++) begin
      instr_t instr;
      word_t  base;
      base = ($urandom_range(0, 1) != 0) ? AXIDEV_BASE : LDEV_BASE;
      instr = make_instr(
          ($urandom_range(
              0, 1
          ) != 0) ? OP_LOAD : OP_STORE,
          base + word_t'(4 * $urandom_range(
              0, 3
          )),
          MEM_WORD,
          0,
          $urandom()
      );
      instr.uncorr = ($urandom_range(0, 2) == 0);
      program_q.push_back(instr);
      add_gap($urandom_range(0, 2));
    end
  endtask

  task automatic build_random(input int count);
    for (int i = 0; i < count; i++) begin
      program_q.push_back(random_instr());
      if ($urandom_range(0, 3) == 0) add_gap($urandom_range(1, 3));
    end
  endtask

  // ---------------------------------------------------------------------------
  // CONTROLLED RESET
  // ---------------------------------------------------------------------------
  // A released store has its address accepted and its beat held back, and a
  // load has its read outstanding, when the core reset arrives. A load sits in
  // X in the first cycle after it.
  // A device read is held back while stores fill the buffer behind it, then a
  // rollback arrives with the read still outstanding
  bit force_rollback;

  task automatic run_rollback_device();
    int waited;
    hold_r = 1;
    program_q.push_back(make_instr(OP_LOAD, AXIDEV_BASE + 32'h8, MEM_WORD, 0, 0));
    for (int i = 0; i < 24; i++) begin
      program_q.push_back(make_instr(
                          OP_STORE, DTCM_BASE + word_t'(4 * (i % 8)), MEM_WORD, 0, $urandom()));
    end
    waited = 0;
    while (!ckpt.sb_full && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (!ckpt.sb_full) fail("store buffer never filled behind the device read");
    if (ar_count != 1 || r_queue.size() != 1) fail("device read not outstanding");
    force_rollback = 1;
    @(negedge clk);
    force_rollback = 0;
    repeat (10) @(negedge clk);
    hold_r = 0;
  endtask

  // An interrupt at every cycle offset around a device load: while it waits
  // in W, in the cycle it would issue, and after it issued. The load either
  // issues once or not at all.
  bit force_irq;
  bit irq_at_issue;

  task automatic wait_device_load_in_w();
    for (int i = 0; i < 2000 && !(w_device_load && w_i.op == OP_LOAD); i++) @(negedge clk);
  endtask

  task automatic push_device_pair(input int index);
    word_t addr;
    addr = ((index % 2) != 0) ? LDEV_BASE + 32'h4 : AXIDEV_BASE + 32'h4;
    program_q.push_back(make_instr(OP_STORE, addr, MEM_WORD, 0, $urandom()));
    program_q.push_back(make_instr(OP_LOAD, addr, MEM_WORD, 0, 0));
    program_q.push_back(make_instr(OP_STORE, DTCM_BASE, MEM_WORD, 0, $urandom()));
    add_gap(2);
  endtask

  task automatic run_irq_device();
    for (int offset = 0; offset < 8; offset++) begin
      push_device_pair(offset);
      wait_device_load_in_w();
      repeat (offset) @(negedge clk);
      force_irq = 1;
      @(negedge clk);
      force_irq = 0;
      repeat (60) @(negedge clk);
    end
    for (int index = 0; index < 2; index++) begin
      push_device_pair(index);
      irq_at_issue = 1;
      wait_device_load_in_w();
      for (int i = 0; i < 2000 && w_device_load; i++) @(negedge clk);
      irq_at_issue = 0;
      repeat (60) @(negedge clk);
    end
    for (int offset = 0; offset < 6; offset++) begin
      push_device_pair(offset);
      wait_device_load_in_w();
      for (int i = 0; i < 2000 && !(w_device_load && w_commit); i++) @(negedge clk);
      repeat (offset) @(negedge clk);
      force_irq = 1;
      @(negedge clk);
      force_irq = 0;
      repeat (60) @(negedge clk);
    end
  endtask

  task automatic run_ctrl_reset();
    instr_t load_after;
    hold_w = 1;
    program_q.push_back(make_instr(OP_STORE, AXIMEM_BASE + 32'h10, MEM_WORD, 0, 32'hC0DE_0001));
    add_gap(2);
    wait_cycles_until_aw(2000);
    hold_r = 1;
    program_q.push_back(make_instr(OP_LOAD, AXIMEM_BASE + 32'h20, MEM_WORD, 0, 0));
    wait_cycles_until_ar(2000);
    if (aw_count != 1 || w_count != 0 || ar_count != 1) fail("reset setup not reached");

    load_after    = make_instr(OP_LOAD, AXIMEM_BASE + 32'h30, MEM_WORD, 0, 0);
    x_after_reset = load_after;
    @(negedge clk);
    core_rst_ni = 1'b0;
    repeat (4) @(negedge clk);
    core_rst_ni   = 1'b1;
    x_after_reset = nop();
    repeat (3) @(negedge clk);
    hold_w = 0;
    repeat (6) @(negedge clk);
    hold_r = 0;
  endtask

  // Quiesce in mid-traffic: W stops, the closed interval is released and
  // drained, and the unit must report idle once nothing released or owed is
  // left, and stay idle. The controlled reset then drops the open interval's
  // stores, and the rest of the program runs.
  int quiesce_waits;

  task automatic run_quiesce_reset();
    int waited;
    bit idle_seen;
    int reads_at_idle;
    build_random(1500);
    for (int round = 0; round < 4; round++) begin
      repeat (150 + $urandom_range(0, 200)) @(negedge clk);
      quiesce   = 1'b1;
      idle_seen = 0;
      waited    = 0;
      while (waited < 3000 && !(idle_seen && waited > 40)) begin
        @(negedge clk);
        waited++;
        if (stores_idle && closed.size() == 0 && !release_now) begin
          if (!idle_seen) reads_at_idle = ar_count;
          idle_seen = 1;
          if (exp_axi_wr.size() != 0 || exp_ldev_wr.size() != 0)
            fail("idle with released stores not yet written");
          if (b_queue.size() != 0 || r_queue.size() != 0 || axi.bvalid || axi.rvalid)
            fail("idle with an AXI response owed");
        end else if (idle_seen) begin
          fail("stores_idle dropped under quiesce");
        end
      end
      if (!idle_seen) fail("stores_idle never rose under quiesce");
      else if (ar_count != reads_at_idle) fail("AXI read issued after idle");
      quiesce_waits += waited;
      core_rst_ni = 1'b0;
      repeat (3 + $urandom_range(0, 3)) @(negedge clk);
      core_rst_ni = 1'b1;
      quiesce     = 1'b0;
    end
  endtask

  task automatic wait_cycles_until_aw(input int limit);
    for (int i = 0; i < limit && aw_count == 0; i++) @(negedge clk);
  endtask

  task automatic wait_cycles_until_ar(input int limit);
    for (int i = 0; i < limit && ar_count == 0; i++) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // READS BESIDE A DRAIN AND BEHIND A FENCE
  // ---------------------------------------------------------------------------
  // A byte store to an AXI memory word is released while a load of the whole
  // word waits under quiesce, in M behind a held DTCM load or in W. Quiesce
  // drops from zero to three cycles after the release, so in one offset the
  // read decision meets the drain of the store.
  localparam word_t MEET_WORD = 32'h4000_0034;

  function automatic instr_t make_fence();
    instr_t instr;
    instr       = nop();
    instr.valid = 1;
    instr.op    = OP_FENCE;
    return instr;
  endfunction

  task automatic wait_w_commit(input op_e op);
    for (int i = 0; i < 2000 && !(w_i.valid && w_i.op == op && w_commit); i++) @(negedge clk);
  endtask

  task automatic run_read_meets_drain();
    steady_issue = 1;
    hold_close   = 1;
    for (int round = 0; round < 8; round++) begin
      bit from_m;
      bit placed;
      int offset;
      from_m = round[0];
      offset = round / 2;
      placed = 0;
      program_q.push_back(make_instr(
                          OP_STORE, MEET_WORD + word_t'(round % 4), MEM_BYTE, 0, $urandom()));
      add_gap(8);
      if (from_m) program_q.push_back(make_instr(OP_LOAD, DTCM_BASE + 32'h4, MEM_WORD, 0, 0));
      program_q.push_back(make_instr(OP_LOAD, MEET_WORD, MEM_WORD, 0, 0));

      // Close the store alone and keep its interval until the loads are placed
      wait_w_commit(OP_STORE);
      force_close = 1;
      @(negedge clk);
      force_close = 0;
      quiesce     = 1'b1;
      if (closed.size() != 1) fail("store interval did not close");
      else closed[0].delay = 40;

      for (int i = 0; i < 60 && release_now == 0; i++) begin
        @(negedge clk);
        if (from_m) begin
          placed = w_i.valid && w_i.op == OP_LOAD && m_i.valid && m_i.op == OP_LOAD
              && m_i.addr == MEET_WORD;
        end else begin
          placed = w_i.valid && w_i.op == OP_LOAD && w_i.addr == MEET_WORD && !m_i.valid;
        end
      end
      if (!release_now || !placed)
        fail($sformatf("round %0d: load not placed at the release", round));
      repeat (offset) @(negedge clk);
      quiesce = 1'b0;

      // Close the loads' interval and let it drain
      repeat (20) @(negedge clk);
      force_close = 1;
      @(negedge clk);
      force_close = 0;
      repeat (40) @(negedge clk);
    end
    hold_close   = 0;
    steady_issue = 0;
  endtask

  // A store whose write response is held, a fence, and a load of another
  // AXI memory word right behind it, which reaches M while the fence waits
  task automatic run_fence_load();
    for (int round = 0; round < 4; round++) begin
      bit        met;
      mem_size_e size;
      word_t     address;
      hold_b = 1;
      program_q.push_back(make_instr(OP_STORE, AXIMEM_BASE + 32'h40, MEM_WORD, 0, $urandom()));
      program_q.push_back(make_fence());
      size = mem_size_e'(2 - round % 3);
      address = AXIMEM_BASE + 32'h80 + word_t'(8 * round) + ((size == MEM_WORD) ? 0 : 2)
          + ((size == MEM_BYTE) ? 1 : 0);
      program_q.push_back(make_instr(OP_LOAD, address, size, 0, 0));
      met = 0;
      for (int i = 0; i < 200 && !(met && b_queue.size() != 0); i++) begin
        @(negedge clk);
        if (w_fence && m_i.valid && m_i.op == OP_LOAD) met = 1;
      end
      if (!met || b_queue.size() == 0)
        fail($sformatf("round %0d: load not behind the fence", round));
      repeat (10 + 10 * round) @(negedge clk);
      hold_b = 0;
      wait_w_commit(OP_FENCE);
      repeat (40) @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // UNCORRECTABLE WORD UNDER A SUB-WORD STORE
  // ---------------------------------------------------------------------------
  localparam word_t RMW_POISON_WORD = 32'h2000_0200;
  localparam word_t RMW_POISON_DATA = 32'h1122_3344;
  localparam code_t RMW_POISON_FLIP = code_t'(3);
  int rmw_events;

  always @(posedge clk) begin
    for (int slot = 0; slot < EVENT_SLOTS; slot++) begin
      if (rst_ni && event_o[slot].valid && event_o[slot].err_class == ERR_ROLLED_BACK) begin
        if (event_o[slot].addr != RMW_POISON_WORD) fail("uncorrectable event at the wrong word");
        rmw_events++;
      end
    end
  end

  task automatic run_rmw_poison();
    dtcm_mem[RMW_POISON_WORD[15:2]] = encode(RMW_POISON_DATA) ^ RMW_POISON_FLIP;
    program_q.push_back(make_instr(OP_STORE, RMW_POISON_WORD + 1, MEM_BYTE, 0, 32'h0000_00AB));
    add_gap(4);
  endtask

  // The merged word keeps both flipped bits, so it still reads as uncorrectable
  task automatic check_rmw_poison();
    code_t got;
    code_t expected;
    got = dtcm_mem[RMW_POISON_WORD[15:2]];
    expected = encode((RMW_POISON_DATA ^ word_t'(RMW_POISON_FLIP)) & 32'hFFFF_00FF | 32'h0000_AB00);
    if (got[XLEN-1:0] != expected[XLEN-1:0]) begin
      fail($sformatf("poisoned word data %h, expected %h", got[XLEN-1:0], expected[XLEN-1:0]));
    end
    if (correct(got) != got || got == expected) fail("poisoned word no longer uncorrectable");
    if (rmw_events != 1) fail($sformatf("%0d uncorrectable events, expected 1", rmw_events));
  endtask

  // ---------------------------------------------------------------------------
  // CORRECTION WRITE-BACK
  // ---------------------------------------------------------------------------
  // A load finds a single-bit error and two loads of other words follow, so
  // the port has no idle cycle. A second load of the word is then interrupted
  // in the cycle it reads the port. The first load's write-back must still
  // reach the array, and a later load must find the word clean.
  localparam word_t FIX_BASE = 32'h2000_0400;
  localparam int FIX_ROUNDS = 8;
  bit    steady_issue;  // no D stalls, so X takes one instruction per cycle
  word_t fix_word;
  bit    fix_written;
  int    fix_reports;
  int    fix_traps;

  always @(posedge clk) begin
    for (int slot = 0; slot < EVENT_SLOTS; slot++) begin
      if (rst_ni && event_o[slot].valid && event_o[slot].err_class == ERR_CORRECTED
          && event_o[slot].addr[31:2] == fix_word[31:2]) begin
        fix_reports++;
      end
    end
    if (read_trap) begin
      fix_traps++;
      if (fix_written) fail("correction written back with no idle port cycle");
    end
    if (dtcm.req && dtcm.we && dtcm.addr == fix_word[TCM_ADDR_W+1:2]) fix_written = 1;
  end

  task automatic wait_pipe_empty();
    while ((program_q.size() != 0 || x_i.valid || m_i.valid || w_i.valid)
        && cycle < TIMEOUT_CYCLES) begin
      @(negedge clk);
    end
  endtask

  task automatic run_dtcm_fix();
    steady_issue = 1;
    for (int round = 0; round < FIX_ROUNDS; round++) begin
      word_t     data;
      code_t     clean;
      tcm_addr_t word;
      instr_t    second;
      fix_word    = FIX_BASE + word_t'(16 * round);
      word        = fix_word[TCM_ADDR_W+1:2];
      data        = $urandom();
      clean       = encode(data);
      fix_written = 0;
      fix_reports = 0;
      fix_traps   = 0;
      for (int b = 0; b < 4; b++) released_img[fix_word+word_t'(b)] = data[b*8+:8];
      dtcm_mem[word] = clean ^ (code_t'(1) << $urandom_range(0, CODE_W - 1));

      program_q.push_back(make_instr(OP_LOAD, fix_word, MEM_WORD, 0, 0));
      program_q.push_back(make_instr(OP_LOAD, fix_word + 32'h4, MEM_WORD, 0, 0));
      program_q.push_back(make_instr(OP_LOAD, fix_word + 32'h8, MEM_WORD, 0, 0));
      second = make_instr(OP_LOAD, fix_word, MEM_WORD, 0, 0);
      second.trap_on_read = 1;
      program_q.push_back(second);
      wait_pipe_empty();
      repeat (16) @(negedge clk);
      if (fix_traps != 1) fail("second load of the corrected word was not interrupted");
      if (dtcm_mem[word] != clean) begin
        fail($sformatf(
             "DTCM %h holds %h after its correction, expected %h", fix_word, dtcm_mem[word], clean
             ));
      end

      program_q.push_back(make_instr(OP_LOAD, fix_word + 32'hC, MEM_WORD, 0, 0));
      program_q.push_back(make_instr(OP_LOAD, fix_word, MEM_WORD, 0, 0));
      wait_pipe_empty();
      repeat (8) @(negedge clk);
      if (fix_reports != 1) fail($sformatf("%0d corrected reports for one upset", fix_reports));
    end
    for (int round = 0; round < FIX_ROUNDS; round++) run_rmw_fix(round);
    for (int round = 0; round < FIX_ROUNDS; round++) run_held_fix(round);
    for (int round = 0; round < 3; round++) run_held_rollback(round);
    steady_issue = 0;
  endtask

  // A released byte store waits behind a stream of loads while the last load
  // of the stream finds a single-bit error in the word of the store. The
  // read-modify-write then reads the same upset before its correction is
  // written back, and the upset must still be reported once.
  localparam word_t RMW_FIX_BASE = 32'h2000_0600;
  localparam word_t HELD_FIX_BASE = 32'h2000_0700;
  localparam word_t LOAD_STREAM_BASE = 32'h2000_0800;

  task automatic run_rmw_fix(input int round);
    word_t     data;
    code_t     clean;
    tcm_addr_t word;
    fix_word    = RMW_FIX_BASE + word_t'(16 * round);
    word        = fix_word[TCM_ADDR_W+1:2];
    data        = $urandom();
    clean       = encode(data);
    fix_reports = 0;
    for (int b = 0; b < 4; b++) released_img[fix_word+word_t'(b)] = data[b*8+:8];
    dtcm_mem[word] = clean ^ (code_t'(1) << $urandom_range(0, CODE_W - 1));

    program_q.push_back(make_instr(OP_STORE, fix_word + word_t'(round % 4), MEM_BYTE, 0, $urandom()
                        ));
    for (int i = 0; i < 150; i++) begin
      program_q.push_back(make_instr(
                          OP_LOAD, LOAD_STREAM_BASE + word_t'(4 * (i % 8)), MEM_WORD, 0, 0));
    end
    program_q.push_back(make_instr(OP_LOAD, fix_word, MEM_WORD, 0, 0));
    wait_pipe_empty();
    repeat (16) @(negedge clk);
    if (pending.size() != 0) fail("byte store not released during the load stream");
    check_fixed_word(word);
    if (fix_reports != 1) begin
      fail($sformatf("%0d corrected reports for one upset under a byte store", fix_reports));
    end
  endtask

  // The word holds the byte store merged into the corrected data
  task automatic check_fixed_word(input tcm_addr_t word);
    word_t expected;
    expected = ref_load(fix_word, MEM_WORD, 1);
    if (dtcm_mem[word] != encode(expected)) begin
      fail($sformatf(
           "DTCM %h holds %h after the byte store, expected %h",
           fix_word,
           dtcm_mem[word],
           encode(
               expected
           )
           ));
    end
  endtask

  // The load of the word is held in X, with its copy in the X buffer, while
  // the byte store drains. It leaves X in the read, merge or write cycle of
  // the read-modify-write, one after the other from round to round.
  task automatic wait_port_read(input tcm_addr_t word);
    for (int i = 0; i < 2000 && !(dtcm.req && !dtcm.we && dtcm.addr == word); i++) @(negedge clk);
    if (!(dtcm.req && !dtcm.we && dtcm.addr == word)) fail("DTCM read of the word never seen");
  endtask

  task automatic run_held_fix(input int round);
    word_t     data;
    tcm_addr_t word;
    fix_word    = HELD_FIX_BASE + word_t'(16 * round);
    word        = fix_word[TCM_ADDR_W+1:2];
    data        = $urandom();
    fix_reports = 0;
    for (int b = 0; b < 4; b++) released_img[fix_word+word_t'(b)] = data[b*8+:8];
    dtcm_mem[word] = encode(data) ^ (code_t'(1) << $urandom_range(0, CODE_W - 1));

    hold_close = 1;
    program_q.push_back(make_instr(OP_STORE, fix_word + word_t'(round % 4), MEM_BYTE, 0, $urandom()
                        ));
    add_gap(3);
    program_q.push_back(make_instr(OP_LOAD, LOAD_STREAM_BASE, MEM_WORD, 0, 0));
    add_gap(1);
    program_q.push_back(make_instr(OP_LOAD, fix_word, MEM_WORD, 0, 0));
    for (
        int i = 0;
        i < 2000 && !(w_i.valid && w_i.addr == LOAD_STREAM_BASE && x_i.valid
        && x_i.addr == fix_word);
        i++
    ) begin
      @(negedge clk);
    end
    if (!(w_i.valid && x_i.valid && x_i.addr == fix_word)) fail("held load never reached X");
    force_w_stall = 1;
    wait_port_read(word);
    @(negedge clk);
    hold_close = 0;
    wait_port_read(word);
    repeat (round % 3) @(negedge clk);
    force_w_stall = 0;
    wait_pipe_empty();
    repeat (16) @(negedge clk);
    if (pending.size() != 0) fail("byte store not released under the held load");
    check_fixed_word(word);
    if (fix_reports != 1) begin
      fail($sformatf(
           "%0d corrected reports for one upset, held load leaving X %0d cycles after the read",
           fix_reports,
           round % 3
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // ROLLBACK OF A HELD LOAD
  // ---------------------------------------------------------------------------
  // The load of the poisoned word is held in X and keeps the poisoned copy in
  // the X buffer while a byte store to another word drains. It rolls back in
  // the write cycle of the read-modify-write (round 0) or one or two cycles
  // later, and the word is repaired before the replay reaches X. The replay
  // must read the port again and commit the repaired value.
  localparam word_t HELD_ROLLBACK_STORE = 32'h2000_0780;

  task automatic run_held_rollback(input int round);
    word_t     data;
    tcm_addr_t word;
    tcm_addr_t store_word;
    bit        in_write;
    word       = DTCM_POISON_WORD[TCM_ADDR_W+1:2];
    store_word = HELD_ROLLBACK_STORE[TCM_ADDR_W+1:2];
    data       = $urandom();
    for (int b = 0; b < 4; b++) released_img[DTCM_POISON_WORD+word_t'(b)] = data[b*8+:8];
    dtcm_mem[word] = encode(data) ^ code_t'(3);
    poison_state   = 1;

    hold_close     = 1;
    program_q.push_back(make_instr(OP_STORE, HELD_ROLLBACK_STORE + word_t'(round % 4), MEM_BYTE, 0,
                                   $urandom()));
    add_gap(3);
    program_q.push_back(make_instr(OP_LOAD, LOAD_STREAM_BASE, MEM_WORD, 0, 0));
    add_gap(1);
    program_q.push_back(make_instr(OP_LOAD, DTCM_POISON_WORD, MEM_WORD, 0, 0));
    for (
        int i = 0;
        i < 2000 && !(w_i.valid && w_i.addr == LOAD_STREAM_BASE && x_i.valid
        && x_i.addr == DTCM_POISON_WORD);
        i++
    ) begin
      @(negedge clk);
    end
    if (!(w_i.valid && x_i.valid && x_i.addr == DTCM_POISON_WORD)) fail("held load never reached X");

    // Held load takes its copy, then the byte store drains
    force_w_stall = 1;
    wait_port_read(word);
    @(negedge clk);
    hold_close = 0;
    wait_port_read(store_word);
    repeat (round) @(negedge clk);
    force_w_stall = 0;

    // Rollback, then the repair
    for (int i = 0; i < 20 && !(w_i.valid && w_rollback); i++) @(negedge clk);
    if (!(w_i.valid && w_rollback && w_i.addr == DTCM_POISON_WORD)) fail("held load did not roll back");
    in_write = dtcm.req && dtcm.we && (dtcm.addr == store_word);
    if ((round == 0) != in_write) fail($sformatf("rollback of round %0d in the write cycle %0d", round,
                                                 in_write));
    @(negedge clk);
    dtcm_mem[word] = encode(data);
    poison_state   = 0;
    persist_armed  = 0;
    wait_port_read(word);
    wait_pipe_empty();
    repeat (16) @(negedge clk);
    if (pending.size() != 0) fail("byte store not released under the held load");
  endtask

  // ---------------------------------------------------------------------------
  // WINDOW WRITE AFTER A STORE
  // ---------------------------------------------------------------------------
  // The scrubber reads a word and a released store then drains to it, as after
  // a fatal error. The scrubber write-back of the older value must be dropped,
  // a window write to the word must still be performed, and both a window read
  // and a load must return the window data.
  localparam word_t WINDOW_BASE = 32'h2000_0A00;
  localparam int WINDOW_ROUNDS = 4;

  task automatic wait_scrub_slot(input string what);
    int waited;
    waited = 0;
    while (!(scrub.req && scrub.gnt) && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (!(scrub.req && scrub.gnt)) fail($sformatf("%s never granted", what));
    repeat (2) @(negedge clk);
  endtask

  task automatic push_scrub(input bit we, input bit window, input tcm_addr_t word,
                            input code_t wdata);
    scrub_request_t request;
    request.we     = we;
    request.window = window;
    request.addr   = word;
    request.wdata  = wdata;
    scrub_script.push_back(request);
  endtask

  task automatic run_window_write();
    scrub_pause = 1;
    for (int round = 0; round < WINDOW_ROUNDS; round++) begin
      word_t     address;
      tcm_addr_t word;
      word_t     stored;
      word_t     written;
      int        reads_before;
      address = WINDOW_BASE + word_t'(16 * round);
      word    = address[TCM_ADDR_W+1:2];
      stored  = $urandom();
      written = $urandom();
      while (scrub.req || scrub_reading) @(negedge clk);

      // Walk read, then a store to the word drains
      push_scrub(0, 0, word, '0);
      wait_scrub_slot("walk read");
      program_q.push_back(make_instr(OP_STORE, address, MEM_WORD, 0, stored));
      wait_pipe_empty();
      for (int i = 0; i < 2000 && (pending.size() != 0 || !lsu.stores_idle); i++) @(negedge clk);
      if (dtcm_mem[word] != encode(stored)) fail("store did not reach the DTCM");

      // Stale write-back is dropped
      push_scrub(1, 0, word, scrub_code);
      wait_scrub_slot("write-back");
      if (dtcm_mem[word] != encode(stored)) begin
        fail($sformatf("write-back of the read value undid the store to %h", address));
      end

      // Window write is performed
      push_scrub(1, 1, word, encode(written));
      wait_scrub_slot("window write");
      if (dtcm_mem[word] != encode(written)) begin
        fail($sformatf(
             "window write to %h granted but not performed: DTCM holds %h, expected %h",
             address,
             dtcm_mem[word][XLEN-1:0],
             written
             ));
      end
      for (int b = 0; b < 4; b++) released_img[address+word_t'(b)] = written[b*8+:8];

      // Window read and load see it
      reads_before = window_reads;
      push_scrub(0, 1, word, '0);
      wait_scrub_slot("window read");
      if (window_reads != reads_before + 1) fail("window read data never arrived");
      else if (window_rdata != encode(written)) begin
        fail($sformatf(
             "window read of %h gave %h, expected %h", address, window_rdata[XLEN-1:0], written));
      end
      program_q.push_back(make_instr(OP_LOAD, address, MEM_WORD, 0, 0));
      wait_pipe_empty();
    end
    scrub_pause = 0;
  endtask

  // ---------------------------------------------------------------------------
  // WINDOW WRITE TO A BUFFERED WORD
  // ---------------------------------------------------------------------------
  // A load held in X behind a byte store to another word leaves its copy in
  // the X buffer. With the core idle a window write gives the word new data,
  // and the next load of the word must return it. A scrubber write-back of the
  // same word in between must not cost that load a port read.
  localparam word_t HELD_WINDOW_BASE = 32'h2000_0B00;
  localparam word_t HELD_WINDOW_STORE = 32'h2000_0B80;
  localparam int HELD_WINDOW_ROUNDS = 3;

  task automatic wait_held_buffer(input tcm_addr_t word);
    for (
        int i = 0;
        i < 20 && !(dut.u_access.xbuf_q.valid && dut.u_access.xbuf_q.addr == word);
        i++
    ) begin
      @(negedge clk);
    end
    if (!(dut.u_access.xbuf_q.valid && dut.u_access.xbuf_q.addr == word)) begin
      fail("held load left no copy in the X buffer");
    end
  endtask

  task automatic count_port_reads(input tcm_addr_t word, output int reads);
    reads = 0;
    for (int i = 0; i < 200 && (program_q.size() != 0 || x_i.valid || m_i.valid || w_i.valid); i++) begin
      if (dut.load_gnt && dtcm.addr == word) reads++;
      @(negedge clk);
    end
  endtask

  task automatic run_held_window(input int round);
    word_t     address;
    tcm_addr_t word;
    word_t     stored;
    word_t     written;
    int        reads;
    address = HELD_WINDOW_BASE + word_t'(16 * round);
    word    = address[TCM_ADDR_W+1:2];
    stored  = $urandom();
    written = ~stored;
    for (int b = 0; b < 4; b++) released_img[address+word_t'(b)] = stored[b*8+:8];
    dtcm_mem[word] = encode(stored);

    // Held load and its copy
    hold_close     = 1;
    program_q.push_back(make_instr(OP_STORE, HELD_WINDOW_STORE + word_t'(round % 4), MEM_BYTE, 0,
                                   $urandom()));
    add_gap(3);
    program_q.push_back(make_instr(OP_LOAD, LOAD_STREAM_BASE, MEM_WORD, 0, 0));
    add_gap(1);
    program_q.push_back(make_instr(OP_LOAD, address, MEM_WORD, 0, 0));
    for (
        int i = 0;
        i < 2000 && !(w_i.valid && w_i.addr == LOAD_STREAM_BASE && x_i.valid && x_i.addr == address);
        i++
    ) begin
      @(negedge clk);
    end
    if (!(w_i.valid && x_i.valid && x_i.addr == address)) fail("held load never reached X");
    force_w_stall = 1;
    wait_port_read(word);
    @(negedge clk);
    hold_close = 0;
    wait_held_buffer(word);
    force_w_stall = 0;
    wait_pipe_empty();
    for (int i = 0; i < 2000 && (pending.size() != 0 || !lsu.stores_idle); i++) @(negedge clk);
    if (!(dut.u_access.xbuf_q.valid && dut.u_access.xbuf_q.addr == word)) begin
      fail("X buffer lost the word before the window write");
    end

    // Walk write-back keeps the copy
    if (round == 1) begin
      push_scrub(1, 0, word, encode(stored));
      wait_scrub_slot("write-back");
      if (!dut.u_access.xbuf_q.valid) fail("walk write-back cleared the X buffer");
    end

    // Window write, then a load
    push_scrub(1, 1, word, encode(written));
    wait_scrub_slot("window write");
    if (dtcm_mem[word] != encode(written)) fail("window write not performed");
    for (int b = 0; b < 4; b++) released_img[address+word_t'(b)] = written[b*8+:8];
    program_q.push_back(make_instr(OP_LOAD, address, MEM_WORD, 0, 0));
    count_port_reads(word, reads);
    wait_pipe_empty();
    if (reads == 0) fail($sformatf("load of %h after the window write never read the port", address));
  endtask

  task automatic run_window_held();
    scrub_pause = 1;
    while (scrub.req || scrub_reading) @(negedge clk);
    for (int round = 0; round < HELD_WINDOW_ROUNDS; round++) run_held_window(round);
    scrub_pause = 0;
  endtask

  // ---------------------------------------------------------------------------
  // REPLICA UPSETS
  // ---------------------------------------------------------------------------
  // One replica bit of a voted register is flipped between clock edges. The
  // run must still match the reference and the disagreement must be flagged.
  bit upsets_on;
  bit upset_recent;
  int upsets_done;
  int upsets_seen;

  always @(negedge clk) begin
    upset_recent <= 0;
    if (upsets_on && rst_ni && core_rst_ni && !drain_all && $urandom_range(0, 19) == 0) begin
      int unsigned pick;
      int unsigned index;
      pick  = $urandom_range(0, 9);
      index = $urandom_range(0, 255);
      case (pick)
        0: dut.u_w_q.rep_a_q[index%$bits(dut.w_q)] ^= 1'b1;
        1: dut.u_access.u_m_op_q.rep_b_q[index%$bits(dut.u_access.m_op_q)] ^= 1'b1;
        2: dut.u_m_res_q.rep_c_q[index%$bits(dut.m_res_q)] ^= 1'b1;
        3: dut.u_access.u_xbuf_q.rep_a_q[index%$bits(dut.u_access.xbuf_q)] ^= 1'b1;
        4: dut.u_dev_q.rep_b_q[index%$bits(dut.dev_q)] ^= 1'b1;
        5: dut.u_bus.u_report.u_ptrs_q.rep_c_q[index%$bits(dut.u_bus.u_report.ptrs_q)] ^= 1'b1;
        6: dut.u_bus.u_store_buffer.u_ptrs_q.rep_a_q[index%12] ^= 1'b1;
        7: dut.u_bus.u_axi_master.u_wr_req_q.rep_b_q[index%64] ^= 1'b1;
        8: dut.u_bus.u_axi_master.u_rd_track_q.rep_c_q[index%8] ^= 1'b1;
        default: dut.u_dtcm.u_fix_q.rep_a_q[index%50] ^= 1'b1;
      endcase
      upsets_done++;
      upset_recent <= 1;
    end
  end

  // ---------------------------------------------------------------------------
  // RESPONSES DURING A CONTROLLED RESET
  // ---------------------------------------------------------------------------
  // As ctrl_reset, but the held beat and read are let go while the core reset
  // is low, so the write and the stale read complete inside the reset
  int reset_b_count;
  int reset_r_count;

  always @(posedge clk) begin
    if (rst_ni && !core_rst_ni) begin
      if ((axi.bvalid && !axi.bready) || (axi.rvalid && !axi.rready))
        fail("AXI response refused during a controlled reset with the error queue empty");
      if (axi.bvalid && axi.bready) reset_b_count++;
      if (axi.rvalid && axi.rready) reset_r_count++;
    end
  end

  task automatic run_reset_response();
    instr_t load_after;
    hold_w = 1;
    hold_r = 1;
    program_q.push_back(make_instr(OP_STORE, AXIMEM_BASE + 32'h14, MEM_WORD, 0, 32'hC0DE_0002));
    add_gap(2);
    wait_cycles_until_aw(2000);
    program_q.push_back(make_instr(OP_LOAD, AXIMEM_BASE + 32'h24, MEM_WORD, 0, 0));
    wait_cycles_until_ar(2000);
    if (aw_count != 1 || w_count != 0 || ar_count != 1) fail("reset setup not reached");

    load_after    = make_instr(OP_LOAD, AXIMEM_BASE + 32'h34, MEM_WORD, 0, 0);
    x_after_reset = load_after;
    @(negedge clk);
    core_rst_ni = 1'b0;
    @(negedge clk);
    hold_w = 0;
    hold_r = 0;
    repeat (12) @(negedge clk);
    core_rst_ni   = 1'b1;
    x_after_reset = nop();
  endtask

  task automatic check_reset_response();
    if (reset_b_count != 1 || reset_r_count != 1) begin
      fail($sformatf(
           "%0d write and %0d read responses inside the reset, expected one each",
           reset_b_count,
           reset_r_count
           ));
    end
    if (b_count != aw_count || r_count != ar_count) begin
      fail($sformatf(
           "%0d of %0d writes and %0d of %0d reads answered", b_count, aw_count, r_count, ar_count
           ));
    end
    if (axi_byte(AXIMEM_BASE + 32'h14) != 8'h02) fail("write completed in the reset lost its data");
  endtask

  // ---------------------------------------------------------------------------
  // THIRD REPORT SLOT
  // ---------------------------------------------------------------------------
  // A byte store drains onto an upset word while a load of another upset word,
  // held in X with its copy, leaves for M in the merge cycle of the
  // read-modify-write. Both DTCM slots then report in the write cycle. An AXI
  // store error held back on B is let go at a swept offset after the release,
  // so that in one round it is queued just ahead of that cycle and must leave
  // in slot 2.
  localparam word_t SLOT_STORE_BASE = 32'h2000_0B00;
  localparam word_t SLOT_LOAD_BASE = 32'h2000_0C00;
  localparam int SLOT_ROUNDS = 24;
  word_t slot_store_word;
  word_t slot_load_word;
  int    slot_store_reports;
  int    slot_load_reports;
  int    slot_bus_reports;
  int    triple_cycles;
  bit    slot_rounds_on;

  always @(posedge clk) begin
    if (rst_ni) begin
      for (int slot = 0; slot < EVENT_SLOTS; slot++) begin
        if (event_o[slot].valid && event_o[slot].err_class == ERR_CORRECTED) begin
          if (event_o[slot].addr[31:2] == slot_store_word[31:2]) slot_store_reports++;
          if (event_o[slot].addr[31:2] == slot_load_word[31:2]) slot_load_reports++;
        end
      end
      if (event_o[2].valid && event_o[2].err_class == ERR_BUS) begin
        slot_bus_reports++;
        if (event_o[2].addr != AXIMEM_ERR_WORD) fail("slot 2 bus error address");
      end
      if (slot_rounds_on && event_o[0].valid && event_o[1].valid) begin
        triple_cycles++;
        if (event_o[0].err_class != ERR_CORRECTED || event_o[0].addr[31:2] != slot_store_word[31:2])
          fail("slot 0 does not carry the read-modify-write report");
        if (event_o[1].err_class != ERR_CORRECTED || event_o[1].addr[31:2] != slot_load_word[31:2])
          fail("slot 1 does not carry the load report");
      end
    end
  end

  task automatic run_slot_round(input int round, input int offset);
    word_t     store_data;
    word_t     load_data;
    tcm_addr_t store_index;
    tcm_addr_t load_index;
    bit        read_seen;
    slot_store_word    = SLOT_STORE_BASE + word_t'(4 * (round % 16));
    slot_load_word     = SLOT_LOAD_BASE + word_t'(4 * (round % 16));
    store_index        = slot_store_word[TCM_ADDR_W+1:2];
    load_index         = slot_load_word[TCM_ADDR_W+1:2];
    store_data         = $urandom();
    load_data          = $urandom();
    slot_store_reports = 0;
    slot_load_reports  = 0;
    for (int b = 0; b < 4; b++) begin
      released_img[slot_store_word+word_t'(b)] = store_data[b*8+:8];
      released_img[slot_load_word+word_t'(b)]  = load_data[b*8+:8];
    end
    dtcm_mem[store_index] = encode(store_data) ^ (code_t'(1) << $urandom_range(0, CODE_W - 1));
    dtcm_mem[load_index] = encode(load_data) ^ (code_t'(1) << $urandom_range(0, CODE_W - 1));

    // Error store released and written, its response held
    hold_b = 1;
    program_q.push_back(make_instr(OP_STORE, AXIMEM_ERR_WORD, MEM_WORD, 0, $urandom()));
    for (
        int i = 0;
        i < 2000 && (pending.size() != 0 || program_q.size() != 0 || b_queue.size() == 0);
        i++
    )
      @(negedge clk);
    if (b_queue.size() != 1) fail("error store not written ahead of the round");

    // Byte store held in the open interval, load held in X
    hold_close = 1;
    program_q.push_back(make_instr(
                        OP_STORE, slot_store_word + word_t'(round % 4), MEM_BYTE, 0, $urandom()));
    add_gap(3);
    program_q.push_back(make_instr(OP_LOAD, LOAD_STREAM_BASE, MEM_WORD, 0, 0));
    add_gap(1);
    program_q.push_back(make_instr(OP_LOAD, slot_load_word, MEM_WORD, 0, 0));
    for (
        int i = 0;
        i < 2000 && !(w_i.valid && w_i.addr == LOAD_STREAM_BASE && x_i.valid
        && x_i.addr == slot_load_word);
        i++
    ) begin
      @(negedge clk);
    end
    if (!(w_i.valid && x_i.valid && x_i.addr == slot_load_word)) fail("held load never reached X");
    force_w_stall = 1;
    wait_port_read(load_index);
    @(negedge clk);

    // Release, then the response and the held load at their offsets
    hold_close = 0;
    for (int i = 0; i < 2000 && !release_now; i++) @(negedge clk);
    read_seen = 0;
    for (int i = 0; i < 64 && (hold_b || !read_seen || force_w_stall); i++) begin
      if (i == offset) hold_b = 0;
      if (read_seen) force_w_stall = 0;
      if (!read_seen && dtcm.req && !dtcm.we && dtcm.addr == store_index) read_seen = 1;
      @(negedge clk);
    end
    hold_b        = 0;
    force_w_stall = 0;
    if (!read_seen) fail("read-modify-write of the byte store never seen");
    wait_pipe_empty();
    repeat (16) @(negedge clk);

    if (pending.size() != 0) fail("byte store not released");
    if (dtcm_mem[store_index] != encode(ref_load(slot_store_word, MEM_WORD, 1)))
      fail($sformatf("DTCM %h wrong after the byte store", slot_store_word));
    if (slot_store_reports != 1 || slot_load_reports != 1) begin
      fail($sformatf(
           "round %0d: %0d reports for the store word and %0d for the load word, expected one each",
           round,
           slot_store_reports,
           slot_load_reports
           ));
    end
  endtask

  task automatic run_slot_report();
    steady_issue    = 1;
    scrub_pause     = 1;
    slot_rounds_on  = 1;
    axi_ready_pct   = 100;
    axi_max_latency = 0;
    for (int round = 0; round < SLOT_ROUNDS; round++) run_slot_round(round, round % 6);
    steady_issue   = 0;
    scrub_pause    = 0;
    slot_rounds_on = 0;
  endtask

  task automatic check_slot_report();
    $display("slot_report: %0d cycles with both DTCM slots, %0d bus errors in slot 2",
             triple_cycles, slot_bus_reports);
    if (triple_cycles == 0) fail("no cycle with both DTCM report slots");
    if (slot_bus_reports == 0) fail("no bus error left in slot 2");
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  function automatic bit idle();
    return program_q.size() == 0 && !x_i.valid && !m_i.valid && !w_i.valid && open_count == 0
        && closed.size() == 0 && lsu.stores_idle && dev_ret_expected.size() == 0
        && r_queue.size() == 0 && b_queue.size() == 0 && !axi.rvalid && !axi.bvalid && !dev_owed;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    axi_ready_pct     = 70;
    axi_max_latency   = 8;
    irq_permille      = 0;
    rollback_permille = 0;
    flip_permille     = 0;
    errors            = 0;
    cycle             = 0;
    hold_w            = 0;
    hold_r            = 0;
    hold_b            = 0;
    slot_rounds_on    = 0;
    drain_all         = 0;
    force_rollback    = 0;
    force_irq         = 0;
    steady_issue      = 0;
    force_w_stall     = 0;
    hold_close        = 0;
    force_close       = 0;
    scrub_pause       = 0;
    fix_word          = '0;
    irq_at_issue      = 0;
    open_seq          = '0;
    open_count        = 0;
    poison_state      = 0;
    x_after_reset     = nop();
    quiesce           = 1'b0;
    quiesce_waits     = 0;
    foreach (dtcm_mem[i]) dtcm_mem[i] = ZERO_CODEWORD;

    rst_ni      = 1'b0;
    core_rst_ni = 1'b0;
    repeat (4) @(negedge clk);
    rst_ni      = 1'b1;
    core_rst_ni = 1'b1;

    case (test_name)
      "store_load": begin
        build_store_load(DTCM_BASE);
        build_store_load(AXIMEM_BASE);
      end
      "device": begin
        build_device(LDEV_BASE);
        build_device(AXIDEV_BASE);
      end
      "axi_store_load": begin
        axi_ready_pct   = 50;
        axi_max_latency = 20;
        build_axi_store_load();
      end
      "uncorr_device":   build_uncorr_device();
      "rollback_device": run_rollback_device();
      "irq_device":      run_irq_device();
      "ctrl_reset": begin
        axi_ready_pct = 100;
        run_ctrl_reset();
      end
      "random_calm":     build_random(4000);
      "random_busy": begin
        axi_ready_pct     = 40;
        axi_max_latency   = 24;
        irq_permille      = 10;
        rollback_permille = 5;
        flip_permille     = 20;
        build_random(4000);
      end
      "quiesce_reset": begin
        axi_ready_pct   = 50;
        axi_max_latency = 16;
        run_quiesce_reset();
      end
      "read_meets_drain": begin
        axi_ready_pct = 100;
        run_read_meets_drain();
      end
      "fence_load":      run_fence_load();
      "rmw_poison":      run_rmw_poison();
      "dtcm_fix":        run_dtcm_fix();
      "window_write":    run_window_write();
      "window_held":     run_window_held();
      "reset_response": begin
        axi_ready_pct   = 100;
        axi_max_latency = 0;
        run_reset_response();
      end
      "slot_report":     run_slot_report();
      "replica_upsets": begin
        upsets_on = 1;
        axi_ready_pct   = 60;
        irq_permille    = 5;
        build_random(3000);
      end
      "random_upset": begin
        irq_permille      = 20;
        rollback_permille = 10;
        flip_permille     = 50;
        build_random(4000);
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    while (program_q.size() != 0 && cycle < TIMEOUT_CYCLES) @(negedge clk);
    drain_all = 1;
    while (!idle() && cycle < TIMEOUT_CYCLES) @(negedge clk);
    repeat (20) @(negedge clk);
    if (cycle >= TIMEOUT_CYCLES) fail("timeout");

    // End state against the reference
    if (exp_axi_wr.size() != 0) fail($sformatf("%0d AXI writes never seen", exp_axi_wr.size()));
    if (exp_ldev_wr.size() != 0)
      fail($sformatf("%0d device writes never seen", exp_ldev_wr.size()));
    if (exp_dev.size() != 0) fail($sformatf("%0d device accesses never seen", exp_dev.size()));
    if (aw_count != w_count) fail($sformatf("%0d addresses and %0d beats", aw_count, w_count));
    if (got_bus_errors != exp_bus_errors) begin
      fail($sformatf("%0d bus error events, expected %0d", got_bus_errors, exp_bus_errors));
    end
    for (int word = 0; word < 8; word++) begin
      word_t addr;
      word_t expected;
      code_t code;
      addr     = DTCM_BASE + word_t'(4 * word);
      code     = correct(dtcm_mem[word]);
      expected = ref_load(addr, MEM_WORD, 1);
      if (code != encode(expected))
        fail($sformatf("DTCM %h holds %h, expected %h", addr, code[XLEN-1:0], expected));
    end
    foreach (released_img[addr]) begin
      if (addr_region(addr) == REGION_AXIMEM && axi_byte(addr) != released_img[addr]) begin
        fail($sformatf(
             "AXI memory byte %h holds %h, expected %h", addr, axi_byte(addr), released_img[addr]));
      end
    end

    $display("%s seed %0d: %0d commits, %0d AXI writes, %0d AXI reads, %0d cycles", test_name,
             seed, committed, w_count, ar_count, cycle);
    if (committed == 0) fail("nothing committed");
    if (upsets_on && (upsets_done == 0 || upsets_seen < upsets_done)) begin
      fail($sformatf("%0d replica upsets, %0d flagged", upsets_done, upsets_seen));
    end
    if (test_name == "rmw_poison") check_rmw_poison();
    if (test_name == "reset_response") check_reset_response();
    if (test_name == "slot_report") check_slot_report();
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
