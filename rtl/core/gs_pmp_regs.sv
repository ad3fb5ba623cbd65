// PMP configuration and address registers behind the CSR file.
module gs_pmp_regs (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     write_i,       // PMP CSR write commits
    input  logic          [                4:0]      write_addr_i,  // pmpaddr when bit 4 is set
    input  gs_pkg::word_t                            write_data_i,
    input  logic                                     rollback_i,
    input  logic                                     quiesced_i,
    output logic          [gs_pkg::NUM_PMP-1:0][7:0] cfg_o,
    output gs_pkg::word_t [gs_pkg::NUM_PMP-1:0]      addr_o,
    output logic                                     pending_o,
    output logic                                     apply_o,
    output logic                                     tmr_err_o
);
  import gs_pkg::*;

  localparam int unsigned INDEX_W = $clog2(NUM_PMP);

  // A committed write, held until its own interval has committed
  typedef struct packed {
    logic               valid;
    logic               is_cfg;
    logic [INDEX_W-1:0] index;
    word_t              data;
  } pmp_write_t;

  // The same write as it is applied, with the entries it changes decided in
  // the cycle before, so that the outputs leave the registers through one
  // select
  typedef struct packed {
    logic [NUM_PMP-1:0] cfg_enable;
    logic [NUM_PMP-1:0] addr_enable;
    pmp_cfg_t [3:0]     cfg_value;
    word_t              addr_value;
  } pmp_apply_t;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  // cfg_q and addr_q hold the values before the last applied write, and
  // cfg and addr the values after it, which every reader takes.
  pmp_cfg_t   [NUM_PMP-1:0] cfg_q;
  pmp_cfg_t   [NUM_PMP-1:0] cfg;
  word_t      [NUM_PMP-1:0] addr_q;
  word_t      [NUM_PMP-1:0] addr;
  pmp_write_t               pending_q;
  pmp_write_t               pending_d;
  pmp_apply_t               apply_q;
  pmp_apply_t               apply_d;
  logic       [        3:0] err;

  gs_tmr_reg #(
      .WIDTH($bits(cfg_q))
  ) u_cfg_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (cfg),
      .q_o   (cfg_q),
      .err_o (err[0])
  );

  gs_tmr_reg #(
      .WIDTH($bits(addr_q))
  ) u_addr_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (addr),
      .q_o   (addr_q),
      .err_o (err[1])
  );

  gs_tmr_reg #(
      .WIDTH($bits(pmp_write_t))
  ) u_pending_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (pending_d),
      .q_o   (pending_q),
      .err_o (err[2])
  );

  gs_tmr_reg #(
      .WIDTH($bits(pmp_apply_t))
  ) u_apply_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (apply_d),
      .q_o   (apply_q),
      .err_o (err[3])
  );

  assign tmr_err_o = |err;

  // ---------------------------------------------------------------------------
  // PENDING WRITE
  // ---------------------------------------------------------------------------
  // The write is held from its commit until quiesced shows that its own
  // interval has committed. A rollback before then drops it.
  assign pending_o = pending_q.valid;
  assign apply_o   = pending_q.valid && quiesced_i && !rollback_i;

  always_comb begin
    pending_d = pending_q;
    if (rollback_i || apply_o) pending_d.valid = 1'b0;
    if (write_i) begin
      pending_d.valid  = 1'b1;
      pending_d.is_cfg = !write_addr_i[4];
      pending_d.index  = write_addr_i[3:0];
      pending_d.data   = write_data_i;
    end
  end

  // The lock bits are taken after the last applied write, as the registers
  // hold them in the cycle the write is applied
  always_comb begin
    apply_d = '0;
    for (int k = 0; k < 4; k++) begin
      apply_d.cfg_value[k]          = pending_q.data[k*8+:8];
      apply_d.cfg_value[k].reserved = '0;
      if (!apply_d.cfg_value[k].read) apply_d.cfg_value[k].write = 1'b0;  // R=0 W=1 is reserved
    end
    apply_d.addr_value = pending_q.data;
    for (int i = 0; i < NUM_PMP; i++) begin
      logic next_locks_tor;
      next_locks_tor = (i + 1 < NUM_PMP) && cfg[(i+1)%NUM_PMP].lock
          && (cfg[(i+1)%NUM_PMP].mode == PMP_TOR);
      apply_d.cfg_enable[i] = apply_o && pending_q.is_cfg
          && (pending_q.index[1:0] == 2'(i / 4)) && !cfg[i].lock;
      apply_d.addr_enable[i] = apply_o && !pending_q.is_cfg && (32'(pending_q.index) == i)
          && !cfg[i].lock && !next_locks_tor;
    end
  end

  // ---------------------------------------------------------------------------
  // REGISTERS AFTER THE WRITE
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < NUM_PMP; i++) begin
      cfg[i]  = apply_q.cfg_enable[i] ? apply_q.cfg_value[i%4] : cfg_q[i];
      addr[i] = apply_q.addr_enable[i] ? apply_q.addr_value : addr_q[i];
    end
  end

  assign cfg_o  = cfg;
  assign addr_o = addr;

endmodule
