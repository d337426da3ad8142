// Release tests: faults, sample space, register rules, read limits and shares
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <memory>

#include "tb_reads.h"
#include "tb_tests.h"

namespace tb {
namespace {

using jmd::Cplx;
using jmd::Mode;

// Read addresses accepted on AR, by context
struct ReadCount {
  explicit ReadCount(int n) : reads(n, 0), ring_reads(n, 0), last(n, -1) {}
  std::vector<long> reads;
  std::vector<long> ring_reads;
  std::vector<long> last;
};

std::shared_ptr<ReadCount> watch_read_counts(Harness &h) {
  auto log = std::make_shared<ReadCount>(h.num_ctx);
  Harness *hp = &h;
  h.env.every_cycle([log, hp] {
    const Ports &p = hp->env.ports();
    if (!p.rst_n || !p.m_arvalid || !p.m_arready) return;
    const int c = owner_of(*hp, p.m_araddr);
    if (c < 0 || c >= hp->num_ctx) return;
    log->reads[c]++;
    log->last[c] = hp->env.cycle();
    if (p.m_araddr < kChannelWindow) log->ring_reads[c]++;
  });
  return log;
}

// Runs a while and fails if the context issued a read in that time
void expect_no_reads(Harness &h, const ReadCount &log, int ctx, long cycles, const std::string &why) {
  const long before = log.reads[ctx];
  h.env.run(cycles);
  if (log.reads[ctx] != before)
    h.env.fail(ctx_name(ctx) + ": " + std::to_string(log.reads[ctx] - before) + " reads issued " + why +
               ", the last at cycle " + std::to_string(log.last[ctx]));
}

// A block whose descriptor gives desc_len vectors while the stream carries
// stream_len. The LLRs of the first expect_len vectors are expected and may be lost.
void send_mismatched(Harness &h, int ctx, int desc_len, int stream_len, int expect_len) {
  static long next_id = 1000000;
  const Mode m = h.mode(ctx);
  const jmd::Build &b = h.build;
  auto &rng = h.env.rng();
  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5));

  std::vector<std::vector<Cplx>> hm(m.nr, std::vector<Cplx>(m.nt));
  for (auto &row : hm)
    for (auto &e : row) e = Cplx{clip16(gauss(rng) * 1600.0), clip16(gauss(rng) * 1600.0)};
  const double sigma2 = m.nt * 0.61 / std::pow(10.0, 1.5);
  const uint32_t nv = uint32_t(std::llround(sigma2 * 4194304.0));
  std::vector<uint8_t> bytes(channel_bytes(m));
  for (auto &x : bytes) x = uint8_t(rng());
  fill_channel_block(bytes, m, nv, hm);
  const uint64_t addr = h.est.place_channel(ctx, bytes);
  h.est.post(ctx, addr, desc_len);
  const jmd::QrResult qr = jmd::sorted_qr(b, m, hm, nv);

  ExpectedBlock e;
  e.ctx = ctx;
  e.id = next_id++;
  e.desc = -1;
  e.mode = m;
  e.len = expect_len;
  e.may_drop = true;
  const double noise = std::sqrt(sigma2) * 2048.0;
  for (int v = 0; v < stream_len; v++) {
    std::vector<Cplx> y(16);
    std::vector<double> xr(m.nt), xi(m.nt);
    for (int j = 0; j < m.nt; j++) {
      xr[j] = (2 * h.env.uniform(0, m.pam() - 1) - (m.pam() - 1)) * kSymbolAmp[m.mod];
      xi[j] = (2 * h.env.uniform(0, m.pam() - 1) - (m.pam() - 1)) * kSymbolAmp[m.mod];
    }
    for (int i = 0; i < 16; i++) {
      if (i >= m.nr) {
        y[i] = Cplx{int64_t(int16_t(rng())), int64_t(int16_t(rng()))};
        continue;
      }
      double re = gauss(rng) * noise, im = gauss(rng) * noise;
      for (int j = 0; j < m.nt; j++) {
        re += double(hm[i][j].re) * xr[j] - double(hm[i][j].im) * xi[j];
        im += double(hm[i][j].re) * xi[j] + double(hm[i][j].im) * xr[j];
      }
      y[i] = Cplx{clip16(re), clip16(im)};
    }
    h.chan.push(sample_vector(ctx, e.id, v, stream_len, y));
    if (v < expect_len) {
      const std::vector<int8_t> llr = jmd::detect(b, m, qr, std::vector<Cplx>(y.begin(), y.begin() + b.nr_max));
      e.llrs.insert(e.llrs.end(), llr.begin(), llr.end());
    }
  }
  if (expect_len > 0) h.sb.expect(std::move(e));
}

// Background traffic: the listed contexts get a new block whenever they run low
void keep_busy(Harness &h, const std::vector<int> &ctxs, bool &on) {
  Harness *hp = &h;
  const std::vector<int> list = ctxs;
  bool *flag = &on;
  h.env.every_cycle([hp, list, flag] {
    if (!*flag) return;
    for (int c : list)
      if (hp->sb.pending(c) < 2 && hp->chan.queued(c) < 40) hp->send(c, hp->env.uniform(20, 60), random_channel(*hp));
  });
}

// Contexts 0 to 3 (all of a smaller build) with their reads logged, and
// background traffic on all but the victim until finish
struct VictimRun {
  VictimRun(Harness &harness, int victim, const std::function<CtxSetup(int)> &setup_for)
      : h(harness), log(watch_read_counts(harness)) {
    for (int c = 0; c < std::min(h.num_ctx, 4); c++) {
      h.setup(c, setup_for(c));
      ctxs.push_back(c);
      if (c != victim) others.push_back(c);
    }
    keep_busy(h, others, busy);
  }
  VictimRun(const VictimRun &) = delete;
  VictimRun &operator=(const VictimRun &) = delete;

  // A last block on every context, all delivered and checked
  void finish() {
    busy = false;
    for (int c : ctxs) h.send(c, h.env.uniform(10, 40), random_channel(h));
    h.finish_clean(ctxs);
  }

  Harness &h;
  std::shared_ptr<ReadCount> log;
  std::vector<int> ctxs, others;
  bool busy = true;
};

// ---------------------------------------------------------------------------
// Descriptor faults: length 0, unaligned address and nonzero reserved fields

void test_rel_desc_err(Harness &h) {
  h.start();
  const int victim = 1;
  VictimRun run(h, victim, [&](int) { return setup_of(random_mode(h)); });

  const char *names[4] = {"length 0", "address not a multiple of 16", "bits 63:40 set", "bits 127:81 set"};
  for (int kind = 0; kind < 4; kind++) {
    // Two good blocks first, then the bad descriptor with a good one behind it
    for (int k = 0; k < 2; k++) h.send(victim, h.env.uniform(10, 40), random_channel(h));
    h.env.wait_until([&] { return h.sb.pending(victim) == 0; }, 100000, "the victim's good blocks");
    h.env.wait_until([&] { return h.est.unposted(victim) == 0 && !h.est.doorbell_pending(victim); }, 5000,
                     "the victim's doorbell");
    const uint16_t index = h.est.prod(victim);
    std::vector<uint8_t> raw;
    // No channel block is placed there, so the read checker fails a read of it
    const uint64_t channel = kChannelWindow + (uint64_t(victim) << 32) + 0x40000000ull + 0x1000 * uint64_t(kind);
    switch (kind) {
      case 0: raw = descriptor_bytes(channel, 0); break;
      case 1: raw = descriptor_bytes(channel + 4 * uint64_t(h.env.uniform(1, 3)), 20); break;
      case 2:
        raw = descriptor_bytes(channel, 20);
        raw[5 + h.env.uniform(0, 2)] |= uint8_t(1 << h.env.uniform(0, 7));
        break;
      default:
        raw = descriptor_bytes(channel, 20);
        {
          const int bit = h.env.uniform(81, 127);
          raw[bit / 8] |= uint8_t(1 << (bit % 8));
        }
        break;
    }
    h.sb.allow_drop(victim);
    h.est.post(victim, channel, 20, raw);
    h.send(victim, 20, random_channel(h));
    h.sb.allow_drop(victim);

    expect_fault(h, victim, reg::kFaultDesc);
    const uint32_t cons = read_ctx(h, victim, reg::kRingCons);
    h.info(std::string("desc_err: ") + names[kind] + ": DESC_ERR, RING_CONS " + std::to_string(cons) + ", descriptor " +
           std::to_string(index));
    if (cons != index)
      h.env.fail(ctx_name(victim) + ": RING_CONS " + std::to_string(cons) + " after a descriptor fault (" + names[kind] +
                 "), expected the bad descriptor's index " + std::to_string(index));
    expect_no_reads(h, *run.log, victim, 3000, "after the descriptor fault");
    if (read_ctx(h, victim, reg::kRingCons) != index) h.env.fail(ctx_name(victim) + ": RING_CONS moved while FAULTED");
    for (int c : run.others)
      if (read_ctx(h, c, reg::kFault) != 0 || (read_ctx(h, c, reg::kCtxState) & 7) != reg::kRunning)
        h.env.fail(ctx_name(c) + " stopped or faulted with context " + std::to_string(victim));

    restart_ctx(h, victim);
  }
  run.finish();
}

// ---------------------------------------------------------------------------
// Block length mismatch between the stream and the descriptor

void test_rel_len_err(Harness &h) {
  h.start();
  const int victim = 1;
  VictimRun run(h, victim, [&](int c) {
    return setup_of(c == victim ? make_mode(std::min(8, h.build.nr_max), 2, 1, 8) : random_mode(h));
  });

  struct Case {
    int desc_len, stream_len;
    const char *what;
  };
  // A long stream block may leave the descriptor's vectors and nothing beyond.
  // A short one may leave its vectors, never more. A faulted context's LLRs
  // can end inside the block without TLAST, while the scoreboard expects TLAST
  // at the descriptor's length, so no descriptor here ends on a full group
  // (where every vector it gives can leave before the fault).
  const Case cases[] = {{20, 25, "stream 5 vectors longer"},
                        {35, 48, "stream longer, past a group boundary"},
                        {33, 34, "stream one vector longer"},
                        {40, 10, "stream ends short inside the first group"},
                        {40, 20, "stream ends short after a full group"}};
  for (const Case &cs : cases) {
    h.send(victim, h.env.uniform(10, 40), random_channel(h));
    h.env.wait_until([&] { return h.sb.pending(victim) == 0; }, 100000, "the victim's good block");
    const long beats = h.dec.beats[victim];
    const int lpv = h.mode(victim).llrs_per_vector();
    // The stream stops after the first vector behind the last full group
    // inside both lengths until that group has left, then the rest follows.
    // A full group is issued only once the next vector of its block is
    // stored, so the stream cannot stop right after the group.
    const int full = std::min(cs.desc_len, cs.stream_len) / 16 * 16;
    if (full > 0)
      h.chan.on_sent = [&](const SampleVector &v, long) {
        if (v.ctx == victim && v.index == full && v.block >= 1000000) h.chan.hold[victim] = true;
      };
    send_mismatched(h, victim, cs.desc_len, cs.stream_len, std::min(cs.desc_len, cs.stream_len));
    if (full > 0) {
      h.env.wait_until([&] {
        const ExpectedBlock *e = h.sb.head(victim);
        return e && e->id >= 1000000 && e->offset >= size_t(full * lpv);
      }, 50000, "the full groups inside the descriptor's length to leave");
      h.chan.on_sent = nullptr;
      h.chan.hold[victim] = false;
    }
    expect_fault(h, victim, reg::kFaultLen);
    h.info(std::string("len_err: ") + cs.what + " (descriptor " + std::to_string(cs.desc_len) + ", stream " +
           std::to_string(cs.stream_len) + "): LEN_ERR after " + std::to_string(h.dec.beats[victim] - beats) +
           " LLR beats, " + std::to_string(16 * (h.dec.beats[victim] - beats) / lpv) + " vectors at most");
    expect_no_reads(h, *run.log, victim, 2000, "after the length fault");
    restart_ctx(h, victim);
  }
  run.finish();
}

// ---------------------------------------------------------------------------
// Producer index past the ring, and a second fault on a FAULTED context

void test_rel_ring_err(Harness &h) {
  h.start();
  const int victim = 1;
  VictimRun run(h, victim, [&](int c) {
    CtxSetup s = setup_of(random_mode(h));
    if (c == victim) s.ring_log2 = 2;
    return s;
  });
  const uint32_t base = reg::ctx(victim, 0);

  // RING_PROD 5 ahead of RING_CONS 0 on a ring of 4. Reads are quiesced
  // meanwhile, so that no slot is read before the fault.
  h.send(victim, 20, random_channel(h));
  h.env.wait_until([&] { return h.sb.pending(victim) == 0; }, 100000, "the victim's block");
  const uint16_t cons = uint16_t(read_ctx(h, victim, reg::kRingCons));
  h.est.hold[victim] = true;
  h.regs.write(reg::kCtrl, 1);
  h.env.wait_until([&] { return (h.regs.read(reg::kStatus) & 1) != 0; }, 20000, "STATUS.QUIESCED");
  h.regs.write(base + reg::kRingProd, uint16_t(cons + 5));
  expect_fault(h, victim, reg::kFaultRing);
  h.regs.write(reg::kCtrl, 0);
  expect_no_reads(h, *run.log, victim, 3000, "after the ring fault");
  if (read_ctx(h, victim, reg::kRingCons) != cons) h.env.fail(ctx_name(victim) + ": RING_CONS moved after the ring fault");

  // ENABLE and DRAIN do not apply to a FAULTED context
  h.regs.write(base + reg::kCtxCmd, reg::kCmdEnable);
  h.regs.write(base + reg::kCtxCmd, reg::kCmdDrain);
  h.env.run(200);
  h.expect_reg(base + reg::kCtxState, reg::kFaulted | (read_ctx(h, victim, reg::kCtxState) & 0xF00),
               "CTX_STATE after ENABLE and DRAIN on a FAULTED context");
  restart_ctx(h, victim);

  // A descriptor read held in memory with SLVERR, then the ring fault, the
  // event cleared, and then the error beat: the causes accumulate, no new event
  h.memory.hold[victim] = true;
  const uint64_t slot = h.est.ring_base(victim) + 16 * uint64_t(h.est.prod(victim) % h.est.ring_entries(victim));
  h.memory.inject_error(slot, 16, 2);
  h.sb.allow_drop(victim);
  h.send(victim, 20, random_channel(h));
  h.sb.allow_drop(victim);
  h.env.wait_until([&] { return h.memory.outstanding(victim) > 0; }, 20000, "the victim's descriptor read");
  h.est.hold[victim] = true;
  h.regs.write(base + reg::kRingProd, uint16_t(h.est.prod(victim) + 6));
  expect_fault(h, victim, reg::kFaultRing);
  h.regs.write(base + reg::kEvent, reg::kEvtFault);
  h.expect_reg(base + reg::kEvent, 0, "EVENT after FAULT was cleared");
  h.memory.hold[victim] = false;
  h.env.wait_until([&] { return h.memory.outstanding(victim) == 0; }, 20000, "the held read to finish");
  h.env.run(100);
  h.expect_reg(base + reg::kFault, reg::kFaultRing | reg::kFaultAxi, "FAULT after an AXI error on a FAULTED context");
  h.expect_reg(base + reg::kEvent, 0, "EVENT after a second fault on a FAULTED context");
  if ((h.regs.read(reg::kIrqStatus) >> victim) & 1) h.env.fail("IRQ_STATUS set by a second fault on a FAULTED context");
  h.memory.clear_errors();
  restart_ctx(h, victim);

  run.finish();
}

// ---------------------------------------------------------------------------
// Sample space: reserve, shared ceiling, an exhausted pool and counted drops

void test_rel_smp_space(Harness &h) {
  h.start();
  const int shared = h.num_ctx * 128 / 16 - 4 * h.num_ctx;
  const int a = 0, b = 1;
  h.expect_reg(reg::kPools, uint32_t(shared) | idle_apri_pages(h.num_ctx) | uint32_t(64 - 3 * h.num_ctx) << 16, "POOLS after reset");

  // Nothing is read out while the descriptors are held back
  for (int c : {a, b}) {
    CtxSetup s = setup_of(make_mode(4, 2, 0, 4));
    s.smp_ceil = shared;
    h.est.hold[c] = true;
    h.setup(c, s);
  }
  h.chan.hold[b] = true;
  const int cap_a = 16 * (4 + shared);
  for (int k = 0; k < cap_a / 64; k++) h.send(a, 64, random_channel(h));
  h.send(a, 24, random_channel(h));
  auto settle = [&](int ctx, long count, const std::string &what) {
    h.env.wait_until([&] { return h.chan.sent[ctx] >= count; }, 50000, what);
    for (int k = 0; k < 3; k++) {
      h.env.progress();
      h.env.run(1000);
    }
  };
  settle(a, cap_a, "context A to use its credits");
  h.info("smp_space: context A was granted " + std::to_string(h.chan.credit_total[a]) + " credits with a ceiling of " +
         std::to_string(shared) + " shared pages, every shared page");
  if (h.chan.sent[a] != cap_a || h.chan.credit_total[a] != cap_a)
    h.env.fail(ctx_name(a) + ": granted " + std::to_string(h.chan.credit_total[a]) + " credits, expected the reserve and " +
               std::to_string(shared) + " shared pages, " + std::to_string(cap_a));
  // POOLS[7:0] gives the size of the shared pool, which does not change here
  h.expect_reg(reg::kPools, uint32_t(shared) | idle_apri_pages(h.num_ctx) | uint32_t(64 - 3 * h.num_ctx) << 16, "POOLS with every shared sample page held");

  // B gets its reserve and no shared page
  h.chan.hold[b] = false;
  h.send(b, 32, random_channel(h));
  h.send(b, 32, random_channel(h));
  h.send(b, 24, random_channel(h));
  settle(b, 64, "context B to use its reserve");
  if (h.chan.sent[b] != 64 || h.chan.credit_total[b] != 64)
    h.env.fail(ctx_name(b) + ": granted " + std::to_string(h.chan.credit_total[b]) +
               " credits with the shared pool empty, expected its reserve of 64");

  // Vectors without credit are dropped and counted. They carry no TLAST,
  // because a block whose every vector is dropped faults the context.
  const long beats = h.chan.beats_sent;
  SampleVector probe;
  probe.first = true;
  probe.last = false;
  for (int c : {a, a, b}) {
    probe.ctx = c;
    h.chan.force(probe);
  }
  h.env.wait_until([&] { return h.chan.beats_sent == beats + 6; }, 1000, "the vectors without credit");
  h.env.run(50);
  h.expect_reg(reg::ctx(a, reg::kStatDrop), 2, "STAT_DROP of A after two vectors without credit");
  h.expect_reg(reg::ctx(b, reg::kStatDrop), 1, "STAT_DROP of B after one vector without credit");
  h.expect_reg(reg::ctx(a, reg::kStatProto), 0, "STAT_PROTO of A");
  h.expect_reg(reg::ctx(a, reg::kStatVec), 0, "STAT_VEC of A with its descriptors held");

  // Every stored vector is detected once the descriptors are posted
  for (int c : {a, b}) h.est.hold[c] = false;
  h.wait_done(400000);
  h.env.run(500);
  for (int c : {a, b}) {
    h.expect_reg(reg::ctx(c, reg::kStatDrop), c == a ? 2 : 1, ctx_name(c) + " STAT_DROP at the end");
    clear_stats(h, c);
  }
  for (int c : {a, b}) h.send(c, 30, random_channel(h));
  h.finish_clean({a, b});
}

// ---------------------------------------------------------------------------
// Register rules: ranges, fields written while disabled, events, interrupt
// enables, statistics clear and commands that do not apply

void test_rel_regs(Harness &h) {
  h.start();
  const int c0 = 0, c1 = 1;
  const uint32_t b0 = reg::ctx(c0, 0), b1 = reg::ctx(c1, 0);

  // Ranges
  struct Range {
    uint32_t offset;
    const char *name;
    uint32_t good, bad_lo, bad_hi;
  };
  const Range ranges[] = {{reg::kWeight, "WEIGHT", 16, 0, 17},
                          {reg::kRingSize, "RING_SIZE", 12, 0, 13},
                          {reg::kAxiLimit, "AXI_LIMIT", 8, 0, 9}};
  for (const Range &r : ranges) {
    h.regs.write(b1 + r.offset, r.good);
    h.expect_reg(b1 + r.offset, r.good, std::string(r.name) + " after a write of its largest value");
    h.regs.write(b1 + r.offset, r.bad_lo);
    h.expect_reg(b1 + r.offset, r.good, std::string(r.name) + " after a write of " + std::to_string(r.bad_lo));
    h.regs.write(b1 + r.offset, r.bad_hi);
    h.expect_reg(b1 + r.offset, r.good, std::string(r.name) + " after a write of " + std::to_string(r.bad_hi));
    h.regs.write(b1 + r.offset, 1);
    h.expect_reg(b1 + r.offset, 1, std::string(r.name) + " after a write of 1");
  }
  h.regs.write(b1 + reg::kRingSize, 4);
  h.regs.write(b1 + reg::kAxiLimit, 2);

  // Plain fields
  struct Field {
    uint32_t addr;
    const char *name;
    uint32_t value;
  };
  const Field fields[] = {{b1 + reg::kRate, "RATE", 0x00A50037},       {b1 + reg::kCfgClamp, "CFG_CLAMP", 0x55},
                          {b1 + reg::kEventEn, "EVENT_EN", 0x7F},      {b1 + reg::kSmpCeil, "SMP_CEIL", 3},
                          {b1 + reg::kRingBaseHi, "RING_BASE_HI", 0xA7}, {b1 + reg::kRingBaseLo, "RING_BASE_LO", 0xBEEF1230},
                          {reg::kCtrl, "CTRL", 1}};
  for (const Field &f : fields) {
    h.regs.write(f.addr, f.value);
    h.expect_reg(f.addr, f.value, std::string(f.name) + " after a write");
  }
  h.expect_reg(reg::kStatus, 1, "STATUS.QUIESCED with QUIESCE set and no read outstanding");
  h.regs.write(reg::kCtrl, 0);
  h.expect_reg(reg::kStatus, 0, "STATUS.QUIESCED with QUIESCE clear");
  h.regs.write(b1 + reg::kRate, 0);
  h.regs.write(b1 + reg::kCfgClamp, 127);

  // Interrupt enables: an event with its enable clear raises nothing
  h.regs.write(b1 + reg::kEventEn, 0);
  h.regs.write(b1 + reg::kCfg, 0x10000203);  // NR 3
  h.regs.write(b1 + reg::kCfgCommit, 1);
  h.expect_reg(b1 + reg::kEvent, reg::kEvtCfgErr, "EVENT after a bad commit with EVENT_EN 0");
  h.expect_reg(reg::kIrqStatus, 0, "IRQ_STATUS with the event disabled");
  if (h.env.ports().irq) h.env.fail("o_irq high with every event disabled");
  h.regs.write(b1 + reg::kEventEn, reg::kEvtCfgErr);
  h.expect_reg(reg::kIrqStatus, 1u << c1, "IRQ_STATUS once the event is enabled");
  if (!h.env.ports().irq) h.env.fail("o_irq low with an enabled event set");
  h.regs.write(b1 + reg::kEventEn, 0x3F ^ reg::kEvtCfgErr);
  h.expect_reg(reg::kIrqStatus, 0, "IRQ_STATUS with only the other events enabled");
  h.env.run(2);
  if (h.env.ports().irq) h.env.fail("o_irq high after the event's enable was cleared");
  h.expect_reg(b1 + reg::kEvent, reg::kEvtCfgErr, "EVENT after its enable was cleared");

  // RSV_ERR, enabled on context 0 and pending on context 1 beside CFG_ERR
  const uint32_t rsv0 = h.regs.read(b0 + reg::kEgrRsv);
  h.regs.write(b0 + reg::kEventEn, reg::kEvtRsvErr);
  h.regs.write(b0 + reg::kEgrRsv, 65);
  h.expect_reg(b0 + reg::kEvent, reg::kEvtRsvErr, "EVENT after an EGR_RSV write past the pool");
  h.expect_reg(b0 + reg::kEgrRsv, rsv0, "EGR_RSV after a refused write");
  h.regs.write(b1 + reg::kEgrRsv, 65);
  h.expect_reg(b1 + reg::kEvent, reg::kEvtCfgErr | reg::kEvtRsvErr, "EVENT with two events set");
  h.regs.write(b1 + reg::kEventEn, 0x3F);
  h.expect_reg(reg::kIrqStatus, 1u << c0 | 1u << c1, "IRQ_STATUS with events on two contexts");
  h.regs.write(b1 + reg::kEvent, reg::kEvtRsvErr);
  h.expect_reg(b1 + reg::kEvent, reg::kEvtCfgErr, "EVENT after clearing RSV_ERR alone");
  h.regs.write(b1 + reg::kEvent, reg::kEvtCfgErr);
  h.expect_reg(reg::kIrqStatus, 1u << c0, "IRQ_STATUS with context 0's event left");
  h.regs.write(b0 + reg::kEvent, 0x3F);
  h.expect_reg(reg::kIrqStatus, 0, "IRQ_STATUS with every event cleared");
  h.env.run(2);
  if (h.env.ports().irq) h.env.fail("o_irq high with no event set");

  // Reset and drain of a DISABLED context: RESET applies, DRAIN does not
  uint32_t epoch = (read_ctx(h, c1, reg::kCtxState) >> 8) & 0xF;
  for (int k = 0; k < 17; k++) {
    h.reset_ctx(c1, false);
    const uint32_t now = (read_ctx(h, c1, reg::kCtxState) >> 8) & 0xF;
    if (now != ((epoch + 1) & 0xF))
      h.env.fail(ctx_name(c1) + ": epoch " + std::to_string(now) + " after a reset from epoch " + std::to_string(epoch));
    epoch = now;
  }
  h.regs.write(b1 + reg::kCtxCmd, reg::kCmdDrain);
  h.env.run(300);
  h.expect_reg(b1 + reg::kCtxState, epoch << 8, "CTX_STATE after DRAIN on a DISABLED context");
  h.expect_reg(b1 + reg::kEvent, 0, "EVENT after DRAIN on a DISABLED context");

  // Fields written only while disabled, and ENABLE on a RUNNING context
  h.setup(c1, setup_of(make_mode(4, 2, 0, 4)));
  h.env.run(300);
  const long granted = h.chan.credit_total[c1];
  const uint32_t ceil = h.regs.read(b1 + reg::kSmpCeil);
  const uint32_t hi = h.regs.read(b1 + reg::kRingBaseHi);
  h.regs.write(b1 + reg::kSmpCeil, ceil + 1);
  h.expect_reg(b1 + reg::kSmpCeil, ceil, "SMP_CEIL written while running");
  h.regs.write(b1 + reg::kRingBaseHi, hi ^ 1);
  h.expect_reg(b1 + reg::kRingBaseHi, hi, "RING_BASE_HI written while running");
  h.regs.write(b1 + reg::kCtxCmd, reg::kCmdEnable);
  h.env.run(500);
  h.expect_reg(b1 + reg::kCtxState, reg::kRunning | epoch << 8, "CTX_STATE after ENABLE on a RUNNING context");
  if (h.chan.credit_total[c1] != granted || granted != 64)
    h.env.fail(ctx_name(c1) + ": " + std::to_string(h.chan.credit_total[c1]) +
               " credits granted after a second ENABLE, expected the reserve of 64 once");

  // Statistics clear of one context leaves the other's counters
  h.setup(c0, setup_of(random_mode(h)));
  for (int c : {c0, c1}) h.send(c, h.env.uniform(10, 30), random_channel(h));
  h.wait_done(100000);
  h.env.run(200);
  h.regs.write(b0 + reg::kStatClr, 1);
  h.check_stats(c0, 0, 0, 0, 0, 0);
  h.check_stats(c1, h.sent_counts[c1].vectors, h.sent_counts[c1].blocks, h.sent_counts[c1].blocks, 0, 0);
  h.regs.write(b0 + reg::kStatClr, 0);
  h.sent_counts[c0] = Harness::Counts{};
  h.send(c0, 20, random_channel(h));
  h.wait_done(100000);
  h.env.run(200);
  h.regs.write(b0 + reg::kStatClr, 0);
  h.check_stats(c0, 20, 1, 1, 0, 0);
  h.finish_clean({c0, c1});
}

// ---------------------------------------------------------------------------
// CTRL.QUIESCE stops new reads at once and STATUS.QUIESCED waits for the last

void test_rel_quiesce(Harness &h) {
  h.start();
  h.memory.latency_min = 30;
  h.memory.latency_max = 90;
  std::vector<int> ctxs;
  for (int c = 0; c < std::min(h.num_ctx, 3); c++) {
    CtxSetup s = setup_of(random_mode(h));
    s.axi_limit = 4;
    h.setup(c, s);
    ctxs.push_back(c);
  }
  long quiet_from = -1;
  long late_reads = 0;
  h.env.every_cycle([&] {
    const Ports &p = h.env.ports();
    if (quiet_from >= 0 && h.env.cycle() > quiet_from + 1 && p.m_arvalid && p.m_arready) late_reads++;
  });
  for (int round = 0; round < 3; round++) {
    for (int k = 0; k < 4; k++)
      for (int c : ctxs) h.send(c, h.env.uniform(4, 30), random_channel(h));
    h.env.wait_until([&] { return h.memory.outstanding() >= 2; }, 20000, "two reads outstanding");
    for (int c = 0; c < h.num_ctx; c++) h.memory.hold[c] = true;
    bool done = false;
    h.regs.post_write(reg::kCtrl, 1, 0xF, [&] {
      done = true;
      quiet_from = h.env.cycle();
    });
    h.env.wait_until([&] { return done; }, 2000, "the CTRL write");
    const int held = h.memory.outstanding();
    if (held == 0) h.env.fail("no read held when QUIESCE took effect");
    h.env.run(500);
    h.expect_reg(reg::kStatus, 0, "STATUS with QUIESCE set and " + std::to_string(held) + " reads held");
    for (int c = 0; c < h.num_ctx; c++) h.memory.hold[c] = false;
    h.env.wait_until([&] { return h.memory.outstanding() == 0; }, 20000, "the held reads");
    const long last_beat = h.env.cycle();
    while (!(h.regs.read(reg::kStatus) & 1))
      if (h.env.cycle() - last_beat > 100) h.env.fail("STATUS.QUIESCED not set 100 cycles after the last read beat");
    h.env.run(2000);
    if (late_reads) h.env.fail(std::to_string(late_reads) + " reads issued after CTRL.QUIESCE took effect");
    h.info("quiesce: round " + std::to_string(round) + ", " + std::to_string(held) + " reads held at QUIESCE");
    quiet_from = -1;
    h.regs.write(reg::kCtrl, 0);
    h.expect_reg(reg::kStatus, 0, "STATUS after QUIESCE was cleared");
    h.wait_done(200000);
  }
  h.finish_clean(ctxs);
}

// ---------------------------------------------------------------------------
// AXI_LIMIT lowered below the reads in flight, and all eight trackers in use

void test_rel_axi_limit(Harness &h) {
  h.start();
  h.memory.latency_min = 150;
  h.memory.latency_max = 300;
  std::vector<int> ctxs;
  for (int c = 0; c < h.num_ctx; c++) {
    CtxSetup s = setup_of(make_mode(4, 2, 0, 4));
    s.axi_limit = 8;
    s.ring_log2 = 5;
    h.setup(c, s);
    ctxs.push_back(c);
  }
  for (int k = 0; k < 6; k++)
    for (int c : ctxs) h.send(c, h.env.uniform(1, 8), random_channel(h));
  h.wait_done(400000);
  const int most = h.memory.max_outstanding;
  std::string per;
  for (int c : ctxs) per += " " + std::to_string(h.memory.max_ctx_outstanding[c]);
  h.info("axi_limit: at most " + std::to_string(most) + " reads outstanding, per context" + per);
  // Sixteen contexts with reads waiting are more than eight trackers can hold
  if (h.num_ctx >= 8 && most != Memory::kTrackers)
    h.env.fail("at most " + std::to_string(most) + " reads outstanding with every context waiting on memory");

  // Context 0 alone, its reads held; the limit drops to 1 with several in flight
  h.memory.latency_min = 20;
  h.memory.latency_max = 40;
  for (int round = 0; round < 2; round++) {
    const int c = 0;
    h.memory.hold[c] = true;
    for (int k = 0; k < 6; k++) h.send(c, h.env.uniform(1, 8), random_channel(h));
    h.env.wait_until([&] { return h.memory.outstanding(c) >= 2; }, 20000, "two reads of context 0 in flight");
    h.env.run(300);
    const int held = h.memory.outstanding(c);
    const int lower = round == 0 ? 1 : held - 1;
    h.regs.write(reg::ctx(c, reg::kAxiLimit), uint32_t(lower));
    h.memory.limit[c] = lower;
    h.expect_reg(reg::ctx(c, reg::kAxiLimit), uint32_t(lower), "AXI_LIMIT");
    if (h.memory.outstanding(c) != held) h.env.fail("ctx=0: a read issued after AXI_LIMIT was lowered below its reads");
    h.info("axi_limit: AXI_LIMIT lowered to " + std::to_string(lower) + " with " + std::to_string(held) + " reads in flight");
    h.memory.hold[c] = false;
    h.wait_done(200000);
    h.regs.write(reg::ctx(c, reg::kAxiLimit), 8);
    h.memory.limit[c] = 8;
  }
  h.finish_clean(ctxs);
}

// ---------------------------------------------------------------------------
// Drain: no descriptor is read while DRAINING, and the drain waits for LLR credits

void test_rel_drain(Harness &h) {
  h.dec.window[0] = 8;
  h.start();
  auto log = watch_read_counts(h);
  const int victim = 0;
  std::vector<int> ctxs = {0, 1};
  // One LLR beat per vector, so an open block always needs more than the 8 credits granted
  h.setup(victim, setup_of(make_mode(h.build.nr_max, 4, 1, 4)));
  h.setup(1, setup_of(random_mode(h)));
  for (int round = 0; round < 2; round++) {
    for (int k = 0; k < 5; k++)
      for (int c : ctxs) h.send(c, h.env.uniform(30, 60), random_channel(h));
    h.env.wait_until([&] { return h.sb.open(victim); }, 100000, "the victim to be inside a block");
    h.dec.withhold[victim] = round == 0;
    // No doorbell of the estimator may land after the drain completes
    h.est.hold[victim] = true;
    h.env.wait_until([&] { return !h.est.doorbell_pending(victim); }, 2000, "the victim's doorbell");
    h.dec.aborts_expected[victim]++;
    const long aborts = h.dec.aborts[victim];
    long from = -1;
    long ring_reads = 0;
    h.regs.post_write(reg::ctx(victim, reg::kCtxCmd), reg::kCmdDrain, 0xF, [&] {
      from = h.env.cycle() + 1;
      ring_reads = log->ring_reads[victim];
    });
    h.env.wait_until([&] { return from >= 0; }, 2000, "the DRAIN write");
    h.env.run(1);
    ring_reads = log->ring_reads[victim];
    const uint32_t active = read_ctx(h, victim, reg::kCfgActive);
    if (round == 0) {
      h.env.run(6000);
      h.expect_reg(reg::ctx(victim, reg::kCtxState), reg::kDraining | (read_ctx(h, victim, reg::kCtxState) & 0xF00),
                   "CTX_STATE of a draining context whose sink withholds credits");
      if (h.dec.aborts[victim] != aborts) h.env.fail(ctx_name(victim) + ": drain completed with its LLR credits withheld");

      // A doorbell and a commit while DRAINING are undone at completion
      const uint32_t cons = read_ctx(h, victim, reg::kRingCons);
      h.regs.write(reg::ctx(victim, reg::kRingProd), cons);
      h.regs.write(reg::ctx(victim, reg::kCfg), h.cfg_word(make_mode(4, 2, 2, 4, 30, 90)));
      h.regs.write(reg::ctx(victim, reg::kCfgCommit), 1);
      h.expect_reg(reg::ctx(victim, reg::kCfgStatus), 1 | cons << 16, "CFG_STATUS after a commit while DRAINING");
      h.dec.withhold[victim] = false;
    }
    h.wait_state(victim, reg::kDisabled, 200000);
    h.env.wait_until([&] { return h.dec.aborts[victim] > aborts; }, 20000, "the drain's LLR abort");
    if (log->ring_reads[victim] != ring_reads)
      h.env.fail(ctx_name(victim) + ": " + std::to_string(log->ring_reads[victim] - ring_reads) +
                 " descriptor reads while DRAINING");
    const uint32_t evt = read_ctx(h, victim, reg::kEvent);
    if (!(evt & reg::kEvtDrainDone)) h.env.fail(ctx_name(victim) + ": EVENT.DRAIN_DONE not set, EVENT " + hex(evt));
    h.regs.write(reg::ctx(victim, reg::kEvent), evt);
    const long delivered = h.sb.blocks_done[victim];
    h.expect_reg(reg::ctx(victim, reg::kStatBlk), uint32_t(delivered), "STAT_BLK after the drain");
    h.expect_reg(reg::ctx(victim, reg::kStatQr), uint32_t(delivered), "STAT_QR after the drain");
    h.expect_reg(reg::ctx(victim, reg::kRingProd), 0, "RING_PROD after the drain");
    h.expect_reg(reg::ctx(victim, reg::kCfgStatus), 0, "CFG_STATUS after the drain");
    h.expect_reg(reg::ctx(victim, reg::kCfgActive), active, "CFG_ACTIVE after the drain");
    h.info("drain: round " + std::to_string(round) + ", " + std::to_string(delivered) + " blocks delivered");
    h.chan.discard(victim);
    h.est.restart(victim);
    h.est.hold[victim] = false;
    h.sb.allow_drop(victim);
    h.sb.flush(victim, "drain");
    h.sb.blocks_done[victim] = 0;
    clear_stats(h, victim);
    h.enable(victim);
  }
  // RESET of a DRAINING context: the reset completes, with RESET_DONE and no DRAIN_DONE
  for (int k = 0; k < 3; k++) h.send(victim, h.env.uniform(30, 60), random_channel(h));
  h.env.wait_until([&] { return h.sb.open(victim); }, 100000, "the victim to be inside a block");
  h.dec.withhold[victim] = true;
  h.dec.aborts_expected[victim]++;
  const long aborts = h.dec.aborts[victim];
  const long clears = h.chan.clears(victim);
  h.regs.write(reg::ctx(victim, reg::kCtxCmd), reg::kCmdDrain);
  h.env.run(3000);
  h.expect_reg(reg::ctx(victim, reg::kCtxState), reg::kDraining | (read_ctx(h, victim, reg::kCtxState) & 0xF00),
               "CTX_STATE of a draining context whose sink withholds credits");
  h.chan.discard(victim);
  h.est.hold[victim] = true;
  h.sb.allow_drop(victim);
  h.regs.write(reg::ctx(victim, reg::kCtxCmd), reg::kCmdReset);
  h.wait_state(victim, reg::kDisabled, 100000);
  h.env.wait_until([&] { return h.dec.aborts[victim] > aborts && h.chan.clears(victim) > clears; }, 20000,
                   "the abort and clear of the reset");
  const uint32_t evt = read_ctx(h, victim, reg::kEvent);
  if ((evt & (reg::kEvtResetDone | reg::kEvtDrainDone)) != reg::kEvtResetDone)
    h.env.fail(ctx_name(victim) + ": EVENT " + hex(evt) + " after a reset of a draining context, expected RESET_DONE alone");
  h.regs.write(reg::ctx(victim, reg::kEvent), evt);
  h.env.run(200);
  if (h.dec.aborts[victim] != aborts + 1) h.env.fail(ctx_name(victim) + ": more than one abort for a reset during a drain");
  h.sb.flush(victim, "context reset");
  h.est.restart(victim);
  h.est.hold[victim] = false;
  h.dec.withhold[victim] = false;
  clear_stats(h, victim);
  h.enable(victim);
  h.send(victim, 20, random_channel(h));
  h.finish_clean(ctxs);
}

// ---------------------------------------------------------------------------
// Ceiling share: a context alone with RATE[23:16] = 64 gets at most 25% of the slots plus 48

void test_rel_ceiling(Harness &h) {
  h.start();
  h.dec.window[0] = 4096;
  const Mode m = make_mode(4, 2, 0, 4);
  CtxSetup s = setup_of(m);
  s.ring_log2 = 6;
  s.axi_limit = 4;
  h.setup(0, s);
  const int ceiling = 64;
  h.regs.write(reg::ctx(0, reg::kRate), uint32_t(ceiling) << 16);
  auto times = VectorTimes::attach(h);
  times->track(0, m.llrs_per_vector());
  for (int k = 0; k < 30; k++) h.send(0, 100, random_channel(h));
  h.wait_done(400000);
  const std::vector<long> &t = times->cycles[0];
  // Every interval between two vector completions after the first block
  double worst = -1e9;
  long worst_n = 0, worst_slots = 0;
  for (size_t i = 100; i < t.size(); i++)
    for (size_t j = i; j < t.size(); j++) {
      const long n = long(j - i) + 1;
      const long slots = (t[j] - t[i]) / 4 + 1;
      const double excess = double(n) - double(slots) * ceiling / 256.0;
      if (excess > worst) {
        worst = excess;
        worst_n = n;
        worst_slots = slots;
      }
    }
  const double share = double(t.size() - 100) / (double(t.back() - t[100]) / 4.0);
  std::printf("ceiling: RATE ceiling %d/256 alone: %.2f%% of the slots over %zu vectors; worst interval %ld vectors "
              "in %ld slots, %.1f above the ceiling share (limit 48 plus 16 for the window edges)\n",
              ceiling, 100.0 * share, t.size() - 100, worst_n, worst_slots, worst);
  h.finish_clean({0});
  if (worst > 48 + 16) h.env.fail("a context above its ceiling share was served");
}

// ---------------------------------------------------------------------------
// A register access that meets a fault raised by hardware in one cycle.
//
// The victim's first descriptor read is held in memory and answers SLVERR when
// let go. With EVENT_EN set to FAULT alone, o_irq first rises in the cycle S in
// which EVENT.FAULT first shows set, so CTX_STATE first shows FAULTED in S-1
// and the fault is raised in S-2. Round 0 measures S from the error beat, and
// later rounds place a write so that it is performed at a chosen cycle P
// (accepted in P-1) relative to S:
//
// * W1C of EVENT.FAULT: performed in S-1, together with the set, the bit stays
//   set. Performed at S or later it clears the bit from P+1.
// * CTX_CMD RESET: performed in S-2, together with the fault, the reset wins, so
//   CTX_STATE never shows FAULTED and EVENT.FAULT is never set. Performed in S-1
//   it finds FAULTED and the event is set at S. Either way FAULT is 0 once the
//   reset completes.

void fault_race(Harness &h, bool reset_race) {
  h.start();
  h.regs.jitter = false;
  const int victim = 1;
  const uint32_t base = reg::ctx(victim, 0);
  CtxSetup s = setup_of(make_mode(4, 2, 0, 4));
  s.event_en = reg::kEvtFault;
  s.ring_log2 = 2;
  h.setup(victim, s);
  h.memory.latency_min = h.memory.latency_max = 2;
  // Every first descriptor after an enable sits in slot 0
  h.memory.inject_error(h.est.ring_base(victim), 16, 2);

  // Cycles relative to the release of the held read: the error beat is
  // accepted at beat_at (measured in round 0) and the write performed at write_at
  bool armed = false;
  long release = -1, err = -1, rise = -1, beat_at = -1, write_at = -1, read_at = -1;
  bool accepted = false;
  uint32_t read_value = 0;
  std::vector<int> irq;  // o_irq from the error beat on
  uint32_t wdata = 0, waddr = 0;
  h.env.every_cycle([&] {
    if (!armed) return;
    const Ports &p = h.env.ports();
    const long rel = h.env.cycle() - release;
    if (rel == -1) h.memory.hold[victim] = false;
    if (write_at >= 0 && rel == write_at - 2) h.regs.post_write(waddr, wdata);
    if (write_at >= 0 && rel == write_at - 1) accepted = p.s_awvalid && p.s_awready && p.s_wvalid && p.s_wready;
    if (read_at >= 0 && rel == read_at - 1) h.regs.post_read(base + reg::kCtxState, [&](uint32_t v) { read_value = v; });
    if (read_at >= 0 && rel == read_at) accepted = p.s_arvalid && p.s_arready;
    if (err < 0 && p.m_rvalid && p.m_rready && p.m_rresp >= 2) err = rel;
    if (err < 0) return;
    irq.push_back(p.irq);
    if (rise < 0 && p.irq) rise = rel;
  });

  // One error beat; returns 40 cycles after it
  auto run_round = [&](long write, long read = -1) {
    h.memory.hold[victim] = true;
    h.sb.allow_drop(victim);
    h.send(victim, 8, random_channel(h));
    h.sb.allow_drop(victim);
    h.env.wait_until([&] { return h.memory.outstanding(victim) > 0; }, 20000, "the victim's descriptor read");
    h.regs.wait_idle();
    h.env.run(20);
    err = rise = -1;
    accepted = false;
    irq.clear();
    write_at = write;
    read_at = read;
    release = h.env.cycle() + 20;
    armed = true;
    h.env.wait_until([&] { return err >= 0; }, 1000, "the error beat");
    h.env.run(40);
    armed = false;
    if (beat_at >= 0 && err != beat_at)
      h.env.fail("the error beat came " + std::to_string(err) + " cycles after the release, " + std::to_string(beat_at) +
                 " in round 0");
  };

  // Round 0 measures the cycles from the error beat to the rise of o_irq
  run_round(-1);
  if (rise < 0) h.env.fail(ctx_name(victim) + ": o_irq did not rise within 40 cycles of the error beat");
  beat_at = err;
  const long lead = rise - err;
  h.info(std::string(reset_race ? "reset_fault" : "w1c_race") + ": o_irq rose " + std::to_string(lead) +
         " cycles after the SLVERR beat");
  h.expect_reg(base + reg::kFault, reg::kFaultAxi, "FAULT after the error beat");
  restart_ctx(h, victim);

  // CTX_STATE first shows FAULTED at S-1: a read accepted in S-3 shows S-2, one in S-2 shows S-1
  for (int d : {-3, -2}) {
    run_round(-1, beat_at + lead + d);
    if (!accepted) h.env.fail("the CTX_STATE read planned for S" + std::to_string(d) + " was not accepted in its cycle");
    const uint32_t state = read_value & 7;
    const uint32_t want = d == -3 ? reg::kRunning : reg::kFaulted;
    h.info(std::string(reset_race ? "reset_fault" : "w1c_race") + ": CTX_STATE read accepted at S" + std::to_string(d) +
           " shows " + std::to_string(state));
    if (state != want)
      h.env.fail(ctx_name(victim) + ": CTX_STATE read accepted at S" + std::to_string(d) + " shows " + std::to_string(state) +
                 ", expected " + std::to_string(want) + ", since EVENT.FAULT is set one cycle after CTX_STATE first shows FAULTED");
    restart_ctx(h, victim);
  }

  const std::vector<int> offsets = reset_race ? std::vector<int>{-4, -3, -2, -1, 0} : std::vector<int>{-3, -2, -1, 0, 1, 2};
  std::vector<std::string> wrong;
  for (int d : offsets) {
    // d is P - S
    waddr = reset_race ? base + reg::kCtxCmd : base + reg::kEvent;
    wdata = reset_race ? reg::kCmdReset : reg::kEvtFault;
    if (reset_race) {
      h.chan.discard(victim);
      h.dec.aborts_expected[victim]++;
    }
    const long clears = h.chan.clears(victim);
    const long aborts = h.dec.aborts[victim];
    run_round(beat_at + lead + d);
    if (!accepted) h.env.fail("the write planned for " + std::to_string(d) + " cycles from S was not accepted in its cycle");
    const long seen_rise = rise < 0 ? -1 : rise - err;
    std::string irq_text;
    for (size_t i = 0; i < irq.size() && i < size_t(lead + 6); i++) irq_text += irq[i] ? '1' : '0';
    std::string outcome;
    if (!reset_race) {
      const uint32_t evt = h.regs.read(base + reg::kEvent) & reg::kEvtFault;
      // The bit stays set when the clear is performed before S
      const bool want_set = d <= -1;
      long high = 0;
      for (int x : irq) high += x;
      const long want_high = want_set ? long(irq.size()) - lead : d + 1;
      outcome = "EVENT.FAULT " + std::to_string(evt != 0) + ", o_irq rose at " + std::to_string(seen_rise) + " and was high " +
                std::to_string(high) + " cycles";
      if ((evt != 0) != want_set || seen_rise != lead || high != want_high)
        wrong.push_back("W1C performed at S" + std::string(d < 0 ? "" : "+") + std::to_string(d) + ": " + outcome +
                        ", expected EVENT.FAULT " + std::to_string(want_set) + ", a rise at " + std::to_string(lead) +
                        " and " + std::to_string(want_high) + " cycles high");
      h.expect_reg(base + reg::kFault, reg::kFaultAxi, "FAULT after the error beat");
      h.reset_ctx(victim, true);
    } else {
      // The reset wins when it is performed in S-2 or earlier
      const bool want_event = d >= -1;
      h.wait_state(victim, reg::kDisabled, 20000);
      h.env.wait_until([&] { return h.dec.aborts[victim] > aborts && h.chan.clears(victim) > clears; }, 20000,
                       "the LLR abort and sample-credit clear of the reset");
      h.chan.discard(victim);
      h.sb.flush(victim, "context reset");
      h.est.restart(victim);
      h.memory.error_cycle[victim] = -1;
      const uint32_t evt = h.regs.read(base + reg::kEvent);
      const uint32_t fault = h.regs.read(base + reg::kFault);
      outcome = "EVENT " + hex(evt) + ", FAULT " + hex(fault) + ", o_irq rose at " + std::to_string(seen_rise);
      if (!(evt & reg::kEvtResetDone)) h.env.fail(ctx_name(victim) + ": RESET_DONE not set after a reset near a fault, " + outcome);
      if (fault != 0) h.env.fail(ctx_name(victim) + ": FAULT not cleared by a reset near a fault, " + outcome);
      if (((evt & reg::kEvtFault) != 0) != want_event || (want_event ? seen_rise != lead : seen_rise >= 0))
        wrong.push_back("RESET performed at S" + std::to_string(d) + ": " + outcome + ", expected EVENT.FAULT " +
                        std::to_string(want_event) + (want_event ? " and a rise at " + std::to_string(lead) : " and no rise"));
      h.regs.write(base + reg::kEvent, evt);
      h.expect_reg(base + reg::kRingProd, 0, "RING_PROD after the reset");
      h.expect_reg(base + reg::kRingCons, 0, "RING_CONS after the reset");
    }
    h.info(std::string(reset_race ? "reset_fault" : "w1c_race") + ": write performed at S" + (d < 0 ? "" : "+") +
           std::to_string(d) + ": " + outcome + ", o_irq from the error beat " + irq_text);
    clear_stats(h, victim);
    h.enable(victim);
  }
  h.memory.clear_errors();
  h.send(victim, 20, random_channel(h));
  h.finish_clean({victim});
  for (const std::string &w : wrong) h.info(w);
  if (!wrong.empty()) h.env.fail(std::to_string(wrong.size()) + " outcomes differ from the concurrent-request rules (listed above)");
}

void test_rel_w1c_race(Harness &h) { fault_race(h, false); }
void test_rel_reset_fault(Harness &h) { fault_race(h, true); }

// ---------------------------------------------------------------------------
// STAT_CLR in the cycle a counter increments: the counter reads 0.
//
// A vector sent to a DISABLED context is dropped and counted in STAT_DROP. Reads
// placed one cycle apart find the first cycle I in which the count shows, so the
// increment happens in I-1. A STAT_CLR performed in P clears from P+1, so the
// count ends at 1 when P is I-2 or earlier and at 0 from P = I-1 on.

void test_rel_statclr_race(Harness &h) {
  h.start();
  h.regs.jitter = false;
  const int ctx = 2 % h.num_ctx;
  const uint32_t addr = reg::ctx(ctx, reg::kStatDrop);
  SampleVector probe;
  probe.ctx = ctx;
  probe.first = probe.last = true;

  // Actions relative to t0, the cycle the probe is forced in
  long t0 = -1, second_beat = -1, read_accept = -1, write_accept = -1;
  long read_rel = -100, write_rel = -100;
  bool read_ok = false, write_ok = false;
  uint32_t read_value = 0;
  h.env.every_cycle([&] {
    if (t0 < 0) return;
    const Ports &p = h.env.ports();
    const long rel = h.env.cycle() - t0;
    if (rel == 0) h.chan.force(probe);
    if (p.smp_tvalid && p.smp_tready && int(p.smp_tdest) == ctx && p.smp_tuser == 0) second_beat = rel;
    if (rel == read_rel - 1)
      h.regs.post_read(addr, [&](uint32_t v) { read_value = v; });
    if (rel == write_rel - 1) h.regs.post_write(reg::ctx(ctx, reg::kStatClr), 1);
    if (rel == read_accept) read_ok = p.s_arvalid && p.s_arready;
    if (rel == write_accept) write_ok = p.s_awvalid && p.s_awready && p.s_wvalid && p.s_wready;
  });
  auto round = [&](long read_at, long write_at) {
    h.regs.write(reg::ctx(ctx, reg::kStatClr), 1);
    h.regs.wait_idle();
    h.env.run(10);
    read_rel = read_at;  // the read is accepted at read_at and shows read_at + 1
    write_rel = write_at;
    read_accept = read_at;
    write_accept = write_at;
    read_ok = write_ok = false;
    second_beat = -1;
    t0 = h.env.cycle() + 12;
    h.env.run(80);
    h.regs.wait_idle();
    t0 = -1;
    if (second_beat != 2) h.env.fail("the probe's second beat was accepted at " + std::to_string(second_beat) + ", expected 2");
    if (read_at > -100 && !read_ok) h.env.fail("the STAT_DROP read was not accepted in its planned cycle");
    if (write_at > -100 && !write_ok) h.env.fail("the STAT_CLR write was not accepted in its planned cycle");
  };

  // First cycle the count shows
  long shows = -1;
  for (long at = 0; at < 40 && shows < 0; at++) {
    round(at - 1, -100);
    if (read_value > 1) h.env.fail("STAT_DROP read " + std::to_string(read_value) + " after one dropped vector");
    if (read_value == 1) shows = at;
  }
  if (shows < 0) h.env.fail("STAT_DROP did not count the dropped vector within 40 cycles");
  h.info("statclr_race: STAT_DROP first shows the dropped vector " + std::to_string(shows) + " cycles after the probe was forced");

  std::vector<std::string> wrong;

  // A clear followed at once by a read: the read shows 0 from the cycle after the clear is performed
  {
    round(-100, -100);
    long waccept = -1, raccept = -1;
    bool tracking = true;
    h.env.every_cycle([&] {
      if (!tracking) return;
      const Ports &p = h.env.ports();
      if (p.s_awvalid && p.s_awready && p.s_awaddr == reg::ctx(ctx, reg::kStatClr)) waccept = h.env.cycle();
      if (p.s_arvalid && p.s_arready && p.s_araddr == addr) raccept = h.env.cycle();
    });
    uint32_t v = 99;
    h.regs.post_write(reg::ctx(ctx, reg::kStatClr), 1);
    h.regs.post_read(addr, [&](uint32_t x) { v = x; });
    h.regs.wait_idle();
    tracking = false;
    // The clear is performed in waccept + 1 and shows from waccept + 2; the read shows raccept + 1
    const long gap = raccept + 1 - (waccept + 2);
    h.info("statclr_race: a read accepted " + std::to_string(raccept - waccept) + " cycles after the STAT_CLR write shows " +
           std::to_string(v));
    if (gap >= 0 && v != 0)
      wrong.push_back("a read accepted " + std::to_string(raccept - waccept) + " cycles after a STAT_CLR write shows " +
                      std::to_string(v) + ", expected 0");
  }

  for (long p = shows - 6; p <= shows; p++) {
    // Performed in p, so accepted in p - 1
    round(-100, p - 1);
    const uint32_t v = h.regs.read(addr);
    const uint32_t want = p <= shows - 2 ? 1 : 0;
    h.info("statclr_race: STAT_CLR performed at I" + std::to_string(p - shows) + ": STAT_DROP " + std::to_string(v) +
           ", expected " + std::to_string(want));
    if (v != want)
      wrong.push_back("STAT_CLR performed at I" + std::to_string(p - shows) + " left STAT_DROP " + std::to_string(v) +
                      ", expected " + std::to_string(want));
  }
  for (const std::string &w : wrong) h.info(w);
  if (!wrong.empty()) h.env.fail(std::to_string(wrong.size()) + " outcomes differ from the STAT_CLR rule (listed above)");
}

// ---------------------------------------------------------------------------
// Descriptors are read in order, and only below the RING_PROD in force

void test_rel_prod_in_force(Harness &h) {
  h.start();
  h.regs.jitter = false;
  h.memory.latency_min = 1;
  h.memory.latency_max = 4;
  const int victim = 0;
  CtxSetup s = setup_of(make_mode(4, 2, 0, 4));
  s.ring_log2 = 3;
  s.axi_limit = 8;
  h.setup(victim, s);
  const uint32_t prod_addr = reg::ctx(victim, reg::kRingProd);
  const uint64_t ring = h.est.ring_base(victim);
  const int entries = h.est.ring_entries(victim);

  // (cycle from which a value is in force, value)
  std::vector<std::pair<long, uint16_t>> prods = {{0, 0}};
  uint16_t next = 0;
  long reads = 0, gated = 0, least = 1 << 30, last_read = -1;
  h.env.every_cycle([&] {
    const Ports &p = h.env.ports();
    const long now = h.env.cycle();
    if (p.s_awvalid && p.s_awready && p.s_wvalid && p.s_wready && p.s_awaddr == prod_addr)
      prods.push_back({now + 2, uint16_t(p.s_wdata)});
    if (!(p.m_arvalid && p.m_arready) || p.m_araddr < ring || p.m_araddr >= ring + 16 * uint64_t(entries)) return;
    uint16_t in_force = 0;
    long since = 0;
    for (const auto &e : prods)
      if (e.first <= now) {
        in_force = e.second;
        since = e.first;
      }
    const int slot = int((p.m_araddr - ring) / 16);
    if (slot != next % entries)
      h.env.fail("descriptor read of slot " + std::to_string(slot) + ", expected descriptor " + std::to_string(next) +
                 " in slot " + std::to_string(next % entries));
    if (uint16_t(in_force - next) == 0 || uint16_t(in_force - next) > entries)
      h.env.fail("descriptor " + std::to_string(next) + " read with RING_PROD " + std::to_string(in_force) + " in force");
    // A read of the newest descriptor whose doorbell came after the previous read waited for it
    if (uint16_t(in_force - next) == 1 && since > last_read) {
      gated++;
      least = std::min(least, now - since);
    }
    last_read = now;
    reads++;
    next++;
  });
  // One short block at a time, so that doorbells and descriptor reads meet
  bool feeding = true;
  int sent = 0;
  h.env.every_cycle([&] {
    if (feeding && h.est.unposted(victim) == 0 && !h.est.doorbell_pending(victim) && h.env.chance(0.2) &&
        h.sb.pending(victim) < 6) {
      h.send(victim, h.env.uniform(1, 3), random_channel(h));
      sent++;
    }
  });
  h.env.wait_until([&] { return sent >= 150; }, 400000, "150 blocks to be posted");
  feeding = false;
  h.finish_clean({victim});
  h.info("prod_in_force: " + std::to_string(reads) + " descriptor reads in order, " + std::to_string(gated) +
         " of them waited for their doorbell, the closest " + std::to_string(least) +
         " cycles after the new RING_PROD was in force");
  if (gated < 50) h.env.fail("fewer than 50 descriptor reads waited for their doorbell, so the rule was hardly exercised");
}

// ---------------------------------------------------------------------------
// CFG_COMMIT in the cycle the pending descriptor is read.
//
// A commit of mode X is pending for descriptor k, descriptor k is posted and
// its read held in memory, and the shadow holds mode Y. Before the read a commit
// of Y meets RING_PROD k+1 against PENDING_IDX k and is rejected with CFG_BUSY.
// After the read nothing is pending, so it becomes pending for descriptor k+1.
// Reads placed one cycle apart find the first cycle C in which PENDING shows 0,
// so the read takes place in C-1, and a commit performed in C-1 is checked
// against the state after the read.

void test_rel_commit_race(Harness &h) {
  h.start();
  h.regs.jitter = false;
  h.memory.latency_min = h.memory.latency_max = 2;
  const int victim = 0;
  const uint32_t base = reg::ctx(victim, 0);
  const Mode modes[2] = {make_mode(4, 2, 0, 4, 16, 127), make_mode(std::min(6, h.build.nr_max), 2, 1, 4, 20, 100)};
  h.setup(victim, setup_of(modes[1]));

  bool armed = false;
  long release = -1, desc_done = -1, write_at = -1, read_at = -1;
  bool accepted = false;
  uint32_t read_value = 0;
  h.memory.on_read_done = [&](int ctx, uint64_t addr, uint64_t, long cycle) {
    const uint64_t ring = h.est.ring_base(victim);
    if (armed && ctx == victim && addr >= ring && addr < ring + 16 * uint64_t(h.est.ring_entries(victim)))
      desc_done = cycle - release;
  };
  h.env.every_cycle([&] {
    if (!armed) return;
    const Ports &p = h.env.ports();
    const long rel = h.env.cycle() - release;
    if (rel == -1) h.memory.hold[victim] = false;
    if (write_at > -100 && rel == write_at - 2) h.regs.post_write(base + reg::kCfgCommit, 1);
    if (write_at > -100 && rel == write_at - 1) accepted = p.s_awvalid && p.s_awready && p.s_wvalid && p.s_wready;
    if (read_at > -100 && rel == read_at - 1) h.regs.post_read(base + reg::kCfgStatus, [&](uint32_t v) { read_value = v; });
    if (read_at > -100 && rel == read_at) accepted = p.s_arvalid && p.s_arready;
  });

  int next_mode = 0;
  long desc_at = -1;
  // Commits X pending, posts its block with the read held and lets it go; returns RING_PROD
  auto round = [&](long write, long read) -> uint16_t {
    const Mode &x = modes[next_mode];
    const Mode &y = modes[1 - next_mode];
    h.env.wait_until([&] { return h.sb.pending(victim) == 0; }, 100000, "the previous block");
    h.memory.hold[victim] = true;
    if (h.commit(victim, x)) h.env.fail(ctx_name(victim) + ": commit of X rejected");
    const uint16_t k = h.est.prod(victim);
    h.expect_reg(base + reg::kCfgStatus, 1 | uint32_t(k) << 16, "CFG_STATUS with X pending");
    h.send(victim, 8, random_channel(h));
    h.env.wait_until([&] { return h.memory.outstanding(victim) > 0; }, 20000, "the descriptor read");
    h.env.wait_until([&] { return !h.est.doorbell_pending(victim); }, 2000, "the doorbell");
    h.regs.write(base + reg::kCfg, h.cfg_word(y));
    h.regs.write(base + reg::kCfgClamp, uint32_t(y.clamp));
    h.regs.wait_idle();
    h.env.run(20);
    accepted = false;
    desc_done = -1;
    write_at = write;
    read_at = read;
    release = h.env.cycle() + 20;
    armed = true;
    h.env.run(100);
    armed = false;
    if (desc_done < 0) h.env.fail("the held descriptor read did not finish");
    if (desc_at >= 0 && desc_done != desc_at)
      h.env.fail("the descriptor read finished " + std::to_string(desc_done) + " cycles after its release, " +
                 std::to_string(desc_at) + " in the first round");
    desc_at = desc_done;
    if ((write > -100 || read > -100) && !accepted) h.env.fail("an access was not accepted in its planned cycle");
    return uint16_t(k + 1);
  };

  // First cycle CFG_STATUS shows PENDING clear
  long clear_at = -1;
  for (long j = 0; j < 40 && clear_at < 0; j++) {
    round(-1000, desc_at < 0 ? j : desc_at + j - 4);
    if (!(read_value & 1)) clear_at = (desc_at < 0 ? j : desc_at + j - 4) + 1;
    next_mode = 1 - next_mode;
  }
  if (clear_at < 0) h.env.fail("CFG_STATUS.PENDING did not clear within 40 cycles of the descriptor read");
  h.info("commit_race: the descriptor read finished " + std::to_string(desc_at) + " cycles after its release and PENDING "
         "first shows clear at " + std::to_string(clear_at));

  std::vector<std::string> wrong;
  for (int d = -3; d <= 1; d++) {
    const long p = clear_at - 1 + d;
    const Mode &x = modes[next_mode];
    const Mode &y = modes[1 - next_mode];
    const uint16_t prod = round(p, -1000);
    h.env.run(20);
    const uint32_t evt = h.regs.read(base + reg::kEvent) & (reg::kEvtCfgBusy | reg::kEvtCfgErr);
    const uint32_t status = h.regs.read(base + reg::kCfgStatus);
    const uint32_t active = h.regs.read(base + reg::kCfgActive);
    const bool after = d >= 0;
    const uint32_t want_evt = after ? 0 : reg::kEvtCfgBusy;
    const uint32_t want_status = after ? 1 | uint32_t(prod) << 16 : 0;
    const std::string text = "commit performed at C" + std::to_string(d - 1) + ": EVENT " + hex(evt) + ", CFG_STATUS " +
                             hex(status) + ", CFG_ACTIVE " + hex(active);
    h.info("commit_race: " + text);
    if (evt != want_evt || status != want_status || active != h.cfg_word(x))
      wrong.push_back(text + ", expected EVENT " + hex(want_evt) + ", CFG_STATUS " + hex(want_status) + ", CFG_ACTIVE " +
                      hex(h.cfg_word(x)));
    h.regs.write(base + reg::kEvent, 0x18);
    // The harness binds Y to the next block when it is pending
    if (status & 1) {
      if (h.commit(victim, y)) h.env.fail(ctx_name(victim) + ": a replacing commit of Y rejected");
      next_mode = 1 - next_mode;
    }
  }
  h.send(victim, 20, random_channel(h));
  h.finish_clean({victim});
  for (const std::string &w : wrong) h.info(w);
  if (!wrong.empty()) h.env.fail(std::to_string(wrong.size()) + " outcomes differ from the commit rule (listed above)");
}

// ---------------------------------------------------------------------------
// LLR credits 65535 beats ahead: more than 32,768 beats leave on one grant

void test_rel_llr_credit_max(Harness &h) {
  h.dec.window[0] = 65535;
  h.start();
  const Mode m = make_mode(h.build.nr_max, h.build.nt_max, 2, 4);
  CtxSetup s = setup_of(m);
  s.ring_log2 = 6;
  s.axi_limit = 4;
  h.setup(0, s);
  h.env.wait_until([&] { return h.dec.granted(0) == 65535; }, 2000, "65535 beats of credit");
  h.dec.withhold[0] = true;
  const long want = 32768 + 2048;
  long beats = 0;
  while (beats < want) {
    const int len = 200;
    h.send(0, len, random_channel(h, 10, 25));
    beats += (len * m.llrs_per_vector() + 15) / 16;
  }
  h.wait_done(2000000);
  h.info("llr_credit_max: " + std::to_string(h.dec.beats[0]) + " beats on one grant of 65535, " +
         std::to_string(h.dec.granted(0)) + " credits left");
  if (h.dec.beats[0] != beats || h.dec.granted(0) != 65535 - beats)
    h.env.fail("ctx=0: " + std::to_string(h.dec.beats[0]) + " beats sent, expected " + std::to_string(beats));
  h.finish_clean({0});
}

// ---------------------------------------------------------------------------
// Ring indices past 65535 on the largest ring: RING_PROD and RING_CONS wrap,
// the ring wraps 16 times, and nothing faults

void test_rel_index_wrap(Harness &h) {
  h.start();
  CtxSetup s = setup_of(make_mode(4, 2, 0, 4));
  s.ring_log2 = 12;
  s.axi_limit = 4;
  h.setup(0, s);
  const long total = 65536 + 300;
  long sent = 0;
  h.env.every_cycle([&] {
    while (sent < total && h.sb.pending(0) < 48) {
      h.send(0, 2, random_channel(h, 10, 25));
      sent++;
    }
  });
  long shown = 0;
  while (sent < total) {
    h.env.run(10000);
    if (sent / 16384 != shown) {
      shown = sent / 16384;
      h.info("index_wrap: " + std::to_string(sent) + " blocks posted by cycle " + std::to_string(h.env.cycle()) +
             ", RING_CONS " + std::to_string(read_ctx(h, 0, reg::kRingCons)));
    }
  }
  h.finish_clean({0});
  h.info("index_wrap: " + std::to_string(total) + " blocks, RING_PROD and RING_CONS at " + std::to_string(h.est.prod(0)));
}

// ---------------------------------------------------------------------------
// Slot shares in every 16,384-cycle window, short enough for every run: two
// weighted contexts at 12:4, or one context committed to 25% with weight 1
// against three of weight 16. Both are counted from LLR vector completions.

void share_run(Harness &h, bool committed) {
  h.start();
  h.memory.latency_min = 10;
  h.memory.latency_max = 40;
  const Mode m = make_mode(4, 2, 0, 4);
  const std::vector<int> ctxs = committed ? std::vector<int>{0, 1, 2, 3} : std::vector<int>{0, 1};
  const std::vector<int> weights = committed ? std::vector<int>{1, 16, 16, 16} : std::vector<int>{12, 4};
  auto times = VectorTimes::attach(h);
  for (size_t i = 0; i < ctxs.size(); i++) {
    CtxSetup s = setup_of(m);
    s.weight = weights[i];
    s.ring_log2 = 5;
    s.axi_limit = 4;
    h.dec.window[ctxs[i]] = 4096;
    h.setup(ctxs[i], s);
    times->track(ctxs[i], m.llrs_per_vector());
  }
  if (committed) h.regs.write(reg::ctx(0, reg::kRate), 64);

  // Every context stays backlogged with 128-vector blocks
  bool feeding = true;
  h.env.every_cycle([&] {
    if (!feeding) return;
    for (int c : ctxs)
      while (h.sb.pending(c) < 3) h.send(c, 128, random_channel(h, 5, 20));
  });
  h.env.wait_until([&] {
    for (int c : ctxs)
      if (h.sb.blocks_done[c] < 1) return false;
    return true;
  }, 200000, "the first block of every context");
  const long from = h.env.cycle();
  h.env.run(4 * kShareWindow + 64);
  const long to = h.env.cycle();
  feeding = false;
  h.finish_clean(ctxs);

  int total = 0;
  for (int w : weights) total += w;
  bool ok = true;
  std::string text;
  for (size_t i = 0; i < ctxs.size(); i++) {
    const ShareRange r = vector_share(times->cycles[ctxs[i]], from, to);
    const double lo = r.lo, hi = r.hi;
    char line[160];
    if (committed && i == 0) {
      ok &= lo >= 0.25;
      std::snprintf(line, sizeof line, " ctx %d committed 25%%: %.2f%% to %.2f%%;", ctxs[i], 100 * lo, 100 * hi);
    } else {
      const double target = committed ? 0.75 / 3 : double(weights[i]) / total;
      if (!committed) ok &= lo >= target - 0.03 && hi <= target + 0.03;
      std::snprintf(line, sizeof line, " ctx %d weight %d target %.2f%%: %.2f%% to %.2f%%;", ctxs[i], weights[i],
                    100 * target, 100 * lo, 100 * hi);
    }
    text += line;
  }
  std::printf("%s: slot shares in 16,384-cycle windows every 16 cycles from %ld to %ld:%s\n",
              committed ? "committed" : "weights", from, to, text.c_str());
  if (!ok)
    h.env.fail(committed ? "the committed context got less than 25% of the slots in a window"
                         : "a slot share strayed more than 3 points from its weight share in a window");
}

void test_rel_weights(Harness &h) { share_run(h, false); }
void test_rel_committed(Harness &h) { share_run(h, true); }

// ---------------------------------------------------------------------------
// A context reset frees the context's egress and sample space

void test_rel_reset_frees(Harness &h) {
  const int c = 0, other = 1;
  h.dec.withhold[c] = true;
  h.dec.window[c] = 0;
  h.start();
  // QPSK Nt 2: a 16-vector group takes 2 words, so the 2-page reserve holds 16 groups
  const Mode m = make_mode(4, 2, 0, 4);
  const uint32_t base = reg::ctx(c, 0);
  h.regs.write(base + reg::kEgrRsv, 2);
  h.expect_reg(base + reg::kEgrRsv, 2, "EGR_RSV of 2 pages without shared pages");
  CtxSetup s = setup_of(m);
  s.smp_ceil = h.num_ctx * 128 / 16 - 4 * h.num_ctx;
  h.setup(c, s);
  h.setup(other, s);
  h.chan.hold[other] = true;
  h.est.hold[other] = true;

  // Each round fills the egress reserve and the sample space, then resets the context
  for (int round = 0; round < 2; round++) {
    // More than the egress reserve and the whole sample space take, so the context holds every shared page
    const int space = 16 * (4 + s.smp_ceil);
    for (int k = 0; k < (256 + space + 64) / 160 + 1; k++) h.send(c, 160, random_channel(h, 10, 25));
    uint32_t last = read_ctx(h, c, reg::kStatVec);
    long sent = h.chan.sent[c];
    for (int pass = 0;; pass++) {
      h.env.progress();
      h.env.run(2000);
      const uint32_t n = read_ctx(h, c, reg::kStatVec);
      if (n == last && h.chan.sent[c] == sent) break;
      last = n;
      sent = h.chan.sent[c];
      if (pass == 20) h.env.fail(ctx_name(c) + ": STAT_VEC still moving with its LLR credits withheld");
    }
    h.info("reset_frees: round " + std::to_string(round) + ", " + std::to_string(last) +
           " vectors detected into the 2-page egress reserve with no LLR credit, " + std::to_string(sent) +
           " vectors accepted");
    if (last != 256)
      h.env.fail(ctx_name(c) + ": " + std::to_string(last) + " vectors detected with no LLR credit, expected the 256 that "
                 "2 reserve pages hold" + (round ? " after a context reset freed them" : ""));
    if (h.dec.beats[c] != 0) h.env.fail(ctx_name(c) + ": LLR beat without a credit");

    // The other context, its descriptors held, gets the shared sample pages only once the reset frees them
    long other_before = 0;
    if (round == 1) {
      h.chan.hold[other] = false;
      for (int k = 0; k < 4; k++) h.send(other, 64, random_channel(h, 10, 25));
      h.env.run(3000);
      other_before = h.chan.sent[other];
      if (other_before >= 256)
        h.env.fail(ctx_name(other) + ": " + std::to_string(other_before) +
                   " vectors accepted beside a context that holds the shared sample pages");
    }
    h.reset_ctx(c, true);
    clear_stats(h, c);
    h.enable(c);
    if (round == 1) {
      h.env.wait_until([&] { return h.chan.sent[other] >= 256; }, 50000, "the other context to fill the freed pages");
      h.info("reset_frees: the other context took " + std::to_string(other_before) + " vectors before the reset and " +
             std::to_string(h.chan.sent[other]) + " after it");
    }
  }

  h.est.hold[other] = false;
  h.dec.withhold[c] = false;
  h.dec.window[c] = 256;
  h.send(c, 40, random_channel(h, 10, 25));
  h.finish_clean({c, other});
}

// ---------------------------------------------------------------------------
// Event timing at o_irq. CFG_ERR, CFG_BUSY and RSV_ERR are set from the cycle
// in which the write that raised them takes effect, two cycles after its
// address and data are accepted. DRAIN_DONE is set one cycle after CTX_STATE
// first shows DISABLED, found with reads placed after the drain's last beat.

void test_rel_event_timing(Harness &h) {
  const int d = 2;
  h.dec.withhold[d] = true;
  h.dec.window[d] = 0;
  h.start();
  h.regs.jitter = false;
  std::vector<std::string> wrong;

  uint32_t watch_addr = 0;
  long accept = -1, rise = -1;
  bool watching = false;
  h.env.every_cycle([&] {
    if (!watching) return;
    const Ports &p = h.env.ports();
    if (accept < 0 && p.s_awvalid && p.s_awready && p.s_wvalid && p.s_wready && p.s_awaddr == watch_addr)
      accept = h.env.cycle();
    if (accept >= 0 && rise < 0 && p.irq) rise = h.env.cycle();
  });
  auto timed_write = [&](int ctx, uint32_t offset, uint32_t data, uint32_t event, const std::string &what) {
    const uint32_t base = reg::ctx(ctx, 0);
    h.regs.wait_idle();
    h.env.run(4);
    if (h.env.ports().irq) h.env.fail("o_irq high before " + what);
    watch_addr = base + offset;
    accept = rise = -1;
    watching = true;
    h.regs.write(base + offset, data);
    h.env.run(10);
    watching = false;
    if (accept < 0) h.env.fail("the write of " + what + " was not seen on the port");
    const long lag = rise < 0 ? -1 : rise - accept;
    const uint32_t evt = h.regs.read(base + reg::kEvent);
    h.info("event_timing: " + what + ": o_irq rose " + std::to_string(lag) + " cycles after the write was accepted, EVENT " +
           hex(evt));
    if (lag != 2) wrong.push_back(what + ": o_irq rose " + std::to_string(lag) + " cycles after the write was accepted, expected 2");
    if (evt != event) wrong.push_back(what + ": EVENT " + hex(evt) + ", expected " + hex(event));
    if ((h.regs.read(reg::kIrqStatus) >> ctx & 1) == 0) wrong.push_back(what + ": IRQ_STATUS bit clear");
    h.regs.write(base + reg::kEvent, evt);
  };

  // CFG_ERR and RSV_ERR on a DISABLED context
  const int c = 1;
  h.regs.write(reg::ctx(c, reg::kEventEn), reg::kEvtCfgErr | reg::kEvtRsvErr);
  h.regs.write(reg::ctx(c, reg::kCfg), 0x10000203);  // NR 3
  timed_write(c, reg::kCfgCommit, 1, reg::kEvtCfgErr, "CFG_COMMIT of NR 3");
  timed_write(c, reg::kEgrRsv, 65, reg::kEvtRsvErr, "EGR_RSV of 65 pages");

  // CFG_BUSY: a commit pending for a posted descriptor that is not read yet
  const Mode x = make_mode(4, 2, 0, 4), y = make_mode(6, 2, 1, 4);
  CtxSetup s = setup_of(y);
  s.event_en = reg::kEvtCfgBusy;
  h.setup(c, s);
  h.regs.write(reg::kCtrl, 1);
  h.env.wait_until([&] { return (h.regs.read(reg::kStatus) & 1) != 0; }, 20000, "STATUS.QUIESCED");
  if (h.commit(c, x)) h.env.fail(ctx_name(c) + ": commit rejected");
  h.send(c, 10, random_channel(h));
  h.env.wait_until([&] { return h.est.unposted(c) == 0 && !h.est.doorbell_pending(c); }, 5000, "the doorbell");
  h.regs.write(reg::ctx(c, reg::kCfg), h.cfg_word(y));
  timed_write(c, reg::kCfgCommit, 1, reg::kEvtCfgBusy, "CFG_COMMIT behind a posted descriptor");
  h.regs.write(reg::kCtrl, 0);
  h.wait_done(100000);

  // DRAIN_DONE: the drain waits for two LLR beats that are granted at a chosen cycle
  CtxSetup sd = setup_of(x);
  sd.event_en = reg::kEvtDrainDone;
  h.setup(d, sd);
  long last_beat = -1, drain_rise = -1, lead = -1, read_at = -1;
  bool read_ok = false;
  uint32_t state = 0;
  bool draining = false;
  h.env.every_cycle([&] {
    if (!draining) return;
    const Ports &p = h.env.ports();
    const long now = h.env.cycle();
    if (p.llr_tvalid && p.llr_tready && int(p.llr_tid) == d && p.llr_tlast) last_beat = now;
    if (last_beat < 0) return;
    if (drain_rise < 0 && p.irq) drain_rise = now;
    if (read_at >= 0 && now == last_beat + read_at - 1)
      h.regs.post_read(reg::ctx(d, reg::kCtxState), [&](uint32_t v) { state = v; });
    if (read_at >= 0 && now == last_beat + read_at) read_ok = p.s_arvalid && p.s_arready;
  });
  for (int round = 0; round < 3; round++) {
    const uint32_t vec = read_ctx(h, d, reg::kStatVec);
    h.send(d, 8, random_channel(h));
    h.env.wait_until([&] { return h.chan.queued(d) == 0 && !h.chan.busy(); }, 5000, "the samples");
    for (int k = 0; read_ctx(h, d, reg::kStatVec) != vec + 8; k++) {
      if (k == 100) h.env.fail(ctx_name(d) + ": the 8 vectors were not detected");
      h.env.run(20);
    }
    h.dec.aborts_expected[d]++;
    const long aborts = h.dec.aborts[d];
    const long clears = h.chan.clears(d);
    h.regs.write(reg::ctx(d, reg::kCtxCmd), reg::kCmdDrain);
    h.env.run(200);
    h.expect_reg(reg::ctx(d, reg::kCtxState), reg::kDraining | (read_ctx(h, d, reg::kCtxState) & 0xF00),
                 "CTX_STATE of a drain waiting for LLR credits");
    h.regs.wait_idle();
    last_beat = drain_rise = -1;
    read_ok = false;
    read_at = round == 0 ? -1 : lead - 1 - round;  // shows lead - round
    if (round > 0 && read_at < 2) h.env.fail("o_irq rose too soon after the last beat to place a read before it");
    draining = true;
    h.dec.force_grant(d, 2);
    h.env.wait_until([&] { return drain_rise >= 0 && h.dec.aborts[d] > aborts && h.chan.clears(d) > clears; }, 5000,
                     "the end of the drain");
    h.env.run(10);
    draining = false;
    const long seen = drain_rise - last_beat;
    if (round == 0) {
      lead = seen;
      h.info("event_timing: o_irq rose " + std::to_string(lead) + " cycles after the drain's last LLR beat");
    } else {
      if (!read_ok) h.env.fail("the CTX_STATE read was not accepted in its planned cycle");
      if (seen != lead) h.env.fail("o_irq rose " + std::to_string(seen) + " cycles after the last beat, " + std::to_string(lead) + " before");
      const uint32_t shown = state & 7;
      const uint32_t want = round == 1 ? reg::kDisabled : reg::kDraining;
      h.info("event_timing: a CTX_STATE read showing the cycle " + std::to_string(round) + " before o_irq rose returned " +
             std::to_string(shown));
      if (shown != want)
        wrong.push_back("CTX_STATE " + std::to_string(round) + " cycles before DRAIN_DONE showed: " + std::to_string(shown) +
                        ", expected " + std::to_string(want));
    }
    const uint32_t evt = read_ctx(h, d, reg::kEvent);
    if (evt != reg::kEvtDrainDone) wrong.push_back("EVENT " + hex(evt) + " after a drain, expected DRAIN_DONE");
    h.regs.write(reg::ctx(d, reg::kEvent), evt);
    h.chan.discard(d);
    h.est.restart(d);
    clear_stats(h, d);
    h.enable(d);
  }
  h.dec.withhold[d] = false;
  h.dec.window[d] = 256;
  h.send(d, 20, random_channel(h));
  h.finish_clean({c, d});
  for (const std::string &w : wrong) h.info(w);
  if (!wrong.empty()) h.env.fail(std::to_string(wrong.size()) + " event timings differ from the specification (listed above)");
}

const TestRegistration r_desc_err("rel_desc_err", test_rel_desc_err);
const TestRegistration r_len_err("rel_len_err", test_rel_len_err);
const TestRegistration r_ring_err("rel_ring_err", test_rel_ring_err);
const TestRegistration r_smp_space("rel_smp_space", test_rel_smp_space);
const TestRegistration r_regs("rel_regs", test_rel_regs);
const TestRegistration r_quiesce("rel_quiesce", test_rel_quiesce);
const TestRegistration r_axi_limit("rel_axi_limit", test_rel_axi_limit);
const TestRegistration r_drain("rel_drain", test_rel_drain);
const TestRegistration r_ceiling("rel_ceiling", test_rel_ceiling);
const TestRegistration r_w1c_race("rel_w1c_race", test_rel_w1c_race);
const TestRegistration r_reset_fault("rel_reset_fault", test_rel_reset_fault);
const TestRegistration r_statclr_race("rel_statclr_race", test_rel_statclr_race);
const TestRegistration r_prod_in_force("rel_prod_in_force", test_rel_prod_in_force);
const TestRegistration r_commit_race("rel_commit_race", test_rel_commit_race);
const TestRegistration r_llr_credit_max("rel_llr_credit_max", test_rel_llr_credit_max);
const TestRegistration r_index_wrap("rel_index_wrap", test_rel_index_wrap);
const TestRegistration r_weights("rel_weights", test_rel_weights);
const TestRegistration r_committed("rel_committed", test_rel_committed);
const TestRegistration r_reset_frees("rel_reset_frees", test_rel_reset_frees);
const TestRegistration r_event_timing("rel_event_timing", test_rel_event_timing);

}  // namespace
}  // namespace tb
