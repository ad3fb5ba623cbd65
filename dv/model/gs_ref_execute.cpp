// Instruction decode and execution, and RVC expansion.
#include "gs_ref_model.h"

namespace gs_ref {

namespace {

uint32_t bits(uint32_t value, int high, int low) { return (value >> low) & ((1u << (high - low + 1)) - 1u); }
uint32_t bit(uint32_t value, int at) { return (value >> at) & 1u; }

int32_t sign_extend(uint32_t value, int width)
{
    uint32_t shift = 32 - width;
    return static_cast<int32_t>(value << shift) >> shift;
}

// RV32I ENCODERS
uint32_t r_type(uint32_t funct7, uint32_t rs2, uint32_t rs1, uint32_t funct3, uint32_t rd, uint32_t opcode)
{
    return funct7 << 25 | rs2 << 20 | rs1 << 15 | funct3 << 12 | rd << 7 | opcode;
}

uint32_t i_type(int32_t imm, uint32_t rs1, uint32_t funct3, uint32_t rd, uint32_t opcode)
{
    return (static_cast<uint32_t>(imm) & 0xFFF) << 20 | rs1 << 15 | funct3 << 12 | rd << 7 | opcode;
}

uint32_t s_type(int32_t imm, uint32_t rs2, uint32_t rs1, uint32_t funct3, uint32_t opcode)
{
    uint32_t u = static_cast<uint32_t>(imm);
    return bits(u, 11, 5) << 25 | rs2 << 20 | rs1 << 15 | funct3 << 12 | bits(u, 4, 0) << 7 | opcode;
}

uint32_t b_type(int32_t imm, uint32_t rs2, uint32_t rs1, uint32_t funct3)
{
    uint32_t u = static_cast<uint32_t>(imm);
    return bit(u, 12) << 31 | bits(u, 10, 5) << 25 | rs2 << 20 | rs1 << 15 | funct3 << 12 | bits(u, 4, 1) << 8 |
           bit(u, 11) << 7 | 0x63;
}

uint32_t j_type(int32_t imm, uint32_t rd)
{
    uint32_t u = static_cast<uint32_t>(imm);
    return bit(u, 20) << 31 | bits(u, 10, 1) << 21 | bit(u, 11) << 20 | bits(u, 19, 12) << 12 | rd << 7 | 0x6F;
}

constexpr uint32_t OP_LOAD = 0x03, OP_MISC_MEM = 0x0F, OP_IMM = 0x13, OP_AUIPC = 0x17, OP_STORE = 0x23,
                   OP_REG = 0x33, OP_LUI = 0x37, OP_BRANCH = 0x63, OP_JALR = 0x67, OP_JAL = 0x6F,
                   OP_SYSTEM = 0x73;

}  // namespace

uint32_t Hart::expand_compressed(uint16_t c, bool &illegal) const
{
    illegal = false;
    uint32_t quadrant = c & 3u, funct3 = bits(c, 15, 13);
    uint32_t rd = bits(c, 11, 7), rs2 = bits(c, 6, 2);
    uint32_t rdp = 8 + bits(c, 4, 2), rs1p = 8 + bits(c, 9, 7);

    if (quadrant == 0) {
        switch (funct3) {
        case 0: {
            uint32_t imm = bits(c, 10, 7) << 6 | bits(c, 12, 11) << 4 | bit(c, 5) << 3 | bit(c, 6) << 2;
            if (imm == 0) break;
            return i_type(imm, 2, 0, rdp, OP_IMM);
        }
        case 2: {
            uint32_t imm = bit(c, 5) << 6 | bits(c, 12, 10) << 3 | bit(c, 6) << 2;
            return i_type(imm, rs1p, 2, rdp, OP_LOAD);
        }
        case 6: {
            uint32_t imm = bit(c, 5) << 6 | bits(c, 12, 10) << 3 | bit(c, 6) << 2;
            return s_type(imm, rdp, rs1p, 2, OP_STORE);
        }
        default:
            break;
        }
    } else if (quadrant == 1) {
        int32_t imm6 = sign_extend(bit(c, 12) << 5 | bits(c, 6, 2), 6);
        int32_t jump = sign_extend(bit(c, 12) << 11 | bit(c, 8) << 10 | bits(c, 10, 9) << 8 | bit(c, 6) << 7 |
                                       bit(c, 7) << 6 | bit(c, 2) << 5 | bit(c, 11) << 4 | bits(c, 5, 3) << 1,
                                   12);
        int32_t branch = sign_extend(bit(c, 12) << 8 | bits(c, 6, 5) << 6 | bit(c, 2) << 5 | bits(c, 11, 10) << 3 |
                                         bits(c, 4, 3) << 1,
                                     9);
        switch (funct3) {
        case 0:
            return i_type(imm6, rd, 0, rd, OP_IMM);
        case 1:
            return j_type(jump, 1);
        case 2:
            return i_type(imm6, 0, 0, rd, OP_IMM);
        case 3:
            if (rd == 2) {
                int32_t imm = sign_extend(bit(c, 12) << 9 | bits(c, 4, 3) << 7 | bit(c, 5) << 6 | bit(c, 2) << 5 |
                                              bit(c, 6) << 4,
                                          10);
                if (imm == 0) break;
                return i_type(imm, 2, 0, 2, OP_IMM);
            }
            if (imm6 == 0) break;
            return static_cast<uint32_t>(imm6) << 12 | rd << 7 | OP_LUI;
        case 4: {
            uint32_t kind = bits(c, 11, 10);
            if (kind == 0 || kind == 1) {
                if (bit(c, 12)) break;
                return i_type((kind << 10) | bits(c, 6, 2), rs1p, 5, rs1p, OP_IMM);
            }
            if (kind == 2) return i_type(imm6, rs1p, 7, rs1p, OP_IMM);
            if (bit(c, 12)) break;
            static const uint32_t funct3s[4] = {0, 4, 6, 7};
            uint32_t op = bits(c, 6, 5);
            return r_type(op == 0 ? 0x20 : 0, rdp, rs1p, funct3s[op], rs1p, OP_REG);
        }
        case 5:
            return j_type(jump, 0);
        case 6:
            return b_type(branch, 0, rs1p, 0);
        case 7:
            return b_type(branch, 0, rs1p, 1);
        }
    } else if (quadrant == 2) {
        switch (funct3) {
        case 0:
            if (bit(c, 12)) break;
            return i_type(bits(c, 6, 2), rd, 1, rd, OP_IMM);
        case 2: {
            if (rd == 0) break;
            uint32_t imm = bits(c, 3, 2) << 6 | bit(c, 12) << 5 | bits(c, 6, 4) << 2;
            return i_type(imm, 2, 2, rd, OP_LOAD);
        }
        case 4:
            if (!bit(c, 12)) {
                if (rs2 == 0) {
                    if (rd == 0) break;
                    return i_type(0, rd, 0, 0, OP_JALR);
                }
                return r_type(0, rs2, 0, 0, rd, OP_REG);
            }
            if (rs2 == 0) {
                if (rd == 0) return 0x00100073;  // ebreak
                return i_type(0, rd, 0, 1, OP_JALR);
            }
            return r_type(0, rs2, rd, 0, rd, OP_REG);
        case 6: {
            uint32_t imm = bits(c, 8, 7) << 6 | bits(c, 12, 9) << 2;
            return s_type(imm, rs2, 2, 2, OP_STORE);
        }
        default:
            break;
        }
    }
    illegal = true;
    return 0;
}

bool Hart::execute(uint32_t insn, int length, StepResult &result)
{
    Commit &commit = result.commit;
    auto &x = state.x;
    uint32_t pc = state.pc;
    uint32_t opcode = insn & 0x7F, rd = bits(insn, 11, 7), funct3 = bits(insn, 14, 12);
    uint32_t rs1 = bits(insn, 19, 15), rs2 = bits(insn, 24, 20), funct7 = bits(insn, 31, 25);
    uint32_t a = x[rs1], b = x[rs2];
    int32_t imm_i = sign_extend(bits(insn, 31, 20), 12);
    int32_t imm_s = sign_extend(bits(insn, 31, 25) << 5 | bits(insn, 11, 7), 12);
    int32_t imm_b = sign_extend(bit(insn, 31) << 12 | bit(insn, 7) << 11 | bits(insn, 30, 25) << 5 |
                                    bits(insn, 11, 8) << 1,
                                13);
    int32_t imm_j = sign_extend(bit(insn, 31) << 20 | bits(insn, 19, 12) << 12 | bit(insn, 20) << 11 |
                                    bits(insn, 30, 21) << 1,
                                21);
    uint32_t next_pc = pc + length;
    uint32_t raw = commit.insn;

    auto trap = [&](uint32_t cause, uint32_t tval) {
        result.kind = StepResult::Trapped;
        result.trap = enter_trap(cause, tval, pc);
        return false;
    };
    auto write_rd = [&](uint32_t value) {
        if (rd == 0) return;
        x[rd] = value;
        commit.rd = static_cast<int>(rd);
        commit.rd_value = value;
    };
    auto take_oracle = [&](uint32_t &value) {
        commit.nondeterministic = true;
        if (oracle && rd != 0)
            if (auto seen = oracle->next_rd_value()) value = *seen;
    };
    int data_priv = (state.priv == 3 && (state.csr.mstatus & (1u << 17))) ? static_cast<int>(bits(state.csr.mstatus, 12, 11))
                                                                         : state.priv;

    switch (opcode) {
    case OP_LUI:
        write_rd(insn & 0xFFFFF000u);
        break;
    case OP_AUIPC:
        write_rd(pc + (insn & 0xFFFFF000u));
        break;
    case OP_JAL:
        write_rd(next_pc);
        next_pc = pc + imm_j;
        break;
    case OP_JALR:
        if (funct3 != 0) return trap(CAUSE_ILLEGAL, raw);
        next_pc = (a + imm_i) & ~1u;
        write_rd(pc + length);
        break;
    case OP_BRANCH: {
        bool taken = false;
        switch (funct3) {
        case 0: taken = a == b; break;
        case 1: taken = a != b; break;
        case 4: taken = static_cast<int32_t>(a) < static_cast<int32_t>(b); break;
        case 5: taken = static_cast<int32_t>(a) >= static_cast<int32_t>(b); break;
        case 6: taken = a < b; break;
        case 7: taken = a >= b; break;
        default: return trap(CAUSE_ILLEGAL, raw);
        }
        if (taken) next_pc = pc + imm_b;
        break;
    }
    case OP_LOAD: {
        int size = 1 << (funct3 & 3);
        if (funct3 == 3 || funct3 > 5) return trap(CAUSE_ILLEGAL, raw);
        uint32_t address = a + imm_i;
        if (address & (size - 1)) return trap(CAUSE_LOAD_MISALIGNED, address);
        Region region = region_of(address);
        bool slverr_memory = region == Region::AxiMemory && address - AXI_MEM_BASE >= AXI_MEM_BACKED;
        if (region == Region::None || region == Region::Itcm || slverr_memory ||
            !pmp_allows(address, size, 0, data_priv))
            return trap(CAUSE_LOAD_FAULT, address);
        uint32_t value = 0;
        if (region == Region::AxiDevice) {
            bool error = false;
            uint32_t word = devices.read(address, error);
            if (error) {
                record_bus_error(address);
                word = 0;
            }
            value = word >> (8 * (address & 3));
            commit.device_access = true;
            commit.closes_interval = true;
        } else if (region == Region::LocalDevice) {
            uint32_t strobe = ((1u << size) - 1) << (address & 3);
            auto response = local_access(false, address, 0, strobe);
            if (response.error) record_bus_error(address);
            value = response.error ? 0 : response.data >> (8 * (address & 3));
            commit.device_access = true;
            commit.closes_interval = true;
        } else {
            for (int i = 0; i < size; i++) value |= static_cast<uint32_t>(read_byte(address + i)) << (8 * i);
        }
        if (size < 4) {
            value &= (1u << (8 * size)) - 1;
            if (!(funct3 & 4)) value = static_cast<uint32_t>(sign_extend(value, 8 * size));
        }
        if (region == Region::LocalDevice && !step_timebase && !port_reads) take_oracle(value);
        commit.has_mem = true;
        commit.mem_address = address;
        commit.mem_size = size;
        write_rd(value);
        break;
    }
    case OP_STORE: {
        if (funct3 > 2) return trap(CAUSE_ILLEGAL, raw);
        int size = 1 << funct3;
        uint32_t address = a + imm_s;
        if (address & (size - 1)) return trap(CAUSE_STORE_MISALIGNED, address);
        Region region = region_of(address);
        if (region == Region::None || region == Region::Itcm || !pmp_allows(address, size, 1, data_priv))
            return trap(CAUSE_STORE_FAULT, address);
        uint32_t value = size == 4 ? b : b & ((1u << (8 * size)) - 1);
        commit.has_mem = true;
        commit.mem_write = true;
        commit.mem_address = address;
        commit.mem_value = value;
        commit.mem_size = size;
        if (is_device(region)) {
            commit.device_access = true;
            commit.closes_interval = true;
            if (region == Region::LocalDevice) {
                uint32_t lane = address & 3;
                if (local_access(true, address, value << (8 * lane), ((1u << size) - 1) << lane).error)
                    record_bus_error(address);
            } else {
                bool error = false;
                uint32_t lane = address & 3;
                devices.write(address, value << (8 * lane), ((1u << size) - 1) << lane, now, error);
                if (error) record_bus_error(address);
            }
        } else if (region == Region::AxiMemory && address - AXI_MEM_BASE >= AXI_MEM_BACKED) {
            record_bus_error(address);
        } else {
            for (int i = 0; i < size; i++) {
                undo_log.push_back({commit_count, address + i, read_byte(address + i)});
                write_byte(address + i, (value >> (8 * i)) & 0xFF);
            }
        }
        break;
    }
    case OP_IMM: {
        uint32_t shamt = bits(insn, 24, 20);
        uint32_t value = 0;
        switch (funct3) {
        case 0: value = a + imm_i; break;
        case 1:
            if (funct7 != 0) return trap(CAUSE_ILLEGAL, raw);
            value = a << shamt;
            break;
        case 2: value = static_cast<int32_t>(a) < imm_i; break;
        case 3: value = a < static_cast<uint32_t>(imm_i); break;
        case 4: value = a ^ imm_i; break;
        case 5:
            if (funct7 == 0) value = a >> shamt;
            else if (funct7 == 0x20) value = static_cast<uint32_t>(static_cast<int32_t>(a) >> shamt);
            else return trap(CAUSE_ILLEGAL, raw);
            break;
        case 6: value = a | imm_i; break;
        case 7: value = a & imm_i; break;
        }
        write_rd(value);
        break;
    }
    case OP_REG: {
        uint32_t value = 0;
        int32_t sa = static_cast<int32_t>(a), sb = static_cast<int32_t>(b);
        if (funct7 == 1) {
            switch (funct3) {
            case 0: value = a * b; break;
            case 1: value = static_cast<uint32_t>((static_cast<int64_t>(sa) * sb) >> 32); break;
            case 2: value = static_cast<uint32_t>((static_cast<int64_t>(sa) * static_cast<uint64_t>(b)) >> 32); break;
            case 3: value = static_cast<uint32_t>((static_cast<uint64_t>(a) * b) >> 32); break;
            case 4:
                if (b == 0) value = 0xFFFFFFFFu;
                else if (a == 0x80000000u && sb == -1) value = a;
                else value = static_cast<uint32_t>(sa / sb);
                break;
            case 5: value = b == 0 ? 0xFFFFFFFFu : a / b; break;
            case 6:
                if (b == 0) value = a;
                else if (a == 0x80000000u && sb == -1) value = 0;
                else value = static_cast<uint32_t>(sa % sb);
                break;
            case 7: value = b == 0 ? a : a % b; break;
            }
        } else if (funct7 == 0 || (funct7 == 0x20 && (funct3 == 0 || funct3 == 5))) {
            bool alt = funct7 == 0x20;
            switch (funct3) {
            case 0: value = alt ? a - b : a + b; break;
            case 1: value = a << (b & 31); break;
            case 2: value = sa < sb; break;
            case 3: value = a < b; break;
            case 4: value = a ^ b; break;
            case 5: value = alt ? static_cast<uint32_t>(sa >> (b & 31)) : a >> (b & 31); break;
            case 6: value = a | b; break;
            case 7: value = a & b; break;
            }
        } else {
            return trap(CAUSE_ILLEGAL, raw);
        }
        write_rd(value);
        break;
    }
    case OP_MISC_MEM:
        if (funct3 == 0) {
            commit.closes_interval = true;
        } else if (funct3 != 1) {
            return trap(CAUSE_ILLEGAL, raw);
        }
        break;
    case OP_SYSTEM: {
        if (funct3 == 0) {
            if (rd != 0 || rs1 != 0) return trap(CAUSE_ILLEGAL, raw);
            uint32_t funct12 = bits(insn, 31, 20);
            if (funct12 == 0x000) return trap(state.priv == 3 ? CAUSE_ECALL_M : CAUSE_ECALL_U, 0);
            if (funct12 == 0x001) return trap(CAUSE_BREAKPOINT, pc);
            if (funct12 == 0x302) {
                if (state.priv != 3) return trap(CAUSE_ILLEGAL, raw);
                CsrFile &c = state.csr;
                state.priv = static_cast<int>(bits(c.mstatus, 12, 11));
                uint32_t mie = (c.mstatus & (1u << 7)) ? (1u << 3) : 0;
                c.mstatus = (c.mstatus & ~((1u << 3) | (3u << 11))) | mie | (1u << 7);
                if (state.priv != 3) c.mstatus &= ~(1u << 17);
                next_pc = c.mepc;
                break;
            }
            if (funct12 == 0x105) {
                commit.closes_interval = true;
                wfi_waiting = true;
                break;
            }
            return trap(CAUSE_ILLEGAL, raw);
        }
        if (funct3 == 4) return trap(CAUSE_ILLEGAL, raw);
        uint32_t number = bits(insn, 31, 20);
        uint32_t operand = (funct3 & 4) ? rs1 : a;
        bool reads = !((funct3 & 3) == 1 && rd == 0);
        bool writes = (funct3 & 3) == 1 || rs1 != 0;
        bool illegal = false, nondeterministic = false;
        uint32_t old = 0;
        CsrFile saved = state.csr;
        if (reads || writes) {
            auto value = csr_read(number, illegal, nondeterministic);
            if (illegal) return trap(CAUSE_ILLEGAL, raw);
            old = *value;
        }
        bool old_known = !nondeterministic;
        if (nondeterministic && reads) {
            take_oracle(old);
            if (oracle && rd != 0 && oracle->next_rd_value()) {
                old_known = true;
                commit.counter_check = learn_mcycle(number, old);
            }
        }
        if (writes) {
            uint32_t value = operand;
            if ((funct3 & 3) == 2) value = old | operand;
            if ((funct3 & 3) == 3) value = old & ~operand;

            // The mbuserr pending bit clears only on bit 1 of the source of
            // csrrw or csrrs. The old value that csrrs writes back must not
            // clear it, and csrrc never does.
            if (number == 0x7C1) value = (value & 1u) | ((funct3 & 3) == 3 ? 0u : operand & 2u);

            // A set or clear of an unknown value is known only in the operand bits
            uint32_t known = (old_known || (funct3 & 3) == 1) ? ~0u : operand;
            csr_write(number, value, known, illegal, commit.csr_writes);
            if (illegal) {
                state.csr = saved;
                return trap(CAUSE_ILLEGAL, raw);
            }
            if (number >= 0x3A0 && number < 0x3C0) commit.closes_interval = true;
        }
        if (reads) write_rd(old);
        break;
    }
    default:
        return trap(CAUSE_ILLEGAL, raw);
    }
    state.pc = next_pc;
    return true;
}

}  // namespace gs_ref
