#include "gs_spike_trace.h"

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

namespace gs {

namespace {

constexpr uint32_t kDeviceBase = 0x80000000u;
constexpr uint32_t kDtcmBase = 0x20000000u;
constexpr uint32_t kDtcmSize = 0x10000u;
constexpr uint32_t kCauseLoadFault = 5;

std::map<std::string, std::string> fields(std::istringstream &line) {
  std::map<std::string, std::string> values;
  std::string token;
  while (line >> token) {
    const size_t equal = token.find('=');
    if (equal != std::string::npos) values[token.substr(0, equal)] = token.substr(equal + 1);
  }
  return values;
}

uint32_t number(const std::string &text) { return static_cast<uint32_t>(std::strtoul(text.c_str(), nullptr, 0)); }

}  // namespace

DesignTrace &DesignTrace::get() {
  static DesignTrace trace;
  static bool loaded = false;
  if (!loaded) {
    loaded = true;
    const char *path = std::getenv("GS_SPIKE_EVENTS");
    if (path && *path) trace.load(path);
  }
  return trace;
}

void DesignTrace::load(const std::string &path) {
  std::ifstream file(path);
  if (!file) {
    std::fprintf(stderr, "error: cannot read the design trace %s\n", path.c_str());
    std::exit(2);
  }
  present_ = true;
  uint64_t commits = 0;
  std::deque<bool> reads;  // AR beats still waiting for R, device or not
  std::deque<bool> local_accesses;  // local device accesses still waiting for a response, true for a read
  std::deque<uint64_t> device_loads;  // commit numbers of device loads still waiting for data
  std::string text;
  while (std::getline(file, text)) {
    std::istringstream line(text);
    uint64_t cycle = 0;
    std::string kind;
    if (!(line >> cycle >> kind)) continue;
    const auto values = fields(line);
    if (kind == "commit") {
      if (values.count("devload")) device_loads.push_back(commits);
      if (values.count("rd")) results_[commits] = number(values.at("data"));
      commits++;
    } else if (kind == "devret") {
      if (!device_loads.empty()) {
        if (number(values.at("rd")) != 0) results_[device_loads.front()] = number(values.at("data"));
        device_loads.pop_front();
      }
    } else if (kind == "trap" && values.count("interrupt") && values.at("interrupt") == "1") {
      interrupts_.push_back({commits, number(values.at("cause")), number(values.at("epc")), cycle});
    } else if (kind == "trap" && values.count("interrupt") && number(values.at("cause")) == kCauseLoadFault &&
               number(values.at("tval")) - kDtcmBase < kDtcmSize) {
      dtcm_load_faults_.push_back({commits, number(values.at("epc")), number(values.at("tval"))});
    } else if (kind == "irq") {
      lines_[number(values.at("line"))].push_back({cycle, values.at("level") == "1"});
    } else if (kind == "axi" && values.count("ch")) {
      if (values.at("ch") == "ar") {
        reads.push_back(number(values.at("addr")) >= kDeviceBase);
      } else if (values.at("ch") == "r" && !reads.empty()) {
        if (reads.front()) device_reads_.push_back(number(values.at("data")));
        reads.pop_front();
      }
    } else if (kind == "ldev") {
      local_accesses.push_back(values.at("write") == "0");
    } else if (kind == "ldevrsp" && !local_accesses.empty()) {
      if (local_accesses.front()) local_reads_.push_back(number(values.at("data")));
      local_accesses.pop_front();
    } else if (kind == "rollback") {
      // Commit numbers would count the discarded intervals
      std::fprintf(stderr, "error: the design trace %s has a rollback, Spike follows only the edited trace of "
                   "compare_commits.py\n", path.c_str());
      std::exit(2);
    } else if (kind == "reset" && values.count("level") && values.at("level") == "0" && commits) {
      std::fprintf(stderr, "error: the design trace %s has a reset after its first commit\n", path.c_str());
      std::exit(2);
    }
  }
}

bool DesignTrace::result(uint64_t index, uint32_t &value) const {
  const auto found = results_.find(index);
  if (found == results_.end()) return false;
  value = found->second;
  return true;
}

bool DesignTrace::line_high(unsigned line, uint64_t cycle) const {
  const auto found = lines_.find(line);
  if (found == lines_.end()) return false;
  bool level = false;
  for (const auto &[edge, high] : found->second) {
    if (edge >= cycle) break;
    level = high;
  }
  return level;
}

bool DesignTrace::next_local_read(uint32_t &data) {
  if (local_reads_.empty()) return false;
  data = local_reads_.front();
  local_reads_.pop_front();
  return true;
}

bool DesignTrace::next_device_read(uint32_t &data) {
  if (device_reads_.empty()) return false;
  data = device_reads_.front();
  device_reads_.pop_front();
  return true;
}

}  // namespace gs
