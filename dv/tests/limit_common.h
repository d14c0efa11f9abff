#pragma once

#include <algorithm>
#include <cstdint>
#include <functional>
#include <map>
#include <vector>

#include "common.h"

namespace bc {

// Port::Doorbell or Port::Remote, each with a limiter table of its own
inline uint32_t window_of(Port port) { return Bench::limit_addr(port, 0); }

inline AxiMaster &master_of(Bench &bench, Port port) {
  return port == Port::Remote ? bench.rd : bench.db;
}

inline const char *side_name(Port port) {
  return port == Port::Remote ? "remote doorbell port" : "doorbell port";
}

struct Limiter {
  bool enable = true;
  uint16_t value = 0;
  uint16_t mask = BC_DEVICE_ID_MASK;
  unsigned rate = 0;
  unsigned burst = 0;

  uint32_t match() const { return BC_LIMIT_MATCH_VALUE(value, mask); }
  uint32_t cfg() const {
    return (enable ? BC_LIMIT_ENABLE : 0u) | BC_LIMIT_RATE(rate) | BC_LIMIT_BURST(burst);
  }
};

inline ApbPtr post_limit_match(Bench &bench, Port port, unsigned limiter, const Limiter &setting) {
  return bench.apb_post(true, uint16_t(BC_LIMIT_MATCH(window_of(port), limiter)), setting.match());
}

inline ApbPtr post_limit_cfg(Bench &bench, Port port, unsigned limiter, const Limiter &setting) {
  return bench.apb_post(true, uint16_t(BC_LIMIT_CFG(window_of(port), limiter)), setting.cfg());
}

// match first, so that the fill of the configuration write applies to the new
// match; returns the cycle in which the configuration write completed
inline uint64_t set_limiter(Bench &bench, Port port, unsigned limiter, const Limiter &setting) {
  ApbPtr match = post_limit_match(bench, port, limiter, setting);
  ApbPtr cfg = post_limit_cfg(bench, port, limiter, setting);
  bench.wait(cfg);
  bench.check(!match->slverr && !cfg->slverr, "%s: limiter %u write refused", side_name(port),
              limiter);
  return cfg->done_cycle;
}

inline uint32_t limit_tokens(Bench &bench, Port port, unsigned limiter) {
  return bench.limit_tokens(port, limiter) & BC_LIMIT_TOKENS_MASK;
}

// returns the cycle in which the transfer completed
inline uint64_t write_rate_prescale(Bench &bench, uint32_t value) {
  ApbPtr write = bench.apb_post(true, uint16_t(BC_CFG_RATE_PRESCALE), value);
  bench.wait(write);
  bench.check(!write->slverr, "RATE_PRESCALE write refused");
  return write->done_cycle;
}

// Tick cycles of the rate prescaler after a RATE_PRESCALE write completed in
// cycle written: written + k * (prescale + 1) for k from 1 on.
struct TickPhase {
  uint64_t written = 0;
  uint64_t period = 1;

  bool tick(uint64_t cycle) const { return cycle > written && (cycle - written) % period == 0; }
  uint64_t next(uint64_t cycle) const {
    if (cycle <= written) return written + period;
    return written + ((cycle - written + period - 1) / period) * period;
  }
  // ticks in the cycles first to last, both included
  uint64_t count(uint64_t first, uint64_t last) const {
    if (last < first) return 0;
    const auto through = [&](uint64_t cycle) {
      return cycle <= written ? 0 : (cycle - written) / period;
    };
    return through(last) - through(first - 1);
  }
};

inline TxnPtr ring(Bench &bench, Port side, unsigned file, uint32_t identity, uint16_t device,
                   uint64_t not_before = 0) {
  return side == Port::Doorbell ? bench.doorbell(file, identity, not_before, device)
                             : bench.remote_doorbell(file, identity, not_before, device);
}

inline bool both_handshakes(const TxnPtr &txn) { return txn->addr_done && txn->data_done; }

inline uint64_t handshake_cycle(const TxnPtr &txn) {
  return std::max(txn->addr_cycle, txn->last_data_cycle);
}

// outcome counts of one device
struct DeviceTally {
  uint64_t offered = 0;
  uint64_t okay = 0;
  uint64_t throttled = 0;
  uint64_t other = 0;
  uint64_t last_response = 0;
};

// Doorbells of several devices on one port, one device after the other, to
// uniform random files and identities unless told otherwise. It keeps at
// most backlog doorbells waiting for their address handshake, as the mesh
// master does.
class DeviceStream : public Agent {
 public:
  DeviceStream(Bench &bench, Port side, std::vector<uint16_t> devices)
      : side(side), devices(std::move(devices)), bench_(bench) {}

  void drive(uint64_t) override {
    if (!enabled || devices.empty()) return;
    const AxiMaster &port = master_of(bench_, side);
    if (port.writes_open() - port.writes_unanswered() >= backlog) return;
    auto &random = side == Port::Doorbell ? bench_.rng : bench_.remote_rng;
    if (int(random() % 100) >= rate_pct) return;
    const uint16_t device = random_device ? devices[random() % devices.size()]
                                          : devices[next_++ % devices.size()];
    const unsigned file = pick_file ? pick_file() : unsigned(random() % NUM_FILES);
    const uint32_t identity =
        pick_identity ? pick_identity(file) : uint32_t(1 + random() % (NUM_IDS - 1));
    TxnPtr txn = ring(bench_, side, file, identity, device);
    DeviceTally &tally = tallies[device];
    ++tally.offered;
    auto before = txn->on_done;
    txn->on_done = [this, device, before](AxiTxn &done) {
      if (before) before(done);
      DeviceTally &entry = tallies[device];
      entry.last_response = std::max(entry.last_response, done.resp_cycle);
      if (done.resp == RESP_OKAY)
        ++entry.okay;
      else if (done.resp == RESP_SLVERR)
        ++entry.throttled;
      else
        ++entry.other;
    };
  }

  uint64_t offered() const {
    uint64_t total = 0;
    for (const auto &entry : tallies) total += entry.second.offered;
    return total;
  }

  const Port side;
  std::vector<uint16_t> devices;
  bool enabled = false;
  bool random_device = false;
  int rate_pct = 100;
  unsigned backlog = 8;
  std::function<unsigned()> pick_file;
  std::function<uint32_t(unsigned)> pick_identity;
  std::map<uint16_t, DeviceTally> tallies;

 private:
  Bench &bench_;
  size_t next_ = 0;
};

}  // namespace bc
