// Error reports of the load-store unit and the bus error interrupt.
module gs_lsu_report (
    input  logic                 clk_i,
    input  logic                 rst_ni,            // system reset, keeps queued reports
    input  logic                 core_rst_ni,       // system or controlled reset
    input  logic                 load_corrected_i,
    input  gs_pkg::tcm_addr_t    load_addr_i,
    input  logic                 rmw_corrected_i,
    input  logic                 rmw_uncorr_i,
    input  gs_pkg::tcm_addr_t    rmw_addr_i,
    input  logic                 write_error_i,
    input  gs_pkg::word_t        write_addr_i,
    input  logic                 read_error_i,
    input  gs_pkg::word_t        read_addr_i,
    input  logic                 bus_error_ack_i,
    output logic                 bus_error_irq_o,
    output gs_pkg::word_t        bus_error_addr_o,
    output logic                 bus_hold_o,        // hold AXI responses, queue full
    output gs_pkg::unit_events_t event_o,
    output logic                 tmr_err_o
);
  import gs_pkg::*;

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned SLOT_RMW = 0;
  localparam int unsigned SLOT_LOAD = 1;

  typedef logic [QUEUE_PTR_W-1:0] queue_ptr_t;
  typedef logic [QUEUE_PTR_W:0] queue_count_t;

  typedef struct packed {
    logic  irq;
    word_t irq_addr;
  } bus_irq_t;

  typedef struct packed {
    queue_ptr_t   head;
    queue_count_t count;
  } queue_ptrs_t;

  bus_irq_t                       irq_q;
  bus_irq_t                       irq_d;
  unit_events_t                   found;
  unit_events_t                   reported_q;
  queue_ptrs_t                    ptrs_q;
  queue_ptrs_t                    ptrs_d;
  word_t        [QUEUE_DEPTH-1:0] queue_q;
  word_t        [QUEUE_DEPTH-1:0] queue_d;
  queue_count_t                   popped;

  // ---------------------------------------------------------------------------
  // REPORT SLOTS
  // ---------------------------------------------------------------------------
  // DTCM reports take their own slots in the cycle they happen. Bus errors
  // wait in the queue for a cycle and then fill the free slots in order,
  // oldest first. The slots leave through a register, one cycle later.
  always_comb begin
    found  = '0;
    popped = '0;

    if (rmw_uncorr_i || rmw_corrected_i) begin
      found[SLOT_RMW].valid     = 1'b1;
      found[SLOT_RMW].err_class = rmw_uncorr_i ? ERR_ROLLED_BACK : ERR_CORRECTED;
      found[SLOT_RMW].unit      = UNIT_LSU;
      found[SLOT_RMW].addr      = DTCM_BASE | word_t'({rmw_addr_i, 2'b00});
    end

    if (load_corrected_i) begin
      found[SLOT_LOAD].valid     = 1'b1;
      found[SLOT_LOAD].err_class = ERR_CORRECTED;
      found[SLOT_LOAD].unit      = UNIT_LSU;
      found[SLOT_LOAD].addr      = DTCM_BASE | word_t'({load_addr_i, 2'b00});
    end

    for (int slot = 0; slot < EVENT_SLOTS; slot++) begin
      if (!found[slot].valid && (popped < ptrs_q.count)) begin
        found[slot].valid     = 1'b1;
        found[slot].err_class = ERR_BUS;
        found[slot].unit      = UNIT_LSU;
        found[slot].addr      = queue_q[ptrs_q.head+queue_ptr_t'(popped)];
        popped                = popped + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BUS ERROR QUEUE
  // ---------------------------------------------------------------------------
  // Hold bready and rready low while the queue is full. At least one report
  // leaves every cycle, and the local device port, which has no ready,
  // returns at most one response per cycle, so an arrival always has room.
  always_comb begin
    queue_count_t count;
    queue_ptr_t   tail;
    ptrs_d      = ptrs_q;
    queue_d     = queue_q;
    ptrs_d.head = ptrs_q.head + queue_ptr_t'(popped);
    count       = ptrs_q.count - popped;
    tail        = ptrs_d.head + queue_ptr_t'(count);
    if (write_error_i) begin
      queue_d[tail] = write_addr_i;
      tail          = tail + 1'b1;
      count         = count + 1'b1;
    end
    if (read_error_i) begin
      queue_d[tail] = read_addr_i;
      count         = count + 1'b1;
    end
    ptrs_d.count = count;
  end

  assign bus_hold_o = (ptrs_q.count == queue_count_t'(QUEUE_DEPTH));

  // BUS ERROR INTERRUPT
  always_comb begin
    irq_d = irq_q;
    if (bus_error_ack_i) irq_d.irq = 1'b0;
    if (write_error_i || read_error_i) begin
      irq_d.irq      = 1'b1;
      irq_d.irq_addr = write_error_i ? write_addr_i : read_addr_i;
    end
  end

  assign event_o = reported_q;

  assign bus_error_irq_o = irq_q.irq;
  assign bus_error_addr_o = irq_q.irq_addr;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  // Queued and found reports survive a controlled reset, the interrupt does not
  logic [3:0] err;

  gs_tmr_reg #(
      .WIDTH($bits(bus_irq_t))
  ) u_irq_q (
      .clk_i (clk_i),
      .rst_ni(core_rst_ni),
      .en_i  (1'b1),
      .d_i   (irq_d),
      .q_o   (irq_q),
      .err_o (err[0])
  );

  gs_tmr_reg #(
      .WIDTH($bits(queue_ptrs_t))
  ) u_ptrs_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (ptrs_d),
      .q_o   (ptrs_q),
      .err_o (err[1])
  );

  gs_tmr_reg #(
      .WIDTH($bits(queue_q))
  ) u_queue_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (queue_d),
      .q_o   (queue_q),
      .err_o (err[2])
  );

  gs_tmr_reg #(
      .WIDTH($bits(unit_events_t))
  ) u_reported_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (found),
      .q_o   (reported_q),
      .err_o (err[3])
  );

  assign tmr_err_o = |err;

endmodule
