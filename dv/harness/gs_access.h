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

  // Codeword of an array element path such as bank_q[1][5], up to 64 bits.
  uint64_t read_word(const std::string &target, std::string &error) const;

  // Number of elements of a one-dimensional array, given as path or path[*].
  unsigned array_length(const std::string &target, std::string &error) const;

  std::vector<TmrRegister> tmr_registers() const;

 private:
  bool array_element(const std::string &target, uint8_t *&data, unsigned &bits, std::string &error) const;

  std::map<std::string, const VerilatedScope *> scopes_;
};

}  // namespace gs
