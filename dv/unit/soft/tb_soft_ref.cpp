// DPI bridge from tb_soft to jmd::soft
#include <cstdio>
#include <exception>
#include <vector>

#include "../../model/jmd_model.h"

namespace {

jmd::Build build;
jmd::Mode mode;
jmd::QrResult qr;
std::vector<jmd::Survivor> list;
std::vector<int8_t> apriori;
std::vector<int8_t> llr;
std::vector<int8_t> release_llr;
std::vector<bool> named;
jmd::SoftTrace trace;

}  // namespace

extern "C" void soft_ref_begin(int reduced, int nt, int mod, int k, int clamp, int scale_m,
                               int scale_s) {
  build = reduced ? jmd::Build::reduced() : jmd::Build::full();
  mode = jmd::Mode{};
  mode.nr = build.nr_max;
  mode.nt = nt;
  mode.mod = mod;
  mode.k = k;
  mode.clamp = clamp;
  qr = jmd::QrResult{};
  qr.perm.assign(nt, 0);
  qr.scale_m = uint32_t(scale_m);
  qr.scale_s = scale_s;
  qr.clamp = clamp;
  list.assign(build.k_max, jmd::Survivor{});
  for (auto &s : list) s.sym.assign(build.levels(), 0);
  apriori.assign(mode.llrs_per_vector(), 0);
  llr.clear();
  release_llr.clear();
}

extern "C" void soft_ref_perm(int k, int user) { qr.perm.at(k) = user; }

extern "C" void soft_ref_surv(int index, int valid, int metric) {
  list.at(index).valid = valid != 0;
  list.at(index).metric = metric;
}

extern "C" void soft_ref_sym(int index, int level, int sym) { list.at(index).sym.at(level) = sym; }

extern "C" void soft_ref_apriori(int n, int value) { apriori.at(n) = int8_t(value); }

// Runs the soft output with and without the a priori LLRs and returns the
// LLR count, or -1 when the model rejects the input
extern "C" int soft_ref_run() {
  try {
    llr = jmd::soft(build, mode, qr, list, apriori, &trace);
    release_llr = jmd::soft(build, mode, qr, list);
  } catch (const std::exception &e) {
    std::printf("Error: jmd::soft: %s\n", e.what());
    return -1;
  }
  const int bits = mode.bits_per_dim();
  named.assign(llr.size(), false);
  for (int user : qr.perm)
    for (int t = 0; t < 2 * bits; t++) named.at(user * 2 * bits + t) = true;
  return int(llr.size());
}

extern "C" int soft_ref_llr(int n) { return n < int(llr.size()) ? llr[n] : 0; }

extern "C" int soft_ref_release_llr(int n) {
  return n < int(release_llr.size()) ? release_llr[n] : 0;
}

// Whether a sorted stream names the user of LLR n
extern "C" int soft_ref_named(int n) { return n < int(named.size()) && named[n]; }

// Whether two valid entries of the re-sorted list have the same a posteriori metric
extern "C" int soft_ref_tie() {
  for (size_t a = 1; a < trace.order.size(); a++)
    if (trace.post[trace.order[a]] == trace.post[trace.order[a - 1]]) return 1;
  return 0;
}

// Whether the a priori LLRs moved an entry of the list, and the decision
extern "C" int soft_ref_reordered() {
  for (size_t a = 0; a < trace.order.size(); a++)
    if (trace.order[a] != int(a)) return 1;
  return 0;
}

extern "C" int soft_ref_new_decision() { return !trace.order.empty() && trace.order[0] != 0; }
