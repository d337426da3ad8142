// AXI4-Lite register driver
#pragma once
#include <cstdint>
#include <deque>
#include <functional>

#include "tb_env.h"

namespace tb {

class AxiLite : public Agent {
 public:
  using ReadDone = std::function<void(uint32_t)>;

  explicit AxiLite(Env &env) : env_(env) {}

  // Queued accesses, done in order, one at a time
  void post_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF,
                  std::function<void()> done = nullptr);
  void post_read(uint32_t addr, ReadDone done);
  // A write and a read offered in the same cycle, or the read read_lag cycles
  // after both write channels were accepted; done gets the read data
  void post_pair(uint32_t waddr, uint32_t wdata, uint32_t raddr, ReadDone done, int read_lag = 0);

  // Blocking accesses: step the simulation until done
  void write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  uint32_t read(uint32_t addr);

  bool idle() const { return ops_.empty() && !busy_; }
  void wait_idle();

  // Random delays on valid skew and response readiness
  bool jitter = true;
  // Prints every access
  bool trace = false;
  // Leaves the ports to another driver and checks nothing while set
  bool passive = false;
  long writes_done = 0;
  long reads_done = 0;

  void drive(Ports &ports) override;
  void sample(const Ports &ports) override;

 private:
  struct Op {
    bool write = false;
    bool read = false;
    uint32_t waddr = 0;
    uint32_t wdata = 0;
    uint32_t strb = 0xF;
    uint32_t raddr = 0;
    int read_lag = 0;
    std::function<void()> write_done;
    ReadDone read_done;
  };

  void start();

  Env &env_;
  std::deque<Op> ops_;
  Op op_;
  bool busy_ = false;
  long started_ = 0;
  // Remaining work of the current access
  bool aw_ = false, w_ = false, b_ = false, ar_ = false, r_ = false;
  int aw_delay_ = 0, w_delay_ = 0, b_delay_ = 0, r_delay_ = 0, ar_lag_ = 0;
  bool rdata_taken_ = false;
  uint32_t rdata_ = 0;
};

}  // namespace tb
