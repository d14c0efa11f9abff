#include <algorithm>
#include <vector>

#include "bc_model.h"
#include "common.h"

namespace bc {

namespace {

constexpr unsigned FILES_PER_BANK = NUM_FILES / NUM_BANKS;

// at most this many other files of the bank are taken ahead of a line change
constexpr uint64_t EVENTS_AHEAD = FILES_PER_BANK - 1;
constexpr uint64_t NEVER = UINT64_MAX;

unsigned local_index(unsigned file) { return file / NUM_BANKS; }

bool guest(unsigned slot) { return slot % FILES_PER_CORE != 0; }

uint64_t accepted_cycle(const AxiTxn &txn) {
  return txn.write ? std::max(txn.addr_cycle, txn.last_data_cycle) : txn.addr_cycle;
}

uint32_t page_of(const AxiTxn &txn) { return txn.addr & ~(BC_PAGE_BYTES - 1); }

// Line changes of a few lower files of one bank, which stay in their reset
// slots. Doorbells and claims flip the rung files, one identity each, and
// THRESHOLD writes of 1 and 0 flip the toggled files, which keep one pending
// identity. TOP reads of the toggled files show when their writes executed.
class LevelStream : public Agent {
 public:
  LevelStream(Bench &bench, std::vector<unsigned> rung, std::vector<unsigned> toggled)
      : bench_(bench), rung_(std::move(rung)), toggled_(std::move(toggled)) {}

  void drive(uint64_t) override {
    if (doorbells && bench_.db.writes_open() - bench_.db.writes_unanswered() < 2) {
      const unsigned file = rung_[sets_++ % rung_.size()];
      ops_.push_back(bench_.doorbell(file, identity(file)));
      doorbell_ops_.push_back(ops_.back());
    }
    if (claims && bench_.rg.reads_open() - bench_.rg.reads_unanswered() < 2) {
      const size_t turn = reads_++ % (rung_.size() + (toggles ? toggled_.size() : 0));
      ops_.push_back(turn < rung_.size()
                         ? bench_.rg_read(rung_[turn], BC_RG_CLAIM)
                         : bench_.rg_read(toggled_[turn - rung_.size()], BC_RG_TOP));
    }
    if (toggles && bench_.rg.writes_open() - bench_.rg.writes_unanswered() < 2) {
      const unsigned file = toggled_[writes_ % toggled_.size()];
      const uint32_t threshold = writes_ / toggled_.size() % 2 ? 0 : 1;
      ops_.push_back(bench_.rg_write32(file, BC_RG_THRESHOLD, threshold));
      ++writes_;
    }
  }

  unsigned identity(unsigned file) const { return 2 + unsigned(file % 64); }

  // The cycle by which an operation of the stream has surely finished, or
  // NEVER. A read has executed when it is answered, and the rescan of a claim
  // ends within the 16-cycle line bound, whose queue wait is over by then. A
  // write has executed once a read of its file is answered whose address came
  // after the write's response.
  uint64_t finished_by(const AxiTxn &txn) const {
    if (!txn.done) return NEVER;
    if (!txn.write)
      return txn.resp_cycle +
             ((txn.addr & (BC_PAGE_BYTES - 1)) == BC_RG_CLAIM ? LINE_BOUND_CYCLES : 0);
    uint64_t by = NEVER;
    for (const TxnPtr &read : ops_)
      if (!read->write && read->done && page_of(*read) == page_of(txn) &&
          read->addr_cycle > txn.resp_cycle)
        by = std::min(by, read->resp_cycle);
    return by;
  }

  // The queue wait that the operations of the stream can cause for a set
  // accepted in cycle accepted and answered in cycle answered: those that may
  // have entered the bank queue before it and may not have finished then. An
  // operation takes 2 cycles, a read 5 more behind another operation of its
  // file, and a claim a rescan for each word of its file at most, each 2
  // cycles and 5 more for a read that waits for it.
  uint64_t wait_ahead(uint64_t accepted, uint64_t answered) const {
    uint64_t wait = 0;
    for (const TxnPtr &txn : ops_) {
      const bool taken = txn->addr_done && (!txn->write || txn->data_done);
      if (!taken || accepted_cycle(*txn) > answered || finished_by(*txn) <= accepted) continue;
      wait += 2;
      if (!txn->write) wait += 5;
      if (!txn->write && (txn->addr & (BC_PAGE_BYTES - 1)) == BC_RG_CLAIM) wait += WORDS * (2 + 5);
    }
    return wait;
  }

  // a doorbell of the stream still open when another was accepted
  bool doorbell_open_at(uint64_t accepted) const {
    for (const TxnPtr &txn : doorbell_ops_)
      if (txn->addr_done && txn->addr_cycle < accepted && (!txn->done || txn->resp_cycle >= accepted))
        return true;
    return false;
  }

  // back to threshold 0 with every file emptied, each claim checked by the scoreboard
  void settle() {
    stop();
    bench_.drain();
    for (unsigned file : toggled_) bench_.rg_write_now(file, BC_RG_THRESHOLD, 0);
    for (unsigned file : rung_) empty(file);
    for (unsigned file : toggled_) empty(file);
    ops_.clear();
    doorbell_ops_.clear();
    writes_ = 0;
  }

  void stop() { doorbells = claims = toggles = false; }

  // Stops the stream and reads every file with TOP once its writes are
  // answered, so that every operation so far is known to have finished.
  void pause() {
    stop();
    bench_.drain();
    for (unsigned file : slots()) ops_.push_back(bench_.rg_read(file, BC_RG_TOP));
    bench_.drain();
    bench_.step(LINE_BOUND_CYCLES);
  }

  // an operation outside the stream on a file of the same bank
  void add(const TxnPtr &txn) { ops_.push_back(txn); }

  std::vector<unsigned> slots() const {
    std::vector<unsigned> all = rung_;
    all.insert(all.end(), toggled_.begin(), toggled_.end());
    return all;
  }

  const std::vector<unsigned> &toggled() const { return toggled_; }

  bool doorbells = false;
  bool claims = false;
  bool toggles = false;

 private:
  void empty(unsigned slot) {
    for (int n = 0; n < 64 && claim_now(bench_, slot) != 0; ++n) {
    }
  }

  Bench &bench_;
  std::vector<unsigned> rung_;
  std::vector<unsigned> toggled_;
  std::vector<TxnPtr> ops_;
  std::vector<TxnPtr> doorbell_ops_;
  uint64_t sets_ = 0;
  uint64_t reads_ = 0;
  uint64_t writes_ = 0;
};

// level changes seen on a group of slots
struct ChangeCount {
  Bench &bench;
  std::vector<unsigned> slots;
  std::vector<bool> level;
  std::vector<uint64_t> cycles;
  std::vector<unsigned> changed;
  uint64_t changes = 0;

  ChangeCount(Bench &bench_in, std::vector<unsigned> slots_in)
      : bench(bench_in), slots(std::move(slots_in)) {
    for (unsigned slot : slots) level.push_back(bench.irq(slot));
  }

  void operator()(uint64_t cycle) {
    for (size_t n = 0; n < slots.size(); ++n)
      if (bench.irq(slots[n]) != level[n]) {
        level[n] = bench.irq(slots[n]);
        cycles.push_back(cycle);
        changed.push_back(slots[n]);
        ++changes;
      }
  }

  // changes seen in cycles from first to last, of slots from low to high
  unsigned between(uint64_t first, uint64_t last, unsigned low = 0,
                   unsigned high = UINT32_MAX) const {
    unsigned count = 0;
    for (size_t n = 0; n < cycles.size(); ++n)
      if (cycles[n] >= first && cycles[n] <= last && changed[n] >= low && changed[n] <= high)
        ++count;
    return count;
  }
};

// first cycle of the latest stretch with a line at a level
struct FirstLevel {
  Bench &bench;
  unsigned slot;
  bool level;
  uint64_t seen = 0;

  void operator()(uint64_t cycle) {
    if (bench.irq(slot) != level)
      seen = 0;
    else if (seen == 0)
      seen = cycle;
  }
};

void prepare(Bench &bench, Model &model, unsigned file) {
  const unsigned slot = model.slot_of(file);
  bench.wait(bench.rg_write(slot, BC_RG_ENABLE(0), std::vector<uint64_t>(WORDS, ~0ull), 3));
  bench.wait(bench.rg_write32(slot, BC_RG_DELIVER, 1));
  for (unsigned word = 0; word < WORDS; ++word)
    model.execute(file, FileOp{OpKind::WriteEn, word, ~0ull});
  model.execute(file, FileOp{OpKind::WriteDeliver, 0, 1});
}

uint64_t at_or_now(uint64_t seen, uint64_t now) { return seen != 0 ? seen : now; }

// first cycle with the line at the level, or 0 past the limit
uint64_t line_seen(Bench &bench, unsigned slot, bool level, uint64_t limit) {
  for (uint64_t n = 0; n <= limit; ++n) {
    if (bench.irq(slot) == level) return bench.cycle;
    bench.step();
  }
  return 0;
}

// Timer windows of the files between the stream and the watched file, timed
// so that their releases come one a cycle in a single comparison sweep and
// add to the stream's changes. A bank takes a doorbell every other cycle at
// best, so the even local files are rung in one sweep period and the odd
// ones in the next with a TIMER one period shorter. Each doorbell goes out
// in the cycle of the file's local index within its period, which lines the
// releases up when the comparisons run in local order.
struct HeldFiles {
  Bench &bench;
  std::vector<unsigned> files;
  unsigned timer;

  void setup(Model &model) {
    for (unsigned file : files) {
      ModerationSettings held;
      held.timer = local_index(file) % 2 ? timer - FILES_PER_BANK : timer;
      bench.check(bench.apb_write(uint16_t(BC_CFG_MODERATION(file)), held.to_register()),
                  "MODERATION of file %u refused", file);
      model.apb_write(BC_CFG_MODERATION(file), held.to_register());
    }
    bench.check(bench.apb_write(BC_CFG_MOD_PRESCALE, 0), "MOD_PRESCALE refused");
    model.apb_write(BC_CFG_MOD_PRESCALE, 0);
  }

  // the doorbells, and then a TOP of each file, which shows that they executed
  std::vector<TxnPtr> open() {
    std::vector<TxnPtr> ops;
    const uint64_t base = bench.cycle + 8;
    for (unsigned odd = 0; odd < 2; ++odd)
      for (unsigned file : files)
        if (local_index(file) % 2 == odd)
          ops.push_back(bench.doorbell(file, 7, base + odd * FILES_PER_BANK + local_index(file)));
    bench.drain();
    for (unsigned file : files) ops.push_back(bench.rg_read(file, BC_RG_TOP));
    bench.drain();
    return ops;
  }

  bool any_line() const {
    for (unsigned file : files)
      if (bench.irq(file)) return true;
    return false;
  }

  // the first release of the sweep
  bool wait_release(uint64_t limit) {
    for (uint64_t n = 0; n < limit && !any_line(); ++n) bench.step();
    return any_line();
  }

  void close() {
    for (unsigned file : files)
      for (int n = 0; n < 4 && claim_now(bench, file) != 0; ++n) {
      }
  }
};

// STATUS.SWAP_BUSY read until it reads 0, the cycle of that read or 0
uint64_t swap_idle(Bench &bench, uint64_t limit) {
  const uint64_t start = bench.cycle;
  while (bench.cycle < start + limit) {
    ApbPtr status = bench.apb_post(false, uint16_t(BC_CFG_STATUS));
    bench.wait(status);
    if (!(status->rdata & BC_STATUS_SWAP_BUSY)) return status->done_cycle;
  }
  return 0;
}

// A swap of local files 0 and 1, held open by late write data, holds back
// the changes that doorbells give their lines, and the doorbell to the last
// file of the bank comes after them. A held file is taken in its turn and
// sends nothing, so the last file waits for each of them once and not for
// the whole swap. In round 1 only local file 0 is rung in the swap, and
// local files 2 and 3 are rung just behind the last file, so their changes
// wait beside its own.
struct HeldSwapRound {
  Bench &bench;
  Model &model;
  std::vector<unsigned> lower;
  unsigned high;
  unsigned parked;

  // the line of the last file past its due cycle, in cycles
  double run(unsigned round) {
    const unsigned first_slot = model.slot_of(lower[0]);
    const unsigned second_slot = model.slot_of(lower[1]);
    auto stalled = std::make_shared<AxiTxn>();
    stalled->write = true;
    stalled->id = uint8_t(bench.rng());
    stalled->addr = parked * BC_PAGE_BYTES + BC_RG_THRESHOLD;
    stalled->data = {0};
    stalled->strb = {0x0F};
    stalled->data_not_before = UINT64_MAX;
    bench.rg.submit(stalled, bench.cycle);
    bench.run_until([&] { return stalled->addr_done; }, 400, "stalled write address");
    ApbPtr swap = bench.apb_post(true, uint16_t(BC_CFG_SWAP),
                                 SwapRequest{first_slot, second_slot}.to_register());
    bench.wait(swap);
    bench.check(!swap->slverr, "round %u: SWAP of %u and %u refused", round, first_slot,
                second_slot);

    // changes held back from the fourth cycle after the transfer
    std::vector<unsigned> held = {lower[0]};
    if (round == 0) held.push_back(lower[1]);
    std::vector<TxnPtr> sets;
    for (unsigned file : held) {
      sets.push_back(bench.doorbell(file, 3, swap->done_cycle + 8));
      model.set(file, 3);
    }
    for (const TxnPtr &txn : sets) bench.wait(txn);
    bench.step(2 * LINE_BOUND_CYCLES);

    // Each file with a change that can wait beside the last file's own is
    // taken ahead of it at most once. The held files are all there are in
    // round 0, and the files rung behind it join them in round 1. The moved
    // file that is not rung changes nothing until the swap ends, long after.
    std::vector<unsigned> behind;
    if (round == 1) behind = {lower[2], lower[3]};
    std::vector<unsigned> ahead = held;
    ahead.insert(ahead.end(), behind.begin(), behind.end());
    std::vector<unsigned> watched;
    for (unsigned file : lower) watched.push_back(model.slot_of(file));
    ChangeCount others(bench, watched);
    bench.monitors.push_back([&](uint64_t cycle) { others(cycle); });

    const unsigned identity = 1 + round;
    TxnPtr set = bench.doorbell(high, identity);
    model.set(high, identity);
    for (unsigned file : behind) {
      sets.push_back(bench.doorbell(file, 4));
      model.set(file, 4);
    }
    bench.run_until([&] { return set->addr_done && set->data_done; }, 200,
                    "doorbell to file accepted");
    const uint64_t accepted = accepted_cycle(*set);
    stalled->data_not_before = accepted + 200;
    const uint64_t due = accepted + LINE_BOUND_CYCLES + ahead.size();
    const uint64_t shown = line_seen(bench, model.slot_of(high), true, 4000);
    const uint64_t seen = shown ? shown : bench.cycle;
    bench.check(shown != 0 && shown <= due,
                "round %u: o_irq[%u] (local file %u of bank %u) %s at cycle %llu, doorbell "
                "accepted at %llu, %zu files can be taken ahead, due by %llu",
                round, model.slot_of(high), FILES_PER_BANK - 1, bank_of(high),
                shown ? "asserted" : "still low", (unsigned long long)seen,
                (unsigned long long)accepted, ahead.size(), (unsigned long long)due);

    // no line of a file outside that count changed meanwhile
    unsigned outside = 0;
    for (size_t n = 0; n < others.cycles.size(); ++n)
      if (others.cycles[n] >= accepted && others.cycles[n] < seen &&
          std::find(ahead.begin(), ahead.end(), model.file_in_slot(others.changed[n])) ==
              ahead.end())
        ++outside;
    bench.check(outside == 0, "round %u: %u line changes of files outside the %zu counted",
                round, outside, ahead.size());
    bench.monitors.pop_back();
    bench.note("round %u: file %u asserted %llu cycles after its doorbell with %zu files that "
               "can be taken ahead, %u line changes of lower files seen meanwhile",
               round, high, (unsigned long long)(seen - accepted), ahead.size(),
               others.between(accepted, seen));

    const uint64_t idle = swap_idle(bench, 2000);
    bench.check(idle != 0, "round %u: swap still busy", round);
    model.apb_write(BC_CFG_SWAP, swap->wdata);
    model.swap_end();
    bench.wait(stalled);
    for (const TxnPtr &txn : sets) bench.wait(txn);
    bench.drain();

    // every rung file emptied through its slot
    std::vector<unsigned> rung = ahead;
    rung.push_back(high);
    for (unsigned file : rung) {
      const unsigned slot = model.slot_of(file);
      for (int n = 0; n < 4; ++n) {
        const uint32_t claimed = claim_now(bench, slot);
        std::vector<uint64_t> expected;
        model.register_read(AddrPhase{slot * BC_PAGE_BYTES + BC_RG_CLAIM, 0, 2, 1}, expected);
        bench.check(claimed == uint32_t(expected[0]),
                    "round %u: CLAIM of slot %u 0x%08x, expected 0x%08x", round, slot, claimed,
                    uint32_t(expected[0]));
        if (claimed == 0) break;
      }
      bench.check(wait_line(bench, slot, false, 64), "round %u: line of slot %u still asserted",
                  round, slot);
    }
    bench.drain();
    bench.step(80);
    return double(seen) - double(due);
  }
};

}  // namespace

// Local file 63 of a bank made deliverable behind line changes of the other
// files of its bank. The first two rounds hold changes of local files 0 and 1
// back in a swap. In the others doorbells and claims keep local files 0 and 1
// changing level and THRESHOLD writes flip local files 2 and 3, the stream
// pauses just before the doorbell so that no operation is ahead of it in the
// queue, and the timer releases of local files 4 to 62 come in the cycles
// after it, so that changes arrive faster than the bank sends them.
BC_TEST(line_fair_bank, 2000000) {
  start(bench, 100);
  tight(bench);
  Model model(built_size());
  std::vector<unsigned> banks;
  for (unsigned candidate = 0; candidate < NUM_BANKS; ++candidate)
    if (guest(files_in_bank(candidate, 0)) && guest(files_in_bank(candidate, 1)))
      banks.push_back(candidate);
  bench.check(!banks.empty(), "no bank has local files 0 and 1 in guest slots");
  const unsigned bank = banks[bench.rng() % banks.size()];
  const unsigned parked = files_in_bank((bank + 1) % NUM_BANKS, 0);
  std::vector<unsigned> lower;
  for (unsigned index = 0; index < FILES_PER_BANK - 1; ++index)
    lower.push_back(files_in_bank(bank, index));
  const unsigned high = files_in_bank(bank, FILES_PER_BANK - 1);
  for (unsigned index = 0; index < lower.size(); ++index)
    bench.check(local_index(lower[index]) == index && bank_of(lower[index]) == bank,
                "file %u is not local file %u of bank %u", lower[index], index, bank);
  bench.check(local_index(high) == FILES_PER_BANK - 1 && bank_of(high) == bank,
              "file %u is not local file %u of bank %u", high, FILES_PER_BANK - 1, bank);
  for (unsigned file : lower) prepare(bench, model, file);
  prepare(bench, model, high);
  bench.drain();
  HeldFiles held{bench, std::vector<unsigned>(lower.begin() + 4, lower.end()), 350};
  held.setup(model);

  LevelStream stream(bench, {lower[0], lower[1]}, {lower[2], lower[3]});
  bench.agents = {&stream};
  const unsigned rounds = 6;
  uint64_t worst_wait = 0;
  unsigned most_ahead = 0;
  double worst_margin = -1e9;
  for (unsigned round = 0; round < rounds; ++round) {
    if (round < 2) {
      HeldSwapRound swapped{bench, model, lower, high, parked};
      worst_margin = std::max(worst_margin, swapped.run(round));
      continue;
    }
    for (unsigned file : stream.toggled()) bench.wait(bench.doorbell(file, stream.identity(file)));
    const std::vector<TxnPtr> ops = held.open();
    for (const TxnPtr &txn : ops) stream.add(txn);
    const uint64_t opened = accepted_cycle(*ops.front());
    ChangeCount stream_changes(bench, stream.slots());
    ChangeCount releases(bench, held.files);
    bench.monitors.push_back([&](uint64_t cycle) {
      stream_changes(cycle);
      releases(cycle);
    });
    stream.doorbells = stream.claims = stream.toggles = true;

    // the pause ends before the first window can be released
    bench.run_until([&] { return bench.cycle + 80 >= opened + held.timer; }, held.timer,
                    "timer windows open");
    stream.pause();
    bench.check(held.wait_release(opened + held.timer + 200 - bench.cycle),
                "round %u: no timer release of the held files", round);

    const unsigned identity = 1 + round;
    TxnPtr set = bench.doorbell(high, identity);
    model.set(high, identity);
    bench.run_until([&] { return set->addr_done && set->data_done; }, 200, "doorbell to file accepted");
    const uint64_t accepted = accepted_cycle(*set);
    bench.check(model.line(model.slot_of(high)), "round %u: the model gives no line for file %u",
                round, high);
    // Doorbells and THRESHOLD writes resume at once and reads once the set is
    // answered, so that the operations that may still be ahead of it are cheap.
    stream.doorbells = stream.toggles = true;
    bench.wait(set);
    stream.claims = true;

    // the stream runs until the line rises or long past any bound it can have
    const uint64_t shown = line_seen(bench, model.slot_of(high), true, 4000);
    const uint64_t seen = shown ? shown : bench.cycle;
    stream.stop();
    bench.drain();

    const bool queued_behind = stream.doorbell_open_at(accepted);
    const uint64_t anchor = queued_behind ? set->resp_cycle : accepted;
    const uint64_t wait = stream.wait_ahead(accepted, set->resp_cycle);

    // A change seen on another line of the bank from 16 cycles after the
    // doorbell was sent after the file's own change was waiting.
    const uint64_t waiting_from = accepted + LINE_BOUND_CYCLES;
    const unsigned sent_ahead = stream_changes.between(waiting_from, seen - 1) +
                                releases.between(waiting_from, seen - 1);
    bench.check(sent_ahead <= EVENTS_AHEAD,
                "round %u: %u line changes of other files of bank %u seen from cycle %llu until "
                "file %u showed at %llu",
                round, sent_ahead, bank, (unsigned long long)waiting_from, high,
                (unsigned long long)seen);

    // the bound, once the reads behind the set have shown what had executed
    const uint64_t due = anchor + LINE_BOUND_CYCLES + wait + EVENTS_AHEAD;
    bench.check(shown != 0 && shown <= due,
                "round %u: o_irq[%u] (local file %u of bank %u) %s at cycle %llu, doorbell "
                "accepted at %llu and answered at %llu with a queue wait of up to %llu, due by %llu",
                round, model.slot_of(high), FILES_PER_BANK - 1, bank,
                shown ? "asserted" : "still low", (unsigned long long)seen,
                (unsigned long long)accepted, (unsigned long long)set->resp_cycle,
                (unsigned long long)wait, (unsigned long long)due);
    worst_wait = std::max(worst_wait, seen - accepted);
    worst_margin = std::max(worst_margin, double(seen) - double(due));
    most_ahead = std::max(most_ahead, sent_ahead);
    bench.note("round %u: file %u asserted %s%llu cycles after its doorbell, bound %llu with a "
               "queue wait of %llu, %u changes of other files seen after its own was waiting, %u "
               "of the stream files and %u of %zu timer releases from the doorbell on",
               round, high, shown ? "" : "not within ", (unsigned long long)(seen - accepted),
               (unsigned long long)(due - accepted), (unsigned long long)wait, sent_ahead,
               stream_changes.between(accepted, seen), releases.between(accepted, seen),
               held.files.size());
    if (!releases.cycles.empty())
      bench.note("round %u: timer releases seen from cycle %lld to %lld after the doorbell", round,
                 (long long)releases.cycles.front() - (long long)accepted,
                 (long long)releases.cycles.back() - (long long)accepted);
    bench.monitors.pop_back();

    stream.settle();
    held.close();
    const uint32_t claimed = claim_now(bench, model.slot_of(high));
    std::vector<uint64_t> expected;
    model.register_read(AddrPhase{model.slot_of(high) * BC_PAGE_BYTES + BC_RG_CLAIM, 0, 2, 1},
                        expected);
    bench.check(claimed == uint32_t(expected[0]), "round %u: CLAIM of file %u 0x%08x, expected 0x%08x",
                round, high, claimed, uint32_t(expected[0]));
    bench.check(wait_line(bench, model.slot_of(high), false, 64),
                "round %u: line of file %u still asserted after its claim", round, high);
    bench.drain();
    bench.step(80);
  }
  bench.agents.clear();
  bench.note("%u rounds on bank %u, file %u waited up to %llu cycles behind up to %u changes of "
             "other files", rounds, bank, high, (unsigned long long)worst_wait, most_ahead);
  bench.measure("line of local file 63 past its bound", worst_margin, 0, true);
}

// The guest file with the highest local index of a bank is swapped with a
// file of another bank while local files 0 to 3 keep changing. The register
// port takes no address during the swap, so the swap is ended just as the
// timer releases of the files in between begin, which carry the changes
// until the stream resumes.
BC_TEST(line_fair_swap, 4000000) {
  start(bench, 100);
  tight(bench);
  Model model;
  const unsigned bank_x = unsigned(bench.rng() % NUM_BANKS);
  const unsigned bank_y = (bank_x + 1 + unsigned(bench.rng() % (NUM_BANKS - 1))) % NUM_BANKS;
  unsigned bank_z = 0;
  while (bank_z == bank_x || bank_z == bank_y) ++bank_z;

  std::vector<unsigned> files_x;
  for (unsigned index = 0; index < FILES_PER_BANK; ++index)
    files_x.push_back(files_in_bank(bank_x, index));
  unsigned high = 0, partner = 0, parked = 0;
  for (unsigned file : files_x)
    if (guest(file)) high = file;
  for (unsigned file = 0; file < NUM_FILES; ++file) {
    if (guest(file) && bank_of(file) == bank_y) partner = file;
    if (!guest(file) && bank_of(file) == bank_z && parked == 0) parked = file;
  }
  for (unsigned file : files_x)
    if (local_index(file) <= local_index(high)) prepare(bench, model, file);
  for (unsigned file : {partner, parked}) prepare(bench, model, file);
  bench.drain();
  HeldFiles held{bench, {}, 250};
  for (unsigned file : files_x)
    if (local_index(file) >= 4 && local_index(file) < local_index(high)) held.files.push_back(file);
  held.setup(model);

  const unsigned identity = 5;
  bench.wait(bench.doorbell(high, identity));
  model.set(high, identity);
  bench.check(wait_line(bench, model.slot_of(high), true, 40), "line of file %u not asserted", high);

  LevelStream stream(bench, {files_x[0], files_x[1]}, {files_x[2], files_x[3]});
  bench.agents = {&stream};
  const unsigned rounds = 8;
  uint64_t worst_late = 0;
  unsigned most_ahead = 0;
  double worst_margin = -1e9;
  for (unsigned round = 0; round < rounds; ++round) {
    const unsigned slot_high = model.slot_of(high);
    const unsigned slot_partner = model.slot_of(partner);
    for (unsigned file : stream.toggled()) bench.wait(bench.doorbell(file, stream.identity(file)));
    held.open();
    const uint64_t opened = bench.cycle;
    stream.doorbells = stream.claims = stream.toggles = true;
    bench.step(60 + unsigned(bench.rng() % 40));

    // late write data holds the swap open until the first timer release
    auto stalled = std::make_shared<AxiTxn>();
    stalled->write = true;
    stalled->id = uint8_t(bench.rng());
    stalled->addr = parked * BC_PAGE_BYTES + BC_RG_THRESHOLD;
    stalled->data = {0};
    stalled->strb = {0x0F};
    stalled->data_not_before = UINT64_MAX;
    bench.rg.submit(stalled, bench.cycle);
    bench.run_until([&] { return stalled->addr_done; }, 400, "stalled write address");
    ApbPtr swap = bench.apb_post(true, uint16_t(BC_CFG_SWAP),
                                 SwapRequest{slot_high, slot_partner}.to_register());
    bench.wait(swap);
    bench.check(!swap->slverr, "round %u: SWAP of %u and %u refused", round, slot_high,
                slot_partner);
    FirstLevel moved{bench, slot_partner, true};
    FirstLevel stayed{bench, slot_high, false};
    bench.monitors.push_back([&](uint64_t cycle) { moved(cycle); });
    bench.monitors.push_back([&](uint64_t cycle) { stayed(cycle); });
    bench.check(held.wait_release(opened + held.timer + 200 - bench.cycle),
                "round %u: no timer release of the held files", round);
    const uint64_t release = bench.cycle;
    stalled->data_not_before = release;

    uint64_t first_idle = 0;
    while (first_idle == 0 && bench.cycle < release + 4000) {
      ApbPtr status = bench.apb_post(false, uint16_t(BC_CFG_STATUS));
      bench.wait(status);
      if (!(status->rdata & BC_STATUS_SWAP_BUSY)) first_idle = status->done_cycle;
    }
    bench.check(first_idle != 0, "round %u: swap still busy", round);
    model.apb_write(BC_CFG_SWAP, swap->wdata);
    model.swap_end();
    std::vector<unsigned> others(files_x.begin(), files_x.begin() + local_index(high));
    ChangeCount changes(bench, others);
    bench.monitors.push_back([&](uint64_t cycle) { changes(cycle); });

    // the moved file of bank x on its new slot, and its partner on the old one
    const unsigned new_slot = model.slot_of(high);
    const uint64_t due = first_idle + LINE_BOUND_CYCLES + EVENTS_AHEAD + 1;
    bench.check(model.line(new_slot) && !model.line(slot_high),
                "round %u: the model gives lines %d and %d", round, model.line(new_slot),
                model.line(slot_high));
    bench.run_until([&] { return (moved.seen && stayed.seen) || bench.cycle > due + 2000; },
                    due + 4000 - bench.cycle, "moved lines");
    bench.monitors.clear();
    const uint64_t shown = moved.seen;
    bench.check(shown != 0 && shown <= due,
                "round %u: o_irq[%u] showed file %u %s%llu, the swap ended by %llu, due by %llu; "
                "%llu line changes of lower files seen after the swap ended",
                round, new_slot, high, shown ? "at cycle " : "not by ",
                (unsigned long long)(shown ? shown : bench.cycle), (unsigned long long)first_idle,
                (unsigned long long)due, (unsigned long long)changes.changes);
    // changes seen from two cycles after the idle read were sent after the swap ended
    const unsigned sent_ahead =
        changes.between(first_idle + 2, at_or_now(shown, bench.cycle) - 1);
    bench.check(sent_ahead <= EVENTS_AHEAD,
                "round %u: %u line changes of other files of bank %u seen from the end of the "
                "swap until file %u showed",
                round, sent_ahead, bank_x, high);
    most_ahead = std::max(most_ahead, sent_ahead);
    bench.check(stayed.seen != 0 && stayed.seen <= first_idle + LINE_BOUND_CYCLES + 1,
                "round %u: o_irq[%u] did not show file %u within 16 cycles of the swap end", round,
                slot_high, partner);
    const uint64_t at = shown ? shown : bench.cycle;
    worst_margin = std::max(worst_margin, double(at) - double(due));
    if (at > first_idle) worst_late = std::max(worst_late, at - first_idle);
    bench.note("round %u: first release %llu, swap ended by %llu, file %u shown %llu cycles "
               "later, %llu changes of lower files seen meanwhile",
               round, (unsigned long long)release, (unsigned long long)first_idle, high,
               (unsigned long long)(at - std::min(at, first_idle)),
               (unsigned long long)changes.changes);

    bench.wait(stalled);
    stream.settle();
    held.close();
    bench.drain();
    bench.step(80);
  }
  bench.agents.clear();
  bench.note("%u swaps of file %u in bank %u with file %u, the moved line showed up to %llu "
             "cycles after the swap ended behind up to %u changes of other files",
             rounds, high, bank_x, partner, (unsigned long long)worst_late, most_ahead);
  bench.measure("moved line past its bound", worst_margin, 0, true);
}

}  // namespace bc
