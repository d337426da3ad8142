// Data-port tests: sample markers and credits, read responses, egress space and LLR resets
#include <algorithm>
#include <cstdio>
#include <memory>

#include "tb_reads.h"
#include "tb_tests.h"

namespace tb {
namespace {

using jmd::Mode;

// Splits a vector count into blocks of 20 to 90 vectors
std::vector<int> split_blocks(Harness &h, int total) {
  std::vector<int> lengths;
  while (total > 0) {
    const int len = std::min(total, h.env.uniform(20, 90));
    lengths.push_back(len);
    total -= len;
  }
  return lengths;
}

void expect_held(Harness &h, const HoldWatch &w) {
  h.info("LLR beats waited on TREADY in " + std::to_string(w.held) + " cycles, each held unchanged");
  if (w.held == 0) h.env.fail("no LLR beat ever waited on TREADY, so the hold check saw nothing");
}

// ---------------------------------------------------------------------------
// TUSER[0] counts on first beats only and TLAST on second beats only. The
// channelizer sets TLAST on first beats and TUSER[0] on second beats at random.
// Wrong block markers go on the first vector after ENABLE, after a block end and
// inside a block, and after a context reset that cut a block the next ENABLE
// must expect a first vector again.

void test_ports_smp_markers(Harness &h) {
  h.start();
  auto hold = watch_llr_hold(h);
  h.dec.tready_p = 0.6;
  h.chan.first_tlast_p = 0.5;
  h.chan.second_user_p = 0.5;
  h.chan.beat_gap_p = 0.2;
  h.chan.idle_p = 0.1;
  const std::vector<int> ctxs = {0, 1, 2};
  std::vector<std::vector<int>> lengths(3);
  for (int c : ctxs)
    lengths[c] = {1, h.env.uniform(2, 40), h.env.uniform(2, 40), h.env.uniform(3, 40), 1, h.env.uniform(2, 40)};

  // Context 0: TUSER[0] clear on its first vector after ENABLE.
  // Context 2: clear on the first vector of its third block, set on the second vector of its fourth.
  h.chan.inject(0, Violation::first_flag, 0, 0);
  const long third = lengths[2][0] + lengths[2][1];
  h.chan.inject(2, Violation::first_flag, 0, third);
  h.chan.inject(2, Violation::first_flag, 0, third + lengths[2][2] + 1);
  const long expected_proto[3] = {1, 0, 2};

  for (int c : ctxs) h.setup(c, setup_of(random_mode(h)));
  for (size_t k = 0; k < 6; k++)
    for (int c : ctxs) h.send(c, lengths[c][k], random_channel(h));

  // Context 1 is reset with a block half sent on the sample stream
  bool cut = false;
  h.chan.on_sent = [&](const SampleVector &v, long) {
    if (v.ctx == 1 && v.index >= 1 && !v.last && v.block >= 0) cut = true;
  };
  h.env.wait_until([&] { return cut; }, 100000, "context 1 to be inside a block on the sample stream");
  h.chan.on_sent = nullptr;
  h.info("markers: context 1 reset after " + std::to_string(h.chan.sent[1]) + " vectors sent");
  h.reset_ctx(1, true);
  clear_stats(h, 1);
  h.enable(1);
  for (int k = 0; k < 4; k++) h.send(1, k == 0 ? 1 : h.env.uniform(2, 40), random_channel(h));

  h.wait_done(400000);
  h.env.run(200);
  if (h.chan.violations_sent != 3)
    h.env.fail(std::to_string(h.chan.violations_sent) + " marker violations sent, expected 3");
  for (int c : ctxs) {
    const uint32_t proto = read_ctx(h, c, reg::kStatProto);
    const uint32_t drop = read_ctx(h, c, reg::kStatDrop);
    h.info("markers: " + ctx_name(c) + " STAT_PROTO " + std::to_string(proto) + " (expected " +
           std::to_string(expected_proto[c]) + "), STAT_DROP " + std::to_string(drop));
    if (proto != uint32_t(expected_proto[c]))
      h.env.fail(ctx_name(c) + ": STAT_PROTO " + std::to_string(proto) + ", expected " +
                 std::to_string(expected_proto[c]) + " from the wrong TUSER[0] markers it was sent");
    if (drop != 0) h.env.fail(ctx_name(c) + ": STAT_DROP " + std::to_string(drop) + ", expected 0");
    clear_stats(h, c);
  }
  for (int c : ctxs) h.send(c, h.env.uniform(10, 30), random_channel(h));
  h.finish_clean(ctxs);
  expect_held(h, *hold);
}

// ---------------------------------------------------------------------------
// Sample credits with SMP_CEIL below the shared pool. Nothing is read out while
// the descriptors are held, so every grant after the 64-vector reserve is a
// shared page: 16 credits, sent while the unspent credit is below 16, up to the
// ceiling or the free pages. Pages freed by read-out refill the reserve first
// and the rest go back to the pool.

void test_ports_smp_ceiling(Harness &h) {
  h.start();
  const int pool = h.num_ctx * 128 / 16 - 4 * h.num_ctx;
  h.expect_reg(reg::kPools, uint32_t(pool) | idle_apri_pages(h.num_ctx) | uint32_t(64 - 3 * h.num_ctx) << 16, "POOLS after reset");
  const int a = 0, b = 1, c = 2;
  const std::vector<int> ctxs = {a, b, c};
  std::vector<int> ceiling(3);
  ceiling[a] = pool * 5 / 32;
  ceiling[b] = pool * 5 / 16;
  ceiling[c] = pool;

  // Grant checks: the reserve first, then single pages below 16 unspent
  std::vector<int> reserve_seen(3, 0);
  std::vector<bool> held(3, true);
  std::vector<long> shared_grants(3, 0);
  h.env.every_cycle([&] {
    const Ports &p = h.env.ports();
    if (!p.rst_n || !p.scr_valid || p.scr_clear || int(p.scr_ctx) > c) return;
    const int x = int(p.scr_ctx);
    const int count = int(p.scr_count);
    const std::string who = ctx_name(x) + ": sample credit grant of " + std::to_string(count);
    if (reserve_seen[x] < 64) {
      reserve_seen[x] += count;
      if (reserve_seen[x] > 64)
        h.env.fail(who + " takes the grants since ENABLE to " + std::to_string(reserve_seen[x]) +
                   ", past the 64-vector reserve");
      return;
    }
    if (!held[x]) return;
    const int unspent = h.chan.credits(x) - count;
    if (count != 16 || unspent >= 16)
      h.env.fail(who + " with " + std::to_string(unspent) +
                 " credits unspent and nothing read out, expected one shared page of 16 below 16 unspent");
    shared_grants[x]++;
  });

  for (int x : ctxs) {
    CtxSetup s = setup_of(make_mode(4, 2, 0, 4));
    s.smp_ceil = ceiling[x];
    h.est.hold[x] = true;
    h.chan.hold[x] = true;
    h.setup(x, s);
  }

  // Fills one context in turn, so the shared pages go in a known order
  auto fill = [&](int x, int queue, int expect, const std::string &what) {
    for (int len : split_blocks(h, queue)) h.send(x, len, random_channel(h));
    h.chan.hold[x] = false;
    h.env.wait_until([&] { return h.chan.sent[x] >= expect; }, 50000,
                     ctx_name(x) + " to use " + std::to_string(expect) + " credits");
    for (int k = 0; k < 3; k++) {
      h.env.progress();
      h.env.run(1000);
    }
    h.info("smp_ceiling: " + ctx_name(x) + " with SMP_CEIL " + std::to_string(ceiling[x]) + " granted " +
           std::to_string(h.chan.credit_total[x]) + " credits, " + std::to_string(h.chan.sent[x]) + " vectors sent");
    if (h.chan.credit_total[x] != expect || h.chan.sent[x] != expect)
      h.env.fail(ctx_name(x) + ": granted " + std::to_string(h.chan.credit_total[x]) + " credits and sent " +
                 std::to_string(h.chan.sent[x]) + " vectors, expected " + std::to_string(expect) + " (" + what + ")");
  };
  const int cap_a = 16 * (4 + ceiling[a]);
  const int cap_b = 16 * (4 + ceiling[b]);
  const int free_c = pool - ceiling[a] - ceiling[b];
  const int cap_c = 16 * (4 + free_c);
  const int cap_c_later = 16 * (4 + pool - ceiling[b]);
  fill(a, cap_a, cap_a, "the reserve and its ceiling of shared pages");
  fill(b, cap_b, cap_b, "the reserve and its ceiling of shared pages");
  fill(c, cap_c_later + 40, cap_c, "the reserve and the " + std::to_string(free_c) + " shared pages left free");
  h.expect_reg(reg::kPools, uint32_t(pool) | idle_apri_pages(h.num_ctx) | uint32_t(64 - 3 * h.num_ctx) << 16, "POOLS with the shared pool in use");

  // A's vectors are read out. Its reserve is credited back and its shared pages go to C.
  held[a] = false;
  h.est.hold[a] = false;
  h.env.wait_until([&] { return h.sb.pending(a) == 0; }, 200000, "context A's blocks");
  h.env.wait_until([&] { return h.chan.sent[c] >= cap_c_later; }, 50000, "context C to use the pages A gave back");
  for (int k = 0; k < 3; k++) {
    h.env.progress();
    h.env.run(1000);
  }
  h.info("smp_ceiling: after A's read-out A was granted " + std::to_string(h.chan.credit_total[a] - cap_a) +
         " more credits and holds " + std::to_string(h.chan.credits(a)) + ", C " +
         std::to_string(h.chan.credit_total[c]) + " in all");
  if (h.chan.credit_total[a] != cap_a + 64 || h.chan.credits(a) != 64)
    h.env.fail(ctx_name(a) + ": " + std::to_string(h.chan.credit_total[a] - cap_a) + " credits granted back and " +
               std::to_string(h.chan.credits(a)) +
               " unspent after every vector was read out, expected its reserve of 64");
  if (h.chan.credit_total[c] != cap_c_later || h.chan.sent[c] != cap_c_later)
    h.env.fail(ctx_name(c) + ": granted " + std::to_string(h.chan.credit_total[c]) +
               " credits once A's shared pages were free, expected " + std::to_string(cap_c_later));
  if (h.chan.credit_total[b] != cap_b) h.env.fail(ctx_name(b) + ": granted credits beyond its ceiling");
  for (int x : ctxs)
    if (shared_grants[x] == 0) h.env.fail(ctx_name(x) + ": no shared page grant was checked");

  for (int x : ctxs) {
    held[x] = false;
    h.est.hold[x] = false;
  }
  h.finish_clean(ctxs);
}

// ---------------------------------------------------------------------------
// Read responses: EXOKAY is not an error. SLVERR on the first beat of one
// context's channel burst and DECERR on the last beat of another's fault only
// that context, which presents no read from the cycle in which it shows FAULTED.

void test_ports_axi_resp(Harness &h) {
  h.start();
  auto hold = watch_llr_hold(h);
  h.dec.tready_p = 0.8;
  Memory &mem = h.memory;
  mem.latency_min = 4;
  mem.latency_max = 60;
  mem.arready_p = 0.8;
  mem.exokay_p = 0.3;
  const int n = std::min(h.num_ctx, 4);
  std::vector<int> ctxs;
  for (int c = 0; c < n; c++) {
    CtxSetup s = setup_of(random_mode(h));
    s.axi_limit = h.env.uniform(2, 4);
    s.event_en = c == 1 || c == 2 ? reg::kEvtFault : 0;
    h.setup(c, s);
    ctxs.push_back(c);
  }

  // First cycle of every read request on AR, and the rises of o_irq
  std::vector<std::vector<long>> presented(h.num_ctx);
  std::vector<long> irq_rises;
  bool ar_waiting = false, irq_was = false;
  h.env.every_cycle([&] {
    const Ports &p = h.env.ports();
    if (!p.rst_n) return;
    if (p.m_arvalid && !ar_waiting) {
      const int owner = owner_of(h, p.m_araddr);
      if (owner >= 0 && owner < h.num_ctx) presented[owner].push_back(h.env.cycle());
    }
    ar_waiting = p.m_arvalid && !p.m_arready;
    if (p.irq && !irq_was) irq_rises.push_back(h.env.cycle());
    irq_was = p.irq;
  });

  for (int k = 0; k < 4; k++)
    for (int c : ctxs) h.send(c, h.env.uniform(5, 50), random_channel(h));
  h.wait_done(400000);
  for (int c : ctxs) {
    h.expect_reg(reg::ctx(c, reg::kFault), 0, ctx_name(c) + " FAULT with EXOKAY answers");
    h.expect_reg(reg::ctx(c, reg::kEvent), 0, ctx_name(c) + " EVENT with EXOKAY answers");
  }
  h.info("axi_resp: " + std::to_string(mem.exokay_beats) + " of " + std::to_string(mem.beats) +
         " read beats answered EXOKAY");
  if (mem.exokay_beats == 0) h.env.fail("no read beat was answered EXOKAY");

  auto fault_one = [&](int victim, int resp, bool last_beat) {
    for (int c : ctxs)
      if (c != victim && read_ctx(h, c, reg::kFault) == 0)
        for (int k = 0; k < 2; k++) h.send(c, h.env.uniform(10, 50), random_channel(h));
    Block &bk = h.send(victim, 30, random_channel(h));
    const uint64_t size = channel_bytes(bk.mode);
    const uint64_t at = last_beat ? bk.channel_addr + size - 16 : bk.channel_addr;
    mem.inject_error(at, 16, resp);
    h.sb.allow_drop(victim);
    const size_t rises = irq_rises.size();
    h.env.wait_until([&] { return irq_rises.size() > rises; }, 50000,
                     "o_irq to rise on the fault of " + ctx_name(victim));
    const long faulted = irq_rises.back() - 1;
    const long error = mem.error_cycle[victim];
    if (error < 0 || error > faulted)
      h.env.fail(ctx_name(victim) + ": o_irq rose at cycle " + std::to_string(faulted + 1) +
                 " before the error answer to its read");
    const uint32_t state = read_ctx(h, victim, reg::kCtxState);
    if ((state & 7) != reg::kFaulted)
      h.env.fail(ctx_name(victim) + ": CTX_STATE " + hex(state) + " after o_irq rose on its read error");
    h.expect_reg(reg::ctx(victim, reg::kFault), reg::kFaultAxi, ctx_name(victim) + " FAULT after its read error");
    h.expect_reg(reg::kIrqStatus, 1u << victim, "IRQ_STATUS after the read error of " + ctx_name(victim));
    h.chan.discard(victim);
    h.est.hold[victim] = true;

    h.env.wait_until([&] {
      for (int c : ctxs)
        if (c != victim && read_ctx(h, c, reg::kFault) == 0 && h.sb.pending(c) > 0) return false;
      return true;
    }, 400000, "the other contexts' blocks");
    h.env.run(2000);

    // Vectors sent to the FAULTED context are dropped and counted, one drop each
    const uint32_t drops = read_ctx(h, victim, reg::kStatDrop);
    const uint32_t proto = read_ctx(h, victim, reg::kStatProto);
    const long sent = h.chan.sent[victim];
    SampleVector probe;
    probe.ctx = victim;
    probe.first = probe.last = true;
    for (int k = 0; k < 2; k++) h.chan.force(probe);
    h.env.wait_until([&] { return h.chan.sent[victim] == sent + 2; }, 1000, "the vectors sent to the FAULTED context");
    h.env.run(100);
    const uint32_t drops_after = read_ctx(h, victim, reg::kStatDrop);
    if (drops_after != drops + 2 || read_ctx(h, victim, reg::kStatProto) != proto)
      h.env.fail(ctx_name(victim) + ": STAT_DROP went from " + std::to_string(drops) + " to " +
                 std::to_string(drops_after) + " on two vectors sent while FAULTED, " +
                 "expected two drops and no protocol error");

    long between = 0;
    for (long t : presented[victim]) {
      if (t >= faulted)
        h.env.fail(ctx_name(victim) + ": read presented at cycle " + std::to_string(t) +
                   ", after it showed FAULTED at cycle " + std::to_string(faulted) + " (error answer at cycle " +
                   std::to_string(error) + ")");
      if (t > error) between++;
    }
    h.info("axi_resp: " + std::string(resp == 2 ? "SLVERR" : "DECERR") + " on the " + (last_beat ? "last" : "first") +
           " beat of a channel read of " + ctx_name(victim) + " at cycle " + std::to_string(error) +
           ", FAULTED from cycle " + std::to_string(faulted) + ", " + std::to_string(between) +
           " reads presented in between");
    h.regs.write(reg::ctx(victim, reg::kEvent), reg::kEvtFault);
    h.env.run(2);
    if (h.env.ports().irq) h.env.fail("o_irq high after the fault event of " + ctx_name(victim) + " was cleared");
  };
  fault_one(1, 2, false);
  fault_one(2, 3, true);
  for (int c : ctxs) {
    if (c == 1 || c == 2) continue;
    h.expect_reg(reg::ctx(c, reg::kFault), 0, ctx_name(c) + " FAULT beside the faulted contexts");
    h.expect_reg(reg::ctx(c, reg::kCtxState), reg::kRunning | (read_ctx(h, c, reg::kCtxState) & 0xF00),
                 ctx_name(c) + " CTX_STATE beside the faulted contexts");
  }

  mem.clear_errors();
  for (int c : {1, 2}) {
    h.reset_ctx(c, true);
    clear_stats(h, c);
    h.enable(c);
  }
  for (int k = 0; k < 3; k++)
    for (int c : ctxs) h.send(c, h.env.uniform(5, 50), random_channel(h));
  h.finish_clean(ctxs);
  h.info("axi_resp: " + std::to_string(mem.reads) + " reads, " + std::to_string(mem.reordered) + " reordered, " +
         std::to_string(mem.interleaved) + " interleaved beats, " + std::to_string(mem.exokay_beats) + " EXOKAY beats");
  expect_held(h, *hold);
}

// ---------------------------------------------------------------------------
// Egress reserve and shared ceiling in pages, with the LLR credits withheld.
// A (2 reserve pages, ceiling 5) and B (2 pages, ceiling 16) share a pool of 18
// pages. A takes its ceiling, B what is left, and once A's LLRs leave, B takes
// shared pages up to its own ceiling with 2 pages still free.

void test_ports_egr_ceiling(Harness &h) {
  const int a = 0, b = 1;
  for (int c : {a, b}) h.dec.withhold[c] = true;
  h.start();
  auto hold = watch_llr_hold(h);
  const int pool = 18, reserve = 2;
  const int ceiling[2] = {5, 16};
  const int fillers = h.num_ctx - 2;
  if ((64 - 2 * reserve - pool) % fillers) h.env.fail("egr_ceiling: the pool cannot be made 18 pages in this build");
  const int filler_reserve = (64 - 2 * reserve - pool) / fillers;

  // Reserves are lowered before others are raised, so the sum never passes 64
  for (int c : {a, b}) {
    const uint32_t value = uint32_t(reserve) | uint32_t(ceiling[c]) << 16;
    h.regs.write(reg::ctx(c, reg::kEgrRsv), value);
    h.expect_reg(reg::ctx(c, reg::kEgrRsv), value, ctx_name(c) + " EGR_RSV");
  }
  for (int c = 2; c < h.num_ctx; c++) {
    const uint32_t value = (read_ctx(h, c, reg::kEgrRsv) & 0xFF0000u) | uint32_t(filler_reserve);
    h.regs.write(reg::ctx(c, reg::kEgrRsv), value);
    h.expect_reg(reg::ctx(c, reg::kEgrRsv), value, ctx_name(c) + " EGR_RSV");
  }
  const uint32_t pools = h.regs.read(reg::kPools);
  if (int(pools >> 16 & 0xFF) != pool)
    h.env.fail("POOLS " + hex(pools) + ", expected " + std::to_string(pool) + " egress pages outside the reserves");

  // Nt 4 16QAM: a 16-vector group takes 8 words, so the minimum reserve is 2 pages
  const Mode m = make_mode(4, 4, 1, 4);
  for (int c : {a, b}) {
    h.chan.hold[c] = c == b;
    h.setup(c, setup_of(m));
  }

  const std::vector<int> la = {70, 90, 85, 55};
  for (int len : la) h.send(a, len, random_channel(h, 5, 20));
  const long fit_a = vectors_that_fit(m, la, 16 * (reserve + ceiling[a]));
  h.env.wait_until([&] { return h.chan.queued(a) == 0 && !h.chan.busy(); }, 100000, "context A's samples");
  const uint32_t got_a = settled_stat_vec(h, a);
  h.info("egr_ceiling: A detected " + std::to_string(got_a) + " vectors into its reserve and shared ceiling, " +
         "expected " + std::to_string(fit_a));
  if (got_a != uint32_t(fit_a))
    h.env.fail(ctx_name(a) + ": " + std::to_string(got_a) + " vectors detected with its credits withheld, " +
               "expected the " + std::to_string(fit_a) + " that " + std::to_string(reserve) + " reserve and " +
               std::to_string(ceiling[a]) + " shared pages hold");

  const std::vector<int> lb = {130, 125, 140, 120, 135};
  h.chan.hold[b] = false;
  for (int len : lb) h.send(b, len, random_channel(h, 5, 20));
  const long fit_b = vectors_that_fit(m, lb, 16 * (reserve + pool - ceiling[a]));
  const long fit_b_later = vectors_that_fit(m, lb, 16 * (reserve + ceiling[b]));
  h.env.wait_until([&] { return h.chan.sent[b] >= fit_b; }, 100000, "context B's samples");
  const uint32_t got_b = settled_stat_vec(h, b);
  h.info("egr_ceiling: B detected " + std::to_string(got_b) + " vectors with A holding its ceiling, expected " +
         std::to_string(fit_b));
  if (got_b != uint32_t(fit_b))
    h.env.fail(ctx_name(b) + ": " + std::to_string(got_b) + " vectors detected with A holding " +
               std::to_string(ceiling[a]) + " of the " + std::to_string(pool) + " shared pages, expected " +
               std::to_string(fit_b));

  // A's LLRs leave and its shared pages go back; B stops at its own ceiling
  h.dec.tready_p = 0.6;
  h.dec.withhold[a] = false;
  h.env.wait_until([&] { return h.sb.pending(a) == 0; }, 200000, "context A's blocks");
  const uint32_t later_b = settled_stat_vec(h, b);
  h.info("egr_ceiling: B detected " + std::to_string(later_b) + " vectors once A was idle, expected " +
         std::to_string(fit_b_later) + " for its ceiling of " + std::to_string(ceiling[b]));
  if (later_b != uint32_t(fit_b_later))
    h.env.fail(ctx_name(b) + ": " + std::to_string(later_b) + " vectors detected once A's pages were back, " +
               "expected the " + std::to_string(fit_b_later) + " that its reserve and ceiling of " +
               std::to_string(ceiling[b]) + " pages hold");
  if (h.dec.beats[b] != 0) h.env.fail(ctx_name(b) + ": LLR beat without a credit");

  h.dec.withhold[b] = false;
  h.finish_clean({a, b});
  h.expect_reg(reg::kPools, pools, "POOLS at the end");
  expect_held(h, *hold);
}

// ---------------------------------------------------------------------------
// Context resets that cut an LLR block. In a mode of one beat per vector the
// sink stops granting at the reset, and afterwards the context must spend
// exactly the credit the sink still holds: no credit went on a discarded beat,
// and none was lost. No beat may leave between the abort and the next ENABLE.

void test_ports_llr_reset(Harness &h) {
  const int v = 0;
  h.dec.window[v] = h.env.uniform(4, 40);
  h.start();
  auto hold = watch_llr_hold(h);
  h.dec.tready_p = 0.7;
  const Mode m = make_mode(std::min(8, h.build.nr_max), 4, 1, 4);
  if (m.llrs_per_vector() != 16) h.env.fail("llr_reset: the mode does not give one beat per vector");
  h.setup(v, setup_of(m));
  const std::vector<int> others = {1, 2};
  for (int c : others) h.setup(c, setup_of(random_mode(h)));

  bool closed = false, feeding = true;
  h.env.every_cycle([&] {
    const Ports &p = h.env.ports();
    if (!p.rst_n) return;
    if (p.lab_valid && int(p.lab_ctx) == v) closed = true;
    if (closed && p.llr_tvalid && p.llr_tready && int(p.llr_tid) == v)
      h.env.fail(ctx_name(v) + ": LLR beat after its abort and before it was enabled again");
    if (feeding)
      for (int c : others)
        if (h.sb.pending(c) < 2 && h.chan.queued(c) < 40) h.send(c, h.env.uniform(10, 50), random_channel(h));
  });

  for (int round = 0; round < 4; round++) {
    if (round > 0) h.dec.window[v] = h.env.uniform(4, 40);
    h.send(v, 150, random_channel(h, 5, 20));
    const int cut = h.env.uniform(1, 120);
    h.env.wait_until([&] { return h.sb.open(v) && h.sb.head(v)->offset >= size_t(16 * cut); }, 200000,
                     "context 0 to be " + std::to_string(cut) + " beats into its block");
    h.dec.withhold[v] = true;
    h.reset_ctx(v, true);
    if (!closed) h.env.fail(ctx_name(v) + ": no abort seen at the end of its reset");
    const int credit = h.dec.granted(v);
    h.info("llr_reset: round " + std::to_string(round) + ", reset at beat " + std::to_string(cut) + " with window " +
           std::to_string(h.dec.window[v]) + ", " + std::to_string(h.dec.beats[v]) + " beats so far, the sink holds " +
           std::to_string(credit) + " credits");

    clear_stats(h, v);
    closed = false;
    h.enable(v);
    if (credit > 0) h.send(v, credit, random_channel(h, 5, 20));
    h.env.wait_until([&] { return h.sb.pending(v) == 0; }, 100000,
                     "context 0 to spend the " + std::to_string(credit) + " credits the sink holds");
    if (h.dec.granted(v) != 0) h.env.fail(ctx_name(v) + ": the sink still holds credit after the block that spends it");
    const long beats = h.dec.beats[v];
    h.send(v, 1, random_channel(h, 5, 20));
    h.env.run(3000);
    if (h.dec.beats[v] != beats || h.sb.pending(v) != 1)
      h.env.fail(ctx_name(v) + ": a beat left beyond the credit its sink granted");
    h.dec.withhold[v] = false;
    h.env.wait_until([&] { return h.sb.pending(v) == 0; }, 100000, "context 0's vector once credit returned");
  }
  feeding = false;
  h.finish_clean({0, 1, 2});
  expect_held(h, *hold);
}

// ---------------------------------------------------------------------------
// A partial vector keeps its credit. A context that holds a shared page sends
// 63 vectors and the first beat of a 64th while nothing is read out, which
// leaves 16 credits unspent and one held by the partial vector. Read-out then
// frees three pages: the first two refill the reserve to 48 and the third,
// with 48 unspent and the held credit, must go back to the shared pool. The
// partial vector is broken by a first beat of another context, or of its own,
// after a random wait, and its credit comes back as 49 in all.

// Sample credit balance of every context at the ports: credits granted on the
// sideband less first beats sent with credit. A refund arrives as a grant.
// The credit of a partial vector counts as well, because a protocol error
// gives it back. The channelizer of this test sends first beats only with
// credit, so each of them spends one.
struct CreditWatch {
  std::vector<int> balance;
  std::vector<int> peak_partial;  // highest balance with the credit of a partial vector
  int partial = -1;               // context of a first beat that took a credit and waits for its second beat
};

std::shared_ptr<CreditWatch> watch_smp_credit(Harness &h) {
  auto w = std::make_shared<CreditWatch>();
  w->balance.assign(h.num_ctx, 0);
  w->peak_partial.assign(h.num_ctx, 0);
  Harness *hp = &h;
  h.env.every_cycle([w, hp] {
    const Ports &p = hp->env.ports();
    if (!p.rst_n) {
      std::fill(w->balance.begin(), w->balance.end(), 0);
      w->partial = -1;
      return;
    }
    if (p.smp_tvalid && p.smp_tready) {
      const int x = int(p.smp_tdest);
      w->partial = -1;
      if ((p.smp_tuser & 2) && x < hp->num_ctx && w->balance[x] > 0) {
        w->balance[x]--;
        w->partial = x;
      }
    }
    if (p.scr_valid && int(p.scr_ctx) < hp->num_ctx) {
      const int x = int(p.scr_ctx);
      w->balance[x] = p.scr_clear ? 0 : w->balance[x] + int(p.scr_count);
    }
    for (int x = 0; x < hp->num_ctx; x++) {
      const int held = w->partial == x ? 1 : 0;
      if (held) w->peak_partial[x] = std::max(w->peak_partial[x], w->balance[x] + held);
      if (w->balance[x] + held > 64)
        hp->env.fail(ctx_name(x) + ": sample credit balance " + std::to_string(w->balance[x]) +
                     (held ? " with the credit of a partial vector" : "") + " exceeds the reserve of 64");
    }
  });
  return w;
}

void test_ports_smp_partial(Harness &h) {
  h.start();
  auto credit = watch_smp_credit(h);
  const int c = 0, d = 1;
  long granted = h.chan.credit_total[c];
  for (int x : {c, d}) h.setup(x, setup_of(make_mode(4, 2, 0, 4)));

  for (int trial = 0; trial < 2; trial++) {
    const bool own = trial == 1;
    const long sent = h.chan.sent[c];
    const std::string who = ctx_name(c) + ", trial " + std::to_string(trial);

    // 63 vectors stay in the sample buffer, so the reserve runs low and a shared page is granted
    h.est.hold[c] = true;
    for (int len : split_blocks(h, 63)) h.send(c, len, random_channel(h));
    h.env.wait_until([&] { return h.chan.sent[c] - sent == 63 && h.chan.credits(c) == 17; }, 50000,
                     who + " to send 63 vectors and hold 17 credits with one shared page");
    // Grants since ENABLE
    if (h.chan.credit_total[c] - granted != 80)
      h.env.fail(who + ": " + std::to_string(h.chan.credit_total[c] - granted) +
                 " credits granted for 63 vectors, expected the reserve and one shared page (80)");

    h.chan.partial(c);
    h.env.wait_until([&] { return credit->partial == c; }, 1000, who + " to send the first beat of a partial vector");
    if (h.chan.credits(c) != 16)
      h.env.fail(who + ": " + std::to_string(h.chan.credits(c)) +
                 " credits unspent after the partial vector, expected 16");
    credit->peak_partial[c] = 0;

    // Read-out frees the three full pages
    h.est.hold[c] = false;
    h.env.wait_until([&] { return h.sb.pending(c) == 0; }, 200000, who + " blocks to leave");
    h.env.run(500);
    h.info("smp_partial: trial " + std::to_string(trial) + ", " + std::to_string(h.chan.credits(c)) +
           " credits unspent after read-out with a partial vector held, highest balance with it " +
           std::to_string(credit->peak_partial[c]));
    if (h.chan.credits(c) != 48)
      h.env.fail(who + ": " + std::to_string(h.chan.credits(c)) +
                 " credits unspent once three pages were read out with a partial vector held, expected 48 " +
                 "(two pages credited back and the third returned to the shared pool)");

    // The partial vector is broken and its credit comes back
    h.env.run(h.env.uniform(0, 300));
    const long stream = h.chan.beats_sent;
    h.send(own ? c : d, h.env.uniform(10, 40), random_channel(h));
    h.env.wait_until([&] { return h.chan.beats_sent > stream; }, 1000,
                     who + " to see the beat that breaks the partial vector");
    if (!own)
      h.env.wait_until([&] { return h.chan.credits(c) == 49; }, 1000,
                       who + " to get back the credit of its broken vector (49 unspent)");
    h.wait_done(200000);
    h.env.run(200);
    h.info("smp_partial: trial " + std::to_string(trial) + ", " + std::to_string(h.chan.credits(c)) +
           " credits unspent at the end");
    const uint32_t proto = read_ctx(h, c, reg::kStatProto);
    if (proto != 1)
      h.env.fail(who + ": STAT_PROTO " + std::to_string(proto) + " after one broken vector, expected 1");
    h.expect_reg(reg::ctx(c, reg::kStatDrop), 0, who + " STAT_DROP");
    clear_stats(h, c);

    h.reset_ctx(c, false);
    clear_stats(h, c);
    granted = h.chan.credit_total[c];
    h.enable(c);
  }
  h.send(c, 40, random_channel(h));
  h.finish_clean({c, d});
}

const TestRegistration r_smp_markers("ports_smp_markers", test_ports_smp_markers);
const TestRegistration r_smp_ceiling("ports_smp_ceiling", test_ports_smp_ceiling);
const TestRegistration r_axi_resp("ports_axi_resp", test_ports_axi_resp);
const TestRegistration r_egr_ceiling("ports_egr_ceiling", test_ports_egr_ceiling);
const TestRegistration r_llr_reset("ports_llr_reset", test_ports_llr_reset);
const TestRegistration r_smp_partial("ports_smp_partial", test_ports_smp_partial);

}  // namespace
}  // namespace tb
