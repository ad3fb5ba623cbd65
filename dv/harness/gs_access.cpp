#include "gs_access.h"

#include <algorithm>
#include <cstdlib>

#include "verilated.h"
#include "verilated_syms.h"

namespace gs {

static std::string readable(const std::string &name) {
  std::string text = name;
  for (const auto &[from, to] : {std::pair<std::string, std::string>{"__BRA__", "["}, {"__KET__", "]"},
                                 {"__DOT__", "."}}) {
    for (size_t at = text.find(from); at != std::string::npos; at = text.find(from, at))
      text.replace(at, from.size(), to);
  }
  if (text.rfind("TOP.", 0) == 0) text.erase(0, 4);
  return text;
}

void Access::build() {
  scopes_.clear();
  const VerilatedScopeNameMap *map = Verilated::threadContextp()->scopeNameMap();
  if (!map) return;
  for (const auto &entry : *map) scopes_[readable(entry.first)] = entry.second;
}

uint8_t *Access::element(const std::string &scope, const std::string &name, int index, unsigned &bits,
                         std::string &error) const {
  const auto found = scopes_.find(scope);
  if (found == scopes_.end()) {
    error = "no public scope " + scope;
    return nullptr;
  }
  VerilatedVar *var = found->second->varFind(name.c_str());
  if (!var) {
    error = "no public signal " + scope + "." + name;
    return nullptr;
  }
  bits = var->entBits();
  void *data = var->datap();
  if (index >= 0) {
    if (var->udims() < 1) {
      error = scope + "." + name + " is not an array";
      return nullptr;
    }
    data = var->datapAdjustIndex(data, 1, index);
    if (!data) {
      error = "index " + std::to_string(index) + " out of range for " + scope + "." + name;
      return nullptr;
    }
  } else if (var->udims() != 0) {
    error = scope + "." + name + " is an array, give an index";
    return nullptr;
  }
  return static_cast<uint8_t *>(data);
}

bool Access::write_tcm(bool instruction, uint32_t word_address, uint64_t codeword, std::string &error) const {
  const std::string scope = std::string(instruction ? "gs_subsystem.u_itcm" : "gs_subsystem.u_dtcm") +
                            ".g_bank[" + std::to_string((word_address >> 11) & 7u) + "].u_ram";
  unsigned bits = 0;
  uint8_t *data = element(scope, "mem", static_cast<int>(word_address & 0x7FFu), bits, error);
  if (!data) return false;
  if (bits != 39) {
    error = scope + ".mem is " + std::to_string(bits) + " bits wide, expected 39";
    return false;
  }
  *reinterpret_cast<uint64_t *>(data) = codeword & ((uint64_t{1} << 39) - 1);
  return true;
}

bool Access::array_element(const std::string &target, uint8_t *&data, unsigned &bits, std::string &error) const {
  std::string path = target;
  std::vector<int> indices;
  while (!path.empty() && path.back() == ']') {
    const size_t open = path.rfind('[');
    if (open == std::string::npos) break;
    indices.insert(indices.begin(), std::atoi(path.c_str() + open + 1));
    path.erase(open);
  }
  const size_t dot = path.rfind('.');
  if (dot == std::string::npos || indices.empty()) {
    error = "bad target " + target;
    return false;
  }
  const std::string scope = path.substr(0, dot);
  const std::string name = path.substr(dot + 1);
  const auto found = scopes_.find(scope);
  if (found == scopes_.end()) {
    error = "no public scope " + scope;
    return false;
  }
  VerilatedVar *var = found->second->varFind(name.c_str());
  if (!var) {
    error = "no public signal " + scope + "." + name;
    return false;
  }
  if (var->udims() != static_cast<int>(indices.size())) {
    error = target + " needs " + std::to_string(var->udims()) + " indices";
    return false;
  }
  void *element = var->datap();
  for (size_t dimension = 0; dimension < indices.size() && element; dimension++)
    element = var->datapAdjustIndex(element, static_cast<int>(dimension) + 1, indices[dimension]);
  if (!element) {
    error = "index out of range in " + target;
    return false;
  }
  data = static_cast<uint8_t *>(element);
  bits = var->entBits();
  return true;
}

unsigned Access::array_length(const std::string &target, std::string &error) const {
  std::string path = target;
  const size_t open = path.rfind('[');
  if (open != std::string::npos) path.erase(open);
  const size_t dot = path.rfind('.');
  const auto found = dot == std::string::npos ? scopes_.end() : scopes_.find(path.substr(0, dot));
  VerilatedVar *var = found == scopes_.end() ? nullptr : found->second->varFind(path.substr(dot + 1).c_str());
  if (!var || var->udims() != 1) {
    error = "no one-dimensional public array for " + target;
    return 0;
  }
  return static_cast<unsigned>(var->elements(1));
}

bool Access::flip(const std::string &target, char replica, unsigned bit, std::string &error) const {
  uint8_t *data = nullptr;
  unsigned bits = 0;
  if (replica == 'a' || replica == 'b' || replica == 'c') {
    data = element(target, std::string("rep_") + replica + "_q", -1, bits, error);
  } else if (!array_element(target, data, bits, error)) {
    data = nullptr;
  }
  if (!data) return false;
  if (bit >= bits) {
    error = "bit " + std::to_string(bit) + " outside " + std::to_string(bits) + "-bit " + target;
    return false;
  }
  data[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
  return true;
}

uint64_t Access::read_word(const std::string &target, std::string &error) const {
  uint8_t *data = nullptr;
  unsigned bits = 0;
  if (!array_element(target, data, bits, error)) return 0;
  uint64_t value = 0;
  for (unsigned byte = 0; byte < (bits + 7) / 8 && byte < 8; byte++) value |= static_cast<uint64_t>(data[byte]) << (8 * byte);
  return bits >= 64 ? value : value & ((uint64_t{1} << bits) - 1);
}

std::vector<TmrRegister> Access::tmr_registers() const {
  std::vector<TmrRegister> list;
  for (const auto &[path, scope] : scopes_) {
    VerilatedVar *var = scope->varFind("rep_a_q");
    if (var && scope->varFind("rep_b_q") && scope->varFind("rep_c_q"))
      list.push_back({path, var->entBits()});
  }
  return list;
}

}  // namespace gs
