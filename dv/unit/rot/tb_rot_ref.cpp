// DPI bridge from tb_rot to jmd::rotate
#include <vector>

#include "../../model/jmd_model.h"

namespace {

jmd::Build build;
jmd::QrResult qr;
std::vector<jmd::Cplx> y;
std::vector<int64_t> z;

}  // namespace

extern "C" void rot_ref_begin(int reduced) {
  build = reduced ? jmd::Build::reduced() : jmd::Build::full();
  qr = jmd::QrResult{};
  qr.qh.assign(build.nt_max, std::vector<jmd::Cplx>(build.nr_max));
  y.assign(build.nr_max, jmd::Cplx{});
  z.clear();
}

extern "C" void rot_ref_qh(int k, int i, int re, int im) { qr.qh.at(k).at(i) = jmd::Cplx{re, im}; }

extern "C" void rot_ref_y(int i, int re, int im) { y.at(i) = jmd::Cplx{re, im}; }

extern "C" void rot_ref_run() { z = jmd::rotate(build, qr, y); }

extern "C" int rot_ref_z(int level) { return int(z.at(level)); }
