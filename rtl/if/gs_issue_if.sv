// Decode to execute: the D-to-X register.
interface gs_issue_if;
  import gs_pkg::*;

  logic       valid;
  issue_pkt_t pkt;

  modport decode(output valid, pkt);
  modport execute(input valid, pkt);
endinterface
