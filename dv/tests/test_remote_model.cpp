#include "common.h"

namespace bc {

namespace {

bool remote_busy(Bench &bench) {
  return (bench.apb_read(BC_CFG_STATUS) & BC_STATUS_REMOTE_BUSY) != 0;
}

// polls STATUS until REMOTE_BUSY reads 0 and returns the number of reads
unsigned wait_remote_idle(Bench &bench, unsigned limit) {
  unsigned reads = 1;
  while (remote_busy(bench)) {
    bench.check(reads < limit, "REMOTE_BUSY still 1 after %u reads", reads);
    if (reads++ >= limit) break;
  }
  return reads;
}

bool bit_of(const std::vector<uint64_t> &words, uint32_t identity) {
  return (words[identity / 64] >> (identity % 64)) & 1;
}

std::vector<uint64_t> take_all(Bench &bench, unsigned slot) {
  std::vector<uint64_t> words(WORDS);
  for (unsigned word = 0; word < WORDS; ++word)
    words[word] = bench.rg_read_now(slot, BC_RG_TAKE(word));
  return words;
}

// keeps the mesh ringing other files of the bank, so the remote set meets
// the router and a queue that is not empty
void ring_bank(Bench &bench, MeshMaster &mesh, unsigned file) {
  const unsigned bank = bank_of(file);
  mesh.enabled = true;
  mesh.rate_pct = 100;
  mesh.pick_file = [&bench, bank, file] {
    const unsigned per_bank = NUM_FILES / NUM_BANKS;
    const unsigned index = unsigned(bench.rng() % per_bank);
    const unsigned other = files_in_bank(bank, index);
    return other == file ? files_in_bank(bank, (index + 1) % per_bank) : other;
  };
}

}  // namespace

BC_TEST(remote_held_save, 200000) {
  start(bench, 100);
  const unsigned file = fold(37);
  const uint32_t identity = 77 % NUM_IDS;
  enable_slots(bench, {file});
  remote_open(bench, file, true);

  // address accepted while open, data held back across the clear
  TxnPtr held = bench.remote_doorbell(file, identity);
  held->data_not_before = bench.cycle + 400;
  bench.run_until([&] { return held->addr_done; }, 200, "address of the held doorbell");
  bench.check(!held->data_done, "data of the held doorbell went early");

  remote_open(bench, file, false);
  wait_remote_idle(bench, 64);
  const std::vector<uint64_t> image = take_all(bench, file);
  bench.check(!bit_of(image, identity), "TAKE returned identity %u before its data", identity);

  bench.wait(held, 2000);
  bench.check(held->resp == RESP_SLVERR, "held doorbell answered %u after the clear, not SLVERR",
              held->resp);
  bench.drain();
  const uint64_t pending = bench.rg_read_now(file, BC_RG_PENDING(identity / 64));
  bench.check(!((pending >> (identity % 64)) & 1), "held doorbell set identity %u after the save",
              identity);
  bench.check(claim_now(bench, file) == 0, "claim found an identity after the save");
  bench.check(bench.apb_read(BC_CFG_REMOTE_ERR_COUNT) == 1, "REMOTE_ERR_COUNT not 1");
}

// A remote doorbell is rung at every offset around the transfer that clears
// REMOTE_EN, with the file's bank busy. Whatever the offset, a doorbell
// answered OKAY is in the TAKE that follows the first STATUS read of 0, and
// one answered SLVERR is nowhere.
BC_TEST(remote_save_race, 2000000) {
  start(bench, 100);
  tight(bench);
  const unsigned file = fold(37);
  enable_slots(bench, {file});
  MeshMaster mesh(bench);
  ring_bank(bench, mesh, file);
  bench.agents = {&mesh};

  unsigned okay = 0;
  unsigned refused = 0;
  for (unsigned offset = 0; offset < 24; ++offset) {
    const uint32_t identity = 1 + (offset * 37) % (NUM_IDS - 1);
    remote_open(bench, file, true);
    TxnPtr doorbell = bench.remote_doorbell(file, identity, bench.cycle + offset);
    remote_open(bench, file, false);
    const unsigned reads = wait_remote_idle(bench, 256);
    const std::vector<uint64_t> image = take_all(bench, file);

    bench.wait(doorbell, 2000);
    if (doorbell->resp == RESP_OKAY) {
      ++okay;
      bench.check(bit_of(image, identity),
                  "offset %u: identity %u answered OKAY is not in the TAKE after %u STATUS reads",
                  offset, identity, reads);
    } else {
      ++refused;
      bench.check(doorbell->resp == RESP_SLVERR, "offset %u: response %u", offset, doorbell->resp);
      bench.check(!bit_of(image, identity), "offset %u: refused identity %u was taken", offset,
                  identity);
    }
    const std::vector<uint64_t> after = take_all(bench, file);
    bench.check(!bit_of(after, identity), "offset %u: identity %u landed after the save", offset,
                identity);
  }
  mesh.enabled = false;
  bench.drain();
  bench.agents.clear();
  bench.check(okay > 0 && refused > 0, "the sweep gave %u OKAY and %u SLVERR, not both", okay,
              refused);
  bench.note("%u doorbells answered OKAY and %u refused around the clear", okay, refused);
}

// A refusal keeps its place behind an older remote doorbell that still waits
// for its bank.
BC_TEST(remote_refusal_order, 400000) {
  start(bench, 100);
  tight(bench);
  const unsigned open = fold(37);
  const unsigned closed = fold(38);
  enable_slots(bench, {open, closed});
  remote_open(bench, open, true);
  remote_open(bench, closed, false);
  MeshMaster mesh(bench);
  ring_bank(bench, mesh, open);
  bench.agents = {&mesh};

  for (unsigned round = 0; round < 32; ++round) {
    TxnPtr first = bench.remote_doorbell(open, 1 + round % (NUM_IDS - 1), bench.cycle);
    TxnPtr second = bench.remote_doorbell(closed, 2, bench.cycle);
    bench.wait(first, 2000);
    bench.wait(second, 2000);
    bench.check(first->resp == RESP_OKAY, "round %u: open file answered %u", round, first->resp);
    bench.check(second->resp == RESP_SLVERR, "round %u: closed file answered %u", round,
                second->resp);
    bench.check(first->resp_cycle < second->resp_cycle,
                "round %u: refusal answered in cycle %llu ahead of the older doorbell in %llu",
                round, (unsigned long long)second->resp_cycle,
                (unsigned long long)first->resp_cycle);
  }
  mesh.enabled = false;
  bench.drain();
  bench.agents.clear();
}

}  // namespace bc
