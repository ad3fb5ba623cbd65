// Assertions on the store buffer against a reference queue, bound into gs_store_buffer.
`ifndef SYNTHESIS
module gs_store_buffer_checker #(
    parameter int unsigned DEPTH = 16
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  push_i,
    input gs_pkg::word_t         push_addr_i,
    input logic            [3:0] push_strb_i,
    input gs_pkg::word_t         push_data_i,
    input gs_pkg::region_e       push_region_i,
    input gs_pkg::seq_t          push_seq_i,
    input logic                  release_i,
    input gs_pkg::seq_t          release_seq_i,
    input logic                  discard_i,
    input logic                  full_o,
    input logic                  empty_o,
    input logic                  released_o,
    input logic                  device_busy_i,
    input logic                  drain_valid_o,
    input logic            [3:0] drain_slot_o,
    input gs_pkg::word_t         drain_addr_o,
    input logic            [3:0] drain_strb_o,
    input gs_pkg::word_t         drain_data_o,
    input logic                  drain_issue_i,
    input logic                  drain_done_i,
    input logic                  complete_i,
    input logic            [3:0] complete_slot_i,
    input logic            [4:0] occupancy,
    input logic            [4:0] released_count,
    input logic            [3:0] drain_span,
    input logic                  head_issued
);
  import gs_pkg::*;

  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = 16;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [INDEX_W:0] level_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    seq_t       seq;
    word_t      addr;
    logic [3:0] strb;
    word_t      data;
    region_e    region;
    logic       released;
    logic       done;
    logic [3:0] slot;
  } store_t;

  default clocking cb @(posedge clk_i);
  endclocking

  // ---------------------------------------------------------------------------
  // REFERENCE QUEUE
  // ---------------------------------------------------------------------------
  store_t  [DEPTH-1:0] ref_q;
  index_t              ref_head;
  level_t              ref_count;
  level_t              ref_issued;
  count_t              pushed;
  count_t              retired;
  count_t              discarded;
  count_t              released_total;
  count_t              drained_total;
  level_t              newly_released;
  logic                device_on_bus;
  logic                released_held;
  logic                next_released;
  word_t               next_addr;
  logic    [      3:0] next_strb;
  word_t               next_data;
  region_e             next_region;
  logic                expect_drain;

  function automatic index_t at(input level_t offset);
    return index_t'(level_t'(ref_head) + offset);
  endfunction

  logic [DEPTH-1:0] held_released;
  logic [DEPTH-1:0] held_device;

  for (genvar k = 0; k < DEPTH; k++) begin : g_held
    localparam level_t OFFSET = level_t'(k);
    assign held_released[k] = (OFFSET < ref_count) && ref_q[at(OFFSET)].released;
    assign held_device[k] = (OFFSET < ref_issued) && !ref_q[at(
        OFFSET
    )].done && region_is_device(
        ref_q[at(OFFSET)].region
    );
  end

  always_comb begin
    newly_released = '0;
    for (int k = 0; k < DEPTH; k++) begin
      if ((level_t'(k) < ref_count) && release_i && !ref_q[at(
              level_t'(k)
          )].released && (ref_q[at(
              level_t'(k)
          )].seq == release_seq_i))
        newly_released++;
    end
  end

  assign released_held = |held_released;
  assign device_on_bus = |held_device;
  assign next_released = ref_q[at(ref_issued)].released;
  assign next_addr = ref_q[at(ref_issued)].addr;
  assign next_strb = ref_q[at(ref_issued)].strb;
  assign next_data = ref_q[at(ref_issued)].data;
  assign next_region = ref_q[at(ref_issued)].region;
  assign expect_drain  = (ref_issued < ref_count) && next_released && !device_busy_i
      && !device_on_bus && (!region_is_device(
      next_region
  ) || (ref_issued == '0));

  always_ff @(posedge clk_i) begin
    level_t count;
    level_t kept;
    store_t entry;
    if (!rst_ni) begin
      ref_head       <= '0;
      ref_count      <= '0;
      ref_issued     <= '0;
      pushed         <= '0;
      retired        <= '0;
      discarded      <= '0;
      released_total <= '0;
      drained_total  <= '0;
    end else begin
      count = ref_count;

      // Completion, drain and release
      for (int k = 0; k < DEPTH; k++) begin
        if (complete_i && (level_t'(k) < ref_issued) && (ref_q[at(
                level_t'(k)
            )].slot == complete_slot_i))
          ref_q[at(level_t'(k))].done <= 1'b1;
        if (release_i && (ref_q[k].seq == release_seq_i)) ref_q[k].released <= 1'b1;
      end
      if (drain_issue_i) begin
        ref_q[at(ref_issued)].done <= drain_done_i;
        ref_q[at(ref_issued)].slot <= drain_slot_o;
      end

      released_total <= released_total + count_t'(newly_released);
      drained_total  <= drained_total + count_t'(drain_issue_i);

      // Retire the completed head
      if ((count != '0) && ref_q[ref_head].done) begin
        ref_head <= ref_head + 1'b1;
        count = count - 1'b1;
        retired    <= retired + 1'b1;
        ref_issued <= ref_issued - 1'b1 + level_t'(drain_issue_i);
      end else begin
        ref_issued <= ref_issued + level_t'(drain_issue_i);
      end

      // Rollback keeps the released prefix
      pushed <= pushed + count_t'(push_i);
      if (discard_i) begin
        kept = '0;
        for (int k = 0; k < DEPTH; k++) begin
          entry = ref_q[at(level_t'(k)+ref_count-count)];
          if ((level_t'(k) < count) && (entry.released || (release_i && (entry.seq == release_seq_i))))
            kept = level_t'(k + 1);
        end
        discarded <= discarded + count_t'(count) - count_t'(kept) + count_t'(push_i);
        count = kept;
      end else if (push_i) begin
        entry.seq      = push_seq_i;
        entry.addr     = push_addr_i;
        entry.strb     = push_strb_i;
        entry.data     = push_data_i;
        entry.region   = push_region_i;
        entry.released = 1'b0;
        entry.done     = 1'b0;
        entry.slot     = '0;
        ref_q[at(ref_count)] <= entry;
        count = count + 1'b1;
      end
      ref_count <= count;
    end
  end

  default disable iff (!rst_ni);

  // ---------------------------------------------------------------------------
  // ORDER AND RELEASE
  // ---------------------------------------------------------------------------
  no_early_drain :
  assert property (drain_valid_o |-> next_released);

  drain_when_due :
  assert property (drain_valid_o == expect_drain);

  drain_in_program_order :
  assert property (drain_valid_o |-> drain_addr_o == next_addr && drain_strb_o == next_strb
      && drain_data_o == next_data);

  // ---------------------------------------------------------------------------
  // ACCOUNTING
  // ---------------------------------------------------------------------------
  // Stores in equal stores retired, discarded by a rollback or still held
  nothing_lost_or_duplicated :
  assert property (pushed == retired + discarded + count_t'(ref_count)
      && occupancy == 5'(ref_count));

  // Issued entries run from the head to the drain pointer, all of them when
  // the pointers meet on an issued head
  level_t issued_count;

  assign issued_count = ((drain_span[INDEX_W-1:0] == '0) && head_issued) ? level_t'(DEPTH)
      : level_t'(drain_span[INDEX_W-1:0]);

  released_and_drained_accounted :
  assert property (released_total == retired + count_t'(released_count)
      && drained_total == retired + count_t'(issued_count));


  discard_keeps_released :
  assert property (discard_i |=> occupancy == 5'(ref_count) && released_o == released_held);

  status_matches :
  assert property (full_o == (ref_count == level_t'(DEPTH)) && empty_o == (ref_count == '0)
      && released_o == released_held);

  cover_discard_with_released :
  cover property (discard_i && released_held && ref_count > ref_issued);

endmodule

bind gs_store_buffer gs_store_buffer_checker #(
    .DEPTH(DEPTH)
) u_store_buffer_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push_i         (push_i),
    .push_addr_i    (push_addr_i),
    .push_strb_i    (push_strb_i),
    .push_data_i    (push_data_i),
    .push_region_i  (push_region_i),
    .push_seq_i     (push_seq_i),
    .release_i      (release_i),
    .release_seq_i  (release_seq_i),
    .discard_i      (discard_i),
    .full_o         (full_o),
    .empty_o        (empty_o),
    .released_o     (released_o),
    .device_busy_i  (device_busy_i),
    .drain_valid_o  (drain_valid_o),
    .drain_slot_o   (drain_slot_o),
    .drain_addr_o   (drain_addr_o),
    .drain_strb_o   (drain_strb_o),
    .drain_data_o   (drain_data_o),
    .drain_issue_i  (drain_issue_i),
    .drain_done_i   (drain_done_i),
    .complete_i     (complete_i),
    .complete_slot_i(complete_slot_i),
    .occupancy      (5'($countones(valid_vec))),
    .released_count (5'($countones(released_vec))),
    .drain_span     (4'(ptrs_q.drain - ptrs_q.head)),
    .head_issued    (entry_q[ptrs_q.head].valid && entry_q[ptrs_q.head].issued)
);
`endif
