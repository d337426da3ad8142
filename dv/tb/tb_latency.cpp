// DPI functions of the latency monitor and the log the tests read
#include "tb_latency.h"

#include <algorithm>
#include <cstdio>

// The stand-in build of the selftest has no Verilator model, so the DPI header
// is included only where there is one, to check the signatures against it
#if __has_include("Vjmd_top__Dpi.h")
#include "Vjmd_top__Dpi.h"
#endif

namespace tb {

LatencyLog &latency_log() {
  static LatencyLog log;
  return log;
}

long LatencyLog::worst(int k, int ctx, size_t first) const {
  long result = 0;
  for (size_t i = first; i < groups.size(); i++)
    if (groups[i].k == k && (ctx < 0 || groups[i].ctx == ctx)) result = std::max(result, groups[i].cycles);
  return result;
}

long LatencyLog::count(int k, int ctx, size_t first) const {
  long result = 0;
  for (size_t i = first; i < groups.size(); i++)
    result += groups[i].k == k && (ctx < 0 || groups[i].ctx == ctx);
  return result;
}

}  // namespace tb

extern "C" void jmd_latency_group(int ctx, int k, int cycles) {
  tb::LatencyLog &log = tb::latency_log();
  log.measured++;
  if (log.recording) log.groups.push_back({ctx, k, cycles});
}

extern "C" void jmd_latency_clear(int ctx, int groups, int global_reset) {
  tb::LatencyLog &log = tb::latency_log();
  if (!global_reset) log.aborts++;
  log.discarded += groups;
  if (groups > 0) std::printf("info: latency monitor: ctx=%d: open groups discarded at %s: %d\n", ctx,
                              global_reset ? "the global reset" : "the abort", groups);
}

extern "C" void jmd_latency_issue(int ctx, int group_first) {
  tb::LatencyLog &log = tb::latency_log();
  if (log.on_issue) log.on_issue(ctx, group_first != 0);
}
