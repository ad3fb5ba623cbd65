// Seeded random source and reference arithmetic for the execute testbenches.
package tb_execute_pkg;
  import gs_pkg::*;

  localparam word_t INT_MIN = 32'h8000_0000;
  localparam word_t INT_MAX = 32'h7FFF_FFFF;
  localparam word_t MINUS_ONE = 32'hFFFF_FFFF;

  // Operands every arithmetic test runs against each other
  localparam int unsigned NUM_CORNERS = 9;
  localparam word_t CORNERS[NUM_CORNERS] = '{
      32'h0000_0000,
      32'h0000_0001,
      32'hFFFF_FFFF,
      32'h8000_0000,
      32'h7FFF_FFFF,
      32'h0000_0002,
      32'hFFFF_FFFE,
      32'h0001_0000,
      32'h0000_FFFF
  };

  // ---------------------------------------------------------------------------
  // RANDOM SOURCE
  // ---------------------------------------------------------------------------
  // Seeds are names, hashed with 64-bit FNV-1a into an xorshift64 state.
  class tb_random;
    local longint unsigned state;

    function new(string seed_name);
      longint unsigned hash;
      hash = 64'hCBF2_9CE4_8422_2325;
      for (int i = 0; i < seed_name.len(); i++) begin
        hash = hash ^ longint'(seed_name[i]);
        hash = hash * 64'h0000_0100_0000_01B3;
      end
      state = (hash == 0) ? 64'h9E37_79B9_7F4A_7C15 : hash;
    endfunction

    function longint unsigned next64();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    function word_t word();
      longint unsigned value;
      value = next64();
      return value[63:32];
    endfunction

    // Value below limit, by multiply-shift so that no divide is needed
    function int unsigned below(int unsigned limit);
      longint unsigned value;
      value = {32'b0, word()} * longint'(limit);
      return int'(value[63:32]);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    // Mostly uniform words, sometimes a corner or a small value
    function word_t operand();
      case (below(
          4
      ))
        0: return CORNERS[below(NUM_CORNERS)];
        1: return word_t'(below(64)) - word_t'(32);
        default: return word();
      endcase
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // REFERENCE ARITHMETIC (RISC-V unprivileged specification, M extension)
  // ---------------------------------------------------------------------------
  function automatic word_t mul_ref(mul_op_e op, word_t a, word_t b);
    longint signed_a;
    longint signed_b;
    longint unsigned_a;
    longint unsigned_b;
    longint product;
    signed_a   = longint'($signed(a));
    signed_b   = longint'($signed(b));
    unsigned_a = longint'({32'b0, a});
    unsigned_b = longint'({32'b0, b});
    case (op)
      MUL_MUL:    product = signed_a * signed_b;
      MUL_MULH:   product = signed_a * signed_b;
      MUL_MULHSU: product = signed_a * unsigned_b;
      default:    product = unsigned_a * unsigned_b;
    endcase
    return (op == MUL_MUL) ? product[31:0] : product[63:32];
  endfunction

  function automatic word_t div_ref(div_op_e op, word_t a, word_t b);
    longint signed_a;
    longint signed_b;
    longint unsigned_a;
    longint unsigned_b;
    longint value;
    signed_a   = longint'($signed(a));
    signed_b   = longint'($signed(b));
    unsigned_a = longint'({32'b0, a});
    unsigned_b = longint'({32'b0, b});
    if (b == 0) return (op == DIV_DIV || op == DIV_DIVU) ? MINUS_ONE : a;
    if (op == DIV_DIV && a == INT_MIN && b == MINUS_ONE) return INT_MIN;
    if (op == DIV_REM && a == INT_MIN && b == MINUS_ONE) return '0;
    case (op)
      DIV_DIV:  value = signed_a / signed_b;
      DIV_REM:  value = signed_a % signed_b;
      DIV_DIVU: value = unsigned_a / unsigned_b;
      default:  value = unsigned_a % unsigned_b;
    endcase
    return value[31:0];
  endfunction

  function automatic word_t alu_ref(alu_op_e op, word_t a, word_t b);
    int unsigned shamt;
    shamt = int'(b[4:0]);
    case (op)
      ALU_ADD:    return a + b;
      ALU_SUB:    return a - b;
      ALU_SLL:    return a << shamt;
      ALU_SLT:    return ($signed(a) < $signed(b)) ? 32'd1 : 32'd0;
      ALU_SLTU:   return (a < b) ? 32'd1 : 32'd0;
      ALU_XOR:    return a ^ b;
      ALU_SRL:    return a >> shamt;
      ALU_SRA: begin
        longint extended;
        extended = longint'($signed(a)) >>> shamt;
        return extended[31:0];
      end
      ALU_OR:     return a | b;
      ALU_AND:    return a & b;
      ALU_PASS_B: return b;
      default:    return 'x;
    endcase
  endfunction

endpackage
