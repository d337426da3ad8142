// Top-level environment: models, traffic generation and context bookkeeping
#include "tb_harness.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace tb {

namespace {

int k_code(int k) { return k == 4 ? 0 : k == 8 ? 1 : 2; }

}  // namespace

int64_t clip16(double v) { return int64_t(std::clamp(std::nearbyint(v), -32767.0, 32767.0)); }

int gray_bit(int s, int pam, int bits, int t) {
  const int i = (s + pam - 1) / 2;
  const int g = i ^ (i >> 1);
  return (g >> (bits - 1 - t)) & 1;
}

uint64_t channel_bytes(const jmd::Mode &m) { return (16 + 4 * uint64_t(m.nr * m.nt) + 15) & ~uint64_t(15); }

void fill_channel_block(std::vector<uint8_t> &bytes, const jmd::Mode &m, uint32_t nv,
                        const std::vector<std::vector<jmd::Cplx>> &h) {
  for (int i = 0; i < 4; i++) bytes[i] = uint8_t(nv >> (8 * i));
  for (int i = 0; i < m.nr; i++)
    for (int j = 0; j < m.nt; j++) {
      const size_t at = 16 + 4 * size_t(j * m.nr + i);
      const uint32_t word = uint32_t(uint16_t(h[i][j].re)) | uint32_t(uint16_t(h[i][j].im)) << 16;
      for (int k = 0; k < 4; k++) bytes[at + k] = uint8_t(word >> (8 * k));
    }
}

SampleVector sample_vector(int ctx, long block, int index, int len, const std::vector<jmd::Cplx> &y) {
  SampleVector sv;
  sv.ctx = ctx;
  sv.block = block;
  sv.index = index;
  sv.first = index == 0;
  sv.last = index == len - 1;
  for (int i = 0; i < 16; i++) sv.feeds[i] = uint32_t(uint16_t(y[i].re)) | uint32_t(uint16_t(y[i].im)) << 16;
  return sv;
}

Harness::Harness(Device &device, const std::string &test, uint64_t seed, const jmd::Build &b)
    : env(device, test, seed),
      build(b),
      num_ctx(b.num_ctx),
      regs(env),
      memory(env, b.num_ctx),
      chan(env, b.num_ctx),
      sb(env, b.num_ctx),
      dec(env, b.num_ctx, sb),
      est(env, regs, memory, b.num_ctx),
      apr(env, b.num_ctx),
      sent_counts(b.num_ctx),
      ctx_(b.num_ctx) {
  env.add(&chan);
  env.add(&memory);
  env.add(&dec);
  env.add(&apr);
  env.add(&regs);
  env.every_cycle([this] { est.tick(); });
  memory.set_checker(&est);
  sb.on_flagged_done = [this](int c) { apr.release(c); };
  chan.on_expect_credits = [this](int c) { apr.expect_credits(c); };
  env.watchdog(20000, [this] { return sb.pending() > 0 || chan.queued() > 0 || apr.queued() > 0; });
  env.describe = [this] { return describe(); };
  for (int c = 0; c < num_ctx; c++) {
    chan.credit_limit[c] = smp_space(c);
    apr.credit_limit[c] = apr_space(c);
  }
}

std::string Harness::describe() const {
  std::string text = "; waiting:";
  for (int c = 0; c < num_ctx; c++) {
    if (sb.pending(c) == 0 && chan.queued(c) == 0 && apr.queued(c) == 0) continue;
    const ExpectedBlock *head = sb.head(c);
    std::string open;
    if (sb.open(c))
      open = " (block " + std::to_string(head->id) + " open after " + std::to_string(head->offset / 16) + " of " +
             std::to_string((head->llrs.size() + 15) / 16) + " beats)";
    text += " [ctx " + std::to_string(c) + ": " + std::to_string(sb.pending(c)) + " blocks expected" + open + ", " + std::to_string(chan.queued(c)) + " vectors queued, " +
            std::to_string(chan.credits(c)) + " sample credits, " + std::to_string(apr.queued_beats(c)) +
            " a priori beats queued, " + std::to_string(apr.credits(c)) + " a priori credits, " +
            std::to_string(dec.granted(c)) +
            " LLR credits, descriptors " + std::to_string(est.unposted(c)) + " unposted, prod " +
            std::to_string(est.prod(c)) + ", " + std::to_string(memory.outstanding(c)) + " reads]";
  }
  return text;
}

void Harness::info(const std::string &text) const { std::printf("info: %s\n", text.c_str()); }

int Harness::smp_space(int ctx) const {
  const int pages = num_ctx * 128 / 16;
  const int shared = pages - 4 * num_ctx;
  const int ceil = ctx_[ctx].smp_ceil > 0 ? ctx_[ctx].smp_ceil : shared / 2;
  return 16 * (4 + ceil);
}

int Harness::apr_space(int ctx) const {
  const int ceil = ctx_[ctx].apr_ceil >= 0 ? ctx_[ctx].apr_ceil : apr_shared_pages() / 2;
  return 32 * (6 + ceil);
}

uint32_t Harness::cfg_word(const jmd::Mode &m) const {
  return uint32_t(m.nr) | uint32_t(m.nt) << 8 | uint32_t(m.mod) << 12 | uint32_t(k_code(m.k)) << 16 |
         uint32_t(m.llr_scale) << 24;
}

void Harness::expect_reg(uint32_t addr, uint32_t value, const std::string &name) {
  const uint32_t seen = regs.read(addr);
  if (seen != value) env.fail(name + " (" + hex(addr) + "): expected " + hex(value) + ", seen " + hex(seen));
}

void Harness::start() {
  env.reset(10);
  env.run(2);
  expect_reg(reg::kId, reg::kIdValue, "ID");
  const uint32_t caps = uint32_t(build.num_ctx) | uint32_t(build.nr_max) << 8 |
                        uint32_t(build.nt_max) << 16 | uint32_t(build.k_max) << 24 | reg::kCapsApri;
  expect_reg(reg::kCaps, caps, "CAPS");
}

void Harness::setup(int ctx, const CtxSetup &s) {
  const uint32_t base = reg::ctx(ctx, 0);
  const jmd::Mode &m = s.mode;
  regs.write(base + reg::kCfg, cfg_word(m));
  regs.write(base + reg::kCfgClamp, uint32_t(m.clamp));
  regs.write(base + reg::kCfgCommit, 1);
  expect_reg(base + reg::kCfgActive, cfg_word(m), "CFG_ACTIVE after a commit while disabled");
  expect_reg(base + reg::kCfgActClamp, uint32_t(m.clamp), "CFG_ACT_CLMP after a commit while disabled");
  expect_reg(base + reg::kCfgStatus, 0, "CFG_STATUS after a commit while disabled");

  // Rings sit at a random 16-byte offset, so some of them straddle a 4 KB line
  const int entries = 1 << s.ring_log2;
  uint64_t ring = 0x1000000000ull + (uint64_t(ctx) << 20) + 16 * uint64_t(env.uniform(0, 255));
  if (env.chance(0.5) && entries > 1)
    ring = (ring | 0xFFF) + 1 - 16 * uint64_t(env.uniform(1, entries - 1));
  regs.write(base + reg::kRingBaseLo, uint32_t(ring) & 0xFFFFFFF0u);
  regs.write(base + reg::kRingBaseHi, uint32_t(ring >> 32) & 0xFF);
  regs.write(base + reg::kRingSize, uint32_t(s.ring_log2));
  regs.write(base + reg::kAxiLimit, uint32_t(s.axi_limit));
  memory.limit[ctx] = s.axi_limit;
  regs.write(base + reg::kWeight, uint32_t(s.weight));
  if (s.smp_ceil >= 0) {
    regs.write(base + reg::kSmpCeil, uint32_t(s.smp_ceil));
    ctx_[ctx].smp_ceil = s.smp_ceil;
  }
  chan.credit_limit[ctx] = smp_space(ctx);
  if (s.apr_ceil >= 0) {
    regs.write(base + reg::kAprCeil, uint32_t(s.apr_ceil));
    ctx_[ctx].apr_ceil = s.apr_ceil;
  }
  apr.credit_limit[ctx] = apr_space(ctx);
  regs.write(base + reg::kEventEn, s.event_en);
  est.set_ring(ctx, ring, s.ring_log2);
  ctx_[ctx].mode = m;
  ctx_[ctx].desc = 0;
  enable(ctx);
}

void Harness::enable(int ctx) {
  chan.expect_credits(ctx);
  regs.write(reg::ctx(ctx, reg::kCtxCmd), reg::kCmdEnable);
  const uint32_t state = regs.read(reg::ctx(ctx, reg::kCtxState)) & 7;
  if (state != reg::kRunning)
    env.fail("ctx=" + std::to_string(ctx) + ": CTX_STATE " + std::to_string(state) + " after ENABLE");
}

uint32_t Harness::commit(int ctx, const jmd::Mode &m) {
  env.wait_until([&] { return est.unposted(ctx) == 0 && !est.doorbell_pending(ctx); }, 200000,
                 "descriptors to be posted before a commit");
  const uint32_t base = reg::ctx(ctx, 0);
  regs.write(base + reg::kEvent, reg::kEvtCfgErr | reg::kEvtCfgBusy);
  regs.write(base + reg::kCfg, cfg_word(m));
  regs.write(base + reg::kCfgClamp, uint32_t(m.clamp));
  regs.write(base + reg::kCfgCommit, 1);
  const uint32_t evt = regs.read(base + reg::kEvent) & (reg::kEvtCfgErr | reg::kEvtCfgBusy);
  if (evt == 0) ctx_[ctx].mode = m;
  if (evt) regs.write(base + reg::kEvent, evt);
  return evt;
}

std::vector<uint8_t> Harness::junk_bytes(size_t n) {
  std::vector<uint8_t> v(n);
  for (auto &x : v) x = uint8_t(env.rng()());
  return v;
}

namespace {

// One a priori LLR for a transmitted bit
int8_t draw_apriori(Env &env, Apri kind, int range, double mean, double scale, uint8_t bit) {
  switch (kind) {
    case Apri::none:
    case Apri::zero: return 0;
    case Apri::uniform: return int8_t(env.uniform(-range, range - 1));
    case Apri::gaussian: {
      std::normal_distribution<double> gauss(bit ? -mean : mean, std::sqrt(2.0 * mean));
      return int8_t(std::clamp(std::nearbyint(gauss(env.rng()) * scale), -128.0, 127.0));
    }
    case Apri::saturated: {
      const int pick = env.uniform(0, 3);
      if (pick == 3) return bit ? int8_t(env.chance(0.5) ? -127 : -128) : int8_t(127);
      return int8_t(pick == 0 ? 127 : pick == 1 ? -127 : -128);
    }
  }
  return 0;
}

}  // namespace

Block &Harness::send(int ctx, int len, const Channel &ch, Apri apri) {
  Block b;
  b.id = next_block_++;
  b.ctx = ctx;
  b.desc = ctx_[ctx].desc++;
  b.mode = ctx_[ctx].mode;
  b.len = len;
  const jmd::Mode &m = b.mode;
  auto &rng = env.rng();
  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5));

  // Channel
  const double hscale = ch.h_rms * 2048.0;
  b.h.assign(m.nr, std::vector<jmd::Cplx>(m.nt));
  for (auto &row : b.h)
    for (auto &e : row) e = jmd::Cplx{clip16(gauss(rng) * hscale), clip16(gauss(rng) * hscale)};
  if (!ch.h.empty()) {
    if (int(ch.h.size()) != m.nr || int(ch.h[0].size()) != m.nt)
      env.fail("fixed channel is not " + std::to_string(m.nr) + " x " + std::to_string(m.nt));
    b.h = ch.h;
  }
  if (!ch.y.empty() && int(ch.y.size()) != len)
    env.fail("fixed samples for " + std::to_string(ch.y.size()) + " vectors in a block of " + std::to_string(len));
  const double sigma2 = m.nt * ch.h_rms * ch.h_rms / std::pow(10.0, ch.snr_db / 10.0);
  const double nv_true = std::min(sigma2 * 4194304.0, 4294967295.0);
  b.nv = ch.nv_override >= 0 ? uint32_t(ch.nv_override) : uint32_t(std::llround(nv_true));

  // Channel block in memory
  std::vector<uint8_t> bytes = junk_bytes(channel_bytes(m));
  fill_channel_block(bytes, m, b.nv, b.h);
  b.channel_addr = est.place_channel(ctx, bytes);
  b.apri = apri != Apri::none;
  est.post(ctx, b.channel_addr, len, {}, b.apri);
  b.qr = jmd::sorted_qr(build, m, b.h, b.nv);

  // Vectors
  const int pam = m.pam();
  const int bits = m.bits_per_dim();
  const double noise = ch.noiseless ? 0.0 : std::sqrt(sigma2) * 2048.0;
  ExpectedBlock e;
  e.ctx = ctx;
  e.id = b.id;
  e.desc = b.desc;
  e.mode = m;
  e.len = len;
  e.apri = b.apri;
  e.llrs.reserve(size_t(len) * m.llrs_per_vector());

  // Each flagged block draws its own range, mean and scale, so that some a
  // priori LLRs are weak beside the channel and some dominate it. Unflagged
  // blocks draw nothing, to keep the stimulus of the other tests.
  int apri_range = 128;
  double apri_mean = 1.0, apri_scale = 8.0;
  if (b.apri) {
    const int ranges[3] = {4, 16, 128};
    apri_range = ranges[env.uniform(0, 2)];
    apri_mean = 0.2 + 6.0 * std::uniform_real_distribution<double>(0, 1)(rng);
    apri_scale = 2.0 + 14.0 * std::uniform_real_distribution<double>(0, 1)(rng);
  }
  b.y.resize(len);
  b.bits.resize(len);
  for (int v = 0; v < len; v++) {
    std::vector<int> sym(2 * m.nt);
    std::vector<uint8_t> vb(m.llrs_per_vector());
    for (int j = 0; j < m.nt; j++)
      for (int d = 0; d < 2; d++) {
        const int s = 2 * env.uniform(0, pam - 1) - (pam - 1);
        sym[2 * j + d] = s;
        if (ch.y.empty())
          for (int t = 0; t < bits; t++) vb[j * 2 * bits + d * bits + t] = uint8_t(gray_bit(s, pam, bits, t));
      }
    std::vector<jmd::Cplx> y(16);
    for (int i = 0; i < 16 && !ch.y.empty(); i++) y[i] = i < int(ch.y[v].size()) ? ch.y[v][i] : jmd::Cplx{};
    for (int i = 0; i < 16 && ch.y.empty(); i++) {
      if (i >= m.nr) {
        y[i] = jmd::Cplx{int64_t(int16_t(rng())), int64_t(int16_t(rng()))};
        continue;
      }
      double re = 0, im = 0;
      for (int j = 0; j < m.nt; j++) {
        const double xr = sym[2 * j] * kSymbolAmp[m.mod];
        const double xi = sym[2 * j + 1] * kSymbolAmp[m.mod];
        re += double(b.h[i][j].re) * xr - double(b.h[i][j].im) * xi;
        im += double(b.h[i][j].re) * xi + double(b.h[i][j].im) * xr;
      }
      re += gauss(rng) * noise;
      im += gauss(rng) * noise;
      y[i] = jmd::Cplx{clip16(re), clip16(im)};
    }

    chan.push(sample_vector(ctx, b.id, v, len, y));

    const std::vector<jmd::Cplx> ymodel(y.begin(), y.begin() + build.nr_max);
    std::vector<int8_t> llr;
    if (b.apri) {
      std::vector<int8_t> la(m.llrs_per_vector());
      for (size_t n = 0; n < la.size(); n++)
        la[n] = apri_value ? apri_value(b, v, int(n), vb[n])
                           : draw_apriori(env, apri, apri_range, apri_mean, apri_scale, vb[n]);
      b.apriori.insert(b.apriori.end(), la.begin(), la.end());
      llr = expect_apri_fn ? expect_apri_fn(b, ymodel, la) : jmd::detect(build, m, b.qr, ymodel, la);
    } else {
      llr = expect_fn ? expect_fn(b, ymodel) : jmd::detect(build, m, b.qr, ymodel);
    }
    e.llrs.insert(e.llrs.end(), llr.begin(), llr.end());
    b.y[v] = y;
    b.bits[v] = vb;
  }
  if (b.apri && queue_apriori) apr.push(ctx, b.id, b.apriori);
  sb.expect(std::move(e));
  sent_counts[ctx].vectors += len;
  sent_counts[ctx].blocks++;
  return blocks_[b.id] = std::move(b);
}

void Harness::wait_done(long limit, const std::string &what) {
  env.wait_until([this] {
    return sb.pending() == 0 && chan.queued() == 0 && !chan.busy() && apr.queued() == 0 && !apr.busy();
  }, limit, what);
}

void Harness::wait_state(int ctx, int state, long limit) {
  const long start = env.cycle();
  while (true) {
    const uint32_t s = regs.read(reg::ctx(ctx, reg::kCtxState)) & 7;
    if (int(s) == state) return;
    if (env.cycle() - start > limit)
      env.fail("ctx=" + std::to_string(ctx) + ": CTX_STATE still " + std::to_string(s) + " after " +
               std::to_string(limit) + " cycles, waiting for " + std::to_string(state));
    env.run(32);
  }
}

void Harness::reset_ctx(int ctx, bool lose_blocks) {
  chan.discard(ctx);
  apr.discard(ctx);
  est.hold[ctx] = true;
  if (lose_blocks) sb.allow_drop(ctx);
  dec.aborts_expected[ctx]++;
  const long clears = chan.clears(ctx);
  const long apr_clears = apr.clears(ctx);
  const long aborts = dec.aborts[ctx];
  regs.write(reg::ctx(ctx, reg::kCtxCmd), reg::kCmdReset);
  wait_state(ctx, reg::kDisabled, 100000);
  env.wait_until([&] {
    return dec.aborts[ctx] > aborts && chan.clears(ctx) > clears && apr.clears(ctx) > apr_clears;
  }, 20000, "the LLR abort and the sample and a priori credit clears of context " + std::to_string(ctx) + "'s reset");
  sb.flush(ctx, "context reset");
  est.restart(ctx);
  est.hold[ctx] = false;
  memory.error_cycle[ctx] = -1;
  ctx_[ctx].desc = 0;

  const uint32_t base = reg::ctx(ctx, 0);
  const uint32_t evt = regs.read(base + reg::kEvent);
  if (!(evt & reg::kEvtResetDone))
    env.fail("ctx=" + std::to_string(ctx) + ": EVENT.RESET_DONE not set after the reset, EVENT " + hex(evt));
  regs.write(base + reg::kEvent, evt);
  expect_reg(base + reg::kFault, 0, "FAULT after a context reset");
  expect_reg(base + reg::kRingProd, 0, "RING_PROD after a context reset");
  expect_reg(base + reg::kRingCons, 0, "RING_CONS after a context reset");
  expect_reg(base + reg::kCfgStatus, 0, "CFG_STATUS after a context reset");
}

void Harness::drain_ctx(int ctx) {
  dec.aborts_expected[ctx]++;
  const long clears = chan.clears(ctx);
  const long apr_clears = apr.clears(ctx);
  const long aborts = dec.aborts[ctx];
  regs.write(reg::ctx(ctx, reg::kCtxCmd), reg::kCmdDrain);
  const long sent = chan.sent[ctx];
  wait_state(ctx, reg::kDisabled, 200000);
  info("drain of context " + std::to_string(ctx) + " complete at cycle " + std::to_string(env.cycle()) + ", " +
       std::to_string(chan.sent[ctx] - sent) + " vectors sent while draining, " +
       std::to_string(chan.credits(ctx)) + " credits left");
  env.wait_until([&] {
    return dec.aborts[ctx] > aborts && chan.clears(ctx) > clears && apr.clears(ctx) > apr_clears;
  }, 20000, "the LLR abort and the sample and a priori credit clears of context " + std::to_string(ctx) + "'s drain");
  chan.discard(ctx);
  apr.discard(ctx);
  est.restart(ctx);
  ctx_[ctx].desc = 0;
  const uint32_t base = reg::ctx(ctx, 0);
  const uint32_t evt = regs.read(base + reg::kEvent);
  if (!(evt & reg::kEvtDrainDone))
    env.fail("ctx=" + std::to_string(ctx) + ": EVENT.DRAIN_DONE not set after the drain, EVENT " + hex(evt));
  regs.write(base + reg::kEvent, evt);
  expect_reg(base + reg::kRingProd, 0, "RING_PROD after a drain");
  expect_reg(base + reg::kRingCons, 0, "RING_CONS after a drain");
}

void Harness::check_stats(int ctx, long vectors, long blocks, long qr, long drop, long proto) {
  const uint32_t base = reg::ctx(ctx, 0);
  const std::string who = "ctx=" + std::to_string(ctx) + " ";
  expect_reg(base + reg::kStatVec, uint32_t(vectors), who + "STAT_VEC");
  expect_reg(base + reg::kStatBlk, uint32_t(blocks), who + "STAT_BLK");
  expect_reg(base + reg::kStatQr, uint32_t(qr), who + "STAT_QR");
  expect_reg(base + reg::kStatDrop, uint32_t(drop), who + "STAT_DROP");
  expect_reg(base + reg::kStatProto, uint32_t(proto), who + "STAT_PROTO");
}

void Harness::finish_clean(const std::vector<int> &ctxs) {
  wait_done(400000);
  env.wait_until([this] { return memory.outstanding() == 0 && regs.idle(); }, 20000,
                 "reads and register accesses to finish");
  for (int c : ctxs) {
    const uint32_t base = reg::ctx(c, 0);
    const std::string who = "ctx=" + std::to_string(c) + " ";
    check_stats(c, sent_counts[c].vectors, sent_counts[c].blocks, sent_counts[c].blocks, 0, 0);
    expect_reg(base + reg::kStatAprDrop, uint32_t(sent_counts[c].apr_drop), who + "STAT_APR_DROP");
    expect_reg(base + reg::kStatAprLen, uint32_t(sent_counts[c].apr_len), who + "STAT_APR_LEN");
    expect_reg(base + reg::kFault, 0, who + "FAULT");
    expect_reg(base + reg::kEvent, 0, who + "EVENT");
    expect_reg(base + reg::kCtxState, reg::kRunning | uint32_t(regs.read(base + reg::kCtxState) & 0xF00),
               who + "CTX_STATE");
    const uint16_t cons = uint16_t(regs.read(base + reg::kRingCons));
    if (cons != est.prod(c))
      env.fail(who + "RING_CONS " + std::to_string(cons) + " after every block left, RING_PROD " +
               std::to_string(est.prod(c)));
    // Once every stored beat is read out, the credit is the reserve less the
    // beats of the open page. A source that never saw a grant (the stand-in) is skipped.
    const int settled = 6 * 32 - int(apr.since_clear[c] % 32);
    if (apr.credit_total[c] > 0 && apr.credits(c) != settled)
      env.fail(who + std::to_string(apr.credits(c)) + " a priori credits unspent after every block left, expected " +
               std::to_string(settled) + " with " + std::to_string(apr.since_clear[c]) + " beats stored since the last clear");
  }
  expect_reg(reg::kIrqStatus, 0, "IRQ_STATUS");
  if (env.ports().irq) env.fail("o_irq high with no event set");
}

std::shared_ptr<VectorTimes> VectorTimes::attach(Harness &h) {
  std::shared_ptr<VectorTimes> times(new VectorTimes(h.num_ctx));
  Env &env = h.env;
  env.every_cycle([times, &env] { times->beat(env.ports(), env.cycle()); });
  return times;
}

void VectorTimes::beat(const Ports &p, long cycle) {
  if (!p.rst_n || !p.llr_tvalid || !p.llr_tready) return;
  const int c = int(p.llr_tid);
  if (c >= int(lpv_.size()) || lpv_[c] == 0) return;
  llrs_[c] += __builtin_popcount(p.llr_tkeep);
  while (long(cycles[c].size() + 1) * lpv_[c] <= llrs_[c]) {
    cycles[c].push_back(cycle);
    all.push_back({cycle, c});
  }
}

}  // namespace tb
