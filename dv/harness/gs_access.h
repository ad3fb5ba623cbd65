#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

class VerilatedScope;
class VerilatedVar;

namespace gs {

struct TmrRegister {
  std::string path;  // gs_subsystem.u_core.u_frontend.u_pc
  unsigned width;
};

// Test access through the Verilator scope table. Scope names are kept in
// the hierarchical form of the interface specification, with generate
// indices in brackets.
class Access {
 public:
  void build();

  // Element pointer and width of path[index], index -1 for a plain signal.
  uint8_t *element(const std::string &scope, const std::string &name, int index, unsigned &bits,
                   std::string &error) const;

  bool write_tcm(bool instruction, uint32_t word_address, uint64_t codeword, std::string &error) const;

  // Inverts one bit. target is a gs_tmr_reg path with replica a, b or c, or
  // an array element path with replica '-'.
  bool flip(const std::string &target, char replica, unsigned bit, std::string &error) const;

  std::vector<TmrRegister> tmr_registers() const;

 private:
  std::map<std::string, const VerilatedScope *> scopes_;
};

}  // namespace gs
