#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

// Test devices in the AXI device region. Shared by the harness, the Spike
// plugin and the reference model, so it must not depend on Verilator.
namespace gs {

enum class Resp : uint8_t { okay = 0, exokay = 1, slverr = 2, decerr = 3 };

constexpr uint32_t kDeviceBase = 0x80000000u;
constexpr uint32_t kTohost = 0x80000000u;
constexpr uint32_t kConsole = 0x80000004u;
constexpr uint32_t kIrqSet = 0x80000008u;
constexpr uint32_t kIrqClear = 0x8000000Cu;
constexpr uint32_t kFifo = 0x80000010u;
constexpr uint32_t kScratch = 0x80000014u;
constexpr uint32_t kAccessCount = 0x80000018u;
constexpr uint32_t kSlverrBase = 0x8FFFF000u;
constexpr uint32_t kSlverrLast = 0x8FFFFFFFu;

constexpr uint32_t kFifoFirst = 0x10000001u;
constexpr uint32_t kFifoStep = 0x01010101u;

struct IrqRequest {
  bool set;         // false: clear
  unsigned line;
  unsigned delay;   // cycles after the write handshake, set only
};

class TestDevices {
 public:
  // Word-lane view, as on AXI: address of any byte in the word, data in
  // its byte lanes, strobe per lane.
  Resp write(uint32_t address, uint32_t data, uint8_t strobe);
  Resp read(uint32_t address, uint32_t &data);

  // Byte view, as in Spike (little-endian, len 1, 2 or 4, no word crossing).
  bool store_bytes(uint32_t address, size_t length, const uint8_t *bytes);
  bool load_bytes(uint32_t address, size_t length, uint8_t *bytes);

  bool done() const { return done_; }
  bool passed() const { return done_ && fail_code_ == 0; }
  uint32_t fail_code() const { return fail_code_; }
  uint32_t access_count() const { return access_count_; }
  const std::string &console() const { return console_; }

  // System reset: registers return to their initial values. The console
  // text and a TOHOST result already written are kept.
  void reset();

  // Interrupt requests since the last call, in write order.
  std::vector<IrqRequest> take_irq_requests();

  // Echo console bytes to stdout as they arrive.
  bool echo_console = true;

 private:
  static Resp decode(uint32_t address);

  bool done_ = false;
  uint32_t fail_code_ = 0;
  uint32_t access_count_ = 0;
  uint32_t scratch_ = 0;
  uint32_t fifo_next_ = kFifoFirst;
  std::deque<uint32_t> fifo_pushed_;
  std::string console_;
  std::vector<IrqRequest> irq_requests_;
};

}  // namespace gs
