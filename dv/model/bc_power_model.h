#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace bc {

namespace power {
// i_qreqn, i_wake_ack and i_core_awake act through two synchronizer stages
constexpr unsigned VIEW_LAG = 2;
constexpr unsigned WAKE_RISE = 2;
constexpr unsigned WAKE_FALL = 2;
// a request that rises against an acknowledge not yet in its view
constexpr unsigned LATE_ACK_REQUEST = 2;
constexpr unsigned Q_ANSWER = 6;
constexpr unsigned Q_DENY_FALL = 4;
constexpr unsigned Q_EXIT = 4;
constexpr unsigned Q_WIRED_WINDOW = 4;
constexpr unsigned IDLE_CYCLES = 128;
}  // namespace power

// inputs as the closing clock edge samples them, outputs as shown during the cycle;
// the block acts on the view of a power input, its value VIEW_LAG edges earlier
struct PowerSample {
  uint64_t cycle = 0;
  bool rst_n = true;
  bool clock_running = true;
  bool qreqn = true;
  bool qacceptn = true;
  bool qdeny = false;
  bool qactive = false;
  bool any_valid = false;
  bool any_ready = false;
  bool any_transfer = false;
  bool transactions_open = false;
  bool wired_changed = false;
  std::vector<bool> line;
  std::vector<bool> wake_req;
  std::vector<bool> wake_ack;
  std::vector<bool> awake;
};

enum class QState : uint8_t { Running, Request, Quiescent, Exit, Denied, DenyEnd };

const char* qstate_name(QState state);

class PowerChecker {
 public:
  explicit PowerChecker(unsigned num_cores = 128);

  void reset();
  void cycle(const PowerSample& sample);

  // a test that knows the block is idle sets this to have a denial flagged
  bool expect_accept = false;

  QState state() const { return state_; }
  uint64_t requests() const { return requests_; }
  uint64_t accepted() const { return accepted_; }
  uint64_t denied() const { return denied_; }
  uint64_t wake_requests() const { return wake_requests_; }
  uint64_t checks() const { return checks_; }
  const std::vector<std::string>& errors() const { return errors_; }

 private:
  void check(bool condition, const char* format, ...);
  void check_wake(const PowerSample& sample);
  void check_qchannel(const PowerSample& sample);
  // the sample back cycles before the current one, or null before it was seen
  const PowerSample* back(size_t cycles) const;
  bool awake_view(size_t cycles, unsigned core, bool missing) const;
  bool ack_view(size_t cycles, unsigned core, bool missing) const;

  unsigned num_cores_;
  bool seen_ = false;
  std::vector<PowerSample> history_;
  QState state_ = QState::Running;
  uint64_t request_edge_ = 0;
  uint64_t exit_edge_ = 0;
  uint64_t deny_end_edge_ = 0;
  uint64_t wired_change_ = 0;
  bool wired_seen_ = false;
  uint64_t sleep_fall_ = 0;
  bool sleep_seen_ = false;
  std::vector<bool> prev_awake_;
  std::vector<bool> ack_since_rise_;
  std::vector<unsigned> condition_run_;
  std::vector<unsigned> ack_run_;
  std::vector<unsigned> late_run_;
  uint64_t requests_ = 0;
  uint64_t accepted_ = 0;
  uint64_t denied_ = 0;
  uint64_t wake_requests_ = 0;
  uint64_t checks_ = 0;
  std::vector<std::string> errors_;
};

}  // namespace bc
