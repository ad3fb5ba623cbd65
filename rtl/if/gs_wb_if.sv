// Execute to writeback: the M-to-W register and the packet entering it.
interface gs_wb_if;
  import gs_pkg::*;

  logic      valid;
  exec_pkt_t pkt;     // result holds ALU, link, multiply, divide or DTCM load data
  logic      m_take;  // the M-to-W register loads m_pkt at this edge
  exec_pkt_t m_pkt;   // packet leaving M, before the multiplier result

  modport execute(output valid, pkt, m_take, m_pkt);
  modport writeback(input valid, pkt, m_take, m_pkt);
endinterface
