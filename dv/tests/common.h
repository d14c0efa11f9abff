#pragma once

#include <algorithm>
#include <cstdint>
#include <initializer_list>
#include <utility>
#include <vector>

#include "agents.h"
#include "bench.h"
#include "bc_regs.h"

namespace bc {

inline uint32_t claim_value(unsigned file, unsigned identity) {
  return identity == 0 ? 0 : BC_CLAIM_VALUE(file, identity);
}

// reset, initialization and the usual random handshake timing
inline void start(Bench &bench, int ready_pct = 70) {
  bench.reset(4);
  bench.wait_init();
  for (auto *master : {&bench.db, &bench.rd, &bench.rg}) {
    master->knobs.aw_gap_pct = 20;
    master->knobs.w_gap_pct = 20;
    master->knobs.ar_gap_pct = 20;
    master->knobs.w_lead = 2;
  }
  bench.set_backpressure(ready_pct);
  bench.apb.gap_pct = 20;
}

inline void tight(Bench &bench) {
  for (auto *master : {&bench.db, &bench.rd, &bench.rg}) {
    master->knobs.aw_gap_pct = 0;
    master->knobs.w_gap_pct = 0;
    master->knobs.ar_gap_pct = 0;
    master->knobs.w_lead = 1;
  }
  bench.set_backpressure(100);
  bench.apb.gap_pct = 0;
}

// REMOTE_EN of one file, read, modified and written back
inline void remote_open(Bench &bench, unsigned file, bool open) {
  const uint16_t addr = uint16_t(BC_CFG_REMOTE_EN(BC_REMOTE_EN_REG(file)));
  uint32_t value = bench.apb_read(addr);
  value = open ? value | BC_REMOTE_EN_BIT(file) : value & ~BC_REMOTE_EN_BIT(file);
  bench.apb_write(addr, value);
}

inline void remote_open_all(Bench &bench) {
  for (unsigned reg = 0; reg <= BC_REMOTE_EN_REG(NUM_FILES - 1); ++reg)
    bench.apb_write(uint16_t(BC_CFG_REMOTE_EN(reg)), remote_en_mask(reg, built_size()));
}

inline void enable_all(Bench &bench, unsigned slot, bool deliver = true) {
  std::vector<uint64_t> ones(WORDS, ~0ull);
  bench.rg_write(slot, BC_RG_ENABLE(0), ones, 3);
  if (deliver) bench.rg_write32(slot, BC_RG_DELIVER, 1);
}

inline void enable_slots(Bench &bench, const std::vector<unsigned> &slots) {
  for (unsigned slot : slots) enable_all(bench, slot);
  bench.drain();
}

// waits until the line of a slot has the given level
inline bool wait_line(Bench &bench, unsigned slot, bool level, unsigned limit) {
  for (unsigned n = 0; n < limit; ++n) {
    if (bench.irq(slot) == level) return true;
    bench.step();
  }
  return bench.irq(slot) == level;
}

inline uint32_t claim_now(Bench &bench, unsigned slot) {
  return uint32_t(bench.rg_read_now(slot, BC_RG_CLAIM));
}

// every slot of the cores named, folded into the cores built, and among them
// the guest slots (all but slot 0 of each core)
inline void core_slots(std::initializer_list<unsigned> cores, std::vector<unsigned> &slots,
                       std::vector<unsigned> &guests) {
  for (unsigned core : cores)
    for (unsigned slot = 0; slot < FILES_PER_CORE; ++slot) {
      const unsigned number = (core % NUM_CORES) * FILES_PER_CORE + slot;
      if (std::find(slots.begin(), slots.end(), number) != slots.end()) continue;
      slots.push_back(number);
      if (slot != 0) guests.push_back(number);
    }
}

// fields of a claim result
inline uint32_t identity_of(uint32_t result) { return BC_CLAIM_ID(result); }
inline unsigned file_of(uint32_t result) { return BC_CLAIM_FILE(result); }

// the file that is number index among the files of a bank
inline unsigned files_in_bank(unsigned bank, unsigned index) {
  unsigned found = 0;
  for (unsigned file = 0; file < NUM_FILES; ++file)
    if (bank_of(file) == bank && found++ == index) return file;
  return 0;
}

// A file or slot number that a test names for the full size, folded into the
// files of the size built. At full size it is unchanged.
inline unsigned fold(unsigned number) { return number % NUM_FILES; }

inline std::vector<unsigned> fold(const std::vector<unsigned> &numbers) {
  std::vector<unsigned> folded;
  for (unsigned number : numbers)
    if (std::find(folded.begin(), folded.end(), fold(number)) == folded.end())
      folded.push_back(fold(number));
  return folded;
}

// An identity that a test names for 1,024 identities, folded into the
// identities 1 to NUM_IDS - 1 of the size built. Below NUM_IDS it is unchanged.
inline uint32_t fold_id(uint32_t identity) {
  return identity == 0 ? 0 : 1 + (identity - 1) % (NUM_IDS - 1);
}

// Core numbers that a test names for the full size. Where every one of them
// is a core of the size built they are kept, and otherwise they are spread
// evenly over the cores in their own order, clear of core 0 and of core
// NUM_CORES - 1, where the steering pointers start.
class CoreMap {
 public:
  explicit CoreMap(std::vector<unsigned> named) : named_(std::move(named)) {
    std::sort(named_.begin(), named_.end());
    named_.erase(std::unique(named_.begin(), named_.end()), named_.end());
    keep_ = named_.empty() || named_.back() < NUM_CORES;
  }

  unsigned operator()(unsigned core) const {
    if (keep_) return core;
    const auto rank =
        unsigned(std::lower_bound(named_.begin(), named_.end(), core) - named_.begin());
    return (rank + 1) * NUM_CORES / unsigned(named_.size() + 1);
  }

  std::vector<unsigned> operator()(const std::vector<unsigned> &cores) const {
    std::vector<unsigned> mapped;
    for (unsigned core : cores) mapped.push_back((*this)(core));
    return mapped;
  }

 private:
  std::vector<unsigned> named_;
  bool keep_ = true;
};

// The files of a bank for a test that keeps a backlog in it. The backlog takes
// up to count files from local index first on, at most half the bank, and the
// test's own files are the others in local order. At full size both keep the
// local indices that the test names.
struct BankSplit {
  std::vector<unsigned> backlog;
  std::vector<unsigned> own;
};

inline BankSplit split_bank(unsigned bank, unsigned first, unsigned count) {
  const unsigned per_bank = NUM_FILES / NUM_BANKS;
  count = std::min(count, per_bank / 2);
  std::vector<bool> taken(per_bank, false);
  BankSplit split;
  for (unsigned n = 0; n < count; ++n) {
    taken[(first + n) % per_bank] = true;
    split.backlog.push_back(files_in_bank(bank, (first + n) % per_bank));
  }
  for (unsigned index = 0; index < per_bank; ++index)
    if (!taken[index]) split.own.push_back(files_in_bank(bank, index));
  return split;
}

// The throughput target's claim load, a tenth of the doorbells accepted. The
// claim agent starts one claim for every ten of them and holds one back only
// while no line is asserted, so over the 1,800 or more claims of a run the
// ratio moves only by the few claims still open at either end of the window.
// The band of 0.09 to 0.11 allows a tenth of the load either way, far more
// than those claims, and fails a load that is further off.
constexpr unsigned CLAIMS_PER_MILLE_OF_DOORBELLS = 100;
constexpr double CLAIM_LOAD_LOW = 0.09;
constexpr double CLAIM_LOAD_HIGH = 0.11;

inline void check_claim_load(Bench &bench, uint64_t claims, uint64_t doorbells) {
  const double load = double(claims) / double(std::max<uint64_t>(doorbells, 1));
  bench.note("claims at %.4f of the doorbells accepted, %.2f to %.2f required", load,
             CLAIM_LOAD_LOW, CLAIM_LOAD_HIGH);
  bench.check(load >= CLAIM_LOAD_LOW && load <= CLAIM_LOAD_HIGH,
              "claims at %.4f of the doorbells accepted, outside %.2f to %.2f", load,
              CLAIM_LOAD_LOW, CLAIM_LOAD_HIGH);
}

// The idle window of the power targets: 128 idle cycles, the SRAM and bank
// counters, 500 more cycles and the counters again. o_qactive follows
// i_apb_psel, so only the cycles between configuration reads count as active.
struct IdleWindow {
  uint32_t reads = 0;
  uint32_t writes = 0;
  uint32_t stopped = 0;
  uint32_t reads_later = 0;
  uint32_t writes_later = 0;
  uint32_t stopped_later = 0;
  uint64_t active = 0;

  double accesses() const { return double(reads_later - reads + writes_later - writes); }
};

inline IdleWindow idle_window(Bench &bench) {
  IdleWindow window;
  bench.step(128);
  window.reads = bench.apb_read(BC_CFG_SRAM_READS);
  window.writes = bench.apb_read(BC_CFG_SRAM_WRITES);
  window.stopped = bench.apb_read(BC_CFG_BANK_STATUS);
  bench.monitors.push_back(
      [&](uint64_t) { window.active += bench.top->o_qactive && !bench.top->i_apb_psel; });
  bench.step(500);
  bench.monitors.pop_back();
  window.reads_later = bench.apb_read(BC_CFG_SRAM_READS);
  window.writes_later = bench.apb_read(BC_CFG_SRAM_WRITES);
  window.stopped_later = bench.apb_read(BC_CFG_BANK_STATUS);
  return window;
}

inline std::vector<unsigned> all_slots() {
  std::vector<unsigned> slots(NUM_FILES);
  for (unsigned slot = 0; slot < NUM_FILES; ++slot) slots[slot] = slot;
  return slots;
}

}  // namespace bc
