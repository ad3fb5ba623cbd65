// Stand-in triplicated register with feedback voting.
module gs_tmr_reg #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);
  logic [WIDTH-1:0] rep_a_q;
  logic [WIDTH-1:0] rep_b_q;
  logic [WIDTH-1:0] rep_c_q;
  logic [WIDTH-1:0] next;

  assign q_o  = (rep_a_q & rep_b_q) | (rep_a_q & rep_c_q) | (rep_b_q & rep_c_q);
  assign next = we_i ? d_i : q_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rep_a_q <= RESET_VALUE;
      rep_b_q <= RESET_VALUE;
      rep_c_q <= RESET_VALUE;
    end else begin
      rep_a_q <= next;
      rep_b_q <= next;
      rep_c_q <= next;
    end
  end
endmodule
