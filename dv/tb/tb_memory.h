// AXI4 read slave with a sparse byte memory
#pragma once
#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "tb_env.h"

namespace tb {

// Decides which context a read belongs to and whether it may be made at all
class ReadChecker {
 public:
  virtual ~ReadChecker() = default;
  // Returns the context, or -1 with the reason in why
  virtual int check_read(uint64_t addr, uint64_t bytes, std::string &why) = 0;
};

class Memory : public Agent {
 public:
  static constexpr int kTrackers = 8;

  Memory(Env &env, int num_ctx);

  void set_checker(ReadChecker *checker) { checker_ = checker; }
  void write(uint64_t addr, const std::vector<uint8_t> &bytes);
  uint8_t byte(uint64_t addr) const;

  // Every beat that touches [addr, addr + bytes) answers resp (2 SLVERR, 3 DECERR)
  void inject_error(uint64_t addr, uint64_t bytes, int resp);
  void clear_errors() { errors_.clear(); }

  int outstanding() const { return int(reads_.size()); }
  int outstanding(int ctx) const;

  // Response timing
  int latency_min = 4;
  int latency_max = 24;
  bool reorder = true;
  bool interleave = true;
  double arready_p = 1.0;
  // ARREADY held low for a stretch of 1 to arready_stall_max cycles, started with this chance per cycle
  double arready_stall_p = 0.0;
  int arready_stall_max = 0;
  double rgap_p = 0.0;
  // An error beat carries junk in place of the memory contents, as AXI leaves its data undefined
  bool error_junk = false;
  // A beat without an error answers EXOKAY instead of OKAY
  double exokay_p = 0.0;
  // AXI_LIMIT in force per context
  std::vector<int> limit;
  // A held context's reads get no data until it is released
  std::vector<bool> hold;
  // Holds single reads by context and address when set
  std::function<bool(int ctx, uint64_t addr)> held;
  // No read may be issued while set (after STATUS.QUIESCED was seen)
  bool quiesced = false;
  // The interconnect is reset with the block, so a global reset drops the reads in flight
  bool reset_drops_reads = false;

  // Statistics
  long reads = 0;
  long beats = 0;
  long reordered = 0;
  long interleaved = 0;
  long error_beats = 0;
  long exokay_beats = 0;
  long splits_at_4k = 0;
  long arready_stalls = 0;
  long arready_longest = 0;
  int max_outstanding = 0;
  std::vector<int> max_ctx_outstanding;
  std::vector<long> error_cycle;  // last error beat per context, -1 if none
  // The last beat of a read was accepted
  std::function<void(int ctx, uint64_t addr, uint64_t bytes, long cycle)> on_read_done;

  void drive(Ports &ports) override;
  void sample(const Ports &ports) override;

 private:
  struct Read {
    uint32_t id;
    uint64_t addr;
    int beats;
    int next = 0;
    long ready_cycle;
    long order;
    int ctx;
  };
  struct Error {
    uint64_t addr;
    uint64_t bytes;
    int resp;
  };

  void accept(const Ports &p);
  int pick();

  Env &env_;
  ReadChecker *checker_ = nullptr;
  std::unordered_map<uint64_t, std::array<uint8_t, 16>> words_;
  std::vector<Error> errors_;
  std::vector<Read> reads_;
  long order_ = 0;
  int current_ = -1;  // index into reads_ of the beat on the bus
  bool offered_ = false;
  bool exokay_ = false;
  int stall_left_ = 0;
  bool ar_pending_ = false;
  long ar_first_ = 0;  // first cycle the read now on AR was presented
  Ports last_ar_;
  uint32_t last_rid_ = 0;
  bool last_rid_open_ = false;
  std::unordered_map<uint64_t, uint64_t> last_end_;  // split detection by context
};

}  // namespace tb
