#pragma once

#include <cstdint>
#include <map>
#include <set>
#include <utility>
#include <vector>

#include "bc_model.h"
#include "bc_wired_model.h"
#include "common.h"
#include "power_agent.h"
#include "wired_agent.h"

namespace bc {

// A set made after the response of the last claim of its identity must still
// be pending at the end of a random test. The test records its sets and the
// claims of its cores, and check() claims every slot empty at the end.
class SetLedger {
 public:
  void set(unsigned file, uint32_t identity, uint64_t cycle) {
    entries_[{file, identity}].last_set = cycle;
  }

  void claimed(uint32_t result, uint64_t cycle) {
    if (identity_of(result)) entries_[{file_of(result), identity_of(result)}].last_claim = cycle;
  }

  // returns the count of identities lost, each also a failed check
  unsigned check(Bench &bench, const std::vector<unsigned> &slots) const {
    std::set<std::pair<unsigned, unsigned>> left;
    for (unsigned slot : slots)
      for (unsigned n = 0; n < 2048; ++n) {
        const uint32_t result = claim_now(bench, slot);
        if (!identity_of(result)) break;
        left.insert({file_of(result), identity_of(result)});
      }
    unsigned lost = 0;
    for (const auto &entry : entries_) {
      if (entry.second.last_set <= entry.second.last_claim || left.count(entry.first)) continue;
      ++lost;
      bench.check(false, "identity %u of file %u set and never claimed", entry.first.second,
                  entry.first.first);
    }
    return lost;
  }

 private:
  struct Entry {
    uint64_t last_set = 0;
    uint64_t last_claim = 0;
  };
  std::map<std::pair<unsigned, unsigned>, Entry> entries_;
};

// expect is a sequential copy of the file state that directed tests use to
// name the value they wait for, next to the scoreboard's own check
struct WiredBench {
  Bench &bench;
  Model expect;
  WiredModel model;
  WiredAgent devices;
  WakeController wake;
  QChannelController qchannel;
  WiredCfgMonitor cfg;
  WiredScoring scoring;
  size_t landed = 0;
  std::vector<uint64_t> enabled_since;

  explicit WiredBench(Bench &bench_in)
      : bench(bench_in),
        expect(built_size()),
        model(built_size()),
        devices(bench_in, model),
        wake(bench_in, NUM_CORES),
        qchannel(bench_in),
        cfg(bench_in, model),
        scoring(bench_in, model) {
    model.attach(&expect);
    model.awake = [this](unsigned core) { return wake.awake(core); };
    model.waking = [this](unsigned core) {
      return wake.requesting(core) || bench.core_line(core);
    };
    model.slot_file = [this](unsigned slot) { return bench.sb.file_in_slot(slot); };
    bench.sb.set_cfg_monitor(&cfg);
    enabled_since.assign(NUM_WIRED, UINT64_MAX);
    bench.monitors.push_back([this](uint64_t cycle) {
      scoring.cycle(cycle);
      watch(cycle);
    });
  }

  // a source counts for o_qactive once its enabling write has surely taken effect
  void watch(uint64_t cycle) {
    bench.wired_watch.assign((NUM_WIRED + 31) / 32, 0);
    for (unsigned source = 0; source < NUM_WIRED; ++source) {
      if (!model.route(source).enable) {
        enabled_since[source] = UINT64_MAX;
        continue;
      }
      if (enabled_since[source] == UINT64_MAX) enabled_since[source] = cycle;
      if (cycle >= enabled_since[source] + wired::ENABLE_WINDOW + 1)
        bench.wired_watch[source / 32] |= 1u << (source % 32);
    }
  }

  ~WiredBench() {
    bench.sb.set_cfg_monitor(nullptr);
    bench.wired_watch.clear();
  }

  void start() {
    bench.agents = {&devices, &wake, &qchannel};
    bc::start(bench, 100);
    tight(bench);
    expect.reset();
  }

  // configuration writes; the monitor checks the answer against the model
  bool route(unsigned source, uint32_t value) {
    return bench.apb_write(uint16_t(wired::ROUTE_BASE + 4 * source), value);
  }

  void core_set(unsigned set, const std::vector<unsigned> &cores) {
    uint32_t words[wired::CORE_SET_WORDS] = {};
    for (unsigned core : cores) words[core / 32] |= 1u << (core % 32);
    for (unsigned word = 0; word < wired::CORE_SET_WORDS; ++word)
      bench.apb_write(uint16_t(wired::CORE_SET_BASE + 16 * set + 4 * word), words[word]);
  }

  // posted, so callers drain before they rely on it
  void enable(unsigned slot) {
    std::vector<uint64_t> ones(WORDS, ~0ull);
    bench.rg_write(slot, BC_RG_ENABLE(0), ones, 3);
    bench.rg_write32(slot, BC_RG_DELIVER, 1);
    std::vector<WriteBeat> beats(WORDS, WriteBeat{~0ull, 0xFF});
    expect.register_write(
        AddrPhase{slot * BC_PAGE_BYTES + BC_RG_ENABLE(0), WORDS - 1, 3, BURST_INCR}, beats);
    expect.register_write(AddrPhase{slot * BC_PAGE_BYTES + BC_RG_DELIVER, 0, 2, BURST_INCR},
                          {WriteBeat{1, 0x0F}});
  }

  // steps until every message raised so far must have landed, and lands them in expect
  std::vector<WiredMessage> settle(unsigned cycles = 200) {
    bench.step(cycles);
    std::vector<WiredMessage> messages(scoring.messages.begin() + long(landed),
                                       scoring.messages.end());
    landed = scoring.messages.size();
    for (const WiredMessage &message : messages)
      if (!message.dropped) expect.wired_set(message.file, message.identity);
    return messages;
  }

  uint32_t expected_claim(unsigned slot) {
    std::vector<uint64_t> data;
    expect.register_read(AddrPhase{slot * BC_PAGE_BYTES + BC_RG_CLAIM, 0, 2, BURST_INCR}, data);
    return data.empty() ? 0 : uint32_t(data[0]);
  }

  uint32_t claim(unsigned slot) {
    uint32_t seen = claim_now(bench, slot);
    uint32_t expected = expected_claim(slot);
    bench.check(seen == expected, "cycle %llu: CLAIM of slot %u returned 0x%08x, expected 0x%08x",
                (unsigned long long)bench.cycle, slot, seen, expected);
    return seen;
  }

  // COMPLETE on a slot's page; the model takes it once the write is accepted,
  // because the next message may be ordered from its last data handshake on
  TxnPtr complete(unsigned slot, uint32_t result, bool wait = true) {
    TxnPtr txn = bench.rg_write32(slot, BC_RG_COMPLETE, result);
    txn->on_accepted = [this, result](AxiTxn &) { model.complete(result, bench.cycle); };
    if (wait) bench.wait(txn);
    return txn;
  }

  // claims a slot until it is empty, checking every result
  std::vector<uint32_t> claim_all(unsigned slot, unsigned limit = NUM_IDS) {
    std::vector<uint32_t> results;
    for (unsigned n = 0; n < limit; ++n) {
      uint32_t result = claim(slot);
      if (BC_CLAIM_ID(result) == 0) break;
      results.push_back(result);
    }
    return results;
  }
};

}  // namespace bc
