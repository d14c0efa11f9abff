#include <algorithm>

#include "wired_common.h"

namespace bc {

// Edges raised during initialization wait in their bank's queue, which the
// bank does not take from until initialization ends, so sets to one word merge
// there past the largest set count.
BC_TEST(queue_merge_limit, 300000) {
  WiredBench wired(bench);
  wired.scoring.settle_after = 1600;
  bench.agents = {&wired.devices, &wired.wake, &wired.qchannel};
  wired.wake.set_all(true);
  bench.reset(4);
  wired.expect.reset();
  const unsigned file = 93, word = 5, first = 10, sources = 20;
  for (unsigned n = 0; n < sources; ++n)
    wired.route(first + n, Route::fixed(file, 64 * word + 3 * n + 1));
  bench.step(8);
  for (unsigned n = 0; n < sources; ++n) wired.devices.pulse(first + n, 2);
  bench.step(60);
  const bool in_init = (bench.apb_read(BC_CFG_STATUS) & BC_STATUS_INIT_DONE) == 0;
  bench.check(in_init, "initialization ended before every edge had reached its bank");

  bench.wait_init();
  tight(bench);
  wired.enable(file);
  bench.drain();
  auto messages = wired.settle(200);
  bench.check(messages.size() == sources, "the model raised %zu messages for %u edges",
              messages.size(), sources);

  // every identity comes back once, best first, checked against the model
  auto results = wired.claim_all(file, sources + 1);
  bench.check(results.size() == sources, "%zu identities claimed for %u edges", results.size(),
              sources);
  bench.note("%u edges to word %u of file %u raised during initialization, %zu claimed", sources,
             word, file, results.size());
}

// Edges raised during initialization leave a set queued in every bank, and two
// of their files swap slots while the sets wait. Claims and lines through both
// slots must then show the moved files.
BC_TEST(swap_queued_init, 300000) {
  WiredBench wired(bench);
  wired.scoring.settle_after = 1600;
  bench.agents = {&wired.devices, &wired.wake, &wired.qchannel};
  wired.wake.set_all(true);
  bench.reset(4);
  wired.expect.reset();

  // one guest file in each bank, with an edge source routed to it
  std::vector<unsigned> files;
  for (unsigned file = 0; files.size() < NUM_BANKS && file < NUM_FILES; ++file) {
    const bool bank_taken = std::any_of(files.begin(), files.end(), [file](unsigned other) {
      return bank_of(other) == bank_of(file);
    });
    if (file % FILES_PER_CORE != 0 && file > std::min(64u, NUM_FILES / 2) && !bank_taken)
      files.push_back(file);
  }
  const unsigned first_source = 40;
  for (unsigned n = 0; n < NUM_BANKS; ++n)
    wired.route(first_source + n, Route::fixed(files[n], 200 + 7 * n));
  bench.step(8);
  for (unsigned n = 0; n < NUM_BANKS; ++n) wired.devices.pulse(first_source + n, 2);
  bench.step(20);

  const uint32_t request = SwapRequest{files[0], files[1]}.to_register();
  const bool accepted = bench.apb_write(uint16_t(BC_CFG_SWAP), request);
  const bool legal = wired.expect.apb_write(BC_CFG_SWAP, request);
  bench.check(accepted && legal, "SWAP of slots %u and %u refused", files[0], files[1]);
  uint32_t status = 0;
  for (int poll = 0; poll < 100; ++poll) {
    status = bench.apb_read(uint16_t(BC_CFG_STATUS));
    if (!(status & BC_STATUS_SWAP_BUSY)) break;
  }
  wired.expect.swap_end();
  bench.check(!(status & BC_STATUS_SWAP_BUSY), "swap still in progress after 100 polls");
  bench.check(!(status & BC_STATUS_INIT_DONE), "initialization ended before the swap did");

  bench.wait_init();
  tight(bench);
  for (unsigned file : files) wired.enable(file);
  bench.drain();
  auto messages = wired.settle(200);
  bench.check(messages.size() == NUM_BANKS, "the model raised %zu messages for %u edges",
              messages.size(), NUM_BANKS);

  // each slot returns the identity of the file that is in it now, file number included
  unsigned claimed = 0;
  for (unsigned file : files) {
    bench.check(bench.irq(file) == wired.expect.line(file), "line of slot %u is %d", file,
                bench.irq(file));
    claimed += unsigned(wired.claim_all(file, 2).size());
  }
  bench.check(claimed == NUM_BANKS, "%u identities claimed for %u edges", claimed, NUM_BANKS);
  bench.note("swap of slots %u and %u with a set queued in each of the %u banks, %u claimed",
             files[0], files[1], NUM_BANKS, claimed);
}

// Edges raised early in initialization, three to one bank and one to another,
// must be seen by a PENDING read of each file whose address handshake follows
// the bound of Bank queues: ROWS_PER_BANK + 32 cycles after the release of
// reset, and 2 more for each operation that can be ahead of the set.
BC_TEST(wired_init_visible, 300000) {
  WiredBench wired(bench);
  wired.scoring.settle_after = 1600;
  bench.agents = {&wired.devices, &wired.wake, &wired.qchannel};
  wired.wake.set_all(true);
  const unsigned bank = unsigned(bench.rng() % NUM_BANKS);
  const unsigned other_bank = (bank + 1) % NUM_BANKS;
  const unsigned sources = std::min(4u, NUM_WIRED);
  unsigned latest = 0;
  for (unsigned round = 0; round < 4; ++round) {
    bench.reset(4);
    const uint64_t release = bench.cycle;
    wired.expect.reset();

    struct Target {
      unsigned file;
      unsigned identity;
    };
    std::vector<Target> targets;
    std::vector<unsigned> per_bank(NUM_BANKS, 0);
    for (unsigned source = 0; source < sources; ++source) {
      const unsigned target_bank = source + 1 < sources ? bank : other_bank;
      const unsigned file = files_in_bank(target_bank, (round + source) % (NUM_FILES / NUM_BANKS));
      const unsigned identity = 64 * (source + 1) + 1 + unsigned(bench.rng() % 63);
      targets.push_back({file, identity});
      ++per_bank[target_bank];
      wired.route(source, Route::fixed(file, identity));
    }
    bench.step(8 + round * 4);
    for (unsigned source = 0; source < sources; ++source) wired.devices.pulse(source, 2);
    bench.step(20);
    bench.check((bench.apb_read(BC_CFG_STATUS) & BC_STATUS_INIT_DONE) == 0,
                "round %u: initialization ended before the edges reached their banks", round);
    bench.wait_init();
    tight(bench);

    // every other set to the bank and the three port operations that the router may take first
    std::vector<TxnPtr> reads;
    for (const Target &target : targets) {
      const uint64_t due =
          release + ROWS_PER_BANK + 32 + 2 * (per_bank[bank_of(target.file)] - 1 + 3);
      reads.push_back(bench.rg_read(target.file, BC_RG_PENDING(target.identity / 64), 0, 3,
                                    BURST_INCR, due + 1));
    }
    for (size_t n = 0; n < reads.size(); ++n) {
      bench.wait(reads[n]);
      const Target &target = targets[n];
      const bool seen = (reads[n]->rdata[0] >> (target.identity % 64)) & 1;
      bench.check(seen,
                  "round %u: PENDING[%u] of file %u read 0x%016llx at cycle %llu, %llu cycles "
                  "after the release of reset, without identity %u",
                  round, target.identity / 64, target.file,
                  (unsigned long long)reads[n]->rdata[0], (unsigned long long)reads[n]->addr_cycle,
                  (unsigned long long)(reads[n]->addr_cycle - release), target.identity);
      latest = std::max(latest, unsigned(reads[n]->addr_cycle - release));
    }
    bench.drain();
    auto messages = wired.settle(200);
    bench.check(messages.size() == sources, "round %u: the model raised %zu messages for %u edges",
                round, messages.size(), sources);
  }
  bench.note("4 rounds of %u edges raised in initialization, each set seen by a read accepted by "
             "cycle %u after the release of reset",
             sources, latest);
}

}  // namespace bc
