// Execute to writeback: the M-to-W register.
interface gs_wb_if;
  import gs_pkg::*;

  logic      valid;
  exec_pkt_t pkt;  // result holds ALU, link, multiply, divide or DTCM load data

  modport execute(output valid, pkt);
  modport writeback(input valid, pkt);
endinterface
