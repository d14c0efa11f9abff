#include <algorithm>
#include <vector>

#include "bc_model.h"
#include "common.h"

namespace bc {

namespace {

constexpr unsigned FILES_PER_BANK = NUM_FILES / NUM_BANKS;

// a waiting line change has at most this many changes of other files of its
// bank sent ahead of it, and a queued operation waits at most
// QUEUE_CYCLES_PER_OP for each operation ahead of it
constexpr uint64_t EVENTS_AHEAD = FILES_PER_BANK - 1;
constexpr uint64_t QUEUE_CYCLES_PER_OP = 16;
constexpr uint64_t NEVER = UINT64_MAX;

unsigned local_index(unsigned file) { return file / NUM_BANKS; }

bool guest(unsigned slot) { return slot % FILES_PER_CORE != 0; }

uint64_t accepted_cycle(const AxiTxn &txn) {
  return txn.write ? std::max(txn.addr_cycle, txn.last_data_cycle) : txn.addr_cycle;
}

// Doorbells and claims on a few files of one bank, one identity each, so that
// nearly every operation flips a line. The files stay in their reset slots.
class LevelStream : public Agent {
 public:
  LevelStream(Bench &bench, std::vector<unsigned> files) : bench_(bench), files_(std::move(files)) {}

  void drive(uint64_t) override {
    if (doorbells && bench_.db.writes_open() - bench_.db.writes_unanswered() < 2) {
      const unsigned file = files_[rung % files_.size()];
      track(bench_.doorbell(file, identity(file)));
      ++rung;
    }
    if (claims && bench_.rg.reads_open() - bench_.rg.reads_unanswered() < 2) {
      track(bench_.rg_read(files_[claimed % files_.size()], reg::CLAIM));
      ++claimed;
    }
  }

  unsigned identity(unsigned file) const { return 2 + unsigned(file % 64); }

  // The cycle by which an operation of the stream has surely finished, or
  // NEVER. A claim has executed when it is answered, and its rescan ends
  // within the 16-cycle line bound, whose queue wait is already over by then.
  // A doorbell has executed once a claim of its file is answered whose address
  // came after the doorbell's response.
  uint64_t finished_by(const AxiTxn &txn) const {
    if (!txn.done) return NEVER;
    if (!txn.write) return txn.resp_cycle + LINE_BOUND_CYCLES;
    uint64_t by = NEVER;
    for (const TxnPtr &claim : ops_)
      if (!claim->write && claim->done && claim->addr == (txn.addr & ~(PAGE_BYTES - 1)) &&
          claim->addr_cycle > txn.resp_cycle)
        by = std::min(by, claim->resp_cycle);
    return by;
  }

  // Operations of the stream that may have entered the bank queue before a
  // set accepted in cycle accepted and answered in cycle answered, and may
  // not have finished when it entered.
  unsigned ahead_of(uint64_t accepted, uint64_t answered) const {
    unsigned count = 0;
    for (const TxnPtr &txn : ops_) {
      const bool taken = txn->addr_done && (!txn->write || txn->data_done);
      if (taken && accepted_cycle(*txn) <= answered && finished_by(*txn) > accepted) ++count;
    }
    return count;
  }

  // a doorbell of the stream still open when another was accepted
  bool doorbell_open_at(uint64_t accepted) const {
    for (const TxnPtr &txn : ops_)
      if (txn->write && txn->addr_done && txn->addr_cycle < accepted &&
          (!txn->done || txn->resp_cycle >= accepted))
        return true;
    return false;
  }

  void stop() { doorbells = claims = false; }
  void forget() { ops_.clear(); }

  bool doorbells = false;
  bool claims = false;
  uint64_t rung = 0;
  uint64_t claimed = 0;

 private:
  void track(const TxnPtr &txn) { ops_.push_back(txn); }

  Bench &bench_;
  std::vector<unsigned> files_;
  std::vector<TxnPtr> ops_;
};

// level changes seen on a group of slots
struct ChangeCount {
  Bench &bench;
  std::vector<unsigned> slots;
  std::vector<bool> level;
  uint64_t changes = 0;

  ChangeCount(Bench &bench_in, std::vector<unsigned> slots_in)
      : bench(bench_in), slots(std::move(slots_in)) {
    for (unsigned slot : slots) level.push_back(bench.irq(slot));
  }

  void operator()(uint64_t) {
    for (size_t n = 0; n < slots.size(); ++n)
      if (bench.irq(slots[n]) != level[n]) {
        level[n] = bench.irq(slots[n]);
        ++changes;
      }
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
  bench.wait(bench.rg_write(slot, reg::ENABLE, std::vector<uint64_t>(WORDS, ~0ull), 3));
  bench.wait(bench.rg_write32(slot, reg::DELIVER, 1));
  for (unsigned word = 0; word < WORDS; ++word)
    model.execute(file, FileOp{OpKind::WriteEn, word, ~0ull});
  model.execute(file, FileOp{OpKind::WriteDeliver, 0, 1});
}

// claims until the slot reads empty, each result checked by the scoreboard
void empty_slot(Bench &bench, unsigned slot) {
  for (int n = 0; n < 64 && claim_now(bench, slot) != 0; ++n) {
  }
}

// first cycle with the line at the level, or 0 past the limit
uint64_t line_seen(Bench &bench, unsigned slot, bool level, uint64_t limit) {
  for (uint64_t n = 0; n <= limit; ++n) {
    if (bench.irq(slot) == level) return bench.cycle;
    bench.step();
  }
  return 0;
}

}  // namespace

// local file 63 of a bank made deliverable while doorbells and claims keep
// local files 0 and 1 changing level
BC_TEST(line_fair_bank, 2000000) {
  start(bench, 100);
  tight(bench);
  Model model;
  const unsigned bank = unsigned(bench.rng() % NUM_BANKS);
  const unsigned low[2] = {files_in_bank(bank, 0), files_in_bank(bank, 1)};
  const unsigned high = files_in_bank(bank, FILES_PER_BANK - 1);
  bench.check(local_index(low[0]) == 0 && local_index(low[1]) == 1 &&
                  local_index(high) == FILES_PER_BANK - 1 && bank_of(high) == bank,
              "files %u, %u and %u are not local files 0, 1 and %u of bank %u", low[0], low[1], high,
              FILES_PER_BANK - 1, bank);
  for (unsigned file : {low[0], low[1], high}) prepare(bench, model, file);
  bench.drain();

  LevelStream stream(bench, {low[0], low[1]});
  bench.agents = {&stream};
  const unsigned rounds = 6;
  uint64_t worst_wait = 0;
  double worst_margin = -1e9;
  for (unsigned round = 0; round < rounds; ++round) {
    stream.forget();
    stream.doorbells = stream.claims = true;
    bench.step(150 + unsigned(bench.rng() % 100));

    ChangeCount lows(bench, {low[0], low[1]});
    const uint64_t stream_from = bench.cycle;
    bench.monitors.push_back([&](uint64_t cycle) { lows(cycle); });
    const unsigned identity = 1 + round;
    TxnPtr set = bench.doorbell(high, identity);
    model.set(high, identity);
    bench.run_until([&] { return set->addr_done && set->data_done; }, 200, "doorbell to file accepted");
    const uint64_t accepted = accepted_cycle(*set);
    bench.check(model.line(model.slot_of(high)), "round %u: the model gives no line for file %u",
                round, high);

    // the stream runs until the line rises or long past any bound it can have
    const uint64_t shown = line_seen(bench, model.slot_of(high), true, 4000);
    const uint64_t seen = shown ? shown : bench.cycle;
    const double rate = double(lows.changes) / double(std::max<uint64_t>(1, seen - stream_from));
    bench.monitors.pop_back();
    stream.stop();
    bench.drain();
    for (unsigned file : low) empty_slot(bench, file);

    // the bound, once the claims behind the set have shown what had executed
    const bool queued_behind = stream.doorbell_open_at(accepted);
    const uint64_t anchor = queued_behind ? set->resp_cycle : accepted;
    const unsigned ahead = stream.ahead_of(accepted, set->resp_cycle);
    const uint64_t due = anchor + LINE_BOUND_CYCLES + ahead * QUEUE_CYCLES_PER_OP + EVENTS_AHEAD;
    bench.check(shown != 0 && shown <= due,
                "round %u: o_irq[%u] (local file %u of bank %u) %s at cycle %llu, doorbell "
                "accepted at %llu and answered at %llu with up to %u operations ahead, due by "
                "%llu; %llu line changes of local files 0 and 1 seen meanwhile",
                round, model.slot_of(high), FILES_PER_BANK - 1, bank,
                shown ? "asserted" : "still low", (unsigned long long)seen,
                (unsigned long long)accepted, (unsigned long long)set->resp_cycle, ahead,
                (unsigned long long)due, (unsigned long long)lows.changes);
    worst_wait = std::max(worst_wait, seen - accepted);
    worst_margin = std::max(worst_margin, double(seen) - double(due));
    bench.note("round %u: file %u asserted %s%llu cycles after its doorbell, bound %llu with %u "
               "operations ahead, local files 0 and 1 changed %.2f times a cycle",
               round, high, shown ? "" : "not within ", (unsigned long long)(seen - accepted),
               (unsigned long long)(due - accepted), ahead, rate);

    const uint32_t claimed = claim_now(bench, model.slot_of(high));
    std::vector<uint64_t> expected;
    model.register_read(AddrPhase{model.slot_of(high) * PAGE_BYTES + reg::CLAIM, 0, 2, 1},
                        expected);
    bench.check(claimed == uint32_t(expected[0]), "round %u: CLAIM of file %u 0x%08x, expected 0x%08x",
                round, high, claimed, uint32_t(expected[0]));
    bench.check(wait_line(bench, model.slot_of(high), false, 64),
                "round %u: line of file %u still asserted after its claim", round, high);
    bench.step(80);
  }
  bench.agents.clear();
  bench.drain();
  bench.note("%u rounds on bank %u, files %u and %u streamed, file %u waited up to %llu cycles",
             rounds, bank, low[0], low[1], high, (unsigned long long)worst_wait);
  bench.measure("line of local file 63 past its bound", worst_margin, 0, true);
}

// A guest file with the highest local index of its bank is swapped with a
// file of another bank while local files 0 and 1 keep changing. Timer
// releases and doorbells of the other lower files land around the end of the
// swap, which the stream's claims take over once the register port reopens.
BC_TEST(line_fair_swap, 4000000) {
  start(bench, 100);
  tight(bench);
  Model model;
  const unsigned bank_x = unsigned(bench.rng() % NUM_BANKS);
  const unsigned bank_y = (bank_x + 1 + unsigned(bench.rng() % (NUM_BANKS - 1))) % NUM_BANKS;
  unsigned bank_z = 0;
  while (bank_z == bank_x || bank_z == bank_y) ++bank_z;
  const unsigned timer = 150;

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
  const unsigned low[2] = {files_x[0], files_x[1]};

  // the other lower files, every other one held by a timer window
  std::vector<unsigned> timed, rung;
  for (unsigned file : files_x) {
    if (file == low[0] || file == low[1] || local_index(file) >= local_index(high)) continue;
    (local_index(file) % 2 ? timed : rung).push_back(file);
  }
  for (unsigned file : files_x)
    if (local_index(file) <= local_index(high)) prepare(bench, model, file);
  for (unsigned file : {partner, parked}) prepare(bench, model, file);
  bench.drain();
  ModerationSettings held;
  held.timer = timer;
  for (unsigned file : timed) {
    bench.check(bench.apb_write(uint16_t(cfg::MODERATION + 4 * file), held.to_register()),
                "MODERATION of file %u refused", file);
    model.apb_write(cfg::MODERATION + 4 * file, held.to_register());
  }
  bench.check(bench.apb_write(cfg::MOD_PRESCALE, 0), "MOD_PRESCALE refused");
  model.apb_write(cfg::MOD_PRESCALE, 0);

  const unsigned identity = 5;
  bench.wait(bench.doorbell(high, identity));
  model.set(high, identity);
  bench.check(wait_line(bench, model.slot_of(high), true, 40), "line of file %u not asserted", high);

  LevelStream stream(bench, {low[0], low[1]});
  bench.agents = {&stream};
  const unsigned rounds = 8;
  uint64_t worst_late = 0;
  double worst_margin = -1e9;
  for (unsigned round = 0; round < rounds; ++round) {
    const unsigned slot_high = model.slot_of(high);
    const unsigned slot_partner = model.slot_of(partner);
    stream.doorbells = stream.claims = true;
    bench.step(100 + unsigned(bench.rng() % 60));

    const uint64_t opened = bench.cycle;
    for (unsigned file : timed) bench.doorbell(file, 7);

    // late write data holds the swap open until the middle of the release sweep
    auto stalled = std::make_shared<AxiTxn>();
    stalled->write = true;
    stalled->id = uint8_t(bench.rng());
    stalled->addr = parked * PAGE_BYTES + reg::THRESHOLD;
    stalled->data = {0};
    stalled->strb = {0x0F};
    stalled->data_not_before = UINT64_MAX;
    bench.rg.submit(stalled, bench.cycle);
    bench.run_until([&] { return stalled->addr_done; }, 400, "stalled write address");
    ApbPtr swap = bench.apb_post(true, uint16_t(cfg::SWAP),
                                 SwapRequest{slot_high, slot_partner}.to_register());
    bench.wait(swap);
    bench.check(!swap->slverr, "round %u: SWAP of %u and %u refused", round, slot_high,
                slot_partner);
    FirstLevel moved{bench, slot_partner, true};
    FirstLevel stayed{bench, slot_high, false};
    bench.monitors.push_back([&](uint64_t cycle) { moved(cycle); });
    bench.monitors.push_back([&](uint64_t cycle) { stayed(cycle); });
    const uint64_t release = opened + timer + 24 + 8 * (round % 4);
    stalled->data_not_before = release;
    bench.run_until([&] { return bench.cycle + 20 >= release; }, 2000, "release");
    stream.doorbells = false;
    for (unsigned file : rung) bench.doorbell(file, 9, release - 12);

    uint64_t last_busy = 0, first_idle = 0;
    while (first_idle == 0 && bench.cycle < release + 4000) {
      ApbPtr status = bench.apb_post(false, uint16_t(cfg::STATUS));
      bench.wait(status);
      if (status->rdata & cfg::STATUS_SWAP_BUSY)
        last_busy = status->done_cycle;
      else
        first_idle = status->done_cycle;
    }
    bench.check(first_idle != 0, "round %u: swap still busy", round);
    model.apb_write(cfg::SWAP, swap->wdata);
    model.swap_end();
    stream.doorbells = true;
    ChangeCount lows(bench, {low[0], low[1]});
    bench.monitors.push_back([&](uint64_t cycle) { lows(cycle); });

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
                "%llu line changes of local files 0 and 1 seen after the swap ended",
                round, new_slot, high, shown ? "at cycle " : "not by ",
                (unsigned long long)(shown ? shown : bench.cycle), (unsigned long long)first_idle,
                (unsigned long long)due, (unsigned long long)lows.changes);
    bench.check(stayed.seen != 0 && stayed.seen <= first_idle + LINE_BOUND_CYCLES + 1,
                "round %u: o_irq[%u] did not show file %u within 16 cycles of the swap end", round,
                slot_high, partner);
    const uint64_t at = shown ? shown : bench.cycle;
    worst_margin = std::max(worst_margin, double(at) - double(due));
    if (at > first_idle) worst_late = std::max(worst_late, at - first_idle);
    bench.note("round %u: swap ended by %llu, file %u shown %llu cycles later, %llu changes of "
               "local files 0 and 1 seen meanwhile",
               round, (unsigned long long)first_idle, high,
               (unsigned long long)(at - std::min(at, first_idle)),
               (unsigned long long)lows.changes);

    // every lower file emptied again, which closes the timer windows
    stream.stop();
    bench.wait(stalled);
    bench.drain();
    for (unsigned file : files_x)
      if (file != high && local_index(file) < local_index(high)) empty_slot(bench, file);
    bench.drain();
    bench.step(80);
  }
  bench.agents.clear();
  bench.note("%u swaps of file %u in bank %u with file %u, the moved line showed up to %llu "
             "cycles after the swap ended",
             rounds, high, bank_x, partner, (unsigned long long)worst_late);
  bench.measure("moved line past its bound", worst_margin, 0, true);
}

}  // namespace bc
