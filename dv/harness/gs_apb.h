#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

class Vgs_subsystem;

namespace gs {

class Recorder;

// Safety manager register offsets, as in the software register header
constexpr uint32_t kSmId = 0x00000;
constexpr uint32_t kSmStatus = 0x00004;
constexpr uint32_t kSmCommand = 0x00008;
constexpr uint32_t kSmFatalCause = 0x0000C;
constexpr uint32_t kSmLogCount = 0x00040;
constexpr uint32_t kSmLogLost = 0x00044;
constexpr uint32_t kSmLogPop = 0x00048;
constexpr uint32_t kSmLogInfo = 0x00050;
constexpr uint32_t kSmLogAddr = 0x00054;
constexpr uint32_t kSmLogStampLo = 0x00058;
constexpr uint32_t kSmLogStampHi = 0x0005C;
constexpr uint32_t kSmCounters = 0x00100;
constexpr uint32_t kSmItcmWindow = 0x40000;
constexpr uint32_t kSmDtcmWindow = 0x50000;
constexpr uint32_t kSmCommandKey = 0xA5C3;
constexpr uint32_t kSmCmdRun = 1;
constexpr uint32_t kSmStatusInit = 1u << 2;
constexpr unsigned kSmUnits = 9;
constexpr unsigned kSmClasses = 4;
constexpr uint8_t kApbStrobeWord = 0xF;

enum class ApbOwner { schedule, loader, dump };

struct ApbTransfer {
  uint64_t cycle = 0;  // earliest edge after which it starts
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  ApbOwner owner = ApbOwner::schedule;
  uint8_t strb = kApbStrobeWord;  // driven on writes, pstrb is zero on reads
};

// Slave outputs in the cycle before an edge, read before the edge is evaluated
struct ApbSample {
  bool pready = false;
  uint32_t prdata = 0;
  bool pslverr = false;
};

struct ApbResult {
  ApbTransfer transfer;
  uint64_t cycle = 0;  // edge that sampled pready
  uint32_t rdata = 0;
  bool slverr = false;
};

bool read_apb_schedule(const std::string &path, std::vector<ApbTransfer> &transfers, std::string &error);

// APB4 master, one transfer at a time. A due schedule line goes ahead of
// the loader and dump queue, so a test can place a transfer on an exact edge.
class ApbMaster {
 public:
  static constexpr unsigned kTimeout = 256;

  explicit ApbMaster(std::vector<ApbTransfer> schedule);

  void queue(const ApbTransfer &transfer) { queued_.push_back(transfer); }

  // Called after each edge with the slave outputs sampled at that edge.
  // in_reset is true when rst_ni is driven low after this edge. A system
  // reset empties the loader and dump queue, and the wait for pready does
  // not count the cycles in reset.
  void step(uint64_t cycle, bool in_reset, const ApbSample &sample, Vgs_subsystem &top, Recorder &recorder);

  // Transfers completed at the last step
  const std::vector<ApbResult> &results() const { return results_; }

 private:
  enum class Phase { idle, setup, access };
  std::vector<ApbTransfer> schedule_;
  size_t next_ = 0;
  std::deque<ApbTransfer> queued_;
  std::vector<ApbResult> results_;
  Phase phase_ = Phase::idle;
  ApbTransfer current_{};
  uint64_t started_ = 0;
  uint64_t reset_cycles_ = 0;
};

// End-of-run read of STATUS, FATAL_CAUSE, every counter and LOG_LOST, then
// the log drained entry by entry, into apb_dump.log.
class ApbDump {
 public:
  static constexpr unsigned kMaxRounds = 64;

  bool open(const std::string &path);
  void start(ApbMaster &master, uint64_t cycle);
  bool started() const { return started_; }
  bool finished() const { return finished_; }

  // Returns false when the dump cannot go on (error response, log not draining).
  bool step(ApbMaster &master, Recorder &recorder);

 private:
  void read(ApbMaster &master, uint32_t address);
  void write_line(const ApbResult &result, const std::string &name);

  std::FILE *file_ = nullptr;
  bool started_ = false;
  bool finished_ = false;
  unsigned outstanding_ = 0;
  unsigned rounds_ = 0;
  unsigned entry_ = 0;
  bool draining_ = false;
};

}  // namespace gs
