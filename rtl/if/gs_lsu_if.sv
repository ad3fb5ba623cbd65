// Pipeline to load-store unit, one group of signals per stage.
interface gs_lsu_if;
  import gs_pkg::*;

  // X: request, combinational from the D-to-X register
  logic      x_valid;        // live load or store in X
  logic      x_load;
  logic      x_store;
  word_t     x_addr;
  mem_size_e x_size;
  logic      x_unsigned;
  word_t     x_store_data;
  logic      x_uncorr;       // an operand was uncorrectable: nothing leaves the core
  logic      x_stall;        // DTCM port refused this cycle

  // M: result for the instruction in M
  logic      m_data_ready;   // load data below is final (DTCM or forwarded)
  word_t     m_load_data;
  exc_t      m_exc;          // misaligned, access fault, PMP
  logic      m_dtcm_uncorr;  // DTCM load data uncorrectable: roll back at W
  region_e   m_region;

  // W
  logic      w_commit;       // the memory instruction in W commits at this edge
  logic      w_fence;        // W holds a fence, from the M-to-W register
  logic      w_wait;         // W must wait (AXI load data, full buffer, device load held)
  word_t     w_load_data;    // AXI memory load data, valid once w_wait drops
  exc_t      w_exc;          // AXI error on a memory load

  // Device load return, after its commit
  logic      dev_ret_valid;
  reg_addr_t dev_ret_rd;
  word_t     dev_ret_data;
  logic      bus_error_irq;  // AXI error on a store or device load, level until taken
  logic      bus_error_ack;
  word_t     bus_error_addr; // address of the failed access, valid with bus_error_irq

  // FENCE support
  logic      stores_idle;    // store buffer empty and no write response owed

  modport execute(
      output x_valid, x_load, x_store, x_addr, x_size, x_unsigned, x_store_data, x_uncorr,
      input x_stall,
      input m_data_ready, m_load_data, m_exc, m_dtcm_uncorr, m_region
  );
  modport writeback(
      output w_commit, bus_error_ack,
      input w_wait, w_load_data, w_exc,
      input dev_ret_valid, dev_ret_rd, dev_ret_data, bus_error_irq, bus_error_addr, stores_idle
  );
  modport lsu(
      input x_valid, x_load, x_store, x_addr, x_size, x_unsigned, x_store_data, x_uncorr,
      output x_stall,
      output m_data_ready, m_load_data, m_exc, m_dtcm_uncorr, m_region,
      input w_commit, w_fence,
      output w_wait, w_load_data, w_exc,
      output dev_ret_valid, dev_ret_rd, dev_ret_data, bus_error_irq, bus_error_addr, stores_idle,
      input bus_error_ack
  );
endinterface
