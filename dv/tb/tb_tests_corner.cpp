// Corner-case tests of jmd_top
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <numeric>

#include "tb_tests.h"

namespace tb {

namespace {

using jmd::Cplx;
using jmd::Mode;
using Matrix = std::vector<std::vector<Cplx>>;

constexpr int64_t kMetricSat = (int64_t(1) << 22) - 1;

int64_t rnd(int64_t x, int s) { return s == 0 ? x : (x + (int64_t(1) << (s - 1))) >> s; }
int64_t sat(int64_t x, int w) {
  const int64_t lim = (int64_t(1) << (w - 1)) - 1;
  return std::clamp(x, -lim, lim);
}
int64_t satu(int64_t x, int w) { return std::clamp<int64_t>(x, 0, (int64_t(1) << w) - 1); }

std::vector<int> k_values(const jmd::Build &b) {
  std::vector<int> ks;
  for (int k : {4, 8, 16})
    if (k <= b.k_max) ks.push_back(k);
  return ks;
}

// Puts each mode on a context, reusing contexts through a commit once all are taken
class ModeSlots {
 public:
  explicit ModeSlots(Harness &h) : h_(h), used_(h.num_ctx, false) {}

  int place(const Mode &m, const CtxSetup &base = CtxSetup{}) {
    const int c = next_;
    next_ = (next_ + 1) % h_.num_ctx;
    if (!used_[c]) {
      CtxSetup s = base;
      s.mode = m;
      h_.setup(c, s);
      used_[c] = true;
      ctxs_.push_back(c);
    } else {
      wait_pending_clear(h_, c);
      const uint32_t evt = h_.commit(c, m);
      if (evt) h_.env.fail(ctx_name(c) + ": valid commit of " + mode_text(m) + " rejected, EVENT " + hex(evt));
    }
    return c;
  }
  const std::vector<int> &contexts() const { return ctxs_; }

 private:
  Harness &h_;
  std::vector<bool> used_;
  std::vector<int> ctxs_;
  int next_ = 0;
};

// ---------------------------------------------------------------------------
// Search replay: ties and saturation as the model meets them

struct SearchStats {
  long vectors = 0;
  long sibling_ties = 0;  // pairs of children of one parent with equal metrics
  long cross_ties = 0;    // pairs of children of different parents with equal metrics
  long cut_ties = 0;      // levels where the K-th and (K+1)-th child tie, so the key decides who stays
  long head_ties = 0;     // vectors whose two best final children tie, so the key decides the decision
  long sat_children = 0;  // children whose metric saturated
  std::vector<long> sat_onset;  // per real row: kept survivors saturated here with an unsaturated parent
  std::vector<long> sat_kept;   // per real row: kept survivors with a saturated metric
};

struct Child {
  int64_t metric;
  int parent;
  int rank;
  int sym;
};

// Children of every valid parent at one real row, in parent and Schnorr-Euchner order
std::vector<Child> make_children(const jmd::Build &b, const Mode &m, int row, const std::vector<int64_t> &z,
                                 const std::vector<int64_t> &urow, const std::vector<jmd::Survivor> &list,
                                 bool unsaturated = false) {
  const int pam = m.pam();
  const int per_parent = std::min(m.k, pam);
  const int64_t rd = urow[row];
  std::vector<Child> cand;
  for (int p = 0; p < int(list.size()); p++) {
    if (!list[p].valid) continue;
    int64_t acc = z[row];
    for (int j = row + 1; j < b.levels(); j++) acc -= urow[j] * list[p].sym[j];
    const int64_t bres = sat(acc, 18);
    int count = 0;
    for (int t = -(pam / 2 - 1); t <= pam / 2 - 1; t++)
      if (bres >= 2 * t * rd) count++;
    const int c0 = 2 * count - (pam - 1);
    const int dir = bres >= c0 * rd ? 1 : -1;
    std::vector<int> order{c0};
    for (int d = 1; int(order.size()) < per_parent && d < pam; d++)
      for (int side : {dir, -dir}) {
        const int s = c0 + 2 * d * side;
        if (s >= -(pam - 1) && s <= pam - 1 && int(order.size()) < per_parent) order.push_back(s);
      }
    for (int r = 0; r < int(order.size()); r++) {
      const int64_t e = bres - order[r] * rd;
      if (unsaturated) {
        cand.push_back(Child{list[p].metric + rnd(e * e, 6), p, r, order[r]});
        continue;
      }
      const int64_t inc = satu(rnd(e * e, 6), 22);
      cand.push_back(Child{satu(list[p].metric + inc, 22), p, r, order[r]});
    }
  }
  return cand;
}

// Orders of equal metrics: the specified key, and two wrong ones the ties test must tell apart
enum class TieKey { parent_then_child, child_then_parent, last_parent_first };

std::vector<jmd::Survivor> search_keyed(const jmd::Build &b, const Mode &m, const jmd::QrResult &qr,
                                        const std::vector<int64_t> &z, TieKey key, bool unsaturated = false) {
  std::vector<jmd::Survivor> list = jmd::root_list(b);
  for (int row = 2 * m.nt - 1; row >= 0; row--) {
    std::vector<Child> cand = make_children(b, m, row, z, qr.u[row], list, unsaturated);
    std::sort(cand.begin(), cand.end(), [key](const Child &x, const Child &y) {
      if (x.metric != y.metric) return x.metric < y.metric;
      if (key == TieKey::child_then_parent && x.rank != y.rank) return x.rank < y.rank;
      if (x.parent != y.parent) return key == TieKey::last_parent_first ? x.parent > y.parent : x.parent < y.parent;
      return x.rank < y.rank;
    });
    std::vector<jmd::Survivor> next(b.k_max);
    for (auto &s : next) s.sym.assign(b.levels(), 0);
    for (int n = 0; n < std::min<int>(m.k, int(cand.size())); n++) {
      next[n].valid = true;
      next[n].metric = cand[n].metric;
      next[n].sym = list[cand[n].parent].sym;
      next[n].sym[row] = cand[n].sym;
    }
    list = std::move(next);
  }
  return list;
}

// Repeats the child generation of every level step with the key of the specification,
// counts the ties and saturated metrics, and checks the replay against jmd::level_step.
void replay_search(Harness &h, const Mode &m, const jmd::QrResult &qr, const std::vector<int64_t> &z,
                   SearchStats &st) {
  const jmd::Build &b = h.build;
  const int levels = b.levels();
  if (st.sat_onset.empty()) {
    st.sat_onset.assign(levels, 0);
    st.sat_kept.assign(levels, 0);
  }
  std::vector<jmd::Survivor> list = jmd::root_list(b);
  st.vectors++;

  for (int row = 2 * m.nt - 1; row >= 0; row--) {
    const std::vector<int64_t> &urow = qr.u[row];
    std::vector<Child> cand = make_children(b, m, row, z, urow, list);
    for (const Child &c : cand) {
      if (list[c.parent].metric == kMetricSat && c.metric != kMetricSat)
        h.env.fail("replay: a child of a saturated parent left saturation");
      if (c.metric == kMetricSat) st.sat_children++;
    }
    std::sort(cand.begin(), cand.end(), [](const Child &x, const Child &y) {
      if (x.metric != y.metric) return x.metric < y.metric;
      if (x.parent != y.parent) return x.parent < y.parent;
      return x.rank < y.rank;
    });

    // Equal metrics: pairs within each group, split by parent
    for (size_t i = 0; i < cand.size();) {
      size_t j = i;
      while (j < cand.size() && cand[j].metric == cand[i].metric) j++;
      const long group = long(j - i);
      long same = 0;
      for (size_t a = i; a < j; a++)
        for (size_t c = a + 1; c < j; c++)
          if (cand[a].parent == cand[c].parent) same++;
      st.sibling_ties += same;
      st.cross_ties += group * (group - 1) / 2 - same;
      i = j;
    }
    if (int(cand.size()) > m.k && cand[m.k - 1].metric == cand[m.k].metric) st.cut_ties++;
    if (row == 0 && cand.size() > 1 && cand[0].metric == cand[1].metric) st.head_ties++;

    std::vector<jmd::Survivor> next = jmd::level_step(b, m, row, z, urow, list);
    const int keep = std::min<int>(m.k, int(cand.size()));
    for (int n = 0; n < keep; n++) {
      if (!next[n].valid || next[n].metric != cand[n].metric || next[n].sym[row] != cand[n].sym)
        h.env.fail("replay of row " + std::to_string(row) + " disagrees with jmd::level_step at rank " +
                   std::to_string(n));
      if (cand[n].metric == kMetricSat) {
        st.sat_kept[row]++;
        if (list[cand[n].parent].metric != kMetricSat) st.sat_onset[row]++;
      }
    }
    list = std::move(next);
  }
}

Matrix random_h(Harness &h, int nr, int nt, double rms) {
  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5) * rms * 2048.0);
  auto clip = [](double v) { return int64_t(std::clamp(std::nearbyint(v), -32767.0, 32767.0)); };
  Matrix m(nr, std::vector<Cplx>(nt));
  for (auto &row : m)
    for (auto &e : row) e = Cplx{clip(gauss(h.env.rng())), clip(gauss(h.env.rng()))};
  return m;
}

// ---------------------------------------------------------------------------

enum class Singular { zero_column, equal_columns, rank_one };

const char *singular_name(Singular s) {
  return s == Singular::zero_column ? "zero column" : s == Singular::equal_columns ? "equal columns" : "rank 1";
}

Matrix singular_channel(Harness &h, const Mode &m, Singular kind) {
  Matrix hm = random_h(h, m.nr, m.nt, 0.7);
  const int j0 = h.env.uniform(0, m.nt - 1);
  if (kind == Singular::zero_column) {
    for (int i = 0; i < m.nr; i++) hm[i][j0] = Cplx{};
  } else if (kind == Singular::equal_columns) {
    int j1 = h.env.uniform(0, m.nt - 2);
    if (j1 >= j0) j1++;
    for (int i = 0; i < m.nr; i++) hm[i][j1] = hm[i][j0];
  } else {
    const Matrix a = random_h(h, m.nr, 1, 0.8);
    std::normal_distribution<double> gauss(0.0, std::sqrt(0.5));
    for (int j = 0; j < m.nt; j++) {
      const double br = gauss(h.env.rng()), bi = gauss(h.env.rng());
      for (int i = 0; i < m.nr; i++) {
        const double re = double(a[i][0].re) * br - double(a[i][0].im) * bi;
        const double im = double(a[i][0].re) * bi + double(a[i][0].im) * br;
        hm[i][j] = Cplx{int64_t(std::clamp(std::nearbyint(re), -32767.0, 32767.0)),
                        int64_t(std::clamp(std::nearbyint(im), -32767.0, 32767.0))};
      }
    }
  }
  return hm;
}

void test_corner_singular(Harness &h) {
  h.start();
  const jmd::Build &b = h.build;
  std::vector<Mode> modes = {make_mode(4, 2, 0, 4, 16, 127),
                             make_mode(8, std::min(4, b.nt_max), 1, std::min(8, b.k_max), 24, 100),
                             make_mode(b.nr_max, b.nt_max, 2, b.k_max, 16, 127),
                             make_mode(b.nt_max, b.nt_max, 1, b.k_max, 40, 127),
                             make_mode(5, 3, 0, b.k_max, 16, 60)};
  modes.resize(std::min<size_t>(modes.size(), size_t(h.num_ctx)));
  std::vector<int> ctxs;
  for (size_t c = 0; c < modes.size(); c++) {
    h.info("singular: context " + std::to_string(c) + ": " + mode_text(modes[c]));
    h.setup(int(c), setup_of(modes[c]));
    ctxs.push_back(int(c));
  }

  struct Tally {
    long blocks = 0;
    long deficient = 0;
    long streams = 0;
  };
  Tally tally[3][2];
  long zero_pivots = 0;
  for (Singular kind : {Singular::zero_column, Singular::equal_columns, Singular::rank_one})
    for (int noisy = 0; noisy < 2; noisy++)
      for (int c : ctxs) {
        const Mode &m = modes[c];
        Channel ch;
        ch.h = singular_channel(h, m, kind);
        ch.h_rms = 0.7;
        if (noisy) {
          ch.snr_db = h.env.uniform(8, 20);
        } else {
          ch.noiseless = true;
          ch.nv_override = 0;
        }
        Block &blk = h.send(c, h.env.uniform(6, 20), ch);
        jmd::QrTrace trace;
        jmd::sorted_qr(b, m, blk.h, blk.nv, &trace);
        Tally &t = tally[int(kind)][noisy];
        t.blocks++;
        t.streams += m.nt;
        t.deficient += std::count(trace.deficient.begin(), trace.deficient.end(), true);
        if (kind == Singular::zero_column && blk.nv < 64) {
          if (!trace.deficient[0])
            h.env.fail("model: the zero column of block " + std::to_string(blk.id) + " was not flagged deficient");
          zero_pivots++;
        }
        // The next block of the context is an ordinary one
        h.send(c, h.env.uniform(6, 20), random_channel(h, 10, 25));
      }
  h.finish_clean(ctxs);

  for (int k = 0; k < 3; k++)
    for (int noisy = 0; noisy < 2; noisy++) {
      const Tally &t = tally[k][noisy];
      h.info(std::string("singular: ") + singular_name(Singular(k)) + (noisy ? ", noise variance from the SNR" : ", noise variance 0") +
             ": " + std::to_string(t.blocks) + " blocks, " + std::to_string(t.deficient) + " of " +
             std::to_string(t.streams) + " sorted streams deficient in the model, each followed by an ordinary block");
    }
  h.info("singular: " + std::to_string(zero_pivots) + " zero columns taken as a deficient pivot at noise variance 0");
  if (zero_pivots == 0) h.env.fail("no zero-column pivot was issued");
}

// ---------------------------------------------------------------------------
// Ties: integer channels whose sorted QR has equal diagonals and exact zeros,
// and samples solved so that z sits on constellation points or midpoints.

Cplx unit_times(int unit, int64_t c) {
  switch (unit) {
    case 0: return Cplx{c, 0};
    case 1: return Cplx{-c, 0};
    case 2: return Cplx{0, c};
    default: return Cplx{0, -c};
  }
}

// Each stream on its own feed, and with shear also on the feed of the stream before it
Matrix tie_channel(Harness &h, const Mode &m, bool shear, std::vector<int> &feeds) {
  feeds.resize(m.nr);
  std::iota(feeds.begin(), feeds.end(), 0);
  std::shuffle(feeds.begin(), feeds.end(), h.env.rng());
  Matrix hm(m.nr, std::vector<Cplx>(m.nt));
  for (int j = 0; j < m.nt; j++) {
    const Cplx v = unit_times(h.env.uniform(0, 3), 2048);
    hm[feeds[j]][j] = v;
    if (shear && j > 0) hm[feeds[j - 1]][j] = v;
  }
  return hm;
}

// The smallest |RND(coef v + rest, 14) - target| over 16-bit v
int64_t solve_component(int64_t coef, int64_t rest, int64_t target) {
  auto f = [&](int64_t v) { return rnd(coef * v + rest, 14); };
  int64_t lo = -32767, hi = 32767;
  while (lo < hi) {
    const int64_t mid = (lo + hi) >> 1;
    if (coef > 0 ? f(mid) >= target : f(mid) <= target)
      hi = mid;
    else
      lo = mid + 1;
  }
  if (lo > -32767 && std::llabs(f(lo - 1) - target) < std::llabs(f(lo) - target)) lo--;
  return lo;
}

// Samples whose z hits the targets, one feed per sorted stream, a few passes for the leaks
std::vector<Cplx> solve_samples(Harness &h, const jmd::QrResult &qr, const Mode &m,
                                const std::vector<int64_t> &target) {
  const jmd::Build &b = h.build;
  std::vector<Cplx> y(b.nr_max);
  for (auto &e : y) e = Cplx{int64_t(int16_t(h.env.rng()())), int64_t(int16_t(h.env.rng()()))};
  std::vector<int> main_feed(m.nt);
  for (int k = 0; k < m.nt; k++) {
    int best = 0;
    for (int i = 0; i < m.nr; i++)
      if (std::llabs(qr.qh[k][i].re) + std::llabs(qr.qh[k][i].im) >
          std::llabs(qr.qh[k][best].re) + std::llabs(qr.qh[k][best].im))
        best = i;
    main_feed[k] = best;
    y[best] = Cplx{};
  }
  for (int pass = 0; pass < 4; pass++)
    for (int k = 0; k < m.nt; k++) {
      const int f = main_feed[k];
      const Cplx q = qr.qh[k][f];
      if (q.re == 0 && q.im == 0) continue;
      int64_t rest_re = 0, rest_im = 0;
      for (int i = 0; i < b.nr_max; i++) {
        if (i == f) continue;
        rest_re += qr.qh[k][i].re * y[i].re - qr.qh[k][i].im * y[i].im;
        rest_im += qr.qh[k][i].re * y[i].im + qr.qh[k][i].im * y[i].re;
      }
      if (std::llabs(q.re) >= std::llabs(q.im)) {
        // z_re from y.re and z_im from y.im, the small cross term held at the last value
        y[f].re = solve_component(q.re, rest_re - q.im * y[f].im, target[2 * k]);
        y[f].im = solve_component(q.re, rest_im + q.im * y[f].re, target[2 * k + 1]);
      } else {
        y[f].im = solve_component(-q.im, rest_re + q.re * y[f].re, target[2 * k]);
        y[f].re = solve_component(q.im, rest_im + q.re * y[f].im, target[2 * k + 1]);
      }
    }
  return y;
}

void test_corner_ties(Harness &h) {
  h.start();
  const jmd::Build &b = h.build;
  ModeSlots slots(h);
  std::map<int, SearchStats> by_k;
  std::map<int, std::pair<long, long>> wrong_key;  // vectors whose LLRs another tie order would change
  long exact = 0, targets = 0;
  for (int k : k_values(b))
    for (int mod = 0; mod < 3; mod++) {
      Mode m;
      m.nt = h.env.uniform(2, b.nt_max);
      m.nr = h.env.uniform(std::max(4, m.nt), b.nr_max);
      m.mod = mod;
      m.k = k;
      m.llr_scale = 16;
      m.clamp = 100;
      h.info("ties: " + mode_text(m));
      const int c = slots.place(m);
      const int pam = m.pam();
      for (int blk = 0; blk < 3; blk++) {
        std::vector<int> feeds;
        const bool shear = blk == 1;
        Channel ch;
        ch.h = tie_channel(h, m, shear, feeds);
        const uint32_t nvs[3] = {0, 1u << 14, 1u << 17};
        ch.nv_override = int(nvs[blk]);
        const jmd::QrResult qr = jmd::sorted_qr(b, m, ch.h, nvs[blk]);
        const int len = h.env.uniform(8, 14);
        for (int v = 0; v < len; v++) {
          std::vector<int64_t> target(2 * m.nt);
          for (int r = 0; r < 2 * m.nt; r++) {
            const int64_t rd = qr.u[r][r];
            const int kind = h.env.uniform(0, 9);
            if (kind < 4)
              target[r] = 2 * h.env.uniform(-(pam / 2 - 1), pam / 2 - 1) * rd;  // midpoint
            else if (kind < 8)
              target[r] = (2 * h.env.uniform(0, pam - 1) - (pam - 1)) * rd;  // on a point
            else
              target[r] = h.env.uniform(-int(pam * rd), int(pam * rd));
          }
          ch.y.push_back(solve_samples(h, qr, m, target));
          const std::vector<int64_t> z = jmd::rotate(b, qr, ch.y.back());
          for (int r = 0; r < 2 * m.nt; r++) exact += z[r] == target[r];
          targets += 2 * m.nt;
        }
        Block &bk = h.send(c, len, ch);
        for (int v = 0; v < len; v++) {
          const std::vector<Cplx> y(bk.y[v].begin(), bk.y[v].begin() + b.nr_max);
          const std::vector<int64_t> z = jmd::rotate(b, bk.qr, y);
          replay_search(h, m, bk.qr, z, by_k[k]);
          const std::vector<int8_t> llr = jmd::detect(b, m, bk.qr, y);
          if (jmd::soft(b, m, bk.qr, search_keyed(b, m, bk.qr, z, TieKey::parent_then_child)) != llr)
            h.env.fail("replay with the specified key disagrees with the model's LLRs");
          wrong_key[k].first += jmd::soft(b, m, bk.qr, search_keyed(b, m, bk.qr, z, TieKey::child_then_parent)) != llr;
          wrong_key[k].second += jmd::soft(b, m, bk.qr, search_keyed(b, m, bk.qr, z, TieKey::last_parent_first)) != llr;
        }
      }
    }
  h.finish_clean(slots.contexts());

  h.info("ties: " + std::to_string(exact) + " of " + std::to_string(targets) + " z targets hit exactly");
  std::string missing;
  for (const auto &[k, st] : by_k) {
    std::printf("ties: K %d: %ld vectors, %ld sibling ties, %ld ties across parents, %ld levels with a tie at the "
                "K cut, %ld vectors whose decision was a tie; the LLRs of %ld vectors change with child rank "
                "compared first, of %ld with the last parent first\n",
                k, st.vectors, st.sibling_ties, st.cross_ties, st.cut_ties, st.head_ties, wrong_key[k].first,
                wrong_key[k].second);
    if (st.sibling_ties == 0 || st.cross_ties == 0 || st.cut_ties == 0 || wrong_key[k].first == 0 ||
        wrong_key[k].second == 0)
      missing += " K " + std::to_string(k);
  }
  if (!missing.empty())
    h.env.fail("the stimulus made no sibling, cross-parent or cut ties, or none that a wrong tie order would show, at" +
               missing);
}

// ---------------------------------------------------------------------------
// Saturation: weak channel, large noise variance, samples near full scale

void test_corner_saturation(Harness &h) {
  h.start();
  const jmd::Build &b = h.build;
  std::vector<Mode> modes = {make_mode(b.nr_max, b.nt_max, 2, b.k_max, 255, 77),
                             make_mode(8, std::min(4, b.nt_max), 1, std::min(8, b.k_max), 40, 90),
                             make_mode(4, 2, 0, 4, 16, 50),
                             make_mode(b.nr_max, 3, 0, b.k_max, 255, 127),
                             make_mode(std::min(12, b.nr_max), std::min(6, b.nt_max), 1, 4, 120, 33)};
  ModeSlots slots(h);
  SearchStats st;
  long llr_clamp = 0, llr_limited = 0, llr_zero_sat = 0, llr_sat_counter = 0, llr_total = 0;
  long changed_unsaturated = 0;  // vectors whose LLRs would differ with unbounded metrics
  std::normal_distribution<double> gauss(0.0, 1.0);
  for (const Mode &m : modes) {
    h.info("saturation: " + mode_text(m));
    const int c = slots.place(m);
    for (int blk = 0; blk < 3; blk++) {
      Channel ch;
      // About 0 to 6 dB SNR, samples at 3 to 6 times the unit amplitude
      ch.h = random_h(h, m.nr, m.nt, blk == 0 ? 0.6 : 1.0);
      ch.nv_override = (1 << (20 + blk)) + h.env.uniform(0, 1 << 19);
      const int len = h.env.uniform(8, 16);
      for (int v = 0; v < len; v++) {
        std::vector<Cplx> y(b.nr_max);
        const double spread = 6000.0 + 3000.0 * blk;
        for (auto &e : y)
          e = Cplx{int64_t(std::clamp(std::nearbyint(gauss(h.env.rng()) * spread), -32767.0, 32767.0)),
                   int64_t(std::clamp(std::nearbyint(gauss(h.env.rng()) * spread), -32767.0, 32767.0))};
        ch.y.push_back(y);
      }
      Block &bk = h.send(c, len, ch);
      const int pam = m.pam(), bits = m.bits_per_dim();
      for (int v = 0; v < len; v++) {
        const std::vector<Cplx> y(bk.y[v].begin(), bk.y[v].begin() + b.nr_max);
        const std::vector<int64_t> z = jmd::rotate(b, bk.qr, y);
        replay_search(h, m, bk.qr, z, st);
        const std::vector<jmd::Survivor> list = jmd::search(b, m, bk.qr, z);
        const std::vector<int8_t> llr = jmd::soft(b, m, bk.qr, list);
        changed_unsaturated += jmd::soft(b, m, bk.qr, search_keyed(b, m, bk.qr, z, TieKey::parent_then_child, true)) != llr;
        // Classify each bit by its counter-hypothesis
        for (int level = 0; level < 2 * m.nt; level++)
          for (int t = 0; t < bits; t++) {
            const int bit0 = gray_bit(list[0].sym[level], pam, bits, t);
            const jmd::Survivor *counter = nullptr;
            for (const auto &s : list)
              if (s.valid && gray_bit(s.sym[level], pam, bits, t) != bit0) {
                counter = &s;
                break;
              }
            const int n = bk.qr.perm[level / 2] * 2 * bits + (level % 2) * bits + t;
            const int mag = std::abs(int(llr[n]));
            llr_total++;
            if (!counter) {
              llr_clamp++;
              if (mag != m.clamp) h.env.fail("model: a bit without a counter-hypothesis did not get CLAMP");
            } else if (counter->metric == kMetricSat) {
              if (list[0].metric == kMetricSat) {
                llr_zero_sat++;
                if (mag != 0) h.env.fail("model: two saturated metrics gave a nonzero LLR");
              } else {
                llr_sat_counter++;
              }
            }
            if (mag == 127 && counter) llr_limited++;
          }
      }
    }
  }
  h.finish_clean(slots.contexts());

  std::string onset, kept;
  int onset_levels = 0;
  for (int r = b.levels() - 1; r >= 0; r--) {
    onset += " " + std::to_string(st.sat_onset[r]);
    kept += " " + std::to_string(st.sat_kept[r]);
    onset_levels += st.sat_onset[r] > 0;
  }
  std::printf("saturation: %ld vectors, %ld children saturated; survivors saturating at each row from the top:%s; "
              "saturated survivors kept at each row:%s\n",
              st.vectors, st.sat_children, onset.c_str(), kept.c_str());
  std::printf("saturation: %ld LLRs: %ld at CLAMP without a counter-hypothesis, %ld limited to 127, %ld against a "
              "saturated counter-hypothesis, %ld zero with both metrics saturated\n",
              llr_total, llr_clamp, llr_limited, llr_sat_counter, llr_zero_sat);
  std::printf("saturation: the LLRs of %ld vectors would differ with unbounded metrics\n", changed_unsaturated);
  if (onset_levels < 2) h.env.fail("metrics saturated at fewer than two levels");
  if (changed_unsaturated == 0) h.env.fail("no vector's LLRs depend on the saturation");
  if (llr_clamp == 0 || llr_limited == 0 || llr_sat_counter == 0 || llr_zero_sat == 0)
    h.env.fail("the stimulus missed one of the LLR clamp cases");
}

// ---------------------------------------------------------------------------
// Every modulation, K and Nt at the smallest and largest Nr

void test_corner_modes(Harness &h) {
  h.start();
  const jmd::Build &b = h.build;
  std::vector<Mode> modes;
  for (int mod = 0; mod < 3; mod++)
    for (int k : k_values(b))
      for (int nt = 2; nt <= b.nt_max; nt++)
        for (int nr : {std::max(4, nt), b.nr_max}) {
          Mode m = make_mode(nr, nt, mod, k, h.env.uniform(8, 40), h.env.chance(0.5) ? 127 : h.env.uniform(1, 127));
          modes.push_back(m);
        }
  std::shuffle(modes.begin(), modes.end(), h.env.rng());
  h.info("modes: " + std::to_string(modes.size()) + " modes on " + std::to_string(h.num_ctx) + " contexts");
  ModeSlots slots(h);
  long vectors = 0;
  for (const Mode &m : modes) {
    const int c = slots.place(m);
    const int len = h.env.chance(0.3) ? h.env.uniform(1, 4) : h.env.uniform(5, 24);
    h.send(c, len, random_channel(h, 5, 25));
    vectors += len;
  }
  h.finish_clean(slots.contexts());
  h.info("modes: " + std::to_string(modes.size()) + " blocks, one per mode, " + std::to_string(vectors) +
         " vectors, every LLR compared with the model");
}

// ---------------------------------------------------------------------------
// Context reset with its work in each part of the pipeline while others run

uint64_t channel_end(const Block &bk) {
  return bk.channel_addr + channel_bytes(bk.mode);
}

void wait_stat_change(Harness &h, int ctx, uint32_t offset, uint32_t from, long limit, const std::string &what) {
  const long start = h.env.cycle();
  while (read_ctx(h, ctx, offset) == from)
    if (h.env.cycle() - start > limit) h.env.fail(ctx_name(ctx) + ": " + what + " not seen within " + std::to_string(limit) + " cycles");
}

void test_corner_reset_stages(Harness &h) {
  h.start();
  h.regs.jitter = false;
  const jmd::Build &b = h.build;
  const int victim = 0;
  const Mode big = make_mode(b.nr_max, b.nt_max, 2, b.k_max, 20, 127);
  CtxSetup vs = setup_of(big);
  vs.weight = 16;
  // Without shared pages every credit message after the reserve is a page read out by issue
  vs.smp_ceil = 0;
  h.setup(victim, vs);
  std::vector<int> others;
  for (int c = 1; c < std::min(h.num_ctx, 4); c++) {
    Mode m = random_mode(h);
    h.info("reset stages: context " + std::to_string(c) + " runs " + mode_text(m));
    h.setup(c, setup_of(m));
    others.push_back(c);
  }

  // Long blocks keep the others busy while they rarely need the QR engine
  bool feeding = true;
  h.env.every_cycle([&] {
    if (!feeding) return;
    for (int c : others)
      if (h.sb.pending(c) < 2) h.send(c, h.env.uniform(150, 250), random_channel(h, 8, 25));
  });

  long read_done = -1;
  uint64_t read_end = 0;
  h.memory.on_read_done = [&](int ctx, uint64_t addr, uint64_t bytes, long cycle) {
    if (ctx == victim && addr + bytes == read_end) read_done = cycle;
  };
  long trigger = -1;
  auto restart_victim = [&](const std::string &stage) {
    h.chan.hold[victim] = false;
    clear_stats(h, victim);
    h.enable(victim);
    h.send(victim, h.env.uniform(10, 40), random_channel(h, 10, 25));
    h.env.wait_until([&] { return h.sb.pending(victim) == 0; }, 100000, "the victim's block after the reset " + stage);
  };
  // A block with its channel read and its samples held back
  auto stage_block = [&](int len) -> Block & {
    h.chan.hold[victim] = true;
    Block &bk = h.send(victim, len, random_channel(h, 10, 25));
    read_end = channel_end(bk);
    read_done = -1;
    h.env.wait_until([&] { return read_done >= 0; }, 50000, "the channel read of the victim's block");
    return bk;
  };

  // During the sorted QR. The engine reads the whole channel buffer before it computes, and only then
  // is the next block's channel fetched, so the end of that fetch falls inside the first block's QR.
  uint32_t qr_count = read_ctx(h, victim, reg::kStatQr);
  stage_block(16);
  const long qr_start = read_done;
  wait_stat_change(h, victim, reg::kStatQr, qr_count, 20000, "STAT_QR of the calibration block");
  h.info("reset stages: STAT_QR rose " + std::to_string(h.env.cycle() - qr_start) +
         " cycles after the last channel beat, " + mode_text(big));
  h.chan.hold[victim] = false;
  h.env.wait_until([&] { return h.sb.pending(victim) == 0; }, 100000, "the calibration block");
  bool hit = false;
  for (int attempt = 0; attempt < 3 && !hit; attempt++) {
    qr_count = read_ctx(h, victim, reg::kStatQr);
    stage_block(16);
    const long first_read = read_done;
    stage_block(16);
    h.reset_ctx(victim, true);
    hit = read_ctx(h, victim, reg::kStatQr) == qr_count;
    h.info("reset stages: reset " + std::to_string(read_done - first_read) + " cycles after the first block's channel arrived, " +
           "as the second block's channel arrived: " +
           (hit ? "the QR job was discarded uncounted" : "STAT_QR counted the job, so again"));
    restart_victim("during the QR");
  }
  if (!hit) h.env.fail("STAT_QR counted the victim's QR job in 3 resets that landed as the next channel arrived");

  // Between issue and the last level. A page goes back as a credit once its vectors are read out at
  // issue, so the first credit message marks the first group issued. The time from there to the
  // first LLR beat is measured, then the reset lands half way.
  auto group_prep = [&](int len) {
    const uint32_t q = read_ctx(h, victim, reg::kStatQr);
    stage_block(len);
    wait_stat_change(h, victim, reg::kStatQr, q, 20000, "STAT_QR");
    h.env.wait_until([&] { return h.chan.credits(victim) >= 16; }, 20000, "sample credits of the victim");
    const long granted = h.chan.credit_total[victim];
    h.chan.hold[victim] = false;
    h.env.wait_until([&] { return h.chan.credit_total[victim] > granted; }, 20000, "the victim's first page read out");
    trigger = h.env.cycle();
  };
  long beats = h.sb.beats[victim];
  group_prep(64);
  h.env.wait_until([&] { return h.sb.beats[victim] > beats; }, 20000, "the victim's first LLR beat");
  const long flight = h.env.cycle() - trigger;
  h.env.wait_until([&] { return h.sb.pending(victim) == 0; }, 100000, "the calibration block");
  h.info("reset stages: " + std::to_string(flight) + " cycles from the first page read out to the first LLR beat");
  hit = false;
  for (int attempt = 0; attempt < 3 && !hit; attempt++) {
    beats = h.sb.beats[victim];
    group_prep(64);
    h.env.run(flight / 2);
    hit = h.sb.beats[victim] == beats;
    h.reset_ctx(victim, true);
    h.info(std::string("reset stages: reset ") + std::to_string(flight / 2) + " cycles after the first page was read out, " +
           (hit ? "before any LLR beat of the block" : "after the first LLR beat, so again"));
    restart_victim("between issue and the last level");
  }
  if (!hit) h.env.fail("no reset landed between group issue and the first LLR beat in 3 attempts");

  // LLR beats half sent
  Block &half = h.send(victim, 96, random_channel(h, 10, 25));
  h.env.wait_until([&] {
    const ExpectedBlock *e = h.sb.head(victim);
    return e && e->id == half.id && e->offset * 2 >= e->llrs.size();
  }, 100000, "half of the victim's block to leave");
  const size_t sent = h.sb.head(victim)->offset, total = h.sb.head(victim)->llrs.size();
  const long aborted = h.sb.aborted[victim];
  h.reset_ctx(victim, true);
  if (h.sb.aborted[victim] != aborted + 1) h.env.fail(ctx_name(victim) + ": no LLR abort after the reset");
  h.info("reset stages: reset with " + std::to_string(sent) + " of " + std::to_string(total) + " LLRs of the block sent");
  restart_victim("with LLR beats half sent");

  feeding = false;
  std::vector<int> all = others;
  all.push_back(victim);
  h.finish_clean(all);
  long other_vectors = 0;
  for (int c : others) other_vectors += h.sb.vectors_done[c];
  h.info("reset stages: the other contexts delivered " + std::to_string(other_vectors) + " vectors in " +
         std::to_string(h.env.cycle()) + " cycles, every LLR compared with the model");
}

// ---------------------------------------------------------------------------
// Accesses in the first cycle after a context reset and after a global reset

struct FirstCycle {
  long cycle = -1;  // the cycle the accesses are driven in
  bool axil = false, sample = false, credit = false;
};

void test_corner_reset_access(Harness &h) {
  h.start();
  h.regs.jitter = false;
  const int victim = 1;
  const std::vector<int> ctxs = {0, 1, 2, 3};
  const int credit = 8;
  for (int c : ctxs) {
    CtxSetup s = setup_of(c == victim ? make_mode(4, 2, 0, 4) : random_mode(h));
    s.event_en = c == victim ? reg::kEvtResetDone : 0;
    h.setup(c, s);
  }
  h.dec.window[victim] = 32;

  // The victim's reset cannot end while one of its reads is outstanding, so its reads are held in
  // the memory and let go at a chosen cycle. The end then follows the last read beat at a fixed
  // latency, which round 0 measures, and later rounds place their accesses relative to it.
  long abort_cycle = -1, clear_cycle = -1, irq_cycle = -1, last_beat = -1, release_at = -1;
  bool armed = false;
  bool planning = false;
  long lead = -1;
  int plan_offset = 0;
  uint32_t read_addr = 0;
  FirstCycle plan;
  bool forced_posted = false;
  uint32_t value_read = 0;
  bool value_done = false;
  SampleVector probe;
  probe.ctx = victim;
  probe.first = probe.last = true;
  h.env.every_cycle([&] {
    const Ports &p = h.env.ports();
    const long now = h.env.cycle();
    if (!armed) return;
    if (p.lab_valid && int(p.lab_ctx) == victim) abort_cycle = now;
    if (p.scr_valid && p.scr_clear && int(p.scr_ctx) == victim) clear_cycle = now;
    if (p.irq && irq_cycle < 0) irq_cycle = now;

    // Release: the other contexts' reads pause around it so the victim's beats go back to back
    if (now == release_at - 3)
      for (int c = 0; c < h.num_ctx; c++) h.memory.hold[c] = true;
    if (now == release_at - 1) h.memory.hold[victim] = false;
    if (now == release_at + 1)
      for (int c = 0; c < h.num_ctx; c++) h.memory.hold[c] = false;
    if (release_at >= 0 && now >= release_at && last_beat < 0 && h.memory.outstanding(victim) == 0) {
      last_beat = now;
      if (planning) {
        plan.cycle = last_beat + lead + plan_offset;
        if (plan.cycle < now + 2) h.env.fail("reset access: only " + std::to_string(plan.cycle - now) + " cycles to place the accesses");
        for (int c = 0; c < h.num_ctx; c++) h.chan.hold[c] = true;
      }
    }
    if (plan.cycle < 0) return;
    if (now == plan.cycle - 1 && !forced_posted) {
      forced_posted = true;
      h.chan.force(probe);
      h.dec.force_grant(victim, credit);
      h.chan.expect_credits(victim);
      h.regs.post_pair(reg::ctx(victim, reg::kCtxCmd), reg::kCmdEnable, read_addr, [&](uint32_t v) {
        value_read = v;
        value_done = true;
      });
    }
    if (now == plan.cycle) {
      plan.axil = p.s_awvalid && p.s_awready && p.s_wvalid && p.s_wready && p.s_arvalid && p.s_arready;
      plan.sample = p.smp_tvalid && p.smp_tready && int(p.smp_tdest) == victim && p.smp_tuser == 3;
      plan.credit = p.lcr_valid && int(p.lcr_ctx) == victim && int(p.lcr_count) == credit;
      for (int c = 0; c < h.num_ctx; c++) h.chan.hold[c] = false;
    }
  });

  // The victim runs on exactly the credit the sink knows of: one block that uses all of it, then none left
  auto check_credit = [&](const std::string &after) {
    const int granted = h.dec.granted(victim);
    if (granted > 0) {
      h.send(victim, 4 * granted, random_channel(h, 10, 25));
      h.env.wait_until([&] { return h.sb.pending(victim) == 0; }, 100000,
                       "a block that needs exactly the LLR credit held after " + after);
    }
    const long beats = h.dec.beats[victim];
    h.send(victim, 4, random_channel(h, 10, 25));
    h.env.run(3000);
    if (h.dec.beats[victim] != beats) h.env.fail(ctx_name(victim) + ": LLR beat beyond the credit held after " + after);
    h.dec.withhold[victim] = false;
    h.env.wait_until([&] { return h.sb.pending(victim) == 0; }, 100000, "the block sent once credit returned");
  };

  const uint32_t state_addr = reg::ctx(victim, reg::kCtxState);
  std::map<int, uint32_t> state_at, event_at, irq_status_at;
  std::vector<std::pair<int, uint32_t>> rounds = {{0, 0}, {0, state_addr}};
  int first_disabled = 1;
  std::vector<std::string> deviations;
  for (size_t round = 0; round < rounds.size(); round++) {
    const int offset_wanted = rounds[round].first;
    read_addr = rounds[round].second;
    for (int k = 0; k < 3; k++)
      for (int c : ctxs) h.send(c, h.env.uniform(20, 60), random_channel(h));
    h.env.wait_until([&] { return h.sb.open(victim); }, 100000, "the victim to be inside a block");

    // Context reset in mid-traffic with a read of the victim held
    h.dec.withhold[victim] = true;
    h.memory.hold[victim] = true;
    h.send(victim, 20, random_channel(h));
    h.env.wait_until([&] { return h.memory.outstanding(victim) > 0; }, 50000, "a read of the victim to hold");
    h.chan.discard(victim);
    for (int c : ctxs) h.est.hold[c] = true;
    h.sb.allow_drop(victim);
    h.dec.aborts_expected[victim]++;
    const uint32_t drops = read_ctx(h, victim, reg::kStatDrop);
    abort_cycle = clear_cycle = irq_cycle = last_beat = release_at = -1;
    plan = FirstCycle{};
    forced_posted = value_done = false;
    planning = round > 0;
    plan_offset = offset_wanted;
    armed = true;
    h.regs.write(reg::ctx(victim, reg::kCtxCmd), reg::kCmdReset);
    h.env.run(2000);
    const uint32_t waiting = read_ctx(h, victim, reg::kCtxState) & 7;
    if (waiting != reg::kResetting)
      h.env.fail(ctx_name(victim) + ": CTX_STATE " + std::to_string(waiting) + " with a read of the context still outstanding");
    if (abort_cycle >= 0 || clear_cycle >= 0) h.env.fail(ctx_name(victim) + ": abort or clear sent with a read still outstanding");
    h.regs.wait_idle();
    release_at = h.env.cycle() + 4;
    h.env.wait_until([&] { return irq_cycle >= 0 && (!planning || value_done); }, 20000, "the end of the victim's reset");
    armed = false;

    if (round == 0) {
      lead = irq_cycle - last_beat;
      h.info("reset access: after the last held read beat, the sample-credit clear came " + std::to_string(clear_cycle - last_beat) +
             " cycles later, the LLR abort " + std::to_string(abort_cycle - last_beat) + " and o_irq " + std::to_string(lead));
      const long sent = h.chan.sent[victim];
      h.chan.force(probe);
      h.env.wait_until([&] { return h.chan.sent[victim] > sent; }, 1000, "the probe vector");
      h.regs.write(reg::ctx(victim, reg::kEvent), reg::kEvtResetDone);
      h.dec.force_grant(victim, credit);
      h.enable(victim);
    } else {
      const int offset = int(plan.cycle - irq_cycle);
      h.info("reset access round " + std::to_string(round) + ": accesses " + std::to_string(offset) +
             " cycles from the first cycle with o_irq high, register " + hex(read_addr) + " read " + hex(value_read) +
             (plan.axil ? ", AXI4-Lite pair accepted" : ", AXI4-Lite pair not accepted") +
             (plan.sample ? ", sample beat accepted" : ", sample beat not accepted") +
             (plan.credit ? ", LLR credit driven" : ", LLR credit not driven"));
      if (!plan.axil || !plan.sample || !plan.credit)
        h.env.fail("an access planned for cycle " + std::to_string(plan.cycle) + " was not accepted in it");
      if (offset != offset_wanted)
        h.env.fail("reset access: the end came " + std::to_string(offset_wanted - offset) + " cycles off the latency measured before");

      // ENABLE applies only to a DISABLED context, judged at the cycle of the write
      const uint32_t now_state = read_ctx(h, victim, reg::kCtxState) & 7;
      if (read_addr == state_addr) {
        const uint32_t state = value_read & 7;
        state_at[offset] = state;
        if (state != reg::kDisabled && state != reg::kResetting)
          h.env.fail(ctx_name(victim) + ": CTX_STATE " + std::to_string(state) + " read at the end of a reset");
        const uint32_t want = state == reg::kDisabled ? reg::kRunning : reg::kDisabled;
        if (now_state != want)
          deviations.push_back("CTX_STATE " + std::to_string(now_state) + " after ENABLE accepted " + std::to_string(-offset) +
                               " cycles before o_irq rose, in a cycle that read CTX_STATE " + std::to_string(state) +
                               ", expected " + std::to_string(want));
        // Walk back until the state still reads RESETTING
        if (state == reg::kDisabled && offset > -lead + 2) rounds.push_back({offset - 1, state_addr});
        if (state == reg::kResetting) {
          first_disabled = offset + 1;
          for (int at = first_disabled; at < 0; at++) {
            rounds.push_back({at, reg::ctx(victim, reg::kEvent)});
            rounds.push_back({at, reg::kIrqStatus});
          }
        }
      } else if (read_addr == reg::kIrqStatus) {
        irq_status_at[offset] = (value_read >> victim) & 1;
      } else {
        event_at[offset] = value_read & reg::kEvtResetDone;
      }
      h.regs.write(reg::ctx(victim, reg::kEvent), reg::kEvtResetDone);
      if (now_state != reg::kRunning) h.enable(victim);
    }
    const uint32_t base = reg::ctx(victim, 0);
    h.expect_reg(base + reg::kEvent, 0, "EVENT of the victim after RESET_DONE was cleared");
    h.expect_reg(base + reg::kStatDrop, drops + 1, "STAT_DROP of the victim after the probe vector");
    h.sb.flush(victim, "context reset");
    h.est.restart(victim);
    for (int c : ctxs) h.est.hold[c] = false;
    check_credit("the context reset");
    clear_stats(h, victim);
  }

  if (first_disabled > 0) h.env.fail("the rounds did not reach a cycle in which CTX_STATE still read RESETTING");
  h.info("reset access: a read accepted " + std::to_string(first_disabled) +
         " cycles from the first cycle with o_irq high is the first to return DISABLED. The ENABLE, probe vector and "
         "LLR credit accepted with it were taken as specified.");
  std::string seen;
  for (const auto &[at, value] : event_at) seen += " EVENT.RESET_DONE " + std::to_string(value != 0) + " at " + std::to_string(at) + ",";
  for (const auto &[at, value] : irq_status_at) seen += " IRQ_STATUS " + std::to_string(value) + " at " + std::to_string(at) + ",";
  h.info("reset access: read relative to the first cycle with o_irq high:" + seen);
  // A read shows the registers of the cycle after its address is accepted, so each offset above moves
  // by one to the cycle it shows. RESET_DONE is set one cycle after CTX_STATE first shows DISABLED,
  // IRQ_STATUS follows EVENT in the same cycle, and o_irq is high in the cycles IRQ_STATUS is nonzero.
  constexpr int kReadShows = 1;
  constexpr int kEventAfterState = 1;
  auto first_set = [](const std::map<int, uint32_t> &at) {
    for (const auto &[offset, value] : at)
      if (value) return offset;
    return 0;
  };
  const int disabled_cycle = first_disabled + kReadShows;
  const int event_cycle = first_set(event_at) + kReadShows;
  const int irq_status_cycle = first_set(irq_status_at) + kReadShows;
  h.info("reset access: relative to the first cycle with o_irq high, CTX_STATE shows DISABLED from " +
         std::to_string(disabled_cycle) + ", EVENT.RESET_DONE from " + std::to_string(event_cycle) + " and IRQ_STATUS from " +
         std::to_string(irq_status_cycle));
  if (event_cycle != disabled_cycle + kEventAfterState)
    deviations.push_back("EVENT.RESET_DONE set " + std::to_string(event_cycle - disabled_cycle) +
                         " cycles after CTX_STATE first showed DISABLED, expected " + std::to_string(kEventAfterState));
  if (irq_status_cycle != event_cycle)
    deviations.push_back("IRQ_STATUS set " + std::to_string(irq_status_cycle - event_cycle) +
                         " cycles after EVENT.RESET_DONE, expected 0");
  if (irq_status_cycle != 0)
    deviations.push_back("o_irq rose " + std::to_string(-irq_status_cycle) + " cycles after IRQ_STATUS was set, expected 0");

  // Global reset in mid-traffic, after quiescing the read master
  for (int k = 0; k < 3; k++)
    for (int c : ctxs) h.send(c, h.env.uniform(20, 60), random_channel(h));
  h.env.wait_until([&] { return h.sb.open(0) || h.sb.open(2); }, 100000, "a block to be open");
  h.regs.write(reg::kCtrl, 1);
  h.env.wait_until([&] { return (h.regs.read(reg::kStatus) & 1) != 0; }, 20000, "STATUS.QUIESCED");
  h.memory.quiesced = true;
  for (int c = 0; c < h.num_ctx; c++) {
    h.sb.allow_drop(c);
    h.chan.discard(c);
    h.est.hold[c] = true;
  }
  h.regs.wait_idle();
  FirstCycle first;
  uint32_t weight_before = 0xFFFFFFFF;
  bool weight_done = false;
  h.env.every_cycle([&] {
    if (h.env.since_reset() != 0) return;
    const Ports &p = h.env.ports();
    first.cycle = h.env.cycle();
    first.axil = p.s_awvalid && p.s_awready && p.s_wvalid && p.s_wready && p.s_arvalid && p.s_arready;
    first.sample = p.smp_tvalid && p.smp_tready && p.smp_tdest == 0 && p.smp_tuser == 3;
    first.credit = p.lcr_valid && p.lcr_ctx == 0 && int(p.lcr_count) == credit;
  });
  SampleVector probe0;
  probe0.ctx = 0;
  probe0.first = probe0.last = true;
  h.chan.force(probe0);
  h.dec.withhold[0] = true;
  h.dec.force_grant(0, credit);
  h.regs.post_pair(reg::ctx(2, reg::kWeight), 5, reg::ctx(2, reg::kWeight), [&](uint32_t v) {
    weight_before = v;
    weight_done = true;
  });
  h.env.reset(6);
  h.memory.quiesced = false;
  h.env.wait_until([&] { return weight_done; }, 1000, "the register pair after the global reset");
  h.info(std::string("reset access: global reset, first cycle ") + std::to_string(first.cycle) +
         (first.axil ? ", AXI4-Lite pair accepted" : ", AXI4-Lite pair not accepted") +
         (first.sample ? ", sample beat accepted" : ", sample beat not accepted") +
         (first.credit ? ", LLR credit driven" : ", LLR credit not driven"));
  if (first.cycle < 0 || !first.axil || !first.sample || !first.credit)
    h.env.fail("an access was not accepted in the first cycle after the global reset");
  if (weight_before != 1) h.env.fail("the read paired with a write after the global reset returned " + hex(weight_before) + ", expected the reset value 1");
  h.expect_reg(reg::ctx(2, reg::kWeight), 5, "WEIGHT written in the first cycle after the global reset");
  h.expect_reg(reg::ctx(0, reg::kStatDrop), 1, "STAT_DROP of context 0 after the probe vector");
  h.regs.write(reg::ctx(0, reg::kStatClr), 1);
  for (int c = 0; c < h.num_ctx; c++) {
    h.sb.flush(c, "global reset");
    h.est.restart(c);
    h.est.hold[c] = false;
    h.sent_counts[c] = Harness::Counts{};
  }
  for (int c : ctxs) h.expect_reg(reg::ctx(c, reg::kCtxState), 0, "CTX_STATE after the global reset");

  // Context 0 runs on the credit granted in the first cycle, and no more
  for (int c : ctxs) {
    CtxSetup s = setup_of(c == 0 ? make_mode(4, 2, 0, 4) : random_mode(h));
    h.setup(c, s);
  }
  const int granted = h.dec.granted(0);
  if (granted != credit) h.env.fail("the sink holds " + std::to_string(granted) + " credits of context 0, expected " + std::to_string(credit));
  h.send(0, 4 * credit, random_channel(h, 10, 25));
  for (int c : {1, 2, 3}) h.send(c, h.env.uniform(20, 60), random_channel(h));
  h.env.wait_until([&] { return h.sb.pending(0) == 0; }, 100000, "context 0's block on the first-cycle credit");
  const long beats0 = h.dec.beats[0];
  h.send(0, 4, random_channel(h, 10, 25));
  h.env.run(3000);
  if (h.dec.beats[0] != beats0) h.env.fail("ctx=0: LLR beat beyond the credit granted in the first cycle");
  h.dec.withhold[0] = false;
  h.finish_clean(ctxs);

  for (const std::string &d : deviations) h.info("reset access: " + ctx_name(victim) + ": " + d);
  if (!deviations.empty())
    h.env.fail(ctx_name(victim) + ": " + std::to_string(deviations.size()) +
               " outcomes at the end of a context reset differ from the specification (listed above)");
}

TestRegistration reg_singular("corner_singular", test_corner_singular);
TestRegistration reg_ties("corner_ties", test_corner_ties);
TestRegistration reg_saturation("corner_saturation", test_corner_saturation);
TestRegistration reg_modes("corner_modes", test_corner_modes);
TestRegistration reg_reset_stages("corner_reset_stages", test_corner_reset_stages);
TestRegistration reg_reset_access("corner_reset_access", test_corner_reset_access);

}  // namespace

}  // namespace tb
