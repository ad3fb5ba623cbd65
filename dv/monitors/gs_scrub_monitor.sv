// Records the scrubber's reports and checks its initialization.
module gs_scrub_monitor
  import gs_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input unit_events_t events,
    input logic         itcm_req,
    input logic         itcm_gnt,
    input logic         itcm_we,
    input tcm_addr_t    itcm_addr,
    input code_t        itcm_wdata,
    input logic         itcm_init_done,
    input logic         dtcm_req,
    input logic         dtcm_gnt,
    input logic         dtcm_we,
    input tcm_addr_t    dtcm_addr,
    input code_t        dtcm_wdata,
    input logic         dtcm_init_done
);
  import "DPI-C" function void gs_record_error(
    input int unsigned unit,
    input int unsigned error_class,
    input int unsigned addr
  );
  import "DPI-C" function void gs_check_fail(input string message);

  localparam int unsigned InitCycles = TCM_WORDS;

  int unsigned init_count_q;  // cycles with rst_ni high since the last system reset

  // Testbench state, so it starts known even with random initial state.
  initial init_count_q = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      init_count_q <= 0;
    end else begin
      // REPORTS
      for (int slot = 0; slot < EVENT_SLOTS; slot++)
      if (events[slot].valid)
        gs_record_error(32'(events[slot].unit), 32'(events[slot].err_class), events[slot].addr);

      // POWER-ON INITIALIZATION
      if (init_count_q < InitCycles) begin
        if (!itcm_req || !itcm_we || 32'(itcm_addr) != init_count_q || itcm_wdata != ZERO_CODEWORD
            || !itcm_gnt)
          gs_check_fail(
              $sformatf(
              "ITCM initialization write of word %0d not granted as a zero write", init_count_q));
        if (!dtcm_req || !dtcm_we || 32'(dtcm_addr) != init_count_q || dtcm_wdata != ZERO_CODEWORD
            || !dtcm_gnt)
          gs_check_fail(
              $sformatf(
              "DTCM initialization write of word %0d not granted as a zero write", init_count_q));
      end
      if ((init_count_q >= InitCycles) != itcm_init_done
          || (init_count_q >= InitCycles) != dtcm_init_done)
        gs_check_fail($sformatf(
                      "init_done is %0d, %0d in cycle %0d after the reset",
                      itcm_init_done,
                      dtcm_init_done,
                      init_count_q
                      ));
      if (init_count_q < InitCycles) init_count_q <= init_count_q + 1;
      else init_count_q <= InitCycles;
    end
  end
endmodule

bind gs_scrubber gs_scrub_monitor u_scrub_monitor (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .events        (event_o),
    .itcm_req      (itcm_scrub.req),
    .itcm_gnt      (itcm_scrub.gnt),
    .itcm_we       (itcm_scrub.we),
    .itcm_addr     (itcm_scrub.addr),
    .itcm_wdata    (itcm_scrub.wdata),
    .itcm_init_done(itcm_scrub.init_done),
    .dtcm_req      (dtcm_scrub.req),
    .dtcm_gnt      (dtcm_scrub.gnt),
    .dtcm_we       (dtcm_scrub.we),
    .dtcm_addr     (dtcm_scrub.addr),
    .dtcm_wdata    (dtcm_scrub.wdata),
    .dtcm_init_done(dtcm_scrub.init_done)
);
