// Register block of the timebase on the local device port.
module gs_timebase_regs
  import gs_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
           gs_dev_if.device              dev,
    input  logic            [      63:0] tb_i,
    input  logic            [      31:0] pps_count_i,
    input  logic            [      63:0] pps_capture_i,
    input  logic            [      63:0] mtime_i,
    input  logic            [NUM_TT-1:0] tt_level_i,
    input  logic            [      31:0] tt_fill_i,
    input  logic                         step_apply_i,
    input  logic            [NUM_TT-1:0] late_i,
    input  logic            [NUM_TT-1:0] overflow_i,
    output logic            [      63:0] step_o,
    output logic            [      63:0] step_inc_o,     // step value plus one
    output logic                         armed_o,
    output logic            [      63:0] mtimecmp_o,
    output logic            [      63:0] tt_time_o,
    output logic            [NUM_TT-1:0] push_o,
    output logic                         push_level_o,
    output logic                         err_o
);

  localparam int unsigned FLAGS_W = 2 * NUM_TT;
  localparam logic [15:0] PUSH_MASK = 16'hFFE3;  // channel number in bits 4:2
  localparam logic [63:0] MTIMECMP_RESET = '1;

  typedef struct packed {
    logic  valid;
    logic  err;
    word_t rdata;
  } response_t;

  logic      [       15:0] offset;
  logic                    word_access;
  logic                    is_push;
  logic                    listed;
  logic                    writable;
  logic                    bad;
  logic                    write;
  logic                    read;
  word_t                   wdata;
  word_t                   read_value;
  response_t               response_d;
  response_t               response_q;

  logic      [       63:0] step_q;
  logic      [       63:0] step_d;
  logic      [       63:0] step_inc_q;
  logic                    armed_q;
  logic                    armed_d;
  logic                    armed_en;
  logic      [       63:0] mtimecmp_q;
  logic      [       63:0] mtimecmp_d;
  logic      [       63:0] tt_time_q;
  logic      [       63:0] tt_time_d;
  logic      [FLAGS_W-1:0] flags_q;
  logic      [FLAGS_W-1:0] flags_clear;
  logic      [FLAGS_W-1:0] flags_d;

  logic      [        6:0] reg_err;

  // DECODE
  assign offset      = dev.req_addr;
  assign wdata       = dev.req_wdata;
  assign word_access = (dev.req_strb == 4'hF);
  assign is_push     = ((offset & PUSH_MASK) == TB_TT_PUSH);

  always_comb begin
    listed   = 1'b1;
    writable = 1'b0;
    case (offset)
      TB_STEP_LO, TB_STEP_HI, TB_STEP_CTRL, TB_MTIMECMP_LO, TB_MTIMECMP_HI, TB_TT_FLAGS,
          TB_TT_TIME_LO, TB_TT_TIME_HI:
      writable = 1'b1;
      TB_TIME_LO, TB_TIME_HI, TB_PPS_COUNT, TB_PPS_CAPTURE_LO, TB_PPS_CAPTURE_HI, TB_MTIME_LO,
          TB_MTIME_HI, TB_TT_LEVEL, TB_TT_FILL:
      writable = 1'b0;
      default: begin
        writable = is_push;
        listed   = is_push;
      end
    endcase
  end

  assign bad   = !word_access || !listed || (dev.req_write && !writable);
  assign write = dev.req_valid && dev.req_write && !bad;
  assign read  = dev.req_valid && !dev.req_write && !bad;

  // READ DATA
  always_comb begin
    case (offset)
      TB_TIME_LO:        read_value = tb_i[31:0];
      TB_TIME_HI:        read_value = tb_i[63:32];
      TB_STEP_LO:        read_value = step_q[31:0];
      TB_STEP_HI:        read_value = step_q[63:32];
      TB_STEP_CTRL:      read_value = word_t'(armed_q);
      TB_PPS_COUNT:      read_value = pps_count_i;
      TB_PPS_CAPTURE_LO: read_value = pps_capture_i[31:0];
      TB_PPS_CAPTURE_HI: read_value = pps_capture_i[63:32];
      TB_MTIME_LO:       read_value = mtime_i[31:0];
      TB_MTIME_HI:       read_value = mtime_i[63:32];
      TB_MTIMECMP_LO:    read_value = mtimecmp_q[31:0];
      TB_MTIMECMP_HI:    read_value = mtimecmp_q[63:32];
      TB_TT_LEVEL:       read_value = word_t'(tt_level_i);
      TB_TT_FILL:        read_value = tt_fill_i;
      TB_TT_FLAGS:       read_value = word_t'(flags_q);
      TB_TT_TIME_LO:     read_value = tt_time_q[31:0];
      TB_TT_TIME_HI:     read_value = tt_time_q[63:32];
      default:           read_value = '0;
    endcase
  end

  // RESPONSE
  assign response_d = '{
          valid: dev.req_valid,
          err: dev.req_valid && bad,
          rdata: read ? read_value : '0
      };

  gs_tmr_reg #(
      .WIDTH($bits(response_t))
  ) u_response_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (response_d),
      .q_o   (response_q),
      .err_o (reg_err[0])
  );

  assign dev.req_ready = 1'b1;
  assign dev.rsp_valid = response_q.valid;
  assign dev.rsp_err   = response_q.err;
  assign dev.rsp_rdata = response_q.rdata;

  // STEP VALUE
  // The step value plus one is kept beside it and built from the write data,
  // because the timebase needs both in the cycle after the write.
  always_comb begin
    step_d = step_q;
    if (write && offset == TB_STEP_LO) step_d[31:0] = wdata;
    if (write && offset == TB_STEP_HI) step_d[63:32] = wdata;
  end

  gs_tmr_reg #(
      .WIDTH(64)
  ) u_step_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (step_d),
      .q_o   (step_q),
      .err_o (reg_err[1])
  );

  gs_tmr_reg #(
      .WIDTH(64),
      .RESET_VALUE(64'd1)
  ) u_step_inc_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (step_d + 64'd1),
      .q_o   (step_inc_q),
      .err_o (reg_err[2])
  );

  // STEP ARM
  // A write in the cycle of an applied step wins over the hardware clear.
  assign armed_en = (write && offset == TB_STEP_CTRL) || step_apply_i;
  assign armed_d  = (write && offset == TB_STEP_CTRL) ? wdata[0] : 1'b0;

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_armed_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (armed_en),
      .d_i   (armed_d),
      .q_o   (armed_q),
      .err_o (reg_err[3])
  );

  // MTIMECMP
  always_comb begin
    mtimecmp_d = mtimecmp_q;
    if (offset == TB_MTIMECMP_LO) mtimecmp_d[31:0] = wdata;
    if (offset == TB_MTIMECMP_HI) mtimecmp_d[63:32] = wdata;
  end

  gs_tmr_reg #(
      .WIDTH(64),
      .RESET_VALUE(MTIMECMP_RESET)
  ) u_mtimecmp_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (write),
      .d_i   (mtimecmp_d),
      .q_o   (mtimecmp_q),
      .err_o (reg_err[4])
  );

  // TIME TAG SETUP
  always_comb begin
    tt_time_d = tt_time_q;
    if (offset == TB_TT_TIME_LO) tt_time_d[31:0] = wdata;
    if (offset == TB_TT_TIME_HI) tt_time_d[63:32] = wdata;
  end

  gs_tmr_reg #(
      .WIDTH(64)
  ) u_tt_time_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (write),
      .d_i   (tt_time_d),
      .q_o   (tt_time_q),
      .err_o (reg_err[5])
  );

  for (genvar channel = 0; channel < NUM_TT; channel++) begin : g_push
    assign push_o[channel] = write && is_push && (offset[4:2] == 3'(channel));
  end

  assign push_level_o = wdata[0];

  // FLAGS
  // A clear and a set in the same cycle leave the flag set.
  assign flags_clear  = (write && offset == TB_TT_FLAGS) ? wdata[FLAGS_W-1:0] : '0;
  assign flags_d      = (flags_q & ~flags_clear) | {overflow_i, late_i};

  gs_tmr_reg #(
      .WIDTH(FLAGS_W)
  ) u_flags_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (flags_d),
      .q_o   (flags_q),
      .err_o (reg_err[6])
  );

  assign step_o     = step_q;
  assign step_inc_o = step_inc_q;
  assign armed_o    = armed_q;
  assign mtimecmp_o = mtimecmp_q;
  assign tt_time_o  = tt_time_q;
  assign err_o      = |reg_err;

endmodule
