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

  // Write responses and device reads can fail in the same cycle, so each
  // source keeps its own report until the event port is free
  typedef struct packed {
    logic  irq;
    word_t irq_addr;
    logic  write_report;
    word_t write_addr;
    logic  read_report;
    word_t read_addr;
  } bus_err_t;

  bus_err_t bus_q;
  bus_err_t bus_d;
  logic     dtcm_event;
  logic     write_report_out;
  logic     read_report_out;

  assign dtcm_event       = load_corrected_i || rmw_corrected_i || rmw_uncorr_i;
  assign write_report_out = !dtcm_event && bus_q.write_report;
  assign read_report_out  = !dtcm_event && !bus_q.write_report && bus_q.read_report;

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
    end else if (write_report_out) begin
      event_o.valid     = 1'b1;
      event_o.err_class = ERR_BUS;
      event_o.addr      = bus_q.write_addr;
    end else if (read_report_out) begin
      event_o.valid     = 1'b1;
      event_o.err_class = ERR_BUS;
      event_o.addr      = bus_q.read_addr;
    end
  end

  // BUS ERRORS
  always_comb begin
    bus_d = bus_q;
    if (bus_error_ack_i) bus_d.irq = 1'b0;
    if (write_report_out) bus_d.write_report = 1'b0;
    if (read_report_out) bus_d.read_report = 1'b0;
    if (write_error_i && !bus_d.write_report) begin
      bus_d.write_report = 1'b1;
      bus_d.write_addr   = write_addr_i;
    end
    if (read_error_i && !bus_d.read_report) begin
      bus_d.read_report = 1'b1;
      bus_d.read_addr   = read_addr_i;
    end
    if (write_error_i || read_error_i) begin
      bus_d.irq      = 1'b1;
      bus_d.irq_addr = write_error_i ? write_addr_i : read_addr_i;
    end
  end

  assign bus_error_irq_o  = bus_q.irq;
  assign bus_error_addr_o = bus_q.irq_addr;

  // STATE
  gs_tmr_reg #(
      .WIDTH($bits(bus_err_t))
  ) u_bus_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (bus_d),
      .q_o   (bus_q),
      .err_o (tmr_err_o)
  );

endmodule
