// Soak test: every context busy at once with lifecycle events, faults and backpressure
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iterator>
#include <numeric>
#include <string>

#include "tb_tests.h"

namespace tb {

using jmd::Mode;

namespace {

constexpr int kQrMax = 384;     // sorted QR with write-back, cycles
constexpr int kIssueToLast = 400;
constexpr double kTreadyLowest = 0.5;

// Plusargs are read from the command line of the process, because the test
// files are also linked into the self test, which has no Verilator context.
long plusarg_long(const std::string &name, long fallback) {
  std::ifstream in("/proc/self/cmdline", std::ios::binary);
  const std::string all((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  const std::string key = "+" + name + "=";
  size_t at = 0;
  while (at < all.size()) {
    const size_t end = all.find('\0', at);
    const std::string arg = all.substr(at, end == std::string::npos ? std::string::npos : end - at);
    if (arg.compare(0, key.size(), key) == 0) return std::strtol(arg.c_str() + key.size(), nullptr, 10);
    if (end == std::string::npos) break;
    at = end + 1;
  }
  return fallback;
}


enum class Phase { running, armed, stopped, resetting, draining };

// One wait of an owed context for an LLR beat
struct Wait {
  long cycles = 0;
  long bound = 1;
  long cycle = 0;
  int ctx = -1;
};

std::string wait_text(const Wait &w) {
  if (w.ctx < 0) return "none";
  return std::to_string(w.cycles) + " cycles (ctx " + std::to_string(w.ctx) + ", up to cycle " + std::to_string(w.cycle) +
         ", bound " + std::to_string(w.bound) + ")";
}

struct Armed {
  int ctx;
  uint64_t addr;
  uint64_t bytes;
  int resp;
};

// A tdest_mismatch violation may be counted on either of its two contexts
struct Ambiguous {
  int a, b;
  bool live_a = true, live_b = true;
};

class Soak {
 public:
  explicit Soak(Harness &harness) : h(harness), env(harness.env), n(harness.num_ctx) {
    phase.assign(n, Phase::running);
    feeding.assign(n, false);
    reserve.assign(n, 3);
    weight.assign(n, 1);
    rate.assign(n, 0);
    ceiling.assign(n, 0);
    base_window.assign(n, 256);
    violator.assign(n, false);
    owed_since.assign(n, -1);
    deadline.assign(n, 0);
    bound.assign(n, 0);
    closed.assign(n, false);
    last_sent.assign(n, {-1, -1});
    withhold_until.assign(n, -1);
    trickle_until.assign(n, -1);
    proto.assign(n, 0);
    blocks_at_clear.assign(n, 0);
    vectors_at_clear.assign(n, 0);
    may_irq.assign(n, false);
    was_committed.assign(n, false);
    epoch_before.assign(n, 0);
    aborts_before.assign(n, 0);
    clears_before.assign(n, 0);
    stop_cycle.assign(n, 0);
  }

  void run();

 private:
  Harness &h;
  Env &env;
  int n;

  std::vector<Phase> phase;
  std::vector<bool> feeding;
  std::vector<int> reserve, weight, rate, ceiling, base_window;
  std::vector<bool> violator;
  std::vector<long> owed_since, bound, deadline;
  std::vector<bool> closed;
  std::vector<std::pair<long, int>> last_sent;
  std::vector<long> withhold_until, trickle_until;
  std::vector<long> proto;
  std::vector<Ambiguous> ambiguous;
  std::vector<Armed> armed;
  std::vector<long> blocks_at_clear, vectors_at_clear;
  std::vector<uint32_t> epoch_before;
  std::vector<long> aborts_before, clears_before, stop_cycle;
  std::vector<bool> may_irq;
  std::vector<bool> was_committed;
  bool idle_watch = false;
  uint32_t pools0 = 0;
  long idle_moved = 0;
  Wait longest, nearest, uncommitted;

  struct Tally {
    long commits = 0, busy = 0, invalid = 0, drains = 0, resets = 0, faults = 0;
    long violations = 0, drops = 0, withholds = 0, trickles = 0, share_changes = 0, phases = 0;
    long lost_blocks = 0;
  } tally;

  Mode draw_mode(int c);
  int draw_length();
  void configure(int c, bool first);
  void compute_bounds();
  void monitor();
  bool owed(int c) const;
  std::vector<int> pick_running(bool allow_withheld) const;
  void clear(int c);

  void ev_commit(int c);
  void ev_invalid_commit(int c);
  void stop(int c, Phase how);
  void finish_stop(int c);
  long stop_limit(int c) const;
  bool stopping() const;
  void ev_axi_error(int c);
  void ev_withhold(int c, bool trickle);
  void ev_violation(int c);
  void ev_shares(int c);
  void ev_phase();
  void service();
  void recover(int c);
  void force_drops(int c, int count);
  void reinject_errors();

  void note(int c, const std::string &what) const {
    if (trace) std::printf("soak: cycle %ld %s %s\n", env.cycle(), ctx_name(c).c_str(), what.c_str());
  }
  bool trace = false;

  void check_proto(bool final);
  void final_phase();
};

Mode Soak::draw_mode(int c) {
  Mode m;
  do m = random_mode(h);
  while (min_reserve(m) > reserve[c]);
  return m;
}

int Soak::draw_length() {
  const int kind = env.uniform(0, 99);
  if (kind < 12) return 1;
  if (kind < 30) return env.uniform(2, 15);
  if (kind < 45) return 16 * env.uniform(1, 6);
  if (kind < 85) {
    int len;
    do len = env.uniform(17, 130);
    while (len % 16 == 0);
    return len;
  }
  return env.uniform(131, 320);
}

// Register setup of a disabled context, then ENABLE. Every (re)enable draws a
// new mode, ring, read limit and sample ceiling.
void Soak::configure(int c, bool first) {
  CtxSetup s;
  s.mode = draw_mode(c);
  s.ring_log2 = env.uniform(1, 6);
  s.axi_limit = env.uniform(1, 8);
  s.weight = weight[c];
  const int shared = h.num_ctx * 128 / 16 - 4 * h.num_ctx;
  s.smp_ceil = env.chance(0.2) ? 0 : env.uniform(1, shared / 2);
  s.event_en = reg::kEvtFault;
  if (!first) clear(c);
  closed[c] = false;
  last_sent[c] = {-1, -1};
  note(c, "enable " + mode_text(s.mode) + " ring " + std::to_string(1 << s.ring_log2) + " AXI_LIMIT " +
              std::to_string(s.axi_limit) + " SMP_CEIL " + std::to_string(s.smp_ceil));
  h.setup(c, s);
  was_committed[c] = rate[c] > 0;
  compute_bounds();
  phase[c] = Phase::running;
  feeding[c] = true;
  owed_since[c] = -1;
}

// STAT_CLR and the counts the end checks compare with
void Soak::clear(int c) {
  clear_stats(h, c);
  blocks_at_clear[c] = h.sb.blocks_done[c];
  vectors_at_clear[c] = h.sb.vectors_done[c];
  proto[c] = 0;
  for (Ambiguous &a : ambiguous) {
    if (a.a == c) a.live_a = false;
    if (a.b == c) a.live_b = false;
  }
}

// The longest a context that is owed progress may go without an LLR beat.
// Its share s of slots and of QR cycles is its committed R/256 or its weight's
// part of what the committed accounts (R + 1.5)/256 leave, whichever is larger,
// and no more than its ceiling. At that share it needs three QR jobs (its own
// and the two a window may fall short by) and one 16-vector group of slots. We
// allow twice that for the deficit, slowed by the lowest TREADY ratio, plus two
// share windows and the issue-to-last-LLR budget. A context whose commitment
// was removed gets the same bound, because the RATE write lifts both its
// deficits to one unit, which a context that was never committed can also
// hold, and ev_shares gives a wait in progress at least the new bound from
// that write.
void Soak::compute_bounds() {
  long weights = 0;
  double committed = 0;
  for (int c = 0; c < n; c++) {
    weights += weight[c];
    if (rate[c] > 0) committed += (rate[c] + 1.5) / 256.0;
  }
  const double left = std::max(0.0, 1.0 - committed);
  for (int c = 0; c < n; c++) {
    double share = std::max(rate[c] / 256.0, left * weight[c] / double(weights));
    if (ceiling[c] > 0) share = std::min(share, ceiling[c] / 256.0);
    const double need = 3.0 * kQrMax + 4.0 * 16;
    bound[c] = 2 * kShareWindow + kIssueToLast + long(2.0 * need / share / kTreadyLowest);
  }
}

// A context is owed progress when it runs, holds LLR credit that is not
// withheld, and has sent every sample of the group its oldest expected block
// is waiting on, with that block's descriptor posted.
bool Soak::owed(int c) const {
  if (phase[c] != Phase::running || h.dec.withhold[c] || h.dec.granted(c) <= 0) return false;
  if (h.est.hold[c] || h.est.unposted(c) >= h.sb.pending(c)) return false;
  const ExpectedBlock *head = h.sb.head(c);
  if (!head) return false;
  const int lpv = head->mode.llrs_per_vector();
  const int done = int(head->offset / lpv);
  const int group_end = std::min(16 * (done / 16 + 1), head->len);
  const auto &s = last_sent[c];
  return s.first > head->id || (s.first == head->id && s.second >= group_end - 1);
}

void Soak::monitor() {
  const Ports &p = env.ports();
  const long now = env.cycle();
  if (!p.rst_n) return;

  if (p.lab_valid && int(p.lab_ctx) < n) closed[p.lab_ctx] = true;
  if (p.llr_tvalid && p.llr_tready && int(p.llr_tid) < n) {
    const int c = int(p.llr_tid);
    if (closed[c])
      env.fail(ctx_name(c) + ": LLR beat after the context's abort and before it was enabled again");
    if (owed_since[c] >= 0) {
      owed_since[c] = now;
      deadline[c] = now + bound[c];
    }
  }

  // Only the fault event is enabled, so o_irq means a fault
  if (p.irq) {
    bool any = false;
    for (int c = 0; c < n; c++) any = any || may_irq[c];
    if (!any) env.fail("o_irq high with no read answered by an error");
  }
  if (idle_watch && (p.llr_tvalid || p.scr_valid || p.lab_valid || p.m_arvalid)) idle_moved++;

  // Traffic
  for (int c = 0; c < n; c++) {
    if (!feeding[c] || phase[c] != Phase::running) continue;
    if (h.sb.pending(c) < 3 && h.chan.queued(c) < 400) h.send(c, draw_length(), random_channel(h, 3, 25));
  }

  // Per-context watchdog
  for (int c = 0; c < n; c++) {
    if (!owed(c)) {
      owed_since[c] = -1;
      continue;
    }
    if (owed_since[c] < 0) {
      owed_since[c] = now;
      deadline[c] = now + bound[c];
    }
    const long waited = now - owed_since[c];
    const Wait wait{waited, deadline[c] - owed_since[c], now, c};
    if (wait.cycles > longest.cycles) longest = wait;
    if (wait.cycles * nearest.bound > nearest.cycles * wait.bound) nearest = wait;
    if (was_committed[c] && rate[c] == 0 && wait.cycles > uncommitted.cycles) uncommitted = wait;
    if (now > deadline[c]) {
      const ExpectedBlock *head = h.sb.head(c);
      env.fail(ctx_name(c) + ": no LLR beat for " + std::to_string(waited) + " cycles (bound " +
               std::to_string(deadline[c] - owed_since[c]) + ") with LLR credit " + std::to_string(h.dec.granted(c)) +
               " and a group of block " + std::to_string(head->id) + " sent, " + std::to_string(head->offset) + " of " +
               std::to_string(head->llrs.size()) + " LLRs delivered" + h.describe());
    }
  }
}

std::vector<int> Soak::pick_running(bool allow_withheld) const {
  std::vector<int> list;
  for (int c = 0; c < n; c++)
    if (phase[c] == Phase::running && (allow_withheld || (withhold_until[c] < 0 && trickle_until[c] < 0)))
      list.push_back(c);
  return list;
}

// Valid commits. The second of a pair follows a posted descriptor, so it is
// rejected as busy unless the first has come into force in between.
void Soak::ev_commit(int c) {
  feeding[c] = false;
  const int count = env.chance(0.4) ? 2 : 1;
  for (int round = 0; round < count; round++) {
    if (round > 0) h.send(c, draw_length(), random_channel(h, 3, 25));
    env.wait_until([&] { return h.est.unposted(c) == 0 && !h.est.doorbell_pending(c); }, 400000,
                   ctx_name(c) + " descriptors to be posted before a commit");
    const uint32_t base = reg::ctx(c, 0);
    const uint32_t before = h.regs.read(base + reg::kCfgStatus);
    const uint16_t prod = h.est.prod(c);
    const bool must_take = !(before & 1) || uint16_t(before >> 16) == prod;
    const Mode m = draw_mode(c);
    note(c, "commit " + mode_text(m));
    const uint32_t evt = h.commit(c, m);
    const uint32_t after = h.regs.read(base + reg::kCfgStatus);
    if (evt == 0) {
      tally.commits++;
      // No descriptor is posted behind it, so it must still be pending
      if (after != (1u | uint32_t(prod) << 16))
        env.fail(ctx_name(c) + ": CFG_STATUS " + hex(after) + " after an accepted commit with RING_PROD " + std::to_string(prod));
    } else if (evt == reg::kEvtCfgBusy && !must_take) {
      tally.busy++;
      if ((after & 1) && (after >> 16) != (before >> 16))
        env.fail(ctx_name(c) + ": CFG_STATUS " + hex(after) + " after a busy commit, was " + hex(before));
    } else {
      env.fail(ctx_name(c) + ": commit of " + mode_text(m) + " with CFG_STATUS " + hex(before) + " and RING_PROD " +
               std::to_string(prod) + " raised EVENT " + hex(evt));
    }
  }
  feeding[c] = true;
}

void Soak::ev_invalid_commit(int c) {
  const jmd::Build &b = h.build;
  const Mode ok = h.mode(c);
  std::vector<uint32_t> bad = {
      h.cfg_word(make_mode(3, 2, 0, 4)),
      h.cfg_word(make_mode(b.nr_max + 1, 2, 0, 4)),
      h.cfg_word(make_mode(4, 1, 0, 4)),
      h.cfg_word(make_mode(4, 5, 0, 4)),
      h.cfg_word(make_mode(b.nr_max, b.nt_max + 1, 0, 4)),
      h.cfg_word(make_mode(8, 2, 3, 4)),
      h.cfg_word(ok) | 3u << 16,
  };
  if (b.k_max < 16) bad.push_back(h.cfg_word(make_mode(8, 2, 0, 16)));
  // A mode whose minimum egress reserve is above the context's reserve
  if (reserve[c] < 3 && 3 * b.nt_max > 16) bad.push_back(h.cfg_word(make_mode(b.nr_max, b.nt_max, 2, 4)));
  const uint32_t word = bad[size_t(env.uniform(0, int(bad.size()) - 1))];

  note(c, "invalid commit " + hex(word));
  const uint32_t base = reg::ctx(c, 0);
  h.regs.write(base + reg::kEvent, reg::kEvtCfgErr | reg::kEvtCfgBusy);
  h.regs.write(base + reg::kCfg, word);
  h.regs.write(base + reg::kCfgCommit, 1);
  const uint32_t evt = h.regs.read(base + reg::kEvent) & (reg::kEvtCfgErr | reg::kEvtCfgBusy);
  if (evt != reg::kEvtCfgErr)
    env.fail(ctx_name(c) + ": commit of the invalid CFG " + hex(word) + " raised EVENT " + hex(evt) + ", expected CFG_ERR");
  h.regs.write(base + reg::kEvent, evt);
  tally.invalid++;
}

// Drains and resets run beside the rest of the mix and are finished by
// service() once the context reads DISABLED and its abort and clear were seen.
void Soak::stop(int c, Phase how) {
  feeding[c] = false;
  h.dec.withhold[c] = false;
  h.dec.window[c] = base_window[c];
  withhold_until[c] = trickle_until[c] = -1;
  epoch_before[c] = (h.regs.read(reg::ctx(c, reg::kCtxState)) >> 8) & 0xF;
  aborts_before[c] = h.dec.aborts[c];
  clears_before[c] = h.chan.clears(c);
  stop_cycle[c] = env.cycle();
  h.dec.aborts_expected[c]++;
  if (how == Phase::resetting) {
    h.chan.discard(c);
    h.est.hold[c] = true;
    h.sb.allow_drop(c);
  }
  phase[c] = how;
  note(c, how == Phase::resetting ? "reset" : "drain");
  h.regs.write(reg::ctx(c, reg::kCtxCmd), how == Phase::resetting ? reg::kCmdReset : reg::kCmdDrain);
}

// Completion of a drain or reset: the registers it clears, the event it sets,
// and for a drain, every block whose QR started delivered whole (STAT_QR and
// STAT_BLK both equal the blocks delivered since the last STAT_CLR)
void Soak::finish_stop(int c) {
  const bool reset = phase[c] == Phase::resetting;
  const uint32_t base = reg::ctx(c, 0);
  const uint32_t state = h.regs.read(base + reg::kCtxState);
  const uint32_t epoch = reset ? (epoch_before[c] + 1) & 0xF : epoch_before[c];
  if (state != (reg::kDisabled | epoch << 8))
    env.fail(ctx_name(c) + ": CTX_STATE " + hex(state) + " at the end of a " + (reset ? "reset" : "drain") + " from epoch " +
             std::to_string(epoch_before[c]));
  const uint32_t done = reset ? reg::kEvtResetDone : reg::kEvtDrainDone;
  const uint32_t evt = h.regs.read(base + reg::kEvent);
  if (!(evt & done)) env.fail(ctx_name(c) + ": EVENT " + hex(evt) + " at the end of a " + (reset ? "reset" : "drain"));
  h.regs.write(base + reg::kEvent, evt);
  h.memory.error_cycle[c] = -1;
  h.expect_reg(base + reg::kFault, 0, ctx_name(c) + " FAULT after a drain or reset");
  h.expect_reg(base + reg::kRingProd, 0, ctx_name(c) + " RING_PROD after a drain or reset");
  h.expect_reg(base + reg::kRingCons, 0, ctx_name(c) + " RING_CONS after a drain or reset");
  h.expect_reg(base + reg::kCfgStatus, 0, ctx_name(c) + " CFG_STATUS after a drain or reset");
  if (!reset) {
    const long delivered = h.sb.blocks_done[c] - blocks_at_clear[c];
    const uint32_t qr = h.regs.read(base + reg::kStatQr);
    const uint32_t blk = h.regs.read(base + reg::kStatBlk);
    if (qr != uint32_t(delivered) || blk != uint32_t(delivered))
      env.fail(ctx_name(c) + ": drain delivered " + std::to_string(delivered) +
               " blocks since the last STAT_CLR, but STAT_QR is " + std::to_string(qr) + " and STAT_BLK " +
               std::to_string(blk));
    h.chan.discard(c);
    h.sb.allow_drop(c);
    tally.drains++;
  } else {
    tally.resets++;
  }
  tally.lost_blocks += h.sb.flush(c, reset ? "context reset" : "drain");
  h.est.restart(c);
  h.est.hold[c] = false;
  env.run(4);
  may_irq[c] = false;
  if (env.chance(0.5)) force_drops(c, env.uniform(1, 3));
  configure(c, false);
}

// Vectors sent to a context that is neither RUNNING nor DRAINING are dropped and counted
void Soak::force_drops(int c, int count) {
  const uint32_t addr = reg::ctx(c, reg::kStatDrop);
  env.run(200);
  const uint32_t before = h.regs.read(addr);
  const long sent = h.chan.sent[c];
  for (int k = 0; k < count; k++) {
    SampleVector v;
    v.ctx = c;
    v.block = -1;
    v.first = v.last = true;
    for (auto &f : v.feeds) f = uint32_t(env.rng()());
    h.chan.force(v);
  }
  env.wait_until([&] { return h.chan.sent[c] >= sent + count; }, 20000, ctx_name(c) + " forced vectors to be sent");
  const long start = env.cycle();
  while (h.regs.read(addr) != before + uint32_t(count)) {
    if (env.cycle() - start > 2000)
      env.fail(ctx_name(c) + ": STAT_DROP " + std::to_string(h.regs.read(addr)) + " after " + std::to_string(count) +
               " vectors sent while the context stopped, was " + std::to_string(before));
  }
  env.run(200);
  const uint32_t later = h.regs.read(addr);
  if (later != before + uint32_t(count))
    env.fail(ctx_name(c) + ": STAT_DROP moved on to " + std::to_string(later) + " after " + std::to_string(count) + " drops from " +
             std::to_string(before));
  tally.drops += count;
}

// An error response on a channel block or descriptor read of the context's newest block
void Soak::ev_axi_error(int c) {
  feeding[c] = false;
  phase[c] = Phase::armed;
  may_irq[c] = true;
  h.sb.allow_drop(c);
  const int resp = env.chance(0.5) ? 2 : 3;
  if (env.chance(0.3) && h.est.unposted(c) == 0) {
    h.est.hold[c] = true;
    h.send(c, draw_length(), random_channel(h, 3, 25));
    h.sb.allow_drop(c);
    const uint64_t slot = h.est.ring_base(c) + 16 * uint64_t(h.est.prod(c) % h.est.ring_entries(c));
    note(c, std::string(resp == 2 ? "SLVERR" : "DECERR") + " armed on the descriptor at " + hex(slot));
    armed.push_back(Armed{c, slot, 16, resp});
    h.memory.inject_error(slot, 16, resp);
    h.est.hold[c] = false;
  } else {
    Block &bk = h.send(c, draw_length(), random_channel(h, 3, 25));
    h.sb.allow_drop(c);
    const uint64_t size = channel_bytes(bk.mode);
    const uint64_t at = bk.channel_addr + 16 * uint64_t(env.uniform(0, int(size / 16) - 1));
    note(c, std::string(resp == 2 ? "SLVERR" : "DECERR") + " armed on the channel block beat at " + hex(at));
    armed.push_back(Armed{c, at, 16, resp});
    h.memory.inject_error(at, 16, resp);
  }
  tally.faults++;
}

void Soak::reinject_errors() {
  h.memory.clear_errors();
  for (const Armed &a : armed) h.memory.inject_error(a.addr, a.bytes, a.resp);
}

// The faulted context: its own cause only, drops while FAULTED, then a reset
void Soak::recover(int c) {
  const uint32_t base = reg::ctx(c, 0);
  if ((h.regs.read(base + reg::kCtxState) & 7) != reg::kFaulted) {
    if (env.cycle() - h.memory.error_cycle[c] > 20000)
      env.fail(ctx_name(c) + ": not FAULTED 20000 cycles after the error answer to its read at cycle " +
               std::to_string(h.memory.error_cycle[c]));
    return;
  }
  note(c, "faulted, read error answered at cycle " + std::to_string(h.memory.error_cycle[c]));
  h.expect_reg(base + reg::kFault, reg::kFaultAxi, ctx_name(c) + " FAULT after an AXI error on its own read");
  if (!(h.regs.read(base + reg::kEvent) & reg::kEvtFault)) env.fail(ctx_name(c) + ": EVENT.FAULT not set on its fault");
  const uint32_t irq = h.regs.read(reg::kIrqStatus);
  if (!((irq >> c) & 1)) env.fail("IRQ_STATUS " + hex(irq) + " without the bit of faulted " + ctx_name(c));
  h.chan.discard(c);
  phase[c] = Phase::stopped;
  if (env.chance(0.5)) force_drops(c, env.uniform(1, 3));
  armed.erase(std::remove_if(armed.begin(), armed.end(), [c](const Armed &a) { return a.ctx == c; }), armed.end());
  reinject_errors();
  stop(c, Phase::resetting);
}

void Soak::service() {
  const long now = env.cycle();
  for (int c = 0; c < n; c++) {
    if (withhold_until[c] >= 0 && now >= withhold_until[c]) {
      h.dec.withhold[c] = false;
      withhold_until[c] = -1;
    }
    if (trickle_until[c] >= 0 && now >= trickle_until[c]) {
      h.dec.window[c] = base_window[c];
      trickle_until[c] = -1;
    }
  }
  // A fault bit in IRQ_STATUS belongs to a context whose own read failed
  const uint32_t irq = h.regs.read(reg::kIrqStatus);
  for (int c = 0; c < n; c++)
    if (((irq >> c) & 1) && h.memory.error_cycle[c] < 0)
      env.fail("IRQ_STATUS " + hex(irq) + " shows a fault on " + ctx_name(c) + ", none of whose reads failed");
  for (int c = 0; c < n; c++) {
    if (phase[c] == Phase::armed && h.memory.error_cycle[c] >= 0) recover(c);
    if (phase[c] != Phase::resetting && phase[c] != Phase::draining) continue;
    const bool seen = h.dec.aborts[c] > aborts_before[c] && h.chan.clears(c) > clears_before[c];
    if (seen && (h.regs.read(reg::ctx(c, reg::kCtxState)) & 7) == reg::kDisabled) {
      finish_stop(c);
    } else if (env.cycle() - stop_cycle[c] > stop_limit(c)) {
      env.fail(ctx_name(c) + ": " + (phase[c] == Phase::resetting ? "reset" : "drain") + " not complete after " +
               std::to_string(env.cycle() - stop_cycle[c]) + " cycles" + h.describe());
    }
  }
}

// A reset waits for the context's reads, QR job and pipeline; a drain also for
// the blocks whose QR started, up to three at the context's share
long Soak::stop_limit(int c) const { return 20000 + (phase[c] == Phase::draining ? 4 * bound[c] : bound[c]); }

bool Soak::stopping() const {
  for (int c = 0; c < n; c++)
    if (phase[c] == Phase::armed || phase[c] == Phase::resetting || phase[c] == Phase::draining) return true;
  return false;
}

// At most two sinks withhold or trickle at a time
void Soak::ev_withhold(int c, bool trickle) {
  int busy = 0;
  for (int o = 0; o < n; o++) busy += withhold_until[o] >= 0 || trickle_until[o] >= 0;
  if (busy >= 2) return;
  const long until = env.cycle() + env.uniform(2000, 30000);
  note(c, std::string(trickle ? "trickle" : "withhold") + " until " + std::to_string(until));
  if (trickle) {
    h.dec.window[c] = env.uniform(1, 3);
    trickle_until[c] = until;
    tally.trickles++;
  } else {
    h.dec.withhold[c] = true;
    withhold_until[c] = until;
    tally.withholds++;
  }
}

void Soak::ev_violation(int c) {
  if (!violator[c] || h.chan.queued(c) < 2) return;
  std::vector<int> others;
  for (int o = 0; o < n; o++)
    if (o != c && phase[o] == Phase::running) others.push_back(o);
  const int kind = env.uniform(0, others.empty() ? 2 : 3);
  const Violation kinds[4] = {Violation::orphan_second, Violation::first_flag, Violation::restart_first,
                              Violation::tdest_mismatch};
  const int other = others.empty() ? 0 : others[size_t(env.uniform(0, int(others.size()) - 1))];
  const long sent = h.chan.violations_sent;
  note(c, "protocol violation " + std::to_string(kind) + " other " + std::to_string(other));
  h.chan.inject(c, kinds[kind], other, -1);
  env.wait_until([&] { return h.chan.violations_sent > sent; }, 400000, ctx_name(c) + " protocol violation to be sent");
  if (kinds[kind] == Violation::tdest_mismatch)
    ambiguous.push_back(Ambiguous{c, other});
  else
    proto[c]++;
  tally.violations++;
}

// Shares stay within the rules: committed shares add up to at most 192 and a
// ceiling is 0 or at least R + 2
void Soak::ev_shares(int c) {
  weight[c] = env.uniform(1, 16);
  int others = 0;
  for (int o = 0; o < n; o++)
    if (o != c) others += rate[o];
  rate[c] = env.chance(0.3) ? std::min(env.uniform(8, 64), 192 - others) : 0;
  was_committed[c] = was_committed[c] || rate[c] > 0;
  ceiling[c] = env.chance(0.3) ? env.uniform(std::max(rate[c] + 2, 64), 255) : 0;
  note(c, "weight " + std::to_string(weight[c]) + " rate " + std::to_string(rate[c]) + " ceiling " + std::to_string(ceiling[c]));
  h.regs.write(reg::ctx(c, reg::kWeight), uint32_t(weight[c]));
  h.regs.write(reg::ctx(c, reg::kRate), uint32_t(rate[c]) | uint32_t(ceiling[c]) << 16);
  // A wait in progress keeps its deadline, or gets the new bound from now if that is later
  compute_bounds();
  for (int o = 0; o < n; o++) deadline[o] = std::max(deadline[o], env.cycle() + bound[o]);
  tally.share_changes++;
}

void Soak::ev_phase() {
  Memory &m = h.memory;
  m.latency_min = env.uniform(2, 20);
  m.latency_max = m.latency_min + env.uniform(0, 180);
  m.reorder = env.chance(0.7);
  m.interleave = env.chance(0.6);
  m.arready_p = env.chance(0.5) ? 1.0 : 0.5 + 0.5 * env.uniform(0, 100) / 100.0;
  m.rgap_p = env.chance(0.5) ? 0.0 : 0.3 * env.uniform(0, 100) / 100.0;
  const double tready[4] = {1.0, 0.9, 0.75, kTreadyLowest};
  h.dec.tready_p = tready[env.uniform(0, 3)];
  h.chan.idle_p = env.chance(0.5) ? 0.0 : 0.1;
  h.chan.beat_gap_p = env.chance(0.5) ? 0.0 : 0.1;
  if (trace)
    std::printf("soak: cycle %ld read latency %d to %d, reorder %d, interleave %d, TREADY %.2f\n", env.cycle(),
                m.latency_min, m.latency_max, int(m.reorder), int(m.interleave), h.dec.tready_p);
  tally.phases++;
}

void Soak::check_proto(bool final) {
  long total = 0, definite = 0, both = 0, one = 0;
  for (int c = 0; c < n; c++) {
    const long seen = long(h.regs.read(reg::ctx(c, reg::kStatProto)));
    long maybe = 0;
    for (const Ambiguous &a : ambiguous) maybe += (a.a == c && a.live_a) || (a.b == c && a.live_b);
    if (seen < proto[c] || seen > proto[c] + maybe)
      env.fail(ctx_name(c) + ": STAT_PROTO " + std::to_string(seen) + ", expected " + std::to_string(proto[c]) + " plus up to " +
               std::to_string(maybe) + " TDEST mismatches");
    total += seen;
    definite += proto[c];
  }
  for (const Ambiguous &a : ambiguous) {
    both += a.live_a && a.live_b;
    one += a.live_a != a.live_b;
  }
  if (final && (total < definite + both || total > definite + both + one))
    env.fail("STAT_PROTO adds up to " + std::to_string(total) + " over the contexts, expected " + std::to_string(definite) +
             " plus " + std::to_string(both) + " TDEST mismatches and up to " + std::to_string(one) + " more");
}

void Soak::final_phase() {
  // Faults still armed must land, and every sink grants again
  for (int c = 0; c < n; c++) {
    h.dec.withhold[c] = false;
    h.dec.window[c] = base_window[c];
    withhold_until[c] = trickle_until[c] = -1;
  }
  const long settle = env.cycle();
  while (stopping()) {
    if (env.cycle() - settle > 1000000) env.fail("drains, resets and armed faults still open 1,000,000 cycles after the traffic");
    env.run(200);
    service();
  }
  for (int c = 0; c < n; c++) feeding[c] = false;
  h.wait_done(1000000, "every expected block to leave at the end of the soak");
  env.wait_until([&] { return h.regs.idle(); }, 20000, "register accesses to finish");

  // Statistics and registers of every context since its last STAT_CLR
  std::vector<int> all;
  for (int c = 0; c < n; c++) all.push_back(c);
  for (int c : all) {
    const long blocks = h.sb.blocks_done[c] - blocks_at_clear[c];
    const long vectors = h.sb.vectors_done[c] - vectors_at_clear[c];
    const uint32_t base = reg::ctx(c, 0);
    h.expect_reg(base + reg::kStatVec, uint32_t(vectors), ctx_name(c) + " STAT_VEC");
    h.expect_reg(base + reg::kStatBlk, uint32_t(blocks), ctx_name(c) + " STAT_BLK");
    h.expect_reg(base + reg::kStatQr, uint32_t(blocks), ctx_name(c) + " STAT_QR");
    h.expect_reg(base + reg::kStatDrop, 0, ctx_name(c) + " STAT_DROP");
    h.expect_reg(base + reg::kFault, 0, ctx_name(c) + " FAULT");
    h.expect_reg(base + reg::kEvent, 0, ctx_name(c) + " EVENT");
    const uint32_t state = h.regs.read(base + reg::kCtxState);
    if ((state & 7) != reg::kRunning) env.fail(ctx_name(c) + ": CTX_STATE " + hex(state) + " at the end, expected RUNNING");
    const uint16_t cons = uint16_t(h.regs.read(base + reg::kRingCons));
    if (cons != h.est.prod(c))
      env.fail(ctx_name(c) + ": RING_CONS " + std::to_string(cons) + " with every block delivered, RING_PROD " +
               std::to_string(h.est.prod(c)));
  }
  check_proto(true);
  h.expect_reg(reg::kIrqStatus, 0, "IRQ_STATUS at the end");

  // LLR credits: each context can spend exactly the credit its sink holds,
  // in a mode of one beat per vector
  for (int c : all) h.dec.withhold[c] = true;
  env.run(8);
  std::vector<int> held(n);
  for (int c : all) {
    held[c] = h.dec.granted(c);
    if (h.commit(c, make_mode(4, 4, 1, 4)))
      env.fail(ctx_name(c) + ": commit of the credit-check mode rejected");
    if (held[c] > 0) h.send(c, held[c], random_channel(h, 10, 25));
  }
  h.env.wait_until([&] { return h.sb.pending() == 0; }, 400000, "blocks that spend exactly the LLR credit each sink holds");
  std::vector<long> beats(n);
  for (int c : all) {
    beats[c] = h.dec.beats[c];
    if (h.dec.granted(c) != 0) env.fail(ctx_name(c) + ": sink still holds LLR credit after the block that spends it all");
    h.send(c, 1, random_channel(h, 10, 25));
  }
  env.run(3000);
  for (int c : all)
    if (h.dec.beats[c] != beats[c]) env.fail(ctx_name(c) + ": LLR beat beyond the credit its sink granted");
  for (int c : all) h.dec.withhold[c] = false;
  h.wait_done(100000, "the blocks sent once LLR credit returned");

  // Every context drained or reset back to DISABLED
  for (int c : all) {
    phase[c] = Phase::stopped;
    if (env.chance(0.5))
      h.drain_ctx(c);
    else
      h.reset_ctx(c, true);
    const uint32_t base = reg::ctx(c, 0);
    h.expect_reg(base + reg::kCtxState, reg::kDisabled | (h.regs.read(base + reg::kCtxState) & 0xF00),
                 ctx_name(c) + " CTX_STATE at the end");
    h.expect_reg(base + reg::kCfgStatus, 0, ctx_name(c) + " CFG_STATUS at the end");
    h.expect_reg(base + reg::kFault, 0, ctx_name(c) + " FAULT at the end");
    h.sb.allow_drop(c);
    if (h.sb.flush(c, "final drain")) env.fail(ctx_name(c) + ": a block left over after its final drain or reset");
  }

  // Idle: no movement on any port, read master quiet, pools back
  idle_watch = true;
  env.run(2000);
  idle_watch = false;
  if (idle_moved)
    env.fail(std::to_string(idle_moved) + " cycles of LLR, credit, abort or read activity with every context disabled");
  h.regs.write(reg::kCtrl, 1);
  h.expect_reg(reg::kStatus, 1, "STATUS.QUIESCED with every context disabled");
  h.regs.write(reg::kCtrl, 0);
  int reserves = 0;
  for (int c : all) reserves += int(h.regs.read(reg::ctx(c, reg::kEgrRsv)) & 0xFF);
  const uint32_t pools = h.regs.read(reg::kPools);
  const uint32_t want = (pools0 & 0xFF) | idle_apri_pages(h.num_ctx) | uint32_t(64 - reserves) << 16;
  if (pools != want) env.fail("POOLS " + hex(pools) + " with every context disabled, expected " + hex(want));
  h.expect_reg(reg::kIrqStatus, 0, "IRQ_STATUS at the end");
  if (env.ports().irq) env.fail("o_irq high at the end");
  if (h.memory.outstanding()) env.fail("reads outstanding at the end");

  // Enabled once more, every context is granted exactly its 64-vector reserve
  for (int c : all) {
    CtxSetup s = setup_of(make_mode(4, 2, 0, 4));
    s.event_en = 0;
    h.setup(c, s);
  }
  env.run(2000);
  for (int c : all)
    if (h.chan.credits(c) != 64)
      env.fail(ctx_name(c) + ": " + std::to_string(h.chan.credits(c)) + " sample credits after ENABLE at the end, expected 64");
  for (int c : all) h.drain_ctx(c);
}

void Soak::run() {
  const long length = plusarg_long("soak_cycles", h.build.num_ctx == 16 ? 60000 : 400000);
  trace = plusarg_long("soak_trace", 0) != 0;
  h.start();
  pools0 = h.regs.read(reg::kPools);
  h.info("soak: " + std::to_string(length) + " cycles of traffic (+soak_cycles), POOLS after reset " + hex(pools0));

  // Egress reserves of 2 to 4 pages within the 64-page memory, and shares
  int reserves = 0;
  for (int c = 0; c < n; c++) {
    const int left = 64 - reserves - 2 * (n - c - 1);
    reserve[c] = std::min(env.uniform(2, 4), left);
    reserves += reserve[c];
    const int egress_ceiling = env.uniform(0, 16);
    h.regs.write(reg::ctx(c, reg::kEgrRsv), uint32_t(reserve[c]) | uint32_t(egress_ceiling) << 16);
    h.expect_reg(reg::ctx(c, reg::kEgrRsv), uint32_t(reserve[c]) | uint32_t(egress_ceiling) << 16, ctx_name(c) + " EGR_RSV");
  }
  int committed = 0;
  for (int c = 0; c < n; c++) {
    weight[c] = env.uniform(1, 16);
    if (committed < 3 && env.chance(0.25)) {
      rate[c] = env.uniform(8, 64);
      committed++;
    }
    ceiling[c] = env.chance(0.25) ? env.uniform(std::max(rate[c] + 2, 64), 255) : 0;
    base_window[c] = env.chance(0.3) ? env.uniform(4, 16) : env.uniform(32, 400);
    h.dec.window[c] = base_window[c];
    violator[c] = env.chance(0.5);
  }
  violator[size_t(env.uniform(0, n - 1))] = true;
  compute_bounds();
  for (int c = 0; c < n; c++) {
    configure(c, true);
    h.regs.write(reg::ctx(c, reg::kRate), uint32_t(rate[c]) | uint32_t(ceiling[c]) << 16);
    h.info("soak: " + ctx_name(c) + " " + mode_text(h.mode(c)) + ", weight " + std::to_string(weight[c]) + ", rate " +
           std::to_string(rate[c]) + ", ceiling " + std::to_string(ceiling[c]) + ", egress reserve " +
           std::to_string(reserve[c]) + ", LLR window " + std::to_string(base_window[c]) +
           (violator[c] ? ", protocol violations" : "") + ", watchdog " + std::to_string(bound[c]) + " cycles");
  }
  h.chan.on_sent = [this](const SampleVector &v, long) {
    if (v.block >= 0) last_sent[v.ctx] = {v.block, v.index};
  };
  env.every_cycle([this] { monitor(); });
  // Data must move while a context is owed progress
  env.watchdog(20000, [this] {
    for (int c = 0; c < n; c++)
      if (owed(c)) return true;
    return false;
  });

  ev_phase();
  while (env.cycle() < length) {
    env.run(env.uniform(100, 2500));
    service();
    const int pick = env.uniform(0, 99);
    const std::vector<int> free = pick_running(false);
    const std::vector<int> any = pick_running(true);
    auto one = [&](const std::vector<int> &list) { return list[size_t(env.uniform(0, int(list.size()) - 1))]; };
    if (any.empty()) continue;
    if (pick < 14) {
      // Only where no descriptor waits for ring space, so the commit does not stall the mix
      std::vector<int> ready;
      for (int c : free)
        if (h.est.unposted(c) == 0) ready.push_back(c);
      if (!ready.empty()) ev_commit(one(ready));
    } else if (pick < 22) {
      ev_invalid_commit(one(any));
    } else if (pick < 28) {
      if (!free.empty()) stop(one(free), Phase::draining);
    } else if (pick < 36) {
      stop(one(any), Phase::resetting);
    } else if (pick < 41) {
      if (!free.empty() && armed.size() < 2) ev_axi_error(one(free));
    } else if (pick < 51) {
      if (!free.empty()) ev_withhold(one(free), false);
    } else if (pick < 59) {
      if (!free.empty()) ev_withhold(one(free), true);
    } else if (pick < 79) {
      if (!free.empty()) ev_violation(one(free));
    } else if (pick < 85) {
      ev_shares(one(any));
    } else if (pick < 91) {
      ev_phase();
    } else {
      check_proto(false);
    }
  }

  const long traffic_end = env.cycle();
  final_phase();
  std::printf("soak: %ld cycles of traffic, %ld in all; %ld blocks and %ld vectors delivered and compared with the model, "
              "%ld blocks given up by drains, resets and faults\n",
              traffic_end, env.cycle(), std::accumulate(h.sb.blocks_done.begin(), h.sb.blocks_done.end(), 0L),
              std::accumulate(h.sb.vectors_done.begin(), h.sb.vectors_done.end(), 0L), tally.lost_blocks);
  std::printf("soak: %ld commits taken, %ld busy, %ld invalid; %ld drains, %ld resets, %ld AXI faults; %ld protocol "
              "violations, %ld drops; %ld withholds, %ld trickles; %ld share changes, %ld traffic phases\n",
              tally.commits, tally.busy, tally.invalid, tally.drains, tally.resets, tally.faults, tally.violations,
              tally.drops, tally.withholds, tally.trickles, tally.share_changes, tally.phases);
  std::printf("soak: memory %ld reads, %ld reordered, %ld interleaved beats, %ld error beats\n", h.memory.reads,
              h.memory.reordered, h.memory.interleaved, h.memory.error_beats);
  std::printf("soak: longest wait of an owed context %s; nearest its bound %s; longest with a removed commitment %s\n",
              wait_text(longest).c_str(), wait_text(nearest).c_str(), wait_text(uncommitted).c_str());
}

void test_soak(Harness &h) {
  Soak soak(h);
  soak.run();
}

TestRegistration reg_soak("soak", test_soak);

}  // namespace

}  // namespace tb
