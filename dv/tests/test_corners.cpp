#include <algorithm>
#include <map>
#include <set>

#include "bc_model.h"
#include "bc_power_model.h"
#include "power_agent.h"
#include "wired_common.h"

namespace bc {

namespace {

unsigned log2_of(uint32_t value) {
  unsigned bits = 0;
  while ((1ull << bits) < value) ++bits;
  return bits;
}

TxnPtr raw_write(Bench &bench, uint32_t addr, uint64_t data, uint8_t size = 2) {
  auto txn = std::make_shared<AxiTxn>();
  txn->write = true;
  txn->id = uint8_t(bench.rng());
  txn->addr = addr;
  txn->size = size;
  txn->data = {data};
  txn->strb = {uint8_t(size == 3 ? 0xFF : 0x0F)};
  bench.rg.submit(txn, bench.cycle);
  return txn;
}

TxnPtr raw_read(Bench &bench, uint32_t addr, uint8_t size = 2) {
  auto txn = std::make_shared<AxiTxn>();
  txn->id = uint8_t(bench.rng());
  txn->addr = addr;
  txn->size = size;
  bench.rg.submit(txn, bench.cycle);
  return txn;
}

// a register write whose data is held back keeps a swap from draining
TxnPtr late_data_write(Bench &bench, unsigned slot, uint64_t release) {
  auto txn = std::make_shared<AxiTxn>();
  txn->write = true;
  txn->id = uint8_t(bench.rng());
  txn->addr = slot * BC_PAGE_BYTES + BC_RG_THRESHOLD;
  txn->size = 2;
  txn->data = {0};
  txn->strb = {0x0F};
  txn->data_not_before = release;
  bench.rg.submit(txn, bench.cycle);
  bench.run_until([&] { return txn->addr_done; }, 200, "address of the held write");
  return txn;
}

struct SwapTimes {
  uint64_t last_busy = 0;
  uint64_t first_idle = 0;
};

SwapTimes swap_times(Bench &bench, uint64_t limit = 2000) {
  SwapTimes times;
  const uint64_t start = bench.cycle;
  while (bench.cycle - start < limit) {
    ApbPtr txn = bench.apb_post(false, uint16_t(BC_CFG_STATUS));
    bench.wait(txn);
    if (txn->rdata & BC_STATUS_SWAP_BUSY) {
      times.last_busy = txn->done_cycle;
      continue;
    }
    times.first_idle = txn->done_cycle;
    return times;
  }
  bench.check(false, "STATUS.SWAP_BUSY still 1 after %llu cycles", (unsigned long long)limit);
  return times;
}

uint64_t swap_end(Bench &bench) { return swap_times(bench).first_idle; }

bool swap_now(Bench &bench, unsigned first, unsigned second, uint64_t *done = nullptr) {
  ApbPtr txn =
      bench.apb_post(true, uint16_t(BC_CFG_SWAP), SwapRequest{first, second}.to_register());
  bench.wait(txn);
  if (done) *done = txn->done_cycle;
  return !txn->slverr;
}

uint32_t moderation_value(unsigned urgency, unsigned count, unsigned timer) {
  return ModerationSettings{urgency, count, timer}.to_register();
}

void expect_claims(Bench &bench, unsigned slot, unsigned file, const std::vector<unsigned> &ids) {
  for (unsigned identity : ids) {
    const uint32_t seen = claim_now(bench, slot);
    bench.check(seen == claim_value(file, identity),
                "CLAIM of slot %u returned 0x%08x, expected 0x%08x", slot, seen,
                claim_value(file, identity));
  }
  const uint32_t last = claim_now(bench, slot);
  bench.check(last == 0, "CLAIM of slot %u returned 0x%08x after its last identity", slot, last);
}

}  // namespace

// window entries at and past the last index, and swaps naming slots past the last one
BC_TEST(window_edges, 400000) {
  start(bench, 100);
  tight(bench);
  const unsigned last = NUM_FILES - 1;

  std::set<unsigned> past;
  for (unsigned index : {NUM_FILES, NUM_FILES + 1, NUM_FILES + 3, 2 * NUM_FILES - 1, 2 * NUM_FILES,
                         512u, 513u, 1023u})
    if (index >= NUM_FILES && index < 1024) past.insert(index);

  // moderation entries
  bench.check(bench.apb_write(uint16_t(BC_CFG_MODERATION(0)), moderation_value(17, 2, 5)),
              "MODERATION[0] write refused");
  bench.check(bench.apb_write(uint16_t(BC_CFG_MODERATION(last)), moderation_value(900, 15, 4095)),
              "MODERATION[%u] write refused", last);
  for (unsigned index : past) {
    const uint16_t addr = uint16_t(BC_CFG_MODERATION(index));
    bench.check(!bench.apb_write(addr, moderation_value(index & 0x3FF, 9, 77)),
                "MODERATION[%u] write accepted past the last file", index);
    bool slverr = false;
    const uint32_t value = bench.apb_read(addr, &slverr);
    bench.check(slverr && value == 0, "MODERATION[%u] read 0x%08x, PSLVERR %d", index, value,
                slverr);
  }
  for (unsigned index : past) bench.apb_read(uint16_t(BC_CFG_MODERATION(index % NUM_FILES)));
  const uint32_t first_entry = bench.apb_read(uint16_t(BC_CFG_MODERATION(0)));
  const uint32_t last_entry = bench.apb_read(uint16_t(BC_CFG_MODERATION(last)));
  bench.check(first_entry == moderation_value(17, 2, 5) &&
                  last_entry == moderation_value(900, 15, 4095),
              "MODERATION[0] and [%u] read 0x%08x and 0x%08x after writes past the last file", last,
              first_entry, last_entry);
  bench.apb_write(uint16_t(BC_CFG_MODERATION(0)), 0);
  bench.apb_write(uint16_t(BC_CFG_MODERATION(last)), 0);

  // slot map entries, where index 512 would be SWAP
  for (unsigned index : past) {
    if (index == 512) continue;
    bool slverr = false;
    const uint32_t value = bench.apb_read(uint16_t(BC_CFG_SLOT_FILE(index)), &slverr);
    bench.check(slverr && value == 0, "SLOT_FILE[%u] read %u, PSLVERR %d", index, value, slverr);
    bench.check(!bench.apb_write(uint16_t(BC_CFG_SLOT_FILE(index)), 1),
                "SLOT_FILE[%u] write answered without PSLVERR", index);
  }
  for (unsigned slot : {0u, 1u, last}) bench.apb_read(uint16_t(BC_CFG_SLOT_FILE(slot)));

  // swaps that name a slot past the last one
  std::vector<std::pair<unsigned, unsigned>> refused;
  if (NUM_FILES < 512) {
    refused = {{NUM_FILES + 1, 2}, {1, NUM_FILES + 2}, {NUM_FILES + 1, 1},
               {NUM_FILES + 1, NUM_FILES + 3}, {511, 2}, {2, 511}, {NUM_FILES + last, last}};
  }
  refused.push_back({last, last});
  refused.push_back({last, 0});
  for (auto &pair : refused) {
    const bool accepted = swap_now(bench, pair.first, pair.second);
    bench.check(!accepted, "SWAP of slots %u and %u accepted", pair.first, pair.second);
    if (accepted) swap_end(bench);
  }
  bool slverr = false;
  const uint32_t swap_value = bench.apb_read(uint16_t(BC_CFG_SWAP), &slverr);
  bench.check(swap_value == 0 && !slverr, "SWAP read 0x%08x after refused writes", swap_value);
  for (unsigned slot = 0; slot < NUM_FILES; ++slot) {
    const uint32_t file = bench.apb_read(uint16_t(BC_CFG_SLOT_FILE(slot)));
    bench.check(file == slot, "SLOT_FILE[%u] reads %u after refused swaps", slot, file);
  }

  // the last guest slot swapped with the first, seen through claims on both pages
  enable_slots(bench, {1, last});
  bench.wait(bench.doorbell(1, 10));
  bench.wait(bench.doorbell(last, 20));
  bench.check(wait_line(bench, 1, true, 40) && wait_line(bench, last, true, 40),
              "lines of slots 1 and %u not asserted", last);
  const uint32_t odd_bits = (1u << 9) | (1u << 15) | (1u << 25) | (1u << 31);
  bench.check(bench.apb_write(uint16_t(BC_CFG_SWAP), SwapRequest{last, 1}.to_register() | odd_bits),
              "SWAP of slots %u and 1 refused", last);
  swap_end(bench);
  bench.check(bench.apb_read(uint16_t(BC_CFG_SLOT_FILE(last))) == 1 &&
                  bench.apb_read(uint16_t(BC_CFG_SLOT_FILE(1))) == last,
              "slot map after the swap of slots %u and 1", last);
  bench.apb_read(uint16_t(BC_CFG_SWAP));
  bench.check(wait_line(bench, 1, true, 16 + NUM_FILES / NUM_BANKS) &&
                  wait_line(bench, last, true, 16 + NUM_FILES / NUM_BANKS),
              "lines of slots 1 and %u after the swap", last);
  expect_claims(bench, 1, last, {20});
  expect_claims(bench, last, 1, {10});
  bench.check(wait_line(bench, 1, false, 40) && wait_line(bench, last, false, 40),
              "lines of slots 1 and %u still asserted after the claims", last);
  bench.check(swap_now(bench, 1, last), "SWAP back refused");
  swap_end(bench);
  bench.drain();
  bench.note("%zu moderation and slot map indices past file %u, %zu refused swaps, and a swap "
             "of slots 1 and %u",
             past.size(), last, refused.size(), last);
}

// doorbells and register accesses just outside the decoded pages, and identities at word edges
BC_TEST(decode_edges, 400000) {
  start(bench, 100);
  tight(bench);
  const unsigned last = NUM_FILES - 1;
  const uint32_t beyond = NUM_FILES * BC_PAGE_BYTES;
  enable_slots(bench, fold({0, 1, 2, last}));

  // legal doorbells and register writes at addresses above the decoded pages
  std::vector<uint32_t> outside = {beyond, beyond + BC_PAGE_BYTES, beyond + last * BC_PAGE_BYTES,
                                   0xFFFFF000u, 0x80000000u};
  for (unsigned bit = log2_of(beyond); bit < 32; ++bit)
    for (uint32_t page : {0u, 1u, 2u, last}) outside.push_back((1u << bit) | page * BC_PAGE_BYTES);
  std::vector<TxnPtr> issued;
  uint32_t identity = 100;
  for (uint32_t addr : outside) {
    issued.push_back(bench.db_write(addr, {identity++}, {0x0F}, 0, 2, BURST_INCR));
    issued.push_back(raw_write(bench, addr + BC_RG_SET_PEND, identity++));
    issued.push_back(raw_write(bench, addr + BC_RG_RESTORE(0), 0xF0F0ull << (identity % 32), 3));
    issued.push_back(raw_read(bench, addr + BC_RG_CLAIM));
    issued.push_back(raw_read(bench, addr + BC_RG_TOP));
  }
  bench.drain();
  for (auto &txn : issued)
    bench.check(txn->resp == RESP_DECERR, "%s of 0x%08x answered %u, expected DECERR",
                txn->write ? "write" : "read", txn->addr, txn->resp);
  for (unsigned slot : fold({0, 1, 2, last})) {
    TxnPtr words = bench.rg_read(slot, BC_RG_PENDING(0), uint8_t(WORDS - 1), 3);
    bench.wait(words);
    bool clear = true;
    for (uint64_t word : words->rdata) clear = clear && word == 0;
    bench.check(clear, "slot %u has pending bits after accesses outside the decoded pages", slot);
    bench.check(!bench.irq(slot), "line of slot %u asserted", slot);
  }

  // identities at the edges of words, on the first and the last file
  const std::vector<unsigned> edges = {NUM_IDS - 1, 64, 1, 63, NUM_IDS - 64, 128, 127, 65,
                                       NUM_IDS - 65, 2};
  for (unsigned file : {0u, last}) {
    for (size_t n = 0; n < edges.size(); ++n) {
      if (n % 2)
        bench.rg_write32(file, BC_RG_SET_PEND, edges[n]);
      else
        bench.doorbell(file, edges[n]);
    }
    for (uint32_t dropped : {NUM_IDS, NUM_IDS | 5u, 0x10001u, 0x80000003u}) {
      bench.doorbell(file, dropped);
      bench.rg_write32(file, BC_RG_SET_PEND, dropped);
    }
  }
  bench.drain();
  std::vector<unsigned> sorted = edges;
  std::sort(sorted.begin(), sorted.end());
  for (unsigned file : {0u, last}) expect_claims(bench, file, file, sorted);

  // thresholds at 1, at the last identity and with bits above the field
  const unsigned slot = fold(1);
  for (unsigned id : {1u, 5u, NUM_IDS - 1}) bench.rg_write32(slot, BC_RG_SET_PEND, id);
  bench.rg_write_now(slot, BC_RG_THRESHOLD, 1);
  bench.check(claim_now(bench, slot) == 0, "CLAIM with THRESHOLD 1 returned an identity");
  bench.check(uint32_t(bench.rg_read_now(slot, BC_RG_TOP)) == 0, "TOP with THRESHOLD 1");
  bench.rg_write_now(slot, BC_RG_THRESHOLD, 0xFFFFFC00u | 2);
  const uint32_t threshold = uint32_t(bench.rg_read_now(slot, BC_RG_THRESHOLD));
  bench.check(threshold == 2, "THRESHOLD read 0x%08x after a write of 0xFFFFFC02", threshold);
  expect_claims(bench, slot, slot, {1});
  bench.rg_write_now(slot, BC_RG_THRESHOLD, NUM_IDS - 1);
  expect_claims(bench, slot, slot, {5});
  bench.rg_write_now(slot, BC_RG_THRESHOLD, 0x400);
  expect_claims(bench, slot, slot, {NUM_IDS - 1});

  // the last word of every array, as a single FIXED beat and at the end of a full burst
  const unsigned top_word = WORDS - 1;
  bench.rg_write(slot, BC_RG_RESTORE(top_word), {0x8000000000000001ull}, 3, BURST_FIXED);
  bench.rg_write(slot, BC_RG_ENABLE(top_word), {0x7FFFFFFFFFFFFFFFull}, 3, BURST_FIXED);
  bench.drain();
  bench.check(uint32_t(bench.rg_read_now(slot, BC_RG_TOP)) == claim_value(slot, 64 * top_word),
              "TOP after the last identity was disabled");
  bench.rg_write(slot, BC_RG_ENABLE(top_word), {~0ull}, 3, BURST_INCR);
  TxnPtr take = bench.rg_read(slot, BC_RG_TAKE(0), uint8_t(WORDS - 1), 3);
  bench.wait(take);
  bench.check(take->rdata.size() == WORDS && take->rdata[top_word] == 0x8000000000000001ull,
              "TAKE burst returned 0x%016llx for the last word",
              take->rdata.empty() ? 0ull : (unsigned long long)take->rdata.back());
  TxnPtr pending = bench.rg_read(slot, BC_RG_PENDING(top_word), 0, 3, BURST_FIXED);
  bench.wait(pending);
  bench.check(pending->rdata.size() == 1 && pending->rdata[0] == 0,
              "last pending word not cleared by TAKE");
  bench.drain();
  bench.note("%zu accesses above the decoded pages, %zu edge identities on files 0 and %u, "
             "thresholds and the last word of each array",
             issued.size(), edges.size(), last);
}

// MODERATION written while its file is moving to another slot
BC_TEST(swap_window_write, 1000000) {
  start(bench, 100);
  tight(bench);
  const unsigned files_per_bank = NUM_FILES / NUM_BANKS;
  const unsigned last = NUM_FILES - 1;
  const std::vector<std::pair<unsigned, unsigned>> pairs = {
      {1, last}, {2, 3}, {last, 2}, {1, 3}};
  bench.apb_write(uint16_t(BC_CFG_MOD_PRESCALE), 0);
  unsigned rounds = 0;

  for (unsigned round = 0; round < 16; ++round) {
    const unsigned slot_a = pairs[round % pairs.size()].first;
    const unsigned slot_b = pairs[round % pairs.size()].second;
    const unsigned file_a = bench.sb.file_in_slot(slot_a);
    const unsigned file_b = bench.sb.file_in_slot(slot_b);
    const bool release = round % 4 != 3;
    // in every other round the timer of file b runs out during the swap
    const bool timer_round = round % 2 == 1 && release;
    const unsigned timer = timer_round ? 60 + unsigned(bench.rng() % 60) : 3000;
    enable_slots(bench, {slot_a, slot_b});
    bench.rg_write32(slot_a, BC_RG_THRESHOLD, 1000 + round);
    bench.rg_write32(slot_b, BC_RG_THRESHOLD, 900 + round);

    // file a held at one of four sets, file b held by its timer
    bench.apb_write(uint16_t(BC_CFG_MODERATION(file_a)), moderation_value(0, 4, 0));
    bench.apb_write(uint16_t(BC_CFG_MODERATION(file_b)), moderation_value(0, 0, timer));
    bench.wait(bench.doorbell(file_a, 300));
    TxnPtr opener = bench.doorbell(file_b, 400);
    bench.wait(opener);
    const ReleaseBounds timer_bounds = timer_release_bounds(
        std::max(opener->addr_cycle, opener->last_data_cycle), timer, 0, built_size());
    bench.step(timer_round ? 10 : 40);
    bench.check(!bench.irq(slot_a) && !bench.irq(slot_b), "round %u: held lines asserted", round);

    // the swap is held open by late write data
    const unsigned hold = 40 + unsigned(bench.rng() % 60);
    TxnPtr held = late_data_write(bench, 0, bench.cycle + hold);
    std::vector<std::pair<uint64_t, unsigned>> levels;
    bench.monitors.push_back([&](uint64_t cycle) {
      levels.push_back({cycle, unsigned(bench.irq(slot_a)) | unsigned(bench.irq(slot_b)) << 1});
    });
    uint64_t transfer = 0;
    bench.check(swap_now(bench, slot_a, slot_b, &transfer), "round %u: SWAP refused", round);

    // a second swap is refused while the first is in progress
    const unsigned other = slot_a == 1 ? 2 : 1;
    const unsigned partner = other == slot_b ? (slot_a == 3 ? 2 : 3) : slot_b;
    if (other != partner)
      bench.check(!swap_now(bench, other, partner), "round %u: SWAP of slots %u and %u accepted "
                  "during a swap", round, other, partner);
    const uint32_t busy = bench.apb_read(uint16_t(BC_CFG_SWAP));
    bench.check(busy == (SwapRequest{slot_a, slot_b}.to_register() | BC_SWAP_BUSY),
                "round %u: SWAP read 0x%08x during the swap of slots %u and %u", round, busy,
                slot_a, slot_b);
    bench.step(unsigned(bench.rng() % 24));
    bench.doorbell(file_a, 301);
    const uint32_t setting_a = release ? moderation_value(0, 1, 0) : moderation_value(0, 15, 0);
    const uint32_t setting_b = timer_round ? moderation_value(0, 0, timer)
                               : release   ? moderation_value(500, 0, timer)
                                           : moderation_value(200, 0, timer);
    bench.apb_post(true, uint16_t(BC_CFG_MODERATION(file_a)), setting_a);
    bench.apb_post(true, uint16_t(BC_CFG_MODERATION(file_b)), setting_b);
    const SwapTimes times = swap_times(bench);
    bench.monitors.pop_back();
    bench.check(held->done, "round %u: held write not answered by the end of the swap", round);

    // both lines keep their levels from the fourth cycle after the transfer
    unsigned frozen = 4;
    bool steady = true;
    for (auto &entry : levels) {
      if (entry.first < transfer + 4 || entry.first > times.last_busy) continue;
      if (frozen == 4) frozen = entry.second;
      steady = steady && entry.second == frozen;
    }
    bench.check(steady, "round %u: a line of slots %u and %u changed during the swap (transfer at "
                "%llu, busy read at %llu)", round, slot_a, slot_b,
                (unsigned long long)transfer, (unsigned long long)times.last_busy);

    const uint64_t first_idle = times.first_idle;
    uint64_t bound = first_idle + 15 + files_per_bank;
    if (timer_round) bound = std::max(bound, timer_bounds.high_by);
    if (release) {
      bool a_high = false, b_high = false;
      while (true) {
        a_high = a_high || bench.irq(slot_b);
        b_high = b_high || bench.irq(slot_a);
        if ((a_high && b_high) || bench.cycle >= bound) break;
        bench.step();
      }
      bench.check(a_high, "round %u: file %u released in the swap, slot %u low %llu cycles after "
                  "the end", round, file_a, slot_b, (unsigned long long)(bench.cycle - first_idle));
      bench.check(b_high, "round %u: file %u %s, slot %u low %llu cycles after the end", round,
                  file_b, timer_round ? "released by its timer" : "urgent in the swap", slot_a,
                  (unsigned long long)(bench.cycle - first_idle));
    } else {
      bool low = true;
      for (unsigned n = 0; n < 200; ++n) {
        low = low && !bench.irq(slot_a) && !bench.irq(slot_b);
        bench.step();
      }
      bench.check(low, "round %u: a line rose with both files still held after the swap", round);
    }

    // the threshold moves with its file
    const uint32_t threshold_a = uint32_t(bench.rg_read_now(slot_b, BC_RG_THRESHOLD));
    const uint32_t threshold_b = uint32_t(bench.rg_read_now(slot_a, BC_RG_THRESHOLD));
    bench.check(threshold_a == 1000 + round && threshold_b == 900 + round,
                "round %u: THRESHOLD read %u through slot %u and %u through slot %u after the swap",
                round, threshold_a, slot_b, threshold_b, slot_a);
    expect_claims(bench, slot_b, file_a, {300, 301});
    expect_claims(bench, slot_a, file_b, {400});
    bench.apb_write(uint16_t(BC_CFG_MODERATION(file_a)), 0);
    bench.apb_write(uint16_t(BC_CFG_MODERATION(file_b)), 0);
    bench.drain();
    bench.step(80);
    ++rounds;
  }
  bench.note("%u swaps with MODERATION of both files written during the swap, half of them with "
             "a timer running out in the swap",
             rounds);
}

namespace {

// one register port operation on a slot, errors among them
void register_op(Bench &bench, unsigned slot) {
  auto &rng = bench.rng;
  const uint32_t identity = 1 + uint32_t(rng() % (NUM_IDS - 1));
  const unsigned word = unsigned(rng() % WORDS);
  const unsigned count = 1 + unsigned(rng() % (WORDS - word));
  std::vector<uint64_t> data(count);
  switch (rng() % 14) {
    case 0:
      bench.rg_write32(slot, BC_RG_THRESHOLD, rng() % 4 ? 0 : uint32_t(rng() % NUM_IDS));
      break;
    case 1:
      bench.rg_write32(slot, BC_RG_DELIVER, uint32_t(rng() % 4 != 0));
      break;
    case 2:
      bench.rg_write32(slot, BC_RG_SET_PEND, identity);
      break;
    case 3:
      bench.rg_write32(slot, BC_RG_CLEAR_PEND, identity);
      break;
    case 4:
      bench.rg_write32(slot, BC_RG_SET_EN, identity);
      break;
    case 5:
      bench.rg_write32(slot, BC_RG_CLEAR_EN, identity);
      break;
    case 6:
      bench.rg_read(slot, rng() & 1 ? BC_RG_TOP : BC_RG_CLAIM);
      break;
    case 7:
      for (auto &value : data) value = rng() & rng() & rng();
      bench.rg_write(slot, BC_RG_RESTORE(word), data, 3);
      break;
    case 8:
      for (auto &value : data) value = ~(rng() & rng());
      bench.rg_write(slot, BC_RG_ENABLE(word), data, 3);
      break;
    case 9:
      bench.rg_read(slot, BC_RG_PENDING(word), uint8_t(count - 1), 3);
      break;
    case 10:
      bench.rg_read(slot, BC_RG_TAKE(word), uint8_t(count - 1), 3);
      break;
    case 11:
      bench.rg_write32(slot, BC_RG_COMPLETE, (slot << 16) | identity);
      break;
    default: {
      auto txn = std::make_shared<AxiTxn>();
      txn->id = uint8_t(rng());
      txn->addr = rng() % 4 ? (slot * BC_PAGE_BYTES + uint32_t(rng() % 0x1000)) & ~3u
                            : NUM_FILES * BC_PAGE_BYTES + uint32_t(rng() % 0x10000) * 8;
      txn->len = uint8_t(rng() % 3);
      txn->size = uint8_t(2 + rng() % 2);
      txn->burst = uint8_t(rng() % 3);
      txn->write = rng() & 1;
      if (txn->write) {
        txn->data.assign(txn->len + 1u, rng() % NUM_IDS);
        txn->strb.assign(txn->len + 1u, txn->size == 3 ? 0xFF : 0x0F);
      }
      bench.rg.submit(txn, bench.cycle);
      break;
    }
  }
}

struct Traffic {
  Bench &bench;
  std::vector<unsigned> hot;
  unsigned share;
  MeshMaster mesh;
  RemoteMesh remote;
  CoreClaimer cores;

  Traffic(Bench &bench_in, unsigned hot_count)
      : bench(bench_in),
        share(std::min(NUM_FILES, hot_count)),
        mesh(bench_in),
        remote(bench_in, mesh),
        cores(bench_in) {
    for (unsigned n = 0; n < hot_count; ++n) hot.push_back(unsigned(bench.rng() % NUM_FILES));
    enable_slots(bench, hot);
    mesh.enabled = true;
    mesh.rate_pct = int(50 * share / hot_count);
    mesh.illegal_pct = 6;
    mesh.drop_pct = 3;
    mesh.pick_file = [this] {
      return bench.rng() % 8 ? hot[bench.rng() % hot.size()] : unsigned(bench.rng() % NUM_FILES);
    };
    cores.enabled = true;
    cores.per_mille = 120 * share / hot_count;
    cores.max_per_slot = 2;
    cores.complete_pct = 30;
    bench.agents = {&mesh, &remote, &cores};
    register_limit = std::max(1u, 6 * share / hot_count);
  }

  void step_register_port() {
    if (bench.rg.writes_open() + bench.rg.reads_open() < register_limit && bench.rng() % 3 == 0)
      register_op(bench, hot[bench.rng() % hot.size()]);
  }

  void stop() {
    mesh.enabled = false;
    cores.enabled = false;
    bench.set_backpressure(100);
    bench.drain(50000);
    bench.agents.clear();
    bench.step(100);
    for (unsigned slot : hot) bench.rg_read(slot, BC_RG_PENDING(0), uint8_t(WORDS - 1), 3);
    bench.drain();
  }

  unsigned register_limit = 1;
};

const uint16_t counters[] = {BC_CFG_DB_DROP_COUNT,     BC_CFG_DB_ERR_COUNT, BC_CFG_REG_ERR_COUNT,
                             BC_CFG_ERR_CE_COUNT,      BC_CFG_ERR_UE_COUNT, BC_CFG_ERR_STATUS,
                             BC_CFG_ERR_LOC,           BC_CFG_STATUS,       BC_CFG_REMOTE_DROP_COUNT,
                             BC_CFG_REMOTE_ERR_COUNT};
constexpr unsigned COUNTERS = sizeof counters / sizeof counters[0];

}  // namespace

// every response channel stalled at once, and counters read and cleared, under traffic
BC_TEST(random_stall, 3000000) {
  start(bench, 80);
  Traffic traffic(bench, 24);
  const uint64_t end = bench.cycle + 30000;
  uint64_t phase_end = bench.cycle;
  unsigned stalls = 0, clears = 0;
  bool stalled = false;

  while (bench.cycle < end) {
    if (bench.cycle >= phase_end) {
      stalled = !stalled;
      if (stalled) {
        const unsigned kind = unsigned(bench.rng() % 6);
        bench.set_backpressure(0);
        // half of the stalls leave one channel open while the others back up
        if (kind == 1) bench.db.knobs.bready_pct = 100;
        if (kind == 2) bench.rg.knobs.rready_pct = 100;
        if (kind == 3) bench.rg.knobs.bready_pct = 100;
        if (kind == 4) bench.rd.knobs.bready_pct = 100;
        phase_end = bench.cycle + 20 + bench.rng() % 400;
        ++stalls;
      } else {
        bench.set_backpressure(bench.rng() % 2 ? 100 : 50);
        phase_end = bench.cycle + 100 + bench.rng() % 500;
      }
    }
    traffic.step_register_port();
    if (bench.apb.idle() && bench.rng() % 30 == 0) {
      const uint16_t addr = counters[bench.rng() % COUNTERS];
      if (bench.rng() % 4 == 0 && addr != BC_CFG_STATUS && addr != BC_CFG_ERR_LOC) {
        const uint32_t both = BC_ERR_STATUS_CE | BC_ERR_STATUS_UE;
        bench.apb_post(true, addr, addr == BC_CFG_ERR_STATUS ? both : uint32_t(bench.rng()));
        ++clears;
      } else {
        bench.apb_post(false, addr);
      }
    }
    bench.step();
  }
  traffic.stop();
  for (uint16_t addr : counters) bench.apb_read(addr);
  bench.note("%llu doorbells (%llu illegal), %llu claims, %u stalls of the response channels, "
             "%u counter clears",
             (unsigned long long)traffic.mesh.doorbells, (unsigned long long)traffic.mesh.illegal,
             (unsigned long long)traffic.cores.claims, stalls, clears);
}

// memory errors of every kind injected under traffic, with the error registers cleared meanwhile
BC_TEST(random_ecc_kinds, 3000000) {
  start(bench, 70);
  Traffic traffic(bench, 24);
  bench.apb_write(BC_CFG_ERR_CTRL, 1);
  const uint64_t end = bench.cycle + 30000;
  unsigned injections = 0, clears = 0;

  auto pick_bit = [&]() -> uint32_t {
    switch (bench.rng() % 5) {
      case 0: return uint32_t(bench.rng() % 64);
      case 1: return uint32_t(64 + bench.rng() % 8);
      case 2: return uint32_t(72 + bench.rng() % 64);
      case 3: return uint32_t(136 + bench.rng() % 8);
      default: return uint32_t(bench.rng() % 150);
    }
  };

  // Once an injection has landed the traffic pauses and the hot files are read out. Without
  // that, the rows a double-bit error may have hit multiply the states of the reduced size's
  // four files past the scoreboard's limit.
  bool armed = false, landed = false;
  uint64_t armed_cycle = 0;
  unsigned settles = 0;
  std::set<unsigned> hot_slots(traffic.hot.begin(), traffic.hot.end());

  while (bench.cycle < end) {
    if (landed) {
      landed = false;
      traffic.mesh.enabled = false;
      traffic.cores.enabled = false;
      bench.drain(50000);
      for (unsigned slot : hot_slots) {
        bench.rg_read(slot, BC_RG_PENDING(0), uint8_t(WORDS - 1), 3);
        bench.rg_read(slot, BC_RG_ENABLE(0), uint8_t(WORDS - 1), 3);
      }
      bench.drain(50000);
      traffic.mesh.enabled = true;
      traffic.cores.enabled = true;
      ++settles;
    }
    traffic.step_register_port();
    if (armed && bench.apb.idle() && bench.cycle >= armed_cycle + 32 && bench.cycle % 32 == 0) {
      ApbPtr poll = bench.apb_post(false, BC_CFG_INJECT);
      poll->on_done = [&](ApbTxn &done) {
        if (done.rdata >> 31) return;
        armed = false;
        landed = true;
      };
      if (bench.cycle > armed_cycle + 3000) armed = false;
    } else if (!armed && bench.apb.idle() && bench.rng() % 40 == 0) {
      if (injections < 40 && bench.rng() % 12 == 0) {
        const uint32_t first = pick_bit();
        uint32_t second = pick_bit();
        if (second == first) second = (first + 1) % 144;
        const bool two = bench.rng() % 2;
        const uint32_t value = first | second << 8 | uint32_t(bench.rng() % NUM_BANKS) << 16 |
                               uint32_t(two) << 24 | 1u << 31;
        bench.apb_post(true, BC_CFG_INJECT, value);
        if (bench.trace) bench.note("cycle %llu: INJECT 0x%08x", (unsigned long long)bench.cycle, value);
        ++injections;
        armed = true;
        armed_cycle = bench.cycle;
      } else if (bench.rng() % 6 == 0) {
        static const uint16_t cleared[] = {BC_CFG_ERR_STATUS, BC_CFG_ERR_CE_COUNT,
                                           BC_CFG_ERR_UE_COUNT};
        const uint16_t addr = cleared[bench.rng() % 3];
        bench.apb_post(true, addr, addr == BC_CFG_ERR_STATUS ? uint32_t(1 + bench.rng() % 3) : 0);
        ++clears;
      } else {
        bench.apb_post(false, counters[bench.rng() % COUNTERS]);
      }
    }
    bench.step();
  }
  traffic.stop();
  for (uint16_t addr : counters) bench.apb_read(addr);
  bench.note("%llu doorbells, %llu claims, %u injections of every kind, %u read out after they "
             "landed, %u clears of the error registers",
             (unsigned long long)traffic.mesh.doorbells, (unsigned long long)traffic.cores.claims,
             injections, settles, clears);
}

// the last route entry, core set, core and slot, and writes just past the last entries
BC_TEST(wired_last_entries, 600000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned last_source = NUM_WIRED - 1, last_set = NUM_CORE_SETS - 1;
  const unsigned last_core = NUM_CORES - 1, last_slot = NUM_FILES - 1;
  wired.enable(last_slot);
  wired.enable(0);
  bench.drain();

  // a fixed-file edge to the last identity of the last file
  bench.check(wired.route(last_source, Route::fixed(last_slot, NUM_IDS - 1)),
              "ROUTE[%u] refused", last_source);
  bench.step(8);
  const uint64_t edge = bench.cycle;
  wired.devices.pulse(last_source, 2);
  bench.check(wait_line(bench, last_slot, true, 60), "line of slot %u not asserted", last_slot);
  const unsigned fixed_latency = unsigned(bench.cycle - edge);
  wired.settle(40);
  bench.check(wired.claim(last_slot) == claim_value(last_slot, NUM_IDS - 1),
              "fixed message of source %u", last_source);

  // steered to the last slot of the last core through the last set
  wired.core_set(last_set, {last_core});
  bench.check(wired.route(last_source, Route::steered(last_set, FILES_PER_CORE - 1, NUM_IDS - 2)),
              "steered ROUTE[%u] refused", last_source);
  bench.step(8);
  wired.devices.pulse(last_source, 2);
  wired.settle(80);
  bench.check(wired.claim(last_slot) == claim_value(last_slot, NUM_IDS - 2),
              "steered message of source %u", last_source);

  // a level source on the last entry, completed through slot 0's page
  bench.check(wired.route(last_source, Route::steered(last_set, FILES_PER_CORE - 1, 3, true)),
              "level ROUTE[%u] refused", last_source);
  bench.step(8);
  wired.devices.set(last_source, true);
  wired.settle(80);
  const uint32_t result = wired.claim(last_slot);
  bench.check(result == claim_value(last_slot, 3), "level message of source %u", last_source);
  wired.devices.set(last_source, false);
  bench.step(wired::FALL_BEFORE_COMPLETE + 2);
  wired.complete(0, result);
  wired.settle(80);
  bench.check(!bench.irq(last_slot), "line of slot %u after the level source completed",
              last_slot);
  bench.check(wired.route(last_source, 0), "ROUTE[%u] disable refused", last_source);

  // entries just past the last ones are refused and alias nothing
  const std::vector<uint32_t> route_past = {NUM_WIRED, NUM_WIRED + 1, 2 * NUM_WIRED, 1023};
  for (uint32_t index : route_past) {
    if (index >= 1024 || index < NUM_WIRED) continue;
    wired.route(index, Route::fixed(0, 5));
    bench.apb_read(uint16_t(wired::ROUTE_BASE + 4 * index));
  }
  for (unsigned set = NUM_CORE_SETS; set < 2 * NUM_CORE_SETS && set < 256; ++set)
    bench.apb_write(uint16_t(wired::CORE_SET_BASE + 16 * set), 1);
  for (unsigned source : {0u, last_source}) bench.apb_read(uint16_t(wired::ROUTE_BASE + 4 * source));
  for (unsigned set : {0u, last_set}) bench.apb_read(uint16_t(wired::CORE_SET_BASE + 16 * set));
  wired.devices.pulse(0, 2);
  wired.settle(80);
  bench.check(!bench.irq(0), "disabled source 0 raised a message after writes past the table");

  bench.measure("cycles from an edge on the last source to the line", fixed_latency,
                wired::FIXED_LINE_BOUND, true);
  bench.note("last source %u to file %u and through set %u to core %u, edge and level, and "
             "writes past the last entries",
             last_source, last_slot, last_set, last_core);
}

// a level source completed by a write whose data arrives during a swap of its file
BC_TEST(wired_swap_level, 600000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned slot_a = 1, slot_b = NUM_FILES - 1, source = NUM_WIRED / 2, identity = 44;
  wired.enable(slot_a);
  wired.enable(slot_b);
  bench.drain();
  const unsigned file = wired.expect.file_in_slot(slot_a);
  bench.check(wired.route(source, Route::fixed(file, identity, true)), "ROUTE[%u] refused", source);
  bench.step(8);
  unsigned rounds = 0;

  for (unsigned round = 0; round < 12; ++round) {
    const unsigned from = wired.expect.slot_of(file);
    const unsigned to = from == slot_a ? slot_b : slot_a;
    const bool stays_high = round % 3 != 2;
    wired.devices.set(source, true);
    wired.settle(80);
    const uint32_t result = wired.claim(from);
    bench.check(result == claim_value(file, identity), "round %u: claim 0x%08x", round, result);
    if (!stays_high) {
      wired.devices.set(source, false);
      bench.step(wired::FALL_BEFORE_COMPLETE + 2);
    }

    // COMPLETE on the old page, its data held back past the SWAP transfer
    auto complete = std::make_shared<AxiTxn>();
    complete->write = true;
    complete->id = uint8_t(bench.rng());
    complete->addr = from * BC_PAGE_BYTES + BC_RG_COMPLETE;
    complete->size = 2;
    complete->data = {result};
    complete->strb = {0x0F};
    complete->data_not_before = bench.cycle + 20 + bench.rng() % 40;
    complete->on_accepted = [&wired, &bench, result](AxiTxn &) {
      wired.model.complete(result, bench.cycle);
    };
    bench.rg.submit(complete, bench.cycle);
    bench.run_until([&] { return complete->addr_done; }, 200, "COMPLETE address");
    const uint32_t request = SwapRequest{from, to}.to_register();
    bench.check(bench.apb_write(uint16_t(BC_CFG_SWAP), request) &&
                    wired.expect.apb_write(BC_CFG_SWAP, request),
                "round %u: SWAP of slots %u and %u refused", round, from, to);
    bench.run_until([&] { return (bench.apb_read(uint16_t(BC_CFG_STATUS)) & 2) == 0; }, 2000,
                    "swap not finished");
    wired.expect.swap_end();
    bench.wait(complete);
    wired.settle(100);

    if (stays_high) {
      bench.check(bench.irq(to), "round %u: slot %u now holding file %u has no line", round, to,
                  file);
      const uint32_t again = wired.claim(to);
      bench.check(again == claim_value(file, identity), "round %u: claim after the swap 0x%08x",
                  round, again);
      wired.devices.set(source, false);
      bench.step(wired::FALL_BEFORE_COMPLETE + 2);
      wired.complete(from, again);
      wired.settle(80);
    }
    bench.check(!bench.irq(slot_a) && !bench.irq(slot_b), "round %u: a line asserted after the "
                "last COMPLETE", round);
    ++rounds;
  }
  bench.note("%u swaps with a level source's COMPLETE data arriving during the swap", rounds);
}

// i_qreqn held low through a reset is a new request, denied during initialization
BC_TEST(q_reset_request, 400000) {
  start(bench, 100);
  tight(bench);
  auto *top = bench.top;
  const unsigned slot = fold(5);
  unsigned rounds = 0;

  for (unsigned round = 0; round < 6; ++round) {
    enable_slots(bench, {slot});
    bench.wait(bench.doorbell(slot, 10 + round));
    bench.check(wait_line(bench, slot, true, 40), "round %u: line not asserted", round);
    claim_now(bench, slot);
    bench.drain();
    bench.step(40);

    // a quiet block accepts the request, the request is still open, or a held write response
    // has it denied
    const unsigned kind = round % 3;
    if (kind == 2) {
      bench.db.knobs.bready_pct = 0;
      bench.doorbell(slot, 900);
      bench.run_until([&] { return bench.db.writes_unanswered() > 0 && top->o_db_bvalid; }, 200,
                      "held doorbell response");
    }
    top->i_qreqn = 0;
    bench.step(kind == 1 ? 1 : 12);
    if (kind == 0)
      bench.check(!top->o_qacceptn, "round %u: request not accepted in a quiet block", round);
    if (kind == 2)
      bench.check(top->o_qdeny, "round %u: request not denied with a response held", round);
    bench.db.knobs.bready_pct = 100;

    // reset with the request held low, as a clock controller reset with the block does
    bench.reset(2 + round);
    const uint64_t released = bench.cycle;
    uint64_t denied = 0;
    for (unsigned n = 0; n < 20 && !denied; ++n) {
      bench.check(top->o_qacceptn, "round %u: o_qacceptn low %llu cycles after reset", round,
                  (unsigned long long)(bench.cycle - released));
      if (top->o_qdeny) denied = bench.cycle;
      else bench.step();
    }
    bench.check(denied != 0 && denied - released <= power::Q_ANSWER + 1,
                "round %u: request held through reset answered %llu cycles after it", round,
                (unsigned long long)(denied ? denied - released : 0));

    // the denial holds until the request is withdrawn
    bench.step(10);
    bench.check(top->o_qdeny, "round %u: o_qdeny fell with i_qreqn low", round);
    top->i_qreqn = 1;
    bench.step();
    bool fell = false;
    for (unsigned n = 0; n < 6 && !fell; ++n) {
      fell = !top->o_qdeny;
      if (!fell) bench.step();
    }
    bench.check(fell, "round %u: o_qdeny still high after i_qreqn rose", round);
    bench.wait_init();

    // the block works again and accepts a request once idle
    enable_slots(bench, {slot});
    bench.wait(bench.doorbell(slot, 700));
    bench.check(claim_now(bench, slot) == claim_value(slot, 700), "round %u: claim after reset",
                round);
    bench.drain();
    bench.step(200);
    top->i_qreqn = 0;
    bench.step(12);
    bench.check(!top->o_qacceptn, "round %u: request after initialization not accepted", round);
    top->i_qreqn = 1;
    bench.step(8);
    bench.check(top->o_qacceptn, "round %u: o_qacceptn low after the request ended", round);
    ++rounds;
  }
  bench.note("%u resets with i_qreqn held low after an accepted, open or denied request, each "
             "new request denied during initialization",
             rounds);
}

// tick and set counts of a window past the widths of TIMER and COUNT
BC_TEST(mod_saturation, 600000) {
  start(bench, 100);
  tight(bench);
  const unsigned files_per_bank = NUM_FILES / NUM_BANKS;
  const unsigned slot = fold(6);
  const uint16_t moderation = uint16_t(BC_CFG_MODERATION(slot));
  enable_slots(bench, {slot});
  bench.apb_write(uint16_t(BC_CFG_MOD_PRESCALE), 0);

  auto released_within = [&](ApbPtr write, uint64_t limit) {
    bench.wait(write);
    while (!bench.irq(slot) && bench.cycle <= write->done_cycle + limit) bench.step();
    return bench.irq(slot);
  };

  // a count-only window open for more than 4,096 ticks, then a timer below the ticks so far
  for (unsigned extra : {20u, 200u}) {
    bench.apb_write(moderation, moderation_value(0, 15, 0));
    bench.wait(bench.doorbell(slot, 200));
    bench.step(4096 + extra);
    bench.check(!bench.irq(slot), "line of slot %u asserted one set into COUNT 15", slot);
    ApbPtr write = bench.apb_post(true, moderation, moderation_value(0, 15, 4000));
    bench.check(released_within(write, 16 + 2 * files_per_bank),
                "TIMER 4000 written after %u ticks: slot %u still low %llu cycles after the write",
                4096 + extra, slot, (unsigned long long)(bench.cycle - write->done_cycle));
    expect_claims(bench, slot, slot, {200});
    bench.apb_write(moderation, 0);
    bench.step(40);
  }

  // a timer-only window that has counted more than 15 sets, then COUNT 15
  for (unsigned sets : {17u, 20u, 31u}) {
    bench.apb_write(moderation, moderation_value(0, 0, 4095));
    std::vector<unsigned> identities;
    for (unsigned n = 0; n < sets; ++n) {
      identities.push_back(300 + n);
      bench.wait(bench.doorbell(slot, 300 + n));
    }
    bench.step(20);
    bench.check(!bench.irq(slot), "line of slot %u asserted with TIMER 4095 and COUNT 0", slot);
    ApbPtr write = bench.apb_post(true, moderation, moderation_value(0, 15, 4095));
    bench.check(released_within(write, 16 + files_per_bank),
                "COUNT 15 written after %u sets: slot %u still low %llu cycles after the write",
                sets, slot, (unsigned long long)(bench.cycle - write->done_cycle));
    expect_claims(bench, slot, slot, identities);
    bench.apb_write(moderation, 0);
    bench.step(40);
  }
  bench.note("windows past 4,096 ticks and past 15 sets released by a MODERATION write");
}

// a released timer window does not deny a quiescence request, a held one does
BC_TEST(q_released_timer, 400000) {
  start(bench, 100);
  tight(bench);
  auto *top = bench.top;
  const unsigned slot = fold(9);
  const uint16_t moderation = uint16_t(BC_CFG_MODERATION(slot));
  enable_slots(bench, {slot});
  bench.apb_write(uint16_t(BC_CFG_MOD_PRESCALE), 0);
  const char *names[] = {"released by its timer", "held with an urgent identity",
                         "released by a COUNT write", "held by its timer"};
  unsigned accepted_count = 0, denied_count = 0;

  for (unsigned round = 0; round < 8; ++round) {
    const unsigned kind = round % 4;
    const bool expect_accept = kind == 0 || kind == 2;
    bench.apb_write(moderation, kind == 1 ? moderation_value(200, 0, 3000)
                                : kind == 0 ? moderation_value(0, 0, 30)
                                            : moderation_value(0, 0, 3000));
    bench.wait(bench.doorbell(slot, fold_id(100 + round)));
    if (kind == 2) bench.apb_write(moderation, moderation_value(0, 1, 3000));
    const bool line_expected = kind != 3;
    bench.check(wait_line(bench, slot, line_expected, 200), "round %u (%s): line %s", round,
                names[kind], line_expected ? "low" : "high");
    bench.drain();
    bench.step(40);

    top->i_qreqn = 0;
    bench.power.expect_accept = expect_accept;
    bench.step();
    for (unsigned n = 0; n < 20 && top->o_qacceptn && !top->o_qdeny; ++n) bench.step();
    bench.power.expect_accept = false;
    const bool accepted = !top->o_qacceptn;
    bench.check(accepted || top->o_qdeny, "round %u: request not answered", round);
    bench.check(accepted == expect_accept, "round %u: request %s with a window %s", round,
                accepted ? "accepted" : "denied", names[kind]);
    accepted_count += accepted;
    denied_count += !accepted;
    top->i_qreqn = 1;
    bench.step();
    for (unsigned n = 0; n < 20 && (!top->o_qacceptn || top->o_qdeny); ++n) bench.step();
    bench.check(top->o_qacceptn && !top->o_qdeny, "round %u: request did not end", round);

    expect_claims(bench, slot, slot, {fold_id(100 + round)});
    bench.apb_write(moderation, 0);
    bench.step(20);
  }
  bench.note("%u requests accepted with released windows, %u denied with held timer windows",
             accepted_count, denied_count);
}

// erroneous bursts up to 256 beats on both AXI ports
BC_TEST(long_bursts, 600000) {
  start(bench, 70);
  const unsigned slot = fold(7);
  const uint32_t page = slot * BC_PAGE_BYTES;
  const uint32_t beyond = NUM_FILES * BC_PAGE_BYTES;
  enable_slots(bench, {slot});
  std::vector<std::pair<TxnPtr, uint8_t>> issued;

  auto write = [&](bool doorbell, uint32_t addr, uint8_t len, uint8_t size, uint8_t burst) {
    auto txn = std::make_shared<AxiTxn>();
    txn->write = true;
    txn->id = uint8_t(bench.rng());
    txn->addr = addr;
    txn->len = len;
    txn->size = size;
    txn->burst = burst;
    for (unsigned beat = 0; beat <= len; ++beat) txn->data.push_back(1 + bench.rng() % (NUM_IDS - 1));
    txn->strb.assign(len + 1u, size == 3 ? 0xFF : 0x0F);
    (doorbell ? bench.db : bench.rg).submit(txn, bench.cycle);
    issued.push_back({txn, uint8_t(addr >= beyond ? RESP_DECERR : RESP_SLVERR)});
  };
  auto read = [&](bool doorbell, uint32_t addr, uint8_t len, uint8_t size, uint8_t burst) {
    auto txn = std::make_shared<AxiTxn>();
    txn->id = uint8_t(bench.rng());
    txn->addr = addr;
    txn->len = len;
    txn->size = size;
    txn->burst = burst;
    (doorbell ? bench.db : bench.rg).submit(txn, bench.cycle);
    issued.push_back({txn, uint8_t(addr >= beyond ? RESP_DECERR : RESP_SLVERR)});
  };

  for (uint8_t len : {255, 128, 127, 64, 32, 31, 17, 16}) {
    write(true, page, len, 2, BURST_INCR);
    write(true, page, len, 2, BURST_FIXED);
    write(true, beyond + page, len, 2, BURST_INCR);
    read(true, page, len, 2, BURST_INCR);
    read(true, beyond, len, 3, BURST_INCR);
    write(false, page + BC_RG_PENDING(0), len, 3, BURST_INCR);
    write(false, page + BC_RG_SET_PEND, len, 2, BURST_INCR);
    write(false, beyond + BC_RG_RESTORE(0), len, 3, BURST_INCR);
    read(false, page + BC_RG_TAKE(0), len, 3, BURST_INCR);
    read(false, page + BC_RG_CLAIM, len, 2, BURST_FIXED);
    bench.doorbell(slot, 1 + len % 1000);
    bench.rg_write32(slot, BC_RG_SET_PEND, 2 + len % 1000);
  }
  for (uint8_t len : {1, 3, 7, 15}) {
    write(false, page + BC_RG_ENABLE(0), len, 3, BURST_WRAP);
    read(false, page + BC_RG_PENDING(0), len, 3, BURST_WRAP);
    write(true, page, len, 2, BURST_WRAP);
  }
  bench.drain(100000);

  unsigned beats = 0;
  for (auto &entry : issued) {
    const TxnPtr &txn = entry.first;
    bench.check(txn->resp == entry.second, "%s 0x%08x len %u burst %u: resp %u, expected %u",
                txn->write ? "write" : "read", txn->addr, txn->len, txn->burst, txn->resp,
                entry.second);
    if (!txn->write) {
      bench.check(txn->rdata.size() == txn->beats(), "read 0x%08x len %u returned %zu beats",
                  txn->addr, txn->len, txn->rdata.size());
      for (size_t beat = 0; beat < txn->rdata.size(); ++beat)
        bench.check(txn->rdata[beat] == 0 && txn->rresp[beat] == entry.second,
                    "read 0x%08x beat %zu: data 0x%llx resp %u", txn->addr, beat,
                    (unsigned long long)txn->rdata[beat], txn->rresp[beat]);
    }
    beats += txn->beats();
  }
  bench.apb_read(BC_CFG_DB_ERR_COUNT);
  bench.apb_read(BC_CFG_REG_ERR_COUNT);
  bench.rg_read(slot, BC_RG_PENDING(0), uint8_t(WORDS - 1), 3);
  bench.drain();
  bench.note("%zu erroneous bursts of up to 256 beats, %u beats in all", issued.size(), beats);
}

// A STATUS read whose setup phase starts from 3 cycles before to 10 cycles
// after the edge that first samples i_qreqn low. The APB master allows no wait
// state outside the hold of a Q-Channel request, so a read that meets the hold
// must be answered in the first cycle with o_qdeny high or o_qacceptn high again.
BC_TEST(q_apb_hold, 400000) {
  start(bench, 100);
  tight(bench);
  auto *top = bench.top;
  unsigned held_denied = 0, held_exit = 0, accepted_count = 0;

  for (unsigned round = 0; round < 42; ++round) {
    const int offset = int(round % 14) - 3;
    bench.drain();
    bench.step(40);

    ApbPtr apb;
    if (offset < 0) {
      apb = bench.apb_post(false, BC_CFG_STATUS);
      bench.step(unsigned(-offset));
    }
    top->i_qreqn = 0;
    bench.step();
    if (offset >= 0) {
      bench.step(unsigned(offset));
      apb = bench.apb_post(false, BC_CFG_STATUS);
    }
    for (unsigned n = 0; n < 20 && top->o_qacceptn && !top->o_qdeny; ++n) bench.step();
    const bool accepted = !top->o_qacceptn;
    bench.check(accepted || top->o_qdeny, "round %u: request not answered", round);
    accepted_count += accepted;

    bench.step(6);
    top->i_qreqn = 1;
    bench.step();
    for (unsigned n = 0; n < 20 && (!top->o_qacceptn || top->o_qdeny); ++n) bench.step();
    bench.check(top->o_qacceptn && !top->o_qdeny, "round %u: request did not end", round);
    bench.wait(apb);
    bench.check((apb->rdata & 1) == 1, "round %u: STATUS read 0x%08x", round, apb->rdata);
    if (apb->held > 0) ++(accepted ? held_exit : held_denied);
  }
  bench.check(held_denied > 0 && held_exit > 0,
              "the hold met %u reads of denied requests and %u of accepted ones", held_denied,
              held_exit);
  bench.note("%u of 42 requests accepted, the hold met %u reads of denied requests and %u "
             "waiting for the exit",
             accepted_count, held_denied, held_exit);
}

// a Q-Channel request that meets an APB window access, late write data or a held read response
BC_TEST(q_open_transfers, 600000) {
  start(bench, 100);
  tight(bench);
  auto *top = bench.top;
  const unsigned slot = fold(11);
  enable_slots(bench, {slot});
  const char *names[] = {"an APB window access", "write data held back", "a read response held"};
  unsigned accepted_count = 0, denied_count = 0;

  for (unsigned round = 0; round < 30; ++round) {
    const unsigned kind = round % 3;
    const unsigned offset = round / 3;
    bench.drain();
    bench.step(40);

    ApbPtr apb;
    TxnPtr txn;
    if (kind == 0) {
      apb = bench.apb_post(false, uint16_t(BC_CFG_MODERATION((slot + round) % NUM_FILES)));
    } else if (kind == 1) {
      txn = std::make_shared<AxiTxn>();
      txn->write = true;
      txn->id = uint8_t(bench.rng());
      txn->addr = slot * BC_PAGE_BYTES + BC_RG_SET_PEND;
      txn->size = 2;
      txn->data = {500 + round};
      txn->strb = {0x0F};
      txn->data_not_before = bench.cycle + 40;
      bench.rg.submit(txn, bench.cycle);
      bench.run_until([&] { return txn->addr_done; }, 100, "write address");
    } else {
      bench.rg.knobs.rready_pct = 0;
      txn = bench.rg_read(slot, BC_RG_TOP);
      bench.run_until([&] { return txn->addr_done; }, 100, "read address");
    }
    bench.step(offset);

    top->i_qreqn = 0;
    bench.step();
    for (unsigned n = 0; n < 20 && top->o_qacceptn && !top->o_qdeny; ++n) bench.step();
    const bool accepted = !top->o_qacceptn;
    const uint64_t answer = bench.cycle;
    bench.check(accepted || top->o_qdeny, "round %u (%s): request not answered", round,
                names[kind]);
    if (kind != 0)
      bench.check(!accepted, "round %u: request accepted with %s", round, names[kind]);
    if (kind == 0 && accepted)
      bench.check(apb->done && apb->done_cycle < answer,
                  "round %u: request accepted with the APB access open", round);
    accepted_count += accepted;
    denied_count += !accepted;

    bench.rg.knobs.rready_pct = 100;
    bench.step(4);
    top->i_qreqn = 1;
    bench.step();
    for (unsigned n = 0; n < 20 && (!top->o_qacceptn || top->o_qdeny); ++n) bench.step();
    bench.check(top->o_qacceptn && !top->o_qdeny, "round %u: request did not end", round);
    if (apb) bench.wait(apb);
    if (txn) bench.wait(txn);
    if (txn)
      bench.check(txn->resp == RESP_OKAY, "round %u: %s answered %u", round, names[kind],
                  txn->resp);
  }
  claim_now(bench, slot);
  bench.drain();
  bench.note("%u requests accepted and %u denied around open transfers", accepted_count,
             denied_count);
}

// swaps and moderation changes among guest files fed by wired level and edge sources
BC_TEST(swap_wired_random, 4000000) {
  WiredBench wired(bench);
  wired.start();
  wired.scoring.settle_after = 600;
  bench.set_backpressure(70);
  std::vector<unsigned> slots, guests;
  core_slots({0u, 3u, 9u, 14u}, slots, guests);
  for (unsigned slot : slots) wired.enable(slot);
  bench.drain();
  bench.apb_write(uint16_t(BC_CFG_MOD_PRESCALE), 1);

  // fixed-file sources to the guest files, and one steered source to host slots only
  std::vector<unsigned> edge_sources, level_sources;
  wired.core_set(NUM_CORE_SETS - 1, {0, 3 % NUM_CORES});
  for (unsigned source = 0; source < std::min(24u, NUM_WIRED); ++source) {
    const unsigned file = guests[source % guests.size()];
    const unsigned identity = 1 + (source * 41) % 900;
    const bool level = source % 2 == 0;
    const uint32_t entry = source == 5 ? Route::steered(NUM_CORE_SETS - 1, 0, identity, level)
                                       : Route::fixed(file, identity, level);
    wired.route(source, entry);
    (level ? level_sources : edge_sources).push_back(source);
  }
  bench.step(8);

  SetLedger ledger;
  MeshMaster mesh(bench);
  mesh.enabled = true;
  mesh.rate_pct = 30;
  mesh.pick_file = [&] { return slots[bench.rng() % slots.size()]; };
  mesh.pick_identity = [&](unsigned file) {
    const uint32_t identity = uint32_t(1001 + bench.rng() % 23);
    ledger.set(file, identity, bench.cycle);
    return identity;
  };
  WiredCores cores(bench, wired.model, wired.devices);
  cores.slots = slots;
  cores.per_mille = 150;
  cores.keep_high_pct = 40;
  cores.on_claim = [&](unsigned, uint32_t result, uint64_t cycle) {
    ledger.claimed(result, cycle);
  };
  wired.devices.edge_sources = edge_sources;
  wired.devices.edge_per_mille = 6;
  wired.devices.min_spacing = 64;
  // the ledger takes every doorbell as a set, so no file is closed to remote ones
  RemoteMesh remote(bench, mesh);
  remote.toggle_per_mille = 0;
  bench.agents = {&wired.devices, &wired.wake, &wired.qchannel, &mesh, &remote, &cores};

  unsigned swaps = 0, settings = 0;
  size_t seen = 0;
  const uint64_t end = bench.cycle + 30000;
  uint64_t next_swap = bench.cycle + 200;
  while (bench.cycle < end) {
    if (bench.rng() % 300 == 0)
      wired.devices.set(level_sources[bench.rng() % level_sources.size()], true);
    if (bench.cycle >= next_swap && bench.apb.idle()) {
      const unsigned first = guests[bench.rng() % guests.size()];
      const unsigned second = guests[bench.rng() % guests.size()];
      bench.apb_post(true, uint16_t(BC_CFG_SWAP), SwapRequest{first, second}.to_register());
      if (bench.rng() % 2) {
        const unsigned file = slots[bench.rng() % slots.size()];
        const unsigned timer = bench.rng() % 2 ? unsigned(1 + bench.rng() % 40) : 0;
        bench.apb_post(
            true, uint16_t(BC_CFG_MODERATION(file)),
            moderation_value(unsigned(bench.rng() % 600), unsigned(bench.rng() % 6), timer));
        ++settings;
      }
      for (unsigned n = 0; n < 3; ++n) bench.apb_post(false, uint16_t(BC_CFG_STATUS));
      bench.apb_post(false, uint16_t(BC_CFG_SLOT_FILE(first)));
      if (bench.rng() % 2) bench.rg_read(slots[bench.rng() % slots.size()], BC_RG_TOP);
      next_swap = bench.cycle + 150 + bench.rng() % 300;
      ++swaps;
    }
    bench.step();
    for (; seen < wired.scoring.messages.size(); ++seen) {
      const WiredMessage &message = wired.scoring.messages[seen];
      if (!message.dropped) ledger.set(message.file, message.identity, message.cycle);
    }
  }

  // Claims and their completions end before the level inputs fall, because an input that falls
  // less than 8 cycles before a COMPLETE may or may not raise one more message.
  mesh.enabled = false;
  wired.devices.edge_per_mille = 0;
  cores.per_mille = 0;
  bench.drain(50000);
  for (unsigned source : level_sources) wired.devices.set(source, false);
  bench.step(wired::FALL_BEFORE_COMPLETE + 4);

  // moderation off and every line settled, then each file claimed empty
  bench.drain(50000);
  for (unsigned n = 0; n < 8; ++n) bench.apb_post(false, uint16_t(BC_CFG_STATUS));
  for (unsigned slot : slots) bench.apb_post(true, uint16_t(BC_CFG_MODERATION(slot)), 0);
  bench.drain(50000);
  bench.step(800);
  bench.agents = {&wired.devices, &wired.wake, &wired.qchannel};
  const unsigned lost = ledger.check(bench, slots);
  bench.note("%u swap writes and %u MODERATION writes among %zu slots, %llu claims, %llu "
             "completions, %zu wired messages, %u lost",
             swaps, settings, slots.size(), (unsigned long long)cores.claims,
             (unsigned long long)cores.completes, wired.scoring.messages.size(), lost);
}

// ERR_LOC keeps its first error while ERR_STATUS is cleared in part
BC_TEST(err_loc_partial_clear, 600000) {
  start(bench, 100);
  tight(bench);
  const unsigned bank = NUM_BANKS - 1;
  const unsigned file_a = files_in_bank(bank, 0), file_b = files_in_bank(bank, 1);
  const unsigned per_bank = NUM_FILES / NUM_BANKS;
  unsigned corrupted = 0;
  uint64_t pattern = 0;

  for (unsigned file : {file_a, file_b}) {
    for (unsigned word = 0; word < WORDS; ++word)
      bench.rg_write(file, BC_RG_ENABLE(word), {~0ull}, 3);
    bench.rg_write32(file, BC_RG_DELIVER, 1);
  }
  // a write is answered once it is queued, so the bank is given time to execute it before the
  // first injection, which would otherwise land on one of its rows
  bench.drain();
  bench.step(200);

  // the next write of the bank lands on the target row
  auto corrupt = [&](unsigned file, unsigned word, unsigned first, unsigned second, bool two) {
    bench.apb_write(BC_CFG_INJECT,
                    first | second << 8 | bank << 16 | uint32_t(two) << 24 | 1u << 31);
    bench.rg_write_now(file, BC_RG_CLEAR_EN, 64 * word + 20 + corrupted++);
    bool armed = true;
    for (unsigned polls = 0; polls < 50 && armed; ++polls)
      armed = bench.apb_read(BC_CFG_INJECT) >> 31;
    bench.check(!armed, "INJECT still armed after a write to bank %u", bank);
  };
  // five rows written with new values push the target out of the forwarding window, so that
  // the read after them takes the row from the SRAM
  auto detect = [&](unsigned file, unsigned word) {
    unsigned changed = 0;
    for (unsigned index = 0; index < per_bank && changed < 5; ++index)
      for (unsigned other = 0; other < WORDS && changed < 5; ++other) {
        const unsigned other_file = files_in_bank(bank, index);
        if (other_file == file && other == word) continue;
        bench.rg_write_now(other_file, BC_RG_PENDING(other), ++pattern << 8);
        ++changed;
      }
    bench.rg_read_now(file, BC_RG_PENDING(word));
    bench.step(8);
  };
  auto location = [&](unsigned file, unsigned word, bool enable_word, bool two) {
    return built_size().row_of(file, word) | bank << 10 | uint32_t(enable_word) << 13 |
           uint32_t(two) << 14 | 1u << 31;
  };
  auto expect_log = [&](const char *step, uint32_t status, uint32_t loc) {
    const uint32_t seen_status = bench.apb_read(BC_CFG_ERR_STATUS);
    const uint32_t seen_loc = bench.apb_read(BC_CFG_ERR_LOC);
    bench.check(seen_status == status && seen_loc == loc,
                "%s: ERR_STATUS 0x%x ERR_LOC 0x%08x, expected 0x%x and 0x%08x", step, seen_status,
                seen_loc, status, loc);
  };
  bench.apb_write(BC_CFG_ERR_STATUS, 3);

  for (unsigned round = 0; round < 2; ++round) {
    const bool first_in_enable = round == 1;
    const uint32_t first_loc = location(file_a, 1, first_in_enable, false);
    corrupt(file_a, 1, first_in_enable ? 100 : 5, 0, false);
    detect(file_a, 1);
    expect_log("single-bit error", 1, first_loc);

    corrupt(file_b, 2, 3, 9, true);
    detect(file_b, 2);
    expect_log("double-bit error after it", 3, first_loc);

    bench.apb_write(BC_CFG_ERR_STATUS, 1);
    expect_log("CE cleared with UE set", 2, first_loc);
    corrupt(file_a, 3, 140, 0, false);
    detect(file_a, 3);
    expect_log("single-bit error found while UE was set", 3, first_loc);

    bench.apb_write(BC_CFG_ERR_STATUS, 2);
    expect_log("UE cleared with CE set", 1, first_loc);
    bench.apb_write(BC_CFG_ERR_STATUS, 1);
    expect_log("both cleared", 0, 0);
    corrupt(file_b, 4, 70, 0, false);
    detect(file_b, 4);
    expect_log("single-bit error after the clear", 1, location(file_b, 4, false, false));
    bench.apb_write(BC_CFG_ERR_STATUS, 3);
    expect_log("cleared again", 0, 0);
  }
  const uint32_t ce = bench.apb_read(BC_CFG_ERR_CE_COUNT);
  const uint32_t ue = bench.apb_read(BC_CFG_ERR_UE_COUNT);
  bench.check(ce == 6 && ue == 2, "ERR_CE_COUNT %u and ERR_UE_COUNT %u, expected 6 and 2", ce, ue);
  for (unsigned file : {file_a, file_b})
    bench.rg_read(file, BC_RG_PENDING(0), uint8_t(WORDS - 1), 3);
  bench.drain();
  bench.note("ERR_LOC kept through partial clears of ERR_STATUS in bank %u, files %u and %u", bank,
             file_a, file_b);
}

// windows opened by operations that are not sets start at a count of 0, and a closed window
// forgets its count
BC_TEST(mod_count_openers, 600000) {
  start(bench, 100);
  tight(bench);
  const unsigned files_per_bank = NUM_FILES / NUM_BANKS;
  const unsigned slot = fold(13);
  const uint16_t moderation = uint16_t(BC_CFG_MODERATION(slot));
  const unsigned best = 50, masked = 600;
  const char *names[] = {"SET_EN", "a THRESHOLD drop", "a DELIVER write", "a PENDING write",
                         "an ENABLE write", "a reopened window"};
  unsigned rounds = 0;

  auto held_for = [&](unsigned cycles) {
    for (unsigned n = 0; n < cycles; ++n) {
      if (bench.irq(slot)) return false;
      bench.step();
    }
    return !bench.irq(slot);
  };
  auto masked_set = [&]() {
    TxnPtr txn = bench.doorbell(slot, masked);
    bench.run_until([&] { return txn->addr_done && txn->data_done; }, 200, "masked doorbell");
    return std::max(txn->addr_cycle, txn->last_data_cycle);
  };

  for (unsigned kind = 0; kind < 6; ++kind) {
    // every identity enabled but the masked one, nothing pending
    enable_all(bench, slot);
    bench.rg_write_now(slot, BC_RG_CLEAR_EN, masked);
    bench.apb_write(moderation, moderation_value(0, kind == 5 ? 2 : 1, 0));
    bench.drain();

    // the opener, with the file not deliverable before it
    switch (kind) {
      case 0:
        bench.rg_write_now(slot, BC_RG_CLEAR_EN, best);
        bench.wait(bench.doorbell(slot, best));
        bench.rg_write_now(slot, BC_RG_SET_EN, best);
        break;
      case 1:
        bench.rg_write_now(slot, BC_RG_THRESHOLD, 10);
        bench.wait(bench.doorbell(slot, best));
        bench.rg_write_now(slot, BC_RG_THRESHOLD, 0);
        break;
      case 2:
        bench.rg_write_now(slot, BC_RG_DELIVER, 0);
        bench.wait(bench.doorbell(slot, best));
        bench.rg_write_now(slot, BC_RG_DELIVER, 1);
        break;
      case 3:
        bench.rg_write_now(slot, BC_RG_PENDING(0), 1ull << best);
        break;
      case 4:
        bench.rg_write_now(slot, BC_RG_ENABLE(0), 0);
        bench.wait(bench.doorbell(slot, best));
        bench.rg_write_now(slot, BC_RG_ENABLE(0), ~0ull);
        break;
      default:
        // a set opens the window with count 1, a threshold closes it and a second write reopens it
        bench.wait(bench.doorbell(slot, best));
        bench.rg_write_now(slot, BC_RG_THRESHOLD, 10);
        bench.rg_write_now(slot, BC_RG_THRESHOLD, 0);
        break;
    }
    bench.check(held_for(200), "window opened by %s released with no set counted", names[kind]);

    // one masked set brings COUNT 1, or with COUNT 2 only the second one does
    if (kind == 5) {
      masked_set();
      bench.check(held_for(200), "reopened window released one set short of COUNT 2");
    }
    const uint64_t accepted = masked_set();
    bool high = false;
    while (!high && bench.cycle <= accepted + 16 + files_per_bank) {
      high = bench.irq(slot);
      if (!high) bench.step();
    }
    bench.check(high, "window opened by %s not released %u cycles after the set that reached COUNT",
                names[kind], 16 + files_per_bank);
    expect_claims(bench, slot, slot, {best});
    bench.rg_write_now(slot, BC_RG_CLEAR_PEND, masked);
    bench.apb_write(moderation, 0);
    bench.drain();
    bench.step(40);
    ++rounds;
  }
  bench.note("%u windows opened by operations other than sets, each released by a masked set",
             rounds);
}

// a reset with a level message outstanding, an edge input held high, a timer window open and in
// some rounds a swap in progress
BC_TEST(reset_wired_state, 800000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned level_slot = 1, edge_slot = 2, held_slot = 3;
  const unsigned level_source = 0, edge_source = NUM_WIRED - 1;
  unsigned rounds = 0;

  auto prepare = [&] {
    for (unsigned slot : {level_slot, edge_slot, held_slot}) wired.enable(slot);
    bench.drain();
    bench.check(wired.route(level_source, Route::fixed(level_slot, 30, true)),
                "level ROUTE refused");
    bench.check(wired.route(edge_source, Route::fixed(edge_slot, 31)), "edge ROUTE refused");
    bench.step(wired::ENABLE_WINDOW + 2);
  };

  for (unsigned round = 0; round < 6; ++round) {
    const bool in_swap = round % 2 == 1;
    prepare();
    bench.apb_write(uint16_t(BC_CFG_MOD_PRESCALE), 3);
    bench.apb_write(uint16_t(BC_CFG_MODERATION(held_slot)), moderation_value(0, 0, 400));
    bench.wait(bench.doorbell(held_slot, 40));
    wired.expect.set(held_slot, 40);

    // the level message claimed and left outstanding, the edge input left high
    wired.devices.set(level_source, true);
    wired.devices.set(edge_source, true);
    wired.settle(80);
    bench.check(wired.claim(level_slot) == claim_value(level_slot, 30), "round %u: level claim",
                round);
    bench.check(wired.claim(edge_slot) == claim_value(edge_slot, 31), "round %u: edge claim",
                round);
    bench.step(40);
    bench.check(!bench.irq(level_slot) && !bench.irq(edge_slot) && !bench.irq(held_slot),
                "round %u: a line asserted before the reset", round);

    if (in_swap) {
      late_data_write(bench, 0, bench.cycle + 200);
      bench.check(swap_now(bench, level_slot, edge_slot), "round %u: SWAP refused", round);
      bench.step(unsigned(bench.rng() % 12));
    } else {
      bench.step(unsigned(bench.rng() % 12));
    }
    bench.reset(2 + round);
    wired.expect.reset();
    bench.wait_init();

    // every entry and window is back at its reset value
    bench.apb_read(uint16_t(wired::ROUTE_BASE + 4 * level_source));
    bench.apb_read(uint16_t(wired::ROUTE_BASE + 4 * edge_source));
    bench.apb_read(uint16_t(BC_CFG_MODERATION(held_slot)));
    for (unsigned slot : {level_slot, edge_slot}) {
      const uint32_t file = bench.apb_read(uint16_t(BC_CFG_SLOT_FILE(slot)));
      bench.check(file == slot, "round %u: SLOT_FILE[%u] reads %u after reset", round, slot, file);
    }
    bench.step(40);
    for (unsigned slot : {level_slot, edge_slot, held_slot})
      bench.check(!bench.irq(slot), "round %u: line of slot %u asserted after reset", round, slot);

    // the level source, still high, raises a new message once routed again; the edge input
    // that stayed high raises none until it rises again
    prepare();
    wired.settle(80);
    const uint32_t level = wired.claim(level_slot);
    bench.check(level == claim_value(level_slot, 30),
                "round %u: level source high through reset raised 0x%08x once routed again", round,
                level);
    bench.check(wired.claim(edge_slot) == 0, "round %u: edge source enabled while high raised a "
                "message", round);
    bench.check(wired.claim(held_slot) == 0, "round %u: a set survived the reset", round);
    wired.devices.set(edge_source, false);
    bench.step(wired::EDGE_SPACING);
    wired.devices.pulse(edge_source, 2);
    wired.settle(80);
    bench.check(wired.claim(edge_slot) == claim_value(edge_slot, 31),
                "round %u: edge after reset not claimed", round);
    wired.devices.set(level_source, false);
    bench.step(wired::FALL_BEFORE_COMPLETE + 2);
    wired.complete(level_slot, level);
    wired.settle(80);
    ++rounds;
  }
  bench.note("%u resets with a level message outstanding, an edge input high and a timer window "
             "open, half of them in a swap",
             rounds);
}

// the steering rule at the built size, with the pick worked out by the test itself
BC_TEST(steer_rule_small, 600000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned set = NUM_CORE_SETS - 1, source = NUM_WIRED - 2, identity = 77;
  std::vector<unsigned> members;
  for (unsigned core : {1u, 6u, 11u, NUM_CORES - 1})
    if (std::find(members.begin(), members.end(), core % NUM_CORES) == members.end())
      members.push_back(core % NUM_CORES);
  std::sort(members.begin(), members.end());
  wired.core_set(set, members);
  for (unsigned core : members) wired.enable(core * FILES_PER_CORE + 1);
  for (unsigned core : members) wired.enable(core * FILES_PER_CORE);
  bench.drain();
  bench.check(wired.route(source, Route::steered(set, 1, identity)), "ROUTE[%u] refused", source);
  wired.wake.wake_latency = 1000000;
  bench.step(8);

  unsigned pointer = NUM_CORES - 1;
  auto member = [&](unsigned core) {
    return std::find(members.begin(), members.end(), core) != members.end();
  };
  auto waking = [&](unsigned core) {
    return bench.wake_req(core) || bench.core_line(core);
  };
  auto rule = [&]() {
    std::vector<unsigned> order;
    for (unsigned step = 1; step <= NUM_CORES; ++step) {
      const unsigned core = (pointer + step) % NUM_CORES;
      if (member(core)) order.push_back(core);
    }
    for (unsigned core : order)
      if (wired.wake.awake(core)) return core;
    for (unsigned core : order)
      if (waking(core)) return core;
    return member(pointer) ? pointer : order.front();
  };

  unsigned fired = 0;
  auto fire = [&](const char *phase) {
    const unsigned expected = rule();
    wired.devices.pulse(source, 2);
    auto messages = wired.settle(80);
    bench.check(messages.size() == 1, "%s: %zu messages for one edge", phase, messages.size());
    if (messages.empty()) return;
    bench.check(messages[0].core == expected, "%s: the model picked core %u, the rule core %u",
                phase, messages[0].core, expected);
    const unsigned slot = expected * FILES_PER_CORE + 1;
    bench.check(bench.irq(slot), "%s: line of slot %u not asserted", phase, slot);
    bench.check(wired.claim(slot) == claim_value(slot, identity), "%s: claim on slot %u", phase,
                slot);
    pointer = expected;
    bench.step(20);
    ++fired;
  };

  for (size_t n = 0; n < 2 * members.size(); ++n) fire("all awake");
  if (members.size() > 2) {
    wired.wake.sleep(members[1]);
    wired.wake.sleep(members[2]);
    for (size_t n = 0; n < members.size(); ++n) fire("two asleep");
  }
  for (unsigned core : members) wired.wake.sleep(core);
  for (int n = 0; n < 3; ++n) fire("none awake");

  // a member with an asserted host line will be woken anyway, so it comes before the pointer
  const unsigned lit = members.front();
  bench.wait(bench.doorbell(lit * FILES_PER_CORE, 900));
  wired.expect.set(lit * FILES_PER_CORE, 900);
  bench.run_until([&] { return bench.core_line(lit); }, 100, "host line of the lit core");
  for (int n = 0; n < 3; ++n) fire("one waking");

  wired.wake.wake_latency = 10;
  for (unsigned core : members) wired.wake.wake(core);
  bench.run_until([&] { return !any_pin(bench.top->o_wake_req, NUM_CORES); }, 2000,
                  "wake requests still open");
  wired.claim(lit * FILES_PER_CORE);
  bench.note("%u steered edges to %zu members: awake, two asleep, none awake and one waking",
             fired, members.size());
}

// swaps among sleeping and waking cores, with Q-Channel requests and timer windows
BC_TEST(swap_power_random, 4000000) {
  start(bench, 70);
  std::vector<unsigned> slots, guests;
  core_slots({0u, 2u, 7u, 12u}, slots, guests);
  enable_slots(bench, slots);
  bench.apb_write(uint16_t(BC_CFG_MOD_PRESCALE), 1);

  const unsigned share = std::min(NUM_FILES, unsigned(slots.size()));
  MeshMaster mesh(bench);
  mesh.enabled = true;
  mesh.rate_pct = int(20 * share / slots.size());
  mesh.pick_file = [&] { return slots[bench.rng() % slots.size()]; };
  CoreClaimer cores(bench);
  cores.enabled = true;
  cores.per_mille = 60;
  cores.max_per_slot = 2;
  cores.complete_pct = 30;
  WakeController wake(bench, NUM_CORES);
  wake.sleep_per_mille = 4;
  wake.wake_latency = 30;
  QChannelController qchannel(bench);
  qchannel.hold_cycles = 60;
  RemoteMesh remote(bench, mesh);
  bench.agents = {&mesh, &remote, &cores, &wake, &qchannel};

  unsigned swaps = 0, requests = 0;
  const uint64_t end = bench.cycle + 30000;
  uint64_t next_swap = bench.cycle + 200, next_request = bench.cycle + 300;
  while (bench.cycle < end) {
    if (bench.cycle >= next_swap && bench.apb.idle()) {
      const unsigned first = guests[bench.rng() % guests.size()];
      const unsigned second = guests[bench.rng() % guests.size()];
      bench.apb_post(true, uint16_t(BC_CFG_SWAP), SwapRequest{first, second}.to_register());
      if (bench.rng() % 2) {
        const unsigned file = slots[bench.rng() % slots.size()];
        const unsigned timer = bench.rng() % 2 ? unsigned(1 + bench.rng() % 40) : 0;
        bench.apb_post(
            true, uint16_t(BC_CFG_MODERATION(file)),
            moderation_value(unsigned(bench.rng() % 600), unsigned(bench.rng() % 5), timer));
      }
      bench.apb_post(false, uint16_t(BC_CFG_STATUS));
      next_swap = bench.cycle + 150 + bench.rng() % 300;
      ++swaps;
    }
    if (bench.cycle >= next_request && !qchannel.busy()) {
      // quiet stretches give some requests a chance to be accepted
      mesh.enabled = bench.rng() % 3 != 0;
      qchannel.request();
      next_request = bench.cycle + 100 + bench.rng() % 400;
      ++requests;
    }
    bench.step();
  }

  mesh.enabled = false;
  wake.sleep_per_mille = 0;
  bench.run_until([&] { return !qchannel.busy(); }, 4000, "Q-Channel request not finished");
  wake.set_all(true);
  bench.drain(50000);
  for (unsigned n = 0; n < 8; ++n) bench.apb_post(false, uint16_t(BC_CFG_STATUS));
  for (unsigned slot : slots) bench.apb_post(true, uint16_t(BC_CFG_MODERATION(slot)), 0);
  bench.drain(50000);
  bench.step(400);
  cores.per_mille = 500;
  bench.step(5000);
  cores.enabled = false;
  bench.drain(50000);
  bench.step(200);
  bench.agents.clear();
  bench.note("%u swap writes and %u Q-Channel requests (%llu accepted, %llu denied) among %zu "
             "slots, %llu wake handshakes, %llu claims",
             swaps, requests, (unsigned long long)qchannel.accepted,
             (unsigned long long)qchannel.denied, slots.size(),
             (unsigned long long)wake.acknowledged, (unsigned long long)cores.claims);
}

// a MODERATION write that lowers URGENCY below the best identity of a held urgent file and
// COUNT to the sets already counted releases the file at once, so its line never falls
BC_TEST(mod_write_glitch, 400000) {
  start(bench, 100);
  tight(bench);
  const unsigned slot = fold(48);
  const uint16_t moderation = uint16_t(BC_CFG_MODERATION(slot));
  enable_slots(bench, {slot});
  unsigned low_rounds = 0, rounds = 0;

  for (unsigned round = 0; round < 16; ++round) {
    const unsigned counted = 2 + round % 3;
    // Kind 0 lowers URGENCY and releases by COUNT, kind 1 releases by COUNT alone, kind 2 lowers
    // URGENCY on a file already released by its count, and kind 3 lowers URGENCY and turns both
    // limits off.
    const unsigned kind = round % 4;
    const unsigned urgency = kind == 1 ? 543 : 303;
    const unsigned count = kind == 3 ? 0 : counted;
    bench.apb_write(moderation, moderation_value(543, kind == 2 ? counted : 15, 0));
    bench.wait(bench.doorbell(slot, 424));
    for (unsigned n = 1; n < counted; ++n) bench.wait(bench.doorbell(slot, 700 + n));
    bench.check(wait_line(bench, slot, true, 40), "round %u: urgent identity 424 not asserted",
                round);
    bench.step(30);

    // every kind leaves the file released with its line high
    ApbPtr write = bench.apb_post(true, moderation, moderation_value(urgency, count, 0));
    uint64_t first_low = 0, low_cycles = 0;
    bench.run_until([&] {
      if (!bench.irq(slot)) {
        if (!first_low) first_low = bench.cycle;
        ++low_cycles;
      }
      return write->done && bench.cycle > write->done_cycle + 40;
    }, 200, "MODERATION write");
    bench.check(first_low == 0, "round %u: URGENCY %u and COUNT %u written at cycle %llu, line of "
                "slot %u low from cycle %llu for %llu cycles", round, urgency, count,
                (unsigned long long)write->done_cycle, slot, (unsigned long long)first_low,
                (unsigned long long)low_cycles);
    low_rounds += first_low != 0;

    std::vector<unsigned> identities = {424};
    for (unsigned n = 1; n < counted; ++n) identities.push_back(700 + n);
    expect_claims(bench, slot, slot, identities);
    bench.apb_write(moderation, 0);
    bench.step(40);
    ++rounds;
  }
  bench.note("%u MODERATION writes releasing a held urgent file, %u with the line low after it",
             rounds, low_rounds);
}

// operations that leave a released file deliverable must not reopen its window
BC_TEST(mod_released_rewrites, 600000) {
  start(bench, 100);
  tight(bench);
  const unsigned slot = fold(21);
  const uint16_t moderation = uint16_t(BC_CFG_MODERATION(slot));
  const char *names[] = {"THRESHOLD 0 again", "DELIVER 1 again", "the same ENABLE word",
                         "SET_EN of the enabled best", "the same PENDING word",
                         "the same MODERATION", "CLEAR_EN of a masked identity",
                         "a claim that leaves an identity"};
  unsigned rounds = 0;

  for (unsigned kind = 0; kind < 8; ++kind) {
    enable_all(bench, slot);
    bench.rg_write_now(slot, BC_RG_CLEAR_EN, 900);
    bench.apb_write(moderation, moderation_value(0, 2, 0));
    bench.wait(bench.doorbell(slot, 100));
    bench.wait(bench.doorbell(slot, 110));
    bench.check(wait_line(bench, slot, true, 40), "%s: file not released by COUNT 2", names[kind]);
    bench.step(20);

    switch (kind) {
      case 0:
        bench.rg_write_now(slot, BC_RG_THRESHOLD, 0);
        break;
      case 1:
        bench.rg_write_now(slot, BC_RG_DELIVER, 1);
        break;
      case 2:
        bench.rg_write_now(slot, BC_RG_ENABLE(1), ~0ull);
        break;
      case 3:
        bench.rg_write_now(slot, BC_RG_SET_EN, 100);
        break;
      case 4:
        bench.rg_write_now(slot, BC_RG_PENDING(1), (1ull << 36) | (1ull << 46));
        break;
      case 5: bench.apb_write(moderation, moderation_value(0, 2, 0)); break;
      case 6:
        bench.rg_write_now(slot, BC_RG_CLEAR_EN, 900);
        break;
      default: break;
    }
    bool steady = true;
    if (kind == 7) {
      const uint32_t first = claim_now(bench, slot);
      bench.check(first == claim_value(slot, 100), "claim returned 0x%08x", first);
      bench.step(20);
    }
    for (unsigned n = 0; n < 200; ++n) {
      steady = steady && bench.irq(slot);
      bench.step();
    }
    bench.check(steady, "released file held again after %s", names[kind]);
    if (kind == 7)
      expect_claims(bench, slot, slot, {110});
    else
      expect_claims(bench, slot, slot, {100, 110});
    bench.apb_write(moderation, 0);
    bench.drain();
    bench.step(40);
    ++rounds;
  }
  bench.note("%u operations on a released file that leave it deliverable", rounds);
}

}  // namespace bc
