// Single-beat AXI4 master with in-order response tracking that survives a controlled reset.
module gs_axi_master (
    input  logic                    clk_i,
    input  logic                    rst_ni,            // system reset
    input  logic                    core_rst_ni,       // turns every owed response stale
    input  logic                    rsp_hold_i,        // hold bready and rready low
    output logic                    wr_free_o,
    input  logic                    wr_push_i,
    input  gs_pkg::word_t           wr_addr_i,
    input  gs_pkg::mem_size_e       wr_size_i,
    input  logic              [3:0] wr_strb_i,
    input  gs_pkg::word_t           wr_data_i,
    input  logic                    wr_device_i,
    input  gs_pkg::priv_e           wr_priv_i,
    input  logic              [3:0] wr_slot_i,
    output logic                    wr_done_o,
    output logic              [3:0] wr_done_slot_o,
    output logic                    wr_done_err_o,
    output logic                    wr_idle_o,         // no write owed
    output logic                    rd_free_o,
    output logic                    rd_idle_o,         // request slot empty, tracker has room
    output logic                    rd_empty_o,        // no read requested or owed
    input  logic                    rd_push_i,
    input  gs_pkg::word_t           rd_addr_i,
    input  gs_pkg::mem_size_e       rd_size_i,
    input  logic                    rd_device_i,
    input  gs_pkg::priv_e           rd_priv_i,
    input  logic                    rd_kill_i,         // memory reads still owed are stale
    output logic                    rd_done_o,
    output logic                    rd_done_device_o,
    output gs_pkg::word_t           rd_done_data_o,
    output logic                    rd_done_err_o,
    output logic                    rd_device_busy_o,
           gs_axi_if.master         axi,
    output logic                    tmr_err_o
);
  import gs_pkg::*;

  localparam int unsigned WR_DEPTH = 4;
  localparam int unsigned RD_DEPTH = 4;
  localparam int unsigned WR_PTR_W = $clog2(WR_DEPTH);
  localparam int unsigned RD_PTR_W = $clog2(RD_DEPTH);

  typedef struct packed {
    logic                  aw_valid;
    logic                  w_valid;
    word_t                 addr;
    mem_size_e             size;
    logic [AXI_STRB_W-1:0] strb;
    word_t                 data;
    logic [3:0]            cache;
    logic [2:0]            prot;
  } wr_req_t;

  typedef struct packed {
    logic       ar_valid;
    word_t      addr;
    mem_size_e  size;
    logic [3:0] cache;
    logic [2:0] prot;
  } rd_req_t;

  typedef struct packed {
    logic       stale;
    logic [3:0] slot;
  } wr_track_t;

  typedef struct packed {
    logic stale;
    logic device;
  } rd_track_t;

  typedef struct packed {
    logic [WR_PTR_W-1:0] head;
    logic [WR_PTR_W-1:0] tail;
    logic [WR_PTR_W:0]   count;
  } wr_ptrs_t;

  typedef struct packed {
    logic [RD_PTR_W-1:0] head;
    logic [RD_PTR_W-1:0] tail;
    logic [RD_PTR_W:0]   count;
  } rd_ptrs_t;

  function automatic logic [2:0] prot_of(input priv_e priv);
    return {2'b00, priv == PRIV_M};
  endfunction

  wr_req_t                  wr_req_q;
  wr_req_t                  wr_req_d;
  rd_req_t                  rd_req_q;
  rd_req_t                  rd_req_d;
  wr_track_t [WR_DEPTH-1:0] wr_track_q;
  wr_track_t [WR_DEPTH-1:0] wr_track_d;
  rd_track_t [RD_DEPTH-1:0] rd_track_q;
  rd_track_t [RD_DEPTH-1:0] rd_track_d;
  wr_ptrs_t                 wr_ptrs_q;
  wr_ptrs_t                 wr_ptrs_d;
  rd_ptrs_t                 rd_ptrs_q;
  rd_ptrs_t                 rd_ptrs_d;
  logic                     run_q;

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  logic                     aw_fire;
  logic                     w_fire;
  logic                     b_fire;
  logic                     ar_fire;
  logic                     r_fire;
  logic                     wr_req_clear;
  logic                     rd_req_clear;

  assign aw_fire = axi.awvalid && axi.awready;
  assign w_fire = axi.wvalid && axi.wready;
  assign b_fire = axi.bvalid && axi.bready && (wr_ptrs_q.count != '0);
  assign ar_fire = axi.arvalid && axi.arready;
  assign r_fire = axi.rvalid && axi.rready && (rd_ptrs_q.count != '0);

  assign wr_req_clear = (!wr_req_q.aw_valid || aw_fire) && (!wr_req_q.w_valid || w_fire);
  assign rd_req_clear = !rd_req_q.ar_valid || ar_fire;

  assign wr_free_o = wr_req_clear && (wr_ptrs_q.count < (WR_PTR_W + 1)'(WR_DEPTH));
  assign rd_free_o = rd_req_clear && (rd_ptrs_q.count < (RD_PTR_W + 1)'(RD_DEPTH));
  assign rd_idle_o = !rd_req_q.ar_valid && (rd_ptrs_q.count < (RD_PTR_W + 1)'(RD_DEPTH));
  assign wr_idle_o = !wr_req_q.aw_valid && !wr_req_q.w_valid && (wr_ptrs_q.count == '0);
  assign rd_empty_o = !rd_req_q.ar_valid && (rd_ptrs_q.count == '0);

  // ---------------------------------------------------------------------------
  // WRITE CHANNELS
  // ---------------------------------------------------------------------------
  // Valid and ready are gated by the system reset itself, because the
  // registers behind them only clear at the first edge of the reset.
  //
  // The address and the data beat are raised together and each is held until
  // its own handshake, so a beat is never owed to an accepted address without
  // being on the bus. Both registers sit on the system reset.
  always_comb begin
    wr_req_d = wr_req_q;
    if (aw_fire) wr_req_d.aw_valid = 1'b0;
    if (w_fire) wr_req_d.w_valid = 1'b0;
    if (wr_push_i && wr_free_o) begin
      wr_req_d.aw_valid = 1'b1;
      wr_req_d.w_valid  = 1'b1;
      wr_req_d.addr     = wr_addr_i;
      wr_req_d.size     = wr_size_i;
      wr_req_d.strb     = wr_strb_i;
      wr_req_d.data     = wr_data_i;
      wr_req_d.cache    = wr_device_i ? AXI_CACHE_DEVICE : AXI_CACHE_MEMORY;
      wr_req_d.prot     = prot_of(wr_priv_i);
    end
  end

  assign axi.awid    = '0;
  assign axi.awaddr  = wr_req_q.addr;
  assign axi.awlen   = '0;
  assign axi.awsize  = {1'b0, wr_req_q.size};
  assign axi.awburst = AXI_BURST_INCR;
  assign axi.awlock  = 1'b0;
  assign axi.awcache = wr_req_q.cache;
  assign axi.awprot  = wr_req_q.prot;
  assign axi.awvalid = wr_req_q.aw_valid && rst_ni;
  assign axi.wdata   = wr_req_q.data;
  assign axi.wstrb   = wr_req_q.strb;
  assign axi.wlast   = 1'b1;
  assign axi.wvalid  = wr_req_q.w_valid && rst_ni;
  assign axi.bready  = run_q && rst_ni && !rsp_hold_i;

  // Write responses in issue order
  always_comb begin
    wr_track_d = wr_track_q;
    wr_ptrs_d  = wr_ptrs_q;
    if (b_fire) begin
      wr_ptrs_d.head = wr_ptrs_q.head + 1'b1;
    end
    if (wr_push_i && wr_free_o) begin
      wr_track_d[wr_ptrs_q.tail].stale = 1'b0;
      wr_track_d[wr_ptrs_q.tail].slot  = wr_slot_i;
      wr_ptrs_d.tail                   = wr_ptrs_q.tail + 1'b1;
    end
    wr_ptrs_d.count = wr_ptrs_q.count + (WR_PTR_W + 1)'(wr_push_i && wr_free_o)
        - (WR_PTR_W + 1)'(b_fire);
    if (!core_rst_ni) begin
      for (int i = 0; i < WR_DEPTH; i++) wr_track_d[i].stale = 1'b1;
    end
  end

  assign wr_done_o      = b_fire && !wr_track_q[wr_ptrs_q.head].stale;
  assign wr_done_slot_o = wr_track_q[wr_ptrs_q.head].slot;
  assign wr_done_err_o  = axi.bresp[1];

  // ---------------------------------------------------------------------------
  // READ CHANNELS
  // ---------------------------------------------------------------------------
  always_comb begin
    rd_req_d = rd_req_q;
    if (ar_fire) rd_req_d.ar_valid = 1'b0;
    if (rd_push_i && rd_free_o) begin
      rd_req_d.ar_valid = 1'b1;
      rd_req_d.addr     = rd_addr_i;
      rd_req_d.size     = rd_size_i;
      rd_req_d.cache    = rd_device_i ? AXI_CACHE_DEVICE : AXI_CACHE_MEMORY;
      rd_req_d.prot     = prot_of(rd_priv_i);
    end
  end

  assign axi.arid    = '0;
  assign axi.araddr  = rd_req_q.addr;
  assign axi.arlen   = '0;
  assign axi.arsize  = {1'b0, rd_req_q.size};
  assign axi.arburst = AXI_BURST_INCR;
  assign axi.arlock  = 1'b0;
  assign axi.arcache = rd_req_q.cache;
  assign axi.arprot  = rd_req_q.prot;
  assign axi.arvalid = rd_req_q.ar_valid && rst_ni;
  assign axi.rready  = run_q && rst_ni && !rsp_hold_i;

  always_comb begin
    rd_track_d = rd_track_q;
    rd_ptrs_d  = rd_ptrs_q;
    if (r_fire) begin
      rd_ptrs_d.head = rd_ptrs_q.head + 1'b1;
    end
    if (rd_kill_i) begin
      for (int i = 0; i < RD_DEPTH; i++) begin
        if (!rd_track_q[i].device) rd_track_d[i].stale = 1'b1;
      end
    end
    if (rd_push_i && rd_free_o) begin
      rd_track_d[rd_ptrs_q.tail].stale  = 1'b0;
      rd_track_d[rd_ptrs_q.tail].device = rd_device_i;
      rd_ptrs_d.tail                    = rd_ptrs_q.tail + 1'b1;
    end
    rd_ptrs_d.count = rd_ptrs_q.count + (RD_PTR_W + 1)'(rd_push_i && rd_free_o)
        - (RD_PTR_W + 1)'(r_fire);
    if (!core_rst_ni) begin
      for (int i = 0; i < RD_DEPTH; i++) rd_track_d[i].stale = 1'b1;
    end
  end

  assign rd_done_o        = r_fire && !rd_track_q[rd_ptrs_q.head].stale;
  assign rd_done_device_o = rd_track_q[rd_ptrs_q.head].device;
  assign rd_done_data_o   = axi.rdata;
  assign rd_done_err_o    = axi.rresp[1];

  always_comb begin
    rd_device_busy_o = 1'b0;
    for (int i = 0; i < RD_DEPTH; i++) begin
      if ((RD_PTR_W + 1)'(i) < rd_ptrs_q.count) begin
        if (rd_track_q[rd_ptrs_q.head+RD_PTR_W'(i)].device) rd_device_busy_o = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic [6:0] err;

  gs_tmr_reg #(
      .WIDTH($bits(wr_req_t))
  ) u_wr_req_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (wr_req_d),
      .q_o   (wr_req_q),
      .err_o (err[0])
  );

  gs_tmr_reg #(
      .WIDTH($bits(rd_req_t))
  ) u_rd_req_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rd_req_d),
      .q_o   (rd_req_q),
      .err_o (err[1])
  );

  gs_tmr_reg #(
      .WIDTH($bits(wr_track_q))
  ) u_wr_track_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (wr_track_d),
      .q_o   (wr_track_q),
      .err_o (err[2])
  );

  gs_tmr_reg #(
      .WIDTH($bits(rd_track_q))
  ) u_rd_track_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rd_track_d),
      .q_o   (rd_track_q),
      .err_o (err[3])
  );

  gs_tmr_reg #(
      .WIDTH($bits(wr_ptrs_t))
  ) u_wr_ptrs_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (wr_ptrs_d),
      .q_o   (wr_ptrs_q),
      .err_o (err[4])
  );

  gs_tmr_reg #(
      .WIDTH($bits(rd_ptrs_t))
  ) u_rd_ptrs_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rd_ptrs_d),
      .q_o   (rd_ptrs_q),
      .err_o (err[5])
  );

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_run_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (1'b1),
      .q_o   (run_q),
      .err_o (err[6])
  );

  assign tmr_err_o = |err;

endmodule
