// Prints the model's sorted QR of a seeded random channel as JSON
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "jmd_channel.h"
#include "jmd_model.h"

namespace {

int usage() {
  std::fprintf(stderr,
               "usage: jmd_modeltool [--seed N] [--nr N] [--nt N] [--mod 0|1|2] [--snr dB | --nv LSB]\n"
               "                     [--channel iid|coupled|rank] [--rank R]\n");
  return 2;
}

int64_t quantize(double v) {
  const int64_t q = std::llround(v * 2048.0);
  return q < -32768 ? -32768 : (q > 32767 ? 32767 : q);
}

void print_cplx_matrix(const char *name, const std::vector<std::vector<jmd::Cplx>> &mat, int rows, int cols,
                       bool last) {
  std::printf("  \"%s\": [", name);
  for (int r = 0; r < rows; r++) {
    std::printf("%s\n    [", r ? "," : "");
    for (int c = 0; c < cols; c++)
      std::printf("%s[%lld, %lld]", c ? ", " : "", (long long)mat[r][c].re, (long long)mat[r][c].im);
    std::printf("]");
  }
  std::printf("\n  ]%s\n", last ? "" : ",");
}

}  // namespace

int main(int argc, char **argv) {
  uint64_t seed = 1;
  jmd::Mode m;
  m.nr = 16;
  m.nt = 8;
  m.mod = 2;
  m.k = 16;
  double snr_db = 20.0;
  long long nv_lsb = -1;
  int rank = 1;
  std::string channel = "iid";

  for (int n = 1; n < argc; n++) {
    const std::string arg = argv[n];
    if (n + 1 >= argc) return usage();
    const char *val = argv[++n];
    if (arg == "--seed")
      seed = std::strtoull(val, nullptr, 0);
    else if (arg == "--nr")
      m.nr = std::atoi(val);
    else if (arg == "--nt")
      m.nt = std::atoi(val);
    else if (arg == "--mod")
      m.mod = std::atoi(val);
    else if (arg == "--snr")
      snr_db = std::atof(val);
    else if (arg == "--nv")
      nv_lsb = std::atoll(val);
    else if (arg == "--channel")
      channel = val;
    else if (arg == "--rank")
      rank = std::atoi(val);
    else
      return usage();
  }

  jmd_channel::Kind kind;
  if (channel == "iid")
    kind = jmd_channel::Kind::iid;
  else if (channel == "coupled")
    kind = jmd_channel::Kind::coupled;
  else if (channel == "rank")
    kind = jmd_channel::Kind::rank;
  else
    return usage();

  const jmd::Build b = jmd::Build::full();
  if (m.nr < 1 || m.nr > b.nr_max || m.nt < 1 || m.nt > b.nt_max || m.nt > m.nr || rank < 1) return usage();
  const uint32_t nv = nv_lsb >= 0 ? uint32_t(nv_lsb)
                                  : uint32_t(std::llround(std::ldexp(std::pow(10.0, -snr_db / 10.0), 22)));

  std::mt19937_64 rng(seed);
  const auto hd = jmd_channel::draw(rng, kind, m.nr, m.nt, rank);
  std::vector<std::vector<jmd::Cplx>> h(m.nr, std::vector<jmd::Cplx>(m.nt));
  for (int i = 0; i < m.nr; i++)
    for (int j = 0; j < m.nt; j++) h[i][j] = jmd::Cplx{quantize(hd[i][j].real()), quantize(hd[i][j].imag())};

  jmd::QrTrace trace;
  const jmd::QrResult qr = jmd::sorted_qr(b, m, h, nv, &trace);

  std::printf("{\n  \"seed\": %llu,\n  \"channel\": \"%s\",\n  \"nr\": %d,\n  \"nt\": %d,\n  \"nv\": %u,\n",
              (unsigned long long)seed, channel.c_str(), m.nr, m.nt, nv);
  std::printf("  \"sigma\": %u,\n  \"perm\": [", qr.sigma);
  for (int k = 0; k < m.nt; k++) std::printf("%s%d", k ? ", " : "", qr.perm[k]);
  std::printf("],\n  \"deficient\": [");
  for (int k = 0; k < m.nt; k++) std::printf("%s%s", k ? ", " : "", trace.deficient[k] ? "true" : "false");
  std::printf("],\n  \"norm\": [");
  for (int k = 0; k < m.nt; k++) std::printf("%s%llu", k ? ", " : "", (unsigned long long)trace.norm[k]);
  std::printf("],\n");
  print_cplx_matrix("h", h, m.nr, m.nt, false);
  print_cplx_matrix("r", qr.r, m.nt, m.nt, false);
  print_cplx_matrix("qh", qr.qh, m.nt, m.nr, true);
  std::printf("}\n");
  return 0;
}
