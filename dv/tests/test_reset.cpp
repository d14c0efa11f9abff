#include "common.h"

namespace bc {

namespace {

// transfers shown before initialization ends, with valid held high until accepted
struct EarlyAccess {
  TxnPtr doorbell;
  TxnPtr claim;
  TxnPtr write;
  TxnPtr array;
};

EarlyAccess post_early(Bench &bench, unsigned slot) {
  EarlyAccess early;
  early.doorbell = bench.doorbell(slot, fold_id(1 + bench.rng() % 1023));
  early.claim = bench.rg_read(slot, BC_RG_CLAIM);
  early.write = bench.rg_write32(slot, BC_RG_SET_EN, fold_id(1 + bench.rng() % 1023));
  early.array = bench.rg_read(slot, BC_RG_PENDING(0), 3, 3);
  return early;
}

// each port must take its first transfer no later than the cycle after INIT_DONE reads 1
void check_early(Bench &bench, const EarlyAccess &early) {
  uint64_t done = bench.init_done_cycle();
  for (const TxnPtr *txn : {&early.doorbell, &early.claim, &early.write, &early.array})
    bench.wait(*txn);
  for (const AxiMaster *master : {&bench.db, &bench.rg})
    bench.check(master->first_accept_cycle != 0 && master->first_accept_cycle <= done,
                "first transfer after reset accepted at cycle %llu, STATUS.INIT_DONE read 1 "
                "at %llu",
                (unsigned long long)master->first_accept_cycle, (unsigned long long)(done - 1));
}

}  // namespace

BC_TEST(init_access, 100000) {
  bench.reset(4);
  tight(bench);
  EarlyAccess early = post_early(bench, fold(45));
  bench.wait_init();
  check_early(bench, early);
  bench.drain();
  bench.note("accesses held through initialization accepted in the cycle after INIT_DONE, "
             "none before");
}

BC_TEST(reset_traffic, 600000) {
  start(bench, 70);
  enable_slots(bench, fold({0, 1, 2, 3, 100, 101, 400}));
  MeshMaster mesh(bench);
  mesh.enabled = true;
  mesh.rate_pct = 60;
  mesh.illegal_pct = 5;
  mesh.pick_file = [&] {
    static const unsigned files[] = {0, 1, 2, 3, 100, 101, 400};
    return bench.rng() % 4 ? fold(files[bench.rng() % 7]) : unsigned(bench.rng() % NUM_FILES);
  };
  CoreClaimer cores(bench);
  cores.enabled = true;
  cores.per_mille = 150;
  cores.complete_pct = 50;
  bench.agents = {&mesh, &cores};

  for (int round = 0; round < 5; ++round) {
    bench.step(300 + unsigned(bench.rng() % 700));
    for (int n = 0; n < 4; ++n) {
      bench.rg_read(unsigned(bench.rng() % NUM_FILES), BC_RG_TAKE(0), uint8_t(bench.rng() % 16), 3);
      bench.apb_post(true, BC_CFG_INJECT,
                     unsigned(bench.rng() % 144) | (unsigned(bench.rng() % 8) << 16) | (1u << 31));
    }
    bench.step(unsigned(bench.rng() % 20));
    bench.reset(2 + unsigned(bench.rng() % 10));

    mesh.enabled = false;
    cores.enabled = false;
    EarlyAccess early = post_early(bench, unsigned(bench.rng() % NUM_FILES));
    bench.wait_init();
    check_early(bench, early);
    bench.drain();
    enable_slots(bench, fold({0, 1, 2, 3, 100, 101, 400}));
    mesh.enabled = true;
    cores.enabled = true;
  }
  mesh.enabled = false;
  cores.enabled = false;
  bench.drain();
  bench.agents.clear();
  bench.step(100);
  bench.note("5 resets in mid-traffic, outputs at reset values, accesses held through "
             "initialization accepted in the cycle after INIT_DONE");
}

}  // namespace bc
