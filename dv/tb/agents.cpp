#include "agents.h"

#include <algorithm>

namespace bc {

TxnPtr MeshMaster::write(uint32_t addr, const std::vector<uint64_t> &data,
                         const std::vector<uint8_t> &strb, uint8_t len, uint8_t size,
                         uint8_t burst) {
  return remote ? bench_.rd_write(addr, data, strb, len, size, burst)
                : bench_.db_write(addr, data, strb, len, size, burst);
}

TxnPtr MeshMaster::read(uint32_t addr, uint8_t len, uint8_t size) {
  return remote ? bench_.rd_read(addr, len, size) : bench_.db_read(addr, len, size);
}

void MeshMaster::drive(uint64_t cycle) {
  if (!enabled) return;
  auto &rng = remote ? bench_.remote_rng : bench_.rng;
  const AxiMaster &port = remote ? bench_.rd : bench_.db;
  if (port.writes_open() - port.writes_unanswered() >= backlog) return;
  if (int(rng() % 100) >= rate_pct) return;

  if (illegal_pct > 0 && int(rng() % 100) < illegal_pct) {
    submit_illegal();
    return;
  }
  unsigned file = pick_file ? pick_file() : unsigned(rng() % NUM_FILES);
  uint32_t identity = pick_identity ? pick_identity(file) : uint32_t(1 + rng() % (NUM_IDS - 1));
  if (drop_pct > 0 && int(rng() % 100) < drop_pct)
    identity = rng() & 1 ? 0 : uint32_t(NUM_IDS + rng() % 5000);
  if (remote)
    bench_.remote_doorbell(file, identity);
  else
    bench_.doorbell(file, identity);
  ++doorbells;
}

void MeshMaster::submit_illegal() {
  ++illegal;
  auto &rng = remote ? bench_.remote_rng : bench_.rng;
  unsigned file = unsigned(rng() % NUM_FILES);
  uint32_t page = BC_DB_PAGE(file);
  uint64_t data = 1 + rng() % (NUM_IDS - 1);
  switch (rng() % 9) {
    case 0:
      write(BC_DB_PAGE(NUM_FILES) + uint32_t(rng() % 0x100000) * 4, {data}, {0x0F},
                      0, 2, BURST_INCR);
      break;
    case 1:
      write(page + 4 * uint32_t(1 + rng() % 1023), {data}, {0x0F}, 0, 2, BURST_INCR);
      break;
    case 2:
      write(page, {data}, {0xFF}, 0, 3, BURST_INCR);
      break;
    case 3: {
      static const uint8_t strobes[] = {0x01, 0x03, 0x07, 0x0E, 0xF0, 0xFF, 0x00, 0x1F};
      write(page, {data}, {strobes[rng() % 8]}, 0, 2, BURST_INCR);
      break;
    }
    case 4: {
      uint8_t len = uint8_t(1 + rng() % 7);
      std::vector<uint64_t> beats(len + 1, data);
      std::vector<uint8_t> strobes(len + 1, 0x0F);
      write(page, beats, strobes, len, 2, rng() & 1 ? BURST_INCR : BURST_FIXED);
      break;
    }
    case 5:
      write(page, {data}, {0x0F}, 0, 2, BURST_WRAP);
      break;
    case 6:
      write(page, {data}, {0x0F}, 0, uint8_t(rng() & 1 ? 0 : 1), BURST_INCR);
      break;
    case 7:
      read((page + uint32_t(rng() % BC_PAGE_BYTES)) & ~3u, uint8_t(rng() % 4));
      break;
    default:
      read(BC_DB_PAGE(NUM_FILES) + uint32_t(rng() % BC_PAGE_BYTES) * 8, uint8_t(rng() % 4),
                     3);
      break;
  }
}

RemoteMesh::RemoteMesh(Bench &bench, MeshMaster &mesh)
    : remote(bench, true), bench_(bench), mesh_(mesh) {
  enables_.assign(BC_REMOTE_EN_REG(NUM_FILES - 1) + 1, 0);
}

void RemoteMesh::reset() {
  std::fill(enables_.begin(), enables_.end(), 0);
  closed_.clear();
  reopen_ = true;
  opening_.reset();
}

ApbPtr RemoteMesh::write_enables(unsigned reg) {
  return bench_.apb_post(true, uint16_t(BC_CFG_REMOTE_EN(reg)), enables_[reg]);
}

// the traffic waits for the files to be opened
void RemoteMesh::drive(uint64_t cycle) {
  remote.enabled = mesh_.enabled && !reopen_ && opening_ && opening_->done;
  remote.rate_pct = mesh_.rate_pct * share_pct / 100;
  remote.illegal_pct = mesh_.illegal_pct;
  remote.drop_pct = mesh_.drop_pct;
  remote.read_pct = mesh_.read_pct;
  remote.backlog = mesh_.backlog;
  remote.pick_file = mesh_.pick_file;
  remote.pick_identity = mesh_.pick_identity;
  remote.drive(cycle);

  if (!bench_.apb.idle()) return;
  if (reopen_) {
    reopen_ = false;
    for (unsigned reg = 0; reg < enables_.size(); ++reg) {
      enables_[reg] = remote_en_mask(reg, built_size());
      opening_ = write_enables(reg);
    }
    return;
  }
  if (toggle_per_mille == 0 || bench_.remote_rng() % 1000 >= toggle_per_mille) return;
  ++toggles;
  const bool reopen =
      closed_.size() >= max_closed || (!closed_.empty() && bench_.remote_rng() % 2);
  if (reopen) {
    const size_t index = bench_.remote_rng() % closed_.size();
    const unsigned file = closed_[index];
    closed_.erase(closed_.begin() + long(index));
    enables_[BC_REMOTE_EN_REG(file)] |= BC_REMOTE_EN_BIT(file);
    write_enables(BC_REMOTE_EN_REG(file));
    return;
  }

  // a closing write is followed by a STATUS read, whose REMOTE_BUSY the scoreboard checks
  const unsigned file =
      mesh_.pick_file ? mesh_.pick_file() : unsigned(bench_.remote_rng() % NUM_FILES);
  if (!(enables_[BC_REMOTE_EN_REG(file)] & BC_REMOTE_EN_BIT(file))) return;
  closed_.push_back(file);
  enables_[BC_REMOTE_EN_REG(file)] &= ~BC_REMOTE_EN_BIT(file);
  write_enables(BC_REMOTE_EN_REG(file));
  bench_.apb_post(false, BC_CFG_STATUS);
}

CoreClaimer::CoreClaimer(Bench &bench) : bench_(bench), doorbells_seen_(doorbells_accepted()) {
  outstanding_.fill(0);
}

uint64_t CoreClaimer::doorbells_accepted() const {
  return bench_.db.writes_accepted + bench_.rd.writes_accepted;
}

void CoreClaimer::drive(uint64_t cycle) {
  const uint64_t doorbells = doorbells_accepted();
  const uint64_t new_doorbells = doorbells - doorbells_seen_;
  doorbells_seen_ = doorbells;
  if (!enabled) return;
  const bool by_doorbells = per_mille_of_doorbells > 0;
  credit_ += by_doorbells ? unsigned(per_mille_of_doorbells * new_doorbells) : per_mille;
  if (credit_ < 1000) return;
  if (!by_doorbells) credit_ -= 1000;

  unsigned slot = 0;
  bool found = false;
  unsigned start = unsigned(bench_.rng() % NUM_FILES);
  for (unsigned n = 0; n < NUM_FILES && !found; ++n) {
    unsigned candidate = (start + n) % NUM_FILES;
    if (slot_filter && !slot_filter(candidate)) continue;
    if (outstanding_[candidate] >= max_per_slot) continue;
    if (follow_lines && !bench_.irq(candidate)) continue;
    slot = candidate;
    found = true;
  }
  if (!found) return;
  if (by_doorbells) credit_ -= 1000;

  ++claims;
  ++outstanding_[slot];
  TxnPtr txn = bench_.rg_read(slot, BC_RG_CLAIM);
  txn->on_done = [this, slot](AxiTxn &done) {
    if (outstanding_[slot] > 0) --outstanding_[slot];
    uint32_t result = done.rdata.empty() ? 0 : uint32_t(done.rdata[0]);
    if (BC_CLAIM_ID(result) == 0) return;
    if (complete_pct > 0 && int(bench_.rng() % 100) < complete_pct)
      bench_.rg_write32(slot, BC_RG_COMPLETE, result);
  };
}

std::vector<uint64_t> SaveRestore::read_array(unsigned slot, uint32_t base) {
  std::vector<uint64_t> words;
  unsigned word = 0;
  std::vector<TxnPtr> reads;
  while (word < WORDS) {
    unsigned count = std::min<unsigned>(WORDS - word, 1 + unsigned(bench_.rng() % WORDS));
    reads.push_back(bench_.rg_read(slot, base + 8 * word, uint8_t(count - 1), 3,
                                   count == 1 && (bench_.rng() & 1) ? BURST_FIXED : BURST_INCR));
    word += count;
  }
  for (auto &txn : reads) {
    bench_.wait(txn);
    for (auto data : txn->rdata) words.push_back(data);
  }
  return words;
}

void SaveRestore::write_array(unsigned slot, uint32_t base,
                              const std::array<uint64_t, WORDS> &words) {
  unsigned word = 0;
  std::vector<TxnPtr> writes;
  while (word < WORDS) {
    unsigned count = std::min<unsigned>(WORDS - word, 1 + unsigned(bench_.rng() % WORDS));
    std::vector<uint64_t> data(words.begin() + word, words.begin() + word + count);
    writes.push_back(bench_.rg_write(slot, base + 8 * word, data, 3, BURST_INCR));
    word += count;
  }
  for (auto &txn : writes) bench_.wait(txn);
}

SaveRestore::Image SaveRestore::save(unsigned slot) {
  Image image;
  auto enable = read_array(slot, BC_RG_ENABLE(0));
  auto pending = read_array(slot, BC_RG_TAKE(0));
  for (unsigned word = 0; word < WORDS && word < pending.size(); ++word) {
    image.pending[word] = pending[word];
    image.enable[word] = enable[word];
  }
  image.threshold = uint32_t(bench_.rg_read_now(slot, BC_RG_THRESHOLD));
  image.deliver = uint32_t(bench_.rg_read_now(slot, BC_RG_DELIVER));
  return image;
}

void SaveRestore::restore(unsigned slot, const Image &image) {
  write_array(slot, BC_RG_ENABLE(0), image.enable);
  bench_.rg_write_now(slot, BC_RG_THRESHOLD, image.threshold);
  bench_.rg_write_now(slot, BC_RG_DELIVER, image.deliver);
  write_array(slot, BC_RG_RESTORE(0), image.pending);
}

void WiredDevices::drive(uint64_t cycle) {
  if (!enabled) return;
  for (unsigned source = 0; source < NUM_WIRED; ++source) {
    if (int(bench_.rng() % 1000) < toggle_per_mille) {
      level_[source] = !level_[source];
      if (level_[source]) ++edges;
    }
    bench_.set_wired(source, level_[source]);
  }
}

}  // namespace bc
