#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <type_traits>
#include <vector>

#include "apb_master.h"
#include "axi_master.h"
#include "bc_power_model.h"
#include "design_size.h"
#include "scoreboard.h"
#include "top.h"

namespace bc {

class Bench;

// A port of up to 64 bits is an integer in the model of the design, and a
// wider one is an array of 32-bit words.
template <typename Signal>
bool pin(const Signal &signal, unsigned bit) {
  if constexpr (std::is_integral_v<Signal>)
    return (uint64_t(signal) >> bit) & 1;
  else
    return (signal[bit / 32] >> (bit % 32)) & 1;
}

template <typename Signal>
void set_pin(Signal &signal, unsigned bit, bool value) {
  if constexpr (std::is_integral_v<Signal>) {
    const Signal mask = Signal(Signal(1) << bit);
    signal = value ? Signal(signal | mask) : Signal(signal & ~mask);
  } else {
    const uint32_t mask = 1u << (bit % 32);
    signal[bit / 32] = value ? signal[bit / 32] | mask : signal[bit / 32] & ~mask;
  }
}

template <typename Signal>
void set_pins(Signal &signal, unsigned width, bool value) {
  for (unsigned bit = 0; bit < width; ++bit) set_pin(signal, bit, value);
}

template <typename Signal>
bool any_pin(const Signal &signal, unsigned width) {
  for (unsigned bit = 0; bit < width; ++bit)
    if (pin(signal, bit)) return true;
  return false;
}

class Agent {
 public:
  virtual ~Agent() = default;
  virtual void drive(uint64_t cycle) {}
  virtual void sample(uint64_t cycle) {}
  virtual void reset() {}
};

struct Hang : std::runtime_error {
  using std::runtime_error::runtime_error;
};

class Bench : public AxiObserver, public ApbObserver {
 public:
  Bench(Top *top, uint64_t seed, uint64_t cycle_limit);
  ~Bench() override;

  // clock
  void step(unsigned cycles = 1);
  void reset(unsigned cycles = 4);
  uint64_t init_done_cycle() const { return init_done_cycle_; }
  uint64_t wait_init(uint64_t limit = 2000);
  void run_until(const std::function<bool()> &done, uint64_t limit, const std::string &what);
  void drain(uint64_t limit = 20000);

  // configuration port
  uint32_t apb_read(uint16_t addr, bool *slverr = nullptr);
  bool apb_write(uint16_t addr, uint32_t data);
  ApbPtr apb_post(bool write, uint16_t addr, uint32_t data = 0);

  // doorbell port, device is the ID driven on awuser
  TxnPtr doorbell(unsigned file, uint32_t identity, uint64_t not_before = 0,
                  uint16_t device = 0);
  TxnPtr db_write(uint32_t addr, const std::vector<uint64_t> &data,
                  const std::vector<uint8_t> &strb, uint8_t len, uint8_t size, uint8_t burst,
                  uint16_t device = 0);
  TxnPtr db_read(uint32_t addr, uint8_t len, uint8_t size = 2, uint8_t burst = BURST_INCR);

  // remote doorbell port
  TxnPtr remote_doorbell(unsigned file, uint32_t identity, uint64_t not_before = 0,
                         uint16_t device = 0);
  TxnPtr rd_write(uint32_t addr, const std::vector<uint64_t> &data,
                  const std::vector<uint8_t> &strb, uint8_t len, uint8_t size, uint8_t burst,
                  uint16_t device = 0);
  TxnPtr rd_read(uint32_t addr, uint8_t len, uint8_t size = 2, uint8_t burst = BURST_INCR);

  // Rate limiters, port Port::Doorbell or Port::Remote.
  //   limit_set(port, limiter, value, mask, enable, rate, burst)
  //       writes LIMIT_MATCH, then LIMIT_CFG, which fills the bucket to burst
  //   limit_match(port, limiter, value, mask), limit_cfg(port, limiter, enable, rate, burst)
  //   limit_tokens(port, limiter)             LIMIT_TOKENS
  //   throttled(port), clear_throttled(port, bits)
  //   throttle_count(port), clear_throttle_count(port)
  //   rate_prescale(prescale)                 RATE_PRESCALE, a tick every prescale + 1 cycles
  //   limit_addr(port, offset)                address of a register of the port's window
  // The writes return false on PSLVERR. After traffic has been answered, and
  // for the remote port 8 cycles more, when the scoreboard judges it:
  //   limit_tally(port, limiter)              passes, throttles and ambiguous doorbells
  //   limit_outcomes(port)                    every doorbell that would set, in address order
  //   limit_outcome(port, txn)                the outcome of one answered doorbell, or null
  bool limit_set(Port port, unsigned limiter, uint16_t value, uint16_t mask, bool enable,
                 unsigned rate, unsigned burst);
  bool limit_match(Port port, unsigned limiter, uint16_t value, uint16_t mask);
  bool limit_cfg(Port port, unsigned limiter, bool enable, unsigned rate, unsigned burst);
  uint32_t limit_tokens(Port port, unsigned limiter);
  uint32_t throttled(Port port);
  bool clear_throttled(Port port, uint32_t bits);
  uint32_t throttle_count(Port port);
  bool clear_throttle_count(Port port);
  bool rate_prescale(uint16_t prescale);
  static uint16_t limit_addr(Port port, uint32_t offset);
  LimiterTally limit_tally(Port port, unsigned limiter) const;
  const std::vector<DoorbellOutcome> &limit_outcomes(Port port) const;
  const DoorbellOutcome *limit_outcome(Port port, const TxnPtr &txn) const;

  // register port
  TxnPtr rg_read(unsigned slot, uint32_t offset, uint8_t len = 0, uint8_t size = 2,
                 uint8_t burst = BURST_INCR, uint64_t not_before = 0);
  TxnPtr rg_write(unsigned slot, uint32_t offset, const std::vector<uint64_t> &data,
                  uint8_t size = 2, uint8_t burst = BURST_INCR, uint64_t not_before = 0,
                  const std::vector<uint8_t> &strb = {});
  TxnPtr rg_write32(unsigned slot, uint32_t offset, uint32_t value, uint64_t not_before = 0);
  void wait(const TxnPtr &txn, uint64_t limit = 5000);
  void wait(const ApbPtr &txn, uint64_t limit = 5000);
  uint64_t rg_read_now(unsigned slot, uint32_t offset);
  void rg_write_now(unsigned slot, uint32_t offset, uint64_t value);
  void set_backpressure(int ready_pct);

  // lines
  bool irq(unsigned slot) const;
  bool core_line(unsigned core) const;
  bool wake_req(unsigned core) const;
  // ready and valid outputs, lines, wake requests, o_err_irq, o_qdeny and o_qacceptn at the
  // values that reset gives them
  bool outputs_at_reset() const;
  bool wired(unsigned source) const;
  void set_wired(unsigned source, bool value);

  // checks
  void check(bool condition, const char *format, ...);
  void note(const char *format, ...);
  void measure(const std::string &name, double value, double limit, bool at_most);
  int finish();
  bool failed() const { return failures_ > 0; }

  Top *top;
  std::mt19937_64 rng;
  // the remote port draws from a stream of its own, so that adding it leaves
  // the handshake timing of the other ports under a given seed unchanged
  std::mt19937_64 remote_rng;
  uint64_t cycle = 0;
  AxiMaster db;
  AxiMaster rd;
  AxiMaster rg;
  ApbMaster apb;
  Scoreboard sb;
  std::vector<Agent *> agents;
  bool trace = false;

  // a stopped clock still drives the inputs and settles the outputs each step;
  // with scoring off the test checks its traffic on its own
  bool clock_stopped = false;
  bool scoring = true;
  uint64_t stopped_cycles = 0;
  PowerChecker power;
  // wired inputs whose changes must raise o_qactive, those of enabled sources
  std::vector<uint32_t> wired_watch;

  std::map<uint64_t, std::vector<uint64_t>> db_okay_by_file;
  std::map<uint64_t, std::vector<uint64_t>> rd_okay_by_file;

  // per-cycle hooks run after sampling, for test-local monitors
  std::vector<std::function<void(uint64_t)>> monitors;

  // An input change placed inside the next cycle, in eighths of the period
  // after the rising edge that opens it (1 to 7). The design settles after
  // each one, also with the clock stopped, and the next rising edge samples
  // it. after_change runs after each of these settles.
  void within_cycle(unsigned eighth, std::function<void()> change);
  std::function<void(unsigned eighth)> after_change;

 private:
  void axi_addr(int port, AxiTxn &txn, uint64_t cycle) override;
  void axi_wbeat(int port, AxiTxn &txn, unsigned beat, uint64_t cycle) override;
  void axi_bresp(int port, AxiTxn &txn, uint64_t cycle) override;
  void axi_rbeat(int port, AxiTxn &txn, unsigned beat, uint64_t cycle) override;
  void apb_done(ApbTxn &txn, uint64_t cycle) override;
  void check_reset_outputs();
  void stopped_step();
  void check_power(bool running);
  void changes_until(unsigned eighth);
  bool q_channel_stall();

  std::multimap<unsigned, std::function<void()>> changes_;

  uint64_t cycle_limit_;
  bool reset_low_ = false;
  unsigned reset_cycles_seen_ = 0;
  uint64_t reset_release_cycle_ = 0;
  uint64_t init_done_cycle_ = 0;
  static constexpr uint64_t NO_REQUEST = UINT64_MAX;
  static constexpr uint64_t Q_STALL_START = 3;
  uint64_t q_request_cycle_ = NO_REQUEST;
  bool q_accepted_ = false;
  std::vector<bool> sampled_wired_;
  std::vector<uint32_t> irq_words_;
  int failures_ = 0;
  unsigned printed_ = 0;
};

// test registry
using TestBody = std::function<void(Bench &)>;
struct TestEntry {
  const char *name;
  uint64_t cycle_limit;
  TestBody body;
};
std::vector<TestEntry> &test_table();
struct TestRegistration {
  TestRegistration(const char *name, uint64_t cycle_limit, TestBody body) {
    test_table().push_back({name, cycle_limit, body});
  }
};
#define BC_TEST(name, limit)                                            \
  static void test_##name(::bc::Bench &bench);                         \
  static ::bc::TestRegistration registration_##name(#name, limit, test_##name); \
  static void test_##name(::bc::Bench &bench)

}  // namespace bc
