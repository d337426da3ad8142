// Read traffic at the memory port, as the test files see it
#pragma once
#include <cstddef>
#include <cstdint>
#include <map>
#include <memory>
#include <vector>

#include "tb_harness.h"

namespace tb {

// The estimator places channel blocks of context c in the 4 GB window at 0x80_0000_0000 + (c << 32)
constexpr uint64_t kChannelWindow = 0x8000000000ull;

// Context whose ring or channel window holds the address, -1 for none
int owner_of(Harness &h, uint64_t addr);

// Every AR handshake and R beat at the ports, for checks made after the run
struct ReadLog {
  struct Read {
    int ctx;
    uint64_t addr;
    int beats;
    uint32_t id;
    long handshake;
    long last = -1;
    int got = 0;
    bool error = false;
  };
  std::vector<Read> reads;
  std::map<uint32_t, size_t> open;
  std::vector<long> first_error;  // first error beat per context since it was last armed, -1 if none
  std::vector<int> error_open;    // reads of the context open when that beat came, its own included
  long arready_low = 0;
  long first_low = -1;
  long b_rise = -1;
  bool b_was = false;

  bool descriptor(const Read &r) const { return r.addr < kChannelWindow; }

  // Reads of the context counting in cycle x, with each read taken in the
  // cycle before its handshake (ARREADY high), leaving out read `skip`
  int counting(int ctx, long x, size_t skip = SIZE_MAX) const;
};

// Fills the log from the next cycle on. A test that keeps more per read
// passes its own log derived from ReadLog.
void watch_reads(Harness &h, const std::shared_ptr<ReadLog> &log);
std::shared_ptr<ReadLog> watch_reads(Harness &h);

// Cycle in which the register write just done took effect (its first BVALID cycle)
long write_effect(Harness &h, const ReadLog &log);

}  // namespace tb
