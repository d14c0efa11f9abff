#include "axi_master.h"

#include <cstdio>

namespace bc {

AxiMaster::AxiMaster(int port, const std::string &name, AxiPins pins, std::mt19937_64 &rng)
    : port_(port), name_(name), pins_(pins), rng_(rng) {
  abandon();
}

bool AxiMaster::roll(int pct) {
  if (pct <= 0) return false;
  if (pct >= 100) return true;
  return int(rng_() % 100) < pct;
}

void AxiMaster::fail(uint64_t cycle, const std::string &what) {
  char text[64];
  std::snprintf(text, sizeof text, "%s cycle %llu: ", name_.c_str(), (unsigned long long)cycle);
  errors.push_back(text + what);
}

void AxiMaster::submit(const TxnPtr &txn, uint64_t cycle) {
  txn->submit_cycle = cycle;
  if (txn->write) {
    if (txn->strb.size() < txn->beats()) txn->strb.resize(txn->beats(), 0xFF);
    if (txn->data.size() < txn->beats()) txn->data.resize(txn->beats(), 0);
    aw_queue_.push_back(txn);
    w_queue_.push_back(txn);
    ++writes_open_;
  } else {
    ar_queue_.push_back(txn);
    ++reads_open_;
  }
}

bool AxiMaster::idle() const {
  return aw_queue_.empty() && w_queue_.empty() && ar_queue_.empty() && b_expect_.empty() &&
         r_expect_.empty();
}

void AxiMaster::abandon() {
  for (auto *queue : {&aw_queue_, &w_queue_, &ar_queue_, &b_expect_, &r_expect_}) {
    for (auto &txn : *queue) txn->abandoned = true;
    queue->clear();
  }
  aw_cur_.reset();
  w_cur_.reset();
  ar_cur_.reset();
  r_beat_ = 0;
  writes_open_ = 0;
  reads_open_ = 0;
  b_hold_ = false;
  r_hold_ = false;
  *pins_.awvalid = 0;
  *pins_.wvalid = 0;
  *pins_.arvalid = 0;
  *pins_.bready = 0;
  *pins_.rready = 0;
}

void AxiMaster::drive(uint64_t cycle) {
  // write address
  if (!aw_cur_ && !aw_queue_.empty()) {
    TxnPtr head = aw_queue_.front();
    if (head->addr_not_before <= cycle && b_expect_.size() < size_t(knobs.max_writes) &&
        !roll(knobs.aw_gap_pct))
      aw_cur_ = head;
  }
  *pins_.awvalid = aw_cur_ ? 1 : 0;
  if (aw_cur_) {
    *pins_.awid = aw_cur_->id;
    *pins_.awaddr = aw_cur_->addr;
    *pins_.awlen = aw_cur_->len;
    *pins_.awsize = aw_cur_->size;
    *pins_.awburst = aw_cur_->burst;
    if (pins_.awuser) *pins_.awuser = aw_cur_->device;
  }

  // write data, in address order, possibly ahead of the address
  if (!w_cur_ && !w_queue_.empty()) {
    TxnPtr head = w_queue_.front();
    bool allowed = head->addr_done;
    if (!allowed && head->beats_sent == 0) {
      int lead = 0;
      for (auto &txn : aw_queue_)
        if (txn->beats_sent > 0) ++lead;
      allowed = lead < knobs.w_lead;
    } else if (!allowed) {
      allowed = true;
    }
    if (allowed && head->data_not_before <= cycle && !roll(knobs.w_gap_pct)) w_cur_ = head;
  }
  *pins_.wvalid = w_cur_ ? 1 : 0;
  if (w_cur_) {
    unsigned beat = w_cur_->beats_sent;
    *pins_.wdata = w_cur_->data[beat];
    *pins_.wstrb = w_cur_->strb[beat];
    *pins_.wlast = beat + 1 == w_cur_->beats() ? 1 : 0;
  }

  // read address
  if (!ar_cur_ && !ar_queue_.empty()) {
    TxnPtr head = ar_queue_.front();
    if (head->addr_not_before <= cycle && r_expect_.size() < size_t(knobs.max_reads) &&
        !roll(knobs.ar_gap_pct))
      ar_cur_ = head;
  }
  *pins_.arvalid = ar_cur_ ? 1 : 0;
  if (ar_cur_) {
    *pins_.arid = ar_cur_->id;
    *pins_.araddr = ar_cur_->addr;
    *pins_.arlen = ar_cur_->len;
    *pins_.arsize = ar_cur_->size;
    *pins_.arburst = ar_cur_->burst;
  }

  *pins_.bready = roll(knobs.bready_pct) ? 1 : 0;
  *pins_.rready = roll(knobs.rready_pct) ? 1 : 0;
}

void AxiMaster::sample(uint64_t cycle) {
  if (*pins_.awready || *pins_.wready || *pins_.arready) {
    if (ready_seen_cycle == 0) ready_seen_cycle = cycle;
  }

  bool accepted = (*pins_.awvalid && *pins_.awready) || (*pins_.wvalid && *pins_.wready) ||
                  (*pins_.arvalid && *pins_.arready);
  if (accepted && first_accept_cycle == 0) first_accept_cycle = cycle;

  if (*pins_.awvalid && *pins_.awready) {
    TxnPtr txn = aw_cur_;
    aw_cur_.reset();
    aw_queue_.pop_front();
    txn->addr_done = true;
    txn->addr_cycle = cycle;
    b_expect_.push_back(txn);
    ++writes_accepted;
    if (b_expect_.size() > max_unanswered_writes) max_unanswered_writes = b_expect_.size();
    if (observer) observer->axi_addr(port_, *txn, cycle);
    if (txn->data_done && txn->on_accepted) txn->on_accepted(*txn);
  }

  if (*pins_.wvalid && *pins_.wready) {
    TxnPtr txn = w_cur_;
    w_cur_.reset();
    unsigned beat = txn->beats_sent++;
    if (txn->beats_sent == txn->beats()) {
      txn->data_done = true;
      txn->last_data_cycle = cycle;
      w_queue_.pop_front();
    }
    if (observer) observer->axi_wbeat(port_, *txn, beat, cycle);
    if (txn->data_done && txn->addr_done && txn->on_accepted) txn->on_accepted(*txn);
  }

  if (*pins_.arvalid && *pins_.arready) {
    TxnPtr txn = ar_cur_;
    ar_cur_.reset();
    ar_queue_.pop_front();
    txn->addr_done = true;
    txn->addr_cycle = cycle;
    r_expect_.push_back(txn);
    ++reads_accepted;
    if (observer) observer->axi_addr(port_, *txn, cycle);
  }

  // response stability while the master holds off
  if (b_hold_ && !(*pins_.bvalid && *pins_.bid == b_hold_id_ && *pins_.bresp == b_hold_resp_))
    fail(cycle, "B channel changed or dropped before its handshake");
  if (r_hold_ && !(*pins_.rvalid && *pins_.rid == r_hold_id_ && *pins_.rdata == r_hold_data_ &&
                   *pins_.rresp == r_hold_resp_ && *pins_.rlast == r_hold_last_))
    fail(cycle, "R channel changed or dropped before its handshake");
  b_hold_ = *pins_.bvalid && !*pins_.bready;
  b_hold_id_ = *pins_.bid;
  b_hold_resp_ = *pins_.bresp;
  r_hold_ = *pins_.rvalid && !*pins_.rready;
  r_hold_id_ = *pins_.rid;
  r_hold_data_ = *pins_.rdata;
  r_hold_resp_ = *pins_.rresp;
  r_hold_last_ = *pins_.rlast;

  if (*pins_.bvalid && *pins_.bready) {
    if (b_expect_.empty()) {
      fail(cycle, "write response with no write outstanding");
    } else {
      TxnPtr txn = b_expect_.front();
      char text[96];
      if (!txn->data_done) {
        fail(cycle, "write response before the last data beat");
      } else if (*pins_.bid != txn->id) {
        std::snprintf(text, sizeof text, "bid 0x%02x, expected 0x%02x (address order)",
                      *pins_.bid, txn->id);
        fail(cycle, text);
      }
      b_expect_.pop_front();
      --writes_open_;
      txn->id_seen = *pins_.bid;
      txn->resp = *pins_.bresp;
      txn->resp_cycle = cycle;
      txn->first_resp_cycle = cycle;
      txn->done = true;
      if (observer) observer->axi_bresp(port_, *txn, cycle);
      if (txn->on_done) txn->on_done(*txn);
    }
  }

  if (*pins_.rvalid && *pins_.rready) {
    if (r_expect_.empty()) {
      fail(cycle, "read data with no read outstanding");
    } else {
      TxnPtr txn = r_expect_.front();
      char text[96];
      if (*pins_.rid != txn->id) {
        std::snprintf(text, sizeof text, "rid 0x%02x, expected 0x%02x (address order)",
                      *pins_.rid, txn->id);
        fail(cycle, text);
      }
      unsigned beat = r_beat_++;
      bool last = r_beat_ == txn->beats();
      if (bool(*pins_.rlast) != last) {
        std::snprintf(text, sizeof text, "rlast %d on beat %u of %u", *pins_.rlast, beat + 1,
                      txn->beats());
        fail(cycle, text);
      }
      if (beat == 0) txn->first_resp_cycle = cycle;
      txn->id_seen = *pins_.rid;
      txn->rdata.push_back(*pins_.rdata);
      txn->rresp.push_back(*pins_.rresp);
      if (observer) observer->axi_rbeat(port_, *txn, beat, cycle);
      if (last) {
        r_expect_.pop_front();
        r_beat_ = 0;
        --reads_open_;
        txn->resp = txn->rresp.front();
        txn->resp_cycle = cycle;
        txn->done = true;
        if (txn->on_done) txn->on_done(*txn);
      }
    }
  }
}

}  // namespace bc
