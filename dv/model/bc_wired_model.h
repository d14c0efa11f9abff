#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "bc_model.h"

namespace bc {

namespace wired {
constexpr uint32_t DROP_COUNT = BC_CFG_WIRED_DROP_COUNT;
constexpr uint32_t CORE_SET_BASE = BC_CFG_CORE_SET(0, 0);
constexpr uint32_t ROUTE_BASE = BC_CFG_ROUTE(0);
constexpr uint32_t WINDOW_BYTES = 0x1000;
constexpr unsigned CORE_SET_WORDS = BC_CORE_SET_WORDS;

constexpr uint32_t ENABLE = BC_ROUTE_ENABLE;
constexpr uint32_t LEVEL = BC_ROUTE_LEVEL;
constexpr uint32_t INVERT = BC_ROUTE_INVERT;
constexpr uint32_t STEER = BC_ROUTE_STEER;
constexpr unsigned IDENTITY_LSB = 4;
constexpr unsigned FILE_LSB = 16;
constexpr unsigned SET_LSB = 16;
constexpr unsigned SLOT_LSB = 20;

// bounds of the interface specification, in cycles
constexpr unsigned EDGE_SPACING = 8;
constexpr unsigned ENABLE_WINDOW = 4;
constexpr unsigned QUEUE_BOUND = 12;
constexpr unsigned FIXED_LINE_BOUND = 28;
constexpr unsigned STEERED_LINE_BOUND = 32;
constexpr unsigned STEER_INPUT_WINDOW = 4;
constexpr unsigned FALL_BEFORE_COMPLETE = 8;
}  // namespace wired

struct Route {
  bool enable = false;
  bool level = false;
  bool invert = false;
  bool steer = false;
  unsigned identity = 0;
  unsigned file = 0;
  unsigned core_set = 0;
  unsigned slot = 0;

  static Route decode(uint32_t value);
  uint32_t encode() const;

  static uint32_t fixed(unsigned file, unsigned identity, bool level = false, bool invert = false);
  static uint32_t steered(unsigned core_set, unsigned slot, unsigned identity, bool level = false,
                          bool invert = false);
};

// A message as the reference model resolves it when it is raised. Where the
// pick depends on a steering pointer that is not known, others lists the
// (file, identity) sets it may make instead; optional marks a message that may
// not be raised at all.
struct WiredMessage {
  unsigned source = 0;
  unsigned identity = 0;
  bool steered = false;
  unsigned core_set = 0;
  unsigned core = 0;
  unsigned slot = 0;
  unsigned file = 0;
  bool dropped = false;
  uint64_t cycle = 0;
  std::vector<std::pair<unsigned, unsigned>> others;
  bool optional = false;
  // a steered message: the pointers its set may have held before the pick, and the picks
  std::vector<unsigned> starts;
  std::vector<unsigned> cores;
};

// an accepted ROUTE write, which messages still on their way may take
struct RouteChange {
  unsigned source = 0;
  uint64_t cycle = 0;
  Route route;
};

// a CORE_SET write, which steered messages still on their way may see
struct SetChange {
  unsigned set = 0;
  uint64_t cycle = 0;
};

// the pick of a steered message is made when it is raised, from the steering
// inputs as they stand then, so a test that checks a pick keeps them steady
class WiredModel {
 public:
  explicit WiredModel(const Geometry& geometry = Geometry::full());

  // a reset of the block, which leaves the device inputs as they are
  void reset();
  const Geometry& geometry() const { return geometry_; }

  // cycle stamped on messages raised by a configuration write
  uint64_t now = 0;

  // landed messages set their pending bit in this model's files
  void attach(Model* core) { core_ = core; }

  // steering inputs, all cores awake and none waking when unset
  std::function<bool(unsigned core)> awake;
  std::function<bool(unsigned core)> waking;
  std::function<unsigned(unsigned slot)> slot_file;

  // configuration port, the wired part of its map
  static bool owns(uint32_t addr);
  uint32_t apb_read(uint32_t addr, bool& slverr) const;
  bool apb_write(uint32_t addr, uint32_t data);
  bool route_write(unsigned source, uint32_t value);
  uint32_t route_read(unsigned source) const;
  bool core_set_write(unsigned set, unsigned word, uint32_t value);
  uint32_t core_set_read(unsigned set, unsigned word) const;
  bool member(unsigned set, unsigned core) const;
  unsigned pointer(unsigned set) const { return pointer_.at(set); }
  uint32_t drop_count() const { return drop_count_; }
  const Route& route(unsigned source) const { return routes_.at(source); }

  // sources: the input as sampled at a clock edge, and a pulse that came and went
  void input(unsigned source, bool value, uint64_t cycle = 0);
  void pulse(unsigned source, uint64_t cycle = 0);
  bool input_of(unsigned source) const { return inputs_.at(source); }
  bool trigger(unsigned source) const;
  bool outstanding(unsigned source) const { return sources_.at(source).outstanding; }
  // the level source whose outstanding message a COMPLETE of this claim result would end
  int outstanding_source(uint32_t claim_result) const;

  // a COMPLETE write of the register port; returns how many messages it ended
  unsigned complete(uint32_t data, uint64_t cycle = 0);

  // messages raised and not yet taken by the test, oldest first
  std::deque<WiredMessage> raised;
  std::vector<WiredMessage> take();

  // a raised message that reached its bank: sets its identity in the attached model
  void land(const WiredMessage& message);

  // steering pick without side effects, or -1 for an empty set
  int preview_pick(unsigned set) const;

  // ROUTE and CORE_SET writes not yet taken by the test, oldest first
  std::deque<RouteChange> route_changes;
  std::deque<SetChange> set_changes;

  // A message that the model dropped may be picked after all, or one it
  // picked may be dropped, until due. WIRED_DROP_COUNT may differ by those.
  void drop_uncertain(bool counted, uint64_t due);
  bool drop_count_allows(uint32_t value, uint64_t cycle);

  // Every core a message of the set may pick, one for each pointer the set may
  // hold, the pick from pointer() first. A message that may have taken a
  // steered entry leaves its pick as a possible pointer (allow_pointer).
  std::vector<unsigned> possible_picks(unsigned set) const;
  void allow_pointer(unsigned set, unsigned core);

  // The picks of the steering inputs as they stand now, from each of the given pointers, and
  // a file that the outstanding message of a level source may also have reached.
  std::vector<unsigned> picks_from(unsigned set, const std::vector<unsigned>& starts) const;
  void allow_target(unsigned source, unsigned file, unsigned identity);

 private:
  struct Source {
    bool outstanding = false;
    bool dropped = false;
    unsigned file = 0;
    unsigned identity = 0;
    std::vector<std::pair<unsigned, unsigned>> others;
    bool matches(unsigned file, unsigned identity) const;
  };

  void raise(unsigned source, uint64_t cycle);
  int pick(unsigned set);
  int pick_from(unsigned set, unsigned start) const;
  bool is_awake(unsigned core) const { return awake ? awake(core) : true; }
  bool is_waking(unsigned core) const { return waking ? waking(core) : false; }
  unsigned file_in(unsigned slot) const { return slot_file ? slot_file(slot) : slot; }
  bool valid_route(const Route& route) const;

  Geometry geometry_;
  Model* core_ = nullptr;
  std::vector<Route> routes_;
  std::vector<Source> sources_;
  std::vector<bool> inputs_;
  std::vector<std::vector<bool>> members_;
  std::vector<unsigned> pointer_;
  std::vector<std::vector<unsigned>> pointers_;
  std::vector<uint64_t> enabled_at_;
  uint32_t drop_count_ = 0;
  std::vector<std::pair<uint64_t, bool>> uncertain_drops_;
};

}  // namespace bc
