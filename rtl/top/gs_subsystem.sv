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
  gs_window_if itcm_window ();
  gs_window_if dtcm_window ();
  gs_axi_if    axi ();
  gs_dev_if    dev ();
  gs_timer_if  timer ();
  gs_apb_if    apb ();
  gs_safety_if safety ();

  unit_events_t [NUM_UNITS-1:0] core_event;
  unit_events_t                 scrub_event;
  stage_flags_t                 stage_flag;
  unit_flags_t                  core_flag;
  unit_flags_t                  system_err;
  unit_flags_t                  system_flag;
  logic                         stores_idle;
  logic                         core_quiet;
  logic                         core_rst_n;
  logic [63:0]                  timebase;
  logic                         itcm_err;
  logic                         dtcm_err;
  logic                         timebase_err;
  logic                         scrubber_err;
  logic                         safety_err;
  logic                         system_flags_err;

  // Controlled reset reaches the core units only
  assign core_rst_n = rst_ni && !safety.ctrl_reset;

  // ---------------------------------------------------------------------------
  // CORE AND MEMORIES
  // ---------------------------------------------------------------------------
  gs_core u_core (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .core_rst_ni   (core_rst_n),
      .hart_id_i     (hart_id_i),
      .irq_i         (irq_i),
      .itcm          (itcm),
      .dtcm          (dtcm),
      .itcm_scrub    (itcm_scrub),
      .dtcm_scrub    (dtcm_scrub),
      .axi           (axi),
      .dev           (dev),
      .timer         (timer),
      .fetch_enable_i(safety.core_run),
      .quiesce_i     (safety.quiesce),
      .event_o       (core_event),
      .stage_flag_o  (stage_flag),
      .unit_flag_o   (core_flag),
      .stores_idle_o (stores_idle),
      .quiet_o       (core_quiet)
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
  // SCRUBBER
  // ---------------------------------------------------------------------------
  gs_scrubber u_scrubber (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .itcm_scrub (itcm_scrub),
      .dtcm_scrub (dtcm_scrub),
      .itcm_window(itcm_window),
      .dtcm_window(dtcm_window),
      .event_o    (scrub_event),
      .tmr_err_o  (scrubber_err)
  );

  // ---------------------------------------------------------------------------
  // TIMEBASE
  // ---------------------------------------------------------------------------
  gs_timebase u_timebase (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .pps_i    (pps_i),
      .dev      (dev),
      .timer    (timer),
      .time_o   (timebase),
      .tt_o     (tt_o),
      .tmr_err_o(timebase_err)
  );

  // ---------------------------------------------------------------------------
  // SAFETY MANAGER
  // ---------------------------------------------------------------------------
  always_comb begin
    safety.event_report                = core_event;
    safety.event_report[UNIT_SCRUBBER] = scrub_event;
  end

  // Disagreement flags of the memories and the units outside the core, with
  // the same one-cycle delay as the core's own unit flags. The flag register
  // reports its own disagreement as UNIT_SAFETY, like those of the core.
  always_comb begin
    system_err                = '0;
    system_err[UNIT_FRONTEND] = itcm_err;
    system_err[UNIT_LSU]      = dtcm_err;
    system_err[UNIT_SCRUBBER] = scrubber_err;
    system_err[UNIT_TIMEBASE] = timebase_err;
    system_err[UNIT_SAFETY]   = safety_err || system_flags_err;
  end

  gs_tmr_flags #(
      .GROUPS(NUM_UNITS)
  ) u_system_flags (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .err_i (system_err),
      .flag_o(system_flag),
      .err_o (system_flags_err)
  );

  assign safety.tmr_flag    = core_flag | system_flag;
  assign safety.stores_idle = stores_idle;
  assign safety.core_quiet  = core_quiet;
  assign safety.init_done   = itcm_scrub.init_done;

  assign apb.psel      = s_apb_psel;
  assign apb.penable   = s_apb_penable;
  assign apb.pwrite    = s_apb_pwrite;
  assign apb.paddr     = s_apb_paddr;
  assign apb.pprot     = s_apb_pprot;
  assign apb.pstrb     = s_apb_pstrb;
  assign apb.pwdata    = s_apb_pwdata;
  assign s_apb_prdata  = apb.prdata;
  assign s_apb_pready  = apb.pready;
  assign s_apb_pslverr = apb.pslverr;

  gs_safety u_safety (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .boot_run_i (boot_run_i),
      .time_i     (timebase),
      .apb        (apb),
      .safety     (safety),
      .itcm_window(itcm_window),
      .dtcm_window(dtcm_window),
      .fatal_o    (fatal_o),
      .tmr_err_o  (safety_err)
  );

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
