#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "gs_apb.h"

namespace gs {

class Access;
class Recorder;

enum class LoadPath {
  access,  // test access writes, right after the power-on initialization
  apb      // APB load window with boot_run_i low, then the RUN command
};

// Places the TCM image after every system reset. Without a power-on
// initialization in the build, the image is written once during the first
// reset and the TCMs keep it across later resets.
class Loader {
 public:
  static constexpr uint64_t kInitCycles = 16384;
  static constexpr uint64_t kStatusPoll = 64;  // cycles between STATUS reads

  Loader(const Access &access, std::vector<uint32_t> itcm, std::vector<uint32_t> dtcm, LoadPath path,
         bool initialization);

  // Called after each edge, before the master steps. rst_level is the level
  // driven after this edge, previous_level the one before it.
  bool step(uint64_t cycle, bool previous_level, bool rst_level, ApbMaster &master, Recorder &recorder,
            std::string &error);

  bool boot_run() const { return path_ == LoadPath::access; }

 private:
  bool write_all(std::string &error) const;
  bool compare_all(Recorder &recorder, std::string &error) const;
  void queue_window_writes(ApbMaster &master);

  enum class State { reset, wait_init, poll_status, writing, check, running };

  const Access &access_;
  std::vector<uint32_t> itcm_;
  std::vector<uint32_t> dtcm_;
  LoadPath path_;
  bool initialization_;
  State state_ = State::reset;
  uint64_t release_edge_ = 0;
  uint64_t next_poll_ = 0;
  uint64_t loaded_cycle_ = 0;
  unsigned outstanding_ = 0;
  bool first_reset_done_ = false;
};

// True when the build holds a scrubber, which brings the power-on
// initialization of both TCMs.
bool has_initialization();

}  // namespace gs
