#include <cinttypes>
#include <cstdlib>
#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "bc_model.h"
#include "scoreboard.h"

using namespace bc;

namespace {

unsigned failures = 0;
unsigned passes = 0;

void expect(bool ok, const std::string& what) {
  if (ok) {
    ++passes;
    return;
  }
  ++failures;
  printf("FAIL: %s\n", what.c_str());
}

AddrPhase phase(uint32_t addr, unsigned len, unsigned size, unsigned burst) {
  return AddrPhase{addr, len, size, burst};
}

std::vector<WriteBeat> beat(uint64_t data, uint32_t strb) { return {WriteBeat{data, strb}}; }

uint32_t page(unsigned file, uint32_t offset) { return file * PAGE_BYTES + offset; }

// sequential model

void test_geometry() {
  const Geometry geometry = Geometry::full();
  expect(geometry.files() == 512 && geometry.words() == 16, "full geometry");
  expect(geometry.rows_per_bank() == 1024, "rows per bank");
  expect(geometry.bank_of(0) == 0 && geometry.bank_of(1) == 1 && geometry.bank_of(9) == 0,
         "bank fold of low files");
  expect(geometry.bank_of(0x1FF) == 7 && geometry.bank_of(0x48) == 0 && geometry.bank_of(0x41) == 0,
         "bank fold of high files");
  expect(geometry.row_of(0x1FF, 3) == (0x1FF >> 3) * 16 + 3, "row number");
  const Geometry proof = Geometry::proof();
  expect(proof.files() == 2 && proof.words() == 1 && proof.bank_of(1) == 1, "proof geometry");
}

void test_doorbell_decode() {
  const Geometry geometry = Geometry::full();
  auto write = [&](AddrPhase aw, std::vector<WriteBeat> beats) {
    return decode_doorbell_write(aw, beats, geometry);
  };
  WriteDecode legal = write(phase(page(7, 0), 0, 2, 1), beat(77, 0x0F));
  expect(legal.resp == Resp::Okay && legal.ops.size() == 1 && legal.file == 7 &&
             legal.ops[0].data == 77,
         "legal doorbell");
  expect(write(phase(page(7, 0), 0, 2, 0), beat(77, 0x0F)).resp == Resp::Okay, "FIXED doorbell");
  WriteDecode zero = write(phase(page(7, 0), 0, 2, 1), beat(0, 0x0F));
  expect(zero.resp == Resp::Okay && zero.dropped && zero.ops.empty(), "identity 0 dropped");
  WriteDecode high = write(phase(page(7, 0), 0, 2, 1), beat(1024, 0x0F));
  expect(high.dropped && !high.counted_error, "identity 1024 dropped");
  expect(write(phase(page(7, 0), 0, 2, 1), beat(uint64_t{1} << 32 | 5, 0x0F)).ops.size() == 1,
         "upper data lanes ignored");
  expect(write(phase(page(7, 4), 0, 2, 1), beat(5, 0xF0)).resp == Resp::SlvErr, "other offset");
  expect(write(phase(page(7, 0), 0, 3, 1), beat(5, 0xFF)).resp == Resp::SlvErr, "8-byte doorbell");
  expect(write(phase(page(7, 0), 0, 2, 1), beat(5, 0x07)).resp == Resp::SlvErr, "short strobe");
  expect(write(phase(page(7, 0), 0, 2, 2), beat(5, 0x0F)).resp == Resp::SlvErr, "WRAP doorbell");
  WriteDecode burst = write(phase(page(7, 0), 1, 2, 1), {WriteBeat{5, 0x0F}, WriteBeat{6, 0x0F}});
  expect(burst.resp == Resp::SlvErr && burst.ops.empty() && burst.counted_error, "burst doorbell");
  expect(write(phase(512 * PAGE_BYTES, 0, 2, 1), beat(5, 0x0F)).resp == Resp::DecErr,
         "doorbell above the files");
  ReadDecode read = decode_doorbell_read(phase(page(3, 0), 3, 2, 1), geometry);
  expect(read.resp == Resp::SlvErr && read.beats == 4 && read.ops.empty(), "doorbell read");
  expect(decode_doorbell_read(phase(0x80000000u, 0, 2, 1), geometry).resp == Resp::DecErr,
         "doorbell read above the files");
}

void test_remote_decode() {
  const Geometry geometry = Geometry::full();
  const AddrPhase aw = phase(page(9, 0), 0, 2, 1);
  WriteDecode open = decode_remote_write(aw, beat(77, 0x0F), true, geometry);
  expect(open.resp == Resp::Okay && open.ops.size() == 1 && !open.refused, "open remote doorbell");
  WriteDecode closed = decode_remote_write(aw, beat(77, 0x0F), false, geometry);
  expect(closed.resp == Resp::SlvErr && closed.ops.empty() && closed.refused &&
             closed.counted_error,
         "closed remote doorbell refused");
  WriteDecode dropped = decode_remote_write(aw, beat(0, 0x0F), false, geometry);
  expect(dropped.resp == Resp::SlvErr && !dropped.dropped && dropped.counted_error,
         "closed remote doorbell refused whatever its identity");
  expect(decode_remote_write(phase(512 * PAGE_BYTES, 0, 2, 1), beat(5, 0x0F), false, geometry)
                 .resp == Resp::DecErr,
         "remote doorbell above the files");
  WriteDecode wrap = decode_remote_write(phase(page(9, 0), 0, 2, 2), beat(5, 0x0F), true, geometry);
  expect(wrap.resp == Resp::SlvErr && !wrap.refused, "WRAP remote doorbell");

  expect(remote_en_index(BC_CFG_REMOTE_EN(0)) == 0 &&
             remote_en_index(BC_CFG_REMOTE_EN(15)) == 15 &&
             remote_en_index(BC_CFG_REMOTE_EN(16)) < 0 &&
             remote_en_index(BC_CFG_REMOTE_EN(0) + 2) < 0,
         "REMOTE_EN index");
  const Geometry mid{16, 4, 1024, 8, 256, 16};
  expect(remote_en_mask(1, mid) == ~0u && remote_en_mask(2, mid) == 0 &&
             remote_en_mask(0, Geometry{1, 4, 1024, 1, 4, 2}) == 0xF,
         "REMOTE_EN bits of files that exist");
  for (uint32_t addr : {BC_CFG_REMOTE_DROP_COUNT, BC_CFG_REMOTE_ERR_COUNT, BC_CFG_REMOTE_EN(0),
                        BC_CFG_REMOTE_EN(15)})
    expect(cfg_is_mapped(addr), "remote register mapped");
  for (uint32_t addr : {BC_CFG_RATE_PRESCALE + 4, BC_CFG_REMOTE_EN(0) - 4, BC_CFG_REMOTE_EN(16),
                        BC_CFG_REMOTE_EN(0) + 1})
    expect(!cfg_is_mapped(addr), "address around the remote registers unmapped");

  Model model(mid);
  bool slverr = false;
  expect(model.remote_write(aw, beat(5, 0x0F)) == Resp::SlvErr && !model.pending(9, 5),
         "remote doorbell refused after reset");
  model.apb_write(BC_CFG_REMOTE_EN(0), BC_REMOTE_EN_BIT(9));
  model.apb_write(BC_CFG_REMOTE_EN(2), ~0u);
  expect(model.apb_read(BC_CFG_REMOTE_EN(2), slverr) == 0 && !slverr,
         "REMOTE_EN of absent files reads 0");
  expect(model.remote_write(aw, beat(5, 0x0F)) == Resp::Okay && model.pending(9, 5),
         "remote doorbell to an open file sets");
  model.remote_write(aw, beat(0, 0x0F));
  std::vector<uint64_t> data;
  expect(model.remote_read(phase(page(9, 0), 1, 2, 1), data) == Resp::SlvErr && data.size() == 2,
         "remote port read");
  expect(model.apb_read(BC_CFG_REMOTE_DROP_COUNT, slverr) == 1 &&
             model.apb_read(BC_CFG_REMOTE_ERR_COUNT, slverr) == 2 &&
             model.apb_read(cfg::DB_DROP_COUNT, slverr) == 0 &&
             model.apb_read(cfg::DB_ERR_COUNT, slverr) == 0,
         "remote counters apart from the doorbell port's");
  model.apb_write(BC_CFG_REMOTE_ERR_COUNT, 0);
  expect(model.apb_read(BC_CFG_REMOTE_ERR_COUNT, slverr) == 0, "REMOTE_ERR_COUNT cleared");
  model.reset();
  expect(model.apb_read(BC_CFG_REMOTE_EN(0), slverr) == 0 && !model.remote_open(9),
         "reset closes every file");
}

void test_register_decode() {
  const Geometry geometry = Geometry::full();
  auto write = [&](uint32_t offset, unsigned len, unsigned size, unsigned burst,
                   std::vector<WriteBeat> beats) {
    return decode_register_write(phase(page(2, offset), len, size, burst), beats, geometry);
  };
  auto read = [&](uint32_t offset, unsigned len, unsigned size, unsigned burst) {
    return decode_register_read(phase(page(2, offset), len, size, burst), geometry);
  };
  expect(read(reg::CLAIM, 0, 2, 1).resp == Resp::Okay, "CLAIM read");
  expect(write(reg::CLAIM, 0, 2, 1, beat(0, 0x0F)).resp == Resp::SlvErr, "CLAIM write");
  expect(write(reg::TOP, 0, 2, 1, beat(0, 0x0F)).resp == Resp::SlvErr, "TOP write");
  expect(read(reg::SET_PEND, 0, 2, 1).resp == Resp::SlvErr, "SET_PEND read");
  expect(read(reg::COMPLETE, 0, 2, 1).resp == Resp::SlvErr, "COMPLETE read");
  expect(write(reg::COMPLETE, 0, 2, 1, beat(0x10005, 0x0F)).resp == Resp::Okay &&
             write(reg::COMPLETE, 0, 2, 1, beat(0x10005, 0x0F)).ops.empty(),
         "COMPLETE has no effect");
  expect(read(reg::THRESHOLD, 0, 3, 1).resp == Resp::SlvErr, "8-byte THRESHOLD read");
  expect(read(reg::THRESHOLD, 1, 2, 1).resp == Resp::SlvErr, "THRESHOLD burst");
  expect(read(reg::THRESHOLD, 0, 2, 2).resp == Resp::SlvErr, "THRESHOLD WRAP");
  expect(read(0x004, 0, 2, 1).resp == Resp::SlvErr, "unmapped offset");
  expect(read(0x300, 0, 3, 1).resp == Resp::SlvErr, "offset past the arrays");
  expect(write(reg::THRESHOLD, 0, 2, 1, beat(0x5, 0x03)).resp == Resp::SlvErr,
         "THRESHOLD short strobe");
  WriteDecode threshold = write(reg::THRESHOLD, 0, 2, 1, beat(0xFFFFF405, 0x0F));
  expect(threshold.ops.size() == 1 && threshold.ops[0].data == 0x005, "THRESHOLD keeps bits 9:0");
  WriteDecode ignored = write(reg::SET_EN, 0, 2, 1, beat(0, 0x0F));
  expect(ignored.resp == Resp::Okay && ignored.ops.empty() && !ignored.counted_error,
         "SET_EN of identity 0 ignored");
  expect(write(reg::CLEAR_PEND, 0, 2, 1, beat(1024, 0x0F)).ops.empty(), "CLEAR_PEND of 1024 ignored");

  ReadDecode all = read(reg::PENDING, 15, 3, 1);
  expect(all.resp == Resp::Okay && all.ops.size() == 16 && all.ops[15].word == 15,
         "PENDING burst of 16");
  expect(read(reg::PENDING + 8, 15, 3, 1).resp == Resp::SlvErr, "burst leaving its array");
  expect(read(reg::ENABLE + 8 * 15, 0, 3, 1).resp == Resp::Okay, "last ENABLE word");
  expect(read(reg::PENDING, 1, 3, 0).resp == Resp::SlvErr, "FIXED array burst");
  expect(read(reg::PENDING, 0, 3, 0).resp == Resp::Okay, "FIXED single array beat");
  expect(read(reg::PENDING, 1, 3, 2).resp == Resp::SlvErr, "WRAP array burst");
  expect(read(reg::PENDING, 0, 2, 1).resp == Resp::SlvErr, "4-byte array read");
  expect(read(reg::PENDING + 4, 0, 3, 1).resp == Resp::SlvErr, "unaligned array read");
  expect(read(reg::RESTORE, 0, 3, 1).resp == Resp::SlvErr, "RESTORE read");
  expect(write(reg::TAKE, 0, 3, 1, beat(1, 0xFF)).resp == Resp::SlvErr, "TAKE write");
  expect(read(reg::TAKE + 8, 2, 3, 1).ops[2].kind == OpKind::Take, "TAKE burst");
  WriteDecode strobe =
      write(reg::ENABLE, 2, 3, 1, {WriteBeat{1, 0xFF}, WriteBeat{2, 0x0F}, WriteBeat{3, 0xFF}});
  expect(strobe.resp == Resp::SlvErr && strobe.counted_error && strobe.ops.size() == 2 &&
             strobe.ops[1].word == 2,
         "array burst with a bad strobe runs the other beats");
  expect(decode_register_write(phase(512 * PAGE_BYTES, 0, 2, 1), beat(0, 0x0F), geometry).resp ==
             Resp::DecErr,
         "register write above the slots");
  expect(decode_register_read(phase(0xFFFFF000u, 0, 2, 1), geometry).resp == Resp::DecErr,
         "register read above the slots");

  const Geometry proof = Geometry::proof();
  expect(decode_register_read(phase(reg::PENDING + 8, 0, 3, 1), proof).resp == Resp::SlvErr,
         "word 1 unmapped at the proof size");
}

void test_claims() {
  Model model;
  const unsigned file = 37;
  auto write = [&](uint32_t offset, uint64_t data) {
    return model.register_write(phase(page(file, offset), 0, 2, 1), beat(data, 0x0F));
  };
  auto read = [&](uint32_t offset) {
    std::vector<uint64_t> data;
    model.register_read(phase(page(file, offset), 0, offset >= reg::PENDING ? 3 : 2, 1), data);
    return data.at(0);
  };
  auto ring = [&](unsigned identity) {
    return model.doorbell_write(phase(page(file, 0), 0, 2, 1), beat(identity, 0x0F));
  };

  expect(ring(700) == Resp::Okay && ring(5) == Resp::Okay && ring(3) == Resp::Okay, "doorbells");
  expect(read(reg::CLAIM) == 0, "nothing enabled");
  write(reg::SET_EN, 3);
  write(reg::SET_EN, 700);
  expect(read(reg::TOP) == 0 && !model.line(file), "delivery disabled");
  write(reg::DELIVER, 1);
  expect(model.line(file), "line with a deliverable identity");
  expect(read(reg::TOP) == (file << 16 | 3), "TOP returns the best identity");
  write(reg::THRESHOLD, 3);
  expect(read(reg::TOP) == 0 && !model.line(file), "threshold at the identity");
  write(reg::THRESHOLD, 4);
  expect(read(reg::CLAIM) == (file << 16 | 3), "claim below the threshold");
  expect(read(reg::CLAIM) == 0, "700 is above the threshold");
  write(reg::THRESHOLD, 0);
  expect(read(reg::CLAIM) == (file << 16 | 700), "threshold 0 passes every identity");
  expect(read(reg::CLAIM) == 0 && !model.line(file), "claims empty the file");
  expect(read(reg::PENDING) == (uint64_t{1} << 5), "identity 5 still pending, not enabled");
  expect(read(reg::THRESHOLD) == 0 && read(reg::DELIVER) == 1, "file registers read back");

  // arrays
  model.register_write(phase(page(file, reg::ENABLE), 0, 3, 1), beat(~uint64_t{0}, 0xFF));
  expect(read(reg::ENABLE) == ~uint64_t{1}, "bit 0 of word 0 reads 0");
  expect(read(reg::CLAIM) == (file << 16 | 5), "claim after an ENABLE write");
  model.register_write(phase(page(file, reg::RESTORE + 8), 1, 3, 1),
                       {WriteBeat{0x8, 0xFF}, WriteBeat{0x1, 0xFF}});
  expect(read(reg::PENDING + 8) == 0x8 && read(reg::PENDING + 16) == 0x1, "RESTORE burst");
  std::vector<uint64_t> taken;
  model.register_read(phase(page(file, reg::TAKE + 8), 1, 3, 1), taken);
  expect(taken.size() == 2 && taken[0] == 0x8 && taken[1] == 0x1, "TAKE returns the words");
  expect(read(reg::PENDING + 8) == 0 && read(reg::PENDING + 16) == 0, "TAKE clears the words");
  write(reg::SET_PEND, 64);
  write(reg::SET_EN, 64);
  expect(read(reg::TOP) == (file << 16 | 64), "SET_PEND of identity 64");
  write(reg::CLEAR_EN, 64);
  expect(read(reg::TOP) == 0, "CLEAR_EN");
  write(reg::SET_EN, 64);
  write(reg::CLEAR_PEND, 64);
  expect(read(reg::TOP) == 0, "CLEAR_PEND");

  // errors and counters
  bool slverr = false;
  expect(model.doorbell_write(phase(page(file, 0), 0, 2, 1), beat(0, 0x0F)) == Resp::Okay,
         "dropped doorbell answered OKAY");
  expect(model.apb_read(cfg::DB_DROP_COUNT, slverr) == 1 && !slverr, "drop counted");
  std::vector<uint64_t> data;
  expect(model.doorbell_read(phase(page(file, 0), 1, 2, 1), data) == Resp::SlvErr &&
             data.size() == 2,
         "doorbell read");
  expect(model.apb_read(cfg::DB_ERR_COUNT, slverr) == 1, "doorbell error counted");
  expect(model.register_read(phase(page(file, 0x44), 0, 2, 1), data) == Resp::SlvErr,
         "register error");
  expect(model.apb_read(cfg::REG_ERR_COUNT, slverr) == 1, "register error counted");
  model.apb_write(cfg::REG_ERR_COUNT, 0x1234);
  expect(model.apb_read(cfg::REG_ERR_COUNT, slverr) == 0, "a write clears a counter");
  expect(model.apb_read(cfg::ID, slverr) == cfg::ID_VALUE, "ID");
  expect(model.apb_read(cfg::BANK_IDLE, slverr) == 32, "BANK_IDLE reset value");
  model.apb_read(0x008, slverr);
  expect(slverr, "unmapped configuration address");
  expect(!model.apb_write(0x100, 1), "unmapped configuration write");
}

void test_memory_errors() {
  const Geometry geometry = Geometry::full();
  Model model;
  bool slverr = false;
  const Injection pend_double = Injection::from_register(0x8100'0302u | 5u << 16);
  expect(pend_double.bank == 5 && pend_double.pend_double() && !pend_double.en_flips,
         "double-bit pending injection");
  const Injection split = Injection::from_register(0x8100'4801u);
  expect(split.pend_single() && split.en_single(), "one bit in each word");
  const Injection check_bits = Injection::from_register(0x8000'0047u);
  expect(check_bits.pend_single(), "check bit of the pending word");
  const Injection outside = Injection::from_register(0x8100'9090u);
  expect(!outside.any(), "bits above 143 flip nothing");
  const Injection same = Injection::from_register(0x8100'0505u);
  expect(same.pend_single(), "a bit named twice flips once");
  const Injection en_double = Injection::from_register(0x8100'8F48u);
  expect(en_double.en_double(), "double-bit enable injection");

  unsigned file = 0;
  while (geometry.bank_of(file) != 5) ++file;
  const unsigned row = geometry.row_of(file, 0);
  model.file(file).pending[0] = 0x10;
  model.file(file).enable[0] = 0x30;
  model.apb_write(cfg::ERR_CTRL, 1);
  model.memory_error(5, row, pend_double);
  expect(model.file(file).pending[0] == ~uint64_t{1}, "double-bit pending error sets the word");
  expect(model.apb_read(cfg::ERR_UE_COUNT, slverr) == 1 && model.err_irq(), "UE counted");
  const ErrLoc loc = ErrLoc::from_register(model.apb_read(cfg::ERR_LOC, slverr));
  expect(loc.valid && loc.bank == 5 && loc.row == row && !loc.enable_word && loc.double_bit,
         "ERR_LOC of the first error");
  model.memory_error(5, row + 1, en_double);
  expect(model.file(file).enable[1] == 0, "double-bit enable error clears the word");
  expect(ErrLoc::from_register(model.apb_read(cfg::ERR_LOC, slverr)).row == row,
         "ERR_LOC keeps the first error");
  model.apb_write(cfg::ERR_STATUS, 1);
  expect(model.apb_read(cfg::ERR_STATUS, slverr) == 2 && model.apb_read(cfg::ERR_LOC, slverr) != 0,
         "clearing CE leaves UE and ERR_LOC");
  model.apb_write(cfg::ERR_STATUS, 2);
  expect(model.apb_read(cfg::ERR_STATUS, slverr) == 0 && model.apb_read(cfg::ERR_LOC, slverr) == 0 &&
             !model.err_irq(),
         "clearing ERR_STATUS clears ERR_LOC");
  model.memory_error(5, row, split);
  expect(model.apb_read(cfg::ERR_CE_COUNT, slverr) == 2 &&
             !ErrLoc::from_register(model.apb_read(cfg::ERR_LOC, slverr)).enable_word,
         "two corrected words, the pending word recorded");
}

void test_moderation() {
  Model model;
  const unsigned file = 41;
  auto write = [&](uint32_t offset, uint64_t data) {
    const bool wide = offset >= reg::PENDING;
    return model.register_write(phase(page(file, offset), 0, wide ? 3 : 2, 1),
                                beat(data, wide ? 0xFF : 0x0F));
  };
  auto ring = [&](unsigned identity) {
    return model.doorbell_write(phase(page(file, 0), 0, 2, 1), beat(identity, 0x0F));
  };
  bool slverr = false;

  // count release
  model.register_write(phase(page(file, reg::ENABLE), 15, 3, 1),
                       std::vector<WriteBeat>(16, WriteBeat{~uint64_t{0}, 0xFF}));
  write(reg::DELIVER, 1);
  expect(model.apb_write(cfg::MODERATION + 4 * file, 0x00005000 | 100), "MODERATION write");
  expect(model.apb_read(cfg::MODERATION + 4 * file, slverr) == 0x5064 && !slverr,
         "MODERATION reads back");
  ring(200);
  ring(201);
  expect(!model.line(file) && model.moderation_state(file).window &&
             model.moderation_state(file).sets == 2,
         "held after two of five sets");
  ring(90);
  expect(model.line(file), "urgent identity asserts a held line");
  expect(!model.moderation_state(file).released, "urgent identity leaves the file held");
  std::vector<uint64_t> data;
  model.register_read(phase(page(file, reg::CLAIM), 0, 2, 1), data);
  expect(data[0] == (file << 16 | 90) && !model.line(file), "line falls with the urgent one claimed");
  ring(1000);
  expect(!model.line(file) && model.moderation_state(file).sets == 4,
         "a set above the urgency mark counts");
  model.apb_write(cfg::MODERATION + 4 * file, 0x00003000);
  expect(model.line(file), "count already past the new limit releases");

  // window closes with nothing deliverable
  write(reg::THRESHOLD, 100);
  expect(!model.line(file) && !model.moderation_state(file).window, "threshold closes the window");
  write(reg::THRESHOLD, 0);
  expect(!model.line(file) && model.moderation_state(file).window &&
             model.moderation_state(file).sets == 0,
         "threshold write opens a window that does not count");
  write(reg::RESTORE, 0);
  write(reg::SET_PEND, 500);
  expect(!model.line(file) && model.moderation_state(file).sets == 2, "restore and SET_PEND count");
  model.set(file, 501);
  expect(model.line(file), "wired set brings the count to the limit");
  model.apb_write(cfg::MODERATION + 4 * file, 0x000F0000);
  expect(model.line(file), "a released file stays released");

  // timer release
  write(reg::CLEAR_EN, 200);
  write(reg::CLEAR_EN, 201);
  write(reg::CLEAR_EN, 500);
  write(reg::CLEAR_EN, 501);
  write(reg::CLEAR_EN, 1000);
  expect(!model.moderation_state(file).window, "masked file has no window");
  model.apb_write(cfg::MODERATION + 4 * file, 0x00030000);
  write(reg::SET_EN, 1000);
  for (int n = 0; n < 2; ++n) model.tick();
  model.compare_timers();
  expect(!model.line(file), "held before three ticks");
  model.tick();
  expect(!model.line(file), "released only at a comparison");
  model.compare_timers();
  expect(model.line(file), "released at the comparison after three ticks");

  // bounds
  const ReleaseBounds bounds = timer_release_bounds(100, 3, 9, Geometry::full());
  expect(bounds.low_through == 100 + 2 * 10 + 1 && bounds.high_by == 100 + 16 + 30 + 64,
         "timer release bounds");

  // prescaler and window addresses
  model.apb_write(cfg::MOD_PRESCALE, 0x12345);
  expect(model.apb_read(cfg::MOD_PRESCALE, slverr) == 0x2345 && !slverr, "MOD_PRESCALE bits 15:0");
  model.apb_read(cfg::MODERATION + 4 * 512, slverr);
  expect(slverr, "MODERATION index out of range");
  model.apb_read(cfg::MODERATION + 2, slverr);
  expect(slverr, "misaligned MODERATION");
  expect(cfg_may_wait(cfg::MODERATION + 4 * 511, Geometry::full()) &&
             !cfg_may_wait(cfg::MODERATION + 4 * 512, Geometry::full()) &&
             !cfg_may_wait(cfg::STATUS, Geometry::full()),
         "wait states only in the windows");
  expect(cfg_is_mapped(cfg::ROUTE + 4 * 255) && !cfg_is_mapped(cfg::ROUTE + 4 * 256) &&
             cfg_is_mapped(cfg::CORE_SET + 16 * 15 + 12) && !cfg_is_mapped(cfg::CORE_SET + 16 * 16),
         "route and core set windows");
  expect(!cfg_is_mapped(0x2804) && cfg_is_mapped(cfg::SWAP) && cfg_is_mapped(0x27FC),
         "swap register after the slot map");
  model.reset();
  expect(model.moderation(file).off() && model.prescale() == 0, "reset clears moderation");
}

void test_swap() {
  Model model;
  bool slverr = false;
  auto swap = [&](unsigned first, unsigned second) {
    return model.apb_write(cfg::SWAP, SwapRequest{first, second}.to_register());
  };
  expect(!swap(4, 5), "host slot refused");
  expect(!swap(5, 5), "same slot refused");
  expect(!swap(5, 600), "slot out of range refused");
  expect(model.apb_read(cfg::SWAP, slverr) == 0 && !slverr, "SWAP reads 0 after refusals");

  // moderation moves with the file
  model.apb_write(cfg::MODERATION + 4 * 9, 0x00002000);
  model.register_write(phase(page(9, reg::ENABLE), 0, 3, 1), beat(~uint64_t{0}, 0xFF));
  model.register_write(phase(page(9, reg::DELIVER), 0, 2, 1), beat(1, 0x0F));
  model.set(9, 7);
  expect(!model.line(9), "held file before the swap");
  expect(swap(9, 22), "guest slots swapped");
  expect(!swap(1, 2), "swap while busy refused");
  expect(model.apb_read(cfg::SWAP, slverr) == (0x80000000u | 22u << 16 | 9u), "SWAP busy");
  expect(model.apb_read(cfg::STATUS, slverr) == 3, "STATUS.SWAP_BUSY");
  model.swap_end();
  expect(model.apb_read(cfg::STATUS, slverr) == 1, "swap ended");
  expect(model.file_in_slot(22) == 9 && model.slot_of(22) == 9 &&
             model.apb_read(cfg::SLOT_FILE + 4 * 22, slverr) == 9,
         "slot map after the swap");
  std::vector<uint64_t> data;
  model.register_read(phase(page(22, reg::TOP), 0, 2, 1), data);
  expect(data[0] == (9u << 16 | 7), "register page of slot 22 reaches file 9");
  model.set(9, 8);
  expect(model.line(22) && !model.line(9), "line follows the file to its new slot");
  model.register_read(phase(page(22, reg::CLAIM), 0, 2, 1), data);
  expect(data[0] == (9u << 16 | 7), "claim result names the file");
  model.apb_write(cfg::SLOT_FILE + 4 * 22, 3);
  expect(model.file_in_slot(22) == 9, "SLOT_FILE writes ignored");
  model.reset();
  expect(model.file_in_slot(22) == 22 && !model.swap_busy(), "reset restores the map");
}

// scoreboard against a scripted design

struct Bench {
  Scoreboard board;
  Model design;
  uint64_t cycle = 0;
  unsigned delay = 3;
  std::deque<std::vector<uint32_t>> lines;
  std::vector<int> forced;
  bool err_irq = false;

  Bench() : forced(512, -1) {
    board.set_log(getenv("BC_SCOREBOARD_LOG") ? stdout : nullptr, 20);
  }

  std::vector<uint32_t> design_lines() {
    std::vector<uint32_t> words(16, 0);
    for (unsigned slot = 0; slot < 512; ++slot) {
      bool line = design.line(slot);
      if (forced[slot] >= 0) line = forced[slot] != 0;
      if (line) words[slot / 32] |= 1u << (slot % 32);
    }
    return words;
  }

  void step(unsigned count = 1) {
    for (unsigned i = 0; i < count; ++i) {
      if (cycle % (design.prescale() + 1) == 0) design.tick();
      if (cycle % 64 == 0) design.compare_timers();
      lines.push_back(design_lines());
      while (lines.size() > delay + 1) lines.pop_front();
      board.end_cycle(cycle, true, lines.front().data(), err_irq);
      ++cycle;
    }
  }

  void reset_and_init() {
    std::vector<uint32_t> zero(16, 0);
    for (unsigned i = 0; i < 4; ++i) board.end_cycle(cycle++, false, zero.data(), false);
    design.reset();
    lines.clear();
    step(8);
    board.apb(cycle, false, cfg::STATUS, 0, 0, false);
    step();
    while (cycle < board.earliest_ready_cycle() + 20) step();
    board.apb(cycle, false, cfg::STATUS, 0, 1, false);
    step();
  }

  // doorbell with its address and data in this cycle and its response after
  void doorbell(unsigned file, uint64_t identity, unsigned gap = 1, unsigned device = 0) {
    const AddrPhase aw = phase(page(file, 0), 0, 2, 1);
    board.aw(Port::Doorbell, cycle, 1, aw.addr, 0, 2, 1, device);
    board.w(Port::Doorbell, cycle, identity, 0x0F, true);
    const Resp resp = design.doorbell_write(aw, beat(identity, 0x0F), device);
    step(gap);
    board.b(Port::Doorbell, cycle, 1, static_cast<unsigned>(resp));
    step();
  }

  // remote doorbell with its address and data in this cycle and its response after
  void remote(unsigned file, uint64_t identity, unsigned gap = 1, unsigned device = 0) {
    const AddrPhase aw = phase(page(file, 0), 0, 2, 1);
    board.aw(Port::Remote, cycle, 4, aw.addr, 0, 2, 1, device);
    board.w(Port::Remote, cycle, identity, 0x0F, true);
    const Resp resp = design.remote_write(aw, beat(identity, 0x0F), device);
    step(gap);
    board.b(Port::Remote, cycle, 4, static_cast<unsigned>(resp));
    step();
  }

  void reg_write(unsigned file, uint32_t offset, uint64_t data) {
    const bool wide = offset >= reg::PENDING;
    const AddrPhase aw = phase(page(file, offset), 0, wide ? 3 : 2, 1);
    board.aw(Port::Register, cycle, 2, aw.addr, 0, aw.size, 1);
    board.w(Port::Register, cycle, data, wide ? 0xFF : 0x0F, true);
    const Resp resp = design.register_write(aw, beat(data, wide ? 0xFF : 0x0F));
    step();
    board.b(Port::Register, cycle, 2, static_cast<unsigned>(resp));
    step();
  }

  void ar(unsigned file, uint32_t offset) {
    const bool wide = offset >= reg::PENDING;
    board.ar(Port::Register, cycle, 3, page(file, offset), 0, wide ? 3 : 2, 1);
  }

  void r(uint64_t data, Resp resp = Resp::Okay) {
    board.r(Port::Register, cycle, 3, data, static_cast<unsigned>(resp), true);
  }

  uint64_t design_read(unsigned file, uint32_t offset) {
    std::vector<uint64_t> data;
    const bool wide = offset >= reg::PENDING;
    design.register_read(phase(page(file, offset), 0, wide ? 3 : 2, 1), data);
    return data.at(0);
  }

  // read whose result comes from the scripted design in program order
  uint64_t reg_read(unsigned file, uint32_t offset) {
    ar(file, offset);
    const uint64_t data = design_read(file, offset);
    step(2);
    r(data);
    step();
    return data;
  }

  void apb_write(uint32_t addr, uint32_t data) {
    design.apb_write(addr, data);
    board.apb(cycle, true, addr, data, 0, !cfg_is_mapped(addr));
    step();
  }

  void apb_read(uint32_t addr, uint32_t value) {
    board.apb(cycle, false, addr, 0, value, !cfg_is_mapped(addr));
    step();
  }

  void enable(unsigned file, std::vector<unsigned> identities) {
    for (unsigned identity : identities) reg_write(file, reg::SET_EN, identity);
    reg_write(file, reg::DELIVER, 1);
  }
};

// runs an action and reports whether the scoreboard flagged it
bool flags(Bench& bench, const std::function<void()>& action) {
  const uint64_t before = bench.board.mismatches();
  action();
  return bench.board.mismatches() > before;
}

void test_scoreboard_sequential() {
  Bench bench;
  bench.reset_and_init();
  expect(bench.board.mismatches() == 0, "reset and initialization accepted");
  bench.enable(10, {4, 9});
  bench.doorbell(10, 9);
  bench.doorbell(10, 4);
  bench.step(20);
  expect(!flags(bench, [&] { bench.reg_read(10, reg::CLAIM); }), "claim of identity 4");
  expect(flags(bench, [&] {
           bench.ar(10, reg::CLAIM);
           bench.step(2);
           bench.r(10 << 16 | 4);
           bench.step();
         }),
         "second claim of identity 4 flagged");
  expect(!flags(bench, [&] { bench.reg_read(10, reg::TOP); }), "TOP after a recovered claim");
  expect(flags(bench, [&] {
           bench.ar(10, reg::PENDING);
           bench.step();
           bench.r(0x1);
           bench.step();
         }),
         "bit 0 of word 0 read as 1 flagged");
  expect(flags(bench, [&] {
           bench.board.aw(Port::Register, bench.cycle, 5, page(10, 0x044), 0, 2, 1);
           bench.board.w(Port::Register, bench.cycle, 0, 0x0F, true);
           bench.step();
           bench.board.b(Port::Register, bench.cycle, 5, 0);
           bench.step();
         }),
         "OKAY to an unmapped offset flagged");
  expect(flags(bench, [&] {
           bench.board.aw(Port::Doorbell, bench.cycle, 6, page(10, 0), 0, 2, 1);
           bench.board.w(Port::Doorbell, bench.cycle, 9, 0x0F, true);
           bench.design.doorbell_write(phase(page(10, 0), 0, 2, 1), beat(9, 0x0F));
           bench.step();
           bench.board.b(Port::Doorbell, bench.cycle, 7, 0);
           bench.step();
         }),
         "wrong BID flagged");
  bench.step(80);
  expect(bench.board.mismatches() == 4, "no mismatch beyond the four provoked ones");

  // counters
  Bench counting;
  counting.reset_and_init();
  counting.doorbell(3, 0);
  counting.doorbell(3, 2000);
  counting.step(20);
  expect(!flags(counting, [&] { counting.apb_read(cfg::DB_DROP_COUNT, 2); }), "two drops counted");
  expect(flags(counting, [&] { counting.apb_read(cfg::DB_DROP_COUNT, 3); }), "drop overcount flagged");
  counting.apb_write(cfg::DB_DROP_COUNT, 0);
  expect(!flags(counting, [&] { counting.apb_read(cfg::DB_DROP_COUNT, 0); }), "drop count cleared");
  counting.board.aw(Port::Doorbell, counting.cycle, 1, page(3, 0), 0, 2, 1);
  counting.board.w(Port::Doorbell, counting.cycle, 0, 0x0F, true);
  expect(!flags(counting, [&] { counting.apb_read(cfg::DB_DROP_COUNT, 0); }),
         "drop racing a read may be missing");
  counting.board.b(Port::Doorbell, counting.cycle, 1, 0);
  counting.step(20);
  expect(flags(counting, [&] { counting.apb_read(cfg::DB_DROP_COUNT, 0); }),
         "drop missing long after its response flagged");
  expect(!flags(counting, [&] { counting.apb_read(cfg::ID, cfg::ID_VALUE); }), "ID");
  expect(flags(counting, [&] { counting.apb_read(cfg::BANK_IDLE, 31); }), "BANK_IDLE flagged");
  expect(flags(counting, [&] { counting.apb_read(cfg::STATUS, 0); }), "INIT_DONE 0 flagged");
}

void test_scoreboard_power() {
  Bench bench;
  bench.reset_and_init();
  bench.step(200);
  expect(!flags(bench, [&] { bench.apb_read(cfg::BANK_STATUS, 0xFF); }), "every bank stopped when idle");
  expect(flags(bench, [&] { bench.apb_read(cfg::BANK_STATUS, 0x00); }), "banks left running flagged");
  expect(flags(bench, [&] { bench.apb_read(cfg::BANK_STATUS, 0x1FF); }), "BANK_STATUS bit 8 flagged");
  bench.doorbell(8, 3, 2);
  bench.step(10);
  expect(flags(bench, [&] { bench.apb_read(cfg::BANK_STATUS, 0xFF); }),
         "bank stopped just after a doorbell flagged");
  bench.step(200);
  bench.apb_write(cfg::BANK_IDLE, 0);
  bench.doorbell(8, 4, 2);
  bench.step(300);
  expect(flags(bench, [&] { bench.apb_read(cfg::BANK_STATUS, 0x02); }),
         "bank stopped with BANK_IDLE 0 flagged");
}

void test_scoreboard_races() {
  // doorbell and claim in the same cycle, claim sees the set
  {
    Bench bench;
    bench.reset_and_init();
    bench.enable(20, {7});
    bench.board.aw(Port::Doorbell, bench.cycle, 1, page(20, 0), 0, 2, 1);
    bench.board.w(Port::Doorbell, bench.cycle, 7, 0x0F, true);
    bench.ar(20, reg::CLAIM);
    bench.design.doorbell_write(phase(page(20, 0), 0, 2, 1), beat(7, 0x0F));
    const uint64_t claimed = bench.design_read(20, reg::CLAIM);
    bench.step();
    bench.board.b(Port::Doorbell, bench.cycle, 1, 0);
    bench.step();
    bench.r(claimed);
    bench.step();
    expect(claimed == (20 << 16 | 7) && bench.board.mismatches() == 0,
           "claim ordered after a racing set");
    expect(flags(bench, [&] {
             bench.ar(20, reg::CLAIM);
             bench.step();
             bench.r(20 << 16 | 7);
             bench.step();
           }),
           "duplicate claim after the race flagged");
  }

  // same race, claim executes first
  {
    Bench bench;
    bench.reset_and_init();
    bench.enable(20, {7});
    bench.board.aw(Port::Doorbell, bench.cycle, 1, page(20, 0), 0, 2, 1);
    bench.board.w(Port::Doorbell, bench.cycle, 7, 0x0F, true);
    bench.ar(20, reg::CLAIM);
    const uint64_t claimed = bench.design_read(20, reg::CLAIM);
    bench.design.doorbell_write(phase(page(20, 0), 0, 2, 1), beat(7, 0x0F));
    bench.step();
    bench.board.b(Port::Doorbell, bench.cycle, 1, 0);
    bench.step();
    bench.r(claimed);
    bench.step();
    expect(claimed == 0 && bench.board.mismatches() == 0, "claim ordered before a racing set");
    expect(!bench.board.file_known(20) || bench.board.expected_file(20).pending[0] == 0x80,
           "set pending after the claim");
    bench.step(3);
    expect(!flags(bench, [&] { bench.reg_read(20, reg::CLAIM); }), "set claimed afterwards");
    bench.step(80);
    expect(bench.board.mismatches() == 0, "lines follow the race");
  }

  // a set completed before the claim must be seen
  {
    Bench bench;
    bench.reset_and_init();
    bench.enable(21, {7});
    bench.board.aw(Port::Doorbell, bench.cycle, 1, page(21, 0), 0, 2, 1);
    bench.board.w(Port::Doorbell, bench.cycle, 7, 0x0F, true);
    bench.step();
    bench.board.b(Port::Doorbell, bench.cycle, 1, 0);
    bench.step();
    expect(flags(bench, [&] {
             bench.ar(21, reg::CLAIM);
             bench.step(2);
             bench.r(0);
             bench.step();
           }),
           "claim missing a completed set flagged");
  }

  // a set accepted after the claim's data must not be seen
  {
    Bench bench;
    bench.reset_and_init();
    bench.enable(22, {7});
    bench.ar(22, reg::TOP);
    bench.step(2);
    bench.r(0);
    expect(!flags(bench, [&] { bench.step(); }), "TOP with nothing pending");
    bench.ar(22, reg::TOP);
    bench.step(2);
    bench.r(22 << 16 | 7);
    bench.step();
    bench.board.aw(Port::Doorbell, bench.cycle, 1, page(22, 0), 0, 2, 1);
    bench.board.w(Port::Doorbell, bench.cycle, 7, 0x0F, true);
    bench.design.doorbell_write(phase(page(22, 0), 0, 2, 1), beat(7, 0x0F));
    bench.step();
    bench.board.b(Port::Doorbell, bench.cycle, 1, 0);
    bench.step();
    expect(bench.board.mismatches() == 1, "TOP seeing a later set flagged");
  }

  // CLEAR_PEND and a doorbell racing a PENDING read, both orders and neither
  {
    for (int variant = 0; variant < 4; ++variant) {
      Bench bench;
      bench.reset_and_init();
      bench.doorbell(23, 70);
      bench.ar(23, reg::PENDING + 8);
      bench.board.aw(Port::Register, bench.cycle, 2, page(23, reg::CLEAR_PEND), 0, 2, 1);
      bench.board.w(Port::Register, bench.cycle, 70, 0x0F, true);
      bench.board.aw(Port::Doorbell, bench.cycle, 1, page(23, 0), 0, 2, 1);
      bench.board.w(Port::Doorbell, bench.cycle, 71, 0x0F, true);
      bench.step();
      bench.board.b(Port::Register, bench.cycle, 2, 0);
      bench.board.b(Port::Doorbell, bench.cycle, 1, 0);
      bench.step();
      const uint64_t words[4] = {0xC0, 0x80, 0x40, 0x01};
      bench.r(words[variant]);
      bench.step();
      const bool flagged = bench.board.mismatches() != 0;
      expect(flagged == (variant == 3),
             "PENDING read racing a clear and a set, variant " + std::to_string(variant));
    }
  }
}

// a write answered before a racing doorbell may still follow it
void test_scoreboard_write_race() {
  for (int variant = 0; variant < 3; ++variant) {
    Bench bench;
    bench.reset_and_init();
    const unsigned file = 60;
    bench.board.aw(Port::Doorbell, bench.cycle, 1, page(file, 0), 0, 2, 1);
    bench.board.w(Port::Doorbell, bench.cycle, 70, 0x0F, true);
    bench.step();
    bench.board.aw(Port::Register, bench.cycle, 2, page(file, reg::PENDING + 8), 0, 3, 1);
    bench.board.w(Port::Register, bench.cycle, 0x10, 0xFF, true);
    bench.step(2);
    bench.board.b(Port::Register, bench.cycle, 2, 0);
    bench.step(8);
    bench.board.b(Port::Doorbell, bench.cycle, 1, 0);
    bench.step(20);
    const uint64_t words[3] = {0x10, 0x50, 0x40};
    bench.ar(file, reg::PENDING + 8);
    bench.step(2);
    bench.r(words[variant]);
    bench.step();
    expect((bench.board.mismatches() != 0) == (variant == 2),
           "PENDING write answered inside a doorbell, variant " + std::to_string(variant));
  }
}

// a burst beat may execute before a doorbell answered ahead of the burst's last beat
void test_scoreboard_burst_race() {
  for (int variant = 0; variant < 3; ++variant) {
    Bench bench;
    bench.reset_and_init();
    const unsigned file = 61;
    bench.board.aw(Port::Register, bench.cycle, 2, page(file, reg::PENDING + 8), 1, 3, 1);
    bench.board.w(Port::Register, bench.cycle, 0x1, 0xFF, false);
    bench.step(2);
    bench.board.aw(Port::Doorbell, bench.cycle, 1, page(file, 0), 0, 2, 1);
    bench.board.w(Port::Doorbell, bench.cycle, 70, 0x0F, true);
    bench.step();
    bench.board.b(Port::Doorbell, bench.cycle, 1, 0);
    bench.step(2);
    bench.board.w(Port::Register, bench.cycle, 0x2, 0xFF, true);
    bench.step(2);
    bench.board.b(Port::Register, bench.cycle, 2, 0);
    bench.step(20);
    const uint64_t words[3] = {0x1, 0x41, 0x40};
    bench.ar(file, reg::PENDING + 8);
    bench.step(2);
    bench.r(words[variant]);
    bench.step();
    expect((bench.board.mismatches() != 0) == (variant == 2),
           "doorbell between the beats of a PENDING burst, variant " + std::to_string(variant));
  }
}

// a read beat sees the write beats whose own data came before its data, and no later beat
void test_scoreboard_early_beats() {
  const uint64_t words[4][3] = {{0x0, 0x0, 0x0}, {0x1, 0x2, 0x0}, {0x0, 0x2, 0x0}, {0x1, 0x2, 0x4}};
  for (int variant = 0; variant < 4; ++variant) {
    Bench bench;
    bench.reset_and_init();
    const unsigned file = 62;
    bench.board.aw(Port::Register, bench.cycle, 2, page(file, reg::RESTORE + 8), 2, 3, 1);
    bench.board.w(Port::Register, bench.cycle, 0x1, 0xFF, false);
    bench.step();
    bench.board.w(Port::Register, bench.cycle, 0x2, 0xFF, false);
    bench.board.ar(Port::Register, bench.cycle, 3, page(file, reg::PENDING + 8), 2, 3, 1);
    bench.step(2);
    for (unsigned beat = 0; beat < 3; ++beat) {
      bench.board.r(Port::Register, bench.cycle, 3, words[variant][beat], 0, beat == 2);
      bench.step();
    }
    bench.board.w(Port::Register, bench.cycle, 0x4, 0xFF, true);
    bench.step(2);
    bench.board.b(Port::Register, bench.cycle, 2, 0);
    bench.step(20);
    expect((bench.board.mismatches() != 0) == (variant == 3),
           "read burst racing the beats of a RESTORE burst, variant " + std::to_string(variant));
  }
}

// writes are ordered by the response of one before the address of the other, not by data
void test_scoreboard_write_order() {
  const uint64_t words[3] = {0x10, 0x50, 0x40};
  for (int variant = 0; variant < 3; ++variant) {
    Bench bench;
    bench.reset_and_init();
    const unsigned file = 63;
    bench.board.aw(Port::Register, bench.cycle, 2, page(file, reg::PENDING + 8), 0, 3, 1);
    bench.step();
    bench.board.aw(Port::Doorbell, bench.cycle, 1, page(file, 0), 0, 2, 1);
    bench.board.w(Port::Doorbell, bench.cycle, 70, 0x0F, true);
    bench.step();
    bench.board.b(Port::Doorbell, bench.cycle, 1, 0);
    bench.step(2);
    bench.board.w(Port::Register, bench.cycle, 0x10, 0xFF, true);
    bench.step(2);
    bench.board.b(Port::Register, bench.cycle, 2, 0);
    bench.step(20);
    bench.ar(file, reg::PENDING + 8);
    bench.step(2);
    bench.r(words[variant]);
    bench.step();
    expect((bench.board.mismatches() != 0) == (variant == 2),
           "doorbell answered between the address and data of a PENDING write, variant " +
               std::to_string(variant));
  }
}

// A remote doorbell sees REMOTE_EN as it stands after its pairing. One paired
// before a write's transfer and answered after its setup phase may see either.
void test_scoreboard_remote() {
  const unsigned file = 33;
  const uint32_t bit = BC_REMOTE_EN_BIT(file);
  const uint32_t reg = BC_CFG_REMOTE_EN(BC_REMOTE_EN_REG(file));
  {
    Bench bench;
    bench.reset_and_init();
    bench.enable(file, {40});
    expect(!flags(bench, [&] { bench.remote(file, 40); }), "refusal after reset accepted");
    expect(flags(bench, [&] {
             bench.board.aw(Port::Remote, bench.cycle, 4, page(file, 0), 0, 2, 1);
             bench.board.w(Port::Remote, bench.cycle, 40, 0x0F, true);
             bench.step();
             bench.board.b(Port::Remote, bench.cycle, 4, 0);
             bench.step(20);
           }),
           "OKAY from a closed file flagged");
    bench.step(20);
    expect(!flags(bench, [&] { bench.apb_read(BC_CFG_REMOTE_ERR_COUNT, 1); }),
           "the refusal counted");
    bench.apb_write(reg, bit);
    expect(!flags(bench, [&] { bench.apb_read(reg, bit); }), "REMOTE_EN read back");
    bench.remote(file, 41);
    bench.remote(file, 0);
    bench.step(20);
    expect(!flags(bench, [&] { bench.apb_read(BC_CFG_REMOTE_DROP_COUNT, 1); }),
           "remote drop counted");
    expect(flags(bench, [&] { bench.apb_read(cfg::DB_DROP_COUNT, 1); }),
           "remote drop in DB_DROP_COUNT flagged");
    expect(flags(bench, [&] { bench.apb_read(cfg::STATUS, 0x5); }),
           "REMOTE_BUSY with nothing open flagged");
    expect(!flags(bench, [&] { bench.reg_read(file, reg::PENDING); }), "remote set landed");
    bench.step(80);
    expect(bench.board.mismatches() == 3, "no mismatch beyond the three provoked ones");
  }

  // write racing a doorbell: the response may show either value, and the file agrees
  for (int variant = 0; variant < 4; ++variant) {
    Bench bench;
    bench.reset_and_init();
    bench.apb_write(reg, bit);
    bench.step(4);
    const bool after_setup = variant < 2;
    const bool okay = variant % 2 == 0;
    bench.board.aw(Port::Remote, bench.cycle, 4, page(file, 0), 0, 2, 1);
    bench.board.w(Port::Remote, bench.cycle, 50, 0x0F, true);
    bench.step();
    if (!after_setup) {
      bench.board.b(Port::Remote, bench.cycle, 4, okay ? 0 : 2);
      bench.step();
    }
    bench.step();
    if (after_setup) bench.board.b(Port::Remote, bench.cycle, 4, okay ? 0 : 2);
    bench.board.apb(bench.cycle + 1, true, reg, 0, 0, false, bench.cycle);
    bench.design.apb_write(reg, 0);
    if (okay) bench.design.set(file, 50);
    bench.step(30);
    const uint64_t word = bench.design_read(file, reg::PENDING);
    bench.ar(file, reg::PENDING);
    bench.step(2);
    bench.r(word);
    bench.step(20);
    const bool flagged = bench.board.mismatches() != 0;
    expect(flagged == (variant == 3), "remote doorbell racing the REMOTE_EN write, variant " +
                                          std::to_string(variant));
  }

  // a doorbell paired in the cycle of the closing transfer sees the closed file,
  // and one paired the cycle before may see either value
  for (int variant = 0; variant < 3; ++variant) {
    Bench bench;
    bench.reset_and_init();
    bench.apb_write(reg, bit);
    bench.step(4);
    bench.board.aw(Port::Remote, bench.cycle, 4, page(file, 0), 0, 2, 1);
    bench.board.w(Port::Remote, bench.cycle, 70, 0x0F, true);
    if (variant == 2) bench.step();
    bench.board.apb(bench.cycle, true, reg, 0, 0, false);
    bench.design.apb_write(reg, 0);
    const bool okay = variant != 0;
    if (okay && variant == 2) bench.design.set(file, 70);
    bench.step(3);
    bench.board.b(Port::Remote, bench.cycle, 4, okay ? 0 : 2);
    bench.step(30);
    expect((bench.board.mismatches() != 0) == (variant == 1),
           variant == 0   ? "refusal of a doorbell paired with the closing transfer"
           : variant == 1 ? "OKAY of a doorbell paired with the closing transfer flagged"
                          : "OKAY of a doorbell paired the cycle before the closing transfer");
  }

  // REMOTE_BUSY counts only the doorbells checked by the last REMOTE_EN write
  {
    const unsigned other = file + 1;
    Bench bench;
    bench.reset_and_init();
    bench.apb_write(reg, bit | BC_REMOTE_EN_BIT(other));
    bench.step(4);
    bench.board.aw(Port::Remote, bench.cycle, 4, page(other, 0), 0, 2, 1);
    bench.board.w(Port::Remote, bench.cycle, 80, 0x0F, true);
    bench.design.set(other, 80);
    bench.step(2);
    bench.apb_write(reg, BC_REMOTE_EN_BIT(other));
    expect(!flags(bench, [&] { bench.apb_read(cfg::STATUS, 0x5); }),
           "REMOTE_BUSY 1 behind an unanswered doorbell checked before the write");
    bench.board.b(Port::Remote, bench.cycle, 4, 0);
    bench.step(2);
    expect(flags(bench, [&] { bench.apb_read(cfg::STATUS, 0x5); }),
           "REMOTE_BUSY 1 after the answer of the last counted doorbell flagged");
    bench.board.aw(Port::Remote, bench.cycle, 4, page(other, 0), 0, 2, 1);
    bench.board.w(Port::Remote, bench.cycle, 81, 0x0F, true);
    bench.design.set(other, 81);
    bench.step(2);
    expect(flags(bench, [&] { bench.apb_read(cfg::STATUS, 0x5); }),
           "REMOTE_BUSY 1 behind a doorbell checked after the write flagged");
    expect(!flags(bench, [&] { bench.apb_read(cfg::STATUS, 0x1); }),
           "REMOTE_BUSY 0 with another file's doorbell held");
    bench.board.b(Port::Remote, bench.cycle, 4, 0);
    bench.step(30);
  }

  // REMOTE_BUSY 0 after the closing write puts every earlier remote set before a later TAKE
  for (int variant = 0; variant < 2; ++variant) {
    Bench bench;
    bench.reset_and_init();
    bench.apb_write(reg, bit);
    bench.step(4);
    bench.board.aw(Port::Remote, bench.cycle, 4, page(file, 0), 0, 2, 1);
    bench.board.w(Port::Remote, bench.cycle, 60, 0x0F, true);
    bench.step(2);
    bench.apb_write(reg, 0);
    bench.apb_read(cfg::STATUS, 0x1);
    bench.ar(file, reg::TAKE);
    bench.step(2);
    bench.r(variant == 0 ? uint64_t{1} << 60 : 0);
    bench.step(4);
    bench.board.b(Port::Remote, bench.cycle, 4, 0);
    bench.step(30);
    expect((bench.board.mismatches() != 0) == (variant == 1),
           variant == 0 ? "TAKE after REMOTE_BUSY 0 sees the remote set"
                        : "TAKE after REMOTE_BUSY 0 missing the remote set flagged");
  }
}

// thirty doorbells held without responses race claims on one file
void test_scoreboard_storm() {
  Bench bench;
  bench.reset_and_init();
  const unsigned file = 50;
  bench.reg_write(file, reg::ENABLE, ~uint64_t{0});
  bench.reg_write(file, reg::ENABLE + 8, ~uint64_t{0});
  bench.reg_write(file, reg::DELIVER, 1);
  unsigned identity = 100;
  for (int round = 0; round < 6; ++round) {
    std::vector<unsigned> held;
    for (int n = 0; n < 30; ++n) {
      identity = 1 + (identity * 37 + 11) % 127;
      bench.board.aw(Port::Doorbell, bench.cycle, 1, page(file, 0), 0, 2, 1);
      bench.board.w(Port::Doorbell, bench.cycle, identity, 0x0F, true);
      bench.design.doorbell_write(phase(page(file, 0), 0, 2, 1), beat(identity, 0x0F));
      if (n % 5 == 2) bench.ar(file, reg::CLAIM);
      const uint64_t claimed = n % 5 == 2 ? bench.design_read(file, reg::CLAIM) : 0;
      bench.step();
      if (n % 5 == 2) bench.r(claimed);
      bench.step();
      held.push_back(identity);
    }
    for (size_t n = 0; n < held.size(); ++n) {
      bench.board.b(Port::Doorbell, bench.cycle, 1, 0);
      bench.step();
    }
  }
  for (int n = 0; n < 130; ++n) bench.reg_read(file, reg::CLAIM);
  bench.step(80);
  expect(bench.board.mismatches() == 0, "claims racing thirty held doorbells");
  expect(bench.design_read(file, reg::TOP) == 0, "storm drained");
}

void test_scoreboard_lines() {
  Bench bench;
  bench.reset_and_init();
  bench.enable(30, {12});
  bench.step(80);
  bench.doorbell(30, 12);
  bench.step(20);
  expect(bench.board.mismatches() == 0, "line rises within its bound");

  Bench slow;
  slow.reset_and_init();
  slow.enable(30, {12});
  slow.delay = 20;
  slow.step(80);
  expect(flags(slow, [&] { slow.doorbell(30, 12); slow.step(20); }), "slow line flagged");

  Bench stuck;
  stuck.reset_and_init();
  stuck.forced[40] = 0;
  stuck.enable(40, {12});
  stuck.step(80);
  stuck.doorbell(40, 12);
  stuck.step(100);
  expect(stuck.board.mismatches() >= 2, "stuck line flagged by the bound and the settled check");

  Bench glitch;
  glitch.reset_and_init();
  glitch.step(100);
  glitch.forced[41] = 1;
  expect(flags(glitch, [&] { glitch.step(5); }), "line rising with nothing deliverable flagged");
}

void test_scoreboard_memory_errors() {
  const Geometry geometry = Geometry::full();
  unsigned file = 0;
  while (geometry.bank_of(file) != 2) ++file;
  unsigned others[5];
  unsigned found = 0;
  for (unsigned f = file + 1; found < 5; ++f)
    if (geometry.bank_of(f) == 2) others[found++] = f;

  Bench bench;
  bench.reset_and_init();
  bench.apb_write(cfg::ERR_CTRL, 1);
  bench.enable(file, {3});
  bench.step(40);
  const uint32_t inject = 0x8100'0100u | 2u << 16;
  bench.apb_write(cfg::INJECT, inject);
  expect(!flags(bench, [&] { bench.apb_read(cfg::INJECT, inject); }), "INJECT armed");
  bench.doorbell(file, 5);
  expect(!flags(bench, [&] { bench.apb_read(cfg::INJECT, inject & 0x7FFFFFFF); }),
         "INJECT done after a write to its bank");
  for (unsigned other : others) bench.doorbell(other, 9);
  bench.step(20);

  // the row has left the window, so this read finds the error
  const unsigned row = geometry.row_of(file, 0);
  bench.design.memory_error(2, row, Injection::from_register(inject));
  bench.err_irq = true;
  expect(!flags(bench, [&] { bench.reg_read(file, reg::PENDING); }), "repaired word accepted");
  expect(bench.board.file_known(file) && bench.board.expected_file(file).pending[0] == ~uint64_t{1},
         "repair applied to the model");
  bench.step(30);
  expect(!flags(bench, [&] { bench.apb_read(cfg::ERR_UE_COUNT, 1); }), "UE counted once");
  expect(flags(bench, [&] { bench.apb_read(cfg::ERR_UE_COUNT, 2); }), "UE overcount flagged");
  expect(flags(bench, [&] { bench.apb_read(cfg::ERR_CE_COUNT, 1); }), "CE without an injection flagged");
  const uint32_t loc = ErrLoc{row, 2, false, true, true}.to_register();
  expect(flags(bench, [&] { bench.apb_read(cfg::ERR_LOC, loc ^ (1u << 10)); }), "ERR_LOC wrong bank flagged");
  expect(!flags(bench, [&] { bench.apb_read(cfg::ERR_LOC, loc); }), "ERR_LOC of the error");
  expect(!flags(bench, [&] { bench.apb_read(cfg::ERR_STATUS, 2); }), "ERR_STATUS.UE");
  expect(!flags(bench, [&] { bench.reg_read(file, reg::CLAIM); }), "claim after the repair");
  bench.apb_write(cfg::ERR_STATUS, 2);
  bench.err_irq = false;
  bench.step(5);
  expect(flags(bench, [&] { bench.apb_read(cfg::ERR_LOC, loc); }), "ERR_LOC kept after clear flagged");
  bench.err_irq = true;
  expect(flags(bench, [&] { bench.step(2); }), "o_err_irq after clear flagged");
  bench.err_irq = false;

  // a repair the model cannot place is still accepted on an unrelated file only if it matches
  expect(flags(bench, [&] {
           bench.ar(others[0], reg::PENDING);
           bench.step(2);
           bench.r(~uint64_t{1});
           bench.step();
         }),
         "second repair of one injection flagged");
}

void test_scoreboard_moderation() {
  Bench bench;
  bench.reset_and_init();
  bench.enable(50, {12, 13, 14});
  bench.apb_write(cfg::MODERATION + 4 * 50, 0x00003000);
  bench.step(80);
  bench.doorbell(50, 12);
  bench.doorbell(50, 13);
  bench.step(200);
  expect(!bench.design.line(50) && bench.board.mismatches() == 0, "held line accepted as low");
  bench.doorbell(50, 14);
  bench.step(100);
  expect(bench.design.line(50) && bench.board.mismatches() == 0, "count release accepted");
  expect(!flags(bench, [&] { bench.apb_read(cfg::MODERATION + 4 * 50, 0x3000); }),
         "MODERATION read back");
  expect(flags(bench, [&] { bench.apb_read(cfg::MODERATION + 4 * 50, 0x2000); }),
         "MODERATION read of another value flagged");

  Bench early;
  early.reset_and_init();
  early.enable(51, {12});
  early.apb_write(cfg::MODERATION + 4 * 51, 0x00003000);
  early.step(80);
  early.doorbell(51, 12);
  early.step(100);
  early.forced[51] = 1;
  expect(flags(early, [&] { early.step(5); }), "line of a held file rising flagged");

  Bench urgent;
  urgent.reset_and_init();
  urgent.enable(52, {12});
  urgent.apb_write(cfg::MODERATION + 4 * 52, 0x00003000 | 13);
  urgent.step(80);
  urgent.doorbell(52, 12);
  urgent.step(100);
  expect(urgent.design.line(52) && urgent.board.mismatches() == 0, "urgent identity accepted");

  Bench late;
  late.reset_and_init();
  late.enable(55, {12, 40});
  late.apb_write(cfg::MODERATION + 4 * 55, 0x00009000 | 13);
  late.step(80);
  late.doorbell(55, 40);
  late.step(100);
  late.delay = 12;
  late.doorbell(55, 12);
  late.step(100);
  expect(late.design.line(55) && late.board.mismatches() == 0,
         "urgent identity long after the window opened accepted");

  Bench slow;
  slow.reset_and_init();
  slow.enable(56, {12, 40});
  slow.apb_write(cfg::MODERATION + 4 * 56, 0x00009000 | 13);
  slow.step(80);
  slow.doorbell(56, 40);
  slow.step(100);
  slow.delay = 90;
  expect(flags(slow, [&] {
           slow.doorbell(56, 12);
           slow.step(200);
         }),
         "urgent identity shown 90 cycles late flagged");

  // up to 63 line changes of other files of the bank may go ahead
  Bench behind;
  behind.reset_and_init();
  behind.enable(59, {12, 40});
  behind.apb_write(cfg::MODERATION + 4 * 59, 0x00009000 | 13);
  behind.step(80);
  behind.doorbell(59, 40);
  behind.step(100);
  behind.delay = 70;
  expect(!flags(behind, [&] {
           behind.doorbell(59, 12);
           behind.step(200);
         }),
         "urgent identity shown 70 cycles late accepted");

  Bench counted;
  counted.reset_and_init();
  counted.enable(57, {12, 13});
  counted.apb_write(cfg::MODERATION + 4 * 57, 0x00002000);
  counted.step(80);
  counted.delay = 14;
  counted.doorbell(57, 12);
  counted.step(30);
  expect(!flags(counted, [&] {
           counted.doorbell(57, 13);
           counted.step(100);
         }),
         "count release within 16 cycles accepted");
  Bench late_count;
  late_count.reset_and_init();
  late_count.enable(58, {12, 13});
  late_count.apb_write(cfg::MODERATION + 4 * 58, 0x00002000);
  late_count.step(80);
  late_count.delay = 90;
  late_count.doorbell(58, 12);
  late_count.step(100);
  expect(flags(late_count, [&] {
           late_count.doorbell(58, 13);
           late_count.step(200);
         }),
         "count release 90 cycles after the set flagged");

  Bench stuck;
  stuck.reset_and_init();
  stuck.enable(53, {12, 13});
  stuck.apb_write(cfg::MODERATION + 4 * 53, 0x00002000);
  stuck.step(80);
  stuck.forced[53] = 0;
  stuck.doorbell(53, 12);
  stuck.doorbell(53, 13);
  stuck.doorbell(53, 12);
  expect(flags(stuck, [&] { stuck.step(300); }), "line low after the count limit flagged");

  Bench timer;
  timer.reset_and_init();
  timer.enable(54, {12});
  timer.apb_write(cfg::MOD_PRESCALE, 9);
  timer.apb_write(cfg::MODERATION + 4 * 54, 0x00050000);
  timer.step(80);
  timer.forced[54] = 0;
  timer.doorbell(54, 12);
  timer.step(40);
  expect(timer.board.mismatches() == 0, "held line before the timer limit accepted");
  expect(flags(timer, [&] { timer.step(400); }), "line low long after the timer limit flagged");
  expect(!flags(timer, [&] { timer.apb_read(cfg::MOD_PRESCALE, 9); }), "MOD_PRESCALE read back");

  // 5 ticks of 10 cycles and a comparison every 64 cycles leave 130 cycles
  Bench on_time;
  on_time.reset_and_init();
  on_time.enable(59, {12});
  on_time.apb_write(cfg::MOD_PRESCALE, 9);
  on_time.apb_write(cfg::MODERATION + 4 * 59, 0x00050000);
  on_time.step(80);
  on_time.delay = 10;
  expect(!flags(on_time, [&] {
           on_time.doorbell(59, 12);
           on_time.step(300);
         }) && on_time.design.line(59),
         "timer release within its bound accepted");
  Bench early_timer;
  early_timer.reset_and_init();
  early_timer.enable(60, {12});
  early_timer.apb_write(cfg::MOD_PRESCALE, 9);
  early_timer.apb_write(cfg::MODERATION + 4 * 60, 0x00050000);
  early_timer.step(80);
  early_timer.doorbell(60, 12);
  early_timer.step(30);
  early_timer.forced[60] = 1;
  expect(flags(early_timer, [&] { early_timer.step(5); }),
         "line raised after 3 of 5 timer ticks flagged");
}

// wired messages that may land as one of two entries
void test_scoreboard_wired_choice() {
  for (int landing = 0; landing < 4; ++landing) {
    Bench bench;
    bench.reset_and_init();
    bench.enable(70, {100});
    bench.enable(71, {200});
    bench.step(20);
    const uint64_t uid = bench.board.wired_set(bench.cycle, 70, 100);
    const uint64_t other = bench.board.wired_target(70, uid, 71, 200, bench.cycle + 2);
    expect(other != 0, "second target made an operation");
    if (landing == 0 || landing == 2) bench.design.set(70, 100);
    if (landing == 1 || landing == 2) bench.design.set(71, 200);
    bench.step(40);
    bench.board.wired_settled(70, uid, bench.cycle);
    bench.board.wired_settled(71, other, bench.cycle);
    bench.step(10);
    const bool flagged = flags(bench, [&] {
      bench.reg_read(70, reg::CLAIM);
      bench.reg_read(71, reg::CLAIM);
      bench.step(100);
    });
    const char* names[] = {"old entry", "new entry", "both entries", "neither entry"};
    char text[80];
    snprintf(text, sizeof text, "wired message landing as %s %s", names[landing],
             landing < 2 ? "accepted" : "flagged");
    expect(flagged == (landing >= 2), text);
  }
}

void test_scoreboard_swap() {
  Bench bench;
  bench.reset_and_init();
  bench.enable(5, {12});
  bench.enable(9, {20});
  bench.doorbell(5, 12);
  bench.step(80);
  auto swap = [&](unsigned first, unsigned second, bool slverr) {
    const uint32_t value = SwapRequest{first, second}.to_register();
    if (!slverr) bench.design.apb_write(cfg::SWAP, value);
    bench.board.apb(bench.cycle, true, cfg::SWAP, value, 0, slverr);
    bench.step();
  };
  expect(flags(bench, [&] { swap(4, 9, false); }), "swap of a host slot accepted flagged");
  expect(!flags(bench, [&] { swap(4, 9, true); }), "swap of a host slot refused");
  expect(flags(bench, [&] { bench.apb_read(cfg::STATUS, 3); }), "SWAP_BUSY with no swap flagged");
  expect(!flags(bench, [&] { swap(5, 9, false); }), "swap accepted");
  expect(!flags(bench, [&] { bench.apb_read(cfg::STATUS, 3); }), "SWAP_BUSY during the swap");
  expect(!flags(bench, [&] { bench.apb_read(cfg::SWAP, 0x80090005u); }), "SWAP busy read");
  bench.design.swap_end();
  expect(!flags(bench, [&] { bench.apb_read(cfg::STATUS, 1); }), "swap ended");
  expect(!flags(bench, [&] { bench.step(100); }) && bench.design.line(9) && !bench.design.line(5),
         "line moved with its file");
  expect(!flags(bench, [&] { bench.reg_read(9, reg::TOP); }), "slot 9 reaches file 5");
  expect(flags(bench, [&] {
           bench.ar(9, reg::TOP);
           bench.step(2);
           bench.r(0);
           bench.step();
         }),
         "slot 9 read as empty flagged");
  expect(!flags(bench, [&] { bench.apb_read(cfg::SLOT_FILE + 4 * 9, 5); }), "SLOT_FILE after the swap");
  expect(flags(bench, [&] { bench.apb_read(cfg::SLOT_FILE + 4 * 9, 9); }),
         "SLOT_FILE of the old map flagged");
  expect(!flags(bench, [&] { bench.reg_read(9, reg::CLAIM); }), "claim through the new slot");
  bench.step(100);
  expect(bench.board.mismatches() == 4, "no mismatch beyond the four provoked ones");
}


// rate limiters

uint32_t limit_cfg(bool enable, unsigned rate, unsigned burst) {
  return (enable ? BC_LIMIT_ENABLE : 0) | BC_LIMIT_RATE(rate) | BC_LIMIT_BURST(burst);
}

uint32_t limit_match(unsigned value, unsigned mask) { return BC_LIMIT_MATCH_VALUE(value, mask); }

void test_limit_decode() {
  expect(decode_limit(BC_LIMIT_MATCH(BC_DB_LIMIT_BASE, 0)).kind == LimitDecode::Match &&
             decode_limit(BC_LIMIT_CFG(BC_RD_LIMIT_BASE, 31)).kind == LimitDecode::Cfg &&
             decode_limit(BC_LIMIT_CFG(BC_RD_LIMIT_BASE, 31)).limiter == 31 &&
             decode_limit(BC_LIMIT_CFG(BC_RD_LIMIT_BASE, 31)).port == LimitPort::Remote &&
             decode_limit(BC_LIMIT_TOKENS(BC_DB_LIMIT_BASE, 7)).kind == LimitDecode::Tokens &&
             decode_limit(BC_LIMIT_THROTTLED(BC_DB_LIMIT_BASE)).kind == LimitDecode::Throttled &&
             decode_limit(BC_LIMIT_THROTTLE_COUNT(BC_RD_LIMIT_BASE)).kind ==
                 LimitDecode::ThrottleCount,
         "limiter registers decoded");
  for (uint32_t addr : {BC_DB_LIMIT_BASE + 0x188u, BC_DB_LIMIT_BASE + 0x3FCu, BC_DB_LIMIT_BASE + 2u,
                        BC_RD_LIMIT_BASE + 0x200u, BC_RD_LIMIT_BASE + 0x181u})
    expect(!cfg_is_mapped(addr) && decode_cfg(addr, Geometry::full()).window == CfgWindow::Limit,
           "unmapped limiter window address");
  expect(!cfg_is_mapped(BC_RD_LIMIT_BASE + 0x400) && !cfg_is_mapped(BC_DB_LIMIT_BASE - 4),
         "addresses around the limiter windows unmapped");
  expect(cfg_is_mapped(BC_CFG_RATE_PRESCALE) && cfg_is_mapped(BC_LIMIT_TOKENS(BC_RD_LIMIT_BASE, 31)) &&
             !cfg_may_wait(BC_LIMIT_CFG(BC_DB_LIMIT_BASE, 3), Geometry::full()),
         "limiter registers mapped without wait states");
  LimiterFields fields;
  fields.set_cfg(0xFFFFFFFF);
  fields.set_match(0xFFFF1234);
  expect(fields.cfg_register() == 0x03FFFF01 && fields.match_register() == 0xFFFF1234 &&
             fields.burst == 0x3FF && fields.rate == 0xFF,
         "limiter fields keep their bits");
  fields.set_match(limit_match(0x120, 0xFFF0));
  expect(fields.matches(0x12F) && fields.matches(0x120) && !fields.matches(0x130),
         "range mask matches its devices");
  fields.set_match(limit_match(0x5555, 0));
  expect(fields.matches(0) && fields.matches(0xFFFF), "mask 0 matches every device");
  fields.enable = false;
  expect(!fields.matches(0x5555), "disabled limiter matches nothing");
}

// the sequential model takes a token per doorbell and throttles an empty bucket
void test_limit_sequential() {
  Model model(Geometry::full());
  const AddrPhase aw = phase(page(5, 0), 0, 2, 1);
  const uint32_t base = BC_DB_LIMIT_BASE;
  expect(model.apb_write(BC_LIMIT_MATCH(base, 2), limit_match(7, 0xFFFF)) &&
             model.apb_write(BC_LIMIT_CFG(base, 2), limit_cfg(true, 1, 2)),
         "limiter configured");
  bool slverr = false;
  expect(model.apb_read(BC_LIMIT_TOKENS(base, 2), slverr) == 2 && !slverr, "bucket filled");
  expect(model.doorbell_write(aw, beat(9, 0x0F), 7) == Resp::Okay &&
             model.doorbell_write(aw, beat(10, 0x0F), 7) == Resp::Okay &&
             model.doorbell_write(aw, beat(11, 0x0F), 7) == Resp::SlvErr,
         "third doorbell throttled");
  expect(model.pending(5, 9) && model.pending(5, 10) && !model.pending(5, 11),
         "a throttled doorbell sets nothing");
  expect(model.doorbell_write(aw, beat(0, 0x0F), 7) == Resp::Okay &&
             model.doorbell_write(aw, beat(12, 0x0F), 8) == Resp::Okay,
         "dropped and unlimited doorbells pass");
  expect(model.apb_read(cfg::DB_ERR_COUNT, slverr) == 0 &&
             model.apb_read(BC_LIMIT_THROTTLE_COUNT(base), slverr) == 1 &&
             model.apb_read(BC_LIMIT_THROTTLED(base), slverr) == 4u,
         "throttle counted in its own registers");
  expect(!model.err_irq(), "o_err_irq needs THROTTLE_IRQ");
  model.apb_write(cfg::ERR_CTRL, BC_ERR_CTRL_THROTTLE_IRQ);
  expect(model.err_irq() && model.apb_read(cfg::ERR_CTRL, slverr) == 2, "o_err_irq on a throttle");
  model.apb_write(BC_LIMIT_THROTTLED(base), 1);
  expect(model.err_irq(), "other bits leave THROTTLED alone");
  model.apb_write(BC_LIMIT_THROTTLED(base), 4);
  expect(!model.err_irq() && model.apb_read(BC_LIMIT_THROTTLE_COUNT(base), slverr) == 1,
         "THROTTLED cleared by its own bit");
  model.rate_tick();
  expect(model.tokens(LimitPort::Doorbell, 2) == 1, "a tick adds RATE");
  model.rate_tick();
  model.rate_tick();
  expect(model.tokens(LimitPort::Doorbell, 2) == 2, "a tick stops at BURST");
  model.apb_write(BC_LIMIT_TOKENS(base, 2), 0);
  expect(model.tokens(LimitPort::Doorbell, 2) == 2, "LIMIT_TOKENS is read-only");

  // remote port: a closed file takes no token
  const uint32_t remote = BC_RD_LIMIT_BASE;
  model.apb_write(BC_LIMIT_MATCH(remote, 31), limit_match(0, 0));
  model.apb_write(BC_LIMIT_CFG(remote, 31), limit_cfg(true, 0, 1));
  model.remote_write(aw, beat(20, 0x0F), 3);
  expect(model.tokens(LimitPort::Remote, 31) == 1 && model.throttle_count(LimitPort::Remote) == 0,
         "refused remote doorbell takes no token");
  model.apb_write(BC_CFG_REMOTE_EN(0), BC_REMOTE_EN_BIT(5));
  expect(model.remote_write(aw, beat(20, 0x0F), 3) == Resp::Okay &&
             model.remote_write(aw, beat(21, 0x0F), 4) == Resp::SlvErr &&
             model.throttled(LimitPort::Remote) == 0x80000000u &&
             model.throttle_count(LimitPort::Doorbell) == 1,
         "shared last limiter of the remote port");
  model.apb_write(BC_LIMIT_CFG(base, 2), limit_cfg(false, 1, 2));
  model.apb_write(BC_LIMIT_CFG(remote, 31), limit_cfg(true, 0, 0));
  model.quiescence_end();
  expect(model.tokens(LimitPort::Doorbell, 2) == 2 && model.tokens(LimitPort::Remote, 31) == 0,
         "quiescence fill of enabled limiters");
  model.apb_write(BC_CFG_RATE_PRESCALE, 0xFFFF1234);
  expect(model.apb_read(BC_CFG_RATE_PRESCALE, slverr) == 0x1234, "RATE_PRESCALE field");
  model.reset();
  expect(model.apb_read(BC_LIMIT_CFG(base, 2), slverr) == 0 &&
             model.tokens(LimitPort::Remote, 31) == 0 && model.throttled(LimitPort::Remote) == 0 &&
             model.apb_read(BC_CFG_RATE_PRESCALE, slverr) == 0,
         "reset clears every limiter");
}

// The rate model alone. Doorbells are answered at a given cycle, and the
// horizon follows the earliest check of those still open.
struct RateBench {
  RateModel model;
  uint64_t cycle = 0;
  std::vector<uint64_t> open;
  std::vector<std::string> rejected;
  unsigned judged = 0;
  bool qacceptn = true;

  RateBench() {
    model.report = [this](const char*, bool ok, const std::string& message) {
      ++judged;
      if (!ok) rejected.push_back(message);
    };
    model.reset();
  }

  void step(unsigned count = 1) {
    for (unsigned i = 0; i < count; ++i) {
      model.clock(cycle, qacceptn);
      uint64_t horizon = cycle + 1;
      for (uint64_t earliest : open) horizon = std::min(horizon, earliest);
      model.horizon(LimitPort::Doorbell, horizon);
      model.horizon(LimitPort::Remote, horizon);
      ++cycle;
    }
  }

  void run_to(uint64_t target) {
    while (cycle < target) step();
  }

  // configuration writes complete in the current cycle
  void cfg(unsigned limiter, bool enable, unsigned rate, unsigned burst,
           LimitPort port = LimitPort::Doorbell) {
    model.cfg_write(port, limiter, cycle, limit_cfg(enable, rate, burst));
    step();
  }
  void match(unsigned limiter, unsigned value, unsigned mask,
             LimitPort port = LimitPort::Doorbell) {
    model.match_write(port, limiter, cycle, limit_match(value, mask));
    step();
  }
  void prescale(unsigned value) {
    model.prescale_write(cycle, value);
    step();
  }

  // a doorbell whose handshakes are both done in complete, answered in resp
  uint64_t issue(uint64_t complete) {
    open.push_back(complete + 1);
    return complete + 1;
  }
  DoorbellOutcome answer(unsigned device, uint64_t complete, uint64_t resp, bool slverr,
                         LimitPort port = LimitPort::Doorbell, bool may_refuse = false) {
    run_to(resp);
    open.erase(std::find(open.begin(), open.end(), complete + 1));
    return model.answer(port, 1, 1, device, complete, complete + 1, resp, slverr, may_refuse);
  }
  DoorbellOutcome ring(unsigned device, uint64_t complete, uint64_t resp, bool slverr) {
    issue(complete);
    return answer(device, complete, resp, slverr);
  }
  bool read_fits(unsigned limiter, uint32_t value, LimitPort port = LimitPort::Doorbell) {
    const size_t before = rejected.size();
    model.tokens_read(port, limiter, cycle, value);
    step();
    return rejected.size() == before;
  }
};

void test_rate_prescaler() {
  RateBench bench;
  bench.step(20);
  expect(bench.model.ticks() == 20, "a tick every cycle after reset");
  bench.prescale(3);
  bench.run_to(33);
  expect(bench.model.ticks() == 24, "ticks at W + 1 + PRESCALE and every PRESCALE + 1 after");

  // a write restarts the count, whatever it had reached
  bench.run_to(30 + 2);
  RateBench other;
  other.prescale(4);
  other.run_to(7);
  other.prescale(4);
  other.run_to(13);
  expect(other.model.ticks() == 3, "a write restarts the period, the first tick with PRESCALE 0");

  // a bucket of rate 2 and burst 5 fills 2 a tick from an empty start
  RateBench fill;
  fill.prescale(9);
  fill.cfg(0, true, 2, 5);
  fill.step();
  expect(fill.read_fits(0, 5), "configuration write fills to BURST");
  fill.cfg(0, true, 2, 0);
  fill.cfg(0, true, 2, 5);
  fill.run_to(12);
  expect(fill.read_fits(0, 5), "refill stops at BURST");
}

void test_rate_exact() {
  RateBench bench;
  bench.match(0, 5, 0xFFFF);
  bench.cfg(0, true, 0, 2);
  bench.step(4);
  const uint64_t start = bench.cycle;
  std::vector<bool> expected = {false, false, true, true};
  for (unsigned n = 0; n < 4; ++n) {
    const uint64_t complete = start + 3 * n;
    const DoorbellOutcome outcome = bench.ring(5, complete, complete + 3, expected[n]);
    expect(outcome.allowed && outcome.exact() && outcome.may_throttle == expected[n] &&
               outcome.limiters == 1,
           "rate 0, burst 2: doorbell " + std::to_string(n) + " exact");
  }
  expect(bench.rejected.empty(), "the four answers accepted");
  const DoorbellOutcome wrong = bench.ring(5, bench.cycle, bench.cycle + 2, false);
  expect(!wrong.allowed && bench.rejected.size() == 1, "a pass from an empty bucket flagged");
  const LimiterTally tally = bench.model.tally(LimitPort::Doorbell, 0);
  expect(tally.passes == 2 && tally.throttles == 2 && tally.ambiguous == 0,
         "tally of passes and throttles");
  expect(bench.ring(6, bench.cycle, bench.cycle + 2, false).may_unlimited,
         "a device that matches nothing is not limited");
  expect(bench.read_fits(0, 0) && !bench.read_fits(0, 1), "LIMIT_TOKENS read exact");

  // two doorbells in flight at once are checked one after the other
  RateBench pair;
  pair.match(3, 9, 0xFFFF);
  pair.cfg(3, true, 0, 1);
  pair.step(3);
  const uint64_t at = pair.cycle;
  pair.issue(at);
  pair.issue(at + 1);
  const DoorbellOutcome first = pair.answer(9, at, at + 6, false);
  const DoorbellOutcome second = pair.answer(9, at + 1, at + 7, true);
  expect(first.exact() && second.exact() && pair.rejected.empty(),
         "overlapping checks of one limiter decided in address order");
  RateBench swapped;
  swapped.match(3, 9, 0xFFFF);
  swapped.cfg(3, true, 0, 1);
  swapped.step(3);
  swapped.issue(at);
  swapped.issue(at + 1);
  swapped.answer(9, at, at + 6, true);
  swapped.answer(9, at + 1, at + 7, false);
  expect(swapped.rejected.size() == 1, "the later doorbell taking the token flagged");
}

void test_rate_either() {
  // prescale 9 from cycle 10 puts ticks at 20, 30, 40 and so on
  RateBench bench;
  bench.run_to(10);
  bench.prescale(9);
  bench.match(1, 2, 0xFFFF);
  bench.cfg(1, true, 1, 1);
  bench.run_to(14);
  expect(bench.ring(2, 14, 17, false).exact(), "the first token taken");
  const DoorbellOutcome empty = bench.ring(2, 16, 19, true);
  expect(empty.exact() && empty.may_throttle, "no tick in the window, throttled");
  const DoorbellOutcome across = bench.ring(2, 18, 23, false);
  expect(across.ambiguous() && across.allowed, "a tick in the window allows a pass");
  RateBench other;
  other.run_to(10);
  other.prescale(9);
  other.match(1, 2, 0xFFFF);
  other.cfg(1, true, 1, 1);
  other.run_to(14);
  other.ring(2, 14, 17, false);
  const DoorbellOutcome throttled = other.ring(2, 18, 23, true);
  expect(throttled.ambiguous() && throttled.allowed && other.rejected.empty(),
         "a tick in the window allows a throttle");
  expect(other.model.tally(LimitPort::Doorbell, 1).ambiguous == 1, "ambiguous doorbell counted");

  // After a throttle with the tick in its window the token may or may not
  // be left, so a read then allows both counts.
  other.run_to(26);
  expect(other.read_fits(1, 1), "token read after the window");
  const DoorbellOutcome next = other.ring(2, 27, 29, false);
  expect(next.exact() && next.allowed, "the refilled token taken");

  // the take of the last token by the doorbell before, with a tick in both windows
  RateBench race;
  race.run_to(10);
  race.prescale(9);
  race.match(0, 4, 0xFFFF);
  race.cfg(0, true, 1, 1);
  race.run_to(17);
  race.issue(17);
  race.issue(18);
  const DoorbellOutcome lead = race.answer(4, 17, 22, false);
  const DoorbellOutcome follow = race.answer(4, 18, 24, true);
  expect(lead.exact() && follow.ambiguous() && race.rejected.empty(),
         "the second doorbell may see the first take the last token");
}

void test_rate_configuration() {
  RateBench bench;
  bench.prescale(1000);
  bench.match(0, 1, 0xFFFF);
  bench.cfg(0, true, 0, 3);
  bench.run_to(20);

  // checked in W + 1: matched and decided under the old fields, its take lost in the fill
  bench.issue(20);
  bench.model.cfg_write(LimitPort::Doorbell, 0, bench.cycle, limit_cfg(true, 0, 5));
  bench.step();
  const DoorbellOutcome lost = bench.answer(1, 20, 22, false);
  expect(lost.exact() && lost.allowed, "doorbell checked in W + 1 passes on the old count");
  expect(bench.read_fits(0, 5), "its take lost in the fill");

  // a doorbell that may pair before or after a match write may be limited or not
  bench.match(1, 3, 0xFFFF);
  bench.cfg(1, true, 0, 0);
  bench.model.match_write(LimitPort::Doorbell, 1, bench.cycle, limit_match(9, 0xFFFF));
  const uint64_t written = bench.cycle;
  bench.step();
  bench.issue(written - 1);
  const DoorbellOutcome straddle = bench.answer(3, written - 1, written + 4, false);
  expect(straddle.ambiguous() && straddle.may_unlimited && straddle.limiters == 2,
         "limited or not around a match write");
  const DoorbellOutcome after = bench.ring(3, bench.cycle, bench.cycle + 2, false);
  expect(after.exact() && after.may_unlimited && after.limiters == 0,
         "the new match applies after the write");
  bench.step(2);
  const DoorbellOutcome before = bench.ring(9, bench.cycle, bench.cycle + 2, true);
  expect(before.exact() && before.limiters == 2, "burst 0 throttles its new device");
  expect(bench.rejected.empty(), "configuration answers accepted");
}

void test_rate_quiescence_and_reset() {
  RateBench bench;
  bench.prescale(5000);
  bench.match(7, 0, 0);
  bench.cfg(7, true, 0, 2);
  bench.match(8, 0, 0);
  bench.cfg(8, false, 0, 3);
  for (int n = 0; n < 2; ++n) bench.ring(0x99, bench.cycle, bench.cycle + 2, false);
  expect(bench.read_fits(7, 0) && bench.ring(0x99, bench.cycle, bench.cycle + 2, true).exact(),
         "bucket empty before the quiescence");
  bench.qacceptn = false;
  bench.step(3);
  bench.qacceptn = true;
  bench.step();
  expect(bench.read_fits(7, 2) && bench.read_fits(8, 3), "quiescence fills enabled limiters only");
  expect(!bench.read_fits(8, 2), "LIMIT_TOKENS of a disabled limiter keeps its count");
  bench.model.reset();
  bench.cycle = 0;
  bench.step(2);
  expect(bench.model.fields(LimitPort::Doorbell, 7).cfg_register() == 0 && bench.read_fits(7, 0),
         "reset clears the limiter");
  expect(bench.ring(0x99, bench.cycle, bench.cycle + 2, false).may_unlimited,
         "no limit after reset");
}

// the scoreboard judges responses, sets and registers by the rate model
void test_scoreboard_limit() {
  const uint32_t base = BC_DB_LIMIT_BASE;
  Bench bench;
  bench.reset_and_init();
  bench.enable(12, {30, 31, 32, 33});
  bench.apb_write(BC_CFG_RATE_PRESCALE, 0xFFFF);
  bench.apb_write(BC_LIMIT_MATCH(base, 4), limit_match(0x42, 0xFFFF));
  bench.apb_write(BC_LIMIT_CFG(base, 4), limit_cfg(true, 0, 1));
  bench.step(4);
  expect(!flags(bench, [&] { bench.doorbell(12, 30, 3, 0x42); }), "first doorbell passes");
  expect(!flags(bench, [&] { bench.doorbell(12, 31, 3, 0x42); }), "second doorbell throttled");
  expect(!flags(bench, [&] { bench.doorbell(12, 32, 3, 0x43); }), "other device not limited");
  expect(flags(bench, [&] {
           bench.board.aw(Port::Doorbell, bench.cycle, 1, page(12, 0), 0, 2, 1, 0x42);
           bench.board.w(Port::Doorbell, bench.cycle, 33, 0x0F, true);
           bench.step(3);
           bench.board.b(Port::Doorbell, bench.cycle, 1, 0);
           bench.design.set(12, 33);
           bench.step();
         }),
         "OKAY from an empty bucket flagged");
  bench.step(20);
  const uint64_t word = bench.design_read(12, reg::PENDING);
  expect(word == ((1ull << 30) | (1ull << 32) | (1ull << 33)),
         "scripted design set the passed doorbells only");
  expect(!flags(bench, [&] { bench.reg_read(12, reg::PENDING); }), "throttled set missing");
  expect(!flags(bench, [&] { bench.apb_read(BC_LIMIT_THROTTLE_COUNT(base), 1); }) &&
             !flags(bench, [&] { bench.apb_read(BC_LIMIT_THROTTLED(base), 1u << 4); }) &&
             !flags(bench, [&] { bench.apb_read(cfg::DB_ERR_COUNT, 0); }),
         "throttle counted in THROTTLE_COUNT and THROTTLED only");
  expect(flags(bench, [&] { bench.apb_read(BC_LIMIT_THROTTLE_COUNT(base), 2); }),
         "THROTTLE_COUNT too high flagged");
  expect(flags(bench, [&] { bench.apb_read(BC_LIMIT_THROTTLED(base), 0); }),
         "THROTTLED bit missing flagged");
  expect(flags(bench, [&] { bench.apb_read(cfg::DB_ERR_COUNT, 1); }),
         "throttle in DB_ERR_COUNT flagged");
  expect(!flags(bench, [&] { bench.apb_read(BC_LIMIT_TOKENS(base, 4), 0); }) &&
             flags(bench, [&] {
               bench.apb_read(BC_LIMIT_TOKENS(base, 4), 1);
               bench.step(4);
             }),
         "LIMIT_TOKENS judged");
  expect(!flags(bench, [&] { bench.apb_read(BC_LIMIT_CFG(base, 4), limit_cfg(true, 0, 1)); }) &&
             flags(bench, [&] { bench.apb_read(BC_LIMIT_MATCH(base, 4), 0); }),
         "limiter fields read back");
  expect(!flags(bench, [&] { bench.apb_read(BC_CFG_RATE_PRESCALE, 0xFFFF); }),
         "RATE_PRESCALE read back");

  // o_err_irq follows THROTTLED while THROTTLE_IRQ is set
  bench.apb_write(cfg::ERR_CTRL, BC_ERR_CTRL_THROTTLE_IRQ);
  bench.step(4);
  expect(flags(bench, [&] { bench.step(2); }), "o_err_irq low with a THROTTLED bit flagged");
  bench.err_irq = true;
  expect(!flags(bench, [&] { bench.step(2); }), "o_err_irq high with a THROTTLED bit");
  bench.apb_write(BC_LIMIT_THROTTLED(base), 1u << 4);
  bench.step(2);
  bench.err_irq = false;
  bench.step(8);
  expect(flags(bench, [&] {
           bench.err_irq = true;
           bench.step(2);
           bench.err_irq = false;
         }),
         "o_err_irq high after the clear flagged");
  expect(!flags(bench, [&] { bench.apb_read(BC_LIMIT_THROTTLED(base), 0); }),
         "THROTTLED cleared");

  // the remote port refuses a closed file without a token and throttles an open one
  bench.apb_write(cfg::ERR_CTRL, 0);
  const uint32_t remote = BC_RD_LIMIT_BASE;
  bench.apb_write(BC_LIMIT_MATCH(remote, 31), limit_match(0, 0));
  bench.apb_write(BC_LIMIT_CFG(remote, 31), limit_cfg(true, 0, 1));
  expect(!flags(bench, [&] { bench.remote(12, 40, 3, 0x7); }), "closed file refused");
  bench.apb_write(BC_CFG_REMOTE_EN(0), BC_REMOTE_EN_BIT(12));
  bench.step(12);
  expect(!flags(bench, [&] {
           bench.remote(12, 33, 3, 0x7);
           bench.remote(12, 31, 3, 0x8);
           bench.step(20);
         }),
         "shared remote bucket throttles the second device");
  expect(!flags(bench, [&] {
           bench.apb_read(BC_LIMIT_THROTTLE_COUNT(remote), 1);
           bench.apb_read(cfg::REMOTE_ERR_COUNT, 1);
           bench.apb_read(cfg::STATUS, 1);
         }),
         "remote counters");
  expect(!flags(bench, [&] { bench.reg_read(12, reg::PENDING); }), "remote set of the pass only");
  bench.step(80);
  expect(bench.board.mismatches() == 11, "no mismatch beyond the eleven provoked ones");

  // the refusal answered as the REMOTE_EN write began may also have been checked open
  const auto& remote_outcomes = bench.board.rate().outcomes(LimitPort::Remote);
  expect(bench.board.rate().outcomes(LimitPort::Doorbell).size() == 4 &&
             remote_outcomes.size() == 3 && remote_outcomes[0].may_refuse &&
             remote_outcomes[2].throttled && remote_outcomes[2].exact(),
         "outcomes of the doorbells that would set");
}

}  // namespace

int main() {
  test_geometry();
  test_doorbell_decode();
  test_remote_decode();
  test_register_decode();
  test_claims();
  test_memory_errors();
  test_moderation();
  test_swap();
  test_scoreboard_sequential();
  test_scoreboard_power();
  test_scoreboard_races();
  test_scoreboard_write_race();
  test_scoreboard_burst_race();
  test_scoreboard_early_beats();
  test_scoreboard_write_order();
  test_scoreboard_storm();
  test_scoreboard_lines();
  test_scoreboard_memory_errors();
  test_scoreboard_moderation();
  test_scoreboard_wired_choice();
  test_scoreboard_swap();
  test_scoreboard_remote();
  test_limit_decode();
  test_limit_sequential();
  test_rate_prescaler();
  test_rate_exact();
  test_rate_either();
  test_rate_configuration();
  test_rate_quiescence_and_reset();
  test_scoreboard_limit();
  printf("model self-test: %u checks passed, %u failed\n", passes, failures);
  return failures == 0 ? 0 : 1;
}
