#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

namespace bc {

enum : uint8_t { RESP_OKAY = 0, RESP_EXOKAY = 1, RESP_SLVERR = 2, RESP_DECERR = 3 };
enum : uint8_t { BURST_FIXED = 0, BURST_INCR = 1, BURST_WRAP = 2 };

struct AxiPins {
  uint8_t *awid, *awlen, *awsize, *awburst, *awvalid, *awready;
  uint32_t *awaddr;
  uint64_t *wdata;
  uint8_t *wstrb, *wlast, *wvalid, *wready;
  uint8_t *bid, *bresp, *bvalid, *bready;
  uint8_t *arid, *arlen, *arsize, *arburst, *arvalid, *arready;
  uint32_t *araddr;
  uint64_t *rdata;
  uint8_t *rid, *rresp, *rlast, *rvalid, *rready;
  // the device ID of the doorbell ports, absent on the register port
  uint16_t *awuser = nullptr;
};

#define BC_AXI_PINS(top, p)                                                              \
  ::bc::AxiPins {                                                                        \
    &(top)->i_##p##_awid, &(top)->i_##p##_awlen, &(top)->i_##p##_awsize,                 \
        &(top)->i_##p##_awburst, &(top)->i_##p##_awvalid, &(top)->o_##p##_awready,       \
        &(top)->i_##p##_awaddr, &(top)->i_##p##_wdata, &(top)->i_##p##_wstrb,            \
        &(top)->i_##p##_wlast, &(top)->i_##p##_wvalid, &(top)->o_##p##_wready,           \
        &(top)->o_##p##_bid, &(top)->o_##p##_bresp, &(top)->o_##p##_bvalid,              \
        &(top)->i_##p##_bready, &(top)->i_##p##_arid, &(top)->i_##p##_arlen,             \
        &(top)->i_##p##_arsize, &(top)->i_##p##_arburst, &(top)->i_##p##_arvalid,        \
        &(top)->o_##p##_arready, &(top)->i_##p##_araddr, &(top)->o_##p##_rdata,          \
        &(top)->o_##p##_rid, &(top)->o_##p##_rresp, &(top)->o_##p##_rlast,               \
        &(top)->o_##p##_rvalid, &(top)->i_##p##_rready                                   \
  }

struct AxiTxn {
  bool write = false;
  uint8_t id = 0;
  uint32_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 2;
  uint8_t burst = BURST_INCR;
  uint16_t device = 0;
  std::vector<uint64_t> data;
  std::vector<uint8_t> strb;

  // earliest cycle at which the address and the first data beat may be shown
  uint64_t addr_not_before = 0;
  uint64_t data_not_before = 0;

  uint64_t submit_cycle = 0;
  uint64_t addr_cycle = 0;
  uint64_t last_data_cycle = 0;
  uint64_t resp_cycle = 0;
  uint64_t first_resp_cycle = 0;
  bool addr_done = false;
  bool data_done = false;
  bool done = false;
  bool abandoned = false;
  unsigned beats_sent = 0;

  uint8_t resp = 0;
  uint8_t id_seen = 0;
  std::vector<uint64_t> rdata;
  std::vector<uint8_t> rresp;

  int tag = 0;
  std::function<void(AxiTxn &)> on_done;
  // a write whose address and every data beat have been accepted
  std::function<void(AxiTxn &)> on_accepted;

  unsigned beats() const { return unsigned(len) + 1; }
};
using TxnPtr = std::shared_ptr<AxiTxn>;

class AxiObserver {
 public:
  virtual ~AxiObserver() = default;
  virtual void axi_addr(int port, AxiTxn &txn, uint64_t cycle) {}
  virtual void axi_wbeat(int port, AxiTxn &txn, unsigned beat, uint64_t cycle) {}
  virtual void axi_bresp(int port, AxiTxn &txn, uint64_t cycle) {}
  virtual void axi_rbeat(int port, AxiTxn &txn, unsigned beat, uint64_t cycle) {}
};

struct AxiKnobs {
  int aw_gap_pct = 0;
  int w_gap_pct = 0;
  int ar_gap_pct = 0;
  int bready_pct = 100;
  int rready_pct = 100;
  // how many writes the W channel may run ahead of their address
  int w_lead = 0;
  int max_writes = 64;
  int max_reads = 64;
};

class AxiMaster {
 public:
  AxiMaster(int port, const std::string &name, AxiPins pins, std::mt19937_64 &rng);

  void submit(const TxnPtr &txn, uint64_t cycle);
  void drive(uint64_t cycle);
  void sample(uint64_t cycle);
  void abandon();

  bool idle() const;
  const std::string &name() const { return name_; }
  size_t writes_open() const { return writes_open_; }
  size_t reads_open() const { return reads_open_; }
  size_t writes_unanswered() const { return b_expect_.size(); }
  size_t reads_unanswered() const { return r_expect_.size(); }

  AxiKnobs knobs;
  AxiObserver *observer = nullptr;
  std::vector<std::string> errors;
  uint64_t writes_accepted = 0;
  uint64_t reads_accepted = 0;
  uint64_t max_unanswered_writes = 0;
  uint64_t ready_seen_cycle = 0;
  uint64_t first_accept_cycle = 0;

 private:
  bool roll(int pct);
  void fail(uint64_t cycle, const std::string &what);

  int port_;
  std::string name_;
  AxiPins pins_;
  std::mt19937_64 &rng_;

  std::deque<TxnPtr> aw_queue_;
  std::deque<TxnPtr> w_queue_;
  std::deque<TxnPtr> ar_queue_;
  std::deque<TxnPtr> b_expect_;
  std::deque<TxnPtr> r_expect_;
  TxnPtr aw_cur_;
  TxnPtr w_cur_;
  TxnPtr ar_cur_;
  unsigned r_beat_ = 0;
  size_t writes_open_ = 0;
  size_t reads_open_ = 0;

  bool b_hold_ = false;
  uint8_t b_hold_id_ = 0;
  uint8_t b_hold_resp_ = 0;
  bool r_hold_ = false;
  uint8_t r_hold_id_ = 0;
  uint64_t r_hold_data_ = 0;
  uint8_t r_hold_resp_ = 0;
  uint8_t r_hold_last_ = 0;
};

}  // namespace bc
