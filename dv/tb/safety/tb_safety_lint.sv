// Flat-port shell around the safety manager for lint.
module tb_safety_lint
  import gs_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          boot_run_i,
    input  logic         [          63:0] time_i,
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic         [APB_ADDR_W-1:0] paddr_i,
    input  logic         [           2:0] pprot_i,
    input  logic         [           3:0] pstrb_i,
    input  logic         [APB_DATA_W-1:0] pwdata_i,
    output logic         [APB_DATA_W-1:0] prdata_o,
    output logic                          pready_o,
    output logic                          pslverr_o,
    input  unit_events_t [ NUM_UNITS-1:0] event_report_i,
    input  unit_flags_t                   tmr_flag_i,
    input  logic                          stores_idle_i,
    input  logic                          core_quiet_i,
    input  logic                          init_done_i,
    output logic                          core_run_o,
    output logic                          quiesce_o,
    output logic                          ctrl_reset_o,
    output logic         [           1:0] window_req_o,
    output logic         [           1:0] window_we_o,
    output tcm_addr_t    [           1:0] window_addr_o,
    output word_t        [           1:0] window_wdata_o,
    input  logic         [           1:0] window_gnt_i,
    input  logic         [           1:0] window_rvalid_i,
    input  word_t        [           1:0] window_rdata_i,
    input  logic         [           1:0] window_rerr_i,
    output logic                          fatal_o,
    output logic                          tmr_err_o
);

  gs_apb_if apb ();
  gs_safety_if safety ();
  gs_window_if itcm_window ();
  gs_window_if dtcm_window ();

  assign apb.psel = psel_i;
  assign apb.penable = penable_i;
  assign apb.pwrite = pwrite_i;
  assign apb.paddr = paddr_i;
  assign apb.pprot = pprot_i;
  assign apb.pstrb = pstrb_i;
  assign apb.pwdata = pwdata_i;
  assign prdata_o = apb.prdata;
  assign pready_o = apb.pready;
  assign pslverr_o = apb.pslverr;

  assign safety.event_report = event_report_i;
  assign safety.tmr_flag = tmr_flag_i;
  assign safety.stores_idle = stores_idle_i;
  assign safety.core_quiet  = core_quiet_i;
  assign safety.init_done = init_done_i;
  assign core_run_o = safety.core_run;
  assign quiesce_o = safety.quiesce;
  assign ctrl_reset_o = safety.ctrl_reset;

  assign window_req_o = {dtcm_window.req, itcm_window.req};
  assign window_we_o = {dtcm_window.we, itcm_window.we};
  assign window_addr_o = {dtcm_window.addr, itcm_window.addr};
  assign window_wdata_o = {dtcm_window.wdata, itcm_window.wdata};
  assign itcm_window.gnt = window_gnt_i[0];
  assign itcm_window.rvalid = window_rvalid_i[0];
  assign itcm_window.rdata = window_rdata_i[0];
  assign itcm_window.rerr = window_rerr_i[0];
  assign itcm_window.init_done = init_done_i;
  assign dtcm_window.gnt = window_gnt_i[1];
  assign dtcm_window.rvalid = window_rvalid_i[1];
  assign dtcm_window.rdata = window_rdata_i[1];
  assign dtcm_window.rerr = window_rerr_i[1];
  assign dtcm_window.init_done = init_done_i;

  gs_safety u_safety (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .boot_run_i (boot_run_i),
      .time_i     (time_i),
      .apb        (apb),
      .safety     (safety),
      .itcm_window(itcm_window),
      .dtcm_window(dtcm_window),
      .fatal_o    (fatal_o),
      .tmr_err_o  (tmr_err_o)
  );

endmodule
