// Formal harness of the store buffer against a reference queue of its stores.
module gs_store_buffer_fv #(
    parameter int unsigned DEPTH = 4
) (
    input logic        clk_i,
    input logic        rst_ni,           // controlled reset
    input logic        push_i,
    input logic [ 3:0] push_offset_i,    // word and byte within a 16-byte window
    input logic [ 1:0] push_size_i,
    input logic [ 3:0] push_strb_i,
    input logic [ 7:0] push_bits_i,      // two bits on each lane
    input logic [ 2:0] push_region_i,
    input logic [ 1:0] push_priv_i,
    input logic        close_i,          // open interval closes
    input logic        release_i,
    input logic        discard_i,
    input logic        forget_closed_i,  // rollback also drops closed intervals
    input logic [29:0] fwd_word_i,
    input logic [29:0] probe_word_i,
    input logic        device_busy_i,
    input logic        drain_issue_i,
    input logic        drain_done_i,
    input logic        complete_i,
    input logic [ 3:0] complete_slot_i
);
  import gs_pkg::*;

  // Addresses and data are narrowed to what tells stores apart: four words
  // and two bits per lane
  word_t push_addr;
  word_t push_data;

  assign push_addr = {28'h4000_000, push_offset_i};
  assign push_data = {
    6'd0, push_bits_i[7:6], 6'd0, push_bits_i[5:4], 6'd0, push_bits_i[3:2], 6'd0, push_bits_i[1:0]
  };

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned INDEX_W = $clog2(DEPTH);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    count_t     interval;
    word_t      addr;
    mem_size_e  size;
    logic [3:0] strb;
    word_t      data;
    region_e    region;
    priv_e      priv;
    logic       released;
    logic       done;
    logic [3:0] slot;
  } store_t;

  typedef struct packed {
    logic       valid;
    logic       released;
    logic       issued;
    logic       done;
    seq_t       seq;
    word_t      addr;
    mem_size_e  size;
    logic [3:0] strb;
    word_t      data;
    region_e    region;
    priv_e      priv;
  } entry_view_t;

  // ---------------------------------------------------------------------------
  // UNIT UNDER PROOF
  // ---------------------------------------------------------------------------
  logic            full;
  logic            empty;
  logic            released;
  logic            device;
  logic            device_busy;
  logic      [3:0] fwd_mask;
  word_t           fwd_data;
  logic            fwd_inflight;
  logic            probe_inflight;
  logic            drain_valid;
  logic      [3:0] drain_slot;
  word_t           drain_addr;
  mem_size_e       drain_size;
  logic      [3:0] drain_strb;
  word_t           drain_data;
  region_e         drain_region;
  priv_e           drain_priv;
  word_t           complete_addr;
  logic            tmr_err;
  count_t          open_interval;
  count_t          released_upto;

  gs_store_buffer #(
      .DEPTH(DEPTH)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_i          (push_i),
      .push_addr_i     (push_addr),
      .push_size_i     (mem_size_e'(push_size_i)),
      .push_strb_i     (push_strb_i),
      .push_data_i     (push_data),
      .push_region_i   (region_e'(push_region_i)),
      .push_priv_i     (priv_e'(push_priv_i)),
      .push_seq_i      (open_interval[SEQ_W-1:0]),
      .release_i       (release_i),
      .release_seq_i   (released_upto[SEQ_W-1:0]),
      .discard_i       (discard_i),
      .full_o          (full),
      .empty_o         (empty),
      .released_o      (released),
      .device_o        (device),
      .device_busy_o   (device_busy),
      .fwd_word_i      (fwd_word_i),
      .fwd_mask_o      (fwd_mask),
      .fwd_data_o      (fwd_data),
      .fwd_inflight_o  (fwd_inflight),
      .probe_word_i    (probe_word_i),
      .probe_inflight_o(probe_inflight),
      .device_busy_i   (device_busy_i),
      .drain_valid_o   (drain_valid),
      .drain_slot_o    (drain_slot),
      .drain_addr_o    (drain_addr),
      .drain_size_o    (drain_size),
      .drain_strb_o    (drain_strb),
      .drain_data_o    (drain_data),
      .drain_region_o  (drain_region),
      .drain_priv_o    (drain_priv),
      .drain_issue_i   (drain_issue_i),
      .drain_done_i    (drain_done_i),
      .complete_i      (complete_i),
      .complete_slot_i (complete_slot_i),
      .complete_addr_o (complete_addr),
      .tmr_err_o       (tmr_err)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE QUEUE
  // ---------------------------------------------------------------------------
  // Stores in program order from ref_head. The first ref_issued have been
  // handed to the bus. Intervals carry a wide number so that the model
  // itself cannot alias.
  store_t [DEPTH-1:0] ref_q;
  index_t             ref_head;
  logic   [INDEX_W:0] ref_count;
  logic   [INDEX_W:0] ref_issued;
  logic   [DEPTH-1:0] slot_owed;
  logic               started_q = 1'b0;

  // Accounting
  count_t             pushed;
  count_t             retired;
  count_t             discarded;
  count_t             reset_dropped;
  count_t             released_total;  // entries released by the checkpoint
  count_t             drained_total;  // entries issued to the bus
  count_t             released_dropped;  // released entries dropped by a controlled reset
  count_t             issued_dropped;
  logic   [INDEX_W:0] newly_released;
  logic   [INDEX_W:0] held_released;
  logic   [INDEX_W:0] held_issued;

  function automatic index_t at(input logic [INDEX_W:0] offset);
    return ref_head + index_t'(offset);
  endfunction

  // EXPECTED OUTPUTS
  logic   [INDEX_W:0] exp_released_count;
  logic               exp_device;
  logic               exp_device_busy;
  logic   [      3:0] exp_fwd_mask;
  word_t              exp_fwd_data;
  logic               exp_fwd_inflight;
  logic               exp_probe_inflight;
  logic               exp_drain_valid;
  store_t             next_drain;
  word_t              exp_complete_addr;
  logic               complete_known;

  always_comb begin
    store_t entry;
    exp_released_count = '0;
    exp_device         = 1'b0;
    exp_device_busy    = 1'b0;
    exp_fwd_mask       = '0;
    exp_fwd_data       = '0;
    exp_fwd_inflight   = 1'b0;
    exp_probe_inflight = 1'b0;
    exp_complete_addr  = '0;
    complete_known     = 1'b0;
    for (int k = 0; k < DEPTH; k++) begin
      entry = ref_q[at((INDEX_W+1)'(k))];
      if ((INDEX_W + 1)'(k) < ref_count) begin
        if (entry.released) exp_released_count++;
        if (region_is_device(entry.region)) exp_device = 1'b1;
        if (region_is_device(entry.region) && ((INDEX_W + 1)'(k) < ref_issued) && !entry.done)
          exp_device_busy = 1'b1;
        if (entry.addr[31:2] == fwd_word_i) begin
          for (int lane = 0; lane < 4; lane++) begin
            if (entry.strb[lane]) begin
              exp_fwd_mask[lane]      = 1'b1;
              exp_fwd_data[lane*8+:8] = entry.data[lane*8+:8];
            end
          end
          if (entry.released && !entry.done) exp_fwd_inflight = 1'b1;
        end
        if ((entry.addr[31:2] == probe_word_i) && entry.released && !entry.done)
          exp_probe_inflight = 1'b1;
        if (((INDEX_W + 1)'(k) < ref_issued) && !entry.done && (entry.slot == complete_slot_i)) begin
          exp_complete_addr = entry.addr;
          complete_known    = 1'b1;
        end
      end
    end
    next_drain = ref_q[at(ref_issued)];
    exp_drain_valid = (ref_issued < ref_count) && next_drain.released
        && !device_busy_i && !exp_device_busy
        && (!region_is_device(next_drain.region) || (ref_issued == '0));
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  // The first cycle is a reset cycle. Stores wait while the buffer is full,
  // and the checkpoint releases the oldest closed interval, never more than
  // fifteen intervals apart so that four-bit sequence numbers do not alias.
  // The bus issues only the offered drain and completes only a store it owes.
  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (push_size_i <= 2'd2);
    assume (push_region_i inside {3'd2, 3'd3, 3'd4, 3'd5});
    assume (push_priv_i inside {2'b00, 2'b11});
`ifndef PUSH_WHEN_FULL
    assume (!push_i || !full);
`endif
    assume (!close_i || (count_t'(open_interval + 1'b1 - released_upto) < count_t'(1 << SEQ_W)));
    assume (!release_i || (released_upto != open_interval));
    assume (!drain_issue_i || drain_valid);
    assume (!drain_done_i || drain_issue_i);
    assume (!complete_i || ((complete_slot_i < 4'(DEPTH)) && slot_owed[complete_slot_i[INDEX_W-1:0]]));
  end

  // ---------------------------------------------------------------------------
  // REFERENCE UPDATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    logic   [INDEX_W:0] count;
    logic   [INDEX_W:0] kept;
    count_t             released_next;
    store_t             entry;

    started_q <= 1'b1;
    if (!rst_ni) begin
      reset_dropped    <= started_q ? reset_dropped + count_t'(ref_count) + count_t'(push_i) : '0;
      released_dropped <= started_q ? released_dropped + count_t'(held_released) : '0;
      issued_dropped   <= started_q ? issued_dropped + count_t'(held_issued) : '0;
      released_total   <= started_q ? released_total : '0;
      drained_total    <= started_q ? drained_total : '0;
      pushed           <= started_q ? pushed + count_t'(push_i) : '0;
      if (!started_q) begin
        retired       <= '0;
        discarded     <= '0;
        open_interval <= 8'd1;
      end
      released_upto <= started_q ? open_interval : 8'd1;
      ref_head      <= '0;
      ref_count     <= '0;
      ref_issued    <= '0;
      slot_owed     <= '0;
    end else begin
      count = ref_count;

      // Completion and drain
      if (complete_i) begin
        slot_owed[complete_slot_i[INDEX_W-1:0]] <= 1'b0;
        for (int k = 0; k < DEPTH; k++) begin
          if (((INDEX_W + 1)'(k) < ref_issued) && (ref_q[at(
                  (INDEX_W+1)'(k)
              )].slot == complete_slot_i))
            ref_q[at((INDEX_W+1)'(k))].done <= 1'b1;
        end
      end
      if (drain_issue_i) begin
        ref_q[at(ref_issued)].done <= drain_done_i;
        ref_q[at(ref_issued)].slot <= drain_slot;
        if (!drain_done_i) slot_owed[drain_slot[INDEX_W-1:0]] <= 1'b1;
      end

      // Oldest completed store retires
      if ((count != '0) && ref_q[ref_head].done) begin
        ref_head <= ref_head + 1'b1;
        count = count - 1'b1;
        retired <= retired + 1'b1;
        ref_issued <= ref_issued - 1'b1 + (INDEX_W + 1)'(drain_issue_i);
      end else begin
        ref_issued <= ref_issued + (INDEX_W + 1)'(drain_issue_i);
      end

      released_total <= released_total + count_t'(newly_released);
      drained_total  <= drained_total + count_t'(drain_issue_i);

      // Checkpoint
      if (release_i) begin
        for (int k = 0; k < DEPTH; k++) begin
          if (ref_q[k].interval == released_upto) ref_q[k].released <= 1'b1;
        end
      end
      released_next = released_upto + count_t'(release_i);
      if (discard_i && forget_closed_i) released_next = open_interval;
      released_upto <= released_next;
      open_interval <= open_interval + count_t'(close_i);

      // Rollback keeps the released prefix and drops the rest with the push
      pushed <= pushed + count_t'(push_i);
      if (discard_i) begin
        kept = '0;
        for (int k = 0; k < DEPTH; k++) begin
          entry = ref_q[at((INDEX_W+1)'(k)+ref_count-count)];
          if (((INDEX_W + 1)'(k) < count)
              && (entry.released || (release_i && (entry.interval == released_upto))))
            kept = (INDEX_W + 1)'(k + 1);
        end
        discarded <= discarded + count_t'(count) - count_t'(kept) + count_t'(push_i);
        count = kept;
      end else if (push_i) begin
        entry.interval = open_interval;
        entry.addr     = push_addr;
        entry.size     = mem_size_e'(push_size_i);
        entry.strb     = push_strb_i;
        entry.data     = push_data;
        entry.region   = region_e'(push_region_i);
        entry.priv     = priv_e'(push_priv_i);
        entry.released = 1'b0;
        entry.done     = 1'b0;
        entry.slot     = '0;
        ref_q[at(ref_count)] <= entry;
        count = count + 1'b1;
      end
      ref_count <= count;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic [INDEX_W:0] occupancy;

  always_comb begin
    occupancy = '0;
    held_released = '0;
    held_issued = '0;
    newly_released = '0;
    for (int i = 0; i < DEPTH; i++) begin
      occupancy += (INDEX_W + 1)'(dut.valid_vec[i]);
      held_released += (INDEX_W + 1)'(dut.released_vec[i]);
      held_issued += (INDEX_W + 1)'(dut.valid_vec[i] && dut.entry_q[i].issued);
      if (((INDEX_W + 1)'(i) < ref_count) && release_i && !ref_q[at(
              (INDEX_W+1)'(i)
          )].released && (ref_q[at(
              (INDEX_W+1)'(i)
          )].interval == released_upto))
        newly_released++;
    end
  end

  always_comb begin
    if (started_q) begin
      // A store leaves only once its interval has committed
      no_early_drain : assert (!drain_valid || next_drain.released);

      // The offered store is the oldest one not yet issued
      drain_in_order : assert (drain_valid == exp_drain_valid);
      drain_payload :
      assert (!drain_valid || ((drain_addr == next_drain.addr)
          && (drain_size == next_drain.size) && (drain_strb == next_drain.strb)
          && (drain_data == next_drain.data) && (drain_region == next_drain.region)
          && (drain_priv == next_drain.priv)));

      // Nothing lost or duplicated
      occupancy_matches : assert (occupancy == ref_count);
      released_accounting :
      assert (released_total == retired + count_t'(held_released) + released_dropped);
      drained_accounting :
      assert (drained_total == retired + count_t'(held_issued) + issued_dropped);
      accounting :
      assert (count_t'(pushed) == discarded + reset_dropped + retired + count_t'(ref_count));
      full_matches : assert (full == (ref_count == (INDEX_W + 1)'(DEPTH)));
      empty_matches : assert (empty == (ref_count == '0));
      released_matches : assert (released == (exp_released_count != '0));
      device_matches : assert ((device == exp_device) && (device_busy == exp_device_busy));

      // Contents seen by loads
      forward_mask : assert (fwd_mask == exp_fwd_mask);
      forward_data : assert (((fwd_data ^ exp_fwd_data) & lane_bits(exp_fwd_mask)) == '0);
      forward_inflight :
      assert ((fwd_inflight == exp_fwd_inflight) && (probe_inflight == exp_probe_inflight));
      complete_address :
      assert (!complete_i || (complete_known && (complete_addr == exp_complete_addr)));
    end
  end

  // ---------------------------------------------------------------------------
  // STRUCTURE
  // ---------------------------------------------------------------------------
  // The buffer holds the reference queue slot for slot from its head, which
  // makes the properties above inductive.
  count_t window;

  assign window = open_interval - released_upto;

  always_comb begin
    if (started_q) begin
      window_bound : assert (window < count_t'(1 << SEQ_W));
      issued_bound : assert ((ref_issued <= ref_count) && (ref_count <= (INDEX_W + 1)'(DEPTH)));
      tail_matches : assert (dut.ptrs_q.tail == dut.ptrs_q.head + INDEX_W'(ref_count));
      drain_matches : assert (dut.ptrs_q.drain == dut.ptrs_q.head + INDEX_W'(ref_issued));
    end
  end

  for (genvar k = 0; k < DEPTH; k++) begin : g_slot
    localparam logic [INDEX_W:0] OFFSET = (INDEX_W + 1)'(k);
    store_t      entry;
    store_t      older;
    index_t      slot;
    entry_view_t held;

    assign entry = ref_q[at(OFFSET)];
    assign older = ref_q[at(OFFSET-1'b1)];
    assign slot  = dut.ptrs_q.head + index_t'(k);
    assign held  = dut.entry_q[slot];

    always_comb begin
      if (started_q) begin
        if (OFFSET < ref_count) begin
          slot_matches :
          assert (held.valid && (held.addr == entry.addr)
              && (held.size == entry.size) && (held.strb == entry.strb)
              && (held.data == entry.data) && (held.region == entry.region)
              && (held.priv == entry.priv) && (held.seq == entry.interval[SEQ_W-1:0])
              && (held.released == entry.released) && (held.issued == (OFFSET < ref_issued)));
          slot_done : assert ((held.done == entry.done) && (!entry.done || (OFFSET < ref_issued)));
          slot_owed_matches : assert (slot_owed[slot] == ((OFFSET < ref_issued) && !entry.done));
          slot_recorded : assert (!slot_owed[slot] || (entry.slot == 4'(slot)));
          issued_released : assert (!(OFFSET < ref_issued) || entry.released);
          unreleased_in_window :
          assert (entry.released || (count_t'(entry.interval - released_upto) <= window));
          released_ordered : assert (!entry.released || (k == 0) || older.released);
          interval_ordered :
          assert ((k == 0) || older.released
              || (count_t'(older.interval - released_upto) <= count_t'(entry.interval - released_upto)));
        end else begin
          slot_empty : assert (!held.valid && !slot_owed[slot]);
        end
      end
    end
  end

  function automatic word_t lane_bits(input logic [3:0] mask);
    return {{8{mask[3]}}, {8{mask[2]}}, {8{mask[1]}}, {8{mask[0]}}};
  endfunction

endmodule
