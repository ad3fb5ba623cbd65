// Upset tests of one voted register through Verilator public access.
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <string>

#include "Vtb_gs_tmr_reg.h"
#include "Vtb_gs_tmr_reg___024root.h"
#include "verilated.h"

namespace {

constexpr uint8_t kResetValue = 0xA5;

struct Bench {
  VerilatedContext context;
  Vtb_gs_tmr_reg top{&context};
  uint64_t cycle = 0;
  int failures = 0;
  int checks = 0;

  CData& replica(int index) {
    auto* root = top.rootp;
    if (index == 0) return root->tb_gs_tmr_reg__DOT__dut__DOT__rep_a_q;
    if (index == 1) return root->tb_gs_tmr_reg__DOT__dut__DOT__rep_b_q;
    return root->tb_gs_tmr_reg__DOT__dut__DOT__rep_c_q;
  }

  void step() {
    top.clk_i = 0;
    top.eval();
    top.clk_i = 1;
    top.eval();
    cycle++;
  }

  void expect(bool condition, const std::string& what) {
    checks++;
    if (!condition) {
      failures++;
      std::printf("FAIL cycle %llu: %s (q=%02x)\n", (unsigned long long)cycle, what.c_str(), top.q_o);
    }
  }

  void reset() {
    top.rst_ni = 0;
    top.en_i = 0;
    step();
    step();
    top.rst_ni = 1;
    top.eval();
  }
};

uint32_t seed_from_name(const std::string& name) {
  uint32_t hash = 2166136261u;
  for (char c : name) hash = (hash ^ static_cast<uint8_t>(c)) * 16777619u;
  return hash;
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench;
  bench.context.commandArgs(argc, argv);
  bench.context.randReset(2);
  std::mt19937 rng(seed_from_name("tmr-every-replica-bit"));
  int cases = 0;

  // RESET FROM RANDOM STATE
  bench.top.clk_i = 0;
  bench.top.eval();
  bench.reset();
  for (int index = 0; index < 3; index++) bench.expect(bench.replica(index) == kResetValue, "reset reaches replica");
  bench.expect(bench.top.q_o == kResetValue && !bench.top.err_o, "voted reset value");

  // ONE UPSET, EVERY REPLICA, EVERY BIT, ENABLE LOW AND HIGH
  for (int enable = 0; enable < 2; enable++) {
    for (int index = 0; index < 3; index++) {
      for (int bit = 0; bit < 8; bit++) {
        uint8_t value = rng() & 0xFF;
        bench.top.en_i = 1;
        bench.top.d_i = value;
        bench.step();
        bench.top.en_i = enable;
        uint8_t next = rng() & 0xFF;
        bench.top.d_i = next;
        uint8_t expected_after = enable ? next : value;

        bench.replica(index) ^= (1u << bit);
        bench.top.eval();
        bench.expect(bench.top.q_o == value, "voted value holds in the upset cycle");
        bench.expect(bench.top.err_o, "disagreement flagged");
        bench.step();
        bench.expect(bench.top.q_o == expected_after, "voted value after the edge");
        bench.expect(!bench.top.err_o, "replicas agree one cycle later");
        for (int other = 0; other < 3; other++)
          bench.expect(bench.replica(other) == expected_after, "replica reloaded");
        cases++;
      }
    }
  }

  // TWO REPLICAS OF ONE BIT IN SUCCESSIVE CYCLES
  for (int first = 0; first < 3; first++) {
    for (int second = 0; second < 3; second++) {
      if (first == second) continue;
      for (int bit = 0; bit < 8; bit++) {
        uint8_t value = rng() & 0xFF;
        bench.top.en_i = 1;
        bench.top.d_i = value;
        bench.step();
        bench.top.en_i = 0;
        bench.replica(first) ^= (1u << bit);
        bench.top.eval();
        bench.step();
        bench.replica(second) ^= (1u << bit);
        bench.top.eval();
        bench.expect(bench.top.q_o == value, "second upset masked");
        bench.step();
        bench.expect(bench.top.q_o == value && !bench.top.err_o, "clean after two upsets");
        cases++;
      }
    }
  }

  // UPSETS ON EVERY BIT AT ONCE, ONE REPLICA PER BIT
  for (int round = 0; round < 64; round++) {
    uint8_t value = rng() & 0xFF;
    bench.top.en_i = 1;
    bench.top.d_i = value;
    bench.step();
    bench.top.en_i = 0;
    for (int bit = 0; bit < 8; bit++) bench.replica(rng() % 3) ^= (1u << bit);
    bench.top.eval();
    bench.expect(bench.top.q_o == value, "one replica per bit flipped");
    bench.step();
    bench.expect(bench.top.q_o == value && !bench.top.err_o, "all bits restored");
    cases++;
  }

  // RESET WITH A PENDING UPSET
  bench.replica(1) ^= 0x10;
  bench.reset();
  for (int index = 0; index < 3; index++) bench.expect(bench.replica(index) == kResetValue, "reset clears the upset");

  // THE CHECK CAN FAIL: two replicas of one bit in the same cycle do move the vote
  bench.top.en_i = 0;
  bench.top.eval();
  uint8_t before = bench.top.q_o;
  bench.replica(0) ^= 0x01;
  bench.replica(2) ^= 0x01;
  bench.top.eval();
  bench.expect(bench.top.q_o == (before ^ 0x01), "double upset is visible, so the checks can fail");
  bench.reset();

  bench.top.final();
  std::printf("%d upset cases, %d checks\n", cases, bench.checks);
  std::printf("%d passed, %d failed\n", bench.checks - bench.failures, bench.failures);
  return bench.failures ? 1 : 0;
}
