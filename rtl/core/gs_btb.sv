// Direct-mapped branch target buffer with 2-bit counters for the ITCM.
module gs_btb #(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup in F1
    input  gs_pkg::tcm_addr_t        lookup_word_i,
    output logic                     lookup_hit_o,
    output logic                     lookup_offset_o,  // halfword of the last parcel
    output logic              [14:0] lookup_target_o,  // halfword offset in the ITCM
    output gs_pkg::bp_kind_e         lookup_kind_o,
    output logic                     lookup_taken_o,   // counter in a taken state

    // Training, a cycle after X resolved the transfer
    input logic                     update_valid_i,
    input gs_pkg::tcm_addr_t        update_word_i,
    input logic                     update_offset_i,
    input logic                     update_taken_i,
    input logic              [14:0] update_target_i,
    input gs_pkg::bp_kind_e         update_kind_i,

    // Removal of an entry that F3 found inconsistent
    input logic              invalidate_valid_i,
    input gs_pkg::tcm_addr_t invalidate_word_i,
    input logic              invalidate_offset_i,

    output logic err_o
);
  import gs_pkg::*;

  localparam int unsigned TAG_W = TCM_ADDR_W - INDEX_W;
  localparam logic [1:0] COUNTER_ALLOCATE = 2'b10;  // weakly taken
  localparam logic [1:0] COUNTER_MAX = 2'b11;
  localparam logic [1:0] COUNTER_MIN = 2'b00;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    logic             offset;
    logic [14:0]      target;
    bp_kind_e         kind;
    logic [1:0]       counter;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  entry_t               entry_q          [ENTRIES];
  entry_t               entry_data       [ENTRIES];
  logic   [ENTRIES-1:0] entry_err;
  logic   [ENTRIES-1:0] entry_en;
  logic   [ENTRIES-1:0] entry_removed;

  logic   [INDEX_W-1:0] lookup_index;
  logic   [INDEX_W-1:0] update_index;
  logic   [INDEX_W-1:0] invalidate_index;
  logic                 lookup_write;
  logic                 lookup_removed;
  entry_t               lookup_entry;
  entry_t               update_entry;
  logic                 update_hit;
  logic                 update_write;
  logic                 invalidate_hit;
  logic                 invalidate_write;
  entry_t               entry_d;

  // LOOKUP
  // The lookup takes the entry as this cycle's write leaves it. Training
  // reaches the array a cycle after X, so the array alone is one request old.
  assign lookup_index   = lookup_word_i[INDEX_W-1:0];
  assign lookup_removed = invalidate_write && (invalidate_index == lookup_index);
  assign lookup_write   = (update_write && (update_index == lookup_index)) || lookup_removed;

  always_comb begin
    lookup_entry = lookup_write ? entry_d : entry_q[lookup_index];
    if (lookup_removed) lookup_entry.valid = 1'b0;
  end

  assign lookup_hit_o = lookup_entry.valid && (lookup_entry.tag == lookup_word_i[TCM_ADDR_W-1:INDEX_W]);
  assign lookup_offset_o = lookup_entry.offset;
  assign lookup_target_o = lookup_entry.target;
  assign lookup_kind_o = lookup_entry.kind;
  assign lookup_taken_o = lookup_entry.counter[1];

  // TRAINING
  assign update_index = update_word_i[INDEX_W-1:0];
  assign update_entry = entry_q[update_index];
  assign update_hit = update_entry.valid
      && (update_entry.tag == update_word_i[TCM_ADDR_W-1:INDEX_W])
      && (update_entry.offset == update_offset_i);

  // Not-taken outcomes never allocate
  assign update_write = update_valid_i && (update_hit || update_taken_i);

  assign invalidate_index = invalidate_word_i[INDEX_W-1:0];
  assign invalidate_hit = entry_q[invalidate_index].valid
      && (entry_q[invalidate_index].tag == invalidate_word_i[TCM_ADDR_W-1:INDEX_W])
      && (entry_q[invalidate_index].offset == invalidate_offset_i);

  // Training wins when both touch one entry
  assign invalidate_write = invalidate_valid_i && invalidate_hit
      && !(update_write && (update_index == invalidate_index));

  always_comb begin
    entry_d = update_entry;
    if (update_write) begin
      if (update_hit) begin
        if (update_taken_i) begin
          entry_d.target = update_target_i;
          entry_d.kind   = update_kind_i;
          if (update_entry.counter != COUNTER_MAX) entry_d.counter = update_entry.counter + 2'd1;
        end else if (update_kind_i != BP_BRANCH) begin
          // Only a non-control instruction reports a jump as not taken
          entry_d.valid = 1'b0;
        end else if (update_entry.counter != COUNTER_MIN) begin
          entry_d.counter = update_entry.counter - 2'd1;
        end
      end else begin
        entry_d.valid   = 1'b1;
        entry_d.tag     = update_word_i[TCM_ADDR_W-1:INDEX_W];
        entry_d.offset  = update_offset_i;
        entry_d.target  = update_target_i;
        entry_d.kind    = update_kind_i;
        entry_d.counter = COUNTER_ALLOCATE;
      end
    end
  end

  // ENTRIES
  // A removed entry loads the shared data word with its valid bit cleared, so
  // a removal beside a training of another entry still takes effect. The
  // other fields of an invalid entry are never used.
  for (genvar index = 0; index < ENTRIES; index++) begin : g_entry
    assign entry_removed[index] = invalidate_write && (invalidate_index == INDEX_W'(index));
    assign entry_en[index] = (update_write && (update_index == INDEX_W'(index)))
        || entry_removed[index];

    always_comb begin
      entry_data[index] = entry_d;
      if (entry_removed[index]) entry_data[index].valid = 1'b0;
    end

    gs_tmr_reg #(
        .WIDTH(ENTRY_W)
    ) u_entry_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (entry_en[index]),
        .d_i   (entry_data[index]),
        .q_o   (entry_q[index]),
        .err_o (entry_err[index])
    );
  end

  assign err_o = |entry_err;

endmodule
