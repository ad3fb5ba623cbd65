#include "gs_apb.h"

#include <fstream>
#include <sstream>

#include "Vgs_subsystem.h"
#include "gs_recorder.h"

namespace gs {

static bool parse_strobe(const std::string &token, uint8_t &strb) {
  if (token.rfind("strb=", 0) != 0 || token.size() == 5) return false;
  char *end = nullptr;
  const unsigned long value = std::strtoul(token.c_str() + 5, &end, 0);
  if (*end != '\0' || value > kApbStrobeWord) return false;
  strb = static_cast<uint8_t>(value);
  return true;
}

bool read_apb_schedule(const std::string &path, std::vector<ApbTransfer> &transfers, std::string &error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::string line;
  unsigned number = 0;
  while (std::getline(file, line)) {
    number++;
    line = line.substr(0, line.find('#'));
    std::istringstream fields(line);
    ApbTransfer transfer{};
    std::string kind;
    if (!(fields >> transfer.cycle)) continue;
    std::string address, data = "0", token;
    bool valid = (fields >> kind >> address) && (kind == "read" || (kind == "write" && fields >> data));
    if (valid && fields >> token) valid = kind == "write" && parse_strobe(token, transfer.strb);
    if (valid && fields >> token) valid = false;
    if (!valid) {
      error = path + ":" + std::to_string(number) +
              ": expected <edge> read <addr> or <edge> write <addr> <data> [strb=<mask>]";
      return false;
    }
    transfer.write = kind == "write";
    transfer.address = static_cast<uint32_t>(std::strtoul(address.c_str(), nullptr, 0));
    transfer.data = static_cast<uint32_t>(std::strtoul(data.c_str(), nullptr, 0));
    transfers.push_back(transfer);
  }
  return true;
}

// MASTER

ApbMaster::ApbMaster(std::vector<ApbTransfer> schedule) : schedule_(std::move(schedule)) {}

void ApbMaster::step(uint64_t cycle, bool in_reset, const ApbSample &sample, Vgs_subsystem &top,
                     Recorder &recorder) {
  results_.clear();
  const bool pready = sample.pready;
  // The master sits outside the subsystem's reset, so a transfer in flight
  // stays on the bus through a system reset and must complete after it.
  // Only its owner forgets it.
  if (in_reset) {
    queued_.clear();
    current_.owner = ApbOwner::schedule;
  }
  if (phase_ == Phase::access && pready) {
    ApbResult result{current_, cycle, current_.write ? current_.data : sample.prdata, sample.pslverr};
    recorder.event("apb write=%u addr=0x%05x data=0x%08x strb=0x%x slverr=%u", current_.write, current_.address,
                   result.rdata, current_.write ? current_.strb : 0u, static_cast<unsigned>(result.slverr));
    results_.push_back(result);
    phase_ = Phase::idle;
  } else if (phase_ == Phase::access && cycle - started_ > kTimeout + reset_cycles_) {
    recorder.fail("APB transfer to 0x%05x got no pready within %u cycles", current_.address, kTimeout);
    phase_ = Phase::idle;
  } else if (phase_ == Phase::setup) {
    phase_ = Phase::access;
  }

  if (in_reset && phase_ != Phase::idle) reset_cycles_++;

  // NEXT TRANSFER
  if (phase_ == Phase::idle && !in_reset) {
    if (next_ < schedule_.size() && schedule_[next_].cycle <= cycle) {
      current_ = schedule_[next_++];
      phase_ = Phase::setup;
    } else if (!queued_.empty() && queued_.front().cycle <= cycle) {
      current_ = queued_.front();
      queued_.pop_front();
      phase_ = Phase::setup;
    }
    started_ = cycle;
    reset_cycles_ = 0;
  }

  top.s_apb_psel = phase_ != Phase::idle;
  top.s_apb_penable = phase_ == Phase::access;
  top.s_apb_pwrite = current_.write;
  top.s_apb_paddr = current_.address;
  top.s_apb_pwdata = current_.data;
  top.s_apb_pstrb = current_.write ? current_.strb : 0;
  top.s_apb_pprot = 0;
}

// END-OF-RUN DUMP

static std::string register_name(uint32_t address) {
  switch (address) {
    case kSmId: return "ID";
    case kSmStatus: return "STATUS";
    case kSmFatalCause: return "FATAL_CAUSE";
    case kSmLogCount: return "LOG_COUNT";
    case kSmLogLost: return "LOG_LOST";
    case kSmLogPop: return "LOG_POP";
    case kSmLogInfo: return "LOG_INFO";
    case kSmLogAddr: return "LOG_ADDR";
    case kSmLogStampLo: return "LOG_STAMP_LO";
    case kSmLogStampHi: return "LOG_STAMP_HI";
    default: break;
  }
  const uint32_t offset = address - kSmCounters;
  if (offset < 16 * kSmUnits && offset % 16 < 4 * kSmClasses)
    return "COUNTER_" + std::to_string(offset / 16) + "_" + std::to_string(offset % 16 / 4);
  return "OTHER";
}

bool ApbDump::open(const std::string &path) {
  file_ = std::fopen(path.c_str(), "w");
  return file_ != nullptr;
}

void ApbDump::read(ApbMaster &master, uint32_t address) {
  master.queue({0, false, address, 0, ApbOwner::dump});
  outstanding_++;
}

void ApbDump::start(ApbMaster &master, uint64_t cycle) {
  started_ = true;
  if (file_) std::fprintf(file_, "start cycle=%llu\n", static_cast<unsigned long long>(cycle));
  read(master, kSmId);
  read(master, kSmStatus);
  read(master, kSmFatalCause);
  for (unsigned unit = 0; unit < kSmUnits; unit++)
    for (unsigned error_class = 0; error_class < kSmClasses; error_class++)
      read(master, kSmCounters + 16 * unit + 4 * error_class);
  read(master, kSmLogLost);
  read(master, kSmLogCount);
}

void ApbDump::write_line(const ApbResult &result, const std::string &name) {
  if (!file_) return;
  std::fprintf(file_, "cycle=%llu reg=%s addr=0x%05x data=0x%08x slverr=%u\n",
               static_cast<unsigned long long>(result.cycle), name.c_str(), result.transfer.address, result.rdata,
               static_cast<unsigned>(result.slverr));
  std::fflush(file_);
}

bool ApbDump::step(ApbMaster &master, Recorder &recorder) {
  if (!started_ || finished_) return true;
  for (const ApbResult &result : master.results()) {
    if (result.transfer.owner != ApbOwner::dump) continue;
    outstanding_--;
    std::string name = register_name(result.transfer.address);
    if (draining_ && name.rfind("LOG_", 0) == 0 && name != "LOG_COUNT" && name != "LOG_POP" && name != "LOG_LOST")
      name += " entry=" + std::to_string(entry_);
    write_line(result, name);
    if (result.slverr) {
      recorder.fail("APB dump: error response reading 0x%05x", result.transfer.address);
      return false;
    }

    // DRAIN ONE ENTRY PER ROUND
    if (result.transfer.address == kSmLogCount && !result.transfer.write) {
      if (result.rdata == 0) {
        draining_ = false;
        read(master, kSmLogInfo);
        read(master, kSmLogLost);
      } else if (++rounds_ > kMaxRounds) {
        recorder.fail("APB dump: the log still holds %u entries after %u pops", result.rdata, kMaxRounds);
        return false;
      } else {
        draining_ = true;
        entry_ = rounds_ - 1;
        read(master, kSmLogInfo);
        read(master, kSmLogAddr);
        read(master, kSmLogStampLo);
        read(master, kSmLogStampHi);
        master.queue({0, true, kSmLogPop, 1, ApbOwner::dump});
        outstanding_++;
        read(master, kSmLogCount);
      }
    }
  }
  if (outstanding_ == 0) {
    finished_ = true;
    if (file_) {
      std::fprintf(file_, "end\n");
      std::fclose(file_);
      file_ = nullptr;
    }
  }
  return true;
}

}  // namespace gs
