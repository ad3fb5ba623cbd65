// APB load window into one TCM, whole data words, through the scrubber.
interface gs_window_if;
  import gs_pkg::*;

  logic      req;        // held until gnt
  logic      we;
  tcm_addr_t addr;
  word_t     wdata;      // check bits are formed behind the window
  logic      gnt;        // request taken this cycle
  logic      rvalid;     // read data of the last granted read
  word_t     rdata;      // corrected data
  logic      rerr;       // the word read was uncorrectable
  logic      init_done;  // power-on initialization of both TCMs finished

  modport master(output req, we, addr, wdata, input gnt, rvalid, rdata, rerr, init_done);
  modport slave(input req, we, addr, wdata, output gnt, rvalid, rdata, rerr, init_done);
endinterface
