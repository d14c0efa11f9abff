#include "common.h"

namespace bc {

namespace {

// a counter shows an event at most 4 cycles after its response
constexpr unsigned COUNTER_DELAY = 5;

uint32_t settled(Bench &bench, uint32_t addr) {
  bench.step(COUNTER_DELAY);
  return bench.apb_read(uint16_t(addr));
}

// identity 0 is dropped with OKAY, and a write of two bytes is answered SLVERR
void remote_events(Bench &bench, unsigned drops, unsigned errors) {
  for (unsigned n = 0; n < drops; ++n) bench.remote_doorbell(fold(17 + 5 * n), 0);
  for (unsigned n = 0; n < errors; ++n)
    bench.rd_write(BC_RD_PAGE(fold(40 + n)), {1 + n}, {0x03}, 0, 1, BURST_INCR);
  bench.drain();
}

}  // namespace

// Each remote counter is cleared by a write to its own address only. Writes
// to the other counters, to REMOTE_EN and to a plain register leave it alone,
// and counting goes on from 0 after its own clear.
BC_TEST(remote_count_clears, 300000) {
  start(bench, 100);
  tight(bench);
  bench.rd.knobs.bready_pct = 100;
  remote_open_all(bench);
  bench.apb_write(BC_CFG_REMOTE_DROP_COUNT, 0);
  bench.apb_write(BC_CFG_REMOTE_ERR_COUNT, 0);

  const unsigned drops = 6, errors = 3;
  remote_events(bench, drops, errors);
  bench.check(settled(bench, BC_CFG_REMOTE_DROP_COUNT) == drops, "REMOTE_DROP_COUNT after %u drops",
              drops);
  bench.check(bench.apb_read(BC_CFG_REMOTE_ERR_COUNT) == errors, "REMOTE_ERR_COUNT after %u errors",
              errors);

  // writes elsewhere
  const uint16_t others[] = {uint16_t(BC_CFG_DB_DROP_COUNT), uint16_t(BC_CFG_DB_ERR_COUNT),
                             uint16_t(BC_CFG_MOD_PRESCALE), uint16_t(BC_CFG_REMOTE_EN(0)),
                             uint16_t(BC_CFG_BANK_IDLE)};
  for (uint16_t addr : others) {
    const uint32_t value = bench.apb_read(addr);
    bench.apb_write(addr, value);
    const uint32_t remote_drops = settled(bench, BC_CFG_REMOTE_DROP_COUNT);
    const uint32_t remote_errors = bench.apb_read(BC_CFG_REMOTE_ERR_COUNT);
    bench.check(remote_drops == drops && remote_errors == errors,
                "write to 0x%03x: REMOTE_DROP_COUNT %u and REMOTE_ERR_COUNT %u, expected %u and %u",
                addr, remote_drops, remote_errors, drops, errors);
  }

  // each counter's own clear, with a value that is not 0
  bench.apb_write(BC_CFG_REMOTE_DROP_COUNT, 0x5A5A5A5A);
  bench.check(settled(bench, BC_CFG_REMOTE_DROP_COUNT) == 0, "REMOTE_DROP_COUNT not cleared");
  bench.check(bench.apb_read(BC_CFG_REMOTE_ERR_COUNT) == errors,
              "REMOTE_ERR_COUNT moved with the clear of REMOTE_DROP_COUNT");
  bench.apb_write(BC_CFG_REMOTE_ERR_COUNT, 0xFFFFFFFF);
  bench.check(settled(bench, BC_CFG_REMOTE_ERR_COUNT) == 0, "REMOTE_ERR_COUNT not cleared");
  bench.check(bench.apb_read(BC_CFG_REMOTE_DROP_COUNT) == 0,
              "REMOTE_DROP_COUNT moved with the clear of REMOTE_ERR_COUNT");

  remote_events(bench, 2, 1);
  const uint32_t remote_drops = settled(bench, BC_CFG_REMOTE_DROP_COUNT);
  const uint32_t remote_errors = bench.apb_read(BC_CFG_REMOTE_ERR_COUNT);
  bench.check(remote_drops == 2 && remote_errors == 1,
              "after the clears: REMOTE_DROP_COUNT %u and REMOTE_ERR_COUNT %u, expected 2 and 1",
              remote_drops, remote_errors);
  bench.note("remote counters kept over writes to %zu other registers and cleared by their own",
             sizeof others / sizeof others[0]);
}

}  // namespace bc
