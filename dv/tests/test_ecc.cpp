#include "common.h"

namespace bc {

namespace {

enum class Kind {
  Doorbell,
  ClearPend,
  SetEn,
  ClearEn,
  WritePend,
  WriteEn,
  Restore,
  ReadPend,
  ReadEn,
  Take,
  Claim,
  Top,
  Rescan,
  Count
};

const char *kind_name(Kind kind) {
  static const char *names[] = {"doorbell", "CLEAR_PEND", "SET_EN",  "CLEAR_EN", "PENDING write",
                                "ENABLE write", "RESTORE", "PENDING read", "ENABLE read",
                                "TAKE", "CLAIM", "TOP", "rescan"};
  return names[int(kind)];
}

struct Target {
  unsigned file;
  unsigned word;
  unsigned bank() const { return bank_of(file); }
  unsigned row() const { return built_size().row_of(file, word); }
};

class EccBench {
 public:
  explicit EccBench(Bench &bench) : bench_(bench) {}

  bool irq_enabled = false;

  void clear_log() {
    bench_.apb_write(BC_CFG_ERR_STATUS, 3);
    bench_.apb_write(BC_CFG_ERR_CE_COUNT, 0);
    bench_.apb_write(BC_CFG_ERR_UE_COUNT, 0);
  }

  // arms INJECT and makes the next write of the bank land on the target row. The write
  // changes a bit so that it cannot be skipped as a no-op.
  void corrupt(const Target &target, unsigned first, unsigned second, bool two) {
    uint32_t value = first | (second << 8) | (target.bank() << 16) | (two ? 1u << 24 : 0) |
                     (1u << 31);
    bench_.apb_write(BC_CFG_INJECT, value);
    bench_.rg_write_now(target.file, BC_RG_CLEAR_EN, 64 * target.word + 40);
    for (int polls = 0; polls < 50; ++polls)
      if (!(bench_.apb_read(BC_CFG_INJECT) >> 31)) return;
    bench_.check(false, "INJECT still armed after the write to bank %u", target.bank());
  }

  // five writes to other rows of the bank push the target out of the forwarding window
  void evict(const Target &target) {
    unsigned found = 0;
    for (unsigned file = 0; file < NUM_FILES && found < 5; ++file) {
      if (file == target.file || bank_of(file) != target.bank()) continue;
      bench_.rg_write_now(file, toggle_[target.bank()] ? 0x038 : 0x030, 1 + found);
      ++found;
    }
    toggle_[target.bank()] = !toggle_[target.bank()];
  }

  void operate(const Target &target, Kind kind) {
    unsigned file = target.file;
    uint32_t base = 64 * target.word;
    switch (kind) {
      case Kind::Doorbell: bench_.wait(bench_.doorbell(file, base + 7)); break;
      case Kind::ClearPend:
        bench_.rg_write_now(file, BC_RG_CLEAR_PEND, base + 9);
        break;
      case Kind::SetEn:
        bench_.rg_write_now(file, BC_RG_SET_EN, base + 11);
        break;
      case Kind::ClearEn:
        bench_.rg_write_now(file, BC_RG_CLEAR_EN, base + 12);
        break;
      case Kind::WritePend:
        bench_.rg_write_now(file, BC_RG_PENDING(target.word), 0xF0F0);
        break;
      case Kind::WriteEn:
        bench_.rg_write_now(file, BC_RG_ENABLE(target.word), ~0ull);
        break;
      case Kind::Restore:
        bench_.rg_write_now(file, BC_RG_RESTORE(target.word), 0x0F00);
        break;
      case Kind::ReadPend:
        bench_.rg_read_now(file, BC_RG_PENDING(target.word));
        break;
      case Kind::ReadEn:
        bench_.rg_read_now(file, BC_RG_ENABLE(target.word));
        break;
      case Kind::Take:
        bench_.rg_read_now(file, BC_RG_TAKE(target.word));
        break;
      case Kind::Claim:
        bench_.rg_read_now(file, BC_RG_CLAIM);
        break;
      case Kind::Top:
        bench_.rg_read_now(file, BC_RG_TOP);
        break;
      case Kind::Rescan:
        bench_.rg_read_now(file, BC_RG_CLAIM);
        break;
      default: break;
    }
  }

  // the target word holds the best identity, or for a rescan the next best after word 0
  void prepare(const Target &target, Kind kind) {
    unsigned file = target.file;
    for (unsigned word = 0; word < WORDS; ++word) {
      bench_.rg_write(file, BC_RG_PENDING(word), {0}, 3);
      bench_.rg_write(file, BC_RG_ENABLE(word), {~0ull}, 3);
    }
    bench_.rg_write32(file, BC_RG_DELIVER, 1);
    bench_.drain();
    bench_.rg_write_now(file, BC_RG_PENDING(target.word), 0x00FF00FF00FF00FEull);
    if (kind == Kind::Rescan) bench_.wait(bench_.doorbell(file, 1));
  }

  struct Log {
    uint32_t status, loc, ce, ue;
  };
  Log read_log() {
    Log log;
    log.status = bench_.apb_read(BC_CFG_ERR_STATUS);
    log.loc = bench_.apb_read(BC_CFG_ERR_LOC);
    log.ce = bench_.apb_read(BC_CFG_ERR_CE_COUNT);
    log.ue = bench_.apb_read(BC_CFG_ERR_UE_COUNT);
    return log;
  }

  // after a sweep read every error must be logged exactly once
  void check_logged(const Target &target, bool enable_word, bool two, const char *what) {
    bench_.drain();
    evict(target);
    bench_.rg_read_now(target.file, BC_RG_PENDING(target.word));
    Log log = read_log();
    uint32_t expected_loc = target.row() | (target.bank() << 10) | (enable_word ? 1u << 13 : 0) |
                            (two ? 1u << 14 : 0) | (1u << 31);
    bench_.check(log.ce == (two ? 0u : 1u) && log.ue == (two ? 1u : 0u),
                 "%s: ERR_CE_COUNT %u ERR_UE_COUNT %u", what, log.ce, log.ue);
    bench_.check(log.loc == expected_loc, "%s: ERR_LOC 0x%08x, expected 0x%08x", what, log.loc,
                 expected_loc);
    bench_.check(log.status == (two ? 2u : 1u), "%s: ERR_STATUS 0x%x", what, log.status);
    bool irq = two && irq_enabled;
    bench_.check(bench_.top->o_err_irq == irq, "%s: o_err_irq %u", what, bench_.top->o_err_irq);
  }

 private:
  Bench &bench_;
  std::array<bool, NUM_BANKS> toggle_{};
};

Target pick_target(Bench &bench, Kind kind) {
  Target target;
  target.file = unsigned(bench.rng() % NUM_FILES);
  target.word = kind == Kind::Rescan ? 1 + unsigned(bench.rng() % (WORDS - 1))
                                     : unsigned(bench.rng() % WORDS);
  return target;
}

void run_kinds(Bench &bench, bool two) {
  start(bench, 100);
  tight(bench);
  EccBench ecc(bench);
  bench.apb_write(BC_CFG_ERR_CTRL, 1);
  ecc.irq_enabled = true;
  unsigned cases = 0;

  for (int kind_index = 0; kind_index < int(Kind::Count); ++kind_index) {
    for (bool enable_word : {false, true}) {
      Kind kind = Kind(kind_index);
      Target target = pick_target(bench, kind);
      ecc.prepare(target, kind);
      ecc.clear_log();

      unsigned base = enable_word ? 72 : 0;
      unsigned span = 72;
      unsigned first = base + unsigned(bench.rng() % span);
      unsigned second = base + (first - base + 1 + unsigned(bench.rng() % (span - 1))) % span;
      ecc.corrupt(target, first, second, two);
      ecc.evict(target);
      ecc.operate(target, kind);
      // writes are answered once queued, so this first look may come before the row is read
      bench.drain();
      EccBench::Log log = ecc.read_log();
      bench.note("%-13s %s word, bits %u%s%u: ERR_STATUS %u ERR_CE_COUNT %u ERR_UE_COUNT %u",
                 kind_name(kind), enable_word ? "enable" : "pending", first, two ? "," : " ",
                 two ? second : first, log.status, log.ce, log.ue);

      char what[96];
      std::snprintf(what, sizeof what, "%s, %s word", kind_name(kind),
                    enable_word ? "enable" : "pending");
      ecc.check_logged(target, enable_word, two, what);
      for (unsigned slot : {target.file}) {
        bench.rg_read_now(slot, BC_RG_TOP);
        bench.rg_read(slot, BC_RG_PENDING(0), 15, 3);
        bench.rg_read(slot, BC_RG_ENABLE(0), 15, 3);
      }
      bench.drain();
      ++cases;
    }
  }
  bench.note("%u injected %s-bit errors, each logged once", cases, two ? "double" : "single");
}

}  // namespace

BC_TEST(ecc_single, 1000000) { run_kinds(bench, false); }

BC_TEST(ecc_double, 1000000) { run_kinds(bench, true); }

// a double-bit error read twice is logged once
BC_TEST(ecc_double_twice, 300000) {
  start(bench, 100);
  tight(bench);
  EccBench ecc(bench);
  for (int round = 0; round < 6; ++round) {
    Target target = pick_target(bench, Kind::ReadEn);
    bool enable_word = round % 2;
    ecc.prepare(target, Kind::ReadEn);
    ecc.clear_log();
    unsigned base = enable_word ? 72 : 0;
    ecc.corrupt(target, base + 3, base + 40, true);
    for (int reads = 0; reads < 2; ++reads) {
      ecc.evict(target);
      ecc.operate(target, round < 2 ? Kind::Top : (enable_word ? Kind::ReadEn : Kind::ReadPend));
    }
    ecc.check_logged(target, enable_word, true, "double-bit error read twice");
  }
  bench.note("6 double-bit errors read twice and once more, counted once");
}

// an error written into a row that the next operation takes from the forwarding window
BC_TEST(ecc_forward, 300000) {
  start(bench, 100);
  tight(bench);
  EccBench ecc(bench);
  unsigned detected = 0;
  for (int round = 0; round < 8; ++round) {
    Target target = pick_target(bench, Kind::SetEn);
    ecc.prepare(target, Kind::SetEn);
    ecc.clear_log();
    unsigned bit = round % 2 ? 72 + unsigned(bench.rng() % 72) : unsigned(bench.rng() % 72);

    // arm, then back-to-back operations on the row so the second one is forwarded
    bench.apb_write(BC_CFG_INJECT, bit | (target.bank() << 16) | (1u << 31));
    TxnPtr first = bench.rg_write32(target.file, BC_RG_CLEAR_EN, 64 * target.word + 40);
    TxnPtr second = bench.doorbell(target.file, 64 * target.word + 41);
    TxnPtr third = bench.rg_read(target.file, BC_RG_PENDING(target.word), 0, 3);
    bench.wait(first);
    bench.wait(second);
    bench.wait(third);
    bench.drain();
    EccBench::Log log = ecc.read_log();
    detected += log.ce;

    // whatever reached the SRAM last is read back, and any error is counted at most once
    ecc.evict(target);
    bench.rg_read_now(target.file, BC_RG_PENDING(target.word));
    bench.rg_read_now(target.file, BC_RG_ENABLE(target.word));
    ecc.evict(target);
    bench.rg_read_now(target.file, BC_RG_PENDING(target.word));
    EccBench::Log after = ecc.read_log();
    bench.check(after.ce <= 1 && after.ue == 0, "forwarded row: ERR_CE_COUNT %u ERR_UE_COUNT %u",
                after.ce, after.ue);
    bench.note("bit %3u under forwarding: %u corrected while forwarded, %u in all", bit, log.ce,
               after.ce);
  }
  bench.note("8 single-bit errors in rows under forwarding");
}

// a corrected row taken by a second doorbell one, two or three cycles behind the first
BC_TEST(ecc_forward_stage, 600000) {
  start(bench, 100);
  tight(bench);
  EccBench ecc(bench);

  // Keep the bank clocks running, because a restart could close up the two doorbells in
  // the bank queue. A bank restarted by the preparation below then never stops again.
  bench.apb_write(BC_CFG_BANK_IDLE, 0);

  const uint64_t clear_word = 0x00FF00FF00FF00FEull;
  unsigned cases = 0;
  for (int round = 0; round < 4; ++round) {
    for (unsigned gap = 1; gap <= 3; ++gap) {
      Target target = pick_target(bench, Kind::SetEn);
      ecc.prepare(target, Kind::SetEn);
      ecc.clear_log();
      bool enable_word = (round + gap) % 2;
      unsigned bit = (enable_word ? 72 : 0) + unsigned(bench.rng() % 72);

      // two identities whose pending bits are clear
      std::vector<unsigned> free_bits;
      for (unsigned index = 1; index < 64; ++index)
        if (!((clear_word >> index) & 1)) free_bits.push_back(index);
      unsigned first_bit = free_bits[bench.rng() % free_bits.size()];
      unsigned second_bit = first_bit;
      while (second_bit == first_bit) second_bit = free_bits[bench.rng() % free_bits.size()];
      uint32_t first_id = 64 * target.word + first_bit;
      uint32_t second_id = 64 * target.word + second_bit;

      // error left in the SRAM, row out of the window, bank idle
      ecc.corrupt(target, bit, bit, false);
      bench.drain();
      ecc.evict(target);
      bench.drain();
      uint32_t stopped = bench.apb_read(BC_CFG_BANK_STATUS);
      bench.check(!((stopped >> target.bank()) & 1), "bank %u stopped with BANK_IDLE 0",
                  target.bank());
      bench.step(20);

      uint64_t at = bench.cycle + 2;
      TxnPtr first = bench.doorbell(target.file, first_id, at);
      TxnPtr second = bench.doorbell(target.file, second_id, at + gap);
      bench.wait(first);
      bench.wait(second);
      bench.drain();
      bench.check(second->addr_cycle - first->addr_cycle == gap,
                  "gap %u: doorbell addresses accepted in cycles %llu and %llu", gap,
                  (unsigned long long)first->addr_cycle, (unsigned long long)second->addr_cycle);
      bench.check(first->last_data_cycle == first->addr_cycle &&
                      second->last_data_cycle == second->addr_cycle,
                  "gap %u: doorbell data accepted in cycles %llu and %llu", gap,
                  (unsigned long long)first->last_data_cycle,
                  (unsigned long long)second->last_data_cycle);
      bench.check(first->resp == RESP_OKAY && second->resp == RESP_OKAY,
                  "gap %u: doorbell responses %u and %u", gap, first->resp, second->resp);

      // Doorbells are answered once queued, so wait for both to execute before the log is read.
      bench.step(40);

      // one corrected row, counted once
      EccBench::Log log = ecc.read_log();
      uint32_t expected_loc = target.row() | (target.bank() << 10) |
                              (enable_word ? 1u << 13 : 0) | (1u << 31);
      bench.check(log.ce == 1 && log.ue == 0, "gap %u, bit %u: ERR_CE_COUNT %u ERR_UE_COUNT %u",
                  gap, bit, log.ce, log.ue);
      bench.check(log.status == 1, "gap %u, bit %u: ERR_STATUS 0x%x", gap, bit, log.status);
      bench.check(log.loc == expected_loc, "gap %u, bit %u: ERR_LOC 0x%08x, expected 0x%08x", gap,
                  bit, log.loc, expected_loc);

      // both identities pending, and the row reads clean from the SRAM
      ecc.evict(target);
      bench.drain();
      uint64_t pending = bench.rg_read_now(target.file, BC_RG_PENDING(target.word));
      uint64_t expected = clear_word | (1ull << first_bit) | (1ull << second_bit);
      bench.check(pending == expected, "gap %u: PENDING[%u] 0x%016llx, expected 0x%016llx", gap,
                  target.word, (unsigned long long)pending, (unsigned long long)expected);
      bench.rg_read_now(target.file, BC_RG_ENABLE(target.word));
      EccBench::Log after = ecc.read_log();
      bench.check(after.ce == 1 && after.ue == 0,
                  "gap %u, bit %u: row read again, ERR_CE_COUNT %u ERR_UE_COUNT %u", gap, bit,
                  after.ce, after.ue);

      bench.note("gap %u, bit %3u, identities %u and %u: ERR_CE_COUNT %u, %u after a fresh read",
                 gap, bit, first_id, second_id, log.ce, after.ce);
      ++cases;
    }
  }
  bench.note("%u corrected rows with a second doorbell 1 to 3 cycles behind", cases);
}

}  // namespace bc
