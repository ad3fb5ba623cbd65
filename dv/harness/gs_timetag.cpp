#include "gs_timetag.h"

#include <algorithm>
#include <random>
#include <sys/stat.h>

#include "gs_recorder.h"
#include "svdpi.h"

namespace gs {

TimeTagTrace *timetag = nullptr;

// HARNESS TRACE
static bool make_folders(const std::string &path) {
  for (size_t slash = path.find('/', 1);; slash = path.find('/', slash + 1)) {
    const std::string prefix = path.substr(0, slash);
    if (!prefix.empty()) mkdir(prefix.c_str(), 0777);
    if (slash == std::string::npos) break;
  }
  return true;
}

bool TimeTagTrace::open(const std::string &folder) {
  folder_ = folder;
  file_ = std::fopen((folder + "/tt.log").c_str(), "w");
  return file_ != nullptr;
}

void TimeTagTrace::close() {
  if (file_) std::fclose(file_);
  file_ = nullptr;
}

void TimeTagTrace::flush() {
  if (file_) std::fflush(file_);
}

long TimeTagTrace::bytes() const { return file_ ? std::ftell(file_) : 0; }

bool TimeTagTrace::continue_in(const std::string &folder, long length) {
  // The parent keeps the inherited stream, so it is dropped unflushed here.
  file_ = nullptr;
  make_folders(folder);
  std::FILE *source = std::fopen((folder_ + "/tt.log").c_str(), "r");
  std::FILE *target = std::fopen((folder + "/tt.log").c_str(), "w");
  bool ok = source && target;
  char buffer[16384];
  while (ok && length > 0) {
    const size_t chunk = std::fread(buffer, 1, std::min<long>(length, sizeof buffer), source);
    ok = chunk > 0 && std::fwrite(buffer, 1, chunk, target) == chunk;
    length -= static_cast<long>(chunk);
  }
  if (source) std::fclose(source);
  if (target) std::fclose(target);
  folder_ = folder;
  file_ = std::fopen((folder + "/tt.log").c_str(), "a");
  return ok && file_;
}

void TimeTagTrace::set_pps(const PpsSchedule &schedule, uint64_t stream_seed) {
  pps_ = schedule;
  random_ = stream_seed;
  pulse_ = 0;
  pulse_start_ = pulse_start(0);
}

// Pulses are 16 cycles long. With jitter, each start moves from its nominal
// place by a uniform draw seeded from the run's pps stream and the pulse number.
uint64_t TimeTagTrace::pulse_start(uint64_t pulse) const {
  const uint64_t nominal = pps_.phase + pulse * pps_.period;
  if (pps_.jitter == 0) return nominal;
  std::mt19937_64 draw(random_ ^ (pulse * 0x9E3779B97F4A7C15ull));
  const uint64_t offset = draw() % (2 * pps_.jitter + 1);
  return nominal + offset < pps_.jitter ? 0 : nominal + offset - pps_.jitter;
}

bool TimeTagTrace::pps_level(uint64_t cycle) {
  constexpr uint64_t kWidth = 16;
  if (pps_.period == 0) return false;
  while (cycle >= pulse_start_ + kWidth) pulse_start_ = std::max(pulse_start(++pulse_), pulse_start_ + kWidth + 1);
  return cycle >= pulse_start_;
}

void TimeTagTrace::device_access(bool write, uint32_t offset, uint32_t data, uint32_t strobe) {
  accesses_.push_back({write, offset, data, strobe});
}

// A change is written once the edge after it is known, so the lines follow
// the tt events of the port monitor, which skip changes next to a reset.
void TimeTagTrace::edge(uint64_t cycle, bool rst_level, bool pps_level, uint8_t tt) {
  model.drive_reset(rst_level);
  model.drive_pps(pps_level);
  for (const Access &access : accesses_) model.access(access.write, access.offset, access.data, access.strobe);
  accesses_.clear();
  model.advance();
  if (model.cycle != cycle && recorder) recorder->fail("time-tag trace out of step with the clock");

  if (rst_level && last_rst_ && tt_valid_ && tt_last_ != tt_before_ && file_)
    for (unsigned channel = 0; channel < kTtChannels; channel++)
      if (((tt_last_ ^ tt_before_) >> channel) & 1u)
        std::fprintf(file_, "%llu %u %u 0x%016llx\n", static_cast<unsigned long long>(cycle - 1), channel,
                     (tt_last_ >> channel) & 1u, static_cast<unsigned long long>(tb_last_));
  tt_valid_ = true;
  last_rst_ = rst_level;
  tt_before_ = tt_last_;
  tt_last_ = tt;
  tb_last_ = model.timebase();
}

}  // namespace gs

// MONITOR INTERFACE
// One line per accepted access at the edge that closes its cycle, and one
// per response, so the model pairs them and checks the response cycle.
extern "C" void gs_record_ldev(unsigned int write, unsigned int offset, unsigned int data, unsigned int strobe) {
  if (gs::recorder)
    gs::recorder->event("ldev write=%u offset=0x%03x data=0x%08x strb=0x%x", write, offset, data, strobe);
  if (gs::timetag) gs::timetag->device_access(write, offset, data, strobe);
}

extern "C" void gs_record_ldev_rsp(unsigned int data, unsigned int error) {
  if (gs::recorder) gs::recorder->event("ldevrsp data=0x%08x err=%u", data, error);
}

// The monitor samples the cycle before the edge, which the trace model
// still holds until the harness advances it.
extern "C" void gs_check_timebase(unsigned long long value) {
  if (!gs::timetag || !gs::recorder) return;
  const uint64_t expected = gs::timetag->model.timebase();
  if (value != expected && gs::timetag->timebase_failures++ < 4)
    gs::recorder->fail("timebase 0x%016llx in cycle %llu, expected 0x%016llx", value,
                       static_cast<unsigned long long>(gs::timetag->model.cycle),
                       static_cast<unsigned long long>(expected));
}
