#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

namespace bc {

constexpr unsigned MAX_WORDS = 16;
constexpr uint32_t PAGE_BYTES = 0x1000;
constexpr uint32_t CLAIM_FILE_LSB = 16;

struct Geometry {
  unsigned num_cores = 128;
  unsigned files_per_core = 4;
  unsigned num_ids = 1024;
  unsigned num_banks = 8;

  static Geometry full() { return Geometry{}; }
  static Geometry proof() { return Geometry{1, 2, 64, 2}; }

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

// one write transaction of either AXI port after decoding
struct WriteDecode {
  Resp resp = Resp::Okay;
  bool counted_error = false;
  bool dropped = false;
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
constexpr uint32_t ID = 0x000;
constexpr uint32_t STATUS = 0x004;
constexpr uint32_t ERR_CTRL = 0x010;
constexpr uint32_t ERR_STATUS = 0x014;
constexpr uint32_t ERR_LOC = 0x018;
constexpr uint32_t ERR_CE_COUNT = 0x01C;
constexpr uint32_t ERR_UE_COUNT = 0x020;
constexpr uint32_t INJECT = 0x024;
constexpr uint32_t DB_DROP_COUNT = 0x030;
constexpr uint32_t DB_ERR_COUNT = 0x034;
constexpr uint32_t REG_ERR_COUNT = 0x038;
constexpr uint32_t BANK_IDLE = 0x040;
constexpr uint32_t BANK_STATUS = 0x044;
constexpr uint32_t SRAM_READS = 0x048;
constexpr uint32_t SRAM_WRITES = 0x04C;
constexpr uint32_t ID_VALUE = 0x42430100;
constexpr uint32_t BANK_IDLE_RESET = 32;
}  // namespace cfg

namespace reg {
constexpr uint32_t CLAIM = 0x000;
constexpr uint32_t TOP = 0x008;
constexpr uint32_t THRESHOLD = 0x010;
constexpr uint32_t DELIVER = 0x018;
constexpr uint32_t SET_PEND = 0x020;
constexpr uint32_t CLEAR_PEND = 0x028;
constexpr uint32_t SET_EN = 0x030;
constexpr uint32_t CLEAR_EN = 0x038;
constexpr uint32_t COMPLETE = 0x040;
constexpr uint32_t PENDING = 0x100;
constexpr uint32_t ENABLE = 0x180;
constexpr uint32_t TAKE = 0x200;
constexpr uint32_t RESTORE = 0x280;
}  // namespace reg

bool cfg_is_mapped(uint32_t addr);
uint32_t cfg_write_mask(uint32_t addr);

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

  Resp doorbell_write(const AddrPhase& aw, const std::vector<WriteBeat>& beats);
  Resp register_write(const AddrPhase& aw, const std::vector<WriteBeat>& beats);
  Resp doorbell_read(const AddrPhase& ar, std::vector<uint64_t>& data);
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

 private:
  void count(uint32_t& counter);
  void record_error(unsigned bank, unsigned row, bool enable_word, bool double_bit);

  Geometry geometry_;
  std::vector<FileState> files_;
  uint32_t err_ctrl_ = 0;
  uint32_t err_status_ = 0;
  uint32_t err_loc_ = 0;
  uint32_t ce_count_ = 0;
  uint32_t ue_count_ = 0;
  uint32_t inject_ = 0;
  uint32_t db_drop_count_ = 0;
  uint32_t db_err_count_ = 0;
  uint32_t reg_err_count_ = 0;
  uint32_t bank_idle_ = cfg::BANK_IDLE_RESET;
};

}  // namespace bc
