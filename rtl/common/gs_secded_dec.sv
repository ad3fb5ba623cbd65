// Hsiao SEC-DED decoder with in-line correction.
module gs_secded_dec #(
    parameter int unsigned DATA_W = 32
) (
    input  logic [DATA_W+gs_pkg::CHECK_W-1:0] code_i,
    output logic [                DATA_W-1:0] data_o,
    output logic [DATA_W+gs_pkg::CHECK_W-1:0] code_o,    // corrected codeword
    output logic                              single_o,  // one bit corrected
    output logic                              double_o   // uncorrectable
);
  import gs_pkg::*;

  localparam int unsigned CODE_W_LOCAL = DATA_W + CHECK_W;

  typedef logic [DATA_W-1:0] mask_t;

  function automatic mask_t check_mask(input logic [2:0] check_index);
    mask_t mask;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      mask[bit_index] = secded_column(bit_index)[check_index];
    end
    return mask;
  endfunction

  logic [CHECK_W-1:0] syndrome;
  logic [CODE_W_LOCAL-1:0] flip;

  // SYNDROME
  for (genvar check_index = 0; check_index < CHECK_W; check_index++) begin : g_syndrome
    localparam mask_t MASK = check_mask(3'(check_index));
    assign syndrome[check_index] = code_i[DATA_W+check_index] ^ (^(code_i[DATA_W-1:0] & MASK));
  end

  // CORRECTION
  for (genvar bit_index = 0; bit_index < DATA_W; bit_index++) begin : g_flip_data
    localparam logic [CHECK_W-1:0] COLUMN = secded_column(bit_index);
    assign flip[bit_index] = (syndrome == COLUMN);
  end

  for (genvar check_index = 0; check_index < CHECK_W; check_index++) begin : g_flip_check
    assign flip[DATA_W+check_index] = (syndrome == CHECK_W'(1 << check_index));
  end

  assign code_o   = code_i ^ flip;
  assign data_o   = code_o[DATA_W-1:0];
  assign single_o = |flip;
  // Even syndromes are double errors; odd ones that match no column are worse
  assign double_o = (syndrome != '0) && !(|flip);

endmodule
