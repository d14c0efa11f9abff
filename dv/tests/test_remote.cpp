#include <algorithm>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "common.h"
#include "wired_common.h"

namespace bc {

namespace {

constexpr uint64_t NEVER = UINT64_MAX;
// a counter shows an event at most 4 cycles after its response
constexpr unsigned COUNTER_DELAY = 5;
constexpr unsigned PORT_WRITES = 32;
constexpr unsigned OTHER_SOURCES = 3;

uint64_t bit_of(uint32_t identity) { return 1ull << (identity % 64); }

uint16_t remote_en_addr(unsigned file) {
  return uint16_t(BC_CFG_REMOTE_EN(BC_REMOTE_EN_REG(file)));
}

void quick_remote(Bench &bench) {
  bench.rd.knobs.aw_gap_pct = 0;
  bench.rd.knobs.w_gap_pct = 0;
  bench.rd.knobs.ar_gap_pct = 0;
  bench.rd.knobs.w_lead = 1;
  bench.rd.knobs.bready_pct = 100;
  bench.rd.knobs.rready_pct = 100;
}

void start_remote(Bench &bench) {
  start(bench, 100);
  tight(bench);
  quick_remote(bench);
  remote_open_all(bench);
}

// closes or opens one file and returns the completed transfer
ApbPtr write_remote_en(Bench &bench, unsigned file, bool open) {
  const uint32_t value = bench.apb_read(remote_en_addr(file));
  const uint32_t bit = BC_REMOTE_EN_BIT(file);
  ApbPtr write = bench.apb_post(true, remote_en_addr(file), open ? value | bit : value & ~bit);
  bench.wait(write);
  bench.check(!write->slverr, "REMOTE_EN write for file %u refused", file);
  return write;
}

uint32_t counter(Bench &bench, uint32_t addr) {
  bench.step(COUNTER_DELAY);
  return bench.apb_read(uint16_t(addr));
}

std::vector<uint64_t> read_words(Bench &bench, unsigned slot, uint32_t base) {
  TxnPtr txn = bench.rg_read(slot, base, uint8_t(WORDS - 1), 3);
  bench.wait(txn);
  return txn->rdata;
}

// claims a slot empty and returns the identities
std::set<uint32_t> claim_everything(Bench &bench, unsigned slot, unsigned file) {
  std::set<uint32_t> found;
  for (unsigned n = 0; n <= NUM_IDS; ++n) {
    const uint32_t result = claim_now(bench, slot);
    if (!identity_of(result)) break;
    bench.check(file_of(result) == file, "slot %u: CLAIM 0x%08x names file %u, expected %u",
                slot, result, file_of(result), file);
    bench.check(found.insert(identity_of(result)).second, "slot %u: identity %u claimed twice",
                slot, identity_of(result));
  }
  return found;
}

bool handshake_done(const TxnPtr &txn) { return txn->addr_done && txn->data_done; }

uint64_t accepted_cycle(const TxnPtr &txn) { return std::max(txn->addr_cycle, txn->last_data_cycle); }

// doorbell traffic on the remote port
class RemoteStream : public Agent {
 public:
  explicit RemoteStream(Bench &bench) : bench_(bench) {}

  void drive(uint64_t) override {
    if (!enabled) return;
    if (bench_.rd.writes_open() - bench_.rd.writes_unanswered() >= backlog) return;
    if (int(bench_.rng() % 100) >= rate_pct) return;
    const unsigned file = pick_file ? pick_file() : unsigned(bench_.rng() % NUM_FILES);
    const uint32_t identity =
        pick_identity ? pick_identity(file) : uint32_t(1 + bench_.rng() % (NUM_IDS - 1));
    TxnPtr txn = bench_.remote_doorbell(file, identity);
    ++doorbells;
    if (on_submit) on_submit(file, identity, txn);
  }

  bool enabled = false;
  int rate_pct = 100;
  unsigned backlog = 4;
  std::function<unsigned()> pick_file;
  std::function<uint32_t(unsigned)> pick_identity;
  std::function<void(unsigned, uint32_t, const TxnPtr &)> on_submit;
  uint64_t doorbells = 0;

 private:
  Bench &bench_;
};

struct Ring {
  unsigned file;
  uint32_t identity;
  TxnPtr txn;
};

}  // namespace

// Both doorbell ports on one word: in the same cycle, back to back while the
// word is in its read-modify-write, and a remote set racing a claim of the
// same identity, where either order is allowed but nothing is lost or doubled.
BC_TEST(remote_same_row, 600000) {
  start_remote(bench);
  const unsigned file = fold(77);
  const unsigned word = 5;
  enable_slots(bench, {file});

  unsigned together = 0, trials = 0;
  uint64_t expected = 0;
  for (unsigned trial = 0; trial < 64; ++trial) {
    const uint32_t local = 64 * word + uint32_t(bench.rng() % 64);
    const uint32_t remote = trial % 4 == 0 ? local : 64 * word + uint32_t(bench.rng() % 64);
    const uint64_t at = bench.cycle + 4;
    TxnPtr first = bench.doorbell(file, local, at);
    TxnPtr second = bench.remote_doorbell(file, remote, at);
    bench.wait(first);
    bench.wait(second);
    bench.check(first->resp == RESP_OKAY && second->resp == RESP_OKAY,
                "trial %u: doorbells answered %u and %u", trial, first->resp, second->resp);
    if (first->addr_cycle == second->addr_cycle && first->last_data_cycle == second->last_data_cycle)
      ++together;
    expected |= bit_of(local) | bit_of(remote);
    ++trials;
    if (trial % 8 == 7) {
      const uint64_t taken = bench.rg_read_now(file, BC_RG_TAKE(word));
      bench.check(taken == expected, "trial %u: TAKE[%u] 0x%016llx, both ports set 0x%016llx",
                  trial, word, (unsigned long long)taken, (unsigned long long)expected);
      expected = 0;
    }
  }
  bench.check(together > 0, "the two ports never rang the word in the same cycle");

  // back to back from both ports
  std::vector<TxnPtr> rings;
  expected = 0;
  for (unsigned n = 0; n < 300; ++n) {
    const uint32_t local = 64 * word + uint32_t(bench.rng() % 64);
    const uint32_t remote = 64 * word + (n % 3 ? uint32_t(bench.rng() % 64) : 17);
    rings.push_back(bench.doorbell(file, local));
    rings.push_back(bench.remote_doorbell(file, remote));
    expected |= bit_of(local) | bit_of(remote);
  }
  bench.drain();
  unsigned refused = 0;
  for (auto &ring : rings) refused += ring->resp != RESP_OKAY;
  bench.check(refused == 0, "%u of the back-to-back doorbells refused", refused);
  const uint64_t taken = bench.rg_read_now(file, BC_RG_TAKE(word));
  bench.check(taken == expected, "TAKE[%u] 0x%016llx after 600 back-to-back sets, expected 0x%016llx",
              word, (unsigned long long)taken, (unsigned long long)expected);

  // the same with claims and back-pressure, checked by the scoreboard
  bench.set_backpressure(60);
  bench.rd.knobs.bready_pct = 60;
  CoreClaimer cores(bench);
  cores.enabled = true;
  cores.per_mille = 300;
  cores.max_per_slot = 2;
  cores.follow_lines = false;
  cores.slot_filter = [file](unsigned slot) { return slot == file; };
  bench.agents = {&cores};
  for (unsigned n = 0; n < 300; ++n) {
    bench.doorbell(file, 64 * word + uint32_t(bench.rng() % 64));
    bench.remote_doorbell(file, 64 * word + uint32_t(bench.rng() % 64));
  }
  bench.drain();
  bench.agents.clear();
  bench.set_backpressure(100);
  bench.rd.knobs.bready_pct = 100;
  bench.drain();
  claim_everything(bench, file, file);

  // remote set and claim of one identity in the same cycle
  const unsigned other = fold(201);
  const uint32_t worse = 900;
  enable_slots(bench, {other});
  bench.wait(bench.remote_doorbell(other, worse));
  unsigned same = 0, set_first = 0, claim_first = 0;
  for (unsigned trial = 0; trial < 70; ++trial) {
    const int offset = int(trial % 7) - 3;
    const uint32_t identity = 8 + trial;
    const uint64_t at = bench.cycle + 6;
    TxnPtr set = bench.remote_doorbell(other, identity, at);
    TxnPtr claim = bench.rg_read(other, BC_RG_CLAIM, 0, 2, BURST_INCR, uint64_t(int64_t(at) + offset));
    bench.wait(set);
    bench.wait(claim);
    bench.check(set->resp == RESP_OKAY, "trial %u: remote doorbell answered %u", trial, set->resp);
    if (set->addr_cycle == claim->addr_cycle && set->last_data_cycle == claim->addr_cycle) ++same;

    const uint32_t result = uint32_t(claim->rdata[0]);
    const bool got_set = result == claim_value(other, identity);
    bench.check(got_set || result == claim_value(other, worse),
                "trial %u: CLAIM 0x%08x, expected identity %u or %u", trial, result, identity, worse);
    if (claim->addr_cycle > set->resp_cycle)
      bench.check(got_set, "trial %u: CLAIM after the set's response missed identity %u", trial,
                  identity);
    if (std::max(set->addr_cycle, set->last_data_cycle) > claim->first_resp_cycle)
      bench.check(!got_set, "trial %u: CLAIM returned a set that arrived after its data", trial);
    (got_set ? set_first : claim_first)++;

    // the other identity is left, then nothing
    const uint32_t next = claim_now(bench, other);
    const uint32_t left = got_set ? worse : identity;
    bench.check(next == claim_value(other, left), "trial %u: second CLAIM 0x%08x, expected identity %u",
                trial, next, left);
    const uint32_t last = claim_now(bench, other);
    bench.check(last == 0, "trial %u: third CLAIM 0x%08x, expected 0", trial, last);
    bench.wait(bench.remote_doorbell(other, worse));
  }
  bench.check(same > 0, "no remote doorbell met its claim in the same cycle");
  bench.drain();
  bench.note("%u pairs on word %u of file %u from both ports, %u in the same cycle; 1,200 "
             "back-to-back sets; 70 remote set and claim races, %u in the same cycle, set first "
             "%u times, claim first %u times",
             trials, word, file, together, same, set_first, claim_first);
}

// A REMOTE_EN write that completes between a doorbell's address and its data
// applies to it. Held data meets a closing write and is refused, held data
// meets an opening write and sets its identity, and the same with the
// address held behind early data.
BC_TEST(remote_held_data, 600000) {
  start_remote(bench);
  const std::vector<unsigned> files = fold({3, 70, 141, 212, 283, 354, 425, 496});
  unsigned refused = 0, taken = 0;

  for (unsigned round = 0; round < 48; ++round) {
    const unsigned file = files[round % files.size()];
    const unsigned gap = round % 4;
    const bool address_first = (round / 4) % 2 == 0;
    const bool closing = (round / 8) % 2 == 0;
    const uint32_t identity = 64 * (1 + round % (WORDS - 1)) + uint32_t(bench.rng() % 64);
    bench.rd.knobs.w_lead = address_first ? 0 : 1;
    write_remote_en(bench, file, closing);
    const uint32_t errors_before = counter(bench, BC_CFG_REMOTE_ERR_COUNT);

    TxnPtr ring = bench.remote_doorbell(file, identity);
    if (address_first) {
      ring->data_not_before = NEVER;
      bench.run_until([&] { return ring->addr_done; }, 200, "remote address not accepted");
      bench.step(2);
      bench.check(!ring->data_done, "round %u: data accepted while held", round);
    } else {
      ring->addr_not_before = NEVER;
      bench.run_until([&] { return ring->data_done; }, 200, "remote data not accepted ahead");
      bench.step(2);
      bench.check(!ring->addr_done, "round %u: address accepted while held", round);
    }
    ApbPtr write = write_remote_en(bench, file, !closing);
    if (address_first)
      ring->data_not_before = write->done_cycle + 1 + gap;
    else
      ring->addr_not_before = write->done_cycle + 1 + gap;
    bench.wait(ring);
    bench.check(std::max(ring->addr_cycle, ring->last_data_cycle) > write->done_cycle,
                "round %u: the held handshake came before the REMOTE_EN write", round);

    const uint64_t pending = bench.rg_read_now(file, BC_RG_PENDING(identity / 64));
    const uint32_t errors = counter(bench, BC_CFG_REMOTE_ERR_COUNT);
    if (closing) {
      ++refused;
      bench.check(ring->resp == RESP_SLVERR,
                  "round %u: %s held across the closing of file %u answered %u, expected SLVERR",
                  round, address_first ? "data" : "address", file, ring->resp);
      bench.check(pending == 0, "round %u: refused doorbell set PENDING[%u] 0x%016llx", round,
                  identity / 64, (unsigned long long)pending);
      bench.check(errors == errors_before + 1, "round %u: REMOTE_ERR_COUNT %u, expected %u", round,
                  errors, errors_before + 1);
    } else {
      ++taken;
      bench.check(ring->resp == RESP_OKAY,
                  "round %u: %s held across the opening of file %u answered %u, expected OKAY",
                  round, address_first ? "data" : "address", file, ring->resp);
      bench.check(pending == bit_of(identity), "round %u: PENDING[%u] 0x%016llx, expected 0x%016llx",
                  round, identity / 64, (unsigned long long)pending,
                  (unsigned long long)bit_of(identity));
      bench.check(errors == errors_before, "round %u: REMOTE_ERR_COUNT moved to %u", round, errors);
      bench.rg_write_now(file, BC_RG_PENDING(identity / 64), 0);
    }
  }
  bench.drain();
  bench.note("%u doorbells refused by a close and %u taken after an open, the write between the "
             "address and data handshakes, 0 to 3 cycles before the held one",
             refused, taken);
}

// Closing a file under remote traffic: once STATUS.REMOTE_BUSY reads 0, a TAKE
// of every word holds every set that the remote port answered OKAY, and every
// later doorbell to the file is refused.
BC_TEST(remote_close_take, 1000000) {
  start_remote(bench);
  bench.apb_write(BC_CFG_REMOTE_ERR_COUNT, 0);
  std::vector<unsigned> targets;
  for (unsigned bank = 0; bank < NUM_BANKS; ++bank) targets.push_back(files_in_bank(bank, 1));

  // local traffic keeps away from every target, so a TAKE finds only its own round's sets
  std::vector<unsigned> others;
  for (unsigned file = 0; file < NUM_FILES; ++file)
    if (std::find(targets.begin(), targets.end(), file) == targets.end()) others.push_back(file);
  unsigned target = targets[0];
  std::vector<Ring> rings;
  RemoteStream stream(bench);
  stream.backlog = 12;
  // REMOTE_BUSY covers the doorbells of every file, so remote traffic to other files could hold
  // it at 1 for as long as it runs
  stream.pick_file = [&] { return target; };
  stream.on_submit = [&](unsigned file, uint32_t identity, const TxnPtr &txn) {
    rings.push_back({file, identity, txn});
  };
  MeshMaster mesh(bench);
  mesh.rate_pct = 50;
  mesh.pick_file = [&] { return others[bench.rng() % others.size()]; };
  bench.agents = {&stream, &mesh};

  unsigned rounds = 0, polls_worst = 0, sets_seen = 0, late_refused = 0;
  uint64_t refusals = 0;
  for (unsigned round = 0; round < 3 * NUM_BANKS && round < 24; ++round) {
    target = targets[round % targets.size()];
    rings.clear();
    stream.enabled = true;
    mesh.enabled = true;
    bench.step(100 + unsigned(bench.rng() % 200));

    ApbPtr close = write_remote_en(bench, target, false);
    unsigned polls = 0;
    uint32_t status = 0;
    do {
      status = bench.apb_read(BC_CFG_STATUS);
      ++polls;
    } while ((status & BC_STATUS_REMOTE_BUSY) && polls < 400);
    bench.check(!(status & BC_STATUS_REMOTE_BUSY), "round %u: REMOTE_BUSY still 1 after %u reads",
                round, polls);
    polls_worst = std::max(polls_worst, polls);
    TxnPtr take = bench.rg_read(target, BC_RG_TAKE(0), uint8_t(WORDS - 1), 3);
    bench.wait(take);
    bench.step(60);
    stream.enabled = false;
    mesh.enabled = false;
    bench.drain();
    const std::vector<uint64_t> after = read_words(bench, target, BC_RG_PENDING(0));

    std::vector<uint64_t> okay(WORDS, 0);
    for (const Ring &ring : rings) {
      if (ring.file != target) continue;
      if (ring.txn->resp == RESP_OKAY) {
        okay[ring.identity / 64] |= bit_of(ring.identity);
        const bool both_after =
            ring.txn->addr_cycle > close->done_cycle && ring.txn->last_data_cycle > close->done_cycle;
        bench.check(!both_after, "round %u: doorbell of identity %u accepted after the close, "
                    "answered OKAY", round, ring.identity);
        bench.check((take->rdata[ring.identity / 64] & bit_of(ring.identity)) != 0,
                    "round %u: identity %u of file %u answered OKAY and missing from TAKE", round,
                    ring.identity, target);
        ++sets_seen;
      } else {
        bench.check(ring.txn->resp == RESP_SLVERR, "round %u: doorbell answered %u", round,
                    ring.txn->resp);
        ++refusals;
        if (ring.txn->addr_cycle > take->addr_cycle) ++late_refused;
      }
    }
    for (unsigned word = 0; word < WORDS; ++word) {
      bench.check((take->rdata[word] & ~okay[word]) == 0,
                  "round %u: TAKE[%u] 0x%016llx holds bits no answered doorbell set (0x%016llx)",
                  round, word, (unsigned long long)take->rdata[word], (unsigned long long)okay[word]);
      bench.check(after[word] == 0, "round %u: PENDING[%u] 0x%016llx after the TAKE of a closed file",
                  round, word, (unsigned long long)after[word]);
    }
    write_remote_en(bench, target, true);
    ++rounds;
  }
  bench.agents.clear();
  const uint32_t errors = counter(bench, BC_CFG_REMOTE_ERR_COUNT);
  bench.check(errors == refusals, "REMOTE_ERR_COUNT %u, %llu doorbells refused", errors,
              (unsigned long long)refusals);
  bench.note("%u closes under traffic, REMOTE_BUSY 0 after up to %u STATUS reads, %u answered "
             "sets all in the TAKE, %llu refused (%u after the TAKE)",
             rounds, polls_worst, sets_seen, (unsigned long long)refusals, late_refused);
}

// A full-rate remote stream to file B goes on after file A is closed. Only
// doorbells checked by the closing write count in REMOTE_BUSY, so the bit
// falls while B's stream runs, and a TAKE of A after the read of 0 holds every
// set to A that was answered OKAY. Each of the port's 32 writes enters its
// queue after at most 14 operations of 2 cycles, and a STATUS read takes at
// least 2 cycles, which bounds the reads.
BC_TEST(remote_busy_other_files, 1000000) {
  constexpr unsigned OPERATIONS_AHEAD = 14;
  constexpr unsigned OPERATION_CYCLES = 2;
  constexpr unsigned READ_CYCLES = 2;
  constexpr unsigned READ_LIMIT =
      PORT_WRITES * OPERATIONS_AHEAD * OPERATION_CYCLES / READ_CYCLES + 1;
  start_remote(bench);

  unsigned file_a = 0, file_b = 0;
  bool closed = false;
  std::vector<Ring> rings;
  RemoteStream stream(bench);
  stream.pick_file = [&] { return closed || (bench.rng() & 1) ? file_b : file_a; };
  stream.on_submit = [&](unsigned file, uint32_t identity, const TxnPtr &txn) {
    rings.push_back({file, identity, txn});
  };
  bench.agents = {&stream};

  unsigned polls_worst = 0, sets_seen = 0, refused = 0;
  uint64_t stream_during_polls = 0;
  for (unsigned round = 0; round < 8; ++round) {
    const unsigned bank = round % NUM_BANKS;
    const unsigned other_bank = round % 2 ? bank : (bank + 1) % NUM_BANKS;
    file_a = files_in_bank(bank, 1);
    file_b = files_in_bank(other_bank, 2);
    rings.clear();
    closed = false;
    stream.enabled = true;
    bench.step(150 + unsigned(bench.rng() % 100));

    ApbPtr close = write_remote_en(bench, file_a, false);
    closed = true;
    unsigned polls = 0;
    uint32_t status = 0;
    uint64_t last_poll = close->done_cycle;
    do {
      ApbPtr read = bench.apb_post(false, BC_CFG_STATUS);
      bench.wait(read);
      status = read->rdata;
      last_poll = read->done_cycle;
      ++polls;
    } while ((status & BC_STATUS_REMOTE_BUSY) && polls < READ_LIMIT);
    bench.check(!(status & BC_STATUS_REMOTE_BUSY),
                "round %u: REMOTE_BUSY still 1 after %u reads with the stream on file %u", round,
                polls, file_b);
    polls_worst = std::max(polls_worst, polls);
    TxnPtr take = bench.rg_read(file_a, BC_RG_TAKE(0), uint8_t(WORDS - 1), 3);
    bench.wait(take);

    for (const Ring &ring : rings)
      if (ring.file == file_b && ring.txn->addr_done && ring.txn->addr_cycle > close->done_cycle &&
          ring.txn->addr_cycle <= last_poll)
        ++stream_during_polls;
    stream.enabled = false;
    bench.drain();
    const std::vector<uint64_t> after = read_words(bench, file_a, BC_RG_PENDING(0));

    std::vector<uint64_t> okay(WORDS, 0);
    for (const Ring &ring : rings) {
      if (ring.file != file_a) continue;
      if (ring.txn->resp != RESP_OKAY) {
        bench.check(ring.txn->resp == RESP_SLVERR, "round %u: doorbell to file %u answered %u",
                    round, file_a, ring.txn->resp);
        ++refused;
        continue;
      }
      okay[ring.identity / 64] |= bit_of(ring.identity);
      bench.check(accepted_cycle(ring.txn) < close->done_cycle,
                  "round %u: doorbell of identity %u accepted after the close, answered OKAY",
                  round, ring.identity);
      bench.check((take->rdata[ring.identity / 64] & bit_of(ring.identity)) != 0,
                  "round %u: identity %u of file %u answered OKAY and missing from TAKE", round,
                  ring.identity, file_a);
      ++sets_seen;
    }
    for (unsigned word = 0; word < WORDS; ++word) {
      bench.check((take->rdata[word] & ~okay[word]) == 0,
                  "round %u: TAKE[%u] 0x%016llx holds bits no answered doorbell set (0x%016llx)",
                  round, word, (unsigned long long)take->rdata[word], (unsigned long long)okay[word]);
      bench.check(after[word] == 0, "round %u: PENDING[%u] 0x%016llx after the TAKE of a closed file",
                  round, word, (unsigned long long)after[word]);
    }
    read_words(bench, file_b, BC_RG_TAKE(0));
    write_remote_en(bench, file_a, true);
  }
  bench.agents.clear();
  bench.check(sets_seen > 0, "no doorbell to a closed file was answered OKAY");
  bench.check(stream_during_polls > 0, "no doorbell to the open file was accepted while polling");
  bench.note("8 closes beside a full-rate stream to another file, REMOTE_BUSY 0 after up to %u "
             "of %u allowed STATUS reads, %llu doorbells to the open file during the reads, %u "
             "sets in the TAKE, %u refused",
             polls_worst, READ_LIMIT, (unsigned long long)stream_during_polls, sets_seen, refused);
}

// A bank takes one operation a cycle from all sources, so both ports on one
// bank share it, and each port alone on its own bank runs at full rate. The
// traffic of each port stays in one row, so the bank queue merges it and
// always has room.
BC_TEST(remote_bank_rate, 600000) {
  start_remote(bench);
  const unsigned window = 4000;
  const unsigned bank = 3 % NUM_BANKS;
  MeshMaster mesh(bench);
  mesh.backlog = 8;
  RemoteStream stream(bench);
  stream.backlog = 8;
  bench.agents = {&mesh, &stream};

  auto run = [&](unsigned local_file, unsigned remote_file, unsigned local_word,
                 unsigned remote_word, double &local_rate, double &remote_rate) {
    mesh.pick_file = [=] { return local_file; };
    mesh.pick_identity = [&, local_word](unsigned) {
      return uint32_t(64 * local_word + bench.rng() % 64);
    };
    stream.pick_file = [=] { return remote_file; };
    stream.pick_identity = [&, remote_word](unsigned) {
      return uint32_t(64 * remote_word + bench.rng() % 64);
    };
    mesh.enabled = true;
    stream.enabled = true;
    bench.step(200);
    const uint64_t local_before = bench.db.writes_accepted;
    const uint64_t remote_before = bench.rd.writes_accepted;
    bench.step(window);
    local_rate = double(bench.db.writes_accepted - local_before) / window;
    remote_rate = double(bench.rd.writes_accepted - remote_before) / window;
    mesh.enabled = false;
    stream.enabled = false;
    bench.drain();
  };

  // one bank, one row and then two files
  const unsigned file_a = files_in_bank(bank, 1);
  const unsigned file_b = files_in_bank(bank, 2);
  double row_local = 0, row_remote = 0, files_local = 0, files_remote = 0;
  run(file_a, file_a, 3, 3, row_local, row_remote);
  run(file_a, file_b, 4, 9, files_local, files_remote);
  // the ports can hold up to 32 accepted writes each that have not entered a queue
  const double ceiling = 1.0 + 2.0 * PORT_WRITES / window;
  bench.note("one row of file %u: %.3f and %.3f per cycle; files %u and %u of bank %u: %.3f and "
             "%.3f per cycle",
             file_a, row_local, row_remote, file_a, file_b, bank, files_local, files_remote);
  bench.check(row_local + row_remote <= ceiling && files_local + files_remote <= ceiling,
              "one bank took more than one doorbell a cycle");
  bench.measure("one row, doorbell port per cycle", row_local, 0.45, false);
  bench.measure("one row, remote port per cycle", row_remote, 0.45, false);
  bench.measure("one bank, doorbell port per cycle", files_local, 0.45, false);
  bench.measure("one bank, remote port per cycle", files_remote, 0.45, false);

  if (NUM_BANKS > 1) {
    const unsigned other = files_in_bank((bank + 1) % NUM_BANKS, 1);
    double local = 0, remote = 0;
    run(file_a, other, 6, 2, local, remote);
    bench.note("banks %u and %u: %.3f and %.3f per cycle", bank, bank_of(other), local, remote);
    bench.measure("own bank, doorbell port per cycle", local, 0.9, false);
    bench.measure("own bank, remote port per cycle", remote, 0.9, false);
  }
  bench.agents.clear();
  bench.drain();
}

namespace {

// one doorbell on each doorbell port and a SET_PEND, to files of the bank whose
// lines stay low, all shown to the ports in one cycle
void load_bank(Bench &bench, const std::vector<unsigned> &files, uint64_t at) {
  auto identity = [&](unsigned word) { return uint32_t(64 * word + 1 + bench.rng() % 63); };
  bench.doorbell(files[0], identity(unsigned(bench.rng() % WORDS)), at);
  bench.remote_doorbell(files[1], identity(unsigned(bench.rng() % WORDS)), at);
  bench.rg_write32(files[2], BC_RG_SET_PEND, identity(unsigned(bench.rng() % WORDS)), at);
}

}  // namespace

// A wired message, fixed or steered, meets one operation from each of the
// other three sources at its bank router, the operations shown at the ports
// from 4 cycles before the edge to 19 after it. The line bound of each grows
// by one cycle for each operation taken ahead, at most three.
BC_TEST(remote_wired_load, 800000) {
  WiredBench wired(bench);
  wired.start();
  quick_remote(bench);
  remote_open_all(bench);

  // every bank keeps its clock, so no restart adds to the bounds
  const unsigned last_index = NUM_FILES / NUM_BANKS - 1;
  for (unsigned bank = 0; bank < NUM_BANKS; ++bank) bench.doorbell(files_in_bank(bank, last_index), 1000);
  bench.apb_post(true, BC_CFG_BANK_IDLE, 0);
  bench.drain();
  const uint32_t stopped = bench.apb_read(BC_CFG_BANK_STATUS);
  bench.check(stopped == 0, "BANK_STATUS 0x%02x with BANK_IDLE 0", stopped);

  const unsigned bank = 2 % NUM_BANKS;
  const unsigned watched = files_in_bank(bank, 0);
  const std::vector<unsigned> loaded = {files_in_bank(bank, 1), files_in_bank(bank, 2),
                                        files_in_bank(bank, 3)};
  const unsigned fixed_source = NUM_WIRED - 1;
  const unsigned steered_source = NUM_WIRED - 2;
  const unsigned core_set = 1 % NUM_CORE_SETS;
  wired.enable(watched);
  wired.core_set(core_set, {watched / FILES_PER_CORE});
  wired.route(fixed_source, Route::fixed(watched, 300));
  wired.route(steered_source, Route::steered(core_set, watched % FILES_PER_CORE, 400));
  bench.drain();
  bench.step(wired::ENABLE_WINDOW + 4);

  uint64_t fired = 0, risen = 0;
  bench.monitors.push_back([&](uint64_t cycle) {
    if (fired != 0 && risen == 0 && bench.irq(watched)) risen = cycle;
  });
  uint64_t worst[2] = {0, 0};
  for (unsigned trial = 0; trial < 96; ++trial) {
    const bool steered = trial % 2;
    const int offset = int((trial / 2) % 24) - 4;
    const unsigned source = steered ? steered_source : fixed_source;
    const uint32_t identity = steered ? 400 : 300;
    risen = 0;
    const uint64_t edge = bench.cycle + 1;
    load_bank(bench, loaded, uint64_t(std::max<int64_t>(int64_t(edge) + offset, int64_t(bench.cycle))));
    wired.devices.pulse(source, 2);
    bench.step();
    fired = wired.devices.last_rise(source);
    bench.run_until([&] { return risen != 0; }, 400, "line of the watched file never rose");
    const uint64_t cycles = risen - fired;
    const uint64_t bound =
        (steered ? wired::STEERED_LINE_BOUND : wired::FIXED_LINE_BOUND) + OTHER_SOURCES;
    worst[steered] = std::max(worst[steered], cycles);
    bench.check(cycles <= bound,
                "trial %u: %s line of file %u rose %llu cycles after the edge at %llu with the "
                "load shown %d cycles from it, bound %llu",
                trial, steered ? "steered" : "fixed-file", watched, (unsigned long long)cycles,
                (unsigned long long)fired, offset, (unsigned long long)bound);
    fired = 0;
    bench.drain();
    wired.settle(60);
    const uint32_t result = wired.claim(watched);
    bench.check(identity_of(result) == identity, "trial %u: CLAIM 0x%08x, expected identity %u",
                trial, result, identity);
    bench.check(wait_line(bench, watched, false, LINE_BOUND_CYCLES + 4), "trial %u: line stays high",
                trial);
    bench.step(20);
  }
  bench.monitors.pop_back();
  wired.devices.set(fixed_source, false);
  wired.devices.set(steered_source, false);
  bench.drain();
  bench.measure("worst fixed-file line with three loads", double(worst[0]),
                wired::FIXED_LINE_BOUND + OTHER_SOURCES, true);
  bench.measure("worst steered line with three loads", double(worst[1]),
                wired::STEERED_LINE_BOUND + OTHER_SOURCES, true);
}

// every error of the remote port, the drops, the counters of both doorbell
// ports apart, and 32 writes outstanding on each doorbell port
BC_TEST(remote_errors, 400000) {
  start_remote(bench);
  const uint32_t beyond = NUM_FILES * BC_PAGE_BYTES;
  const unsigned closed = fold(130);
  write_remote_en(bench, closed, false);
  for (uint32_t addr : {BC_CFG_REMOTE_ERR_COUNT, BC_CFG_REMOTE_DROP_COUNT, BC_CFG_DB_ERR_COUNT,
                        BC_CFG_DB_DROP_COUNT, BC_CFG_REG_ERR_COUNT})
    bench.apb_write(uint16_t(addr), 0);

  struct Case {
    std::string what;
    TxnPtr txn;
    uint8_t resp;
  };
  std::vector<Case> cases;
  unsigned drops = 0;
  auto open_file = [&] {
    unsigned file = unsigned(bench.rng() % NUM_FILES);
    return file == closed ? (file + 1) % NUM_FILES : file;
  };
  auto write = [&](const std::string &what, uint32_t addr, std::vector<uint64_t> data,
                   std::vector<uint8_t> strb, uint8_t len, uint8_t size, uint8_t burst, uint8_t resp) {
    cases.push_back({what, bench.rd_write(addr, data, strb, len, size, burst), resp});
  };
  auto id = [&] { return uint64_t(1 + bench.rng() % (NUM_IDS - 1)); };

  for (unsigned round = 0; round < 4; ++round) {
    const uint32_t page = BC_RD_PAGE(open_file());
    write("above the pages", beyond + BC_PAGE_BYTES * round, {id()}, {0x0F}, 0, 2, BURST_INCR,
          RESP_DECERR);
    write("top of the address space", 0xFFFFF000u + 4 * round, {id()}, {0x0F}, 0, 2, BURST_INCR,
          RESP_DECERR);
    write("malformed above the pages", beyond + 8, {id()}, {0xFF}, 0, 3, BURST_INCR, RESP_DECERR);
    write("other offset", page + 4 * uint32_t(1 + bench.rng() % 1023), {id()}, {0x0F}, 0, 2,
          BURST_INCR, RESP_SLVERR);
    write("offset 0x800", page + 0x800, {id()}, {0x0F}, 0, 2, BURST_INCR, RESP_SLVERR);
    write("8 bytes", page, {id()}, {0xFF}, 0, 3, BURST_INCR, RESP_SLVERR);
    write("2 bytes", page, {id()}, {0x03}, 0, 1, BURST_INCR, RESP_SLVERR);
    write("1 byte", page, {id()}, {0x01}, 0, 0, BURST_FIXED, RESP_SLVERR);
    static const uint8_t strobes[] = {0x01, 0x03, 0x07, 0x0E, 0xF0, 0xFF, 0x00, 0x1F};
    write("strobe", page, {id()}, {strobes[(2 * round + bench.rng() % 2) % 8]}, 0, 2, BURST_INCR,
          RESP_SLVERR);
    const uint8_t len = uint8_t(1 + round + bench.rng() % 4);
    write("burst", page, std::vector<uint64_t>(len + 1, id()), std::vector<uint8_t>(len + 1, 0x0F),
          len, 2, round % 2 ? BURST_FIXED : BURST_INCR, RESP_SLVERR);
    write("WRAP", page, {id()}, {0x0F}, 0, 2, BURST_WRAP, RESP_SLVERR);
    write("WRAP of 2 beats", page, {id(), id()}, {0x0F, 0x0F}, 1, 2, BURST_WRAP, RESP_SLVERR);
    cases.push_back({"closed file", bench.remote_doorbell(closed, uint32_t(id())), RESP_SLVERR});
    cases.push_back({"identity 0 to a closed file", bench.remote_doorbell(closed, 0), RESP_SLVERR});
    write("malformed to a closed file", BC_RD_PAGE(closed), {id()}, {0x0F}, 0, 2, BURST_WRAP,
          RESP_SLVERR);
    for (uint32_t identity : {0u, NUM_IDS, NUM_IDS + 7 * round, 0xFFFFFFFFu}) {
      cases.push_back({"dropped identity", bench.remote_doorbell(open_file(), identity), RESP_OKAY});
      ++drops;
    }
    for (unsigned n = 0; n < 4; ++n)
      cases.push_back({"legal", bench.remote_doorbell(open_file(), uint32_t(id())), RESP_OKAY});
  }

  // reads, each beat answered with data 0
  struct Read {
    TxnPtr txn;
    uint8_t resp;
  };
  std::vector<Read> reads;
  for (unsigned n = 0; n < 8; ++n) {
    const uint8_t len = uint8_t(n * 2);
    reads.push_back({bench.rd_read(BC_RD_PAGE(n % 2 ? closed : open_file()) + 4 * n, len), RESP_SLVERR});
    reads.push_back({bench.rd_read(beyond + BC_PAGE_BYTES * n, len, 3), RESP_DECERR});
  }
  bench.drain();

  unsigned errors = 0;
  for (const Case &c : cases) {
    bench.check(c.txn->resp == c.resp, "%s to 0x%08x: answered %u, expected %u", c.what.c_str(),
                c.txn->addr, c.txn->resp, c.resp);
    errors += c.resp != RESP_OKAY;
  }
  for (const Read &read : reads) {
    bench.check(read.txn->rresp.size() == read.txn->beats(), "read of 0x%08x: %zu beats, expected %u",
                read.txn->addr, read.txn->rresp.size(), read.txn->beats());
    for (unsigned beat = 0; beat < read.txn->rresp.size(); ++beat)
      bench.check(read.txn->rresp[beat] == read.resp && read.txn->rdata[beat] == 0,
                  "read of 0x%08x beat %u: response %u data 0x%llx, expected %u and 0",
                  read.txn->addr, beat, read.txn->rresp[beat],
                  (unsigned long long)read.txn->rdata[beat], read.resp);
    ++errors;
  }
  const uint32_t remote_errors = counter(bench, BC_CFG_REMOTE_ERR_COUNT);
  const uint32_t remote_drops = bench.apb_read(BC_CFG_REMOTE_DROP_COUNT);
  bench.check(remote_errors == errors && remote_drops == drops,
              "REMOTE_ERR_COUNT %u and REMOTE_DROP_COUNT %u, expected %u and %u", remote_errors,
              remote_drops, errors, drops);
  for (uint32_t addr : {BC_CFG_DB_ERR_COUNT, BC_CFG_DB_DROP_COUNT, BC_CFG_REG_ERR_COUNT}) {
    const uint32_t value = bench.apb_read(uint16_t(addr));
    bench.check(value == 0, "counter 0x%03x of another port at %u after remote errors", addr, value);
  }

  // errors and drops of the local port leave the remote counters alone
  MeshMaster mesh(bench);
  for (unsigned n = 0; n < 40; ++n) mesh.submit_illegal();
  for (uint32_t identity : {0u, NUM_IDS, 0xFFFFFFFFu}) bench.doorbell(open_file(), identity);
  bench.drain();
  const uint32_t local_errors = counter(bench, BC_CFG_DB_ERR_COUNT);
  const uint32_t local_drops = bench.apb_read(BC_CFG_DB_DROP_COUNT);
  bench.check(local_errors == 40 && local_drops == 3, "DB_ERR_COUNT %u and DB_DROP_COUNT %u, expected 40 and 3",
              local_errors, local_drops);
  bench.check(bench.apb_read(BC_CFG_REMOTE_ERR_COUNT) == errors &&
                  bench.apb_read(BC_CFG_REMOTE_DROP_COUNT) == drops,
              "remote counters moved with errors of the doorbell port");

  // clearing one counter leaves the other port's
  bench.apb_write(BC_CFG_REMOTE_ERR_COUNT, 0);
  bench.apb_write(BC_CFG_REMOTE_DROP_COUNT, 0);
  bench.check(bench.apb_read(BC_CFG_REMOTE_ERR_COUNT) == 0 && bench.apb_read(BC_CFG_REMOTE_DROP_COUNT) == 0,
              "remote counters not cleared");
  bench.check(bench.apb_read(BC_CFG_DB_ERR_COUNT) == 40, "DB_ERR_COUNT cleared with the remote one");

  // 32 writes outstanding on each doorbell port, erroneous ones among the remote
  bench.db.knobs.bready_pct = 0;
  bench.rd.knobs.bready_pct = 0;
  unsigned held_errors = 0;
  for (unsigned n = 0; n < 40; ++n) {
    bench.doorbell(unsigned(bench.rng() % NUM_FILES), uint32_t(id()));
    if (n % 5 == 0) {
      bench.rd_write(BC_RD_PAGE(open_file()) + 4, {id()}, {0x0F}, 0, 2, BURST_INCR);
      held_errors += n < PORT_WRITES;
    } else {
      bench.remote_doorbell(open_file(), uint32_t(id()));
    }
  }
  bench.step(400);
  bench.check(bench.db.writes_unanswered() == PORT_WRITES && bench.rd.writes_unanswered() == PORT_WRITES,
              "%zu doorbell and %zu remote writes accepted with B held, expected 32 each",
              bench.db.writes_unanswered(), bench.rd.writes_unanswered());
  bench.db.knobs.bready_pct = 100;
  bench.rd.knobs.bready_pct = 100;
  bench.drain();
  const uint32_t after_hold = counter(bench, BC_CFG_REMOTE_ERR_COUNT);
  bench.check(after_hold == 8, "REMOTE_ERR_COUNT %u after the held writes, expected 8", after_hold);
  bench.note("%zu remote writes and %zu reads: %u errors and %u drops counted on the remote port "
             "only; 40 local errors and 3 drops on the doorbell port only; 32 outstanding on "
             "each port (%u erroneous among the first 32 remote)",
             cases.size(), reads.size(), errors, drops, held_errors);
}

// Guest files swap while both doorbell ports ring them in every bank. A file
// keeps its REMOTE_EN bit, and every answered set is claimed where the file
// has gone.
BC_TEST(remote_swap, 2000000) {
  start_remote(bench);
  std::vector<unsigned> guests;
  for (unsigned bank = 0; bank < NUM_BANKS; ++bank) {
    unsigned found = 0;
    for (unsigned file = 0; file < NUM_FILES && found < 2; ++file)
      if (file % FILES_PER_CORE != 0 && bank_of(file) == bank) {
        guests.push_back(file);
        ++found;
      }
  }
  enable_slots(bench, guests);
  const unsigned shut = guests[guests.size() / 2];
  write_remote_en(bench, shut, false);

  std::vector<Ring> rings;
  MeshMaster mesh(bench);
  mesh.backlog = 16;
  mesh.pick_file = [&] { return guests[bench.rng() % guests.size()]; };
  RemoteStream stream(bench);
  stream.backlog = 16;
  stream.pick_file = mesh.pick_file;
  stream.on_submit = [&](unsigned file, uint32_t identity, const TxnPtr &txn) {
    rings.push_back({file, identity, txn});
  };
  std::vector<Ring> local;
  mesh.pick_identity = [&](unsigned file) {
    const uint32_t identity = uint32_t(1 + bench.rng() % (NUM_IDS - 1));
    local.push_back({file, identity, nullptr});
    return identity;
  };
  bench.agents = {&mesh, &stream};

  unsigned swaps = 0;
  for (unsigned round = 0; round < 24; ++round) {
    mesh.enabled = true;
    stream.enabled = true;
    bench.step(60 + unsigned(bench.rng() % 60));
    const unsigned first = unsigned(bench.rng() % guests.size());
    const unsigned second = (first + 1 + unsigned(bench.rng() % (guests.size() - 1))) % guests.size();
    const unsigned slot_a = bench.sb.slot_of(guests[first]);
    const unsigned slot_b = bench.sb.slot_of(guests[second]);
    ApbPtr swap = bench.apb_post(true, BC_CFG_SWAP, BC_SWAP_VALUE(slot_a, slot_b));
    bench.wait(swap);
    bench.check(!swap->slverr, "SWAP of slots %u and %u refused", slot_a, slot_b);
    unsigned polls = 0;
    while ((bench.apb_read(BC_CFG_STATUS) & BC_STATUS_SWAP_BUSY) && polls++ < 200) {
    }
    ++swaps;
    if (round % 4 == 3) {
      mesh.enabled = false;
      stream.enabled = false;
      bench.drain();
    }
  }
  mesh.enabled = false;
  stream.enabled = false;
  bench.drain();
  bench.agents.clear();
  bench.step(100);

  std::map<unsigned, std::set<uint32_t>> expected;
  for (auto &entry : bench.db_okay_by_file)
    for (uint64_t identity : entry.second) expected[unsigned(entry.first)].insert(uint32_t(identity));
  unsigned refused = 0, answered = 0;
  for (const Ring &ring : rings) {
    const uint8_t want = ring.file == shut ? RESP_SLVERR : RESP_OKAY;
    bench.check(ring.txn->resp == want, "remote doorbell to file %u answered %u, expected %u",
                ring.file, ring.txn->resp, want);
    if (ring.txn->resp == RESP_OKAY) {
      expected[ring.file].insert(ring.identity);
      ++answered;
    } else {
      ++refused;
    }
  }
  for (unsigned file : guests) {
    const uint32_t enables = bench.apb_read(remote_en_addr(file));
    const bool open = (enables & BC_REMOTE_EN_BIT(file)) != 0;
    bench.check(open == (file != shut), "REMOTE_EN bit of file %u reads %u after the swaps", file,
                unsigned(open));
    const unsigned slot = bench.sb.slot_of(file);
    const std::set<uint32_t> found = claim_everything(bench, slot, file);
    bench.check(found == expected[file], "file %u in slot %u: %zu identities claimed, %zu answered sets",
                file, slot, found.size(), expected[file].size());
  }
  bench.note("%u swaps among %zu guest files of %u banks, %llu local and %u remote sets answered, "
             "%u refused by the closed file %u",
             swaps, guests.size(), NUM_BANKS, (unsigned long long)local.size(), answered, refused,
             shut);
}

// A Q-Channel request races a remote doorbell. No transfer of the remote port
// is accepted after edge Q + 2, its ready outputs are low from then until the
// denial or the exit, and the acceptance never falls in the cycle of a transfer.
BC_TEST(remote_q_race, 400000) {
  WiredBench wired(bench);
  wired.start();
  quick_remote(bench);
  remote_open_all(bench);
  const unsigned slot = fold(300);
  enable_slots(bench, {slot});
  wired.qchannel.hold_cycles = 30;

  uint64_t request = NEVER, last_transfer = 0;
  bool accepted = false;
  unsigned ready_late = 0, accepted_late = 0, same_cycle = 0, requests = 0;
  bench.monitors.push_back([&](uint64_t cycle) {
    Top &top = *bench.top;
    const bool transfer = (top.i_rd_awvalid && top.o_rd_awready) ||
                          (top.i_rd_wvalid && top.o_rd_wready) ||
                          (top.i_rd_arvalid && top.o_rd_arready);
    const bool ready = top.o_rd_awready || top.o_rd_wready || top.o_rd_arready;
    if (request == NEVER && !top.i_qreqn && top.o_qacceptn && !top.o_qdeny) {
      request = cycle;
      accepted = false;
      ++requests;
    }
    if (request != NEVER) {
      if (top.o_qdeny || (accepted && top.o_qacceptn)) {
        request = NEVER;
      } else {
        if (!top.o_qacceptn && !accepted) {
          accepted = true;
          same_cycle += last_transfer + 1 == cycle;
        }
        if (cycle >= request + 3) {
          ready_late += ready;
          accepted_late += transfer;
        }
      }
    }
    if (transfer) last_transfer = cycle;
  });

  bench.drain();
  bench.step(40);
  wired.qchannel.request();
  bench.run_until([&] { return !wired.qchannel.busy(); }, 2000, "Q-Channel request not finished");
  const uint64_t answer = wired.qchannel.accept_cycle - wired.qchannel.request_cycle;

  unsigned quiet = 0, denied = 0;
  std::string outcomes;
  for (int offset = -4; offset <= int(answer) + 4; ++offset) {
    for (unsigned kind = 0; kind < 2; ++kind) {
      bench.drain();
      bench.step(40);
      const uint64_t at = bench.cycle + 6;
      const uint32_t identity = uint32_t(100 + 2 * (offset + 4) + kind);
      TxnPtr ring = bench.remote_doorbell(slot, identity, uint64_t(int64_t(at) + offset));
      if (kind) ring->data_not_before = uint64_t(int64_t(at) + offset + 2);
      bench.run_until([&] { return bench.cycle >= at; }, 20, "request cycle");
      const uint64_t before = wired.qchannel.accepted;
      wired.qchannel.request();
      bench.run_until([&] { return !wired.qchannel.busy(); }, 2000, "Q-Channel request not finished");
      bench.wait(ring);
      const bool was_accepted = wired.qchannel.accepted > before;
      (was_accepted ? quiet : denied)++;
      outcomes += was_accepted ? 'A' : 'D';
      bench.check(ring->resp == RESP_OKAY, "offset %d: remote doorbell answered %u", offset, ring->resp);
      const uint32_t result = claim_now(bench, slot);
      bench.check(result == claim_value(slot, identity), "offset %d: CLAIM 0x%08x, expected identity %u",
                  offset, result, identity);
    }
  }
  bench.monitors.pop_back();
  bench.check(ready_late == 0, "%u cycles with a remote ready high after edge Q + 2", ready_late);
  bench.check(accepted_late == 0, "%u remote transfers accepted after edge Q + 2", accepted_late);
  bench.check(same_cycle == 0, "%u acceptances in the cycle of a remote transfer", same_cycle);
  bench.note("%u requests, answered %llu cycles after the request was driven; remote doorbells at "
             "offsets -4 to +%llu, data with or 2 cycles after the address: %s (%u accepted, %u "
             "denied)",
             requests, (unsigned long long)answer, (unsigned long long)answer + 4, outcomes.c_str(),
             quiet, denied);
}

// Resets in mid-traffic on both doorbell ports. An access waits on each port
// through initialization and is taken no later than the cycle after
// STATUS.INIT_DONE reads 1, and no ready is shown before initialization ends.
BC_TEST(remote_reset, 800000) {
  start_remote(bench);
  const std::vector<unsigned> files = fold({0, 1, 2, 3, 100, 101, 400});
  enable_slots(bench, files);
  MeshMaster mesh(bench);
  mesh.rate_pct = 60;
  mesh.illegal_pct = 5;
  mesh.pick_file = [&] { return files[bench.rng() % files.size()]; };
  RemoteStream stream(bench);
  stream.rate_pct = 60;
  stream.pick_file = mesh.pick_file;
  CoreClaimer cores(bench);
  cores.per_mille = 150;
  bench.agents = {&mesh, &stream, &cores};

  // the STATUS reads of the bench's own wait for initialization are watched on the pins
  uint64_t ready_from = 0, accept_from = 0, last_zero = 0, done = 0;
  bench.monitors.push_back([&](uint64_t cycle) {
    Top &top = *bench.top;
    if (top.i_apb_psel && top.i_apb_penable && top.o_apb_pready && !top.i_apb_pwrite &&
        top.i_apb_paddr == BC_CFG_STATUS) {
      if (!(top.o_apb_prdata & BC_STATUS_INIT_DONE))
        last_zero = cycle;
      else if (!done)
        done = cycle + 1;
    }
    if (!ready_from && (top.o_rd_awready || top.o_rd_wready || top.o_rd_arready)) ready_from = cycle;
    const bool transfer = (top.i_rd_awvalid && top.o_rd_awready) ||
                          (top.i_rd_wvalid && top.o_rd_wready) ||
                          (top.i_rd_arvalid && top.o_rd_arready);
    if (!accept_from && transfer) accept_from = cycle;
  });

  for (unsigned round = 0; round < 5; ++round) {
    mesh.enabled = true;
    stream.enabled = true;
    cores.enabled = true;
    bench.step(300 + unsigned(bench.rng() % 700));
    bench.step(unsigned(bench.rng() % 20));
    bench.reset(2 + unsigned(bench.rng() % 10));
    mesh.enabled = false;
    stream.enabled = false;
    cores.enabled = false;
    ready_from = 0;
    accept_from = 0;
    last_zero = 0;
    done = 0;

    // posted at once and held through initialization
    const unsigned open = files[round % files.size()];
    const unsigned shut = files[(round + 1) % files.size()];
    const uint32_t identity = 1 + uint32_t(bench.rng() % (NUM_IDS - 1));
    TxnPtr local = bench.doorbell(open, 1 + uint32_t(bench.rng() % (NUM_IDS - 1)));
    TxnPtr remote = bench.remote_doorbell(open, identity);
    TxnPtr refused = bench.remote_doorbell(shut, identity);
    TxnPtr read = bench.rd_read(BC_RD_PAGE(open), 1);
    TxnPtr claim = bench.rg_read(open, BC_RG_CLAIM);

    // the configuration port works during initialization and REMOTE_EN starts at 0
    const uint32_t enables = bench.apb_read(remote_en_addr(open));
    bench.check(enables == 0, "round %u: REMOTE_EN[%u] 0x%08x after reset", round,
                BC_REMOTE_EN_REG(open), enables);
    bench.apb_write(remote_en_addr(open), BC_REMOTE_EN_BIT(open));
    bench.wait_init();
    for (const TxnPtr *txn : {&local, &remote, &refused, &read, &claim}) bench.wait(*txn);
    bench.check(ready_from > last_zero, "round %u: remote port ready at cycle %llu, STATUS.INIT_DONE "
                "read 0 at %llu", round, (unsigned long long)ready_from, (unsigned long long)last_zero);
    bench.check(accept_from != 0 && accept_from <= done,
                "round %u: first remote transfer at cycle %llu, STATUS.INIT_DONE read 1 at %llu",
                round, (unsigned long long)accept_from, (unsigned long long)(done - 1));
    bench.check(remote->resp == RESP_OKAY && refused->resp == RESP_SLVERR,
                "round %u: early remote doorbells answered %u (open) and %u (closed)", round,
                remote->resp, refused->resp);
    bench.check(read->rresp.size() == 2 && read->rresp[0] == RESP_SLVERR && read->rresp[1] == RESP_SLVERR,
                "round %u: early remote read not answered SLVERR on 2 beats", round);
    bench.drain();
    const uint32_t errors = counter(bench, BC_CFG_REMOTE_ERR_COUNT);
    bench.check(errors == 2, "round %u: REMOTE_ERR_COUNT %u after reset, expected 2", round, errors);
    const uint64_t pending = bench.rg_read_now(open, BC_RG_PENDING(identity / 64));
    bench.check((pending & bit_of(identity)) != 0, "round %u: early remote set of %u lost", round,
                identity);
    remote_open_all(bench);
    enable_slots(bench, files);
  }
  mesh.enabled = false;
  stream.enabled = false;
  cores.enabled = false;
  bench.drain();
  bench.agents.clear();
  bench.monitors.pop_back();
  bench.step(100);
  bench.note("5 resets in mid-traffic on both doorbell ports; accesses held through "
             "initialization accepted by the cycle after INIT_DONE, none before");
}

// both doorbell ports every cycle over all files, claims at a tenth of the doorbells
BC_TEST(perf_throughput_dual, 3000000) {
  start_remote(bench);
  enable_slots(bench, all_slots());
  MeshMaster mesh(bench);
  mesh.backlog = 8;
  RemoteStream stream(bench);
  stream.backlog = 8;
  CoreClaimer cores(bench);
  cores.per_mille_of_doorbells = CLAIMS_PER_MILLE_OF_DOORBELLS;
  cores.max_per_slot = 1;
  bench.agents = {&mesh, &stream, &cores};

  const uint64_t first = bench.cycle;
  const uint64_t local_before = bench.db.writes_accepted;
  const uint64_t remote_before = bench.rd.writes_accepted;
  const uint64_t claims_before = bench.rg.reads_accepted;
  mesh.enabled = true;
  stream.enabled = true;
  cores.enabled = true;
  const unsigned window = 20000;
  bench.step(window);
  const uint64_t local = bench.db.writes_accepted - local_before;
  const uint64_t remote = bench.rd.writes_accepted - remote_before;
  const uint64_t claims = bench.rg.reads_accepted - claims_before;
  mesh.enabled = false;
  stream.enabled = false;
  cores.enabled = false;
  bench.drain();
  bench.agents.clear();

  bench.note("cycles %llu to %llu: %llu local and %llu remote doorbells, %llu claims accepted",
             (unsigned long long)first, (unsigned long long)(first + window),
             (unsigned long long)local, (unsigned long long)remote, (unsigned long long)claims);
  bench.measure("doorbell port accepted per cycle", double(local) / window, 0.9, false);
  bench.measure("remote port accepted per cycle", double(remote) / window, 0.9, false);
  check_claim_load(bench, claims, local + remote);
}

BC_TEST(perf_remote_latency, 1000000) {
  start_remote(bench);
  unsigned worst = 0, after_idle = 0;
  for (unsigned round = 0; round < 64; ++round) {
    const unsigned file = unsigned(bench.rng() % NUM_FILES);
    enable_slots(bench, {file});
    const bool long_idle = round % 4 == 0;
    bench.step(long_idle ? 300 : 40);
    if (long_idle) after_idle += bench.apb_read(BC_CFG_BANK_STATUS) >> bank_of(file) & 1;

    TxnPtr set = bench.remote_doorbell(file, 1 + uint32_t(bench.rng() % (NUM_IDS - 1)));
    bench.run_until([&] { return handshake_done(set); }, 100, "remote doorbell accepted");
    const uint64_t accepted = accepted_cycle(set);
    bench.run_until([&] { return bench.irq(file); }, 200, "line asserted");
    worst = std::max(worst, unsigned(bench.cycle - accepted));
    bench.drain();
    bench.check(set->resp == RESP_OKAY, "remote doorbell to file %u answered %u", file, set->resp);
    claim_now(bench, file);
    bench.rg_write_now(file, BC_RG_DELIVER, 0);
    bench.check(wait_line(bench, file, false, 64), "line of slot %u stays asserted", file);
  }
  bench.note("64 remote doorbells on idle files, %u of them into a stopped bank", after_idle);
  bench.measure("worst remote doorbell-to-line cycles", worst, LINE_BOUND_CYCLES, true);
}

// the storm of perf_storm driven from both doorbell ports at once
BC_TEST(perf_storm_dual, 2000000) {
  start_remote(bench);
  std::vector<unsigned> files;
  for (unsigned core = 8; core < 16; ++core) files.push_back((core % NUM_CORES) * FILES_PER_CORE);
  enable_slots(bench, files);
  for (unsigned file : files) {
    bench.rg_write(file, BC_RG_ENABLE(14), {~(1ull << 5)}, 3);
    bench.rg_write32(file, BC_RG_SET_PEND, 64 * 14 + 5);
  }
  bench.drain();

  MeshMaster mesh(bench);
  mesh.backlog = 8;
  mesh.pick_file = [&] { return files[bench.rng() % files.size()]; };
  mesh.pick_identity = [&](unsigned) { return uint32_t(1 + bench.rng() % 8); };
  RemoteStream stream(bench);
  stream.backlog = 8;
  stream.pick_file = mesh.pick_file;
  stream.pick_identity = mesh.pick_identity;
  CoreClaimer cores(bench);
  cores.per_mille = 1000;
  cores.max_per_slot = 2;
  cores.slot_filter = [&](unsigned slot) {
    return std::find(files.begin(), files.end(), slot) != files.end();
  };
  bench.agents = {&mesh, &stream, &cores};

  bench.apb_write(BC_CFG_SRAM_READS, 0);
  const uint64_t local_before = bench.db.writes_accepted;
  const uint64_t remote_before = bench.rd.writes_accepted;
  mesh.enabled = true;
  stream.enabled = true;
  cores.enabled = true;
  bench.step(20000);
  mesh.enabled = false;
  stream.enabled = false;
  bench.drain();
  cores.enabled = false;
  bench.drain();
  const uint32_t reads = bench.apb_read(BC_CFG_SRAM_READS);
  const uint64_t local = bench.db.writes_accepted - local_before;
  const uint64_t remote = bench.rd.writes_accepted - remote_before;
  bench.agents.clear();

  bench.note("%llu local and %llu remote doorbells to 8 host files, %llu claims, %u SRAM reads",
             (unsigned long long)local, (unsigned long long)remote,
             (unsigned long long)cores.claims, reads);
  bench.measure("SRAM reads per doorbell, both ports",
                double(reads) / double(std::max<uint64_t>(local + remote, 1)), 0.6, true);
}

BC_TEST(perf_idle_remote, 400000) {
  start_remote(bench);
  const std::vector<unsigned> files = fold({5, 77, 300});
  enable_slots(bench, files);
  MeshMaster mesh(bench);
  mesh.pick_file = [&] { return files[bench.rng() % files.size()]; };
  RemoteStream stream(bench);
  CoreClaimer cores(bench);
  cores.per_mille = 300;
  bench.agents = {&mesh, &stream, &cores};
  mesh.enabled = true;
  stream.enabled = true;
  cores.enabled = true;
  bench.step(2000);
  mesh.enabled = false;
  stream.enabled = false;
  bench.drain();
  cores.enabled = false;
  bench.agents.clear();
  bench.drain();

  const uint32_t all_banks = (1u << NUM_BANKS) - 1;
  const IdleWindow idle = idle_window(bench);
  bench.note("%llu remote and %llu local doorbells before the idle time",
             (unsigned long long)stream.doorbells, (unsigned long long)mesh.doorbells);
  bench.check(stream.doorbells > 0, "no remote traffic before the idle time");
  bench.check(idle.active == 0, "o_qactive high in %llu of the 500 idle cycles",
              (unsigned long long)idle.active);
  bench.measure("SRAM accesses in 500 idle cycles after remote traffic", idle.accesses(), 0, true);
  bench.measure("banks running after 128 idle cycles, remote port present",
                double(__builtin_popcount(~idle.stopped & all_banks)), 0, true);
}

}  // namespace bc
