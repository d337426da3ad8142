// Top-level environment: models, traffic generation and context bookkeeping
#pragma once
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "jmd_model.h"
#include "tb_apriori.h"
#include "tb_axil.h"
#include "tb_channelizer.h"
#include "tb_decoder.h"
#include "tb_env.h"
#include "tb_estimator.h"
#include "tb_memory.h"
#include "tb_regs.h"
#include "tb_scoreboard.h"

namespace tb {

// How a block's channel and samples are drawn
struct Channel {
  double snr_db = 15.0;     // per feed, at the transmitted symbol energy
  double h_rms = 1.0;       // rms of an H entry, 1.0 being 2048 LSBs
  bool noiseless = false;   // no noise is added to the samples
  int64_t nv_override = -1; // noise variance written to memory instead of the true one
  // Fixed channel [feed][stream] in place of a drawn one, when not empty
  std::vector<std::vector<jmd::Cplx>> h;
  // Fixed received vectors of NR_MAX feeds, one per vector of the block, when
  // not empty. The transmitted bits of such a block are unknown and left 0.
  std::vector<std::vector<jmd::Cplx>> y;
};

// A priori LLRs of a flagged block: none leaves the block unflagged. Gaussian
// LLRs follow the transmitted bits, and saturated ones are +127, -127 and -128.
enum class Apri { none, zero, uniform, gaussian, saturated };

struct Block {
  long id = 0;
  int ctx = 0;
  int desc = 0;
  jmd::Mode mode;
  int len = 0;
  uint32_t nv = 0;
  std::vector<std::vector<jmd::Cplx>> h;     // [feed][stream]
  std::vector<std::vector<jmd::Cplx>> y;     // [vector][feed], NR_MAX feeds
  std::vector<std::vector<uint8_t>> bits;    // [vector][LLR index] transmitted bit
  jmd::QrResult qr;
  uint64_t channel_addr = 0;
  bool apri = false;
  std::vector<int8_t> apriori;  // [vector * LLRs per vector + n], in output order
};

// Replaces the model's LLRs of one vector as the scoreboard's expectation
using ExpectFn = std::function<std::vector<int8_t>(const Block &, const std::vector<jmd::Cplx> &y)>;
// The same for a flagged block, given the vector's a priori LLRs
using ExpectApriFn = std::function<std::vector<int8_t>(const Block &, const std::vector<jmd::Cplx> &y,
                                                       const std::vector<int8_t> &apriori)>;

struct CtxSetup {
  jmd::Mode mode;
  int ring_log2 = 4;
  int axi_limit = 2;
  int weight = 1;
  int smp_ceil = -1;  // default when negative
  int apr_ceil = -1;  // default when negative
  uint32_t event_en = 0x1F;
};

class Harness {
 public:
  Harness(Device &device, const std::string &test, uint64_t seed, const jmd::Build &build);

  Env env;
  jmd::Build build;
  int num_ctx;
  AxiLite regs;
  Memory memory;
  Channelizer chan;
  Scoreboard sb;
  Decoders dec;
  Estimator est;
  AprioriSource apr;
  ExpectFn expect_fn;
  ExpectApriFn expect_apri_fn;
  // Draws each a priori LLR of a flagged block in place of its kind when set
  std::function<int8_t(const Block &, int vector, int n, uint8_t bit)> apri_value;
  // A flagged block's a priori LLRs go to the source as it is sent; when
  // cleared, the test pushes them itself
  bool queue_apriori = true;

  // Global reset and the checks of the identification registers
  void start();

  // Context registers while disabled, then ENABLE
  void setup(int ctx, const CtxSetup &s);
  void enable(int ctx);
  uint32_t cfg_word(const jmd::Mode &m) const;
  // The mode bound to the context's next descriptor
  const jmd::Mode &mode(int ctx) const { return ctx_[ctx].mode; }
  // Commit from the shadow; returns the EVENT bits CFG_ERR and CFG_BUSY it raised.
  // Waits until every queued descriptor has been doorbelled, so that the commit
  // binds to the next one the harness posts.
  uint32_t commit(int ctx, const jmd::Mode &m);

  // Generates a block, queues its descriptor, channel, samples and a priori
  // LLRs, and expects its LLRs
  Block &send(int ctx, int len, const Channel &ch = Channel{}, Apri apri = Apri::none);
  Block &block(long id) { return blocks_.at(id); }

  // Runs until every expected block has left
  void wait_done(long limit, const std::string &what = "every block to leave");

  // Context reset or drain, waiting for completion (abort, clear and DISABLED)
  void reset_ctx(int ctx, bool lose_blocks);
  void drain_ctx(int ctx);
  void wait_state(int ctx, int state, long limit);

  // Register checks
  void expect_reg(uint32_t addr, uint32_t value, const std::string &name);
  void check_stats(int ctx, long vectors, long blocks, long qr, long drop, long proto);
  // Clean end of a run: everything delivered, counters agree, no fault, no event
  void finish_clean(const std::vector<int> &ctxs);

  void info(const std::string &text) const;
  // Per-context state of the models, for a hang report
  std::string describe() const;

  // Statistics the harness expects since the context's last STAT_CLR
  struct Counts {
    long vectors = 0;
    long blocks = 0;
    long apr_drop = 0;
    long apr_len = 0;
  };
  std::vector<Counts> sent_counts;

  int smp_space(int ctx) const;
  // A priori beats the context can hold: its reserve and shared ceiling
  int apr_space(int ctx) const;
  int apr_shared_pages() const { return num_ctx * 128 / 16 - 6 * num_ctx; }

 private:
  struct CtxInfo {
    jmd::Mode mode;
    int desc = 0;
    int smp_ceil = 0;
    int apr_ceil = -1;
  };
  std::vector<CtxInfo> ctx_;
  std::map<long, Block> blocks_;
  long next_block_ = 0;
  std::vector<uint8_t> junk_bytes(size_t n);
};

// Cycle in which each LLR vector's last LLR was accepted, for contexts whose
// mode stays fixed while they are tracked (LLRs are counted from TKEEP)
class VectorTimes {
 public:
  static std::shared_ptr<VectorTimes> attach(Harness &h);
  void track(int ctx, int llrs_per_vector) { lpv_[ctx] = llrs_per_vector; }

  std::vector<std::vector<long>> cycles;  // per context
  std::vector<std::pair<long, int>> all;  // (cycle, context) in order

 private:
  explicit VectorTimes(int num_ctx) : cycles(num_ctx), lpv_(num_ctx, 0), llrs_(num_ctx, 0) {}
  void beat(const Ports &p, long cycle);
  std::vector<int> lpv_;
  std::vector<long> llrs_;
};

// Scale of the odd PAM levels of QPSK, 16QAM and 64QAM for unit symbol energy
inline constexpr double kSymbolAmp[3] = {0.70710678118654752, 0.31622776601683794, 0.15430334996209191};

// Rounded to the nearest integer and saturated to +-32767
int64_t clip16(double v);

// NV and H ([feed][stream]) written into a channel block of channel_bytes(m)
void fill_channel_block(std::vector<uint8_t> &bytes, const jmd::Mode &m, uint32_t nv,
                        const std::vector<std::vector<jmd::Cplx>> &h);

// Vector `index` of a block of `len` vectors on the sample stream, feeds from y
SampleVector sample_vector(int ctx, long block, int index, int len, const std::vector<jmd::Cplx> &y);

// Gray-mapped bit t (MSB first) of odd PAM symbol s
int gray_bit(int s, int pam, int bits, int t);

// Bytes of a channel block in memory, padded to whole 16-byte beats
uint64_t channel_bytes(const jmd::Mode &m);

}  // namespace tb
