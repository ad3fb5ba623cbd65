// Formal harness of the safety manager APB slave with a protocol master and window stand-ins.
module gs_safety_apb_fv
  import gs_pkg::*;
(
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic                                               psel,
    input logic                                               penable,
    input logic                                               pwrite,
    input logic       [APB_ADDR_W-1:0]                        paddr,
    input logic       [           2:0]                        pprot,
    input logic       [           3:0]                        pstrb,
    input logic       [APB_DATA_W-1:0]                        pwdata,
    input logic                                               itcm_gnt,
    input logic                                               itcm_rvalid,
    input word_t                                              itcm_rdata,
    input logic                                               itcm_rerr,
    input logic                                               itcm_init_done,
    input logic                                               dtcm_gnt,
    input logic                                               dtcm_rvalid,
    input word_t                                              dtcm_rdata,
    input logic                                               dtcm_rerr,
    input logic                                               dtcm_init_done,
    input logic                                               released,
    input logic                                               fatal,
    input logic                                               init_done,
    input logic                                               resetting,
    input logic                                               window_closed,
    input logic                                               wdt_enabled,
    input logic       [          17:0]                        fatal_cause,
    input logic       [          31:0]                        drain_limit,
    input logic       [          31:0]                        wdt_open,
    input logic       [          31:0]                        wdt_close,
    input logic       [           1:0]                        wdt_ctrl,
    input logic       [          31:0]                        wdt_count,
    input logic       [           4:0]                        log_count,
    input logic       [          31:0]                        log_lost,
    input err_event_t                                         log_head,
    input logic       [          63:0]                        log_stamp,
    input logic       [ NUM_UNITS-1:0][3:0][SM_COUNTER_W-1:0] counters
);

  localparam int unsigned GNT_BOUND = 3;  // cycles a window request waits at most
  localparam int unsigned RVALID_BOUND = 3;  // cycles from a read grant to its data at most
  localparam int unsigned ANSWER_BOUND = 1 + GNT_BOUND + RVALID_BOUND;

  gs_apb_if apb ();
  gs_window_if itcm_window ();
  gs_window_if dtcm_window ();

  logic [31:0] wdata;
  logic [ 7:0] strobes;
  logic        tmr_err;

  assign apb.psel              = psel;
  assign apb.penable           = penable;
  assign apb.pwrite            = pwrite;
  assign apb.paddr             = paddr;
  assign apb.pprot             = pprot;
  assign apb.pstrb             = pstrb;
  assign apb.pwdata            = pwdata;
  assign itcm_window.gnt       = itcm_gnt;
  assign itcm_window.rvalid    = itcm_rvalid;
  assign itcm_window.rdata     = itcm_rdata;
  assign itcm_window.rerr      = itcm_rerr;
  assign itcm_window.init_done = itcm_init_done;
  assign dtcm_window.gnt       = dtcm_gnt;
  assign dtcm_window.rvalid    = dtcm_rvalid;
  assign dtcm_window.rdata     = dtcm_rdata;
  assign dtcm_window.rerr      = dtcm_rerr;
  assign dtcm_window.init_done = dtcm_init_done;

  gs_safety_apb dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb             (apb),
      .itcm_window     (itcm_window),
      .dtcm_window     (dtcm_window),
      .released_i      (released),
      .fatal_i         (fatal),
      .init_done_i     (init_done),
      .resetting_i     (resetting),
      .window_closed_i (window_closed),
      .wdt_enabled_i   (wdt_enabled),
      .fatal_cause_i   (fatal_cause),
      .drain_limit_i   (drain_limit),
      .wdt_open_i      (wdt_open),
      .wdt_close_i     (wdt_close),
      .wdt_ctrl_i      (wdt_ctrl),
      .wdt_count_i     (wdt_count),
      .log_count_i     (log_count),
      .log_lost_i      (log_lost),
      .log_head_i      (log_head),
      .log_stamp_i     (log_stamp),
      .counters_i      (counters),
      .wdata_o         (wdata),
      .cmd_run_o       (strobes[7]),
      .cmd_reset_o     (strobes[6]),
      .drain_limit_we_o(strobes[5]),
      .wdt_open_we_o   (strobes[4]),
      .wdt_close_we_o  (strobes[3]),
      .wdt_ctrl_we_o   (strobes[2]),
      .wdt_kick_o      (strobes[1]),
      .log_pop_o       (strobes[0]),
      .tmr_err_o       (tmr_err)
  );

  // BUS STATE
  logic access;
  logic setup;
  logic waiting;
  logic done;
  logic in_window;
  logic started_q = 1'b0;

  assign access    = psel && penable;
  assign setup     = psel && !penable;
  assign waiting   = access && !apb.pready;
  assign done      = access && apb.pready;
  assign in_window = paddr[APB_ADDR_W-1-:3] == SM_ITCM_WINDOW[APB_ADDR_W-1-:3];

  // APB MASTER
  // An access cycle follows a setup cycle or a waiting access cycle, and the
  // transfer is held stable until pready. A reset does not end a held
  // transfer.
  logic                  hold_q = 1'b0;
  logic                  done_q = 1'b0;
  logic                  pwrite_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic [           3:0] pstrb_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic                  resetting_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    hold_q    <= setup || waiting;
    done_q    <= done;
    pwrite_q  <= pwrite;
    paddr_q   <= paddr;
    pstrb_q   <= pstrb;
    pwdata_q  <= pwdata;
    resetting_q <= resetting;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (penable) assume (psel && hold_q);
    if (hold_q) assume (access);
    if (done_q) assume (!penable);
`ifndef UNSTABLE_TRANSFER
    if (hold_q)
      assume (pwrite == pwrite_q && paddr == paddr_q && pstrb == pstrb_q && pwdata == pwdata_q);
`endif
  end

  // WINDOW STAND-INS
  // A grant comes within GNT_BOUND cycles of the request and read data within
  // RVALID_BOUND cycles of a read grant.
  logic [3:0] req_age_q = '0;
  logic [3:0] read_age_q = '0;
  logic       read_pending_q = 1'b0;
  logic       read_dtcm_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_age_q      <= '0;
      read_age_q     <= '0;
      read_pending_q <= 1'b0;
    end else begin
      req_age_q <= ((itcm_window.req && !itcm_gnt) || (dtcm_window.req && !dtcm_gnt)) ? req_age_q + 4'd1 : '0;
      if (itcm_gnt && !itcm_window.we || dtcm_gnt && !dtcm_window.we) begin
        read_pending_q <= 1'b1;
        read_dtcm_q    <= dtcm_gnt;
        read_age_q     <= '0;
      end else if (itcm_rvalid || dtcm_rvalid) begin
        read_pending_q <= 1'b0;
      end else if (read_pending_q) begin
        read_age_q <= read_age_q + 4'd1;
      end
    end
  end

  always_comb begin
    if (itcm_gnt) assume (itcm_window.req);
    if (dtcm_gnt) assume (dtcm_window.req);
    if (req_age_q == 4'(GNT_BOUND - 1)) assume (!itcm_window.req || itcm_gnt);
    if (req_age_q == 4'(GNT_BOUND - 1)) assume (!dtcm_window.req || dtcm_gnt);
    if (itcm_rvalid) assume (read_pending_q && !read_dtcm_q);
    if (dtcm_rvalid) assume (read_pending_q && read_dtcm_q);
    if (read_pending_q && read_age_q == 4'(RVALID_BOUND - 1)) assume (itcm_rvalid || dtcm_rvalid);
  end

  // PERFORMED WRITES
  // A register write is performed when exactly the strobe of the addressed
  // register fires with the transfer data. A well-formed reset command whose
  // access cycle meets the start of a controlled reset is dropped without an
  // error, and counts as performed because the reset it asks for runs. A
  // window write is performed when its request is granted with the transfer
  // address and data.
  logic [7:0] expected;
  logic       reset_absorbed;
  logic       register_performed;
  logic       window_grant;
  logic       window_performed_q = 1'b0;
  logic       window_requested_q = 1'b0;
  logic [3:0] waited_q = '0;

  always_comb begin
    expected    = '0;
    expected[7] = paddr == SM_COMMAND && pwdata[1:0] == SM_CMD_RUN;
    expected[6] = paddr == SM_COMMAND && pwdata[1:0] == SM_CMD_RESET;
    expected[5] = paddr == SM_DRAIN_LIMIT;
    expected[4] = paddr == SM_WDT_OPEN;
    expected[3] = paddr == SM_WDT_CLOSE;
    expected[2] = paddr == SM_WDT_CTRL;
    expected[1] = paddr == SM_WDT_KICK;
    expected[0] = paddr == SM_LOG_POP;
  end

  assign reset_absorbed = expected[6] && pwdata[31:16] == SM_COMMAND_KEY && pwdata[15:2] == '0
      && pstrb == 4'hF && resetting && !resetting_q && strobes == '0;
  assign register_performed = expected != '0 && wdata == pwdata && (strobes == expected || reset_absorbed);
  assign window_grant = paddr[16]
      ? (dtcm_gnt && dtcm_window.we && dtcm_window.addr == paddr[15:2] && dtcm_window.wdata == pwdata)
      : (itcm_gnt && itcm_window.we && itcm_window.addr == paddr[15:2] && itcm_window.wdata == pwdata);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !waiting) begin
      window_performed_q <= 1'b0;
      window_requested_q <= 1'b0;
      waited_q           <= '0;
    end else begin
      window_performed_q <= window_performed_q || window_grant;
      window_requested_q <= window_requested_q || itcm_window.req || dtcm_window.req;
      waited_q           <= waited_q + 4'd1;
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      transfer_answered : assert (!waiting || waited_q < 4'(ANSWER_BOUND));
      strobe_only_when_accepted :
      assert (strobes == '0 || done && pwrite && !apb.pslverr && !in_window);
      request_only_in_transfer :
      assert (!(itcm_window.req || dtcm_window.req) || waiting && in_window);
      write_performed_or_refused :
      assert (!(done && pwrite) || apb.pslverr != (in_window ? window_performed_q : register_performed));
      refused_write_never_requested :
      assert (!(done && pwrite && apb.pslverr) || !window_requested_q);
    end
  end

endmodule
