// Group latencies reported by the bound monitor dv/tb/tb_latency_monitor.sv
#pragma once
#include <cstddef>
#include <functional>
#include <vector>

namespace tb {

struct GroupLatency {
  int ctx;
  int k;
  long cycles;
};

// The monitor reports every group of every test. The counters always run,
// and the groups themselves are kept only while a test records them.
struct LatencyLog {
  bool recording = false;
  std::vector<GroupLatency> groups;
  long measured = 0;
  long aborts = 0;
  long discarded = 0;
  // Called for every vector as it issues, in the harness cycle that sampled
  // the issue, with whether the vector opens a group
  std::function<void(int ctx, bool group_first)> on_issue;

  void record() {
    groups.clear();
    recording = true;
  }
  // Worst latency and count of the recorded groups at the given K, of one
  // context or of all (ctx -1), from index first on
  long worst(int k, int ctx = -1, std::size_t first = 0) const;
  long count(int k, int ctx = -1, std::size_t first = 0) const;
};

LatencyLog &latency_log();

}  // namespace tb
