// A priori LLR source: the decoders' a priori stream with per-context credits
#include "tb_apriori.h"

#include <algorithm>
#include <cmath>
#include <string>

namespace tb {

AprioriSource::AprioriSource(Env &env, int num_ctx)
    : hold(num_ctx, false),
      budget(num_ctx, -1),
      overrun(num_ctx, false),
      ends_ahead(num_ctx, 4),
      credit_limit(num_ctx, 1 << 30),
      stored(num_ctx, 0),
      dropped(num_ctx, 0),
      credit_total(num_ctx, 0),
      cut(num_ctx, 0),
      since_clear(num_ctx, 0),
      env_(env),
      num_ctx_(num_ctx),
      queue_(num_ctx),
      credits_(num_ctx, 0),
      enabled_(num_ctx, false),
      clears_(num_ctx, 0),
      ends_(num_ctx, 0),
      last_beat_(num_ctx, -1000),
      last_frame_(num_ctx, -1) {}

size_t AprioriSource::queued() const {
  size_t n = 0;
  for (const auto &q : queue_) n += q.size();
  return n;
}

long AprioriSource::queued_beats(int ctx) const {
  long n = 0;
  for (const Pending &b : queue_[ctx]) n += b.beats() - b.next;
  return n;
}

void AprioriSource::push(int ctx, long block, const std::vector<int8_t> &llrs) {
  if (llrs.empty()) env_.fail("a priori block " + std::to_string(block) + " of context " + std::to_string(ctx) +
                              " has no LLRs, so it has no beat to send");
  Pending b;
  b.block = block;
  b.llrs = llrs;
  queue_[ctx].push_back(std::move(b));
}

void AprioriSource::discard(int ctx) {
  queue_[ctx].clear();
  if (have_ && current_.ctx == ctx && current_.block >= 0) have_ = false;
}

void AprioriSource::force_beat(int ctx, bool last, uint32_t keep) {
  Beat b;
  b.ctx = ctx;
  b.last = last;
  b.keep = keep;
  for (auto &w : b.data) w = uint32_t(env_.rng()());
  forced_.push_back(b);
}

void AprioriSource::end_open(int ctx) {
  if (queue_[ctx].empty() || queue_[ctx].front().next == 0) return;
  queue_[ctx].pop_front();
  cut[ctx]++;
}

bool AprioriSource::pick(Beat &beat) {
  if (!forced_.empty()) {
    beat = forced_.front();
    forced_.pop_front();
    return true;
  }
  if (env_.chance(idle_p)) return false;
  const long frame = env_.cycle() / 4;
  if (frame_beats > 0) {
    if (frame != frame_) {
      frame_ = frame;
      allowance_ = std::min(allowance_ + frame_beats, std::ceil(frame_beats));
    }
    if (allowance_ < 1.0) return false;
  }

  const int start = round_robin ? rr_ : env_.uniform(0, num_ctx_ - 1);
  for (int n = 0; n < num_ctx_; n++) {
    const int c = (start + n) % num_ctx_;
    if (queue_[c].empty() || hold[c] || budget[c] == 0) continue;
    if (credits_[c] <= 0 && !overrun[c]) continue;
    if (env_.cycle() - last_beat_[c] < spacing) continue;
    if (frame_beats > 0 && last_frame_[c] == frame) continue;
    const Pending &b = queue_[c].front();
    if (b.next == b.beats() - 1 && ends_[c] >= ends_ahead[c]) continue;
    rr_ = (c + 1) % num_ctx_;
    if (frame_beats > 0) {
      allowance_ -= 1.0;
      last_frame_[c] = frame;
    }

    const int at = 16 * b.next;
    const int count = std::min<int>(16, int(b.llrs.size()) - at);
    beat.ctx = c;
    beat.block = b.block;
    beat.last = b.next == b.beats() - 1;
    beat.keep = beat.last && count < 16 ? (1u << count) - 1 : 0xFFFF;
    if (beat.last && count == 16 && env_.chance(zero_keep_p)) beat.keep = 0;
    if (!beat.last && env_.chance(junk_keep_p)) beat.keep = uint32_t(env_.rng()()) & 0xFFFF;
    for (int i = 0; i < 16; i++) {
      const uint8_t byte = i < count ? uint8_t(b.llrs[at + i]) : uint8_t(env_.rng()());
      if (i % 4 == 0) beat.data[i / 4] = 0;
      beat.data[i / 4] |= uint32_t(byte) << (8 * (i % 4));
    }
    return true;
  }
  return false;
}

void AprioriSource::drive(Ports &p) {
  p.apr_tvalid = false;
  if (env_.in_reset()) return;
  if (!have_) have_ = pick(current_);
  if (!have_) return;
  p.apr_tvalid = true;
  p.apr_tdest = uint32_t(current_.ctx);
  p.apr_tdata = current_.data;
  p.apr_tkeep = current_.keep;
  p.apr_tlast = current_.last;
}

void AprioriSource::sample(const Ports &p) {
  if (!p.rst_n) have_ = false;
  // o_active low ends every block sent so far and clears every credit
  if (!p.rst_n || !p.active) {
    for (int c = 0; c < num_ctx_; c++) {
      credits_[c] = 0;
      enabled_[c] = false;
      since_clear[c] = 0;
      ends_[c] = 0;
      end_open(c);
    }
  }
  if (!p.rst_n) return;

  int uncredited = -1;
  if (p.apr_tvalid && p.apr_tready && have_) {
    const Beat b = current_;
    have_ = false;
    beats_sent++;
    last_beat_[b.ctx] = env_.cycle();
    if (credits_[b.ctx] > 0) {
      credits_[b.ctx]--;
      stored[b.ctx]++;
      since_clear[b.ctx]++;
      if (b.last) ends_[b.ctx]++;
    } else {
      dropped[b.ctx]++;
      uncredited = b.ctx;
    }
    if (b.block >= 0) {
      if (queue_[b.ctx].empty() || queue_[b.ctx].front().block != b.block)
        env_.fail("a priori source: beat of block " + std::to_string(b.block) + " of context " +
                  std::to_string(b.ctx) + " is not at the head of its queue");
      Pending &head = queue_[b.ctx].front();
      if (budget[b.ctx] > 0) budget[b.ctx]--;
      if (++head.next == head.beats()) queue_[b.ctx].pop_front();
    }
    if (on_beat) on_beat(b.ctx, b.block, b.last, env_.cycle());
    env_.progress();
  }

  if (p.acr_valid) {
    const int c = int(p.acr_ctx);
    const std::string who = "a priori credit message for context " + std::to_string(c);
    if (c >= num_ctx_) env_.fail(who + ", which does not exist");
    if (p.acr_clear) {
      if (p.acr_count != 0) env_.fail(who + ": a clear with count " + std::to_string(p.acr_count));
      credits_[c] = 0;
      enabled_[c] = false;
      since_clear[c] = 0;
      ends_[c] = 0;
      clears_[c]++;
      end_open(c);
    } else {
      if (p.acr_count == 0) env_.fail(who + ": a grant of 0 credits");
      if (!enabled_[c]) env_.fail(who + " while the context is not enabled or after its clear");
      if (uncredited == c) ambiguous++;
      credits_[c] += int(p.acr_count);
      credit_total[c] += p.acr_count;
      if (credits_[c] > credit_limit[c])
        env_.fail(who + ": unspent credit " + std::to_string(credits_[c]) +
                  " exceeds the a priori space the context can hold (" + std::to_string(credit_limit[c]) + ")");
    }
  }
}

}  // namespace tb
