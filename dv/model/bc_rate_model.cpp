#include "bc_rate_model.h"

#include <algorithm>
#include <bitset>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <map>
#include <set>
#include <tuple>

namespace bc {

namespace {

constexpr uint64_t NONE = UINT64_MAX;
// states of one port kept before those with the same last check are folded
constexpr size_t MAX_WORLDS = 1024;

std::string format(const char* text, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char* text, ...) {
  char buffer[320];
  va_list args;
  va_start(args, text);
  std::vsnprintf(buffer, sizeof buffer, text, args);
  va_end(args);
  return buffer;
}

}  // namespace

const char* limit_port_name(LimitPort port) {
  return port == LimitPort::Remote ? "remote doorbell port" : "doorbell port";
}

uint32_t limit_base(LimitPort port) {
  return port == LimitPort::Remote ? BC_RD_LIMIT_BASE : BC_DB_LIMIT_BASE;
}

uint32_t LimiterFields::cfg_register() const {
  return (enable ? BC_LIMIT_ENABLE : 0) | BC_LIMIT_RATE(rate) | BC_LIMIT_BURST(burst);
}

void LimiterFields::set_match(uint32_t data) {
  value = static_cast<uint16_t>(data & BC_DEVICE_ID_MASK);
  mask = static_cast<uint16_t>((data >> 16) & BC_DEVICE_ID_MASK);
}

void LimiterFields::set_cfg(uint32_t data) {
  enable = (data & BC_LIMIT_ENABLE) != 0;
  rate = (data >> 8) & MAX_RATE;
  burst = (data >> 16) & MAX_BURST;
}

bool in_limit_window(uint32_t addr) {
  return (addr >= BC_DB_LIMIT_BASE && addr < BC_DB_LIMIT_BASE + 0x400) ||
         (addr >= BC_RD_LIMIT_BASE && addr < BC_RD_LIMIT_BASE + 0x400);
}

LimitDecode decode_limit(uint32_t addr) {
  LimitDecode decode;
  if (!in_limit_window(addr) || (addr & 3) != 0) return decode;
  decode.port = addr >= BC_RD_LIMIT_BASE ? LimitPort::Remote : LimitPort::Doorbell;
  const uint32_t offset = addr - limit_base(decode.port);
  decode.limiter = (offset & 0x7F) / 4;
  if (offset < 0x080)
    decode.kind = LimitDecode::Match;
  else if (offset < 0x100)
    decode.kind = LimitDecode::Cfg;
  else if (offset < 0x180)
    decode.kind = LimitDecode::Tokens;
  else if (offset == 0x180)
    decode.kind = LimitDecode::Throttled;
  else if (offset == 0x184)
    decode.kind = LimitDecode::ThrottleCount;
  if (decode.kind == LimitDecode::Throttled || decode.kind == LimitDecode::ThrottleCount)
    decode.limiter = 0;
  return decode;
}

RateModel::RateModel() { reset(); }

void RateModel::reset() {
  for (PortModel& model : ports_) {
    for (auto& writes : model.writes) writes.clear();
    model.worlds.assign(1, World{});
    model.reads.clear();
  }
  prescale_ = 0;
  previous_prescale_ = 0;
  prescale_cycle_ = NONE;
  count_ = 0;
  counting_ = false;
  last_qacceptn_ = true;
  ticks_.clear();
  fills_.clear();
}

void RateModel::clock(uint64_t cycle, bool qacceptn) {
  // the count of this cycle follows from the edge that ended the last one
  if (!counting_) {
    count_ = 0;
    counting_ = true;
  } else if (prescale_cycle_ == last_cycle_ || count_ == last_period_) {
    count_ = 0;
  } else {
    ++count_;
  }
  const uint32_t period = prescale_cycle_ == cycle ? previous_prescale_ : prescale_;
  if (count_ == period) {
    ticks_.push_back(cycle);
    ++tick_count_;
  }
  last_period_ = period;

  // the fill lands at the edge that raises o_qacceptn, which closes the last cycle
  if (qacceptn && !last_qacceptn_) fills_.push_back(last_cycle_);
  last_qacceptn_ = qacceptn;
  last_cycle_ = cycle;
}

void RateModel::prescale_write(uint64_t cycle, uint32_t value) {
  previous_prescale_ = prescale_;
  prescale_ = value & BC_RATE_PRESCALE_MASK;
  prescale_cycle_ = cycle;
}

void RateModel::match_write(LimitPort port, unsigned limiter, uint64_t cycle, uint32_t value) {
  PortModel& model = port_model(port);
  Write write;
  write.cycle = cycle;
  write.fields = fields(port, limiter);
  write.fields.set_match(value);
  model.writes[limiter].push_back(write);
}

void RateModel::cfg_write(LimitPort port, unsigned limiter, uint64_t cycle, uint32_t value) {
  PortModel& model = port_model(port);
  Write write;
  write.cycle = cycle;
  write.fields = fields(port, limiter);
  write.fields.set_cfg(value);
  write.cfg = true;
  model.writes[limiter].push_back(write);
}

const LimiterFields& RateModel::fields(LimitPort port, unsigned limiter) const {
  static const LimiterFields reset_fields;
  const auto& writes = port_model(port).writes[limiter];
  return writes.empty() ? reset_fields : writes.back().fields;
}

// the fields that apply in cycle, those of writes that completed before it
const LimiterFields& RateModel::fields_at(const PortModel& model, unsigned limiter,
                                          uint64_t cycle) const {
  static const LimiterFields reset_fields;
  const auto& writes = model.writes[limiter];
  for (auto write = writes.rbegin(); write != writes.rend(); ++write)
    if (write->cycle < cycle) return write->fields;
  return reset_fields;
}

int RateModel::hit_limiter(const PortModel& model, unsigned device, uint64_t paired) const {
  for (unsigned limiter = 0; limiter < NUM_LIMITERS; ++limiter)
    if (fields_at(model, limiter, paired).matches(device)) return static_cast<int>(limiter);
  return -1;
}

uint32_t RateModel::hit_candidates(LimitPort port, unsigned device, uint64_t from) const {
  const PortModel& model = port_model(port);
  uint32_t mask = 0;
  auto add = [&](uint64_t paired) {
    const int hit = hit_limiter(model, device, paired);
    if (hit >= 0) mask |= 1u << hit;
  };
  add(from);
  for (unsigned limiter = 0; limiter < NUM_LIMITERS; ++limiter)
    for (const Write& write : model.writes[limiter])
      if (write.cycle >= from) add(write.cycle + 1);
  return mask;
}

bool RateModel::is_tick(uint64_t cycle) const {
  return std::binary_search(ticks_.begin(), ticks_.end(), cycle);
}

// a tick, a fill or a configuration fill of the port in a cycle from..to
bool RateModel::any_event(const PortModel& model, uint64_t from, uint64_t to) const {
  if (from > to) return false;
  auto tick = std::lower_bound(ticks_.begin(), ticks_.end(), from);
  if (tick != ticks_.end() && *tick <= to) return true;
  auto fill = std::lower_bound(fills_.begin(), fills_.end(), from);
  if (fill != fills_.end() && *fill <= to) return true;
  for (const auto& writes : model.writes)
    for (const Write& write : writes)
      if (write.cfg && write.cycle + 1 >= from && write.cycle + 1 <= to) return true;
  return false;
}

// the token counts at the end of cycle, with take the limiter that a
// doorbell took a token of in it, or -1
void RateModel::end_of_cycle(const PortModel& model, uint64_t cycle, World& world,
                             int take) const {
  const bool tick = is_tick(cycle);
  const bool fill = std::binary_search(fills_.begin(), fills_.end(), cycle);
  for (unsigned limiter = 0; limiter < NUM_LIMITERS; ++limiter) {
    const unsigned taken = static_cast<int>(limiter) == take ? 1 : 0;
    unsigned low = world.low[limiter];
    unsigned high = world.high[limiter];
    const Write* config = nullptr;
    for (const Write& write : model.writes[limiter])
      if (write.cfg && write.cycle + 1 == cycle) config = &write;
    if (config != nullptr) {
      low = high = config->fields.burst;
    } else if (tick) {
      const LimiterFields& now = fields_at(model, limiter, cycle);
      low = std::min(now.burst, low - taken + now.rate);
      high = std::min(now.burst, high - taken + now.rate);
    } else {
      low -= taken;
      high -= taken;
    }
    if (fill && fields_at(model, limiter, cycle + 1).enable)
      low = high = fields_at(model, limiter, cycle + 1).burst;
    world.low[limiter] = static_cast<uint16_t>(low);
    world.high[limiter] = static_cast<uint16_t>(high);
  }
}

// the token counts at the end of cycle to, with no take after the last check
void RateModel::advance(const PortModel& model, World& world, uint64_t to) const {
  if (to <= world.last_check) return;
  std::set<uint64_t> events;
  for (auto tick = std::upper_bound(ticks_.begin(), ticks_.end(), world.last_check);
       tick != ticks_.end() && *tick <= to; ++tick)
    events.insert(*tick);
  for (auto fill = std::upper_bound(fills_.begin(), fills_.end(), world.last_check);
       fill != fills_.end() && *fill <= to; ++fill)
    events.insert(*fill);
  for (const auto& writes : model.writes)
    for (const Write& write : writes)
      if (write.cfg && write.cycle + 1 > world.last_check && write.cycle + 1 <= to)
        events.insert(write.cycle + 1);
  for (uint64_t cycle : events) end_of_cycle(model, cycle, world, -1);
  world.last_check = to;
}

const DoorbellOutcome& RateModel::answer(LimitPort port, unsigned file, unsigned identity,
                                         unsigned device, uint64_t addr_cycle,
                                         uint64_t earliest_check, uint64_t resp_cycle,
                                         bool slverr, bool may_refuse) {
  PortModel& model = port_model(port);
  DoorbellOutcome outcome;
  outcome.port = port;
  outcome.file = file;
  outcome.identity = identity;
  outcome.device = static_cast<uint16_t>(device);
  outcome.addr_cycle = addr_cycle;
  outcome.earliest_check = earliest_check;
  outcome.resp_cycle = resp_cycle;
  outcome.throttled = slverr;
  // a response in the cycle after the handshakes leaves no cycle for the
  // check, which is then taken as the earliest
  const uint64_t last = std::max(resp_cycle - 1, earliest_check);

  // Cycles at which the token counts or the hit limiter change. Between
  // them a later check gives the same state with a later last check, which
  // the earlier one covers.
  std::set<uint64_t> marks;
  for (uint64_t tick : ticks_) marks.insert({tick, tick + 1});
  for (uint64_t fill : fills_) marks.insert({fill, fill + 1});
  for (const auto& writes : model.writes)
    for (const Write& write : writes) marks.insert({write.cycle + 1, write.cycle + 2});

  // the states that fit the answer, and those that follow from it if none does
  std::vector<World> consistent;
  std::vector<World> every;
  for (const World& world : model.worlds) {
    const uint64_t first = std::max(earliest_check, world.last_check + 1);
    if (may_refuse) {
      outcome.may_refuse = true;
      if (slverr) consistent.push_back(world);
      every.push_back(world);
    }
    if (first > last) continue;
    std::vector<uint64_t> candidates{first};
    for (auto mark = marks.lower_bound(first + 1); mark != marks.end() && *mark <= last; ++mark)
      candidates.push_back(*mark);

    uint64_t reach = 0;
    for (size_t index = 0; index < candidates.size(); ++index) {
      const uint64_t check = candidates[index];
      const uint64_t segment_end = index + 1 < candidates.size() ? candidates[index + 1] - 1 : last;
      World before = world;
      advance(model, before, check - 1);
      const int hit = hit_limiter(model, device, check - 1);
      bool fits = false;
      auto checked = [&](World after, int take) {
        end_of_cycle(model, check, after, take);
        after.last_check = check;
        return after;
      };
      if (hit < 0) {
        outcome.may_unlimited = true;
        const World after = checked(before, -1);
        every.push_back(after);
        if (!slverr) {
          consistent.push_back(after);
          fits = true;
        }
      } else {
        outcome.limiters |= 1u << hit;
        const unsigned low = before.low[hit];
        const unsigned high = before.high[hit];
        if (high > 0) {
          outcome.may_pass = true;
          World taken = before;
          taken.low[hit] = static_cast<uint16_t>(std::max(low, 1u));
          const World after = checked(taken, hit);
          if (!slverr) {
            consistent.push_back(after);
            every.push_back(after);
            fits = true;
          }
        }
        if (low == 0) {
          outcome.may_throttle = true;
          World empty = before;
          empty.high[hit] = 0;
          const World after = checked(empty, -1);
          if (slverr) {
            consistent.push_back(after);
            every.push_back(after);
            fits = true;
          }
        }
        // an answer the model does not allow: a throttle took nothing, a pass took nothing
        if (slverr && low > 0) every.push_back(checked(before, -1));
        if (!slverr && high == 0) every.push_back(checked(before, -1));
      }
      if (fits) reach = segment_end;
    }

    // a token read in a cycle before a check that fits sees this state
    for (PendingRead& read : model.reads) {
      if (read.cycle == 0 || read.cycle - 1 < world.last_check || read.cycle > reach) continue;
      World seen = world;
      advance(model, seen, read.cycle - 1);
      for (unsigned value = seen.low[read.limiter]; value <= seen.high[read.limiter]; ++value)
        read.seen[value] = true;
    }
  }

  outcome.allowed = !consistent.empty();
  model.worlds = outcome.allowed ? std::move(consistent) : std::move(every);
  compact(model);
  if (report) {
    const char* expected = outcome.ambiguous() ? "either"
                           : outcome.may_throttle ? "SLVERR (throttled)"
                                                  : "OKAY";
    report("rate limit", outcome.allowed,
           format("%s doorbell of device 0x%04x to file %u identity %u (address at cycle %" PRIu64
                  ") answered %s at cycle %" PRIu64 ", expected %s",
                  limit_port_name(port), device, file, identity, addr_cycle,
                  slverr ? "SLVERR" : "OKAY", resp_cycle, expected));
  }

  for (unsigned limiter = 0; limiter < NUM_LIMITERS; ++limiter) {
    if (!((outcome.limiters >> limiter) & 1)) continue;
    LimiterTally& tally = model.tallies[limiter];
    if (outcome.ambiguous()) ++tally.ambiguous;
    if (slverr && outcome.may_throttle)
      ++tally.throttles;
    else if (!slverr && outcome.may_pass)
      ++tally.passes;
  }
  model.outcomes.push_back(outcome);
  return model.outcomes.back();
}

// Keeps one state for each set of token counts and last check. A state
// whose last check follows that of another with the same counts, with no
// event between them, adds nothing.
void RateModel::compact(PortModel& model) {
  auto key = [](const World& world) { return std::tie(world.low, world.high, world.last_check); };
  std::sort(model.worlds.begin(), model.worlds.end(),
            [&](const World& a, const World& b) { return key(a) < key(b); });
  std::vector<World> kept;
  for (const World& world : model.worlds) {
    if (!kept.empty() && kept.back().low == world.low && kept.back().high == world.high &&
        !any_event(model, kept.back().last_check + 1, world.last_check))
      continue;
    kept.push_back(world);
  }
  if (kept.size() > MAX_WORLDS) {
    ++folds_;
    std::map<uint64_t, World> hull;
    for (const World& world : kept) {
      auto found = hull.find(world.last_check);
      if (found == hull.end()) {
        hull[world.last_check] = world;
        continue;
      }
      for (unsigned limiter = 0; limiter < NUM_LIMITERS; ++limiter) {
        found->second.low[limiter] = std::min(found->second.low[limiter], world.low[limiter]);
        found->second.high[limiter] = std::max(found->second.high[limiter], world.high[limiter]);
      }
    }
    kept.clear();
    for (auto& entry : hull) kept.push_back(entry.second);
  }
  model.worlds = std::move(kept);
}

void RateModel::horizon(LimitPort port, uint64_t cycle) {
  PortModel& model = port_model(port);
  if (cycle == 0) return;
  judge_reads(model, cycle);

  // No check falls before the horizon, so every state can start from its
  // eve. A fill at the end of the last clocked cycle is known only at the
  // next edge, so the states stay before it.
  const uint64_t eve = std::min(cycle - 1, last_cycle_ > 0 ? last_cycle_ - 1 : 0);
  for (World& world : model.worlds)
    if (world.last_check < eve) advance(model, world, eve);
  compact(model);
  prune_history();
}

void RateModel::tokens_read(LimitPort port, unsigned limiter, uint64_t cycle, uint32_t value) {
  PendingRead read;
  read.limiter = limiter;
  read.cycle = cycle;
  read.value = value;
  read.seen.assign(MAX_BURST + 1, false);
  port_model(port).reads.push_back(read);
}

void RateModel::judge_reads(PortModel& model, uint64_t horizon) {
  while (!model.reads.empty() && model.reads.front().cycle <= horizon) {
    PendingRead read = std::move(model.reads.front());
    model.reads.pop_front();
    unsigned low = MAX_BURST;
    unsigned high = 0;
    for (const World& world : model.worlds) {
      if (read.cycle == 0 || world.last_check > read.cycle - 1) continue;
      World seen = world;
      advance(model, seen, read.cycle - 1);
      for (unsigned value = seen.low[read.limiter]; value <= seen.high[read.limiter]; ++value)
        read.seen[value] = true;
    }
    for (unsigned value = 0; value <= MAX_BURST; ++value) {
      if (!read.seen[value]) continue;
      low = std::min(low, value);
      high = std::max(high, value);
    }
    const bool fits = read.value <= MAX_BURST && read.seen[read.value];
    ++reads_judged_;
    if (report)
      report("limit tokens", fits,
             format("%s LIMIT_TOKENS[%u] read %u at cycle %" PRIu64 ", allowed %u to %u%s",
                    limit_port_name(&model == &ports_[1] ? LimitPort::Remote : LimitPort::Doorbell),
                    read.limiter, read.value, read.cycle, low, high,
                    low == high ? "" : " (not every value between)"));
  }
}

void RateModel::token_bounds(LimitPort port, unsigned limiter, uint64_t cycle, unsigned& low,
                             unsigned& high) const {
  const PortModel& model = port_model(port);
  low = MAX_BURST;
  high = 0;
  for (const World& world : model.worlds) {
    World seen = world;
    if (cycle > 0) advance(model, seen, cycle - 1);
    low = std::min<unsigned>(low, seen.low[limiter]);
    high = std::max<unsigned>(high, seen.high[limiter]);
  }
  if (low > high) low = high = 0;
}

// ticks and fills are kept from the earliest cycle a state or a read may still need
void RateModel::prune_history() {
  uint64_t oldest = NONE;
  for (const PortModel& model : ports_) {
    for (const World& world : model.worlds) oldest = std::min(oldest, world.last_check);
    for (const PendingRead& read : model.reads) oldest = std::min(oldest, read.cycle - 1);
  }
  while (!ticks_.empty() && ticks_.front() <= oldest) ticks_.pop_front();
  while (!fills_.empty() && fills_.front() <= oldest) fills_.pop_front();
}

const std::vector<DoorbellOutcome>& RateModel::outcomes(LimitPort port) const {
  return port_model(port).outcomes;
}

const DoorbellOutcome* RateModel::outcome_at(LimitPort port, uint64_t resp_cycle) const {
  for (const DoorbellOutcome& outcome : port_model(port).outcomes)
    if (outcome.resp_cycle == resp_cycle) return &outcome;
  return nullptr;
}

LimiterTally RateModel::tally(LimitPort port, unsigned limiter) const {
  return port_model(port).tallies.at(limiter);
}

size_t RateModel::states(LimitPort port) const { return port_model(port).worlds.size(); }

}  // namespace bc
