// Assertions on one scrubber lane, bound into gs_scrub_lane.
`ifndef SYNTHESIS
module gs_scrubber_checker
  import gs_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       init_done,
    input tcm_addr_t  init_addr,
    input logic       slot_start,
    input logic       scrub_req,
    input logic       scrub_we,
    input tcm_addr_t  scrub_addr,
    input code_t      scrub_wdata,
    input logic       scrub_gnt,
    input logic       holds_window,
    input logic       read_walk,
    input logic       read_single,
    input logic       read_double,
    input logic       uncorr_listed,
    input logic       event_valid,
    input err_class_e event_class,
    input logic       window_req,
    input logic       window_we,
    input logic       window_gnt,
    input logic       window_rvalid
);

  localparam int unsigned TIMER_W = 15;
  localparam logic [TIMER_W-1:0] INIT_CYCLES = TIMER_W'(TCM_WORDS);

  logic [TIMER_W-1:0] cycles_q;  // since reset, saturating
  logic [        1:0] walk_grants_q;  // in the current scrub window
  logic               window_seen_q;  // a full scrub window has started

  logic               walk_gnt;
  logic               walk_write;
  logic               window_write;

  assign walk_gnt     = scrub_req && scrub_gnt && !holds_window && init_done;
  assign walk_write   = walk_gnt && scrub_we;
  assign window_write = scrub_req && scrub_gnt && holds_window && scrub_we;

  // Last scrub read and window writes to its word since
  logic      read_walk_q;  // the last scrub read was a walk read
  tcm_addr_t read_addr_q;
  logic      read_overwritten_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_walk_q        <= 1'b0;
      read_addr_q        <= '0;
      read_overwritten_q <= 1'b0;
    end else if (init_done && scrub_req && scrub_gnt && !scrub_we) begin
      read_walk_q        <= !holds_window;
      read_addr_q        <= scrub_addr;
      read_overwritten_q <= 1'b0;
    end else if (window_write && (scrub_addr == read_addr_q)) begin
      read_overwritten_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycles_q      <= '0;
      walk_grants_q <= '0;
      window_seen_q <= 1'b0;
    end else begin
      if (cycles_q != '1) cycles_q <= cycles_q + 1'b1;
      if (slot_start) begin
        walk_grants_q <= '0;
        window_seen_q <= 1'b1;
      end else if (walk_gnt && (walk_grants_q != '1)) begin
        walk_grants_q <= walk_grants_q + 1'b1;
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ---------------------------------------------------------------------------
  // INITIALIZATION
  // ---------------------------------------------------------------------------
  init_done_at_16384 :
  assert property (init_done == (cycles_q >= INIT_CYCLES));

  init_writes_in_order :
  assert property (!init_done |-> scrub_req && scrub_we && (scrub_wdata == ZERO_CODEWORD)
      && (32'(init_addr) == 32'(cycles_q)) && (scrub_addr == init_addr));

  init_granted :
  assert property (!init_done && scrub_req |-> scrub_gnt);

  no_window_before_init :
  assert property (!init_done |-> !window_gnt && !window_rvalid);

  // ---------------------------------------------------------------------------
  // SLOTS
  // ---------------------------------------------------------------------------
  req_held_until_gnt :
  assert property (init_done && scrub_req && !scrub_gnt |=> scrub_req && $stable(
      scrub_we
  ) && $stable(
      scrub_addr
  ) && $stable(
      scrub_wdata
  ));

  walk_request_at_window_start :
  assert property (slot_start |=> scrub_req && !holds_window);

  one_slot_per_window :
  assert property (walk_gnt |-> walk_grants_q == '0);

  slot_taken_every_window :
  assert property (slot_start && window_seen_q |-> walk_grants_q == 2'd1);

  // ---------------------------------------------------------------------------
  // WRITE-BACKS
  // ---------------------------------------------------------------------------
  // The DTCM owner keys its drop on the last scrub read, so no other read may
  // come between a walk read and its write-back
  write_back_of_last_read :
  assert property (walk_write |-> read_walk_q && (read_addr_q == scrub_addr));

  write_back_never_over_window_write :
  assert property (walk_write |-> !read_overwritten_q);

  // ---------------------------------------------------------------------------
  // REPORTS
  // ---------------------------------------------------------------------------
  corrected_reported :
  assert property (read_walk && read_single |=> event_valid && (event_class == ERR_CORRECTED));

  uncorrectable_reported :
  assert property (read_walk && read_double && !uncorr_listed |=> event_valid
      && (event_class != ERR_CORRECTED));

  report_only_from_walk :
  assert property (event_valid |-> $past(read_walk));

  // ---------------------------------------------------------------------------
  // WINDOW
  // ---------------------------------------------------------------------------
  window_req_held :
  assert property (window_req && !window_gnt |=> window_req);

  window_gnt_needs_req :
  assert property (window_gnt |-> window_req);

  window_read_data_after_two :
  assert property (window_gnt && !window_we |-> ##2 window_rvalid);

  window_rvalid_only_for_reads :
  assert property (window_rvalid |-> $past(window_gnt && !window_we, 2));

  // ---------------------------------------------------------------------------
  // COVER
  // ---------------------------------------------------------------------------
  cover_corrected :
  cover property (event_valid && (event_class == ERR_CORRECTED));
  cover_uncorrectable :
  cover property (event_valid && (event_class != ERR_CORRECTED));
  cover_listed_again :
  cover property (read_walk && read_double && uncorr_listed);
  cover_window_read :
  cover property (window_rvalid);
  cover_window_write_after_walk_read :
  cover property (window_write && read_walk_q && (scrub_addr == read_addr_q));
  cover_refused_walk :
  cover property (init_done && scrub_req && !scrub_gnt && !holds_window);

endmodule

bind gs_scrub_lane gs_scrubber_checker u_scrubber_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .init_done    (init_done_i),
    .init_addr    (init_addr_i),
    .slot_start   (slot_start_i),
    .scrub_req    (scrub.req),
    .scrub_we     (scrub.we),
    .scrub_addr   (scrub.addr),
    .scrub_wdata  (scrub.wdata),
    .scrub_gnt    (scrub.gnt),
    .holds_window (holds_window),
    .read_walk    (read_q.walk),
    .read_single  (read_single),
    .read_double  (read_double),
    .uncorr_listed(uncorr_listed),
    .event_valid  (event_q.valid),
    .event_class  (event_q.err_class),
    .window_req   (window.req),
    .window_we    (window.we),
    .window_gnt   (window.gnt),
    .window_rvalid(window_read_q.valid)
);
`endif
