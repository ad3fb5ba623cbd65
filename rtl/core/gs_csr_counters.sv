// Cycle and retired-instruction counters of the CSR file.
module gs_csr_counters (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic          [ 1:0] cycle_write_i,    // low and high half written now
    input  gs_pkg::word_t        cycle_data_i,
    input  logic                 retire_i,         // commit of the last cycle
    input  logic                 restore_i,        // rollback of the last cycle
    input  logic          [63:0] restore_value_i,
    input  logic          [ 1:0] instret_write_i,  // halves written in the last cycle
    input  gs_pkg::word_t        instret_data_i,
    output logic          [63:0] mcycle_o,
    output logic          [63:0] minstret_o,       // after the last cycle's event
    output logic                 tmr_err_o
);

  logic [63:0] mcycle_q;
  logic [63:0] mcycle_d;
  logic [63:0] minstret_q;
  logic [63:0] minstret;
  logic [ 1:0] err;

  gs_tmr_reg #(
      .WIDTH(64)
  ) u_mcycle_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (mcycle_d),
      .q_o   (mcycle_q),
      .err_o (err[0])
  );

  gs_tmr_reg #(
      .WIDTH(64)
  ) u_minstret_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (minstret),
      .q_o   (minstret_q),
      .err_o (err[1])
  );

  assign tmr_err_o = |err;

  // A write to either half of a counter takes the place of the whole 64-bit
  // increment in that cycle, so the other half keeps its value, as Spike does.
  // mcycle is never restored, minstret is.
  always_comb begin
    mcycle_d = mcycle_q + 64'd1;
    if (cycle_write_i[0]) mcycle_d = {mcycle_q[63:32], cycle_data_i};
    if (cycle_write_i[1]) mcycle_d = {cycle_data_i, mcycle_q[31:0]};
  end

  // minstret takes the event of the last cycle
  always_comb begin
    minstret = minstret_q;
    if (retire_i) minstret = minstret_q + 64'd1;
    if (restore_i) minstret = restore_value_i;
    if (instret_write_i[0]) minstret = {minstret_q[63:32], instret_data_i};
    if (instret_write_i[1]) minstret = {instret_data_i, minstret_q[31:0]};
  end

  assign mcycle_o   = mcycle_q;
  assign minstret_o = minstret;

endmodule
