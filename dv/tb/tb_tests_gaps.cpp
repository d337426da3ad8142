// AXI errors while DRAINING and at the cut-off cycle, deep AXI_LIMIT, every LLR remainder, shared egress pages
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <numeric>
#include <set>
#include <string>
#include <vector>

#include "tb_latency.h"
#include "tb_reads.h"
#include "tb_tests.h"

namespace tb {
namespace {

using jmd::Mode;

// The victim's reads end, then it is reset, its error record cleared and it is enabled again
void recover_victim(Harness &h, ReadLog &log, int v) {
  h.chan.discard(v);
  h.env.wait_until([&] { return h.memory.outstanding(v) == 0; }, 20000, "the victim's reads to end");
  h.memory.clear_errors();
  h.reset_ctx(v, true);
  log.first_error[v] = -1;
  clear_stats(h, v);
  h.enable(v);
}

// Register reads of one address back to back, each with the cycle it sampled
// (the cycle after its AR handshake)
struct Poll {
  bool on = false;
  uint32_t addr = 0;
  std::vector<std::pair<long, uint32_t>> seen;
  long ar = -1;
  bool busy = false;
};

std::shared_ptr<Poll> poll_register(Harness &h) {
  auto poll = std::make_shared<Poll>();
  Harness *hp = &h;
  h.env.every_cycle([poll, hp] {
    const Ports &p = hp->env.ports();
    if (p.rst_n && p.s_arvalid && p.s_arready) poll->ar = hp->env.cycle();
    if (!poll->on || poll->busy) return;
    poll->busy = true;
    hp->regs.post_read(poll->addr, [poll](uint32_t v) {
      poll->seen.push_back({poll->ar + 1, v});
      poll->busy = false;
    });
  });
  return poll;
}

// ---------------------------------------------------------------------------
// AXI errors of a context that is DRAINING. Block A of the victim has issued
// and waits for LLR credits its sink withholds, so the drain cannot end. A
// read of the victim taken while RUNNING is held in memory across the DRAIN
// write and answers with an error hundreds of cycles into the drain: the
// channel read of the next block (error on its first or last beat, or on the
// second piece of a read split at a 4 KB line) or the descriptor read of the
// next block. In two rounds the sink grants credits one at a time during the
// drain, so beats of A leave while DRAINING. The victim must go FAULTED with AXI_ERR,
// EVENT.FAULT alone and its IRQ_STATUS bit, take no read after t+2 and no
// descriptor read while DRAINING, issue nothing from the fault on, and stay
// FAULTED without DRAIN_DONE or an abort once its credits return. A reset
// then recovers it. The other contexts run beside it with every LLR compared.

void test_err_draining(Harness &h) {
  const int v = 1;
  h.dec.window[v] = 8;
  h.start();
  auto log = watch_reads(h);
  Memory &mem = h.memory;
  mem.latency_min = 2;
  mem.latency_max = 60;
  mem.error_junk = true;
  h.est.straddle_p = 0;
  const int n = std::min(h.num_ctx, 4);
  // One beat per vector and 8 words a group, so the egress reserve of 3 pages holds 96 vectors
  const Mode vm = make_mode(4, 4, 1, 4);
  std::vector<int> ctxs, others;
  for (int c = 0; c < n; c++) {
    CtxSetup s = setup_of(c == v ? vm : random_mode(h));
    s.axi_limit = c == v ? 8 : h.env.uniform(1, 8);
    s.event_en = c == v ? reg::kEvtFault : 0;
    h.setup(c, s);
    ctxs.push_back(c);
    if (c != v) others.push_back(c);
  }
  const uint32_t base = reg::ctx(v, 0);
  bool feeding = true;
  h.env.every_cycle([&] {
    if (!feeding) return;
    for (int c : others)
      if (h.sb.pending(c) < 3 && h.chan.queued(c) < 60) h.send(c, h.env.uniform(5, 40), random_channel(h));
  });

  std::vector<long> issues;  // cycles of the victim's vector issues
  latency_log().on_issue = [&](int c, bool) {
    if (c == v) issues.push_back(h.env.cycle());
  };
  long irq_rise = -1;
  h.env.every_cycle([&] {
    if (irq_rise < 0 && h.env.ports().irq) irq_rise = h.env.cycle();
  });

  uint64_t held_addr = 0;
  bool holding = false;
  mem.held = [&](int c, uint64_t addr) { return holding && c == v && addr == held_addr; };

  const char *kinds[5] = {"first beat of the next block's channel read", "last beat of the next block's channel read",
                          "next block's descriptor read", "second piece of a channel read split at a 4 KB line",
                          "next block's channel read, with credits trickling during the drain"};
  long channel_reads_draining = 0;
  for (int round = 0; round < 10; round++) {
    const int kind = round % 5;
    const int resp = 2 + (round % 5 + round / 5) % 2;
    const std::string what = std::string(resp == 2 ? "SLVERR" : "DECERR") + " on the " + kinds[kind];
    h.env.wait_until([&] { return h.sb.pending(v) == 0 && mem.outstanding(v) == 0; }, 200000, "the victim to go idle");

    // Block A issues and then waits for credits
    const size_t issued = issues.size();
    h.send(v, 150, random_channel(h, 5, 20));
    h.env.wait_until([&] { return issues.size() > issued && h.sb.open(v); }, 100000, "block A to issue and start leaving");
    h.dec.withhold[v] = true;
    h.env.wait_until([&] { return h.dec.granted(v) == 0; }, 20000, "the victim's sink to run dry");

    // The read to fail, held in memory
    const int entries = h.est.ring_entries(v);
    const uint64_t slot = h.est.ring_base(v) + 16 * uint64_t(h.est.prod(v) % entries);
    if (kind == 3) h.est.next_channel[v] = h.est.fresh_line(v) - 16 * uint64_t(h.env.uniform(1, 2));
    const Block &b = h.send(v, h.env.uniform(3, 20), random_channel(h));
    const int beats = int(channel_bytes(b.mode) / 16);
    uint64_t at = 0;
    if (kind == 2) {
      held_addr = at = slot;
    } else if (kind == 3) {
      held_addr = at = (b.channel_addr | 0xFFF) + 1;
    } else {
      held_addr = b.channel_addr;
      at = b.channel_addr + (kind == 1 ? 16 * uint64_t(beats - 1) : 0);
    }
    holding = true;
    h.send(v, h.env.uniform(3, 20), random_channel(h));
    h.sb.allow_drop(v);
    mem.inject_error(at, 16, resp);
    h.env.wait_until([&] {
      for (const auto &o : log->open)
        if (log->reads[o.second].addr == held_addr) return true;
      return false;
    }, 20000, "the held read of the victim");
    h.env.run(h.env.uniform(0, 40));

    // DRAIN, checked to hold
    h.regs.write(base + reg::kCtxCmd, reg::kCmdDrain);
    const long drain_at = write_effect(h, *log);
    h.env.run(h.env.uniform(100, 600));
    if (kind == 4) {
      const long beats_before = h.dec.beats[v];
      for (int k = 0; k < 6; k++) {
        h.dec.force_grant(v, 1);
        h.env.run(h.env.uniform(20, 80));
      }
      if (h.dec.beats[v] - beats_before != 6)
        h.env.fail(ctx_name(v) + ": " + std::to_string(h.dec.beats[v] - beats_before) +
                   " beats left while DRAINING on 6 credits granted one at a time");
    }
    const uint32_t draining = read_ctx(h, v, reg::kCtxState) & 7;
    if (draining != reg::kDraining)
      h.env.fail(ctx_name(v) + ": CTX_STATE " + std::to_string(draining) + " with block A waiting for LLR credits, expected DRAINING");

    // The error while DRAINING
    log->first_error[v] = -1;
    irq_rise = -1;
    holding = false;
    h.env.wait_until([&] { return log->first_error[v] >= 0; }, 20000, "the error beat of the victim");
    const long t = log->first_error[v];
    h.wait_state(v, reg::kFaulted, 20000);
    h.expect_reg(base + reg::kFault, reg::kFaultAxi, ctx_name(v) + " FAULT after an " + what + " while DRAINING");
    h.expect_reg(base + reg::kEvent, reg::kEvtFault, ctx_name(v) + " EVENT after an " + what + " while DRAINING");
    h.expect_reg(reg::kIrqStatus, 1u << v, "IRQ_STATUS after an " + what + " of " + ctx_name(v) + " while DRAINING");
    if (irq_rise < 0) h.env.fail(ctx_name(v) + ": o_irq did not rise");
    for (int c : others) {
      h.expect_reg(reg::ctx(c, reg::kFault), 0, ctx_name(c) + " FAULT beside the victim");
      h.expect_reg(reg::ctx(c, reg::kCtxState), reg::kRunning | (read_ctx(h, c, reg::kCtxState) & 0xF00),
                   ctx_name(c) + " CTX_STATE beside the victim");
    }

    // Credits return: packed words may leave, nothing issues, the drain does not complete
    const long beats_before = h.dec.beats[v];
    h.dec.withhold[v] = false;
    h.env.run(3000);
    h.expect_reg(base + reg::kCtxState, reg::kFaulted | (read_ctx(h, v, reg::kCtxState) & 0xF00),
                 ctx_name(v) + " CTX_STATE once its credits returned after the fault");
    h.expect_reg(base + reg::kEvent, reg::kEvtFault, ctx_name(v) + " EVENT once its credits returned after the fault");
    for (long x : issues)
      if (x >= irq_rise)
        h.env.fail(ctx_name(v) + ": vector issued at cycle " + std::to_string(x) + ", after the fault (o_irq rose at " +
                   std::to_string(irq_rise) + ")");
    for (const ReadLog::Read &x : log->reads) {
      if (x.ctx != v || x.handshake <= drain_at) continue;
      if (x.handshake > t + 3)
        h.env.fail(ctx_name(v) + ": read of " + hex(x.addr) + " handshaken at t+" + std::to_string(x.handshake - t) +
                   ", so taken after t+2 for its error beat at t = " + std::to_string(t));
      if (log->descriptor(x))
        h.env.fail(ctx_name(v) + ": descriptor read of " + hex(x.addr) + " handshaken at cycle " + std::to_string(x.handshake) +
                   ", while DRAINING from cycle " + std::to_string(drain_at));
      channel_reads_draining++;
    }
    h.info("err_draining: round " + std::to_string(round) + ", " + what + " at cycle " + std::to_string(t) + ", " +
           std::to_string(t - drain_at) + " cycles into the drain; o_irq rose at t+" + std::to_string(irq_rise - t) + "; " +
           std::to_string(h.dec.beats[v] - beats_before) + " beats left after the fault");

    // Reset and a block in the victim's mode
    recover_victim(h, *log, v);
    h.send(v, h.env.uniform(5, 30), random_channel(h));
  }
  feeding = false;
  mem.held = nullptr;
  latency_log().on_issue = nullptr;
  h.finish_clean(ctxs);
  h.info("err_draining: 10 faults while DRAINING; " + std::to_string(channel_reads_draining) +
         " channel reads of the victim handshaken during its drains, no descriptor read");
  if (log->arready_low > 0) h.env.fail("ARREADY was low, so the cut-off check does not apply");
}

// ---------------------------------------------------------------------------
// The cut-off after an AXI error to the cycle. The victim is idle with an
// empty channel buffer, and the descriptor reads of its next two blocks are
// held in memory. Letting the first one go in cycle s makes the victim take
// the channel read of that block in a fixed cycle s + D, which reference
// rounds measure. The second descriptor read answers with an error in cycle t,
// and s is placed so that the channel read falls due in t + k for k from -1 to
// 7 (leaving out the k that puts s on t). The master may take it for k up to 2 and must not for k of 3 or more.
// For k of 0 or less the read is due before the error can be known, so it
// must be taken in exactly t + k, which confirms D in the error rounds.
// CTX_STATE is read back to back around t: it must not show FAULTED before
// t + 3, and o_irq (EVENT.FAULT alone enabled) rises one cycle after it does.

void test_err_cutoff(Harness &h) {
  h.start();
  auto log = watch_reads(h);
  auto poll = poll_register(h);
  Memory &mem = h.memory;
  mem.latency_min = mem.latency_max = 1;
  h.est.straddle_p = 0;
  const int v = 0;
  const int n = std::min(h.num_ctx, 4);
  std::vector<int> ctxs, others;
  for (int c = 0; c < n; c++) {
    CtxSetup s = setup_of(c == v ? make_mode(4, 2, 0, 4) : random_mode(h));
    s.axi_limit = 8;
    s.event_en = c == v ? reg::kEvtFault : 0;
    h.setup(c, s);
    ctxs.push_back(c);
    if (c != v) others.push_back(c);
  }
  const uint32_t base = reg::ctx(v, 0);

  // Victim reads wait for their release cycle; reads not listed wait until let go
  std::map<uint64_t, long> release;
  bool holding = false;
  mem.held = [&](int c, uint64_t addr) {
    if (!holding || c != v) return false;
    auto it = release.find(addr);
    return it == release.end() || h.env.cycle() < it->second;
  };
  long irq_rise = -1;
  bool watch_irq = false;
  h.env.every_cycle([&] {
    if (watch_irq && irq_rise < 0 && h.env.ports().irq) irq_rise = h.env.cycle();
  });

  // The other contexts keep the datapath busy with one long block each, whose reads are done before a round
  auto settle_others = [&] {
    for (int c : others)
      if (h.sb.pending(c) == 0) h.send(c, h.env.uniform(150, 300), random_channel(h));
    h.env.wait_until([&] {
      for (int c : others)
        if (mem.outstanding(c) > 0 || h.est.unposted(c) > 0 || h.est.doorbell_pending(c)) return false;
      return h.regs.idle();
    }, 50000, "the other contexts' reads to end");
    h.env.run(50);
  };

  struct Round {
    long s = -1, t = -1;
    uint64_t d1 = 0, d2 = 0, c1 = 0;
  };
  // Posts two blocks of the victim and waits for both descriptor reads to be held
  auto arm = [&](Round &r) {
    h.env.wait_until([&] { return h.sb.pending(v) == 0 && mem.outstanding(v) == 0; }, 100000, "the victim to go idle");
    settle_others();
    release.clear();
    holding = true;
    const int entries = h.est.ring_entries(v);
    r.d1 = h.est.ring_base(v) + 16 * uint64_t(h.est.prod(v) % entries);
    r.d2 = h.est.ring_base(v) + 16 * uint64_t((h.est.prod(v) + 1) % entries);
    r.c1 = h.send(v, h.env.uniform(2, 6), random_channel(h)).channel_addr;
    h.send(v, h.env.uniform(2, 6), random_channel(h));
    release[r.c1] = 0;
    h.env.wait_until([&] { return mem.outstanding(v) == 2 && h.est.unposted(v) == 0 && h.regs.idle(); }, 20000,
                     "the victim's two descriptor reads");
    h.env.run(20);
  };
  // Handshake of the victim's channel read of the first block, -1 if none
  auto channel_handshake = [&](const Round &r, long from) {
    for (const ReadLog::Read &x : log->reads)
      if (x.ctx == v && x.addr == r.c1 && x.handshake >= from) return x.handshake;
    return -1L;
  };
  // No AR handshake and no R beat of another context between the cycles
  auto undisturbed = [&](long from, long to) {
    for (const ReadLog::Read &x : log->reads)
      if (x.ctx != v && ((x.handshake >= from && x.handshake <= to) || (x.last >= from && x.last <= to))) return false;
    return true;
  };

  // Reference rounds: D from the release of the first descriptor read
  std::set<long> spans;
  for (int round = 0; round < 3; round++) {
    Round r;
    arm(r);
    r.s = h.env.cycle() + 10;
    release[r.d1] = r.s;
    h.env.run(60);
    const long hs = channel_handshake(r, r.s);
    if (hs < 0) h.env.fail(ctx_name(v) + ": no channel read within 50 cycles of its descriptor");
    const ReadLog::Read *d1 = nullptr;
    for (const ReadLog::Read &x : log->reads)
      if (x.ctx == v && x.addr == r.d1 && x.last >= r.s) d1 = &x;
    if (!d1 || d1->last != r.s) h.env.fail("the first descriptor read was not answered in its release cycle");
    spans.insert(hs - 1 - r.s);
    holding = false;
  }
  if (spans.size() != 1)
    h.env.fail(ctx_name(v) + ": the channel read followed its descriptor after varying delays, so the cut-off cannot be placed to the cycle");
  const long span = *spans.begin();
  h.info("cutoff: the channel read is taken " + std::to_string(span) + " cycles after its descriptor's RLAST beat");

  // Error rounds
  std::map<int, std::pair<int, int>> taken;  // k -> (rounds, reads taken)
  std::vector<int> ks;
  for (int k = -1; k <= 7; k++)
    if (k != span) ks.push_back(k);
  int rounds = 0, retries = 0;
  long latest_faulted_gap = 0;
  for (int pass = 0; pass < 2; pass++)
    for (int k : ks) {
      const int resp = (rounds++ % 2) ? 3 : 2;
      Round r;
      arm(r);
      h.sb.allow_drop(v);
      mem.inject_error(r.d2, 16, resp);
      r.t = h.env.cycle() + 20;
      r.s = r.t + k - span;
      release[r.d1] = r.s;
      release[r.d2] = r.t;
      h.regs.jitter = false;
      poll->addr = base + reg::kCtxState;
      poll->seen.clear();
      irq_rise = -1;
      watch_irq = true;
      h.env.run(std::min(r.s, r.t) - h.env.cycle() - 12);
      poll->on = true;
      h.env.run(std::max(r.s, r.t) - h.env.cycle() + 40);
      poll->on = false;
      h.regs.wait_idle();
      h.regs.jitter = true;
      watch_irq = false;

      const std::string what = "k=" + std::to_string(k) + " (" + (resp == 2 ? "SLVERR" : "DECERR") + ")";
      const bool on_plan = log->first_error[v] == r.t && undisturbed(std::min(r.s, r.t) - 2, std::max(r.s, r.t) + span + 4);
      const long hs = channel_handshake(r, std::min(r.s, r.t));
      const long due = r.t + k;

      // Every read of the victim after its error: none taken after t + 2
      for (const ReadLog::Read &x : log->reads)
        if (x.ctx == v && x.handshake > r.t + 3)
          h.env.fail(ctx_name(v) + ", " + what + ": read of " + hex(x.addr) + " handshaken at t+" +
                     std::to_string(x.handshake - r.t) + " with ARREADY high, so taken after t+2 for its error beat at t = " +
                     std::to_string(r.t));
      if (!on_plan) {
        retries++;
        if (retries > 10) h.env.fail("cutoff: too many rounds disturbed by other reads");
        h.info("cutoff: " + what + " disturbed by another context's read or beat, repeated");
      } else {
        if (k <= 0 && hs - 1 != due)
          h.env.fail(ctx_name(v) + ", " + what + ": the channel read due at t" + (k < 0 ? "" : "+") + std::to_string(k) +
                     ", before the error could be known, was " +
                     (hs < 0 ? std::string("never taken") : "taken at t+" + std::to_string(hs - 1 - r.t)));
        if (hs >= 0 && hs - 1 != due)
          h.env.fail(ctx_name(v) + ", " + what + ": the channel read due at t+" + std::to_string(k) + " was taken at t+" +
                     std::to_string(hs - 1 - r.t));
        taken[k].first++;
        taken[k].second += hs >= 0;
      }

      // CTX_STATE against the cut-off and o_irq
      h.wait_state(v, reg::kFaulted, 2000);
      if (irq_rise < 0) h.env.fail(ctx_name(v) + ", " + what + ": o_irq never rose");
      long first_faulted = -1;
      for (const auto &e : poll->seen) {
        const bool faulted = (e.second & 7) == reg::kFaulted;
        if (faulted && first_faulted < 0) first_faulted = e.first;
        if (faulted && e.first <= r.t + 2)
          h.env.fail(ctx_name(v) + ", " + what + ": CTX_STATE sampled at t+" + std::to_string(e.first - r.t) +
                     " shows FAULTED, before the cut-off at t+2");
        if (faulted != (e.first >= irq_rise - 1))
          h.env.fail(ctx_name(v) + ", " + what + ": CTX_STATE sampled at t+" + std::to_string(e.first - r.t) + " reads " +
                     hex(e.second) + " with o_irq rising at t+" + std::to_string(irq_rise - r.t) +
                     ", and EVENT.FAULT is set one cycle after CTX_STATE first shows FAULTED");
      }
      if (first_faulted < 0) h.env.fail(ctx_name(v) + ", " + what + ": no CTX_STATE read around the error showed FAULTED");
      latest_faulted_gap = std::max(latest_faulted_gap, irq_rise - 1 - r.t);
      h.expect_reg(base + reg::kFault, reg::kFaultAxi, ctx_name(v) + " FAULT, " + what);

      // Recovery: every read of the victim ends, then it is reset and runs a block
      holding = false;
      recover_victim(h, *log, v);
      for (int c : others) h.expect_reg(reg::ctx(c, reg::kFault), 0, ctx_name(c) + " FAULT beside the victim");
    }

  std::string text;
  for (const auto &e : taken)
    text += " t" + std::string(e.first < 0 ? "" : "+") + std::to_string(e.first) + ": " + std::to_string(e.second.second) +
            " of " + std::to_string(e.second.first) + ";";
  h.info("cutoff: channel reads taken when due at" + text + " CTX_STATE first FAULTED at t+" +
         std::to_string(latest_faulted_gap) + " at the latest");
  for (int k : {2, 3, 4})
    expect_stat(h, taken[k].first > 0, "no undisturbed round with the read due at t+" + std::to_string(k));
  mem.held = nullptr;
  h.send(v, 10, random_channel(h));
  h.finish_clean(ctxs);
  if (log->arready_low > 0) h.env.fail("ARREADY was low, so the cycle checks do not apply");
}

// ---------------------------------------------------------------------------
// AXI_LIMIT 1 to 8 on as many contexts at once (two phases in the reduced
// build), each with one- and two-vector blocks whose channel blocks all cross a
// 4 KB line, so every fetch is two reads, and memory latencies of up to 600
// cycles. With ARREADY held high each read is taken in the cycle before its
// handshake, and it must be taken while fewer than AXI_LIMIT reads of its
// context count (up to and including the cycle after their RLAST beat).
// Limits 1 to 3 must be reached, and 1 and 2 must hold a read back at least
// once. The block reads at most two descriptors ahead, so higher limits may
// never be reached. How close each comes is printed.

void test_limit_deep(Harness &h) {
  h.start();
  auto log = watch_reads(h);
  Memory &mem = h.memory;
  mem.latency_min = 1;
  mem.latency_max = 600;
  mem.rgap_p = 0.3;
  h.est.straddle_p = 1.0;
  const int n = std::min(h.num_ctx, 8);
  std::vector<int> ctxs;
  std::vector<std::vector<std::pair<long, int>>> limits(h.num_ctx);
  for (int c = 0; c < n; c++) {
    CtxSetup s = setup_of(make_mode(4 + c % 3, 2, c % 3, 4));
    s.axi_limit = c + 1;
    s.ring_log2 = 4;
    h.setup(c, s);
    limits[c].push_back({0, c + 1});
    ctxs.push_back(c);
  }
  auto limit_at = [&](int c, long x) {
    int value = 2;
    for (const auto &e : limits[c])
      if (e.first <= x) value = e.second;
    return value;
  };
  bool feeding = true;
  h.env.every_cycle([&] {
    if (!feeding) return;
    for (int c : ctxs)
      if (h.est.unposted(c) < 4 && h.sb.pending(c) < 24) h.send(c, h.env.uniform(1, 2), random_channel(h));
  });

  // Per limit: reads, the most counting when one was taken, reads taken in the first cycle allowed
  struct Tally {
    long reads = 0, held_back = 0;
    int most = 0;
  };
  auto tally_reads = [&] {
    std::map<int, Tally> tally;
    for (size_t i = 0; i < log->reads.size(); i++) {
      const ReadLog::Read &r = log->reads[i];
      const long taken = r.handshake - 1;
      const int limit = limit_at(r.ctx, taken);
      const int count = log->counting(r.ctx, taken, i);
      if (count >= limit)
        h.env.fail(ctx_name(r.ctx) + ": read of " + hex(r.addr) + " handshaken at cycle " + std::to_string(r.handshake) +
                   ", so taken at " + std::to_string(taken) + " with " + std::to_string(count) +
                   " reads of the context counting and AXI_LIMIT " + std::to_string(limit) + " in force");
      // A limit changed in the cycle before leaves that cycle out of the tally
      if (limit_at(r.ctx, taken - 1) != limit) continue;
      Tally &t = tally[limit];
      t.reads++;
      t.most = std::max(t.most, count + 1);
      t.held_back += log->counting(r.ctx, taken - 1, i) >= limit;
    }
    return tally;
  };
  auto aims_met = [&](std::map<int, Tally> tally) {
    for (int limit = 1; limit <= 3; limit++)
      if (tally[limit].most != limit || (limit < 3 && tally[limit].held_back == 0)) return false;
    return true;
  };

  // Limits 1 to 3 are all set in the first phase. Three reads of one context
  // count together only a few times in 25,000 cycles, and seed 4 of the full
  // build had none at limit 3, so the phase runs on in steps of 5,000 cycles,
  // up to 16, until every aim is met.
  const int phases = h.num_ctx >= 8 ? 1 : 2;
  int extra = 0;
  for (int phase = 0; phase < phases; phase++) {
    if (phase > 0)
      for (int c : ctxs) {
        const int value = n * phase + c + 1;
        mem.limit[c] = std::max(mem.limit[c], value);
        h.regs.write(reg::ctx(c, reg::kAxiLimit), uint32_t(value));
        limits[c].push_back({log->b_rise, value});
      }
    h.env.run(h.num_ctx >= 8 ? 25000 : 30000);
    if (phase == 0)
      for (; extra < 16 && !aims_met(tally_reads()); extra++) h.env.run(5000);
  }
  feeding = false;
  h.finish_clean(ctxs);
  if (log->arready_low > 0) h.env.fail("ARREADY was low, so the cycle checks do not apply");

  std::map<int, Tally> tally = tally_reads();
  std::string text;
  for (const auto &e : tally)
    text += " limit " + std::to_string(e.first) + ": " + std::to_string(e.second.reads) + " reads, at most " +
            std::to_string(e.second.most) + " counting, " + std::to_string(e.second.held_back) + " taken in the first cycle allowed;";
  h.info("limit_deep:" + text + " first phase " + std::to_string(5000 * extra) + " cycles longer");
  for (int limit = 1; limit <= 3; limit++) {
    const Tally &t = tally[limit];
    expect_stat(h, t.most == limit, "AXI_LIMIT " + std::to_string(limit) + " was not reached");
    expect_stat(h, limit == 3 || t.held_back > 0, "AXI_LIMIT " + std::to_string(limit) + " never held a read back");
  }
}

// ---------------------------------------------------------------------------
// TKEEP and TLAST for every remainder. For each Nt and modulation of the
// build, a vector has L = 2 Nt b LLRs, and the last beat of a block of n
// vectors holds n L mod 16 of them (16 when that is 0), which repeats with a
// period of 16 / gcd(L, 16) in n. Every mode gets blocks of 1 to that period,
// of 16 more (behind a full group) and of 32 to 64 more, in a random order. The
// scoreboard checks every beat's TKEEP, TLAST, zero bytes outside TKEEP and
// LLRs against the model. The contexts step through the modes by commits
// bound to their next descriptor, so a block also follows one of another
// mode. Half the sinks grant one credit at a time and TREADY drops now and
// then, so beats of the contexts interleave. The test fails unless every last-
// beat count of every mode was seen.

void test_llr_remainders(Harness &h) {
  const jmd::Build &b = h.build;
  for (int c = 0; c < h.num_ctx; c++) h.dec.window[c] = c % 2 ? 1 : 64;
  h.start();
  h.dec.tready_p = 0.85;
  struct Job {
    Mode mode;
    std::vector<int> lengths;
  };
  std::vector<Job> jobs;
  for (int nt = 2; nt <= b.nt_max; nt++)
    for (int mod = 0; mod < 3; mod++) {
      Job j;
      const int nr = h.env.chance(0.7) ? std::max(4, nt) : h.env.uniform(std::max(4, nt), b.nr_max);
      j.mode = make_mode(nr, nt, mod, 4, h.env.uniform(8, 32), h.env.chance(0.5) ? 127 : h.env.uniform(20, 126));
      const int lpv = j.mode.llrs_per_vector();
      const int period = 16 / std::gcd(lpv, 16);
      for (int len = 1; len <= period; len++) {
        j.lengths.push_back(len);
        j.lengths.push_back(16 + len);
        j.lengths.push_back(16 * h.env.uniform(2, 4) + len);
      }
      std::shuffle(j.lengths.begin(), j.lengths.end(), h.env.rng());
      jobs.push_back(j);
    }
  std::shuffle(jobs.begin(), jobs.end(), h.env.rng());

  // Last-beat LLR counts seen per mode, from the blocks the scoreboard passed
  std::map<std::pair<int, int>, std::set<int>> seen;
  h.sb.on_block_done = [&](const ExpectedBlock &e, long) {
    const int rest = int(e.llrs.size() % 16);
    seen[{e.mode.nt, e.mode.mod}].insert(rest ? rest : 16);
  };

  // Contexts take the modes in turn
  const int n = std::min<int>(h.num_ctx, int(jobs.size()));
  std::vector<int> ctxs;
  for (int c = 0; c < n; c++) ctxs.push_back(c);
  std::vector<bool> started(h.num_ctx, false);
  long blocks = 0;
  for (size_t i = 0; i < jobs.size(); i++) {
    const int c = ctxs[i % size_t(n)];
    const Job &j = jobs[i];
    if (!started[c]) {
      h.setup(c, setup_of(j.mode));
      started[c] = true;
    } else {
      wait_pending_clear(h, c);
      const uint32_t evt = h.commit(c, j.mode);
      if (evt) h.env.fail(ctx_name(c) + ": valid commit of " + mode_text(j.mode) + " rejected, EVENT " + hex(evt));
    }
    for (int len : j.lengths) h.send(c, len, random_channel(h, 5, 25));
    blocks += long(j.lengths.size());
  }
  h.finish_clean(ctxs);

  int modes = 0, counts = 0;
  for (const Job &j : jobs) {
    const int lpv = j.mode.llrs_per_vector();
    const int step = std::gcd(lpv, 16);
    const std::set<int> &got = seen[{j.mode.nt, j.mode.mod}];
    for (int k = step; k <= 16; k += step) {
      if (!got.count(k))
        h.env.fail(mode_text(j.mode) + ": no block ended with " + std::to_string(k) + " LLRs in its last beat");
      counts++;
    }
    modes++;
  }
  h.info("remainders: " + std::to_string(modes) + " modes, " + std::to_string(blocks) + " blocks on " +
         std::to_string(n) + " contexts, " + std::to_string(counts) + " last-beat LLR counts each seen, every LLR matched");
}

// ---------------------------------------------------------------------------
// Egress space with shared pages. The active contexts hold their minimum
// reserve, all but one may take shared pages up to ceilings whose sum is more
// than the pool of 18 pages, and the last takes none (ceiling 0). The idle
// contexts hold the rest of the 64 pages as reserve. The sinks withhold their
// credits at first and then for long stretches, so groups wait for space.
//
// The ports show a lower bound of the pages each context holds: its groups
// take words in order from its issue (the latency monitor), and a word is free
// once the beat holding its last LLR was accepted, allowing two words more for
// the output register, and a page once all 16 of its words are. At every issue
// the pages after the group's reservation must not exceed the context's
// reserve plus ceiling, and the pages all contexts hold beyond their reserves
// must fit the pool. Then every context with a ceiling except one withholds
// for good once the pool is taken, and the context without shared pages and
// the one left out, whose sinks still grant in stretches, must finish their
// blocks on their reserves alone.
// For each group the cycles from the first cycle the ports showed its pages
// free to its issue are printed.

struct SharedSpace {
  int lpv = 0;
  int reserve = 0;
  int ceiling = 0;
  std::deque<std::vector<long>> groups;  // LLR count at which each word of a group is read out
  std::vector<long> word_end;            // words taken, in order
  size_t freed = 0;
  long llrs = 0;       // LLRs accepted at the port
  long sent_llrs = 0;  // LLRs of the blocks sent
  long fit_since = -1;
  bool held_back = false;
  int most = 0;  // most pages held
  std::vector<long> delay;
  long early = 0, free_run = 0;
  long starved = 0;  // cycles the next group was short of shared pages only because the pool was taken

  long alloc() const { return long(word_end.size()); }
  // Pages held once g more words are taken, as the port shows them or, with
  // the output register's two words, at the least
  int pages(long g, bool least = true) const {
    const long taken = alloc() + g;
    const long gone = std::min(alloc(), long(freed) + (least ? 2 : 0));
    return int((taken + 15) / 16 - gone / 16);
  }
  int shared(long g, bool least = true) const { return std::max(0, pages(g, least) - reserve); }
};

void test_egress_shared(Harness &h) {
  for (int c = 0; c < h.num_ctx; c++) h.dec.window[c] = h.env.uniform(2, 6);
  h.start();
  const jmd::Build &b = h.build;
  const int pool = 18;
  std::vector<Mode> modes = {make_mode(std::min(8, b.nr_max), 4, 2, 4), make_mode(4, 4, 1, 4), make_mode(5, 3, 2, 4),
                             make_mode(4, 2, 0, 4)};
  if (b.nt_max >= 8) {
    modes.insert(modes.begin() + 1, make_mode(b.nr_max, 8, 1, 4));
    modes.insert(modes.begin() + 3, make_mode(8, 8, 2, 4));
  }
  const int n = std::min(h.num_ctx - 1, int(modes.size()));
  std::vector<int> active, idle;
  for (int c = 0; c < h.num_ctx; c++) (c < n ? active : idle).push_back(c);
  const int lean = active.back();  // no shared pages
  const int hungry = active.front();  // may take shared pages, but finds the pool taken

  // Reserves: the active ones lowered first, so the sum never passes 64
  std::vector<SharedSpace> space(h.num_ctx);
  int active_sum = 0;
  for (int c : active) {
    SharedSpace &x = space[c];
    x.lpv = modes[c].llrs_per_vector();
    x.reserve = min_reserve(modes[c]);
    // The first context that withholds in the second phase can take the pool alone
    x.ceiling = c == lean ? 0 : c == active[1] ? pool + 2 : h.env.uniform(10, 16);
    active_sum += x.reserve;
    const uint32_t value = uint32_t(x.reserve) | uint32_t(x.ceiling) << 16;
    h.regs.write(reg::ctx(c, reg::kEgrRsv), value);
    h.expect_reg(reg::ctx(c, reg::kEgrRsv), value, ctx_name(c) + " EGR_RSV");
  }
  const int idle_total = 64 - pool - active_sum;
  for (size_t i = 0; i < idle.size(); i++) {
    const int c = idle[i];
    const int rsv = idle_total / int(idle.size()) + (int(i) < idle_total % int(idle.size()) ? 1 : 0);
    const uint32_t value = (read_ctx(h, c, reg::kEgrRsv) & 0xFF0000u) | uint32_t(rsv);
    h.regs.write(reg::ctx(c, reg::kEgrRsv), value);
    h.expect_reg(reg::ctx(c, reg::kEgrRsv), value, ctx_name(c) + " EGR_RSV");
  }
  const uint32_t pools = h.regs.read(reg::kPools);
  if (int(pools >> 16 & 0xFF) != pool)
    h.env.fail("POOLS " + hex(pools) + ", expected " + std::to_string(pool) + " egress pages outside the reserves");
  std::string ceilings;
  for (int c : active) {
    h.setup(c, setup_of(modes[c]));
    ceilings += " " + ctx_name(c) + " " + mode_text(modes[c]) + " reserve " + std::to_string(space[c].reserve) +
                " ceiling " + std::to_string(space[c].ceiling) + ";";
  }
  h.info("egress_shared: pool of " + std::to_string(pool) + " pages;" + ceilings);

  // Word ends of every group of a block, as it is sent
  auto send = [&](int c, int len) {
    SharedSpace &x = space[c];
    for (int first = 0; first < len; first += 16) {
      const long lg = std::min(16, len - first);
      const long start = x.sent_llrs + first * long(x.lpv);
      const long total = lg * x.lpv;
      std::vector<long> ends;
      for (long w = 0; w * 32 < total; w++) ends.push_back(start + std::min(32 * (w + 1), total));
      x.groups.push_back(ends);
    }
    x.sent_llrs += long(len) * x.lpv;
    h.send(c, len, random_channel(h, 5, 20));
  };

  Env &env = h.env;
  std::string wrong;
  int shared_most = 0;
  auto shared_sum = [&](int except, bool least = true) {
    int sum = 0;
    for (int c : active)
      if (c != except) sum += space[c].shared(0, least);
    return sum;
  };
  latency_log().on_issue = [&](int c, bool first) {
    if (!first || c >= n) return;
    SharedSpace &x = space[c];
    const long now = env.cycle();
    if (x.groups.empty()) {
      if (wrong.empty()) wrong = ctx_name(c) + ": a group issued that the blocks sent do not hold";
      return;
    }
    const std::vector<long> ends = x.groups.front();
    x.groups.pop_front();
    const long g = long(ends.size());
    const int pages = x.pages(g);
    const int shared = shared_sum(c) + x.shared(g);
    if (wrong.empty() && pages > x.reserve + x.ceiling)
      wrong = ctx_name(c) + ": group of " + std::to_string(g) + " words issued at cycle " + std::to_string(now) + " with " +
              std::to_string(x.pages(0)) + " pages held at least, so " + std::to_string(pages) +
              " after it, above the reserve of " + std::to_string(x.reserve) + " and ceiling of " + std::to_string(x.ceiling);
    if (wrong.empty() && shared > pool)
      wrong = ctx_name(c) + ": group of " + std::to_string(g) + " words issued at cycle " + std::to_string(now) +
              " while the contexts hold at least " + std::to_string(shared - x.shared(g) + x.shared(0)) +
              " pages beyond their reserves, so " + std::to_string(shared) + " with it, more than the pool of " +
              std::to_string(pool);
    x.word_end.insert(x.word_end.end(), ends.begin(), ends.end());
    x.most = std::max(x.most, pages);
    shared_most = std::max(shared_most, shared);
    if (x.held_back && x.fit_since >= 0)
      x.delay.push_back(now - x.fit_since);
    else if (x.held_back)
      x.early++;
    else
      x.free_run++;
    x.held_back = false;
    x.fit_since = -1;
  };
  env.every_cycle([&] {
    if (!wrong.empty()) env.fail(wrong);
    const Ports &p = env.ports();
    if (p.rst_n && p.llr_tvalid && p.llr_tready && int(p.llr_tid) < n) {
      SharedSpace &x = space[p.llr_tid];
      x.llrs += __builtin_popcount(p.llr_tkeep);
      while (x.freed < x.word_end.size() && x.word_end[x.freed] <= x.llrs) x.freed++;
    }
    // Whether each context's next group could have its pages now, as the port shows them
    const int all = shared_sum(-1, false);
    for (int c : active) {
      SharedSpace &x = space[c];
      if (x.groups.empty()) continue;
      const long g = long(x.groups.front().size());
      const int extra = x.shared(g, false);
      const bool fits = extra <= x.ceiling && extra - x.shared(0, false) <= pool - all;
      if (!fits && extra <= x.ceiling) x.starved++;
      if (!fits) {
        x.held_back = true;
        x.fit_since = -1;
      } else if (x.fit_since < 0) {
        x.fit_since = env.cycle();
      }
    }
  });

  // Each sink withholds and grants in turn
  auto toggle = toggle_withhold(h, active);

  auto report = [&](const std::string &label, const std::vector<int> &which) {
    std::vector<long> delay;
    long early = 0, free_run = 0;
    std::string most;
    for (int c : which) {
      delay.insert(delay.end(), space[c].delay.begin(), space[c].delay.end());
      early += space[c].early;
      free_run += space[c].free_run;
      most += " " + std::to_string(space[c].most);
    }
    for (int c : active) {
      space[c].delay.clear();
      space[c].early = space[c].free_run = 0;
      space[c].most = 0;
    }
    std::sort(delay.begin(), delay.end());
    std::string text = "none";
    if (!delay.empty()) {
      auto at = [&](double q) { return delay[std::min(delay.size() - 1, size_t(q * double(delay.size())))]; };
      text = std::to_string(delay.size()) + " groups, min " + std::to_string(delay.front()) + ", median " +
             std::to_string(at(0.5)) + ", 90% " + std::to_string(at(0.9)) + ", max " + std::to_string(delay.back()) + " cycles";
    }
    std::printf("egress_shared: %s: issue after the ports showed its pages free: %s; %ld groups issued while the "
                "ports showed them short (within the two-word allowance); %ld groups not held back by space; most pages "
                "held (lower bound):%s; shared pages held together at the peak (lower bound): %d of %d\n",
                label.c_str(), text.c_str(), early, free_run, most.c_str(), shared_most, pool);
    return delay.size();
  };

  // Phase 1: every context competes, every sink withholds at first and then now and then
  for (int c : active) {
    toggle->on[c] = true;
    h.dec.withhold[c] = true;
    toggle->phase_end[c] = env.cycle() + env.uniform(1000, 3000);
  }
  for (int k = 0; k < 10; k++)
    for (int c : active) send(c, h.env.uniform(8, 150));
  h.wait_done(3000000, "the blocks of the competing phase");
  for (int c : active) {
    toggle->on[c] = false;
    h.dec.withhold[c] = false;
  }
  const size_t waited = report("all contexts competing", active);
  expect_stat(h, waited >= 10, "fewer than 10 groups waited for egress space");
  expect_stat(h, shared_most >= pool - 2, "the shared pages held together never came near the pool");

  // Phase 2: the pool taken by withholding contexts, two contexts live on their reserves
  shared_most = 0;
  for (int c : active)
    if (c != lean && c != hungry) h.dec.withhold[c] = true;
  for (int c : active)
    if (c != lean && c != hungry)
      for (long v = 0; v < long(space[c].reserve + space[c].ceiling) * 512 / space[c].lpv + 64;) {
        const int len = h.env.uniform(100, 200);
        send(c, len);
        v += len;
      }
  h.env.wait_until([&] { return shared_sum(-1, false) >= pool; }, 200000, "the withholding contexts to take the pool");
  space[hungry].starved = 0;
  for (int c : {lean, hungry}) {
    toggle->on[c] = true;
    toggle->phase_end[c] = env.cycle();
  }
  for (int k = 0; k < 4; k++)
    for (int c : {lean, hungry}) send(c, h.env.uniform(40, 100));
  h.env.wait_until([&] { return h.sb.pending(lean) == 0 && h.sb.pending(hungry) == 0; }, 400000,
                   "the contexts without shared pages to finish their blocks on their reserves");
  for (int c : {lean, hungry}) toggle->on[c] = false;
  expect_stat(h, space[hungry].starved > 0, ctx_name(hungry) + " never waited for a shared page of the taken pool");
  h.info("egress_shared: " + ctx_name(hungry) + "'s next group was short of a shared page held by the withholding contexts in " +
         std::to_string(space[hungry].starved) + " cycles");
  report("pool taken by withholding sinks, " + ctx_name(lean) + " and " + ctx_name(hungry) + " on their reserves",
         {lean, hungry});
  for (int c : active) h.dec.withhold[c] = false;
  h.finish_clean(active);
  latency_log().on_issue = nullptr;
  h.expect_reg(reg::kPools, pools, "POOLS at the end");
}

const TestRegistration r_err_draining("err_draining", test_err_draining);
const TestRegistration r_err_cutoff("err_cutoff", test_err_cutoff);
const TestRegistration r_limit_deep("limit_deep", test_limit_deep);
const TestRegistration r_llr_remainders("llr_remainders", test_llr_remainders);
const TestRegistration r_egress_shared("egress_shared", test_egress_shared);

}  // namespace
}  // namespace tb
