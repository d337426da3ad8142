// Channel estimator: descriptors and channel blocks in memory, doorbells by register
#include "tb_estimator.h"

#include <iterator>

#include "tb_regs.h"

namespace tb {

std::vector<uint8_t> descriptor_bytes(uint64_t addr, int len, bool apri) {
  std::vector<uint8_t> d(16, 0);
  for (int i = 0; i < 5; i++) d[i] = uint8_t(addr >> (8 * i));
  d[8] = uint8_t(len);
  d[9] = uint8_t(len >> 8);
  d[10] = uint8_t(apri);
  return d;
}

Estimator::Estimator(Env &env, AxiLite &regs, Memory &memory, int num_ctx)
    : hold(num_ctx, false), next_channel(num_ctx, 0), env_(env), regs_(regs), memory_(memory), num_ctx_(num_ctx), ctx_(num_ctx) {
  // Channel blocks of context c live in their own 4 GB window with bit 39 set
  for (int c = 0; c < num_ctx; c++) ctx_[c].channel_cursor = 0x8000000000ull + (uint64_t(c) << 32);
}

void Estimator::set_ring(int ctx, uint64_t base, int size_log2) {
  Ctx &x = ctx_[ctx];
  x.ring_base = base;
  x.ring_log2 = size_log2;
  x.slot.assign(size_t(1) << size_log2, 0);
}

uint64_t Estimator::place_channel(int ctx, const std::vector<uint8_t> &bytes) {
  Ctx &x = ctx_[ctx];
  const uint64_t size = (bytes.size() + 15) & ~uint64_t(15);
  if (next_channel[ctx] != 0) {
    x.channel_cursor = next_channel[ctx];
    next_channel[ctx] = 0;
  } else if (env_.chance(straddle_p) && size > 16) {
    // Now and then start just below a 4 KB line so the fetch must be split
    uint64_t line = (x.channel_cursor | 0xFFF) + 1;
    const uint64_t back = 16 * uint64_t(env_.uniform(1, int(size / 16) - 1));
    // The cursor can already lie closer to the line than that, and starting
    // there would overwrite the tail of the previous block, so we use the next line.
    if (line - back < x.channel_cursor) line += 0x1000;
    x.channel_cursor = line - back;
  }
  const uint64_t addr = x.channel_cursor;

  // No overlap with a block placed before
  const auto next = channels_.lower_bound(addr);
  if (next != channels_.end() && next->first < addr + size)
    env_.fail("channel block at " + hex(addr) + " runs into the block at " + hex(next->first));
  if (next != channels_.begin() && std::prev(next)->second.end > addr)
    env_.fail("channel block at " + hex(addr) + " starts inside the block at " + hex(std::prev(next)->first));

  memory_.write(addr, bytes);
  channels_[addr] = Region{addr + size, ctx};
  x.channel_cursor = addr + size + 16 * uint64_t(env_.uniform(0, 3));
  return addr;
}

void Estimator::post(int ctx, uint64_t addr, int len, const std::vector<uint8_t> &raw, bool apri) {
  ctx_[ctx].queue.push_back(Desc{addr, len, apri, raw});
}

void Estimator::restart(int ctx) {
  Ctx &x = ctx_[ctx];
  x.prod = x.cons = 0;
  x.queue.clear();
  std::fill(x.slot.begin(), x.slot.end(), 0);
  x.cons_read = false;
}

void Estimator::tick() {
  if (env_.in_reset()) return;
  for (int c = 0; c < num_ctx_; c++) {
    Ctx &x = ctx_[c];
    if (hold[c] || x.queue.empty() || x.slot.empty()) continue;
    const int entries = 1 << x.ring_log2;
    const int used = uint16_t(x.prod - x.cons);
    int room = entries - used;

    if (room > 0) {
      while (room > 0 && !x.queue.empty()) {
        const Desc d = x.queue.front();
        x.queue.pop_front();
        const int slot = x.prod & (entries - 1);
        memory_.write(x.ring_base + 16 * uint64_t(slot),
                      d.raw.empty() ? descriptor_bytes(d.addr, d.len, d.apri) : d.raw);
        x.slot[slot] = 1;
        x.prod++;
        room--;
      }
      x.doorbells++;
      regs_.post_write(reg::ctx(c, reg::kRingProd), x.prod, 0xF, [this, c] { ctx_[c].doorbells--; });
      continue;
    }

    // Ring full: read the consumer index now and then
    if (!x.cons_read && env_.cycle() - x.last_cons_read > 32) {
      x.cons_read = true;
      x.last_cons_read = env_.cycle();
      regs_.post_read(reg::ctx(c, reg::kRingCons), [this, c](uint32_t v) {
        Ctx &y = ctx_[c];
        y.cons_read = false;
        const uint16_t cons = uint16_t(v);
        if (v >> 16) env_.fail("RING_CONS of context " + std::to_string(c) + " has bits above 15 set");
        if (uint16_t(cons - y.cons) > uint16_t(y.prod - y.cons))
          env_.fail("RING_CONS of context " + std::to_string(c) + " read " + std::to_string(cons) +
                    ", outside the posted range " + std::to_string(y.cons) + " to " +
                    std::to_string(y.prod));
        const int n = 1 << y.ring_log2;
        for (uint16_t i = y.cons; i != cons; i++) y.slot[i & (n - 1)] = 0;
        y.cons = cons;
      });
    }
  }
}

int Estimator::check_read(uint64_t addr, uint64_t bytes, std::string &why) {
  for (int c = 0; c < num_ctx_; c++) {
    const Ctx &x = ctx_[c];
    if (x.slot.empty()) continue;
    const uint64_t ring_end = x.ring_base + 16 * x.slot.size();
    if (addr >= x.ring_base && addr < ring_end) {
      if (addr + bytes > ring_end) {
        why = "runs past the end of context " + std::to_string(c) + "'s ring";
        return -1;
      }
      for (uint64_t a = addr; a < addr + bytes; a += 16) {
        const size_t slot = (a - x.ring_base) / 16;
        if (!x.slot[slot]) {
          why = "reads slot " + std::to_string(slot) + " of context " + std::to_string(c) +
                "'s ring, which holds no posted descriptor";
          return -1;
        }
      }
      descriptors_read += long(bytes / 16);
      return c;
    }
  }
  auto it = channels_.upper_bound(addr);
  if (it != channels_.begin()) {
    --it;
    if (addr < it->second.end) {
      if (addr + bytes > it->second.end) {
        why = "runs past the end of the channel block at " + hex(it->first);
        return -1;
      }
      return it->second.ctx;
    }
  }
  why = "outside every ring and channel block";
  return -1;
}

}  // namespace tb
