// Assertions on the quiet signal of the core, bound into gs_core.
`ifndef SYNTHESIS
module gs_core_checker (
    input logic clk_i,
    input logic rst_ni,
    input logic fetch_enable_i,
    input logic quiesce_i,
    input logic front_end_held,  // fetch enable as the front end sees it, inverted
    input logic front_end_empty,
    input logic fetch_valid,
    input logic fetch_ready,
    input logic quiet_o,
    input logic wfi_parked,
    input logic commit,
    input logic release_valid,
    input logic store_write,  // a store drain writes the DTCM
    input logic window_write,  // an APB window write reaches the DTCM
    input logic stores_idle_o,
    input logic store_buffer_empty
);

  // DRAINED STATE
  // The safety manager opens its load window once quiet_o has held for two
  // cycles. From then on, while fetch stays stopped, no store of the core may
  // reach the DTCM.
  logic quiet_q;
  logic drained;
  logic drained_q;
  logic window_written_q;

  assign drained = quiet_o && quiet_q && !fetch_enable_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || fetch_enable_i) begin
      drained_q        <= 1'b0;
      window_written_q <= 1'b0;
    end else begin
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

  stays_quiet_after_drain :
  assert property (drained_q && !fetch_enable_i |-> quiet_o);

  no_store_write_after_window_write :
  assert property (window_written_q && !fetch_enable_i |-> !store_write);

  window_write_only_after_drain :
  assert property (window_write && !fetch_enable_i |-> drained_q || drained);

  // QUIET SIGNAL
  quiet_only_while_stopped :
  assert property (quiet_o |-> !fetch_enable_i);

  parked_wfi_never_commits :
  assert property (wfi_parked |-> !commit);

  quiet_needs_empty_front_end :
  assert property (quiet_o && !wfi_parked && !quiesce_i |-> front_end_empty);

  // A held core must have written every committed store before it counts as
  // quiet. Under quiesce the stores that were not released stay behind until
  // the core reset drops them.
  quiet_needs_empty_store_buffer :
  assert property (quiet_o && !quiesce_i |-> store_buffer_empty);

  // FRONT END EMPTY
  // Once empty, the front end loads nothing more into D while fetch is held
  empty_loads_nothing_into_d :
  assert property (front_end_empty && (!fetch_valid || fetch_ready) |=> !fetch_valid);

  empty_while_held :
  assert property (front_end_empty && front_end_held |=> front_end_empty);

  cover_drained :
  cover property (drained);
  cover_parked_wfi_drained :
  cover property (drained && wfi_parked);

endmodule

bind gs_core gs_core_checker u_core_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .fetch_enable_i    (fetch_enable_i),
    .quiesce_i         (quiesce_i),
    .front_end_held    (!fe_ctrl.fetch_enable),
    .front_end_empty   (fe_ctrl.empty),
    .fetch_valid       (fetch.valid),
    .fetch_ready       (fetch.ready),
    .quiet_o           (quiet_o),
    .wfi_parked        (wfi_parked),
    .commit            (ckpt.commit),
    .release_valid     (ckpt.release_valid),
    .store_write       (u_lsu.u_dtcm.store_write_o),
    .window_write      (u_lsu.u_dtcm.window_write_o),
    .stores_idle_o     (stores_idle_o),
    .store_buffer_empty(u_lsu.u_bus.sb_empty)
);
`endif
