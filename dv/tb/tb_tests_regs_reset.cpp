// Register map, AXI4-Lite channel timing, and resets in mid-traffic
#include <algorithm>
#include <memory>
#include <string>
#include <vector>

#include "tb_tests.h"

namespace tb {

namespace {

using jmd::Mode;

// Outcomes that differ from the specification, failed together at the end
struct Findings {
  Harness &h;
  std::vector<std::string> wrong;

  void check(bool ok, const std::string &what) {
    if (ok) return;
    if (wrong.size() < 40) h.info("deviation: " + what + " (cycle " + std::to_string(h.env.cycle()) + ")");
    wrong.push_back(what);
  }
  void finish(const std::string &test) {
    if (!wrong.empty())
      h.env.fail(test + ": " + std::to_string(wrong.size()) + " outcomes differ from the specification, first: " +
                 wrong.front());
  }
};

// ---------------------------------------------------------------------------
// Register image of the whole 4 KB window, one entry per word. A negative
// entry is not compared (the write-only registers, whose read value the
// specification does not give).

constexpr int kWords = 1024;
constexpr int64_t kSkip = -1;

bool write_only(uint32_t offset) {
  return offset == reg::kCfgCommit || offset == reg::kCtxCmd || offset == reg::kStatClr;
}

bool read_only_ctx(uint32_t offset) {
  switch (offset) {
    case reg::kCfgStatus: case reg::kCfgActive: case reg::kCfgActClamp: case reg::kRingCons: case reg::kCtxState:
    case reg::kFault: case reg::kStatVec: case reg::kStatBlk: case reg::kStatDrop: case reg::kStatProto:
    case reg::kStatQr: case reg::kStatAprDrop: case reg::kStatAprLen:
      return true;
    default:
      return false;
  }
}

// Context and offset of a word address, or -1 for the global page and beyond the last context
int ctx_of(const Harness &h, uint32_t addr) {
  if (addr < 0x100) return -1;
  const int c = int((addr - 0x100) / 0x80);
  return c < h.num_ctx ? c : -1;
}

bool mapped(const Harness &h, uint32_t addr) {
  if (addr < 0x100) return addr <= reg::kPools;
  return ctx_of(h, addr) >= 0 && (addr - 0x100) % 0x80 <= reg::kStatAprLen;
}

int smp_shared(const Harness &h) { return h.num_ctx * 128 / 16 - 4 * h.num_ctx; }

std::vector<int64_t> reset_image(const Harness &h) {
  const jmd::Build &b = h.build;
  std::vector<int64_t> image(kWords, 0);
  image[reg::kId / 4] = reg::kIdValue;
  image[reg::kCaps / 4] = uint32_t(b.num_ctx) | uint32_t(b.nr_max) << 8 | uint32_t(b.nt_max) << 16 |
                          uint32_t(b.k_max) << 24 | reg::kCapsApri;
  image[reg::kPools / 4] = uint32_t(smp_shared(h)) | idle_apri_pages(h.num_ctx) | uint32_t(64 - 3 * h.num_ctx) << 16;
  for (int c = 0; c < h.num_ctx; c++) {
    auto at = [&](uint32_t offset) -> int64_t & { return image[reg::ctx(c, offset) / 4]; };
    at(reg::kCfg) = at(reg::kCfgActive) = 0x10000204;
    at(reg::kCfgClamp) = at(reg::kCfgActClamp) = 127;
    at(reg::kWeight) = 1;
    at(reg::kSmpCeil) = smp_shared(h) / 2;
    at(reg::kEgrRsv) = 3 | uint32_t((64 - 3 * h.num_ctx) / 2) << 16;
    at(reg::kRingSize) = 4;
    at(reg::kAxiLimit) = 2;
    at(reg::kAprCeil) = (idle_apri_pages(h.num_ctx) >> 8) / 2;
    for (uint32_t off : {reg::kCfgCommit, reg::kCtxCmd, reg::kStatClr}) at(off) = kSkip;
  }
  return image;
}

std::string reg_name(const Harness &h, uint32_t addr) {
  static const char *global[] = {"ID", "CAPS", "CTRL", "STATUS", "IRQ_STATUS", "POOLS"};
  static const char *local[] = {"CFG",       "CFG_CLAMP", "CFG_COMMIT", "CFG_STATUS",   "CFG_ACTIVE", "CFG_ACT_CLMP",
                                "WEIGHT",    "RATE",      "SMP_CEIL",   "EGR_RSV",      "RING_BASE_LO", "RING_BASE_HI",
                                "RING_SIZE", "RING_PROD", "RING_CONS",  "AXI_LIMIT",    "CTX_CMD",    "CTX_STATE",
                                "FAULT",     "EVENT",     "EVENT_EN",   "STAT_VEC",     "STAT_BLK",   "STAT_DROP",
                                "STAT_PROTO", "STAT_QR",  "STAT_CLR",   "APR_CEIL",     "STAT_APR_DROP",
                                "STAT_APR_LEN"};
  if (!mapped(h, addr)) return "unmapped " + hex(addr);
  if (addr < 0x100) return global[addr / 4];
  return ctx_name(ctx_of(h, addr)) + " " + local[((addr - 0x100) % 0x80) / 4];
}

// Reads every word of the window and compares it with the image
void sweep(Harness &h, Findings &f, const std::vector<int64_t> &image, const std::string &when) {
  h.regs.wait_idle();
  std::vector<uint32_t> seen(kWords, 0);
  for (int i = 0; i < kWords; i++) h.regs.post_read(uint32_t(4 * i), [&seen, i](uint32_t v) { seen[i] = v; });
  h.regs.wait_idle();
  int bad = 0;
  for (int i = 0; i < kWords; i++) {
    if (image[i] < 0 || seen[i] == uint32_t(image[i])) continue;
    bad++;
    f.check(false, reg_name(h, uint32_t(4 * i)) + " (" + hex(uint32_t(4 * i)) + ") " + when + ": read " + hex(seen[i]) +
                       ", expected " + hex(uint32_t(image[i])));
  }
  h.info("sweep " + when + ": " + std::to_string(kWords) + " words read, " + std::to_string(bad) + " differ");
}

// ---------------------------------------------------------------------------
// The whole register window at reset, all-ones writes to every unmapped word
// and read-only register, every context's bank written with its own values and
// ones in the bits outside the fields, partial strobes on every kind of
// register, and a global reset that returns every word to its reset value.

void test_regs_map(Harness &h) {
  h.start();
  h.regs.jitter = false;
  Findings f{h, {}};
  const int n = h.num_ctx;
  std::vector<int64_t> image = reset_image(h);
  sweep(h, f, image, "after the global reset");

  // All ones to unmapped words and read-only registers
  int ignored = 0;
  for (uint32_t a = 0; a < 4 * kWords; a += 4) {
    const bool ro = a < 0x100 ? a != reg::kCtrl : ctx_of(h, a) >= 0 && read_only_ctx((a - 0x100) % 0x80);
    if (mapped(h, a) && !ro) continue;
    h.regs.post_write(a, 0xFFFFFFFF);
    ignored++;
  }
  h.regs.wait_idle();
  h.info("all-ones written to " + std::to_string(ignored) + " unmapped words and read-only registers");
  sweep(h, f, image, "after all-ones writes to unmapped words and read-only registers");

  // Every context's bank, with ones outside the fields
  struct Own {
    uint32_t offset;
    uint32_t mask;
    uint32_t (*field)(int c);
  };
  const Own own[] = {
      {reg::kCfg, 0xFF033F1F,
       [](int c) { return uint32_t(c + 4) | uint32_t(c % 8 + 1) << 8 | uint32_t(c % 3) << 12 | uint32_t((c + 1) % 3) << 16 |
                          uint32_t(0x20 + 3 * c) << 24; }},
      {reg::kCfgClamp, 0x7F, [](int c) { return uint32_t(3 * c + 5); }},
      {reg::kWeight, 0x1F, [](int c) { return uint32_t(c % 16 + 1); }},
      // RATE: R = c + 1 keeps the sum of 2R + 3 at 320 for 16 contexts, and C >= R + 2
      {reg::kRate, 0x00FF00FF, [](int c) { return uint32_t(c + 1) | uint32_t(2 * c + 3) << 16; }},
      {reg::kSmpCeil, 0xFF, [](int c) { return uint32_t(c + 1); }},
      // EGR_RSV: reserves of 2 to 4 pages, at most 47 in all
      {reg::kEgrRsv, 0x00FF00FF, [](int c) { return uint32_t(2 + c % 3) | uint32_t(5 + c) << 16; }},
      {reg::kRingBaseLo, 0xFFFFFFF0, [](int c) { return uint32_t(0x12345670 + 0x1010 * c); }},
      {reg::kRingBaseHi, 0xFF, [](int c) { return uint32_t(0x40 + c); }},
      {reg::kRingSize, 0xF, [](int c) { return uint32_t(c % 12 + 1); }},
      {reg::kRingProd, 0xFFFF, [](int c) { return uint32_t(0x100 + c); }},
      {reg::kAxiLimit, 0xF, [](int c) { return uint32_t(c % 8 + 1); }},
      {reg::kEventEn, 0x7F, [](int c) { return uint32_t(5 * c + 1) & 0x7F; }},
      {reg::kAprCeil, 0xFF, [](int c) { return uint32_t(c + 2); }},
  };
  int reserve_sum = 0;
  for (int c = 0; c < n; c++) {
    for (const Own &o : own) {
      const uint32_t field = o.field(c);
      h.regs.post_write(reg::ctx(c, o.offset), field | ~o.mask);
      image[reg::ctx(c, o.offset) / 4] = field;
    }
    reserve_sum += 2 + c % 3;
  }
  h.regs.post_write(reg::kCtrl, 0xFFFFFFFF);
  image[reg::kCtrl / 4] = 1;
  image[reg::kStatus / 4] = 1;
  image[reg::kPools / 4] = uint32_t(smp_shared(h)) | idle_apri_pages(h.num_ctx) | uint32_t(64 - reserve_sum) << 16;
  h.regs.wait_idle();
  sweep(h, f, image, "after every context's bank was written with ones outside the fields");
  h.regs.write(reg::kCtrl, 0);
  image[reg::kCtrl / 4] = image[reg::kStatus / 4] = 0;
  for (int c = 0; c < n; c++) {
    h.regs.write(reg::ctx(c, reg::kRingProd), 0);
    image[reg::ctx(c, reg::kRingProd) / 4] = 0;
  }

  // Partial strobes on plain registers are ignored, whichever lanes they hold
  const int victim = n - 1;
  const uint32_t base = reg::ctx(victim, 0);
  const uint32_t strobes[] = {0x0, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x7, 0xE, 0xB};
  struct Written {
    uint32_t offset;
    uint32_t value;
  };
  const Written plain[] = {{reg::kCfg, 0x18011306}, {reg::kCfgClamp, 0x33},       {reg::kWeight, 9},
                         {reg::kRingBaseLo, 0xCAFE0010}, {reg::kRingBaseHi, 0x5A}, {reg::kRingSize, 7},
                         {reg::kAxiLimit, 5},     {reg::kEventEn, 0x2A},        {reg::kSmpCeil, 0x21},
                         {reg::kRingProd, 0x0003}};
  for (const Written &p : plain)
    for (uint32_t strb : strobes) h.regs.post_write(base + p.offset, p.value, strb);
  for (uint32_t strb : strobes) h.regs.post_write(reg::kCtrl, 1, strb);
  h.regs.wait_idle();
  sweep(h, f, image, "after writes with partial strobes");
  for (const Written &p : plain) {
    h.regs.write(base + p.offset, p.value);
    const uint32_t seen = h.regs.read(base + p.offset);
    f.check(seen == p.value, reg_name(h, base + p.offset) + " after a full-strobe write of " + hex(p.value) + " read " +
                                 hex(seen));
    h.regs.write(base + p.offset, uint32_t(image[(base + p.offset) / 4]));
  }

  // Commands and write-one-to-clear with partial strobes, and CTX_CMD without a defined bit
  const uint32_t epoch = (h.regs.read(base + reg::kCtxState) >> 8) & 0xF;
  for (uint32_t strb : strobes) {
    h.regs.write(base + reg::kCtxCmd, reg::kCmdEnable, strb);
    h.regs.write(base + reg::kCtxCmd, reg::kCmdReset, strb);
  }
  h.regs.write(base + reg::kCtxCmd, 0xFFFFFFF8);
  h.regs.write(reg::ctx(0, reg::kCtxCmd), 0xFFFFFFF8);
  h.env.run(300);
  f.check(h.regs.read(base + reg::kCtxState) == epoch << 8,
          ctx_name(victim) + " CTX_STATE after ENABLE and RESET with partial strobes and CTX_CMD 0xfffffff8 read " +
              hex(h.regs.read(base + reg::kCtxState)) + ", expected DISABLED in epoch " + std::to_string(epoch));
  f.check(h.regs.read(base + reg::kEvent) == 0, ctx_name(victim) + " EVENT set by a command with a partial strobe");
  if (h.chan.credit_total[victim] != 0) h.env.fail(ctx_name(victim) + ": sample credits granted without an ENABLE");

  // A good shadow committed with partial strobes stays a shadow
  const Mode m = make_mode(4, 2, 1, 8, 20, 99);
  h.regs.write(base + reg::kCfg, h.cfg_word(m));
  for (uint32_t strb : strobes) h.regs.write(base + reg::kCfgCommit, 1, strb);
  const uint32_t active = h.regs.read(base + reg::kCfgActive);
  f.check(active == 0x10000204, ctx_name(victim) + " CFG_ACTIVE after CFG_COMMIT with partial strobes read " + hex(active));
  h.regs.write(base + reg::kCfg, uint32_t(image[(base + reg::kCfg) / 4]));

  // EVENT keeps a bit under a partial strobe and under ones outside the fields
  h.regs.write(base + reg::kCfg, 0x10000203);
  h.regs.write(base + reg::kCfgCommit, 1);
  f.check(h.regs.read(base + reg::kEvent) == reg::kEvtCfgErr, ctx_name(victim) + " EVENT.CFG_ERR not set by a bad commit");
  for (uint32_t strb : strobes) h.regs.write(base + reg::kEvent, 0xFFFFFFFF, strb);
  h.regs.write(base + reg::kEvent, 0xFFFFFF80);
  const uint32_t kept = h.regs.read(base + reg::kEvent);
  f.check(kept == reg::kEvtCfgErr, ctx_name(victim) + " EVENT after W1C writes with partial strobes or bits 31:7 read " +
                                       hex(kept) + ", expected the CFG_ERR bit kept");
  h.regs.write(base + reg::kEvent, reg::kEvtCfgErr);
  f.check(h.regs.read(base + reg::kEvent) == 0, ctx_name(victim) + " EVENT not cleared by a full-strobe W1C");
  h.regs.write(base + reg::kCfg, uint32_t(image[(base + reg::kCfg) / 4]));

  // STAT_CLR with a partial strobe keeps the counters
  SampleVector probe;
  probe.ctx = victim;
  probe.first = probe.last = true;
  h.chan.force(probe);
  h.env.wait_until([&] { return h.chan.sent[victim] == 1; }, 1000, "a vector to the DISABLED context");
  h.env.run(20);
  for (uint32_t strb : strobes) h.regs.write(base + reg::kStatClr, 1, strb);
  f.check(h.regs.read(base + reg::kStatDrop) == 1, ctx_name(victim) + " STAT_DROP after STAT_CLR with partial strobes read " +
                                                       hex(h.regs.read(base + reg::kStatDrop)) + ", expected 1");
  h.regs.write(base + reg::kStatClr, 1);
  f.check(h.regs.read(base + reg::kStatDrop) == 0, ctx_name(victim) + " STAT_DROP not cleared by a full-strobe STAT_CLR");
  sweep(h, f, image, "after the commands with partial strobes");

  // The global reset restores every word
  h.regs.wait_idle();
  h.env.reset(3);
  image = reset_image(h);
  sweep(h, f, image, "after a global reset that followed the writes");

  // Traffic on the first and last contexts, every LLR compared
  for (int c : {0, victim}) h.setup(c, setup_of(random_mode(h)));
  for (int k = 0; k < 3; k++)
    for (int c : {0, victim}) h.send(c, h.env.uniform(8, 40), random_channel(h));
  h.finish_clean({0, victim});
  f.finish("regs_map");
}

// ---------------------------------------------------------------------------
// An AXI4-Lite master with the delay of every channel under the test's
// control. Writes and reads run on their own, so that they can meet in any
// cycle. The next write may be offered once the current one's address and data
// are both accepted, before its response (overlap), and likewise for reads.

class RawLite : public Agent {
 public:
  struct Write {
    uint32_t addr = 0, data = 0, strb = 0xF;
    int aw_delay = 0, w_delay = 0, b_stall = 0;
    bool overlap = false;
    long start = -1, aw = -1, w = -1, bvalid = -1, b = -1;
    bool cut = false;
  };
  struct Read {
    uint32_t addr = 0;
    int ar_delay = 0, r_stall = 0;
    bool overlap = false;
    long start = -1, ar = -1, rvalid = -1, r = -1;
    uint32_t data = 0;
    bool cut = false;
  };

  explicit RawLite(Env &env) : env_(env) {}

  void write(const Write &w) { writes.push_back(w); }
  void read(const Read &r) { reads.push_back(r); }
  bool idle() const { return wb_ == writes.size() && rr_ == reads.size(); }
  void clear() {
    writes.clear();
    reads.clear();
    wi_ = wb_ = ri_ = rr_ = 0;
  }

  bool active = false;
  std::vector<Write> writes;
  std::vector<Read> reads;

  void drive(Ports &p) override {
    if (!active) return;
    const long now = env_.cycle();
    p.s_awvalid = p.s_wvalid = p.s_arvalid = false;
    p.s_bready = p.s_rready = false;
    if (env_.in_reset()) return;

    if (wi_ < writes.size() && can_start_write()) {
      Write &w = writes[wi_];
      if (w.start < 0) w.start = now;
      p.s_awvalid = w.aw < 0 && now >= w.start + w.aw_delay;
      p.s_awaddr = w.addr;
      p.s_wvalid = w.w < 0 && now >= w.start + w.w_delay;
      p.s_wdata = w.data;
      p.s_wstrb = w.strb;
    }
    if (wb_ < wi_) {
      const Write &w = writes[wb_];
      p.s_bready = w.b_stall == 0 || (w.bvalid >= 0 && now >= w.bvalid + w.b_stall);
    }
    if (ri_ < reads.size() && can_start_read()) {
      Read &r = reads[ri_];
      if (r.start < 0) r.start = now;
      p.s_arvalid = r.ar < 0 && now >= r.start + r.ar_delay;
      p.s_araddr = r.addr;
    }
    if (rr_ < ri_) {
      const Read &r = reads[rr_];
      p.s_rready = r.r_stall == 0 || (r.rvalid >= 0 && now >= r.rvalid + r.r_stall);
    }
  }

  void sample(const Ports &p) override {
    if (!active) return;
    const long now = env_.cycle();
    if (!p.rst_n) {
      // Everything started before the reset is cut
      for (size_t i = wb_; i < writes.size(); i++)
        if (writes[i].start >= 0) writes[i].cut = true;
      for (size_t i = rr_; i < reads.size(); i++)
        if (reads[i].start >= 0) reads[i].cut = true;
      while (wb_ < writes.size() && writes[wb_].cut) wb_++;
      while (rr_ < reads.size() && reads[rr_].cut) rr_++;
      wi_ = std::max(wi_, wb_);
      ri_ = std::max(ri_, rr_);
      b_high_ = r_high_ = false;
      return;
    }

    // Responses, judged before this cycle's address and data handshakes
    if (p.s_bvalid) {
      if (wb_ >= wi_) env_.fail("raw AXI4-Lite: o_s_bvalid without a write whose address and data were accepted");
      if (p.s_bresp != 0) env_.fail("raw AXI4-Lite: BRESP " + std::to_string(p.s_bresp) + " for " + hex(writes[wb_].addr));
      Write &w = writes[wb_];
      if (w.bvalid < 0) w.bvalid = now;
      if (p.s_bready) {
        w.b = now;
        wb_++;
      }
    } else if (b_high_) {
      env_.fail("raw AXI4-Lite: o_s_bvalid dropped before BREADY");
    }
    b_high_ = p.s_bvalid && !p.s_bready;

    if (p.s_rvalid) {
      if (rr_ >= ri_) env_.fail("raw AXI4-Lite: o_s_rvalid without an accepted read address");
      if (p.s_rresp != 0) env_.fail("raw AXI4-Lite: RRESP " + std::to_string(p.s_rresp) + " for " + hex(reads[rr_].addr));
      Read &r = reads[rr_];
      if (r_high_ && p.s_rdata != r.data) env_.fail("raw AXI4-Lite: RDATA changed while RVALID waited for RREADY");
      if (r.rvalid < 0) r.rvalid = now;
      r.data = p.s_rdata;
      if (p.s_rready) {
        r.r = now;
        rr_++;
      }
    } else if (r_high_) {
      env_.fail("raw AXI4-Lite: o_s_rvalid dropped before RREADY");
    }
    r_high_ = p.s_rvalid && !p.s_rready;

    if (wi_ < writes.size()) {
      Write &w = writes[wi_];
      if (p.s_awvalid && p.s_awready) w.aw = now;
      if (p.s_wvalid && p.s_wready) w.w = now;
      if (w.aw >= 0 && w.w >= 0) wi_++;
    }
    if (ri_ < reads.size() && p.s_arvalid && p.s_arready) reads[ri_++].ar = now;
  }

 private:
  bool can_start_write() const {
    if (writes[wi_].start >= 0 || wi_ == wb_) return true;
    return writes[wi_].overlap;
  }
  bool can_start_read() const {
    if (reads[ri_].start >= 0 || ri_ == rr_) return true;
    return reads[ri_].overlap;
  }

  Env &env_;
  size_t wi_ = 0, wb_ = 0, ri_ = 0, rr_ = 0;
  bool b_high_ = false, r_high_ = false;
};

// A plain register as the raw accesses see it: the value in force from the
// first BVALID cycle of each full-strobe write
struct Plain {
  uint32_t addr;
  uint32_t mask;
  uint32_t lo, hi;  // accepted range of the field, when lo <= hi
  uint32_t initial;
};

const Plain *find_plain(const std::vector<Plain> &regs, uint32_t addr) {
  for (const Plain &r : regs)
    if (r.addr == addr) return &r;
  return nullptr;
}

// The value of a plain register in cycle at, after the raw writes
uint32_t value_at(const Plain &p, const RawLite &raw, long at) {
  uint32_t value = p.initial;
  long when = -1;
  for (const RawLite::Write &w : raw.writes) {
    if (w.cut || w.addr != p.addr || w.strb != 0xF || w.bvalid < 0 || w.bvalid > at || w.bvalid < when) continue;
    const uint32_t field = w.data & p.mask;
    if (p.lo <= p.hi && (field < p.lo || field > p.hi)) continue;
    value = field;
    when = w.bvalid;
  }
  return value;
}

// Checks every write's response timing and every read's data against the
// registers in the cycle after its address was accepted
void judge_raw(Findings &f, const RawLite &raw, const std::vector<Plain> &regs, const std::string &phase) {
  long prev_b = -1;
  for (const RawLite::Write &w : raw.writes) {
    if (w.cut) continue;
    const long later = std::max(w.aw, w.w);
    const std::string what = phase + ": write " + hex(w.addr) + " (AW " + std::to_string(w.aw) + ", W " +
                             std::to_string(w.w) + ", previous B " + std::to_string(prev_b) + ")";
    if (prev_b <= later)
      f.check(w.bvalid == later + 2, what + ": BVALID first high in " + std::to_string(w.bvalid) + ", expected " +
                                         std::to_string(later + 2));
    else
      f.check(w.bvalid >= prev_b + 2, what + ": BVALID first high in " + std::to_string(w.bvalid) +
                                          ", before the cycle after the previous write was performed");
    prev_b = w.b;
  }
  for (const RawLite::Read &r : raw.reads) {
    if (r.cut) continue;
    const long sampled = r.ar + 1;
    uint32_t want = 0;
    const Plain *p = find_plain(regs, r.addr);
    if (p)
      want = value_at(*p, raw, sampled);
    else if (r.addr == reg::kId)
      want = reg::kIdValue;
    f.check(r.data == want, phase + ": read " + hex(r.addr) + " accepted in " + std::to_string(r.ar) + " returned " +
                                hex(r.data) + ", expected " + hex(want));
  }
}

// Writes and reads with every order of AW and W, stalled responses, reads in
// each cycle around a write to the same register, then both channels at once
// with random delays and overlap
void test_regs_axil(Harness &h) {
  h.start();
  Findings f{h, {}};
  const int n = h.num_ctx;
  std::vector<Plain> regs = {
      {reg::ctx(0, reg::kCfg), 0xFF033F1F, 1, 0, 0x10000204},
      {reg::ctx(n - 1, reg::kCfg), 0xFF033F1F, 1, 0, 0x10000204},
      {reg::ctx(1, reg::kRingBaseLo), 0xFFFFFFF0, 1, 0, 0},
      {reg::ctx(n - 1, reg::kRingBaseLo), 0xFFFFFFF0, 1, 0, 0},
      {reg::ctx(2, reg::kEventEn), 0x7F, 1, 0, 0},
      {reg::ctx(0, reg::kWeight), 0x1F, 1, 16, 1},
      {reg::ctx(n - 1, reg::kAxiLimit), 0xF, 1, 8, 2},
  };
  const std::vector<uint32_t> others = {reg::kId, 0x018, reg::ctx(0, 0x7C), 0xFFC};
  h.regs.wait_idle();
  h.regs.passive = true;
  auto raw = std::make_shared<RawLite>(h.env);
  h.env.add(raw.get());
  raw->active = true;

  auto value = [&](const Plain &p) -> uint32_t {
    if (p.lo <= p.hi) return uint32_t(h.env.uniform(0, int(p.hi) + 3));
    return uint32_t(h.env.rng()()) & p.mask;
  };

  // Directed: one write and one read of the same register started together
  long aw_first = 0, w_first = 0, together = 0, same_cycle_rw = 0, read_before = 0, read_after = 0;
  for (int aw : {0, 1, 3})
    for (int w : {0, 1, 3})
      for (int ar = 0; ar <= 6; ar++)
        for (int stall : {0, 3}) {
          const Plain &p = regs[size_t(aw * 7 + w * 3 + ar + stall) % regs.size()];
          RawLite::Write wr;
          wr.addr = p.addr;
          wr.data = value(p);
          wr.aw_delay = aw;
          wr.w_delay = w;
          wr.b_stall = stall;
          RawLite::Read rd;
          rd.addr = p.addr;
          rd.ar_delay = ar;
          rd.r_stall = stall ? 2 : 0;
          raw->write(wr);
          raw->read(rd);
          h.env.wait_until([&] { return raw->idle(); }, 200, "a directed write and read");
          const RawLite::Write &dw = raw->writes.back();
          const RawLite::Read &dr = raw->reads.back();
          aw_first += dw.aw < dw.w;
          w_first += dw.w < dw.aw;
          together += dw.w == dw.aw;
          same_cycle_rw += dr.ar == std::max(dw.aw, dw.w);
          read_before += dr.ar + 1 == dw.bvalid - 1;
          read_after += dr.ar + 1 == dw.bvalid;
        }
  judge_raw(f, *raw, regs, "directed");
  h.info("regs_axil directed: AW accepted first " + std::to_string(aw_first) + ", W first " + std::to_string(w_first) +
         ", together " + std::to_string(together) + "; read accepted with the write " + std::to_string(same_cycle_rw) +
         ", sampling in the last cycle before the write's effect " + std::to_string(read_before) + " and in its first " +
         std::to_string(read_after));
  if (!aw_first || !w_first || !together || !same_cycle_rw || !read_before || !read_after)
    h.env.fail("regs_axil: a directed case did not occur at the ports");

  // Random: both channels busy, overlap, stalls, partial strobes and other addresses
  for (Plain &p : regs) p.initial = value_at(p, *raw, h.env.cycle());
  raw->clear();
  for (int i = 0; i < 300; i++) {
    const Plain &p = regs[size_t(h.env.uniform(0, int(regs.size()) - 1))];
    RawLite::Write wr;
    wr.addr = h.env.chance(0.1) ? others[size_t(h.env.uniform(0, int(others.size()) - 1))] : p.addr;
    wr.data = value(p);
    wr.strb = h.env.chance(0.15) ? uint32_t(h.env.uniform(0, 14)) : 0xF;
    wr.aw_delay = h.env.chance(0.5) ? 0 : h.env.uniform(1, 4);
    wr.w_delay = h.env.chance(0.5) ? 0 : h.env.uniform(1, 4);
    wr.b_stall = h.env.chance(0.6) ? 0 : h.env.uniform(1, 5);
    wr.overlap = h.env.chance(0.6);
    raw->write(wr);
    RawLite::Read rd;
    rd.addr = h.env.chance(0.1) ? others[size_t(h.env.uniform(0, int(others.size()) - 1))]
                                : regs[size_t(h.env.uniform(0, int(regs.size()) - 1))].addr;
    rd.ar_delay = h.env.chance(0.6) ? 0 : h.env.uniform(1, 3);
    rd.r_stall = h.env.chance(0.6) ? 0 : h.env.uniform(1, 5);
    rd.overlap = h.env.chance(0.6);
    raw->read(rd);
  }
  h.env.wait_until([&] { return raw->idle(); }, 20000, "the random register accesses");
  long accepted_early = 0, back_to_back_reads = 0, back_to_back_writes = 0;
  for (size_t i = 1; i < raw->writes.size(); i++) {
    const RawLite::Write &a = raw->writes[i - 1], &b = raw->writes[i];
    accepted_early += std::min(b.aw, b.w) <= a.b;
    back_to_back_writes += std::max(b.aw, b.w) == a.b + 1;
  }
  for (size_t i = 1; i < raw->reads.size(); i++) back_to_back_reads += raw->reads[i].ar <= raw->reads[i - 1].r + 1;
  judge_raw(f, *raw, regs, "random");
  h.info("regs_axil random: 300 writes and 300 reads, " + std::to_string(accepted_early) +
         " writes with a handshake before the previous response was taken, " + std::to_string(back_to_back_writes) +
         " writes and " + std::to_string(back_to_back_reads) + " reads accepted in the cycle after the previous response");
  if (!back_to_back_reads || !back_to_back_writes) h.env.fail("regs_axil: no back-to-back accesses in the random run");
  raw->active = false;
  h.regs.passive = false;

  f.finish("regs_axil");

  // Registers back to usable values, then one context runs
  h.env.reset(2);
  h.setup(0, setup_of(random_mode(h)));
  h.send(0, 20, random_channel(h));
  h.finish_clean({0});
}

// ---------------------------------------------------------------------------
// Resets in mid-traffic

// Each context with its flag set gets a new block whenever it runs low
// Withheld credits can run out on the last beat of a block, where no block is
// open, so the sink then grants one beat at a time until the context stops
// inside a block
void run_dry_inside_block(Harness &h, int ctx, const std::string &what) {
  h.dec.withhold[ctx] = true;
  for (int extra = 0; extra < 64; extra++) {
    h.env.wait_until([&] { return h.dec.granted(ctx) == 0; }, 100000, what);
    if (h.sb.open(ctx)) return;
    h.dec.force_grant(ctx, 1);
    h.env.run(4);
  }
  h.env.fail(ctx_name(ctx) + ": no block open after 64 single credits while waiting for " + what);
}

std::shared_ptr<std::vector<char>> keep_fed(Harness &h, size_t depth = 2) {
  auto feed = std::make_shared<std::vector<char>>(h.num_ctx, 0);
  Harness *hp = &h;
  h.env.every_cycle([hp, feed, depth] {
    for (int c = 0; c < hp->num_ctx; c++)
      if ((*feed)[c] && hp->sb.pending(c) < depth && hp->chan.queued(c) < 40)
        hp->send(c, hp->env.uniform(10, 40), random_channel(*hp));
  });
  return feed;
}

// The first beat of a vector was accepted in the last cycle
bool first_beat_taken(const Ports &p, int ctx = -1) {
  return p.rst_n && p.smp_tvalid && p.smp_tready && (p.smp_tuser & 2) && (ctx < 0 || int(p.smp_tdest) == ctx);
}

// Global reset with nothing quiesced: a vector cut between its beats, reads in
// flight (the interconnect is reset with the block), LLR beats leaving, one
// context DRAINING on withheld LLR credits, one RESETTING on a held read, a
// register write whose address was accepted without its data and a read whose
// response waits for RREADY. In the first cycle after the reset: a lone second
// sample beat, which must count a protocol error because the cut vector is
// forgotten, an LLR credit, and a register write and read of one register
// offered together. Then every word of the register window, and traffic on
// every context with each LLR compared. Round 0 holds i_rst_n low for one cycle.

void test_reset_global_live(Harness &h) {
  h.start();
  Findings f{h, {}};
  const int n = h.num_ctx;
  const std::vector<int> ctxs = {0, 1, 2, n - 1};
  const int drainer = 1, resetter = 2, lone = 0, granted = n - 1;
  const int credit = 24;
  const uint32_t stale_addr = reg::ctx(lone, reg::kCfgClamp);
  const uint32_t probe_addr = reg::ctx(drainer, reg::kCfgClamp);
  h.memory.latency_min = 20;
  h.memory.latency_max = 60;
  auto feed = keep_fed(h, 4);
  auto raw = std::make_shared<RawLite>(h.env);
  h.env.add(raw.get());

  struct First {
    long cycle = -1;
    bool beat = false, credit = false;
  } first;
  h.env.every_cycle([&] {
    const Ports &p = h.env.ports();
    if (!p.rst_n || h.env.since_reset() != 0) return;
    first.cycle = h.env.cycle();
    first.beat = p.smp_tvalid && p.smp_tready && int(p.smp_tdest) == lone && p.smp_tuser == 0;
    first.credit = p.lcr_valid && int(p.lcr_ctx) == granted && int(p.lcr_count) == credit;
  });

  // Without shared sample pages the samples wait for credit, so they still arrive after the descriptors are held
  auto setup_all = [&] {
    for (int c : ctxs) {
      CtxSetup s = setup_of(random_mode(h));
      s.smp_ceil = 0;
      h.setup(c, s);
    }
  };
  setup_all();
  for (int round = 0; round < 2; round++) {
    const int length = round == 0 ? 1 : h.env.uniform(2, 8);
    for (int c : ctxs) (*feed)[c] = 1;
    h.env.run(2000);

    // DRAINING on withheld credits
    run_dry_inside_block(h, drainer, "the drainer to run out of LLR credits inside a block");
    (*feed)[drainer] = 0;
    h.sb.allow_drop(drainer);
    h.regs.write(reg::ctx(drainer, reg::kCtxCmd), reg::kCmdDrain);

    // RESETTING on a held read
    h.memory.hold[resetter] = true;
    h.env.wait_until([&] { return h.memory.outstanding(resetter) > 0; }, 50000, "a read of the resetter to hold");
    (*feed)[resetter] = 0;
    h.sb.allow_drop(resetter);
    h.chan.discard(resetter);
    h.est.hold[resetter] = true;
    h.dec.aborts_expected[resetter]++;
    h.regs.write(reg::ctx(resetter, reg::kCtxCmd), reg::kCmdReset);
    h.env.run(300);
    const uint32_t drainer_state = read_ctx(h, drainer, reg::kCtxState) & 7;
    const uint32_t resetter_state = read_ctx(h, resetter, reg::kCtxState) & 7;
    if (drainer_state != reg::kDraining || resetter_state != reg::kResetting)
      h.env.fail("round " + std::to_string(round) + ": CTX_STATE " + std::to_string(drainer_state) + " for the drainer and " +
                 std::to_string(resetter_state) + " for the resetter, expected DRAINING and RESETTING");

    // A write address without its data, and a read response left waiting
    for (int c = 0; c < n; c++) h.est.hold[c] = true;
    h.regs.wait_idle();
    h.regs.passive = true;
    raw->clear();
    raw->active = true;
    RawLite::Write stale;
    stale.addr = stale_addr;
    stale.data = 0x11;
    stale.w_delay = 1 << 30;
    raw->write(stale);
    RawLite::Read held;
    held.addr = reg::kId;
    held.r_stall = 1 << 30;
    raw->read(held);
    h.env.wait_until([&] { return raw->writes[0].aw >= 0 && raw->reads[0].rvalid >= 0; }, 100,
                     "the stale register address and the held read response");
    const uint32_t probe_data = uint32_t(0x40 + round);
    RawLite::Write wr;
    wr.addr = probe_addr;
    wr.data = probe_data;
    raw->write(wr);
    RawLite::Read rd;
    rd.addr = probe_addr;
    raw->read(rd);

    // The reset lands in the cycle after a first sample beat, with reads in flight and an LLR beat offered
    h.env.wait_until([&] {
      const Ports &p = h.env.ports();
      return first_beat_taken(p) && p.llr_tvalid && h.memory.outstanding() > 0;
    }, 20000, "a first sample beat with reads in flight and an LLR beat offered");
    const int reads_in_flight = h.memory.outstanding();
    int open_blocks = 0;
    for (int c = 0; c < n; c++) {
      open_blocks += h.sb.open(c);
      (*feed)[c] = 0;
      h.sb.allow_drop(c);
      h.chan.discard(c);
    }
    h.memory.reset_drops_reads = true;
    h.chan.force_beat(lone, 0, false);
    h.dec.force_grant(granted, credit);
    h.dec.window[granted] = credit;
    h.info("round " + std::to_string(round) + ": global reset of " + std::to_string(length) + " cycles at cycle " +
           std::to_string(h.env.cycle()) + " with the second beat of context " + std::to_string(h.env.ports().smp_tdest) +
           "'s vector pending, " + std::to_string(reads_in_flight) + " reads in flight and " +
           std::to_string(open_blocks) + " LLR blocks open");
    first = First{};
    h.env.reset(length);
    h.env.run(2);
    h.env.wait_until([&] { return raw->idle(); }, 100, "the register accesses after the reset");
    raw->active = false;
    h.regs.passive = false;
    h.memory.reset_drops_reads = false;

    const RawLite::Write &pw = raw->writes[1];
    const RawLite::Read &pr = raw->reads[1];
    if (first.cycle < 0) h.env.fail("the first cycle after the reset was not seen");
    f.check(first.beat, "round " + std::to_string(round) + ": the lone second sample beat was not accepted in the first cycle");
    f.check(first.credit, "round " + std::to_string(round) + ": the LLR credit was not driven in the first cycle");
    f.check(pw.aw == first.cycle && pw.w == first.cycle && pr.ar == first.cycle,
            "round " + std::to_string(round) + ": register write and read offered in the first cycle accepted at AW " +
                std::to_string(pw.aw - first.cycle) + ", W " + std::to_string(pw.w - first.cycle) + ", AR " +
                std::to_string(pr.ar - first.cycle) + " cycles after it");
    f.check(raw->writes[0].cut && raw->reads[0].cut, "the stale register accesses were not cut by the reset");
    f.check(pr.data == 127, "round " + std::to_string(round) + ": a read accepted with a write in the first cycle returned " +
                                hex(pr.data) + ", expected the reset value 0x7f of CFG_CLAMP");

    // Every word: the reset values, the probe write, and the lone beat's protocol error
    for (int c = 0; c < n; c++) {
      h.sb.flush(c, "global reset");
      h.est.restart(c);
      h.est.hold[c] = false;
      h.memory.hold[c] = false;
      h.dec.withhold[c] = false;
      h.dec.aborts_expected[c] = 0;
      h.sent_counts[c] = Harness::Counts{};
    }
    std::vector<int64_t> image = reset_image(h);
    image[probe_addr / 4] = probe_data;
    image[reg::ctx(lone, reg::kStatProto) / 4] = 1;
    sweep(h, f, image, "after global reset round " + std::to_string(round));
    h.regs.write(reg::ctx(lone, reg::kStatClr), 1);

    // Every context again; one runs on the credit granted in the first cycle and no more
    setup_all();
    if (h.dec.granted(granted) != credit)
      h.env.fail("the sink holds " + std::to_string(h.dec.granted(granted)) + " credits of " + ctx_name(granted) +
                 ", expected the " + std::to_string(credit) + " granted in the first cycle");
    for (int k = 0; k < 3; k++)
      for (int c : ctxs) h.send(c, h.env.uniform(10, 40), random_channel(h));
    h.finish_clean(ctxs);
    h.dec.window[granted] = 256;
    f.finish("reset_global_live round " + std::to_string(round));
  }
}

// Context resets with one of the victim's LLR blocks leaving, its samples
// queued for credit and two of its reads held in memory, so the reset must wait
// in RESETTING for them, then two contexts reset on back-to-back writes, and a
// reset of a context DRAINING on withheld LLR credits. Samples keep arriving for
// a victim while it is RESETTING. Each reset must end with
// one abort and one credit clear, RESET_DONE alone, the epoch advanced and the
// configuration kept. The other contexts run throughout with every LLR
// compared, and each victim runs again in a new mode.

void test_reset_ctx_live(Harness &h) {
  h.start();
  Findings f{h, {}};
  const jmd::Build &b = h.build;
  const std::vector<int> ctxs = {0, 1, 2, 3};
  const int v = 1, w = 2;
  h.memory.latency_min = 30;
  h.memory.latency_max = 90;
  auto feed = keep_fed(h, 4);
  for (int c : ctxs) {
    // The victim holds its reserve alone, so its samples wait for credit and arrive as pages free up
    CtxSetup s = setup_of(c == v ? make_mode(b.nr_max, b.nt_max, 2, b.k_max, 20, 127) : random_mode(h));
    if (c == v) s.smp_ceil = 0;
    h.setup(c, s);
    (*feed)[c] = 1;
  }
  long last_channel = -1, last_beat = -1;
  h.memory.on_read_done = [&](int c, uint64_t addr, uint64_t, long cycle) {
    if (c == v && addr >= 0x8000000000ull) last_channel = cycle;
  };
  h.env.every_cycle([&] {
    if (first_beat_taken(h.env.ports(), v)) last_beat = h.env.cycle();
  });

  // Vectors delivered at the last STAT_CLR of each context
  std::vector<long> cleared_at(h.num_ctx, 0);

  // A read of the victim held in memory stops the reset from completing until it is let go
  auto reset_live = [&](const std::vector<int> &victims, const std::string &label) {
    struct Before {
      uint32_t state = 0;
      long aborts = 0, clears = 0, delivered = 0;
      std::vector<uint32_t> kept;
    };
    const uint32_t kept_offsets[] = {reg::kCfgActive, reg::kCfgActClamp, reg::kWeight, reg::kRate, reg::kEgrRsv,
                                     reg::kSmpCeil, reg::kAxiLimit, reg::kRingSize};
    std::vector<Before> before(victims.size());
    for (size_t i = 0; i < victims.size(); i++) {
      const int c = victims[i];
      (*feed)[c] = 0;
      h.sb.allow_drop(c);
      h.est.hold[c] = true;
      h.dec.aborts_expected[c]++;
      before[i].aborts = h.dec.aborts[c];
      before[i].clears = h.chan.clears(c);
      before[i].delivered = h.sb.vectors_done[c] - cleared_at[c];
    }
    for (size_t i = 0; i < victims.size(); i++) {
      before[i].state = read_ctx(h, victims[i], reg::kCtxState);
      for (uint32_t off : kept_offsets) before[i].kept.push_back(read_ctx(h, victims[i], off));
    }
    for (size_t i = 0; i < victims.size(); i++)
      h.regs.post_write(reg::ctx(victims[i], reg::kCtxCmd), reg::kCmdReset);
    h.regs.wait_idle();
    if (h.memory.hold[v]) {
      h.env.run(300);
      f.check((read_ctx(h, v, reg::kCtxState) & 7) == reg::kResetting && h.dec.aborts[v] == before[0].aborts,
              label + ": " + ctx_name(v) + " left RESETTING or sent its abort with a read still held");
      h.memory.hold[v] = false;
    }

    // Samples keep coming until the credit clear
    h.env.wait_until([&] {
      for (size_t i = 0; i < victims.size(); i++)
        if (h.dec.aborts[victims[i]] == before[i].aborts || h.chan.clears(victims[i]) == before[i].clears) return false;
      return true;
    }, 100000, "the LLR abort and credit clear of every reset (" + label + ")");
    for (int c : victims) {
      h.chan.discard(c);
      h.wait_state(c, reg::kDisabled, 20000);
    }
    h.env.run(500);
    for (size_t i = 0; i < victims.size(); i++) {
      const int c = victims[i];
      const uint32_t base = reg::ctx(c, 0);
      const std::string who = label + ": " + ctx_name(c) + " ";
      f.check(h.dec.aborts[c] == before[i].aborts + 1 && h.chan.clears(c) == before[i].clears + 1,
              who + std::to_string(h.dec.aborts[c] - before[i].aborts) + " LLR aborts and " +
                  std::to_string(h.chan.clears(c) - before[i].clears) + " credit clears, expected 1 and 1");
      const uint32_t epoch = ((before[i].state >> 8) + 1) & 0xF;
      const uint32_t state = read_ctx(h, c, reg::kCtxState);
      f.check(state == (uint32_t(reg::kDisabled) | epoch << 8),
              who + "CTX_STATE " + hex(state) + " at the end of the reset, expected DISABLED in epoch " + std::to_string(epoch));
      const uint32_t event = h.regs.read(base + reg::kEvent);
      f.check(event == reg::kEvtResetDone, who + "EVENT " + hex(event) + " at the end of the reset, expected RESET_DONE alone");
      for (uint32_t off : {reg::kFault, reg::kRingProd, reg::kRingCons, reg::kCfgStatus}) {
        const uint32_t seen = h.regs.read(base + off);
        f.check(seen == 0, who + reg_name(h, base + off) + " " + hex(seen) + " at the end of the reset, expected 0");
      }
      for (size_t k = 0; k < before[i].kept.size(); k++) {
        const uint32_t seen = h.regs.read(base + kept_offsets[k]);
        f.check(seen == before[i].kept[k], who + reg_name(h, base + kept_offsets[k]) + " " + hex(seen) +
                                               " after the reset, " + hex(before[i].kept[k]) + " before it");
      }
      const uint32_t detected = h.regs.read(base + reg::kStatVec);
      f.check(detected >= uint32_t(before[i].delivered), who + "STAT_VEC " + std::to_string(detected) + " after the reset, below the " +
                                                            std::to_string(before[i].delivered) + " vectors delivered");
      h.regs.write(base + reg::kEvent, event);
      h.sb.flush(c, "context reset");
      h.est.restart(c);
      h.est.hold[c] = false;
      clear_stats(h, c);
      cleared_at[c] = h.sb.vectors_done[c];
      const uint32_t refused = h.commit(c, random_mode(h));
      if (refused) h.env.fail(who + "a commit while DISABLED was refused, EVENT " + hex(refused));
      h.enable(c);
      h.info(label + ": " + ctx_name(c) + " reset with " + std::to_string(h.chan.sent[c]) + " vectors sent so far, runs " +
             mode_text(h.mode(c)));
      (*feed)[c] = 1;
    }
  };

  // Everything of the victim in flight
  h.env.run(3000);
  // A read of the victim held in memory while a block of its LLRs is leaving
  bool ready = false;
  for (int attempt = 0; attempt < 20 && !ready; attempt++) {
    h.memory.hold[v] = false;
    h.env.wait_until([&] { return h.memory.outstanding(v) > 0; }, 50000, "a read of the victim");
    h.memory.hold[v] = true;
    const long start = h.env.cycle();
    while (!ready && h.env.cycle() - start < 3000) {
      h.env.step();
      ready = h.sb.open(v);
    }
  }
  if (!ready) h.env.fail(ctx_name(v) + ": no LLR block open with samples queued and a read held in 20 attempts");
  h.info("all in flight: reset written " + std::to_string(h.env.cycle() - last_channel) +
         " cycles after the victim's last channel read and " + std::to_string(h.env.cycle() - last_beat) +
         " after its last sample beat, with " + std::to_string(h.memory.outstanding(v)) + " reads held");
  reset_live({v}, "all in flight");
  h.env.run(3000);

  // Two contexts on back-to-back writes
  h.env.wait_until([&] { return h.sb.open(v) || h.sb.open(w); }, 50000, "a victim inside a block");
  reset_live({v, w}, "two at once");
  h.env.run(3000);

  // DRAINING on withheld credits, then RESET
  h.dec.window[v] = 16;
  h.env.run(2000);
  run_dry_inside_block(h, v, "the victim to run out of LLR credits inside a block");
  (*feed)[v] = 0;
  h.sb.allow_drop(v);
  h.est.hold[v] = true;
  h.regs.write(reg::ctx(v, reg::kCtxCmd), reg::kCmdDrain);
  h.env.run(500);
  const uint32_t draining = read_ctx(h, v, reg::kCtxState) & 7;
  if (draining != reg::kDraining)
    h.env.fail(ctx_name(v) + ": CTX_STATE " + std::to_string(draining) + " after DRAIN with LLR credits withheld");
  reset_live({v}, "reset while draining");
  h.dec.withhold[v] = false;
  h.dec.window[v] = 256;

  for (int c : ctxs) (*feed)[c] = 0;
  h.finish_clean(ctxs);
  f.finish("reset_ctx_live");
}

}  // namespace

TestRegistration reg_regs_map("regs_map", test_regs_map);
TestRegistration reg_regs_axil("regs_axil", test_regs_axil);
TestRegistration reg_reset_global_live("reset_global_live", test_reset_global_live);
TestRegistration reg_reset_ctx_live("reset_ctx_live", test_reset_ctx_live);

}  // namespace tb
