// Writes the TCM port and run control trace, and checks that every scrub grant reaches the port.
module gs_tcm_monitor
  import gs_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      itcm_req,
    input logic      itcm_we,
    input tcm_addr_t itcm_addr,
    input logic      dtcm_req,
    input logic      dtcm_we,
    input tcm_addr_t dtcm_addr,
    input logic      itcm_scrub_req,
    input logic      itcm_scrub_gnt,
    input logic      itcm_scrub_we,
    input tcm_addr_t itcm_scrub_addr,
    input logic      itcm_init_done,
    input logic      dtcm_scrub_req,
    input logic      dtcm_scrub_gnt,
    input logic      dtcm_scrub_we,
    input logic      dtcm_scrub_window,
    input tcm_addr_t dtcm_scrub_addr,
    input logic      quiesce,
    input logic      ctrl_reset,
    input logic      core_run,
    input logic      stores_idle,
    input logic      release_valid,
    input logic      close_req
);
  import "DPI-C" function void gs_check_fail(input string message);

  int     trace_file;
  logic   tracing;
  longint cycle_q;  // edges since the start of the simulation
  logic quiesce_q, ctrl_reset_q, core_run_q, stores_idle_q, release_valid_q, close_req_q;
  tcm_addr_t dtcm_scrub_read_q;  // word of the last DTCM scrub read
  logic      dtcm_scrub_stale_q;  // that word written since, by anything but a walk write-back
  logic      dtcm_drop_ok;
  string     folder;

  // Testbench state, so it starts known even with random initial state.
  initial begin
    cycle_q            = 0;
    quiesce_q          = 1'b0;
    ctrl_reset_q       = 1'b0;
    core_run_q         = 1'b0;
    stores_idle_q      = 1'b0;
    release_valid_q    = 1'b0;
    close_req_q        = 1'b0;
    tracing            = 1'b0;
    dtcm_scrub_read_q  = '0;
    dtcm_scrub_stale_q = 1'b0;
    trace_file         = 0;
    if ($test$plusargs("tcm_trace")) begin
      if (!$value$plusargs("out=%s", folder)) folder = "build/harness/run";
      trace_file = $fopen({folder, "/tcm.log"}, "w");
      tracing    = trace_file != 0;
    end
  end

  final if (tracing) $fclose(trace_file);

  function automatic string owner(input logic scrub);
    return scrub ? "scrub" : "core";
  endfunction

  // The DTCM owner grants a walk write-back to a word written since the walk
  // read it and leaves the port alone, so such a grant need not reach the port.
  assign dtcm_drop_ok = dtcm_scrub_we && !dtcm_scrub_window && dtcm_scrub_stale_q
                        && dtcm_scrub_addr == dtcm_scrub_read_q;

  always @(posedge clk_i) begin
    cycle_q <= cycle_q + 1;
    if (rst_ni) begin
      // SCRUB GRANTS ON THE PORT
      if (itcm_scrub_req && itcm_scrub_gnt
          && (!itcm_req || itcm_we != itcm_scrub_we || itcm_addr != itcm_scrub_addr))
        gs_check_fail($sformatf("ITCM scrub grant of word %0d not on the port", itcm_scrub_addr));
      if (dtcm_scrub_req && dtcm_scrub_gnt && !dtcm_drop_ok
          && (!dtcm_req || dtcm_we != dtcm_scrub_we || dtcm_addr != dtcm_scrub_addr))
        gs_check_fail($sformatf("DTCM scrub grant of word %0d not on the port", dtcm_scrub_addr));

      // WORD OF THE LAST SCRUB READ
      if (dtcm_scrub_req && dtcm_scrub_gnt && !dtcm_scrub_we) begin
        dtcm_scrub_read_q  <= dtcm_scrub_addr;
        dtcm_scrub_stale_q <= 1'b0;
      end else if (dtcm_req && dtcm_we && dtcm_addr == dtcm_scrub_read_q
                   && !(dtcm_scrub_req && dtcm_scrub_gnt && !dtcm_scrub_window)) begin
        dtcm_scrub_stale_q <= 1'b1;
      end

      // RUN CONTROL CHANGES
      if (tracing) begin
        if (quiesce != quiesce_q)
          $fwrite(trace_file, "%0d c quiesce %0d -\n", cycle_q + 1, quiesce);
        if (ctrl_reset != ctrl_reset_q)
          $fwrite(trace_file, "%0d c ctrl_reset %0d -\n", cycle_q + 1, ctrl_reset);
        if (core_run != core_run_q)
          $fwrite(trace_file, "%0d c core_run %0d -\n", cycle_q + 1, core_run);
        if (stores_idle != stores_idle_q)
          $fwrite(trace_file, "%0d c stores_idle %0d -\n", cycle_q + 1, stores_idle);
        if (release_valid != release_valid_q)
          $fwrite(trace_file, "%0d c release_valid %0d -\n", cycle_q + 1, release_valid);
        if (close_req != close_req_q)
          $fwrite(trace_file, "%0d c close_req %0d -\n", cycle_q + 1, close_req);
      end

      // PORT TRACE AFTER THE INITIALIZATION
      if (tracing && itcm_init_done) begin
        if (itcm_req)
          $fwrite(
              trace_file,
              "%0d i %s %s %0d\n",
              cycle_q + 1,
              owner(
                  itcm_scrub_req && itcm_scrub_gnt
              ),
              itcm_we ? "w" : "r",
              itcm_addr
          );
        if (dtcm_req)
          $fwrite(
              trace_file,
              "%0d d %s %s %0d\n",
              cycle_q + 1,
              owner(
                  dtcm_scrub_req && dtcm_scrub_gnt
              ),
              dtcm_we ? "w" : "r",
              dtcm_addr
          );
      end
    end
    quiesce_q    <= rst_ni && quiesce;
    ctrl_reset_q <= rst_ni && ctrl_reset;
    core_run_q   <= rst_ni && core_run;
    stores_idle_q <= rst_ni && stores_idle;
    release_valid_q <= rst_ni && release_valid;
    close_req_q <= rst_ni && close_req;
  end
endmodule

bind gs_subsystem gs_tcm_monitor u_tcm_monitor (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .itcm_req         (itcm.req),
    .itcm_we          (itcm.we),
    .itcm_addr        (itcm.addr),
    .dtcm_req         (dtcm.req),
    .dtcm_we          (dtcm.we),
    .dtcm_addr        (dtcm.addr),
    .itcm_scrub_req   (itcm_scrub.req),
    .itcm_scrub_gnt   (itcm_scrub.gnt),
    .itcm_scrub_we    (itcm_scrub.we),
    .itcm_scrub_addr  (itcm_scrub.addr),
    .itcm_init_done   (itcm_scrub.init_done),
    .dtcm_scrub_req   (dtcm_scrub.req),
    .dtcm_scrub_gnt   (dtcm_scrub.gnt),
    .dtcm_scrub_we    (dtcm_scrub.we),
    .dtcm_scrub_window(dtcm_scrub.window),
    .dtcm_scrub_addr  (dtcm_scrub.addr),
    .quiesce          (safety.quiesce),
    .ctrl_reset       (safety.ctrl_reset),
    .core_run         (safety.core_run),
    .stores_idle      (safety.stores_idle),
    .release_valid    (u_core.ckpt.release_valid),
    .close_req        (u_core.ckpt.close_req)
);
