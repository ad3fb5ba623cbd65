// Stand-in register file holding codewords, written by the core.
module gs_standin_regfile (
    input logic clk_i
);
  logic [38:0] word_q[32];
endmodule
