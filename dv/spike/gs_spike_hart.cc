#include <algorithm>
#include <bitset>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <sstream>
#include <string>
#include <unordered_map>
#include <vector>

// The wrapper below must call the base entry that it shadows, and
// processor_t keeps its instruction table private.
#define private public
#include <riscv/processor.h>
#undef private
#include <riscv/csrs.h>
#include <riscv/extension.h>
#include <riscv/trap.h>

#include "gs_spike_trace.h"

namespace {

constexpr reg_t kResetPc = 0x10000000;
constexpr reg_t kItcmBase = 0x10000000;
constexpr reg_t kItcmSize = 0x10000;
constexpr reg_t kCsrMxie = 0x7C0;
constexpr reg_t kCsrMbuserr = 0x7C1;
constexpr reg_t kCsrMxip = 0xFC0;
constexpr reg_t kCsrMbuserraddr = 0xFC1;
constexpr reg_t kInterrupt = 0x80000000;
constexpr reg_t kCauseTimer = 7;
constexpr reg_t kCauseLine0 = 16;
constexpr reg_t kCauseBusError = 48;
constexpr unsigned kLines = 32;
constexpr uint64_t kWfi = 0x10500073;
constexpr reg_t kCounterEnableBits = 7;  // CY, TM, IR
constexpr reg_t kBusErrorEnable = 1;
constexpr reg_t kBusErrorPending = 2;
constexpr reg_t kSerializeBefore = 3;  // PC_SERIALIZE_BEFORE of Spike, the instruction runs again

struct Hart {
  bool started = false;
  uint64_t boot = 0;     // boot ROM instructions before the reset PC
  uint64_t commits = 0;
  size_t next_interrupt = 0;
  size_t next_load_fault = 0;
  reg_t bus_error_enable = 0;  // mbuserr[0]
  reg_t counter_enable = 0;    // mcounteren
  csr_t_p mxie;
  std::unordered_map<uint64_t, const insn_desc_t *> base;
};

Hart hart;

[[noreturn]] void fail(const char *format, ...) {
  va_list args;
  va_start(args, format);
  std::fprintf(stderr, "GS_SPIKE FAIL after %llu commits: ", static_cast<unsigned long long>(hart.commits));
  std::vfprintf(stderr, format, args);
  std::fprintf(stderr, "\n");
  va_end(args);
  std::fflush(stdout);
  std::exit(1);
}

// CSRS SPIKE DOES NOT HAVE
// Reads of mip, mxip and mbuserraddr depend on the cycle, so they return the
// value the design committed for the same instruction.
uint32_t design_value() {
  uint32_t value = 0;
  return gs::DesignTrace::get().result(hart.commits, value) ? value : 0;
}

class design_value_csr_t : public csr_t {
 public:
  design_value_csr_t(processor_t *proc, reg_t address) : csr_t(proc, address) {}

  reg_t read() const noexcept override { return design_value(); }

 protected:
  bool unlogged_write(const reg_t) noexcept override { return false; }
};

// mbuserr and mcounteren keep their written bits here. A csrs or csrc with
// rd x0 commits no register value, so the old value of the set or clear
// cannot come from the design. Only the pending bit of mbuserr depends on the
// cycle and is taken from the design's read. Without Zicntr, which
// --isa=rv32imc does not name, Spike's own mcounteren would be read-only zero.
class kept_csr_t : public csr_t {
 public:
  kept_csr_t(processor_t *proc, reg_t address) : csr_t(proc, address) {}

  reg_t read() const noexcept override {
    if (address == kCsrMbuserr) return (design_value() & kBusErrorPending) | hart.bus_error_enable;
    return hart.counter_enable;
  }

 protected:
  bool unlogged_write(const reg_t value) noexcept override {
    if (address == kCsrMbuserr) hart.bus_error_enable = value & kBusErrorEnable;
    if (address == CSR_MCOUNTEREN) hart.counter_enable = value & kCounterEnableBits;
    return address == kCsrMbuserr;
  }
};

// cycle, time, instret and their high halves are missing from Spike's map
// for the same reason. instret and instreth read Spike's own minstret, the
// others the design's value, which the commit comparison masks anyway.
class user_counter_csr_t : public csr_t {
 public:
  user_counter_csr_t(processor_t *proc, reg_t address, csr_t_p source)
      : csr_t(proc, address), source_(std::move(source)) {}

  void verify_permissions(insn_t insn, bool write) const override {
    csr_t::verify_permissions(insn, write);
    if (state->prv == PRV_U && !((hart.counter_enable >> (address & 0x1F)) & 1))
      throw trap_illegal_instruction(insn.bits());
  }

  reg_t read() const noexcept override { return source_ ? source_->read() & 0xFFFFFFFF : design_value(); }

 protected:
  bool unlogged_write(const reg_t) noexcept override { return false; }

 private:
  csr_t_p source_;
};

// mie keeps only MTIE and MEIE writable, as in the design
class masked_csr_t : public csr_t {
 public:
  masked_csr_t(processor_t *proc, reg_t address, csr_t_p base, reg_t writable)
      : csr_t(proc, address), base_(std::move(base)), writable_(writable) {}

  void verify_permissions(insn_t insn, bool write) const override { base_->verify_permissions(insn, write); }

  reg_t read() const noexcept override { return base_->read() & writable_; }

 protected:
  bool unlogged_write(const reg_t value) noexcept override {
    base_->write(value & writable_);
    return true;
  }

 private:
  csr_t_p base_;
  reg_t writable_;
};

class offset_csr_t : public csr_t {
 public:
  offset_csr_t(processor_t *proc, reg_t address, csr_t_p base, reg_t offset)
      : csr_t(proc, address), base_(std::move(base)), offset_(offset) {}

  void verify_permissions(insn_t insn, bool write) const override { base_->verify_permissions(insn, write); }

  reg_t read() const noexcept override { return (base_->read() - offset_) & 0xFFFFFFFF; }

 protected:
  bool unlogged_write(const reg_t value) noexcept override {
    base_->write(value + offset_);
    return true;
  }

 private:
  csr_t_p base_;
  reg_t offset_;
};

// INTERRUPTS THE DESIGN TOOK
bool line_enabled(unsigned line) { return (hart.mxie->read() >> line) & 1; }

void check_enabled(processor_t *p, const gs::TakenInterrupt &taken) {
  state_t *state = p->get_state();
  const gs::DesignTrace &trace = gs::DesignTrace::get();
  const reg_t code = taken.cause & ~kInterrupt;
  const bool global = state->prv != PRV_M || (state->mstatus->read() & MSTATUS_MIE);
  const reg_t mie = state->mie->read();
  const uint64_t sampled = taken.cycle - 1;
  if (!global) fail("interrupt 0x%08x taken with mstatus.MIE clear in M mode", taken.cause);

  // Lines rank above the bus error and the timer, line 0 highest
  unsigned first_line = kLines;
  if (mie & MIP_MEIP) {
    for (unsigned line = 0; line < kLines && first_line == kLines; line++)
      if (line_enabled(line) && trace.line_high(line, sampled)) first_line = line;
  }
  if (code >= kCauseLine0 && code < kCauseLine0 + kLines) {
    const unsigned line = static_cast<unsigned>(code - kCauseLine0);
    if (!(mie & MIP_MEIP) || !line_enabled(line)) fail("line %u taken while mie.MEIE or mxie[%u] is clear", line, line);
    if (!trace.line_high(line, sampled)) fail("line %u taken while irq_i[%u] was low at cycle %llu", line, line,
                                              static_cast<unsigned long long>(sampled));
    if (first_line < line) fail("line %u taken while line %u was high and enabled", line, first_line);
  } else if (code == kCauseBusError) {
    if (!hart.bus_error_enable) fail("bus error interrupt taken while mbuserr[0] is clear");
    if (first_line < kLines) fail("bus error interrupt taken while line %u was high and enabled", first_line);
  } else if (code == kCauseTimer) {
    if (!(mie & MIP_MTIP)) fail("timer interrupt taken while mie.MTIE is clear");
    if (first_line < kLines) fail("timer interrupt taken while line %u was high and enabled", first_line);
  } else {
    fail("interrupt cause 0x%08x is not one of the design's", taken.cause);
  }
}

void take_scheduled_interrupt(processor_t *p, reg_t pc) {
  const auto &interrupts = gs::DesignTrace::get().interrupts();
  if (hart.next_interrupt >= interrupts.size() || interrupts[hart.next_interrupt].commits != hart.commits) return;
  const gs::TakenInterrupt &taken = interrupts[hart.next_interrupt++];
  check_enabled(p, taken);
  if ((pc & 0xFFFFFFFF) != taken.epc)
    fail("the design took interrupt 0x%08x with mepc 0x%08x, Spike is at 0x%08llx", taken.cause, taken.epc,
         static_cast<unsigned long long>(pc));
  gs::DesignTrace::get().interrupts_taken++;
  throw trap_t(taken.cause);
}

// DATA ACCESSES
// Address of a load or store, false for any other instruction
bool data_address(processor_t *p, insn_t insn, reg_t &address, bool &store) {
  const state_t *state = p->get_state();
  const uint64_t bits = insn.bits();
  store = false;
  if ((bits & 3) == 3) {
    const unsigned opcode = bits & 0x7F;
    if (opcode == 0x03) {
      address = state->XPR[insn.rs1()] + insn.i_imm();
    } else if (opcode == 0x23) {
      address = state->XPR[insn.rs1()] + insn.s_imm();
      store = true;
    } else {
      return false;
    }
  } else {
    const unsigned form = (bits & 3) << 3 | ((bits >> 13) & 7);
    if (form == 002 || form == 006) {  // c.lw, c.sw
      address = state->XPR[insn.rvc_rs1s()] + insn.rvc_lw_imm();
      store = form == 006;
    } else if (form == 022) {  // c.lwsp
      address = state->XPR[2] + insn.rvc_lwsp_imm();
    } else if (form == 026) {  // c.swsp
      address = state->XPR[2] + insn.rvc_swsp_imm();
      store = true;
    } else {
      return false;
    }
  }
  address &= 0xFFFFFFFF;
  return true;
}

void check_data_address(processor_t *p, insn_t insn) {
  reg_t address = 0;
  bool store = false;
  if (!data_address(p, insn, address, store) || address - kItcmBase >= kItcmSize) return;

  // A misaligned access takes the misaligned cause ahead of the access
  // fault, so Spike's own alignment check must see it first.
  const reg_t size = (insn.bits() & 3) == 3 ? reg_t{1} << ((insn.bits() >> 12) & 3) : 4;
  if (address & (size - 1)) return;
  if (store) throw trap_store_access_fault(false, address, 0, 0);
  throw trap_load_access_fault(false, address, 0, 0);
}

// A DTCM word still uncorrectable after its rollback faults the next load
// that reads it. Spike's memory holds no check bits, so the fault is taken
// where the design took it, and only when the instruction is a load of that
// address.
void take_dtcm_load_fault(processor_t *p, insn_t insn, reg_t pc) {
  const auto &faults = gs::DesignTrace::get().dtcm_load_faults();
  if (hart.next_load_fault >= faults.size() || faults[hart.next_load_fault].commits != hart.commits) return;
  const gs::TakenLoadFault &fault = faults[hart.next_load_fault++];
  reg_t address = 0;
  bool store = false;
  if ((pc & 0xFFFFFFFF) != fault.epc || !data_address(p, insn, address, store) || store || address != fault.tval)
    fail("the design took a DTCM load access fault with mepc 0x%08x and mtval 0x%08x, Spike is at 0x%08llx",
         fault.epc, fault.tval, static_cast<unsigned long long>(pc));
  throw trap_load_access_fault(false, address, 0, 0);
}

// EVERY INSTRUCTION
const insn_desc_t *base_entry(processor_t *p, insn_t insn) {
  const uint64_t bits = insn.bits();
  const auto found = hart.base.find(bits);
  if (found != hart.base.end()) return found->second;
  const auto entry = std::find_if(p->instructions.begin(), p->instructions.end(),
                                  [bits](const insn_desc_t &desc) { return (bits & desc.mask) == desc.match; });
  if (entry == p->instructions.end()) fail("no base entry for instruction 0x%08llx", static_cast<unsigned long long>(bits));
  hart.base[bits] = &*entry;
  return &*entry;
}

// Spike builds its CSR map after the extensions are reset, so the design's
// CSRs go in when the program starts.
void install_csrs(processor_t *p) {
  state_t *state = p->get_state();
  hart.mxie = std::make_shared<basic_csr_t>(p, kCsrMxie, 0);
  state->csrmap[kCsrMxie] = hart.mxie;
  for (const reg_t address : {reg_t{CSR_MIP}, kCsrMxip, kCsrMbuserraddr})
    state->csrmap[address] = std::make_shared<design_value_csr_t>(p, address);
  for (const reg_t address : {reg_t{CSR_MCOUNTEREN}, kCsrMbuserr})
    state->csrmap[address] = std::make_shared<kept_csr_t>(p, address);
  state->csrmap[CSR_MIE] =
      std::make_shared<masked_csr_t>(p, CSR_MIE, state->csrmap[CSR_MIE], MIP_MTIP | MIP_MEIP);

  // minstret has counted the boot ROM, which the design does not have
  state->csrmap[CSR_MINSTRET] = std::make_shared<offset_csr_t>(p, CSR_MINSTRET, state->csrmap[CSR_MINSTRET], hart.boot);

  // User counters
  const std::pair<reg_t, csr_t_p> counters[] = {
      {CSR_CYCLE, nullptr},  {CSR_TIME, nullptr},  {CSR_INSTRET, state->csrmap[CSR_MINSTRET]},
      {CSR_CYCLEH, nullptr}, {CSR_TIMEH, nullptr}, {CSR_INSTRETH, state->csrmap[CSR_MINSTRETH]}};
  for (const auto &[address, source] : counters)
    state->csrmap[address] = std::make_shared<user_counter_csr_t>(p, address, source);
}

reg_t execute(processor_t *p, insn_t insn, reg_t pc) {
  if (!hart.started && (pc & 0xFFFFFFFF) == kResetPc) {
    hart.started = true;
    install_csrs(p);
  }
  if (hart.started) {
    take_scheduled_interrupt(p, pc);
    if ((pc & 0xFFFFFFFF) - kItcmBase >= kItcmSize) throw trap_instruction_access_fault(false, pc, 0, 0);
    check_data_address(p, insn);
    take_dtcm_load_fault(p, insn, pc);

    // Spike would sleep in wfi until its own mip wakes it, which never
    // happens here, so in M mode wfi commits as a nop and the design's trace
    // places the interrupt that ends the wait.
    if (insn.bits() == kWfi && p->get_state()->prv == PRV_M) {
      hart.commits++;
      return pc + 4;
    }
  }
  const insn_func_t base = base_entry(p, insn)->func(p->get_xlen(), p->extension_enabled('E'),
                                                     p->get_log_commits_enabled());
  try {
    const reg_t next = base(p, insn, pc);
    if (next != kSerializeBefore) ++(hart.started ? hart.commits : hart.boot);
    return next;
  } catch (trap_t &) {
    throw;
  } catch (...) {
    // wfi leaves through Spike's own exception type after it has committed
    if (hart.started) hart.commits++;
    throw;
  }
}

class gs_hart_t : public extension_t {
 public:
  std::vector<insn_desc_t> get_instructions(const processor_t &) override {
    return {{0, 0, execute, execute, execute, execute, execute, execute, execute, execute}};
  }

  std::vector<disasm_insn_t *> get_disasms(const processor_t *) override { return {}; }

  const char *name() const override { return "gs_hart"; }

  void reset(processor_t &) override { hart = Hart(); }
};

}  // namespace

REGISTER_EXTENSION(gs_hart, []() { return new gs_hart_t(); })
