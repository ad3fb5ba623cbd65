#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace gs {

struct Segment {
  uint32_t address;
  std::vector<uint8_t> bytes;  // file bytes followed by zero fill
};

// Loadable segments of a little-endian ELF32 RISC-V file. Returns false and
// sets error when the file cannot be used.
bool load_elf(const std::string &path, std::vector<Segment> &segments, uint32_t &entry,
              std::string &error);

}  // namespace gs
