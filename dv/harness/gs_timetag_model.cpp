#include <algorithm>

#include "gs_timetag.h"

namespace gs {

// TIMEBASE MODEL
bool TimebaseModel::access_error(bool write, uint32_t offset, uint32_t strobe) {
  if (strobe != 0xF) return true;
  switch (offset) {
    case kTbTimeLo:
    case kTbTimeHi:
    case kTbPpsCount:
    case kTbPpsCaptureLo:
    case kTbPpsCaptureHi:
    case kTbMtimeLo:
    case kTbMtimeHi:
    case kTbTtLevel:
    case kTbTtFill:
      return write;
    case kTbStepLo:
    case kTbStepHi:
    case kTbStepCtrl:
    case kTbMtimecmpLo:
    case kTbMtimecmpHi:
    case kTbTtFlags:
    case kTbTtTimeLo:
    case kTbTtTimeHi:
      return false;
    default:
      return !(offset >= kTbTtPush && offset < kTbTtPush + 4 * kTtChannels && (offset & 3u) == 0);
  }
}

TimebaseResponse TimebaseModel::access(bool write, uint32_t offset, uint32_t data, uint32_t strobe) {
  TimebaseResponse response;
  response.error = access_error(write, offset, strobe);
  if (response.error) return response;
  if (write) {
    pending_ = true;
    pending_offset_ = offset;
    pending_data_ = data;
    return response;
  }
  uint32_t fill = 0;
  for (unsigned channel = 0; channel < kTtChannels; channel++)
    fill |= static_cast<uint32_t>(queue_[channel].size()) << (4 * channel);
  switch (offset) {
    case kTbTimeLo: response.data = static_cast<uint32_t>(tb_); break;
    case kTbTimeHi: response.data = static_cast<uint32_t>(tb_ >> 32); break;
    case kTbStepLo: response.data = static_cast<uint32_t>(step_); break;
    case kTbStepHi: response.data = static_cast<uint32_t>(step_ >> 32); break;
    case kTbStepCtrl: response.data = armed_; break;
    case kTbPpsCount: response.data = pps_count_; break;
    case kTbPpsCaptureLo: response.data = static_cast<uint32_t>(capture_); break;
    case kTbPpsCaptureHi: response.data = static_cast<uint32_t>(capture_ >> 32); break;
    case kTbMtimeLo: response.data = static_cast<uint32_t>(mtime_); break;
    case kTbMtimeHi: response.data = static_cast<uint32_t>(mtime_ >> 32); break;
    case kTbMtimecmpLo: response.data = static_cast<uint32_t>(mtimecmp_); break;
    case kTbMtimecmpHi: response.data = static_cast<uint32_t>(mtimecmp_ >> 32); break;
    case kTbTtLevel: response.data = level_; break;
    case kTbTtFill: response.data = fill; break;
    case kTbTtFlags: response.data = flags(); break;
    case kTbTtTimeLo: response.data = static_cast<uint32_t>(tt_time_); break;
    case kTbTtTimeHi: response.data = static_cast<uint32_t>(tt_time_ >> 32); break;
    default: response.data = 0; break;  // TT_PUSH reads zero
  }
  return response;
}

void TimebaseModel::reset_state() {
  tb_ = mtime_ = 0;
  mtimecmp_ = ~uint64_t{0};
  step_ = capture_ = tt_time_ = 0;
  armed_ = false;
  pps_count_ = 0;
  timer_irq_ = false;
  level_ = late_ = overflow_ = 0;
  for (auto &queue : queue_) queue.clear();
  edge_due_.clear();
  pending_ = false;
}

void TimebaseModel::advance() {
  const uint64_t now = cycle++;
  // The synchronizer samples pps_i in reset too, so a level that is high
  // across the release is no edge.
  if (!rst_level_) {
    reset_state();
    pps_sample_ = pps_level_;
    return;
  }

  // PPS EDGE DETECT
  // pps_i sampled high at edge k after a low sample gives the edge cycle k + 1.
  if (pps_level_ && !pps_sample_) edge_due_.push_back(cycle + 1);
  pps_sample_ = pps_level_;
  const bool pps_edge = std::find(edge_due_.begin(), edge_due_.end(), now) != edge_due_.end();
  if (pps_edge) edge_due_.erase(std::find(edge_due_.begin(), edge_due_.end(), now));

  // TIMEBASE AND STEP
  uint64_t tb_next = tb_ + 1;
  bool armed_next = armed_;
  if (pps_edge) {
    pps_edges.push_back(now);
    capture_ = tb_;
    pps_count_++;
    if (armed_) {
      tb_next = step_;
      armed_next = false;
      steps.push_back({now, step_});
    }
  }

  // TIMER
  timer_irq_ = mtime_ >= mtimecmp_;
  mtime_++;

  // WRITE OF THIS CYCLE
  uint8_t clear = 0, clear_overflow = 0, overflow_set = 0;
  const uint64_t push_time = tt_time_;
  int push_channel = -1;
  unsigned push_level = 0;
  if (pending_) {
    const uint32_t data = pending_data_;
    auto low = [&](uint64_t &value) { value = (value & 0xFFFFFFFF00000000ull) | data; };
    auto high = [&](uint64_t &value) { value = (value & 0xFFFFFFFFull) | static_cast<uint64_t>(data) << 32; };
    switch (pending_offset_) {
      case kTbStepLo: low(step_); break;
      case kTbStepHi: high(step_); break;
      case kTbStepCtrl: armed_next = data & 1u; break;
      case kTbMtimecmpLo: low(mtimecmp_); break;
      case kTbMtimecmpHi: high(mtimecmp_); break;
      case kTbTtFlags:
        clear = static_cast<uint8_t>(data);
        clear_overflow = static_cast<uint8_t>(data >> 8);
        break;
      case kTbTtTimeLo: low(tt_time_); break;
      case kTbTtTimeHi: high(tt_time_); break;
      default:
        push_channel = static_cast<int>((pending_offset_ - kTbTtPush) / 4);
        push_level = data & 1u;
        break;
    }
  }
  pending_ = false;

  // A push to a queue that holds four entries in its cycle is dropped.
  if (push_channel >= 0 && queue_[push_channel].size() >= kTtDepth) {
    overflow_set = static_cast<uint8_t>(1u << push_channel);
    overflows.push_back(now);
    push_channel = -1;
  }

  // FIRE
  uint8_t late_set = 0;
  for (unsigned channel = 0; channel < kTtChannels; channel++) {
    auto &queue = queue_[channel];
    if (queue.empty()) continue;
    const Entry head = queue.front();
    if (head.eligible > cycle || head.time > tb_next) continue;
    const bool late = head.time < tb_next;
    fired.push_back({cycle, channel, head.level, head.time, tb_next, late});
    level_ = static_cast<uint8_t>((level_ & ~(1u << channel)) | head.level << channel);
    if (late) late_set |= static_cast<uint8_t>(1u << channel);
    queue.pop_front();
    if (!queue.empty()) queue.front().eligible = std::max(queue.front().eligible, cycle + 1);
  }
  if (push_channel >= 0) queue_[push_channel].push_back({push_time, push_level, now + 2});

  late_ = static_cast<uint8_t>((late_ & ~clear) | late_set);
  overflow_ = static_cast<uint8_t>((overflow_ & ~clear_overflow) | overflow_set);
  armed_ = armed_next;
  tb_ = tb_next;
}

}  // namespace gs
