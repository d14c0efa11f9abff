#include <algorithm>
#include <functional>
#include <string>
#include <vector>

#include "bc_model.h"
#include "common.h"
#include "wired_common.h"

namespace bc {

namespace {

// transfers shown before initialization ends, with valid held high until accepted
struct EarlyAccess {
  TxnPtr doorbell;
  TxnPtr claim;
  TxnPtr write;
  TxnPtr array;
};

EarlyAccess post_early(Bench &bench, unsigned slot) {
  EarlyAccess early;
  early.doorbell = bench.doorbell(slot, 1 + bench.rng() % 1023);
  early.claim = bench.rg_read(slot, BC_RG_CLAIM);
  early.write = bench.rg_write32(slot, BC_RG_SET_EN, 1 + bench.rng() % 1023);
  early.array = bench.rg_read(slot, BC_RG_PENDING(0), 3, 3);
  return early;
}

// each port must take its first transfer no later than the cycle after INIT_DONE reads 1
void check_early(Bench &bench, const EarlyAccess &early) {
  uint64_t done = bench.init_done_cycle();
  for (const TxnPtr *txn : {&early.doorbell, &early.claim, &early.write, &early.array})
    bench.wait(*txn);
  for (const AxiMaster *master : {&bench.db, &bench.rg})
    bench.check(master->first_accept_cycle != 0 && master->first_accept_cycle <= done,
                "first transfer after reset accepted at cycle %llu, STATUS.INIT_DONE read 1 "
                "at %llu",
                (unsigned long long)master->first_accept_cycle, (unsigned long long)(done - 1));
}

// A reset of the given length, with a STATUS read, a doorbell and a TOP read shown in the
// first cycle after it. The harness leaves the first cycle of a reset unchecked, so the
// outputs of a one-cycle reset are checked here, in the cycle after its edge.
struct Pulse {
  unsigned cycles = 0;
  uint64_t release = 0;
  bool outputs_quiet = false;
  ApbPtr status;
  TxnPtr doorbell;
  TxnPtr top;
  unsigned slot = 0;
  uint32_t identity = 0;
};

Pulse pulse_reset(Bench &bench, unsigned cycles, unsigned slot,
                  const std::function<void()> &after = nullptr) {
  Pulse pulse;
  pulse.cycles = cycles;
  pulse.slot = slot;
  pulse.identity = uint32_t(1 + bench.rng() % (NUM_IDS - 1));
  pulse.release = bench.cycle + cycles;
  bench.monitors.push_back([&bench, &pulse](uint64_t cycle) {
    if (cycle == pulse.release) pulse.outputs_quiet = bench.outputs_at_reset();
  });
  bench.reset(cycles);
  if (after) after();
  pulse.status = bench.apb_post(false, uint16_t(BC_CFG_STATUS));
  pulse.doorbell = bench.doorbell(slot, pulse.identity);
  pulse.top = bench.rg_read(slot, BC_RG_TOP);
  bench.step();
  bench.monitors.pop_back();
  return pulse;
}

// initialization runs again, and the accesses of the first cycle are taken once it ends
void finish_pulse(Bench &bench, Pulse &pulse, Model &reference) {
  bench.check(pulse.outputs_quiet, "reset of %u cycles: an output is not at its reset value in "
              "cycle %llu, the first after the reset", pulse.cycles,
              (unsigned long long)pulse.release);
  bench.wait(pulse.status);
  const bool early = pulse.status->done_cycle + 1 < pulse.release + ROWS_PER_BANK;
  bench.check(!early || !(pulse.status->rdata & BC_STATUS_INIT_DONE),
              "STATUS read 0x%08x at cycle %llu, %llu cycles after a reset of %u cycles, "
              "before initialization can have ended",
              pulse.status->rdata, (unsigned long long)pulse.status->done_cycle,
              (unsigned long long)(pulse.status->done_cycle - pulse.release), pulse.cycles);
  const uint64_t done = bench.wait_init();
  bench.wait(pulse.doorbell);
  bench.wait(pulse.top);
  for (const TxnPtr &txn : {pulse.doorbell, pulse.top})
    bench.check(txn->addr_cycle <= done, "first access after reset accepted at cycle %llu, "
                "STATUS.INIT_DONE read 1 at %llu", (unsigned long long)txn->addr_cycle,
                (unsigned long long)(done - 1));

  reference.reset();
  bench.check(pulse.doorbell->resp == RESP_OKAY, "doorbell after reset answered %u",
              pulse.doorbell->resp);
  std::vector<uint64_t> expected;
  reference.register_read(AddrPhase{BC_RG_PAGE(pulse.slot) + BC_RG_TOP, 0, 2, BURST_INCR},
                          expected);
  bench.check(pulse.top->rdata.at(0) == expected.at(0),
              "TOP of slot %u after reset read 0x%08llx, expected 0x%08llx", pulse.slot,
              (unsigned long long)pulse.top->rdata.at(0), (unsigned long long)expected.at(0));
  reference.set(pulse.slot, pulse.identity);
}

// configuration registers whose reset value the reference model gives
std::vector<uint16_t> reset_registers() {
  std::vector<uint16_t> addrs = {
      BC_CFG_ID,           BC_CFG_STATUS,         BC_CFG_ERR_CTRL,         BC_CFG_ERR_STATUS,
      BC_CFG_ERR_LOC,      BC_CFG_ERR_CE_COUNT,   BC_CFG_ERR_UE_COUNT,     BC_CFG_INJECT,
      BC_CFG_DB_DROP_COUNT, BC_CFG_DB_ERR_COUNT,  BC_CFG_REG_ERR_COUNT,    BC_CFG_WIRED_DROP_COUNT,
      BC_CFG_BANK_IDLE,    BC_CFG_MOD_PRESCALE,   BC_CFG_REMOTE_DROP_COUNT, BC_CFG_REMOTE_ERR_COUNT,
      BC_CFG_RATE_PRESCALE, BC_CFG_SWAP};
  for (unsigned reg = 0; reg <= BC_REMOTE_EN_REG(NUM_FILES - 1); ++reg)
    addrs.push_back(uint16_t(BC_CFG_REMOTE_EN(reg)));
  for (unsigned slot = 0; slot < NUM_FILES; ++slot) {
    addrs.push_back(uint16_t(BC_CFG_SLOT_FILE(slot)));
    addrs.push_back(uint16_t(BC_CFG_MODERATION(slot)));
  }
  for (unsigned set = 0; set < NUM_CORE_SETS; ++set)
    for (unsigned word = 0; word < BC_CORE_SET_WORDS; ++word)
      addrs.push_back(uint16_t(BC_CFG_CORE_SET(set, word)));
  for (unsigned source = 0; source < NUM_WIRED; ++source)
    addrs.push_back(uint16_t(BC_CFG_ROUTE(source)));
  for (LimitPort port : {LimitPort::Doorbell, LimitPort::Remote}) {
    const uint32_t base = limit_base(port);
    for (unsigned limiter = 0; limiter < BC_NUM_LIMITERS; ++limiter) {
      addrs.push_back(uint16_t(BC_LIMIT_MATCH(base, limiter)));
      addrs.push_back(uint16_t(BC_LIMIT_CFG(base, limiter)));
      addrs.push_back(uint16_t(BC_LIMIT_TOKENS(base, limiter)));
    }
    addrs.push_back(uint16_t(BC_LIMIT_THROTTLED(base)));
    addrs.push_back(uint16_t(BC_LIMIT_THROTTLE_COUNT(base)));
  }
  return addrs;
}

// Every configuration register, and the registers and words of the slots given, read back
// against the reference model, which has seen the reset and the accesses since. No line and
// no wake request may rise meanwhile. The SRAM counters and BANK_STATUS are read for the
// scoreboard, because the model does not count SRAM accesses.
unsigned check_reset_state(Bench &bench, Model &reference, const std::vector<unsigned> &slots) {
  uint64_t raised = 0;
  bench.monitors.push_back([&](uint64_t) {
    raised += any_pin(bench.top->o_irq, NUM_FILES) || any_pin(bench.top->o_wake_req, NUM_CORES);
  });
  unsigned reads = 0;

  const std::vector<uint16_t> addrs = reset_registers();
  for (size_t first = 0; first < addrs.size(); first += 64) {
    std::vector<ApbPtr> batch;
    for (size_t n = first; n < std::min(addrs.size(), first + 64); ++n)
      batch.push_back(bench.apb_post(false, addrs[n]));
    for (const ApbPtr &txn : batch) {
      bench.wait(txn);
      bool slverr = false;
      const uint32_t expected = reference.apb_read(txn->addr, slverr);
      bench.check(txn->rdata == expected && txn->slverr == slverr,
                  "register 0x%04x read 0x%08x (PSLVERR %d) after reset, expected 0x%08x",
                  txn->addr, txn->rdata, txn->slverr, expected);
      ++reads;
    }
  }
  for (uint16_t addr : {BC_CFG_SRAM_READS, BC_CFG_SRAM_WRITES, BC_CFG_BANK_STATUS})
    bench.apb_post(false, addr);

  struct Read {
    unsigned slot;
    uint32_t offset;
    uint8_t len;
    uint8_t size;
    TxnPtr txn;
  };
  for (size_t first = 0; first < slots.size(); first += 8) {
    std::vector<Read> batch;
    for (size_t n = first; n < std::min(slots.size(), first + 8); ++n) {
      const unsigned slot = slots[n];
      for (uint32_t offset : {BC_RG_THRESHOLD, BC_RG_DELIVER, BC_RG_TOP})
        batch.push_back(Read{slot, offset, 0, 2, nullptr});
      for (uint32_t offset : {BC_RG_PENDING(0), BC_RG_ENABLE(0)})
        batch.push_back(Read{slot, offset, uint8_t(WORDS - 1), 3, nullptr});
    }
    for (Read &read : batch) read.txn = bench.rg_read(read.slot, read.offset, read.len, read.size);
    for (Read &read : batch) {
      bench.wait(read.txn);
      std::vector<uint64_t> expected;
      reference.register_read(
          AddrPhase{BC_RG_PAGE(read.slot) + read.offset, read.len, read.size, BURST_INCR},
          expected);
      for (unsigned beat = 0; beat < read.txn->beats(); ++beat)
        bench.check(read.txn->rdata.at(beat) == expected.at(beat),
                    "slot %u offset 0x%03x beat %u read 0x%016llx after reset, expected "
                    "0x%016llx", read.slot, read.offset + 8 * beat, beat,
                    (unsigned long long)read.txn->rdata.at(beat),
                    (unsigned long long)expected.at(beat));
      ++reads;
    }
  }
  bench.drain();
  bench.monitors.pop_back();
  bench.check(raised == 0, "a line or wake request was high in %llu cycles after reset",
              (unsigned long long)raised);
  return reads;
}

// ENABLE of every identity and DELIVER, posted, and the same writes in the reference model
void enable_mirrored(Bench &bench, Model &reference, unsigned slot) {
  enable_all(bench, slot);
  std::vector<WriteBeat> beats(WORDS, WriteBeat{~0ull, 0xFF});
  reference.register_write(AddrPhase{BC_RG_PAGE(slot) + BC_RG_ENABLE(0), WORDS - 1, 3, BURST_INCR},
                           beats);
  reference.register_write(AddrPhase{BC_RG_PAGE(slot) + BC_RG_DELIVER, 0, 2, BURST_INCR},
                           {WriteBeat{1, 0x0F}});
}

// claims a slot empty, each result against the reference model
unsigned claim_empty(Bench &bench, Model &reference, unsigned slot) {
  unsigned claimed = 0;
  for (unsigned n = 0; n <= NUM_IDS; ++n) {
    std::vector<uint64_t> expected;
    reference.register_read(AddrPhase{BC_RG_PAGE(slot) + BC_RG_CLAIM, 0, 2, BURST_INCR},
                            expected);
    const uint32_t seen = claim_now(bench, slot);
    bench.check(seen == uint32_t(expected.at(0)), "CLAIM of slot %u returned 0x%08x, expected "
                "0x%08x", slot, seen, uint32_t(expected.at(0)));
    if (seen == 0 || expected.at(0) == 0) break;
    ++claimed;
  }
  return claimed;
}

std::vector<unsigned> named_cores(std::initializer_list<unsigned> named) {
  std::vector<unsigned> cores;
  for (unsigned core : named)
    if (std::find(cores.begin(), cores.end(), core % NUM_CORES) == cores.end())
      cores.push_back(core % NUM_CORES);
  return cores;
}

}  // namespace

BC_TEST(init_access, 100000) {
  bench.reset(4);
  tight(bench);
  EarlyAccess early = post_early(bench, fold(45));
  bench.wait_init();
  check_early(bench, early);
  bench.drain();
  bench.note("accesses held through initialization accepted in the cycle after INIT_DONE, "
             "none before");
}

BC_TEST(reset_traffic, 600000) {
  start(bench, 70);
  enable_slots(bench, fold({0, 1, 2, 3, 100, 101, 400}));
  MeshMaster mesh(bench);
  mesh.enabled = true;
  mesh.rate_pct = 60;
  mesh.illegal_pct = 5;
  mesh.pick_file = [&] {
    static const unsigned files[] = {0, 1, 2, 3, 100, 101, 400};
    return bench.rng() % 4 ? fold(files[bench.rng() % 7]) : unsigned(bench.rng() % NUM_FILES);
  };
  CoreClaimer cores(bench);
  cores.enabled = true;
  cores.per_mille = 150;
  cores.complete_pct = 50;
  bench.agents = {&mesh, &cores};

  for (int round = 0; round < 5; ++round) {
    bench.step(300 + unsigned(bench.rng() % 700));
    for (int n = 0; n < 4; ++n) {
      bench.rg_read(unsigned(bench.rng() % NUM_FILES), BC_RG_TAKE(0), uint8_t(bench.rng() % 16), 3);
      bench.apb_post(true, BC_CFG_INJECT,
                     unsigned(bench.rng() % 144) | (unsigned(bench.rng() % 8) << 16) | (1u << 31));
    }
    bench.step(unsigned(bench.rng() % 20));
    bench.reset(2 + unsigned(bench.rng() % 10));

    mesh.enabled = false;
    cores.enabled = false;
    EarlyAccess early = post_early(bench, unsigned(bench.rng() % NUM_FILES));
    bench.wait_init();
    check_early(bench, early);
    bench.drain();
    enable_slots(bench, fold({0, 1, 2, 3, 100, 101, 400}));
    mesh.enabled = true;
    cores.enabled = true;
  }
  mesh.enabled = false;
  cores.enabled = false;
  bench.drain();
  bench.agents.clear();
  bench.step(100);
  bench.note("5 resets in mid-traffic, outputs at reset values, accesses held through "
             "initialization accepted in the cycle after INIT_DONE");
}

// one-cycle resets at three phases of the wake handshakes of several sleeping cores
BC_TEST(reset_pulse_wake, 6000000) {
  WakeController wake(bench, NUM_CORES);
  bench.agents = {&wake};
  start(bench, 100);
  tight(bench);
  Model reference(built_size());
  const std::vector<unsigned> cores = named_cores({3, 17, 64, 101, 126});
  const unsigned target = cores.front();
  const unsigned early_slot = target * FILES_PER_CORE + 1;
  std::vector<unsigned> host_slots;
  for (unsigned core : cores) host_slots.push_back(core * FILES_PER_CORE);
  wake.wake_latency = 6;
  std::vector<uint64_t> wakes_before;

  // every core asleep with its host line asserted, the doorbells a cycle apart
  auto open_handshakes = [&](uint32_t identity) {
    for (unsigned slot : host_slots) enable_mirrored(bench, reference, slot);
    bench.drain();
    for (unsigned core : cores) wake.sleep(core);
    wakes_before = wake.wakes;
    bench.step(4);
    for (size_t n = 0; n < host_slots.size(); ++n) {
      const uint32_t value = fold_id(identity + unsigned(n));
      reference.set(host_slots[n], value);
      bench.doorbell(host_slots[n], value, bench.cycle + n);
    }
    bench.run_until([&] { return bench.wake_req(target); }, 200, "no wake request");
    return bench.cycle;
  };

  // every core woken once, and each identity claimed through its host slot
  auto close_handshakes = [&](const char *when) {
    bench.run_until(
        [&] {
          for (unsigned core : cores)
            if (!wake.awake(core) || bench.wake_req(core) || wake.acknowledging(core))
              return false;
          return true;
        },
        2000, "wake handshakes not closed");
    for (unsigned core : cores)
      bench.check(wake.wakes[core] == wakes_before[core] + 1, "%s: core %u woken %llu times",
                  when, core, (unsigned long long)(wake.wakes[core] - wakes_before[core]));
    for (unsigned slot : host_slots) {
      bench.check(claim_empty(bench, reference, slot) == 1, "%s: slot %u did not hold one "
                  "identity", when, slot);
      bench.check(wait_line(bench, slot, false, 40), "%s: line of slot %u still asserted", when,
                  slot);
    }
    bench.drain();
    bench.step(20);
  };

  // the cycles from the request to the acknowledge, and on to the fall of the request
  const uint64_t requested = open_handshakes(100);
  bench.run_until([&] { return wake.acknowledging(target); }, 200, "no acknowledge");
  const uint64_t acknowledged = bench.cycle - 1;
  bench.run_until([&] { return !bench.wake_req(target); }, 200, "request did not fall");
  const uint64_t fall = bench.cycle - acknowledged;
  const uint64_t ack_lag = acknowledged - requested;
  close_handshakes("first handshake");
  bench.check(fall >= 2 && fall <= 4, "request fell %llu edges after the acknowledge",
              (unsigned long long)fall);

  const char *phases[] = {"request raised", "acknowledge raised", "request falling"};
  std::string shown;
  unsigned resets = 0, reads = 0;
  for (unsigned phase = 0; phase < 3; ++phase) {
    for (unsigned offset = 0; offset < 3; ++offset) {
      const uint32_t identity = 200 + 20 * (3 * phase + offset);
      const bool hold = offset == 1;
      const uint64_t request = open_handshakes(identity);
      uint64_t at = request + offset;
      if (phase == 1) at = request + ack_lag + offset - 1;
      if (phase == 2) at = request + ack_lag + fall + offset - 2;
      bench.step(unsigned(at - bench.cycle));

      // the acknowledges that are up are held through the reset, or dropped at once
      unsigned requests = 0, acks = 0;
      for (unsigned core : cores) {
        requests += bench.wake_req(core);
        acks += wake.acknowledging(core);
        if (hold && wake.acknowledging(core)) wake.hold_ack(core, bench.cycle + 12);
      }
      shown += " " + std::to_string(requests) + "/" + std::to_string(acks);
      wake.late_ack_after_reset = !hold;
      Pulse pulse = pulse_reset(bench, 1, early_slot);
      wake.late_ack_after_reset = false;
      finish_pulse(bench, pulse, reference);
      reads += check_reset_state(bench, reference, all_slots());
      ++resets;

      open_handshakes(identity + 10);
      close_handshakes(phases[phase]);
    }
  }
  bench.note("%zu cores; acknowledge %llu cycles after the request, request falling %llu edges "
             "after the acknowledge; %u one-cycle resets, 3 at each of: %s, %s, %s, with "
             "requests/acknowledges high in the cycle before each reset:%s; %u reads at their "
             "reset values",
             cores.size(), (unsigned long long)ack_lag, (unsigned long long)fall, resets,
             phases[0], phases[1], phases[2], shown.c_str(), reads);
}

// one-cycle resets from 0 to 15 cycles after a SWAP transfer, with register port reads held
// back by a slow rready
BC_TEST(reset_pulse_swap, 8000000) {
  start(bench, 100);
  tight(bench);
  std::vector<unsigned> guests;
  for (unsigned slot = 0; slot < NUM_FILES; ++slot)
    if (slot % FILES_PER_CORE != 0) guests.push_back(slot);
  if (guests.size() < 2) {
    bench.note("skipped: a swap needs two guest slots, and this size has %zu", guests.size());
    return;
  }
  Model reference(built_size());
  const unsigned slot_a = guests[5 % guests.size()];
  unsigned slot_b = guests[(guests.size() / 2 + 3) % guests.size()];
  if (slot_b == slot_a) slot_b = guests[(5 + 1) % guests.size()];

  // both files enabled with identities pending, then reads left waiting on a slow rready
  std::vector<TxnPtr> reads;
  auto load = [&](uint32_t identity) {
    for (unsigned slot : {slot_a, slot_b}) enable_mirrored(bench, reference, slot);
    for (unsigned slot : {slot_a, slot_b})
      for (uint32_t id : {fold_id(identity), fold_id(identity + 70)}) {
        reference.set(reference.file_in_slot(slot), id);
        bench.doorbell(reference.file_in_slot(slot), id);
      }
    bench.drain();
    bench.rg.knobs.rready_pct = 15;
    reads = {bench.rg_read(slot_a, BC_RG_CLAIM),
             bench.rg_read(slot_b, BC_RG_TOP),
             bench.rg_read(slot_a, BC_RG_PENDING(0), uint8_t(WORDS - 1), 3),
             bench.rg_read(slot_b, BC_RG_ENABLE(0), uint8_t(WORDS - 1), 3),
             bench.rg_read(slot_b, BC_RG_CLAIM),
             bench.rg_read(slot_a, BC_RG_TOP)};
    bench.run_until([&] { return reads.back()->addr_done; }, 400, "reads not accepted");
  };
  auto swap = [&] {
    const uint32_t value = SwapRequest{slot_a, slot_b}.to_register();
    ApbPtr txn = bench.apb_post(true, uint16_t(BC_CFG_SWAP), value);
    bench.wait(txn);
    bench.check(!txn->slverr, "SWAP of slots %u and %u refused", slot_a, slot_b);
    reference.apb_write(BC_CFG_SWAP, value);
    return txn->done_cycle;
  };
  auto open_reads = [&] {
    unsigned open = 0;
    for (const TxnPtr &txn : reads) open += !txn->done;
    return open;
  };

  // a swap without reset, for its length under this load
  load(100);
  const uint64_t calibrated = swap();
  const unsigned open_at_swap = open_reads();
  uint64_t ended = 0;
  while (!ended) {
    ApbPtr status = bench.apb_post(false, uint16_t(BC_CFG_STATUS));
    bench.wait(status);
    if (!(status->rdata & BC_STATUS_SWAP_BUSY)) ended = status->done_cycle;
    bench.check(bench.cycle < calibrated + 2000, "swap not ended");
    if (bench.cycle >= calibrated + 2000) break;
  }
  reference.swap_end();
  bench.drain();
  bench.rg.knobs.rready_pct = 100;
  // the reads answered before the swap leave the model's state open, so the files are taken
  // empty through TAKE and the model follows
  for (unsigned slot : {slot_a, slot_b}) {
    std::vector<uint64_t> taken;
    reference.register_read(
        AddrPhase{BC_RG_PAGE(slot) + BC_RG_TAKE(0), WORDS - 1, 3, BURST_INCR}, taken);
    bench.wait(bench.rg_read(slot, BC_RG_TAKE(0), uint8_t(WORDS - 1), 3));
  }
  const unsigned last = std::max(15u, unsigned(ended - calibrated));

  unsigned resets = 0, in_flight = 0, checked = 0;
  for (unsigned offset = 0; offset <= last; ++offset) {
    load(300 + offset);
    const uint64_t transfer = swap();
    in_flight += open_reads();
    bench.step(unsigned(transfer + 1 + offset - bench.cycle));
    Pulse pulse = pulse_reset(bench, 1, slot_b);
    bench.rg.knobs.rready_pct = 100;
    finish_pulse(bench, pulse, reference);
    for (const TxnPtr &txn : reads)
      bench.check(txn->done || txn->abandoned, "a read from before the reset is still open");
    checked += check_reset_state(bench, reference, {slot_a, slot_b});
    ++resets;
  }
  bench.note("slots %u and %u; the swap without reset ended by %llu cycles after its transfer "
             "with %u of 6 reads unanswered at the transfer; %u one-cycle resets at 0 to %u "
             "cycles after the transfer, %u reads unanswered at the transfers in all; %u reads "
             "at their reset values",
             slot_a, slot_b, (unsigned long long)(ended - calibrated), open_at_swap, resets, last,
             in_flight, checked);
}

// resets of one to three cycles at random times under traffic on every port
BC_TEST(reset_pulse_random, 8000000) {
  WiredBench wired(bench);
  wired.start();
  wired.scoring.settle_after = 600;
  bench.set_backpressure(70);
  Model reference(built_size());
  std::vector<unsigned> slots, guests;
  core_slots({2u, 5u, 10u, 15u}, slots, guests);
  const bool steering = NUM_CORES > 2;
  std::vector<unsigned> edge_sources, level_sources;
  for (unsigned source = 0; source < std::min(16u, NUM_WIRED); ++source)
    (source % 2 == 0 ? level_sources : edge_sources).push_back(source);

  // the settings that a reset clears, written again after each one
  auto configure = [&] {
    for (unsigned slot : slots) wired.enable(slot);
    bench.drain();
    bench.apb_write(BC_CFG_MOD_PRESCALE, 1);
    bench.rate_prescale(3);
    bench.limit_set(Port::Doorbell, 0, 0, 0, true, 2, 24);
    bench.limit_set(Port::Remote, 31, 0, 0, true, 1, 8);
    wired.core_set(NUM_CORE_SETS - 1, {2 % NUM_CORES, 10 % NUM_CORES});
    for (unsigned source = 0; source < std::min(16u, NUM_WIRED); ++source) {
      const unsigned file = guests.empty() ? slots[source % slots.size()]
                                           : guests[source % guests.size()];
      const unsigned identity = fold_id(1 + (source * 53) % 900);
      const bool level = source % 2 == 0;
      wired.route(source, steering && source == 3
                              ? Route::steered(NUM_CORE_SETS - 1, 0, identity, level)
                              : Route::fixed(file, identity, level));
    }
    bench.step(wired::ENABLE_WINDOW + 4);
  };
  configure();

  MeshMaster mesh(bench);
  mesh.rate_pct = 25;
  mesh.illegal_pct = 3;
  mesh.drop_pct = 2;
  mesh.pick_file = [&] { return slots[bench.rng() % slots.size()]; };
  RemoteMesh remote(bench, mesh);
  remote.toggle_per_mille = 2;
  WiredCores cores(bench, wired.model, wired.devices);
  cores.slots = slots;
  cores.keep_high_pct = 40;
  wired.devices.edge_sources = edge_sources;
  wired.devices.min_spacing = 64;
  wired.scoring.steering_window = 52;
  wired.wake.wake_latency = 8;
  wired.qchannel.hold_cycles = 60;
  const std::vector<Agent *> all = {&wired.devices, &wired.wake, &wired.qchannel,
                                    &mesh,          &remote,     &cores};
  const std::vector<Agent *> quiet = {&wired.devices, &wired.wake, &wired.qchannel};
  auto stimulus = [&](bool on) {
    mesh.enabled = on;
    wired.devices.edge_per_mille = on ? 5 : 0;
    wired.wake.sleep_per_mille = on ? 3 : 0;
    cores.per_mille = on ? 150 : 0;
    bench.rg.knobs.rready_pct = on ? 25 : 100;
    bench.agents = on ? all : quiet;
  };
  stimulus(true);

  unsigned resets = 0, swaps = 0, requests = 0, moderation = 0, reads = 0, exits = 0;
  unsigned lengths[4] = {};
  const unsigned rounds = 10;
  for (unsigned round = 0; round < rounds; ++round) {
    const uint64_t due = bench.cycle + 300 + bench.rng() % 900;
    uint64_t next_swap = bench.cycle + 100 + bench.rng() % 200;
    uint64_t next_request = bench.cycle + 150 + bench.rng() % 300;
    uint64_t next_write = bench.cycle + 50 + bench.rng() % 100;

    // A reset comes only while the clock runs and i_qreqn is high, as the block's own reset
    // rule asks, and never in a cycle in which the controller is about to lower i_qreqn.
    while (bench.cycle < due || bench.clock_stopped || !bench.top->i_qreqn ||
           wired.qchannel.state() == QChannelController::State::Idle && wired.qchannel.busy()) {
      if (bench.rng() % 300 == 0)
        wired.devices.set(level_sources[bench.rng() % level_sources.size()], true);
      if (guests.size() >= 2 && bench.cycle >= next_swap && bench.apb.idle()) {
        const unsigned first = guests[bench.rng() % guests.size()];
        const unsigned second = guests[bench.rng() % guests.size()];
        bench.apb_post(true, BC_CFG_SWAP, SwapRequest{first, second}.to_register());
        bench.apb_post(false, BC_CFG_STATUS);
        next_swap = bench.cycle + 150 + bench.rng() % 300;
        ++swaps;
      }
      if (bench.cycle >= next_write && bench.apb.idle()) {
        const unsigned file = slots[bench.rng() % slots.size()];
        const unsigned timer = bench.rng() % 2 ? unsigned(1 + bench.rng() % 40) : 0;
        bench.apb_post(true, uint16_t(BC_CFG_MODERATION(file)),
                       ModerationSettings{unsigned(bench.rng() % 600),
                                          unsigned(bench.rng() % 6), timer}
                           .to_register());
        if (bench.rng() % 3 == 0)
          bench.apb_post(true, BC_CFG_INJECT,
                         unsigned(bench.rng() % 150) | (bank_of(file) << 16) | (1u << 31));
        bench.apb_post(true, BC_CFG_BANK_IDLE, bench.rng() % 2 ? 1 : 32);
        next_write = bench.cycle + 100 + bench.rng() % 200;
        ++moderation;
      }
      if (bench.cycle >= next_request && !wired.qchannel.busy()) {
        wired.qchannel.request();
        next_request = bench.cycle + 200 + bench.rng() % 400;
        ++requests;
      }
      bench.step();
    }

    // Every third reset follows a quiet spell and a request. When the request is accepted,
    // the reset lands as the quiescence ends, with the clock running, i_qreqn high again and
    // o_qacceptn still low.
    if (round % 3 == 1) {
      stimulus(false);
      bench.run_until([&] { return !wired.qchannel.busy(); }, 4000,
                      "Q-Channel request not finished");
      wired.wake.set_all(true);
      bench.drain(50000);
      bench.step(300);
      wired.qchannel.request();
      ++requests;
      bench.run_until(
          [&] {
            return !wired.qchannel.busy() ||
                   wired.qchannel.state() == QChannelController::State::Exit;
          },
          2000, "quiet request not answered");
      exits += wired.qchannel.state() == QChannelController::State::Exit && !bench.top->o_qacceptn;
    }

    const unsigned cycles = round % 5 == 3 ? 2 : round % 5 == 4 ? 3 : 1;
    ++lengths[cycles];
    Pulse pulse = pulse_reset(bench, cycles, slots[bench.rng() % slots.size()],
                              [&] { stimulus(false); });
    wired.expect.reset();
    finish_pulse(bench, pulse, reference);
    reads += check_reset_state(bench, reference, slots);
    ++resets;
    configure();
    stimulus(true);
  }

  // the level inputs fall only once claims and completions have ended
  stimulus(false);
  bench.agents = all;
  bench.run_until([&] { return !wired.qchannel.busy(); }, 4000, "Q-Channel request not finished");
  wired.wake.set_all(true);
  bench.drain(50000);
  for (unsigned source : level_sources) wired.devices.set(source, false);
  bench.step(wired::FALL_BEFORE_COMPLETE + 4);
  bench.drain(50000);
  for (unsigned slot : slots) bench.apb_post(true, uint16_t(BC_CFG_MODERATION(slot)), 0);
  bench.drain(50000);
  bench.step(800);
  bench.agents = quiet;
  if (guests.size() < 2) bench.note("no swaps: this size has fewer than two guest slots");
  if (!steering) bench.note("no steered source: this size has fewer than three cores");
  bench.note("%u resets (%u of one cycle, %u of two, %u of three) under doorbells on both ports, "
             "claims with a slow rready, %u swap writes, %u moderation, injection and BANK_IDLE "
             "rounds, %u Q-Channel requests (%llu accepted, %u resets as a quiescence ended), "
             "%llu wake handshakes and %zu wired messages; %u reads at their reset values",
             resets, lengths[1], lengths[2], lengths[3], swaps, moderation, requests,
             (unsigned long long)wired.qchannel.accepted, exits,
             (unsigned long long)wired.wake.acknowledged, wired.scoring.messages.size(), reads);
}

}  // namespace bc
