#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

// What the design did in the harness run that Spike follows: the interrupt
// traps it took, the values it read from the device region and the results
// of its commits, all in program order.
namespace gs {

struct TakenInterrupt {
  uint64_t commits;  // commits before the trap
  uint32_t cause;
  uint32_t epc;
  uint64_t cycle;
};

struct TakenLoadFault {
  uint64_t commits;  // commits before the trap
  uint32_t epc;
  uint32_t tval;
};

class DesignTrace {
 public:
  // The run named by GS_SPIKE_EVENTS, read once. Empty when it is not set.
  static DesignTrace &get();

  bool present() const { return present_; }
  const std::vector<TakenInterrupt> &interrupts() const { return interrupts_; }
  // Load access faults of DTCM loads, which the reference model checks
  const std::vector<TakenLoadFault> &dtcm_load_faults() const { return dtcm_load_faults_; }

  // Register result of commit number index, false when it wrote none.
  bool result(uint64_t index, uint32_t &value) const;

  // Level of irq_i[line] at the edge of the given cycle.
  bool line_high(unsigned line, uint64_t cycle) const;

  // Next device read beat seen at the AXI port, false when none is left.
  bool next_device_read(uint32_t &data);
  size_t device_reads_left() const { return device_reads_.size() + local_reads_.size(); }

  // Next read response of the local device port, false when none is left.
  bool next_local_read(uint32_t &data);

  size_t interrupts_taken = 0;  // by Spike so far

 private:
  void load(const std::string &path);

  bool present_ = false;
  std::vector<TakenInterrupt> interrupts_;
  std::vector<TakenLoadFault> dtcm_load_faults_;
  std::map<uint64_t, uint32_t> results_;
  std::map<unsigned, std::vector<std::pair<uint64_t, bool>>> lines_;  // driven after the edge
  std::deque<uint32_t> device_reads_;
  std::deque<uint32_t> local_reads_;
};

}  // namespace gs
