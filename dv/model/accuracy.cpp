// Symbol error rate of the bit-exact model against the floating-point model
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

}  // namespace

int main(int argc, char **argv) {
  Settings settings;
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
      settings.threads = std::clamp(int(value()), 1, 2);
    else if (arg == "--min-errors")
      settings.min_errors = long(value());
    else if (arg == "--start")
      settings.start_db = value();
    else {
      std::fprintf(stderr, "usage: accuracy [--threads 1|2] [--min-errors N] [--start dB]\n");
      return 2;
    }
  }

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
