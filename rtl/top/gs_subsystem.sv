// Goldsinny-TMR subsystem top level with flat ports.
module gs_subsystem
  import gs_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  boot_run_i,
    input  logic [31:0]           hart_id_i,
    input  logic [NUM_IRQ-1:0]    irq_i,
    input  logic                  pps_i,

    // AXI4 master
    output logic [AXI_ID_W-1:0]   m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0]            m_axi_awlen,
    output logic [2:0]            m_axi_awsize,
    output logic [1:0]            m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [3:0]            m_axi_awcache,
    output logic [2:0]            m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [AXI_ID_W-1:0]   m_axi_bid,
    input  logic [1:0]            m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [AXI_ID_W-1:0]   m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [7:0]            m_axi_arlen,
    output logic [2:0]            m_axi_arsize,
    output logic [1:0]            m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [3:0]            m_axi_arcache,
    output logic [2:0]            m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [AXI_ID_W-1:0]   m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [1:0]            m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // APB4 slave
    input  logic                  s_apb_psel,
    input  logic                  s_apb_penable,
    input  logic                  s_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] s_apb_paddr,
    input  logic [2:0]            s_apb_pprot,
    input  logic [3:0]            s_apb_pstrb,
    input  logic [APB_DATA_W-1:0] s_apb_pwdata,
    output logic [APB_DATA_W-1:0] s_apb_prdata,
    output logic                  s_apb_pready,
    output logic                  s_apb_pslverr,

    output logic [NUM_TT-1:0]     tt_o,
    output logic                  fatal_o
);

  // ---------------------------------------------------------------------------
  // INTERFACES
  // ---------------------------------------------------------------------------
  gs_tcm_if    itcm ();
  gs_tcm_if    dtcm ();
  gs_scrub_if  itcm_scrub ();
  gs_scrub_if  dtcm_scrub ();
  gs_axi_if    axi ();
  gs_dev_if    dev ();
  gs_timer_if  timer ();
  gs_apb_if    apb ();

  unit_events_t [NUM_UNITS-1:0] core_event;
  stage_flags_t               stage_flag;
  unit_flags_t                unit_flag;
  logic                       stores_idle;
  logic                       itcm_err;
  logic                       dtcm_err;

  // ---------------------------------------------------------------------------
  // CORE AND MEMORIES
  // ---------------------------------------------------------------------------
  gs_core u_core (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .core_rst_ni   (rst_ni),
      .hart_id_i     (hart_id_i),
      .irq_i         (irq_i),
      .itcm          (itcm),
      .dtcm          (dtcm),
      .itcm_scrub    (itcm_scrub),
      .dtcm_scrub    (dtcm_scrub),
      .axi           (axi),
      .dev           (dev),
      .timer         (timer),
      .fetch_enable_i(boot_run_i),
      .quiesce_i     (1'b0),
      .event_o       (core_event),
      .stage_flag_o  (stage_flag),
      .unit_flag_o   (unit_flag),
      .stores_idle_o (stores_idle)
  );

  gs_tcm u_itcm (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .tmr_err_o(itcm_err),
      .port     (itcm)
  );

  gs_tcm u_dtcm (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .tmr_err_o(dtcm_err),
      .port     (dtcm)
  );

  // ---------------------------------------------------------------------------
  // UNITS NOT YET BUILT
  // ---------------------------------------------------------------------------
  // Scrubber: no background scrub, the TCMs are loaded before the core runs
  assign itcm_scrub.req       = 1'b0;
  assign itcm_scrub.we        = 1'b0;
  assign itcm_scrub.addr      = '0;
  assign itcm_scrub.wdata     = '0;
  assign itcm_scrub.init_done = 1'b1;
  assign dtcm_scrub.req       = 1'b0;
  assign dtcm_scrub.we        = 1'b0;
  assign dtcm_scrub.addr      = '0;
  assign dtcm_scrub.wdata     = '0;
  assign dtcm_scrub.init_done = 1'b1;

  // Timebase: time stands at zero, no timer interrupt, no time-tagged output
  assign timer.mtime     = '0;
  assign timer.timer_irq = 1'b0;
  assign tt_o            = '0;

  // Local devices: every access answers with an error in the next cycle
  logic dev_rsp_q;
  logic dev_rsp_err;

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_dev_rsp_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (dev.req_valid),
      .q_o   (dev_rsp_q),
      .err_o (dev_rsp_err)
  );

  assign dev.req_ready = 1'b1;
  assign dev.rsp_valid = dev_rsp_q;
  assign dev.rsp_rdata = '0;
  assign dev.rsp_err   = 1'b1;

  // Safety manager: APB never ready, no fatal output
  assign apb.psel      = s_apb_psel;
  assign apb.penable   = s_apb_penable;
  assign apb.pwrite    = s_apb_pwrite;
  assign apb.paddr     = s_apb_paddr;
  assign apb.pprot     = s_apb_pprot;
  assign apb.pstrb     = s_apb_pstrb;
  assign apb.pwdata    = s_apb_pwdata;
  assign apb.prdata    = '0;
  assign apb.pready    = 1'b0;
  assign apb.pslverr   = 1'b0;
  assign s_apb_prdata  = apb.prdata;
  assign s_apb_pready  = apb.pready;
  assign s_apb_pslverr = apb.pslverr;
  assign fatal_o       = 1'b0;

  // ---------------------------------------------------------------------------
  // AXI PORTS
  // ---------------------------------------------------------------------------
  assign m_axi_awid    = axi.awid;
  assign m_axi_awaddr  = axi.awaddr;
  assign m_axi_awlen   = axi.awlen;
  assign m_axi_awsize  = axi.awsize;
  assign m_axi_awburst = axi.awburst;
  assign m_axi_awlock  = axi.awlock;
  assign m_axi_awcache = axi.awcache;
  assign m_axi_awprot  = axi.awprot;
  assign m_axi_awvalid = axi.awvalid;
  assign axi.awready   = m_axi_awready;
  assign m_axi_wdata   = axi.wdata;
  assign m_axi_wstrb   = axi.wstrb;
  assign m_axi_wlast   = axi.wlast;
  assign m_axi_wvalid  = axi.wvalid;
  assign axi.wready    = m_axi_wready;
  assign axi.bid       = m_axi_bid;
  assign axi.bresp     = m_axi_bresp;
  assign axi.bvalid    = m_axi_bvalid;
  assign m_axi_bready  = axi.bready;
  assign m_axi_arid    = axi.arid;
  assign m_axi_araddr  = axi.araddr;
  assign m_axi_arlen   = axi.arlen;
  assign m_axi_arsize  = axi.arsize;
  assign m_axi_arburst = axi.arburst;
  assign m_axi_arlock  = axi.arlock;
  assign m_axi_arcache = axi.arcache;
  assign m_axi_arprot  = axi.arprot;
  assign m_axi_arvalid = axi.arvalid;
  assign axi.arready   = m_axi_arready;
  assign axi.rid       = m_axi_rid;
  assign axi.rdata     = m_axi_rdata;
  assign axi.rresp     = m_axi_rresp;
  assign axi.rlast     = m_axi_rlast;
  assign axi.rvalid    = m_axi_rvalid;
  assign m_axi_rready  = axi.rready;

endmodule
