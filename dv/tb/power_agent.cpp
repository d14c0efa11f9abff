#include "power_agent.h"

#include <algorithm>

namespace bc {

WakeController::WakeController(Bench &bench, unsigned cores) : bench_(bench), cores_(cores) {
  held_until_.assign(cores_, 0);
  late_at_.assign(cores_, 0);
  late_met_request_.assign(cores_, false);
  requested_at_.assign(cores_, 0);
  ack_.assign(cores_, false);
  reset();
}

void WakeController::reset() {
  for (unsigned core = 0; core < cores_; ++core) {
    if (!late_ack_after_reset || requested_at_[core] == 0 || ack_[core]) continue;
    late_at_[core] = std::max(bench_.cycle + 2, requested_at_[core] + wake_latency);
    held_until_[core] = late_at_[core] + 6;
  }
  awake_.assign(cores_, true);
  ack_.assign(cores_, false);
  requested_at_.assign(cores_, 0);
  release_at_.assign(cores_, 0);
  late_met_request_.assign(cores_, false);
  wakes.assign(cores_, 0);
  for (unsigned core = 0; core < cores_; ++core)
    ack_[core] = held_until_[core] > bench_.cycle && late_at_[core] == 0;
  pins();
}

bool WakeController::requesting(unsigned core) const {
  return bench_.wake_req(core);
}

void WakeController::sleep(unsigned core) { awake_.at(core) = false; }

void WakeController::wake(unsigned core) { awake_.at(core) = true; }

void WakeController::set_all(bool awake) {
  awake_.assign(cores_, awake);
  pins();
}

void WakeController::hold_ack(unsigned core, uint64_t until) {
  held_until_.at(core) = until;
  late_at_.at(core) = 0;
  ack_.at(core) = true;
}

void WakeController::acknowledge_late(unsigned core, uint64_t at, uint64_t until) {
  late_at_.at(core) = std::max<uint64_t>(at, 1);
  held_until_.at(core) = std::max(until, at + 1);
  late_met_request_.at(core) = false;
}

void WakeController::pins() {
  auto *top = bench_.top;
  for (unsigned core = 0; core < cores_; ++core) {
    set_pin(top->i_wake_ack, core, ack_[core]);
    set_pin(top->i_core_awake, core, awake_[core]);
  }
}

void WakeController::drive(uint64_t cycle) {
  for (unsigned core = 0; core < cores_; ++core) {
    bool request = requesting(core);

    // an acknowledge left over from before a reset
    if (held_until_[core] != 0) {
      if (late_at_[core] != 0 && cycle >= late_at_[core] && !ack_[core]) {
        ack_[core] = true;
        late_met_request_[core] = request;
      }
      if (cycle < held_until_[core] || (late_met_request_[core] && request)) continue;
      held_until_[core] = 0;
      late_at_[core] = 0;
      late_met_request_[core] = false;
      ack_[core] = false;
    }

    if (request && !ack_[core]) {
      if (requested_at_[core] == 0) requested_at_[core] = cycle;
      if (cycle >= requested_at_[core] + wake_latency) {
        ack_[core] = true;
        awake_[core] = true;
        ++wakes[core];
        ++acknowledged;
      }
    }
    if (!request && ack_[core]) {
      if (release_at_[core] == 0) release_at_[core] = cycle + release_latency;
      if (cycle >= release_at_[core]) {
        ack_[core] = false;
        requested_at_[core] = 0;
        release_at_[core] = 0;
      }
    }

    if (sleep_per_mille > 0 && awake_[core] && !request && !ack_[core] &&
        (!may_sleep || may_sleep(core)) && bench_.rng() % 1000 < sleep_per_mille)
      awake_[core] = false;
  }
  pins();
}

void QChannelController::reset() {
  state_ = State::Idle;
  want_ = false;
  qreqn_ = true;
  bench_.clock_stopped = false;
  bench_.top->i_qreqn = 1;
}

void QChannelController::drive(uint64_t cycle) {
  auto *top = bench_.top;
  switch (state_) {
    case State::Idle:
      if (want_) {
        want_ = false;
        qreqn_ = false;
        state_ = State::Request;
        request_cycle = cycle;
        ++requests;
      }
      break;

    case State::Request:
      if (!top->o_qacceptn) {
        ++accepted;
        accept_cycle = cycle;
        since_ = cycle;
        state_ = State::Quiescent;
        if (stop_clock) bench_.clock_stopped = true;
      } else if (top->o_qdeny) {
        ++denied;
        deny_cycle = cycle;
        since_ = cycle;
        state_ = State::Denied;
      }
      break;

    case State::Quiescent: {
      bool active = top->o_qactive;
      bool expired = hold_cycles != 0 && cycle - since_ >= hold_cycles;
      if (bench_.clock_stopped) ++stopped_cycles;
      if (!active && !expired) break;
      if (active) ++restarts_by_qactive;
      if (bench_.clock_stopped) {
        bench_.clock_stopped = false;
        state_ = State::Restart;
      } else {
        qreqn_ = true;
        exit_cycle = cycle;
        state_ = State::Exit;
      }
      break;
    }

    case State::Restart:
      qreqn_ = true;
      exit_cycle = cycle;
      state_ = State::Exit;
      break;

    case State::Exit:
      if (top->o_qacceptn) state_ = State::Idle;
      break;

    case State::Denied:
      if (cycle - since_ >= deny_hold) qreqn_ = true;
      if (qreqn_ && !top->o_qdeny) state_ = State::Idle;
      break;
  }
  top->i_qreqn = qreqn_;
}

}  // namespace bc
