// Sample stream source with per-context credits
#include "tb_channelizer.h"

#include <numeric>

namespace tb {

Channelizer::Channelizer(Env &env, int num_ctx)
    : hold(num_ctx, false),
      credit_limit(num_ctx, 1 << 30),
      sent(num_ctx, 0),
      credit_total(num_ctx, 0),
      env_(env),
      num_ctx_(num_ctx),
      queue_(num_ctx),
      violations_(num_ctx),
      credits_(num_ctx, 0),
      enabled_(num_ctx, false),
      clears_(num_ctx, 0) {}

size_t Channelizer::queued() const {
  size_t n = 0;
  for (const auto &q : queue_) n += q.size();
  return n;
}

void Channelizer::inject(int ctx, Violation v, int other_ctx, long at) {
  violations_[ctx].push_back(Pending{v, other_ctx, at});
}

void Channelizer::add_vector(const SampleVector &v, bool invert_first, bool forced) {
  Beat first;
  first.tdest = uint32_t(v.ctx);
  first.tuser = 2 | uint32_t(v.first != invert_first);
  first.tlast = env_.chance(first_tlast_p);
  for (int f = 0; f < 8; f++) first.data[f] = v.feeds[f];
  first.credit_ctx = forced ? -1 : v.ctx;
  first.vector = v;
  Beat second;
  second.tdest = uint32_t(v.ctx);
  second.tuser = env_.chance(second_user_p) ? 1 : 0;
  second.tlast = v.last;
  for (int f = 0; f < 8; f++) second.data[f] = v.feeds[8 + f];
  second.vector_end = true;
  second.gap_before = env_.chance(beat_gap_p);
  second.vector = v;
  beats_.push_back(first);
  beats_.push_back(second);
}

void Channelizer::force_beat(int tdest, int tuser, bool tlast) {
  Beat b;
  b.tdest = uint32_t(tdest);
  b.tuser = uint32_t(tuser);
  b.tlast = tlast;
  for (int f = 0; f < 8; f++) b.data[f] = uint32_t(env_.rng()());
  forced_beats_.push_back(b);
}

bool Channelizer::start_next() {
  if (!forced_beats_.empty()) {
    beats_.push_back(forced_beats_.front());
    forced_beats_.pop_front();
    return true;
  }
  if (!forced_.empty()) {
    add_vector(forced_.front(), false, true);
    forced_.pop_front();
    return true;
  }
  if (!partials_.empty()) {
    const int c = partials_.front();
    if (credits_[c] < 1) return false;
    partials_.pop_front();
    Beat b;
    b.tdest = uint32_t(c);
    b.tuser = 2;
    for (int f = 0; f < 8; f++) b.data[f] = uint32_t(env_.rng()());
    b.credit_ctx = c;
    beats_.push_back(b);
    return true;
  }
  if (env_.chance(idle_p)) return false;

  // Round robin over contexts that have a vector and the credit for its first beats
  for (int n = 0; n < num_ctx_; n++) {
    const int c = (rr_ + n) % num_ctx_;
    if (queue_[c].empty() || hold[c]) continue;
    const bool violate = !violations_[c].empty() && sent[c] >= violations_[c].front().at;
    int need = 1;
    if (violate) {
      const Violation k = violations_[c].front().kind;
      if (k == Violation::tdest_mismatch || k == Violation::restart_first) need = 2;
    }
    if (credits_[c] < need) continue;
    rr_ = (c + 1) % num_ctx_;

    bool invert = false;
    if (violate) {
      const Pending pv = violations_[c].front();
      violations_[c].pop_front();
      violations_sent++;
      const SampleVector &v = queue_[c].front();
      Beat b;
      b.tdest = uint32_t(c);
      for (int f = 0; f < 8; f++) b.data[f] = uint32_t(env_.rng()());
      switch (pv.kind) {
        case Violation::orphan_second:
          b.tuser = 0;
          beats_.push_back(b);
          break;
        case Violation::tdest_mismatch: {
          b.tuser = 2 | uint32_t(v.first);
          b.credit_ctx = c;
          beats_.push_back(b);
          Beat wrong;
          wrong.tdest = uint32_t(pv.other);
          wrong.tuser = 0;
          for (int f = 0; f < 8; f++) wrong.data[f] = uint32_t(env_.rng()());
          beats_.push_back(wrong);
          break;
        }
        case Violation::restart_first:
          b.tuser = 2 | uint32_t(v.first);
          b.credit_ctx = c;
          beats_.push_back(b);
          break;
        case Violation::first_flag:
          invert = true;
          break;
      }
    }
    add_vector(queue_[c].front(), invert, false);
    queue_[c].pop_front();
    return true;
  }
  return false;
}

void Channelizer::drive(Ports &p) {
  p.smp_tvalid = false;
  if (env_.in_reset()) return;
  if (beats_.empty() && !start_next()) return;
  Beat &b = beats_.front();
  if (b.gap_before) {
    b.gap_before = false;
    return;
  }
  p.smp_tvalid = true;
  p.smp_tdest = b.tdest;
  p.smp_tuser = b.tuser;
  p.smp_tlast = b.tlast;
  p.smp_tdata = b.data;
}

void Channelizer::sample(const Ports &p) {
  if (!p.rst_n || !p.active) {
    for (int c = 0; c < num_ctx_; c++) {
      credits_[c] = 0;
      enabled_[c] = false;
    }
    if (!p.rst_n) beats_.clear();
  }
  if (!p.rst_n) return;

  if (p.smp_tvalid && p.smp_tready) {
    const Beat b = beats_.front();
    beats_.pop_front();
    beats_sent++;
    if (b.credit_ctx >= 0) {
      if (credits_[b.credit_ctx] <= 0)
        env_.fail("channelizer: sent a vector of context " + std::to_string(b.credit_ctx) +
                  " without credit");
      credits_[b.credit_ctx]--;
    }
    if (b.vector_end) {
      vectors_sent++;
      sent[b.vector.ctx]++;
      if (on_sent) on_sent(b.vector, env_.cycle());
    }
    env_.progress();
  }

  if (p.scr_valid) {
    const int c = int(p.scr_ctx);
    const std::string who = "credit message for context " + std::to_string(c);
    if (c >= num_ctx_) env_.fail(who + ", which does not exist");
    if (p.scr_clear) {
      if (p.scr_count != 0) env_.fail(who + ": a clear with count " + std::to_string(p.scr_count));
      credits_[c] = 0;
      enabled_[c] = false;
      clears_[c]++;
    } else {
      if (p.scr_count == 0) env_.fail(who + ": a grant of 0 credits");
      if (!enabled_[c]) env_.fail(who + " while the context is not enabled or after its clear");
      credits_[c] += int(p.scr_count);
      credit_total[c] += p.scr_count;
      if (credits_[c] > credit_limit[c])
        env_.fail(who + ": unspent credit " + std::to_string(credits_[c]) +
                  " exceeds the sample space the context can hold (" +
                  std::to_string(credit_limit[c]) + ")");
    }
  }
}

}  // namespace tb
