#include <algorithm>
#include <string>

#include "common.h"
#include "power_agent.h"

namespace bc {

namespace {

// lowers i_qreqn in the current cycle and returns the cycles from its sampling edge to the answer
unsigned quiescence_request(Bench &bench, bool &accepted) {
  auto *top = bench.top;
  top->i_qreqn = 0;
  const uint64_t sampled = bench.cycle;
  bench.step();
  for (unsigned n = 0; n < 20 && top->o_qacceptn && !top->o_qdeny; ++n) bench.step();
  accepted = !top->o_qacceptn;
  bench.check(accepted || top->o_qdeny, "cycle %llu: request sampled in cycle %llu not answered",
              (unsigned long long)bench.cycle, (unsigned long long)sampled);
  return unsigned(bench.cycle - 1 - sampled);
}

// raises i_qreqn and waits for the denial or the quiescence to end
void end_request(Bench &bench) {
  auto *top = bench.top;
  top->i_qreqn = 1;
  bench.step();
  for (unsigned n = 0; n < 20 && (!top->o_qacceptn || top->o_qdeny); ++n) bench.step();
  bench.check(top->o_qacceptn && !top->o_qdeny, "cycle %llu: o_qacceptn %d o_qdeny %d after the "
              "request ended", (unsigned long long)bench.cycle, top->o_qacceptn, top->o_qdeny);
}

}  // namespace

// a wake request that opens while the block is quiescent keeps o_qactive high until it has
// fallen, and a quiescence request made during an open handshake is denied
BC_TEST(wake_qactive_open, 400000) {
  WakeController wake(bench, NUM_CORES);
  bench.agents = {&wake};
  start(bench, 100);
  tight(bench);
  auto *top = bench.top;
  const unsigned core = 45 % NUM_CORES, slot = core * FILES_PER_CORE + 3;
  enable_slots(bench, {slot});
  auto request = [&] { return wake.requesting(core); };

  // quiescent with the clock running, the core sleeps for three cycles
  const unsigned latencies[] = {6, 15, 31, 64};
  unsigned open_cycles = 0, awake_open_cycles = 0, stopped_total = 0;
  for (unsigned round = 0; round < 4; ++round) {
    const uint32_t identity = 200 + round;
    bench.wait(bench.doorbell(slot, identity));
    bench.check(wait_line(bench, slot, true, 40), "round %u: line not asserted", round);
    bench.drain();
    bench.step(40);

    bool accepted = false;
    bench.power.expect_accept = true;
    quiescence_request(bench, accepted);
    bench.power.expect_accept = false;
    bench.check(accepted, "round %u: quiescence denied in a quiet system", round);
    bench.step(2 + round);

    wake.wake_latency = latencies[round];
    const uint64_t woken = wake.wakes[core];
    wake.sleep(core);
    bench.step(3);
    wake.wake(core);

    // while the request is open nothing may allow the clock to stop
    uint64_t rose = 0, fell = 0;
    for (unsigned n = 0; n < 400 && !fell; ++n) {
      const bool open = request();
      if (open && !rose) rose = bench.cycle;
      if (!open && rose) fell = bench.cycle;
      if (open) {
        ++open_cycles;
        awake_open_cycles += wake.awake(core);
        bench.check(top->o_qactive, "round %u, cycle %llu: o_qactive low with o_wake_req[%u] high",
                    round, (unsigned long long)bench.cycle, core);
      }
      bench.check(!top->o_qacceptn && !top->i_qreqn, "round %u, cycle %llu: quiescence ended",
                  round, (unsigned long long)bench.cycle);
      if (!fell) bench.step();
    }
    bench.check(rose != 0, "round %u: no wake request after three cycles asleep", round);
    bench.check(fell != 0, "round %u: wake request still open", round);

    // the clock controller stops the clock in the first cycle that the rules allow
    unsigned waited = 0;
    while (top->o_qactive && waited < 40) {
      bench.step();
      ++waited;
    }
    bench.check(!top->o_qactive, "round %u: o_qactive still high %u cycles after the request fell",
                round, waited);
    bench.check(!request(), "round %u: clock stopped with o_wake_req[%u] high", round, core);
    bench.clock_stopped = true;
    const unsigned stopped = 12 + unsigned(bench.rng() % 12);
    for (unsigned n = 0; n < stopped; ++n) {
      bench.step();
      bench.check(!top->o_qactive, "round %u, cycle %llu: o_qactive high with the clock stopped "
                  "after the handshake", round, (unsigned long long)bench.cycle);
    }
    bench.check(!wake.acknowledging(core), "round %u: acknowledge still high after the request "
                "fell", round);
    bench.clock_stopped = false;
    stopped_total += stopped;
    bench.step(1 + unsigned(bench.rng() % 3));
    end_request(bench);

    // the handshake is closed and the core stays awake without a second request
    bench.step(12);
    bench.check(!request(), "round %u: o_wake_req[%u] rose again for an awake core", round, core);
    bench.check(wake.wakes[core] == woken + 1, "round %u: core woken %llu times", round,
                (unsigned long long)(wake.wakes[core] - woken));
    const uint32_t result = claim_now(bench, slot);
    bench.check(result == claim_value(slot, identity), "round %u: claim 0x%08x", round, result);
    bench.check(wait_line(bench, slot, false, 40), "round %u: line still asserted", round);
  }
  bench.note("4 wake requests opened while quiescent: o_qactive high in all %u open cycles (%u of "
             "them with the core awake again), clock stopped for %u cycles once they had fallen",
             open_cycles, awake_open_cycles, stopped_total);

  // quiescence requests during an open handshake, back to back until one is accepted
  const uint32_t identity = 300;
  bench.wait(bench.doorbell(slot, identity));
  bench.check(wait_line(bench, slot, true, 40), "line not asserted");
  bench.drain();
  bench.step(20);
  wake.wake_latency = 70;
  wake.sleep(core);
  bench.run_until(request, 20, "no wake request for the sleeping core");

  uint64_t request_fell = 0, ack_fell = 0;
  bench.monitors.push_back([&](uint64_t cycle) {
    if (!request_fell && !request()) request_fell = cycle;
    if (request_fell && !ack_fell && !wake.acknowledging(core)) ack_fell = cycle;
  });
  unsigned denied = 0, answers_while_open = 0, worst = 0;
  bool accepted = false;
  std::string outcomes;
  for (unsigned attempt = 0; attempt < 40 && !accepted; ++attempt) {
    const uint64_t sampled = bench.cycle;
    const unsigned answer = quiescence_request(bench, accepted);
    worst = std::max(worst, answer);
    outcomes += accepted ? 'A' : 'D';
    // the request was still high at the answer
    if (!request_fell) {
      ++answers_while_open;
      bench.check(!accepted, "cycle %llu: quiescence accepted with o_wake_req[%u] high",
                  (unsigned long long)bench.cycle, core);
    }
    if (accepted) {
      bench.check(request_fell != 0 && request_fell < sampled,
                  "cycle %llu: quiescence accepted before the request fell",
                  (unsigned long long)bench.cycle);
      bench.step(4);
    } else {
      ++denied;
    }
    end_request(bench);
  }
  bench.monitors.pop_back();
  bench.check(accepted, "no quiescence accepted after the handshake closed");
  bench.check(answers_while_open >= 3, "only %u requests answered while the handshake was open",
              answers_while_open);
  bench.check(wake.awake(core) && !request(), "core not woken");
  const uint32_t result = claim_now(bench, slot);
  bench.check(result == claim_value(slot, identity), "claim 0x%08x", result);
  bench.measure("edges from i_qreqn low to the answer, handshake open", worst, power::Q_ANSWER,
                true);
  bench.note("requests during and after the handshake: %s (%u denied, %u answered with the "
             "request open); request fell at %llu, acknowledge at %llu",
             outcomes.c_str(), denied, answers_while_open, (unsigned long long)request_fell,
             (unsigned long long)ack_fell);
}

// a late acknowledge after reset placed from two cycles before to two cycles after the edge
// at which a new request of the same core rises
BC_TEST(wake_late_ack, 600000) {
  WakeController wake(bench, NUM_CORES);
  bench.agents = {&wake};
  start(bench, 100);
  tight(bench);
  const unsigned core = 93 % NUM_CORES, slot = core * FILES_PER_CORE + 2;
  auto request = [&] { return wake.requesting(core); };

  // a request that the coming reset withdraws; the power controller does not answer it in time
  auto open_request = [&](uint32_t identity) {
    wake.wake_latency = 1000000;
    enable_slots(bench, {slot});
    bench.wait(bench.doorbell(slot, identity));
    bench.check(wait_line(bench, slot, true, 40), "line not asserted");
    bench.step(4);
    const uint64_t asleep = bench.cycle;
    wake.sleep(core);
    bench.run_until(request, 20, "no wake request for the sleeping core");
    const unsigned cycles = unsigned(bench.cycle - asleep);
    bench.step(2 + unsigned(bench.rng() % 4));
    bench.check(request(), "wake request fell without an acknowledge");
    return cycles;
  };

  // the cycle in which the request shows, counted from the cycle in which the awake input falls
  const unsigned rise = open_request(10);
  bench.check(rise > 2, "o_wake_req rose %u cycles after i_core_awake fell", rise);

  std::string shapes;
  unsigned rounds = 0;
  for (unsigned pass = 0; pass < 2; ++pass) {
    for (int offset = -2; offset <= 2; ++offset) {
      bench.reset(3);
      bench.wait_init();
      const uint32_t identity = 20 + 10 * pass + unsigned(offset + 2);
      enable_slots(bench, {slot});
      bench.wait(bench.doorbell(slot, identity));
      bench.check(wait_line(bench, slot, true, 40), "offset %d: line not asserted", offset);
      bench.step(4);

      // the acknowledge is driven in the cycle before the calibrated rise, shifted by the offset
      const uint64_t asleep = bench.cycle;
      const uint64_t expected_rise = asleep + rise;
      const uint64_t ack_at = uint64_t(int64_t(expected_rise) - 1 + offset);
      const unsigned length = offset > 0 ? 1 : 1 + unsigned(bench.rng() % 6);
      wake.wake_latency = 25;
      wake.acknowledge_late(core, ack_at, ack_at + length);
      const uint64_t woken = wake.wakes[core];
      wake.sleep(core);

      std::vector<std::pair<uint64_t, uint64_t>> pulses;
      bool ack_with_request = false;
      bench.monitors.push_back([&](uint64_t cycle) {
        const bool high = request();
        if (high && (pulses.empty() || pulses.back().second != 0)) pulses.push_back({cycle, 0});
        if (!high && !pulses.empty() && pulses.back().second == 0) pulses.back().second = cycle;
        if (cycle == ack_at) ack_with_request = high;
      });
      uint64_t settled = 0;
      bench.run_until(
          [&] {
            const bool closed = wake.awake(core) && !request() && !wake.acknowledging(core);
            settled = closed ? settled + 1 : 0;
            return settled > 8;
          },
          600, "wake handshakes not closed after the late acknowledge");
      bench.monitors.pop_back();

      // the expected shape follows from the edge at which the acknowledge enters the view
      const unsigned expected_pulses = offset == -2 ? 1 : 2;
      bench.check(pulses.size() == expected_pulses, "offset %d: %zu wake requests, expected %u",
                  offset, pulses.size(), expected_pulses);
      if (!pulses.empty()) {
        const uint64_t first = pulses.front().first;
        const uint64_t high = pulses.front().second - first;
        if (offset == -2)
          bench.check(first > ack_at + length + 2, "offset %d: request at cycle %llu while the "
                      "acknowledge of cycles %llu to %llu was in view", offset,
                      (unsigned long long)first, (unsigned long long)ack_at,
                      (unsigned long long)(ack_at + length - 1));
        else
          bench.check(first == expected_rise, "offset %d: request rose at cycle %llu, expected %llu",
                      offset, (unsigned long long)first, (unsigned long long)expected_rise);
        if (offset == -1 || offset == 0)
          bench.check(high == unsigned(offset + 2), "offset %d: request high for %llu cycles "
                      "against the late acknowledge, expected %d", offset,
                      (unsigned long long)high, offset + 2);
        if (offset > 0)
          bench.check(ack_with_request, "offset %d: late acknowledge rose with the request low",
                      offset);
        shapes += " " + std::to_string(offset) + " (" + std::to_string(length) + "):";
        for (const auto &pulse : pulses)
          shapes += std::to_string(pulse.second - pulse.first) + "/";
        shapes.pop_back();
      }
      bench.check(wake.wakes[core] == woken + 1, "offset %d: core woken %llu times", offset,
                  (unsigned long long)(wake.wakes[core] - woken));

      // no wake lost: the identity is still there for the woken core
      const uint32_t result = claim_now(bench, slot);
      bench.check(result == claim_value(slot, identity), "offset %d: claim 0x%08x", offset, result);
      bench.check(wait_line(bench, slot, false, 40), "offset %d: line still asserted", offset);
      ++rounds;

      open_request(identity + 100);
    }
  }
  bench.note("request shown %u cycles after i_core_awake fell; %u resets with a late acknowledge "
             "at offsets -2 to +2, per offset (acknowledge cycles) request lengths:%s",
             rise, rounds, shapes.c_str());
}

// i_core_awake low for one eighth to three cycles at a random point of the cycle, with a line
// of the core asserted, with the clock running and while quiescent with the clock stopped
BC_TEST(power_short_sleep, 600000) {
  start(bench, 100);
  tight(bench);
  auto *top = bench.top;
  const unsigned core = 21 % NUM_CORES, slot = core * FILES_PER_CORE + 1;
  enable_slots(bench, {slot});
  auto request = [&] { return pin(top->o_wake_req, core); };
  auto eighth = [&] { return 1 + unsigned(bench.rng() % 7); };

  bool watch_fall = false;
  unsigned active_checks = 0;
  bench.after_change = [&](unsigned at) {
    if (!watch_fall) return;
    watch_fall = false;
    ++active_checks;
    bench.check(top->o_qactive, "cycle %llu, eighth %u: o_qactive low right after i_core_awake "
                "fell with a line of the core asserted%s",
                (unsigned long long)bench.cycle, at, bench.clock_stopped ? ", clock stopped" : "");
  };

  // requests raised by the number of clock edges that sampled the core asleep
  unsigned seen[4] = {}, raised[4] = {};
  unsigned kept_open = 0, stopped_rounds = 0;
  for (unsigned round = 0; round < 48; ++round) {
    const bool stop = round % 4 == 3;
    bench.wait(bench.doorbell(slot, fold_id(40 + round)));
    bench.check(wait_line(bench, slot, true, 40), "round %u: line not asserted", round);
    bench.drain();
    bench.step(stop ? 40 : 8);

    if (stop) {
      bool accepted = false;
      bench.power.expect_accept = true;
      quiescence_request(bench, accepted);
      bench.power.expect_accept = false;
      bench.check(accepted, "round %u: quiescence denied in a quiet system", round);
      bench.step();
      bench.clock_stopped = true;
      bench.step(2);
      ++stopped_rounds;
    }

    // the sleep, from eighth start to eighth start + length, counted from this cycle's edge
    const unsigned start_eighth = eighth();
    unsigned end = start_eighth + 1 + unsigned(bench.rng() % 24);
    if (end % 8 == 0) ++end;
    const unsigned edges = stop ? 0 : end / 8;
    bench.within_cycle(start_eighth, [&] {
      set_pin(top->i_core_awake, core, false);
      watch_fall = true;
    });
    auto wake_up = [&] { set_pin(top->i_core_awake, core, true); };
    if (end < 8) {
      bench.within_cycle(end, wake_up);
      bench.step();
    } else {
      bench.step(end / 8);
      bench.within_cycle(end % 8, wake_up);
      bench.step();
    }

    if (stop) {
      bench.step(4);
      bench.check(!top->o_qactive, "round %u: o_qactive high with the core awake again and the "
                  "clock stopped", round);
      bench.clock_stopped = false;
      bench.step(1 + unsigned(bench.rng() % 3));
      end_request(bench);
    }

    // a request may take up to two cycles after the awake view has been low for two
    bool rose = false;
    for (unsigned n = 0; n < 8 && !rose; ++n) {
      rose = request();
      if (!rose) bench.step();
    }
    ++seen[std::min(edges, 3u)];
    raised[std::min(edges, 3u)] += rose;
    if (edges == 0)
      bench.check(!rose, "round %u: o_wake_req rose for a sleep that no clock edge sampled",
                  round);
    if (edges >= 3)
      bench.check(rose, "round %u: no o_wake_req for a sleep sampled by %u edges", round, edges);

    // the power controller answers; the request stays open although the core is awake again
    if (rose) {
      const unsigned delay = unsigned(bench.rng() % 6);
      for (unsigned n = 0; n < delay; ++n) {
        bench.check(request(), "round %u: o_wake_req fell before the acknowledge", round);
        bench.check(top->o_qactive, "round %u: o_qactive low with o_wake_req high", round);
        ++kept_open;
        bench.step();
      }
      bench.within_cycle(eighth(), [&] { set_pin(top->i_wake_ack, core, true); });
      bench.step();
      for (unsigned n = 0; n < 12 && request(); ++n) {
        bench.check(top->o_qactive, "round %u: o_qactive low with o_wake_req high", round);
        bench.step();
      }
      bench.check(!request(), "round %u: o_wake_req still high after the acknowledge", round);
      bench.step(unsigned(bench.rng() % 3));
      bench.within_cycle(eighth(), [&] { set_pin(top->i_wake_ack, core, false); });
      bench.step();
    }
    bench.step(8);
    bench.check(!request(), "round %u: o_wake_req high for an awake core", round);

    const uint32_t result = claim_now(bench, slot);
    bench.check(result == claim_value(slot, fold_id(40 + round)), "round %u: claim 0x%08x", round,
                result);
    bench.check(wait_line(bench, slot, false, 40), "round %u: line still asserted", round);
    bench.step(4);
  }
  bench.after_change = nullptr;

  bench.note("48 short sleeps, %u of them with the clock stopped; o_qactive checked at once after "
             "%u falls", stopped_rounds, active_checks);
  bench.note("sleeps sampled by 0, 1, 2 and 3 or more edges: %u, %u, %u and %u, requests raised "
             "%u, %u, %u and %u; %u cycles open with the core awake before the acknowledge",
             seen[0], seen[1], seen[2], seen[3], raised[0], raised[1], raised[2], raised[3],
             kept_open);
}

}  // namespace bc
