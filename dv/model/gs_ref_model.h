// Transaction-level reference model of the Goldsinny-TMR hart, memory map and test devices.
#pragma once

#include <array>
#include <cstdlib>
#include <cstdint>
#include <deque>
#include <map>
#include <optional>
#include <string>
#include <vector>

#include "gs_test_devices.h"
#include "gs_timetag.h"

namespace gs_ref {

// MEMORY MAP
constexpr uint32_t ITCM_BASE = 0x10000000u;
constexpr uint32_t DTCM_BASE = 0x20000000u;
constexpr uint32_t TCM_SIZE = 0x10000u;
constexpr uint32_t DTCM_WINDOW = 0x50000u;  // APB offset of the safety manager window
constexpr uint32_t LOCAL_DEV_BASE = 0x03000000u;
constexpr uint32_t LOCAL_DEV_SIZE = 0x10000u;
constexpr uint32_t AXI_MEM_BASE = 0x40000000u;
constexpr uint32_t AXI_MEM_SIZE = 0x40000000u;
constexpr uint32_t AXI_MEM_BACKED = 0x100000u;  // test environment, the rest answers an error
constexpr uint32_t AXI_DEV_BASE = 0x80000000u;
constexpr uint32_t AXI_DEV_SLVERR = 0x8FFFF000u;

// TEST DEVICES
constexpr uint32_t DEV_TOHOST = 0x80000000u;
constexpr uint32_t DEV_CONSOLE = 0x80000004u;
constexpr uint32_t DEV_IRQ_SET = 0x80000008u;
constexpr uint32_t DEV_IRQ_CLEAR = 0x8000000Cu;
constexpr uint32_t DEV_FIFO = 0x80000010u;
constexpr uint32_t DEV_SCRATCH = 0x80000014u;
constexpr uint32_t DEV_ACCESS_COUNT = 0x80000018u;
constexpr uint32_t FIFO_FIRST = 0x10000001u;
constexpr uint32_t FIFO_STEP = 0x01010101u;

// CAUSES
enum Cause : uint32_t {
    CAUSE_FETCH_FAULT = 1,
    CAUSE_ILLEGAL = 2,
    CAUSE_BREAKPOINT = 3,
    CAUSE_LOAD_MISALIGNED = 4,
    CAUSE_LOAD_FAULT = 5,
    CAUSE_STORE_MISALIGNED = 6,
    CAUSE_STORE_FAULT = 7,
    CAUSE_ECALL_U = 8,
    CAUSE_ECALL_M = 11,
};
constexpr uint32_t CAUSE_INTERRUPT = 0x80000000u;
constexpr uint32_t IRQ_TIMER = 7;
constexpr uint32_t IRQ_LINE0 = 16;
constexpr uint32_t IRQ_BUS_ERROR = 48;

enum class Region { None, Itcm, Dtcm, LocalDevice, AxiMemory, AxiDevice };
Region region_of(uint32_t address);
bool is_device(Region region);

struct DeviceAccess {
    bool write = false;
    uint32_t address = 0;
    uint32_t data = 0;
    uint32_t strobe = 0;
};

// Bits of a counter half made known by a set or clear, against the value
// learned later for the cycle after that write
struct CounterCheck {
    uint32_t mask = 0;
    uint32_t expected = 0;
    uint32_t seen = 0;
};

struct Commit {
    uint64_t index = 0;
    uint32_t pc = 0;
    uint32_t insn = 0;
    int length = 4;
    int priv = 3;
    int rd = -1;
    uint32_t rd_value = 0;
    bool has_mem = false;
    bool mem_write = false;
    uint32_t mem_address = 0;
    uint32_t mem_value = 0;
    int mem_size = 0;
    std::vector<std::pair<uint32_t, uint32_t>> csr_writes;
    bool nondeterministic = false;  // rd holds a value that only the hardware knows
    bool device_access = false;
    bool closes_interval = false;
    std::optional<CounterCheck> counter_check;
};

struct Trap {
    uint32_t cause = 0;
    uint32_t epc = 0;
    uint32_t tval = 0;
    uint32_t target = 0;
};

struct StepResult {
    enum Kind { Committed, Trapped, Halted } kind = Committed;
    Commit commit;
    Trap trap;
};

// Supplies values the model cannot compute (counters, timebase registers).
struct ValueOracle {
    virtual ~ValueOracle() = default;
    virtual std::optional<uint32_t> next_rd_value() = 0;
};

class Devices {
  public:
    uint32_t read(uint32_t address, bool &error);
    void write(uint32_t address, uint32_t data, uint32_t strobe, uint64_t now, bool &error);
    uint32_t irq_levels(uint64_t now) const;
    std::optional<uint64_t> next_irq_rise(uint64_t now) const;
    bool halted() const { return model.done(); }
    uint32_t tohost_code() const { return model.fail_code(); }
    const std::string &console() const { return model.console(); }

    gs::TestDevices model;
    std::vector<DeviceAccess> accesses;
    std::vector<DeviceAccess> local_accesses;  // timebase port, program order

    // IRQ_SET requests in model time, used when no harness schedule is given
    std::map<uint32_t, uint64_t> irq_rise;  // line -> first cycle it is high
    bool drive_irq = true;
};

struct CsrFile {
    uint32_t mstatus = 0;
    uint32_t mie = 0;
    uint32_t mtvec = 0;
    uint32_t mscratch = 0;
    uint32_t mepc = 0;
    uint32_t mcause = 0;
    uint32_t mtval = 0;
    uint32_t mcounteren = 0;
    uint32_t mxie = 0;
    uint32_t buserr_enable = 0;  // mbuserr[0], the pending bit is kept in the hart
    uint64_t minstret = 0;
    std::array<uint8_t, 16> pmpcfg{};
    std::array<uint32_t, 16> pmpaddr{};
};

struct ArchState {
    std::array<uint32_t, 32> x{};
    uint32_t pc = ITCM_BASE;
    int priv = 3;
    CsrFile csr;
};

class Hart {
  public:
    Hart();

    bool load_elf(const std::string &path, std::string &error);
    std::optional<uint32_t> symbol(const std::string &name) const;
    uint32_t symbol_size(const std::string &name) const;

    StepResult step();
    Trap take_load_fault(uint32_t address) { return enter_trap(CAUSE_LOAD_FAULT, address, state.pc); }
    // Instruction as decode sees it, a compressed parcel expanded (zero when it is illegal)
    uint32_t decoded(uint32_t insn, int length) const;
    // Takes the highest priority enabled interrupt, if any, instead of an instruction.
    std::optional<Trap> take_interrupt();
    std::optional<uint32_t> highest_enabled_interrupt() const;
    std::optional<uint32_t> highest_line_or_timer() const;  // the bus error left out
    bool interrupts_globally_enabled() const;
    uint32_t mip() const;  // from irq_lines and timer_pending

    ArchState state;
    Devices devices;
    uint64_t now = 0;        // model time in cycles, one per step in standalone runs
    uint32_t irq_lines = 0;  // irq_i levels, from the devices or the harness
    bool timer_pending = false;
    ValueOracle *oracle = nullptr;

    // Standalone runs step the timebase with model time. A checked run takes
    // local device read data from the run and checks the port on its own.
    gs::TimebaseModel timebase;
    bool step_timebase = true;
    const std::vector<gs::TimebaseResponse> *port_reads = nullptr;  // predicted responses in port order
    size_t local_reads = 0;
    uint64_t pps_period = 0;  // pulse train of a standalone run, 16 cycles high from each phase
    uint64_t pps_phase = 0;
    void timebase_to(uint64_t cycle);
    gs::TimebaseResponse local_access(bool write, uint32_t address, uint32_t data, uint32_t strobe);
    uint64_t commit_count = 0;
    bool wfi_waiting = false;

    // mcycle is never restored, so it lives outside ArchState. A checked run
    // learns each half from the first read of it that the model cannot
    // predict, and from then on every read is checked.
    struct CycleCounter {
        struct Kept {
            uint32_t mask;  // known bits of the written value
            uint32_t bits;
            uint64_t anchor;  // the written value is anchor + offset
        };
        uint64_t offset = 0;  // value read at cycle now is now + offset
        bool low_known = true;
        bool high_known = true;
        std::optional<Kept> kept[2];  // per half, low first, from the last write that left it unknown
    } mcycle;
    bool instret_written = false;  // this instruction wrote minstret or minstreth

    // The bus error pending bit and address are never restored either. Each
    // record keeps the address it replaced, so that a rollback can drop the
    // records of stores it discards, which never reach AXI.
    struct BusError {
        struct Record {
            uint64_t commit_index;
            uint32_t previous_address;
        };
        bool pending = false;
        uint32_t address = 0;
        std::vector<Record> records;
    } bus_error;
    void record_bus_error(uint32_t address);
    void drop_bus_errors_from(uint64_t commit_index);

    // Memory writes for undo on rollback
    struct MemoryWrite {
        uint64_t commit_index;
        uint32_t address;
        uint8_t old_value;
    };
    std::vector<MemoryWrite> undo_log;

    uint8_t read_byte(uint32_t address) const;
    void write_byte(uint32_t address, uint8_t value);
    std::vector<uint8_t> read_range(uint32_t address, uint32_t length) const;

  private:
    std::vector<uint8_t> itcm_, dtcm_;
    std::map<uint32_t, std::array<uint8_t, 4096>> axi_memory_;
    std::map<std::string, uint32_t> symbols_;
    std::map<std::string, uint32_t> symbol_sizes_;

    uint32_t fetch16(uint32_t address, bool &fault);
    bool pmp_allows(uint32_t address, int size, int access, int priv) const;  // access: 0 read, 1 write, 2 exec
    std::optional<uint32_t> csr_read(uint32_t number, bool &illegal, bool &nondeterministic);
    std::optional<CounterCheck> learn_mcycle(uint32_t number, uint32_t seen);
    void write_mcycle(bool high, uint32_t value, uint32_t known);
    void csr_write(uint32_t number, uint32_t value, uint32_t known, bool &illegal,
                   std::vector<std::pair<uint32_t, uint32_t>> &log);
    Trap enter_trap(uint32_t cause, uint32_t tval, uint32_t epc);
    uint32_t expand_compressed(uint16_t parcel, bool &illegal) const;
    bool execute(uint32_t insn, int length, StepResult &result);
};

std::string commit_line(const Commit &commit);

// EVENTS OF A HARNESS RUN
struct Event {
    uint64_t cycle = 0;
    std::string kind;
    std::map<std::string, std::string> fields;
    int line = 0;

    bool has(const std::string &key) const { return fields.count(key) != 0; }
    uint64_t number(const std::string &key, uint64_t otherwise = 0) const
    {
        auto found = fields.find(key);
        if (found == fields.end()) return otherwise;
        return std::strtoull(found->second.c_str(), nullptr, 0);
    }
    std::string text(const std::string &key) const
    {
        auto found = fields.find(key);
        return found == fields.end() ? std::string() : found->second;
    }
};

// Replays the timebase unit over the resets, PPS levels and local device
// accesses of a run, and checks the port responses and the tt_o edges.
class TimebaseCheck {
  public:
    struct Issue {
        uint64_t cycle;
        std::string what, expected, seen;
    };

    void run(const std::vector<Event> &events, const std::string &trace_path);
    bool timer_irq(uint64_t cycle) const { return cycle < timer_.size() && timer_[cycle]; }
    uint64_t timer_rise(uint64_t cycle) const;  // first cycle of the high stretch that holds cycle

    std::vector<Issue> issues;
    std::vector<DeviceAccess> port_accesses;
    std::vector<gs::TimebaseResponse> port_reads;
    std::map<std::string, uint64_t> counts;

  private:
    std::vector<bool> timer_;
};

}  // namespace gs_ref
