// Triplicated register with feedback voting and a disagreement flag.
module gs_tmr_reg #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o,
    output logic             err_o
);

  // The keep attributes on the wires and on the processes stop synthesis
  // from merging the three identical replicas into one flop
  (* keep *) logic [WIDTH-1:0] rep_a_q;
  (* keep *) logic [WIDTH-1:0] rep_b_q;
  (* keep *) logic [WIDTH-1:0] rep_c_q;

  logic [WIDTH-1:0] voted;
  logic [WIDTH-1:0] next;

  // VOTE
  assign voted = (rep_a_q & rep_b_q) | (rep_b_q & rep_c_q) | (rep_a_q & rep_c_q);
  assign next  = en_i ? d_i : voted;
  assign q_o   = voted;
  assign err_o = |((rep_a_q ^ rep_b_q) | (rep_b_q ^ rep_c_q));

  // REPLICAS
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) rep_a_q <= RESET_VALUE;
    else rep_a_q <= next;
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) rep_b_q <= RESET_VALUE;
    else rep_b_q <= next;
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) rep_c_q <= RESET_VALUE;
    else rep_c_q <= next;
  end

endmodule
