// Stand-in RVC expander for RV32C, zero for an illegal parcel.
package gs_standin_rvc_pkg;

  function automatic logic [31:0] expand(input logic [15:0] c);
    logic [4:0] rd_full, rs2_full, rd_short, rs1_short, rs2_short;
    logic [31:0] i;
    rd_full   = c[11:7];
    rs2_full  = c[6:2];
    rd_short  = {2'b01, c[4:2]};
    rs1_short = {2'b01, c[9:7]};
    rs2_short = {2'b01, c[4:2]};
    i = '0;
    unique case ({c[15:13], c[1:0]})
      // QUADRANT 0
      5'b000_00: if (c[12:5] != 0)  // c.addi4spn
          i = {2'b0, c[10:7], c[12:11], c[5], c[6], 2'b00, 5'd2, 3'b000, rd_short, 7'b0010011};
      5'b010_00: i = {5'b0, c[5], c[12:10], c[6], 2'b00, rs1_short, 3'b010, rd_short, 7'b0000011};
      5'b110_00: i = {5'b0, c[5], c[12], rs2_short, rs1_short, 3'b010, c[11:10], c[6], 2'b00, 7'b0100011};

      // QUADRANT 1
      5'b000_01: i = {{7{c[12]}}, c[6:2], rd_full, 3'b000, rd_full, 7'b0010011};
      5'b001_01: i = {c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], {9{c[12]}}, 5'd1, 7'b1101111};
      5'b010_01: i = {{7{c[12]}}, c[6:2], 5'd0, 3'b000, rd_full, 7'b0010011};
      5'b011_01:
        if (rd_full == 5'd2) begin
          if ({c[12], c[6:2]} != 0)
            i = {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0, 5'd2, 3'b000, 5'd2, 7'b0010011};
        end else if ({c[12], c[6:2]} != 0) begin
          i = {{15{c[12]}}, c[6:2], rd_full, 7'b0110111};
        end
      5'b100_01:
        unique case (c[11:10])
          2'b00: if (!c[12]) i = {7'b0, c[6:2], rs1_short, 3'b101, rs1_short, 7'b0010011};
          2'b01: if (!c[12]) i = {7'b0100000, c[6:2], rs1_short, 3'b101, rs1_short, 7'b0010011};
          2'b10: i = {{7{c[12]}}, c[6:2], rs1_short, 3'b111, rs1_short, 7'b0010011};
          default:
            if (!c[12])
              unique case (c[6:5])
                2'b00: i = {7'b0100000, rs2_short, rs1_short, 3'b000, rs1_short, 7'b0110011};
                2'b01: i = {7'b0, rs2_short, rs1_short, 3'b100, rs1_short, 7'b0110011};
                2'b10: i = {7'b0, rs2_short, rs1_short, 3'b110, rs1_short, 7'b0110011};
                default: i = {7'b0, rs2_short, rs1_short, 3'b111, rs1_short, 7'b0110011};
              endcase
        endcase
      5'b101_01: i = {c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], {9{c[12]}}, 5'd0, 7'b1101111};
      5'b110_01: i = {{4{c[12]}}, c[6:5], c[2], 5'd0, rs1_short, 3'b000, c[11:10], c[4:3], c[12], 7'b1100011};
      5'b111_01: i = {{4{c[12]}}, c[6:5], c[2], 5'd0, rs1_short, 3'b001, c[11:10], c[4:3], c[12], 7'b1100011};

      // QUADRANT 2
      5'b000_10: if (!c[12]) i = {7'b0, c[6:2], rd_full, 3'b001, rd_full, 7'b0010011};
      5'b010_10: if (rd_full != 0) i = {4'b0, c[3:2], c[12], c[6:4], 2'b00, 5'd2, 3'b010, rd_full, 7'b0000011};
      5'b100_10:
        if (!c[12]) begin
          if (rs2_full == 0) begin
            if (rd_full != 0) i = {12'b0, rd_full, 3'b000, 5'd0, 7'b1100111};
          end else begin
            i = {7'b0, rs2_full, 5'd0, 3'b000, rd_full, 7'b0110011};
          end
        end else begin
          if (rs2_full == 0) begin
            if (rd_full == 0) i = 32'h0010_0073;
            else i = {12'b0, rd_full, 3'b000, 5'd1, 7'b1100111};
          end else begin
            i = {7'b0, rs2_full, rd_full, 3'b000, rd_full, 7'b0110011};
          end
        end
      5'b110_10: i = {4'b0, c[8:7], c[12], rs2_full, 5'd2, 3'b010, c[11:9], 2'b00, 7'b0100011};
      default: i = '0;
    endcase
    return i;
  endfunction

endpackage
