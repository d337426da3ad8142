// Channel estimator: descriptors and channel blocks in memory, doorbells by register
#pragma once
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "tb_axil.h"
#include "tb_env.h"
#include "tb_memory.h"

namespace tb {

class Estimator : public ReadChecker {
 public:
  Estimator(Env &env, AxiLite &regs, Memory &memory, int num_ctx);

  // Ring of 2^size_log2 descriptors at base; the registers are written by the caller
  void set_ring(int ctx, uint64_t base, int size_log2);
  uint64_t ring_base(int ctx) const { return ctx_[ctx].ring_base; }
  int ring_entries(int ctx) const { return 1 << ctx_[ctx].ring_log2; }

  // Places a channel block in memory and returns its address
  uint64_t place_channel(int ctx, const std::vector<uint8_t> &bytes);
  // Queues a descriptor, with the A PRIORI flag when apri is set; raw[16]
  // overrides the encoded one when given
  void post(int ctx, uint64_t addr, int len, const std::vector<uint8_t> &raw = {}, bool apri = false);

  // Called every cycle: writes descriptors while the ring has room and rings the doorbell
  void tick();

  // A held context posts nothing until released
  std::vector<bool> hold;
  // Chance that a channel block starts just below a 4 KB line, so that its fetch is split
  double straddle_p = 0.25;
  // Address of the context's next channel block when nonzero, used once
  std::vector<uint64_t> next_channel;
  // Start of a 4 KB line beyond every channel block placed so far for the context
  uint64_t fresh_line(int ctx) const { return (ctx_[ctx].channel_cursor | 0xFFF) + 1 + 0x1000; }
  // Descriptors queued but not yet doorbelled
  size_t unposted(int ctx) const { return ctx_[ctx].queue.size(); }
  // Doorbell writes posted but not yet done
  bool doorbell_pending(int ctx) const { return ctx_[ctx].doorbells > 0; }
  uint16_t prod(int ctx) const { return ctx_[ctx].prod; }
  uint16_t cons_seen(int ctx) const { return ctx_[ctx].cons; }

  // After a context reset or drain: indices restart at 0 and old descriptors are gone
  void restart(int ctx);

  int check_read(uint64_t addr, uint64_t bytes, std::string &why) override;

  long descriptors_read = 0;

 private:
  struct Desc {
    uint64_t addr;
    int len;
    bool apri;
    std::vector<uint8_t> raw;
  };
  struct Ctx {
    uint64_t ring_base = 0;
    int ring_log2 = 4;
    uint16_t prod = 0;
    uint16_t cons = 0;
    std::deque<Desc> queue;
    std::vector<int> slot;  // 0 empty, 1 doorbelled
    int doorbells = 0;
    bool cons_read = false;
    long last_cons_read = -1000;
    uint64_t channel_cursor = 0;
  };
  struct Region {
    uint64_t end;
    int ctx;
  };

  Env &env_;
  AxiLite &regs_;
  Memory &memory_;
  int num_ctx_;
  std::vector<Ctx> ctx_;
  std::map<uint64_t, Region> channels_;  // by start address
};

// Bit 80 is the A PRIORI flag
std::vector<uint8_t> descriptor_bytes(uint64_t addr, int len, bool apri = false);

}  // namespace tb
