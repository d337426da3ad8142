// Top-level port values exchanged between the testbench models and the device
#pragma once
#include <array>
#include <cstdint>

namespace tb {

struct Ports {
  // Inputs of jmd_top
  bool rst_n = false;

  bool smp_tvalid = false;
  std::array<uint32_t, 8> smp_tdata{};
  uint32_t smp_tdest = 0;
  uint32_t smp_tuser = 0;
  bool smp_tlast = false;

  bool m_arready = false;
  bool m_rvalid = false;
  std::array<uint32_t, 4> m_rdata{};
  uint32_t m_rid = 0;
  uint32_t m_rresp = 0;
  bool m_rlast = false;

  bool llr_tready = false;
  bool lcr_valid = false;
  uint32_t lcr_ctx = 0;
  uint32_t lcr_count = 0;

  bool s_awvalid = false;
  uint32_t s_awaddr = 0;
  bool s_wvalid = false;
  uint32_t s_wdata = 0;
  uint32_t s_wstrb = 0;
  bool s_bready = false;
  bool s_arvalid = false;
  uint32_t s_araddr = 0;
  bool s_rready = false;

  bool apr_tvalid = false;
  std::array<uint32_t, 4> apr_tdata{};
  uint32_t apr_tkeep = 0;
  uint32_t apr_tdest = 0;
  bool apr_tlast = false;

  // Outputs of jmd_top
  bool smp_tready = false;

  bool scr_valid = false;
  uint32_t scr_ctx = 0;
  uint32_t scr_count = 0;
  bool scr_clear = false;

  bool m_arvalid = false;
  uint64_t m_araddr = 0;
  uint32_t m_arid = 0;
  uint32_t m_arlen = 0;
  uint32_t m_arsize = 0;
  uint32_t m_arburst = 0;
  bool m_rready = false;

  bool llr_tvalid = false;
  std::array<uint32_t, 4> llr_tdata{};
  uint32_t llr_tkeep = 0;
  bool llr_tlast = false;
  uint32_t llr_tid = 0;

  bool lab_valid = false;
  uint32_t lab_ctx = 0;

  bool s_awready = false;
  bool s_wready = false;
  bool s_bvalid = false;
  uint32_t s_bresp = 0;
  bool s_arready = false;
  bool s_rvalid = false;
  uint32_t s_rdata = 0;
  uint32_t s_rresp = 0;

  bool apr_tready = false;

  bool acr_valid = false;
  uint32_t acr_ctx = 0;
  uint32_t acr_count = 0;
  bool acr_clear = false;

  bool irq = false;
  bool active = false;
};

// The clocked device behind the ports: jmd_top in the harness, a stand-in in the self test
class Device {
 public:
  virtual ~Device() = default;
  // Apply the inputs with the clock low, settle, and return the outputs
  virtual void settle(Ports &ports) = 0;
  // Rising clock edge
  virtual void clock() = 0;
  // A simulation error ($error, failed assertion) was reported
  virtual bool error() const { return false; }
  virtual void finish() {}
};

// A model attached to the ports. drive() sets the inputs for the coming edge
// from the model's state, sample() sees the settled ports and takes the edge's
// handshakes.
class Agent {
 public:
  virtual ~Agent() = default;
  virtual void drive(Ports &ports) = 0;
  virtual void sample(const Ports &ports) = 0;
};

}  // namespace tb
