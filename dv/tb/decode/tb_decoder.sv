// Decoder testbench: encodings built from the RISC-V field layouts against the expected control word.
module tb_decoder;
  import gs_pkg::*;

  word_t instr;
  logic  fault;
  ctrl_t ctrl;

  gs_decoder dut (
      .instr_i(instr),
      .fault_i(fault),
      .ctrl_o (ctrl)
  );

  // ---------------------------------------------------------------------------
  // CHECKING
  // ---------------------------------------------------------------------------
  int unsigned checks;
  int unsigned failures;
  int unsigned cases;

  function automatic int unsigned seed_of(input string name);
    int unsigned hash;
    hash = 32'h811C_9DC5;
    for (int index = 0; index < name.len(); index++) begin
      hash = (hash ^ int'(name[index])) * 32'h0100_0193;
    end
    return hash;
  endfunction

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // ENCODERS
  // ---------------------------------------------------------------------------
  localparam logic [6:0] LOAD = 7'h03;
  localparam logic [6:0] MISC_MEM = 7'h0F;
  localparam logic [6:0] OP_IMM = 7'h13;
  localparam logic [6:0] AUIPC = 7'h17;
  localparam logic [6:0] STORE = 7'h23;
  localparam logic [6:0] OP = 7'h33;
  localparam logic [6:0] LUI = 7'h37;
  localparam logic [6:0] BRANCH = 7'h63;
  localparam logic [6:0] JALR = 7'h67;
  localparam logic [6:0] JAL = 7'h6F;
  localparam logic [6:0] SYSTEM = 7'h73;

  function automatic word_t r_type(input logic [6:0] funct7, input reg_addr_t rs2,
                                   input reg_addr_t rs1, input logic [2:0] funct3,
                                   input reg_addr_t rd, input logic [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic word_t i_type(input logic [11:0] imm, input reg_addr_t rs1,
                                   input logic [2:0] funct3, input reg_addr_t rd,
                                   input logic [6:0] opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  function automatic word_t s_type(input logic [11:0] imm, input reg_addr_t rs2,
                                   input reg_addr_t rs1, input logic [2:0] funct3,
                                   input logic [6:0] opcode);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  function automatic word_t b_type(input logic [12:0] imm, input reg_addr_t rs2,
                                   input reg_addr_t rs1, input logic [2:0] funct3);
    return {imm[12], imm[10:5], rs2, rs1, funct3, imm[4:1], imm[11], BRANCH};
  endfunction

  function automatic word_t u_type(input logic [19:0] upper, input reg_addr_t rd,
                                   input logic [6:0] opcode);
    return {upper, rd, opcode};
  endfunction

  function automatic word_t j_type(input logic [20:0] imm, input reg_addr_t rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, JAL};
  endfunction

  // Words from the GNU assembler (objdump -M no-aliases) for the same instructions
  task automatic check_encoders();
    check(u_type(20'hABCDE, 5'd5, LUI) == 32'hABCDE2B7, "encoder: lui x5,0xabcde");
    check(u_type(20'h80001, 5'd15, AUIPC) == 32'h80001797, "encoder: auipc x15,0x80001");
    check(j_type(21'h007FF0, 5'd1) == 32'h7F1070EF, "encoder: jal x1,+0x7ff0");
    check(j_type(-21'sd2048, 5'd0) == 32'h801FF06F, "encoder: jal x0,-2048");
    check(i_type(-12'sd4, 5'd12, 3'b000, 5'd9, JALR) == 32'hFFC604E7, "encoder: jalr x9,-4(x12)");
    check(b_type(-13'sd16, 5'd11, 5'd10, 3'b000) == 32'hFEB508E3, "encoder: beq x10,x11,-16");
    check(b_type(13'd4094, 5'd27, 5'd31, 3'b111) == 32'h7FBFFFE3, "encoder: bgeu x31,x27,+4094");
    check(i_type(-12'sd1, 5'd2, 3'b000, 5'd10, LOAD) == 32'hFFF10503, "encoder: lb x10,-1(x2)");
    check(i_type(12'd2047, 5'd7, 3'b101, 5'd8, LOAD) == 32'h7FF3D403, "encoder: lhu x8,2047(x7)");
    check(s_type(-12'sd20, 5'd12, 5'd2, 3'b010, STORE) == 32'hFEC12623, "encoder: sw x12,-20(x2)");
    check(s_type(-12'sd2048, 5'd31, 5'd1, 3'b000, STORE) == 32'h81F08023,
          "encoder: sb x31,-2048(x1)");
    check(i_type(-12'sd5, 5'd11, 3'b000, 5'd10, OP_IMM) == 32'hFFB58513,
          "encoder: addi x10,x11,-5");
    check(r_type(7'h20, 5'd31, 5'd7, 3'b101, 5'd6, OP_IMM) == 32'h41F3D313,
          "encoder: srai x6,x7,31");
    check(r_type(7'h00, 5'd7, 5'd6, 3'b001, 5'd5, OP_IMM) == 32'h00731293, "encoder: slli x5,x6,7");
    check(r_type(7'h20, 5'd15, 5'd14, 3'b000, 5'd13, OP) == 32'h40F706B3,
          "encoder: sub x13,x14,x15");
    check(r_type(7'h20, 5'd20, 5'd19, 3'b101, 5'd18, OP) == 32'h4149D933,
          "encoder: sra x18,x19,x20");
    check(r_type(7'h01, 5'd12, 5'd11, 3'b010, 5'd10, OP) == 32'h02C5A533,
          "encoder: mulhsu x10,x11,x12");
    check(r_type(7'h01, 5'd30, 5'd29, 3'b111, 5'd28, OP) == 32'h03EEFE33,
          "encoder: remu x28,x29,x30");
    check(i_type(12'h340, 5'd11, 3'b001, 5'd10, SYSTEM) == 32'h34059573,
          "encoder: csrrw x10,mscratch,x11");
    check(i_type(12'h300, 5'd8, 3'b110, 5'd0, SYSTEM) == 32'h30046073,
          "encoder: csrrsi x0,mstatus,8");
    check(i_type(12'hFC0, 5'd31, 3'b111, 5'd5, SYSTEM) == 32'hFC0FF2F3,
          "encoder: csrrci x5,0xfc0,31");
    check(i_type(12'h031, 5'd0, 3'b000, 5'd0, MISC_MEM) == 32'h0310000F, "encoder: fence rw,w");
    check(i_type(12'h000, 5'd0, 3'b001, 5'd0, MISC_MEM) == 32'h0000100F, "encoder: fence.i");
    check(i_type(12'h000, 5'd0, 3'b000, 5'd0, SYSTEM) == 32'h00000073, "encoder: ecall");
    check(i_type(12'h001, 5'd0, 3'b000, 5'd0, SYSTEM) == 32'h00100073, "encoder: ebreak");
    check(i_type(12'h302, 5'd0, 3'b000, 5'd0, SYSTEM) == 32'h30200073, "encoder: mret");
    check(i_type(12'h105, 5'd0, 3'b000, 5'd0, SYSTEM) == 32'h10500073, "encoder: wfi");
  endtask

  // ---------------------------------------------------------------------------
  // EXPECTED CONTROL
  // ---------------------------------------------------------------------------
  // Fields an instruction does not use keep the values of the idle word, and
  // rd, rs1 and rs2 always carry bits 11:7, 19:15 and 24:20.
  function automatic ctrl_t idle_ctrl(input word_t word);
    ctrl_t expected;
    expected            = '0;
    expected.alu_op     = ALU_ADD;
    expected.opa_sel    = OPA_RS1;
    expected.opb_sel    = OPB_RS2;
    expected.branch     = BR_NONE;
    expected.mem_size   = MEM_WORD;
    expected.mul_op     = MUL_MUL;
    expected.div_op     = DIV_DIV;
    expected.csr_op     = CSR_RW;
    expected.result_src = RES_ALU;
    expected.rd         = word[11:7];
    expected.rs1        = word[19:15];
    expected.rs2        = word[24:20];
    return expected;
  endfunction

  function automatic ctrl_t illegal_ctrl(input word_t word);
    ctrl_t expected;
    expected         = idle_ctrl(word);
    expected.illegal = 1'b1;
    return expected;
  endfunction

  task automatic expect_ctrl(input string name, input word_t word, input ctrl_t expected);
    instr = word;
    #1;
    cases++;
    check(ctrl == expected, $sformatf("%s %08h", name, word));
    if (ctrl != expected) begin
      $display("  got      %p", ctrl);
      $display("  expected %p", expected);
    end
  endtask

  function automatic reg_addr_t any_reg();
    return reg_addr_t'($urandom());
  endfunction

  // Registers x8 to x15, the only ones most compressed forms can name
  function automatic reg_addr_t short_reg();
    return reg_addr_t'(8 + $urandom_range(7, 0));
  endfunction

  // ---------------------------------------------------------------------------
  // RV32I AND M
  // ---------------------------------------------------------------------------
  task automatic case_op(input string name, input logic [6:0] funct7, input logic [2:0] funct3,
                         input alu_op_e alu_op, input logic mul, input logic div,
                         input logic [1:0] unit_op, input reg_addr_t rd, input reg_addr_t rs1,
                         input reg_addr_t rs2);
    word_t word;
    ctrl_t expected;
    word              = r_type(funct7, rs2, rs1, funct3, rd, OP);
    expected          = idle_ctrl(word);
    expected.alu_op   = alu_op;
    expected.rs1_used = 1'b1;
    expected.rs2_used = 1'b1;
    expected.rd_we    = (rd != 0);
    if (mul) begin
      expected.mul        = 1'b1;
      expected.mul_op     = mul_op_e'(unit_op);
      expected.result_src = RES_MUL;
    end
    if (div) begin
      expected.div        = 1'b1;
      expected.div_op     = div_op_e'(unit_op);
      expected.result_src = RES_DIV;
    end
    expect_ctrl(name, word, expected);
  endtask

  task automatic case_op_imm(input string name, input logic [2:0] funct3, input alu_op_e alu_op,
                             input logic [11:0] imm, input reg_addr_t rd, input reg_addr_t rs1);
    word_t word;
    ctrl_t expected;
    word              = i_type(imm, rs1, funct3, rd, OP_IMM);
    expected          = idle_ctrl(word);
    expected.alu_op   = alu_op;
    expected.opb_sel  = OPB_IMM;
    expected.imm      = word_t'($signed(imm));
    expected.rs1_used = 1'b1;
    expected.rd_we    = (rd != 0);
    expect_ctrl(name, word, expected);
  endtask

  task automatic case_load(input string name, input logic [2:0] funct3, input mem_size_e size,
                           input logic is_unsigned, input logic [11:0] imm, input reg_addr_t rd,
                           input reg_addr_t rs1);
    word_t word;
    ctrl_t expected;
    word                  = i_type(imm, rs1, funct3, rd, LOAD);
    expected              = idle_ctrl(word);
    expected.load         = 1'b1;
    expected.opb_sel      = OPB_IMM;
    expected.imm          = word_t'($signed(imm));
    expected.mem_size     = size;
    expected.mem_unsigned = is_unsigned;
    expected.result_src   = RES_LOAD;
    expected.rs1_used     = 1'b1;
    expected.rd_we        = (rd != 0);
    expect_ctrl(name, word, expected);
  endtask

  task automatic case_store(input string name, input logic [2:0] funct3, input mem_size_e size,
                            input logic [11:0] imm, input reg_addr_t rs1, input reg_addr_t rs2);
    word_t word;
    ctrl_t expected;
    word              = s_type(imm, rs2, rs1, funct3, STORE);
    expected          = idle_ctrl(word);
    expected.store    = 1'b1;
    expected.opb_sel  = OPB_IMM;
    expected.imm      = word_t'($signed(imm));
    expected.mem_size = size;
    expected.rs1_used = 1'b1;
    expected.rs2_used = 1'b1;
    expect_ctrl(name, word, expected);
  endtask

  task automatic case_branch(input string name, input logic [2:0] funct3, input branch_e kind,
                             input logic [12:0] imm, input reg_addr_t rs1, input reg_addr_t rs2);
    word_t word;
    ctrl_t expected;
    word              = b_type({imm[12:1], 1'b0}, rs2, rs1, funct3);
    expected          = idle_ctrl(word);
    expected.branch   = kind;
    expected.opa_sel  = OPA_PC;
    expected.opb_sel  = OPB_IMM;
    expected.imm      = word_t'($signed({imm[12:1], 1'b0}));
    expected.rs1_used = 1'b1;
    expected.rs2_used = 1'b1;
    expect_ctrl(name, word, expected);
  endtask

  task automatic case_jal(input string name, input logic [20:0] imm, input reg_addr_t rd);
    word_t word;
    ctrl_t expected;
    word                = j_type({imm[20:1], 1'b0}, rd);
    expected            = idle_ctrl(word);
    expected.jal        = 1'b1;
    expected.opa_sel    = OPA_PC;
    expected.opb_sel    = OPB_IMM;
    expected.imm        = word_t'($signed({imm[20:1], 1'b0}));
    expected.result_src = RES_LINK;
    expected.rd_we      = (rd != 0);
    expect_ctrl(name, word, expected);
  endtask

  task automatic case_jalr(input string name, input logic [11:0] imm, input reg_addr_t rd,
                           input reg_addr_t rs1);
    word_t word;
    ctrl_t expected;
    word                = i_type(imm, rs1, 3'b000, rd, JALR);
    expected            = idle_ctrl(word);
    expected.jalr       = 1'b1;
    expected.opb_sel    = OPB_IMM;
    expected.imm        = word_t'($signed(imm));
    expected.result_src = RES_LINK;
    expected.rs1_used   = 1'b1;
    expected.rd_we      = (rd != 0);
    expect_ctrl(name, word, expected);
  endtask

  task automatic case_upper(input string name, input logic is_auipc, input logic [19:0] upper,
                            input reg_addr_t rd);
    word_t word;
    ctrl_t expected;
    word             = u_type(upper, rd, is_auipc ? AUIPC : LUI);
    expected         = idle_ctrl(word);
    expected.opa_sel = is_auipc ? OPA_PC : OPA_ZERO;
    expected.opb_sel = OPB_IMM;
    expected.imm     = {upper, 12'h000};
    expected.rd_we   = (rd != 0);
    expect_ctrl(name, word, expected);
  endtask

  task automatic case_csr(input string name, input logic [2:0] funct3, input logic [11:0] address,
                          input reg_addr_t rd, input reg_addr_t source);
    word_t word;
    ctrl_t expected;
    word                = i_type(address, source, funct3, rd, SYSTEM);
    expected            = idle_ctrl(word);
    expected.csr        = 1'b1;
    expected.csr_op     = csr_op_e'(funct3[1:0]);
    expected.csr_imm    = funct3[2];
    expected.imm        = {20'h0, address};
    expected.result_src = RES_CSR;
    expected.rs1_used   = !funct3[2];
    expected.rd_we      = (rd != 0);
    expect_ctrl(name, word, expected);
  endtask

  task automatic case_system(input string name, input word_t word, input int which);
    ctrl_t expected;
    expected = idle_ctrl(word);
    unique case (which)
      0: expected.ecall = 1'b1;
      1: expected.ebreak = 1'b1;
      2: expected.mret = 1'b1;
      3: expected.wfi = 1'b1;
      4: expected.fence = 1'b1;
      default: expected.fence_i = 1'b1;
    endcase
    expect_ctrl(name, word, expected);
  endtask

  task automatic rv32im_cases();
    for (int round = 0; round < 24; round++) begin
      reg_addr_t rd;
      reg_addr_t rs1;
      reg_addr_t rs2;
      logic [11:0] imm12;
      logic [4:0] shamt;
      rd    = (round == 0) ? 5'd0 : any_reg();
      rs1   = any_reg();
      rs2   = any_reg();
      imm12 = 12'($urandom());
      shamt = 5'($urandom());

      case_upper("lui", 1'b0, 20'($urandom()), rd);
      case_upper("auipc", 1'b1, 20'($urandom()), rd);
      case_jal("jal", 21'($urandom()), rd);
      case_jalr("jalr", imm12, rd, rs1);

      case_branch("beq", 3'b000, BR_EQ, 13'($urandom()), rs1, rs2);
      case_branch("bne", 3'b001, BR_NE, 13'($urandom()), rs1, rs2);
      case_branch("blt", 3'b100, BR_LT, 13'($urandom()), rs1, rs2);
      case_branch("bge", 3'b101, BR_GE, 13'($urandom()), rs1, rs2);
      case_branch("bltu", 3'b110, BR_LTU, 13'($urandom()), rs1, rs2);
      case_branch("bgeu", 3'b111, BR_GEU, 13'($urandom()), rs1, rs2);

      case_load("lb", 3'b000, MEM_BYTE, 1'b0, imm12, rd, rs1);
      case_load("lh", 3'b001, MEM_HALF, 1'b0, imm12, rd, rs1);
      case_load("lw", 3'b010, MEM_WORD, 1'b0, imm12, rd, rs1);
      case_load("lbu", 3'b100, MEM_BYTE, 1'b1, imm12, rd, rs1);
      case_load("lhu", 3'b101, MEM_HALF, 1'b1, imm12, rd, rs1);
      case_store("sb", 3'b000, MEM_BYTE, imm12, rs1, rs2);
      case_store("sh", 3'b001, MEM_HALF, imm12, rs1, rs2);
      case_store("sw", 3'b010, MEM_WORD, imm12, rs1, rs2);

      case_op_imm("addi", 3'b000, ALU_ADD, imm12, rd, rs1);
      case_op_imm("slti", 3'b010, ALU_SLT, imm12, rd, rs1);
      case_op_imm("sltiu", 3'b011, ALU_SLTU, imm12, rd, rs1);
      case_op_imm("xori", 3'b100, ALU_XOR, imm12, rd, rs1);
      case_op_imm("ori", 3'b110, ALU_OR, imm12, rd, rs1);
      case_op_imm("andi", 3'b111, ALU_AND, imm12, rd, rs1);
      case_op_imm("slli", 3'b001, ALU_SLL, {7'h00, shamt}, rd, rs1);
      case_op_imm("srli", 3'b101, ALU_SRL, {7'h00, shamt}, rd, rs1);
      case_op_imm("srai", 3'b101, ALU_SRA, {7'h20, shamt}, rd, rs1);

      case_op("add", 7'h00, 3'b000, ALU_ADD, 1'b0, 1'b0, 2'd0, rd, rs1, rs2);
      case_op("sub", 7'h20, 3'b000, ALU_SUB, 1'b0, 1'b0, 2'd0, rd, rs1, rs2);
      case_op("sll", 7'h00, 3'b001, ALU_SLL, 1'b0, 1'b0, 2'd0, rd, rs1, rs2);
      case_op("slt", 7'h00, 3'b010, ALU_SLT, 1'b0, 1'b0, 2'd0, rd, rs1, rs2);
      case_op("sltu", 7'h00, 3'b011, ALU_SLTU, 1'b0, 1'b0, 2'd0, rd, rs1, rs2);
      case_op("xor", 7'h00, 3'b100, ALU_XOR, 1'b0, 1'b0, 2'd0, rd, rs1, rs2);
      case_op("srl", 7'h00, 3'b101, ALU_SRL, 1'b0, 1'b0, 2'd0, rd, rs1, rs2);
      case_op("sra", 7'h20, 3'b101, ALU_SRA, 1'b0, 1'b0, 2'd0, rd, rs1, rs2);
      case_op("or", 7'h00, 3'b110, ALU_OR, 1'b0, 1'b0, 2'd0, rd, rs1, rs2);
      case_op("and", 7'h00, 3'b111, ALU_AND, 1'b0, 1'b0, 2'd0, rd, rs1, rs2);
      case_op("mul", 7'h01, 3'b000, ALU_ADD, 1'b1, 1'b0, 2'd0, rd, rs1, rs2);
      case_op("mulh", 7'h01, 3'b001, ALU_ADD, 1'b1, 1'b0, 2'd1, rd, rs1, rs2);
      case_op("mulhsu", 7'h01, 3'b010, ALU_ADD, 1'b1, 1'b0, 2'd2, rd, rs1, rs2);
      case_op("mulhu", 7'h01, 3'b011, ALU_ADD, 1'b1, 1'b0, 2'd3, rd, rs1, rs2);
      case_op("div", 7'h01, 3'b100, ALU_ADD, 1'b0, 1'b1, 2'd0, rd, rs1, rs2);
      case_op("divu", 7'h01, 3'b101, ALU_ADD, 1'b0, 1'b1, 2'd1, rd, rs1, rs2);
      case_op("rem", 7'h01, 3'b110, ALU_ADD, 1'b0, 1'b1, 2'd2, rd, rs1, rs2);
      case_op("remu", 7'h01, 3'b111, ALU_ADD, 1'b0, 1'b1, 2'd3, rd, rs1, rs2);

      case_csr("csrrw", 3'b001, imm12, rd, rs1);
      case_csr("csrrs", 3'b010, imm12, rd, rs1);
      case_csr("csrrc", 3'b011, imm12, rd, rs1);
      case_csr("csrrwi", 3'b101, imm12, rd, rs1);
      case_csr("csrrsi", 3'b110, imm12, rd, rs1);
      case_csr("csrrci", 3'b111, imm12, rd, rs1);

      // FENCE and FENCE.I ignore their reserved fields
      case_system("fence", i_type(imm12, rs1, 3'b000, rd, MISC_MEM), 4);
      case_system("fence.i", i_type(imm12, rs1, 3'b001, rd, MISC_MEM), 5);
    end

    case_system("ecall", 32'h0000_0073, 0);
    case_system("ebreak", 32'h0010_0073, 1);
    case_system("mret", 32'h3020_0073, 2);
    case_system("wfi", 32'h1050_0073, 3);
  endtask

  // ---------------------------------------------------------------------------
  // COMPRESSED FORMS AFTER EXPANSION
  // ---------------------------------------------------------------------------
  task automatic rvc_cases();
    for (int round = 0; round < 8; round++) begin
      reg_addr_t rd_short;
      reg_addr_t rs_short;
      reg_addr_t rd_full;
      reg_addr_t rs_full;
      rd_short = short_reg();
      rs_short = short_reg();
      rd_full  = reg_addr_t'($urandom_range(31, 1));
      rs_full  = reg_addr_t'($urandom_range(31, 1));

      case_op_imm("c.addi4spn", 3'b000, ALU_ADD, {2'b0, 8'($urandom_range(255, 1)), 2'b0}, rd_short,
                  5'd2);
      case_load("c.lw", 3'b010, MEM_WORD, 1'b0, {5'b0, 5'($urandom()), 2'b0}, rd_short, rs_short);
      case_store("c.sw", 3'b010, MEM_WORD, {5'b0, 5'($urandom()), 2'b0}, rs_short, rd_short);
      case_op_imm("c.nop", 3'b000, ALU_ADD, 12'h000, 5'd0, 5'd0);
      case_op_imm("c.addi", 3'b000, ALU_ADD, 12'($signed(6'($urandom()))), rd_full, rd_full);
      case_jal("c.jal", 21'($signed(12'($urandom()))), 5'd1);
      case_op_imm("c.li", 3'b000, ALU_ADD, 12'($signed(6'($urandom()))), rd_full, 5'd0);
      case_op_imm("c.addi16sp", 3'b000, ALU_ADD, 12'($signed({6'($urandom()), 4'b0})), 5'd2, 5'd2);
      case_upper("c.lui", 1'b0, 20'($signed(6'($urandom_range(31, 1)))), rd_full);
      case_op_imm("c.srli", 3'b101, ALU_SRL, {7'h00, 5'($urandom())}, rd_short, rd_short);
      case_op_imm("c.srai", 3'b101, ALU_SRA, {7'h20, 5'($urandom())}, rd_short, rd_short);
      case_op_imm("c.andi", 3'b111, ALU_AND, 12'($signed(6'($urandom()))), rd_short, rd_short);
      case_op("c.sub", 7'h20, 3'b000, ALU_SUB, 1'b0, 1'b0, 2'd0, rd_short, rd_short, rs_short);
      case_op("c.xor", 7'h00, 3'b100, ALU_XOR, 1'b0, 1'b0, 2'd0, rd_short, rd_short, rs_short);
      case_op("c.or", 7'h00, 3'b110, ALU_OR, 1'b0, 1'b0, 2'd0, rd_short, rd_short, rs_short);
      case_op("c.and", 7'h00, 3'b111, ALU_AND, 1'b0, 1'b0, 2'd0, rd_short, rd_short, rs_short);
      case_jal("c.j", 21'($signed(12'($urandom()))), 5'd0);
      case_branch("c.beqz", 3'b000, BR_EQ, 13'($signed(9'($urandom()))), rs_short, 5'd0);
      case_branch("c.bnez", 3'b001, BR_NE, 13'($signed(9'($urandom()))), rs_short, 5'd0);
      case_op_imm("c.slli", 3'b001, ALU_SLL, {7'h00, 5'($urandom())}, rd_full, rd_full);
      case_load("c.lwsp", 3'b010, MEM_WORD, 1'b0, {4'b0, 6'($urandom()), 2'b0}, rd_full, 5'd2);
      case_jalr("c.jr", 12'h000, 5'd0, rs_full);
      case_op("c.mv", 7'h00, 3'b000, ALU_ADD, 1'b0, 1'b0, 2'd0, rd_full, 5'd0, rs_full);
      case_jalr("c.jalr", 12'h000, 5'd1, rs_full);
      case_op("c.add", 7'h00, 3'b000, ALU_ADD, 1'b0, 1'b0, 2'd0, rd_full, rd_full, rs_full);
      case_store("c.swsp", 3'b010, MEM_WORD, {4'b0, 6'($urandom()), 2'b0}, 5'd2, rs_full);
    end
    case_system("c.ebreak", 32'h0010_0073, 1);
  endtask

  // ---------------------------------------------------------------------------
  // ILLEGAL ENCODINGS
  // ---------------------------------------------------------------------------
  task automatic expect_illegal(input string name, input word_t word);
    expect_ctrl({"illegal ", name}, word, illegal_ctrl(word));
  endtask

  task automatic illegal_cases();
    logic [4:0] legal_major[11];
    legal_major = '{
        5'b00000,
        5'b00011,
        5'b00100,
        5'b00101,
        5'b01000,
        5'b01100,
        5'b01101,
        5'b11000,
        5'b11001,
        5'b11011,
        5'b11100
    };

    expect_illegal("all zeros", 32'h0000_0000);
    expect_illegal("all ones", 32'hFFFF_FFFF);
    expect_illegal("16-bit parcel", 32'h0000_4501);

    // Every major opcode outside RV32IM, Zicsr and Zifencei
    for (int major = 0; major < 32; major++) begin
      logic known;
      known = 1'b0;
      foreach (legal_major[index]) if (legal_major[index] == 5'(major)) known = 1'b1;
      if (!known) begin
        for (int round = 0; round < 4; round++) begin
          expect_illegal($sformatf("major opcode %05b", major), {25'($urandom()), 5'(major), 2'b11
                         });
        end
      end
    end

    // Low bits other than 11 on otherwise legal words
    for (int low = 0; low < 3; low++) begin
      expect_illegal("addi with low bits", {i_type(12'h001, 5'd1, 3'b000, 5'd1, OP_IMM
                     )} & ~32'h3 | word_t'(low));
    end

    for (int funct3 = 1; funct3 < 8; funct3++) begin
      expect_illegal("jalr funct3", i_type(12'($urandom()), any_reg(), 3'(funct3), any_reg(), JALR
                     ));
    end
    expect_illegal("branch funct3 010", b_type(13'h10, 5'd1, 5'd2, 3'b010));
    expect_illegal("branch funct3 011", b_type(13'h10, 5'd1, 5'd2, 3'b011));
    expect_illegal("ld", i_type(12'h0, 5'd1, 3'b011, 5'd2, LOAD));
    expect_illegal("lwu", i_type(12'h0, 5'd1, 3'b110, 5'd2, LOAD));
    expect_illegal("load funct3 111", i_type(12'h0, 5'd1, 3'b111, 5'd2, LOAD));
    expect_illegal("sd", s_type(12'h0, 5'd1, 5'd2, 3'b011, STORE));
    for (int funct3 = 4; funct3 < 8; funct3++) begin
      expect_illegal("store funct3", s_type(12'h0, 5'd1, 5'd2, 3'(funct3), STORE));
    end

    // Shift immediates with a sixth shamt bit or a wrong funct7
    expect_illegal("slli shamt 32", r_type(7'h01, 5'd0, 5'd3, 3'b001, 5'd4, OP_IMM));
    expect_illegal("slli funct7 0x20", r_type(7'h20, 5'd1, 5'd3, 3'b001, 5'd4, OP_IMM));
    expect_illegal("srli shamt 32", r_type(7'h01, 5'd0, 5'd3, 3'b101, 5'd4, OP_IMM));
    expect_illegal("srai shamt 32", r_type(7'h21, 5'd0, 5'd3, 3'b101, 5'd4, OP_IMM));
    expect_illegal("shift funct7 0x40", r_type(7'h40, 5'd1, 5'd3, 3'b101, 5'd4, OP_IMM));

    // Register operations with unknown funct7
    for (int funct3 = 0; funct3 < 8; funct3++) begin
      if (funct3 != 0 && funct3 != 5) begin
        expect_illegal("op funct7 0x20", r_type(7'h20, 5'd1, 5'd2, 3'(funct3), 5'd3, OP));
      end
      expect_illegal("op funct7 0x40", r_type(7'h40, 5'd1, 5'd2, 3'(funct3), 5'd3, OP));
      expect_illegal("op funct7 0x7f", r_type(7'h7F, 5'd1, 5'd2, 3'(funct3), 5'd3, OP));
      expect_illegal("op funct7 0x02", r_type(7'h02, 5'd1, 5'd2, 3'(funct3), 5'd3, OP));
    end

    for (int funct3 = 2; funct3 < 8; funct3++) begin
      expect_illegal("misc-mem funct3", i_type(12'h0, 5'd0, 3'(funct3), 5'd0, MISC_MEM));
    end

    // System words that are not exactly ecall, ebreak, mret or wfi
    expect_illegal("sret", 32'h1020_0073);
    expect_illegal("uret", 32'h0020_0073);
    expect_illegal("sfence.vma", 32'h1200_0073);
    expect_illegal("ecall with rd", 32'h0000_00F3);
    expect_illegal("ebreak with rs1", 32'h0010_8073);
    expect_illegal("mret with rd", 32'h3020_00F3);
    expect_illegal("wfi with rs1", 32'h1050_8073);
    expect_illegal("system funct3 100", i_type(12'h600, 5'd1, 3'b100, 5'd2, SYSTEM));

    // Other extensions
    expect_illegal("lr.w", 32'h1005_252F);
    expect_illegal("flw", 32'h0005_2507);
    expect_illegal("mulw", 32'h02B5_053B);
  endtask

  // ---------------------------------------------------------------------------
  // FETCH FAULTS
  // ---------------------------------------------------------------------------
  // A faulted word decodes to the idle word whatever it holds, and still
  // says whether it would have been illegal
  task automatic fault_cases();
    word_t legal_words[6];
    legal_words = '{
        r_type(7'h00, 5'd3, 5'd2, 3'b000, 5'd1, OP),
        i_type(12'h010, 5'd2, 3'b010, 5'd5, LOAD),
        s_type(12'h004, 5'd6, 5'd2, 3'b010, STORE),
        i_type(12'h340, 5'd7, 3'b001, 5'd8, SYSTEM),
        j_type(21'h000100, 5'd1),
        32'h0000_0073
    };
    fault = 1'b1;
    foreach (legal_words[index]) begin
      expect_ctrl("faulted legal word", legal_words[index], idle_ctrl(legal_words[index]));
    end
    expect_ctrl("faulted zero word", 32'h0000_0000, illegal_ctrl(32'h0000_0000));
    expect_ctrl("faulted ones word", 32'hFFFF_FFFF, illegal_ctrl(32'hFFFF_FFFF));
    fault = 1'b0;
  endtask

  initial begin
    void'($urandom(seed_of("decoder-table")));
    checks   = 0;
    failures = 0;
    cases    = 0;
    instr    = '0;
    fault    = 1'b0;

    check_encoders();
    rv32im_cases();
    rvc_cases();
    illegal_cases();
    fault_cases();

    $display("tb_decoder: %0d cases, %0d checks, %0d failures", cases, checks, failures);
    if (failures != 0 || cases == 0) $fatal(1, "tb_decoder FAILED");
    $display("tb_decoder PASSED");
    $finish;
  end

endmodule
