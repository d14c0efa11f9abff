#include <algorithm>
#include <map>
#include <utility>
#include <vector>

#include "common.h"

namespace bc {

namespace {

// a counter or THROTTLED shows an event at most 4 cycles after its response
constexpr unsigned COUNTER_LAG = 4;
constexpr unsigned COUNTER_DELAY = COUNTER_LAG + 1;
constexpr unsigned PORT_WRITES = 32;
// a tick every 65,536 cycles, so that a short round meets at most one
constexpr uint32_t QUIET_PRESCALE = 0xFFFF;
// the scoreboard judges a remote response 8 cycles after it
constexpr unsigned VERDICT_DELAY = 10;
constexpr unsigned IRQ_WAIT = 8;
constexpr unsigned IRQ_HOLD = 40;

uint16_t remote_en_addr(unsigned file) {
  return uint16_t(BC_CFG_REMOTE_EN(BC_REMOTE_EN_REG(file)));
}

AxiMaster &master_of(Bench &bench, bool remote) { return remote ? bench.rd : bench.db; }

uint16_t err_count_addr(bool remote) {
  return uint16_t(remote ? BC_CFG_REMOTE_ERR_COUNT : BC_CFG_DB_ERR_COUNT);
}

uint16_t drop_count_addr(bool remote) {
  return uint16_t(remote ? BC_CFG_REMOTE_DROP_COUNT : BC_CFG_DB_DROP_COUNT);
}

// doorbells and other writes with the device ID on the write address
TxnPtr ring(Bench &bench, bool remote, unsigned file, uint32_t identity, uint16_t device,
            uint64_t not_before = 0) {
  return remote ? bench.remote_doorbell(file, identity, not_before, device)
                : bench.doorbell(file, identity, not_before, device);
}

TxnPtr ring_write(Bench &bench, bool remote, uint16_t device, uint32_t addr,
                  const std::vector<uint64_t> &data, const std::vector<uint8_t> &strb,
                  uint8_t len, uint8_t size, uint8_t burst) {
  return remote ? bench.rd_write(addr, data, strb, len, size, burst, device)
                : bench.db_write(addr, data, strb, len, size, burst, device);
}

// a doorbell of another form, answered SLVERR
TxnPtr ring_malformed(Bench &bench, bool remote, uint16_t device, unsigned file, uint32_t identity,
                      unsigned kind) {
  const uint32_t page = BC_DB_PAGE(file);
  switch (kind % 5) {
    case 0:
      return ring_write(bench, remote, device, page + 4 * (1 + identity % 1023), {identity},
                        {0x0F}, 0, 2, BURST_INCR);
    case 1:
      return ring_write(bench, remote, device, page, {identity}, {0xFF}, 0, 3, BURST_INCR);
    case 2:
      return ring_write(bench, remote, device, page, {identity}, {0x03}, 0, 2, BURST_INCR);
    case 3:
      return ring_write(bench, remote, device, page, {identity, identity}, {0x0F, 0x0F}, 1, 2,
                        BURST_INCR);
    default:
      return ring_write(bench, remote, device, page, {identity}, {0x0F}, 0, 2, BURST_WRAP);
  }
}

TxnPtr ring_beyond(Bench &bench, bool remote, uint16_t device, unsigned index,
                   uint32_t identity) {
  const uint32_t addr = BC_DB_PAGE(NUM_FILES) + BC_PAGE_BYTES * index;
  return ring_write(bench, remote, device, addr, {identity}, {0x0F}, 0, 2, BURST_INCR);
}

// posts a configuration transfer to complete in the given cycle, or as soon
// as it can when that cycle has passed
ApbPtr apb_at(Bench &bench, uint64_t done, bool write, uint16_t addr, uint32_t data = 0) {
  while (bench.cycle + 1 < done) bench.step();
  return bench.apb_post(write, addr, data);
}

uint32_t settled(Bench &bench, uint16_t addr) {
  bench.step(COUNTER_DELAY);
  return bench.apb_read(addr);
}

// the earliest cycle in which a doorbell can be paired
uint64_t paired_from(const TxnPtr &txn) { return std::max(txn->addr_cycle, txn->last_data_cycle); }

Port port_of(bool remote) { return remote ? Port::Remote : Port::Doorbell; }

// the limiter calls of the bench for one port
class Limiters {
 public:
  Limiters(Bench &bench, bool remote)
      : base(remote ? BC_RD_LIMIT_BASE : BC_DB_LIMIT_BASE),
        port(port_of(remote)),
        bench_(bench) {}

  void match(unsigned limiter, uint16_t value, uint16_t mask) {
    bench_.check(bench_.limit_match(port, limiter, value, mask), "LIMIT_MATCH[%u] refused",
                 limiter);
  }

  // the bucket is filled to the burst at the end of the cycle after the transfer
  void config(unsigned limiter, bool enable, unsigned rate, unsigned burst) {
    bench_.check(bench_.limit_cfg(port, limiter, enable, rate, burst), "LIMIT_CFG[%u] refused",
                 limiter);
    bench_.step(2);
  }

  void limit(unsigned limiter, uint16_t value, uint16_t mask, unsigned rate, unsigned burst) {
    match(limiter, value, mask);
    config(limiter, true, rate, burst);
  }

  static uint32_t config_value(bool enable, unsigned rate, unsigned burst) {
    return (enable ? BC_LIMIT_ENABLE : 0) | BC_LIMIT_RATE(rate) | BC_LIMIT_BURST(burst);
  }

  uint16_t throttled_addr() const { return uint16_t(BC_LIMIT_THROTTLED(base)); }
  uint16_t count_addr() const { return uint16_t(BC_LIMIT_THROTTLE_COUNT(base)); }

  uint32_t tokens(unsigned limiter) { return bench_.limit_tokens(port, limiter); }
  uint32_t throttled() { return bench_.throttled(port); }
  uint32_t count() { return bench_.throttle_count(port); }

  void clear() {
    bench_.clear_throttled(port, ~0u);
    bench_.clear_throttle_count(port);
  }

  const uint32_t base;
  const Port port;

 private:
  Bench &bench_;
};

// One write of a round whose outcome the test works out in address order.
// Only a legal doorbell to an open file takes a token of its limiter.
enum class Kind : uint8_t { Legal, Dropped, Malformed, Beyond, Closed };

struct Write {
  Kind kind = Kind::Legal;
  uint16_t device = 0;
  int limiter = -1;
  unsigned file = 0;
  uint32_t identity = 0;
  TxnPtr txn;
  uint8_t resp = RESP_OKAY;
  bool throttled = false;
};

const char *kind_name(Kind kind) {
  static const char *names[] = {"legal", "dropped", "malformed", "above the pages", "closed file"};
  return names[int(kind)];
}

struct Outcome {
  unsigned throttled = 0;
  unsigned errors = 0;
  unsigned drops = 0;
  unsigned okay = 0;
  uint32_t throttled_bits = 0;
};

class Round {
 public:
  Round(Bench &bench, bool remote) : bench_(bench), remote_(remote), limits_(bench, remote) {}

  std::vector<Write> writes;
  // tokens of each limiter in use at the start of the round
  std::map<unsigned, unsigned> tokens;

  void submit() {
    unsigned index = 0;
    for (Write &write : writes) {
      switch (write.kind) {
        case Kind::Legal:
        case Kind::Closed:
          write.txn = ring(bench_, remote_, write.file, write.identity, write.device);
          break;
        case Kind::Dropped: {
          static const uint32_t dropped[] = {0u, NUM_IDS, NUM_IDS + 77u, 0xFFFFFFFFu};
          write.txn = ring(bench_, remote_, write.file, dropped[index % 4], write.device);
          break;
        }
        case Kind::Malformed:
          write.txn = ring_malformed(bench_, remote_, write.device, write.file, write.identity,
                                     index);
          break;
        case Kind::Beyond:
          write.txn = ring_beyond(bench_, remote_, write.device, index, write.identity);
          break;
      }
      ++index;
    }
  }

  Outcome expect() {
    Outcome outcome;
    std::map<unsigned, unsigned> left = tokens;
    for (Write &write : writes) {
      write.throttled = false;
      switch (write.kind) {
        case Kind::Legal:
          write.resp = RESP_OKAY;
          if (write.limiter >= 0) {
            unsigned &bucket = left[unsigned(write.limiter)];
            if (bucket > 0) {
              --bucket;
            } else {
              write.resp = RESP_SLVERR;
              write.throttled = true;
              ++outcome.throttled;
              outcome.throttled_bits |= 1u << write.limiter;
            }
          }
          break;
        case Kind::Dropped:
          write.resp = RESP_OKAY;
          ++outcome.drops;
          break;
        case Kind::Malformed:
        case Kind::Closed:
          write.resp = RESP_SLVERR;
          ++outcome.errors;
          break;
        case Kind::Beyond:
          write.resp = RESP_DECERR;
          ++outcome.errors;
          break;
      }
      outcome.okay += write.resp == RESP_OKAY;
    }
    left_ = left;
    return outcome;
  }

  // responses in address order, each with the code worked out above
  void check_responses(const char *what) {
    bench_.step(VERDICT_DELAY);
    uint64_t last = 0;
    for (size_t n = 0; n < writes.size(); ++n) {
      const Write &write = writes[n];
      bench_.check(write.txn->done, "%s: write %zu (%s) not answered", what, n,
                   kind_name(write.kind));
      bench_.check(write.txn->resp == write.resp,
                   "%s: write %zu (%s, device 0x%04x, file %u, identity %u) answered %u at cycle "
                   "%llu, expected %u%s",
                   what, n, kind_name(write.kind), write.device, write.file, write.identity,
                   write.txn->resp, (unsigned long long)write.txn->resp_cycle, write.resp,
                   write.throttled ? " (throttled)" : "");
      bench_.check(n == 0 || write.txn->resp_cycle > last,
                   "%s: write %zu answered at cycle %llu, not after write %zu at %llu", what, n,
                   (unsigned long long)write.txn->resp_cycle, n - 1, (unsigned long long)last);
      last = write.txn->resp_cycle;

      // the model must allow the outcome worked out here
      if (write.kind != Kind::Legal) continue;
      const DoorbellOutcome *outcome = bench_.limit_outcome(port_of(remote_), write.txn);
      bench_.check(outcome != nullptr, "%s: write %zu has no outcome in the model", what, n);
      if (outcome == nullptr) continue;
      bench_.check(outcome->allowed, "%s: write %zu answered as the model does not allow", what,
                   n);
      const bool may = write.throttled ? outcome->may_throttle
                                       : outcome->may_pass || outcome->may_unlimited;
      bench_.check(may, "%s: write %zu %s here, which the model does not allow (limiters 0x%x)",
                   what, n, write.throttled ? "throttled" : "passed", outcome->limiters);
    }
  }

  void check_registers(const Outcome &outcome, const char *what) {
    const uint32_t count = settled(bench_, limits_.count_addr());
    const uint32_t bits = limits_.throttled();
    const uint32_t errors = bench_.apb_read(err_count_addr(remote_));
    const uint32_t drops = bench_.apb_read(drop_count_addr(remote_));
    bench_.check(count == outcome.throttled, "%s: THROTTLE_COUNT %u, expected %u", what, count,
                 outcome.throttled);
    bench_.check(bits == outcome.throttled_bits, "%s: THROTTLED 0x%08x, expected 0x%08x", what,
                 bits, outcome.throttled_bits);
    bench_.check(errors == outcome.errors, "%s: error count %u, expected %u", what, errors,
                 outcome.errors);
    bench_.check(drops == outcome.drops, "%s: drop count %u, expected %u", what, drops,
                 outcome.drops);
    for (const auto &[limiter, left] : left_) {
      const uint32_t value = limits_.tokens(limiter);
      bench_.check(value == left, "%s: LIMIT_TOKENS[%u] %u, expected %u", what, limiter, value,
                   left);
    }
    Limiters other(bench_, !remote_);
    const uint32_t other_count = other.count();
    bench_.check(other_count == 0, "%s: THROTTLE_COUNT of the other port %u", what, other_count);
  }

  // every set answered OKAY is pending, and no refused one is
  void check_sets(const char *what) {
    std::map<std::pair<unsigned, unsigned>, uint64_t> taken;
    for (const Write &write : writes) {
      if (write.kind != Kind::Legal && write.kind != Kind::Closed) continue;
      const auto key = std::make_pair(write.file, write.identity / 64);
      if (!taken.count(key)) taken[key] = bench_.rg_read_now(write.file, BC_RG_TAKE(key.second));
      const bool pending = (taken[key] >> (write.identity % 64)) & 1;
      const bool expected = write.kind == Kind::Legal && write.resp == RESP_OKAY;
      bench_.check(pending == expected, "%s: identity %u of file %u %s after a %s doorbell", what,
                   write.identity, write.file, pending ? "pending" : "not pending",
                   write.resp == RESP_OKAY ? "passed" : "refused");
    }
  }

 private:
  Bench &bench_;
  bool remote_;
  Limiters limits_;
  std::map<unsigned, unsigned> left_;
};

void clear_counts(Bench &bench) {
  for (bool remote : {false, true}) {
    Limiters(bench, remote).clear();
    bench.apb_write(err_count_addr(remote), 0);
    bench.apb_write(drop_count_addr(remote), 0);
  }
}

// doorbells of several devices on one port, legal, dropped and malformed
class DeviceTraffic : public Agent {
 public:
  DeviceTraffic(Bench &bench, bool remote) : remote(remote), bench_(bench) {}

  void drive(uint64_t) override {
    if (!enabled || devices.empty()) return;
    AxiMaster &master = master_of(bench_, remote);
    if (master.writes_open() - master.writes_unanswered() >= backlog) return;
    if (int(bench_.rng() % 100) >= rate_pct) return;
    const uint16_t device = devices[bench_.rng() % devices.size()];
    const unsigned file = pick_file ? pick_file() : unsigned(bench_.rng() % NUM_FILES);
    const uint32_t identity = uint32_t(1 + bench_.rng() % (NUM_IDS - 1));
    const int roll = int(bench_.rng() % 100);
    if (roll < illegal_pct) {
      if (bench_.rng() % 4 == 0)
        ring_beyond(bench_, remote, device, unsigned(bench_.rng() % 64), identity);
      else
        ring_malformed(bench_, remote, device, file, identity, unsigned(bench_.rng()));
      return;
    }
    if (roll < illegal_pct + read_pct) {
      const uint32_t page = BC_DB_PAGE(bench_.rng() % 2 ? file : NUM_FILES);
      if (remote)
        bench_.rd_read(page, uint8_t(bench_.rng() % 3));
      else
        bench_.db_read(page, uint8_t(bench_.rng() % 3));
      return;
    }
    const bool drop = roll < illegal_pct + read_pct + drop_pct;
    TxnPtr txn = ring(bench_, remote, file, drop ? 0 : identity, device);
    if (drop) return;
    ++legal;
    txn->on_done = [this](AxiTxn &done) {
      if (done.resp == RESP_OKAY)
        ++okay;
      else
        ++refused;
    };
  }

  const bool remote;
  bool enabled = false;
  int rate_pct = 50;
  int illegal_pct = 5;
  int read_pct = 2;
  int drop_pct = 3;
  unsigned backlog = 4;
  std::vector<uint16_t> devices;
  std::function<unsigned()> pick_file;

  uint64_t legal = 0;
  uint64_t okay = 0;
  uint64_t refused = 0;

 private:
  Bench &bench_;
};

// waits for o_err_irq to reach a level and checks that it keeps it
void expect_irq(Bench &bench, bool level, const char *what) {
  unsigned waited = 0;
  while (bool(bench.top->o_err_irq) != level && waited < IRQ_WAIT) {
    bench.step();
    ++waited;
  }
  bench.check(bool(bench.top->o_err_irq) == level, "%s: o_err_irq still %u after %u cycles", what,
              bench.top->o_err_irq, waited);
  for (unsigned n = 0; n < IRQ_HOLD; ++n) {
    bench.step();
    if (bool(bench.top->o_err_irq) != level) {
      bench.check(false, "%s: o_err_irq changed to %u at cycle %llu", what, bench.top->o_err_irq,
                  (unsigned long long)bench.cycle);
      return;
    }
  }
}

// A double-bit error in a pending word, found by a read after five writes to
// other rows of the file have taken the row out of the forwarding window. The
// writes use other words of the same file, so a bank of four files will do.
class UeInjector {
 public:
  explicit UeInjector(Bench &bench) : bench_(bench) {}

  bool inject(unsigned file, unsigned word) {
    const uint32_t value = BC_INJECT_VALUE(bank_of(file), 3, 17, true);
    bench_.apb_write(BC_CFG_INJECT, value);
    bench_.rg_write_now(file, BC_RG_SET_EN, fresh(file, word));
    bool landed = false;
    for (int polls = 0; polls < 50 && !landed; ++polls)
      landed = !(bench_.apb_read(BC_CFG_INJECT) & BC_INJECT_ARMED);
    bench_.check(landed, "INJECT still armed after a write to file %u", file);
    unsigned written = 0;
    for (unsigned other = 0; other < WORDS && written < 5; ++other) {
      if (other == word) continue;
      bench_.rg_write_now(file, BC_RG_SET_EN, fresh(file, other));
      ++written;
    }
    bench_.rg_read_now(file, BC_RG_PENDING(word));
    bench_.drain();
    bench_.step(COUNTER_DELAY);
    const uint32_t status = bench_.apb_read(BC_CFG_ERR_STATUS);
    bench_.check(status & BC_ERR_STATUS_UE, "ERR_STATUS 0x%x after a double-bit error in file %u",
                 status, file);
    return landed;
  }

 private:
  uint32_t fresh(unsigned file, unsigned word) {
    unsigned &used = used_[std::make_pair(file, word)];
    ++used;
    return 64 * word + used;
  }

  Bench &bench_;
  std::map<std::pair<unsigned, unsigned>, unsigned> used_;
};

}  // namespace

// Thirty-two writes are held open on each doorbell port by a held B channel,
// then released. Throttled, passed, dropped and erroneous doorbells are
// interleaved, and the responses must come in address order, each with the
// code that the limiter's tokens give in that order.
BC_TEST(limit_refusal_order, 1500000) {
  start(bench, 100);
  remote_open_all(bench);
  bench.rate_prescale(QUIET_PRESCALE);
  unsigned throttled = 0, passed = 0;

  for (unsigned round = 0; round < 6; ++round) {
    const bool remote = round % 2;
    AxiMaster &master = master_of(bench, remote);
    Limiters limits(bench, remote);
    const uint16_t limited = uint16_t(0x0100 + round);
    const uint16_t plenty = uint16_t(0x0230 + 0x10 * round);
    const uint16_t unlisted = uint16_t(0x0F00 + round);
    const unsigned burst = 3 + unsigned(bench.rng() % 6);
    limits.limit(0, limited, 0xFFFF, 0, burst);
    limits.limit(1, plenty, 0xFFF0, 0, MAX_BURST);
    const unsigned closed = fold(130 + round);
    if (remote) remote_open(bench, closed, false);
    clear_counts(bench);

    std::vector<Kind> kinds;
    kinds.insert(kinds.end(), 26, Kind::Legal);
    kinds.insert(kinds.end(), 4, Kind::Dropped);
    kinds.insert(kinds.end(), 4, Kind::Malformed);
    kinds.insert(kinds.end(), 3, Kind::Beyond);
    kinds.insert(kinds.end(), 3, remote ? Kind::Closed : Kind::Legal);
    std::shuffle(kinds.begin(), kinds.end(), bench.rng);

    Round plan(bench, remote);
    plan.tokens = {{0, burst}, {1, MAX_BURST}};
    for (unsigned n = 0; n < kinds.size(); ++n) {
      Write write;
      write.kind = kinds[n];
      write.identity = 1 + (round * 40 + n) % (NUM_IDS - 1);
      write.file = unsigned(bench.rng() % NUM_FILES);
      if (write.file == closed && remote) write.file = (write.file + 1) % NUM_FILES;
      if (write.kind == Kind::Closed) write.file = closed;
      write.device = limited;
      write.limiter = 0;
      if (write.kind == Kind::Legal) {
        const unsigned pick = unsigned(bench.rng() % 10);
        if (pick >= 8) {
          write.device = unlisted;
          write.limiter = -1;
        } else if (pick >= 5) {
          write.device = uint16_t(plenty | (bench.rng() & 0xF));
          write.limiter = 1;
        }
      }
      plan.writes.push_back(write);
    }
    const Outcome outcome = plan.expect();

    master.knobs.bready_pct = 0;
    plan.submit();
    bench.run_until([&] { return master.writes_unanswered() == PORT_WRITES; }, 4000,
                    "32 writes accepted");
    bench.step(64);
    bench.check(master.writes_unanswered() == PORT_WRITES,
                "round %u: %zu writes accepted with B held, expected 32", round,
                master.writes_unanswered());
    master.knobs.bready_pct = 60;
    bench.drain();
    master.knobs.bready_pct = 100;

    char what[48];
    std::snprintf(what, sizeof what, "round %u (%s port)", round, remote ? "remote" : "doorbell");
    plan.check_responses(what);
    plan.check_registers(outcome, what);
    plan.check_sets(what);
    if (remote) remote_open(bench, closed, true);
    throttled += outcome.throttled;
    passed += outcome.okay;
  }
  bench.note("6 rounds of 40 writes, 32 held open on each port: %u throttled, %u answered OKAY",
             throttled, passed);
}

// Remote doorbells of limited devices go to open and closed files. A refusal
// of a closed file counts in REMOTE_ERR_COUNT and takes no token, and only a
// throttled doorbell counts in THROTTLE_COUNT. A disabled limiter is passed
// over, a later one that also matches is shadowed, and a masked limiter gives
// two devices one bucket.
BC_TEST(limit_remote_closed, 1500000) {
  start(bench, 100);
  remote_open_all(bench);
  bench.rate_prescale(QUIET_PRESCALE);
  Limiters limits(bench, true);
  const uint16_t single = 0x2345;
  const uint16_t group = 0x4400;
  unsigned closed_refusals = 0, throttled = 0;

  for (unsigned round = 0; round < 8; ++round) {
    const unsigned single_burst = 2 + unsigned(bench.rng() % 8);
    const unsigned group_burst = 1 + unsigned(bench.rng() % 6);
    limits.limit(0, single, 0xFFFF, 0, MAX_BURST);
    limits.config(0, false, 0, MAX_BURST);
    limits.limit(1, single, 0xFFFF, 0, single_burst);
    limits.limit(2, group, 0xFF00, 0, group_burst);
    limits.limit(3, single, 0xFF00, 0, MAX_BURST);
    const std::vector<unsigned> shut = fold(std::vector<unsigned>{200 + round, 300 + round});
    for (unsigned file : shut) remote_open(bench, file, false);
    clear_counts(bench);

    Round plan(bench, true);
    plan.tokens = {{0, MAX_BURST}, {1, single_burst}, {2, group_burst}, {3, MAX_BURST}};
    for (unsigned n = 0; n < 48; ++n) {
      Write write;
      write.identity = 1 + (round * 48 + n) % (NUM_IDS - 1);
      const unsigned pick = unsigned(bench.rng() % 10);
      write.device = pick < 6 ? single : uint16_t(group | (1 + pick % 2));
      write.limiter = pick < 6 ? 1 : 2;
      do {
        write.file = unsigned(bench.rng() % NUM_FILES);
      } while (std::count(shut.begin(), shut.end(), write.file));
      const unsigned kind = unsigned(bench.rng() % 100);
      if (kind < 30) {
        write.kind = Kind::Closed;
        write.file = shut[bench.rng() % shut.size()];
      } else if (kind < 36) {
        write.kind = Kind::Dropped;
      }
      plan.writes.push_back(write);
    }
    const Outcome outcome = plan.expect();

    const bool held = round % 2;
    if (held) bench.rd.knobs.bready_pct = 0;
    plan.submit();
    if (held) {
      bench.run_until([&] { return bench.rd.writes_unanswered() == PORT_WRITES; }, 4000,
                      "32 remote writes accepted");
      bench.step(32);
      bench.rd.knobs.bready_pct = 100;
    }
    bench.drain();

    char what[48];
    std::snprintf(what, sizeof what, "round %u%s", round, held ? " (B held)" : "");
    plan.check_responses(what);
    plan.check_registers(outcome, what);
    plan.check_sets(what);
    for (unsigned file : shut) remote_open(bench, file, true);
    closed_refusals += outcome.errors;
    throttled += outcome.throttled;
  }
  bench.note("8 rounds of 48 remote doorbells: %u closed-file refusals in REMOTE_ERR_COUNT, "
             "%u throttled in THROTTLE_COUNT",
             closed_refusals, throttled);
}

// Throttled remote doorbells hold no set, so STATUS.REMOTE_BUSY reads 0 after
// a REMOTE_EN write while only they are in flight. A REMOTE_EN write that
// closes or opens the file around a doorbell's handshakes decides between a
// closed-file refusal, which takes no token, and the limiter's verdict.
BC_TEST(limit_remote_busy, 1500000) {
  start(bench, 100);
  tight(bench);
  remote_open_all(bench);
  bench.rate_prescale(QUIET_PRESCALE);
  Limiters limits(bench, true);
  const uint16_t device = 0x0777;
  const unsigned file = fold(37);
  const unsigned other = fold(38);
  auto busy = [&] { return (bench.apb_read(BC_CFG_STATUS) & BC_STATUS_REMOTE_BUSY) != 0; };
  uint32_t identity = 1;
  auto next_identity = [&] {
    identity = 1 + identity % (NUM_IDS - 1);
    return identity++;
  };

  // Throttled doorbells held open by B, to two files. The write closes one of
  // them or a third file. The head doorbell's response is shown before the
  // write, so it was checked against the open file.
  const unsigned spare = fold(39);
  limits.limit(0, device, 0xFFFF, 0, 0);
  for (unsigned round = 0; round < 4; ++round) {
    clear_counts(bench);
    const bool close_own = round % 2;
    bench.rd.knobs.bready_pct = 0;
    std::vector<TxnPtr> held;
    for (unsigned n = 0; n < 8; ++n)
      held.push_back(ring(bench, true, n % 2 ? other : file, next_identity(), device));
    bench.run_until([&] { return bench.rd.writes_unanswered() == held.size(); }, 2000,
                    "throttled doorbells accepted");
    bench.step(16);
    const bool head_shown = bench.top->o_rd_bvalid;
    remote_open(bench, close_own ? file : spare, false);
    for (unsigned reads = 0; reads < 4; ++reads)
      bench.check(!busy(), "round %u: REMOTE_BUSY read 1 with only throttled doorbells in flight",
                  round);
    bench.rd.knobs.bready_pct = 100;
    bench.drain();
    for (const TxnPtr &txn : held)
      bench.check(txn->resp == RESP_SLVERR, "round %u: doorbell answered %u, expected SLVERR",
                  round, txn->resp);
    const uint32_t throttles = settled(bench, limits.count_addr());
    const uint32_t refusals = bench.apb_read(BC_CFG_REMOTE_ERR_COUNT);
    const unsigned sure = close_own ? held.size() / 2 + (head_shown ? 1 : 0) : held.size();
    bench.check(throttles + refusals == held.size() && throttles >= sure,
                "round %u: THROTTLE_COUNT %u and REMOTE_ERR_COUNT %u for %zu doorbells, at least "
                "%u throttled",
                round, throttles, refusals, held.size(), sure);
    remote_open(bench, close_own ? file : spare, true);
  }

  // the closing write swept across a doorbell of an empty bucket
  unsigned closed_seen = 0, throttled_seen = 0;
  for (int offset = -6; offset <= 10; ++offset) {
    limits.config(0, true, 0, 0);
    clear_counts(bench);
    const uint32_t enables = bench.apb_read(remote_en_addr(file));
    const uint64_t base = bench.cycle + 12;
    const uint32_t id = next_identity();
    TxnPtr doorbell = ring(bench, true, file, id, device, base);
    ApbPtr close = apb_at(bench, base + offset, true, remote_en_addr(file),
                          enables & ~BC_REMOTE_EN_BIT(file));
    bench.wait(doorbell);
    bench.wait(close);
    bench.check(!busy(), "offset %d: REMOTE_BUSY read 1 after a refused doorbell", offset);
    const uint32_t throttles = settled(bench, limits.count_addr());
    const uint32_t refusals = bench.apb_read(BC_CFG_REMOTE_ERR_COUNT);
    const uint32_t bits = limits.throttled();
    const uint64_t written = close->done_cycle;
    const bool surely_closed = written <= paired_from(doorbell);
    const bool surely_open = written + 1 >= doorbell->resp_cycle;
    bench.check(doorbell->resp == RESP_SLVERR, "offset %d: doorbell answered %u", offset,
                doorbell->resp);
    bench.check(throttles + refusals == 1 && bits == throttles,
                "offset %d: THROTTLE_COUNT %u, REMOTE_ERR_COUNT %u, THROTTLED 0x%x", offset,
                throttles, refusals, bits);
    bench.check(!surely_closed || refusals == 1,
                "offset %d: closed in cycle %llu, paired no earlier than %llu, but throttled",
                offset, (unsigned long long)written, (unsigned long long)paired_from(doorbell));
    bench.check(!surely_open || throttles == 1,
                "offset %d: closed in cycle %llu, answered in %llu, but refused as closed", offset,
                (unsigned long long)written, (unsigned long long)doorbell->resp_cycle);
    closed_seen += refusals;
    throttled_seen += throttles;
    remote_open(bench, file, true);
  }
  bench.check(closed_seen > 0 && throttled_seen > 0,
              "the closing sweep gave %u closed-file refusals and %u throttles, not both",
              closed_seen, throttled_seen);

  // the opening write swept across a doorbell of a bucket with one token
  unsigned opened_seen = 0, shut_seen = 0;
  for (int offset = -6; offset <= 10; ++offset) {
    remote_open(bench, file, false);
    limits.config(0, true, 0, 1);
    clear_counts(bench);
    const uint32_t enables = bench.apb_read(remote_en_addr(file));
    const uint64_t base = bench.cycle + 12;
    const uint32_t first_id = next_identity();
    const uint32_t second_id = next_identity();
    TxnPtr first = ring(bench, true, file, first_id, device, base);
    ApbPtr open = apb_at(bench, base + offset, true, remote_en_addr(file),
                         enables | BC_REMOTE_EN_BIT(file));
    bench.wait(first);
    bench.wait(open);
    TxnPtr second = ring(bench, true, other, second_id, device);
    bench.wait(second);
    const uint32_t throttles = settled(bench, limits.count_addr());
    const uint32_t refusals = bench.apb_read(BC_CFG_REMOTE_ERR_COUNT);
    const bool passed = first->resp == RESP_OKAY;
    const uint64_t written = open->done_cycle;
    bench.check(written > paired_from(first) || passed,
                "offset %d: opened in cycle %llu, paired no earlier than %llu, but refused",
                offset, (unsigned long long)written, (unsigned long long)paired_from(first));
    bench.check(written + 1 < first->resp_cycle || !passed,
                "offset %d: opened in cycle %llu, answered in %llu, but passed", offset,
                (unsigned long long)written, (unsigned long long)first->resp_cycle);
    bench.check(first->resp == (passed ? RESP_OKAY : RESP_SLVERR) &&
                    second->resp == (passed ? RESP_SLVERR : RESP_OKAY),
                "offset %d: doorbells answered %u and %u, the second must take the token the "
                "first left",
                offset, first->resp, second->resp);
    bench.check(refusals == (passed ? 0u : 1u) && throttles == (passed ? 1u : 0u),
                "offset %d: REMOTE_ERR_COUNT %u and THROTTLE_COUNT %u, first doorbell %s", offset,
                refusals, throttles, passed ? "passed" : "refused");
    const uint64_t first_word = bench.rg_read_now(file, BC_RG_TAKE(first_id / 64));
    const uint64_t second_word = bench.rg_read_now(other, BC_RG_TAKE(second_id / 64));
    bench.check(bool((first_word >> (first_id % 64)) & 1) == passed &&
                    bool((second_word >> (second_id % 64)) & 1) == !passed,
                "offset %d: pending bits do not follow the responses", offset);
    opened_seen += passed;
    shut_seen += !passed;
  }
  remote_open(bench, file, true);
  bench.check(opened_seen > 0 && shut_seen > 0,
              "the opening sweep gave %u passes and %u closed-file refusals, not both",
              opened_seen, shut_seen);
  bench.note("REMOTE_BUSY 0 with throttled doorbells held open; closing sweep %u refused as "
             "closed and %u throttled; opening sweep %u passed and %u refused",
             closed_seen, throttled_seen, opened_seen, shut_seen);
}

// A write that clears THROTTLED or THROTTLE_COUNT is swept across a stream of
// throttled doorbells, one a cycle, on each port. A throttle checked in the
// clear's cycle or later survives it, and one counted before it does not.
BC_TEST(limit_clear_race, 2000000) {
  start(bench, 100);
  tight(bench);
  remote_open_all(bench);
  bench.rate_prescale(QUIET_PRESCALE);
  const uint16_t device = 0x0ACE;
  constexpr unsigned STREAM = 10;
  unsigned rounds = 0, kept = 0, cleared = 0, partial = 0;

  for (bool remote : {false, true}) {
    Limiters limits(bench, remote);
    limits.limit(0, device, 0xFFFF, 0, 0);
    for (bool count : {false, true}) {
      for (int offset = -4; offset <= int(STREAM) + 12; ++offset) {
        const uint64_t base = bench.cycle + 10;
        std::vector<TxnPtr> stream;
        for (unsigned n = 0; n < STREAM; ++n)
          stream.push_back(ring(bench, remote, unsigned(bench.rng() % NUM_FILES),
                                uint32_t(1 + bench.rng() % (NUM_IDS - 1)), device, base));
        ApbPtr clear = apb_at(bench, base + offset, true,
                              count ? limits.count_addr() : limits.throttled_addr(),
                              count ? 0x5A5A5A5Au : 1u);
        for (const TxnPtr &txn : stream) bench.wait(txn);
        bench.wait(clear);
        const uint32_t value = settled(bench, count ? limits.count_addr() : limits.throttled_addr());

        // kept for sure once paired at the clear or later, possibly while not yet shown
        const uint64_t written = clear->done_cycle;
        unsigned low = 0, high = 0;
        for (const TxnPtr &txn : stream) {
          bench.check(txn->resp == RESP_SLVERR, "offset %d: doorbell answered %u", offset,
                      txn->resp);
          low += paired_from(txn) + 1 >= written;
          high += txn->resp_cycle + COUNTER_LAG >= written;
        }
        if (count) {
          bench.check(value >= low && value <= high,
                      "%s port, clear in cycle %llu: THROTTLE_COUNT %u, allowed %u to %u",
                      remote ? "remote" : "doorbell", (unsigned long long)written, value, low,
                      high);
        } else {
          bench.check((value & ~1u) == 0 && (low == 0 || value == 1) && (high > 0 || value == 0),
                      "%s port, clear in cycle %llu: THROTTLED 0x%x with %u throttles surely "
                      "after it and %u possibly",
                      remote ? "remote" : "doorbell", (unsigned long long)written, value, low,
                      high);
        }
        kept += low == STREAM;
        cleared += high == 0;
        partial += low != high;
        ++rounds;
      }
    }
  }
  bench.check(kept > 0 && cleared > 0 && partial > 0,
              "the sweep never placed a clear before, after or inside a stream (%u, %u, %u)",
              kept, cleared, partial);
  bench.note("%u clears swept across streams of %u throttles: %u before, %u after, %u inside",
             rounds, STREAM, kept, cleared, partial);
}

// o_err_irq follows THROTTLED of either port while ERR_CTRL.THROTTLE_IRQ is
// set, and the uncorrectable error source beside it.
BC_TEST(limit_err_irq, 1000000) {
  start(bench, 100);
  tight(bench);
  remote_open_all(bench);
  bench.rate_prescale(QUIET_PRESCALE);
  const uint16_t device = 0x0BAD;
  const uint16_t other_device = 0x0600;
  Limiters local(bench, false), remote(bench, true);
  local.limit(0, device, 0xFFFF, 0, 0);
  remote.limit(0, device, 0xFFFF, 0, 0);
  const unsigned file = fold(45);
  auto throttle = [&](bool on_remote) {
    TxnPtr txn = ring(bench, on_remote, file, uint32_t(1 + bench.rng() % (NUM_IDS - 1)), device);
    bench.wait(txn);
    bench.check(txn->resp == RESP_SLVERR, "a doorbell of an empty bucket answered %u", txn->resp);
  };

  // enable off, or only the memory error enable
  bench.apb_write(BC_CFG_ERR_CTRL, 0);
  throttle(false);
  expect_irq(bench, false, "THROTTLED set, ERR_CTRL 0");
  bench.apb_write(BC_CFG_ERR_CTRL, BC_ERR_CTRL_UE_IRQ);
  throttle(true);
  expect_irq(bench, false, "THROTTLED set, ERR_CTRL.UE_IRQ only");
  bench.check(local.throttled() == 1 && remote.throttled() == 1, "THROTTLED not set on both ports");

  // enable, clear each port
  bench.apb_write(BC_CFG_ERR_CTRL, BC_ERR_CTRL_THROTTLE_IRQ);
  expect_irq(bench, true, "THROTTLE_IRQ set with THROTTLED set");
  bench.apb_write(local.throttled_addr(), 1);
  expect_irq(bench, true, "doorbell port cleared, remote port still throttled");
  bench.apb_write(remote.throttled_addr(), 1);
  expect_irq(bench, false, "both ports cleared");
  bench.wait(ring(bench, false, file, 5, other_device));
  bench.wait(ring(bench, true, file, 6, other_device));
  expect_irq(bench, false, "doorbells of an unlimited device");
  throttle(true);
  expect_irq(bench, true, "remote throttle");
  bench.apb_write(BC_CFG_ERR_CTRL, 0);
  expect_irq(bench, false, "THROTTLE_IRQ cleared with THROTTLED set");
  bench.apb_write(BC_CFG_ERR_CTRL, BC_ERR_CTRL_THROTTLE_IRQ);
  expect_irq(bench, true, "THROTTLE_IRQ set again");
  bench.apb_write(remote.throttled_addr(), 1);
  expect_irq(bench, false, "remote port cleared");
  throttle(false);
  expect_irq(bench, true, "doorbell port throttle");
  bench.apb_write(local.throttled_addr(), 0xFFFFFFFE);
  expect_irq(bench, true, "a clear of other bits");
  bench.apb_write(local.throttled_addr(), 1);
  expect_irq(bench, false, "doorbell port cleared");

  // beside a double-bit error
  UeInjector injector(bench);
  bench.apb_write(BC_CFG_ERR_CTRL, BC_ERR_CTRL_UE_IRQ | BC_ERR_CTRL_THROTTLE_IRQ);
  injector.inject(file, 2);
  expect_irq(bench, true, "ERR_STATUS.UE");
  throttle(false);
  expect_irq(bench, true, "ERR_STATUS.UE and THROTTLED");
  bench.apb_write(local.throttled_addr(), 1);
  expect_irq(bench, true, "ERR_STATUS.UE with THROTTLED cleared");
  throttle(true);
  bench.apb_write(BC_CFG_ERR_STATUS, BC_ERR_STATUS_UE);
  expect_irq(bench, true, "THROTTLED with ERR_STATUS.UE cleared");
  bench.apb_write(remote.throttled_addr(), 1);
  expect_irq(bench, false, "both sources cleared");

  bench.apb_write(BC_CFG_ERR_CTRL, BC_ERR_CTRL_THROTTLE_IRQ);
  injector.inject(file, 7);
  expect_irq(bench, false, "ERR_STATUS.UE with UE_IRQ 0");
  throttle(false);
  expect_irq(bench, true, "THROTTLED beside ERR_STATUS.UE with UE_IRQ 0");
  bench.apb_write(local.throttled_addr(), 1);
  expect_irq(bench, false, "THROTTLED cleared, ERR_STATUS.UE with UE_IRQ 0");
  bench.apb_write(BC_CFG_ERR_CTRL, BC_ERR_CTRL_UE_IRQ | BC_ERR_CTRL_THROTTLE_IRQ);
  expect_irq(bench, true, "UE_IRQ set again");
  bench.apb_write(BC_CFG_ERR_STATUS, BC_ERR_STATUS_UE | BC_ERR_STATUS_CE);
  expect_irq(bench, false, "everything cleared");
  bench.drain();
  bench.note("o_err_irq followed THROTTLED of both ports and ERR_STATUS.UE under each enable");
}

// Resets in mid-traffic with limiters armed on both ports. The limiter
// registers read their reset values from the first cycle after reset, the
// first doorbells after initialization are not limited, and the prescaler
// ticks every cycle, as PRESCALE 0 gives, although a long prescale ran
// before the reset.
BC_TEST(limit_reset_traffic, 1500000) {
  start(bench, 100);
  bench.apb.gap_pct = 0;
  const std::vector<unsigned> files = fold({0, 1, 2, 3, 100, 101, 400});
  enable_slots(bench, files);
  const uint16_t blocked = 0x0B00;
  const std::vector<uint16_t> devices = {blocked, 0x0C01, 0x0C02, 0x0D00, 0x7FFF};
  DeviceTraffic local(bench, false), remote(bench, true);
  for (DeviceTraffic *traffic : {&local, &remote}) {
    traffic->devices = devices;
    traffic->rate_pct = 60;
    traffic->pick_file = [&] { return files[bench.rng() % files.size()]; };
  }
  CoreClaimer cores(bench);
  cores.per_mille = 150;
  bench.agents = {&local, &remote, &cores};

  auto arm = [&] {
    remote_open_all(bench);
    bench.apb_write(BC_CFG_RATE_PRESCALE, 0x8000 + uint32_t(bench.rng() % 0x7FFF));
    bench.apb_write(BC_CFG_ERR_CTRL, BC_ERR_CTRL_THROTTLE_IRQ);
    for (bool on_remote : {false, true}) {
      Limiters limits(bench, on_remote);
      limits.limit(0, blocked, 0xFFFF, 0, 0);
      limits.limit(1, 0x0C00, 0xFF00, 1, 8);
      limits.limit(31, 0, 0, 2, 4);
    }
  };

  unsigned early_checks = 0;
  for (unsigned round = 0; round < 4; ++round) {
    arm();
    local.enabled = remote.enabled = cores.enabled = true;
    bench.step(300 + unsigned(bench.rng() % 700));
    bench.check(local.refused + remote.refused > 0, "round %u: no doorbell throttled before reset",
                round);
    bench.reset(2 + unsigned(bench.rng() % 10));
    local.enabled = remote.enabled = cores.enabled = false;
    const uint64_t released = bench.cycle;

    // Limiter registers are read from the first cycle after reset. The target
    // file is opened to remote doorbells early, because initialization of a
    // small bank ends before the reads do.
    const unsigned target = files[round % files.size()];
    std::vector<std::pair<uint16_t, ApbPtr>> reads;
    const uint16_t first_addr = uint16_t(BC_LIMIT_CFG(BC_DB_LIMIT_BASE, 0));
    reads.emplace_back(first_addr, bench.apb_post(false, first_addr));
    bench.apb_post(true, remote_en_addr(target), BC_REMOTE_EN_BIT(target));
    for (bool on_remote : {false, true}) {
      Limiters limits(bench, on_remote);
      for (unsigned limiter : {0u, 1u, 31u}) {
        for (uint32_t addr : {uint32_t(BC_LIMIT_MATCH(limits.base, limiter)),
                              uint32_t(BC_LIMIT_CFG(limits.base, limiter)),
                              uint32_t(BC_LIMIT_TOKENS(limits.base, limiter))})
          reads.emplace_back(uint16_t(addr), bench.apb_post(false, uint16_t(addr)));
      }
      reads.emplace_back(limits.throttled_addr(), bench.apb_post(false, limits.throttled_addr()));
      reads.emplace_back(limits.count_addr(), bench.apb_post(false, limits.count_addr()));
    }
    reads.emplace_back(uint16_t(BC_CFG_RATE_PRESCALE),
                       bench.apb_post(false, uint16_t(BC_CFG_RATE_PRESCALE)));
    reads.emplace_back(uint16_t(BC_CFG_ERR_CTRL), bench.apb_post(false, uint16_t(BC_CFG_ERR_CTRL)));
    std::vector<TxnPtr> early;
    for (unsigned n = 0; n < 3; ++n) {
      early.push_back(ring(bench, false, target, 1 + 3 * round + n, blocked));
      early.push_back(ring(bench, true, target, 100 + 3 * round + n, blocked));
    }
    for (auto &[addr, txn] : reads) {
      bench.wait(txn);
      bench.check(txn->rdata == 0 && !txn->slverr,
                  "round %u: register 0x%04x read 0x%08x%s after reset", round, addr, txn->rdata,
                  txn->slverr ? " with PSLVERR" : "");
      ++early_checks;
    }
    bench.check(reads.front().second->setup_cycle == released,
                "round %u: the first read began in cycle %llu, reset ended before %llu", round,
                (unsigned long long)reads.front().second->setup_cycle,
                (unsigned long long)released);
    bench.wait_init();
    for (const TxnPtr &txn : early) {
      bench.wait(txn);
      bench.check(txn->resp == RESP_OKAY,
                  "round %u: doorbell of device 0x%04x after reset answered %u", round, blocked,
                  txn->resp);
    }
    bench.check(!bench.top->o_err_irq, "round %u: o_err_irq high after reset", round);

    // a bucket of one token refilled every cycle
    for (bool on_remote : {false, true}) {
      Limiters limits(bench, on_remote);
      limits.limit(0, blocked, 0xFFFF, 1, 1);
      for (unsigned n = 0; n < 6; ++n) {
        TxnPtr txn = ring(bench, on_remote, target, 200 + 8 * round + n, blocked);
        bench.wait(txn);
        bench.check(txn->resp == RESP_OKAY,
                    "round %u: doorbell %u on the %s port answered %u, PRESCALE 0 refills every "
                    "cycle",
                    round, n, on_remote ? "remote" : "doorbell", txn->resp);
        bench.step(3);
      }
      const uint32_t count = settled(bench, limits.count_addr());
      bench.check(count == 0, "round %u: THROTTLE_COUNT %u after reset", round, count);
    }
    bench.drain();
    enable_slots(bench, files);
    local.refused = remote.refused = 0;
  }
  local.enabled = remote.enabled = cores.enabled = false;
  bench.drain();
  bench.agents.clear();
  bench.step(100);
  bench.note("4 resets in mid-traffic with limiters armed: %u register reads at reset values "
             "from the first cycle, doorbells after initialization not limited",
             early_checks);
}

// Both doorbell ports ring from eight devices, with errors, drops and reads,
// while cores claim and the limiters, the prescaler, REMOTE_EN, THROTTLED,
// THROTTLE_COUNT and ERR_CTRL are written at random times.
BC_TEST(limit_random, 4000000) {
  start(bench, 80);
  remote_open_all(bench);
  const std::vector<uint16_t> devices = {0x0010, 0x0011, 0x0012, 0x0013,
                                         0x0A00, 0x0A01, 0x7FFF, 0xBEEF};
  const std::vector<unsigned> hot = fold({3, 17, 64, 65, 130, 257, 300, 511});
  enable_slots(bench, hot);
  auto pick_file = [&] {
    return bench.rng() % 4 ? hot[bench.rng() % hot.size()] : unsigned(bench.rng() % NUM_FILES);
  };
  DeviceTraffic local(bench, false), remote(bench, true);
  for (DeviceTraffic *traffic : {&local, &remote}) {
    traffic->devices = devices;
    traffic->rate_pct = NUM_FILES >= 64 ? 45 : 25;
    traffic->pick_file = pick_file;
  }
  CoreClaimer cores(bench);
  cores.per_mille = 120;
  cores.complete_pct = 20;

  std::vector<uint32_t> enables(BC_REMOTE_EN_REGS);
  for (unsigned reg = 0; reg < BC_REMOTE_EN_REGS; ++reg)
    enables[reg] = remote_en_mask(reg, built_size());
  std::vector<unsigned> closed;
  unsigned writes = 0;

  auto random_match = [&] {
    static const uint16_t masks[] = {0xFFFF, 0xFFFC, 0xFF00, 0x0000};
    const uint16_t value = devices[bench.rng() % devices.size()];
    return BC_LIMIT_MATCH_VALUE(value, masks[bench.rng() % 4]);
  };
  auto random_config = [&] {
    return Limiters::config_value(bench.rng() % 10 < 7, unsigned(bench.rng() % 4),
                                  unsigned(bench.rng() % 17));
  };
  auto shake = [&] {
    const bool on_remote = bench.rng() & 1;
    const uint32_t base = on_remote ? BC_RD_LIMIT_BASE : BC_DB_LIMIT_BASE;
    const unsigned limiter = bench.rng() % 3 ? unsigned(bench.rng() % 6) : 31u;
    const unsigned action = unsigned(bench.rng() % 100);
    if (action < 25) {
      bench.apb_post(true, uint16_t(BC_LIMIT_CFG(base, limiter)), random_config());
    } else if (action < 40) {
      bench.apb_post(true, uint16_t(BC_LIMIT_MATCH(base, limiter)), random_match());
    } else if (action < 48) {
      bench.apb_post(true, BC_CFG_RATE_PRESCALE, uint32_t(bench.rng() % 48));
    } else if (action < 56) {
      bench.apb_post(true, uint16_t(BC_LIMIT_THROTTLED(base)), uint32_t(bench.rng()));
    } else if (action < 62) {
      bench.apb_post(true, uint16_t(BC_LIMIT_THROTTLE_COUNT(base)), 0);
    } else if (action < 68) {
      bench.apb_post(true, BC_CFG_ERR_CTRL, uint32_t(bench.rng() % 4));
    } else if (action < 76) {
      unsigned file = unsigned(bench.rng() % NUM_FILES);
      const bool open = !closed.empty() && (closed.size() >= 2 || bench.rng() % 2);
      if (open) {
        file = closed.front();
        closed.erase(closed.begin());
        enables[BC_REMOTE_EN_REG(file)] |= BC_REMOTE_EN_BIT(file);
      } else {
        closed.push_back(file);
        enables[BC_REMOTE_EN_REG(file)] &= ~BC_REMOTE_EN_BIT(file);
      }
      bench.apb_post(true, remote_en_addr(file), enables[BC_REMOTE_EN_REG(file)]);
    } else {
      static const uint32_t offsets[] = {0x000, 0x080, 0x100};
      const uint32_t addr = action < 92 ? base + offsets[bench.rng() % 3] + 4 * limiter
                                        : (action < 96 ? BC_LIMIT_THROTTLED(base)
                                                       : BC_LIMIT_THROTTLE_COUNT(base));
      bench.apb_post(false, uint16_t(addr));
    }
    ++writes;
  };

  // a first configuration of every limiter in use on both ports
  for (const uint32_t base : {BC_DB_LIMIT_BASE, BC_RD_LIMIT_BASE}) {
    for (unsigned limiter : {0u, 1u, 2u, 3u, 4u, 5u, 31u}) {
      bench.apb_write(uint16_t(BC_LIMIT_MATCH(base, limiter)), random_match());
      bench.apb_write(uint16_t(BC_LIMIT_CFG(base, limiter)), random_config());
    }
  }
  bench.apb_write(BC_CFG_RATE_PRESCALE, uint32_t(bench.rng() % 48));

  bench.monitors.push_back([&](uint64_t) {
    if (bench.apb.idle() && bench.rng() % 1000 < 25) shake();
  });
  local.enabled = remote.enabled = cores.enabled = true;
  bench.agents = {&local, &remote, &cores};
  const unsigned cycles = NUM_FILES >= 64 ? 20000 : 12000;
  bench.step(cycles);
  local.enabled = remote.enabled = cores.enabled = false;
  bench.monitors.pop_back();
  bench.drain();
  bench.agents.clear();

  // registers read at rest, and every hot file taken
  for (const uint32_t base : {BC_DB_LIMIT_BASE, BC_RD_LIMIT_BASE}) {
    for (unsigned limiter : {0u, 1u, 2u, 3u, 4u, 5u, 31u}) {
      bench.apb_read(uint16_t(BC_LIMIT_CFG(base, limiter)));
      bench.apb_read(uint16_t(BC_LIMIT_TOKENS(base, limiter)));
    }
    settled(bench, uint16_t(BC_LIMIT_THROTTLE_COUNT(base)));
    bench.apb_read(uint16_t(BC_LIMIT_THROTTLED(base)));
  }
  for (unsigned file : hot)
    for (unsigned word = 0; word < WORDS; ++word) bench.rg_read_now(file, BC_RG_TAKE(word));
  bench.step(100);

  unsigned exact = 0, ambiguous = 0;
  for (Port port : {Port::Doorbell, Port::Remote})
    for (const DoorbellOutcome &outcome : bench.limit_outcomes(port)) {
      exact += outcome.exact();
      ambiguous += outcome.ambiguous();
    }
  bench.note("the model decided %u limited doorbells exactly and allowed either outcome for %u",
             exact, ambiguous);
  const uint64_t refused = local.refused + remote.refused;
  const uint64_t okay = local.okay + remote.okay;
  bench.check(local.refused > 0 && remote.refused > 0 && okay > 0,
              "random traffic gave %llu and %llu refusals and %llu passes, not some of each",
              (unsigned long long)local.refused, (unsigned long long)remote.refused,
              (unsigned long long)okay);
  bench.note("%u cycles: %llu legal doorbells, %llu passed and %llu refused, %u configuration "
             "transfers at random times",
             cycles, (unsigned long long)(local.legal + remote.legal), (unsigned long long)okay,
             (unsigned long long)refused, writes);
}

}  // namespace bc
