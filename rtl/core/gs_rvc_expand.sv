// RV32C parcel expansion to the equivalent 32-bit instruction.
module gs_rvc_expand (
    input  logic [15:0] parcel_i,
    output logic [31:0] instr_o
);

  localparam logic [6:0] OP_LOAD = 7'b0000011;
  localparam logic [6:0] OP_STORE = 7'b0100011;
  localparam logic [6:0] OP_IMM = 7'b0010011;
  localparam logic [6:0] OP_REG = 7'b0110011;
  localparam logic [6:0] OP_LUI = 7'b0110111;
  localparam logic [6:0] OP_BRANCH = 7'b1100011;
  localparam logic [6:0] OP_JAL = 7'b1101111;
  localparam logic [6:0] OP_JALR = 7'b1100111;
  localparam logic [6:0] OP_SYSTEM = 7'b1110011;

  localparam logic [4:0] REG_ZERO = 5'd0;
  localparam logic [4:0] REG_RA = 5'd1;
  localparam logic [4:0] REG_SP = 5'd2;

  logic        illegal;
  logic [ 1:0] quadrant;
  logic [ 2:0] funct3;
  logic [ 4:0] rd_full;
  logic [ 4:0] rs2_full;
  logic [ 4:0] rd_short;
  logic [ 4:0] rs2_short;

  // Immediates at their 32-bit field widths
  logic [11:0] imm_ci;
  logic [19:0] imm_lui;
  logic [11:0] imm_addi16sp;
  logic [11:0] imm_addi4spn;
  logic [11:0] imm_lw;
  logic [11:0] imm_lwsp;
  logic [11:0] imm_swsp;
  logic [20:1] imm_j;
  logic [12:1] imm_b;
  logic [ 4:0] shamt;

  // FIELDS
  assign quadrant = parcel_i[1:0];
  assign funct3 = parcel_i[15:13];
  assign rd_full = parcel_i[11:7];
  assign rs2_full = parcel_i[6:2];
  assign rd_short = {2'b01, parcel_i[4:2]};
  assign rs2_short = {2'b01, parcel_i[4:2]};
  assign shamt = parcel_i[6:2];

  assign imm_ci = {{7{parcel_i[12]}}, parcel_i[6:2]};
  assign imm_lui = {{15{parcel_i[12]}}, parcel_i[6:2]};
  assign imm_addi16sp = {
    {3{parcel_i[12]}}, parcel_i[4:3], parcel_i[5], parcel_i[2], parcel_i[6], 4'b0
  };
  assign imm_addi4spn = {2'b0, parcel_i[10:7], parcel_i[12:11], parcel_i[5], parcel_i[6], 2'b0};
  assign imm_lw = {5'b0, parcel_i[5], parcel_i[12:10], parcel_i[6], 2'b0};
  assign imm_lwsp = {4'b0, parcel_i[3:2], parcel_i[12], parcel_i[6:4], 2'b0};
  assign imm_swsp = {4'b0, parcel_i[8:7], parcel_i[12:9], 2'b0};
  assign imm_j = {
    {10{parcel_i[12]}},
    parcel_i[8],
    parcel_i[10:9],
    parcel_i[6],
    parcel_i[7],
    parcel_i[2],
    parcel_i[11],
    parcel_i[5:3]
  };
  assign imm_b = {{5{parcel_i[12]}}, parcel_i[6:5], parcel_i[2], parcel_i[11:10], parcel_i[4:3]};

  // EXPANSION
  always_comb begin
    instr_o = '0;
    illegal = 1'b0;

    case (quadrant)
      2'b00: begin
        case (funct3)
          3'b000: begin
            // c.addi4spn, a zero immediate is reserved
            instr_o = {imm_addi4spn, REG_SP, 3'b000, rd_short, OP_IMM};
            illegal = (imm_addi4spn == '0);
          end
          3'b010: begin
            // c.lw
            instr_o = {imm_lw, {2'b01, parcel_i[9:7]}, 3'b010, rd_short, OP_LOAD};
          end
          3'b110: begin
            // c.sw
            instr_o = {
              imm_lw[11:5], rs2_short, {2'b01, parcel_i[9:7]}, 3'b010, imm_lw[4:0], OP_STORE
            };
          end
          default: illegal = 1'b1;
        endcase
      end

      2'b01: begin
        case (funct3)
          3'b000: begin
            // c.addi and c.nop
            instr_o = {imm_ci, rd_full, 3'b000, rd_full, OP_IMM};
          end
          3'b001: begin
            // c.jal
            instr_o = {imm_j[20], imm_j[10:1], imm_j[11], imm_j[19:12], REG_RA, OP_JAL};
          end
          3'b010: begin
            // c.li
            instr_o = {imm_ci, REG_ZERO, 3'b000, rd_full, OP_IMM};
          end
          3'b011: begin
            if (rd_full == REG_SP) begin
              // c.addi16sp
              instr_o = {imm_addi16sp, REG_SP, 3'b000, REG_SP, OP_IMM};
              illegal = (imm_addi16sp == '0);
            end else begin
              // c.lui
              instr_o = {imm_lui, rd_full, OP_LUI};
              illegal = (imm_lui == '0);
            end
          end
          3'b100: begin
            case (parcel_i[11:10])
              2'b00: begin
                // c.srli, shamt[5] is reserved on RV32
                instr_o = {
                  7'b0000000, shamt, {2'b01, parcel_i[9:7]}, 3'b101, {2'b01, parcel_i[9:7]}, OP_IMM
                };
                illegal = parcel_i[12];
              end
              2'b01: begin
                // c.srai
                instr_o = {
                  7'b0100000, shamt, {2'b01, parcel_i[9:7]}, 3'b101, {2'b01, parcel_i[9:7]}, OP_IMM
                };
                illegal = parcel_i[12];
              end
              2'b10: begin
                // c.andi
                instr_o = {imm_ci, {2'b01, parcel_i[9:7]}, 3'b111, {2'b01, parcel_i[9:7]}, OP_IMM};
              end
              default: begin
                // c.sub, c.xor, c.or, c.and
                instr_o = {
                  7'b0000000,
                  rs2_short,
                  {2'b01, parcel_i[9:7]},
                  3'b000,
                  {2'b01, parcel_i[9:7]},
                  OP_REG
                };
                case (parcel_i[6:5])
                  2'b00:   instr_o[31:25] = 7'b0100000;
                  2'b01:   instr_o[14:12] = 3'b100;
                  2'b10:   instr_o[14:12] = 3'b110;
                  default: instr_o[14:12] = 3'b111;
                endcase
                illegal = parcel_i[12];
              end
            endcase
          end
          3'b101: begin
            // c.j
            instr_o = {imm_j[20], imm_j[10:1], imm_j[11], imm_j[19:12], REG_ZERO, OP_JAL};
          end
          3'b110: begin
            // c.beqz
            instr_o = {
              imm_b[12],
              imm_b[10:5],
              REG_ZERO,
              {2'b01, parcel_i[9:7]},
              3'b000,
              imm_b[4:1],
              imm_b[11],
              OP_BRANCH
            };
          end
          default: begin
            // c.bnez
            instr_o = {
              imm_b[12],
              imm_b[10:5],
              REG_ZERO,
              {2'b01, parcel_i[9:7]},
              3'b001,
              imm_b[4:1],
              imm_b[11],
              OP_BRANCH
            };
          end
        endcase
      end

      2'b10: begin
        case (funct3)
          3'b000: begin
            // c.slli
            instr_o = {7'b0000000, shamt, rd_full, 3'b001, rd_full, OP_IMM};
            illegal = parcel_i[12];
          end
          3'b010: begin
            // c.lwsp, rd zero is reserved
            instr_o = {imm_lwsp, REG_SP, 3'b010, rd_full, OP_LOAD};
            illegal = (rd_full == REG_ZERO);
          end
          3'b100: begin
            if (!parcel_i[12]) begin
              if (rs2_full == REG_ZERO) begin
                // c.jr, rs1 zero is reserved
                instr_o = {12'b0, rd_full, 3'b000, REG_ZERO, OP_JALR};
                illegal = (rd_full == REG_ZERO);
              end else begin
                // c.mv
                instr_o = {7'b0000000, rs2_full, REG_ZERO, 3'b000, rd_full, OP_REG};
              end
            end else begin
              if (rs2_full == REG_ZERO) begin
                if (rd_full == REG_ZERO) begin
                  // c.ebreak
                  instr_o = {12'h001, 5'b0, 3'b000, 5'b0, OP_SYSTEM};
                end else begin
                  // c.jalr
                  instr_o = {12'b0, rd_full, 3'b000, REG_RA, OP_JALR};
                end
              end else begin
                // c.add
                instr_o = {7'b0000000, rs2_full, rd_full, 3'b000, rd_full, OP_REG};
              end
            end
          end
          3'b110: begin
            // c.swsp
            instr_o = {imm_swsp[11:5], rs2_full, REG_SP, 3'b010, imm_swsp[4:0], OP_STORE};
          end
          default: illegal = 1'b1;
        endcase
      end

      default: illegal = 1'b1;
    endcase

    if (illegal) instr_o = '0;
  end

endmodule
