// Formal stand-in for the RAM macro that keeps the word at one watched address.
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  // The watched address starts free and holds, and the harness ties it to its
  // own. other_word is left undriven, so the solver picks it anew every cycle.
  logic [10:0] watch_addr;
  logic [38:0] other_word;

  logic [38:0] word_q;
  logic        watched;

  assign watched = addr_in == watch_addr;

  always_ff @(posedge clk) begin
    watch_addr <= watch_addr;
    if (ce_in) begin
      if (we_in && watched) word_q <= wd_in;
      rd_out <= watched ? word_q : other_word;
    end
  end

endmodule
