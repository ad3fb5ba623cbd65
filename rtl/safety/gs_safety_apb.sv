// APB4 register block of the safety manager and its TCM load window.
module gs_safety_apb
  import gs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    gs_apb_if.slave apb,
    gs_window_if.master itcm_window,
    gs_window_if.master dtcm_window,
    // Status and register values
    input logic released_i,
    input logic fatal_i,
    input logic init_done_i,
    input logic resetting_i,
    input logic window_closed_i,  // core running, or released stores still draining
    input logic wdt_enabled_i,
    input logic [17:0] fatal_cause_i,
    input logic [31:0] drain_limit_i,
    input logic [31:0] wdt_open_i,
    input logic [31:0] wdt_close_i,
    input logic [1:0] wdt_ctrl_i,
    input logic [31:0] wdt_count_i,
    input logic [4:0] log_count_i,
    input logic [31:0] log_lost_i,
    input err_event_t log_head_i,
    input logic [63:0] log_stamp_i,
    input logic [NUM_UNITS-1:0][3:0][SM_COUNTER_W-1:0] counters_i,
    // Write strobes
    output logic [31:0] wdata_o,
    output logic cmd_run_o,
    output logic cmd_reset_o,
    output logic drain_limit_we_o,
    output logic wdt_open_we_o,
    output logic wdt_close_we_o,
    output logic wdt_ctrl_we_o,
    output logic wdt_kick_o,
    output logic log_pop_o,
    output logic window_busy_o,  // transfer accepted and not yet answered
    output logic tmr_err_o
);

  localparam logic [2:0] WINDOW_TAG = 3'b010;  // offsets 0x4_0000 to 0x5_FFFF
  localparam int unsigned DTCM_SELECT = 16;

  typedef enum logic [1:0] {
    WIN_IDLE,
    WIN_REQ,
    WIN_READ,
    WIN_DONE
  } window_e;

  typedef struct packed {
    logic cmd_run;
    logic cmd_reset;
    logic drain_limit;
    logic wdt_open;
    logic wdt_close;
    logic wdt_ctrl;
    logic wdt_kick;
    logic log_pop;
  } strobes_t;

  typedef struct packed {
    logic      write;
    logic      in_window;
    logic      window_bad;  // partial strobe or unaligned
    logic      to_dtcm;
    tcm_addr_t word;
  } request_t;

  logic [APB_ADDR_W-1:0] offset;
  logic setup;
  logic access;
  logic write;

  assign offset = apb.paddr;
  assign setup  = apb.psel && !apb.penable;
  assign access = apb.psel && apb.penable;
  assign write  = apb.pwrite;

  // REGISTER DECODE
  logic mapped;
  logic writable;
  logic lockable;
  logic is_command;
  logic is_kick;
  logic in_counters;
  logic [31:0] value;
  logic [3:0] counter_unit;
  logic [1:0] counter_class;

  assign counter_unit = offset[7:4];
  assign counter_class = offset[3:2];
  assign in_counters   = (offset[19:8] == SM_COUNTERS[19:8]) && (counter_unit < 4'(NUM_UNITS))
      && (offset[1:0] == 2'b00);

  always_comb begin
    mapped     = 1'b1;
    writable   = 1'b0;
    lockable   = 1'b0;
    is_command = 1'b0;
    is_kick    = 1'b0;
    value      = '0;
    case (offset)
      SM_ID: value = SM_ID_VALUE;
      SM_STATUS: value = {27'b0, wdt_enabled_i, resetting_i, init_done_i, fatal_i, released_i};
      SM_COMMAND: begin
        writable   = 1'b1;
        is_command = 1'b1;
      end
      SM_FATAL_CAUSE: value = 32'(fatal_cause_i);
      SM_DRAIN_LIMIT: begin
        writable = 1'b1;
        value    = drain_limit_i;
      end
      SM_WDT_OPEN: begin
        writable = 1'b1;
        lockable = 1'b1;
        value    = wdt_open_i;
      end
      SM_WDT_CLOSE: begin
        writable = 1'b1;
        lockable = 1'b1;
        value    = wdt_close_i;
      end
      SM_WDT_CTRL: begin
        writable = 1'b1;
        lockable = 1'b1;
        value    = 32'(wdt_ctrl_i);
      end
      SM_WDT_KICK: begin
        writable = 1'b1;
        is_kick  = 1'b1;
      end
      SM_WDT_COUNT: value = wdt_count_i;
      SM_LOG_COUNT: value = 32'(log_count_i);
      SM_LOG_LOST: value = log_lost_i;
      SM_LOG_POP: writable = 1'b1;
      SM_LOG_INFO: begin
        value = {log_head_i.valid, 21'b0, log_head_i.err_class, 4'b0, log_head_i.unit};
      end
      SM_LOG_ADDR: value = log_head_i.addr;
      SM_LOG_STAMP_LO: value = log_stamp_i[31:0];
      SM_LOG_STAMP_HI: value = log_stamp_i[63:32];
      default: begin
        mapped = in_counters;
        if (in_counters) value = 32'(counters_i[counter_unit][counter_class]);
      end
    endcase
  end

  // REGISTER ERRORS
  logic strobe_bad;
  logic command_bad;
  logic kick_bad;
  logic reg_error;

  assign strobe_bad = write && (apb.pstrb != 4'hF);
  assign command_bad = (apb.pwdata[31:16] != SM_COMMAND_KEY) || (apb.pwdata[15:2] != '0)
      || !((apb.pwdata[1:0] == SM_CMD_RUN) || (apb.pwdata[1:0] == SM_CMD_RESET))
      || ((apb.pwdata[1:0] == SM_CMD_RESET) && resetting_i);
  assign kick_bad = (apb.pwdata != SM_WDT_KEY) || !wdt_enabled_i;
  assign reg_error = !mapped || (write && (strobe_bad || !writable || (lockable && wdt_enabled_i)
      || (is_command && command_bad) || (is_kick && kick_bad)));

  // SETUP CAPTURE
  // Writes are decoded in the setup cycle like the read answer, and only
  // registered strobes and data act in the access cycle.
  strobes_t strobe_next;
  strobes_t strobe_q;
  request_t request_next;
  request_t request_q;
  word_t wdata_q;
  logic window_start_next;
  logic window_start_q;  // first access cycle of a window transfer

  always_comb begin
    strobe_next = '0;
    if (setup && write && !reg_error) begin
      strobe_next.cmd_run     = is_command && (apb.pwdata[1:0] == SM_CMD_RUN);
      strobe_next.cmd_reset   = is_command && (apb.pwdata[1:0] == SM_CMD_RESET);
      strobe_next.drain_limit = offset == SM_DRAIN_LIMIT;
      strobe_next.wdt_open    = offset == SM_WDT_OPEN;
      strobe_next.wdt_close   = offset == SM_WDT_CLOSE;
      strobe_next.wdt_ctrl    = offset == SM_WDT_CTRL;
      strobe_next.wdt_kick    = is_kick;
      strobe_next.log_pop     = offset == SM_LOG_POP;
    end
  end

  assign request_next = '{
          write: write,
          in_window: offset[APB_ADDR_W-1-:3] == WINDOW_TAG,
          window_bad: strobe_bad || (offset[1:0] != 2'b00),
          to_dtcm: offset[DTCM_SELECT],
          word: offset[TCM_ADDR_W+1:2]
      };
  assign window_start_next = setup && request_next.in_window;

  // WINDOW SEQUENCE
  window_e state_q;
  logic [$bits(window_e)-1:0] state_bits;
  window_e state_next;
  logic window_init;
  logic window_error;
  logic gnt;
  logic rvalid;
  word_t rdata_q;
  logic rerr_q;
  logic capture;

  assign state_q = window_e'(state_bits);
  assign window_init = request_q.to_dtcm ? dtcm_window.init_done : itcm_window.init_done;
  assign window_error = request_q.window_bad || window_closed_i || !init_done_i || !window_init;
  assign gnt = request_q.to_dtcm ? dtcm_window.gnt : itcm_window.gnt;
  assign rvalid = request_q.to_dtcm ? dtcm_window.rvalid : itcm_window.rvalid;
  assign capture = (state_q == WIN_READ) && rvalid;

  always_comb begin
    state_next = state_q;
    case (state_q)
      WIN_IDLE: if (window_start_q && !window_error) state_next = WIN_REQ;
      WIN_REQ:  if (gnt) state_next = request_q.write ? WIN_DONE : WIN_READ;
      WIN_READ: if (rvalid) state_next = WIN_DONE;
      default:  state_next = WIN_IDLE;
    endcase
  end

  assign window_busy_o     = (state_q != WIN_IDLE);
  assign itcm_window.req   = (state_q == WIN_REQ) && !request_q.to_dtcm;
  assign itcm_window.we    = request_q.write;
  assign itcm_window.addr  = request_q.word;
  assign itcm_window.wdata = wdata_q;
  assign dtcm_window.req   = (state_q == WIN_REQ) && request_q.to_dtcm;
  assign dtcm_window.we    = request_q.write;
  assign dtcm_window.addr  = request_q.word;
  assign dtcm_window.wdata = wdata_q;

  // RESPONSE
  // A register access answers from the decode of the cycle before, which
  // keeps paddr off prdata and pslverr. APB holds the request from the setup
  // cycle on, so that decode belongs to the transfer.
  logic  window_ready;
  logic  window_slverr;
  logic  answer_error_q;
  word_t answer_value_q;

  assign window_ready  = (state_q == WIN_DONE) || ((state_q == WIN_IDLE) && window_error);
  assign window_slverr = (state_q == WIN_IDLE) || (!request_q.write && rerr_q);

  always_comb begin
    apb.pready  = 1'b0;
    apb.pslverr = 1'b0;
    apb.prdata  = '0;
    if (rst_ni && access) begin
      if (request_q.in_window) begin
        apb.pready  = window_ready;
        apb.pslverr = window_ready && window_slverr;
        if (window_ready && !window_slverr && !request_q.write) apb.prdata = rdata_q;
      end else begin
        apb.pready  = 1'b1;
        apb.pslverr = answer_error_q;
        if (!answer_error_q && !request_q.write) apb.prdata = answer_value_q;
      end
    end
  end

  // WRITE STROBES
  // A reset command is checked again against the reset state of the access
  // cycle, because a watchdog fault can start a sequence after the setup.
  assign wdata_o          = wdata_q;
  assign cmd_run_o        = strobe_q.cmd_run;
  assign cmd_reset_o      = strobe_q.cmd_reset && !resetting_i;
  assign drain_limit_we_o = strobe_q.drain_limit;
  assign wdt_open_we_o    = strobe_q.wdt_open;
  assign wdt_close_we_o   = strobe_q.wdt_close;
  assign wdt_ctrl_we_o    = strobe_q.wdt_ctrl;
  assign wdt_kick_o       = strobe_q.wdt_kick;
  assign log_pop_o        = strobe_q.log_pop;

  // REGISTERS
  logic [6:0] err;

  gs_tmr_reg #(
      .WIDTH($bits(window_e)),
      .RESET_VALUE(WIN_IDLE)
  ) u_state_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (state_next),
      .q_o   (state_bits),
      .err_o (err[0])
  );

  gs_tmr_reg #(
      .WIDTH(XLEN)
  ) u_rdata_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (capture),
      .d_i   (request_q.to_dtcm ? dtcm_window.rdata : itcm_window.rdata),
      .q_o   (rdata_q),
      .err_o (err[1])
  );

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_rerr_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (capture),
      .d_i   (request_q.to_dtcm ? dtcm_window.rerr : itcm_window.rerr),
      .q_o   (rerr_q),
      .err_o (err[2])
  );

  // An access phase held across a reset is refused, because the decode of
  // its setup cycle was lost in the reset
  gs_tmr_reg #(
      .WIDTH      (1 + XLEN),
      .RESET_VALUE({1'b1, {XLEN{1'b0}}})
  ) u_answer_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   ({reg_error, value}),
      .q_o   ({answer_error_q, answer_value_q}),
      .err_o (err[3])
  );

  gs_tmr_reg #(
      .WIDTH(1 + $bits(strobes_t))
  ) u_strobe_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   ({window_start_next, strobe_next}),
      .q_o   ({window_start_q, strobe_q}),
      .err_o (err[4])
  );

  gs_tmr_reg #(
      .WIDTH($bits(request_t))
  ) u_request_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (setup),
      .d_i   (request_next),
      .q_o   (request_q),
      .err_o (err[5])
  );

  gs_tmr_reg #(
      .WIDTH(XLEN)
  ) u_wdata_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (setup),
      .d_i   (apb.pwdata),
      .q_o   (wdata_q),
      .err_o (err[6])
  );

  assign tmr_err_o = |err;

endmodule
