// PMP configuration from the CSR unit to the fetch and data checkers.
interface gs_pmp_if;
  import gs_pkg::*;

  logic [NUM_PMP-1:0][7:0] cfg;
  logic [NUM_PMP-1:0][31:0] addr;  // pmpaddr, address bits 33:2
  priv_e                   fetch_priv;
  priv_e                   data_priv;  // mstatus.MPRV applied

  modport csr(output cfg, addr, fetch_priv, data_priv);
  modport checker_port(input cfg, addr, fetch_priv, data_priv);
endinterface
