// Three-stage 32x32 multiplier with the carry-propagate add in M.
module gs_mul (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            x_take_i,    // X-to-M register takes a multiply
    input  gs_pkg::mul_op_e x_op_i,
    input  gs_pkg::word_t   x_a_i,
    input  gs_pkg::word_t   x_b_i,
    input  logic            m_take_i,    // M-to-W register takes a multiply
    input  gs_pkg::mul_op_e w_op_i,
    output gs_pkg::word_t   w_result_o,
    output logic            m_err_o,
    output logic            w_err_o
);
  import gs_pkg::*;

  localparam int unsigned HALF_W = XLEN / 2;
  localparam int unsigned PROD_W = 2 * XLEN;
  localparam int unsigned ROWS = 6;

  typedef logic [PROD_W-1:0] prod_t;

  typedef struct packed {
    prod_t sum;
    prod_t carry;
  } carry_save_t;

  // ---------------------------------------------------------------------------
  // X: PARTIAL PRODUCTS
  // ---------------------------------------------------------------------------
  logic                   a_negative;
  logic                   b_negative;
  logic        [XLEN-1:0] product_low_low;
  logic        [XLEN-1:0] product_low_high;
  logic        [XLEN-1:0] product_high_low;
  logic        [XLEN-1:0] product_high_high;
  prod_t       [ROWS-1:0] row;
  prod_t                  level1_sum_a;
  prod_t                  level1_carry_a;
  prod_t                  level1_sum_b;
  prod_t                  level1_carry_b;
  prod_t                  level2_sum;
  prod_t                  level2_carry;
  carry_save_t            x_partial;

  assign a_negative = x_a_i[XLEN-1] && (x_op_i == MUL_MULH || x_op_i == MUL_MULHSU);
  assign b_negative = x_b_i[XLEN-1] && (x_op_i == MUL_MULH);

  assign product_low_low = x_a_i[HALF_W-1:0] * x_b_i[HALF_W-1:0];
  assign product_low_high = x_a_i[HALF_W-1:0] * x_b_i[XLEN-1:HALF_W];
  assign product_high_low = x_a_i[XLEN-1:HALF_W] * x_b_i[HALF_W-1:0];
  assign product_high_high = x_a_i[XLEN-1:HALF_W] * x_b_i[XLEN-1:HALF_W];

  // A negative operand weighs -2^32 in its sign bit, so the other operand,
  // shifted up one word, is subtracted as its complement plus one. Both
  // increments ride in the last row.
  assign row[0] = {product_high_high, product_low_low};
  assign row[1] = {{HALF_W{1'b0}}, product_low_high, {HALF_W{1'b0}}};
  assign row[2] = {{HALF_W{1'b0}}, product_high_low, {HALF_W{1'b0}}};
  assign row[3] = a_negative ? {~x_b_i, {XLEN{1'b0}}} : '0;
  assign row[4] = b_negative ? {~x_a_i, {XLEN{1'b0}}} : '0;
  assign row[5] = {
    {(XLEN - 2) {1'b0}}, a_negative && b_negative, a_negative ^ b_negative, {XLEN{1'b0}}
  };

  // Carry-save reduction, six rows to two
  function automatic carry_save_t compress(input prod_t first, input prod_t second,
                                           input prod_t third);
    carry_save_t out;
    out.sum   = first ^ second ^ third;
    out.carry = ((first & second) | (second & third) | (first & third)) << 1;
    return out;
  endfunction

  always_comb begin
    {level1_sum_a, level1_carry_a} = compress(row[0], row[1], row[2]);
    {level1_sum_b, level1_carry_b} = compress(row[3], row[4], row[5]);
    {level2_sum, level2_carry}     = compress(level1_sum_a, level1_carry_a, level1_sum_b);
    x_partial                      = compress(level2_sum, level2_carry, level1_carry_b);
  end

  // ---------------------------------------------------------------------------
  // M: FINAL ADD
  // ---------------------------------------------------------------------------
  carry_save_t m_partial_q;
  prod_t       m_product;

  gs_tmr_reg #(
      .WIDTH($bits(carry_save_t))
  ) u_m_partial_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (x_take_i),
      .d_i   (x_partial),
      .q_o   (m_partial_q),
      .err_o (m_err_o)
  );

  assign m_product = m_partial_q.sum + m_partial_q.carry;

  // ---------------------------------------------------------------------------
  // W: WORD SELECT
  // ---------------------------------------------------------------------------
  prod_t w_product_q;

  gs_tmr_reg #(
      .WIDTH(PROD_W)
  ) u_w_product_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (m_take_i),
      .d_i   (m_product),
      .q_o   (w_product_q),
      .err_o (w_err_o)
  );

  assign w_result_o = (w_op_i == MUL_MUL) ? w_product_q[XLEN-1:0] : w_product_q[PROD_W-1:XLEN];

endmodule
