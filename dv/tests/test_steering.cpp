#include <algorithm>
#include <set>
#include <utility>
#include <vector>

#include "wired_common.h"

namespace bc {

namespace {

struct SteeredGroup {
  unsigned set;
  std::vector<unsigned> pool;
  std::vector<unsigned> sources;
  std::vector<unsigned> members;
  bool asleep;
};

using Pulse = std::pair<unsigned, unsigned>;
using Pick = std::pair<unsigned, unsigned>;

// Groups, members and picks name cores for the full size, and every core is
// mapped onto the cores built as it comes in.
class MixedSets {
 public:
  MixedSets(Bench &bench, WiredBench &wired, std::vector<SteeredGroup> list)
      : groups(std::move(list)), bench_(bench), wired_(wired), core_(named_cores(groups)) {
    for (SteeredGroup &group : groups) {
      group.pool = core_(group.pool);
      group.members = core_(group.members);
      cores_.insert(group.pool.begin(), group.pool.end());
    }
  }

  static constexpr unsigned SLOT = 1;
  static unsigned identity_of(unsigned source) { return 200 + source; }

  std::vector<SteeredGroup> groups;
  unsigned messages = 0;
  unsigned to_sleeping_sets = 0;

  void configure() {
    for (const SteeredGroup &group : groups) {
      wired_.core_set(group.set, group.members);
      for (unsigned core : group.pool) wired_.enable(core * FILES_PER_CORE + SLOT);
    }
    bench_.drain();
    for (const SteeredGroup &group : groups)
      for (unsigned source : group.sources)
        wired_.route(source, Route::steered(group.set, SLOT, identity_of(source)));
    rest();
  }

  void members(unsigned index, const std::vector<unsigned> &cores) {
    groups[index].members = core_(cores);
    wired_.core_set(groups[index].set, groups[index].members);
  }

  // members already mapped, as the random rounds take them from the pools
  void mapped_members(unsigned index, const std::vector<unsigned> &cores) {
    groups[index].members = cores;
    wired_.core_set(groups[index].set, cores);
  }

  // pulses (source, cycle offset) and checks every line and claim against the model
  std::vector<Pick> fire(const std::vector<Pulse> &pulses, const char *phase) {
    for (const Pulse &pulse : pulses) {
      const std::vector<unsigned> &cores = group_of(pulse.first).members;
      if (std::none_of(cores.begin(), cores.end(),
                       [&](unsigned core) { return wired_.wake.awake(core); }))
        ++to_sleeping_sets;
    }
    unsigned last = 0;
    for (const Pulse &pulse : pulses) last = std::max(last, pulse.second);
    for (unsigned offset = 0; offset <= last; ++offset) {
      for (const Pulse &pulse : pulses)
        if (pulse.second == offset) wired_.devices.pulse(pulse.first, 2);
      bench_.step();
    }

    auto raised = wired_.settle(60);
    messages += unsigned(raised.size());
    bench_.check(raised.size() == pulses.size(), "%s: %zu messages for %zu edges", phase,
                 raised.size(), pulses.size());
    std::vector<Pick> picks;
    std::set<unsigned> slots;
    for (const WiredMessage &message : raised) {
      bench_.check(!message.dropped, "%s: message of source %u dropped", phase, message.source);
      if (message.dropped) continue;
      picks.emplace_back(message.source, message.core);
      slots.insert(message.slot);
    }

    for (unsigned core : cores_) {
      unsigned slot = core * FILES_PER_CORE + SLOT;
      bool expected = slots.count(slot) != 0;
      bench_.check(bench_.irq(slot) == expected,
                   "cycle %llu, %s: line of slot %u (core %u) is %s, the model expects it %s",
                   (unsigned long long)bench_.cycle, phase, slot, core,
                   bench_.irq(slot) ? "asserted" : "low", expected ? "asserted" : "low");
    }

    for (unsigned slot : slots) {
      std::set<unsigned> identities;
      for (const WiredMessage &message : raised)
        if (!message.dropped && message.slot == slot) identities.insert(message.identity);
      auto results = wired_.claim_all(slot, 8);
      bench_.check(results.size() == identities.size(),
                   "%s: %zu identities claimed from slot %u, the model sent %zu", phase,
                   results.size(), slot, identities.size());
    }
    for (unsigned core : cores_)
      bench_.check(!bench_.irq(core * FILES_PER_CORE + SLOT), "%s: line of core %u asserted "
                   "after its claims", phase, core);

    rest();
    std::sort(picks.begin(), picks.end());
    return picks;
  }

  void expect(std::vector<Pick> seen, std::vector<Pick> rule, const char *phase) {
    for (Pick &pick : rule) pick.second = core_(pick.second);
    std::sort(rule.begin(), rule.end());
    bench_.check(seen == rule, "%s: the model's picks differ from the steering rule", phase);
  }

  // closes every wake handshake and puts each group back in its own power state
  void rest() {
    bench_.run_until(
        [&] {
          for (unsigned core = 0; core < NUM_CORES; ++core)
            if (wired_.wake.requesting(core) || wired_.wake.acknowledging(core)) return false;
          return true;
        },
        1000, "wake handshakes still open");
    for (const SteeredGroup &group : groups)
      for (unsigned core : group.pool) {
        if (group.asleep)
          wired_.wake.sleep(core);
        else
          wired_.wake.wake(core);
      }
    bench_.step(8);
  }

 private:
  const SteeredGroup &group_of(unsigned source) const {
    for (const SteeredGroup &group : groups)
      if (std::count(group.sources.begin(), group.sources.end(), source)) return group;
    return groups.front();
  }

  static std::vector<unsigned> named_cores(const std::vector<SteeredGroup> &list) {
    std::vector<unsigned> named;
    for (const SteeredGroup &group : list)
      named.insert(named.end(), group.pool.begin(), group.pool.end());
    return named;
  }

  Bench &bench_;
  WiredBench &wired_;
  CoreMap core_;
  std::set<unsigned> cores_;
};

}  // namespace

// messages to awake sets around a sleeping set, in both orders and back to back
BC_TEST(steer_mixed_sets, 400000) {
  WiredBench wired(bench);
  wired.start();
  wired.wake.wake_latency = 50;

  const unsigned high = 0, middle = 1, low = 2, spread = 3;
  MixedSets sets(bench, wired,
                 {{2, {96, 104, 117}, {140, 141}, {96, 104, 117}, false},
                  {5, {33, 45, 61}, {142, 143, 144}, {33, 45, 61}, true},
                  {7, {3, 12, 25}, {145, 146}, {3, 12, 25}, false},
                  {11, {8, 70, 126}, {147, 148}, {8, 70, 126}, true}});
  sets.configure();

  // awake members above the sleeping set, then below it
  sets.expect(sets.fire({{140, 0}, {141, 12}, {140, 24}}, "high set"),
              {{140, 96}, {141, 104}, {140, 117}}, "high set");
  sets.expect(sets.fire({{142, 0}, {143, 0}, {144, 12}}, "sleeping set after the high set"),
              {{142, 33}, {143, 33}, {144, 33}}, "sleeping set after the high set");
  sets.expect(sets.fire({{145, 0}, {146, 12}, {145, 24}}, "low set"),
              {{145, 3}, {146, 12}, {145, 25}}, "low set");
  sets.expect(sets.fire({{142, 0}, {143, 1}}, "sleeping set after the low set"),
              {{142, 33}, {143, 33}}, "sleeping set after the low set");

  // the pointer's core leaves the sleeping set
  sets.members(middle, {45, 61});
  sets.expect(sets.fire({{140, 0}}, "high set again"), {{140, 96}}, "high set again");
  sets.expect(sets.fire({{142, 0}, {143, 0}, {144, 12}}, "sleeping set without its pointer"),
              {{142, 45}, {143, 45}, {144, 45}}, "sleeping set without its pointer");

  // sleeping set first, the awake set, and the sleeping set again
  sets.expect(sets.fire({{147, 0}, {148, 0}}, "spread set first"), {{147, 8}, {148, 8}},
              "spread set first");
  sets.expect(sets.fire({{145, 0}, {146, 12}}, "low set between"), {{145, 3}, {146, 12}},
              "low set between");
  sets.expect(sets.fire({{147, 0}, {148, 12}}, "spread set after the low set"),
              {{147, 8}, {148, 8}}, "spread set after the low set");

  // back-to-back messages of different sets
  sets.expect(sets.fire({{140, 0}, {142, 0}}, "high and middle together"),
              {{140, 104}, {142, 45}}, "high and middle together");
  sets.expect(sets.fire({{145, 0}, {147, 0}}, "low and spread together"),
              {{145, 25}, {147, 8}}, "low and spread together");
  sets.expect(sets.fire({{142, 0}, {146, 1}}, "middle, then low"), {{142, 45}, {146, 3}},
              "middle, then low");
  sets.expect(sets.fire({{148, 0}, {141, 1}}, "spread, then high"), {{148, 8}, {141, 117}},
              "spread, then high");
  sets.expect(sets.fire({{141, 1}, {143, 0}}, "middle, then high"), {{141, 96}, {143, 45}},
              "middle, then high");
  sets.expect(sets.fire({{143, 0}, {147, 0}}, "two sleeping sets together"),
              {{143, 45}, {147, 8}}, "two sleeping sets together");

  // the spread set loses its pointer's core next to a low set message
  sets.members(spread, {70, 126});
  sets.expect(sets.fire({{146, 0}, {147, 0}}, "low and spread without its pointer"),
              {{146, 12}, {147, 70}}, "low and spread without its pointer");
  sets.expect(sets.fire({{140, 0}, {148, 1}, {147, 12}}, "high, then spread twice"),
              {{140, 104}, {147, 70}, {148, 70}}, "high, then spread twice");

  // random mixes, with the picks taken from the model alone
  for (int round = 0; round < 48; ++round) {
    for (unsigned index = 0; index < sets.groups.size(); ++index) {
      SteeredGroup &group = sets.groups[index];
      group.asleep = bench.rng() % 2;
      if (bench.rng() % 4) continue;
      std::vector<unsigned> cores;
      for (unsigned core : group.pool)
        if (bench.rng() % 3) cores.push_back(core);
      if (cores.empty()) cores.push_back(group.pool[bench.rng() % group.pool.size()]);
      sets.mapped_members(index, cores);
    }
    sets.rest();

    // some awake groups run with one member asleep
    for (const SteeredGroup &group : sets.groups)
      if (!group.asleep && bench.rng() % 3 == 0)
        wired.wake.sleep(group.pool[bench.rng() % group.pool.size()]);
    bench.step(8);

    std::vector<unsigned> order = {high, middle, low, spread};
    std::shuffle(order.begin(), order.end(), bench.rng);
    // The second message of a set follows once the first has been picked. The
    // gateway can send two waiting messages of one group of sources in either
    // order, and the model picks in the order of the edges.
    std::vector<Pulse> pulses;
    unsigned count = 2 + unsigned(bench.rng() % 4);
    for (unsigned n = 0; n < count; ++n) {
      const SteeredGroup &group = sets.groups[order[n % order.size()]];
      const unsigned later = n < order.size() ? 0 : 16;
      pulses.emplace_back(group.sources[n / order.size()], later + unsigned(bench.rng() % 4));
    }
    sets.fire(pulses, "random mix");
  }

  bench.note("%u steered messages over 4 core sets, %u of them to sets with every member asleep",
             sets.messages, sets.to_sleeping_sets);
}

}  // namespace bc
