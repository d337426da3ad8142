// jmd_top harness: +test=NAME +seed=N
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>

#include "Vjmd_top.h"
#include "tb_harness.h"
#include "tb_latency.h"
#include "tb_tests.h"
#include "verilated.h"

namespace {

class TopDevice : public tb::Device {
 public:
  explicit TopDevice(VerilatedContext *context) : context_(context), top_(new Vjmd_top{context}) {}

  void settle(tb::Ports &p) override {
    Vjmd_top &t = *top_;
    t.i_rst_n = p.rst_n;
    t.i_smp_tvalid = p.smp_tvalid;
    for (int i = 0; i < 8; i++) t.i_smp_tdata[i] = p.smp_tdata[i];
    t.i_smp_tdest = p.smp_tdest;
    t.i_smp_tuser = p.smp_tuser;
    t.i_smp_tlast = p.smp_tlast;
    t.i_m_arready = p.m_arready;
    t.i_m_rvalid = p.m_rvalid;
    for (int i = 0; i < 4; i++) t.i_m_rdata[i] = p.m_rdata[i];
    t.i_m_rid = p.m_rid;
    t.i_m_rresp = p.m_rresp;
    t.i_m_rlast = p.m_rlast;
    t.i_llr_tready = p.llr_tready;
    t.i_lcr_valid = p.lcr_valid;
    t.i_lcr_ctx = p.lcr_ctx;
    t.i_lcr_count = p.lcr_count;
    t.i_s_awvalid = p.s_awvalid;
    t.i_s_awaddr = p.s_awaddr;
    t.i_s_wvalid = p.s_wvalid;
    t.i_s_wdata = p.s_wdata;
    t.i_s_wstrb = p.s_wstrb;
    t.i_s_bready = p.s_bready;
    t.i_s_arvalid = p.s_arvalid;
    t.i_s_araddr = p.s_araddr;
    t.i_s_rready = p.s_rready;
    t.i_apr_tvalid = p.apr_tvalid;
    for (int i = 0; i < 4; i++) t.i_apr_tdata[i] = p.apr_tdata[i];
    t.i_apr_tkeep = p.apr_tkeep;
    t.i_apr_tdest = p.apr_tdest;
    t.i_apr_tlast = p.apr_tlast;

    t.i_clk = 0;
    t.eval();
    context_->timeInc(1);

    p.smp_tready = t.o_smp_tready;
    p.scr_valid = t.o_scr_valid;
    p.scr_ctx = t.o_scr_ctx;
    p.scr_count = t.o_scr_count;
    p.scr_clear = t.o_scr_clear;
    p.m_arvalid = t.o_m_arvalid;
    p.m_araddr = t.o_m_araddr;
    p.m_arid = t.o_m_arid;
    p.m_arlen = t.o_m_arlen;
    p.m_arsize = t.o_m_arsize;
    p.m_arburst = t.o_m_arburst;
    p.m_rready = t.o_m_rready;
    p.llr_tvalid = t.o_llr_tvalid;
    for (int i = 0; i < 4; i++) p.llr_tdata[i] = t.o_llr_tdata[i];
    p.llr_tkeep = t.o_llr_tkeep;
    p.llr_tlast = t.o_llr_tlast;
    p.llr_tid = t.o_llr_tid;
    p.lab_valid = t.o_lab_valid;
    p.lab_ctx = t.o_lab_ctx;
    p.s_awready = t.o_s_awready;
    p.s_wready = t.o_s_wready;
    p.s_bvalid = t.o_s_bvalid;
    p.s_bresp = t.o_s_bresp;
    p.s_arready = t.o_s_arready;
    p.s_rvalid = t.o_s_rvalid;
    p.s_rdata = t.o_s_rdata;
    p.s_rresp = t.o_s_rresp;
    p.apr_tready = t.o_apr_tready;
    p.acr_valid = t.o_acr_valid;
    p.acr_ctx = t.o_acr_ctx;
    p.acr_count = t.o_acr_count;
    p.acr_clear = t.o_acr_clear;
    p.irq = t.o_irq;
    p.active = t.o_active;
  }

  void clock() override {
    top_->i_clk = 1;
    top_->eval();
    context_->timeInc(1);
  }

  bool error() const override {
    if (!tolerate) return context_->gotError() || context_->errorCount() > 0;
    return false;
  }

  // Triage only: the run goes on past RTL errors, which still fail it at the end
  bool tolerate = false;
  int errors() const { return context_->errorCount(); }

  void finish() override { top_->final(); }

 private:
  VerilatedContext *context_;
  std::unique_ptr<Vjmd_top> top_;
};

std::string plusarg(VerilatedContext &context, const char *name, const char *fallback) {
  const std::string match = context.commandArgsPlusMatch(name);
  const std::string prefix = std::string("+") + name + "=";
  if (match.compare(0, prefix.size(), prefix) != 0) return fallback;
  return match.substr(prefix.size());
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  // Random initial state of every register and memory
  context->randReset(2);

  const std::string test = plusarg(*context, "test", "smoke");
  const uint64_t seed = std::strtoull(plusarg(*context, "seed", "1").c_str(), nullptr, 10);
#ifdef JMD_REDUCED
  const jmd::Build build = jmd::Build::reduced();
  const char *build_name = "reduced";
#else
  const jmd::Build build = jmd::Build::full();
  const char *build_name = "full";
#endif

  const auto &registry = tb::tests();
  auto it = registry.find(test);
  if (it == registry.end()) {
    std::printf("FAIL test=%s seed=%llu: no such test; known:", test.c_str(), (unsigned long long)seed);
    for (const auto &t : registry) std::printf(" %s", t.first.c_str());
    std::printf("\n");
    return 1;
  }

  TopDevice device(context.get());
  device.tolerate = !plusarg(*context, "continue_on_error", "").empty();
  if (device.tolerate) context->errorLimit(1000000);
  std::printf("info: test %s, seed %llu, %s build\n", test.c_str(), (unsigned long long)seed, build_name);
  int status = 0;
  const auto wall = std::chrono::steady_clock::now();
  try {
    tb::Harness h(device, test, seed, build);
    h.regs.trace = !plusarg(*context, "trace", "").empty();
    it->second(h);
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall).count();
    std::printf("info: %ld cycles in %.1f s\n", h.env.cycle(), seconds);
    const tb::LatencyLog &log = tb::latency_log();
    std::printf("info: latency monitor: %ld groups measured, %ld aborts, %ld open groups discarded\n", log.measured,
                log.aborts, log.discarded);
    if (device.errors()) {
      std::printf("FAIL test=%s seed=%llu: %d errors reported by the RTL\n", test.c_str(),
                  (unsigned long long)seed, device.errors());
      status = 1;
    } else {
      std::printf("PASS\n");
    }
  } catch (const tb::Failure &f) {
    std::printf("FAIL %s\n", f.what());
    if (device.errors()) std::printf("info: %d errors reported by the RTL\n", device.errors());
    status = 1;
  } catch (const std::exception &e) {
    std::printf("FAIL test=%s seed=%llu: harness exception: %s\n", test.c_str(), (unsigned long long)seed,
                e.what());
    status = 1;
  }
  device.finish();
  std::fflush(stdout);
  return status;
}
