#pragma once

#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "bc_model.h"
#include "bc_rate_model.h"

namespace bc {

enum class Port : uint8_t { Doorbell, Register, Remote };

// Checks the configuration registers of units modelled outside the core. It
// returns true for the addresses it owns, which the scoreboard then leaves alone.
class CfgMonitor {
 public:
  virtual ~CfgMonitor() = default;
  virtual bool apb(uint64_t cycle, bool write, uint32_t addr, uint32_t wdata, uint32_t rdata,
                   bool slverr) = 0;
  virtual void reset() {}
};

// Cycle numbers count rising edges of i_clk. A handshake belongs to the cycle
// whose closing edge samples valid and ready both high. Report every handshake
// of a cycle before the end_cycle() call of that cycle, in any order.
class Scoreboard {
 public:
  explicit Scoreboard(const Geometry& geometry = Geometry::full());
  ~Scoreboard();
  Scoreboard(const Scoreboard&) = delete;
  Scoreboard& operator=(const Scoreboard&) = delete;

  // axi handshakes of any port
  void aw(Port port, uint64_t cycle, uint32_t id, uint32_t addr, unsigned len, unsigned size,
          unsigned burst, unsigned device = 0);
  void w(Port port, uint64_t cycle, uint64_t data, uint32_t strb, bool last);
  void b(Port port, uint64_t cycle, uint32_t id, unsigned resp);
  void ar(Port port, uint64_t cycle, uint32_t id, uint32_t addr, unsigned len, unsigned size,
          unsigned burst);
  void r(Port port, uint64_t cycle, uint32_t id, uint64_t data, unsigned resp, bool last);

  // apb transfer, in the cycle of its access phase with o_apb_pready high; setup
  // is the cycle of its setup phase, taken as the cycle before when not given
  void apb(uint64_t cycle, bool write, uint32_t addr, uint32_t wdata, uint32_t rdata,
           bool slverr, uint64_t setup = UINT64_MAX);

  // Once per cycle, after the handshakes, with the output values seen during
  // the cycle. irq_words holds o_irq as 32-bit words, slot s in bit s % 32 of
  // word s / 32 (the layout of a Verilator wide signal). A cycle with rst_n low
  // abandons every open transaction and resets the model.
  void end_cycle(uint64_t cycle, bool rst_n, const uint32_t* irq_words, bool err_irq);
  // o_qacceptn as seen in the cycle of the next end_cycle(), high when not given
  void q_channel(bool qacceptn);

  // the rate limiters as the responses so far have narrowed them
  const RateModel& rate() const;

  // A SET from a wired source, ordered anywhere from cycle on and against no
  // port. wired_settled() orders it before every operation accepted after cycle.
  uint64_t wired_set(uint64_t cycle, unsigned file, unsigned identity);
  void wired_settled(unsigned file, uint64_t uid, uint64_t cycle);
  // the message reached its bank router by cycle, which bounds its line like
  // that of an operation that left its port then
  void wired_offered(unsigned file, uint64_t uid, uint64_t cycle);

  // The message of a wired_set() may land as another set instead, exactly one
  // of them in all (its entry rewritten while it waits, or a steering pointer
  // that is not known). Returns the operation to settle, or 0 when none was made.
  uint64_t wired_target(unsigned file, uint64_t uid, unsigned other_file, unsigned identity,
                        uint64_t cycle);
  // the message may also land nowhere, its source disabled while it waits
  void wired_droppable(unsigned file, uint64_t uid, uint64_t cycle);
  // a message that may land as this set or not at all, for example one that
  // was dropped for an empty core set that is written while it waits
  uint64_t wired_maybe(uint64_t cycle, unsigned file, unsigned identity);

  void set_cfg_monitor(CfgMonitor* monitor);

  // slot map as the register port uses it for addresses accepted from now on
  unsigned file_in_slot(unsigned slot) const;
  unsigned slot_of(unsigned file) const;
  ModerationSettings moderation(unsigned file) const;

  // optional, once per cycle: the ports of the units not yet present
  void power_ports(uint64_t cycle, bool qreqn, bool qacceptn, bool qdeny, bool qactive,
                   bool any_valid_or_select, bool any_wake_req);

  // Expected state of a file. While writes to the file race an open read, or
  // an injected double-bit error has not been located, several states can be
  // allowed; file_known() is false then and possible_files() lists them.
  bool file_known(unsigned file) const;
  FileState expected_file(unsigned file) const;
  std::vector<FileState> possible_files(unsigned file) const;

  // first cycle at which the axi ports may accept, 0 before the reset ends
  uint64_t earliest_ready_cycle() const;
  bool transactions_open() const;

  // End of test: flags open transactions and any check that could not run.
  void finish(uint64_t cycle);

  bool passed() const;
  uint64_t checks() const;
  // APB transfers to the remote port's counters and REMOTE_EN registers checked
  uint64_t remote_register_checks() const;
  // APB transfers to the mapped registers of the limiter windows checked
  uint64_t limit_register_checks() const;
  uint64_t mismatches() const;
  std::string summary() const;

  // mismatch messages go here, at most max_messages of them (default stderr, 20)
  void set_log(FILE* log, unsigned max_messages);

  const Geometry& geometry() const;

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
};

}  // namespace bc
