// Formal harness of the AXI and device path of the load-store unit.
module gs_lsu_bus_fv #(
    parameter int unsigned BUFFER_DEPTH = 4
) (
    input logic                clk_i,
    input logic                core_rst_ni,         // controlled reset, chosen by the solver
    input logic                push_i,
    input gs_pkg::word_t       push_addr_i,
    input logic          [1:0] push_size_i,
    input logic          [3:0] push_strb_i,
    input gs_pkg::word_t       push_data_i,
    input logic          [2:0] push_region_i,
    input logic                close_i,
    input logic                release_i,
    input logic                discard_i,
    input logic                dtcm_drain_issue_i,
    input logic                rd_push_i,
    input gs_pkg::word_t       rd_addr_i,
    input logic                rd_device_i,
    input logic                rd_kill_i,
    input logic                dev_load_i,
    input logic                dev_commit_i,        // checkpoint commits the device load
    input logic                load_corrected_i,
    input logic                rmw_corrected_i,
    input logic                rmw_uncorr_i,
    input logic                bus_error_ack_i,
    input logic                awready,
    input logic                wready,
    input logic                bvalid,
    input logic          [1:0] bresp,
    input logic                arready,
    input logic                rvalid,
    input gs_pkg::word_t       rdata,
    input logic          [1:0] rresp,
    input logic                req_ready,
    input logic                rsp_valid,
    input gs_pkg::word_t       rsp_rdata,
    input logic                rsp_err
);
  import gs_pkg::*;

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned TRACK_W = 3;
  localparam int unsigned TRACK_DEPTH = 1 << TRACK_W;

  typedef logic [COUNT_W-1:0] count_t;

  logic   rst_ni;
  logic   started_q = 1'b0;
  count_t open_interval;
  count_t released_upto;
  logic   load_pending;  // device load issued, slot not yet committed
  logic   load_returned;

  // The system reset is applied in the first cycle only, because the slave
  // model is reset with it
  assign rst_ni = started_q;

  // ---------------------------------------------------------------------------
  // UNIT UNDER PROOF
  // ---------------------------------------------------------------------------
  gs_axi_if axi ();
  gs_dev_if dev ();

  logic         sb_full;
  logic         sb_device;
  logic         sb_device_busy;
  logic         dtcm_drain_valid;
  logic         rd_free;
  logic         rd_idle;
  logic         rd_device_busy;
  logic         dev_free;
  logic         dev_busy;
  logic         dev_ret;
  logic         stores_idle;
  logic         fence_idle;
  logic         device_busy;
  unit_events_t events;

  assign axi.awready   = awready;
  assign axi.wready    = wready;
  assign axi.bvalid    = bvalid;
  assign axi.bresp     = bresp;
  assign axi.bid       = '0;
  assign axi.arready   = arready;
  assign axi.rvalid    = rvalid;
  assign axi.rdata     = rdata;
  assign axi.rresp     = rresp;
  assign axi.rid       = '0;
  assign axi.rlast     = 1'b1;
  assign dev.req_ready = req_ready;
  assign dev.rsp_valid = rsp_valid;
  assign dev.rsp_rdata = rsp_rdata;
  assign dev.rsp_err   = rsp_err;

  assign device_busy   = rd_device_busy || dev_busy || (load_pending && !load_returned);

  gs_lsu_bus #(
      .BUFFER_DEPTH(BUFFER_DEPTH)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .core_rst_ni       (core_rst_ni && rst_ni),
      .push_i            (push_i),
      .push_addr_i       (push_addr_i),
      .push_size_i       (mem_size_e'(push_size_i)),
      .push_strb_i       (push_strb_i),
      .push_data_i       (push_data_i),
      .push_region_i     (region_e'(push_region_i)),
      .push_priv_i       (PRIV_M),
      .push_seq_i        (open_interval[SEQ_W-1:0]),
      .release_i         (release_i),
      .release_seq_i     (released_upto[SEQ_W-1:0]),
      .discard_i         (discard_i),
      .sb_full_o         (sb_full),
      .sb_device_o       (sb_device),
      .sb_device_busy_o  (sb_device_busy),
      .fwd_word_i        (push_addr_i[31:2]),
      .fwd_mask_o        (),
      .fwd_data_o        (),
      .fwd_inflight_o    (),
      .probe_word_i      (rd_addr_i[31:2]),
      .probe_inflight_o  (),
      .device_busy_i     (device_busy),
      .dtcm_drain_valid_o(dtcm_drain_valid),
      .dtcm_drain_addr_o (),
      .dtcm_drain_strb_o (),
      .dtcm_drain_data_o (),
      .dtcm_drain_issue_i(dtcm_drain_issue_i),
      .rd_free_o         (rd_free),
      .rd_idle_o         (rd_idle),
      .rd_push_i         (rd_push_i),
      .rd_addr_i         (rd_addr_i),
      .rd_size_i         (MEM_WORD),
      .rd_device_i       (rd_device_i),
      .rd_priv_i         (PRIV_M),
      .rd_kill_i         (rd_kill_i),
      .mem_ret_o         (),
      .mem_ret_data_o    (),
      .mem_ret_err_o     (),
      .rd_device_busy_o  (rd_device_busy),
      .dev_load_i        (dev_load_i),
      .dev_load_addr_i   (rd_addr_i[15:0]),
      .dev_load_strb_i   (4'hf),
      .dev_pending_addr_i(rd_addr_i),
      .dev_free_o        (dev_free),
      .dev_busy_o        (dev_busy),
      .dev_ret_o         (dev_ret),
      .dev_ret_data_o    (),
      .load_corrected_i  (load_corrected_i),
      .load_addr_i       (rd_addr_i[TCM_ADDR_W+1:2]),
      .rmw_corrected_i   (rmw_corrected_i),
      .rmw_uncorr_i      (rmw_uncorr_i),
      .rmw_addr_i        (push_addr_i[TCM_ADDR_W+1:2]),
      .bus_error_ack_i   (bus_error_ack_i),
      .bus_error_irq_o   (),
      .bus_error_addr_o  (),
      .event_o           (events),
      .fence_idle_o      (fence_idle),
      .stores_idle_o     (stores_idle),
      .axi               (axi),
      .dev               (dev),
      .tmr_err_o         ()
  );

  // ---------------------------------------------------------------------------
  // SLAVE BOOKKEEPING
  // ---------------------------------------------------------------------------
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic req_fire;
  logic aw_device;
  logic ar_device;

  assign aw_fire   = axi.awvalid && awready;
  assign w_fire    = axi.wvalid && wready;
  assign b_fire    = bvalid && axi.bready;
  assign ar_fire   = axi.arvalid && arready;
  assign r_fire    = rvalid && axi.rready;
  assign req_fire  = dev.req_valid && req_ready;
  assign aw_device = axi.awcache == AXI_CACHE_DEVICE;
  assign ar_device = axi.arcache == AXI_CACHE_DEVICE;

  // Accepted writes and reads in order, with their device flag
  logic   [TRACK_DEPTH-1:0] aw_track;
  logic   [TRACK_DEPTH-1:0] ar_track;
  logic   [    TRACK_W-1:0] aw_head;
  logic   [    TRACK_W-1:0] aw_tail;
  logic   [    TRACK_W-1:0] ar_head;
  logic   [    TRACK_W-1:0] ar_tail;
  count_t                   aw_count;
  count_t                   w_count;
  count_t                   b_count;
  count_t                   ar_count;
  count_t                   r_count;
  logic                     dev_owed;
  logic                     bvalid_q;
  logic                     rvalid_q;
  logic                     bready_q;
  logic                     rready_q;
  logic                     b_owed;
  logic                     r_owed;

  // A response needs its request accepted, the address and the beat of a write
  assign b_owed = (aw_count > b_count) && (w_count > b_count);
  assign r_owed = ar_count > r_count;

  // Device accesses on the bus: raised and not yet answered
  logic [2:0] device_on_bus;

  always_comb begin
    device_on_bus = '0;
    for (int i = 0; i < TRACK_DEPTH; i++) begin
      if ((TRACK_W'(i) < TRACK_W'(aw_tail - aw_head)) && aw_track[aw_head+TRACK_W'(i)])
        device_on_bus++;
      if ((TRACK_W'(i) < TRACK_W'(ar_tail - ar_head)) && ar_track[ar_head+TRACK_W'(i)])
        device_on_bus++;
    end
    if (axi.awvalid && aw_device) device_on_bus++;
    if (axi.arvalid && ar_device) device_on_bus++;
    if (dev.req_valid || dev_owed) device_on_bus++;
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  // The slave answers only what it owes and holds a response until it is
  // taken. The pipeline side follows the issue rules of gs_lsu: a store waits
  // while the buffer is full, a device load waits for every device store and
  // device access, and nothing is issued in a controlled reset.
  logic quiet;
  logic quiet_q;
  logic in_reset_q;

  assign quiet = stores_idle && !push_i && !rd_push_i && !dev_load_i && !release_i;

  always_comb begin
    // Slave
    assume (!bvalid || b_owed);
    assume (!rvalid || r_owed);
    assume (!bvalid_q || bready_q || bvalid);
    assume (!rvalid_q || rready_q || rvalid);
    assume (!rsp_valid || dev_owed || req_fire);

    // Stores and checkpoint
    assume (push_size_i <= 2'd2);
    assume (push_region_i inside {REGION_DTCM, REGION_LDEV, REGION_AXIMEM, REGION_AXIDEV});
    assume (!push_i || !sb_full);
    assume (!close_i || (count_t'(open_interval + 1'b1 - released_upto) < count_t'(1 << SEQ_W)));
    assume (!release_i || (released_upto < open_interval));
    assume (!dtcm_drain_issue_i || dtcm_drain_valid);

    // Loads
    assume (!rd_push_i || rd_free);
    assume (!(rd_push_i && rd_device_i && dev_load_i));
    assume (!(rd_push_i && rd_device_i) || (!sb_device && !sb_device_busy && !device_busy
        && !load_pending && rd_idle));
    assume (!dev_load_i || (!sb_device && !sb_device_busy && !device_busy && !load_pending
        && dev_free));
    assume (!dev_commit_i || (load_pending && load_returned));

    // Controlled reset
    if (!core_rst_ni) begin
      assume (!push_i && !release_i && !rd_push_i && !dev_load_i);
    end
`ifndef STRAY_RESET
    if (started_q && !core_rst_ni && !in_reset_q) assume (quiet_q);
`endif
  end

  // ---------------------------------------------------------------------------
  // GHOST STATE
  // ---------------------------------------------------------------------------
  count_t device_requested;  // device accesses handed to a channel register
  count_t device_accepted;  // device accesses taken by the bus
  logic   device_request;

  assign device_request = (dut.wr_push && (dut.drain_region == REGION_AXIDEV))
      || (rd_push_i && rd_device_i && rd_free) || (dut.dev_push && dev_free);

  always_ff @(posedge clk_i) begin
    started_q  <= 1'b1;
    bvalid_q   <= bvalid;
    rvalid_q   <= rvalid;
    bready_q   <= axi.bready;
    rready_q   <= axi.rready;
    quiet_q    <= quiet;
    in_reset_q <= !core_rst_ni;
    if (!rst_ni) begin
      aw_head          <= '0;
      aw_tail          <= '0;
      ar_head          <= '0;
      ar_tail          <= '0;
      aw_count         <= '0;
      w_count          <= '0;
      b_count          <= '0;
      ar_count         <= '0;
      r_count          <= '0;
      dev_owed         <= 1'b0;
      device_requested <= '0;
      device_accepted  <= '0;
      open_interval    <= 8'd1;
      released_upto    <= 8'd1;
      load_pending     <= 1'b0;
      load_returned    <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_track[aw_tail] <= aw_device;
        aw_tail           <= aw_tail + 1'b1;
      end
      if (b_fire) aw_head <= aw_head + 1'b1;
      if (ar_fire) begin
        ar_track[ar_tail] <= ar_device;
        ar_tail           <= ar_tail + 1'b1;
      end
      if (r_fire) ar_head <= ar_head + 1'b1;
      aw_count <= aw_count + count_t'(aw_fire);
      w_count  <= w_count + count_t'(w_fire);
      b_count  <= b_count + count_t'(b_fire);
      ar_count <= ar_count + count_t'(ar_fire);
      r_count  <= r_count + count_t'(r_fire);
      if (req_fire && !rsp_valid) dev_owed <= 1'b1;
      else if (rsp_valid) dev_owed <= 1'b0;

      device_requested <= device_requested + count_t'(device_request);
      device_accepted <= device_accepted + count_t'((aw_fire && aw_device) || (ar_fire && ar_device)
          || req_fire);

      // Checkpoint intervals, all dropped by a controlled reset
      open_interval <= open_interval + count_t'(close_i);
      if (!core_rst_ni) released_upto <= open_interval;
      else released_upto <= released_upto + count_t'(release_i);

      // Device load scoreboard of the pipeline
      if (!core_rst_ni) begin
        load_pending <= 1'b0;
      end else if (dev_load_i || (rd_push_i && rd_device_i)) begin
        load_pending  <= 1'b1;
        load_returned <= 1'b0;
      end else begin
        if (dev_ret) load_returned <= 1'b1;
        if (dev_commit_i) load_pending <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic        awvalid;
    logic        awready;
    word_t       awaddr;
    logic [2:0]  awsize;
    logic [3:0]  awcache;
    logic [2:0]  awprot;
    logic        wvalid;
    logic        wready;
    word_t       wdata;
    logic [3:0]  wstrb;
    logic        arvalid;
    logic        arready;
    word_t       araddr;
    logic [2:0]  arsize;
    logic [3:0]  arcache;
    logic [2:0]  arprot;
    logic        req_valid;
    logic        req_ready;
    logic        req_write;
    logic [15:0] req_addr;
    word_t       req_wdata;
    logic [3:0]  req_strb;
  } bus_t;

  bus_t bus;
  bus_t bus_q;

  always_comb begin
    bus.awvalid   = axi.awvalid;
    bus.awready   = awready;
    bus.awaddr    = axi.awaddr;
    bus.awsize    = axi.awsize;
    bus.awcache   = axi.awcache;
    bus.awprot    = axi.awprot;
    bus.wvalid    = axi.wvalid;
    bus.wready    = wready;
    bus.wdata     = axi.wdata;
    bus.wstrb     = axi.wstrb;
    bus.arvalid   = axi.arvalid;
    bus.arready   = arready;
    bus.araddr    = axi.araddr;
    bus.arsize    = axi.arsize;
    bus.arcache   = axi.arcache;
    bus.arprot    = axi.arprot;
    bus.req_valid = dev.req_valid;
    bus.req_ready = req_ready;
    bus.req_write = dev.req_write;
    bus.req_addr  = dev.req_addr;
    bus.req_wdata = dev.req_wdata;
    bus.req_strb  = dev.req_strb;
  end

  always_ff @(posedge clk_i) bus_q <= bus;

  always_comb begin
    if (started_q) begin
      // Valid held and payload stable until ready
      aw_held :
      assert (!(bus_q.awvalid && !bus_q.awready) || (bus.awvalid
          && (bus.awaddr == bus_q.awaddr) && (bus.awsize == bus_q.awsize)
          && (bus.awcache == bus_q.awcache) && (bus.awprot == bus_q.awprot)));
      w_held :
      assert (!(bus_q.wvalid && !bus_q.wready) || (bus.wvalid
          && (bus.wdata == bus_q.wdata) && (bus.wstrb == bus_q.wstrb)));
      ar_held :
      assert (!(bus_q.arvalid && !bus_q.arready) || (bus.arvalid
          && (bus.araddr == bus_q.araddr) && (bus.arsize == bus_q.arsize)
          && (bus.arcache == bus_q.arcache) && (bus.arprot == bus_q.arprot)));
      req_held :
      assert (!(bus_q.req_valid && !bus_q.req_ready) || (bus.req_valid
          && (bus.req_write == bus_q.req_write) && (bus.req_addr == bus_q.req_addr)
          && (bus.req_wdata == bus_q.req_wdata) && (bus.req_strb == bus_q.req_strb)));

      // At most one device access between its request and its response
      one_device_access : assert (device_on_bus <= 3'd1);

      // Every device access handed to a channel reaches the bus once
      device_issued_once :
      assert (device_requested == device_accepted
          + count_t'((axi.awvalid && aw_device) || (axi.arvalid && ar_device) || dev.req_valid));
    end
  end

endmodule
