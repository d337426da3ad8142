// Cycle loop, reset, global port checks and failure reporting
#pragma once
#include <cstdint>
#include <functional>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "tb_ports.h"

namespace tb {

struct Failure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

class Env {
 public:
  Env(Device &device, const std::string &test, uint64_t seed);

  void add(Agent *agent) { agents_.push_back(agent); }
  // Called every cycle after the agents have sampled
  void every_cycle(std::function<void()> task) { tasks_.push_back(std::move(task)); }

  void step();
  void run(long cycles);
  // Steps until pred() holds, failing after limit cycles
  void wait_until(const std::function<bool()> &pred, long limit, const std::string &what);

  // Holds i_rst_n low for the given cycles, then returns in the first cycle after
  void reset(int cycles);
  bool in_reset() const { return !ports_.rst_n; }
  // Cycles since i_rst_n went high (0 in the first cycle after reset)
  long since_reset() const { return since_reset_; }

  long cycle() const { return cycle_; }
  std::mt19937_64 &rng() { return rng_; }
  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(double p) { return p > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  const Ports &ports() const { return ports_; }
  const std::string &test() const { return test_; }
  uint64_t seed() const { return seed_; }

  // Throws a failure that names the test, seed and cycle
  [[noreturn]] void fail(const std::string &what) const;

  // Data ports report movement here; the watchdog fails a run that makes none
  // for the set number of cycles while work is outstanding
  void progress() { last_progress_ = cycle_; }
  void watchdog(long cycles, std::function<bool()> busy) {
    watchdog_cycles_ = cycles;
    busy_ = std::move(busy);
  }

  // Describes the models' state when a run hangs
  std::function<std::string()> describe;

  // Checks that o_smp_tready stays high outside reset
  bool check_tready = true;
  long smp_tready_low = 0;

 private:
  void check_ports();

  Device &device_;
  Ports ports_;
  std::vector<Agent *> agents_;
  std::vector<std::function<void()>> tasks_;
  std::string test_;
  uint64_t seed_;
  std::mt19937_64 rng_;
  long cycle_ = 0;
  long since_reset_ = -1;
  long reset_edges_ = 0;
  long last_progress_ = 0;
  long watchdog_cycles_ = 0;
  std::function<bool()> busy_;
};

std::string hex(uint64_t value);

}  // namespace tb
