// Test registry and helpers shared by the test files
#pragma once
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "tb_harness.h"

namespace tb {

// Window of the slot shares in cycles, and the vector slots it holds
constexpr long kShareWindow = 16384;
constexpr long kShareSlots = kShareWindow / 4;

using TestFn = void (*)(Harness &);
const std::map<std::string, TestFn> &tests();

// A test file outside tb_tests.cpp adds its tests with a file-scope
// TestRegistration object each.
struct TestRegistration {
  TestRegistration(const char *name, TestFn fn);
};

jmd::Mode make_mode(int nr, int nt, int mod, int k, int scale = 16, int clamp = 127);
jmd::Mode random_mode(Harness &h);
Channel random_channel(Harness &h, double snr_lo = 0, double snr_hi = 25);
CtxSetup setup_of(const jmd::Mode &m);
std::string mode_text(const jmd::Mode &m);
std::string ctx_name(int ctx);

// A fraction as a percentage with two decimals
std::string pct(double v);

// Fails the test when the stimulus did not reach the case it was built for
void expect_stat(Harness &h, bool ok, const std::string &what);

// Egress words of a group of `vectors` LLR vectors, and the minimum egress
// reserve of a mode in pages, ceil(G / 16) + 1 for a 16-vector group of G words
int words_of(const jmd::Mode &m, int vectors);
int min_reserve(const jmd::Mode &m);

// POOLS[15:8] while no context holds a shared a priori page
uint32_t idle_apri_pages(int num_ctx);

// Vectors of a sequence of blocks that issue into `words` free egress words,
// groups of 16 in order, up to the first group that does not fit
long vectors_that_fit(const jmd::Mode &m, const std::vector<int> &lengths, int words);
// STAT_VEC once it has stopped moving, with the LLR credits withheld
uint32_t settled_stat_vec(Harness &h, int ctx);

// Lowest and highest slot share of a context in windows of kShareWindow cycles
// starting every 16 cycles from `from` to `to`, counted from its sorted vector cycles
struct ShareRange {
  double lo = 1e9;
  double hi = -1e9;
  long lo_cycle = 0;
  int windows = 0;
};
ShareRange vector_share(const std::vector<long> &cycles, long from, long to);

uint32_t read_ctx(Harness &h, int ctx, uint32_t offset);
void wait_pending_clear(Harness &h, int ctx);
void clear_stats(Harness &h, int ctx);
void restart_ctx(Harness &h, int ctx);

// The context goes FAULTED with FAULT equal to `cause`, EVENT.FAULT and its
// IRQ_STATUS bit set, and o_irq high as well when `irq` is set
void expect_fault(Harness &h, int ctx, uint32_t cause, bool irq = false);

// While `on` is set for it, the LLR sink of each listed context withholds for
// 300 to 3,000 cycles, then grants for 50 to 400, switching at `phase_end`
struct WithholdToggle {
  std::vector<bool> on;
  std::vector<long> phase_end;
};
std::shared_ptr<WithholdToggle> toggle_withhold(Harness &h, const std::vector<int> &ctxs);

// An LLR beat offered while TREADY is low must stay on the bus unchanged until
// taken. `held` counts the cycles a beat waited, `longest` the longest wait.
struct HoldWatch {
  bool waiting = false;
  Ports beat;
  long held = 0;
  long run = 0;
  long longest = 0;
};
std::shared_ptr<HoldWatch> watch_llr_hold(Harness &h);

}  // namespace tb
