// Checks of the testbench models against a behavioural stand-in, before and beside the RTL
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "tb_harness.h"
#include "tb_standin.h"
#include "tb_tests.h"

namespace {

struct Outcome {
  bool passed;
  std::string text;
  long cycles;
};

Outcome run(const std::string &test, uint64_t seed, const jmd::Build &build, tb::StandIn::Flaw flaw) {
  tb::StandIn device(build);
  device.flaw = flaw;
  tb::Harness h(device, test, seed, build);
  try {
    tb::tests().at(test)(h);
    return {true, "", h.env.cycle()};
  } catch (const tb::Failure &f) {
    return {false, f.what(), h.env.cycle()};
  }
}

// Channel blocks placed one after another keep their bytes, 4 KB splits included. We
// use the largest block, whose split start reaches furthest back from the line.
std::string placement(uint64_t seed) {
  tb::StandIn device(jmd::Build::full());
  tb::Harness h(device, "placement", seed, jmd::Build::full());
  struct Placed {
    uint64_t addr;
    std::vector<uint8_t> bytes;
  };
  std::vector<Placed> placed;
  int split = 0;
  try {
    for (int n = 0; n < 5000; n++) {
      std::vector<uint8_t> bytes(16 + 4 * 16 * 8);
      for (auto &b : bytes) b = uint8_t(h.env.rng()());
      const uint64_t addr = h.est.place_channel(0, bytes);
      if (addr >> 12 != (addr + bytes.size() - 1) >> 12) split++;
      placed.push_back({addr, std::move(bytes)});
    }
  } catch (const tb::Failure &f) {
    return f.what();
  }

  for (const Placed &p : placed)
    for (size_t i = 0; i < p.bytes.size(); i++)
      if (h.memory.byte(p.addr + i) != p.bytes[i])
        return "channel block at " + tb::hex(p.addr) + " changed at byte " + std::to_string(i);
  if (split < 100) return "only " + std::to_string(split) + " of 5000 channel blocks cross a 4 KB line";
  return "";
}

}  // namespace

int main(int argc, char **argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++)
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
  using Flaw = tb::StandIn::Flaw;
  int bad = 0;

  // Tests the stand-in is complete enough for must pass on both builds
  for (const jmd::Build &build : {jmd::Build::full(), jmd::Build::reduced()}) {
    for (const char *test : {"smoke", "modes", "exhaustive", "noiseless_qam", "bank_reuse", "multi", "burst"}) {
      if (build.k_max < 16 && std::strcmp(test, "exhaustive") == 0) continue;
      if (build.num_ctx < 16 && std::strcmp(test, "bank_reuse") == 0) continue;
      const Outcome r = run(test, seed, build, Flaw::none);
      std::printf("info: stand-in %s build, %s: %s (%ld cycles) %s\n", build.num_ctx == 16 ? "full" : "reduced",
                  test, r.passed ? "passed" : "failed", r.cycles, r.text.c_str());
      if (!r.passed) bad++;
    }
  }

  const std::string placed = placement(seed);
  std::printf("info: channel block placement: %s\n", placed.empty() ? "intact" : placed.c_str());
  if (!placed.empty()) bad++;

  // Planted flaws must each be caught with the right complaint
  struct Case {
    Flaw flaw;
    const char *name;
    const char *expect;
  };
  const Case cases[] = {
      {Flaw::corrupt_llr, "corrupted LLR", "expected"},
      {Flaw::cross_4k, "4 KB crossing", "crosses a 4 KB boundary"},
      {Flaw::extra_credit, "excess sample credit", "exceeds the sample space"},
      {Flaw::beat_without_credit, "beat without credit", "without a credit"},
      {Flaw::wrong_tid, "wrong TID", "ctx="},
      {Flaw::lose_block, "lost block", "ctx="},
      {Flaw::bad_tkeep, "bad TKEEP", "TKEEP"},
      {Flaw::reuse_id, "reused ARID", "reuses an ID"},
  };
  for (const Case &c : cases) {
    const char *test = c.flaw == Flaw::beat_without_credit ? "withhold"
                       : c.flaw == Flaw::cross_4k || c.flaw == Flaw::reuse_id ? "multi"
                                                                               : "smoke";
    const Outcome r = run(test, seed, jmd::Build::full(), c.flaw);
    const bool caught = !r.passed && r.text.find(c.expect) != std::string::npos;
    std::printf("info: planted %s: %s (%s)\n", c.name, caught ? "caught" : "NOT CAUGHT", r.text.c_str());
    if (!caught) bad++;
  }

  std::printf(bad ? "FAIL %d self checks\n" : "PASS\n", bad);
  return bad ? 1 : 0;
}
