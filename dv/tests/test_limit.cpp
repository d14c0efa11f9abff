#include <algorithm>
#include <string>
#include <vector>

#include "common.h"

namespace bc {

namespace {

// a remote doorbell is judged this many cycles after its response
constexpr unsigned VERDICT_DELAY = 12;
// a counter shows an event at most 4 cycles after its response
constexpr unsigned COUNTER_DELAY = 5;

const char *name_of(Port port) { return port == Port::Remote ? "remote" : "doorbell"; }

// doorbells of one port, with their answers counted
struct Ringer {
  Bench &bench;
  Port port;
  std::vector<TxnPtr> sent;

  Ringer(Bench &bench_in, Port port_in) : bench(bench_in), port(port_in) {}

  TxnPtr ring(unsigned file, uint32_t identity, uint16_t device, uint64_t not_before = 0) {
    TxnPtr txn = port == Port::Remote
                     ? bench.remote_doorbell(fold(file), identity, not_before, device)
                     : bench.doorbell(fold(file), identity, not_before, device);
    sent.push_back(txn);
    return txn;
  }

  TxnPtr ring_any(uint16_t device) {
    return ring(unsigned(bench.rng() % NUM_FILES), 1 + uint32_t(bench.rng() % (NUM_IDS - 1)),
                device);
  }

  // every doorbell answered and judged
  void settle() {
    bench.drain();
    bench.step(VERDICT_DELAY);
  }

  unsigned throttled(size_t from = 0) const {
    unsigned count = 0;
    for (size_t n = from; n < sent.size(); ++n) count += sent[n]->resp == RESP_SLVERR;
    return count;
  }

  unsigned passed(size_t from = 0) const {
    unsigned count = 0;
    for (size_t n = from; n < sent.size(); ++n) count += sent[n]->resp == RESP_OKAY;
    return count;
  }

  // the model judged every doorbell sent from index from on
  void judged(size_t outcomes_before, size_t from = 0) {
    const size_t judged = bench.limit_outcomes(port).size() - outcomes_before;
    bench.check(judged == sent.size() - from, "%s port: %zu doorbells judged by the model, %zu sent",
                name_of(port), judged, sent.size() - from);
  }

  // counters are read for the scoreboard to judge
  void read_registers(std::initializer_list<unsigned> limiters) {
    bench.step(COUNTER_DELAY);
    bench.throttle_count(port);
    bench.throttled(port);
    for (unsigned limiter : limiters) bench.limit_tokens(port, limiter);
    bench.apb_read(port == Port::Remote ? BC_CFG_REMOTE_ERR_COUNT : BC_CFG_DB_ERR_COUNT);
  }
};

void start_limit(Bench &bench, int ready_pct) {
  start(bench, ready_pct);
  remote_open_all(bench);
}

// the limiters of both ports back at their reset values
void clear_limiters(Bench &bench, Port port) {
  for (unsigned limiter = 0; limiter < BC_NUM_LIMITERS; ++limiter) {
    bench.limit_cfg(port, limiter, false, 0, 0);
    bench.limit_match(port, limiter, 0, 0);
  }
  bench.clear_throttled(port, ~0u);
  bench.clear_throttle_count(port);
}

}  // namespace

// one device rings back to back into one bucket that refills slowly
BC_TEST(limit_back_to_back, 1000000) {
  start_limit(bench, 100);
  tight(bench);
  bench.rate_prescale(15);
  for (Port port : {Port::Doorbell, Port::Remote}) {
    Ringer ringer(bench, port);
    const size_t before = bench.limit_outcomes(port).size();
    bench.limit_set(port, 0, 0x0042, 0xFFFF, true, 1, 4);
    bench.step(3);
    for (int n = 0; n < 64; ++n) ringer.ring(unsigned(n * 37), 1 + unsigned(n * 13) % (NUM_IDS - 1), 0x42);
    for (int n = 0; n < 8; ++n) bench.limit_tokens(port, 0);
    ringer.settle();
    ringer.judged(before);
    ringer.read_registers({0});
    const LimiterTally tally = bench.limit_tally(port, 0);
    bench.check(ringer.throttled() > 0 && ringer.passed() >= 4,
                "%s port: %u passed and %u throttled of 64 back-to-back doorbells", name_of(port),
                ringer.passed(), ringer.throttled());
    bench.check(tally.passes + tally.throttles == 64,
                "%s port: the model counted %llu passes and %llu throttles at limiter 0",
                name_of(port), (unsigned long long)tally.passes,
                (unsigned long long)tally.throttles);
    bench.note("%s port: %u of 64 passed, %llu judged with either outcome allowed", name_of(port),
               ringer.passed(), (unsigned long long)tally.ambiguous);
    clear_limiters(bench, port);
  }
}

// several devices, each on a limiter of its own, in random order and timing
BC_TEST(limit_devices, 2000000) {
  start_limit(bench, 70);
  bench.rate_prescale(7);
  const uint16_t devices[] = {0x0100, 0x0201, 0x0302, 0x7FF3};
  const unsigned rates[] = {1, 2, 0, 3};
  const unsigned bursts[] = {3, 6, 10, 1};
  for (Port port : {Port::Doorbell, Port::Remote}) {
    Ringer ringer(bench, port);
    const size_t before = bench.limit_outcomes(port).size();
    for (unsigned limiter = 0; limiter < 4; ++limiter)
      bench.limit_set(port, limiter * 3, devices[limiter], 0xFFFF, true, rates[limiter],
                      bursts[limiter]);
    for (int n = 0; n < 400; ++n) {
      // a device that no limiter lists now and then
      const uint16_t device = n % 9 == 8 ? 0x5555 : devices[bench.rng() % 4];
      ringer.ring_any(device);
      if (n % 40 == 39) {
        bench.limit_tokens(port, unsigned(bench.rng() % 4) * 3);
        bench.step(unsigned(bench.rng() % 24));
      }
      if (n % 100 == 99) ringer.read_registers({0, 3, 6, 9});
    }
    ringer.settle();
    ringer.judged(before);
    ringer.read_registers({0, 3, 6, 9});
    for (unsigned limiter = 0; limiter < 4; ++limiter) {
      const LimiterTally tally = bench.limit_tally(port, limiter * 3);
      bench.check(tally.passes > 0, "%s port: limiter %u passed nothing", name_of(port),
                  limiter * 3);
      bench.note("%s port limiter %u: %llu passed, %llu throttled, %llu either", name_of(port),
                 limiter * 3, (unsigned long long)tally.passes,
                 (unsigned long long)tally.throttles, (unsigned long long)tally.ambiguous);
    }
    bench.check(ringer.throttled() > 0, "%s port: no doorbell throttled", name_of(port));
    clear_limiters(bench, port);
  }
}

// a device listed by two limiters is limited by the lower-numbered one
BC_TEST(limit_first_match, 1000000) {
  start_limit(bench, 100);
  bench.rate_prescale(0xFFFF);
  for (Port port : {Port::Doorbell, Port::Remote}) {
    Ringer ringer(bench, port);
    bench.limit_set(port, 5, 0x0010, 0xFFF0, true, 0, 20);
    bench.limit_set(port, 2, 0x0010, 0xFFFF, true, 0, 2);
    for (int n = 0; n < 6; ++n) ringer.ring_any(0x0010);
    ringer.settle();
    bench.check(ringer.passed() == 2 && ringer.throttled() == 4,
                "%s port: device 0x10 had %u passes and %u throttles, expected 2 and 4 at limiter 2",
                name_of(port), ringer.passed(), ringer.throttled());
    bench.step(COUNTER_DELAY);
    const uint32_t bits = bench.throttled(port);
    bench.check(bits == (1u << 2), "%s port: THROTTLED 0x%08x, expected bit 2 only", name_of(port),
                bits);
    ringer.read_registers({2, 5});

    // with limiter 2 disabled the device falls through to limiter 5
    bench.limit_cfg(port, 2, false, 0, 2);
    const size_t from = ringer.sent.size();
    for (int n = 0; n < 4; ++n) ringer.ring_any(0x0010);
    ringer.settle();
    bench.check(ringer.passed(from) == 4, "%s port: %u of 4 passed at limiter 5", name_of(port),
                ringer.passed(from));
    for (const DoorbellOutcome &outcome : bench.limit_outcomes(port))
      if (outcome.resp_cycle > ringer.sent[from]->addr_cycle)
        bench.check(outcome.limiters == (1u << 5), "%s port: doorbell hit limiters 0x%08x",
                    name_of(port), outcome.limiters);
    ringer.read_registers({2, 5});
    clear_limiters(bench, port);
  }
}

// one limiter lists a range of sixteen devices, which share its bucket
BC_TEST(limit_range_mask, 1000000) {
  start_limit(bench, 80);
  bench.rate_prescale(0xFFFF);
  for (Port port : {Port::Doorbell, Port::Remote}) {
    Ringer ringer(bench, port);
    bench.limit_set(port, 7, 0x0120, 0xFFF0, true, 0, 8);
    for (uint16_t device = 0x120; device <= 0x12F; ++device) ringer.ring_any(device);
    ringer.settle();
    bench.check(ringer.passed() == 8 && ringer.throttled() == 8,
                "%s port: the range had %u passes and %u throttles, expected 8 and 8",
                name_of(port), ringer.passed(), ringer.throttled());
    const size_t from = ringer.sent.size();
    for (uint16_t device : {0x0110, 0x0130, 0x8120}) ringer.ring_any(device);
    ringer.settle();
    bench.check(ringer.passed(from) == 3, "%s port: devices outside the range throttled",
                name_of(port));
    ringer.read_registers({7});
    clear_limiters(bench, port);
  }
}

// an enabled limiter with mask 0 in place 31 shares one bucket among the
// devices that no other limiter lists
BC_TEST(limit_shared_last, 1000000) {
  start_limit(bench, 80);
  bench.rate_prescale(0xFFFF);
  for (Port port : {Port::Doorbell, Port::Remote}) {
    Ringer ringer(bench, port);
    bench.limit_set(port, 0, 0x0001, 0xFFFF, true, 0, 100);
    bench.limit_set(port, 1, 0x0002, 0xFFFF, true, 0, 100);
    bench.limit_set(port, 31, 0, 0, true, 0, 3);
    unsigned listed = 0;
    for (int n = 0; n < 30; ++n) {
      const bool others = n % 3 == 0;
      const uint16_t device = others ? uint16_t(0x1000 + bench.rng() % 0x1000) : uint16_t(1 + n % 2);
      listed += !others;
      ringer.ring_any(device);
    }
    ringer.settle();
    bench.check(ringer.throttled() == 10 - 3 && ringer.passed() == listed + 3,
                "%s port: %u passes and %u throttles, expected 3 of the 10 unlisted to pass",
                name_of(port), ringer.passed(), ringer.throttled());
    bench.step(COUNTER_DELAY);
    const uint32_t bits = bench.throttled(port);
    bench.check(bits == (1u << 31), "%s port: THROTTLED 0x%08x, expected bit 31 only",
                name_of(port), bits);
    ringer.read_registers({0, 1, 31});
    clear_limiters(bench, port);
  }
}

// burst 0 throttles every doorbell it limits, which shows in the registers and o_err_irq
BC_TEST(limit_burst_zero, 1000000) {
  start_limit(bench, 70);
  bench.rate_prescale(0);
  bench.apb_write(BC_CFG_ERR_CTRL, BC_ERR_CTRL_THROTTLE_IRQ);
  for (Port port : {Port::Doorbell, Port::Remote}) {
    Ringer ringer(bench, port);
    const size_t before = bench.limit_outcomes(port).size();
    bench.limit_set(port, 9, 0x0BAD, 0xFFFF, true, 200, 0);
    bench.step(4);
    bench.check(!bench.top->o_err_irq, "%s port: o_err_irq high before any throttle",
                name_of(port));
    for (int n = 0; n < 20; ++n) {
      ringer.ring_any(0x0BAD);
      if (n % 4 == 0) ringer.ring_any(0x0BAC);
    }
    // erroneous and dropped doorbells of the device are not limited
    ringer.ring(3, 0, 0x0BAD);
    ringer.ring(3, NUM_IDS, 0x0BAD);
    ringer.settle();
    bench.check(ringer.throttled() == 20 && ringer.passed() == 7,
                "%s port: %u throttled and %u passed, expected 20 and 7", name_of(port),
                ringer.throttled(), ringer.passed());
    const size_t judged = bench.limit_outcomes(port).size() - before;
    bench.check(judged == 25, "%s port: %zu doorbells judged, 25 would set", name_of(port), judged);
    bench.step(COUNTER_DELAY);
    bench.check(bench.top->o_err_irq, "%s port: o_err_irq low after throttles with THROTTLE_IRQ",
                name_of(port));
    ringer.read_registers({9});

    // a closed file refuses the remote doorbell, and REMOTE_BUSY never counts a throttle
    if (port == Port::Remote) {
      const unsigned file = fold(3);
      const uint16_t reg = uint16_t(BC_CFG_REMOTE_EN(BC_REMOTE_EN_REG(file)));
      for (int n = 0; n < 6; ++n) ringer.ring(file, 5 + n, 0x0BAD);
      bench.apb_write(reg, bench.apb_read(reg) & ~BC_REMOTE_EN_BIT(file));
      for (int n = 0; n < 6; ++n) bench.apb_read(BC_CFG_STATUS);
      ringer.settle();
      bench.apb_read(BC_CFG_STATUS);
      bench.apb_write(reg, bench.apb_read(reg) | BC_REMOTE_EN_BIT(file));
      ringer.read_registers({9});
    }

    // THROTTLED clears by its own bit only, and o_err_irq follows it
    bench.clear_throttled(port, ~(1u << 9));
    bench.step(COUNTER_DELAY);
    bench.check(bench.throttled(port) == (1u << 9), "%s port: THROTTLED bit 9 cleared by others",
                name_of(port));
    bench.clear_throttled(port, 1u << 9);
    bench.clear_throttle_count(port);
    bench.step(COUNTER_DELAY);
    bench.check(!bench.top->o_err_irq, "%s port: o_err_irq high after THROTTLED cleared",
                name_of(port));
    ringer.read_registers({9});
    clear_limiters(bench, port);
  }
  bench.apb_write(BC_CFG_ERR_CTRL, 0);
}

// rate 0 never refills: the burst is all a device gets
BC_TEST(limit_rate_zero, 1000000) {
  start_limit(bench, 60);
  bench.rate_prescale(0);
  for (Port port : {Port::Doorbell, Port::Remote}) {
    Ringer ringer(bench, port);
    bench.limit_set(port, 4, 0x0777, 0xFFFF, true, 0, 5);
    for (int n = 0; n < 30; ++n) {
      ringer.ring_any(0x0777);
      if (n % 6 == 5) {
        bench.limit_tokens(port, 4);
        bench.step(40);
      }
    }
    ringer.settle();
    bench.check(ringer.passed() == 5 && ringer.throttled() == 25,
                "%s port: %u passed and %u throttled, expected 5 and 25", name_of(port),
                ringer.passed(), ringer.throttled());
    const uint32_t tokens = bench.limit_tokens(port, 4);
    bench.check(tokens == 0, "%s port: LIMIT_TOKENS %u with rate 0", name_of(port), tokens);
    ringer.read_registers({4});

    // a configuration write fills the bucket again
    bench.limit_cfg(port, 4, true, 0, 2);
    const size_t from = ringer.sent.size();
    for (int n = 0; n < 4; ++n) ringer.ring_any(0x0777);
    ringer.settle();
    bench.check(ringer.passed(from) == 2, "%s port: %u of 4 passed after the refill to 2",
                name_of(port), ringer.passed(from));
    clear_limiters(bench, port);
  }
}

// a device that matches no enabled limiter is never throttled
BC_TEST(limit_no_match, 1000000) {
  start_limit(bench, 70);
  bench.rate_prescale(3);
  for (Port port : {Port::Doorbell, Port::Remote}) {
    Ringer ringer(bench, port);
    for (unsigned limiter = 0; limiter < BC_NUM_LIMITERS; ++limiter)
      bench.limit_set(port, limiter, uint16_t(0x4000 + limiter), 0xFFFF, true, 0, 0);
    // a disabled limiter with mask 0 would match every device
    bench.limit_match(port, 20, 0, 0);
    bench.limit_cfg(port, 20, false, 0, 0);
    for (int n = 0; n < 60; ++n) ringer.ring_any(uint16_t(0x1234 + n % 3));
    ringer.ring_any(0x4001);
    ringer.settle();
    bench.check(ringer.throttled() == 1 && ringer.sent.back()->resp == RESP_SLVERR,
                "%s port: %u throttled, expected only the listed device", name_of(port),
                ringer.throttled());
    ringer.read_registers({1, 20});
    clear_limiters(bench, port);
  }
}

// reset disables every limiter, empties its bucket and clears its registers
BC_TEST(limit_reset, 1000000) {
  start_limit(bench, 70);
  bench.rate_prescale(9);
  for (Port port : {Port::Doorbell, Port::Remote}) {
    bench.limit_set(port, 3, 0x0033, 0xFFFF, true, 1, 2);
    bench.limit_set(port, 31, 0, 0, true, 0, 0);
  }
  bench.apb_write(BC_CFG_ERR_CTRL, BC_ERR_CTRL_THROTTLE_IRQ | BC_ERR_CTRL_UE_IRQ);
  Ringer local(bench, Port::Doorbell);
  Ringer remote(bench, Port::Remote);
  for (int n = 0; n < 40; ++n) {
    local.ring_any(n % 2 ? 0x0033 : 0x0034);
    remote.ring_any(n % 2 ? 0x0033 : 0x0034);
  }
  bench.step(30);
  bench.reset(4);
  bench.wait_init();
  for (Port port : {Port::Doorbell, Port::Remote}) {
    for (unsigned limiter : {0u, 3u, 31u}) {
      bench.check(bench.apb_read(uint16_t(BC_LIMIT_MATCH(bench.limit_addr(port, 0), limiter))) == 0 &&
                      bench.apb_read(uint16_t(BC_LIMIT_CFG(bench.limit_addr(port, 0), limiter))) == 0 &&
                      bench.limit_tokens(port, limiter) == 0,
                  "%s port: limiter %u not at its reset value", name_of(port), limiter);
    }
    bench.check(bench.throttled(port) == 0 && bench.throttle_count(port) == 0,
                "%s port: THROTTLED or THROTTLE_COUNT kept over reset", name_of(port));
  }
  bench.check(bench.apb_read(BC_CFG_RATE_PRESCALE) == 0, "RATE_PRESCALE kept over reset");
  remote_open_all(bench);
  Ringer after(bench, Port::Doorbell);
  Ringer after_remote(bench, Port::Remote);
  for (int n = 0; n < 10; ++n) {
    after.ring_any(0x0033);
    after_remote.ring_any(0x0034);
  }
  after.settle();
  bench.check(after.passed() == 10 && after_remote.passed() == 10,
              "doorbells throttled after reset: %u and %u of 10 passed", after.passed(),
              after_remote.passed());
}

}  // namespace bc
