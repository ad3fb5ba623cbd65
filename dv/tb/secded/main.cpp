// SEC-DED tests: encoding against the specified columns, every single and double error.
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "Vtb_gs_secded.h"
#include "verilated.h"

namespace {

// Columns as the specification states them: odd weight of at least three,
// weight three in numeric order, then five, then seven.
std::vector<uint8_t> specified_columns() {
  std::vector<uint8_t> columns;
  for (int weight = 3; weight <= 7; weight += 2)
    for (int value = 1; value < 128; value++)
      if (__builtin_popcount(value) == weight) columns.push_back(static_cast<uint8_t>(value));
  return columns;
}

uint64_t reference_encode(uint64_t data, int data_width, const std::vector<uint8_t>& columns) {
  uint8_t check = 0;
  for (int bit = 0; bit < data_width; bit++)
    if ((data >> bit) & 1) check ^= columns[bit];
  return (static_cast<uint64_t>(check) << data_width) | data;
}

uint32_t seed_from_name(const std::string& name) {
  uint32_t hash = 2166136261u;
  for (char c : name) hash = (hash ^ static_cast<uint8_t>(c)) * 16777619u;
  return hash;
}

struct Tally {
  long checks = 0;
  long failures = 0;
  void expect(bool condition, const char* what, uint64_t code) {
    checks++;
    if (!condition && failures++ < 20) std::printf("FAIL %s code=%011llx\n", what, (unsigned long long)code);
  }
};

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Vtb_gs_secded top{&context};
  const auto columns = specified_columns();
  Tally tally;

  struct Code {
    const char* name;
    int data_width;
    const char* seed;
  };
  const Code codes[] = {{"word", 32, "secded-word-patterns"}, {"journal", 38, "secded-journal-patterns"}};

  for (const auto& code : codes) {
    std::mt19937_64 rng(seed_from_name(code.seed));
    const int code_width = code.data_width + 7;
    const uint64_t data_mask = (1ull << code.data_width) - 1;
    const bool is_word = code.data_width == 32;

    auto encode = [&](uint64_t data) {
      if (is_word) {
        top.word_data_i = static_cast<uint32_t>(data);
      } else {
        top.journal_data_i = data;
      }
      top.eval();
      return is_word ? static_cast<uint64_t>(top.word_code_o) : static_cast<uint64_t>(top.journal_code_o);
    };
    auto decode = [&](uint64_t codeword, uint64_t& data, bool& single, bool& dbl) {
      if (is_word) {
        top.word_code_i = codeword;
        top.eval();
        data = top.word_data_o;
        single = top.word_single_o;
        dbl = top.word_double_o;
      } else {
        top.journal_code_i = codeword;
        top.eval();
        data = top.journal_data_o;
        single = top.journal_single_o;
        dbl = top.journal_double_o;
      }
    };

    std::vector<uint64_t> words = {0, data_mask, 1, 1ull << (code.data_width - 1)};
    for (int index = 0; index < 200; index++) words.push_back(rng() & data_mask);

    for (uint64_t data : words) {
      const uint64_t codeword = encode(data);
      tally.expect(codeword == reference_encode(data, code.data_width, columns), "encoding matches the specified columns", codeword);

      uint64_t seen = 0;
      bool single = false;
      bool dbl = false;
      decode(codeword, seen, single, dbl);
      tally.expect(seen == data && !single && !dbl, "clean word passes", codeword);

      for (int first = 0; first < code_width; first++) {
        decode(codeword ^ (1ull << first), seen, single, dbl);
        tally.expect(seen == data && single && !dbl, "single error corrected", codeword ^ (1ull << first));
        for (int second = first + 1; second < code_width; second++) {
          const uint64_t corrupted = codeword ^ (1ull << first) ^ (1ull << second);
          decode(corrupted, seen, single, dbl);
          tally.expect(dbl && !single, "double error detected", corrupted);
        }
      }
    }
    std::printf("%s code: %zu words, every single and double error\n", code.name, words.size());
  }

  top.final();
  std::printf("%ld passed, %ld failed\n", tally.checks - tally.failures, tally.failures);
  return tally.failures ? 1 : 0;
}
