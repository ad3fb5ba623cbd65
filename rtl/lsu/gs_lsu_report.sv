// Error reports of the load-store unit and the bus error interrupt.
module gs_lsu_report (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               load_corrected_i,
    input  gs_pkg::tcm_addr_t  load_addr_i,
    input  logic               rmw_corrected_i,
    input  logic               rmw_uncorr_i,
    input  gs_pkg::tcm_addr_t  rmw_addr_i,
    input  logic               write_error_i,
    input  gs_pkg::word_t      write_addr_i,
    input  logic               read_error_i,
    input  gs_pkg::word_t      read_addr_i,
    input  logic               bus_error_ack_i,
    output logic               bus_error_irq_o,
    output gs_pkg::word_t      bus_error_addr_o,
    output gs_pkg::err_event_t event_o,
    output logic               tmr_err_o
);
  import gs_pkg::*;

  // Bus errors wait in a small queue until a cycle without a DTCM report.
  // A write response and a device read can fail in the same cycle.
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);

  typedef struct packed {
    logic                   irq;
    word_t                  irq_addr;
    logic [QUEUE_PTR_W-1:0] head;
    logic [QUEUE_PTR_W:0]   count;
  } bus_err_t;

  bus_err_t                   bus_q;
  bus_err_t                   bus_d;
  word_t    [QUEUE_DEPTH-1:0] queue_q;
  word_t    [QUEUE_DEPTH-1:0] queue_d;
  logic                       dtcm_event;
  logic                       report_out;

  assign dtcm_event = load_corrected_i || rmw_corrected_i || rmw_uncorr_i;
  assign report_out = !dtcm_event && (bus_q.count != '0);

  // ONE REPORT PER CYCLE
  always_comb begin
    event_o      = '0;
    event_o.unit = UNIT_LSU;
    if (rmw_uncorr_i) begin
      event_o.valid     = 1'b1;
      event_o.err_class = ERR_ROLLED_BACK;
      event_o.addr      = DTCM_BASE | word_t'({rmw_addr_i, 2'b00});
    end else if (rmw_corrected_i) begin
      event_o.valid     = 1'b1;
      event_o.err_class = ERR_CORRECTED;
      event_o.addr      = DTCM_BASE | word_t'({rmw_addr_i, 2'b00});
    end else if (load_corrected_i) begin
      event_o.valid     = 1'b1;
      event_o.err_class = ERR_CORRECTED;
      event_o.addr      = DTCM_BASE | word_t'({load_addr_i, 2'b00});
    end else if (report_out) begin
      event_o.valid     = 1'b1;
      event_o.err_class = ERR_BUS;
      event_o.addr      = queue_q[bus_q.head];
    end
  end

  // BUS ERRORS
  always_comb begin
    logic [  QUEUE_PTR_W:0] count;
    logic [QUEUE_PTR_W-1:0] tail;
    bus_d   = bus_q;
    queue_d = queue_q;
    count   = bus_q.count;
    if (bus_error_ack_i) bus_d.irq = 1'b0;
    if (report_out) begin
      bus_d.head = bus_q.head + 1'b1;
      count      = count - 1'b1;
    end
    tail = bus_q.head + QUEUE_PTR_W'(bus_q.count);
    if (write_error_i && (count < (QUEUE_PTR_W + 1)'(QUEUE_DEPTH))) begin
      queue_d[tail] = write_addr_i;
      tail          = tail + 1'b1;
      count         = count + 1'b1;
    end
    if (read_error_i && (count < (QUEUE_PTR_W + 1)'(QUEUE_DEPTH))) begin
      queue_d[tail] = read_addr_i;
      count         = count + 1'b1;
    end
    bus_d.count = count;
    if (write_error_i || read_error_i) begin
      bus_d.irq      = 1'b1;
      bus_d.irq_addr = write_error_i ? write_addr_i : read_addr_i;
    end
  end

  assign bus_error_irq_o  = bus_q.irq;
  assign bus_error_addr_o = bus_q.irq_addr;

  // STATE
  logic [1:0] err;

  gs_tmr_reg #(
      .WIDTH($bits(bus_err_t))
  ) u_bus_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (bus_d),
      .q_o   (bus_q),
      .err_o (err[0])
  );

  gs_tmr_reg #(
      .WIDTH($bits(queue_q))
  ) u_queue_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (queue_d),
      .q_o   (queue_q),
      .err_o (err[1])
  );

  assign tmr_err_o = |err;

endmodule
