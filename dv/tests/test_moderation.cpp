#include <algorithm>
#include <string>

#include "bc_model.h"
#include "common.h"

namespace bc {

namespace {

// Records the first cycle in which a line is at the level from construction on. It keeps
// recording while the test waits on a write, because the line can change before the write ends.
class LineWatch {
 public:
  LineWatch(Bench &bench, unsigned slot, bool level = true) : bench_(bench) {
    if (bench.irq(slot) == level) first_ = bench.cycle;
    bench.monitors.push_back([this, slot, level](uint64_t cycle) {
      if (first_ == 0 && bench_.irq(slot) == level) first_ = cycle;
    });
  }
  LineWatch(const LineWatch &) = delete;
  LineWatch &operator=(const LineWatch &) = delete;
  ~LineWatch() { bench_.monitors.pop_back(); }

  // waits up to limit more cycles, 0 if the level was never seen
  uint64_t first(uint64_t limit) {
    for (uint64_t n = 0; n <= limit && first_ == 0; ++n) bench_.step();
    return first_;
  }

 private:
  Bench &bench_;
  uint64_t first_ = 0;
};

// the test drives the design and the reference model with the same operations
struct Moderated {
  Bench &bench;
  Model model;

  explicit Moderated(Bench &bench_in) : bench(bench_in), model(built_size()) {}

  void moderate(unsigned file, unsigned urgency, unsigned count, unsigned timer) {
    const uint32_t value = ModerationSettings{urgency, count, timer}.to_register();
    bench.check(bench.apb_write(uint16_t(BC_CFG_MODERATION(file)), value),
                "MODERATION[%u] write of 0x%08x refused", file, value);
    model.apb_write(BC_CFG_MODERATION(file), value);
  }

  uint64_t moderate_posted(unsigned file, unsigned urgency, unsigned count, unsigned timer) {
    const uint32_t value = ModerationSettings{urgency, count, timer}.to_register();
    ApbPtr txn = bench.apb_post(true, uint16_t(BC_CFG_MODERATION(file)), value);
    bench.wait(txn);
    bench.check(!txn->slverr, "MODERATION[%u] write refused", file);
    model.apb_write(BC_CFG_MODERATION(file), value);
    return txn->done_cycle;
  }

  void prescale(uint32_t value) {
    bench.check(bench.apb_write(uint16_t(BC_CFG_MOD_PRESCALE), value), "MOD_PRESCALE refused");
    model.apb_write(BC_CFG_MOD_PRESCALE, value);
  }

  // returns the cycle in which both handshakes of the write have completed
  uint64_t write(unsigned slot, uint32_t offset, uint64_t value) {
    const bool wide = offset >= BC_RG_PENDING(0);
    TxnPtr txn = wide ? bench.rg_write(slot, offset, {value}, 3)
                      : bench.rg_write32(slot, offset, uint32_t(value));
    bench.run_until([&] { return txn->addr_done && txn->data_done; }, 500,
                    "register write accepted");
    model.register_write(AddrPhase{slot * BC_PAGE_BYTES + offset, 0, wide ? 3u : 2u, 1},
                         {WriteBeat{value, wide ? 0xFFu : 0x0Fu}});
    const uint64_t accepted = std::max(txn->addr_cycle, txn->last_data_cycle);
    bench.wait(txn);
    return accepted;
  }

  uint64_t ring(unsigned file, uint32_t identity) {
    TxnPtr set = bench.doorbell(file, identity);
    bench.run_until([&] { return set->addr_done && set->data_done; }, 500, "doorbell accepted");
    model.set(file, identity);
    return std::max(set->addr_cycle, set->last_data_cycle);
  }

  uint32_t claim(unsigned slot) {
    TxnPtr txn = bench.rg_read(slot, BC_RG_CLAIM);
    bench.wait(txn);
    std::vector<uint64_t> expected;
    model.register_read(AddrPhase{slot * BC_PAGE_BYTES + BC_RG_CLAIM, 0, 2, 1}, expected);
    const uint32_t value = uint32_t(txn->rdata[0]);
    bench.check(value == uint32_t(expected[0]), "slot %u: CLAIM 0x%08x, the model expects 0x%08x",
                slot, value, uint32_t(expected[0]));
    return value;
  }

  void empty(unsigned slot) {
    for (int n = 0; n < 40 && claim(slot) != 0; ++n) {
    }
    bench.check(model.top(model.file_in_slot(slot)) == 0, "slot %u not emptied by claims", slot);
  }

  void prepare(unsigned file, bool enable = true, bool deliver = true) {
    std::vector<uint64_t> ones(WORDS, enable ? ~0ull : 0ull);
    TxnPtr txn = bench.rg_write(file, BC_RG_ENABLE(0), ones, 3);
    bench.wait(txn);
    std::vector<WriteBeat> beats(WORDS, WriteBeat{enable ? ~0ull : 0ull, 0xFF});
    model.register_write(AddrPhase{file * BC_PAGE_BYTES + BC_RG_ENABLE(0), WORDS - 1, 3, 1}, beats);
    write(file, BC_RG_DELIVER, deliver ? 1 : 0);
    bench.drain();
  }

  // first cycle in which the line is seen high, or 0 within the limit
  uint64_t rise(unsigned slot, uint64_t limit) {
    for (uint64_t n = 0; n <= limit; ++n) {
      if (bench.irq(slot)) return bench.cycle;
      bench.step();
    }
    return 0;
  }

  uint64_t fall(unsigned slot, uint64_t limit) {
    for (uint64_t n = 0; n <= limit; ++n) {
      if (!bench.irq(slot)) return bench.cycle;
      bench.step();
    }
    return 0;
  }

  bool stays(unsigned slot, bool level, uint64_t cycles) {
    for (uint64_t n = 0; n < cycles; ++n) {
      if (bench.irq(slot) != level) return false;
      bench.step();
    }
    return bench.irq(slot) == level;
  }
};

// SET_PEND writes to a list of files, kept a few deep on the register port
class PendStream : public Agent {
 public:
  PendStream(Bench &bench, const std::vector<unsigned> &files) : bench_(bench), files_(files) {}
  void drive(uint64_t cycle) override {
    if (!enabled || bench_.rg.writes_open() - bench_.rg.writes_unanswered() >= 4) return;
    const unsigned file = files_[bench_.rng() % files_.size()];
    bench_.rg_write32(file, BC_RG_SET_PEND, uint32_t(1 + bench_.rng() % (NUM_IDS - 1)));
    ++writes;
  }

  bool enabled = false;
  uint64_t writes = 0;

 private:
  Bench &bench_;
  std::vector<unsigned> files_;
};

}  // namespace

// count release, exact in a quiet bank and with merged sets in a backed-up one
BC_TEST(mod_count, 2000000) {
  start(bench, 100);
  tight(bench);
  Moderated test(bench);
  unsigned exact = 0;

  // quiet bank
  for (unsigned count : {1u, 2u, 5u, 15u}) {
    const unsigned file = fold(40 + count);
    test.prepare(file);
    test.moderate(file, 0, count, 0);
    for (unsigned n = 1; n < count; ++n) {
      test.ring(file, 200 + n);
      bench.drain();
    }
    bench.check(!test.model.line(file), "model releases file %u early", file);
    bench.check(test.stays(file, false, 300), "file %u released after %u of %u sets", file,
                count - 1, count);
    const uint64_t accepted = test.ring(file, 700);
    bench.check(test.model.line(file), "model holds file %u at its count", file);
    const uint64_t high = test.rise(file, 100);
    bench.check(high != 0 && high <= accepted + LINE_BOUND_CYCLES,
                "file %u: COUNT %u reached at cycle %llu, line high at %llu", file, count,
                (unsigned long long)accepted, (unsigned long long)high);
    ++exact;
    test.empty(file);
    bench.check(test.fall(file, 64) != 0, "file %u line stays high with nothing pending", file);
  }

  // a burst to one row behind a backlog in the same bank
  MeshMaster mesh(bench);
  mesh.rate_pct = 100;
  mesh.backlog = 8;
  const unsigned bank = 3 % NUM_BANKS;
  const BankSplit split = split_bank(bank, 30, 8);
  const unsigned target = split.own[20 % split.own.size()];
  const std::vector<unsigned> &others = split.backlog;
  mesh.pick_file = [&] { return others[bench.rng() % others.size()]; };
  bench.agents = {&mesh};
  test.prepare(target);
  for (unsigned count : {4u, 9u, 15u}) {
    for (unsigned size : {count - 1, count}) {
      test.moderate(target, 0, count, 0);
      mesh.enabled = true;
      bench.step(60);
      std::vector<TxnPtr> burst;
      for (unsigned n = 0; n < size; ++n) {
        const uint32_t identity = 128 + unsigned(bench.rng() % 8);
        burst.push_back(bench.doorbell(target, identity));
        test.model.set(target, identity);
      }
      for (auto &txn : burst) bench.wait(txn);
      bench.step(40);
      mesh.enabled = false;
      bench.drain();
      const bool released = size >= count;
      bench.check(test.model.line(target) == released, "model line of file %u after %u of %u sets",
                  target, size, count);
      if (released) {
        bench.check(test.rise(target, 200) != 0,
                    "file %u held after a merged burst of %u sets with COUNT %u", target, size,
                    count);
      } else {
        bench.check(test.stays(target, false, 300),
                    "file %u released after a merged burst of %u sets with COUNT %u", target, size,
                    count);
        const uint64_t accepted = test.ring(target, 150);
        const uint64_t high = test.rise(target, 100);
        bench.check(high != 0 && high <= accepted + LINE_BOUND_CYCLES,
                    "file %u: set %u of %u at cycle %llu, line high at %llu", target, count,
                    count, (unsigned long long)accepted, (unsigned long long)high);
      }
      ++exact;
      test.empty(target);
      bench.check(test.fall(target, 64) != 0, "file %u line stays high after its claims", target);
    }
  }
  bench.agents.clear();
  bench.drain();
  bench.note("%u count releases at exactly COUNT sets, 6 of them after merged bursts behind a "
             "backlog in bank %u",
             exact, bank);
}

// timer release against both edges of the bound, at several prescaler settings
BC_TEST(mod_timer, 3000000) {
  start(bench, 100);
  tight(bench);
  Moderated test(bench);
  struct Case {
    uint32_t prescale;
    unsigned timer;
  };
  const Case cases[] = {{0, 1}, {0, 7}, {3, 4}, {9, 3}, {15, 2}, {63, 2}, {1, 40}};
  uint64_t earliest_margin = UINT64_MAX;
  uint64_t latest_margin = UINT64_MAX;
  unsigned rounds = 0;

  for (const Case &each : cases) {
    test.prescale(each.prescale);
    for (unsigned round = 0; round < 6; ++round) {
      const unsigned file = unsigned(bench.rng() % NUM_FILES);
      test.prepare(file);
      test.moderate(file, 0, 0, each.timer);
      bench.step(40 + unsigned(bench.rng() % (2 * (each.prescale + 1))));
      const uint64_t accepted = test.ring(file, 1 + unsigned(bench.rng() % 1023));
      bench.check(!test.model.line(file), "model releases a timer file at once");
      const ReleaseBounds bounds =
          timer_release_bounds(accepted, each.timer, each.prescale, built_size());
      const uint64_t high = test.rise(file, bounds.high_by - bench.cycle + 200);
      bench.check(high > bounds.low_through && high != 0 && high <= bounds.high_by,
                  "file %u PRESCALE %u TIMER %u: doorbell at %llu, line high at %llu, allowed "
                  "%llu to %llu",
                  file, each.prescale, each.timer, (unsigned long long)accepted,
                  (unsigned long long)high, (unsigned long long)(bounds.low_through + 1),
                  (unsigned long long)bounds.high_by);
      if (high != 0) {
        earliest_margin = std::min(earliest_margin, high - bounds.low_through - 1);
        latest_margin = std::min(latest_margin, bounds.high_by - std::min(high, bounds.high_by));
      }
      ++rounds;
      test.empty(file);
      bench.check(test.fall(file, 64) != 0, "file %u line stays high after its claims", file);
      test.moderate(file, 0, 0, 0);
    }
  }
  test.prescale(0);
  bench.note("%u timer releases within their bounds, closest %llu cycles after the earliest "
             "and %llu before the latest allowed cycle",
             rounds, (unsigned long long)earliest_margin, (unsigned long long)latest_margin);
}

// a held file made deliverable by something other than a doorbell
BC_TEST(mod_openers, 2000000) {
  start(bench, 100);
  tight(bench);
  Moderated test(bench);
  const uint32_t prescale = 7;
  const unsigned timer = 4;
  test.prescale(prescale);
  const char *names[] = {"SET_EN", "THRESHOLD", "DELIVER", "RESTORE", "PENDING"};
  unsigned checked = 0;

  for (unsigned round = 0; round < 20; ++round) {
    const unsigned kind = round % 5;
    const unsigned file = fold(100 + 3 * round);
    const uint32_t identity = 256 + 44;
    test.prepare(file, kind != 0, kind != 2);
    test.moderate(file, 0, 0, timer);

    // make the identity pending without a deliverable state
    switch (kind) {
      case 0:
      case 2:
        test.ring(file, identity);
        break;
      case 1:
        test.write(file, BC_RG_THRESHOLD, 10);
        test.ring(file, identity);
        break;
      default:
        break;
    }
    bench.drain();
    bench.check(test.stays(file, false, 100), "file %u line high before its %s write", file,
                names[kind]);

    LineWatch line(bench, file);
    uint64_t accepted = 0;
    switch (kind) {
      case 0:
        accepted = test.write(file, BC_RG_SET_EN, identity);
        break;
      case 1:
        accepted = test.write(file, BC_RG_THRESHOLD, 0);
        break;
      case 2:
        accepted = test.write(file, BC_RG_DELIVER, 1);
        break;
      case 3:
        accepted = test.write(file, BC_RG_RESTORE(4), 1ull << 44);
        break;
      default:
        accepted = test.write(file, BC_RG_PENDING(4), 1ull << 44);
        break;
    }
    bench.check(test.model.moderation_state(file).window && !test.model.line(file),
                "model: %s write leaves file %u without a held window", names[kind], file);
    const ReleaseBounds bounds = timer_release_bounds(accepted, timer, prescale, built_size());
    const uint64_t high = line.first(bounds.high_by - bench.cycle + 200);
    bench.check(high > bounds.low_through && high != 0 && high <= bounds.high_by,
                "file %u: %s write at %llu, line high at %llu, allowed %llu to %llu", file,
                names[kind], (unsigned long long)accepted, (unsigned long long)high,
                (unsigned long long)(bounds.low_through + 1), (unsigned long long)bounds.high_by);
    ++checked;
    test.empty(file);
    test.fall(file, 64);
  }

  // a RESTORE beat counts as a set
  for (unsigned round = 0; round < 4; ++round) {
    const unsigned file = fold(200 + round);
    test.prepare(file);
    test.moderate(file, 0, 1, 0);
    bench.check(!bench.irq(file), "file %u line high before its RESTORE write", file);
    LineWatch line(bench, file);
    const uint64_t accepted = test.write(file, BC_RG_RESTORE(round), 1ull << 9);
    bench.check(test.model.line(file), "model: RESTORE does not reach COUNT 1");
    const uint64_t high = line.first(100);
    bench.check(high != 0 && high <= accepted + LINE_BOUND_CYCLES,
                "file %u: RESTORE at %llu with COUNT 1, line high at %llu", file,
                (unsigned long long)accepted, (unsigned long long)high);
    ++checked;
  }
  test.prescale(0);
  bench.note("%u windows opened without a doorbell (SET_EN, THRESHOLD, DELIVER, RESTORE and "
             "PENDING writes) released within the timer bound, 4 RESTORE count releases",
             checked - 4);
}

// count only, timer only, both limits, and a file that returns to held
BC_TEST(mod_limits, 3000000) {
  start(bench, 100);
  tight(bench);
  Moderated test(bench);
  const uint32_t prescale = 15;
  test.prescale(prescale);

  // count only: no release by time
  const unsigned count_file = 21;
  test.prepare(count_file);
  test.moderate(count_file, 0, 3, 0);
  test.ring(count_file, 40);
  test.ring(count_file, 41);
  bench.check(test.stays(count_file, false, 3000), "count-only file released with 2 of 3 sets");
  uint64_t accepted = test.ring(count_file, 42);
  uint64_t high = test.rise(count_file, 100);
  bench.check(high != 0 && high <= accepted + LINE_BOUND_CYCLES,
              "count-only file: third set at %llu, line high at %llu", (unsigned long long)accepted,
              (unsigned long long)high);

  // returns to held and opens a new window
  test.empty(count_file);
  bench.check(test.fall(count_file, 64) != 0, "line stays high with the file empty");
  test.ring(count_file, 43);
  bench.check(!test.model.line(count_file), "model: new window released at once");
  bench.check(test.stays(count_file, false, 500), "new window released with one set of three");
  test.ring(count_file, 44);
  accepted = test.ring(count_file, 45);
  high = test.rise(count_file, 100);
  bench.check(high != 0 && high <= accepted + LINE_BOUND_CYCLES,
              "new window: third set at %llu, line high at %llu", (unsigned long long)accepted,
              (unsigned long long)high);
  test.empty(count_file);

  // timer only: sets do not release it
  const unsigned timer_file = 22;
  const unsigned timer = 12;
  test.prepare(timer_file);
  test.moderate(timer_file, 0, 0, timer);
  accepted = test.ring(timer_file, 50);
  const ReleaseBounds bounds = timer_release_bounds(accepted, timer, prescale, built_size());
  for (unsigned n = 0; n < 20; ++n) test.ring(timer_file, 51 + n);
  bench.check(bench.cycle < bounds.low_through, "timer-only sets took too long to send");
  high = test.rise(timer_file, bounds.high_by - bench.cycle + 200);
  bench.check(high > bounds.low_through && high != 0 && high <= bounds.high_by,
              "timer-only file with 21 sets: line high at %llu, allowed %llu to %llu",
              (unsigned long long)high, (unsigned long long)(bounds.low_through + 1),
              (unsigned long long)bounds.high_by);
  test.empty(timer_file);

  // both limits, count first and then timer first
  const unsigned both_file = 23;
  test.prepare(both_file);
  test.moderate(both_file, 0, 3, 200);
  test.ring(both_file, 60);
  test.ring(both_file, 61);
  accepted = test.ring(both_file, 62);
  high = test.rise(both_file, 100);
  bench.check(high != 0 && high <= accepted + LINE_BOUND_CYCLES,
              "both limits, count first: third set at %llu, line high at %llu",
              (unsigned long long)accepted, (unsigned long long)high);
  test.empty(both_file);
  test.fall(both_file, 64);
  test.moderate(both_file, 0, 15, 5);
  accepted = test.ring(both_file, 63);
  const ReleaseBounds both = timer_release_bounds(accepted, 5, prescale, built_size());
  high = test.rise(both_file, both.high_by - bench.cycle + 200);
  bench.check(high > both.low_through && high != 0 && high <= both.high_by,
              "both limits, timer first: line high at %llu, allowed %llu to %llu",
              (unsigned long long)high, (unsigned long long)(both.low_through + 1),
              (unsigned long long)both.high_by);
  test.empty(both_file);
  test.prescale(0);
  bench.note("count-only file held 3,000 cycles with 2 of 3 sets, a second window after the "
             "file returned to held, timer-only file held through 21 sets, both limits");
}

// identities below the urgency mark bypass a held file
BC_TEST(mod_urgency, 1000000) {
  start(bench, 100);
  tight(bench);
  Moderated test(bench);
  const unsigned file = fold(77);
  test.prepare(file);
  test.moderate(file, 100, 15, 0);

  test.ring(file, 500);
  bench.check(test.stays(file, false, 200), "non-urgent identity released a held file");
  uint64_t accepted = test.ring(file, 50);
  uint64_t high = test.rise(file, 100);
  bench.check(test.model.line(file) && high != 0 && high <= accepted + LINE_BOUND_CYCLES,
              "urgent identity 50 at %llu, line high at %llu", (unsigned long long)accepted,
              (unsigned long long)high);

  // the claim leaves identity 500, which is held back again
  LineWatch dropped(bench, file, false);
  TxnPtr claim = bench.rg_read(file, BC_RG_CLAIM);
  bench.wait(claim);
  std::vector<uint64_t> expected;
  test.model.register_read(AddrPhase{file * BC_PAGE_BYTES, 0, 2, 1}, expected);
  bench.check(claim->rdata[0] == expected[0], "CLAIM 0x%08llx, expected 0x%08llx",
              (unsigned long long)claim->rdata[0], (unsigned long long)expected[0]);
  uint64_t low = dropped.first(100);
  bench.check(!test.model.line(file) && low != 0 && low <= claim->addr_cycle + LINE_BOUND_CYCLES,
              "line after the urgent identity was claimed: claim at %llu, low at %llu",
              (unsigned long long)claim->addr_cycle, (unsigned long long)low);

  // URGENCY written above and below the held best
  const uint64_t raised = test.moderate_posted(file, 501, 15, 0);
  high = test.rise(file, 100);
  bench.check(test.model.line(file) && high != 0 && high <= raised + LINE_BOUND_CYCLES,
              "URGENCY 501 written at %llu, line high at %llu", (unsigned long long)raised,
              (unsigned long long)high);
  const uint64_t lowered = test.moderate_posted(file, 500, 15, 0);
  low = test.fall(file, 100);
  bench.check(!test.model.line(file) && low != 0 && low <= lowered + LINE_BOUND_CYCLES,
              "URGENCY 500 written at %llu, line low at %llu", (unsigned long long)lowered,
              (unsigned long long)low);

  // urgent identities on many files, each within the unmoderated bound
  unsigned worst = 0;
  for (unsigned round = 0; round < 32; ++round) {
    const unsigned other = unsigned(bench.rng() % NUM_FILES);
    if (other == file) continue;
    test.prepare(other);
    test.moderate(other, 1023, 15, 4095);
    bench.step(40);
    accepted = test.ring(other, 1 + unsigned(bench.rng() % 1022));
    high = test.rise(other, 100);
    bench.check(high != 0, "urgent identity on file %u never asserted its line", other);
    if (high != 0) worst = std::max(worst, unsigned(high - accepted));
    test.empty(other);
    test.fall(other, 64);
    test.moderate(other, 0, 0, 0);
  }
  bench.measure("worst urgent doorbell-to-line cycles", worst, LINE_BOUND_CYCLES, true);
}

// MODERATION and MOD_PRESCALE written while a window is open
BC_TEST(mod_apb_write, 2000000) {
  start(bench, 100);
  tight(bench);
  Moderated test(bench);

  // a lower count limit releases at once
  const unsigned file = fold(300);
  test.prepare(file);
  test.moderate(file, 0, 4, 0);
  test.ring(file, 9);
  test.ring(file, 10);
  bench.check(test.stays(file, false, 200), "two of four sets released the file");
  uint64_t written = test.moderate_posted(file, 0, 2, 0);
  uint64_t high = test.rise(file, 100);
  bench.check(test.model.line(file) && high != 0 && high <= written + LINE_BOUND_CYCLES,
              "COUNT 2 written at %llu over a count of 2, line high at %llu",
              (unsigned long long)written, (unsigned long long)high);

  // a released file stays released under stricter limits
  test.moderate(file, 0, 15, 4095);
  bench.check(test.model.line(file) && test.stays(file, true, 500),
              "stricter limits held back a released file");
  test.empty(file);
  test.fall(file, 64);

  // a lower timer limit compares the ticks so far
  test.prescale(0);
  test.moderate(file, 0, 0, 4095);
  test.ring(file, 11);
  bench.check(test.stays(file, false, 400), "file released before 4,095 ticks");
  written = test.moderate_posted(file, 0, 0, 100);
  high = test.rise(file, 200);
  const uint64_t limit = written + LINE_BOUND_CYCLES + built_size().files_per_bank();
  bench.check(high != 0 && high <= limit,
              "TIMER 100 written at %llu after 400 ticks, line high at %llu, allowed to %llu",
              (unsigned long long)written, (unsigned long long)high, (unsigned long long)limit);
  test.empty(file);
  test.fall(file, 64);

  // both limits written to 0 release a held file
  test.moderate(file, 0, 15, 0);
  test.ring(file, 12);
  bench.check(test.stays(file, false, 200), "one of fifteen sets released the file");
  written = test.moderate_posted(file, 0, 0, 0);
  high = test.rise(file, 100);
  bench.check(high != 0 && high <= written + LINE_BOUND_CYCLES,
              "limits written to 0 at %llu, line high at %llu", (unsigned long long)written,
              (unsigned long long)high);
  test.empty(file);
  test.fall(file, 64);

  // a new prescaler value applies from the next tick
  const uint32_t slow = 1000;
  test.prescale(slow);
  test.moderate(file, 0, 0, 2);
  test.ring(file, 13);
  ApbPtr fast = bench.apb_post(true, uint16_t(BC_CFG_MOD_PRESCALE), 0);
  bench.wait(fast);
  test.model.apb_write(BC_CFG_MOD_PRESCALE, 0);
  high = test.rise(file, 2 * slow);
  const uint64_t bound = fast->done_cycle + (slow + 1) + 2 + LINE_BOUND_CYCLES +
                         built_size().files_per_bank();
  bench.check(high != 0 && high <= bound,
              "PRESCALE 0 written at %llu over %u, line high at %llu, allowed to %llu",
              (unsigned long long)fast->done_cycle, slow, (unsigned long long)high,
              (unsigned long long)bound);
  test.empty(file);

  // read back
  bool slverr = false;
  const uint32_t value = bench.apb_read(uint16_t(BC_CFG_MODERATION(file)), &slverr);
  bench.check(!slverr && value == test.model.moderation(file).to_register(),
              "MODERATION[%u] read 0x%08x, expected 0x%08x", file, value,
              test.model.moderation(file).to_register());
  bench.check(bench.apb_read(uint16_t(BC_CFG_MOD_PRESCALE)) == 0, "MOD_PRESCALE read back");
  bench.note("lower COUNT, lower TIMER, both limits 0, stricter limits and a lower prescaler "
             "written during open windows, APB wait states up to %u",
             bench.apb.max_waits_seen);
}

// random settings under doorbells and claims, every value from the scoreboard
BC_TEST(mod_random, 3000000) {
  start(bench, 70);
  const unsigned wanted = 24;
  const unsigned count = std::min(wanted, NUM_FILES);
  std::vector<unsigned> files;
  while (files.size() < count) {
    const unsigned file = unsigned(bench.rng() % NUM_FILES);
    if (std::find(files.begin(), files.end(), file) == files.end()) files.push_back(file);
  }
  enable_slots(bench, files);
  bench.apb_write(uint16_t(BC_CFG_MOD_PRESCALE), 3);
  auto random_settings = [&](unsigned file) {
    const unsigned urgency = bench.rng() % 3 == 0 ? unsigned(bench.rng() % 300) : 0;
    const unsigned limit = unsigned(bench.rng() % 16);
    const unsigned timer = bench.rng() % 3 == 0 ? 0 : unsigned(1 + bench.rng() % 40);
    bench.apb_post(true, uint16_t(BC_CFG_MODERATION(file)),
                   ModerationSettings{urgency, limit, timer}.to_register());
  };
  for (unsigned file : files) random_settings(file);
  bench.drain();

  MeshMaster mesh(bench);
  mesh.enabled = true;
  // fewer files take the same load each as at full size
  mesh.rate_pct = int(30 * count / wanted);
  mesh.pick_file = [&] { return files[bench.rng() % files.size()]; };
  CoreClaimer cores(bench);
  cores.enabled = true;
  cores.per_mille = 60 * count / wanted;
  cores.max_per_slot = 2;
  cores.slot_filter = [&](unsigned slot) {
    return std::find(files.begin(), files.end(), slot) != files.end();
  };
  RemoteMesh remote(bench, mesh);
  bench.agents = {&mesh, &remote, &cores};

  unsigned writes = 0;
  for (unsigned round = 0; round < 60; ++round) {
    bench.step(300 + unsigned(bench.rng() % 300));
    random_settings(files[bench.rng() % files.size()]);
    if (round % 10 == 0)
      bench.apb_post(true, uint16_t(BC_CFG_MOD_PRESCALE), unsigned(bench.rng() % 8));
    if (round % 7 == 0)
      for (unsigned file : files) bench.apb_post(false, uint16_t(BC_CFG_MODERATION(file)));
    ++writes;
  }
  mesh.enabled = false;
  cores.enabled = false;
  bench.drain();

  // with moderation off every line must settle on its file's state
  for (unsigned file : files) bench.apb_post(true, uint16_t(BC_CFG_MODERATION(file)), 0);
  bench.drain();
  bench.step(400);
  cores.enabled = true;
  cores.per_mille = 500;
  bench.step(4000);
  cores.enabled = false;
  bench.drain();
  bench.step(200);
  bench.agents.clear();
  bench.note("%llu doorbells and %llu claims on %u moderated files, %u setting changes",
             (unsigned long long)mesh.doorbells, (unsigned long long)cores.claims, count, writes);
}


// a masked identity set next to the enabled one of its word, in a quiet and in a backed-up bank
BC_TEST(mod_masked_merge, 2000000) {
  start(bench, 100);
  tight(bench);
  Moderated test(bench);
  const uint32_t masked = 6, enabled = 5;
  const unsigned count = 3;
  auto hold = [&](unsigned file) {
    test.prepare(file, false);
    test.write(file, BC_RG_SET_EN, enabled);
    test.moderate(file, 0, count, 0);
  };

  // quiet bank: the masked sets execute while the window is closed
  const unsigned quiet = fold(90);
  hold(quiet);
  for (int n = 0; n < 2; ++n) {
    test.ring(quiet, masked);
    bench.drain();
    bench.step(70);
  }
  bench.check(!test.model.moderation_state(quiet).window, "model opened a window on masked sets");
  bench.check(test.stays(quiet, false, 100), "file %u line high with only masked identities",
              quiet);
  test.ring(quiet, enabled);
  bench.check(test.model.moderation_state(quiet).sets == 1 && !test.model.line(quiet),
              "model: window of file %u opened with %u sets", quiet,
              test.model.moderation_state(quiet).sets);
  bench.check(test.stays(quiet, false, 300), "file %u released by the set that opened its window",
              quiet);

  // masked sets count once the window is open
  test.ring(quiet, masked);
  bench.check(test.stays(quiet, false, 300), "file %u released at 2 of %u sets", quiet, count);
  uint64_t accepted = test.ring(quiet, masked);
  bench.check(!bench.irq(quiet), "file %u line high when its third set was accepted", quiet);
  bench.check(test.model.line(quiet), "model holds file %u at its count", quiet);
  uint64_t high = test.rise(quiet, 100);
  bench.check(high != 0 && high <= accepted + LINE_BOUND_CYCLES,
              "file %u: masked set reached COUNT at cycle %llu, line high at %llu", quiet,
              (unsigned long long)accepted, (unsigned long long)high);
  test.empty(quiet);
  bench.check(test.fall(quiet, 64) != 0, "file %u line stays high after its claims", quiet);

  // backed-up bank: the three sets may merge, so the count at the opening is 1 to 3
  MeshMaster mesh(bench);
  mesh.rate_pct = 100;
  mesh.backlog = 8;
  const unsigned bank = 5 % NUM_BANKS;
  const BankSplit split = split_bank(bank, 30, 8);
  const std::vector<unsigned> &others = split.backlog;
  mesh.pick_file = [&] { return others[bench.rng() % others.size()]; };
  bench.agents = {&mesh};
  unsigned opened_with[count + 1] = {};
  for (unsigned round = 0; round < 6; ++round) {
    const unsigned file = split.own[(10 + round) % split.own.size()];
    hold(file);
    mesh.enabled = true;
    bench.step(60);
    std::vector<TxnPtr> burst;
    for (uint32_t identity : {masked, masked, enabled}) {
      burst.push_back(bench.doorbell(file, identity));
      test.model.set(file, identity);
    }
    for (auto &txn : burst) bench.wait(txn);
    bench.step(40);
    mesh.enabled = false;
    bench.drain();
    bench.step(100);

    // a count window without a timer changes only with a set
    const bool level = bench.irq(file);
    bench.check(test.stays(file, level, 300), "file %u line changed with no set", file);
    unsigned sets = count;
    while (!bench.irq(file) && sets > 1) {
      --sets;
      accepted = test.ring(file, masked);
      bench.check(!bench.irq(file), "file %u line high when a set was accepted", file);
      high = test.rise(file, 100);
      if (high != 0) {
        bench.check(high <= accepted + LINE_BOUND_CYCLES,
                    "file %u: set at cycle %llu, line high at %llu", file,
                    (unsigned long long)accepted, (unsigned long long)high);
        break;
      }
    }
    bench.check(bench.irq(file), "file %u held after %u quiet sets behind the merged burst", file,
                count - 1);
    if (bench.irq(file)) ++opened_with[sets];
    test.empty(file);
    bench.check(test.fall(file, 64) != 0, "file %u line stays high after its claims", file);
  }
  bench.agents.clear();
  bench.drain();
  bench.note("quiet bank: window opened with 1 set and released by the second masked set after "
             "it; backed-up bank, count at the opening 3/2/1: %u/%u/%u of 6",
             opened_with[3], opened_with[2], opened_with[1]);
}

// MOD_PRESCALE raised to 1000 while a window with TIMER 1 waits for its first tick
BC_TEST(mod_prescale_raise, 4000000) {
  start(bench, 100);
  tight(bench);
  Moderated test(bench);
  const uint32_t raised = 1000;
  const uint64_t files_per_bank = built_size().files_per_bank();
  unsigned strict = 0, loose = 0, loose_fast = 0, before_write = 0;
  uint64_t worst_margin = UINT64_MAX;

  for (uint32_t prescale : {1u, 99u}) {
    for (unsigned round = 0; round < 12; ++round) {
      const unsigned file = fold(140 + 12 * (prescale == 1 ? 0 : 1) + round);
      test.prescale(prescale);
      bench.step(raised + 100);
      test.prepare(file);
      test.moderate(file, 0, 0, 1);
      bench.step(20 + unsigned(bench.rng() % (2 * (prescale + 1))));
      const uint64_t accepted = test.ring(file, 1 + unsigned(bench.rng() % 1023));
      LineWatch line(bench, file);
      const unsigned delay = prescale == 1 ? 2 * round : 16 + unsigned(bench.rng() % 40);
      while (bench.cycle < accepted + delay) bench.step();
      ApbPtr write = bench.apb_post(true, uint16_t(BC_CFG_MOD_PRESCALE), raised);
      bench.wait(write);
      test.model.apb_write(BC_CFG_MOD_PRESCALE, raised);

      // The window has surely opened by A + 16, so from then on its first tick ends the
      // period that was running and comes at the old length. An earlier write may precede
      // the opening, and the first tick can then come one new period later.
      const ReleaseBounds bounds = timer_release_bounds(accepted, 1, prescale, built_size());
      const bool opened = write->done_cycle >= accepted + LINE_BOUND_CYCLES;
      const uint64_t high_by =
          opened ? bounds.high_by
                 : write->done_cycle + MODERATION_WRITE_CYCLES + (prescale + 1) + (raised + 1) +
                       LINE_BOUND_CYCLES + files_per_bank;
      const uint64_t high = line.first(high_by - bench.cycle + 200);
      before_write += high != 0 && high <= write->done_cycle;
      bench.check(high > bounds.low_through && high != 0 && high <= high_by,
                  "file %u PRESCALE %u raised to %u at %llu, doorbell at %llu, line high at %llu, "
                  "allowed %llu to %llu",
                  file, prescale, raised, (unsigned long long)write->done_cycle,
                  (unsigned long long)accepted, (unsigned long long)high,
                  (unsigned long long)(bounds.low_through + 1), (unsigned long long)high_by);
      if (opened) {
        ++strict;
        if (high != 0 && high <= high_by) worst_margin = std::min(worst_margin, high_by - high);
      } else {
        ++loose;
        loose_fast += high != 0 && high <= bounds.high_by;
      }
      test.empty(file);
      bench.check(test.fall(file, 64) != 0, "file %u line stays high after its claims", file);
      test.moderate(file, 0, 0, 0);
    }
  }
  test.prescale(0);
  bench.note("%u raises after the window had surely opened, released at the old period with "
             "%llu cycles to spare at the closest; %u raises within 16 cycles of the doorbell, "
             "%u of them released at the old period; %u lines high before the write completed",
             strict, (unsigned long long)worst_margin, loose, loose_fast, before_write);
}

// MOD_PRESCALE lowered from a long period in its last cycles, and once from the reset value
BC_TEST(mod_prescale_edge, 4000000) {
  start(bench, 100);
  tight(bench);
  Moderated test(bench);
  const uint32_t slow = 1000, fast = 0;
  const uint64_t files_per_bank = built_size().files_per_bank();
  uint64_t closest = UINT64_MAX;
  unsigned edges = 0, kept = 0;

  auto prescale_at = [&](uint64_t target, uint32_t value) {
    while (bench.cycle + 1 < target) bench.step();
    ApbPtr write = bench.apb_post(true, uint16_t(BC_CFG_MOD_PRESCALE), value);
    bench.wait(write);
    test.model.apb_write(BC_CFG_MOD_PRESCALE, value);
    bench.check(write->done_cycle == target, "MOD_PRESCALE %u written at %llu, planned for %llu",
                value, (unsigned long long)write->done_cycle, (unsigned long long)target);
    return write->done_cycle;
  };

  auto release = [&](unsigned file, const ReleaseBounds &bounds, const char *what,
                     uint64_t written, uint64_t accepted) {
    const uint64_t high = test.rise(file, bounds.high_by - bench.cycle + 200);
    bench.check(high > bounds.low_through && high != 0 && high <= bounds.high_by,
                "file %u, %s: MOD_PRESCALE at %llu, doorbell at %llu, line high at %llu, allowed "
                "%llu to %llu",
                file, what, (unsigned long long)written, (unsigned long long)accepted,
                (unsigned long long)high, (unsigned long long)(bounds.low_through + 1),
                (unsigned long long)bounds.high_by);
    test.empty(file);
    bench.check(test.fall(file, 64) != 0, "file %u line stays high after its claims", file);
    test.moderate(file, 0, 0, 0);
    return high;
  };

  // first write after reset
  {
    const unsigned file = fold(7), timer = 2;
    const uint32_t value = 1;
    test.prepare(file);
    test.moderate(file, 0, 0, timer);
    const uint64_t written = prescale_at(bench.cycle + 2, value);
    const uint64_t accepted = test.ring(file, 1 + unsigned(bench.rng() % 1023));
    bench.check(accepted > written && !test.model.line(file), "file %u not held after the write",
                file);
    release(file, timer_release_bounds(accepted, timer, value, built_size()),
            "PRESCALE 0 to 1", written, accepted);
    prescale_at(bench.cycle + 2, fast);
  }

  // Cycles from the write to the last cycle of its period. At -1 the write falls in the
  // first cycle of the next period, so the old length runs once more.
  const int offsets[] = {2, 1, 0, -1};
  for (unsigned round = 0; round < 8; ++round) {
    const int offset = offsets[round % 4];
    const unsigned timer = 1 + round % 2;
    const unsigned periods = 1 + round / 4;
    const unsigned file = fold(160 + 29 * round);
    test.prepare(file);
    test.moderate(file, 0, 0, timer);

    // at PRESCALE 0 every cycle ends a period, so the long periods start right after this write
    const uint64_t start_write = prescale_at(bench.cycle + 2, slow);
    const uint64_t period_end = start_write + periods * (uint64_t{slow} + 1);
    const uint64_t written = prescale_at(uint64_t(int64_t(period_end) - offset), fast);
    const uint64_t accepted = test.ring(file, 1 + unsigned(bench.rng() % 1023));
    bench.check(accepted > written && !test.model.line(file), "file %u not held after the write",
                file);

    const std::string what =
        offset < 0 ? "first cycle of a period"
                   : std::to_string(offset) + " cycles before the end of a period";
    if (offset >= 0) {
      const ReleaseBounds bounds = timer_release_bounds(accepted, timer, fast, built_size());
      const uint64_t high = release(file, bounds, what.c_str(), written, accepted);
      if (high != 0 && high <= bounds.high_by) closest = std::min(closest, bounds.high_by - high);
      ++edges;
    } else {
      // The first tick of the window ends the running period. Its cycle is allowed one cycle
      // either way, because the tick and the last cycle of the period may be counted apart.
      const uint64_t first_tick = period_end + slow + 1;
      const uint64_t rest = uint64_t(timer - 1) * (fast + 1);
      ReleaseBounds bounds;
      bounds.low_through = first_tick - 1 + rest;
      bounds.high_by = first_tick + 1 + rest + LINE_BOUND_CYCLES + files_per_bank;
      release(file, bounds, what.c_str(), written, accepted);
      ++kept;
    }
  }
  bench.note("%u writes in the last three cycles of a %u-cycle period released within the bound "
             "of PRESCALE %u, closest %llu cycles before the latest allowed; %u writes in the "
             "first cycle kept the old length once more",
             edges, slow + 1, fast, (unsigned long long)closest, kept);
}

// Count, timer and urgent releases of a held file, in 24 rounds, while other
// traffic keeps its bank busy. Each release is due by the bound of
// Moderation plus the set's wait in its port and queue_wait cycles.
struct BusyBankReleases {
  static constexpr const char *kinds[3] = {"count", "timer", "urgent"};
  double worst_margin[3] = {-1e9, -1e9, -1e9};
  uint64_t latest[3] = {};
  uint64_t longest_port_wait = 0;
  unsigned rounds[3] = {};

  void run(Bench &bench, Moderated &test, unsigned held, unsigned prescale, uint64_t queue_wait,
           unsigned fall_limit, bool check_model) {
    const unsigned files_per_bank = NUM_FILES / NUM_BANKS;
    const uint64_t line_bound = LINE_BOUND_CYCLES + files_per_bank - 1;
    for (unsigned round = 0; round < 24; ++round) {
      const unsigned kind = round % 3;
      const unsigned count = 2 + unsigned(bench.rng() % 5);
      const unsigned timer = 2 + unsigned(bench.rng() % 12);
      const unsigned urgency = 64 + unsigned(bench.rng() % 64);
      if (kind == 0) test.moderate(held, 0, count, 0);
      if (kind == 1) test.moderate(held, 0, 0, timer);
      if (kind == 2) test.moderate(held, urgency, 15, 0);
      bench.step(8);

      // sets to the held file, spread through the other traffic
      const unsigned sets = kind == 0 ? count : 1;
      LineWatch watch(bench, held);
      TxnPtr last;
      for (unsigned n = 0; n < sets; ++n) {
        uint32_t identity = uint32_t(128 + 64 * n + bench.rng() % 64);
        if (kind == 2) identity = uint32_t(1 + bench.rng() % (urgency - 1));
        last = bench.doorbell(held, identity);
        test.model.set(held, identity);
        bench.run_until([&] { return last->addr_done && last->data_done; }, 500,
                        "held set accepted");
        if (n + 1 < sets) {
          bench.check(watch.first(0) == 0, "round %u: file %u released after %u of %u sets", round,
                      held, n + 1, count);
          bench.step(unsigned(bench.rng() % 24));
        }
      }
      const uint64_t accepted = std::max(last->addr_cycle, last->last_data_cycle);
      bench.wait(last);
      const uint64_t answered = last->resp_cycle;
      longest_port_wait = std::max(longest_port_wait, answered - accepted);
      if (check_model && kind != 1)
        bench.check(test.model.line(held), "round %u: the model holds file %u", round, held);

      // early and late side
      uint64_t earliest = accepted + 1;
      uint64_t due = answered + queue_wait + line_bound;
      if (kind == 1) {
        earliest = accepted + uint64_t(timer - 1) * (prescale + 1) + 2;
        due = answered + queue_wait + LINE_BOUND_CYCLES - 1 + uint64_t(timer) * (prescale + 1) +
              2 * files_per_bank;
      }
      if (kind == 2) earliest = 0;
      const uint64_t high = watch.first(due + 200 - bench.cycle);
      bench.check(high != 0 && high >= earliest && high <= due,
                  "round %u (%s release): o_irq[%u] rose at cycle %llu, allowed from %llu to %llu "
                  "(set accepted at %llu, answered at %llu)",
                  round, kinds[kind], held, (unsigned long long)high, (unsigned long long)earliest,
                  (unsigned long long)due, (unsigned long long)accepted,
                  (unsigned long long)answered);
      if (high != 0) {
        worst_margin[kind] = std::max(worst_margin[kind], double(high) - double(due));
        latest[kind] = std::max(latest[kind], high - accepted);
      }
      ++rounds[kind];

      // claims close the window for the next round
      test.empty(held);
      bench.check(test.fall(held, fall_limit) != 0, "round %u: line of file %u stays high", round,
                  held);
      bench.step(100);
    }
  }

  void report(Bench &bench, const char *behind) const {
    for (unsigned kind = 0; kind < 3; ++kind) {
      bench.note("%u %s releases, the line up to %llu cycles after the set, %.0f cycles from its "
                 "bound",
                 rounds[kind], kinds[kind], (unsigned long long)latest[kind], worst_margin[kind]);
      bench.measure(std::string(kinds[kind]) + " release past its bound behind " + behind,
                    worst_margin[kind], 0, true);
    }
  }
};

// A moderated file released by its count, its timer and an urgent identity
// while doorbells and SET_PEND writes to every other file of its bank keep
// the bank busy. The release is due by the bound of Moderation plus the
// set's wait in its port and the queue wait of at most 14 sets ahead of it.
BC_TEST(mod_bank_stream, 4000000) {
  start(bench, 100);
  tight(bench);
  Moderated test(bench);
  const unsigned files_per_bank = NUM_FILES / NUM_BANKS;
  const unsigned bank = unsigned(bench.rng() % NUM_BANKS);
  const unsigned held = files_in_bank(bank, unsigned(bench.rng() % files_per_bank));
  std::vector<unsigned> others;
  for (unsigned index = 0; index < files_per_bank; ++index)
    if (files_in_bank(bank, index) != held) others.push_back(files_in_bank(bank, index));
  enable_slots(bench, others);
  test.prepare(held);
  const unsigned prescale = 3;
  test.prescale(prescale);

  // sets ahead of the held file's set, 2 cycles each
  const uint64_t queue_wait = 14 * 2;

  MeshMaster mesh(bench);
  mesh.rate_pct = 100;
  mesh.backlog = 8;
  mesh.pick_file = [&] { return others[bench.rng() % others.size()]; };
  PendStream pends(bench, others);
  bench.agents = {&mesh, &pends};
  mesh.enabled = true;
  pends.enabled = true;

  // Each ENABLE beat can empty a word, so the scoreboard counts rescans for
  // it. The stream runs until those have left its bounds.
  bench.step(1600);

  BusyBankReleases releases;
  releases.run(bench, test, held, prescale, queue_wait, 200, true);
  mesh.enabled = false;
  pends.enabled = false;
  bench.drain();
  bench.agents.clear();
  test.moderate(held, 0, 0, 0);
  bench.note("%llu doorbells and %llu SET_PEND writes to %zu files of bank %u, up to %llu cycles "
             "from a held file's set to its response",
             (unsigned long long)mesh.doorbells, (unsigned long long)pends.writes, others.size(),
             bank, (unsigned long long)releases.longest_port_wait);
  releases.report(bench, "the stream");
}

// a window left open for thousands of ticks with TIMER 0, then released by a MODERATION write
BC_TEST(mod_long_window, 6000000) {
  start(bench, 100);
  tight(bench);
  Moderated test(bench);
  const uint64_t files_per_bank = built_size().files_per_bank();
  unsigned checked = 0;
  uint64_t longest_open = 0;

  // opens a held window with COUNT 15 and leaves it open for about ticks ticks
  auto open_window = [&](unsigned file, uint32_t prescale, unsigned sets, uint64_t ticks) {
    test.prepare(file);
    test.moderate(file, 0, 15, 0);
    uint64_t opened = 0;
    for (unsigned n = 0; n < sets; ++n) {
      const uint64_t accepted = test.ring(file, 300 + 7 * n);
      if (n == 0) opened = accepted;
      bench.drain();
    }
    bench.check(test.model.moderation_state(file).window && !test.model.line(file),
                "model: file %u not held after %u of 15 sets", file, sets);
    const uint64_t period = uint64_t{prescale} + 1;
    const uint64_t until = opened + ticks * period;
    bench.check(test.stays(file, false, until > bench.cycle ? until - bench.cycle : 0),
                "file %u released during a window with TIMER 0, opened at %llu", file,
                (unsigned long long)opened);
    for (uint64_t n = (bench.cycle - opened) / period; n > 0; --n) test.model.tick();
    longest_open = std::max(longest_open, bench.cycle - opened);
    return opened;
  };

  auto finish = [&](unsigned file) {
    test.empty(file);
    bench.check(test.fall(file, 64) != 0, "file %u line stays high after its claims", file);
    test.moderate(file, 0, 0, 0);
  };

  for (uint32_t prescale : {0u, 1u, 3u}) {
    test.prescale(prescale);

    // TIMER written below the ticks so far, past a 12-bit wrap of the count
    // At PRESCALE 0 two more windows stay open past one and two wraps of a
    // 13-bit count, where a count that wrapped would hold fewer ticks than TIMER.
    const unsigned rounds = prescale == 0 ? 4 : 2;
    for (unsigned round = 0; round < rounds; ++round) {
      const unsigned file = fold(unsigned(bench.rng() % NUM_FILES));
      const uint64_t ticks = round < 2 ? 4096 + 200 + bench.rng() % 600
                                       : (round - 1) * 8192 + 1000 + bench.rng() % 2000;
      open_window(file, prescale, 1 + unsigned(bench.rng() % 10), ticks);
      const unsigned timer = round == 1 ? unsigned(3500 + bench.rng() % 500) : 4095;
      const uint64_t written = test.moderate_posted(file, 0, 15, timer);
      bench.check(test.model.line(file), "model: TIMER %u over %llu ticks holds file %u", timer,
                  (unsigned long long)ticks, file);
      const uint64_t high = test.rise(file, 400);
      const uint64_t limit = written + LINE_BOUND_CYCLES + files_per_bank;
      bench.check(high != 0 && high <= limit,
                  "PRESCALE %u: TIMER %u written at %llu after about %llu ticks, line high at "
                  "%llu, allowed to %llu",
                  prescale, timer, (unsigned long long)written, (unsigned long long)ticks,
                  (unsigned long long)high, (unsigned long long)limit);
      ++checked;
      finish(file);
    }

    // COUNT written at and above the sets so far
    {
      const unsigned file = fold(unsigned(bench.rng() % NUM_FILES));
      const unsigned sets = 2 + unsigned(bench.rng() % 9);
      open_window(file, prescale, sets, 4096 + 300);
      test.moderate(file, 0, sets + 1, 0);
      bench.check(!test.model.line(file) && test.stays(file, false, 300),
                  "PRESCALE %u: COUNT %u over %u sets released file %u", prescale, sets + 1,
                  sets, file);
      const uint64_t written = test.moderate_posted(file, 0, sets, 0);
      bench.check(test.model.line(file), "model: COUNT %u over %u sets holds file %u", sets, sets,
                  file);
      const uint64_t high = test.rise(file, 200);
      bench.check(high != 0 && high <= written + LINE_BOUND_CYCLES,
                  "PRESCALE %u: COUNT %u written at %llu over %u sets, line high at %llu",
                  prescale, sets, (unsigned long long)written, sets, (unsigned long long)high);
      ++checked;
      finish(file);
    }
  }

  // TIMER written above the ticks so far, so the release counts from the opening
  const uint32_t prescale = 15;
  test.prescale(prescale);
  for (unsigned round = 0; round < 2; ++round) {
    const unsigned file = fold(unsigned(bench.rng() % NUM_FILES));
    const uint64_t ticks = 150 + bench.rng() % 100;
    const uint64_t opened = open_window(file, prescale, 3, ticks);
    const unsigned timer = unsigned(ticks + 40 + bench.rng() % 60);
    LineWatch line(bench, file);
    const uint64_t written = test.moderate_posted(file, 0, 15, timer);
    bench.check(!test.model.line(file), "model: TIMER %u releases file %u after %llu ticks", timer,
                file, (unsigned long long)ticks);
    const ReleaseBounds bounds = timer_release_bounds(opened, timer, prescale, built_size());
    const uint64_t high_by =
        std::max(bounds.high_by, written + LINE_BOUND_CYCLES + files_per_bank);
    const uint64_t high = line.first(high_by - bench.cycle + 200);
    bench.check(high > bounds.low_through && high != 0 && high <= high_by,
                "TIMER %u written at %llu into a window opened at %llu, line high at %llu, "
                "allowed %llu to %llu",
                timer, (unsigned long long)written, (unsigned long long)opened,
                (unsigned long long)high, (unsigned long long)(bounds.low_through + 1),
                (unsigned long long)high_by);
    ++checked;
    finish(file);
  }
  test.prescale(0);
  bench.note("%u releases by a MODERATION write into a window open with TIMER 0, the longest "
             "open for %llu cycles",
             checked, (unsigned long long)longest_open);
}

// The same three releases while claims to the other files of the bank keep
// its queue full. Each claim can take the last identity of its word, so the
// queue wait allows each operation ahead 2 cycles, 5 more for a read and two
// rescans of 7 cycles, 21 cycles for each of at most 14 claims.
BC_TEST(mod_claim_stream, 4000000) {
  start(bench, 100);
  tight(bench);
  Moderated test(bench);
  const unsigned files_per_bank = NUM_FILES / NUM_BANKS;
  const unsigned bank = unsigned(bench.rng() % NUM_BANKS);
  const unsigned held = files_in_bank(bank, unsigned(bench.rng() % files_per_bank));
  std::vector<unsigned> others;
  std::vector<bool> claimed(NUM_FILES, false);
  for (unsigned index = 0; index < files_per_bank; ++index) {
    const unsigned file = files_in_bank(bank, index);
    if (file == held) continue;
    others.push_back(file);
    claimed[file] = true;
  }
  enable_slots(bench, others);
  test.prepare(held);
  const unsigned prescale = 3;
  test.prescale(prescale);

  const uint64_t queue_wait = 14 * (2 + 5 + 2 * (2 + 5));

  // one identity in each word of every other file, so most claims empty a word
  for (unsigned file : others)
    for (unsigned word = 0; word < NUM_IDS / 64; ++word)
      bench.doorbell(file, uint32_t(64 * word + 1 + bench.rng() % 63));
  bench.drain();

  MeshMaster mesh(bench);
  mesh.rate_pct = 20;
  mesh.backlog = 4;
  mesh.pick_file = [&] { return others[bench.rng() % others.size()]; };
  CoreClaimer claims(bench);
  claims.per_mille = 1000;
  claims.max_per_slot = 2;
  claims.follow_lines = false;
  claims.slot_filter = [&](unsigned slot) { return claimed[slot]; };
  bench.agents = {&mesh, &claims};
  mesh.enabled = true;
  claims.enabled = true;
  bench.step(400);

  BusyBankReleases releases;
  releases.run(bench, test, held, prescale, queue_wait, 400, false);
  mesh.enabled = false;
  claims.enabled = false;
  bench.drain();
  bench.agents.clear();
  test.moderate(held, 0, 0, 0);
  bench.note("%llu claims and %llu doorbells to %zu files of bank %u, up to %llu cycles from a "
             "held file's set to its response",
             (unsigned long long)claims.claims, (unsigned long long)mesh.doorbells, others.size(),
             bank, (unsigned long long)releases.longest_port_wait);
  releases.report(bench, "claims");
}

}  // namespace bc
