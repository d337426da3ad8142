// Behavioural stand-in for jmd_top, used to check the testbench models without the RTL
#pragma once
#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <vector>

#include "jmd_model.h"
#include "tb_ports.h"

namespace tb {

class StandIn : public Device {
 public:
  explicit StandIn(const jmd::Build &build);

  // Faults planted on purpose, each of which the harness must catch
  enum class Flaw { none, corrupt_llr, cross_4k, extra_credit, beat_without_credit, wrong_tid, lose_block, bad_tkeep,
                    reuse_id };
  Flaw flaw = Flaw::none;

  void settle(Ports &ports) override;
  void clock() override;

 private:
  struct Ctx {
    uint32_t cfg = 0x10000204, clamp = 127, active = 0x10000204, act_clamp = 127;
    bool pending = false;
    uint32_t pend_cfg = 0, pend_clamp = 0, pend_idx = 0;
    uint32_t weight = 1, rate = 0, smp_ceil = 0, egr_rsv = 0;
    uint64_t ring_base = 0;
    uint32_t ring_size = 4, prod = 0, cons = 0, axi_limit = 2;
    uint32_t state = 0, event = 0, event_en = 0;
    uint32_t stat[5] = {};  // VEC, BLK, DROP, PROTO, QR
    // Descriptor and channel fetch
    uint32_t fetched = 0;  // descriptors requested
    int reads = 0;
    // Ingress
    std::deque<std::array<jmd::Cplx, 16>> samples;
    int credits_owed = 0;
    // Jobs: channel buffer per descriptor
    struct Job {
      jmd::Mode mode;
      int len = 0;
      uint64_t addr = 0;
      std::vector<uint8_t> channel;
      int expected_bytes = 0;
      int received = 0;
      bool requested = false;
      bool ready = false;
      jmd::QrResult qr;
      int done = 0;
      long serial = 0;
    };
    std::deque<Job> jobs;
    // Egress
    std::vector<uint8_t> open_block;
    struct Beat {
      std::array<uint8_t, 16> data{};
      uint32_t keep = 0;
      bool last = false;
    };
    std::deque<Beat> beats;
    int llr_credit = 0;
  };
  struct Read {
    int ctx;
    bool descriptor;
    long job;
    uint64_t addr;
    int beats;
    int got = 0;
    int id = -1;
  };

  void reset();
  uint32_t read_reg(uint32_t addr);
  void write_reg(uint32_t addr, uint32_t data);
  jmd::Mode mode_of(uint32_t cfg, uint32_t clamp) const;
  bool cfg_valid(uint32_t cfg) const;
  void issue_reads();
  void detect_one();

  jmd::Build build_;
  int num_ctx_;
  std::mt19937 rng_{7};
  Ports in_;
  Ports out_;
  bool rst_ = true;
  int since_reset_ = 0;
  std::vector<Ctx> ctx_;
  // AXI-Lite
  bool have_aw_ = false, have_w_ = false, bpend_ = false, rpend_ = false;
  uint32_t aw_ = 0, w_ = 0, wstrb_ = 0, rdata_ = 0;
  // Sample ingress
  bool half_ = false;
  int half_ctx_ = 0;
  std::array<uint32_t, 8> half_data_{};
  bool half_first_ = false;
  // Credits out
  std::deque<std::array<uint32_t, 3>> scr_;  // ctx, count, clear
  // AXI read master
  std::deque<Read> ar_;
  std::map<uint32_t, Read> outstanding_;
  long cycle_ = 0;
  int egress_rr_ = 0;
  int detect_rr_ = 0;
  long blocks_out_ = 0;
  bool flaw_done_ = false;
  long serial_ = 0;
};

}  // namespace tb
