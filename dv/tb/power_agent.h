#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "bench.h"

namespace bc {

class WakeController : public Agent {
 public:
  WakeController(Bench &bench, unsigned cores);
  void drive(uint64_t cycle) override;
  void reset() override;

  unsigned wake_latency = 20;
  unsigned release_latency = 1;
  // cores fall asleep at random, never one that is waking
  unsigned sleep_per_mille = 0;
  std::function<bool(unsigned)> may_sleep;

  void sleep(unsigned core);
  void wake(unsigned core);
  void set_all(bool awake);
  bool awake(unsigned core) const { return awake_.at(core); }
  bool acknowledging(unsigned core) const { return ack_.at(core); }
  bool requesting(unsigned core) const;

  // keeps the acknowledge of a core high until the given cycle, also through a reset
  void hold_ack(unsigned core, uint64_t until);
  // a request that a reset withdrew is still acknowledged after the reset, as a slow controller does
  bool late_ack_after_reset = false;
  // the late acknowledge of such a request, high from cycle at until the cycle until; one that
  // rises while a new request is high is kept until that request has fallen
  void acknowledge_late(unsigned core, uint64_t at, uint64_t until);

  std::vector<uint64_t> wakes;
  uint64_t acknowledged = 0;

 private:
  void pins();

  Bench &bench_;
  unsigned cores_;
  std::vector<bool> awake_;
  std::vector<bool> ack_;
  std::vector<uint64_t> requested_at_;
  std::vector<uint64_t> release_at_;
  std::vector<uint64_t> held_until_;
  std::vector<uint64_t> late_at_;
  std::vector<bool> late_met_request_;
};

class QChannelController : public Agent {
 public:
  enum class State { Idle, Request, Quiescent, Restart, Exit, Denied };

  explicit QChannelController(Bench &bench) : bench_(bench) {}
  void drive(uint64_t cycle) override;
  void reset() override;

  void request() { want_ = true; }
  bool busy() const { return state_ != State::Idle || want_; }
  State state() const { return state_; }

  bool stop_clock = true;
  // quiescent cycles before the controller ends the quiescence by itself, 0 for never
  unsigned hold_cycles = 0;
  unsigned deny_hold = 2;

  uint64_t requests = 0;
  uint64_t accepted = 0;
  uint64_t denied = 0;
  uint64_t restarts_by_qactive = 0;
  uint64_t stopped_cycles = 0;
  uint64_t request_cycle = 0;
  uint64_t accept_cycle = 0;
  uint64_t deny_cycle = 0;
  uint64_t exit_cycle = 0;

 private:
  Bench &bench_;
  State state_ = State::Idle;
  bool want_ = false;
  bool qreqn_ = true;
  uint64_t since_ = 0;
};

}  // namespace bc
