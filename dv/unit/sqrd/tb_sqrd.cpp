// Unit testbench of jmd_sqrd against the bit-exact model
#include <verilated.h>

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vjmd_sqrd.h"
#include "jmd_model.h"

namespace {

#ifdef JMD_REDUCED
const jmd::Build kBuild = jmd::Build::reduced();
constexpr int kCtxW = 2;
#else
const jmd::Build kBuild = jmd::Build::full();
constexpr int kCtxW = 4;
#endif

const int kNumCtx = kBuild.num_ctx;
const int kNrMax = kBuild.nr_max;
const int kNtMax = kBuild.nt_max;
const int kLevels = kBuild.levels();
const int kHalfBits = kNtMax * kNrMax * 16;
const int kHalfWords = kHalfBits / 32;
const int kStoreSoft = kLevels + 1;
const int kWrites = kLevels + 3;
const int kQrBudget = 384;
const int kHbufLatency = 2;

// Bit vectors of the store entries, LSB first in 32-bit words
struct Bits {
  std::vector<uint32_t> w;
  explicit Bits(int words = kHalfWords) : w(words, 0) {}
  void put(int pos, int width, int64_t value) {
    for (int b = 0; b < width; b++) {
      const uint32_t bit = uint32_t((uint64_t(value) >> b) & 1);
      const int word = (pos + b) / 32;
      const int shift = (pos + b) % 32;
      w[word] = (w[word] & ~(1u << shift)) | (bit << shift);
    }
  }
  uint64_t get(int pos, int width) const {
    uint64_t v = 0;
    for (int b = 0; b < width; b++) v |= uint64_t((w[(pos + b) / 32] >> ((pos + b) % 32)) & 1) << b;
    return v;
  }
  bool operator==(const Bits &o) const { return w == o.w; }
};

int64_t sext(uint64_t v, int width) {
  const uint64_t sign = uint64_t(1) << (width - 1);
  return int64_t((v ^ sign) - sign);
}

struct Job {
  int id = 0;
  int ctx = 0;
  int epoch = 0;
  int seq = 0;
  int bank = 0;
  jmd::Mode mode;
  int mod_code = 0;
  int k_code = 0;
  std::string kind;
  std::vector<std::vector<jmd::Cplx>> h;
  uint32_t nv = 0;
  std::vector<Bits> expect;  // per write index
  std::vector<uint32_t> beats;  // 4 words per beat
  bool timing = false;
  bool alone = false;  // nothing else held at the grant
  int deficient = 0;   // deficient sorted streams
  int saturated = 0;   // R' entries at the saturation limit
  int stale_write = -1;  // turn stale once this many writes are accepted
  bool stale_planned = false;
  long stale_at = -1;  // cycle of the epoch bump
  // progress
  long start_cycle = -1;
  int writes = 0;
  bool stale = false;
  bool retired = false;
  bool freed = false;
  int beats_read = 0;
};

uint64_t pack_job(const Job &j) {
  uint64_t v = 0;
  int pos = 0;
  auto put = [&](uint64_t field, int width) {
    v |= (field & ((uint64_t(1) << width) - 1)) << pos;
    pos += width;
  };
  put(0, 1);
  put(uint64_t(j.mode.clamp), 7);
  put(uint64_t(j.mode.llr_scale), 8);
  put(uint64_t(j.k_code), 2);
  put(uint64_t(j.mod_code), 2);
  put(uint64_t(j.mode.nt), 4);
  put(uint64_t(j.mode.nr), 5);
  put(uint64_t(j.bank), 1);
  put(uint64_t(j.seq), 4);
  put(uint64_t(j.epoch), 4);
  put(uint64_t(j.ctx), kCtxW);
  return v;
}

// Expected store entries from the model
void build_expect(Job &j) {
  jmd::QrTrace trace;
  const jmd::QrResult qr = jmd::sorted_qr(kBuild, j.mode, j.h, j.nv, &trace);
  j.deficient = int(std::count(trace.deficient.begin(), trace.deficient.end(), true));
  j.saturated = 0;
  for (int r = 0; r < kLevels; r++)
    for (int c = r; c < kLevels; c++)
      if (std::abs(qr.u[r][c]) == (1 << 17) - 1) j.saturated++;
  j.expect.assign(kWrites, Bits());
  for (int half = 0; half < 2; half++) {
    for (int row = 0; row < kNtMax / 2; row++) {
      const int k = half * kNtMax / 2 + row;
      for (int i = 0; i < kNrMax; i++) {
        const int pos = 32 * (row * kNrMax + i);
        j.expect[half].put(pos, 16, qr.qh[k][i].re);
        j.expect[half].put(pos + 16, 16, qr.qh[k][i].im);
      }
    }
  }
  for (int s = 0; s < kLevels; s++) {
    const int r = kLevels - 1 - s;
    Bits &e = j.expect[2 + s];
    const int64_t rd = qr.u[r][r];
    e.put(0, 36, rd * rd);
    e.put(36, 18, rd);
    for (int c = r + 1; c < kLevels; c++) e.put(54 + 18 * c, 18, qr.u[r][c]);
  }
  Bits &soft = j.expect[kWrites - 1];
  soft.put(0, 7, qr.clamp);
  soft.put(7, 6, qr.scale_s);
  soft.put(13, 25, qr.scale_m);
  for (int k = 0; k < j.mode.nt; k++) soft.put(38 + 4 * k, 4, qr.perm[k]);
}

void build_beats(Job &j) {
  const int entries = j.mode.nr * j.mode.nt;
  const int nbeats = 1 + (entries + 3) / 4;
  j.beats.assign(4 * nbeats, 0);
  j.beats[0] = j.nv;
  j.beats[1] = 0x5a5a5a5a;  // bytes 4 to 15 are ignored
  j.beats[2] = 0xdeadbeef;
  j.beats[3] = 0x12345678;
  for (int e = 0; e < entries; e++) {
    const int col = e / j.mode.nr;
    const int row = e % j.mode.nr;
    const uint32_t re = uint32_t(j.h[row][col].re) & 0xffff;
    const uint32_t im = uint32_t(j.h[row][col].im) & 0xffff;
    j.beats[4 + e] = re | (im << 16);
  }
}

struct Stats {
  int deficient_jobs = 0;
  int saturated_jobs = 0;
  int tie_jobs = 0;
  int stale_in_writes = 0;
  int dropped = 0;
  long held_cycles = 0;
  int jobs = 0;
  int checked_writes = 0;
  int done = 0;
  int stale = 0;
  int failures = 0;
  int timing_jobs = 0;
  int worst_cycles = 0;
};

class Bench {
 public:
  Bench(uint64_t seed, int jobs, int argc, char **argv)
      : seed_(seed), rng_(seed), target_jobs_(jobs) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->commandArgs(argc, argv);
    top_ = std::make_unique<Vjmd_sqrd>(ctx_.get());
    epoch_.assign(kNumCtx, 0);
  }

  int run();

 private:
  uint64_t seed_;
  std::mt19937_64 rng_;
  int target_jobs_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vjmd_sqrd> top_;
  Stats stats_;
  long cycle_ = 0;
  std::vector<int> epoch_;
  std::deque<Job> pending_;       // generated, not granted
  std::vector<Job> held_;         // granted and not retired, in grant order
  std::deque<std::pair<int, int>> rd_pipe_;  // ctx, beat (-1 none)
  long last_grant_ = -100;
  bool start_next_ = false;
  Job start_job_;
  int next_id_ = 0;
  int ready_mode_ = 0;
  bool quiet_ready_ = false;
  int reset_left_ = 0;  // cycles of a reset in the middle of the run
  bool reset_done_ = false;

  uint64_t rand(uint64_t n) { return n ? rng_() % n : 0; }
  int64_t rand_range(int64_t lo, int64_t hi) { return lo + int64_t(rand(uint64_t(hi - lo + 1))); }

  void fail(const Job &j, const char *what, const std::string &detail) {
    stats_.failures++;
    if (stats_.failures <= 10)
      std::printf("FAIL seed %" PRIu64 " job %d (%s, Nr %d Nt %d mod %d nv %u) cycle %ld: %s %s\n",
                  seed_, j.id, j.kind.c_str(), j.mode.nr, j.mode.nt, j.mode.mod, j.nv, cycle_, what,
                  detail.c_str());
  }

  Job make_job(bool timing);
  void fill_channel(Job &j, const std::string &kind);
  void tick();
  void drive();
  void sample();
  Job *held_by_ctx(int ctx) {
    for (auto &j : held_) if (j.ctx == ctx && !j.retired) return &j;
    return nullptr;
  }
  void check_write(Job &j, int store, int half, const Bits &seen);
};

void Bench::fill_channel(Job &j, const std::string &kind) {
  const int nr = j.mode.nr;
  const int nt = j.mode.nt;
  j.kind = kind;
  j.h.assign(nr, std::vector<jmd::Cplx>(nt));
  const int amp_bits = int(rand_range(4, 15));
  auto rnd_val = [&](int bits) {
    return rand_range(-(int64_t(1) << bits), (int64_t(1) << bits) - 1);
  };
  for (int i = 0; i < nr; i++)
    for (int c = 0; c < nt; c++) j.h[i][c] = {rnd_val(amp_bits), rnd_val(amp_bits)};
  j.nv = uint32_t(rand(2) ? rand(uint64_t(1) << rand_range(0, 32)) : rand(4096));
  if (kind == "rank") {
    // one column a small multiple of another, no noise
    const int a = int(rand(nt));
    int b = int(rand(nt - 1));
    if (b >= a) b++;
    const int m = int(rand_range(1, 2));
    const int small = int(rand_range(4, 12));
    for (int i = 0; i < nr; i++) {
      j.h[i][a] = {rnd_val(small), rnd_val(small)};
      j.h[i][b] = {j.h[i][a].re * m, j.h[i][a].im * m};
    }
    j.nv = 0;
  } else if (kind == "zero") {
    const int a = int(rand(nt));
    for (int i = 0; i < nr; i++) j.h[i][a] = {0, 0};
    j.nv = rand(2) ? 0 : uint32_t(rand(64));
  } else if (kind == "nonoise") {
    j.nv = 0;
  } else if (kind == "ties") {
    // a weak column and copies of it, negated or turned by j, so the norms tie
    const int a = int(rand(nt));
    const int weak = std::max(1, amp_bits - 3);
    for (int i = 0; i < nr; i++) j.h[i][a] = {rnd_val(weak), rnd_val(weak)};
    for (int c = 0; c < nt; c++) {
      if (c == a || rand(3) == 0) continue;
      const int turn = int(rand(3));
      for (int i = 0; i < nr; i++) {
        const jmd::Cplx v = j.h[i][a];
        j.h[i][c] = turn == 0 ? v : turn == 1 ? jmd::Cplx{-v.re, -v.im} : jmd::Cplx{-v.im, v.re};
      }
    }
  } else if (kind == "large") {
    for (int i = 0; i < nr; i++)
      for (int c = 0; c < nt; c++) {
        const int64_t pick[4] = {32767, -32768, -32767, int64_t(rnd_val(15))};
        j.h[i][c] = {pick[rand(nr == kNrMax ? 3 : 4)], pick[rand(nr == kNrMax ? 3 : 4)]};
      }
    if (rand(2)) j.nv = 0xffffffffu - uint32_t(rand(1000));
  } else if (kind == "tiny") {
    for (int i = 0; i < nr; i++)
      for (int c = 0; c < nt; c++) j.h[i][c] = {rnd_val(1), rnd_val(1)};
    j.nv = uint32_t(rand(4));
  }
}

Job Bench::make_job(bool timing) {
  Job j;
  j.id = next_id_++;
  j.timing = timing;
  if (timing) {
    j.mode.nr = kNrMax;
    j.mode.nt = kNtMax;
  } else {
    j.mode.nr = int(rand_range(4, kNrMax));
    j.mode.nt = int(rand_range(2, std::min(kNtMax, j.mode.nr)));
  }
  static const char *kinds[] = {"random", "random", "random", "rank", "zero",
                                "nonoise", "ties", "large", "tiny"};
  const std::string kind = timing ? std::string("random") : std::string(kinds[rand(9)]);
  // half of the large channels get the biggest norms: all feeds and QPSK
  const bool biggest = kind == "large" && rand(2);
  if (biggest) {
    j.mode.nr = kNrMax;
    j.mode.nt = int(rand_range(2, kNtMax));
  }
  j.mod_code = biggest ? 0 : int(rand(3));
  j.mode.mod = j.mod_code;
  j.k_code = int(rand(kBuild.k_max == 16 ? 3 : 2));
  j.mode.k = 4 << j.k_code;
  j.mode.llr_scale = int(rand(256));
  j.mode.clamp = int(rand(128));
  j.bank = int(rand(2));
  j.seq = int(rand(16));
  fill_channel(j, kind);
  build_expect(j);
  build_beats(j);
  j.stale_planned = !timing && rand(8) == 0;
  return j;
}

void Bench::check_write(Job &j, int store, int half, const Bits &seen) {
  const int index = j.writes;
  int want_store = 0;
  int want_half = 0;
  if (index < 2) {
    want_half = index;
  } else if (index < kWrites - 1) {
    want_store = index - 1;
  } else {
    want_store = kStoreSoft;
  }
  char buf[256];
  if (index >= kWrites) {
    fail(j, "extra write", "");
    return;
  }
  if (store != want_store || (want_store == 0 && half != want_half)) {
    std::snprintf(buf, sizeof buf, "expected store %d half %d, seen store %d half %d", want_store,
                  want_half, store, half);
    fail(j, "write order", buf);
  } else if (!(seen == j.expect[index])) {
    // report the first differing field
    std::string detail;
    const Bits &e = j.expect[index];
    if (index < 2) {
      for (int p = 0; p < kHalfBits; p += 32)
        if (e.get(p, 32) != seen.get(p, 32)) {
          std::snprintf(buf, sizeof buf, "Q^H half %d row %d feed %d: expected %08" PRIx64
                        " seen %08" PRIx64, index, p / 32 / kNrMax, (p / 32) % kNrMax,
                        e.get(p, 32), seen.get(p, 32));
          detail = buf;
          break;
        }
    } else if (index < kWrites - 1) {
      const int r = kLevels - 1 - (index - 2);
      if (e.get(0, 54) != seen.get(0, 54)) {
        std::snprintf(buf, sizeof buf, "row %d rd/rd2: expected %" PRId64 "/%" PRIu64
                      " seen %" PRId64 "/%" PRIu64, r, int64_t(e.get(36, 18)), e.get(0, 36),
                      int64_t(seen.get(36, 18)), seen.get(0, 36));
        detail = buf;
      } else {
        for (int c = 0; c < kLevels; c++)
          if (e.get(54 + 18 * c, 18) != seen.get(54 + 18 * c, 18)) {
            std::snprintf(buf, sizeof buf, "row %d u[%d]: expected %" PRId64 " seen %" PRId64, r,
                          c, sext(e.get(54 + 18 * c, 18), 18), sext(seen.get(54 + 18 * c, 18), 18));
            detail = buf;
            break;
          }
      }
      if (detail.empty()) detail = "row " + std::to_string(r) + ": unused bits set";
    } else {
      std::snprintf(buf, sizeof buf, "soft store: expected %016" PRIx64 "%016" PRIx64
                    " seen %016" PRIx64 "%016" PRIx64, e.get(64, 64), e.get(0, 64),
                    seen.get(64, 64), seen.get(0, 64));
      detail = buf;
    }
    fail(j, "data", detail);
  }
  stats_.checked_writes++;
  j.writes++;
}

// Inputs for the next cycle, set right after the rising edge
void Bench::drive() {
  // one reset while a job runs, in the second half of the run; the jobs held
  // then are lost
  if (reset_left_ > 0 && --reset_left_ == 0) {
    top_->i_rst_n = 1;
    reset_done_ = true;
  } else if (!reset_done_ && reset_left_ == 0 && stats_.jobs >= target_jobs_ / 2 &&
             !held_.empty() && rand(64) == 0) {
    top_->i_rst_n = 0;
    reset_left_ = 4;
    stats_.dropped = int(held_.size());
    held_.clear();
    rd_pipe_.assign(kHbufLatency, {-1, -1});
    start_next_ = false;
  }
  // job start, one cycle after the grant
  top_->i_job_start = 0;
  if (start_next_) {
    top_->i_job_start = 1;
    top_->i_job = pack_job(start_job_);
    start_next_ = false;
  } else {
    top_->i_job = rng_();
  }

  // channel buffer data two cycles after the read
  const auto &head = rd_pipe_.front();
  if (head.second >= 0) {
    Job *j = held_by_ctx(head.first);
    for (int w = 0; w < 4; w++) {
      uint32_t v = uint32_t(rng_());
      if (j && 4 * head.second + w < int(j->beats.size())) v = j->beats[4 * head.second + w];
      top_->i_hbuf_rd_data[w] = v;
    }
  } else {
    for (int w = 0; w < 4; w++) top_->i_hbuf_rd_data[w] = uint32_t(rng_());
  }

  // write backpressure: phases of always ready, random and long stalls
  if (cycle_ % 512 == 0) ready_mode_ = int(rand(4));
  bool ready = true;
  if (!quiet_ready_) {
    switch (ready_mode_) {
      case 1: ready = rand(4) != 0; break;
      case 2: ready = rand(3) == 0; break;
      case 3: ready = (cycle_ / 40) % 3 != 0; break;
      default: break;
    }
  }
  top_->i_wr_ready = ready;

  // stale epochs
  for (auto &j : held_)
    if (j.stale_planned && !j.retired && !j.stale &&
        (j.stale_at == cycle_ || (j.stale_write >= 0 && j.writes == j.stale_write &&
                                  (j.writes > 0 || top_->o_wr_valid)))) {
      if (j.writes > 0 || top_->o_wr_valid) stats_.stale_in_writes++;
      epoch_[j.ctx] = (epoch_[j.ctx] + 1) & 15;
      j.stale = true;
    }
  for (int c = 0; c < kNumCtx; c++) top_->i_ctx_epoch[c] = epoch_[c];
}

// Outputs before the rising edge
void Bench::sample() {
  if (!top_->i_rst_n) {
    // the reset is synchronous, so the outputs are quiet from its first edge on
    if (reset_left_ < 4 &&
        (top_->o_wr_valid || top_->o_done || top_->o_hbuf_rd || top_->o_hbuf_free)) {
      stats_.failures++;
      std::printf("FAIL seed %" PRIu64 " cycle %ld: output active during reset\n", seed_, cycle_);
    }
    rd_pipe_.push_back({-1, -1});
    while (rd_pipe_.size() > kHbufLatency) rd_pipe_.pop_front();
    last_grant_ = cycle_;
    return;
  }
  // busy per context, from the cycle after the start until completion
  auto held_mask = [&]() {
    uint32_t mask = 0;
    for (auto &j : held_)
      if (!j.retired && j.start_cycle >= 0 && cycle_ > j.start_cycle) mask |= 1u << j.ctx;
    return mask;
  };
  uint32_t busy_expect = held_mask();
  const uint32_t busy_seen = uint32_t(top_->o_ctx_busy);

  // channel reads
  int rd_ctx = -1, rd_beat = -1;
  if (top_->o_hbuf_rd) {
    rd_ctx = top_->o_hbuf_rd_ctx;
    rd_beat = top_->o_hbuf_rd_beat;
    Job *j = held_by_ctx(rd_ctx);
    if (!j || j->start_cycle < 0) {
      stats_.failures++;
      std::printf("FAIL seed %" PRIu64 " cycle %ld: read of context %d without a running job\n",
                  seed_, cycle_, rd_ctx);
    } else {
      if (j->freed || rd_beat != j->beats_read || 4 * rd_beat >= int(j->beats.size()))
        fail(*j, "channel read", "beat " + std::to_string(rd_beat));
      j->beats_read++;
    }
  }
  rd_pipe_.push_back({rd_ctx, rd_beat});
  while (rd_pipe_.size() > kHbufLatency) rd_pipe_.pop_front();

  if (top_->o_hbuf_free) {
    Job *j = held_by_ctx(top_->o_hbuf_free_ctx);
    if (!j || j->freed || 4 * j->beats_read != int(j->beats.size()))
      std::printf("FAIL seed %" PRIu64 " cycle %ld: buffer free of context %d\n", seed_, cycle_,
                  int(top_->o_hbuf_free_ctx)), stats_.failures++;
    else
      j->freed = true;
  }

  // writes
  if (top_->o_wr_valid && !top_->i_wr_ready) stats_.held_cycles++;
  if (top_->o_wr_valid && top_->i_wr_ready) {
    Job *j = held_by_ctx(top_->o_wr_ctx);
    if (!j) {
      stats_.failures++;
      std::printf("FAIL seed %" PRIu64 " cycle %ld: write for context %d without a job\n", seed_,
                  cycle_, int(top_->o_wr_ctx));
    } else {
      if (j->stale) fail(*j, "write after the epoch changed", "");
      if (int(top_->o_wr_bank) != j->bank) fail(*j, "write bank", "");
      Bits seen;
      for (int w = 0; w < kHalfWords; w++) seen.w[w] = top_->o_wr_data[w];
      check_write(*j, top_->o_wr_store, top_->o_wr_half, seen);
    }
  }

  // completion
  if (top_->o_done) {
    Job *j = held_by_ctx(top_->o_done_ctx);
    if (!j) {
      stats_.failures++;
      std::printf("FAIL seed %" PRIu64 " cycle %ld: done for context %d without a job\n", seed_,
                  cycle_, int(top_->o_done_ctx));
    } else {
      if (j->stale) fail(*j, "done after the epoch changed", "");
      if (j->writes != kWrites) fail(*j, "done before all writes", std::to_string(j->writes));
      if (int(top_->o_done_bank) != j->bank) fail(*j, "done bank", "");
      if (!j->freed) fail(*j, "done before the buffer was freed", "");
      // the count starts when the engine takes the job, which is the start
      // cycle when the engine was idle
      const int cycles = int(cycle_ - j->start_cycle);
      const int counted = int(top_->o_done_cycles);
      if (j->alone ? counted != std::min(cycles, 1023) : counted > std::min(cycles, 1023))
        fail(*j, "done cycles", std::to_string(counted) + " vs " + std::to_string(cycles));
      if (j->timing) {
        stats_.timing_jobs++;
        stats_.worst_cycles = std::max(stats_.worst_cycles, cycles);
        if (cycles > kQrBudget)
          fail(*j, "QR time", std::to_string(cycles) + " cycles for " + std::to_string(kNrMax) +
                                  " x " + std::to_string(kNtMax) + ", budget " +
                                  std::to_string(kQrBudget));
      }
      j->retired = true;
      stats_.done++;
    }
  }

  // a stale job retires silently: its context goes idle
  for (auto &j : held_) {
    if (j.retired || !(busy_expect >> j.ctx & 1) || (busy_seen >> j.ctx & 1)) continue;
    if (j.stale && j.freed) {
      j.retired = true;
      stats_.stale++;
    }
  }
  busy_expect = held_mask();
  if (busy_seen != busy_expect && !top_->o_done) {
    stats_.failures++;
    if (stats_.failures <= 10)
      std::printf("FAIL seed %" PRIu64 " cycle %ld: context busy %x, expected %x\n", seed_, cycle_,
                  busy_seen, busy_expect);
  }
  held_.erase(std::remove_if(held_.begin(), held_.end(), [](const Job &j) { return j.retired; }),
              held_.end());

  // job start bookkeeping: the engine takes held jobs in grant order
  if (top_->i_job_start) {
    for (auto &j : held_)
      if (j.id == start_job_.id) j.start_cycle = cycle_;
  }

  // grant a job: ready high, no grant in the last three cycles
  if (pending_.empty() && stats_.jobs < target_jobs_) {
    const bool timing = stats_.jobs % 16 == 5;
    pending_.push_back(make_job(timing));
    const Job &j = pending_.back();
    stats_.jobs++;
    stats_.deficient_jobs += j.deficient > 0;
    stats_.saturated_jobs += j.saturated > 0;
    stats_.tie_jobs += j.kind == "ties";
  }
  if (!pending_.empty() && top_->o_qr_ready && cycle_ - last_grant_ >= 4 && rand(4) == 0) {
    Job &j = pending_.front();
    const bool idle = held_.empty();
    // timing jobs run alone with the writes never held
    if (!j.timing || idle) {
      bool ctx_free = !held_by_ctx(j.ctx);
      if (!ctx_free) j.ctx = int(rand(kNumCtx));
      if (!held_by_ctx(j.ctx)) {
        j.epoch = epoch_[j.ctx];
        j.alone = idle;
        if (j.stale_planned) {
          if (rand(2))
            j.stale_write = int(rand(kWrites));
          else
            j.stale_at = cycle_ + 2 + long(rand(j.mode.nr * j.mode.nt * 3));
        }
        start_job_ = j;
        start_next_ = true;
        last_grant_ = cycle_;
        held_.push_back(j);
        pending_.pop_front();
      }
    }
  }
  quiet_ready_ = false;
  for (auto &h : held_)
    if (h.timing) quiet_ready_ = true;
}

void Bench::tick() {
  top_->i_clk = 0;
  top_->eval();
  sample();
  top_->i_clk = 1;
  top_->eval();
  cycle_++;
  drive();
}

int Bench::run() {
  // reset
  top_->i_rst_n = 0;
  top_->i_clk = 0;
  top_->i_job_start = 0;
  top_->i_wr_ready = 0;
  for (int c = 0; c < kNumCtx; c++) top_->i_ctx_epoch[c] = 0;
  for (int i = 0; i < 8; i++) {
    top_->i_clk = 0;
    top_->eval();
    top_->i_clk = 1;
    top_->eval();
  }
  top_->i_rst_n = 1;
  rd_pipe_.assign(kHbufLatency, {-1, -1});
  drive();

  const long limit = long(target_jobs_) * 3000 + 10000;
  while ((stats_.jobs < target_jobs_ || !pending_.empty() || !held_.empty()) && cycle_ < limit &&
         stats_.failures < 50)
    tick();
  for (int i = 0; i < 20; i++) tick();

  if (cycle_ >= limit) {
    stats_.failures++;
    std::printf("FAIL seed %" PRIu64 ": time-out after %ld cycles with %zu jobs held\n", seed_,
                cycle_, held_.size());
  }
  if (stats_.timing_jobs == 0) {
    stats_.failures++;
    std::printf("FAIL seed %" PRIu64 ": no %d x %d timing job ran\n", seed_, kNrMax, kNtMax);
  }
  if (target_jobs_ >= 100 && !reset_done_) {
    stats_.failures++;
    std::printf("FAIL seed %" PRIu64 ": the reset in the middle of the run never came\n", seed_);
  }
  // a long run must have reached every special case
  // R' cannot reach its limit with eight feeds, so that case is a full-build one
  const bool saturation_reachable = kNrMax == 16;
  if (target_jobs_ >= 100 && (stats_.deficient_jobs == 0 ||
                              (saturation_reachable && stats_.saturated_jobs == 0) ||
                              stats_.tie_jobs == 0 || stats_.stale == 0 ||
                              stats_.stale_in_writes == 0 || stats_.held_cycles == 0)) {
    stats_.failures++;
    std::printf("FAIL seed %" PRIu64 ": a special case was never reached\n", seed_);
  }
  std::printf("seed %" PRIu64 ": %d jobs with a deficient column, %d with R' saturated, %d with "
              "tied columns, %d stale (%d of them during write-back), %ld held write cycles, "
              "%d jobs dropped by the reset\n",
              seed_, stats_.deficient_jobs, stats_.saturated_jobs, stats_.tie_jobs, stats_.stale,
              stats_.stale_in_writes, stats_.held_cycles, stats_.dropped);
  std::printf("seed %" PRIu64 ": %d jobs, %d done, %d stale, %d writes checked, %d timing jobs, "
              "worst %d x %d time %d cycles (budget %d), %ld cycles\n",
              seed_, stats_.jobs, stats_.done, stats_.stale, stats_.checked_writes,
              stats_.timing_jobs, kNrMax, kNtMax, stats_.worst_cycles, kQrBudget, cycle_);
  top_->final();
  return stats_.failures;
}

}  // namespace

int main(int argc, char **argv) {
  uint64_t seed = 1;
  int jobs = 200;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+jobs=", 6)) jobs = std::atoi(argv[i] + 6);
  }
  Bench bench(seed, jobs, argc, argv);
  const int failures = bench.run();
  if (failures) {
    std::printf("FAIL: %d mismatches\n", failures);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
