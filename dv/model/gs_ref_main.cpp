// Command line of the reference model: standalone runs and checks of a harness run folder.
#include "gs_ref_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <set>
#include <sstream>

using namespace gs_ref;

namespace {

constexpr uint64_t WFI_INSTR = 0x10500073;
constexpr uint64_t UNIT_LSU = 3;
constexpr uint32_t CSR_MIP = 0x344;
constexpr uint32_t MIP_MEIP = 1u << 11;

struct Options {
    std::string elf;
    std::string events;
    std::string log;
    std::string dump_file;
    std::vector<std::string> dump_symbols;
    uint64_t max_steps = 5000000;
    unsigned trap_delay = 1;  // sampling edge of the pending register to the trap edge
    unsigned rollback_window = 128;
    uint64_t pps_period = 0;
    uint64_t pps_phase = 0;
    bool quiet = false;
};

void usage()
{
    std::fprintf(stderr,
                 "usage: gs_ref_model <program.elf> [--events events.log] [--log commits.log]\n"
                 "                    [--dump symbol]... [--dump-file file] [--max-steps n]\n"
                 "                    [--trap-delay n] [--pps period:phase] [--quiet]\n");
}

bool read_events(const std::string &path, std::vector<Event> &events)
{
    std::ifstream file(path);
    if (!file) return false;
    std::string line;
    int number = 0;
    while (std::getline(file, line)) {
        number++;
        std::istringstream words(line);
        Event event;
        event.line = number;
        if (!(words >> event.cycle >> event.kind)) continue;
        std::string word;
        while (words >> word) {
            auto equals = word.find('=');
            if (equals != std::string::npos) event.fields[word.substr(0, equals)] = word.substr(equals + 1);
        }
        events.push_back(std::move(event));
    }
    return true;
}

class EventOracle : public ValueOracle {
  public:
    std::optional<uint32_t> value;
    std::optional<uint32_t> next_rd_value() override { return value; }
};

std::string hex(uint32_t value)
{
    char text[16];
    std::snprintf(text, sizeof text, "0x%08x", value);
    return text;
}

// STANDALONE RUN
int run_standalone(Hart &hart, const Options &options, std::FILE *log)
{
    for (uint64_t steps = 0; steps < options.max_steps; steps++) {
        hart.irq_lines = hart.devices.irq_levels(hart.now);
        hart.timebase_to(hart.now);
        hart.timer_pending = hart.timebase.timer_irq();

        if (hart.wfi_waiting) {
            bool timer_armed = (hart.state.csr.mie & (1u << IRQ_TIMER)) && hart.timebase.mtimecmp() != ~uint64_t{0};
            if (hart.highest_enabled_interrupt()) {
                hart.wfi_waiting = false;
            } else if (timer_armed) {
                hart.now++;
                continue;
            } else if (auto next = hart.devices.next_irq_rise(hart.now)) {
                hart.now = *next;
                continue;
            } else {
                std::printf("FAIL wfi at %s with no interrupt scheduled\n", hex(hart.state.pc).c_str());
                return 2;
            }
        }

        if (auto trap = hart.take_interrupt()) {
            if (!options.quiet)
                std::fprintf(log ? log : stdout, "# %lu interrupt cause %u epc %s\n", hart.now, trap->cause & 0x3F,
                             hex(trap->epc).c_str());
            hart.now++;
            continue;
        }

        StepResult result = hart.step();
        hart.now++;
        if (result.kind == StepResult::Committed && log) std::fprintf(log, "%s\n", commit_line(result.commit).c_str());
        if (hart.devices.halted()) break;
    }
    if (!hart.devices.halted()) {
        std::printf("FAIL no TOHOST write after %lu steps, pc %s\n", options.max_steps, hex(hart.state.pc).c_str());
        return 2;
    }
    if (hart.devices.tohost_code() != 0) {
        std::printf("FAIL TOHOST code %u after %lu commits\n", hart.devices.tohost_code(), hart.commit_count);
        return 1;
    }
    std::printf("PASS after %lu commits\n", hart.commit_count);
    return 0;
}

// CHECKED RUN
class Checker {
  public:
    Checker(Hart &hart, const Options &options, std::FILE *log, std::string trace_path)
        : hart_(hart), options_(options), log_(log), trace_path_(std::move(trace_path))
    {
    }

    int run(const std::vector<Event> &events);

  private:
    struct Snapshot {
        ArchState state;
        uint64_t commits;
        size_t device_accesses;
        std::shared_ptr<const Devices> devices;  // shared until the next device access
    };

    Hart &hart_;
    const Options &options_;
    std::FILE *log_;
    std::string trace_path_;
    EventOracle oracle_;
    std::deque<Snapshot> snapshots_;
    std::shared_ptr<const Devices> devices_;
    uint64_t hard_boundary_ = 0;  // commits up to the last device load, which is never dropped
    std::vector<std::pair<uint64_t, std::pair<uint32_t, uint32_t>>> irq_changes_;  // edge sampled, line, level
    TimebaseCheck timebase_;
    std::map<uint64_t, unsigned> timer_latency_;  // match to handler fetch, cycles -> entries
    std::optional<uint64_t> predicted_trap_;
    uint32_t predicted_cause_ = 0;
    uint64_t scanned_to_ = 0;
    int mismatches_ = 0;
    uint64_t device_accesses_ = 0;
    uint64_t extra_device_accesses_ = 0;  // reads or writes beyond those the program makes
    bool trial_ = false;  // replay from a candidate restore point, mismatches only counted
    int trial_mismatches_ = 0;

    // Array upsets that must end in a rollback
    std::map<std::string, std::vector<unsigned>> array_upsets_;
    std::map<std::string, uint64_t> double_upset_cycle_;  // edge after which the word holds two bad bits
    bool double_upset_pending_ = false;
    std::deque<uint64_t> recent_commits_;  // cycles of the last three commits, oldest first
    std::map<uint32_t, uint64_t> register_written_;  // edge of the last architectural write of each register
    uint64_t regfile_upsets_ = 0;
    uint64_t regfile_overwritten_ = 0;

    // DTCM words with upset bits, and the word of the last DTCM rollback
    std::map<uint32_t, std::set<unsigned>> dtcm_flips_;
    std::optional<uint32_t> dtcm_mark_;

    std::optional<Trap> persistent_fault(const Event &event);

    void mismatch(uint64_t cycle, const std::string &what, const std::string &expected, const std::string &seen)
    {
        if (trial_) {
            trial_mismatches_++;
            return;
        }
        mismatches_++;
        if (mismatches_ <= 10)
            std::printf("MISMATCH cycle %lu %s: expected %s, seen %s\n", cycle, what.c_str(), expected.c_str(),
                        seen.c_str());
    }

    uint32_t levels_at(uint64_t edge) const
    {
        uint32_t levels = 0;
        for (auto &[sampled, change] : irq_changes_) {
            if (sampled > edge) break;
            if (change.second)
                levels |= 1u << change.first;
            else
                levels &= ~(1u << change.first);
        }
        return levels;
    }

    // The edge samples the lines and timer_irq as they were in the cycle before it. The bus error is left
    // out because its cycle is not known, so a timer trap is still predicted while one is pending, and the
    // bus error, which ranks above the timer, may be taken at the predicted edge instead.
    std::optional<uint32_t> line_interrupt_at(uint64_t edge)
    {
        hart_.irq_lines = levels_at(edge);
        hart_.timer_pending = timebase_.timer_irq(edge - 1);
        if (!hart_.interrupts_globally_enabled()) return std::nullopt;
        return hart_.highest_line_or_timer();
    }

    // The pending register samples the lines at edge k with the enables as they are after the commit at k,
    // and the trap follows at k + trap_delay.
    void scan_interrupts(uint64_t up_to)
    {
        if (predicted_trap_) return;
        for (uint64_t edge = scanned_to_ + 1; edge <= up_to; edge++) {
            scanned_to_ = edge;
            if (auto cause = line_interrupt_at(edge)) {
                predicted_trap_ = edge + options_.trap_delay;
                predicted_cause_ = *cause;
                return;
            }
        }
    }

    void save_snapshot()
    {
        if (!devices_ || devices_->accesses.size() != hart_.devices.accesses.size() ||
            devices_->local_accesses.size() != hart_.devices.local_accesses.size())
            devices_ = std::make_shared<const Devices>(hart_.devices);
        snapshots_.push_back({hart_.state, hart_.commit_count,
                              hart_.devices.accesses.size() + hart_.devices.local_accesses.size(), devices_});
        while (snapshots_.size() > 4 * options_.rollback_window) snapshots_.pop_front();
    }

    static std::string register_path(uint32_t reg)
    {
        return "gs_subsystem.u_core.u_regfile.word_q[" + std::to_string(reg) + "]";
    }

    void clean_register(uint32_t reg);
    bool overwritten_behind_write(const Event &event);
    void check_missed_rollback(uint64_t cycle, const Commit &commit);
    void check_commit(const Event &event, const Commit &commit, const std::vector<Event> &events, size_t at);
    void check_mip_read(const Event &event, const Commit &commit);
    bool replay_matches(const Snapshot &candidate, const std::vector<Event> &events, size_t at);
    void restore(const Snapshot &snapshot);
    void rollback(const std::vector<Event> &events, size_t at);
    void check_device_order(const std::vector<Event> &events);
    void check_local_devices();
};

void Checker::clean_register(uint32_t reg)
{
    if (!array_upsets_.erase(register_path(reg))) return;
    double_upset_pending_ = false;
    for (auto &[path, bits] : array_upsets_) double_upset_pending_ |= bits.size() >= 2;
}

// The register file takes a write at the edge that ends W (or the device load return) into its write-behind
// register and writes the array word at the next edge. An upset of that word right after the first edge is
// replaced by the write, and reads in that cycle come from the write-behind register, so the upset is dropped.
bool Checker::overwritten_behind_write(const Event &event)
{
    unsigned reg = 0;
    if (std::sscanf(event.text("path").c_str(), "gs_subsystem.u_core.u_regfile.word_q[%u]", &reg) != 1) return false;
    regfile_upsets_++;
    auto written = register_written_.find(reg);
    if (written == register_written_.end() || written->second != event.cycle) return false;
    regfile_overwritten_++;
    return true;
}

void Checker::check_missed_rollback(uint64_t cycle, const Commit &commit)
{
    uint32_t insn = hart_.decoded(commit.insn, commit.length);
    uint32_t opcode = insn & 0x7F, funct3 = (insn >> 12) & 7;
    bool uses_rs1 = insn != 0 && opcode != 0x37 && opcode != 0x17 && opcode != 0x6F && opcode != 0x0F &&
                    !(opcode == 0x73 && (funct3 == 0 || funct3 >= 5));
    bool uses_rs2 = opcode == 0x33 || opcode == 0x23 || opcode == 0x63;
    std::set<uint32_t> sources;
    if (uses_rs1) sources.insert((insn >> 15) & 31);
    if (uses_rs2) sources.insert((insn >> 20) & 31);
    sources.erase(0);

    for (uint32_t reg : sources) {
        std::string path = register_path(reg);
        auto bits = array_upsets_.find(path);
        if (bits == array_upsets_.end() || bits->second.size() < 2) continue;
        uint64_t upset = double_upset_cycle_[path];
        if (recent_commits_.front() > upset)
            mismatch(cycle, "rollback",
                     "rollback before " + hex(commit.pc) + " reads x" + std::to_string(reg) + ", upset after edge " +
                         std::to_string(upset) + " and third older commit at " +
                         std::to_string(recent_commits_.front()),
                     "commit");
    }
}

void Checker::check_commit(const Event &event, const Commit &commit, const std::vector<Event> &events, size_t at)
{
    uint64_t cycle = event.cycle;
    if (event.number("pc") != commit.pc) mismatch(cycle, "commit pc", hex(commit.pc), event.text("pc"));
    if (event.has("instr") && event.number("instr") != commit.insn)
        mismatch(cycle, "commit instr at " + hex(commit.pc), hex(commit.insn), event.text("instr"));
    if (event.has("priv") && static_cast<int>(event.number("priv")) != commit.priv)
        mismatch(cycle, "commit priv at " + hex(commit.pc), std::to_string(commit.priv), event.text("priv"));

    if (const auto &check = commit.counter_check; check && ((check->seen ^ check->expected) & check->mask))
        mismatch(cycle, "mcycle bits set or cleared before the read at " + hex(commit.pc),
                 hex(check->expected) + " under mask " + hex(check->mask), hex(check->seen));

    if (commit.has_mem && commit.mem_write) {
        uint32_t lane = commit.mem_address & 3;
        uint32_t strobe = ((1u << commit.mem_size) - 1) << lane;
        uint32_t value_mask = commit.mem_size == 4 ? 0xFFFFFFFFu : (1u << (8 * commit.mem_size)) - 1;
        uint32_t seen_strobe = event.has("strb") ? event.number("strb") : 0;

        // The trace carries the byte address and the value in the low bits, not shifted into its lanes.
        bool same = event.number("addr") == commit.mem_address && seen_strobe == strobe &&
                    ((event.number("data") ^ commit.mem_value) & value_mask) == 0;
        if (!same)
            mismatch(cycle, "store at " + hex(commit.pc),
                     hex(commit.mem_address) + " " + hex(commit.mem_value) + " strb " + hex(strobe),
                     event.text("addr") + " " + event.text("data") + " strb " + event.text("strb"));
        return;
    }

    // Device load data arrives later in a devret event
    std::optional<uint32_t> seen_rd, seen_data;
    if (event.has("devload")) {
        for (size_t next = at + 1; next < events.size(); next++)
            if (events[next].kind == "devret") {
                seen_rd = events[next].number("rd");
                seen_data = events[next].number("data");
                break;
            }
    } else if (event.has("rd")) {
        seen_rd = event.number("rd");
        seen_data = event.number("data");
    }
    if (commit.rd > 0) {
        if (!seen_rd || *seen_rd != static_cast<uint32_t>(commit.rd) || *seen_data != commit.rd_value)
            mismatch(cycle, "register write at " + hex(commit.pc),
                     "x" + std::to_string(commit.rd) + " " + hex(commit.rd_value),
                     seen_rd ? "x" + std::to_string(*seen_rd) + " " + hex(*seen_data) : std::string("none"));
    } else if (seen_rd && *seen_rd != 0) {
        mismatch(cycle, "register write at " + hex(commit.pc), "none",
                 "x" + std::to_string(*seen_rd) + " " + hex(*seen_data));
    }
}

// A mip read takes irq_i in the cycle that its commit edge samples, so MEIP is known although MTIP is not
void Checker::check_mip_read(const Event &event, const Commit &commit)
{
    uint32_t insn = commit.insn;
    bool csr_read = commit.length == 4 && (insn & 0x7F) == 0x73 && ((insn >> 12) & 3) != 0 && commit.rd > 0;
    if (!csr_read || (insn >> 20) != CSR_MIP || !event.has("rd")) return;
    uint32_t lines = hart_.irq_lines;
    hart_.irq_lines = levels_at(event.cycle);
    bool expected = (hart_.mip() & MIP_MEIP) != 0;
    hart_.irq_lines = lines;
    bool seen = (event.number("data") & MIP_MEIP) != 0;
    if (seen != expected)
        mismatch(event.cycle, "mip.MEIP at " + hex(commit.pc), expected ? "set" : "clear", seen ? "set" : "clear");
}

// The next load of a word after its DTCM rollback takes a load access fault instead of a second rollback
// when the word is still uncorrectable.
std::optional<Trap> Checker::persistent_fault(const Event &event)
{
    uint32_t address = static_cast<uint32_t>(event.number("tval"));
    if (event.number("cause") != CAUSE_LOAD_FAULT || !dtcm_mark_ || *dtcm_mark_ != (address & ~3u))
        return std::nullopt;
    auto flips = dtcm_flips_.find(address & ~3u);
    if (flips == dtcm_flips_.end() || flips->second.size() != 2) return std::nullopt;
    Hart probe = hart_;
    probe.now = event.cycle;
    StepResult result = probe.step();
    if (result.kind != StepResult::Committed || !result.commit.has_mem || result.commit.mem_write ||
        result.commit.mem_address != address)
        return std::nullopt;
    return hart_.take_load_fault(address);
}

// Commits and traps after the rollback at events[at] are run on a copy of the hart restored to the
// candidate, up to the next rollback, the end of the run or the replay window.
bool Checker::replay_matches(const Snapshot &candidate, const std::vector<Event> &events, size_t at)
{
    Hart saved = hart_;
    restore(candidate);
    trial_ = true;
    trial_mismatches_ = 0;

    unsigned checked = 0;
    for (size_t next = at + 1; next < events.size() && checked < options_.rollback_window && !trial_mismatches_;
         next++) {
        const Event &event = events[next];
        if (event.kind == "rollback" || event.kind == "end") break;
        if (hart_.devices.halted()) break;

        if (event.kind == "trap") {
            if (event.number("interrupt")) {
                if (event.number("epc") != hart_.state.pc) trial_mismatches_++;
                hart_.irq_lines = levels_at(event.cycle - options_.trap_delay);
                hart_.timer_pending = event.number("cause") == (CAUSE_INTERRUPT | IRQ_TIMER);
                auto taken = hart_.take_interrupt();
                hart_.timer_pending = false;
                if (!taken || taken->cause != event.number("cause")) trial_mismatches_++;
            } else if (auto fault = persistent_fault(event)) {
                if (fault->epc != event.number("epc")) trial_mismatches_++;
            } else {
                hart_.now = event.cycle;
                StepResult result = hart_.step();
                if (result.kind != StepResult::Trapped || result.trap.cause != event.number("cause") ||
                    result.trap.epc != event.number("epc"))
                    trial_mismatches_++;
            }
            checked++;
            continue;
        }
        if (event.kind != "commit") continue;

        oracle_.value.reset();
        if (event.has("rd")) oracle_.value = static_cast<uint32_t>(event.number("data"));
        hart_.now = event.cycle;
        StepResult result = hart_.step();
        if (result.kind != StepResult::Committed) {
            trial_mismatches_++;
            break;
        }
        check_commit(event, result.commit, events, next);
        checked++;
    }

    bool matches = trial_mismatches_ == 0;
    trial_ = false;
    hart_ = std::move(saved);
    return matches;
}

void Checker::restore(const Snapshot &snapshot)
{
    // Registers, CSRs and the memory written since the snapshot
    while (!hart_.undo_log.empty() && hart_.undo_log.back().commit_index >= snapshot.commits) {
        hart_.write_byte(hart_.undo_log.back().address, hart_.undo_log.back().old_value);
        hart_.undo_log.pop_back();
    }
    hart_.state = snapshot.state;
    hart_.commit_count = snapshot.commits;

    // The bus error pending bit and address are not restored, but a discarded store never reaches AXI
    hart_.drop_bus_errors_from(snapshot.commits);

    // A device store still in the store buffer is dropped, so its effect on the devices is undone
    bool drive_irq = hart_.devices.drive_irq;
    hart_.devices = *snapshot.devices;
    hart_.devices.drive_irq = drive_irq;
}

// Interval boundaries are not predicted, and a loop passes the same PC many times, so every boundary in
// the window with the rollback PC is a candidate. The latest one from which the replay matches is taken.
void Checker::rollback(const std::vector<Event> &events, size_t at)
{
    const Event &event = events[at];
    uint32_t target = event.number("pc");
    if (!double_upset_pending_)
        mismatch(event.cycle, "rollback", "no rollback without an uncorrectable error", "rollback to " + hex(target));
    double_upset_pending_ = false;
    array_upsets_.clear();
    double_upset_cycle_.clear();

    // A DTCM rollback reports its load address in the same cycle
    for (size_t next = at + 1; next < events.size() && events[next].cycle == event.cycle; next++)
        if (events[next].kind == "error" && events[next].number("unit") == UNIT_LSU && events[next].number("class") == 1)
            dtcm_mark_ = static_cast<uint32_t>(events[next].number("addr")) & ~3u;

    // Device accesses already on AXI, in program order, must stay before the target
    size_t issued = 0;
    for (size_t before = 0; before < at; before++) {
        const Event &axi = events[before];
        if (axi.kind == "axi" && axi.number("addr") >= AXI_DEV_BASE &&
            (axi.text("ch") == "ar" || axi.text("ch") == "aw"))
            issued++;
        if (axi.kind == "ldev") issued++;
    }

    uint64_t oldest = hart_.commit_count > options_.rollback_window ? hart_.commit_count - options_.rollback_window : 0;
    oldest = std::max(oldest, hard_boundary_);
    std::vector<const Snapshot *> candidates;
    for (auto it = snapshots_.rbegin(); it != snapshots_.rend(); ++it) {
        if (it->commits < oldest || it->device_accesses < issued) break;
        if (it->state.pc == target) candidates.push_back(&*it);
    }
    if (candidates.empty()) {
        mismatch(event.cycle, "rollback target",
                 "a checkpoint boundary after the last issued device access within the last " +
                     std::to_string(hart_.commit_count - oldest) + " commits",
                 hex(target));
        return;
    }

    const Snapshot *found = nullptr;
    for (const Snapshot *candidate : candidates)
        if (replay_matches(*candidate, events, at)) {
            found = candidate;
            break;
        }
    if (!found) {
        mismatch(event.cycle, "rollback target " + hex(target),
                 "one of " + std::to_string(candidates.size()) + " boundaries from which the replay matches",
                 "none");
        return;
    }

    Snapshot chosen = *found;
    restore(chosen);
    while (!snapshots_.empty() && snapshots_.back().commits > chosen.commits) snapshots_.pop_back();
}

// Reads and writes seen beyond the expected ones, kept for the campaign figures
static uint64_t extra_accesses(const std::vector<DeviceAccess> &expected, const std::vector<DeviceAccess> &seen)
{
    uint64_t extra = 0;
    for (bool write : {false, true}) {
        auto count = [write](const std::vector<DeviceAccess> &list) {
            return std::count_if(list.begin(), list.end(), [write](const DeviceAccess &a) { return a.write == write; });
        };
        extra += std::max<int64_t>(0, count(seen) - count(expected));
    }
    return extra;
}

void Checker::check_device_order(const std::vector<Event> &events)
{
    // Pair AW and W handshakes in order, as the slave sees them
    std::deque<uint32_t> write_addresses;
    std::deque<std::pair<uint32_t, uint32_t>> write_beats;
    std::vector<DeviceAccess> seen;
    for (const Event &event : events) {
        if (event.kind != "axi") continue;
        std::string channel = event.text("ch");
        if (channel == "aw") write_addresses.push_back(event.number("addr"));
        if (channel == "w") write_beats.emplace_back(event.number("data"), event.number("strb"));
        if (channel == "ar" && event.number("addr") >= AXI_DEV_BASE)
            seen.push_back({false, static_cast<uint32_t>(event.number("addr")) & ~3u, 0, 0});
        while (!write_addresses.empty() && !write_beats.empty()) {
            uint32_t address = write_addresses.front();
            auto [data, strobe] = write_beats.front();
            write_addresses.pop_front();
            write_beats.pop_front();
            if (address >= AXI_DEV_BASE) seen.push_back({true, address & ~3u, data, strobe});
        }
    }
    const auto &expected = hart_.devices.accesses;
    device_accesses_ += seen.size();
    extra_device_accesses_ += extra_accesses(expected, seen);
    size_t count = std::min(seen.size(), expected.size());
    for (size_t i = 0; i < count; i++) {
        const DeviceAccess &a = expected[i], &b = seen[i];
        // Bytes outside the strobes carry no data on AXI
        uint32_t lanes = 0;
        for (int lane = 0; lane < 4; lane++)
            if (a.strobe >> lane & 1u) lanes |= 0xFFu << (8 * lane);
        bool same = a.write == b.write && a.address == b.address &&
                    (!a.write || (a.strobe == b.strobe && ((a.data ^ b.data) & lanes) == 0));
        if (!same) {
            mismatch(0, "device access " + std::to_string(i),
                     std::string(a.write ? "write " : "read ") + hex(a.address) + (a.write ? " " + hex(a.data) : ""),
                     std::string(b.write ? "write " : "read ") + hex(b.address) + (b.write ? " " + hex(b.data) : ""));
            return;
        }
    }
    if (seen.size() != expected.size())
        mismatch(0, "device access count", std::to_string(expected.size()), std::to_string(seen.size()));
}

// The hart's local device accesses in program order against the port, and
// the timebase checks of the run.
void Checker::check_local_devices()
{
    const auto &expected = hart_.devices.local_accesses;
    const auto &seen = timebase_.port_accesses;
    device_accesses_ += seen.size();
    extra_device_accesses_ += extra_accesses(expected, seen);
    for (size_t i = 0; i < std::min(seen.size(), expected.size()); i++) {
        const DeviceAccess &a = expected[i], &b = seen[i];
        uint32_t lanes = 0;
        for (int lane = 0; lane < 4; lane++)
            if (a.strobe >> lane & 1u) lanes |= 0xFFu << (8 * lane);
        if (a.write != b.write || a.address != b.address || a.strobe != b.strobe ||
            (a.write && ((a.data ^ b.data) & lanes) != 0)) {
            mismatch(0, "local device access " + std::to_string(i),
                     std::string(a.write ? "write " : "read ") + hex(a.address) + (a.write ? " " + hex(a.data) : ""),
                     std::string(b.write ? "write " : "read ") + hex(b.address) + (b.write ? " " + hex(b.data) : ""));
            return;
        }
    }
    if (seen.size() != expected.size())
        mismatch(0, "local device access count", std::to_string(expected.size()), std::to_string(seen.size()));
}

int Checker::run(const std::vector<Event> &events)
{
    hart_.devices.drive_irq = false;
    hart_.oracle = &oracle_;
    hart_.step_timebase = false;
    hart_.mcycle = Hart::CycleCounter{};
    hart_.mcycle.low_known = false;
    hart_.mcycle.high_known = false;
    timebase_.run(events, trace_path_);
    hart_.port_reads = &timebase_.port_reads;

    // Lines are first sampled at the edge after the one they were driven
    for (const Event &event : events)
        if (event.kind == "irq")
            irq_changes_.push_back({event.cycle + 1, {static_cast<uint32_t>(event.number("line")),
                                                      static_cast<uint32_t>(event.number("level"))}});
    std::stable_sort(irq_changes_.begin(), irq_changes_.end(),
                     [](auto &a, auto &b) { return a.first < b.first; });

    bool ended = false;
    std::string end_status;
    save_snapshot();

    for (size_t at = 0; at < events.size() && mismatches_ < 10; at++) {
        const Event &event = events[at];
        const std::string &kind = event.kind;

        if (kind == "inject") {
            if (event.text("replica") == "-" && !overwritten_behind_write(event)) {
                auto &bits = array_upsets_[event.text("path")];
                bits.push_back(static_cast<unsigned>(event.number("bit")));
                if (bits.size() == 2) double_upset_cycle_[event.text("path")] = event.cycle;
                if (bits.size() >= 2) double_upset_pending_ = true;
                unsigned bank = 0, index = 0;
                if (std::sscanf(event.text("path").c_str(), "gs_subsystem.u_dtcm.g_bank[%u].u_ram.mem[%u]", &bank,
                                &index) == 2) {
                    auto &flips = dtcm_flips_[DTCM_BASE + 4 * (bank << 11 | index)];
                    unsigned bit = static_cast<unsigned>(event.number("bit"));
                    if (!flips.erase(bit)) flips.insert(bit);
                }
            }
            continue;
        }
        if (kind == "end") {
            ended = true;
            end_status = event.text("status");
            break;
        }
        // A window write is performed only while the core is drained, so it lands between two commits
        if (kind == "apb" && event.number("write") && !event.number("slverr")) {
            const uint32_t offset = static_cast<uint32_t>(event.number("addr")) - DTCM_WINDOW;
            const uint32_t data = static_cast<uint32_t>(event.number("data"));
            if (offset < TCM_SIZE)
                for (uint32_t lane = 0; lane < 4; lane++)
                    hart_.write_byte(DTCM_BASE + offset + lane, static_cast<uint8_t>(data >> (8 * lane)));
            continue;
        }
        if (kind == "devret") {
            if (uint32_t rd = static_cast<uint32_t>(event.number("rd"))) {
                register_written_[rd] = event.cycle;
                clean_register(rd);
            }
            continue;
        }
        if (kind != "commit" && kind != "trap" && kind != "rollback") continue;

        // The core keeps running after TOHOST until the harness sees the write
        if (hart_.devices.halted()) continue;

        // Every commit before this edge is applied, so the edges before it can be sampled
        scan_interrupts(event.cycle - 1);
        if (predicted_trap_ && *predicted_trap_ < event.cycle) {
            mismatch(*predicted_trap_, "interrupt entry",
                     "trap cause " + std::to_string(predicted_cause_) + " at cycle " + std::to_string(*predicted_trap_),
                     kind + " at cycle " + std::to_string(event.cycle));
            predicted_trap_.reset();
            break;
        }

        // The sample taken at the edge before a rollback used the enables that the rollback replaces, so the
        // trap due at its edge is predicted again from the same lines under the restored state
        if (kind == "rollback") {
            rollback(events, at);
            if (predicted_trap_ == event.cycle) predicted_trap_.reset();
            if (!predicted_trap_ && event.cycle > options_.trap_delay)
                if (auto cause = line_interrupt_at(event.cycle - options_.trap_delay)) {
                    predicted_trap_ = event.cycle;
                    predicted_cause_ = *cause;
                }
            continue;
        }

        if (kind == "trap") {
            bool interrupt = event.number("interrupt") != 0;
            uint32_t cause = static_cast<uint32_t>(event.number("cause"));
            Trap trap;
            if (interrupt) {
                // mcause carries the interrupt bit, as the trace reports it
                bool bus_error = cause == (CAUSE_INTERRUPT | IRQ_BUS_ERROR);
                if (predicted_trap_ && *predicted_trap_ == event.cycle) {
                    bool outranks = bus_error && predicted_cause_ == IRQ_TIMER;
                    if (cause != (CAUSE_INTERRUPT | predicted_cause_) && !outranks)
                        mismatch(event.cycle, "interrupt cause", hex(CAUSE_INTERRUPT | predicted_cause_), hex(cause));
                } else if (bus_error) {
                    // Its timing depends on the AXI response latency, so only the enables are checked.
                } else {
                    mismatch(event.cycle, "interrupt entry", "no interrupt due", "trap cause " + hex(cause));
                }
                predicted_trap_.reset();
                hart_.timer_pending = cause == (CAUSE_INTERRUPT | IRQ_TIMER);
                if (hart_.timer_pending) {
                    // Trap in the cycle before this edge, handler fetch in the next one
                    uint64_t match = timebase_.timer_rise(event.cycle - 2) - 1;
                    timer_latency_[event.cycle - match]++;
                }
                auto taken = hart_.take_interrupt();
                hart_.timer_pending = false;
                if (!taken) {
                    mismatch(event.cycle, "interrupt", "interrupt not enabled", "cause " + std::to_string(cause));
                    break;
                }
                trap = *taken;
                if (trap.cause != cause)
                    mismatch(event.cycle, "interrupt cause", hex(trap.cause), hex(cause));
            } else if (auto fault = persistent_fault(event)) {
                trap = *fault;
                dtcm_mark_.reset();
            } else {
                hart_.now = event.cycle;
                StepResult result = hart_.step();
                if (result.kind != StepResult::Trapped) {
                    mismatch(event.cycle, "exception at " + event.text("epc"), "commit of " + hex(result.commit.pc),
                             "trap cause " + std::to_string(cause));
                    break;
                }
                trap = result.trap;
                if (trap.cause != cause)
                    mismatch(event.cycle, "exception cause at " + hex(trap.epc), std::to_string(trap.cause),
                             std::to_string(cause));
                if (event.has("tval") && event.number("tval") != trap.tval)
                    mismatch(event.cycle, "mtval at " + hex(trap.epc), hex(trap.tval), event.text("tval"));
            }
            if (event.has("epc") && event.number("epc") != trap.epc)
                mismatch(event.cycle, "mepc", hex(trap.epc), event.text("epc"));
            if (log_) std::fprintf(log_, "# %lu trap cause %u epc %s\n", event.cycle, trap.cause & 0x3F, hex(trap.epc).c_str());
            save_snapshot();
            continue;
        }

        // Commit
        oracle_.value.reset();
        if (event.has("rd")) oracle_.value = static_cast<uint32_t>(event.number("data"));
        // A wfi that the interrupt wakes commits in the trap cycle, ahead of the trap
        bool wakes_wfi = event.number("instr") == WFI_INSTR;
        if (predicted_trap_ && *predicted_trap_ == event.cycle && !wakes_wfi) {
            mismatch(event.cycle, "interrupt entry",
                     "trap cause " + std::to_string(predicted_cause_), "commit of " + event.text("pc"));
            break;
        }
        hart_.now = event.cycle;
        StepResult result = hart_.step();
        if (result.kind != StepResult::Committed) {
            mismatch(event.cycle, "commit of " + event.text("pc"),
                     result.kind == StepResult::Trapped ? "trap cause " + std::to_string(result.trap.cause) : "halt",
                     "commit");
            break;
        }
        check_commit(event, result.commit, events, at);
        check_mip_read(event, result.commit);
        if (log_) std::fprintf(log_, "%s\n", commit_line(result.commit).c_str());

        // MISSED ROLLBACK
        // Operands are read once, as the instruction enters X, and X takes it only after the third older
        // commit. Only an upset before that commit must reach the reader, because a reader held behind a
        // stalled W may have read its operands long before it commits.
        if (double_upset_pending_ && recent_commits_.size() == 3)
            check_missed_rollback(event.cycle, result.commit);
        recent_commits_.push_back(event.cycle);
        if (recent_commits_.size() > 3) recent_commits_.pop_front();

        if (result.commit.device_access && result.commit.has_mem && !result.commit.mem_write)
            hard_boundary_ = hart_.commit_count;

        // A clean read clears the mark, and a word store writes a fresh codeword
        if (dtcm_mark_ && result.commit.has_mem && !result.commit.mem_write &&
            (result.commit.mem_address & ~3u) == *dtcm_mark_)
            dtcm_mark_.reset();
        if (result.commit.has_mem && result.commit.mem_write && result.commit.mem_size == 4)
            dtcm_flips_.erase(result.commit.mem_address);

        // A register written after its upset holds a clean word again. A device load writes at its return.
        if (result.commit.rd > 0) {
            uint32_t rd = static_cast<uint32_t>(result.commit.rd);
            if (!event.has("devload")) register_written_[rd] = event.cycle;
            clean_register(rd);
        }
        save_snapshot();
    }

    // After a divergence the rest of the run says nothing new
    bool diverged = mismatches_ > 0;
    if (!diverged) check_device_order(events);
    if (!diverged) check_local_devices();
    for (const TimebaseCheck::Issue &issue : timebase_.issues)
        mismatch(issue.cycle, issue.what, issue.expected, issue.seen);
    std::printf("timebase: %lu reads, %lu writes, %lu entries fired (%lu late), %lu tt edges match, "
                "%lu PPS edges, %lu steps, %lu overflows, %s\n",
                timebase_.counts["reads"], timebase_.counts["writes"], timebase_.counts["fired"],
                timebase_.counts["late"], timebase_.counts["edges"], timebase_.counts["pps_edges"],
                timebase_.counts["steps"], timebase_.counts["overflows"],
                timebase_.counts["trace_read"] ? ("tt.log " + std::to_string(timebase_.counts["trace_lines"]) +
                                                  " lines checked").c_str()
                                              : "no tt.log");
    std::printf("timebase corners: %lu arms while an edge is synchronized (%lu in the edge cycle), "
                "%lu compare writes landing on their match\n",
                timebase_.counts["arm_in_sync"], timebase_.counts["arm_at_edge"], timebase_.counts["compare_on_match"]);
    if (!timer_latency_.empty()) {
        std::printf("timer entries:");
        for (auto &[latency, entries] : timer_latency_) std::printf(" %u at %lu cycles", entries, latency);
        std::printf(" from mtimecmp match to handler fetch\n");
    }
    if (!ended && !diverged) mismatch(0, "end of run", "an end event", "none");
    if (ended && end_status == "pass" && !hart_.devices.halted())
        mismatch(0, "end of run", "model still running", "pass");
    if (!diverged)
        std::printf("devices: %lu accesses on AXI and the local port, %lu duplicated\n", device_accesses_,
                    extra_device_accesses_);
    if (regfile_upsets_)
        std::printf("register file: %lu word upsets, %lu of them overwritten in the write-behind cycle\n",
                    regfile_upsets_, regfile_overwritten_);
    if (mismatches_ == 0) {
        std::printf("PASS %lu commits match, end %s\n", hart_.commit_count, end_status.c_str());
        return 0;
    }
    std::printf("FAIL %d mismatches\n", mismatches_);
    return 1;
}

bool dump_symbols(const Hart &hart, const Options &options)
{
    std::FILE *out = options.dump_file.empty() ? stdout : std::fopen(options.dump_file.c_str(), "w");
    if (!out) return false;
    for (const std::string &name : options.dump_symbols) {
        auto address = hart.symbol(name);
        if (!address) {
            std::fprintf(stderr, "error: no symbol %s\n", name.c_str());
            return false;
        }
        uint32_t size = hart.symbol_size(name);
        std::fprintf(out, "symbol %s 0x%08x %u\n", name.c_str(), *address, size);
        auto bytes = hart.read_range(*address, size);
        for (uint32_t i = 0; i + 3 < size; i += 4) {
            uint32_t word = bytes[i] | bytes[i + 1] << 8 | bytes[i + 2] << 16 | static_cast<uint32_t>(bytes[i + 3]) << 24;
            std::fprintf(out, "%08x%c", word, (i / 4) % 8 == 7 ? '\n' : ' ');
        }
        if (size % 32) std::fprintf(out, "\n");
    }
    if (out != stdout) std::fclose(out);
    return true;
}

}  // namespace

int main(int argc, char **argv)
{
    Options options;
    for (int i = 1; i < argc; i++) {
        std::string arg = argv[i];
        auto value = [&]() -> std::string {
            if (i + 1 >= argc) {
                usage();
                std::exit(3);
            }
            return argv[++i];
        };
        if (arg == "--events") options.events = value();
        else if (arg == "--log") options.log = value();
        else if (arg == "--dump") options.dump_symbols.push_back(value());
        else if (arg == "--dump-file") options.dump_file = value();
        else if (arg == "--max-steps") options.max_steps = std::strtoull(value().c_str(), nullptr, 0);
        else if (arg == "--trap-delay") options.trap_delay = std::atoi(value().c_str());
        else if (arg == "--quiet") options.quiet = true;
        else if (arg == "--pps") {
            unsigned long long period = 0, phase = 0;
            if (std::sscanf(value().c_str(), "%llu:%llu", &period, &phase) != 2) {
                usage();
                return 3;
            }
            options.pps_period = period;
            options.pps_phase = phase;
        }
        else if (!arg.empty() && arg[0] != '-' && options.elf.empty()) options.elf = arg;
        else {
            usage();
            return 3;
        }
    }
    if (options.elf.empty()) {
        usage();
        return 3;
    }

    Hart hart;
    hart.devices.model.echo_console = !options.quiet;
    hart.pps_period = options.pps_period;
    hart.pps_phase = options.pps_phase;
    std::string error;
    if (!hart.load_elf(options.elf, error)) {
        std::fprintf(stderr, "error: %s\n", error.c_str());
        return 3;
    }
    std::FILE *log = nullptr;
    if (!options.log.empty() && !(log = std::fopen(options.log.c_str(), "w"))) {
        std::fprintf(stderr, "error: cannot write %s\n", options.log.c_str());
        return 3;
    }

    int status;
    if (options.events.empty()) {
        status = run_standalone(hart, options, log);
    } else {
        std::vector<Event> events;
        if (!read_events(options.events, events)) {
            std::fprintf(stderr, "error: cannot read %s\n", options.events.c_str());
            return 3;
        }
        // A rollback and a trap in one cycle: the restore comes first and the trap is applied on top
        for (size_t at = 0; at + 1 < events.size(); at++)
            if (events[at].kind == "trap" && events[at + 1].kind == "rollback" &&
                events[at + 1].cycle == events[at].cycle)
                std::swap(events[at], events[at + 1]);
        std::string folder = options.events.substr(0, options.events.find_last_of('/') + 1);
        Checker checker(hart, options, log, folder + "tt.log");
        status = checker.run(events);
    }
    if (log) std::fclose(log);
    if (!options.dump_symbols.empty() && !dump_symbols(hart, options)) return 3;
    return status;
}
