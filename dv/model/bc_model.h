#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

#include "bc_rate_model.h"
#include "bc_regs.h"

namespace bc {

constexpr unsigned MAX_WORDS = 16;
constexpr uint32_t PAGE_BYTES = BC_PAGE_BYTES;
constexpr uint32_t CLAIM_FILE_LSB = 16;

struct Geometry {
  unsigned num_cores = 128;
  unsigned files_per_core = 4;
  unsigned num_ids = 1024;
  unsigned num_banks = 8;
  unsigned num_wired = 256;
  unsigned num_core_sets = 16;

  static Geometry full() { return Geometry{}; }
  static Geometry proof() { return Geometry{1, 2, 64, 2, 2, 1}; }

  unsigned files() const { return num_cores * files_per_core; }
  unsigned words() const { return num_ids / 64; }
  unsigned bank_bits() const;
  unsigned files_per_bank() const { return files() / num_banks; }
  unsigned rows_per_bank() const { return files_per_bank() * words(); }
  unsigned bank_of(unsigned file) const;
  unsigned local_of(unsigned file) const { return file >> bank_bits(); }
  unsigned row_of(unsigned file, unsigned word) const { return local_of(file) * words() + word; }
  uint32_t decoded_bytes() const { return files() * PAGE_BYTES; }
};

enum class Resp : uint8_t { Okay = 0, ExOkay = 1, SlvErr = 2, DecErr = 3 };

const char* resp_name(Resp resp);

struct FileState {
  std::array<uint64_t, MAX_WORDS> pending{};
  std::array<uint64_t, MAX_WORDS> enable{};
  uint32_t threshold = 0;
  bool deliver = false;

  bool operator==(const FileState& other) const;
  bool operator!=(const FileState& other) const { return !(*this == other); }
  size_t hash() const;
};

// identity 0 when nothing is pending and enabled
unsigned best_identity(const FileState& state, const Geometry& geometry);
unsigned deliverable_identity(const FileState& state, const Geometry& geometry);
bool is_deliverable(const FileState& state, const Geometry& geometry);
uint32_t claim_result(unsigned file, unsigned identity);

enum class OpKind : uint8_t {
  Set,
  ClearPend,
  SetEn,
  ClearEn,
  WritePend,
  WriteEn,
  Restore,
  WriteThreshold,
  WriteDeliver,
  Complete,
  ReadPend,
  ReadEn,
  Take,
  Claim,
  Top,
  ReadThreshold,
  ReadDeliver,
};

const char* op_name(OpKind kind);
bool op_is_read(OpKind kind);

// word holds the word index of array operations; data holds the identity,
// the written word or the register value; beat is the burst beat it came from
struct FileOp {
  OpKind kind = OpKind::Set;
  unsigned word = 0;
  uint64_t data = 0;
  unsigned beat = 0;
};

// words of a file a given operation can touch in the SRAM
bool op_touches_word(const FileOp& op, unsigned word, const FileState& before,
                     const Geometry& geometry);

// returns the read data of read operations and 0 for writes
uint64_t apply_op(FileState& state, unsigned file, const FileOp& op, const Geometry& geometry);

struct AddrPhase {
  uint32_t addr = 0;
  unsigned len = 0;
  unsigned size = 0;
  unsigned burst = 0;
};

struct WriteBeat {
  uint64_t data = 0;
  uint32_t strb = 0;
};

// one write transaction of an AXI port after decoding
struct WriteDecode {
  Resp resp = Resp::Okay;
  bool counted_error = false;
  bool dropped = false;
  // a legal remote doorbell to a file closed to remote doorbells
  bool refused = false;
  unsigned file = 0;
  std::vector<FileOp> ops;
};

struct ReadDecode {
  Resp resp = Resp::Okay;
  bool counted_error = false;
  unsigned file = 0;
  unsigned beats = 1;
  std::vector<FileOp> ops;
};

WriteDecode decode_doorbell_write(const AddrPhase& aw, const std::vector<WriteBeat>& beats,
                                  const Geometry& geometry);
ReadDecode decode_doorbell_read(const AddrPhase& ar, const Geometry& geometry);
// the remote port decodes like the doorbell port and refuses a legal doorbell
// to a file whose REMOTE_EN bit is 0
WriteDecode decode_remote_write(const AddrPhase& aw, const std::vector<WriteBeat>& beats,
                                bool file_open, const Geometry& geometry);
WriteDecode decode_register_write(const AddrPhase& aw, const std::vector<WriteBeat>& beats,
                                  const Geometry& geometry);
ReadDecode decode_register_read(const AddrPhase& ar, const Geometry& geometry);

// The operation of one beat of a write, which is known as soon as the address
// and that beat's own data have arrived. False when the beat does nothing.
bool decode_doorbell_beat(const AddrPhase& aw, unsigned beat, const WriteBeat& data,
                          const Geometry& geometry, FileOp& op);
bool decode_register_beat(const AddrPhase& aw, unsigned beat, const WriteBeat& data,
                          const Geometry& geometry, FileOp& op);

namespace cfg {
constexpr uint32_t ID = BC_CFG_ID;
constexpr uint32_t STATUS = BC_CFG_STATUS;
constexpr uint32_t ERR_CTRL = BC_CFG_ERR_CTRL;
constexpr uint32_t ERR_STATUS = BC_CFG_ERR_STATUS;
constexpr uint32_t ERR_LOC = BC_CFG_ERR_LOC;
constexpr uint32_t ERR_CE_COUNT = BC_CFG_ERR_CE_COUNT;
constexpr uint32_t ERR_UE_COUNT = BC_CFG_ERR_UE_COUNT;
constexpr uint32_t INJECT = BC_CFG_INJECT;
constexpr uint32_t DB_DROP_COUNT = BC_CFG_DB_DROP_COUNT;
constexpr uint32_t DB_ERR_COUNT = BC_CFG_DB_ERR_COUNT;
constexpr uint32_t REG_ERR_COUNT = BC_CFG_REG_ERR_COUNT;
constexpr uint32_t BANK_IDLE = BC_CFG_BANK_IDLE;
constexpr uint32_t BANK_STATUS = BC_CFG_BANK_STATUS;
constexpr uint32_t SRAM_READS = BC_CFG_SRAM_READS;
constexpr uint32_t SRAM_WRITES = BC_CFG_SRAM_WRITES;
constexpr uint32_t WIRED_DROP_COUNT = BC_CFG_WIRED_DROP_COUNT;
constexpr uint32_t MOD_PRESCALE = BC_CFG_MOD_PRESCALE;
constexpr uint32_t REMOTE_DROP_COUNT = BC_CFG_REMOTE_DROP_COUNT;
constexpr uint32_t REMOTE_ERR_COUNT = BC_CFG_REMOTE_ERR_COUNT;
constexpr uint32_t RATE_PRESCALE = BC_CFG_RATE_PRESCALE;
constexpr uint32_t REMOTE_EN = BC_CFG_REMOTE_EN(0);
constexpr unsigned REMOTE_EN_REGS = BC_REMOTE_EN_REGS;
constexpr uint32_t MODERATION = BC_CFG_MODERATION(0);
constexpr uint32_t SLOT_FILE = BC_CFG_SLOT_FILE(0);
constexpr uint32_t SWAP = BC_CFG_SWAP;
constexpr uint32_t CORE_SET = BC_CFG_CORE_SET(0, 0);
constexpr uint32_t ROUTE = BC_CFG_ROUTE(0);
constexpr uint32_t ID_VALUE = BC_CFG_ID_VALUE;
constexpr uint32_t BANK_IDLE_RESET = BC_BANK_IDLE_RESET;
constexpr uint32_t STATUS_INIT_DONE = BC_STATUS_INIT_DONE;
constexpr uint32_t STATUS_SWAP_BUSY = BC_STATUS_SWAP_BUSY;
constexpr uint32_t STATUS_REMOTE_BUSY = BC_STATUS_REMOTE_BUSY;
constexpr uint32_t PRESCALE_MASK = BC_MOD_PRESCALE_MASK;
constexpr uint32_t MODERATION_MASK = BC_MOD_VALUE(~0u, ~0u, ~0u);
constexpr uint32_t SWAP_BUSY = BC_SWAP_BUSY;
constexpr uint32_t SWAP_FIELDS = BC_SWAP_VALUE(~0u, ~0u);
constexpr unsigned CORE_SET_WORDS = BC_CORE_SET_WORDS;
constexpr unsigned MAX_WAIT_STATES = 8;
}  // namespace cfg

// Configuration addresses from 0x1000 up are windows served by the units with
// wait states. An index out of range or a misaligned address is an error.
// The limiter windows answer without wait states like the plain registers.
enum class CfgWindow : uint8_t { None, Moderation, SlotFile, Swap, CoreSet, Route, Limit };

struct CfgDecode {
  bool mapped = false;
  CfgWindow window = CfgWindow::None;
  unsigned index = 0;
  unsigned word = 0;
};

CfgDecode decode_cfg(uint32_t addr, const Geometry& geometry);
bool cfg_is_mapped(uint32_t addr, const Geometry& geometry);
bool cfg_may_wait(uint32_t addr, const Geometry& geometry);

// REMOTE_EN registers: the index of a register address, or -1, and the bits
// of the files that exist
int remote_en_index(uint32_t addr);
uint32_t remote_en_mask(unsigned index, const Geometry& geometry);

namespace reg {
constexpr uint32_t CLAIM = BC_RG_CLAIM;
constexpr uint32_t TOP = BC_RG_TOP;
constexpr uint32_t THRESHOLD = BC_RG_THRESHOLD;
constexpr uint32_t DELIVER = BC_RG_DELIVER;
constexpr uint32_t SET_PEND = BC_RG_SET_PEND;
constexpr uint32_t CLEAR_PEND = BC_RG_CLEAR_PEND;
constexpr uint32_t SET_EN = BC_RG_SET_EN;
constexpr uint32_t CLEAR_EN = BC_RG_CLEAR_EN;
constexpr uint32_t COMPLETE = BC_RG_COMPLETE;
constexpr uint32_t PENDING = BC_RG_PENDING(0);
constexpr uint32_t ENABLE = BC_RG_ENABLE(0);
constexpr uint32_t TAKE = BC_RG_TAKE(0);
constexpr uint32_t RESTORE = BC_RG_RESTORE(0);
}  // namespace reg

bool cfg_is_mapped(uint32_t addr);
uint32_t cfg_write_mask(uint32_t addr);

struct ModerationSettings {
  unsigned urgency = 0;
  unsigned count = 0;
  unsigned timer = 0;

  static ModerationSettings from_register(uint32_t value);
  uint32_t to_register() const;
  bool off() const { return count == 0 && timer == 0; }
  bool operator==(const ModerationSettings& other) const {
    return urgency == other.urgency && count == other.count && timer == other.timer;
  }
};

// A window is open while the file has a deliverable identity. Sets saturate
// at 15 like the queue's merge count, ticks at the width of TIMER.
struct ModerationState {
  bool window = false;
  bool released = false;
  unsigned sets = 0;
  unsigned ticks = 0;
};

constexpr unsigned MAX_SET_COUNT = 15;
constexpr unsigned MAX_TICKS = 0xFFF;

// Release bounds of the specification for a window opened by a doorbell
// accepted in cycle accept on an idle file of a quiet bank.
struct ReleaseBounds {
  uint64_t low_through = 0;
  uint64_t high_by = 0;
};

ReleaseBounds timer_release_bounds(uint64_t accept, unsigned timer, unsigned prescale,
                                   const Geometry& geometry);
constexpr uint64_t LINE_BOUND_CYCLES = 16;
constexpr uint64_t MODERATION_WRITE_CYCLES = 4;
constexpr uint64_t SWAP_BOUND_CYCLES = 64;

// a swap request as the SWAP register decodes it
struct SwapRequest {
  unsigned first = 0;
  unsigned second = 0;

  static SwapRequest from_register(uint32_t value);
  uint32_t to_register() const;
};

bool swap_legal(const SwapRequest& request, const Geometry& geometry);

// Registers of other units (routes, core sets, wired drops) are modelled
// outside the core, by an extension attached to the model.
class CfgExtension {
 public:
  virtual ~CfgExtension() = default;
  // true when the extension owns the address
  virtual bool cfg_read(uint32_t addr, uint32_t& data, bool& slverr) = 0;
  virtual bool cfg_write(uint32_t addr, uint32_t data, bool& slverr) = 0;
  virtual void reset() {}
};

// what an INJECT value does to the row it lands on
struct Injection {
  unsigned bank = 0;
  unsigned first_bit = 0;
  unsigned second_bit = 0;
  bool two_bits = false;
  unsigned pend_flips = 0;
  unsigned en_flips = 0;

  static Injection from_register(uint32_t value);
  bool pend_single() const { return pend_flips == 1; }
  bool pend_double() const { return pend_flips == 2; }
  bool en_single() const { return en_flips == 1; }
  bool en_double() const { return en_flips == 2; }
  bool any() const { return pend_flips || en_flips; }
};

// repair of a double-bit error in one word
uint64_t repaired_pending(unsigned word);
constexpr uint64_t REPAIRED_ENABLE = 0;

struct ErrLoc {
  unsigned row = 0;
  unsigned bank = 0;
  bool enable_word = false;
  bool double_bit = false;
  bool valid = false;

  static ErrLoc from_register(uint32_t value);
  uint32_t to_register() const;
};

// sequential model of the whole block, one operation at a time
class Model {
 public:
  explicit Model(const Geometry& geometry = Geometry::full());

  void reset();
  const Geometry& geometry() const { return geometry_; }

  // device is the ID on awuser; a doorbell that would set takes a token of
  // its hit limiter or is throttled
  Resp doorbell_write(const AddrPhase& aw, const std::vector<WriteBeat>& beats,
                      unsigned device = 0);
  Resp remote_write(const AddrPhase& aw, const std::vector<WriteBeat>& beats,
                    unsigned device = 0);
  Resp register_write(const AddrPhase& aw, const std::vector<WriteBeat>& beats);
  Resp doorbell_read(const AddrPhase& ar, std::vector<uint64_t>& data);
  Resp remote_read(const AddrPhase& ar, std::vector<uint64_t>& data);
  bool remote_open(unsigned file) const;
  Resp register_read(const AddrPhase& ar, std::vector<uint64_t>& data);

  // configuration port with initialization done and no memory error pending
  uint32_t apb_read(uint32_t addr, bool& slverr);
  bool apb_write(uint32_t addr, uint32_t data);

  // detection of an injected error on one row, as the bank reports it
  void memory_error(unsigned bank, unsigned row, const Injection& injection);

  FileState& file(unsigned index) { return files_[index]; }
  const FileState& file(unsigned index) const { return files_[index]; }
  bool line(unsigned slot) const;
  bool err_irq() const;

  // one SET of an identity in a file, as a doorbell or a wired message makes it
  void set(unsigned file, unsigned identity);
  void wired_set(unsigned file, unsigned identity) { set(file, identity); }
  // any operation on a file, with its effect on moderation
  uint64_t execute(unsigned file, const FileOp& op);

  // claim state of a file: its deliverable identity (0 for none) and its pending bits
  unsigned top(unsigned file) const;
  bool pending(unsigned file, unsigned identity) const;
  // the line a file drives into its slot
  bool file_line(unsigned file) const;

  // moderation
  const ModerationSettings& moderation(unsigned file) const { return settings_[file]; }
  const ModerationState& moderation_state(unsigned file) const { return windows_[file]; }
  uint32_t prescale() const { return prescale_; }
  // one prescaler tick for every open window, then the timer comparison of every file
  void tick();
  void compare_timers();

  // rate limiters, one refill of every bucket a tick and the fill at the end
  // of a quiescence
  void rate_tick();
  void quiescence_end();
  unsigned tokens(LimitPort port, unsigned limiter) const;
  const LimiterFields& limiter(LimitPort port, unsigned index) const;
  uint32_t throttled(LimitPort port) const;
  uint32_t throttle_count(LimitPort port) const;

  // slot map and swap
  unsigned file_in_slot(unsigned slot) const { return slot_file_[slot]; }
  unsigned slot_of(unsigned file) const { return file_slot_[file]; }
  bool swap_busy() const { return swap_busy_; }
  void swap_end() { swap_busy_ = false; }

  void attach(CfgExtension* extension) { extension_ = extension; }

 private:
  void count(uint32_t& counter);
  void record_error(unsigned bank, unsigned row, bool enable_word, bool double_bit);
  void update_window(unsigned file, bool counts);
  void check_release(unsigned file, bool with_timer);
  bool limit(LimitPort port, unsigned device);
  uint32_t limit_read(const LimitDecode& decode) const;
  void limit_write(const LimitDecode& decode, uint32_t data);

  struct Limiters {
    std::array<LimiterFields, NUM_LIMITERS> fields{};
    std::array<unsigned, NUM_LIMITERS> tokens{};
    uint32_t throttled = 0;
    uint32_t throttle_count = 0;
  };

  Geometry geometry_;
  std::vector<FileState> files_;
  std::vector<ModerationSettings> settings_;
  std::vector<ModerationState> windows_;
  std::vector<unsigned> slot_file_;
  std::vector<unsigned> file_slot_;
  uint32_t prescale_ = 0;
  bool swap_busy_ = false;
  uint32_t last_swap_ = 0;
  CfgExtension* extension_ = nullptr;
  uint32_t err_ctrl_ = 0;
  uint32_t err_status_ = 0;
  uint32_t err_loc_ = 0;
  uint32_t ce_count_ = 0;
  uint32_t ue_count_ = 0;
  uint32_t inject_ = 0;
  uint32_t db_drop_count_ = 0;
  uint32_t db_err_count_ = 0;
  uint32_t reg_err_count_ = 0;
  uint32_t remote_drop_count_ = 0;
  uint32_t remote_err_count_ = 0;
  std::vector<uint32_t> remote_en_;
  uint32_t bank_idle_ = cfg::BANK_IDLE_RESET;
  std::array<Limiters, LIMIT_PORTS> limiters_{};
  uint32_t rate_prescale_ = 0;
};

}  // namespace bc
