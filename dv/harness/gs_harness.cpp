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

#include <sys/wait.h>
#include <unistd.h>

#include "Vgs_subsystem.h"
#include "verilated.h"

#include "gs_access.h"
#include "gs_axi_slave.h"
#include "gs_elf.h"
#include "gs_recorder.h"
#include "gs_secded.h"
#include "gs_test_devices.h"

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
  std::vector<std::pair<uint64_t, uint64_t>> resets;  // edge, length
  std::string apb;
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

// One upset run forked from the fault-free run at its first upset.
struct ForkedRun {
  std::string folder;
  std::vector<Upset> upsets;
};

struct ApbTransfer {
  uint64_t cycle;  // earliest edge after which it starts
  bool write;
  uint32_t address;
  uint32_t data;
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
      unsigned long long period = 0, phase = 0;
      if (std::sscanf(value.c_str(), "%llu:%llu", &period, &phase) != 2) return false;
      options.pps_period = period;
      options.pps_phase = phase;
    } else if (starts_with(arg, "+reset_at=", value)) {
      std::stringstream list(value);
      std::string item;
      while (std::getline(list, item, ',')) {
        unsigned long long edge = 0, length = 0;
        if (std::sscanf(item.c_str(), "%llu:%llu", &edge, &length) != 2 || length == 0) return false;
        options.resets.push_back({edge, length});
      }
    } else if (starts_with(arg, "+apb=", value)) {
      options.apb = value;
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

// One run a line: <folder> followed by <cycle> <path> <replica> <bit> groups.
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
    Upset upset;
    std::string replica;
    while (fields >> upset.cycle >> upset.path >> replica >> upset.bit) {
      upset.replica = replica.empty() ? '-' : replica[0];
      run.upsets.push_back(upset);
    }
    if (run.upsets.empty()) {
      error = path + ": run " + run.folder + " has no upset";
      return false;
    }
    std::stable_sort(run.upsets.begin(), run.upsets.end(),
                     [](const Upset &a, const Upset &b) { return a.cycle < b.cycle; });
    runs.push_back(std::move(run));
  }
  std::stable_sort(runs.begin(), runs.end(), [](const ForkedRun &a, const ForkedRun &b) {
    return a.upsets.front().cycle < b.upsets.front().cycle;
  });
  return true;
}

bool read_apb(const std::string &path, std::vector<ApbTransfer> &transfers, std::string &error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::string line;
  while (std::getline(file, line)) {
    line = line.substr(0, line.find('#'));
    std::istringstream fields(line);
    ApbTransfer transfer{};
    std::string kind;
    if (!(fields >> transfer.cycle >> kind)) continue;
    std::string address, data = "0";
    fields >> address >> data;
    transfer.write = kind == "write";
    transfer.address = static_cast<uint32_t>(std::strtoul(address.c_str(), nullptr, 0));
    transfer.data = static_cast<uint32_t>(std::strtoul(data.c_str(), nullptr, 0));
    transfers.push_back(transfer);
  }
  return true;
}

// APB4 master, one transfer at a time, with a bound on the wait for pready.
class ApbMaster {
 public:
  static constexpr unsigned kTimeout = 256;

  explicit ApbMaster(std::vector<ApbTransfer> transfers) : transfers_(std::move(transfers)) {}

  // Called after each edge with pready and prdata sampled at that edge.
  void step(uint64_t cycle, bool in_reset, Vgs_subsystem &top, gs::Recorder &recorder) {
    const bool pready = top.s_apb_pready;
    if (phase_ == Phase::access && pready) {
      recorder.event("apb write=%u addr=0x%05x data=0x%08x slverr=%u", current_.write, current_.address,
                     current_.write ? current_.data : static_cast<uint32_t>(top.s_apb_prdata),
                     static_cast<unsigned>(top.s_apb_pslverr));
      phase_ = Phase::idle;
    } else if (phase_ == Phase::access && cycle - started_ > kTimeout) {
      recorder.fail("APB transfer to 0x%05x got no pready within %u cycles", current_.address, kTimeout);
      phase_ = Phase::idle;
    } else if (phase_ == Phase::setup) {
      phase_ = Phase::access;
    }
    if (phase_ == Phase::idle && !in_reset && next_ < transfers_.size() && transfers_[next_].cycle <= cycle) {
      current_ = transfers_[next_++];
      phase_ = Phase::setup;
      started_ = cycle;
    }
    top.s_apb_psel = phase_ != Phase::idle;
    top.s_apb_penable = phase_ == Phase::access;
    top.s_apb_pwrite = current_.write;
    top.s_apb_paddr = current_.address;
    top.s_apb_pwdata = current_.data;
    top.s_apb_pstrb = current_.write ? 0xF : 0x0;
    top.s_apb_pprot = 0;
  }

  bool busy() const { return phase_ != Phase::idle || next_ < transfers_.size(); }

 private:
  enum class Phase { idle, setup, access };
  std::vector<ApbTransfer> transfers_;
  size_t next_ = 0;
  Phase phase_ = Phase::idle;
  ApbTransfer current_{};
  uint64_t started_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  Options options;
  if (!parse_options(argc, argv, options)) {
    std::fprintf(stderr, "usage: gs_harness +elf=<path> [+seed=<name>] [+max_cycles=<n>] [+out=<dir>] "
                         "[+axi_latency=<min>:<max>] [+inject=<file>] [+pps=<period>:<phase>] "
                         "[+reset_at=<edge>:<length>,...] [+apb=<file>] [+fork_list=<file>] [+fork_jobs=<n>] [+list_tmr]\n");
    return 2;
  }

  // MODEL WITH RANDOM INITIAL STATE
  const uint64_t seed = fnv1a(options.seed);
  auto context = std::make_unique<VerilatedContext>();
  context->threads(1);
  context->randReset(2);
  context->randSeed(static_cast<int>((seed & 0x7FFFFFFFu) | 1u));
  context->commandArgs(argc, argv);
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

  gs::Recorder recorder;
  if (!recorder.open(options.out)) {
    std::fprintf(stderr, "error: cannot write to %s\n", options.out.c_str());
    return 2;
  }
  gs::recorder = &recorder;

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
  std::vector<ApbTransfer> apb_transfers;
  if (!options.apb.empty() && !read_apb(options.apb, apb_transfers, error)) {
    std::fprintf(stderr, "error: %s\n", error.c_str());
    return 2;
  }

  // PROGRAM IMAGE
  gs::TestDevices devices;
  gs::AxiSlave slave(devices, fnv1a(options.seed + "/axi"), options.latency_min, options.latency_max);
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

  std::mt19937_64 pps_random(fnv1a(options.seed + "/pps"));
  ApbMaster apb(apb_transfers);

  // INITIAL INPUTS
  top->clk_i = 0;
  top->rst_ni = 0;
  top->boot_run_i = 1;
  top->hart_id_i = 0;
  top->irq_i = 0;
  top->pps_i = 0;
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
  uint64_t release_edge = kResetCycles;
  uint32_t irq_level = 0;
  std::vector<std::pair<uint64_t, unsigned>> irq_due;  // edge, line
  size_t next_upset = 0;
  std::vector<std::vector<Upset>> waiting;                       // [*] upsets not yet placed
  std::map<std::string, std::vector<uint64_t>> group_words;      // last seen words of their arrays
  size_t next_fork = 0;
  unsigned children = 0;
  bool forked_child = false;
  bool pps_level = false;
  bool tcm_loaded = false;
  std::string status = "timeout";
  unsigned fail_code = 0;

  recorder.event("reset level=0");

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
    const bool in_reset = !rst_level;

    cycle++;
    recorder.cycle = cycle;
    top->clk_i = 1;
    top->eval();

    // TCM IMAGE WHILE IN RESET
    if (!tcm_loaded) {
      for (uint32_t word = 0; word < kTcmWords; word++) {
        if (!access.write_tcm(true, word, gs::secded_encode32(itcm[word]), error) ||
            !access.write_tcm(false, word, gs::secded_encode32(dtcm[word]), error)) {
          std::fprintf(stderr, "error: TCM load: %s\n", error.c_str());
          return 2;
        }
      }
      tcm_loaded = true;
    }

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
    if (options.pps_period != 0) {
      const bool level = cycle >= options.pps_phase && (cycle - options.pps_phase) % options.pps_period < 16;
      if (level != pps_level) recorder.event("pps level=%u", level);
      pps_level = level;
    }

    // FORKED UPSET RUNS
    // The child takes over the model state of this cycle, so its run is the
    // fault-free run up to here with the same seed and build.
    while (!forked_child && next_fork < forked_runs.size() &&
           forked_runs[next_fork].upsets.front().cycle <= cycle) {
      ForkedRun &run = forked_runs[next_fork++];
      if (run.upsets.front().cycle < cycle) continue;
      for (; children >= options.fork_jobs; children--) waitpid(-1, nullptr, 0);
      recorder.flush_files();
      std::fflush(stdout);
      std::fflush(stderr);
      const long commit_length = recorder.commit_bytes();
      const long event_length = recorder.event_bytes();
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
          !std::freopen((run.folder + "/harness.out").c_str(), "w", stdout)) {
        std::_Exit(2);
      }
      upsets = run.upsets;
      next_upset = 0;
    }

    // UPSETS
    // An array path with index [*] waits for the first element written at
    // or after its cycle, outside a device load return, and is applied to
    // that element right after the edge that wrote it.
    for (auto group = waiting.begin(); group != waiting.end();) {
      const std::string base = group->front().path.substr(0, group->front().path.size() - 3);
      int written = -1;
      for (unsigned index = 0; index < group_words[base].size(); index++) {
        const uint64_t now = access.read_word(base + "[" + std::to_string(index) + "]", error);
        if (now != group_words[base][index] && written < 0) written = static_cast<int>(index);
        group_words[base][index] = now;
      }
      if (written < 0 || recorder.last_devret_cycle == cycle) {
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
    }

    // SYSTEM RESET
    bool next_rst = cycle >= release_edge;
    for (const auto &[edge, length] : options.resets)
      if (cycle >= edge && cycle < edge + length) next_rst = false;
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

    apb.step(cycle, !rst_level, *top, recorder);

    // END OF RUN
    if (devices.done()) {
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
    top->irq_i = irq_level;
    top->pps_i = pps_level;
    drive_axi(slave.outputs());
    top->clk_i = 0;
    top->eval();
  }

  if (status == "pass" && !recorder.tohost_seen)
    recorder.fail("TOHOST written on AXI without a committed store to it in the commit trace");
  if (status == "fail") recorder.fail("TOHOST reports failure code %u", fail_code);
  recorder.event("stats cycles=%llu ckpt_stall=%llu", static_cast<unsigned long long>(recorder.active_cycles),
                 static_cast<unsigned long long>(recorder.ckpt_stall_cycles));
  recorder.event("end status=%s code=%u", status.c_str(), fail_code);
  recorder.close();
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
