#include "gs_loader.h"

#include "gs_access.h"
#include "gs_recorder.h"
#include "gs_secded.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace gs {

bool has_initialization() {
  const VerilatedScopeNameMap *map = Verilated::threadContextp()->scopeNameMap();
  if (!map) return false;
  for (const auto &entry : *map)
    if (std::string(entry.first).find("scrub") != std::string::npos) return true;
  return false;
}

Loader::Loader(const Access &access, std::vector<uint32_t> itcm, std::vector<uint32_t> dtcm, LoadPath path,
               bool initialization)
    : access_(access), itcm_(std::move(itcm)), dtcm_(std::move(dtcm)), path_(path), initialization_(initialization) {}

static std::string tcm_word_path(bool instruction, uint32_t word) {
  return std::string(instruction ? "gs_subsystem.u_itcm" : "gs_subsystem.u_dtcm") + ".g_bank[" +
         std::to_string((word >> 11) & 7u) + "].u_ram.mem[" + std::to_string(word & 0x7FFu) + "]";
}

bool Loader::write_all(std::string &error) const {
  for (uint32_t word = 0; word < itcm_.size(); word++) {
    if (!access_.write_tcm(true, word, secded_encode32(itcm_[word]), error) ||
        !access_.write_tcm(false, word, secded_encode32(dtcm_[word]), error))
      return false;
  }
  return true;
}

bool Loader::compare_all(Recorder &recorder, std::string &error) const {
  unsigned wrong = 0;
  for (int side = 0; side < 2; side++) {
    const std::vector<uint32_t> &image = side == 0 ? itcm_ : dtcm_;
    for (uint32_t word = 0; word < image.size(); word++) {
      const uint64_t seen = access_.read_word(tcm_word_path(side == 0, word), error);
      if (!error.empty()) return false;
      const uint64_t expected = secded_encode32(image[word]);
      if (seen != expected && wrong++ < 4)
        recorder.fail("%s word %u holds codeword 0x%010llx after loading, expected 0x%010llx",
                      side == 0 ? "ITCM" : "DTCM", word, static_cast<unsigned long long>(seen),
                      static_cast<unsigned long long>(expected));
    }
  }
  return true;
}

void Loader::queue_window_writes(ApbMaster &master) {
  for (int side = 0; side < 2; side++) {
    const std::vector<uint32_t> &image = side == 0 ? itcm_ : dtcm_;
    const uint32_t window = side == 0 ? kSmItcmWindow : kSmDtcmWindow;
    for (uint32_t word = 0; word < image.size(); word++) {
      if (image[word] == 0) continue;
      master.queue({0, true, window + 4 * word, image[word], ApbOwner::loader});
      outstanding_++;
    }
  }
}

bool Loader::step(uint64_t cycle, bool previous_level, bool rst_level, ApbMaster &master, Recorder &recorder,
                  std::string &error) {
  // SYSTEM RESET
  if (!rst_level) {
    if (!initialization_ && !first_reset_done_ && !write_all(error)) return false;
    first_reset_done_ = true;
    state_ = State::reset;
    outstanding_ = 0;
    return true;
  }
  if (!previous_level) {
    release_edge_ = cycle;
    next_poll_ = cycle + 1;
    if (!initialization_ && path_ == LoadPath::access)
      state_ = State::running;
    else
      state_ = path_ == LoadPath::access ? State::wait_init : State::poll_status;
    return true;
  }

  // LOADER RESULTS
  for (const ApbResult &result : master.results()) {
    if (result.transfer.owner != ApbOwner::loader) continue;
    outstanding_--;
    if (result.slverr) {
      recorder.fail("APB load: error response at 0x%05x", result.transfer.address);
      continue;
    }
    if (state_ == State::poll_status) {
      const bool init = result.rdata & kSmStatusInit;
      const uint64_t since = result.cycle - release_edge_;
      if (init && since <= kInitCycles)
        recorder.fail("STATUS.INIT read set %llu cycles after the reset, before the initialization can end",
                      static_cast<unsigned long long>(since));
      if (!init && since > kInitCycles + 8)
        recorder.fail("STATUS.INIT still clear %llu cycles after the reset", static_cast<unsigned long long>(since));
      if (init) {
        state_ = State::writing;
        queue_window_writes(master);
      }
    } else if (state_ == State::writing && outstanding_ == 0) {
      if (!compare_all(recorder, error)) return false;
      master.queue({0, true, kSmCommand, (kSmCommandKey << 16) | kSmCmdRun, ApbOwner::loader});
      outstanding_++;
      state_ = State::check;
    } else if (state_ == State::check && outstanding_ == 0) {
      loaded_cycle_ = result.cycle;
      recorder.event("load path=apb release=%llu run=%llu", static_cast<unsigned long long>(release_edge_),
                     static_cast<unsigned long long>(result.cycle));
      state_ = State::running;
    }
  }

  // TEST ACCESS PATH
  // The last zero codeword is written at the edge that ends cycle 16,383 of
  // the initialization, and the core may fetch at the next edge, so the
  // image goes in between. A re-read two edges later catches a late zero
  // write.
  if (state_ == State::wait_init && cycle == release_edge_ + kInitCycles) {
    if (!write_all(error)) return false;
    loaded_cycle_ = cycle;
    recorder.event("load path=access release=%llu", static_cast<unsigned long long>(release_edge_));
    state_ = State::check;
  } else if (state_ == State::check && path_ == LoadPath::access && cycle == loaded_cycle_ + 2) {
    if (!compare_all(recorder, error)) return false;
    state_ = State::running;
  }

  // STATUS POLL
  if (state_ == State::poll_status && outstanding_ == 0 && cycle >= next_poll_) {
    master.queue({0, false, kSmStatus, 0, ApbOwner::loader});
    outstanding_++;
    next_poll_ = cycle + kStatusPoll;
  }
  return true;
}

}  // namespace gs
