#include <set>

#include "common.h"

namespace bc {

namespace {

// submits a read from inside a completion callback, so its address is shown the next cycle
void claim_after(Bench &bench, const TxnPtr &first, unsigned slot, TxnPtr &claim) {
  first->on_done = [&bench, slot, &claim](AxiTxn &) { claim = bench.rg_read(slot, BC_RG_CLAIM); };
}

}  // namespace

BC_TEST(outstanding, 100000) {
  start(bench, 100);
  tight(bench);
  bench.db.knobs.bready_pct = 0;
  for (int n = 0; n < 40; ++n)
    bench.doorbell(unsigned(bench.rng() % NUM_FILES), 1 + bench.rng() % 1023);
  bench.step(400);
  bench.check(bench.db.writes_unanswered() == 32,
              "%zu doorbells accepted with no response taken, expected 32",
              bench.db.writes_unanswered());
  bench.check(bench.db.max_unanswered_writes == 32, "up to %llu doorbells outstanding",
              (unsigned long long)bench.db.max_unanswered_writes);
  bench.db.knobs.bready_pct = 30;
  bench.drain();

  // the register port holds 8 reads and 8 writes
  bench.rg.knobs.bready_pct = 0;
  bench.rg.knobs.rready_pct = 0;
  for (int n = 0; n < 12; ++n) {
    bench.rg_read(unsigned(bench.rng() % NUM_FILES), BC_RG_TOP);
    bench.rg_write32(unsigned(bench.rng() % NUM_FILES), BC_RG_SET_EN, 1 + bench.rng() % 1023);
  }
  bench.step(300);
  bench.note("register port holds %zu writes and %zu reads with responses held off",
             bench.rg.writes_unanswered(), bench.rg.reads_unanswered());
  bench.check(bench.rg.writes_unanswered() >= 8 && bench.rg.reads_unanswered() >= 8,
              "register port accepted fewer than 8 reads and 8 writes");
  bench.set_backpressure(50);
  bench.drain();
  bench.note("32 doorbells outstanding with B held off, then drained");
}

BC_TEST(bank_full, 200000) {
  start(bench, 100);
  tight(bench);
  const unsigned bank = 3 % NUM_BANKS;
  std::vector<unsigned> files;
  for (unsigned index = 0; index < 8; ++index) files.push_back(files_in_bank(bank, index));
  enable_slots(bench, files);

  uint64_t stalls = 0;
  bench.monitors.push_back([&](uint64_t) {
    if (bench.top->i_db_awvalid && !bench.top->o_db_awready) ++stalls;
  });
  MeshMaster mesh(bench);
  mesh.enabled = true;
  mesh.backlog = 8;
  mesh.pick_file = [&] { return files[bench.rng() % files.size()]; };
  CoreClaimer cores(bench);
  cores.enabled = true;
  cores.per_mille = 200;
  cores.max_per_slot = 2;
  bench.agents = {&mesh, &cores};
  bench.step(4000);
  mesh.enabled = false;
  cores.enabled = false;
  bench.drain();
  bench.agents.clear();
  bench.monitors.clear();
  bench.note("%llu doorbells into bank %u, %llu cycles with the address held off, %llu claims",
             (unsigned long long)mesh.doorbells, bank, (unsigned long long)stalls,
             (unsigned long long)cores.claims);
  bench.check(stalls > 0, "bank queue never pushed back on the doorbell port");
}

BC_TEST(same_cycle, 200000) {
  start(bench, 100);
  tight(bench);
  const unsigned file = fold(77);
  enable_slots(bench, {file});
  bench.wait(bench.doorbell(file, fold_id(900)));

  unsigned same = 0;
  for (unsigned trial = 0; trial < 70; ++trial) {
    int offset = int(trial % 7) - 3;
    uint32_t identity = fold_id(8 + trial);
    uint64_t at = bench.cycle + 6;
    TxnPtr set = bench.doorbell(file, identity, at);
    TxnPtr claim = bench.rg_read(file, BC_RG_CLAIM, 0, 2, BURST_INCR, at + offset);
    bench.wait(set);
    bench.wait(claim);
    if (set->addr_cycle == claim->addr_cycle && set->last_data_cycle == claim->addr_cycle) ++same;
    if (trial % 10 == 9) {
      bench.rg_read_now(file, BC_RG_CLAIM);
      bench.rg_read_now(file, BC_RG_TOP);
    }
  }
  bench.drain();
  bench.note("70 doorbell and claim pairs on one identity, %u in the same cycle", same);
  bench.check(same > 0, "no doorbell met its claim in the same cycle");
}

BC_TEST(same_word, 200000) {
  start(bench, 100);
  tight(bench);
  const unsigned file = fold(130);
  const unsigned word = 3;
  enable_slots(bench, {file});

  // eight sets open at a time keep the scoreboard's set of allowed orders small
  bench.db.knobs.max_writes = 8;
  uint64_t expected = 0;
  for (int n = 0; n < 200; ++n) {
    unsigned bit = unsigned(bench.rng() % 64);
    if (n % 5 == 0) bit = 17;
    bench.doorbell(file, 64 * word + bit);
    expected |= 1ull << bit;
  }
  bench.drain();
  TxnPtr take = bench.rg_read(file, BC_RG_TAKE(word), 0, 3);
  bench.wait(take);
  bench.check(take->rdata[0] == expected, "TAKE[%u] 0x%016llx, doorbells set 0x%016llx", word,
              (unsigned long long)take->rdata[0], (unsigned long long)expected);

  // the same word with claims and back-pressure
  bench.set_backpressure(60);
  CoreClaimer cores(bench);
  cores.enabled = true;
  cores.per_mille = 300;
  cores.max_per_slot = 2;
  cores.follow_lines = false;
  cores.slot_filter = [file](unsigned slot) { return slot == file; };
  bench.agents = {&cores};
  bench.db.knobs.max_writes = 4;
  for (int n = 0; n < 400; ++n) bench.doorbell(file, 64 * word + bench.rng() % 64);
  bench.drain();
  bench.agents.clear();
  bench.step(50);
  bench.drain();
  bench.note("600 doorbells to word %u of file %u, %llu claims", word, file,
             (unsigned long long)cores.claims);
}

BC_TEST(claim_pipeline, 200000) {
  start(bench, 100);
  tight(bench);
  const unsigned file = fold(201);
  enable_slots(bench, {file});

  unsigned pairs = 0;
  for (int round = 0; round < 30; ++round) {
    for (int n = 0; n < 6; ++n) bench.doorbell(file, 1 + bench.rng() % 1023);
    bench.drain();
    uint64_t at = bench.cycle + 3;
    TxnPtr first = bench.rg_read(file, BC_RG_CLAIM, 0, 2, BURST_INCR, at);
    TxnPtr second = bench.rg_read(file, BC_RG_CLAIM, 0, 2, BURST_INCR, at + 1);
    bench.wait(first);
    bench.wait(second);
    if (second->addr_cycle == first->addr_cycle + 1) ++pairs;
    uint32_t a = uint32_t(first->rdata[0]);
    uint32_t b = uint32_t(second->rdata[0]);
    bench.check(a == 0 || a != b, "two pipelined claims both returned 0x%08x", a);
  }
  bench.set_backpressure(50);
  for (int round = 0; round < 200; ++round) {
    bench.doorbell(file, 1 + bench.rng() % 1023);
    bench.rg_read(file, BC_RG_CLAIM);
    bench.rg_read(file, BC_RG_CLAIM);
  }
  bench.drain();
  bench.note("%u claim pairs in consecutive cycles, then 400 claims under back-pressure", pairs);
  bench.check(pairs > 0, "no claims accepted in consecutive cycles");
}

BC_TEST(claim_races, 200000) {
  start(bench, 100);
  tight(bench);
  unsigned trials = 0;

  for (int round = 0; round < 12; ++round) {
    unsigned file = unsigned(bench.rng() % NUM_FILES);
    enable_slots(bench, {file});
    uint32_t worse = NUM_IDS / 2 + bench.rng() % (NUM_IDS / 2 - 12);
    uint32_t better = 1 + bench.rng() % (NUM_IDS * 25 / 64);
    bench.wait(bench.doorbell(file, worse));

    // set of a better identity just before the claim
    TxnPtr claim;
    TxnPtr set = bench.doorbell(file, better);
    claim_after(bench, set, file, claim);
    bench.run_until([&] { return claim && claim->done; }, 2000, "claim behind a set");
    bench.check(claim->rdata[0] == claim_value(file, better),
                "claim behind set of %u returned 0x%08llx", better,
                (unsigned long long)claim->rdata[0]);

    // CLEAR_EN of the best just before the claim
    bench.wait(bench.doorbell(file, better));
    TxnPtr clear = bench.rg_write32(file, BC_RG_CLEAR_EN, better);
    claim.reset();
    claim_after(bench, clear, file, claim);
    bench.run_until([&] { return claim && claim->done; }, 2000, "claim behind CLEAR_EN");
    bench.check(claim->rdata[0] == claim_value(file, worse),
                "claim behind CLEAR_EN of %u returned 0x%08llx", better,
                (unsigned long long)claim->rdata[0]);
    bench.rg_write_now(file, BC_RG_CLEAR_PEND, better);
    bench.rg_write_now(file, BC_RG_SET_EN, better);

    // threshold write just before the claim, at or above and then below the best
    bench.wait(bench.doorbell(file, worse));
    TxnPtr threshold = bench.rg_write32(file, BC_RG_THRESHOLD, worse);
    claim.reset();
    claim_after(bench, threshold, file, claim);
    bench.run_until([&] { return claim && claim->done; }, 2000, "claim behind threshold");
    bench.check(claim->rdata[0] == 0, "claim behind threshold %u returned 0x%08llx", worse,
                (unsigned long long)claim->rdata[0]);
    threshold = bench.rg_write32(file, BC_RG_THRESHOLD, worse + 1);
    claim.reset();
    claim_after(bench, threshold, file, claim);
    bench.run_until([&] { return claim && claim->done; }, 2000, "claim behind threshold");
    bench.check(claim->rdata[0] == claim_value(file, worse),
                "claim behind threshold %u returned 0x%08llx", worse + 1,
                (unsigned long long)claim->rdata[0]);
    bench.rg_write_now(file, BC_RG_THRESHOLD, 0);
    trials += 4;
  }
  bench.drain();
  bench.note("%u claims right behind a better set, a CLEAR_EN and threshold writes", trials);
}

BC_TEST(claim_empty_word, 200000) {
  start(bench, 100);
  tight(bench);
  unsigned trials = 0;

  for (int round = 0; round < 16; ++round) {
    unsigned file = unsigned(bench.rng() % NUM_FILES);
    enable_slots(bench, {file});
    unsigned word = unsigned(bench.rng() % (WORDS - 3));
    uint32_t head = 64 * word + 1 + bench.rng() % 63;
    uint32_t next = 64 * (word + 1) + bench.rng() % 64;
    uint32_t last = 64 * (word + 2 + bench.rng() % (WORDS - word - 2)) + bench.rng() % 64;
    for (uint32_t identity : {head, next, last}) bench.doorbell(file, identity);
    bench.drain();

    uint64_t at = bench.cycle + 3;
    TxnPtr claim = bench.rg_read(file, BC_RG_CLAIM, 0, 2, BURST_INCR, at);
    TxnPtr clear;
    switch (round % 4) {
      case 0:
        clear = bench.rg_write32(file, BC_RG_CLEAR_PEND, next, at + (round / 4) % 2);
        break;
      case 1:
        clear = bench.rg_write32(file, BC_RG_CLEAR_EN, next, at + (round / 4) % 2);
        break;
      case 2:
        clear = bench.rg_write(file, BC_RG_PENDING(word + 1), {0}, 3, BURST_INCR, at + 1);
        break;
      default:
        clear = bench.rg_write(file, BC_RG_ENABLE(word + 1), {0}, 3, BURST_INCR, at);
        break;
    }
    bench.wait(claim);
    bench.wait(clear);
    bench.check(claim->rdata[0] == claim_value(file, head), "first claim 0x%08llx, expected %u",
                (unsigned long long)claim->rdata[0], head);
    uint32_t second = claim_now(bench, file);
    bench.check(second == claim_value(file, last), "claim after the clear 0x%08x, expected %u",
                second, last);
    bench.rg_write_now(file, BC_RG_ENABLE(word + 1), ~0ull);
    bench.rg_write_now(file, BC_RG_PENDING(word + 1), 0);
    ++trials;
  }
  bench.drain();
  bench.note("%u claims that empty a word, followed by a clear of the next word", trials);
}

BC_TEST(save_restore, 400000) {
  start(bench, 70);
  const unsigned file = fold(333);
  const unsigned other = 334;
  enable_slots(bench, {file, other});
  bench.rg_write_now(file, BC_RG_DELIVER, 0);

  MeshMaster mesh(bench);
  mesh.enabled = true;
  mesh.rate_pct = 40;
  mesh.pick_file = [&] { return bench.rng() % 4 ? file : other; };
  bench.agents = {&mesh};
  SaveRestore hypervisor(bench);

  std::set<uint32_t> saved;
  for (int round = 0; round < 8; ++round) {
    SaveRestore::Image image = hypervisor.save(file);
    for (unsigned word = 0; word < WORDS; ++word)
      for (unsigned bit = 0; bit < 64; ++bit)
        if ((image.pending[word] >> bit) & 1) saved.insert(64 * word + bit);
    bench.step(unsigned(bench.rng() % 200));
    hypervisor.restore(file, image);
  }
  mesh.enabled = false;
  bench.drain();
  bench.agents.clear();

  SaveRestore::Image last = hypervisor.save(file);
  unsigned lost = 0;
  for (uint32_t identity : bench.db_okay_by_file[file]) {
    if (!((last.pending[identity / 64] >> (identity % 64)) & 1)) ++lost;
  }
  bench.check(lost == 0, "%u accepted doorbells of file %u neither restored nor pending", lost,
              file);
  bench.note("8 saves with TAKE and restores with RESTORE under %llu doorbells, %zu identities "
             "passed through images, none lost",
             (unsigned long long)mesh.doorbells, saved.size());
}

}  // namespace bc
