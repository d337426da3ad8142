// Specified outcomes that the other top-level tests leave open
#include <algorithm>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "tb_estimator.h"
#include "tb_tests.h"

namespace tb {
namespace {

using jmd::Mode;

uint32_t epoch_of(Harness &h, int ctx) { return (read_ctx(h, ctx, reg::kCtxState) >> 8) & 0xF; }

// Outcomes that differ from the specification, failed together at the end
struct Findings {
  Harness &h;
  std::vector<std::string> wrong;

  void check(bool ok, const std::string &what) {
    if (ok) return;
    const std::string text = what + " (cycle " + std::to_string(h.env.cycle()) + ")";
    h.info("deviation: " + text);
    wrong.push_back(text);
  }
  void expect(uint32_t addr, uint32_t want, const std::string &what) {
    const uint32_t seen = h.regs.read(addr);
    check(seen == want, what + " (" + hex(addr) + ") read " + hex(seen) + ", expected " + hex(want));
  }
  void finish() {
    if (!wrong.empty())
      h.env.fail(std::to_string(wrong.size()) + " outcomes differ from the specification (listed above), first: " +
                 wrong.front());
  }
};

// ---------------------------------------------------------------------------
// A broken vector counts one protocol error in the context of its first beat.
//
// Each TDEST mismatch sends a first beat of one context and a second beat
// naming another. A partial first beat followed by another context's vector
// is the other kind of break. Neither may count anything in the context of
// the beat that broke the vector, and that context's vector is kept.

void test_spec_proto_owner(Harness &h) {
  h.start();
  const std::vector<int> ctxs = {0, 1, 2};
  for (int c : ctxs) h.setup(c, setup_of(random_mode(h)));
  for (int k = 0; k < 4; k++)
    for (int c : ctxs) h.send(c, h.env.uniform(20, 40), random_channel(h));

  struct Shot {
    int ctx, other;
  };
  const Shot shots[] = {{0, 1}, {0, 2}, {1, 0}, {0, 1}, {1, 2}, {2, 1}};
  std::vector<long> expected(h.num_ctx, 0);
  for (int c : ctxs) {
    std::vector<long> at;
    for (const Shot &s : shots)
      if (s.ctx == c) at.push_back(h.env.uniform(1, int(h.chan.queued(c)) - 2));
    std::sort(at.begin(), at.end());
    size_t n = 0;
    for (const Shot &s : shots) {
      if (s.ctx != c) continue;
      h.chan.inject(c, Violation::tdest_mismatch, s.other, at[n++]);
      expected[c]++;
    }
  }
  h.wait_done(300000);
  if (h.chan.violations_sent != long(sizeof shots / sizeof shots[0]))
    h.env.fail("only " + std::to_string(h.chan.violations_sent) + " TDEST mismatches were sent");

  // Partial vectors of a held context, each broken by the next context's first beat
  const int partial_ctx = 2;
  for (int round = 0; round < 3; round++) {
    const int next = round % 2;
    h.chan.hold[partial_ctx] = true;
    h.send(next, 20, random_channel(h));
    h.env.wait_until([&] { return h.chan.credits(partial_ctx) > 0 && h.chan.credits(next) > 0; }, 20000,
                     "credit for the partial vector and the vector behind it");
    const long beats = h.chan.beats_sent;
    const long sent_next = h.chan.sent[next];
    h.chan.partial(partial_ctx);
    h.env.wait_until([&] { return h.chan.beats_sent >= beats + 2; }, 20000, "the partial beat and the next one");
    h.chan.hold[partial_ctx] = false;
    expected[partial_ctx]++;
    h.wait_done(100000);
    if (h.chan.sent[next] == sent_next) h.env.fail("no vector of " + ctx_name(next) + " followed the partial beat");
  }

  Findings f{h, {}};
  for (int c : ctxs) {
    const uint32_t base = reg::ctx(c, 0);
    const std::string who = ctx_name(c) + " ";
    f.expect(base + reg::kStatProto, uint32_t(expected[c]), who + "STAT_PROTO, one per vector it started and lost");
    f.expect(base + reg::kStatDrop, 0, who + "STAT_DROP");
    f.expect(base + reg::kStatVec, uint32_t(h.sent_counts[c].vectors), who + "STAT_VEC");
    f.expect(base + reg::kStatBlk, uint32_t(h.sent_counts[c].blocks), who + "STAT_BLK");
  }
  h.info("proto_owner: STAT_PROTO expected " + std::to_string(expected[0]) + ", " + std::to_string(expected[1]) +
         " and " + std::to_string(expected[2]));
  f.finish();

  for (int c : ctxs) {
    clear_stats(h, c);
    h.send(c, 20, random_channel(h));
  }
  h.finish_clean(ctxs);
}

// ---------------------------------------------------------------------------
// CTX_CMD with RESET and another command bit acts as RESET alone, in DISABLED
// and in RUNNING with blocks in flight

void combined_reset(Harness &h, Findings &f, int ctx, uint32_t cmd, bool running) {
  const uint32_t base = reg::ctx(ctx, 0);
  const std::string what = ctx_name(ctx) + " CTX_CMD " + hex(cmd) + (running ? " while RUNNING" : " while DISABLED");
  const uint32_t epoch = epoch_of(h, ctx);
  const long granted = h.chan.credit_total[ctx];
  const long clears = h.chan.clears(ctx);
  const long aborts = h.dec.aborts[ctx];

  h.regs.write(base + reg::kEvent, reg::kEvtAll);
  if (running) {
    h.chan.discard(ctx);
    h.est.hold[ctx] = true;
    h.sb.allow_drop(ctx);
  }
  h.dec.aborts_expected[ctx]++;
  h.regs.write(base + reg::kCtxCmd, cmd);
  h.wait_state(ctx, reg::kDisabled, 100000);
  h.env.wait_until([&] { return h.dec.aborts[ctx] > aborts && h.chan.clears(ctx) > clears; }, 20000,
                   "the LLR abort and sample-credit clear after " + what);
  h.env.run(500);

  f.expect(base + reg::kCtxState, reg::kDisabled | ((epoch + 1) & 0xF) << 8, what + ": CTX_STATE, DISABLED in the next epoch");
  f.expect(base + reg::kEvent, reg::kEvtResetDone, what + ": EVENT, RESET_DONE alone");
  // A running context may be credited freed pages until its clear, and the
  // channelizer fails any grant after the clear, so only the idle one is counted here
  if (!running)
    f.check(h.chan.credit_total[ctx] == granted, what + ": " + std::to_string(h.chan.credit_total[ctx] - granted) +
                                                     " sample credits granted, expected none");
  f.check(h.dec.aborts[ctx] == aborts + 1, what + ": " + std::to_string(h.dec.aborts[ctx] - aborts) + " LLR aborts");
  f.check(h.chan.clears(ctx) == clears + 1, what + ": " + std::to_string(h.chan.clears(ctx) - clears) + " credit clears");
  h.regs.write(base + reg::kEvent, reg::kEvtAll);

  if (running) {
    h.sb.flush(ctx, "context reset");
    h.est.restart(ctx);
    h.est.hold[ctx] = false;
    h.memory.error_cycle[ctx] = -1;
  }
}

void test_spec_cmd_reset_with(Harness &h) {
  h.start();
  const int idle = 2, busy = 1, other = 0;
  h.setup(other, setup_of(random_mode(h)));
  Findings f{h, {}};

  for (uint32_t cmd : {reg::kCmdReset | reg::kCmdEnable, reg::kCmdReset | reg::kCmdDrain,
                       reg::kCmdReset | reg::kCmdEnable | reg::kCmdDrain})
    combined_reset(h, f, idle, cmd, false);

  // Each round puts blocks in flight on the busy context, then stops it mid-block
  const Mode m = random_mode(h);
  CtxSetup s = setup_of(m);
  h.setup(busy, s);
  for (uint32_t cmd : {reg::kCmdReset | reg::kCmdDrain, reg::kCmdReset | reg::kCmdEnable,
                       reg::kCmdReset | reg::kCmdEnable | reg::kCmdDrain}) {
    for (int k = 0; k < 3; k++) {
      h.send(busy, h.env.uniform(30, 60), random_channel(h));
      h.send(other, h.env.uniform(10, 40), random_channel(h));
    }
    const long beats = h.dec.beats[busy];
    h.env.wait_until([&] { return h.dec.beats[busy] >= beats + 4; }, 50000, "beats of the busy context");
    combined_reset(h, f, busy, cmd, true);
    clear_stats(h, busy);
    h.enable(busy);
  }
  f.finish();

  h.send(busy, 25, random_channel(h));
  h.send(other, 25, random_channel(h));
  h.finish_clean({other, busy});
}

// ---------------------------------------------------------------------------
// Mode fields at the limits of the build: NT above NT_MAX with NR large enough,
// K above K_MAX, NR and NT fields at their widest. Each commit is refused with
// CFG_ERR and changes nothing, while DISABLED and while RUNNING.

void test_spec_cfg_limits(Harness &h) {
  h.start();
  const jmd::Build &b = h.build;
  const int c = 0;
  const uint32_t base = reg::ctx(c, 0);
  Findings f{h, {}};

  struct Bad {
    uint32_t word;
    std::string what;
  };
  const uint32_t scale = 16u << 24;
  std::vector<Bad> bad = {
      {uint32_t(b.nr_max) | uint32_t(b.nt_max + 1) << 8 | scale, "NT one above NT_MAX at NR_MAX"},
      {uint32_t(b.nr_max) | 15u << 8 | scale, "NT 15 at NR_MAX"},
      {31u | 2u << 8 | scale, "NR 31"},
      {uint32_t(b.nr_max + 1) | uint32_t(b.nt_max + 1) << 8 | scale, "NR and NT one above their maximums"},
  };
  if (b.k_max < 16) bad.push_back({uint32_t(b.nr_max) | 2u << 8 | 2u << 16 | scale, "K 16 above K_MAX"});
  if (b.k_max < 8) bad.push_back({4u | 2u << 8 | 1u << 16 | scale, "K 8 above K_MAX"});

  auto refuse = [&](const Bad &x, const std::string &state) {
    const uint32_t active = h.regs.read(base + reg::kCfgActive);
    const uint32_t clamp = h.regs.read(base + reg::kCfgActClamp);
    const uint32_t status = h.regs.read(base + reg::kCfgStatus);
    h.regs.write(base + reg::kEvent, reg::kEvtAll);
    h.regs.write(base + reg::kCfg, x.word);
    h.regs.write(base + reg::kCfgClamp, 33);
    h.regs.write(base + reg::kCfgCommit, 1);
    const std::string what = "commit of " + x.what + " (CFG " + hex(x.word) + ") " + state;
    f.expect(base + reg::kEvent, reg::kEvtCfgErr, what + ": EVENT");
    f.expect(base + reg::kCfgActive, active, what + ": CFG_ACTIVE");
    f.expect(base + reg::kCfgActClamp, clamp, what + ": CFG_ACT_CLMP");
    f.expect(base + reg::kCfgStatus, status, what + ": CFG_STATUS");
    h.regs.write(base + reg::kEvent, reg::kEvtAll);
  };

  for (const Bad &x : bad) refuse(x, "while DISABLED");

  // The largest valid mode is taken
  const Mode top = make_mode(b.nr_max, b.nt_max, 2, b.k_max, 20, 90);
  h.regs.write(base + reg::kCfg, h.cfg_word(top));
  h.regs.write(base + reg::kCfgClamp, uint32_t(top.clamp));
  h.regs.write(base + reg::kCfgCommit, 1);
  f.expect(base + reg::kEvent, 0, "commit of the largest mode while DISABLED: EVENT");
  f.expect(base + reg::kCfgActive, h.cfg_word(top), "commit of the largest mode while DISABLED: CFG_ACTIVE");

  // While RUNNING, with traffic in the mode in force before and after
  const Mode m = random_mode(h);
  h.setup(c, setup_of(m));
  h.send(c, 30, random_channel(h));
  h.wait_done(100000);
  for (const Bad &x : bad) refuse(x, "while RUNNING");
  h.send(c, 30, random_channel(h));
  h.send(c, 17, random_channel(h));
  f.finish();
  h.finish_clean({c});
}

// ---------------------------------------------------------------------------
// Every event bit of every context, alone in EVENT_EN and left out of it.
// Every other context keeps EVENT_EN at all ones, so an event raised in the
// wrong context shows in IRQ_STATUS.

void test_spec_event_map(Harness &h) {
  h.start();
  Findings f{h, {}};
  for (int c = 0; c < h.num_ctx; c++) h.regs.write(reg::ctx(c, reg::kEventEn), reg::kEvtAll);

  struct Kind {
    uint32_t bit;
    const char *name;
  };
  const Kind kinds[] = {{reg::kEvtCfgErr, "CFG_ERR"},   {reg::kEvtCfgBusy, "CFG_BUSY"},
                        {reg::kEvtRsvErr, "RSV_ERR"},   {reg::kEvtRateErr, "RATE_ERR"},
                        {reg::kEvtResetDone, "RESET_DONE"}, {reg::kEvtDrainDone, "DRAIN_DONE"},
                        {reg::kEvtFault, "FAULT"}};

  auto irq_is = [&](uint32_t want, const std::string &what) {
    const uint32_t seen = h.regs.read(reg::kIrqStatus);
    f.check(seen == want, what + ": IRQ_STATUS read " + hex(seen) + ", expected " + hex(want));
    h.env.run(2);
    f.check(h.env.ports().irq == (want != 0), what + ": o_irq " + std::to_string(h.env.ports().irq) +
                                                   " with IRQ_STATUS " + hex(want));
  };

  for (int c = 0; c < h.num_ctx; c++) {
    const uint32_t base = reg::ctx(c, 0);
    const uint32_t cfg = h.regs.read(base + reg::kCfg);
    for (const Kind &k : kinds) {
      const std::string what = ctx_name(c) + " " + k.name;
      h.regs.write(base + reg::kEventEn, k.bit);

      switch (k.bit) {
        case reg::kEvtCfgErr:
          h.regs.write(base + reg::kCfg, 0x10000203);
          h.regs.write(base + reg::kCfgCommit, 1);
          h.regs.write(base + reg::kCfg, cfg);
          break;
        case reg::kEvtCfgBusy:
          // A descriptor outstanding while disabled keeps the first commit pending
          h.regs.write(base + reg::kRingProd, 1);
          h.regs.write(base + reg::kCfgCommit, 1);
          h.regs.write(base + reg::kRingProd, 2);
          h.regs.write(base + reg::kCfgCommit, 1);
          break;
        case reg::kEvtRsvErr:
          h.regs.write(base + reg::kEgrRsv, 65);
          break;
        case reg::kEvtRateErr:
          h.regs.write(base + reg::kRate, 64 | 65u << 16);
          break;
        case reg::kEvtResetDone:
          h.dec.aborts_expected[c]++;
          h.regs.write(base + reg::kCtxCmd, reg::kCmdReset);
          h.wait_state(c, reg::kDisabled, 20000);
          break;
        case reg::kEvtDrainDone:
          h.enable(c);
          h.dec.aborts_expected[c]++;
          h.regs.write(base + reg::kCtxCmd, reg::kCmdDrain);
          h.wait_state(c, reg::kDisabled, 20000);
          break;
        case reg::kEvtFault:
          // No descriptor may be read from the unset ring, so reads are quiesced around the fault
          h.enable(c);
          h.regs.write(reg::kCtrl, 1);
          h.env.wait_until([&] { return (h.regs.read(reg::kStatus) & 1) != 0; }, 20000, "STATUS.QUIESCED");
          h.regs.write(base + reg::kRingProd, uint32_t(h.est.ring_entries(c) + 1));
          h.wait_state(c, reg::kFaulted, 20000);
          break;
      }
      h.env.run(4);

      f.expect(base + reg::kEvent, k.bit, what + ": EVENT");
      irq_is(1u << c, what + " enabled alone");
      h.regs.write(base + reg::kEventEn, reg::kEvtAll ^ k.bit);
      irq_is(0, what + " with every other enable set");
      h.regs.write(base + reg::kEventEn, k.bit);
      irq_is(1u << c, what + " enabled again");
      h.regs.write(base + reg::kEvent, k.bit);
      f.expect(base + reg::kEvent, 0, what + ": EVENT after its W1C");
      irq_is(0, what + " after its W1C");

      // Back to an idle DISABLED context
      if (k.bit == reg::kEvtCfgBusy) {
        h.regs.write(base + reg::kRingProd, 0);
        h.regs.write(base + reg::kCfgCommit, 1);
        f.expect(base + reg::kCfgStatus, 0, what + ": CFG_STATUS after a commit with nothing outstanding");
      }
      if (k.bit == reg::kEvtFault) {
        h.regs.write(base + reg::kEventEn, 0);
        h.dec.aborts_expected[c]++;
        h.regs.write(base + reg::kCtxCmd, reg::kCmdReset);
        h.wait_state(c, reg::kDisabled, 20000);
        h.regs.write(reg::kCtrl, 0);
        h.env.run(4);
        h.regs.write(base + reg::kEvent, reg::kEvtAll);
        f.expect(base + reg::kFault, 0, what + ": FAULT after the reset");
      }
      h.regs.write(base + reg::kEventEn, reg::kEvtAll);
      irq_is(0, what + " once the context is idle again");
    }
  }
  f.finish();

  // Traffic still runs on a context that went through every event
  const int c = h.num_ctx - 1;
  h.setup(c, setup_of(random_mode(h)));
  h.send(c, 30, random_channel(h));
  h.finish_clean({c});
}

// ---------------------------------------------------------------------------
// Every reserved descriptor bit and every low address bit faults alone with
// DESC_ERR, with RING_CONS held at the bad descriptor, while the other
// contexts run

void test_spec_desc_bits(Harness &h) {
  h.start();
  const int victim = 1;
  std::vector<int> others;
  for (int c = 0; c < std::min(h.num_ctx, 4); c++) {
    h.setup(c, setup_of(random_mode(h)));
    if (c != victim) others.push_back(c);
  }

  // Bit numbers of the 128-bit descriptor, with 128 + n for address bit n
  std::vector<int> bits;
  for (int n = 40; n < 64; n++) bits.push_back(n);
  for (int n = 81; n < 128; n++) bits.push_back(n);
  for (int n = 0; n < 4; n++) bits.push_back(128 + n);

  Findings f{h, {}};
  int round = 0;
  for (int bit : bits) {
    if (round++ % 12 == 0)
      for (int c : others) h.send(c, h.env.uniform(10, 40), random_channel(h));
    h.send(victim, h.env.uniform(3, 20), random_channel(h));
    h.env.wait_until([&] { return h.sb.pending(victim) == 0; }, 100000, "the victim's good block");
    h.env.wait_until([&] { return h.est.unposted(victim) == 0 && !h.est.doorbell_pending(victim); }, 5000,
                     "the victim's doorbell");
    const uint16_t index = h.est.prod(victim);

    // A real channel block at the address, so that a read of it is not itself an error
    const jmd::Mode &m = h.mode(victim);
    const size_t size = (16 + 4 * size_t(m.nr * m.nt) + 15) & ~size_t(15);
    const uint64_t channel = h.est.place_channel(victim, std::vector<uint8_t>(size, 0));
    std::vector<uint8_t> raw = descriptor_bytes(channel, 20);
    std::string what;
    if (bit < 128) {
      raw[bit / 8] |= uint8_t(1 << (bit % 8));
      what = "descriptor bit " + std::to_string(bit);
    } else {
      raw[0] |= uint8_t(1 << (bit - 128));
      what = "address bit " + std::to_string(bit - 128);
    }
    h.sb.allow_drop(victim);
    h.est.post(victim, channel, 20, raw);
    h.send(victim, 20, random_channel(h));
    h.sb.allow_drop(victim);

    const long start = h.env.cycle();
    uint32_t state = 0;
    while (true) {
      state = read_ctx(h, victim, reg::kCtxState) & 7;
      if (state == reg::kFaulted || h.env.cycle() - start > 20000) break;
      h.env.run(32);
    }
    f.check(state == reg::kFaulted, ctx_name(victim) + ": " + what + " set: CTX_STATE " + std::to_string(state) +
                                        " 20,000 cycles on, expected FAULTED");
    if (state == reg::kFaulted) {
      f.expect(reg::ctx(victim, reg::kFault), reg::kFaultDesc, ctx_name(victim) + ": " + what + " set: FAULT");
      f.expect(reg::ctx(victim, reg::kRingCons), index, ctx_name(victim) + ": " + what + " set: RING_CONS");
      f.check((read_ctx(h, victim, reg::kEvent) & reg::kEvtFault) != 0, ctx_name(victim) + ": " + what + " set: EVENT.FAULT clear");
    }
    restart_ctx(h, victim);
  }
  h.info("desc_bits: " + std::to_string(bits.size()) + " descriptors, each with one bit set");
  f.finish();

  std::vector<int> all = others;
  all.push_back(victim);
  for (int c : all) h.send(c, h.env.uniform(10, 40), random_channel(h));
  h.finish_clean(all);
}

// ---------------------------------------------------------------------------
// Values at the ends of the input formats against the bit-exact model:
// H and sample components of -32768, noise variances with bit 31 set up to
// 0xFFFFFFFF, and samples at full scale

void test_spec_extremes(Harness &h) {
  h.start();
  const jmd::Build &b = h.build;
  const std::vector<Mode> modes = {make_mode(b.nr_max, b.nt_max, 2, b.k_max, 16, 127),
                                   make_mode(4, 2, 0, 4, 255, 100), make_mode(b.nr_max, 2, 1, 8, 40, 127),
                                   make_mode(std::min(8, b.nr_max), std::min(5, b.nt_max), 0, b.k_max, 1, 3)};
  std::vector<int> ctxs;
  for (size_t i = 0; i < modes.size() && int(i) < h.num_ctx; i++) {
    h.setup(int(i), setup_of(modes[i]));
    ctxs.push_back(int(i));
  }

  const int64_t kMin = -32768, kMax = 32767;
  auto pick = [&](double p_min, double p_max) -> int64_t {
    const double u = std::uniform_real_distribution<double>(0, 1)(h.env.rng());
    if (u < p_min) return kMin;
    if (u < p_min + p_max) return kMax;
    return h.env.uniform(-32768, 32767);
  };
  const int64_t nvs[] = {-1, 0x80000000ll, 0xFFFFFFFFll, 0x80000001ll + h.env.uniform(0, 0x7FFFFFFE), 0xC0000000ll};

  long blocks = 0;
  for (int c : ctxs) {
    const Mode &m = modes[size_t(c)];
    for (int kind = 0; kind < 6; kind++) {
      Channel ch = random_channel(h);
      const int len = h.env.uniform(5, 24);
      ch.h.assign(m.nr, std::vector<jmd::Cplx>(m.nt));
      for (auto &row : ch.h)
        for (auto &e : row) {
          switch (kind) {
            case 0: e = jmd::Cplx{pick(0.3, 0.1), pick(0.3, 0.1)}; break;
            case 1: e = jmd::Cplx{kMin, kMin}; break;
            case 2: e = jmd::Cplx{pick(0.5, 0.5), pick(0.5, 0.5)}; break;
            default: e = jmd::Cplx{pick(0.05, 0.05), pick(0.05, 0.05)}; break;
          }
        }
      ch.y.assign(len, std::vector<jmd::Cplx>(16));
      for (auto &v : ch.y)
        for (auto &e : v) {
          switch (kind) {
            case 1: e = jmd::Cplx{kMin, kMin}; break;
            case 3: e = jmd::Cplx{pick(0.5, 0.5), pick(0.5, 0.5)}; break;
            default: e = jmd::Cplx{pick(0.3, 0.1), pick(0.3, 0.1)}; break;
          }
        }
      ch.nv_override = kind == 0 ? -1 : nvs[(kind + c) % 5];
      if (kind == 5) ch.nv_override = 0xFFFFFFFFll;
      h.send(c, len, ch);
      blocks++;
    }
  }
  h.info("extremes: " + std::to_string(blocks) + " blocks on " + std::to_string(ctxs.size()) + " contexts");
  h.finish_clean(ctxs);
}

// ---------------------------------------------------------------------------
// Vectors and orphan second beats sent to a context that is RESETTING, then
// DISABLED after the reset, then DISABLED after a drain. Each vector is one
// drop and each orphan one protocol error of that context, and a reset or
// drain keeps the counts.

void test_spec_drop_states(Harness &h) {
  h.start();
  const int v = 1, other = 0;
  const uint32_t base = reg::ctx(v, 0);
  h.setup(other, setup_of(random_mode(h)));
  h.setup(v, setup_of(random_mode(h)));
  h.send(v, 12, random_channel(h));
  h.wait_done(100000);
  clear_stats(h, v);
  Findings f{h, {}};

  long drops = 0, protos = 0;
  auto stray = [&](int vectors, int orphans, const std::string &when) {
    const long beats = h.chan.beats_sent;
    for (int k = 0; k < orphans; k++) h.chan.force_beat(v, 0, false);
    for (int k = 0; k < vectors; k++) {
      SampleVector probe;
      probe.ctx = v;
      probe.first = probe.last = true;
      h.chan.force(probe);
    }
    h.env.wait_until([&] { return h.chan.beats_sent >= beats + 2 * vectors + orphans; }, 20000,
                     "the stray beats " + when);
    h.env.run(50);
    drops += vectors;
    protos += orphans;
    f.expect(base + reg::kStatDrop, uint32_t(drops), ctx_name(v) + " STAT_DROP " + when);
    f.expect(base + reg::kStatProto, uint32_t(protos), ctx_name(v) + " STAT_PROTO " + when);
  };

  // RESETTING, held open by a descriptor read kept in memory
  for (int k = 0; k < 3; k++) h.send(other, h.env.uniform(10, 40), random_channel(h));
  h.chan.hold[v] = true;
  h.memory.hold[v] = true;
  h.send(v, 8, random_channel(h));
  h.sb.allow_drop(v);
  h.env.wait_until([&] { return h.memory.outstanding(v) > 0; }, 20000, "the descriptor read of " + ctx_name(v));
  h.chan.discard(v);
  h.est.hold[v] = true;
  const uint32_t epoch = epoch_of(h, v);
  h.dec.aborts_expected[v]++;
  const long aborts = h.dec.aborts[v];
  const long clears = h.chan.clears(v);
  h.regs.write(base + reg::kCtxCmd, reg::kCmdReset);
  h.env.run(200);
  const uint32_t resetting = reg::kResetting | ((epoch + 1) & 0xF) << 8;
  f.expect(base + reg::kCtxState, resetting, ctx_name(v) + " CTX_STATE with its read held");
  stray(3, 2, "while RESETTING");
  f.expect(base + reg::kCtxState, resetting, ctx_name(v) + " CTX_STATE after the stray beats");

  h.memory.hold[v] = false;
  h.wait_state(v, reg::kDisabled, 20000);
  h.env.wait_until([&] { return h.dec.aborts[v] > aborts && h.chan.clears(v) > clears; }, 20000,
                   "the LLR abort and sample-credit clear of the reset");
  h.env.run(200);
  f.expect(base + reg::kStatDrop, uint32_t(drops), ctx_name(v) + " STAT_DROP after the reset");
  f.expect(base + reg::kStatProto, uint32_t(protos), ctx_name(v) + " STAT_PROTO after the reset");
  h.sb.flush(v, "context reset");
  h.est.restart(v);
  h.est.hold[v] = false;
  h.chan.hold[v] = false;
  h.regs.write(base + reg::kEvent, reg::kEvtAll);

  stray(2, 1, "while DISABLED after a reset");

  // DISABLED after a drain
  h.enable(v);
  h.send(v, 10, random_channel(h));
  h.send(other, 20, random_channel(h));
  h.wait_done(100000);
  h.drain_ctx(v);
  stray(2, 1, "while DISABLED after a drain");
  f.expect(base + reg::kStatVec, 10, ctx_name(v) + " STAT_VEC after the drain");
  f.expect(base + reg::kStatBlk, 1, ctx_name(v) + " STAT_BLK after the drain");
  f.expect(base + reg::kStatQr, 1, ctx_name(v) + " STAT_QR after the drain");
  f.finish();

  clear_stats(h, v);
  h.enable(v);
  h.send(v, 20, random_channel(h));
  h.send(other, 20, random_channel(h));
  h.finish_clean({other, v});
}

const TestRegistration reg_proto_owner("spec_proto_owner", test_spec_proto_owner);
const TestRegistration reg_cmd_reset_with("spec_cmd_reset_with", test_spec_cmd_reset_with);
const TestRegistration reg_cfg_limits("spec_cfg_limits", test_spec_cfg_limits);
const TestRegistration reg_event_map("spec_event_map", test_spec_event_map);
const TestRegistration reg_desc_bits("spec_desc_bits", test_spec_desc_bits);
const TestRegistration reg_extremes("spec_extremes", test_spec_extremes);
const TestRegistration reg_drop_states("spec_drop_states", test_spec_drop_states);

}  // namespace
}  // namespace tb
