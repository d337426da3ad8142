// A priori LLR source: the decoders' a priori stream with per-context credits
#pragma once
#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "tb_env.h"

namespace tb {

class AprioriSource : public Agent {
 public:
  AprioriSource(Env &env, int num_ctx);

  // Queues the a priori LLRs of one block in beats of 16. TKEEP marks the
  // LLRs of the last beat, and the bytes above them carry junk.
  void push(int ctx, long block, const std::vector<int8_t> &llrs);
  // Drops the context's queued blocks, the one being sent included
  void discard(int ctx);
  // Credits may arrive from now on (the ENABLE write was posted)
  void expect_credits(int ctx) { enabled_[ctx] = true; }
  // Sends one beat of junk at the next opportunity, with or without credit
  void force_beat(int ctx, bool last, uint32_t keep = 0xFFFF);
  // A flagged block of the context has left, so its a priori block end is gone
  void release(int ctx) { ends_[ctx] = std::max(0, ends_[ctx] - 1); }

  size_t queued(int ctx) const { return queue_[ctx].size(); }
  size_t queued() const;
  long queued_beats(int ctx) const;
  int credits(int ctx) const { return credits_[ctx]; }
  long clears(int ctx) const { return clears_[ctx]; }
  bool busy() const { return !forced_.empty(); }

  // Traffic shape
  double idle_p = 0.0;
  // Contexts take turns in order, otherwise a random one goes first in each cycle
  bool round_robin = false;
  // Least cycles from one beat of a context to its next
  int spacing = 1;
  // Beats a frame of 4 cycles carries on average, each of another context;
  // no frame limit when 0
  double frame_beats = 0.0;
  // Chance of TKEEP 0 on a full last beat, which counts as 16 LLRs, and of
  // junk TKEEP on the other beats, which is not looked at
  double zero_keep_p = 0.0;
  double junk_keep_p = 0.0;
  std::vector<bool> hold;
  // Beats the context may still send, no limit when negative
  std::vector<long> budget;
  // The context sends whether or not it holds credit
  std::vector<bool> overrun;
  // Block ends a context may hold: a TLAST beat waits while that many blocks
  // have ended and their flagged blocks have not left
  std::vector<int> ends_ahead;
  // Largest unspent credit a context may hold (a priori space it can own)
  std::vector<int> credit_limit;

  // Statistics. A beat accepted while its context holds no credit is counted
  // in dropped, the others in stored.
  long beats_sent = 0;
  std::vector<long> stored;
  std::vector<long> dropped;
  std::vector<long> credit_total;
  std::vector<long> cut;  // blocks ended early by a clear or by o_active low
  // Beats stored since the context's last credit clear or o_active low
  std::vector<long> since_clear;
  // Uncredited beats accepted in the cycle of a grant for their context, whose
  // fate the harness cannot tell
  long ambiguous = 0;
  std::function<void(int ctx, long block, bool last, long cycle)> on_beat;

  void drive(Ports &ports) override;
  void sample(const Ports &ports) override;

 private:
  struct Pending {
    long block = 0;
    std::vector<int8_t> llrs;
    int next = 0;
    int beats() const { return int((llrs.size() + 15) / 16); }
  };
  struct Beat {
    int ctx = 0;
    long block = -1;  // -1 for a forced beat
    bool last = false;
    uint32_t keep = 0xFFFF;
    std::array<uint32_t, 4> data{};
  };

  bool pick(Beat &beat);
  void end_open(int ctx);

  Env &env_;
  int num_ctx_;
  std::vector<std::deque<Pending>> queue_;
  std::deque<Beat> forced_;
  std::vector<int> credits_;
  std::vector<bool> enabled_;
  std::vector<long> clears_;
  std::vector<int> ends_;
  std::vector<long> last_beat_;
  std::vector<long> last_frame_;
  long frame_ = -1;
  double allowance_ = 0.0;
  bool have_ = false;
  Beat current_;
  int rr_ = 0;
};

}  // namespace tb
