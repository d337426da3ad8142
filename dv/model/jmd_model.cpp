// Bit-exact transaction-level model of the detector datapath
#include "jmd_model.h"

#include <algorithm>
#include <array>
#include <cassert>
#include <stdexcept>

namespace jmd {

namespace {

constexpr int kSampleLimit = 32768;
constexpr uint64_t kNormLimit = uint64_t(1) << 40;
constexpr uint64_t kRankMin = 64;
constexpr int kQrAW = 18;
constexpr int kQrRW = 20;
constexpr int kQW = 16;
constexpr int kZW = 20;
constexpr int kRW = 18;
constexpr int kBW = 18;
constexpr int kMetricW = 22;
constexpr int kMetricShift = 6;
constexpr int kSigmaW = 17;
constexpr int kLlrMax = 127;
constexpr int64_t kPostDMax = 8191;
constexpr int64_t kAmp[3] = {46341, 20724, 10112};

int64_t rnd(int64_t x, int s) {
  if (s < 0) throw std::logic_error("RND with a negative shift");
  if (s == 0) return x;
  return (x + (int64_t(1) << (s - 1))) >> s;
}

int64_t sat(int64_t x, int w) {
  const int64_t lim = (int64_t(1) << (w - 1)) - 1;
  return std::clamp(x, -lim, lim);
}

int64_t satu(int64_t x, int w) {
  const int64_t lim = (int64_t(1) << w) - 1;
  return std::clamp(x, int64_t(0), lim);
}

// Round half up with exact integers: the largest y with (2y - 1)^2 (2i + 129) <= 2^39
std::array<uint32_t, 192> make_table() {
  std::array<uint32_t, 192> table{};
  for (int i = 0; i < 192; i++) {
    const uint64_t den = 2 * uint64_t(i) + 129;
    uint64_t y = 1;
    while ((2 * (y + 1) - 1) * (2 * (y + 1) - 1) * den <= (uint64_t(1) << 39)) y++;
    table[i] = uint32_t(y);
  }
  return table;
}

const std::array<uint32_t, 192> &rsq_table() {
  static const std::array<uint32_t, 192> table = make_table();
  return table;
}

void check_mode(const Build &b, const Mode &m) {
  if (m.nr < 1 || m.nr > b.nr_max || m.nt < 1 || m.nt > b.nt_max || m.nt > m.nr)
    throw std::invalid_argument("jmd model: Nr or Nt out of range");
  if (m.mod < 0 || m.mod > 2) throw std::invalid_argument("jmd model: bad modulation");
  if ((m.k != 4 && m.k != 8 && m.k != 16) || m.k > b.k_max)
    throw std::invalid_argument("jmd model: bad K");
  if (m.llr_scale < 0 || m.llr_scale > 255 || m.clamp < 0 || m.clamp > 127)
    throw std::invalid_argument("jmd model: bad LLR scale or clamp");
}

struct Child {
  int64_t metric;
  int parent;
  int rank;
  int sym;
};

}  // namespace

Rsq rsq(uint64_t x) {
  if (x < 1 || x >= kNormLimit) throw std::invalid_argument("RSQ argument out of range");

  int sh = 0;
  while ((x << (sh + 2)) < kNormLimit) sh += 2;
  const int64_t f = int64_t((x << sh) >> 24);

  const int64_t y0 = rsq_table()[(f >> 8) - 64];
  const int64_t t = (y0 * y0) >> 14;
  const int64_t u = (f * t) >> 16;
  const int64_t v = 3 * (int64_t(1) << 14) - u;
  const int64_t y1 = std::min<int64_t>((y0 * v) >> 15, 65535);
  if (y1 < 0) throw std::logic_error("RSQ Newton step went negative");

  Rsq out;
  out.sh = sh;
  out.f = uint32_t(f);
  out.y1 = uint32_t(y1);
  return out;
}

QrResult sorted_qr(const Build &b, const Mode &m, const std::vector<std::vector<Cplx>> &h,
                   uint32_t nv) {
  return sorted_qr(b, m, h, nv, nullptr);
}

QrResult sorted_qr(const Build &b, const Mode &m, const std::vector<std::vector<Cplx>> &h,
                   uint32_t nv, QrTrace *trace) {
  check_mode(b, m);
  const int nr = m.nr;
  const int nt = m.nt;
  const int rows = nr + nt;
  if (int(h.size()) < nr) throw std::invalid_argument("sorted_qr: H has too few rows");

  QrResult res;
  res.qh.assign(b.nt_max, std::vector<Cplx>(b.nr_max));
  res.r.assign(b.nt_max, std::vector<Cplx>(b.nt_max));
  res.u.assign(b.levels(), std::vector<int64_t>(b.levels(), 0));
  res.perm.resize(nt);
  res.clamp = m.clamp;

  // sigma and LLR scale
  const Rsq rv = rsq(std::max<uint32_t>(nv, 1));
  res.sigma = uint32_t(satu(rnd(int64_t(nv) * rv.y1, 34 - rv.sh / 2), kSigmaW));
  res.scale_m = uint32_t(((uint64_t(rv.y1) * rv.y1) >> 14) * uint64_t(m.llr_scale));
  res.scale_s = 52 - rv.sh;

  // working matrix [H; sigma I]
  std::vector<std::vector<Cplx>> a(rows, std::vector<Cplx>(nt));
  for (int i = 0; i < nr; i++) {
    if (int(h[i].size()) < nt) throw std::invalid_argument("sorted_qr: H has too few columns");
    for (int j = 0; j < nt; j++) {
      const Cplx v = h[i][j];
      if (v.re < -kSampleLimit || v.re >= kSampleLimit || v.im < -kSampleLimit ||
          v.im >= kSampleLimit)
        throw std::invalid_argument("sorted_qr: H component beyond 16 bits");
      a[i][j] = v;
    }
  }
  for (int j = 0; j < nt; j++) a[nr + j][j].re = res.sigma;

  std::vector<int> p(nt);
  for (int j = 0; j < nt; j++) p[j] = j;
  std::vector<std::vector<Cplx>> r(nt, std::vector<Cplx>(nt));
  std::vector<std::vector<Cplx>> q(rows, std::vector<Cplx>(nt));
  std::vector<uint64_t> norm_sel(nt, 0);
  std::vector<bool> deficient(nt, false);

  for (int k = 0; k < nt; k++) {
    // column norms and minimum-norm selection
    std::vector<uint64_t> n(nt, 0);
    for (int j = k; j < nt; j++) {
      uint64_t acc = 0;
      for (int i = 0; i < rows; i++)
        acc += uint64_t(a[i][j].re * a[i][j].re) + uint64_t(a[i][j].im * a[i][j].im);
      n[j] = acc;
    }
    int sel = k;
    for (int j = k + 1; j < nt; j++)
      if (n[j] < n[sel]) sel = j;
    if (sel != k) {
      for (int i = 0; i < rows; i++) std::swap(a[i][k], a[i][sel]);
      std::swap(p[k], p[sel]);
      std::swap(n[k], n[sel]);
      for (int i = 0; i < k; i++) std::swap(r[i][k], r[i][sel]);
    }
    norm_sel[k] = n[k];

    // deficient column
    if (n[k] < kRankMin) {
      deficient[k] = true;
      continue;
    }

    // normalization
    if (n[k] >= kNormLimit) throw std::logic_error("sorted_qr: column norm beyond 40 bits");
    const Rsq rs = rsq(n[k]);
    r[k][k].re = sat(rnd(int64_t(rs.f) * rs.y1, 10 + rs.sh / 2), kQrRW);
    for (int i = 0; i < rows; i++) {
      q[i][k].re = sat(rnd(a[i][k].re * rs.y1, 20 - rs.sh / 2), kQW);
      q[i][k].im = sat(rnd(a[i][k].im * rs.y1, 20 - rs.sh / 2), kQW);
    }

    // projection and update of the remaining columns
    for (int j = k + 1; j < nt; j++) {
      int64_t acc_re = 0;
      int64_t acc_im = 0;
      for (int i = 0; i < rows; i++) {
        acc_re += q[i][k].re * a[i][j].re + q[i][k].im * a[i][j].im;
        acc_im += q[i][k].re * a[i][j].im - q[i][k].im * a[i][j].re;
      }
      r[k][j].re = sat(rnd(acc_re, 14), kQrRW);
      r[k][j].im = sat(rnd(acc_im, 14), kQrRW);
      for (int i = 0; i < rows; i++) {
        const int64_t pr = q[i][k].re * r[k][j].re - q[i][k].im * r[k][j].im;
        const int64_t pi = q[i][k].re * r[k][j].im + q[i][k].im * r[k][j].re;
        a[i][j].re = sat(a[i][j].re - rnd(pr, 14), kQrAW);
        a[i][j].im = sat(a[i][j].im - rnd(pi, 14), kQrAW);
      }
    }
  }

  // stored formats
  for (int k = 0; k < nt; k++) {
    res.perm[k] = p[k];
    for (int i = 0; i < nr; i++) res.qh[k][i] = Cplx{q[i][k].re, -q[i][k].im};
    for (int l = 0; l < nt; l++) res.r[k][l] = r[k][l];
  }

  // R' and the real-valued U
  const int64_t amp = kAmp[m.mod];
  for (int k = 0; k < nt; k++) {
    for (int l = k; l < nt; l++) {
      const int64_t re = sat(rnd(r[k][l].re * amp, 16), kRW);
      const int64_t im = sat(rnd(r[k][l].im * amp, 16), kRW);
      res.u[2 * k][2 * l] = re;
      res.u[2 * k][2 * l + 1] = -im;
      if (l > k) res.u[2 * k + 1][2 * l] = im;
      res.u[2 * k + 1][2 * l + 1] = re;
    }
  }

  if (trace) {
    trace->q = q;
    trace->norm = norm_sel;
    trace->deficient = deficient;
  }
  return res;
}

std::vector<int64_t> rotate(const Build &b, const QrResult &qr, const std::vector<Cplx> &y) {
  std::vector<int64_t> z(b.levels(), 0);
  const int feeds = std::min<int>(b.nr_max, int(y.size()));
  for (int k = 0; k < b.nt_max; k++) {
    int64_t acc_re = 0;
    int64_t acc_im = 0;
    for (int i = 0; i < feeds; i++) {
      const Cplx &c = qr.qh[k][i];
      acc_re += c.re * y[i].re - c.im * y[i].im;
      acc_im += c.re * y[i].im + c.im * y[i].re;
    }
    z[2 * k] = sat(rnd(acc_re, 14), kZW);
    z[2 * k + 1] = sat(rnd(acc_im, 14), kZW);
  }
  return z;
}

int gray_of(int s, int pam) {
  const int i = (s + pam - 1) / 2;
  return i ^ (i >> 1);
}

std::vector<Survivor> root_list(const Build &b) {
  std::vector<Survivor> list(b.k_max);
  for (auto &s : list) s.sym.assign(b.levels(), 0);
  list[0].valid = true;
  return list;
}

std::vector<Survivor> level_step(const Build &b, const Mode &m, int row,
                                 const std::vector<int64_t> &z, const std::vector<int64_t> &urow,
                                 const std::vector<Survivor> &parents) {
  check_mode(b, m);
  const int levels = b.levels();
  if (row < 0 || row >= levels || int(z.size()) < levels || int(urow.size()) < levels)
    throw std::invalid_argument("level_step: bad row or vector size");
  const int pam = m.pam();
  const int children = std::min(m.k, pam);
  const int64_t rd = urow[row];

  std::vector<Child> cand;
  for (int par = 0; par < int(parents.size()); par++) {
    const Survivor &ps = parents[par];
    if (!ps.valid) continue;

    // interference cancellation
    int64_t acc = z[row];
    for (int j = row + 1; j < levels; j++) acc -= urow[j] * ps.sym[j];
    const int64_t bres = sat(acc, kBW);

    const std::vector<int> order = child_order(bres, rd, pam, children);
    for (int rank = 0; rank < int(order.size()); rank++) {
      const int s = order[rank];
      const int64_t e = bres - s * rd;
      const int64_t inc = satu(rnd(e * e, kMetricShift), kMetricW);
      cand.push_back(Child{satu(ps.metric + inc, kMetricW), par, rank, s});
    }
  }

  std::sort(cand.begin(), cand.end(), [](const Child &x, const Child &y) {
    if (x.metric != y.metric) return x.metric < y.metric;
    if (x.parent != y.parent) return x.parent < y.parent;
    return x.rank < y.rank;
  });

  std::vector<Survivor> out(b.k_max);
  for (auto &s : out) s.sym.assign(levels, 0);
  const int keep = std::min<int>(m.k, int(cand.size()));
  for (int n = 0; n < keep; n++) {
    out[n].valid = true;
    out[n].metric = cand[n].metric;
    out[n].sym = parents[cand[n].parent].sym;
    out[n].sym.resize(levels, 0);
    out[n].sym[row] = cand[n].sym;
  }
  return out;
}

std::vector<Survivor> search(const Build &b, const Mode &m, const QrResult &qr,
                             const std::vector<int64_t> &z) {
  std::vector<Survivor> list = root_list(b);
  for (int row = 2 * m.nt - 1; row >= 0; row--) list = level_step(b, m, row, z, qr.u[row], list);
  return list;
}

std::vector<int8_t> soft(const Build &b, const Mode &m, const QrResult &qr,
                         const std::vector<Survivor> &list) {
  check_mode(b, m);
  if (list.empty() || !list[0].valid) throw std::invalid_argument("soft: no decision survivor");
  const int pam = m.pam();
  const int bits = m.bits_per_dim();
  const Survivor &dec = list[0];
  std::vector<int8_t> llr(m.llrs_per_vector(), 0);

  for (int k = 0; k < m.nt; k++) {
    const int user = qr.perm[k];
    for (int dim = 0; dim < 2; dim++) {
      const int level = 2 * k + dim;
      const int g0 = gray_of(dec.sym[level], pam);
      for (int t = 0; t < bits; t++) {
        const int pos = bits - 1 - t;
        const int bit0 = (g0 >> pos) & 1;

        // counter-hypothesis
        const Survivor *counter = nullptr;
        for (const Survivor &s : list) {
          if (!s.valid) continue;
          if (((gray_of(s.sym[level], pam) >> pos) & 1) != bit0) {
            counter = &s;
            break;
          }
        }

        int64_t mag = qr.clamp;
        if (counter) {
          const int64_t diff = counter->metric - dec.metric;
          mag = std::min<int64_t>(rnd(diff * int64_t(qr.scale_m), qr.scale_s), kLlrMax);
        }
        llr[user * 2 * bits + dim * bits + t] = int8_t(bit0 ? -mag : mag);
      }
    }
  }
  return llr;
}

std::vector<int8_t> soft(const Build &b, const Mode &m, const QrResult &qr,
                         const std::vector<Survivor> &list, const std::vector<int8_t> &apriori) {
  return soft(b, m, qr, list, apriori, nullptr);
}

std::vector<int8_t> soft(const Build &b, const Mode &m, const QrResult &qr,
                         const std::vector<Survivor> &list, const std::vector<int8_t> &apriori,
                         SoftTrace *trace) {
  check_mode(b, m);
  if (list.empty() || !list[0].valid) throw std::invalid_argument("soft: no decision survivor");
  const int pam = m.pam();
  const int bits = m.bits_per_dim();
  const int count = m.llrs_per_vector();
  if (!apriori.empty() && int(apriori.size()) != count)
    throw std::invalid_argument("soft: a priori LLR count differs from the mode's");

  // a priori LLRs, -128 read as -127
  std::vector<int64_t> la(count, 0);
  for (int j = 0; j < int(apriori.size()); j++) la[j] = std::max<int64_t>(apriori[j], -kLlrMax);

  // bits of every valid entry in output order
  std::vector<int> entries;
  std::vector<std::vector<int>> entry_bits;
  for (int i = 0; i < int(list.size()); i++) {
    if (!list[i].valid) continue;
    std::vector<int> v(count, 0);
    for (int k = 0; k < m.nt; k++) {
      const int user = qr.perm[k];
      for (int dim = 0; dim < 2; dim++) {
        const int g = gray_of(list[i].sym[2 * k + dim], pam);
        for (int t = 0; t < bits; t++)
          v[user * 2 * bits + dim * bits + t] = (g >> (bits - 1 - t)) & 1;
      }
    }
    entries.push_back(i);
    entry_bits.push_back(v);
  }

  // a posteriori metrics
  const int n = int(entries.size());
  std::vector<int64_t> chan(n, 0);
  std::vector<int64_t> pen(n, 0);
  std::vector<int64_t> post(n, 0);
  for (int e = 0; e < n; e++) {
    const int64_t diff = list[entries[e]].metric - list[0].metric;
    chan[e] = std::min<int64_t>(rnd(diff * int64_t(qr.scale_m), qr.scale_s), kPostDMax);
    for (int j = 0; j < count; j++)
      pen[e] += entry_bits[e][j] ? std::max<int64_t>(la[j], 0) : std::max<int64_t>(-la[j], 0);
    post[e] = chan[e] + pen[e];
  }

  // re-sort by (m_i, list rank)
  std::vector<int> order(n);
  for (int e = 0; e < n; e++) order[e] = e;
  std::stable_sort(order.begin(), order.end(), [&](int x, int y) { return post[x] < post[y]; });

  if (trace) {
    trace->d.assign(list.size(), 0);
    trace->p.assign(list.size(), 0);
    trace->post.assign(list.size(), 0);
    trace->order.clear();
    for (int e = 0; e < n; e++) {
      trace->d[entries[e]] = chan[e];
      trace->p[entries[e]] = pen[e];
      trace->post[entries[e]] = post[e];
    }
    for (int e : order) trace->order.push_back(entries[e]);
  }

  std::vector<int8_t> llr(count, 0);
  const int dec = order[0];
  for (int j = 0; j < count; j++) {
    const int bit0 = entry_bits[dec][j];
    int64_t out = bit0 ? -qr.clamp : qr.clamp;
    for (int e : order) {
      if (entry_bits[e][j] != bit0) {
        const int64_t ld = bit0 ? post[dec] - post[e] : post[e] - post[dec];
        out = sat(ld - la[j], 8);
        break;
      }
    }
    llr[j] = int8_t(out);
  }
  return llr;
}

std::vector<int8_t> detect(const Build &b, const Mode &m, const QrResult &qr,
                           const std::vector<Cplx> &y) {
  const std::vector<int64_t> z = rotate(b, qr, y);
  return soft(b, m, qr, search(b, m, qr, z));
}

std::vector<int8_t> detect(const Build &b, const Mode &m, const QrResult &qr,
                           const std::vector<Cplx> &y, const std::vector<int8_t> &apriori) {
  const std::vector<int64_t> z = rotate(b, qr, y);
  return soft(b, m, qr, search(b, m, qr, z), apriori);
}

}  // namespace jmd
