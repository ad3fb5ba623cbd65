// Device access accounting on the AXI master and local device port, bound into gs_lsu_bus.
`ifndef SYNTHESIS
module gs_lsu_bus_checker (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       awvalid,
    input logic       awready,
    input logic [3:0] awcache,
    input logic       wvalid,
    input logic       bvalid,
    input logic       bready,
    input logic       arvalid,
    input logic       arready,
    input logic [3:0] arcache,
    input logic       rvalid,
    input logic       rready,
    input logic       req_valid,
    input logic       req_ready,
    input logic       rsp_valid,
    input logic       device_request
);
  import gs_pkg::*;

  localparam int unsigned TRACK_W = 3;
  localparam int unsigned TRACK_DEPTH = 1 << TRACK_W;

  typedef logic [TRACK_W-1:0] track_ptr_t;

  default clocking cb @(posedge clk_i);
  endclocking

  // ---------------------------------------------------------------------------
  // BUS BOOKKEEPING
  // ---------------------------------------------------------------------------
  // Device flags of accepted writes and reads, in response order
  logic       [TRACK_DEPTH-1:0] aw_track;
  logic       [TRACK_DEPTH-1:0] ar_track;
  track_ptr_t                   aw_head;
  track_ptr_t                   aw_tail;
  track_ptr_t                   ar_head;
  track_ptr_t                   ar_tail;
  logic                         dev_owed;
  logic       [           15:0] requested;
  logic       [           15:0] accepted;
  logic       [            2:0] device_on_bus;
  logic                         aw_device;
  logic                         ar_device;
  logic                         device_waiting;

  assign aw_device = awcache == AXI_CACHE_DEVICE;
  assign ar_device = arcache == AXI_CACHE_DEVICE;
  assign device_waiting = (awvalid && aw_device) || (arvalid && ar_device) || req_valid;

  always_comb begin
    device_on_bus = '0;
    for (int i = 0; i < TRACK_DEPTH; i++) begin
      if ((track_ptr_t'(i) < (aw_tail - aw_head)) && aw_track[aw_head+track_ptr_t'(i)])
        device_on_bus++;
      if ((track_ptr_t'(i) < (ar_tail - ar_head)) && ar_track[ar_head+track_ptr_t'(i)])
        device_on_bus++;
    end
    if (device_waiting) device_on_bus++;
    if (dev_owed) device_on_bus++;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_head   <= '0;
      aw_tail   <= '0;
      ar_head   <= '0;
      ar_tail   <= '0;
      dev_owed  <= 1'b0;
      requested <= '0;
      accepted  <= '0;
    end else begin
      if (awvalid && awready) begin
        aw_track[aw_tail] <= aw_device;
        aw_tail           <= aw_tail + 1'b1;
      end
      if (bvalid && bready) aw_head <= aw_head + 1'b1;
      if (arvalid && arready) begin
        ar_track[ar_tail] <= ar_device;
        ar_tail           <= ar_tail + 1'b1;
      end
      if (rvalid && rready) ar_head <= ar_head + 1'b1;
      if (req_valid && req_ready && !rsp_valid) dev_owed <= 1'b1;
      else if (rsp_valid) dev_owed <= 1'b0;
      requested <= requested + 16'(device_request);
      accepted <= accepted + 16'((awvalid && awready && aw_device) || (arvalid && arready && ar_device)
          || (req_valid && req_ready));
    end
  end

  default disable iff (!rst_ni);

  // ---------------------------------------------------------------------------
  // DEVICE ACCESSES
  // ---------------------------------------------------------------------------
  // One device access from its request to its response, a rollback or a
  // controlled reset in between
  one_device_access :
  assert property (device_on_bus <= 3'd1);

  // Every device access handed to a channel register reaches the bus once
  device_issued_once :
  assert property (requested == accepted + 16'(device_waiting));

  address_and_beat_raised_together :
  assert property ($rose(awvalid) |-> wvalid);

  cover_device_write_then_read :
  cover property (bvalid && bready && aw_track[aw_head] ##[1:4] arvalid && ar_device);

endmodule

bind gs_lsu_bus gs_lsu_bus_checker u_lsu_bus_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awcache(axi.awcache),
    .wvalid(axi.wvalid),
    .bvalid(axi.bvalid),
    .bready(axi.bready),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .arcache(axi.arcache),
    .rvalid(axi.rvalid),
    .rready(axi.rready),
    .req_valid(dev.req_valid),
    .req_ready(dev.req_ready),
    .rsp_valid(dev.rsp_valid),
    .device_request((wr_push && (drain_region == gs_pkg::REGION_AXIDEV))
        || (rd_push_i && rd_device_i && rd_free_o) || (dev_push && dev_free_o))
);
`endif
