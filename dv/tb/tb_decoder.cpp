// LLR sinks: one credit source per context on i_lcr, shared TREADY
#include "tb_decoder.h"

#include <algorithm>

namespace tb {

Decoders::Decoders(Env &env, int num_ctx, Scoreboard &scoreboard)
    : window(num_ctx, 256),
      withhold(num_ctx, false),
      aborts_expected(num_ctx, 0),
      aborts(num_ctx, 0),
      beats(num_ctx, 0),
      env_(env),
      num_ctx_(num_ctx),
      scoreboard_(scoreboard),
      outstanding_(num_ctx, 0) {}

void Decoders::drive(Ports &p) {
  p.lcr_valid = false;
  p.llr_tready = !env_.in_reset() && (tready_p >= 1.0 || env_.chance(tready_p));
  if (!p.llr_tready) tready_low++;
  if (env_.in_reset()) return;

  if (!forced_.empty()) {
    p.lcr_valid = true;
    p.lcr_ctx = uint32_t(forced_.front().ctx);
    p.lcr_count = uint32_t(forced_.front().count);
    return;
  }
  if (!env_.ports().active) return;
  for (int n = 0; n < num_ctx_; n++) {
    const int c = (rr_ + n) % num_ctx_;
    if (withhold[c]) continue;
    const int want = std::min(window[c], 65535) - outstanding_[c];
    if (want <= 0) continue;
    rr_ = (c + 1) % num_ctx_;
    p.lcr_valid = true;
    p.lcr_ctx = uint32_t(c);
    p.lcr_count = uint32_t(std::min(want, 255));
    return;
  }
}

void Decoders::sample(const Ports &p) {
  // o_active low returns every credit and ends every open block
  if (!p.rst_n || !p.active) {
    if (was_active_)
      for (int c = 0; c < num_ctx_; c++) scoreboard_.abort(c);
    std::fill(outstanding_.begin(), outstanding_.end(), 0);
  }
  was_active_ = p.rst_n && p.active;
  if (!p.rst_n) return;

  if (p.llr_tvalid && p.llr_tready) {
    const int c = int(p.llr_tid);
    if (c >= num_ctx_) env_.fail("LLR beat with TID " + std::to_string(c) + ", no such context");
    if (outstanding_[c] <= 0)
      env_.fail("ctx=" + std::to_string(c) + ": LLR beat sent without a credit");
    outstanding_[c]--;
    beats[c]++;
    scoreboard_.beat(p);
    env_.progress();
  }

  // A grant counts from the next cycle, so a beat never rides on the grant beside it
  if (p.lcr_valid) {
    outstanding_[p.lcr_ctx] += int(p.lcr_count);
    if (!forced_.empty() && int(p.lcr_ctx) == forced_.front().ctx) forced_.pop_front();
  }

  if (p.lab_valid) {
    const int c = int(p.lab_ctx);
    if (c >= num_ctx_) env_.fail("LLR abort for context " + std::to_string(c) + ", no such context");
    if (aborts_expected[c] <= 0)
      env_.fail("ctx=" + std::to_string(c) + ": LLR abort with no reset or drain completing");
    aborts_expected[c]--;
    aborts[c]++;
    scoreboard_.abort(c);
  }
}

}  // namespace tb
