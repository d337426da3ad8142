// Register timing at the ports: when a write takes effect, and what the end of a reset clears
#include <memory>
#include <string>
#include <vector>

#include "tb_tests.h"

namespace tb {

namespace {

using jmd::Mode;

// Register accesses seen at the AXI4-Lite ports. A write is performed in the
// cycle after the later of its AW and W handshakes, because the driver starts
// an access only once the previous response has been taken. A read samples the
// registers in the cycle after its AR handshake.
class RegLog {
 public:
  struct Access {
    long cycle = 0;
    uint32_t addr = 0;
    uint32_t data = 0;
  };

  static std::shared_ptr<RegLog> attach(Harness &h) {
    std::shared_ptr<RegLog> log(new RegLog());
    Env &env = h.env;
    env.every_cycle([log, &env] { log->observe(env.ports(), env.cycle()); });
    return log;
  }

  // The last write to addr performed in a cycle from first to last, or none
  const Access *last_write(uint32_t addr, long first, long last) const {
    for (auto it = writes.rbegin(); it != writes.rend(); ++it)
      if (it->addr == addr && it->cycle >= first && it->cycle <= last) return &*it;
    return nullptr;
  }

  std::vector<Access> writes;
  std::vector<Access> reads;

 private:
  RegLog() = default;

  void observe(const Ports &p, long now) {
    if (!p.rst_n) {
      aw_ = w_ = -1;
      return;
    }
    if (p.s_awvalid && p.s_awready) {
      aw_ = now;
      awaddr_ = p.s_awaddr;
    }
    if (p.s_wvalid && p.s_wready) {
      w_ = now;
      wdata_ = p.s_wdata;
      wstrb_ = p.s_wstrb;
    }
    if (aw_ >= 0 && w_ >= 0) {
      if (wstrb_ == 0xF) writes.push_back(Access{std::max(aw_, w_) + 1, awaddr_, wdata_});
      aw_ = w_ = -1;
    }
    if (p.s_arvalid && p.s_arready) reads.push_back(Access{now + 1, p.s_araddr, 0});
    if (p.s_rvalid && p.s_rready && answered_ < reads.size()) reads[answered_++].data = p.s_rdata;
  }

  long aw_ = -1, w_ = -1;
  uint32_t awaddr_ = 0, wdata_ = 0, wstrb_ = 0;
  size_t answered_ = 0;
};

// A write, and a read whose address is accepted read_lag cycles after both
// write channels. Checks that the accesses were placed as asked: the read
// samples read_lag cycles after the write is performed.
uint32_t probe(Harness &h, RegLog &log, uint32_t waddr, uint32_t wdata, uint32_t raddr, int read_lag) {
  const size_t writes = log.writes.size();
  const size_t reads = log.reads.size();
  uint32_t value = 0;
  bool done = false;
  h.regs.post_pair(waddr, wdata, raddr, [&](uint32_t v) {
    value = v;
    done = true;
  }, read_lag);
  h.env.wait_until([&] { return done; }, 1000, "a write of " + hex(waddr) + " and a read of " + hex(raddr));
  if (log.writes.size() != writes + 1 || log.reads.size() != reads + 1)
    h.env.fail("another register access ran with the write of " + hex(waddr));
  const long gap = log.reads.back().cycle - log.writes.back().cycle;
  if (gap != read_lag)
    h.env.fail("the read of " + hex(raddr) + " sampled " + std::to_string(gap) +
               " cycles after the write was performed, expected " + std::to_string(read_lag));
  return value;
}

// End of a drain or reset that the test started itself
void finish_stop(Harness &h, int ctx, long aborts, long clears, uint32_t event) {
  h.wait_state(ctx, reg::kDisabled, 100000);
  h.env.wait_until([&] { return h.dec.aborts[ctx] > aborts && h.chan.clears(ctx) > clears; }, 20000,
                   "the LLR abort and sample-credit clear of " + ctx_name(ctx));
  h.chan.discard(ctx);
  h.est.restart(ctx);
  const uint32_t base = reg::ctx(ctx, 0);
  h.expect_reg(base + reg::kEvent, event, ctx_name(ctx) + " EVENT at the end of a drain or reset");
  h.regs.write(base + reg::kEvent, event);
}

// A STAT_CLR write performed in cycle T is seen by a read that samples in
// T + 1 (address accepted in T), and not by one that samples in T.
void test_regs_timing_clear(Harness &h) {
  h.start();
  h.regs.jitter = false;
  auto log = RegLog::attach(h);
  const int v = h.num_ctx - 1;
  const uint32_t base = reg::ctx(v, 0);
  h.setup(v, setup_of(make_mode(4, 2, 0, 4)));

  struct StatProbe {
    uint32_t offset;
    const char *name;
    int lag;
  };
  const StatProbe stat_probes[] = {
      {reg::kStatVec, "STAT_VEC", 0}, {reg::kStatVec, "STAT_VEC", 1}, {reg::kStatBlk, "STAT_BLK", 1},
      {reg::kStatQr, "STAT_QR", 1},   {reg::kStatVec, "STAT_VEC", 2},
  };
  for (const StatProbe &s : stat_probes) {
    h.send(v, h.env.uniform(4, 12), random_channel(h, 15, 25));
    h.wait_done(200000, "the block before a STAT_CLR");
    h.env.run(64);
    const uint32_t before = h.regs.read(base + s.offset);
    if (before == 0) h.env.fail(std::string(s.name) + " is 0 after a block, nothing to clear");
    const uint32_t seen = probe(h, *log, base + reg::kStatClr, 1, base + s.offset, s.lag);
    const uint32_t want = s.lag == 0 ? before : 0;
    if (seen != want)
      h.env.fail(std::string(s.name) + " read " + std::to_string(s.lag) + " cycles after the STAT_CLR write: " +
                 std::to_string(seen) + ", expected " + std::to_string(want));
    h.expect_reg(base + s.offset, 0, std::string(s.name) + " after STAT_CLR");
    h.sent_counts[v] = Harness::Counts{};
  }
  h.info("STAT_CLR: counters read 0 from the cycle after the write");
  h.send(v, 8, random_channel(h, 15, 25));
  h.finish_clean({v});
}

// A CTX_CMD write performed in cycle T changes CTX_STATE for a read that
// samples in T + 1, and not for one that samples in T.
void test_regs_timing_cmd(Harness &h) {
  h.start();
  h.regs.jitter = false;
  auto log = RegLog::attach(h);
  const int v = h.num_ctx - 1;
  const uint32_t base = reg::ctx(v, 0);
  h.setup(v, setup_of(make_mode(4, 2, 0, 4)));

  // Commands, each read 0, 1 or 2 cycles after the CTX_CMD write
  const uint32_t first = h.regs.read(base + reg::kCtxState);
  uint32_t epoch = (first >> 8) & 0xF;
  if ((first & 7) != reg::kRunning) h.env.fail(ctx_name(v) + " not RUNNING after setup");
  struct CmdProbe {
    uint32_t cmd;
    int lag;
    int before;  // state when the write is performed
    int after;   // state from the next cycle
  };
  const CmdProbe cmd_probes[] = {
      {reg::kCmdDrain, 1, reg::kRunning, reg::kDraining},   {reg::kCmdEnable, 0, reg::kDisabled, reg::kRunning},
      {reg::kCmdReset, 1, reg::kRunning, reg::kResetting},  {reg::kCmdEnable, 1, reg::kDisabled, reg::kRunning},
      {reg::kCmdDrain, 0, reg::kRunning, reg::kDraining},   {reg::kCmdReset, 0, reg::kDisabled, reg::kResetting},
      {reg::kCmdReset, 1, reg::kDisabled, reg::kResetting}, {reg::kCmdEnable, 2, reg::kDisabled, reg::kRunning},
  };
  for (const CmdProbe &c : cmd_probes) {
    const bool stops = c.cmd != reg::kCmdEnable;
    const long aborts = h.dec.aborts[v];
    const long clears = h.chan.clears(v);
    if (stops) {
      h.dec.aborts_expected[v]++;
      if (c.cmd == reg::kCmdReset) h.chan.discard(v);
    } else {
      h.chan.expect_credits(v);
    }
    const uint32_t epoch_after = c.cmd == reg::kCmdReset ? (epoch + 1) & 0xF : epoch;
    const uint32_t seen = probe(h, *log, base + reg::kCtxCmd, c.cmd, base + reg::kCtxState, c.lag);
    const uint32_t want = c.lag == 0 ? uint32_t(c.before) | epoch << 8 : uint32_t(c.after) | epoch_after << 8;
    if (seen != want)
      h.env.fail("CTX_STATE read " + std::to_string(c.lag) + " cycles after CTX_CMD " + hex(c.cmd) + ": " +
                 hex(seen) + ", expected " + hex(want));
    epoch = epoch_after;
    if (stops)
      finish_stop(h, v, aborts, clears, c.cmd == reg::kCmdReset ? reg::kEvtResetDone : reg::kEvtDrainDone);
  }
  h.info("CTX_CMD: CTX_STATE changes from the cycle after the write");

  h.expect_reg(base + reg::kCtxState, reg::kRunning | epoch << 8, ctx_name(v) + " CTX_STATE at the end");
  h.expect_reg(base + reg::kFault, 0, ctx_name(v) + " FAULT at the end");
  h.expect_reg(base + reg::kEvent, 0, ctx_name(v) + " EVENT at the end");
}

// A context faulted by a bad descriptor, with a commit pending, is reset while
// software writes RING_PROD and reads FAULT, RING_PROD, RING_CONS, CFG_STATUS
// and CTX_STATE back to back. Up to the last RESETTING cycle every read returns
// the values from before the reset (RING_PROD as last written). From the first
// DISABLED cycle FAULT, RING_CONS and CFG_STATUS read 0, and RING_PROD reads 0
// unless it was written in a DISABLED cycle. The first DISABLED cycle is the
// one before o_irq rises with EVENT.RESET_DONE as the only enabled event.
void test_regs_timing_reset(Harness &h) {
  h.start();
  h.regs.jitter = false;
  auto log = RegLog::attach(h);
  const int v = 1;
  const uint32_t base = reg::ctx(v, 0);
  const Mode m = make_mode(4, 2, 0, 4);
  CtxSetup setup = setup_of(m);
  setup.event_en = reg::kEvtResetDone;
  h.setup(v, setup);

  bool armed = false;
  long flush_seen = -1;
  long irq_rise = -1;
  h.env.every_cycle([&] {
    const Ports &p = h.env.ports();
    if (!armed) return;
    const bool clear = p.scr_valid && p.scr_clear && int(p.scr_ctx) == v;
    const bool abort = p.lab_valid && int(p.lab_ctx) == v;
    if ((clear || abort) && flush_seen < 0) flush_seen = h.env.cycle();
    if (p.irq && irq_rise < 0) irq_rise = h.env.cycle();
  });

  const uint32_t offsets[] = {reg::kFault, reg::kRingProd, reg::kRingCons, reg::kCfgStatus, reg::kCtxState};
  const char *names[] = {"FAULT", "RING_PROD", "RING_CONS", "CFG_STATUS", "CTX_STATE"};
  constexpr int kRegs = 5;
  constexpr int kRounds = 24;
  constexpr uint32_t kProd = 5;
  int in_window[kRegs] = {};
  int writes_in_window = 0;
  int writes_last_resetting = 0;
  int writes_first_disabled = 0;
  int reads_last_resetting = 0;
  int reads_first_disabled = 0;

  for (int round = 0; round < kRounds; round++) {
    // A good descriptor, read and retired, then one of length 0
    std::vector<uint8_t> channel(16 + 4 * size_t(m.nr * m.nt));
    for (auto &x : channel) x = uint8_t(h.env.rng()());
    channel[3] = 0x01;
    const uint64_t addr = h.est.place_channel(v, channel);
    h.est.hold[v] = false;
    h.est.post(v, addr, 8);
    h.est.post(v, addr, 0);
    h.wait_state(v, reg::kFaulted, 50000);
    h.env.wait_until([&] { return h.est.unposted(v) == 0 && !h.est.doorbell_pending(v); }, 10000,
                     "the doorbell of the faulting descriptor");
    h.est.hold[v] = true;
    h.expect_reg(base + reg::kFault, reg::kFaultDesc, ctx_name(v) + " FAULT after a descriptor of length 0");
    h.expect_reg(base + reg::kRingCons, 1, ctx_name(v) + " RING_CONS at the bad descriptor");
    h.expect_reg(base + reg::kRingProd, 2, ctx_name(v) + " RING_PROD after two descriptors");

    // A commit while FAULTED is pending for descriptor 2
    h.regs.write(base + reg::kCfg, h.cfg_word(m));
    h.regs.write(base + reg::kCfgCommit, 1);
    h.expect_reg(base + reg::kCfgStatus, 0x00020001, ctx_name(v) + " CFG_STATUS after a commit while FAULTED");
    h.regs.write(base + reg::kEvent, 0x3F);
    h.env.run(2);
    if (h.env.ports().irq) h.env.fail("o_irq high before the reset");
    const uint32_t epoch = (h.regs.read(base + reg::kCtxState) >> 8) & 0xF;
    const uint32_t epoch_after = (epoch + 1) & 0xF;

    // Reset, then accesses back to back until a few after the interrupt
    armed = true;
    flush_seen = irq_rise = -1;
    h.chan.discard(v);
    h.dec.aborts_expected[v]++;
    const long aborts = h.dec.aborts[v];
    const long clears = h.chan.clears(v);
    const size_t first_read = log->reads.size();
    h.regs.write(base + reg::kCtxCmd, reg::kCmdReset);
    const RegLog::Access *reset = log->last_write(base + reg::kCtxCmd, 0, h.env.cycle());
    if (!reset || reset->data != reg::kCmdReset) h.env.fail("the CTX_CMD RESET write was not seen at the ports");
    const long reset_cycle = reset->cycle;
    // Paired accesses in the first half of the rounds, writes and reads in
    // turn in the second, each round started a little later, so that the
    // accesses fall on different cycles
    h.env.run(round % 4);
    const int lag = round % 3;
    const bool paired = round < kRounds / 2;
    int after = 0;
    for (int i = round; after < 3; i++) {
      const uint32_t raddr = base + offsets[i % kRegs];
      bool done = false;
      auto take = [&](uint32_t) { done = true; };
      if (irq_rise >= 0) {
        h.regs.post_read(raddr, take);
        after++;
      } else if (paired) {
        h.regs.post_pair(base + reg::kRingProd, kProd, raddr, take, lag);
      } else if (i % 2) {
        h.regs.post_write(base + reg::kRingProd, kProd, 0xF, [&] { done = true; });
      } else {
        h.regs.post_read(raddr, take);
      }
      h.env.wait_until([&] { return done; }, 1000, "a register access during the reset");
      if (h.env.cycle() - reset_cycle > 50000) h.env.fail(ctx_name(v) + ": the reset did not complete");
    }
    const long disabled = irq_rise - 1;

    // Every read against the values of its sampling cycle
    for (size_t k = first_read; k < log->reads.size(); k++) {
      const RegLog::Access &r = log->reads[k];
      const long s = r.cycle;
      if (s <= reset_cycle) continue;
      const bool ended = s >= disabled;
      const RegLog::Access *prod = log->last_write(base + reg::kRingProd, ended ? disabled : 0, s - 1);
      uint32_t want = 0;
      int index = -1;
      for (int j = 0; j < kRegs; j++)
        if (r.addr == base + offsets[j]) index = j;
      switch (index) {
        case 0: want = ended ? 0 : reg::kFaultDesc; break;
        case 1: want = prod ? prod->data : ended ? 0 : 2; break;
        case 2: want = ended ? 0 : 1; break;
        case 3: want = ended ? 0 : 0x00020001; break;
        case 4: want = (ended ? reg::kDisabled : reg::kResetting) | epoch_after << 8; break;
        default: continue;
      }
      if (r.data != want)
        h.env.fail("round " + std::to_string(round) + ": " + names[index] + " sampled in cycle " +
                   std::to_string(s) + ", " + std::to_string(disabled - s) +
                   " cycles before the first DISABLED cycle, read " + hex(r.data) + ", expected " + hex(want));
      if (flush_seen >= 0 && s >= flush_seen && s < disabled) in_window[index]++;
      if (s == disabled - 1) reads_last_resetting++;
      if (s == disabled) reads_first_disabled++;
    }
    for (const RegLog::Access &w : log->writes) {
      if (w.addr != base + reg::kRingProd || w.cycle <= reset_cycle) continue;
      if (flush_seen >= 0 && w.cycle >= flush_seen && w.cycle < disabled) writes_in_window++;
      if (w.cycle == disabled - 1) writes_last_resetting++;
      if (w.cycle == disabled) writes_first_disabled++;
    }
    if (flush_seen < 0 || flush_seen >= disabled)
      h.env.fail("round " + std::to_string(round) + ": no sample-credit clear or LLR abort before DISABLED");

    // Clean up and run again
    h.env.wait_until([&] { return h.dec.aborts[v] > aborts && h.chan.clears(v) > clears; }, 20000,
                     "the LLR abort and sample-credit clear of the reset");
    armed = false;
    h.est.restart(v);
    h.expect_reg(base + reg::kEvent, reg::kEvtResetDone, ctx_name(v) + " EVENT after the reset");
    h.regs.write(base + reg::kEvent, reg::kEvtResetDone);
    h.regs.write(base + reg::kRingProd, 0);
    h.expect_reg(base + reg::kRingCons, 0, ctx_name(v) + " RING_CONS after the reset");
    h.enable(v);
  }

  std::string cover;
  for (int j = 0; j < 4; j++) cover += std::string(j ? ", " : "") + names[j] + " " + std::to_string(in_window[j]);
  h.info("reads between the first clear or abort and DISABLED: " + cover + "; RING_PROD writes there " +
         std::to_string(writes_in_window));
  h.info("in the last RESETTING and the first DISABLED cycle: reads " + std::to_string(reads_last_resetting) +
         " and " + std::to_string(reads_first_disabled) + ", RING_PROD writes " +
         std::to_string(writes_last_resetting) + " and " + std::to_string(writes_first_disabled));
  for (int j = 0; j < 4; j++)
    if (in_window[j] == 0)
      h.env.fail(std::string("no read of ") + names[j] + " between the flush and DISABLED in " +
                 std::to_string(kRounds) + " rounds");
  if (writes_in_window == 0) h.env.fail("no RING_PROD write between the flush and DISABLED");
  if (reads_first_disabled == 0 || writes_last_resetting == 0 || writes_first_disabled == 0)
    h.env.fail("no read in the first DISABLED cycle or no RING_PROD write in the last RESETTING or the first "
               "DISABLED cycle in " + std::to_string(kRounds) + " rounds");
}

TestRegistration reg_clear("regs_timing_clear", test_regs_timing_clear);
TestRegistration reg_cmd("regs_timing_cmd", test_regs_timing_cmd);
TestRegistration reg_reset("regs_timing_reset", test_regs_timing_reset);

}  // namespace

}  // namespace tb
