// Per-context LLR scoreboard
#include "tb_scoreboard.h"

#include <string>

namespace tb {

namespace {

std::string block_name(const ExpectedBlock &b) {
  return "ctx=" + std::to_string(b.ctx) + " block=" + std::to_string(b.id) +
         " (descriptor " + std::to_string(b.desc) + ", " + std::to_string(b.len) +
         " vectors, Nr " + std::to_string(b.mode.nr) + " Nt " + std::to_string(b.mode.nt) +
         " mod " + std::to_string(b.mode.mod) + " K " + std::to_string(b.mode.k) +
         (b.apri ? ", flagged)" : ")");
}

}  // namespace

Scoreboard::Scoreboard(Env &env, int num_ctx)
    : blocks_done(num_ctx, 0),
      vectors_done(num_ctx, 0),
      beats(num_ctx, 0),
      aborted(num_ctx, 0),
      env_(env),
      num_ctx_(num_ctx),
      queue_(num_ctx) {}

size_t Scoreboard::pending() const {
  size_t n = 0;
  for (const auto &q : queue_) n += q.size();
  return n;
}

void Scoreboard::expect(ExpectedBlock block) { queue_[block.ctx].push_back(std::move(block)); }

void Scoreboard::beat(const Ports &p) {
  const int c = int(p.llr_tid);
  if (c >= num_ctx_) env_.fail("LLR beat with TID " + std::to_string(c) + ", no such context");
  beats[c]++;
  if (queue_[c].empty())
    env_.fail("ctx=" + std::to_string(c) +
              ": LLR beat with no block expected (a duplicated block or another context's "
              "beat under this TID)");

  ExpectedBlock &b = queue_[c].front();
  if (b.offset == 0) b.first_cycle = env_.cycle();
  const size_t size = b.llrs.size();
  const int n = int(std::min<size_t>(16, size - b.offset));
  const uint32_t keep = n == 16 ? 0xFFFFu : (1u << n) - 1;
  const bool last = b.offset + n == size;
  const int lpv = b.mode.llrs_per_vector();
  const std::string where = block_name(b) + " beat " + std::to_string(b.offset / 16);

  if (p.llr_tkeep != keep)
    env_.fail(where + ": expected TKEEP " + hex(keep) + ", seen " + hex(p.llr_tkeep));
  if (p.llr_tlast != last)
    env_.fail(where + ": expected TLAST " + std::to_string(last) + ", seen " +
              std::to_string(p.llr_tlast));
  for (int i = 0; i < 16; i++) {
    const int seen = int8_t(p.llr_tdata[i / 4] >> (8 * (i % 4)));
    if (i >= n) {
      if (seen != 0)
        env_.fail(where + ": byte " + std::to_string(i) + " outside TKEEP is " +
                  std::to_string(seen) + ", expected 0");
      continue;
    }
    const size_t at = b.offset + i;
    const int expected = b.llrs[at];
    if (seen != expected)
      env_.fail(where + " vector=" + std::to_string(at / lpv) + " llr=" +
                std::to_string(at % lpv) + ": expected " + std::to_string(expected) +
                ", seen " + std::to_string(seen));
  }

  b.offset += n;
  if (last) {
    blocks_done[c]++;
    vectors_done[c] += b.len;
    if (on_block_done) on_block_done(b, env_.cycle());
    if (b.apri && on_flagged_done) on_flagged_done(c);
    queue_[c].pop_front();
  }
}

void Scoreboard::abort(int ctx) {
  aborted[ctx]++;
  if (!open(ctx)) return;
  const ExpectedBlock &b = queue_[ctx].front();
  if (!b.may_drop)
    env_.fail(block_name(b) + ": cut by an LLR abort after " + std::to_string(b.offset) +
              " of " + std::to_string(b.llrs.size()) + " LLRs");
  queue_[ctx].pop_front();
}

void Scoreboard::allow_drop(int ctx) {
  for (auto &b : queue_[ctx]) b.may_drop = true;
}

int Scoreboard::flush(int ctx, const char *why) {
  int n = 0;
  for (const auto &b : queue_[ctx]) {
    if (!b.may_drop)
      env_.fail(block_name(b) + ": lost (" + why + ") after " + std::to_string(b.offset) +
                " of " + std::to_string(b.llrs.size()) + " LLRs");
    n++;
  }
  queue_[ctx].clear();
  return n;
}

}  // namespace tb
