// Scrubber access to one TCM port through its owner's arbiter.
interface gs_scrub_if;
  import gs_pkg::*;

  logic      req;  // scrubber wants this cycle's port slot
  logic      we;
  logic      window;  // access of the APB load window, not a walk slot
  tcm_addr_t addr;
  code_t     wdata;
  logic      gnt;  // slot granted; read data in the next cycle
  code_t     rdata;
  logic      init_done;  // power-on initialization finished

  modport scrubber(output req, we, window, addr, wdata, init_done, input gnt, rdata);
  modport owner(input req, we, window, addr, wdata, init_done, output gnt, rdata);
endinterface
