#include "common.h"

namespace bc {

BC_TEST(smoke, 20000) {
  start(bench, 100);
  tight(bench);
  const unsigned file = fold(37);
  const uint32_t worse = fold_id(300), better = fold_id(45);

  enable_slots(bench, {file});
  bench.check(!bench.irq(file), "line of slot %u high before any doorbell", file);
  bench.wait(bench.doorbell(file, worse));
  bench.wait(bench.doorbell(file, better));
  bench.check(wait_line(bench, file, true, 32), "line of slot %u not asserted", file);

  uint32_t first = claim_now(bench, file);
  uint32_t second = claim_now(bench, file);
  uint32_t third = claim_now(bench, file);
  bench.check(first == claim_value(file, better), "first claim 0x%08x", first);
  bench.check(second == claim_value(file, worse), "second claim 0x%08x", second);
  bench.check(third == 0, "third claim 0x%08x", third);
  bench.check(wait_line(bench, file, false, 32), "line of slot %u still asserted", file);
  bench.note("two doorbells claimed in priority order, line followed");
}

// every register of the slot page, legal accesses
BC_TEST(reg_map, 200000) {
  start(bench, 60);
  const std::vector<unsigned> slots = fold({0, 1, 6, 255, 300, 511});
  SaveRestore save(bench);

  for (unsigned slot : slots) {
    bench.rg_write_now(slot, BC_RG_THRESHOLD, 0x3FF | (bench.rng() & ~0x3FFull));
    bench.rg_read_now(slot, BC_RG_THRESHOLD);
    bench.rg_write_now(slot, BC_RG_THRESHOLD, 0);
    bench.rg_write_now(slot, BC_RG_DELIVER, 0xFFFFFFFF);
    bench.rg_read_now(slot, BC_RG_DELIVER);

    for (uint32_t identity : {0u, 1u, 63u, 64u, 700u, 1023u, 1024u, 4096u, 0xFFFFFFFFu}) {
      bench.rg_write32(slot, BC_RG_SET_PEND, identity);
      bench.rg_write32(slot, BC_RG_SET_EN, identity);
    }
    bench.drain();
    bench.rg_read_now(slot, BC_RG_TOP);
    for (unsigned word = 0; word < WORDS; ++word) {
      bench.rg_read(slot, BC_RG_PENDING(word), 0, 3);
      bench.rg_read(slot, BC_RG_ENABLE(word), 0, 3);
    }
    bench.rg_write32(slot, BC_RG_CLEAR_EN, 63);
    bench.rg_write32(slot, BC_RG_CLEAR_PEND, 1);
    bench.rg_write32(slot, BC_RG_COMPLETE, claim_value(slot, 700));
    bench.rg_write_now(slot, BC_RG_PENDING(0), ~0ull);
    bench.rg_write_now(slot, BC_RG_ENABLE(15), 0x8000000000000001ull);
    bench.rg_write_now(slot, BC_RG_RESTORE(3), 0x00F0F0F0F0F0F0F0ull);
    bench.rg_read_now(slot, BC_RG_PENDING(0));
    bench.rg_read_now(slot, BC_RG_TAKE(3));
    bench.rg_read_now(slot, BC_RG_TAKE(3));
    for (int claims = 0; claims < 4; ++claims) bench.rg_read_now(slot, BC_RG_CLAIM);
    bench.drain();
    save.restore(slot, save.save(slot));
  }
  bench.drain();
  bench.apb_read(BC_CFG_REG_ERR_COUNT);
  bench.note("threshold, deliver, set, clear, complete, arrays, take and restore on %zu slots",
             slots.size());
}

// every error response of the register port
BC_TEST(reg_errors, 200000) {
  start(bench, 60);
  const unsigned slot = fold(9);
  const uint32_t beyond = NUM_FILES * BC_PAGE_BYTES;
  unsigned cases = 0;
  std::vector<TxnPtr> issued;

  auto read = [&](uint32_t addr, uint8_t len, uint8_t size, uint8_t burst) {
    auto txn = std::make_shared<AxiTxn>();
    txn->id = uint8_t(bench.rng());
    txn->addr = addr;
    txn->len = len;
    txn->size = size;
    txn->burst = burst;
    bench.rg.submit(txn, bench.cycle);
    issued.push_back(txn);
    ++cases;
    return txn;
  };
  auto write = [&](uint32_t addr, uint8_t len, uint8_t size, uint8_t burst,
                   std::vector<uint8_t> strb) {
    auto txn = std::make_shared<AxiTxn>();
    txn->write = true;
    txn->id = uint8_t(bench.rng());
    txn->addr = addr;
    txn->len = len;
    txn->size = size;
    txn->burst = burst;
    for (unsigned beat = 0; beat <= len; ++beat) txn->data.push_back(bench.rng() % 2048);
    txn->strb = strb;
    if (txn->strb.empty()) txn->strb.assign(len + 1, size == 3 ? 0xFF : 0x0F);
    bench.rg.submit(txn, bench.cycle);
    issued.push_back(txn);
    ++cases;
    return txn;
  };
  const uint32_t page = slot * BC_PAGE_BYTES;

  // address space
  read(beyond, 0, 2, BURST_INCR);
  read(beyond + BC_RG_PENDING(0), 3, 3, BURST_INCR);
  read(0xFFFFF000, 0, 2, BURST_INCR);
  write(beyond + BC_RG_SET_PEND, 0, 2, BURST_INCR, {});
  write(beyond + BC_RG_PENDING(0), 1, 3, BURST_INCR, {});

  // unmapped offsets
  for (uint32_t offset : {0x004u, 0x048u, 0x050u, 0x0F8u, 0x300u, 0x800u, 0xFF8u}) {
    read(page + offset, 0, 2, BURST_INCR);
    write(page + offset, 0, 2, BURST_INCR, {});
  }

  // sizes, lengths and burst types of the 32-bit registers
  read(page + BC_RG_CLAIM, 0, 3, BURST_INCR);
  read(page + BC_RG_TOP, 0, 1, BURST_INCR);
  read(page + BC_RG_THRESHOLD, 1, 2, BURST_INCR);
  read(page + BC_RG_CLAIM, 0, 2, BURST_WRAP);
  write(page + BC_RG_SET_PEND, 0, 3, BURST_INCR, {});
  write(page + BC_RG_SET_EN, 1, 2, BURST_INCR, {});
  write(page + BC_RG_THRESHOLD, 0, 2, BURST_WRAP, {});
  write(page + BC_RG_DELIVER, 0, 2, BURST_FIXED, {0xFF});
  write(page + BC_RG_SET_PEND, 0, 2, BURST_INCR, {0x07});
  write(page + BC_RG_SET_EN, 0, 2, BURST_INCR, {0x00});

  // read of write-only and write of read-only registers
  for (uint32_t offset : {BC_RG_SET_PEND, BC_RG_CLEAR_PEND, BC_RG_SET_EN, BC_RG_CLEAR_EN,
                          BC_RG_COMPLETE, BC_RG_RESTORE(0), BC_RG_RESTORE(15)})
    read(page + offset, 0, offset >= BC_RG_PENDING(0) ? 3 : 2, BURST_INCR);
  for (uint32_t offset : {BC_RG_CLAIM, BC_RG_TOP}) write(page + offset, 0, 2, BURST_INCR, {});
  write(page + BC_RG_TAKE(0), 0, 3, BURST_INCR, {});
  write(page + BC_RG_TAKE(15), 0, 3, BURST_INCR, {});

  // array rules
  read(page + BC_RG_PENDING(0), 0, 2, BURST_INCR);
  read(page + BC_RG_PENDING(15), 1, 3, BURST_INCR);
  read(page + BC_RG_ENABLE(14), 2, 3, BURST_INCR);
  read(page + BC_RG_PENDING(0), 16, 3, BURST_INCR);
  read(page + BC_RG_PENDING(0), 1, 3, BURST_FIXED);
  read(page + BC_RG_PENDING(0), 3, 3, BURST_WRAP);
  read(page + BC_RG_PENDING(0) + 4, 0, 3, BURST_INCR);
  write(page + BC_RG_ENABLE(0), 0, 2, BURST_INCR, {});
  write(page + BC_RG_RESTORE(15), 1, 3, BURST_INCR, {});
  write(page + BC_RG_PENDING(0), 1, 3, BURST_FIXED, {});
  write(page + BC_RG_ENABLE(0), 16, 3, BURST_INCR, {});
  write(page + BC_RG_RESTORE(0), 3, 3, BURST_WRAP, {});

  // legal burst with one bad strobe: the other beats execute
  write(page + BC_RG_ENABLE(0), 3, 3, BURST_INCR, {0xFF, 0x0F, 0xFF, 0xFF});
  write(page + BC_RG_RESTORE(0), 2, 3, BURST_INCR, {0xFF, 0xFF, 0x00});
  bench.drain();

  for (auto &txn : issued) {
    uint8_t expected = txn->addr >= beyond ? RESP_DECERR : RESP_SLVERR;
    bench.check(txn->resp == expected, "%s 0x%08x len %u size %u burst %u: resp %u, expected %u",
                txn->write ? "write" : "read", txn->addr, txn->len, txn->size, txn->burst,
                txn->resp, expected);
    for (size_t beat = 0; beat < txn->rdata.size(); ++beat)
      bench.check(txn->rdata[beat] == 0 && txn->rresp[beat] == expected,
                  "read 0x%08x beat %zu: data 0x%llx resp %u", txn->addr, beat,
                  (unsigned long long)txn->rdata[beat], txn->rresp[beat]);
  }

  bench.apb_read(BC_CFG_REG_ERR_COUNT);
  bench.apb_write(BC_CFG_REG_ERR_COUNT, 0);
  bench.apb_read(BC_CFG_REG_ERR_COUNT);
  bench.note("%u erroneous register port accesses answered and counted", cases);
}

// every response of the doorbell port
BC_TEST(db_errors, 200000) {
  start(bench, 60);
  MeshMaster mesh(bench);
  for (int n = 0; n < 300; ++n) mesh.submit_illegal();
  for (uint32_t identity : {0u, 1024u, 1025u, 0x10000u, 0xFFFFFFFFu}) bench.doorbell(12, identity);
  for (int n = 0; n < 50; ++n) bench.doorbell(unsigned(bench.rng() % NUM_FILES), 1 + bench.rng() % 1023);
  bench.drain();
  for (uint16_t addr : {BC_CFG_DB_DROP_COUNT, BC_CFG_DB_ERR_COUNT}) {
    bench.apb_read(addr);
    bench.apb_write(addr, 0x12345678);
    bench.apb_read(addr);
  }

  // the doorbell port's drops and errors count in its own counters only
  const uint64_t checked = bench.sb.remote_register_checks();
  for (uint16_t addr : {BC_CFG_REMOTE_DROP_COUNT, BC_CFG_REMOTE_ERR_COUNT}) bench.apb_read(addr);
  bench.check(bench.sb.remote_register_checks() == checked + 2, "%llu remote counter reads checked",
              (unsigned long long)(bench.sb.remote_register_checks() - checked));
  bench.note("%llu illegal accesses, 5 dropped and 50 legal doorbells",
             (unsigned long long)mesh.illegal);
}

// every configuration register
BC_TEST(apb_map, 50000) {
  start(bench, 100);
  const uint64_t checked = bench.sb.remote_register_checks();
  std::vector<uint16_t> mapped = {BC_CFG_ID,
                                  BC_CFG_STATUS,
                                  BC_CFG_ERR_CTRL,
                                  BC_CFG_ERR_STATUS,
                                  BC_CFG_ERR_LOC,
                                  BC_CFG_ERR_CE_COUNT,
                                  BC_CFG_ERR_UE_COUNT,
                                  BC_CFG_INJECT,
                                  BC_CFG_DB_DROP_COUNT,
                                  BC_CFG_DB_ERR_COUNT,
                                  BC_CFG_REG_ERR_COUNT,
                                  BC_CFG_WIRED_DROP_COUNT,
                                  BC_CFG_BANK_IDLE,
                                  BC_CFG_BANK_STATUS,
                                  BC_CFG_SRAM_READS,
                                  BC_CFG_SRAM_WRITES,
                                  BC_CFG_MOD_PRESCALE,
                                  BC_CFG_REMOTE_DROP_COUNT,
                                  BC_CFG_REMOTE_ERR_COUNT,
                                  BC_CFG_RATE_PRESCALE};
  for (unsigned reg = 0; reg < BC_REMOTE_EN_REGS; ++reg)
    mapped.push_back(uint16_t(BC_CFG_REMOTE_EN(reg)));
  const std::vector<uint16_t> unmapped = {0x008,  0x00C,  0x028,  0x02C,  0x060,  0x07C,
                                          0x0C0,  0x100,  0x1002, 0x1800, 0x2804, 0x3100,
                                          0x4400, 0x5800, 0x5FFC, 0x7FFC, 0xFFFC, 0x002,
                                          0x082};
  for (uint16_t addr : mapped) bench.apb_read(addr);
  for (uint16_t addr : unmapped) bench.apb_read(addr);
  for (uint16_t addr : {0x008, 0x060, 0x0C0, 0x1800, 0x5800, 0xFFFC})
    bench.apb_write(addr, 0xFFFFFFFF);
  bench.apb_read(BC_CFG_STATUS);

  // unit windows at both ends of their index range
  for (uint16_t addr :
       {uint16_t(BC_CFG_MODERATION(0)), uint16_t(BC_CFG_MODERATION(NUM_FILES - 1))}) {
    bench.apb_write(addr, 0xFFFFFFFF);
    bench.apb_read(addr);
    bench.apb_write(addr, 0);
    bench.apb_read(addr);
  }
  for (uint16_t addr : {uint16_t(BC_CFG_SLOT_FILE(0)), uint16_t(BC_CFG_SLOT_FILE(NUM_FILES - 1)),
                        uint16_t(BC_CFG_SWAP)})
    bench.apb_read(addr);

  // BANK_IDLE 0 is left to perf_idle, which sets it only while every bank runs
  for (uint16_t addr : mapped) {
    if (addr == BC_CFG_INJECT) continue;
    bench.apb_write(addr, 0xFFFFFFFF);
    bench.apb_read(addr);
    bench.apb_write(addr, addr == BC_CFG_BANK_IDLE ? 1 : 0);
    bench.apb_read(addr);
  }

  // Limiter windows of both doorbell ports: reset values, fields, the
  // read-only token count, THROTTLED written 1 to clear, and the holes.
  for (uint32_t base : {BC_DB_LIMIT_BASE, BC_RD_LIMIT_BASE}) {
    for (unsigned limiter = 0; limiter < BC_NUM_LIMITERS; ++limiter) {
      bench.apb_read(uint16_t(BC_LIMIT_MATCH(base, limiter)));
      bench.apb_read(uint16_t(BC_LIMIT_CFG(base, limiter)));
      bench.apb_read(uint16_t(BC_LIMIT_TOKENS(base, limiter)));
    }
    for (unsigned limiter : {0u, 1u, 17u, 31u}) {
      const uint16_t match = uint16_t(BC_LIMIT_MATCH(base, limiter));
      const uint16_t config = uint16_t(BC_LIMIT_CFG(base, limiter));
      const uint16_t tokens = uint16_t(BC_LIMIT_TOKENS(base, limiter));
      for (uint32_t value : {0xFFFFFFFFu, 0x5A5AA5A5u, 0u}) {
        bench.apb_write(match, value);
        bench.apb_read(match);
        bench.apb_write(config, value);
        bench.apb_read(config);
        bench.apb_write(tokens, ~value);
        bench.apb_read(tokens);
      }
    }
    for (uint16_t addr : {uint16_t(BC_LIMIT_THROTTLED(base)), uint16_t(BC_LIMIT_THROTTLE_COUNT(base))}) {
      bench.apb_read(addr);
      bench.apb_write(addr, 0xFFFFFFFF);
      bench.apb_read(addr);
    }
    for (uint32_t offset : {0x002u, 0x07Eu, 0x181u, 0x188u, 0x18Cu, 0x1FCu, 0x200u, 0x3FCu}) {
      bench.apb_read(uint16_t(base + offset));
      bench.apb_write(uint16_t(base + offset), 0xFFFFFFFF);
    }
  }
  bench.check(bench.sb.limit_register_checks() == 2 * (3 * BC_NUM_LIMITERS + 4 * 3 * 6 + 6),
              "%llu limiter register transfers checked",
              (unsigned long long)bench.sb.limit_register_checks());

  // INJECT read back with a bit number that flips nothing
  bench.apb_write(BC_CFG_INJECT, 0x00FFFFFF);
  bench.apb_read(BC_CFG_INJECT);
  bench.apb_write(BC_CFG_INJECT, 0);
  bench.apb_write(BC_CFG_BANK_IDLE, BC_BANK_IDLE_RESET);
  bench.apb_read(BC_CFG_BANK_IDLE);
  const uint64_t remote = bench.sb.remote_register_checks() - checked;
  bench.check(remote == 4 * (2 + BC_REMOTE_EN_REGS) + 2 + BC_REMOTE_EN_REGS,
              "%llu remote register transfers checked", (unsigned long long)remote);
  bench.note("%zu mapped, 7 window and %zu unmapped configuration addresses, and the limiter "
             "windows", mapped.size(), unmapped.size());
}

// random bursts on the four arrays
BC_TEST(array_bursts, 400000) {
  start(bench, 60);
  const std::vector<unsigned> slots = fold({3, 64, 129, 400});
  const uint32_t bases[] = {0x100, 0x180, 0x200, 0x280};
  unsigned bursts = 0;

  for (int round = 0; round < 200; ++round) {
    unsigned slot = slots[bench.rng() % slots.size()];
    uint32_t base = bases[bench.rng() % 4];
    unsigned first = unsigned(bench.rng() % WORDS);
    unsigned count = 1 + unsigned(bench.rng() % (WORDS - first));
    uint8_t burst = count == 1 && (bench.rng() & 1) ? BURST_FIXED : BURST_INCR;
    bool readable = base != 0x280;
    bool writable = base != 0x200;
    bool do_write = writable && (!readable || (bench.rng() & 1));
    if (do_write) {
      std::vector<uint64_t> data(count);
      for (auto &word : data) word = bench.rng() & bench.rng();
      bench.rg_write(slot, base + 8 * first, data, 3, burst);
    } else {
      bench.rg_read(slot, base + 8 * first, uint8_t(count - 1), 3, burst);
    }
    ++bursts;
    if (round % 8 == 0) bench.doorbell(slot, 1 + bench.rng() % 1023);
    if (round % 16 == 0) bench.drain();
  }
  bench.drain();
  for (unsigned slot : slots) {
    bench.rg_read(slot, BC_RG_PENDING(0), 15, 3);
    bench.rg_read(slot, BC_RG_ENABLE(0), 15, 3);
  }
  bench.drain();
  bench.note("%u array bursts of 1 to 16 beats on %zu slots", bursts, slots.size());
}

}  // namespace bc
