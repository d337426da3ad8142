// Floating-point model of the detector algorithm, without quantization
#pragma once
#include <complex>
#include <vector>

#include "jmd_model.h"

namespace jmd_double {

using cd = std::complex<double>;

// H and y in linear units (1.0 is 2048 LSB), nv in linear units of power
struct Qr {
  std::vector<std::vector<cd>> qh;      // [k][i], nt x nr
  std::vector<std::vector<cd>> r;       // [k][l], nt x nt, before amplitude scaling
  std::vector<std::vector<double>> u;   // [row][col], 2 nt x 2 nt, real R'
  std::vector<int> perm;                // perm[k] = user of sorted stream k
  std::vector<bool> deficient;
  double nv = 0;
};

struct Survivor {
  bool valid = false;
  double metric = 0;
  std::vector<int> sym;  // per real level, 2 nt entries
};

// A column whose remaining squared norm is below this is treated as zero (64 LSB of 2^-22)
constexpr double kRankMin = 64.0 / 4194304.0;

Qr sorted_qr(const jmd::Mode &m, const std::vector<std::vector<cd>> &h, double nv);

std::vector<double> rotate(const jmd::Mode &m, const Qr &qr, const std::vector<cd> &y);

std::vector<Survivor> level_step(const jmd::Mode &m, int row, const std::vector<double> &z,
                                 const std::vector<double> &urow,
                                 const std::vector<Survivor> &parents);

std::vector<Survivor> search(const jmd::Mode &m, const Qr &qr, const std::vector<double> &z);

// Max-log LLRs in nats, user order; a bit without a counter-hypothesis gets CLAMP / LLR_SCALE
std::vector<double> soft(const jmd::Mode &m, const Qr &qr, const std::vector<Survivor> &list);

// Extrinsic LLRs in nats with a priori LLRs in nats, same order; empty means all zero
std::vector<double> soft(const jmd::Mode &m, const Qr &qr, const std::vector<Survivor> &list,
                         const std::vector<double> &apriori);

std::vector<double> detect(const jmd::Mode &m, const Qr &qr, const std::vector<cd> &y);

std::vector<double> detect(const jmd::Mode &m, const Qr &qr, const std::vector<cd> &y,
                           const std::vector<double> &apriori);

}  // namespace jmd_double
