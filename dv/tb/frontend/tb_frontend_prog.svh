// Program image generator and program-order reference for the front end.

// ---------------------------------------------------------------------------
// SEEDS AND RANDOM NUMBERS
// ---------------------------------------------------------------------------
int unsigned rng_state;

function automatic int unsigned seed_of(input string name);
  int unsigned hash;
  hash = 32'h811C9DC5;
  for (int index = 0; index < name.len(); index++) begin
    hash = (hash ^ 32'(name[index])) * 32'h0100_0193;
  end
  return (hash == 0) ? 32'h1 : hash;
endfunction

function automatic int unsigned rand32();
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
endfunction

function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
  return low + (rand32() % (high - low + 1));
endfunction

// ---------------------------------------------------------------------------
// BASE ENCODINGS
// ---------------------------------------------------------------------------
localparam logic [6:0] OPC_IMM = 7'b0010011;
localparam logic [6:0] OPC_REG = 7'b0110011;
localparam logic [6:0] OPC_LUI = 7'b0110111;
localparam logic [6:0] OPC_AUIPC = 7'b0010111;
localparam logic [6:0] OPC_LOAD = 7'b0000011;
localparam logic [6:0] OPC_STORE = 7'b0100011;
localparam logic [6:0] OPC_BRANCH = 7'b1100011;
localparam logic [6:0] OPC_JAL = 7'b1101111;
localparam logic [6:0] OPC_JALR = 7'b1100111;

function automatic logic [31:0] enc_i(input int imm, input int rs1, input int funct3, input int rd,
                                      input logic [6:0] opcode);
  return {12'(imm), 5'(rs1), 3'(funct3), 5'(rd), opcode};
endfunction

function automatic logic [31:0] enc_r(input int funct7, input int rs2, input int rs1,
                                      input int funct3, input int rd);
  return {7'(funct7), 5'(rs2), 5'(rs1), 3'(funct3), 5'(rd), OPC_REG};
endfunction

function automatic logic [31:0] enc_s(input int imm, input int rs2, input int rs1);
  logic [11:0] value;
  value = 12'(imm);
  return {value[11:5], 5'(rs2), 5'(rs1), 3'b010, value[4:0], OPC_STORE};
endfunction

function automatic logic [31:0] enc_b(input int offset, input int rs2, input int rs1,
                                      input int funct3);
  logic [12:0] value;
  value = 13'(offset);
  return {value[12], value[10:5], 5'(rs2), 5'(rs1), 3'(funct3), value[4:1], value[11], OPC_BRANCH};
endfunction

function automatic logic [31:0] enc_j(input int offset, input int rd);
  logic [20:0] value;
  value = 21'(offset);
  return {value[20], value[10:1], value[11], value[19:12], 5'(rd), OPC_JAL};
endfunction

// ---------------------------------------------------------------------------
// COMPRESSED ENCODINGS
// ---------------------------------------------------------------------------
function automatic logic [15:0] enc_cj(input int funct3, input int offset);
  logic [11:0] value;
  value = 12'(offset);
  return {
    3'(funct3),
    value[11],
    value[4],
    value[9:8],
    value[10],
    value[6],
    value[7],
    value[3:1],
    value[5],
    2'b01
  };
endfunction

function automatic logic [15:0] enc_cb(input int funct3, input int rs1_short, input int offset);
  logic [8:0] value;
  value = 9'(offset);
  return {3'(funct3), value[8], value[4:3], 3'(rs1_short), value[7:6], value[2:1], value[5], 2'b01};
endfunction

// ---------------------------------------------------------------------------
// PROGRAM IMAGE
// ---------------------------------------------------------------------------
localparam int IMAGE_HALVES = 8192;  // first 16 KiB of the ITCM

typedef enum int {
  CTI_NONE,
  CTI_BRANCH,
  CTI_JUMP,
  CTI_CALL,
  CTI_RETURN
} cti_e;

logic [15:0] image[IMAGE_HALVES];
int ins_len[IMAGE_HALVES];  // bytes, 0 where no instruction starts
logic [31:0] ins_expect[IMAGE_HALVES];  // expected 32-bit form
cti_e ins_cti[IMAGE_HALVES];
int ins_target[IMAGE_HALVES];  // halfword index of a direct or table target
int ins_trip[IMAGE_HALVES];  // loop branch trip count, 0 for a pattern branch
int ins_form[IMAGE_HALVES];  // encoding form for late patching
int cursor;

typedef struct {
  int position;
  int label;
} fixup_t;

fixup_t fixups[$];
int labels[64];

function automatic void image_clear();
  for (int index = 0; index < IMAGE_HALVES; index++) begin
    image[index]      = 16'h0000;
    ins_len[index]    = 0;
    ins_expect[index] = '0;
    ins_cti[index]    = CTI_NONE;
    ins_target[index] = 0;
    ins_trip[index]   = 0;
    ins_form[index]   = 0;
  end
  fixups.delete();
  cursor = 0;
endfunction

function automatic void emit16(input logic [15:0] parcel, input logic [31:0] expect_word);
  image[cursor]      = parcel;
  ins_len[cursor]    = 2;
  ins_expect[cursor] = expect_word;
  cursor += 1;
endfunction

function automatic void emit32(input logic [31:0] word);
  image[cursor]      = word[15:0];
  image[cursor+1]    = word[31:16];
  ins_len[cursor]    = 4;
  ins_expect[cursor] = word;
  cursor += 2;
endfunction

// Non-control filler, compressed or not; a few are reserved encodings
function automatic void emit_filler(input int compressed_percent);
  int rd;
  int rs2;
  int imm;
  int choice;
  rd  = rand_range(1, 31);
  rs2 = rand_range(1, 31);
  imm = int'(rand_range(0, 63)) - 32;
  if (rand_range(0, 99) >= compressed_percent) begin
    choice = rand_range(0, 5);
    case (choice)
      0: emit32(enc_i(int'(rand32() % 4096), rand_range(0, 31), rand_range(0, 7) & 6, rd, OPC_IMM));
      1: emit32(enc_r(0, rs2, rand_range(0, 31), rand_range(0, 7), rd));
      2: emit32({rand32() % (1 << 20), 5'(rd), OPC_LUI});
      3: emit32({rand32() % (1 << 20), 5'(rd), OPC_AUIPC});
      4: emit32(enc_i(int'(rand32() % 4096), rand_range(0, 31), 2, rd, OPC_LOAD));
      default: emit32(enc_s(int'(rand32() % 4096), rs2, rand_range(0, 31)));
    endcase
    return;
  end
  choice = rand_range(0, 19);
  case (choice)
    0: emit16({3'b000, 1'(imm >> 5), 5'(rd), 5'(imm), 2'b01}, enc_i(imm, rd, 0, rd, OPC_IMM));
    1: emit16({3'b010, 1'(imm >> 5), 5'(rd), 5'(imm), 2'b01}, enc_i(imm, 0, 0, rd, OPC_IMM));
    2: begin
      int lui_rd;
      int nz;
      lui_rd = (rd == 2) ? 3 : rd;
      nz = (imm == 0) ? 7 : imm;
      emit16({3'b011, 1'(nz >> 5), 5'(lui_rd), 5'(nz), 2'b01}, {20'(nz), 5'(lui_rd), OPC_LUI});
    end
    3: emit16({3'b100, 1'b0, 5'(rd), 5'(rs2), 2'b10}, enc_r(0, rs2, 0, 0, rd));
    4: emit16({3'b100, 1'b1, 5'(rd), 5'(rs2), 2'b10}, enc_r(0, rs2, rd, 0, rd));
    5: begin
      int short_rd;
      int short_rs2;
      int op;
      logic [2:0] funct3_of[4];
      funct3_of = '{3'b000, 3'b100, 3'b110, 3'b111};
      short_rd = rand_range(0, 7);
      short_rs2 = rand_range(0, 7);
      op = rand_range(0, 3);
      emit16({3'b100, 1'b0, 2'b11, 3'(short_rd), 2'(op), 3'(short_rs2), 2'b01}, enc_r(
             (op == 0) ? 32 : 0, short_rs2 + 8, short_rd + 8, funct3_of[op], short_rd + 8));
    end
    6: begin
      int shamt;
      shamt = rand_range(0, 31);
      emit16({3'b000, 1'b0, 5'(rd), 5'(shamt), 2'b10}, enc_i(shamt, rd, 1, rd, OPC_IMM));
    end
    7: begin
      int short_rd;
      int shamt;
      short_rd = rand_range(0, 7);
      shamt = rand_range(0, 31);
      emit16({3'b100, 1'b0, 2'b00, 3'(short_rd), 5'(shamt), 2'b01}, enc_i(
             shamt, short_rd + 8, 5, short_rd + 8, OPC_IMM));
    end
    8: begin
      int short_rd;
      int shamt;
      short_rd = rand_range(0, 7);
      shamt = rand_range(0, 31);
      emit16({3'b100, 1'b0, 2'b01, 3'(short_rd), 5'(shamt), 2'b01}, enc_i(
             shamt | 32'h400, short_rd + 8, 5, short_rd + 8, OPC_IMM));
    end
    9: begin
      int short_rd;
      short_rd = rand_range(0, 7);
      emit16({3'b100, 1'(imm >> 5), 2'b10, 3'(short_rd), 5'(imm), 2'b01}, enc_i(
             imm, short_rd + 8, 7, short_rd + 8, OPC_IMM));
    end
    10: begin
      int short_rd;
      int short_rs1;
      int offset;
      short_rd = rand_range(0, 7);
      short_rs1 = rand_range(0, 7);
      offset = rand_range(0, 31) * 4;
      emit16({
             3'b010,
             3'(offset >> 3),
             3'(short_rs1),
             1'(offset >> 2),
             1'(offset >> 6),
             3'(short_rd),
             2'b00
             }, enc_i(offset, short_rs1 + 8, 2, short_rd + 8, OPC_LOAD));
    end
    11: begin
      int short_rs2;
      int short_rs1;
      int offset;
      short_rs2 = rand_range(0, 7);
      short_rs1 = rand_range(0, 7);
      offset = rand_range(0, 31) * 4;
      emit16({
             3'b110,
             3'(offset >> 3),
             3'(short_rs1),
             1'(offset >> 2),
             1'(offset >> 6),
             3'(short_rs2),
             2'b00
             }, enc_s(offset, short_rs2 + 8, short_rs1 + 8));
    end
    12: begin
      int offset;
      offset = rand_range(0, 63) * 4;
      emit16({3'b010, 1'(offset >> 5), 5'(rd), 3'(offset >> 2), 2'(offset >> 6), 2'b10}, enc_i(
             offset, 2, 2, rd, OPC_LOAD));
    end
    13: begin
      int offset;
      offset = rand_range(0, 63) * 4;
      emit16({3'b110, 4'(offset >> 2), 2'(offset >> 6), 5'(rs2), 2'b10}, enc_s(offset, rs2, 2));
    end
    14: begin
      int short_rd;
      int offset;
      short_rd = rand_range(0, 7);
      offset   = rand_range(1, 255) * 4;
      emit16({
             3'b000,
             2'(offset >> 4),
             4'(offset >> 6),
             1'(offset >> 2),
             1'(offset >> 3),
             3'(short_rd),
             2'b00
             }, enc_i(offset, 2, 0, short_rd + 8, OPC_IMM));
    end
    15: begin
      int offset;
      offset = (int'(rand_range(0, 62)) - 32) * 16;
      if (offset == 0) offset = 16;
      emit16({
             3'b011,
             1'(offset >> 9),
             5'd2,
             1'(offset >> 4),
             1'(offset >> 6),
             2'(offset >> 7),
             1'(offset >> 5),
             2'b01
             }, enc_i(offset, 2, 0, 2, OPC_IMM));
    end
    16: emit16(16'h9002, 32'h0010_0073);
    17: begin
      // Reserved encodings expand to zero
      logic [15:0] reserved[6];
      reserved = '{16'h0000, 16'h4002, 16'h8002, 16'h6000, 16'h6101, 16'h1006};
      emit16(reserved[rand_range(0, 5)], 32'h0);
    end
    default: emit16(16'h0001, enc_i(0, 0, 0, 0, OPC_IMM));
  endcase
endfunction

function automatic void emit_fillers(input int count, input int compressed_percent);
  for (int index = 0; index < count; index++) emit_filler(compressed_percent);
endfunction

// Conditional branch at cursor to a halfword index, compressed where it fits
function automatic void emit_branch(input int target, input int trip, input bit compressed);
  int offset;
  int position;
  offset   = (target - cursor) * 2;
  position = cursor;
  if (compressed && (offset >= -256) && (offset < 256)) begin
    int rs1_short;
    int not_equal;
    rs1_short = rand_range(0, 7);
    not_equal = rand_range(0, 1);
    emit16(enc_cb(not_equal ? 3'b111 : 3'b110, rs1_short, offset), enc_b(
           offset, 0, rs1_short + 8, not_equal));
  end else begin
    int funct3_pick[6];
    funct3_pick = '{0, 1, 4, 5, 6, 7};
    emit32(enc_b(offset, rand_range(0, 31), rand_range(0, 31), funct3_pick[rand_range(0, 5)]));
  end
  ins_cti[position]    = CTI_BRANCH;
  ins_target[position] = target;
  ins_trip[position]   = trip;
endfunction

// Direct jump or call whose offset is filled in once the label is placed
function automatic void emit_direct(input cti_e kind, input int label, input bit compressed);
  int position;
  position = cursor;
  if (compressed) emit16(16'h0001, 32'h0);
  else emit32(32'h0000_0013);
  ins_cti[position]  = kind;
  ins_form[position] = compressed ? 1 : 0;
  fixups.push_back('{position, label});
endfunction

function automatic void patch_direct(input int position, input int target);
  int offset;
  int link;
  offset = (target - position) * 2;
  link = (ins_cti[position] == CTI_CALL) ? 1 : 0;
  ins_target[position] = target;
  if (ins_form[position] == 1 && (offset < -2048 || offset >= 2048)) begin
    $fatal(1, "program too large for a compressed jump at half %0d", position);
  end
  if (ins_form[position] == 1) begin
    image[position]      = enc_cj(link ? 3'b001 : 3'b101, offset);
    ins_expect[position] = enc_j(offset, link);
  end else begin
    logic [31:0] word;
    word                 = enc_j(offset, link ? (rand_range(0, 1) ? 1 : 5) : 0);
    image[position]      = word[15:0];
    image[position+1]    = word[31:16];
    ins_expect[position] = word;
  end
endfunction

// Indirect call through t0 or ra, target held in the program table
function automatic void emit_indirect_call(input int target);
  int position;
  position = cursor;
  if (rand_range(0, 1)) emit16({3'b100, 1'b1, 5'd6, 5'd0, 2'b10}, enc_i(0, 6, 0, 1, OPC_JALR));
  else emit32(enc_i(0, 7, 0, 1, OPC_JALR));
  ins_cti[position]    = CTI_CALL;
  ins_target[position] = target;
endfunction

function automatic void emit_return();
  int position;
  position = cursor;
  case (rand_range(
      0, 2
  ))
    0: emit16({3'b100, 1'b0, 5'd1, 5'd0, 2'b10}, enc_i(0, 1, 0, 0, OPC_JALR));
    1: emit16({3'b100, 1'b0, 5'd5, 5'd0, 2'b10}, enc_i(0, 5, 0, 0, OPC_JALR));
    default: emit32(enc_i(0, 1, 0, 0, OPC_JALR));
  endcase
  ins_cti[position] = CTI_RETURN;
endfunction

// ---------------------------------------------------------------------------
// RANDOM PROGRAM
// ---------------------------------------------------------------------------
// Main walks segments (fillers, loops, forward branches, calls, jumps) and
// jumps back to its start; four functions follow, each may call the next.
function automatic void build_random(input int segments, input int compressed_percent,
                                     input int min_gap);
  int function_start[4];
  image_clear();
  for (int segment = 0; segment < segments; segment++) begin
    case (rand_range(
        0, 5
    ))
      0: emit_fillers(rand_range(1, 6) + min_gap, compressed_percent);
      1: begin
        int head;
        head = cursor;
        emit_fillers(rand_range(2, 6) + min_gap, compressed_percent);
        emit_branch(head, rand_range(2, 5), rand_range(0, 1));
      end
      2: begin
        int position;
        int skip;
        position = cursor;
        emit_branch(0, 0, rand_range(0, 1));
        skip = rand_range(1, 5);
        emit_fillers(skip, compressed_percent);
        // Re-encode with the real forward offset, same length as before
        begin
          int saved;
          int length;
          saved  = cursor;
          length = ins_len[position];
          cursor = position;
          emit_branch(saved, 0, length == 2);
          cursor = saved;
        end
        emit_fillers(min_gap, compressed_percent);
      end
      3: begin
        emit_direct(CTI_CALL, rand_range(0, 3), rand_range(0, 1));
        emit_fillers(min_gap, compressed_percent);
      end
      4: begin
        emit_direct(CTI_JUMP, 8 + segment % 56, rand_range(0, 1));
        emit_fillers(rand_range(1, 3), compressed_percent);
        labels[8+segment%56] = cursor;
        emit_fillers(min_gap, compressed_percent);
      end
      default: begin
        emit_indirect_call(-1 - int'(rand_range(0, 3)));
        emit_fillers(min_gap, compressed_percent);
      end
    endcase
  end
  labels[4] = 0;
  emit_direct(CTI_JUMP, 4, rand_range(0, 1));
  emit_fillers(2, compressed_percent);

  for (int index = 0; index < 4; index++) begin
    function_start[index] = cursor;
    labels[index] = cursor;
    emit_fillers(rand_range(1, 4) + min_gap, compressed_percent);
    if (index < 3 && rand_range(0, 1)) begin
      emit_direct(CTI_CALL, index + 1, rand_range(0, 1));
      emit_fillers(min_gap, compressed_percent);
    end
    emit_fillers(1, compressed_percent);
    emit_return();
    emit_fillers(2, compressed_percent);
  end

  // Resolve labels and the indirect call table
  foreach (fixups[index]) patch_direct(fixups[index].position, labels[fixups[index].label%64]);
  for (int position = 0; position < cursor; position++) begin
    if (ins_cti[position] == CTI_CALL && ins_target[position] < 0) begin
      ins_target[position] = function_start[-1-ins_target[position]];
    end
  end
endfunction

// Deep call chain of six functions, past the four return stack entries
function automatic void build_call_chain(input int min_gap);
  image_clear();
  emit_fillers(min_gap, 50);
  emit_direct(CTI_CALL, 0, 1);
  emit_fillers(min_gap, 50);
  labels[10] = 0;
  emit_direct(CTI_JUMP, 10, 0);
  emit_fillers(2, 50);
  for (int index = 0; index < 6; index++) begin
    labels[index] = cursor;
    emit_fillers(min_gap, 50);
    if (index < 5) begin
      emit_direct(CTI_CALL, index + 1, index % 2);
      emit_fillers(min_gap, 50);
    end
    emit_return();
    emit_fillers(2, 50);
  end
  foreach (fixups[index]) patch_direct(fixups[index].position, labels[fixups[index].label]);
endfunction

// A branch that alternates outcome, with a call on its fall-through path and
// a return soon after its target, so every misprediction leaves a push or a
// pop on the wrong path for the repair to undo.
function automatic void build_ras_repair();
  int position;
  int saved;
  image_clear();
  emit_fillers(16, 50);
  emit_direct(CTI_CALL, 0, 0);
  emit_fillers(16, 50);
  labels[10] = 0;
  emit_direct(CTI_JUMP, 10, 0);
  emit_fillers(2, 50);

  labels[0] = cursor;
  emit_fillers(16, 50);
  position = cursor;
  emit_branch(cursor, 2, 0);
  emit_fillers(1, 0);
  emit_direct(CTI_CALL, 1, 0);
  emit_fillers(16, 50);
  saved  = cursor;
  cursor = position;
  emit_branch(saved, 2, 0);
  cursor = saved;
  emit_fillers(2, 0);
  emit_return();
  emit_fillers(2, 50);

  labels[1] = cursor;
  emit_fillers(16, 50);
  emit_return();
  emit_fillers(2, 50);
  foreach (fixups[index]) patch_direct(fixups[index].position, labels[fixups[index].label]);
endfunction

// A compressed loop branch followed by a compressed instruction, and a
// 32-bit forward branch that is mostly taken, both to be overwritten later
function automatic void build_stale();
  int head;
  int position;
  int saved;
  image_clear();
  emit_fillers(16, 50);
  head = cursor;
  emit_fillers(16, 50);
  emit_branch(head, 4, 1);
  emit_filler(100);
  emit_fillers(16, 50);
  position = cursor;
  emit_branch(cursor, 5, 0);
  emit_fillers(3, 50);
  saved  = cursor;
  cursor = position;
  emit_branch(saved, 5, 0);
  cursor = saved;
  emit_fillers(16, 50);
  labels[10] = 0;
  emit_direct(CTI_JUMP, 10, 0);
  emit_fillers(2, 50);
  foreach (fixups[index]) patch_direct(fixups[index].position, labels[fixups[index].label]);
endfunction

// ---------------------------------------------------------------------------
// PROGRAM-ORDER REFERENCE
// ---------------------------------------------------------------------------
typedef struct {
  int          pc_half;
  logic [31:0] instr;
  bit          compressed;
  logic [15:0] parcel;
  cti_e        cti;
  bit          taken;
  int          next_half;
} expect_t;

int walk_pc;
int walk_stack[$];
int walk_visits[IMAGE_HALVES];

function automatic void walk_reset(input int start_half);
  walk_pc = start_half;
  walk_stack.delete();
  for (int index = 0; index < IMAGE_HALVES; index++) walk_visits[index] = 0;
endfunction

function automatic expect_t walk_step();
  expect_t record;
  int fallthrough;
  record.pc_half = walk_pc;
  record.instr = ins_expect[walk_pc];
  record.compressed = (ins_len[walk_pc] == 2);
  record.parcel = image[walk_pc];
  record.cti = ins_cti[walk_pc];
  record.taken = 1'b0;
  fallthrough = walk_pc + ins_len[walk_pc] / 2;
  if (ins_len[walk_pc] == 0) $fatal(1, "reference walked off the program at half %0d", walk_pc);
  case (record.cti)
    CTI_BRANCH: begin
      int visit;
      visit = walk_visits[walk_pc];
      walk_visits[walk_pc] += 1;
      if (ins_trip[walk_pc] != 0)
        record.taken = (visit % ins_trip[walk_pc]) != (ins_trip[walk_pc] - 1);
      else record.taken = ((seed_of($sformatf("%0d:%0d", walk_pc, visit)) >> 7) & 1) != 0;
    end
    CTI_JUMP, CTI_CALL, CTI_RETURN: record.taken = 1'b1;
    default: ;
  endcase
  if (record.cti == CTI_CALL) walk_stack.push_back(fallthrough);
  if (!record.taken) record.next_half = fallthrough;
  else if (record.cti == CTI_RETURN) record.next_half = walk_stack.pop_back();
  else record.next_half = ins_target[walk_pc];
  walk_pc = record.next_half;
  return record;
endfunction
