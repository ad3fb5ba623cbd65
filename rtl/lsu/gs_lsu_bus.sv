// Store buffer, AXI master, local device port and error reports of the load-store unit.
module gs_lsu_bus #(
    parameter int unsigned BUFFER_DEPTH = gs_pkg::SB_DEPTH
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,              // system reset
    input  logic                        core_rst_ni,         // system or controlled reset
    input  logic                        push_i,
    input  gs_pkg::word_t               push_addr_i,
    input  gs_pkg::mem_size_e           push_size_i,
    input  logic                 [ 3:0] push_strb_i,
    input  gs_pkg::word_t               push_data_i,
    input  gs_pkg::region_e             push_region_i,
    input  gs_pkg::priv_e               push_priv_i,
    input  gs_pkg::seq_t                push_seq_i,
    input  logic                        release_i,
    input  gs_pkg::seq_t                release_seq_i,
    input  logic                        discard_i,
    output logic                        sb_full_o,
    output logic                        sb_device_o,
    output logic                        sb_device_busy_o,
    input  logic                 [29:0] fwd_word_i,
    output logic                 [ 3:0] fwd_mask_o,
    output gs_pkg::word_t               fwd_data_o,
    output logic                        fwd_inflight_o,      // word owed a released write
    input  logic                 [29:0] probe_word_i,
    output logic                        probe_inflight_o,
    input  logic                        device_busy_i,       // device load outstanding
    output logic                        dtcm_drain_valid_o,
    output gs_pkg::tcm_addr_t           dtcm_drain_addr_o,
    output logic                 [ 3:0] dtcm_drain_strb_o,
    output gs_pkg::word_t               dtcm_drain_data_o,
    input  logic                        dtcm_drain_issue_i,
    output logic                        rd_free_o,
    output logic                        rd_idle_o,
    input  logic                        rd_push_i,
    input  gs_pkg::word_t               rd_addr_i,
    input  gs_pkg::mem_size_e           rd_size_i,
    input  logic                        rd_device_i,
    input  gs_pkg::priv_e               rd_priv_i,
    input  logic                        rd_kill_i,
    output logic                        mem_ret_o,           // AXI memory read data below
    output gs_pkg::word_t               mem_ret_data_o,
    output logic                        mem_ret_err_o,
    output logic                        rd_device_busy_o,
    input  logic                        dev_load_i,          // local device load issues now
    input  logic                 [15:0] dev_load_addr_i,
    input  logic                 [ 3:0] dev_load_strb_i,
    input  gs_pkg::word_t               dev_pending_addr_i,  // device load owed its data
    output logic                        dev_free_o,
    output logic                        dev_busy_o,
    output logic                        dev_ret_o,           // device load data below, unshifted
    output gs_pkg::word_t               dev_ret_data_o,
    input  logic                        load_corrected_i,
    input  gs_pkg::tcm_addr_t           load_addr_i,
    input  logic                        rmw_corrected_i,
    input  logic                        rmw_uncorr_i,
    input  gs_pkg::tcm_addr_t           rmw_addr_i,
    input  logic                        bus_error_ack_i,
    output logic                        bus_error_irq_o,
    output gs_pkg::word_t               bus_error_addr_o,
    output gs_pkg::unit_events_t        event_o,
    output logic                        fence_idle_o,        // buffer empty, no write owed
    output logic                        stores_idle_o,       // nothing released left to drain
           gs_axi_if.master             axi,
           gs_dev_if.requester          dev,
    output logic                        tmr_err_o
);
  import gs_pkg::*;

  // ---------------------------------------------------------------------------
  // STORE BUFFER
  // ---------------------------------------------------------------------------
  logic            sb_empty;
  logic            sb_released;
  logic            drain_valid;
  logic      [3:0] drain_slot;
  word_t           drain_addr;
  mem_size_e       drain_size;
  logic      [3:0] drain_strb;
  word_t           drain_data;
  region_e         drain_region;
  priv_e           drain_priv;
  logic            drain_issue;
  logic            complete;
  logic      [3:0] complete_slot;
  word_t           complete_addr;
  logic            sb_err;

  gs_store_buffer #(
      .DEPTH(BUFFER_DEPTH)
  ) u_store_buffer (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_ni),
      .push_i          (push_i),
      .push_addr_i     (push_addr_i),
      .push_size_i     (push_size_i),
      .push_strb_i     (push_strb_i),
      .push_data_i     (push_data_i),
      .push_region_i   (push_region_i),
      .push_priv_i     (push_priv_i),
      .push_seq_i      (push_seq_i),
      .release_i       (release_i),
      .release_seq_i   (release_seq_i),
      .discard_i       (discard_i),
      .full_o          (sb_full_o),
      .empty_o         (sb_empty),
      .released_o      (sb_released),
      .device_o        (sb_device_o),
      .device_busy_o   (sb_device_busy_o),
      .fwd_word_i      (fwd_word_i),
      .fwd_mask_o      (fwd_mask_o),
      .fwd_data_o      (fwd_data_o),
      .fwd_inflight_o  (fwd_inflight_o),
      .probe_word_i    (probe_word_i),
      .probe_inflight_o(probe_inflight_o),
      .device_busy_i   (device_busy_i),
      .drain_valid_o   (drain_valid),
      .drain_slot_o    (drain_slot),
      .drain_addr_o    (drain_addr),
      .drain_size_o    (drain_size),
      .drain_strb_o    (drain_strb),
      .drain_data_o    (drain_data),
      .drain_region_o  (drain_region),
      .drain_priv_o    (drain_priv),
      .drain_issue_i   (drain_issue),
      .drain_done_i    (dtcm_drain_issue_i),
      .complete_i      (complete),
      .complete_slot_i (complete_slot),
      .complete_addr_o (complete_addr),
      .tmr_err_o       (sb_err)
  );

  assign dtcm_drain_valid_o = drain_valid && (drain_region == REGION_DTCM);
  assign dtcm_drain_addr_o  = drain_addr[TCM_ADDR_W+1:2];
  assign dtcm_drain_strb_o  = drain_strb;
  assign dtcm_drain_data_o  = drain_data;

  // ---------------------------------------------------------------------------
  // DRAIN DISPATCH
  // ---------------------------------------------------------------------------
  logic        drain_axi;
  logic        drain_dev;
  logic        wr_free;
  logic        wr_push;
  logic        wr_done;
  logic  [3:0] wr_done_slot;
  logic        wr_done_err;
  logic        dev_push;
  logic        dev_done;
  logic        dev_done_write;
  word_t       dev_done_rdata;
  logic        dev_done_err;
  logic  [3:0] dev_done_slot;

  assign drain_axi = drain_valid
      && ((drain_region == REGION_AXIMEM) || (drain_region == REGION_AXIDEV));
  assign drain_dev = drain_valid && (drain_region == REGION_LDEV);
  assign wr_push = drain_axi && wr_free;
  assign drain_issue = dtcm_drain_issue_i || wr_push || (drain_dev && dev_free_o);

  assign complete = wr_done || (dev_done && dev_done_write);
  assign complete_slot = wr_done ? wr_done_slot : dev_done_slot;

  // Device accesses share the local port, a store drain only when no load
  // is waiting to issue, which the ordering rules already guarantee.
  assign dev_push = (drain_dev && dev_free_o) || dev_load_i;

  // ---------------------------------------------------------------------------
  // AXI MASTER
  // ---------------------------------------------------------------------------
  logic  wr_idle;
  logic  rd_empty;
  logic  rd_done;
  logic  rd_done_device;
  word_t rd_done_data;
  logic  rd_done_err;
  logic  axi_err;
  logic  port_err;
  logic  bus_hold;

  gs_axi_master u_axi_master (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_rst_ni     (core_rst_ni),
      .rsp_hold_i      (bus_hold),
      .wr_free_o       (wr_free),
      .wr_push_i       (wr_push),
      .wr_addr_i       (drain_addr),
      .wr_size_i       (drain_size),
      .wr_strb_i       (drain_strb),
      .wr_data_i       (drain_data),
      .wr_device_i     (drain_region == REGION_AXIDEV),
      .wr_priv_i       (drain_priv),
      .wr_slot_i       (drain_slot),
      .wr_done_o       (wr_done),
      .wr_done_slot_o  (wr_done_slot),
      .wr_done_err_o   (wr_done_err),
      .wr_idle_o       (wr_idle),
      .rd_free_o       (rd_free_o),
      .rd_idle_o       (rd_idle_o),
      .rd_empty_o      (rd_empty),
      .rd_push_i       (rd_push_i),
      .rd_addr_i       (rd_addr_i),
      .rd_size_i       (rd_size_i),
      .rd_device_i     (rd_device_i),
      .rd_priv_i       (rd_priv_i),
      .rd_kill_i       (rd_kill_i),
      .rd_done_o       (rd_done),
      .rd_done_device_o(rd_done_device),
      .rd_done_data_o  (rd_done_data),
      .rd_done_err_o   (rd_done_err),
      .rd_device_busy_o(rd_device_busy_o),
      .axi             (axi),
      .tmr_err_o       (axi_err)
  );

  assign mem_ret_o      = rd_done && !rd_done_device;
  assign mem_ret_data_o = rd_done_data;
  assign mem_ret_err_o  = rd_done_err;

  // ---------------------------------------------------------------------------
  // LOCAL DEVICE PORT
  // ---------------------------------------------------------------------------
  gs_dev_master u_dev_master (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .core_rst_ni (core_rst_ni),
      .free_o      (dev_free_o),
      .push_i      (dev_push),
      .push_write_i(drain_dev),
      .push_addr_i (drain_dev ? drain_addr[15:0] : dev_load_addr_i),
      .push_wdata_i(drain_data),
      .push_strb_i (drain_dev ? drain_strb : dev_load_strb_i),
      .push_slot_i (drain_slot),
      .busy_o      (dev_busy_o),
      .done_o      (dev_done),
      .done_write_o(dev_done_write),
      .done_rdata_o(dev_done_rdata),
      .done_err_o  (dev_done_err),
      .done_slot_o (dev_done_slot),
      .dev         (dev),
      .tmr_err_o   (port_err)
  );

  // ---------------------------------------------------------------------------
  // DEVICE LOAD RETURN AND BUS ERRORS
  // ---------------------------------------------------------------------------
  assign dev_ret_o = (rd_done && rd_done_device) || (dev_done && !dev_done_write);
  assign dev_ret_data_o = (rd_done && rd_done_device) ? rd_done_data : dev_done_rdata;

  logic write_error;
  logic read_error;
  logic report_err;

  assign write_error = (wr_done && wr_done_err) || (dev_done && dev_done_write && dev_done_err);
  assign read_error  = (rd_done && rd_done_device && rd_done_err)
      || (dev_done && !dev_done_write && dev_done_err);

  gs_lsu_report u_report (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_rst_ni     (core_rst_ni),
      .load_corrected_i(load_corrected_i),
      .load_addr_i     (load_addr_i),
      .rmw_corrected_i (rmw_corrected_i),
      .rmw_uncorr_i    (rmw_uncorr_i),
      .rmw_addr_i      (rmw_addr_i),
      .write_error_i   (write_error),
      .write_addr_i    (complete_addr),
      .read_error_i    (read_error),
      .read_addr_i     (dev_pending_addr_i),
      .bus_error_ack_i (bus_error_ack_i),
      .bus_error_irq_o (bus_error_irq_o),
      .bus_error_addr_o(bus_error_addr_o),
      .bus_hold_o      (bus_hold),
      .event_o         (event_o),
      .tmr_err_o       (report_err)
  );

  // ---------------------------------------------------------------------------
  // IDLE
  // ---------------------------------------------------------------------------
  // FENCE waits for an empty buffer. The controlled reset waits only for
  // released stores, because the others are dropped by the reset.
  assign fence_idle_o  = sb_empty && wr_idle && !dev_busy_o;
  assign stores_idle_o = !sb_released && wr_idle && rd_empty && !dev_busy_o;

  assign tmr_err_o     = sb_err || axi_err || port_err || report_err;

endmodule
