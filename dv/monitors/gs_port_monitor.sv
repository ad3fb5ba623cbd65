// Records AXI handshakes, time-tag and fatal changes, and checks the AXI rules.
module gs_port_monitor (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [3:0]  awid,
    input logic [31:0] awaddr,
    input logic [7:0]  awlen,
    input logic [2:0]  awsize,
    input logic [1:0]  awburst,
    input logic [2:0]  awprot,
    input logic        awvalid,
    input logic        awready,
    input logic [31:0] wdata,
    input logic [3:0]  wstrb,
    input logic        wlast,
    input logic        wvalid,
    input logic        wready,
    input logic [1:0]  bresp,
    input logic        bvalid,
    input logic        bready,
    input logic [3:0]  arid,
    input logic [31:0] araddr,
    input logic [7:0]  arlen,
    input logic [2:0]  arsize,
    input logic [1:0]  arburst,
    input logic [2:0]  arprot,
    input logic        arvalid,
    input logic        arready,
    input logic [31:0] rdata,
    input logic [1:0]  rresp,
    input logic        rvalid,
    input logic        rready,
    input logic        pready,
    input logic [7:0]  tt,
    input logic        fatal
);
  import "DPI-C" function void gs_record_axi_addr(
    input int unsigned write, input int unsigned addr, input int unsigned size,
    input int unsigned prot, input int unsigned wait_edges);
  import "DPI-C" function void gs_record_axi_wdata(
    input int unsigned data, input int unsigned strb, input int unsigned wait_edges);
  import "DPI-C" function void gs_record_axi_resp(
    input int unsigned write, input int unsigned data, input int unsigned resp);
  import "DPI-C" function void gs_record_tt(input int unsigned bit_index, input int unsigned level);
  import "DPI-C" function void gs_record_fatal(input int unsigned level);
  import "DPI-C" function void gs_check_fail(input string message);

  logic        in_reset_q;    // rst_ni was low at the previous edge
  logic        awpend_q, wpend_q, arpend_q;
  logic [31:0] awaddr_q, wdata_q, araddr_q;
  logic [3:0]  wstrb_q;
  logic [7:0]  tt_q;
  logic        fatal_q;
  logic        known_q;
  int unsigned awwait_q, wwait_q, arwait_q;  // edges the valid was refused before

  // Testbench state, so it starts known even with random initial state.
  initial begin
    in_reset_q = 1'b0;
    known_q    = 1'b0;
    awpend_q   = 1'b0;
    wpend_q    = 1'b0;
    arpend_q   = 1'b0;
    awwait_q   = 0;
    wwait_q    = 0;
    arwait_q   = 0;
  end

  always @(posedge clk_i) begin
    // RESET RULES
    if (!rst_ni && in_reset_q) begin
      if (awvalid || wvalid || arvalid) gs_check_fail("AXI valid high during reset");
      if (pready) gs_check_fail("APB pready high during reset");
    end

    if (rst_ni) begin
      // HANDSHAKES
      if (awvalid && awready) begin
        gs_record_axi_addr(1, awaddr, 32'(awsize), 32'(awprot), awwait_q);
        if (awlen != 0 || awburst != 2'b01 || awid != 0) gs_check_fail("AXI AW not a single INCR beat with ID 0");
      end
      if (wvalid && wready) begin
        gs_record_axi_wdata(wdata, 32'(wstrb), wwait_q);
        if (!wlast) gs_check_fail("AXI W without wlast");
      end
      if (bvalid && bready) gs_record_axi_resp(1, 0, 32'(bresp));
      if (arvalid && arready) begin
        gs_record_axi_addr(0, araddr, 32'(arsize), 32'(arprot), arwait_q);
        if (arlen != 0 || arburst != 2'b01 || arid != 0) gs_check_fail("AXI AR not a single INCR beat with ID 0");
      end
      if (rvalid && rready) gs_record_axi_resp(0, rdata, 32'(rresp));

      // STABLE UNTIL ACCEPTED
      if (awpend_q && (!awvalid || awaddr != awaddr_q)) gs_check_fail("AXI AW dropped or changed before awready");
      if (wpend_q && (!wvalid || wdata != wdata_q || wstrb != wstrb_q)) gs_check_fail("AXI W dropped or changed before wready");
      if (arpend_q && (!arvalid || araddr != araddr_q)) gs_check_fail("AXI AR dropped or changed before arready");

      // OUTPUT CHANGES
      if (known_q) begin
        for (int i = 0; i < 8; i++) if (tt[i] != tt_q[i]) gs_record_tt(i, 32'(tt[i]));
        if (fatal != fatal_q) gs_record_fatal(32'(fatal));
      end
    end

    in_reset_q <= !rst_ni;
    known_q    <= rst_ni;
    awpend_q   <= rst_ni && awvalid && !awready;
    wpend_q    <= rst_ni && wvalid && !wready;
    arpend_q   <= rst_ni && arvalid && !arready;
    awwait_q   <= rst_ni && awvalid && !awready ? awwait_q + 1 : 0;
    wwait_q    <= rst_ni && wvalid && !wready ? wwait_q + 1 : 0;
    arwait_q   <= rst_ni && arvalid && !arready ? arwait_q + 1 : 0;
    awaddr_q   <= awaddr;
    wdata_q    <= wdata;
    wstrb_q    <= wstrb;
    araddr_q   <= araddr;
    tt_q       <= tt;
    fatal_q    <= fatal;
  end
endmodule

bind gs_subsystem gs_port_monitor u_port_monitor (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .awprot (m_axi_awprot),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .bresp  (m_axi_bresp),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .arid   (m_axi_arid),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .arsize (m_axi_arsize),
    .arburst(m_axi_arburst),
    .arprot (m_axi_arprot),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rdata  (m_axi_rdata),
    .rresp  (m_axi_rresp),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready),
    .pready (s_apb_pready),
    .tt     (tt_o),
    .fatal  (fatal_o)
);
