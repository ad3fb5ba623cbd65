// Bound checks for gs_tmr_reg: the voted value follows a fault-free shadow.
module gs_tmr_reg_checker #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             en_i,
    input logic [WIDTH-1:0] d_i,
    input logic [WIDTH-1:0] q_o
);

  logic [WIDTH-1:0] shadow_q;
  logic             shadow_valid_q;

  // Fault-free copy, valid from the first reset edge on
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_q       <= RESET_VALUE;
      shadow_valid_q <= 1'b1;
    end else if (shadow_valid_q && en_i) begin
      shadow_q <= d_i;
    end
  end

  // With at most one upset per bit per cycle the vote never moves
  voted_matches_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_valid_q |-> q_o == shadow_q)
  else $error("gs_tmr_reg %m: voted %h, fault-free %h", q_o, shadow_q);

endmodule

bind gs_tmr_reg gs_tmr_reg_checker #(
    .WIDTH(WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (en_i),
    .d_i    (d_i),
    .q_o    (q_o)
);
