// Per-context LLR scoreboard
#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "jmd_model.h"
#include "tb_env.h"

namespace tb {

struct ExpectedBlock {
  int ctx = 0;
  long id = 0;    // harness block number
  int desc = 0;   // descriptor index since the context was enabled
  jmd::Mode mode;
  int len = 0;
  bool apri = false;
  std::vector<int8_t> llrs;  // every vector's LLRs in order
  bool may_drop = false;
  // Filled in as the block leaves
  size_t offset = 0;
  long first_cycle = -1;
};

class Scoreboard {
 public:
  Scoreboard(Env &env, int num_ctx);

  void expect(ExpectedBlock block);
  // One accepted LLR beat
  void beat(const Ports &ports);
  // The sink discarded the context's open block
  void abort(int ctx);

  // Marks every block now expected for the context as one that may be lost
  void allow_drop(int ctx);
  // Removes the blocks still expected for the context and returns how many;
  // a block that may not be lost fails the run
  int flush(int ctx, const char *why);

  size_t pending(int ctx) const { return queue_[ctx].size(); }
  size_t pending() const;
  bool open(int ctx) const { return !queue_[ctx].empty() && queue_[ctx].front().offset > 0; }
  const ExpectedBlock *head(int ctx) const { return queue_[ctx].empty() ? nullptr : &queue_[ctx].front(); }

  std::vector<long> blocks_done;
  std::vector<long> vectors_done;
  std::vector<long> beats;
  std::vector<long> aborted;
  std::function<void(const ExpectedBlock &, long cycle)> on_block_done;
  // The last LLR of a flagged block left
  std::function<void(int ctx)> on_flagged_done;

 private:
  Env &env_;
  int num_ctx_;
  std::vector<std::deque<ExpectedBlock>> queue_;
};

}  // namespace tb
