#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <vector>

#include "gs_test_devices.h"

namespace gs {

constexpr uint32_t kAxiMemoryBase = 0x40000000u;
constexpr uint32_t kAxiMemorySize = 0x00100000u;
constexpr uint32_t kAxiSlverrBase = 0x7FF00000u;
constexpr uint32_t kAxiSlverrLast = 0x7FFFFFFFu;
constexpr uint32_t kAxiSilentBase = 0x7FE00000u;  // writes accepted and never answered
constexpr uint32_t kAxiSilentLast = 0x7FEFFFFFu;

// Master outputs as seen before a rising edge.
struct AxiRequest {
  bool awvalid, wvalid, bready, arvalid, rready;
  uint32_t awaddr, wdata, araddr;
  uint8_t wstrb;
};

// Slave outputs driven after a rising edge.
struct AxiResponse {
  bool awready = false, wready = false, arready = false;
  bool bvalid = false, rvalid = false;
  uint8_t bresp = 0, rresp = 0;
  uint32_t rdata = 0;
};

// Single-beat AXI4 slave for the memory and device regions, in-order
// responses, latency and backpressure drawn from its own generator.
class AxiSlave {
 public:
  AxiSlave(TestDevices &devices, uint64_t seed, unsigned latency_min, unsigned latency_max);

  // Applies the handshakes of edge `cycle` and returns the outputs for the
  // next cycle. `request` must be sampled before that edge.
  const AxiResponse &step(uint64_t cycle, const AxiRequest &request);

  void reset();

  // The response of every write to the word of address waits until edge until
  void hold_write_response(uint32_t address, uint64_t until) {
    held_word_ = address & ~3u;
    held_until_ = until;
  }
  const AxiResponse &outputs() const { return out_; }
  std::vector<uint8_t> &memory() { return memory_; }

  // Edge of the last write handshake that completed a device write.
  uint64_t last_device_write_cycle = 0;

 private:
  struct Pending {
    uint64_t ready_cycle;
    uint32_t data;
    Resp resp;
  };

  Resp memory_write(uint32_t address, uint32_t data, uint8_t strobe);
  Resp memory_read(uint32_t address, uint32_t &data);
  unsigned draw_latency();
  bool stall();

  TestDevices &devices_;
  std::mt19937_64 random_;
  unsigned latency_min_;
  unsigned latency_max_;
  bool backpressure_;
  std::vector<uint8_t> memory_;
  std::deque<uint32_t> write_addresses_;
  std::deque<std::pair<uint32_t, uint8_t>> write_data_;
  std::deque<Pending> write_responses_;
  std::deque<Pending> read_responses_;
  AxiResponse out_;
  uint32_t held_word_ = 0;
  uint64_t held_until_ = 0;
};

}  // namespace gs
