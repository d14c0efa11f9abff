#include <algorithm>
#include <string>
#include <vector>

#include "limit_common.h"
#include "power_agent.h"

namespace bc {

namespace {

constexpr Port SIDES[] = {Port::Doorbell, Port::Remote};
// a counter shows an event at most 4 cycles after its response
constexpr unsigned COUNTER_DELAY = 5;

uint32_t any_identity(Bench &bench) { return uint32_t(1 + bench.rng() % (NUM_IDS - 1)); }
unsigned any_file(Bench &bench) { return unsigned(bench.rng() % NUM_FILES); }

void step_to(Bench &bench, uint64_t cycle) {
  while (bench.cycle < cycle) bench.step();
}

// An APB transfer that completes in the given cycle. Without wait states and
// gaps the access phase follows the cycle in which the transfer is posted.
ApbPtr apb_at(Bench &bench, bool write, uint16_t addr, uint32_t data, uint64_t done) {
  bench.check(bench.cycle + 1 <= done, "cycle %llu: transfer planned for %llu is too late",
              (unsigned long long)bench.cycle, (unsigned long long)done);
  step_to(bench, done - 1);
  ApbPtr txn = bench.apb_post(write, addr, data);
  bench.wait(txn);
  bench.check(txn->done_cycle == done, "APB %s of 0x%04x completed at %llu, planned for %llu",
              write ? "write" : "read", addr, (unsigned long long)txn->done_cycle,
              (unsigned long long)done);
  return txn;
}

// first cycle, from construction on, in which the line of a slot is high
class RiseWatch {
 public:
  RiseWatch(Bench &bench, unsigned slot) : bench_(bench) {
    if (bench.irq(slot)) first_ = bench.cycle;
    bench.monitors.push_back([this, slot](uint64_t cycle) {
      if (first_ == 0 && bench_.irq(slot)) first_ = cycle;
    });
  }
  RiseWatch(const RiseWatch &) = delete;
  RiseWatch &operator=(const RiseWatch &) = delete;
  ~RiseWatch() { bench_.monitors.pop_back(); }

  uint64_t first(uint64_t limit) {
    for (uint64_t n = 0; n <= limit && first_ == 0; ++n) bench_.step();
    return first_;
  }
  uint64_t seen() const { return first_; }

 private:
  Bench &bench_;
  uint64_t first_ = 0;
};

void claim_empty(Bench &bench, unsigned slot) {
  for (unsigned n = 0; n < 64 && identity_of(claim_now(bench, slot)) != 0; ++n) {
  }
  bench.check(wait_line(bench, slot, false, 80), "cycle %llu: line of slot %u stays high",
              (unsigned long long)bench.cycle, slot);
}

// Writes of a limiter's enable, match and burst against one doorbell of its
// device. A doorbell paired in the write's cycle W or before is decided under
// the old fields and tokens, one paired after W under the new ones, after the
// fill to the new burst at the end of W + 1. Its pairing cycle is not seen,
// but it lies after both handshakes and at least two cycles before the
// response, so the side is known when the later handshake follows W or the
// response comes by W + 2. Between these the test takes either outcome, with
// the token count that goes with it.
struct RaceCase {
  const char *name;
  Limiter before;
  bool match_write;
  Limiter after;
  bool old_okay;
  bool new_okay;
  unsigned old_tokens;
  unsigned new_tokens;
};

enum class Order { Together, AddressFirst, DataFirst };
const char *order_name(Order order) {
  return order == Order::Together ? "together" : order == Order::AddressFirst ? "address first"
                                                                                : "data first";
}

constexpr uint16_t RACE_DEVICE = 0x0A51;
// differs from the device in its low byte only
constexpr uint16_t RACE_NEIGHBOUR = 0x0A60;

Limiter race_limiter(bool enable, uint16_t value, uint16_t mask, unsigned burst) {
  Limiter setting;
  setting.enable = enable;
  setting.value = value;
  setting.mask = mask;
  setting.rate = 0;
  setting.burst = burst;
  return setting;
}

struct RaceTally {
  unsigned exact_old = 0;
  unsigned exact_new = 0;
  unsigned either = 0;
  unsigned either_new = 0;
};

}  // namespace

BC_TEST(limit_write_race, 2000000) {
  start(bench, 100);
  tight(bench);
  remote_open_all(bench);
  const uint16_t D = RACE_DEVICE, N = RACE_NEIGHBOUR;
  const RaceCase cases[] = {
      {"enable cleared", race_limiter(true, D, 0xFFFF, 0), false, race_limiter(false, D, 0xFFFF, 0),
       false, true, 0, 0},
      {"enable cleared with tokens", race_limiter(true, D, 0xFFFF, 16), false,
       race_limiter(false, D, 0xFFFF, 0), true, true, 0, 0},
      {"enable set", race_limiter(false, D, 0xFFFF, 0), false, race_limiter(true, D, 0xFFFF, 0),
       true, false, 0, 0},
      {"match moved away", race_limiter(true, D, 0xFFFF, 0), true, race_limiter(true, N, 0xFFFF, 0),
       false, true, 0, 0},
      {"match moved onto", race_limiter(true, N, 0xFFFF, 0), true, race_limiter(true, D, 0xFFFF, 0),
       true, false, 0, 0},
      {"mask widened", race_limiter(true, N, 0xFFFF, 0), true, race_limiter(true, N, 0xFF00, 0),
       true, false, 0, 0},
      {"burst emptied", race_limiter(true, D, 0xFFFF, 4), false, race_limiter(true, D, 0xFFFF, 0),
       true, false, 0, 0},
      {"burst lowered", race_limiter(true, D, 0xFFFF, 4), false, race_limiter(true, D, 0xFFFF, 2),
       true, true, 2, 1},
      {"burst raised", race_limiter(true, D, 0xFFFF, 0), false, race_limiter(true, D, 0xFFFF, 8),
       false, true, 8, 7},
  };
  const Order orders[] = {Order::Together, Order::AddressFirst, Order::DataFirst};
  std::vector<RaceTally> tallies(sizeof cases / sizeof cases[0]);

  for (Port side : SIDES) {
    unsigned throttled = 0;
    for (size_t index = 0; index < tallies.size(); ++index) {
      const RaceCase &each = cases[index];
      for (Order order : orders) {
        std::string outcomes;
        for (int offset = -4; offset <= 4; ++offset) {
          set_limiter(bench, side, 0, each.before);
          bench.step(4);

          // the doorbell's handshakes, the later one at W + offset
          const uint64_t write_cycle = bench.cycle + 12;
          const uint64_t early = write_cycle - 6, late = uint64_t(int64_t(write_cycle) + offset);
          const unsigned file = any_file(bench);
          TxnPtr set = ring(bench, side, file, any_identity(bench), D, early);
          set->addr_not_before = order == Order::DataFirst ? late : order == Order::AddressFirst ? early : late;
          set->data_not_before = order == Order::AddressFirst ? late : order == Order::DataFirst ? early : late;

          const uint32_t base = window_of(side);
          const uint16_t addr =
              uint16_t(each.match_write ? BC_LIMIT_MATCH(base, 0) : BC_LIMIT_CFG(base, 0));
          ApbPtr write = apb_at(bench, true, addr,
                                each.match_write ? each.after.match() : each.after.cfg(),
                                write_cycle);
          bench.wait(set);
          step_to(bench, std::max(bench.cycle, write->done_cycle + 2));
          const uint32_t tokens = limit_tokens(bench, side, 0);

          const uint64_t W = write->done_cycle, H = handshake_cycle(set), R = set->resp_cycle;
          const bool surely_new = H > W;
          const bool surely_old = R <= W + 2;
          const bool okay = set->resp == RESP_OKAY;
          bench.check(set->resp == RESP_OKAY || set->resp == RESP_SLVERR,
                      "%s, %s: doorbell answered %u", side_name(side), each.name, set->resp);
          bench.check(!(surely_new && surely_old),
                      "%s, %s: handshakes at %llu, response at %llu, less than two cycles apart",
                      side_name(side), each.name, (unsigned long long)H, (unsigned long long)R);
          const bool as_old = okay == each.old_okay && tokens == each.old_tokens;
          const bool as_new = okay == each.new_okay && tokens == each.new_tokens;
          const bool allowed = surely_new ? as_new : surely_old ? as_old : as_old || as_new;
          bench.check(allowed,
                      "%s, %s, %s, offset %d: write at %llu, handshakes %llu and %llu, response "
                      "%s at %llu, LIMIT_TOKENS %u; old fields give %s and %u, new ones %s and %u%s",
                      side_name(side), each.name, order_name(order), offset,
                      (unsigned long long)W, (unsigned long long)set->addr_cycle,
                      (unsigned long long)set->last_data_cycle, okay ? "OKAY" : "SLVERR",
                      (unsigned long long)R, tokens, each.old_okay ? "OKAY" : "SLVERR",
                      each.old_tokens, each.new_okay ? "OKAY" : "SLVERR", each.new_tokens,
                      surely_new ? ", paired after W" : surely_old ? ", paired by W" : "");
          RaceTally &tally = tallies[index];
          if (surely_new) {
            ++tally.exact_new;
            outcomes += 'N';
          } else if (surely_old) {
            ++tally.exact_old;
            outcomes += 'O';
          } else {
            ++tally.either;
            const bool seen_new = as_new && !as_old;
            tally.either_new += seen_new;
            outcomes += seen_new ? 'n' : as_old && !as_new ? 'o' : '-';
          }
          throttled += !okay;
          bench.step(2);
        }
        bench.note("%s, %s, %s, offsets -4 to +4: %s", side_name(side), each.name,
                   order_name(order), outcomes.c_str());
      }
    }

    bench.step(COUNTER_DELAY);
    const uint32_t counted = bench.throttle_count(side);
    bench.check(counted == throttled, "%s: THROTTLE_COUNT %u, %u doorbells throttled",
                side_name(side), counted, throttled);
    const uint16_t sticky = uint16_t(BC_LIMIT_THROTTLED(window_of(side)));
    const uint32_t bits = bench.apb_read(sticky);
    bench.check(bits == (throttled ? 1u : 0u), "%s: THROTTLED 0x%08x", side_name(side), bits);
    bench.apb_write(sticky, bits);
    bench.check(bench.apb_read(sticky) == 0, "%s: THROTTLED not cleared", side_name(side));
    set_limiter(bench, side, 0, race_limiter(false, 0, 0, 0));
  }

  for (size_t index = 0; index < tallies.size(); ++index) {
    const RaceTally &tally = tallies[index];
    bench.note("%s: %u rounds decided under the old fields, %u under the new, %u either way "
               "(%u of them seen under the new)",
               cases[index].name, tally.exact_old, tally.exact_new, tally.either, tally.either_new);
    bench.check(tally.exact_old > 0 && tally.exact_new > 0,
                "%s: the sweep did not reach both sides of the write", cases[index].name);
  }
  bench.drain();
}

// Buckets fill to their burst when a quiescence ends, and a device that keeps
// its port busy is denied the quiescence and stays at its rate.
BC_TEST(limit_quiesce_fill, 2000000) {
  start(bench, 100);
  tight(bench);
  remote_open_all(bench);
  QChannelController qchannel(bench);
  bench.agents = {&qchannel};

  // The prescaler stops with the clock while the bench's cycle count runs on,
  // so it is written again after each quiescence to keep the tick cycles known.
  const uint64_t period = 64;
  TickPhase phase{write_rate_prescale(bench, uint32_t(period - 1)), period};
  const uint16_t slow = 0x0101, fixed = 0x0202, flood = 0x0303;
  const unsigned burst = 16, fixed_burst = 4;
  Limiter slow_limit;
  slow_limit.value = slow;
  slow_limit.rate = 1;
  slow_limit.burst = burst;
  Limiter fixed_limit;
  fixed_limit.value = fixed;
  fixed_limit.rate = 0;
  fixed_limit.burst = fixed_burst;
  for (Port side : SIDES) {
    set_limiter(bench, side, 0, slow_limit);
    set_limiter(bench, side, 1, fixed_limit);
  }

  // drain both buckets on both ports, quiesce with the clock stopped, restart
  const unsigned rounds = 3;
  for (unsigned round = 0; round <= rounds; ++round) {
    for (Port side : SIDES) {
      std::vector<TxnPtr> slow_sets, fixed_sets;
      for (unsigned n = 0; n < burst + 8; ++n)
        slow_sets.push_back(ring(bench, side, any_file(bench), any_identity(bench), slow));
      for (unsigned n = 0; n < fixed_burst + 2; ++n)
        fixed_sets.push_back(ring(bench, side, any_file(bench), any_identity(bench), fixed));
      for (auto &txn : slow_sets) bench.wait(txn);
      for (auto &txn : fixed_sets) bench.wait(txn);

      unsigned passed = 0, first_refused = 0;
      for (unsigned n = 0; n < slow_sets.size(); ++n) {
        const bool okay = slow_sets[n]->resp == RESP_OKAY;
        passed += okay;
        if (!okay && first_refused == 0) first_refused = n + 1;
      }
      const uint64_t ticks =
          phase.count(handshake_cycle(slow_sets.front()) + 1, slow_sets.back()->resp_cycle - 1);
      bench.check(first_refused == 0 || first_refused > burst,
                  "%s, round %u: doorbell %u of a full bucket of %u throttled", side_name(side),
                  round, first_refused, burst);
      bench.check(passed >= burst && passed <= burst + ticks,
                  "%s, round %u: %u of %zu doorbells passed a full bucket of %u with %llu ticks",
                  side_name(side), round, passed, slow_sets.size(), burst,
                  (unsigned long long)ticks);
      unsigned fixed_passed = 0;
      for (unsigned n = 0; n < fixed_sets.size(); ++n) {
        const bool okay = fixed_sets[n]->resp == RESP_OKAY;
        fixed_passed += okay;
        bench.check(okay == (n < fixed_burst),
                    "%s, round %u: doorbell %u of a bucket of %u at rate 0 answered %u",
                    side_name(side), round, n + 1, fixed_burst, fixed_sets[n]->resp);
      }
      bench.note("%s, round %u: %u of %zu doorbells passed a bucket of %u (%llu ticks), %u of %zu "
                 "a bucket of %u at rate 0",
                 side_name(side), round, passed, slow_sets.size(), burst,
                 (unsigned long long)ticks, fixed_passed, fixed_sets.size(), fixed_burst);
    }
    if (round == rounds) break;

    // a request is sure to be accepted after 128 idle cycles
    bench.drain();
    bench.step(128);
    const uint64_t accepted = qchannel.accepted;
    const uint64_t stopped = bench.stopped_cycles;
    qchannel.stop_clock = true;
    qchannel.hold_cycles = 400 + 300 * round;
    bench.power.expect_accept = true;
    qchannel.request();
    bench.run_until([&] { return !qchannel.busy(); }, 4000, "quiescence not ended");
    bench.power.expect_accept = false;
    bench.check(qchannel.accepted == accepted + 1, "round %u: quiescence in a quiet block denied",
                round);
    bench.check(bench.stopped_cycles > stopped, "round %u: the clock was not stopped", round);
    for (Port side : SIDES) {
      const uint32_t full = limit_tokens(bench, side, 0);
      const uint32_t fixed_full = limit_tokens(bench, side, 1);
      bench.check(full == burst && fixed_full == fixed_burst,
                  "%s, round %u: LIMIT_TOKENS %u and %u after the quiescence, bursts %u and %u",
                  side_name(side), round, full, fixed_full, burst, fixed_burst);
    }
    bench.note("round %u: clock stopped for %llu cycles, both ports' buckets full after the exit",
               round, (unsigned long long)(bench.stopped_cycles - stopped));
    phase = TickPhase{write_rate_prescale(bench, uint32_t(period - 1)), period};
  }

  // a device that floods one port while quiescence is requested again and again
  for (Port side : SIDES) {
    DeviceStream stream(bench, side, {flood});
    bench.agents = {&qchannel, &stream};
    Limiter flood_limit = slow_limit;
    flood_limit.value = flood;
    post_limit_match(bench, side, 2, flood_limit);
    ApbPtr cfg = post_limit_cfg(bench, side, 2, flood_limit);
    bench.run_until([&] { return cfg->done; }, 100, "limiter write");
    const uint64_t written = cfg->done_cycle;
    stream.enabled = true;

    const uint64_t accepted = qchannel.accepted, denied = qchannel.denied;
    unsigned requests = 0;
    for (unsigned n = 0; n < 10; ++n) {
      bench.step(500);
      if (qchannel.busy()) continue;
      qchannel.request();
      ++requests;
    }
    bench.run_until([&] { return !qchannel.busy(); }, 2000, "request not answered");
    stream.enabled = false;
    bench.drain();
    bench.agents = {&qchannel};

    const DeviceTally &tally = stream.tallies[flood];
    const uint64_t ticks = phase.count(written + 2, tally.last_response - 1);
    bench.check(qchannel.accepted == accepted && qchannel.denied == denied + requests,
                "%s: %u requests while a device floods, %llu accepted and %llu denied",
                side_name(side), requests, (unsigned long long)(qchannel.accepted - accepted),
                (unsigned long long)(qchannel.denied - denied));
    bench.check(tally.okay <= burst + ticks && tally.okay + 2 >= burst + ticks,
                "%s: flooding device passed %llu of %llu doorbells, a bucket of %u and %llu ticks "
                "allow %llu",
                side_name(side), (unsigned long long)tally.okay, (unsigned long long)tally.offered,
                burst, (unsigned long long)ticks, (unsigned long long)(burst + ticks));
    bench.note("%s: %u requests denied while a device flooded; it passed %llu of %llu doorbells "
               "against a bucket of %u and %llu ticks",
               side_name(side), requests, (unsigned long long)tally.okay,
               (unsigned long long)tally.offered, burst, (unsigned long long)ticks);
  }
  bench.agents.clear();
  bench.drain();
}

// Count and timer releases of a moderated file whose doorbell, matched by a
// limiter, finds its bank stopped. The bounds are those of the Moderation
// section for a doorbell accepted in cycle A on an idle file of a quiet bank.
BC_TEST(limit_stopped_release, 3000000) {
  start(bench, 100);
  tight(bench);
  remote_open_all(bench);
  const uint64_t files_per_bank = NUM_FILES / NUM_BANKS;
  const uint16_t device = 0x0C05;
  Limiter wide;
  wide.value = 0x0C00;
  wide.mask = 0xFF00;
  wide.rate = 255;
  wide.burst = 1023;
  write_rate_prescale(bench, 0);
  for (Port side : SIDES) set_limiter(bench, side, 4, wide);

  struct TimerCase {
    uint32_t prescale;
    unsigned timer;
  };
  const TimerCase timers[] = {{0, 1}, {3, 4}, {9, 3}, {1, 20}, {63, 2}};
  const unsigned counts[] = {1, 2, 5, 15};

  for (Port side : SIDES) {
    int64_t worst_timer = INT64_MIN, worst_count = INT64_MIN;
    unsigned stopped_rounds = 0, rounds = 0;

    // at, when not 0, places the doorbell's handshakes in that cycle
    auto run = [&](unsigned file, unsigned count, unsigned timer, uint32_t prescale, uint64_t at,
                   bool verbose) {
      enable_slots(bench, {file});
      bench.check(bench.apb_write(uint16_t(BC_CFG_MOD_PRESCALE), prescale), "MOD_PRESCALE refused");
      const uint32_t moderation = ModerationSettings{0, count, timer}.to_register();
      bench.check(bench.apb_write(uint16_t(BC_CFG_MODERATION(file)), moderation),
                  "MODERATION[%u] refused", file);
      RiseWatch early(bench, file);
      for (unsigned n = 1; n < count; ++n) {
        TxnPtr set = ring(bench, side, file, 200 + n, device);
        bench.wait(set);
        bench.check(set->resp == RESP_OKAY, "%s: set %u of file %u answered %u", side_name(side),
                    n, file, set->resp);
      }
      if (at == 0)
        bench.step(300);
      else
        step_to(bench, at - 8);
      const uint32_t banks = bench.apb_read(BC_CFG_BANK_STATUS);
      const bool stopped = (banks >> bank_of(file)) & 1;
      stopped_rounds += stopped;
      bench.check(stopped, "%s: bank %u of file %u runs after 300 idle cycles", side_name(side),
                  bank_of(file), file);
      bench.check(early.seen() == 0, "%s: file %u released at %llu before its last set",
                  side_name(side), file, (unsigned long long)early.seen());

      RiseWatch watch(bench, file);
      TxnPtr set = ring(bench, side, file, 700, device, at);
      bench.run_until([&] { return both_handshakes(set); }, 200, "doorbell accepted");
      const uint64_t A = handshake_cycle(set);
      uint64_t low_through = A, high_by = A + LINE_BOUND_CYCLES;
      if (timer != 0) {
        low_through = A + uint64_t(timer - 1) * (prescale + 1) + 1;
        high_by = A + LINE_BOUND_CYCLES + uint64_t(timer) * (prescale + 1) + files_per_bank;
      }
      const uint64_t high = watch.first(high_by + 200 - bench.cycle);
      bench.wait(set);
      bench.check(set->resp == RESP_OKAY, "%s: doorbell of file %u answered %u", side_name(side),
                  file, set->resp);
      bench.check(high > low_through && high <= high_by,
                  "%s, file %u, %s: doorbell at %llu, line high at %llu, allowed %llu to %llu",
                  side_name(side), file, timer ? "timer release" : "count release",
                  (unsigned long long)A, (unsigned long long)high,
                  (unsigned long long)(low_through + 1), (unsigned long long)high_by);
      if (verbose)
        bench.note("%s, file %u, %s %u, PRESCALE %u: bound %llu cycles after the doorbell, line "
                   "after %llu%s",
                   side_name(side), file, timer ? "TIMER" : "COUNT", timer ? timer : count,
                   prescale, (unsigned long long)(high_by - A),
                   (unsigned long long)(high ? high - A : 0), stopped ? ", bank stopped" : "");
      if (at != 0) bench.check(A == at, "%s: doorbell planned at %llu accepted at %llu",
                               side_name(side), (unsigned long long)at, (unsigned long long)A);
      const int64_t margin = high ? int64_t(high) - int64_t(high_by) : INT64_MAX;
      (timer ? worst_timer : worst_count) =
          std::max(timer ? worst_timer : worst_count, margin);
      ++rounds;

      bench.apb_write(uint16_t(BC_CFG_MODERATION(file)), 0);
      claim_empty(bench, file);
      return high ? high - A : 0;
    };

    for (const TimerCase &each : timers)
      for (unsigned repeat = 0; repeat < 2; ++repeat)
        run(any_file(bench), 0, each.timer, each.prescale, 0, true);
    for (unsigned count : counts) run(any_file(bench), count, 0, 0, 0, true);

    // The timer scanner visits a file once every FILES_PER_BANK cycles, so
    // doorbells in that many consecutive cycles, counted from a fixed cycle,
    // meet every phase of the scanner and of the moderation prescaler.
    const TimerCase sweeps[] = {{0, 1}, {3, 2}};
    for (const TimerCase &each : sweeps) {
      const unsigned file = any_file(bench);
      const uint64_t origin = bench.cycle;
      uint64_t latest = 0, earliest = UINT64_MAX;
      for (uint64_t phase = 0; phase < files_per_bank; ++phase) {
        const uint64_t after = bench.cycle + 400;
        uint64_t at = origin + phase;
        if (at < after) at += (after - at + files_per_bank - 1) / files_per_bank * files_per_bank;
        const uint64_t seen = run(file, 0, each.timer, each.prescale, at, false);
        latest = std::max(latest, seen);
        earliest = std::min(earliest, seen);
      }
      bench.note("%s, file %u, TIMER %u, PRESCALE %u, doorbells at %llu phases of the scanner: "
                 "line %llu to %llu cycles after the doorbell, bound %llu",
                 side_name(side), file, each.timer, each.prescale,
                 (unsigned long long)files_per_bank, (unsigned long long)earliest,
                 (unsigned long long)latest,
                 (unsigned long long)(LINE_BOUND_CYCLES + each.timer * (each.prescale + 1) +
                                      files_per_bank));
    }

    bench.note("%s: %u releases, %u of them into a stopped bank", side_name(side), rounds,
               stopped_rounds);
    bench.measure(std::string("timer release past its bound, ") + side_name(side),
                  double(worst_timer), 0, true);
    bench.measure(std::string("count release past its bound, ") + side_name(side),
                  double(worst_count), 0, true);
  }
  bench.apb_write(uint16_t(BC_CFG_MOD_PRESCALE), 0);
  bench.drain();
}

// Token counts with the prescaler's phase known from its write: doorbells
// away from ticks, whose outcomes are exact, ticks seen through LIMIT_TOKENS
// reads in the tick cycle and after it, doorbells at -4 to +4 cycles of a
// tick, and rewrites of RATE_PRESCALE in mid period and in a tick cycle.
BC_TEST(limit_tick_phase, 3000000) {
  start(bench, 100);
  tight(bench);
  remote_open_all(bench);
  const uint16_t device = 0x0E07;
  const unsigned rate = 2, burst = 5;
  const unsigned limiter = 5;
  Limiter setting;
  setting.value = device;
  setting.rate = rate;
  setting.burst = burst;

  for (Port side : SIDES) {
    const uint16_t tokens_addr = uint16_t(BC_LIMIT_TOKENS(window_of(side), limiter));
    TickPhase phase{write_rate_prescale(bench, 255), 256};
    unsigned exact = 0, either = 0;

    // A doorbell's check falls after its handshakes and before its response,
    // so a tick from the handshake cycle to the response can decide it.
    auto quiet = [&](const TxnPtr &set) {
      return phase.count(handshake_cycle(set), set->resp_cycle) == 0;
    };
    auto single = [&](uint64_t not_before) {
      TxnPtr set = ring(bench, side, any_file(bench), any_identity(bench), device, not_before);
      bench.wait(set);
      return set;
    };
    auto after_tick = [&](uint64_t cycles) { step_to(bench, phase.next(bench.cycle + 1) + cycles); };
    auto read_tokens_at = [&](uint64_t done) {
      return apb_at(bench, false, tokens_addr, 0, done)->rdata & BC_LIMIT_TOKENS_MASK;
    };
    // Rings until a doorbell is throttled with no tick around it, and returns
    // the cycle of its response. The bucket is empty from then to the next tick.
    auto drain_bucket = [&] {
      for (unsigned n = 0; n < 4 * burst; ++n) {
        TxnPtr set = single(0);
        if (set->resp != RESP_OKAY && quiet(set)) return set->resp_cycle;
      }
      bench.check(false, "%s: bucket of %u not empty after %u doorbells", side_name(side), burst,
                  4 * burst);
      return bench.cycle;
    };

    // configuration in mid period, then single doorbells in the same period
    after_tick(40);
    set_limiter(bench, side, limiter, setting);
    bench.step(4);
    std::string outcomes;
    std::vector<TxnPtr> singles;
    for (unsigned n = 0; n < burst + 2; ++n) singles.push_back(single(0));
    const bool singles_quiet =
        phase.count(handshake_cycle(singles.front()), singles.back()->resp_cycle) == 0;
    bench.check(singles_quiet, "%s: single doorbells met a tick", side_name(side));
    for (unsigned n = 0; n < singles.size(); ++n) {
      const bool okay = singles[n]->resp == RESP_OKAY;
      outcomes += okay ? 'P' : 'T';
      bench.check(!singles_quiet || okay == (n < burst),
                  "%s: single doorbell %u of a full bucket of %u answered %u", side_name(side),
                  n + 1, burst, singles[n]->resp);
    }
    bench.note("%s: doorbells one at a time from a full bucket of %u: %s", side_name(side), burst,
               outcomes.c_str());

    // the refills seen in the tick cycle and two cycles later
    uint64_t tick = phase.next(bench.cycle + 2);
    unsigned expected = std::min<unsigned>(
        burst, unsigned(rate * phase.count(singles.back()->resp_cycle, tick - 1)));
    for (unsigned n = 0; n < 3; ++n) {
      const uint32_t before = read_tokens_at(tick);
      const uint32_t after = read_tokens_at(tick + 2);
      const unsigned want_after = std::min(burst, expected + rate);
      bench.check(before == expected && after == want_after,
                  "%s: LIMIT_TOKENS %u in tick cycle %llu and %u two cycles later, expected %u "
                  "and %u",
                  side_name(side), before, (unsigned long long)tick, after, expected, want_after);
      expected = want_after;
      tick += phase.period;
    }

    // back to back from a full bucket: the first burst pass, each seeing the take before it
    after_tick(8);
    std::vector<TxnPtr> run;
    for (unsigned n = 0; n < burst + 3; ++n)
      run.push_back(ring(bench, side, any_file(bench), any_identity(bench), device));
    for (auto &txn : run) bench.wait(txn);
    const bool run_quiet = phase.count(handshake_cycle(run.front()), run.back()->resp_cycle) == 0;
    outcomes.clear();
    for (unsigned n = 0; n < run.size(); ++n) {
      const bool okay = run[n]->resp == RESP_OKAY;
      outcomes += okay ? 'P' : 'T';
      bench.check(!run_quiet || okay == (n < burst),
                  "%s: back-to-back doorbell %u of a full bucket of %u answered %u",
                  side_name(side), n + 1, burst, run[n]->resp);
    }
    bench.check(run_quiet, "%s: the back-to-back run met a tick", side_name(side));
    bench.note("%s: %zu doorbells back to back from a full bucket of %u: %s", side_name(side),
               run.size(), burst, outcomes.c_str());

    // one doorbell at each offset from a tick, into a bucket emptied in the period before
    outcomes.clear();
    unsigned near_passed = 0;
    for (int offset = -4; offset <= 4; ++offset) {
      after_tick(8);
      const uint64_t emptied = drain_bucket();
      tick = phase.next(bench.cycle + 1);
      bench.check(phase.count(emptied, tick - 1) == 0 && bench.cycle + 8 < tick,
                  "%s: no room before the tick at %llu", side_name(side), (unsigned long long)tick);
      const uint64_t at = uint64_t(int64_t(tick) + offset);
      TxnPtr set = single(at);
      const uint64_t H = handshake_cycle(set), R = set->resp_cycle;
      const bool okay = set->resp == RESP_OKAY;
      near_passed += okay;
      // the refill is seen from tick + 1, and the check lies between H and R
      const bool surely_after = H >= tick, surely_before = R <= tick + 1;
      if (surely_after || surely_before) {
        ++exact;
        bench.check(okay == surely_after,
                    "%s: doorbell at %d cycles from the tick in %llu, handshakes at %llu, "
                    "response at %llu, answered %u",
                    side_name(side), offset, (unsigned long long)tick, (unsigned long long)H,
                    (unsigned long long)R, set->resp);
        outcomes += okay ? 'P' : 'T';
      } else {
        ++either;
        outcomes += okay ? 'p' : 't';
      }
      bench.check(H == at, "%s: doorbell planned at %llu accepted at %llu", side_name(side),
                  (unsigned long long)at, (unsigned long long)H);
    }
    bench.check(near_passed <= 9 * rate, "%s: %u doorbells passed over 9 ticks of rate %u",
                side_name(side), near_passed, rate);
    bench.note("%s: single doorbells at -4 to +4 cycles from a tick into an empty bucket: %s "
               "(upper case exact)",
               side_name(side), outcomes.c_str());

    // a rewrite in mid period restarts the count, and the old phase gives no tick
    after_tick(8);
    const uint64_t emptied = drain_bucket();
    const uint64_t old_tick = phase.next(bench.cycle + 1);
    const uint64_t rewrite = old_tick - 50;
    const uint64_t middle_period = 100;
    bench.check(phase.count(emptied, rewrite) == 0 && bench.cycle + 2 < rewrite,
                "%s: no room before the rewrite", side_name(side));
    apb_at(bench, true, BC_CFG_RATE_PRESCALE, uint32_t(middle_period - 1), rewrite);
    phase = TickPhase{rewrite, middle_period};
    const uint32_t past_old = read_tokens_at(old_tick + 1);
    const uint32_t at_new = read_tokens_at(rewrite + middle_period);
    const uint32_t after_new = read_tokens_at(rewrite + middle_period + 2);
    bench.check(past_old == 0 && at_new == 0 && after_new == rate,
                "%s: RATE_PRESCALE rewritten at %llu: LIMIT_TOKENS %u after the old tick, %u and "
                "%u at and after the first new one, expected 0, 0 and %u",
                side_name(side), (unsigned long long)rewrite, past_old, at_new, after_new, rate);

    // a rewrite that completes in a tick cycle: that tick keeps the old setting
    after_tick(4);
    const uint64_t emptied_again = drain_bucket();
    const uint64_t tick_write = phase.next(bench.cycle + 4);
    const uint64_t last_period = 40;
    bench.check(phase.count(emptied_again, tick_write - 1) == 0, "%s: no room before the tick",
                side_name(side));
    apb_at(bench, true, BC_CFG_RATE_PRESCALE, uint32_t(last_period - 1), tick_write);
    const uint32_t after_write = read_tokens_at(tick_write + 2);
    phase = TickPhase{tick_write, last_period};
    const uint32_t at_last = read_tokens_at(tick_write + last_period);
    const uint32_t after_last = read_tokens_at(tick_write + last_period + 2);
    bench.check(after_write == rate && at_last == rate && after_last == std::min(burst, 2 * rate),
                "%s: RATE_PRESCALE written in tick cycle %llu: LIMIT_TOKENS %u after it, %u and "
                "%u at and after the first tick of the new setting, expected %u, %u and %u",
                side_name(side), (unsigned long long)tick_write, after_write, at_last, after_last,
                rate, rate, std::min(burst, 2 * rate));
    bench.note("%s: %u doorbells near ticks exact, %u either way; prescaler rewritten at %llu "
               "and in tick cycle %llu",
               side_name(side), exact, either, (unsigned long long)rewrite,
               (unsigned long long)tick_write);
    bench.check(exact > 0, "%s: no doorbell near a tick had an exact outcome", side_name(side));

    Limiter off = setting;
    off.enable = false;
    set_limiter(bench, side, limiter, off);
  }
  bench.drain();
}

}  // namespace bc
