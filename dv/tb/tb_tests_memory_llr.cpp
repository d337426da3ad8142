// Read master against an adversarial memory, and the LLR port under stalls, resets and short egress space
#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "tb_latency.h"
#include "tb_reads.h"
#include "tb_tests.h"

namespace tb {
namespace {

using jmd::Mode;

// ---------------------------------------------------------------------------
// Read log with the AXI_LIMIT values in force and the quiet windows after error beats

struct LimitLog : ReadLog {
  // AXI_LIMIT in force per context: (first cycle, value)
  std::vector<std::vector<std::pair<long, int>>> limits;
  std::vector<std::pair<long, long>> quiet;  // per context (error cycle, re-enable cycle), filled by close()
  std::vector<int> quiet_ctx;

  int limit_at(int ctx, long cycle) const {
    int value = 2;
    for (const auto &e : limits[ctx])
      if (e.first <= cycle) value = e.second;
    return value;
  }
  // The context's error window ends where it is enabled again
  void close(int ctx, long cycle) {
    if (first_error[ctx] >= 0) {
      quiet.push_back({first_error[ctx], cycle});
      quiet_ctx.push_back(ctx);
    }
    first_error[ctx] = -1;
  }
};

std::shared_ptr<LimitLog> watch_limited_reads(Harness &h) {
  auto log = std::make_shared<LimitLog>();
  log->limits.resize(h.num_ctx);
  watch_reads(h, log);
  return log;
}

// AXI_LIMIT written while traffic runs; the log learns the cycle it took effect
void set_limit(Harness &h, LimitLog &log, int ctx, int value) {
  h.regs.write(reg::ctx(ctx, reg::kAxiLimit), uint32_t(value));
  const long effect = log.b_rise;
  log.limits[ctx].push_back({effect, value});
  h.memory.limit[ctx] = std::max(h.memory.limit[ctx], value);
}

// With ARREADY held high a read is taken in the cycle before its handshake,
// and it may be taken only while fewer than AXI_LIMIT reads of its context
// count. Returns the reads taken at the first cycle the limit allowed.
long check_limits(Harness &h, const LimitLog &log, long from_cycle, long to_cycle = -1) {
  long earliest = 0;
  for (size_t i = 0; i < log.reads.size(); i++) {
    const LimitLog::Read &r = log.reads[i];
    if (r.handshake < from_cycle || (to_cycle >= 0 && r.handshake >= to_cycle)) continue;
    const long taken = r.handshake - 1;
    const int limit = log.limit_at(r.ctx, taken);
    const int n = log.counting(r.ctx, taken, i);
    if (n >= limit)
      h.env.fail(ctx_name(r.ctx) + ": read of " + hex(r.addr) + " handshaken at cycle " + std::to_string(r.handshake) +
                 ", so taken at " + std::to_string(taken) + " with " + std::to_string(n) +
                 " reads of the context still counting and AXI_LIMIT " + std::to_string(limit) + " in force");
    if (log.counting(r.ctx, taken - 1, i) >= log.limit_at(r.ctx, taken - 1)) earliest++;
  }
  return earliest;
}

// No read of a context is taken after cycle t+2 for an error beat in t.
// Returns the latest handshake after an error beat, in cycles from it.
long check_cutoff(Harness &h, const LimitLog &log) {
  long latest = -1;
  for (size_t q = 0; q < log.quiet.size(); q++) {
    const int c = log.quiet_ctx[q];
    const long t = log.quiet[q].first, until = log.quiet[q].second;
    for (const LimitLog::Read &r : log.reads) {
      if (r.ctx == c && r.handshake > t && r.handshake < until) latest = std::max(latest, r.handshake - t);
      if (r.ctx == c && r.handshake > t + 3 && r.handshake < until)
        h.env.fail(ctx_name(c) + ": read of " + hex(r.addr) + " handshaken at cycle " + std::to_string(r.handshake) +
                   " with ARREADY high, so taken after cycle t+2 for its error beat at t = " + std::to_string(t));
    }
  }
  return latest;
}

// Every read of a channel block lies inside it, starts and ends at its edges
// or on a 4 KB line, and together they cover it
struct Extent {
  uint64_t start, end;
  int ctx;
};

void check_channel_reads(Harness &h, const LimitLog &log, const std::vector<Extent> &blocks, long &split_blocks) {
  std::map<uint64_t, Extent> by_start;
  for (const Extent &e : blocks) by_start[e.start] = e;
  std::map<uint64_t, std::vector<bool>> seen;
  std::map<uint64_t, int> pieces;
  for (const LimitLog::Read &r : log.reads) {
    if (r.addr < kChannelWindow) continue;
    auto it = by_start.upper_bound(r.addr);
    if (it == by_start.begin()) continue;
    --it;
    const Extent &e = it->second;
    const uint64_t end = r.addr + 16 * uint64_t(r.beats);
    if (r.addr >= e.end) continue;
    const std::string what = "read " + hex(r.addr) + " of " + std::to_string(r.beats) + " beats in the channel block " +
                             hex(e.start) + " to " + hex(e.end);
    if (end > e.end) h.env.fail(what + " runs past the block");
    if (r.addr != e.start && (r.addr & 0xFFF) != 0) h.env.fail(what + " starts neither at the block nor on a 4 KB line");
    if (end != e.end && (end & 0xFFF) != 0) h.env.fail(what + " ends neither at the block end nor on a 4 KB line");
    auto &bits = seen[e.start];
    bits.resize((e.end - e.start) / 16, false);
    for (uint64_t a = r.addr; a < end; a += 16) bits[(a - e.start) / 16] = true;
    pieces[e.start]++;
  }
  split_blocks = 0;
  for (const Extent &e : blocks) {
    auto it = seen.find(e.start);
    if (it == seen.end()) continue;  // never fetched, as for a block of a context that faulted first
    for (size_t b = 0; b < it->second.size(); b++)
      if (!it->second[b])
        h.env.fail("beat " + std::to_string(b) + " of the channel block at " + hex(e.start) + " was never read");
    const bool crosses = (e.start >> 12) != ((e.end - 1) >> 12);
    if (crosses && pieces[e.start] >= 2) split_blocks++;
  }
}

// ---------------------------------------------------------------------------
// Long latencies, reordering and interleaving across IDs, RVALID gaps, ARREADY
// low for up to a thousand cycles and every tracker in use, on every context
// with its own AXI_LIMIT and channel blocks often straddling a 4 KB line.

void test_mem_adversary(Harness &h) {
  h.start();
  auto log = watch_limited_reads(h);
  Memory &mem = h.memory;
  mem.latency_min = 1;
  mem.latency_max = 400;
  mem.rgap_p = 0.3;
  mem.arready_p = 0.9;
  mem.arready_stall_p = 0.004;
  mem.arready_stall_max = 1000;
  mem.exokay_p = 0.1;
  h.est.straddle_p = 0.5;
  h.dec.tready_p = 0.9;

  std::vector<int> ctxs;
  std::vector<Extent> blocks;
  for (int c = 0; c < h.num_ctx; c++) {
    CtxSetup s = setup_of(random_mode(h));
    s.axi_limit = c < 2 ? 8 : h.env.uniform(1, 8);
    s.ring_log2 = h.env.uniform(1, 4);
    h.setup(c, s);
    ctxs.push_back(c);
  }
  // Short blocks, so that reads are many for the vectors they carry
  const int rounds = h.num_ctx >= 16 ? 4 : 8;
  for (int k = 0; k < rounds; k++)
    for (int c : ctxs) {
      const Block &b = h.send(c, h.env.chance(0.5) ? h.env.uniform(1, 4) : h.env.uniform(5, 24), random_channel(h));
      blocks.push_back(Extent{b.channel_addr, b.channel_addr + channel_bytes(b.mode), c});
    }
  h.finish_clean(ctxs);

  long split = 0;
  check_channel_reads(h, *log, blocks, split);
  h.info("adversary: " + std::to_string(mem.reads) + " reads, " + std::to_string(mem.reordered) + " reordered, " +
         std::to_string(mem.interleaved) + " interleaved beats, " + std::to_string(mem.arready_stalls) +
         " ARREADY stalls (longest " + std::to_string(mem.arready_longest) + " cycles), ARREADY low in " +
         std::to_string(log->arready_low) + " cycles, most outstanding " + std::to_string(mem.max_outstanding) + ", " +
         std::to_string(split) + " channel blocks split at a 4 KB line");
  expect_stat(h, mem.reordered > 0 && mem.interleaved > 0, "no reordered or interleaved response");
  expect_stat(h, mem.arready_longest >= 300, "no ARREADY stall of 300 cycles or more");
  expect_stat(h, split > 0, "no channel block split at a 4 KB line");
  if (h.num_ctx >= 8 && mem.max_outstanding != Memory::kTrackers)
    h.env.fail("at most " + std::to_string(mem.max_outstanding) + " reads outstanding with sixteen contexts waiting");
}

// ---------------------------------------------------------------------------
// Channel blocks at every 16-byte alignment against a 4 KB line: starting on
// the line, ending on it, and crossing it after each of their beats

void test_mem_4k_align(Harness &h) {
  h.start();
  auto log = watch_limited_reads(h);
  h.memory.latency_max = 60;
  const jmd::Build &b = h.build;
  std::vector<Mode> modes = {make_mode(4, 2, 0, 4), make_mode(5, 3, 1, 4), make_mode(std::min(8, b.nr_max), 4, 2, 4),
                             make_mode(b.nr_max, b.nt_max, 2, std::min(8, b.k_max))};
  if (b.nr_max >= 12 && b.nt_max >= 7) modes.push_back(make_mode(12, 7, 0, 4));
  std::vector<int> ctxs;
  std::vector<Extent> blocks;
  long crossing = 0;
  for (size_t i = 0; i < modes.size(); i++) {
    const int c = int(i);
    CtxSetup s = setup_of(modes[i]);
    s.axi_limit = h.env.uniform(1, 4);
    h.setup(c, s);
    ctxs.push_back(c);
  }
  for (size_t i = 0; i < modes.size(); i++) {
    const int c = int(i);
    const int beats = int(channel_bytes(modes[i]) / 16);
    for (int back = 0; back <= beats; back++) {
      const uint64_t line = h.est.fresh_line(c);
      h.est.next_channel[c] = line - 16 * uint64_t(back);
      const Block &bk = h.send(c, h.env.uniform(1, 6), random_channel(h));
      if (bk.channel_addr != line - 16 * uint64_t(back)) h.env.fail("channel block not placed where asked");
      blocks.push_back(Extent{bk.channel_addr, bk.channel_addr + channel_bytes(bk.mode), c});
      crossing += back > 0 && back < beats;
    }
    h.info("4k_align: " + ctx_name(c) + ", " + mode_text(modes[i]) + ": channel blocks of " + std::to_string(beats) +
           " beats at " + std::to_string(beats + 1) + " offsets against a 4 KB line");
  }
  h.finish_clean(ctxs);
  long split = 0;
  check_channel_reads(h, *log, blocks, split);
  h.info("4k_align: " + std::to_string(blocks.size()) + " channel blocks, " + std::to_string(crossing) +
         " across a line, " + std::to_string(split) + " of them read in two or more pieces, every LLR matched");
  if (split != crossing)
    h.env.fail(std::to_string(crossing) + " channel blocks cross a 4 KB line but only " + std::to_string(split) +
               " were read in pieces");
}

// ---------------------------------------------------------------------------
// AXI_LIMIT to the cycle with ARREADY held high: a read is taken in the cycle
// before its handshake and counts until the cycle after its RLAST beat. The
// limit changes while reads are in flight, up and down, on several contexts.

void test_mem_limit(Harness &h) {
  h.start();
  auto log = watch_limited_reads(h);
  Memory &mem = h.memory;
  mem.latency_min = 1;
  mem.latency_max = 40;
  mem.rgap_p = 0.2;
  h.est.straddle_p = 0.5;
  const int n = std::min(h.num_ctx, 6);
  // A context rarely has more than three reads of its own in flight, so low limits are the ones it meets
  auto draw_limit = [&] { return h.env.chance(0.7) ? h.env.uniform(1, 3) : h.env.uniform(4, 8); };
  std::vector<int> ctxs;
  for (int c = 0; c < n; c++) {
    CtxSetup s = setup_of(make_mode(4, 2, 0, 4));
    s.axi_limit = draw_limit();
    s.ring_log2 = 4;
    h.setup(c, s);
    log->limits[c].push_back({0, s.axi_limit});
    ctxs.push_back(c);
  }
  // One-vector blocks keep a context's reads back to back
  auto feed = [&] {
    for (int c : ctxs)
      while (h.est.unposted(c) < 4) h.send(c, h.env.uniform(1, 2), random_channel(h));
  };
  // Reads taken one below the limit, and in the first cycle the limit allowed
  auto aims = [&](long &at_limit, long &earliest) {
    at_limit = earliest = 0;
    for (size_t i = 0; i < log->reads.size(); i++) {
      const LimitLog::Read &r = log->reads[i];
      const long taken = r.handshake - 1;
      at_limit += log->counting(r.ctx, taken, i) == log->limit_at(r.ctx, taken) - 1;
      earliest += log->counting(r.ctx, taken - 1, i) >= log->limit_at(r.ctx, taken - 1);
    }
    return at_limit > 100 && earliest > 10;
  };
  long at_limit = 0, earliest = 0;

  // A seed that draws mostly high limits meets them rarely, so the limit
  // changes go on past 24 steps until the aim below is reached
  int steps = 0;
  for (; steps < 24 || (steps < 96 && !aims(at_limit, earliest)); steps++) {
    feed();
    h.env.run(h.env.uniform(200, 600));
    const int c = ctxs[size_t(h.env.uniform(0, n - 1))];
    const int value = draw_limit();
    h.memory.limit[c] = 8;
    set_limit(h, *log, c, value);
  }
  // Several reads held in flight, then the limit lowered under them. Context 0
  // often has a single read in flight, a descriptor or an unsplit channel
  // fetch, and holding it stalls the context. The hold is let go and tried
  // again until it catches two reads, as with a fetch split at 4 KB.
  const int c0 = ctxs[0];
  set_limit(h, *log, c0, 8);
  feed();
  int holds = 1;
  for (;; holds++) {
    mem.hold[c0] = true;
    const long since = h.env.cycle();
    while (mem.outstanding(c0) < 2 && h.env.cycle() - since < 300) h.env.step();
    if (mem.outstanding(c0) >= 2) break;
    if (holds == 100) h.env.fail("no two held reads of context 0 in 100 holds of 300 cycles");
    mem.hold[c0] = false;
    feed();
    h.env.run(h.env.uniform(20, 200));
  }
  set_limit(h, *log, c0, 1);
  h.env.run(300);
  mem.hold[c0] = false;
  feed();
  h.env.run(2000);
  for (int c : ctxs) h.memory.limit[c] = 8;
  h.finish_clean(ctxs);

  if (log->arready_low != 0) h.env.fail("ARREADY was low, so the cycle checks do not apply");
  check_limits(h, *log, 0);
  const bool met = aims(at_limit, earliest);
  h.info("limit: " + std::to_string(log->reads.size()) + " reads checked, " + std::to_string(at_limit) +
         " taken with their context one below its limit, " + std::to_string(earliest) +
         " taken in the first cycle the limit allowed, " + std::to_string(steps) + " limit changes, " +
         std::to_string(holds) + " holds to catch two reads of context 0");
  expect_stat(h, met, "too few reads taken with the context one below its limit");
}

// ---------------------------------------------------------------------------
// SLVERR and DECERR on the first, a middle and the last beat of a channel
// burst, on the first beat after a 4 KB split and on a descriptor, with the
// victim's other reads in flight and three contexts running beside it. Error
// beats carry junk, so a block fetched with an error cannot leave unnoticed.

void test_mem_err_beats(Harness &h) {
  h.start();
  auto log = watch_limited_reads(h);
  Memory &mem = h.memory;
  mem.latency_min = 1;
  mem.latency_max = 120;
  mem.rgap_p = 0.1;
  mem.error_junk = true;
  h.dec.tready_p = 0.8;
  const int n = std::min(h.num_ctx, 4);
  std::vector<int> ctxs;
  for (int c = 0; c < n; c++) {
    CtxSetup s = setup_of(c == 0 ? make_mode(h.build.nr_max, h.build.nt_max, 1, 4) : random_mode(h));
    s.axi_limit = 8;
    s.event_en = reg::kEvtFault;
    h.setup(c, s);
    log->limits[c].push_back({0, 8});
    ctxs.push_back(c);
  }
  bool feeding = true;
  int victim = -1;
  h.env.every_cycle([&] {
    if (!feeding) return;
    for (int c : ctxs)
      if (c != victim && h.sb.pending(c) < 3 && h.chan.queued(c) < 60)
        h.send(c, h.env.uniform(5, 30), random_channel(h));
  });

  const char *where_names[6] = {"first beat", "middle beat", "last beat", "first beat after a 4 KB split", "descriptor",
                                "descriptor of an idle context"};
  int round = 0;
  for (int where = 0; where < 6; where++)
    for (int resp : {2, 3}) {
      victim = ctxs[size_t(round++ % n)];
      const Mode &m = h.mode(victim);
      const int beats = int(channel_bytes(m) / 16);
      h.env.wait_until([&] { return h.sb.pending(victim) == 0; }, 200000, "the victim to go idle");

      // Several blocks, so that the victim has reads in flight on both sides of the error
      h.est.hold[victim] = true;
      if (where != 5)
        for (int k = 0; k < 2; k++) h.send(victim, h.env.uniform(2, 8), random_channel(h));
      uint64_t at = 0;
      // The read that would follow this descriptor is wanted at once, so the junk stays off:
      // a channel read it takes up to t+2 is allowed and must find the real block
      mem.error_junk = where != 5;
      if (where == 5) {
        h.est.hold[victim] = false;
        h.env.wait_until([&] { return h.est.unposted(victim) == 0 && mem.outstanding(victim) == 0; }, 20000,
                         "the victim's reads to end");
        h.env.run(200);
        h.est.hold[victim] = true;
        at = h.est.ring_base(victim) + 16 * uint64_t(h.est.prod(victim) % h.est.ring_entries(victim));
        h.send(victim, 4, random_channel(h));
      } else if (where == 4) {
        h.send(victim, 4, random_channel(h));
        at = h.est.ring_base(victim) + 16 * uint64_t((h.est.prod(victim) + 2) % h.est.ring_entries(victim));
      } else {
        int back = 0;
        if (where == 3) {
          back = std::max(1, beats / 2);
          h.est.next_channel[victim] = h.est.fresh_line(victim) - 16 * uint64_t(back);
        } else {
          h.est.next_channel[victim] = h.est.fresh_line(victim) + 16 * uint64_t(h.env.uniform(0, 8));
        }
        const Block &bk = h.send(victim, 4, random_channel(h));
        const int beat = where == 0 ? 0 : where == 1 ? beats / 2 : where == 2 ? beats - 1 : back;
        at = bk.channel_addr + 16 * uint64_t(beat);
      }
      if (where != 5)
        for (int k = 0; k < 2; k++) h.send(victim, h.env.uniform(2, 8), random_channel(h));
      h.sb.allow_drop(victim);
      mem.inject_error(at, 16, resp);
      h.est.hold[victim] = false;

      h.env.wait_until([&] { return log->first_error[victim] >= 0; }, 50000, "the error beat of " + ctx_name(victim));
      h.wait_state(victim, reg::kFaulted, 20000);
      const uint32_t fault = read_ctx(h, victim, reg::kFault);
      if (fault != reg::kFaultAxi)
        h.env.fail(ctx_name(victim) + ": FAULT " + hex(fault) + " after " + (resp == 2 ? "SLVERR" : "DECERR") + " on the " +
                   where_names[where] + ", expected AXI_ERR alone");
      for (int c : ctxs)
        if (c != victim) {
          h.expect_reg(reg::ctx(c, reg::kFault), 0, ctx_name(c) + " FAULT beside the victim");
          h.expect_reg(reg::ctx(c, reg::kCtxState), reg::kRunning | (read_ctx(h, c, reg::kCtxState) & 0xF00),
                       ctx_name(c) + " CTX_STATE beside the victim");
        }
      h.expect_reg(reg::kIrqStatus, 1u << victim, "IRQ_STATUS after the error of " + ctx_name(victim));
      h.info("err_beats: " + std::string(resp == 2 ? "SLVERR" : "DECERR") + " on the " + where_names[where] + " of " +
             ctx_name(victim) + " at cycle " + std::to_string(log->first_error[victim]) + " with " +
             std::to_string(log->error_open[victim]) + " of its reads open");

      // The victim's reads drain, then it is reset and runs again
      h.chan.discard(victim);
      h.env.wait_until([&] { return mem.outstanding(victim) == 0; }, 20000, "the victim's reads to end");
      mem.clear_errors();
      h.reset_ctx(victim, true);
      log->close(victim, h.env.cycle());
      clear_stats(h, victim);
      h.enable(victim);
      h.send(victim, h.env.uniform(5, 20), random_channel(h));
    }
  // Last, ARREADY held low while a read of the victim waits on AR and another
  // read of it answers with an error: the waiting read must stay presented,
  // unchanged, and is accepted once ARREADY rises. The cycle checks above
  // assume ARREADY high, so they stop here.
  const long checked_to = h.env.cycle();
  victim = ctxs[0];
  h.env.wait_until([&] { return h.sb.pending(victim) == 0; }, 200000, "the victim to go idle");
  mem.error_junk = true;
  mem.hold[victim] = true;
  for (int k = 0; k < 4; k++) h.send(victim, h.env.uniform(2, 8), random_channel(h));
  h.sb.allow_drop(victim);
  h.env.wait_until([&] { return mem.outstanding(victim) >= 1; }, 20000, "a held read of the victim");
  mem.arready_p = 0.0;
  const long stall_from = h.env.cycle();
  bool waiting = false;
  for (long i = 0; i < 20000 && !waiting; i++) {
    h.env.run(1);
    const Ports &p = h.env.ports();
    waiting = p.m_arvalid && !p.m_arready && owner_of(h, p.m_araddr) == victim;
  }
  uint64_t waiting_addr = h.env.ports().m_araddr;
  if (waiting) {
    for (const LimitLog::Read &r : log->reads)
      if (r.ctx == victim && r.last < 0) mem.inject_error(r.addr, 16 * uint64_t(r.beats), 2);
    mem.hold[victim] = false;
    h.env.wait_until([&] { return log->first_error[victim] >= 0; }, 20000, "the error beat of the victim");
    h.env.run(300);
    if (!h.env.ports().m_arvalid || h.env.ports().m_araddr != waiting_addr)
      h.env.fail(ctx_name(victim) + ": its read of " + hex(waiting_addr) + " waiting on ARREADY was withdrawn after its error");
    mem.arready_p = 1.0;
    h.wait_state(victim, reg::kFaulted, 20000);
    h.expect_reg(reg::ctx(victim, reg::kFault), reg::kFaultAxi, ctx_name(victim) + " FAULT after an error with a read waiting on AR");
    h.env.wait_until([&] { return mem.outstanding(victim) == 0; }, 20000, "the victim's reads to end");
    bool accepted = false;
    for (const LimitLog::Read &r : log->reads) accepted |= r.ctx == victim && r.addr == waiting_addr && r.handshake > stall_from;
    if (!accepted) h.env.fail(ctx_name(victim) + ": the read waiting on ARREADY was never accepted");
    h.info("err_beats: error answer while a read of " + ctx_name(victim) + " at " + hex(waiting_addr) +
           " waited on ARREADY: it stayed presented and was accepted when ARREADY rose");
  } else {
    // Each context keeps few reads of its own in flight, so this can miss; it is reported, not failed
    h.info("err_beats: no read of the victim came to wait on ARREADY while another was held, case not reached");
    mem.arready_p = 1.0;
    mem.hold[victim] = false;
    h.wait_state(victim, reg::kRunning, 100);
  }
  mem.clear_errors();
  if ((read_ctx(h, victim, reg::kCtxState) & 7) != reg::kRunning) {
    h.chan.discard(victim);
    h.reset_ctx(victim, true);
    clear_stats(h, victim);
    h.enable(victim);
  }
  log->first_error[victim] = -1;

  victim = -1;
  feeding = false;
  h.finish_clean(ctxs);
  if (log->first_low >= 0 && log->first_low < checked_to) h.env.fail("ARREADY was low, so the cycle checks do not apply");
  const long latest = check_cutoff(h, *log);
  check_limits(h, *log, 0, checked_to);
  h.info("err_beats: 12 faults, no read taken after t+2 (latest handshake of a victim " +
         (latest < 0 ? std::string("none") : "at t+" + std::to_string(latest)) +
         "), every LLR of the other contexts matched");
}

// ---------------------------------------------------------------------------
// An error answer to a read of a context that is being reset. RESET moves any
// state to RESETTING, and only RUNNING or DRAINING move to FAULTED, so the
// reset completes as usual: no FAULTED state, no EVENT.FAULT, FAULT 0 once
// DISABLED. The victim's channel reads are held in memory, RESET is written,
// and the held read then answers with an error on its first, a middle or its
// last beat. In the later rounds the context is FAULTED first (by a producer
// index past the ring, with EVENT.FAULT cleared) while the read is held.

void test_mem_err_resetting(Harness &h) {
  h.start();
  Memory &mem = h.memory;
  mem.latency_min = 2;
  mem.latency_max = 30;
  mem.error_junk = true;
  h.est.straddle_p = 0;
  const int victim = 1;
  const int n = std::min(h.num_ctx, 4);
  std::vector<int> ctxs;
  for (int c = 0; c < n; c++) {
    CtxSetup s = setup_of(c == victim ? make_mode(h.build.nr_max, 4, 1, 4) : random_mode(h));
    s.axi_limit = 8;
    s.event_en = c == victim ? reg::kEvtFault : 0;
    h.setup(c, s);
    ctxs.push_back(c);
  }
  bool feeding = true;
  h.env.every_cycle([&] {
    if (!feeding) return;
    for (int c : ctxs)
      if (c != victim && h.sb.pending(c) < 3 && h.chan.queued(c) < 60) h.send(c, h.env.uniform(5, 30), random_channel(h));
  });
  bool hold_channel = false;
  mem.held = [&](int c, uint64_t addr) { return hold_channel && c == victim && addr >= kChannelWindow; };

  // CTX_STATE and FAULT of the victim read back to back while the reset is under way
  bool polling = false, poll_busy = false, saw_faulted = false, irq_seen = false;
  std::vector<uint32_t> faults_seen;
  h.env.every_cycle([&] {
    if (polling && h.env.ports().irq) irq_seen = true;
    if (!polling || poll_busy) return;
    poll_busy = true;
    h.regs.post_read(reg::ctx(victim, reg::kCtxState), [&](uint32_t v) {
      if ((v & 7) == reg::kFaulted) saw_faulted = true;
      h.regs.post_read(reg::ctx(victim, reg::kFault), [&](uint32_t f) {
        faults_seen.push_back(f);
        poll_busy = false;
      });
    });
  });

  const char *beat_names[3] = {"first", "middle", "last"};
  std::vector<std::string> readings;
  for (int round = 0; round < 6; round++) {
    const bool fault_first = round >= 3;
    const int beats = int(channel_bytes(h.mode(victim)) / 16);
    const int which = round % 3;
    hold_channel = true;
    std::vector<uint64_t> channel;
    for (int k = 0; k < 3; k++) channel.push_back(h.send(victim, h.env.uniform(2, 6), random_channel(h)).channel_addr);
    h.sb.allow_drop(victim);
    h.env.wait_until([&] { return mem.outstanding(victim) >= 1 && h.est.unposted(victim) == 0 && h.regs.idle(); }, 20000,
                     "a held channel read of the victim");
    h.env.run(200);
    const int held = mem.outstanding(victim);

    if (fault_first) {
      h.est.hold[victim] = true;
      h.regs.wait_idle();
      const uint32_t cons = read_ctx(h, victim, reg::kRingCons);
      h.regs.write(reg::ctx(victim, reg::kRingProd), (cons + uint32_t(h.est.ring_entries(victim)) + 1) & 0xFFFF);
      h.wait_state(victim, reg::kFaulted, 20000);
      h.expect_reg(reg::ctx(victim, reg::kFault), reg::kFaultRing, ctx_name(victim) + " FAULT after a producer index past the ring");
      h.regs.write(reg::ctx(victim, reg::kEvent), reg::kEvtFault);
      h.expect_reg(reg::ctx(victim, reg::kEvent), 0, ctx_name(victim) + " EVENT after the W1C of FAULT");
      if (mem.outstanding(victim) == 0) h.env.fail("the victim's held read is gone");
    }

    h.chan.discard(victim);
    h.est.hold[victim] = true;
    h.dec.aborts_expected[victim]++;
    const long aborts = h.dec.aborts[victim];
    const long clears = h.chan.clears(victim);
    saw_faulted = irq_seen = false;
    faults_seen.clear();
    h.regs.write(reg::ctx(victim, reg::kCtxCmd), reg::kCmdReset);
    polling = true;
    h.env.run(400);
    const uint32_t state = read_ctx(h, victim, reg::kCtxState) & 7;
    if (state != reg::kResetting)
      h.env.fail(ctx_name(victim) + ": CTX_STATE " + std::to_string(state) + " with a read of the context still held");

    // The held channel reads answer with an error on one beat
    for (uint64_t a : channel) {
      const int beat = which == 0 ? 0 : which == 1 ? beats / 2 : beats - 1;
      mem.inject_error(a + 16 * uint64_t(beat), 16, h.env.chance(0.5) ? 2 : 3);
    }
    const long errors_before = mem.error_beats;
    hold_channel = false;
    h.wait_state(victim, reg::kDisabled, 50000);
    polling = false;
    h.regs.wait_idle();
    h.env.wait_until([&] { return h.dec.aborts[victim] > aborts && h.chan.clears(victim) > clears; }, 20000,
                     "the abort and clear of the reset");
    const long errors = mem.error_beats - errors_before;
    h.sb.flush(victim, "context reset");
    h.est.restart(victim);
    mem.clear_errors();
    mem.error_cycle[victim] = -1;

    uint32_t any = 0;
    for (uint32_t f : faults_seen) any |= f;
    const uint32_t evt = read_ctx(h, victim, reg::kEvent);
    const std::string text = "round " + std::to_string(round) + (fault_first ? " (RING_ERR first)" : "") + ", " +
                             std::to_string(held) + " reads held, error on the " + beat_names[which] + " beat, " +
                             std::to_string(errors) + " error beats while RESETTING, FAULT during the reset (OR of " +
                             std::to_string(faults_seen.size()) + " reads) " + hex(any) + ", EVENT at DISABLED " + hex(evt);
    h.info("err_resetting: " + text);
    readings.push_back(hex(any));
    if (errors == 0) h.env.fail("no error beat was answered while the victim was RESETTING");
    if (saw_faulted) h.env.fail(ctx_name(victim) + ": CTX_STATE showed FAULTED while RESETTING, " + text);
    if (evt & reg::kEvtFault)
      h.env.fail(ctx_name(victim) + ": EVENT.FAULT set by an error answer while the context was RESETTING, " + text);
    if (irq_seen) h.env.fail(ctx_name(victim) + ": o_irq rose (only FAULT enabled) while the context was RESETTING, " + text);
    if (!(evt & reg::kEvtResetDone)) h.env.fail(ctx_name(victim) + ": RESET_DONE not set, " + text);
    h.regs.write(reg::ctx(victim, reg::kEvent), evt);
    h.expect_reg(reg::ctx(victim, reg::kFault), 0, ctx_name(victim) + " FAULT once DISABLED");
    for (int c : ctxs)
      if (c != victim) h.expect_reg(reg::ctx(c, reg::kFault), 0, ctx_name(c) + " FAULT beside the victim");

    h.est.hold[victim] = false;
    clear_stats(h, victim);
    h.enable(victim);
    h.send(victim, h.env.uniform(5, 20), random_channel(h));
    h.env.wait_until([&] { return h.sb.pending(victim) == 0; }, 100000, "the victim's block after its reset");
  }
  feeding = false;
  mem.held = nullptr;
  h.finish_clean(ctxs);
}

// ---------------------------------------------------------------------------
// LLR port

// TREADY low for stretches of 1 to 10, 50 to 300 and 1,000 to 3,000 cycles
struct Stalls {
  bool on = true;
  long left = 0;
  long count = 0;
  long longest = 0;
};

std::shared_ptr<Stalls> drive_stalls(Harness &h, double start_p, double base_p) {
  auto s = std::make_shared<Stalls>();
  Harness *hp = &h;
  h.env.every_cycle([s, hp, start_p, base_p] {
    Env &e = hp->env;
    if (!s->on) return;
    if (s->left > 0) {
      s->left--;
      hp->dec.tready_p = 0.0;
      return;
    }
    hp->dec.tready_p = base_p;
    if (!e.chance(start_p)) return;
    const int kind = e.uniform(0, 9);
    s->left = kind < 5 ? e.uniform(1, 10) : kind < 8 ? e.uniform(50, 300) : e.uniform(1000, 3000);
    s->count++;
    s->longest = std::max(s->longest, s->left);
    hp->dec.tready_p = 0.0;
  });
  return s;
}

// Modes whose vectors end inside a beat, and one of a full beat per vector
std::vector<Mode> port_modes(const jmd::Build &b) {
  return {make_mode(4, 3, 2, 4), make_mode(5, std::min(5, b.nt_max), 1, 4), make_mode(4, 2, 0, 4),
          make_mode(b.nr_max, b.nt_max, 2, 4)};
}

void test_llr_stall(Harness &h) {
  h.start();
  auto hold = watch_llr_hold(h);
  auto stalls = drive_stalls(h, 0.01, 0.9);
  const std::vector<Mode> modes = port_modes(h.build);
  std::vector<int> ctxs;
  for (size_t i = 0; i < modes.size() && int(i) < h.num_ctx; i++) {
    const int c = int(i);
    h.dec.window[c] = h.env.chance(0.5) ? h.env.uniform(1, 4) : h.env.uniform(16, 300);
    h.setup(c, setup_of(modes[i]));
    ctxs.push_back(c);
  }
  for (int k = 0; k < 4; k++)
    for (int c : ctxs) h.send(c, h.env.uniform(20, 80), random_channel(h));
  h.wait_done(600000);
  stalls->on = false;
  h.dec.tready_p = 1.0;
  h.finish_clean(ctxs);
  h.info("stall: " + std::to_string(stalls->count) + " TREADY stalls, longest " + std::to_string(stalls->longest) +
         " cycles; a beat waited in " + std::to_string(hold->held) + " cycles, " + std::to_string(hold->longest) +
         " in a row at most, each held unchanged");
  expect_stat(h, hold->longest >= 1000, "no beat waited 1,000 cycles on TREADY");
}

// Context reset while the context's LLR block is half out: with one of its
// beats waiting on TREADY for hundreds of cycles, with its sink at zero
// credits, and with credits coming back one at a time with gaps. The waiting
// beat cannot be withdrawn, so it must leave before the abort. The sink stops
// granting at the reset, and after the next ENABLE the context must spend
// exactly the credit the sink still holds.

void test_llr_reset_cut(Harness &h) {
  h.start();
  auto hold = watch_llr_hold(h);
  const std::vector<Mode> modes = port_modes(h.build);
  const std::vector<int> victims = {0, 1};
  const std::vector<int> others = {2, 3};
  h.setup(0, setup_of(make_mode(std::min(8, h.build.nr_max), 4, 1, 4)));
  h.setup(1, setup_of(modes[0]));
  for (int c : others) h.setup(c, setup_of(random_mode(h)));
  const std::vector<int> all = {0, 1, 2, 3};

  bool feeding = true;
  std::vector<bool> closed(h.num_ctx, false);
  int on_bus = -1;  // victim whose beat waits on TREADY and must not be aborted
  h.env.every_cycle([&] {
    const Ports &p = h.env.ports();
    if (!p.rst_n) return;
    if (p.lab_valid) {
      const int c = int(p.lab_ctx);
      if (c == on_bus && p.llr_tvalid && int(p.llr_tid) == c && !p.llr_tready)
        h.env.fail(ctx_name(c) + ": LLR abort while a beat of the context still waits on TREADY");
      closed[c] = true;
    }
    if (p.llr_tvalid && p.llr_tready && closed[p.llr_tid])
      h.env.fail(ctx_name(int(p.llr_tid)) + ": LLR beat after its abort and before it was enabled again");
    if (feeding)
      for (int c : others)
        if (h.sb.pending(c) < 2 && h.chan.queued(c) < 40) h.send(c, h.env.uniform(10, 50), random_channel(h));
  });

  // Trickle: the sink lets one credit go in about one cycle of 50
  std::vector<bool> trickling(h.num_ctx, false);
  h.env.every_cycle([&] {
    for (int v : victims)
      if (trickling[v]) h.dec.withhold[v] = !h.env.chance(0.02);
  });

  const char *kinds[3] = {"beat waiting on TREADY", "sink at zero credits", "credits one at a time"};
  for (int round = 0; round < 6; round++) {
    const int v = victims[size_t(round % 2)];
    const int kind = round / 2;
    const int lpv = h.mode(v).llrs_per_vector();
    h.dec.window[v] = kind == 2 ? 1 : h.env.uniform(4, 40);
    closed[v] = false;
    h.send(v, 150, random_channel(h, 5, 20));
    const int cut = h.env.uniform(2, 100);
    h.env.wait_until([&] { return h.sb.open(v) && h.sb.head(v)->offset >= size_t(16 * cut); }, 200000,
                     ctx_name(v) + " to be " + std::to_string(cut) + " beats into its block");
    long stall = 0;
    if (kind == 0) {
      // TREADY low until the victim's beat is the one on the bus
      h.dec.tready_p = 0.0;
      for (int tries = 0;; tries++) {
        h.env.run(1);
        const Ports &p = h.env.ports();
        if (p.llr_tvalid && int(p.llr_tid) == v && !p.llr_tready) break;
        if (tries > 20000) h.env.fail(ctx_name(v) + ": its beat never came onto the bus");
        h.dec.tready_p = 1.0;
        h.env.run(1);
        h.dec.tready_p = 0.0;
      }
      on_bus = v;
      stall = h.env.uniform(200, 2000);
    } else if (kind == 1) {
      h.dec.withhold[v] = true;
      h.env.wait_until([&] { return h.dec.granted(v) == 0; }, 20000, ctx_name(v) + " to spend its credit");
      h.env.run(h.env.uniform(0, 300));
    } else {
      trickling[v] = true;
      h.env.run(h.env.uniform(100, 1500));
      trickling[v] = false;
    }
    h.dec.withhold[v] = true;
    const long beats_at_reset = h.dec.beats[v];

    // Reset, as Harness::reset_ctx does, but with the write posted so TREADY can stay low
    h.chan.discard(v);
    h.est.hold[v] = true;
    h.sb.allow_drop(v);
    h.dec.aborts_expected[v]++;
    const long clears = h.chan.clears(v);
    const long aborts = h.dec.aborts[v];
    bool written = false;
    h.regs.post_write(reg::ctx(v, reg::kCtxCmd), reg::kCmdReset, 0xF, [&] { written = true; });
    if (stall > 0) {
      h.env.run(stall);
      if (!written) h.env.fail("the RESET write was not done during the stall");
      const uint32_t state = read_ctx(h, v, reg::kCtxState) & 7;
      if (h.dec.aborts[v] != aborts)
        h.env.fail(ctx_name(v) + ": abort with its beat still waiting on TREADY");
      if (state != reg::kResetting)
        h.env.fail(ctx_name(v) + ": CTX_STATE " + std::to_string(state) + " with its beat still waiting on TREADY");
      h.dec.tready_p = 0.8;
    }
    h.wait_state(v, reg::kDisabled, 100000);
    h.env.wait_until([&] { return h.dec.aborts[v] > aborts && h.chan.clears(v) > clears; }, 20000,
                     "the abort and clear of " + ctx_name(v) + "'s reset");
    on_bus = -1;
    const long beats_after = h.dec.beats[v] - beats_at_reset;
    if (kind == 0 && beats_after < 1) h.env.fail(ctx_name(v) + ": the beat waiting on TREADY never left");
    h.sb.flush(v, "context reset");
    h.est.restart(v);
    h.est.hold[v] = false;
    const uint32_t evt = read_ctx(h, v, reg::kEvent);
    h.regs.write(reg::ctx(v, reg::kEvent), evt);
    if (!(evt & reg::kEvtResetDone)) h.env.fail(ctx_name(v) + ": RESET_DONE not set");

    const int credit = h.dec.granted(v);
    h.info("reset_cut: round " + std::to_string(round) + ", " + ctx_name(v) + " (" + std::to_string(lpv) +
           " LLRs a vector), " + kinds[kind] + ", reset " + std::to_string(cut) + "+ beats into the block, " +
           std::to_string(beats_after) + " beats left after the RESET write" +
           (stall ? " (TREADY low " + std::to_string(stall) + " cycles)" : std::string()) + ", the sink holds " +
           std::to_string(credit) + " credits");

    // Exactly the held credit is spent on a block that needs more
    clear_stats(h, v);
    closed[v] = false;
    h.enable(v);
    const long before = h.dec.beats[v];
    h.send(v, credit + 1, random_channel(h, 5, 20));
    h.env.wait_until([&] { return h.dec.beats[v] - before >= credit; }, 100000,
                     ctx_name(v) + " to spend the " + std::to_string(credit) + " credits the sink holds");
    h.env.run(3000);
    if (h.dec.beats[v] - before != credit || h.dec.granted(v) != 0)
      h.env.fail(ctx_name(v) + ": " + std::to_string(h.dec.beats[v] - before) + " beats left on the " +
                 std::to_string(credit) + " credits the sink held after the reset");
    h.dec.withhold[v] = false;
    h.env.wait_until([&] { return h.sb.pending(v) == 0; }, 100000, ctx_name(v) + "'s block once credit returned");
  }
  feeding = false;
  h.dec.tready_p = 1.0;
  h.finish_clean(all);
  h.info("reset_cut: beats waited on TREADY for up to " + std::to_string(hold->longest) + " cycles, each held unchanged");
}

// ---------------------------------------------------------------------------
// Egress space short. Contexts hold their minimum reserve and no shared page,
// and their sinks grant a few credits and then withhold them for long
// stretches, so groups wait for space. Blocks are whole groups, so every word
// holds two full beats and a group's words follow the previous group's. For
// every group we find the cycle in which its space was free, counting a word
// free once both of its beats were accepted and a page once all its words
// were, and the cycle in which it issued. The delay is printed for one
// context alone and for all of them at once. A group issued while the words
// free (less two for an output register) are fewer than it needs would
// overrun the reserve and fails the test.

struct EgressTrack {
  int ctx = 0;
  int group_words = 0;  // G, words of a 16-vector group
  int reserve = 0;      // pages
  long beats = 0;
  long words_issued = 0;
  long last_group = -1000;
  std::vector<long> freed;  // cycle each word became free
  std::vector<long> delay_word, delay_page;
  long page_early = 0;
  long unconstrained = 0;
  std::vector<int> block_groups;  // groups of each block sent, in order
  size_t block = 0;
  int group_in_block = 0;
  std::vector<long> delay_block_first;  // page delays of groups that open a block
};

std::string spread(std::vector<long> v) {
  if (v.empty()) return "none";
  std::sort(v.begin(), v.end());
  const auto at = [&](double q) { return v[std::min(v.size() - 1, size_t(q * double(v.size())))]; };
  return std::to_string(v.size()) + " groups, min " + std::to_string(v.front()) + ", median " + std::to_string(at(0.5)) +
         ", 90% " + std::to_string(at(0.9)) + ", max " + std::to_string(v.back()) + " cycles";
}

void test_llr_egress_short(Harness &h) {
  // Small windows from the first grant on, so that a withholding sink stops its context soon
  for (int c = 0; c < h.num_ctx; c++) h.dec.window[c] = h.env.uniform(2, 6);
  h.start();
  const jmd::Build &b = h.build;
  // Context 0, alone in the first phase, has the largest group of its reserve (12 of 32 words)
  std::vector<Mode> modes = {make_mode(std::min(8, b.nr_max), 4, 2, 4), make_mode(4, 4, 1, 4), make_mode(4, 2, 0, 4)};
  if (b.nt_max >= 8) modes.push_back(make_mode(b.nr_max, 8, 1, 4));
  const int n = std::min(h.num_ctx, 8);
  std::vector<EgressTrack> track(h.num_ctx);
  std::vector<int> ctxs;
  for (int c = 0; c < n; c++) {
    const Mode m = modes[size_t(c) % modes.size()];
    const int rsv = min_reserve(m);
    const uint32_t value = uint32_t(rsv);
    h.regs.write(reg::ctx(c, reg::kEgrRsv), value);
    h.expect_reg(reg::ctx(c, reg::kEgrRsv), value, ctx_name(c) + " EGR_RSV");
    h.setup(c, setup_of(m));
    track[c].ctx = c;
    track[c].group_words = m.nt * m.bits_per_dim();
    track[c].reserve = rsv;
    ctxs.push_back(c);
  }

  bool measuring = false;
  std::string overrun;
  Env &env = h.env;
  latency_log().on_issue = [&](int c, bool first) {
    if (!first || c >= n) return;
    EgressTrack &t = track[c];
    const long now = env.cycle();
    const long w = t.words_issued, g = t.group_words, cap = 16L * t.reserve;
    const long need_word = w + g - cap;
    const long need_page = 16 * ((w + g - 1) / 16 + 1 - t.reserve);
    const long own = t.last_group + 64;
    t.words_issued += g;
    t.last_group = now;
    const bool opens = t.group_in_block == 0;
    if (t.block < t.block_groups.size() && ++t.group_in_block == t.block_groups[t.block]) {
      t.block++;
      t.group_in_block = 0;
    }
    // The failure is raised from the cycle task, not from inside the model's evaluation
    if (need_word > long(t.freed.size()) + 2 && overrun.empty())
      overrun = ctx_name(c) + ": group issued at cycle " + std::to_string(now) + " with " +
                std::to_string(w - long(t.freed.size())) + " of its " + std::to_string(cap) +
                " reserve words in use, which leaves no room for its " + std::to_string(g) + " words";
    if (!measuring) return;
    if (need_page > long(t.freed.size())) {
      t.page_early++;
      return;
    }
    const long free_word = need_word > 0 ? t.freed[size_t(need_word - 1)] : -1;
    const long free_page = need_page > 0 ? t.freed[size_t(need_page - 1)] : -1;
    if (need_page <= 0 || free_page < own) {
      t.unconstrained++;
      return;
    }
    // A group that opens a block may also wait for its block's QR
    (opens ? t.delay_block_first : t.delay_page).push_back(now - free_page);
    if (free_word >= own) t.delay_word.push_back(now - free_word);
  };
  env.every_cycle([&] {
    if (!overrun.empty()) env.fail(overrun);
    const Ports &p = env.ports();
    if (!p.rst_n || !p.llr_tvalid || !p.llr_tready || int(p.llr_tid) >= n) return;
    EgressTrack &t = track[p.llr_tid];
    if (++t.beats % 2 == 0) t.freed.push_back(env.cycle());
  });

  // Each sink withholds and grants in turn
  auto toggle = toggle_withhold(h, ctxs);

  auto phase = [&](const std::vector<int> &run, int blocks, const char *label) {
    for (int c : ctxs) {
      track[c].delay_word.clear();
      track[c].delay_page.clear();
      track[c].delay_block_first.clear();
      track[c].page_early = track[c].unconstrained = 0;
    }
    for (int c : run) toggle->on[c] = true;
    // Blocks of whole groups, so that every word holds two full beats
    for (int k = 0; k < blocks; k++)
      for (int c : run) {
        const int groups = h.env.uniform(2, 6);
        track[c].block_groups.push_back(groups);
        h.send(c, 16 * groups, random_channel(h, 5, 20));
      }
    measuring = true;
    h.wait_done(2000000, std::string("the blocks of the ") + label + " phase");
    measuring = false;
    for (int c : run) {
      toggle->on[c] = false;
      h.dec.withhold[c] = false;
    }
    std::vector<long> word, page, opening;
    long early = 0, free = 0;
    for (int c : run) {
      word.insert(word.end(), track[c].delay_word.begin(), track[c].delay_word.end());
      opening.insert(opening.end(), track[c].delay_block_first.begin(), track[c].delay_block_first.end());
      page.insert(page.end(), track[c].delay_page.begin(), track[c].delay_page.end());
      early += track[c].page_early;
      free += track[c].unconstrained;
    }
    std::printf("egress_short: %s, %zu contexts at their minimum reserve without shared pages, sinks withholding: "
                "issue after the pages it needs are free: %s (groups that open a block: %s); after the words it needs "
                "are free: %s; %ld groups issued before whole pages were free; %ld groups not held back by space\n",
                label, run.size(), spread(page).c_str(), spread(opening).c_str(), spread(word).c_str(), early, free);
    if (page.size() < 5) h.env.fail(std::string("fewer than 5 groups waited for egress space in the ") + label + " phase");
  };
  phase({ctxs[0]}, 8, "one context");
  phase(ctxs, 4, "all contexts");
  latency_log().on_issue = nullptr;
  h.finish_clean(ctxs);
}

const TestRegistration r_adversary("mem_adversary", test_mem_adversary);
const TestRegistration r_4k_align("mem_4k_align", test_mem_4k_align);
const TestRegistration r_limit("mem_limit", test_mem_limit);
const TestRegistration r_err_beats("mem_err_beats", test_mem_err_beats);
const TestRegistration r_err_resetting("mem_err_resetting", test_mem_err_resetting);
const TestRegistration r_llr_stall("llr_stall", test_llr_stall);
const TestRegistration r_llr_reset_cut("llr_reset_cut", test_llr_reset_cut);
const TestRegistration r_llr_egress_short("llr_egress_short", test_llr_egress_short);

}  // namespace
}  // namespace tb
