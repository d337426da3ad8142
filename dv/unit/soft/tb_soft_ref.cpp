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
std::vector<int8_t> llr;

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
  llr.clear();
}

extern "C" void soft_ref_perm(int k, int user) { qr.perm.at(k) = user; }

extern "C" void soft_ref_surv(int index, int valid, int metric) {
  list.at(index).valid = valid != 0;
  list.at(index).metric = metric;
}

extern "C" void soft_ref_sym(int index, int level, int sym) { list.at(index).sym.at(level) = sym; }

// Returns the LLR count, or -1 when the model rejects the input
extern "C" int soft_ref_run() {
  try {
    llr = jmd::soft(build, mode, qr, list);
  } catch (const std::exception &e) {
    std::printf("Error: jmd::soft: %s\n", e.what());
    return -1;
  }
  return int(llr.size());
}

extern "C" int soft_ref_llr(int n) { return n < int(llr.size()) ? llr[n] : 0; }
