// Isolation tests: throughput, shares, QR time and egress space across contexts
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>

#include "tb_latency.h"
#include "tb_tests.h"

namespace tb {

using jmd::Mode;

namespace {

// Context register read every `period` cycles, one read per context in a row
class StatPoller {
 public:
  struct Sample {
    long cycle;
    uint32_t value;
  };

  static std::shared_ptr<StatPoller> attach(Harness &h, std::vector<int> ctxs, uint32_t offset, long period) {
    std::shared_ptr<StatPoller> poller(new StatPoller(h, std::move(ctxs), offset, period));
    StatPoller *self = poller.get();
    h.env.every_cycle([poller, self] { self->tick(); });
    return poller;
  }

  void start() {
    running = true;
    next_ = h_.env.cycle();
  }

  bool running = false;
  std::vector<int> ctxs;
  std::vector<std::vector<Sample>> samples;

 private:
  StatPoller(Harness &h, std::vector<int> c, uint32_t offset, long period)
      : ctxs(std::move(c)), samples(ctxs.size()), h_(h), offset_(offset), period_(period) {}

  void tick() {
    if (!running || outstanding_ > 0 || h_.env.cycle() < next_) return;
    next_ += period_;
    outstanding_ = int(ctxs.size());
    for (size_t i = 0; i < ctxs.size(); i++)
      h_.regs.post_read(reg::ctx(ctxs[i], offset_), [this, i](uint32_t v) {
        samples[i].push_back({h_.env.cycle(), v});
        outstanding_--;
      });
  }

  Harness &h_;
  uint32_t offset_;
  long period_;
  long next_ = 0;
  int outstanding_ = 0;
};

// Range of one context's share over the windows between register samples about
// 16,384 cycles apart, each share taken over the cycles actually elapsed
ShareRange stat_share(const std::vector<StatPoller::Sample> &s, long from, long to) {
  ShareRange r;
  size_t j = 0;
  for (size_t k = 0; k < s.size(); k++) {
    while (j < s.size() && s[j].cycle - s[k].cycle < kShareWindow - 32) j++;
    if (j == s.size()) break;
    if (s[k].cycle < from || s[j].cycle > to || s[j].cycle - s[k].cycle > kShareWindow + 32) continue;
    const double slots = double(s[j].cycle - s[k].cycle) / 4.0;
    const double share = double(uint32_t(s[j].value - s[k].value)) / slots;
    if (share < r.lo) {
      r.lo = share;
      r.lo_cycle = s[k].cycle;
    }
    r.hi = std::max(r.hi, share);
    r.windows++;
  }
  return r;
}

void write_egr_rsv(Harness &h, int ctx, int reserve, int ceiling) {
  const uint32_t value = uint32_t(reserve) | uint32_t(ceiling) << 16;
  h.regs.write(reg::ctx(ctx, reg::kEgrRsv), value);
  h.expect_reg(reg::ctx(ctx, reg::kEgrRsv), value, ctx_name(ctx) + " EGR_RSV");
}

// Waits until every context has left its first block, the start of a steady state
long wait_first_blocks(Harness &h, const std::vector<int> &ctxs, long limit) {
  h.env.wait_until([&] {
    for (int c : ctxs)
      if (h.sb.blocks_done[c] < 1) return false;
    return true;
  }, limit, "the first block of every context");
  return h.env.cycle();
}

// Waits until one of the contexts has nothing left to send; the steady state ends
long wait_first_dry(Harness &h, const std::vector<int> &ctxs, long limit) {
  h.env.wait_until([&] {
    for (int c : ctxs)
      if (h.chan.queued(c) == 0) return true;
    return false;
  }, limit, "a context to send its last vector");
  return h.env.cycle();
}

const int kLongLengths[] = {96, 97, 100, 113, 127, 128, 144, 150, 161, 177, 200};
const int kAlignedLengths[] = {96, 112, 128, 144, 160, 176, 192, 208};

int long_length(Harness &h) {
  return kLongLengths[h.env.uniform(0, int(sizeof kLongLengths / sizeof kLongLengths[0]) - 1)];
}

// Sixteen different modes, cut down to the build
Mode mixed_mode(const jmd::Build &b, int c) {
  static const int table[16][4] = {{16, 8, 2, 16}, {4, 2, 0, 4},  {8, 4, 1, 8},   {12, 6, 2, 16},
                                   {16, 2, 0, 8},  {5, 3, 1, 4},  {9, 8, 0, 16},  {16, 5, 1, 16},
                                   {6, 6, 2, 8},   {10, 7, 1, 4}, {13, 3, 2, 8},  {7, 4, 0, 16},
                                   {16, 8, 1, 4},  {11, 2, 2, 16}, {14, 6, 0, 8}, {8, 8, 2, 4}};
  const int *t = table[c % 16];
  const int nr = std::min(t[0], b.nr_max);
  const int nt = std::min({t[1], b.nt_max, nr});
  return make_mode(nr, nt, t[2], std::min(t[3], b.k_max), 12 + c, c % 3 ? 127 : 90);
}

// ---------------------------------------------------------------------------

void test_iso_mixed16(Harness &h) {
  h.start();
  h.memory.latency_min = 10;
  h.memory.latency_max = 60;
  auto times = VectorTimes::attach(h);
  std::vector<int> ctxs;
  std::vector<Mode> modes;
  for (int c = 0; c < h.num_ctx; c++) {
    const Mode m = mixed_mode(h.build, c);
    CtxSetup s = setup_of(m);
    s.ring_log2 = 5;
    s.axi_limit = 4;
    h.dec.window[c] = 4096;
    h.setup(c, s);
    times->track(c, m.llrs_per_vector());
    ctxs.push_back(c);
    modes.push_back(m);
    h.info("context " + std::to_string(c) + ": " + mode_text(m));
  }

  // Every context gets about the same number of vectors, so all stay backlogged together
  const int per_ctx = h.num_ctx == 16 ? 1100 : 3000;
  for (int c : ctxs)
    for (int sent = 0; sent < per_ctx;) {
      const int len = long_length(h);
      h.send(c, len, random_channel(h, 5, 20));
      sent += len;
    }

  const long t0 = wait_first_blocks(h, ctxs, 200000);
  long t1 = -1;
  h.env.wait_until([&] {
    for (int c : ctxs)
      if (h.sb.pending(c) == 0) return true;
    return false;
  }, 2000000, "the first context to finish");
  // The context that finished issued its last vector a pipeline latency and
  // its last group before, so the steady state is cut a little earlier
  t1 = h.env.cycle() - 1000;
  h.finish_clean(ctxs);

  // Vector completions of the steady state
  std::vector<long> steady;
  std::vector<long> per(ctxs.size(), 0);
  for (const auto &e : times->all)
    if (e.first >= t0 && e.first <= t1) {
      steady.push_back(e.first);
      per[e.second]++;
    }
  if (steady.size() < 2000) h.env.fail("steady state too short: " + std::to_string(steady.size()) + " vectors");
  const long cycles = steady.back() - steady.front();
  const long vectors = long(steady.size()) - 1;
  const double cpv = double(cycles) / double(vectors);
  const long idle_frames = std::max(0L, (cycles - 4 * vectors) / 4);
  const auto mm = std::minmax_element(per.begin(), per.end());
  char line[320];
  std::snprintf(line, sizeof line,
                "mixed16: %d contexts, %d modes, block lengths 96 to 200: %.3f cycles per vector over %ld vectors "
                "(%ld cycles, from the first to the last LLR vector completion of the steady state), about %ld "
                "frames without an issue, %ld to %ld vectors per context",
                h.num_ctx, h.num_ctx, cpv, vectors, cycles, idle_frames, *mm.first, *mm.second);
  std::printf("%s\n", line);

  // Where frames went without an issue: 4096-cycle bins short of 1024 completions
  for (long t = steady.front(); t + 4096 <= steady.back(); t += 4096) {
    const long n = std::lower_bound(steady.begin(), steady.end(), t + 4096) -
                   std::lower_bound(steady.begin(), steady.end(), t);
    if (n >= 1024 - 16) continue;
    std::string who;
    for (int c : ctxs) {
      const auto &v = times->cycles[c];
      const long k = std::lower_bound(v.begin(), v.end(), t + 4096) - std::lower_bound(v.begin(), v.end(), t);
      who += " " + std::to_string(k);
    }
    std::printf("mixed16: cycles %ld to %ld: %ld vectors completed (1024 at full rate), per context%s\n", t, t + 4096,
                n, who.c_str());
  }
  // One group of slack for the vector completions at either end
  if (cycles > 4 * vectors + 64) h.env.fail("below one vector per 4 cycles with 16 mixed contexts: " + std::string(line));
}

// Four backlogged contexts weighted 8:4:2:2
void fairness(Harness &h, bool aligned) {
  h.start();
  h.memory.latency_min = 10;
  h.memory.latency_max = 40;
  const int weights[4] = {8, 4, 2, 2};
  const std::vector<int> ctxs = {0, 1, 2, 3};
  // Nt 4 or 8 QPSK, one or half an egress word per vector, so a vector completes
  // right after it is written and the LLR stream follows the slots closely
  const Mode m = make_mode(8, std::min(8, h.build.nt_max), 0, 4);
  auto times = VectorTimes::attach(h);
  for (int i = 0; i < 4; i++) {
    CtxSetup s = setup_of(m);
    s.weight = weights[i];
    s.ring_log2 = 5;
    s.axi_limit = 4;
    h.dec.window[i] = 4096;
    h.setup(i, s);
    times->track(i, m.llrs_per_vector());
  }
  auto stats = StatPoller::attach(h, ctxs, reg::kStatVec, 1024);

  // Work in proportion to the weights
  const long unit = 1400;
  for (int i = 0; i < 4; i++)
    for (long sent = 0; sent < unit * weights[i];) {
      const int len = aligned ? kAlignedLengths[h.env.uniform(0, 7)] : long_length(h);
      h.send(i, len, random_channel(h, 5, 20));
      sent += len;
    }

  const long t0 = wait_first_blocks(h, ctxs, 100000);
  stats->start();
  const long t1 = wait_first_dry(h, ctxs, 4000000);
  stats->running = false;
  h.finish_clean(ctxs);

  const char *kind = aligned ? "lengths multiples of 16" : "lengths not multiples of 16";
  double worst_points = 0, worst_rel = 0;
  bool ok = true;
  std::string detail;
  for (int i = 0; i < 4; i++) {
    const double target = weights[i] / 16.0;
    const ShareRange rs = stat_share(stats->samples[i], t0, t1);
    const ShareRange rv = vector_share(times->cycles[i], t0, t1);
    if (rs.windows == 0 || rv.windows == 0) h.env.fail("no complete 16,384-cycle window in the steady state");
    const double dev = std::max({target - rs.lo, rs.hi - target, target - rv.lo, rv.hi - target});
    worst_points = std::max(worst_points, dev);
    worst_rel = std::max(worst_rel, dev / target);
    if (dev > 0.03) ok = false;
    detail += "; ctx " + std::to_string(i) + " weight " + std::to_string(weights[i]) + " target " + pct(target) +
              ": STAT_VEC " + pct(rs.lo) + " to " + pct(rs.hi) + " over " + std::to_string(rs.windows) +
              " windows, LLR vectors " + pct(rv.lo) + " to " + pct(rv.hi);
  }
  std::printf("fairness: 8:4:2:2, %s, cycles %ld to %ld: worst %.2f points from the weight share (target 3 points), "
              "worst %.1f%% of the weight share (3%% relative reading %s)\n",
              kind, t0, t1, 100 * worst_points, 100 * worst_rel, worst_rel <= 0.03 ? "met" : "missed");
  std::printf("fairness detail%s\n", detail.c_str());
  if (!ok) h.env.fail(std::string("a slot share strayed more than 3 points from its weight share, ") + kind);
}

void test_iso_fairness(Harness &h) { fairness(h, true); }
void test_iso_fairness_odd(Harness &h) { fairness(h, false); }

// One context committed to 25% with the lowest weight, the others flooding with the highest
void test_iso_committed(Harness &h) {
  h.start();
  h.memory.latency_min = 10;
  h.memory.latency_max = 40;
  const Mode m = make_mode(8, std::min(8, h.build.nt_max), 0, 4);
  auto times = VectorTimes::attach(h);
  std::vector<int> ctxs;
  for (int c = 0; c < h.num_ctx; c++) {
    CtxSetup s = setup_of(m);
    s.weight = c == 0 ? 1 : 16;
    s.ring_log2 = 5;
    s.axi_limit = 4;
    h.dec.window[c] = 4096;
    h.setup(c, s);
    times->track(c, m.llrs_per_vector());
    ctxs.push_back(c);
  }
  h.regs.write(reg::ctx(0, reg::kRate), 64);
  h.expect_reg(reg::ctx(0, reg::kRate), 64, "ctx=0 RATE");
  auto stats = StatPoller::attach(h, {0}, reg::kStatVec, 1024);

  const long total = h.num_ctx == 16 ? 24000 : 16000;
  for (int c : ctxs) {
    const long want = c == 0 ? total / 4 + 1000 : (total * 3 / 4) / (h.num_ctx - 1) + 500;
    for (long sent = 0; sent < want;) {
      const int len = long_length(h);
      h.send(c, len, random_channel(h, 5, 20));
      sent += len;
    }
  }

  const long t0 = wait_first_blocks(h, ctxs, 200000);
  stats->start();
  const long t1 = wait_first_dry(h, ctxs, 4000000);
  stats->running = false;
  h.finish_clean(ctxs);

  const ShareRange rs = stat_share(stats->samples[0], t0, t1);
  const ShareRange rv = vector_share(times->cycles[0], t0, t1);
  if (rs.windows == 0 || rv.windows == 0) h.env.fail("no complete 16,384-cycle window in the steady state");
  const long n0 = std::lower_bound(times->cycles[0].begin(), times->cycles[0].end(), t1) -
                  std::lower_bound(times->cycles[0].begin(), times->cycles[0].end(), t0);
  const double overall = double(n0) / (double(t1 - t0) / 4.0);
  std::printf("committed: ctx 0 at 25%% committed and weight 1 against %d contexts of weight 16: worst window %s "
              "(STAT_VEC, %d windows from cycle %ld, worst at %ld), %s (LLR vectors, windows every 16 cycles, worst "
              "from cycle %ld), %s over cycles %ld to %ld\n",
              h.num_ctx - 1, pct(rs.lo).c_str(), rs.windows, t0, rs.lo_cycle, pct(rv.lo).c_str(), rv.lo_cycle,
              pct(overall).c_str(), t0, t1);
  if (std::min(rs.lo, rv.lo) < 0.25)
    h.env.fail("the committed context got less than 25% of the slots in a 16,384-cycle window");
}

// One context committed to 25% against flooding contexts whose sinks grant
// LLR credits in bursts (withheld for 300 to 3,000 cycles, then granted for
// 50 to 400). The flooding contexts hold only their minimum egress reserve
// and a window of 8 beats, so their eligibility comes and goes with their
// sinks. Slots are counted at issue, from the latency monitor. A window
// counts when the committed context held at least 17 stored vectors in
// every cycle of it and of the frame before it, which makes its head group
// complete, since its own sink always grants. Its channel readiness cannot
// be seen at the ports and is taken from the two descriptors it reads ahead.
void test_iso_committed_bursty(Harness &h) {
  h.start();
  h.memory.latency_min = 10;
  h.memory.latency_max = 40;
  const Mode own = make_mode(8, std::min(8, h.build.nt_max), 0, 4);
  const Mode flood = make_mode(8, std::min(8, h.build.nt_max), 2, 4);
  std::vector<int> ctxs;
  std::vector<int> floods;
  for (int c = 0; c < h.num_ctx; c++) {
    const Mode &m = c == 0 ? own : flood;
    CtxSetup s = setup_of(m);
    s.weight = c == 0 ? 1 : 16;
    s.ring_log2 = 5;
    s.axi_limit = 4;
    h.dec.window[c] = c == 0 ? 4096 : 8;
    if (c > 0) {
      write_egr_rsv(h, c, min_reserve(m), 0);
      floods.push_back(c);
    }
    h.setup(c, s);
    ctxs.push_back(c);
  }
  h.regs.write(reg::ctx(0, reg::kRate), 64);
  h.expect_reg(reg::ctx(0, reg::kRate), 64, "ctx=0 RATE");
  auto toggle = toggle_withhold(h, floods);
  for (int c : floods) toggle->on[c] = true;

  // Issues of context 0, and the cycles in which it held fewer than 17 stored vectors
  std::vector<long> issues;
  std::vector<long> thin;
  latency_log().on_issue = [&](int c, bool) {
    if (c == 0) issues.push_back(h.env.cycle());
  };
  long withheld_cycles = 0;
  h.env.every_cycle([&] {
    if (h.chan.sent[0] - long(issues.size()) < 17) thin.push_back(h.env.cycle());
    for (int c : floods) withheld_cycles += h.dec.withhold[c] ? 1 : 0;
  });

  // Context 0 takes about a third of the slots while most sinks withhold, so
  // it gets enough work for eight windows and the others more than their share
  const long total = h.num_ctx == 16 ? 24000 : 16000;
  for (int c : ctxs) {
    const long want = c == 0 ? total / 2 : (total * 3 / 4) / (h.num_ctx - 1) + 1500;
    for (long sent = 0; sent < want;) {
      const int len = long_length(h);
      h.send(c, len, random_channel(h, 5, 20));
      sent += len;
    }
  }

  const long t0 = wait_first_blocks(h, {0}, 200000);
  const long t1 = wait_first_dry(h, ctxs, 4000000);
  const long withheld_share_cycles = withheld_cycles;
  for (int c : floods) {
    toggle->on[c] = false;
    h.dec.withhold[c] = false;
  }
  h.finish_clean(ctxs);
  latency_log().on_issue = nullptr;

  auto count_in = [](const std::vector<long> &cycles, long from, long to) {
    return long(std::lower_bound(cycles.begin(), cycles.end(), to) -
                std::lower_bound(cycles.begin(), cycles.end(), from));
  };
  double worst = 1e9;
  long worst_at = -1, counted = 0, skipped = 0;
  for (long t = t0 + 4; t + kShareWindow <= t1; t += 16) {
    if (count_in(thin, t - 4, t + kShareWindow) > 0) {
      skipped++;
      continue;
    }
    counted++;
    const double share = double(count_in(issues, t, t + kShareWindow)) / double(kShareSlots);
    if (share < worst) {
      worst = share;
      worst_at = t;
    }
  }
  const double overall = double(count_in(issues, t0, t1)) / (double(t1 - t0) / 4.0);
  std::printf("committed bursty: ctx 0 at 25%% committed and weight 1 against %d contexts of weight 16 whose sinks "
              "grant in bursts (withholding %s of the time): worst window %s (slots at issue, %ld windows every 16 "
              "cycles from cycle %ld, worst from %ld), %s over cycles %ld to %ld\n",
              h.num_ctx - 1, pct(double(withheld_share_cycles) / double(floods.size() * t1)).c_str(),
              pct(worst).c_str(), counted, t0, worst_at, pct(overall).c_str(), t0, t1);
  if (skipped > 0)
    std::printf("committed bursty: %ld windows not counted, ctx 0 held fewer than 17 stored vectors in %ld cycles "
                "between cycles %ld and %ld\n",
                skipped, count_in(thin, t0, t1), t0, t1);
  expect_stat(h, counted >= 4 * kShareWindow / 16, "ctx 0 eligible throughout in at least four windows' worth of starts");
  if (worst < 0.25)
    h.env.fail("the committed context got less than 25% of the slots in a 16,384-cycle window in which it was "
               "eligible throughout");
}

// A context of one-vector blocks, one QR job per vector, beside a committed context
void test_iso_qr_share(Harness &h) {
  h.start();
  h.memory.latency_min = 10;
  h.memory.latency_max = 40;
  const Mode m = make_mode(std::min(12, h.build.nr_max), std::min(6, h.build.nt_max), 1, 8);
  const int committed = 0, flood = 1;
  auto times = VectorTimes::attach(h);
  for (int c : {committed, flood}) {
    CtxSetup s = setup_of(m);
    s.weight = c == committed ? 1 : 16;
    s.ring_log2 = 6;
    s.axi_limit = 4;
    h.dec.window[c] = 4096;
    h.setup(c, s);
    times->track(c, m.llrs_per_vector());
  }
  auto qr = StatPoller::attach(h, {committed, flood}, reg::kStatQr, 1024);
  auto vec = StatPoller::attach(h, {committed}, reg::kStatVec, 1024);

  // The flooding context alone shows how many jobs the QR engine finishes per window
  const int alone_blocks = 260;
  for (int k = 0; k < alone_blocks; k++) h.send(flood, 1, random_channel(h, 5, 20));
  h.env.wait_until([&] { return h.sb.blocks_done[flood] >= 10; }, 100000, "the first one-vector blocks");
  qr->start();
  h.env.wait_until([&] { return h.sb.pending(flood) < 10; }, 400000, "the flooding context alone");
  qr->running = false;
  const auto &sa = qr->samples[1];
  if (sa.size() < 2 * kShareWindow / 1024) h.env.fail("the flooding context ran alone for less than two windows");
  // Jobs per slot
  const double capacity = double(sa.back().value - sa.front().value) / (double(sa.back().cycle - sa.front().cycle) / 4);
  const double jobs_alone = capacity * kShareSlots;
  h.wait_done(100000);
  for (auto &s : qr->samples) s.clear();

  // Both, the committed context at 25% of slots and QR time
  h.regs.write(reg::ctx(committed, reg::kRate), 64);
  for (int k = 0; k < 500; k++) h.send(flood, 1, random_channel(h, 5, 20));
  for (int k = 0; k < 150; k++) h.send(committed, 96, random_channel(h, 5, 20));
  const long start_blocks = h.sb.blocks_done[committed];
  h.env.wait_until([&] { return h.sb.blocks_done[committed] >= start_blocks + 2; }, 100000,
                   "the committed context's first blocks");
  const long t0 = h.env.cycle();
  qr->start();
  vec->start();
  h.env.wait_until([&] { return h.sb.pending(flood) < 10 || h.sb.pending(committed) < 5; }, 4000000,
                   "the flooding or the committed context to run out of work");
  const long t1 = h.env.cycle();
  qr->running = vec->running = false;
  h.info("qr_share: both contexts from cycle " + std::to_string(t0) + " to " + std::to_string(t1) + ", " +
         std::to_string(h.sb.pending(flood)) + " one-vector and " + std::to_string(h.sb.pending(committed)) +
         " committed blocks left");
  h.finish_clean({committed, flood});

  const ShareRange slots = stat_share(vec->samples[0], t0, t1);
  const ShareRange jobs_c = stat_share(qr->samples[0], t0, t1);
  const ShareRange jobs_f = stat_share(qr->samples[1], t0, t1);
  if (slots.windows == 0 || jobs_c.windows == 0) h.env.fail("no complete window with both contexts");
  const auto &sc = qr->samples[0];
  const auto &sf = qr->samples[1];
  const double run_c = double(sc.back().value - sc.front().value);
  const double run_f = double(sf.back().value - sf.front().value);
  const double run_slots = double(sc.back().cycle - sc.front().cycle) / 4.0;
  const double qr_share_run = run_c / (capacity * run_slots);
  const double qr_share_worst = jobs_c.lo / capacity;
  std::printf("qr_share: %s, flooding context alone: %.1f QR jobs per 16,384-cycle window\n",
              mode_text(m).c_str(), jobs_alone);
  std::printf("qr_share: committed context (25%%, weight 1, 96-vector blocks) beside one-vector blocks of weight 16: "
              "slots %s worst window; QR time %s over the run and %s in the worst window (jobs against the engine's "
              "jobs per window alone, a job counted when it finishes); flooding context %.1f to %.1f jobs per window, "
              "%.0f jobs in all against %.0f committed\n",
              pct(slots.lo).c_str(), pct(qr_share_run).c_str(), pct(qr_share_worst).c_str(),
              jobs_f.lo * kShareSlots, jobs_f.hi * kShareSlots, run_f, run_c);
  if (slots.lo < 0.25) h.env.fail("the committed context got less than 25% of the slots beside the QR flood");
  if (qr_share_run < 0.25) h.env.fail("the committed context got less than 25% of the QR engine beside the QR flood");
}

// Sixteen contexts at their minimum egress reserves, misaligned by a one-vector block
void test_iso_egress_align(Harness &h) {
  for (int c = 0; c < h.num_ctx; c++) h.dec.withhold[c] = true;
  h.start();
  std::vector<int> ctxs;
  std::vector<Mode> modes;
  std::vector<long> expect;
  int reserves = 0;
  for (int c = 0; c < h.num_ctx; c++) {
    const Mode m = mixed_mode(h.build, c);
    const int rsv = min_reserve(m);
    write_egr_rsv(h, c, rsv, 0);
    reserves += rsv;
    h.setup(c, setup_of(m));
    ctxs.push_back(c);
    modes.push_back(m);
  }
  h.expect_reg(reg::kPools, (h.regs.read(reg::kPools) & 0xFF) | uint32_t(64 - reserves) << 16,
               "POOLS with every reserve at its minimum");

  // A one-vector block leaves the write pointer one or two words into a page,
  // then blocks of more than the reserve holds
  std::string text;
  for (int c : ctxs) {
    const Mode &m = modes[c];
    const int rsv = min_reserve(m);
    const int words = 16 * rsv - words_of(m, 1);
    std::vector<int> lengths = {h.env.uniform(40, 60)};
    long total = lengths[0];
    while (vectors_that_fit(m, lengths, words) + 16 > total) {
      lengths.push_back(h.env.uniform(20, 60));
      total += lengths.back();
    }
    h.send(c, 1, random_channel(h, 5, 20));
    for (int len : lengths) h.send(c, len, random_channel(h, 5, 20));
    expect.push_back(1 + vectors_that_fit(m, lengths, words));
    text += " " + std::to_string(expect.back());
  }
  h.info("egress_align: vectors that fit the reserves:" + text);

  // Every sample is in and the pipeline has emptied; nothing has left
  h.env.wait_until([&] { return h.chan.queued() == 0 && !h.chan.busy(); }, 100000, "every sample to be accepted");
  std::vector<uint32_t> written(ctxs.size(), 0);
  for (int pass = 0;; pass++) {
    h.env.progress();
    h.env.run(2000);
    bool moved = false;
    for (int c : ctxs) {
      const uint32_t n = read_ctx(h, c, reg::kStatVec);
      moved |= n != written[c];
      written[c] = n;
      if (h.dec.beats[c] != 0) h.env.fail(ctx_name(c) + ": LLR beat without a credit");
    }
    if (!moved) break;
    if (pass == 20) h.env.fail("STAT_VEC still moving 40,000 cycles after the last sample with credits withheld");
  }
  std::vector<std::string> wrong;
  for (int c : ctxs)
    if (written[c] != uint32_t(expect[c]))
      wrong.push_back(ctx_name(c) + " (" + mode_text(modes[c]) + ", reserve " + std::to_string(min_reserve(modes[c])) +
                      " pages) detected " + std::to_string(written[c]) + " vectors, expected " +
                      std::to_string(expect[c]));
  for (const std::string &w : wrong) std::printf("egress_align: %s\n", w.c_str());
  std::printf("egress_align: %d contexts at their minimum reserves (%d pages), misaligned by a one-vector block, "
              "credits withheld: %zu detected a vector count other than their reserves hold\n",
              h.num_ctx, reserves, wrong.size());

  // Every LLR must still arrive once the credits return
  for (int c : ctxs) h.dec.withhold[c] = false;
  h.finish_clean(ctxs);
  h.expect_reg(reg::kPools, (h.regs.read(reg::kPools) & 0xFF) | uint32_t(64 - reserves) << 16, "POOLS at the end");
  if (!wrong.empty())
    h.env.fail(std::to_string(wrong.size()) + " contexts did not fill their egress reserves with credits withheld, first " +
               wrong.front());
}

// Nt 2 QPSK, 81-vector blocks ending in a one-vector group, credits returned one at a time
void test_iso_short_last(Harness &h) {
  const int c = 0;
  h.dec.withhold[c] = true;
  h.dec.window[c] = 1;
  h.start();
  const Mode m = make_mode(4, 2, 0, 4);
  const int rsv = min_reserve(m);
  write_egr_rsv(h, c, rsv, 0);
  h.setup(c, setup_of(m));

  // Fill the reserve while the decoder withholds, then release one credit at a time
  int used_words = 0;  // words written since enable
  std::vector<int> lengths(4, 81);
  for (int len : lengths) h.send(c, len, random_channel(h, 5, 20));
  long fit = vectors_that_fit(m, lengths, 16 * rsv);
  h.env.wait_until([&] { return h.chan.queued() == 0 && !h.chan.busy(); }, 100000, "every sample to be accepted");
  const uint32_t first = settled_stat_vec(h, c);
  if (first != uint32_t(fit))
    h.env.fail("ctx=0: detected " + std::to_string(first) + " vectors with the credits withheld, expected " +
               std::to_string(fit) + " to fit the " + std::to_string(rsv) + "-page reserve");
  h.dec.withhold[c] = false;
  h.wait_done(400000, "every block to leave on one-beat credits");
  for (int len : lengths) used_words += words_of(m, 16) * (len / 16) + words_of(m, len % 16);

  // Back at idle the reserve holds as much as the words used so far leave free
  h.dec.withhold[c] = true;
  h.env.run(100);
  const long before = read_ctx(h, c, reg::kStatVec);
  const std::vector<int> again(3, 81);
  for (int len : again) h.send(c, len, random_channel(h, 5, 20));
  fit = vectors_that_fit(m, again, 16 * rsv - used_words % 16);
  h.env.wait_until([&] { return h.chan.queued() == 0 && !h.chan.busy(); }, 100000, "every sample to be accepted");
  const long after = settled_stat_vec(h, c);
  std::printf("short_last: Nt 2 QPSK, 81-vector blocks, one-beat credits: every LLR matched; at idle the %d-page "
              "reserve took %ld vectors with credits withheld, %ld expected from %d words used\n",
              rsv, after - before, fit, used_words);
  if (after - before != fit)
    h.env.fail("ctx=0: after the one-beat release the reserve took " + std::to_string(after - before) +
               " vectors, expected " + std::to_string(fit) + ", so its space did not return to idle");
  h.dec.withhold[c] = false;
  h.finish_clean({c});
}

// EGR_RSV writes below the minimum of the mode in force or pending, or past the pool
void test_iso_egr_rsv(Harness &h) {
  h.start();
  const int c = 0;
  const uint32_t base = reg::ctx(c, 0);
  const uint32_t old_value = h.regs.read(base + reg::kEgrRsv);
  const uint32_t pools = h.regs.read(reg::kPools);
  auto attempt = [&](uint32_t value, bool accept, const std::string &what) {
    const uint32_t before = h.regs.read(base + reg::kEgrRsv);
    h.regs.write(base + reg::kEgrRsv, value);
    const uint32_t after = h.regs.read(base + reg::kEgrRsv);
    const uint32_t event = h.regs.read(base + reg::kEvent) & reg::kEvtRsvErr;
    std::printf("egr_rsv: %s: wrote %s over %s, reads %s, EVENT.RSV_ERR %d\n", what.c_str(), hex(value).c_str(),
                hex(before).c_str(), hex(after).c_str(), event ? 1 : 0);
    if (accept && (after != value || event)) h.env.fail("EGR_RSV write refused: " + what);
    if (!accept && (after != before || !event)) h.env.fail("EGR_RSV write not refused with RSV_ERR: " + what);
    if (event) h.regs.write(base + reg::kEvent, reg::kEvtRsvErr);
  };

  // Nt 8 64QAM in force while disabled needs 3 pages
  const Mode heavy = make_mode(h.build.nr_max, h.build.nt_max, 2, h.build.k_max);
  const int need = min_reserve(heavy);
  h.regs.write(base + reg::kCfg, h.cfg_word(heavy));
  h.regs.write(base + reg::kCfgCommit, 1);
  h.expect_reg(base + reg::kCfgActive, h.cfg_word(heavy), "CFG_ACTIVE after a commit while disabled");
  const uint32_t ceiling = old_value & 0xFF0000;
  attempt(uint32_t(need - 1) | ceiling, false, "one page below the minimum of the mode in force");
  attempt(ceiling, false, "no reserve at all");
  attempt(uint32_t(need - 1), false, "below the minimum with a new ceiling of 0");
  attempt(uint32_t(need + 1) | ceiling, true, "one page above the minimum");
  attempt(uint32_t(need) | 0x20000, true, "the minimum with a ceiling of 2");

  // A pending configuration counts too: a descriptor outstanding while disabled keeps a commit pending
  const Mode light = make_mode(4, 2, 0, 4);
  h.regs.write(base + reg::kCfg, h.cfg_word(light));
  h.regs.write(base + reg::kCfgCommit, 1);
  h.expect_reg(base + reg::kCfgActive, h.cfg_word(light), "CFG_ACTIVE after a commit of a light mode");
  attempt(uint32_t(min_reserve(light)) | 0x20000, true, "the minimum of the light mode");
  h.regs.write(base + reg::kRingProd, 1);
  h.regs.write(base + reg::kCfg, h.cfg_word(heavy));
  // Only the full build has a mode whose minimum is above the light one
  if (min_reserve(light) < need) {
    h.regs.write(base + reg::kCfgCommit, 1);
    h.expect_reg(base + reg::kEvent, reg::kEvtCfgErr, "EVENT after a commit above the reserve");
    h.expect_reg(base + reg::kCfgStatus, 0, "CFG_STATUS after a commit above the reserve");
    h.regs.write(base + reg::kEvent, reg::kEvtCfgErr);
    attempt(uint32_t(need) | 0x20000, true, "the minimum of the heavy mode");
  }
  h.regs.write(base + reg::kCfgCommit, 1);
  h.expect_reg(base + reg::kCfgStatus, 1 | 1u << 16, "CFG_STATUS with a descriptor outstanding while disabled");
  h.expect_reg(base + reg::kCfgActive, h.cfg_word(light), "CFG_ACTIVE while the heavy mode is pending");
  if (min_reserve(light) < need)
    attempt(uint32_t(min_reserve(light)) | 0x20000, false, "below the minimum of the pending mode");
  h.regs.write(base + reg::kRingProd, 0);
  h.regs.write(base + reg::kCfg, h.cfg_word(heavy));
  h.regs.write(base + reg::kCfgCommit, 1);
  h.expect_reg(base + reg::kCfgStatus, 0, "CFG_STATUS after a commit with nothing outstanding");

  // The pool: every other context up to the pages that are left
  int others = 0;
  for (int o = 1; o < h.num_ctx; o++) others += int(h.regs.read(reg::ctx(o, reg::kEgrRsv)) & 0xFF);
  const int room = 64 - others;
  attempt(uint32_t(room + 1) | ceiling, false, "past the 64 pages of the pool");
  attempt(uint32_t(room) | ceiling, true, "up to the 64 pages of the pool");
  h.expect_reg(reg::kPools, pools & 0xFF, "POOLS with every page in a reserve");
  attempt(uint32_t(need) | ceiling, true, "back to the minimum");

  // A write while running is ignored without an event
  h.setup(c, setup_of(heavy));
  h.regs.write(base + reg::kEgrRsv, uint32_t(need + 1) | ceiling);
  h.expect_reg(base + reg::kEgrRsv, uint32_t(need) | ceiling, "EGR_RSV written while running");
  h.expect_reg(base + reg::kEvent, 0, "EVENT after an EGR_RSV write while running");
  for (int k = 0; k < 3; k++) h.send(c, h.env.uniform(20, 60), random_channel(h));
  h.finish_clean({c});
  h.expect_reg(reg::kPools, (h.regs.read(reg::kPools) & 0xFF) | uint32_t(64 - others - need) << 16, "POOLS at the end");
}

TestRegistration r_mixed16("iso_mixed16", test_iso_mixed16);
TestRegistration r_fairness("iso_fairness", test_iso_fairness);
TestRegistration r_fairness_odd("iso_fairness_odd", test_iso_fairness_odd);
TestRegistration r_committed("iso_committed", test_iso_committed);
TestRegistration r_committed_bursty("iso_committed_bursty", test_iso_committed_bursty);
TestRegistration r_qr_share("iso_qr_share", test_iso_qr_share);
TestRegistration r_egress_align("iso_egress_align", test_iso_egress_align);
TestRegistration r_short_last("iso_short_last", test_iso_short_last);
TestRegistration r_egr_rsv("iso_egr_rsv", test_iso_egr_rsv);
TestRegistration r_latency_loaded("iso_latency_loaded", [](Harness &h) { tests().at("latency")(h); });

}  // namespace

}  // namespace tb
