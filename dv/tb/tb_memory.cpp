// AXI4 read slave with a sparse byte memory
#include "tb_memory.h"

#include <algorithm>

namespace tb {

Memory::Memory(Env &env, int num_ctx)
    : limit(num_ctx, 2), hold(num_ctx, false), max_ctx_outstanding(num_ctx, 0), error_cycle(num_ctx, -1), env_(env) {}

void Memory::write(uint64_t addr, const std::vector<uint8_t> &bytes) {
  for (size_t i = 0; i < bytes.size(); i++) {
    const uint64_t a = addr + i;
    auto it = words_.find(a >> 4);
    if (it == words_.end()) {
      it = words_.emplace(a >> 4, std::array<uint8_t, 16>{}).first;
      it->second.fill(0xA5);
    }
    it->second[a & 15] = bytes[i];
  }
}

uint8_t Memory::byte(uint64_t addr) const {
  auto it = words_.find(addr >> 4);
  return it == words_.end() ? 0xA5 : it->second[addr & 15];
}

void Memory::inject_error(uint64_t addr, uint64_t bytes, int resp) {
  errors_.push_back(Error{addr, bytes, resp});
}

int Memory::outstanding(int ctx) const {
  return int(std::count_if(reads_.begin(), reads_.end(), [ctx](const Read &r) { return r.ctx == ctx; }));
}

int Memory::pick() {
  std::vector<int> ready;
  const long now = env_.cycle();
  auto due = [&](const Read &r) { return r.ready_cycle <= now && !hold[r.ctx] && !(held && held(r.ctx, r.addr)); };
  for (int i = 0; i < int(reads_.size()); i++)
    if (due(reads_[i])) ready.push_back(i);
  if (ready.empty()) return -1;
  if (interleave) return ready[env_.uniform(0, int(ready.size()) - 1)];

  // Without interleaving a started burst runs to its end
  for (int i = 0; i < int(reads_.size()); i++)
    if (reads_[i].next > 0) return due(reads_[i]) ? i : -1;
  if (reorder) return ready[env_.uniform(0, int(ready.size()) - 1)];
  int oldest = 0;
  for (int i = 1; i < int(reads_.size()); i++)
    if (reads_[i].order < reads_[oldest].order) oldest = i;
  return due(reads_[oldest]) ? oldest : -1;
}

void Memory::drive(Ports &p) {
  if (stall_left_ == 0 && arready_stall_max > 0 && env_.chance(arready_stall_p)) {
    stall_left_ = env_.uniform(1, arready_stall_max);
    arready_stalls++;
    arready_longest = std::max(arready_longest, long(stall_left_));
  }
  const bool stalled = stall_left_ > 0;
  if (stalled) stall_left_--;
  p.m_arready = !env_.in_reset() && !stalled && (arready_p >= 1.0 || env_.chance(arready_p));
  if (env_.in_reset()) {
    p.m_rvalid = false;
    offered_ = false;
    return;
  }
  if (!offered_) {
    current_ = (rgap_p > 0 && env_.chance(rgap_p)) ? -1 : pick();
    offered_ = current_ >= 0;
    exokay_ = offered_ && env_.chance(exokay_p);
  }
  p.m_rvalid = offered_;
  if (!offered_) return;

  const Read &r = reads_[current_];
  const uint64_t addr = r.addr + 16 * uint64_t(r.next);
  for (int w = 0; w < 4; w++) {
    uint32_t v = 0;
    for (int b = 0; b < 4; b++) v |= uint32_t(byte(addr + 4 * w + b)) << (8 * b);
    p.m_rdata[w] = v;
  }
  p.m_rid = r.id;
  p.m_rlast = r.next == r.beats - 1;
  p.m_rresp = exokay_ ? 1 : 0;
  for (const Error &e : errors_)
    if (addr + 16 > e.addr && addr < e.addr + e.bytes) p.m_rresp = uint32_t(e.resp);

  // The junk depends on the address alone, so it stays put while the beat waits
  if (error_junk && p.m_rresp >= 2)
    for (int w = 0; w < 4; w++) {
      uint64_t x = (addr + uint64_t(w)) * 0x9E3779B97F4A7C15ull ^ env_.seed();
      x ^= x >> 29;
      x *= 0xBF58476D1CE4E5B9ull;
      p.m_rdata[w] = uint32_t(x ^ (x >> 32));
    }
}

void Memory::accept(const Ports &p) {
  const uint64_t addr = p.m_araddr;
  const int beats = int(p.m_arlen) + 1;
  const uint64_t bytes = 16 * uint64_t(beats);
  const std::string what = "read " + hex(addr) + " ARID " + std::to_string(p.m_arid) +
                           " ARLEN " + std::to_string(p.m_arlen);

  if (quiesced) env_.fail(what + " issued after STATUS.QUIESCED was read as set");
  if (p.m_arsize != 4) env_.fail(what + " has ARSIZE " + std::to_string(p.m_arsize));
  if (p.m_arburst != 1) env_.fail(what + " has ARBURST " + std::to_string(p.m_arburst));
  if (addr % 16) env_.fail(what + " is not 16-byte aligned");
  if (addr >> 40) env_.fail(what + " beyond 40 bits");
  if ((addr & 0xFFF) + bytes > 4096) env_.fail(what + " crosses a 4 KB boundary");
  for (const Read &r : reads_)
    if (r.id == p.m_arid) env_.fail(what + " reuses an ID that is still outstanding");
  if (int(reads_.size()) >= kTrackers) env_.fail(what + " is a ninth outstanding read");

  std::string why;
  const int ctx = checker_ ? checker_->check_read(addr, bytes, why) : 0;
  if (ctx < 0) env_.fail(what + ": " + why);
  if (outstanding(ctx) >= limit[ctx])
    env_.fail(what + " of context " + std::to_string(ctx) + " exceeds its AXI_LIMIT of " +
              std::to_string(limit[ctx]));
  // A read presented before the cut-off stays presented until ARREADY, however long that takes
  if (error_cycle[ctx] >= 0 && ar_first_ > error_cycle[ctx] + 16)
    env_.fail(what + " of context " + std::to_string(ctx) + " presented from cycle " + std::to_string(ar_first_) +
              ", after its AXI error at cycle " + std::to_string(error_cycle[ctx]));

  // A read that starts where the context's previous one ended on a 4 KB line was split
  auto it = last_end_.find(uint64_t(ctx));
  if (it != last_end_.end() && it->second == addr && (addr & 0xFFF) == 0) splits_at_4k++;
  last_end_[uint64_t(ctx)] = addr + bytes;

  Read r;
  r.id = p.m_arid;
  r.addr = addr;
  r.beats = beats;
  r.ready_cycle = env_.cycle() + env_.uniform(latency_min, std::max(latency_min, latency_max));
  r.order = order_++;
  r.ctx = ctx;
  reads_.push_back(r);
  reads++;
  max_outstanding = std::max(max_outstanding, int(reads_.size()));
  max_ctx_outstanding[ctx] = std::max(max_ctx_outstanding[ctx], outstanding(ctx));
}

void Memory::sample(const Ports &p) {
  if (!p.rst_n) {
    if (!reads_.empty() && !reset_drops_reads)
      env_.fail("global reset with " + std::to_string(reads_.size()) + " reads outstanding");
    reads_.clear();
    offered_ = false;
    ar_pending_ = false;
    last_end_.clear();

    // AXI_LIMIT and FAULT return to their reset values with every other register
    std::fill(limit.begin(), limit.end(), 2);
    std::fill(error_cycle.begin(), error_cycle.end(), -1);
    return;
  }

  // AR must hold steady until accepted
  if (ar_pending_) {
    if (!p.m_arvalid) env_.fail("o_m_arvalid dropped before o_m_arready");
    if (p.m_araddr != last_ar_.m_araddr || p.m_arid != last_ar_.m_arid ||
        p.m_arlen != last_ar_.m_arlen)
      env_.fail("AR fields changed while o_m_arvalid waited for o_m_arready");
  }
  if (p.m_arvalid && !ar_pending_) ar_first_ = env_.cycle();
  ar_pending_ = p.m_arvalid && !p.m_arready;
  last_ar_ = p;

  if (p.m_arvalid && p.m_arready) {
    accept(p);
    env_.progress();
  }

  if (offered_ && p.m_rready) {
    Read &r = reads_[current_];
    if (p.m_rresp >= 2) {
      error_beats++;
      if (error_cycle[r.ctx] < 0) error_cycle[r.ctx] = env_.cycle();
    } else if (p.m_rresp == 1) {
      exokay_beats++;
    }
    if (last_rid_open_ && last_rid_ != r.id) interleaved++;
    if (r.next == 0)
      for (const Read &o : reads_)
        if (o.order < r.order) {
          reordered++;
          break;
        }
    r.next++;
    beats++;
    last_rid_ = r.id;
    last_rid_open_ = r.next < r.beats;
    if (r.next == r.beats) {
      if (on_read_done) on_read_done(r.ctx, r.addr, 16 * uint64_t(r.beats), env_.cycle());
      reads_.erase(reads_.begin() + current_);
    }
    offered_ = false;
    env_.progress();
  }
}

}  // namespace tb
