#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <vector>

#include "bench.h"

namespace bc {

// doorbell traffic on the mesh port, or on the remote doorbell port
class MeshMaster : public Agent {
 public:
  explicit MeshMaster(Bench &bench, bool remote = false) : remote(remote), bench_(bench) {}
  void drive(uint64_t cycle) override;
  void reset() override {}

  const bool remote;
  bool enabled = false;
  int rate_pct = 100;
  int illegal_pct = 0;
  int read_pct = 0;
  int drop_pct = 0;
  unsigned backlog = 4;
  std::function<unsigned()> pick_file;
  std::function<uint32_t(unsigned)> pick_identity;

  uint64_t doorbells = 0;
  uint64_t illegal = 0;

  void submit_illegal();

 private:
  TxnPtr write(uint32_t addr, const std::vector<uint64_t> &data, const std::vector<uint8_t> &strb,
               uint8_t len, uint8_t size, uint8_t burst);
  TxnPtr read(uint32_t addr, uint8_t len, uint8_t size = 2);

  Bench &bench_;
};

// Remote doorbells beside a mesh master, to its files and identities at a
// share of its rate. Every file is open to them, except up to max_closed
// files that a toggle closes and a later one opens again. A reset closes
// every file, so the files are opened again after it.
class RemoteMesh : public Agent {
 public:
  RemoteMesh(Bench &bench, MeshMaster &mesh);
  void drive(uint64_t cycle) override;
  void reset() override;

  int share_pct = 50;
  unsigned toggle_per_mille = 3;
  unsigned max_closed = 2;
  MeshMaster remote;
  uint64_t toggles = 0;

 private:
  ApbPtr write_enables(unsigned reg);

  Bench &bench_;
  MeshMaster &mesh_;
  std::vector<uint32_t> enables_;
  std::vector<unsigned> closed_;
  bool reopen_ = true;
  ApbPtr opening_;
};

// cores watching their slot lines and claiming
class CoreClaimer : public Agent {
 public:
  explicit CoreClaimer(Bench &bench);
  void drive(uint64_t cycle) override;
  void reset() override { outstanding_.fill(0); }

  bool enabled = false;
  // claims started per 1,000 cycles over all cores
  unsigned per_mille = 100;
  // When not 0, claims started per 1,000 doorbells accepted on both doorbell
  // ports instead of per_mille, and a claim that finds no slot to go to keeps
  // its credit until one is found.
  unsigned per_mille_of_doorbells = 0;
  unsigned max_per_slot = 1;
  int complete_pct = 0;
  // claims go only to slots with their line asserted
  bool follow_lines = true;
  std::function<bool(unsigned)> slot_filter;

  uint64_t claims = 0;

 private:
  uint64_t doorbells_accepted() const;

  Bench &bench_;
  unsigned credit_ = 0;
  uint64_t doorbells_seen_ = 0;
  std::array<unsigned, NUM_FILES> outstanding_;
};

// hypervisor save and restore of one file through the register port
class SaveRestore {
 public:
  struct Image {
    std::array<uint64_t, WORDS> pending{};
    std::array<uint64_t, WORDS> enable{};
    uint32_t threshold = 0;
    uint32_t deliver = 0;
  };
  explicit SaveRestore(Bench &bench) : bench_(bench) {}

  // TAKE and ENABLE bursts split at random points, so the port sees several lengths
  Image save(unsigned slot);
  void restore(unsigned slot, const Image &image);

 private:
  std::vector<uint64_t> read_array(unsigned slot, uint32_t base);
  void write_array(unsigned slot, uint32_t base, const std::array<uint64_t, WORDS> &words);
  Bench &bench_;
};

// wired devices, level and edge
class WiredDevices : public Agent {
 public:
  explicit WiredDevices(Bench &bench) : bench_(bench) { level_.fill(false); }
  void drive(uint64_t cycle) override;
  void reset() override { level_.fill(false); }

  bool enabled = false;
  int toggle_per_mille = 20;
  uint64_t edges = 0;

 private:
  Bench &bench_;
  std::array<bool, NUM_WIRED> level_;
};

}  // namespace bc
