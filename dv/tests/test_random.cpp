#include "common.h"
#include "power_agent.h"

namespace bc {

namespace {

// one random register port operation on a slot
void random_register_op(Bench &bench, unsigned slot) {
  auto &rng = bench.rng;
  uint32_t identity = 1 + uint32_t(rng() % 1023);
  unsigned word = unsigned(rng() % WORDS);
  unsigned count = 1 + unsigned(rng() % (WORDS - word));
  switch (rng() % 16) {
    case 0:
      bench.rg_write32(slot, BC_RG_THRESHOLD, rng() % 4 ? 0 : uint32_t(rng() % 1024));
      break;
    case 1:
      bench.rg_write32(slot, BC_RG_DELIVER, uint32_t(rng() % 4 != 0));
      break;
    case 2:
      bench.rg_write32(slot, BC_RG_SET_PEND, identity);
      break;
    case 3:
      bench.rg_write32(slot, BC_RG_CLEAR_PEND, identity);
      break;
    case 4:
      bench.rg_write32(slot, BC_RG_SET_EN, identity);
      break;
    case 5:
      bench.rg_write32(slot, BC_RG_CLEAR_EN, identity);
      break;
    case 6:
      bench.rg_read(slot, BC_RG_TOP);
      break;
    case 7: bench.rg_read(slot, BC_RG_CLAIM + uint32_t(rng() % 4) * 8); break;
    case 8: {
      std::vector<uint64_t> data(count);
      for (auto &value : data) value = rng() & rng() & rng();
      bench.rg_write(slot, BC_RG_PENDING(word), data, 3);
      break;
    }
    case 9: {
      std::vector<uint64_t> data(count);
      for (auto &value : data) value = ~(rng() & rng());
      bench.rg_write(slot, BC_RG_ENABLE(word), data, 3);
      break;
    }
    case 10: {
      std::vector<uint64_t> data(count);
      for (auto &value : data) value = rng() & rng() & rng();
      bench.rg_write(slot, BC_RG_RESTORE(word), data, 3);
      break;
    }
    case 11:
      bench.rg_read(slot, BC_RG_PENDING(word), uint8_t(count - 1), 3);
      break;
    case 12:
      bench.rg_read(slot, BC_RG_ENABLE(word), uint8_t(count - 1), 3);
      break;
    case 13:
      bench.rg_read(slot, BC_RG_TAKE(word), uint8_t(count - 1), 3);
      break;
    case 14:
      bench.rg_write32(slot, BC_RG_COMPLETE, (slot << 16) | identity);
      break;
    default: {
      // an access the port must refuse
      auto txn = std::make_shared<AxiTxn>();
      txn->id = uint8_t(rng());
      txn->addr = rng() % 8 ? (slot * BC_PAGE_BYTES + uint32_t(rng() % 0x1000)) & ~3u
                            : NUM_FILES * BC_PAGE_BYTES + uint32_t(rng() % 0x10000);
      txn->len = uint8_t(rng() % 3);
      txn->size = uint8_t(2 + rng() % 2);
      txn->burst = uint8_t(rng() % 3);
      txn->write = rng() & 1;
      if (txn->write) {
        txn->data.assign(txn->len + 1u, rng() % 1024);
        txn->strb.assign(txn->len + 1u, txn->size == 3 ? 0xFF : 0x0F);
      }
      bench.rg.submit(txn, bench.cycle);
      break;
    }
  }
}

void random_traffic(Bench &bench, unsigned cycles, bool inject) {
  start(bench, 60);
  const unsigned hot_count = 24;
  std::vector<unsigned> hot;
  for (unsigned n = 0; n < hot_count; ++n) hot.push_back(unsigned(bench.rng() % NUM_FILES));

  // With fewer files than hot picks every file takes the traffic of several,
  // and the scoreboard then tracks too many orders of the operations that race
  // on one file. The rates are scaled down to the load of one hot file.
  const unsigned share = std::min(NUM_FILES, hot_count);
  enable_slots(bench, hot);
  bench.apb_write(BC_CFG_ERR_CTRL, 1);

  MeshMaster mesh(bench);
  mesh.enabled = true;
  mesh.rate_pct = int(50 * share / hot_count);
  mesh.illegal_pct = 4;
  mesh.drop_pct = 2;
  mesh.pick_file = [&] {
    return bench.rng() % 8 ? hot[bench.rng() % hot.size()] : unsigned(bench.rng() % NUM_FILES);
  };
  mesh.pick_identity = [&](unsigned) {
    return bench.rng() % 2 ? uint32_t(1 + bench.rng() % 127) : uint32_t(1 + bench.rng() % 1023);
  };
  CoreClaimer cores(bench);
  cores.enabled = true;
  cores.per_mille = 120 * share / hot_count;
  cores.max_per_slot = 2;
  cores.complete_pct = 30;
  RemoteMesh remote(bench, mesh);
  bench.agents = {&mesh, &remote, &cores};

  static const uint16_t counters[] = {
      BC_CFG_STATUS,           BC_CFG_ERR_STATUS,       BC_CFG_DB_DROP_COUNT,
      BC_CFG_DB_ERR_COUNT,     BC_CFG_REG_ERR_COUNT,    BC_CFG_BANK_STATUS,
      BC_CFG_ERR_CE_COUNT,     BC_CFG_ERR_LOC,          BC_CFG_REMOTE_EN(0),
      BC_CFG_REMOTE_EN(1),     BC_CFG_REMOTE_DROP_COUNT, BC_CFG_REMOTE_ERR_COUNT};
  constexpr unsigned COUNTERS = sizeof counters / sizeof counters[0];
  uint64_t end = bench.cycle + cycles;
  unsigned ops = 0;
  while (bench.cycle < end) {
    const unsigned register_ops = std::max(1u, 6 * share / hot_count);
    if (bench.rg.writes_open() + bench.rg.reads_open() < register_ops && bench.rng() % 3 == 0) {
      random_register_op(bench, hot[bench.rng() % hot.size()]);
      ++ops;
    }
    if (bench.apb.idle() && bench.rng() % 50 == 0) {
      if (inject && bench.rng() % 40 == 0) {
        const unsigned bit = unsigned(bench.rng() % 64);
        const unsigned bank = unsigned(bench.rng() % 8);
        bench.apb_post(true, BC_CFG_INJECT, BC_INJECT_VALUE(bank, bit, 0, false));
      } else if (bench.rng() % 20 == 0)
        bench.apb_post(true, BC_CFG_BANK_IDLE, unsigned(bench.rng() % 40));
      else
        bench.apb_post(false, counters[bench.rng() % COUNTERS]);
    }
    bench.step();
  }
  mesh.enabled = false;
  cores.enabled = false;
  bench.drain(50000);
  bench.agents.clear();
  bench.step(100);
  for (unsigned slot : hot) bench.rg_read(slot, BC_RG_PENDING(0), 15, 3);
  bench.drain();
  bench.note("%llu doorbells (%llu illegal), %llu remote (%llu illegal, %llu REMOTE_EN toggles), "
             "%llu claims, %u register operations in %u cycles",
             (unsigned long long)mesh.doorbells, (unsigned long long)mesh.illegal,
             (unsigned long long)remote.remote.doorbells,
             (unsigned long long)remote.remote.illegal, (unsigned long long)remote.toggles,
             (unsigned long long)cores.claims, ops, cycles);
}

}  // namespace

BC_TEST(random, 2000000) { random_traffic(bench, 30000, false); }

BC_TEST(random_ecc, 2000000) { random_traffic(bench, 30000, true); }

BC_TEST(random_long, 4000000) { random_traffic(bench, 120000, true); }

// wake handshakes and Q-Channel requests under traffic, checked every cycle by the power checker
BC_TEST(power_traffic, 400000) {
  start(bench, 70);
  enable_slots(bench, fold({8, 9, 10}));
  MeshMaster mesh(bench);
  mesh.enabled = true;
  mesh.rate_pct = 30;
  mesh.pick_file = [&] { return fold(8 + unsigned(bench.rng() % 3)); };
  CoreClaimer cores(bench);
  cores.enabled = true;
  cores.per_mille = 50;
  WiredDevices wired(bench);
  wired.toggle_per_mille = 1;
  WakeController wake(bench, NUM_CORES);
  wake.sleep_per_mille = 5;
  QChannelController qchannel(bench);
  qchannel.hold_cycles = 40;
  bench.agents = {&mesh, &cores, &wired, &wake, &qchannel};

  // quiet stretches between bursts give the requests a chance to be accepted
  for (int round = 0; round < 40; ++round) {
    mesh.enabled = round % 4 != 3;
    wired.enabled = round % 3 == 0;
    qchannel.request();
    bench.step(20 + unsigned(bench.rng() % 60));
    if (round % 4 == 3) bench.step(100);
  }
  mesh.enabled = false;
  cores.enabled = false;
  wired.enabled = false;
  wake.sleep_per_mille = 0;
  bench.run_until([&] { return !qchannel.busy(); }, 2000, "Q-Channel request not finished");
  wake.set_all(true);
  bench.drain();
  bench.step(100);
  bench.agents.clear();

  bench.check(qchannel.denied > 0, "no request denied under traffic");
  bench.note("%llu requests (%llu accepted, %llu denied, %llu stopped cycles), %llu wake "
             "handshakes, %llu wired edges on disabled sources",
             (unsigned long long)qchannel.requests, (unsigned long long)qchannel.accepted,
             (unsigned long long)qchannel.denied, (unsigned long long)qchannel.stopped_cycles,
             (unsigned long long)wake.acknowledged, (unsigned long long)wired.edges);
}

}  // namespace bc
