// Formal harness of the journal entry decoder: every codeword with one or two flipped bits.
module gs_journal_decoder_fv
  import gs_pkg::*;
(
    input logic                      clk_i,
    input logic [JOURNAL_DATA_W-1:0] data,
    input logic [               5:0] first,
    input logic [               5:0] second,
    input logic                      two
);

  typedef logic [JOURNAL_CODE_W-1:0] journal_code_t;

  journal_code_t                      code;
  journal_code_t                      mask;
  journal_code_t                      unused_fixed;
  logic          [JOURNAL_DATA_W-1:0] decoded;
  logic                               single;
  logic                               double;

  gs_secded_enc #(
      .DATA_W(JOURNAL_DATA_W)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  assign mask = (journal_code_t'(1) << first) | (two ? journal_code_t'(1) << second : '0);

  gs_secded_dec #(
      .DATA_W(JOURNAL_DATA_W)
  ) u_dec (
      .code_i  (code ^ mask),
      .data_o  (decoded),
      .code_o  (unused_fixed),
      .single_o(single),
      .double_o(double)
  );

  always @(*) assume (first < 6'(JOURNAL_CODE_W) && second < 6'(JOURNAL_CODE_W) && first != second);

  // The contract that the upset tasks of the checkpoint harness assume
  always @(*) if (!two) assert (decoded == data && single && !double);
  always @(*) if (two) assert (double && !single);

endmodule
