#include <algorithm>

#include "wired_common.h"

namespace bc {

namespace {

bool wake_request(Bench &bench, unsigned core) { return bench.wake_req(core); }

bool any_wake_request(Bench &bench) { return any_pin(bench.top->o_wake_req, NUM_CORES); }

// waits for the controller to finish its request, however it was answered
void finish_request(Bench &bench, QChannelController &qchannel, uint64_t limit = 2000) {
  bench.run_until([&] { return !qchannel.busy(); }, limit, "Q-Channel request not finished");
}

// a request in a quiet system must be accepted
void quiet_request(Bench &bench, QChannelController &qchannel) {
  bench.drain();
  bench.step(40);
  uint64_t accepted = qchannel.accepted;
  bench.power.expect_accept = true;
  qchannel.request();
  bench.run_until([&] { return qchannel.state() != QChannelController::State::Request &&
                               qchannel.state() != QChannelController::State::Idle; },
                  200, "quiet request not answered");
  bench.power.expect_accept = false;
  bench.check(qchannel.accepted == accepted + 1, "cycle %llu: request in a quiet system denied",
              (unsigned long long)bench.cycle);
}

}  // namespace

// a burst of eight messages to a sleeping core set wakes exactly one core
BC_TEST(steer_burst_wake, 300000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned set = 5 % NUM_CORE_SETS;
  const std::vector<unsigned> named = {33, 40, 47, 90};
  const std::vector<unsigned> members = CoreMap(named)(named);
  wired.wake.wake_latency = 80;
  wired.core_set(set, members);
  for (unsigned core : members) {
    wired.wake.sleep(core);
    wired.enable(core * FILES_PER_CORE);
  }
  bench.drain();
  for (unsigned source = 100; source < 108; ++source)
    wired.route(source, Route::steered(set, 0, 10 + source - 100));
  bench.step(8);

  for (unsigned source = 100; source < 108; ++source) wired.devices.set(source, true);
  auto messages = wired.settle(60);
  bench.check(messages.size() == 8, "%zu messages raised for 8 edges", messages.size());
  for (const WiredMessage &message : messages)
    bench.check(message.core == members[0], "model picked core %u for a sleeping set",
                message.core);

  bench.run_until([&] { return wired.wake.wakes[members[0]] > 0; }, 1000, "no core woken");
  bench.step(100);
  uint64_t woken = 0;
  for (unsigned core = 0; core < NUM_CORES; ++core) woken += wired.wake.wakes[core];
  bench.check(woken == 1 && wired.wake.wakes[members[0]] == 1,
              "%llu cores woken for one burst, core %u woken %llu times",
              (unsigned long long)woken, members[0],
              (unsigned long long)wired.wake.wakes[members[0]]);
  bench.check(!any_wake_request(bench), "a wake request is still open");
  auto results = wired.claim_all(members[0] * FILES_PER_CORE, 16);
  bench.check(results.size() == 8, "%zu of 8 identities claimed from the woken core",
              results.size());
  for (unsigned core : members)
    for (unsigned slot = 0; slot < FILES_PER_CORE; ++slot)
      bench.check(!bench.irq(core * FILES_PER_CORE + slot), "line of slot %u asserted",
                  core * FILES_PER_CORE + slot);
  bench.note("8 steered edges to a sleeping set of 4 cores, all delivered to core %u, "
             "%llu wake request",
             members[0], (unsigned long long)woken);
}

// round robin over awake members, then the fallbacks to the pointer's core and to waking cores
BC_TEST(steer_round_robin, 400000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned set = 3 % NUM_CORE_SETS, source = 120 % NUM_WIRED, identity = 77;
  const CoreMap core({2, 9, 64, 100});
  const std::vector<unsigned> members = core({2, 9, 64, 100});
  wired.core_set(set, members);
  for (unsigned member : members) wired.enable(member * FILES_PER_CORE + 1);
  wired.enable(core(64) * FILES_PER_CORE);
  bench.drain();
  wired.route(source, Route::steered(set, 1, identity));
  wired.wake.wake_latency = 1000000;
  bench.step(8);

  std::vector<unsigned> picks;
  auto fire = [&](const char *phase) {
    wired.devices.pulse(source, 2);
    auto messages = wired.settle(80);
    bench.check(messages.size() == 1, "%s: %zu messages for one edge", phase, messages.size());
    if (messages.empty()) return;
    unsigned slot = messages[0].slot;
    picks.push_back(messages[0].core);
    bench.check(bench.irq(slot), "%s: line of slot %u (core %u) not asserted", phase, slot,
                messages[0].core);
    uint32_t result = wired.claim(slot);
    bench.check(identity_of(result) == identity, "%s: claim on core %u returned 0x%08x", phase,
                messages[0].core, result);
    bench.step(20);
  };
  auto expect_picks = [&](const std::vector<unsigned> &expected, const char *phase) {
    bench.check(picks == expected, "%s: the model's picks differ from the rule", phase);
    picks.clear();
  };

  for (int n = 0; n < 8; ++n) fire("all awake");
  expect_picks(core({2, 9, 64, 100, 2, 9, 64, 100}), "all awake");

  wired.wake.sleep(core(9));
  wired.wake.sleep(core(64));
  for (int n = 0; n < 4; ++n) fire("two asleep");
  expect_picks(core({2, 100, 2, 100}), "two asleep");

  // with none awake the core picked before keeps the messages, and its request stays open
  for (unsigned member : members) wired.wake.sleep(member);
  for (int n = 0; n < 3; ++n) fire("none awake");
  expect_picks(core({100, 100, 100}), "none awake");
  bench.check(wake_request(bench, core(100)), "no wake request for core %u", core(100));

  // the third member will be woken by its own line, so it is preferred after the pointer
  const unsigned lined = core(64);
  bench.wait(bench.doorbell(lined * FILES_PER_CORE, 900));
  wired.expect.set(lined * FILES_PER_CORE, 900);
  bench.run_until([&] { return wake_request(bench, lined); }, 100,
                  "no wake request for the member with a line");
  for (int n = 0; n < 4; ++n) fire("two waking");
  expect_picks(core({64, 100, 64, 100}), "two waking");

  wired.wake.wake_latency = 10;
  bench.run_until([&] { return !any_wake_request(bench); }, 500, "wake requests still open");
  wired.claim(lined * FILES_PER_CORE);
  bench.note("19 steered edges: round robin over 4 awake and over 2 awake members, the pointer's "
             "core with none awake, and two waking cores in turn");
}

// the four phases of the wake handshake, and a reset in the middle of one
BC_TEST(wake_handshake, 400000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned core = 50 % NUM_CORES, slot = core * FILES_PER_CORE;
  wired.wake.wake_latency = 30;
  enable_slots(bench, {slot});

  struct Phases {
    uint64_t line = 0, request = 0, ack = 0, release = 0;
  } phases;
  bool was_request = false;
  bool was_line = false;
  bench.monitors.push_back([&](uint64_t cycle) {
    bool request = wake_request(bench, core);
    if (bench.irq(slot) && !was_line && !phases.line) phases.line = cycle;
    was_line = bench.irq(slot);
    if (request && !was_request) phases.request = cycle;
    if (wired.wake.acknowledging(core) && !phases.ack) phases.ack = cycle;
    if (!request && was_request) phases.release = cycle;
    was_request = request;
  });

  // a sleeping core with an asserted line is woken
  unsigned worst_rise = 0, worst_fall = 0;
  for (int round = 0; round < 4; ++round) {
    phases = Phases{};
    wired.wake.sleep(core);
    bench.step(4);
    bench.wait(bench.doorbell(slot, 20 + round));
    bench.run_until([&] { return phases.request != 0; }, 100, "no wake request");
    if (round == 1) {
      claim_now(bench, slot);
      bench.check(wake_request(bench, core), "request fell with the line before the acknowledge");
    }
    if (round == 2) {
      wired.wake.wake(core);
      bench.step(3);
      bench.check(wake_request(bench, core), "request fell when the core woke by itself");
    }
    bench.run_until([&] { return phases.release != 0 && !wired.wake.acknowledging(core); }, 200,
                    "handshake not closed");
    worst_rise = std::max(worst_rise, unsigned(phases.request - phases.line));
    worst_fall = std::max(worst_fall, unsigned(phases.release - 1 - phases.ack));
    bench.check(wired.wake.awake(core), "core not awake after the handshake");
    if (round != 1) claim_now(bench, slot);
    bench.check(wait_line(bench, slot, false, 40), "round %d: line still asserted", round);
  }
  bench.measure("cycles from the line to o_wake_req", worst_rise, 2, true);
  bench.measure("edges from i_wake_ack sampled high to o_wake_req falling", worst_fall, 4, true);

  // reset while the acknowledge is high, with accesses in the first cycle after it
  wired.wake.sleep(core);
  bench.wait(bench.doorbell(slot, 40));
  bench.run_until([&] { return wired.wake.acknowledging(core); }, 200, "no acknowledge");
  uint64_t release = bench.cycle + 1300;
  wired.wake.hold_ack(core, release);
  bench.reset(3);
  wired.expect.reset();
  TxnPtr doorbell = bench.doorbell(slot + 1, 5);
  TxnPtr top = bench.rg_read(slot + 1, BC_RG_TOP);
  bench.apb_post(false, BC_CFG_STATUS);
  bench.wait_init();
  bench.wait(doorbell);
  bench.wait(top);
  bench.check(doorbell->resp == RESP_OKAY, "first doorbell after reset answered %u",
              doorbell->resp);

  // the line rises again while the old acknowledge is still high
  wired.wake.sleep(core);
  enable_slots(bench, {slot});
  bench.wait(bench.doorbell(slot, 41));
  uint64_t early = 0;
  while (bench.cycle < release) {
    early += wake_request(bench, core);
    bench.step();
  }
  bench.check(early == 0, "o_wake_req high in %llu cycles while the acknowledge from before the "
              "reset was high", (unsigned long long)early);
  bench.run_until([&] { return wired.wake.awake(core) && !wake_request(bench, core) &&
                               !wired.wake.acknowledging(core); },
                  300, "core not woken after the old acknowledge fell");
  claim_now(bench, slot);

  // a request withdrawn by a reset is acknowledged after it
  wired.wake.sleep(core);
  bench.wait(bench.doorbell(slot, 42));
  bench.run_until([&] { return wake_request(bench, core); }, 100, "no wake request");
  bench.step(4);
  wired.wake.late_ack_after_reset = true;
  bench.reset(3);
  wired.wake.late_ack_after_reset = false;
  wired.expect.reset();
  uint64_t late = 0;
  bench.monitors.push_back([&](uint64_t) {
    late += wired.wake.acknowledging(core) && !wake_request(bench, core);
  });
  bench.wait_init();
  bench.step(50);
  bench.monitors.pop_back();
  bench.check(late > 0, "no acknowledge after the reset");
  bench.check(!wake_request(bench, core), "request after the late acknowledge");
  bench.monitors.pop_back();
  bench.note("4 wake handshakes (line falling and core waking during one), reset with the "
             "acknowledge high and the request held back until it fell, and a request "
             "withdrawn by a reset and acknowledged %llu cycles after it",
             (unsigned long long)late);
}

// a core falls asleep as its line rises and the next message comes before its wake request
BC_TEST(steer_sleep_race, 300000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned set = 9 % NUM_CORE_SETS, source = 130 % NUM_WIRED;
  const std::vector<unsigned> named = {20, 21, 22};
  const std::vector<unsigned> members = CoreMap(named)(named);
  wired.core_set(set, members);
  for (unsigned core : members) wired.enable(core * FILES_PER_CORE + 3);
  bench.drain();
  wired.route(source, Route::steered(set, 3, 600));
  wired.wake.wake_latency = 60;
  bench.step(8);

  unsigned rounds = 0;
  for (int round = 0; round < 4; ++round) {
    // two messages to awake cores, the second one claimed at once
    wired.devices.pulse(source, 2);
    auto first = wired.settle(40);
    bench.check(wait_line(bench, first[0].slot, true, 40), "first line not asserted");
    wired.devices.pulse(source, 2);
    auto second = wired.settle(40);
    wired.claim(second[0].slot);
    bench.check(wait_line(bench, second[0].slot, false, 20), "second line still asserted");

    // every member sleeps as the first line stands, and the third message follows at once
    wired.devices.pulse(source, 2);
    for (unsigned core : members) wired.wake.sleep(core);
    auto third = wired.settle(60);
    bench.check(third.size() == 1 && third[0].core == first[0].core,
                "round %d: the model picked core %u, the core with the line is %u", round,
                third.empty() ? 0 : third[0].core, first[0].core);
    bench.run_until([&] { return !any_wake_request(bench) && wired.wake.awake(first[0].core); },
                    400, "sleeping core with the line not woken");
    for (unsigned core : members)
      bench.check(wired.wake.wakes[core] == (core == first[0].core ? 1u : 0u),
                  "round %d: core %u woken %llu times", round, core,
                  (unsigned long long)wired.wake.wakes[core]);
    wired.claim(first[0].slot);
    wired.claim(first[0].slot);
    wired.wake.set_all(true);
    wired.wake.wakes.assign(NUM_CORES, 0);
    bench.step(20);
    ++rounds;
  }
  bench.note("%u rounds: a member asleep with its line asserted takes the next message, and "
             "only it is woken",
             rounds);
}

// a quiescence request sampled around the cycle in which a sleeping core's line rises
BC_TEST(q_line_race, 300000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned core = 70 % NUM_CORES, slot = core * FILES_PER_CORE + 2;
  enable_slots(bench, {slot});
  wired.wake.wake_latency = 40;
  wired.qchannel.hold_cycles = 30;

  // the doorbell to line time in a quiet system
  wired.wake.sleep(core);
  bench.step(4);
  TxnPtr probe = bench.doorbell(slot, 1);
  bench.wait(probe);
  bench.check(wait_line(bench, slot, true, 40), "line not asserted");
  uint64_t rise = bench.cycle - probe->addr_cycle;
  bench.run_until([&] { return wired.wake.awake(core) && !any_wake_request(bench); }, 400,
                  "core not woken");
  claim_now(bench, slot);

  std::string outcomes;
  for (int offset = -3; offset <= 3; ++offset) {
    bench.drain();
    bench.step(40);
    wired.wake.sleep(core);
    bench.step(4);
    uint64_t accepted = wired.qchannel.accepted;
    uint64_t start = bench.cycle + 4;
    bench.doorbell(slot, uint32_t(10 + offset + 3), start);
    uint64_t request = start + rise + uint64_t(int64_t(offset)) - 1;
    bench.run_until([&] { return bench.cycle >= request; }, 100, "request cycle");
    wired.qchannel.request();
    finish_request(bench, wired.qchannel);
    bool was_accepted = wired.qchannel.accepted > accepted;
    outcomes += was_accepted ? 'A' : 'D';
    bench.check(!was_accepted, "offset %d: quiescence accepted around the line of a sleeping core",
                offset);
    bench.run_until([&] { return wired.wake.awake(core) && !any_wake_request(bench); }, 400,
                    "core not woken");
    uint32_t result = claim_now(bench, slot);
    bench.check(identity_of(result) == uint32_t(10 + offset + 3), "offset %d: claim 0x%08x",
                offset, result);
  }
  bench.note("line %llu cycles after the doorbell's address; requests at offsets -3 to +3 from "
             "the line: %s",
             (unsigned long long)rise, outcomes.c_str());
}

// an enabled level source rises in each cycle around the acceptance, seen by a controller
// that samples o_qactive only after clock edges
BC_TEST(q_level_race, 300000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned source = 33, file = fold(150), identity = 70;
  wired.enable(file);
  bench.drain();
  wired.route(source, Route::fixed(file, identity, true));
  wired.qchannel.hold_cycles = 300;

  quiet_request(bench, wired.qchannel);
  finish_request(bench, wired.qchannel);
  uint64_t answer = wired.qchannel.accept_cycle - wired.qchannel.request_cycle;

  std::string outcomes;
  unsigned late = 0, worst = 0;
  for (int offset = -4; offset <= 4; ++offset) {
    bench.drain();
    bench.step(40);
    uint64_t request = bench.cycle + 2;
    bench.run_until([&] { return bench.cycle >= request; }, 10, "request cycle");
    uint64_t accepted = wired.qchannel.accepted;
    wired.qchannel.request();
    uint64_t rise = uint64_t(int64_t(request + answer) + offset);
    bench.run_until([&] { return bench.cycle >= rise; }, 20, "rise cycle");
    wired.devices.set(source, true);
    bool seen = wait_line(bench, file, true, 60);
    unsigned cycles = unsigned(bench.cycle - rise);
    worst = std::max(worst, cycles);
    late += !seen;
    bench.check(seen, "offset %d: line not asserted within 60 cycles of the level rise", offset);
    outcomes += wired.qchannel.accepted > accepted ? 'A' : 'D';
    finish_request(bench, wired.qchannel);
    wired.devices.set(source, false);
    bench.step(wired::FALL_BEFORE_COMPLETE + 2);
    wired.settle(0);
    uint32_t result = wired.claim(file);
    wired.complete(file, result);
  }
  bench.note("level rise from 4 cycles before to 4 after the acceptance: %s, worst %u cycles to "
             "the line, %u late",
             outcomes.c_str(), worst, late);
}

// a quiescence request raced by a doorbell at every offset around its acceptance
BC_TEST(q_race_doorbell, 400000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned slot = fold(300);
  enable_slots(bench, {slot});
  wired.qchannel.hold_cycles = 30;

  quiet_request(bench, wired.qchannel);
  finish_request(bench, wired.qchannel);
  uint64_t answer = wired.qchannel.accept_cycle - wired.qchannel.request_cycle;

  unsigned accepted = 0, denied = 0;
  std::string outcomes;
  for (int offset = -4; offset <= int(answer) + 4; ++offset) {
    bench.drain();
    bench.step(40);
    uint64_t request = bench.cycle + 6;
    uint32_t identity = fold_id(uint32_t(100 + offset + 4));
    TxnPtr doorbell = bench.doorbell(slot, identity, uint64_t(int64_t(request) + offset));
    bench.run_until([&] { return bench.cycle >= request; }, 20, "request cycle");
    uint64_t before = wired.qchannel.accepted;
    wired.qchannel.request();
    finish_request(bench, wired.qchannel);
    bench.wait(doorbell);
    bool was_accepted = wired.qchannel.accepted > before;
    (was_accepted ? accepted : denied)++;
    outcomes += was_accepted ? 'A' : 'D';
    uint32_t result = claim_now(bench, slot);
    bench.check(result == claim_value(slot, identity), "offset %d: claim 0x%08x", offset, result);
  }
  bench.note("request answered %llu cycles after it was driven; doorbell offsets -4 to +%llu: "
             "%s (%u accepted, %u denied)",
             (unsigned long long)answer, (unsigned long long)answer + 4, outcomes.c_str(),
             accepted, denied);
}

// quiescence accepted with a line on an awake core, which then falls asleep
BC_TEST(q_sleep_after_accept, 300000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned core = 60 % NUM_CORES, slot = core * FILES_PER_CORE;
  enable_slots(bench, {slot});
  wired.qchannel.hold_cycles = 400;
  bench.wait(bench.doorbell(slot, 7));
  bench.check(wait_line(bench, slot, true, 40), "line not asserted");

  uint64_t first_request = 0;
  bench.monitors.push_back([&](uint64_t cycle) {
    if (!first_request && wake_request(bench, core)) first_request = cycle;
  });
  quiet_request(bench, wired.qchannel);
  bench.step(10);
  bench.check(bench.clock_stopped, "clock not stopped after the acceptance");
  wired.wake.sleep(core);
  finish_request(bench, wired.qchannel);
  bench.run_until([&] { return wired.wake.wakes[core] > 0; }, 500, "core not woken");
  bench.check(wired.qchannel.restarts_by_qactive == 1, "clock restarted %llu times by o_qactive",
              (unsigned long long)wired.qchannel.restarts_by_qactive);
  bench.check(first_request > wired.qchannel.exit_cycle, "wake request at %llu, exit at %llu",
              (unsigned long long)first_request, (unsigned long long)wired.qchannel.exit_cycle);
  uint32_t result = claim_now(bench, slot);
  bench.check(result == claim_value(slot, 7), "claim 0x%08x", result);
  bench.monitors.pop_back();
  bench.note("accepted at %llu, clock stopped for %llu cycles, woken by o_qactive, exit at %llu, "
             "wake request at %llu",
             (unsigned long long)wired.qchannel.accept_cycle,
             (unsigned long long)bench.stopped_cycles,
             (unsigned long long)wired.qchannel.exit_cycle, (unsigned long long)first_request);
}

// a guest file swap written just before a quiescence request
BC_TEST(q_swap_race, 300000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned first = fold(4 * 10 + 1), second = fold(4 * 30 + 2);
  enable_slots(bench, {first, second});
  wired.qchannel.hold_cycles = 30;
  std::string outcomes;
  for (unsigned delay = 0; delay < 8; ++delay) {
    bench.wait(bench.doorbell(bench.sb.file_in_slot(first), 30 + delay));
    bench.drain();
    bench.step(40);
    bench.check(bench.apb_write(BC_CFG_SWAP, first | second << 16), "SWAP refused");
    bench.step(delay);
    uint64_t before = wired.qchannel.accepted;
    wired.qchannel.request();
    finish_request(bench, wired.qchannel);
    bool was_accepted = wired.qchannel.accepted > before;
    outcomes += was_accepted ? 'A' : 'D';
    if (delay == 0)
      bench.check(!was_accepted, "request sampled in the cycle after the SWAP transfer accepted");
    bench.run_until([&] { return (bench.apb_read(BC_CFG_STATUS) & 2) == 0; }, 500,
                    "swap not finished");
    bench.step(30);
    bench.check(bench.irq(second) && !bench.irq(first),
                "delay %u: lines %d %d after the swap", delay, bench.irq(first), bench.irq(second));
    uint32_t result = claim_now(bench, second);
    bench.check(identity_of(result) == 30 + delay, "delay %u: claim 0x%08x", delay, result);
  }
  bench.note("request 0 to 7 cycles after the SWAP transfer: %s", outcomes.c_str());
}

// a count-only moderation window allows quiescence, a running timer denies it
BC_TEST(q_count_window, 300000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned file = fold(90);
  enable_slots(bench, {file});
  wired.qchannel.hold_cycles = 30;
  bench.apb_write(BC_CFG_MOD_PRESCALE, 2000);
  bench.apb_write(uint16_t(BC_CFG_MODERATION(file)), 4u << 12);
  bench.wait(bench.doorbell(file, fold_id(300)));
  bench.step(40);
  bench.check(!bench.irq(file), "held file asserted its line");

  quiet_request(bench, wired.qchannel);
  finish_request(bench, wired.qchannel);

  bench.apb_write(uint16_t(BC_CFG_MODERATION(file)), 4u << 12 | 8u << 16);
  bench.step(40);
  uint64_t denied = wired.qchannel.denied;
  wired.qchannel.request();
  finish_request(bench, wired.qchannel);
  bench.check(wired.qchannel.denied == denied + 1, "request accepted with a running timer");

  for (uint32_t identity : {301u, 302u, 303u}) bench.wait(bench.doorbell(file, fold_id(identity)));
  bench.check(wait_line(bench, file, true, 32), "line not released at the count");
  for (int n = 0; n < 4; ++n) claim_now(bench, file);
  bench.apb_write(uint16_t(BC_CFG_MODERATION(file)), 0);
  bench.apb_write(BC_CFG_MOD_PRESCALE, 0);
  bench.note("count-only window accepted, timer window denied, released at the count of 4");
}

// an edge pulse that comes and goes while the clock is stopped is delivered after the restart
BC_TEST(q_stopped_edge, 300000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned source = 200, file = fold(77);
  wired.enable(file);
  bench.drain();
  wired.route(source, Route::fixed(file, 55));
  wired.qchannel.hold_cycles = 500;

  uint64_t restart = 0;
  bool stopped = false;
  bench.monitors.push_back([&](uint64_t cycle) {
    if (stopped && !bench.clock_stopped) restart = cycle;
    stopped = bench.clock_stopped;
  });
  unsigned worst = 0;
  for (int round = 0; round < 4; ++round) {
    uint64_t restarts = wired.qchannel.restarts_by_qactive;
    quiet_request(bench, wired.qchannel);
    bench.step(10);
    bench.check(bench.clock_stopped, "round %d: clock not stopped", round);
    if (round % 2)
      wired.devices.short_pulse(source);
    else
      wired.devices.pulse(source, 1);
    finish_request(bench, wired.qchannel);
    bench.check(wired.qchannel.restarts_by_qactive == restarts + 1,
                "round %d: the held edge did not raise o_qactive", round);
    bench.check(wait_line(bench, file, true, 60), "round %d: edge not delivered", round);
    worst = std::max(worst, unsigned(bench.cycle - restart));
    wired.settle(10);
    wired.claim(file);
  }
  bench.monitors.pop_back();
  bench.measure("cycles from the restart to the line", worst, wired::FIXED_LINE_BOUND, true);
  bench.note("4 pulses while the clock was stopped (2 shorter than a cycle), each delivered");
}

// with BANK_IDLE 1, wired messages and claims that empty their words in a quiet system
BC_TEST(idle_bank_min, 300000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned files[2] = {5, fold(300)};
  for (unsigned file : files) wired.enable(file);
  bench.drain();
  const unsigned identities[4] = {3, 64 * 7 + 9, 64 * 2 + 40, 64 * 15 + 1};
  for (unsigned source = 0; source < 4; ++source)
    wired.route(10 + source, Route::fixed(files[source / 2], identities[source]));
  bench.apb_write(BC_CFG_BANK_IDLE, 1);
  for (int round = 0; round < 16; ++round) {
    unsigned pair = round % 2;
    unsigned file = files[pair];
    wired.devices.pulse(10 + 2 * pair, 2);
    bench.step(20);
    wired.devices.pulse(11 + 2 * pair, 2);
    wired.settle(60);
    wired.claim(file);
    bench.step(20);
    uint32_t second = wired.claim(file);
    bench.check(identity_of(second) == identities[2 * pair + 1],
                "round %d: second claim 0x%08x after the rescan", round, second);
    bench.step(20);
    wired.claim(file);
  }
  bench.apb_write(BC_CFG_BANK_IDLE, BC_BANK_IDLE_RESET);
  bench.note("16 rounds of two wired messages and three claims with BANK_IDLE 1");
}

// the idle measurement with every unit present, after traffic of every kind
BC_TEST(idle_all_units, 600000) {
  WiredBench wired(bench);
  wired.start();
  wired.scoring.settle_after = 600;
  std::vector<unsigned> slots;
  for (unsigned core : {3u, 12u, 40u, 41u})
    for (unsigned slot = 0; slot < FILES_PER_CORE; ++slot) slots.push_back(core * 4 + slot);
  for (unsigned slot : slots) wired.enable(slot);
  bench.drain();
  wired.core_set(2, {40, 41});
  for (unsigned source = 0; source < 12; ++source) {
    unsigned identity = 500 + source;
    uint32_t entry = source == 11 ? Route::steered(2, 1, identity)
                                  : Route::fixed(slots[source], identity, source % 4 == 0);
    wired.route(source, entry);
  }
  bench.apb_write(uint16_t(BC_CFG_MODERATION(slots[5])), 2u << 12);

  MeshMaster mesh(bench);
  mesh.enabled = true;
  mesh.rate_pct = 20;
  mesh.pick_file = [&] { return slots[bench.rng() % slots.size()]; };
  mesh.pick_identity = [&](unsigned) { return uint32_t(1 + bench.rng() % 400); };
  WiredCores cores(bench, wired.model, wired.devices);
  cores.slots = slots;
  cores.per_mille = 200;
  wired.devices.edge_sources = {1, 2, 3, 5, 6, 7, 9, 10, 11};
  wired.devices.edge_per_mille = 5;
  wired.wake.sleep_per_mille = 2;
  wired.wake.wake_latency = 25;
  // The members of the steered set stay awake, because the block may take i_core_awake a few
  // cycles after the trigger's edge and the wired model picks from the inputs at the edge.
  wired.wake.may_sleep = [](unsigned core) { return core != 40 && core != 41; };
  bench.agents = {&wired.devices, &wired.wake, &wired.qchannel, &mesh, &cores};
  for (int n = 0; n < 6000; ++n) {
    if (n == 2000) bench.apb_post(true, BC_CFG_SWAP, slots[1] | slots[6] << 16);
    if (n % 500 == 0) wired.devices.set(unsigned(4 * (n / 500 % 3)), true);
    bench.step();
  }

  // stop every source of traffic and let the cores claim what is left
  mesh.enabled = false;
  wired.devices.edge_per_mille = 0;
  wired.wake.sleep_per_mille = 0;
  for (unsigned source : {0u, 4u, 8u}) wired.devices.set(source, false);
  bench.step(1000);
  wired.wake.set_all(true);
  bench.drain(20000);
  bench.step(400);
  bench.agents = {&wired.devices, &wired.wake, &wired.qchannel};
  bench.drain();
  wired.qchannel.hold_cycles = 50;

  bench.step(power::IDLE_CYCLES);
  uint32_t reads = bench.apb_read(BC_CFG_SRAM_READS);
  uint32_t writes = bench.apb_read(BC_CFG_SRAM_WRITES);
  uint32_t stopped = bench.apb_read(BC_CFG_BANK_STATUS);
  unsigned active = 0, waking = 0;
  bench.monitors.push_back([&](uint64_t) {
    active += bench.top->o_qactive;
    waking += any_wake_request(bench);
  });
  bench.step(500);
  bench.monitors.pop_back();
  uint32_t reads_later = bench.apb_read(BC_CFG_SRAM_READS);
  uint32_t writes_later = bench.apb_read(BC_CFG_SRAM_WRITES);
  uint32_t stopped_later = bench.apb_read(BC_CFG_BANK_STATUS);
  bench.measure("SRAM accesses in 500 idle cycles, every unit present",
                double(reads_later - reads + writes_later - writes), 0, true);
  bench.measure("banks running after 128 idle cycles, every unit present",
                double(__builtin_popcount(~stopped & 0xFF)), 0, true);
  bench.measure("idle cycles with o_qactive high", active, 0, true);
  bench.measure("idle cycles with a wake request", waking, 0, true);
  bench.check(stopped_later == 0xFF, "BANK_STATUS 0x%02x later", stopped_later);
  quiet_request(bench, wired.qchannel);
  finish_request(bench, wired.qchannel, 5000);
  bench.note("%llu doorbells, %llu wired messages, %llu claims, one swap and sleeping cores, "
             "then idle",
             (unsigned long long)mesh.doorbells, (unsigned long long)wired.scoring.messages.size(),
             (unsigned long long)cores.claims);
}

namespace {

// o_qactive, one slot's line and the pin or valid that starts a change, as shown in each cycle
struct GapTrace {
  struct Sample {
    uint64_t cycle;
    bool active;
    bool line;
    bool start;
  };

  Bench &bench;
  unsigned slot = 0;
  std::function<bool()> start;
  std::vector<Sample> samples;

  explicit GapTrace(Bench &bench_in) : bench(bench_in) {
    bench.monitors.push_back([this](uint64_t cycle) {
      if (start)
        samples.push_back({cycle, bool(bench.top->o_qactive), bench.irq(slot), start()});
    });
  }
  ~GapTrace() { bench.monitors.pop_back(); }

  void watch(unsigned slot_in, std::function<bool()> start_in) {
    slot = slot_in;
    start = std::move(start_in);
    samples.clear();
  }

  // checks o_qactive from the first start cycle until the line first shows its new level
  unsigned check(const char *what, bool level) {
    // the line that a wait has just seen is recorded in the next cycle
    bench.step();
    start = nullptr;
    auto first = std::find_if(samples.begin(), samples.end(),
                              [](const Sample &sample) { return sample.start; });
    bench.check(first != samples.end(), "%s: the change never started", what);
    if (first == samples.end()) return 0;
    auto reached = std::find_if(first, samples.end(),
                                [&](const Sample &sample) { return sample.line == level; });
    bench.check(reached != samples.end(), "%s: line never %s", what, level ? "high" : "low");
    std::string shown;
    bool gap = false;
    for (auto sample = first; sample != reached; ++sample) {
      shown += sample->active ? '1' : '0';
      gap |= !sample->active;
    }
    bench.check(!gap, "%s: o_qactive low with the line change unsent, from cycle %llu: %s", what,
                (unsigned long long)first->cycle, shown.c_str());
    return unsigned(reached - first);
  }
};

bool rg_valid(Bench &bench) { return bench.top->i_rg_awvalid || bench.top->i_rg_wvalid; }
bool db_valid(Bench &bench) { return bench.top->i_db_awvalid || bench.top->i_db_wvalid; }

}  // namespace

// o_qactive stays high from a wired input change or a transfer until the line it changes
// has its new level, in a quiescent block whose clock runs and in a running one
BC_TEST(q_stopped_gap, 400000) {
  WiredBench wired(bench);
  wired.start();
  GapTrace trace(bench);
  const unsigned edge_source = 40, level_source = 41;
  const unsigned edge_file = fold(120), level_file = fold(261), threshold_slot = fold(333),
                 moderated = fold(410);
  for (unsigned slot : {edge_file, level_file, threshold_slot, moderated}) wired.enable(slot);
  bench.drain();
  wired.route(edge_source, Route::fixed(edge_file, 90));
  wired.route(level_source, Route::fixed(level_file, 91, true));
  bench.step(8);
  unsigned longest = 0;

  // wired changes while quiescent, with the clock running
  wired.qchannel.stop_clock = false;
  wired.qchannel.hold_cycles = 0;
  for (int round = 0; round < 4; ++round) {
    bool level = round % 2;
    unsigned source = level ? level_source : edge_source;
    unsigned file = level ? level_file : edge_file;
    quiet_request(bench, wired.qchannel);
    bench.step(3);
    bench.check(wired.qchannel.state() == QChannelController::State::Quiescent,
                "round %d: not quiescent before the input change", round);
    trace.watch(file, [&wired, source] { return wired.devices.input(source); });
    if (level)
      wired.devices.set(source, true);
    else
      wired.devices.pulse(source, 2);
    bench.check(wait_line(bench, file, true, 80), "round %d: line not asserted", round);
    longest = std::max(longest, trace.check(level ? "level source" : "edge source", true));
    finish_request(bench, wired.qchannel);
    if (level) {
      wired.devices.set(source, false);
      bench.step(wired::FALL_BEFORE_COMPLETE + 2);
    }
    wired.settle(20);
    uint32_t result = wired.claim(file);
    if (level) wired.complete(file, result);
    bench.drain();
    bench.step(20);
  }

  // a doorbell to an unmoderated file, then THRESHOLD and DELIVER writes that move its line
  trace.watch(threshold_slot, [&bench] { return db_valid(bench); });
  bench.wait(bench.doorbell(threshold_slot, 300));
  wired.expect.set(threshold_slot, 300);
  bench.check(wait_line(bench, threshold_slot, true, 40), "line of slot %u not asserted",
              threshold_slot);
  longest = std::max(longest, trace.check("doorbell", true));
  const struct {
    uint32_t offset;
    uint32_t value;
    const char *what;
  } writes[] = {{BC_RG_THRESHOLD, 100, "THRESHOLD 100"}, {BC_RG_THRESHOLD, 0, "THRESHOLD 0"},
                {BC_RG_THRESHOLD, 301, "THRESHOLD 301"}, {BC_RG_THRESHOLD, 300, "THRESHOLD 300"},
                {BC_RG_THRESHOLD, 0, "THRESHOLD 0"},     {BC_RG_DELIVER, 0, "DELIVER 0"},
                {BC_RG_DELIVER, 1, "DELIVER 1"}};
  for (const auto &write : writes) {
    bool before = wired.expect.line(threshold_slot);
    wired.expect.register_write(
        AddrPhase{threshold_slot * BC_PAGE_BYTES + write.offset, 0, 2, BURST_INCR},
        {WriteBeat{write.value, 0x0F}});
    bool after = wired.expect.line(threshold_slot);
    trace.watch(threshold_slot, [&bench] { return rg_valid(bench); });
    bench.wait(bench.rg_write32(threshold_slot, write.offset, write.value));
    bench.check(wait_line(bench, threshold_slot, after, 40), "%s: line not %s", write.what,
                after ? "high" : "low");
    if (after != before)
      longest = std::max(longest, trace.check(write.what, after));
    else
      trace.start = nullptr;
    bench.step(20);
  }
  wired.claim(threshold_slot);

  // count release of a moderated file by its third doorbell
  ModerationSettings settings;
  settings.count = 3;
  uint16_t moderation = uint16_t(BC_CFG_MODERATION(moderated));
  bench.check(bench.apb_write(moderation, settings.to_register()), "MODERATION write refused");
  wired.expect.apb_write(moderation, settings.to_register());
  bench.step(int(MODERATION_WRITE_CYCLES) + 2);
  for (int round = 0; round < 3; ++round) {
    for (uint32_t identity = 500; identity < 502; ++identity) {
      bench.wait(bench.doorbell(moderated, identity + 4 * round));
      wired.expect.set(moderated, identity + 4 * round);
    }
    bench.step(30);
    bench.check(!bench.irq(moderated) && !wired.expect.line(moderated),
                "round %d: moderated line asserted before its count", round);
    trace.watch(moderated, [&bench] { return db_valid(bench); });
    bench.wait(bench.doorbell(moderated, 510 + round));
    wired.expect.set(moderated, 510 + round);
    bench.check(wired.expect.line(moderated), "round %d: the model holds the file at its count",
                round);
    bench.check(wait_line(bench, moderated, true, 40), "round %d: count release not seen", round);
    longest = std::max(longest, trace.check("count release", true));
    wired.claim_all(moderated, 4);
    bench.check(wait_line(bench, moderated, false, 40), "round %d: line still high", round);
  }
  bench.note("o_qactive checked from 4 wired changes while quiescent, a doorbell, 6 register "
             "writes and 3 count releases until the line moved, at most %u cycles",
             longest);
}

namespace {

// cycles from an edge to the edge at which an output changed, fewest and most
struct Latency {
  uint64_t fewest = UINT64_MAX;
  uint64_t most = 0;
  unsigned count = 0;

  void add(uint64_t value) {
    fewest = std::min(fewest, value);
    most = std::max(most, value);
    ++count;
  }
};

}  // namespace

// i_qreqn, i_wake_ack and i_core_awake changed at random points inside the cycle,
// with the responses counted from the edge that first samples each change
BC_TEST(power_input_phase, 800000) {
  start(bench, 100);
  tight(bench);
  const unsigned core = 77 % NUM_CORES, slot = core * FILES_PER_CORE + 1, busy_slot = fold(200);
  enable_slots(bench, {slot, busy_slot});
  auto *top = bench.top;
  auto eighth = [&] { return 1 + unsigned(bench.rng() % 7); };
  unsigned placed[8] = {};

  // the change goes in somewhere inside the current cycle, whose closing edge samples it
  auto change = [&](std::function<void()> apply) {
    const uint64_t sampled = bench.cycle;
    const unsigned at = eighth();
    ++placed[at];
    bench.within_cycle(at, std::move(apply));
    bench.step();
    return sampled;
  };
  // the edge at which a response appeared, counted from the sampling edge
  auto response = [&](const std::function<bool()> &seen, uint64_t sampled, unsigned limit,
                      const char *what) -> uint64_t {
    for (unsigned n = 0; n < limit && !seen(); ++n) bench.step();
    bench.check(seen(), "cycle %llu: %s not seen within %u cycles of the edge that sampled its input",
                (unsigned long long)bench.cycle, what, limit);
    return bench.cycle - 1 - sampled;
  };
  auto request = [&] { return bench.wake_req(core); };

  // o_qactive follows i_core_awake at once, also with the clock stopped
  bool sleep_with_line = false;
  unsigned active_checks = 0;
  bench.after_change = [&](unsigned at) {
    if (!sleep_with_line) return;
    sleep_with_line = false;
    ++active_checks;
    bench.check(top->o_qactive, "cycle %llu, eighth %u: o_qactive low right after i_core_awake "
                "fell with a line of the core asserted%s",
                (unsigned long long)bench.cycle, at, bench.clock_stopped ? ", clock stopped" : "");
  };

  // wake handshakes, with every edge of i_core_awake and i_wake_ack inside a cycle
  Latency wake_rise, wake_fall;
  for (unsigned round = 0; round < 24; ++round) {
    bench.wait(bench.doorbell(slot, 10 + round));
    bench.check(wait_line(bench, slot, true, 40), "round %u: line not asserted", round);
    bench.step(unsigned(bench.rng() % 4));

    const uint64_t asleep = change([&] {
      set_pin(top->i_core_awake, core, false);
      sleep_with_line = true;
    });
    const uint64_t rise = response(request, asleep, 12, "o_wake_req rising");
    wake_rise.add(rise);

    // the line falls during the wait in odd rounds, and the request must stay
    if (round % 2) claim_now(bench, slot);
    bench.step(unsigned(bench.rng() % 6));
    bench.check(request(), "round %u: o_wake_req fell before the acknowledge", round);
    const uint64_t acknowledged = change([&] { set_pin(top->i_wake_ack, core, true); });
    if (bench.rng() % 2) bench.step(unsigned(bench.rng() % 3));
    change([&] { set_pin(top->i_core_awake, core, true); });
    const uint64_t fall = response([&] { return !request(); }, acknowledged, 12,
                                   "o_wake_req falling");
    wake_fall.add(fall);

    // the acknowledge may fall in the cycle after the request
    bench.step(unsigned(bench.rng() % 3));
    change([&] { set_pin(top->i_wake_ack, core, false); });
    bench.step(8);
    bench.check(!request(), "round %u: o_wake_req rose again for an awake core", round);
    if (round % 2 == 0) claim_now(bench, slot);
    bench.drain();
    bench.check(wait_line(bench, slot, false, 40), "round %u: line still asserted", round);
  }

  // Q-Channel requests and their ends inside a cycle, accepted in a quiet system and
  // denied behind a stream of doorbells; some acceptances stop the clock, and a core
  // with an asserted line falls asleep while it is stopped
  Latency answer, exit, deny_fall;
  unsigned accepted = 0, denied = 0, stopped = 0, woken_by_sleep = 0;
  for (unsigned round = 0; round < 24; ++round) {
    const bool busy = round % 3 == 2;
    const bool stop = !busy && round % 3 == 1;
    const bool line_on_awake = stop && round % 2;
    std::vector<TxnPtr> stream;
    if (line_on_awake) {
      bench.wait(bench.doorbell(slot, 600 + round));
      bench.check(wait_line(bench, slot, true, 40), "round %u: line not asserted", round);
    }
    bench.drain();
    bench.step(40);
    if (busy) {
      for (unsigned n = 0; n < 24; ++n) stream.push_back(bench.doorbell(busy_slot, 300 + n));
      bench.step(4);
    }

    bench.power.expect_accept = !busy;
    const uint64_t edge_q = change([&] { top->i_qreqn = 0; });
    const uint64_t took = response([&] { return !top->o_qacceptn || top->o_qdeny; }, edge_q, 20,
                                   "Q-Channel answer");
    bench.power.expect_accept = false;
    answer.add(took);
    const bool was_accepted = !top->o_qacceptn;
    bench.check(was_accepted != busy, "round %u: request %s %s", round,
                was_accepted ? "accepted" : "denied", busy ? "with doorbells in flight" : "in a quiet system");
    (was_accepted ? accepted : denied)++;

    if (was_accepted && stop) {
      // a clock controller stops the clock in the cycle after it sees the acceptance
      bench.step();
      bench.clock_stopped = true;
      bench.step(3 + unsigned(bench.rng() % 5));
      if (line_on_awake) {
        bench.within_cycle(eighth(), [&] {
          set_pin(top->i_core_awake, core, false);
          sleep_with_line = true;
        });
        bench.step();
        ++woken_by_sleep;
      } else {
        bench.step(10);
        bench.check(!top->o_qactive, "round %u: o_qactive high in a quiet quiescent block", round);
      }
      bench.clock_stopped = false;
      ++stopped;
      bench.step(1 + unsigned(bench.rng() % 3));
    } else {
      bench.step(unsigned(bench.rng() % 4));
    }

    const uint64_t edge_r = change([&] { top->i_qreqn = 1; });
    if (was_accepted)
      exit.add(response([&] { return bool(top->o_qacceptn); }, edge_r, 20, "o_qacceptn rising"));
    else
      deny_fall.add(response([&] { return !top->o_qdeny; }, edge_r, 20, "o_qdeny falling"));
    for (const TxnPtr &txn : stream) bench.wait(txn);

    // the core that fell asleep is woken by its request, and its line claimed
    if (line_on_awake) {
      const uint64_t seen = bench.cycle;
      response(request, seen, 12, "o_wake_req after the exit");
      change([&] {
        set_pin(top->i_wake_ack, core, true);
        set_pin(top->i_core_awake, core, true);
      });
      response([&] { return !request(); }, bench.cycle, 12, "o_wake_req falling");
      change([&] { set_pin(top->i_wake_ack, core, false); });
      claim_now(bench, slot);
    }
    if (busy)
      for (unsigned n = 0; n < 24; ++n) claim_now(bench, busy_slot);
    bench.drain();
    bench.step(20);
  }
  bench.after_change = nullptr;

  std::string phases;
  for (unsigned at = 1; at < 8; ++at) phases += " " + std::to_string(placed[at]);
  bench.note("changes placed at eighths 1 to 7 of the cycle:%s", phases.c_str());
  bench.note("%u wake handshakes: o_wake_req rose %llu to %llu edges after i_core_awake fell and "
             "fell %llu to %llu edges after i_wake_ack rose",
             wake_rise.count, (unsigned long long)wake_rise.fewest,
             (unsigned long long)wake_rise.most, (unsigned long long)wake_fall.fewest,
             (unsigned long long)wake_fall.most);
  bench.note("%u requests accepted (%u with the clock stopped, %u of them ended by a core falling "
             "asleep), %u denied; answered %llu to %llu edges after i_qreqn fell",
             accepted, stopped, woken_by_sleep, denied, (unsigned long long)answer.fewest,
             (unsigned long long)answer.most);
  bench.note("o_qacceptn rose %llu to %llu and o_qdeny fell %llu to %llu edges after i_qreqn "
             "rose; o_qactive checked at once after %u sleeps with a line",
             (unsigned long long)exit.fewest, (unsigned long long)exit.most,
             (unsigned long long)deny_fall.fewest, (unsigned long long)deny_fall.most,
             active_checks);
  bench.check(wake_rise.fewest >= power::VIEW_LAG && wake_fall.fewest >= power::VIEW_LAG &&
                  answer.fewest >= power::VIEW_LAG && exit.fewest >= power::VIEW_LAG &&
                  deny_fall.fewest >= power::VIEW_LAG,
              "a response came before the view of its input could change");
  bench.measure("edges from i_core_awake to o_wake_req rising", double(wake_rise.most), 4, true);
  bench.measure("edges from i_wake_ack to o_wake_req falling", double(wake_fall.most), 4, true);
  bench.measure("edges from i_qreqn low to the answer", double(answer.most), power::Q_ANSWER,
                true);
  bench.measure("edges from i_qreqn high to o_qacceptn", double(exit.most), power::Q_EXIT, true);
  bench.measure("edges from i_qreqn high to o_qdeny falling", double(deny_fall.most),
                power::Q_DENY_FALL, true);
}

}  // namespace bc
