#include <algorithm>
#include <vector>

#include "wired_common.h"

namespace bc {

namespace {

// bank queue figures of the interface specification
constexpr uint64_t CLAIM_BOUND_CYCLES = 10;
constexpr uint64_t OPERATION_CYCLES = 2;
constexpr uint64_t QUEUE_ENTRIES = 8;
constexpr uint64_t EXECUTING = 3;
constexpr uint64_t ROUTER_PASSES = 3;
constexpr uint64_t OPERATIONS_AHEAD = QUEUE_ENTRIES + EXECUTING + ROUTER_PASSES;
constexpr uint64_t INIT_EXTRA_CYCLES = 16;

constexpr unsigned BANK = 3;

// the files of one bank after its first, which stays quiet
std::vector<unsigned> busy_files(unsigned count) {
  std::vector<unsigned> files;
  for (unsigned index = 1; index <= count && index < NUM_FILES / NUM_BANKS; ++index)
    files.push_back(files_in_bank(BANK, index));
  return files;
}

// Doorbells that keep the doorbell port offering sets to the bank. Each goes
// to another row than the last few, so none is forwarded and every set takes
// the bank for two cycles, twice the rate at which the port offers them.
class DoorbellStorm : public Agent {
 public:
  DoorbellStorm(Bench &bench, std::vector<unsigned> files) : bench_(bench), files_(std::move(files)) {}

  void drive(uint64_t) override {
    if (!running) return;
    while (bench_.db.writes_open() - bench_.db.writes_unanswered() < 4) {
      const unsigned file = files_[sent_ % files_.size()];
      const unsigned word = unsigned(sent_ / files_.size()) % WORDS;
      bench_.doorbell(file, 64 * word + 1 + unsigned(sent_ % 61));
      ++sent_;
    }
  }

  bool running = false;

 private:
  Bench &bench_;
  std::vector<unsigned> files_;
  uint64_t sent_ = 0;
};

// SET_PEND writes that keep the register port offering sets to the bank
class RegisterStorm : public Agent {
 public:
  RegisterStorm(Bench &bench, std::vector<unsigned> files) : bench_(bench), files_(std::move(files)) {}

  void drive(uint64_t) override {
    if (!running) return;
    while (bench_.rg.writes_open() - bench_.rg.writes_unanswered() < 4) {
      const unsigned file = files_[sent_ % files_.size()];
      const unsigned word = unsigned(sent_ / files_.size() + 7) % WORDS;
      bench_.rg_write32(file, BC_RG_SET_PEND, 64 * word + 2 + unsigned(sent_ % 59));
      ++sent_;
    }
  }

  bool running = false;

 private:
  Bench &bench_;
  std::vector<unsigned> files_;
  uint64_t sent_ = 0;
};

}  // namespace

// A claim of a quiet file waits at the bank router while the doorbell port and
// the wired gateway keep offering sets to a full queue of the same bank. It has
// at most 14 operations ahead of it, all sets, so it answers within the claim
// bound and 2 cycles for each of them.
BC_TEST(router_register_wait, 400000) {
  WiredBench wired(bench);
  wired.start();
  wired.scoring.settle_after = 3000;

  const unsigned quiet = files_in_bank(BANK, 0);
  const std::vector<unsigned> busy = busy_files(7);
  DoorbellStorm doorbells(bench, busy);
  bench.agents.push_back(&doorbells);

  std::vector<unsigned> sources;
  for (unsigned source = 0; source < 32 && source < NUM_WIRED; ++source) {
    wired.route(source, Route::fixed(busy[source % busy.size()], 64 * (source % WORDS) + 1 + source));
    sources.push_back(source);
  }
  bench.drain();
  bench.step(wired::ENABLE_WINDOW + 4);
  wired.devices.edge_sources = sources;
  wired.devices.min_spacing = 24;
  wired.devices.edge_per_mille = 200;
  doorbells.running = true;
  bench.step(200);

  const uint64_t bound = CLAIM_BOUND_CYCLES + OPERATION_CYCLES * OPERATIONS_AHEAD;
  uint64_t worst = 0;
  unsigned claims = 0;
  for (; claims < 150; ++claims) {
    TxnPtr claim = bench.rg_read(quiet, BC_RG_CLAIM);
    bench.wait(claim);
    const uint64_t cycles = claim->first_resp_cycle - claim->addr_cycle;
    worst = std::max(worst, cycles);
    bench.check(cycles <= bound, "cycle %llu: CLAIM of quiet file %u answered after %llu cycles, bound %llu",
                (unsigned long long)claim->addr_cycle, quiet, (unsigned long long)cycles,
                (unsigned long long)bound);
    bench.step(unsigned(bench.rng() % 8));
  }

  doorbells.running = false;
  wired.devices.edge_per_mille = 0;
  bench.check(bench.db.writes_unanswered() > 0 || bench.db.writes_open() > 0,
              "the doorbell storm ended before the last claim");
  bench.drain();
  bench.step(wired.scoring.settle_after);
  bench.measure("worst claim answer behind a full bank queue, cycles", double(worst), double(bound),
                true);
  bench.note("%u claims of file %u behind doorbells and %llu wired edges to bank %u, worst %llu "
             "cycles (bound %llu)",
             claims, quiet, (unsigned long long)wired.devices.edges, BANK,
             (unsigned long long)worst, (unsigned long long)bound);
}

// A wired message to a quiet file meets the doorbell and register ports, both
// offering sets to a full queue of its bank. With no other wired traffic it
// reaches the bank router within the queue figure of the fixed-file path, and
// its line rises within the fixed-file line bound, one cycle for each
// operation of another source that the router takes ahead of it, and 2 cycles
// for each of the 14 operations that can be ahead of it.
BC_TEST(router_wired_wait, 400000) {
  WiredBench wired(bench);
  wired.start();
  wired.scoring.settle_after = 200;

  const unsigned watched = files_in_bank(BANK, 0);
  const unsigned source = NUM_WIRED - 3;
  const unsigned identity = 900;
  const std::vector<unsigned> busy = busy_files(7);
  DoorbellStorm doorbells(bench, busy);
  RegisterStorm registers(bench, busy);
  bench.agents.push_back(&doorbells);
  bench.agents.push_back(&registers);

  wired.enable(watched);
  wired.route(source, Route::fixed(watched, identity));
  bench.drain();
  bench.step(wired::ENABLE_WINDOW + 4);
  doorbells.running = true;
  registers.running = true;
  bench.step(200);

  uint64_t fired = 0;
  uint64_t risen = 0;
  bench.monitors.push_back([&](uint64_t cycle) {
    if (fired != 0 && risen == 0 && bench.irq(watched)) risen = cycle;
  });

  const uint64_t bound =
      wired::FIXED_LINE_BOUND + ROUTER_PASSES + OPERATION_CYCLES * OPERATIONS_AHEAD;
  uint64_t worst = 0;
  unsigned messages = 0;
  for (; messages < 40; ++messages) {
    risen = 0;
    wired.devices.pulse(source, 2);
    bench.step();
    fired = wired.devices.last_rise(source);
    bench.run_until([&] { return risen != 0; }, 5000, "line of the watched file never rose");
    const uint64_t cycles = risen - fired;
    worst = std::max(worst, cycles);
    bench.check(cycles <= bound, "cycle %llu: line of file %u rose %llu cycles after its source, bound %llu",
                (unsigned long long)fired, watched, (unsigned long long)cycles,
                (unsigned long long)bound);
    fired = 0;
    wired.settle(wired.scoring.settle_after);
    const uint32_t result = wired.claim(watched);
    bench.check(BC_CLAIM_ID(result) == identity, "CLAIM of file %u returned 0x%08x", watched,
                result);
    bench.step(LINE_BOUND_CYCLES + unsigned(bench.rng() % 16));
  }

  doorbells.running = false;
  registers.running = false;
  bench.drain();
  bench.measure("worst wired line behind a full bank queue, cycles", double(worst), double(bound),
                true);
  bench.note("%u messages to file %u behind doorbells and register writes to bank %u, worst %llu "
             "cycles (bound %llu)",
             messages, watched, BANK, (unsigned long long)worst, (unsigned long long)bound);
}

// Wired messages raised during initialization fill the queue of one bank and
// wait at its router. A claim accepted as soon as the register port opens has
// them all ahead of it, and is answered within the claim bound and 2 cycles
// for each. Every message has then executed by the end of initialization and
// its own position in the queue, as a read of its word shows.
BC_TEST(init_queue_wait, 300000) {
  WiredBench wired(bench);
  wired.scoring.settle_after = 1600;
  bench.agents = {&wired.devices, &wired.wake, &wired.qchannel};
  wired.wake.set_all(true);
  bench.reset(4);
  const uint64_t released = bench.cycle;
  wired.expect.reset();

  const unsigned quiet = files_in_bank(BANK, 0);
  const unsigned messages = unsigned(QUEUE_ENTRIES + 1);
  struct Target {
    unsigned file;
    unsigned identity;
  };
  std::vector<Target> targets;
  for (unsigned n = 0; n < messages; ++n) {
    const unsigned file = files_in_bank(BANK, 1 + n % (NUM_FILES / NUM_BANKS - 1));
    targets.push_back({file, 64 * (n % WORDS) + 5 + n});
    wired.route(20 + n, Route::fixed(file, targets.back().identity));
  }
  bench.step(8);
  for (unsigned n = 0; n < messages; ++n) wired.devices.pulse(20 + n, 2);
  bench.step(60);
  const bool in_init = (bench.apb_read(BC_CFG_STATUS) & BC_STATUS_INIT_DONE) == 0;
  bench.check(in_init, "initialization ended before every message had reached its bank");

  tight(bench);
  TxnPtr claim = bench.rg_read(quiet, BC_RG_CLAIM);
  bench.wait_init();
  bench.wait(claim);
  const uint64_t bound = CLAIM_BOUND_CYCLES + OPERATION_CYCLES * messages;
  const uint64_t cycles = claim->first_resp_cycle - claim->addr_cycle;
  bench.check(cycles <= bound, "first CLAIM after initialization answered after %llu cycles, bound %llu",
              (unsigned long long)cycles, (unsigned long long)bound);

  // reads from the latest cycle by which the last message has executed
  const uint64_t executed_by = released + 1 + ROWS_PER_BANK + INIT_EXTRA_CYCLES + LINE_BOUND_CYCLES +
                               OPERATION_CYCLES * (messages - 1);
  bench.check(bench.cycle <= executed_by, "cycle %llu is past the bound %llu before any read",
              (unsigned long long)bench.cycle, (unsigned long long)executed_by);
  while (bench.cycle <= executed_by) bench.step();
  std::vector<TxnPtr> reads;
  for (const Target &target : targets)
    reads.push_back(bench.rg_read(target.file, BC_RG_PENDING((target.identity / 64)), 0, 3));
  for (size_t n = 0; n < reads.size(); ++n) {
    bench.wait(reads[n]);
    const uint64_t bit = 1ull << (targets[n].identity % 64);
    const bool seen = !reads[n]->rdata.empty() && (reads[n]->rdata[0] & bit) != 0;
    bench.check(seen, "PENDING read of file %u at cycle %llu misses identity %u",
                targets[n].file, (unsigned long long)reads[n]->addr_cycle, targets[n].identity);
  }

  // the claims agree with the model once the messages have landed there
  auto landed = wired.settle(wired.scoring.settle_after);
  bench.check(landed.size() == messages, "the model raised %zu messages for %u edges", landed.size(),
              messages);
  unsigned claimed = 0;
  std::vector<unsigned> files;
  for (const Target &target : targets)
    if (std::find(files.begin(), files.end(), target.file) == files.end()) files.push_back(target.file);
  for (unsigned file : files) {
    wired.enable(file);
    bench.drain();
    claimed += unsigned(wired.claim_all(file, messages + 1).size());
  }
  bench.check(claimed == messages, "%u identities claimed for %u messages", claimed, messages);
  bench.measure("first claim after initialization behind queued messages, cycles", double(cycles),
                double(bound), true);
  bench.note("%u messages queued in bank %u during initialization, first claim after %llu cycles "
             "(bound %llu), reads from cycle %llu after reset",
             messages, BANK, (unsigned long long)cycles, (unsigned long long)bound,
             (unsigned long long)(executed_by + 1 - released));
}

}  // namespace bc
