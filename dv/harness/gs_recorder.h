#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>

namespace gs {

// Writes commits.log and events.log for one run. The monitors reach it
// through the DPI functions in gs_recorder.cpp.
class Recorder {
 public:
  bool open(const std::string &folder);

  // Starts a new commits.log after a system reset in mid-run. The log so
  // far is kept as commits.<n>.log.
  void rotate();
  void close();

  // For a forked run: flush, then continue in another folder from a copy
  // of the first bytes of the current files.
  void flush_files();
  long commit_bytes() const;
  long event_bytes() const;
  bool continue_in(const std::string &folder, long commit_length, long event_length);

  void event(const char *format, ...) __attribute__((format(printf, 2, 3)));
  void fail(const char *format, ...) __attribute__((format(printf, 2, 3)));

  void commit(uint32_t pc, uint32_t instr, uint32_t priv, bool rd_we, uint32_t rd,
              uint32_t rd_data, bool mem_we, uint32_t mem_addr, uint32_t mem_wdata,
              uint32_t mem_strb, bool dev_load);
  void device_return(uint32_t rd, uint32_t data);

  // Writes lines still waiting for a device load value, marked as such.
  void flush_pending();

  uint64_t cycle = 0;
  uint64_t commits = 0;
  uint64_t last_devret_cycle = ~uint64_t{0};
  uint64_t last_devload_cycle = ~uint64_t{0};
  uint64_t active_cycles = 0;      // edges with rst_ni high
  uint64_t ckpt_stall_cycles = 0;  // of those, W waiting only for the checkpoint unit
  unsigned failures = 0;
  bool tohost_seen = false;
  bool axi_wait = false;  // address and W lines carry the edges their valid waited

 private:
  struct Line {
    std::string text;
    bool waiting;
  };
  void release();

  std::string folder_;
  unsigned rotations_ = 0;
  std::FILE *commit_file_ = nullptr;
  std::FILE *event_file_ = nullptr;
  std::deque<Line> lines_;
};

extern Recorder *recorder;

}  // namespace gs
