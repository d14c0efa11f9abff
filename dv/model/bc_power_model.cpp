#include "bc_power_model.h"

#include <cstdarg>
#include <cstdio>

namespace bc {

const char* qstate_name(QState state) {
  switch (state) {
    case QState::Running:
      return "running";
    case QState::Request:
      return "request";
    case QState::Quiescent:
      return "quiescent";
    case QState::Exit:
      return "exit";
    case QState::Denied:
      return "denied";
    case QState::DenyEnd:
      return "end of denial";
  }
  return "?";
}

PowerChecker::PowerChecker(unsigned num_cores) : num_cores_(num_cores) { reset(); }

void PowerChecker::reset() {
  seen_ = false;
  history_.clear();
  sleep_seen_ = false;
  prev_awake_.clear();
  state_ = QState::Running;
  ack_since_rise_.assign(num_cores_, false);
  condition_run_.assign(num_cores_, 0);
  ack_run_.assign(num_cores_, 0);
  late_run_.assign(num_cores_, 0);
}

void PowerChecker::check(bool condition, const char* format, ...) {
  ++checks_;
  if (condition) return;
  char text[256];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  errors_.push_back(text);
}

const PowerSample* PowerChecker::back(size_t cycles) const {
  return cycles <= history_.size() ? &history_[history_.size() - cycles] : nullptr;
}

// The view in the cycle that is the given number back from the current one.
// Both stages hold their values while the clock is stopped, and only running
// cycles enter the history, so the same count serves a stopped cycle.
bool PowerChecker::awake_view(size_t cycles, unsigned core, bool missing) const {
  const PowerSample* old = back(cycles + power::VIEW_LAG);
  return old ? bool(old->awake[core]) : missing;
}

bool PowerChecker::ack_view(size_t cycles, unsigned core, bool missing) const {
  const PowerSample* old = back(cycles + power::VIEW_LAG);
  return old ? bool(old->wake_ack[core]) : missing;
}

void PowerChecker::cycle(const PowerSample& sample) {
  if (!sample.rst_n) {
    reset();
    return;
  }

  // o_qactive must follow the conditions that the ports show, also with the clock stopped;
  // a line of a core whose input or view is low counts
  bool sleeping_line = false;
  bool wake_open = false;
  for (unsigned core = 0; core < num_cores_ && core < sample.line.size(); ++core) {
    sleeping_line |= sample.line[core] && (!sample.awake[core] || !awake_view(0, core, true));
    wake_open |= sample.wake_req[core];
  }
  if (sample.any_valid || sample.wired_changed || sleeping_line || wake_open)
    check(sample.qactive,
          "cycle %llu: o_qactive low with%s%s%s%s",
          (unsigned long long)sample.cycle, sample.any_valid ? " a valid input or PSEL high" : "",
          sample.wired_changed ? " a wired input changed" : "",
          sleeping_line ? " a line asserted on a sleeping core" : "",
          wake_open ? " a wake request open" : "");

  if (sample.wired_changed) {
    wired_change_ = sample.cycle;
    wired_seen_ = true;
  }
  for (unsigned core = 0; core < num_cores_ && core < prev_awake_.size(); ++core)
    if (sample.line[core] && !sample.awake[core] && prev_awake_[core]) {
      sleep_fall_ = sample.cycle;
      sleep_seen_ = true;
    }
  prev_awake_ = sample.awake;

  // the clock controller may stop the clock only while i_qreqn and o_qacceptn are both low
  if (!sample.clock_running) {
    check(!sample.qreqn && !sample.qacceptn,
          "cycle %llu: clock stopped with i_qreqn %d and o_qacceptn %d (Q-Channel state %s)",
          (unsigned long long)sample.cycle, sample.qreqn, sample.qacceptn, qstate_name(state_));
    return;
  }

  if (seen_) {
    check_wake(sample);
    check_qchannel(sample);
  }
  seen_ = true;
  history_.push_back(sample);
  if (history_.size() > 4 + power::VIEW_LAG) history_.erase(history_.begin());
}

void PowerChecker::check_wake(const PowerSample& sample) {
  const PowerSample& last = history_.back();
  const unsigned long long at = (unsigned long long)sample.cycle;
  for (unsigned core = 0; core < num_cores_; ++core) {
    bool request = sample.wake_req[core];
    bool before = last.wake_req[core];

    // a request rises only after its condition and stays until acknowledged; the
    // acknowledge view of a cycle not seen since reset counts as high
    if (request && !before) {
      bool cause = false;
      for (size_t cycles = 1; cycles <= 4 && cycles <= history_.size(); ++cycles)
        cause |= back(cycles)->line[core] && !awake_view(cycles, core, false) &&
                 !ack_view(cycles, core, true);
      check(cause, "cycle %llu: o_wake_req[%u] rose without an asserted line on a sleeping core",
            at, core);
      ++wake_requests_;
      ack_since_rise_[core] = false;

      // An acknowledge sampled at the rising edge or the edge before is not yet in the view.
      // Only a late acknowledge after reset can do this, and the request takes it as its own.
      bool late = last.wake_ack[core];
      if (const PowerSample* earlier = back(2)) late |= earlier->wake_ack[core];
      late_run_[core] = late ? 1 : 0;
    } else if (request && late_run_[core] != 0) {
      ++late_run_[core];
    }
    if (!request && before)
      check(ack_since_rise_[core], "cycle %llu: o_wake_req[%u] fell before i_wake_ack was high",
            at, core);
    if (!request) late_run_[core] = 0;
    check(late_run_[core] <= power::LATE_ACK_REQUEST,
          "cycle %llu: o_wake_req[%u] high %u cycles after rising against a late i_wake_ack", at,
          core, late_run_[core]);

    // the condition held for the allowed cycles and more
    check(condition_run_[core] <= power::WAKE_RISE || request,
          "cycle %llu: o_wake_req[%u] still low %u cycles after its condition", at, core,
          condition_run_[core]);
    check(ack_run_[core] <= power::WAKE_FALL || !request,
          "cycle %llu: o_wake_req[%u] high %u cycles into i_wake_ack", at, core, ack_run_[core]);

    const bool ack = ack_view(0, core, true);
    bool condition = sample.line[core] && !awake_view(0, core, false) && !ack;
    condition_run_[core] = condition ? condition_run_[core] + 1 : 0;
    ack_run_[core] = ack ? ack_run_[core] + 1 : 0;
    if (request && ack) ack_since_rise_[core] = true;
  }
}

void PowerChecker::check_qchannel(const PowerSample& sample) {
  const PowerSample& last = history_.back();
  const unsigned long long at = (unsigned long long)sample.cycle;
  const uint64_t edge = sample.cycle;

  switch (state_) {
    case QState::Running:
      check(sample.qacceptn && !sample.qdeny,
            "cycle %llu: o_qacceptn %d o_qdeny %d with no request", at, sample.qacceptn,
            sample.qdeny);
      if (!sample.qreqn) {
        state_ = QState::Request;
        request_edge_ = edge;
        ++requests_;
      }
      break;

    case QState::Request:
      // the view of i_qreqn falls at edge Q + 2, so no answer shows before the cycle after it
      if (!sample.qacceptn || sample.qdeny)
        check(edge - request_edge_ > power::VIEW_LAG,
              "cycle %llu: request sampled in cycle %llu answered before its view fell", at,
              (unsigned long long)request_edge_);
      if (!sample.qacceptn) {
        check(!sample.qdeny, "cycle %llu: o_qacceptn low and o_qdeny high together", at);
        check(!last.transactions_open, "cycle %llu: quiescence accepted with a transaction open",
              at);

        // the acceptance changed at the closing edge of the last cycle, from the views there
        bool wake = false;
        bool sleeping = false;
        for (unsigned core = 0; core < num_cores_; ++core) {
          wake |= last.wake_req[core] || ack_view(1, core, true);
          sleeping |= last.line[core] && !awake_view(1, core, false);
        }
        check(!wake, "cycle %llu: quiescence accepted with a wake handshake open", at);
        check(!sleeping, "cycle %llu: quiescence accepted with a line of a core whose awake view is low",
              at);

        // a wired change or a core falling asleep in the last cycles may be seen only after
        // the acceptance
        bool quiet = wired_seen_ && sample.cycle - wired_change_ <= power::Q_WIRED_WINDOW;
        quiet |= sleep_seen_ && sample.cycle - sleep_fall_ <= power::Q_WIRED_WINDOW;
        for (size_t cycles = 1; cycles <= 2 && cycles <= history_.size(); ++cycles)
          quiet |= !back(cycles)->qactive;
        check(quiet, "cycle %llu: quiescence accepted while o_qactive was high", at);
        check(!sample.any_ready, "cycle %llu: a ready output high when quiescence is accepted",
              at);
        state_ = QState::Quiescent;
        ++accepted_;

        // a controller may raise i_qreqn in the first cycle that shows the answer
        if (sample.qreqn) {
          state_ = QState::Exit;
          exit_edge_ = edge;
        }
      } else if (sample.qdeny) {
        check(!expect_accept, "cycle %llu: quiescence denied in an idle system", at);
        state_ = QState::Denied;
        ++denied_;
        if (sample.qreqn) {
          state_ = QState::DenyEnd;
          deny_end_edge_ = edge;
        }
      } else {
        // transfers may still be accepted at edges Q + 1 and Q + 2
        if (edge - request_edge_ > power::VIEW_LAG)
          check(!sample.any_ready, "cycle %llu: a ready output high while a request waits", at);
        check(edge - request_edge_ <= power::Q_ANSWER,
              "cycle %llu: request sampled in cycle %llu not answered", at,
              (unsigned long long)request_edge_);
        if (edge - request_edge_ > power::Q_ANSWER) state_ = QState::Denied;
      }
      break;

    case QState::Quiescent:
      check(!sample.qacceptn && !sample.qdeny,
            "cycle %llu: o_qacceptn %d o_qdeny %d while quiescent", at, sample.qacceptn,
            sample.qdeny);
      check(!sample.any_ready, "cycle %llu: a ready output high while quiescent", at);
      if (sample.qreqn) {
        state_ = QState::Exit;
        exit_edge_ = edge;
      }
      break;

    case QState::Exit:
      if (sample.qacceptn) {
        check(edge - exit_edge_ > power::VIEW_LAG,
              "cycle %llu: o_qacceptn rose before the view of i_qreqn, sampled high in cycle %llu",
              at, (unsigned long long)exit_edge_);
        state_ = QState::Running;
        break;
      }
      check(!sample.any_ready, "cycle %llu: a ready output high before o_qacceptn rose", at);
      check(edge - exit_edge_ <= power::Q_EXIT,
            "cycle %llu: o_qacceptn still low after i_qreqn rose in cycle %llu", at,
            (unsigned long long)exit_edge_);
      if (edge - exit_edge_ > power::Q_EXIT) state_ = QState::Running;
      break;

    case QState::Denied:
      check(sample.qdeny && sample.qacceptn,
            "cycle %llu: o_qdeny %d o_qacceptn %d before i_qreqn rose", at, sample.qdeny,
            sample.qacceptn);
      if (sample.qreqn) {
        state_ = QState::DenyEnd;
        deny_end_edge_ = edge;
      }
      break;

    case QState::DenyEnd:
      if (!sample.qdeny) {
        check(edge - deny_end_edge_ > power::VIEW_LAG,
              "cycle %llu: o_qdeny fell before the view of i_qreqn, sampled high in cycle %llu",
              at, (unsigned long long)deny_end_edge_);
        state_ = QState::Running;
        if (!sample.qreqn) {
          state_ = QState::Request;
          request_edge_ = edge;
          ++requests_;
        }
        break;
      }
      check(edge - deny_end_edge_ <= power::Q_DENY_FALL,
            "cycle %llu: o_qdeny still high after i_qreqn rose in cycle %llu", at,
            (unsigned long long)deny_end_edge_);
      if (edge - deny_end_edge_ > power::Q_DENY_FALL) state_ = QState::Running;
      break;
  }
}

}  // namespace bc
