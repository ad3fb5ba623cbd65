// Sixteen-entry store buffer held until interval release, with load forwarding.
module gs_store_buffer #(
    parameter int unsigned DEPTH = gs_pkg::SB_DEPTH
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     push_i,
    input  gs_pkg::word_t            push_addr_i,
    input  gs_pkg::mem_size_e        push_size_i,
    input  logic              [ 3:0] push_strb_i,
    input  gs_pkg::word_t            push_data_i,
    input  gs_pkg::region_e          push_region_i,
    input  gs_pkg::priv_e            push_priv_i,
    input  gs_pkg::seq_t             push_seq_i,
    input  logic                     release_i,
    input  gs_pkg::seq_t             release_seq_i,
    input  logic                     discard_i,
    output logic                     full_o,
    output logic                     empty_o,
    output logic                     released_o,        // a released store is held
    output logic                     device_o,          // a device store is held
    output logic                     device_busy_o,     // a device store is on the bus
    input  logic              [29:0] fwd_word_i,
    output logic              [ 3:0] fwd_mask_o,
    output gs_pkg::word_t            fwd_data_o,
    output logic                     fwd_inflight_o,    // fwd_word_i owed a released write
    input  logic              [29:0] probe_word_i,
    output logic                     probe_inflight_o,
    input  logic                     device_busy_i,     // device load outstanding
    output logic                     drain_valid_o,
    output logic              [ 3:0] drain_slot_o,
    output gs_pkg::word_t            drain_addr_o,
    output gs_pkg::mem_size_e        drain_size_o,
    output logic              [ 3:0] drain_strb_o,
    output gs_pkg::word_t            drain_data_o,
    output gs_pkg::region_e          drain_region_o,
    output gs_pkg::priv_e            drain_priv_o,
    input  logic                     drain_issue_i,
    input  logic                     drain_done_i,      // completed in the issue cycle
    input  logic                     complete_i,
    input  logic              [ 3:0] complete_slot_i,
    output gs_pkg::word_t            complete_addr_o,
    output logic                     tmr_err_o
);
  import gs_pkg::*;

  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef logic [PTR_W-1:0] ptr_t;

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
  } entry_t;

  typedef struct packed {
    ptr_t head;
    ptr_t tail;
    ptr_t drain;
  } ptrs_t;

  entry_t [DEPTH-1:0] entry_q;
  entry_t [DEPTH-1:0] entry_d;
  ptrs_t              ptrs_q;
  ptrs_t              ptrs_d;
  logic   [DEPTH-1:0] entry_err;
  logic               ptrs_err;

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  logic   [DEPTH-1:0] valid_vec;
  logic   [DEPTH-1:0] released_vec;
  logic   [DEPTH-1:0] device_vec;
  logic   [DEPTH-1:0] device_busy_vec;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      valid_vec[i]       = entry_q[i].valid;
      released_vec[i]    = entry_q[i].valid && entry_q[i].released;
      device_vec[i]      = entry_q[i].valid && region_is_device(entry_q[i].region);
      device_busy_vec[i] = device_vec[i] && entry_q[i].issued && !entry_q[i].done;
    end
  end

  assign full_o        = &valid_vec;
  assign empty_o       = !(|valid_vec);
  assign released_o    = |released_vec;
  assign device_o      = |device_vec;
  assign device_busy_o = |device_busy_vec;

  // ---------------------------------------------------------------------------
  // FORWARDING
  // ---------------------------------------------------------------------------
  // Each lane takes the youngest matching entry. Matches are rotated so that
  // bit 0 is the head, then the highest set bit is the youngest.
  function automatic logic [DEPTH-1:0] rotate_from(input logic [DEPTH-1:0] vec, input ptr_t start);
    logic [DEPTH-1:0] rotated;
    for (int k = 0; k < DEPTH; k++) rotated[k] = vec[start+ptr_t'(k)];
    return rotated;
  endfunction

  function automatic ptr_t youngest(input logic [DEPTH-1:0] age_vec);
    ptr_t found;
    found = '0;
    for (int k = 0; k < DEPTH; k++) begin
      if (age_vec[k]) found = ptr_t'(k);
    end
    return found;
  endfunction

  logic [DEPTH-1:0] word_match;
  logic [DEPTH-1:0] inflight_match;
  logic [DEPTH-1:0] probe_match;

  // A store counts from its release rather than its issue, so that a read is
  // never decided in the cycle that drains the write. Both flags then come
  // from registers alone.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      word_match[i] = entry_q[i].valid && (entry_q[i].addr[31:2] == fwd_word_i);
      inflight_match[i] = word_match[i] && entry_q[i].released && !entry_q[i].done;
      probe_match[i]    = entry_q[i].valid && entry_q[i].released && !entry_q[i].done
          && (entry_q[i].addr[31:2] == probe_word_i);
    end
  end

  assign fwd_inflight_o   = |inflight_match;
  assign probe_inflight_o = |probe_match;

  always_comb begin
    logic [DEPTH-1:0] lane_match;
    logic [DEPTH-1:0] lane_age;
    ptr_t             slot;
    for (int lane = 0; lane < 4; lane++) begin
      for (int i = 0; i < DEPTH; i++) begin
        lane_match[i] = word_match[i] && entry_q[i].strb[lane];
      end
      lane_age = rotate_from(lane_match, ptrs_q.head);
      slot = ptrs_q.head + youngest(lane_age);
      fwd_mask_o[lane] = |lane_match;
      fwd_data_o[lane*8+:8] = entry_q[slot].data[lane*8+:8];
    end
  end

  // ---------------------------------------------------------------------------
  // DRAIN CANDIDATE
  // ---------------------------------------------------------------------------
  logic drain_ordered;
  ptr_t drain_ptr;

  assign drain_ptr = ptrs_q.drain;

  // A device store waits until every older store has left the buffer. Nothing
  // drains while a device access is on the bus.
  assign drain_ordered = !device_busy_i && !device_busy_o && (!region_is_device(
      entry_q[drain_ptr].region
  ) || (drain_ptr == ptrs_q.head));

  assign drain_valid_o  = entry_q[drain_ptr].valid && entry_q[drain_ptr].released
      && !entry_q[drain_ptr].issued && drain_ordered;
  assign drain_slot_o = drain_ptr;
  assign drain_addr_o = entry_q[drain_ptr].addr;
  assign drain_size_o = entry_q[drain_ptr].size;
  assign drain_strb_o = entry_q[drain_ptr].strb;
  assign drain_data_o = entry_q[drain_ptr].data;
  assign drain_region_o = entry_q[drain_ptr].region;
  assign drain_priv_o = entry_q[drain_ptr].priv;

  assign complete_addr_o = entry_q[complete_slot_i].addr;

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------
  logic free_head;

  assign free_head = entry_q[ptrs_q.head].valid && entry_q[ptrs_q.head].done;

  always_comb begin
    logic [PTR_W:0] kept;
    entry_d = entry_q;
    ptrs_d  = ptrs_q;
    kept    = '0;

    // Release and completion
    for (int i = 0; i < DEPTH; i++) begin
      if (release_i && entry_q[i].valid && (entry_q[i].seq == release_seq_i)) begin
        entry_d[i].released = 1'b1;
      end
      if (complete_i && (complete_slot_i == ptr_t'(i))) entry_d[i].done = 1'b1;
    end

    // Drain issue
    if (drain_issue_i) begin
      entry_d[ptrs_q.drain].issued = 1'b1;
      entry_d[ptrs_q.drain].done   = drain_done_i;
      ptrs_d.drain                 = ptrs_q.drain + 1'b1;
    end

    // Head retires
    if (free_head) begin
      entry_d[ptrs_q.head].valid = 1'b0;
      ptrs_d.head                = ptrs_q.head + 1'b1;
    end

    // Discard keeps exactly the released prefix, which includes an interval
    // released in the same cycle. A store pushed in that cycle is dropped.
    if (discard_i) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (!entry_d[i].released) entry_d[i].valid = 1'b0;
        kept += (PTR_W + 1)'(entry_d[i].valid);
      end
      ptrs_d.tail = ptrs_d.head + ptr_t'(kept);
    end else if (push_i) begin
      entry_d[ptrs_q.tail].valid    = 1'b1;
      entry_d[ptrs_q.tail].released = 1'b0;
      entry_d[ptrs_q.tail].issued   = 1'b0;
      entry_d[ptrs_q.tail].done     = 1'b0;
      entry_d[ptrs_q.tail].seq      = push_seq_i;
      entry_d[ptrs_q.tail].addr     = push_addr_i;
      entry_d[ptrs_q.tail].size     = push_size_i;
      entry_d[ptrs_q.tail].strb     = push_strb_i;
      entry_d[ptrs_q.tail].data     = push_data_i;
      entry_d[ptrs_q.tail].region   = push_region_i;
      entry_d[ptrs_q.tail].priv     = push_priv_i;
      ptrs_d.tail                   = ptrs_q.tail + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    gs_tmr_reg #(
        .WIDTH($bits(entry_t))
    ) u_entry_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (1'b1),
        .d_i   (entry_d[i]),
        .q_o   (entry_q[i]),
        .err_o (entry_err[i])
    );
  end

  gs_tmr_reg #(
      .WIDTH($bits(ptrs_t))
  ) u_ptrs_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (ptrs_d),
      .q_o   (ptrs_q),
      .err_o (ptrs_err)
  );

  assign tmr_err_o = |entry_err || ptrs_err;

endmodule
