// Stand-in RAM bank of 2048 codewords, check bits ignored.
module gs_standin_ram (
    input  logic        clk_i,
    input  logic        we_i,
    input  logic [10:0] addr_i,
    input  logic [31:0] wdata_i,
    input  logic [3:0]  strb_i,
    output logic [31:0] rdata_o,
    input  logic [10:0] addr2_i,
    output logic [31:0] rdata2_o
);
  logic [38:0] mem[2048];

  assign rdata_o  = mem[addr_i][31:0];
  assign rdata2_o = mem[addr2_i][31:0];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      for (int lane = 0; lane < 4; lane++)
        if (strb_i[lane]) mem[addr_i][8*lane+:8] <= wdata_i[8*lane+:8];
      mem[addr_i][38:32] <= '0;
    end
  end
endmodule
