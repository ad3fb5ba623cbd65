// Assertions on the load-store unit, bound into gs_lsu.
`ifndef SYNTHESIS
module gs_lsu_checker (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        core_rst_ni,
    input logic                        awvalid,
    input logic                        awready,
    input logic                        wvalid,
    input logic                        wready,
    input logic                        arvalid,
    input logic                        arready,
    input logic                        bvalid,
    input logic                        bready,
    input logic                        rvalid,
    input logic                        rready,
    input logic                 [31:0] awaddr,
    input logic                 [ 2:0] awsize,
    input logic                 [ 3:0] awcache,
    input logic                 [ 2:0] awprot,
    input logic                 [31:0] wdata,
    input logic                 [ 3:0] wstrb,
    input logic                 [31:0] araddr,
    input logic                 [ 2:0] arsize,
    input logic                 [ 3:0] arcache,
    input logic                 [ 2:0] arprot,
    input logic                        dev_req_valid,
    input logic                        dev_req_ready,
    input logic                        dev_req_write,
    input logic                 [15:0] dev_req_addr,
    input logic                 [31:0] dev_req_wdata,
    input logic                 [ 3:0] dev_req_strb,
    input logic                        dtcm_req,
    input logic                        dtcm_we,
    input logic                        scrub_req,
    input logic                        scrub_gnt,
    input logic                        scrub_init_done,
    input logic                        load_req,
    input logic                        load_gnt,
    input logic                        x_stall,
    input logic                        m_dtcm_read,       // load in M from the DTCM region
    input logic                        m_data_ready,
    input logic                        sb_push,
    input logic                        sb_full,
    input logic                        sb_empty,
    input logic                        sb_device,
    input logic                        w_uncorr,
    input logic                        w_valid,
    input logic                        w_commit,
    input logic                        w_wait,
    input logic                        drain_issue,
    input logic                        drain_released,
    input logic                        drain_was_issued,
    input logic                        complete,
    input logic                        complete_issued,
    input logic                        complete_done,
    input logic                        dev_issue,
    input logic                        dev_pending,
    input logic                        rd_push,
    input logic                        rd_device,
    input logic                        rd_free,
    input logic                        wr_push,
    input logic                        wr_free,
    input logic                        dev_push,
    input logic                        dev_free,
    input logic                        dev_busy,
    input logic                        rd_device_busy,
    input logic                        sb_device_busy,
    input logic                        stores_idle,
    input logic                        rmw_pending,
    input logic                        quiesce_i,
    input logic                        stores_idle_o,
    input logic                        release_valid,
    input logic                        mem_read_push,
    input logic                 [29:0] rd_word,
    input logic                 [29:0] drain_word,
    input logic                        w_fence,
    input logic                        m_read_wanted,     // AXI memory load in M, read not sent
    input logic                 [29:0] m_word,
    input logic                 [ 2:0] bus_queue_count,
    input logic                 [ 2:0] bus_queue_popped,
    input logic                        write_error,
    input logic                        read_error,
    input logic                        bus_hold,
    input logic                        axi_run,
    input gs_pkg::unit_events_t        event_o,
    input gs_pkg::unit_events_t        found,             // reports of this cycle, on event_o next
    input logic                 [ 2:0] wr_count,
    input logic                 [ 2:0] rd_count,
    input logic                        dev_rsp_valid,
    input logic                        dev_owed,
    input logic                 [15:0] sb_valid,
    input logic                 [15:0] sb_released,
    input logic                 [ 3:0] sb_head,
    input logic                 [ 3:0] sb_tail,
    input logic                 [ 3:0] sb_drain,
    input logic                        sb_free_head,
    input logic                        mem_ret,
    input logic                        w_read_owed,
    input logic                        m_read_owed,
    input logic                        dev_ret,
    input logic                        dev_returned,
    input logic                        fix_pending,
    input logic                 [13:0] fix_pending_addr,
    input logic                 [13:0] rmw_addr,
    input logic                        load_from_copy,
    input logic                        xbuf_valid,
    input logic                 [13:0] xbuf_addr,
    input logic                        window_write,
    input logic                 [13:0] write_addr,
    input logic                        m_load_valid,
    input logic                 [31:0] m_load_data,
    input logic                 [31:0] m_result_word,     // merged and corrected word
    input logic                 [ 3:0] m_sign_lane,
    input logic                 [ 3:0][3:0] m_select,
    input logic                 [ 2:0] m_extend
);

  default clocking cb @(posedge clk_i);
  endclocking

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  quiet_in_reset :
  assert property (@(posedge clk_i) disable iff (1'b0) !rst_ni |-> !awvalid && !wvalid && !arvalid && !dev_req_valid
      && !bready && !rready);

  default disable iff (!rst_ni);

  // ---------------------------------------------------------------------------
  // LOAD DATA
  // ---------------------------------------------------------------------------
  // The sign of a sub-word load is picked from the port word and from the
  // other lanes apart. The load data must equal the M result word, aligned
  // and extended from the sign bit of that word.
  logic [31:0] expected_load;
  logic        expected_sign;

  always_comb begin
    expected_sign = 1'b0;
    for (int lane = 0; lane < 4; lane++) begin
      if (m_sign_lane[lane]) expected_sign = m_result_word[lane*8+7];
    end
    for (int k = 0; k < 4; k++) begin
      expected_load[k*8+:8] = '0;
      for (int lane = 0; lane < 4; lane++) begin
        if (m_select[k][lane]) expected_load[k*8+:8] = m_result_word[lane*8+:8];
      end
      if (k > 0 && m_extend[k-1]) expected_load[k*8+:8] = {8{expected_sign}};
    end
  end

  load_data_corrected :
  assert property (m_load_valid |-> m_load_data == expected_load);

  // ---------------------------------------------------------------------------
  // AXI HANDSHAKES
  // ---------------------------------------------------------------------------
  aw_held :
  assert property (awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awsize
  ) && $stable(
      awcache
  ) && $stable(
      awprot
  ));

  w_held :
  assert property (wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wstrb));

  ar_held :
  assert property (arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arsize
  ) && $stable(
      arcache
  ) && $stable(
      arprot
  ));

  strobes_match_size :
  assert property (wvalid && wstrb != '0 |-> $countones(wstrb) == (1 << awsize) || !awvalid);

  push_only_when_free :
  assert property ((rd_push |-> rd_free) and(wr_push |-> wr_free) and(dev_push |-> dev_free));

  address_and_beat_together :
  assert property (wr_push |=> awvalid && wvalid);

  // RESPONSE TRACKERS
  write_tracker_bound :
  assert property (wr_count <= 3'd4);

  read_tracker_bound :
  assert property (rd_count <= 3'd4);

  write_response_owed :
  assert property (bvalid |-> wr_count != '0);

  read_response_owed :
  assert property (rvalid |-> rd_count != '0);

  // Read data of a live load goes to W or M, whichever is owed it
  memory_return_owned :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni)
      mem_ret |-> w_read_owed || m_read_owed);

  // ---------------------------------------------------------------------------
  // DEVICE PORT
  // ---------------------------------------------------------------------------
  dev_held :
  assert property (dev_req_valid && !dev_req_ready |=> dev_req_valid && $stable(
      dev_req_write
  ) && $stable(
      dev_req_addr
  ) && $stable(
      dev_req_wdata
  ) && $stable(
      dev_req_strb
  ));

  device_read_alone :
  assert property (rd_push && rd_device |-> !dev_busy && !sb_device_busy && !rd_device_busy);

  device_load_one_owed :
  assert property (dev_issue |-> !dev_pending);

  device_load_after_stores :
  assert property (dev_issue |-> !sb_device);

  device_response_owed :
  assert property (dev_rsp_valid |-> dev_owed || (dev_req_valid && dev_req_ready));

  device_return_once :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni)
      dev_ret |-> dev_pending && !dev_returned);

  // ---------------------------------------------------------------------------
  // DTCM PORT
  // ---------------------------------------------------------------------------
  refusal_only_for_a_load :
  assert property (x_stall |-> load_req && !load_gnt);

  grant_only_on_request :
  assert property ((load_gnt |-> load_req) and(scrub_gnt |-> scrub_req));

  rmw_write_follows_read :
  assert property (rmw_pending |-> dtcm_req && dtcm_we);

  scrub_slot_after_init :
  assert property (!scrub_init_done && scrub_req |-> scrub_gnt);

  // Decode marks a consumer of a DTCM load from the region alone, so the data
  // must enter the M-to-W register in the load's last M cycle
  dtcm_load_final_in_m :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni) m_dtcm_read |-> m_data_ready);

  // ---------------------------------------------------------------------------
  // STORE BUFFER
  // ---------------------------------------------------------------------------
  no_push_when_full :
  assert property (sb_push |-> !sb_full);

  uncorrectable_never_enters :
  assert property (sb_push |-> !w_uncorr);

  commit_only_when_ready :
  assert property (w_commit && w_valid |-> !w_wait);

  drain_only_released :
  assert property (drain_issue |-> drain_released && !drain_was_issued);

  complete_only_issued :
  assert property (complete |-> complete_issued && !complete_done);

  idle_means_empty :
  assert property (stores_idle |-> sb_empty);

  // Entries from head to tail are valid and no other
  logic [15:0] sb_span;

  always_comb begin
    for (int k = 0; k < 16; k++) begin
      sb_span[sb_head+4'(k)] = sb_full || (4'(k) < sb_tail - sb_head);
    end
  end

  sb_contiguous :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni)
      sb_valid == sb_span && (!sb_full || sb_head == sb_tail));

  sb_drain_in_span :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni)
      sb_drain == sb_tail || sb_valid[sb_drain]);

  // A released entry leaves only as the completed head, so a discard keeps it
  for (genvar entry = 0; entry < 16; entry++) begin : g_released
    released_kept :
    assert property (@(posedge clk_i) disable iff (!core_rst_ni)
        sb_released[entry] && !(sb_free_head && sb_head == 4'(entry)) |=> sb_released[entry]);
  end

  // ---------------------------------------------------------------------------
  // COVER
  // ---------------------------------------------------------------------------
  cover_full :
  cover property (sb_full && w_valid && w_wait);
  cover_refusal :
  cover property (x_stall);
  cover_rmw :
  cover property (rmw_pending);
  cover_bus_event :
  cover property (event_o[2].valid && event_o[2].err_class == gs_pkg::ERR_BUS);
  cover_bus_event_in_first_slot :
  cover property (event_o[0].valid && event_o[0].err_class == gs_pkg::ERR_BUS);
  cover_idle_under_quiesce :
  cover property (quiesce_i && stores_idle_o);

  // ---------------------------------------------------------------------------
  // QUIESCE
  // ---------------------------------------------------------------------------
  no_memory_read_under_quiesce :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni) quiesce_i |-> !mem_read_push);
  idle_holds_under_quiesce :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni)
      quiesce_i && stores_idle_o && !release_valid |=> !quiesce_i || stores_idle_o);
  for (genvar slot = 0; slot < gs_pkg::EVENT_SLOTS; slot++) begin : g_slot
    events_are_lsu :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        event_o[slot].valid |-> event_o[slot].unit == gs_pkg::UNIT_LSU);
  end

  // ---------------------------------------------------------------------------
  // READ ORDER
  // ---------------------------------------------------------------------------
  // Words of the AXI writes owed a response, in issue order. A controlled
  // reset leaves the writes owed but forgets their stores, so they are dropped
  // here as well.
  logic [3:0][29:0] owed_word_q;
  logic [3:0]       owed_live_q;
  logic [1:0]       owed_head_q;
  logic [1:0]       owed_tail_q;
  logic             write_meets_read;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_live_q <= '0;
      owed_head_q <= '0;
      owed_tail_q <= '0;
    end else begin
      if (bvalid && bready && (wr_count != '0)) begin
        owed_live_q[owed_head_q] <= 1'b0;
        owed_head_q              <= owed_head_q + 1'b1;
      end
      if (wr_push) begin
        owed_word_q[owed_tail_q] <= drain_word;
        owed_live_q[owed_tail_q] <= 1'b1;
        owed_tail_q              <= owed_tail_q + 1'b1;
      end
      if (!core_rst_ni) owed_live_q <= '0;
    end
  end

  always_comb begin
    write_meets_read = wr_push && (drain_word == rd_word);
    for (int k = 0; k < 4; k++) begin
      if (owed_live_q[k] && (owed_word_q[k] == rd_word)) write_meets_read = 1'b1;
    end
  end

  // The write issued in the same cycle counts, because both requests would
  // reach the bus together
  read_apart_from_write :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni) mem_read_push |-> !write_meets_read);

  no_read_behind_fence :
  assert property (@(posedge clk_i) disable iff (!core_rst_ni) w_fence |-> !rd_push && !dev_issue);

  cover_read_held_by_fence :
  cover property (w_fence && m_read_wanted);
  cover_read_held_by_drain :
  cover property (m_read_wanted && wr_push && (drain_word == m_word));

  // ---------------------------------------------------------------------------
  // DTCM REPORTS
  // ---------------------------------------------------------------------------
  // Every report leaves exactly one cycle after the cycle that finds it,
  // through a controlled reset as well
  reports_leave_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni |=> event_o == $past(found));

  // One upset is one report. A correction still pending was reported by the
  // load that queued it, and a stale copy of the X buffer is not reported.
  logic rmw_corrected;
  logic load_corrected;

  assign rmw_corrected  = found[0].valid && (found[0].err_class == gs_pkg::ERR_CORRECTED);
  assign load_corrected = found[1].valid && (found[1].err_class == gs_pkg::ERR_CORRECTED);

  rmw_report_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rmw_corrected |-> !(fix_pending && fix_pending_addr == rmw_addr));

  one_corrected_report_per_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rmw_corrected && load_corrected && found[0].addr == found[1].addr));

  load_report_from_current_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_corrected && load_from_copy |-> xbuf_valid);

  window_write_clears_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_write && (write_addr == xbuf_addr) |=> !xbuf_valid);

  cover_window_write_over_copy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_write && xbuf_valid && (write_addr == xbuf_addr));

  // ---------------------------------------------------------------------------
  // BUS ERROR QUEUE
  // ---------------------------------------------------------------------------
  bus_queue_never_drops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (int'(bus_queue_count) - int'(bus_queue_popped) + int'(write_error) + int'(read_error)) <= 4);
  bus_queue_drains :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bus_queue_count != '0 |-> bus_queue_popped != '0);
  full_queue_holds_responses :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bus_queue_count == 3'd4 |-> bus_hold && !bready && !rready);
  ready_low_only_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_run && (!bready || !rready) |-> bus_queue_count == 3'd4);
  hold_lasts_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bus_hold |=> !bus_hold);
  only_device_port_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bus_hold |-> !(write_error && read_error));
  cover_write_response_held :
  cover property (bvalid && !bready && bus_hold);
  cover_read_response_held :
  cover property (rvalid && !rready && bus_hold);
  cover_error_while_held :
  cover property (bus_hold && (write_error || read_error));
  cover_read_in_core_reset :
  cover property (rvalid && rready && !core_rst_ni);
  cover_write_in_core_reset :
  cover property (bvalid && bready && !core_rst_ni);

endmodule

bind gs_lsu gs_lsu_checker u_lsu_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .core_rst_ni     (core_rst_ni),
    .awvalid         (axi.awvalid),
    .awready         (axi.awready),
    .wvalid          (axi.wvalid),
    .wready          (axi.wready),
    .arvalid         (axi.arvalid),
    .arready         (axi.arready),
    .bvalid          (axi.bvalid),
    .bready          (axi.bready),
    .rvalid          (axi.rvalid),
    .rready          (axi.rready),
    .awaddr          (axi.awaddr),
    .awsize          (axi.awsize),
    .awcache         (axi.awcache),
    .awprot          (axi.awprot),
    .wdata           (axi.wdata),
    .wstrb           (axi.wstrb),
    .araddr          (axi.araddr),
    .arsize          (axi.arsize),
    .arcache         (axi.arcache),
    .arprot          (axi.arprot),
    .dev_req_valid   (dev.req_valid),
    .dev_req_ready   (dev.req_ready),
    .dev_req_write   (dev.req_write),
    .dev_req_addr    (dev.req_addr),
    .dev_req_wdata   (dev.req_wdata),
    .dev_req_strb    (dev.req_strb),
    .dtcm_req        (dtcm.req),
    .dtcm_we         (dtcm.we),
    .scrub_req       (scrub.req),
    .scrub_gnt       (scrub.gnt),
    .scrub_init_done (scrub.init_done),
    .load_req        (load_req),
    .load_gnt        (load_gnt),
    .x_stall         (lsu.x_stall),
    .m_dtcm_read     (m_valid && m_load && (m_region == REGION_DTCM)),
    .m_data_ready    (lsu.m_data_ready),
    .sb_push         (sb_push),
    .sb_full         (sb_full),
    .sb_empty        (u_bus.sb_empty),
    .sb_device       (sb_device),
    .w_uncorr        (w_q.uncorr),
    .w_valid         (w_q.valid),
    .w_commit        (lsu.w_commit),
    .w_wait          (lsu.w_wait),
    .drain_issue     (u_bus.drain_issue),
    .drain_released  (u_bus.u_store_buffer.entry_q[u_bus.drain_slot].released),
    .drain_was_issued(u_bus.u_store_buffer.entry_q[u_bus.drain_slot].issued),
    .complete        (u_bus.complete),
    .complete_issued (u_bus.u_store_buffer.entry_q[u_bus.complete_slot].issued),
    .complete_done   (u_bus.u_store_buffer.entry_q[u_bus.complete_slot].done),
    .dev_issue       (dev_issue),
    .dev_pending     (dev_q.pending),
    .rd_push         (rd_push),
    .rd_device       (rd_device),
    .rd_free         (rd_free),
    .wr_push         (u_bus.wr_push),
    .wr_free         (u_bus.wr_free),
    .dev_push        (u_bus.dev_push),
    .dev_free        (dev_free),
    .dev_busy        (dev_busy),
    .rd_device_busy  (rd_device_busy),
    .sb_device_busy  (sb_device_busy),
    .stores_idle     (lsu.stores_idle),
    .rmw_pending     (u_dtcm.rmw_q.valid),
    .quiesce_i       (quiesce_i),
    .stores_idle_o   (stores_idle_o),
    .release_valid   (ckpt.release_valid),
    .mem_read_push   (w_ar_fire || m_ar_fire),
    .rd_word         (rd_addr[31:2]),
    .drain_word      (u_bus.drain_addr[31:2]),
    .w_fence         (lsu.w_fence),
    .m_read_wanted   (m_axi_need && !m_cur.ar_issued),
    .m_word          (m_addr[31:2]),
    .bus_queue_count (u_bus.u_report.ptrs_q.count),
    .bus_queue_popped(u_bus.u_report.popped),
    .write_error     (u_bus.write_error),
    .read_error      (u_bus.read_error),
    .bus_hold        (u_bus.bus_hold),
    .axi_run         (u_bus.u_axi_master.run_q),
    .event_o         (event_o),
    .found           (u_bus.u_report.found),
    .wr_count        (u_bus.u_axi_master.wr_ptrs_q.count),
    .rd_count        (u_bus.u_axi_master.rd_ptrs_q.count),
    .dev_rsp_valid   (dev.rsp_valid),
    .dev_owed        (u_bus.u_dev_master.state_q.owed),
    .sb_valid        (u_bus.u_store_buffer.valid_vec),
    .sb_released     (u_bus.u_store_buffer.released_vec),
    .sb_head         (u_bus.u_store_buffer.ptrs_q.head),
    .sb_tail         (u_bus.u_store_buffer.ptrs_q.tail),
    .sb_drain        (u_bus.u_store_buffer.ptrs_q.drain),
    .sb_free_head    (u_bus.u_store_buffer.free_head),
    .mem_ret         (mem_ret),
    .w_read_owed     (w_q.valid && w_q.ar_issued && !w_q.axi_back),
    .m_read_owed     (m_valid && m_cur.ar_issued && !m_cur.axi_back),
    .dev_ret         (dev_ret),
    .dev_returned    (dev_q.returned),
    .fix_pending     (fix_pending),
    .fix_pending_addr(fix_pending_addr),
    .rmw_addr        (rmw_addr),
    .load_from_copy  (!m_port),
    .xbuf_valid      (held_valid),
    .xbuf_addr       (u_access.xbuf_q.addr),
    .window_write    (dtcm_window_write),
    .write_addr      (dtcm_write_addr),
    .m_load_valid    (m_valid && m_load),
    .m_load_data     (lsu.m_load_data),
    .m_result_word   (m_cur.word),
    .m_sign_lane     (m_sign_lane),
    .m_select        (m_select),
    .m_extend        (m_extend)
);
`endif
