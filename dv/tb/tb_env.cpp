// Cycle loop, reset, global port checks and failure reporting
#include "tb_env.h"

#include <cstdio>

namespace tb {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

Env::Env(Device &device, const std::string &test, uint64_t seed)
    : device_(device), test_(test), seed_(seed), rng_(seed * 0x9E3779B97F4A7C15ull + 1) {}

void Env::fail(const std::string &what) const {
  throw Failure("test=" + test_ + " seed=" + std::to_string(seed_) +
                " cycle=" + std::to_string(cycle_) + ": " + what);
}

void Env::step() {
  for (Agent *agent : agents_) agent->drive(ports_);
  device_.settle(ports_);
  if (device_.error()) fail("simulation error reported by the RTL (assertion or $error)");
  check_ports();
  for (Agent *agent : agents_) agent->sample(ports_);
  for (auto &task : tasks_) task();
  device_.clock();
  if (device_.error()) fail("simulation error reported by the RTL (assertion or $error)");
  cycle_++;
  if (ports_.rst_n) since_reset_++;
  reset_edges_ = ports_.rst_n ? 0 : reset_edges_ + 1;

  if (watchdog_cycles_ > 0 && busy_ && cycle_ - last_progress_ > watchdog_cycles_) {
    if (busy_())
      fail("watchdog: no data moved on any port for " + std::to_string(watchdog_cycles_) +
           " cycles with work outstanding" + (describe ? describe() : std::string()));
    last_progress_ = cycle_;
  }
}

void Env::check_ports() {
  const Ports &p = ports_;
  // The reset is synchronous, so the outputs are defined from the first edge with i_rst_n low
  if (!p.rst_n && reset_edges_ == 0) return;
  if (!p.rst_n) {
    struct Out {
      const char *name;
      bool value;
    };
    const Out outs[] = {{"o_smp_tready", p.smp_tready}, {"o_m_arvalid", p.m_arvalid},
                        {"o_m_rready", p.m_rready},     {"o_s_awready", p.s_awready},
                        {"o_s_wready", p.s_wready},     {"o_s_arready", p.s_arready},
                        {"o_s_bvalid", p.s_bvalid},     {"o_s_rvalid", p.s_rvalid},
                        {"o_llr_tvalid", p.llr_tvalid}, {"o_scr_valid", p.scr_valid},
                        {"o_lab_valid", p.lab_valid},   {"o_apr_tready", p.apr_tready},
                        {"o_acr_valid", p.acr_valid},   {"o_irq", p.irq},
                        {"o_active", p.active}};
    for (const Out &o : outs)
      if (o.value) fail(std::string(o.name) + " high during the global reset");
    return;
  }

  // First cycles after reset
  if (since_reset_ == 0) {
    if (!p.smp_tready || !p.apr_tready || !p.m_rready || !p.s_awready || !p.s_wready || !p.s_arready)
      fail("a ready output is low in the first cycle after reset (tready " +
           std::to_string(p.smp_tready) + ", a priori tready " + std::to_string(p.apr_tready) + ", rready " +
           std::to_string(p.m_rready) +
           ", awready " + std::to_string(p.s_awready) + ", wready " +
           std::to_string(p.s_wready) + ", arready " + std::to_string(p.s_arready) + ")");
    if (p.active) fail("o_active high in the first cycle after reset");
  }
  if (since_reset_ >= 1 && !p.active) fail("o_active low after the first cycle out of reset");

  if (!p.smp_tready) {
    smp_tready_low++;
    if (check_tready) fail("o_smp_tready low outside reset");
  }
  if (!p.apr_tready) fail("o_apr_tready low outside reset");
  if (!p.m_rready) fail("o_m_rready low outside reset");
}

void Env::run(long cycles) {
  for (long i = 0; i < cycles; i++) step();
}

void Env::wait_until(const std::function<bool()> &pred, long limit, const std::string &what) {
  const long start = cycle_;
  while (!pred()) {
    if (cycle_ - start > limit)
      fail("timed out after " + std::to_string(limit) + " cycles waiting for " + what +
           (describe ? describe() : std::string()));
    step();
  }
}

void Env::reset(int cycles) {
  ports_.rst_n = false;
  since_reset_ = -1;
  for (int i = 0; i < cycles; i++) step();
  ports_.rst_n = true;
  since_reset_ = 0;
  last_progress_ = cycle_;
}

}  // namespace tb
