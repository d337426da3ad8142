// LLR sinks: one credit source per context on i_lcr, shared TREADY
#pragma once
#include <cstdint>
#include <deque>
#include <vector>

#include "tb_env.h"
#include "tb_scoreboard.h"

namespace tb {

class Decoders : public Agent {
 public:
  Decoders(Env &env, int num_ctx, Scoreboard &scoreboard);

  // Beats a sink keeps granted ahead (at most 65535)
  std::vector<int> window;
  // A withholding sink grants nothing more until released
  std::vector<bool> withhold;
  double tready_p = 1.0;
  // Aborts are accepted only for contexts the test expects one on
  std::vector<int> aborts_expected;

  // Grants credits in the next cycle whatever the state of o_active
  void force_grant(int ctx, int count) { forced_.push_back({ctx, count}); }
  int granted(int ctx) const { return outstanding_[ctx]; }

  std::vector<long> aborts;
  std::vector<long> beats;
  long tready_low = 0;

  void drive(Ports &ports) override;
  void sample(const Ports &ports) override;

 private:
  struct Grant {
    int ctx;
    int count;
  };

  Env &env_;
  int num_ctx_;
  Scoreboard &scoreboard_;
  std::vector<int> outstanding_;
  std::deque<Grant> forced_;
  int rr_ = 0;
  bool was_active_ = false;
};

}  // namespace tb
