#include <map>
#include <string>

#include "common.h"

namespace bc {

namespace {

uint64_t bit_of(uint32_t identity) { return 1ull << (identity % 64); }

unsigned lowest_bit(uint64_t word) {
  unsigned bit = 0;
  while (!((word >> bit) & 1)) ++bit;
  return bit;
}

unsigned file_in_bank(unsigned bank, unsigned index) {
  unsigned found = 0;
  for (unsigned file = 0; file < NUM_FILES; ++file)
    if (bank_of(file) == bank && found++ == index) return file;
  return 0;
}

uint64_t read_word(Bench &bench, unsigned slot, uint32_t base, unsigned word) {
  return bench.rg_read_now(slot, base + 8 * word);
}

std::vector<uint64_t> read_array(Bench &bench, unsigned slot, uint32_t base) {
  TxnPtr txn = bench.rg_read(slot, base, uint8_t(WORDS - 1), 3);
  bench.wait(txn);
  return txn->rdata;
}

std::string histogram(const std::map<long long, unsigned> &counts) {
  std::string text;
  for (auto &entry : counts) {
    if (!text.empty()) text += ", ";
    text += std::to_string(entry.first) + ":" + std::to_string(entry.second);
  }
  return text;
}

}  // namespace

BC_TEST(take_behind_set, 600000) {
  start(bench, 100);
  tight(bench);
  const uint32_t identity = 1;
  const uint64_t mask = bit_of(identity);
  std::map<long long, unsigned> landed;
  unsigned ordered = 0;

  // take behind an answered set
  for (unsigned round = 0; round < 4; ++round) {
    bench.set_backpressure(round == 3 ? 60 : 100);
    for (unsigned bank = 0; bank < NUM_BANKS; ++bank) {
      unsigned file = file_in_bank(bank, 5 + 9 * round);
      enable_slots(bench, {file});
      for (unsigned gap = 0; gap <= 6; ++gap) {
        TxnPtr set = bench.doorbell(file, identity);
        bench.wait(set);
        bench.check(set->resp == RESP_OKAY, "file %u: doorbell answered %u", file, set->resp);
        TxnPtr take = bench.rg_read(file, BC_RG_TAKE(0), 0, 3, BURST_INCR, bench.cycle + gap);
        bench.wait(take);
        ++landed[(long long)take->addr_cycle - (long long)set->resp_cycle];
        bench.check(take->rdata[0] == mask,
                    "file %u gap %u: TAKE[0] 0x%016llx after the set of %u was answered, "
                    "expected 0x%016llx",
                    file, gap, (unsigned long long)take->rdata[0], identity,
                    (unsigned long long)mask);

        uint64_t pending = read_word(bench, file, BC_RG_PENDING(0), 0);
        bench.check(pending == 0, "file %u gap %u: PENDING[0] 0x%016llx after TAKE[0], expected 0",
                    file, gap, (unsigned long long)pending);
        uint32_t claim = claim_now(bench, file);
        bench.check(claim == 0, "file %u gap %u: CLAIM 0x%08x after TAKE[0], expected 0", file,
                    gap, claim);
        ++ordered;
      }
    }
  }

  // set and take racing, either order allowed
  bench.set_backpressure(100);
  unsigned racing = 0, in_word = 0, left_pending = 0;
  for (unsigned bank = 0; bank < NUM_BANKS; ++bank) {
    unsigned file = file_in_bank(bank, 40);
    enable_slots(bench, {file});
    for (int offset = -3; offset <= 8; ++offset) {
      uint64_t at = bench.cycle + 6;
      TxnPtr set = bench.doorbell(file, identity, at);
      TxnPtr take = bench.rg_read(file, BC_RG_TAKE(0), 0, 3, BURST_INCR, at + offset);
      bench.wait(set);
      bench.wait(take);
      bool taken = take->rdata[0] == mask;
      bench.check(take->rdata[0] == 0 || taken, "file %u offset %d: TAKE[0] 0x%016llx", file,
                  offset, (unsigned long long)take->rdata[0]);
      if (take->addr_cycle > set->resp_cycle)
        bench.check(taken, "file %u offset %d: TAKE[0] after the response misses identity %u",
                    file, offset, identity);
      if (set->addr_cycle > take->resp_cycle || set->last_data_cycle > take->resp_cycle)
        bench.check(!taken, "file %u offset %d: TAKE[0] holds a set that arrived after its data",
                    file, offset);

      uint64_t pending = read_word(bench, file, BC_RG_PENDING(0), 0);
      uint32_t claim = claim_now(bench, file);
      if (taken) {
        ++in_word;
        bench.check(pending == 0 && claim == 0,
                    "file %u offset %d: identity %u taken and still pending (PENDING[0] "
                    "0x%016llx, CLAIM 0x%08x)",
                    file, offset, identity, (unsigned long long)pending, claim);
      } else {
        ++left_pending;
        bench.check(pending == mask && claim == claim_value(file, identity),
                    "file %u offset %d: identity %u neither taken nor pending (PENDING[0] "
                    "0x%016llx, CLAIM 0x%08x)",
                    file, offset, identity, (unsigned long long)pending, claim);
      }
      ++racing;
    }
  }
  bench.drain();

  bench.note("%u TAKE[0] reads behind an answered doorbell to identity %u, cycles from B to AR "
             "handshake {%s}, the last 56 with responses held off at random",
             ordered, identity, histogram(landed).c_str());
  bench.note("%u racing doorbell and TAKE[0] pairs: %u sets in the taken word, %u left pending, "
             "none lost or doubled",
             racing, in_word, left_pending);
}

BC_TEST(read_behind_rescan, 600000) {
  start(bench, 100);
  tight(bench);
  std::map<long long, unsigned> landed;
  unsigned trials = 0, raced = 0;

  for (unsigned round = 0; round < 88; ++round) {
    bench.set_backpressure(round < 72 ? 100 : 60);
    unsigned file = file_in_bank(round % NUM_BANKS, 3 + round / NUM_BANKS);
    enable_slots(bench, {file});
    unsigned word = round % (WORDS - 2);
    unsigned next = word + 1;
    uint32_t head = 64 * word + (word == 0 ? 1 + bench.rng() % 63 : bench.rng() % 64);
    uint64_t pattern = bench.rng() | bit_of(uint32_t(bench.rng() % 64));
    uint64_t far = bench.rng() | 1;
    unsigned far_word = next + 1 + unsigned(bench.rng() % (WORDS - next - 1));

    bench.rg_write_now(file, BC_RG_PENDING(next), pattern);
    bench.rg_write_now(file, BC_RG_PENDING(far_word), far);
    bench.wait(bench.doorbell(file, head));
    bench.drain();

    // claim that empties its word, then a read of the rescanned word
    unsigned gap = (round / 4) % 9;
    unsigned kind = round % 4;
    uint64_t at = bench.cycle + 3;
    TxnPtr claim = bench.rg_read(file, BC_RG_CLAIM, 0, 2, BURST_INCR, at);
    TxnPtr follow;
    TxnPtr set;
    uint32_t extra = 64 * next + bench.rng() % 64;
    switch (kind) {
      case 0:
        follow = bench.rg_read(file, BC_RG_PENDING(next), 0, 3, BURST_INCR, at + gap);
        break;
      case 1:
        follow = bench.rg_read(file, BC_RG_PENDING(word), 1, 3, BURST_INCR, at + gap);
        break;
      case 2:
        follow = bench.rg_read(file, BC_RG_TOP, 0, 2, BURST_INCR, at + gap);
        break;
      default:
        set = bench.doorbell(file, extra, at);
        follow = bench.rg_read(file, BC_RG_PENDING(next), 0, 3, BURST_INCR, at + gap);
        break;
    }
    bench.wait(claim);
    bench.wait(follow);
    if (set) bench.wait(set);
    ++landed[(long long)follow->addr_cycle - (long long)claim->addr_cycle];

    bench.check(claim->rdata[0] == claim_value(file, head),
                "file %u: CLAIM 0x%08llx, expected identity %u", file,
                (unsigned long long)claim->rdata[0], head);
    uint32_t best_next = 64 * next + lowest_bit(pattern);
    switch (kind) {
      case 0:
        bench.check(follow->rdata[0] == pattern,
                    "file %u gap %u: PENDING[%u] 0x%016llx behind the claim, expected 0x%016llx",
                    file, gap, next, (unsigned long long)follow->rdata[0],
                    (unsigned long long)pattern);
        break;
      case 1:
        bench.check(follow->rdata.size() == 2 && follow->rdata[0] == 0 &&
                        follow->rdata[1] == pattern,
                    "file %u gap %u: PENDING[%u..%u] 0x%016llx 0x%016llx behind the claim, "
                    "expected 0 and 0x%016llx",
                    file, gap, word, next, (unsigned long long)follow->rdata[0],
                    (unsigned long long)(follow->rdata.size() > 1 ? follow->rdata[1] : 0),
                    (unsigned long long)pattern);
        break;
      case 2:
        bench.check(follow->rdata[0] == claim_value(file, best_next),
                    "file %u gap %u: TOP 0x%08llx behind the claim, expected identity %u", file,
                    gap, (unsigned long long)follow->rdata[0], best_next);
        break;
      default: {
        // the doorbell's response did not precede the read, so either word is allowed
        bool before = follow->rdata[0] == (pattern | bit_of(extra));
        bench.check(follow->rdata[0] == pattern || before,
                    "file %u gap %u: PENDING[%u] 0x%016llx behind the claim and a set of %u, "
                    "expected 0x%016llx with or without that bit",
                    file, gap, next, (unsigned long long)follow->rdata[0], extra,
                    (unsigned long long)pattern);
        pattern |= bit_of(extra);
        best_next = 64 * next + lowest_bit(pattern);
        ++raced;
        break;
      }
    }

    // state at rest
    uint64_t settled = read_word(bench, file, BC_RG_PENDING(0), next);
    bench.check(settled == pattern, "file %u: PENDING[%u] 0x%016llx at rest, expected 0x%016llx",
                file, next, (unsigned long long)settled, (unsigned long long)pattern);
    uint32_t second = claim_now(bench, file);
    bench.check(second == claim_value(file, best_next),
                "file %u: second CLAIM 0x%08x, expected identity %u", file, second, best_next);

    bench.rg_write_now(file, BC_RG_PENDING(next), 0);
    bench.rg_write_now(file, BC_RG_PENDING(far_word), 0);
    uint32_t last = claim_now(bench, file);
    bench.check(last == 0, "file %u: CLAIM 0x%08x after clearing every word, expected 0", file,
                last);
    ++trials;
  }
  bench.drain();

  bench.note("%u claims that empty a word, each followed by PENDING, a PENDING burst or TOP on "
             "the rescanned word (%u with a racing doorbell), cycles from claim to read "
             "handshake {%s}, the last 16 with responses held off at random",
             trials, raced, histogram(landed).c_str());
}

namespace {

const uint32_t first_pending = 70;
const uint32_t enabled_only = 200;
const uint32_t second_pending = 330;

// identities 70 and 330 pending and enabled, 200 enabled only
void load_example(Bench &bench, unsigned file) {
  std::vector<uint64_t> enable(WORDS, 0);
  std::vector<uint64_t> pending(WORDS, 0);
  for (uint32_t identity : {first_pending, enabled_only, second_pending})
    enable[identity / 64] |= bit_of(identity);
  for (uint32_t identity : {first_pending, second_pending})
    pending[identity / 64] |= bit_of(identity);
  bench.rg_write(file, BC_RG_ENABLE(0), enable, 3);
  bench.rg_write(file, BC_RG_PENDING(0), pending, 3);
  bench.rg_write32(file, BC_RG_DELIVER, 1);
  bench.drain();
  uint32_t top = uint32_t(bench.rg_read_now(file, BC_RG_TOP));
  bench.check(top == claim_value(file, first_pending), "file %u: TOP 0x%08x before the writes",
              file, top);
}

void check_example_claim(Bench &bench, unsigned file, const TxnPtr &claim, const char *mode,
                         unsigned gap, unsigned claim_gap) {
  uint32_t result = uint32_t(claim->rdata[0]);
  bench.check(result == claim_value(file, second_pending),
              "%s gap %u claim gap %u file %u: CLAIM 0x%08x, expected identity %u%s", mode, gap,
              claim_gap, file, result, second_pending,
              BC_CLAIM_ID(result) == enabled_only ? " (the superseded rescan result)" : "");

  std::vector<uint64_t> words = read_array(bench, file, BC_RG_PENDING(0));
  for (unsigned word = 0; word < words.size(); ++word)
    bench.check(words[word] == 0, "%s gap %u file %u: PENDING[%u] 0x%016llx after the claim", mode,
                gap, file, word, (unsigned long long)words[word]);
  uint32_t again = claim_now(bench, file);
  bench.check(again == 0, "%s gap %u file %u: second CLAIM 0x%08x, expected 0", mode, gap, file,
              again);
  bench.check(wait_line(bench, file, false, 64), "%s gap %u file %u: line still asserted", mode,
              gap, file);
}

}  // namespace

BC_TEST(rescan_superseded, 600000) {
  start(bench, 100);
  tight(bench);
  unsigned trials = 0;
  std::map<long long, unsigned> spacing;

  // three writes on one channel
  for (unsigned gap = 0; gap <= 8; ++gap) {
    for (unsigned claim_gap = 0; claim_gap < 4; ++claim_gap) {
      bench.set_backpressure(claim_gap == 3 ? 50 : 100);
      unsigned file = file_in_bank((gap + claim_gap) % NUM_BANKS, 7 + claim_gap);
      load_example(bench, file);
      uint64_t at = bench.cycle + 2;
      TxnPtr first = bench.rg_write32(file, BC_RG_CLEAR_PEND, first_pending, at);
      TxnPtr middle = bench.rg_write32(file, BC_RG_SET_PEND, enabled_only, at + gap);
      TxnPtr last = bench.rg_write32(file, BC_RG_CLEAR_PEND, enabled_only, at + 2 * gap);
      bench.wait(last);
      TxnPtr claim = bench.rg_read(file, BC_RG_CLAIM, 0, 2, BURST_INCR, bench.cycle + claim_gap);
      bench.wait(claim);
      for (auto &write : {first, middle, last})
        bench.check(write->resp == RESP_OKAY, "register write answered %u", write->resp);
      ++spacing[(long long)last->addr_cycle - (long long)first->addr_cycle];
      check_example_claim(bench, file, claim, "register", gap, claim_gap);
      ++trials;
    }
  }

  // doorbell between the two clears
  for (unsigned gap = 0; gap <= 8; ++gap) {
    for (unsigned variant = 0; variant < 4; ++variant) {
      bench.set_backpressure(100);
      unsigned file = file_in_bank((gap + variant) % NUM_BANKS, 20 + variant);
      load_example(bench, file);
      bool doorbell_first = variant & 1;
      unsigned claim_gap = variant >> 1;
      uint64_t at = bench.cycle + 2;
      TxnPtr first =
          bench.rg_write32(file, BC_RG_CLEAR_PEND, first_pending, doorbell_first ? at + gap : at);
      TxnPtr middle = bench.doorbell(file, enabled_only, doorbell_first ? at : at + gap);

      // the clear of 200 must follow the doorbell's response to be ordered after it
      bench.wait(middle);
      TxnPtr last = bench.rg_write32(file, BC_RG_CLEAR_PEND, enabled_only, bench.cycle + gap);
      bench.wait(last);
      bench.wait(first);
      TxnPtr claim = bench.rg_read(file, BC_RG_CLAIM, 0, 2, BURST_INCR, bench.cycle + claim_gap);
      bench.wait(claim);
      for (auto &write : {first, middle, last})
        bench.check(write->resp == RESP_OKAY, "write answered %u", write->resp);
      ++spacing[(long long)last->addr_cycle - (long long)middle->resp_cycle];
      check_example_claim(bench, file, claim, "interleaved", gap, claim_gap);
      ++trials;
    }
  }
  bench.drain();

  bench.note("%u sequences of CLEAR_PEND %u, SET %u and CLEAR_PEND %u with gaps of 0 to 8 "
             "cycles, each followed by a CLAIM checked for %u, 9 of them with responses held "
             "off at random; write spacing {%s}",
             trials, first_pending, enabled_only, enabled_only, second_pending,
             histogram(spacing).c_str());
}

BC_TEST(claim_file_number, 400000) {
  start(bench, 100);
  tight(bench);
  // the first slots and both sides of each quarter of the slots built
  const unsigned quarter = NUM_FILES / 4;
  std::vector<unsigned> slots = {0, 1, 2, 3};
  for (unsigned edge : {quarter, 2 * quarter, 3 * quarter}) {
    slots.push_back(edge - 1);
    slots.push_back(edge);
  }
  slots.push_back(NUM_FILES - 2);
  slots.push_back(NUM_FILES - 1);
  for (int n = 0; n < 8; ++n) slots.push_back(unsigned(bench.rng() % NUM_FILES));
  const uint32_t identities[] = {1, 63, 64, 511, 512, 1022, 1023};
  unsigned completes = 0;

  for (unsigned index = 0; index < slots.size(); ++index) {
    unsigned slot = slots[index];
    bench.set_backpressure(index < 12 ? 100 : 50);
    enable_slots(bench, {slot});
    uint32_t best = identities[index % 7];
    uint32_t worse = best == 1023 ? 0 : best + 1 + bench.rng() % (1023 - best);
    bench.wait(bench.doorbell(slot, best));
    if (worse) bench.wait(bench.doorbell(slot, worse));

    // after reset every file sits in the slot of its own number
    uint32_t claim = claim_now(bench, slot);
    uint32_t expected = (slot << 16) | best;
    bench.check(claim == expected, "slot %u: CLAIM 0x%08x, expected 0x%08x", slot, claim,
                expected);
    bench.check(BC_CLAIM_FILE(claim) == slot && (claim & 0xFE00FC00u) == 0,
                "slot %u: CLAIM 0x%08x has file %u in bits 24:16 or stray bits", slot, claim,
                (claim >> 16) & 0x1FF);

    TxnPtr complete = bench.rg_write32(slot, BC_RG_COMPLETE, claim);
    bench.wait(complete);
    bench.check(complete->resp == RESP_OKAY, "slot %u: COMPLETE 0x%08x answered %u", slot, claim,
                complete->resp);
    ++completes;

    // completion has no effect yet
    uint32_t top = uint32_t(bench.rg_read_now(slot, BC_RG_TOP));
    uint32_t next = worse ? claim_value(slot, worse) : 0;
    bench.check(top == next, "slot %u: TOP 0x%08x after COMPLETE, expected 0x%08x", slot, top,
                next);
    if (worse) {
      uint32_t second = claim_now(bench, slot);
      bench.check(second == next, "slot %u: second CLAIM 0x%08x, expected 0x%08x", slot, second,
                  next);
      unsigned other = (slot + 1) % NUM_FILES;
      complete = bench.rg_write32(other, BC_RG_COMPLETE, second);
      bench.wait(complete);
      bench.check(complete->resp == RESP_OKAY,
                  "slot %u: COMPLETE 0x%08x of file %u answered %u", other, second, slot,
                  complete->resp);
      ++completes;
    }
    uint32_t empty = claim_now(bench, slot);
    bench.check(empty == 0, "slot %u: CLAIM 0x%08x with nothing pending", slot, empty);
  }
  bench.drain();

  uint32_t errors = bench.apb_read(BC_CFG_REG_ERR_COUNT);
  bench.check(errors == 0, "REG_ERR_COUNT %u after OKAY completions", errors);
  bench.note("%zu slots claimed with the file number in bits 24:16 (8 with responses held off), "
             "%u COMPLETE writes answered OKAY with no effect, REG_ERR_COUNT %u",
             slots.size(), completes, errors);
}

}  // namespace bc
