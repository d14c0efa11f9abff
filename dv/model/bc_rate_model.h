#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "bc_regs.h"

namespace bc {

constexpr unsigned NUM_LIMITERS = BC_NUM_LIMITERS;
constexpr unsigned LIMIT_PORTS = 2;
constexpr unsigned MAX_BURST = 0x3FF;
constexpr unsigned MAX_RATE = 0xFF;
constexpr uint64_t THROTTLE_LAG = 4;

enum class LimitPort : uint8_t { Doorbell = 0, Remote = 1 };

const char* limit_port_name(LimitPort port);
uint32_t limit_base(LimitPort port);

struct LimiterFields {
  uint16_t value = 0;
  uint16_t mask = 0;
  bool enable = false;
  unsigned rate = 0;
  unsigned burst = 0;

  bool matches(unsigned device) const { return enable && ((device ^ value) & mask) == 0; }
  uint32_t match_register() const { return BC_LIMIT_MATCH_VALUE(value, mask); }
  uint32_t cfg_register() const;
  void set_match(uint32_t data);
  void set_cfg(uint32_t data);
};

// A register of a limiter window, or kind None for an unmapped address.
struct LimitDecode {
  enum Kind : uint8_t { None, Match, Cfg, Tokens, Throttled, ThrottleCount } kind = None;
  LimitPort port = LimitPort::Doorbell;
  unsigned limiter = 0;
};

bool in_limit_window(uint32_t addr);
LimitDecode decode_limit(uint32_t addr);

// what the model allowed for one doorbell that would set, and what the design did
struct DoorbellOutcome {
  LimitPort port = LimitPort::Doorbell;
  unsigned file = 0;
  unsigned identity = 0;
  uint16_t device = 0;
  uint64_t addr_cycle = 0;
  uint64_t earliest_check = 0;
  uint64_t resp_cycle = 0;
  // limiters that may have been its hit limiter, bit l for limiter l
  uint32_t limiters = 0;
  bool may_unlimited = false;
  bool may_pass = false;
  bool may_throttle = false;
  // a SLVERR of a remote doorbell whose file may also have been closed
  bool may_refuse = false;
  // the design's answer, SLVERR taken as a throttle
  bool throttled = false;
  bool allowed = true;

  bool exact() const { return (may_pass || may_unlimited) != may_throttle; }
  bool ambiguous() const { return (may_pass || may_unlimited) && may_throttle; }
};

struct LimiterTally {
  uint64_t passes = 0;
  uint64_t throttles = 0;
  uint64_t ambiguous = 0;
};

// Token buckets of the two doorbell ports. The check cycle of a doorbell is
// not seen at the ports, so the model keeps every token state that the
// specification allows, one for each possible cycle of the last check of the
// port. The states are narrowed by each response, which arrive in address
// order and so in check order.
class RateModel {
 public:
  RateModel();

  // reset, and each clock edge after it with o_qacceptn as seen in the cycle
  void reset();
  void clock(uint64_t cycle, bool qacceptn);

  // configuration writes that complete in cycle
  void prescale_write(uint64_t cycle, uint32_t value);
  void match_write(LimitPort port, unsigned limiter, uint64_t cycle, uint32_t value);
  void cfg_write(LimitPort port, unsigned limiter, uint64_t cycle, uint32_t value);
  uint32_t prescale() const { return prescale_; }
  const LimiterFields& fields(LimitPort port, unsigned limiter) const;

  // the limiters that may be the hit limiter of a doorbell of device that is
  // paired in from or later, under the fields written so far
  uint32_t hit_candidates(LimitPort port, unsigned device, uint64_t from) const;

  // The answer of a doorbell that would set, in address order of its port.
  // earliest_check is the cycle after the later of its address and data
  // handshakes. may_refuse marks a remote doorbell whose file may have been
  // closed, whose SLVERR may then be a refusal that took no token.
  const DoorbellOutcome& answer(LimitPort port, unsigned file, unsigned identity,
                                unsigned device, uint64_t addr_cycle, uint64_t earliest_check,
                                uint64_t resp_cycle, bool slverr, bool may_refuse = false);

  // No doorbell of the port that is not yet answered can be checked before
  // cycle horizon. Token reads before it are then judged.
  void horizon(LimitPort port, uint64_t cycle);

  // a LIMIT_TOKENS read that completes in cycle, judged once its cycle is settled
  void tokens_read(LimitPort port, unsigned limiter, uint64_t cycle, uint32_t value);
  // token counts allowed at the start of cycle, from the states kept now
  void token_bounds(LimitPort port, unsigned limiter, uint64_t cycle, unsigned& low,
                    unsigned& high) const;

  // judgements of responses and token reads: category, result and message
  std::function<void(const char*, bool, const std::string&)> report;

  // queries for tests
  const std::vector<DoorbellOutcome>& outcomes(LimitPort port) const;
  const DoorbellOutcome* outcome_at(LimitPort port, uint64_t resp_cycle) const;
  LimiterTally tally(LimitPort port, unsigned limiter) const;
  uint64_t ticks() const { return tick_count_; }
  uint64_t token_reads_judged() const { return reads_judged_; }
  size_t states(LimitPort port) const;
  // times the states of a port were folded into bounds to keep them few
  uint64_t folds() const { return folds_; }

 private:
  struct Write {
    uint64_t cycle = 0;
    LimiterFields fields;
    bool cfg = false;
  };
  struct World {
    uint64_t last_check = 0;
    std::array<uint16_t, NUM_LIMITERS> low{};
    std::array<uint16_t, NUM_LIMITERS> high{};
  };
  struct PendingRead {
    unsigned limiter = 0;
    uint64_t cycle = 0;
    uint32_t value = 0;
    std::vector<bool> seen;
  };
  struct PortModel {
    std::array<std::vector<Write>, NUM_LIMITERS> writes;
    std::vector<World> worlds;
    std::deque<PendingRead> reads;
    std::vector<DoorbellOutcome> outcomes;
    std::array<LimiterTally, NUM_LIMITERS> tallies{};
  };

  PortModel& port_model(LimitPort port) { return ports_[static_cast<unsigned>(port)]; }
  const PortModel& port_model(LimitPort port) const { return ports_[static_cast<unsigned>(port)]; }
  const LimiterFields& fields_at(const PortModel& model, unsigned limiter, uint64_t cycle) const;
  int hit_limiter(const PortModel& model, unsigned device, uint64_t paired) const;
  bool is_tick(uint64_t cycle) const;
  bool any_event(const PortModel& model, uint64_t from, uint64_t to) const;
  void end_of_cycle(const PortModel& model, uint64_t cycle, World& world, int take) const;
  void advance(const PortModel& model, World& world, uint64_t to) const;
  void note_reads(PortModel& model, const World& world, uint64_t next_check);
  void judge_reads(PortModel& model, uint64_t horizon);
  void compact(PortModel& model);
  void prune_history();

  std::array<PortModel, LIMIT_PORTS> ports_;
  uint32_t prescale_ = 0;
  uint32_t previous_prescale_ = 0;
  uint64_t prescale_cycle_ = UINT64_MAX;
  uint32_t count_ = 0;
  uint32_t last_period_ = 0;
  bool counting_ = false;
  bool last_qacceptn_ = true;
  uint64_t last_cycle_ = 0;
  uint64_t tick_count_ = 0;
  uint64_t reads_judged_ = 0;
  uint64_t folds_ = 0;
  // ticks and quiescence fills in cycle order, kept while a state may need them
  std::deque<uint64_t> ticks_;
  std::deque<uint64_t> fills_;
};

}  // namespace bc
