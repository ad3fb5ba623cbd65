// Records the local device accesses of the timebase port and checks its timebase value.
module gs_timetag_monitor (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        req_valid,
    input logic        req_ready,
    input logic        req_write,
    input logic [15:0] req_addr,
    input logic [31:0] req_wdata,
    input logic [ 3:0] req_strb,
    input logic        rsp_valid,
    input logic [31:0] rsp_rdata,
    input logic        rsp_err,
    input logic [63:0] timebase
);
  import "DPI-C" function void gs_record_ldev(
    input int unsigned write,
    input int unsigned offset,
    input int unsigned data,
    input int unsigned strobe
  );
  import "DPI-C" function void gs_record_ldev_rsp(
    input int unsigned data,
    input int unsigned error
  );
  import "DPI-C" function void gs_check_timebase(input longint unsigned value);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (rsp_valid) gs_record_ldev_rsp(rsp_rdata, 32'(rsp_err));
      if (req_valid && req_ready)
        gs_record_ldev(32'(req_write), 32'(req_addr), req_write ? req_wdata : 32'h0, 32'(req_strb));
      gs_check_timebase(timebase);
    end
  end
endmodule

bind gs_subsystem gs_timetag_monitor u_timetag_monitor (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_valid(dev.req_valid),
    .req_ready(dev.req_ready),
    .req_write(dev.req_write),
    .req_addr (dev.req_addr),
    .req_wdata(dev.req_wdata),
    .req_strb (dev.req_strb),
    .rsp_valid(dev.rsp_valid),
    .rsp_rdata(dev.rsp_rdata),
    .rsp_err  (dev.rsp_err),
    .timebase (timebase)
);
