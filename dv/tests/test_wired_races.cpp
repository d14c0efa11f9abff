#include <map>
#include <vector>

#include "wired_common.h"

namespace bc {

namespace {

// claims every slot whose line is up, one claim in flight per slot
class LineClaimer : public Agent {
 public:
  explicit LineClaimer(Bench &bench) : bench_(bench) {}

  void drive(uint64_t) override {
    if (slots.empty() || in_flight_ >= REGISTER_READS) return;
    for (size_t n = 0; n < slots.size(); ++n) {
      size_t index = (next_ + n) % slots.size();
      unsigned slot = slots[index];
      if (busy_[slot] || !bench_.irq(slot)) continue;
      busy_[slot] = true;
      ++in_flight_;
      ++claims;
      next_ = (index + 1) % slots.size();
      TxnPtr claim = bench_.rg_read(slot, BC_RG_CLAIM);
      claim->on_done = [this, slot](AxiTxn &done) {
        busy_[slot] = false;
        --in_flight_;
        uint32_t result = done.rdata.empty() ? 0 : uint32_t(done.rdata[0]);
        if (on_claim) on_claim(slot, result, done.addr_cycle, done.resp_cycle);
      };
      return;
    }
  }

  void reset() override {
    busy_.clear();
    in_flight_ = 0;
  }

  bool idle() const { return in_flight_ == 0; }

  std::vector<unsigned> slots;
  std::function<void(unsigned slot, uint32_t result, uint64_t accepted, uint64_t answered)>
      on_claim;
  uint64_t claims = 0;

 private:
  static constexpr unsigned REGISTER_READS = 8;
  Bench &bench_;
  std::map<unsigned, bool> busy_;
  unsigned in_flight_ = 0;
  size_t next_ = 0;
};

}  // namespace

// one source fires while 64 edge sources across the range keep the path into the banks full.
// It sits at each end of the range in turn, so that a fixed order among groups starves one of them.
BC_TEST(wired_wait_bound, 100000) {
  WiredBench wired(bench);
  wired.start();
  wired.scoring.settle_after = 300;

  // busy sources 2, 6, ..., 254, each to its own file outside bank 7
  struct Busy {
    unsigned source;
    unsigned file;
    unsigned identity;
  };
  std::vector<Busy> busy;
  for (unsigned file = 0; busy.size() < 64; ++file) {
    if (bank_of(file) == 7) continue;
    unsigned index = unsigned(busy.size());
    busy.push_back({4 * index + 2, file, 100 + index});
  }

  // watched sources at both ends of the range, alone in bank 7
  struct Watched {
    unsigned source;
    unsigned file;
    unsigned identity;
  };
  const std::vector<Watched> watched = {{NUM_WIRED - 1, files_in_bank(7, 0), 900},
                                        {0, files_in_bank(7, 1), 901}};

  std::map<unsigned, unsigned> identity_of_file;
  LineClaimer cores(bench);
  for (const Busy &entry : busy) {
    wired.enable(entry.file);
    wired.route(entry.source, Route::fixed(entry.file, entry.identity));
    identity_of_file[entry.file] = entry.identity;
    cores.slots.push_back(entry.file);
  }
  for (const Watched &entry : watched) {
    wired.enable(entry.file);
    wired.route(entry.source, Route::fixed(entry.file, entry.identity));
    cores.slots.push_back(entry.file);
  }
  bench.drain();
  bench.step(wired::ENABLE_WINDOW + 4);

  // messages are counted from the watched trigger's rise to its line's rise. The path takes
  // one message a cycle, so the catch and landing of the watched message (the fixed-file line
  // bound) and the messages already past the path (the queue bound) add at most this many.
  const unsigned limit = NUM_WIRED - 1 + wired::FIXED_LINE_BOUND + wired::QUEUE_BOUND;

  const Watched *current = &watched[0];
  unsigned watched_file = current->file;
  uint64_t fired = UINT64_MAX;
  uint64_t arrived = UINT64_MAX;
  unsigned during_wait = 0;
  unsigned since_fired = 0;
  bool reported = false;
  std::map<unsigned, uint64_t> last_accepted;

  // a busy file holds one identity only, so a claim that returns it proves a set
  // ordered after the address handshake of the previous claim of that file
  cores.on_claim = [&](unsigned slot, uint32_t result, uint64_t accepted, uint64_t answered) {
    if (slot == watched_file && fired != UINT64_MAX && BC_CLAIM_ID(result) != 0)
      arrived = std::min(arrived, answered);
    auto found = identity_of_file.find(slot);
    if (found == identity_of_file.end()) return;
    uint64_t previous = last_accepted.count(slot) ? last_accepted[slot] : 0;
    last_accepted[slot] = accepted;
    if (BC_CLAIM_ID(result) != found->second || fired == UINT64_MAX || previous < fired) return;
    ++since_fired;
    if (arrived != UINT64_MAX && answered >= arrived) return;
    ++during_wait;
    if (during_wait > limit && !reported) {
      reported = true;
      bench.check(false,
                  "cycle %llu: %u messages of other sources proved since source %u rose at "
                  "cycle %llu, and identity %u of file %u is still not at its line (limit %u)",
                  (unsigned long long)answered, during_wait, current->source,
                  (unsigned long long)fired, current->identity, current->file, limit);
    }
  };

  bench.monitors.push_back([&](uint64_t cycle) {
    if (fired != UINT64_MAX && arrived == UINT64_MAX && bench.irq(watched_file)) arrived = cycle;
  });

  bench.agents.push_back(&cores);
  std::vector<unsigned> sources;
  for (const Busy &entry : busy) sources.push_back(entry.source);
  wired.devices.edge_sources = sources;
  wired.devices.min_spacing = 45;

  for (const Watched &entry : watched) {
    current = &entry;
    watched_file = entry.file;
    fired = UINT64_MAX;
    arrived = UINT64_MAX;
    during_wait = 0;
    since_fired = 0;
    reported = false;

    // saturate the path, then fire the watched source once
    wired.devices.edge_per_mille = 125;
    bench.step(300);
    wired.devices.pulse(entry.source, 2);
    bench.step();
    fired = wired.devices.last_rise(entry.source);
    uint64_t end = fired + 4000;
    while (bench.cycle < end && !(arrived != UINT64_MAX && since_fired > limit)) bench.step();

    bench.check(arrived != UINT64_MAX, "identity %u of file %u never reached its line",
                entry.identity, entry.file);
    bench.check(since_fired > limit,
                "only %u messages proved in %llu cycles after source %u rose, too few to "
                "show a starved source",
                since_fired, (unsigned long long)(bench.cycle - fired), entry.source);
    if (arrived != UINT64_MAX)
      bench.note("source %u: line after %llu cycles, %u messages of others proved meanwhile "
                 "(limit %u), %u proved in %llu cycles",
                 entry.source, (unsigned long long)(arrived - fired), during_wait, limit,
                 since_fired, (unsigned long long)(bench.cycle - fired));

    // let the busy sources go quiet and every line fall
    wired.devices.edge_per_mille = 0;
    bench.run_until(
        [&] {
          if (!cores.idle()) return false;
          for (unsigned slot : cores.slots)
            if (bench.irq(slot)) return false;
          return true;
        },
        5000, "lines still asserted after the busy sources stopped");
    bench.step(wired.scoring.settle_after);
  }

  bench.agents.pop_back();
  bench.drain();
  for (unsigned slot : cores.slots) claim_now(bench, slot);
  bench.note("%llu claims over %zu busy sources", (unsigned long long)cores.claims, busy.size());
}

// level messages wait after their grant behind edge messages that fill the queues of their bank
// during initialization, while their sources are switched to edge sources. The queue depths are
// not specified, so the number of filling messages is swept.
BC_TEST(wired_level_to_edge, 100000) {
  WiredBench wired(bench);
  struct Source {
    unsigned source;
    unsigned file;
    unsigned identity;
  };
  std::vector<Source> fillers;
  for (unsigned index = 0; index < 32; ++index)
    fillers.push_back({100 + index, files_in_bank(3, index / 16), 64 * (index % 16) + 1});
  std::vector<Source> levels;
  for (unsigned index = 0; index < 4; ++index)
    levels.push_back({200 + index, files_in_bank(3, 10 + index), 300 + index});

  bench.agents = {&wired.devices, &wired.wake, &wired.qchannel};
  unsigned edges = 0, runs = 0;
  for (unsigned filling = 0; filling <= fillers.size(); filling += unsigned(levels.size())) {
    if (runs > 0) {
      for (unsigned source = 0; source < NUM_WIRED; ++source) wired.devices.set(source, false);
      bench.step(2);
    }
    wired.scoring.settle_after = ROWS_PER_BANK + 400;
    bench.reset(4);
    tight(bench);
    uint64_t reset_done = bench.cycle;

    // fill the queues, then let the level messages follow
    std::vector<Source> filled(fillers.begin(), fillers.begin() + filling);
    for (const Source &entry : filled)
      wired.route(entry.source, Route::fixed(entry.file, entry.identity));
    for (const Source &entry : levels)
      wired.route(entry.source, Route::fixed(entry.file, entry.identity, true));
    bench.step(wired::ENABLE_WINDOW + 2);
    for (const Source &entry : filled) wired.devices.set(entry.source, true);
    bench.step(filling + 8);
    for (const Source &entry : levels) wired.devices.set(entry.source, true);
    bench.step(16);

    // a waiting level message may or may not land, so both entries of a source set one identity
    for (const Source &entry : levels) {
      wired.route(entry.source, 0);
      wired.route(entry.source, Route::fixed(entry.file, entry.identity));
    }
    bench.step(wired::ENABLE_WINDOW + 2);
    for (const Source &entry : levels) wired.devices.set(entry.source, false);
    bench.step(wired::EDGE_SPACING);
    for (const Source &entry : levels) wired.devices.set(entry.source, true);
    bench.step(4);
    uint32_t status = bench.apb_read(BC_CFG_STATUS);
    bench.check((status & 1) == 0,
                "%u filling messages: initialization ended before the edges, %llu cycles after "
                "reset",
                filling, (unsigned long long)(bench.cycle - reset_done));

    bench.wait_init();
    wired.scoring.settle_after = 200;
    for (const Source &entry : levels) wired.enable(entry.file);
    bench.drain();

    // the edge before the end of initialization and one after it
    for (unsigned round = 0; round < 2; ++round) {
      if (round > 0) {
        for (const Source &entry : levels) wired.devices.set(entry.source, false);
        bench.step(wired::EDGE_SPACING);
        for (const Source &entry : levels) wired.devices.set(entry.source, true);
      }
      bench.step(200);
      for (const Source &entry : levels) {
        uint32_t result = claim_now(bench, entry.file);
        bench.check(result == claim_value(entry.file, entry.identity),
                    "%u filling messages, round %u: CLAIM of slot %u returned 0x%08x after an "
                    "edge of source %u",
                    filling, round, entry.file, result, entry.source);
        ++edges;
      }
    }
    bench.step(100);
    for (const Source &entry : levels) {
      uint32_t result = claim_now(bench, entry.file);
      bench.check(result == 0, "%u filling messages: CLAIM of slot %u returned 0x%08x with no edge",
                  filling, entry.file, result);
    }
    ++runs;
  }
  bench.note("%u runs with 0 to %zu filling messages, %u edges claimed after the switch to edge "
             "sources",
             runs, fillers.size(), edges);
}

// COMPLETE writes with their data and then their response held while the level source stays high
BC_TEST(wired_level_complete_bready, 50000) {
  WiredBench wired(bench);
  wired.start();
  const unsigned source = 200 % NUM_WIRED, file = fold(4 * 33 + 2), identity = 321;
  const uint32_t value = claim_value(file, identity);
  wired.enable(file);
  bench.drain();
  wired.route(source, Route::fixed(file, identity, true));
  bench.step(wired::ENABLE_WINDOW + 2);
  wired.devices.set(source, true);

  unsigned early_claims = 0, window_claims = 0, window_hits = 0;
  bool taken = false;
  for (unsigned round = 0; round < 8; ++round) {
    if (!taken) {
      bool line = wait_line(bench, file, true, wired::FIXED_LINE_BOUND);
      bench.check(line, "round %u: line of slot %u low", round, file);
      uint32_t result = claim_now(bench, file);
      bench.check(result == value, "round %u: CLAIM returned 0x%08x, expected 0x%08x", round,
                  result, value);
    }

    // data held a few cycles with a claim meanwhile, then the response about 30
    bench.rg.knobs.bready_pct = 0;
    TxnPtr complete = wired.complete(file, value, false);
    complete->data_not_before = bench.cycle + 4 + 4 * (round % 3);
    bench.run_until([&] { return complete->addr_done; }, 200, "COMPLETE address not accepted");
    TxnPtr early = bench.rg_read(file, BC_RG_CLAIM);
    bench.run_until([&] { return complete->data_done && early->done; }, 200,
                    "COMPLETE data not accepted");
    ++early_claims;
    uint64_t release = bench.cycle + 26 + round;

    taken = false;
    while (bench.cycle < release) {
      TxnPtr claim = bench.rg_read(file, BC_RG_CLAIM);
      bench.run_until([&] { return claim->done; }, 200, "CLAIM not answered");
      ++window_claims;
      uint32_t result = claim->rdata.empty() ? 0 : uint32_t(claim->rdata[0]);
      if (result == value) {
        taken = true;
        ++window_hits;
      }
      bench.step(unsigned(bench.rng() % 4));
    }
    bench.rg.knobs.bready_pct = 100;
    bench.wait(complete);
  }

  // the input falls well before the last COMPLETE, which raises nothing
  if (!taken) {
    bool line = wait_line(bench, file, true, wired::FIXED_LINE_BOUND);
    bench.check(line, "line of slot %u low at the end", file);
    claim_now(bench, file);
  }
  wired.devices.set(source, false);
  bench.step(wired::FALL_BEFORE_COMPLETE + 2);
  wired.complete(file, value);
  bench.step(200);
  bench.check(!bench.irq(file), "line of slot %u asserted after the last COMPLETE", file);
  uint32_t result = claim_now(bench, file);
  bench.check(result == 0, "CLAIM returned 0x%08x after the last COMPLETE", result);
  bench.note("8 COMPLETE writes, %u claims while the data was held, %u while the response was "
             "held and %u of those returned the next message",
             early_claims, window_claims, window_hits);
}

}  // namespace bc
