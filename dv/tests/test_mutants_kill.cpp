#include "common.h"

namespace bc {

namespace {

// Arms INJECT for the bank of the file and lets one SET_EN of a fresh
// identity make the write, then writes five other rows of the bank so that
// the next access reads the row from the SRAM.
class Injector {
 public:
  explicit Injector(Bench &bench) : bench_(bench) {}

  bool corrupt(unsigned file, unsigned word, unsigned first, unsigned second, bool two) {
    unsigned bank = bank_of(file);
    uint32_t value = first | (second << 8) | (bank << 16) | (two ? 1u << 24 : 0) | (1u << 31);
    bench_.apb_write(BC_CFG_INJECT, value);
    bench_.rg_write_now(file, BC_RG_SET_EN, fresh_identity(file, word));
    for (int polls = 0; polls < 50; ++polls)
      if (!(bench_.apb_read(BC_CFG_INJECT) >> 31)) return true;
    bench_.check(false, "INJECT still armed after a write to bank %u", bank);
    return false;
  }

  void evict(unsigned file) {
    unsigned bank = bank_of(file);
    unsigned written = 0;
    for (unsigned other = 0; other < NUM_FILES && written < 5; ++other) {
      if (other == file || bank_of(other) != bank) continue;
      bench_.rg_write_now(other, BC_RG_SET_EN, fresh_identity(other, 0));
      ++written;
    }
  }

 private:
  // every SET_EN enables an identity not enabled before, so it changes the row
  uint32_t fresh_identity(unsigned file, unsigned word) {
    unsigned &used = used_[file * WORDS + word];
    ++used;
    return 64 * word + used;
  }

  Bench &bench_;
  std::vector<unsigned> used_ = std::vector<unsigned>(NUM_FILES * WORDS, 0);
};

}  // namespace

// a double-bit error before and after ERR_CTRL.UE_IRQ is set
BC_TEST(err_irq_enable, 300000) {
  start(bench, 100);
  tight(bench);
  Injector inject(bench);
  bench.apb_read(BC_CFG_ERR_CTRL);

  const unsigned file = unsigned(bench.rng() % NUM_FILES);
  unsigned found = 0;
  for (unsigned word : {2u, 9u}) {
    if (word == 9) bench.apb_write(BC_CFG_ERR_CTRL, 1);
    unsigned first = unsigned(bench.rng() % 64);
    unsigned second = (first + 1 + unsigned(bench.rng() % 63)) % 64;
    if (!inject.corrupt(file, word, first, second, true)) continue;
    inject.evict(file);
    bench.rg_read_now(file, BC_RG_PENDING(word));
    bench.drain();
    bench.step(8);
    bench.apb_read(BC_CFG_ERR_CTRL);
    uint32_t status = bench.apb_read(BC_CFG_ERR_STATUS);
    bench.apb_read(BC_CFG_ERR_LOC);
    bench.apb_read(BC_CFG_ERR_UE_COUNT);
    if (status & 2) ++found;
    bench.apb_write(BC_CFG_ERR_STATUS, 3);
    bench.step(8);
  }
  bench.apb_write(BC_CFG_ERR_CTRL, 0);
  bench.apb_read(BC_CFG_ERR_CTRL);
  bench.check(found == 2, "%u of 2 double-bit errors reported", found);
  bench.note("o_err_irq followed ERR_CTRL.UE_IRQ over %u double-bit errors", found);
}

// BANK_IDLE takes its own writes and no others
BC_TEST(bank_idle_writes, 300000) {
  start(bench, 100);
  tight(bench);
  const unsigned file = 77;
  enable_slots(bench, {file});
  bench.apb_read(BC_CFG_BANK_IDLE);

  unsigned rounds = 0;
  for (uint32_t idle : {5u, 0u, 200u, 1u, 32u, 0x1FFu}) {
    bench.apb_write(BC_CFG_BANK_IDLE, idle);
    bench.apb_read(BC_CFG_BANK_IDLE);
    bench.apb_write(BC_CFG_ERR_CTRL, 1);
    bench.apb_write(BC_CFG_ERR_STATUS, 3);
    bench.apb_write(BC_CFG_DB_DROP_COUNT, 0x55);
    bench.apb_write(BC_CFG_INJECT, 0x00070000u | (idle & 0xFF));
    bench.apb_write(BC_CFG_INJECT, 0);
    bench.apb_write(BC_CFG_ERR_CTRL, 0);
    bench.apb_read(BC_CFG_BANK_IDLE);

    bench.wait(bench.doorbell(file, 1 + idle % 1000));
    bench.step(24 + (idle & 0xFF));
    bench.apb_read(BC_CFG_BANK_STATUS);
    claim_now(bench, file);
    bench.drain();
    ++rounds;
  }
  bench.note("%u BANK_IDLE values, each followed by writes to other registers", rounds);
}

// single-bit errors in the enable word, then in the pending word, of random rows
BC_TEST(err_loc_word, 600000) {
  start(bench, 100);
  tight(bench);
  Injector inject(bench);

  unsigned found = 0;
  unsigned cases = 0;
  for (int round = 0; round < 8; ++round) {
    const bool enable_word = round % 2 == 0;
    const unsigned file = unsigned(bench.rng() % NUM_FILES);
    const unsigned word = unsigned(bench.rng() % WORDS);
    const unsigned bit = (enable_word ? 72 : 0) + unsigned(bench.rng() % 72);
    if (!inject.corrupt(file, word, bit, bit, false)) continue;
    inject.evict(file);
    bench.rg_read_now(file, (enable_word ? 0x180 : 0x100) + 8 * word);
    bench.drain();
    bench.step(8);
    uint32_t status = bench.apb_read(BC_CFG_ERR_STATUS);
    bench.apb_read(BC_CFG_ERR_LOC);
    bench.apb_read(BC_CFG_ERR_CE_COUNT);
    if (status & 1) ++found;
    ++cases;
    bench.apb_write(BC_CFG_ERR_STATUS, 3);
    bench.apb_write(BC_CFG_ERR_CE_COUNT, 0);
    bench.step(8);
    bench.apb_read(BC_CFG_ERR_LOC);
  }
  bench.check(cases == 8 && found == cases, "%u of %u corrected errors reported", found, cases);
  bench.note("%u corrected errors located, half of them in an enable word", found);
}

// two claims to one file in consecutive cycles, each emptying the best word,
// from a running and from a stopped bank
BC_TEST(claim_pair_latency, 1000000) {
  start(bench, 100);
  tight(bench);
  unsigned worst = 0;
  unsigned pairs = 0;
  unsigned stopped = 0;

  for (int round = 0; round < 96; ++round) {
    const unsigned file = unsigned(bench.rng() % NUM_FILES);
    const bool sleep = round % 2 == 0;
    const bool same_word = round % 3 == 0;
    enable_slots(bench, {file});

    unsigned word = unsigned(bench.rng() % (WORDS - 3));
    std::vector<uint32_t> identities;
    for (int n = 0; n < 3; ++n) {
      unsigned at = same_word && n == 1 ? word : word + unsigned(n);
      identities.push_back(64 * at + 1 + unsigned(bench.rng() % 63));
    }
    for (uint32_t identity : identities) bench.doorbell(file, identity);
    bench.drain();
    bench.step(sleep ? 120 : 20);
    if (sleep && (bench.apb_read(BC_CFG_BANK_STATUS) >> bank_of(file) & 1)) ++stopped;

    uint64_t at = bench.cycle + 2;
    TxnPtr first = bench.rg_read(file, BC_RG_CLAIM, 0, 2, BURST_INCR, at);
    TxnPtr second = bench.rg_read(file, BC_RG_CLAIM, 0, 2, BURST_INCR, at + 1);
    bench.wait(first);
    bench.wait(second);
    if (second->addr_cycle == first->addr_cycle + 1) {
      ++pairs;
      worst = std::max({worst, unsigned(first->first_resp_cycle - first->addr_cycle),
                        unsigned(second->first_resp_cycle - second->addr_cycle)});
    }
    for (int n = 0; n < 3; ++n) bench.rg_read(file, BC_RG_CLAIM);
    bench.drain();
  }
  bench.note("%u claim pairs in consecutive cycles, %u of them from a stopped bank", pairs,
             stopped);
  bench.check(pairs >= 48 && stopped >= 24, "%u pairs, %u from a stopped bank", pairs, stopped);
  bench.measure("worst claim-to-response cycles of a pair", worst, 10, true);
}

}  // namespace bc
