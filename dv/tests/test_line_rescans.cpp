#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <string>
#include <vector>

#include "bc_model.h"
#include "common.h"

namespace bc {

namespace {

constexpr unsigned FILES_PER_BANK = NUM_FILES / NUM_BANKS;
constexpr unsigned BANK = 5 % NUM_BANKS;
constexpr uint64_t NEVER = UINT64_MAX;

// queue wait items and limits of the interface specification
constexpr uint64_t OPERATION_CYCLES = 2;
constexpr uint64_t READ_BEHIND_CYCLES = 4;
constexpr uint64_t RESCAN_CYCLES = 2;
constexpr size_t OPERATIONS_AHEAD = 14;
constexpr uint64_t FILES_TAKEN_AHEAD = FILES_PER_BANK - 1;

uint64_t accepted_cycle(const AxiTxn &txn) {
  return txn.write ? std::max(txn.addr_cycle, txn.last_data_cycle) : txn.addr_cycle;
}

bool taken(const AxiTxn &txn) { return txn.addr_done && (!txn.write || txn.data_done); }

long long since(uint64_t cycle, uint64_t origin) {
  return cycle == NEVER ? -1 : (long long)cycle - (long long)origin;
}

void append(std::string &text, const char *format, ...) {
  char line[256];
  va_list args;
  va_start(args, format);
  std::vsnprintf(line, sizeof line, format, args);
  va_end(args);
  text += line;
}

// an operation of the chain, the cycles that it adds as an item ahead in the
// bank, and the most rescans that it can cause
struct ChainOp {
  TxnPtr txn;
  unsigned file = 0;
  uint64_t cycles = 0;
  unsigned rescans = 0;
};

struct TrialResult {
  uint64_t latency = 0;
  uint64_t bound = 0;
  uint64_t wait = 0;
  uint64_t files_ahead = 0;
  size_t ops_ahead = 0;
  // rescans of claims answered by the doorbell's acceptance whose file's line
  // was still high then
  uint64_t late_rescans = 0;
  std::string trace;
};

// Files of one bank below the watched file, each with one claim that empties
// its word, so that their rescans and line changes follow one another. Each
// file also holds one identity in each of clears higher words, which
// CLEAR_PEND writes started with the claim remove. A rescan can then find its
// word emptied and cause one more, so the rescans of a file form a chain, and
// the file is empty once all its operations have executed.
struct RescanChain {
  Bench &bench;
  Model &model;
  std::vector<unsigned> files;
  unsigned watched;
  unsigned clears;

  // the claimed identity first, then one for each clear in rising words
  std::vector<unsigned> pick() {
    std::vector<unsigned> words(WORDS);
    for (unsigned word = 0; word < WORDS; ++word) words[word] = word;
    std::shuffle(words.begin(), words.end(), bench.rng);
    words.resize(clears + 1);
    std::sort(words.begin(), words.end());
    std::vector<unsigned> ids;
    for (unsigned word : words) {
      const unsigned bit = word == 0 ? 1 + unsigned(bench.rng() % 63) : unsigned(bench.rng() % 64);
      ids.push_back(64 * word + bit);
    }
    return ids;
  }

  std::string form() const {
    if (clears == 0) return "one claim";
    if (clears == 1) return "a claim and a clear";
    return "a claim and " + std::to_string(clears) + " clears";
  }

  uint32_t expected_claim(unsigned file) {
    std::vector<uint64_t> expected;
    model.register_read(AddrPhase{model.slot_of(file) * BC_PAGE_BYTES + BC_RG_CLAIM, 0, 2, 1},
                        expected);
    return uint32_t(expected[0]);
  }

  void claim_checked(unsigned file, const char *what) {
    const uint32_t claimed = claim_now(bench, file);
    const uint32_t expected = expected_claim(file);
    bench.check(claimed == expected, "%s: CLAIM of file %u 0x%08x, expected 0x%08x", what, file,
                claimed, expected);
  }

  // Every file of the chain holds its identities and its line is high. The
  // watched file's line falls last, so the bank's round robin starts the next
  // search at local file 0 and every file of the chain is ahead of it.
  std::vector<std::vector<unsigned>> prepare() {
    std::vector<std::vector<unsigned>> ids;
    std::vector<TxnPtr> sets;
    for (unsigned file : files) {
      ids.push_back(pick());
      for (unsigned identity : ids.back()) {
        sets.push_back(bench.doorbell(file, identity));
        model.set(file, identity);
      }
    }
    for (const TxnPtr &txn : sets) bench.wait(txn);
    for (unsigned file : files)
      bench.check(wait_line(bench, file, true, 200) && model.line(model.slot_of(file)),
                  "line of file %u not asserted before the chain", file);

    const unsigned identity = 1 + unsigned(bench.rng() % (NUM_IDS - 1));
    bench.wait(bench.doorbell(watched, identity));
    model.set(watched, identity);
    bench.check(wait_line(bench, watched, true, 200), "line of file %u not asserted", watched);
    claim_checked(watched, "set-up");
    bench.check(wait_line(bench, watched, false, 200), "line of file %u still asserted", watched);
    bench.drain();
    bench.step(40);
    return ids;
  }

  // The claims and clears start together, and the doorbell to the watched
  // file offset cycles later.
  TrialResult run(unsigned offset) {
    const std::vector<std::vector<unsigned>> ids = prepare();
    bench.check(bench.db.idle(), "the doorbell port is busy before the doorbell");
    bench.check(!bench.irq(watched), "line of file %u high before the doorbell", watched);

    const uint64_t start = bench.cycle + 2;
    // The port may offer a clear of the file ahead of its claim, which then
    // counts 4 cycles more. A claim's rescan may find each word emptied in
    // turn, and each clear causes a rescan that may find the word of a later
    // clear emptied.
    std::vector<ChainOp> ops;
    std::vector<TxnPtr> claims;
    std::vector<std::vector<TxnPtr>> cleared(files.size());
    for (size_t n = 0; n < files.size(); ++n) {
      claims.push_back(bench.rg_read(files[n], BC_RG_CLAIM, 0, 2, BURST_INCR, start));
      ops.push_back({claims.back(), files[n], OPERATION_CYCLES + (clears ? READ_BEHIND_CYCLES : 0),
                     1 + clears});
      for (unsigned clear = 0; clear < clears; ++clear) {
        cleared[n].push_back(bench.rg_write(files[n], BC_RG_CLEAR_PEND, {ids[n][1 + clear]}, 2,
                                            BURST_INCR, start));
        ops.push_back({cleared[n].back(), files[n], OPERATION_CYCLES, clears - clear});
      }
    }
    const unsigned identity = 1 + unsigned(bench.rng() % (NUM_IDS - 1));
    TxnPtr set = bench.doorbell(watched, identity, start + offset);

    std::vector<uint64_t> fell(files.size(), NEVER);
    uint64_t rose = NEVER;
    bench.monitors.push_back([&](uint64_t cycle) {
      for (size_t n = 0; n < files.size(); ++n)
        if (fell[n] == NEVER && !bench.irq(files[n])) fell[n] = cycle;
      if (rose == NEVER && set->addr_done && set->data_done && bench.irq(watched)) rose = cycle;
    });
    bench.run_until([&] { return rose != NEVER; }, 4000, "line of the watched file never rose");
    bench.drain();
    const auto all_fell = [&] {
      return std::none_of(fell.begin(), fell.end(), [](uint64_t at) { return at == NEVER; });
    };
    bench.run_until(all_fell, 400, "a line of the chain stays asserted");
    bench.monitors.pop_back();

    // the reference model takes the chain before the doorbell, which touches another file
    for (size_t n = 0; n < files.size(); ++n) {
      const uint32_t expected = expected_claim(files[n]);
      const uint32_t claimed = claims[n]->rdata.empty() ? 0 : uint32_t(claims[n]->rdata[0]);
      bench.check(claimed == expected, "offset %u: CLAIM of file %u 0x%08x, expected 0x%08x",
                  offset, files[n], claimed, expected);
      for (unsigned clear = 0; clear < clears; ++clear)
        model.register_write(
            AddrPhase{model.slot_of(files[n]) * BC_PAGE_BYTES + BC_RG_CLEAR_PEND, 0, 2, 1},
            {WriteBeat{ids[n][1 + clear], 0x0F}});
      bench.check(!model.line(model.slot_of(files[n])), "the model keeps file %u deliverable",
                  files[n]);
    }
    model.set(watched, identity);
    bench.check(model.line(model.slot_of(watched)), "the model gives file %u no line", watched);

    // The queue wait counts each operation that can be ahead of the doorbell:
    // taken at its port by the doorbell's response and not finished when the
    // doorbell was accepted. A claim has finished once it is answered, and
    // both operations of a file once its line has fallen, because the line
    // falls only when the file is empty.
    TrialResult result;
    const uint64_t accepted = accepted_cycle(*set);
    const uint64_t answered = set->resp_cycle;
    std::vector<uint64_t> costs;
    for (const ChainOp &op : ops) {
      const AxiTxn &txn = *op.txn;
      if (!taken(txn) || accepted_cycle(txn) > answered) continue;
      const size_t index = size_t(std::find(files.begin(), files.end(), op.file) - files.begin());
      const bool line_down = fell[index] <= accepted;
      const bool finished = (!txn.write && txn.done && txn.resp_cycle <= accepted) || line_down;
      if (finished) {
        if (!line_down) result.late_rescans += op.rescans;
        continue;
      }
      costs.push_back(op.cycles + RESCAN_CYCLES * op.rescans);
    }
    std::sort(costs.rbegin(), costs.rend());
    result.ops_ahead = std::min(costs.size(), OPERATIONS_AHEAD);
    for (size_t n = 0; n < result.ops_ahead; ++n) result.wait += costs[n];

    // a file whose line fell by then has sent its only change
    for (uint64_t at : fell)
      if (at > accepted) ++result.files_ahead;
    result.files_ahead = std::min(result.files_ahead, FILES_TAKEN_AHEAD);
    result.bound = LINE_BOUND_CYCLES + result.wait + result.files_ahead;
    result.latency = rose - accepted;

    // cycles relative to the doorbell's acceptance
    append(result.trace,
           "    %zu files, %s, offset %u: doorbell to file %u accepted at cycle %llu, answered "
           "%+lld, line rose %+lld\n",
           files.size(), form().c_str(), offset, watched, (unsigned long long)accepted,
           since(answered, accepted), since(rose, accepted));
    for (size_t n = 0; n < files.size(); ++n) {
      append(result.trace, "      file %u (local %u): CLAIM address %+lld, answer %+lld",
             files[n], files[n] / NUM_BANKS, since(claims[n]->addr_cycle, accepted),
             since(claims[n]->resp_cycle, accepted));
      for (const TxnPtr &clear : cleared[n])
        append(result.trace, ", CLEAR_PEND accepted %+lld, answered %+lld",
               since(accepted_cycle(*clear), accepted), since(clear->resp_cycle, accepted));
      append(result.trace, ", line fell %+lld\n", since(fell[n], accepted));
    }
    append(result.trace, "      bound %llu = 16 + queue wait %llu (%zu operations ahead) + %llu "
                         "files taken ahead; %llu rescans of answered claims not counted\n",
           (unsigned long long)result.bound, (unsigned long long)result.wait, result.ops_ahead,
           (unsigned long long)result.files_ahead, (unsigned long long)result.late_rescans);

    // the watched file is emptied again, its claim checked
    claim_checked(watched, "after the doorbell");
    bench.check(wait_line(bench, watched, false, 200), "line of file %u still asserted", watched);
    bench.drain();
    return result;
  }
};

}  // namespace

// Claims to several files of one bank, each emptying its file, start together
// so that their rescans and line changes follow one another, and a doorbell to
// the idle, unmoderated file with the highest local index of the bank comes at
// every offset from the first claim until the chain has settled. Its line must
// rise within the bound of Interrupt lines: 16 cycles, the queue wait of the
// operations that can be ahead of it with the rescans that they cause, and one
// cycle for each file of the bank with a line change that can be taken ahead.
BC_TEST(line_rescan_chain, 8000000) {
  start(bench, 100);
  tight(bench);
  Model model(built_size());
  const unsigned watched = files_in_bank(BANK, FILES_PER_BANK - 1);

  for (unsigned index = 0; index < FILES_PER_BANK; ++index) {
    const unsigned file = files_in_bank(BANK, index);
    enable_all(bench, file);
    for (unsigned word = 0; word < WORDS; ++word)
      model.execute(file, FileOp{OpKind::WriteEn, word, ~0ull});
    model.execute(file, FileOp{OpKind::WriteDeliver, 0, 1});
  }
  bench.drain();

  double worst_margin = -1e9;
  uint64_t worst_latency = 0;
  unsigned trials = 0;
  unsigned bare = 0;
  unsigned crowded = 0;
  std::string worst_trace;
  // The longest chains of three clears add run time and no case of their own.
  for (unsigned clears : {0u, 1u, 3u}) {
    for (unsigned length : {3u, 7u, 15u, 63u}) {
      if (length > FILES_PER_BANK - 1 || (clears == 3 && length > 15)) continue;
      RescanChain chain{bench, model, {}, watched, clears};
      for (unsigned index = 0; index < length; ++index)
        chain.files.push_back(files_in_bank(BANK, index));

      // Offsets run one cycle apart through the start of the chain and then 5
      // apart, which still meets every phase of a pattern that repeats every
      // 2, 3, 4 or 6 cycles, until four doorbells in a row find the chain
      // settled.
      TrialResult latest;
      unsigned latest_offset = 0;
      unsigned offset = 0;
      unsigned settled = 0;
      for (;; offset += offset < 48 ? 1 : 5) {
        const TrialResult result = chain.run(offset);
        ++trials;
        if (result.bound == LINE_BOUND_CYCLES) ++bare;
        if (result.ops_ahead > 0 && result.files_ahead > 0) ++crowded;
        const double margin = double(result.latency) - double(result.bound);
        bench.check(margin <= 0,
                    "line of file %u rose %llu cycles after its doorbell, bound %llu\n%s", watched,
                    (unsigned long long)result.latency, (unsigned long long)result.bound,
                    result.trace.c_str());
        worst_margin = std::max(worst_margin, margin);
        if (result.latency > latest.latency) {
          latest = result;
          latest_offset = offset;
        }
        if (result.latency > worst_latency) {
          worst_latency = result.latency;
          worst_trace = result.trace;
        }
        const bool quiet =
            result.ops_ahead == 0 && result.files_ahead == 0 && result.late_rescans == 0;
        settled = quiet ? settled + 1 : 0;
        if (settled == 4 || offset >= 2000) break;
      }
      bench.note("%u files, %s each, offsets 0 to %u: latest line at offset %u, %llu cycles "
                 "after the doorbell, bound %llu (queue wait %llu of %zu operations, %llu files "
                 "ahead), %llu rescans of answered claims uncounted",
                 length, chain.form().c_str(), offset, latest_offset,
                 (unsigned long long)latest.latency, (unsigned long long)latest.bound,
                 (unsigned long long)latest.wait, latest.ops_ahead,
                 (unsigned long long)latest.files_ahead, (unsigned long long)latest.late_rescans);
    }
  }
  bench.note("%u doorbells, %u of them behind operations and line changes of the chain and %u "
             "with nothing counted ahead (bound 16), latest line %llu cycles after its doorbell, "
             "closest to its bound by %.0f cycles",
             trials, crowded, bare, (unsigned long long)worst_latency, -worst_margin);
  bench.check(crowded > 0 && bare > 0, "the doorbells missed the chain or never found it settled");
  std::printf("  the latest line:\n%s", worst_trace.c_str());
  bench.measure("line past its bound behind rescans", worst_margin, 0, true);
}

}  // namespace bc
