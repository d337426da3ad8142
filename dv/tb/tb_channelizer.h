// Sample stream source with per-context credits
#pragma once
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "tb_env.h"

namespace tb {

struct SampleVector {
  int ctx = 0;
  long block = 0;  // harness block number
  int index = 0;   // vector within the block
  bool first = false;
  bool last = false;
  std::array<uint32_t, 16> feeds{};  // I in bits 15:0, Q in 31:16
};

enum class Violation {
  orphan_second,   // a second beat with no first beat before it
  tdest_mismatch,  // a first beat, then a second beat of another context
  restart_first,   // a first beat, then a new first beat
  first_flag,      // the next vector's TUSER[0] inverted
};

class Channelizer : public Agent {
 public:
  Channelizer(Env &env, int num_ctx);

  void push(const SampleVector &v) { queue_[v.ctx].push_back(v); }
  size_t queued(int ctx) const { return queue_[ctx].size(); }
  size_t queued() const;
  // Drops the queued vectors of a context; a vector already started still ends
  void discard(int ctx) { queue_[ctx].clear(); }
  // Credits may arrive from now on (the ENABLE write was posted)
  void expect_credits(int ctx) {
    enabled_[ctx] = true;
    if (on_expect_credits) on_expect_credits(ctx);
  }
  // The other credit sidebands follow the same ENABLE
  std::function<void(int ctx)> on_expect_credits;
  // Sends one vector at the next opportunity whether or not it has credit
  void force(const SampleVector &v) { forced_.push_back(v); }
  // Sends a first beat of the context with its credit and no second beat, so
  // the vector stays partial until the next beat on the stream breaks it
  void partial(int ctx) { partials_.push_back(ctx); }
  // Sends one beat as given, without credit, at the next opportunity
  void force_beat(int tdest, int tuser, bool tlast);
  // Puts a protocol violation in front of the context's vector number `at`
  // (counted from the first vector sent), or its next vector when at is negative
  void inject(int ctx, Violation v, int other_ctx = 0, long at = -1);

  int credits(int ctx) const { return credits_[ctx]; }
  long clears(int ctx) const { return clears_[ctx]; }
  bool busy() const { return !beats_.empty(); }

  // Traffic shape
  double idle_p = 0.0;      // no vector starts in a cycle
  double beat_gap_p = 0.0;  // an idle cycle between a vector's two beats
  // Markers the block must ignore: TLAST on a first beat, TUSER[0] on a second beat
  double first_tlast_p = 0.0;
  double second_user_p = 0.0;
  std::vector<bool> hold;   // a held context sends nothing
  // Largest unspent credit a context may hold (sample space it can own)
  std::vector<int> credit_limit;

  // Statistics
  long beats_sent = 0;
  long vectors_sent = 0;
  std::vector<long> sent;
  std::vector<long> credit_total;
  long violations_sent = 0;
  // The second beat of a vector was accepted
  std::function<void(const SampleVector &, long cycle)> on_sent;

  void drive(Ports &ports) override;
  void sample(const Ports &ports) override;

 private:
  struct Beat {
    uint32_t tdest = 0;
    uint32_t tuser = 0;
    bool tlast = false;
    std::array<uint32_t, 8> data{};
    int credit_ctx = -1;  // a first beat consumes this context's credit
    bool vector_end = false;
    bool gap_before = false;
    SampleVector vector;
  };
  struct Pending {
    Violation kind;
    int other;
    long at;
  };

  bool start_next();
  void add_vector(const SampleVector &v, bool invert_first, bool forced);

  Env &env_;
  int num_ctx_;
  std::vector<std::deque<SampleVector>> queue_;
  std::vector<std::deque<Pending>> violations_;
  std::deque<SampleVector> forced_;
  std::deque<Beat> forced_beats_;
  std::deque<int> partials_;
  std::vector<int> credits_;
  std::vector<bool> enabled_;
  std::vector<long> clears_;
  std::deque<Beat> beats_;
  int rr_ = 0;
};

}  // namespace tb
