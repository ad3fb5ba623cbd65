// Hsiao SEC-DED decoder with in-line correction.
module gs_secded_dec #(
    parameter int unsigned DATA_W = 32
) (
    input  logic [DATA_W+gs_pkg::CHECK_W-1:0] code_i,
    output logic [DATA_W-1:0]                  data_o,
    output logic [DATA_W+gs_pkg::CHECK_W-1:0] code_o,      // corrected codeword
    output logic                               single_o,    // one bit corrected
    output logic                               double_o     // uncorrectable
);
  import gs_pkg::*;

  localparam int unsigned CODE_W_LOCAL = DATA_W + CHECK_W;

  logic [CHECK_W-1:0] syndrome;
  logic [CODE_W_LOCAL-1:0] flip;

  // SYNDROME
  always_comb begin
    syndrome = code_i[CODE_W_LOCAL-1:DATA_W];
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      if (code_i[bit_index]) syndrome ^= secded_column(bit_index);
    end
  end

  // CORRECTION
  always_comb begin
    flip = '0;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      flip[bit_index] = (syndrome == secded_column(bit_index));
    end
    for (int unsigned check_index = 0; check_index < CHECK_W; check_index++) begin
      flip[DATA_W+check_index] = (syndrome == CHECK_W'(1 << check_index));
    end
  end

  assign code_o   = code_i ^ flip;
  assign data_o   = code_o[DATA_W-1:0];
  assign single_o = |flip;
  // Even syndromes are double errors; odd ones that match no column are worse
  assign double_o = (syndrome != '0) && !(|flip);

endmodule
