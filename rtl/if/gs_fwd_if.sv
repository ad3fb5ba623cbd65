// Values in flight and the device-load scoreboard, seen by decode.
interface gs_fwd_if;
  import gs_pkg::*;

  fwd_t      x;
  fwd_t      m;
  logic      m_dtcm_load;     // M holds a DTCM load, bypassed into X from the M-to-W register
  fwd_t      w;
  logic      dev_pending;     // a device load result is owed
  reg_addr_t dev_pending_rd;

  modport execute(output x, m, m_dtcm_load);
  modport writeback(output w);
  modport lsu(output dev_pending, dev_pending_rd);
  modport decode(input x, m, m_dtcm_load, w, dev_pending, dev_pending_rd);
endinterface
