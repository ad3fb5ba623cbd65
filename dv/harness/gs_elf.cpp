#include "gs_elf.h"

#include <cstring>
#include <fstream>
#include <iterator>

namespace gs {

namespace {

template <typename T>
T read_le(const std::vector<uint8_t> &file, size_t offset) {
  T value = 0;
  for (size_t i = 0; i < sizeof(T); i++) value |= static_cast<T>(file[offset + i]) << (8 * i);
  return value;
}

constexpr uint16_t kMachineRiscv = 243;
constexpr uint32_t kLoadSegment = 1;

}  // namespace

bool load_elf(const std::string &path, std::vector<Segment> &segments, uint32_t &entry,
              std::string &error) {
  std::ifstream stream(path, std::ios::binary);
  if (!stream) {
    error = "cannot open " + path;
    return false;
  }
  const std::vector<uint8_t> file((std::istreambuf_iterator<char>(stream)),
                                  std::istreambuf_iterator<char>());

  // HEADER
  if (file.size() < 52 || std::memcmp(file.data(), "\x7f" "ELF", 4) != 0) {
    error = path + " is not an ELF file";
    return false;
  }
  if (file[4] != 1 || file[5] != 1 || read_le<uint16_t>(file, 18) != kMachineRiscv) {
    error = path + " is not a little-endian ELF32 RISC-V file";
    return false;
  }
  entry = read_le<uint32_t>(file, 24);
  const uint32_t ph_offset = read_le<uint32_t>(file, 28);
  const uint16_t ph_size = read_le<uint16_t>(file, 42);
  const uint16_t ph_count = read_le<uint16_t>(file, 44);

  // PROGRAM HEADERS
  segments.clear();
  for (unsigned i = 0; i < ph_count; i++) {
    const size_t header = ph_offset + static_cast<size_t>(i) * ph_size;
    if (header + 32 > file.size()) {
      error = path + " has a truncated program header";
      return false;
    }
    if (read_le<uint32_t>(file, header) != kLoadSegment) continue;
    const uint32_t offset = read_le<uint32_t>(file, header + 4);
    const uint32_t address = read_le<uint32_t>(file, header + 12);
    const uint32_t file_size = read_le<uint32_t>(file, header + 16);
    const uint32_t memory_size = read_le<uint32_t>(file, header + 20);
    if (memory_size == 0) continue;
    if (static_cast<size_t>(offset) + file_size > file.size()) {
      error = path + " has a segment past the end of the file";
      return false;
    }
    Segment segment;
    segment.address = address;
    segment.bytes.assign(file.begin() + offset, file.begin() + offset + file_size);
    segment.bytes.resize(memory_size, 0);
    segments.push_back(std::move(segment));
  }
  if (segments.empty()) {
    error = path + " has no loadable segment";
    return false;
  }
  return true;
}

}  // namespace gs
