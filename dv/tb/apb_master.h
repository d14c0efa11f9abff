#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

namespace bc {

struct ApbPins {
  uint8_t *psel, *penable, *pwrite;
  uint16_t *paddr;
  uint32_t *pwdata;
  uint8_t *pstrb, *pprot;
  uint32_t *prdata;
  uint8_t *pready, *pslverr;
};

struct ApbTxn {
  bool write = false;
  unsigned waits = 0;
  unsigned held = 0;
  uint16_t addr = 0;
  uint32_t wdata = 0;
  uint8_t strb = 0xF;
  uint32_t rdata = 0;
  bool slverr = false;
  bool done = false;
  bool abandoned = false;
  uint64_t setup_cycle = 0;
  uint64_t done_cycle = 0;
  std::function<void(ApbTxn &)> on_done;
};
using ApbPtr = std::shared_ptr<ApbTxn>;

class ApbObserver {
 public:
  virtual ~ApbObserver() = default;
  virtual void apb_done(ApbTxn &txn, uint64_t cycle) {}
};

class ApbMaster {
 public:
  ApbMaster(ApbPins pins, std::mt19937_64 &rng) : pins_(pins), rng_(rng) { abandon(); }

  void submit(const ApbPtr &txn) { queue_.push_back(txn); }
  void drive(uint64_t cycle);
  void sample(uint64_t cycle);
  void abandon();
  bool idle() const { return queue_.empty() && !cur_; }

  int gap_pct = 0;
  // set by the bench while a Q-Channel request holds the ready outputs low
  bool waits_exempt = false;
  ApbObserver *observer = nullptr;
  std::vector<std::string> errors;
  unsigned max_waits_seen = 0;

 private:
  ApbPins pins_;
  std::mt19937_64 &rng_;
  std::deque<ApbPtr> queue_;
  ApbPtr cur_;
  bool access_ = false;
  bool late_reported_ = false;
};

}  // namespace bc
