#include <map>
#include <set>

#include "wired_common.h"

namespace bc {

namespace {

void expect_messages(Bench &bench, const std::vector<WiredMessage> &messages, size_t count,
                     const char *what) {
  bench.check(messages.size() == count, "%s: the model raised %zu messages, expected %zu", what,
              messages.size(), count);
}

struct PowerScript {
  PowerChecker checker{4};
  PowerSample sample;
  uint64_t cycle = 0;

  PowerScript() {
    sample.line.assign(4, false);
    sample.wake_req.assign(4, false);
    sample.wake_ack.assign(4, false);
    sample.awake.assign(4, true);
  }
  void run(unsigned cycles) {
    for (unsigned n = 0; n < cycles; ++n) {
      sample.cycle = cycle++;
      checker.cycle(sample);
    }
  }
  size_t errors() const { return checker.errors().size(); }
};

}  // namespace

// the wired model and the power checker on their own
BC_TEST(wired_model_selftest, 10000) {
  bench.scoring = false;
  bench.reset(2);
  unsigned checks = 0;
  auto expect_true = [&](bool condition, const char *what) {
    ++checks;
    bench.check(condition, "model self-test: %s", what);
  };

  // route encoding
  Route route = Route::decode(0xFFFFFFFF);
  expect_true(route.enable && route.level && route.invert && route.steer, "flags decoded");
  expect_true(route.encode() == 0x003F3FFF, "STEER 1 keeps bits 21:16 only");
  route.steer = false;
  expect_true(route.encode() == 0x01FF3FF7, "STEER 0 keeps bits 24:16");
  expect_true(Route::fixed(300, 77) == (1u | 77u << 4 | 300u << 16), "fixed entry");
  expect_true(Route::steered(5, 2, 9, true) == (1u | 2u | 8u | 9u << 4 | 5u << 16 | 2u << 20),
              "steered entry");

  // refusals at full and proof size
  WiredModel full;
  expect_true(!full.route_write(0, wired::ENABLE), "enabled identity 0 refused");
  expect_true(full.route_write(0, 0), "disabled identity 0 accepted");
  expect_true(full.route_write(1, Route::fixed(511, 1023)), "file 511 identity 1023 accepted");
  full.route_write(2, Route::fixed(7, 8));
  expect_true(!full.route_write(2, wired::ENABLE | 300u << 16) &&
                  full.route_read(2) == Route::fixed(7, 8),
              "a refused write keeps the entry");
  WiredModel proof(Geometry::proof());
  expect_true(!proof.route_write(0, Route::fixed(2, 5)), "proof size file 2 refused");
  expect_true(!proof.route_write(0, Route::fixed(1, 64)), "proof size identity 64 refused");
  expect_true(!proof.route_write(0, Route::steered(1, 0, 5)), "proof size core set 1 refused");
  expect_true(!proof.route_write(0, Route::steered(0, 2, 5)), "proof size slot 2 refused");
  expect_true(!proof.route_write(1, 2u << 16), "out-of-range file refused while disabled");
  expect_true(proof.route_write(1, Route::steered(0, 1, 63)), "proof size steered entry");
  bool slverr = false;
  proof.apb_read(wired::ROUTE_BASE + 8, slverr);
  expect_true(slverr, "ROUTE index 2 of 2 sources answers PSLVERR");
  proof.apb_read(wired::CORE_SET_BASE + 16, slverr);
  expect_true(slverr, "CORE_SET index 1 of 1 set answers PSLVERR");
  proof.apb_write(wired::CORE_SET_BASE, 0xFFFFFFFF);
  expect_true(proof.apb_read(wired::CORE_SET_BASE, slverr) == 1 && !slverr,
              "cores above NUM_CORES read 0");
  full.apb_read(wired::ROUTE_BASE + 2, slverr);
  expect_true(slverr, "misaligned ROUTE address answers PSLVERR");

  // edge sources
  WiredModel model;
  Model core;
  model.attach(&core);
  model.route_write(3, Route::fixed(40, 100));
  model.input(3, true);
  model.input(3, true);
  expect_true(model.take().size() == 1, "one rising edge, one message");
  model.input(3, false);
  model.input(3, true);
  model.pulse(3);
  expect_true(model.take().size() == 2, "a second edge and a short pulse");
  model.route_write(4, Route::fixed(40, 101, false, true));
  model.input(4, true);
  expect_true(model.take().empty(), "inverted source rising input");
  model.input(4, false);
  auto messages = model.take();
  expect_true(messages.size() == 1 && messages[0].file == 40 && messages[0].identity == 101,
              "inverted source falling input");
  model.route_write(5, 0);
  model.input(5, true);
  model.pulse(5);
  expect_true(model.take().empty(), "disabled source");
  model.input(6, true);
  model.route_write(6, Route::fixed(41, 5));
  expect_true(model.take().empty(), "edge source enabled while high");

  // level sources and completion
  model.route_write(7, Route::fixed(42, 200, true));
  model.input(7, true);
  messages = model.take();
  expect_true(messages.size() == 1 && model.outstanding(7), "level source raises once");
  model.input(7, true);
  expect_true(model.take().empty(), "no second message while outstanding");
  expect_true(model.complete(claim_result(42, 201)) == 0 &&
                  model.complete(claim_result(43, 200)) == 0,
              "non-matching COMPLETE");
  expect_true(model.outstanding_source(claim_result(42, 200)) == 7, "outstanding source found");
  expect_true(model.complete(claim_result(42, 200)) == 1 && model.take().size() == 1,
              "matching COMPLETE re-arms a high source");
  model.input(7, false);
  model.complete(claim_result(42, 200));
  expect_true(!model.outstanding(7) && model.take().empty(), "low source ends");
  model.input(7, true);
  model.take();
  model.route_write(7, Route::fixed(42, 200, true));
  expect_true(model.take().size() == 1, "ROUTE write ends the message and a high source raises");
  model.route_write(8, Route::fixed(42, 200, true));
  model.input(8, true);
  model.take();
  expect_true(model.complete(claim_result(42, 200)) == 2 && model.take().size() == 2,
              "one COMPLETE ends two sources");

  // landing sets the pending bit in the core model
  std::vector<WriteBeat> ones(WORDS, WriteBeat{~0ull, 0xFF});
  core.register_write(AddrPhase{42 * BC_PAGE_BYTES + BC_RG_ENABLE(0), WORDS - 1, 3, BURST_INCR},
                      ones);
  core.register_write(AddrPhase{42 * BC_PAGE_BYTES + BC_RG_DELIVER, 0, 2, BURST_INCR},
                      {WriteBeat{1, 0x0F}});
  WiredMessage landed;
  landed.file = 42;
  landed.identity = 200;
  model.land(landed);
  expect_true(core.line(42) && best_identity(core.file(42), core.geometry()) == 200,
              "landed message pending");

  // steering
  WiredModel steer;
  std::vector<bool> awake(NUM_CORES, true), waking(NUM_CORES, false);
  steer.awake = [&](unsigned core_number) { return bool(awake[core_number]); };
  steer.waking = [&](unsigned core_number) { return bool(waking[core_number]); };
  steer.core_set_write(2, 0, (1u << 3) | (1u << 5) | (1u << 9));
  steer.route_write(10, Route::steered(2, 1, 50));
  std::vector<unsigned> picks;
  for (int n = 0; n < 4; ++n) {
    steer.pulse(10);
    picks.push_back(steer.take()[0].core);
  }
  expect_true(picks == std::vector<unsigned>({3, 5, 9, 3}), "round robin over awake members");
  awake.assign(NUM_CORES, false);
  steer.pulse(10);
  steer.pulse(10);
  messages = steer.take();
  expect_true(messages[0].core == 3 && messages[1].core == 3 && messages[0].slot == 13,
              "sleeping set keeps the core picked before");
  waking[9] = true;
  steer.pulse(10);
  expect_true(steer.take()[0].core == 9, "waking member preferred");
  waking[9] = false;
  awake[5] = true;
  steer.pulse(10);
  expect_true(steer.take()[0].core == 5, "awake member preferred over the pointer");
  awake.assign(NUM_CORES, false);
  steer.core_set_write(2, 0, 1u << 3);
  steer.pulse(10);
  expect_true(steer.take()[0].core == 3, "pointer not a member, first member");

  // dropped messages
  steer.route_write(11, Route::steered(4, 0, 60, true));
  unsigned pointer = steer.pointer(4);
  steer.input(11, true);
  messages = steer.take();
  expect_true(messages.size() == 1 && messages[0].dropped && steer.drop_count() == 1 &&
                  steer.pointer(4) == pointer,
              "empty set drops and counts, pointer kept");
  steer.complete(0);
  steer.input(11, true);
  expect_true(steer.take().empty() && steer.outstanding(11), "dropped level message outstanding");
  steer.core_set_write(4, 3, 1u << 31);
  steer.route_write(11, Route::steered(4, 0, 60, true));
  messages = steer.take();
  expect_true(messages.size() == 1 && messages[0].core == 127 && messages[0].slot == 508,
              "ROUTE write ends a dropped message");
  steer.apb_write(wired::DROP_COUNT, 0);
  expect_true(steer.drop_count() == 0, "WIRED_DROP_COUNT cleared by a write");

  // power checker: a clean wake handshake and Q-Channel denial raise nothing. The
  // block acts on views of the power inputs two cycles old.
  PowerScript clean;
  clean.run(3);
  clean.sample.line[1] = true;
  clean.sample.awake[1] = false;
  clean.sample.qactive = true;
  clean.run(4);
  clean.sample.wake_req[1] = true;
  clean.run(5);
  clean.sample.wake_ack[1] = true;
  clean.sample.awake[1] = true;
  clean.run(3);
  clean.sample.wake_req[1] = false;
  clean.sample.qactive = false;
  clean.run(2);
  clean.sample.wake_ack[1] = false;
  clean.sample.qreqn = false;
  clean.run(3);
  clean.sample.qdeny = true;
  clean.run(3);
  clean.sample.qreqn = true;
  clean.run(3);
  clean.sample.qdeny = false;
  clean.run(3);
  expect_true(clean.errors() == 0 && clean.checker.denied() == 1 &&
                  clean.checker.wake_requests() == 1,
              "clean handshakes pass the power checker");
  if (clean.errors()) bench.note("%s", clean.checker.errors()[0].c_str());

  PowerScript stray;
  stray.run(2);
  stray.sample.wake_req[2] = true;
  stray.sample.qactive = true;
  stray.run(1);
  expect_true(stray.errors() == 1, "request without a cause flagged");

  // an open request keeps o_qactive high, also once the core is awake again
  PowerScript hidden;
  hidden.run(3);
  hidden.sample.line[1] = true;
  hidden.sample.awake[1] = false;
  hidden.sample.qactive = true;
  hidden.run(3);
  hidden.sample.wake_req[1] = true;
  hidden.sample.awake[1] = true;
  hidden.run(3);
  hidden.sample.qactive = false;
  hidden.run(1);
  expect_true(hidden.errors() == 1, "o_qactive low with a wake request open flagged");

  // a request that rises against a late acknowledge falls once it is in the view
  PowerScript late;
  late.run(3);
  late.sample.line[3] = true;
  late.sample.awake[3] = false;
  late.sample.qactive = true;
  late.run(2);
  late.sample.wake_ack[3] = true;
  late.run(1);
  late.sample.wake_req[3] = true;
  late.sample.line[3] = false;
  late.run(2);
  late.sample.wake_req[3] = false;
  late.sample.wake_ack[3] = false;
  late.run(2);
  const size_t late_errors = late.errors();
  late.sample.wake_ack[3] = true;
  late.sample.line[3] = true;
  late.run(1);
  late.sample.wake_req[3] = true;
  late.sample.line[3] = false;
  late.run(3);
  expect_true(late_errors == 0 && late.errors() == 1,
              "late acknowledge: 2 cycles of request pass, 3 flagged");

  // the clock stays running from the rise of i_qreqn until o_qacceptn has risen
  PowerScript stop;
  stop.run(2);
  stop.sample.qreqn = false;
  stop.run(3);
  stop.sample.qacceptn = false;
  stop.run(1);
  stop.sample.clock_running = false;
  stop.run(2);
  const size_t stop_errors = stop.errors();
  stop.sample.qreqn = true;
  stop.run(1);
  expect_true(stop_errors == 0 && stop.errors() == 1,
              "clock stopped while quiescent passes, with i_qreqn high flagged");

  // the view of i_core_awake is still high one cycle after the input fell
  PowerScript early;
  early.run(3);
  early.sample.line[2] = true;
  early.sample.qactive = true;
  early.run(1);
  early.sample.awake[2] = false;
  early.run(1);
  early.sample.wake_req[2] = true;
  early.run(1);
  expect_true(early.errors() == 1, "request ahead of the awake view flagged");

  PowerScript stuck;
  stuck.sample.line[0] = true;
  stuck.sample.awake[0] = false;
  stuck.sample.qactive = true;
  stuck.run(6);
  expect_true(stuck.errors() > 0, "missing request flagged");

  PowerScript eager;
  eager.run(2);
  eager.sample.qactive = true;
  eager.sample.qreqn = false;
  eager.run(1);
  eager.sample.any_ready = true;
  eager.run(2);
  eager.run(1);
  eager.sample.any_ready = false;
  eager.sample.qacceptn = false;
  eager.run(1);
  eager.sample.qactive = false;
  eager.sample.any_valid = true;
  eager.run(1);
  expect_true(eager.errors() == 3,
              "ready after edge Q + 2 of a request, a hasty accept and o_qactive low");

  PowerScript hasty;
  hasty.run(2);
  hasty.sample.qreqn = false;
  hasty.run(2);
  hasty.sample.qdeny = true;
  hasty.run(1);
  expect_true(hasty.errors() == 1, "denial before the view of i_qreqn fell flagged");

  // i_qreqn raised in the first cycle that shows the acceptance
  PowerScript quick;
  quick.run(2);
  quick.sample.qreqn = false;
  quick.run(3);
  quick.sample.qacceptn = false;
  quick.sample.qreqn = true;
  quick.run(3);
  quick.sample.qacceptn = true;
  quick.run(2);
  expect_true(quick.errors() == 0 && quick.checker.accepted() == 1,
              "exit requested with the acceptance passes");

  PowerScript silent;
  silent.run(2);
  silent.sample.qreqn = false;
  silent.run(8);
  expect_true(silent.errors() == 1, "unanswered request flagged once");

  bench.note("%u checks of route decoding, refusals, edge and level sources, completion, "
             "steering, drops and the power checker",
             checks);
}

// ROUTE, CORE_SET and WIRED_DROP_COUNT through the configuration port
BC_TEST(wired_route_map, 200000) {
  WiredBench wired(bench);
  wired.start();
  // the configuration monitor checks every answer against the model
  auto read_check = [&](uint16_t addr, const char *) { bench.apb_read(addr); };
  auto write_check = [&](uint16_t addr, uint32_t value, const char *) {
    bench.apb_write(addr, value);
  };

  // reset values
  for (unsigned source = 0; source < NUM_WIRED; source += 17)
    read_check(uint16_t(wired::ROUTE_BASE + 4 * source), "ROUTE");
  for (unsigned set = 0; set < 16; ++set)
    read_check(uint16_t(wired::CORE_SET_BASE + 16 * set), "CORE_SET");
  read_check(wired::DROP_COUNT, "WIRED_DROP_COUNT");

  // random entries with every field, disabled ones with identity 0 included
  unsigned refused = 0;
  for (int n = 0; n < 600; ++n) {
    unsigned source = unsigned(bench.rng() % NUM_WIRED);
    uint32_t value = uint32_t(bench.rng());
    if (n % 5 == 0) value &= ~(0x3FFu << 4);
    if (n % 7 == 0) value &= ~wired::ENABLE;
    uint16_t addr = uint16_t(wired::ROUTE_BASE + 4 * source);
    write_check(addr, value, "ROUTE");
    read_check(addr, "ROUTE");
  }
  for (unsigned source : {0u, 1u, 254u, 255u}) {
    uint16_t addr = uint16_t(wired::ROUTE_BASE + 4 * source);
    write_check(addr, Route::fixed(511, 1023, true, true), "ROUTE");
    write_check(addr, wired::ENABLE | wired::STEER | (0xFu << 16) | (3u << 20), "ROUTE");
    write_check(addr, 0, "ROUTE");
    read_check(addr, "ROUTE");
  }

  // core sets
  for (int n = 0; n < 200; ++n) {
    unsigned set = unsigned(bench.rng() % 16);
    unsigned word = unsigned(bench.rng() % 4);
    uint16_t addr = uint16_t(wired::CORE_SET_BASE + 16 * set + 4 * word);
    write_check(addr, uint32_t(bench.rng()), "CORE_SET");
    read_check(addr, "CORE_SET");
  }
  for (unsigned set = 0; set < 16; ++set)
    for (unsigned word = 0; word < 4; ++word)
      read_check(uint16_t(wired::CORE_SET_BASE + 16 * set + 4 * word), "CORE_SET");

  // indices out of range and misaligned addresses
  for (uint16_t addr : {uint16_t(0x4400), uint16_t(0x4FFC), uint16_t(0x4002), uint16_t(0x4001),
                        uint16_t(0x3100), uint16_t(0x3FFC), uint16_t(0x3003)}) {
    write_check(addr, 0x11, "window");
    read_check(addr, "window");
  }
  write_check(wired::DROP_COUNT, 5, "WIRED_DROP_COUNT");
  read_check(wired::DROP_COUNT, "WIRED_DROP_COUNT");
  refused = unsigned(wired.cfg.refused);
  bench.check(wired.cfg.reads > 800 && refused > 50, "monitor saw %llu reads and %u refusals",
              (unsigned long long)wired.cfg.reads, refused);
  bench.note("%llu writes and %llu reads of ROUTE, CORE_SET and WIRED_DROP_COUNT checked, "
             "%u refused with PSLVERR",
             (unsigned long long)wired.cfg.writes, (unsigned long long)wired.cfg.reads, refused);
}

// every edge source rises in one cycle, and each message is delivered exactly once
BC_TEST(wired_edge_all, 400000) {
  WiredBench wired(bench);
  wired.start();
  // below full size several sources share a file, each with its own identity
  auto file_of_source = [](unsigned source) { return fold(2 * source); };
  auto identity_of_source = [](unsigned source) { return 1 + (source * 37) % 1023; };
  for (unsigned source = 0; source < NUM_WIRED; ++source) {
    wired.enable(file_of_source(source));
    wired.route(source, Route::fixed(file_of_source(source), identity_of_source(source)));
  }
  bench.drain();
  bench.step(8);
  wired.scoring.settle_after = 600;
  for (unsigned source = 0; source < NUM_WIRED; ++source) wired.devices.set(source, true);
  auto messages = wired.settle(2000);
  expect_messages(bench, messages, NUM_WIRED, "every edge");

  unsigned lines = 0, claimed = 0;
  for (unsigned source = 0; source < NUM_WIRED; ++source) {
    unsigned file = file_of_source(source);
    lines += bench.irq(file);
    bench.check(bench.irq(file) == wired.expect.line(file), "line of slot %u is %d", file,
                bench.irq(file));
    auto results = wired.claim_all(file);
    claimed += unsigned(results.size());
  }
  bench.check(claimed == NUM_WIRED, "%u identities claimed for %u edges", claimed, NUM_WIRED);

  // a late duplicate would set a bit again
  bench.step(500);
  unsigned late = 0;
  for (unsigned source = 0; source < NUM_WIRED; ++source) late += bench.irq(file_of_source(source));
  bench.check(late == 0, "%u lines asserted again after every identity was claimed", late);
  for (unsigned source = 0; source < NUM_WIRED; source += 15) wired.claim(file_of_source(source));

  // latency of one edge to an idle file, and of a pulse shorter than a cycle
  unsigned worst = 0;
  for (int round = 0; round < 16; ++round) {
    unsigned source = unsigned(bench.rng() % NUM_WIRED);
    unsigned file = file_of_source(source);
    wired.devices.set(source, false);
    bench.step(20);
    uint64_t edge = bench.cycle;
    if (round % 2)
      wired.devices.pulse(source, 1 + unsigned(bench.rng() % 3));
    else
      wired.devices.short_pulse(source);
    bench.check(wait_line(bench, file, true, 60), "line of slot %u not asserted after an edge",
                file);
    worst = std::max(worst, unsigned(bench.cycle - edge));
    wired.settle(5);
    wired.claim(file);
    wired.devices.set(source, false);
  }
  bench.measure("cycles from an edge to the line", worst, wired::FIXED_LINE_BOUND, true);
  bench.note("%u edges in one cycle, %u lines asserted, %u identities claimed once each, "
             "16 single edges",
             NUM_WIRED, lines, claimed);
}

// a level source stays outstanding until COMPLETE and re-arms while its input is high
BC_TEST(wired_level_rearm, 400000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned file = fold(6), other_slot = fold(301), source = 40 % NUM_WIRED, identity = 333;
  wired.enable(file);
  wired.enable(other_slot);
  bench.drain();
  wired.route(source, Route::fixed(file, identity, true));
  bench.step(8);

  wired.devices.set(source, true);
  wired.settle(60);
  uint32_t result = wired.claim(file);
  bench.check(result == claim_value(file, identity), "first claim 0x%08x", result);

  // no second message while outstanding, whatever is completed elsewhere
  wired.complete(file, claim_value(file, identity + 1));
  wired.complete(file, claim_value(file + 1, identity));
  wired.complete(file, 0);
  bench.step(100);
  bench.check(!bench.irq(file), "line asserted while the message is outstanding");
  wired.settle(0);
  wired.claim(file);

  // completion on another slot's page re-arms the source, which is still high
  unsigned re_arms = 0, worst = 0;
  for (int round = 0; round < 6; ++round) {
    TxnPtr txn = wired.complete(round % 2 ? other_slot : file, result);
    bench.check(wait_line(bench, file, true, 80), "round %d: no new message after COMPLETE",
                round);
    worst = std::max(worst, unsigned(bench.cycle - txn->resp_cycle));
    wired.settle(10);
    result = wired.claim(file);
    ++re_arms;
  }
  bench.measure("cycles from COMPLETE to the line of a re-armed source", worst,
                wired::FIXED_LINE_BOUND, true);

  // the device is serviced before the completion: no further message
  wired.devices.set(source, false);
  bench.step(wired::FALL_BEFORE_COMPLETE + 2);
  wired.complete(file, result);
  bench.step(200);
  bench.check(!bench.irq(file), "line asserted after the device was serviced");
  wired.settle(0);
  wired.claim(file);

  // two sources with one identity end with one COMPLETE and both re-arm
  const unsigned second = 41 % NUM_WIRED;
  wired.route(second, Route::fixed(file, identity, true));
  bench.step(8);
  wired.devices.set(source, true);
  wired.devices.set(second, true);
  auto messages = wired.settle(80);
  expect_messages(bench, messages, 2, "two level sources");
  result = wired.claim(file);
  wired.complete(file, result);
  messages = wired.settle(80);
  expect_messages(bench, messages, 2, "both re-armed");
  wired.claim(file);

  // a ROUTE write and a disable end the message
  wired.route(source, Route::fixed(file, identity, true));
  bench.step(wired::FALL_BEFORE_COMPLETE);
  wired.route(second, 0);
  messages = wired.settle(80);
  expect_messages(bench, messages, 1, "ROUTE rewrite of a high source");
  wired.claim(file);
  wired.route(source, 0);
  wired.route(source, Route::fixed(file, identity, true));
  messages = wired.settle(80);
  expect_messages(bench, messages, 1, "disable and enable of a high source");
  wired.claim(file);
  wired.devices.set(source, false);
  wired.devices.set(second, false);
  bench.step(wired::FALL_BEFORE_COMPLETE + 2);
  wired.complete(file, claim_value(file, identity));
  bench.step(100);
  bench.check(!bench.irq(file), "line asserted at the end");
  bench.note("level source held until COMPLETE, %u re-arms, 3 non-matching completions, "
             "two sources ended by one COMPLETE, ROUTE write and disable",
             re_arms);
}

// disabled sources are ignored, inverted sources trigger on a low input
BC_TEST(wired_disabled_inverted, 400000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned file = fold(130);
  const unsigned disabled = std::min(32u, NUM_WIRED);
  wired.enable(file);
  bench.drain();

  // disabled sources with and without an entry
  for (unsigned source = 0; source < disabled; ++source)
    if (source % 2) wired.route(source, Route::fixed(file, 500 + source) & ~wired::ENABLE);
  for (int n = 0; n < 20; ++n) {
    for (unsigned source = 0; source < disabled; ++source) wired.devices.set(source, n % 2 == 0);
    bench.step(10);
    wired.devices.short_pulse(unsigned(bench.rng() % disabled));
  }
  wired.settle(100);
  bench.check(!bench.irq(file), "line asserted by disabled sources");
  wired.claim(file);

  // inverted edge: the input falls
  const unsigned edge_source = 60 % NUM_WIRED, level_source = 61 % NUM_WIRED;
  wired.devices.set(edge_source, true);
  bench.step(4);
  wired.route(edge_source, Route::fixed(file, 20, false, true));
  bench.step(wired::ENABLE_WINDOW + 4);
  wired.devices.set(edge_source, true);
  auto messages = wired.settle(60);
  expect_messages(bench, messages, 0, "inverted edge source, input high");
  wired.devices.set(edge_source, false);
  messages = wired.settle(60);
  expect_messages(bench, messages, 1, "inverted edge source, input falls");
  bench.check(wired.claim(file) == claim_value(file, 20), "inverted edge not delivered");

  // inverted level: enabled with the input low raises at once
  wired.route(level_source, Route::fixed(file, 21, true, true));
  messages = wired.settle(60);
  expect_messages(bench, messages, 1, "inverted level source with its input low");
  uint32_t result = wired.claim(file);
  wired.devices.set(level_source, true);
  bench.step(wired::FALL_BEFORE_COMPLETE + 2);
  wired.complete(file, result);
  messages = wired.settle(60);
  expect_messages(bench, messages, 0, "inverted level source after its input rose");
  wired.devices.set(level_source, false);
  messages = wired.settle(60);
  expect_messages(bench, messages, 1, "inverted level source low again");
  wired.claim(file);
  wired.claim(file);
  bench.note("%u disabled sources toggled and pulsed, inverted edge and level sources", disabled);
}

// route entries rewritten while a source fires; a message near a write may take either entry,
// which the scoreboard follows, and the test keeps its own books as well
BC_TEST(wired_route_traffic, 600000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned source = 77;
  const std::vector<uint32_t> entries = {Route::fixed(20, 100), Route::fixed(21, 200),
                                         Route::fixed(22, 300), Route::steered(3, 2, 400)};
  wired.core_set(3, {10, 11});
  for (unsigned slot : {20u, 21u, 22u, 42u, 46u, 30u, 31u, 32u, 33u}) wired.enable(slot);
  bench.drain();

  // other sources keep the path into the banks busy
  std::set<std::pair<unsigned, unsigned>> allowed = {{20, 100}, {21, 200}, {22, 300},
                                                     {42, 400}, {46, 400}};
  for (unsigned other = 0; other < 4; ++other) {
    wired.route(78 + other, Route::fixed(30 + other, 5 + other));
    allowed.insert({30 + other, 5 + other});
    wired.devices.edge_sources.push_back(78 + other);
  }
  wired.devices.edge_per_mille = 30;
  wired.devices.min_spacing = 64;
  std::map<std::pair<unsigned, unsigned>, std::vector<uint64_t>> claims;
  WiredCores cores(bench, wired.model, wired.devices);
  cores.slots = {20, 21, 22, 42, 46, 30, 31, 32, 33};
  cores.per_mille = 300;
  cores.on_claim = [&](unsigned, uint32_t result, uint64_t cycle) {
    if (identity_of(result)) claims[{file_of(result), identity_of(result)}].push_back(cycle);
  };
  bench.agents.push_back(&cores);

  // edges at random, entry writes at random, refused entries among them
  struct Edge {
    uint64_t cycle;
    uint32_t entry;
    bool clean;
  };
  std::vector<Edge> edges;
  std::vector<uint64_t> write_cycles;
  uint32_t current = entries[0];
  wired.route(source, current);
  uint64_t last_write_done = bench.cycle;
  unsigned writes = 0, refused = 0;
  uint64_t end = bench.cycle + 20000;
  while (bench.cycle < end) {
    if (bench.apb.idle() && bench.rng() % 60 == 0) {
      bool bad = bench.rng() % 5 == 0;
      uint32_t value = bad ? (entries[bench.rng() % 4] & ~(0x3FFu << 4)) : entries[bench.rng() % 4];
      ApbPtr txn = bench.apb_post(true, uint16_t(wired::ROUTE_BASE + 4 * source), value);
      txn->on_done = [&, value, bad](ApbTxn &done) {
        bench.check(done.slverr == bad, "ROUTE write 0x%08x answered %s", value,
                    done.slverr ? "PSLVERR" : "OKAY");
        if (bad) ++refused;
        if (!done.slverr) current = value;
        last_write_done = done.done_cycle;
        write_cycles.push_back(done.done_cycle);
        ++writes;
      };
    }
    if (!wired.devices.input(source) && bench.cycle - wired.devices.last_rise(source) >= 10 &&
        bench.rng() % 8 == 0) {
      wired.devices.pulse(source, 2);
      bool clean = bench.apb.idle() && bench.cycle > last_write_done + 1;
      edges.push_back({bench.cycle, current, clean});
    }
    bench.step();
  }
  wired.devices.edge_per_mille = 0;
  bench.drain();
  bench.step(200);
  bench.agents.pop_back();
  for (unsigned slot : cores.slots) {
    for (unsigned n = 0; n < 4; ++n) {
      uint32_t result = claim_now(bench, slot);
      if (!identity_of(result)) break;
      claims[{file_of(result), identity_of(result)}].push_back(bench.cycle);
    }
  }

  // never a mix of two entries, and an edge clear of any write reaches its own target
  for (auto &entry : claims)
    bench.check(allowed.count(entry.first) != 0, "claim of identity %u from file %u mixes entries",
                entry.first.second, entry.first.first);
  // a message can wait for its grant, so a write soon after an edge may still change its target
  unsigned clean = 0, found = 0;
  for (const Edge &edge : edges) {
    bool write_after = false;
    for (uint64_t done : write_cycles)
      write_after |= done >= edge.cycle && done <= edge.cycle + 40;
    if (!edge.clean || write_after) continue;
    Route route = Route::decode(edge.entry);
    ++clean;
    bool seen = false;
    for (auto &entry : claims) {
      if (entry.first.second != route.identity) continue;
      if (!route.steer && entry.first.first != route.file) continue;
      for (uint64_t cycle : entry.second) seen |= cycle > edge.cycle;
    }
    found += seen;
    bench.check(seen, "edge at cycle %llu to identity %u was never claimed",
                (unsigned long long)edge.cycle, route.identity);
  }
  bench.note("%zu edges (%u clear of writes, %u of them claimed), %u ROUTE writes, %u refused",
             edges.size(), clean, found, writes, refused);
}

// steered messages to an empty core set are dropped and counted
BC_TEST(wired_drop, 300000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned edge_source = 90 % NUM_WIRED, level_source = 91 % NUM_WIRED;
  const unsigned set = 7 % NUM_CORE_SETS, core = 64 % NUM_CORES, slot = core * FILES_PER_CORE + 2;
  wired.route(edge_source, Route::steered(set, 1, 11));
  wired.route(level_source, Route::steered(set, 2, 12, true));
  bench.step(8);
  for (int n = 0; n < 5; ++n) {
    wired.devices.pulse(edge_source, 2);
    bench.step(30);
  }
  wired.devices.set(level_source, true);
  wired.settle(200);
  bool slverr = false;
  uint32_t drops = bench.apb_read(wired::DROP_COUNT, &slverr);
  bench.check(drops == wired.model.drop_count() && drops == 6, "WIRED_DROP_COUNT %u, expected %u",
              drops, wired.model.drop_count());

  // the dropped level message stays outstanding until its entry is written
  wired.core_set(set, {core});
  wired.enable(slot);
  bench.drain();
  wired.complete(0, 0);
  wired.settle(200);
  bench.check(!bench.irq(slot), "dropped level message raised again");
  wired.route(level_source, Route::steered(set, 2, 12, true));
  wired.settle(100);
  bench.check(wired.claim(slot) == claim_value(slot, 12),
              "level source not re-raised after its ROUTE write");
  bench.apb_write(wired::DROP_COUNT, 0);
  drops = bench.apb_read(wired::DROP_COUNT);
  bench.check(drops == 0, "WIRED_DROP_COUNT %u after a clear", drops);
  bench.note("5 edges and 1 level message dropped and counted, level source re-raised by its "
             "ROUTE write");
}

// the claim result names the file, so a completion after a swap still matches
BC_TEST(wired_swap_complete, 300000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned first = fold(4 * 9 + 1), second = fold(4 * 20 + 3), source = 150 % NUM_WIRED;
  const unsigned identity = 44;
  wired.enable(first);
  wired.enable(second);
  bench.drain();
  wired.route(source, Route::fixed(first, identity, true));
  bench.step(8);
  wired.devices.set(source, true);
  wired.settle(60);
  uint32_t result = wired.claim(first);
  bench.check(result == claim_value(first, identity), "claim before the swap 0x%08x", result);

  // the files trade slots, and the old core completes on its own page
  uint32_t swap = first | (second << 16);
  bool accepted = bench.apb_write(BC_CFG_SWAP, swap);
  bool expected = wired.expect.apb_write(BC_CFG_SWAP, swap);
  bench.check(accepted && expected, "SWAP refused");
  bench.run_until([&] { return (bench.apb_read(BC_CFG_STATUS) & 2) == 0; }, 2000,
                  "swap not finished");
  wired.complete(first, result);
  wired.settle(100);
  bench.check(bench.irq(second), "the slot now holding file %u has no line", first);
  bench.check(!bench.irq(first), "the old slot shows the re-armed message");
  uint32_t after = claim_now(bench, second);
  bench.check(after == claim_value(first, identity), "claim after the swap 0x%08x", after);
  wired.devices.set(source, false);
  bench.step(wired::FALL_BEFORE_COMPLETE + 2);
  TxnPtr txn = bench.rg_write32(first, BC_RG_COMPLETE, after);
  bench.wait(txn);
  bench.step(100);
  bench.check(!bench.irq(first) && !bench.irq(second), "a line asserted after the last COMPLETE");
  bench.note("level message claimed in slot %u, files swapped, COMPLETE from the old slot "
             "re-armed it into slot %u",
             first, second);
}

// wired traffic mixed with doorbells and claims
BC_TEST(wired_mixed_random, 2000000) {
  WiredBench wired(bench);
  wired.start();
  wired.scoring.settle_after = 600;
  bench.set_backpressure(70);
  // cores named for the full size are folded into the cores built
  std::vector<unsigned> served, slots;
  for (unsigned core : {0u, 5u, 21u, 40u, 77u, 127u})
    if (std::find(served.begin(), served.end(), core % NUM_CORES) == served.end())
      served.push_back(core % NUM_CORES);
  for (unsigned core : served)
    for (unsigned slot = 0; slot < FILES_PER_CORE; ++slot)
      slots.push_back(core * FILES_PER_CORE + slot);
  for (unsigned slot : slots) wired.enable(slot);
  bench.drain();

  // edge and level sources to fixed files and to two core sets of the same cores
  std::vector<unsigned> edge_sources, level_sources;
  wired.core_set(1, {0 % NUM_CORES, 21 % NUM_CORES, 77 % NUM_CORES});
  if (NUM_CORE_SETS > 2) wired.core_set(2, {5 % NUM_CORES, 40 % NUM_CORES, 127 % NUM_CORES});
  for (unsigned source = 0; source < std::min(48u, NUM_WIRED); ++source) {
    unsigned slot = slots[source % slots.size()];
    unsigned identity = 1 + (source * 53) % 1000;
    bool level = source % 3 == 0;
    // one steered source per set, so the model raises its messages in the design's order
    uint32_t entry = source == 7 || source == 15
                         ? Route::steered(source == 7 ? 1 : 2, source % 4, identity, level)
                         : Route::fixed(slot, identity, level);
    wired.route(source, entry);
    (level ? level_sources : edge_sources).push_back(source);
  }
  bench.step(8);

  // doorbell identities never meet those of the sources
  SetLedger ledger;
  MeshMaster mesh(bench);
  mesh.enabled = true;
  mesh.rate_pct = 40;
  mesh.pick_file = [&] { return slots[bench.rng() % slots.size()]; };
  mesh.pick_identity = [&](unsigned file) {
    uint32_t identity = uint32_t(1001 + bench.rng() % 23);
    ledger.set(file, identity, bench.cycle);
    return identity;
  };
  uint64_t doorbells = 0;
  WiredCores cores(bench, wired.model, wired.devices);
  cores.slots = slots;
  cores.per_mille = 150;
  cores.keep_high_pct = 30;
  cores.on_claim = [&](unsigned, uint32_t result, uint64_t cycle) {
    ledger.claimed(result, cycle);
  };
  // an edge that finds its source's message still waiting merges with it, so edges are spaced
  // wider than any wait for the path into the banks
  wired.devices.edge_sources = edge_sources;
  wired.devices.edge_per_mille = 8;
  wired.devices.min_spacing = 64;
  // the ledger takes every doorbell as a set, so no file is closed to remote ones
  RemoteMesh remote(bench, mesh);
  remote.toggle_per_mille = 0;
  bench.agents = {&wired.devices, &wired.wake, &wired.qchannel, &mesh, &remote, &cores};

  uint64_t messages = 0;
  size_t seen = 0;
  uint64_t end = bench.cycle + 30000;
  while (bench.cycle < end) {
    if (bench.rng() % 400 == 0) {
      unsigned source = level_sources[bench.rng() % level_sources.size()];
      wired.devices.set(source, true);
    }
    bench.step();
    for (; seen < wired.scoring.messages.size(); ++seen) {
      const WiredMessage &message = wired.scoring.messages[seen];
      if (message.dropped) continue;
      ledger.set(message.file, message.identity, message.cycle);
      ++messages;
    }
  }
  mesh.enabled = false;
  wired.devices.edge_per_mille = 0;
  bench.drain(50000);
  bench.step(300);
  bench.agents = {&wired.devices, &wired.wake, &wired.qchannel};

  for (auto &entry : bench.db_okay_by_file) doorbells += entry.second.size();
  for (auto &entry : bench.rd_okay_by_file) doorbells += entry.second.size();
  const unsigned lost = ledger.check(bench, slots);
  bench.note("%llu wired messages, %llu doorbells, %llu claims, %llu completions, %u lost",
             (unsigned long long)messages, (unsigned long long)doorbells,
             (unsigned long long)cores.claims, (unsigned long long)cores.completes, lost);
}

namespace {

// Edges alone in the gateway open the windows of a moderated file, which is
// released by an urgent identity, by its timer and by a count of two edges,
// while doorbells run to the other files of its bank. Each message has
// reached the bank router 12 cycles after its edge, or 16 for a steered one,
// and one more for a doorbell that the router takes ahead of it. The line must
// rise within the bound of Moderation counted from 2 cycles later for a bank
// restart, plus the queue wait of 14 sets ahead.
void edge_releases(Bench &bench, bool steered) {
  WiredBench wired(bench);
  wired.start();
  const unsigned files_per_bank = NUM_FILES / NUM_BANKS;
  const unsigned bank = unsigned(bench.rng() % NUM_BANKS);
  const unsigned held = files_in_bank(bank, unsigned(bench.rng() % files_per_bank));
  std::vector<unsigned> others;
  for (unsigned index = 0; index < files_per_bank; ++index)
    if (files_in_bank(bank, index) != held) others.push_back(files_in_bank(bank, index));
  wired.enable(held);
  for (unsigned file : others) enable_all(bench, file);
  bench.drain();
  const unsigned prescale = 3;
  bench.check(bench.apb_write(uint16_t(BC_CFG_MOD_PRESCALE), prescale), "MOD_PRESCALE refused");
  const unsigned source = 1;
  const unsigned core_set = 0;
  if (steered) wired.core_set(core_set, {held / FILES_PER_CORE});
  const uint64_t to_router = wired::QUEUE_BOUND + 1 +
                             (steered ? wired::STEERED_LINE_BOUND - wired::FIXED_LINE_BOUND : 0);

  MeshMaster mesh(bench);
  mesh.rate_pct = 50;
  mesh.pick_file = [&] { return others[bench.rng() % others.size()]; };
  bench.agents.push_back(&mesh);
  mesh.enabled = true;

  // the scoreboard's bounds of the ENABLE writes ahead have to pass first
  bench.step(1600);

  const uint64_t queue_wait = 14 * 2;
  const char *const kinds[] = {"urgent", "timer", "count"};
  double worst_margin[3] = {-1e9, -1e9, -1e9};
  uint64_t latest[3] = {};
  for (unsigned round = 0; round < 18; ++round) {
    const unsigned kind = round % 3;
    const unsigned timer = 2 + unsigned(bench.rng() % 12);
    const unsigned urgency = 64 + unsigned(bench.rng() % 64);
    ModerationSettings settings{0, 2, 0};
    if (kind == 0) settings = {urgency, 15, 0};
    if (kind == 1) settings = {0, 0, timer};
    bench.check(bench.apb_write(uint16_t(BC_CFG_MODERATION(held)), settings.to_register()),
                "MODERATION of file %u refused", held);

    // one edge, or two far enough apart for each to be alone in the gateway
    const unsigned edges = kind == 2 ? 2 : 1;
    uint64_t raised = 0;
    bool high_early = false;
    for (unsigned n = 0; n < edges; ++n) {
      uint32_t identity = uint32_t(128 + 64 * n + bench.rng() % 64);
      if (kind == 0) identity = uint32_t(1 + bench.rng() % (urgency - 1));
      wired.route(source, steered ? Route::steered(core_set, held % FILES_PER_CORE, identity)
                                  : Route::fixed(held, identity));
      bench.step(wired::ENABLE_WINDOW + 2);
      const size_t before = wired.scoring.messages.size();
      wired.devices.pulse(source, 2);
      bench.run_until([&] { return wired.scoring.messages.size() > before; }, 50, "edge raised");
      raised = wired.scoring.messages.back().cycle;
      if (n + 1 < edges) {
        for (unsigned step = 0; step < 80; ++step) {
          high_early = high_early || bench.irq(held);
          bench.step();
        }
      }
      wired.devices.set(source, false);
    }
    bench.check(!high_early, "round %u: file %u released after one of two sets", round, held);

    uint64_t earliest = raised + 1;
    uint64_t due = raised + to_router + 2 + queue_wait + LINE_BOUND_CYCLES - 1 + files_per_bank;
    if (kind == 0) earliest = 0;
    if (kind == 1) {
      earliest = raised + uint64_t(timer - 1) * (prescale + 1) + 2;
      due += uint64_t(timer) * (prescale + 1) + files_per_bank;
    }
    uint64_t high = 0;
    while (bench.cycle <= due + 100 && high == 0) {
      if (bench.irq(held)) high = bench.cycle;
      bench.step();
    }
    bench.check(high != 0 && high >= earliest && high <= due,
                "round %u (%s release): o_irq[%u] rose at cycle %llu, allowed from %llu to %llu "
                "(last edge raised at %llu)",
                round, kinds[kind], held, (unsigned long long)high, (unsigned long long)earliest,
                (unsigned long long)due, (unsigned long long)raised);
    if (high != 0) {
      worst_margin[kind] = std::max(worst_margin[kind], double(high) - double(due));
      latest[kind] = std::max(latest[kind], high - raised);
    }

    // claims close the window for the next round
    wired.settle(100);
    wired.claim_all(held, 4);
    bench.step(100);
  }
  mesh.enabled = false;
  bench.drain();
  bench.check(bench.apb_write(uint16_t(BC_CFG_MODERATION(held)), 0), "MODERATION refused");
  for (unsigned kind = 0; kind < 3; ++kind) {
    bench.note("6 %s releases by edges, the line up to %llu cycles after the last edge, %.0f "
               "cycles from its bound",
               kinds[kind], (unsigned long long)latest[kind], worst_margin[kind]);
    bench.measure(std::string(kinds[kind]) + " release by edges past its bound", worst_margin[kind],
                  0, true);
  }
}

}  // namespace

BC_TEST(wired_moderated, 400000) { edge_releases(bench, false); }

// the same through a core set whose only member is the core of the file's slot
BC_TEST(wired_moderated_steered, 400000) { edge_releases(bench, true); }

}  // namespace bc
