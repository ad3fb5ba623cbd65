// Stand-in TCM with the bank layout of the test access path.
module gs_standin_tcm (
    input  logic        clk_i,
    input  logic [13:0] addr_i,
    input  logic        we_i,
    input  logic [31:0] wdata_i,
    input  logic [3:0]  strb_i,
    output logic [31:0] rdata_o,
    input  logic [13:0] addr2_i,
    output logic [31:0] rdata2_o
);
  logic [31:0] bank_data[8];
  logic [31:0] bank_data2[8];

  for (genvar b = 0; b < 8; b++) begin : g_bank
    gs_standin_ram u_ram (
        .clk_i   (clk_i),
        .we_i    (we_i && addr_i[13:11] == 3'(b)),
        .addr_i  (addr_i[10:0]),
        .wdata_i (wdata_i),
        .strb_i  (strb_i),
        .rdata_o (bank_data[b]),
        .addr2_i (addr2_i[10:0]),
        .rdata2_o(bank_data2[b])
    );
  end

  assign rdata_o  = bank_data[addr_i[13:11]];
  assign rdata2_o = bank_data2[addr2_i[13:11]];
endmodule
