// =============================================================================
// bat_apb_driver.h: APB4 master for the testbench
// =============================================================================

#pragma once

#include <cstdint>
#include <functional>
#include <string>

namespace bat {

struct ApbPins {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
  uint32_t pprot = 0;
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
};

// The driver owns the APB pins and advances the whole bench through step(),
// so a transfer is one blocking call.
class ApbDriver {
 public:
  static constexpr uint32_t WAIT_LIMIT = 256;

  ApbDriver(ApbPins& pins, std::function<void()> step) : pins_(pins), step_(std::move(step)) {}

  // Returns false on PSLVERR; timeout counts as an error too
  bool write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    return transfer(true, addr, data, strb, nullptr);
  }
  bool read(uint32_t addr, uint32_t& data) { return transfer(false, addr, 0, 0, &data); }
  uint32_t read(uint32_t addr) {
    uint32_t data = 0;
    read(addr, data);
    return data;
  }

  // PPROT driven on every later transfer
  void set_prot(uint32_t prot) { prot_ = prot; }

  uint64_t transfers() const { return transfers_; }
  uint64_t timeouts() const { return timeouts_; }
  uint32_t last_wait_cycles() const { return last_wait_; }

 private:
  bool transfer(bool is_write, uint32_t addr, uint32_t data, uint32_t strb, uint32_t* rdata) {
    // Setup phase
    pins_.psel = true;
    pins_.penable = false;
    pins_.pwrite = is_write;
    pins_.paddr = addr;
    pins_.pwdata = is_write ? data : 0;
    pins_.pstrb = is_write ? strb : 0;
    pins_.pprot = prot_;
    step_();

    // Access phase
    pins_.penable = true;
    last_wait_ = 0;
    bool ok = true;
    while (true) {
      step_();
      if (sampled_ready_) break;
      if (++last_wait_ >= WAIT_LIMIT) {
        ++timeouts_;
        ok = false;
        break;
      }
    }
    if (ok) {
      ok = !sampled_error_;
      if (rdata != nullptr) *rdata = sampled_rdata_;
    }
    pins_.psel = false;
    pins_.penable = false;
    pins_.pwrite = false;
    ++transfers_;
    return ok;
  }

 public:
  // The bench calls this just before the clock edge to latch the response
  void sample() {
    sampled_ready_ = pins_.psel && pins_.penable && pins_.pready;
    sampled_error_ = pins_.pslverr;
    sampled_rdata_ = pins_.prdata;
  }

 private:
  ApbPins& pins_;
  std::function<void()> step_;
  bool sampled_ready_ = false;
  bool sampled_error_ = false;
  uint32_t sampled_rdata_ = 0;
  uint32_t last_wait_ = 0;
  uint32_t prot_ = 0;
  uint64_t transfers_ = 0;
  uint64_t timeouts_ = 0;
};

}  // namespace bat
