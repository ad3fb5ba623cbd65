#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include <riscv/abstract_device.h>

#include "gs_test_devices.h"

// Spike side of the AXI device region. Only the device window is mapped
// here, the memories come from -m.
constexpr reg_t kWindowSize = 0x10000000;

class gs_test_devices_t : public abstract_device_t {
 public:
  bool load(reg_t offset, size_t length, uint8_t *bytes) override {
    return devices_.load_bytes(static_cast<uint32_t>(gs::kDeviceBase + offset), length, bytes);
  }

  bool store(reg_t offset, size_t length, const uint8_t *bytes) override {
    const bool ok = devices_.store_bytes(static_cast<uint32_t>(gs::kDeviceBase + offset), length, bytes);

    // Spike has no end-of-test hook for a plain device, so the run ends here.
    // The commit line of the TOHOST store itself is lost as a result.
    if (devices_.done()) {
      std::fflush(stdout);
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
};

static gs_test_devices_t *gs_test_devices_parse(const void *, const sim_t *, reg_t *base,
                                                const std::vector<std::string> &) {
  *base = gs::kDeviceBase;
  return new gs_test_devices_t();
}

static std::string gs_test_devices_generate(const sim_t *, const std::vector<std::string> &) {
  return "";
}

REGISTER_DEVICE(gs_test_devices, gs_test_devices_parse, gs_test_devices_generate)
