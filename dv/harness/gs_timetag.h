#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

namespace gs {

// REGISTER OFFSETS
constexpr uint32_t kTbTimeLo = 0x000;
constexpr uint32_t kTbTimeHi = 0x004;
constexpr uint32_t kTbStepLo = 0x008;
constexpr uint32_t kTbStepHi = 0x00C;
constexpr uint32_t kTbStepCtrl = 0x010;
constexpr uint32_t kTbPpsCount = 0x014;
constexpr uint32_t kTbPpsCaptureLo = 0x018;
constexpr uint32_t kTbPpsCaptureHi = 0x01C;
constexpr uint32_t kTbMtimeLo = 0x020;
constexpr uint32_t kTbMtimeHi = 0x024;
constexpr uint32_t kTbMtimecmpLo = 0x028;
constexpr uint32_t kTbMtimecmpHi = 0x02C;
constexpr uint32_t kTbTtLevel = 0x030;
constexpr uint32_t kTbTtFill = 0x034;
constexpr uint32_t kTbTtFlags = 0x038;
constexpr uint32_t kTbTtTimeLo = 0x040;
constexpr uint32_t kTbTtTimeHi = 0x044;
constexpr uint32_t kTbTtPush = 0x060;  // channel c at + 4c
constexpr unsigned kTtChannels = 8;
constexpr unsigned kTtDepth = 4;

struct TimebaseResponse {
  uint32_t data = 0;
  bool error = false;
};

struct TimeTagFire {
  uint64_t cycle;     // first cycle in which tt_o shows the level
  unsigned channel;
  unsigned level;
  uint64_t time;      // programmed time of the entry
  uint64_t timebase;  // TB in the fire cycle
  bool late;
};

struct PhaseStep {
  uint64_t edge_cycle;  // synchronized PPS edge cycle e, the step value is held from e + 1
  uint64_t value;
};

// Cycle model of the timebase unit as its specification states it. The
// caller gives the inputs of the current cycle n (rst_ni, pps_i, at most
// one accepted device access), then calls advance() to reach cycle n + 1.
class TimebaseModel {
 public:
  void drive_reset(bool level) { rst_level_ = level; }
  void drive_pps(bool level) { pps_level_ = level; }
  TimebaseResponse access(bool write, uint32_t offset, uint32_t data, uint32_t strobe);
  void advance();

  static bool access_error(bool write, uint32_t offset, uint32_t strobe);

  uint64_t cycle = 0;
  uint64_t timebase() const { return tb_; }
  uint64_t mtime() const { return mtime_; }
  uint64_t mtimecmp() const { return mtimecmp_; }
  bool timer_irq() const { return timer_irq_; }
  uint8_t levels() const { return level_; }
  unsigned fill(unsigned channel) const { return static_cast<unsigned>(queue_[channel].size()); }
  uint32_t flags() const { return late_ | static_cast<uint32_t>(overflow_) << 8; }
  bool armed() const { return armed_; }

  std::vector<TimeTagFire> fired;
  std::vector<uint64_t> pps_edges;  // edge cycles e
  std::vector<PhaseStep> steps;
  std::vector<uint64_t> overflows;  // cycles of dropped pushes

 private:
  struct Entry {
    uint64_t time;
    unsigned level;
    uint64_t eligible;
  };

  void reset_state();

  bool rst_level_ = false;
  bool pps_level_ = false;
  bool pps_sample_ = false;  // pps_i at the last edge, in reset too
  std::vector<uint64_t> edge_due_;

  uint64_t tb_ = 0, mtime_ = 0, mtimecmp_ = ~uint64_t{0};
  uint64_t step_ = 0, capture_ = 0, tt_time_ = 0;
  bool armed_ = false;
  uint32_t pps_count_ = 0;
  bool timer_irq_ = false;
  uint8_t level_ = 0, late_ = 0, overflow_ = 0;
  std::array<std::deque<Entry>, kTtChannels> queue_;

  // Write of the current cycle, applied at the next edge
  bool pending_ = false;
  uint32_t pending_offset_ = 0, pending_data_ = 0;
};

// Harness side: PPS schedule, local device accesses from the monitor and the
// time-tag trace tt.log.
struct PpsSchedule {
  uint64_t period = 0;
  uint64_t phase = 0;
  uint64_t jitter = 0;  // each pulse starts up to this many cycles early or late
};

class TimeTagTrace {
 public:
  bool open(const std::string &folder);
  void close();
  void flush();
  long bytes() const;
  bool continue_in(const std::string &folder, long length);

  void set_pps(const PpsSchedule &schedule, uint64_t stream_seed);
  bool pps_level(uint64_t cycle);  // level driven after edge cycle

  // Called after every rising edge with the inputs driven for the cycle that
  // edge closed, then with tt_o as it is after the edge.
  void edge(uint64_t cycle, bool rst_level, bool pps_level, uint8_t tt);

  // From the monitor, an access accepted in the cycle before the current edge
  void device_access(bool write, uint32_t offset, uint32_t data, uint32_t strobe);

  TimebaseModel model;
  unsigned timebase_failures = 0;

 private:
  std::FILE *file_ = nullptr;
  std::string folder_;
  PpsSchedule pps_;
  uint64_t pulse_start(uint64_t pulse) const;

  uint64_t random_ = 0;
  uint64_t pulse_ = 0;
  uint64_t pulse_start_ = 0;
  uint8_t tt_last_ = 0, tt_before_ = 0;  // tt_o in the last two cycles
  uint64_t tb_last_ = 0;
  bool last_rst_ = false;
  bool tt_valid_ = false;
  struct Access {
    bool write;
    uint32_t offset, data, strobe;
  };
  std::vector<Access> accesses_;
};

extern TimeTagTrace *timetag;

}  // namespace gs
