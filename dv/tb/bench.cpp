#include "bench.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

namespace bc {

namespace {

ApbPins apb_pins(Top *top) {
  return ApbPins{&top->i_apb_psel,  &top->i_apb_penable, &top->i_apb_pwrite,
                 &top->i_apb_paddr, &top->i_apb_pwdata,  &top->i_apb_pstrb,
                 &top->i_apb_pprot, &top->o_apb_prdata,  &top->o_apb_pready,
                 &top->o_apb_pslverr};
}

constexpr int DOORBELL_PORT = 0;
constexpr int REGISTER_PORT = 1;
constexpr int REMOTE_PORT = 2;
constexpr uint64_t REMOTE_SEED = 0x52454D4F5445ull;

AxiPins with_device(AxiPins pins, uint16_t *awuser) {
  pins.awuser = awuser;
  return pins;
}

Port port_of(int port) {
  if (port == DOORBELL_PORT) return Port::Doorbell;
  return port == REMOTE_PORT ? Port::Remote : Port::Register;
}

}  // namespace

std::vector<TestEntry> &test_table() {
  static std::vector<TestEntry> table;
  return table;
}

Bench::Bench(Top *top_in, uint64_t seed, uint64_t cycle_limit)
    : top(top_in),
      rng(seed),
      remote_rng(seed ^ REMOTE_SEED),
      db(DOORBELL_PORT, "doorbell port", with_device(BC_AXI_PINS(top, db), &top->i_db_awuser),
         rng),
      rd(REMOTE_PORT, "remote doorbell port",
         with_device(BC_AXI_PINS(top, rd), &top->i_rd_awuser), remote_rng),
      rg(REGISTER_PORT, "register port", BC_AXI_PINS(top, rg), rng),
      apb(apb_pins(top), rng),
      sb(built_size()),
      power(NUM_CORES),
      cycle_limit_(cycle_limit) {
  db.observer = this;
  rd.observer = this;
  rg.observer = this;
  apb.observer = this;
  sb.set_log(stderr, 20);
  top->i_clk = 0;
  top->i_rst_n = 0;
  set_pins(top->i_wired, NUM_WIRED, false);
  set_pins(top->i_wake_ack, NUM_CORES, false);
  set_pins(top->i_core_awake, NUM_CORES, true);
  irq_words_.assign((NUM_FILES + 31) / 32, 0);
  top->i_qreqn = 1;
  top->eval();
}

Bench::~Bench() { top->final(); }

void Bench::step(unsigned cycles) {
  for (unsigned n = 0; n < cycles; ++n) {
    if (cycle >= cycle_limit_) throw Hang("watchdog: cycle limit reached");
    if (clock_stopped) {
      stopped_step();
      continue;
    }

    top->i_rst_n = reset_low_ ? 0 : 1;
    for (Agent *agent : agents) agent->drive(cycle);
    if (reset_low_) {
      db.abandon();
      rd.abandon();
      rg.abandon();
      apb.abandon();
    } else {
      db.drive(cycle);
      rd.drive(cycle);
      rg.drive(cycle);
      apb.drive(cycle);
    }

    changes_until(3);
    top->i_clk = 0;
    top->eval();
    top->time_inc(1);
    changes_until(7);

    if (reset_low_) check_reset_outputs();
    db.sample(cycle);
    rd.sample(cycle);
    rg.sample(cycle);

    apb.waits_exempt = q_channel_stall();
    apb.sample(cycle);
    for (Agent *agent : agents) agent->sample(cycle);

    check_power(true);
    if (scoring) {
      std::fill(irq_words_.begin(), irq_words_.end(), 0);
      for (unsigned slot = 0; slot < NUM_FILES; ++slot)
        if (irq(slot)) irq_words_[slot / 32] |= 1u << (slot % 32);
      sb.q_channel(top->o_qacceptn);
      sb.end_cycle(cycle, !reset_low_, irq_words_.data(), top->o_err_irq);
    }
    for (auto &monitor : monitors) monitor(cycle);

    top->i_clk = 1;
    top->eval();
    top->time_inc(1);
    ++cycle;
  }
}

// A Q-Channel request holds every ready output low from the third cycle after the edge that
// first samples i_qreqn low until o_qdeny rises or, after an acceptance, o_qacceptn rises.
bool Bench::q_channel_stall() {
  if (reset_low_) {
    q_request_cycle_ = NO_REQUEST;
    q_accepted_ = false;
    return false;
  }
  if (q_request_cycle_ == NO_REQUEST && !top->i_qreqn && top->o_qacceptn && !top->o_qdeny)
    q_request_cycle_ = cycle;
  if (q_request_cycle_ == NO_REQUEST) return false;

  if (top->o_qdeny) {
    q_request_cycle_ = NO_REQUEST;
    return false;
  }
  if (!top->o_qacceptn) {
    q_accepted_ = true;
    return true;
  }
  if (q_accepted_) {
    q_request_cycle_ = NO_REQUEST;
    q_accepted_ = false;
    return false;
  }
  return cycle >= q_request_cycle_ + Q_STALL_START;
}

void Bench::within_cycle(unsigned eighth, std::function<void()> change) {
  changes_.emplace(std::min(std::max(eighth, 1u), 7u), std::move(change));
}

// the high half of the period ends at eighth 4, when the clock falls
void Bench::changes_until(unsigned eighth) {
  while (!changes_.empty() && changes_.begin()->first <= eighth) {
    const unsigned at = changes_.begin()->first;
    std::function<void()> change = std::move(changes_.begin()->second);
    changes_.erase(changes_.begin());
    change();
    top->eval();
    if (after_change) after_change(at);
  }
}

void Bench::stopped_step() {
  for (Agent *agent : agents) agent->drive(cycle);
  db.drive(cycle);
  rd.drive(cycle);
  rg.drive(cycle);
  top->eval();
  changes_until(7);
  top->time_inc(2);
  check_power(false);
  for (auto &monitor : monitors) monitor(cycle);
  ++stopped_cycles;
  ++cycle;
}

void Bench::check_power(bool running) {
  PowerSample sample;
  sample.cycle = cycle;
  sample.rst_n = !reset_low_;
  sample.clock_running = running;
  sample.qreqn = top->i_qreqn;
  sample.qacceptn = top->o_qacceptn;
  sample.qdeny = top->o_qdeny;
  sample.qactive = top->o_qactive;
  sample.any_valid = top->i_db_awvalid || top->i_db_wvalid || top->i_db_arvalid ||
                     top->i_rd_awvalid || top->i_rd_wvalid || top->i_rd_arvalid ||
                     top->i_rg_awvalid || top->i_rg_wvalid || top->i_rg_arvalid ||
                     top->i_apb_psel;
  sample.any_ready = top->o_db_awready || top->o_db_wready || top->o_db_arready ||
                     top->o_rd_awready || top->o_rd_wready || top->o_rd_arready ||
                     top->o_rg_awready || top->o_rg_wready || top->o_rg_arready ||
                     (top->i_apb_psel && top->o_apb_pready);
  sample.transactions_open = db.writes_unanswered() + db.reads_unanswered() +
                                 rd.writes_unanswered() + rd.reads_unanswered() +
                                 rg.writes_unanswered() + rg.reads_unanswered() >
                             0 || top->i_apb_psel;

  // the wired term compares with the inputs of the last clock edge
  sampled_wired_.resize(NUM_WIRED, false);
  for (unsigned source = 0; source < NUM_WIRED; ++source) {
    const bool watched =
        source / 32 < wired_watch.size() && ((wired_watch[source / 32] >> (source % 32)) & 1);
    sample.wired_changed |= watched && wired(source) != sampled_wired_[source];
    if (running) sampled_wired_[source] = wired(source);
  }

  sample.line.resize(NUM_CORES);
  sample.wake_req.resize(NUM_CORES);
  sample.wake_ack.resize(NUM_CORES);
  sample.awake.resize(NUM_CORES);
  for (unsigned core = 0; core < NUM_CORES; ++core) {
    sample.line[core] = core_line(core);
    sample.wake_req[core] = wake_req(core);
    sample.wake_ack[core] = pin(top->i_wake_ack, core);
    sample.awake[core] = pin(top->i_core_awake, core);
  }
  power.cycle(sample);
}

bool Bench::outputs_at_reset() const {
  const bool quiet = !top->o_db_awready && !top->o_db_wready && !top->o_db_arready &&
                     !top->o_db_bvalid && !top->o_db_rvalid && !top->o_rd_awready &&
                     !top->o_rd_wready && !top->o_rd_arready && !top->o_rd_bvalid &&
                     !top->o_rd_rvalid && !top->o_rg_awready && !top->o_rg_wready &&
                     !top->o_rg_arready && !top->o_rg_bvalid && !top->o_rg_rvalid &&
                     !top->o_err_irq && !top->o_qdeny && top->o_qacceptn;
  return quiet && !any_pin(top->o_irq, NUM_FILES) && !any_pin(top->o_wake_req, NUM_CORES);
}

void Bench::check_reset_outputs() {
  // outputs settle at the first edge of a synchronous reset, so the first cycle is not checked
  if (!reset_low_ || top->i_rst_n) return;
  const bool quiet = outputs_at_reset() && !top->o_apb_pready && !top->o_qactive;
  if (reset_cycles_seen_ > 0)
    check(quiet, "cycle %llu: an output is not at its reset value while i_rst_n is low",
          (unsigned long long)cycle);
  ++reset_cycles_seen_;
}

void Bench::reset(unsigned cycles) {
  reset_low_ = true;
  reset_cycles_seen_ = 0;
  step(cycles);
  reset_low_ = false;

  // A response held off by the master in the last reset cycle is gone after the edge, which a
  // reset of one cycle would otherwise show as a dropped B or R.
  db.abandon();
  rd.abandon();
  rg.abandon();
  for (Agent *agent : agents) agent->reset();
  for (AxiMaster *master : {&db, &rd, &rg}) {
    master->ready_seen_cycle = 0;
    master->first_accept_cycle = 0;
  }
  reset_release_cycle_ = cycle;
  init_done_cycle_ = 0;
}

uint64_t Bench::wait_init(uint64_t limit) {
  uint64_t start = cycle;
  uint64_t last_zero = cycle;
  while (true) {
    bool slverr = false;
    uint32_t status = apb_read(BC_CFG_STATUS, &slverr);
    if (status & BC_STATUS_INIT_DONE) break;
    last_zero = cycle;
    if (cycle - start > limit) {
      check(false, "STATUS.INIT_DONE still 0 after %llu cycles", (unsigned long long)limit);
      return 0;
    }
  }
  init_done_cycle_ = cycle;
  for (const AxiMaster *master : {&db, &rd, &rg})
    check(master->ready_seen_cycle == 0 || master->ready_seen_cycle >= last_zero,
          "%s ready at cycle %llu while STATUS.INIT_DONE read 0 at %llu", master->name().c_str(),
          (unsigned long long)master->ready_seen_cycle, (unsigned long long)last_zero);
  uint64_t bound = ROWS_PER_BANK + 16 + 4;
  check(cycle - reset_release_cycle_ <= bound,
        "initialization took %llu cycles after reset, the bound is %llu",
        (unsigned long long)(cycle - reset_release_cycle_), (unsigned long long)bound);
  return cycle;
}

void Bench::run_until(const std::function<bool()> &done, uint64_t limit,
                      const std::string &what) {
  uint64_t start = cycle;
  while (!done()) {
    if (cycle - start > limit) throw Hang("watchdog: " + what);
    step();
  }
}

void Bench::drain(uint64_t limit) {
  run_until([&] { return db.idle() && rd.idle() && rg.idle() && apb.idle(); }, limit,
            "transactions still open");
}

uint32_t Bench::apb_read(uint16_t addr, bool *slverr) {
  ApbPtr txn = apb_post(false, addr);
  wait(txn);
  if (slverr) *slverr = txn->slverr;
  return txn->rdata;
}

bool Bench::apb_write(uint16_t addr, uint32_t data) {
  ApbPtr txn = apb_post(true, addr, data);
  wait(txn);
  return !txn->slverr;
}

ApbPtr Bench::apb_post(bool write, uint16_t addr, uint32_t data) {
  auto txn = std::make_shared<ApbTxn>();
  txn->write = write;
  txn->addr = addr;
  txn->wdata = data;
  txn->strb = write ? 0xF : 0;
  apb.submit(txn);
  return txn;
}

namespace {

// a doorbell, a write or a read on one of the two doorbell ports, with the
// random fields drawn from that port's own stream
using OkayByFile = std::map<uint64_t, std::vector<uint64_t>>;

TxnPtr port_doorbell(AxiMaster &master, std::mt19937_64 &random, OkayByFile &okay, uint64_t cycle,
                     unsigned file, uint32_t identity, uint64_t not_before, uint16_t device) {
  auto txn = std::make_shared<AxiTxn>();
  txn->write = true;
  txn->id = uint8_t(random());
  txn->device = device;
  txn->addr = BC_DB_PAGE(file) + BC_DB_SET;
  txn->len = 0;
  txn->size = 2;
  txn->burst = random() & 1 ? BURST_INCR : BURST_FIXED;
  txn->data = {(random() << 32) | identity};
  txn->strb = {0x0F};
  txn->addr_not_before = not_before;
  txn->data_not_before = not_before;
  txn->on_done = [&okay, file, identity](AxiTxn &done) {
    if (done.resp == RESP_OKAY) okay[file].push_back(identity);
  };
  master.submit(txn, cycle);
  return txn;
}

TxnPtr port_write(AxiMaster &master, std::mt19937_64 &random, uint64_t cycle, uint32_t addr,
                  const std::vector<uint64_t> &data, const std::vector<uint8_t> &strb,
                  uint8_t len, uint8_t size, uint8_t burst, uint16_t device) {
  auto txn = std::make_shared<AxiTxn>();
  txn->write = true;
  txn->id = uint8_t(random());
  txn->device = device;
  txn->addr = addr;
  txn->len = len;
  txn->size = size;
  txn->burst = burst;
  txn->data = data;
  txn->strb = strb;
  master.submit(txn, cycle);
  return txn;
}

TxnPtr port_read(AxiMaster &master, std::mt19937_64 &random, uint64_t cycle, uint32_t addr,
                 uint8_t len, uint8_t size, uint8_t burst) {
  auto txn = std::make_shared<AxiTxn>();
  txn->id = uint8_t(random());
  txn->addr = addr;
  txn->len = len;
  txn->size = size;
  txn->burst = burst;
  master.submit(txn, cycle);
  return txn;
}

}  // namespace

TxnPtr Bench::doorbell(unsigned file, uint32_t identity, uint64_t not_before, uint16_t device) {
  return port_doorbell(db, rng, db_okay_by_file, cycle, file, identity, not_before, device);
}

TxnPtr Bench::db_write(uint32_t addr, const std::vector<uint64_t> &data,
                       const std::vector<uint8_t> &strb, uint8_t len, uint8_t size,
                       uint8_t burst, uint16_t device) {
  return port_write(db, rng, cycle, addr, data, strb, len, size, burst, device);
}

TxnPtr Bench::db_read(uint32_t addr, uint8_t len, uint8_t size, uint8_t burst) {
  return port_read(db, rng, cycle, addr, len, size, burst);
}

TxnPtr Bench::remote_doorbell(unsigned file, uint32_t identity, uint64_t not_before,
                              uint16_t device) {
  return port_doorbell(rd, remote_rng, rd_okay_by_file, cycle, file, identity, not_before, device);
}

TxnPtr Bench::rd_write(uint32_t addr, const std::vector<uint64_t> &data,
                       const std::vector<uint8_t> &strb, uint8_t len, uint8_t size,
                       uint8_t burst, uint16_t device) {
  return port_write(rd, remote_rng, cycle, addr, data, strb, len, size, burst, device);
}

// rate limiters
namespace {

LimitPort limit_port(Port port) {
  return port == Port::Remote ? LimitPort::Remote : LimitPort::Doorbell;
}

}  // namespace

uint16_t Bench::limit_addr(Port port, uint32_t offset) {
  return uint16_t(limit_base(limit_port(port)) + offset);
}

bool Bench::limit_match(Port port, unsigned limiter, uint16_t value, uint16_t mask) {
  const uint32_t base = limit_base(limit_port(port));
  return apb_write(uint16_t(BC_LIMIT_MATCH(base, limiter)), BC_LIMIT_MATCH_VALUE(value, mask));
}

bool Bench::limit_cfg(Port port, unsigned limiter, bool enable, unsigned rate, unsigned burst) {
  const uint32_t base = limit_base(limit_port(port));
  return apb_write(uint16_t(BC_LIMIT_CFG(base, limiter)),
                   (enable ? BC_LIMIT_ENABLE : 0) | BC_LIMIT_RATE(rate) | BC_LIMIT_BURST(burst));
}

bool Bench::limit_set(Port port, unsigned limiter, uint16_t value, uint16_t mask, bool enable,
                      unsigned rate, unsigned burst) {
  const bool matched = limit_match(port, limiter, value, mask);
  return limit_cfg(port, limiter, enable, rate, burst) && matched;
}

uint32_t Bench::limit_tokens(Port port, unsigned limiter) {
  return apb_read(uint16_t(BC_LIMIT_TOKENS(limit_base(limit_port(port)), limiter)));
}

uint32_t Bench::throttled(Port port) {
  return apb_read(uint16_t(BC_LIMIT_THROTTLED(limit_base(limit_port(port)))));
}

bool Bench::clear_throttled(Port port, uint32_t bits) {
  return apb_write(uint16_t(BC_LIMIT_THROTTLED(limit_base(limit_port(port)))), bits);
}

uint32_t Bench::throttle_count(Port port) {
  return apb_read(uint16_t(BC_LIMIT_THROTTLE_COUNT(limit_base(limit_port(port)))));
}

bool Bench::clear_throttle_count(Port port) {
  return apb_write(uint16_t(BC_LIMIT_THROTTLE_COUNT(limit_base(limit_port(port)))), 0);
}

bool Bench::rate_prescale(uint16_t prescale) {
  return apb_write(uint16_t(BC_CFG_RATE_PRESCALE), prescale);
}

LimiterTally Bench::limit_tally(Port port, unsigned limiter) const {
  return sb.rate().tally(limit_port(port), limiter);
}

const std::vector<DoorbellOutcome> &Bench::limit_outcomes(Port port) const {
  return sb.rate().outcomes(limit_port(port));
}

const DoorbellOutcome *Bench::limit_outcome(Port port, const TxnPtr &txn) const {
  if (!txn || !txn->done || txn->abandoned) return nullptr;
  return sb.rate().outcome_at(limit_port(port), txn->resp_cycle);
}

TxnPtr Bench::rd_read(uint32_t addr, uint8_t len, uint8_t size, uint8_t burst) {
  return port_read(rd, remote_rng, cycle, addr, len, size, burst);
}

TxnPtr Bench::rg_read(unsigned slot, uint32_t offset, uint8_t len, uint8_t size,
                      uint8_t burst, uint64_t not_before) {
  auto txn = std::make_shared<AxiTxn>();
  txn->id = uint8_t(rng());
  txn->addr = BC_RG_PAGE(slot) + offset;
  txn->len = len;
  txn->size = size;
  txn->burst = burst;
  txn->addr_not_before = not_before;
  rg.submit(txn, cycle);
  return txn;
}

TxnPtr Bench::rg_write(unsigned slot, uint32_t offset, const std::vector<uint64_t> &data,
                       uint8_t size, uint8_t burst, uint64_t not_before,
                       const std::vector<uint8_t> &strb) {
  auto txn = std::make_shared<AxiTxn>();
  txn->write = true;
  txn->id = uint8_t(rng());
  txn->addr = BC_RG_PAGE(slot) + offset;
  txn->len = uint8_t(data.size() - 1);
  txn->size = size;
  txn->burst = burst;
  txn->data = data;
  txn->strb = strb;
  if (txn->strb.empty()) txn->strb.assign(data.size(), size == 3 ? 0xFF : 0x0F);
  txn->addr_not_before = not_before;
  txn->data_not_before = not_before;
  rg.submit(txn, cycle);
  return txn;
}

TxnPtr Bench::rg_write32(unsigned slot, uint32_t offset, uint32_t value, uint64_t not_before) {
  return rg_write(slot, offset, {(rng() << 32) | value}, 2, BURST_INCR, not_before);
}

void Bench::wait(const TxnPtr &txn, uint64_t limit) {
  run_until([&] { return txn->done; }, limit, "AXI transaction not answered");
}

void Bench::wait(const ApbPtr &txn, uint64_t limit) {
  run_until([&] { return txn->done; }, limit, "APB transfer not finished");
}

uint64_t Bench::rg_read_now(unsigned slot, uint32_t offset) {
  bool array = offset >= BC_RG_PENDING(0);
  TxnPtr txn = rg_read(slot, offset, 0, array ? 3 : 2);
  wait(txn);
  return txn->rdata.empty() ? 0 : txn->rdata[0];
}

void Bench::rg_write_now(unsigned slot, uint32_t offset, uint64_t value) {
  bool array = offset >= BC_RG_PENDING(0);
  TxnPtr txn = array ? rg_write(slot, offset, {value}, 3) : rg_write32(slot, offset, value);
  wait(txn);
}

void Bench::set_backpressure(int ready_pct) {
  db.knobs.bready_pct = ready_pct;
  db.knobs.rready_pct = ready_pct;
  rd.knobs.bready_pct = ready_pct;
  rd.knobs.rready_pct = ready_pct;
  rg.knobs.bready_pct = ready_pct;
  rg.knobs.rready_pct = ready_pct;
}

bool Bench::irq(unsigned slot) const { return pin(top->o_irq, slot); }

bool Bench::core_line(unsigned core) const {
  for (unsigned slot = core * FILES_PER_CORE; slot < (core + 1) * FILES_PER_CORE; ++slot)
    if (irq(slot)) return true;
  return false;
}

bool Bench::wake_req(unsigned core) const { return pin(top->o_wake_req, core); }

bool Bench::wired(unsigned source) const { return pin(top->i_wired, source); }

void Bench::set_wired(unsigned source, bool value) { set_pin(top->i_wired, source, value); }

void Bench::check(bool condition, const char *format, ...) {
  if (condition) return;
  ++failures_;
  if (printed_++ >= 40) return;
  va_list args;
  va_start(args, format);
  std::fprintf(stderr, "FAIL ");
  std::vfprintf(stderr, format, args);
  std::fprintf(stderr, "\n");
  va_end(args);
}

void Bench::note(const char *format, ...) {
  va_list args;
  va_start(args, format);
  std::printf("  ");
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

void Bench::measure(const std::string &name, double value, double limit, bool at_most) {
  bool met = at_most ? value <= limit : value >= limit;
  std::printf("  measure %-34s %10.3f  target %s %g  %s\n", name.c_str(), value,
              at_most ? "<=" : ">=", limit, met ? "met" : "MISSED");
  check(met, "%s: %.3f misses the target %g", name.c_str(), value, limit);
}

int Bench::finish() {
  if (scoring) sb.finish(cycle);
  for (auto &error : power.errors()) check(false, "%s", error.c_str());
  for (auto *master : {&db, &rd, &rg})
    for (auto &error : master->errors) check(false, "%s", error.c_str());
  for (auto &error : apb.errors) check(false, "%s", error.c_str());
  if (scoring) {
    check(sb.passed(), "scoreboard: %llu mismatches", (unsigned long long)sb.mismatches());
    std::printf("  %s\n", sb.summary().c_str());
  } else {
    std::printf("  scoreboard off, the test checks its own traffic\n");
  }
  std::printf("  power checks: %llu, %llu Q-Channel requests (%llu accepted, %llu denied), "
              "%llu wake requests\n",
              (unsigned long long)power.checks(), (unsigned long long)power.requests(),
              (unsigned long long)power.accepted(), (unsigned long long)power.denied(),
              (unsigned long long)power.wake_requests());
  std::printf("  doorbell port: %llu writes, %llu reads accepted; remote doorbell port: %llu "
              "writes, %llu reads accepted; register port: %llu writes, %llu reads accepted; "
              "%llu cycles\n",
              (unsigned long long)db.writes_accepted, (unsigned long long)db.reads_accepted,
              (unsigned long long)rd.writes_accepted, (unsigned long long)rd.reads_accepted,
              (unsigned long long)rg.writes_accepted, (unsigned long long)rg.reads_accepted,
              (unsigned long long)cycle);
  return failures_ ? 1 : 0;
}

namespace {

void trace_line(bool on, uint64_t at, const char *port, const char *what, const AxiTxn &txn,
                uint64_t data) {
  if (!on) return;
  std::printf("%8llu %s %s id %02x addr %08x len %u size %u burst %u data %016llx\n",
              (unsigned long long)at, port, what, txn.id, txn.addr, txn.len, txn.size, txn.burst,
              (unsigned long long)data);
}

const char *port_name(int port) {
  if (port == DOORBELL_PORT) return "db";
  return port == REMOTE_PORT ? "rd" : "rg";
}

}  // namespace

void Bench::axi_addr(int port, AxiTxn &txn, uint64_t at) {
  trace_line(trace, at, port_name(port), txn.write ? "AW" : "AR", txn, 0);
  if (!scoring) return;
  if (txn.write)
    sb.aw(port_of(port), at, txn.id, txn.addr, txn.len, txn.size, txn.burst, txn.device);
  else
    sb.ar(port_of(port), at, txn.id, txn.addr, txn.len, txn.size, txn.burst);
}

void Bench::axi_wbeat(int port, AxiTxn &txn, unsigned beat, uint64_t at) {
  trace_line(trace, at, port_name(port), "W ", txn, txn.data[beat]);
  if (scoring) sb.w(port_of(port), at, txn.data[beat], txn.strb[beat], beat + 1 == txn.beats());
}

void Bench::axi_bresp(int port, AxiTxn &txn, uint64_t at) {
  trace_line(trace, at, port_name(port), "B ", txn, txn.resp);
  if (scoring) sb.b(port_of(port), at, txn.id_seen, txn.resp);
}

void Bench::axi_rbeat(int port, AxiTxn &txn, unsigned beat, uint64_t at) {
  trace_line(trace, at, port_name(port), "R ", txn, txn.rdata[beat]);
  if (scoring)
    sb.r(port_of(port), at, txn.id_seen, txn.rdata[beat], txn.rresp[beat],
         beat + 1 == txn.beats());
}

void Bench::apb_done(ApbTxn &txn, uint64_t at) {
  if (trace)
    std::printf("%8llu apb %s addr %04x data %08x setup %llu%s\n", (unsigned long long)at,
                txn.write ? "W " : "R ", txn.addr, txn.write ? txn.wdata : txn.rdata,
                (unsigned long long)txn.setup_cycle, txn.slverr ? " PSLVERR" : "");
  if (scoring) sb.apb(at, txn.write, txn.addr, txn.wdata, txn.rdata, txn.slverr, txn.setup_cycle);
}

}  // namespace bc
