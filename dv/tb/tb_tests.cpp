// Top-level tests
#include "tb_tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "tb_latency.h"

namespace tb {

using jmd::Mode;

Mode make_mode(int nr, int nt, int mod, int k, int scale, int clamp) {
  Mode m;
  m.nr = nr;
  m.nt = nt;
  m.mod = mod;
  m.k = k;
  m.llr_scale = scale;
  m.clamp = clamp;
  return m;
}

Mode random_mode(Harness &h) {
  Env &e = h.env;
  Mode m;
  m.nr = e.uniform(4, h.build.nr_max);
  m.nt = e.uniform(2, std::min(h.build.nt_max, m.nr));
  m.mod = e.uniform(0, 2);
  const int ks[3] = {4, 8, 16};
  do m.k = ks[e.uniform(0, 2)];
  while (m.k > h.build.k_max);
  m.llr_scale = e.chance(0.1) ? e.uniform(0, 255) : e.uniform(4, 48);
  m.clamp = e.chance(0.5) ? 127 : e.uniform(0, 127);
  return m;
}

Channel random_channel(Harness &h, double snr_lo, double snr_hi) {
  Channel ch;
  ch.snr_db = snr_lo + (snr_hi - snr_lo) * std::uniform_real_distribution<double>(0, 1)(h.env.rng());
  ch.h_rms = 0.3 + 0.9 * std::uniform_real_distribution<double>(0, 1)(h.env.rng());
  return ch;
}

CtxSetup setup_of(const Mode &m) {
  CtxSetup s;
  s.mode = m;
  return s;
}

std::string mode_text(const Mode &m) {
  static const char *mods[3] = {"QPSK", "16QAM", "64QAM"};
  return "Nr " + std::to_string(m.nr) + " Nt " + std::to_string(m.nt) + " " + mods[m.mod] + " K " +
         std::to_string(m.k) + " scale " + std::to_string(m.llr_scale) + " clamp " + std::to_string(m.clamp);
}

std::string ctx_name(int ctx) { return "ctx=" + std::to_string(ctx); }

std::string pct(double v) {
  char text[32];
  std::snprintf(text, sizeof text, "%.2f%%", 100.0 * v);
  return text;
}

void expect_stat(Harness &h, bool ok, const std::string &what) {
  if (!ok) h.env.fail("the stimulus missed its aim: " + what);
}

int words_of(const Mode &m, int vectors) { return (vectors * m.llrs_per_vector() + 31) / 32; }

int min_reserve(const Mode &m) { return (words_of(m, 16) + 15) / 16 + 1; }

long vectors_that_fit(const Mode &m, const std::vector<int> &lengths, int words) {
  long vectors = 0;
  for (int len : lengths)
    for (int at = 0; at < len; at += 16) {
      const int n = std::min(16, len - at);
      const int need = words_of(m, n);
      if (need > words) return vectors;
      words -= need;
      vectors += n;
    }
  return vectors;
}

uint32_t settled_stat_vec(Harness &h, int ctx) {
  uint32_t last = read_ctx(h, ctx, reg::kStatVec);
  for (int pass = 0; pass < 20; pass++) {
    h.env.progress();
    h.env.run(2000);
    const uint32_t n = read_ctx(h, ctx, reg::kStatVec);
    if (n == last) return n;
    last = n;
  }
  h.env.fail(ctx_name(ctx) + ": STAT_VEC still moving 40,000 cycles after the last sample with credits withheld");
}

ShareRange vector_share(const std::vector<long> &cycles, long from, long to) {
  ShareRange r;
  for (long t = from; t + kShareWindow <= to; t += 16) {
    const long n = std::lower_bound(cycles.begin(), cycles.end(), t + kShareWindow) -
                   std::lower_bound(cycles.begin(), cycles.end(), t);
    const double share = double(n) / double(kShareSlots);
    if (share < r.lo) {
      r.lo = share;
      r.lo_cycle = t;
    }
    r.hi = std::max(r.hi, share);
    r.windows++;
  }
  return r;
}

uint32_t read_ctx(Harness &h, int ctx, uint32_t offset) { return h.regs.read(reg::ctx(ctx, offset)); }

void wait_pending_clear(Harness &h, int ctx) {
  const long start = h.env.cycle();
  while (read_ctx(h, ctx, reg::kCfgStatus) & 1) {
    if (h.env.cycle() - start > 100000)
      h.env.fail("ctx=" + std::to_string(ctx) + ": CFG_STATUS.PENDING did not clear");
    h.env.run(32);
  }
}

void clear_stats(Harness &h, int ctx) {
  h.regs.write(reg::ctx(ctx, reg::kStatClr), 1);
  h.sent_counts[ctx] = Harness::Counts{};
}

// Reset that gives up the context's blocks, then STAT_CLR and ENABLE
void restart_ctx(Harness &h, int ctx) {
  h.reset_ctx(ctx, true);
  clear_stats(h, ctx);
  h.enable(ctx);
}

void expect_fault(Harness &h, int ctx, uint32_t cause, bool irq) {
  h.wait_state(ctx, reg::kFaulted, 50000);
  const uint32_t fault = read_ctx(h, ctx, reg::kFault);
  if (fault != cause) h.env.fail(ctx_name(ctx) + ": FAULT " + hex(fault) + ", expected " + hex(cause));
  const uint32_t evt = read_ctx(h, ctx, reg::kEvent);
  if (!(evt & reg::kEvtFault)) h.env.fail(ctx_name(ctx) + ": EVENT.FAULT not set, EVENT " + hex(evt));
  if (!((h.regs.read(reg::kIrqStatus) >> ctx) & 1)) h.env.fail("IRQ_STATUS bit " + std::to_string(ctx) + " not set on a fault");
  if (irq && !h.env.ports().irq) h.env.fail("o_irq low with a fault event enabled");
}

std::shared_ptr<WithholdToggle> toggle_withhold(Harness &h, const std::vector<int> &ctxs) {
  auto toggle = std::make_shared<WithholdToggle>();
  toggle->on.assign(h.num_ctx, false);
  toggle->phase_end.assign(h.num_ctx, 0);
  Harness *hp = &h;
  h.env.every_cycle([hp, ctxs, toggle] {
    Env &env = hp->env;
    for (int c : ctxs) {
      if (!toggle->on[c] || env.cycle() < toggle->phase_end[c]) continue;
      hp->dec.withhold[c] = !hp->dec.withhold[c];
      toggle->phase_end[c] = env.cycle() + (hp->dec.withhold[c] ? env.uniform(300, 3000) : env.uniform(50, 400));
    }
  });
  return toggle;
}

std::shared_ptr<HoldWatch> watch_llr_hold(Harness &h) {
  auto w = std::make_shared<HoldWatch>();
  Harness *hp = &h;
  h.env.every_cycle([w, hp] {
    const Ports &p = hp->env.ports();
    if (!p.rst_n) {
      w->waiting = false;
      return;
    }
    if (w->waiting) {
      const Ports &b = w->beat;
      const std::string was = "the LLR beat of TID " + std::to_string(b.llr_tid) + " offered without TREADY";
      if (!p.llr_tvalid) hp->env.fail(was + " was withdrawn (o_llr_tvalid fell before i_llr_tready)");
      if (p.llr_tdata != b.llr_tdata || p.llr_tkeep != b.llr_tkeep || p.llr_tlast != b.llr_tlast ||
          p.llr_tid != b.llr_tid)
        hp->env.fail(was + " changed before it was taken: TID " + std::to_string(b.llr_tid) + " to " +
                     std::to_string(p.llr_tid) + ", TKEEP " + hex(b.llr_tkeep) + " to " + hex(p.llr_tkeep) +
                     ", TLAST " + std::to_string(b.llr_tlast) + " to " + std::to_string(p.llr_tlast));
      w->held++;
      w->run++;
      w->longest = std::max(w->longest, w->run);
    } else {
      w->run = 0;
    }
    w->waiting = p.llr_tvalid && !p.llr_tready;
    if (w->waiting) w->beat = p;
  });
  return w;
}

namespace {

// Steady-state rate from block completions: (cycles, vectors) between two completions
struct RateWindow {
  long cycles = 0;
  long vectors = 0;
  double cycles_per_vector() const { return vectors ? double(cycles) / double(vectors) : 0.0; }
};

// ---------------------------------------------------------------------------

void test_smoke(Harness &h) {
  h.start();
  h.setup(0, setup_of(make_mode(4, 2, 0, 4)));
  for (int len : {5, 16, 17, 3}) h.send(0, len);
  h.finish_clean({0});
}

void test_modes(Harness &h) {
  h.start();
  std::vector<Mode> modes;
  const jmd::Build &b = h.build;
  const int kmax = b.k_max;
  modes.push_back(make_mode(4, 2, 0, 4));
  modes.push_back(make_mode(b.nr_max, b.nt_max, 2, kmax, 16, 127));
  modes.push_back(make_mode(b.nr_max, b.nt_max, 0, kmax, 40, 100));
  modes.push_back(make_mode(4, 4, 1, 8, 16, 60));
  modes.push_back(make_mode(b.nr_max, 2, 2, 4, 0, 127));
  modes.push_back(make_mode(5, 3, 1, kmax, 255, 5));
  modes.push_back(make_mode(b.nt_max, b.nt_max, 2, 8, 12, 127));
  const int random_count = b.num_ctx == 16 ? 17 : 9;
  for (int i = 0; i < random_count; i++) modes.push_back(random_mode(h));

  std::vector<bool> used(h.num_ctx, false);
  std::vector<int> ctxs;
  for (size_t i = 0; i < modes.size(); i++) {
    const int c = int(i % h.num_ctx);
    const Mode &m = modes[i];
    h.info("mode " + std::to_string(i) + " on context " + std::to_string(c) + ": " + mode_text(m));
    if (!used[c]) {
      h.setup(c, setup_of(m));
      used[c] = true;
      ctxs.push_back(c);
    } else {
      wait_pending_clear(h, c);
      const uint32_t evt = h.commit(c, m);
      if (evt) h.env.fail("ctx=" + std::to_string(c) + ": valid commit rejected, EVENT " + hex(evt));
    }
    const int blocks = h.env.uniform(2, 3);
    for (int k = 0; k < blocks; k++) h.send(c, h.env.uniform(1, 40), random_channel(h));
    h.wait_done(200000);
  }
  h.finish_clean(ctxs);
}

// Max-log LLRs over all 16 hypotheses of Nt 2 QPSK with the specified integer metric
std::vector<int8_t> exhaustive_llrs(const jmd::Build &b, const Block &blk, const std::vector<jmd::Cplx> &y) {
  auto rnd = [](int64_t x, int s) { return s == 0 ? x : (x + (int64_t(1) << (s - 1))) >> s; };
  auto sat = [](int64_t x, int w) {
    const int64_t lim = (int64_t(1) << (w - 1)) - 1;
    return std::clamp(x, -lim, lim);
  };
  auto satu = [](int64_t x, int w) { return std::clamp<int64_t>(x, 0, (int64_t(1) << w) - 1); };

  const jmd::QrResult &qr = blk.qr;
  const std::vector<int64_t> z = jmd::rotate(b, qr, y);
  int64_t metric[16];
  for (int hyp = 0; hyp < 16; hyp++) {
    int s[4];
    for (int l = 0; l < 4; l++) s[l] = (hyp >> l) & 1 ? 1 : -1;
    int64_t m = 0;
    for (int r = 3; r >= 0; r--) {
      int64_t acc = z[r];
      for (int j = r + 1; j < 4; j++) acc -= qr.u[r][j] * s[j];
      const int64_t e = sat(acc, 18) - s[r] * qr.u[r][r];
      m = satu(m + satu(rnd(e * e, 6), 22), 22);
    }
    metric[hyp] = m;
  }
  int best = 0;
  for (int hyp = 1; hyp < 16; hyp++)
    if (metric[hyp] < metric[best]) best = hyp;

  // QPSK: the one bit of a level is 1 for s = +1
  std::vector<int8_t> llr(4, 0);
  for (int l = 0; l < 4; l++) {
    const int bit0 = (best >> l) & 1;
    int64_t dc = -1;
    for (int hyp = 0; hyp < 16; hyp++)
      if (((hyp >> l) & 1) != bit0 && (dc < 0 || metric[hyp] < dc)) dc = metric[hyp];
    const int64_t mag = std::min<int64_t>(rnd((dc - metric[best]) * int64_t(qr.scale_m), qr.scale_s), 127);
    const int user = qr.perm[l / 2];
    llr[user * 2 + (l % 2)] = int8_t(bit0 ? -mag : mag);
  }
  return llr;
}

void test_exhaustive(Harness &h) {
  if (h.build.k_max < 16) h.env.fail("exhaustive needs K 16, which this build does not have");
  long model_mismatch = 0;
  long vectors = 0;
  long decision_errors = 0;
  h.expect_fn = [&](const Block &blk, const std::vector<jmd::Cplx> &y) {
    const std::vector<int8_t> ex = exhaustive_llrs(h.build, blk, y);
    if (jmd::detect(h.build, blk.mode, blk.qr, y) != ex) model_mismatch++;
    vectors++;
    return ex;
  };
  h.start();
  const int nrs[4] = {4, 6, 9, h.build.nr_max};
  for (int i = 0; i < 4; i++) {
    const Mode m = make_mode(nrs[i], 2, 0, 16, h.env.uniform(8, 40), 127);
    h.info("exhaustive: " + mode_text(m));
    if (i == 0)
      h.setup(0, setup_of(m));
    else if (h.commit(0, m))
      h.env.fail("ctx=0: valid commit rejected");
    for (int k = 0; k < 4; k++) {
      Block &blk = h.send(0, h.env.uniform(8, 40), random_channel(h, -6, 12));
      for (int v = 0; v < blk.len; v++) {
        const std::vector<jmd::Cplx> y(blk.y[v].begin(), blk.y[v].begin() + h.build.nr_max);
        const std::vector<int8_t> ex = exhaustive_llrs(h.build, blk, y);
        for (size_t n = 0; n < ex.size(); n++)
          if (ex[n] != 0 && (ex[n] < 0) != (blk.bits[v][n] == 1)) decision_errors++;
      }
    }
    h.wait_done(200000);
  }
  h.finish_clean({0});
  h.info("exhaustive: " + std::to_string(vectors) + " vectors, " + std::to_string(decision_errors) +
         " bit decisions differ from the transmitted bits (noise)");
  if (model_mismatch)
    h.env.fail("the bit-exact model's LLRs differ from the exhaustive max-log on " +
               std::to_string(model_mismatch) + " of " + std::to_string(vectors) + " vectors");
}

void test_noiseless_qam(Harness &h) {
  long wrong = 0;
  long bits = 0;
  std::string first;
  h.start();
  int round = 0;
  for (int mod : {1, 2}) {
    for (int i = 0; i < 4; i++, round++) {
      Mode m;
      m.nt = h.env.uniform(2, std::min(4, h.build.nt_max));
      m.nr = h.env.uniform(std::min(m.nt + 2, h.build.nr_max), h.build.nr_max);
      m.mod = mod;
      m.k = i % 2 ? 4 : h.build.k_max;
      m.llr_scale = 16;
      h.info("noiseless: " + mode_text(m));
      if (round == 0)
        h.setup(0, setup_of(m));
      else if (h.commit(0, m))
        h.env.fail("ctx=0: valid commit rejected");
      for (int k = 0; k < 2; k++) {
        Channel ch;
        ch.noiseless = true;
        ch.snr_db = 45;
        Block &blk = h.send(0, h.env.uniform(10, 40), ch);
        // Every model decision must be the transmitted bit; the scoreboard ties the RTL to the model
        for (int v = 0; v < blk.len; v++) {
          const std::vector<jmd::Cplx> y(blk.y[v].begin(), blk.y[v].begin() + h.build.nr_max);
          const std::vector<int8_t> llr = jmd::detect(h.build, blk.mode, blk.qr, y);
          for (size_t n = 0; n < llr.size(); n++) {
            bits++;
            const int decided = llr[n] < 0 ? 1 : 0;
            if (llr[n] == 0 || decided != blk.bits[v][n]) {
              if (!wrong)
                first = "block " + std::to_string(blk.id) + " vector " + std::to_string(v) + " LLR " +
                        std::to_string(n) + " is " + std::to_string(llr[n]) + ", transmitted bit " +
                        std::to_string(blk.bits[v][n]);
              wrong++;
            }
          }
        }
      }
      h.wait_done(200000);
    }
  }
  h.finish_clean({0});
  h.info("noiseless: " + std::to_string(bits) + " bits, " + std::to_string(wrong) + " wrong decisions");
  if (wrong) h.env.fail("noiseless decisions differ from the transmitted bits: first at " + first);
}

void test_bank_reuse(Harness &h) {
  h.start();
  const int space = h.smp_space(0);
  if (space < 440) h.env.fail("bank_reuse needs 440 vectors of sample space, the build gives " + std::to_string(space));
  const Mode modes[2] = {make_mode(8, 4, 1, 8), make_mode(h.build.nr_max, h.build.nt_max, 0, h.build.k_max)};
  for (int round = 0; round < 2; round++) {
    h.info("bank_reuse: " + mode_text(modes[round]));
    if (round == 0)
      h.setup(0, setup_of(modes[0]));
    else if (h.commit(0, modes[1]))
      h.env.fail("ctx=0: valid commit rejected");
    // Every sample is in before the first descriptor is even posted
    h.est.hold[0] = true;
    const long before = h.chan.sent[0];
    for (int len : {200, 40, 200}) h.send(0, len, random_channel(h, 5, 20));
    h.env.wait_until([&] { return h.chan.sent[0] == before + 440; }, 20000, "all 440 vectors to be accepted");
    h.est.hold[0] = false;
    h.wait_done(100000);
  }
  h.finish_clean({0});
}

void test_rate_one_ctx(Harness &h) {
  h.start();
  h.memory.latency_min = 20;
  h.memory.latency_max = 60;
  h.dec.window[0] = 4096;
  const Mode m = make_mode(h.build.nr_max, h.build.nt_max, 0, h.build.k_max);
  CtxSetup s = setup_of(m);
  s.ring_log2 = 6;
  s.axi_limit = 4;
  h.setup(0, s);

  std::vector<std::pair<long, long>> done;  // (cycle, vectors so far)
  long vectors = 0;
  h.sb.on_block_done = [&](const ExpectedBlock &b, long cycle) {
    vectors += b.len;
    done.push_back({cycle, vectors});
  };

  // 96-vector blocks: the steady state skips the first four and the last completion
  bool ok = true;
  std::string figures;
  for (int len : {96, 16, 40, 200}) {
    done.clear();
    vectors = 0;
    const int count = len == 96 ? 24 : len == 200 ? 8 : 20;
    for (int i = 0; i < count; i++) h.send(0, len, random_channel(h, 5, 20));
    h.wait_done(400000);
    const size_t first = 4;
    const size_t last = done.size() - 2;
    RateWindow w;
    w.cycles = done[last].first - done[first].first;
    w.vectors = done[last].second - done[first].second;
    char line[200];
    std::snprintf(line, sizeof line,
                  "rate: Nr %d Nt %d, %d-vector blocks: %.3f cycles per vector (%.4f vectors per cycle) "
                  "over %ld vectors",
                  m.nr, m.nt, len, w.cycles_per_vector(), 1.0 / w.cycles_per_vector(), w.vectors);
    std::printf("%s\n", line);
    if (len == 96) {
      figures = line;
      // One frame of slack for where the window edges fall
      ok = w.cycles <= 4 * w.vectors + 4;
    }
  }
  h.finish_clean({0});
  if (!ok) h.env.fail("below one vector per 4 cycles at 96-vector blocks: " + figures);
}

// One 16-vector group of context 0, held until its channel and credits are in
// place; returns the cycles of its last sample beat and its first and last LLR beats
struct GroupTimes {
  long last_in = -1;
  long first_out = -1;
  long last_out = -1;
};

GroupTimes latency_group(Harness &h, int len, long &qr_done) {
  GroupTimes t;
  long target_block = -1;
  h.chan.on_sent = [&](const SampleVector &v, long cycle) {
    if (v.block == target_block && v.last) t.last_in = cycle;
  };
  h.sb.on_block_done = [&](const ExpectedBlock &b, long cycle) {
    if (b.id != target_block) return;
    t.first_out = b.first_cycle;
    t.last_out = cycle;
  };
  h.chan.hold[0] = true;
  Block &blk = h.send(0, len, random_channel(h, 5, 20));
  target_block = blk.id;
  qr_done++;
  const long start = h.env.cycle();
  while (read_ctx(h, 0, reg::kStatQr) < uint32_t(qr_done)) {
    if (h.env.cycle() - start > 40000) h.env.fail("ctx=0: QR of the latency block did not finish");
    h.env.run(16);
  }
  const int beats = (len * blk.mode.llrs_per_vector() + 15) / 16;
  h.env.wait_until([&] { return h.chan.credits(0) >= len && h.dec.granted(0) >= beats; }, 5000,
                   "credits for the latency block");
  h.env.run(20);
  h.chan.hold[0] = false;
  h.env.wait_until([&] { return t.last_out >= 0; }, 20000, "the latency block to leave");
  h.chan.on_sent = nullptr;
  h.sb.on_block_done = nullptr;
  return t;
}

// Latency from group issue to last LLR beat that the monitor measured for
// the one group of context 0 since record index first. The group was issued
// after its last sample beat, so the figure cannot exceed the port bound.
long monitor_group(Harness &h, size_t first, long upper) {
  const LatencyLog &log = latency_log();
  long found = 0, cycles = -1;
  for (size_t i = first; i < log.groups.size(); i++) {
    if (log.groups[i].ctx != 0) continue;
    found++;
    cycles = log.groups[i].cycles;
  }
  if (found != 1)
    h.env.fail("ctx=0: the latency monitor measured " + std::to_string(found) + " groups for a one-group block");
  if (cycles > upper)
    h.env.fail("ctx=0: the latency monitor measured " + std::to_string(cycles) + " cycles from group issue, above the " +
               std::to_string(upper) + " cycles from the group's last sample beat");
  return cycles;
}

// Run as iso_latency_loaded, the test goes on to measure under load, where the
// bound from the last sample beat also holds the wait for another context's
// group. The target is decided from the monitor's figures.
void test_latency(Harness &h) {
  const bool loaded = h.env.test() == "iso_latency_loaded";
  h.start();
  LatencyLog &log = latency_log();
  log.record();
  h.memory.latency_min = 10;
  h.memory.latency_max = 30;
  h.dec.window[0] = 4096;
  const Mode m = make_mode(h.build.nr_max, h.build.nt_max, 0, h.build.k_max);
  h.setup(0, setup_of(m));

  bool ok = true;
  long qr_done = 0;
  for (int len : {16, 16, 1, 8}) {
    const size_t first = log.groups.size();
    const GroupTimes t = latency_group(h, len, qr_done);
    const long latency = t.last_out - t.last_in;
    const long issued = monitor_group(h, first, latency);
    h.wait_done(20000);
    std::printf("latency: Nr %d Nt %d QPSK K %d, %d-vector group: %ld cycles from the group's last sample "
                "beat accepted to its last LLR beat accepted, %ld from group issue (monitor)\n",
                m.nr, m.nt, m.k, len, latency, issued);
    if (len == 16 && latency > 400) ok = false;
  }

  // Most LLR beats per group, first alone
  const Mode worst = make_mode(h.build.nr_max, h.build.nt_max, 2, h.build.k_max);
  if (h.commit(0, worst)) h.env.fail("ctx=0: valid commit rejected");
  long worst_alone = 0, worst_alone_issued = 0;
  for (int k = 0; k < 4; k++) {
    const size_t first = log.groups.size();
    const GroupTimes t = latency_group(h, 16, qr_done);
    worst_alone = std::max(worst_alone, t.last_out - t.last_in);
    worst_alone_issued = std::max(worst_alone_issued, monitor_group(h, first, t.last_out - t.last_in));
  }
  h.wait_done(20000);
  std::printf("latency: %s alone, 16-vector group: %ld cycles at most from the group's last sample beat accepted "
              "to its last LLR beat accepted, %ld from group issue (monitor), over 4 groups\n",
              mode_text(worst).c_str(), worst_alone, worst_alone_issued);
  if (worst_alone > 400) ok = false;
  std::printf("latency: monitor, alone: at most %ld cycles from group issue to its last LLR beat over %ld groups "
              "at K 16\n",
              log.worst(16), log.count(16));
  const long alone_groups = 8;
  if (log.count(h.build.k_max, 0) != alone_groups)
    h.env.fail("ctx=0: the latency monitor measured " + std::to_string(log.count(h.build.k_max, 0)) + " of the " +
               std::to_string(alone_groups) + " groups sent alone");
  if (!loaded) {
    h.finish_clean({0});
    if (!ok) h.env.fail("a 16-vector group alone took more than 400 cycles from its last sample beat");
    if (log.count(16) == 0) h.env.fail("the latency monitor measured no group at K 16");
    if (log.worst(16) > 400)
      h.env.fail("a group at K 16 took " + std::to_string(log.worst(16)) +
                 " cycles from group issue to its last LLR beat (monitor), above 400");
    return;
  }

  // Then with every other context loading the pipeline. Context 0 has a
  // committed share, so its group goes at the first pick after any group
  // of another context that is being issued, and that wait is part of what
  // is measured from the last sample beat but not from issue.
  const size_t loaded_first = log.groups.size();
  h.regs.write(reg::ctx(0, reg::kRate), 128);
  std::vector<int> ctxs = {0};
  const int blocks = 5, block_len = 200;
  for (int c = 1; c < h.num_ctx; c++) {
    h.setup(c, setup_of(worst));
    ctxs.push_back(c);
    for (int k = 0; k < blocks; k++) h.send(c, block_len, random_channel(h, 5, 20));
  }
  // Cycles from issue to the egress write, fixed by the pipeline
  const int stage = h.build.num_ctx == 16 ? 16 : 15;
  const long fixed = 4 + 8 + long(h.build.levels()) * stage + 8;
  long worst_upper = 0, worst_lower = 0, worst_issued = 0;
  h.env.wait_until([&] { return h.sb.blocks_done[1] >= 1; }, 100000, "the other contexts to start");
  for (int k = 0; k < 8; k++) {
    const size_t first = log.groups.size();
    const GroupTimes t = latency_group(h, 16, qr_done);
    int backlogged = 0;
    for (int c = 1; c < h.num_ctx; c++) backlogged += h.chan.queued(c) > 0 || h.sb.pending(c) > 1;
    const long upper = t.last_out - t.last_in;
    const long lower = t.last_out - t.first_out + fixed;
    const long issued = monitor_group(h, first, upper);
    worst_upper = std::max(worst_upper, upper);
    worst_lower = std::max(worst_lower, lower);
    worst_issued = std::max(worst_issued, issued);
    std::printf("latency: %s, 16-vector group with %d of %d other contexts backlogged: %ld cycles from group "
                "issue to its last LLR beat (monitor), at most %ld (measured from its last sample beat), at least "
                "%ld (from its first LLR beat and the %ld-cycle fixed pipeline latency)\n",
                mode_text(worst).c_str(), backlogged, h.num_ctx - 1, issued, upper, lower, fixed);
    if (backlogged < h.num_ctx - 1) h.env.fail("the other contexts ran out of work before the latency groups");
  }
  std::printf("latency: worst of 8 loaded 16-vector groups at Nr %d Nt %d 64QAM K %d: %ld cycles from group issue "
              "to last LLR beat (monitor), at most %ld (from the last sample beat, an upper bound), at least %ld\n",
              worst.nr, worst.nt, worst.k, worst_issued, worst_upper, worst_lower);
  h.finish_clean(ctxs);

  // Every group of every context, read once all have left
  const long groups_per_block = (block_len + 15) / 16;
  for (int c = 1; c < h.num_ctx; c++)
    if (log.count(h.build.k_max, c, loaded_first) != blocks * groups_per_block)
      h.env.fail("ctx=" + std::to_string(c) + ": the latency monitor measured " +
                 std::to_string(log.count(h.build.k_max, c, loaded_first)) + " of the " +
                 std::to_string(blocks * groups_per_block) + " groups sent");
  std::printf("latency: monitor, loaded: at most %ld cycles from group issue to its last LLR beat over %ld groups "
              "of context 0 and %ld over all %ld groups of the %d contexts at K 16; %ld aborts, %ld open groups "
              "discarded\n",
              log.worst(16, 0, loaded_first), log.count(16, 0, loaded_first), log.worst(16, -1, loaded_first),
              log.count(16, -1, loaded_first), h.num_ctx, log.aborts, log.discarded);
  if (!ok) h.env.fail("a 16-vector group alone took more than 400 cycles from its last sample beat");
  if (log.count(16) == 0) h.env.fail("the latency monitor measured no group at K 16");
  if (log.worst(16) > 400)
    h.env.fail("a group at K 16 took " + std::to_string(log.worst(16)) +
               " cycles from group issue to its last LLR beat (monitor), above 400");
}

void test_global_reset(Harness &h) {
  h.start();
  std::vector<int> ctxs = {0, 1, 2, h.num_ctx - 1};
  for (int c : ctxs) h.setup(c, setup_of(random_mode(h)));
  for (int c : ctxs)
    for (int k = 0; k < 4; k++) h.send(c, h.env.uniform(10, 60), random_channel(h));
  h.env.wait_until([&] {
    long n = 0;
    for (int c : ctxs) n += h.sb.blocks_done[c];
    return n >= 4;
  }, 100000, "some blocks to leave before the reset");

  // Quiesce the read master, then reset in mid-traffic
  h.regs.write(reg::kCtrl, 1);
  const long start = h.env.cycle();
  while (!(h.regs.read(reg::kStatus) & 1)) {
    if (h.env.cycle() - start > 20000) h.env.fail("STATUS.QUIESCED not set within 20000 cycles");
    h.env.run(8);
  }
  h.memory.quiesced = true;
  h.info("quiesced with " + std::to_string(h.sb.pending()) + " blocks still expected");
  for (int c = 0; c < h.num_ctx; c++) {
    h.sb.allow_drop(c);
    h.chan.discard(c);
    h.est.hold[c] = true;
  }

  // An access on every port in the first cycle after reset
  SampleVector probe;
  probe.ctx = 0;
  probe.first = probe.last = true;
  h.chan.force(probe);
  h.dec.window[0] = 64;
  h.dec.force_grant(0, 64);
  uint32_t weight_before = 0xFFFFFFFF;
  h.regs.wait_idle();
  h.regs.post_pair(reg::ctx(1, reg::kWeight), 5, reg::ctx(1, reg::kWeight), [&](uint32_t v) { weight_before = v; });
  const long beats_before = h.chan.beats_sent;
  h.env.reset(6);
  h.memory.quiesced = false;
  h.env.run(3);
  if (h.chan.beats_sent != beats_before + 2) h.env.fail("the probe vector was not accepted right after reset");
  h.regs.wait_idle();
  if (weight_before != 1)
    h.env.fail("a read with a write in the same cycle after reset returned " + hex(weight_before) +
               ", expected the old WEIGHT value 1");
  h.expect_reg(reg::ctx(1, reg::kWeight), 5, "WEIGHT written in the first cycle after reset");

  for (int c = 0; c < h.num_ctx; c++) {
    h.sb.flush(c, "global reset");
    h.est.restart(c);
    h.est.hold[c] = false;
    h.sent_counts[c] = Harness::Counts{};
  }
  h.expect_reg(reg::kCtrl, 0, "CTRL after reset");
  for (int c : ctxs) {
    h.expect_reg(reg::ctx(c, reg::kCtxState), 0, "CTX_STATE after reset");
    h.expect_reg(reg::ctx(c, reg::kStatVec), 0, "STAT_VEC after reset");
    h.expect_reg(reg::ctx(c, reg::kRingProd), 0, "RING_PROD after reset");
  }
  h.expect_reg(reg::ctx(0, reg::kStatDrop), 1, "STAT_DROP of context 0 after the probe vector");
  h.regs.write(reg::ctx(0, reg::kStatClr), 1);

  // Traffic again; context 0 runs on the credit granted in the first cycle
  for (int c : ctxs) h.setup(c, setup_of(random_mode(h)));
  for (int c : ctxs)
    for (int k = 0; k < 3; k++) h.send(c, h.env.uniform(10, 60), random_channel(h));
  h.finish_clean(ctxs);
}

void test_burst(Harness &h) {
  h.start();
  const Mode m = make_mode(4, 2, 0, 4);
  std::vector<int> ctxs;
  for (int c = 0; c < h.num_ctx; c++) {
    h.setup(c, setup_of(m));
    ctxs.push_back(c);
  }
  h.env.wait_until([&] {
    for (int c : ctxs)
      if (h.chan.credits(c) < 64) return false;
    return true;
  }, 5000, "the reserve credits of every context");

  // Two rounds: the reserves, then as much again on shared pages and returned credits
  for (int round = 0; round < 2; round++) {
    for (int c : ctxs) {
      h.est.hold[c] = round == 0;
      h.send(c, 32, random_channel(h));
      h.send(c, 32, random_channel(h));
    }
    long first = -1, last = -1, beats = 0;
    const long start_beats = h.chan.beats_sent;
    h.chan.on_sent = [&](const SampleVector &, long cycle) {
      if (first < 0) first = cycle - 1;
      last = cycle;
    };
    h.env.wait_until([&] { return h.chan.queued() == 0 && !h.chan.busy(); }, 50000, "the burst to be sent");
    beats = h.chan.beats_sent - start_beats;
    h.info("burst round " + std::to_string(round) + ": " + std::to_string(beats) + " beats in " +
           std::to_string(last - first + 1) + " cycles");
    if (round == 0 && last - first + 1 != beats)
      h.env.fail("the reserve burst of " + std::to_string(beats) + " beats took " + std::to_string(last - first + 1) +
                 " cycles, so a beat waited");
    for (int c : ctxs) h.est.hold[c] = false;
    h.chan.on_sent = nullptr;
    h.wait_done(200000);
  }
  h.info("o_smp_tready was low in " + std::to_string(h.env.smp_tready_low) + " cycles outside reset");
  h.finish_clean(ctxs);
}

void test_multi(Harness &h) {
  h.start();
  h.memory.latency_min = 2;
  h.memory.latency_max = 80;
  h.memory.arready_p = 0.7;
  h.memory.rgap_p = 0.1;
  h.dec.tready_p = 0.8;
  h.chan.idle_p = 0.05;
  h.chan.beat_gap_p = 0.05;
  std::vector<int> ctxs;
  for (int c = 0; c < h.num_ctx; c++) {
    CtxSetup s = setup_of(random_mode(h));
    s.weight = h.env.uniform(1, 16);
    s.axi_limit = h.env.uniform(1, 8);
    s.ring_log2 = h.env.uniform(1, 5);
    h.dec.window[c] = h.env.chance(0.3) ? h.env.uniform(1, 8) : h.env.uniform(16, 300);
    h.info("context " + std::to_string(c) + ": " + mode_text(s.mode) + ", weight " + std::to_string(s.weight) +
           ", AXI_LIMIT " + std::to_string(s.axi_limit) + ", ring " + std::to_string(1 << s.ring_log2) +
           ", LLR window " + std::to_string(h.dec.window[c]));
    h.setup(c, s);
    ctxs.push_back(c);
  }
  for (int k = 0; k < 4; k++)
    for (int c : ctxs) h.send(c, h.env.chance(0.2) ? h.env.uniform(1, 3) : h.env.uniform(4, 70), random_channel(h));
  // Some contexts change mode between blocks while the others run
  for (int c : ctxs)
    if (h.env.chance(0.3)) {
      const Mode m = random_mode(h);
      if (h.commit(c, m)) h.env.fail("ctx=" + std::to_string(c) + ": valid commit rejected");
      h.send(c, h.env.uniform(4, 40), random_channel(h));
    }
  h.finish_clean(ctxs);
  h.info("memory: " + std::to_string(h.memory.reads) + " reads, " + std::to_string(h.memory.reordered) +
         " reordered, " + std::to_string(h.memory.interleaved) + " interleaved beats, " +
         std::to_string(h.memory.splits_at_4k) + " reads starting on a 4 KB line after the previous one, " +
         "most outstanding " + std::to_string(h.memory.max_outstanding));
}

void test_withhold(Harness &h) {
  h.dec.window[0] = 16;
  h.start();
  const Mode big = make_mode(h.build.nr_max, h.build.nt_max, 1, 4);
  const Mode small = make_mode(4, 2, 0, 4);
  h.setup(0, setup_of(big));
  h.env.wait_until([&] { return h.dec.granted(0) >= 16; }, 1000, "the first grant of context 0");
  h.dec.withhold[0] = true;
  auto times = VectorTimes::attach(h);
  std::vector<int> others;
  for (int c = 1; c < h.num_ctx; c++) {
    CtxSetup s = setup_of(small);
    s.ring_log2 = 5;
    h.setup(c, s);
    times->track(c, small.llrs_per_vector());
    others.push_back(c);
  }

  // More than its egress reserve and ceiling hold, so a group of context 0 stays blocked
  const int ceiling = (64 - 3 * h.num_ctx) / 2;
  const int fits = 16 * (3 + ceiling) * 32 / big.llrs_per_vector();
  const int blocks0 = fits / 100 + 2;
  for (int k = 0; k < blocks0; k++) h.send(0, 100, random_channel(h));
  h.env.wait_until([&] { return h.dec.beats[0] >= 16; }, 50000, "context 0 to use its 16 beats");
  uint32_t written0 = 0;
  for (int pass = 0;; pass++) {
    h.env.run(2000);
    const uint32_t n = read_ctx(h, 0, reg::kStatVec);
    if (n == written0) break;
    written0 = n;
    if (pass == 50) h.env.fail("ctx=0: still detecting vectors with its credits withheld");
  }
  if (written0 >= uint32_t(100 * blocks0)) h.env.fail("ctx=0: every vector detected, so none is blocked");
  h.info("context 0 stopped at " + std::to_string(written0) + " of " + std::to_string(100 * blocks0) +
         " vectors with its credits withheld");

  // Every other context runs flat out at once, about 9000 vectors in all
  const int blocks = std::max(3, 45 / int(others.size()));
  for (int k = 0; k < blocks; k++)
    for (int c : others) h.send(c, 200, random_channel(h));
  const long t0 = h.env.cycle();
  h.env.wait_until([&] {
    for (int c : others)
      if (h.sb.pending(c) == 0) return true;
    return false;
  }, 400000, "the first of the other contexts to finish");
  const long t1 = h.env.cycle() - 1000;
  h.env.wait_until([&] {
    for (int c : others)
      if (h.sb.pending(c) != 0) return false;
    return true;
  }, 400000, "the other contexts' blocks");
  if (h.dec.beats[0] != 16) h.env.fail("ctx=0: beats beyond its withheld credit");
  if (read_ctx(h, 0, reg::kStatVec) != written0) h.env.fail("ctx=0: detected more vectors while withheld");

  // From the end of every other context's first block to the cut before the first one finished
  long from = t0;
  for (int c : others) from = std::max(from, times->cycles[c].size() < 200 ? t1 : times->cycles[c][199]);
  std::vector<long> steady;
  for (const auto &e : times->all)
    if (e.first >= from && e.first <= t1) steady.push_back(e.first);
  if (steady.size() < 1000) h.env.fail("too few vectors of the other contexts in the steady state");
  RateWindow w;
  w.cycles = steady.back() - steady.front();
  w.vectors = long(steady.size()) - 1;
  std::printf("withhold: %zu other contexts at %.3f cycles per vector over %ld vectors (from LLR vector completions) "
              "while context 0 is withheld\n",
              others.size(), w.cycles_per_vector(), w.vectors);

  h.dec.withhold[0] = false;
  std::vector<int> all = others;
  all.insert(all.begin(), 0);
  h.finish_clean(all);
  // One group of slack for the vector completions at either end
  if (w.cycles > 4 * w.vectors + 64)
    h.env.fail("the other contexts fell below one vector per 4 cycles while context 0 was withheld");
}

// Small LLR credit windows, down to one beat, on one context at a time
void test_llr_window(Harness &h) {
  h.start();
  const jmd::Build &b = h.build;
  const Mode heavy = make_mode(b.nr_max, b.nt_max, 2, std::min(8, b.k_max));
  const Mode light = make_mode(4, 2, 0, 4);
  int c = 0;
  std::vector<bool> used(h.num_ctx, false);
  for (int window : {1, 2, 3, 5}) {
    for (const Mode &m : {light, heavy}) {
      // A context used before is drained back to DISABLED first
      if (used[c]) h.drain_ctx(c);
      used[c] = true;
      h.dec.window[c] = window;
      h.info("LLR window " + std::to_string(window) + " on context " + std::to_string(c) + ": " + mode_text(m));
      h.setup(c, setup_of(m));
      for (int k = 0; k < 3; k++) h.send(c, h.env.uniform(20, 60), random_channel(h));
      h.wait_done(100000);
      c = (c + 1) % h.num_ctx;
    }
    h.dec.tready_p = 0.7;
  }
  std::vector<int> ctxs;
  for (int i = 0; i < h.num_ctx; i++)
    if (used[i]) ctxs.push_back(i);
  h.finish_clean(ctxs);
}

void test_axi_error(Harness &h) {
  h.start();
  h.memory.latency_max = 40;
  const std::vector<int> ctxs = {0, 1, 2, 3};
  for (int c : ctxs) h.setup(c, setup_of(random_mode(h)));
  for (int k = 0; k < 5; k++)
    for (int c : ctxs) {
      Block &b = h.send(c, h.env.uniform(10, 50), random_channel(h));
      // SLVERR on one beat of context 1's third channel block
      if (c == 1 && k == 2) {
        const uint64_t size = channel_bytes(b.mode);
        h.memory.inject_error(b.channel_addr + 16 * uint64_t(h.env.uniform(0, int(size / 16) - 1)), 16, 2);
      }
    }
  h.sb.allow_drop(1);
  expect_fault(h, 1, reg::kFaultAxi, true);
  h.info("context 1 faulted after " + std::to_string(h.sb.blocks_done[1]) + " blocks");
  h.chan.discard(1);
  h.est.hold[1] = true;
  h.env.wait_until([&] { return h.sb.pending(0) + h.sb.pending(2) + h.sb.pending(3) == 0; }, 200000,
                   "the other contexts' blocks");
  for (int c : {0, 2, 3})
    if (read_ctx(h, c, reg::kFault) != 0) h.env.fail("ctx=" + std::to_string(c) + " faulted with context 1");

  // DECERR on a descriptor read of context 2
  h.est.hold[2] = true;
  h.send(2, 20, random_channel(h));
  const uint64_t slot = h.est.ring_base(2) + 16 * uint64_t(h.est.prod(2) % h.est.ring_entries(2));
  h.memory.inject_error(slot, 16, 3);
  h.sb.allow_drop(2);
  h.est.hold[2] = false;
  expect_fault(h, 2, reg::kFaultAxi, true);
  h.memory.clear_errors();

  // Both reset, re-enabled and run again
  for (int c : {1, 2}) restart_ctx(h, c);
  for (int k = 0; k < 3; k++)
    for (int c : ctxs) h.send(c, h.env.uniform(10, 50), random_channel(h));
  h.finish_clean(ctxs);
}

void test_ctx_reset(Harness &h) {
  h.start();
  const std::vector<int> ctxs = {0, 1, 2, 3};
  for (int c : ctxs) h.setup(c, setup_of(random_mode(h)));
  for (int k = 0; k < 6; k++)
    for (int c : ctxs) h.send(c, h.env.uniform(20, 60), random_channel(h));
  h.env.wait_until([&] { return h.sb.blocks_done[2] >= 1 && h.sb.open(2); }, 100000,
                   "context 2 to be in the middle of its second block");
  const uint32_t state = read_ctx(h, 2, reg::kCtxState);
  const long delivered = h.sb.vectors_done[2];
  h.reset_ctx(2, true);
  const uint32_t after = read_ctx(h, 2, reg::kCtxState);
  if (((after >> 8) & 0xF) != (((state >> 8) + 1) & 0xF))
    h.env.fail("ctx=2: epoch " + std::to_string((after >> 8) & 0xF) + " after a reset from epoch " +
               std::to_string((state >> 8) & 0xF));
  const uint32_t stat_vec = read_ctx(h, 2, reg::kStatVec);
  if (stat_vec < uint32_t(delivered))
    h.env.fail("ctx=2: STAT_VEC " + std::to_string(stat_vec) + " after the reset, below the " +
               std::to_string(delivered) + " vectors already delivered (statistics must be kept)");
  if (h.sb.aborted[2] != 1) h.env.fail("ctx=2: " + std::to_string(h.sb.aborted[2]) + " aborts seen, expected 1");
  h.info("context 2 reset with " + std::to_string(h.sb.blocks_done[2]) + " blocks delivered");

  clear_stats(h, 2);
  h.enable(2);
  for (int k = 0; k < 3; k++) h.send(2, h.env.uniform(20, 60), random_channel(h));
  h.finish_clean(ctxs);
}

void test_drain(Harness &h) {
  h.start();
  const std::vector<int> ctxs = {0, 1, 2};
  for (int c : ctxs) h.setup(c, setup_of(random_mode(h)));
  std::string lengths;
  for (int k = 0; k < 6; k++)
    for (int c : ctxs) {
      const int len = h.env.uniform(30, 60);
      h.send(c, len, random_channel(h));
      if (c == 0) lengths += " " + std::to_string(len);
    }
  h.info("drain: context 0 blocks of" + lengths + " vectors");
  h.env.wait_until([&] { return h.sb.blocks_done[0] >= 1 && h.sb.open(0); }, 100000,
                   "context 0 to be in the middle of its second block");
  h.info("drain of context 0 issued at cycle " + std::to_string(h.env.cycle()) + " with block " +
         std::to_string(h.sb.blocks_done[0]) + " open, " + std::to_string(h.chan.sent[0]) + " vectors sent");
  h.drain_ctx(0);
  const long delivered = h.sb.blocks_done[0];
  const uint32_t qr = read_ctx(h, 0, reg::kStatQr);
  const uint32_t blk = read_ctx(h, 0, reg::kStatBlk);
  h.info("drain: " + std::to_string(delivered) + " blocks delivered, STAT_QR " + std::to_string(qr));
  if (qr != uint32_t(delivered) || blk != uint32_t(delivered))
    h.env.fail("ctx=0: drain delivered " + std::to_string(delivered) + " blocks but STAT_QR is " +
               std::to_string(qr) + " and STAT_BLK " + std::to_string(blk));
  h.sb.allow_drop(0);
  h.sb.flush(0, "drain");

  clear_stats(h, 0);
  h.enable(0);
  for (int k = 0; k < 3; k++) h.send(0, h.env.uniform(20, 60), random_channel(h));
  h.finish_clean(ctxs);
}

void test_reconfig(Harness &h) {
  h.start();
  const jmd::Build &b = h.build;
  const Mode a = make_mode(4, 2, 0, 4);
  CtxSetup deep = setup_of(a);
  deep.ring_log2 = 6;
  h.setup(0, deep);
  h.setup(1, setup_of(make_mode(b.nr_max, 2, 1, 8)));
  for (int c : {0, 1}) h.send(c, 20, random_channel(h));
  h.wait_done(50000);
  const uint32_t base = reg::ctx(0, 0);

  // A commit with nothing outstanding is pending until the next descriptor is read
  const Mode bmode = make_mode(8, 4, 1, 8, 24, 90);
  if (h.commit(0, bmode)) h.env.fail("ctx=0: commit with nothing outstanding rejected");
  const uint32_t prod = h.est.prod(0);
  h.expect_reg(base + reg::kCfgStatus, 1 | prod << 16, "CFG_STATUS after a commit while running");
  h.expect_reg(base + reg::kCfgActive, h.cfg_word(a), "CFG_ACTIVE while a commit is pending");

  // A second commit before any descriptor replaces it
  const Mode c = make_mode(b.nr_max, std::min(3, b.nt_max), 2, 4, 20, 127);
  if (h.commit(0, c)) h.env.fail("ctx=0: replacing commit rejected");
  h.expect_reg(base + reg::kCfgStatus, 1 | prod << 16, "CFG_STATUS after a replacing commit");
  h.send(0, 30, random_channel(h));
  h.send(0, 30, random_channel(h));
  wait_pending_clear(h, 0);
  h.expect_reg(base + reg::kCfgActive, h.cfg_word(c), "CFG_ACTIVE after the pending descriptor was read");
  h.wait_done(50000);

  // Busy rule: with reads held off, a posted descriptor keeps the commit pending
  h.regs.write(reg::kCtrl, 1);
  h.env.wait_until([&] { return (h.regs.read(reg::kStatus) & 1) != 0; }, 20000, "STATUS.QUIESCED");
  h.memory.quiesced = true;
  const Mode d = make_mode(6, 2, 2, b.k_max, 16, 127);
  if (h.commit(0, d)) h.env.fail("ctx=0: commit D rejected");
  const uint32_t prod_d = h.est.prod(0);
  h.send(0, 25, random_channel(h));
  h.env.wait_until([&] { return h.est.unposted(0) == 0 && !h.est.doorbell_pending(0); }, 5000, "the doorbell");
  const Mode e = make_mode(4, 4, 0, 8);
  const uint32_t evt = h.commit(0, e);
  if (evt != reg::kEvtCfgBusy)
    h.env.fail("ctx=0: a commit after a descriptor was posted behind a pending one raised EVENT " + hex(evt) +
               ", expected CFG_BUSY");
  h.expect_reg(base + reg::kCfgStatus, 1 | prod_d << 16, "CFG_STATUS after a busy commit");
  h.memory.quiesced = false;
  h.regs.write(reg::kCtrl, 0);
  wait_pending_clear(h, 0);
  h.expect_reg(base + reg::kCfgActive, h.cfg_word(d), "CFG_ACTIVE after commit D applied");
  if (h.commit(0, e)) h.env.fail("ctx=0: commit after PENDING cleared rejected");

  // Commits while jobs are staged: blocks with E, then F behind them, then G
  for (int k = 0; k < 4; k++) h.send(0, h.env.uniform(5, 40), random_channel(h));
  const Mode f = make_mode(b.nr_max, b.nt_max, 1, b.k_max, 30, 64);
  wait_pending_clear(h, 0);
  if (h.commit(0, f)) h.env.fail("ctx=0: commit F rejected");
  for (int k = 0; k < 3; k++) h.send(0, h.env.uniform(5, 40), random_channel(h));
  wait_pending_clear(h, 0);
  const Mode g = make_mode(5, std::min(5, b.nt_max), 0, b.k_max, 10, 127);
  if (h.commit(0, g)) h.env.fail("ctx=0: commit G rejected");
  for (int k = 0; k < 3; k++) h.send(0, h.env.uniform(5, 40), random_channel(h));
  h.wait_done(100000);

  // Invalid commits change nothing
  const uint32_t status = h.regs.read(base + reg::kCfgStatus);
  const uint32_t active = h.regs.read(base + reg::kCfgActive);
  const Mode bad[] = {make_mode(3, 2, 0, 4), make_mode(b.nr_max + 1, 2, 0, 4), make_mode(4, 5, 0, 4),
                      make_mode(4, 1, 0, 4), make_mode(8, 2, 3, 4)};
  for (const Mode &m : bad) {
    const uint32_t ev = h.commit(0, m);
    if (ev != reg::kEvtCfgErr) h.env.fail("commit of " + mode_text(m) + " raised EVENT " + hex(ev) + ", expected CFG_ERR");
    h.expect_reg(base + reg::kCfgStatus, status, "CFG_STATUS after a rejected commit");
    h.expect_reg(base + reg::kCfgActive, active, "CFG_ACTIVE after a rejected commit");
  }
  // K code 3
  h.regs.write(base + reg::kCfg, h.cfg_word(a) | 3u << 16);
  h.regs.write(base + reg::kCfgCommit, 1);
  if ((h.regs.read(base + reg::kEvent) & 0x18) != reg::kEvtCfgErr) h.env.fail("commit with K code 3 not rejected");
  h.regs.write(base + reg::kEvent, 0x18);

  // An egress reserve below the minimum of the mode in force is refused
  const uint32_t b2 = reg::ctx(2, 0);
  const uint32_t rsv_before = h.regs.read(b2 + reg::kEgrRsv);
  h.regs.write(b2 + reg::kEgrRsv, 1);
  if ((h.regs.read(b2 + reg::kEvent) & reg::kEvtRsvErr) == 0)
    h.env.fail("ctx=2: a 1-page egress reserve not refused with RSV_ERR");
  h.expect_reg(b2 + reg::kEgrRsv, rsv_before, "ctx=2: EGR_RSV after a refused write");
  // A commit of a mode that needs more than the reserve (only the full build
  // has a mode over 2 pages)
  if (3 * b.nt_max > 16) {
    h.regs.write(b2 + reg::kEgrRsv, 2);
    h.regs.write(b2 + reg::kCfg, h.cfg_word(make_mode(b.nr_max, b.nt_max, 2, 4)));
    h.regs.write(b2 + reg::kCfgCommit, 1);
    if ((h.regs.read(b2 + reg::kEvent) & 0x18) != reg::kEvtCfgErr)
      h.env.fail("ctx=2: commit of a 3-page mode with a 2-page egress reserve not rejected");
    h.regs.write(b2 + reg::kEgrRsv, rsv_before);
  }
  h.regs.write(b2 + reg::kEvent, 0x3F);
  h.regs.write(b2 + reg::kEgrRsv, 3 | uint32_t(64 - 3 * b.num_ctx) / 2 << 16);

  // Mid-stream commits on context 0 while the others run, each bound to a descriptor
  // posted behind blocks of the previous configurations
  std::vector<int> ctxs = {0, 1};
  for (int c = 2; c < std::min(h.num_ctx, 4); c++) {
    h.setup(c, setup_of(random_mode(h)));
    ctxs.push_back(c);
  }
  for (int k = 0; k < 8; k++)
    for (int c : ctxs)
      if (c != 0) h.send(c, h.env.uniform(30, 80), random_channel(h));
  std::vector<uint64_t> bound;  // configuration of each block of context 0 from here on
  const long done_before = h.sb.blocks_done[0] + long(h.sb.pending(0));
  size_t most_configs = 0;
  long most_blocks = 0;
  auto outstanding = [&] {
    const long first = h.sb.blocks_done[0] - done_before;
    std::vector<uint64_t> live(bound.begin() + std::max(0L, first), bound.end());
    most_blocks = std::max(most_blocks, long(live.size()));
    std::sort(live.begin(), live.end());
    most_configs = std::max(most_configs, size_t(std::unique(live.begin(), live.end()) - live.begin()));
  };
  Mode last = a;
  const int commits = 10;
  for (int round = 0; round < commits; round++) {
    wait_pending_clear(h, 0);
    if (round > 0) {
      h.expect_reg(base + reg::kCfgActive, h.cfg_word(last), "CFG_ACTIVE once the committed descriptor was read");
      h.expect_reg(base + reg::kCfgActClamp, uint32_t(last.clamp), "CFG_ACT_CLMP once the committed descriptor was read");
    }
    outstanding();
    last = random_mode(h);
    if (h.commit(0, last)) h.env.fail("ctx=0: mid-stream commit of " + mode_text(last) + " rejected");
    if (round % 3 == 1) {
      last = random_mode(h);
      if (h.commit(0, last)) h.env.fail("ctx=0: replacing mid-stream commit of " + mode_text(last) + " rejected");
    }
    h.expect_reg(base + reg::kCfgStatus, 1 | uint32_t(h.est.prod(0)) << 16, "CFG_STATUS after a mid-stream commit");
    const int blocks = h.env.uniform(2, 6);
    for (int k = 0; k < blocks; k++) {
      h.send(0, h.env.uniform(4, 40), random_channel(h));
      bound.push_back(h.cfg_word(last) | uint64_t(last.clamp) << 32);
    }
    outstanding();
  }
  h.info("reconfig: " + std::to_string(commits) + " commits on context 0 beside " + std::to_string(ctxs.size() - 1) +
         " running contexts, at most " + std::to_string(most_configs) + " configurations among " +
         std::to_string(most_blocks) + " blocks of context 0 outstanding at once, ring of 64");
  h.send(1, 20, random_channel(h));
  h.finish_clean(ctxs);
}

void test_protocol(Harness &h) {
  h.start();
  h.setup(0, setup_of(make_mode(4, 2, 0, 4)));
  h.setup(1, setup_of(make_mode(8, 4, 1, 8)));
  h.chan.beat_gap_p = 0.1;
  for (int k = 0; k < 5; k++)
    for (int c : {0, 1}) h.send(c, h.env.uniform(10, 40), random_channel(h));

  struct Shot {
    int ctx;
    Violation kind;
    int other;
  };
  const Shot shots[] = {{0, Violation::orphan_second, 0}, {0, Violation::first_flag, 0},
                        {1, Violation::restart_first, 0}, {1, Violation::first_flag, 0},
                        {0, Violation::tdest_mismatch, 1}, {1, Violation::orphan_second, 1},
                        {0, Violation::restart_first, 0}, {1, Violation::tdest_mismatch, 0}};
  long expected[2] = {0, 0};
  long ambiguous = 0;
  for (int c : {0, 1}) {
    std::vector<long> at;
    for (const Shot &s : shots)
      if (s.ctx == c) at.push_back(h.env.uniform(1, int(h.chan.queued(c)) - 2));
    std::sort(at.begin(), at.end());
    size_t n = 0;
    for (const Shot &s : shots) {
      if (s.ctx != c) continue;
      h.chan.inject(c, s.kind, s.other, at[n++]);
      if (s.kind == Violation::tdest_mismatch)
        ambiguous++;
      else
        expected[c]++;
    }
  }
  h.wait_done(200000);
  if (h.chan.violations_sent != long(sizeof shots / sizeof shots[0]))
    h.env.fail("only " + std::to_string(h.chan.violations_sent) + " violations were sent");
  const long proto0 = read_ctx(h, 0, reg::kStatProto);
  const long proto1 = read_ctx(h, 1, reg::kStatProto);
  h.info("protocol: STAT_PROTO " + std::to_string(proto0) + " and " + std::to_string(proto1) + ", expected " +
         std::to_string(expected[0]) + " and " + std::to_string(expected[1]) + " plus " +
         std::to_string(ambiguous) + " TDEST mismatches counted on either context");
  if (proto0 < expected[0] || proto1 < expected[1] || proto0 + proto1 != expected[0] + expected[1] + ambiguous)
    h.env.fail("STAT_PROTO does not match the injected violations");
  for (int c : {0, 1}) {
    h.expect_reg(reg::ctx(c, reg::kStatDrop), 0, "STAT_DROP after protocol errors");
    h.regs.write(reg::ctx(c, reg::kStatClr), 1);
    h.sent_counts[c] = Harness::Counts{};
  }
  for (int c : {0, 1}) h.send(c, 20, random_channel(h));
  h.finish_clean({0, 1});
}

void test_regs(Harness &h) {
  h.start();
  const jmd::Build &b = h.build;
  const int egr_shared = 64 - 3 * b.num_ctx;
  const int smp_shared = b.num_ctx * 128 / 16 - 4 * b.num_ctx;
  for (int c = 0; c < b.num_ctx; c++) {
    const uint32_t base = reg::ctx(c, 0);
    const std::string who = "ctx=" + std::to_string(c) + " ";
    h.expect_reg(base + reg::kCfg, 0x10000204, who + "CFG reset value");
    h.expect_reg(base + reg::kCfgActive, 0x10000204, who + "CFG_ACTIVE reset value");
    h.expect_reg(base + reg::kCfgClamp, 127, who + "CFG_CLAMP reset value");
    h.expect_reg(base + reg::kCfgActClamp, 127, who + "CFG_ACT_CLMP reset value");
    h.expect_reg(base + reg::kWeight, 1, who + "WEIGHT reset value");
    h.expect_reg(base + reg::kRingSize, 4, who + "RING_SIZE reset value");
    h.expect_reg(base + reg::kAxiLimit, 2, who + "AXI_LIMIT reset value");
    h.expect_reg(base + reg::kSmpCeil, uint32_t(smp_shared / 2), who + "SMP_CEIL reset value");
    h.expect_reg(base + reg::kEgrRsv, 3 | uint32_t(egr_shared / 2) << 16, who + "EGR_RSV reset value");
    for (uint32_t off : {reg::kCfgStatus, reg::kRate, reg::kRingBaseLo, reg::kRingBaseHi, reg::kRingProd,
                         reg::kRingCons, reg::kCtxState, reg::kFault, reg::kEvent, reg::kEventEn, reg::kStatVec,
                         reg::kStatBlk, reg::kStatDrop, reg::kStatProto, reg::kStatQr})
      h.expect_reg(base + off, 0, who + "register " + hex(off) + " reset value");
  }
  h.info("POOLS after reset: " + hex(h.regs.read(reg::kPools)));

  // Unmapped addresses read 0 and ignore writes
  for (uint32_t a : {0x018u, 0x0FCu, reg::ctx(0, 0x78), reg::ctx(0, 0x7C)}) {
    h.regs.write(a, 0xFFFFFFFF);
    h.expect_reg(a, 0, "unmapped address");
  }
  if (0x100 + 0x80 * uint32_t(b.num_ctx) < 0x1000) h.expect_reg(0x100 + 0x80 * uint32_t(b.num_ctx), 0, "beyond the last context");

  // Read-only fields and partial strobes
  h.regs.write(reg::kId, 0);
  h.expect_reg(reg::kId, reg::kIdValue, "ID after a write");
  h.regs.write(reg::ctx(0, reg::kCfgActive), 0);
  h.expect_reg(reg::ctx(0, reg::kCfgActive), 0x10000204, "CFG_ACTIVE after a write");
  h.regs.write(reg::ctx(0, reg::kWeight), 7, 0x1);
  h.expect_reg(reg::ctx(0, reg::kWeight), 1, "WEIGHT after a write with WSTRB 1");
  h.regs.write(reg::ctx(0, reg::kWeight), 7);
  h.expect_reg(reg::ctx(0, reg::kWeight), 7, "WEIGHT after a full write");

  // Read and write in the same cycle: the read sees the old value
  uint32_t old = 0;
  bool done = false;
  h.regs.post_pair(reg::ctx(0, reg::kWeight), 9, reg::ctx(0, reg::kWeight), [&](uint32_t v) {
    old = v;
    done = true;
  });
  h.env.wait_until([&] { return done; }, 1000, "the paired access");
  if (old != 7) h.env.fail("a read paired with a write returned " + hex(old) + ", expected the old value 0x7");
  h.expect_reg(reg::ctx(0, reg::kWeight), 9, "WEIGHT after the paired write");

  // Fields written only while disabled
  h.setup(0, setup_of(make_mode(4, 2, 0, 4)));
  const uint32_t base = reg::ctx(0, 0);
  const uint32_t size = h.regs.read(base + reg::kRingSize);
  h.regs.write(base + reg::kRingSize, size == 4 ? 5 : 4);
  h.expect_reg(base + reg::kRingSize, size, "RING_SIZE written while running");
  const uint32_t lo = h.regs.read(base + reg::kRingBaseLo);
  h.regs.write(base + reg::kRingBaseLo, lo ^ 0x1000);
  h.expect_reg(base + reg::kRingBaseLo, lo, "RING_BASE_LO written while running");

  // EVENT is write-one-to-clear
  h.regs.write(base + reg::kCfg, 0x10000203);  // NR 3 is out of range
  h.regs.write(base + reg::kCfgCommit, 1);
  h.expect_reg(base + reg::kEvent, reg::kEvtCfgErr, "EVENT after a bad commit");
  h.expect_reg(reg::kIrqStatus, 1, "IRQ_STATUS with CFG_ERR enabled");
  if (!h.env.ports().irq) h.env.fail("o_irq low with an enabled event set");
  h.regs.write(base + reg::kEvent, 0);
  h.expect_reg(base + reg::kEvent, reg::kEvtCfgErr, "EVENT after writing 0");
  h.regs.write(base + reg::kEvent, reg::kEvtCfgErr);
  h.expect_reg(base + reg::kEvent, 0, "EVENT after writing 1");
  h.env.run(2);
  if (h.env.ports().irq) h.env.fail("o_irq high after the event was cleared");

  h.send(0, 10);
  h.finish_clean({0});
}

}  // namespace

std::map<std::string, TestFn> &test_registry() {
  static std::map<std::string, TestFn> registry = {
      {"smoke", test_smoke},
      {"modes", test_modes},
      {"exhaustive", test_exhaustive},
      {"noiseless_qam", test_noiseless_qam},
      {"bank_reuse", test_bank_reuse},
      {"rate_one_ctx", test_rate_one_ctx},
      {"latency", test_latency},
      {"global_reset", test_global_reset},
      {"burst", test_burst},
      {"multi", test_multi},
      {"withhold", test_withhold},
      {"axi_error", test_axi_error},
      {"ctx_reset", test_ctx_reset},
      {"drain", test_drain},
      {"reconfig", test_reconfig},
      {"protocol", test_protocol},
      {"regs", test_regs},
      {"llr_window", test_llr_window},
  };
  return registry;
}

const std::map<std::string, TestFn> &tests() { return test_registry(); }

TestRegistration::TestRegistration(const char *name, TestFn fn) {
  if (!test_registry().emplace(name, fn).second) {
    std::fprintf(stderr, "Error: test %s registered twice\n", name);
    std::abort();
  }
}

}  // namespace tb
