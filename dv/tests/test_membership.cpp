#include <set>

#include "wired_common.h"

namespace bc {

// Steered edges wait through initialization, when the banks take nothing from
// their queues. A CORE_SET write before it ends may or may not apply to them.
BC_TEST(steer_membership_backlog, 300000) {
  WiredBench wired(bench);
  wired.scoring.settle_after = 1600;
  bench.agents = {&wired.devices, &wired.wake, &wired.qchannel};
  wired.wake.set_all(true);
  bench.reset(4);
  wired.expect.reset();
  const unsigned set = 6, slot = 1, first = 40, count = 6, identity = 300;
  const std::vector<unsigned> members = {20, 21};
  for (unsigned n = 0; n < count; ++n)
    wired.route(first + n, Route::steered(set, slot, identity + n));

  // messages to one bank fill its queue first, so the steered ones wait in the gateway
  const unsigned fillers = 48, filler_base = 100;
  for (unsigned n = 0; n < fillers; ++n)
    wired.route(filler_base + n, Route::fixed(files_in_bank(0, n), 500 + n));
  bench.step(8);
  for (unsigned n = 0; n < fillers; ++n) wired.devices.pulse(filler_base + n, 2);
  bench.step(4);
  for (unsigned n = 0; n < count; ++n) {
    wired.devices.pulse(first + n, 2);
    bench.step(3);
  }
  bench.step(20);
  wired.core_set(set, members);
  const bool in_init = (bench.apb_read(BC_CFG_STATUS) & BC_STATUS_INIT_DONE) == 0;
  bench.check(in_init, "initialization ended before the CORE_SET write");
  bench.wait_init();
  tight(bench);
  for (unsigned core : members) wired.enable(core * FILES_PER_CORE + slot);
  bench.drain();
  bench.step(200);

  // each message is claimed once from a member's slot or counted as dropped
  std::set<unsigned> claimed;
  for (unsigned core : members) {
    const unsigned target = core * FILES_PER_CORE + slot;
    for (unsigned n = 0; n <= count; ++n) {
      const uint32_t result = claim_now(bench, target);
      const unsigned seen = result & 0x3FF;
      if (seen == 0) break;
      bench.check(seen >= identity && seen < identity + count && claimed.insert(seen).second,
                  "slot %u returned 0x%08x", target, result);
    }
  }
  bool slverr = false;
  const uint32_t drops = bench.apb_read(wired::DROP_COUNT, &slverr);
  bench.check(!slverr && drops + claimed.size() == count,
              "WIRED_DROP_COUNT %u with %zu of %u messages claimed", drops, claimed.size(), count);
  bench.note("%u steered edges during initialization, CORE_SET written before it ended: %zu "
             "claimed from the new members, %u dropped",
             count, claimed.size(), drops);
}

}  // namespace bc
