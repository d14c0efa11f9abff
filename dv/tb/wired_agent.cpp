#include "wired_agent.h"

#include <algorithm>

namespace bc {

namespace {
constexpr uint64_t STEER_DELAY = wired::STEERED_LINE_BOUND - wired::FIXED_LINE_BOUND;
}  // namespace

WiredAgent::WiredAgent(Bench &bench, WiredModel &model)
    : bench_(bench),
      model_(model),
      level_(model.geometry().num_wired, false),
      last_rise_(model.geometry().num_wired, 0) {}

// the devices keep their inputs through a reset of the block
void WiredAgent::reset() {}

void WiredAgent::set(unsigned source, bool value) { next_[source] = value; }

void WiredAgent::pulse(unsigned source, unsigned width) {
  next_[source] = true;
  falls_.emplace(bench_.cycle + width, source);
}

void WiredAgent::apply(unsigned source, bool value) {
  bench_.set_wired(source, value);
  if (value == level_[source]) return;
  level_[source] = value;
  if (value) {
    last_rise_[source] = bench_.cycle;
    ++edges;
  }
  model_.input(source, value, bench_.cycle);
}

void WiredAgent::short_pulse(unsigned source) {
  bench_.set_wired(source, true);
  bench_.top->eval();
  bench_.set_wired(source, false);
  bench_.top->eval();
  ++edges;
  model_.pulse(source, bench_.cycle);
}

void WiredAgent::drive(uint64_t cycle) {
  while (!falls_.empty() && falls_.begin()->first <= cycle) {
    unsigned source = falls_.begin()->second;
    falls_.erase(falls_.begin());
    if (!next_.count(source)) next_[source] = false;
  }
  for (auto &change : next_) apply(change.first, change.second);
  next_.clear();

  if (edge_per_mille == 0) return;
  for (unsigned source : edge_sources) {
    if (level_[source]) {
      if (cycle - last_rise_[source] >= 2 && bench_.rng() % 2) apply(source, false);
      continue;
    }
    if (cycle - last_rise_[source] < min_spacing && last_rise_[source] != 0) continue;
    if (bench_.rng() % 1000 < edge_per_mille) apply(source, true);
  }
}

WiredCores::WiredCores(Bench &bench, WiredModel &model, WiredAgent &devices)
    : bench_(bench), model_(model), devices_(devices) {}

void WiredCores::reset() {
  credit_ = 0;
  busy_.clear();
}

int WiredCores::level_source_of(uint32_t result) const {
  return model_.outstanding_source(result);
}

void WiredCores::drive(uint64_t cycle) {
  if (slots.empty()) return;
  credit_ += per_mille;
  if (credit_ < 1000) return;
  credit_ -= 1000;

  unsigned start = unsigned(bench_.rng() % slots.size());
  for (unsigned n = 0; n < slots.size(); ++n) {
    unsigned slot = slots[(start + n) % slots.size()];
    if (busy_.count(slot) || !bench_.irq(slot)) continue;
    busy_.insert(slot);
    ++claims;
    TxnPtr claim = bench_.rg_read(slot, BC_RG_CLAIM);
    claim->on_done = [this, slot](AxiTxn &done) {
      uint32_t result = done.rdata.empty() ? 0 : uint32_t(done.rdata[0]);
      if (on_claim) on_claim(slot, result, bench_.cycle);
      int source = BC_CLAIM_ID(result) ? level_source_of(result) : -1;
      if (source < 0 || int(bench_.rng() % 100) >= complete_pct) {
        busy_.erase(slot);
        return;
      }

      // the handler quiets the device well before it completes the message
      uint64_t not_before = bench_.cycle;
      if (int(bench_.rng() % 100) >= keep_high_pct) {
        devices_.set(unsigned(source), false);
        not_before += wired::FALL_BEFORE_COMPLETE + 4;
      }
      // a source still high may raise its next message once the write is accepted
      TxnPtr complete = bench_.rg_write32(slot, BC_RG_COMPLETE, result, not_before);
      ++completes;
      complete->on_accepted = [this, result](AxiTxn &) { model_.complete(result, bench_.cycle); };
      complete->on_done = [this, slot](AxiTxn &) { busy_.erase(slot); };
    };
    return;
  }
}

bool WiredCfgMonitor::apb(uint64_t cycle, bool write, uint32_t addr, uint32_t wdata,
                          uint32_t rdata, bool slverr) {
  if (!WiredModel::owns(addr)) return false;
  model_.now = cycle;
  if (write) {
    ++writes;
    bool accepted = model_.apb_write(addr, wdata);
    if (!accepted) ++refused;
    bench_.check(slverr == !accepted, "cycle %llu: write 0x%08x to 0x%04x answered %s, expected %s",
                 (unsigned long long)cycle, wdata, addr, slverr ? "PSLVERR" : "OKAY",
                 accepted ? "OKAY" : "PSLVERR");
    return true;
  }
  ++reads;
  bool expected_slverr = false;
  uint32_t expected = model_.apb_read(addr, expected_slverr);
  if (addr == wired::DROP_COUNT && model_.drop_count_allows(rdata, cycle)) expected = rdata;
  bench_.check(rdata == expected && slverr == expected_slverr,
               "cycle %llu: read of 0x%04x gave 0x%08x%s, expected 0x%08x%s",
               (unsigned long long)cycle, addr, rdata, slverr ? " PSLVERR" : "", expected,
               expected_slverr ? " PSLVERR" : "");
  return true;
}

void WiredScoring::add_target(Open &open, unsigned file, unsigned identity, uint64_t cycle) {
  if (open.uid == 0) {
    open.file = file;
    open.uid = bench_.sb.wired_maybe(cycle, file, identity);
    return;
  }
  uint64_t uid = bench_.sb.wired_target(open.file, open.uid, file, identity, cycle);
  if (uid != 0) open.extra.push_back({file, uid});
}

// a steered message still waiting may be picked from the new members, or dropped
void WiredScoring::set_written(const SetChange &change) {
  const unsigned per_core = model_.geometry().files_per_core;
  for (Open &open : open_) {
    if (!open.steered || open.core_set != change.set || open.raised > change.cycle ||
        open.due <= change.cycle)
      continue;
    const bool was_dropped = open.uid == 0;
    std::vector<unsigned> cores = model_.possible_picks(change.set);
    if (cores.empty() && !was_dropped) bench_.sb.wired_droppable(open.file, open.uid, change.cycle);
    for (unsigned core : cores) {
      model_.allow_pointer(change.set, core);
      unsigned slot = core * per_core + open.slot;
      add_target(open, model_.slot_file ? model_.slot_file(slot) : slot, open.identity,
                 change.cycle);
    }
    if (!open.drop_uncertain && (was_dropped ? !cores.empty() : cores.empty())) {
      model_.drop_uncertain(was_dropped, open.due);
      open.drop_uncertain = true;
    }
  }
}

void WiredScoring::steering_inputs(uint64_t cycle) {
  const unsigned per_core = model_.geometry().files_per_core;
  for (Open &open : open_) {
    if (!open.steered || open.uid == 0 || open.raised > cycle || open.due <= cycle ||
        cycle > open.raised + steering_window)
      continue;
    for (unsigned core : model_.picks_from(open.core_set, open.starts)) {
      if (std::find(open.cores.begin(), open.cores.end(), core) != open.cores.end()) continue;
      open.cores.push_back(core);
      ++late_picks;
      model_.allow_pointer(open.core_set, core);
      const unsigned slot = core * per_core + open.slot;
      const unsigned file = model_.slot_file ? model_.slot_file(slot) : slot;
      model_.allow_target(open.source, file, open.identity);
      add_target(open, file, open.identity, cycle);
    }
  }
}

// messages raised up to the cycle of the write may take either entry
void WiredScoring::route_written(const RouteChange &change) {
  for (Open &open : open_) {
    if (open.source != change.source || open.raised > change.cycle || open.due <= change.cycle)
      continue;
    alone_.erase(std::remove_if(alone_.begin(), alone_.end(),
                                [&](const Alone &alone) { return alone.uid == open.uid; }),
                 alone_.end());
    const Route &route = change.route;
    if (!route.enable) {
      bench_.sb.wired_droppable(open.file, open.uid, change.cycle);
      continue;
    }
    if (open.uid == 0 && !open.drop_uncertain) {
      model_.drop_uncertain(true, open.due);
      open.drop_uncertain = true;
    }
    if (!route.steer) {
      add_target(open, route.file, route.identity, change.cycle);
      continue;
    }
    const unsigned per_core = model_.geometry().files_per_core;
    for (unsigned core : model_.possible_picks(route.core_set)) {
      model_.allow_pointer(route.core_set, core);
      unsigned slot = core * per_core + route.slot;
      add_target(open, model_.slot_file ? model_.slot_file(slot) : slot, route.identity,
                 change.cycle);
    }
  }
}

// A fixed-file message raised early enough in initialization to wait at the
// bank router when it ends has executed ROWS_PER_BANK + 32 cycles after the
// release of reset, later by 2 cycles for each operation ahead of it. With at
// most 8 such messages to a bank, 7 of them and 3 port operations can be
// ahead. Past 8 the gateway may hold the rest, which have no figure, so
// init_bounded() checks the count again once every such message is known.
uint64_t WiredScoring::init_due(const WiredMessage &message) {
  const uint64_t earliest_end = release_ + ROWS_PER_BANK - 2;
  if (!release_seen_ || message.steered || !message.others.empty() || message.optional ||
      message.cycle + wired::QUEUE_BOUND > earliest_end)
    return UINT64_MAX;
  ++init_messages_[bank_of(message.file)];
  ++init_total_;
  init_last_ = std::max(init_last_, message.cycle);
  return release_ + ROWS_PER_BANK + 32 + 2 * (7 + 3);
}

// the gateway sends one message a cycle, so all of them must reach the router
bool WiredScoring::init_bounded() const {
  for (unsigned count : init_messages_)
    if (count > 8) return false;
  return init_last_ + wired::QUEUE_BOUND + init_total_ <= release_ + ROWS_PER_BANK - 2;
}

// The interface bounds the way of a wired message into its bank queue only
// with no other wired message on its way: none raised from the time it was
// raised until it must have been sent, and every earlier one settled. Its
// line then runs from the cycle by which it must have reached the bank
// router, 2 cycles later for the restart of a stopped bank clock, and the
// wait there counts as queue wait. A steered message is given the 4 more
// cycles by which its line bound exceeds that of a fixed-file message.
void WiredScoring::offer_alone(uint64_t cycle) {
  const uint64_t longest = wired::QUEUE_BOUND + STEER_DELAY;
  while (!raises_.empty() && raises_.front() + 2 * longest < cycle) raises_.pop_front();
  while (!alone_.empty() && alone_.front().sent_by < cycle) {
    const Alone alone = alone_.front();
    alone_.pop_front();
    const uint64_t sent_by = alone.sent_by;
    unsigned raised_meanwhile = 0;
    for (uint64_t raised : raises_) raised_meanwhile += raised >= alone.raised && raised <= sent_by;
    if (raised_meanwhile > 1 || bench_.stopped_cycles != alone.stopped) continue;
    bench_.sb.wired_offered(alone.file, alone.uid, sent_by + 2);
  }
}

void WiredScoring::cycle(uint64_t cycle) {
  if (!bench_.top->i_rst_n) {
    alone_.clear();
    raises_.clear();
    open_.clear();
    model_.raised.clear();
    model_.route_changes.clear();
    in_reset_ = true;
    return;
  }
  if (in_reset_) {
    in_reset_ = false;
    release_seen_ = true;
    release_ = cycle;
    init_messages_.assign(NUM_BANKS, 0);
    init_total_ = 0;
    init_last_ = 0;
  }
  while (!model_.raised.empty()) {
    WiredMessage message = model_.raised.front();
    model_.raised.pop_front();
    messages.push_back(message);
    uint64_t uid = message.dropped
                       ? 0
                       : bench_.sb.wired_set(message.cycle, message.file, message.identity);
    const uint64_t queued = init_due(message);
    const uint64_t due = std::min<uint64_t>(message.cycle + settle_after, queued);
    bool earlier_open = false;
    for (const Open &open : open_) earlier_open = earlier_open || open.due > message.cycle;
    const bool after_init = release_seen_ && message.cycle > release_ + ROWS_PER_BANK + 16;
    if (uid != 0 && after_init && !earlier_open && message.others.empty() && !message.optional) {
      const uint64_t sent_by =
          message.cycle + wired::QUEUE_BOUND + (message.steered ? STEER_DELAY : 0);
      alone_.push_back({message.file, uid, message.cycle, bench_.stopped_cycles, sent_by});
    }
    raises_.push_back(message.cycle);
    Open open{due, message.file, uid, message.source, message.cycle, {}};
    open.later_due = queued < message.cycle + settle_after ? message.cycle + settle_after : 0;
    open.steered = message.steered;
    open.core_set = message.core_set;
    open.slot = model_.route(message.source).slot;
    open.identity = message.identity;
    open.starts = message.starts;
    open.cores = message.cores;
    open_.push_back(open);
    if (message.dropped) continue;
    for (const auto &other : message.others)
      add_target(open_.back(), other.first, other.second, message.cycle);
    if (message.optional) bench_.sb.wired_droppable(message.file, uid, message.cycle);
  }
  while (!model_.route_changes.empty()) {
    route_written(model_.route_changes.front());
    model_.route_changes.pop_front();
  }
  while (!model_.set_changes.empty()) {
    set_written(model_.set_changes.front());
    model_.set_changes.pop_front();
  }
  if (steering_window != 0) steering_inputs(cycle);
  offer_alone(cycle);
  for (auto it = open_.begin(); it != open_.end();) {
    if (it->due <= cycle && it->later_due != 0 && !init_bounded()) {
      it->due = it->later_due;
      it->later_due = 0;
    }
    if (it->due > cycle) {
      ++it;
      continue;
    }
    if (it->uid != 0) bench_.sb.wired_settled(it->file, it->uid, cycle);
    for (const auto &extra : it->extra) bench_.sb.wired_settled(extra.first, extra.second, cycle);
    it = open_.erase(it);
  }
}

}  // namespace bc
