#include "scoreboard.h"

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdarg>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <sstream>
#include <unordered_set>

namespace bc {

namespace {

constexpr uint64_t OPEN = UINT64_MAX;
constexpr uint64_t SETTLE_CYCLES = 64;
constexpr uint64_t LINE_BOUND = 16;
constexpr uint64_t LINE_LAG = 64;
constexpr uint64_t BANK_QUIET = 64;
constexpr uint64_t COUNT_LAG = 4;
constexpr uint64_t ERROR_LAG = 4;
constexpr uint64_t IRQ_LAG = 3;
constexpr uint64_t INIT_SLACK = 16;
constexpr uint64_t BANK_SLACK = 3;
constexpr uint64_t BANK_WAKE = 8;
constexpr uint64_t BANK_HISTORY = 1024;
constexpr size_t OPS_AHEAD = 14;
constexpr uint64_t RESCANS_PER_EMPTY = 2;
constexpr uint64_t BANK_STOP_MARGIN = 128;
constexpr unsigned DOORBELL_OUTSTANDING = 32;
constexpr unsigned REGISTER_OUTSTANDING = 8;
constexpr size_t MAX_CONFIGS = 4096;
constexpr size_t MAX_NODES = 1u << 16;
constexpr uint64_t QUEUED_WINDOW = 128;
constexpr uint64_t INJECT_TIMEOUT = 64;
constexpr uint64_t SWAP_LINE_SLACK = 2;
constexpr uint64_t BANK_RETENTION = 1024;
constexpr size_t COUNTED_SETS = MAX_SET_COUNT + 1;
constexpr size_t CHOICE_STATES = 32;
// a REMOTE_EN write whose setup phase began by a remote response may still be
// in its access phase, so the response is judged this many cycles later
constexpr uint64_t REMOTE_VERDICT_WAIT = 8;

enum class Chain : uint8_t { Doorbell, RegWrite, RegRead, Wired, Remote };

struct Op {
  uint64_t uid = 0;
  FileOp op;
  Chain chain = Chain::Doorbell;
  uint64_t seq = 0;
  uint64_t start = 0;
  uint64_t earliest = 0;
  uint64_t end = OPEN;
  uint64_t result = 0;
  std::vector<unsigned> injections;
  uint64_t choice = 0;
  // its states were merged with those of a twin while both were unsettled
  bool merged = false;
};

// picks holds, per open wired choice executed in this state, the target it
// landed as here or -1 for elsewhere, sorted by choice
struct Config {
  FileState state;
  std::vector<uint64_t> done;
  // double-bit injections whose repair this state has seen, sorted
  std::vector<uint64_t> repaired;
  std::vector<std::pair<uint64_t, int>> picks;
  bool deliverable = false;
};

struct ConfigKey {
  size_t operator()(const Config& config) const {
    size_t value = config.state.hash();
    for (uint64_t index : config.repaired)
      value = (value ^ (index * 0x9E3779B97F4A7C15ull)) * 0x100000001B3ull;
    for (uint64_t uid : config.done) value = (value ^ uid) * 0x100000001B3ull;
    for (const auto& pick : config.picks)
      value = (value ^ (pick.first * 31 + uint64_t(pick.second + 1))) * 0x100000001B3ull;
    return value;
  }
};

struct ConfigEqual {
  bool operator()(const Config& a, const Config& b) const {
    return a.repaired == b.repaired && a.done == b.done && a.picks == b.picks && a.state == b.state;
  }
};

// a set of the file as the moderation checks see it, or an operation that
// may close the window (a closer), whose rescan may still be running
struct SetMark {
  uint64_t uid = 0;
  uint64_t start = 0;
  unsigned identity = 0;
  bool closer = false;
};

struct FileTrack {
  std::vector<Config> configs;
  std::vector<Op> ops;
  uint64_t write_seq = 0;
  uint64_t doorbell_seq = 0;
  uint64_t last_maybe_on = 0;
  uint64_t last_maybe_off = 0;
  bool line = false;

  // Moderation. A window opens no earlier than the first cycle the file may
  // be deliverable after separated. Sets accepted before separated cannot
  // count in it, because the file was closed then and every earlier set and
  // closing operation had shown on the lines.
  uint64_t window_from = OPEN;
  uint64_t last_maybe_closed = 0;
  uint64_t last_surely_closed = 0;
  uint64_t last_maybe_plain = 0;
  uint64_t last_maybe_urgent = 0;
  uint64_t last_surely_plain = 0;
  uint64_t separated = 0;
  uint64_t sets_since = 0;
  std::deque<SetMark> unexecuted;
  std::deque<SetMark> recent_sets;
  uint64_t last_closer = 0;
  uint64_t last_closer_by = OPEN;
  std::vector<SetMark> steady_sets;
  uint64_t steady_from = OPEN;
  uint64_t opener_due = OPEN;
  uint64_t urgent_from = OPEN;
  uint64_t last_maybe_released = 0;
  bool late_reported = false;
  bool release_timed = false;
  uint64_t lines_unchecked_until = 0;
};

// end is the response or data handshake; an operation accepted behind earlier
// transactions of its port has surely left the port by then
struct BankStart {
  uint64_t start = 0;
  uint64_t uid = 0;
  unsigned file = 0;
  FileOp op;
  bool port_quiet = false;
  bool wired = false;
  uint64_t end = OPEN;
  // a wired message known to have reached the bank router by this cycle
  uint64_t offered = OPEN;
  // line_by() once it is final: 0 while not known, OPEN when there is none
  mutable uint64_t bound = 0;
};

// a wired message that lands as exactly one of its targets, or also as none
struct Choice {
  std::vector<std::pair<unsigned, unsigned>> targets;
  std::map<unsigned, uint64_t> ops;
  bool may_drop = false;
  int landed = -1;
  std::set<unsigned> excluded;
  std::set<unsigned> silent;
};

struct BoundCheck {
  unsigned file = 0;
  uint64_t uid = 0;
  uint64_t start = 0;
  bool doorbell = false;
  bool before = false;
  bool known = false;
  bool after = false;
  uint64_t seen = UINT64_MAX;
};

// counting window of one event that a counter or status bit records
struct Event {
  uint64_t first = 0;
  uint64_t last = OPEN;
  uint64_t lag = COUNT_LAG;
};

// Cumulative occurrences are bounded from the event windows and refined by
// every read, so a counter read racing its event is accepted either way.
struct Tally {
  const std::vector<Event>* events = nullptr;
  uint64_t clear_low = 0;
  uint64_t clear_high = 0;
  uint64_t* known = nullptr;

  uint64_t lower(uint64_t cycle) const {
    uint64_t count = 0;
    for (const Event& event : *events)
      if (event.last != OPEN && event.last + event.lag < cycle) ++count;
    return std::max(count, *known);
  }
  uint64_t upper(uint64_t cycle) const {
    uint64_t count = 0;
    for (const Event& event : *events)
      if (event.first <= cycle) ++count;
    return count;
  }
  uint64_t low(uint64_t cycle) const {
    const uint64_t occurred = lower(cycle);
    return occurred > clear_high ? occurred - clear_high : 0;
  }
  uint64_t high(uint64_t cycle) const {
    const uint64_t occurred = upper(cycle);
    return occurred > clear_low ? occurred - clear_low : 0;
  }
  void observe(uint64_t value) { *known = std::max(*known, value + clear_low); }
  void clear(uint64_t cycle) {
    clear_low = lower(cycle);
    clear_high = upper(cycle);
  }
};

struct InjectRecord {
  Injection injection;
  uint64_t arm_cycle = 0;
  bool landed = false;
  bool cancelled = false;
  bool resolved = false;
  uint64_t stop_cycle = OPEN;
  uint64_t first_write = OPEN;
  uint64_t first_write_uid = 0;
  // the cycle by which that write has surely executed, once it is final
  uint64_t first_write_by = OPEN;
  std::set<unsigned> rows;
  std::map<unsigned, uint32_t> words;
  size_t ue_event = SIZE_MAX;
};

struct WriteTxn {
  uint32_t id = 0;
  unsigned file = 0;
  unsigned device = 0;
  AddrPhase aw;
  uint64_t aw_cycle = 0;
  std::vector<WriteBeat> beats;
  bool complete = false;
  WriteDecode decode;
  std::vector<uint64_t> uids;
  size_t event = SIZE_MAX;
  size_t drop_event = SIZE_MAX;

  // remote port: the REMOTE_EN values its check may meet, and its response
  // while that is judged
  bool remote_check = false;
  bool check_waiting = false;
  bool may_open = false;
  bool may_close = false;
  uint64_t paired = OPEN;
  uint64_t remote_uid = 0;
  size_t refuse_event = SIZE_MAX;
  uint64_t b_cycle = OPEN;
  unsigned b_resp = 0;

  // rate limiting: the cycle both handshakes were done, whether its set may
  // be throttled, and its mark in THROTTLED and THROTTLE_COUNT
  uint64_t complete_cycle = OPEN;
  bool limited = false;
  uint64_t throttle_id = 0;
};

// a doorbell that may be throttled, with the limiters whose THROTTLED bit it
// may set; last is its response, OPEN while the throttle is not certain
struct ThrottleMark {
  uint64_t first = 0;
  uint64_t last = OPEN;
  uint32_t mask = 0;
  bool removed = false;
  size_t event = SIZE_MAX;
};

struct ReadTxn {
  uint32_t id = 0;
  AddrPhase ar;
  uint64_t cycle = 0;
  ReadDecode decode;
  unsigned beat = 0;
  std::vector<uint64_t> uids;
  size_t event = SIZE_MAX;
};

struct PortState {
  std::deque<WriteTxn> writes;
  std::deque<WriteBeat> early_beats;
  std::deque<ReadTxn> reads;
};

struct Ended {
  unsigned file;
  uint64_t uid;
};

bool same_resource_commutes(const FileOp& a, const FileOp& b) {
  auto resource = [](const FileOp& op, int& array, unsigned& word, int& kind) {
    switch (op.kind) {
      case OpKind::Set:
      case OpKind::ClearPend:
        array = 0;
        word = static_cast<unsigned>(op.data / 64);
        kind = op.kind == OpKind::Set ? 0 : 1;
        return;
      case OpKind::SetEn:
      case OpKind::ClearEn:
        array = 1;
        word = static_cast<unsigned>(op.data / 64);
        kind = op.kind == OpKind::SetEn ? 0 : 1;
        return;
      case OpKind::Restore:
        array = 0;
        word = op.word;
        kind = 0;
        return;
      case OpKind::WritePend:
        array = 0;
        word = op.word;
        kind = 2;
        return;
      case OpKind::WriteEn:
        array = 1;
        word = op.word;
        kind = 2;
        return;
      case OpKind::WriteThreshold:
        array = 2;
        word = 0;
        kind = 2;
        return;
      case OpKind::WriteDeliver:
        array = 3;
        word = 0;
        kind = 2;
        return;
      default:
        array = -1;
        word = 0;
        kind = 0;
        return;
    }
  };
  int array_a, kind_a, array_b, kind_b;
  unsigned word_a, word_b;
  resource(a, array_a, word_a, kind_a);
  resource(b, array_b, word_b, kind_b);
  if (array_a < 0 || array_b < 0) return true;
  if (array_a != array_b || word_a != word_b) return true;
  return kind_a == kind_b && kind_a != 2;
}

bool contains(const std::vector<uint64_t>& sorted, uint64_t uid) {
  return std::binary_search(sorted.begin(), sorted.end(), uid);
}

void insert_sorted(std::vector<uint64_t>& sorted, uint64_t uid) {
  sorted.insert(std::upper_bound(sorted.begin(), sorted.end(), uid), uid);
}

}  // namespace

struct Scoreboard::Impl {
  Geometry geometry;
  FILE* log = stderr;
  unsigned max_messages = 20;
  unsigned messages = 0;
  std::map<std::string, uint64_t> checks;
  std::map<std::string, uint64_t> failures;
  uint64_t total_checks = 0;
  uint64_t total_failures = 0;

  // reset and initialization
  bool reset_seen = false;
  bool in_reset = false;
  uint64_t release_cycle = 0;
  uint64_t handshakes_this_cycle = 0;
  uint64_t handshake_cycle = OPEN;
  uint64_t first_handshake = OPEN;
  uint64_t last_init_zero = 0;
  bool init_one_seen = false;

  // files and ordering
  std::vector<FileTrack> files;
  std::vector<Ended> ended;
  std::vector<BoundCheck> bound_checks;
  std::vector<std::deque<BankStart>> bank_starts;
  std::vector<std::deque<std::pair<uint64_t, uint64_t>>> bank_history;
  std::vector<uint64_t> bank_old_start;
  std::vector<uint64_t> bank_last_start;
  std::vector<uint64_t> bank_any_start;
  std::vector<unsigned> bank_open;
  std::vector<uint64_t> bank_popped;
  // bounds of operations that left the history while they may still be queued
  std::vector<std::multimap<uint64_t, uint64_t>> bank_lingering;
  mutable std::map<uint64_t, uint64_t> settled_memo;
  // last cycle in which a file of the bank may have been marked without an
  // operation, by a moderation release or write or by a swap
  std::vector<uint64_t> bank_marked;
  // an armed double-bit injection may have cleared enable words of the bank
  std::vector<bool> bank_enable_errors;
  std::map<uint64_t, Choice> choices;
  std::unordered_set<uint64_t> choice_ops;
  uint64_t current_cycle = 0;
  uint64_t next_uid = 1;
  uint64_t last_accept = 0;
  uint64_t last_op_start = 0;
  bool capacity_exceeded = false;

  PortState doorbell;
  PortState regport;
  PortState remote;
  // answered remote doorbells whose response waits to be judged
  std::deque<WriteTxn> remote_verdicts;
  std::vector<uint32_t> remote_en;
  uint64_t remote_en_cycle = OPEN;
  uint64_t apb_setup = 0;

  // configuration registers
  uint32_t err_ctrl = 0;
  uint64_t err_ctrl_cycle = 0;
  uint32_t inject = 0;
  bool inject_zero_seen = false;
  uint32_t bank_idle = cfg::BANK_IDLE_RESET;
  std::vector<std::pair<uint64_t, uint32_t>> bank_idle_history;
  uint64_t sram_reads_clear = OPEN;
  uint64_t sram_writes_clear = OPEN;
  std::vector<InjectRecord> injections;
  std::vector<Event> ce_events;
  std::vector<Event> ue_events;
  std::vector<Event> drop_events;
  std::vector<Event> db_err_events;
  std::vector<Event> reg_err_events;
  std::vector<Event> remote_drop_events;
  std::vector<Event> remote_err_events;
  Tally ce_count;
  Tally ue_count;
  Tally ce_status;
  Tally ue_status;
  Tally drop_count;
  Tally db_err_count;
  Tally reg_err_count;
  Tally remote_drop_count;
  Tally remote_err_count;
  uint64_t ce_known = 0;
  uint64_t ue_known = 0;
  uint64_t drop_known = 0;
  uint64_t db_err_known = 0;
  uint64_t reg_err_known = 0;
  uint64_t remote_drop_known = 0;
  uint64_t remote_err_known = 0;
  uint64_t err_status_cycle = 0;
  bool loc_known = false;
  uint32_t loc_value = 0;
  bool ue_irq_seen = false;

  // slot map, swap and moderation
  std::vector<unsigned> slot_file;
  std::vector<unsigned> file_slot;
  std::vector<unsigned> previous_slot_file;
  bool swap_pending = false;
  bool swap_open = false;
  uint64_t swap_cycle = 0;
  SwapRequest swap_request;
  uint32_t last_swap = 0;
  uint64_t last_busy_read = 0;
  std::vector<uint64_t> handshakes_in_swap;
  std::vector<ModerationSettings> settings;
  std::vector<ModerationSettings> previous_settings;
  std::vector<uint64_t> settings_cycle;
  uint32_t prescale = 0;
  uint32_t previous_prescale = 0;
  uint64_t prescale_cycle = 0;
  std::vector<std::pair<uint64_t, uint32_t>> prescale_history;
  CfgMonitor* monitor = nullptr;
  uint64_t remote_register_checks = 0;

  // rate limiters
  RateModel rate;
  bool qacceptn = true;
  uint64_t next_throttle_id = 1;
  std::array<std::map<uint64_t, ThrottleMark>, LIMIT_PORTS> throttle_marks;
  std::array<std::array<uint64_t, NUM_LIMITERS>, LIMIT_PORTS> throttled_clear{};
  std::array<std::vector<Event>, LIMIT_PORTS> throttle_events;
  std::array<Tally, LIMIT_PORTS> throttle_count;
  std::array<uint64_t, LIMIT_PORTS> throttle_known{};
  uint64_t limit_register_checks = 0;

  // power ports
  bool previous_qreqn = true;
  bool previous_bus_active = false;
  bool power_sampled = false;

  explicit Impl(const Geometry& g) : geometry(g) {
    ce_count.events = &ce_events;
    ue_count.events = &ue_events;
    ce_status.events = &ce_events;
    ue_status.events = &ue_events;
    drop_count.events = &drop_events;
    db_err_count.events = &db_err_events;
    reg_err_count.events = &reg_err_events;
    remote_drop_count.events = &remote_drop_events;
    remote_err_count.events = &remote_err_events;

    // a counter and its status bit count the same events
    ce_count.known = ce_status.known = &ce_known;
    ue_count.known = ue_status.known = &ue_known;
    drop_count.known = &drop_known;
    db_err_count.known = &db_err_known;
    reg_err_count.known = &reg_err_known;
    remote_drop_count.known = &remote_drop_known;
    remote_err_count.known = &remote_err_known;
    for (unsigned port = 0; port < LIMIT_PORTS; ++port) {
      throttle_count[port].events = &throttle_events[port];
      throttle_count[port].known = &throttle_known[port];
    }
    rate.report = [this](const char* category, bool ok, const std::string& message) {
      check(ok, category, "%s", message.c_str());
    };
    clear_state();
  }

  void clear_state() {
    files.assign(geometry.files(), FileTrack{});
    for (FileTrack& track : files) {
      Config config;
      track.configs.push_back(config);
    }
    ended.clear();
    bound_checks.clear();
    bank_starts.assign(geometry.num_banks, {});
    bank_history.assign(geometry.num_banks, {});
    bank_old_start.assign(geometry.num_banks, 0);
    bank_last_start.assign(geometry.num_banks, 0);
    bank_any_start.assign(geometry.num_banks, 0);
    bank_open.assign(geometry.num_banks, 0);
    bank_popped.assign(geometry.num_banks, 0);
    bank_lingering.assign(geometry.num_banks, {});
    bank_marked.assign(geometry.num_banks, 0);
    bank_enable_errors.assign(geometry.num_banks, false);
    settled_memo.clear();
    choices.clear();
    choice_ops.clear();
    doorbell = PortState{};
    regport = PortState{};
    remote = PortState{};
    remote_verdicts.clear();
    remote_en.assign(cfg::REMOTE_EN_REGS, 0);
    remote_en_cycle = OPEN;
    err_ctrl = 0;
    inject = 0;
    inject_zero_seen = false;
    bank_idle = cfg::BANK_IDLE_RESET;
    bank_idle_history.assign(1, {0, cfg::BANK_IDLE_RESET});
    sram_reads_clear = sram_writes_clear = OPEN;
    injections.clear();
    ce_events.clear();
    ue_events.clear();
    drop_events.clear();
    db_err_events.clear();
    reg_err_events.clear();
    remote_drop_events.clear();
    remote_err_events.clear();
    for (Tally* tally : {&ce_count, &ue_count, &ce_status, &ue_status, &drop_count,
                         &db_err_count, &reg_err_count, &remote_drop_count, &remote_err_count}) {
      tally->clear_low = tally->clear_high = *tally->known = 0;
    }
    loc_known = false;
    loc_value = 0;
    ue_irq_seen = false;
    first_handshake = OPEN;
    last_init_zero = 0;
    init_one_seen = false;
    slot_file.resize(geometry.files());
    file_slot.resize(geometry.files());
    for (unsigned index = 0; index < geometry.files(); ++index)
      slot_file[index] = file_slot[index] = index;
    previous_slot_file = slot_file;
    swap_pending = swap_open = false;
    swap_cycle = last_busy_read = 0;
    last_swap = 0;
    handshakes_in_swap.clear();
    settings.assign(geometry.files(), ModerationSettings{});
    previous_settings = settings;
    settings_cycle.assign(geometry.files(), 0);
    prescale = previous_prescale = 0;
    prescale_cycle = 0;
    prescale_history.assign(1, {0, 0});
    rate.reset();
    for (unsigned port = 0; port < LIMIT_PORTS; ++port) {
      throttle_marks[port].clear();
      throttled_clear[port].fill(0);
      throttle_events[port].clear();
      throttle_count[port].clear_low = throttle_count[port].clear_high = 0;
      throttle_known[port] = 0;
    }
    if (monitor != nullptr) monitor->reset();
  }

  unsigned map_slot(unsigned slot) const { return slot < slot_file.size() ? slot_file[slot] : slot; }

  bool line_of(const uint32_t* irq_words, unsigned file) const {
    const unsigned slot = file_slot[file];
    return (irq_words[slot / 32] >> (slot % 32)) & 1;
  }

  // reporting
  void pass(const char* category) {
    ++checks[category];
    ++total_checks;
  }

  void record_failure(const char* category, const char* format, va_list args) {
    ++checks[category];
    ++total_checks;
    ++failures[category];
    ++total_failures;
    if (messages >= max_messages || log == nullptr) return;
    ++messages;
    char text[1024];
    vsnprintf(text, sizeof text, format, args);
    fprintf(log, "scoreboard: %s: %s\n", category, text);
  }

  void fail(const char* category, const char* format, ...) {
    va_list args;
    va_start(args, format);
    record_failure(category, format, args);
    va_end(args);
  }

  void check(bool ok, const char* category, const char* format, ...) {
    if (ok) {
      pass(category);
      return;
    }
    va_list args;
    va_start(args, format);
    record_failure(category, format, args);
    va_end(args);
  }

  uint64_t earliest_ready() const {
    if (!reset_seen || in_reset) return 0;
    return release_cycle + geometry.rows_per_bank() - 2;
  }

  uint64_t init_end_bound() const { return release_cycle + geometry.rows_per_bank() + INIT_SLACK; }

  void handshake(uint64_t cycle, const char* what) {
    ++handshakes_this_cycle;
    handshake_cycle = cycle;
    last_accept = cycle;
    if (first_handshake == OPEN) first_handshake = cycle;
    if (!reset_seen) {
      fail("reset", "%s handshake at cycle %" PRIu64 " before any reset", what, cycle);
      return;
    }
    check(!in_reset && cycle >= earliest_ready(), "init",
          "%s handshake at cycle %" PRIu64
          " before initialization can end (reset released at %" PRIu64 ")",
          what, cycle, release_cycle);
    check(cycle > last_init_zero || last_init_zero == 0, "init",
          "%s handshake at cycle %" PRIu64 " although STATUS.INIT_DONE read 0 at cycle %" PRIu64,
          what,
          cycle, last_init_zero);
  }

  // operations
  Op* find_op(FileTrack& track, uint64_t uid) {
    for (Op& op : track.ops)
      if (op.uid == uid) return &op;
    return nullptr;
  }

  // earliest is the address handshake, which orders the operation after every
  // write answered before it
  uint64_t create_op(unsigned file, const FileOp& fop, Chain chain, uint64_t start,
                     uint64_t earliest, bool bounded = true) {
    FileTrack& track = files[file];
    Op op;
    op.uid = next_uid++;
    op.op = fop;
    op.chain = chain;
    op.start = start;
    op.earliest = earliest;
    if (chain == Chain::Doorbell || chain == Chain::Remote) op.seq = ++track.doorbell_seq;
    if (chain == Chain::RegWrite) op.seq = ++track.write_seq;
    const unsigned bank = geometry.bank_of(file);
    // The injection lands on the next write of the bank after the arming, so
    // an operation accepted once the first operation after the arming that
    // surely writes has executed cannot hold the flipped row.
    for (unsigned i = 0; i < injections.size(); ++i) {
      InjectRecord& record = injections[i];
      if (record.cancelled || record.injection.bank != bank || start < record.arm_cycle) continue;
      if (record.landed && start > record.stop_cycle) continue;
      if (record.first_write != OPEN && start > first_write_by(record)) continue;
      if (record.first_write == OPEN && surely_writes(file, fop)) {
        record.first_write = start;
        record.first_write_uid = op.uid;
      }
      op.injections.push_back(i);
    }

    // isolated operations get a line bound check
    bool agree = true;
    const bool before = track.configs.front().deliverable;
    for (const Config& config : track.configs) agree = agree && config.deliverable == before;
    bool port_quiet = regport.reads.empty();
    if (chain == Chain::Doorbell) port_quiet = doorbell.writes.size() <= 1;
    if (chain == Chain::Remote) port_quiet = remote.writes.size() <= 1;
    if (chain == Chain::RegWrite) port_quiet = port_quiet && regport.writes.size() <= 1;
    if (chain == Chain::RegRead) port_quiet = port_quiet && regport.writes.empty();
    if (bounded && agree && track.ops.empty() && port_quiet) {
      BoundCheck bound;
      bound.file = file;
      bound.uid = op.uid;
      bound.start = start;
      bound.doorbell = chain == Chain::Doorbell || chain == Chain::Remote;
      bound.before = before;
      bound_checks.push_back(bound);
    }

    note_mark(track, op.uid, start, fop);
    bank_starts[bank].push_back(
        BankStart{start, op.uid, file, fop, port_quiet, chain == Chain::Wired, OPEN});
    if (touches_sram(fop.kind)) bank_last_start[bank] = start;
    ++bank_open[bank];
    bank_any_start[bank] = start;
    last_op_start = start;
    track.ops.push_back(op);
    return op.uid;
  }

  // A beat of a write burst may execute once its own data has arrived, so one
  // write follows another only when its address came after that one was answered.
  static bool must_precede(const Op& first, const Op& second) {
    if (first.uid == second.uid) return false;
    if (first.end != OPEN && first.end < second.earliest) return true;
    if (first.chain != second.chain || first.seq >= second.seq) return false;
    if (second.chain == Chain::RegWrite) return true;
    return (second.chain == Chain::Doorbell || second.chain == Chain::Remote) &&
           first.op.data == second.op.data;
  }

  // file registers and TOP are answered without the SRAM
  static bool touches_sram(OpKind kind) {
    switch (kind) {
      case OpKind::Top:
      case OpKind::ReadThreshold:
      case OpKind::ReadDeliver:
      case OpKind::WriteThreshold:
      case OpKind::WriteDeliver:
      case OpKind::Complete:
        return false;
      default:
        return true;
    }
  }

  // A row is written only when the operation changes it, so the injection can
  // pass over an operation unless it changes the row whatever order is chosen.
  bool surely_writes(unsigned file, const FileOp& fop) const {
    if (!touches_sram(fop.kind)) return false;
    const FileTrack& track = files[file];
    if (!track.ops.empty() || track.configs.empty()) return false;
    for (const Config& config : track.configs) {
      FileState state = config.state;
      apply_op(state, file, fop, geometry);
      if (state.pending == config.state.pending && state.enable == config.state.enable)
        return false;
    }
    return true;
  }

  bool preds_done(const FileTrack& track, const Op& op, const std::vector<uint64_t>& done) const {
    for (const Op& other : track.ops) {
      if (op_is_read(other.op.kind) || contains(done, other.uid)) continue;
      if (must_precede(other, op)) return false;
    }
    return true;
  }

  // A set that the read's result shows it did not need, and that commutes with
  // every other open write, is left for after the read. This keeps a storm of
  // doorbells racing one claim from multiplying the allowed states.
  bool set_deferrable(const Op& set, const Op& read) const {
    if (set.op.kind != OpKind::Set) return false;
    for (const FileOp& variant : variants(set)) {
      const uint64_t identity = variant.data;
      switch (read.op.kind) {
        case OpKind::Claim:
        case OpKind::Top:
          if (identity == BC_CLAIM_ID(read.result)) return false;
          break;
        case OpKind::ReadPend:
        case OpKind::Take:
          if (identity / 64 == read.op.word && ((read.result >> (identity % 64)) & 1)) return false;
          break;
        default:
          break;
      }
    }
    return true;
  }

  // the sets that an operation may make in its own file
  std::vector<FileOp> variants(const Op& op) const {
    if (op.choice == 0) return {op.op};
    std::vector<FileOp> list;
    auto found = choices.find(op.choice);
    if (found == choices.end()) return {op.op};
    const unsigned file = file_of_op(op);
    for (const auto& target : found->second.targets)
      if (target.first == file)
        list.push_back(FileOp{OpKind::Set, target.second / 64, target.second});
    if (list.empty()) list.push_back(op.op);
    return list;
  }

  unsigned file_of_op(const Op& op) const {
    const Choice& choice = choices.at(op.choice);
    for (const auto& entry : choice.ops)
      if (entry.second == op.uid) return entry.first;
    return 0;
  }

  bool ops_commute(const Op& a, const Op& b) const {
    if (a.choice == 0 && b.choice == 0) return same_resource_commutes(a.op, b.op);
    for (const FileOp& first : variants(a))
      for (const FileOp& second : variants(b))
        if (!same_resource_commutes(first, second)) return false;
    return true;
  }

  std::vector<bool> deferred_sets(const std::vector<const Op*>& writes, const Op& read) const {
    std::vector<bool> deferred(writes.size(), false);
    for (size_t i = 0; i < writes.size(); ++i) {
      const Op& write = *writes[i];
      if (write.end != OPEN && write.end < read.start) continue;
      if (!set_deferrable(write, read)) continue;
      bool commutes = true;
      for (const Op* other : writes)
        if (other != &write && !ops_commute(write, *other)) commutes = false;
      deferred[i] = commutes;
    }
    return deferred;
  }

  void mark_state(FileTrack& track, bool deliverable, uint64_t cycle) {
    if (deliverable)
      track.last_maybe_on = cycle;
    else
      track.last_maybe_off = cycle;
  }

  // a state that some order passes through, for the moderation checks too
  void mark_node(unsigned file, FileTrack& track, const FileState& state, uint64_t cycle) {
    const unsigned identity = deliverable_identity(state, geometry);
    mark_state(track, identity != 0, cycle);
    if (identity == 0) track.last_maybe_closed = cycle;
    if (identity == 0 || identity >= settings[file].urgency)
      track.last_maybe_plain = cycle;
    else
      track.last_maybe_urgent = cycle;
  }

  void note_mark(FileTrack& track, uint64_t uid, uint64_t start, const FileOp& fop) {
    const bool set = fop.kind == OpKind::Set || fop.kind == OpKind::Restore;
    if (!set) {
      if (can_end_window(fop.kind)) track.unexecuted.push_back(SetMark{uid, start, 0, true});
      if (can_end_window(fop.kind) || fop.kind == OpKind::SetEn) {
        track.last_closer = uid;
        track.last_closer_by = OPEN;
      }
      return;
    }
    const SetMark mark{uid, start, fop.kind == OpKind::Set ? unsigned(fop.data) : 0u};
    ++track.sets_since;
    track.unexecuted.push_back(mark);
    if (fop.kind == OpKind::Set) {
      track.recent_sets.push_back(mark);
      if (track.recent_sets.size() > 4 * COUNTED_SETS) track.recent_sets.pop_front();
    }
    if (track.steady_from != OPEN && start > track.steady_from &&
        track.steady_sets.size() < COUNTED_SETS)
      track.steady_sets.push_back(mark);
  }

  const BankStart* bank_entry(unsigned bank, uint64_t uid) const {
    const auto& starts = bank_starts[bank];
    for (auto it = starts.rbegin(); it != starts.rend(); ++it)
      if (it->uid == uid) return &*it;
    return nullptr;
  }

  void wired_offered(unsigned file, uint64_t uid, uint64_t cycle) {
    if (file >= files.size()) return;
    BankStart* entry = const_cast<BankStart*>(bank_entry(geometry.bank_of(file), uid));
    if (entry != nullptr && entry->wired && entry->offered == OPEN) entry->offered = cycle;
  }

  void note_end(unsigned file, uint64_t uid, uint64_t cycle) {
    BankStart* entry = const_cast<BankStart*>(bank_entry(geometry.bank_of(file), uid));
    if (entry != nullptr && entry->end == OPEN) entry->end = cycle;
  }

  uint64_t op_end(unsigned bank, uint64_t uid) const {
    const BankStart* entry = bank_entry(bank, uid);
    return entry == nullptr ? OPEN : entry->end;
  }

  // the cycle by which an operation of the bank has surely executed, OPEN
  // while that is not known
  uint64_t executed_bound(unsigned bank, const BankStart& entry) const {
    if (op_is_read(entry.op.kind) && entry.end != OPEN) return entry.end;
    std::map<uint64_t, uint64_t> memo;
    uint64_t by = line_by(bank, entry.uid, memo);
    if (entry.wired) {
      bool final = false;
      by = std::min(by, settled_by(bank, entry, memo, final));
    }
    return by;
  }

  uint64_t first_write_by(InjectRecord& record) const {
    if (record.first_write_by != OPEN) return record.first_write_by;
    const unsigned bank = record.injection.bank;
    const BankStart* entry = bank_entry(bank, record.first_write_uid);
    if (entry == nullptr) return OPEN;
    const uint64_t by = executed_bound(bank, *entry);
    if (entry->bound != 0) record.first_write_by = by;
    return by;
  }

  // The cycle by which an operation has executed and changed its file's
  // level: 16 cycles after it left its port, and later by the queue wait that
  // the operations of its bank may cause that entered the queue before it
  // and have not finished by then. Any operation accepted up to the cycle it
  // left its port may have entered first. The line change itself may wait
  // behind up to FILES_PER_BANK - 1 other files, which release_due() adds.
  // A wired message is bounded from the cycle by which it reached the bank
  // router, and is OPEN while that is not known.
  uint64_t line_by(unsigned bank, uint64_t uid, std::map<uint64_t, uint64_t>& memo) const {
    auto known = memo.find(uid);
    if (known != memo.end()) return known->second;
    const BankStart* entry = bank_entry(bank, uid);
    if (entry != nullptr && entry->bound != 0) return entry->bound;
    memo[uid] = OPEN;
    if (entry == nullptr || (entry->wired && entry->offered == OPEN)) return OPEN;
    bool final = false;
    uint64_t anchor = entry->port_quiet ? entry->start : entry->end;
    if (entry->wired) anchor = entry->offered;
    const uint64_t result = executed_by(bank, *entry, anchor, memo, final);
    memo[uid] = result;
    if (final) entry->bound = result;
    return result;
  }

  // A wired message is taken as queued once it has settled, and counts as
  // unfinished for the operations behind it until then.
  uint64_t settled_by(unsigned bank, const BankStart& entry, std::map<uint64_t, uint64_t>& memo,
                      bool& final) const {
    auto known = settled_memo.find(entry.uid);
    if (known != settled_memo.end()) {
      final = true;
      return known->second;
    }
    final = false;
    if (entry.end == OPEN) return OPEN;
    const uint64_t result = executed_by(bank, entry, entry.end, memo, final);
    if (final) settled_memo[entry.uid] = result;
    return result;
  }

  // The most queue wait that an operation ahead can cause: 2 cycles, 5 more
  // for a read held behind another operation of its file, and 2 + 5 for each
  // rescan of a read that waits for it. An operation that can empty a word
  // accounts for two rescans, its own and one more from a rescan that finds
  // its word already emptied. A double-bit error in an enable word can add a
  // rescan for every word, so a bank that may hold one keeps the whole chain.
  uint64_t wait_cost(unsigned bank, const FileOp& op) const {
    uint64_t cost = 2;
    if (op_is_read(op.kind)) cost += 5;
    switch (op.kind) {
      case OpKind::ClearPend:
      case OpKind::ClearEn:
      case OpKind::WritePend:
      case OpKind::WriteEn:
      case OpKind::Take:
      case OpKind::Claim: {
        const uint64_t words = geometry.words();
        const uint64_t rescans =
            bank_enable_errors[bank] ? words : std::min<uint64_t>(RESCANS_PER_EMPTY, words);
        cost += rescans * (2 + 5);
        break;
      }
      default:
        break;
    }
    return cost;
  }

  // Any operation of the bank that may not have finished when this one was
  // accepted may be ahead of it, but at most OPS_AHEAD of them are, so only
  // the costliest OPS_AHEAD count. A read answered by then has executed.
  uint64_t executed_by(unsigned bank, const BankStart& entry, uint64_t anchor,
                       std::map<uint64_t, uint64_t>& memo, bool& final) const {
    final = anchor != OPEN && anchor < current_cycle;
    if (anchor == OPEN) return OPEN;
    std::vector<uint64_t> costs;
    for (const auto& each : bank_lingering[bank])
      if (each.first > entry.start) costs.push_back(each.second);
    for (const BankStart& other : bank_starts[bank]) {
      if (other.uid == entry.uid || other.start > anchor) continue;
      if (op_is_read(other.op.kind) && other.end <= entry.start) continue;
      if (other.start >= entry.start) {
        costs.push_back(wait_cost(bank, other.op));
        continue;
      }
      bool other_final = true;
      const uint64_t by = other.wired ? settled_by(bank, other, memo, other_final)
                                      : line_by(bank, other.uid, memo);
      if (!other.wired) other_final = other.bound != 0 || by == OPEN;
      if (by == OPEN || by > entry.start) {
        costs.push_back(wait_cost(bank, other.op));
        continue;
      }
      final = final && other_final;
    }
    return anchor + LINE_BOUND + queue_wait(costs);
  }

  static uint64_t queue_wait(std::vector<uint64_t>& costs) {
    const size_t counted = std::min(costs.size(), OPS_AHEAD);
    std::partial_sort(costs.begin(), costs.begin() + counted, costs.end(),
                      std::greater<uint64_t>());
    uint64_t wait = 0;
    for (size_t n = 0; n < counted; ++n) wait += costs[n];
    return wait;
  }

  // the latest line_by of the operations of a file accepted in (after, until],
  // 0 for none
  uint64_t latest_line_by(unsigned file, uint64_t after, uint64_t until,
                          std::map<uint64_t, uint64_t>& memo) const {
    const unsigned bank = geometry.bank_of(file);
    if (after + 1 < bank_popped[bank]) return OPEN;
    uint64_t latest = 0;
    for (const BankStart& entry : bank_starts[bank]) {
      if (entry.file != file || entry.start <= after || entry.start > until) continue;
      const uint64_t each = line_by(bank, entry.uid, memo);
      if (each == OPEN) return OPEN;
      latest = std::max(latest, each);
    }
    return latest;
  }

  // wired choices
  void dedupe(FileTrack& track) {
    std::unordered_set<Config, ConfigKey, ConfigEqual> unique;
    std::vector<Config> kept;
    for (Config& config : track.configs)
      if (unique.insert(config).second) kept.push_back(std::move(config));
    track.configs = std::move(kept);
  }

  // whether the states that took the choice one way differ from the others
  bool informative(const FileTrack& track, uint64_t id) const {
    std::map<int, std::unordered_set<Config, ConfigKey, ConfigEqual>> groups;
    for (const Config& config : track.configs) {
      Config copy = config;
      erase_pick(copy, id);
      groups[find_pick(config, id)->second].insert(std::move(copy));
    }
    const auto& first = groups.begin()->second;
    for (const auto& group : groups) {
      if (group.second.size() != first.size()) return true;
      for (const Config& config : group.second)
        if (!first.count(config)) return true;
    }
    return false;
  }

  // keeps the states of a file whose pick of a choice is allowed
  void prune_picks(unsigned file, uint64_t id, bool landed_allowed, bool elsewhere_allowed,
                   const char* what, uint64_t cycle) {
    FileTrack& track = files[file];
    std::vector<Config> kept;
    for (const Config& config : track.configs) {
      const auto* pick = find_pick(config, id);
      const bool ok = pick == nullptr || (pick->second >= 0 ? landed_allowed : elsewhere_allowed);
      if (ok) kept.push_back(config);
    }
    if (kept.empty()) {
      const Choice& choice = choices.at(id);
      fail("wired", "file %u: a wired message to identity %u %s (cycle %" PRIu64 ")", file,
           choice.targets.front().second, what, cycle);
      for (Config& config : track.configs) erase_pick(config, id);
      dedupe(track);
      return;
    }
    if (kept.size() == track.configs.size()) return;
    track.configs = std::move(kept);
    settle_choices(file, cycle);
  }

  void land_choice(uint64_t id, Choice& choice, int index, unsigned file, uint64_t cycle) {
    if (choice.landed >= 0 && choice.landed != index) {
      fail("wired", "a wired message landed as two entries, identity %u in file %u and %u in "
           "file %u (cycle %" PRIu64 ")",
           choice.targets[choice.landed].second, choice.targets[choice.landed].first,
           choice.targets[index].second, file, cycle);
      return;
    }
    choice.landed = index;
    pass("wired choice");
    for (const auto& entry : choice.ops)
      if (entry.first != file)
        prune_picks(entry.first, id, false, true, "landed in two files", cycle);
  }

  void exclude_choice(uint64_t id, Choice& choice, unsigned file, uint64_t cycle) {
    choice.excluded.insert(file);
    if (choice.may_drop || choice.landed >= 0) return;
    std::vector<unsigned> remaining;
    for (const auto& entry : choice.ops)
      if (!choice.excluded.count(entry.first)) remaining.push_back(entry.first);
    if (remaining.empty()) {
      fail("wired",
           "a wired message to identity %u landed as none of its %zu entries (cycle %" PRIu64 ")",
           choice.targets.front().second, choice.targets.size(), cycle);
      return;
    }
    if (remaining.size() == 1 && !choice.silent.count(remaining.front()))
      prune_picks(remaining.front(), id, true, false, "was lost", cycle);
  }

  // Resolves the wired choices on which every allowed state of a file agrees,
  // and passes the result to the other files of each choice.
  void settle_choices(unsigned file, uint64_t cycle) {
    FileTrack& track = files[file];
    if (track.configs.empty()) return;
    std::set<uint64_t> ids;
    for (const Config& config : track.configs)
      for (const auto& pick : config.picks) ids.insert(pick.first);
    for (uint64_t id : ids) {
      auto found = choices.find(id);
      bool all = true;
      bool same = true;
      int value = 0;
      for (size_t i = 0; i < track.configs.size() && all; ++i) {
        const auto* pick = find_pick(track.configs[i], id);
        if (pick == nullptr) {
          all = false;
        } else if (i == 0) {
          value = pick->second;
        } else if (pick->second != value) {
          same = false;
        }
      }
      if (!all || track.configs.empty()) continue;
      if (!same && found != choices.end() && informative(track, id)) continue;
      for (Config& config : track.configs) erase_pick(config, id);
      dedupe(track);
      if (found == choices.end()) continue;
      if (!same)
        found->second.silent.insert(file);
      else if (value >= 0)
        land_choice(id, found->second, value, file, cycle);
      else
        exclude_choice(id, found->second, file, cycle);
    }
  }

  uint64_t make_choice(unsigned file, uint64_t uid) {
    FileTrack& track = files[file];
    Op* op = find_op(track, uid);
    if (op == nullptr) return 0;
    if (op->choice != 0) return op->choice;
    Choice choice;
    choice.targets.push_back({file, static_cast<unsigned>(op->op.data)});
    choice.ops[file] = uid;
    choices[uid] = choice;
    choice_ops.insert(uid);
    op->choice = uid;
    for (Config& config : track.configs)
      if (contains(config.done, uid)) set_pick(config, uid, 0);
    return uid;
  }

  uint64_t wired_target(unsigned file, uint64_t uid, unsigned other_file, unsigned identity,
                        uint64_t cycle) {
    if (file >= files.size() || other_file >= files.size() || identity == 0 ||
        identity >= geometry.num_ids)
      return 0;
    const uint64_t id = make_choice(file, uid);
    if (id == 0) return 0;
    Choice& choice = choices[id];
    const std::pair<unsigned, unsigned> target{other_file, identity};
    if (std::find(choice.targets.begin(), choice.targets.end(), target) != choice.targets.end())
      return 0;
    choice.targets.push_back(target);
    uint64_t created = 0;
    if (!choice.ops.count(other_file)) {
      last_accept = std::max(last_accept, cycle);
      created = create_op(other_file, FileOp{OpKind::Set, identity / 64, identity}, Chain::Wired,
                          cycle, cycle, false);
      find_op(files[other_file], created)->choice = id;
      choice.ops[other_file] = created;
      choice_ops.insert(created);
    }
    settle_choices(file, cycle);
    return created;
  }

  uint64_t wired_maybe(uint64_t cycle, unsigned file, unsigned identity) {
    const uint64_t uid = wired_set(cycle, file, identity);
    if (uid != 0) wired_droppable(file, uid, cycle);
    return uid;
  }

  void wired_droppable(unsigned file, uint64_t uid, uint64_t cycle) {
    if (file >= files.size()) return;
    const uint64_t id = make_choice(file, uid);
    if (id == 0) return;
    choices[id].may_drop = true;
    settle_choices(file, cycle);
  }

  struct Node {
    Config config;
    uint64_t last = 0;
  };

  struct NodeKey {
    size_t operator()(const Node& node) const { return ConfigKey{}(node.config) ^ node.last; }
  };
  struct NodeEqual {
    bool operator()(const Node& a, const Node& b) const {
      return a.last == b.last && ConfigEqual{}(a.config, b.config);
    }
  };

  // apply one operation in a search node, with the repair alternatives of any
  // double-bit injection that can have landed in this file
  void apply_in_node(unsigned file, const Op& op, const Node& node, uint64_t* result,
                     std::vector<Node>& out) {
    Node next = node;
    const FileState before = node.config.state;
    const uint64_t value = apply_op(next.config.state, file, op.op, geometry);
    if (result != nullptr) *result = value;
    next.last = op.uid;
    if (!op_is_read(op.op.kind)) insert_sorted(next.config.done, op.uid);
    for (unsigned index : op.injections) {
      InjectRecord& record = injections[index];
      for (unsigned word = 0; word < geometry.words(); ++word) {
        if (!op_touches_word(op.op, word, before, geometry)) continue;
        record.rows.insert(geometry.row_of(file, word));
        record.words[file] |= 1u << word;
      }
    }
    out.push_back(next);
    add_repairs(file, next, out);

    // A claim that finds a double-bit error in the word of its identity returns
    // the identity it selected before the read and clears it in the repaired word.
    const unsigned claimed = static_cast<unsigned>(BC_CLAIM_ID(value));
    if (op.op.kind != OpKind::Claim || claimed == 0) return;
    const unsigned word = claimed / 64;
    for (unsigned index = 0; index < injections.size(); ++index) {
      const InjectRecord& record = injections[index];
      if (!record.injection.pend_double() || record.cancelled || record.resolved) continue;
      if (contains(node.config.repaired, index)) continue;
      auto found = record.words.find(file);
      const bool candidate = found != record.words.end() && (found->second >> word) & 1;
      if (!candidate) continue;
      Node inside = next;
      inside.config.state.pending[word] = repaired_pending(word) & ~(uint64_t{1} << (claimed % 64));
      insert_sorted(inside.config.repaired, index);
      out.push_back(inside);
    }
  }

  // a wired choice lands here as one of its targets in this file, or elsewhere
  void apply_write(unsigned file, const Op& op, const Node& node, std::vector<Node>& out) {
    auto found = op.choice == 0 ? choices.end() : choices.find(op.choice);
    if (found == choices.end()) {
      apply_in_node(file, op, node, nullptr, out);
      return;
    }
    const Choice& choice = found->second;
    for (size_t index = 0; index < choice.targets.size(); ++index) {
      if (choice.targets[index].first != file) continue;
      if (choice.landed >= 0 && choice.landed != int(index)) continue;
      Op landed = op;
      const unsigned identity = choice.targets[index].second;
      landed.op = FileOp{OpKind::Set, identity / 64, identity};
      std::vector<Node> made;
      apply_in_node(file, landed, node, nullptr, made);
      for (Node& each : made) {
        set_pick(each.config, op.choice, int(index));
        out.push_back(std::move(each));
      }
    }
    if (may_go_elsewhere(choice, file)) {
      Node skipped = node;
      skipped.last = op.uid;
      insert_sorted(skipped.config.done, op.uid);
      set_pick(skipped.config, op.choice, -1);
      out.push_back(std::move(skipped));
    }
  }

  static void set_pick(Config& config, uint64_t id, int value) {
    auto it = std::lower_bound(config.picks.begin(), config.picks.end(),
                               std::pair<uint64_t, int>{id, INT32_MIN});
    if (it != config.picks.end() && it->first == id)
      it->second = value;
    else
      config.picks.insert(it, {id, value});
  }

  static const std::pair<uint64_t, int>* find_pick(const Config& config, uint64_t id) {
    auto it = std::lower_bound(config.picks.begin(), config.picks.end(),
                               std::pair<uint64_t, int>{id, INT32_MIN});
    return it != config.picks.end() && it->first == id ? &*it : nullptr;
  }

  static void erase_pick(Config& config, uint64_t id) {
    config.picks.erase(std::remove_if(config.picks.begin(), config.picks.end(),
                                      [id](const std::pair<uint64_t, int>& pick) {
                                        return pick.first == id;
                                      }),
                       config.picks.end());
  }

  bool may_go_elsewhere(const Choice& choice, unsigned file) const {
    if (choice.landed >= 0) return choice.targets[choice.landed].first != file;
    if (choice.may_drop) return true;
    for (const auto& target : choice.targets)
      if (target.first != file && !choice.excluded.count(target.first)) return true;
    return false;
  }

  void add_repairs(unsigned file, const Node& node, std::vector<Node>& out) {
    for (unsigned index = 0; index < injections.size(); ++index) {
      const InjectRecord& record = injections[index];
      const bool pend = record.injection.pend_double();
      const bool en = record.injection.en_double();
      if ((!pend && !en) || record.cancelled || record.resolved) continue;
      if (contains(node.config.repaired, index)) continue;
      uint32_t mask = 0;
      auto found = record.words.find(file);
      if (found != record.words.end()) mask |= found->second;
      for (unsigned word = 0; word < geometry.words(); ++word) {
        if (!(mask & (1u << word))) continue;
        Node repaired = node;
        if (pend) repaired.config.state.pending[word] = repaired_pending(word);
        if (en) repaired.config.state.enable[word] = REPAIRED_ENABLE;
        insert_sorted(repaired.config.repaired, index);
        out.push_back(repaired);
      }
    }
  }

  // Search the orders of the open writes. With a read target, every node at
  // which the read may execute yields a result; without one, the nodes where
  // every write of the settled set has executed are kept.
  struct Outcome {
    Config config;
    uint64_t result;
  };

  std::vector<Outcome> explore(unsigned file, const Op* read, const std::vector<uint64_t>& settled,
                               uint64_t cycle) {
    FileTrack& track = files[file];
    std::vector<Outcome> outcomes;
    std::unordered_set<Node, NodeKey, NodeEqual> visited;
    std::vector<Node> stack;
    for (const Config& config : track.configs) stack.push_back(Node{config, 0});
    std::vector<const Op*> writes;
    for (const Op& op : track.ops)
      if (!op_is_read(op.op.kind)) writes.push_back(&op);
    std::vector<bool> deferred(writes.size(), false);
    if (read != nullptr) {
      deferred = deferred_sets(writes, *read);
    } else {
      // an unsettled write can still go ahead of the settled ones unless it commutes
      for (size_t i = 0; i < writes.size(); ++i) {
        if (contains(settled, writes[i]->uid)) continue;
        bool commutes = true;
        for (const Op* other : writes)
          if (other != writes[i] && !ops_commute(*writes[i], *other)) commutes = false;
        deferred[i] = commutes;
      }
    }

    while (!stack.empty()) {
      Node node = std::move(stack.back());
      stack.pop_back();
      if (!visited.insert(node).second) continue;
      if (visited.size() > MAX_NODES) {
        if (!capacity_exceeded)
          fail("capacity", "file %u: more than %zu orders to search at cycle %" PRIu64, file,
               MAX_NODES, cycle);
        capacity_exceeded = true;
        break;
      }
      mark_node(file, track, node.config.state, cycle);

      // goal
      if (read != nullptr) {
        bool ready = true;
        for (const Op* write : writes) {
          if (write->end != OPEN && write->end < read->start &&
              !contains(node.config.done, write->uid))
            ready = false;
        }
        if (ready) {
          std::vector<Node> after;
          uint64_t result = 0;
          apply_in_node(file, *read, node, &result, after);
          for (Node& done : after) outcomes.push_back(Outcome{done.config, result});
        }
      } else {
        bool ready = true;
        for (uint64_t uid : settled) ready = ready && contains(node.config.done, uid);
        if (ready) {
          outcomes.push_back(Outcome{node.config, 0});
          continue;
        }
      }

      // expansions, skipping the second order of two commuting writes; a
      // deferred set only runs as the predecessor of another write
      const Op* last = nullptr;
      for (const Op* write : writes)
        if (write->uid == node.last) last = write;
      for (size_t index = 0; index < writes.size(); ++index) {
        const Op* write = writes[index];
        if (deferred[index] || contains(node.config.done, write->uid)) continue;
        const bool swapped = last != nullptr && write->uid < last->uid;
        if (swapped && ops_commute(*last, *write)) continue;
        std::vector<size_t> steps;
        if (!closure(writes, deferred, index, node.config.done, steps)) continue;
        std::vector<Node> next{node};
        for (size_t step : steps) {
          std::vector<Node> after;
          for (const Node& each : next) apply_write(file, *writes[step], each, after);
          next = std::move(after);
        }
        for (Node& child : next) {
          child.last = write->uid;
          stack.push_back(std::move(child));
        }
      }
    }
    return outcomes;
  }

  // the write at index with the deferred sets it needs first, in uid order
  bool closure(const std::vector<const Op*>& writes, const std::vector<bool>& deferred,
               size_t index, const std::vector<uint64_t>& done, std::vector<size_t>& steps) const {
    std::vector<bool> need(writes.size(), false);
    need[index] = true;
    for (bool changed = true; changed;) {
      changed = false;
      for (size_t i = 0; i < writes.size(); ++i) {
        if (need[i] || contains(done, writes[i]->uid)) continue;
        bool required = false;
        for (size_t j = 0; j < writes.size() && !required; ++j)
          required = need[j] && must_precede(*writes[i], *writes[j]);
        if (!required) continue;
        if (!deferred[i]) return false;
        need[i] = true;
        changed = true;
      }
    }
    for (size_t i = 0; i < writes.size(); ++i)
      if (need[i]) steps.push_back(i);
    std::sort(steps.begin(), steps.end(),
              [&](size_t a, size_t b) { return writes[a]->uid < writes[b]->uid; });
    return true;
  }

  // Of two wired sets of one identity, the earlier accepted can take the place
  // of the later in any order, and the later binds no more while it settles no
  // earlier and no open write must precede it alone. So within each run of
  // such twins only the number executed counts, taken as the earliest accepted.
  // wired_settled() flags twins that settle out of that order.
  void merge_twins(FileTrack& track, std::vector<Config>& configs) {
    std::map<std::pair<uint64_t, std::vector<unsigned>>, std::vector<Op*>> groups;
    for (Op& op : track.ops)
      if (op.op.kind == OpKind::Set && op.chain == Chain::Wired && op.choice == 0)
        groups[{op.op.data, op.injections}].push_back(&op);
    std::vector<const Op*> writes;
    for (const Op& op : track.ops)
      if (!op_is_read(op.op.kind) && op.end != OPEN) writes.push_back(&op);

    for (auto& group : groups) {
      std::vector<Op*>& twins = group.second;
      if (twins.size() < 2) continue;
      std::sort(twins.begin(), twins.end(), [](const Op* a, const Op* b) {
        return a->earliest != b->earliest ? a->earliest < b->earliest : a->uid < b->uid;
      });
      bool ordered = true;
      for (size_t i = 1; i < twins.size(); ++i)
        ordered = ordered && twins[i - 1]->end <= twins[i]->end;
      if (!ordered) continue;

      bool changed = false;
      for (Config& config : configs) {
        size_t first = 0;
        while (first < twins.size()) {
          size_t last = first + 1;
          while (last < twins.size()) {
            bool split = false;
            for (const Op* write : writes)
              split = split || (write->end >= twins[last - 1]->earliest &&
                                write->end < twins[last]->earliest &&
                                !contains(config.done, write->uid));
            if (split) break;
            ++last;
          }
          size_t executed = 0;
          for (size_t i = first; i < last; ++i) executed += contains(config.done, twins[i]->uid);
          for (size_t i = first; i < last; ++i) {
            const bool want = i - first < executed;
            if (want == contains(config.done, twins[i]->uid)) continue;
            if (want)
              insert_sorted(config.done, twins[i]->uid);
            else
              config.done.erase(std::lower_bound(config.done.begin(), config.done.end(),
                                                 twins[i]->uid));
            changed = true;
          }
          first = last;
        }
      }
      if (!changed) continue;
      for (Op* twin : twins)
        if (twin->end == OPEN) twin->merged = true;
    }
  }

  void store_configs(FileTrack& track, std::vector<Config>&& configs, unsigned file,
                     uint64_t cycle) {
    merge_twins(track, configs);
    std::unordered_set<Config, ConfigKey, ConfigEqual> unique;
    track.configs.clear();
    for (Config& config : configs) {
      if (!unique.insert(config).second) continue;
      config.deliverable = is_deliverable(config.state, geometry);
      track.configs.push_back(config);
    }

    // Sets of one identity merge, so the picks of several wired choices soon
    // multiply the states without telling them apart. The oldest are given up
    // here, and the file no longer decides those choices.
    while (track.configs.size() > CHOICE_STATES) {
      uint64_t oldest = UINT64_MAX;
      for (const Config& config : track.configs)
        for (const auto& pick : config.picks) oldest = std::min(oldest, pick.first);
      if (oldest == UINT64_MAX) break;
      for (Config& config : track.configs) erase_pick(config, oldest);
      dedupe(track);
      auto found = choices.find(oldest);
      if (found != choices.end()) found->second.silent.insert(file);
    }
    if (track.configs.size() > MAX_CONFIGS) {
      if (!capacity_exceeded)
        fail("capacity", "file %u: %zu allowed states at cycle %" PRIu64, file,
             track.configs.size(), cycle);
      capacity_exceeded = true;
      track.configs.resize(MAX_CONFIGS);
    }
  }

  void retire(unsigned file) {
    FileTrack& track = files[file];
    std::vector<Op> kept;
    for (Op& op : track.ops) {
      bool everywhere = !op_is_read(op.op.kind);
      for (const Config& config : track.configs)
        everywhere = everywhere && contains(config.done, op.uid);
      if (!everywhere) {
        kept.push_back(std::move(op));
        continue;
      }
      for (Config& config : track.configs) {
        auto it = std::lower_bound(config.done.begin(), config.done.end(), op.uid);
        config.done.erase(it);
      }
      release_op(file);
    }
    track.ops = std::move(kept);
  }

  // An operation has surely reached its bank once it is answered, and the bank
  // was busy with it at some point after its start.
  void note_answered(unsigned file, const Op& op) {
    if (!touches_sram(op.op.kind)) return;
    const unsigned bank = geometry.bank_of(file);
    auto& history = bank_history[bank];
    history.push_back({op.end, op.start});
    while (history.size() > 1 && history.front().first + BANK_HISTORY < op.end) {
      bank_old_start[bank] = std::max(bank_old_start[bank], history.front().second);
      history.pop_front();
    }
  }

  void release_op(unsigned file) {
    const unsigned bank = geometry.bank_of(file);
    if (bank_open[bank] > 0) --bank_open[bank];
  }

  void resolve_injections(unsigned file, uint64_t cycle) {
    FileTrack& track = files[file];
    for (unsigned index = 0; index < injections.size(); ++index) {
      InjectRecord& record = injections[index];
      if (record.resolved || track.configs.empty()) continue;
      bool all = true;
      for (const Config& config : track.configs)
        all = all && contains(config.repaired, index);
      if (!all) continue;
      record.resolved = true;
      record.landed = true;
      if (record.ue_event != SIZE_MAX) ue_events[record.ue_event].last = cycle;
      for (unsigned other = 0; other < files.size(); ++other) {
        if (other == file) continue;
        FileTrack& elsewhere = files[other];
        std::vector<Config> kept;
        for (const Config& config : elsewhere.configs)
          if (!contains(config.repaired, index)) kept.push_back(config);
        if (!kept.empty() && kept.size() != elsewhere.configs.size())
          elsewhere.configs = std::move(kept);
      }
    }
  }

  std::string describe(uint64_t value) const {
    char text[32];
    snprintf(text, sizeof text, "0x%" PRIx64, value);
    return text;
  }

  void finish_read(unsigned file, uint64_t uid, uint64_t cycle) {
    FileTrack& track = files[file];
    Op* op = find_op(track, uid);
    if (op == nullptr) return;
    const Op read = *op;
    std::vector<Outcome> outcomes = explore(file, &read, {}, cycle);
    std::vector<Config> matching;
    std::set<uint64_t> allowed;
    for (Outcome& outcome : outcomes) {
      allowed.insert(outcome.result);
      if (outcome.result == read.result) matching.push_back(outcome.config);
    }

    if (!matching.empty()) {
      pass("read data");
      store_configs(track, std::move(matching), file, cycle);
    } else {
      std::string list;
      for (uint64_t value : allowed) {
        if (list.size() > 80) {
          list += " ...";
          break;
        }
        list += (list.empty() ? "" : " ") + describe(value);
      }
      fail("read data", "file %u %s word %u at cycle %" PRIu64 " (address at %" PRIu64
                        "): read 0x%" PRIx64 ", allowed %s",
           file, op_name(read.op.kind), read.op.word, cycle, read.start, read.result,
           list.empty() ? "none" : list.c_str());
      if (!outcomes.empty()) {
        Config config = outcomes.front().config;
        recover(file, read, outcomes.front().result, config);
        store_configs(track, {config}, file, cycle);
      }
    }

    track.ops.erase(std::remove_if(track.ops.begin(), track.ops.end(),
                                   [uid](const Op& each) { return each.uid == uid; }),
                    track.ops.end());
    release_op(file);
    resolve_injections(file, cycle);
    retire(file);
    settle_choices(file, cycle);

    // every set answered before the read's address has executed by its data
    const unsigned bank = geometry.bank_of(file);
    track.unexecuted.erase(
        std::remove_if(track.unexecuted.begin(), track.unexecuted.end(),
                       [&](const SetMark& mark) {
                         if (mark.closer) return false;
                         const uint64_t end = op_end(bank, mark.uid);
                         return end != OPEN && end < read.start;
                       }),
        track.unexecuted.end());
  }

  // continue from the design's value after a mismatch, to avoid a cascade
  void recover(unsigned file, const Op& read, uint64_t expected, Config& config) {
    FileState& state = config.state;
    switch (read.op.kind) {
      case OpKind::Claim: {
        const unsigned want = static_cast<unsigned>(BC_CLAIM_ID(expected));
        const unsigned seen = static_cast<unsigned>(BC_CLAIM_ID(read.result));
        if (want != 0) state.pending[want / 64] |= uint64_t{1} << (want % 64);
        if (seen != 0 && seen < geometry.num_ids && (read.result >> CLAIM_FILE_LSB) == file)
          state.pending[seen / 64] &= ~(uint64_t{1} << (seen % 64));
        break;
      }
      case OpKind::ReadPend:
        state.pending[read.op.word] = read.result;
        break;
      case OpKind::ReadEn:
        state.enable[read.op.word] = read.result;
        break;
      case OpKind::ReadThreshold:
        state.threshold = static_cast<uint32_t>(read.result & BC_THRESHOLD_MASK);
        break;
      case OpKind::ReadDeliver:
        state.deliver = (read.result & BC_DELIVER_ENABLE) != 0;
        break;
      default:
        break;
    }
  }

  void fold(unsigned file, uint64_t cycle) {
    FileTrack& track = files[file];
    uint64_t horizon = cycle + 1;
    for (const Op& op : track.ops)
      if (op_is_read(op.op.kind)) horizon = std::min(horizon, op.start);

    // beats still to come may go ahead of any write not answered before their address
    for (const PortState* state : {&doorbell, &regport, &remote}) {
      for (const WriteTxn& txn : state->writes) {
        if (txn.complete || txn.aw.addr >= geometry.decoded_bytes()) continue;
        if (txn.file == file) horizon = std::min(horizon, txn.aw_cycle);
      }
    }
    std::vector<uint64_t> settled;
    for (const Op& op : track.ops) {
      if (op_is_read(op.op.kind)) continue;
      bool in_all = true;
      for (const Config& config : track.configs) in_all = in_all && contains(config.done, op.uid);
      if (in_all) continue;
      if (op.end != OPEN && op.end < horizon) settled.push_back(op.uid);
    }
    if (settled.empty()) return;
    std::sort(settled.begin(), settled.end());
    std::vector<Outcome> outcomes = explore(file, nullptr, settled, cycle);
    std::vector<Config> configs;
    for (Outcome& outcome : outcomes) configs.push_back(std::move(outcome.config));
    if (configs.empty()) return;
    store_configs(track, std::move(configs), file, cycle);
    retire(file);
    settle_choices(file, cycle);
  }

  // transactions
  std::vector<Event>& err_events(Port port) {
    if (port == Port::Doorbell) return db_err_events;
    return port == Port::Remote ? remote_err_events : reg_err_events;
  }

  void finalize_write(Port port, WriteTxn& txn, uint64_t cycle) {
    txn.complete = true;
    if (port == Port::Remote) {
      finalize_remote(txn, cycle);
      return;
    }
    const bool is_doorbell = port == Port::Doorbell;
    txn.decode = is_doorbell ? decode_doorbell_write(txn.aw, txn.beats, geometry)
                             : decode_register_write(txn.aw, txn.beats, geometry);
    if (txn.decode.counted_error) {
      auto& events = is_doorbell ? db_err_events : reg_err_events;
      txn.event = events.size();
      events.push_back(Event{cycle, OPEN, COUNT_LAG});
    }
    if (txn.decode.dropped) {
      txn.drop_event = drop_events.size();
      drop_events.push_back(Event{cycle, OPEN, COUNT_LAG});
    }
    txn.complete_cycle = cycle;
    if (is_doorbell) limit_candidate(port, txn, cycle, cycle);
  }

  // Each beat is an operation of its own from the cycle in which both the
  // address and its data have arrived.
  void issue_beat(Port port, WriteTxn& txn, unsigned beat, uint64_t cycle) {
    // a remote doorbell is one beat, issued once it has passed its check
    if (port == Port::Remote) return;
    const bool is_doorbell = port == Port::Doorbell;
    FileOp op;
    const bool any = is_doorbell
                         ? decode_doorbell_beat(txn.aw, beat, txn.beats[beat], geometry, op)
                         : decode_register_beat(txn.aw, beat, txn.beats[beat], geometry, op);
    if (!any) return;
    const unsigned file = txn.file;
    const uint64_t start = std::max(cycle, txn.aw_cycle);

    // the line bounds count from the last data handshake of a write
    const bool bounded = txn.aw.len == 0;
    txn.uids.push_back(create_op(file, op, is_doorbell ? Chain::Doorbell : Chain::RegWrite, start,
                                 txn.aw_cycle, bounded));
  }

  PortState& port_state(Port port) {
    if (port == Port::Doorbell) return doorbell;
    return port == Port::Remote ? remote : regport;
  }
  const char* port_name(Port port) const {
    if (port == Port::Doorbell) return "doorbell";
    return port == Port::Remote ? "remote doorbell" : "register";
  }

  void on_aw(Port port, uint64_t cycle, uint32_t id, const AddrPhase& phase, unsigned device) {
    handshake(cycle, "AW");
    PortState& state = port_state(port);
    WriteTxn txn;
    txn.id = id;
    txn.device = device;
    txn.aw = phase;
    txn.aw_cycle = cycle;
    txn.file = phase.addr / PAGE_BYTES;
    if (port == Port::Register) {
      txn.file = map_slot(txn.file);
      address_in_swap(cycle, "AW");
    }
    while (txn.beats.size() < phase.len + 1u && !state.early_beats.empty()) {
      txn.beats.push_back(state.early_beats.front());
      state.early_beats.pop_front();
    }
    state.writes.push_back(txn);
    const unsigned limit = port == Port::Register ? REGISTER_OUTSTANDING : DOORBELL_OUTSTANDING;
    check(state.writes.size() <= limit, "outstanding",
          "%s port accepted write %zu without a response at cycle %" PRIu64, port_name(port),
          state.writes.size(), cycle);
    WriteTxn& stored = state.writes.back();
    for (unsigned beat = 0; beat < stored.beats.size(); ++beat) issue_beat(port, stored, beat, cycle);
    if (stored.beats.size() == phase.len + 1u) finalize_write(port, stored, cycle);
  }

  void on_w(Port port, uint64_t cycle, uint64_t data, uint32_t strb) {
    handshake(cycle, "W");
    PortState& state = port_state(port);
    for (WriteTxn& txn : state.writes) {
      if (txn.complete) continue;
      txn.beats.push_back(WriteBeat{data, strb});
      issue_beat(port, txn, static_cast<unsigned>(txn.beats.size() - 1), cycle);
      if (txn.beats.size() == txn.aw.len + 1u) finalize_write(port, txn, cycle);
      return;
    }
    state.early_beats.push_back(WriteBeat{data, strb});
  }

  void on_b(Port port, uint64_t cycle, uint32_t id, unsigned resp) {
    PortState& state = port_state(port);
    if (state.writes.empty() || !state.writes.front().complete) {
      fail("response order",
           "%s port B (id 0x%x) at cycle %" PRIu64 " with no write waiting for one",
           port_name(port), id, cycle);
      return;
    }
    WriteTxn txn = std::move(state.writes.front());
    state.writes.pop_front();
    check(txn.id == id, "response id", "%s port B id 0x%x at cycle %" PRIu64 ", expected 0x%x",
          port_name(port), id, cycle, txn.id);
    if (txn.check_waiting) check_remote(txn);
    if (txn.remote_check) {
      txn.b_cycle = cycle;
      txn.b_resp = resp;
      remote_verdicts.push_back(std::move(txn));
      return;
    }

    // a doorbell that would set is answered OKAY, or SLVERR when it is throttled
    const bool would_set = port == Port::Doorbell && !txn.decode.ops.empty();
    const bool throttled = would_set && resp == static_cast<unsigned>(Resp::SlvErr);
    if (!throttled)
      check(resp == static_cast<unsigned>(txn.decode.resp), "response code",
            "%s port write to 0x%08x (len %u size %u burst %u) answered %s at cycle %" PRIu64
            ", expected %s",
            port_name(port), txn.aw.addr, txn.aw.len, txn.aw.size, txn.aw.burst,
            resp_name(static_cast<Resp>(resp & 3)), cycle, resp_name(txn.decode.resp));
    if (would_set) answer_limit(Port::Doorbell, txn, cycle, throttled, false);
    if (txn.event != SIZE_MAX) err_events(port)[txn.event].last = cycle;
    if (txn.drop_event != SIZE_MAX) drop_events[txn.drop_event].last = cycle;
    FileTrack& track = files[txn.file % files.size()];
    for (uint64_t uid : txn.uids) {
      if (txn.limited) settle_set(txn.file, uid, !throttled, cycle);
      note_end(txn.file % files.size(), uid, cycle);
      Op* op = find_op(track, uid);
      if (op == nullptr) continue;
      op->end = cycle;
      note_answered(txn.file, *op);
    }
  }

  void on_ar(Port port, uint64_t cycle, uint32_t id, const AddrPhase& phase) {
    handshake(cycle, "AR");
    PortState& state = port_state(port);
    ReadTxn txn;
    txn.id = id;
    txn.ar = phase;
    txn.cycle = cycle;
    txn.decode = port == Port::Register ? decode_register_read(phase, geometry)
                                        : decode_doorbell_read(phase, geometry);
    if (port == Port::Register) {
      address_in_swap(cycle, "AR");
      if (!txn.decode.counted_error) txn.decode.file = map_slot(txn.decode.file);
    }
    if (txn.decode.counted_error) {
      auto& events = err_events(port);
      txn.event = events.size();
      events.push_back(Event{cycle, OPEN, COUNT_LAG});
    }
    for (const FileOp& op : txn.decode.ops)
      txn.uids.push_back(create_op(txn.decode.file, op, Chain::RegRead, cycle, cycle));
    state.reads.push_back(txn);
    if (port == Port::Register)
      check(state.reads.size() <= REGISTER_OUTSTANDING, "outstanding",
            "register port accepted read %zu without its data at cycle %" PRIu64,
            state.reads.size(), cycle);
  }

  void on_r(Port port, uint64_t cycle, uint32_t id, uint64_t data, unsigned resp, bool last) {
    PortState& state = port_state(port);
    if (state.reads.empty()) {
      fail("response order", "%s port R (id 0x%x) at cycle %" PRIu64 " with no read open",
           port_name(port), id, cycle);
      return;
    }
    ReadTxn& txn = state.reads.front();
    const unsigned beat = txn.beat++;
    const bool final_beat = beat + 1 == txn.decode.beats;
    check(txn.id == id, "response id", "%s port R id 0x%x at cycle %" PRIu64 ", expected 0x%x",
          port_name(port), id, cycle, txn.id);
    check(resp == static_cast<unsigned>(txn.decode.resp), "response code",
          "%s port read of 0x%08x (len %u size %u burst %u) beat %u answered %s at cycle %" PRIu64
          ", expected %s",
          port_name(port), txn.ar.addr, txn.ar.len, txn.ar.size, txn.ar.burst, beat,
          resp_name(static_cast<Resp>(resp & 3)), cycle, resp_name(txn.decode.resp));
    check(last == final_beat, "rlast", "%s port R beat %u of %u at cycle %" PRIu64 " has rlast %d",
          port_name(port), beat, txn.decode.beats, cycle, last);
    if (txn.decode.counted_error) {
      check(data == 0, "read data", "%s port erroneous read of 0x%08x returned 0x%" PRIx64,
            port_name(port), txn.ar.addr, data);
    } else if (beat < txn.uids.size()) {
      const unsigned file = txn.decode.file;
      Op* op = find_op(files[file], txn.uids[beat]);
      if (op != nullptr) {
        // a 4-byte read defines byte lanes 3:0 only
        const bool narrow = txn.ar.size == 2;
        op->end = cycle;
        op->result = narrow ? data & 0xFFFFFFFFull : data;
        note_answered(file, *op);
        note_end(file, op->uid, cycle);
        ended.push_back(Ended{file, op->uid});
      }
    }
    if (final_beat) {
      if (txn.event != SIZE_MAX) err_events(port)[txn.event].last = cycle;
      state.reads.pop_front();
    }
  }

  // remote doorbell port
  bool remote_bit(const std::vector<uint32_t>& words, unsigned file) const {
    return (words[BC_REMOTE_EN_REG(file)] & BC_REMOTE_EN_BIT(file)) != 0;
  }

  // A doorbell paired in the cycle of a REMOTE_EN transfer or later sees the
  // new value. The transfer is reported after the handshakes of its cycle, so
  // the check waits for the end of the cycle.
  void finalize_remote(WriteTxn& txn, uint64_t cycle) {
    txn.decode = decode_doorbell_write(txn.aw, txn.beats, geometry);
    txn.complete_cycle = cycle;
    if (txn.decode.counted_error) {
      txn.event = remote_err_events.size();
      remote_err_events.push_back(Event{cycle, OPEN, COUNT_LAG});
      return;
    }
    txn.paired = cycle;
    txn.check_waiting = true;
  }

  void check_remote(WriteTxn& txn) {
    txn.check_waiting = false;
    txn.remote_check = true;
    widen_remote(txn, remote_bit(remote_en, txn.file), txn.paired);
  }

  // the check of a doorbell may also meet this REMOTE_EN value
  void widen_remote(WriteTxn& txn, bool open, uint64_t cycle) {
    const unsigned file = txn.file;
    if (open && !txn.may_open) {
      txn.may_open = true;
      if (txn.decode.dropped) {
        txn.drop_event = remote_drop_events.size();
        remote_drop_events.push_back(Event{cycle, OPEN, COUNT_LAG});
      } else {
        txn.remote_uid = create_op(file, txn.decode.ops.front(), Chain::Remote, txn.paired,
                                   txn.aw_cycle, !txn.may_close);
        if (txn.may_close) remote_droppable(file, txn.remote_uid, cycle);
        limit_candidate(Port::Remote, txn, txn.paired, cycle);
      }
    }
    if (!open && !txn.may_close) {
      txn.may_close = true;
      txn.refuse_event = remote_err_events.size();
      remote_err_events.push_back(Event{cycle, OPEN, COUNT_LAG});
      if (txn.remote_uid != 0) remote_droppable(file, txn.remote_uid, cycle);
    }
  }

  // a set that may be refused takes no line bound and lands as a choice
  void remote_droppable(unsigned file, uint64_t uid, uint64_t cycle) {
    bound_checks.erase(std::remove_if(bound_checks.begin(), bound_checks.end(),
                                      [uid](const BoundCheck& bound) { return bound.uid == uid; }),
                       bound_checks.end());
    wired_droppable(file, uid, cycle);
  }

  void remote_en_written(uint64_t setup, uint64_t cycle, unsigned index, uint32_t value) {
    remote_en_cycle = cycle;
    remote_en[index] = value & remote_en_mask(index, geometry);
    auto widen = [&](WriteTxn& txn) {
      if (!txn.remote_check || BC_REMOTE_EN_REG(txn.file) != index) return;
      widen_remote(txn, remote_bit(remote_en, txn.file), cycle);
    };
    for (WriteTxn& txn : remote.writes)
      if (txn.complete) widen(txn);

    // a doorbell answered before the setup phase was checked against the old value
    for (WriteTxn& txn : remote_verdicts)
      if (txn.b_cycle >= setup) widen(txn);
  }

  void judge_remote(WriteTxn& txn) {
    const uint64_t cycle = txn.b_cycle;
    const unsigned file = txn.file;
    const Resp open_resp = txn.decode.resp;
    const bool okay = txn.b_resp == static_cast<unsigned>(open_resp);
    const bool refused = txn.b_resp == static_cast<unsigned>(Resp::SlvErr);

    // A doorbell that would set in an open file is checked against its
    // bucket, so its SLVERR can be a throttle as well as a refusal.
    Verdict verdict = refused ? Verdict::Refused : Verdict::Passed;
    if (txn.remote_uid != 0 && (okay || refused)) {
      verdict = answer_limit(Port::Remote, txn, cycle, refused, txn.may_close);
    } else {
      check((okay && txn.may_open) || (refused && txn.may_close), "remote",
            "remote doorbell to file %u identity %" PRIu64 " answered %s at cycle %" PRIu64
            ", expected %s (REMOTE_EN bit %s)",
            file, txn.beats.front().data & 0xFFFFFFFFull,
            resp_name(static_cast<Resp>(txn.b_resp & 3)), cycle,
            txn.may_open ? resp_name(open_resp) : "SLVERR",
            txn.may_open && txn.may_close ? "either" : txn.may_open ? "1" : "0");
    }

    // continue from the design's answer
    const bool passed = okay || !refused;
    if (txn.drop_event != SIZE_MAX) {
      Event& event = remote_drop_events[txn.drop_event];
      if (passed)
        event.last = cycle;
      else
        event = Event{OPEN, OPEN, COUNT_LAG};
    }
    // a SLVERR that may be a refusal or a throttle leaves both counters open
    if (txn.refuse_event != SIZE_MAX) {
      Event& event = remote_err_events[txn.refuse_event];
      if (passed || verdict == Verdict::Throttled)
        event = Event{OPEN, OPEN, COUNT_LAG};
      else if (verdict == Verdict::Refused)
        event.last = cycle;
    }
    if (txn.remote_uid == 0) return;
    FileTrack& track = files[file];
    settle_set(file, txn.remote_uid, passed, cycle);
    note_end(file, txn.remote_uid, cycle);
    Op* op = find_op(track, txn.remote_uid);
    if (op == nullptr) return;
    op->end = std::min(op->end, cycle);
    note_answered(file, *op);
  }

  // the set of a doorbell that may not land, once its answer is known
  void settle_set(unsigned file, uint64_t id, bool passed, uint64_t cycle) {
    auto found = choices.find(id);
    if (found == choices.end()) return;
    // the states may already have settled the choice
    Choice& choice = found->second;
    check(passed ? !choice.excluded.count(file) : choice.landed < 0, "refused set",
          "doorbell to file %u answered %s at cycle %" PRIu64 ", but its set %s", file,
          passed ? "OKAY" : "SLVERR", cycle,
          passed ? "is missing from a read of the file" : "shows in a read of the file");
    prune_picks(file, id, passed, !passed,
                passed ? "was answered OKAY but did not land" : "was refused but landed", cycle);
    found = choices.find(id);
    if (found != choices.end()) {
      if (passed)
        found->second.landed = 0;
      else
        found->second.targets.clear();
    }
  }

  // rate limiting
  static LimitPort limit_port(Port port) {
    return port == Port::Remote ? LimitPort::Remote : LimitPort::Doorbell;
  }

  // A doorbell whose hit limiter may exist for a pairing from cycle from on
  // may be throttled. Its set then lands as a choice, and it may count in
  // THROTTLE_COUNT and THROTTLED.
  void limit_candidate(Port port, WriteTxn& txn, uint64_t from, uint64_t cycle) {
    const uint64_t uid =
        port == Port::Remote ? txn.remote_uid : (txn.uids.empty() ? 0 : txn.uids.front());
    if (uid == 0) return;
    const unsigned index = static_cast<unsigned>(limit_port(port));
    const uint32_t mask = rate.hit_candidates(limit_port(port), txn.device, from);
    if (mask == 0) return;
    if (txn.throttle_id == 0) {
      txn.throttle_id = next_throttle_id++;
      ThrottleMark mark;
      mark.first = txn.complete_cycle + 1;
      mark.event = throttle_events[index].size();
      throttle_events[index].push_back(Event{mark.first, OPEN, COUNT_LAG});
      throttle_marks[index][txn.throttle_id] = mark;
    }
    throttle_marks[index][txn.throttle_id].mask |= mask;
    if (txn.limited) return;
    txn.limited = true;
    remote_droppable(txn.file, uid, cycle);
  }

  // the limiter fields changed for doorbells paired after cycle
  void limiter_written(Port port, uint64_t cycle) {
    for (WriteTxn& txn : port_state(port).writes)
      if (txn.complete) limit_candidate(port, txn, cycle + 1, cycle);
  }

  enum class Verdict : uint8_t { Passed, Throttled, Refused, Either };

  // Judges the answer of a doorbell that would set against the model. With
  // may_refuse the SLVERR of a remote doorbell may also be a refusal.
  Verdict answer_limit(Port port, WriteTxn& txn, uint64_t cycle, bool slverr, bool may_refuse) {
    const LimitPort which = limit_port(port);
    const unsigned index = static_cast<unsigned>(which);
    const DoorbellOutcome& outcome =
        rate.answer(which, txn.file, static_cast<unsigned>(txn.decode.ops.front().data),
                    txn.device, txn.aw_cycle, txn.complete_cycle + 1, cycle, slverr, may_refuse);
    Verdict verdict = Verdict::Passed;
    if (slverr && may_refuse)
      verdict = outcome.may_throttle ? Verdict::Either : Verdict::Refused;
    else if (slverr)
      verdict = Verdict::Throttled;

    auto found = throttle_marks[index].find(txn.throttle_id);
    if (found == throttle_marks[index].end()) return verdict;
    ThrottleMark& mark = found->second;
    Event& event = throttle_events[index][mark.event];
    if (verdict == Verdict::Passed || verdict == Verdict::Refused) {
      event = Event{OPEN, OPEN, COUNT_LAG};
      throttle_marks[index].erase(found);
      return verdict;
    }
    if (outcome.limiters != 0) mark.mask = outcome.limiters;
    if (verdict == Verdict::Throttled) {
      mark.last = cycle;
      event.last = cycle;
    }
    return verdict;
  }

  // THROTTLED bit of a limiter: whether it may be 1 and whether it must be 1
  // in cycle, with lag more cycles of slack for a signal that follows it
  bool throttled_may(unsigned port, unsigned limiter, uint64_t cycle, uint64_t lag) const {
    const uint64_t clear = throttled_clear[port][limiter];
    for (const auto& entry : throttle_marks[port]) {
      const ThrottleMark& mark = entry.second;
      if (mark.removed || !((mark.mask >> limiter) & 1) || mark.first > cycle) continue;
      const bool cleared = mark.last != OPEN && clear > mark.last + COUNT_LAG && clear + lag < cycle;
      if (!cleared) return true;
    }
    return false;
  }

  bool throttled_must(unsigned port, unsigned limiter, uint64_t cycle, uint64_t lag) const {
    const uint64_t clear = throttled_clear[port][limiter];
    for (const auto& entry : throttle_marks[port]) {
      const ThrottleMark& mark = entry.second;
      if (mark.removed || mark.last == OPEN || mark.mask != (1u << limiter)) continue;
      if (mark.last + COUNT_LAG + lag < cycle && clear <= mark.first) return true;
    }
    return false;
  }

  void throttled_read(unsigned port, uint64_t cycle, uint32_t value) {
    for (unsigned limiter = 0; limiter < NUM_LIMITERS; ++limiter) {
      const bool bit = (value >> limiter) & 1;
      check(bit ? throttled_may(port, limiter, cycle, 0) : !throttled_must(port, limiter, cycle, 0),
            "throttled", "%s THROTTLED bit %u read %d at cycle %" PRIu64,
            limit_port_name(static_cast<LimitPort>(port)), limiter, bit, cycle);
    }
  }

  // marks whose every bit an earlier clear has surely reached, also at
  // o_err_irq, are dropped
  void throttled_cleared(unsigned port, uint64_t cycle, uint32_t bits) {
    auto& marks = throttle_marks[port];
    for (auto entry = marks.begin(); entry != marks.end();) {
      const ThrottleMark& mark = entry->second;
      bool gone = mark.last != OPEN;
      for (unsigned limiter = 0; limiter < NUM_LIMITERS && gone; ++limiter) {
        const uint64_t clear = throttled_clear[port][limiter];
        if ((mark.mask >> limiter) & 1)
          gone = clear > mark.last + COUNT_LAG && clear + IRQ_LAG < cycle;
      }
      entry = gone ? marks.erase(entry) : std::next(entry);
    }
    for (unsigned limiter = 0; limiter < NUM_LIMITERS; ++limiter)
      if ((bits >> limiter) & 1) throttled_clear[port][limiter] = cycle;
  }

  // the cycle from which no doorbell of the port not yet judged can be checked
  uint64_t limit_horizon(Port port, uint64_t cycle) const {
    uint64_t horizon = cycle + 1;
    auto earliest = [&](const WriteTxn& txn) {
      if (txn.complete && txn.complete_cycle != OPEN && !txn.decode.ops.empty())
        horizon = std::min(horizon, txn.complete_cycle + 1);
    };
    for (const WriteTxn& txn : port_state_const(port).writes) earliest(txn);
    if (port == Port::Remote)
      for (const WriteTxn& txn : remote_verdicts) earliest(txn);
    return horizon;
  }

  const PortState& port_state_const(Port port) const {
    if (port == Port::Doorbell) return doorbell;
    return port == Port::Remote ? remote : regport;
  }

  // a register of a limiter window
  void limit_transfer(uint64_t cycle, bool write, uint32_t addr, uint32_t wdata, uint32_t rdata) {
    const LimitDecode decode = decode_limit(addr);
    const LimitPort which = decode.port;
    const unsigned index = static_cast<unsigned>(which);
    const Port port = which == LimitPort::Remote ? Port::Remote : Port::Doorbell;
    const char* name = limit_port_name(which);
    const unsigned limiter = decode.limiter;
    ++limit_register_checks;
    switch (decode.kind) {
      case LimitDecode::Match:
        if (write) {
          rate.match_write(which, limiter, cycle, wdata);
          limiter_written(port, cycle);
        } else {
          const uint32_t expected = rate.fields(which, limiter).match_register();
          check(rdata == expected, "limit config",
                "%s LIMIT_MATCH[%u] read 0x%08x at cycle %" PRIu64 ", expected 0x%08x", name,
                limiter, rdata, cycle, expected);
        }
        break;
      case LimitDecode::Cfg:
        if (write) {
          rate.cfg_write(which, limiter, cycle, wdata);
          limiter_written(port, cycle);
        } else {
          const uint32_t expected = rate.fields(which, limiter).cfg_register();
          check(rdata == expected, "limit config",
                "%s LIMIT_CFG[%u] read 0x%08x at cycle %" PRIu64 ", expected 0x%08x", name,
                limiter, rdata, cycle, expected);
        }
        break;
      case LimitDecode::Tokens:
        if (write) break;
        check((rdata & ~BC_LIMIT_TOKENS_MASK) == 0, "limit tokens",
              "%s LIMIT_TOKENS[%u] read 0x%08x at cycle %" PRIu64, name, limiter, rdata, cycle);
        rate.tokens_read(which, limiter, cycle, rdata & BC_LIMIT_TOKENS_MASK);
        break;
      case LimitDecode::Throttled:
        if (write)
          throttled_cleared(index, cycle, wdata);
        else
          throttled_read(index, cycle, rdata);
        break;
      case LimitDecode::ThrottleCount:
        if (write) {
          throttle_count[index].clear(cycle);
        } else {
          check_tally(throttle_count[index], cycle, rdata,
                      which == LimitPort::Remote ? "remote THROTTLE_COUNT" : "THROTTLE_COUNT");
        }
        break;
      case LimitDecode::None:
        break;
    }
  }

  void judge_remote_until(uint64_t cycle) {
    while (!remote_verdicts.empty() && remote_verdicts.front().b_cycle <= cycle) {
      WriteTxn txn = std::move(remote_verdicts.front());
      remote_verdicts.pop_front();
      judge_remote(txn);
    }
  }

  // REMOTE_BUSY counts a doorbell that passed its check by the cycle of the
  // last REMOTE_EN transfer and whose set is not yet in its bank queue. The
  // set is in its queue before the response, so a doorbell answered by the
  // first cycle of the read's access phase no longer counts. Nothing in the
  // specification bounds when an unanswered doorbell enters its queue, so
  // one of those may always hold the bit at 1.
  bool remote_may_count(const WriteTxn& txn, uint64_t access) const {
    if (!txn.remote_check || !txn.may_open || txn.decode.dropped) return false;
    if (remote_en_cycle == OPEN || txn.paired >= remote_en_cycle) return false;
    if (txn.b_cycle == OPEN) return true;
    const bool refused = txn.b_resp == static_cast<unsigned>(Resp::SlvErr);
    return !refused && txn.b_cycle > access;
  }

  void remote_busy_seen(uint64_t cycle, bool busy) {
    if (busy) {
      const uint64_t access = apb_setup + 1;
      bool held = false;
      for (const WriteTxn& txn : remote.writes) held = held || remote_may_count(txn, access);
      for (const WriteTxn& txn : remote_verdicts) held = held || remote_may_count(txn, access);
      check(held, "remote",
            "STATUS.REMOTE_BUSY read 1 at cycle %" PRIu64 ", but every remote doorbell checked "
            "by the last REMOTE_EN write (cycle %" PRIu64 ") was answered or refused by then",
            cycle, remote_en_cycle == OPEN ? 0 : remote_en_cycle);
      return;
    }
    remote_quiet(cycle);
  }

  // STATUS.REMOTE_BUSY read 0 after every REMOTE_EN write that has completed:
  // each remote set of a closed file has entered its bank queue by this cycle
  void remote_quiet(uint64_t cycle) {
    auto queued = [&](WriteTxn& txn) {
      if (txn.remote_uid == 0 || remote_bit(remote_en, txn.file)) return;
      Op* op = find_op(files[txn.file], txn.remote_uid);
      if (op != nullptr) op->end = std::min(op->end, cycle);
    };
    for (WriteTxn& txn : remote.writes) queued(txn);
    for (WriteTxn& txn : remote_verdicts) queued(txn);
  }

  // configuration port
  void check_tally(Tally& tally, uint64_t cycle, uint64_t value, const char* name) {
    const uint64_t low = tally.low(cycle);
    const uint64_t high = tally.high(cycle);
    const bool ok = value >= low && value <= high;
    check(ok, "config", "%s read %" PRIu64 " at cycle %" PRIu64 ", allowed %" PRIu64 " to %" PRIu64,
          name, value, cycle, low, high);
    if (ok) tally.observe(value);
  }

  bool loc_possible(const ErrLoc& loc) const {
    if (loc.bank >= geometry.num_banks || loc.row >= geometry.rows_per_bank()) return false;
    for (const InjectRecord& record : injections) {
      if (record.cancelled || record.injection.bank != loc.bank) continue;
      const unsigned flips =
          loc.enable_word ? record.injection.en_flips : record.injection.pend_flips;
      if (flips == 0 || (flips == 2) != loc.double_bit) continue;
      if (loc.enable_word && record.injection.pend_flips != 0) continue;
      if (record.rows.count(loc.row)) return true;
    }
    return false;
  }

  void on_apb(uint64_t cycle, bool write, uint32_t addr, uint32_t wdata, uint32_t rdata,
              bool slverr, uint64_t setup) {
    if (!reset_seen || in_reset) {
      fail("config", "APB transfer at cycle %" PRIu64 " outside operation", cycle);
      return;
    }
    apb_setup = setup == OPEN || setup >= cycle ? cycle - 1 : setup;
    apb_transfer(cycle, write, addr, wdata, rdata, slverr);

    // no REMOTE_EN write that began by now is still to come
    judge_remote_until(cycle);
  }

  void apb_transfer(uint64_t cycle, bool write, uint32_t addr, uint32_t wdata, uint32_t rdata,
                    bool slverr) {
    if (monitor != nullptr && monitor->apb(cycle, write, addr, wdata, rdata, slverr)) return;
    const CfgDecode decode = decode_cfg(addr, geometry);
    if (decode.mapped && decode.window != CfgWindow::None) {
      unit_window(cycle, write, addr, decode, wdata, rdata, slverr);
      return;
    }
    const bool mapped = decode.mapped;
    if (addr == cfg::REMOTE_DROP_COUNT || addr == cfg::REMOTE_ERR_COUNT || remote_en_index(addr) >= 0)
      ++remote_register_checks;
    check(slverr == !mapped, "config", "APB %s of 0x%04x at cycle %" PRIu64 ": PSLVERR %d",
          write ? "write" : "read", addr, cycle, slverr);
    if (!mapped) {
      if (!write)
        check(rdata == 0, "config", "unmapped APB read of 0x%04x returned 0x%08x", addr, rdata);
      return;
    }
    if (write)
      apb_write(cycle, addr, wdata);
    else
      apb_read(cycle, addr, rdata);
  }

  // registers of the moderation, remap and wired units
  void unit_window(uint64_t cycle, bool write, uint32_t addr, const CfgDecode& decode,
                   uint32_t wdata, uint32_t rdata, bool slverr) {
    const unsigned index = decode.index;
    switch (decode.window) {
      case CfgWindow::Moderation:
        check(!slverr, "config", "MODERATION[%u] %s answered PSLVERR at cycle %" PRIu64, index,
              write ? "write" : "read", cycle);
        if (write) {
          previous_settings[index] = settings[index];
          settings[index] = ModerationSettings::from_register(wdata);
          settings_cycle[index] = cycle;
        } else {
          check(rdata == settings[index].to_register(), "config",
                "MODERATION[%u] read 0x%08x at cycle %" PRIu64 ", written 0x%08x", index, rdata,
                cycle, settings[index].to_register());
        }
        return;
      case CfgWindow::SlotFile:
        check(!slverr, "config", "SLOT_FILE[%u] answered PSLVERR at cycle %" PRIu64, index, cycle);
        if (!write) {
          const bool either = swap_open || swap_pending;
          check(rdata == slot_file[index] || (either && rdata == previous_slot_file[index]),
                "swap", "SLOT_FILE[%u] read %u at cycle %" PRIu64 ", expected %u", index, rdata,
                cycle, slot_file[index]);
        }
        return;
      case CfgWindow::Swap:
        if (write)
          swap_write(cycle, wdata, slverr);
        else
          swap_read(cycle, rdata, slverr);
        return;
      case CfgWindow::CoreSet:
      case CfgWindow::Route:
        // the refusal rules of these units are checked by their own monitor
        if (!write) check(!slverr, "config", "APB read of 0x%04x answered PSLVERR", addr);
        return;
      case CfgWindow::Limit:
        check(!slverr, "limit config", "APB %s of 0x%04x answered PSLVERR at cycle %" PRIu64,
              write ? "write" : "read", addr, cycle);
        limit_transfer(cycle, write, addr, wdata, rdata);
        return;
      case CfgWindow::None:
        return;
    }
  }

  void swap_write(uint64_t cycle, uint32_t data, bool slverr) {
    const SwapRequest request = SwapRequest::from_register(data);
    if (!swap_legal(request, geometry)) {
      check(slverr, "swap", "SWAP of slots %u and %u accepted at cycle %" PRIu64, request.first,
            request.second, cycle);
      return;
    }
    const bool maybe_busy = swap_open || swap_pending;
    check(slverr ? maybe_busy : true, "swap",
          "SWAP of slots %u and %u refused at cycle %" PRIu64 " with no swap in progress",
          request.first, request.second, cycle);
    if (slverr) return;
    swap_pending = true;
    swap_open = true;
    swap_cycle = cycle;
    swap_request = request;
    last_swap = request.to_register();
    handshakes_in_swap.clear();
  }

  void swap_read(uint64_t cycle, uint32_t value, bool slverr) {
    check(!slverr, "config", "SWAP read answered PSLVERR at cycle %" PRIu64, cycle);
    check((value & ~cfg::SWAP_BUSY) == last_swap, "swap",
          "SWAP read 0x%08x at cycle %" PRIu64 ", last accepted swap 0x%08x", value, cycle, last_swap);
    busy_seen(cycle, (value & cfg::SWAP_BUSY) != 0, "SWAP.BUSY");
  }

  void busy_seen(uint64_t cycle, bool busy, const char* what) {
    if (!busy) {
      swap_open = false;
      handshakes_in_swap.clear();
      return;
    }
    check(swap_open, "swap", "%s read 1 at cycle %" PRIu64 " with no swap in progress", what, cycle);
    last_busy_read = cycle;
    for (uint64_t at : handshakes_in_swap)
      check(at + SWAP_LINE_SLACK > cycle, "swap",
            "register port address accepted at cycle %" PRIu64 " during the swap of cycle %" PRIu64,
            at, swap_cycle);
    handshakes_in_swap.clear();
    for (unsigned slot : {swap_request.first, swap_request.second}) {
      FileTrack& track = files[slot_file[slot]];
      track.lines_unchecked_until =
          std::max(track.lines_unchecked_until, cycle + LINE_BOUND + SWAP_LINE_SLACK);
      bank_marked[geometry.bank_of(slot_file[slot])] =
          std::max(bank_marked[geometry.bank_of(slot_file[slot])], cycle + LINE_BOUND + SWAP_LINE_SLACK);
    }
  }

  // no register port address may be accepted between the SWAP transfer and the end of the swap
  void address_in_swap(uint64_t cycle, const char* what) {
    if (!swap_open || cycle <= swap_cycle) return;
    check(cycle > last_busy_read || last_busy_read < swap_cycle, "swap",
          "register port %s accepted at cycle %" PRIu64 " while SWAP.BUSY read 1 at %" PRIu64, what,
          cycle, last_busy_read);
    handshakes_in_swap.push_back(cycle);
  }

  // the new map applies to addresses accepted after the cycle of the SWAP transfer
  void apply_swap(uint64_t cycle) {
    if (!swap_pending || cycle < swap_cycle) return;
    swap_pending = false;
    previous_slot_file = slot_file;
    const unsigned first = swap_request.first;
    const unsigned second = swap_request.second;
    std::swap(slot_file[first], slot_file[second]);
    file_slot[slot_file[first]] = first;
    file_slot[slot_file[second]] = second;
    const uint64_t until = swap_cycle + SWAP_BOUND_CYCLES + LINE_BOUND + SWAP_LINE_SLACK;
    for (unsigned slot : {first, second}) {
      FileTrack& track = files[slot_file[slot]];
      track.lines_unchecked_until = std::max(track.lines_unchecked_until, until);
    }
    for (unsigned slot : {first, second})
      bank_marked[geometry.bank_of(slot_file[slot])] =
          std::max(bank_marked[geometry.bank_of(slot_file[slot])], until);
  }

  void apb_write(uint64_t cycle, uint32_t addr, uint32_t data) {
    switch (addr) {
      case cfg::ERR_CTRL:
        err_ctrl = data & cfg_write_mask(cfg::ERR_CTRL);
        err_ctrl_cycle = cycle;
        break;
      case cfg::RATE_PRESCALE:
        rate.prescale_write(cycle, data);
        break;
      case cfg::ERR_STATUS:
        if (data & BC_ERR_STATUS_CE) ce_status.clear(cycle);
        if (data & BC_ERR_STATUS_UE) {
          ue_status.clear(cycle);
          ue_irq_seen = false;
        }
        if (data & (BC_ERR_STATUS_CE | BC_ERR_STATUS_UE)) loc_known = false;
        err_status_cycle = cycle;
        break;
      case cfg::ERR_CE_COUNT:
        ce_count.clear(cycle);
        break;
      case cfg::ERR_UE_COUNT:
        ue_count.clear(cycle);
        break;
      case cfg::DB_DROP_COUNT:
        drop_count.clear(cycle);
        break;
      case cfg::DB_ERR_COUNT:
        db_err_count.clear(cycle);
        break;
      case cfg::REG_ERR_COUNT:
        reg_err_count.clear(cycle);
        break;
      case cfg::REMOTE_DROP_COUNT:
        remote_drop_count.clear(cycle);
        break;
      case cfg::REMOTE_ERR_COUNT:
        remote_err_count.clear(cycle);
        break;
      case cfg::INJECT:
        arm(cycle, data);
        break;
      case cfg::BANK_IDLE:
        bank_idle = data & BC_BANK_IDLE_MASK;
        bank_idle_history.push_back({cycle, bank_idle});
        break;
      case cfg::MOD_PRESCALE:
        previous_prescale = prescale;
        prescale = data & cfg::PRESCALE_MASK;
        prescale_cycle = cycle;
        prescale_history.push_back({cycle, prescale});
        break;
      case cfg::SRAM_READS:
        sram_reads_clear = cycle;
        break;
      case cfg::SRAM_WRITES:
        sram_writes_clear = cycle;
        break;
      default:
        if (remote_en_index(addr) >= 0)
          remote_en_written(apb_setup, cycle, unsigned(remote_en_index(addr)), data);
        break;
    }
  }

  void arm(uint64_t cycle, uint32_t data) {
    const bool was_armed = (inject & BC_INJECT_ARMED) && !inject_zero_seen;
    inject = data & cfg_write_mask(cfg::INJECT);
    inject_zero_seen = false;
    if (was_armed && !injections.empty()) injections.back().stop_cycle = cycle;
    if (!(inject & BC_INJECT_ARMED)) return;
    const Injection injection = Injection::from_register(inject);
    if (injection.bank >= geometry.num_banks || !injection.any()) return;
    InjectRecord record;
    record.injection = injection;
    record.arm_cycle = cycle;
    if (injection.en_double() && !bank_enable_errors[injection.bank]) {
      bank_enable_errors[injection.bank] = true;
      for (const BankStart& start : bank_starts[injection.bank]) start.bound = 0;
      settled_memo.clear();
    }

    // operations that may not have executed when it is armed can take the flip
    for (const BankStart& start : bank_starts[injection.bank]) {
      if (executed_bound(injection.bank, start) < cycle) continue;
      const FileState& state = files[start.file].configs.front().state;
      for (unsigned word = 0; word < geometry.words(); ++word) {
        const bool touched =
            start.op.kind == OpKind::Claim || op_touches_word(start.op, word, state, geometry);
        if (!touched) continue;
        record.rows.insert(geometry.row_of(start.file, word));
        record.words[start.file] |= 1u << word;
      }
    }
    const unsigned singles = (injection.pend_single() ? 1 : 0) + (injection.en_single() ? 1 : 0);
    for (unsigned i = 0; i < singles; ++i) ce_events.push_back(Event{cycle, OPEN, ERROR_LAG});
    if (injection.pend_double() || injection.en_double()) {
      record.ue_event = ue_events.size();
      ue_events.push_back(Event{cycle, OPEN, ERROR_LAG});
    }
    injections.push_back(record);
  }

  void apb_read(uint64_t cycle, uint32_t addr, uint32_t value) {
    switch (addr) {
      case cfg::ID:
        check(value == cfg::ID_VALUE, "config", "ID read 0x%08x", value);
        break;
      case cfg::STATUS: {
        const bool done = value & BC_STATUS_INIT_DONE;
        check((value & ~(BC_STATUS_INIT_DONE | BC_STATUS_SWAP_BUSY | BC_STATUS_REMOTE_BUSY)) == 0,
              "config", "STATUS read 0x%08x", value);
        busy_seen(cycle, (value & cfg::STATUS_SWAP_BUSY) != 0, "STATUS.SWAP_BUSY");
        remote_busy_seen(cycle, (value & cfg::STATUS_REMOTE_BUSY) != 0);
        if (done) {
          check(cycle >= earliest_ready(), "init",
                "STATUS.INIT_DONE read 1 at cycle %" PRIu64 ", reset released at %" PRIu64, cycle,
                release_cycle);
          init_one_seen = true;
        } else {
          check(cycle <= init_end_bound() + 2 && !init_one_seen && first_handshake == OPEN, "init",
                "STATUS.INIT_DONE read 0 at cycle %" PRIu64 ", reset released at %" PRIu64, cycle,
                release_cycle);
          last_init_zero = cycle;
        }
        break;
      }
      case cfg::ERR_CTRL:
        check(value == err_ctrl, "config", "ERR_CTRL read 0x%08x, expected 0x%08x", value, err_ctrl);
        break;
      case cfg::ERR_STATUS: {
        check((value & ~(BC_ERR_STATUS_CE | BC_ERR_STATUS_UE)) == 0, "config",
              "ERR_STATUS read 0x%08x", value);
        const bool ce = value & BC_ERR_STATUS_CE;
        const bool ue = value & BC_ERR_STATUS_UE;
        check(ce ? ce_status.high(cycle) > 0 : ce_status.low(cycle) == 0, "memory error",
              "ERR_STATUS.CE read %d at cycle %" PRIu64, ce, cycle);
        check(ue ? ue_status.high(cycle) > 0 : ue_status.low(cycle) == 0, "memory error",
              "ERR_STATUS.UE read %d at cycle %" PRIu64, ue, cycle);
        if (ce && ce_status.high(cycle) > 0) ce_status.observe(1);
        if (ue && ue_status.high(cycle) > 0) ue_status.observe(1);
        break;
      }
      case cfg::ERR_LOC: {
        const ErrLoc loc = ErrLoc::from_register(value);
        const bool any_possible = ce_status.high(cycle) > 0 || ue_status.high(cycle) > 0;
        const bool any_known = ce_status.low(cycle) > 0 || ue_status.low(cycle) > 0;
        check((value & ~(BC_ERR_LOC_VALUE(~0u, ~0u) | BC_ERR_LOC_ENABLE_WORD | BC_ERR_LOC_DOUBLE |
                         BC_ERR_LOC_VALID)) == 0,
              "memory error", "ERR_LOC read 0x%08x", value);
        if (!loc.valid) {
          check(value == 0 && !any_known && !loc_known, "memory error",
                "ERR_LOC read 0x%08x at cycle %" PRIu64 " while an error is recorded", value, cycle);
          break;
        }
        check(any_possible, "memory error", "ERR_LOC valid (0x%08x) at cycle %" PRIu64
              " with no error possible", value, cycle);
        if (loc_known) {
          check(value == loc_value, "memory error", "ERR_LOC changed from 0x%08x to 0x%08x", loc_value,
                value);
        } else {
          const bool possible = loc_possible(loc);
          check(possible, "memory error",
                "ERR_LOC 0x%08x (bank %u row %u %s %s) matches no injection", value, loc.bank,
                loc.row, loc.enable_word ? "enable" : "pending", loc.double_bit ? "double" : "single");
          loc_known = possible;
          loc_value = value;
        }
        break;
      }
      case cfg::ERR_CE_COUNT:
        check_tally(ce_count, cycle, value, "ERR_CE_COUNT");
        break;
      case cfg::ERR_UE_COUNT:
        check_tally(ue_count, cycle, value, "ERR_UE_COUNT");
        break;
      case cfg::INJECT: {
        const uint32_t fields = inject & ~BC_INJECT_ARMED;
        check((value & ~BC_INJECT_ARMED) == fields, "config", "INJECT read 0x%08x, written 0x%08x", value,
              inject);
        const bool armed = value & BC_INJECT_ARMED;
        if (armed) {
          check((inject & BC_INJECT_ARMED) && !inject_zero_seen, "memory error",
                "INJECT armed again at cycle %" PRIu64 " after it read 0", cycle);
          if (!injections.empty() && injections.back().first_write != OPEN)
            check(cycle <= injections.back().first_write + INJECT_TIMEOUT, "memory error",
                  "INJECT still armed at cycle %" PRIu64 ", after a write to bank %u at %" PRIu64,
                  cycle, injections.back().injection.bank, injections.back().first_write);
        } else if ((inject & BC_INJECT_ARMED) && !inject_zero_seen) {
          inject_zero_seen = true;
          if (!injections.empty()) {
            InjectRecord& record = injections.back();
            const unsigned bank = record.injection.bank;
            // an operation queued before the arming may still be the write that takes the flip
            const bool write_possible = bank_last_start[bank] + QUEUED_WINDOW >= record.arm_cycle;
            check(write_possible, "memory error",
                  "INJECT disarmed at cycle %" PRIu64 " with no operation on bank %u since it was armed",
                  cycle, bank);
            record.landed = true;
            record.stop_cycle = cycle;
          }
        }
        break;
      }
      case cfg::DB_DROP_COUNT:
        check_tally(drop_count, cycle, value, "DB_DROP_COUNT");
        break;
      case cfg::DB_ERR_COUNT:
        check_tally(db_err_count, cycle, value, "DB_ERR_COUNT");
        break;
      case cfg::REG_ERR_COUNT:
        check_tally(reg_err_count, cycle, value, "REG_ERR_COUNT");
        break;
      case cfg::REMOTE_DROP_COUNT:
        check_tally(remote_drop_count, cycle, value, "REMOTE_DROP_COUNT");
        break;
      case cfg::REMOTE_ERR_COUNT:
        check_tally(remote_err_count, cycle, value, "REMOTE_ERR_COUNT");
        break;
      case cfg::BANK_IDLE:
        check(value == bank_idle, "config", "BANK_IDLE read 0x%08x, expected 0x%08x", value,
              bank_idle);
        break;
      case cfg::MOD_PRESCALE:
        check(value == prescale, "config", "MOD_PRESCALE read 0x%08x, expected 0x%08x", value,
              prescale);
        break;
      case cfg::RATE_PRESCALE:
        check(value == rate.prescale(), "limit config",
              "RATE_PRESCALE read 0x%08x, expected 0x%08x", value, rate.prescale());
        break;
      case cfg::BANK_STATUS:
        check_bank_status(cycle, value);
        break;

      case cfg::SRAM_READS:
      case cfg::SRAM_WRITES: {
        const uint64_t cleared = addr == cfg::SRAM_READS ? sram_reads_clear : sram_writes_clear;
        const bool quiet = cleared != OPEN && cleared > init_end_bound() &&
                           last_op_start + SETTLE_CYCLES < cleared && !any_open_ops();
        if (quiet)
          check(value == 0, "power", "%s read %u at cycle %" PRIu64 " with no operation since its clear",
                addr == cfg::SRAM_READS ? "SRAM_READS" : "SRAM_WRITES", value, cycle);
        break;
      }
      default: {
        const int index = remote_en_index(addr);
        if (index < 0) break;
        check(value == remote_en[index], "remote",
              "REMOTE_EN[%d] read 0x%08x at cycle %" PRIu64 ", expected 0x%08x", index, value,
              cycle, remote_en[index]);
        break;
      }
    }
  }

  bool any_open_ops() const {
    for (unsigned bank = 0; bank < geometry.num_banks; ++bank)
      if (bank_open[bank] != 0) return true;
    return !doorbell.writes.empty() || !regport.writes.empty() || !regport.reads.empty() ||
           !remote.writes.empty() || !remote_verdicts.empty();
  }

  void check_bank_status(uint64_t cycle, uint32_t value) {
    const uint32_t banks = (1u << geometry.num_banks) - 1;
    check((value & ~banks) == 0, "power", "BANK_STATUS read 0x%08x", value);
    for (unsigned bank = 0; bank < geometry.num_banks; ++bank) {
      const bool stopped = value & (1u << bank);
      const uint64_t since = std::max(bank_last_start[bank], init_end_bound());
      uint64_t woken = bank_old_start[bank];
      for (const auto& entry : bank_history[bank])
        if (entry.first + BANK_WAKE <= cycle) woken = std::max(woken, entry.second);
      // a bank may stop as early as initialization can end
      const uint64_t idle_from = std::max(woken, earliest_ready());

      // every BANK_IDLE value in force since the last operation may apply
      bool allowed = false;
      bool changed = false;
      for (size_t i = 0; i < bank_idle_history.size(); ++i) {
        const bool later =
            i + 1 < bank_idle_history.size() && bank_idle_history[i + 1].first <= idle_from;
        if (later) continue;
        if (bank_idle_history[i].first > since) changed = true;
        const uint64_t limit = bank_idle_history[i].second;
        allowed = allowed || (limit != 0 && cycle + BANK_SLACK >= idle_from + limit);
      }
      if (stopped) {
        check(allowed, "power",
              "bank %u stopped at cycle %" PRIu64 ", last operation at %" PRIu64 ", BANK_IDLE %u",
              bank, cycle, bank_last_start[bank], bank_idle);
      } else if (!changed && bank_idle != 0 && bank_open[bank] == 0 &&
                 cycle > std::max(since, bank_any_start[bank]) + bank_idle + BANK_STOP_MARGIN) {
        fail("power", "bank %u running at cycle %" PRIu64 ", idle since %" PRIu64 ", BANK_IDLE %u",
             bank, cycle, std::max(since, bank_any_start[bank]), bank_idle);
      }
    }
  }

  // lines
  static bool can_end_window(OpKind kind) {
    switch (kind) {
      case OpKind::Set:
      case OpKind::SetEn:
      case OpKind::Restore:
      case OpKind::Complete:
      case OpKind::ReadPend:
      case OpKind::ReadEn:
      case OpKind::Top:
      case OpKind::ReadThreshold:
      case OpKind::ReadDeliver:
        return false;
      default:
        return true;
    }
  }

  // settings that may apply in this cycle: the current ones, and the previous
  // ones while a write of them may not have taken effect on the line
  std::vector<ModerationSettings> settings_in_force(unsigned file, uint64_t cycle) const {
    std::vector<ModerationSettings> list{settings[file]};
    if (cycle <= settings_cycle[file] + MODERATION_WRITE_CYCLES + LINE_LAG &&
        !(previous_settings[file] == settings[file]))
      list.push_back(previous_settings[file]);
    return list;
  }

  // settings that the window may be compared with in this cycle
  std::vector<ModerationSettings> settings_in_effect(unsigned file, uint64_t cycle) const {
    std::vector<ModerationSettings> list{settings[file]};
    if (cycle <= settings_cycle[file] + MODERATION_WRITE_CYCLES &&
        !(previous_settings[file] == settings[file]))
      list.push_back(previous_settings[file]);
    return list;
  }

  bool moderated(unsigned file, uint64_t cycle) const {
    for (const ModerationSettings& each : settings_in_force(file, cycle))
      if (!each.off()) return true;
    return false;
  }

  // PRESCALE as it stands in a cycle; a write may take a cycle or two to apply
  uint32_t prescale_at(uint64_t cycle) const {
    uint32_t value = 0;
    for (const auto& entry : prescale_history)
      if (entry.first < cycle) value = entry.second;
    return value;
  }

  uint64_t shortest_period(uint64_t from, uint64_t to) const {
    uint64_t shortest = prescale_at(from);
    for (const auto& entry : prescale_history)
      if (entry.first >= from && entry.first <= to)
        shortest = std::min<uint64_t>(shortest, entry.second);
    return shortest + 1;
  }

  uint64_t longest_period(uint64_t cycle) const {
    return std::max(prescale_at(cycle), prescale_at(cycle > 2 ? cycle - 2 : 0)) + uint64_t{1};
  }

  // Cycles from an opening until ticks ticks have surely occurred. A period
  // that runs when MOD_PRESCALE is written ends at its old length, so the
  // first tick may wait for the end of a long period begun before a write.
  uint64_t tick_span(uint64_t opened, unsigned ticks) const {
    uint64_t at = opened + longest_period(opened);
    for (const auto& entry : prescale_history)
      if (entry.first <= opened)
        at = std::max<uint64_t>(at, entry.first + 2 + prescale_at(entry.first) + 1);
    for (unsigned n = 1; n < ticks; ++n) at += longest_period(at);
    return at - opened;
  }

  // Follows the window of a file from both sides. The early side bounds the
  // first cycle at which the file may be released, the late side the cycle
  // by which the line must show a release that is sure.
  void track_window(unsigned file, uint64_t cycle, bool possibly_on) {
    FileTrack& track = files[file];
    const std::vector<ModerationSettings> in_effect = settings_in_effect(file, cycle);
    bool any_off = false;
    unsigned urgency_low = settings[file].urgency;
    for (const ModerationSettings& each : in_effect) {
      any_off = any_off || each.off();
      urgency_low = std::min(urgency_low, each.urgency);
    }

    // closed and plain states of this cycle
    bool open_writes = false;
    bool maybe_closed = track.last_maybe_closed == cycle;
    bool maybe_plain = track.last_maybe_plain == cycle || urgency_low == 0;
    bool maybe_urgent = track.last_maybe_urgent == cycle;
    for (const Config& config : track.configs) {
      const unsigned identity = deliverable_identity(config.state, geometry);
      if (identity == 0) maybe_closed = true;
      if (identity == 0 || identity >= urgency_low) maybe_plain = true;
      if (identity != 0 && identity < settings[file].urgency) maybe_urgent = true;
    }
    unsigned open_low = UINT32_MAX;
    for (const Op& op : track.ops) {
      if (can_end_window(op.op.kind)) maybe_closed = maybe_plain = true;
      if (op_is_read(op.op.kind)) continue;
      open_writes = true;
      if (op.op.kind != OpKind::Set) {
        open_low = 0;
        continue;
      }
      for (const FileOp& variant : variants(op))
        open_low = std::min(open_low, static_cast<unsigned>(variant.data));
    }
    if (maybe_closed) track.last_maybe_closed = cycle;
    if (!possibly_on) track.last_surely_closed = cycle;
    if (!maybe_urgent && !open_writes) track.last_surely_plain = cycle;

    if (maybe_closed) {
      track.steady_from = OPEN;
      track.steady_sets.clear();
      track.opener_due = OPEN;
      track.late_reported = false;
    } else if (track.steady_from == OPEN) {
      track.steady_from = cycle;
    }
    if (maybe_plain)
      track.urgent_from = OPEN;
    else if (track.urgent_from == OPEN)
      track.urgent_from = cycle;

    // sets and closers that have surely executed; one older than the bank
    // history is taken as executed, as line_by() takes a quiet bank as empty
    const unsigned bank = geometry.bank_of(file);
    while (!track.unexecuted.empty() && track.unexecuted.front().start + BANK_RETENTION < cycle)
      track.unexecuted.pop_front();
    const bool sweep = moderated(file, cycle) || cycle % BANK_QUIET == file % BANK_QUIET;
    if (track.last_closer != 0 && track.last_closer_by == OPEN && sweep) {
      std::map<uint64_t, uint64_t> memo;
      track.last_closer_by = line_by(bank, track.last_closer, memo);
    }
    if (!track.unexecuted.empty() && sweep) {
      std::map<uint64_t, uint64_t> memo;
      track.unexecuted.erase(
          std::remove_if(track.unexecuted.begin(), track.unexecuted.end(),
                         [&](const SetMark& mark) {
                           if (cycle < mark.start + LINE_BOUND) return false;
                           const uint64_t by = line_by(bank, mark.uid, memo);
                           return by != OPEN && by <= cycle;
                         }),
          track.unexecuted.end());
    }
    bool earlier = false;
    for (const SetMark& mark : track.unexecuted) {
      earlier = mark.start < cycle;
      if (earlier) break;
    }
    if (!possibly_on && !earlier) {
      track.separated = cycle;
      track.sets_since = 0;
      track.unexecuted.clear();
      track.window_from = OPEN;
    }

    // a set that meets the rescan of a closing claim may keep the old window,
    // so the window is taken as new only after a separation
    if (possibly_on && track.window_from == OPEN) track.window_from = cycle;

    // early side: sets accepted in this cycle cannot count yet
    uint64_t possible = track.sets_since;
    for (auto it = track.unexecuted.rbegin(); it != track.unexecuted.rend(); ++it) {
      if (it->start < cycle) break;
      if (!it->closer) --possible;
    }
    bool maybe = any_off ||
                 (track.window_from != OPEN && track.last_maybe_released >= track.window_from);
    for (const ModerationSettings& each : in_effect) {
      if (maybe) break;
      for (const Config& config : track.configs) {
        if (each.urgency == 0) break;
        const unsigned identity = deliverable_identity(config.state, geometry);
        if (identity != 0 && identity < each.urgency) maybe = true;
      }
      if (maybe_urgent && each.urgency != 0 && each.urgency >= settings[file].urgency) maybe = true;
      if (open_low < each.urgency) maybe = true;
      if (each.count != 0 && possible >= each.count) maybe = true;
      if (each.timer != 0 && track.window_from != OPEN &&
          cycle > track.window_from +
                      (each.timer - 1) * shortest_period(track.window_from, cycle) + 1)
        maybe = true;
    }
    if (maybe) track.last_maybe_released = cycle;
  }

  // a set of this identity would open the window alone
  bool opens_alone(unsigned file, unsigned identity) const {
    for (const Config& config : files[file].configs) {
      const FileState& state = config.state;
      const bool enabled = (state.enable[identity / 64] >> (identity % 64)) & 1;
      if (!enabled || !state.deliver || (state.threshold != 0 && identity >= state.threshold))
        return false;
    }
    return true;
  }

  // The cycle by which COUNT sets that surely count have shown on the line.
  // A set counts surely when it is accepted after the window surely opened,
  // or after the last operation that can close the window (or make a set
  // count that would not have) has shown, when it would open the window alone.
  uint64_t count_due(unsigned file, unsigned count, std::map<uint64_t, uint64_t>& memo) const {
    const FileTrack& track = files[file];
    const unsigned bank = geometry.bank_of(file);
    auto due_of = [&](auto first, auto last, uint64_t after, bool alone) {
      unsigned counted = 0;
      uint64_t due = 0;
      for (auto it = first; it != last && counted < count; ++it) {
        if (it->start <= after || choice_ops.count(it->uid)) continue;
        if (alone && !opens_alone(file, it->identity)) continue;
        const uint64_t by = line_by(bank, it->uid, memo);
        if (by == OPEN) continue;
        due = std::max(due, by);
        ++counted;
      }
      return counted == count ? due : OPEN;
    };
    uint64_t due = due_of(track.steady_sets.begin(), track.steady_sets.end(), 0, false);
    const uint64_t closed = track.last_closer == 0 ? 0 : track.last_closer_by;
    if (closed != OPEN)
      due = std::min(due, due_of(track.recent_sets.begin(), track.recent_sets.end(), closed, true));
    return due;
  }

  // the cycle by which a held file with a steady window must show its
  // release, or OPEN; a MODERATION write shows within LINE_BOUND cycles
  uint64_t release_due(unsigned file) {
    FileTrack& track = files[file];
    if (track.steady_from == OPEN) return OPEN;
    const ModerationSettings& each = settings[file];
    const uint64_t written = settings_cycle[file] + LINE_BOUND;
    const uint64_t compared = geometry.files_per_bank();
    std::map<uint64_t, uint64_t> memo;
    // The bound may still grow while operations ahead are unanswered, and the
    // last one is kept once the opener has left the history. A wired message
    // is made after the end of the cycle in which it was raised, so it may
    // start in the last cycle in which the file was surely closed or plain.
    const uint64_t closed = track.last_surely_closed == 0 ? 0 : track.last_surely_closed - 1;
    const uint64_t fresh = latest_line_by(file, closed, track.steady_from, memo);
    if (fresh != OPEN || track.opener_due == OPEN) track.opener_due = fresh;
    const uint64_t opener = track.opener_due == 0 ? OPEN : track.opener_due;
    uint64_t due = OPEN;
    if (each.off() && opener != OPEN) due = std::max(opener, written);
    if (track.urgent_from != OPEN) {
      const uint64_t plain = track.last_surely_plain == 0 ? 0 : track.last_surely_plain - 1;
      const uint64_t urgent = latest_line_by(file, plain, track.urgent_from, memo);
      if (urgent != OPEN) due = std::min(due, std::max(urgent, written));
    }
    if (each.timer != 0 && opener != OPEN) {
      const uint64_t ticks = opener + tick_span(opener - LINE_BOUND, each.timer) + compared;
      due = std::min(due, std::max(ticks, written + compared));
    }
    if (each.count != 0) {
      const uint64_t counted = count_due(file, each.count, memo);
      if (counted != OPEN) due = std::min(due, std::max(counted, written));
    }
    if (due != OPEN) due += geometry.files_per_bank() - 1;
    return due;
  }

  void check_lines(uint64_t cycle, const uint32_t* irq_words) {
    const bool quiet = cycle >= last_accept + SETTLE_CYCLES;
    for (unsigned file = 0; file < files.size(); ++file) {
      FileTrack& track = files[file];
      const bool line = line_of(irq_words, file);
      bool open_reads = false;
      bool open_writes = false;
      for (const Op& op : track.ops) {
        if (op_is_read(op.op.kind))
          open_reads = true;
        else
          open_writes = true;
      }
      for (const Config& config : track.configs) mark_state(track, config.deliverable, cycle);
      if (open_writes) track.last_maybe_on = track.last_maybe_off = cycle;
      if (open_reads) track.last_maybe_off = cycle;
      track_window(file, cycle, track.last_maybe_on == cycle);

      // the two lines of a swap keep their levels until it ends
      if (cycle <= track.lines_unchecked_until) {
        track.line = line;
        continue;
      }

      if (line && !track.line) {
        check(cycle <= track.last_maybe_on + LINE_LAG, "line glitch",
              "o_irq[%u] (file %u) rose at cycle %" PRIu64 " with nothing deliverable since %" PRIu64,
              file_slot[file], file, cycle, track.last_maybe_on);
        check(cycle <= track.last_maybe_released + LINE_LAG, "moderation",
              "o_irq[%u] (file %u) rose at cycle %" PRIu64
              " with the file held and its best identity not urgent since %" PRIu64,
              file_slot[file], file, cycle, track.last_maybe_released);
      }
      if (!line && track.line)
        check(cycle <= track.last_maybe_off + LINE_LAG, "line glitch",
              "o_irq[%u] (file %u) fell at cycle %" PRIu64 " while deliverable since %" PRIu64,
              file_slot[file], file, cycle, track.last_maybe_off);
      track.line = line;

      const bool held_back = moderated(file, cycle);
      if (held_back) bank_marked[geometry.bank_of(file)] = cycle;
      if (held_back && line && track.release_timed) {
        pass("moderation release");
        track.release_timed = false;
      }
      if (held_back && !line && !track.late_reported) {
        const uint64_t due = release_due(file);
        track.release_timed = due != OPEN;
        if (due != OPEN && cycle >= due) {
          track.late_reported = true;
          track.release_timed = false;
          fail("moderation", "o_irq[%u] (file %u) still low at cycle %" PRIu64
               ", due by %" PRIu64 ", its window surely open since %" PRIu64
               " with %u sets since %" PRIu64 ", MODERATION 0x%08x, PRESCALE %u",
               file_slot[file], file, cycle, due, track.steady_from,
               static_cast<unsigned>(track.sets_since), track.separated,
               settings[file].to_register(), prescale);
        }
      }

      if (!quiet || !track.ops.empty()) continue;
      bool on = false;
      bool off = false;
      for (const Config& config : track.configs) (config.deliverable ? on : off) = true;
      if (held_back && !line && on) continue;
      if (line ? on : off) {
        if (cycle == last_accept + SETTLE_CYCLES) pass("line settled");
        if (on && off && !held_back) {
          std::vector<Config> kept;
          for (const Config& config : track.configs)
            if (config.deliverable == line) kept.push_back(config);
          track.configs = std::move(kept);
          settle_choices(file, cycle);
        }
      } else {
        fail("line settled", "o_irq[%u] (file %u) is %d at cycle %" PRIu64 ", %" PRIu64
             " cycles after the last accepted operation",
             file_slot[file], file, line, cycle, cycle - last_accept);
      }
    }
  }

  // The effect of an operation alone on its file, once no other operation of
  // the file can be ordered around it.
  bool effect_known(const BoundCheck& bound, bool& after) {
    FileTrack& track = files[bound.file];
    const Op* op = find_op(track, bound.uid);
    if (op != nullptr && (op_is_read(op->op.kind) || track.ops.size() != 1)) return false;
    if (op == nullptr && !track.ops.empty()) return false;
    bool first = true;
    for (const Config& config : track.configs) {
      bool value = config.deliverable;
      if (op != nullptr && !contains(config.done, op->uid)) {
        FileState state = config.state;
        apply_op(state, bound.file, op->op, geometry);
        value = is_deliverable(state, geometry);
      }
      if (!first && value != after) return false;
      after = value;
      first = false;
    }
    return true;
  }

  void check_bounds(uint64_t cycle, const uint32_t* irq_words) {
    std::vector<BoundCheck> kept;
    for (BoundCheck& bound : bound_checks) {
      const unsigned file = bound.file;
      const unsigned bank = geometry.bank_of(file);
      const bool line = line_of(irq_words, file);
      if (cycle <= files[file].lines_unchecked_until) continue;

      // the line must show the change in the outputs after edge start + 16,
      // later by one cycle for each file of the bank that a release, a
      // MODERATION write or a swap may have marked without an operation
      uint64_t due = bound.start + LINE_BOUND + 1;
      if (bank_marked[bank] != 0 && bank_marked[bank] + LINE_LAG >= bound.start)
        due += geometry.files_per_bank() - 1;
      if (!bound.known) {
        bool after = false;
        if (effect_known(bound, after)) {
          bound.known = true;
          bound.after = after;
        } else if (!files[file].ops.empty() && find_op(files[file], bound.uid) == nullptr) {
          continue;
        }
      }
      if (bound.known && bound.seen == OPEN && line == bound.after) bound.seen = cycle;
      if (cycle < due) {
        kept.push_back(bound);
        continue;
      }

      // another operation of the bank before or during the bound lifts it
      uint64_t next_other = OPEN;
      bool quiet_before = true;
      for (const BankStart& start : bank_starts[bank]) {
        if (start.uid == bound.uid) continue;
        if (start.start < bound.start && start.start + BANK_QUIET >= bound.start) quiet_before = false;
        if (start.start >= bound.start && start.start <= due) next_other = std::min(next_other, start.start);
      }
      if (!quiet_before || !bound.known) continue;
      const bool rising = bound.after && !bound.before && bound.doorbell &&
                          !moderated(file, bound.start);
      const bool falling = !bound.after;
      if (!rising && !falling) continue;
      const uint64_t limit = next_other == OPEN ? due : std::min(due, next_other + 1);
      if (bound.seen != OPEN && bound.seen <= limit) {
        pass("line bound");
      } else if (next_other == OPEN) {
        fail("line bound", "o_irq[%u] still %s at cycle %" PRIu64 ", 16 cycles after %s at %" PRIu64,
             file, rising ? "low" : "high", cycle,
             rising ? "a doorbell made the file deliverable" : "an operation left nothing deliverable",
             bound.start);
      }
    }
    bound_checks = std::move(kept);
    for (unsigned bank = 0; bank < bank_starts.size(); ++bank) {
      auto& starts = bank_starts[bank];
      auto& lingering = bank_lingering[bank];
      while (!lingering.empty() && lingering.begin()->first + BANK_RETENTION < cycle)
        lingering.erase(lingering.begin());
      while (!starts.empty() && starts.front().start + BANK_RETENTION < cycle) {
        const BankStart& front = starts.front();
        std::map<uint64_t, uint64_t> memo;
        bool final = true;
        const uint64_t by = front.wired ? settled_by(bank, front, memo, final)
                                        : line_by(bank, front.uid, memo);
        if (by == OPEN || by > cycle) lingering.emplace(by, wait_cost(bank, front.op));
        settled_memo.erase(front.uid);
        bank_popped[bank] = std::max(bank_popped[bank], front.start + 1);
        starts.pop_front();
      }
    }
  }

  void check_err_irq(uint64_t cycle, bool err_irq) {
    const bool settled = cycle > err_ctrl_cycle + IRQ_LAG && cycle > err_status_cycle + IRQ_LAG;
    if (!settled) return;
    if (err_ctrl == 0) {
      check(!err_irq, "memory error", "o_err_irq high at cycle %" PRIu64 " with ERR_CTRL 0", cycle);
      return;
    }

    // a THROTTLED bit reaches the output a few cycles after a read could see it
    bool throttle_may = false;
    bool throttle_must = false;
    if (err_ctrl & BC_ERR_CTRL_THROTTLE_IRQ) {
      for (unsigned port = 0; port < LIMIT_PORTS; ++port) {
        for (unsigned limiter = 0; limiter < NUM_LIMITERS; ++limiter) {
          throttle_may = throttle_may || throttled_may(port, limiter, cycle, IRQ_LAG);
          throttle_must = throttle_must || throttled_must(port, limiter, cycle, IRQ_LAG);
        }
      }
    }
    const bool ue_enabled = (err_ctrl & BC_ERR_CTRL_UE_IRQ) != 0;
    if (err_irq) {
      if (ue_enabled && !ue_irq_seen && !throttle_may) {
        check(ue_status.high(cycle) > 0, "memory error",
              "o_err_irq rose at cycle %" PRIu64 " with no double-bit error possible", cycle);
        ue_status.observe(1);
        ue_irq_seen = true;
      } else if (!ue_irq_seen) {
        check(throttle_may || (ue_enabled && ue_status.high(cycle) > 0), "throttled",
              "o_err_irq high at cycle %" PRIu64
              " with no THROTTLED bit and no double-bit error possible",
              cycle);
      }
    } else {
      check(!ue_enabled || ue_status.low(cycle) == 0, "memory error",
            "o_err_irq low at cycle %" PRIu64 " with ERR_STATUS.UE set", cycle);
      check(!throttle_must, "throttled",
            "o_err_irq low at cycle %" PRIu64 " with ERR_CTRL.THROTTLE_IRQ and a THROTTLED bit set",
            cycle);
    }
  }

  void end_cycle(uint64_t cycle, bool rst_n, const uint32_t* irq_words, bool err_irq) {
    current_cycle = cycle;
    if (!rst_n) {
      if (handshakes_this_cycle != 0 && handshake_cycle == cycle)
        fail("reset", "transfer accepted at cycle %" PRIu64 " during reset", cycle);
      bool lines_low = true;
      for (unsigned word = 0; word < (geometry.files() + 31) / 32; ++word) {
        uint32_t mask = ~0u;
        if (word * 32 + 32 > geometry.files()) mask = (1u << (geometry.files() % 32)) - 1;
        lines_low = lines_low && (irq_words[word] & mask) == 0;
      }
      // outputs settle at the first edge of a synchronous reset
      if (in_reset)
        check(lines_low && !err_irq, "reset", "o_irq or o_err_irq high at cycle %" PRIu64 " in reset",
              cycle);
      if (!in_reset) clear_state();
      reset_seen = true;
      in_reset = true;
      handshakes_this_cycle = 0;
      return;
    }
    handshakes_this_cycle = 0;
    if (in_reset) {
      in_reset = false;
      release_cycle = cycle;
      last_accept = cycle;
      err_ctrl_cycle = err_status_cycle = cycle;
      for (FileTrack& track : files) track.last_maybe_off = cycle;
    }
    if (!reset_seen) return;

    for (WriteTxn& txn : remote.writes)
      if (txn.check_waiting) check_remote(txn);
    rate.clock(cycle, qacceptn);
    qacceptn = true;
    for (const Ended& each : ended) finish_read(each.file, each.uid, cycle);
    ended.clear();
    if (cycle >= REMOTE_VERDICT_WAIT) judge_remote_until(cycle - REMOTE_VERDICT_WAIT);
    apply_swap(cycle);
    for (unsigned file = 0; file < files.size(); ++file) {
      if (!files[file].ops.empty()) fold(file, cycle);
    }
    check_lines(cycle, irq_words);
    check_bounds(cycle, irq_words);
    check_err_irq(cycle, err_irq);
    for (Port port : {Port::Doorbell, Port::Remote})
      rate.horizon(limit_port(port), limit_horizon(port, cycle));
  }

  void power_ports(uint64_t cycle, bool qreqn, bool qacceptn, bool qdeny, bool qactive,
                   bool any_valid, bool any_wake) {
    if (in_reset || !reset_seen) {
      if (in_reset)
        check(qacceptn && !qdeny && !qactive && !any_wake, "power ports",
            "Q-Channel or wake outputs active in reset at cycle %" PRIu64, cycle);
      power_sampled = false;
    } else {
      check(qacceptn, "power ports", "o_qacceptn low at cycle %" PRIu64, cycle);
      check(!any_wake, "power ports", "o_wake_req high at cycle %" PRIu64, cycle);
      if (power_sampled) {
        check(qdeny == !previous_qreqn, "power ports",
              "o_qdeny %d at cycle %" PRIu64 " after i_qreqn %d", qdeny, cycle, previous_qreqn);
        check(qactive == any_valid || qactive == previous_bus_active, "power ports",
              "o_qactive %d at cycle %" PRIu64 " with valid inputs %d", qactive, cycle, any_valid);
      }
      power_sampled = true;
    }
    previous_qreqn = qreqn;
    previous_bus_active = any_valid;
  }

  uint64_t wired_set(uint64_t cycle, unsigned file, unsigned identity) {
    last_accept = std::max(last_accept, cycle);
    if (file >= files.size() || identity == 0 || identity >= geometry.num_ids) return 0;
    const FileOp op{OpKind::Set, identity / 64, identity};
    return create_op(file, op, Chain::Wired, cycle, cycle, false);
  }

  void wired_settled(unsigned file, uint64_t uid, uint64_t cycle) {
    last_accept = std::max(last_accept, cycle);
    if (file >= files.size()) return;
    Op* op = find_op(files[file], uid);
    if (op == nullptr || op->end != OPEN) return;
    if (op->merged) {
      for (const Op& twin : files[file].ops) {
        const bool earlier = twin.earliest < op->earliest ||
                             (twin.earliest == op->earliest && twin.uid < op->uid);
        if (!twin.merged || twin.end != OPEN || !earlier || twin.op.data != op->op.data ||
            twin.injections != op->injections)
          continue;
        fail("capacity",
             "file %u: a wired set of identity %" PRIu64 " settled at cycle %" PRIu64
             " before an earlier one whose states were merged with it",
             file, op->op.data, cycle);
        break;
      }
    }
    op->end = cycle;
    note_answered(file, *op);
    note_end(file, uid, cycle);
  }

  void finish(uint64_t cycle) {
    check(reset_seen, "finish", "no reset seen by cycle %" PRIu64, cycle);
    judge_remote_until(OPEN);
    for (Port port : {Port::Doorbell, Port::Remote})
      rate.horizon(limit_port(port), limit_horizon(port, cycle));
    const size_t open = doorbell.writes.size() + regport.writes.size() + regport.reads.size() +
                        doorbell.reads.size() + remote.writes.size() + remote.reads.size();
    check(open == 0, "finish", "%zu transactions without a response at cycle %" PRIu64, open, cycle);
    check(doorbell.early_beats.empty() && regport.early_beats.empty() &&
              remote.early_beats.empty(),
          "finish",
          "write data without an address at cycle %" PRIu64, cycle);
    check(!capacity_exceeded, "finish", "the ordering search ran out of room, some reads were not checked");
  }
};

Scoreboard::Scoreboard(const Geometry& geometry) : impl_(std::make_unique<Impl>(geometry)) {}
Scoreboard::~Scoreboard() = default;

void Scoreboard::aw(Port port, uint64_t cycle, uint32_t id, uint32_t addr, unsigned len,
                    unsigned size, unsigned burst, unsigned device) {
  impl_->on_aw(port, cycle, id, AddrPhase{addr, len, size, burst}, device);
}

void Scoreboard::w(Port port, uint64_t cycle, uint64_t data, uint32_t strb, bool) {
  impl_->on_w(port, cycle, data, strb);
}

void Scoreboard::b(Port port, uint64_t cycle, uint32_t id, unsigned resp) {
  impl_->on_b(port, cycle, id, resp);
}

void Scoreboard::ar(Port port, uint64_t cycle, uint32_t id, uint32_t addr, unsigned len,
                    unsigned size, unsigned burst) {
  impl_->on_ar(port, cycle, id, AddrPhase{addr, len, size, burst});
}

void Scoreboard::r(Port port, uint64_t cycle, uint32_t id, uint64_t data, unsigned resp,
                   bool last) {
  impl_->on_r(port, cycle, id, data, resp, last);
}

void Scoreboard::apb(uint64_t cycle, bool write, uint32_t addr, uint32_t wdata, uint32_t rdata,
                     bool slverr, uint64_t setup) {
  impl_->on_apb(cycle, write, addr, wdata, rdata, slverr, setup);
}

void Scoreboard::end_cycle(uint64_t cycle, bool rst_n, const uint32_t* irq_words, bool err_irq) {
  impl_->end_cycle(cycle, rst_n, irq_words, err_irq);
}

void Scoreboard::q_channel(bool qacceptn) { impl_->qacceptn = qacceptn; }

const RateModel& Scoreboard::rate() const { return impl_->rate; }

void Scoreboard::power_ports(uint64_t cycle, bool qreqn, bool qacceptn, bool qdeny, bool qactive,
                             bool any_valid_or_select, bool any_wake_req) {
  impl_->power_ports(cycle, qreqn, qacceptn, qdeny, qactive, any_valid_or_select, any_wake_req);
}

bool Scoreboard::file_known(unsigned file) const {
  const FileTrack& track = impl_->files.at(file);
  return track.configs.size() == 1 && track.ops.empty();
}

FileState Scoreboard::expected_file(unsigned file) const {
  return impl_->files.at(file).configs.front().state;
}

std::vector<FileState> Scoreboard::possible_files(unsigned file) const {
  std::vector<FileState> states;
  for (const Config& config : impl_->files.at(file).configs) states.push_back(config.state);
  return states;
}

uint64_t Scoreboard::earliest_ready_cycle() const { return impl_->earliest_ready(); }

bool Scoreboard::transactions_open() const {
  const Impl& impl = *impl_;
  return !impl.doorbell.writes.empty() || !impl.doorbell.reads.empty() ||
         !impl.remote.writes.empty() || !impl.remote.reads.empty() ||
         !impl.regport.writes.empty() || !impl.regport.reads.empty();
}

void Scoreboard::finish(uint64_t cycle) { impl_->finish(cycle); }

uint64_t Scoreboard::wired_set(uint64_t cycle, unsigned file, unsigned identity) {
  return impl_->wired_set(cycle, file, identity);
}

void Scoreboard::wired_settled(unsigned file, uint64_t uid, uint64_t cycle) {
  impl_->wired_settled(file, uid, cycle);
}

uint64_t Scoreboard::wired_target(unsigned file, uint64_t uid, unsigned other_file,
                                  unsigned identity, uint64_t cycle) {
  return impl_->wired_target(file, uid, other_file, identity, cycle);
}

void Scoreboard::wired_offered(unsigned file, uint64_t uid, uint64_t cycle) {
  impl_->wired_offered(file, uid, cycle);
}

void Scoreboard::wired_droppable(unsigned file, uint64_t uid, uint64_t cycle) {
  impl_->wired_droppable(file, uid, cycle);
}

uint64_t Scoreboard::wired_maybe(uint64_t cycle, unsigned file, unsigned identity) {
  return impl_->wired_maybe(cycle, file, identity);
}

void Scoreboard::set_cfg_monitor(CfgMonitor* monitor) { impl_->monitor = monitor; }

uint64_t Scoreboard::remote_register_checks() const { return impl_->remote_register_checks; }

uint64_t Scoreboard::limit_register_checks() const { return impl_->limit_register_checks; }

unsigned Scoreboard::file_in_slot(unsigned slot) const { return impl_->map_slot(slot); }

unsigned Scoreboard::slot_of(unsigned file) const { return impl_->file_slot.at(file); }

ModerationSettings Scoreboard::moderation(unsigned file) const { return impl_->settings.at(file); }

bool Scoreboard::passed() const { return impl_->total_failures == 0 && impl_->total_checks > 0; }
uint64_t Scoreboard::checks() const { return impl_->total_checks; }
uint64_t Scoreboard::mismatches() const { return impl_->total_failures; }

std::string Scoreboard::summary() const {
  std::ostringstream text;
  text << "scoreboard: " << impl_->total_checks << " checks, " << impl_->total_failures
       << " mismatches\n";
  for (const auto& entry : impl_->checks) {
    auto failed = impl_->failures.find(entry.first);
    text << "  " << entry.first << ": " << entry.second << " checked";
    if (failed != impl_->failures.end()) text << ", " << failed->second << " failed";
    text << "\n";
  }
  const RateModel& rate = impl_->rate;
  const size_t judged =
      rate.outcomes(LimitPort::Doorbell).size() + rate.outcomes(LimitPort::Remote).size();
  if (judged != 0 || rate.token_reads_judged() != 0)
    text << "  rate model: " << judged << " doorbells and " << rate.token_reads_judged()
         << " token reads judged, states folded " << rate.folds() << " times\n";
  return text.str();
}

void Scoreboard::set_log(FILE* log, unsigned max_messages) {
  impl_->log = log;
  impl_->max_messages = max_messages;
}

const Geometry& Scoreboard::geometry() const { return impl_->geometry; }

}  // namespace bc
