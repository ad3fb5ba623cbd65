// Controlled reset sequence of the core: quiesce, drain, reset pulse.
module gs_safety_reset
  import gs_pkg::*;
#(
    parameter int unsigned RESET_CYCLES = 4
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        start_i,
    input  logic        stores_idle_i,
    input  logic        limit_we_i,
    input  logic [31:0] wdata_i,
    output logic [31:0] limit_o,
    output logic        quiesce_o,
    output logic        ctrl_reset_o,
    output logic        timeout_o,
    output logic        tmr_err_o
);

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_DRAIN,
    SEQ_RESET,
    SEQ_HALT    // drain timed out, held until rst_ni
  } seq_e;

  seq_e state_q;
  logic [$bits(seq_e)-1:0] state_bits;
  seq_e state_next;
  logic [31:0] count_q;
  logic [31:0] count_next;
  logic [31:0] limit_q;
  logic reached_q;  // count_q >= limit_q, formed a cycle early

  // SEQUENCE
  // The count numbers drain cycles from one, then reset cycles from one.
  always_comb begin
    state_next = state_q;
    count_next = count_q + 32'd1;
    timeout_o  = 1'b0;
    case (state_q)
      SEQ_IDLE: begin
        count_next = 32'd1;
        if (start_i) state_next = SEQ_DRAIN;
      end
      SEQ_DRAIN: begin
        if (stores_idle_i) begin
          state_next = SEQ_RESET;
          count_next = 32'd1;
        end else if (reached_q) begin
          state_next = SEQ_HALT;
          timeout_o  = 1'b1;
        end
      end
      SEQ_RESET: begin
        if (count_q == RESET_CYCLES) state_next = SEQ_IDLE;
      end
      default: count_next = count_q;
    endcase
  end

  // REGISTERS
  logic [ 3:0] err;
  logic [31:0] limit_next;

  assign limit_next = limit_we_i ? wdata_i : limit_q;

  gs_tmr_reg #(
      .WIDTH(1)
  ) u_reached_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (count_next >= limit_next),
      .q_o   (reached_q),
      .err_o (err[3])
  );

  gs_tmr_reg #(
      .WIDTH($bits(seq_e)),
      .RESET_VALUE(SEQ_IDLE)
  ) u_state_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (state_next),
      .q_o   (state_bits),
      .err_o (err[0])
  );

  gs_tmr_reg #(
      .WIDTH(32)
  ) u_count_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (count_next),
      .q_o   (count_q),
      .err_o (err[1])
  );

  gs_tmr_reg #(
      .WIDTH(32),
      .RESET_VALUE(SM_DRAIN_LIMIT_RESET)
  ) u_limit_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (limit_we_i),
      .d_i   (wdata_i),
      .q_o   (limit_q),
      .err_o (err[2])
  );

  assign state_q      = seq_e'(state_bits);
  assign limit_o      = limit_q;
  assign quiesce_o    = state_q != SEQ_IDLE;
  assign ctrl_reset_o = state_q == SEQ_RESET;
  assign tmr_err_o    = |err;

endmodule
