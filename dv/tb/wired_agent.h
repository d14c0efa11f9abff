#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "bc_wired_model.h"
#include "bench.h"

namespace bc {

// input changes reach the model in the cycle whose closing edge samples them
class WiredAgent : public Agent {
 public:
  WiredAgent(Bench &bench, WiredModel &model);
  void drive(uint64_t cycle) override;
  void reset() override;

  // input changes, applied in the next cycle
  void set(unsigned source, bool value);
  void pulse(unsigned source, unsigned width);

  // a pulse that comes and goes between two clock edges
  void short_pulse(unsigned source);

  bool input(unsigned source) const { return level_.at(source); }
  uint64_t last_rise(unsigned source) const { return last_rise_.at(source); }

  // random edge devices, rising edges at least min_spacing cycles apart
  std::vector<unsigned> edge_sources;
  unsigned edge_per_mille = 0;
  unsigned min_spacing = wired::EDGE_SPACING;

  uint64_t edges = 0;

 private:
  void apply(unsigned source, bool value);

  Bench &bench_;
  WiredModel &model_;
  std::vector<bool> level_;
  std::vector<uint64_t> last_rise_;
  std::map<unsigned, bool> next_;
  std::multimap<uint64_t, unsigned> falls_;
};

// a claim that returns a level message services its device, then writes COMPLETE
class WiredCores : public Agent {
 public:
  WiredCores(Bench &bench, WiredModel &model, WiredAgent &devices);
  void drive(uint64_t cycle) override;
  void reset() override;

  std::vector<unsigned> slots;
  unsigned per_mille = 200;
  // percentage of level services that leave the device input high
  int keep_high_pct = 0;
  int complete_pct = 100;

  std::function<void(unsigned slot, uint32_t result, uint64_t cycle)> on_claim;

  uint64_t claims = 0;
  uint64_t completes = 0;

 private:
  int level_source_of(uint32_t result) const;

  Bench &bench_;
  WiredModel &model_;
  WiredAgent &devices_;
  unsigned credit_ = 0;
  std::set<unsigned> busy_;
};

class WiredCfgMonitor : public CfgMonitor {
 public:
  WiredCfgMonitor(Bench &bench, WiredModel &model) : bench_(bench), model_(model) {}
  bool apb(uint64_t cycle, bool write, uint32_t addr, uint32_t wdata, uint32_t rdata,
           bool slverr) override;
  void reset() override { model_.reset(); }

  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t refused = 0;

 private:
  Bench &bench_;
  WiredModel &model_;
};

// A message is taken as ordered settle_after cycles after it was raised, which
// each test keeps above the longest wait its traffic can cause, or by the
// bound of a message queued during initialization where that is earlier.
// Until then a ROUTE write of its source may give it the new entry instead.
class WiredScoring {
 public:
  WiredScoring(Bench &bench, WiredModel &model) : bench_(bench), model_(model) {}
  void cycle(uint64_t cycle);

  unsigned settle_after = 40;
  std::deque<WiredMessage> messages;

  // A steered message may take the steering inputs of any cycle until it enters its bank
  // queue. With a window set, each change of them in that many cycles after the message was
  // raised adds the new pick as a target. Tests that keep the inputs steady leave it at 0.
  unsigned steering_window = 0;
  uint64_t late_picks = 0;

 private:
  // uid is 0 for a message that the model dropped and no later write has picked
  struct Open {
    uint64_t due;
    unsigned file;
    uint64_t uid;
    unsigned source;
    uint64_t raised;
    std::vector<std::pair<unsigned, uint64_t>> extra;
    bool steered = false;
    unsigned core_set = 0;
    unsigned slot = 0;
    unsigned identity = 0;
    bool drop_uncertain = false;
    // the usual settling time of a message given the bound of initialization
    uint64_t later_due = 0;
    std::vector<unsigned> starts;
    std::vector<unsigned> cores;
  };
  void add_target(Open &open, unsigned file, unsigned identity, uint64_t cycle);
  void route_written(const RouteChange &change);
  void set_written(const SetChange &change);
  void steering_inputs(uint64_t cycle);
  uint64_t init_due(const WiredMessage &message);
  bool init_bounded() const;
  void offer_alone(uint64_t cycle);

  // a fixed-file message that may turn out to be alone in the gateway
  struct Alone {
    unsigned file;
    uint64_t uid;
    uint64_t raised;
    uint64_t stopped;
    uint64_t sent_by;
  };
  Bench &bench_;
  WiredModel &model_;
  std::deque<Open> open_;
  std::deque<Alone> alone_;
  std::deque<uint64_t> raises_;
  bool in_reset_ = false;
  bool release_seen_ = false;
  uint64_t release_ = 0;
  std::vector<unsigned> init_messages_;
  unsigned init_total_ = 0;
  uint64_t init_last_ = 0;
};

}  // namespace bc
