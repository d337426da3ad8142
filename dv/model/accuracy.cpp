// Symbol error rate and extrinsic information of the bit-exact model against the floating-point model
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "jmd_channel.h"
#include "jmd_double.h"
#include "jmd_model.h"

using cd = std::complex<double>;

namespace {

enum class Channel { iid, coupled };

struct Settings {
  int threads = 2;
  long min_errors = 5000;
  long max_vectors = 400000;
  int chunk = 500;
  int per_channel = 1;
  double start_db = 10.0;
  double step_db = 0.5;
  double target_ser = 1e-2;
  double max_gap_db = 0.2;
};

struct Counts {
  long vectors = 0;
  long symbols = 0;
  long err_fixed = 0;
  long err_double = 0;
  long differ = 0;
  long clipped = 0;
  void add(const Counts &o) {
    vectors += o.vectors;
    symbols += o.symbols;
    err_fixed += o.err_fixed;
    err_double += o.err_double;
    differ += o.differ;
    clipped += o.clipped;
  }
};

constexpr int kNr = 16;
constexpr int kNt = 8;
constexpr int kChunksPerRound = 2;
constexpr long kMinErrorsNearTarget = 200;

uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

int64_t quantize(double v, long &clipped) {
  const int64_t q = std::llround(v * 2048.0);
  if (q < -32768 || q > 32767) {
    clipped++;
    return std::clamp<int64_t>(q, -32768, 32767);
  }
  return q;
}

// One chunk of vectors at one SNR, seeded by (channel, SNR step, chunk)
Counts run_chunk(const Settings &settings, Channel channel, int snr_step, long chunk_index) {
  static const double amp = 1.0 / std::sqrt(42.0);

  const jmd::Build b = jmd::Build::full();
  jmd::Mode m;
  m.nr = kNr;
  m.nt = kNt;
  m.mod = 2;
  m.k = 16;
  const int pam = m.pam();

  const double snr_db = settings.start_db + settings.step_db * snr_step;
  const double nv = std::pow(10.0, -snr_db / 10.0);
  const uint32_t nv_fixed = uint32_t(std::llround(std::ldexp(nv, 22)));

  std::mt19937_64 rng(mix(mix(uint64_t(channel == Channel::iid ? 1 : 2)) ^ mix(uint64_t(snr_step) << 20) ^
                          mix(uint64_t(chunk_index) << 40)));
  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5));
  std::uniform_int_distribution<int> pick(0, pam - 1);

  Counts counts;
  std::vector<std::vector<cd>> h(kNr, std::vector<cd>(kNt));
  std::vector<std::vector<jmd::Cplx>> hq(kNr, std::vector<jmd::Cplx>(kNt));
  jmd::QrResult qr_fixed;
  jmd_double::Qr qr_double;

  for (int v = 0; v < settings.chunk; v++) {
    // new channel every per_channel vectors
    if (v % settings.per_channel == 0) {
      h = jmd_channel::draw(rng, channel == Channel::iid ? jmd_channel::Kind::iid : jmd_channel::Kind::coupled, kNr,
                            kNt);
      for (int i = 0; i < kNr; i++)
        for (int j = 0; j < kNt; j++)
          hq[i][j] = jmd::Cplx{quantize(h[i][j].real(), counts.clipped), quantize(h[i][j].imag(), counts.clipped)};
      qr_fixed = jmd::sorted_qr(b, m, hq, nv_fixed);
      qr_double = jmd_double::sorted_qr(m, h, nv);
    }

    // transmit
    std::vector<int> si(kNt), sq(kNt);
    for (int j = 0; j < kNt; j++) {
      si[j] = 2 * pick(rng) - (pam - 1);
      sq[j] = 2 * pick(rng) - (pam - 1);
    }
    std::vector<cd> y(kNr);
    std::vector<jmd::Cplx> yq(b.nr_max);
    const double sd = std::sqrt(nv);
    for (int i = 0; i < kNr; i++) {
      cd acc = 0;
      for (int j = 0; j < kNt; j++) acc += h[i][j] * cd(si[j], sq[j]) * amp;
      y[i] = acc + sd * cd(gauss(rng), gauss(rng));
      yq[i] = jmd::Cplx{quantize(y[i].real(), counts.clipped), quantize(y[i].imag(), counts.clipped)};
    }

    // detect with both models
    const auto list_fixed = jmd::search(b, m, qr_fixed, jmd::rotate(b, qr_fixed, yq));
    const auto list_double =
        jmd_double::search(m, qr_double, jmd_double::rotate(m, qr_double, y));
    for (int k = 0; k < kNt; k++) {
      const int uf = qr_fixed.perm[k];
      if (list_fixed[0].sym[2 * k] != si[uf] || list_fixed[0].sym[2 * k + 1] != sq[uf]) counts.err_fixed++;
      const int ud = qr_double.perm[k];
      if (list_double[0].sym[2 * k] != si[ud] || list_double[0].sym[2 * k + 1] != sq[ud]) counts.err_double++;
    }
    std::vector<int> dec_fixed(2 * kNt), dec_double(2 * kNt);
    for (int k = 0; k < kNt; k++) {
      for (int dim = 0; dim < 2; dim++) {
        dec_fixed[2 * qr_fixed.perm[k] + dim] = list_fixed[0].sym[2 * k + dim];
        dec_double[2 * qr_double.perm[k] + dim] = list_double[0].sym[2 * k + dim];
      }
    }
    for (int j = 0; j < kNt; j++)
      counts.differ += dec_fixed[2 * j] != dec_double[2 * j] || dec_fixed[2 * j + 1] != dec_double[2 * j + 1];
    counts.vectors++;
    counts.symbols += kNt;
  }
  return counts;
}

// Chunks go in rounds of two whatever the thread count, so the result does not depend on it
Counts run_point(const Settings &settings, Channel channel, int snr_step) {
  Counts total;
  long chunk_index = 0;
  while (std::min(total.err_fixed, total.err_double) < settings.min_errors && total.vectors < settings.max_vectors) {
    std::vector<Counts> part(kChunksPerRound);
    auto work = [&](int first, int step) {
      for (int c = first; c < kChunksPerRound; c += step)
        part[c] = run_chunk(settings, channel, snr_step, chunk_index + c);
    };
    std::vector<std::thread> pool;
    for (int t = 1; t < settings.threads; t++) pool.emplace_back(work, t, settings.threads);
    work(0, settings.threads);
    for (auto &th : pool) th.join();
    for (auto &p : part) total.add(p);
    chunk_index += kChunksPerRound;
  }
  return total;
}

// SNR where the SER crosses the target, linear in log10(SER); NaN when the points around it are too thin
double crossing(const std::vector<double> &snr, const std::vector<double> &ser, const std::vector<long> &errors,
                double target) {
  for (size_t n = 0; n + 1 < snr.size(); n++) {
    if (ser[n] >= target && ser[n + 1] < target && ser[n + 1] > 0) {
      if (errors[n] < kMinErrorsNearTarget || errors[n + 1] < kMinErrorsNearTarget) return NAN;
      const double a = std::log10(ser[n]), c = std::log10(ser[n + 1]);
      return snr[n] + (snr[n + 1] - snr[n]) * (a - std::log10(target)) / (a - c);
    }
  }
  return NAN;
}

// Extrinsic mutual information with Gaussian a priori LLRs

constexpr int kApriori = 3;
constexpr double kAprioriMi[kApriori] = {0.0, 0.5, 0.9};

struct MiSettings {
  int threads = 2;
  long vectors = 100000;
  int chunk = 500;
  int llr_scale = 64;
  int clamp = 127;
  double snr_iid_db = 11.14;
  double snr_coupled_db = 13.80;
  double max_gap = 0.02;
};

struct MiCounts {
  long vectors = 0;
  long bits = 0;
  long clipped = 0;
  long err_fixed = 0;
  long err_double = 0;
  double info_a_double[kApriori] = {};
  double info_a_fixed[kApriori] = {};
  double info_e_double[kApriori] = {};
  double info_e_fixed[kApriori] = {};
  double gap_sq[kApriori] = {};  // per-vector gap, squared, for its spread
  void add(const MiCounts &o) {
    vectors += o.vectors;
    bits += o.bits;
    clipped += o.clipped;
    err_fixed += o.err_fixed;
    err_double += o.err_double;
    for (int a = 0; a < kApriori; a++) {
      info_a_double[a] += o.info_a_double[a];
      info_a_fixed[a] += o.info_a_fixed[a];
      info_e_double[a] += o.info_e_double[a];
      info_e_fixed[a] += o.info_e_fixed[a];
      gap_sq[a] += o.gap_sq[a];
    }
  }
};

// 1 - log2(1 + exp(-x L)) for an LLR in nats, x = +1 when the sent bit is 0
double bit_info(double llr, int bit) {
  const double v = bit ? -llr : llr;
  const double penalty = v > 0 ? std::log1p(std::exp(-v)) : -v + std::log1p(std::exp(v));
  return 1.0 - penalty / std::log(2.0);
}

// J(sigma) by quadrature over L ~ N(sigma^2 / 2, sigma^2)
double j_function(double sigma) {
  if (sigma <= 0) return 0.0;
  const double mean = sigma * sigma / 2;
  const int steps = 4000;
  const double lo = mean - 12 * sigma, width = 24 * sigma / steps;
  double sum = 0;
  for (int n = 0; n <= steps; n++) {
    const double l = lo + n * width;
    const double pdf = std::exp(-(l - mean) * (l - mean) / (2 * sigma * sigma)) / (sigma * std::sqrt(2 * M_PI));
    sum += (n == 0 || n == steps ? 0.5 : 1.0) * pdf * bit_info(l, 0);
  }
  return sum * width;
}

double j_inverse(double info) {
  if (info <= 0) return 0.0;
  double lo = 0, hi = 40;
  for (int n = 0; n < 100; n++) {
    const double mid = (lo + hi) / 2;
    (j_function(mid) < info ? lo : hi) = mid;
  }
  return (lo + hi) / 2;
}

MiCounts run_mi_chunk(const MiSettings &settings, Channel channel, long chunk_index, const double *sigma_a) {
  static const double amp = 1.0 / std::sqrt(42.0);

  const jmd::Build b = jmd::Build::full();
  jmd::Mode m;
  m.nr = kNr;
  m.nt = kNt;
  m.mod = 2;
  m.k = 16;
  m.llr_scale = settings.llr_scale;
  m.clamp = settings.clamp;
  const int pam = m.pam();
  const int bits = m.bits_per_dim();
  const int count = m.llrs_per_vector();
  const double unit = m.llr_scale / 16.0;

  const double snr_db = channel == Channel::iid ? settings.snr_iid_db : settings.snr_coupled_db;
  const double nv = std::pow(10.0, -snr_db / 10.0);
  const uint32_t nv_fixed = uint32_t(std::llround(std::ldexp(nv, 22)));

  std::mt19937_64 rng(mix(mix(uint64_t(channel == Channel::iid ? 3 : 4)) ^ mix(uint64_t(chunk_index) << 40)));
  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5));
  std::normal_distribution<double> unit_gauss(0.0, 1.0);
  std::uniform_int_distribution<int> pick(0, pam - 1);

  MiCounts counts;
  std::vector<std::vector<jmd::Cplx>> hq(kNr, std::vector<jmd::Cplx>(kNt));
  for (int v = 0; v < settings.chunk; v++) {
    // channel and transmission
    const auto h = jmd_channel::draw(rng, channel == Channel::iid ? jmd_channel::Kind::iid : jmd_channel::Kind::coupled,
                                     kNr, kNt);
    for (int i = 0; i < kNr; i++)
      for (int j = 0; j < kNt; j++)
        hq[i][j] = jmd::Cplx{quantize(h[i][j].real(), counts.clipped), quantize(h[i][j].imag(), counts.clipped)};
    const jmd::QrResult qr_fixed = jmd::sorted_qr(b, m, hq, nv_fixed);
    const jmd_double::Qr qr_double = jmd_double::sorted_qr(m, h, nv);

    std::vector<int> si(kNt), sq(kNt);
    for (int j = 0; j < kNt; j++) {
      si[j] = 2 * pick(rng) - (pam - 1);
      sq[j] = 2 * pick(rng) - (pam - 1);
    }
    std::vector<cd> y(kNr);
    std::vector<jmd::Cplx> yq(b.nr_max);
    const double sd = std::sqrt(nv);
    for (int i = 0; i < kNr; i++) {
      cd acc = 0;
      for (int j = 0; j < kNt; j++) acc += h[i][j] * cd(si[j], sq[j]) * amp;
      y[i] = acc + sd * cd(gauss(rng), gauss(rng));
      yq[i] = jmd::Cplx{quantize(y[i].real(), counts.clipped), quantize(y[i].imag(), counts.clipped)};
    }

    // sent bits in output order
    std::vector<int> sent(count);
    for (int u = 0; u < kNt; u++)
      for (int dim = 0; dim < 2; dim++) {
        const int g = jmd::gray_of(dim ? sq[u] : si[u], pam);
        for (int t = 0; t < bits; t++) sent[u * 2 * bits + dim * bits + t] = (g >> (bits - 1 - t)) & 1;
      }

    // the lists do not depend on the a priori LLRs
    const auto list_fixed = jmd::search(b, m, qr_fixed, jmd::rotate(b, qr_fixed, yq));
    const auto list_double = jmd_double::search(m, qr_double, jmd_double::rotate(m, qr_double, y));
    for (int k = 0; k < kNt; k++) {
      const int uf = qr_fixed.perm[k];
      counts.err_fixed += list_fixed[0].sym[2 * k] != si[uf] || list_fixed[0].sym[2 * k + 1] != sq[uf];
      const int ud = qr_double.perm[k];
      counts.err_double += list_double[0].sym[2 * k] != si[ud] || list_double[0].sym[2 * k + 1] != sq[ud];
    }

    for (int a = 0; a < kApriori; a++) {
      std::vector<double> apr_double(count);
      std::vector<int8_t> apr_fixed(count);
      for (int j = 0; j < count; j++) {
        const double l = (sent[j] ? -1.0 : 1.0) * sigma_a[a] * sigma_a[a] / 2 + sigma_a[a] * unit_gauss(rng);
        apr_double[j] = l;
        apr_fixed[j] = int8_t(std::clamp<long>(std::lround(l * unit), -128, 127));
      }
      const auto ext_double = jmd_double::soft(m, qr_double, list_double, apr_double);
      const auto ext_fixed = jmd::soft(b, m, qr_fixed, list_fixed, apr_fixed);

      double gap = 0;
      for (int j = 0; j < count; j++) {
        counts.info_a_double[a] += bit_info(apr_double[j], sent[j]);
        counts.info_a_fixed[a] += bit_info(std::max(int(apr_fixed[j]), -127) / unit, sent[j]);
        const double info_double = bit_info(ext_double[j], sent[j]);
        const double info_fixed = bit_info(ext_fixed[j] / unit, sent[j]);
        counts.info_e_double[a] += info_double;
        counts.info_e_fixed[a] += info_fixed;
        gap += info_fixed - info_double;
      }
      counts.gap_sq[a] += (gap / count) * (gap / count);
    }
    counts.vectors++;
    counts.bits += count;
  }
  return counts;
}

MiCounts run_mi(const MiSettings &settings, Channel channel, const double *sigma_a) {
  const long chunks = (settings.vectors + settings.chunk - 1) / settings.chunk;
  std::vector<MiCounts> part(chunks);
  auto work = [&](long first, int step) {
    for (long c = first; c < chunks; c += step) part[c] = run_mi_chunk(settings, channel, c, sigma_a);
  };
  std::vector<std::thread> pool;
  for (int t = 1; t < settings.threads; t++) pool.emplace_back(work, t, settings.threads);
  work(0, settings.threads);
  for (auto &th : pool) th.join();
  MiCounts total;
  for (auto &p : part) total.add(p);
  return total;
}

int main_apriori(const MiSettings &settings) {
  double sigma_a[kApriori];
  for (int a = 0; a < kApriori; a++) sigma_a[a] = j_inverse(kAprioriMi[a]);

  std::printf("Nr %d, Nt %d, 64QAM, K 16, LLR_SCALE %d, CLAMP %d, %ld vectors per channel\n", kNr, kNt,
              settings.llr_scale, settings.clamp, settings.vectors);
  bool ok = true;
  for (Channel channel : {Channel::iid, Channel::coupled}) {
    const double snr = channel == Channel::iid ? settings.snr_iid_db : settings.snr_coupled_db;
    std::printf("\n%s at %.2f dB\n%6s %8s %10s %10s %10s %10s %8s %8s\n",
                channel == Channel::iid ? "iid Rayleigh" : "coupled beams", snr, "I_A", "sigma_A", "I_A double",
                "I_A fixed", "I_E double", "I_E fixed", "gap", "2 s.e.");
    const MiCounts c = run_mi(settings, channel, sigma_a);
    const double n = double(c.bits);
    for (int a = 0; a < kApriori; a++) {
      const double gap = (c.info_e_fixed[a] - c.info_e_double[a]) / n;
      const double spread = std::sqrt(std::max(0.0, c.gap_sq[a] / double(c.vectors) - gap * gap) / double(c.vectors));
      const bool pass = std::isfinite(gap) && std::fabs(gap) <= settings.max_gap;
      std::printf("%6.2f %8.4f %10.4f %10.4f %10.4f %10.4f %+9.5f %8.5f %s\n", kAprioriMi[a], sigma_a[a],
                  c.info_a_double[a] / n, c.info_a_fixed[a] / n, c.info_e_double[a] / n, c.info_e_fixed[a] / n, gap,
                  2 * spread, pass ? "PASS" : "FAIL");
      ok &= pass;
    }
    // the operating point must still be the sweep's SER 1e-2
    const double symbols = double(c.vectors) * kNt;
    const double ser_fixed = double(c.err_fixed) / symbols, ser_double = double(c.err_double) / symbols;
    const bool at_point = ser_fixed >= 0.8e-2 && ser_fixed <= 1.25e-2;
    std::printf("SER %.3e (fixed), %.3e (double), clipped samples %ld: %s\n", ser_fixed, ser_double, c.clipped,
                at_point && c.clipped == 0 ? "PASS" : "FAIL");
    ok &= at_point && c.clipped == 0;
  }
  std::printf("\n%s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}

}  // namespace

int main(int argc, char **argv) {
  Settings settings;
  MiSettings mi;
  bool apriori = false;
  for (int n = 1; n < argc; n++) {
    const std::string arg = argv[n];
    auto value = [&]() -> double {
      if (n + 1 >= argc) {
        std::fprintf(stderr, "missing value for %s\n", arg.c_str());
        std::exit(2);
      }
      return std::atof(argv[++n]);
    };
    if (arg == "--threads")
      mi.threads = settings.threads = std::clamp(int(value()), 1, 2);
    else if (arg == "--min-errors")
      settings.min_errors = long(value());
    else if (arg == "--start")
      settings.start_db = value();
    else if (arg == "--apriori")
      apriori = true;
    else if (arg == "--vectors")
      mi.vectors = std::max(1L, long(value()));
    else if (arg == "--llr-scale")
      mi.llr_scale = std::clamp(int(value()), 1, 255);
    else if (arg == "--clamp")
      mi.clamp = std::clamp(int(value()), 0, 127);
    else if (arg == "--snr-iid")
      mi.snr_iid_db = value();
    else if (arg == "--snr-coupled")
      mi.snr_coupled_db = value();
    else {
      std::fprintf(stderr,
                   "usage: accuracy [--threads 1|2] [--min-errors N] [--start dB]\n"
                   "       accuracy --apriori [--threads 1|2] [--vectors N] [--llr-scale S] [--clamp C]\n"
                   "                [--snr-iid dB] [--snr-coupled dB]\n");
      return 2;
    }
  }
  if (apriori) return main_apriori(mi);

  std::printf("Nr %d, Nt %d, 64QAM, K 16, SNR = 1/nv per stream and feed, %d vectors per channel\n",
              kNr, kNt, settings.per_channel);
  bool ok = true;
  for (Channel channel : {Channel::iid, Channel::coupled}) {
    char name[80];
    if (channel == Channel::iid)
      std::snprintf(name, sizeof name, "iid Rayleigh");
    else
      std::snprintf(name, sizeof name, "coupled beams (rho %.1f feeds, %.1f users)", jmd_channel::kFeedRho,
                    jmd_channel::kUserRho);
    std::printf("\n%s\n%8s %9s %11s %8s %11s %8s %8s\n", name, "SNR dB", "vectors", "SER fixed", "errors",
                "SER double", "errors", "differ");
    std::vector<double> snr, ser_fixed, ser_double;
    std::vector<long> errors_fixed, errors_double;
    long clipped = 0;
    for (int step = 0; step < 80; step++) {
      const Counts c = run_point(settings, channel, step);
      const double s = settings.start_db + settings.step_db * step;
      snr.push_back(s);
      ser_fixed.push_back(double(c.err_fixed) / double(c.symbols));
      ser_double.push_back(double(c.err_double) / double(c.symbols));
      errors_fixed.push_back(c.err_fixed);
      errors_double.push_back(c.err_double);
      clipped += c.clipped;
      std::printf("%8.1f %9ld %11.4e %8ld %11.4e %8ld %8ld\n", s, c.vectors, ser_fixed.back(), c.err_fixed,
                  ser_double.back(), c.err_double, c.differ);
      std::fflush(stdout);
      if (step == 0 && (ser_fixed[0] < settings.target_ser || ser_double[0] < settings.target_ser)) {
        std::printf("start SNR is already below the target SER\n");
        return 2;
      }
      if (ser_fixed.back() < settings.target_ser && ser_double.back() < settings.target_ser) break;
    }
    const double at_fixed = crossing(snr, ser_fixed, errors_fixed, settings.target_ser);
    const double at_double = crossing(snr, ser_double, errors_double, settings.target_ser);
    const double gap = at_fixed - at_double;
    const bool pass = std::isfinite(gap) && gap <= settings.max_gap_db && clipped == 0;
    std::printf("SER %.0e at %.3f dB (fixed), %.3f dB (double), gap %.3f dB, clipped samples %ld: %s\n",
                settings.target_ser, at_fixed, at_double, gap, clipped, pass ? "PASS" : "FAIL");
    ok &= pass;
  }
  std::printf("\n%s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
