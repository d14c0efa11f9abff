#include "bc_model.h"

#include <algorithm>

namespace bc {

namespace {

constexpr uint32_t ID_MASK = BC_CLAIM_ID(~0u);
constexpr uint32_t INJECT_MASK = BC_INJECT_VALUE(~0u, ~0u, ~0u, true);
constexpr uint32_t INJECT_ARMED = BC_INJECT_ARMED;
constexpr unsigned ROW_DATA_BITS = 72;
constexpr unsigned ROW_BITS = 144;

uint64_t word_mask(unsigned word) { return word == 0 ? ~uint64_t{1} : ~uint64_t{0}; }

bool valid_identity(uint64_t identity, const Geometry& geometry) {
  return identity >= 1 && identity < geometry.num_ids;
}

uint32_t saturating_add(uint32_t value) { return value == UINT32_MAX ? value : value + 1; }

}  // namespace

unsigned Geometry::bank_bits() const {
  unsigned bits = 0;
  while ((1u << bits) < num_banks) ++bits;
  return bits;
}

unsigned Geometry::bank_of(unsigned file) const {
  const unsigned bits = bank_bits();
  if (bits == 0) return 0;
  unsigned bank = 0;
  for (unsigned rest = file; rest != 0; rest >>= bits) bank ^= rest & ((1u << bits) - 1);
  return bank;
}

const char* resp_name(Resp resp) {
  switch (resp) {
    case Resp::Okay:
      return "OKAY";
    case Resp::ExOkay:
      return "EXOKAY";
    case Resp::SlvErr:
      return "SLVERR";
    case Resp::DecErr:
      return "DECERR";
  }
  return "?";
}

bool FileState::operator==(const FileState& other) const {
  return pending == other.pending && enable == other.enable && threshold == other.threshold &&
         deliver == other.deliver;
}

size_t FileState::hash() const {
  uint64_t value = 0x9E3779B97F4A7C15ull ^ threshold ^ (uint64_t{deliver} << 32);
  for (unsigned w = 0; w < MAX_WORDS; ++w) {
    value = (value ^ pending[w]) * 0x100000001B3ull;
    value = (value ^ enable[w]) * 0x100000001B3ull;
  }
  return static_cast<size_t>(value ^ (value >> 29));
}

unsigned best_identity(const FileState& state, const Geometry& geometry) {
  for (unsigned w = 0; w < geometry.words(); ++w) {
    const uint64_t ready = state.pending[w] & state.enable[w] & word_mask(w);
    if (ready != 0) return w * 64 + static_cast<unsigned>(__builtin_ctzll(ready));
  }
  return 0;
}

unsigned deliverable_identity(const FileState& state, const Geometry& geometry) {
  if (!state.deliver) return 0;
  const unsigned best = best_identity(state, geometry);
  if (best == 0) return 0;
  if (state.threshold != 0 && best >= state.threshold) return 0;
  return best;
}

bool is_deliverable(const FileState& state, const Geometry& geometry) {
  return deliverable_identity(state, geometry) != 0;
}

uint32_t claim_result(unsigned file, unsigned identity) {
  if (identity == 0) return 0;
  return (file << CLAIM_FILE_LSB) | (identity & ID_MASK);
}

const char* op_name(OpKind kind) {
  switch (kind) {
    case OpKind::Set:
      return "SET";
    case OpKind::ClearPend:
      return "CLEAR_PEND";
    case OpKind::SetEn:
      return "SET_EN";
    case OpKind::ClearEn:
      return "CLEAR_EN";
    case OpKind::WritePend:
      return "PENDING write";
    case OpKind::WriteEn:
      return "ENABLE write";
    case OpKind::Restore:
      return "RESTORE";
    case OpKind::WriteThreshold:
      return "THRESHOLD write";
    case OpKind::WriteDeliver:
      return "DELIVER write";
    case OpKind::Complete:
      return "COMPLETE";
    case OpKind::ReadPend:
      return "PENDING read";
    case OpKind::ReadEn:
      return "ENABLE read";
    case OpKind::Take:
      return "TAKE";
    case OpKind::Claim:
      return "CLAIM";
    case OpKind::Top:
      return "TOP";
    case OpKind::ReadThreshold:
      return "THRESHOLD read";
    case OpKind::ReadDeliver:
      return "DELIVER read";
  }
  return "?";
}

bool op_is_read(OpKind kind) { return kind >= OpKind::ReadPend; }

bool op_touches_word(const FileOp& op, unsigned word, const FileState& before,
                     const Geometry& geometry) {
  switch (op.kind) {
    case OpKind::Set:
    case OpKind::ClearPend:
    case OpKind::SetEn:
    case OpKind::ClearEn:
      return op.data / 64 == word;
    case OpKind::WritePend:
    case OpKind::WriteEn:
    case OpKind::Restore:
    case OpKind::ReadPend:
    case OpKind::ReadEn:
    case OpKind::Take:
      return op.word == word;
    case OpKind::Claim: {
      const unsigned identity = deliverable_identity(before, geometry);
      return identity != 0 && identity / 64 == word;
    }
    default:
      return false;
  }
}

uint64_t apply_op(FileState& state, unsigned file, const FileOp& op, const Geometry& geometry) {
  const unsigned word = op.word;
  switch (op.kind) {
    case OpKind::Set:
      state.pending[op.data / 64] |= uint64_t{1} << (op.data % 64);
      return 0;
    case OpKind::ClearPend:
      state.pending[op.data / 64] &= ~(uint64_t{1} << (op.data % 64));
      return 0;
    case OpKind::SetEn:
      state.enable[op.data / 64] |= uint64_t{1} << (op.data % 64);
      return 0;
    case OpKind::ClearEn:
      state.enable[op.data / 64] &= ~(uint64_t{1} << (op.data % 64));
      return 0;
    case OpKind::WritePend:
      state.pending[word] = op.data & word_mask(word);
      return 0;
    case OpKind::WriteEn:
      state.enable[word] = op.data & word_mask(word);
      return 0;
    case OpKind::Restore:
      state.pending[word] |= op.data & word_mask(word);
      return 0;
    case OpKind::WriteThreshold:
      state.threshold = static_cast<uint32_t>(op.data) & ID_MASK;
      return 0;
    case OpKind::WriteDeliver:
      state.deliver = (op.data & 1) != 0;
      return 0;
    case OpKind::Complete:
      return 0;
    case OpKind::ReadPend:
      return state.pending[word];
    case OpKind::ReadEn:
      return state.enable[word];
    case OpKind::Take: {
      const uint64_t value = state.pending[word];
      state.pending[word] = 0;
      return value;
    }
    case OpKind::Claim: {
      const unsigned identity = deliverable_identity(state, geometry);
      if (identity != 0) state.pending[identity / 64] &= ~(uint64_t{1} << (identity % 64));
      return claim_result(file, identity);
    }
    case OpKind::Top:
      return claim_result(file, deliverable_identity(state, geometry));
    case OpKind::ReadThreshold:
      return state.threshold;
    case OpKind::ReadDeliver:
      return state.deliver ? 1 : 0;
  }
  return 0;
}

WriteDecode decode_doorbell_write(const AddrPhase& aw, const std::vector<WriteBeat>& beats,
                                  const Geometry& geometry) {
  WriteDecode decode;
  if (aw.addr >= geometry.decoded_bytes()) {
    decode.resp = Resp::DecErr;
    decode.counted_error = true;
    return decode;
  }
  decode.file = aw.addr / PAGE_BYTES;
  const bool legal = aw.len == 0 && aw.burst <= 1 && aw.size == 2 &&
                     (aw.addr % PAGE_BYTES) == 0 && beats.size() == 1 && beats[0].strb == 0x0F;
  if (!legal) {
    decode.resp = Resp::SlvErr;
    decode.counted_error = true;
    return decode;
  }
  const uint64_t identity = beats[0].data & 0xFFFFFFFFull;
  if (!valid_identity(identity, geometry)) {
    decode.dropped = true;
    return decode;
  }
  decode.ops.push_back(FileOp{OpKind::Set, static_cast<unsigned>(identity / 64), identity});
  return decode;
}

ReadDecode decode_doorbell_read(const AddrPhase& ar, const Geometry& geometry) {
  ReadDecode decode;
  decode.beats = ar.len + 1;
  decode.counted_error = true;
  decode.resp = ar.addr >= geometry.decoded_bytes() ? Resp::DecErr : Resp::SlvErr;
  decode.file = ar.addr / PAGE_BYTES;
  return decode;
}

WriteDecode decode_remote_write(const AddrPhase& aw, const std::vector<WriteBeat>& beats,
                                bool file_open, const Geometry& geometry) {
  WriteDecode decode = decode_doorbell_write(aw, beats, geometry);
  if (decode.counted_error || file_open) return decode;
  decode.resp = Resp::SlvErr;
  decode.counted_error = true;
  decode.refused = true;
  decode.dropped = false;
  decode.ops.clear();
  return decode;
}

namespace {

enum class Access { None, Read, Write, ReadWrite };

struct RegInfo {
  bool mapped = false;
  bool array = false;
  Access access = Access::None;
  uint32_t base = 0;
  unsigned first_word = 0;
};

RegInfo lookup_register(uint32_t offset, const Geometry& geometry) {
  RegInfo info;
  if (offset % 8 != 0) return info;
  if (offset <= reg::COMPLETE) {
    info.mapped = true;
    info.base = offset;
    switch (offset) {
      case reg::CLAIM:
      case reg::TOP:
        info.access = Access::Read;
        break;
      case reg::THRESHOLD:
      case reg::DELIVER:
        info.access = Access::ReadWrite;
        break;
      default:
        info.access = Access::Write;
        break;
    }
    return info;
  }
  if (offset < reg::PENDING || offset >= reg::RESTORE + 0x80) return info;
  info.base = reg::PENDING + (offset - reg::PENDING) / 0x80 * 0x80;
  info.first_word = (offset - info.base) / 8;
  if (info.first_word >= geometry.words()) return info;
  info.mapped = true;
  info.array = true;
  switch (info.base) {
    case reg::PENDING:
    case reg::ENABLE:
      info.access = Access::ReadWrite;
      break;
    case reg::TAKE:
      info.access = Access::Read;
      break;
    default:
      info.access = Access::Write;
      break;
  }
  return info;
}

bool shape_legal(const RegInfo& info, const AddrPhase& phase, const Geometry& geometry) {
  if (info.array) {
    if (phase.size != 3) return false;
    if (phase.burst == 0) return phase.len == 0;
    if (phase.burst != 1) return false;
    return phase.len < 16 && info.first_word + phase.len < geometry.words();
  }
  return phase.size == 2 && phase.len == 0 && phase.burst <= 1;
}

bool can_read(Access access) { return access == Access::Read || access == Access::ReadWrite; }
bool can_write(Access access) { return access == Access::Write || access == Access::ReadWrite; }

}  // namespace

WriteDecode decode_register_write(const AddrPhase& aw, const std::vector<WriteBeat>& beats,
                                  const Geometry& geometry) {
  WriteDecode decode;
  if (aw.addr >= geometry.decoded_bytes()) {
    decode.resp = Resp::DecErr;
    decode.counted_error = true;
    return decode;
  }
  decode.file = aw.addr / PAGE_BYTES;
  const RegInfo info = lookup_register(aw.addr % PAGE_BYTES, geometry);
  if (!info.mapped || !can_write(info.access) || !shape_legal(info, aw, geometry) ||
      beats.size() != aw.len + 1u) {
    decode.resp = Resp::SlvErr;
    decode.counted_error = true;
    return decode;
  }

  // 32-bit registers
  if (!info.array) {
    if (beats[0].strb != 0x0F) {
      decode.resp = Resp::SlvErr;
      decode.counted_error = true;
      return decode;
    }
    const uint64_t value = beats[0].data & 0xFFFFFFFFull;
    const unsigned word = static_cast<unsigned>(value / 64);
    switch (info.base) {
      case reg::THRESHOLD:
        decode.ops.push_back(FileOp{OpKind::WriteThreshold, 0, value & ID_MASK});
        break;
      case reg::DELIVER:
        decode.ops.push_back(FileOp{OpKind::WriteDeliver, 0, value & 1});
        break;
      case reg::COMPLETE:
        break;
      default: {
        if (!valid_identity(value, geometry)) break;
        OpKind kind = OpKind::Set;
        if (info.base == reg::CLEAR_PEND) kind = OpKind::ClearPend;
        if (info.base == reg::SET_EN) kind = OpKind::SetEn;
        if (info.base == reg::CLEAR_EN) kind = OpKind::ClearEn;
        decode.ops.push_back(FileOp{kind, word, value});
        break;
      }
    }
    return decode;
  }

  // arrays, a bad strobe skips its beat only
  OpKind kind = OpKind::Restore;
  if (info.base == reg::PENDING) kind = OpKind::WritePend;
  if (info.base == reg::ENABLE) kind = OpKind::WriteEn;
  for (unsigned beat = 0; beat < beats.size(); ++beat) {
    const unsigned word = info.first_word + (aw.burst == 1 ? beat : 0);
    if (beats[beat].strb != 0xFF) {
      decode.resp = Resp::SlvErr;
      decode.counted_error = true;
      continue;
    }
    decode.ops.push_back(FileOp{kind, word, beats[beat].data, beat});
  }
  return decode;
}

ReadDecode decode_register_read(const AddrPhase& ar, const Geometry& geometry) {
  ReadDecode decode;
  decode.beats = ar.len + 1;
  if (ar.addr >= geometry.decoded_bytes()) {
    decode.resp = Resp::DecErr;
    decode.counted_error = true;
    return decode;
  }
  decode.file = ar.addr / PAGE_BYTES;
  const RegInfo info = lookup_register(ar.addr % PAGE_BYTES, geometry);
  if (!info.mapped || !can_read(info.access) || !shape_legal(info, ar, geometry)) {
    decode.resp = Resp::SlvErr;
    decode.counted_error = true;
    return decode;
  }
  if (!info.array) {
    OpKind kind = OpKind::Claim;
    if (info.base == reg::TOP) kind = OpKind::Top;
    if (info.base == reg::THRESHOLD) kind = OpKind::ReadThreshold;
    if (info.base == reg::DELIVER) kind = OpKind::ReadDeliver;
    decode.ops.push_back(FileOp{kind, 0, 0});
    return decode;
  }
  OpKind kind = OpKind::Take;
  if (info.base == reg::PENDING) kind = OpKind::ReadPend;
  if (info.base == reg::ENABLE) kind = OpKind::ReadEn;
  for (unsigned beat = 0; beat < decode.beats; ++beat)
    decode.ops.push_back(FileOp{kind, info.first_word + (ar.burst == 1 ? beat : 0), 0, beat});
  return decode;
}

namespace {

// the other beats get a zero strobe, which leaves them out of the decode
bool pick_beat(const WriteDecode& decode, unsigned beat, FileOp& op) {
  for (const FileOp& each : decode.ops) {
    if (each.beat != beat) continue;
    op = each;
    return true;
  }
  return false;
}

std::vector<WriteBeat> lone_beat(const AddrPhase& aw, unsigned beat, const WriteBeat& data) {
  std::vector<WriteBeat> beats(aw.len + 1u, WriteBeat{0, 0});
  if (beat < beats.size()) beats[beat] = data;
  return beats;
}

}  // namespace

bool decode_doorbell_beat(const AddrPhase& aw, unsigned beat, const WriteBeat& data,
                          const Geometry& geometry, FileOp& op) {
  return pick_beat(decode_doorbell_write(aw, lone_beat(aw, beat, data), geometry), beat, op);
}

bool decode_register_beat(const AddrPhase& aw, unsigned beat, const WriteBeat& data,
                          const Geometry& geometry, FileOp& op) {
  return pick_beat(decode_register_write(aw, lone_beat(aw, beat, data), geometry), beat, op);
}

namespace {

bool plain_register(uint32_t addr) {
  switch (addr) {
    case cfg::ID:
    case cfg::STATUS:
    case cfg::ERR_CTRL:
    case cfg::ERR_STATUS:
    case cfg::ERR_LOC:
    case cfg::ERR_CE_COUNT:
    case cfg::ERR_UE_COUNT:
    case cfg::INJECT:
    case cfg::DB_DROP_COUNT:
    case cfg::DB_ERR_COUNT:
    case cfg::REG_ERR_COUNT:
    case cfg::BANK_IDLE:
    case cfg::BANK_STATUS:
    case cfg::SRAM_READS:
    case cfg::SRAM_WRITES:
    case cfg::WIRED_DROP_COUNT:
    case cfg::MOD_PRESCALE:
    case cfg::REMOTE_DROP_COUNT:
    case cfg::REMOTE_ERR_COUNT:
    case cfg::RATE_PRESCALE:
      return true;
    default:
      return remote_en_index(addr) >= 0;
  }
}

}  // namespace

CfgDecode decode_cfg(uint32_t addr, const Geometry& geometry) {
  CfgDecode decode;
  if (addr < cfg::MODERATION) {
    decode.mapped = plain_register(addr);
    return decode;
  }
  const bool aligned = addr % 4 == 0;
  const uint32_t offset = addr & 0xFFF;
  switch (addr >> 12) {
    case cfg::MODERATION >> 12:
      decode.window = CfgWindow::Moderation;
      decode.index = offset / 4;
      decode.mapped = aligned && decode.index < geometry.files();
      break;
    case cfg::SLOT_FILE >> 12:
      if (addr == cfg::SWAP) {
        decode.window = CfgWindow::Swap;
        decode.mapped = true;
        break;
      }
      decode.window = CfgWindow::SlotFile;
      decode.index = offset / 4;
      decode.mapped = aligned && addr < cfg::SWAP && decode.index < geometry.files();
      break;
    case cfg::CORE_SET >> 12:
      decode.window = CfgWindow::CoreSet;
      decode.index = offset / 16;
      decode.word = (offset % 16) / 4;
      decode.mapped = aligned && decode.index < geometry.num_core_sets;
      break;
    case cfg::ROUTE >> 12:
      decode.window = CfgWindow::Route;
      decode.index = offset / 4;
      decode.mapped = aligned && decode.index < geometry.num_wired;
      break;
    case BC_DB_LIMIT_BASE >> 12:
      if (!in_limit_window(addr)) break;
      decode.window = CfgWindow::Limit;
      decode.mapped = decode_limit(addr).kind != LimitDecode::None;
      decode.index = decode_limit(addr).limiter;
      break;
    default:
      break;
  }
  return decode;
}

int remote_en_index(uint32_t addr) {
  const uint32_t stride = BC_CFG_REMOTE_EN(1) - BC_CFG_REMOTE_EN(0);
  if (addr < cfg::REMOTE_EN || addr % stride != 0) return -1;
  const uint32_t index = (addr - cfg::REMOTE_EN) / stride;
  return index < cfg::REMOTE_EN_REGS ? static_cast<int>(index) : -1;
}

uint32_t remote_en_mask(unsigned index, const Geometry& geometry) {
  uint32_t mask = 0;
  for (unsigned file = 0; file < geometry.files(); ++file)
    if (BC_REMOTE_EN_REG(file) == index) mask |= BC_REMOTE_EN_BIT(file);
  return mask;
}

bool cfg_is_mapped(uint32_t addr, const Geometry& geometry) {
  return decode_cfg(addr, geometry).mapped;
}

bool cfg_is_mapped(uint32_t addr) { return cfg_is_mapped(addr, Geometry::full()); }

bool cfg_may_wait(uint32_t addr, const Geometry& geometry) {
  const CfgDecode decode = decode_cfg(addr, geometry);
  return decode.mapped && decode.window != CfgWindow::None && decode.window != CfgWindow::Limit;
}

uint32_t cfg_write_mask(uint32_t addr) {
  switch (addr) {
    case cfg::ERR_CTRL:
      return BC_ERR_CTRL_UE_IRQ | BC_ERR_CTRL_THROTTLE_IRQ;
    case cfg::ERR_STATUS:
      return BC_ERR_STATUS_CE | BC_ERR_STATUS_UE;
    case cfg::INJECT:
      return INJECT_MASK;
    case cfg::BANK_IDLE:
      return BC_BANK_IDLE_MASK;
    case cfg::MOD_PRESCALE:
      return cfg::PRESCALE_MASK;
    case cfg::RATE_PRESCALE:
      return BC_RATE_PRESCALE_MASK;
    default:
      return 0;
  }
}

ModerationSettings ModerationSettings::from_register(uint32_t value) {
  ModerationSettings settings;
  settings.urgency = BC_MOD_URGENCY(value);
  settings.count = BC_MOD_COUNT(value);
  settings.timer = BC_MOD_TIMER(value);
  return settings;
}

uint32_t ModerationSettings::to_register() const {
  return BC_MOD_VALUE(urgency, count, timer);
}

ReleaseBounds timer_release_bounds(uint64_t accept, unsigned timer, unsigned prescale,
                                   const Geometry& geometry) {
  const uint64_t period = uint64_t{prescale} + 1;
  ReleaseBounds bounds;
  bounds.low_through = accept + (timer - 1) * period + 1;
  bounds.high_by = accept + LINE_BOUND_CYCLES + timer * period + geometry.files_per_bank();
  return bounds;
}

SwapRequest SwapRequest::from_register(uint32_t value) {
  return SwapRequest{BC_SWAP_FIRST(value), BC_SWAP_SECOND(value)};
}

uint32_t SwapRequest::to_register() const { return BC_SWAP_VALUE(first, second); }

bool swap_legal(const SwapRequest& request, const Geometry& geometry) {
  const unsigned files = geometry.files();
  const unsigned per_core = geometry.files_per_core;
  return request.first < files && request.second < files && request.first != request.second &&
         request.first % per_core != 0 && request.second % per_core != 0;
}

Injection Injection::from_register(uint32_t value) {
  Injection injection;
  injection.first_bit = BC_INJECT_FIRST(value);
  injection.second_bit = BC_INJECT_SECOND(value);
  injection.bank = BC_INJECT_BANK(value);
  injection.two_bits = (value & BC_INJECT_TWO) != 0;

  // a bit number named twice flips once
  unsigned bits[2] = {injection.first_bit, injection.second_bit};
  const unsigned count = injection.two_bits && bits[1] != bits[0] ? 2 : 1;
  for (unsigned i = 0; i < count; ++i) {
    if (bits[i] >= ROW_BITS) continue;
    if (bits[i] < ROW_DATA_BITS)
      ++injection.pend_flips;
    else
      ++injection.en_flips;
  }
  return injection;
}

uint64_t repaired_pending(unsigned word) { return word_mask(word); }

ErrLoc ErrLoc::from_register(uint32_t value) {
  ErrLoc loc;
  loc.row = BC_ERR_LOC_ROW(value);
  loc.bank = BC_ERR_LOC_BANK(value);
  loc.enable_word = (value & BC_ERR_LOC_ENABLE_WORD) != 0;
  loc.double_bit = (value & BC_ERR_LOC_DOUBLE) != 0;
  loc.valid = (value & BC_ERR_LOC_VALID) != 0;
  return loc;
}

uint32_t ErrLoc::to_register() const {
  if (!valid) return 0;
  return BC_ERR_LOC_VALUE(row, bank) | (enable_word ? BC_ERR_LOC_ENABLE_WORD : 0) |
         (double_bit ? BC_ERR_LOC_DOUBLE : 0) | BC_ERR_LOC_VALID;
}

Model::Model(const Geometry& geometry) : geometry_(geometry) { reset(); }

void Model::reset() {
  files_.assign(geometry_.files(), FileState{});
  err_ctrl_ = 0;
  err_status_ = 0;
  err_loc_ = 0;
  ce_count_ = 0;
  ue_count_ = 0;
  inject_ = 0;
  db_drop_count_ = 0;
  db_err_count_ = 0;
  reg_err_count_ = 0;
  remote_drop_count_ = 0;
  remote_err_count_ = 0;
  remote_en_.assign(cfg::REMOTE_EN_REGS, 0);
  bank_idle_ = cfg::BANK_IDLE_RESET;
  settings_.assign(geometry_.files(), ModerationSettings{});
  windows_.assign(geometry_.files(), ModerationState{});
  slot_file_.resize(geometry_.files());
  file_slot_.resize(geometry_.files());
  for (unsigned index = 0; index < geometry_.files(); ++index)
    slot_file_[index] = file_slot_[index] = index;
  prescale_ = 0;
  swap_busy_ = false;
  last_swap_ = 0;
  limiters_ = {};
  rate_prescale_ = 0;
  if (extension_ != nullptr) extension_->reset();
}

void Model::count(uint32_t& counter) { counter = saturating_add(counter); }

Resp Model::doorbell_write(const AddrPhase& aw, const std::vector<WriteBeat>& beats,
                           unsigned device) {
  const WriteDecode decode = decode_doorbell_write(aw, beats, geometry_);
  if (decode.counted_error) count(db_err_count_);
  if (decode.dropped) count(db_drop_count_);
  if (!decode.ops.empty() && !limit(LimitPort::Doorbell, device)) return Resp::SlvErr;
  for (const FileOp& op : decode.ops) execute(decode.file, op);
  return decode.resp;
}

bool Model::remote_open(unsigned file) const {
  return file < geometry_.files() && (remote_en_[BC_REMOTE_EN_REG(file)] & BC_REMOTE_EN_BIT(file)) != 0;
}

Resp Model::remote_write(const AddrPhase& aw, const std::vector<WriteBeat>& beats,
                         unsigned device) {
  const unsigned file = aw.addr / PAGE_BYTES;
  const WriteDecode decode = decode_remote_write(aw, beats, remote_open(file), geometry_);
  if (decode.counted_error) count(remote_err_count_);
  if (decode.dropped) count(remote_drop_count_);
  if (!decode.ops.empty() && !limit(LimitPort::Remote, device)) return Resp::SlvErr;
  for (const FileOp& op : decode.ops) execute(decode.file, op);
  return decode.resp;
}

// false when the doorbell is throttled
bool Model::limit(LimitPort port, unsigned device) {
  Limiters& limiters = limiters_[static_cast<unsigned>(port)];
  for (unsigned index = 0; index < NUM_LIMITERS; ++index) {
    if (!limiters.fields[index].matches(device)) continue;
    if (limiters.tokens[index] > 0) {
      --limiters.tokens[index];
      return true;
    }
    limiters.throttled |= 1u << index;
    count(limiters.throttle_count);
    return false;
  }
  return true;
}

void Model::rate_tick() {
  for (Limiters& limiters : limiters_)
    for (unsigned index = 0; index < NUM_LIMITERS; ++index)
      limiters.tokens[index] = std::min(limiters.fields[index].burst,
                                        limiters.tokens[index] + limiters.fields[index].rate);
}

void Model::quiescence_end() {
  for (Limiters& limiters : limiters_)
    for (unsigned index = 0; index < NUM_LIMITERS; ++index)
      if (limiters.fields[index].enable) limiters.tokens[index] = limiters.fields[index].burst;
}

unsigned Model::tokens(LimitPort port, unsigned limiter) const {
  return limiters_[static_cast<unsigned>(port)].tokens.at(limiter);
}

const LimiterFields& Model::limiter(LimitPort port, unsigned index) const {
  return limiters_[static_cast<unsigned>(port)].fields.at(index);
}

uint32_t Model::throttled(LimitPort port) const {
  return limiters_[static_cast<unsigned>(port)].throttled;
}

uint32_t Model::throttle_count(LimitPort port) const {
  return limiters_[static_cast<unsigned>(port)].throttle_count;
}

uint32_t Model::limit_read(const LimitDecode& decode) const {
  const Limiters& limiters = limiters_[static_cast<unsigned>(decode.port)];
  switch (decode.kind) {
    case LimitDecode::Match:
      return limiters.fields[decode.limiter].match_register();
    case LimitDecode::Cfg:
      return limiters.fields[decode.limiter].cfg_register();
    case LimitDecode::Tokens:
      return limiters.tokens[decode.limiter];
    case LimitDecode::Throttled:
      return limiters.throttled;
    case LimitDecode::ThrottleCount:
      return limiters.throttle_count;
    case LimitDecode::None:
      break;
  }
  return 0;
}

void Model::limit_write(const LimitDecode& decode, uint32_t data) {
  Limiters& limiters = limiters_[static_cast<unsigned>(decode.port)];
  switch (decode.kind) {
    case LimitDecode::Match:
      limiters.fields[decode.limiter].set_match(data);
      break;
    case LimitDecode::Cfg:
      limiters.fields[decode.limiter].set_cfg(data);
      limiters.tokens[decode.limiter] = limiters.fields[decode.limiter].burst;
      break;
    case LimitDecode::Throttled:
      limiters.throttled &= ~data;
      break;
    case LimitDecode::ThrottleCount:
      limiters.throttle_count = 0;
      break;
    case LimitDecode::Tokens:
    case LimitDecode::None:
      break;
  }
}

Resp Model::register_write(const AddrPhase& aw, const std::vector<WriteBeat>& beats) {
  const WriteDecode decode = decode_register_write(aw, beats, geometry_);
  if (decode.counted_error) count(reg_err_count_);
  for (const FileOp& op : decode.ops) execute(slot_file_[decode.file], op);
  return decode.resp;
}

Resp Model::doorbell_read(const AddrPhase& ar, std::vector<uint64_t>& data) {
  const ReadDecode decode = decode_doorbell_read(ar, geometry_);
  count(db_err_count_);
  data.assign(decode.beats, 0);
  return decode.resp;
}

Resp Model::remote_read(const AddrPhase& ar, std::vector<uint64_t>& data) {
  const ReadDecode decode = decode_doorbell_read(ar, geometry_);
  count(remote_err_count_);
  data.assign(decode.beats, 0);
  return decode.resp;
}

Resp Model::register_read(const AddrPhase& ar, std::vector<uint64_t>& data) {
  const ReadDecode decode = decode_register_read(ar, geometry_);
  data.assign(decode.beats, 0);
  if (decode.counted_error) {
    count(reg_err_count_);
    return decode.resp;
  }
  const unsigned file = slot_file_[decode.file];
  for (unsigned beat = 0; beat < decode.ops.size(); ++beat)
    data[beat] = execute(file, decode.ops[beat]);
  return decode.resp;
}

uint32_t Model::apb_read(uint32_t addr, bool& slverr) {
  uint32_t data = 0;
  if (extension_ != nullptr && extension_->cfg_read(addr, data, slverr)) return data;
  const CfgDecode decode = decode_cfg(addr, geometry_);
  slverr = !decode.mapped;
  if (!decode.mapped) return 0;
  switch (decode.window) {
    case CfgWindow::Moderation:
      return settings_[decode.index].to_register();
    case CfgWindow::SlotFile:
      return slot_file_[decode.index];
    case CfgWindow::Swap:
      return last_swap_ | (swap_busy_ ? cfg::SWAP_BUSY : 0);
    case CfgWindow::CoreSet:
    case CfgWindow::Route:
      return 0;
    case CfgWindow::Limit:
      return limit_read(decode_limit(addr));
    case CfgWindow::None:
      break;
  }
  switch (addr) {
    case cfg::RATE_PRESCALE:
      return rate_prescale_;
    case cfg::ID:
      return cfg::ID_VALUE;
    case cfg::STATUS:
      return cfg::STATUS_INIT_DONE | (swap_busy_ ? cfg::STATUS_SWAP_BUSY : 0);
    case cfg::MOD_PRESCALE:
      return prescale_;
    case cfg::ERR_CTRL:
      return err_ctrl_;
    case cfg::ERR_STATUS:
      return err_status_;
    case cfg::ERR_LOC:
      return err_loc_;
    case cfg::ERR_CE_COUNT:
      return ce_count_;
    case cfg::ERR_UE_COUNT:
      return ue_count_;
    case cfg::INJECT:
      return inject_;
    case cfg::DB_DROP_COUNT:
      return db_drop_count_;
    case cfg::DB_ERR_COUNT:
      return db_err_count_;
    case cfg::REG_ERR_COUNT:
      return reg_err_count_;
    case cfg::BANK_IDLE:
      return bank_idle_;
    case cfg::REMOTE_DROP_COUNT:
      return remote_drop_count_;
    case cfg::REMOTE_ERR_COUNT:
      return remote_err_count_;
    default:
      break;
  }
  const int remote = remote_en_index(addr);
  return remote >= 0 ? remote_en_[remote] : 0;
}

bool Model::apb_write(uint32_t addr, uint32_t data) {
  bool slverr = false;
  if (extension_ != nullptr && extension_->cfg_write(addr, data, slverr)) return !slverr;
  const CfgDecode decode = decode_cfg(addr, geometry_);
  if (!decode.mapped) return false;
  switch (decode.window) {
    case CfgWindow::Moderation:
      settings_[decode.index] = ModerationSettings::from_register(data);
      check_release(decode.index, true);
      return true;
    case CfgWindow::Swap: {
      const SwapRequest request = SwapRequest::from_register(data);
      if (swap_busy_ || !swap_legal(request, geometry_)) return false;
      std::swap(slot_file_[request.first], slot_file_[request.second]);
      file_slot_[slot_file_[request.first]] = request.first;
      file_slot_[slot_file_[request.second]] = request.second;
      last_swap_ = request.to_register();
      swap_busy_ = true;
      return true;
    }
    case CfgWindow::SlotFile:
    case CfgWindow::CoreSet:
    case CfgWindow::Route:
      return true;
    case CfgWindow::Limit:
      limit_write(decode_limit(addr), data);
      return true;
    case CfgWindow::None:
      break;
  }
  switch (addr) {
    case cfg::RATE_PRESCALE:
      rate_prescale_ = data & BC_RATE_PRESCALE_MASK;
      break;
    case cfg::MOD_PRESCALE:
      prescale_ = data & cfg::PRESCALE_MASK;
      break;
    case cfg::ERR_CTRL:
      err_ctrl_ = data & (BC_ERR_CTRL_UE_IRQ | BC_ERR_CTRL_THROTTLE_IRQ);
      break;
    case cfg::ERR_STATUS:
      err_status_ &= ~(data & 3);
      if (err_status_ == 0) err_loc_ = 0;
      break;
    case cfg::ERR_CE_COUNT:
      ce_count_ = 0;
      break;
    case cfg::ERR_UE_COUNT:
      ue_count_ = 0;
      break;
    case cfg::INJECT:
      inject_ = data & INJECT_MASK;
      break;
    case cfg::DB_DROP_COUNT:
      db_drop_count_ = 0;
      break;
    case cfg::DB_ERR_COUNT:
      db_err_count_ = 0;
      break;
    case cfg::REG_ERR_COUNT:
      reg_err_count_ = 0;
      break;
    case cfg::BANK_IDLE:
      bank_idle_ = data & 0xFF;
      break;
    case cfg::REMOTE_DROP_COUNT:
      remote_drop_count_ = 0;
      break;
    case cfg::REMOTE_ERR_COUNT:
      remote_err_count_ = 0;
      break;
    default: {
      const int remote = remote_en_index(addr);
      if (remote >= 0) remote_en_[remote] = data & remote_en_mask(remote, geometry_);
      break;
    }
  }
  return true;
}

void Model::record_error(unsigned bank, unsigned row, bool enable_word, bool double_bit) {
  if (err_status_ == 0) err_loc_ = ErrLoc{row, bank, enable_word, double_bit, true}.to_register();
  err_status_ |= double_bit ? 2u : 1u;
  count(double_bit ? ue_count_ : ce_count_);
}

void Model::memory_error(unsigned bank, unsigned row, const Injection& injection) {
  const unsigned words = geometry_.words();
  const unsigned local = row / words;
  const unsigned word = row % words;
  unsigned file = 0;
  for (unsigned f = 0; f < geometry_.files(); ++f) {
    if (geometry_.bank_of(f) == bank && geometry_.local_of(f) == local) file = f;
  }
  if (injection.pend_flips != 0) record_error(bank, row, false, injection.pend_double());
  if (injection.en_flips != 0) record_error(bank, row, true, injection.en_double());
  if (injection.pend_double()) files_[file].pending[word] = repaired_pending(word);
  if (injection.en_double()) files_[file].enable[word] = REPAIRED_ENABLE;
  update_window(file, false);
  inject_ &= ~INJECT_ARMED;
}

uint64_t Model::execute(unsigned file, const FileOp& op) {
  const uint64_t value = apply_op(files_[file], file, op, geometry_);
  update_window(file, op.kind == OpKind::Set || op.kind == OpKind::Restore);
  return value;
}

void Model::set(unsigned file, unsigned identity) {
  if (!valid_identity(identity, geometry_)) return;
  execute(file, FileOp{OpKind::Set, identity / 64, identity});
}

void Model::update_window(unsigned file, bool counts) {
  ModerationState& state = windows_[file];
  const bool deliverable = is_deliverable(files_[file], geometry_);
  if (!deliverable) {
    state = ModerationState{};
    return;
  }
  if (!state.window) state = ModerationState{true, false, 0, 0};
  if (counts) state.sets = std::min(state.sets + 1, MAX_SET_COUNT);
  check_release(file, false);
}

void Model::check_release(unsigned file, bool with_timer) {
  ModerationState& state = windows_[file];
  const ModerationSettings& settings = settings_[file];
  if (!state.window || state.released) return;
  if (settings.off()) state.released = true;
  if (settings.count != 0 && state.sets >= settings.count) state.released = true;
  if (with_timer && settings.timer != 0 && state.ticks >= settings.timer) state.released = true;
}

void Model::tick() {
  for (ModerationState& state : windows_)
    if (state.window && !state.released) state.ticks = std::min(state.ticks + 1, MAX_TICKS);
}

void Model::compare_timers() {
  for (unsigned file = 0; file < geometry_.files(); ++file) check_release(file, true);
}

unsigned Model::top(unsigned file) const { return deliverable_identity(files_[file], geometry_); }

bool Model::pending(unsigned file, unsigned identity) const {
  return identity < geometry_.num_ids && (files_[file].pending[identity / 64] >> (identity % 64)) & 1;
}

bool Model::file_line(unsigned file) const {
  const unsigned identity = deliverable_identity(files_[file], geometry_);
  if (identity == 0) return false;
  return identity < settings_[file].urgency || windows_[file].released;
}

bool Model::line(unsigned slot) const { return file_line(slot_file_[slot]); }

bool Model::err_irq() const {
  const bool throttled = limiters_[0].throttled != 0 || limiters_[1].throttled != 0;
  return ((err_status_ & BC_ERR_STATUS_UE) != 0 && (err_ctrl_ & BC_ERR_CTRL_UE_IRQ) != 0) ||
         (throttled && (err_ctrl_ & BC_ERR_CTRL_THROTTLE_IRQ) != 0);
}

}  // namespace bc
