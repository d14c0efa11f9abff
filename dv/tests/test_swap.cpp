#include <algorithm>
#include <map>
#include <string>

#include "bc_model.h"
#include "common.h"

namespace bc {

namespace {

struct SwapEnd {
  uint64_t last_busy = 0;
  uint64_t first_idle = 0;
};

bool guest(unsigned slot) { return slot % FILES_PER_CORE != 0; }

// the guest slot after skip others of the bank, counted round the bank's guests
unsigned guest_in_bank(unsigned bank, unsigned skip) {
  std::vector<unsigned> found;
  for (unsigned slot = 0; slot < NUM_FILES; ++slot)
    if (guest(slot) && bank_of(slot) == bank) found.push_back(slot);
  return found.empty() ? 1 : found[skip % found.size()];
}

// The register writes and the slot map go to the reference model as well, so
// that every expected claim, line and register value comes from it.
struct Swapper {
  Bench &bench;
  Model model;

  explicit Swapper(Bench &bench_in) : bench(bench_in), model(built_size()) {}

  ApbPtr post(unsigned first, unsigned second) {
    return bench.apb_post(true, uint16_t(BC_CFG_SWAP), SwapRequest{first, second}.to_register());
  }

  // the model decides whether the design must accept the write
  bool settle(const ApbPtr &txn) {
    bench.wait(txn);
    const bool accepted = model.apb_write(BC_CFG_SWAP, txn->wdata);
    const SwapRequest request = SwapRequest::from_register(txn->wdata);
    bench.check(txn->slverr == !accepted, "SWAP of slots %u and %u at cycle %llu: PSLVERR %d, %s",
                request.first, request.second, (unsigned long long)txn->done_cycle, txn->slverr,
                accepted ? "the swap is legal" : "the swap must be refused");
    return accepted && !txn->slverr;
  }

  bool swap(unsigned first, unsigned second) { return settle(post(first, second)); }

  SwapEnd wait_end(uint64_t limit = 2000) {
    SwapEnd end;
    const uint64_t start = bench.cycle;
    while (bench.cycle - start < limit) {
      ApbPtr txn = bench.apb_post(false, uint16_t(BC_CFG_STATUS));
      bench.wait(txn);
      if (txn->rdata & BC_STATUS_SWAP_BUSY) {
        end.last_busy = txn->done_cycle;
        continue;
      }
      end.first_idle = txn->done_cycle;
      break;
    }
    bench.check(end.first_idle != 0, "STATUS.SWAP_BUSY still 1 after %llu cycles",
                (unsigned long long)limit);
    model.swap_end();
    return end;
  }

  void prepare(unsigned slot) {
    const unsigned file = model.file_in_slot(slot);
    std::vector<uint64_t> ones(WORDS, ~0ull);
    bench.wait(bench.rg_write(slot, BC_RG_ENABLE(0), ones, 3));
    bench.wait(bench.rg_write32(slot, BC_RG_DELIVER, 1));
    for (unsigned word = 0; word < WORDS; ++word)
      model.execute(file, FileOp{OpKind::WriteEn, word, ~0ull});
    model.execute(file, FileOp{OpKind::WriteDeliver, 0, 1});
  }

  TxnPtr ring(unsigned file, uint32_t identity, uint64_t not_before = 0) {
    model.set(file, identity);
    return bench.doorbell(file, identity, not_before);
  }

  // claims until the file in the slot is empty, each result checked against the model
  void empty(unsigned slot) {
    for (int n = 0; n < 64; ++n) {
      TxnPtr txn = bench.rg_read(slot, BC_RG_CLAIM);
      bench.wait(txn);
      std::vector<uint64_t> expected;
      model.register_read(AddrPhase{slot * BC_PAGE_BYTES, 0, 2, 1}, expected);
      bench.check(txn->rdata[0] == expected[0], "slot %u: CLAIM 0x%08llx, the model expects 0x%08llx",
                  slot, (unsigned long long)txn->rdata[0], (unsigned long long)expected[0]);
      if (expected[0] == 0) return;
    }
  }

  void check_map(unsigned slot) {
    bool slverr = false;
    const uint32_t value = bench.apb_read(uint16_t(BC_CFG_SLOT_FILE(slot)), &slverr);
    bench.check(!slverr && value == model.file_in_slot(slot),
                "SLOT_FILE[%u] read %u (PSLVERR %d), expected %u", slot, value, slverr,
                model.file_in_slot(slot));
  }
};

// a register write whose data is held back keeps the swap from draining
TxnPtr stalled_write(Bench &bench, unsigned slot, uint64_t release) {
  auto txn = std::make_shared<AxiTxn>();
  txn->write = true;
  txn->id = uint8_t(bench.rng());
  txn->addr = slot * BC_PAGE_BYTES + BC_RG_THRESHOLD;
  txn->size = 2;
  txn->data = {0};
  txn->strb = {0x0F};
  txn->data_not_before = release;
  bench.rg.submit(txn, bench.cycle);
  bench.run_until([&] { return txn->addr_done; }, 200, "stalled write address");
  return txn;
}

}  // namespace

// every refusal, STATUS.SWAP_BUSY and SWAP read back
BC_TEST(swap_errors, 1000000) {
  start(bench, 100);
  tight(bench);
  Swapper test(bench);
  unsigned refused = 0;

  // slots out of range can only be named below full size, because the fields have 9 bits
  std::vector<std::array<unsigned, 2>> pairs = {{4, 5},   {5, 8}, {0, 1},
                                                {508, 2}, {7, 7}, {511, 511}};
  if (NUM_FILES < 511) {
    pairs.push_back({NUM_FILES - 1, NUM_FILES + 1});
    pairs.push_back({NUM_FILES + 2, 1});
  }
  for (auto &pair : pairs) {
    bench.check(!test.swap(pair[0], pair[1]), "SWAP of %u and %u accepted", pair[0], pair[1]);
    ++refused;
  }
  bool slverr = false;
  bench.check(bench.apb_read(uint16_t(BC_CFG_SWAP), &slverr) == 0 && !slverr,
              "SWAP reads non-zero after refused writes");

  // bits outside the slot fields are ignored
  const unsigned wide_first = fold(5), wide_second = fold(11);
  const uint32_t wide_value = SwapRequest{wide_first, wide_second}.to_register() | 0x7E007E00u;
  ApbPtr wide = bench.apb_post(true, uint16_t(BC_CFG_SWAP), wide_value);
  bench.check(test.settle(wide), "SWAP with extra bits set refused");
  test.wait_end();
  uint32_t value = bench.apb_read(uint16_t(BC_CFG_SWAP), &slverr);
  bench.check(value == SwapRequest{wide_first, wide_second}.to_register(),
              "SWAP read 0x%08x after a swap of %u and %u", value, wide_first, wide_second);
  test.check_map(wide_first);
  test.check_map(wide_second);

  // a swap held open by a write whose data is late
  const unsigned slot_a = fold(6), slot_b = fold(9);
  const uint64_t release = bench.cycle + 300;
  TxnPtr stalled = stalled_write(bench, fold(20), release);
  ApbPtr first = test.post(slot_a, slot_b);
  bench.check(test.settle(first), "SWAP of %u and %u refused", slot_a, slot_b);
  value = bench.apb_read(uint16_t(BC_CFG_STATUS));
  bench.check(value == (BC_STATUS_INIT_DONE | BC_STATUS_SWAP_BUSY), "STATUS 0x%08x during a swap",
              value);
  value = bench.apb_read(uint16_t(BC_CFG_SWAP));
  bench.check(value == (BC_SWAP_BUSY | SwapRequest{slot_a, slot_b}.to_register()),
              "SWAP 0x%08x during a swap", value);
  TxnPtr blocked = bench.rg_read(fold(30), BC_RG_TOP);
  for (auto &pair : {std::array<unsigned, 2>{1, 2}, std::array<unsigned, 2>{slot_a, slot_b}}) {
    bench.check(!test.settle(test.post(pair[0], pair[1])), "SWAP of %u and %u accepted while busy",
                pair[0], pair[1]);
    ++refused;
  }
  value = bench.apb_read(uint16_t(BC_CFG_SWAP));
  bench.check(value == (BC_SWAP_BUSY | SwapRequest{slot_a, slot_b}.to_register()),
              "SWAP 0x%08x after a refused write", value);
  bench.check(!blocked->addr_done, "register port accepted an address during the swap");
  const SwapEnd end = test.wait_end();
  bench.check(end.first_idle > release, "swap ended at %llu before the stalled data at %llu",
              (unsigned long long)end.first_idle, (unsigned long long)release);
  bench.wait(stalled);
  bench.wait(blocked);
  bench.check(blocked->addr_cycle > end.last_busy,
              "register port address at %llu while STATUS.SWAP_BUSY read 1 at %llu",
              (unsigned long long)blocked->addr_cycle, (unsigned long long)end.last_busy);
  test.check_map(slot_a);
  test.check_map(slot_b);
  for (unsigned slot : {1u, 2u, 3u, NUM_FILES - 1}) test.check_map(slot);
  bench.check(bench.apb_write(uint16_t(BC_CFG_SLOT_FILE(slot_a)), 0), "SLOT_FILE write refused");
  test.check_map(slot_a);
  bench.drain();
  bench.note("%u refused swaps with PSLVERR, busy for %llu cycles behind late write data, "
             "APB wait states up to %u",
             refused, (unsigned long long)(end.first_idle - first->done_cycle),
             bench.apb.max_waits_seen);
}

// lines of two files in different banks, with a doorbell raising one of them around the swap
BC_TEST(swap_lines, 2000000) {
  start(bench, 100);
  tight(bench);
  Swapper test(bench);
  unsigned rounds = 0;
  unsigned held = 0;

  for (int offset = -4; offset <= 12; ++offset) {
    for (unsigned variant = 0; variant < 2; ++variant) {
      const unsigned bank_a = unsigned(bench.rng() % NUM_BANKS);
      const unsigned bank_b = (bank_a + 1 + unsigned(bench.rng() % std::max(1u, NUM_BANKS - 1))) % NUM_BANKS;
      const unsigned slot_a = guest_in_bank(bank_a, unsigned(bench.rng() % 20));
      const unsigned slot_b = guest_in_bank(bank_b, unsigned(bench.rng() % 20));
      const unsigned file_a = test.model.file_in_slot(slot_a);
      const unsigned file_b = test.model.file_in_slot(slot_b);
      test.prepare(slot_a);
      test.prepare(slot_b);
      if (variant == 1) bench.wait(test.ring(file_b, 900));
      bench.drain();
      bench.step(30);

      // the doorbell raises the line of file a near the SWAP transfer
      ApbPtr swap = test.post(slot_a, slot_b);
      TxnPtr set = test.ring(file_a, 77, bench.cycle + 2 + offset);
      bench.wait(swap);
      const bool accepted = !swap->slverr;
      bench.check(accepted, "SWAP of %u and %u refused", slot_a, slot_b);
      test.model.apb_write(BC_CFG_SWAP, swap->wdata);

      // both lines keep their levels from the fourth cycle after the transfer
      const uint64_t frozen = swap->done_cycle + 4;
      bench.run_until([&] { return bench.cycle >= frozen; }, 10, "freeze");
      const bool level_a = bench.irq(slot_a);
      const bool level_b = bench.irq(slot_b);
      uint64_t changed = 0;
      auto watch = [&](uint64_t cycle) {
        if (changed == 0 && (bench.irq(slot_a) != level_a || bench.irq(slot_b) != level_b))
          changed = cycle;
      };
      bench.monitors.push_back(watch);
      const SwapEnd end = test.wait_end();
      bench.monitors.pop_back();
      bench.check(changed == 0 || changed + 1 >= end.last_busy,
                  "offset %d: a line changed at cycle %llu during the swap (busy at %llu)", offset,
                  (unsigned long long)changed, (unsigned long long)end.last_busy);
      if (end.last_busy >= frozen) ++held;

      // then each slot shows its new file
      bench.wait(set);
      const uint64_t settled = std::max(end.first_idle, set->resp_cycle) + LINE_BOUND_CYCLES;
      bench.run_until([&] { return bench.cycle > settled; }, 100, "line settle");
      for (unsigned slot : {slot_a, slot_b})
        bench.check(bench.irq(slot) == test.model.line(slot),
                    "offset %d: o_irq[%u] is %d after the swap, the file in it (%u) expects %d",
                    offset, slot, bench.irq(slot), test.model.file_in_slot(slot),
                    test.model.line(slot));
      test.empty(slot_a);
      test.empty(slot_b);
      bench.check(wait_line(bench, slot_a, false, 64) && wait_line(bench, slot_b, false, 64),
                  "lines of slots %u and %u stay high after their files were emptied", slot_a,
                  slot_b);
      ++rounds;
    }
  }
  bench.note("%u swaps of files in different banks with a doorbell at -4 to +12 cycles around "
             "the transfer, %u of them still busy at the freeze",
             rounds, held);
}

// a swap with sets queued in every bank and register operations in flight
BC_TEST(swap_queued, 2000000) {
  start(bench, 100);
  tight(bench);
  Swapper test(bench);
  MeshMaster mesh(bench);
  mesh.rate_pct = 100;
  mesh.backlog = 16;
  std::vector<unsigned> slots;
  for (unsigned bank = 0; bank < NUM_BANKS; ++bank) slots.push_back(guest_in_bank(bank, 3));
  for (unsigned slot : slots) test.prepare(slot);
  mesh.pick_file = [&] { return test.model.file_in_slot(slots[bench.rng() % slots.size()]); };
  mesh.pick_identity = [&](unsigned file) {
    const uint32_t identity = uint32_t(1 + bench.rng() % 200);
    test.model.set(file, identity);
    return identity;
  };
  bench.agents = {&mesh};

  unsigned swaps = 0;
  for (unsigned round = 0; round < 24; ++round) {
    mesh.enabled = true;
    bench.step(80);
    const size_t index = bench.rng() % slots.size();
    const unsigned first = slots[index];
    const unsigned second = slots[(index + 1 + bench.rng() % (slots.size() - 1)) % slots.size()];

    // register operations on both slots just ahead of the swap
    const unsigned file_first = test.model.file_in_slot(first);
    bench.rg_write32(first, BC_RG_SET_PEND, 300 + round);
    test.model.set(file_first, 300 + round);
    TxnPtr top = bench.rg_read(second, BC_RG_TOP);
    ApbPtr swap = test.post(first, second);
    bench.check(test.settle(swap), "SWAP of %u and %u refused", first, second);
    test.wait_end();
    bench.wait(top);
    ++swaps;
    bench.step(40);
    mesh.enabled = false;
    bench.drain();
    bench.step(80);
    for (unsigned slot : {first, second}) test.check_map(slot);
  }
  bench.agents.clear();

  // every set is still pending in the file that moved, claimed through its new slot
  for (unsigned slot : slots) test.empty(slot);
  bench.drain();
  bench.note("%u swaps with the doorbell port backed up into every bank, %llu doorbells",
             swaps, (unsigned long long)mesh.doorbells);
}

// claims in flight across a swap, and completions written through the new slot
BC_TEST(swap_claims, 2000000) {
  start(bench, 100);
  tight(bench);
  Swapper test(bench);
  unsigned checked = 0;
  unsigned before = 0;
  unsigned after = 0;

  for (unsigned round = 0; round < 40; ++round) {
    const unsigned slot_a = 1 + 4 * unsigned(bench.rng() % NUM_CORES);
    const unsigned slot_b = 2 + 4 * unsigned(bench.rng() % NUM_CORES);
    test.prepare(slot_a);
    test.prepare(slot_b);
    const unsigned file_a = test.model.file_in_slot(slot_a);
    const unsigned file_b = test.model.file_in_slot(slot_b);
    for (unsigned n = 0; n < 6; ++n) {
      bench.wait(test.ring(file_a, 10 + n));
      bench.wait(test.ring(file_b, 20 + n));
    }
    bench.drain();

    // claims to slot a posted on both sides of the SWAP transfer
    const uint64_t at = bench.cycle + 2;
    std::vector<TxnPtr> claims;
    for (unsigned n = 0; n < 6; ++n)
      claims.push_back(bench.rg_read(slot_a, BC_RG_CLAIM, 0, 2, BURST_INCR, at + 2 * n));
    ApbPtr swap = test.post(slot_a, slot_b);
    bench.wait(swap);
    bench.check(!swap->slverr, "SWAP of %u and %u refused", slot_a, slot_b);
    for (auto &claim : claims) bench.wait(claim);

    // the model replays the claims in address order around the swap
    bool swapped = false;
    std::vector<uint32_t> results;
    for (auto &claim : claims) {
      if (!swapped && claim->addr_cycle > swap->done_cycle) {
        test.model.apb_write(BC_CFG_SWAP, swap->wdata);
        swapped = true;
      }
      std::vector<uint64_t> expected;
      test.model.register_read(AddrPhase{slot_a * BC_PAGE_BYTES, 0, 2, 1}, expected);
      const uint32_t result = uint32_t(claim->rdata[0]);
      bench.check(result == expected[0],
                  "CLAIM of slot %u accepted at %llu (SWAP at %llu) returned 0x%08x, expected "
                  "0x%08x",
                  slot_a, (unsigned long long)claim->addr_cycle,
                  (unsigned long long)swap->done_cycle, result, uint32_t(expected[0]));
      ++(swapped ? after : before);
      results.push_back(result);
      ++checked;
    }
    if (!swapped) test.model.apb_write(BC_CFG_SWAP, swap->wdata);
    test.wait_end();

    // the completion names the file, written through the slot that now holds it
    for (uint32_t result : results) {
      if (BC_CLAIM_ID(result) == 0) continue;
      const unsigned file = BC_CLAIM_FILE(result);
      TxnPtr complete = bench.rg_write32(test.model.slot_of(file), BC_RG_COMPLETE, result);
      bench.wait(complete);
      bench.check(complete->resp == RESP_OKAY, "COMPLETE 0x%08x answered %u", result,
                  complete->resp);
    }
    bench.check(test.model.file_in_slot(slot_b) == file_a && test.model.file_in_slot(slot_a) == file_b,
                "model map after the swap");
    test.empty(slot_a);
    test.empty(slot_b);
    test.swap(slot_a, slot_b);
    test.wait_end();
  }
  bench.drain();
  bench.note("%u claims across 40 swaps, %u ordered before and %u after the swap, each "
             "completion written through the file's new slot",
             checked, before, after);
}

// the swap ends within its bound when nothing holds the register port back
BC_TEST(swap_duration, 2000000) {
  start(bench, 100);
  tight(bench);
  Swapper test(bench);
  uint64_t worst = 0;
  uint64_t longest = 0;

  for (unsigned round = 0; round < 64; ++round) {
    unsigned first = 0;
    unsigned second = 0;
    while (!guest(first) || !guest(second) || first == second) {
      first = unsigned(bench.rng() % NUM_FILES);
      second = unsigned(bench.rng() % NUM_FILES);
    }

    // register traffic in flight when the swap is written, array bursts in odd rounds;
    // no claim or TOP, which may add 10 cycles each behind another operation of their file
    std::vector<TxnPtr> traffic;
    for (unsigned n = 0; n < 4; ++n) {
      const unsigned slot = bench.rng() % 2 ? first : second;
      const unsigned beats = round % 2 ? 2 + unsigned(bench.rng() % (WORDS - 1)) : 1;
      if (n % 2)
        traffic.push_back(beats > 1 ? bench.rg_read(slot, BC_RG_PENDING(0), uint8_t(beats - 1), 3)
                                    : bench.rg_read(slot, BC_RG_THRESHOLD));
      else if (beats > 1)
        traffic.push_back(
            bench.rg_write(slot, BC_RG_RESTORE(0), std::vector<uint64_t>(beats, 0), 3));
      else
        traffic.push_back(bench.rg_write32(slot, BC_RG_SET_EN, 1 + unsigned(bench.rng() % 1023)));
    }
    ApbPtr swap = test.post(first, second);
    bench.check(test.settle(swap), "SWAP of %u and %u refused", first, second);
    const SwapEnd end = test.wait_end();
    const uint64_t busy = end.last_busy == 0 ? 0 : end.last_busy - swap->done_cycle;
    uint64_t array_beats = 0;
    for (auto &txn : traffic)
      if (txn->addr_done && txn->addr_cycle <= swap->done_cycle && txn->size == 3 && txn->len > 0)
        array_beats += txn->beats();
    const uint64_t bound = SWAP_BOUND_CYCLES + 3 * array_beats;
    bench.check(busy <= bound, "swap of %u and %u busy %llu cycles after its transfer, bound %llu",
                first, second, (unsigned long long)busy, (unsigned long long)bound);
    if (array_beats == 0) worst = std::max(worst, busy);
    longest = std::max(longest, busy);
    bench.drain();
    bench.step(unsigned(bench.rng() % 40));
  }
  bench.drain();
  bench.note("longest swap behind array bursts: busy %llu cycles after its transfer",
             (unsigned long long)longest);
  bench.measure("latest STATUS.SWAP_BUSY read 1 after the SWAP transfer", double(worst),
                double(SWAP_BOUND_CYCLES), true);
}

// moderation settings and an open window move with the file
BC_TEST(swap_moderation, 2000000) {
  start(bench, 100);
  tight(bench);
  Swapper test(bench);
  const uint32_t prescale = 3;
  bench.apb_write(uint16_t(BC_CFG_MOD_PRESCALE), prescale);
  test.model.apb_write(BC_CFG_MOD_PRESCALE, prescale);
  unsigned rounds = 0;

  for (unsigned round = 0; round < 16; ++round) {
    const unsigned bank_a = round % NUM_BANKS;
    const unsigned slot_a = guest_in_bank(bank_a, 5 + round);
    const unsigned slot_b = guest_in_bank((bank_a + 3) % NUM_BANKS, 7 + round);
    const unsigned file_a = test.model.file_in_slot(slot_a);
    const unsigned file_b = test.model.file_in_slot(slot_b);
    test.prepare(slot_a);
    test.prepare(slot_b);
    const uint32_t count_value = ModerationSettings{0, 3, 0}.to_register();
    const unsigned timer = 20;
    const uint32_t timer_value = ModerationSettings{0, 0, timer}.to_register();
    for (auto &entry : {std::make_pair(file_a, count_value), std::make_pair(file_b, timer_value)}) {
      bench.check(bench.apb_write(uint16_t(BC_CFG_MODERATION(entry.first)), entry.second),
                  "MODERATION[%u] write refused", entry.first);
      test.model.apb_write(BC_CFG_MODERATION(entry.first), entry.second);
    }

    // file a held with two of three sets, file b with its timer running
    bench.wait(test.ring(file_a, 30));
    bench.wait(test.ring(file_a, 31));
    TxnPtr opener = test.ring(file_b, 40);
    bench.wait(opener);
    const ReleaseBounds bounds =
        timer_release_bounds(std::max(opener->addr_cycle, opener->last_data_cycle), timer, prescale,
                             built_size());
    bench.check(test.swap(slot_a, slot_b), "SWAP of %u and %u refused", slot_a, slot_b);
    const SwapEnd end = test.wait_end();

    // the timer release shows on the slot that now holds file b
    const uint64_t latest = std::max(bounds.high_by, end.first_idle + LINE_BOUND_CYCLES);
    uint64_t high = 0;
    while (high == 0 && bench.cycle <= latest + 200) {
      if (bench.irq(slot_a))
        high = bench.cycle;
      else
        bench.step();
    }
    bench.check(high > bounds.low_through && high != 0 && high <= latest,
                "file %u moved to slot %u: line high at %llu, allowed %llu to %llu", file_b, slot_a,
                (unsigned long long)high, (unsigned long long)(bounds.low_through + 1),
                (unsigned long long)latest);
    bench.check(!bench.irq(slot_b), "slot %u high with file %u held at two of three sets", slot_b,
                file_a);

    // the third set of file a releases it in its new slot
    TxnPtr third = test.ring(file_a, 32);
    bench.run_until([&] { return third->addr_done && third->data_done; }, 200, "doorbell");
    const uint64_t accepted = std::max(third->addr_cycle, third->last_data_cycle);
    bench.check(test.model.line(slot_b), "model holds file %u after its third set", file_a);
    bench.check(wait_line(bench, slot_b, true, LINE_BOUND_CYCLES + 1) &&
                    bench.cycle <= accepted + LINE_BOUND_CYCLES,
                "file %u in slot %u: third set at %llu, line still low at %llu", file_a, slot_b,
                (unsigned long long)accepted, (unsigned long long)bench.cycle);
    bool slverr = false;
    const uint32_t value = bench.apb_read(uint16_t(BC_CFG_MODERATION(file_a)), &slverr);
    bench.check(!slverr && value == count_value, "MODERATION[%u] read 0x%08x after the swap",
                file_a, value);

    test.empty(slot_a);
    test.empty(slot_b);
    for (unsigned file : {file_a, file_b}) {
      bench.check(bench.apb_write(uint16_t(BC_CFG_MODERATION(file)), 0), "MODERATION refused");
      test.model.apb_write(BC_CFG_MODERATION(file), 0);
    }
    bench.check(test.swap(slot_a, slot_b), "swap back refused");
    test.wait_end();
    ++rounds;
  }
  bench.drain();
  bench.note("%u swaps of a count-held file and a running timer, each released in its new slot",
             rounds);
}

// a reset in the middle of a swap, and accesses from the first cycle after it
BC_TEST(swap_reset, 2000000) {
  start(bench, 100);
  tight(bench);
  unsigned resets = 0;

  for (unsigned round = 0; round < 6; ++round) {
    Swapper test(bench);
    const unsigned slot_a = 1 + 4 * unsigned(bench.rng() % NUM_CORES);
    const unsigned slot_b = 3 + 4 * unsigned(bench.rng() % NUM_CORES);
    test.prepare(slot_a);
    bench.wait(test.ring(test.model.file_in_slot(slot_a), 33));
    bench.drain();
    if (round % 2 == 0) {
      bench.check(test.swap(slot_a, slot_b), "SWAP refused");
      test.wait_end();
    }

    // held open by late write data, then reset
    stalled_write(bench, slot_b, bench.cycle + 1000);
    ApbPtr swap = test.post(slot_a, slot_b);
    bench.check(test.settle(swap), "SWAP refused");
    bench.step(5 + unsigned(bench.rng() % 20));
    bench.reset(2 + unsigned(bench.rng() % 6));
    ++resets;

    // the first accesses see the reset map
    TxnPtr top = bench.rg_read(slot_a, BC_RG_TOP);
    TxnPtr set = bench.doorbell(slot_b, 5);
    bench.wait_init();
    bench.wait(top);
    bench.wait(set);
    bench.check(top->rdata[0] == 0, "TOP of slot %u after reset read 0x%08llx", slot_a,
                (unsigned long long)top->rdata[0]);
    bench.check(top->addr_cycle <= bench.init_done_cycle(),
                "first access accepted at %llu, INIT_DONE read at %llu",
                (unsigned long long)top->addr_cycle, (unsigned long long)bench.init_done_cycle());
    bool slverr = false;
    for (unsigned slot : {slot_a, slot_b}) {
      const uint32_t value = bench.apb_read(uint16_t(BC_CFG_SLOT_FILE(slot)), &slverr);
      bench.check(value == slot, "SLOT_FILE[%u] read %u after reset", slot, value);
    }
    const uint32_t status = bench.apb_read(uint16_t(BC_CFG_STATUS));
    bench.check(status == BC_STATUS_INIT_DONE, "STATUS 0x%08x after reset", status);
    bench.check(bench.apb_read(uint16_t(BC_CFG_SWAP)) == 0, "SWAP not 0 after reset");
    bench.wait(bench.rg_write32(slot_b, BC_RG_SET_EN, 5));
    bench.wait(bench.rg_write32(slot_b, BC_RG_DELIVER, 1));
    const uint32_t claim = claim_now(bench, slot_b);
    bench.check(claim == claim_value(slot_b, 5), "CLAIM of slot %u after reset 0x%08x, expected 0x%08x",
                slot_b, claim, claim_value(slot_b, 5));
    bench.drain();
  }
  bench.note("%u resets in mid-swap, each followed by accesses from the first cycle", resets);
}

// random swaps and moderation under doorbells and claims
BC_TEST(swap_random, 4000000) {
  start(bench, 70);
  std::vector<unsigned> slots;
  for (unsigned core = 0; core < 8; ++core)
    for (unsigned slot = 1; slot < FILES_PER_CORE; ++slot) slots.push_back(16 * core + slot);
  slots.push_back(0);
  slots.push_back(64);
  enable_slots(bench, slots);
  bench.apb_write(uint16_t(BC_CFG_MOD_PRESCALE), 1);

  MeshMaster mesh(bench);
  mesh.enabled = true;
  mesh.rate_pct = 40;
  mesh.pick_file = [&] { return slots[bench.rng() % slots.size()]; };
  CoreClaimer cores(bench);
  cores.enabled = true;
  cores.per_mille = 80;
  cores.max_per_slot = 2;
  cores.complete_pct = 50;
  RemoteMesh remote(bench, mesh);
  bench.agents = {&mesh, &remote, &cores};

  unsigned written = 0;
  for (unsigned round = 0; round < 80; ++round) {
    bench.step(150 + unsigned(bench.rng() % 300));
    const unsigned first = slots[bench.rng() % slots.size()];
    const unsigned second = slots[bench.rng() % slots.size()];
    bench.apb_post(true, uint16_t(BC_CFG_SWAP), SwapRequest{first, second}.to_register());
    if (round % 3 == 0) {
      const unsigned file = slots[bench.rng() % slots.size()];
      const unsigned timer = bench.rng() % 2 ? unsigned(1 + bench.rng() % 30) : 0;
      bench.apb_post(
          true, uint16_t(BC_CFG_MODERATION(file)),
          ModerationSettings{unsigned(bench.rng() % 64), unsigned(bench.rng() % 8), timer}
              .to_register());
    }
    for (unsigned n = 0; n < 4; ++n) {
      bench.apb_post(false, uint16_t(BC_CFG_STATUS));
      bench.apb_post(false, uint16_t(BC_CFG_SWAP));
    }
    if (round % 5 == 0) bench.apb_post(false, uint16_t(BC_CFG_SLOT_FILE(first)));
    ++written;
  }

  // host slots beside a guest slot, with no swap in progress
  // Below full size few drawn pairs name a host and a guest slot in range, so
  // each host slot in range is offered here in both fields under the traffic.
  std::vector<unsigned> guests;
  for (unsigned slot : slots)
    if (guest(slot) && slot < NUM_FILES) guests.push_back(slot);
  for (unsigned host : {0u, 64u}) {
    if (host >= NUM_FILES) continue;
    const unsigned other = guests[bench.rng() % guests.size()];
    for (const SwapRequest &request : {SwapRequest{host, other}, SwapRequest{other, host}}) {
      while (bench.apb_read(uint16_t(BC_CFG_SWAP)) & BC_SWAP_BUSY) {
      }
      const bool accepted = bench.apb_write(uint16_t(BC_CFG_SWAP), request.to_register());
      bench.check(accepted == swap_legal(request, built_size()),
                  "SWAP of slots %u and %u %s with no swap in progress", request.first,
                  request.second, accepted ? "accepted" : "refused");
      ++written;
    }
  }
  mesh.enabled = false;
  cores.enabled = false;
  bench.drain();
  for (unsigned n = 0; n < 20; ++n) bench.apb_post(false, uint16_t(BC_CFG_STATUS));
  for (unsigned slot : slots) bench.apb_post(true, uint16_t(BC_CFG_MODERATION(slot)), 0);
  bench.drain();
  bench.step(400);
  cores.enabled = true;
  cores.per_mille = 500;
  bench.step(5000);
  cores.enabled = false;
  bench.drain();
  bench.step(200);
  bench.agents.clear();
  bench.note("%u swap writes, legal and not, under %llu doorbells and %llu claims on %zu slots",
             written, (unsigned long long)mesh.doorbells, (unsigned long long)cores.claims,
             slots.size());
}

namespace {

// register port work accepted in or before the SWAP transfer
struct Load {
  uint64_t array_beats = 0;
  unsigned claims = 0;
  bool data_given = true;

  uint64_t bound() const { return SWAP_BOUND_CYCLES + 3 * array_beats + 10 * claims; }
};

// A claim or TOP counts when another operation on its page was accepted in or
// before its own cycle, which is generous by at most the same-cycle case.
Load load_before(const std::vector<TxnPtr> &traffic, uint64_t transfer) {
  Load load;
  for (const TxnPtr &txn : traffic) {
    if (!txn->addr_done || txn->addr_cycle > transfer) continue;
    const uint32_t offset = txn->addr % BC_PAGE_BYTES;
    if (offset >= BC_RG_PENDING(0)) load.array_beats += txn->beats();
    if (txn->write && (!txn->data_done || txn->last_data_cycle > transfer)) load.data_given = false;
    if (txn->write || (offset != BC_RG_CLAIM && offset != BC_RG_TOP)) continue;
    for (const TxnPtr &other : traffic) {
      if (other == txn || !other->addr_done || other->addr_cycle > txn->addr_cycle) continue;
      if (other->addr / BC_PAGE_BYTES != txn->addr / BC_PAGE_BYTES) continue;
      ++load.claims;
      break;
    }
  }
  return load;
}

TxnPtr post_write(Bench &bench, unsigned slot, uint32_t offset, const std::vector<uint64_t> &data,
                  uint64_t addr_at, uint64_t data_at) {
  auto txn = std::make_shared<AxiTxn>();
  txn->write = true;
  txn->id = uint8_t(bench.rng());
  txn->addr = slot * BC_PAGE_BYTES + offset;
  txn->len = uint8_t(data.size() - 1);
  txn->size = offset >= BC_RG_PENDING(0) ? 3 : 2;
  txn->data = data;
  txn->strb.assign(data.size(), txn->size == 3 ? 0xFF : 0x0F);
  txn->addr_not_before = addr_at;
  txn->data_not_before = data_at;
  bench.rg.submit(txn, bench.cycle);
  return txn;
}

// one identity below 512 in each of the low eight words
std::vector<uint64_t> restore_words(Bench &bench) {
  std::vector<uint64_t> words(WORDS, 0);
  for (unsigned word = 0; word < 8; ++word) words[word] = 1ull << (1 + bench.rng() % 63);
  return words;
}

unsigned guest_for_bank(Bench &bench, const Model &model, unsigned bank,
                        const std::vector<unsigned> &avoid) {
  std::vector<unsigned> found;
  for (unsigned slot = 0; slot < NUM_FILES; ++slot)
    if (guest(slot) && bank_of(model.file_in_slot(slot)) == bank &&
        std::find(avoid.begin(), avoid.end(), slot) == avoid.end())
      found.push_back(slot);
  return found[bench.rng() % found.size()];
}

// host slots never take part in a swap, so their files stay put
unsigned host_in_bank(Bench &bench, unsigned bank, const std::vector<unsigned> &avoid) {
  std::vector<unsigned> found;
  for (unsigned slot = 0; slot < NUM_FILES; slot += FILES_PER_CORE)
    if (bank_of(slot) == bank && std::find(avoid.begin(), avoid.end(), slot) == avoid.end())
      found.push_back(slot);
  return found[bench.rng() % found.size()];
}

// Replays the traffic in address order with the swap after the addresses of
// its transfer cycle, and checks the reads tagged as having a single outcome.
void replay(Bench &bench, Swapper &test, std::vector<TxnPtr> traffic, const ApbPtr &swap) {
  std::stable_sort(traffic.begin(), traffic.end(),
                   [](const TxnPtr &x, const TxnPtr &y) { return x->addr_cycle < y->addr_cycle; });
  bool swapped = false;
  for (const TxnPtr &txn : traffic) {
    if (!swapped && txn->addr_cycle > swap->done_cycle) {
      test.model.apb_write(BC_CFG_SWAP, swap->wdata);
      swapped = true;
    }
    const AddrPhase phase{txn->addr, txn->len, txn->size, txn->burst};
    if (txn->write) {
      std::vector<WriteBeat> beats;
      for (unsigned beat = 0; beat < txn->beats(); ++beat)
        beats.push_back(WriteBeat{txn->data[beat], txn->strb[beat]});
      test.model.register_write(phase, beats);
      continue;
    }
    std::vector<uint64_t> expected;
    test.model.register_read(phase, expected);
    if (txn->tag == 0) continue;
    bench.check(!txn->rdata.empty() && txn->rdata[0] == expected[0],
                "read of 0x%08x accepted at %llu (SWAP at %llu) returned 0x%08llx, expected "
                "0x%08llx",
                txn->addr, (unsigned long long)txn->addr_cycle,
                (unsigned long long)swap->done_cycle,
                (unsigned long long)(txn->rdata.empty() ? 0 : txn->rdata[0]),
                (unsigned long long)expected[0]);
  }
  if (!swapped) test.model.apb_write(BC_CFG_SWAP, swap->wdata);
  test.model.swap_end();
}

void check_lines(Bench &bench, Swapper &test, std::initializer_list<unsigned> slots,
                 const char *when) {
  for (unsigned slot : slots)
    bench.check(bench.irq(slot) == test.model.line(slot),
                "%s: o_irq[%u] is %d at cycle %llu, file %u in it expects %d", when, slot,
                bench.irq(slot), (unsigned long long)bench.cycle, test.model.file_in_slot(slot),
                test.model.line(slot));
}

// lines of two slots that must keep their levels from the fourth cycle after the transfer
struct Freeze {
  Bench &bench;
  unsigned first;
  unsigned second;
  uint64_t from;
  bool level_first = false;
  bool level_second = false;
  uint64_t changed = 0;

  void operator()(uint64_t cycle) {
    if (cycle == from) {
      level_first = bench.irq(first);
      level_second = bench.irq(second);
    }
    if (cycle > from && changed == 0 &&
        (bench.irq(first) != level_first || bench.irq(second) != level_second))
      changed = cycle;
  }
};

}  // namespace

// the swap bound behind eight array writes and eight reads, claims among them,
// accepted up to the SWAP transfer with no back-pressure and no doorbells
BC_TEST(swap_bound_load, 3000000) {
  start(bench, 100);
  tight(bench);
  Swapper test(bench);
  const char *const variants[] = {"array reads and TAKE", "TOP and claims",
                                  "claims and array reads", "claims and array reads in one bank"};
  uint64_t longest[4] = {};
  uint64_t longest_bound[4] = {};
  uint64_t least_margin = UINT64_MAX;
  double worst_excess = -1e9;
  uint64_t latest_reopen = 0;
  uint64_t most_beats = 0;
  unsigned most_claims = 0;
  unsigned measured = 0;
  unsigned late_data = 0;

  for (unsigned round = 0; round < 16; ++round) {
    const unsigned variant = round % 4;
    const unsigned bank_a = unsigned(bench.rng() % NUM_BANKS);
    const unsigned bank_b =
        variant == 3 ? bank_a : (bank_a + 1 + unsigned(bench.rng() % std::max(1u, NUM_BANKS - 1))) % NUM_BANKS;
    const unsigned slot_a = guest_for_bank(bench, test.model, bank_a, {});
    const unsigned slot_b = guest_for_bank(bench, test.model, bank_b, {slot_a});
    const unsigned slot_c = host_in_bank(bench, bank_a, {});
    const unsigned slot_d = host_in_bank(bench, bank_a, {slot_c});
    test.prepare(slot_a);
    test.prepare(slot_b);
    const unsigned file_b = test.model.file_in_slot(slot_b);
    for (unsigned n = 0; n < 10; ++n) test.ring(file_b, 8 * n + 1 + unsigned(bench.rng() % 8));
    bench.drain();
    bench.step(20);

    // eight array writes, then eight reads released while the last write data is still coming
    std::vector<TxnPtr> traffic;
    std::vector<TxnPtr> writes;
    for (unsigned n = 0; n < 8; ++n) {
      writes.push_back(n % 4 == 0 ? post_write(bench, slot_c, BC_RG_ENABLE(0),
                                               std::vector<uint64_t>(WORDS, ~0ull), 0, 0)
                                  : post_write(bench, n % 2 ? slot_a : slot_d, BC_RG_RESTORE(0),
                                               restore_words(bench), 0, 0));
      traffic.push_back(writes.back());
    }
    const uint64_t held = UINT64_MAX;
    std::vector<TxnPtr> reads;
    auto single = [&](unsigned slot, uint32_t offset) {
      reads.push_back(bench.rg_read(slot, offset, 0, 2, BURST_INCR, held));
      reads.back()->tag = 1;
    };
    auto array = [&](unsigned slot, uint32_t offset) {
      reads.push_back(bench.rg_read(slot, offset, WORDS - 1, 3, BURST_INCR, held));
    };
    if (variant == 0) {
      for (unsigned n = 0; n < 8; ++n)
        array(n % 2 ? slot_a : slot_c, n % 2 == 0  ? BC_RG_TAKE(0)
                                       : n % 4 < 2 ? BC_RG_PENDING(0)
                                                   : BC_RG_ENABLE(0));
    } else if (variant == 1) {
      single(slot_b, BC_RG_TOP);
      for (unsigned n = 0; n < 7; ++n) single(slot_b, BC_RG_CLAIM);
    } else {
      single(slot_b, BC_RG_TOP);
      single(slot_b, BC_RG_CLAIM);
      array(slot_a, BC_RG_PENDING(0));
      single(slot_b, BC_RG_CLAIM);
      array(slot_c, BC_RG_TAKE(0));
      single(slot_b, BC_RG_CLAIM);
      array(slot_a, BC_RG_PENDING(0));
      single(slot_b, BC_RG_CLAIM);
    }
    traffic.insert(traffic.end(), reads.begin(), reads.end());
    auto beats_left = [&] {
      unsigned left = 0;
      for (const TxnPtr &txn : writes) left += txn->beats() - txn->beats_sent;
      return left;
    };
    const unsigned early = 4 * (round / 4 % 4);
    bench.run_until([&] { return beats_left() <= early; }, 1000, "write data");
    for (const TxnPtr &txn : reads) txn->addr_not_before = 0;

    // the transfer follows the last data beat, landing before or after the last read addresses
    bench.run_until([&] { return beats_left() == 0; }, 200, "write data");
    ApbPtr swap = test.post(slot_a, slot_b);
    bench.wait(swap);
    bench.check(!swap->slverr, "SWAP of %u and %u refused", slot_a, slot_b);
    const uint64_t transfer = swap->done_cycle;
    const SwapEnd end = test.wait_end(4000);
    for (const TxnPtr &txn : traffic) bench.wait(txn);

    const Load load = load_before(traffic, transfer);
    const uint64_t busy = end.last_busy > transfer ? end.last_busy - transfer : 0;
    uint64_t reopen = 0;
    for (const TxnPtr &txn : traffic)
      if (txn->addr_cycle > transfer && (reopen == 0 || txn->addr_cycle < reopen))
        reopen = txn->addr_cycle;
    if (load.data_given) {
      bench.check(busy <= load.bound(),
                  "round %u: swap of %u and %u busy %llu cycles after its transfer, bound %llu "
                  "(%llu array beats, %u claims)",
                  round, slot_a, slot_b, (unsigned long long)busy,
                  (unsigned long long)load.bound(), (unsigned long long)load.array_beats,
                  load.claims);
      ++measured;
      worst_excess = std::max(worst_excess, double(busy) - double(load.bound()));
      least_margin = std::min(least_margin, load.bound() - std::min(busy, load.bound()));
      if (busy >= longest[variant]) {
        longest[variant] = busy;
        longest_bound[variant] = load.bound();
      }
      most_beats = std::max(most_beats, load.array_beats);
      most_claims = std::max(most_claims, load.claims);
      if (reopen != 0) latest_reopen = std::max(latest_reopen, reopen - transfer);
    } else {
      ++late_data;
    }

    // slot map, lines and claims through both slots
    replay(bench, test, traffic, swap);
    test.check_map(slot_a);
    test.check_map(slot_b);
    bench.drain();
    bench.step(LINE_BOUND_CYCLES + 2);
    check_lines(bench, test, {slot_a, slot_b}, "after the swap");
    test.empty(slot_a);
    test.empty(slot_b);
  }
  bench.drain();
  bench.check(measured > 0, "no swap had every write's data in before its transfer");
  bench.note("%u swaps measured, %u with write data still due at the transfer; up to %llu array "
             "beats and %u counted claims ahead of a transfer",
             measured, late_data, (unsigned long long)most_beats, most_claims);
  for (unsigned variant = 0; variant < 4; ++variant)
    bench.note("%s: longest swap busy %llu cycles after its transfer, bound %llu",
               variants[variant], (unsigned long long)longest[variant],
               (unsigned long long)longest_bound[variant]);
  bench.note("least margin to the bound %llu cycles, waiting addresses accepted again at most %llu "
             "cycles after the transfer",
             (unsigned long long)least_margin, (unsigned long long)latest_reopen);
  bench.measure("swap busy past its bound, worst round", worst_excess, 0, true);
}

// responses held back and write data withheld past the bound, then released
BC_TEST(swap_bound_stretch, 3000000) {
  start(bench, 100);
  tight(bench);
  Swapper test(bench);
  const char *const kinds[] = {"rready low behind array reads", "rready low behind claims",
                               "bready low behind array writes", "write data withheld"};
  unsigned stretched[4] = {};
  uint64_t after_lift[4] = {};
  uint64_t longest[4] = {};
  double worst_excess = -1e9;
  unsigned rounds = 0;

  for (unsigned round = 0; round < 8; ++round) {
    const unsigned kind = round % 4;
    const unsigned bank_a = unsigned(bench.rng() % NUM_BANKS);
    const unsigned bank_b = (bank_a + 1 + unsigned(bench.rng() % std::max(1u, NUM_BANKS - 1))) % NUM_BANKS;
    const unsigned slot_a = guest_for_bank(bench, test.model, bank_a, {});
    const unsigned slot_b = guest_for_bank(bench, test.model, bank_b, {slot_a});
    const unsigned slot_c = host_in_bank(bench, bank_a, {});
    const unsigned slot_d = host_in_bank(bench, bank_b, {});
    test.prepare(slot_a);
    test.prepare(slot_b);
    const unsigned file_b = test.model.file_in_slot(slot_b);
    if (kind == 1)
      for (unsigned n = 0; n < 10; ++n) test.ring(file_b, 8 * n + 1 + unsigned(bench.rng() % 8));
    bench.drain();
    bench.step(40);

    // back-pressure first, then the traffic that it holds
    if (kind < 2) bench.rg.knobs.rready_pct = 0;
    if (kind == 2) bench.rg.knobs.bready_pct = 0;
    const uint64_t withheld = kind == 3 ? UINT64_MAX : 0;
    std::vector<TxnPtr> traffic;
    std::vector<TxnPtr> writes;
    const unsigned write_count = kind < 2 ? 2 : 8;
    for (unsigned n = 0; n < write_count; ++n) {
      std::vector<uint64_t> data = restore_words(bench);
      data.resize(WORDS / 2);
      TxnPtr txn = n % 4 == 2 ? post_write(bench, slot_c, BC_RG_ENABLE(0),
                                           std::vector<uint64_t>(WORDS / 2, ~0ull), 0, withheld)
                              : post_write(bench, n % 2 ? slot_d : slot_a, BC_RG_RESTORE(0), data,
                                           0, withheld);
      traffic.push_back(txn);
      writes.push_back(txn);
    }
    if (kind == 1) {
      TxnPtr top = bench.rg_read(slot_b, BC_RG_TOP);
      top->tag = 1;
      traffic.push_back(top);
      for (unsigned n = 0; n < 7; ++n) {
        TxnPtr claim = bench.rg_read(slot_b, BC_RG_CLAIM);
        claim->tag = 1;
        traffic.push_back(claim);
      }
    } else {
      const unsigned reads = kind == 0 ? 8 : 2;
      for (unsigned n = 0; n < reads; ++n)
        traffic.push_back(bench.rg_read(n % 2 ? slot_c : slot_a,
                                        n % 2       ? BC_RG_TAKE(0)
                                        : n % 4 < 2 ? BC_RG_PENDING(0)
                                                    : BC_RG_ENABLE(0),
                                        WORDS / 2 - 1, 3));
    }

    // the swap follows the last address the port takes, and the last data beat unless withheld
    unsigned taken = 0;
    for (unsigned idle = 0; idle < 16; ++idle) {
      bool ready = true;
      unsigned now_taken = 0;
      for (const TxnPtr &txn : traffic) {
        ready &= txn->addr_done && (!txn->write || kind == 3 || txn->data_done);
        now_taken += txn->addr_done;
      }
      if (ready) break;
      if (now_taken != taken) idle = 0;
      taken = now_taken;
      bench.step();
    }
    ApbPtr swap = test.post(slot_a, slot_b);
    bench.wait(swap);
    bench.check(!swap->slverr, "SWAP of %u and %u refused", slot_a, slot_b);
    const uint64_t transfer = swap->done_cycle;
    const Load load = load_before(traffic, transfer);
    const uint64_t lift = transfer + load.bound() + 100;

    // doorbells keep arriving for the file in slot b, with identities behind every claim
    std::vector<TxnPtr> doorbells;
    for (unsigned n = 0; n < 4; ++n)
      doorbells.push_back(
          test.ring(file_b, 600 + 8 * n + unsigned(bench.rng() % 8), transfer + 2 + 6 * n));

    bool lifted = false;
    auto release = [&] {
      if (lifted) return;
      lifted = true;
      bench.rg.knobs.rready_pct = 100;
      bench.rg.knobs.bready_pct = 100;
      for (const TxnPtr &txn : writes) txn->data_not_before = 0;
    };
    Freeze freeze{bench, slot_a, slot_b, transfer + 4};
    bench.monitors.push_back([&](uint64_t cycle) {
      freeze(cycle);
      if (cycle + 1 >= lift) release();
    });
    const SwapEnd end = test.wait_end(lift - bench.cycle + load.bound() + 1000);
    bench.monitors.pop_back();
    const bool ended_held = !lifted;
    release();

    // the bound is counted again from the lift, because its conditions hold from there on
    const uint64_t busy = end.last_busy > transfer ? end.last_busy - transfer : 0;
    if (!ended_held) {
      bench.check(end.last_busy <= lift + load.bound(),
                  "round %u (%s): swap still busy at %llu, %llu cycles after the lift at %llu, "
                  "bound %llu",
                  round, kinds[kind], (unsigned long long)end.last_busy,
                  (unsigned long long)(end.last_busy - lift), (unsigned long long)lift,
                  (unsigned long long)load.bound());
      after_lift[kind] =
          std::max(after_lift[kind], end.last_busy > lift ? end.last_busy - lift : 0);
      worst_excess = std::max(worst_excess, double(end.last_busy) - double(lift + load.bound()));
    }
    if (busy > load.bound()) ++stretched[kind];
    longest[kind] = std::max(longest[kind], busy);
    bench.note("%s: %llu array beats and %u claims ahead, bound %llu, lifted %llu cycles after "
               "the transfer, busy %llu",
               kinds[kind], (unsigned long long)load.array_beats, load.claims,
               (unsigned long long)load.bound(), (unsigned long long)(lift - transfer),
               (unsigned long long)busy);
    bench.check(freeze.changed == 0 || freeze.changed + 1 >= end.last_busy,
                "round %u (%s): a line of slot %u or %u changed at %llu during the swap (busy at "
                "%llu)",
                round, kinds[kind], slot_a, slot_b, (unsigned long long)freeze.changed,
                (unsigned long long)end.last_busy);

    for (const TxnPtr &txn : traffic) bench.wait(txn);
    for (const TxnPtr &txn : doorbells) bench.wait(txn);
    replay(bench, test, traffic, swap);
    test.check_map(slot_a);
    test.check_map(slot_b);
    bench.drain();
    bench.step(LINE_BOUND_CYCLES + 2);
    check_lines(bench, test, {slot_a, slot_b}, kinds[kind]);
    test.empty(slot_a);
    test.empty(slot_b);
    ++rounds;
  }
  bench.drain();
  for (unsigned kind = 0; kind < 4; ++kind)
    bench.note("%s: %u of 2 swaps held past their bound, longest busy %llu cycles after the "
               "transfer, at most %llu cycles after the lift",
               kinds[kind], stretched[kind], (unsigned long long)longest[kind],
               (unsigned long long)after_lift[kind]);
  bench.note("%u swaps, each map, line and claim checked afterwards", rounds);
  bench.measure("swap busy past its bound from the lift", worst_excess, 0, true);
}

namespace {
// every change of a slot's line from a given cycle on
struct LineLog {
  struct Change {
    uint64_t cycle;
    unsigned slot;
    bool level;
  };

  Bench &bench;
  std::vector<bool> initial;
  std::vector<bool> level;
  std::vector<Change> changes;

  explicit LineLog(Bench &bench_in) : bench(bench_in), level(NUM_FILES) {
    for (unsigned slot = 0; slot < NUM_FILES; ++slot) level[slot] = bench.irq(slot);
    initial = level;
  }

  bool level_before(unsigned slot, uint64_t cycle) const {
    bool value = initial[slot];
    for (const Change &change : changes)
      if (change.slot == slot && change.cycle < cycle) value = change.level;
    return value;
  }

  void operator()(uint64_t cycle) {
    for (unsigned slot = 0; slot < NUM_FILES; ++slot)
      if (bench.irq(slot) != level[slot]) {
        level[slot] = bench.irq(slot);
        changes.push_back({cycle, slot, level[slot]});
      }
  }
};

unsigned local_of(unsigned file) { return file / NUM_BANKS; }

// A file that the round changes, the level of its line after the change and
// the cycle in which the operation that makes it was accepted (0 for a timer
// release). The change cannot wait before that cycle.
struct LevelChange {
  unsigned file;
  bool level;
  uint64_t from = 0;
};

uint64_t accepted_at(const TxnPtr &txn) {
  if (!txn->addr_done || !txn->data_done) return UINT64_MAX;
  return txn->write ? std::max(txn->addr_cycle, txn->last_data_cycle) : txn->addr_cycle;
}

// The moved file's change waits from the end of the swap, and the bank takes
// each other file with a change waiting at most once ahead of it. Those are
// the partner when it sits in the same bank, which has a change waiting from
// the end of the swap, and each changing file of the bank whose line had not
// shown its new level by the last busy read and whose operation was accepted
// before the moved line showed.
struct MovedLine {
  unsigned file = 0;
  unsigned slot = 0;
  bool level = false;
  uint64_t shown = 0;
  unsigned ahead = 0;
  unsigned seen = 0;
  uint64_t due = 0;
};

MovedLine moved_line(const LineLog &log, const Model &model, unsigned file, unsigned partner,
                     bool level, const SwapEnd &end, const std::vector<LevelChange> &changing) {
  MovedLine moved;
  moved.file = file;
  moved.slot = model.slot_of(file);
  moved.level = level;
  if (log.level_before(moved.slot, end.last_busy) == level) {
    moved.shown = end.last_busy;
  } else {
    for (const LineLog::Change &change : log.changes) {
      if (change.cycle < end.last_busy) continue;
      if (change.slot == moved.slot && change.level == level) {
        moved.shown = change.cycle;
        break;
      }
      const unsigned other = model.file_in_slot(change.slot);
      if (other != file && bank_of(other) == bank_of(file)) ++moved.seen;
    }
  }
  const uint64_t until = moved.shown ? moved.shown : UINT64_MAX;
  if (bank_of(partner) == bank_of(file)) ++moved.ahead;
  for (const LevelChange &change : changing)
    if (change.file != file && change.file != partner && bank_of(change.file) == bank_of(file) &&
        change.from < until &&
        log.level_before(model.slot_of(change.file), end.last_busy) != change.level)
      ++moved.ahead;
  moved.due = end.first_idle + LINE_BOUND_CYCLES + moved.ahead + 1;
  return moved;
}

}  // namespace

// line updates of the swapped files behind doorbells to every other file of
// their banks and eight THRESHOLD writes whose late data holds the swap open
BC_TEST(swap_line_backlog, 3000000) {
  start(bench, 100);
  tight(bench);
  Swapper test(bench);
  const unsigned bank_x = unsigned(bench.rng() % NUM_BANKS);
  const unsigned bank_y = (bank_x + 1 + unsigned(bench.rng() % std::max(1u, NUM_BANKS - 1))) % NUM_BANKS;

  // every file of both banks enabled and delivering
  std::vector<unsigned> files;
  for (unsigned file = 0; file < NUM_FILES; ++file)
    if (bank_of(file) == bank_x || bank_of(file) == bank_y) files.push_back(file);
  for (unsigned file : files) {
    const unsigned slot = test.model.slot_of(file);
    bench.rg_write(slot, BC_RG_ENABLE(0), std::vector<uint64_t>(WORDS, ~0ull), 3);
    bench.rg_write32(slot, BC_RG_DELIVER, 1);
    for (unsigned word = 0; word < WORDS; ++word)
      test.model.execute(file, FileOp{OpKind::WriteEn, word, ~0ull});
    test.model.execute(file, FileOp{OpKind::WriteDeliver, 0, 1});
  }
  bench.drain();

  // four files of each bank in host slots toggle their threshold every round
  std::vector<unsigned> toggled;
  for (unsigned n = 0; n < 8; ++n)
    toggled.push_back(host_in_bank(bench, n < 4 ? bank_x : bank_y, toggled));
  for (unsigned slot : toggled) bench.wait(test.ring(slot, 700));
  bench.drain();

  uint64_t worst_delay = 0;
  uint64_t worst_from_idle = 0;
  double worst_margin = -1e9;
  unsigned most_ahead = 0;
  unsigned most_seen = 0;
  uint64_t most_doorbells_after = 0;
  unsigned held_open = 0;
  unsigned changes = 0;
  unsigned accepted_early = 0;
  unsigned most_waiting = 0;

  for (unsigned round = 0; round < 16; ++round) {
    const unsigned variant = round % 4;
    const unsigned slot_a = guest_for_bank(bench, test.model, bank_x, {});
    const unsigned slot_b = guest_for_bank(bench, test.model, bank_y, {slot_a});
    const unsigned file_a = test.model.file_in_slot(slot_a);
    const unsigned file_b = test.model.file_in_slot(slot_b);
    if (variant == 0 || variant == 3) test.ring(file_a, 50);
    if (variant == 1) test.ring(file_b, 60);
    bench.drain();
    bench.step(80);

    // THRESHOLD writes accepted ahead of the swap, their data held back
    const uint32_t threshold = round % 2 ? 0 : 1;
    std::vector<TxnPtr> writes;
    for (unsigned slot : toggled)
      writes.push_back(post_write(bench, slot, BC_RG_THRESHOLD, {threshold}, 0, UINT64_MAX));
    bench.step(24);
    for (const TxnPtr &txn : writes) accepted_early += txn->addr_done;
    ApbPtr swap = test.post(slot_a, slot_b);
    bench.wait(swap);
    bench.check(!swap->slverr, "SWAP of %u and %u refused", slot_a, slot_b);
    const uint64_t transfer = swap->done_cycle;
    const uint64_t release = transfer + 160;
    for (const TxnPtr &txn : writes) txn->data_not_before = release;

    // the doorbell port keeps its order, so the set held in the swap goes ahead of the burst
    TxnPtr held_set;
    if (variant == 2) held_set = test.ring(file_a, 70, transfer + 10);
    if (variant == 3) held_set = test.ring(file_b, 80, transfer + 10);

    // one doorbell to every other file running through the release, the banks taking turns in
    // even rounds and one bank after the other in odd rounds
    std::vector<unsigned> others[2];
    for (unsigned file : files)
      if (file != file_a && file != file_b &&
          std::find(toggled.begin(), toggled.end(), file) == toggled.end())
        others[bank_of(file) == bank_x ? 0 : 1].push_back(file);
    for (auto &list : others) std::shuffle(list.begin(), list.end(), bench.rng);
    const uint64_t burst = release - 100 + variant * 24;
    std::vector<TxnPtr> doorbells;
    std::vector<std::pair<unsigned, uint32_t>> rung;
    std::vector<unsigned> order;
    const unsigned first_bank = round / 2 % 2;
    if (round % 2) {
      order = others[first_bank];
      order.insert(order.end(), others[1 - first_bank].begin(), others[1 - first_bank].end());
    } else {
      for (size_t n = 0; n < std::max(others[0].size(), others[1].size()); ++n)
        for (auto &list : others)
          if (n < list.size()) order.push_back(list[n]);
    }
    for (unsigned file : order) {
      const uint32_t identity = uint32_t(1 + bench.rng() % (NUM_IDS - 1));
      doorbells.push_back(test.ring(file, identity, burst));
      rung.emplace_back(file, identity);
    }
    Freeze freeze{bench, slot_a, slot_b, transfer + 4};
    uint64_t last_change[2] = {0, 0};
    bool level[2] = {bench.irq(slot_a), bench.irq(slot_b)};
    std::vector<unsigned> waiting;
    LineLog log(bench);
    bench.monitors.push_back([&](uint64_t cycle) {
      freeze(cycle);
      log(cycle);
      unsigned count = 0;
      for (size_t n = 0; n < doorbells.size(); ++n)
        count += doorbells[n]->addr_done && doorbells[n]->data_done &&
                 !bench.irq(test.model.slot_of(rung[n].first));
      waiting.resize(cycle - transfer + 1);
      waiting[cycle - transfer] = count;
      const unsigned slots[2] = {slot_a, slot_b};
      for (unsigned n = 0; n < 2; ++n)
        if (bench.irq(slots[n]) != level[n]) {
          level[n] = bench.irq(slots[n]);
          last_change[n] = cycle;
        }
    });
    const SwapEnd end = test.wait_end(3000);
    test.model.apb_write(BC_CFG_SWAP, swap->wdata);
    test.model.swap_end();
    if (end.last_busy >= release) ++held_open;
    bench.check(freeze.changed == 0 || freeze.changed + 1 >= end.last_busy,
                "round %u: a line of slot %u or %u changed at %llu during the swap (busy at %llu)",
                round, slot_a, slot_b, (unsigned long long)freeze.changed,
                (unsigned long long)end.last_busy);
    uint64_t after = 0;
    for (const TxnPtr &txn : doorbells)
      if (!txn->addr_done || txn->addr_cycle > end.last_busy) ++after;
    most_doorbells_after = std::max(most_doorbells_after, after);
    if (end.last_busy > transfer && end.last_busy - transfer < waiting.size())
      most_waiting = std::max(most_waiting, waiting[end.last_busy - transfer]);

    // The swap ended after its last busy read and no later than the first idle
    // one. Each moved line is due 16 cycles after that, plus one for each file
    // of its bank that can be taken ahead of it. Every other file of both banks
    // changes level once in the round, the rung ones up and the toggled ones to
    // the level of their new threshold.
    bench.run_until([&] { return bench.cycle > end.first_idle + 3 * LINE_BOUND_CYCLES; }, 200,
                    "line deadline");
    std::vector<LevelChange> changing;
    for (size_t n = 0; n < rung.size(); ++n)
      changing.push_back({rung[n].first, true, accepted_at(doorbells[n])});
    for (size_t n = 0; n < toggled.size(); ++n)
      changing.push_back({toggled[n], threshold == 0, accepted_at(writes[n])});
    for (unsigned file : {file_a, file_b}) {
      const unsigned partner = file == file_a ? file_b : file_a;
      const MovedLine moved = moved_line(log, test.model, file, partner,
                                         test.model.line(test.model.slot_of(file)), end, changing);
      bench.check(moved.shown != 0 && moved.shown <= moved.due,
                  "round %u: o_irq[%u] showed file %u at cycle %llu, due by %llu (swap ended by "
                  "%llu, %u files of its bank can be taken ahead, %u line changes of them seen)",
                  round, moved.slot, file, (unsigned long long)moved.shown,
                  (unsigned long long)moved.due, (unsigned long long)end.first_idle, moved.ahead,
                  moved.seen);
      if (moved.shown != 0)
        worst_margin = std::max(worst_margin, double(moved.shown) - double(moved.due));
      most_ahead = std::max(most_ahead, moved.ahead);
      most_seen = std::max(most_seen, moved.seen);
    }
    check_lines(bench, test, {slot_a, slot_b}, "48 cycles after the swap");
    bench.monitors.pop_back();
    for (uint64_t changed : last_change) {
      if (changed <= transfer + 4) continue;
      ++changes;
      worst_delay = std::max(worst_delay, changed - end.last_busy);
      if (changed > end.first_idle)
        worst_from_idle = std::max(worst_from_idle, changed - end.first_idle);
    }

    // every doorbell claimed back through the slot that holds its file
    for (const TxnPtr &txn : writes) bench.wait(txn);
    for (unsigned slot : toggled)
      test.model.execute(slot, FileOp{OpKind::WriteThreshold, 0, threshold});
    if (held_set) bench.wait(held_set);
    bench.drain();
    std::vector<std::pair<unsigned, TxnPtr>> claims;
    for (auto &entry : rung)
      claims.emplace_back(entry.first, bench.rg_read(test.model.slot_of(entry.first), BC_RG_CLAIM));
    bench.drain();
    for (auto &entry : claims) {
      std::vector<uint64_t> expected;
      test.model.register_read(
          AddrPhase{test.model.slot_of(entry.first) * BC_PAGE_BYTES + BC_RG_CLAIM, 0, 2, 1},
          expected);
      bench.check(entry.second->rdata[0] == expected[0],
                  "file %u: CLAIM 0x%08llx after the burst, expected 0x%08llx", entry.first,
                  (unsigned long long)entry.second->rdata[0], (unsigned long long)expected[0]);
    }
    test.check_map(slot_a);
    test.check_map(slot_b);
    test.empty(slot_a);
    test.empty(slot_b);
  }
  bench.drain();
  bench.step(100);
  bench.note("16 swaps with lines of the %zu files of their banks changing around the end, up to "
             "%llu doorbells still to come when the swap ended, %u swaps held open to the "
             "threshold data, %u threshold write addresses taken ahead of their data",
             files.size(), (unsigned long long)most_doorbells_after, held_open, accepted_early);
  bench.note("up to %u accepted doorbells with their lines still low at the last busy read",
             most_waiting);
  bench.note("%u line changes of the swapped slots, the latest %llu cycles after the last busy "
             "read and %llu cycles after the first idle one",
             changes, (unsigned long long)worst_delay, (unsigned long long)worst_from_idle);
  bench.note("up to %u files of its bank could be taken ahead of a moved file, up to %u line "
             "changes of them seen from the last busy read until the moved line showed",
             most_ahead, most_seen);
  bench.measure("moved line past 16 + n after the swap", worst_margin, 0, true);
}


// claims alternating with CLEAR_PEND writes on one slot just before the SWAP
// transfer, each claim emptying its word and each clear the next one
BC_TEST(swap_claim_clear, 3000000) {
  start(bench, 100);
  tight(bench);
  Swapper test(bench);
  const char *const variants[] = {"one slot, two banks", "one slot, one bank",
                                  "both slots, two banks", "transfer before the last pair"};
  uint64_t longest[4] = {};
  uint64_t longest_bound[4] = {};
  double worst_excess = -1e9;
  unsigned measured = 0;
  unsigned past_base = 0;
  unsigned claims_seen = 0;

  for (unsigned round = 0; round < 16; ++round) {
    const unsigned variant = round % 4;
    const unsigned bank_a = unsigned(bench.rng() % NUM_BANKS);
    const unsigned bank_b =
        variant == 1 ? bank_a : (bank_a + 1 + unsigned(bench.rng() % std::max(1u, NUM_BANKS - 1))) % NUM_BANKS;
    const unsigned slot_a = guest_for_bank(bench, test.model, bank_a, {});
    const unsigned slot_b = guest_for_bank(bench, test.model, bank_b, {slot_a});
    test.prepare(slot_a);
    test.prepare(slot_b);

    // one identity alone in each word of the files that run the pattern
    std::vector<unsigned> pattern_slots{slot_a};
    if (variant == 2) pattern_slots.push_back(slot_b);
    std::map<unsigned, std::vector<uint32_t>> planted;
    for (unsigned slot : pattern_slots) {
      const unsigned file = test.model.file_in_slot(slot);
      for (unsigned word = 0; word < WORDS; ++word) {
        const uint32_t identity = 64 * word + 1 + unsigned(bench.rng() % 63);
        planted[file].push_back(identity);
        test.ring(file, identity);
      }
    }
    if (variant != 2) test.ring(test.model.file_in_slot(slot_b), 1 + unsigned(bench.rng() % 900));
    bench.drain();
    bench.step(40);

    // claim k at base + 2k and the clear of word 2k + 1 in the cycle after
    const uint64_t base = bench.cycle + 4;
    std::vector<TxnPtr> traffic;
    std::vector<std::pair<unsigned, TxnPtr>> claims;
    std::map<unsigned, std::vector<uint32_t>> cleared;
    for (unsigned pair = 0; pair < WORDS / 2; ++pair)
      for (unsigned slot : pattern_slots) {
        const unsigned file = test.model.file_in_slot(slot);
        const uint64_t at = base + 2 * pair;
        TxnPtr claim = bench.rg_read(slot, BC_RG_CLAIM, 0, 2, BURST_INCR, at);
        claims.emplace_back(file, claim);
        traffic.push_back(claim);
        const uint32_t identity = planted[file][2 * pair + 1];
        traffic.push_back(post_write(bench, slot, BC_RG_CLEAR_PEND, {identity}, at + 1, at + 1));
        cleared[file].push_back(identity);
      }

    // the transfer follows the last address, or lands before the last pair in variant 3
    const TxnPtr &last = variant == 3 ? traffic[traffic.size() - 3] : traffic.back();
    bench.run_until([&] { return last->addr_done; }, 400, "pattern addresses");
    bench.step(unsigned(bench.rng() % 2));
    ApbPtr swap = test.post(slot_a, slot_b);
    bench.wait(swap);
    bench.check(!swap->slverr, "SWAP of %u and %u refused", slot_a, slot_b);
    const uint64_t transfer = swap->done_cycle;
    Freeze freeze{bench, slot_a, slot_b, transfer + 4};
    bench.monitors.push_back([&](uint64_t cycle) { freeze(cycle); });
    const SwapEnd end = test.wait_end(4000);
    bench.monitors.pop_back();
    test.model.apb_write(BC_CFG_SWAP, swap->wdata);
    test.model.swap_end();
    for (const TxnPtr &txn : traffic) bench.wait(txn);

    const Load load = load_before(traffic, transfer);
    const uint64_t busy = end.last_busy > transfer ? end.last_busy - transfer : 0;
    if (load.data_given) {
      bench.check(busy <= load.bound(),
                  "round %u (%s): swap of %u and %u busy %llu cycles after its transfer, bound "
                  "%llu (%u claims behind another operation)",
                  round, variants[variant], slot_a, slot_b, (unsigned long long)busy,
                  (unsigned long long)load.bound(), load.claims);
      ++measured;
      past_base += busy > SWAP_BOUND_CYCLES;
      worst_excess = std::max(worst_excess, double(busy) - double(load.bound()));
      if (busy >= longest[variant]) {
        longest[variant] = busy;
        longest_bound[variant] = load.bound();
      }
    }
    bench.check(freeze.changed == 0 || freeze.changed + 1 >= end.last_busy,
                "round %u: a line of slot %u or %u changed at %llu during the swap (busy at %llu)",
                round, slot_a, slot_b, (unsigned long long)freeze.changed,
                (unsigned long long)end.last_busy);
    test.check_map(slot_a);
    test.check_map(slot_b);

    // a claim accepted after the transfer reaches the file that moved into its slot
    const unsigned file_a = test.model.file_in_slot(slot_b);
    const unsigned file_b = test.model.file_in_slot(slot_a);
    for (auto &claim : claims) {
      const uint32_t result = uint32_t(claim.second->rdata[0]);
      const unsigned expected =
          claim.second->addr_cycle <= transfer ? claim.first : claim.first == file_a ? file_b : file_a;
      bench.check(result == 0 || result >> 16 == expected,
                  "claim on slot %u accepted at %llu (SWAP at %llu) returned 0x%08x, expected a "
                  "result of file %u",
                  claim.second->addr / BC_PAGE_BYTES, (unsigned long long)claim.second->addr_cycle,
                  (unsigned long long)transfer, result, expected);
      ++claims_seen;
    }

    // Whether a clear goes before or after the next claim is free, so the
    // scoreboard checks each result. The ledger checks that every planted
    // identity was claimed at most once, and is pending afterwards exactly
    // when it was neither claimed nor cleared.
    bench.drain();
    bench.step(LINE_BOUND_CYCLES + 2);
    for (auto &entry : planted) {
      const unsigned file = entry.first;
      std::map<uint32_t, unsigned> taken;
      for (auto &claim : claims) {
        const uint32_t result = uint32_t(claim.second->rdata[0]);
        if (result != 0 && result >> 16 == file) ++taken[result & 0x3FF];
      }
      std::map<uint32_t, unsigned> left;
      for (unsigned n = 0; n <= WORDS; ++n) {
        const uint32_t result = claim_now(bench, test.model.slot_of(file));
        if (result == 0) break;
        ++left[result & 0x3FF];
      }
      for (uint32_t identity : entry.second) {
        const bool was_cleared = std::count(cleared[file].begin(), cleared[file].end(), identity);
        bench.check(taken[identity] <= 1, "file %u: identity %u claimed %u times", file, identity,
                    taken[identity]);
        const bool expect_left = taken[identity] == 0 && !was_cleared;
        bench.check(left[identity] == unsigned(expect_left),
                    "file %u: identity %u %s afterwards (claimed %u times, %s)", file, identity,
                    left[identity] ? "pending" : "not pending", taken[identity],
                    was_cleared ? "cleared" : "not cleared");
      }
    }

    // the other file's identity, then both files empty for the next round
    for (unsigned slot : {slot_a, slot_b})
      for (unsigned n = 0; n < 4; ++n)
        if (claim_now(bench, slot) == 0) break;
    for (unsigned slot : {slot_a, slot_b})
      for (unsigned word = 0; word < WORDS; ++word)
        test.model.execute(test.model.file_in_slot(slot), FileOp{OpKind::WritePend, word, 0});
    bench.drain();
  }
  bench.drain();
  bench.check(measured > 0, "no swap had every write's data in before its transfer");
  bench.note("%u swaps measured, %u of them busy past %llu cycles, %u claims checked by the "
             "scoreboard and the ledger",
             measured, past_base, (unsigned long long)SWAP_BOUND_CYCLES, claims_seen);
  for (unsigned variant = 0; variant < 4; ++variant)
    bench.note("%s: longest swap busy %llu cycles after its transfer, bound %llu",
               variants[variant], (unsigned long long)longest[variant],
               (unsigned long long)longest_bound[variant]);
  bench.measure("swap busy past its bound, worst round", worst_excess, 0, true);
}


// The bank of one swapped file sends line changes of lower files without a
// gap when the swap ends: timer releases of held files, each compared once in
// a sweep of the bank, and a stream of doorbells that raise the lines of other
// files. Each moved line must show its new file within 16 + n cycles.
BC_TEST(swap_line_queue, 4000000) {
  start(bench, 100);
  tight(bench);
  Swapper test(bench);
  const unsigned bank_x = unsigned(bench.rng() % NUM_BANKS);
  const unsigned bank_y = (bank_x + 1 + unsigned(bench.rng() % std::max(1u, NUM_BANKS - 1))) % NUM_BANKS;
  unsigned bank_z = 0;
  while (bank_z == bank_x || bank_z == bank_y) ++bank_z;
  const unsigned timer = 150;

  // the moved file of bank x with the highest local index, and partners in banks y and x
  std::vector<unsigned> files_x;
  for (unsigned file = 0; file < NUM_FILES; ++file)
    if (bank_of(file) == bank_x) files_x.push_back(file);
  std::sort(files_x.begin(), files_x.end(),
            [](unsigned a, unsigned b) { return local_of(a) < local_of(b); });
  unsigned high = 0, partner_x = 0, partner_y = 0;
  for (unsigned file : files_x)
    if (guest(file)) high = file;
  for (unsigned file : files_x)
    if (guest(file) && local_of(file) >= local_of(high) / 2) {
      partner_x = file;
      break;
    }
  for (unsigned file = NUM_FILES; file-- > 0;)
    if (guest(file) && bank_of(file) == bank_y) {
      partner_y = file;
      break;
    }
  const unsigned parked = host_in_bank(bench, bank_z, {});

  // lower files of bank x, every other one held by a timer window, the rest unmoderated
  std::vector<unsigned> timed, rung;
  for (unsigned file : files_x) {
    if (file == high || file == partner_x || local_of(file) > local_of(high)) continue;
    (local_of(file) % 2 ? timed : rung).push_back(file);
  }
  for (unsigned file : files_x) {
    const unsigned slot = test.model.slot_of(file);
    bench.rg_write(slot, BC_RG_ENABLE(0), std::vector<uint64_t>(WORDS, ~0ull), 3);
    bench.rg_write32(slot, BC_RG_DELIVER, 1);
  }
  for (unsigned file : {partner_y, parked}) {
    bench.rg_write(file, BC_RG_ENABLE(0), std::vector<uint64_t>(WORDS, ~0ull), 3);
    bench.rg_write32(file, BC_RG_DELIVER, 1);
  }
  bench.drain();
  ModerationSettings held;
  held.timer = timer;
  for (unsigned file : timed)
    bench.check(bench.apb_write(uint16_t(BC_CFG_MODERATION(file)), held.to_register()),
                "MODERATION of file %u refused", file);
  bench.check(bench.apb_write(BC_CFG_MOD_PRESCALE, 0), "MOD_PRESCALE refused");
  bench.step(40);

  unsigned most_ahead = 0, most_seen = 0, rounds = 0;
  uint64_t worst_late = 0, latest_past_16 = 0;
  double worst_margin = -1e9;
  for (unsigned round = 0; round < 8; ++round) {
    const unsigned partner = round % 2 ? partner_x : partner_y;
    const unsigned slot_high = test.model.slot_of(high);
    const unsigned slot_partner = test.model.slot_of(partner);

    // the high file deliverable and its partner empty, then the timer windows opened
    test.ring(high, 5);
    bench.drain();
    bench.check(wait_line(bench, slot_high, true, 40), "round %u: line of file %u not asserted",
                round, high);
    bench.step(40);
    const uint64_t opened = bench.cycle;
    for (unsigned file : timed) test.ring(file, 7);

    // the swap is held open by late write data until the middle of the release sweep
    TxnPtr stalled = post_write(bench, parked, BC_RG_THRESHOLD, {0}, 0, UINT64_MAX);
    bench.run_until([&] { return stalled->addr_done; }, 200, "stalled write address");
    ApbPtr swap = test.post(slot_high, slot_partner);
    bench.wait(swap);
    bench.check(!swap->slverr, "SWAP of %u and %u refused", slot_high, slot_partner);
    const uint64_t release = opened + timer + 24 + 8 * (round % 4);
    stalled->data_not_before = release;
    std::vector<TxnPtr> rung_sets;
    for (size_t n = 0; n < rung.size(); ++n) rung_sets.push_back(test.ring(rung[n], 9, release - 12));

    LineLog log(bench);
    bench.monitors.push_back([&](uint64_t cycle) { log(cycle); });
    const SwapEnd end = test.wait_end(4000);
    test.model.apb_write(BC_CFG_SWAP, swap->wdata);
    test.model.swap_end();
    const uint64_t settled = end.first_idle + LINE_BOUND_CYCLES + 2 * NUM_FILES / NUM_BANKS + 40;
    bench.run_until([&] { return bench.cycle > settled; }, 400, "line queue");
    bench.monitors.pop_back();

    // every timed and rung file rises once in the round
    std::vector<LevelChange> changing;
    for (unsigned file : timed) changing.push_back({file, true});
    for (size_t n = 0; n < rung.size(); ++n)
      changing.push_back({rung[n], true, accepted_at(rung_sets[n])});
    const MovedLine moved[2] = {moved_line(log, test.model, high, partner, true, end, changing),
                                moved_line(log, test.model, partner, high, false, end, changing)};
    for (const MovedLine &line : moved) {
      bench.check(line.shown != 0 && line.shown <= line.due,
                  "round %u: o_irq[%u] showed file %u at cycle %llu, the swap ended by %llu and "
                  "%u files of bank %u can be taken ahead (%u line changes of them seen), so it "
                  "is due by %llu",
                  round, line.slot, line.file, (unsigned long long)line.shown,
                  (unsigned long long)end.first_idle, line.ahead, bank_of(line.file), line.seen,
                  (unsigned long long)line.due);
      if (line.shown == 0) continue;
      most_ahead = std::max(most_ahead, line.ahead);
      most_seen = std::max(most_seen, line.seen);
      worst_margin = std::max(worst_margin, double(line.shown) - double(line.due));
      if (line.shown > end.first_idle)
        worst_late = std::max(worst_late, line.shown - end.first_idle);
      if (line.shown > end.first_idle + LINE_BOUND_CYCLES + 1)
        latest_past_16 = std::max(latest_past_16, line.shown - end.first_idle - 1);
    }
    bench.note("round %u: swap ended by %llu, file %u shown %llu cycles later with %u files "
               "that can be taken ahead, file %u shown %llu cycles later with %u",
               round, (unsigned long long)end.first_idle, high,
               (unsigned long long)(moved[0].shown - std::min(moved[0].shown, end.first_idle)),
               moved[0].ahead, partner,
               (unsigned long long)(moved[1].shown - std::min(moved[1].shown, end.first_idle)),
               moved[1].ahead);

    // every file emptied again, which closes the windows
    bench.wait(stalled);
    bench.drain();
    for (unsigned file : files_x) claim_now(bench, test.model.slot_of(file));
    for (unsigned file : timed) test.model.execute(file, FileOp{OpKind::ClearPend, 0, 7});
    for (unsigned file : rung) test.model.execute(file, FileOp{OpKind::ClearPend, 0, 9});
    test.model.execute(high, FileOp{OpKind::ClearPend, 0, 5});
    bench.drain();
    bench.step(80);
    ++rounds;
  }
  bench.check(bench.apb_write(BC_CFG_MOD_PRESCALE, 0), "MOD_PRESCALE refused");
  bench.note("%u swaps, %zu held files and %zu rung files below file %u in bank %u; up to %u files "
             "could be taken ahead of a moved file and up to %u line changes of them were seen; "
             "the line showed up to %llu cycles after the swap ended (%llu past 16)",
             rounds, timed.size(), rung.size(), high, bank_x, most_ahead, most_seen,
             (unsigned long long)worst_late, (unsigned long long)latest_past_16);
  bench.measure("moved line past 16 + n after the swap", worst_margin, 0, true);
}


}  // namespace bc
