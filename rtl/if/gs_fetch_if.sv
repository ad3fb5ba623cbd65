// Front end to decode: the instruction in D.
interface gs_fetch_if;
  import gs_pkg::*;

  logic       valid;
  fetch_pkt_t pkt;
  logic       ready;  // D moves to X at this edge

  modport frontend(output valid, pkt, input ready);
  modport decode(input valid, pkt, output ready);
endinterface
