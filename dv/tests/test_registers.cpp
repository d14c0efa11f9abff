#include "common.h"
#include "limit_common.h"
#include "wired_common.h"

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

namespace {

// Every address that the register table of the configuration port maps at
// the size built, taken from the table rather than from the model.
std::vector<bool> table_addresses() {
  std::vector<bool> mapped(0x10000, false);
  for (uint32_t addr :
       {BC_CFG_ID, BC_CFG_STATUS, BC_CFG_ERR_CTRL, BC_CFG_ERR_STATUS, BC_CFG_ERR_LOC,
        BC_CFG_ERR_CE_COUNT, BC_CFG_ERR_UE_COUNT, BC_CFG_INJECT, BC_CFG_DB_DROP_COUNT,
        BC_CFG_DB_ERR_COUNT, BC_CFG_REG_ERR_COUNT, BC_CFG_WIRED_DROP_COUNT, BC_CFG_BANK_IDLE,
        BC_CFG_BANK_STATUS, BC_CFG_SRAM_READS, BC_CFG_SRAM_WRITES, BC_CFG_MOD_PRESCALE,
        BC_CFG_REMOTE_DROP_COUNT, BC_CFG_REMOTE_ERR_COUNT, BC_CFG_RATE_PRESCALE, BC_CFG_SWAP})
    mapped[addr] = true;
  for (unsigned reg = 0; reg < BC_REMOTE_EN_REGS; ++reg) mapped[BC_CFG_REMOTE_EN(reg)] = true;
  for (unsigned file = 0; file < NUM_FILES; ++file) {
    mapped[BC_CFG_MODERATION(file)] = true;
    mapped[BC_CFG_SLOT_FILE(file)] = true;
  }
  for (unsigned set = 0; set < NUM_CORE_SETS; ++set)
    for (unsigned word = 0; word < BC_CORE_SET_WORDS; ++word)
      mapped[BC_CFG_CORE_SET(set, word)] = true;
  for (unsigned source = 0; source < NUM_WIRED; ++source) mapped[BC_CFG_ROUTE(source)] = true;
  for (uint32_t base : {BC_DB_LIMIT_BASE, BC_RD_LIMIT_BASE}) {
    for (unsigned limiter = 0; limiter < BC_NUM_LIMITERS; ++limiter) {
      mapped[BC_LIMIT_MATCH(base, limiter)] = true;
      mapped[BC_LIMIT_CFG(base, limiter)] = true;
      mapped[BC_LIMIT_TOKENS(base, limiter)] = true;
    }
    mapped[BC_LIMIT_THROTTLED(base)] = true;
    mapped[BC_LIMIT_THROTTLE_COUNT(base)] = true;
  }
  return mapped;
}

// low ten bits of a limiter register
bool limiter_offset(uint32_t addr) {
  return addr % 4 == 0 && (addr & 0x3FF) <= BC_LIMIT_THROTTLE_COUNT(0);
}

constexpr unsigned THROTTLING_LIMITER = 6;
constexpr unsigned PASSING_LIMITER = 2;

uint16_t limiter_device(Port port, unsigned limiter) {
  return uint16_t(0xA000 + (port == Port::Remote ? 0x100 : 0) + limiter);
}

// every limiter enabled but one in four, each with a rate and a burst of its own
Limiter limiter_setting(Port port, unsigned limiter) {
  Limiter setting;
  setting.enable = limiter % 4 != 3;
  setting.value = limiter_device(port, limiter);
  setting.rate = 1 + 7 * limiter;
  setting.burst = 5 + 31 * limiter + (port == Port::Remote ? 1 : 0);
  return setting;
}

}  // namespace

// unmapped configuration addresses with every limiter register set
BC_TEST(apb_unmapped, 2000000) {
  WiredBench wired(bench);
  wired.start();
  const std::vector<bool> mapped = table_addresses();
  const Port ports[] = {Port::Doorbell, Port::Remote};
  const unsigned file = fold(37);

  // the models map exactly the addresses of the table
  for (uint32_t addr = 0; addr < 0x10000; ++addr) {
    bool slverr = false;
    if (WiredModel::owns(addr)) wired.model.apb_read(addr, slverr);
    const bool model = WiredModel::owns(addr) ? !slverr : cfg_is_mapped(addr, built_size());
    bench.check(model == mapped[addr], "0x%04x is %s in the register table but %s in the model",
                addr, mapped[addr] ? "mapped" : "unmapped", model ? "mapped" : "unmapped");
  }

  // registers outside the limiter windows
  bench.apb_write(BC_CFG_ERR_CTRL, BC_ERR_CTRL_UE_IRQ | BC_ERR_CTRL_THROTTLE_IRQ);
  bench.apb_write(BC_CFG_BANK_IDLE, 0x5A);
  bench.apb_write(BC_CFG_MOD_PRESCALE, 0xC35A);
  bench.apb_write(BC_CFG_RATE_PRESCALE, 3);
  bench.apb_write(BC_CFG_INJECT, 0x00FFFFFF);
  for (unsigned reg = 0; reg < BC_REMOTE_EN_REGS; ++reg) {
    uint32_t value = 0x5AC3A53Cu ^ (0x01010101u * reg);
    if (reg == BC_REMOTE_EN_REG(file)) value |= BC_REMOTE_EN_BIT(file);
    bench.apb_write(uint16_t(BC_CFG_REMOTE_EN(reg)), value);
  }
  bench.apb_write(uint16_t(BC_CFG_MODERATION(0)), BC_MOD_VALUE(0x2A5, 9, 0xC3A));
  bench.apb_write(uint16_t(BC_CFG_MODERATION(NUM_FILES - 1)), BC_MOD_VALUE(0x15A, 6, 0x3C5));
  wired.core_set(NUM_CORE_SETS - 1, {0, NUM_CORES - 1});
  wired.route(NUM_WIRED - 1, Route::fixed(fold(300), 0x2A5) & ~BC_ROUTE_ENABLE);
  bench.check(bench.apb_write(BC_CFG_SWAP, BC_SWAP_VALUE(1, 2)), "swap of slots 1 and 2 refused");
  bool swapping = true;
  for (unsigned poll = 0; poll < 64 && swapping; ++poll)
    swapping = (bench.apb_read(BC_CFG_STATUS) & BC_STATUS_SWAP_BUSY) != 0;
  bench.check(!swapping, "swap of slots 1 and 2 not done");

  // every limiter of both ports
  for (Port port : ports)
    for (unsigned limiter = 0; limiter < BC_NUM_LIMITERS; ++limiter) {
      Limiter setting = limiter_setting(port, limiter);
      if (limiter == THROTTLING_LIMITER) setting.burst = 0;
      set_limiter(bench, port, limiter, setting);
    }

  // throttled, passed, dropped and refused doorbells on both ports
  for (Port port : ports) {
    for (uint32_t identity : {101u, 102u, 103u})
      ring(bench, port, file, identity, limiter_device(port, THROTTLING_LIMITER));
    ring(bench, port, file, 201, limiter_device(port, PASSING_LIMITER));
    ring(bench, port, file, 0, limiter_device(port, PASSING_LIMITER));
  }
  bench.db_read(BC_DB_PAGE(file) + BC_DB_SET, 0);
  bench.rd_read(BC_RD_PAGE(file) + BC_RD_SET, 0);
  bench.drain();
  bench.step(8);
  for (Port port : ports) {
    set_limiter(bench, port, THROTTLING_LIMITER, limiter_setting(port, THROTTLING_LIMITER));
    bench.check(bench.throttled(port) != 0 && bench.throttle_count(port) != 0,
                "%s: nothing throttled", side_name(port));
  }
  bench.step(8);
  for (Port port : ports)
    for (unsigned limiter = 0; limiter < BC_NUM_LIMITERS; ++limiter)
      bench.check(limit_tokens(bench, port, limiter) != 0, "%s: LIMIT_TOKENS[%u] reads 0",
                  side_name(port), limiter);

  // Unmapped addresses by kind. Unaligned addresses take every byte below
  // 0x1000 and in the limiter windows, and elsewhere those of the mapped
  // window words and of every sixteenth unmapped word.
  enum Kind { Gap, Window, Limit, Above, KINDS };
  const char *kind_names[KINDS] = {"below 0x1000", "unit windows and their gaps",
                                   "limiter windows", "0x5800 and above"};
  std::vector<uint16_t> unmapped[KINDS];
  for (uint32_t addr = 0; addr < 0x10000; ++addr) {
    if (mapped[addr]) continue;
    const uint32_t word = addr & ~3u;
    const bool aligned = addr == word;
    if (addr < 0x1000) {
      unmapped[Gap].push_back(uint16_t(addr));
    } else if (addr < BC_DB_LIMIT_BASE) {
      if (aligned || mapped[word] || (word / 4) % 16 == 0)
        unmapped[Window].push_back(uint16_t(addr));
    } else if (addr < BC_RD_LIMIT_BASE + 0x400) {
      unmapped[Limit].push_back(uint16_t(addr));
    } else if (limiter_offset(addr) || (aligned && (word / 4) % 16 == 0) ||
               (addr & 0x3FF) == 0x3FF) {
      unmapped[Above].push_back(uint16_t(addr));
    }
  }

  // A misaligned word of a unit window within its index range must be
  // answered in the first cycle of the access phase. Every other unmapped
  // address is left to the harness's own bound on wait states.
  auto first_cycle_rule = [&](uint16_t addr) {
    return addr >= BC_CFG_MODERATION(0) && addr < BC_DB_LIMIT_BASE && addr % 4 != 0 &&
           mapped[addr & ~3u];
  };

  unsigned reads = 0, writes = 0, late = 0;
  std::vector<uint16_t> wrong;
  auto expected_answer = [&](uint16_t addr, bool &slverr) {
    return WiredModel::owns(addr) ? wired.model.apb_read(addr, slverr)
                                  : wired.expect.apb_read(addr, slverr);
  };
  auto check_read = [&](const ApbTxn &txn) {
    bool slverr = false;
    const uint32_t expected = expected_answer(txn.addr, slverr);
    if (txn.rdata != expected || txn.slverr != slverr) wrong.push_back(txn.addr);
    if (first_cycle_rule(txn.addr) && txn.waits != 0) {
      ++late;
      bench.check(false, "read of 0x%04x answered after %u wait states", txn.addr, txn.waits);
    }
  };
  auto sweep = [&](const std::vector<uint16_t> &addresses, bool write, bool unmapped_only) {
    ApbPtr last;
    for (uint16_t addr : addresses) {
      last = bench.apb_post(write, addr, write ? uint32_t(bench.rng()) | 0x80000001u : 0);
      if (!write && unmapped_only) last->on_done = check_read;
    }
    if (last) bench.wait(last, 16 * addresses.size() + 100);
    if (unmapped_only) (write ? writes : reads) += unsigned(addresses.size());
  };

  // the wrong answers of a sweep as address ranges
  auto report = [&](const char *what, size_t count, const char *round) {
    std::string ranges;
    unsigned listed = 0;
    for (size_t at = 0; at < wrong.size() && listed < 6; ++listed) {
      size_t end = at;
      while (end + 1 < wrong.size() && wrong[end + 1] > wrong[end] &&
             wrong[end + 1] - wrong[end] <= 4)
        ++end;
      char text[32];
      std::snprintf(text, sizeof text, at == end ? " 0x%04x" : " 0x%04x-0x%04x", wrong[at],
                    wrong[end]);
      ranges += text;
      at = end + 1;
    }
    bench.check(wrong.empty(),
                "%s, %s: %zu of %zu unmapped addresses not answered PSLVERR with 0:%s%s", what,
                round, wrong.size(), count, ranges.c_str(), listed == 6 ? " ..." : "");
    bench.note("%s, %s: %zu unmapped addresses read, %zu wrong", what, round, count, wrong.size());
    wrong.clear();
  };

  for (unsigned kind = 0; kind < KINDS; ++kind) {
    sweep(unmapped[kind], false, true);
    report(kind_names[kind], unmapped[kind].size(), "first round");
  }

  // Writes to the unmapped words and to the unaligned limiter addresses, then
  // every mapped register that was written read back from the scoreboard's
  // model, then the unmapped reads once more.
  std::vector<uint16_t> written;
  for (unsigned kind = 0; kind < KINDS; ++kind)
    for (uint16_t addr : unmapped[kind])
      if (addr % 4 == 0 || kind == Limit) written.push_back(addr);
  sweep(written, true, true);

  const uint64_t limit_checks = bench.sb.limit_register_checks();
  std::vector<uint16_t> registers;
  for (uint32_t addr = 0; addr < 0x10000; ++addr)
    if (mapped[addr] && (addr < BC_CFG_MODERATION(0) || addr >= BC_DB_LIMIT_BASE))
      registers.push_back(uint16_t(addr));
  for (uint32_t addr :
       {BC_CFG_MODERATION(0), BC_CFG_MODERATION(NUM_FILES - 1), BC_CFG_SLOT_FILE(1),
        BC_CFG_SLOT_FILE(2), BC_CFG_SWAP, BC_CFG_CORE_SET(NUM_CORE_SETS - 1, 0),
        BC_CFG_ROUTE(NUM_WIRED - 1)})
    registers.push_back(uint16_t(addr));
  sweep(registers, false, false);
  bench.check(bench.sb.limit_register_checks() - limit_checks == 2 * (3 * BC_NUM_LIMITERS + 2),
              "%llu limiter registers read back",
              (unsigned long long)(bench.sb.limit_register_checks() - limit_checks));

  for (unsigned kind = 0; kind < KINDS; ++kind) {
    sweep(unmapped[kind], false, true);
    report(kind_names[kind], unmapped[kind].size(), "after the writes");
  }
  bench.note("%u unmapped reads, %u of them late, %u unmapped writes, %zu registers read back",
             reads, late, writes, registers.size());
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
