// Read traffic at the memory port
#include "tb_reads.h"

#include <string>

namespace tb {

int owner_of(Harness &h, uint64_t addr) {
  if (addr >= kChannelWindow) return int((addr - kChannelWindow) >> 32);
  for (int c = 0; c < h.num_ctx; c++) {
    const uint64_t base = h.est.ring_base(c);
    if (base != 0 && addr >= base && addr < base + 16 * uint64_t(h.est.ring_entries(c))) return c;
  }
  return -1;
}

int ReadLog::counting(int ctx, long x, size_t skip) const {
  int n = 0;
  for (size_t j = 0; j < reads.size(); j++) {
    const Read &r = reads[j];
    if (j == skip || r.ctx != ctx || r.handshake > x + 1) continue;
    if (r.last < 0 || r.last >= x - 1) n++;
  }
  return n;
}

void watch_reads(Harness &h, const std::shared_ptr<ReadLog> &log) {
  log->first_error.assign(h.num_ctx, -1);
  log->error_open.assign(h.num_ctx, 0);
  Harness *hp = &h;
  h.env.every_cycle([log, hp] {
    const Ports &p = hp->env.ports();
    const long now = hp->env.cycle();
    if (!p.rst_n) return;
    if (p.s_bvalid && !log->b_was) log->b_rise = now;
    log->b_was = p.s_bvalid;
    if (!p.m_arready) {
      if (log->first_low < 0) log->first_low = now;
      log->arready_low++;
    }
    if (p.m_arvalid && p.m_arready) {
      const int c = owner_of(*hp, p.m_araddr);
      if (c < 0) hp->env.fail("read of " + hex(p.m_araddr) + " belongs to no context");
      log->open[p.m_arid] = log->reads.size();
      log->reads.push_back(ReadLog::Read{c, p.m_araddr, int(p.m_arlen) + 1, p.m_arid, now});
    }
    if (p.m_rvalid && p.m_rready) {
      auto it = log->open.find(p.m_rid);
      if (it == log->open.end()) hp->env.fail("R beat of ID " + std::to_string(p.m_rid) + " with no read open");
      ReadLog::Read &r = log->reads[it->second];
      r.got++;
      if (p.m_rresp >= 2) {
        r.error = true;
        if (log->first_error[r.ctx] < 0) {
          log->first_error[r.ctx] = now;
          log->error_open[r.ctx] = 0;
          for (const auto &o : log->open) log->error_open[r.ctx] += log->reads[o.second].ctx == r.ctx;
        }
      }
      if (p.m_rlast) {
        r.last = now;
        log->open.erase(it);
      }
    }
  });
}

std::shared_ptr<ReadLog> watch_reads(Harness &h) {
  auto log = std::make_shared<ReadLog>();
  watch_reads(h, log);
  return log;
}

long write_effect(Harness &h, const ReadLog &log) {
  return h.env.ports().s_bvalid && !log.b_was ? h.env.cycle() : log.b_rise;
}

}  // namespace tb
