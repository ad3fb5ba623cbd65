#include "gs_axi_slave.h"

namespace gs {

AxiSlave::AxiSlave(TestDevices &devices, uint64_t seed, unsigned latency_min, unsigned latency_max)
    : devices_(devices),
      random_(seed),
      latency_min_(latency_min),
      latency_max_(latency_max < latency_min ? latency_min : latency_max),
      backpressure_(latency_max_ != 0),
      memory_(kAxiMemorySize, 0) {
  reset();
}

void AxiSlave::reset() {
  write_addresses_.clear();
  write_data_.clear();
  write_responses_.clear();
  read_responses_.clear();
  out_ = AxiResponse();
  out_.awready = out_.wready = out_.arready = !backpressure_;
}

unsigned AxiSlave::draw_latency() {
  if (latency_max_ == latency_min_) return latency_min_;
  return latency_min_ + static_cast<unsigned>(random_() % (latency_max_ - latency_min_ + 1));
}

bool AxiSlave::stall() { return backpressure_ && (random_() & 3u) == 0; }

Resp AxiSlave::memory_write(uint32_t address, uint32_t data, uint8_t strobe) {
  if (address >= kAxiSlverrBase && address <= kAxiSlverrLast) return Resp::slverr;
  if (address < kAxiMemoryBase || address - kAxiMemoryBase >= kAxiMemorySize) return Resp::decerr;
  const uint32_t offset = (address - kAxiMemoryBase) & ~3u;
  for (int lane = 0; lane < 4; lane++)
    if (strobe & (1u << lane)) memory_[offset + lane] = static_cast<uint8_t>(data >> (8 * lane));
  return Resp::okay;
}

Resp AxiSlave::memory_read(uint32_t address, uint32_t &data) {
  data = 0;
  if (address >= kAxiSlverrBase && address <= kAxiSlverrLast) return Resp::slverr;
  if (address < kAxiMemoryBase || address - kAxiMemoryBase >= kAxiMemorySize) return Resp::decerr;
  const uint32_t offset = (address - kAxiMemoryBase) & ~3u;
  for (int lane = 0; lane < 4; lane++) data |= static_cast<uint32_t>(memory_[offset + lane]) << (8 * lane);
  return Resp::okay;
}

const AxiResponse &AxiSlave::step(uint64_t cycle, const AxiRequest &request) {
  // HANDSHAKES AT THIS EDGE
  if (request.awvalid && out_.awready) write_addresses_.push_back(request.awaddr);
  if (request.wvalid && out_.wready) write_data_.push_back({request.wdata, request.wstrb});
  if (out_.bvalid && request.bready) write_responses_.pop_front();
  if (out_.rvalid && request.rready) read_responses_.pop_front();

  while (!write_addresses_.empty() && !write_data_.empty()) {
    const uint32_t address = write_addresses_.front();
    const auto [data, strobe] = write_data_.front();
    write_addresses_.pop_front();
    write_data_.pop_front();
    Resp resp;
    if (address >= kDeviceBase) {
      resp = devices_.write(address, data, strobe);
      last_device_write_cycle = cycle;
    } else {
      resp = memory_write(address, data, strobe);
    }

    // A silent write holds back every later response, because they share one ID
    const bool silent = address >= kAxiSilentBase && address <= kAxiSilentLast;
    uint64_t ready = silent ? ~uint64_t{0} : cycle + draw_latency();
    if ((address & ~3u) == held_word_ && held_until_ > ready) ready = held_until_;
    write_responses_.push_back({ready, 0, resp});
  }

  if (request.arvalid && out_.arready) {
    uint32_t data = 0;
    const Resp resp = request.araddr >= kDeviceBase ? devices_.read(request.araddr, data)
                                                    : memory_read(request.araddr, data);
    read_responses_.push_back({cycle + draw_latency(), data, resp});
  }

  // OUTPUTS FOR THE NEXT CYCLE
  // A valid already raised stays up until accepted.
  const bool hold_b = out_.bvalid && !request.bready;
  const bool hold_r = out_.rvalid && !request.rready;
  out_.bvalid = !write_responses_.empty() && write_responses_.front().ready_cycle <= cycle &&
                (hold_b || !stall());
  out_.bresp = out_.bvalid ? static_cast<uint8_t>(write_responses_.front().resp) : 0;
  out_.rvalid = !read_responses_.empty() && read_responses_.front().ready_cycle <= cycle &&
                (hold_r || !stall());
  out_.rresp = out_.rvalid ? static_cast<uint8_t>(read_responses_.front().resp) : 0;
  out_.rdata = out_.rvalid ? read_responses_.front().data : 0;
  out_.awready = !stall();
  out_.wready = !stall();
  out_.arready = !stall();
  return out_;
}

}  // namespace gs
