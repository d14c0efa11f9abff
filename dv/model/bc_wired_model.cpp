#include "bc_wired_model.h"

#include <algorithm>

namespace bc {

Route Route::decode(uint32_t value) {
  Route route;
  route.enable = value & wired::ENABLE;
  route.level = value & wired::LEVEL;
  route.invert = value & wired::INVERT;
  route.steer = value & wired::STEER;
  route.identity = (value & BC_ROUTE_IDENTITY(~0u)) >> wired::IDENTITY_LSB;
  route.file = (value & BC_ROUTE_FILE(~0u)) >> wired::FILE_LSB;
  route.core_set = (value & BC_ROUTE_CORE_SET(~0u)) >> wired::SET_LSB;
  route.slot = (value & BC_ROUTE_SLOT(~0u)) >> wired::SLOT_LSB;
  return route;
}

uint32_t Route::encode() const {
  uint32_t value = (enable ? wired::ENABLE : 0) | (level ? wired::LEVEL : 0) |
                   (invert ? wired::INVERT : 0) | (steer ? wired::STEER : 0) |
                   BC_ROUTE_IDENTITY(identity);
  if (steer)
    value |= BC_ROUTE_CORE_SET(core_set) | BC_ROUTE_SLOT(slot);
  else
    value |= BC_ROUTE_FILE(file);
  return value;
}

uint32_t Route::fixed(unsigned file, unsigned identity, bool level, bool invert) {
  Route route;
  route.enable = true;
  route.level = level;
  route.invert = invert;
  route.identity = identity;
  route.file = file;
  return route.encode();
}

uint32_t Route::steered(unsigned core_set, unsigned slot, unsigned identity, bool level,
                        bool invert) {
  Route route;
  route.enable = true;
  route.level = level;
  route.invert = invert;
  route.steer = true;
  route.identity = identity;
  route.core_set = core_set;
  route.slot = slot;
  return route.encode();
}

WiredModel::WiredModel(const Geometry& geometry) : geometry_(geometry) {
  inputs_.assign(geometry_.num_wired, false);
  reset();
}

void WiredModel::reset() {
  routes_.assign(geometry_.num_wired, Route{});
  sources_.assign(geometry_.num_wired, Source{});
  members_.assign(geometry_.num_core_sets, std::vector<bool>(geometry_.num_cores, false));
  pointer_.assign(geometry_.num_core_sets, geometry_.num_cores - 1);
  pointers_.assign(geometry_.num_core_sets, {geometry_.num_cores - 1});
  enabled_at_.assign(geometry_.num_wired, UINT64_MAX);
  drop_count_ = 0;
  uncertain_drops_.clear();
  raised.clear();
  route_changes.clear();
  set_changes.clear();
}

bool WiredModel::owns(uint32_t addr) {
  return addr == wired::DROP_COUNT ||
         (addr >= wired::CORE_SET_BASE && addr < wired::CORE_SET_BASE + wired::WINDOW_BYTES) ||
         (addr >= wired::ROUTE_BASE && addr < wired::ROUTE_BASE + wired::WINDOW_BYTES);
}

uint32_t WiredModel::apb_read(uint32_t addr, bool& slverr) const {
  slverr = false;
  if (addr == wired::DROP_COUNT) return drop_count_;
  if (addr % 4 != 0) {
    slverr = true;
    return 0;
  }
  if (addr >= wired::ROUTE_BASE) {
    unsigned source = (addr - wired::ROUTE_BASE) / 4;
    if (source >= geometry_.num_wired) {
      slverr = true;
      return 0;
    }
    return route_read(source);
  }
  unsigned set = (addr - wired::CORE_SET_BASE) / 16;
  if (set >= geometry_.num_core_sets) {
    slverr = true;
    return 0;
  }
  return core_set_read(set, (addr / 4) % wired::CORE_SET_WORDS);
}

bool WiredModel::apb_write(uint32_t addr, uint32_t data) {
  if (addr == wired::DROP_COUNT) {
    drop_count_ = 0;
    return true;
  }
  if (addr % 4 != 0) return false;
  if (addr >= wired::ROUTE_BASE) {
    unsigned source = (addr - wired::ROUTE_BASE) / 4;
    return source < geometry_.num_wired && route_write(source, data);
  }
  unsigned set = (addr - wired::CORE_SET_BASE) / 16;
  return set < geometry_.num_core_sets &&
         core_set_write(set, (addr / 4) % wired::CORE_SET_WORDS, data);
}

bool WiredModel::valid_route(const Route& route) const {
  if (route.enable && (route.identity == 0 || route.identity >= geometry_.num_ids)) return false;
  if (!route.steer) return route.file < geometry_.files();
  return route.core_set < geometry_.num_core_sets && route.slot < geometry_.files_per_core;
}

bool WiredModel::route_write(unsigned source, uint32_t value) {
  Route route = Route::decode(value);
  if (!valid_route(route)) return false;
  if (route.enable && !routes_.at(source).enable) enabled_at_[source] = now;
  routes_.at(source) = route;
  sources_[source] = Source{};
  route_changes.push_back(RouteChange{source, now, route});

  // a level source that is enabled with its trigger high raises at once
  if (route.enable && route.level && trigger(source)) raise(source, now);
  return true;
}

uint32_t WiredModel::route_read(unsigned source) const { return routes_.at(source).encode(); }

bool WiredModel::core_set_write(unsigned set, unsigned word, uint32_t value) {
  if (set >= geometry_.num_core_sets || word >= wired::CORE_SET_WORDS) return false;
  for (unsigned bit = 0; bit < 32; ++bit) {
    unsigned core = 32 * word + bit;
    if (core < geometry_.num_cores) members_[set][core] = (value >> bit) & 1;
  }
  set_changes.push_back(SetChange{set, now});
  return true;
}

uint32_t WiredModel::core_set_read(unsigned set, unsigned word) const {
  uint32_t value = 0;
  for (unsigned bit = 0; bit < 32; ++bit) {
    unsigned core = 32 * word + bit;
    if (core < geometry_.num_cores && members_.at(set)[core]) value |= 1u << bit;
  }
  return value;
}

bool WiredModel::member(unsigned set, unsigned core) const { return members_.at(set).at(core); }

bool WiredModel::trigger(unsigned source) const {
  return inputs_.at(source) != routes_.at(source).invert;
}

void WiredModel::input(unsigned source, bool value, uint64_t cycle) {
  bool before = trigger(source);
  inputs_.at(source) = value;
  bool after = trigger(source);
  const Route& route = routes_[source];
  if (!route.enable) return;
  if (route.level) {
    if (after && !sources_[source].outstanding) raise(source, cycle);
  } else if (after && !before) {
    raise(source, cycle);
  }
}

void WiredModel::pulse(unsigned source, uint64_t cycle) {
  // a pulse seen only by the capture cell leaves the sampled input unchanged
  const Route& route = routes_.at(source);
  if (route.enable && !route.level) raise(source, cycle);
}

unsigned WiredModel::complete(uint32_t data, uint64_t cycle) {
  unsigned file = BC_CLAIM_FILE(data);
  unsigned identity = BC_CLAIM_ID(data);
  unsigned ended = 0;
  for (unsigned source = 0; source < sources_.size(); ++source) {
    Source& state = sources_[source];
    if (!state.outstanding || state.dropped) continue;
    if (!state.matches(file, identity)) continue;
    state.outstanding = false;
    ++ended;
  }

  // sources still high raise their next message after every match is ended
  for (unsigned source = 0; source < sources_.size(); ++source) {
    const Route& route = routes_[source];
    if (route.enable && route.level && !sources_[source].outstanding && trigger(source))
      raise(source, cycle);
  }
  return ended;
}

int WiredModel::outstanding_source(uint32_t claim_result) const {
  unsigned file = BC_CLAIM_FILE(claim_result);
  unsigned identity = BC_CLAIM_ID(claim_result);
  for (unsigned source = 0; source < sources_.size(); ++source) {
    const Source& state = sources_[source];
    if (state.outstanding && !state.dropped && state.matches(file, identity)) return int(source);
  }
  return -1;
}

bool WiredModel::Source::matches(unsigned at_file, unsigned at_identity) const {
  if (file == at_file && identity == at_identity) return true;
  for (const auto& other : others)
    if (other.first == at_file && other.second == at_identity) return true;
  return false;
}

int WiredModel::preview_pick(unsigned set) const { return pick_from(set, pointer_.at(set)); }

std::vector<unsigned> WiredModel::possible_picks(unsigned set) const {
  std::vector<unsigned> cores;
  int first = preview_pick(set);
  if (first >= 0) cores.push_back(unsigned(first));
  for (unsigned start : pointers_.at(set)) {
    int core = pick_from(set, start);
    if (core >= 0 && std::find(cores.begin(), cores.end(), unsigned(core)) == cores.end())
      cores.push_back(unsigned(core));
  }
  return cores;
}

std::vector<unsigned> WiredModel::picks_from(unsigned set,
                                             const std::vector<unsigned>& starts) const {
  std::vector<unsigned> cores;
  for (unsigned start : starts) {
    int core = pick_from(set, start);
    if (core >= 0 && std::find(cores.begin(), cores.end(), unsigned(core)) == cores.end())
      cores.push_back(unsigned(core));
  }
  return cores;
}

void WiredModel::allow_target(unsigned source, unsigned file, unsigned identity) {
  Source& state = sources_.at(source);
  if (!state.outstanding || state.dropped || state.matches(file, identity)) return;
  state.others.push_back({file, identity});
}

void WiredModel::allow_pointer(unsigned set, unsigned core) {
  std::vector<unsigned>& list = pointers_.at(set);
  if (std::find(list.begin(), list.end(), core) == list.end()) list.push_back(core);
}

int WiredModel::pick_from(unsigned set, unsigned start) const {
  const unsigned cores = geometry_.num_cores;
  int waking_pick = -1;
  int first_member = -1;
  for (unsigned step = 1; step <= cores; ++step) {
    unsigned core = (start + step) % cores;
    if (!members_[set][core]) continue;
    if (is_awake(core)) return int(core);
    if (waking_pick < 0 && is_waking(core)) waking_pick = int(core);
    if (first_member < 0) first_member = int(core);
  }
  if (waking_pick >= 0) return waking_pick;
  if (first_member < 0) return -1;
  return members_[set][start] ? int(start) : first_member;
}

// the pointers that the set may hold afterwards are the possible picks
int WiredModel::pick(unsigned set) {
  std::vector<unsigned> cores = possible_picks(set);
  int core = preview_pick(set);
  if (core >= 0) {
    pointer_[set] = unsigned(core);
    pointers_[set] = cores;
  }
  return core;
}

void WiredModel::raise(unsigned source, uint64_t cycle) {
  const Route& route = routes_[source];
  WiredMessage message;
  message.source = source;
  message.identity = route.identity;
  message.steered = route.steer;
  message.cycle = cycle;
  if (route.steer) {
    message.core_set = route.core_set;
    message.starts = pointers_.at(route.core_set);
    if (std::find(message.starts.begin(), message.starts.end(), pointer_.at(route.core_set)) ==
        message.starts.end())
      message.starts.insert(message.starts.begin(), pointer_.at(route.core_set));
    std::vector<unsigned> cores = possible_picks(route.core_set);
    message.cores = cores;
    int core = pick(route.core_set);
    if (core < 0) {
      message.dropped = true;
      if (drop_count_ != UINT32_MAX) ++drop_count_;
    } else {
      message.core = unsigned(core);
      message.slot = message.core * geometry_.files_per_core + route.slot;
      message.file = file_in(message.slot);
      for (unsigned other : cores)
        if (other != message.core)
          message.others.push_back(
              {file_in(other * geometry_.files_per_core + route.slot), route.identity});
    }
  } else {
    message.file = route.file;
    message.slot = route.file;
  }
  if (route.level) {
    Source& state = sources_[source];
    state.outstanding = true;
    state.dropped = message.dropped;
    state.file = message.file;
    state.identity = message.identity;
    state.others = message.others;
  } else if (enabled_at_[source] != UINT64_MAX &&
             cycle <= enabled_at_[source] + wired::ENABLE_WINDOW) {
    message.optional = true;
  }
  raised.push_back(message);
}

void WiredModel::drop_uncertain(bool counted, uint64_t due) {
  uncertain_drops_.push_back({due, counted});
}

// a read once every uncertain message is due fixes the count
bool WiredModel::drop_count_allows(uint32_t value, uint64_t cycle) {
  uint64_t low = drop_count_;
  uint64_t high = drop_count_;
  bool settled = true;
  for (const auto& entry : uncertain_drops_) {
    if (entry.second && low > 0) --low;
    if (!entry.second && high < UINT32_MAX) ++high;
    settled = settled && entry.first <= cycle;
  }
  if (value < low || value > high) return false;
  if (settled) {
    drop_count_ = value;
    uncertain_drops_.clear();
  }
  return true;
}

std::vector<WiredMessage> WiredModel::take() {
  std::vector<WiredMessage> messages(raised.begin(), raised.end());
  raised.clear();
  return messages;
}

void WiredModel::land(const WiredMessage& message) {
  if (message.dropped || core_ == nullptr) return;
  core_->wired_set(message.file, message.identity);
}

}  // namespace bc
