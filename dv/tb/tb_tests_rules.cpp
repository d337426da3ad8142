// Interface rules at register decode, ceilings, commands, credits, drops, drains and resets
#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "tb_latency.h"
#include "tb_reads.h"
#include "tb_tests.h"

namespace tb {
namespace {

using jmd::Mode;

uint32_t state_of(Harness &h, int ctx) { return read_ctx(h, ctx, reg::kCtxState) & 7; }

// Outcomes that differ from the specification, failed together at the end
struct Deviations {
  Harness &h;
  std::vector<std::string> list;

  void check(bool ok, const std::string &what) {
    if (ok) return;
    h.info("deviation: " + what + " (cycle " + std::to_string(h.env.cycle()) + ")");
    list.push_back(what);
  }
  void expect(uint32_t addr, uint32_t want, const std::string &what) {
    const uint32_t seen = h.regs.read(addr);
    check(seen == want, what + " (" + hex(addr) + ") read " + hex(seen) + ", expected " + hex(want));
  }
  void finish() {
    if (!list.empty())
      h.env.fail(std::to_string(list.size()) + " outcomes differ from the specification (listed above), first: " +
                 list.front());
  }
};

SampleVector vector_of(const Block &b, int index, bool first, bool last) {
  SampleVector v;
  v.ctx = b.ctx;
  v.block = b.id;
  v.index = index;
  v.first = first;
  v.last = last;
  for (int i = 0; i < 16; i++)
    v.feeds[i] = uint32_t(uint16_t(b.y[index][i].re)) | uint32_t(uint16_t(b.y[index][i].im)) << 16;
  return v;
}

// A zero channel block in the context's window, for descriptors that carry no samples
uint64_t blank_channel(Harness &h, int ctx) {
  const Mode &m = h.mode(ctx);
  const size_t size = (16 + 4 * size_t(m.nr * m.nt) + 15) & ~size_t(15);
  return h.est.place_channel(ctx, std::vector<uint8_t>(size, 0));
}

uint64_t slot_addr(Harness &h, int ctx, int index) {
  return h.est.ring_base(ctx) + 16 * uint64_t(index % h.est.ring_entries(ctx));
}

// Waits for the LLR abort and sample-credit clear that end a reset or drain
void wait_stop(Harness &h, int ctx, long aborts, long clears, const std::string &what) {
  h.env.wait_until([&] { return h.dec.aborts[ctx] > aborts && h.chan.clears(ctx) > clears; }, 20000,
                   "the LLR abort and sample-credit clear of " + what);
}

// A bad descriptor checked while DRAINING faults the context, and the drain
// sends no clear, no abort and no DRAIN_DONE
void check_faulted_drain(Harness &h, Deviations &d, int ctx, long aborts, long clears, const std::string &who) {
  const long sent_aborts = h.dec.aborts[ctx] - aborts;
  const long sent_clears = h.chan.clears(ctx) - clears;
  h.info("drain: " + ctx_name(ctx) + " sent " + std::to_string(sent_aborts) + " LLR aborts and " +
         std::to_string(sent_clears) + " sample-credit clears from the DRAIN to 200 cycles after FAULTED");
  d.check(sent_aborts == 0, who + std::to_string(sent_aborts) + " LLR aborts, expected none");
  d.check(sent_clears == 0, who + std::to_string(sent_clears) + " sample-credit clears, expected none");
  d.expect(reg::ctx(ctx, reg::kEvent), reg::kEvtFault, who + "EVENT, FAULT without DRAIN_DONE");
}

void settle(Harness &h, long cycles) {
  for (long k = 0; k < cycles; k += 1000) {
    h.env.progress();
    h.env.run(std::min(1000L, cycles - k));
  }
}

long channel_reads(const ReadLog &log, int ctx, long from) {
  long n = 0;
  for (const ReadLog::Read &r : log.reads)
    if (r.ctx == ctx && !log.descriptor(r) && r.handshake >= from) n++;
  return n;
}

long ring_reads(const ReadLog &log, int ctx, long from) {
  long n = 0;
  for (const ReadLog::Read &r : log.reads)
    if (r.ctx == ctx && log.descriptor(r) && r.handshake >= from) n++;
  return n;
}

// ---------------------------------------------------------------------------
// Byte addresses off a word boundary reach the word that holds them, for
// reads, writes, commands, W1C and STAT_CLR. Unmapped bytes read 0 and their
// writes land nowhere. SMP_CEIL and the egress ceiling keep every value up to
// 255, and the CFG and CFG_CLAMP shadows keep what was written until a commit
// refuses it, while DISABLED and while RUNNING.

void test_rules_regs(Harness &h) {
  h.start();
  Deviations d{h, {}};
  const jmd::Build &b = h.build;
  const int n = h.num_ctx;
  const uint32_t caps = uint32_t(b.num_ctx) | uint32_t(b.nr_max) << 8 | uint32_t(b.nt_max) << 16 |
                        uint32_t(b.k_max) << 24;
  const uint32_t pools = uint32_t(n * 128 / 16 - 4 * n) | uint32_t(64 - 3 * n) << 16;

  // Global registers
  for (uint32_t byte = 0; byte < 4; byte++) {
    d.expect(reg::kId + byte, reg::kIdValue, "ID from byte " + std::to_string(byte));
    d.expect(reg::kCaps + byte, caps, "CAPS from byte " + std::to_string(byte));
    d.expect(reg::kPools + byte, pools, "POOLS from byte " + std::to_string(byte));
  }
  h.regs.write(reg::kCtrl + 3, 1);
  d.expect(reg::kCtrl, 1, "CTRL after a write of 1 to byte 3");
  d.expect(reg::kStatus + 1, 1, "STATUS from byte 1 with QUIESCE set and no read");
  h.regs.write(reg::kCtrl + 2, 0);
  d.expect(reg::kCtrl + 1, 0, "CTRL after a write of 0 to byte 2");

  struct Field {
    uint32_t offset;
    uint32_t byte;
    uint32_t value;
    const char *name;
  };
  // CFG is NR 6, NT 3, 64QAM, K 8, scale 24, in range on both builds
  const uint32_t cfg = 0x18012306;
  const Field fields[] = {
      {reg::kCfg, 1, cfg, "CFG"},
      {reg::kCfgClamp, 2, 55, "CFG_CLAMP"},
      {reg::kWeight, 3, 9, "WEIGHT"},
      {reg::kRate, 1, 10 | 40u << 16, "RATE"},
      {reg::kSmpCeil, 2, 17, "SMP_CEIL"},
      {reg::kEgrRsv, 3, 4 | 9u << 16, "EGR_RSV"},
      {reg::kRingBaseLo, 1, 0x00ABCDE0, "RING_BASE_LO"},
      {reg::kRingBaseHi, 2, 0x3C, "RING_BASE_HI"},
      {reg::kRingSize, 3, 7, "RING_SIZE"},
      {reg::kAxiLimit, 1, 5, "AXI_LIMIT"},
      {reg::kEventEn, 2, 0x15, "EVENT_EN"},
  };

  for (int c : {0, n - 1}) {
    const uint32_t base = reg::ctx(c, 0);
    const std::string who = ctx_name(c) + " ";
    for (const Field &f : fields) {
      h.regs.write(base + f.offset + f.byte, f.value);
      for (uint32_t byte = 0; byte < 4; byte++)
        d.expect(base + f.offset + byte, f.value,
                 who + f.name + " written at byte " + std::to_string(f.byte) + ", read at byte " + std::to_string(byte));
    }
    h.regs.write(base + reg::kRingProd + 3, 5);
    for (uint32_t byte = 0; byte < 4; byte++) d.expect(base + reg::kRingProd + byte, 5, who + "RING_PROD written at byte 3");
    h.regs.write(base + reg::kRingProd + 1, 0);
    d.expect(base + reg::kRingProd, 0, who + "RING_PROD written with 0 at byte 1");
    for (uint32_t byte = 1; byte < 4; byte++) {
      d.expect(base + reg::kCfgActive + byte, 0x10000204, who + "CFG_ACTIVE at byte " + std::to_string(byte));
      d.expect(base + reg::kCtxState + byte, 0, who + "CTX_STATE at byte " + std::to_string(byte));
    }

    // Commit, W1C and STAT_CLR through other bytes
    h.regs.write(base + reg::kCfgCommit + 3, 1);
    d.expect(base + reg::kCfgActive + 1, cfg, who + "CFG_ACTIVE after CFG_COMMIT at byte 3");
    d.expect(base + reg::kCfgActClamp + 2, 55, who + "CFG_ACT_CLMP after CFG_COMMIT at byte 3");
    d.expect(base + reg::kCfgStatus + 3, 0, who + "CFG_STATUS after CFG_COMMIT at byte 3");
    h.regs.write(base + reg::kCfg, 0x10000203);
    h.regs.write(base + reg::kCfgCommit + 1, 1);
    d.expect(base + reg::kEvent + 2, reg::kEvtCfgErr, who + "EVENT after a refused CFG_COMMIT at byte 1");
    h.regs.write(base + reg::kEvent + 3, reg::kEvtCfgErr);
    d.expect(base + reg::kEvent, 0, who + "EVENT after a W1C at byte 3");
    h.regs.write(base + reg::kCfg + 2, cfg);

    for (int k = 0; k < 2; k++) {
      SampleVector probe;
      probe.ctx = c;
      probe.first = probe.last = true;
      const long sent = h.chan.sent[c];
      h.chan.force(probe);
      h.env.wait_until([&] { return h.chan.sent[c] > sent; }, 2000, "a vector to the DISABLED " + ctx_name(c));
      h.env.run(20);
      if (k == 0) {
        d.expect(base + reg::kStatDrop + 1, 1, who + "STAT_DROP at byte 1");
        h.regs.write(base + reg::kStatClr + 2, 1);
        d.expect(base + reg::kStatDrop, 0, who + "STAT_DROP after STAT_CLR at byte 2");
        d.expect(base + reg::kStatClr + 1, 0, who + "STAT_CLR read at byte 1");
      }
    }

    // ENABLE and RESET through bytes 1 and 3
    h.chan.expect_credits(c);
    h.regs.write(base + reg::kCtxCmd + 1, reg::kCmdEnable);
    d.check((h.regs.read(base + reg::kCtxState + 2) & 7) == reg::kRunning, who + "not RUNNING after ENABLE at byte 1");
    const long aborts = h.dec.aborts[c];
    const long clears = h.chan.clears(c);
    h.dec.aborts_expected[c]++;
    h.regs.write(base + reg::kCtxCmd + 3, reg::kCmdReset);
    h.wait_state(c, reg::kDisabled, 20000);
    wait_stop(h, c, aborts, clears, "the reset written at byte 3");
    h.env.run(20);
    d.expect(base + reg::kEvent, reg::kEvtResetDone, who + "EVENT after RESET at byte 3");
    h.regs.write(base + reg::kEvent, reg::kEvtAll);

    // Ceilings over their whole field
    for (uint32_t ceil : {0u, 1u, 127u, 128u, 200u, 255u}) {
      h.regs.write(base + reg::kSmpCeil, ceil);
      d.expect(base + reg::kSmpCeil, ceil, who + "SMP_CEIL written with " + std::to_string(ceil));
    }
    for (uint32_t ceil : {0u, 128u, 255u}) {
      h.regs.write(base + reg::kEgrRsv, 4 | ceil << 16);
      d.expect(base + reg::kEgrRsv, 4 | ceil << 16, who + "EGR_RSV written with ceiling " + std::to_string(ceil));
      d.expect(base + reg::kEvent, 0, who + "EVENT after EGR_RSV with ceiling " + std::to_string(ceil));
    }
    h.regs.write(base + reg::kSmpCeil, 17);
    h.regs.write(base + reg::kEgrRsv, 4 | 9u << 16);
  }

  // Unmapped bytes, with a snapshot of the mapped words around them. A write
  // that reached STAT_CLR would clear the drop counted above.
  std::vector<uint32_t> around;
  for (uint32_t a = 0; a <= reg::kPools; a += 4) around.push_back(a);
  for (int c : {0, 1, n - 2, n - 1})
    for (uint32_t off = 0; off <= reg::kStatQr; off += 4)
      if (off != reg::kCfgCommit && off != reg::kCtxCmd) around.push_back(reg::ctx(c, off));
  std::vector<uint32_t> before;
  for (uint32_t a : around) before.push_back(h.regs.read(a));

  std::vector<uint32_t> unmapped = {0x019, 0x01B, 0x0FD, 0x0FF};
  for (int c : {0, n - 1})
    for (uint32_t off : {0x6Du, 0x6Fu, 0x72u, 0x7Du, 0x7Fu}) unmapped.push_back(reg::ctx(c, off));
  const uint32_t end = 0x100 + 0x80 * uint32_t(n);
  for (uint32_t a : {end, end + 1, end + 2, end + 3, 0xFFDu, 0xFFFu})
    if (a < 0x1000) unmapped.push_back(a);
  for (uint32_t a : unmapped) {
    h.regs.write(a, 0xFFFFFFFF);
    d.expect(a, 0, "unmapped byte address after a write of all ones");
  }
  for (size_t i = 0; i < around.size(); i++)
    d.expect(around[i], before[i], "mapped word after the writes to unmapped bytes");

  // Shadow values that no commit takes
  struct Bad {
    uint32_t word;
    std::string what;
  };
  const uint32_t scale = 16u << 24;
  std::vector<Bad> bad = {
      {0x200 | scale, "NR 0"},
      {0x203 | scale, "NR 3"},
      {0x21F | scale, "NR 31"},
      {0x004 | scale, "NT 0"},
      {0x104 | scale, "NT 1"},
      {0x504 | scale, "NT 5 above NR 4"},
      {0xF10 | scale, "NT 15"},
      {0x3204 | scale, "MOD 3"},
      {0x30204 | scale, "K code 3"},
      {0xFF033F1F, "every field at its widest"},
      {uint32_t(b.nr_max + 1) | 0x200 | scale, "NR one above NR_MAX"},
      {uint32_t(b.nr_max) | uint32_t(b.nt_max + 1) << 8 | scale, "NT one above NT_MAX"},
  };
  if (b.k_max < 16) bad.push_back({0x20204 | scale, "K 16 above K_MAX"});

  auto shadow_round = [&](int c, const std::string &state) {
    const uint32_t base = reg::ctx(c, 0);
    const uint32_t active = h.regs.read(base + reg::kCfgActive);
    for (const Bad &x : bad) {
      const std::string what = ctx_name(c) + " CFG " + hex(x.word) + " (" + x.what + ") " + state;
      h.regs.write(base + reg::kCfg, x.word);
      d.expect(base + reg::kCfg, x.word, what + ": CFG before the commit");
      h.regs.write(base + reg::kCfgCommit, 1);
      d.expect(base + reg::kEvent, reg::kEvtCfgErr, what + ": EVENT after the commit");
      d.expect(base + reg::kCfg, x.word, what + ": CFG after the refused commit");
      d.expect(base + reg::kCfgActive, active, what + ": CFG_ACTIVE");
      h.regs.write(base + reg::kEvent, reg::kEvtAll);
    }
    for (uint32_t clamp : {0u, 1u, 64u, 127u}) {
      h.regs.write(base + reg::kCfgClamp, clamp);
      d.expect(base + reg::kCfgClamp, clamp, ctx_name(c) + " CFG_CLAMP " + state);
    }
  };
  shadow_round(0, "while DISABLED");

  const int r = 1;
  const Mode m = random_mode(h);
  h.setup(r, setup_of(m));
  h.send(r, h.env.uniform(10, 30), random_channel(h));
  h.wait_done(100000);
  shadow_round(r, "while RUNNING");
  h.regs.write(reg::ctx(r, reg::kCfg), h.cfg_word(m));
  h.regs.write(reg::ctx(r, reg::kCfgClamp), uint32_t(m.clamp));
  h.send(r, h.env.uniform(10, 30), random_channel(h));
  h.send(r, h.env.uniform(10, 30), random_channel(h));

  for (int c : {0, n - 1}) h.regs.write(reg::ctx(c, reg::kEvent), reg::kEvtAll);
  h.finish_clean({r});
  d.finish();
}

// ---------------------------------------------------------------------------
// SMP_CEIL 255 takes every shared sample page that is free and no more, and
// SMP_CEIL 0 takes none. Egress ceilings of 255 carry traffic on two
// contexts whose sinks stop and start.

void test_rules_ceilings(Harness &h) {
  h.start();
  Deviations d{h, {}};
  const int pool = h.num_ctx * 128 / 16 - 4 * h.num_ctx;
  const int wide = 0, none = 1;
  const std::vector<int> ctxs = {wide, none};
  for (int c : ctxs) {
    const uint32_t value = 3 | 255u << 16;
    h.regs.write(reg::ctx(c, reg::kEgrRsv), value);
    d.expect(reg::ctx(c, reg::kEgrRsv), value, ctx_name(c) + " EGR_RSV with a ceiling of 255");
    h.est.hold[c] = true;
    CtxSetup s = setup_of(random_mode(h));
    s.smp_ceil = c == wide ? 255 : 0;
    h.setup(c, s);
  }

  const int cap_wide = 16 * (4 + pool), cap_none = 64;
  for (int c : ctxs) {
    const int want = (c == wide ? cap_wide : cap_none) + 40;
    for (int queued = 0; queued < want;) {
      const int len = std::min(48, want - queued);
      h.send(c, len, random_channel(h));
      queued += len;
    }
  }
  h.env.wait_until([&] { return h.chan.sent[wide] >= cap_wide && h.chan.sent[none] >= cap_none; }, 50000,
                   "both contexts to spend their sample space");
  settle(h, 3000);
  h.info("ceilings: SMP_CEIL 255 granted " + std::to_string(h.chan.credit_total[wide]) + ", SMP_CEIL 0 granted " +
         std::to_string(h.chan.credit_total[none]) + " with the shared pool of " + std::to_string(pool) + " pages");
  d.check(h.chan.credit_total[wide] == cap_wide,
          ctx_name(wide) + " SMP_CEIL 255: " + std::to_string(h.chan.credit_total[wide]) +
              " credits granted with nothing read out, expected the reserve and every shared page (" +
              std::to_string(cap_wide) + ")");
  d.check(h.chan.credit_total[none] == cap_none, ctx_name(none) + " SMP_CEIL 0: " +
                                                     std::to_string(h.chan.credit_total[none]) +
                                                     " credits granted, expected the reserve alone (64)");
  d.expect(reg::kPools, uint32_t(pool) | uint32_t(64 - 3 * h.num_ctx) << 16, "POOLS with the shared pool in use");

  auto toggle = toggle_withhold(h, ctxs);
  for (int c : ctxs) {
    toggle->on[c] = true;
    h.est.hold[c] = false;
  }
  for (int k = 0; k < 6; k++)
    for (int c : ctxs) h.send(c, h.env.uniform(16, 64), random_channel(h));
  h.env.wait_until([&] { return h.sb.pending() <= 2; }, 400000, "the blocks behind the stopped sinks");
  for (int c : ctxs) {
    toggle->on[c] = false;
    h.dec.withhold[c] = false;
  }
  h.finish_clean(ctxs);
  d.finish();
}

// ---------------------------------------------------------------------------
// CTX_CMD with ENABLE and DRAIN together in each state, a producer index too
// far ahead written while DISABLED, and RING_PROD and a commit written while
// FAULTED, undone by the reset

void test_rules_commands(Harness &h) {
  h.start();
  Deviations d{h, {}};
  const int v = 1, other = 0;
  const uint32_t base = reg::ctx(v, 0);
  const uint32_t both = reg::kCmdEnable | reg::kCmdDrain;
  h.setup(other, setup_of(random_mode(h)));
  CtxSetup s = setup_of(random_mode(h));
  s.ring_log2 = 3;
  h.setup(v, s);
  auto log = watch_reads(h);
  for (int k = 0; k < 2; k++) {
    h.send(v, h.env.uniform(10, 30), random_channel(h));
    h.send(other, h.env.uniform(10, 30), random_channel(h));
  }
  h.wait_done(200000);

  // RUNNING: the pair drains
  long aborts = h.dec.aborts[v], clears = h.chan.clears(v);
  h.dec.aborts_expected[v]++;
  h.regs.write(base + reg::kCtxCmd, both);
  const uint32_t after = state_of(h, v);
  d.check(after == reg::kDraining || after == reg::kDisabled,
          ctx_name(v) + " CTX_STATE " + std::to_string(after) + " after ENABLE with DRAIN while RUNNING, expected a drain");
  h.wait_state(v, reg::kDisabled, 50000);
  wait_stop(h, v, aborts, clears, "the drain");
  h.env.run(50);
  d.expect(base + reg::kEvent, reg::kEvtDrainDone, ctx_name(v) + " EVENT after ENABLE with DRAIN while RUNNING");
  h.regs.write(base + reg::kEvent, reg::kEvtAll);
  h.est.restart(v);

  // DISABLED: the pair enables, grants the reserve and leaves the context running
  const long granted = h.chan.credit_total[v];
  h.chan.expect_credits(v);
  h.regs.write(base + reg::kCtxCmd, both);
  d.check(state_of(h, v) == reg::kRunning, ctx_name(v) + " not RUNNING after ENABLE with DRAIN while DISABLED");
  settle(h, 2000);
  d.check(state_of(h, v) == reg::kRunning, ctx_name(v) + " left RUNNING 2,000 cycles after ENABLE with DRAIN");
  d.check(h.chan.credit_total[v] - granted == 64, ctx_name(v) + " granted " +
                                                      std::to_string(h.chan.credit_total[v] - granted) +
                                                      " sample credits after ENABLE with DRAIN, expected its reserve of 64");
  d.expect(base + reg::kEvent, 0, ctx_name(v) + " EVENT after ENABLE with DRAIN while DISABLED");
  h.send(v, 20, random_channel(h));
  h.wait_done(100000);

  // DRAINING, held open by a descriptor read kept in memory: the pair is ignored
  h.memory.hold[v] = true;
  h.est.post(v, blank_channel(h, v), 8);
  h.env.wait_until([&] { return h.memory.outstanding(v) > 0; }, 20000, "the held descriptor read");
  aborts = h.dec.aborts[v];
  clears = h.chan.clears(v);
  h.dec.aborts_expected[v]++;
  h.regs.write(base + reg::kCtxCmd, reg::kCmdDrain);
  d.check(state_of(h, v) == reg::kDraining, ctx_name(v) + " not DRAINING with a descriptor read held");
  h.regs.write(base + reg::kCtxCmd, both);
  h.env.run(300);
  d.check(state_of(h, v) == reg::kDraining, ctx_name(v) + " left DRAINING after ENABLE with DRAIN");
  h.memory.hold[v] = false;
  h.wait_state(v, reg::kDisabled, 50000);
  wait_stop(h, v, aborts, clears, "the held drain");
  h.env.run(50);
  d.expect(base + reg::kEvent, reg::kEvtDrainDone, ctx_name(v) + " EVENT after the held drain");
  h.regs.write(base + reg::kEvent, reg::kEvtAll);
  h.est.restart(v);

  // DISABLED with RING_PROD past the ring: ENABLE faults before any read
  const int entries = h.est.ring_entries(v);
  h.est.hold[v] = true;
  h.regs.write(base + reg::kRingProd, uint32_t(entries + 1));
  const long enabled_at = h.env.cycle();
  h.chan.expect_credits(v);
  h.regs.write(base + reg::kCtxCmd, reg::kCmdEnable);
  h.wait_state(v, reg::kFaulted, 5000);
  d.expect(base + reg::kFault, reg::kFaultRing, ctx_name(v) + " FAULT after ENABLE with RING_PROD " +
                                                    std::to_string(entries + 1) + " on a ring of " + std::to_string(entries));
  d.check((read_ctx(h, v, reg::kEvent) & reg::kEvtFault) != 0, ctx_name(v) + " EVENT.FAULT not set by the ring fault");
  settle(h, 2000);
  const long reads = ring_reads(*log, v, enabled_at) + channel_reads(*log, v, enabled_at);
  d.check(reads == 0, ctx_name(v) + " issued " + std::to_string(reads) + " reads after ENABLE with RING_PROD past the ring");

  // FAULTED: the pair is ignored
  h.regs.write(base + reg::kCtxCmd, both);
  h.env.run(300);
  d.check(state_of(h, v) == reg::kFaulted, ctx_name(v) + " left FAULTED after ENABLE with DRAIN");

  // FAULTED: RING_PROD and a commit, both undone by the reset
  const uint32_t active = h.regs.read(base + reg::kCfgActive);
  const uint32_t clamp = h.regs.read(base + reg::kCfgActClamp);
  Mode x = make_mode(4, 2, 1, 4, 21, 77);
  if (h.cfg_word(x) == active) x.llr_scale = 22;
  h.regs.write(base + reg::kRingProd, 2);
  h.regs.write(base + reg::kCfg, h.cfg_word(x));
  h.regs.write(base + reg::kCfgClamp, uint32_t(x.clamp));
  h.regs.write(base + reg::kCfgCommit, 1);
  h.env.run(100);
  h.regs.write(base + reg::kEvent, reg::kEvtAll);
  aborts = h.dec.aborts[v];
  clears = h.chan.clears(v);
  h.dec.aborts_expected[v]++;
  h.regs.write(base + reg::kCtxCmd, reg::kCmdReset);
  h.wait_state(v, reg::kDisabled, 20000);
  wait_stop(h, v, aborts, clears, "the reset of the FAULTED context");
  h.env.run(20);
  const std::string who = ctx_name(v) + " after a reset that followed RING_PROD and a commit while FAULTED: ";
  d.expect(base + reg::kRingProd, 0, who + "RING_PROD");
  d.expect(base + reg::kRingCons, 0, who + "RING_CONS");
  d.expect(base + reg::kCfgStatus, 0, who + "CFG_STATUS");
  d.expect(base + reg::kCfgActive, active, who + "CFG_ACTIVE");
  d.expect(base + reg::kCfgActClamp, clamp, who + "CFG_ACT_CLMP");
  d.expect(base + reg::kFault, 0, who + "FAULT");
  d.expect(base + reg::kEvent, reg::kEvtResetDone, who + "EVENT");
  h.regs.write(base + reg::kEvent, reg::kEvtAll);
  h.regs.write(base + reg::kCfg, h.cfg_word(h.mode(v)));
  h.regs.write(base + reg::kCfgClamp, uint32_t(h.mode(v).clamp));
  h.est.restart(v);
  h.est.hold[v] = false;

  // Blocks in the mode kept in force
  clear_stats(h, v);
  h.enable(v);
  for (int k = 0; k < 2; k++) {
    h.send(v, h.env.uniform(10, 30), random_channel(h));
    h.send(other, h.env.uniform(10, 30), random_channel(h));
  }
  h.finish_clean({other, v});
  d.finish();
}

// ---------------------------------------------------------------------------
// LLR credits granted while DISABLED, RESETTING, FAULTED and RUNNING add up,
// and grants of 0 add nothing. The sink withholds every other credit, so
// exactly the granted beats leave.

void test_rules_credits(Harness &h) {
  const int v = 1;
  h.dec.withhold[v] = true;
  h.start();
  Deviations d{h, {}};
  const uint32_t base = reg::ctx(v, 0);
  int total = 0;
  auto grant = [&](int count, const char *state) {
    for (int c : {count, 0, 0}) h.dec.force_grant(v, c);
    h.env.run(10);
    total += count;
    h.info("credits: " + std::to_string(count) + " beats and two grants of 0 while " + state);
  };

  grant(3, "DISABLED");

  // RESETTING, held open by a descriptor read kept in memory
  h.setup(v, setup_of(make_mode(4, 2, 0, 4)));
  h.memory.hold[v] = true;
  h.est.post(v, blank_channel(h, v), 8);
  h.env.wait_until([&] { return h.memory.outstanding(v) > 0; }, 20000, "the held descriptor read");
  long aborts = h.dec.aborts[v], clears = h.chan.clears(v);
  h.dec.aborts_expected[v]++;
  h.regs.write(base + reg::kCtxCmd, reg::kCmdReset);
  d.check(state_of(h, v) == reg::kResetting, ctx_name(v) + " not RESETTING with a descriptor read held");
  grant(1, "RESETTING");
  d.check(state_of(h, v) == reg::kResetting, ctx_name(v) + " left RESETTING while the read was held");
  h.memory.hold[v] = false;
  h.wait_state(v, reg::kDisabled, 20000);
  wait_stop(h, v, aborts, clears, "the reset");
  h.est.restart(v);
  h.regs.write(base + reg::kEvent, reg::kEvtAll);

  // FAULTED by a producer index past the ring
  h.est.hold[v] = true;
  h.regs.write(base + reg::kRingProd, uint32_t(h.est.ring_entries(v) + 1));
  h.chan.expect_credits(v);
  h.regs.write(base + reg::kCtxCmd, reg::kCmdEnable);
  h.wait_state(v, reg::kFaulted, 5000);
  grant(2, "FAULTED");
  h.reset_ctx(v, false);

  clear_stats(h, v);
  h.enable(v);
  grant(0, "RUNNING");
  h.send(v, 40, random_channel(h));
  h.env.wait_until([&] { return h.dec.beats[v] >= total; }, 20000, "the granted beats");
  settle(h, 3000);
  h.info("credits: " + std::to_string(h.dec.beats[v]) + " beats left on " + std::to_string(total) + " credits");
  d.check(h.dec.beats[v] == total, ctx_name(v) + ": " + std::to_string(h.dec.beats[v]) + " LLR beats left on " +
                                       std::to_string(total) + " credits granted");

  h.dec.withhold[v] = false;
  h.send(v, 20, random_channel(h));
  h.finish_clean({v});
  d.finish();
}

// ---------------------------------------------------------------------------
// Vectors dropped for lack of credit: the TLAST of a dropped vector ends the
// block and its TUSER[0] is not checked, and a dropped vector inside a block
// leaves it short (LEN_ERR). A vector split by a reset or a drain is one
// drop and keeps its credit. Drops and protocol errors count in RUNNING,
// DRAINING and FAULTED. SMP_CEIL 0 keeps the context to its 64 credits.

void test_rules_drops(Harness &h) {
  const int v = 1;
  h.dec.withhold[v] = true;
  h.start();
  Deviations d{h, {}};
  const uint32_t base = reg::ctx(v, 0);
  CtxSetup s = setup_of(make_mode(4, 2, 0, 4, h.env.uniform(8, 40), 127));
  s.smp_ceil = 0;
  h.est.hold[v] = true;
  h.chan.hold[v] = true;
  h.setup(v, s);
  h.env.wait_until([&] { return h.chan.credits(v) == 64; }, 5000, "the reserve");

  auto wait_beats = [&](long beats, const std::string &what) {
    h.env.wait_until([&] { return h.chan.beats_sent >= beats && !h.chan.busy(); }, 20000, what);
    h.env.run(50);
  };

  // A block of 64 left open, then two dropped vectors: TUSER[0] set, then TLAST
  Block &a = h.send(v, 64, random_channel(h));
  h.chan.discard(v);
  for (int i = 0; i < 64; i++) h.chan.push(vector_of(a, i, i == 0, false));
  h.chan.hold[v] = false;
  h.env.wait_until([&] { return h.chan.sent[v] >= 64 && !h.chan.busy(); }, 20000, "the open block");
  h.env.run(50);
  d.check(h.chan.credit_total[v] == 64, ctx_name(v) + " SMP_CEIL 0: " + std::to_string(h.chan.credit_total[v]) +
                                            " credits granted, expected 64");
  long beats = h.chan.beats_sent;
  h.chan.force(vector_of(a, 5, true, false));
  h.chan.force(vector_of(a, 6, false, true));
  wait_beats(beats + 4, "the two dropped vectors");
  d.expect(base + reg::kStatDrop, 2, ctx_name(v) + " STAT_DROP after two vectors without credit while RUNNING");
  d.expect(base + reg::kStatProto, 0, ctx_name(v) + " STAT_PROTO after a dropped vector with TUSER[0] inside a block");
  // Both blocks are detected with the sink holding no credit, so that a fault
  // shows in the registers before any LLR beat is compared
  h.send(v, 20, random_channel(h));
  h.est.hold[v] = false;
  const long start = h.env.cycle();
  uint32_t state = 0, vectors = 0;
  while (h.env.cycle() - start < 20000) {
    state = state_of(h, v);
    vectors = read_ctx(h, v, reg::kStatVec);
    if (state != reg::kRunning || vectors >= 84) break;
    h.env.progress();
    h.env.run(50);
  }
  h.env.run(200);
  const std::string who = ctx_name(v) + " after a block of 64 ended by a dropped TLAST and a block of 20: ";
  d.expect(base + reg::kStatProto, 0, who + "STAT_PROTO, with the next block's TUSER[0] set");
  d.expect(base + reg::kStatDrop, 2, who + "STAT_DROP");
  d.expect(base + reg::kFault, 0, who + "FAULT");
  d.expect(base + reg::kCtxState, reg::kRunning, who + "CTX_STATE");
  if (state_of(h, v) == reg::kRunning) {
    d.expect(base + reg::kStatVec, 84, who + "STAT_VEC");
    h.dec.withhold[v] = false;
    h.wait_done(200000);
    // STAT_BLK counts a block from the third cycle after its TLAST beat
    h.env.run(3);
    d.expect(base + reg::kStatBlk, 2, who + "STAT_BLK");
  } else {
    h.info("drops: " + ctx_name(v) + " left RUNNING with STAT_VEC " + std::to_string(vectors) + ", FAULT " +
           hex(read_ctx(h, v, reg::kFault)) + "; its blocks are given up");
    h.dec.withhold[v] = false;
    h.reset_ctx(v, true);
    h.enable(v);
  }

  // Credits come back by whole pages, so an idle context can hold up to 15
  // fewer than its reserve. A reset gives the next section the whole reserve.
  h.env.wait_until([&] { return h.chan.credits(v) >= 64 - 15; }, 20000, "the reserve but one page credited back");
  h.reset_ctx(v, true);
  h.enable(v);
  h.env.wait_until([&] { return h.chan.credits(v) == 64; }, 5000, "the reserve");

  // A block of 3 whose middle vector is dropped ends short
  clear_stats(h, v);
  h.est.hold[v] = true;
  h.chan.hold[v] = true;
  Block &p = h.send(v, 63, random_channel(h));
  Block &c = h.send(v, 3, random_channel(h));
  h.chan.discard(v);
  for (int i = 0; i < 63; i++) h.chan.push(vector_of(p, i, i == 0, i == 62));
  h.chan.push(vector_of(c, 0, true, false));
  const long sent = h.chan.sent[v];
  h.chan.hold[v] = false;
  h.env.wait_until([&] { return h.chan.sent[v] >= sent + 64 && !h.chan.busy(); }, 20000, "the full block and one more");
  beats = h.chan.beats_sent;
  h.chan.force(vector_of(c, 1, false, false));
  wait_beats(beats + 2, "the dropped middle vector");
  d.expect(base + reg::kStatDrop, 1, ctx_name(v) + " STAT_DROP after the middle vector");
  const long done = h.sb.blocks_done[v];
  h.est.hold[v] = false;
  h.env.wait_until([&] { return h.sb.blocks_done[v] > done; }, 100000, "the full block ahead of the short one");
  h.sb.allow_drop(v);
  h.chan.push(vector_of(c, 2, false, true));
  h.wait_state(v, reg::kFaulted, 20000);
  d.expect(base + reg::kFault, reg::kFaultLen, ctx_name(v) + " FAULT after a block of 3 that lost its middle vector");
  d.check((read_ctx(h, v, reg::kEvent) & reg::kEvtFault) != 0, ctx_name(v) + " EVENT.FAULT not set by the short block");
  h.reset_ctx(v, true);
  clear_stats(h, v);
  h.est.hold[v] = true;
  h.enable(v);

  // A vector split by a reset, then by a drain
  for (uint32_t cmd : {reg::kCmdReset, reg::kCmdDrain}) {
    const std::string what = cmd == reg::kCmdReset ? "reset" : "drain";
    h.env.wait_until([&] { return h.chan.credits(v) == 64; }, 5000, "the reserve");
    const long total = h.chan.credit_total[v];
    beats = h.chan.beats_sent;
    h.chan.partial(v);
    h.env.wait_until([&] { return h.chan.beats_sent > beats; }, 2000, "the first beat");
    h.env.run(20);
    const uint32_t drops = h.regs.read(base + reg::kStatDrop);
    const uint32_t protos = h.regs.read(base + reg::kStatProto);
    const uint32_t vectors = h.regs.read(base + reg::kStatVec);
    const long aborts = h.dec.aborts[v], clears = h.chan.clears(v);
    h.dec.aborts_expected[v]++;
    h.regs.write(base + reg::kCtxCmd, cmd);
    h.wait_state(v, reg::kDisabled, 20000);
    wait_stop(h, v, aborts, clears, "the " + what);
    h.env.run(100);
    beats = h.chan.beats_sent;
    h.chan.force_beat(v, 0, false);
    wait_beats(beats + 1, "the second beat");
    const std::string who = ctx_name(v) + " vector split by a " + what + ": ";
    d.expect(base + reg::kStatDrop, drops + 1, who + "STAT_DROP");
    d.expect(base + reg::kStatProto, protos, who + "STAT_PROTO");
    d.expect(base + reg::kStatVec, vectors, who + "STAT_VEC");
    h.regs.write(base + reg::kEvent, reg::kEvtAll);
    h.est.restart(v);
    h.enable(v);
    settle(h, 2000);
    d.check(h.chan.credit_total[v] - total == 64, who + std::to_string(h.chan.credit_total[v] - total) +
                                                      " credits granted from the split to 2,000 cycles after ENABLE, "
                                                      "expected the reserve of 64 alone");
  }

  // DRAINING with no credit, held open by the descriptor read of a block that is never processed
  clear_stats(h, v);
  Block &x = h.send(v, 64, random_channel(h));
  h.env.wait_until([&] { return h.chan.queued(v) == 0 && !h.chan.busy(); }, 20000, "the block that spends the credit");
  h.sb.allow_drop(v);
  h.memory.hold[v] = true;
  h.est.hold[v] = false;
  h.env.wait_until([&] { return h.memory.outstanding(v) > 0; }, 20000, "the held descriptor read");
  long aborts = h.dec.aborts[v], clears = h.chan.clears(v);
  h.dec.aborts_expected[v]++;
  h.regs.write(base + reg::kCtxCmd, reg::kCmdDrain);
  d.check(state_of(h, v) == reg::kDraining, ctx_name(v) + " not DRAINING with a descriptor read held");
  beats = h.chan.beats_sent;
  h.chan.force(vector_of(x, 0, true, true));
  h.chan.force_beat(v, 0, false);
  wait_beats(beats + 3, "the stray beats while DRAINING");
  d.expect(base + reg::kStatDrop, 1, ctx_name(v) + " STAT_DROP after a vector without credit while DRAINING");
  d.expect(base + reg::kStatProto, 1, ctx_name(v) + " STAT_PROTO after an orphan second beat while DRAINING");
  d.check(state_of(h, v) == reg::kDraining, ctx_name(v) + " left DRAINING with the read held");
  h.memory.hold[v] = false;
  h.wait_state(v, reg::kDisabled, 20000);
  wait_stop(h, v, aborts, clears, "the drain");
  h.sb.flush(v, "drain before the descriptor was checked");
  h.chan.discard(v);
  h.est.restart(v);
  d.expect(base + reg::kStatVec, 0, ctx_name(v) + " STAT_VEC after a drain that processed nothing");
  h.regs.write(base + reg::kEvent, reg::kEvtAll);

  // FAULTED
  h.est.hold[v] = true;
  h.regs.write(base + reg::kRingProd, uint32_t(h.est.ring_entries(v) + 1));
  h.chan.expect_credits(v);
  h.regs.write(base + reg::kCtxCmd, reg::kCmdEnable);
  h.wait_state(v, reg::kFaulted, 5000);
  SampleVector probe;
  probe.ctx = v;
  probe.first = probe.last = true;
  beats = h.chan.beats_sent;
  h.chan.force(probe);
  h.chan.force_beat(v, 0, false);
  wait_beats(beats + 3, "the stray beats while FAULTED");
  d.expect(base + reg::kStatDrop, 2, ctx_name(v) + " STAT_DROP after a vector while FAULTED");
  d.expect(base + reg::kStatProto, 2, ctx_name(v) + " STAT_PROTO after an orphan second beat while FAULTED");
  h.reset_ctx(v, true);

  clear_stats(h, v);
  h.enable(v);
  for (int k = 0; k < 3; k++) h.send(v, h.env.uniform(10, 40), random_channel(h));
  h.finish_clean({v});
  d.finish();
}

// ---------------------------------------------------------------------------
// Descriptor reads in flight at a DRAIN are checked in ring order while
// DRAINING, and a bad one faults the context without the drain's clear, abort
// or DRAIN_DONE. A context holds at most two descriptors whose QR job has not
// started, and a RESET that meets a drain after its clear or abort and before
// DISABLED makes a full reset.

void test_rules_drain(Harness &h) {
  h.start();
  Deviations d{h, {}};
  const int v = 1;
  const uint32_t base = reg::ctx(v, 0);
  h.est.straddle_p = 0;
  const Mode m = random_mode(h);
  h.setup(v, setup_of(m));
  auto log = watch_reads(h);
  h.send(v, h.env.uniform(10, 30), random_channel(h));
  h.wait_done(100000);

  auto held = std::make_shared<std::vector<uint64_t>>();
  h.memory.held = [held](int, uint64_t addr) {
    return std::find(held->begin(), held->end(), addr) != held->end();
  };
  auto release = [held](uint64_t addr) { held->erase(std::remove(held->begin(), held->end(), addr), held->end()); };

  // A commit bound to descriptor P, then P good and P+1 with a reserved bit set
  const int prod = h.est.prod(v);
  Mode x = make_mode(4, 2, 1, 4, 21, 77);
  if (h.cfg_word(x) == h.cfg_word(m)) x.llr_scale = 22;
  d.check(h.commit(v, x) == 0, ctx_name(v) + " commit refused while RUNNING with nothing outstanding");
  d.expect(base + reg::kCfgStatus, 1 | uint32_t(prod) << 16, ctx_name(v) + " CFG_STATUS after the commit");
  const uint64_t slot_p = slot_addr(h, v, prod), slot_q = slot_addr(h, v, prod + 1);
  held->assign({slot_p, slot_q});
  std::vector<uint8_t> raw = descriptor_bytes(blank_channel(h, v), 12);
  raw[5] |= 1;
  h.est.post(v, blank_channel(h, v), 12);
  h.est.post(v, blank_channel(h, v), 12, raw);
  h.env.wait_until([&] { return h.memory.outstanding(v) == 2; }, 5000, "both descriptor reads before the drain");
  // The abort of a drain that completes is allowed for, so that a drain
  // that skips the check is reported here and not by the sink
  long aborts = h.dec.aborts[v], clears = h.chan.clears(v);
  h.dec.aborts_expected[v]++;
  const long drain_at = h.env.cycle();
  h.regs.write(base + reg::kCtxCmd, reg::kCmdDrain);
  d.check(state_of(h, v) == reg::kDraining, ctx_name(v) + " not DRAINING with two descriptor reads held");

  release(slot_q);
  h.env.run(300);
  d.check(state_of(h, v) == reg::kDraining,
          ctx_name(v) + " left DRAINING on the bad descriptor P+1 while P was still held");
  d.expect(base + reg::kRingCons, uint32_t(prod), ctx_name(v) + " RING_CONS with only P+1 returned");
  release(slot_p);
  const long released_at = h.env.cycle();
  uint32_t state = reg::kDraining;
  while (state == reg::kDraining && h.env.cycle() - released_at < 5000) {
    h.env.run(16);
    state = state_of(h, v);
  }
  std::string who = ctx_name(v) + " after P and the bad P+1 were checked while DRAINING: ";
  d.check(state == reg::kFaulted, who + "CTX_STATE " + std::to_string(state) + ", expected FAULTED by DESC_ERR");
  if (state == reg::kFaulted) {
    d.expect(base + reg::kFault, reg::kFaultDesc, who + "FAULT");
    d.expect(base + reg::kRingCons, uint32_t(prod + 1), who + "RING_CONS");
    d.expect(base + reg::kCfgStatus, 0, who + "CFG_STATUS");
    h.env.run(200);
    check_faulted_drain(h, d, v, aborts, clears, who);
    h.dec.aborts_expected[v] -= 1 - int(h.dec.aborts[v] - aborts);
  } else if (state == reg::kDisabled) {
    wait_stop(h, v, aborts, clears, "the drain");
    h.info("drain: " + ctx_name(v) + " drain completed with EVENT " + hex(read_ctx(h, v, reg::kEvent)) + " and FAULT " +
           hex(read_ctx(h, v, reg::kFault)));
    h.est.restart(v);
  }
  d.expect(base + reg::kCfgActive, h.cfg_word(x), who + "CFG_ACTIVE, the commit bound to P");
  d.expect(base + reg::kCfgActClamp, uint32_t(x.clamp), who + "CFG_ACT_CLMP, the commit bound to P");
  h.env.run(500);
  d.check(channel_reads(*log, v, drain_at) == 0, who + std::to_string(channel_reads(*log, v, drain_at)) +
                                                     " channel block reads since the DRAIN");
  h.reset_ctx(v, false);

  // The same in ring order, P good and then P+1 bad
  h.enable(v);
  held->assign({slot_addr(h, v, 0), slot_addr(h, v, 1)});
  raw = descriptor_bytes(blank_channel(h, v), 12);
  raw[12] |= 0x80;
  h.est.post(v, blank_channel(h, v), 12);
  h.est.post(v, blank_channel(h, v), 12, raw);
  h.env.wait_until([&] { return h.memory.outstanding(v) == 2; }, 5000, "both descriptor reads before the drain");
  aborts = h.dec.aborts[v];
  clears = h.chan.clears(v);
  h.dec.aborts_expected[v]++;
  h.regs.write(base + reg::kCtxCmd, reg::kCmdDrain);
  release(slot_addr(h, v, 0));
  h.env.run(300);
  who = ctx_name(v) + " with descriptor 0 checked while DRAINING and the bad 1 held: ";
  d.check(state_of(h, v) == reg::kDraining, who + "not DRAINING");
  d.expect(base + reg::kRingCons, 1, who + "RING_CONS");
  release(slot_addr(h, v, 1));
  const long second_at = h.env.cycle();
  state = reg::kDraining;
  while (state == reg::kDraining && h.env.cycle() - second_at < 5000) {
    h.env.run(16);
    state = state_of(h, v);
  }
  who = ctx_name(v) + " after the bad descriptor 1 was checked while DRAINING: ";
  d.check(state == reg::kFaulted, who + "CTX_STATE " + std::to_string(state) + ", expected FAULTED by DESC_ERR");
  if (state == reg::kFaulted) {
    d.expect(base + reg::kFault, reg::kFaultDesc, who + "FAULT");
    d.expect(base + reg::kRingCons, 1, who + "RING_CONS");
  }
  if (state != reg::kDisabled) {
    h.env.run(200);
    check_faulted_drain(h, d, v, aborts, clears, who);
    h.dec.aborts_expected[v] -= 1 - int(h.dec.aborts[v] - aborts);
    h.reset_ctx(v, false);
  } else {
    wait_stop(h, v, aborts, clears, "the drain");
    h.est.restart(v);
  }
  h.regs.write(base + reg::kEvent, reg::kEvtAll);

  // Two good descriptors in flight: RING_CONS moves past the first while the
  // second keeps the drain open, and the drain ends without a fetch
  h.enable(v);
  held->assign({slot_addr(h, v, 0), slot_addr(h, v, 1)});
  h.est.post(v, blank_channel(h, v), 12);
  h.est.post(v, blank_channel(h, v), 12);
  h.env.wait_until([&] { return h.memory.outstanding(v) == 2; }, 5000, "both descriptor reads before the drain");
  aborts = h.dec.aborts[v];
  clears = h.chan.clears(v);
  h.dec.aborts_expected[v]++;
  const long drain2_at = h.env.cycle();
  h.regs.write(base + reg::kCtxCmd, reg::kCmdDrain);
  release(slot_addr(h, v, 0));
  h.env.run(300);
  who = ctx_name(v) + " with descriptor 0 checked while DRAINING and 1 held: ";
  d.check(state_of(h, v) == reg::kDraining, who + "not DRAINING");
  d.expect(base + reg::kRingCons, 1, who + "RING_CONS");
  release(slot_addr(h, v, 1));
  h.wait_state(v, reg::kDisabled, 20000);
  wait_stop(h, v, aborts, clears, "the drain with descriptors in flight");
  h.env.run(50);
  d.expect(base + reg::kEvent, reg::kEvtDrainDone, ctx_name(v) + " EVENT after the drain with descriptors in flight");
  d.expect(base + reg::kFault, 0, ctx_name(v) + " FAULT after the drain with descriptors in flight");
  d.check(channel_reads(*log, v, drain2_at) == 0, ctx_name(v) + " " +
                                                      std::to_string(channel_reads(*log, v, drain2_at)) +
                                                      " channel block reads in a drain");
  h.regs.write(base + reg::kEvent, reg::kEvtAll);
  h.est.restart(v);

  // Read-ahead: six descriptors with every channel block read held, then
  // released one block at a time. Each released block lets at most one more
  // descriptor in.
  h.regs.write(base + reg::kAxiLimit, 8);
  h.memory.limit[v] = 8;
  held->clear();
  std::vector<uint64_t> blocks;
  for (int k = 0; k < 6; k++) blocks.push_back(blank_channel(h, v));
  auto open_blocks = std::make_shared<int>(0);
  h.memory.held = [blocks, open_blocks](int, uint64_t addr) {
    if (addr < kChannelWindow) return false;
    for (int k = *open_blocks; k < int(blocks.size()); k++)
      if (addr == blocks[size_t(k)]) return true;
    return false;
  };
  const long enabled_at = h.env.cycle();
  h.enable(v);
  for (uint64_t addr : blocks) h.est.post(v, addr, 16);
  for (int released = 0; released <= 2; released++) {
    *open_blocks = released;
    settle(h, 3000);
    const long read = ring_reads(*log, v, enabled_at);
    const uint32_t cons = h.regs.read(base + reg::kRingCons);
    h.info("read-ahead: " + std::to_string(read) + " descriptors read, RING_CONS " + std::to_string(cons) + ", with " +
           std::to_string(released) + " channel blocks let through");
    d.check(read <= 2 + released && cons <= uint32_t(2 + released),
            ctx_name(v) + " read " + std::to_string(read) + " descriptors (RING_CONS " + std::to_string(cons) +
                ") with " + std::to_string(released) + " QR jobs able to start, at most " +
                std::to_string(2 + released) + " allowed");
  }
  *open_blocks = 6;
  settle(h, 3000);
  h.reset_ctx(v, false);
  h.regs.write(base + reg::kAxiLimit, 2);
  h.memory.limit[v] = 2;
  h.memory.held = nullptr;

  // RESET placed right after the drain's clear or abort, with the state read in the same cycle
  h.regs.jitter = false;
  bool armed = false, fired = false, judged_done = false;
  uint32_t judged = 0;
  h.env.every_cycle([&] {
    if (!armed || fired) return;
    const Ports &p = h.env.ports();
    if ((p.scr_valid && p.scr_clear && int(p.scr_ctx) == v) || (p.lab_valid && int(p.lab_ctx) == v)) {
      fired = true;
      h.regs.post_pair(base + reg::kCtxCmd, reg::kCmdReset, base + reg::kCtxState, [&](uint32_t value) {
        judged = value;
        judged_done = true;
      });
    }
  });
  int hits = 0;
  for (int attempt = 0; attempt < 6 && hits < 2; attempt++) {
    h.enable(v);
    h.send(v, h.env.uniform(10, 30), random_channel(h));
    h.wait_done(100000);
    aborts = h.dec.aborts[v];
    clears = h.chan.clears(v);
    h.dec.aborts_expected[v] += 2;
    fired = judged_done = false;
    armed = true;
    h.regs.write(base + reg::kCtxCmd, reg::kCmdDrain);
    h.env.wait_until([&] { return judged_done; }, 20000, "the RESET placed after the drain's clear or abort");
    armed = false;
    h.wait_state(v, reg::kDisabled, 20000);
    h.env.wait_until([&] { return h.dec.aborts[v] >= aborts + 2 && h.chan.clears(v) >= clears + 2; }, 20000,
                     "a second abort and clear after the RESET");
    h.env.run(100);
    const uint32_t event = h.regs.read(base + reg::kEvent);
    const uint32_t epoch = (h.regs.read(base + reg::kCtxState) >> 8) & 0xF;
    const uint32_t state = judged & 7;
    h.info("drain then reset: RESET judged against state " + std::to_string(state) + ", EVENT " + hex(event));
    if (state == reg::kDraining) {
      hits++;
      const std::string who = ctx_name(v) + " RESET met DRAINING after the drain's clear or abort: ";
      d.check(event == reg::kEvtResetDone, who + "EVENT " + hex(event) + ", expected RESET_DONE alone");
      d.check(epoch == (((judged >> 8) + 1) & 0xF), who + "epoch " + std::to_string(epoch) + ", expected " +
                                                        std::to_string(((judged >> 8) + 1) & 0xF));
      d.check(h.dec.aborts[v] == aborts + 2 && h.chan.clears(v) == clears + 2,
              who + std::to_string(h.dec.aborts[v] - aborts) + " aborts and " +
                  std::to_string(h.chan.clears(v) - clears) + " clears, expected two of each");
    } else if (state != reg::kDisabled) {
      d.check(false, ctx_name(v) + " RESET placed after the drain's clear or abort met state " + std::to_string(state));
    }
    h.regs.write(base + reg::kEvent, reg::kEvtAll);
    h.est.restart(v);
  }
  d.check(hits > 0, ctx_name(v) + " no RESET reached the context between the drain's clear or abort and DISABLED");
  h.regs.jitter = true;

  clear_stats(h, v);
  h.enable(v);
  h.send(v, h.env.uniform(10, 30), random_channel(h));
  h.finish_clean({v});
  d.finish();
}

// ---------------------------------------------------------------------------
// RESET in the cycle a fault is raised, and work that a reset discards.
//
// The victim has two descriptor reads in memory. The first answers SLVERR
// when let go and the second stays held, so a reset stays RESETTING while we
// read FAULT and EVENT. With EVENT_EN set to FAULT alone, o_irq first rises in
// the cycle S in which EVENT.FAULT shows, CTX_STATE shows FAULTED from S-1 and
// the fault is raised in S-2. Round 0 measures S from the error beat. A RESET
// performed in S-2 meets the fault and wins, so FAULT stays 0. One performed
// in S-1 finds FAULTED and keeps AXI_ERR until DISABLED, which shows that the
// rounds tell the two apart.

void test_rules_reset(Harness &h) {
  h.start();
  h.regs.jitter = false;
  Deviations d{h, {}};
  const int v = 1;
  const uint32_t base = reg::ctx(v, 0);
  CtxSetup s = setup_of(make_mode(4, 2, 0, 4));
  s.event_en = reg::kEvtFault;
  s.ring_log2 = 2;
  h.est.straddle_p = 0;
  h.setup(v, s);
  h.memory.latency_min = h.memory.latency_max = 2;
  h.memory.inject_error(h.est.ring_base(v), 16, 2);
  const uint64_t second = h.est.ring_base(v) + 16;
  bool hold_second = false;
  h.memory.held = [&](int c, uint64_t addr) { return hold_second && c == v && addr == second; };

  bool armed = false, accepted = false;
  long release = -1, err = -1, rise = -1, write_at = -1, beat_at = -1;
  h.env.every_cycle([&] {
    if (!armed) return;
    const Ports &p = h.env.ports();
    const long rel = h.env.cycle() - release;
    if (rel == -1) h.memory.hold[v] = false;
    if (write_at >= 0 && rel == write_at - 2) h.regs.post_write(base + reg::kCtxCmd, reg::kCmdReset);
    if (write_at >= 0 && rel == write_at - 1) accepted = p.s_awvalid && p.s_awready && p.s_wvalid && p.s_wready;
    if (err < 0 && p.m_rvalid && p.m_rready && p.m_rresp >= 2) err = rel;
    if (err >= 0 && rise < 0 && p.irq) rise = rel;
  });

  auto round = [&](long write) {
    hold_second = true;
    h.memory.hold[v] = true;
    h.est.post(v, blank_channel(h, v), 4);
    h.est.post(v, blank_channel(h, v), 4);
    h.env.wait_until([&] { return h.memory.outstanding(v) == 2; }, 5000, "both descriptor reads");
    h.regs.wait_idle();
    h.env.run(20);
    err = rise = -1;
    accepted = false;
    write_at = write;
    release = h.env.cycle() + 20;
    armed = true;
    h.env.wait_until([&] { return err >= 0; }, 1000, "the error beat");
    h.env.run(40);
    armed = false;
    if (beat_at >= 0 && err != beat_at)
      h.env.fail("the error beat came " + std::to_string(err) + " cycles after the release, " +
                 std::to_string(beat_at) + " in round 0");
  };
  auto finish_round = [&] {
    hold_second = false;
    h.env.wait_until([&] { return h.memory.outstanding(v) == 0; }, 5000, "the held read");
  };

  round(-1);
  if (rise < 0) h.env.fail(ctx_name(v) + ": o_irq did not rise within 40 cycles of the error beat");
  beat_at = err;
  const long lead = rise - err;
  h.info("reset race: o_irq rose " + std::to_string(lead) + " cycles after the SLVERR beat");
  d.expect(base + reg::kFault, reg::kFaultAxi, ctx_name(v) + " FAULT after the error beat");
  finish_round();
  restart_ctx(h, v);

  for (long offset : {-2L, -1L}) {
    const long aborts = h.dec.aborts[v], clears = h.chan.clears(v);
    h.dec.aborts_expected[v]++;
    round(beat_at + lead + offset);
    const std::string who = ctx_name(v) + " RESET performed at S" + std::to_string(offset) + ": ";
    if (!accepted) h.env.fail(who + "the write was not accepted in its planned cycle");
    const uint32_t state = state_of(h, v);
    const uint32_t fault = h.regs.read(base + reg::kFault);
    const uint32_t event = h.regs.read(base + reg::kEvent);
    h.info("reset race: " + who + "CTX_STATE " + std::to_string(state) + ", FAULT " + hex(fault) + ", EVENT " +
           hex(event) + ", o_irq rose at " + std::to_string(rise < 0 ? -1 : rise - err));
    d.check(state == reg::kResetting, who + "CTX_STATE " + std::to_string(state) + " with a read held, expected RESETTING");
    if (offset == -2) {
      d.check(fault == 0, who + "FAULT " + hex(fault) + " while RESETTING, expected 0 as the reset wins");
      d.check((event & reg::kEvtFault) == 0, who + "EVENT.FAULT set");
      d.check(rise < 0, who + "o_irq rose with EVENT_EN set to FAULT alone");
    } else {
      d.check(fault == reg::kFaultAxi, who + "FAULT " + hex(fault) + " while RESETTING, expected AXI_ERR kept");
      d.check((event & reg::kEvtFault) != 0, who + "EVENT.FAULT clear after FAULTED was shown");
    }
    finish_round();
    h.wait_state(v, reg::kDisabled, 20000);
    wait_stop(h, v, aborts, clears, "the reset near the fault");
    h.env.run(20);
    d.expect(base + reg::kFault, 0, who + "FAULT once DISABLED");
    const uint32_t done = h.regs.read(base + reg::kEvent);
    d.check((done & reg::kEvtResetDone) != 0, who + "EVENT.RESET_DONE clear once DISABLED");
    if (offset == -2) d.check((done & reg::kEvtFault) == 0, who + "EVENT.FAULT set once DISABLED");
    h.regs.write(base + reg::kEvent, reg::kEvtAll);
    h.est.restart(v);
    h.memory.error_cycle[v] = -1;
    clear_stats(h, v);
    h.enable(v);
  }
  armed = false;
  h.memory.held = nullptr;
  h.memory.clear_errors();
  h.memory.latency_min = 4;
  h.memory.latency_max = 24;
  h.regs.write(base + reg::kEventEn, 0x1F);

  // A QR job in flight at the RESET: a job takes far more than the three
  // cycles from its channel block's last beat to the reset's write, so STAT_QR
  // keeps the value read with the write.
  h.reset_ctx(v, false);
  const Mode big = make_mode(h.build.nr_max, h.build.nt_max, 2, h.build.k_max, 16, 127);
  d.check(h.commit(v, big) == 0, ctx_name(v) + " commit of the largest mode refused while DISABLED");
  clear_stats(h, v);
  h.enable(v);
  h.send(v, 20, random_channel(h));
  h.wait_done(100000);

  uint32_t paired = 0;
  bool paired_done = false;
  bool arm_qr = false;
  h.memory.on_read_done = [&](int c, uint64_t addr, uint64_t, long) {
    if (!arm_qr || c != v || addr < kChannelWindow) return;
    arm_qr = false;
    h.regs.post_pair(base + reg::kCtxCmd, reg::kCmdReset, base + reg::kStatQr, [&](uint32_t value) {
      paired = value;
      paired_done = true;
    });
  };
  h.chan.hold[v] = true;
  long aborts = h.dec.aborts[v], clears = h.chan.clears(v);
  h.dec.aborts_expected[v]++;
  arm_qr = true;
  h.send(v, 20, random_channel(h));
  h.sb.allow_drop(v);
  h.env.wait_until([&] { return paired_done; }, 20000, "the RESET after the channel block read");
  h.chan.discard(v);
  h.est.hold[v] = true;
  h.wait_state(v, reg::kDisabled, 20000);
  wait_stop(h, v, aborts, clears, "the reset with a QR job in flight");
  h.env.run(200);
  d.expect(base + reg::kStatQr, paired, ctx_name(v) + " STAT_QR after a reset with a QR job in flight");
  h.memory.on_read_done = nullptr;
  h.sb.flush(v, "context reset");
  h.est.restart(v);
  h.est.hold[v] = false;
  h.chan.hold[v] = false;
  h.regs.write(base + reg::kEvent, reg::kEvtAll);

  // Vectors in the pipeline at the RESET. One vector can complete in the
  // write's own cycle and count, the rest belong to the new epoch.
  clear_stats(h, v);
  h.enable(v);
  h.send(v, 200, random_channel(h));
  h.sb.allow_drop(v);
  const long start = h.dec.beats[v];
  h.env.wait_until([&] { return h.dec.beats[v] >= start + 20; }, 50000, "LLR beats of the long block");
  paired_done = false;
  aborts = h.dec.aborts[v];
  clears = h.chan.clears(v);
  h.dec.aborts_expected[v]++;
  h.regs.post_pair(base + reg::kCtxCmd, reg::kCmdReset, base + reg::kStatVec, [&](uint32_t value) {
    paired = value;
    paired_done = true;
  });
  h.env.wait_until([&] { return paired_done; }, 2000, "the RESET with vectors in flight");
  h.chan.discard(v);
  h.est.hold[v] = true;
  h.wait_state(v, reg::kDisabled, 50000);
  wait_stop(h, v, aborts, clears, "the reset with vectors in flight");
  h.env.run(200);
  const uint32_t counted = h.regs.read(base + reg::kStatVec);
  h.info("reset discard: STAT_VEC " + std::to_string(paired) + " with the RESET write, " + std::to_string(counted) +
         " after the reset");
  d.check(counted >= paired && counted <= paired + 1,
          ctx_name(v) + " STAT_VEC " + std::to_string(counted) + " after a reset with vectors in flight, " +
              std::to_string(paired) + " read with the RESET write");
  h.sb.flush(v, "context reset");
  h.est.restart(v);
  h.est.hold[v] = false;
  h.regs.write(base + reg::kEvent, reg::kEvtAll);

  h.regs.jitter = true;
  clear_stats(h, v);
  h.enable(v);
  h.send(v, 20, random_channel(h));
  h.finish_clean({v});
  d.finish();
}

// ---------------------------------------------------------------------------
// A block whose every vector is dropped for lack of credit has length 0 and
// faults its context with LEN_ERR, but only once the groups ahead of it have
// been issued and its channel is ready. Block A (64 vectors) spends the whole
// reserve with SMP_CEIL 0, so that every vector of the next block B is
// dropped. In the first round B's channel block read is held until A has
// left, and in the second A's groups wait for egress space behind a sink
// that withholds its credits, while B's channel is read. The other contexts
// run throughout, every LLR checked.

void test_rules_dropped_block(Harness &h) {
  const int v = 1;
  // A small LLR window from the start, so that the credits left over from
  // round 1 cannot free a page of round 2's egress space
  h.dec.window[v] = 8;
  h.start();
  Deviations d{h, {}};
  const uint32_t base = reg::ctx(v, 0);
  std::vector<int> others;
  for (int c = 0; c < h.num_ctx; c++)
    if (c != v) {
      h.setup(c, setup_of(random_mode(h)));
      others.push_back(c);
    }
  auto keep_busy = [&] {
    for (int c : others)
      if (h.chan.queued(c) < 100) h.send(c, h.env.uniform(20, 80), random_channel(h));
  };

  auto log = watch_reads(h);
  long issued = 0;
  latency_log().on_issue = [&](int c, bool) {
    if (c == v) issued++;
  };

  // A stored with the last credit, then B dropped whole while no descriptor
  // of the context is posted, so no page comes back in between
  auto store_then_drop = [&](int len_b, const std::string &round) {
    h.est.hold[v] = true;
    h.send(v, 64, random_channel(h));
    h.env.wait_until([&] { return h.chan.queued(v) == 0 && !h.chan.busy(); }, 20000, "block A, " + round);
    h.env.run(50);
    d.check(h.chan.credits(v) == 0, ctx_name(v) + " " + round + ": " + std::to_string(h.chan.credits(v)) +
                                        " sample credits after block A, expected none");
    const uint64_t channel_b = blank_channel(h, v);
    h.est.post(v, channel_b, len_b);
    const long beats = h.chan.beats_sent;
    for (int i = 0; i < len_b; i++) {
      SampleVector sv;
      sv.ctx = v;
      sv.block = -1;
      sv.index = i;
      sv.first = i == 0;
      sv.last = i == len_b - 1;
      for (uint32_t &f : sv.feeds) f = uint32_t(h.env.rng()());
      h.chan.force(sv);
    }
    h.env.wait_until([&] { return h.chan.beats_sent >= beats + 2 * len_b && !h.chan.busy(); }, 20000,
                     "block B, " + round);
    h.env.run(50);
    const std::string who = ctx_name(v) + " " + round + ", block B of " + std::to_string(len_b) + " dropped: ";
    d.expect(base + reg::kStatDrop, uint32_t(len_b), who + "STAT_DROP");
    d.expect(base + reg::kStatProto, 0, who + "STAT_PROTO");
    return channel_b;
  };

  auto wait_fault = [&](long limit) {
    const long from = h.env.cycle();
    uint32_t state = reg::kRunning;
    while (state == reg::kRunning && h.env.cycle() - from < limit) {
      h.env.progress();
      h.env.run(16);
      state = state_of(h, v);
    }
    return state;
  };

  // Round 1: B's channel held until A has left
  CtxSetup s = setup_of(random_mode(h));
  s.smp_ceil = 0;
  h.est.hold[v] = true;
  h.setup(v, s);
  h.env.wait_until([&] { return h.chan.credits(v) == 64; }, 5000, "the reserve");
  keep_busy();
  const int len_1 = h.env.uniform(1, 40);
  const uint64_t channel_1 = store_then_drop(len_1, "round 1");
  h.memory.held = [&](int, uint64_t addr) { return addr == channel_1; };
  h.est.hold[v] = false;
  h.env.wait_until([&] { return h.sb.blocks_done[v] >= 1; }, 100000, "block A, round 1");
  h.env.wait_until([&] { return h.memory.outstanding(v) > 0; }, 20000, "the held channel read of block B");
  keep_busy();
  settle(h, 2000);
  std::string who = ctx_name(v) + " round 1, block A done and B's channel read held: ";
  d.expect(base + reg::kCtxState, reg::kRunning | (read_ctx(h, v, reg::kCtxState) & 0xF00), who + "CTX_STATE");
  d.expect(base + reg::kFault, 0, who + "FAULT");
  d.expect(base + reg::kStatVec, 64, who + "STAT_VEC");
  h.memory.held = nullptr;
  const long released_1 = h.env.cycle();
  uint32_t state = wait_fault(20000);
  who = ctx_name(v) + " round 1, after B's channel read was let go: ";
  d.check(state == reg::kFaulted, who + "CTX_STATE " + std::to_string(state) + ", expected FAULTED by LEN_ERR");
  h.info("dropped block: round 1, " + ctx_name(v) + " left RUNNING " + std::to_string(h.env.cycle() - released_1) +
         " cycles after B's channel read was let go, in state " + std::to_string(state));
  d.expect(base + reg::kFault, reg::kFaultLen, who + "FAULT");
  d.check((read_ctx(h, v, reg::kEvent) & reg::kEvtFault) != 0, who + "EVENT.FAULT clear");
  d.expect(base + reg::kStatVec, 64, who + "STAT_VEC");
  d.expect(base + reg::kStatBlk, 1, who + "STAT_BLK");
  d.expect(base + reg::kStatDrop, uint32_t(len_1), who + "STAT_DROP");
  h.reset_ctx(v, false);
  clear_stats(h, v);

  // Round 2: A's groups wait for egress space while B's channel is read
  const Mode heavy = make_mode(h.build.nr_max, std::min(8, h.build.nt_max), 2, 4);
  const int reserve = min_reserve(heavy);
  h.regs.write(base + reg::kEgrRsv, uint32_t(reserve));
  h.expect_reg(base + reg::kEgrRsv, uint32_t(reserve), ctx_name(v) + " EGR_RSV, the minimum and no shared pages");
  const long fit = vectors_that_fit(heavy, {64}, 16 * reserve);
  h.dec.withhold[v] = true;
  s = setup_of(heavy);
  s.smp_ceil = 0;
  h.est.hold[v] = true;
  h.setup(v, s);
  h.env.wait_until([&] { return h.chan.credits(v) == 64; }, 5000, "the reserve");
  keep_busy();
  const int len_2 = h.env.uniform(1, 40);
  const long issued_before = issued;
  const long beats_before = h.dec.beats[v];
  const uint64_t channel_2 = store_then_drop(len_2, "round 2");
  h.est.hold[v] = false;
  h.env.wait_until([&] {
    for (const ReadLog::Read &r : log->reads)
      if (r.addr == channel_2 && r.last >= 0) return true;
    return false;
  }, 20000, "the channel read of block B");
  keep_busy();
  settle(h, 3000);
  who = ctx_name(v) + " round 2, B's channel read and " + std::to_string(issued - issued_before) +
        " of A's 64 vectors issued: ";
  h.info("dropped block: round 2, " + std::to_string(issued - issued_before) + " of A's 64 vectors issued into " +
         std::to_string(16 * reserve) + " egress words (" + std::to_string(fit) + " fit) with the sink withholding, " +
         std::to_string(h.dec.beats[v] - beats_before) + " LLR beats left");
  expect_stat(h, issued - issued_before < 64, ctx_name(v) + " round 2: A's groups held back by egress space");
  d.expect(base + reg::kCtxState, reg::kRunning | (read_ctx(h, v, reg::kCtxState) & 0xF00), who + "CTX_STATE");
  d.expect(base + reg::kFault, 0, who + "FAULT");
  // Issue stops at once on a fault, so the LLRs of A's last groups may not all leave
  h.sb.allow_drop(v);
  h.dec.withhold[v] = false;
  state = wait_fault(20000);
  settle(h, 1000);
  who = ctx_name(v) + " round 2, after the sink granted credits: ";
  d.check(state == reg::kFaulted, who + "CTX_STATE " + std::to_string(state) + ", expected FAULTED by LEN_ERR");
  d.check(issued - issued_before == 64, who + std::to_string(issued - issued_before) +
                                            " of A's 64 vectors issued before the fault stopped the context");
  d.expect(base + reg::kFault, reg::kFaultLen, who + "FAULT");
  d.check((read_ctx(h, v, reg::kEvent) & reg::kEvtFault) != 0, who + "EVENT.FAULT clear");
  d.expect(base + reg::kStatDrop, uint32_t(len_2), who + "STAT_DROP");
  h.info("dropped block: round 2, " + std::to_string(h.dec.beats[v] - beats_before) + " LLR beats of block A left (" +
         std::to_string(words_of(heavy, 64)) + " egress words for the whole block)");
  h.reset_ctx(v, true);
  latency_log().on_issue = nullptr;

  clear_stats(h, v);
  h.enable(v);
  h.send(v, h.env.uniform(10, 40), random_channel(h));
  std::vector<int> all = others;
  all.push_back(v);
  h.finish_clean(all);
  d.finish();
}

const TestRegistration reg_regs("rules_regs", test_rules_regs);
const TestRegistration reg_ceilings("rules_ceilings", test_rules_ceilings);
const TestRegistration reg_commands("rules_commands", test_rules_commands);
const TestRegistration reg_credits("rules_credits", test_rules_credits);
const TestRegistration reg_drops("rules_drops", test_rules_drops);
const TestRegistration reg_drain("rules_drain", test_rules_drain);
const TestRegistration reg_reset("rules_reset", test_rules_reset);
const TestRegistration reg_dropped_block("rules_dropped_block", test_rules_dropped_block);

}  // namespace
}  // namespace tb
