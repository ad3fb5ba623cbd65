// Stand-in top with the product ports, used until the real top builds.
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
  logic [13:0] itcm_addr, itcm_addr2, dtcm_addr;
  logic [31:0] itcm_rdata, itcm_rdata2, dtcm_rdata, dtcm_wdata, unused_rdata;
  logic        dtcm_we;
  logic [3:0]  dtcm_strb;

  gs_standin_tcm u_itcm (
      .clk_i   (clk_i),
      .addr_i  (itcm_addr),
      .we_i    (1'b0),
      .wdata_i (32'b0),
      .strb_i  (4'b0),
      .rdata_o (itcm_rdata),
      .addr2_i (itcm_addr2),
      .rdata2_o(itcm_rdata2)
  );

  gs_standin_tcm u_dtcm (
      .clk_i   (clk_i),
      .addr_i  (dtcm_addr),
      .we_i    (dtcm_we),
      .wdata_i (dtcm_wdata),
      .strb_i  (dtcm_strb),
      .rdata_o (dtcm_rdata),
      .addr2_i (14'b0),
      .rdata2_o(unused_rdata)
  );

  gs_core u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .boot_run_i   (boot_run_i),
      .hart_id_i    (hart_id_i),
      .itcm_addr_o  (itcm_addr),
      .itcm_addr2_o (itcm_addr2),
      .itcm_rdata_i (itcm_rdata),
      .itcm_rdata2_i(itcm_rdata2),
      .dtcm_addr_o  (dtcm_addr),
      .dtcm_we_o    (dtcm_we),
      .dtcm_wdata_o (dtcm_wdata),
      .dtcm_strb_o  (dtcm_strb),
      .dtcm_rdata_i (dtcm_rdata),
      .axi_awaddr_o (m_axi_awaddr),
      .axi_awsize_o (m_axi_awsize),
      .axi_awvalid_o(m_axi_awvalid),
      .axi_awready_i(m_axi_awready),
      .axi_wdata_o  (m_axi_wdata),
      .axi_wstrb_o  (m_axi_wstrb),
      .axi_wvalid_o (m_axi_wvalid),
      .axi_wready_i (m_axi_wready),
      .axi_bvalid_i (m_axi_bvalid),
      .axi_bready_o (m_axi_bready),
      .axi_araddr_o (m_axi_araddr),
      .axi_arsize_o (m_axi_arsize),
      .axi_arvalid_o(m_axi_arvalid),
      .axi_arready_i(m_axi_arready),
      .axi_rdata_i  (m_axi_rdata),
      .axi_rvalid_i (m_axi_rvalid),
      .axi_rready_o (m_axi_rready)
  );

  // FIXED OUTPUTS
  assign m_axi_awid    = '0;
  assign m_axi_awlen   = '0;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0;
  assign m_axi_awprot  = 3'b0;
  assign m_axi_wlast   = 1'b1;
  assign m_axi_arid    = '0;
  assign m_axi_arlen   = '0;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0;
  assign m_axi_arprot  = 3'b0;
  assign s_apb_prdata  = '0;
  assign s_apb_pready  = 1'b0;
  assign s_apb_pslverr = 1'b0;
  assign tt_o          = '0;
  assign fatal_o       = 1'b0;
endmodule
