#include "apb_master.h"

#include <cstdio>

#include "bc_model.h"
#include "design_size.h"

namespace bc {

void ApbMaster::abandon() {
  for (auto &txn : queue_) txn->abandoned = true;
  queue_.clear();
  if (cur_) cur_->abandoned = true;
  cur_.reset();
  access_ = false;
  *pins_.psel = 0;
  *pins_.penable = 0;
  *pins_.pwrite = 0;
}

void ApbMaster::drive(uint64_t cycle) {
  if (cur_) {
    if (!access_) late_reported_ = false;
    access_ = true;
  } else if (!queue_.empty() && !(gap_pct > 0 && int(rng_() % 100) < gap_pct)) {
    cur_ = queue_.front();
    queue_.pop_front();
    cur_->setup_cycle = cycle;
    access_ = false;
  }
  *pins_.psel = cur_ ? 1 : 0;
  *pins_.penable = cur_ && access_ ? 1 : 0;
  if (cur_) {
    *pins_.pwrite = cur_->write;
    *pins_.paddr = cur_->addr;
    *pins_.pwdata = cur_->write ? cur_->wdata : uint32_t(rng_());
    *pins_.pstrb = cur_->strb;
    *pins_.pprot = uint8_t(rng_() & 7);
  }
}

void ApbMaster::sample(uint64_t cycle) {
  if (!cur_ || !access_) return;
  if (!*pins_.pready) {
    if (waits_exempt) {
      ++cur_->held;
      return;
    }
    ++cur_->waits;
    const bool window = cfg_may_wait(cur_->addr, built_size());
    if ((!window || cur_->waits > cfg::MAX_WAIT_STATES) && !late_reported_) {
      char text[96];
      std::snprintf(text, sizeof text, "apb cycle %llu: %u wait states on 0x%04x",
                    (unsigned long long)cycle, cur_->waits, cur_->addr);
      errors.push_back(text);
      late_reported_ = true;
    }
    return;
  }
  if (cur_->waits > max_waits_seen) max_waits_seen = cur_->waits;
  ApbPtr txn = cur_;
  cur_.reset();
  access_ = false;
  txn->rdata = *pins_.prdata;
  txn->slverr = *pins_.pslverr;
  txn->done = true;
  txn->done_cycle = cycle;
  if (observer) observer->apb_done(*txn, cycle);
  if (txn->on_done) txn->on_done(*txn);
}

}  // namespace bc
