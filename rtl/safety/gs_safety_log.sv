// Event log FIFO with its lost-event count.
module gs_safety_log
  import gs_pkg::*;
#(
    parameter int unsigned TAKE = 2,
    parameter int unsigned COUNT_W = 6
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  err_event_t [   TAKE-1:0] take_i,
    input  logic       [       63:0] stamp_i,
    input  logic       [COUNT_W-1:0] excess_i,
    input  logic                     pop_i,
    output logic       [        4:0] count_o,
    output logic       [       31:0] lost_o,
    output err_event_t               head_o,        // valid clear when empty
    output logic       [       63:0] head_stamp_o,
    output logic                     tmr_err_o
);

  localparam int unsigned PTR_W = $clog2(SM_LOG_DEPTH);
  localparam int unsigned CNT_W = PTR_W + 1;

  typedef struct packed {
    err_class_e  err_class;
    unit_e       unit;
    word_t       addr;
    logic [63:0] stamp;
  } entry_t;

  entry_t [SM_LOG_DEPTH-1:0] entry_q;
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [CNT_W-1:0] count_q;
  logic [31:0] lost_q;

  // ROOM AND PUSHES
  // A pop frees its entry for a push in the same cycle.
  logic pop;
  logic [CNT_W-1:0] free;
  logic [CNT_W-1:0] offered;
  logic [CNT_W-1:0] pushed;
  logic [TAKE-1:0] push;

  assign pop  = pop_i && (count_q != '0);
  assign free = CNT_W'(SM_LOG_DEPTH) - count_q + CNT_W'(pop);

  always_comb begin
    offered = '0;
    for (int t = 0; t < TAKE; t++) offered = offered + CNT_W'(take_i[t].valid);
  end

  assign pushed = (offered > free) ? free : offered;

  always_comb begin
    for (int t = 0; t < TAKE; t++) push[t] = CNT_W'(t) < pushed;
  end

  // ENTRY WRITES
  logic   [SM_LOG_DEPTH-1:0] write;
  entry_t [SM_LOG_DEPTH-1:0] write_data;

  always_comb begin
    write = '0;
    write_data = entry_q;
    for (int t = 0; t < TAKE; t++) begin
      if (push[t]) begin
        write[tail_q+PTR_W'(t)] = 1'b1;
        write_data[tail_q+PTR_W'(t)] = '{
            err_class: take_i[t].err_class,
            unit: take_i[t].unit,
            addr: take_i[t].addr,
            stamp: stamp_i
        };
      end
    end
  end

  logic [SM_LOG_DEPTH-1:0] entry_err;

  for (genvar i = 0; i < SM_LOG_DEPTH; i++) begin : g_entry
    gs_tmr_reg #(
        .WIDTH($bits(entry_t))
    ) u_entry_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (write[i]),
        .d_i   (write_data[i]),
        .q_o   (entry_q[i]),
        .err_o (entry_err[i])
    );
  end

  // POINTERS AND COUNTS
  logic [CNT_W-1:0] dropped;
  logic [TAKE:0][32:0] lost_option;
  logic [32:0] lost_next;
  logic [3:0] err;

  assign dropped = offered - pushed;

  // The sums for every possible drop count are formed from registers, so the
  // pop decision only selects one and the 32-bit add stays off its path.
  always_comb begin
    for (int d = 0; d <= TAKE; d++) lost_option[d] = {1'b0, lost_q} + 33'(excess_i) + 33'(d);
  end

  assign lost_next = lost_option[dropped];

  gs_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_head_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (pop),
      .d_i   (head_q + PTR_W'(1)),
      .q_o   (head_q),
      .err_o (err[0])
  );

  gs_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_tail_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (tail_q + PTR_W'(pushed)),
      .q_o   (tail_q),
      .err_o (err[1])
  );

  gs_tmr_reg #(
      .WIDTH(CNT_W)
  ) u_count_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (count_q - CNT_W'(pop) + pushed),
      .q_o   (count_q),
      .err_o (err[2])
  );

  gs_tmr_reg #(
      .WIDTH(32)
  ) u_lost_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  ((excess_i != '0) || (dropped != '0)),
      .d_i   (lost_next[32] ? '1 : lost_next[31:0]),
      .q_o   (lost_q),
      .err_o (err[3])
  );

  // OLDEST ENTRY
  always_comb begin
    head_o = '0;
    head_stamp_o = '0;
    if (count_q != '0) begin
      head_o.valid = 1'b1;
      head_o.err_class = entry_q[head_q].err_class;
      head_o.unit = entry_q[head_q].unit;
      head_o.addr = entry_q[head_q].addr;
      head_stamp_o = entry_q[head_q].stamp;
    end
  end

  assign count_o   = count_q;
  assign lost_o    = lost_q;
  assign tmr_err_o = |{err, entry_err};

endmodule
