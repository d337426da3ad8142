// A priori LLR input tests of jmd_top
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>

#include "tb_latency.h"
#include "tb_tests.h"

namespace tb {

using jmd::Mode;

namespace {

// Beats of a flagged block's a priori LLRs
int apri_beats(const Mode &m, int len) { return (len * m.llrs_per_vector() + 15) / 16; }

Apri kind_of(int n) {
  const Apri kinds[3] = {Apri::uniform, Apri::gaussian, Apri::saturated};
  return kinds[n % 3];
}

// Vectors issued per context, counted by the latency monitor
std::shared_ptr<std::vector<long>> count_issues(Harness &h) {
  auto issued = std::make_shared<std::vector<long>>(h.num_ctx, 0);
  latency_log().on_issue = [issued](int ctx, bool) { (*issued)[ctx]++; };
  return issued;
}

void expect_apr_pool_free(Harness &h, const std::string &when) {
  const uint32_t free_pages = (h.regs.read(reg::kPools) >> 8) & 0xFF;
  if (free_pages != uint32_t(h.apr_shared_pages()))
    h.env.fail("POOLS[15:8] " + std::to_string(free_pages) + " " + when + ", expected every shared a priori page (" +
               std::to_string(h.apr_shared_pages()) + ")");
}

void commit_mode(Harness &h, int ctx, const Mode &m) {
  if (const uint32_t evt = h.commit(ctx, m))
    h.env.fail(ctx_name(ctx) + ": valid commit of " + mode_text(m) + " rejected, EVENT " + hex(evt));
}

std::string rate_text(long cycles, long vectors) {
  char text[64];
  std::snprintf(text, sizeof text, "%.3f", vectors ? double(cycles) / double(vectors) : 0.0);
  return text;
}

// ---------------------------------------------------------------------------

void test_apri_modes(Harness &h) {
  h.start();
  h.apr.idle_p = 0.2;
  h.apr.zero_keep_p = 0.5;
  h.apr.junk_keep_p = 0.3;
  h.chan.idle_p = 0.05;
  const jmd::Build &b = h.build;
  std::vector<Mode> modes;
  modes.push_back(make_mode(4, 2, 0, 4));
  modes.push_back(make_mode(b.nr_max, b.nt_max, 2, b.k_max, 16, 127));
  modes.push_back(make_mode(b.nr_max, b.nt_max, 0, b.k_max, 40, 100));
  modes.push_back(make_mode(4, 4, 1, 8, 16, 60));
  modes.push_back(make_mode(b.nr_max, 2, 2, 4, 0, 127));
  modes.push_back(make_mode(5, 3, 1, b.k_max, 255, 5));
  modes.push_back(make_mode(b.nt_max, b.nt_max, 2, 8, 12, 127));
  const int random_count = b.num_ctx == 16 ? 17 : 9;
  for (int i = 0; i < random_count; i++) modes.push_back(random_mode(h));

  // A round gives each context its next mode, so the contexts' a priori beats interleave
  std::vector<bool> used(h.num_ctx, false);
  std::vector<int> ctxs;
  for (size_t first = 0; first < modes.size(); first += h.num_ctx) {
    for (size_t i = first; i < std::min(modes.size(), first + h.num_ctx); i++) {
      const int c = int(i % h.num_ctx);
      const Mode &m = modes[i];
      h.info("mode " + std::to_string(i) + " on context " + std::to_string(c) + ": " + mode_text(m));
      if (!used[c]) {
        h.setup(c, setup_of(m));
        used[c] = true;
        ctxs.push_back(c);
      } else {
        wait_pending_clear(h, c);
        commit_mode(h, c, m);
      }
      const int blocks = h.env.uniform(2, 3);
      for (int k = 0; k < blocks; k++) h.send(c, h.env.uniform(1, 40), random_channel(h), kind_of(int(i) + k));
    }
    h.wait_done(400000);
  }
  h.finish_clean(ctxs);
}

// Flagged blocks with a priori LLRs of 0 against release 1.0's LLRs of the
// same samples, each sent unflagged too
void test_apri_zero(Harness &h) {
  long model_mismatch = 0, vectors = 0;
  h.expect_apri_fn = [&](const Block &blk, const std::vector<jmd::Cplx> &y, const std::vector<int8_t> &la) {
    const std::vector<int8_t> plain = jmd::detect(h.build, blk.mode, blk.qr, y);
    if (jmd::detect(h.build, blk.mode, blk.qr, y, la) != plain) model_mismatch++;
    vectors++;
    return plain;
  };
  h.start();
  h.apr.idle_p = 0.1;
  const jmd::Build &b = h.build;
  std::vector<Mode> modes = {make_mode(4, 2, 0, 4), make_mode(b.nr_max, b.nt_max, 2, b.k_max),
                             make_mode(b.nr_max, b.nt_max, 1, 8, 40, 90), make_mode(6, 3, 2, b.k_max, 255, 20)};
  for (int i = 0; i < 4; i++) modes.push_back(random_mode(h));
  std::vector<int> ctxs;
  for (size_t i = 0; i < modes.size(); i++) {
    const int c = int(i % h.num_ctx);
    if (int(i) < h.num_ctx) {
      h.setup(c, setup_of(modes[i]));
      ctxs.push_back(c);
    } else {
      h.wait_done(200000);
      wait_pending_clear(h, c);
      commit_mode(h, c, modes[i]);
    }
    h.info("zero: context " + std::to_string(c) + ": " + mode_text(modes[i]));
    for (int k = 0; k < 3; k++) {
      const Block &plain = h.send(c, h.env.uniform(1, 48), random_channel(h));
      Channel same;
      same.h = plain.h;
      same.y = plain.y;
      same.nv_override = plain.nv;
      h.send(c, plain.len, same, Apri::zero);
    }
  }
  h.finish_clean(ctxs);
  h.info("zero: " + std::to_string(vectors) + " flagged vectors");
  if (model_mismatch)
    h.env.fail("the bit-exact model with a priori LLRs of 0 differs from its release 1.0 LLRs on " +
               std::to_string(model_mismatch) + " of " + std::to_string(vectors) + " vectors");
}

// Max-log over all 16 hypotheses of Nt 2 QPSK with a priori LLRs, in the
// integer arithmetic of the soft output. The LLRs do not depend on how ties
// for the decision are broken: tied entries that differ in a bit give L_D 0.
std::vector<int8_t> exhaustive_apri(const jmd::Build &b, const Block &blk, const std::vector<jmd::Cplx> &y,
                                    const std::vector<int8_t> &apriori) {
  auto rnd = [](int64_t x, int s) { return s == 0 ? x : (x + (int64_t(1) << (s - 1))) >> s; };
  auto sat = [](int64_t x, int w) {
    const int64_t lim = (int64_t(1) << (w - 1)) - 1;
    return std::clamp(x, -lim, lim);
  };
  auto satu = [](int64_t x, int w) { return std::clamp<int64_t>(x, 0, (int64_t(1) << w) - 1); };

  const jmd::QrResult &qr = blk.qr;
  const std::vector<int64_t> z = jmd::rotate(b, qr, y);
  int64_t d[16];
  for (int hyp = 0; hyp < 16; hyp++) {
    int s[4];
    for (int l = 0; l < 4; l++) s[l] = (hyp >> l) & 1 ? 1 : -1;
    int64_t acc_metric = 0;
    for (int r = 3; r >= 0; r--) {
      int64_t acc = z[r];
      for (int j = r + 1; j < 4; j++) acc -= qr.u[r][j] * s[j];
      const int64_t e = sat(acc, 18) - s[r] * qr.u[r][r];
      acc_metric = satu(acc_metric + satu(rnd(e * e, 6), 22), 22);
    }
    d[hyp] = acc_metric;
  }
  const int64_t d0 = *std::min_element(d, d + 16);

  // Level l is sorted stream l / 2, which is user perm[l / 2]; its one bit is 1 for s = +1
  int index[4];
  int64_t la[4];
  for (int l = 0; l < 4; l++) {
    index[l] = qr.perm[l / 2] * 2 + l % 2;
    la[l] = std::max<int64_t>(apriori[index[l]], -127);
  }
  int64_t m[16];
  for (int hyp = 0; hyp < 16; hyp++) {
    int64_t p = 0;
    for (int l = 0; l < 4; l++) p += (hyp >> l) & 1 ? std::max<int64_t>(0, la[l]) : std::max<int64_t>(0, -la[l]);
    m[hyp] = std::min<int64_t>(rnd((d[hyp] - d0) * int64_t(qr.scale_m), qr.scale_s), 8191) + p;
  }
  int best = 0;
  for (int hyp = 1; hyp < 16; hyp++)
    if (m[hyp] < m[best]) best = hyp;

  std::vector<int8_t> llr(4, 0);
  for (int l = 0; l < 4; l++) {
    const int bit0 = (best >> l) & 1;
    int64_t mc = -1;
    for (int hyp = 0; hyp < 16; hyp++)
      if (((hyp >> l) & 1) != bit0 && (mc < 0 || m[hyp] < mc)) mc = m[hyp];
    const int64_t ld = bit0 ? m[best] - mc : mc - m[best];
    llr[index[l]] = int8_t(std::clamp<int64_t>(ld - la[l], -127, 127));
  }
  return llr;
}

void test_apri_exhaustive(Harness &h) {
  if (h.build.k_max < 16) h.env.fail("apri_exhaustive needs K 16, which this build does not have");
  long model_mismatch = 0, vectors = 0, moved = 0;
  h.expect_apri_fn = [&](const Block &blk, const std::vector<jmd::Cplx> &y, const std::vector<int8_t> &la) {
    const std::vector<int8_t> ex = exhaustive_apri(h.build, blk, y, la);
    if (jmd::detect(h.build, blk.mode, blk.qr, y, la) != ex) model_mismatch++;
    // Decisions that the a priori LLRs turned against the channel alone
    const std::vector<int8_t> plain = jmd::detect(h.build, blk.mode, blk.qr, y);
    for (size_t n = 0; n < ex.size(); n++) moved += plain[n] != 0 && (plain[n] < 0) != (int(ex[n]) + la[n] < 0);
    vectors++;
    return ex;
  };
  h.start();
  h.apr.idle_p = 0.3;
  const int nrs[4] = {4, 6, 9, h.build.nr_max};
  for (int i = 0; i < 4; i++) {
    const Mode m = make_mode(nrs[i], 2, 0, 16, h.env.uniform(8, 40), 127);
    h.info("apri_exhaustive: " + mode_text(m));
    if (i == 0)
      h.setup(0, setup_of(m));
    else
      commit_mode(h, 0, m);
    for (int k = 0; k < 6; k++) h.send(0, h.env.uniform(8, 40), random_channel(h, -6, 12), kind_of(k));
    h.wait_done(200000);
  }
  h.finish_clean({0});
  h.info("apri_exhaustive: " + std::to_string(vectors) + " vectors, " + std::to_string(moved) +
         " bits whose a posteriori sign differs from the channel's decision");
  if (model_mismatch)
    h.env.fail("the bit-exact model's LLRs differ from the exhaustive max-log with a priori LLRs on " +
               std::to_string(model_mismatch) + " of " + std::to_string(vectors) + " vectors");
}

void test_apri_saturate(Harness &h) {
  // Pattern of each block's a priori LLRs, by block number
  int pattern = 0;
  h.apri_value = [&](const Block &, int, int n, uint8_t bit) -> int8_t {
    switch (pattern) {
      case 0: return 127;
      case 1: return -127;
      case 2: return -128;
      case 3: return bit ? 127 : -128;  // against the transmitted bits
      case 4: return bit ? -128 : 127;  // with them
      case 5: return n % 2 ? -128 : 127;
      default: {
        const int8_t values[3] = {127, -127, -128};
        return values[h.env.uniform(0, 2)];
      }
    }
  };
  h.start();
  const jmd::Build &b = h.build;
  const std::vector<Mode> modes = {make_mode(b.nr_max, b.nt_max, 2, b.k_max, 255, 127),
                                   make_mode(b.nr_max, b.nt_max, 2, b.k_max, 16, 127),
                                   make_mode(4, 2, 0, 4, 16, 127), make_mode(8, 4, 1, std::min(8, b.k_max), 30, 5)};
  std::vector<int> ctxs;
  for (size_t i = 0; i < modes.size(); i++) {
    const int c = int(i % h.num_ctx);
    h.setup(c, setup_of(modes[i]));
    ctxs.push_back(c);
    h.info("saturate: context " + std::to_string(c) + ": " + mode_text(modes[i]));
  }
  // The harness draws a block's LLRs as it sends it, so blocks go one at a time
  for (pattern = 0; pattern < 7; pattern++)
    for (int c : ctxs)
      for (double snr : {0.0, 25.0}) {
        Channel ch = random_channel(h, snr, snr);
        h.send(c, h.env.uniform(8, 40), ch, Apri::saturated);
      }
  h.finish_clean(ctxs);
}

// Flagged and unflagged blocks in one context, with mode changes between flagged blocks
void test_apri_mixed(Harness &h) {
  h.start();
  h.apr.idle_p = 0.1;
  h.apr.zero_keep_p = 0.5;
  h.apr.junk_keep_p = 0.3;
  const jmd::Build &b = h.build;
  const std::vector<std::vector<Mode>> plans = {
      {make_mode(4, 2, 0, 4), make_mode(b.nr_max, b.nt_max, 2, b.k_max), make_mode(6, 3, 1, 8, 30, 80)},
      {make_mode(b.nr_max, b.nt_max, 1, 8), make_mode(5, 3, 0, b.k_max), make_mode(b.nr_max, 4, 2, 4, 200, 127)}};
  // F flagged, U unflagged, C the next mode
  const std::string sequence = "FUF C FFU C UFF C FUUF";
  std::vector<int> ctxs;
  for (size_t i = 0; i < plans.size(); i++) {
    h.setup(int(i), setup_of(plans[i][0]));
    ctxs.push_back(int(i));
  }
  std::vector<size_t> step(ctxs.size(), 0);
  std::vector<int> mode(ctxs.size(), 0);
  int flagged = 0, plain = 0;
  for (char what : sequence) {
    if (what == ' ') continue;
    for (int c : ctxs) {
      if (what == 'C') {
        mode[c] = (mode[c] + 1) % int(plans[c].size());
        wait_pending_clear(h, c);
        commit_mode(h, c, plans[c][mode[c]]);
        continue;
      }
      const int len = h.env.chance(0.2) ? 1 : h.env.uniform(2, 60);
      if (what == 'F') {
        h.send(c, len, random_channel(h), kind_of(flagged++));
      } else {
        h.send(c, len, random_channel(h));
        plain++;
      }
    }
  }
  h.finish_clean(ctxs);
  h.info("mixed: " + std::to_string(flagged) + " flagged and " + std::to_string(plain) + " unflagged blocks");
}

// AP-1: a group is issued only when its own a priori LLRs are stored
void test_apri_withheld(Harness &h) {
  h.start();
  auto issued = count_issues(h);
  const jmd::Build &b = h.build;
  const Mode big = make_mode(b.nr_max, b.nt_max, 2, b.k_max);
  h.setup(0, setup_of(big));
  h.dec.window[0] = 4096;

  // Blocks n and n+1 of 16 vectors back to back, n+1's LLRs withheld
  h.apr.budget[0] = apri_beats(big, 16);
  h.send(0, 16, random_channel(h), Apri::uniform);
  h.send(0, 16, random_channel(h), Apri::gaussian);
  h.env.wait_until([&] { return h.sb.blocks_done[0] == 1; }, 50000, "block n to leave");
  h.env.wait_until([&] { return h.chan.queued(0) == 0 && !h.chan.busy(); }, 20000, "block n+1's samples");
  h.env.progress();
  h.env.run(4000);
  if ((*issued)[0] != 16)
    h.env.fail("ctx=0: " + std::to_string((*issued)[0]) + " vectors issued with block n+1's a priori LLRs withheld, "
               "expected block n's 16");
  if (h.sb.open(0)) h.env.fail("ctx=0: LLRs of block n+1 left with its a priori LLRs withheld");
  h.apr.budget[0] = -1;
  h.wait_done(50000, "block n+1 once its a priori LLRs are sent");

  // A 32-vector block with only its first group's LLRs sent
  const Mode mid = make_mode(6, 3, 1, std::min(8, b.k_max), 24, 127);
  commit_mode(h, 0, mid);
  for (int len : {32, 40}) {
    const long before = (*issued)[0];
    h.apr.budget[0] = apri_beats(mid, 16);
    h.send(0, len, random_channel(h), Apri::uniform);
    h.env.wait_until([&] { return (*issued)[0] - before >= 16; }, 50000, "the first group to issue");
    h.env.wait_until([&] { return h.chan.queued(0) == 0 && !h.chan.busy(); }, 20000, "the block's samples");
    h.env.progress();
    h.env.run(4000);
    if ((*issued)[0] - before != 16)
      h.env.fail("ctx=0: " + std::to_string((*issued)[0] - before) + " vectors of a " + std::to_string(len) +
                 "-vector block issued with only its first group's a priori LLRs sent");
    h.info("withheld: " + std::to_string(len) + "-vector block stopped after its first group, " +
           std::to_string(h.dec.beats[0]) + " LLR beats so far");
    h.apr.budget[0] = -1;
    h.wait_done(50000, "the rest of the block once its a priori LLRs are sent");
  }
  h.finish_clean({0});
}

// AP-3: every context flagged at full rate, a priori beats of three contexts in every frame
void test_apri_rate16(Harness &h) {
  h.start();
  const jmd::Build &b = h.build;
  const Mode m = make_mode(b.nr_max, b.nt_max, 2, b.k_max);
  const double beats_per_vector = m.llrs_per_vector() / 16.0;
  h.memory.latency_min = 20;
  h.memory.latency_max = 60;

  // The source sends exactly the pipeline's a priori rate, each beat of a
  // frame from another context in turn, after filling every context with two
  // groups. Its supply then never runs ahead into the credit limit, which would
  // leave the frames to the few contexts that hold credit.
  h.apr.round_robin = true;
  h.apr.frame_beats = beats_per_vector;
  auto times = VectorTimes::attach(h);
  std::vector<int> ctxs;
  for (int c = 0; c < h.num_ctx; c++) {
    CtxSetup s = setup_of(m);
    s.ring_log2 = 5;
    s.axi_limit = 4;
    h.setup(c, s);
    h.dec.window[c] = 4096;
    h.chan.hold[c] = true;
    times->track(c, m.llrs_per_vector());
    ctxs.push_back(c);
  }
  // About 5,000 vectors in all
  std::vector<int> lengths;
  for (int n = 0; n < 48 / h.num_ctx; n++) lengths.push_back(n % 2 ? 128 : 96);
  for (int len : lengths)
    for (int c : ctxs) h.send(c, len, random_channel(h, 5, 20), Apri::uniform);
  const long fill = 2 * apri_beats(m, 16);
  h.env.wait_until([&] {
    for (int c : ctxs)
      if (h.apr.stored[c] < fill) return false;
    return true;
  }, 20000, "two groups of a priori LLRs in every context");
  for (int c : ctxs) h.chan.hold[c] = false;

  // Contexts per frame, from the a priori beats
  std::vector<std::vector<int>> frames;
  const long frame0 = h.env.cycle() / 4;
  h.apr.on_beat = [&](int ctx, long, bool, long cycle) {
    const size_t f = size_t(cycle / 4 - frame0);
    if (frames.size() <= f) frames.resize(f + 1);
    frames[f].push_back(ctx);
  };

  const long t0 = h.env.cycle();
  h.env.wait_until([&] {
    for (int c : ctxs)
      if (h.sb.pending(c) == 0) return true;
    return false;
  }, 600000, "the first context to finish");
  const long t1 = h.env.cycle() - 1000;
  h.wait_done(200000);
  h.apr.on_beat = nullptr;

  long from = t0;
  for (int c : ctxs) from = std::max(from, times->cycles[c].size() < size_t(lengths[0]) ? t1 : times->cycles[c][lengths[0] - 1]);
  std::vector<long> steady;
  for (const auto &e : times->all)
    if (e.first >= from && e.first <= t1) steady.push_back(e.first);
  if (steady.size() < 1000) h.env.fail("too few vectors in the steady state");
  const long cycles = steady.back() - steady.front();
  const long vectors = long(steady.size()) - 1;

  long counted = 0, three = 0, most = 0;
  for (long f = from / 4 - frame0; f < t1 / 4 - frame0 && f < long(frames.size()); f++) {
    std::vector<int> seen = frames[f];
    std::sort(seen.begin(), seen.end());
    const long distinct = std::unique(seen.begin(), seen.end()) - seen.begin();
    counted++;
    three += distinct >= 3;
    most = std::max(most, distinct);
  }
  std::printf("apri_rate16: %d contexts flagged, %s, blocks of 96 to 128 vectors: %s cycles per vector over %ld vectors "
              "(from LLR vector completions); a priori beats of three or more contexts in %ld of %ld frames, at most %ld\n",
              h.num_ctx, mode_text(m).c_str(), rate_text(cycles, vectors).c_str(), vectors, three, counted, most);
  h.finish_clean(ctxs);
  if (b.num_ctx == 16 && three != counted)
    expect_stat(h, false, "a priori beats of three contexts in every frame of the steady state");
  // One group of slack for the vector completions at either end
  if (cycles > 4 * vectors + 64)
    h.env.fail("below one vector per 4 cycles with every context flagged: " + rate_text(cycles, vectors) +
               " cycles per vector");
}

// AP-3: blocks whose a priori LLRs end on a half word complete with no next block
void test_apri_halfword(Harness &h) {
  h.start();
  struct Plan {
    Mode mode;
    std::vector<int> lengths;
  };
  // A priori beats: 1 and 25 in turn, so that every block ends on a half word
  // in two of the contexts (at 1, 27 and at 25, 51 beats)
  const std::vector<Plan> plans = {{make_mode(4, 2, 0, 4), {1, 100, 4, 99}},
                                   {make_mode(4, 2, 0, 4), {100, 1, 99, 4}},
                                   {make_mode(4, 3, 0, 4), {66, 1, 65, 2}},
                                   {make_mode(4, 3, 1, 4), {33, 1, 33, 1}}};
  std::vector<int> ctxs;
  for (size_t i = 0; i < plans.size(); i++) {
    h.setup(int(i), setup_of(plans[i].mode));
    ctxs.push_back(int(i));
  }
  std::vector<long> position(ctxs.size(), 0);
  int halves = 0;
  for (int round = 0; round < 4; round++) {
    std::string beats;
    for (int c : ctxs) {
      const Plan &p = plans[c];
      const int len = p.lengths[round];
      h.send(c, len, random_channel(h), kind_of(round + c));
      position[c] += apri_beats(p.mode, len);
      halves += position[c] % 2;
      beats += " " + std::to_string(apri_beats(p.mode, len)) + (position[c] % 2 ? " (half word)" : "");
    }
    h.info("halfword: round " + std::to_string(round) + ", a priori beats per context:" + beats);
    h.wait_done(30000, "blocks whose a priori LLRs end on a half word, with no next block sent");
  }
  expect_stat(h, halves >= 8, "blocks ending on a half word");
  h.finish_clean(ctxs);
}

// AP-4: a drain frees the a priori LLRs of flagged blocks it leaves unprocessed
void test_apri_drain(Harness &h) {
  h.start();
  auto issued = count_issues(h);
  const Mode m = make_mode(8, 4, 1, 4);
  const std::vector<int> ctxs = {0, 1};
  h.setup(0, setup_of(m));
  h.setup(1, setup_of(random_mode(h)));
  for (int k = 0; k < 4; k++) h.send(1, h.env.uniform(20, 60), random_channel(h), kind_of(k));

  // Four flagged blocks, all their a priori LLRs stored before the samples come
  h.chan.hold[0] = true;
  const std::vector<int> lengths = {200, 24, 24, 24};
  for (size_t k = 0; k < lengths.size(); k++) h.send(0, lengths[k], random_channel(h), kind_of(int(k)));
  h.env.wait_until([&] { return h.apr.queued(0) == 0 && h.est.unposted(0) == 0 && !h.est.doorbell_pending(0); },
                   20000, "the a priori LLRs and descriptors of context 0");
  h.chan.hold[0] = false;
  h.env.wait_until([&] { return h.sb.open(0); }, 50000, "the first block to start leaving");
  h.drain_ctx(0);
  const long delivered = h.sb.blocks_done[0];
  const uint32_t qr = read_ctx(h, 0, reg::kStatQr);
  h.info("drain: " + std::to_string(delivered) + " of 4 flagged blocks delivered, STAT_QR " + std::to_string(qr));
  if (qr != uint32_t(delivered)) h.env.fail("ctx=0: drain delivered " + std::to_string(delivered) + " blocks, STAT_QR " + std::to_string(qr));
  expect_stat(h, delivered < 4, "a flagged block left unprocessed by the drain with its a priori LLRs stored");
  h.sb.allow_drop(0);
  h.sb.flush(0, "drain");

  // Blocks of the same length as the ones left behind pair with their own LLRs
  clear_stats(h, 0);
  h.enable(0);
  for (int k = 0; k < 3; k++) h.send(0, 24, random_channel(h), kind_of(k));
  h.wait_done(100000);

  // A drain waits for the a priori LLRs of a block it finishes
  const long before = (*issued)[0];
  h.apr.budget[0] = apri_beats(m, 32);
  h.send(0, 64, random_channel(h), Apri::uniform);
  h.env.wait_until([&] { return (*issued)[0] - before >= 32 && h.chan.queued(0) == 0 && !h.chan.busy(); }, 50000,
                   "the block's first two groups");
  struct Release {
    long at = -1;
    long blocks = 0;
    long clears = 0;
    bool done = false;
  };
  auto release = std::make_shared<Release>();
  release->blocks = h.sb.blocks_done[0];
  release->clears = h.apr.clears(0);
  Harness *hp = &h;
  h.env.every_cycle([hp, release] {
    if (release->done || release->at < 0 || hp->env.cycle() < release->at) return;
    release->done = true;
    if (hp->sb.blocks_done[0] != release->blocks || hp->apr.clears(0) != release->clears)
      hp->env.fail("ctx=0: the drain completed before the a priori LLRs of its last block arrived");
    hp->apr.budget[0] = -1;
  });
  release->at = h.env.cycle() + 3000;
  h.drain_ctx(0);
  if (!release->done) h.env.fail("ctx=0: the drain completed with the block's a priori LLRs withheld");
  if (h.sb.blocks_done[0] != release->blocks + 1) h.env.fail("ctx=0: the drain did not deliver the block it waited for");
  clear_stats(h, 0);
  h.enable(0);
  for (int k = 0; k < 2; k++) h.send(0, h.env.uniform(10, 40), random_channel(h), kind_of(k));
  h.finish_clean(ctxs);
}

// AP-5: a priori blocks of the wrong length fault only their own context
void test_apri_length(Harness &h) {
  h.start();
  auto issued = count_issues(h);
  const int victim = 0;
  std::vector<int> others;
  for (int c = 1; c < std::min(h.num_ctx, 4); c++) {
    h.setup(c, setup_of(random_mode(h)));
    others.push_back(c);
  }
  auto feed_others = [&] {
    for (int c : others)
      if (h.sb.pending(c) < 2) h.send(c, h.env.uniform(10, 50), random_channel(h), kind_of(c));
  };
  h.setup(victim, setup_of(make_mode(4, 3, 0, 4)));

  // An a priori block that has ended when its flagged block comes up for issue
  // faults the context then, before the block's first group. A late one lets
  // the groups its beats cover issue, and faults the context when it ends
  // with the wrong length or runs past the block's beats.
  struct Case {
    const char *name;
    Mode mode;
    int len;
    int llrs;  // a priori LLRs sent
    bool late;
  };
  const Mode q3 = make_mode(4, 3, 0, 4);
  const Mode q16 = make_mode(8, 4, 1, 4);
  const std::vector<Case> cases = {{"long in the last beat (606 of 600 LLRs, 38 beats)", q3, 100, 606, false},
                                   {"short in the last beat (594 of 600 LLRs, 38 beats)", q3, 100, 594, false},
                                   {"short by 8 beats", q16, 48, 40 * 16, false},
                                   {"long by 12 beats", q16, 48, 60 * 16, false},
                                   {"short by one LLR in a single beat", q16, 1, 15, false},
                                   {"short by 8 beats, ending after two groups issued", q16, 48, 40 * 16, true},
                                   {"long by one beat, sent after two groups issued", q16, 48, 49 * 16, true}};
  for (const Case &k : cases) {
    feed_others();
    commit_mode(h, victim, k.mode);

    // A block of the right length, with a partial last beat in Nt 3, passes first
    const int ok_len = k.mode.nt == 3 ? 100 : 20;
    h.send(victim, ok_len, random_channel(h), Apri::uniform);
    h.wait_done(100000, "the victim's good block");
    const long before = (*issued)[victim];

    // An early a priori block is stored whole before the descriptor is
    // posted. No beat reaches the context once it has faulted, where it
    // would be dropped.
    h.queue_apriori = false;
    h.est.hold[victim] = !k.late;
    if (k.late) h.apr.budget[victim] = 2 * apri_beats(k.mode, 16);
    Block &bad = h.send(victim, k.len, random_channel(h), Apri::uniform);
    h.queue_apriori = true;
    std::vector<int8_t> llrs = bad.apriori;
    llrs.resize(size_t(k.llrs));
    for (size_t n = bad.apriori.size(); n < llrs.size(); n++) llrs[n] = int8_t(h.env.uniform(-128, 127));
    h.sb.allow_drop(victim);
    h.apr.push(victim, bad.id, llrs);
    long allowed = 0;
    if (k.late) {
      allowed = 32;
      h.env.wait_until([&] { return (*issued)[victim] - before >= allowed; }, 50000, "the first two groups");
      h.apr.budget[victim] = -1;
    } else {
      h.env.wait_until([&] { return h.apr.queued(victim) == 0; }, 20000, "the wrong a priori block");
      h.est.hold[victim] = false;
    }
    expect_fault(h, victim, reg::kFaultApri);
    h.env.run(2000);
    const long n = (*issued)[victim] - before;
    h.info("length: " + std::string(k.name) + ": FAULT.APRI_ERR with " + std::to_string(n) + " of " +
           std::to_string(k.len) + " vectors issued");
    if (n != allowed)
      h.env.fail("ctx=0: " + std::to_string(n) + " vectors of the faulted block issued, expected " +
                 std::to_string(allowed) + " (" + k.name + ")");
    h.expect_reg(reg::ctx(victim, reg::kStatAprLen), 1, "ctx=0 STAT_APR_LEN after " + std::string(k.name));
    h.expect_reg(reg::ctx(victim, reg::kStatAprDrop), 0, "ctx=0 STAT_APR_DROP after " + std::string(k.name));
    for (int c : others)
      if (read_ctx(h, c, reg::kFault) != 0) h.env.fail(ctx_name(c) + " faulted with context 0");
    restart_ctx(h, victim);
    h.expect_reg(reg::ctx(victim, reg::kStatAprLen), 0, "ctx=0 STAT_APR_LEN after STAT_CLR");
  }

  // A short block stored ahead of a good one is found when it pairs
  {
    feed_others();
    const Mode m = q16;
    commit_mode(h, victim, m);
    const long done = h.sb.blocks_done[victim];
    h.chan.hold[victim] = true;
    h.send(victim, 32, random_channel(h), Apri::uniform);
    h.queue_apriori = false;
    Block &bad = h.send(victim, 32, random_channel(h), Apri::gaussian);
    h.queue_apriori = true;
    std::vector<int8_t> llrs(bad.apriori.begin(), bad.apriori.begin() + 20 * 16);
    h.apr.push(victim, bad.id, llrs);
    h.send(victim, 32, random_channel(h), Apri::uniform);
    h.env.wait_until([&] { return h.apr.queued(victim) == 0; }, 20000, "the three a priori blocks");
    // Only the first block's samples, which leaves it alone to be judged
    const long sent = h.chan.sent[victim];
    h.chan.hold[victim] = false;
    h.env.wait_until([&] { return h.chan.sent[victim] - sent >= 32; }, 20000, "the first block's samples");
    h.chan.hold[victim] = true;
    h.env.wait_until([&] { return h.sb.blocks_done[victim] > done; }, 50000, "the good first block");
    const long before = (*issued)[victim];
    h.sb.allow_drop(victim);
    h.chan.hold[victim] = false;
    expect_fault(h, victim, reg::kFaultApri);
    h.env.run(2000);
    const long n = (*issued)[victim] - before;
    h.info("length: short block stored ahead of a good one: FAULT.APRI_ERR with " + std::to_string(n) +
           " of its 32 vectors issued");
    if (n != 0) h.env.fail("ctx=0: " + std::to_string(n) + " vectors of the short block issued, whose a priori block had ended short");
    h.expect_reg(reg::ctx(victim, reg::kStatAprLen), 1, "ctx=0 STAT_APR_LEN after the short block stored ahead");
    restart_ctx(h, victim);
  }

  // A fifth block end ahead, with no flagged block to pair
  {
    feed_others();
    h.apr.budget[victim] = 4;
    h.apr.ends_ahead[victim] = 5;
    for (int k = 0; k < 5; k++) h.apr.push(victim, 1000000 + k, std::vector<int8_t>(size_t(h.env.uniform(1, 16)), 1));
    h.env.wait_until([&] { return h.apr.budget[victim] == 0; }, 20000, "four a priori blocks");
    h.env.run(500);
    h.expect_reg(reg::ctx(victim, reg::kFault), 0, "ctx=0 FAULT with four block ends queued");
    h.expect_reg(reg::ctx(victim, reg::kCtxState), reg::kRunning | (read_ctx(h, victim, reg::kCtxState) & 0xF00),
                 "ctx=0 CTX_STATE with four block ends queued");
    h.apr.budget[victim] = -1;
    expect_fault(h, victim, reg::kFaultApri);
    h.expect_reg(reg::ctx(victim, reg::kStatAprLen), 1, "ctx=0 STAT_APR_LEN after a fifth block end");
    restart_ctx(h, victim);
    h.apr.ends_ahead[victim] = 4;
  }

  // The victim runs again, and so did the others throughout
  for (int k = 0; k < 3; k++) h.send(victim, h.env.uniform(10, 50), random_channel(h), kind_of(k));
  feed_others();
  std::vector<int> all = others;
  all.insert(all.begin(), victim);
  h.finish_clean(all);
}

// Beats without credit are dropped and counted, and the block they belong to ends short
void test_apri_drops(Harness &h) {
  h.start();
  auto issued = count_issues(h);
  const int victim = 0, idle = h.num_ctx - 1;
  const Mode m = make_mode(8, 4, 1, 4);  // one beat a vector
  CtxSetup s = setup_of(m);
  s.apr_ceil = 0;
  h.setup(victim, s);
  h.setup(1, setup_of(random_mode(h)));
  for (int k = 0; k < 4; k++) h.send(1, h.env.uniform(20, 60), random_channel(h), kind_of(k));

  // Beats to a DISABLED context, a TLAST among them
  for (int k = 0; k < 3; k++) h.apr.force_beat(idle, k == 2, k == 2 ? 0x7 : 0xFFFF);
  h.env.wait_until([&] { return !h.apr.busy(); }, 1000, "the beats to the disabled context");
  if (h.apr.dropped[idle] != 3) h.env.fail("the harness counted " + std::to_string(h.apr.dropped[idle]) + " of 3 drops");
  h.expect_reg(reg::ctx(idle, reg::kStatAprDrop), 3, "STAT_APR_DROP of a disabled context after 3 beats");
  h.expect_reg(reg::ctx(idle, reg::kFault), 0, "FAULT of a disabled context after a priori beats");

  // The first block takes the whole reserve while its samples wait, so the
  // first 5 beats of the second block find no credit
  const int reserve = 6 * 32;
  h.chan.hold[victim] = true;
  h.send(victim, reserve, random_channel(h), Apri::uniform);
  h.env.wait_until([&] { return h.apr.queued(victim) == 0; }, 20000, "the first block's a priori LLRs");
  if (h.apr.credits(victim) != 0) h.env.fail("ctx=0: " + std::to_string(h.apr.credits(victim)) + " a priori credits left after the reserve");
  h.queue_apriori = false;
  Block &short_block = h.send(victim, 16, random_channel(h), Apri::uniform);
  h.queue_apriori = true;
  h.sb.allow_drop(victim);
  h.apr.push(victim, short_block.id, short_block.apriori);
  h.apr.overrun[victim] = true;
  h.apr.budget[victim] = 5;
  h.env.wait_until([&] { return h.apr.budget[victim] == 0; }, 2000, "the uncredited beats");
  h.apr.overrun[victim] = false;
  h.apr.budget[victim] = -1;
  if (h.apr.dropped[victim] != 5 || h.apr.ambiguous)
    h.env.fail("ctx=0: the stimulus sent " + std::to_string(h.apr.dropped[victim]) + " uncredited beats, " +
               std::to_string(h.apr.ambiguous) + " of them beside a grant");
  h.env.run(50);
  h.expect_reg(reg::ctx(victim, reg::kStatAprDrop), 5, "ctx=0 STAT_APR_DROP after 5 uncredited beats");

  // The rest of the block goes with the credits freed by the first block
  const long before = (*issued)[victim] + reserve;
  h.chan.hold[victim] = false;
  h.env.wait_until([&] { return h.sb.blocks_done[victim] >= 1; }, 50000, "the first block");
  expect_fault(h, victim, reg::kFaultApri);
  h.env.run(2000);
  if ((*issued)[victim] != before)
    h.env.fail("ctx=0: " + std::to_string((*issued)[victim] - before) + " vectors of the block that lost beats issued");
  h.expect_reg(reg::ctx(victim, reg::kStatAprLen), 1, "ctx=0 STAT_APR_LEN after a block ended short by drops");
  h.expect_reg(reg::ctx(victim, reg::kStatAprDrop), 5, "ctx=0 STAT_APR_DROP after the block ended");
  restart_ctx(h, victim);

  // A dropped TLAST beat ends no block, so the next block's beats run past its
  // length. The next block has two beats, which fault the context with the
  // second, so no beat reaches it once it has faulted.
  h.chan.hold[victim] = true;
  h.send(victim, reserve - 15, random_channel(h), Apri::uniform);
  h.queue_apriori = false;
  Block &open_block = h.send(victim, 16, random_channel(h), Apri::uniform);
  h.queue_apriori = true;
  h.apr.push(victim, open_block.id, open_block.apriori);
  h.env.wait_until([&] { return h.apr.credits(victim) == 0 && h.apr.queued(victim) == 1; }, 20000,
                   "the reserve to be spent");
  h.apr.overrun[victim] = true;
  h.env.wait_until([&] { return h.apr.queued(victim) == 0; }, 2000, "the uncredited TLAST beat");
  h.apr.overrun[victim] = false;
  if (h.apr.dropped[victim] != 6) h.env.fail("ctx=0: the TLAST beat was not the one dropped");
  h.send(victim, 2, random_channel(h), Apri::uniform);
  h.sb.allow_drop(victim);
  h.chan.hold[victim] = false;
  expect_fault(h, victim, reg::kFaultApri);
  h.expect_reg(reg::ctx(victim, reg::kStatAprDrop), 1, "ctx=0 STAT_APR_DROP after a dropped TLAST beat");
  h.expect_reg(reg::ctx(victim, reg::kStatAprLen), 1, "ctx=0 STAT_APR_LEN after a dropped TLAST beat");
  restart_ctx(h, victim);

  // The disabled context and the victim run cleanly afterwards
  h.setup(idle, setup_of(m));
  h.sent_counts[idle].apr_drop = 3;
  for (int c : {victim, idle})
    for (int k = 0; k < 2; k++) h.send(c, h.env.uniform(10, 40), random_channel(h), kind_of(k));
  h.finish_clean({victim, 1, idle});
}

// One decoder withholds its a priori LLRs while the other contexts run flat out
void test_apri_withhold(Harness &h) {
  h.start();
  auto issued = count_issues(h);
  const jmd::Build &b = h.build;
  const Mode big = make_mode(b.nr_max, b.nt_max, 2, 4);
  h.setup(0, setup_of(big));
  // Half of its first group's a priori LLRs, then nothing
  h.apr.budget[0] = apri_beats(big, 8);
  for (int k = 0; k < 3; k++) h.send(0, 100, random_channel(h), Apri::uniform);
  auto times = VectorTimes::attach(h);
  std::vector<int> others;
  for (int c = 1; c < h.num_ctx; c++) {
    CtxSetup s = setup_of(big);
    s.ring_log2 = 5;
    h.setup(c, s);
    h.dec.window[c] = 4096;
    times->track(c, big.llrs_per_vector());
    others.push_back(c);
  }
  h.env.wait_until([&] { return h.apr.budget[0] == 0; }, 20000, "context 0's half group of a priori LLRs");

  const int len = 160;
  const int blocks = std::max(3, 45 / int(others.size()));
  for (int k = 0; k < blocks; k++)
    for (int c : others) h.send(c, len, random_channel(h, 5, 20), kind_of(k));
  const long t0 = h.env.cycle();
  h.env.wait_until([&] {
    for (int c : others)
      if (h.sb.pending(c) == 0) return true;
    return false;
  }, 600000, "the first of the other contexts to finish");
  const long t1 = h.env.cycle() - 1000;
  h.env.wait_until([&] {
    for (int c : others)
      if (h.sb.pending(c) != 0) return false;
    return true;
  }, 400000, "the other contexts' blocks");
  if ((*issued)[0] != 0) h.env.fail("ctx=0: " + std::to_string((*issued)[0]) + " vectors issued with its a priori LLRs withheld");

  long from = t0;
  for (int c : others) from = std::max(from, times->cycles[c].size() < size_t(len) ? t1 : times->cycles[c][len - 1]);
  std::vector<long> steady;
  for (const auto &e : times->all)
    if (e.first >= from && e.first <= t1) steady.push_back(e.first);
  if (steady.size() < 1000) h.env.fail("too few vectors of the other contexts in the steady state");
  const long cycles = steady.back() - steady.front();
  const long vectors = long(steady.size()) - 1;
  std::printf("apri_withhold: %zu other contexts flagged, %s: %s cycles per vector over %ld vectors (from LLR vector "
              "completions) while context 0 withholds its a priori LLRs\n",
              others.size(), mode_text(big).c_str(), rate_text(cycles, vectors).c_str(), vectors);

  h.apr.budget[0] = -1;
  std::vector<int> all = others;
  all.insert(all.begin(), 0);
  h.finish_clean(all);
  if (cycles > 4 * vectors + 64)
    h.env.fail("the other contexts fell below one vector per 4 cycles while context 0 withheld its a priori LLRs: " +
               rate_text(cycles, vectors) + " cycles per vector");
}

// A context reset with a priori LLRs stored and groups in flight
void test_apri_ctx_reset(Harness &h) {
  h.start();
  const std::vector<int> ctxs = {0, 1, 2, 3};
  for (int c : ctxs) h.setup(c, setup_of(random_mode(h)));
  for (int k = 0; k < 6; k++)
    for (int c : ctxs) h.send(c, h.env.uniform(20, 60), random_channel(h), kind_of(k + c));
  h.env.wait_until([&] { return h.sb.blocks_done[2] >= 1 && h.sb.open(2); }, 100000,
                   "context 2 to be in the middle of its second block");
  const long stored = h.apr.stored[2];
  const long sent_llr_beats = h.sb.beats[2];
  const uint32_t state = read_ctx(h, 2, reg::kCtxState);
  h.reset_ctx(2, true);
  const uint32_t after = read_ctx(h, 2, reg::kCtxState);
  if (((after >> 8) & 0xF) != (((state >> 8) + 1) & 0xF))
    h.env.fail("ctx=2: epoch " + std::to_string((after >> 8) & 0xF) + " after a reset from epoch " +
               std::to_string((state >> 8) & 0xF));
  if (h.apr.credits(2) != 0) h.env.fail("ctx=2: a priori credits left after the clear");
  h.info("context 2 reset with " + std::to_string(stored) + " a priori beats sent and " +
         std::to_string(sent_llr_beats) + " LLR beats delivered");

  clear_stats(h, 2);
  h.enable(2);
  for (int k = 0; k < 3; k++) h.send(2, h.env.uniform(20, 60), random_channel(h), kind_of(k));
  h.finish_clean(ctxs);

  // Every shared a priori page comes back once every context is reset
  for (int c : ctxs) h.reset_ctx(c, false);
  expect_apr_pool_free(h, "after every context was reset");
}

void test_apri_global_reset(Harness &h) {
  h.start();
  std::vector<int> ctxs = {0, 1, 2, h.num_ctx - 1};
  for (int c : ctxs) h.setup(c, setup_of(random_mode(h)));
  for (int c : ctxs)
    for (int k = 0; k < 4; k++) h.send(c, h.env.uniform(10, 60), random_channel(h), kind_of(k));
  h.env.wait_until([&] {
    long n = 0;
    for (int c : ctxs) n += h.sb.blocks_done[c];
    return n >= 4;
  }, 100000, "some blocks to leave before the reset");

  h.regs.write(reg::kCtrl, 1);
  const long start = h.env.cycle();
  while (!(h.regs.read(reg::kStatus) & 1)) {
    if (h.env.cycle() - start > 20000) h.env.fail("STATUS.QUIESCED not set within 20000 cycles");
    h.env.run(8);
  }
  h.memory.quiesced = true;
  h.info("quiesced with " + std::to_string(h.sb.pending()) + " blocks and " + std::to_string(h.apr.queued()) +
         " a priori blocks still queued");
  for (int c = 0; c < h.num_ctx; c++) {
    h.sb.allow_drop(c);
    h.chan.discard(c);
    h.apr.discard(c);
    h.est.hold[c] = true;
  }

  // An a priori beat in the first cycle after reset
  h.apr.force_beat(0, true, 0x1);
  const long beats_before = h.apr.beats_sent;
  h.env.reset(6);
  h.memory.quiesced = false;
  const long first = h.env.cycle();
  h.env.run(1);
  if (h.apr.beats_sent != beats_before + 1 || h.apr.dropped[0] != 1)
    h.env.fail("the a priori beat was not accepted in the first cycle after reset (cycle " + std::to_string(first) + ")");
  h.env.run(2);

  for (int c = 0; c < h.num_ctx; c++) {
    h.sb.flush(c, "global reset");
    h.est.restart(c);
    h.est.hold[c] = false;
    h.sent_counts[c] = Harness::Counts{};
  }
  for (int c : ctxs) {
    h.expect_reg(reg::ctx(c, reg::kCtxState), 0, "CTX_STATE after reset");
    h.expect_reg(reg::ctx(c, reg::kStatAprLen), 0, "STAT_APR_LEN after reset");
  }
  h.expect_reg(reg::ctx(0, reg::kStatAprDrop), 1, "STAT_APR_DROP of context 0 after the beat in the first cycle");
  expect_apr_pool_free(h, "after the global reset");
  h.regs.write(reg::ctx(0, reg::kStatClr), 1);

  for (int c : ctxs) h.setup(c, setup_of(random_mode(h)));
  for (int c : ctxs)
    for (int k = 0; k < 3; k++) h.send(c, h.env.uniform(10, 60), random_channel(h), kind_of(k + 1));
  h.finish_clean(ctxs);
}

// Group issue to last LLR beat with every context flagged, alone and, as
// apri_latency_loaded, with the other contexts backlogged
void test_apri_latency(Harness &h) {
  const bool loaded = h.env.test() == "apri_latency_loaded";
  h.start();
  LatencyLog &log = latency_log();
  log.record();
  h.memory.latency_min = 10;
  h.memory.latency_max = 30;
  const jmd::Build &b = h.build;
  const int k = b.k_max;
  const Mode worst = make_mode(b.nr_max, b.nt_max, 2, k);
  std::vector<int> ctxs;
  for (int c = 0; c < h.num_ctx; c++) {
    h.dec.window[c] = 4096;
    h.setup(c, setup_of(worst));
    ctxs.push_back(c);
  }

  // Alone: one group at a time
  const std::vector<int> lengths = {16, 16, 1, 8, 16, 16};
  for (size_t n = 0; n < lengths.size(); n++) {
    h.send(0, lengths[n], random_channel(h, 5, 20), kind_of(int(n)));
    h.wait_done(20000);
  }
  const long alone_groups = long(lengths.size());
  if (log.count(k) != alone_groups)
    h.env.fail("the latency monitor measured " + std::to_string(log.count(k)) + " of the " +
               std::to_string(alone_groups) + " groups sent alone");
  std::printf("apri_latency: %s flagged, alone: at most %ld cycles from group issue to its last LLR beat over %ld groups "
              "(monitor)\n",
              mode_text(worst).c_str(), log.worst(k), log.count(k));
  const long alone_worst = log.worst(k);
  long loaded_worst = 0;

  if (loaded) {
    const size_t first = log.groups.size();
    for (int c = 1; c < h.num_ctx; c++)
      for (int n = 0; n < 64 / h.num_ctx; n++) h.send(c, 200, random_channel(h, 5, 20), kind_of(n + c));
    h.env.wait_until([&] { return h.sb.blocks_done[1] >= 1 || h.sb.open(1); }, 100000, "the other contexts to start");
    for (int n = 0; n < 8; n++) {
      h.send(0, 16, random_channel(h, 5, 20), kind_of(n));
      h.env.wait_until([&] { return h.sb.pending(0) == 0; }, 40000, "context 0's group");
      int backlogged = 0;
      for (int c = 1; c < h.num_ctx; c++) backlogged += h.sb.pending(c) > 1 || h.chan.queued(c) > 0;
      if (backlogged < h.num_ctx - 1) h.env.fail("the other contexts ran out of work before the latency groups");
    }
    h.wait_done(400000);
    loaded_worst = log.worst(k, -1, first);
    std::printf("apri_latency: %s flagged, loaded: at most %ld cycles from group issue to its last LLR beat over %ld "
                "groups of context 0 and %ld over all %ld groups of the %d contexts (monitor)\n",
                mode_text(worst).c_str(), log.worst(k, 0, first), log.count(k, 0, first), loaded_worst,
                log.count(k, -1, first), h.num_ctx);
  }
  h.finish_clean(ctxs);
  if (alone_worst > 400 || loaded_worst > 400)
    h.env.fail("a flagged group at K " + std::to_string(k) + " took " + std::to_string(std::max(alone_worst, loaded_worst)) +
               " cycles from group issue to its last LLR beat, above 400");
}

TestRegistration reg_modes("apri_modes", test_apri_modes);
TestRegistration reg_zero("apri_zero", test_apri_zero);
TestRegistration reg_exhaustive("apri_exhaustive", test_apri_exhaustive);
TestRegistration reg_saturate("apri_saturate", test_apri_saturate);
TestRegistration reg_mixed("apri_mixed", test_apri_mixed);
TestRegistration reg_withheld("apri_withheld", test_apri_withheld);
TestRegistration reg_rate16("apri_rate16", test_apri_rate16);
TestRegistration reg_halfword("apri_halfword", test_apri_halfword);
TestRegistration reg_drain("apri_drain", test_apri_drain);
TestRegistration reg_length("apri_length", test_apri_length);
TestRegistration reg_drops("apri_drops", test_apri_drops);
TestRegistration reg_withhold("apri_withhold", test_apri_withhold);
TestRegistration reg_ctx_reset("apri_ctx_reset", test_apri_ctx_reset);
TestRegistration reg_global_reset("apri_global_reset", test_apri_global_reset);
TestRegistration reg_latency("apri_latency", test_apri_latency);
TestRegistration reg_latency_loaded("apri_latency_loaded", test_apri_latency);

}  // namespace

}  // namespace tb
