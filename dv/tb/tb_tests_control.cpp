// Control and status registers: context commands, what a stop keeps and clears, commits, interrupt enables, quiesce
#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "tb_tests.h"

namespace tb {

namespace {

using jmd::Mode;

std::string offset_text(long d) { return d < 0 ? std::to_string(d) : "+" + std::to_string(d); }

// Handshakes at the ports. A register write is logged in the cycle in which the
// later of its address and data is accepted, a register read in the cycle its
// address is accepted.
class PortLog {
 public:
  struct Access {
    long cycle = 0;
    uint32_t addr = 0;
  };

  static std::shared_ptr<PortLog> attach(Harness &h) {
    std::shared_ptr<PortLog> log(new PortLog());
    Env &env = h.env;
    env.every_cycle([log, &env] { log->observe(env.ports(), env.cycle()); });
    return log;
  }

  // First cycle at or after from in which o_irq changed, or -1
  long irq_edge(long from) const {
    for (long c : irq_edges)
      if (c >= from) return c;
    return -1;
  }

  std::vector<Access> writes;
  std::vector<Access> reads;
  std::vector<long> irq_edges;

 private:
  PortLog() = default;

  void observe(const Ports &p, long now) {
    if (!p.rst_n) {
      aw_ = w_ = -1;
      irq_ = false;
      return;
    }
    if (p.s_awvalid && p.s_awready) {
      aw_ = now;
      awaddr_ = p.s_awaddr;
    }
    if (p.s_wvalid && p.s_wready) w_ = now;
    if (aw_ >= 0 && w_ >= 0) {
      writes.push_back(Access{std::max(aw_, w_), awaddr_});
      aw_ = w_ = -1;
    }
    if (p.s_arvalid && p.s_arready) reads.push_back(Access{now, p.s_araddr});
    if (p.irq != irq_) irq_edges.push_back(now);
    irq_ = p.irq;
  }

  long aw_ = -1, w_ = -1;
  uint32_t awaddr_ = 0;
  bool irq_ = false;
};

// A write and a read whose address is accepted lag cycles after the write's.
// The read samples the registers lag cycles after the write is performed, so
// with lag 0 it returns the value before the write.
struct Paired {
  uint32_t value = 0;
  long accepted = -1;
};

Paired pair(Harness &h, PortLog &log, uint32_t waddr, uint32_t wdata, uint32_t raddr, int lag) {
  h.regs.wait_idle();
  const size_t writes = log.writes.size();
  const size_t reads = log.reads.size();
  Paired r;
  bool done = false;
  h.regs.post_pair(waddr, wdata, raddr, [&](uint32_t v) {
    r.value = v;
    done = true;
  }, lag);
  h.env.wait_until([&] { return done; }, 1000, "a write of " + hex(waddr) + " paired with a read of " + hex(raddr));
  if (log.writes.size() != writes + 1 || log.reads.size() != reads + 1)
    h.env.fail("another register access ran beside the write of " + hex(waddr));
  r.accepted = log.writes.back().cycle;
  if (log.reads.back().cycle - r.accepted != lag)
    h.env.fail("the read of " + hex(raddr) + " was accepted " + std::to_string(log.reads.back().cycle - r.accepted) +
               " cycles after the write, expected " + std::to_string(lag));
  return r;
}

// Outcomes that differ from the specification, listed as they are found and failed together at the end
struct Findings {
  Harness &h;
  std::vector<std::string> wrong;

  void check(bool ok, const std::string &what) {
    if (ok) return;
    const std::string text = what + " (seen at cycle " + std::to_string(h.env.cycle()) + ")";
    h.info("deviation: " + text);
    wrong.push_back(text);
  }
  void expect(uint32_t addr, uint32_t want, const std::string &what) {
    const uint32_t seen = h.regs.read(addr);
    check(seen == want, what + " (" + hex(addr) + ") read " + hex(seen) + ", expected " + hex(want));
  }
  void finish(const std::string &test) {
    for (const std::string &w : wrong) h.info(test + ": " + w);
    if (!wrong.empty())
      h.env.fail(std::to_string(wrong.size()) + " outcomes differ from the specification (listed above), first: " +
                 wrong.front());
  }
};

void wait_reg(Harness &h, uint32_t addr, uint32_t want, long limit, const std::string &what) {
  const long start = h.env.cycle();
  while (h.regs.read(addr) != want) {
    if (h.env.cycle() - start > limit)
      h.env.fail(what + ": " + hex(addr) + " did not read " + hex(want) + " within " + std::to_string(limit) + " cycles");
    h.env.run(16);
  }
}

void wait_doorbell(Harness &h, int ctx) {
  h.env.wait_until([&] { return h.est.unposted(ctx) == 0 && !h.est.doorbell_pending(ctx); }, 20000,
                   "the doorbell of " + ctx_name(ctx));
  h.regs.wait_idle();
}

// Statistics expected since the last STAT_CLR
struct Counters {
  long vec = 0, blk = 0, qr = 0, drop = 0, proto = 0;
};

void expect_counters(Findings &f, int ctx, const Counters &n, const std::string &when) {
  const uint32_t base = reg::ctx(ctx, 0);
  const std::string who = ctx_name(ctx) + " ";
  f.expect(base + reg::kStatVec, uint32_t(n.vec), who + "STAT_VEC " + when);
  f.expect(base + reg::kStatBlk, uint32_t(n.blk), who + "STAT_BLK " + when);
  f.expect(base + reg::kStatQr, uint32_t(n.qr), who + "STAT_QR " + when);
  f.expect(base + reg::kStatDrop, uint32_t(n.drop), who + "STAT_DROP " + when);
  f.expect(base + reg::kStatProto, uint32_t(n.proto), who + "STAT_PROTO " + when);
}

// Registers that a drain or reset keeps: configuration in force, shares and reserves
struct KeptRegister {
  uint32_t offset;
  const char *name;
};
const KeptRegister kKept[] = {{reg::kCfgActive, "CFG_ACTIVE"}, {reg::kCfgActClamp, "CFG_ACT_CLMP"},
                              {reg::kWeight, "WEIGHT"},        {reg::kRate, "RATE"},
                              {reg::kEgrRsv, "EGR_RSV"}};

void expect_kept(Findings &f, int ctx, const std::vector<uint32_t> &values, const std::string &when) {
  for (size_t i = 0; i < values.size(); i++)
    f.expect(reg::ctx(ctx, kKept[i].offset), values[i], ctx_name(ctx) + " " + kKept[i].name + " " + when);
}

void expect_cleared(Findings &f, int ctx, const std::string &when) {
  const uint32_t base = reg::ctx(ctx, 0);
  f.expect(base + reg::kRingProd, 0, ctx_name(ctx) + " RING_PROD " + when);
  f.expect(base + reg::kRingCons, 0, ctx_name(ctx) + " RING_CONS " + when);
  f.expect(base + reg::kCfgStatus, 0, ctx_name(ctx) + " CFG_STATUS " + when);
  f.expect(base + reg::kFault, 0, ctx_name(ctx) + " FAULT " + when);
}

// ---------------------------------------------------------------------------
// Commands in every state, and what the end of a drain or reset clears and keeps.
//
// The victim's sink grants only the credits the test forces, so a drain waits
// for them. Each drain round sends one 8-vector block (two LLR beats), drains
// with the beats withheld, tries ENABLE, DRAIN, a commit and a refused RATE
// while DRAINING, then grants the two beats. Round 0 measures from the last
// beat to the rise of o_irq with DRAIN_DONE alone enabled, which is one cycle
// after the first DISABLED cycle. The other rounds each place one read in the
// last DRAINING or the first DISABLED cycle.
//
// A reset is then held in RESETTING by a descriptor read kept in memory, while
// ENABLE, DRAIN, RATE and a commit are written. Last, DRAIN is performed in
// each cycle around a fault raised by an SLVERR descriptor read.

void test_ctl_stop(Harness &h) {
  const int v = 1, other = 0;
  h.dec.withhold[v] = true;
  h.dec.window[v] = 0;
  h.start();
  h.regs.jitter = false;
  Findings f{h, {}};
  const uint32_t base = reg::ctx(v, 0);
  const Mode m = make_mode(4, 2, 0, 4, 20, 100);
  // Twice the LLRs per vector, so a block detected in this mode fails in the scoreboard
  const Mode dropped = make_mode(4, 2, 1, 4, 16, 127);
  const uint32_t rate = 20 | 40u << 16;
  const uint32_t egr_rsv = 4 | 6u << 16;

  h.setup(other, setup_of(random_mode(h)));
  for (int k = 0; k < 3; k++) h.send(other, h.env.uniform(10, 40), random_channel(h));

  // Shares, reserve and two dropped vectors while DISABLED
  h.regs.write(base + reg::kRate, rate);
  h.regs.write(base + reg::kEgrRsv, egr_rsv);
  SampleVector probe;
  probe.ctx = v;
  probe.first = probe.last = true;
  h.chan.force(probe);
  h.chan.force(probe);
  h.env.wait_until([&] { return h.chan.sent[v] == 2; }, 2000, "two vectors to the DISABLED victim");
  CtxSetup s = setup_of(m);
  s.ring_log2 = 2;
  s.weight = 5;
  s.event_en = reg::kEvtDrainDone;
  h.setup(v, s);
  const std::vector<uint32_t> kept_values = {h.cfg_word(m), uint32_t(m.clamp), 5, rate, egr_rsv};
  for (size_t i = 0; i < kept_values.size(); i++)
    h.expect_reg(base + kKept[i].offset, kept_values[i], ctx_name(v) + " " + kKept[i].name + " as set up");

  // One block with a protocol error in front of its sixth vector
  Counters n;
  n.drop = 2;
  n.proto = 1;
  h.chan.inject(v, Violation::orphan_second, 0, h.chan.sent[v] + 5);
  h.send(v, 16, random_channel(h));
  h.dec.force_grant(v, 4);
  h.wait_done(100000);
  n.vec = 16;
  n.blk = n.qr = 1;
  h.env.run(100);
  expect_counters(f, v, n, "before the first drain");

  // Drain rounds
  struct Probe {
    uint32_t offset;
    const char *name;
    int at;  // cycle sampled, from the first DISABLED cycle
  };
  const Probe probes[] = {{reg::kCtxState, "CTX_STATE", -1}, {reg::kCtxState, "CTX_STATE", 0},
                          {reg::kRingProd, "RING_PROD", -1}, {reg::kRingProd, "RING_PROD", 0},
                          {reg::kRingCons, "RING_CONS", -1}, {reg::kRingCons, "RING_CONS", 0},
                          {reg::kCfgStatus, "CFG_STATUS", -1}, {reg::kCfgStatus, "CFG_STATUS", 0}};
  const size_t probe_count = sizeof probes / sizeof probes[0];

  bool draining = false;
  long last_beat = -1, rise = -1, accept_at = -1;  // accept_at counts from the last beat
  bool read_ok = false;
  uint32_t read_addr = 0, read_value = 0;
  h.env.every_cycle([&] {
    if (!draining) return;
    const Ports &p = h.env.ports();
    const long now = h.env.cycle();
    if (p.llr_tvalid && p.llr_tready && int(p.llr_tid) == v && p.llr_tlast) last_beat = now;
    if (last_beat < 0) return;
    if (rise < 0 && p.irq) rise = now;
    if (accept_at > 0 && now == last_beat + accept_at - 1) h.regs.post_read(read_addr, [&](uint32_t x) { read_value = x; });
    if (accept_at > 0 && now == last_beat + accept_at) read_ok = p.s_arvalid && p.s_arready;
  });

  long lead = -1;
  for (size_t round = 0; round <= probe_count; round++) {
    const Probe *pr = round > 0 ? &probes[round - 1] : nullptr;
    h.send(v, 8, random_channel(h));
    h.env.wait_until([&] { return h.chan.queued(v) == 0 && !h.chan.busy(); }, 5000, "the victim's samples");
    n.vec += 8;
    n.qr += 1;
    wait_reg(h, base + reg::kStatVec, uint32_t(n.vec), 20000, "the victim's 8 vectors");
    const uint32_t prod = h.est.prod(v);
    const uint32_t pending_word = 1 | prod << 16;
    const uint32_t epoch = (h.regs.read(base + reg::kCtxState) >> 8) & 0xF;
    const uint32_t draining_state = reg::kDraining | epoch << 8;
    h.dec.aborts_expected[v]++;
    const long aborts = h.dec.aborts[v];
    const long clears = h.chan.clears(v);
    h.regs.write(base + reg::kCtxCmd, reg::kCmdDrain);
    h.env.run(200);
    h.expect_reg(base + reg::kCtxState, draining_state, ctx_name(v) + " CTX_STATE of a drain waiting for LLR credits");

    // ENABLE and DRAIN do not apply while DRAINING
    h.regs.write(base + reg::kCtxCmd, reg::kCmdEnable);
    f.expect(base + reg::kCtxState, draining_state, ctx_name(v) + " CTX_STATE after ENABLE while DRAINING");
    h.regs.write(base + reg::kCtxCmd, reg::kCmdDrain);
    f.expect(base + reg::kCtxState, draining_state, ctx_name(v) + " CTX_STATE after DRAIN while DRAINING");

    // A commit while DRAINING is pending for the next descriptor and is undone at the end
    h.regs.write(base + reg::kCfg, h.cfg_word(dropped));
    h.regs.write(base + reg::kCfgClamp, uint32_t(dropped.clamp));
    h.regs.write(base + reg::kCfgCommit, 1);
    f.expect(base + reg::kCfgStatus, pending_word, ctx_name(v) + " CFG_STATUS after a commit while DRAINING");

    // A single committed context holds at most 254
    if (round == 0) {
      h.regs.write(base + reg::kRate, 255);
      f.expect(base + reg::kRate, rate, ctx_name(v) + " RATE after a write of 255 while DRAINING");
      f.expect(base + reg::kEvent, reg::kEvtRateErr, ctx_name(v) + " EVENT after a refused RATE write while DRAINING");
      h.regs.write(base + reg::kEvent, reg::kEvtRateErr);
    }
    f.expect(base + reg::kEvent, 0, ctx_name(v) + " EVENT while DRAINING");
    h.regs.wait_idle();
    h.env.run(4);
    if (h.env.ports().irq) h.env.fail("o_irq high before the drain ends");

    last_beat = rise = -1;
    read_ok = false;
    read_value = 0xDEADBEEF;
    accept_at = -1;
    if (pr) {
      accept_at = lead - 2 + pr->at;
      read_addr = base + pr->offset;
    }
    draining = true;
    h.dec.force_grant(v, 2);
    h.env.wait_until([&] { return rise >= 0 && h.dec.aborts[v] > aborts && h.chan.clears(v) > clears; }, 5000,
                     "the end of the drain");
    h.env.run(10);
    draining = false;
    h.regs.wait_idle();
    if (!pr) {
      lead = rise - last_beat;
      h.info("ctl_stop: o_irq rose " + std::to_string(lead) + " cycles after the drain's last LLR beat");
      if (lead < 5) h.env.fail("o_irq rose too soon after the drain's last beat to place a read before it");
    } else {
      if (!read_ok) h.env.fail(std::string("the ") + pr->name + " read was not accepted in its planned cycle");
      if (rise - last_beat != lead)
        h.env.fail("o_irq rose " + std::to_string(rise - last_beat) + " cycles after the drain's last beat, " +
                   std::to_string(lead) + " in round 0");
      uint32_t want = 0;
      if (pr->offset == reg::kCtxState) want = (pr->at < 0 ? reg::kDraining : reg::kDisabled) | epoch << 8;
      if (pr->at < 0 && (pr->offset == reg::kRingProd || pr->offset == reg::kRingCons)) want = prod;
      if (pr->at < 0 && pr->offset == reg::kCfgStatus) want = pending_word;
      const std::string when = pr->at < 0 ? "in the last DRAINING cycle" : "in the first DISABLED cycle";
      h.info("ctl_stop: " + std::string(pr->name) + " sampled " + when + " read " + hex(read_value));
      f.check(read_value == want, ctx_name(v) + " " + pr->name + " sampled " + when + " read " + hex(read_value) +
                                      ", expected " + hex(want));
    }

    f.expect(base + reg::kEvent, reg::kEvtDrainDone, ctx_name(v) + " EVENT after a drain");
    h.regs.write(base + reg::kEvent, 0x7F);
    n.blk += 1;
    f.expect(base + reg::kCtxState, reg::kDisabled | epoch << 8, ctx_name(v) + " CTX_STATE after a drain");
    expect_cleared(f, v, "after a drain");
    expect_kept(f, v, kept_values, "after a drain");
    expect_counters(f, v, n, "after a drain");
    h.chan.discard(v);
    h.est.restart(v);
    h.enable(v);
  }

  // RESETTING held open by a descriptor read kept in memory
  for (int k = 0; k < 3; k++) h.send(other, h.env.uniform(10, 40), random_channel(h));
  h.chan.hold[v] = true;
  h.memory.hold[v] = true;
  h.send(v, 8, random_channel(h));
  h.sb.allow_drop(v);
  wait_doorbell(h, v);
  h.env.wait_until([&] { return h.memory.outstanding(v) > 0; }, 20000, "the victim's descriptor read");
  h.chan.discard(v);
  h.est.hold[v] = true;
  const uint32_t epoch0 = (h.regs.read(base + reg::kCtxState) >> 8) & 0xF;
  const uint32_t resetting = reg::kResetting | ((epoch0 + 1) & 0xF) << 8;
  h.dec.aborts_expected[v]++;
  const long aborts = h.dec.aborts[v];
  const long clears = h.chan.clears(v);
  h.regs.write(base + reg::kCtxCmd, reg::kCmdReset);
  h.env.run(300);
  h.expect_reg(base + reg::kCtxState, resetting, ctx_name(v) + " CTX_STATE with a read of the context held");

  h.regs.write(base + reg::kCtxCmd, reg::kCmdEnable);
  f.expect(base + reg::kCtxState, resetting, ctx_name(v) + " CTX_STATE after ENABLE while RESETTING");
  h.regs.write(base + reg::kCtxCmd, reg::kCmdDrain);
  f.expect(base + reg::kCtxState, resetting, ctx_name(v) + " CTX_STATE after DRAIN while RESETTING");
  h.regs.write(base + reg::kRate, 255);
  f.expect(base + reg::kRate, rate, ctx_name(v) + " RATE after a write of 255 while RESETTING");
  f.expect(base + reg::kEvent, reg::kEvtRateErr, ctx_name(v) + " EVENT after a refused RATE write while RESETTING");
  h.regs.write(base + reg::kEvent, reg::kEvtRateErr);
  h.regs.write(base + reg::kCfg, h.cfg_word(dropped));
  h.regs.write(base + reg::kCfgCommit, 1);
  f.expect(base + reg::kCfgStatus, 1 | uint32_t(h.est.prod(v)) << 16,
           ctx_name(v) + " CFG_STATUS after a commit while RESETTING");
  h.env.run(200);
  f.expect(base + reg::kEvent, 0, ctx_name(v) + " EVENT while RESETTING");

  h.memory.hold[v] = false;
  h.wait_state(v, reg::kDisabled, 20000);
  h.env.wait_until([&] { return h.dec.aborts[v] > aborts && h.chan.clears(v) > clears; }, 20000,
                   "the LLR abort and sample-credit clear of the reset");
  h.env.run(500);
  f.check(h.dec.aborts[v] == aborts + 1 && h.chan.clears(v) == clears + 1,
          ctx_name(v) + ": " + std::to_string(h.dec.aborts[v] - aborts) + " LLR aborts and " +
              std::to_string(h.chan.clears(v) - clears) + " credit clears for one reset completion, expected 1 and 1");
  f.expect(base + reg::kCtxState, reg::kDisabled | ((epoch0 + 1) & 0xF) << 8, ctx_name(v) + " CTX_STATE after the reset");
  f.expect(base + reg::kEvent, reg::kEvtResetDone, ctx_name(v) + " EVENT after the reset");
  h.regs.write(base + reg::kEvent, 0x7F);
  expect_cleared(f, v, "after a reset");
  expect_kept(f, v, kept_values, "after a reset");
  expect_counters(f, v, n, "after a reset");
  h.sb.flush(v, "context reset");
  h.est.restart(v);
  h.est.hold[v] = false;
  h.chan.hold[v] = false;
  h.enable(v);

  // The next block is detected in the mode in force, not in the commit the reset dropped
  h.send(v, 8, random_channel(h));
  h.dec.force_grant(v, 2);
  h.wait_done(100000);
  n.vec += 8;
  n.blk += 1;
  n.qr += 1;
  h.env.run(100);
  expect_counters(f, v, n, "after the block that followed the reset");

  // DRAIN around a fault. Block A is detected and waits for LLR credits, so no
  // drain can end, and the descriptor read of block B is held and answers
  // SLVERR when let go. Round 0 measures S, the cycle o_irq rises with
  // EVENT.FAULT alone enabled, relative to the release. CTX_STATE first shows
  // FAULTED in S-1, so the fault is raised in S-2, and the sweep performs DRAIN
  // from S-6 to S. Whatever the cycle, the context ends FAULTED.
  h.regs.write(base + reg::kEventEn, reg::kEvtFault);
  h.memory.latency_min = h.memory.latency_max = 2;
  bool racing = false;
  long release = -1, err = -1, irq_rise = -1, drain_at = -100, state_at = -100;
  bool drain_ok = false, state_ok = false;
  uint32_t state_value = 0;
  h.env.every_cycle([&] {
    if (!racing) return;
    const Ports &p = h.env.ports();
    const long rel = h.env.cycle() - release;
    if (rel == -1) h.memory.hold[v] = false;
    if (drain_at > -100 && rel == drain_at - 2) h.regs.post_write(base + reg::kCtxCmd, reg::kCmdDrain);
    if (drain_at > -100 && rel == drain_at - 1) drain_ok = p.s_awvalid && p.s_awready && p.s_wvalid && p.s_wready;
    if (state_at > -100 && rel == state_at - 2) h.regs.post_read(base + reg::kCtxState, [&](uint32_t x) { state_value = x; });
    if (state_at > -100 && rel == state_at - 1) state_ok = p.s_arvalid && p.s_arready;
    if (err < 0 && p.m_rvalid && p.m_rready && p.m_rresp >= 2) err = rel;
    if (irq_rise < 0 && p.irq) irq_rise = rel;
  });

  long beat_at = -1, s_at = -1;
  auto race = [&](long at, long state_sample) {
    const uint32_t vec = h.regs.read(base + reg::kStatVec);
    h.send(v, 8, random_channel(h));
    wait_reg(h, base + reg::kStatVec, vec + 8, 20000, "block A of the race");
    h.memory.hold[v] = true;
    h.chan.hold[v] = true;
    h.memory.inject_error(h.est.ring_base(v) + 16 * uint64_t(h.est.prod(v) % h.est.ring_entries(v)), 16, 2);
    h.send(v, 8, random_channel(h));
    h.sb.allow_drop(v);
    wait_doorbell(h, v);
    h.env.wait_until([&] { return h.memory.outstanding(v) > 0; }, 20000, "the descriptor read of block B");
    h.env.run(20);
    if (h.env.ports().irq) h.env.fail("o_irq high before the fault");
    err = irq_rise = -1;
    drain_ok = state_ok = false;
    drain_at = at;
    state_at = state_sample;
    release = h.env.cycle() + 20;
    racing = true;
    h.env.wait_until([&] { return err >= 0; }, 1000, "the SLVERR beat");
    h.env.run(40);
    racing = false;
    h.memory.clear_errors();
    if (beat_at >= 0 && err != beat_at)
      h.env.fail("the SLVERR beat came " + std::to_string(err) + " cycles after the release, " + std::to_string(beat_at) +
                 " in round 0");
    if (at > -100 && !drain_ok)
      h.env.fail("the DRAIN write planned for S" + offset_text(at - s_at) + " was not accepted in its cycle");
    if (state_sample > -100 && !state_ok)
      h.env.fail("the CTX_STATE read planned for S" + offset_text(state_sample - s_at) + " was not accepted in its cycle");
  };

  race(-100, -100);
  beat_at = err;
  s_at = irq_rise;
  if (s_at < 0) h.env.fail(ctx_name(v) + ": o_irq did not rise within 40 cycles of the SLVERR beat");
  h.info("ctl_stop: o_irq rose " + std::to_string(s_at - beat_at) + " cycles after the SLVERR beat");
  h.expect_reg(base + reg::kCtxState, reg::kFaulted | (h.regs.read(base + reg::kCtxState) & 0xF00),
               ctx_name(v) + " CTX_STATE after the SLVERR beat");
  h.reset_ctx(v, true);
  h.chan.hold[v] = false;
  h.enable(v);
  // The earliest DRAIN is also seen in DRAINING in S-3, before the fault
  for (long d = -6; d <= 0; d++) {
    race(s_at + d, d == -6 ? s_at - 3 : -100);
    if (d == -6)
      f.check((state_value & 7) == reg::kDraining, ctx_name(v) + " CTX_STATE sampled in S-3 after DRAIN performed at S-6 read " +
                                                       hex(state_value) + ", expected DRAINING");
    h.env.run(1000);
    const std::string when = "DRAIN performed at S" + offset_text(d);
    const uint32_t state = h.regs.read(base + reg::kCtxState) & 7;
    const uint32_t fault = h.regs.read(base + reg::kFault);
    const uint32_t event = h.regs.read(base + reg::kEvent);
    h.info("ctl_stop: " + when + ": CTX_STATE " + std::to_string(state) + ", FAULT " + hex(fault) + ", EVENT " +
           hex(event) + ", o_irq rose at S" + offset_text(irq_rise - s_at));
    f.check(state == reg::kFaulted, ctx_name(v) + " " + when + ": CTX_STATE " + std::to_string(state) + ", expected FAULTED");
    f.check(fault == reg::kFaultAxi, ctx_name(v) + " " + when + ": FAULT " + hex(fault) + ", expected AXI_ERR");
    f.check(event == reg::kEvtFault, ctx_name(v) + " " + when + ": EVENT " + hex(event) + ", expected FAULT alone");
    f.check(irq_rise == s_at, ctx_name(v) + " " + when + ": o_irq rose at S" + offset_text(irq_rise - s_at) + ", expected S");
    h.reset_ctx(v, true);
    h.chan.hold[v] = false;
    h.enable(v);
  }
  h.memory.latency_min = 4;
  h.memory.latency_max = 24;

  h.regs.write(base + reg::kEventEn, 0x1F);
  h.dec.withhold[v] = false;
  h.dec.window[v] = 256;
  clear_stats(h, v);
  h.send(v, 20, random_channel(h));
  h.send(other, 20, random_channel(h));
  h.finish_clean({other, v});
  f.finish("ctl_stop");
}

// ---------------------------------------------------------------------------
// Commits bound to a descriptor index while DISABLED, CFG_COMMIT bit 0, mode
// fields at the edge of the build, EVENT_EN against IRQ_STATUS and o_irq, and
// STAT_BLK against STAT_VEC.

void test_ctl_commit(Harness &h) {
  const int v = 2 % h.num_ctx, w = 0;
  h.dec.withhold[w] = true;
  h.dec.window[w] = 0;
  h.start();
  h.regs.jitter = false;
  auto log = PortLog::attach(h);
  Findings f{h, {}};
  const jmd::Build &b = h.build;
  const uint32_t base = reg::ctx(v, 0), wbase = reg::ctx(w, 0);
  const uint32_t reset_cfg = 0x10000204;
  const Mode m1 = make_mode(4, 2, 0, 4, 16, 127);
  const Mode m2 = make_mode(b.nr_max, std::min(4, b.nt_max), 1, std::min(8, b.k_max), 24, 90);
  const Mode m3 = make_mode(6, 3, 2, 4, 12, 110);

  // CFG_COMMIT with bit 0 clear commits nothing, even while DISABLED with nothing outstanding
  h.regs.write(base + reg::kCfg, h.cfg_word(m2));
  h.regs.write(base + reg::kCfgClamp, uint32_t(m2.clamp));
  for (uint32_t word : {0u, 0xFFFFFFFEu}) {
    const std::string when = "after a CFG_COMMIT write of " + hex(word) + " while DISABLED";
    h.regs.write(base + reg::kCfgCommit, word);
    f.expect(base + reg::kCfgActive, reset_cfg, ctx_name(v) + " CFG_ACTIVE " + when);
    f.expect(base + reg::kCfgActClamp, 127, ctx_name(v) + " CFG_ACT_CLMP " + when);
    f.expect(base + reg::kCfgStatus, 0, ctx_name(v) + " CFG_STATUS " + when);
    f.expect(base + reg::kEvent, 0, ctx_name(v) + " EVENT " + when);
  }

  // Mode fields just outside the build
  struct Bad {
    uint32_t word;
    std::string what;
  };
  std::vector<Bad> bad = {{h.cfg_word(make_mode(b.nr_max, b.nt_max + 1, 0, 4)), "NT one above NT_MAX with NR at NR_MAX"},
                          {h.cfg_word(m1) | 3u << 16, "K code 3"}};
  if (b.k_max < 16) bad.push_back({h.cfg_word(make_mode(4, 2, 0, 16)), "K 16 above K_MAX"});
  h.regs.write(wbase + reg::kEventEn, 0);
  for (const Bad &x : bad) {
    h.regs.write(wbase + reg::kEvent, 0x7F);
    h.regs.write(wbase + reg::kCfg, x.word);
    h.regs.write(wbase + reg::kCfgCommit, 1);
    const std::string when = "after a commit of " + x.what + " while DISABLED";
    f.expect(wbase + reg::kEvent, reg::kEvtCfgErr, ctx_name(w) + " EVENT " + when);
    f.expect(wbase + reg::kCfgActive, reset_cfg, ctx_name(w) + " CFG_ACTIVE " + when);
    f.expect(wbase + reg::kCfgStatus, 0, ctx_name(w) + " CFG_STATUS " + when);
  }

  // IRQ_STATUS and o_irq follow EVENT_EN from the cycle its write takes effect
  struct EnableProbe {
    uint32_t enable;
    int lag;
  };
  const EnableProbe enable_probes[] = {{reg::kEvtCfgErr, 0}, {0, 0}, {reg::kEvtCfgErr, 1}, {0, 1}, {0x7F ^ reg::kEvtCfgErr, 1}};
  uint32_t enabled = 0;
  for (const EnableProbe &p : enable_probes) {
    const bool before = enabled & reg::kEvtCfgErr, after = p.enable & reg::kEvtCfgErr;
    const Paired r = pair(h, *log, wbase + reg::kEventEn, p.enable, reg::kIrqStatus, p.lag);
    h.env.run(4);
    const uint32_t want = (p.lag == 0 ? before : after) ? 1u << w : 0;
    const long edge = log->irq_edge(r.accepted);
    const long want_edge = before != after ? r.accepted + 2 : -1;
    const std::string what = "EVENT_EN " + hex(enabled) + " to " + hex(p.enable) + " with CFG_ERR set";
    h.info("ctl_commit: " + what + ": IRQ_STATUS read " + std::to_string(p.lag) + " cycles after the write " +
           hex(r.value) + ", o_irq changed " + (edge < 0 ? std::string("never") : std::to_string(edge - r.accepted)) +
           " cycles after the write was accepted");
    f.check(r.value == want, what + ": IRQ_STATUS sampled " + std::to_string(p.lag) + " cycles after the write was performed read " +
                                 hex(r.value) + ", expected " + hex(want));
    f.check(edge == want_edge, what + ": o_irq changed " + (edge < 0 ? std::string("never") : std::to_string(edge - r.accepted)) +
                                   " cycles after the write was accepted, expected " +
                                   (want_edge < 0 ? std::string("no change") : "2"));
    enabled = p.enable;
  }
  f.expect(wbase + reg::kEvent, reg::kEvtCfgErr, ctx_name(w) + " EVENT after the EVENT_EN writes");
  h.regs.write(wbase + reg::kEvent, 0x7F);
  h.regs.write(wbase + reg::kEventEn, 0x1F);

  // STAT_VEC and STAT_QR count detection, STAT_BLK the block's last LLR beat
  h.setup(w, setup_of(m1));
  h.send(w, 16, random_channel(h));
  wait_reg(h, wbase + reg::kStatVec, 16, 20000, "the 16 vectors of the withheld block");
  h.env.run(200);
  f.expect(wbase + reg::kStatQr, 1, ctx_name(w) + " STAT_QR with the block detected and its LLRs withheld");
  f.expect(wbase + reg::kStatBlk, 0, ctx_name(w) + " STAT_BLK with the block detected and none of its 4 LLR beats out");
  h.dec.force_grant(w, 3);
  h.env.wait_until([&] { return h.dec.beats[w] == 3; }, 5000, "three LLR beats");
  h.env.run(200);
  f.expect(wbase + reg::kStatBlk, 0, ctx_name(w) + " STAT_BLK with 3 of the block's 4 LLR beats out");
  f.expect(wbase + reg::kStatVec, 16, ctx_name(w) + " STAT_VEC with 3 of the block's 4 LLR beats out");
  h.dec.force_grant(w, 1);
  h.env.wait_until([&] { return h.sb.pending(w) == 0; }, 5000, "the last LLR beat");
  h.env.run(50);
  f.expect(wbase + reg::kStatBlk, 1, ctx_name(w) + " STAT_BLK once the block's last LLR beat left");
  h.dec.withhold[w] = false;
  h.dec.window[w] = 256;

  // Commits while DISABLED with descriptors outstanding
  h.setup(v, setup_of(m1));
  h.send(v, 10, random_channel(h));
  h.wait_done(100000);
  h.drain_ctx(v);
  h.send(v, 12, random_channel(h));
  h.send(v, 20, random_channel(h));
  wait_doorbell(h, v);
  h.expect_reg(base + reg::kRingProd, 2, ctx_name(v) + " RING_PROD after two descriptors posted while DISABLED");
  h.expect_reg(base + reg::kRingCons, 0, ctx_name(v) + " RING_CONS while DISABLED");
  h.expect_reg(base + reg::kCtxState, reg::kDisabled | (h.regs.read(base + reg::kCtxState) & 0xF00),
               ctx_name(v) + " CTX_STATE after the drain");
  uint32_t evt = h.commit(v, m2);
  f.check(evt == 0, ctx_name(v) + ": a commit while DISABLED with two descriptors outstanding raised EVENT " + hex(evt));
  f.expect(base + reg::kCfgStatus, 1 | 2u << 16, ctx_name(v) + " CFG_STATUS after a commit while DISABLED with RING_PROD 2");
  f.expect(base + reg::kCfgActive, h.cfg_word(m1), ctx_name(v) + " CFG_ACTIVE after a commit while DISABLED with RING_PROD 2");

  // RING_PROD back to RING_CONS: the next commit takes effect at once and drops the pending one
  h.regs.write(base + reg::kRingProd, 0);
  h.sb.allow_drop(v);
  h.sb.flush(v, "descriptors withdrawn");
  h.chan.discard(v);
  h.est.restart(v);
  evt = h.commit(v, m3);
  f.check(evt == 0, ctx_name(v) + ": a commit while DISABLED with nothing outstanding raised EVENT " + hex(evt));
  f.expect(base + reg::kCfgActive, h.cfg_word(m3), ctx_name(v) + " CFG_ACTIVE after a commit with nothing outstanding");
  f.expect(base + reg::kCfgActClamp, uint32_t(m3.clamp), ctx_name(v) + " CFG_ACT_CLMP after a commit with nothing outstanding");
  f.expect(base + reg::kCfgStatus, 0, ctx_name(v) + " CFG_STATUS after a commit that dropped a pending one");

  // Descriptor 2 and later take the mode in force too
  for (int len : {9, 14, 7}) h.send(v, len, random_channel(h));
  wait_doorbell(h, v);
  h.enable(v);
  h.wait_done(100000);
  f.expect(base + reg::kCfgActive, h.cfg_word(m3), ctx_name(v) + " CFG_ACTIVE after three blocks");
  h.drain_ctx(v);

  // Descriptors 0 and 1 in force with M3, a commit of M2 bound to descriptor 2, then ENABLE
  h.send(v, 11, random_channel(h));
  h.send(v, 17, random_channel(h));
  wait_doorbell(h, v);
  evt = h.commit(v, m2);
  f.check(evt == 0, ctx_name(v) + ": a commit while DISABLED with two descriptors outstanding raised EVENT " + hex(evt));
  f.expect(base + reg::kCfgStatus, 1 | 2u << 16, ctx_name(v) + " CFG_STATUS with M2 pending for descriptor 2");
  h.send(v, 15, random_channel(h));
  wait_doorbell(h, v);
  evt = h.commit(v, m1);
  f.check(evt == reg::kEvtCfgBusy,
          ctx_name(v) + ": a commit while DISABLED with RING_PROD past PENDING_IDX raised EVENT " + hex(evt) + ", expected CFG_BUSY");
  f.expect(base + reg::kCfgStatus, 1 | 2u << 16, ctx_name(v) + " CFG_STATUS after a busy commit while DISABLED");
  f.expect(base + reg::kCfgActive, h.cfg_word(m3), ctx_name(v) + " CFG_ACTIVE while DISABLED with M2 pending");
  h.enable(v);
  wait_pending_clear(h, v);
  h.wait_done(100000);
  f.expect(base + reg::kCfgActive, h.cfg_word(m2), ctx_name(v) + " CFG_ACTIVE once descriptor 2 was read");

  // CFG_COMMIT with bit 0 clear while RUNNING
  h.regs.write(base + reg::kCfg, h.cfg_word(m1));
  h.regs.write(base + reg::kCfgCommit, 0xFFFFFFFE);
  f.expect(base + reg::kCfgStatus, 0, ctx_name(v) + " CFG_STATUS after a CFG_COMMIT write of 0xFFFFFFFE while RUNNING");
  f.expect(base + reg::kEvent, 0, ctx_name(v) + " EVENT after a CFG_COMMIT write of 0xFFFFFFFE while RUNNING");
  h.send(v, 10, random_channel(h));
  h.wait_done(100000);

  clear_stats(h, v);
  h.send(v, 12, random_channel(h));
  h.send(w, 12, random_channel(h));
  h.finish_clean({w, v});
  f.finish("ctl_commit");
}

// ---------------------------------------------------------------------------
// Reads held in memory: the cycles of CTRL.QUIESCE and STATUS.QUIESCED, and a
// second RESET while a reset waits for a held read.

void test_ctl_quiesce(Harness &h) {
  const int v = 0;
  h.start();
  h.regs.jitter = false;
  auto log = PortLog::attach(h);
  Findings f{h, {}};
  const uint32_t base = reg::ctx(v, 0);
  // One 3-beat channel read per block, never split at a 4 KB line
  h.est.straddle_p = 0;
  h.memory.latency_min = h.memory.latency_max = 2;
  h.setup(v, setup_of(make_mode(4, 2, 0, 4)));
  h.send(v, 10, random_channel(h));
  h.wait_done(100000);

  // STATUS.QUIESCED with nothing outstanding follows CTRL.QUIESCE in the cycle the write takes effect
  h.env.wait_until([&] { return h.memory.outstanding() == 0; }, 20000, "reads to finish");
  struct QuiesceProbe {
    uint32_t ctrl;
    int lag;
    uint32_t want;
  };
  const QuiesceProbe quiesce_probes[] = {{1, 0, 0}, {0, 0, 1}, {1, 1, 1}, {0, 1, 0}};
  for (const QuiesceProbe &p : quiesce_probes) {
    const Paired r = pair(h, *log, reg::kCtrl, p.ctrl, reg::kStatus, p.lag);
    const std::string what = "STATUS sampled " + std::to_string(p.lag) + " cycles after a write of CTRL " +
                             std::to_string(p.ctrl) + " was performed in cycle " + std::to_string(r.accepted + 1) +
                             ", no read outstanding";
    h.info("ctl_quiesce: " + what + ": " + hex(r.value));
    f.check(r.value == p.want, what + ", read " + hex(r.value) + ", expected " + hex(p.want));
  }
  int rise_lag = -1;
  for (int lag = 1; lag <= 8 && rise_lag < 0; lag++) {
    if (pair(h, *log, reg::kCtrl, 1, reg::kStatus, lag).value == 1) rise_lag = lag;
    h.regs.write(reg::kCtrl, 0);
  }
  h.info("ctl_quiesce: with no read outstanding, STATUS.QUIESCED first reads 1 " +
         (rise_lag < 0 ? std::string("beyond 8") : std::to_string(rise_lag)) +
         " cycles after the CTRL write was performed (the write takes effect 1 cycle after)");

  // A descriptor read held in memory, the only read anywhere. Round 0 measures,
  // from its release, the cycle L of its beat and the cycle X in which the
  // channel fetch is taken. QUIESCE then takes effect in X-1, X or X+1, and
  // only the last lets the fetch be taken. Then QUIESCE is set before the
  // release and STATUS is sampled around L.
  bool quiet = false;
  long q_release = -1, q_beat = -1, ctrl_at = -100, status_at = -100;
  bool ctrl_ok = false, status_ok = false;
  uint32_t status_value = 0;
  std::vector<long> taken;
  h.env.every_cycle([&] {
    if (!quiet) return;
    const Ports &p = h.env.ports();
    const long rel = h.env.cycle() - q_release;
    if (rel == -1) h.memory.hold[v] = false;
    if (ctrl_at > -100 && rel == ctrl_at - 3) h.regs.post_write(reg::kCtrl, 1);
    if (ctrl_at > -100 && rel == ctrl_at - 2) ctrl_ok = p.s_awvalid && p.s_awready && p.s_wvalid && p.s_wready;
    if (status_at > -100 && rel == status_at - 2) h.regs.post_read(reg::kStatus, [&](uint32_t x) { status_value = x; });
    if (status_at > -100 && rel == status_at - 1) status_ok = p.s_arvalid && p.s_arready;
    if (q_beat < 0 && p.m_rvalid && p.m_rready && p.m_rlast) q_beat = rel;
    if (p.m_arvalid && p.m_arready) taken.push_back(rel);
  });
  auto quiet_round = [&](long ctrl_effect, long status_sample) {
    h.memory.hold[v] = true;
    h.send(v, 8, random_channel(h));
    wait_doorbell(h, v);
    h.env.wait_until([&] { return h.memory.outstanding(v) > 0; }, 20000, "the held descriptor read");
    if (h.memory.outstanding() != 1) h.env.fail("more than the one held read outstanding");
    h.env.run(20);
    taken.clear();
    q_beat = -1;
    ctrl_ok = status_ok = false;
    ctrl_at = ctrl_effect;
    status_at = status_sample;
    q_release = h.env.cycle() + 20;
    quiet = true;
    h.env.run(320);
    quiet = false;
    h.regs.wait_idle();
    if (ctrl_effect > -100 && !ctrl_ok) h.env.fail("the CTRL write was not accepted in its planned cycle");
    if (status_sample > -100 && !status_ok) h.env.fail("the STATUS read was not accepted in its planned cycle");
  };

  quiet_round(-100, -100);
  const long beat = q_beat;
  long fetch = -1;
  for (long t : taken)
    if (t >= 0 && fetch < 0) fetch = t;
  if (beat < 0 || fetch < 0) h.env.fail("no descriptor beat or channel fetch after the release");
  h.info("ctl_quiesce: the held descriptor's beat came " + std::to_string(beat) + " cycles after the release and the "
         "channel fetch was taken at " + std::to_string(fetch));
  h.wait_done(100000);
  for (long d = -1; d <= 1; d++) {
    quiet_round(fetch + d, -100);
    if (q_beat != beat)
      h.env.fail("the held descriptor's beat came at " + std::to_string(q_beat) + ", " + std::to_string(beat) + " in round 0");
    long after = 0, at_fetch = 0;
    for (long t : taken) {
      after += t >= fetch + d;
      at_fetch += t == fetch;
    }
    const std::string when = "QUIESCE in effect from X" + offset_text(d) + " (X is cycle " + std::to_string(q_release + fetch) + ")";
    h.info("ctl_quiesce: " + when + ": " + std::to_string(after) + " reads taken from then on, " + std::to_string(at_fetch) +
           " in cycle X");
    f.check(after == 0, when + ": " + std::to_string(after) + " reads taken while QUIESCE was in force");
    if (d > 0 && at_fetch != 1) h.env.fail(when + ": the channel fetch was not taken in cycle X, before QUIESCE took effect");
    f.expect(reg::kStatus, 1, "STATUS 300 cycles after " + when);
    h.regs.write(reg::kCtrl, 0);
    h.wait_done(100000);
  }

  // Whether the read still counts in L and L+1 is not fixed by the
  // specification, so those samples are only reported, and later ones are
  // taken until QUIESCED shows
  long first_set = -1;
  for (long d = -1; d <= 24 && first_set < 0; d++) {
    quiet_round(-10, beat + d);
    long after = 0;
    for (long t : taken) after += t >= -10;
    const std::string when = "STATUS sampled at L" + offset_text(d) + " (L is cycle " + std::to_string(q_release + beat) +
                             ", the held read's last beat, QUIESCE set)";
    h.info("ctl_quiesce: " + when + ": " + hex(status_value));
    f.check(after == 0, when + ": " + std::to_string(after) + " reads taken while QUIESCE was in force");
    if (d == -1) f.check(status_value == 0, when + ": read " + hex(status_value) + ", expected 0 with the read outstanding");
    if (d == 2) f.check(status_value == 1, when + ": read " + hex(status_value) + ", expected 1 with no read outstanding");
    if (status_value == 1) first_set = d;
    h.regs.write(reg::kCtrl, 0);
    h.wait_done(100000);
  }
  h.info("ctl_quiesce: STATUS.QUIESCED first reads 1 at L" + (first_set < 0 ? std::string(" beyond +24") : offset_text(first_set)));

  // A second RESET while a reset waits for a held read
  h.chan.hold[v] = true;
  h.memory.hold[v] = true;
  h.send(v, 8, random_channel(h));
  h.sb.allow_drop(v);
  wait_doorbell(h, v);
  h.env.wait_until([&] { return h.memory.outstanding(v) > 0; }, 20000, "the descriptor read");
  h.chan.discard(v);
  h.est.hold[v] = true;
  const uint32_t epoch = (h.regs.read(base + reg::kCtxState) >> 8) & 0xF;
  h.dec.aborts_expected[v]++;
  const long aborts = h.dec.aborts[v];
  const long clears = h.chan.clears(v);
  h.regs.write(base + reg::kCtxCmd, reg::kCmdReset);
  h.env.run(300);
  h.expect_reg(base + reg::kCtxState, reg::kResetting | ((epoch + 1) & 0xF) << 8,
               ctx_name(v) + " CTX_STATE with a read of the context held");
  h.regs.write(base + reg::kCtxCmd, reg::kCmdReset);
  f.expect(base + reg::kCtxState, reg::kResetting | ((epoch + 2) & 0xF) << 8,
           ctx_name(v) + " CTX_STATE after a second RESET while RESETTING");
  h.memory.hold[v] = false;
  h.wait_state(v, reg::kDisabled, 20000);
  h.env.wait_until([&] { return h.dec.aborts[v] > aborts && h.chan.clears(v) > clears; }, 20000,
                   "the LLR abort and sample-credit clear of the reset");
  h.env.run(500);
  f.check(h.dec.aborts[v] == aborts + 1 && h.chan.clears(v) == clears + 1,
          ctx_name(v) + ": " + std::to_string(h.dec.aborts[v] - aborts) + " LLR aborts and " +
              std::to_string(h.chan.clears(v) - clears) + " credit clears for one reset completion, expected 1 and 1");
  f.expect(base + reg::kCtxState, reg::kDisabled | ((epoch + 2) & 0xF) << 8,
           ctx_name(v) + " CTX_STATE after a reset with a second RESET while RESETTING");
  f.expect(base + reg::kEvent, reg::kEvtResetDone, ctx_name(v) + " EVENT after the reset");
  h.regs.write(base + reg::kEvent, 0x7F);
  h.sb.flush(v, "context reset");
  h.est.restart(v);
  h.est.hold[v] = false;
  h.chan.hold[v] = false;
  h.enable(v);

  h.memory.latency_min = 4;
  h.memory.latency_max = 24;
  h.est.straddle_p = 0.25;
  clear_stats(h, v);
  h.send(v, 12, random_channel(h));
  h.finish_clean({v});
  f.finish("ctl_quiesce");
}

TestRegistration reg_ctl_stop("ctl_stop", test_ctl_stop);
TestRegistration reg_ctl_commit("ctl_commit", test_ctl_commit);
TestRegistration reg_ctl_quiesce("ctl_quiesce", test_ctl_quiesce);

}  // namespace

}  // namespace tb
