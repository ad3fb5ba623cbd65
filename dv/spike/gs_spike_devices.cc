#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include <riscv/abstract_device.h>

#include "gs_spike_trace.h"
#include "gs_test_devices.h"

// Spike side of the AXI device region. Only the device window is mapped
// here, the memories come from -m.
constexpr reg_t kWindowSize = 0x10000000;

class gs_test_devices_t : public abstract_device_t {
 public:
  bool load(reg_t offset, size_t length, uint8_t *bytes) override {
    const uint32_t address = static_cast<uint32_t>(gs::kDeviceBase + offset);
    const bool ok = devices_.load_bytes(address, length, bytes);
    if (!trace_.present()) return ok;

    // With a design trace the value comes from the read beat at the port, and
    // an error response is a bus error interrupt of the trace, not a fault.
    uint32_t word = 0;
    if (!trace_.next_device_read(word)) {
      std::fprintf(stderr, "GS_SPIKE FAIL: device read at 0x%08x that the design never made\n", address);
      return false;
    }
    for (size_t index = 0; index < length; index++) bytes[index] = word >> (8 * ((address & 3) + index));
    return true;
  }

  bool store(reg_t offset, size_t length, const uint8_t *bytes) override {
    const bool ok = devices_.store_bytes(static_cast<uint32_t>(gs::kDeviceBase + offset), length, bytes) ||
                    trace_.present();

    // Spike has no end-of-test hook for a plain device, so the run ends here.
    // The commit line of the TOHOST store itself is lost as a result.
    if (devices_.done()) {
      std::fflush(stdout);
      if (devices_.passed() && trace_.present() &&
          (trace_.interrupts_taken != trace_.interrupts().size() || trace_.device_reads_left() != 0)) {
        std::fprintf(stderr, "TOHOST reached with %zu of %zu design interrupts taken and %zu design device reads "
                     "never made\n", trace_.interrupts_taken, trace_.interrupts().size(), trace_.device_reads_left());
        std::exit(1);
      }
      if (devices_.passed()) {
        std::fprintf(stderr, "TOHOST pass\n");
        std::exit(0);
      }
      std::fprintf(stderr, "TOHOST fail code %u\n", devices_.fail_code());
      std::exit(1);
    }
    return ok;
  }

  reg_t size() override { return kWindowSize; }

 private:
  gs::TestDevices devices_;
  gs::DesignTrace &trace_ = gs::DesignTrace::get();
};

// Local device region (timebase, mtime and time tags). Spike has no model of
// it, so reads return the responses seen at the design's local port, and
// writes have no effect that Spike can see.
constexpr reg_t kLocalBase = 0x03000000;
constexpr reg_t kLocalSize = 0x10000;

class gs_local_devices_t : public abstract_device_t {
 public:
  bool load(reg_t offset, size_t length, uint8_t *bytes) override {
    uint32_t word = 0;
    if (trace_.present() && !trace_.next_local_read(word)) {
      std::fprintf(stderr, "GS_SPIKE FAIL: local device read at offset 0x%03x that the design never made\n",
                   static_cast<unsigned>(offset));
      return false;
    }
    for (size_t index = 0; index < length; index++) bytes[index] = word >> (8 * ((offset & 3) + index));
    return true;
  }

  bool store(reg_t, size_t, const uint8_t *) override { return true; }

  reg_t size() override { return kLocalSize; }

 private:
  gs::DesignTrace &trace_ = gs::DesignTrace::get();
};

static gs_local_devices_t *gs_local_devices_parse(const void *, const sim_t *, reg_t *base,
                                                  const std::vector<std::string> &) {
  *base = kLocalBase;
  return new gs_local_devices_t();
}

static std::string gs_local_devices_generate(const sim_t *, const std::vector<std::string> &) { return ""; }

REGISTER_DEVICE(gs_local_devices, gs_local_devices_parse, gs_local_devices_generate)

static gs_test_devices_t *gs_test_devices_parse(const void *, const sim_t *, reg_t *base,
                                                const std::vector<std::string> &) {
  *base = gs::kDeviceBase;
  return new gs_test_devices_t();
}

static std::string gs_test_devices_generate(const sim_t *, const std::vector<std::string> &) {
  return "";
}

REGISTER_DEVICE(gs_test_devices, gs_test_devices_parse, gs_test_devices_generate)
