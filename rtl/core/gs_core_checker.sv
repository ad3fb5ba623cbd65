// Assertions on the quiet signal of the core, bound into gs_core.
`ifndef SYNTHESIS
module gs_core_checker (
    input logic clk_i,
    input logic rst_ni,
    input logic fetch_enable_i,
    input logic quiet_o,
    input logic wfi_parked,
    input logic commit,
    input logic release_valid,
    input logic store_write,  // a store drain writes the DTCM
    input logic window_write,  // an APB window write reaches the DTCM
    input logic stores_idle_o
);

  localparam int unsigned STOP_CYCLES = 4;

  // DRAINED STATE
  // The safety manager opens its load window once quiet_o has held for two
  // cycles with fetch stopped for four. From then on, while fetch stays
  // stopped, no store of the core may reach the DTCM.
  int unsigned stopped;
  logic quiet_q;
  logic drained;
  logic drained_q;
  logic window_written_q;

  assign drained = quiet_o && quiet_q && !fetch_enable_i && (stopped >= STOP_CYCLES - 1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || fetch_enable_i) begin
      stopped          <= 0;
      drained_q        <= 1'b0;
      window_written_q <= 1'b0;
    end else begin
      stopped          <= (stopped < STOP_CYCLES) ? stopped + 1 : stopped;
      drained_q        <= drained_q || drained;
      window_written_q <= window_written_q || window_write;
    end
    quiet_q <= rst_ni && quiet_o;
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // NOTHING AFTER THE DRAIN
  nothing_commits_after_drain :
  assert property (drained_q && !fetch_enable_i |-> !commit);

  no_release_after_drain :
  assert property (drained_q && !fetch_enable_i |-> !release_valid);

  no_store_write_after_drain :
  assert property (drained_q && !fetch_enable_i |-> !store_write);

  stores_stay_idle_after_drain :
  assert property (drained_q && !fetch_enable_i |-> stores_idle_o);

  no_store_write_after_window_write :
  assert property (window_written_q && !fetch_enable_i |-> !store_write);

  window_write_only_after_drain :
  assert property (window_write && !fetch_enable_i |-> drained_q || drained);

  // QUIET SIGNAL
  quiet_only_while_stopped :
  assert property (quiet_o |-> !fetch_enable_i);

  parked_wfi_never_commits :
  assert property (wfi_parked |-> !commit);

  cover_drained :
  cover property (drained);
  cover_parked_wfi_drained :
  cover property (drained && wfi_parked);

endmodule

bind gs_core gs_core_checker u_core_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fetch_enable_i(fetch_enable_i),
    .quiet_o       (quiet_o),
    .wfi_parked    (wfi_parked),
    .commit        (ckpt.commit),
    .release_valid (ckpt.release_valid),
    .store_write   (u_lsu.u_dtcm.store_write_o),
    .window_write  (u_lsu.u_dtcm.window_write_o),
    .stores_idle_o (stores_idle_o)
);
`endif
