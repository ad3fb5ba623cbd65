// Hsiao SEC-DED encoder, codeword {check, data}.
module gs_secded_enc #(
    parameter int unsigned DATA_W = 32
) (
    input  logic [DATA_W-1:0]                  data_i,
    output logic [DATA_W+gs_pkg::CHECK_W-1:0] code_o
);
  import gs_pkg::*;

  logic [CHECK_W-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      if (data_i[bit_index]) check ^= secded_column(bit_index);
    end
  end

  assign code_o = {check, data_i};

endmodule
