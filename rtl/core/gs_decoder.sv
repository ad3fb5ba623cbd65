// RV32IM, Zicsr and system instruction decoder into the control word.
module gs_decoder (
    input  gs_pkg::word_t instr_i,
    input  logic          fault_i,  // fetch fault: the word is not an instruction
    output gs_pkg::ctrl_t ctrl_o
);
  import gs_pkg::*;

  // ---------------------------------------------------------------------------
  // OPCODES AND FIELDS
  // ---------------------------------------------------------------------------
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  localparam logic [6:0] FUNCT7_BASE = 7'b0000000;
  localparam logic [6:0] FUNCT7_ALT = 7'b0100000;
  localparam logic [6:0] FUNCT7_MULDIV = 7'b0000001;

  localparam word_t INSTR_ECALL = 32'h0000_0073;
  localparam word_t INSTR_EBREAK = 32'h0010_0073;
  localparam word_t INSTR_MRET = 32'h3020_0073;
  localparam word_t INSTR_WFI = 32'h1050_0073;

  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;

  word_t imm_i;
  word_t imm_s;
  word_t imm_b;
  word_t imm_u;
  word_t imm_j;
  word_t csr_addr;

  assign opcode = instr_i[6:0];
  assign funct3 = instr_i[14:12];
  assign funct7 = instr_i[31:25];

  // IMMEDIATES
  assign imm_i = {{20{instr_i[31]}}, instr_i[31:20]};
  assign imm_s = {{20{instr_i[31]}}, instr_i[31:25], instr_i[11:7]};
  assign imm_b = {{19{instr_i[31]}}, instr_i[31], instr_i[7], instr_i[30:25], instr_i[11:8], 1'b0};
  assign imm_u = {instr_i[31:12], 12'b0};
  assign imm_j = {
    {11{instr_i[31]}}, instr_i[31], instr_i[19:12], instr_i[20], instr_i[30:21], 1'b0
  };
  assign csr_addr = {20'b0, instr_i[31:20]};

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  ctrl_t idle;  // fields only, no action
  ctrl_t ctrl;
  logic  legal;
  logic  writes_rd;

  always_comb begin
    idle            = '0;
    idle.alu_op     = ALU_ADD;
    idle.opa_sel    = OPA_RS1;
    idle.opb_sel    = OPB_RS2;
    idle.branch     = BR_NONE;
    idle.mem_size   = MEM_WORD;
    idle.mul_op     = MUL_MUL;
    idle.div_op     = DIV_DIV;
    idle.csr_op     = CSR_RW;
    idle.result_src = RES_ALU;
    idle.rd         = instr_i[11:7];
    idle.rs1        = instr_i[19:15];
    idle.rs2        = instr_i[24:20];
  end

  always_comb begin
    ctrl      = idle;
    legal     = 1'b0;
    writes_rd = 1'b0;

    case (opcode)
      OPC_LUI: begin
        legal        = 1'b1;
        writes_rd    = 1'b1;
        ctrl.opa_sel = OPA_ZERO;
        ctrl.opb_sel = OPB_IMM;
        ctrl.imm     = imm_u;
      end

      OPC_AUIPC: begin
        legal        = 1'b1;
        writes_rd    = 1'b1;
        ctrl.opa_sel = OPA_PC;
        ctrl.opb_sel = OPB_IMM;
        ctrl.imm     = imm_u;
      end

      OPC_JAL: begin
        legal           = 1'b1;
        writes_rd       = 1'b1;
        ctrl.jal        = 1'b1;
        ctrl.opa_sel    = OPA_PC;
        ctrl.opb_sel    = OPB_IMM;
        ctrl.imm        = imm_j;
        ctrl.result_src = RES_LINK;
      end

      OPC_JALR: begin
        legal           = (funct3 == 3'b000);
        writes_rd       = 1'b1;
        ctrl.jalr       = 1'b1;
        ctrl.rs1_used   = 1'b1;
        ctrl.opb_sel    = OPB_IMM;
        ctrl.imm        = imm_i;
        ctrl.result_src = RES_LINK;
      end

      OPC_BRANCH: begin
        legal         = 1'b1;
        ctrl.rs1_used = 1'b1;
        ctrl.rs2_used = 1'b1;
        ctrl.opa_sel  = OPA_PC;
        ctrl.opb_sel  = OPB_IMM;
        ctrl.imm      = imm_b;
        case (funct3)
          3'b000:  ctrl.branch = BR_EQ;
          3'b001:  ctrl.branch = BR_NE;
          3'b100:  ctrl.branch = BR_LT;
          3'b101:  ctrl.branch = BR_GE;
          3'b110:  ctrl.branch = BR_LTU;
          3'b111:  ctrl.branch = BR_GEU;
          default: legal = 1'b0;
        endcase
      end

      OPC_LOAD: begin
        legal             = (funct3 != 3'b011) && (funct3 != 3'b110) && (funct3 != 3'b111);
        writes_rd         = 1'b1;
        ctrl.load         = 1'b1;
        ctrl.rs1_used     = 1'b1;
        ctrl.opb_sel      = OPB_IMM;
        ctrl.imm          = imm_i;
        ctrl.mem_size     = mem_size_e'(funct3[1:0]);
        ctrl.mem_unsigned = funct3[2];
        ctrl.result_src   = RES_LOAD;
      end

      OPC_STORE: begin
        legal         = (funct3[2] == 1'b0) && (funct3[1:0] != 2'b11);
        ctrl.store    = 1'b1;
        ctrl.rs1_used = 1'b1;
        ctrl.rs2_used = 1'b1;
        ctrl.opb_sel  = OPB_IMM;
        ctrl.imm      = imm_s;
        ctrl.mem_size = mem_size_e'(funct3[1:0]);
      end

      OPC_OP_IMM: begin
        legal         = 1'b1;
        writes_rd     = 1'b1;
        ctrl.rs1_used = 1'b1;
        ctrl.opb_sel  = OPB_IMM;
        ctrl.imm      = imm_i;
        case (funct3)
          3'b000:  ctrl.alu_op = ALU_ADD;
          3'b010:  ctrl.alu_op = ALU_SLT;
          3'b011:  ctrl.alu_op = ALU_SLTU;
          3'b100:  ctrl.alu_op = ALU_XOR;
          3'b110:  ctrl.alu_op = ALU_OR;
          3'b111:  ctrl.alu_op = ALU_AND;
          3'b001: begin
            ctrl.alu_op = ALU_SLL;
            legal       = (funct7 == FUNCT7_BASE);
          end
          3'b101: begin
            ctrl.alu_op = (funct7 == FUNCT7_ALT) ? ALU_SRA : ALU_SRL;
            legal       = (funct7 == FUNCT7_BASE) || (funct7 == FUNCT7_ALT);
          end
          default: legal = 1'b0;
        endcase
      end

      OPC_OP: begin
        writes_rd     = 1'b1;
        ctrl.rs1_used = 1'b1;
        ctrl.rs2_used = 1'b1;
        case (funct7)
          FUNCT7_BASE: begin
            legal = 1'b1;
            case (funct3)
              3'b000:  ctrl.alu_op = ALU_ADD;
              3'b001:  ctrl.alu_op = ALU_SLL;
              3'b010:  ctrl.alu_op = ALU_SLT;
              3'b011:  ctrl.alu_op = ALU_SLTU;
              3'b100:  ctrl.alu_op = ALU_XOR;
              3'b101:  ctrl.alu_op = ALU_SRL;
              3'b110:  ctrl.alu_op = ALU_OR;
              3'b111:  ctrl.alu_op = ALU_AND;
              default: legal = 1'b0;
            endcase
          end
          FUNCT7_ALT: begin
            legal = 1'b1;
            case (funct3)
              3'b000:  ctrl.alu_op = ALU_SUB;
              3'b101:  ctrl.alu_op = ALU_SRA;
              default: legal = 1'b0;
            endcase
          end
          FUNCT7_MULDIV: begin
            legal = 1'b1;
            if (funct3[2]) begin
              ctrl.div        = 1'b1;
              ctrl.div_op     = div_op_e'(funct3[1:0]);
              ctrl.result_src = RES_DIV;
            end else begin
              ctrl.mul        = 1'b1;
              ctrl.mul_op     = mul_op_e'(funct3[1:0]);
              ctrl.result_src = RES_MUL;
            end
          end
          default: legal = 1'b0;
        endcase
      end

      // Reserved fields of FENCE and FENCE.I are ignored, as the base ISA asks
      OPC_MISC_MEM: begin
        case (funct3)
          3'b000: begin
            legal      = 1'b1;
            ctrl.fence = 1'b1;
          end
          3'b001: begin
            legal        = 1'b1;
            ctrl.fence_i = 1'b1;
          end
          default: legal = 1'b0;
        endcase
      end

      OPC_SYSTEM: begin
        if (funct3 == 3'b000) begin
          ctrl.ecall  = (instr_i == INSTR_ECALL);
          ctrl.ebreak = (instr_i == INSTR_EBREAK);
          ctrl.mret   = (instr_i == INSTR_MRET);
          ctrl.wfi    = (instr_i == INSTR_WFI);
          legal       = ctrl.ecall || ctrl.ebreak || ctrl.mret || ctrl.wfi;
        end else begin
          legal           = (funct3 != 3'b100);
          writes_rd       = 1'b1;
          ctrl.csr        = 1'b1;
          ctrl.csr_op     = csr_op_e'(funct3[1:0]);
          ctrl.csr_imm    = funct3[2];
          ctrl.rs1_used   = !funct3[2];
          ctrl.imm        = csr_addr;
          ctrl.result_src = RES_CSR;
        end
      end

      default: legal = 1'b0;
    endcase

    ctrl.rd_we = writes_rd && (ctrl.rd != '0);

    // An illegal or faulted instruction keeps its fields and loses every action
    if (!legal || fault_i) begin
      ctrl         = idle;
      ctrl.illegal = !legal;
    end
  end

  assign ctrl_o = ctrl;

endmodule
