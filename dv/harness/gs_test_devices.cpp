#include "gs_test_devices.h"

#include <cstdio>

namespace gs {

Resp TestDevices::decode(uint32_t address) {
  if (address >= kSlverrBase && address <= kSlverrLast) return Resp::slverr;
  if ((address & ~3u) >= kTohost && (address & ~3u) <= kAccessCount) return Resp::okay;
  return Resp::decerr;
}

static uint32_t lane_mask(uint8_t strobe) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; lane++)
    if (strobe & (1u << lane)) mask |= 0xFFu << (8 * lane);
  return mask;
}

Resp TestDevices::write(uint32_t address, uint32_t data, uint8_t strobe) {
  const Resp resp = decode(address);
  const uint32_t count_before = access_count_;
  access_count_ = count_before + 1;
  if (resp != Resp::okay) return resp;

  const uint32_t mask = lane_mask(strobe);
  const uint32_t value = data & mask;
  switch (address & ~3u) {
    case kTohost:
      if (value & 1u) {
        done_ = true;
        fail_code_ = value >> 1;
      }
      break;
    case kConsole:
      for (int lane = 0; lane < 4; lane++) {
        if (!(strobe & (1u << lane))) continue;
        const char byte = static_cast<char>(value >> (8 * lane));
        console_.push_back(byte);
        if (echo_console) {
          std::fputc(byte, stdout);
          if (byte == '\n') std::fflush(stdout);
        }
      }
      break;
    case kIrqSet:
      irq_requests_.push_back({true, value & 31u, (value >> 8) & 0xFFFFFFu});
      break;
    case kIrqClear:
      irq_requests_.push_back({false, value & 31u, 0});
      break;
    case kFifo:
      fifo_pushed_.push_back(value);
      break;
    case kScratch:
      scratch_ = (scratch_ & ~mask) | value;
      break;
    default:
      break;  // ACCESS_COUNT ignores writes
  }
  return Resp::okay;
}

Resp TestDevices::read(uint32_t address, uint32_t &data) {
  const Resp resp = decode(address);
  const uint32_t count_before = access_count_;
  access_count_ = count_before + 1;
  data = 0;
  if (resp != Resp::okay) return resp;

  switch (address & ~3u) {
    case kFifo:
      if (!fifo_pushed_.empty()) {
        data = fifo_pushed_.front();
        fifo_pushed_.pop_front();
      } else {
        data = fifo_next_;
        fifo_next_ += kFifoStep;
      }
      break;
    case kScratch:
      data = scratch_;
      break;
    case kAccessCount:
      data = count_before;
      break;
    default:
      break;  // write-only registers read as zero
  }
  return Resp::okay;
}

bool TestDevices::store_bytes(uint32_t address, size_t length, const uint8_t *bytes) {
  const unsigned offset = address & 3u;
  if (length == 0 || offset + length > 4) return false;
  uint32_t data = 0;
  uint8_t strobe = 0;
  for (size_t i = 0; i < length; i++) {
    data |= static_cast<uint32_t>(bytes[i]) << (8 * (offset + i));
    strobe |= 1u << (offset + i);
  }
  return write(address, data, strobe) == Resp::okay;
}

bool TestDevices::load_bytes(uint32_t address, size_t length, uint8_t *bytes) {
  const unsigned offset = address & 3u;
  if (length == 0 || offset + length > 4) return false;
  uint32_t data = 0;
  const Resp resp = read(address, data);
  for (size_t i = 0; i < length; i++) bytes[i] = static_cast<uint8_t>(data >> (8 * (offset + i)));
  return resp == Resp::okay;
}

void TestDevices::reset() {
  access_count_ = 0;
  scratch_ = 0;
  fifo_next_ = kFifoFirst;
  fifo_pushed_.clear();
  irq_requests_.clear();
}

std::vector<IrqRequest> TestDevices::take_irq_requests() {
  std::vector<IrqRequest> requests;
  requests.swap(irq_requests_);
  return requests;
}

}  // namespace gs
