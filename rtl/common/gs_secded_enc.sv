// Hsiao SEC-DED encoder, codeword {check, data}.
module gs_secded_enc #(
    parameter int unsigned DATA_W = 32
) (
    input  logic [                DATA_W-1:0] data_i,
    output logic [DATA_W+gs_pkg::CHECK_W-1:0] code_o
);
  import gs_pkg::*;

  typedef logic [DATA_W-1:0] mask_t;

  // Data bits covered by each check bit, fixed at elaboration
  function automatic mask_t check_mask(input logic [2:0] check_index);
    mask_t mask;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      mask[bit_index] = secded_column(bit_index)[check_index];
    end
    return mask;
  endfunction

  logic [CHECK_W-1:0] check;

  for (genvar check_index = 0; check_index < CHECK_W; check_index++) begin : g_check
    localparam mask_t MASK = check_mask(3'(check_index));
    assign check[check_index] = ^(data_i & MASK);
  end

  assign code_o = {check, data_i};

endmodule
