#include <algorithm>
#include <string>
#include <vector>

#include "limit_common.h"
#include "power_agent.h"

namespace bc {

namespace {

constexpr unsigned COUNTER_DELAY = 5;
constexpr unsigned WINDOW = 20000;

// limiters that never run dry: the full rate at a tick every cycle
Limiter ample(uint16_t value, uint16_t mask = BC_DEVICE_ID_MASK) {
  Limiter setting;
  setting.value = value;
  setting.mask = mask;
  setting.rate = 255;
  setting.burst = 1023;
  return setting;
}

std::vector<uint16_t> device_range(uint16_t first, unsigned count) {
  std::vector<uint16_t> devices;
  for (unsigned n = 0; n < count; ++n) devices.push_back(uint16_t(first + n));
  return devices;
}

// one limiter for each device, in limiter order
void arm_ample(Bench &bench, Port side, const std::vector<uint16_t> &devices) {
  for (unsigned n = 0; n < devices.size(); ++n) set_limiter(bench, side, n, ample(devices[n]));
}

void expect_unthrottled(Bench &bench, Port side, const DeviceStream &stream) {
  bench.step(COUNTER_DELAY);
  const uint32_t counted = bench.throttle_count(side);
  uint64_t refused = 0;
  for (const auto &entry : stream.tallies) refused += entry.second.throttled + entry.second.other;
  bench.check(counted == 0 && refused == 0,
              "%s: THROTTLE_COUNT %u and %llu refusals with limiters that never run dry",
              side_name(side), counted, (unsigned long long)refused);
}

// Two devices on one port, each offering half the doorbells. Device A is
// limited to one token a tick with a burst of 16, and B's limiter adds more
// tokens a tick than B offers.
void isolation(Bench &bench, Port side) {
  start(bench, 100);
  tight(bench);
  if (side == Port::Remote) remote_open_all(bench);
  enable_slots(bench, all_slots());

  const uint64_t period = 64;
  const TickPhase phase{write_rate_prescale(bench, uint32_t(period - 1)), period};
  const uint16_t device_a = 0x00A1, device_b = 0x00B2;
  const unsigned burst_a = 16;
  Limiter limit_b;
  limit_b.value = device_b;
  limit_b.rate = 40;
  limit_b.burst = 128;
  set_limiter(bench, side, 1, limit_b);
  Limiter limit_a;
  limit_a.value = device_a;
  limit_a.rate = 1;
  limit_a.burst = burst_a;

  DeviceStream stream(bench, side, {device_a, device_b});
  stream.backlog = 8;
  CoreClaimer cores(bench);
  cores.per_mille = 100;
  cores.max_per_slot = 1;
  bench.agents = {&stream, &cores};

  // A's bucket is filled in the cycle after the write, and its stream starts then
  post_limit_match(bench, side, 0, limit_a);
  ApbPtr cfg = post_limit_cfg(bench, side, 0, limit_a);
  bench.run_until([&] { return cfg->done; }, 100, "limiter write");
  const uint64_t written = cfg->done_cycle;
  AxiMaster &port = master_of(bench, side);
  const uint64_t first = bench.cycle;
  const uint64_t accepted_before = port.writes_accepted;
  const uint64_t claims_before = bench.rg.reads_accepted;
  stream.enabled = true;
  cores.enabled = true;
  bench.step(WINDOW);
  const uint64_t accepted = port.writes_accepted - accepted_before;
  const uint64_t claims = bench.rg.reads_accepted - claims_before;
  stream.enabled = false;
  cores.enabled = false;
  bench.drain();
  bench.agents.clear();

  const DeviceTally &a = stream.tallies[device_a];
  const DeviceTally &b = stream.tallies[device_b];
  const uint64_t ticks = phase.count(written + 2, a.last_response - 1);
  const double most = double(burst_a + ticks);
  bench.step(COUNTER_DELAY);
  const uint32_t counted = bench.throttle_count(side);
  bench.check(counted == a.throttled + b.throttled, "%s: THROTTLE_COUNT %u, %llu throttled",
              side_name(side), counted, (unsigned long long)(a.throttled + b.throttled));
  bench.check(a.other == 0 && b.other == 0, "%s: doorbells answered other than OKAY or SLVERR",
              side_name(side));
  bench.check(claims * 20 >= b.okay + a.okay, "claims ran below a twentieth of the set rate");

  bench.note("%s, cycles %llu to %llu: %llu doorbells accepted, %llu claims; device A %llu "
             "offered, %llu set, %llu throttled; device B %llu offered, %llu set; %llu ticks "
             "from the fill of A's bucket to its last check",
             side_name(side), (unsigned long long)first, (unsigned long long)(first + WINDOW),
             (unsigned long long)accepted, (unsigned long long)claims,
             (unsigned long long)a.offered, (unsigned long long)a.okay,
             (unsigned long long)a.throttled, (unsigned long long)b.offered,
             (unsigned long long)b.okay, (unsigned long long)ticks);
  const std::string port_name = side_name(side);
  bench.measure("doorbells accepted per cycle, " + port_name, double(accepted) / WINDOW, 0.9,
                false);
  bench.measure("device B doorbells refused, " + port_name, double(b.offered - b.okay), 0, true);
  bench.measure("device A sets, at most 16 plus ticks, " + port_name, double(a.okay), most, true);
  bench.measure("device A sets, at least 14 plus ticks, " + port_name, double(a.okay), most - 2,
                false);
}

}  // namespace

BC_TEST(perf_limit_isolation, 3000000) { isolation(bench, Port::Doorbell); }

BC_TEST(perf_limit_isolation_remote, 3000000) { isolation(bench, Port::Remote); }

// both doorbell ports every cycle over all files, every device behind a limiter
BC_TEST(perf_limit_throughput_dual, 3000000) {
  start(bench, 100);
  tight(bench);
  remote_open_all(bench);
  enable_slots(bench, all_slots());
  write_rate_prescale(bench, 0);
  const std::vector<uint16_t> devices = device_range(0x1100, 8);
  arm_ample(bench, Port::Doorbell, devices);
  arm_ample(bench, Port::Remote, devices);

  DeviceStream local(bench, Port::Doorbell, devices);
  DeviceStream remote(bench, Port::Remote, devices);
  for (DeviceStream *stream : {&local, &remote}) {
    stream->random_device = true;
    stream->backlog = 8;
  }
  CoreClaimer cores(bench);
  cores.per_mille = 200;
  cores.max_per_slot = 1;
  bench.agents = {&local, &remote, &cores};

  const uint64_t local_before = bench.db.writes_accepted;
  const uint64_t remote_before = bench.rd.writes_accepted;
  const uint64_t claims_before = bench.rg.reads_accepted;
  local.enabled = true;
  remote.enabled = true;
  cores.enabled = true;
  bench.step(WINDOW);
  const uint64_t local_count = bench.db.writes_accepted - local_before;
  const uint64_t remote_count = bench.rd.writes_accepted - remote_before;
  const uint64_t claims = bench.rg.reads_accepted - claims_before;
  local.enabled = false;
  remote.enabled = false;
  cores.enabled = false;
  bench.drain();
  bench.agents.clear();

  expect_unthrottled(bench, Port::Doorbell, local);
  expect_unthrottled(bench, Port::Remote, remote);
  bench.note("%llu local and %llu remote doorbells of 8 limited devices, %llu claims accepted",
             (unsigned long long)local_count, (unsigned long long)remote_count,
             (unsigned long long)claims);
  bench.measure("doorbell port accepted per cycle, limited", double(local_count) / WINDOW, 0.9,
                false);
  bench.measure("remote port accepted per cycle, limited", double(remote_count) / WINDOW, 0.9,
                false);
  bench.check(claims * 20 >= local_count + remote_count,
              "claims ran below a twentieth of the doorbell rate");
}

// the local port alone, as the release target is stated, with its limiters armed
BC_TEST(perf_limit_throughput, 2000000) {
  start(bench, 100);
  tight(bench);
  enable_slots(bench, all_slots());
  write_rate_prescale(bench, 0);
  const std::vector<uint16_t> devices = device_range(0x1100, 8);
  arm_ample(bench, Port::Doorbell, devices);

  DeviceStream local(bench, Port::Doorbell, devices);
  local.random_device = true;
  local.backlog = 8;
  CoreClaimer cores(bench);
  cores.per_mille = 100;
  cores.max_per_slot = 1;
  bench.agents = {&local, &cores};

  const uint64_t accepted_before = bench.db.writes_accepted;
  const uint64_t claims_before = bench.rg.reads_accepted;
  local.enabled = true;
  cores.enabled = true;
  bench.step(WINDOW);
  const uint64_t accepted = bench.db.writes_accepted - accepted_before;
  const uint64_t claims = bench.rg.reads_accepted - claims_before;
  local.enabled = false;
  cores.enabled = false;
  bench.drain();
  bench.agents.clear();

  expect_unthrottled(bench, Port::Doorbell, local);
  bench.note("%llu doorbells of 8 limited devices and %llu claims accepted",
             (unsigned long long)accepted, (unsigned long long)claims);
  bench.measure("doorbells accepted per cycle, limited", double(accepted) / WINDOW, 0.9, false);
  bench.check(claims * 20 >= accepted, "claims ran below a twentieth of the doorbell rate");
}

// doorbell to line on idle files of both ports, every doorbell matched by a limiter
BC_TEST(perf_limit_latency, 1000000) {
  start(bench, 100);
  tight(bench);
  remote_open_all(bench);
  write_rate_prescale(bench, 0);
  const uint16_t device = 0x3007;
  for (Port side : {Port::Doorbell, Port::Remote}) set_limiter(bench, side, 0, ample(0x3000, 0xF000));

  for (Port side : {Port::Doorbell, Port::Remote}) {
    unsigned worst = 0, after_idle = 0;
    for (unsigned round = 0; round < 64; ++round) {
      const unsigned file = unsigned(bench.rng() % NUM_FILES);
      enable_slots(bench, {file});
      const bool long_idle = round % 4 == 0;
      bench.step(long_idle ? 300 : 40);
      if (long_idle) after_idle += bench.apb_read(BC_CFG_BANK_STATUS) >> bank_of(file) & 1;

      TxnPtr set = ring(bench, side, file, uint32_t(1 + bench.rng() % (NUM_IDS - 1)), device);
      bench.run_until([&] { return both_handshakes(set); }, 100, "doorbell accepted");
      const uint64_t accepted = handshake_cycle(set);
      bench.run_until([&] { return bench.irq(file); }, 200, "line asserted");
      worst = std::max(worst, unsigned(bench.cycle - accepted));
      bench.drain();
      bench.check(set->resp == RESP_OKAY, "%s: doorbell to file %u answered %u", side_name(side),
                  file, set->resp);
      claim_now(bench, file);
      bench.rg_write_now(file, BC_RG_DELIVER, 0);
      bench.check(wait_line(bench, file, false, 64), "line of slot %u stays asserted", file);
    }
    bench.note("%s: 64 limited doorbells on idle files, %u of them into a stopped bank",
               side_name(side), after_idle);
    bench.measure(std::string("worst limited doorbell-to-line cycles, ") + side_name(side), worst,
                  LINE_BOUND_CYCLES, true);
  }
}

// the storm of perf_storm_dual with every device behind a limiter
BC_TEST(perf_limit_storm, 2000000) {
  start(bench, 100);
  tight(bench);
  remote_open_all(bench);
  std::vector<unsigned> files;
  for (unsigned core = 8; core < 16; ++core) files.push_back((core % NUM_CORES) * FILES_PER_CORE);
  enable_slots(bench, files);
  for (unsigned file : files) {
    bench.rg_write(file, BC_RG_ENABLE(14), {~(1ull << 5)}, 3);
    bench.rg_write32(file, BC_RG_SET_PEND, 64 * 14 + 5);
  }
  bench.drain();
  write_rate_prescale(bench, 0);
  const std::vector<uint16_t> devices = device_range(0x2200, 8);
  arm_ample(bench, Port::Doorbell, devices);
  arm_ample(bench, Port::Remote, devices);

  DeviceStream local(bench, Port::Doorbell, devices);
  DeviceStream remote(bench, Port::Remote, devices);
  for (DeviceStream *stream : {&local, &remote}) {
    stream->random_device = true;
    stream->backlog = 8;
    stream->pick_file = [&] { return files[bench.rng() % files.size()]; };
    stream->pick_identity = [&](unsigned) { return uint32_t(1 + bench.rng() % 8); };
  }
  CoreClaimer cores(bench);
  cores.per_mille = 1000;
  cores.max_per_slot = 2;
  cores.slot_filter = [&](unsigned slot) {
    return std::find(files.begin(), files.end(), slot) != files.end();
  };
  bench.agents = {&local, &remote, &cores};

  bench.apb_write(BC_CFG_SRAM_READS, 0);
  const uint64_t local_before = bench.db.writes_accepted;
  const uint64_t remote_before = bench.rd.writes_accepted;
  local.enabled = true;
  remote.enabled = true;
  cores.enabled = true;
  bench.step(WINDOW);
  local.enabled = false;
  remote.enabled = false;
  bench.drain();
  cores.enabled = false;
  bench.drain();
  const uint32_t reads = bench.apb_read(BC_CFG_SRAM_READS);
  const uint64_t local_count = bench.db.writes_accepted - local_before;
  const uint64_t remote_count = bench.rd.writes_accepted - remote_before;
  bench.agents.clear();

  expect_unthrottled(bench, Port::Doorbell, local);
  expect_unthrottled(bench, Port::Remote, remote);
  bench.note("%llu local and %llu remote limited doorbells to 8 host files, %llu claims, %u SRAM "
             "reads",
             (unsigned long long)local_count, (unsigned long long)remote_count,
             (unsigned long long)cores.claims, reads);
  bench.measure("SRAM reads per limited doorbell, both ports",
                double(reads) / double(std::max<uint64_t>(local_count + remote_count, 1)), 0.6,
                true);
}

// Idle after throttled traffic on both ports, with the prescaler ticking every
// fourth cycle. The refills of the idle time must start no bank and raise no
// o_qactive.
BC_TEST(perf_limit_idle, 400000) {
  start(bench, 100);
  tight(bench);
  remote_open_all(bench);
  enable_slots(bench, all_slots());
  write_rate_prescale(bench, 3);
  const uint16_t slow = 0x4001, slower = 0x4002, other = 0x4003;
  Limiter slow_limit;
  slow_limit.value = slow;
  slow_limit.rate = 1;
  slow_limit.burst = 12;
  Limiter slower_limit;
  slower_limit.value = slower;
  slower_limit.rate = 1;
  slower_limit.burst = 8;
  for (Port side : {Port::Doorbell, Port::Remote}) {
    set_limiter(bench, side, 0, slow_limit);
    set_limiter(bench, side, 1, slower_limit);
    set_limiter(bench, side, 31, ample(0, 0));
  }

  // each device offers about 0.3 doorbells a cycle against a refill of 0.25
  DeviceStream local(bench, Port::Doorbell, {slow, slower, other});
  DeviceStream remote(bench, Port::Remote, {slow, slower, other});
  CoreClaimer cores(bench);
  cores.per_mille = 300;
  bench.agents = {&local, &remote, &cores};
  local.enabled = true;
  remote.enabled = true;
  cores.enabled = true;
  bench.step(2000);
  local.enabled = false;
  remote.enabled = false;
  bench.drain();
  cores.enabled = false;
  bench.agents.clear();
  bench.drain();

  const uint32_t all_banks = (1u << NUM_BANKS) - 1;
  const IdleWindow idle = idle_window(bench);

  // the buckets drained by the traffic are full again, so the prescaler ran
  uint64_t throttled = 0;
  for (Port side : {Port::Doorbell, Port::Remote}) {
    const uint32_t first = limit_tokens(bench, side, 0);
    const uint32_t second = limit_tokens(bench, side, 1);
    bench.check(first == slow_limit.burst && second == slower_limit.burst,
                "%s: LIMIT_TOKENS %u and %u after the idle time, bursts %u and %u",
                side_name(side), first, second, slow_limit.burst, slower_limit.burst);
  }
  for (DeviceStream *stream : {&local, &remote})
    for (const auto &entry : stream->tallies) throttled += entry.second.throttled;
  bench.check(throttled > 0, "no doorbell was throttled before the idle time");
  bench.check(idle.stopped_later == all_banks, "BANK_STATUS 0x%02x after 628 idle cycles",
              idle.stopped_later);

  bench.note("%llu local and %llu remote doorbells, %llu of them throttled, before the idle time",
             (unsigned long long)local.offered(), (unsigned long long)remote.offered(),
             (unsigned long long)throttled);
  bench.measure("o_qactive cycles in 500 idle cycles, limiters refilling", double(idle.active), 0,
                true);
  bench.measure("SRAM accesses in 500 idle cycles, limiters refilling", idle.accesses(), 0, true);
  bench.measure("banks running after 128 idle cycles, limiters refilling",
                double(__builtin_popcount(~idle.stopped & all_banks)), 0, true);

  // the idle block accepts a quiescence
  QChannelController qchannel(bench);
  qchannel.hold_cycles = 50;
  bench.agents = {&qchannel};
  bench.power.expect_accept = true;
  qchannel.request();
  bench.run_until([&] { return !qchannel.busy(); }, 1000, "quiescence not ended");
  bench.power.expect_accept = false;
  bench.check(qchannel.accepted == 1, "quiescence request of the idle block denied");
  bench.agents.clear();
}

}  // namespace bc
