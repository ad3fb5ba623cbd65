// Assertions on the DTCM port owner, bound into gs_lsu_dtcm.
`ifndef SYNTHESIS
module gs_lsu_dtcm_checker
  import gs_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      load_req,
    input logic      load_gnt,
    input logic      scrub_gnt,
    input logic      drain_gnt,
    input logic      fix_gnt,
    input logic      rmw_write,
    input logic      rmw_read,      // read half of a sub-word drain granted
    input logic      rmw_merge,     // its word is on the port, merged this cycle
    input logic      scrub_req,
    input logic      scrub_we,
    input logic      scrub_window,
    input tcm_addr_t scrub_addr,
    input code_t     scrub_wdata,
    input logic      init_done,
    input logic      seen_dirty,    // the last scrub read word was written since
    input logic      dtcm_req,
    input logic      dtcm_we,
    input tcm_addr_t dtcm_addr,
    input code_t     dtcm_wdata,
    input logic      window_write,  // flagged to the held-load buffer
    input tcm_addr_t write_addr
);

  localparam int unsigned WAIT_W = 3;
  localparam logic [WAIT_W-1:0] SCRUB_WAIT_LIMIT = 3'd3;

  logic [WAIT_W-1:0] waited_q;  // refused cycles of the pending scrub request
  logic written_q[TCM_WORDS];  // by another requester since the walk read

  logic walk_read;
  logic walk_write;
  logic other_write;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) waited_q <= '0;
    else if (scrub_req && !scrub_gnt && (waited_q != '1)) waited_q <= waited_q + 1'b1;
    else if (!(scrub_req && !scrub_gnt)) waited_q <= '0;
  end

  // Words written since their last walk read
  assign walk_read   = init_done && scrub_gnt && !scrub_we && !scrub_window;
  assign walk_write  = init_done && scrub_gnt && scrub_we && !scrub_window && dtcm_req && dtcm_we;
  assign other_write = dtcm_req && dtcm_we && !(scrub_gnt && !scrub_window);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int word = 0; word < TCM_WORDS; word++) written_q[word] <= 1'b0;
    end else if (walk_read) begin
      written_q[scrub_addr] <= 1'b0;
    end else if (other_write) begin
      written_q[dtcm_addr] <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ---------------------------------------------------------------------------
  // PORT
  // ---------------------------------------------------------------------------
  one_port_user :
  assert property ($onehot0({load_gnt, scrub_gnt, drain_gnt, fix_gnt, rmw_write}));

  port_use_granted :
  assert property (dtcm_req |-> load_gnt || scrub_gnt || drain_gnt || fix_gnt || rmw_write);

  scrub_grant_within_bound :
  assert property (init_done && scrub_req && (waited_q >= SCRUB_WAIT_LIMIT) |-> scrub_gnt);

  // ---------------------------------------------------------------------------
  // SUB-WORD DRAINS
  // ---------------------------------------------------------------------------
  rmw_read_then_merge :
  assert property (rmw_read |=> rmw_merge && !drain_gnt);

  rmw_merge_then_write :
  assert property (rmw_merge |=> rmw_write);

  rmw_write_after_merge :
  assert property (rmw_write |-> $past(rmw_merge));

  // A load is refused by a read-modify-write write or by a scrubber slot that
  // has waited its limit, and never in two cycles in a row
  load_refused_one_cycle :
  assert property (init_done && load_req && !load_gnt |=> !(load_req && !load_gnt));

  // ---------------------------------------------------------------------------
  // SCRUB WRITES
  // ---------------------------------------------------------------------------
  window_write_performed :
  assert property (scrub_gnt && scrub_we && scrub_window |-> dtcm_req && dtcm_we
      && (dtcm_addr == scrub_addr) && (dtcm_wdata == scrub_wdata));

  window_write_flagged :
  assert property (window_write == (scrub_gnt && scrub_we && scrub_window));

  window_write_address :
  assert property (window_write |-> write_addr == scrub_addr);

  // Store drains, read-modify-write writes, correction write-backs and window
  // writes all count, whatever data they carry
  write_back_never_over_newer_write :
  assert property (walk_write |-> !written_q[scrub_addr]);

  only_stale_write_back_dropped :
  assert property (scrub_gnt && !dtcm_req |-> scrub_we && !scrub_window && init_done && seen_dirty);

  // ---------------------------------------------------------------------------
  // COVERAGE
  // ---------------------------------------------------------------------------
  cover_write_back_dropped :
  cover property (scrub_gnt && scrub_we && !scrub_window && !dtcm_req);

  cover_write_back_performed :
  cover property (walk_write);

  cover_window_write_after_store :
  cover property (scrub_gnt && scrub_we && scrub_window && seen_dirty);

  cover_load_refused_by_rmw :
  cover property (rmw_write && load_req);

  cover_load_in_merge_cycle :
  cover property (rmw_merge && load_gnt);

  cover_scrub_waited_longest :
  cover property (init_done && scrub_gnt && (waited_q == SCRUB_WAIT_LIMIT));

endmodule

bind gs_lsu_dtcm gs_lsu_dtcm_checker u_dtcm_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .load_req    (load_req_i),
    .load_gnt    (load_gnt_o),
    .scrub_gnt   (scrub.gnt),
    .drain_gnt   (grant == GRANT_DRAIN),
    .fix_gnt     (grant == GRANT_FIX),
    .rmw_write   (grant == GRANT_RMW_WRITE),
    .rmw_read    (rmw_read_d),
    .rmw_merge   (rmw_read_q),
    .scrub_req   (scrub.req),
    .scrub_we    (scrub.we),
    .scrub_window(scrub.window),
    .scrub_addr  (scrub.addr),
    .scrub_wdata (scrub.wdata),
    .init_done   (scrub.init_done),
    .seen_dirty  (seen_q.valid && seen_q.dirty && (seen_q.addr == scrub.addr)),
    .dtcm_req    (dtcm.req),
    .dtcm_we     (dtcm.we),
    .dtcm_addr   (dtcm.addr),
    .dtcm_wdata  (dtcm.wdata),
    .window_write(window_write_o),
    .write_addr  (write_addr_o)
);
`endif
