// Channel generators shared by the accuracy sweep and the model tool
#pragma once
#include <cmath>
#include <complex>
#include <random>
#include <vector>

namespace jmd_channel {

using cd = std::complex<double>;
using Matrix = std::vector<std::vector<cd>>;

enum class Kind { iid, coupled, rank };

constexpr double kFeedRho = 0.7;
constexpr double kUserRho = 0.5;

// Lower Cholesky factor of the exponential correlation matrix rho^|i-j|
inline std::vector<std::vector<double>> exp_corr_factor(int n, double rho) {
  std::vector<std::vector<double>> c(n, std::vector<double>(n, 0.0)), l = c;
  for (int i = 0; i < n; i++)
    for (int j = 0; j < n; j++) c[i][j] = std::pow(rho, std::abs(i - j));
  for (int i = 0; i < n; i++) {
    for (int j = 0; j <= i; j++) {
      double s = c[i][j];
      for (int t = 0; t < j; t++) s -= l[i][t] * l[j][t];
      l[i][j] = i == j ? std::sqrt(s) : s / l[j][j];
    }
  }
  return l;
}

inline Matrix gaussian(std::mt19937_64 &rng, int rows, int cols) {
  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5));
  Matrix g(rows, std::vector<cd>(cols));
  for (auto &row : g)
    for (auto &e : row) e = cd(gauss(rng), gauss(rng));
  return g;
}

// Unit average energy per entry; rank draws H = A B / sqrt(r) with inner size r
inline Matrix draw(std::mt19937_64 &rng, Kind kind, int nr, int nt, int rank = 1) {
  if (kind == Kind::iid) return gaussian(rng, nr, nt);

  if (kind == Kind::rank) {
    const Matrix a = gaussian(rng, nr, rank);
    const Matrix b = gaussian(rng, rank, nt);
    Matrix h(nr, std::vector<cd>(nt));
    for (int i = 0; i < nr; i++)
      for (int j = 0; j < nt; j++) {
        cd acc = 0;
        for (int t = 0; t < rank; t++) acc += a[i][t] * b[t][j];
        h[i][j] = acc / std::sqrt(double(rank));
      }
    return h;
  }

  // Kronecker model H = L_feed G L_user^T
  const auto feed_l = exp_corr_factor(nr, kFeedRho);
  const auto user_l = exp_corr_factor(nt, kUserRho);
  const Matrix g = gaussian(rng, nr, nt);
  Matrix h(nr, std::vector<cd>(nt));
  for (int i = 0; i < nr; i++)
    for (int j = 0; j < nt; j++) {
      cd acc = 0;
      for (int a = 0; a <= i; a++)
        for (int c = 0; c <= j; c++) acc += feed_l[i][a] * g[a][c] * user_l[j][c];
      h[i][j] = acc;
    }
  return h;
}

}  // namespace jmd_channel
