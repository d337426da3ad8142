// Committed shares: a commitment withdrawn, every context committed, RATE writes refused
#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "tb_latency.h"
#include "tb_tests.h"

namespace tb {

namespace {

using jmd::Mode;

// Committed region: a committed context adds 2 R + 3 to a sum of at most
// reg::kRateTermSumMax, and its ceiling is 0 or at least R + reg::kRateCeilMargin
int rate_term(int committed) { return committed > 0 ? 2 * committed + 3 : 0; }

bool ceiling_allowed(int committed, int ceiling) {
  return committed == 0 || ceiling == 0 || ceiling >= committed + int(reg::kRateCeilMargin);
}

// Wait from a RATE write of 0 to the context's next group, with the other
// contexts uncommitted: the group in progress and one group of every other context
long removed_wait_max(int num_ctx) { return 64L * (num_ctx + 2); }

uint32_t rate_word(int committed, int ceiling) { return uint32_t(committed) | uint32_t(ceiling) << 16; }

// Vector issues reported by the latency monitor, in the harness cycle that sampled them
class IssueLog {
 public:
  static std::shared_ptr<IssueLog> attach(Harness &h) {
    std::shared_ptr<IssueLog> log(new IssueLog(h.num_ctx));
    Env &env = h.env;
    latency_log().on_issue = [log, &env](int ctx, bool group_first) {
      log->vectors.at(ctx).push_back(env.cycle());
      if (group_first) log->groups.at(ctx).push_back(env.cycle());
    };
    return log;
  }

  // Vectors of the context issued in cycles from first up to, not including, last
  long count(int ctx, long first, long last) const {
    const auto &v = vectors[ctx];
    return std::lower_bound(v.begin(), v.end(), last) - std::lower_bound(v.begin(), v.end(), first);
  }

  // First group of the context issued in or after the cycle, or -1
  long group_from(int ctx, long cycle) const {
    const auto &g = groups[ctx];
    const auto it = std::lower_bound(g.begin(), g.end(), cycle);
    return it == g.end() ? -1 : *it;
  }

  std::vector<std::vector<long>> vectors;
  std::vector<std::vector<long>> groups;

 private:
  explicit IssueLog(int num_ctx) : vectors(num_ctx), groups(num_ctx) {}
};

// Cycle in which a register write had both its address and its data accepted.
// The driver starts an access only after the previous response, so the write
// takes effect two cycles later.
class WriteWatch {
 public:
  static std::shared_ptr<WriteWatch> attach(Harness &h) {
    std::shared_ptr<WriteWatch> watch(new WriteWatch());
    Env &env = h.env;
    env.every_cycle([watch, &env] { watch->observe(env.ports(), env.cycle()); });
    return watch;
  }

  void arm(uint32_t addr) {
    addr_ = addr;
    address_ = data_ = accepted = -1;
  }
  long effect() const { return accepted < 0 ? -1 : accepted + 2; }

  long accepted = -1;

 private:
  void observe(const Ports &p, long now) {
    if (addr_ == ~0u || accepted >= 0) return;
    if (address_ < 0 && p.s_awvalid && p.s_awready && p.s_awaddr == addr_) address_ = now;
    if (data_ < 0 && p.s_wvalid && p.s_wready) data_ = now;
    if (address_ >= 0 && data_ >= 0) accepted = std::max(address_, data_);
  }

  uint32_t addr_ = ~0u;
  long address_ = -1;
  long data_ = -1;
};

// Small mode, so a QR job is short and a 128-vector block is mostly slots
Mode share_mode() { return make_mode(4, 2, 0, 4); }

void setup_backlogged(Harness &h, const std::vector<int> &ctxs, const std::vector<int> &weights) {
  h.memory.latency_min = 10;
  h.memory.latency_max = 40;
  for (size_t i = 0; i < ctxs.size(); i++) {
    CtxSetup s = setup_of(share_mode());
    s.weight = weights[i];
    s.ring_log2 = 5;
    s.axi_limit = 4;
    h.dec.window[ctxs[i]] = 4096;
    h.setup(ctxs[i], s);
  }
}

// Keeps three blocks queued for every context while feeding is set
std::shared_ptr<bool> keep_backlogged(Harness &h, const std::vector<int> &ctxs, int length = 128) {
  auto feeding = std::make_shared<bool>(true);
  h.env.every_cycle([&h, ctxs, feeding, length] {
    if (!*feeding) return;
    for (int c : ctxs)
      while (h.sb.pending(c) < 3) h.send(c, length, random_channel(h, 5, 20));
  });
  return feeding;
}

void wait_blocks(Harness &h, const std::vector<int> &ctxs, long blocks) {
  h.env.wait_until([&] {
    for (int c : ctxs)
      if (h.sb.blocks_done[c] < blocks) return false;
    return true;
  }, 200000 * blocks, "the first blocks of every context");
}

// Every vector the scoreboard saw leave was issued once, as the monitor reported
void check_issue_log(Harness &h, const IssueLog &log, const std::vector<int> &ctxs) {
  for (int c : ctxs)
    if (long(log.vectors[c].size()) != h.sent_counts[c].vectors)
      h.env.fail(ctx_name(c) + ": the monitor reported " + std::to_string(log.vectors[c].size()) +
                 " vector issues for " + std::to_string(h.sent_counts[c].vectors) + " vectors sent");
}

std::vector<int> all_contexts(const Harness &h) {
  std::vector<int> ctxs;
  for (int c = 0; c < h.num_ctx; c++) ctxs.push_back(c);
  return ctxs;
}

// ---------------------------------------------------------------------------
// A context committed to 25% with weight 1 beside uncommitted contexts of
// weight 16 has its RATE set back to 0 a few slots into one of its groups. Its
// next group must start within 64 (NUM_CTX + 2) cycles of the cycle the write
// takes effect.

void test_rate_removed(Harness &h) {
  h.start();
  const std::vector<int> ctxs = all_contexts(h);
  std::vector<int> weights(h.num_ctx, 16);
  weights[0] = 1;
  setup_backlogged(h, ctxs, weights);
  auto issues = IssueLog::attach(h);
  auto watch = WriteWatch::attach(h);
  const uint32_t rate_addr = reg::ctx(0, reg::kRate);
  auto feeding = keep_backlogged(h, ctxs);
  wait_blocks(h, ctxs, 1);

  const int trials = h.num_ctx == 16 ? 3 : 6;
  const long wait_max = removed_wait_max(h.num_ctx);
  const long give_up = 40 * wait_max;
  long worst = 0;
  int unserved = 0;
  std::vector<std::string> late;
  for (int trial = 0; trial < trials; trial++) {
    h.regs.write(rate_addr, 64);
    h.expect_reg(rate_addr, 64, "ctx=0 RATE");

    // Two windows on the committed share bring the deficit to its floor
    const long lived = h.env.cycle();
    h.env.run(2 * kShareWindow);
    const double share = double(issues->count(0, lived, h.env.cycle())) / (double(h.env.cycle() - lived) / 4);

    // The write takes effect inside a 16-vector group of the context, so its
    // next group is picked after the write
    const size_t groups = issues->groups[0].size();
    h.env.wait_until([&] { return issues->groups[0].size() > groups; }, 4 * kShareWindow,
                     "a group of the committed context");
    const long started = issues->groups[0].back();
    const int delay = h.env.uniform(0, 40);
    h.env.run(delay);
    h.regs.wait_idle();
    watch->arm(rate_addr);
    h.regs.write(rate_addr, 0);
    if (watch->accepted < 0) h.env.fail("the RATE write was not seen at the register port");
    const long effect = watch->effect();
    if (effect - started > 56)
      h.env.fail("the RATE write took effect " + std::to_string(effect - started) +
                 " cycles after the group started, past its last vector");
    h.env.wait_until([&] { return issues->group_from(0, effect) >= 0 || h.env.cycle() - effect > give_up; },
                     give_up + 16, "the context's next group");
    const long next = issues->group_from(0, effect);
    const long wait = next - effect;
    const std::string outcome = next < 0 ? "no group within " + std::to_string(give_up) + " cycles"
                                         : "next group after " + std::to_string(wait) + " cycles";
    char line[256];
    std::snprintf(line, sizeof line,
                  "trial %d: %s of the slots over the two windows before, RATE 0 in effect at cycle %ld, %d cycles "
                  "after a group started, %s",
                  trial, pct(share).c_str(), effect, delay, outcome.c_str());
    std::printf("rate_removed: %s\n", line);
    if (next < 0 || wait > wait_max) late.push_back(line);
    if (next < 0) unserved++;
    else worst = std::max(worst, wait);
  }
  *feeding = false;
  h.finish_clean(ctxs);
  check_issue_log(h, *issues, ctxs);

  std::printf("rate_removed: ctx 0 committed to 25%% with weight 1 beside %d contexts of weight 16, RATE set to 0 "
              "%d times: worst wait for its next group %ld cycles over the removals served, %d removals not served "
              "within %ld cycles (bound %ld)\n",
              h.num_ctx - 1, trials, worst, unserved, give_up, wait_max);
  if (!late.empty())
    h.env.fail(std::to_string(late.size()) + " removals waited past " + std::to_string(wait_max) +
               " cycles, first " + late.front());
}

// ---------------------------------------------------------------------------
// Every context committed, the committed terms adding up to exactly the
// limit, in a mix of rates, weights and ceilings. Each context must get its
// committed share of the slots in every 16,384-cycle window.

// Rates whose terms 2 R + 3 add up to the limit (232 in all for 16 contexts,
// 250 for 4). Context 0 holds half, and the others differ in pairs.
std::vector<int> mixed_rates(int num_ctx) {
  const int total = (int(reg::kRateTermSumMax) - 3 * num_ctx) / 2;
  std::vector<int> rates(num_ctx, 0);
  rates[0] = total / 2;
  const int rest = total - rates[0];
  const int others = num_ctx - 1;
  const int base = rest / others;
  for (int c = 1; c < num_ctx; c++) rates[c] = base + (c <= rest % others ? 1 : 0);
  for (int pair = 0; 2 * pair + 2 < num_ctx; pair++) {
    const int shift = (pair % 3) * base / 3;
    rates[2 * pair + 1] += shift;
    rates[2 * pair + 2] -= shift;
  }
  return rates;
}

void test_iso_committed_all(Harness &h) {
  h.start();
  const std::vector<int> ctxs = all_contexts(h);
  const std::vector<int> rates = mixed_rates(h.num_ctx);
  std::vector<int> weights, ceilings;
  int terms = 0, sum = 0;
  for (int c : ctxs) {
    weights.push_back(h.env.uniform(1, 16));
    // Odd contexts run against the lowest ceiling the rule allows
    ceilings.push_back(c % 2 ? rates[c] + int(reg::kRateCeilMargin) : 0);
    terms += rate_term(rates[c]);
    sum += rates[c];
  }
  if (terms != int(reg::kRateTermSumMax))
    h.env.fail("the committed terms add up to " + std::to_string(terms) + ", not to the limit");
  setup_backlogged(h, ctxs, weights);
  for (int c : ctxs) {
    const uint32_t addr = reg::ctx(c, reg::kRate);
    h.regs.write(addr, rate_word(rates[c], ceilings[c]));
    h.expect_reg(addr, rate_word(rates[c], ceilings[c]), ctx_name(c) + " RATE");
  }
  auto issues = IssueLog::attach(h);
  auto feeding = keep_backlogged(h, ctxs);

  // The windows start once the first QR jobs of every context, all due at once,
  // are behind. The windows from the first block on are printed, not checked.
  wait_blocks(h, ctxs, 1);
  const long early = h.env.cycle();
  wait_blocks(h, ctxs, 2);
  const long from = h.env.cycle();
  h.env.run((h.num_ctx == 16 ? 3 : 6) * kShareWindow + 64);
  const long to = h.env.cycle();
  *feeding = false;
  h.finish_clean(ctxs);
  check_issue_log(h, *issues, ctxs);

  double worst_ratio = 1e9;
  int worst_ctx = 0;
  std::vector<std::string> short_of;
  for (int c : ctxs) {
    const ShareRange w = vector_share(issues->vectors[c], from, to);
    if (w.windows == 0) h.env.fail("no complete 16,384-cycle window in the steady state");
    const ShareRange e = vector_share(issues->vectors[c], early, to);
    const double target = rates[c] / 256.0;
    std::printf("committed_all: ctx %d: worst window from cycle %ld on, not checked: %s from cycle %ld (%.3f of R)\n",
                c, early, pct(e.lo).c_str(), e.lo_cycle, e.lo / target);
    const double overall = double(issues->count(c, from, to)) / (double(to - from) / 4);
    char line[256];
    std::snprintf(line, sizeof line,
                  "ctx %d: R %d (%s), C %d, weight %d: worst window %s from cycle %ld (%.3f of R), %s over the run",
                  c, rates[c], pct(target).c_str(), ceilings[c], weights[c], pct(w.lo).c_str(), w.lo_cycle,
                  w.lo / target, pct(overall).c_str());
    std::printf("committed_all: %s\n", line);
    if (w.lo / target < worst_ratio) {
      worst_ratio = w.lo / target;
      worst_ctx = c;
    }
    if (w.lo < target) short_of.push_back(line);
  }
  std::printf("committed_all: %d contexts committed to %d/256 in all (terms 2 R + 3 adding up to %d), vector issues "
              "in 16,384-cycle windows every 16 cycles from %ld to %ld: worst %.3f of the committed share (ctx %d)\n",
              h.num_ctx, sum, terms, from, to, worst_ratio, worst_ctx);
  if (!short_of.empty())
    h.env.fail(std::to_string(short_of.size()) + " contexts got less than their committed share in a window, first " +
               short_of.front());
}

// ---------------------------------------------------------------------------
// RATE writes that would leave the guaranteed region are refused with
// EVENT.RATE_ERR and leave the register as it was

struct RateChecker {
  Harness &h;
  std::shared_ptr<WriteWatch> watch;
  std::vector<uint32_t> rate;
  std::vector<std::string> wrong;

  // Committed terms of the other contexts
  int others(int ctx) const {
    int sum = 0;
    for (size_t c = 0; c < rate.size(); c++)
      if (int(c) != ctx) sum += rate_term(int(rate[c] & 0xFF));
    return sum;
  }

  bool allowed(int ctx, uint32_t value) const {
    const int committed = int(value & 0xFF), ceiling = int(value >> 16 & 0xFF);
    return others(ctx) + rate_term(committed) <= int(reg::kRateTermSumMax) && ceiling_allowed(committed, ceiling);
  }

  void note(const std::string &what) {
    std::printf("rate_refused: %s\n", what.c_str());
    wrong.push_back(what);
  }

  // o_irq and IRQ_STATUS against the enabled events of every context
  void check_irq(const std::string &when) {
    uint32_t expect = 0;
    for (size_t c = 0; c < rate.size(); c++) {
      const uint32_t base = reg::ctx(int(c), 0);
      if (h.regs.read(base + reg::kEvent) & h.regs.read(base + reg::kEventEn)) expect |= 1u << c;
    }
    const uint32_t seen = h.regs.read(reg::kIrqStatus);
    if (seen != expect) note(when + ": IRQ_STATUS " + hex(seen) + ", expected " + hex(expect));
    if (h.env.ports().irq != (expect != 0))
      note(when + ": o_irq " + std::to_string(h.env.ports().irq) + " with IRQ_STATUS expected " + hex(expect));
  }

  // One write, checked against the rule and the expected outcome. A refused
  // write leaves RATE_ERR set for the caller unless clear is set.
  void attempt(int ctx, uint32_t value, bool accept, const std::string &what, bool clear = true) {
    const uint32_t base = reg::ctx(ctx, 0);
    if (allowed(ctx, value) != accept) h.env.fail("test plan disagrees with the rule: " + what);
    const uint32_t before = h.regs.read(base + reg::kRate);
    if (before != rate[ctx]) note(what + ": RATE reads " + hex(before) + " before the write, expected " + hex(rate[ctx]));
    h.regs.wait_idle();
    watch->arm(base + reg::kRate);
    h.regs.write(base + reg::kRate, value);
    const uint32_t after = h.regs.read(base + reg::kRate);
    const uint32_t event = h.regs.read(base + reg::kEvent);
    std::printf("rate_refused: %s: %s wrote %s over %s (others %d), reads %s, EVENT %s\n", what.c_str(),
                ctx_name(ctx).c_str(), hex(value).c_str(), hex(before).c_str(), others(ctx), hex(after).c_str(),
                hex(event).c_str());
    if (accept && (after != value || event != 0)) note(what + ": refused, RATE " + hex(after) + ", EVENT " + hex(event));
    if (!accept && (after != before || event != reg::kEvtRateErr))
      note(what + ": not refused with RATE_ERR alone, RATE " + hex(after) + ", EVENT " + hex(event));
    if (accept) rate[ctx] = value;
    check_irq(what);

    // A register left other than expected is written back, so the later steps still test what they name
    if (after != rate[ctx]) {
      h.regs.write(base + reg::kRate, rate[ctx]);
      const uint32_t again = h.regs.read(base + reg::kRate);
      if (again != rate[ctx]) h.env.fail(what + ": RATE " + hex(again) + " after writing back " + hex(rate[ctx]));
    }
    if (clear && event) {
      h.regs.write(base + reg::kEvent, event);
      h.expect_reg(base + reg::kEvent, 0, ctx_name(ctx) + " EVENT after the W1C of " + hex(event));
      check_irq(what + ", after the W1C");
    }
  }

  void check_all(const std::string &when) {
    for (size_t c = 0; c < rate.size(); c++) {
      const uint32_t seen = h.regs.read(reg::ctx(int(c), reg::kRate));
      if (seen != rate[c]) note(when + ": " + ctx_name(int(c)) + " RATE " + hex(seen) + ", expected " + hex(rate[c]));
    }
  }
};

void test_rate_refused(Harness &h) {
  h.start();
  const int n = h.num_ctx;
  const int margin = int(reg::kRateCeilMargin);
  RateChecker rc{h, WriteWatch::attach(h), std::vector<uint32_t>(n, 0), {}};
  const uint32_t base = reg::ctx(0, 0);

  // Every other context committed, all of them DISABLED. With 16 contexts this
  // is the example of the specification: 15 at 15 leave room for R = 7.
  const int other_rate = n == 16 ? 15 : 80;
  for (int c = 1; c < n; c++) rc.attempt(c, rate_word(other_rate, 0), true, "filling the other contexts");
  const int top = (int(reg::kRateTermSumMax) - rc.others(0) - 3) / 2;
  if (top < 4) h.env.fail("no room left for context 0");
  h.info("rate_refused: the other contexts hold " + std::to_string(rc.others(0)) + ", so context 0 may take up to " +
         std::to_string(top));

  // Refused with the event masked, then unmasked, then cleared
  h.regs.write(base + reg::kEventEn, 0);
  rc.attempt(0, rate_word(top + 1, 0), false, "one over the limit, RATE_ERR masked", false);
  if (h.env.ports().irq) rc.note("o_irq high with RATE_ERR masked");
  h.regs.write(base + reg::kEventEn, 0x1F | reg::kEvtRateErr);
  h.env.run(4);
  if (!h.env.ports().irq) rc.note("o_irq low after RATE_ERR was enabled");
  rc.check_irq("RATE_ERR enabled after the refusal");
  h.regs.write(base + reg::kEvent, reg::kEvtRateErr);
  h.env.run(4);
  if (h.env.ports().irq) rc.note("o_irq high after the W1C of RATE_ERR");
  rc.check_irq("after the W1C of RATE_ERR");

  // o_irq rises in the cycle the refused write takes effect
  h.regs.jitter = false;
  long rise = -1;
  bool timing = true;
  h.env.every_cycle([&] {
    if (timing && rise < 0 && rc.watch->accepted >= 0 && h.env.ports().irq) rise = h.env.cycle();
  });
  rc.attempt(0, rate_word(255, 0), false, "the largest committed share", false);
  timing = false;
  if (rise < 0)
    rc.note("o_irq did not rise after the refused write");
  else if (rise - rc.watch->accepted != 2)
    rc.note("o_irq rose " + std::to_string(rise - rc.watch->accepted) +
            " cycles after the refused write was accepted, expected 2");
  h.regs.write(base + reg::kEvent, reg::kEvtRateErr);
  h.regs.jitter = true;

  // Exactly at the limit, then the ceiling rule
  rc.attempt(0, rate_word(top, 0), true, "exactly at the limit");
  rc.attempt(0, rate_word(top, top + margin - 1), false, "ceiling one below the rule");
  rc.attempt(0, rate_word(top, 1), false, "ceiling of 1");
  rc.attempt(0, rate_word(top, top + margin), true, "lowest ceiling the rule allows");
  rc.attempt(0, rate_word(top - 2, top + margin), true, "committed share lowered under its ceiling");
  rc.attempt(0, rate_word(top, top + margin - 1), false, "committed share raised past the ceiling rule");
  rc.attempt(0, rate_word(top - 1, top), false, "committed share lowered, ceiling one below the rule");
  rc.attempt(0, rate_word(top, 0), true, "ceiling removed");

  // Moving room between contexts
  rc.attempt(1, rate_word(other_rate + 1, 0), false, "another context one over the limit");
  rc.attempt(1, rate_word(other_rate - 3, 0), true, "another context lowered by 3");
  rc.attempt(0, rate_word(top + 4, 0), false, "one over the limit again");
  rc.attempt(0, rate_word(top + 3, 0), true, "up to the limit again");
  rc.attempt(1, rate_word(0, 0), true, "another context's commitment removed");
  rc.attempt(1, rate_word(0, 1), true, "ceiling of 1 without a commitment");

  // A new commitment costs 2 R + 3, so 3 or 4 units left are too few for R = 1
  const int free = int(reg::kRateTermSumMax) - rc.others(0) - rate_term(top + 3);
  const int raise = (free - 3) / 2;
  rc.attempt(0, rate_word(top + 3 + raise, 0), true, "context 0 up to 3 or 4 below the limit");
  rc.attempt(1, rate_word(1, 0), false, "a new commitment of 1 with " + std::to_string(free - 2 * raise) + " left");
  rc.attempt(0, rate_word(top + 2 + raise, 0), true, "context 0 lowered by 1");
  rc.attempt(1, rate_word(1, 2), false, "a new commitment of 1 with a ceiling of 2");
  rc.attempt(1, rate_word(1, 3), true, "a new commitment of 1 with a ceiling of 3");
  rc.check_all("after the writes to DISABLED contexts");

  // A ceiling of 3 would hold context 1 to about 1% of the slots and make the traffic below slow to drain
  rc.attempt(1, rate_word(1, 0), true, "ceiling removed from the commitment of 1");

  // The same while every context runs backlogged traffic
  const std::vector<int> ctxs = all_contexts(h);
  setup_backlogged(h, ctxs, std::vector<int>(n, 1));
  for (int c : ctxs) h.regs.write(reg::ctx(c, reg::kEventEn), 0x1F | reg::kEvtRateErr);
  // Short blocks, because context 1 gets little more than 1/256 of the slots
  auto feeding = keep_backlogged(h, ctxs, 32);
  wait_blocks(h, ctxs, 1);
  const int last = n - 1;
  const int now0 = int(rc.rate[0] & 0xFF);
  const int room = (int(reg::kRateTermSumMax) - rc.others(0) - rate_term(now0)) / 2;
  rc.attempt(0, rate_word(now0 + room + 1, 0), false, "running, one over the limit");
  rc.attempt(0, rate_word(now0 + room, now0 + room + margin - 1), false, "running, ceiling below the rule");
  rc.attempt(0, rate_word(now0 + room, 0), true, "running, at the limit");
  rc.attempt(last, rate_word(other_rate + 1, 0), false, "running, another context one over the limit");
  h.env.run(kShareWindow / 2);
  rc.attempt(0, rate_word(now0 + room, now0 + room + margin), true, "running, lowest ceiling the rule allows");
  rc.attempt(last, rate_word(other_rate, 0), true, "running, the same share written again");
  rc.attempt(last, rate_word(0, 0), true, "running, a commitment removed");
  h.env.run(kShareWindow / 2);
  *feeding = false;
  h.finish_clean(ctxs);
  rc.check_all("after the traffic");

  // A single committed context can hold up to 254
  for (int c = 1; c < n; c++) rc.attempt(c, rate_word(0, 0), true, "commitment removed after the traffic");
  rc.attempt(0, rate_word(255, 0), false, "255 alone");
  rc.attempt(0, rate_word(254, 0), true, "254 alone");
  rc.attempt(0, rate_word(254, 255), false, "254 alone with a ceiling of 255");
  rc.attempt(0, rate_word(0, 0), true, "commitment removed at the end");
  rc.check_all("at the end");

  std::printf("rate_refused: %zu deviations from the RATE write rule\n", rc.wrong.size());
  if (!rc.wrong.empty())
    h.env.fail(std::to_string(rc.wrong.size()) + " RATE writes did not follow the rule, first " + rc.wrong.front());
}

TestRegistration r_rate_removed("rate_removed", test_rate_removed);
TestRegistration r_committed_all("iso_committed_all", test_iso_committed_all);
TestRegistration r_rate_refused("rate_refused", test_rate_refused);

}  // namespace

}  // namespace tb
