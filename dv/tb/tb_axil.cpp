// AXI4-Lite register driver
#include "tb_axil.h"

#include <cstdio>

namespace tb {

void AxiLite::post_write(uint32_t addr, uint32_t data, uint32_t strb, std::function<void()> done) {
  Op op;
  op.write = true;
  op.waddr = addr;
  op.wdata = data;
  op.strb = strb;
  op.write_done = std::move(done);
  ops_.push_back(std::move(op));
}

void AxiLite::post_read(uint32_t addr, ReadDone done) {
  Op op;
  op.read = true;
  op.raddr = addr;
  op.read_done = std::move(done);
  ops_.push_back(std::move(op));
}

void AxiLite::post_pair(uint32_t waddr, uint32_t wdata, uint32_t raddr, ReadDone done, int read_lag) {
  Op op;
  op.write = op.read = true;
  op.waddr = waddr;
  op.wdata = wdata;
  op.raddr = raddr;
  op.read_lag = read_lag;
  op.read_done = std::move(done);
  ops_.push_back(std::move(op));
}

void AxiLite::write(uint32_t addr, uint32_t data, uint32_t strb) {
  bool done = false;
  post_write(addr, data, strb, [&done] { done = true; });
  env_.wait_until([&] { return done; }, 100000, "register write " + hex(addr));
}

uint32_t AxiLite::read(uint32_t addr) {
  bool done = false;
  uint32_t value = 0;
  post_read(addr, [&](uint32_t v) {
    value = v;
    done = true;
  });
  env_.wait_until([&] { return done; }, 100000, "register read " + hex(addr));
  return value;
}

void AxiLite::wait_idle() {
  env_.wait_until([this] { return idle(); }, 200000, "register accesses to finish");
}

void AxiLite::start() {
  op_ = std::move(ops_.front());
  ops_.pop_front();
  busy_ = true;
  started_ = env_.cycle();
  aw_ = w_ = b_ = op_.write;
  ar_ = r_ = op_.read;
  rdata_taken_ = false;
  // A pair is offered in one cycle, so it gets no skew
  const bool skew = jitter && !(op_.write && op_.read);
  aw_delay_ = skew && env_.chance(0.3) ? env_.uniform(1, 3) : 0;
  w_delay_ = skew && env_.chance(0.3) ? env_.uniform(1, 3) : 0;
  b_delay_ = jitter && env_.chance(0.3) ? env_.uniform(1, 3) : 0;
  r_delay_ = jitter && env_.chance(0.3) ? env_.uniform(1, 3) : 0;
  ar_lag_ = op_.read_lag;
}

void AxiLite::drive(Ports &p) {
  if (passive) return;
  if (!busy_ && !ops_.empty() && !env_.in_reset()) start();
  p.s_awvalid = busy_ && aw_ && aw_delay_ == 0;
  p.s_awaddr = op_.waddr;
  p.s_wvalid = busy_ && w_ && w_delay_ == 0;
  p.s_wdata = op_.wdata;
  p.s_wstrb = op_.strb;
  p.s_bready = busy_ && b_ && !aw_ && !w_ && b_delay_ == 0;
  p.s_arvalid = busy_ && ar_ && ar_lag_ == 0;
  p.s_araddr = op_.raddr;
  p.s_rready = busy_ && r_ && !ar_ && r_delay_ == 0;
}

void AxiLite::sample(const Ports &p) {
  if (passive) return;
  if (!p.rst_n) {
    if (busy_) env_.fail("register access " + hex(op_.write ? op_.waddr : op_.raddr) +
                         " cut by the global reset");
    return;
  }
  if (p.s_bvalid && !(busy_ && b_)) env_.fail("o_s_bvalid without an outstanding write");
  if (p.s_rvalid && !(busy_ && r_)) env_.fail("o_s_rvalid without an outstanding read");
  if (p.s_bvalid && (aw_ || w_))
    env_.fail("o_s_bvalid before the write address and data were both accepted");
  if (p.s_rvalid && ar_) env_.fail("o_s_rvalid before the read address was accepted");
  if (!busy_) return;

  if (p.s_awvalid && p.s_awready) aw_ = false;
  if (p.s_wvalid && p.s_wready) w_ = false;
  if (p.s_arvalid && p.s_arready) ar_ = false;
  if (p.s_bready && p.s_bvalid) {
    if (p.s_bresp != 0) env_.fail("write " + hex(op_.waddr) + " answered BRESP " + std::to_string(p.s_bresp));
    b_ = false;
    writes_done++;
    if (trace) std::printf("trace: cycle %ld write %s = %s\n", env_.cycle(), hex(op_.waddr).c_str(), hex(op_.wdata).c_str());
  }
  if (p.s_rready && p.s_rvalid) {
    if (p.s_rresp != 0) env_.fail("read " + hex(op_.raddr) + " answered RRESP " + std::to_string(p.s_rresp));
    rdata_ = p.s_rdata;
    r_ = false;
    reads_done++;
    if (trace) std::printf("trace: cycle %ld read %s = %s\n", env_.cycle(), hex(op_.raddr).c_str(), hex(rdata_).c_str());
  }

  if (aw_delay_ > 0) aw_delay_--;
  if (w_delay_ > 0) w_delay_--;
  if (!aw_ && !w_ && b_delay_ > 0) b_delay_--;
  if (!ar_ && r_delay_ > 0) r_delay_--;
  if (!aw_ && !w_ && ar_lag_ > 0) ar_lag_--;

  if (env_.cycle() - started_ > 2000)
    env_.fail("register access " + hex(op_.write ? op_.waddr : op_.raddr) +
              " not answered within 2000 cycles");

  if (!aw_ && !w_ && !b_ && !ar_ && !r_) {
    busy_ = false;
    Op op = std::move(op_);
    op_ = Op{};
    if (op.write && op.write_done) op.write_done();
    if (op.read && op.read_done) op.read_done(rdata_);
  }
}

}  // namespace tb
