// Level stage pair (jmd_lvl and jmd_bmrg) against the bit-exact model's level step
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_lvl_top.h"
#include "jmd_model.h"
#include "tb_bits.h"
#include "verilated.h"

using tb::Bits;
using B = tb::Build;

namespace {

constexpr int kStage = STAGE;
constexpr int kRow = B::kLevels - 1 - kStage;
#ifdef JMD_REDUCED
constexpr int kLatency = 15;
constexpr int kNumCtx = 4;
#else
constexpr int kLatency = 16;
constexpr int kNumCtx = 16;
#endif
constexpr int kFrames = 3000;
constexpr int kRowW = B::kLevels * B::kRW + B::kRW + B::kR2W;
constexpr int64_t kRMax = (int64_t(1) << (B::kRW - 1)) - 1;

struct Frame {
  int id = 0;
  std::string kind;
  jmd::Mode mode;
  bool pass = false;
  int ctx = 0;
  int bank = 0;
  bool last = false;
  Bits tag{B::kTagW};
  std::vector<int64_t> z;
  std::vector<int64_t> urow;
  std::vector<jmd::Survivor> parents;
  std::vector<jmd::Survivor> expect;
  long start = 0;
};

std::mt19937_64 rng;

int64_t uniform(int64_t lo, int64_t hi) {
  return std::uniform_int_distribution<int64_t>(lo, hi)(rng);
}

// A value up to 2^bits in magnitude, with a random scale so that small and
// large operands both appear
int64_t scaled(int bits, bool is_signed) {
  const int e = int(uniform(1, bits));
  const int64_t v = uniform(0, (int64_t(1) << e) - 1);
  return (is_signed && uniform(0, 1)) ? -v : v;
}

int sext4(int v) { return (v & 0x8) ? v - 16 : v; }

const jmd::Build &build() {
#ifdef JMD_REDUCED
  static const jmd::Build b = jmd::Build::reduced();
#else
  static const jmd::Build b = jmd::Build::full();
#endif
  return b;
}

Frame make_frame(int id) {
  Frame f;
  f.id = id;
  const int levels = B::kLevels;

  // Mode: half of the frames make the stage's row a real level
  const int nt_real = kRow / 2 + 1;
  f.mode.nr = build().nr_max;
  f.mode.nt = (uniform(0, 1) && nt_real <= B::kNtMax) ? int(uniform(nt_real, B::kNtMax))
                                                        : int(uniform(2, B::kNtMax));
  f.mode.mod = int(uniform(0, 2));
  const int ks[3] = {4, 8, 16};
  do f.mode.k = ks[uniform(0, 2)];
  while (f.mode.k > B::kKMax);
  f.pass = kRow >= 2 * f.mode.nt;

  // Extreme corner: b saturated, r_d near its maximum and all eight points
  // enumerated, so |b - s r_d| comes close to 2^20
  const bool extreme = !f.pass && uniform(0, 15) == 0;
  if (extreme) {
    f.mode.mod = 2;
    f.mode.k = B::kKMax;
  }
  const int pam = f.mode.pam();
  const int k = f.mode.k;

  // Row of U: entries above the row, r_d on the diagonal, zero elsewhere
  f.urow.assign(levels, 0);
  int64_t rd = 0;
  const int rd_kind = int(uniform(0, 9));
  if (!f.pass) {
    if (rd_kind == 0)
      rd = 0;
    else if (rd_kind <= 3)
      rd = uniform(1, 255);
    else if (rd_kind <= 6)
      rd = uniform(256, 8191);
    else
      rd = uniform(8192, kRMax);
    if (extreme) rd = kRMax - uniform(0, 16);
    f.urow[kRow] = rd;
    const int ubits = int(uniform(4, extreme ? 8 : B::kRW - 1));
    for (int j = kRow + 1; j < 2 * f.mode.nt; j++)
      f.urow[j] = std::clamp<int64_t>(scaled(ubits, true), -kRMax, kRMax);
  }

  // z of every level, of which the stage uses its own
  f.z.assign(levels, 0);
  const int zbits = int(uniform(4, B::kZW - 1));
  for (int l = 0; l < levels; l++) f.z[l] = scaled(zbits, true);
  if (extreme) {
    const int64_t zmax = (int64_t(1) << (B::kZW - 1)) - 1;
    f.z[kRow] = uniform(0, 1) ? zmax - uniform(0, 1000) : -zmax + uniform(0, 1000);
  }

  // Parents
  const int metric_kind = extreme ? int(uniform(2, 3)) : int(uniform(0, 4));
  const int count_kind = int(uniform(0, 3));
  int live = k;
  if (count_kind == 1) live = int(uniform(1, k));
  if (count_kind == 2) live = 1;
  if (count_kind == 3) live = std::min(k, pam);
  const bool sorted = f.pass || uniform(0, 1);
  static const char *metric_names[] = {"ties", "random", "near-saturation", "saturated",
                                       "small"};
  f.kind = std::string(f.pass ? "pass-through" : extreme ? "extreme search" : "search") + ", " +
           metric_names[metric_kind] +
           " metrics, " + std::to_string(live) + " parents" + (sorted ? "" : ", unsorted") +
           (rd == 0 && !f.pass ? ", r_d 0" : "");

  f.parents.assign(B::kKMax, jmd::Survivor{});
  std::vector<int> ranks(k);
  for (int i = 0; i < k; i++) ranks[i] = i;
  if (!sorted) std::shuffle(ranks.begin(), ranks.end(), rng);
  for (int p = 0; p < B::kKMax; p++) {
    jmd::Survivor &s = f.parents[p];
    s.sym.assign(levels, 0);
    // Invalid parents carry garbage
    s.valid = false;
    s.metric = uniform(0, B::kMetricSat);
    for (int l = kRow + 1; l < levels; l++) s.sym[l] = sext4(int(uniform(0, 15)));
  }
  std::vector<int64_t> metrics;
  for (int i = 0; i < live; i++) {
    switch (metric_kind) {
      case 0:
        metrics.push_back(uniform(0, 3));
        break;
      case 1:
        metrics.push_back(uniform(0, B::kMetricSat));
        break;
      case 2:
        metrics.push_back(uniform(B::kMetricSat - 4096, B::kMetricSat));
        break;
      case 3:
        metrics.push_back(uniform(0, 1) ? B::kMetricSat : uniform(0, B::kMetricSat));
        break;
      default:
        metrics.push_back(uniform(0, 65535));
    }
  }
  if (sorted) std::sort(metrics.begin(), metrics.end());
  for (int i = 0; i < live; i++) {
    jmd::Survivor &s = f.parents[ranks[i]];
    s.valid = true;
    s.metric = metrics[i];
    for (int l = kRow + 1; l < levels; l++)
      s.sym[l] = l < 2 * f.mode.nt ? 2 * int(uniform(0, pam - 1)) - (pam - 1) : 0;
  }

  // Expected list. A pass-through stage hands its list on unchanged.
  if (f.pass) {
    f.expect = f.parents;
  } else {
    f.expect = jmd::level_step(build(), f.mode, kRow, f.z, f.urow, f.parents);
  }

  // Tag
  f.ctx = int(uniform(0, kNumCtx - 1));
  f.bank = int(uniform(0, 1));
  f.last = uniform(0, 7) == 0;
  for (int i = 0; i < B::kTagW; i++) f.tag.set(i, 1, uniform(0, 1));
  f.tag.set(B::kTagCtx, B::kCtxW, f.ctx);
  f.tag.set(B::kTagBank, 1, f.bank);
  f.tag.set(B::kTagBlkLast, 1, f.last);
  f.tag.set(B::kTagNt, 4, f.mode.nt);
  f.tag.set(B::kTagMod, 2, f.mode.mod);
  f.tag.set(B::kTagK, 2, k == 4 ? 0 : k == 8 ? 1 : 2);
  return f;
}

Bits row_bits(const Frame &f) {
  Bits row(kRowW);
  const int64_t rd = f.urow[kRow];
  row.set(0, B::kR2W, uint64_t(rd * rd));
  row.set(B::kR2W, B::kRW, uint64_t(rd));
  for (int j = 0; j < B::kLevels; j++) {
    const int64_t u = j > kRow ? f.urow[j] : 0;
    row.set(B::kR2W + B::kRW + j * B::kRW, B::kRW, uint64_t(u));
  }
  return row;
}

std::string describe(const Frame &f) {
  char buf[256];
  std::snprintf(buf, sizeof buf, "frame %d (Nt %d, PAM %d, K %d, %s; started at cycle %ld)", f.id,
                f.mode.nt, f.mode.pam(), f.mode.k, f.kind.c_str(), f.start);
  return buf;
}

// The failing case in short
void dump(const Frame &f) {
  std::printf("  z[%d] %lld, r_d %lld, u above:", kRow, (long long)f.z[kRow],
              (long long)f.urow[kRow]);
  for (int j = kRow + 1; j < 2 * f.mode.nt; j++) std::printf(" %lld", (long long)f.urow[j]);
  std::printf("\n");
  for (int p = 0; p < B::kKMax; p++) {
    const jmd::Survivor &s = f.parents[p];
    if (!s.valid) continue;
    std::printf("  parent %2d metric %7lld symbols", p, (long long)s.metric);
    for (int l = kRow + 1; l < 2 * f.mode.nt; l++) std::printf(" %d", s.sym[l]);
    std::printf("\n");
  }
}

}  // namespace

int main(int argc, char **argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++)
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
  rng.seed(seed * 104729 + kStage);

  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  auto topp = std::make_unique<Vtb_lvl_top>(ctx.get());
  auto &top = *topp;
  long cycle = 0;
  auto tick = [&]() {
    top.i_clk = 1;
    top.eval();
    top.i_clk = 0;
    top.eval();
    cycle++;
  };

  std::printf("tb_lvl: stage %d (row %d), K_MAX %d, seed %llu\n", kStage, kRow, B::kKMax,
              (unsigned long long)seed);

  std::deque<Frame> in_flight;
  Frame current;
  Frame upcoming;
  bool have_upcoming = false;
  long next_start = 8;
  int made = 0;
  int checked = 0;
  int errors = 0;
  int out_beat = -1;
  int pass_frames = 0;
  int search_frames = 0;
  int saturated = 0;
  int ties = 0;

  auto fail = [&](const std::string &what) {
    if (errors < 10) std::printf("FAIL cycle %ld: %s\n", cycle, what.c_str());
    errors++;
  };

  top.i_rst_n = 0;
  top.i_clk = 0;
  for (int i = 0; i < 4; i++) tick();
  top.i_rst_n = 1;

  bool reset_done = false;
  long reset_until = 0;
  int dropped = 0;

  while ((made < kFrames || !in_flight.empty() || out_beat >= 0) && errors == 0) {
    const long t = cycle;

    // A reset halfway drops the frames in flight
    if (!reset_done && made >= kFrames / 2 && !in_flight.empty() &&
        t >= in_flight.back().start + B::kFrame && t < next_start - 1) {
      top.i_rst_n = 0;
      reset_done = true;
      reset_until = t + 3;
      dropped += int(in_flight.size()) + (out_beat >= 0 ? 1 : 0);
      in_flight.clear();
      out_beat = -1;
      next_start = t + 6;
    }
    if (reset_done && t == reset_until) top.i_rst_n = 1;

    // The frame's row is written the cycle before it arrives
    if (!have_upcoming && made < kFrames) {
      upcoming = make_frame(made++);
      have_upcoming = true;
    }
    top.i_wr_valid = 0;
    if (have_upcoming && t == next_start - 1) {
      top.i_wr_valid = 1;
      top.i_wr_ctx = upcoming.ctx;
      top.i_wr_bank = upcoming.bank;
      tb::put(top.i_wr_row, row_bits(upcoming));
    }

    // Inputs: the frame over four beats, garbage in between
    Bits tag(B::kTagW), z(B::kLevels * B::kZW), surv(B::kLanes * B::kSurvW);
    for (Bits *b : {&tag, &z, &surv})
      for (int i = 0; i < b->width(); i += 32)
        b->set(i, std::min(32, b->width() - i), uniform(0, 0xffffffffLL));
    bool valid = false;
    if (have_upcoming && t == next_start) {
      upcoming.start = t;
      in_flight.push_back(upcoming);
      have_upcoming = false;
      next_start = t + B::kFrame + (uniform(0, 3) == 0 ? uniform(1, 5) : 0);
    }
    if (!in_flight.empty()) {
      const Frame &f = in_flight.back();
      const long beat = t - f.start;
      if (beat >= 0 && beat < B::kFrame) {
        valid = beat == 0;
        tag = f.tag;
        for (int l = 0; l < B::kLevels; l++) z.set(l * B::kZW, B::kZW, uint64_t(f.z[l]));
        for (int q = 0; q < B::kLanes; q++) {
          const jmd::Survivor &s = f.parents[beat * B::kLanes + q];
          const int base = q * B::kSurvW;
          surv.set(base + B::kSurvW - 1, 1, s.valid);
          surv.set(base + B::kLevels * B::kSymW, B::kMetricW, uint64_t(s.metric));
          for (int l = 0; l < B::kLevels; l++)
            surv.set(base + l * B::kSymW, B::kSymW, uint64_t(s.sym[l] & 0xf));
        }
      }
    }
    top.i_valid = valid;
    tb::put(top.i_tag, tag);
    tb::put(top.i_z, z);
    tb::put(top.i_surv, surv);
    top.eval();

    // Row read: exactly once per frame, in its first cycle, for its block
    if (top.o_row_rd != valid) fail("o_row_rd " + std::to_string(top.o_row_rd) + " with i_valid " +
                                    std::to_string(valid));
    if (valid) {
      const Frame &f = in_flight.back();
      if (top.o_row_rd_ctx != f.ctx || top.o_row_rd_bank != f.bank || top.o_row_rd_last != f.last)
        fail(describe(f) + ": row read for the wrong block");
    }

    // Outputs, except while the reset is applied
    const bool in_reset = top.i_rst_n == 0;
    if (!in_reset && top.o_valid) {
      if (out_beat >= 0) fail("o_valid inside a frame");
      if (in_flight.empty()) {
        fail("o_valid without a frame in flight");
      } else {
        current = in_flight.front();
        in_flight.pop_front();
        if (t != current.start + kLatency)
          fail(describe(current) + ": o_valid after " + std::to_string(t - current.start) +
               " cycles, expected " + std::to_string(kLatency));
        if (!(tb::take(top.o_tag, B::kTagW) == current.tag)) fail(describe(current) + ": o_tag");
        Bits zexp(B::kLevels * B::kZW);
        // Only the rows below this stage's row go on
        for (int l = 0; l < kRow; l++) zexp.set(l * B::kZW, B::kZW, uint64_t(current.z[l]));
        if (!(tb::take(top.o_z, B::kLevels * B::kZW) == zexp)) fail(describe(current) + ": o_z");
        out_beat = 0;
      }
    } else if (!in_reset && !in_flight.empty() && t > in_flight.front().start + kLatency) {
      fail(describe(in_flight.front()) + ": no o_valid");
      in_flight.pop_front();
    }
    if (!in_reset && out_beat >= 0) {
      const Bits out = tb::take(top.o_surv, B::kLanes * B::kSurvW);
      for (int q = 0; q < B::kLanes; q++) {
        const int rank = out_beat * B::kLanes + q;
        const jmd::Survivor &e = current.expect[rank];
        const int base = q * B::kSurvW;
        const bool ovalid = out.get(base + B::kSurvW - 1, 1);
        const int64_t metric = int64_t(out.get(base + B::kLevels * B::kSymW, B::kMetricW));
        const std::string where = describe(current) + " rank " + std::to_string(rank);
        bool bad = false;
        if (ovalid != e.valid) {
          fail(where + ": valid " + std::to_string(ovalid) + ", expected " +
               std::to_string(e.valid));
          bad = true;
        } else if (ovalid) {
          if (metric != e.metric) {
            fail(where + ": metric " + std::to_string(metric) + ", expected " +
                 std::to_string(e.metric));
            bad = true;
          }
          for (int l = 0; l < B::kLevels; l++) {
            const int s = sext4(int(out.get(base + l * B::kSymW, B::kSymW)));
            if (s != e.sym[l]) {
              fail(where + ": level " + std::to_string(l) + " symbol " + std::to_string(s) +
                   ", expected " + std::to_string(e.sym[l]));
              bad = true;
            }
          }
          if (metric == B::kMetricSat) saturated++;
          if (rank > 0 && current.expect[rank - 1].valid &&
              current.expect[rank - 1].metric == e.metric)
            ties++;
        }
        if (bad) dump(current);
      }
      if (++out_beat == B::kFrame) {
        out_beat = -1;
        checked++;
        (current.pass ? pass_frames : search_frames)++;
      }
    }

    tick();
    if (ctx->gotFinish()) {
      fail("simulation stopped (assertion)");
      break;
    }
    if (cycle > 10L * kFrames * B::kFrame + 1000) {
      fail("time-out");
      break;
    }
  }

  top.final();
  std::printf("tb_lvl: %d frames checked (%d search, %d pass-through), %d dropped by a reset, "
              "%d saturated and %d tied survivors, %d errors\n",
              checked, search_frames, pass_frames, dropped, saturated, ties, errors);
  if (errors || checked + dropped != kFrames || dropped == 0 || search_frames == 0 || (pass_frames == 0 && kRow >= 4) ||
      saturated == 0 || ties == 0) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
