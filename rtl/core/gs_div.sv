// Radix-2 restoring divider that holds X for a fixed number of cycles.
module gs_div (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            valid_i,     // live divide in X
    input  logic            flush_i,     // abort
    input  logic            leave_i,     // X moves on at this edge
    input  gs_pkg::div_op_e op_i,
    input  gs_pkg::word_t   dividend_i,
    input  gs_pkg::word_t   divisor_i,
    output logic            stall_o,
    output logic            done_o,
    output gs_pkg::word_t   result_o,
    output logic            err_o
);
  import gs_pkg::*;

  localparam int unsigned COUNT_W = 6;
  localparam logic [COUNT_W-1:0] COUNT_SETUP = COUNT_W'(0);
  localparam logic [COUNT_W-1:0] COUNT_DONE = COUNT_W'(XLEN + 1);

  typedef struct packed {
    word_t remainder;
    word_t quotient;  // dividend bits still to shift in, quotient bits behind them
    word_t divisor;
    logic negate_quotient;
    logic negate_remainder;
  } div_state_t;

  logic       [COUNT_W-1:0] count_q;
  logic       [COUNT_W-1:0] count_d;
  div_state_t               state_q;
  div_state_t               state_d;
  logic                     setup;
  logic                     running;
  logic                     count_err;
  logic                     state_err;

  assign setup   = valid_i && (count_q == COUNT_SETUP);
  assign running = valid_i && (count_q != COUNT_DONE);
  assign stall_o = running;
  assign done_o  = valid_i && (count_q == COUNT_DONE);

  // ---------------------------------------------------------------------------
  // STEP COUNTER
  // ---------------------------------------------------------------------------
  always_comb begin
    if (flush_i || !valid_i) count_d = COUNT_SETUP;
    else if (count_q == COUNT_DONE) count_d = leave_i ? COUNT_SETUP : COUNT_DONE;
    else count_d = count_q + COUNT_W'(1);
  end

  gs_tmr_reg #(
      .WIDTH(COUNT_W)
  ) u_count_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (count_d),
      .q_o   (count_q),
      .err_o (count_err)
  );

  // ---------------------------------------------------------------------------
  // OPERANDS AND STEPS
  // ---------------------------------------------------------------------------
  logic          signed_op;
  logic          dividend_negative;
  logic          divisor_negative;
  logic          divisor_zero;
  logic [XLEN:0] shifted;
  logic [XLEN:0] difference;

  assign signed_op         = (op_i == DIV_DIV) || (op_i == DIV_REM);
  assign dividend_negative = signed_op && dividend_i[XLEN-1];
  assign divisor_negative  = signed_op && divisor_i[XLEN-1];
  assign divisor_zero      = (divisor_i == '0);

  assign shifted           = {state_q.remainder, state_q.quotient[XLEN-1]};
  assign difference        = shifted - {1'b0, state_q.divisor};

  // A divisor of zero never makes the difference negative, so the quotient
  // comes out all ones and the remainder is the dividend. Only the sign
  // correction of the quotient has to be suppressed for it.
  always_comb begin
    state_d = state_q;
    if (setup) begin
      state_d.remainder        = '0;
      state_d.quotient         = dividend_negative ? -dividend_i : dividend_i;
      state_d.divisor          = divisor_negative ? -divisor_i : divisor_i;
      state_d.negate_quotient  = (dividend_negative ^ divisor_negative) && !divisor_zero;
      state_d.negate_remainder = dividend_negative;
    end else if (difference[XLEN]) begin
      state_d.remainder = shifted[XLEN-1:0];
      state_d.quotient  = {state_q.quotient[XLEN-2:0], 1'b0};
    end else begin
      state_d.remainder = difference[XLEN-1:0];
      state_d.quotient  = {state_q.quotient[XLEN-2:0], 1'b1};
    end
  end

  gs_tmr_reg #(
      .WIDTH($bits(div_state_t))
  ) u_state_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (running),
      .d_i   (state_d),
      .q_o   (state_q),
      .err_o (state_err)
  );

  // ---------------------------------------------------------------------------
  // SIGN CORRECTION
  // ---------------------------------------------------------------------------
  logic  want_remainder;
  word_t magnitude;
  logic  negate;

  assign want_remainder = (op_i == DIV_REM) || (op_i == DIV_REMU);
  assign magnitude      = want_remainder ? state_q.remainder : state_q.quotient;
  assign negate         = want_remainder ? state_q.negate_remainder : state_q.negate_quotient;
  assign result_o       = negate ? -magnitude : magnitude;

  assign err_o          = count_err || state_err;

endmodule
