#include <algorithm>

#include "common.h"

namespace bc {

BC_TEST(perf_throughput, 2000000) {
  start(bench, 100);
  tight(bench);
  enable_slots(bench, all_slots());

  MeshMaster mesh(bench);
  mesh.backlog = 8;
  CoreClaimer cores(bench);
  cores.per_mille_of_doorbells = CLAIMS_PER_MILLE_OF_DOORBELLS;
  cores.max_per_slot = 1;
  bench.agents = {&mesh, &cores};

  uint64_t first = bench.cycle;
  uint64_t accepted_before = bench.db.writes_accepted;
  uint64_t claims_before = bench.rg.reads_accepted;
  mesh.enabled = true;
  cores.enabled = true;
  const unsigned window = 20000;
  bench.step(window);
  uint64_t accepted = bench.db.writes_accepted - accepted_before;
  uint64_t claims = bench.rg.reads_accepted - claims_before;
  mesh.enabled = false;
  cores.enabled = false;
  bench.drain();
  bench.agents.clear();

  bench.note("cycles %llu to %llu: %llu doorbells and %llu claims accepted",
             (unsigned long long)first, (unsigned long long)(first + window),
             (unsigned long long)accepted, (unsigned long long)claims);
  bench.measure("doorbells accepted per cycle", double(accepted) / window, 0.9, false);
  check_claim_load(bench, claims, accepted);
}

BC_TEST(perf_line_latency, 1000000) {
  start(bench, 100);
  tight(bench);
  unsigned worst = 0;
  unsigned samples = 0;
  unsigned after_idle = 0;

  for (int round = 0; round < 64; ++round) {
    unsigned file = unsigned(bench.rng() % NUM_FILES);
    enable_slots(bench, {file});
    bench.drain();
    bool long_idle = round % 4 == 0;
    bench.step(long_idle ? 300 : 40);
    if (long_idle) after_idle += bench.apb_read(BC_CFG_BANK_STATUS) >> bank_of(file) & 1;

    TxnPtr set = bench.doorbell(file, 1 + bench.rng() % 1023);
    bench.run_until([&] { return set->addr_done && set->data_done; }, 100, "doorbell accepted");
    uint64_t accepted = std::max(set->addr_cycle, set->last_data_cycle);
    bench.run_until([&] { return bench.irq(file); }, 200, "line asserted");
    unsigned latency = unsigned(bench.cycle - accepted);
    worst = std::max(worst, latency);
    ++samples;
    bench.drain();
    claim_now(bench, file);
    bench.rg_write_now(file, BC_RG_DELIVER, 0);
    bench.check(wait_line(bench, file, false, 64), "line of slot %u stays asserted", file);
  }
  bench.note("%u doorbells on idle files, %u of them into a stopped bank", samples, after_idle);
  bench.measure("worst doorbell-to-line cycles", worst, 16, true);
}

BC_TEST(perf_claim_latency, 1000000) {
  start(bench, 100);
  tight(bench);
  unsigned worst_single = 0;
  unsigned worst_pair = 0;
  unsigned pairs = 0;

  for (int round = 0; round < 64; ++round) {
    unsigned file = unsigned(bench.rng() % NUM_FILES);
    enable_slots(bench, {file});
    for (int n = 0; n < 4; ++n) bench.doorbell(file, 1 + bench.rng() % 1023);
    bench.drain();
    bench.step(round % 4 == 0 ? 300 : 30);

    uint64_t at = bench.cycle + 2;
    bool pair = round % 2;
    TxnPtr first = bench.rg_read(file, BC_RG_CLAIM, 0, 2, BURST_INCR, at);
    TxnPtr second = pair ? bench.rg_read(file, BC_RG_CLAIM, 0, 2, BURST_INCR, at + 1) : nullptr;
    bench.wait(first);
    unsigned latency = unsigned(first->first_resp_cycle - first->addr_cycle);
    if (pair) {
      bench.wait(second);
      if (second->addr_cycle == first->addr_cycle + 1) ++pairs;
      unsigned second_latency = unsigned(second->first_resp_cycle - second->addr_cycle);
      worst_pair = std::max({worst_pair, latency, second_latency});
    } else {
      worst_single = std::max(worst_single, latency);
    }
    bench.drain();
    for (int n = 0; n < 4; ++n) bench.rg_read(file, BC_RG_CLAIM);
    bench.drain();
  }
  bench.note("32 single claims and 32 pairs, %u pairs accepted in consecutive cycles", pairs);
  bench.check(pairs > 0, "no claim pair accepted in consecutive cycles");
  bench.measure("worst claim-to-response cycles", worst_single, 10, true);
  bench.measure("worst pipelined claim cycles", worst_pair, 10, true);
}

// doorbells between the host files of eight aligned cores, one masked identity in another word
BC_TEST(perf_storm, 2000000) {
  start(bench, 100);
  tight(bench);
  std::vector<unsigned> files;
  for (unsigned core = 8; core < 16; ++core) files.push_back(core * FILES_PER_CORE);
  enable_slots(bench, files);
  for (unsigned file : files) {
    bench.rg_write(file, BC_RG_ENABLE(14), {~(1ull << 5)}, 3);
    bench.rg_write32(file, BC_RG_SET_PEND, 64 * 14 + 5);
  }
  bench.drain();

  MeshMaster mesh(bench);
  mesh.backlog = 8;
  mesh.pick_file = [&] { return files[bench.rng() % files.size()]; };
  mesh.pick_identity = [&](unsigned) { return uint32_t(1 + bench.rng() % 8); };
  CoreClaimer cores(bench);
  cores.per_mille = 1000;
  cores.max_per_slot = 2;
  cores.slot_filter = [&](unsigned slot) {
    return std::find(files.begin(), files.end(), slot) != files.end();
  };
  bench.agents = {&mesh, &cores};

  bench.apb_write(BC_CFG_SRAM_READS, 0);
  uint64_t accepted_before = bench.db.writes_accepted;
  mesh.enabled = true;
  cores.enabled = true;
  bench.step(20000);
  mesh.enabled = false;
  bench.drain();
  cores.enabled = false;
  bench.drain();
  uint32_t reads = bench.apb_read(BC_CFG_SRAM_READS);
  uint64_t doorbells = bench.db.writes_accepted - accepted_before;
  bench.agents.clear();

  bench.note("%llu doorbells to files 32 to 60 step 4, %llu claims, %u SRAM reads",
             (unsigned long long)doorbells, (unsigned long long)cores.claims, reads);
  bench.measure("SRAM reads per doorbell", double(reads) / double(std::max<uint64_t>(doorbells, 1)),
                0.6, true);
}

BC_TEST(perf_idle, 400000) {
  start(bench, 100);
  tight(bench);
  enable_slots(bench, {5, 77, 300});
  MeshMaster mesh(bench);
  mesh.enabled = true;
  CoreClaimer cores(bench);
  cores.enabled = true;
  cores.per_mille = 300;
  bench.agents = {&mesh, &cores};
  bench.step(2000);
  mesh.enabled = false;
  bench.drain();
  cores.enabled = false;
  bench.agents.clear();
  bench.drain();

  // 128 idle cycles, then nothing may touch the SRAM
  const IdleWindow idle = idle_window(bench);
  bench.measure("SRAM accesses in 500 idle cycles", idle.accesses(), 0, true);
  bench.measure("banks running after 128 idle cycles",
                double(__builtin_popcount(~idle.stopped & 0xFF)), 0, true);
  bench.check(idle.stopped_later == 0xFF, "BANK_STATUS 0x%02x after 600 idle cycles",
              idle.stopped_later);

  // the bank restarts for the next operation and the claim bound still holds
  bench.wait(bench.doorbell(77, 12));
  TxnPtr claim = bench.rg_read(77, BC_RG_CLAIM);
  bench.wait(claim);
  bench.measure("claim cycles from a stopped bank", double(claim->first_resp_cycle - claim->addr_cycle),
                10, true);

  // BANK_IDLE 0 never stops a bank. It is written while every bank runs, because the
  // specification does not say whether a stopped bank restarts when the limit becomes 0.
  for (unsigned bank = 0; bank < NUM_BANKS; ++bank) bench.doorbell(bank, 1000);
  bench.apb_post(true, BC_CFG_BANK_IDLE, 0);
  bench.drain();
  bench.step(400);
  uint32_t never = bench.apb_read(BC_CFG_BANK_STATUS);
  bench.check(never == 0, "BANK_STATUS 0x%02x with BANK_IDLE 0", never);

  // the smallest limit, with claims that empty their words in a quiet system
  bench.apb_write(BC_CFG_BANK_IDLE, 1);
  for (int round = 0; round < 16; ++round) {
    unsigned file = round % 2 ? 5 : 300;
    bench.wait(bench.doorbell(file, 64 * unsigned(bench.rng() % WORDS) + 3));
    bench.wait(bench.doorbell(file, 64 * unsigned(bench.rng() % WORDS) + 9));
    bench.step(20);
    claim_now(bench, file);
    bench.step(20);
    uint32_t second = claim_now(bench, file);
    bench.check(BC_CLAIM_ID(second) != 0, "second claim on file %u found nothing", file);
    bench.step(20);
    claim_now(bench, file);
  }
  bench.apb_write(BC_CFG_BANK_IDLE, 32);
  bench.step(200);
  bench.check(bench.apb_read(BC_CFG_BANK_STATUS) == 0xFF,
              "banks running after the limit is restored");
  bench.note("idle banks stop, restart for the next claim, BANK_IDLE 0 and 1");
}

}  // namespace bc
