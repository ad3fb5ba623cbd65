// Instruction-set model of the RV32IMC hart with M and U modes, PMP and the custom interrupt CSRs.
#include "gs_ref_model.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <fstream>

namespace gs_ref {

namespace {

// CSR NUMBERS
enum : uint32_t {
    CSR_MSTATUS = 0x300,
    CSR_MISA = 0x301,
    CSR_MIE = 0x304,
    CSR_MTVEC = 0x305,
    CSR_MCOUNTEREN = 0x306,
    CSR_MSTATUSH = 0x310,
    CSR_MSCRATCH = 0x340,
    CSR_MEPC = 0x341,
    CSR_MCAUSE = 0x342,
    CSR_MTVAL = 0x343,
    CSR_MIP = 0x344,
    CSR_PMPCFG0 = 0x3A0,
    CSR_PMPADDR0 = 0x3B0,
    CSR_MXIE = 0x7C0,
    CSR_MBUSERR = 0x7C1,
    CSR_MCYCLE = 0xB00,
    CSR_MINSTRET = 0xB02,
    CSR_MHPMCOUNTER3 = 0xB03,
    CSR_MHPMCOUNTER31 = 0xB1F,
    CSR_MCYCLEH = 0xB80,
    CSR_MINSTRETH = 0xB82,
    CSR_MHPMCOUNTER3H = 0xB83,
    CSR_MHPMCOUNTER31H = 0xB9F,
    CSR_MHPMEVENT3 = 0x323,
    CSR_MHPMEVENT31 = 0x33F,
    CSR_CYCLE = 0xC00,
    CSR_TIME = 0xC01,
    CSR_INSTRET = 0xC02,
    CSR_CYCLEH = 0xC80,
    CSR_TIMEH = 0xC81,
    CSR_INSTRETH = 0xC82,
    CSR_HPMCOUNTER31H = 0xC9F,
    CSR_MVENDORID = 0xF11,
    CSR_MARCHID = 0xF12,
    CSR_MIMPID = 0xF13,
    CSR_MHARTID = 0xF14,
    CSR_MCONFIGPTR = 0xF15,
    CSR_MXIP = 0xFC0,
    CSR_MBUSERRADDR = 0xFC1,
};

constexpr uint32_t MSTATUS_MIE = 1u << 3;
constexpr uint32_t MSTATUS_MPIE = 1u << 7;
constexpr uint32_t MSTATUS_MPP_SHIFT = 11;
constexpr uint32_t MSTATUS_MPP = 3u << MSTATUS_MPP_SHIFT;
constexpr uint32_t MSTATUS_MPRV = 1u << 17;
constexpr uint32_t MIE_MTIE = 1u << 7;
constexpr uint32_t MIE_MEIE = 1u << 11;
constexpr uint32_t MISA_VALUE = 0x40101104u;  // RV32 I M C U

uint32_t bits(uint32_t value, int high, int low) { return (value >> low) & ((1u << (high - low + 1)) - 1u); }

bool in_range(uint32_t number, uint32_t first, uint32_t last) { return number >= first && number <= last; }

// mhpmcounter3 to 31, their high halves and mhpmevent3 to 31
bool is_machine_hpm(uint32_t number)
{
    return in_range(number, CSR_MHPMCOUNTER3, CSR_MHPMCOUNTER31) ||
           in_range(number, CSR_MHPMCOUNTER3H, CSR_MHPMCOUNTER31H) || in_range(number, CSR_MHPMEVENT3, CSR_MHPMEVENT31);
}

}  // namespace

// REGIONS
Region region_of(uint32_t address)
{
    if (address >= ITCM_BASE && address < ITCM_BASE + TCM_SIZE) return Region::Itcm;
    if (address >= DTCM_BASE && address < DTCM_BASE + TCM_SIZE) return Region::Dtcm;
    if (address >= LOCAL_DEV_BASE && address < LOCAL_DEV_BASE + LOCAL_DEV_SIZE) return Region::LocalDevice;
    if (address >= AXI_MEM_BASE && address - AXI_MEM_BASE < AXI_MEM_SIZE) return Region::AxiMemory;
    if (address >= AXI_DEV_BASE) return Region::AxiDevice;
    return Region::None;
}

bool is_device(Region region) { return region == Region::LocalDevice || region == Region::AxiDevice; }

// TEST DEVICES
uint32_t Devices::read(uint32_t address, bool &error)
{
    uint32_t word = address & ~3u;
    uint32_t data = 0;
    error = model.read(word, data) != gs::Resp::okay;
    accesses.push_back({false, word, data, 0});
    return data;
}

void Devices::write(uint32_t address, uint32_t data, uint32_t strobe, uint64_t now, bool &error)
{
    uint32_t word = address & ~3u;
    accesses.push_back({true, word, data, strobe});
    error = model.write(word, data, static_cast<uint8_t>(strobe)) != gs::Resp::okay;
    for (const gs::IrqRequest &request : model.take_irq_requests()) {
        if (!drive_irq) continue;
        if (request.set)
            irq_rise[request.line] = now + request.delay + 1;
        else
            irq_rise.erase(request.line);
    }
}

uint32_t Devices::irq_levels(uint64_t now) const
{
    uint32_t levels = 0;
    for (auto &[line, cycle] : irq_rise)
        if (cycle <= now) levels |= 1u << line;
    return levels;
}

std::optional<uint64_t> Devices::next_irq_rise(uint64_t now) const
{
    std::optional<uint64_t> next;
    for (auto &[line, cycle] : irq_rise)
        if (cycle > now && (!next || cycle < *next)) next = cycle;
    return next;
}

// MEMORY
Hart::Hart() : itcm_(TCM_SIZE, 0), dtcm_(TCM_SIZE, 0) { timebase.drive_reset(true); }

// LOCAL DEVICES
void Hart::timebase_to(uint64_t cycle)
{
    while (timebase.cycle < cycle) {
        uint64_t now = timebase.cycle;
        timebase.drive_pps(pps_period != 0 && now >= pps_phase && (now - pps_phase) % pps_period < 16);
        timebase.advance();
    }
}

gs::TimebaseResponse Hart::local_access(bool write, uint32_t address, uint32_t data, uint32_t strobe)
{
    uint32_t offset = address - LOCAL_DEV_BASE;
    devices.local_accesses.push_back({write, address & ~3u, write ? data : 0, strobe});
    if (!step_timebase) {
        gs::TimebaseResponse response;
        response.error = gs::TimebaseModel::access_error(write, offset, strobe);
        if (!write && port_reads && local_reads < port_reads->size()) response = (*port_reads)[local_reads];
        if (!write) local_reads++;
        return response;
    }
    timebase_to(now);
    return timebase.access(write, offset, data, strobe);
}

uint8_t Hart::read_byte(uint32_t address) const
{
    switch (region_of(address)) {
    case Region::Itcm:
        return itcm_[address - ITCM_BASE];
    case Region::Dtcm:
        return dtcm_[address - DTCM_BASE];
    case Region::AxiMemory: {
        auto page = axi_memory_.find(address >> 12);
        return page == axi_memory_.end() ? 0 : page->second[address & 0xFFF];
    }
    default:
        return 0;
    }
}

void Hart::write_byte(uint32_t address, uint8_t value)
{
    switch (region_of(address)) {
    case Region::Itcm:
        itcm_[address - ITCM_BASE] = value;
        break;
    case Region::Dtcm:
        dtcm_[address - DTCM_BASE] = value;
        break;
    case Region::AxiMemory: {
        auto [page, inserted] = axi_memory_.try_emplace(address >> 12);
        if (inserted) page->second.fill(0);
        page->second[address & 0xFFF] = value;
        break;
    }
    default:
        break;
    }
}

std::vector<uint8_t> Hart::read_range(uint32_t address, uint32_t length) const
{
    std::vector<uint8_t> out(length);
    for (uint32_t i = 0; i < length; i++) out[i] = read_byte(address + i);
    return out;
}

// ELF LOADING
bool Hart::load_elf(const std::string &path, std::string &error)
{
    std::ifstream file(path, std::ios::binary);
    if (!file) {
        error = "cannot open " + path;
        return false;
    }
    std::vector<uint8_t> image((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
    auto u16 = [&](size_t at) { return static_cast<uint32_t>(image[at] | image[at + 1] << 8); };
    auto u32 = [&](size_t at) { return u16(at) | u16(at + 2) << 16; };
    if (image.size() < 52 || std::memcmp(image.data(), "\x7f" "ELF", 4) != 0 || image[4] != 1) {
        error = path + " is not a 32-bit ELF file";
        return false;
    }
    uint32_t entry = u32(24), phoff = u32(28), shoff = u32(32);
    uint32_t phentsize = u16(42), phnum = u16(44), shentsize = u16(46), shnum = u16(48);

    // Loadable segments
    for (uint32_t i = 0; i < phnum; i++) {
        size_t header = phoff + i * phentsize;
        if (u32(header) != 1) continue;
        uint32_t offset = u32(header + 4), paddr = u32(header + 12);
        uint32_t filesz = u32(header + 16);
        for (uint32_t b = 0; b < filesz; b++) {
            Region region = region_of(paddr + b);
            if (region != Region::Itcm && region != Region::Dtcm && region != Region::AxiMemory) {
                char text[96];
                std::snprintf(text, sizeof text, "segment byte at 0x%08x is outside the loadable memories", paddr + b);
                error = text;
                return false;
            }
            write_byte(paddr + b, image[offset + b]);
        }
    }

    // Symbols
    for (uint32_t i = 0; i < shnum; i++) {
        size_t header = shoff + i * shentsize;
        if (u32(header + 4) != 2) continue;
        uint32_t symoff = u32(header + 16), symsize = u32(header + 20), link = u32(header + 24);
        uint32_t stroff = u32(shoff + link * shentsize + 16);
        for (uint32_t at = symoff; at + 16 <= symoff + symsize; at += 16) {
            const char *name = reinterpret_cast<const char *>(&image[stroff + u32(at)]);
            if (*name) {
                symbols_[name] = u32(at + 4);
                symbol_sizes_[name] = u32(at + 8);
            }
        }
    }
    state.pc = entry;
    return true;
}

std::optional<uint32_t> Hart::symbol(const std::string &name) const
{
    auto found = symbols_.find(name);
    if (found == symbols_.end()) return std::nullopt;
    return found->second;
}

uint32_t Hart::symbol_size(const std::string &name) const
{
    auto found = symbol_sizes_.find(name);
    return found == symbol_sizes_.end() ? 0 : found->second;
}

// PMP
bool Hart::pmp_allows(uint32_t address, int size, int access, int priv) const
{
    uint64_t low = address, high = static_cast<uint64_t>(address) + size;
    uint64_t previous_top = 0;
    for (int i = 0; i < 16; i++) {
        uint8_t cfg = state.csr.pmpcfg[i];
        int mode = (cfg >> 3) & 3;
        uint64_t base = 0, top = 0;
        uint64_t addr = static_cast<uint64_t>(state.csr.pmpaddr[i]) << 2;
        if (mode == 1) {
            base = previous_top;
            top = addr;
        } else if (mode == 2) {
            base = addr;
            top = addr + 4;
        } else if (mode == 3) {
            // All ones selects the whole 34-bit space. The scan stops at 32 ones
            // because a 32-bit shift by 32 is undefined and wraps to bit 0 on x86.
            uint64_t ones = 0;
            while (ones < 32 && ((state.csr.pmpaddr[i] >> ones) & 1u)) ones++;
            uint64_t span = 8ull << ones;
            base = addr & ~(span - 1);
            top = base + span;
        }
        previous_top = addr;
        if (mode == 0) continue;

        bool any = low < top && high > base;
        if (!any) continue;
        bool all = low >= base && high <= top;
        if (!all) return false;
        bool locked = cfg & 0x80;
        if (priv == 3 && !locked) return true;
        return (cfg >> access) & 1u;
    }
    return priv == 3;
}

// CSRS
std::optional<uint32_t> Hart::csr_read(uint32_t number, bool &illegal, bool &nondeterministic)
{
    illegal = false;
    int required = bits(number, 9, 8);
    if (state.priv < required) {
        illegal = true;
        return std::nullopt;
    }
    CsrFile &c = state.csr;
    if (number >= CSR_PMPCFG0 && number < CSR_PMPCFG0 + 4) {
        int base = (number - CSR_PMPCFG0) * 4;
        return c.pmpcfg[base] | c.pmpcfg[base + 1] << 8 | c.pmpcfg[base + 2] << 16 |
               static_cast<uint32_t>(c.pmpcfg[base + 3]) << 24;
    }
    if (number >= CSR_PMPADDR0 && number < CSR_PMPADDR0 + 16) return c.pmpaddr[number - CSR_PMPADDR0];

    if (is_machine_hpm(number)) return 0;

    // User counters follow mcounteren, whose bits above IR read zero
    if (in_range(number, CSR_CYCLE, CSR_HPMCOUNTER31H) && (number & 0x60) == 0) {
        if (state.priv < 3 && !((c.mcounteren >> (number & 31)) & 1u)) {
            illegal = true;
            return std::nullopt;
        }
        if ((number & 31) > 2) return 0;
        if ((number & 0x7F) == 2) return static_cast<uint32_t>(c.minstret >> ((number & 0x80) ? 32 : 0));
        if ((number & 0x7F) == 0) {
            bool high = number & 0x80;
            nondeterministic = !(high ? mcycle.high_known : mcycle.low_known);
            return static_cast<uint32_t>((now + mcycle.offset) >> (high ? 32 : 0));
        }
        nondeterministic = true;
        return static_cast<uint32_t>(now >> ((number & 0x80) ? 32 : 0));
    }
    switch (number) {
    case CSR_MSTATUS:
        return c.mstatus;
    case CSR_MSTATUSH:
        return 0;
    case CSR_MISA:
        return MISA_VALUE;
    case CSR_MIE:
        return c.mie;
    case CSR_MTVEC:
        return c.mtvec;
    case CSR_MCOUNTEREN:
        return c.mcounteren;
    case CSR_MSCRATCH:
        return c.mscratch;
    case CSR_MEPC:
        return c.mepc;
    case CSR_MCAUSE:
        return c.mcause;
    case CSR_MTVAL:
        return c.mtval;
    case CSR_MIP:
        nondeterministic = true;
        return mip();
    case CSR_MXIE:
        return c.mxie;
    case CSR_MBUSERR:
        return c.buserr_enable | (bus_error.pending ? 2u : 0u);
    case CSR_MCYCLE:
        nondeterministic = !mcycle.low_known;
        return static_cast<uint32_t>(now + mcycle.offset);
    case CSR_MCYCLEH:
        nondeterministic = !mcycle.high_known;
        return static_cast<uint32_t>((now + mcycle.offset) >> 32);
    case CSR_MINSTRET:
    case CSR_MINSTRETH:
        return static_cast<uint32_t>(c.minstret >> (number == CSR_MINSTRETH ? 32 : 0));
    case CSR_MVENDORID:
    case CSR_MARCHID:
    case CSR_MIMPID:
    case CSR_MCONFIGPTR:
        return 0;
    case CSR_MHARTID:
        nondeterministic = true;
        return 0;
    case CSR_MXIP:
        nondeterministic = true;
        return irq_lines;
    case CSR_MBUSERRADDR:
        return bus_error.address;
    default:
        illegal = true;
        return std::nullopt;
    }
}

void Hart::csr_write(uint32_t number, uint32_t value, uint32_t known, bool &illegal,
                     std::vector<std::pair<uint32_t, uint32_t>> &log)
{
    illegal = false;
    if (bits(number, 11, 10) == 3 || state.priv < static_cast<int>(bits(number, 9, 8))) {
        illegal = true;
        return;
    }
    CsrFile &c = state.csr;
    uint32_t logged = value;
    if (number >= CSR_PMPCFG0 && number < CSR_PMPCFG0 + 4) {
        int base = (number - CSR_PMPCFG0) * 4;
        for (int i = 0; i < 4; i++) {
            if (c.pmpcfg[base + i] & 0x80) continue;
            uint8_t cfg = (value >> (8 * i)) & 0x9F;
            if ((cfg & 3) == 2) cfg &= ~3;  // W without R is reserved
            c.pmpcfg[base + i] = cfg;
        }
        logged = c.pmpcfg[base] | c.pmpcfg[base + 1] << 8 | c.pmpcfg[base + 2] << 16 |
                 static_cast<uint32_t>(c.pmpcfg[base + 3]) << 24;
    } else if (is_machine_hpm(number)) {
        logged = 0;
    } else if (number >= CSR_PMPADDR0 && number < CSR_PMPADDR0 + 16) {
        int i = number - CSR_PMPADDR0;
        bool locked = c.pmpcfg[i] & 0x80;
        bool next_tor_locked = i < 15 && (c.pmpcfg[i + 1] & 0x80) && ((c.pmpcfg[i + 1] >> 3) & 3) == 1;
        if (!locked && !next_tor_locked) c.pmpaddr[i] = value;
        logged = c.pmpaddr[i];
    } else {
        switch (number) {
        case CSR_MSTATUS: {
            uint32_t mpp = bits(value, 12, 11) == 3 ? MSTATUS_MPP : 0;
            c.mstatus = (value & (MSTATUS_MIE | MSTATUS_MPIE | MSTATUS_MPRV)) | mpp;
            logged = c.mstatus;
            break;
        }
        case CSR_MSTATUSH:
        case CSR_MISA:
        case CSR_MIP:
            logged = 0;
            break;
        case CSR_MIE:
            c.mie = value & (MIE_MTIE | MIE_MEIE);
            logged = c.mie;
            break;
        case CSR_MTVEC:
            c.mtvec = value & ~2u;
            logged = c.mtvec;
            break;
        case CSR_MCOUNTEREN:
            c.mcounteren = value & 7u;
            logged = c.mcounteren;
            break;
        case CSR_MSCRATCH:
            c.mscratch = value;
            break;
        case CSR_MEPC:
            c.mepc = value & ~1u;
            logged = c.mepc;
            break;
        case CSR_MCAUSE:
            c.mcause = value;
            break;
        case CSR_MTVAL:
            c.mtval = value;
            break;
        case CSR_MXIE:
            c.mxie = value;
            break;
        case CSR_MBUSERR:
            c.buserr_enable = value & 1u;
            if (value & 2u) bus_error.pending = false;
            logged = c.buserr_enable | (bus_error.pending ? 2u : 0u);
            break;
        case CSR_MCYCLE:
        case CSR_MCYCLEH:
            write_mcycle(number == CSR_MCYCLEH, value, known);
            break;
        case CSR_MINSTRET:
            c.minstret = (c.minstret & ~0xFFFFFFFFull) | value;
            instret_written = true;
            break;
        case CSR_MINSTRETH:
            c.minstret = (c.minstret & 0xFFFFFFFFull) | static_cast<uint64_t>(value) << 32;
            instret_written = true;
            break;
        default:
            illegal = true;
            return;
        }
    }
    log.emplace_back(number, logged);
}

// CYCLE COUNTER
// A write replaces the increment of its own cycle, so the instruction after
// it reads the written value. The other half keeps the value it has in the
// writing cycle. A set or clear of a half the model does not know makes only
// the bits of its operand known, and those are kept for a check once the
// half is learned. Each half keeps its bits as anchor + offset, so a write
// moves the anchor of the other half by the change of the offset.
void Hart::write_mcycle(bool high, uint32_t value, uint32_t known)
{
    uint64_t current = now + mcycle.offset;
    uint64_t next = high ? (static_cast<uint64_t>(value) << 32 | (current & 0xFFFFFFFFull))
                         : ((current & ~0xFFFFFFFFull) | value);
    uint64_t offset = next - (now + 1);

    // Kept bits of the other half. A high write only takes one increment
    // from the low half. Across a low write the high bits stay exact only
    // when the low half is known or no cycle has counted since the high
    // write, because a carry out of an unknown low half cannot be ruled out.
    auto &other = mcycle.kept[high ? 0 : 1];
    if (other) {
        if (high || (mcycle.low_known && known == ~0u))
            other->anchor += mcycle.offset - offset;
        else if (other->anchor == now)
            other->anchor = now + 1;
        else
            other.reset();
    }
    mcycle.offset = offset;

    // A carry out of an unknown low half can reach the high half
    bool &half_known = high ? mcycle.high_known : mcycle.low_known;
    half_known = known == ~0u && (!high || mcycle.low_known);
    auto &own = mcycle.kept[high ? 1 : 0];
    own.reset();
    if (!half_known && known != 0) own = CycleCounter::Kept{known, value & known, now + 1};
}

std::optional<CounterCheck> Hart::learn_mcycle(uint32_t number, uint32_t seen)
{
    bool high = number == CSR_MCYCLEH || number == CSR_CYCLEH;
    if (!high && number != CSR_MCYCLE && number != CSR_CYCLE) return std::nullopt;
    uint64_t current = now + mcycle.offset;
    if (!high && !mcycle.low_known) {
        mcycle.offset = ((current & ~0xFFFFFFFFull) | seen) - now;
        mcycle.low_known = true;
    } else if (high && !mcycle.high_known && mcycle.low_known) {
        mcycle.offset = (static_cast<uint64_t>(seen) << 32 | (current & 0xFFFFFFFFull)) - now;
        mcycle.high_known = true;
    } else {
        return std::nullopt;
    }

    // Work back to the cycle after the write
    auto &own = mcycle.kept[high ? 1 : 0];
    if (!own) return std::nullopt;
    CycleCounter::Kept kept = *own;
    own.reset();
    uint64_t written = kept.anchor + mcycle.offset;
    return CounterCheck{kept.mask, kept.bits, static_cast<uint32_t>(written >> (high ? 32 : 0))};
}

// TRAPS
Trap Hart::enter_trap(uint32_t cause, uint32_t tval, uint32_t epc)
{
    CsrFile &c = state.csr;
    c.mepc = epc;
    c.mcause = cause;
    c.mtval = tval;
    uint32_t mie = (c.mstatus & MSTATUS_MIE) ? MSTATUS_MPIE : 0;
    c.mstatus = (c.mstatus & ~(MSTATUS_MIE | MSTATUS_MPIE | MSTATUS_MPP)) | mie |
                (static_cast<uint32_t>(state.priv) << MSTATUS_MPP_SHIFT);
    state.priv = 3;
    uint32_t base = c.mtvec & ~3u;
    bool vectored = (c.mtvec & 3u) == 1;
    state.pc = (vectored && (cause & CAUSE_INTERRUPT)) ? base + 4 * (cause & 0x3F) : base;
    wfi_waiting = false;
    return Trap{cause, epc, tval, state.pc};
}

// BUS ERRORS
// Only the first error is recorded until the pending bit is cleared
void Hart::record_bus_error(uint32_t address)
{
    if (bus_error.pending) return;
    bus_error.records.push_back({commit_count, bus_error.address});
    bus_error.pending = true;
    bus_error.address = address;
}

// Every record is the first after a clear, so dropping the oldest discarded
// one leaves the bit clear with the address it replaced
void Hart::drop_bus_errors_from(uint64_t commit_index)
{
    auto &records = bus_error.records;
    auto first = std::find_if(records.begin(), records.end(),
                              [commit_index](const BusError::Record &record) { return record.commit_index >= commit_index; });
    if (first == records.end()) return;
    bus_error.pending = false;
    bus_error.address = first->previous_address;
    records.erase(first, records.end());
}

uint32_t Hart::mip() const
{
    return (timer_pending ? MIE_MTIE : 0) | ((irq_lines & state.csr.mxie) ? MIE_MEIE : 0);
}

bool Hart::interrupts_globally_enabled() const { return state.priv < 3 || (state.csr.mstatus & MSTATUS_MIE); }

std::optional<uint32_t> Hart::highest_line_or_timer() const
{
    const CsrFile &c = state.csr;
    if (c.mie & MIE_MEIE) {
        uint32_t lines = irq_lines & c.mxie;
        for (uint32_t line = 0; line < 32; line++)
            if ((lines >> line) & 1u) return IRQ_LINE0 + line;
    }
    if ((c.mie & MIE_MTIE) && timer_pending) return IRQ_TIMER;
    return std::nullopt;
}

// Lines rank above the bus error, the timer below it
std::optional<uint32_t> Hart::highest_enabled_interrupt() const
{
    auto cause = highest_line_or_timer();
    bool bus_error_enabled = bus_error.pending && state.csr.buserr_enable;
    if (bus_error_enabled && (!cause || *cause == IRQ_TIMER)) return IRQ_BUS_ERROR;
    return cause;
}

std::optional<Trap> Hart::take_interrupt()
{
    if (!interrupts_globally_enabled()) return std::nullopt;
    auto cause = highest_enabled_interrupt();
    if (!cause) return std::nullopt;
    return enter_trap(CAUSE_INTERRUPT | *cause, 0, state.pc);
}

// FETCH AND STEP
uint32_t Hart::fetch16(uint32_t address, bool &fault)
{
    fault = region_of(address) != Region::Itcm || !pmp_allows(address, 2, 2, state.priv);
    if (fault) return 0;
    return read_byte(address) | read_byte(address + 1) << 8;
}

StepResult Hart::step()
{
    StepResult result;
    if (devices.halted()) {
        result.kind = StepResult::Halted;
        return result;
    }
    instret_written = false;
    uint32_t pc = state.pc;
    bool fault = false;
    uint32_t low = fetch16(pc, fault);
    if (fault) {
        result.kind = StepResult::Trapped;
        result.trap = enter_trap(CAUSE_FETCH_FAULT, pc, pc);
        return result;
    }
    uint32_t insn = low;
    int length = 2;
    if ((low & 3u) == 3u) {
        uint32_t high = fetch16(pc + 2, fault);
        if (fault) {
            result.kind = StepResult::Trapped;
            result.trap = enter_trap(CAUSE_FETCH_FAULT, pc + 2, pc);
            return result;
        }
        insn |= high << 16;
        length = 4;
    }
    result.commit.pc = pc;
    result.commit.insn = insn;
    result.commit.length = length;
    result.commit.priv = state.priv;

    uint32_t expanded = insn;
    if (length == 2) {
        bool illegal = false;
        expanded = expand_compressed(static_cast<uint16_t>(insn), illegal);
        if (illegal) {
            result.kind = StepResult::Trapped;
            result.trap = enter_trap(CAUSE_ILLEGAL, insn, pc);
            return result;
        }
    }
    if (!execute(expanded, length, result)) return result;

    state.x[0] = 0;
    if (!instret_written) state.csr.minstret++;
    result.commit.index = commit_count++;
    return result;
}

uint32_t Hart::decoded(uint32_t insn, int length) const
{
    if (length == 4) return insn;
    bool illegal = false;
    uint32_t expanded = expand_compressed(static_cast<uint16_t>(insn), illegal);
    return illegal ? 0 : expanded;
}

std::string commit_line(const Commit &commit)
{
    char text[160];
    int n = std::snprintf(text, sizeof text, "core   0: %d 0x%08x (0x%0*x)", commit.priv, commit.pc,
                          commit.length == 2 ? 4 : 8, commit.insn);
    std::string line(text, n);
    if (commit.rd > 0) {
        n = std::snprintf(text, sizeof text, " x%-2d 0x%08x", commit.rd, commit.rd_value);
        line.append(text, n);
    }
    if (commit.has_mem && commit.mem_write) {
        n = std::snprintf(text, sizeof text, " mem 0x%08x 0x%0*x", commit.mem_address, commit.mem_size * 2,
                          commit.mem_value);
        line.append(text, n);
    }
    return line;
}

}  // namespace gs_ref
