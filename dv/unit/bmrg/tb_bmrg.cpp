// jmd_bmrg against a brute-force sort of every frame's children
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vjmd_bmrg.h"
#include "tb_bits.h"
#include "verilated.h"

using tb::Bits;
using B = tb::Build;

namespace {

constexpr int kStage = STAGE;
constexpr int kRow = B::kLevels - 1 - kStage;
constexpr int kPathLevels = kStage > 0 ? kStage : 1;
constexpr int kZRows = kRow > 0 ? kRow : 1;
constexpr int kHeadLead = 4;
#ifdef JMD_REDUCED
constexpr int kLatency = 10;
#else
constexpr int kLatency = 11;
#endif
constexpr int kFrames = 4000;

struct Child {
  bool valid = false;
  int64_t metric = 0;
  int sym = 0;
};

struct Survivor {
  bool valid = false;
  int64_t metric = 0;
  std::vector<int> sym;
};

struct Frame {
  int id = 0;
  const char *kind = "";
  int k = 4;
  Bits tag{B::kTagW};
  Bits z{B::kLevels * B::kZW};
  std::vector<std::vector<int>> path;     // [parent][level above the row]
  std::vector<std::vector<Child>> child;  // [parent][child rank]
  std::vector<Survivor> expect;
  long start = 0;
};

std::mt19937_64 rng;

int64_t uniform(int64_t lo, int64_t hi) {
  return std::uniform_int_distribution<int64_t>(lo, hi)(rng);
}

int sym4(int v) { return v & 0xf; }
int sext4(int v) { return (v & 0x8) ? v - 16 : v; }

// Reference: every valid child sorted by (metric, parent, child), K best kept
void reference(Frame &f) {
  struct Key {
    int64_t metric;
    int parent;
    int rank;
  };
  std::vector<Key> keys;
  for (int p = 0; p < B::kKMax; p++)
    for (int c = 0; c < B::kChildren; c++)
      if (f.child[p][c].valid) keys.push_back({f.child[p][c].metric, p, c});
  std::sort(keys.begin(), keys.end(), [](const Key &a, const Key &b) {
    if (a.metric != b.metric) return a.metric < b.metric;
    if (a.parent != b.parent) return a.parent < b.parent;
    return a.rank < b.rank;
  });
  f.expect.assign(B::kKMax, Survivor{});
  for (int i = 0; i < B::kKMax; i++) {
    Survivor &s = f.expect[i];
    s.sym.assign(B::kLevels, 0);
    if (i >= int(keys.size()) || i >= f.k) continue;
    const Key &key = keys[i];
    s.valid = true;
    s.metric = key.metric;
    for (int l = kRow + 1; l < B::kLevels; l++) s.sym[l] = f.path[key.parent][l - kRow - 1];
    s.sym[kRow] = f.child[key.parent][key.rank].sym;
  }
}

int64_t draw_metric(int scenario) {
  switch (scenario) {
    case 1:
      return uniform(0, 3);
    case 2:
      return uniform(0, 3) == 0 ? uniform(0, B::kMetricSat) : B::kMetricSat;
    case 3:
      return uniform(B::kMetricSat - 8, B::kMetricSat);
    default:
      return uniform(0, 1) ? uniform(0, B::kMetricSat) : uniform(0, 4096);
  }
}

Frame make_frame(int id) {
  static const char *kinds[] = {"random", "ties", "saturated", "near-saturation",
                                "no valid child", "one child", "all equal", "chain-like"};
  Frame f;
  f.id = id;
  const int scenario = int(uniform(0, 7));
  f.kind = kinds[scenario];
  const int ks[3] = {4, 8, 16};
  do f.k = ks[uniform(0, 2)];
  while (f.k > B::kKMax);

  // Tag and z are random; only the K field steers the unit
  const int kcode = f.k == 4 ? 0 : f.k == 8 ? 1 : 2;
  for (int i = 0; i < B::kTagW; i++) f.tag.set(i, 1, uniform(0, 1));
  f.tag.set(B::kTagK, 2, kcode);
  for (int l = 0; l < B::kLevels; l++) f.z.set(l * B::kZW, B::kZW, uint64_t(uniform(0, (1 << B::kZW) - 1)));

  f.path.assign(B::kKMax, std::vector<int>(kPathLevels, 0));
  for (auto &p : f.path)
    for (auto &s : p) s = kStage > 0 ? sext4(int(uniform(0, 15))) : 0;

  f.child.assign(B::kKMax, std::vector<Child>(B::kChildren));
  const int one_parent = int(uniform(0, B::kKMax - 1));
  const int64_t common = draw_metric(int(uniform(0, 3)));
  const int per_parent = int(uniform(1, B::kChildren));
  const int live_parents = int(uniform(1, B::kKMax));
  for (int p = 0; p < B::kKMax; p++) {
    int count;
    switch (scenario) {
      case 4:
        count = 0;
        break;
      case 5:
        count = p == one_parent ? 1 : 0;
        break;
      case 7:
        count = p < live_parents ? per_parent : 0;
        break;
      default:
        count = int(uniform(0, B::kChildren));
    }
    std::vector<int64_t> metrics;
    for (int c = 0; c < count; c++) {
      if (scenario == 6)
        metrics.push_back(common);
      else if (scenario == 4 || scenario == 5 || scenario == 7)
        metrics.push_back(draw_metric(int(uniform(0, 3))));
      else
        metrics.push_back(draw_metric(scenario));
    }
    std::sort(metrics.begin(), metrics.end());
    for (int c = 0; c < B::kChildren; c++) {
      Child &ch = f.child[p][c];
      ch.valid = c < count;
      // An invalid child carries garbage, which the unit must ignore
      ch.metric = ch.valid ? metrics[c] : uniform(0, B::kMetricSat);
      ch.sym = sext4(int(uniform(0, 15)));
    }
  }
  reference(f);
  return f;
}

struct Sim {
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vjmd_bmrg> top;
  long cycle = 0;

  void tick() {
    top->i_clk = 1;
    top->eval();
    top->i_clk = 0;
    top->eval();
    cycle++;
  }
};

std::string describe(const Frame &f) {
  char buf[128];
  std::snprintf(buf, sizeof buf, "frame %d (%s, K %d, started at cycle %ld)", f.id, f.kind, f.k,
                f.start);
  return buf;
}

}  // namespace

int main(int argc, char **argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++)
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
  rng.seed(seed * 7919 + kStage);

  Sim sim;
  sim.ctx = std::make_unique<VerilatedContext>();
  sim.ctx->commandArgs(argc, argv);
  sim.top = std::make_unique<Vjmd_bmrg>(sim.ctx.get());
  auto &top = *sim.top;

  std::printf("tb_bmrg: stage %d (row %d), K_MAX %d, seed %llu\n", kStage, kRow, B::kKMax,
              (unsigned long long)seed);

  std::deque<Frame> pending;   // frames being driven
  std::deque<Frame> in_flight;  // frames waiting for output
  std::vector<Frame> frames;
  long next_start = 8;
  int made = 0;
  int checked = 0;
  int errors = 0;
  int out_beat = -1;
  Frame current;
  const long reset_at = 2000;
  bool reset_done = false;
  long reset_until = 0;

  auto fail = [&](const std::string &what) {
    if (errors < 10) std::printf("FAIL cycle %ld: %s\n", sim.cycle, what.c_str());
    errors++;
  };

  top.i_rst_n = 0;
  top.i_clk = 0;
  for (int i = 0; i < 4; i++) sim.tick();
  top.i_rst_n = 1;

  while ((made < kFrames || !pending.empty() || !in_flight.empty() || out_beat >= 0) &&
         errors == 0) {
    const long t = sim.cycle;

    // A reset in the middle drops every frame in flight
    if (!reset_done && t >= reset_at && pending.empty()) {
      top.i_rst_n = 0;
      reset_done = true;
      reset_until = t + 3;
      in_flight.clear();
      out_beat = -1;
      next_start = t + 6;
    }
    if (reset_done && t == reset_until) top.i_rst_n = 1;
    const bool in_reset = top.i_rst_n == 0;

    if (!in_reset && made < kFrames && t == next_start) {
      Frame f = make_frame(made++);
      f.start = t;
      pending.push_back(f);
      // Back to back most of the time, sometimes a gap
      next_start = t + B::kFrame + (uniform(0, 3) == 0 ? uniform(1, 6) : 0);
    }

    // Idle inputs carry garbage
    Bits head_tag(B::kTagW), head_z(kZRows * B::kZW);
    Bits path(B::kLanes * kPathLevels * B::kSymW);
    Bits cvalid(B::kLanes * B::kChildren), cmetric(B::kLanes * B::kChildren * B::kMetricW);
    Bits csym(B::kLanes * B::kChildren * B::kSymW);
    for (Bits *b : {&head_tag, &head_z, &path, &cvalid, &cmetric, &csym})
      for (int i = 0; i < b->width(); i += 32)
        b->set(i, std::min(32, b->width() - i), uniform(0, 0xffffffffLL));
    bool head_valid = false;
    bool child_valid = false;

    for (const Frame &f : pending) {
      const long beat = t - f.start;
      if (beat >= 0 && beat < B::kFrame) {
        head_valid = beat == 0;
        head_tag = f.tag;
        // The stage takes only the rows below its own
        for (int l = 0; l < kZRows; l++)
          head_z.set(l * B::kZW, B::kZW, l < kRow ? f.z.get(l * B::kZW, B::kZW) : 0);
        for (int lane = 0; lane < B::kLanes; lane++)
          for (int l = 0; l < kPathLevels; l++)
            path.set((lane * kPathLevels + l) * B::kSymW, B::kSymW,
                     sym4(f.path[beat * B::kLanes + lane][l]));
      }
      const long cbeat = t - f.start - kHeadLead;
      if (cbeat >= 0 && cbeat < B::kFrame) {
        child_valid = cbeat == 0;
        for (int lane = 0; lane < B::kLanes; lane++)
          for (int c = 0; c < B::kChildren; c++) {
            const Child &ch = f.child[cbeat * B::kLanes + lane][c];
            const int i = lane * B::kChildren + c;
            cvalid.set(i, 1, ch.valid);
            cmetric.set(i * B::kMetricW, B::kMetricW, uint64_t(ch.metric));
            csym.set(i * B::kSymW, B::kSymW, sym4(ch.sym));
          }
      }
    }
    top.i_head_valid = head_valid;
    top.i_valid = child_valid;
    tb::put(top.i_head_tag, head_tag);
    tb::put(top.i_head_z, head_z);
    tb::put(top.i_path, path);
    tb::put(top.i_child_valid, cvalid);
    tb::put(top.i_child_metric, cmetric);
    tb::put(top.i_child_sym, csym);
    top.eval();

    // Outputs during this cycle
    if (!in_reset) {
      if (top.o_valid) {
        if (out_beat >= 0) fail("o_valid inside a frame");
        if (in_flight.empty()) {
          fail("o_valid without a frame in flight");
        } else {
          current = in_flight.front();
          in_flight.pop_front();
          const long expected = current.start + kHeadLead + kLatency;
          if (t != expected)
            fail(describe(current) + ": o_valid at cycle " + std::to_string(t) + ", expected " +
                 std::to_string(expected));
          if (!(tb::take(top.o_tag, B::kTagW) == current.tag)) fail(describe(current) + ": o_tag");
          Bits zexp(B::kLevels * B::kZW);
          for (int l = 0; l < kRow; l++)
            zexp.set(l * B::kZW, B::kZW, current.z.get(l * B::kZW, B::kZW));
          if (!(tb::take(top.o_z, B::kLevels * B::kZW) == zexp)) fail(describe(current) + ": o_z");
          out_beat = 0;
        }
      } else if (!in_flight.empty() && t > in_flight.front().start + kHeadLead + kLatency) {
        fail(describe(in_flight.front()) + ": no o_valid");
        in_flight.pop_front();
      }
      if (out_beat >= 0) {
        const Bits surv = tb::take(top.o_surv, B::kLanes * B::kSurvW);
        for (int q = 0; q < B::kLanes; q++) {
          const int rank = out_beat * B::kLanes + q;
          const Survivor &e = current.expect[rank];
          const int base = q * B::kSurvW;
          const bool valid = surv.get(base + B::kSurvW - 1, 1);
          const int64_t metric = int64_t(surv.get(base + B::kLevels * B::kSymW, B::kMetricW));
          std::string where = describe(current) + " rank " + std::to_string(rank);
          if (valid != e.valid) {
            fail(where + ": valid " + std::to_string(valid) + ", expected " +
                 std::to_string(e.valid));
            continue;
          }
          if (!valid) continue;
          if (metric != e.metric)
            fail(where + ": metric " + std::to_string(metric) + ", expected " +
                 std::to_string(e.metric));
          for (int l = 0; l < B::kLevels; l++) {
            const int s = sext4(int(surv.get(base + l * B::kSymW, B::kSymW)));
            if (s != e.sym[l])
              fail(where + ": level " + std::to_string(l) + " symbol " + std::to_string(s) +
                   ", expected " + std::to_string(e.sym[l]));
          }
        }
        if (++out_beat == B::kFrame) {
          out_beat = -1;
          checked++;
        }
      }
    }

    sim.tick();
    if (sim.ctx->gotFinish()) {
      fail("simulation stopped (assertion)");
      break;
    }

    while (!pending.empty() && sim.cycle >= pending.front().start + kHeadLead + B::kFrame) {
      in_flight.push_back(pending.front());
      pending.pop_front();
    }
    if (sim.cycle > 10L * kFrames * B::kFrame + 1000) {
      fail("time-out");
      break;
    }
  }

  top.final();
  std::printf("tb_bmrg: %d frames checked, %d errors\n", checked, errors);
  if (errors || checked < kFrames - 20) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
