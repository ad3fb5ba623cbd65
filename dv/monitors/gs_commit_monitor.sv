// Records the commit trace of the core through the harness.
module gs_commit_monitor (
    input logic clk_i,
    input logic rst_ni,
    gs_trace_if.monitor trace,
    input gs_pkg::unit_events_t [gs_pkg::NUM_UNITS-1:0] unit_events
);
  import "DPI-C" function void gs_record_commit(
    input int unsigned pc, input int unsigned instr, input int unsigned priv,
    input bit rd_we, input int unsigned rd, input int unsigned rd_data,
    input bit mem_we, input int unsigned mem_addr, input int unsigned mem_wdata,
    input int unsigned mem_strb, input bit dev_load);
  import "DPI-C" function void gs_record_dev_ret(input int unsigned rd, input int unsigned data);
  import "DPI-C" function void gs_record_trap(
    input bit is_interrupt, input int unsigned cause, input int unsigned epc,
    input int unsigned tval);
  import "DPI-C" function void gs_record_rollback(input int unsigned pc);
  import "DPI-C" function void gs_record_error(
    input int unsigned unit, input int unsigned error_class, input int unsigned addr);
  import "DPI-C" function void gs_record_active_cycle(input bit ckpt_stall);

  // Older device load returns first, so its line is released before the
  // younger commit of the same cycle.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (trace.dev_ret) gs_record_dev_ret(32'(trace.dev_ret_rd), trace.dev_ret_data);
      if (trace.commit)
        gs_record_commit(trace.pc, trace.instr, 32'(trace.priv), trace.rd_we, 32'(trace.rd),
                         trace.rd_data, trace.mem_we, trace.mem_addr, trace.mem_wdata,
                         32'(trace.mem_strb), trace.dev_load);
      if (trace.trap)
        gs_record_trap(trace.trap_interrupt, trace.trap_cause, trace.trap_epc, trace.trap_tval);
      if (trace.rollback) gs_record_rollback(trace.rollback_pc);
      gs_record_active_cycle(trace.ckpt_stall);
      for (int unit = 0; unit < gs_pkg::NUM_UNITS; unit++)
        for (int slot = 0; slot < gs_pkg::EVENT_SLOTS; slot++)
          if (unit_events[unit][slot].valid)
            gs_record_error(32'(unit_events[unit][slot].unit), 32'(unit_events[unit][slot].err_class),
                            unit_events[unit][slot].addr);
    end
  end
endmodule

bind gs_core gs_commit_monitor u_commit_monitor (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .trace (trace),
    .unit_events(event_o)
);
