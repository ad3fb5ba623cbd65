#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include <fcntl.h>
#include <limits.h>
#include <sys/stat.h>
#include <sys/wait.h>
#include <unistd.h>

#include "Vgs_subsystem.h"
#include "verilated.h"

#include "gs_access.h"
#include "gs_apb.h"
#include "gs_axi_slave.h"
#include "gs_elf.h"
#include "gs_loader.h"
#include "gs_recorder.h"
#include "gs_secded.h"
#include "gs_test_devices.h"
#include "gs_timetag.h"

namespace {

constexpr uint32_t kItcmBase = 0x10000000u;
constexpr uint32_t kDtcmBase = 0x20000000u;
constexpr uint32_t kTcmBytes = 0x10000u;
constexpr unsigned kTcmWords = kTcmBytes / 4;
constexpr unsigned kResetCycles = 8;

struct Options {
  std::string elf;
  std::string seed = "default";
  uint64_t max_cycles = 200000;
  std::string out = "build/harness/run";
  unsigned latency_min = 0;
  unsigned latency_max = 0;
  std::string inject;
  uint64_t pps_period = 0;
  uint64_t pps_phase = 0;
  uint64_t pps_jitter = 0;
  std::vector<std::pair<uint64_t, uint64_t>> pps_levels;  // edge, level driven after it
  uint32_t held_write = 0;
  uint64_t held_until = 0;  // edge before which the write response to held_write waits
  std::vector<std::pair<uint64_t, uint64_t>> resets;  // edge, length
  std::vector<std::pair<uint64_t, uint64_t>> strap_lows;  // edge, length
  std::string apb;
  gs::LoadPath load = gs::LoadPath::access;
  bool apb_dump = false;
  uint64_t apb_dump_at = 0;  // edge that starts the dump without TOHOST, 0 for none
  bool tcm_trace = false;
  bool axi_wait = false;
  std::string fork_list;
  unsigned fork_jobs = 1;
  bool list_tmr = false;
};

struct Upset {
  uint64_t cycle;
  std::string path;
  char replica;
  unsigned bit;
};

// One run forked from the fault-free run at its first upset or strap window.
struct ForkedRun {
  std::string folder;
  std::vector<Upset> upsets;
  std::vector<std::pair<uint64_t, uint64_t>> strap_lows;  // edge, length

  uint64_t first_cycle() const {
    uint64_t first = upsets.empty() ? ~uint64_t{0} : upsets.front().cycle;
    for (const auto &window : strap_lows) first = std::min(first, window.first);
    return first;
  }
};

uint64_t fnv1a(const std::string &text) {
  uint64_t hash = 0xcbf29ce484222325ull;
  for (unsigned char c : text) {
    hash ^= c;
    hash *= 0x100000001b3ull;
  }
  return hash;
}

bool starts_with(const std::string &text, const std::string &prefix, std::string &rest) {
  if (text.rfind(prefix, 0) != 0) return false;
  rest = text.substr(prefix.size());
  return true;
}

bool parse_windows(const std::string &value, std::vector<std::pair<uint64_t, uint64_t>> &windows) {
  std::stringstream list(value);
  std::string item;
  while (std::getline(list, item, ',')) {
    unsigned long long edge = 0, length = 0;
    if (std::sscanf(item.c_str(), "%llu:%llu", &edge, &length) != 2 || length == 0) return false;
    windows.push_back({edge, length});
  }
  return true;
}

bool in_window(const std::vector<std::pair<uint64_t, uint64_t>> &windows, uint64_t cycle) {
  for (const auto &[edge, length] : windows)
    if (cycle >= edge && cycle - edge < length) return true;
  return false;
}

bool parse_options(int argc, char **argv, Options &options) {
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    std::string value;
    if (starts_with(arg, "+elf=", value)) {
      options.elf = value;
    } else if (starts_with(arg, "+seed=", value)) {
      options.seed = value;
    } else if (starts_with(arg, "+max_cycles=", value)) {
      options.max_cycles = std::strtoull(value.c_str(), nullptr, 0);
    } else if (starts_with(arg, "+out=", value)) {
      options.out = value;
    } else if (starts_with(arg, "+axi_latency=", value)) {
      if (std::sscanf(value.c_str(), "%u:%u", &options.latency_min, &options.latency_max) != 2) return false;
    } else if (starts_with(arg, "+inject=", value)) {
      options.inject = value;
    } else if (starts_with(arg, "+pps=", value)) {
      unsigned long long period = 0, phase = 0, jitter = 0;
      if (std::sscanf(value.c_str(), "%llu:%llu:%llu", &period, &phase, &jitter) < 2) return false;
      if (period != 0 && 2 * jitter + 40 > period) return false;
      options.pps_period = period;
      options.pps_phase = phase;
      options.pps_jitter = jitter;
    } else if (starts_with(arg, "+pps_levels=", value)) {
      std::stringstream list(value);
      std::string item;
      while (std::getline(list, item, ',')) {
        unsigned long long edge = 0, level = 0;
        if (std::sscanf(item.c_str(), "%llu:%llu", &edge, &level) != 2 || level > 1) return false;
        options.pps_levels.push_back({edge, level});
      }
    } else if (starts_with(arg, "+b_hold=", value)) {
      unsigned long long until = 0;
      if (std::sscanf(value.c_str(), "%x:%llu", &options.held_write, &until) != 2) return false;
      options.held_until = until;
    } else if (starts_with(arg, "+reset_at=", value)) {
      if (!parse_windows(value, options.resets)) return false;
    } else if (starts_with(arg, "+strap_low=", value)) {
      if (!parse_windows(value, options.strap_lows)) return false;
    } else if (starts_with(arg, "+apb=", value)) {
      options.apb = value;
    } else if (starts_with(arg, "+load=", value)) {
      if (value != "access" && value != "apb") return false;
      options.load = value == "apb" ? gs::LoadPath::apb : gs::LoadPath::access;
    } else if (arg == "+apb_dump") {
      options.apb_dump = true;
    } else if (starts_with(arg, "+apb_dump_at=", value)) {
      options.apb_dump = true;
      options.apb_dump_at = std::strtoull(value.c_str(), nullptr, 0);
    } else if (arg == "+tcm_trace") {
      options.tcm_trace = true;
    } else if (arg == "+axi_wait") {
      options.axi_wait = true;
    } else if (starts_with(arg, "+fork_list=", value)) {
      options.fork_list = value;
    } else if (starts_with(arg, "+fork_jobs=", value)) {
      options.fork_jobs = std::max(1, std::atoi(value.c_str()));
    } else if (arg == "+list_tmr") {
      options.list_tmr = true;
    } else if (arg.rfind("+verilator+", 0) == 0) {
      // handled by Verilated
    } else {
      std::fprintf(stderr, "error: unknown option %s\n", arg.c_str());
      return false;
    }
  }
  return true;
}

bool read_upsets(const std::string &path, std::vector<Upset> &upsets, std::string &error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::string line;
  unsigned number = 0;
  while (std::getline(file, line)) {
    number++;
    line = line.substr(0, line.find('#'));
    std::istringstream fields(line);
    Upset upset;
    std::string replica;
    if (!(fields >> upset.cycle)) continue;
    if (!(fields >> upset.path >> replica >> upset.bit) || replica.size() != 1) {
      error = path + ":" + std::to_string(number) + ": expected <cycle> <path> <replica> <bit>";
      return false;
    }
    upset.replica = replica[0];
    upsets.push_back(upset);
  }
  std::stable_sort(upsets.begin(), upsets.end(),
                   [](const Upset &a, const Upset &b) { return a.cycle < b.cycle; });
  return true;
}

// One run a line: <folder> followed by <cycle> <path> <replica> <bit> groups
// and +strap_low=<edge>:<length>,... items.
bool read_fork_list(const std::string &path, std::vector<ForkedRun> &runs, std::string &error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    ForkedRun run;
    if (!(fields >> run.folder)) continue;
    std::string token;
    while (fields >> token) {
      std::string value;
      if (starts_with(token, "+strap_low=", value)) {
        if (parse_windows(value, run.strap_lows)) continue;
        error = path + ": run " + run.folder + " has a bad strap window " + token;
        return false;
      }
      Upset upset;
      std::string replica;
      char *end = nullptr;
      upset.cycle = std::strtoull(token.c_str(), &end, 0);
      if (*end != '\0' || !(fields >> upset.path >> replica >> upset.bit)) {
        error = path + ": run " + run.folder + " has an unparsed upset at " + token;
        return false;
      }
      upset.replica = replica.empty() ? '-' : replica[0];
      run.upsets.push_back(upset);
    }
    if (run.upsets.empty() && run.strap_lows.empty()) {
      error = path + ": run " + run.folder + " has no upset and no strap window";
      return false;
    }
    std::stable_sort(run.upsets.begin(), run.upsets.end(),
                     [](const Upset &a, const Upset &b) { return a.cycle < b.cycle; });
    runs.push_back(std::move(run));
  }
  std::stable_sort(runs.begin(), runs.end(),
                   [](const ForkedRun &a, const ForkedRun &b) { return a.first_cycle() < b.first_cycle(); });
  return true;
}

long file_length(const std::string &path) {
  struct stat status;
  return stat(path.c_str(), &status) == 0 ? static_cast<long>(status.st_size) : -1;
}

// A trace file that a monitor opened in the run folder goes on in the
// forked run's folder, from a copy of its first length bytes. The descriptor
// is replaced in place, because the monitor keeps its own stream.
bool continue_monitor_file(const std::string &from, const std::string &to, const std::string &name, long length) {
  char parent[PATH_MAX];
  if (length < 0 || !realpath((from + "/" + name).c_str(), parent)) return true;
  std::string prefix(static_cast<size_t>(length), '\0');
  std::ifstream source(parent, std::ios::binary);
  if (!source.read(&prefix[0], length)) return false;
  std::ofstream(to + "/" + name, std::ios::binary | std::ios::trunc) << prefix;
  for (int descriptor = 3; descriptor < 1024; descriptor++) {
    char link[PATH_MAX];
    const ssize_t size = readlink(("/proc/self/fd/" + std::to_string(descriptor)).c_str(), link, sizeof link - 1);
    if (size <= 0) continue;
    link[size] = '\0';
    if (std::string(link) != parent) continue;
    const int copy = open((to + "/" + name).c_str(), O_WRONLY | O_APPEND);
    if (copy < 0 || dup2(copy, descriptor) < 0) return false;
    close(copy);
  }
  return true;
}

}  // namespace

int main(int argc, char **argv) {
  Options options;
  if (!parse_options(argc, argv, options)) {
    std::fprintf(stderr, "usage: gs_harness +elf=<path> [+seed=<name>] [+max_cycles=<n>] [+out=<dir>] "
                         "[+axi_latency=<min>:<max>] [+inject=<file>] [+pps=<period>:<phase>[:<jitter>]] "
                         "[+pps_levels=<edge>:<level>,...] [+b_hold=<hex address>:<edge>] "
                         "[+reset_at=<edge>:<length>,...] [+strap_low=<edge>:<length>,...] [+apb=<file>] [+load=access|apb] [+apb_dump] [+apb_dump_at=<edge>] [+tcm_trace] [+axi_wait] [+fork_list=<file>] [+fork_jobs=<n>] [+list_tmr]\n");
    return 2;
  }

  // MODEL WITH RANDOM INITIAL STATE
  const uint64_t seed = fnv1a(options.seed);
  auto context = std::make_unique<VerilatedContext>();
  context->threads(1);
  context->randReset(2);
  context->randSeed(static_cast<int>((seed & 0x7FFFFFFFu) | 1u));
  context->commandArgs(argc, argv);
  context->fatalOnError(false);  // a failed assertion ends the run through gotFinish
  auto top = std::make_unique<Vgs_subsystem>(context.get(), "TOP");

  gs::Access access;
  access.build();
  if (options.list_tmr) {
    for (const gs::TmrRegister &reg : access.tmr_registers()) std::printf("%s %u\n", reg.path.c_str(), reg.width);
    return 0;
  }
  if (options.elf.empty()) {
    std::fprintf(stderr, "error: +elf=<path> is required\n");
    return 2;
  }
  if (!options.strap_lows.empty() && options.load == gs::LoadPath::apb) {
    std::fprintf(stderr, "error: +strap_low needs +load=access, because the RUN command keeps the core released\n");
    return 2;
  }

  gs::Recorder recorder;
  if (!recorder.open(options.out)) {
    std::fprintf(stderr, "error: cannot write to %s\n", options.out.c_str());
    return 2;
  }
  gs::recorder = &recorder;
  recorder.axi_wait = options.axi_wait;
  gs::TimeTagTrace timetag;
  if (!timetag.open(options.out)) {
    std::fprintf(stderr, "error: cannot write to %s\n", options.out.c_str());
    return 2;
  }
  gs::timetag = &timetag;

  std::string error;
  std::vector<Upset> upsets;
  if (!options.inject.empty() && !read_upsets(options.inject, upsets, error)) {
    std::fprintf(stderr, "error: %s\n", error.c_str());
    return 2;
  }
  std::vector<ForkedRun> forked_runs;
  if (!options.fork_list.empty() && !read_fork_list(options.fork_list, forked_runs, error)) {
    std::fprintf(stderr, "error: %s\n", error.c_str());
    return 2;
  }
  std::vector<gs::ApbTransfer> apb_transfers;
  if (!options.apb.empty() && !gs::read_apb_schedule(options.apb, apb_transfers, error)) {
    std::fprintf(stderr, "error: %s\n", error.c_str());
    return 2;
  }

  // PROGRAM IMAGE
  gs::TestDevices devices;
  gs::AxiSlave slave(devices, fnv1a(options.seed + "/axi"), options.latency_min, options.latency_max);
  if (options.held_until != 0) slave.hold_write_response(options.held_write, options.held_until);
  std::vector<uint32_t> itcm(kTcmWords, 0);
  std::vector<uint32_t> dtcm(kTcmWords, 0);
  {
    std::vector<gs::Segment> segments;
    uint32_t entry = 0;
    if (!gs::load_elf(options.elf, segments, entry, error)) {
      std::fprintf(stderr, "error: %s\n", error.c_str());
      return 2;
    }
    for (const gs::Segment &segment : segments) {
      for (size_t i = 0; i < segment.bytes.size(); i++) {
        const uint32_t address = segment.address + static_cast<uint32_t>(i);
        const uint32_t byte = segment.bytes[i];
        if (address - kItcmBase < kTcmBytes) {
          itcm[(address - kItcmBase) / 4] |= byte << (8 * (address & 3u));
        } else if (address - kDtcmBase < kTcmBytes) {
          dtcm[(address - kDtcmBase) / 4] |= byte << (8 * (address & 3u));
        } else if (address - gs::kAxiMemoryBase < gs::kAxiMemorySize) {
          slave.memory()[address - gs::kAxiMemoryBase] = static_cast<uint8_t>(byte);
        } else {
          std::fprintf(stderr, "error: %s has bytes at 0x%08x, outside the ITCM, DTCM and AXI memory\n",
                       options.elf.c_str(), address);
          return 2;
        }
      }
    }
  }

  timetag.set_pps({options.pps_period, options.pps_phase, options.pps_jitter},
                  fnv1a(options.seed + "/pps"));
  std::stable_sort(options.pps_levels.begin(), options.pps_levels.end());
  auto scheduled_pps = [&](uint64_t cycle) {
    bool level = false;
    for (const auto &[edge, scheduled] : options.pps_levels)
      if (edge <= cycle) level = scheduled != 0;
    return level;
  };
  gs::ApbMaster apb(apb_transfers);
  gs::Loader loader(access, itcm, dtcm, options.load, gs::has_initialization());
  gs::ApbDump dump;
  if (options.apb_dump && !dump.open(options.out + "/apb_dump.log")) {
    std::fprintf(stderr, "error: cannot write %s/apb_dump.log\n", options.out.c_str());
    return 2;
  }

  // INITIAL INPUTS
  top->clk_i = 0;
  top->rst_ni = 0;
  top->boot_run_i = loader.boot_run();
  top->hart_id_i = 0;
  top->irq_i = 0;
  top->pps_i = scheduled_pps(0);
  top->s_apb_psel = 0;
  top->s_apb_penable = 0;
  top->s_apb_pwrite = 0;
  top->s_apb_paddr = 0;
  top->s_apb_pprot = 0;
  top->s_apb_pstrb = 0;
  top->s_apb_pwdata = 0;
  auto drive_axi = [&](const gs::AxiResponse &out) {
    top->m_axi_awready = out.awready;
    top->m_axi_wready = out.wready;
    top->m_axi_arready = out.arready;
    top->m_axi_bvalid = out.bvalid;
    top->m_axi_bresp = out.bresp;
    top->m_axi_bid = 0;
    top->m_axi_rvalid = out.rvalid;
    top->m_axi_rresp = out.rresp;
    top->m_axi_rdata = out.rdata;
    top->m_axi_rid = 0;
    top->m_axi_rlast = 1;
  };
  drive_axi(slave.outputs());
  top->eval();

  uint64_t cycle = 0;
  bool rst_level = false;
  bool strap_level = top->boot_run_i;
  uint64_t release_edge = kResetCycles;
  uint32_t irq_level = 0;
  std::vector<std::pair<uint64_t, unsigned>> irq_due;  // edge, line
  size_t next_upset = 0;
  struct VoteDefeat {
    std::string path;
    uint64_t edge;     // edge at which its checker must fire
    uint64_t errors;   // assertion failures before it
  };
  std::vector<VoteDefeat> vote_defeats;
  std::vector<std::vector<Upset>> waiting;                       // [*] upsets not yet placed
  std::map<std::string, std::vector<uint64_t>> group_words;      // last seen words of their arrays
  size_t next_fork = 0;
  unsigned children = 0;
  bool forked_child = false;
  bool pps_level = top->pps_i;
  std::string status = "timeout";
  unsigned fail_code = 0;

  recorder.event("reset level=0");
  if (pps_level) recorder.event("pps level=1");

  // CLOCK LOOP
  while (true) {
    gs::AxiRequest request{};
    request.awvalid = top->m_axi_awvalid;
    request.awaddr = top->m_axi_awaddr;
    request.wvalid = top->m_axi_wvalid;
    request.wdata = top->m_axi_wdata;
    request.wstrb = top->m_axi_wstrb;
    request.bready = top->m_axi_bready;
    request.arvalid = top->m_axi_arvalid;
    request.araddr = top->m_axi_araddr;
    request.rready = top->m_axi_rready;
    const gs::ApbSample apb_sample{static_cast<bool>(top->s_apb_pready), top->s_apb_prdata,
                                   static_cast<bool>(top->s_apb_pslverr)};
    const bool in_reset = !rst_level;

    cycle++;
    recorder.cycle = cycle;
    top->clk_i = 1;
    top->eval();
    timetag.edge(cycle, rst_level, pps_level, top->tt_o);

    // AXI SLAVE AND DEVICES
    if (in_reset) {
      slave.reset();
    } else {
      slave.step(cycle, request);
    }
    for (const gs::IrqRequest &irq : devices.take_irq_requests()) {
      if (!irq.set) {
        irq_due.erase(std::remove_if(irq_due.begin(), irq_due.end(),
                                     [&](const auto &due) { return due.second == irq.line; }),
                      irq_due.end());
        if (irq_level & (1u << irq.line)) recorder.event("irq line=%u level=0", irq.line);
        irq_level &= ~(1u << irq.line);
      } else {
        irq_due.push_back({slave.last_device_write_cycle + irq.delay, irq.line});
      }
    }
    for (auto due = irq_due.begin(); due != irq_due.end();) {
      if (due->first <= cycle) {
        if (!(irq_level & (1u << due->second))) recorder.event("irq line=%u level=1", due->second);
        irq_level |= 1u << due->second;
        due = irq_due.erase(due);
      } else {
        ++due;
      }
    }

    // PPS
    {
      const bool level = options.pps_levels.empty() ? timetag.pps_level(cycle) : scheduled_pps(cycle);
      if (level != pps_level) recorder.event("pps level=%u", level);
      pps_level = level;
    }

    // FORKED RUNS
    // The child takes over the model state of this cycle, so its run is the
    // fault-free run up to here with the same seed and build.
    while (!forked_child && next_fork < forked_runs.size() && forked_runs[next_fork].first_cycle() <= cycle) {
      ForkedRun &run = forked_runs[next_fork++];
      if (run.first_cycle() < cycle) continue;
      for (; children >= options.fork_jobs; children--) waitpid(-1, nullptr, 0);
      recorder.flush_files();
      timetag.flush();
      const long timetag_length = timetag.bytes();
      std::fflush(nullptr);
      const long commit_length = recorder.commit_bytes();
      const long event_length = recorder.event_bytes();
      const long tcm_length = file_length(options.out + "/tcm.log");
      const pid_t pid = fork();
      if (pid < 0) {
        recorder.fail("fork failed for %s", run.folder.c_str());
        continue;
      }
      if (pid > 0) {
        children++;
        continue;
      }
      forked_child = true;
      if (!recorder.continue_in(run.folder, commit_length, event_length) ||
          !timetag.continue_in(run.folder, timetag_length) ||
          (options.apb_dump && !dump.open(run.folder + "/apb_dump.log")) ||
          !continue_monitor_file(options.out, run.folder, "tcm.log", tcm_length) ||
          !std::freopen((run.folder + "/harness.out").c_str(), "w", stdout)) {
        std::_Exit(2);
      }
      upsets = run.upsets;
      next_upset = 0;
      options.strap_lows = run.strap_lows;
    }

    // VOTED REGISTER CHECKER
    // Two replicas of one bit flipped in one cycle defeat the vote on purpose.
    // The checker of that register must fire at the next edge and is then
    // switched off, while every other checker keeps stopping the run.
    for (auto defeat = vote_defeats.begin(); defeat != vote_defeats.end();) {
      if (defeat->edge != cycle) {
        ++defeat;
        continue;
      }
      unsigned bits = 0;
      uint8_t *valid = access.element(defeat->path + ".u_checker", "shadow_valid_q", -1, bits, error);
      if (context->errorCount() <= defeat->errors)
        recorder.fail("voted register checker of %s did not fire", defeat->path.c_str());
      else if (!valid)
        recorder.fail("voted register checker not reachable: %s", error.c_str());
      else {
        *valid = 0;
        recorder.event("checker path=%s fired=1", defeat->path.c_str());
      }
      defeat = vote_defeats.erase(defeat);
      context->errorLimit(context->errorCount() + 1 + vote_defeats.size());
    }

    // UPSETS
    // An array path with index [*] waits for the first element written at
    // or after its cycle, and is applied to that element right after the edge
    // that wrote it. A write is seen only as a changed word, so an entry
    // rewritten with its old contents is passed over. The journal entry that a
    // device load reserves is skipped too, because its return rewrites the
    // entry and would erase the upset.
    for (auto group = waiting.begin(); group != waiting.end();) {
      const std::string base = group->front().path.substr(0, group->front().path.size() - 3);
      int written = -1;
      for (unsigned index = 0; index < group_words[base].size(); index++) {
        const uint64_t now = access.read_word(base + "[" + std::to_string(index) + "]", error);
        if (now != group_words[base][index] && written < 0) written = static_cast<int>(index);
        group_words[base][index] = now;
      }
      if (written < 0 || recorder.last_devret_cycle == cycle || recorder.last_devload_cycle == cycle) {
        ++group;
        continue;
      }
      for (const Upset &upset : *group) {
        const std::string path = base + "[" + std::to_string(written) + "]";
        if (!access.flip(path, upset.replica, upset.bit, error))
          recorder.fail("upset not applied: %s", error.c_str());
        else
          recorder.event("inject path=%s replica=%c bit=%u", path.c_str(), upset.replica, upset.bit);
      }
      group = waiting.erase(group);
    }
    std::vector<Upset> flipped;
    while (next_upset < upsets.size() && upsets[next_upset].cycle <= cycle) {
      const Upset &upset = upsets[next_upset++];
      if (upset.cycle < cycle) continue;
      if (upset.path.size() > 3 && upset.path.compare(upset.path.size() - 3, 3, "[*]") == 0) {
        const std::string base = upset.path.substr(0, upset.path.size() - 3);
        if (!waiting.empty() && waiting.back().front().cycle == upset.cycle &&
            waiting.back().front().path == upset.path) {
          waiting.back().push_back(upset);
          continue;
        }
        const unsigned length = access.array_length(upset.path, error);
        if (length == 0) {
          recorder.fail("upset not applied: %s", error.c_str());
          continue;
        }
        group_words[base].resize(length);
        for (unsigned index = 0; index < length; index++)
          group_words[base][index] = access.read_word(base + "[" + std::to_string(index) + "]", error);
        waiting.push_back({upset});
        continue;
      }
      if (!access.flip(upset.path, upset.replica, upset.bit, error)) {
        recorder.fail("upset not applied: %s", error.c_str());
        continue;
      }
      recorder.event("inject path=%s replica=%c bit=%u", upset.path.c_str(), upset.replica, upset.bit);
      flipped.push_back(upset);
    }
    for (size_t first = 0; first < flipped.size(); first++) {
      for (size_t second = first + 1; second < flipped.size(); second++) {
        const Upset &one = flipped[first], &other = flipped[second];
        if (one.replica == '-' || one.path != other.path || one.bit != other.bit || one.replica == other.replica)
          continue;
        vote_defeats.push_back({one.path, cycle + 1, context->errorCount()});
        context->errorLimit(context->errorCount() + 1 + vote_defeats.size());
      }
    }

    // SYSTEM RESET
    const bool next_rst = cycle >= release_edge && !in_window(options.resets, cycle);
    if (next_rst != rst_level) recorder.event("reset level=%u", next_rst);
    if (!next_rst && rst_level) {
      recorder.rotate();
      devices.reset();
      irq_due.clear();
      for (unsigned line = 0; line < 32; line++)
        if (irq_level & (1u << line)) recorder.event("irq line=%u level=0", line);
      irq_level = 0;
    }
    rst_level = next_rst;

    // BOOT STRAP
    const bool next_strap = loader.boot_run() && !in_window(options.strap_lows, cycle);
    if (next_strap != strap_level) recorder.event("strap level=%u", next_strap);
    strap_level = next_strap;

    // TCM IMAGE AND APB
    if (!loader.step(cycle, top->rst_ni, rst_level, apb, recorder, error)) {
      std::fprintf(stderr, "error: TCM load: %s\n", error.c_str());
      return 2;
    }
    if (!dump.step(apb, recorder)) {
      status = "fail";
      break;
    }
    apb.step(cycle, !rst_level, apb_sample, *top, recorder);

    // END OF RUN
    if (devices.done() && options.apb_dump && options.apb_dump_at == 0 && !dump.started()) dump.start(apb, cycle);
    if (options.apb_dump_at != 0 && cycle >= options.apb_dump_at && !dump.started()) dump.start(apb, cycle);
    if (options.apb_dump_at != 0 && dump.finished()) {
      status = "dumped";
      break;
    }
    if (devices.done() && (!options.apb_dump || dump.finished())) {
      status = devices.passed() ? "pass" : "fail";
      fail_code = devices.fail_code();
      break;
    }
    if (cycle >= options.max_cycles) {
      recorder.fail("cycle watchdog expired after %llu cycles", static_cast<unsigned long long>(cycle));
      break;
    }
    if (context->gotFinish()) {
      recorder.fail("simulation finished without TOHOST ($finish or assertion)");
      status = "fail";
      break;
    }

    top->rst_ni = rst_level;
    top->boot_run_i = strap_level;
    top->irq_i = irq_level;
    top->pps_i = pps_level;
    drive_axi(slave.outputs());
    top->clk_i = 0;
    top->eval();
  }

  for (const std::vector<Upset> &group : waiting)
    recorder.fail("upset not applied: no word of %s written from cycle %llu on", group.front().path.c_str(),
                  static_cast<unsigned long long>(group.front().cycle));
  if (status == "pass" && !recorder.tohost_seen)
    recorder.fail("TOHOST written on AXI without a committed store to it in the commit trace");
  if (status == "fail") recorder.fail("TOHOST reports failure code %u", fail_code);
  recorder.event("stats cycles=%llu ckpt_stall=%llu", static_cast<unsigned long long>(recorder.active_cycles),
                 static_cast<unsigned long long>(recorder.ckpt_stall_cycles));
  recorder.event("end status=%s code=%u", status.c_str(), fail_code);
  recorder.close();
  timetag.close();
  top->final();

  if (!forked_child)
    for (; children > 0; children--) waitpid(-1, nullptr, 0);

  const bool passed = status == "pass" && recorder.failures == 0;
  std::printf("%s %s cycles=%llu commits=%llu checks_failed=%u\n", passed ? "PASS" : "FAIL",
              options.elf.c_str(), static_cast<unsigned long long>(cycle),
              static_cast<unsigned long long>(recorder.commits), recorder.failures);

  // A forked child must not run the destructors of the Verilator thread
  // pool, whose threads live only in the parent.
  if (forked_child) {
    std::fflush(stdout);
    std::_Exit(passed ? 0 : 1);
  }
  return passed ? 0 : 1;
}
