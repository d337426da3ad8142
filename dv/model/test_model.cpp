// Self tests of the bit-exact model
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "jmd_double.h"
#include "jmd_model.h"

using namespace jmd;
using cd = std::complex<double>;

namespace {

int failures = 0;
int checks = 0;

void check(bool ok, const std::string &what) {
  checks++;
  if (!ok) {
    failures++;
    if (failures <= 40) std::printf("FAIL: %s\n", what.c_str());
  }
}

constexpr int64_t kMetricSat = (int64_t(1) << 22) - 1;

int64_t clip16(double v) { return std::clamp<int64_t>(std::llround(v), -32767, 32767); }

std::vector<std::vector<Cplx>> random_h(std::mt19937_64 &rng, int nr, int nt, double gain = 2048.0) {
  std::normal_distribution<double> g(0.0, std::sqrt(0.5));
  std::vector<std::vector<Cplx>> h(nr, std::vector<Cplx>(nt));
  for (auto &row : h)
    for (auto &v : row) v = Cplx{clip16(g(rng) * gain), clip16(g(rng) * gain)};
  return h;
}

uint32_t nv_for_snr(double snr_db) { return uint32_t(std::llround(std::ldexp(std::pow(10.0, -snr_db / 10.0), 22))); }

// Transmit random symbols through H and add noise of variance nv (LSB 2^-22)
std::vector<Cplx> transmit(std::mt19937_64 &rng, const Build &b, const Mode &m,
                           const std::vector<std::vector<Cplx>> &h, uint32_t nv,
                           std::vector<int> &sym_i, std::vector<int> &sym_q) {
  static const double amp[3] = {1 / std::sqrt(2.0), 1 / std::sqrt(10.0), 1 / std::sqrt(42.0)};
  const int pam = m.pam();
  std::uniform_int_distribution<int> pick(0, pam - 1);
  sym_i.resize(m.nt);
  sym_q.resize(m.nt);
  for (int j = 0; j < m.nt; j++) {
    sym_i[j] = 2 * pick(rng) - (pam - 1);
    sym_q[j] = 2 * pick(rng) - (pam - 1);
  }
  const double sd = std::sqrt(std::ldexp(double(nv), -22) / 2.0) * 2048.0;
  std::normal_distribution<double> g(0.0, 1.0);
  std::vector<Cplx> y(b.nr_max);
  for (int i = 0; i < m.nr; i++) {
    cd acc = 0;
    for (int j = 0; j < m.nt; j++)
      acc += cd(double(h[i][j].re), double(h[i][j].im)) * cd(sym_i[j], sym_q[j]) * amp[m.mod];
    y[i] = Cplx{clip16(acc.real() + sd * g(rng)), clip16(acc.imag() + sd * g(rng))};
  }
  return y;
}

int gray(int s, int pam) {
  const int i = (s + pam - 1) / 2;
  return i ^ (i >> 1);
}

int64_t rnd(int64_t x, int s) { return s == 0 ? x : (x + (int64_t(1) << (s - 1))) >> s; }

// Reference child generation, written independently of the model
struct RefChild {
  int64_t metric;
  int parent;
  int rank;
  int sym;
};

std::vector<RefChild> ref_children(const Mode &m, int row, int levels, const std::vector<int64_t> &z,
                                   const std::vector<int64_t> &urow, const Survivor &par, int parent) {
  const int pam = m.pam();
  int64_t acc = z[row];
  for (int j = row + 1; j < levels; j++) acc -= urow[j] * par.sym[j];
  const int64_t b = std::clamp<int64_t>(acc, -131071, 131071);
  const int64_t rd = urow[row];

  // nearest odd point, clipped to the constellation
  int c0;
  if (rd == 0) {
    c0 = b >= 0 ? pam - 1 : -(pam - 1);
  } else {
    const int64_t den = 2 * rd;
    int64_t fl = b >= 0 ? b / den : -((-b + den - 1) / den);
    c0 = int(std::clamp<int64_t>(2 * fl + 1, -(pam - 1), pam - 1));
  }
  const bool up = b >= c0 * rd;

  // order by distance from c0, the first side winning at equal distance
  std::vector<std::pair<int, int>> keyed;
  for (int s = -(pam - 1); s <= pam - 1; s += 2) {
    const int dist = std::abs(s - c0) / 2;
    const bool first_side = (s > c0) == up;
    keyed.push_back({2 * dist + (s == c0 || first_side ? 0 : 1), s});
  }
  std::sort(keyed.begin(), keyed.end());
  const int count = std::min(m.k, pam);

  std::vector<RefChild> out;
  for (int rank = 0; rank < count; rank++) {
    const int s = keyed[rank].second;
    const int64_t e = b - s * rd;
    const int64_t inc = std::min(rnd(e * e, 6), kMetricSat);
    out.push_back({std::min(par.metric + inc, kMetricSat), parent, rank, s});
  }
  return out;
}

std::vector<Survivor> ref_level(const Build &b, const Mode &m, int row, const std::vector<int64_t> &z,
                                const std::vector<int64_t> &urow, const std::vector<Survivor> &parents) {
  std::vector<RefChild> all;
  for (int p = 0; p < int(parents.size()); p++) {
    if (!parents[p].valid) continue;
    auto c = ref_children(m, row, b.levels(), z, urow, parents[p], p);
    all.insert(all.end(), c.begin(), c.end());
  }
  // brute-force full sort on the key
  std::sort(all.begin(), all.end(), [](const RefChild &x, const RefChild &y) {
    return std::tie(x.metric, x.parent, x.rank) < std::tie(y.metric, y.parent, y.rank);
  });
  std::vector<Survivor> out(b.k_max);
  for (auto &s : out) s.sym.assign(b.levels(), 0);
  for (int n = 0; n < std::min<int>(m.k, int(all.size())); n++) {
    out[n].valid = true;
    out[n].metric = all[n].metric;
    out[n].sym = parents[all[n].parent].sym;
    out[n].sym[row] = all[n].sym;
  }
  return out;
}

bool same_list(const std::vector<Survivor> &a, const std::vector<Survivor> &b) {
  if (a.size() != b.size()) return false;
  for (size_t n = 0; n < a.size(); n++) {
    if (a[n].valid != b[n].valid) return false;
    if (!a[n].valid) continue;
    if (a[n].metric != b[n].metric || a[n].sym != b[n].sym) return false;
  }
  return true;
}

int valid_count(const std::vector<Survivor> &l) {
  int n = 0;
  for (auto &s : l) n += s.valid;
  return n;
}

// RSQ against a second implementation with a floating-point table, and its accuracy
void test_rsq() {
  auto ref_y1 = [](uint64_t x) {
    int sh = 0;
    while (sh + 2 <= 40 && (x << (sh + 2)) < (uint64_t(1) << 40)) sh += 2;
    const int64_t f = int64_t((x << sh) >> 24);
    const int64_t y0 = int64_t(std::floor(262144.0 / std::sqrt(double((f >> 8) - 64) + 64.5) + 0.5));
    const int64_t v = 3 * 16384 - ((f * ((y0 * y0) >> 14)) >> 16);
    return std::min<int64_t>((y0 * v) >> 15, 65535);
  };
  double worst = 0;
  uint64_t worst_x = 0;
  auto one = [&](uint64_t x) {
    const Rsq r = rsq(x);
    check(r.sh % 2 == 0 && (x << r.sh) < (uint64_t(1) << 40) &&
              (r.sh + 2 > 40 || (x << (r.sh + 2)) >= (uint64_t(1) << 40)),
          "RSQ shift for x=" + std::to_string(x));
    check(r.f >= (1u << 14) && r.f < (1u << 16), "RSQ f range for x=" + std::to_string(x));
    check(int64_t(r.y1) == ref_y1(x), "RSQ y1 equals the second implementation for x=" + std::to_string(x));
    const double approx = r.y1 * std::ldexp(1.0, r.sh / 2 - 34);
    const double err = std::fabs(approx * std::sqrt(double(x)) - 1.0);
    if (err > worst) {
      worst = err;
      worst_x = x;
    }
  };
  for (uint64_t x = 1; x < (1u << 18); x++) one(x);
  for (int e = 0; e < 40; e++) {
    one(uint64_t(1) << e);
    one((uint64_t(1) << e) + 1);
    one((uint64_t(2) << e) - 1);
  }
  std::mt19937_64 rng(11);
  for (int n = 0; n < 2000000; n++) {
    const int e = int(rng() % 40);
    const uint64_t x = (uint64_t(1) << e) | (rng() & ((uint64_t(1) << e) - 1));
    one(x);
  }
  // table spacing 1/256 on [1, 4) gives a seed error below 0.4 %, one Newton step
  // squares it, and the truncations add a few 2^-15
  std::printf("rsq: worst relative error %.3g at x=%llu\n", worst, (unsigned long long)worst_x);
  check(worst < 1.5e-4, "RSQ relative error below 1.5e-4");
}

// Sorted QR reproduces [H; sigma I] with its columns permuted
void test_qr_reconstruct() {
  std::mt19937_64 rng(21);
  const Build b = Build::full();
  double worst = 0;
  int trials = 0;
  for (int t = 0; t < 600; t++) {
    Mode m;
    m.nr = 4 + int(rng() % 13);
    m.nt = 2 + int(rng() % (std::min(8, m.nr) - 1));
    m.mod = int(rng() % 3);
    const double snr = 0.0 + double(rng() % 400) / 10.0;
    const auto h = random_h(rng, m.nr, m.nt);
    const uint32_t nv = nv_for_snr(snr);
    QrTrace tr;
    const QrResult qr = sorted_qr(b, m, h, nv, &tr);
    trials++;

    std::vector<int> seen(m.nt, 0);
    for (int k = 0; k < m.nt; k++)
      if (qr.perm[k] >= 0 && qr.perm[k] < m.nt) seen[qr.perm[k]]++;
    check(std::all_of(seen.begin(), seen.end(), [](int c) { return c == 1; }), "perm is a permutation");

    double scale = 0;
    double err = 0;
    const int rows = m.nr + m.nt;
    for (int k = 0; k < m.nt; k++) {
      check(qr.r[k][k].re >= 0 && qr.r[k][k].im == 0, "R diagonal real and not negative");
      for (int l = 0; l < k; l++) check(qr.r[k][l].re == 0 && qr.r[k][l].im == 0, "R lower triangle zero");
    }
    for (int i = 0; i < rows; i++) {
      for (int k = 0; k < m.nt; k++) {
        const int col = qr.perm[k];
        cd ext = i < m.nr ? cd(double(h[i][col].re), double(h[i][col].im))
                          : (i - m.nr == col ? cd(double(qr.sigma), 0) : cd(0, 0));
        ext /= 2048.0;
        cd acc = 0;
        for (int l = 0; l <= k; l++)
          acc += cd(double(tr.q[i][l].re), double(tr.q[i][l].im)) / 16384.0 *
                 cd(double(qr.r[l][k].re), double(qr.r[l][k].im)) / 2048.0;
        err = std::max(err, std::abs(acc - ext));
        scale = std::max(scale, std::abs(ext));
      }
    }
    // Q^H rows are the conjugated q columns
    for (int k = 0; k < m.nt; k++)
      for (int i = 0; i < m.nr; i++)
        check(qr.qh[k][i].re == tr.q[i][k].re && qr.qh[k][i].im == -tr.q[i][k].im, "Q^H is conj(q)");
    worst = std::max(worst, err / scale);
  }
  std::printf("qr: %d channels, worst |QR - H_ext P| / max|H_ext| = %.3g\n", trials, worst);
  check(worst < 2e-3, "QR reconstruction within 2e-3 of the largest entry");
}

// Nt 2, QPSK, K 16 keeps every hypothesis, so the result must equal an exhaustive search
void test_exhaustive() {
  std::mt19937_64 rng(31);
  const Build b = Build::full();
  int ties = 0;
  const int trials = 3000;
  for (int t = 0; t < trials; t++) {
    Mode m;
    m.nr = 4 + int(rng() % 13);
    m.nt = 2;
    m.mod = 0;
    m.k = 16;
    m.llr_scale = 1 + int(rng() % 255);
    m.clamp = int(rng() % 128);
    const double snr = -5.0 + double(rng() % 350) / 10.0;
    const uint32_t nv = nv_for_snr(snr);
    const auto h = random_h(rng, m.nr, m.nt);
    std::vector<int> si, sq;
    const auto y = transmit(rng, b, m, h, nv, si, sq);
    const QrResult qr = sorted_qr(b, m, h, nv);
    const auto z = rotate(b, qr, y);
    const auto list = search(b, m, qr, z);
    const auto llr = soft(b, m, qr, list);

    // all 16 hypotheses with metrics from the integer recurrence
    struct Hyp {
      int s[4];
      int64_t metric;
    };
    std::vector<Hyp> hyp;
    for (int code = 0; code < 16; code++) {
      Hyp hy{};
      for (int l = 0; l < 4; l++) hy.s[l] = ((code >> l) & 1) ? 1 : -1;
      int64_t metric = 0;
      for (int row = 3; row >= 0; row--) {
        int64_t acc = z[row];
        for (int j = row + 1; j < 4; j++) acc -= qr.u[row][j] * hy.s[j];
        const int64_t bb = std::clamp<int64_t>(acc, -131071, 131071);
        const int64_t e = bb - hy.s[row] * qr.u[row][row];
        metric = std::min(metric + std::min(rnd(e * e, 6), kMetricSat), kMetricSat);
      }
      hy.metric = metric;
      hyp.push_back(hy);
    }

    check(valid_count(list) == 16, "exhaustive: 16 valid survivors");
    std::vector<int> found(16, 0);
    for (int n = 0; n < 16; n++) {
      int code = 0;
      for (int l = 0; l < 4; l++) code |= (list[n].sym[l] > 0) << l;
      found[code]++;
      check(list[n].metric == hyp[code].metric, "exhaustive: survivor metric equals the recurrence");
      if (n > 0) check(list[n].metric >= list[n - 1].metric, "exhaustive: list sorted by metric");
    }
    check(std::all_of(found.begin(), found.end(), [](int c) { return c == 1; }),
          "exhaustive: every hypothesis exactly once");

    int64_t best = kMetricSat + 1;
    int best_code = -1;
    int best_count = 0;
    for (int c = 0; c < 16; c++) {
      if (hyp[c].metric < best) {
        best = hyp[c].metric;
        best_code = c;
        best_count = 1;
      } else if (hyp[c].metric == best) {
        best_count++;
      }
    }
    int dec_code = 0;
    for (int l = 0; l < 4; l++) dec_code |= (list[0].sym[l] > 0) << l;
    check(hyp[dec_code].metric == best, "exhaustive: decision has the minimum metric");
    if (best_count == 1)
      check(dec_code == best_code, "exhaustive: decision equals the unique minimum");
    else
      ties++;

    // max-log LLRs in user order, bit 0 of s=-1
    for (int k = 0; k < 2; k++) {
      for (int dim = 0; dim < 2; dim++) {
        const int level = 2 * k + dim;
        const int bit0 = (dec_code >> level) & 1;
        int64_t dc = -1;
        for (int c = 0; c < 16; c++)
          if (((c >> level) & 1) != bit0 && (dc < 0 || hyp[c].metric < dc)) dc = hyp[c].metric;
        const int64_t mag = std::min<int64_t>(rnd((dc - best) * int64_t(qr.scale_m), qr.scale_s), 127);
        const int expect = int(bit0 ? -mag : mag);
        const int idx = qr.perm[k] * 2 + dim;
        check(llr[idx] == expect, "exhaustive: LLR of user " + std::to_string(qr.perm[k]) + " dim " +
                                      std::to_string(dim) + " got " + std::to_string(llr[idx]) +
                                      " expected " + std::to_string(expect));
      }
    }
  }
  std::printf("exhaustive: %d vectors, %d with a tied minimum\n", trials, ties);
}

// level_step against a brute-force sort, ties forced by small metric and symbol ranges
void test_level_step() {
  std::mt19937_64 rng(41);
  int tied_lists = 0;
  int cases = 0;
  for (const Build &b : {Build::full(), Build::reduced()}) {
    for (int t = 0; t < 20000; t++) {
      Mode m;
      m.nt = 2 + int(rng() % (b.nt_max - 1));
      m.nr = std::max(4, m.nt);
      m.mod = int(rng() % 3);
      const int kopt[3] = {4, 8, 16};
      do m.k = kopt[rng() % 3];
      while (m.k > b.k_max);
      const int levels = b.levels();
      const int row = int(rng() % (2 * m.nt));
      const int pam = m.pam();
      const int style = int(rng() % 4);

      std::vector<int64_t> z(levels, 0), urow(levels, 0);
      const int64_t span = style == 0 ? 8 : 60000;
      for (int j = 0; j < 2 * m.nt; j++) z[j] = int64_t(rng() % (2 * 2 * span + 1)) - 2 * span;
      urow[row] = style == 1 ? 0 : int64_t(rng() % (style == 0 ? 4 : 30000));
      for (int j = row + 1; j < 2 * m.nt; j++) urow[j] = int64_t(rng() % (2 * span + 1)) - span;
      if (style == 3) z[row] = (1 << 19) - 1;  // drives b into SAT

      std::vector<Survivor> parents(b.k_max);
      const int nvalid = 1 + int(rng() % m.k);
      int64_t metric = 0;
      for (int p = 0; p < b.k_max; p++) {
        parents[p].sym.assign(levels, 0);
        if (p >= nvalid) continue;
        parents[p].valid = true;
        metric += style == 0 ? int64_t(rng() % 2) : int64_t(rng() % 5000);
        parents[p].metric = std::min(metric, kMetricSat);
        if (style == 2 && rng() % 2) parents[p].metric = kMetricSat;
        for (int j = row + 1; j < 2 * m.nt; j++) parents[p].sym[j] = 2 * int(rng() % pam) - (pam - 1);
      }
      std::sort(parents.begin(), parents.begin() + nvalid,
                [](const Survivor &x, const Survivor &y) { return x.metric < y.metric; });

      const auto got = level_step(b, m, row, z, urow, parents);
      const auto ref = ref_level(b, m, row, z, urow, parents);
      cases++;
      check(int(got.size()) == b.k_max, "level_step: list holds k_max entries");
      check(same_list(got, ref), "level_step: equals brute-force sort (case " + std::to_string(cases) + ")");
      const int expect_valid = std::min(m.k, nvalid * std::min(m.k, pam));
      check(valid_count(got) == expect_valid, "level_step: valid count");
      for (int n = 0; n < b.k_max; n++)
        if (n >= m.k || n >= expect_valid) check(!got[n].valid, "level_step: entries past K invalid");
      for (int n = 1; n < expect_valid; n++)
        if (got[n].metric == got[n - 1].metric) {
          tied_lists++;
          break;
        }
    }
  }
  std::printf("level_step: %d cases, %d with equal metrics in the list\n", cases, tied_lists);
  check(tied_lists > 1000, "level_step: ties exercised");
}

// Low SNR with large y saturates metrics and still yields a defined list
void test_saturation() {
  std::mt19937_64 rng(51);
  const Build b = Build::full();
  int saturated = 0;
  for (int t = 0; t < 300; t++) {
    Mode m;
    m.nr = 16;
    m.nt = 8;
    m.mod = int(rng() % 3);
    m.k = 16;
    const auto h = random_h(rng, m.nr, m.nt, 256.0);
    const uint32_t nv = nv_for_snr(-20.0);
    std::vector<Cplx> y(b.nr_max);
    for (int i = 0; i < m.nr; i++)
      y[i] = Cplx{int64_t(rng() % 65535) - 32767, int64_t(rng() % 65535) - 32767};
    const QrResult qr = sorted_qr(b, m, h, nv);
    const auto z = rotate(b, qr, y);

    auto list = root_list(b);
    for (int row = 2 * m.nt - 1; row >= 0; row--) {
      const auto next = level_step(b, m, row, z, qr.u[row], list);
      check(same_list(next, ref_level(b, m, row, z, qr.u[row], list)), "saturation: level_step equals brute force");
      list = next;
    }
    check(valid_count(list) == 16, "saturation: 16 valid survivors");
    bool sat_seen = false;
    for (int n = 0; n < 16; n++) {
      check(list[n].metric >= 0 && list[n].metric <= kMetricSat, "saturation: metric within 22 bits");
      if (n > 0) check(list[n].metric >= list[n - 1].metric, "saturation: list sorted");
      sat_seen |= list[n].metric == kMetricSat;
    }
    saturated += sat_seen;

    const auto llr = soft(b, m, qr, list);
    for (int8_t v : llr) check(v != -128, "saturation: LLR range");
    if (list[0].metric == kMetricSat)
      for (int8_t v : llr) check(v == 0 || std::abs(v) == m.clamp, "saturation: equal metrics give LLR 0");
  }
  std::printf("saturation: %d of 300 final lists hold a saturated metric\n", saturated);
  check(saturated > 100, "saturation: metric saturation exercised");
}

// Deficient columns with nv = 0
void test_deficient() {
  const Build b = Build::full();
  std::mt19937_64 rng(61);

  auto zero_rows_ok = [&](const QrResult &qr, const Mode &m, int k) {
    bool ok = qr.r[k][k].re == 0 && qr.r[k][k].im == 0;
    for (int l = k; l < m.nt; l++) ok &= qr.r[k][l].re == 0 && qr.r[k][l].im == 0;
    for (int i = 0; i < b.nr_max; i++) ok &= qr.qh[k][i].re == 0 && qr.qh[k][i].im == 0;
    for (int j = 0; j < b.levels(); j++) ok &= qr.u[2 * k][j] == 0 && qr.u[2 * k + 1][j] == 0;
    return ok;
  };

  for (int t = 0; t < 200; t++) {
    Mode m;
    m.nr = 4 + int(rng() % 13);
    m.nt = 2 + int(rng() % (std::min(8, m.nr) - 1));
    m.mod = int(rng() % 3);
    m.k = 16;

    // zero column
    auto h = random_h(rng, m.nr, m.nt);
    const int zc = int(rng() % m.nt);
    for (int i = 0; i < m.nr; i++) h[i][zc] = Cplx{};
    QrTrace tr;
    QrResult qr = sorted_qr(b, m, h, 0, &tr);
    check(qr.sigma == 0, "deficient: sigma 0 for nv 0");
    check(qr.perm[0] == zc, "deficient: zero column selected first");
    check(tr.deficient[0], "deficient: zero column flagged");
    check(zero_rows_ok(qr, m, 0), "deficient: zero column gives a zero row");
    for (int k = 1; k < m.nt; k++) check(!tr.deficient[k], "deficient: other columns full rank");
    std::vector<int> si, sq;
    auto y = transmit(rng, b, m, h, 0, si, sq);
    auto list = search(b, m, qr, rotate(b, qr, y));
    check(list[0].sym[0] == m.pam() - 1 && list[0].sym[1] == m.pam() - 1,
          "deficient: zero row decides P-1 on both levels");

    // singular H: duplicated column, nv 0
    h = random_h(rng, m.nr, m.nt);
    const int c0 = int(rng() % m.nt);
    int c1 = int(rng() % m.nt);
    if (c1 == c0) c1 = (c0 + 1) % m.nt;
    for (int i = 0; i < m.nr; i++) h[i][c1] = h[i][c0];
    qr = sorted_qr(b, m, h, 0, &tr);
    int ndef = 0;
    for (int k = 0; k < m.nt; k++) {
      ndef += tr.deficient[k];
      if (tr.deficient[k]) check(zero_rows_ok(qr, m, k), "singular: deficient stream has zero rows");
      check(tr.deficient[k] == (tr.norm[k] < 64), "singular: deficient exactly when n_k < 64");
    }
    check(ndef == 1, "singular: one deficient stream for one duplicated column (got " + std::to_string(ndef) + ")");
    y = transmit(rng, b, m, h, 0, si, sq);
    const auto llr = detect(b, m, qr, y);
    for (int8_t v : llr) check(v != -128, "singular: LLR range");
  }

  // rank one H: only the first sorted stream survives
  for (int t = 0; t < 50; t++) {
    Mode m;
    m.nr = 8;
    m.nt = 4;
    m.mod = 1;
    m.k = 16;
    std::vector<std::vector<Cplx>> h(m.nr, std::vector<Cplx>(m.nt));
    std::vector<int64_t> a(m.nr), c(m.nt);
    for (auto &v : a) v = int64_t(rng() % 401) - 200;
    for (auto &v : c) v = 1 + int64_t(rng() % 6);
    for (int i = 0; i < m.nr; i++)
      for (int j = 0; j < m.nt; j++) h[i][j] = Cplx{a[i] * c[j], -a[i] * c[j]};
    QrTrace tr;
    const QrResult qr = sorted_qr(b, m, h, 0, &tr);
    check(!tr.deficient[0], "rank one: first stream full rank");
    for (int k = 1; k < m.nt; k++) {
      check(tr.deficient[k], "rank one: stream " + std::to_string(k) + " deficient (norm " +
                                 std::to_string(tr.norm[k]) + ")");
      check(zero_rows_ok(qr, m, k), "rank one: zero rows");
    }
  }

  // all-zero H: every stream deficient, all metrics 0, LLRs 0
  Mode m;
  m.nr = 16;
  m.nt = 8;
  m.mod = 2;
  m.k = 16;
  std::vector<std::vector<Cplx>> h(16, std::vector<Cplx>(8));
  const QrResult qr = sorted_qr(b, m, h, 0);
  for (int k = 0; k < 8; k++) check(zero_rows_ok(qr, m, k), "zero H: zero rows");
  std::vector<Cplx> y(16, Cplx{1000, -1000});
  const auto list = search(b, m, qr, rotate(b, qr, y));
  for (int n = 0; n < 16; n++) check(list[n].valid && list[n].metric == 0, "zero H: metric 0");
  const auto llr = soft(b, m, qr, list);
  for (int8_t v : llr) check(v == 0 || std::abs(v) == m.clamp, "zero H: LLR 0 or clamp");
}

// Noise-free vectors are detected without error, in both builds and every mode
void test_clean() {
  std::mt19937_64 rng(71);
  for (const Build &b : {Build::full(), Build::reduced()}) {
    for (int t = 0; t < 600; t++) {
      Mode m;
      m.nr = 4 + int(rng() % (b.nr_max - 3));
      m.nt = 2 + int(rng() % (std::min(b.nt_max, m.nr) - 1));
      m.mod = int(rng() % 3);
      const int kopt[3] = {4, 8, 16};
      do m.k = kopt[rng() % 3];
      while (m.k > b.k_max);
      const auto h = random_h(rng, m.nr, m.nt);
      const uint32_t nv = nv_for_snr(40.0);
      std::vector<int> si, sq;
      const auto y = transmit(rng, b, m, h, 0, si, sq);
      const QrResult qr = sorted_qr(b, m, h, nv);
      const auto llr = detect(b, m, qr, y);
      const int bits = m.bits_per_dim();
      bool ok = int(llr.size()) == m.llrs_per_vector();
      for (int u = 0; u < m.nt && ok; u++) {
        for (int dim = 0; dim < 2; dim++) {
          const int g = gray(dim ? sq[u] : si[u], m.pam());
          for (int t2 = 0; t2 < bits; t2++) {
            const int bit = (g >> (bits - 1 - t2)) & 1;
            const int v = llr[u * 2 * bits + dim * bits + t2];
            ok &= bit ? v < 0 : v > 0;
          }
        }
      }
      check(ok, "clean: LLR signs match the sent bits");
    }
  }
}

// LLR magnitudes against (d_c - d_0) / nv in nats times LLR_SCALE
void test_llr_scale() {
  std::mt19937_64 rng(81);
  const Build b = Build::full();
  double worst = 0;
  for (int t = 0; t < 20000; t++) {
    Mode m;
    m.nr = 8;
    m.nt = 4;
    m.mod = int(rng() % 3);
    m.k = 16;
    m.llr_scale = 1 + int(rng() % 255);
    const uint32_t nv = uint32_t(std::clamp<double>(std::ldexp(1.0, int(rng() % 32)) * (1.0 + double(rng() % 1000) / 1000.0), 1.0, 4294967295.0));
    const auto h = random_h(rng, m.nr, m.nt);
    const QrResult qr = sorted_qr(b, m, h, nv);
    const Rsq rv = rsq(nv);
    check(qr.scale_m == ((uint64_t(rv.y1) * rv.y1) >> 14) * uint32_t(m.llr_scale) && qr.scale_s == 52 - rv.sh,
          "LLR scale_m and scale_s from RSQ(nv)");

    // pick the metric gap for an LLR between 0 and 130
    const double target = double(rng() % 13001) / 100.0;
    const int64_t diff = std::min<int64_t>(std::llround(target * nv * 16.0 / (64.0 * m.llr_scale)), kMetricSat);
    const int64_t mag = std::min<int64_t>(rnd(diff * int64_t(qr.scale_m), qr.scale_s), 127);
    const double ideal = std::ldexp(double(diff), -16) / std::ldexp(double(nv), -22) * m.llr_scale / 16.0;
    const double err = std::fabs(double(mag) - std::min(ideal, 127.0)) - 3e-4 * ideal;
    worst = std::max(worst, err);
  }
  std::printf("llr scale: worst |LLR - ideal| - 3e-4 ideal = %.3g\n", worst);
  check(worst <= 0.5 + 1e-9, "LLR scale follows (d_c - d_0) / nv within rounding");
}

// Rotation against a direct sum, with Q^H entries over the full 16-bit range to reach SAT
void test_rotate() {
  std::mt19937_64 rng(91);
  int saturated = 0;
  for (const Build &b : {Build::full(), Build::reduced()}) {
    for (int t = 0; t < 5000; t++) {
      QrResult qr;
      qr.qh.assign(b.nt_max, std::vector<Cplx>(b.nr_max));
      const int64_t span = t % 2 ? 32767 : 4096;
      for (auto &row : qr.qh)
        for (auto &c : row)
          c = Cplx{int64_t(rng() % (2 * span + 1)) - span, int64_t(rng() % (2 * span + 1)) - span};
      std::vector<Cplx> y(b.nr_max);
      for (auto &c : y) c = Cplx{int64_t(rng() % 65536) - 32768, int64_t(rng() % 65536) - 32768};
      if (t % 4 == 3) {
        // align the phases so the sums reach beyond 20 bits
        for (auto &row : qr.qh)
          for (int i = 0; i < b.nr_max; i++) {
            const int64_t v = 16000 + int64_t(rng() % 16768);
            row[i] = Cplx{y[i].re >= 0 ? v : -v, y[i].im >= 0 ? -v : v};
          }
      }
      const auto z = rotate(b, qr, y);
      check(int(z.size()) == b.levels(), "rotate: levels() values");
      for (int k = 0; k < b.nt_max; k++) {
        cd acc = 0;
        for (int i = 0; i < b.nr_max; i++)
          acc += cd(double(qr.qh[k][i].re), double(qr.qh[k][i].im)) * cd(double(y[i].re), double(y[i].im));
        for (int dim = 0; dim < 2; dim++) {
          const double v = std::floor((dim ? acc.imag() : acc.real()) / 16384.0 + 0.5);
          const double expect = std::clamp(v, -524287.0, 524287.0);
          saturated += expect != v;
          check(double(z[2 * k + dim]) == expect, "rotate: z equals SAT(RND(sum, 14), 20)");
        }
      }
    }
  }
  std::printf("rotate: %d saturated z values\n", saturated);
  check(saturated > 1000, "rotate: saturation exercised");
}

// U from R with amplitudes round(2^16 / sqrt(E)) for E = 2, 10, 42
void test_u_layout() {
  const Build b = Build::full();
  std::mt19937_64 rng(111);
  const double energy[3] = {2.0, 10.0, 42.0};
  for (int t = 0; t < 300; t++) {
    Mode m;
    m.nr = 4 + int(rng() % 13);
    m.nt = 2 + int(rng() % (std::min(8, m.nr) - 1));
    m.mod = t % 3;
    const auto h = random_h(rng, m.nr, m.nt, 2048.0 * (1 + t % 8));
    const QrResult qr = sorted_qr(b, m, h, nv_for_snr(10.0));
    const int64_t amp = std::llround(65536.0 / std::sqrt(energy[m.mod]));
    auto scaled = [&](int64_t v) { return std::clamp<int64_t>(rnd(v * amp, 16), -131071, 131071); };
    bool ok = true;
    for (int row = 0; row < b.levels(); row++) {
      for (int col = 0; col < b.levels(); col++) {
        const int k = row / 2, l = col / 2;
        int64_t expect = 0;
        if (k < m.nt && l < m.nt && l >= k) {
          const int64_t re = scaled(qr.r[k][l].re), im = scaled(qr.r[k][l].im);
          if (row % 2 == 0) expect = col % 2 == 0 ? re : -im;
          else expect = col % 2 == 0 ? (l > k ? im : 0) : re;
        }
        ok &= qr.u[row][col] == expect;
      }
    }
    check(ok, "U layout and R' scaling");
  }
}

// Equal column norms pick the lowest index, and the deficiency threshold sits at 64
void test_qr_edges() {
  const Build b = Build::full();
  std::mt19937_64 rng(101);
  for (int t = 0; t < 200; t++) {
    Mode m;
    m.nr = 8;
    m.nt = 2 + int(rng() % 7);
    auto h = random_h(rng, m.nr, m.nt);

    // columns that share their norm: sign and I/Q swaps of one column
    for (int j = 1; j < m.nt; j++)
      for (int i = 0; i < m.nr; i++) {
        const Cplx c = h[i][0];
        h[i][j] = (j % 2) ? Cplx{-c.im, c.re} : Cplx{c.re, -c.im};
        if (j >= 3 && i == j % m.nr) h[i][j] = Cplx{c.im, c.re};
      }
    QrTrace tr;
    const QrResult qr = sorted_qr(b, m, h, nv_for_snr(20.0), &tr);
    check(qr.perm[0] == 0, "qr ties: equal norms select the lowest column");
  }

  // norm 64 is kept, 63 is deficient
  Mode m;
  m.nr = 4;
  m.nt = 2;
  std::vector<std::vector<Cplx>> h(4, std::vector<Cplx>(2));
  h[0][0] = Cplx{8, 0};
  h[1][1] = Cplx{2000, 0};
  QrTrace tr;
  QrResult qr = sorted_qr(b, m, h, 0, &tr);
  check(qr.perm[0] == 0 && tr.norm[0] == 64 && !tr.deficient[0] && qr.r[0][0].re == 8,
        "rank threshold: norm 64 gives R 8");
  h[0][0] = Cplx{7, 3};
  h[2][0] = Cplx{2, 1};
  qr = sorted_qr(b, m, h, 0, &tr);
  check(qr.perm[0] == 0 && tr.norm[0] == 63 && tr.deficient[0], "rank threshold: norm 63 is deficient");
}

// Floating-point model: exact QR, clean detection, and agreement with the bit-exact model
void test_double() {
  std::mt19937_64 rng(121);
  const Build b = Build::full();
  double worst_qr = 0;
  long bits = 0, bits_close = 0, vectors = 0, vectors_differ = 0;
  for (int t = 0; t < 2000; t++) {
    Mode m;
    m.nr = 4 + int(rng() % 13);
    m.nt = 2 + int(rng() % (std::min(8, m.nr) - 1));
    m.mod = int(rng() % 3);
    m.k = 16;
    m.llr_scale = 16;
    const auto hq = random_h(rng, m.nr, m.nt);
    std::vector<std::vector<cd>> h(m.nr, std::vector<cd>(m.nt));
    for (int i = 0; i < m.nr; i++)
      for (int j = 0; j < m.nt; j++) h[i][j] = cd(double(hq[i][j].re), double(hq[i][j].im)) / 2048.0;
    const double snr = 15.0 + double(rng() % 150) / 10.0;
    const uint32_t nv = nv_for_snr(snr);
    const double nvd = std::ldexp(double(nv), -22);
    const auto qd = jmd_double::sorted_qr(m, h, nvd);

    // Q^H rows against [H; sigma I] on the feed rows
    for (int i = 0; i < m.nr; i++)
      for (int k = 0; k < m.nt; k++) {
        cd acc = 0;
        for (int l = 0; l <= k; l++) acc += std::conj(qd.qh[l][i]) * qd.r[l][k];
        worst_qr = std::max(worst_qr, std::abs(acc - h[i][qd.perm[k]]));
      }

    std::vector<int> si, sq;
    const auto y = transmit(rng, b, m, hq, nv, si, sq);
    std::vector<cd> yd(m.nr);
    for (int i = 0; i < m.nr; i++) yd[i] = cd(double(y[i].re), double(y[i].im)) / 2048.0;
    const auto ld = jmd_double::detect(m, qd, yd);
    const QrResult qf = sorted_qr(b, m, hq, nv);
    const auto lf = detect(b, m, qf, y);

    // hard decisions and LLRs scaled by LLR_SCALE / 16 = 1
    bool differ = false;
    for (size_t n = 0; n < ld.size(); n++) {
      differ |= (ld[n] < 0) != (lf[n] < 0) && lf[n] != 0;
      const double expect = std::clamp(ld[n], -127.0, 127.0);
      bits++;
      bits_close += std::fabs(double(lf[n]) - expect) <= 1.0 + 0.02 * std::fabs(expect);
    }
    vectors++;
    vectors_differ += differ;

    // noise-free vectors through the floating-point model
    const auto yc = transmit(rng, b, m, hq, 0, si, sq);
    std::vector<cd> ycd(m.nr);
    for (int i = 0; i < m.nr; i++) ycd[i] = cd(double(yc[i].re), double(yc[i].im)) / 2048.0;
    const auto lc = jmd_double::detect(m, jmd_double::sorted_qr(m, h, 1e-6), ycd);
    bool ok = true;
    for (int u = 0; u < m.nt; u++)
      for (int dim = 0; dim < 2; dim++) {
        const int g = gray(dim ? sq[u] : si[u], m.pam());
        for (int t2 = 0; t2 < m.bits_per_dim(); t2++) {
          const int bit = (g >> (m.bits_per_dim() - 1 - t2)) & 1;
          const double v = lc[u * 2 * m.bits_per_dim() + dim * m.bits_per_dim() + t2];
          ok &= bit ? v < 0 : v > 0;
        }
      }
    check(ok, "double: noise-free LLR signs match the sent bits");
  }
  std::printf("double: QR error %.3g, decisions differ in %ld of %ld vectors, %.4f of LLRs within 1 + 2 %%\n",
              worst_qr, vectors_differ, vectors, double(bits_close) / double(bits));
  check(worst_qr < 1e-9, "double: Q R reproduces H");
  check(vectors_differ * 100 < vectors, "double: decisions agree with the bit-exact model in 99 % of vectors");
  check(bits_close * 100 >= bits * 97, "double: 97 % of LLRs agree within 1 + 2 %");
}

// A priori LLRs of one vector: zero, uniform, small, saturated or mixed
std::vector<int8_t> random_apriori(std::mt19937_64 &rng, int count) {
  static const int8_t extreme[3] = {127, -127, -128};
  const int kind = int(rng() % 5);
  std::vector<int8_t> la(count, 0);
  for (auto &v : la) {
    const int pick = kind == 4 ? int(rng() % 4) : kind;
    if (pick == 1) v = int8_t(int(rng() % 256) - 128);
    if (pick == 2) v = int8_t(int(rng() % 17) - 8);
    if (pick == 3) v = extreme[rng() % 3];
  }
  return la;
}

struct RandomVector {
  Mode m;
  QrResult qr;
  std::vector<Cplx> y;
  std::vector<Survivor> list;
};

RandomVector random_vector(std::mt19937_64 &rng, const Build &b, Mode m) {
  RandomVector v;
  m.llr_scale = 1 + int(rng() % 255);
  m.clamp = int(rng() % 128);
  v.m = m;
  const uint32_t nv = nv_for_snr(-5.0 + double(rng() % 400) / 10.0);
  const auto h = random_h(rng, m.nr, m.nt);
  std::vector<int> si, sq;
  v.y = transmit(rng, b, m, h, nv, si, sq);
  v.qr = sorted_qr(b, m, h, nv);
  v.list = search(b, m, v.qr, rotate(b, v.qr, v.y));
  return v;
}

// Every mode of both builds
std::vector<std::pair<Build, Mode>> every_mode(std::mt19937_64 &rng) {
  std::vector<std::pair<Build, Mode>> out;
  for (const Build &b : {Build::full(), Build::reduced()})
    for (int nt = 2; nt <= b.nt_max; nt++)
      for (int mod = 0; mod < 3; mod++)
        for (int k : {4, 8, 16}) {
          if (k > b.k_max) continue;
          Mode m;
          m.nt = nt;
          m.nr = std::max(4, nt) + int(rng() % (b.nr_max - std::max(4, nt) + 1));
          m.mod = mod;
          m.k = k;
          out.push_back({b, m});
        }
  return out;
}

// A priori LLRs of 0, given or left empty, give the release LLRs in every mode
void test_apriori_zero() {
  std::mt19937_64 rng(131);
  int vectors = 0;
  for (const auto &[b, mode] : every_mode(rng)) {
    for (int t = 0; t < 40; t++) {
      const RandomVector v = random_vector(rng, b, mode);
      const std::vector<int8_t> zero(v.m.llrs_per_vector(), 0);
      const auto release = soft(b, v.m, v.qr, v.list);
      check(soft(b, v.m, v.qr, v.list, zero) == release, "a priori 0: LLRs equal the release soft output");
      check(soft(b, v.m, v.qr, v.list, {}) == release, "a priori empty: LLRs equal the release soft output");
      check(detect(b, v.m, v.qr, v.y, zero) == release, "a priori 0: detect equals the release soft output");

      SoftTrace tr;
      soft(b, v.m, v.qr, v.list, zero, &tr);
      std::vector<int> in_list;
      for (int n = 0; n < int(v.list.size()); n++)
        if (v.list[n].valid) in_list.push_back(n);
      check(tr.order == in_list, "a priori 0: the re-sort keeps the list order");
      vectors++;
    }
  }
  std::printf("a priori 0: %d vectors in every mode of both builds\n", vectors);
}

// -128 is read as -127, in every mode
void test_apriori_minus128() {
  std::mt19937_64 rng(141);
  int swapped = 0;
  for (const auto &[b, mode] : every_mode(rng)) {
    for (int t = 0; t < 20; t++) {
      const RandomVector v = random_vector(rng, b, mode);
      std::vector<int8_t> la = random_apriori(rng, v.m.llrs_per_vector());
      for (auto &x : la)
        if (rng() % 3 == 0) x = -127;
      std::vector<int8_t> lb = la;
      for (auto &x : lb)
        if (x == -127) {
          x = -128;
          swapped++;
        }
      check(soft(b, v.m, v.qr, v.list, la) == soft(b, v.m, v.qr, v.list, lb),
            "a priori -128 gives the LLRs of -127");
    }
  }
  std::printf("a priori -128: %d LLRs replaced\n", swapped);
  check(swapped > 1000, "a priori -128: enough values replaced");

  const Build b = Build::full();
  const RandomVector v = random_vector(rng, b, Mode{});
  bool thrown = false;
  try {
    soft(b, v.m, v.qr, v.list, std::vector<int8_t>(v.m.llrs_per_vector() + 1, 0));
  } catch (const std::invalid_argument &) {
    thrown = true;
  }
  check(thrown, "a priori: a wrong LLR count is refused");
}

// Nt 2, QPSK, K 16 keeps all 16 hypotheses, so the extrinsic LLRs must equal
// exhaustive max-log with a priori LLRs in the same integer arithmetic
void test_apriori_exhaustive() {
  std::mt19937_64 rng(151);
  const Build b = Build::full();
  const int trials = 20000;
  int saturated = 0, moved = 0, tied = 0, big_d = 0;
  for (int t = 0; t < trials; t++) {
    Mode mode;
    mode.nr = 2 + int(rng() % 15);
    mode.nt = 2;
    mode.mod = 0;
    mode.k = 16;
    const RandomVector v = random_vector(rng, b, mode);
    const auto la = random_apriori(rng, 4);
    SoftTrace tr;
    const auto llr = soft(b, v.m, v.qr, v.list, la, &tr);
    const auto z = rotate(b, v.qr, v.y);

    // every hypothesis, bits in output order
    int64_t metric[16], dterm[16], pterm[16], post[16];
    int bit[16][4];
    int64_t best = kMetricSat + 1;
    for (int code = 0; code < 16; code++) {
      int s[4];
      for (int l = 0; l < 4; l++) s[l] = ((code >> l) & 1) ? 1 : -1;
      int64_t acc_metric = 0;
      for (int row = 3; row >= 0; row--) {
        int64_t acc = z[row];
        for (int j = row + 1; j < 4; j++) acc -= v.qr.u[row][j] * s[j];
        const int64_t e = std::clamp<int64_t>(acc, -131071, 131071) - s[row] * v.qr.u[row][row];
        acc_metric = std::min(acc_metric + std::min(rnd(e * e, 6), kMetricSat), kMetricSat);
      }
      metric[code] = acc_metric;
      best = std::min(best, acc_metric);
      for (int k = 0; k < 2; k++)
        for (int dim = 0; dim < 2; dim++) bit[code][v.qr.perm[k] * 2 + dim] = s[2 * k + dim] > 0;
    }
    for (int code = 0; code < 16; code++) {
      dterm[code] = std::min<int64_t>(rnd((metric[code] - best) * int64_t(v.qr.scale_m), v.qr.scale_s), 8191);
      big_d += dterm[code] == 8191;
      pterm[code] = 0;
      for (int j = 0; j < 4; j++) {
        const int a = la[j] == -128 ? -127 : la[j];
        pterm[code] += bit[code][j] ? std::max(a, 0) : std::max(-a, 0);
      }
      post[code] = dterm[code] + pterm[code];
    }

    for (int j = 0; j < 4; j++) {
      int64_t min1 = INT64_MAX, min0 = INT64_MAX;
      for (int code = 0; code < 16; code++) {
        if (bit[code][j])
          min1 = std::min(min1, post[code]);
        else
          min0 = std::min(min0, post[code]);
      }
      const int a = la[j] == -128 ? -127 : la[j];
      const int64_t ext = min1 - min0 - a;
      saturated += ext > 127 || ext < -127;
      const int expect = int(std::clamp<int64_t>(ext, -127, 127));
      check(llr[j] == expect, "a priori exhaustive: LLR " + std::to_string(j) + " got " + std::to_string(llr[j]) +
                                  " expected " + std::to_string(expect));
    }

    // the model's internal terms and its order against the same hypotheses
    std::vector<int> code_of(16, -1);
    for (int n = 0; n < 16; n++) {
      int code = 0;
      for (int l = 0; l < 4; l++) code |= (v.list[n].sym[l] > 0) << l;
      code_of[n] = code;
      check(tr.d[n] == dterm[code] && tr.p[n] == pterm[code] && tr.post[n] == post[code],
            "a priori exhaustive: D, p and m of every entry");
    }
    bool order_ok = int(tr.order.size()) == 16;
    for (int n = 1; order_ok && n < 16; n++) {
      const int64_t prev = post[code_of[tr.order[n - 1]]], cur = post[code_of[tr.order[n]]];
      order_ok = prev < cur || (prev == cur && tr.order[n - 1] < tr.order[n]);
      tied += prev == cur;
    }
    check(order_ok, "a priori exhaustive: order ascending in (m, list rank)");
    moved += order_ok && tr.order[0] != 0;
  }
  std::printf("a priori exhaustive: %d vectors, %d decisions moved by the a priori LLRs, %d tied neighbours, "
              "%d saturated D, %d saturated LLRs\n",
              trials, moved, tied, big_d, saturated);
  check(moved > 1000 && tied > 1000 && big_d > 1000 && saturated > 1000,
        "a priori exhaustive: moved decisions, ties and both saturations exercised");
}

// Hand-made lists with equal a posteriori metrics and bits without a counter-hypothesis
void test_apriori_ties() {
  const Build b = Build::full();
  Mode m;
  m.nr = 2;
  m.nt = 2;
  m.mod = 0;
  m.k = 4;
  m.clamp = 100;
  QrResult qr;
  qr.perm = {0, 1};
  qr.scale_m = 1;
  qr.scale_s = 0;
  qr.clamp = m.clamp;

  // entries 0 to 3 carry bits 0000, 1000, 0100 and 0010 (output order)
  auto make_list = [&](std::vector<int64_t> metrics) {
    std::vector<Survivor> list(b.k_max);
    for (auto &s : list) s.sym.assign(b.levels(), 0);
    for (int n = 0; n < 4; n++) {
      list[n].valid = true;
      list[n].metric = metrics[n];
      for (int l = 0; l < 4; l++) list[n].sym[l] = (n > 0 && l == n - 1) ? 1 : -1;
    }
    return list;
  };
  struct Case {
    std::vector<int64_t> metrics;
    std::vector<int8_t> apriori;
    std::vector<int> order;
    std::vector<int8_t> llr;
    const char *what;
  };
  const Case cases[] = {
      {{0, 10, 30, 30}, {-10, 0, 0, -60}, {0, 1, 2, 3}, {10, 30, 30, 100}, "tie of the decision keeps entry 0"},
      {{0, 10, 30, 30}, {-11, 0, 0, 0}, {1, 0, 2, 3}, {10, 31, 31, 100}, "smaller m moves ahead"},
      {{0, 0, 0, 0}, {0, 0, 0, 0}, {0, 1, 2, 3}, {0, 0, 0, 100}, "equal metrics keep the list order"},
      {{0, 10, 30, 30}, {0, 30, -20, 0}, {0, 1, 3, 2}, {10, 30, 30, 100}, "equal m behind the decision"},
      {{0, 10, 30, 30}, {0, 0, 0, -128}, {0, 1, 2, 3}, {10, 30, 30, 100}, "no counter-hypothesis gives CLAMP"},
  };
  for (const Case &c : cases) {
    SoftTrace tr;
    const auto llr = soft(b, m, qr, make_list(c.metrics), c.apriori, &tr);
    check(tr.order == c.order, std::string("a priori ties: order, ") + c.what);
    check(llr == c.llr, std::string("a priori ties: LLRs, ") + c.what);
  }
}

// Floating-point model: a priori 0 gives its release LLRs, and Nt 2, QPSK, K 16
// equals exhaustive max-log with a priori LLRs
void test_double_apriori() {
  std::mt19937_64 rng(161);
  const Build b = Build::full();
  double worst = 0;
  for (const auto &[bb, mode] : every_mode(rng)) {
    if (bb.nt_max != b.nt_max) continue;
    for (int t = 0; t < 20; t++) {
      Mode m = mode;
      const auto hq = random_h(rng, m.nr, m.nt);
      std::vector<std::vector<cd>> h(m.nr, std::vector<cd>(m.nt));
      for (int i = 0; i < m.nr; i++)
        for (int j = 0; j < m.nt; j++) h[i][j] = cd(double(hq[i][j].re), double(hq[i][j].im)) / 2048.0;
      const uint32_t nv = nv_for_snr(double(rng() % 300) / 10.0);
      std::vector<int> si, sq;
      const auto y = transmit(rng, b, m, hq, nv, si, sq);
      std::vector<cd> yd(m.nr);
      for (int i = 0; i < m.nr; i++) yd[i] = cd(double(y[i].re), double(y[i].im)) / 2048.0;
      const auto qd = jmd_double::sorted_qr(m, h, std::ldexp(double(nv), -22));
      const auto list = jmd_double::search(m, qd, jmd_double::rotate(m, qd, yd));
      const auto release = jmd_double::soft(m, qd, list);
      check(jmd_double::soft(m, qd, list, std::vector<double>(m.llrs_per_vector(), 0.0)) == release &&
                jmd_double::soft(m, qd, list, {}) == release,
            "double a priori 0: LLRs equal the release soft output");
    }
  }

  for (int t = 0; t < 5000; t++) {
    Mode m;
    m.nr = 2 + int(rng() % 15);
    m.nt = 2;
    m.mod = 0;
    m.k = 16;
    std::vector<std::vector<cd>> h(m.nr, std::vector<cd>(2));
    std::normal_distribution<double> g(0.0, std::sqrt(0.5));
    for (auto &row : h)
      for (auto &x : row) x = cd(g(rng), g(rng));
    const double nv = std::pow(10.0, -double(rng() % 300) / 100.0);
    std::vector<cd> y(m.nr);
    for (auto &x : y) x = cd(g(rng), g(rng)) * 2.0;
    std::vector<double> la(4);
    for (auto &x : la) x = double(int(rng() % 2001) - 1000) / 100.0;
    const auto qd = jmd_double::sorted_qr(m, h, nv);
    const auto z = jmd_double::rotate(m, qd, y);
    const auto llr = jmd_double::detect(m, qd, y, la);

    double post[16];
    int bit[16][4];
    double best = INFINITY;
    double dist[16];
    for (int code = 0; code < 16; code++) {
      int s[4];
      for (int l = 0; l < 4; l++) s[l] = ((code >> l) & 1) ? 1 : -1;
      double d = 0;
      for (int row = 0; row < 4; row++) {
        double e = z[row];
        for (int j = row; j < 4; j++) e -= qd.u[row][j] * s[j];
        d += e * e;
      }
      dist[code] = d;
      best = std::min(best, d);
      for (int k = 0; k < 2; k++)
        for (int dim = 0; dim < 2; dim++) bit[code][qd.perm[k] * 2 + dim] = s[2 * k + dim] > 0;
    }
    for (int code = 0; code < 16; code++) {
      post[code] = (dist[code] - best) / nv;
      for (int j = 0; j < 4; j++) post[code] += bit[code][j] ? std::max(la[j], 0.0) : std::max(-la[j], 0.0);
    }
    for (int j = 0; j < 4; j++) {
      double min1 = INFINITY, min0 = INFINITY;
      for (int code = 0; code < 16; code++) {
        if (bit[code][j])
          min1 = std::min(min1, post[code]);
        else
          min0 = std::min(min0, post[code]);
      }
      const double expect = min1 - min0 - la[j];
      worst = std::max(worst, std::fabs(llr[j] - expect) / (1.0 + std::fabs(expect)));
    }
  }
  std::printf("double a priori exhaustive: worst relative error %.3g\n", worst);
  check(worst < 1e-9, "double a priori: extrinsic LLRs equal exhaustive max-log");
}

}  // namespace

int main() {
  test_rsq();
  test_qr_reconstruct();
  test_exhaustive();
  test_level_step();
  test_saturation();
  test_deficient();
  test_clean();
  test_llr_scale();
  test_rotate();
  test_qr_edges();
  test_u_layout();
  test_double();
  test_apriori_zero();
  test_apriori_minus128();
  test_apriori_exhaustive();
  test_apriori_ties();
  test_double_apriori();
  std::printf("%d checks, %d failures\n", checks, failures);
  if (failures) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
