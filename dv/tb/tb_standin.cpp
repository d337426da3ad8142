// Behavioural stand-in for jmd_top, used to check the testbench models without the RTL
#include "tb_standin.h"

#include <algorithm>

#include "tb_regs.h"

namespace tb {

StandIn::StandIn(const jmd::Build &build) : build_(build), num_ctx_(build.num_ctx) { reset(); }

void StandIn::reset() {
  ctx_.assign(num_ctx_, Ctx{});
  for (auto &c : ctx_) {
    c.smp_ceil = uint32_t((num_ctx_ * 8 - 4 * num_ctx_) / 2);
    c.egr_rsv = 3 | uint32_t((64 - 3 * num_ctx_) / 2) << 16;
  }
  have_aw_ = have_w_ = bpend_ = rpend_ = false;
  half_ = false;
  scr_.clear();
  ar_.clear();
  outstanding_.clear();
}

jmd::Mode StandIn::mode_of(uint32_t cfg, uint32_t clamp) const {
  jmd::Mode m;
  m.nr = int(cfg & 31);
  m.nt = int((cfg >> 8) & 15);
  m.mod = int((cfg >> 12) & 3);
  m.k = 4 << ((cfg >> 16) & 3);
  m.llr_scale = int(cfg >> 24);
  m.clamp = int(clamp & 127);
  return m;
}

bool StandIn::cfg_valid(uint32_t cfg) const {
  const jmd::Mode m = mode_of(cfg, 0);
  const int kc = int((cfg >> 16) & 3);
  return m.nr >= 4 && m.nr <= build_.nr_max && m.nt >= 2 && m.nt <= std::min(build_.nt_max, m.nr) &&
         m.mod <= 2 && kc <= 2 && m.k <= build_.k_max;
}

uint32_t StandIn::read_reg(uint32_t a) {
  switch (a) {
    case reg::kId: return reg::kIdValue;
    case reg::kCaps:
      return uint32_t(build_.num_ctx) | uint32_t(build_.nr_max) << 8 | uint32_t(build_.nt_max) << 16 |
             uint32_t(build_.k_max) << 24 | reg::kCapsApri;
    case reg::kIrqStatus: {
      uint32_t v = 0;
      for (int c = 0; c < num_ctx_; c++)
        if (ctx_[c].event & ctx_[c].event_en) v |= 1u << c;
      return v;
    }
    default: break;
  }
  if (a < 0x100 || a >= 0x100 + 0x80 * uint32_t(num_ctx_)) return 0;
  Ctx &c = ctx_[(a - 0x100) / 0x80];
  switch ((a - 0x100) % 0x80) {
    case reg::kCfg: return c.cfg;
    case reg::kCfgClamp: return c.clamp;
    case reg::kCfgStatus: return c.pending ? 1 | c.pend_idx << 16 : 0;
    case reg::kCfgActive: return c.active;
    case reg::kCfgActClamp: return c.act_clamp;
    case reg::kWeight: return c.weight;
    case reg::kRate: return c.rate;
    case reg::kSmpCeil: return c.smp_ceil;
    case reg::kEgrRsv: return c.egr_rsv;
    case reg::kRingBaseLo: return uint32_t(c.ring_base) & 0xFFFFFFF0u;
    case reg::kRingBaseHi: return uint32_t(c.ring_base >> 32) & 0xFF;
    case reg::kRingSize: return c.ring_size;
    case reg::kRingProd: return c.prod;
    case reg::kRingCons: return c.cons;
    case reg::kAxiLimit: return c.axi_limit;
    case reg::kCtxState: return c.state;
    case reg::kEvent: return c.event;
    case reg::kEventEn: return c.event_en;
    case reg::kStatVec: return c.stat[0];
    case reg::kStatBlk: return c.stat[1];
    case reg::kStatDrop: return c.stat[2];
    case reg::kStatProto: return c.stat[3];
    case reg::kStatQr: return c.stat[4];
    default: return 0;
  }
}

void StandIn::write_reg(uint32_t a, uint32_t d) {
  if (a < 0x100 || a >= 0x100 + 0x80 * uint32_t(num_ctx_)) return;
  const int n = int((a - 0x100) / 0x80);
  Ctx &c = ctx_[n];
  const bool disabled = c.state == 0;
  switch ((a - 0x100) % 0x80) {
    case reg::kCfg: c.cfg = d; break;
    case reg::kCfgClamp: c.clamp = d & 127; break;
    case reg::kCfgCommit:
      if (!(d & 1)) break;
      if (!cfg_valid(c.cfg)) {
        c.event |= reg::kEvtCfgErr;
      } else if (disabled && c.prod == c.cons) {
        c.active = c.cfg;
        c.act_clamp = c.clamp;
      } else if (c.pending && c.prod != c.pend_idx) {
        c.event |= reg::kEvtCfgBusy;
      } else {
        c.pending = true;
        c.pend_cfg = c.cfg;
        c.pend_clamp = c.clamp;
        c.pend_idx = c.prod;
      }
      break;
    case reg::kWeight: c.weight = d & 31; break;
    case reg::kSmpCeil: if (disabled) c.smp_ceil = d & 255; break;
    case reg::kRingBaseLo: if (disabled) c.ring_base = (c.ring_base & ~0xFFFFFFFFull) | (d & 0xFFFFFFF0u); break;
    case reg::kRingBaseHi: if (disabled) c.ring_base = (c.ring_base & 0xFFFFFFFFull) | uint64_t(d & 0xFF) << 32; break;
    case reg::kRingSize: if (disabled) c.ring_size = d & 15; break;
    case reg::kRingProd: c.prod = d & 0xFFFF; break;
    case reg::kAxiLimit: if ((d & 15) >= 1 && (d & 15) <= 8) c.axi_limit = d & 15; break;
    case reg::kCtxCmd:
      if ((d & reg::kCmdEnable) && disabled) {
        c.state = 1;
        scr_.push_back({uint32_t(n), 64, 0});
        c.credits_owed = 64;
        if (flaw == Flaw::extra_credit && n == 0)
          for (int k = 0; k < 3; k++) scr_.push_back({uint32_t(n), 255, 0});
      }
      break;
    case reg::kEvent: c.event &= ~d; break;
    case reg::kEventEn: c.event_en = d & reg::kEvtAll; break;
    case reg::kStatClr: if (d & 1) std::fill(std::begin(c.stat), std::end(c.stat), 0); break;
    default: break;
  }
}

void StandIn::issue_reads() {
  if (!ar_.empty()) return;
  for (int n = 0; n < num_ctx_; n++) {
    Ctx &c = ctx_[n];
    if (c.state != 1 || c.reads > 0) continue;
    // A waiting job's channel first, then the next descriptor, at most two ahead
    for (int j = 0; j < int(c.jobs.size()); j++) {
      Ctx::Job &job = c.jobs[j];
      if (job.ready || job.requested) continue;
      job.requested = true;
      job.channel.assign(size_t(job.expected_bytes), 0);
      uint64_t addr = job.addr;
      int left = job.expected_bytes / 16;
      while (left > 0) {
        int beats = left;
        if (flaw != Flaw::cross_4k) beats = std::min<int>(beats, int((4096 - (addr & 0xFFF)) / 16));
        ar_.push_back(Read{n, false, job.serial, addr, beats});
        addr += 16 * uint64_t(beats);
        left -= beats;
      }
      return;
    }
    if (c.fetched != c.prod && c.jobs.size() < 2) {
      const uint64_t slot = c.ring_base + 16 * uint64_t(c.fetched & ((1u << c.ring_size) - 1));
      ar_.push_back(Read{n, true, 0, slot, 1});
      c.fetched = (c.fetched + 1) & 0xFFFF;
      return;
    }
  }
}

void StandIn::detect_one() {
  for (int i = 0; i < num_ctx_; i++) {
    const int n = (detect_rr_ + i) % num_ctx_;
    Ctx &c = ctx_[n];
    if (c.jobs.empty() || !c.jobs.front().ready || c.samples.empty() || c.beats.size() > 64) continue;
    detect_rr_ = (n + 1) % num_ctx_;
    Ctx::Job &job = c.jobs.front();
    const std::array<jmd::Cplx, 16> y = c.samples.front();
    c.samples.pop_front();
    std::vector<int8_t> llr = jmd::detect(build_, job.mode, job.qr, std::vector<jmd::Cplx>(y.begin(), y.begin() + build_.nr_max));
    if (flaw == Flaw::corrupt_llr && blocks_out_ == 2 && job.done == 1 && !flaw_done_) {
      llr[1] ^= 4;
      flaw_done_ = true;
    }
    const bool skip = flaw == Flaw::lose_block && blocks_out_ == 1;
    if (!skip) c.open_block.insert(c.open_block.end(), llr.begin(), llr.end());
    c.stat[0]++;
    job.done++;
    if (job.done == job.len) {
      for (size_t at = 0; at < c.open_block.size(); at += 16) {
        Ctx::Beat b;
        const size_t m = std::min<size_t>(16, c.open_block.size() - at);
        for (size_t k = 0; k < m; k++) b.data[k] = uint8_t(c.open_block[at + k]);
        b.keep = m == 16 ? 0xFFFF : (1u << m) - 1;
        b.last = at + m == c.open_block.size();
        if (flaw == Flaw::bad_tkeep && b.last && m < 16 && !flaw_done_) {
          b.keep = 0xFFFF;
          flaw_done_ = true;
        }
        c.beats.push_back(b);
      }
      c.open_block.clear();
      c.jobs.pop_front();
      blocks_out_++;
    }
    return;
  }
}

void StandIn::settle(Ports &p) {
  in_ = p;
  Ports &o = out_;
  const bool on = p.rst_n;
  o.smp_tready = on;
  o.apr_tready = on;
  o.m_rready = on;
  o.s_awready = on && !have_aw_ && !bpend_;
  o.s_wready = on && !have_w_ && !bpend_;
  o.s_bvalid = on && bpend_;
  o.s_bresp = 0;
  o.s_arready = on && !rpend_;
  o.s_rvalid = on && rpend_;
  o.s_rdata = rdata_;
  o.s_rresp = 0;
  o.active = on && since_reset_ >= 1;

  o.scr_valid = on && !scr_.empty();
  if (o.scr_valid) {
    o.scr_ctx = scr_.front()[0];
    o.scr_count = scr_.front()[1];
    o.scr_clear = scr_.front()[2];
  }
  o.m_arvalid = on && !ar_.empty();
  if (o.m_arvalid) {
    o.m_araddr = ar_.front().addr;
    o.m_arlen = uint32_t(ar_.front().beats - 1);
    o.m_arsize = 4;
    o.m_arburst = 1;
    Read &r = ar_.front();
    if (r.id < 0) {
      uint32_t id = 0;
      while (outstanding_.count(id) && flaw != Flaw::reuse_id) id++;
      if (id < 8) r.id = int(id);
    }
    o.m_arid = uint32_t(std::max(r.id, 0));
    if (r.id < 0) o.m_arvalid = false;

    // A channel block split at a 4 KB line queues two reads of one context, and
    // the second waits until the context is below its AXI_LIMIT again
    if (ctx_[r.ctx].reads >= int(ctx_[r.ctx].axi_limit)) o.m_arvalid = false;
  }

  // One beat a cycle from the contexts that hold a credit
  o.llr_tvalid = false;
  o.lab_valid = false;
  if (on)
    for (int i = 0; i < num_ctx_; i++) {
      const int n = (egress_rr_ + i) % num_ctx_;
      Ctx &c = ctx_[n];
      if (c.beats.empty() || (c.llr_credit <= 0 && flaw != Flaw::beat_without_credit)) continue;
      o.llr_tvalid = true;
      o.llr_tid = uint32_t(n);
      if (flaw == Flaw::wrong_tid && blocks_out_ >= 3 && !flaw_done_) o.llr_tid = uint32_t((n + 1) % num_ctx_);
      const auto &b = c.beats.front();
      for (int w = 0; w < 4; w++)
        o.llr_tdata[w] = uint32_t(b.data[4 * w]) | uint32_t(b.data[4 * w + 1]) << 8 |
                         uint32_t(b.data[4 * w + 2]) << 16 | uint32_t(b.data[4 * w + 3]) << 24;
      o.llr_tkeep = b.keep;
      o.llr_tlast = b.last;
      break;
    }
  o.irq = false;
  for (auto &c : ctx_)
    if (on && (c.event & c.event_en)) o.irq = true;

  // Hand the outputs over, keeping the inputs
  const Ports inputs = p;
  p = o;
  p.rst_n = inputs.rst_n;
  p.smp_tvalid = inputs.smp_tvalid;
  p.smp_tdata = inputs.smp_tdata;
  p.smp_tdest = inputs.smp_tdest;
  p.smp_tuser = inputs.smp_tuser;
  p.smp_tlast = inputs.smp_tlast;
  p.m_arready = inputs.m_arready;
  p.m_rvalid = inputs.m_rvalid;
  p.m_rdata = inputs.m_rdata;
  p.m_rid = inputs.m_rid;
  p.m_rresp = inputs.m_rresp;
  p.m_rlast = inputs.m_rlast;
  p.llr_tready = inputs.llr_tready;
  p.lcr_valid = inputs.lcr_valid;
  p.lcr_ctx = inputs.lcr_ctx;
  p.lcr_count = inputs.lcr_count;
  p.s_awvalid = inputs.s_awvalid;
  p.s_awaddr = inputs.s_awaddr;
  p.s_wvalid = inputs.s_wvalid;
  p.s_wdata = inputs.s_wdata;
  p.s_wstrb = inputs.s_wstrb;
  p.s_bready = inputs.s_bready;
  p.s_arvalid = inputs.s_arvalid;
  p.s_araddr = inputs.s_araddr;
  p.s_rready = inputs.s_rready;
}

void StandIn::clock() {
  const Ports &i = in_;
  const Ports &o = out_;
  cycle_++;
  if (!i.rst_n) {
    reset();
    since_reset_ = 0;
    return;
  }
  since_reset_++;

  // Registers: a read in the same cycle as a write sees the old value
  if (i.s_arvalid && o.s_arready) {
    rdata_ = read_reg(i.s_araddr);
    rpend_ = true;
  } else if (o.s_rvalid && i.s_rready) {
    rpend_ = false;
  }
  if (i.s_awvalid && o.s_awready) {
    have_aw_ = true;
    aw_ = i.s_awaddr;
  }
  if (i.s_wvalid && o.s_wready) {
    have_w_ = true;
    w_ = i.s_wdata;
    wstrb_ = i.s_wstrb;
  }
  if (o.s_bvalid && i.s_bready) bpend_ = false;
  if (have_aw_ && have_w_) {
    if (wstrb_ == 0xF) write_reg(aw_, w_);
    have_aw_ = have_w_ = false;
    bpend_ = true;
  }

  if (o.scr_valid) scr_.pop_front();

  // Sample credit: keep 16 or more unspent while the space allows
  for (int n = 0; n < num_ctx_; n++) {
    Ctx &c = ctx_[n];
    const int space = 16 * (4 + int(c.smp_ceil));
    if (c.state == 1 && scr_.size() < 4 && c.credits_owed < 16 &&
        c.credits_owed + int(c.samples.size()) + 16 <= space) {
      scr_.push_back({uint32_t(n), 16, 0});
      c.credits_owed += 16;
    }
  }

  // Samples
  if (i.smp_tvalid) {
    const int n = int(i.smp_tdest);
    if (i.smp_tuser & 2) {
      half_ = true;
      half_ctx_ = n;
      half_data_ = i.smp_tdata;
    } else if (half_ && half_ctx_ == n) {
      half_ = false;
      Ctx &c = ctx_[n];
      if (c.state == 1 && c.credits_owed > 0) {
        c.credits_owed--;
        std::array<jmd::Cplx, 16> y{};
        for (int f = 0; f < 16; f++) {
          const uint32_t w = f < 8 ? half_data_[f] : i.smp_tdata[f - 8];
          y[f] = jmd::Cplx{int16_t(w & 0xFFFF), int16_t(w >> 16)};
        }
        c.samples.push_back(y);
      } else {
        c.stat[2]++;
      }
    }
  }

  // Read master
  if (o.m_arvalid && i.m_arready) {
    Read r = ar_.front();
    ar_.pop_front();
    ctx_[r.ctx].reads++;
    if (outstanding_.count(o.m_arid)) ctx_[outstanding_[o.m_arid].ctx].reads--;
    outstanding_[o.m_arid] = r;
  }
  if (i.m_rvalid) {
    auto it = outstanding_.find(i.m_rid);
    if (it != outstanding_.end()) {
      Read &r = it->second;
      Ctx &c = ctx_[r.ctx];
      std::array<uint8_t, 16> bytes{};
      for (int k = 0; k < 16; k++) bytes[k] = uint8_t(i.m_rdata[k / 4] >> (8 * (k % 4)));
      if (r.descriptor) {
        uint64_t addr = 0;
        for (int k = 0; k < 5; k++) addr |= uint64_t(bytes[k]) << (8 * k);
        Ctx::Job job;
        if (c.pending && ((c.cons - c.pend_idx) & 0xFFFF) < 0x8000) {
          c.active = c.pend_cfg;
          c.act_clamp = c.pend_clamp;
          c.pending = false;
        }
        job.mode = mode_of(c.active, c.act_clamp);
        job.len = bytes[8] | bytes[9] << 8;
        job.serial = serial_++;
        job.addr = addr;
        job.expected_bytes = (16 + 4 * job.mode.nr * job.mode.nt + 15) & ~15;
        c.jobs.push_back(job);
        c.cons = (c.cons + 1) & 0xFFFF;
      } else {
        auto jt = std::find_if(c.jobs.begin(), c.jobs.end(), [&](const Ctx::Job &x) { return x.serial == r.job; });
        Ctx::Job &job = *jt;
        std::copy(bytes.begin(), bytes.end(), job.channel.begin() + long(r.addr - job.addr) + 16 * r.got);
        r.got++;
        job.received += 16;
        if (job.received == job.expected_bytes) {
          const jmd::Mode &m = job.mode;
          std::vector<std::vector<jmd::Cplx>> h(m.nr, std::vector<jmd::Cplx>(m.nt));
          for (int f = 0; f < m.nr; f++)
            for (int s = 0; s < m.nt; s++) {
              const size_t at = 16 + 4 * size_t(s * m.nr + f);
              h[f][s] = jmd::Cplx{int16_t(job.channel[at] | job.channel[at + 1] << 8),
                                  int16_t(job.channel[at + 2] | job.channel[at + 3] << 8)};
            }
          const uint32_t nv = job.channel[0] | job.channel[1] << 8 | job.channel[2] << 16 | uint32_t(job.channel[3]) << 24;
          job.qr = jmd::sorted_qr(build_, m, h, nv);
          job.ready = true;
          c.stat[4]++;
        }
      }
      if (i.m_rlast) {
        c.reads--;
        outstanding_.erase(it);
      }
    }
  }
  issue_reads();

  // Detection, one vector a frame
  if (cycle_ % 4 == 0) detect_one();

  if (o.llr_tvalid && i.llr_tready) {
    int n = int(o.llr_tid);
    if (flaw == Flaw::wrong_tid && blocks_out_ >= 3 && !flaw_done_) {
      n = (n + num_ctx_ - 1) % num_ctx_;
      flaw_done_ = true;
    }
    Ctx &src = ctx_[n];
    if (src.beats.front().last) src.stat[1]++;
    src.beats.pop_front();
    src.llr_credit--;
    egress_rr_ = (n + 1) % num_ctx_;
  }
  if (i.lcr_valid) ctx_[i.lcr_ctx].llr_credit += int(i.lcr_count);
}

}  // namespace tb
