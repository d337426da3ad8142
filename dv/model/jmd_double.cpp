// Floating-point model of the detector algorithm
#include "jmd_double.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace jmd_double {

namespace {

const double kAmp[3] = {1.0 / std::sqrt(2.0), 1.0 / std::sqrt(10.0), 1.0 / std::sqrt(42.0)};

struct Child {
  double metric;
  int parent;
  int rank;
  int sym;
};

}  // namespace

Qr sorted_qr(const jmd::Mode &m, const std::vector<std::vector<cd>> &h, double nv) {
  const int nr = m.nr;
  const int nt = m.nt;
  const int rows = nr + nt;
  if (int(h.size()) < nr) throw std::invalid_argument("sorted_qr: H has too few rows");

  // working matrix [H; sigma I]
  std::vector<std::vector<cd>> a(rows, std::vector<cd>(nt));
  for (int i = 0; i < nr; i++)
    for (int j = 0; j < nt; j++) a[i][j] = h[i][j];
  const double sigma = std::sqrt(std::max(nv, 0.0));
  for (int j = 0; j < nt; j++) a[nr + j][j] = sigma;

  Qr qr;
  qr.nv = nv;
  qr.perm.resize(nt);
  for (int j = 0; j < nt; j++) qr.perm[j] = j;
  qr.r.assign(nt, std::vector<cd>(nt));
  qr.deficient.assign(nt, false);
  std::vector<std::vector<cd>> q(rows, std::vector<cd>(nt));

  // modified Gram-Schmidt with minimum-norm selection
  for (int k = 0; k < nt; k++) {
    std::vector<double> n(nt, 0.0);
    for (int j = k; j < nt; j++)
      for (int i = 0; i < rows; i++) n[j] += std::norm(a[i][j]);
    int sel = k;
    for (int j = k + 1; j < nt; j++)
      if (n[j] < n[sel]) sel = j;
    if (sel != k) {
      for (int i = 0; i < rows; i++) std::swap(a[i][k], a[i][sel]);
      std::swap(qr.perm[k], qr.perm[sel]);
      std::swap(n[k], n[sel]);
      for (int i = 0; i < k; i++) std::swap(qr.r[i][k], qr.r[i][sel]);
    }
    if (n[k] < kRankMin) {
      qr.deficient[k] = true;
      continue;
    }

    const double len = std::sqrt(n[k]);
    qr.r[k][k] = len;
    for (int i = 0; i < rows; i++) q[i][k] = a[i][k] / len;
    for (int j = k + 1; j < nt; j++) {
      cd acc = 0;
      for (int i = 0; i < rows; i++) acc += std::conj(q[i][k]) * a[i][j];
      qr.r[k][j] = acc;
      for (int i = 0; i < rows; i++) a[i][j] -= q[i][k] * acc;
    }
  }

  qr.qh.assign(nt, std::vector<cd>(nr));
  for (int k = 0; k < nt; k++)
    for (int i = 0; i < nr; i++) qr.qh[k][i] = std::conj(q[i][k]);

  // real-valued R'
  qr.u.assign(2 * nt, std::vector<double>(2 * nt, 0.0));
  for (int k = 0; k < nt; k++) {
    for (int l = k; l < nt; l++) {
      const cd v = qr.r[k][l] * kAmp[m.mod];
      qr.u[2 * k][2 * l] = v.real();
      qr.u[2 * k][2 * l + 1] = -v.imag();
      if (l > k) qr.u[2 * k + 1][2 * l] = v.imag();
      qr.u[2 * k + 1][2 * l + 1] = v.real();
    }
  }
  return qr;
}

std::vector<double> rotate(const jmd::Mode &m, const Qr &qr, const std::vector<cd> &y) {
  std::vector<double> z(2 * m.nt, 0.0);
  for (int k = 0; k < m.nt; k++) {
    cd acc = 0;
    for (int i = 0; i < m.nr; i++) acc += qr.qh[k][i] * y[i];
    z[2 * k] = acc.real();
    z[2 * k + 1] = acc.imag();
  }
  return z;
}

std::vector<Survivor> level_step(const jmd::Mode &m, int row, const std::vector<double> &z,
                                 const std::vector<double> &urow,
                                 const std::vector<Survivor> &parents) {
  const int levels = 2 * m.nt;
  const int pam = m.pam();
  const int children = std::min(m.k, pam);
  const double rd = urow[row];

  std::vector<Child> cand;
  for (int par = 0; par < int(parents.size()); par++) {
    const Survivor &ps = parents[par];
    if (!ps.valid) continue;

    double b = z[row];
    for (int j = row + 1; j < levels; j++) b -= urow[j] * ps.sym[j];

    const std::vector<int> order = jmd::child_order(b, rd, pam, children);
    for (int rank = 0; rank < int(order.size()); rank++) {
      const double e = b - order[rank] * rd;
      cand.push_back(Child{ps.metric + e * e, par, rank, order[rank]});
    }
  }

  std::sort(cand.begin(), cand.end(), [](const Child &x, const Child &y) {
    if (x.metric != y.metric) return x.metric < y.metric;
    if (x.parent != y.parent) return x.parent < y.parent;
    return x.rank < y.rank;
  });

  std::vector<Survivor> out(m.k);
  for (auto &s : out) s.sym.assign(levels, 0);
  for (int n = 0; n < std::min<int>(m.k, int(cand.size())); n++) {
    out[n].valid = true;
    out[n].metric = cand[n].metric;
    out[n].sym = parents[cand[n].parent].sym;
    out[n].sym[row] = cand[n].sym;
  }
  return out;
}

std::vector<Survivor> search(const jmd::Mode &m, const Qr &qr, const std::vector<double> &z) {
  std::vector<Survivor> list(1);
  list[0].valid = true;
  list[0].sym.assign(2 * m.nt, 0);
  for (int row = 2 * m.nt - 1; row >= 0; row--) list = level_step(m, row, z, qr.u[row], list);
  return list;
}

std::vector<double> soft(const jmd::Mode &m, const Qr &qr, const std::vector<Survivor> &list) {
  const int pam = m.pam();
  const int bits = m.bits_per_dim();
  const Survivor &dec = list.at(0);
  const double clamp_nats = m.llr_scale > 0 ? m.clamp * 16.0 / m.llr_scale : 0.0;
  std::vector<double> llr(m.llrs_per_vector(), 0.0);

  for (int k = 0; k < m.nt; k++) {
    for (int dim = 0; dim < 2; dim++) {
      const int level = 2 * k + dim;
      const int g0 = jmd::gray_of(dec.sym[level], pam);
      for (int t = 0; t < bits; t++) {
        const int pos = bits - 1 - t;
        const int bit0 = (g0 >> pos) & 1;
        double mag = clamp_nats;
        for (const Survivor &s : list) {
          if (s.valid && ((jmd::gray_of(s.sym[level], pam) >> pos) & 1) != bit0) {
            mag = (s.metric - dec.metric) / qr.nv;
            break;
          }
        }
        llr[qr.perm[k] * 2 * bits + dim * bits + t] = bit0 ? -mag : mag;
      }
    }
  }
  return llr;
}

std::vector<double> soft(const jmd::Mode &m, const Qr &qr, const std::vector<Survivor> &list,
                         const std::vector<double> &apriori) {
  const int pam = m.pam();
  const int bits = m.bits_per_dim();
  const int count = m.llrs_per_vector();
  if (!apriori.empty() && int(apriori.size()) != count)
    throw std::invalid_argument("soft: a priori LLR count differs from the mode's");
  std::vector<double> la(count, 0.0);
  if (!apriori.empty()) la = apriori;
  const double clamp_nats = m.llr_scale > 0 ? m.clamp * 16.0 / m.llr_scale : 0.0;

  // bits of every valid entry in output order
  std::vector<int> entries;
  std::vector<std::vector<int>> entry_bits;
  for (int i = 0; i < int(list.size()); i++) {
    if (!list[i].valid) continue;
    std::vector<int> v(count, 0);
    for (int k = 0; k < m.nt; k++) {
      for (int dim = 0; dim < 2; dim++) {
        const int g = jmd::gray_of(list[i].sym[2 * k + dim], pam);
        for (int t = 0; t < bits; t++)
          v[qr.perm[k] * 2 * bits + dim * bits + t] = (g >> (bits - 1 - t)) & 1;
      }
    }
    entries.push_back(i);
    entry_bits.push_back(v);
  }
  if (entries.empty() || entries[0] != 0) throw std::invalid_argument("soft: no decision survivor");

  // a posteriori metrics
  const int n = int(entries.size());
  std::vector<double> post(n, 0.0);
  for (int e = 0; e < n; e++) {
    double metric = (list[entries[e]].metric - list[0].metric) / qr.nv;
    for (int j = 0; j < count; j++)
      metric += entry_bits[e][j] ? std::max(la[j], 0.0) : std::max(-la[j], 0.0);
    post[e] = metric;
  }

  std::vector<int> order(n);
  for (int e = 0; e < n; e++) order[e] = e;
  std::stable_sort(order.begin(), order.end(), [&](int x, int y) { return post[x] < post[y]; });

  std::vector<double> llr(count, 0.0);
  const int dec = order[0];
  for (int j = 0; j < count; j++) {
    const int bit0 = entry_bits[dec][j];
    double out = bit0 ? -clamp_nats : clamp_nats;
    for (int e : order) {
      if (entry_bits[e][j] != bit0) {
        out = (bit0 ? post[dec] - post[e] : post[e] - post[dec]) - la[j];
        break;
      }
    }
    llr[j] = out;
  }
  return llr;
}

std::vector<double> detect(const jmd::Mode &m, const Qr &qr, const std::vector<cd> &y) {
  return soft(m, qr, search(m, qr, rotate(m, qr, y)));
}

std::vector<double> detect(const jmd::Mode &m, const Qr &qr, const std::vector<cd> &y,
                           const std::vector<double> &apriori) {
  return soft(m, qr, search(m, qr, rotate(m, qr, y)), apriori);
}

}  // namespace jmd_double
