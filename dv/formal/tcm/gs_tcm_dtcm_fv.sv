// Formal harness of the DTCM port owner with a scrubber lane on its scrub port.
module gs_tcm_dtcm_fv
  import gs_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            core_rst_ni,
    input logic            load_req,
    input tcm_addr_t       load_addr,
    input logic            drain_valid,
    input tcm_addr_t       drain_addr,
    input logic      [3:0] drain_strb,
    input word_t           drain_data,
    input logic            fix_valid,
    input tcm_addr_t       fix_addr,
    input code_t           fix_code,
    input logic            rmw_known,
    input code_t           dtcm_rdata,
    input logic            window_req,
    input logic            window_we,
    input tcm_addr_t       window_addr,
    input word_t           window_wdata,
    input tcm_addr_t       watch_addr
);

  localparam int unsigned PHASE_W = 4;
  localparam logic [PHASE_W-1:0] PHASE_ISSUE_LAST = 4'd11;
  localparam int unsigned WAIT_W = 3;
  localparam logic [WAIT_W-1:0] SCRUB_WAIT_LIMIT = 3'd3;

  // ---------------------------------------------------------------------------
  // SCRUB TIMER
  // ---------------------------------------------------------------------------
  // Initialization is cut to one scrub window so that the proof reaches the
  // walk within a few windows. Window phases follow gs_scrubber.
  logic               init_done_q;
  logic [PHASE_W-1:0] cycle_q;
  logic               slot_start;
  logic               issue_open;

  assign slot_start = (cycle_q == '1);
`ifdef LATE_WINDOW
  assign issue_open = init_done_q;
`else
  assign issue_open = init_done_q && (cycle_q <= PHASE_ISSUE_LAST);
`endif

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      cycle_q     <= '0;
    end else begin
      init_done_q <= init_done_q || (cycle_q == '1);
      cycle_q     <= cycle_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  gs_scrub_if lane_port ();
  logic load_gnt;

  gs_scrub_if owner_port ();
  gs_window_if window ();
  gs_tcm_if dtcm ();

  assign window.req           = window_req;
  assign window.we            = window_we;
  assign window.addr          = window_addr;
  assign window.wdata         = window_wdata;
  assign dtcm.rdata           = dtcm_rdata;

  assign owner_port.req       = lane_port.req;
  assign owner_port.we        = lane_port.we;
  assign owner_port.addr      = lane_port.addr;
  assign owner_port.wdata     = lane_port.wdata;
  assign owner_port.init_done = lane_port.init_done;
  assign lane_port.gnt        = owner_port.gnt;
  assign lane_port.rdata      = owner_port.rdata;

  // A window access that reaches the owner unmarked must be caught
`ifdef UNMARKED_WINDOW
  assign owner_port.window = 1'b0;
`else
  assign owner_port.window = lane_port.window;
`endif

  gs_scrub_lane #(
      .BASE        (DTCM_BASE),
      .UNCORR_CLASS(ERR_ROLLED_BACK)
  ) u_lane (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_i (init_done_q),
      .init_addr_i (tcm_addr_t'(cycle_q)),
      .slot_start_i(slot_start),
      .issue_open_i(issue_open),
      .scrub       (lane_port),
      .window      (window),
      .event_o     (),
      .tmr_err_o   ()
  );

  gs_lsu_dtcm u_owner (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .core_rst_ni       (core_rst_ni),
      .load_req_i        (load_req),
      .load_addr_i       (load_addr),
      .load_gnt_o        (load_gnt),
      .drain_valid_i     (drain_valid),
      .drain_addr_i      (drain_addr),
      .drain_strb_i      (drain_strb),
      .drain_data_i      (drain_data),
      .drain_issue_o     (),
      .fix_valid_i       (fix_valid),
      .fix_addr_i        (fix_addr),
      .fix_code_i        (fix_code),
      .rmw_known_i       (rmw_known),
      .store_write_o     (),
      .window_write_o    (),
      .write_addr_o      (),
      .rmw_corrected_o   (),
      .rmw_uncorr_o      (),
      .rmw_addr_o        (),
      .fix_pending_o     (),
      .fix_pending_addr_o(),
      .scrub             (owner_port),
      .dtcm              (dtcm),
      .tmr_err_o         ()
  );

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  logic      started_q = 1'b0;
  logic      window_wait_q;  // window request refused in the last cycle
  logic      window_we_q;
  tcm_addr_t window_addr_q;
  word_t     window_wdata_q;
  tcm_addr_t watch_addr_q;

  always_ff @(posedge clk_i) begin
    started_q      <= 1'b1;
    window_wait_q  <= rst_ni && window_req && !window.gnt;
    window_we_q    <= window_we;
    window_addr_q  <= window_addr;
    window_wdata_q <= window_wdata;
    watch_addr_q   <= watch_addr;
  end

  // The first edge resets, the core reset follows the system reset, a
  // window master holds its request until the grant, and the watched word
  // stays the same
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (!rst_ni) assume (!core_rst_ni);
    if (started_q) assume (watch_addr == watch_addr_q);
    if (window_wait_q) begin
      assume (window_req && (window_we == window_we_q) && (window_addr == window_addr_q)
              && (window_wdata == window_wdata_q));
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic              walk_gnt;
  logic [       1:0] walk_grants_q;  // in the current scrub window
  logic              window_seen_q;  // a full scrub window has started
  logic [WAIT_W-1:0] waited_q;  // refused cycles of the pending scrub request
  logic              load_refused_q;  // a load was refused after initialization

  assign walk_gnt = lane_port.req && lane_port.gnt && !lane_port.window && init_done_q;

  // The watched word counts as written from reset until its first walk read
  logic watch_walk_read;
  logic watch_walk_write;
  logic watch_other_write;
  logic watch_written_q;  // by another requester since its last walk read

  assign watch_walk_read = walk_gnt && !lane_port.we && (lane_port.addr == watch_addr);
  assign watch_walk_write = walk_gnt && lane_port.we && dtcm.req && dtcm.we
      && (dtcm.addr == watch_addr);
  assign watch_other_write = dtcm.req && dtcm.we && (dtcm.addr == watch_addr)
      && !(lane_port.gnt && !lane_port.window);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) watch_written_q <= 1'b1;
    else if (watch_walk_read) watch_written_q <= 1'b0;
    else if (watch_other_write) watch_written_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walk_grants_q  <= '0;
      window_seen_q  <= 1'b0;
      waited_q       <= '0;
      load_refused_q <= 1'b0;
    end else begin
      load_refused_q <= owner_port.init_done && load_req && !load_gnt;
      if (slot_start) begin
        walk_grants_q <= '0;
        window_seen_q <= 1'b1;
      end else if (walk_gnt && (walk_grants_q != '1)) begin
        walk_grants_q <= walk_grants_q + 1'b1;
      end
      if (owner_port.req && !owner_port.gnt) begin
        if (waited_q != '1) waited_q <= waited_q + 1'b1;
      end else begin
        waited_q <= '0;
      end
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      // Scrubber granted within its bound
      assert (!(init_done_q && owner_port.req && (waited_q >= SCRUB_WAIT_LIMIT)) || owner_port.gnt);
      assert (init_done_q || !owner_port.req || owner_port.gnt);

      // At most one walk slot in each scrub window, and every window's slot in it
      assert (!(walk_gnt && (walk_grants_q != '0)));
      assert (!(slot_start && window_seen_q) || ((walk_grants_q + 2'(walk_gnt)) == 2'd1));

      // A load is never refused in two cycles in a row
      assert (!(load_refused_q && load_req && !load_gnt));

      // A window write granted by the owner reaches the array
      assert (!(lane_port.gnt && lane_port.we && lane_port.window) || (dtcm.req && dtcm.we
              && (dtcm.addr == lane_port.addr) && (dtcm.wdata == lane_port.wdata)));

      // A walk write-back never lands on a word written since its walk read
      write_back_after_write : assert (!(watch_walk_write && watch_written_q));

      // Induction helpers: a write-back on its way belongs to the owner's
      // last scrub read, whose dirty flag follows the watched word
      if (u_lane.read_q.walk) begin
        assert (u_owner.seen_q.valid && (u_owner.seen_q.addr == u_lane.read_q.addr));
        if (u_lane.read_q.addr == watch_addr) assert (u_owner.seen_q.dirty == watch_written_q);
      end
      if (u_lane.write_back_q.valid) begin
        assert (u_owner.seen_q.valid && (u_owner.seen_q.addr == u_lane.write_back_q.addr));
        if (u_lane.write_back_q.addr == watch_addr) begin
          assert (u_owner.seen_q.dirty == watch_written_q);
        end
      end
      if (u_lane.port_q.req && u_lane.port_q.we && !u_lane.holds_window) begin
        assert (u_owner.seen_q.valid && (u_owner.seen_q.addr == u_lane.port_q.addr));
        if (u_lane.port_q.addr == watch_addr) assert (u_owner.seen_q.dirty == watch_written_q);
      end
    end
  end

endmodule
