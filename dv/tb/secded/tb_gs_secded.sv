// Unit test top for the word and journal SEC-DED codes, driven from C++.
module tb_gs_secded (
    input  logic [31:0] word_data_i,
    output logic [38:0] word_code_o,
    input  logic [38:0] word_code_i,
    output logic [31:0] word_data_o,
    output logic        word_single_o,
    output logic        word_double_o,
    input  logic [37:0] journal_data_i,
    output logic [44:0] journal_code_o,
    input  logic [44:0] journal_code_i,
    output logic [37:0] journal_data_o,
    output logic        journal_single_o,
    output logic        journal_double_o
);

  gs_secded_enc #(
      .DATA_W(32)
  ) u_word_enc (
      .data_i(word_data_i),
      .code_o(word_code_o)
  );

  gs_secded_dec #(
      .DATA_W(32)
  ) u_word_dec (
      .code_i  (word_code_i),
      .data_o  (word_data_o),
      .code_o  (),
      .single_o(word_single_o),
      .double_o(word_double_o)
  );

  gs_secded_enc #(
      .DATA_W(38)
  ) u_journal_enc (
      .data_i(journal_data_i),
      .code_o(journal_code_o)
  );

  gs_secded_dec #(
      .DATA_W(38)
  ) u_journal_dec (
      .code_i  (journal_code_i),
      .data_o  (journal_data_o),
      .code_o  (),
      .single_o(journal_single_o),
      .double_o(journal_double_o)
  );

endmodule
