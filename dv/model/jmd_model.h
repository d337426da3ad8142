// Bit-exact transaction-level model of the detector datapath
#pragma once
#include <cstdint>
#include <vector>

namespace jmd {

struct Build {
  int num_ctx = 16;
  int nr_max = 16;
  int nt_max = 8;
  int k_max = 16;
  int levels() const { return 2 * nt_max; }
  static Build full() { return Build{}; }
  static Build reduced() { return Build{4, 8, 4, 8}; }
};

// mod: 0 QPSK, 1 16QAM, 2 64QAM; k: 4, 8 or 16 (the value, not the code)
struct Mode {
  int nr = 4;
  int nt = 2;
  int mod = 0;
  int k = 4;
  int llr_scale = 16;
  int clamp = 127;
  int pam() const { return 2 << mod; }
  int bits_per_dim() const { return mod + 1; }
  int llrs_per_vector() const { return nt * 2 * bits_per_dim(); }
};

struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
};

struct Rsq {
  int sh = 0;
  uint32_t f = 0;
  uint32_t y1 = 0;
};

Rsq rsq(uint64_t x);

// Results of the sorted QR in their stored formats, zero padded to the build
struct QrResult {
  std::vector<std::vector<Cplx>> qh;    // [k][i], nt_max x nr_max, 16-bit components
  std::vector<std::vector<Cplx>> r;     // [k][l], complex R before scaling, 20-bit
  std::vector<std::vector<int64_t>> u;  // [row][col], levels x levels, real R'
  std::vector<int> perm;                // perm[k] = user of sorted stream k (size nt)
  uint32_t sigma = 0;
  uint32_t scale_m = 0;
  int scale_s = 0;
  int clamp = 127;
};

struct Survivor {
  bool valid = false;
  int64_t metric = 0;
  std::vector<int> sym;  // per real level, size levels(), odd integers or 0
};

// H[i][j]: feed i, stream j (nr x nt); nv: noise variance, LSB 2^-22
QrResult sorted_qr(const Build &b, const Mode &m, const std::vector<std::vector<Cplx>> &h,
                   uint32_t nv);

// Internal QR state kept for the self tests
struct QrTrace {
  std::vector<std::vector<Cplx>> q;  // [row][k], all nr + nt rows of A
  std::vector<uint64_t> norm;        // n_k of the selected column at step k
  std::vector<bool> deficient;       // per sorted stream
};

QrResult sorted_qr(const Build &b, const Mode &m, const std::vector<std::vector<Cplx>> &h,
                   uint32_t nv, QrTrace *trace);

// y: nr_max feeds; returns levels() real z values (zero above 2 nt)
std::vector<int64_t> rotate(const Build &b, const QrResult &qr, const std::vector<Cplx> &y);

// The root list: k_max entries, entry 0 valid with metric 0
std::vector<Survivor> root_list(const Build &b);

// Gray code of an odd PAM symbol s in -(pam - 1) to pam - 1
int gray_of(int s, int pam);

// Children of a real level in Schnorr-Euchner order, at most `children` of
// them: the symbol the threshold count picks for the residual b, then its
// neighbours in turn, starting on b's side. Both models call it, b and r_d
// being fixed point in one and double in the other.
template <typename T>
std::vector<int> child_order(T b, T rd, int pam, int children) {
  int count = 0;
  for (int t = -(pam / 2 - 1); t <= pam / 2 - 1; t++)
    if (b >= 2 * t * rd) count++;
  const int c0 = 2 * count - (pam - 1);
  const int dir = (b >= c0 * rd) ? 1 : -1;

  std::vector<int> order{c0};
  for (int d = 1; int(order.size()) < children && d < pam; d++) {
    for (int side : {dir, -dir}) {
      const int s = c0 + 2 * d * side;
      if (s >= -(pam - 1) && s <= pam - 1 && int(order.size()) < children) order.push_back(s);
    }
  }
  return order;
}

// One level step for real row `row`; parents and result have k_max entries.
// urow is row `row` of QrResult::u, so urow[row] is r_d. Invalid entries carry
// metric 0 and zero symbols here, and only their valid flag is defined.
std::vector<Survivor> level_step(const Build &b, const Mode &m, int row,
                                 const std::vector<int64_t> &z, const std::vector<int64_t> &urow,
                                 const std::vector<Survivor> &parents);

std::vector<Survivor> search(const Build &b, const Mode &m, const QrResult &qr,
                             const std::vector<int64_t> &z);

// LLRs of one vector in stream order (nt * 2 * bits_per_dim values)
std::vector<int8_t> soft(const Build &b, const Mode &m, const QrResult &qr,
                         const std::vector<Survivor> &list);

// Extrinsic LLRs with a priori LLRs in the same order and units. An empty
// apriori vector stands for all zero, which gives the LLRs of the overload above.
std::vector<int8_t> soft(const Build &b, const Mode &m, const QrResult &qr,
                         const std::vector<Survivor> &list, const std::vector<int8_t> &apriori);

// Internal soft-output state, indexed by list entry (0 for invalid entries)
struct SoftTrace {
  std::vector<int64_t> d;     // D_i, saturated channel term
  std::vector<int64_t> p;     // p_i, a priori penalty
  std::vector<int64_t> post;  // m_i = D_i + p_i
  std::vector<int> order;     // valid list entries in the re-sorted order
};

std::vector<int8_t> soft(const Build &b, const Mode &m, const QrResult &qr,
                         const std::vector<Survivor> &list, const std::vector<int8_t> &apriori,
                         SoftTrace *trace);

std::vector<int8_t> detect(const Build &b, const Mode &m, const QrResult &qr,
                           const std::vector<Cplx> &y);

std::vector<int8_t> detect(const Build &b, const Mode &m, const QrResult &qr,
                           const std::vector<Cplx> &y, const std::vector<int8_t> &apriori);

}  // namespace jmd
