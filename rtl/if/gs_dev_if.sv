// Local device port for the 0x0300_0000 region, one access at a time.
interface gs_dev_if;
  import gs_pkg::*;

  logic        req_valid;
  logic        req_ready;
  logic        req_write;
  logic [15:0] req_addr;   // byte offset in the region
  word_t       req_wdata;
  logic [3:0]  req_strb;
  logic        rsp_valid;
  word_t       rsp_rdata;
  logic        rsp_err;

  modport requester(output req_valid, req_write, req_addr, req_wdata, req_strb, input req_ready, rsp_valid, rsp_rdata, rsp_err);
  modport device(input req_valid, req_write, req_addr, req_wdata, req_strb, output req_ready, rsp_valid, rsp_rdata, rsp_err);
endinterface
