#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbank_tb.h"

#ifndef BANK
#define BANK 1
#endif
#ifndef NUM_CORES
#define NUM_CORES 4
#endif
#ifndef FILES_PER_CORE
#define FILES_PER_CORE 4
#endif
#ifndef NUM_IDS
#define NUM_IDS 256
#endif
#ifndef NUM_BANKS
#define NUM_BANKS 2
#endif

namespace {

constexpr int kFiles = NUM_CORES * FILES_PER_CORE / NUM_BANKS;
constexpr int kWords = NUM_IDS / 64;
constexpr int kRows = kFiles * kWords;
constexpr int kWindowRows = 4;
constexpr int kPipeDepth = 3;
constexpr int kFileBits = 9;

int log2_exact(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

const int kBankBits = log2_exact(NUM_BANKS);

enum Kind {
  SET = 0,
  CLEAR,
  SET_EN,
  CLEAR_EN,
  WRITE_PEND,
  WRITE_EN,
  READ_PEND,
  READ_EN,
  TAKE_PEND,
  CLAIM,
  TOP,
  REG_WRITE,
  REG_READ,
  KIND_COUNT,
  RESCAN = KIND_COUNT
};

const char *kKindNames[KIND_COUNT] = {"SET",      "CLEAR",    "SET_EN",    "CLEAR_EN", "WRITE_PEND",
                                      "WRITE_EN", "READ_PEND", "READ_EN",  "TAKE_PEND", "CLAIM",
                                      "TOP",      "REG_WRITE", "REG_READ"};

enum EccKind { ECC_NONE = 0, ECC_SINGLE = 1, ECC_DOUBLE = 2 };

struct Op {
  int kind = SET;
  int local = 0;
  int word = 0;
  uint64_t data = 0;
  int reg_sel = 0;
  int tag = 0;
  int sets = 1;
  long ready = 0;
};

struct Update {
  int local, word, nonzero, multi, best_bit, rescan, sets;
  bool operator==(const Update &o) const {
    return local == o.local && word == o.word && nonzero == o.nonzero && multi == o.multi &&
           best_bit == o.best_bit && rescan == o.rescan && sets == o.sets;
  }
};

struct Freg {
  int local, reg_sel, value;
};

struct Resp {
  int tag;
  uint64_t data;
};

struct Ecc {
  int row, pend_kind, en_kind;
};

struct Issued {
  long cycle;
  int local;
  int row;  // -1 when the operation holds no row
  bool rescan;
  bool read_reply;
};

// file placement
int file_bank(int file) {
  int bank = 0;
  if (kBankBits == 0) return 0;
  for (int chunk = 0; chunk < kFileBits; chunk += kBankBits)
    bank ^= (file >> chunk) & ((1 << kBankBits) - 1);
  return bank;
}

int file_of(int bank, int local) {
  int file = local << kBankBits;
  int fold = file_bank(file) ^ bank;
  return file | fold;
}

int lowest_bit(uint64_t value) {
  for (int b = 0; b < 64; b++)
    if ((value >> b) & 1) return b;
  return 0;
}

int popcount(uint64_t value) { return __builtin_popcountll(value); }

struct Counters {
  long forward[kPipeDepth + 1] = {};  // distance 1, 2, 3 and window
  long sram_reads = 0;
  long port_stalls = 0;
  long claim_stalls = 0;
  long claims_taken = 0;
  long claims_empty = 0;
  long kinds[KIND_COUNT] = {};
  long ecc_reports = 0;
  long scrub_writes = 0;
  long injections = 0;
  long rescans = 0;
  long gated_cycles = 0;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(int(seed % 0x7fffffff) + 1);
    context_->fatalOnError(false);
    dut_ = std::make_unique<Vbank_tb>(context_.get());
    clear_model();
  }

  ~Bench() {
    dut_->final();
#if VM_COVERAGE
    static int runs = 0;
    context_->coveragep()->write(("coverage_" + std::to_string(runs++) + ".dat").c_str());
#endif
  }

  Vbank_tb &dut() { return *dut_; }
  long cycle() const { return cycle_; }
  int errors() const { return errors_ + (context_->gotError() ? 1 : 0); }
  Counters &counters() { return counters_; }
  std::mt19937 &rng() { return rng_; }

  void error(const char *format, ...) __attribute__((format(printf, 2, 3))) {
    if (errors_ < 20) {
      va_list args;
      va_start(args, format);
      std::printf("  error at cycle %ld: ", cycle_);
      std::vprintf(format, args);
      std::printf("\n");
      va_end(args);
    }
    errors_++;
  }

  // model state
  void clear_model() {
    pend_.assign(kRows, 0);
    en_.assign(kRows, 0);
    pend_err_.assign(kRows, ECC_NONE);
    en_err_.assign(kRows, ECC_NONE);
    threshold_.assign(kFiles, 0);
    deliver_.assign(kFiles, 0);
    view_nonzero_.assign(kRows, 0);
    view_best_.assign(kRows, 0);
    view_threshold_.assign(kFiles, 0);
    view_deliver_.assign(kFiles, 0);
    claim_pending_.assign(kFiles, false);
    unknown_until_.assign(kFiles, 0);
    issued_.clear();
    queue_.clear();
    rescan_valid_ = false;
    expected_upd_.clear();
    expected_freg_.clear();
    expected_resp_.clear();
    expected_ecc_.clear();
    expected_write_.clear();
    inject_armed_ = false;
  }

  void reset(int cycles) {
    clear_model();
    dut_->i_rst_n = 0;
    for (int i = 0; i < cycles; i++) tick_raw();
    dut_->i_rst_n = 1;
  }

  bool wait_init(int limit) {
    for (int i = 0; i < limit; i++) {
      if (dut_->o_init_done) return true;
      step();
    }
    return dut_->o_init_done;
  }

  // traffic
  void push(Op op) {
    op.tag = next_tag_++ & 31;
    op.ready = cycle_ + 1;
    pushing_ = true;
    queue_.push_back(op);
  }

  void request_rescan(int local, int word) {
    rescan_valid_ = true;
    rescan_local_ = local;
    rescan_word_ = word;
  }

  bool rescan_waiting() const { return rescan_valid_; }
  size_t queued() const { return queue_.size(); }

  void arm_inject(int first, int second, bool two) {
    inject_armed_ = true;
    inject_first_ = first;
    inject_second_ = second;
    inject_two_ = two;
  }

  bool inject_armed() const { return inject_armed_; }

  void make_unknown(int local, int cycles) { unknown_until_[local] = cycle_ + cycles; }

  bool idle() const {
    return queue_.empty() && !rescan_valid_ && expected_upd_.empty() && expected_freg_.empty() &&
           expected_resp_.empty() && expected_write_.empty() && expected_ecc_.empty();
  }

  void drain(int limit = 200) {
    for (int i = 0; i < limit && !idle(); i++) step();
    if (!idle()) error("pipeline did not drain");
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  int idle_limit = 0;
  bool wake_override = false;
  long last_pop = -1;
  long last_rescan_issue = -1;

  uint64_t model_pend(int row) const { return pend_[row]; }
  uint64_t model_en(int row) const { return en_[row]; }
  bool forwarded(int row, long at) const { return forward_source(row, at) >= 0; }

  // one clock cycle with checks
  void step() {
    drive();
    dut_->i_clk = 0;
    dut_->eval();
    check_cycle();
    dut_->i_clk = 1;
    dut_->eval();
    context_->timeInc(1);
    cycle_++;
    pushing_ = false;
  }

 private:
  void tick_raw() {
    drive();
    dut_->i_clk = 0;
    dut_->eval();
    dut_->i_clk = 1;
    dut_->eval();
    context_->timeInc(1);
    cycle_++;
  }

  int row_of(int local, int word) const { return local * kWords + word; }

  // -1 for no copy, distance - 1 for a pipeline stage, 3 for the window
  int forward_source(int row, long at) const {
    for (auto it = issued_.rbegin(); it != issued_.rend(); ++it) {
      if (it->row < 0) continue;
      long distance = at - it->cycle;
      if (distance <= kPipeDepth) {
        if (it->row == row) return int(distance - 1);
        continue;
      }
      break;
    }
    std::vector<int> window;
    for (auto it = issued_.rbegin(); it != issued_.rend() && int(window.size()) < kWindowRows; ++it) {
      if (it->row < 0 || at - it->cycle <= kPipeDepth) continue;
      bool seen = false;
      for (int r : window)
        if (r == it->row) seen = true;
      if (!seen) window.push_back(it->row);
    }
    for (int r : window)
      if (r == row) return kPipeDepth;
    return -1;
  }

  void file_best(int local, int &best) const {
    best = 0;
    for (int w = 0; w < kWords && best == 0; w++) {
      uint64_t live = pend_[row_of(local, w)] & en_[row_of(local, w)];
      if (live) best = w * 64 + lowest_bit(live);
    }
  }

  bool deliverable(int local, int best) const {
    return best != 0 && deliver_[local] && (threshold_[local] == 0 || best < threshold_[local]);
  }

  void drive() {
    Vbank_tb &d = *dut_;
    bool head = !queue_.empty() && queue_.front().ready <= cycle_;
    d.i_head_valid = head;
    if (head) {
      const Op &op = queue_.front();
      d.i_head_kind = op.kind;
      d.i_head_local = op.local;
      d.i_head_word = op.word;
      d.i_head_data = op.data;
      d.i_head_reg_sel = op.reg_sel;
      d.i_head_tag = op.tag;
      d.i_head_sets = op.sets;
    }
    d.i_rescan_valid = rescan_valid_;
    d.i_rescan_local = rescan_local_;
    d.i_rescan_word = rescan_word_;
    for (int f = 0; f < kFiles; f++) {
      int best = 0;
      for (int w = 0; w < kWords && best == 0; w++)
        if (view_nonzero_[row_of(f, w)]) best = w * 64 + view_best_[row_of(f, w)];
      bool known = !claim_pending_[f] && cycle_ >= unknown_until_[f];
      if (known)
        d.i_best_known |= uint64_t(1) << f;
      else
        d.i_best_known &= ~(uint64_t(1) << f);
      d.i_best_id[f] = best;
      d.i_threshold[f] = view_threshold_[f];
      if (view_deliver_[f])
        d.i_deliver_en |= uint64_t(1) << f;
      else
        d.i_deliver_en &= ~(uint64_t(1) << f);
    }
    d.i_inject_valid = inject_armed_;
    d.i_inject_first_bit = inject_first_;
    d.i_inject_second_bit = inject_second_;
    d.i_inject_two_bits = inject_two_;
    d.i_idle_limit = idle_limit;
    d.i_wake = pushing_ || !queue_.empty() || rescan_valid_ || wake_override;
  }

  // expected effects of an operation at its issue cycle
  void execute_row(int local, int word, int kind, uint64_t mask, int sets, bool rescan, int tag) {
    int row = row_of(local, word);
    long t = cycle_;
    int source = forward_source(row, t);
    bool read = source < 0;
    if (read) {
      expected_read_now_ = true;
      counters_.sram_reads++;
    } else {
      counters_.forward[source]++;
    }
    int pend_kind = ECC_NONE, en_kind = ECC_NONE;
    if (read) {
      pend_kind = pend_err_[row];
      en_kind = en_err_[row];
      if (pend_kind == ECC_DOUBLE) pend_[row] = word == 0 ? ~uint64_t(1) : ~uint64_t(0);
      if (en_kind == ECC_DOUBLE) en_[row] = 0;
      if (pend_kind || en_kind) expected_ecc_[t + 3].push_back({row, pend_kind, en_kind});
    }
    uint64_t old_pend = pend_[row], old_en = en_[row];
    uint64_t new_pend = old_pend, new_en = old_en;
    switch (kind) {
      case SET: new_pend |= mask; break;
      case CLEAR: new_pend &= ~mask; break;
      case SET_EN: new_en |= mask; break;
      case CLEAR_EN: new_en &= ~mask; break;
      case WRITE_PEND: new_pend = mask; break;
      case WRITE_EN: new_en = mask; break;
      case TAKE_PEND: new_pend = 0; break;
      default: break;
    }
    if (word == 0) {
      new_pend &= ~uint64_t(1);
      new_en &= ~uint64_t(1);
    }
    pend_[row] = new_pend;
    en_[row] = new_en;
    if (kind == READ_PEND || kind == TAKE_PEND) expected_resp_[t + 2].push_back({tag, old_pend});
    if (kind == READ_EN) expected_resp_[t + 2].push_back({tag, old_en});
    bool changed = new_pend != old_pend || new_en != old_en;
    if (changed || pend_kind || en_kind) {
      expected_write_[t + 3] = row;
      if (!changed) counters_.scrub_writes++;
    }
    uint64_t live = new_pend & new_en;
    expected_upd_[t + 3].push_back({local, word, live != 0, popcount(live) > 1, lowest_bit(live), rescan,
                               kind == SET ? sets : 0});
    issued_.push_back({t, local, row, rescan, kind == READ_PEND || kind == READ_EN || kind == TAKE_PEND});
    while (issued_.size() > 64) issued_.pop_front();
  }

  void execute_head(const Op &op, bool claim_seen) {
    long t = cycle_;
    counters_.kinds[op.kind]++;
    bool query = op.kind == CLAIM || op.kind == TOP || op.kind == REG_READ;
    if (query) {
      for (const Issued &i : issued_) {
        if (t - i.cycle > kPipeDepth) continue;
        if (i.local == op.local && !i.rescan) error("%s of file %d issued with an operation of its file in flight",
                                                     kKindNames[op.kind], op.local);
        if (t - i.cycle == 1 && i.read_reply) error("%s issued beside a read reply", kKindNames[op.kind]);
      }
    }
    int best = 0;
    file_best(op.local, best);
    bool take = op.kind == CLAIM && deliverable(op.local, best);
    if (op.kind == CLAIM) (take ? counters_.claims_taken : counters_.claims_empty)++;
    if (claim_seen != take) error("claim_valid %d, expected %d", claim_seen, take);
    switch (op.kind) {
      case CLAIM:
      case TOP: {
        uint64_t result = 0;
        if (deliverable(op.local, best)) result = (uint64_t(file_of(BANK, op.local)) << 16) | uint64_t(best);
        expected_resp_[t + 1].push_back({op.tag, result});
        if (take) {
          execute_row(op.local, best / 64, CLEAR, uint64_t(1) << (best % 64), 0, false, op.tag);
        }
        break;
      }
      case REG_READ:
        expected_resp_[t + 1].push_back(
            {op.tag, op.reg_sel ? uint64_t(deliver_[op.local]) : uint64_t(threshold_[op.local])});
        break;
      case REG_WRITE: {
        int value = op.reg_sel ? int(op.data & 1) : int(op.data & 0x3ff);
        if (op.reg_sel)
          deliver_[op.local] = value;
        else
          threshold_[op.local] = value;
        expected_freg_[t + 3].push_back({op.local, op.reg_sel, value});
        issued_.push_back({t, op.local, -1, false, false});
        break;
      }
      default:
        execute_row(op.local, op.word, op.kind, op.data, op.sets, false, op.tag);
        break;
    }
  }

  void check_cycle() {
    Vbank_tb &d = *dut_;
    long t = cycle_;
    expected_read_now_ = false;
    if (!d.i_rst_n) return;

    // issue
    bool head_valid = d.i_head_valid;
    if (d.o_head_pop && !head_valid) error("pop without a head");
    if (d.o_rescan_ready && !rescan_valid_) error("rescan ready without a request");
    if ((d.o_head_pop || d.o_rescan_ready) && !d.o_init_done) error("issue before initialization");
    if (d.o_gated) counters_.gated_cycles++;
    if (d.o_gated && (d.o_head_pop || d.o_rescan_ready || d.o_sram_read || d.o_sram_write))
      error("activity while gated");
    if (d.o_claim_valid && !d.o_head_pop) error("claim_valid without a pop");
    auto write_it = expected_write_.find(t);
    bool write_now = write_it != expected_write_.end();
    if (head_valid && !d.o_head_pop && !rescan_valid_ && d.o_init_done && !d.o_gated) {
      const Op &op = queue_.front();
      int row = op.kind == CLAIM ? -1 : row_of(op.local, op.word);
      bool row_op = op.kind <= TAKE_PEND;
      if (write_now && row_op && !forwarded(row, t)) counters_.port_stalls++;
      bool query = op.kind == CLAIM || op.kind == TOP || op.kind == REG_READ;
      bool known = d.i_best_known >> op.local & 1;
      bool in_flight = false;
      for (const Issued &i : issued_)
        if (t - i.cycle <= kPipeDepth && i.local == op.local && !i.rescan) in_flight = true;
      if (query && known && in_flight) counters_.claim_stalls++;
    }
    if (d.o_rescan_ready) {
      counters_.rescans++;
      last_rescan_issue = t;
      rescan_valid_ = false;
      execute_row(rescan_local_, rescan_word_, RESCAN, 0, 0, true, 0);
    } else if (d.o_head_pop) {
      Op op = queue_.front();
      queue_.pop_front();
      last_pop = t;
      if (op.kind == CLAIM && d.o_claim_valid && int(d.o_claim_file) != op.local)
        error("claim names file %d, expected %d", int(d.o_claim_file), op.local);
      execute_head(op, d.o_claim_valid);
    }
    if (bool(d.o_sram_read) != expected_read_now_) error("sram read %d, expected %d", int(d.o_sram_read), expected_read_now_);

    // write stage
    if (bool(d.o_sram_write) != write_now) error("sram write %d, expected %d", int(d.o_sram_write), write_now);
    if (d.o_inject_taken && !write_now) error("injection taken without a write");
    if (write_now) {
      int row = write_it->second;
      pend_err_[row] = ECC_NONE;
      en_err_[row] = ECC_NONE;
      if (d.o_inject_taken) {
        if (!inject_armed_) error("injection taken while not armed");
        int pend_bits = 0, en_bits = 0;
        for (int b = 0; b < 144; b++) {
          bool flip = b == inject_first_ || (inject_two_ && b == inject_second_);
          if (!flip) continue;
          (b < 72 ? pend_bits : en_bits)++;
        }
        pend_err_[row] = pend_bits;
        en_err_[row] = en_bits;
        inject_armed_ = false;
        counters_.injections++;
      } else if (inject_armed_) {
        error("armed injection not taken by a write");
      }
      expected_write_.erase(write_it);
    }

    check_list(expected_upd_, t, d.o_upd_valid, "row update", [&](const Update &e) {
      Update got{int(d.o_upd_local), int(d.o_upd_word), int(d.o_upd_nonzero), int(d.o_upd_multi),
                 int(d.o_upd_best_bit), int(d.o_upd_rescan), int(d.o_upd_sets)};
      if (!(got == e))
        error("row update file %d word %d nz %d multi %d bit %d rescan %d sets %d, expected %d %d %d %d %d %d %d",
              got.local, got.word, got.nonzero, got.multi, got.best_bit, got.rescan, got.sets, e.local, e.word,
              e.nonzero, e.multi, e.best_bit, e.rescan, e.sets);
    });
    check_list(expected_freg_, t, d.o_freg_valid, "file register write", [&](const Freg &e) {
      if (int(d.o_freg_local) != e.local || int(d.o_freg_reg_sel) != e.reg_sel || int(d.o_freg_value) != e.value)
        error("file register write %d %d %d, expected %d %d %d", int(d.o_freg_local), int(d.o_freg_reg_sel),
              int(d.o_freg_value), e.local, e.reg_sel, e.value);
    });
    check_list(expected_resp_, t, d.o_resp_valid, "response", [&](const Resp &e) {
      if (int(d.o_resp_tag) != e.tag || uint64_t(d.o_resp_data) != e.data)
        error("response tag %d data %016" PRIx64 ", expected tag %d data %016" PRIx64, int(d.o_resp_tag),
              uint64_t(d.o_resp_data), e.tag, e.data);
    });
    check_list(expected_ecc_, t, d.o_ecc_valid, "memory error report", [&](const Ecc &e) {
      counters_.ecc_reports++;
      if (int(d.o_ecc_row) != e.row || int(d.o_ecc_pend_kind) != e.pend_kind || int(d.o_ecc_en_kind) != e.en_kind)
        error("memory error row %d kinds %d %d, expected row %d kinds %d %d", int(d.o_ecc_row),
              int(d.o_ecc_pend_kind), int(d.o_ecc_en_kind), e.row, e.pend_kind, e.en_kind);
    });

    // slices apply the write stage at the end of the cycle
    if (d.o_upd_valid) {
      int row = row_of(d.o_upd_local, d.o_upd_word);
      if (row < kRows) {
        view_nonzero_[row] = d.o_upd_nonzero;
        view_best_[row] = d.o_upd_best_bit;
      }
      if (int(d.o_upd_local) < kFiles) claim_pending_[d.o_upd_local] = false;
    }
    if (d.o_claim_valid) claim_pending_[d.o_claim_file] = true;
    if (d.o_freg_valid && int(d.o_freg_local) < kFiles) {
      if (d.o_freg_reg_sel)
        view_deliver_[d.o_freg_local] = d.o_freg_value & 1;
      else
        view_threshold_[d.o_freg_local] = d.o_freg_value;
    }
  }

  template <typename T, typename F>
  void check_list(std::map<long, std::vector<T>> &expected, long t, bool valid, const char *what, F compare) {
    auto it = expected.find(t);
    int count = it == expected.end() ? 0 : int(it->second.size());
    if (count > 1) error("%d %ss expected in one cycle", count, what);
    if (valid && count == 0) error("unexpected %s", what);
    if (!valid && count > 0) error("missing %s", what);
    if (valid && count > 0) compare(it->second.front());
    if (it != expected.end()) expected.erase(it);
    auto stale = expected.begin();
    if (stale != expected.end() && stale->first < t) {
      error("stale expected %s", what);
      expected.erase(stale);
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbank_tb> dut_;
  std::mt19937 rng_;
  long cycle_ = 0;
  int errors_ = 0;
  Counters counters_;

  std::vector<uint64_t> pend_, en_;
  std::vector<int> pend_err_, en_err_;
  std::vector<int> threshold_, deliver_;
  std::vector<int> view_nonzero_, view_best_, view_threshold_, view_deliver_;
  std::vector<bool> claim_pending_;
  std::vector<long> unknown_until_;
  std::deque<Issued> issued_;
  std::deque<Op> queue_;
  bool pushing_ = false;
  int next_tag_ = 0;
  bool rescan_valid_ = false;
  int rescan_local_ = 0, rescan_word_ = 0;
  bool inject_armed_ = false;
  int inject_first_ = 0, inject_second_ = 0;
  bool inject_two_ = false;
  bool expected_read_now_ = false;

  std::map<long, std::vector<Update>> expected_upd_;
  std::map<long, std::vector<Freg>> expected_freg_;
  std::map<long, std::vector<Resp>> expected_resp_;
  std::map<long, std::vector<Ecc>> expected_ecc_;
  std::map<long, int> expected_write_;
};

Op make(int kind, int local, int word, uint64_t data = 0, int reg_sel = 0, int sets = 1) {
  Op op;
  op.kind = kind;
  op.local = local % kFiles;
  op.word = word % kWords;
  op.data = data;
  op.reg_sel = reg_sel;
  op.sets = sets;
  return op;
}

bool start(Bench &bench) {
  bench.reset(2);
  if (!bench.wait_init(kRows + 40)) {
    bench.error("initialization did not end");
    return false;
  }
  return true;
}

void push_wait(Bench &bench, const Op &op, int gap) {
  bench.push(op);
  bench.run(gap);
}

void enable_all(Bench &bench, int local) {
  for (int w = 0; w < kWords; w++) bench.push(make(SET_EN, local, w, ~uint64_t(0))), bench.step();
  bench.push(make(REG_WRITE, local, 0, 1, 1));
  bench.drain();
}

// directed tests
bool test_init(Bench &bench) {
  bench.reset(3);
  bench.push(make(SET, 1, 0, 0x6));
  long start_cycle = bench.cycle();
  if (!bench.wait_init(kRows + 40)) return false;
  long cycles = bench.cycle() - start_cycle;
  if (cycles < kRows || cycles > kRows + 16) bench.error("initialization took %ld cycles", cycles);
  bench.push(make(READ_PEND, 1, 0));
  bench.drain();
  bench.reset(1);
  if (!bench.wait_init(kRows + 40)) return false;
  bench.push(make(READ_PEND, 1, 0));
  bench.drain();
  return true;
}

// Each round powers up from its own random flop state and takes one reset
// cycle, so nothing may reach the SRAM before that edge.
bool test_random_start(Bench &bench) {
  for (int round = 0; round < 32; round++) {
    Bench fresh(uint32_t(bench.rng()()));
    fresh.reset(1);
    if (!fresh.wait_init(kRows + 40)) fresh.error("initialization did not end");
    fresh.push(make(READ_PEND, round, round));
    fresh.drain();
    if (fresh.errors() != 0) bench.error("power-up state %d failed", round);
  }
  return true;
}

bool test_every_kind(Bench &bench) {
  if (!start(bench)) return false;
  for (int spacing : {12, 0}) {
    int f = spacing ? 2 : 3;
    std::vector<Op> ops = {
        make(REG_WRITE, f, 0, 1, 1),         make(REG_WRITE, f, 0, 0, 0),  make(SET_EN, f, 0, 0xF0),
        make(SET, f, 0, 0x31, 0, 3),         make(READ_PEND, f, 0),        make(READ_EN, f, 0),
        make(TOP, f, 0),                     make(CLAIM, f, 0),            make(CLAIM, f, 0),
        make(CLAIM, f, 0),                   make(WRITE_PEND, f, 1, 0xFF00), make(WRITE_EN, f, 1, 0x0F00),
        make(REG_READ, f, 0, 0, 0),          make(REG_READ, f, 0, 0, 1),   make(REG_WRITE, f, 0, 64 + 10, 0),
        make(CLAIM, f, 0),                   make(TOP, f, 0),              make(TAKE_PEND, f, 1),
        make(CLEAR, f, 0, 0xFFFF),           make(CLEAR_EN, f, 1, 0xFFFF), make(READ_EN, f, 1),
        make(READ_PEND, f, 1)};
    for (const Op &op : ops) push_wait(bench, op, spacing ? spacing : 1);
    bench.drain();
  }
  for (int k = 0; k < KIND_COUNT; k++)
    if (!bench.counters().kinds[k]) bench.error("kind %s not run", kKindNames[k]);
  if (!bench.counters().claims_taken || !bench.counters().claims_empty) bench.error("claims not covered");
  return true;
}

bool test_forwarding(Bench &bench) {
  if (!start(bench)) return false;
  enable_all(bench, 0);
  for (int distance = 1; distance <= 8; distance++) {
    bench.push(make(SET, 0, 0, uint64_t(1) << distance));
    bench.step();
    for (int other = 1; other < distance; other++) {
      bench.push(make(SET, 1 + other % (kFiles - 1), other / (kFiles - 1), 2));
      bench.step();
    }
    bench.push(make(SET, 0, 0, uint64_t(1) << (distance + 10)));
    bench.step();
    bench.push(make(READ_PEND, 0, 0));
    bench.step();
    bench.push(make(TAKE_PEND, 0, 0));
    bench.step();
    bench.push(make(READ_PEND, 0, 0));
    bench.drain();
  }
  for (int s = 0; s <= kPipeDepth; s++)
    if (!bench.counters().forward[s]) bench.error("no forwarding from source %d", s);
  return true;
}

bool test_window_eviction(Bench &bench) {
  if (!start(bench)) return false;
  int rows[5][2] = {{0, 0}, {1, 0}, {2, 0}, {3, 0}, {4, kWords - 1}};
  auto touch = [&](int r) {
    bench.push(make(READ_PEND, rows[r][0], rows[r][1]));
    bench.run(8);
  };
  long before = bench.counters().sram_reads;
  for (int r = 0; r < 5; r++) touch(r);
  touch(0);
  if (bench.counters().sram_reads - before != 6) bench.error("first pass read %ld rows, expected 6",
                                                          bench.counters().sram_reads - before);
  bench.drain();
  start(bench);
  before = bench.counters().sram_reads;
  for (int r : {0, 1, 2, 3, 0, 4, 0, 1}) touch(r);
  if (bench.counters().sram_reads - before != 6) bench.error("refresh pass read %ld rows, expected 6",
                                                          bench.counters().sram_reads - before);
  bench.drain();
  return true;
}

bool test_port_conflict(Bench &bench) {
  if (!start(bench)) return false;
  bench.push(make(SET, 0, 0, 0x10));
  long pushed = bench.cycle();
  bench.run(3);
  bench.push(make(SET, 1, 0, 0x20));
  bench.drain();
  if (bench.last_pop != pushed + 5) bench.error("read waited until %ld, expected %ld", bench.last_pop, pushed + 5);
  for (int i = 0; i < 200; i++) {
    if (bench.queued() < 4) bench.push(make(i % 3 ? SET : READ_PEND, i % kFiles, (i / kFiles) % kWords, 1ull << (i % 60 + 1)));
    bench.step();
  }
  bench.drain();
  if (!bench.counters().port_stalls) bench.error("no port conflict seen");
  return true;
}

bool test_claims(Bench &bench) {
  if (!start(bench)) return false;
  enable_all(bench, 1);
  enable_all(bench, 2);
  int word = kWords > 1 ? 1 : 0;
  bench.push(make(SET, 1, word, 1ull << 36));
  bench.drain();
  // a better identity right in front of the claim
  bench.push(make(SET, 1, word, 1ull << 6));
  bench.step();
  bench.push(make(CLAIM, 1, 0));
  bench.drain();
  // the best disabled right in front of the claim
  bench.push(make(SET, 1, 0, 0x0C));
  bench.drain();
  bench.push(make(CLEAR_EN, 1, 0, 0x04));
  bench.step();
  bench.push(make(CLAIM, 1, 0));
  bench.drain();
  // a threshold right in front of the claim
  bench.push(make(SET, 1, 0, 0xF0));
  bench.drain();
  bench.push(make(REG_WRITE, 1, 0, 5, 0));
  bench.step();
  bench.push(make(CLAIM, 1, 0));
  bench.step();
  bench.push(make(REG_WRITE, 1, 0, 0, 0));
  bench.step();
  for (int i = 0; i < 6; i++) bench.push(make(CLAIM, 1, 0)), bench.step();
  bench.drain();
  // back-to-back claims on two files with sets between
  for (int i = 0; i < 40; i++) {
    bench.push(make(i % 4 == 0 ? SET : CLAIM, 1 + i % 2, (i / 2) % kWords, 1ull << (i % 63 + 1)));
    bench.step();
  }
  bench.drain();
  if (!bench.counters().claim_stalls) bench.error("claim interlock never held a claim");
  if (!bench.counters().claims_taken || !bench.counters().claims_empty) bench.error("claims not covered");
  return true;
}

void evict(Bench &bench, int avoid_local) {
  for (int i = 0; i < kWindowRows + 1; i++) {
    bench.push(make(READ_EN, (avoid_local + 1 + i) % kFiles, 0));
    bench.run(2);
  }
  bench.drain();
}

bool test_ecc(Bench &bench) {
  if (!start(bench)) return false;
  struct Case {
    int first, second;
    bool two;
    int reports;
  };
  std::vector<Case> cases = {{5, 0, false, 1},   {66, 0, false, 1},  {3, 40, true, 1},  {80, 0, false, 1},
                             {90, 130, true, 1}, {10, 100, true, 1}, {140, 70, true, 1}, {150, 0, false, 0},
                             {0, 63, true, 1},   {72, 143, true, 1}};
  long expected_reports = 0;
  int local = 1;
  for (size_t i = 0; i < cases.size(); i++) {
    const Case &c = cases[i];
    bench.push(make(SET_EN, local, 0, 0xFF00));
    bench.drain();
    bench.push(make(WRITE_PEND, local, 0, (uint64_t(0x10) << i) | 0x6));
    bench.arm_inject(c.first, c.second, c.two);
    bench.drain();
    if (bench.counters().injections != long(i + 1)) bench.error("injection %zu not taken", i);
    evict(bench, local);
    bench.push(make(READ_PEND, local, 0));
    bench.drain();
    expected_reports += c.reports;
    evict(bench, local);
    bench.push(make(READ_EN, local, 0));
    bench.push(make(CLAIM, local, 0));
    bench.drain();
    local = (local + 1) % kFiles;
  }
  if (bench.counters().ecc_reports != expected_reports)
    bench.error("%ld memory error reports, expected %ld", bench.counters().ecc_reports, expected_reports);
  return true;
}

bool test_scrub(Bench &bench) {
  if (!start(bench)) return false;
  // read-only operations and a rescan repair the row with a scrub write
  struct Case {
    int kind, first, second;
    bool two;
  };
  std::vector<Case> cases = {{READ_PEND, 20, 0, false}, {READ_EN, 100, 0, false}, {RESCAN, 30, 0, false},
                             {READ_PEND, 20, 30, true}, {RESCAN, 80, 120, true}};
  int local = 2;
  for (const Case &c : cases) {
    bench.push(make(SET_EN, local, 0, 0xF0));
    bench.drain();
    bench.push(make(SET, local, 0, 0x30));
    bench.arm_inject(c.first, c.second, c.two);
    bench.drain();
    evict(bench, local);
    if (c.kind == RESCAN)
      bench.request_rescan(local, 0);
    else
      bench.push(make(c.kind, local, 0));
    bench.drain();
    evict(bench, local);
    bench.push(make(READ_PEND, local, 0));
    bench.push(make(READ_EN, local, 0));
    bench.drain();
    local = (local + 1) % kFiles;
  }
  if (bench.counters().scrub_writes < long(cases.size()))
    bench.error("%ld scrub writes, expected %zu", bench.counters().scrub_writes, cases.size());
  if (bench.counters().ecc_reports != long(cases.size()))
    bench.error("%ld reports, expected %zu", bench.counters().ecc_reports, cases.size());
  return true;
}

bool test_error_under_forwarding(Bench &bench) {
  if (!start(bench)) return false;
  enable_all(bench, 3);
  // the error stays hidden while the row is forwarded
  bench.push(make(SET, 3, 0, 0x100));
  bench.arm_inject(9, 0, false);
  bench.step();
  for (int i = 0; i < 12; i++) {
    bench.push(make(i % 2 ? READ_PEND : TOP, 3, 0));
    bench.run(1 + i % 5);
  }
  bench.drain();
  if (bench.counters().ecc_reports) bench.error("error reported for a forwarded row");
  evict(bench, 3);
  bench.push(make(SET, 3, 0, 0x200));
  bench.push(make(READ_PEND, 3, 0));
  bench.drain();
  if (bench.counters().ecc_reports != 1) bench.error("%ld reports, expected 1", bench.counters().ecc_reports);
  // a forwarded write overwrites the error before any read
  bench.push(make(SET, 3, 0, 0x400));
  bench.arm_inject(12, 0, false);
  bench.step();
  bench.push(make(CLAIM, 3, 0));
  bench.drain();
  evict(bench, 3);
  bench.push(make(READ_PEND, 3, 0));
  bench.drain();
  if (bench.counters().ecc_reports != 1) bench.error("%ld reports, expected 1", bench.counters().ecc_reports);
  return true;
}

bool test_power(Bench &bench) {
  if (!start(bench)) return false;
  const int limit = 8;
  bench.idle_limit = limit;
  bench.push(make(SET, 1, 0, 0x2));
  bench.drain();
  int waited = 0;
  while (!bench.dut().o_gated && waited < 100) bench.step(), waited++;
  if (!bench.dut().o_gated || waited > limit + 4) bench.error("gate closed after %d cycles", waited);
  bench.run(20);
  if (!bench.dut().o_gated) bench.error("gate opened with no work");
  // an operation restarts the bank within two cycles
  long pushed = bench.cycle();
  bench.push(make(READ_PEND, 1, 0));
  bench.drain();
  if (bench.last_pop < 0 || bench.last_pop - pushed > 2) bench.error("restart took %ld cycles", bench.last_pop - pushed);
  // a rescan opens the gate as well
  bench.run(limit + 6);
  if (!bench.dut().o_gated) bench.error("gate did not close again");
  long requested = bench.cycle();
  bench.request_rescan(1, 0);
  bench.drain();
  if (bench.last_rescan_issue - requested > 2) bench.error("rescan restart took %ld cycles",
                                                          bench.last_rescan_issue - requested);
  // wake alone opens the gate, which closes again
  bench.run(limit + 6);
  bench.wake_override = true;
  bench.run(3);
  if (bench.dut().o_gated) bench.error("wake did not open the gate");
  bench.wake_override = false;
  bench.run(limit + 6);
  if (!bench.dut().o_gated) bench.error("gate did not close after wake");
  // a zero limit never gates
  bench.push(make(SET, 1, 0, 0x4));
  bench.idle_limit = 0;
  bench.run(300);
  if (bench.dut().o_gated) bench.error("gated with a zero limit");
  // reset while gated
  bench.idle_limit = 4;
  bench.run(20);
  if (!bench.dut().o_gated) bench.error("gate did not close");
  bench.reset(1);
  if (!bench.wait_init(kRows + 40)) bench.error("no initialization after a reset while gated");
  bench.push(make(READ_PEND, 1, 0));
  bench.drain();
  return true;
}

void random_traffic(Bench &bench, int cycles, bool errors, bool gating) {
  std::mt19937 &rng = bench.rng();
  auto chance = [&](int percent) { return int(rng() % 100) < percent; };
  int hot[3] = {int(rng() % kFiles), int(rng() % kFiles), int(rng() % kFiles)};
  int quiet = 0;
  for (int c = 0; c < cycles; c++) {
    if (quiet > 0) {
      quiet--;
    } else if (gating && chance(1)) {
      quiet = 10 + rng() % 30;
    } else if (bench.queued() < 6 && chance(60)) {
      int local = chance(70) ? hot[rng() % 3] : int(rng() % kFiles);
      int word = chance(60) ? int(rng() % std::min(2, kWords)) : int(rng() % kWords);
      int pick = rng() % 100;
      Op op;
      uint64_t bit = uint64_t(1) << (rng() % 64);
      uint64_t wide = (uint64_t(rng()) << 32) | rng();
      if (pick < 28) op = make(SET, local, word, bit | (chance(20) ? uint64_t(1) << (rng() % 64) : 0), 0, 1 + rng() % 15);
      else if (pick < 32) op = make(CLEAR, local, word, bit);
      else if (pick < 42) op = make(SET_EN, local, word, chance(50) ? ~uint64_t(0) : wide);
      else if (pick < 45) op = make(CLEAR_EN, local, word, bit);
      else if (pick < 47) op = make(WRITE_PEND, local, word, wide & (uint64_t(rng()) << 32 | rng()));
      else if (pick < 49) op = make(WRITE_EN, local, word, wide | (uint64_t(rng()) << 32 | rng()));
      else if (pick < 54) op = make(READ_PEND, local, word);
      else if (pick < 58) op = make(READ_EN, local, word);
      else if (pick < 61) op = make(TAKE_PEND, local, word);
      else if (pick < 80) op = make(CLAIM, local, 0);
      else if (pick < 85) op = make(TOP, local, 0);
      else if (pick < 93) op = make(REG_WRITE, local, 0, chance(50) ? (chance(80) ? 1 : 0) : (chance(60) ? 0 : rng() % NUM_IDS), chance(50));
      else op = make(REG_READ, local, 0, 0, chance(50));
      bench.push(op);
    }
    if (!bench.rescan_waiting() && chance(3)) bench.request_rescan(rng() % kFiles, rng() % kWords);
    if (chance(2)) bench.make_unknown(rng() % kFiles, 1 + rng() % 6);
    if (errors && !bench.inject_armed() && chance(1)) {
      int first = rng() % 150;
      bench.arm_inject(first, chance(50) ? int(rng() % 150) : first, chance(50));
    }
    bench.step();
  }
  bench.drain(400);
}

bool test_reset_in_traffic(Bench &bench) {
  if (!start(bench)) return false;
  for (int round = 0; round < 3; round++) {
    random_traffic(bench, 300, true, false);
    for (int i = 0; i < 5; i++) bench.push(make(SET, i, i, 0x6)), bench.step();
    bench.reset(1 + round);
    if (!bench.wait_init(kRows + 40)) return false;
    bench.push(make(READ_PEND, 0, 0));
    bench.push(make(CLAIM, 1, 0));
    bench.drain();
  }
  return true;
}

bool test_random(Bench &bench, int cycles) {
  if (!start(bench)) return false;
  bench.idle_limit = 16;
  random_traffic(bench, cycles, true, true);
  Counters &c = bench.counters();
  std::printf(
      "  %ld reads, forwards %ld %ld %ld %ld, %ld port waits, %ld claim waits, %ld claims, %ld reports, "
      "%ld gated cycles\n",
      c.sram_reads, c.forward[0], c.forward[1], c.forward[2], c.forward[3], c.port_stalls, c.claim_stalls,
      c.claims_taken, c.ecc_reports, c.gated_cycles);
  if (!c.ecc_reports || !c.claims_taken || !c.rescans || !c.gated_cycles)
    bench.error("random run missed a feature");
  return true;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = argc > 1 ? uint32_t(std::strtoul(argv[1], nullptr, 0)) : 1;
  struct Test {
    std::string name;
    std::function<bool(Bench &)> body;
  };
  std::vector<Test> tests = {
      {"init", test_init},
      {"random_start", test_random_start},
      {"every_kind", test_every_kind},
      {"forwarding", test_forwarding},
      {"window_eviction", test_window_eviction},
      {"port_conflict", test_port_conflict},
      {"claims", test_claims},
      {"ecc", test_ecc},
      {"scrub", test_scrub},
      {"error_under_forwarding", test_error_under_forwarding},
      {"power", test_power},
      {"reset_in_traffic", test_reset_in_traffic},
      {"random_a", [](Bench &b) { return test_random(b, 20000); }},
      {"random_b", [](Bench &b) { return test_random(b, 20000); }},
      {"random_c", [](Bench &b) { return test_random(b, 20000); }},
  };
  int passed = 0, failed = 0;
  for (size_t i = 0; i < tests.size(); i++) {
    Bench bench(seed * 1000 + uint32_t(i));
    bool ran = tests[i].body(bench);
    bool ok = ran && bench.errors() == 0;
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", tests[i].name.c_str());
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
