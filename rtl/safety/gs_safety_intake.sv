// Error intake: per-counter increments and the events offered to the log.
module gs_safety_intake
  import gs_pkg::*;
#(
    parameter int unsigned TAKE = 2,
    parameter int unsigned SOURCES = 2 + NUM_UNITS * EVENT_SLOTS + NUM_UNITS,
    parameter int unsigned COUNT_W = $clog2(SOURCES + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input unit_events_t [NUM_UNITS-1:0] report_i,
    input unit_flags_t tmr_flag_i,
    input logic wdt_fault_i,
    input logic drain_timeout_i,
    input logic [63:0] time_i,
    output logic [NUM_UNITS-1:0][3:0][COUNT_W-1:0] incr_o,  // next cycle's counter increments
    output err_event_t [TAKE-1:0] take_o,  // offered to the log, oldest first
    output logic [63:0] stamp_o,
    output logic [COUNT_W-1:0] excess_o,  // events beyond TAKE, lost
    output logic fatal_o,  // an ERR_FATAL report this cycle
    output logic [NUM_UNITS-1:0] fatal_unit_o,
    output logic tmr_err_o
);

  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned REPORT_BASE = 2;
  localparam int unsigned FLAG_BASE = REPORT_BASE + NUM_UNITS * EVENT_SLOTS;

  err_event_t [SOURCES-1:0] source;
  logic [SOURCES-1:0] source_valid;

  // SOURCES IN INTAKE ORDER
  always_comb begin
    source = '0;
    source[0].valid = wdt_fault_i;
    source[0].err_class = ERR_FATAL;
    source[0].unit = UNIT_SAFETY;
    source[1].valid = drain_timeout_i;
    source[1].err_class = ERR_FATAL;
    source[1].unit = UNIT_SAFETY;
    for (int u = 0; u < NUM_UNITS; u++) begin
      for (int s = 0; s < EVENT_SLOTS; s++) begin
        source[REPORT_BASE+u*EVENT_SLOTS+s] = report_i[u][s];
      end
      source[FLAG_BASE+u].valid = tmr_flag_i[u];
      source[FLAG_BASE+u].err_class = ERR_CORRECTED;
      source[FLAG_BASE+u].unit = unit_e'(u);
    end
  end

  always_comb begin
    for (int i = 0; i < SOURCES; i++) source_valid[i] = source[i].valid;
  end

  // FATAL REPORTS
  always_comb begin
    fatal_o = 1'b0;
    fatal_unit_o = '0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      for (int s = 0; s < EVENT_SLOTS; s++) begin
        if (report_i[u][s].valid && report_i[u][s].err_class == ERR_FATAL) begin
          fatal_o = 1'b1;
          for (int t = 0; t < NUM_UNITS; t++) begin
            if (report_i[u][s].unit == unit_e'(t)) fatal_unit_o[t] = 1'b1;
          end
        end
      end
    end
  end

  // COUNTER INCREMENTS
  logic [NUM_UNITS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] incr;

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        logic [SOURCES-1:0] match;
        for (int i = 0; i < SOURCES; i++) begin
          match[i] = source[i].valid && source[i].unit == unit_e'(u)
              && source[i].err_class == err_class_e'(k);
        end
        incr[u][k] = COUNT_W'($countones(match));
      end
    end
  end

  // LOG SELECTION
  // Each pick is a find-first over constant lower masks, so no search chain
  // runs through the sources.
  function automatic logic [SOURCES-1:0] first_one(input logic [SOURCES-1:0] valid);
    logic [SOURCES-1:0] onehot;
    for (int i = 0; i < SOURCES; i++) begin
      logic [SOURCES-1:0] lower;
      lower = (SOURCES'(1) << i) - SOURCES'(1);
      onehot[i] = valid[i] && !(|(valid & lower));
    end
    return onehot;
  endfunction

  logic [TAKE-1:0][SOURCES-1:0] pick;
  err_event_t [TAKE-1:0] take;
  logic [COUNT_W-1:0] total;
  logic [COUNT_W-1:0] excess;

  always_comb begin
    logic [SOURCES-1:0] remaining;
    remaining = source_valid;
    for (int t = 0; t < TAKE; t++) begin
      pick[t]   = first_one(remaining);
      remaining = remaining & ~pick[t];
    end
  end

  always_comb begin
    take = '0;
    for (int t = 0; t < TAKE; t++) begin
      for (int i = 0; i < SOURCES; i++) begin
        if (pick[t][i]) take[t] = take[t] | source[i];
      end
    end
  end

  assign total  = COUNT_W'($countones(source_valid));
  assign excess = (total > COUNT_W'(TAKE)) ? total - COUNT_W'(TAKE) : '0;

  // INTAKE REGISTERS
  logic [3:0] err;

  gs_tmr_reg #(
      .WIDTH($bits(incr))
  ) u_incr_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (incr),
      .q_o   (incr_o),
      .err_o (err[0])
  );

  gs_tmr_reg #(
      .WIDTH($bits(take))
  ) u_take_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (take),
      .q_o   (take_o),
      .err_o (err[1])
  );

  gs_tmr_reg #(
      .WIDTH(64)
  ) u_stamp_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (time_i),
      .q_o   (stamp_o),
      .err_o (err[2])
  );

  gs_tmr_reg #(
      .WIDTH(COUNT_W)
  ) u_excess_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (excess),
      .q_o   (excess_o),
      .err_o (err[3])
  );

  assign tmr_err_o = |err;

endmodule
