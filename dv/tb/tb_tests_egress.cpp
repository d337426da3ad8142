// Egress tests: other contexts at full rate while one LLR sink grants one beat at a time
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

#include "tb_tests.h"

namespace tb {
namespace {

using jmd::Mode;

// Context 0 trickles (one credit, then wait for its beat) on a 64QAM mode, so
// nearly every one of its words leaves in two picks. Contexts 1 and 2 run a
// mode of the given weight and must still get one vector per frame.
void trickle_run(Harness &h, const Mode &others_mode, const char *label) {
  h.dec.window[0] = 1;
  h.start();
  const Mode heavy = make_mode(h.build.nr_max, h.build.nt_max, 2, 4);
  h.setup(0, setup_of(heavy));
  const std::vector<int> others = {1, 2};
  for (int c : others) h.setup(c, setup_of(others_mode));

  for (int k = 0; k < 6; k++) h.send(0, 60, random_channel(h));
  h.env.wait_until([&] { return h.dec.beats[0] >= 8; }, 50000, "context 0 to start trickling");

  std::vector<std::pair<long, long>> done;
  long vectors = 0;
  h.sb.on_block_done = [&](const ExpectedBlock &b, long cycle) {
    if (b.ctx == 0) return;
    vectors += b.len;
    done.push_back({cycle, vectors});
  };
  const long beats_before = h.dec.beats[0];
  for (int k = 0; k < 8; k++)
    for (int c : others) h.send(c, 200, random_channel(h));
  h.env.wait_until([&] { return h.sb.pending(1) + h.sb.pending(2) == 0; }, 200000, "the other contexts' blocks");
  const long trickled = h.dec.beats[0] - beats_before;
  h.sb.on_block_done = nullptr;

  const size_t first = 2, last = done.size() - 2;
  const long cycles = done[last].first - done[first].first;
  const long counted = done[last].second - done[first].second;
  std::printf("%s: other contexts at %.3f cycles per vector while context 0 trickled %ld beats\n", label,
              double(cycles) / double(counted), trickled);
  if (trickled < 16) h.env.fail("context 0 trickled only " + std::to_string(trickled) + " beats during the run");

  h.finish_clean({0, 1, 2});
  if (cycles > 4 * counted + 8)
    h.env.fail("the other contexts fell below one vector per 4 cycles while context 0 trickled");
}

void test_trickle(Harness &h) { trickle_run(h, make_mode(4, 2, 0, 4), "trickle"); }

// Others at three beats per vector, the most the stream carries per frame
void test_trickle_heavy(Harness &h) {
  trickle_run(h, make_mode(h.build.nr_max, h.build.nt_max, 2, 4), "trickle_heavy");
}

const TestRegistration reg_trickle("trickle", test_trickle);
const TestRegistration reg_trickle_heavy("trickle_heavy", test_trickle_heavy);

}  // namespace
}  // namespace tb
