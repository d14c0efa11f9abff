#include <algorithm>
#include <string>

#include "common.h"
#include "power_agent.h"
#include "wired_common.h"

namespace bc {

namespace {

uint32_t moderation_word(unsigned urgency, unsigned count, unsigned timer) {
  return urgency | (count << 12) | (timer << 16);
}

uint32_t inject_word(unsigned bank, unsigned bit) { return bit | (bank << 16) | (1u << 31); }

uint32_t err_loc_word(unsigned bank, unsigned row, bool enable_word, bool double_bit) {
  return row | (bank << 10) | (enable_word ? 1u << 13 : 0) | (double_bit ? 1u << 14 : 0) |
         (1u << 31);
}

// first cycle at which a line is high, recorded from construction on
struct LineWatch {
  LineWatch(Bench &bench, unsigned slot) : bench_(bench) {
    bench.monitors.push_back([this, slot](uint64_t cycle) {
      if (!first_high && bench_.irq(slot)) first_high = cycle;
    });
  }
  ~LineWatch() { bench_.monitors.clear(); }
  uint64_t first_high = 0;

 private:
  Bench &bench_;
};

uint64_t accepted_at(const TxnPtr &txn) { return std::max(txn->addr_cycle, txn->last_data_cycle); }

// SRAM row reads and writes counted step by step against the forwarding rule
class AccessSteps {
 public:
  AccessSteps(Bench &bench, unsigned settle) : bench_(bench), settle_(settle) {}

  void begin() {
    bench_.step(settle_);
    bench_.apb_write(BC_CFG_SRAM_READS, 0);
    bench_.apb_write(BC_CFG_SRAM_WRITES, 0);
    reads_ = writes_ = 0;
  }

  void expect(const std::string &what, unsigned reads, unsigned writes) {
    bench_.step(settle_);
    const uint32_t seen_reads = bench_.apb_read(BC_CFG_SRAM_READS);
    const uint32_t seen_writes = bench_.apb_read(BC_CFG_SRAM_WRITES);
    bench_.check(seen_reads - reads_ == reads && seen_writes - writes_ == writes,
                 "%s: %u SRAM reads and %u writes, expected %u and %u", what.c_str(),
                 seen_reads - reads_, seen_writes - writes_, reads, writes);
    reads_ = seen_reads;
    writes_ = seen_writes;
    ++steps;
  }

  void skip() {
    bench_.step(settle_);
    reads_ = bench_.apb_read(BC_CFG_SRAM_READS);
    writes_ = bench_.apb_read(BC_CFG_SRAM_WRITES);
  }

  unsigned steps = 0;

 private:
  Bench &bench_;
  unsigned settle_;
  uint32_t reads_ = 0;
  uint32_t writes_ = 0;
};

void access_round(Bench &bench, unsigned settle) {
  const unsigned bank = 1 % NUM_BANKS;
  const unsigned file = files_in_bank(bank, 0);
  const unsigned other = files_in_bank(bank, 1);
  const auto row = [&](unsigned f, unsigned word) { return built_size().row_of(f, word); };
  AccessSteps steps(bench, settle);

  // enables stay 0, so no file has a best identity and nothing rescans
  for (unsigned word = 0; word < 5; ++word) bench.wait(bench.doorbell(other, 64 * word + 1));
  bench.apb_write(BC_CFG_ERR_STATUS, 3);
  bench.apb_write(BC_CFG_ERR_CE_COUNT, 0);
  steps.begin();

  bench.wait(bench.doorbell(file, 3));
  steps.expect("doorbell to a new row", 1, 1);
  bench.wait(bench.doorbell(file, 3));
  steps.expect("doorbell of a pending identity in the window", 0, 0);
  bench.rg_write_now(file, BC_RG_SET_PEND, 4);
  steps.expect("SET_PEND in the window", 0, 1);
  bench.rg_write_now(file, BC_RG_CLEAR_PEND, 9);
  steps.expect("CLEAR_PEND of a clear identity in the window", 0, 0);
  for (unsigned word = 1; word <= 4; ++word) bench.wait(bench.doorbell(file, 64 * word + 3));
  steps.expect("doorbells to four new rows", 4, 4);
  bench.check(bench.rg_read_now(file, BC_RG_PENDING(0)) == 0x18,
              "PENDING[0] of file %u does not hold identities 3 and 4", file);
  steps.expect("PENDING read of a row pushed out of the window", 1, 0);

  // operations that leave their row as it is
  bench.rg_write_now(file, BC_RG_RESTORE(6), 0);
  bench.check(bench.rg_read_now(file, BC_RG_TAKE(7)) == 0, "TAKE[7] of file %u not empty", file);
  bench.rg_write_now(file, BC_RG_CLEAR_EN, 64 * 8 + 5);
  bench.rg_read_now(file, BC_RG_ENABLE(9));
  steps.expect("RESTORE of 0, TAKE of an empty word, CLEAR_EN and ENABLE read", 4, 0);

  // a corrected error is written back and found once
  bench.apb_write(BC_CFG_INJECT, inject_word(bank, 20));
  bench.wait(bench.doorbell(file, 64 * 10 + 1));
  bench.step(30);
  bench.check((bench.apb_read(BC_CFG_INJECT) >> 31) == 0,
              "INJECT still armed after a write to bank %u", bank);
  steps.expect("doorbell that takes the injection", 1, 1);
  for (unsigned word = 11; word <= 14; ++word) bench.wait(bench.doorbell(file, 64 * word + 3));
  steps.expect("doorbells to four more new rows", 4, 4);
  bench.wait(bench.doorbell(file, 64 * 10 + 1));
  steps.expect("doorbell that finds the single-bit error", 1, 1);
  bench.check(bench.apb_read(BC_CFG_ERR_CE_COUNT) == 1,
              "ERR_CE_COUNT is not 1 after the first read");
  const uint32_t loc = bench.apb_read(BC_CFG_ERR_LOC);
  bench.check(loc == err_loc_word(bank, row(file, 10), false, false),
              "ERR_LOC 0x%08x, expected 0x%08x", loc, err_loc_word(bank, row(file, 10), false, false));
  for (unsigned word = 5; word <= 8; ++word) bench.wait(bench.doorbell(other, 64 * word + 1));
  steps.expect("doorbells to four rows of another file", 4, 4);
  bench.check(bench.rg_read_now(file, BC_RG_PENDING(10)) == 2,
              "PENDING[10] of file %u does not hold identity 641 alone", file);
  steps.expect("PENDING read of the repaired row", 1, 0);
  bench.check(bench.apb_read(BC_CFG_ERR_CE_COUNT) == 1, "repaired error counted again");

  // claims read their own row, and a rescan reads the next word only when the claim empties one
  const unsigned third = files_in_bank(bank, 2);
  enable_slots(bench, {third});
  for (unsigned identity : {64 * 2 + 3, 64 * 2 + 9, 64 * 5 + 1})
    bench.rg_write_now(third, BC_RG_SET_PEND, identity);
  for (unsigned word = 9; word <= 13; ++word) bench.wait(bench.doorbell(other, 64 * word + 1));
  steps.skip();
  bench.check(claim_now(bench, third) == claim_value(third, 131), "first claim of file %u", third);
  steps.expect("claim that leaves its word", 1, 1);
  bench.check(claim_now(bench, third) == claim_value(third, 137), "second claim of file %u", third);
  steps.expect("claim in the window that empties its word, and its rescan", 1, 1);
  for (unsigned word = 11; word >= 8; --word) bench.wait(bench.doorbell(third, 64 * word + 7));
  steps.expect("doorbells behind the best of the claimed file", 4, 4);
  bench.check(claim_now(bench, third) == claim_value(third, 321), "third claim of file %u", third);
  steps.expect("claim that empties a new row, and a rescan of a row still in the window", 1, 1);
  bench.note("%u steps of SRAM accesses on bank %u with %u idle cycles between", steps.steps, bank,
             settle);
}

}  // namespace

// SRAM reads and writes of single operations, with the bank running and with its clock
// stopped between them
BC_TEST(sram_counts, 400000) {
  start(bench, 100);
  tight(bench);
  bench.apb_write(BC_CFG_BANK_IDLE, 255);
  access_round(bench, 24);

  // the rule names no exception for a stopped bank
  bench.reset(4);
  bench.wait_init();
  bench.apb_write(BC_CFG_BANK_IDLE, 1);
  access_round(bench, 48);
  bench.check(bench.apb_read(BC_CFG_BANK_STATUS) != 0, "no bank stopped with BANK_IDLE 1");
}

// settings written while the banks initialize
BC_TEST(init_settings, 300000) {
  bench.reset(4);
  bench.apb.gap_pct = 0;
  const unsigned host = 0;
  const unsigned first = 1, second = 2;
  const unsigned target = second;
  const unsigned bank = bank_of(target);

  bench.check((bench.apb_read(BC_CFG_STATUS) & BC_STATUS_INIT_DONE) == 0,
              "STATUS.INIT_DONE set right after reset");
  bench.apb_write(BC_CFG_MOD_PRESCALE, 7);
  bench.apb_write(uint16_t(BC_CFG_MODERATION(host)), moderation_word(0, 2, 0));
  bench.apb_write(BC_CFG_INJECT, inject_word(bank, 33));
  bench.apb_write(BC_CFG_ERR_CTRL, 1);
  ApbPtr swap = bench.apb_post(true, BC_CFG_SWAP, first | (second << 16));
  bench.wait(swap);
  bench.check(!swap->slverr, "SWAP of slots %u and %u refused during initialization", first, second);

  uint64_t last_busy = 0;
  for (unsigned polls = 0; polls < 60; ++polls) {
    const uint32_t status = bench.apb_read(BC_CFG_STATUS);
    if (!(status & BC_STATUS_SWAP_BUSY)) break;
    last_busy = bench.cycle;
  }
  bench.check(last_busy == 0 || last_busy <= swap->done_cycle + 64,
              "swap during initialization busy until cycle %llu, transfer at %llu",
              (unsigned long long)last_busy, (unsigned long long)swap->done_cycle);
  bench.check(bench.apb_read(uint16_t(BC_CFG_SLOT_FILE(first))) == second &&
                  bench.apb_read(uint16_t(BC_CFG_SLOT_FILE(second))) == first,
              "SLOT_FILE does not show the swap made during initialization");
  const uint32_t still_armed = bench.apb_read(BC_CFG_INJECT);
  bench.wait_init();
  tight(bench);
  const uint32_t after_init = bench.apb_read(BC_CFG_INJECT);
  bench.check(still_armed == inject_word(bank, 33) && after_init == inject_word(bank, 33),
              "INJECT read 0x%08x during and 0x%08x after initialization, armed 0x%08x",
              still_armed, after_init, inject_word(bank, 33));
  bench.check(bench.apb_read(BC_CFG_MOD_PRESCALE) == 7, "MOD_PRESCALE lost over initialization");

  // the first write of the bank takes the flip, and a read out of the SRAM finds it
  bench.wait(bench.doorbell(target, 64 * 3 + 5));
  bench.step(30);
  bench.check((bench.apb_read(BC_CFG_INJECT) >> 31) == 0,
              "INJECT still armed after the first write");
  for (unsigned word = 5; word <= 9; ++word) bench.wait(bench.doorbell(target, 64 * word + 2));
  bench.check(bench.rg_read_now(first, BC_RG_PENDING(3)) == (1ull << 5),
              "PENDING[3] through slot %u does not hold identity 197 alone", first);
  bench.check(bench.apb_read(BC_CFG_ERR_CE_COUNT) == 1, "ERR_CE_COUNT is not 1");
  const uint32_t loc = bench.apb_read(BC_CFG_ERR_LOC);
  const uint32_t row = built_size().row_of(target, 3);
  bench.check(loc == err_loc_word(bank, row, false, false), "ERR_LOC 0x%08x, expected 0x%08x", loc,
              err_loc_word(bank, row, false, false));
  bench.check(!bench.top->o_err_irq, "o_err_irq asserted for a single-bit error");

  // claims through the swapped slot name the moved file
  enable_slots(bench, {first});
  std::vector<unsigned> identities = {64 * 3 + 5};
  for (unsigned word = 5; word <= 9; ++word) identities.push_back(64 * word + 2);
  for (unsigned identity : identities) {
    const uint32_t seen = claim_now(bench, first);
    bench.check(seen == claim_value(target, identity), "CLAIM of slot %u returned 0x%08x, expected 0x%08x",
                first, seen, claim_value(target, identity));
  }

  // the moderation written during initialization holds the file until its second set
  enable_all(bench, host);
  bench.drain();
  {
    LineWatch watch(bench, host);
    bench.wait(bench.doorbell(host, 7));
    bench.step(150);
    bench.check(watch.first_high == 0, "file %u released at cycle %llu after one set of COUNT 2",
                host, (unsigned long long)watch.first_high);
    TxnPtr last = bench.doorbell(host, 8);
    bench.wait(last);
    bench.step(40 + NUM_FILES / NUM_BANKS);
    const uint64_t bound = accepted_at(last) + 15 + NUM_FILES / NUM_BANKS;
    bench.check(watch.first_high != 0 && watch.first_high <= bound,
                "file %u line high at cycle %llu, second set accepted at %llu", host,
                (unsigned long long)watch.first_high, (unsigned long long)accepted_at(last));
  }
  for (unsigned identity : {7u, 8u}) {
    const uint32_t seen = claim_now(bench, host);
    bench.check(seen == claim_value(host, identity), "CLAIM of slot %u returned 0x%08x", host, seen);
  }
  bench.note("MOD_PRESCALE, MODERATION, INJECT, ERR_CTRL and SWAP written during initialization");
}

// sets that leave the row as it is still count toward COUNT, and dropped or ignored
// identities do not
BC_TEST(mod_set_kinds, 800000) {
  start(bench, 100);
  tight(bench);
  const unsigned slot = fold(40);
  const uint16_t moderation = uint16_t(BC_CFG_MODERATION(slot));
  const unsigned bound = 15 + NUM_FILES / NUM_BANKS;
  struct Kind {
    const char *name;
    bool counts;
  };
  const Kind kinds[] = {
      {"RESTORE of 0", true},
      {"doorbell of the pending best", true},
      {"SET_PEND of the pending best", true},
      {"RESTORE of the pending best", true},
      {"RESTORE of bit 0 of word 0", true},
      {"doorbell of a masked identity", true},
      {"doorbell above the threshold", true},
      {"three-beat RESTORE of 0 with COUNT 4", true},
      {"doorbell of identity 0", false},
      {"doorbell of identity NUM_IDS", false},
      {"SET_PEND of identity 0", false},
  };
  unsigned released = 0, held = 0;

  for (unsigned kind = 0; kind < sizeof(kinds) / sizeof(kinds[0]); ++kind) {
    enable_all(bench, slot);
    bench.rg_write_now(slot, BC_RG_CLEAR_EN, 900);
    bench.rg_write_now(slot, BC_RG_THRESHOLD, kind == 6 ? 500 : 0);
    bench.apb_write(moderation, moderation_word(0, kind == 7 ? 4 : 2, 0));
    bench.drain();
    bench.step(20);

    LineWatch watch(bench, slot);
    bench.wait(bench.doorbell(slot, 100));
    bench.step(100);
    bench.check(watch.first_high == 0, "%s: line high after the opening set", kinds[kind].name);

    TxnPtr set;
    switch (kind) {
      case 0:
        set = bench.rg_write(slot, BC_RG_RESTORE(5), {0}, 3);
        break;
      case 1: set = bench.doorbell(slot, 100); break;
      case 2:
        set = bench.rg_write32(slot, BC_RG_SET_PEND, 100);
        break;
      case 3:
        set = bench.rg_write(slot, BC_RG_RESTORE(1), {1ull << 36}, 3);
        break;
      case 4:
        set = bench.rg_write(slot, BC_RG_RESTORE(0), {1}, 3);
        break;
      case 5: set = bench.doorbell(slot, 900); break;
      case 6: set = bench.doorbell(slot, 700); break;
      case 7:
        set = bench.rg_write(slot, BC_RG_RESTORE(2), {0, 0, 0}, 3);
        break;
      case 8: set = bench.doorbell(slot, 0); break;
      case 9: set = bench.doorbell(slot, NUM_IDS); break;
      default:
        set = bench.rg_write32(slot, BC_RG_SET_PEND, 0);
        break;
    }
    bench.wait(set);
    bench.check(set->resp == RESP_OKAY, "%s answered %u", kinds[kind].name, set->resp);
    bench.step(kinds[kind].counts ? bound + 10 : 200);
    if (kinds[kind].counts) {
      bench.check(watch.first_high != 0 && watch.first_high <= accepted_at(set) + bound,
                  "%s: line high at cycle %llu, set accepted at %llu", kinds[kind].name,
                  (unsigned long long)watch.first_high, (unsigned long long)accepted_at(set));
      ++released;
    } else {
      bench.check(watch.first_high == 0, "%s counted, line high at cycle %llu", kinds[kind].name,
                  (unsigned long long)watch.first_high);
      ++held;
    }

    const uint32_t seen = claim_now(bench, slot);
    bench.check(seen == claim_value(slot, 100), "%s: CLAIM returned 0x%08x", kinds[kind].name,
                seen);
    bench.rg_write(slot, BC_RG_PENDING(0), std::vector<uint64_t>(WORDS, 0), 3);
    bench.apb_write(moderation, 0);
    bench.drain();
    bench.step(40);
  }
  bench.note("%u sets that change no row released the file, %u dropped or ignored held it",
             released, held);
}

// URGENCY at and next to the best identity
BC_TEST(mod_urgency_edges, 400000) {
  start(bench, 100);
  tight(bench);
  const unsigned slot = fold(42);
  const uint16_t moderation = uint16_t(BC_CFG_MODERATION(slot));
  struct Case {
    unsigned best;
    unsigned urgency;
    bool high;
  };
  const Case cases[] = {{200, 200, false}, {200, 201, true},         {1, 1, false},
                        {1, 2, true},      {NUM_IDS - 2, NUM_IDS - 1, true},
                        {NUM_IDS - 1, NUM_IDS - 1, false}, {5, 0, false}};
  unsigned rounds = 0;
  enable_all(bench, slot);

  for (const Case &round : cases) {
    bench.apb_write(moderation, moderation_word(round.urgency, 15, 0));
    bench.drain();
    LineWatch watch(bench, slot);
    TxnPtr set = bench.doorbell(slot, round.best);
    bench.wait(set);
    bench.step(120);
    if (round.high)
      bench.check(watch.first_high != 0 && watch.first_high <= accepted_at(set) + 16,
                  "URGENCY %u, best %u: line high at cycle %llu, set accepted at %llu",
                  round.urgency, round.best, (unsigned long long)watch.first_high,
                  (unsigned long long)accepted_at(set));
    else
      bench.check(watch.first_high == 0, "URGENCY %u, best %u: line high at cycle %llu",
                  round.urgency, round.best, (unsigned long long)watch.first_high);
    const uint32_t seen = claim_now(bench, slot);
    bench.check(seen == claim_value(slot, round.best), "CLAIM returned 0x%08x, expected 0x%08x",
                seen, claim_value(slot, round.best));
    bench.apb_write(moderation, 0);
    bench.step(30);
    ++rounds;
  }
  bench.note("%u URGENCY marks at and next to a held file's best identity", rounds);
}

// error transactions held by their responses count against the outstanding limits
BC_TEST(outstanding_errors, 200000) {
  start(bench, 100);
  tight(bench);
  const uint32_t beyond = NUM_FILES * BC_PAGE_BYTES;
  bench.apb_write(BC_CFG_DB_ERR_COUNT, 0);
  bench.apb_write(BC_CFG_REG_ERR_COUNT, 0);

  bench.db.knobs.bready_pct = 0;
  unsigned db_errors = 0;
  for (unsigned n = 0; n < 40; ++n) {
    const unsigned file = unsigned(bench.rng() % NUM_FILES);
    switch (n % 4) {
      case 0:
        bench.db_write(file * BC_PAGE_BYTES + 4, {5}, {0xF0}, 0, 2, BURST_INCR);
        break;
      case 1:
        bench.db_write(beyond + file * BC_PAGE_BYTES, {5}, {0x0F}, 0, 2, BURST_INCR);
        break;
      case 2:
        bench.db_write(file * BC_PAGE_BYTES, {5}, {0x03}, 0, 2, BURST_INCR);
        break;
      default:
        bench.db_write(file * BC_PAGE_BYTES, {5, 6}, {0x0F, 0x0F}, 1, 2, BURST_INCR);
        break;
    }
    ++db_errors;
  }
  bench.step(400);
  bench.check(bench.db.writes_unanswered() == 32,
              "%zu erroneous doorbell writes accepted with no response taken, expected 32",
              bench.db.writes_unanswered());
  bench.db.knobs.bready_pct = 100;
  bench.drain();

  bench.rg.knobs.bready_pct = 0;
  bench.rg.knobs.rready_pct = 0;
  unsigned rg_errors = 0;
  for (unsigned n = 0; n < 12; ++n) {
    const unsigned slot = unsigned(bench.rng() % NUM_FILES);
    bench.rg_read(slot, n % 2 ? 0x048 : BC_RG_SET_PEND);
    bench.rg_write32(slot, n % 2 ? 0x048 : BC_RG_TOP, 1);
    rg_errors += 2;
  }
  bench.step(300);
  bench.note("register port holds %zu erroneous writes and %zu erroneous reads",
             bench.rg.writes_unanswered(), bench.rg.reads_unanswered());
  bench.check(bench.rg.writes_unanswered() == 8 && bench.rg.reads_unanswered() == 8,
              "register port accepted %zu writes and %zu reads with errors, expected 8 each",
              bench.rg.writes_unanswered(), bench.rg.reads_unanswered());
  bench.set_backpressure(100);
  bench.drain();
  bench.step(10);

  const uint32_t db_count = bench.apb_read(BC_CFG_DB_ERR_COUNT);
  const uint32_t rg_count = bench.apb_read(BC_CFG_REG_ERR_COUNT);
  bench.check(db_count == db_errors && rg_count == rg_errors,
              "DB_ERR_COUNT %u and REG_ERR_COUNT %u, expected %u and %u", db_count, rg_count,
              db_errors, rg_errors);
  bench.note("%u doorbell and %u register port errors held by their responses", db_errors,
             rg_errors);
}

// operations that empty the word of a released or urgent best while a deliverable identity
// is left in a later word, so the file stays deliverable through the rescan
BC_TEST(mod_released_rescans, 800000) {
  start(bench, 100);
  tight(bench);
  const unsigned slot = fold(37);
  const uint16_t moderation = uint16_t(BC_CFG_MODERATION(slot));
  const char *names[] = {"CLAIM", "CLEAR_PEND", "CLEAR_EN", "PENDING write", "ENABLE write",
                         "TAKE"};
  struct Hold {
    const char *name;
    uint32_t setting;
  };
  const Hold holds[] = {{"released by COUNT 2", moderation_word(0, 2, 0)},
                        {"released by TIMER 2", moderation_word(0, 0, 2)},
                        {"held with urgent identities", moderation_word(500, 15, 0)},
                        {"unmoderated", 0}};
  unsigned rounds = 0, dropped = 0;

  for (const Hold &hold : holds) {
    for (unsigned kind = 0; kind < 6; ++kind) {
      enable_slots(bench, {slot});
      bench.apb_write(moderation, hold.setting);
      bench.drain();
      bench.wait(bench.doorbell(slot, 100));
      bench.wait(bench.doorbell(slot, 300));
      bench.check(wait_line(bench, slot, true, 200), "%s, %s: line never rose", hold.name,
                  names[kind]);
      bench.step(100);

      TxnPtr op;
      switch (kind) {
        case 0:
          op = bench.rg_read(slot, BC_RG_CLAIM);
          break;
        case 1:
          op = bench.rg_write32(slot, BC_RG_CLEAR_PEND, 100);
          break;
        case 2:
          op = bench.rg_write32(slot, BC_RG_CLEAR_EN, 100);
          break;
        case 3:
          op = bench.rg_write(slot, BC_RG_PENDING(1), {0}, 3);
          break;
        case 4:
          op = bench.rg_write(slot, BC_RG_ENABLE(1), {0}, 3);
          break;
        default:
          op = bench.rg_read(slot, BC_RG_TAKE(1), 0, 3);
          break;
      }
      uint64_t first_low = 0, low_cycles = 0;
      for (unsigned n = 0; n < 200; ++n) {
        bench.step();
        if (!bench.irq(slot)) {
          if (!first_low) first_low = bench.cycle;
          ++low_cycles;
        }
      }
      bench.check(op->done && op->resp == RESP_OKAY, "%s, %s: no OKAY response", hold.name,
                  names[kind]);
      if (kind == 0)
        bench.check(uint32_t(op->rdata.at(0)) == claim_value(slot, 100), "%s: CLAIM returned 0x%08x",
                    hold.name, uint32_t(op->rdata.at(0)));
      if (kind == 5)
        bench.check(op->rdata.at(0) == (1ull << 36), "%s: TAKE[1] returned 0x%016llx", hold.name,
                    (unsigned long long)op->rdata.at(0));
      bench.check(first_low == 0, "%s, %s of identity 100 at cycle %llu with 300 left: line low "
                  "from cycle %llu for %llu of 200 cycles", hold.name, names[kind],
                  (unsigned long long)op->addr_cycle, (unsigned long long)first_low,
                  (unsigned long long)low_cycles);
      dropped += first_low != 0;

      const uint32_t seen = claim_now(bench, slot);
      bench.check(seen == claim_value(slot, 300), "%s, %s: CLAIM returned 0x%08x", hold.name,
                  names[kind], seen);
      bench.rg_write(slot, BC_RG_PENDING(0), std::vector<uint64_t>(WORDS, 0), 3);
      bench.apb_write(moderation, 0);
      bench.drain();
      bench.step(40);
      ++rounds;
    }
  }
  bench.note("%u rescans of a deliverable file, %u with its line low", rounds, dropped);
}

// resets while the banks initialize, each followed by a full initialization
BC_TEST(reset_during_init, 600000) {
  start(bench, 100);
  tight(bench);
  const unsigned slot = fold(9);
  const unsigned offsets[] = {1, 2, 17, ROWS_PER_BANK / 2, ROWS_PER_BANK - 2, ROWS_PER_BANK + 3};
  unsigned rounds = 0;

  for (unsigned offset : offsets) {
    bench.doorbell(slot, 77);
    bench.step(3);
    bench.reset(2 + rounds % 4);
    bench.apb_write(uint16_t(BC_CFG_MODERATION(slot)), moderation_word(0, 3, 0));
    bench.apb_write(BC_CFG_BANK_IDLE, 5);
    bench.step(offset > 4 ? offset - 4 : 0);
    const bool done_before = bench.apb_read(BC_CFG_STATUS) & BC_STATUS_INIT_DONE;

    // the second reset lands while the rows are still being cleared, except in the last round
    bench.reset(2 + rounds % 3);
    const TxnPtr early_doorbell = bench.doorbell(slot, 5);
    const TxnPtr early_claim = bench.rg_read(slot, BC_RG_TOP);
    bench.wait_init();
    bench.check(offset + 16 > ROWS_PER_BANK || !done_before,
                "STATUS.INIT_DONE read 1 %u cycles after reset", offset);
    bench.wait(early_doorbell);
    bench.wait(early_claim);
    bench.check(early_doorbell->addr_cycle <= bench.init_done_cycle() + 1 &&
                    early_claim->addr_cycle <= bench.init_done_cycle() + 1,
                "first accesses accepted at cycles %llu and %llu, INIT_DONE read at %llu",
                (unsigned long long)early_doorbell->addr_cycle,
                (unsigned long long)early_claim->addr_cycle,
                (unsigned long long)bench.init_done_cycle());
    bench.check(bench.apb_read(uint16_t(BC_CFG_MODERATION(slot))) == 0 &&
                    bench.apb_read(BC_CFG_BANK_IDLE) == BC_BANK_IDLE_RESET,
                "settings written before the second reset survived it");

    // every row reads 0 but for the doorbell after the reset
    for (unsigned file = 0; file < NUM_FILES; ++file) {
      if (NUM_FILES > 64 && file % 7 != 0 && file != slot) continue;
      const TxnPtr pending = bench.rg_read(file, BC_RG_PENDING(0), uint8_t(WORDS - 1), 3);
      const TxnPtr enable = bench.rg_read(file, BC_RG_ENABLE(0), uint8_t(WORDS - 1), 3);
      bench.wait(pending);
      bench.wait(enable);
      for (unsigned word = 0; word < WORDS; ++word) {
        const uint64_t expected = file == slot && word == 0 ? 1ull << 5 : 0;
        bench.check(pending->rdata.at(word) == expected && enable->rdata.at(word) == 0,
                    "file %u word %u: PENDING 0x%016llx, ENABLE 0x%016llx after the reset", file,
                    word, (unsigned long long)pending->rdata.at(word),
                    (unsigned long long)enable->rdata.at(word));
      }
    }
    bench.check(
        bench.apb_read(BC_CFG_ERR_CE_COUNT) == 0 && bench.apb_read(BC_CFG_ERR_UE_COUNT) == 0,
        "memory errors counted after a reset during initialization");
    enable_slots(bench, {slot});
    bench.check(claim_now(bench, slot) == claim_value(slot, 5), "claim after the reset");
    bench.check(claim_now(bench, slot) == 0, "second claim after the reset");
    ++rounds;
  }
  bench.note("%u resets during initialization, each row read back", rounds);
}

// operations that change the best identity of a file whose line stays asserted
BC_TEST(mod_line_steady, 800000) {
  start(bench, 100);
  tight(bench);
  const unsigned slot = fold(26);
  const uint16_t moderation = uint16_t(BC_CFG_MODERATION(slot));
  const char *names[] = {"THRESHOLD above the best",  "SET_EN of a better pending identity",
                         "CLEAR_EN of the best",      "doorbell of a better identity",
                         "CLAIM with the next in its word", "RESTORE of a better identity",
                         "PENDING write with a better identity", "ENABLE write without the best",
                         "SET_PEND of a better identity", "MODERATION with URGENCY raised"};
  struct Hold {
    const char *name;
    uint32_t setting;
  };
  const Hold holds[] = {{"released by COUNT 2", moderation_word(0, 2, 0)},
                        {"held with urgent identities", moderation_word(500, 15, 0)},
                        {"held with urgent identities and a timer", moderation_word(500, 0, 4000)},
                        {"unmoderated", 0}};
  const unsigned kinds = sizeof(names) / sizeof(names[0]);
  unsigned rounds = 0, dropped = 0;

  for (const Hold &hold : holds) {
    for (unsigned kind = 0; kind < kinds; ++kind) {
      enable_slots(bench, {slot});
      bench.rg_write_now(slot, BC_RG_CLEAR_EN, 80);
      bench.apb_write(moderation, hold.setting);
      bench.drain();
      bench.wait(bench.doorbell(slot, 80));
      bench.wait(bench.doorbell(slot, 300));
      bench.wait(bench.doorbell(slot, 310));
      bench.check(wait_line(bench, slot, true, 200), "%s, %s: line never rose", hold.name,
                  names[kind]);
      bench.step(60);

      // 80 is pending and masked, 300 is the best and 310 the next
      std::vector<unsigned> left = {300, 310};
      TxnPtr op;
      ApbPtr write;
      switch (kind) {
        case 0:
          op = bench.rg_write32(slot, BC_RG_THRESHOLD, 301);
          break;
        case 1:
          op = bench.rg_write32(slot, BC_RG_SET_EN, 80);
          left = {80, 300, 310};
          break;
        case 2:
          op = bench.rg_write32(slot, BC_RG_CLEAR_EN, 300);
          break;
        case 3: op = bench.doorbell(slot, 60); left = {60, 300, 310}; break;
        case 4:
          op = bench.rg_read(slot, BC_RG_CLAIM);
          left = {310};
          break;
        case 5:
          op = bench.rg_write(slot, BC_RG_RESTORE(4), {1ull << 2}, 3);
          left = {258, 300, 310};
          break;
        case 6:
          op = bench.rg_write(slot, BC_RG_PENDING(4), {(1ull << 1) | (1ull << 44) | (1ull << 54)},
                              3);
          left = {257, 300, 310};
          break;
        case 7:
          op = bench.rg_write(slot, BC_RG_ENABLE(4), {~(1ull << 44)}, 3);
          break;
        case 8:
          op = bench.rg_write32(slot, BC_RG_SET_PEND, 200);
          left = {200, 300, 310};
          break;
        default: write = bench.apb_post(true, moderation, hold.setting ? hold.setting + 100 : 0); break;
      }
      uint64_t first_low = 0, low_cycles = 0;
      for (unsigned n = 0; n < 200; ++n) {
        bench.step();
        if (!bench.irq(slot)) {
          if (!first_low) first_low = bench.cycle;
          ++low_cycles;
        }
      }
      if (op) bench.check(op->done && op->resp == RESP_OKAY, "%s, %s: no OKAY response", hold.name, names[kind]);
      if (write) bench.check(write->done && !write->slverr, "%s: MODERATION write refused", hold.name);
      if (kind == 4)
        bench.check(uint32_t(op->rdata.at(0)) == claim_value(slot, 300), "%s: CLAIM returned 0x%08x",
                    hold.name, uint32_t(op->rdata.at(0)));
      bench.check(first_low == 0, "%s, %s at cycle %llu: line low from cycle %llu for %llu of 200 "
                  "cycles", hold.name, names[kind],
                  (unsigned long long)(op ? op->addr_cycle : write->done_cycle),
                  (unsigned long long)first_low, (unsigned long long)low_cycles);
      dropped += first_low != 0;

      // claims run with every identity but 80 enabled again
      bench.rg_write_now(slot, BC_RG_THRESHOLD, 0);
      bench.rg_write_now(slot, BC_RG_ENABLE(4), ~0ull);
      bench.rg_write_now(slot, BC_RG_CLEAR_EN, 80);
      for (unsigned identity : left) {
        if (identity == 80) continue;
        const uint32_t seen = claim_now(bench, slot);
        bench.check(seen == claim_value(slot, identity), "%s, %s: CLAIM returned 0x%08x, expected %u",
                    hold.name, names[kind], seen, identity);
      }
      bench.rg_write(slot, BC_RG_PENDING(0), std::vector<uint64_t>(WORDS, 0), 3);
      bench.apb_write(moderation, 0);
      bench.drain();
      bench.step(40);
      ++rounds;
    }
  }
  bench.note("%u operations that keep a line asserted, %u with the line low", rounds, dropped);
}

// a set to a row that is still queued behind slow reads, followed by a clear or a write of
// the row and then another set of it, which must not merge ahead of the clear or write
BC_TEST(merge_order, 800000) {
  start(bench, 100);
  tight(bench);
  const unsigned bank = 2 % NUM_BANKS;
  const unsigned target = files_in_bank(bank, 0);
  const unsigned slow = files_in_bank(bank, 1);
  const unsigned word = 3;
  const unsigned early = 64 * word + 20, late = 64 * word + 10;
  const char *names[] = {"doorbell after an answered CLEAR_PEND",
                         "doorbell after an answered PENDING write",
                         "SET_PEND, CLEAR_PEND and SET_PEND on one channel"};
  unsigned rounds = 0, overlapped = 0;
  bench.rg_write_now(target, BC_RG_PENDING(word), 1ull << (late % 64));
  bench.drain();

  for (unsigned round = 0; round < 45; ++round) {
    const unsigned reads = 3 + round % 5;
    const unsigned variant = round % 3;
    const unsigned gap = 2 + (round / 3) % 4;

    // reads of one file behind each other hold the queue of the bank
    std::vector<TxnPtr> held;
    for (unsigned n = 0; n < reads; ++n)
      held.push_back(bench.rg_read(slow, BC_RG_PENDING(0), 0, 3));
    bench.step(gap);

    TxnPtr last;
    if (variant == 2) {
      bench.rg_write32(target, BC_RG_SET_PEND, early);
      bench.rg_write32(target, BC_RG_CLEAR_PEND, late);
      last = bench.rg_write32(target, BC_RG_SET_PEND, late);
    } else {
      TxnPtr first = bench.doorbell(target, early);
      bench.run_until([&] { return first->done; }, 2000, "first doorbell");
      TxnPtr middle = variant == 0 ? bench.rg_write32(target, BC_RG_CLEAR_PEND, late)
                                   : bench.rg_write(target, BC_RG_PENDING(word), {0}, 3);
      bench.run_until([&] { return middle->done; }, 2000, "clear of the row");
      last = bench.doorbell(target, late);
    }
    bench.drain();
    bench.step(30);
    overlapped += last->addr_cycle < held.back()->first_resp_cycle;

    const uint64_t expected = (variant == 1 ? 0 : 1ull << (early % 64)) | (1ull << (late % 64));
    const uint64_t seen = bench.rg_read_now(target, BC_RG_PENDING(word));
    bench.check(seen == expected, "round %u, %s behind %u reads: PENDING[%u] of file %u is "
                "0x%016llx, expected 0x%016llx", round, names[variant], reads, word, target,
                (unsigned long long)seen, (unsigned long long)expected);
    bench.rg_write_now(target, BC_RG_PENDING(word), 1ull << (late % 64));
    bench.step(20);
    ++rounds;
  }
  bench.note("%u rounds of a set, a clear and a set of one row behind held reads, %u with the "
             "last set accepted before the last read was answered", rounds, overlapped);
}

// errors in both words of one row, found by one read, and bit numbers that flip nothing
BC_TEST(err_loc_both_words, 600000) {
  start(bench, 100);
  tight(bench);
  const unsigned bank = 3 % NUM_BANKS;
  const unsigned target = files_in_bank(bank, 0);
  const unsigned other = files_in_bank(bank, 1);
  struct Case {
    const char *name;
    unsigned first, second;
    unsigned ce, ue;
    bool enable_word, double_bit;
  };
  const Case cases[] = {
      {"data bits of both words", 5, 100, 2, 0, false, false},
      {"check bits of both words", 70, 140, 2, 0, false, false},
      {"enable data bit and pending check bit", 130, 66, 2, 0, false, false},
      {"a second bit above 143", 9, 200, 1, 0, false, false},
      {"a first bit above 143", 250, 90, 1, 0, true, false},
      {"two bits of the enable word", 80, 131, 0, 1, true, true},
      {"one bit named twice", 20, 20, 1, 0, false, false},
  };
  bench.apb_write(BC_CFG_ERR_CTRL, 1);
  unsigned rounds = 0, evictions = 0;

  for (const Case &round : cases) {
    const unsigned word = 2 + rounds;
    const unsigned row = built_size().row_of(target, word);
    bench.apb_write(BC_CFG_ERR_STATUS, 3);
    bench.apb_write(BC_CFG_ERR_CE_COUNT, 0);
    bench.apb_write(BC_CFG_ERR_UE_COUNT, 0);
    bench.rg_write_now(target, BC_RG_ENABLE(word), 0xF0F0F0F0F0F0F0F0ull);
    bench.step(20);

    bench.apb_write(BC_CFG_INJECT,
                    round.first | (round.second << 8) | (bank << 16) | (1u << 24) | (1u << 31));
    bench.wait(bench.doorbell(target, 64 * word + 7));
    bench.step(30);
    bench.check((bench.apb_read(BC_CFG_INJECT) >> 31) == 0, "%s: INJECT still armed", round.name);
    for (unsigned n = 0; n < 5; ++n) bench.wait(bench.doorbell(other, 64 * ((evictions + n) % WORDS) + 1 + rounds));
    evictions += 5;
    bench.step(30);

    const uint64_t pending = bench.rg_read_now(target, BC_RG_PENDING(word));
    bench.step(30);
    const uint32_t ce = bench.apb_read(BC_CFG_ERR_CE_COUNT),
                   ue = bench.apb_read(BC_CFG_ERR_UE_COUNT);
    const uint32_t loc = bench.apb_read(BC_CFG_ERR_LOC);
    const uint32_t expected_loc = err_loc_word(bank, row, round.enable_word, round.double_bit);
    bench.check(ce == round.ce && ue == round.ue, "%s: ERR_CE_COUNT %u and ERR_UE_COUNT %u, "
                "expected %u and %u", round.name, ce, ue, round.ce, round.ue);
    bench.check(loc == expected_loc, "%s: ERR_LOC 0x%08x, expected 0x%08x", round.name, loc,
                expected_loc);
    bench.check(pending == (1ull << 7), "%s: PENDING[%u] read 0x%016llx", round.name, word,
                (unsigned long long)pending);
    const uint64_t enable = bench.rg_read_now(target, BC_RG_ENABLE(word));
    const uint64_t expected_enable = round.ue ? 0 : 0xF0F0F0F0F0F0F0F0ull;
    bench.check(enable == expected_enable, "%s: ENABLE[%u] read 0x%016llx, expected 0x%016llx",
                round.name, word, (unsigned long long)enable, (unsigned long long)expected_enable);
    bench.check(bench.top->o_err_irq == (round.ue != 0), "%s: o_err_irq is %u", round.name,
                unsigned(bench.top->o_err_irq));
    ++rounds;
  }
  bench.apb_write(BC_CFG_ERR_STATUS, 3);
  bench.note("%u rows with errors in both words or bit numbers past the row", rounds);
}

// INJECT naming a bank that the size built does not have
BC_TEST(inject_missing_bank, 200000) {
  start(bench, 100);
  tight(bench);
  unsigned rounds = 0;
  for (unsigned bank = NUM_BANKS; bank < 8; ++bank) {
    const uint32_t value = 12 | (bank << 16) | (1u << 31);
    bench.apb_write(BC_CFG_INJECT, value);
    for (unsigned file = 0; file < NUM_FILES; ++file) bench.wait(bench.doorbell(file, 64 + bank));
    bench.step(40);
    const uint32_t seen = bench.apb_read(BC_CFG_INJECT);
    bench.check(seen == value, "INJECT of bank %u read 0x%08x after a write to every bank", bank,
                seen);
    bench.apb_write(BC_CFG_INJECT, 0);
    ++rounds;
  }
  for (unsigned file = 0; file < NUM_FILES; ++file) {
    bench.check(bench.rg_read_now(file, BC_RG_PENDING(1)) ==
                    (NUM_BANKS < 8 ? ((~0ull << NUM_BANKS) & 0xFF) : 0),
                "PENDING[1] of file %u", file);
  }
  bench.check(bench.apb_read(BC_CFG_ERR_CE_COUNT) == 0, "an error was counted");
  bench.note("%u banks past the last one named in INJECT", rounds);
}

// guest file swaps under moderation, with single-bit errors corrected and banks stopping
// their clocks between bursts
BC_TEST(swap_ecc_random, 4000000) {
  start(bench, 70);
  std::vector<unsigned> slots, guests;
  core_slots({1u, 4u, 9u, 14u}, slots, guests);
  enable_slots(bench, slots);
  bench.apb_write(BC_CFG_MOD_PRESCALE, 2);
  bench.apb_write(BC_CFG_ERR_CTRL, 1);

  MeshMaster mesh(bench);
  mesh.enabled = true;
  mesh.rate_pct = 25;
  mesh.drop_pct = 2;
  mesh.illegal_pct = 2;
  mesh.pick_file = [&] { return slots[bench.rng() % slots.size()]; };
  CoreClaimer cores(bench);
  cores.enabled = true;
  cores.per_mille = 60;
  cores.max_per_slot = 2;
  cores.complete_pct = 20;
  RemoteMesh remote(bench, mesh);
  bench.agents = {&mesh, &remote, &cores};

  unsigned swaps = 0, injections = 0, idle_writes = 0, quiet = 0;
  const uint64_t end = bench.cycle + 30000;
  uint64_t next_swap = bench.cycle + 200, next_inject = bench.cycle + 100;
  uint64_t next_idle = bench.cycle + 500, next_quiet = bench.cycle + 2000;
  while (bench.cycle < end) {
    if (bench.cycle >= next_swap && bench.apb.idle()) {
      const unsigned first = guests[bench.rng() % guests.size()];
      const unsigned second = guests[bench.rng() % guests.size()];
      bench.apb_post(true, BC_CFG_SWAP, first | (second << 16));
      const unsigned file = slots[bench.rng() % slots.size()];
      const unsigned timer = bench.rng() % 2 ? unsigned(1 + bench.rng() % 60) : 0;
      bench.apb_post(
          true, uint16_t(BC_CFG_MODERATION(file)),
          moderation_word(unsigned(bench.rng() % 700), unsigned(bench.rng() % 6), timer));
      bench.apb_post(false, BC_CFG_STATUS);
      next_swap = bench.cycle + 150 + bench.rng() % 300;
      ++swaps;
    }
    // the scoreboard follows up to 64 injections from reset
    if (bench.cycle >= next_inject && bench.apb.idle() && injections < 56) {
      const unsigned file = slots[bench.rng() % slots.size()];
      bench.apb_post(true, BC_CFG_INJECT, inject_word(bank_of(file), unsigned(bench.rng() % 150)));
      bench.apb_post(false, bench.rng() % 2 ? BC_CFG_ERR_CE_COUNT : BC_CFG_ERR_LOC);
      if (bench.rng() % 4 == 0) bench.apb_post(true, BC_CFG_ERR_STATUS, 3);
      next_inject = bench.cycle + 200 + bench.rng() % 400;
      ++injections;
    }
    if (bench.cycle >= next_idle && bench.apb.idle()) {
      static const uint32_t limits[] = {1, 2, 5, 32};
      bench.apb_post(true, BC_CFG_BANK_IDLE, limits[bench.rng() % 4]);
      bench.apb_post(false, BC_CFG_BANK_STATUS);
      next_idle = bench.cycle + 800 + bench.rng() % 1200;
      ++idle_writes;
    }

    // quiet stretches let banks stop and timers run out
    if (bench.cycle >= next_quiet) {
      mesh.enabled = !mesh.enabled;
      next_quiet = bench.cycle + (mesh.enabled ? 1500 + bench.rng() % 1500 : 100 + bench.rng() % 200);
      quiet += !mesh.enabled;
    }
    bench.step();
  }

  mesh.enabled = false;
  bench.drain(50000);
  for (unsigned n = 0; n < 8; ++n) bench.apb_post(false, BC_CFG_STATUS);
  for (unsigned slot : slots) bench.apb_post(true, uint16_t(BC_CFG_MODERATION(slot)), 0);
  bench.drain(50000);
  bench.step(400);
  cores.per_mille = 500;
  bench.step(5000);
  cores.enabled = false;
  bench.drain(50000);
  bench.step(200);
  for (uint16_t addr :
       {BC_CFG_ERR_CE_COUNT, BC_CFG_ERR_UE_COUNT, BC_CFG_ERR_LOC, BC_CFG_ERR_STATUS, BC_CFG_INJECT})
    bench.apb_read(addr);
  bench.agents.clear();
  bench.note("%u swap writes, %u single-bit injections, %u BANK_IDLE writes and %u quiet "
             "stretches among %zu slots, %llu doorbells, %llu claims", swaps, injections,
             idle_writes, quiet, slots.size(), (unsigned long long)mesh.doorbells,
             (unsigned long long)cores.claims);
}

// configuration writes with partial and empty strobes replace the whole register
BC_TEST(apb_strobes, 300000) {
  start(bench, 100);
  tight(bench);
  unsigned writes = 0;
  const auto write = [&](uint16_t addr, uint32_t value, uint8_t strobe) {
    auto txn = std::make_shared<ApbTxn>();
    txn->write = true;
    txn->addr = addr;
    txn->wdata = value;
    txn->strb = strobe;
    bench.apb.submit(txn);
    bench.wait(txn);
    ++writes;
    return !txn->slverr;
  };
  const auto strobe = [&] { return uint8_t(bench.rng() % 2 ? bench.rng() % 15 : 0); };

  // registers below the windows
  struct Plain {
    uint16_t addr;
    uint32_t mask;
  };
  const Plain plain[] = {{BC_CFG_ERR_CTRL, 0x1},
                         {BC_CFG_BANK_IDLE, 0xFF},
                         {BC_CFG_MOD_PRESCALE, 0xFFFF},
                         {BC_CFG_INJECT, 0x0107FFFF}};
  for (const Plain &reg_entry : plain)
    for (unsigned n = 0; n < 6; ++n) {
      uint32_t value = uint32_t(bench.rng()) & reg_entry.mask;
      if (reg_entry.addr == BC_CFG_BANK_IDLE) value |= 1u << (n % 8);
      const uint8_t bytes = strobe();
      write(reg_entry.addr, value, bytes);
      const uint32_t seen = bench.apb_read(reg_entry.addr);
      bench.check(seen == value, "0x%03x written 0x%08x with PSTRB 0x%x, read 0x%08x",
                  reg_entry.addr, value, bytes, seen);
    }
  write(BC_CFG_INJECT, 0, 0);
  write(BC_CFG_BANK_IDLE, BC_BANK_IDLE_RESET, 0);

  // moderation, routes and core sets
  for (unsigned n = 0; n < 12; ++n) {
    const unsigned file = unsigned(bench.rng() % NUM_FILES);
    const uint16_t addr = uint16_t(BC_CFG_MODERATION(file));
    const uint32_t value = uint32_t(bench.rng()) & cfg::MODERATION_MASK & ~0xF000u;
    const uint8_t bytes = strobe();
    write(addr, value, bytes);
    const uint32_t seen = bench.apb_read(addr);
    bench.check(seen == value, "MODERATION[%u] written 0x%08x with PSTRB 0x%x, read 0x%08x", file,
                value, bytes, seen);
    bench.apb_write(addr, 0);
  }
  for (unsigned n = 0; n < 12; ++n) {
    const unsigned source = unsigned(bench.rng() % NUM_WIRED);
    const uint16_t addr = uint16_t(BC_CFG_ROUTE(source));
    const uint32_t value = (unsigned(bench.rng() % NUM_FILES) << 16) |
                           (unsigned(1 + bench.rng() % (NUM_IDS - 1)) << 4) | (n % 2 ? 2u : 4u);
    const uint8_t bytes = strobe();
    write(addr, value, bytes);
    const uint32_t seen = bench.apb_read(addr);
    bench.check(seen == value, "ROUTE[%u] written 0x%08x with PSTRB 0x%x, read 0x%08x", source,
                value, bytes, seen);
    bench.apb_write(addr, 0);
  }
  const uint32_t core_mask = NUM_CORES >= 32 ? ~0u : (1u << NUM_CORES) - 1;
  for (unsigned n = 0; n < 8; ++n) {
    const unsigned set = unsigned(bench.rng() % NUM_CORE_SETS);
    const uint16_t addr = uint16_t(BC_CFG_CORE_SET(set, 0));
    const uint32_t value = uint32_t(bench.rng()) | 1u;
    const uint8_t bytes = strobe();
    write(addr, value, bytes);
    const uint32_t seen = bench.apb_read(addr);
    bench.check(seen == (value & core_mask), "CORE_SET[%u][0] written 0x%08x with PSTRB 0x%x, "
                "read 0x%08x", set, value, bytes, seen);
    bench.apb_write(addr, 0);
  }

  // clears and a swap whose second slot lies in a byte that the strobe leaves out
  bench.doorbell(0, 0);
  bench.drain();
  bench.step(10);
  write(BC_CFG_DB_DROP_COUNT, 0, 0);
  bench.check(bench.apb_read(BC_CFG_DB_DROP_COUNT) == 0, "DB_DROP_COUNT not cleared with PSTRB 0");
  write(BC_CFG_SWAP, 1 | (2u << 16), 0x1);
  bench.run_until([&] { return !(bench.apb_read(BC_CFG_STATUS) & BC_STATUS_SWAP_BUSY); }, 2000,
                  "swap written with PSTRB 1");
  const uint32_t first = bench.apb_read(uint16_t(BC_CFG_SLOT_FILE(1)));
  const uint32_t second = bench.apb_read(uint16_t(BC_CFG_SLOT_FILE(2)));
  bench.check(first == 2 && second == 1, "SWAP of slots 1 and 2 with PSTRB 1 left SLOT_FILE %u and %u",
              first, second);
  bench.note("%u configuration writes with strobes other than 0xF", writes);
}

// hypervisor saves and restores of guest files racing swaps, under moderation
BC_TEST(swap_save_random, 4000000) {
  start(bench, 70);
  std::vector<unsigned> slots, guests;
  core_slots({3u, 6u, 11u, 13u}, slots, guests);
  enable_slots(bench, slots);
  bench.apb_write(BC_CFG_MOD_PRESCALE, 1);

  MeshMaster mesh(bench);
  mesh.enabled = true;
  mesh.rate_pct = 25;
  mesh.pick_file = [&] { return slots[bench.rng() % slots.size()]; };
  CoreClaimer cores(bench);
  cores.enabled = true;
  cores.per_mille = 60;
  cores.max_per_slot = 2;
  cores.complete_pct = 20;
  RemoteMesh remote(bench, mesh);
  bench.agents = {&mesh, &remote, &cores};
  SaveRestore hypervisor(bench);

  unsigned swaps = 0, saves = 0, moved = 0;
  const uint64_t end = bench.cycle + 30000;
  while (bench.cycle < end) {
    bench.step(100 + unsigned(bench.rng() % 400));
    const unsigned slot = guests[bench.rng() % guests.size()];
    const unsigned partner = guests[bench.rng() % guests.size()];
    if (bench.rng() % 2) {
      bench.apb_post(true, BC_CFG_SWAP, slot | (partner << 16));
      ++swaps;
    }
    if (bench.rng() % 2) {
      const unsigned file = slots[bench.rng() % slots.size()];
      const unsigned timer = bench.rng() % 2 ? unsigned(1 + bench.rng() % 50) : 0;
      bench.apb_post(
          true, uint16_t(BC_CFG_MODERATION(file)),
          moderation_word(unsigned(bench.rng() % 700), unsigned(bench.rng() % 6), timer));
    }
    bench.step(unsigned(bench.rng() % 8));
    SaveRestore::Image image = hypervisor.save(slot);
    bench.step(unsigned(bench.rng() % 50));
    const unsigned target = bench.rng() % 3 ? slot : partner;
    moved += target != slot;
    hypervisor.restore(target, image);
    bench.apb_post(false, BC_CFG_STATUS);
    ++saves;
  }

  mesh.enabled = false;
  bench.drain(50000);
  for (unsigned n = 0; n < 8; ++n) bench.apb_post(false, BC_CFG_STATUS);
  for (unsigned slot : slots) bench.apb_post(true, uint16_t(BC_CFG_MODERATION(slot)), 0);
  bench.drain(50000);
  bench.step(400);
  cores.per_mille = 500;
  bench.step(5000);
  cores.enabled = false;
  bench.drain(50000);
  bench.step(200);
  bench.agents.clear();
  bench.note("%u saves and restores (%u restored to another slot), %u swap writes among %zu "
             "slots, %llu doorbells, %llu claims", saves, moved, swaps, slots.size(),
             (unsigned long long)mesh.doorbells, (unsigned long long)cores.claims);
}

// register port and configuration transfers shown around the edges of a Q-Channel request
BC_TEST(q_race_claim, 600000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned slot = fold(301);
  enable_slots(bench, {slot});
  wired.qchannel.hold_cycles = 30;
  const auto finish = [&] {
    bench.run_until([&] { return !wired.qchannel.busy(); }, 2000, "Q-Channel request not finished");
  };

  bench.drain();
  bench.step(40);
  const uint64_t before = wired.qchannel.accepted;
  wired.qchannel.request();
  finish();
  bench.check(wired.qchannel.accepted == before + 1, "request in a quiet system denied");
  const int answer = int(wired.qchannel.accept_cycle - wired.qchannel.request_cycle);

  const char *names[] = {"CLAIM", "SET_PEND", "TAKE burst", "MODERATION read", "doorbell and CLAIM"};
  unsigned accepted = 0, denied = 0;
  std::string outcomes;
  for (unsigned kind = 0; kind < 5; ++kind) {
    outcomes += kind ? " " : "";
    for (int offset = -4; offset <= answer + 4; ++offset) {
      bench.drain();
      const unsigned identity = 100 + 64 * kind + unsigned(offset + 4);
      if (kind != 1 && kind != 4) bench.wait(bench.doorbell(slot, identity));
      bench.step(40);
      const uint64_t request = bench.cycle + 8;
      const uint64_t launch = uint64_t(int64_t(request) + offset);
      const uint64_t counted = wired.qchannel.accepted;
      TxnPtr op, second;
      ApbPtr read;
      while (bench.cycle <= std::max(request, launch)) {
        if (bench.cycle == launch) {
          switch (kind) {
            case 0:
              op = bench.rg_read(slot, BC_RG_CLAIM);
              break;
            case 1:
              op = bench.rg_write32(slot, BC_RG_SET_PEND, identity);
              break;
            case 2:
              op = bench.rg_read(slot, BC_RG_TAKE(0), 3, 3);
              break;
            case 3:
              read = bench.apb_post(false, uint16_t(BC_CFG_MODERATION(slot)));
              break;
            default:
              op = bench.doorbell(slot, identity);
              second = bench.rg_read(slot, BC_RG_CLAIM);
              break;
          }
        }
        if (bench.cycle == request) wired.qchannel.request();
        bench.step();
      }
      finish();
      if (op) bench.wait(op);
      if (second) bench.wait(second);
      if (read) bench.wait(read);
      const bool was_accepted = wired.qchannel.accepted > counted;
      (was_accepted ? accepted : denied)++;
      outcomes += was_accepted ? 'A' : 'D';

      // what is left pending after the transfer
      uint32_t left = claim_value(slot, identity);
      if (kind == 0) {
        bench.check(uint32_t(op->rdata.at(0)) == claim_value(slot, identity),
                    "%s at offset %d returned 0x%08x", names[kind], offset, uint32_t(op->rdata.at(0)));
        left = 0;
      } else if (kind == 2) {
        const unsigned word = identity / 64;
        bench.check(op->rdata.at(word) == 1ull << (identity % 64), "%s at offset %d: word %u 0x%016llx",
                    names[kind], offset, word, (unsigned long long)op->rdata.at(word));
        left = 0;
      } else if (kind == 4) {
        const uint32_t result = uint32_t(second->rdata.at(0));
        bench.check(result == 0 || result == claim_value(slot, identity),
                    "%s at offset %d: CLAIM returned 0x%08x", names[kind], offset, result);
        if (result) left = 0;
      }
      const uint32_t seen = claim_now(bench, slot);
      bench.check(seen == left, "%s at offset %d: CLAIM afterwards returned 0x%08x, expected 0x%08x",
                  names[kind], offset, seen, left);
    }
  }
  bench.note("request answered %d cycles after it was driven; transfers at offsets -4 to +%d, "
             "%s (%u accepted, %u denied)", answer, answer + 4, outcomes.c_str(), accepted, denied);
}

// swaps, moderation, wired sources, sleeping cores, Q-Channel requests, corrected errors and
// stopping banks at once
BC_TEST(everything_random, 6000000) {
  WiredBench wired(bench);
  wired.start();
  wired.scoring.settle_after = 600;
  bench.set_backpressure(70);
  std::vector<unsigned> slots, guests;
  core_slots({2u, 5u, 10u, 15u}, slots, guests);
  for (unsigned slot : slots) wired.enable(slot);
  bench.drain();
  bench.apb_write(BC_CFG_MOD_PRESCALE, 1);

  // fixed-file sources to the guest files, and one steered source to host slots where the
  // set has two cores
  const bool steering = NUM_CORES > 2;
  std::vector<unsigned> edge_sources, level_sources;
  wired.core_set(NUM_CORE_SETS - 1, {2 % NUM_CORES, 10 % NUM_CORES});
  for (unsigned source = 0; source < std::min(16u, NUM_WIRED); ++source) {
    const unsigned file = guests[source % guests.size()];
    const unsigned identity = 1 + (source * 53) % 900;
    const bool level = source % 2 == 0;
    const uint32_t entry = steering && source == 3 ? Route::steered(NUM_CORE_SETS - 1, 0, identity, level)
                                       : Route::fixed(file, identity, level);
    wired.route(source, entry);
    (level ? level_sources : edge_sources).push_back(source);
  }
  bench.step(8);

  SetLedger ledger;
  MeshMaster mesh(bench);
  mesh.enabled = true;
  mesh.rate_pct = 25;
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
  wired.devices.edge_per_mille = 5;
  wired.devices.min_spacing = 64;
  wired.wake.sleep_per_mille = 3;
  // 12 cycles through the gateway, 14 operations ahead in the queue and three of the other
  // sources taken ahead at the bank router, with room to spare
  wired.scoring.steering_window = 52;
  wired.wake.wake_latency = 30;
  wired.qchannel.hold_cycles = 60;
  // the ledger takes every doorbell as a set, so no file is closed to remote ones
  RemoteMesh remote(bench, mesh);
  remote.toggle_per_mille = 0;
  bench.agents = {&wired.devices, &wired.wake, &wired.qchannel, &mesh, &remote, &cores};

  unsigned swaps = 0, requests = 0, injections = 0, idle_writes = 0, quiet_requests = 0;
  size_t seen = 0;
  const uint64_t end = bench.cycle + 30000;
  uint64_t next_swap = bench.cycle + 200, next_request = bench.cycle + 300;
  uint64_t next_inject = bench.cycle + 150, next_idle = bench.cycle + 700;

  // Every other request is made after a quiet spell, because traffic, running timers, wake
  // handshakes and held levels deny almost every request made under load.
  enum class Quiet { Off, Settling, Draining, Requested };
  Quiet quiet = Quiet::Off;
  uint64_t quiet_since = 0;
  auto pause_stimulus = [&] {
    mesh.enabled = false;
    wired.devices.edge_per_mille = 0;
    wired.wake.sleep_per_mille = 0;
    cores.keep_high_pct = 0;
  };
  auto resume_stimulus = [&] {
    mesh.enabled = true;
    wired.devices.edge_per_mille = 5;
    wired.wake.sleep_per_mille = 3;
    cores.keep_high_pct = 40;
    cores.per_mille = 150;
  };
  auto ports_idle = [&] { return bench.db.idle() && bench.rg.idle() && bench.apb.idle(); };

  while (bench.cycle < end) {
    // quiet spell
    if (quiet == Quiet::Settling && bench.cycle >= quiet_since + 200) {
      cores.per_mille = 0;
      quiet = Quiet::Draining;
      quiet_since = bench.cycle;
    }
    if (quiet == Quiet::Draining && (ports_idle() || bench.cycle >= quiet_since + 100)) {
      wired.qchannel.request();
      quiet = Quiet::Requested;
    }
    if (quiet == Quiet::Requested && !wired.qchannel.busy()) {
      resume_stimulus();
      quiet = Quiet::Off;
      next_request = bench.cycle + 200 + bench.rng() % 500;
    }
    const bool loaded = quiet == Quiet::Off;

    if (loaded && bench.rng() % 300 == 0)
      wired.devices.set(level_sources[bench.rng() % level_sources.size()], true);
    if (loaded && bench.cycle >= next_swap && bench.apb.idle()) {
      const unsigned first = guests[bench.rng() % guests.size()];
      const unsigned second = guests[bench.rng() % guests.size()];
      bench.apb_post(true, BC_CFG_SWAP, first | (second << 16));
      if (bench.rng() % 2) {
        const unsigned file = slots[bench.rng() % slots.size()];
        const unsigned timer = bench.rng() % 2 ? unsigned(1 + bench.rng() % 40) : 0;
        bench.apb_post(
            true, uint16_t(BC_CFG_MODERATION(file)),
            moderation_word(unsigned(bench.rng() % 600), unsigned(bench.rng() % 6), timer));
      }
      bench.apb_post(false, BC_CFG_STATUS);
      next_swap = bench.cycle + 150 + bench.rng() % 300;
      ++swaps;
    }
    if (loaded && bench.cycle >= next_inject && bench.apb.idle() && injections < 50) {
      const unsigned file = slots[bench.rng() % slots.size()];
      bench.apb_post(true, BC_CFG_INJECT, inject_word(bank_of(file), unsigned(bench.rng() % 150)));
      next_inject = bench.cycle + 300 + bench.rng() % 400;
      ++injections;
    }
    if (loaded && bench.cycle >= next_idle && bench.apb.idle()) {
      static const uint32_t limits[] = {1, 3, 32};
      bench.apb_post(true, BC_CFG_BANK_IDLE, limits[bench.rng() % 3]);
      next_idle = bench.cycle + 1000 + bench.rng() % 1000;
      ++idle_writes;
    }
    if (loaded && bench.cycle >= next_request && !wired.qchannel.busy()) {
      ++requests;
      if (requests % 2 == 0) {
        pause_stimulus();
        quiet = Quiet::Settling;
        quiet_since = bench.cycle;
        ++quiet_requests;
      } else {
        mesh.enabled = bench.rng() % 3 != 0;
        wired.qchannel.request();
        next_request = bench.cycle + 200 + bench.rng() % 500;
      }
    }
    bench.step();
    for (; seen < wired.scoring.messages.size(); ++seen) {
      const WiredMessage &message = wired.scoring.messages[seen];
      // a steered message may land in any core that its pick can reach, which only the
      // scoreboard follows
      if (!message.dropped && !message.steered)
        ledger.set(message.file, message.identity, message.cycle);
    }
  }

  // the level inputs fall only once claims and completions have ended
  if (quiet != Quiet::Off) resume_stimulus();
  mesh.enabled = false;
  wired.devices.edge_per_mille = 0;
  wired.wake.sleep_per_mille = 0;
  bench.run_until([&] { return !wired.qchannel.busy(); }, 4000, "Q-Channel request not finished");
  wired.wake.set_all(true);
  cores.per_mille = 0;
  bench.drain(50000);
  for (unsigned source : level_sources) wired.devices.set(source, false);
  bench.step(wired::FALL_BEFORE_COMPLETE + 4);

  bench.drain(50000);
  for (unsigned n = 0; n < 8; ++n) bench.apb_post(false, BC_CFG_STATUS);
  for (unsigned slot : slots) bench.apb_post(true, uint16_t(BC_CFG_MODERATION(slot)), 0);
  for (uint16_t addr : {BC_CFG_ERR_CE_COUNT, BC_CFG_ERR_UE_COUNT, BC_CFG_ERR_LOC, BC_CFG_INJECT})
    bench.apb_post(false, addr);
  bench.drain(50000);
  bench.step(800);
  bench.agents = {&wired.devices, &wired.wake, &wired.qchannel};
  const unsigned lost = ledger.check(bench, slots);
  bench.note("%u swap writes, %u Q-Channel requests (%u after a quiet spell, %llu accepted), %u "
             "injections, %u BANK_IDLE "
             "writes among %zu slots, %llu claims, %llu completions, %zu wired messages, %llu "
             "wake handshakes, %llu picks from steering inputs after the trigger, %u lost",
             swaps, requests, quiet_requests,
             (unsigned long long)wired.qchannel.accepted, injections, idle_writes, slots.size(),
             (unsigned long long)cores.claims, (unsigned long long)cores.completes,
             wired.scoring.messages.size(), (unsigned long long)wired.wake.acknowledged,
             (unsigned long long)wired.scoring.late_picks, lost);
}

// a member of a steered set wakes or falls asleep around the trigger's edge of a message
BC_TEST(steer_wake_race, 1500000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned set = NUM_CORE_SETS - 1, source = 9, identity = 77;
  const unsigned members[] = {2, 10};
  const unsigned slot_of[] = {2 * FILES_PER_CORE + 1, 10 * FILES_PER_CORE + 1};
  wired.core_set(set, {members[0], members[1]});
  for (unsigned slot : slot_of) wired.enable(slot);
  bench.drain();
  bench.check(wired.route(source, Route::steered(set, 1, identity)), "ROUTE[%u] refused", source);
  wired.scoring.steering_window = 48;
  wired.wake.wake_latency = 10;
  bench.step(8);

  // the rule of the interface specification with no core waking
  unsigned pointer = NUM_CORES - 1;
  const auto rule = [&](bool awake_first, bool awake_second) {
    const bool awake[] = {awake_first, awake_second};
    int first_member = -1;
    for (unsigned step = 1; step <= NUM_CORES; ++step) {
      const unsigned core = (pointer + step) % NUM_CORES;
      for (unsigned index = 0; index < 2; ++index) {
        if (members[index] != core) continue;
        if (awake[index]) return int(index);
        if (first_member < 0) first_member = int(index);
      }
    }
    for (unsigned index = 0; index < 2; ++index)
      if (members[index] == pointer) return int(index);
    return first_member;
  };

  // kind 0 wakes the second member with both asleep, kind 1 puts the first to sleep with both
  // awake, and kind 2 wakes the first with the second awake
  const bool before[3][2] = {{false, false}, {true, true}, {false, true}};
  const bool after[3][2] = {{false, true}, {false, true}, {true, true}};
  unsigned rounds = 0, late = 0;
  std::string outcomes;
  for (unsigned kind = 0; kind < 3; ++kind) {
    outcomes += kind ? " " : "";
    for (int offset = -4; offset <= 18; ++offset) {
      // a first message with one member awake leaves the pointer where the two rules differ
      const unsigned lead = kind == 0 ? 0 : 1;
      wired.wake.wake(members[lead]);
      wired.wake.sleep(members[1 - lead]);
      bench.step(30);
      wired.devices.pulse(source, 2);
      bench.step(80);
      const uint32_t primed = claim_now(bench, slot_of[lead]);
      bench.check(primed == claim_value(bench.sb.file_in_slot(slot_of[lead]), identity),
                  "kind %u offset %d: first message not in core %u", kind, offset, members[lead]);
      pointer = members[lead];
      bench.step(20);

      for (unsigned index = 0; index < 2; ++index) {
        if (before[kind][index])
          wired.wake.wake(members[index]);
        else
          wired.wake.sleep(members[index]);
      }
      bench.step(30);
      const int old_pick = rule(before[kind][0], before[kind][1]);
      const int new_pick = rule(after[kind][0], after[kind][1]);
      const unsigned changed = before[kind][0] != after[kind][0] ? 0 : 1;

      const uint64_t edge = bench.cycle + 10;
      const uint64_t change = uint64_t(int64_t(edge) + offset);
      while (bench.cycle <= std::max(edge, change)) {
        if (bench.cycle == edge) wired.devices.pulse(source, 2);
        if (bench.cycle == change) {
          if (after[kind][changed])
            wired.wake.wake(members[changed]);
          else
            wired.wake.sleep(members[changed]);
        }
        bench.step();
      }
      bench.step(80);

      // the message lands in exactly one member
      int landed = -1;
      unsigned count = 0;
      for (unsigned index = 0; index < 2; ++index) {
        const unsigned file = bench.sb.file_in_slot(slot_of[index]);
        const uint32_t seen = claim_now(bench, slot_of[index]);
        if (seen == claim_value(file, identity)) {
          landed = int(index);
          ++count;
        } else {
          bench.check(seen == 0, "kind %u offset %d: slot %u claimed 0x%08x", kind, offset,
                      slot_of[index], seen);
        }
      }
      bench.check(count == 1, "kind %u offset %d: message landed in %u members", kind, offset,
                  count);
      if (offset <= -3)
        bench.check(landed == new_pick, "kind %u offset %d: picked core %d, the new inputs give %d",
                    kind, offset, landed >= 0 ? int(members[landed]) : -1, int(members[new_pick]));
      if (offset >= 16)
        bench.check(landed == old_pick, "kind %u offset %d: picked core %d, the old inputs give %d",
                    kind, offset, landed >= 0 ? int(members[landed]) : -1, int(members[old_pick]));
      late += offset >= 0 && landed == new_pick && new_pick != old_pick;
      outcomes += landed == old_pick && landed == new_pick ? '=' : landed == new_pick ? 'n' : landed == old_pick ? 'o' : '?';
      if (landed >= 0) pointer = members[landed];

      // both awake again and every wake handshake closed
      wired.wake.wake(members[0]);
      wired.wake.wake(members[1]);
      bench.run_until([&] { return !bench.wake_req(members[0]) && !bench.wake_req(members[1]); }, 400,
                      "wake requests still open");
      bench.drain();
      ++rounds;
    }
  }
  bench.note("%u steered edges around a change of a member's i_core_awake, each after a message "
             "that sets the pointer, offsets -4 to 18: %s (n new pick, o old pick, = both the "
             "same), %u new picks at offsets from 0 up", rounds, outcomes.c_str(), late);
}

// BANK_IDLE at its largest and smallest values, and 0 written to a stopped bank
BC_TEST(bank_idle_edges, 400000) {
  start(bench, 100);
  tight(bench);
  const unsigned file = fold(13);
  const unsigned bank = bank_of(file);
  const uint32_t bit = 1u << bank;
  unsigned rounds = 0;

  for (uint32_t limit : {255u, 128u, 2u, 1u}) {
    bench.apb_write(BC_CFG_BANK_IDLE, limit);
    bench.step(300);
    TxnPtr set = bench.doorbell(file, 100 + rounds);
    bench.wait(set);
    uint64_t stopped = 0;
    while (bench.cycle < set->resp_cycle + limit + 60) {
      ApbPtr read = bench.apb_post(false, BC_CFG_BANK_STATUS);
      bench.wait(read);
      if (read->rdata & bit) {
        if (!stopped) stopped = read->done_cycle;
      } else {
        bench.check(!stopped, "BANK_IDLE %u: bank %u running again at cycle %llu with no operation",
                    limit, bank, (unsigned long long)read->done_cycle);
      }
      bench.check(!(read->rdata & bit) || read->done_cycle >= set->resp_cycle + limit,
                  "BANK_IDLE %u: bank %u stopped at cycle %llu, doorbell answered at %llu", limit,
                  bank, (unsigned long long)read->done_cycle, (unsigned long long)set->resp_cycle);
      bench.step(limit > 8 ? 6 : 0);
    }
    bench.check(stopped != 0 && stopped <= set->resp_cycle + limit + 40,
                "BANK_IDLE %u: bank %u stopped at cycle %llu, doorbell answered at %llu", limit, bank,
                (unsigned long long)stopped, (unsigned long long)set->resp_cycle);
    ++rounds;
  }

  // 0 leaves a stopped bank stopped, and the next operation restarts it for good
  bench.apb_write(BC_CFG_BANK_IDLE, 0);
  bench.step(100);
  bench.check(bench.apb_read(BC_CFG_BANK_STATUS) & bit, "BANK_IDLE 0 restarted bank %u", bank);
  bench.wait(bench.doorbell(file, 200));
  bench.step(20);
  for (unsigned n = 0; n < 40; ++n) {
    bench.check(!(bench.apb_read(BC_CFG_BANK_STATUS) & bit), "bank %u stopped with BANK_IDLE 0",
                bank);
    bench.step(20);
  }
  bench.apb_write(BC_CFG_BANK_IDLE, BC_BANK_IDLE_RESET);
  bench.step(100);
  bench.check(bench.apb_read(BC_CFG_BANK_STATUS) & bit,
              "bank %u running 100 cycles after BANK_IDLE 32", bank);
  bench.note("bank %u stopped after BANK_IDLE 255, 128, 2 and 1 idle cycles, and kept running "
             "under 0", bank);
}

// COMPLETE with the bits outside its two fields set, which are ignored on write
BC_TEST(complete_extra_bits, 300000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned file = fold(5), source = 1, identity = 55;
  wired.enable(file);
  bench.drain();
  wired.route(source, Route::fixed(file, identity, true));
  bench.step(8);
  wired.devices.set(source, true);
  wired.settle(60);
  uint32_t result = wired.claim(file);

  const uint32_t extras[] = {0x80000000u, 0xFE000000u, 0x0000FC00u, 0xFE00FC00u};
  unsigned rounds = 0;
  for (uint32_t extra : extras) {
    wired.complete(file, result | extra);
    bench.check(wait_line(bench, file, true, 80), "COMPLETE 0x%08x raised no new message",
                result | extra);
    wired.settle(10);
    result = wired.claim(file);
    bench.check(result == claim_value(file, identity), "claim after COMPLETE with 0x%08x: 0x%08x",
                extra, result);
    ++rounds;
  }
  wired.devices.set(source, false);
  bench.step(wired::FALL_BEFORE_COMPLETE + 2);
  wired.complete(file, result);
  bench.step(100);
  bench.check(!bench.irq(file), "message after the input fell");
  bench.note("%u completions with bits outside the file and identity fields", rounds);
}

// claims and doorbells that find their bank's clock stopped
BC_TEST(stopped_bank_bounds, 400000) {
  start(bench, 100);
  tight(bench);
  const unsigned slot = fold(22);
  const uint32_t bit = 1u << bank_of(slot);
  enable_slots(bench, {slot});
  bench.apb_write(BC_CFG_BANK_IDLE, 1);
  unsigned worst_claim = 0, worst_line = 0, rounds = 0;

  for (unsigned round = 0; round < 24; ++round) {
    const auto stopped = [&] {
      for (unsigned polls = 0; polls < 50; ++polls)
        if (bench.apb_read(BC_CFG_BANK_STATUS) & bit) return true;
      return false;
    };

    // a doorbell to an idle file raises the line within 16 cycles of its handshakes
    bench.check(stopped(), "round %u: bank of slot %u never stopped", round, slot);
    const unsigned identity = 64 * (round % WORDS) + 1 + round;
    TxnPtr set = bench.doorbell(slot, identity);
    bench.run_until([&] { return set->done && bench.irq(slot); }, 200, "line after a doorbell");
    const unsigned line = unsigned(bench.cycle - accepted_at(set));
    worst_line = std::max(worst_line, line);
    bench.check(line <= 16, "round %u: line %u cycles after the doorbell", round, line);

    // a claim that empties the file answers within 10 cycles
    bench.check(stopped(), "round %u: bank of slot %u never stopped after the doorbell", round, slot);
    TxnPtr claim = bench.rg_read(slot, BC_RG_CLAIM);
    bench.wait(claim);
    const unsigned latency = unsigned(claim->first_resp_cycle - claim->addr_cycle);
    worst_claim = std::max(worst_claim, latency);
    bench.check(uint32_t(claim->rdata.at(0)) == claim_value(slot, identity),
                "round %u: CLAIM returned 0x%08x", round, uint32_t(claim->rdata.at(0)));
    bench.check(latency <= 10, "round %u: CLAIM answered %u cycles after its address", round,
                latency);
    ++rounds;
  }
  bench.apb_write(BC_CFG_BANK_IDLE, BC_BANK_IDLE_RESET);
  bench.note("%u doorbells and claims that found their bank stopped: line within %u cycles, "
             "claims within %u", rounds, worst_line, worst_claim);
}

}  // namespace bc
