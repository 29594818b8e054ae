#include <bit>
#include <cstdio>
#include <functional>
#include <random>
#include <set>
#include <string>

#include "alp_refmodel.h"

namespace {

using namespace alp;

int g_checks = 0;
int g_failures = 0;

void check(bool condition, const std::string &what) {
  g_checks++;
  if (!condition) {
    g_failures++;
    std::printf("FAIL: %s\n", what.c_str());
  }
}

std::string hex(uint64_t v) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(v));
  return text;
}

// ecc

void test_ecc() {
  std::set<uint8_t> seen;
  for (unsigned i = 0; i < 64; i++) {
    uint8_t col = secded_column(i);
    seen.insert(col);
    int weight = std::popcount(unsigned{col});
    check(weight == (i < 56 ? 3 : 5), "column weight of bit " + std::to_string(i));
    if (i > 0 && i != 56) {
      check(col > secded_column(i - 1), "columns ascend at bit " + std::to_string(i));
    }
  }
  check(seen.size() == 64, "columns are distinct");
  check(secded_column(0) == 0x07 && secded_column(1) == 0x0B && secded_column(55) == 0xE0,
        "weight-3 columns");
  check(secded_column(56) == 0x1F && secded_column(63) == 0x57, "weight-5 columns");
  check(secded_check(0) == 0 && secded_check(1) == 0x07 && secded_check(3) == 0x0C,
        "check bits of small words");
  check(secded_encode(0, true).check == 0xFF, "poison of zero is 0xFF");

  std::mt19937_64 rng(11);
  unsigned complementary = 0;
  for (int n = 0; n < 200; n++) {
    uint64_t data = rng();
    CodeWord cw = secded_encode(data);
    EccResult clean = secded_decode(cw);
    check(clean.status == EccStatus::kClean && clean.data == data, "clean word decodes");
    CodeWord poisoned = secded_encode(data, true);
    check(secded_decode(poisoned).status == EccStatus::kPoison, "poison decodes as poison");
    for (unsigned bit = 0; bit < 72; bit++) {
      EccResult r = secded_decode(flip_bit(cw, bit));
      if (r.status != EccStatus::kCorrected || r.data != data || r.bit != static_cast<int>(bit)) {
        check(false, "single error in bit " + std::to_string(bit) + " of " + hex(data));
      }
    }
    if (n < 8) {
      for (unsigned a = 0; a < 72; a++) {
        for (unsigned b = a + 1; b < 72; b++) {
          EccResult r = secded_decode(flip_bit(flip_bit(cw, a), b));
          if (r.status == EccStatus::kPoison) {
            complementary++;
          } else if (r.status != EccStatus::kUncorrectable) {
            check(false, "double error in bits " + std::to_string(a) + "," + std::to_string(b));
          }
        }
      }
    }
  }
  // pairs of complementary columns alias the poison pattern, 8 pairs per word
  check(complementary == 8 * 8, "double errors that read as poison: " + std::to_string(complementary));
}

// placement

void test_placement() {
  Config cfg = Config::full();
  check(line_hash(0) == 0 && line_hash(0x7FFF) == 7 && line_hash(0x1249) == 1 &&
            line_hash(0x0009) == 0 && line_hash(0x0041) == 0 && line_hash(0x5) == 5,
        "line hash");
  std::array<unsigned, 8> counts{};
  for (uint32_t line = 0; line < (1u << 15); line++) {
    counts[line_hash(line)]++;
  }
  for (unsigned s = 0; s < 8; s++) {
    check(counts[s] == 4096, "hash balance of slice " + std::to_string(s));
  }
  // line 0x5 hashes to 5
  check(home_slice(0b00000, 5, 3) == 3, "private tag uses own quad");
  check(home_slice(0b00001, 5, 3) == 5, "tag all");
  check(home_slice(0b00010, 5, 3) == 1 && home_slice(0b00011, 5, 3) == 5, "tag four");
  check(home_slice(0b00100, 5, 3) == 1 && home_slice(0b00111, 5, 3) == 7, "tag pair");
  check(home_slice(0b01010, 5, 3) == 2, "named slice");

  check(place(cfg, 0, 0x1'8000'0000ull, 3).fault, "bits 63:32 fault");
  check(place(cfg, 0, 0x8000'0000u | (0x10u << 21), 3).fault, "reserved tag faults");
  check(!place(cfg, 0, 0x801F'FFF8u, 3).fault, "top of local memory");
  check(place(cfg, 0, 0x7000'0000u, 3).fault, "unmapped address faults");
  check(place(cfg, 0, 0x4010'1000u, 2).fault, "past the control block faults");
  check(place(cfg, 0, 0x4008'8000u, 3).fault, "past the slice registers faults");
  check(place(cfg, 0, 0x4004'8000u, 3).fault, "past the own scratchpad faults");
  check(place(cfg, 0, 0x8000'0001u, 1).misaligned, "misaligned half");

  Placement p = place(cfg, 13, 0x8000'0000u | (0b01110u << 21) | 0x1234, 2);
  check(!p.fault && p.space == Space::kMem && p.slice == 6 && p.offset == 0x1234, "named slice 6");
  p = place(cfg, 13, 0x8000'0040u, 3);
  check(!p.fault && p.private_copy && p.slice == 3, "private copy at own quad");
  p = place(cfg, 13, 0x4004'7008u, 3);
  check(p.space == Space::kScratch && p.slice == 3 && p.offset == 0x7008, "own scratchpad");
  p = place(cfg, 13, 0x4002'9010u, 3);
  check(p.space == Space::kScratch && p.slice == 5 && p.offset == 0x1010, "scratchpad of slice 5");
  p = place(cfg, 13, 0x4008'2010u, 3);
  check(p.space == Space::kSliceReg && p.slice == 2 && p.offset == 0x10, "slice 2 registers");
  p = place(cfg, 13, 0x4010'0054u, 2);
  check(p.space == Space::kCtrl && p.target == Target::kCtrl, "control block");

  cfg.cluster_id = 5;
  p = place(cfg, 0, 0xC000'0000u | (5u << 26) | 0x80, 3);
  check(!p.fault && p.space == Space::kMem && p.private_copy, "own cluster id is local");
  p = place(cfg, 0, 0xC000'0000u | (6u << 26) | 0x80, 3);
  check(p.fault, "private tag of another cluster faults");
  p = place(cfg, 0, 0xC000'0000u | (6u << 26) | (1u << 21) | 0x80, 3);
  check(!p.fault && p.space == Space::kRemote && p.cluster == 6 && p.target == Target::kMesh,
        "remote cluster");
  p = place(cfg, 0, 0xC000'0000u | (6u << 26) | (0x11u << 21), 3);
  check(p.fault, "reserved tag of another cluster faults");

  // substitution
  cfg = Config::full();
  cfg.quad_defect = 0x88;
  check(cfg.subst(3) == 4 && cfg.subst(7) == 0 && cfg.subst(2) == 2, "substitution wraps");
  check(cfg.subst_reg() == (0u | 1u << 3 | 2u << 6 | 4u << 9 | 4u << 12 | 5u << 15 | 6u << 18 |
                            0u << 21),
        "SLICE_SUBST register");
  check(place(cfg, 0, 0x4001'8000u, 3).fault, "scratchpad of a disabled slice faults");
  check(place(cfg, 0, 0x4008'7000u, 3).fault, "registers of a disabled slice fault");
  Config reduced = Config::reduced();
  check(reduced.subst(2) == 0 && reduced.subst(7) == 0 && reduced.subst(1) == 1,
        "reduced substitution");
  check(reduced.mem_size() == 32 * 1024 && reduced.quad_defect_reg() == 0xFC &&
            reduced.bank_defect_reg() == 0xFC,
        "reduced build registers");
  check(place(reduced, 0, 0x8000'8000u | (1u << 21), 3).fault, "reduced MEM_SIZE");

  // every requester finds one enabled home slice
  std::mt19937 rng(5);
  for (int n = 0; n < 2000; n++) {
    Config c = Config::full();
    c.quad_defect = static_cast<uint8_t>(rng() & 0xFE);
    unsigned tag = 1 + rng() % 15;
    uint32_t offset = rng() % c.mem_size() & ~7u;
    uint64_t addr = kLocalBase | (tag << 21) | offset;
    int home = -1;
    for (unsigned t = 0; t < 32; t++) {
      Placement q = place(c, t, addr, 3);
      if (q.fault || !c.slice_enabled(q.slice) || (home >= 0 && q.slice != unsigned(home))) {
        check(false, "single home for " + hex(addr) + " defect " + hex(c.quad_defect));
        break;
      }
      home = static_cast<int>(q.slice);
    }
  }
}

// bank remap

void test_remap() {
  Config cfg = Config::full();
  BankRow loc = bank_remap(cfg, (0x1234u << 6) | 0x20);
  check(loc.bank == 4 && loc.row == ((0x1234u >> 3) << 1 | 1), "all banks interleave by line[2:0]");

  cfg.bank_defect = 0x10;
  check(cfg.mem_size() == 7u * 256 * 1024, "seven banks of MEM_SIZE");
  uint32_t lines4 = 4 * 4096;
  check(bank_remap(cfg, 0).bank == 0 && bank_remap(cfg, 3 * 64).bank == 3 &&
            bank_remap(cfg, 4 * 64).bank == 0 && bank_remap(cfg, 4 * 64).row == 2,
        "first range of four");
  check(bank_remap(cfg, lines4 * 64).bank == 5 && bank_remap(cfg, (lines4 + 1) * 64).bank == 6 &&
            bank_remap(cfg, (lines4 + 2) * 64).row == 2,
        "second range of two");
  check(bank_remap(cfg, (lines4 + 2 * 4096) * 64).bank == 7 &&
            bank_remap(cfg, (lines4 + 2 * 4096 + 1) * 64 + 32).row == 3,
        "third range of one");

  std::mt19937 rng(9);
  for (int n = 0; n < 6; n++) {
    Config c = Config::full();
    c.bank_defect = static_cast<uint8_t>(n == 0 ? 0 : rng() & 0x7F);
    std::vector<std::vector<bool>> used(8, std::vector<bool>(c.bank_rows, false));
    bool ok = true;
    for (uint32_t offset = 0; offset < c.mem_size(); offset += 32) {
      BankRow r = bank_remap(c, offset);
      if (!c.bank_good(r.bank) || r.row >= c.bank_rows || used[r.bank][r.row]) {
        ok = false;
        break;
      }
      used[r.bank][r.row] = true;
      if ((offset & 32) == 0 && r.row % 2 != 0) {
        ok = false;
      }
    }
    check(ok, "remap is one to one over good banks, defect " + hex(c.bank_defect));
  }
}

// memory system

Request make(Op op, unsigned size, uint32_t addr, uint64_t wdata = 0, unsigned thread = 0) {
  Request r;
  r.op = op;
  r.size = static_cast<uint8_t>(size);
  r.space = Space::kMem;
  r.addr = addr;
  r.wdata = wdata;
  r.src.id = static_cast<uint8_t>(thread);
  return r;
}

Request amo(Amo kind, unsigned size, uint32_t addr, uint64_t wdata, unsigned thread = 0) {
  Request r = make(Op::kAmo, size, addr, wdata, thread);
  r.amo = kind;
  return r;
}

Response data_rsp(const Request &req, uint64_t data, bool poison = false) {
  Response rsp;
  rsp.dst = req.src;
  rsp.slot = req.slot;
  rsp.gen = req.gen;
  rsp.epoch = req.epoch;
  rsp.data = data;
  rsp.poison = poison;
  return rsp;
}

Response ack_rsp(const Request &req, bool err = false) {
  Response rsp = data_rsp(req, 0);
  rsp.ack = true;
  rsp.err = err;
  return rsp;
}

// the answer must match and the stated wrong answer must not
void expect_data(MemModel &m, unsigned slice, const Request &req, uint64_t data,
                 const std::string &what) {
  Expect e = m.apply(slice, req);
  std::string why;
  bool good = e.matches(data_rsp(req, data), req, &why);
  bool bad = e.matches(data_rsp(req, data ^ 0x100), req, nullptr);
  check(good && !bad && e.outcomes.size() == 1, what + " (" + e.describe() + ")");
}

void expect_only(const Expect &e, const Request &req, uint64_t data, const std::string &what) {
  std::string why;
  check(e.matches(data_rsp(req, data), req, &why) && !e.matches(data_rsp(req, ~data), req, nullptr),
        what + " (" + why + ")");
}

void expect_ack(MemModel &m, unsigned slice, const Request &req, bool err, const std::string &what) {
  Expect e = m.apply(slice, req);
  check(e.matches(ack_rsp(req, err), req, nullptr) && !e.matches(ack_rsp(req, !err), req, nullptr),
        what);
}

// apply and answer at once
Expect done(MemModel &m, unsigned slice, const Request &req) {
  Expect e = m.apply(slice, req);
  m.answered(slice, req);
  return e;
}

// FLUSH writes the bank back at its acknowledgment, for lines without open requests
void test_flush_register() {
  MemModel m(Config::full());
  Request flush = make(Op::kStore, 3, 0x4008'0000u | kRegFlush);
  flush.space = Space::kSliceReg;
  const uint32_t a = 0x1000;
  const uint32_t b = 0x1040;
  const uint32_t c = 0x1080;
  done(m, 0, make(Op::kStore, 3, a, 0x7777));
  done(m, 0, make(Op::kStore, 3, b, 0x8888));
  Request open_store = make(Op::kStore, 3, c, 0x5555);
  m.apply(0, open_store);
  done(m, 0, flush);
  done(m, 0, make(Op::kStore, 3, b, 0x9999));
  m.answered(0, open_store);

  // the walker may not have reached line a yet
  done(m, 0, make(Op::kCboInval, 3, a));
  Request load = make(Op::kLoad, 3, a);
  Expect e = done(m, 0, load);
  check(e.matches(data_rsp(load, 0x7777), load, nullptr) &&
            e.matches(data_rsp(load, 0), load, nullptr),
        "inval before the walker reached the line may discard");
  m.walker_done(0, false);

  done(m, 0, make(Op::kCboInval, 3, b));
  load = make(Op::kLoad, 3, b);
  e = done(m, 0, load);
  check(e.matches(data_rsp(load, 0x9999), load, nullptr) &&
            e.matches(data_rsp(load, 0x8888), load, nullptr),
        "line written during the walk stays open");
  done(m, 0, make(Op::kCboInval, 3, c));
  load = make(Op::kLoad, 3, c);
  e = done(m, 0, load);
  check(e.matches(data_rsp(load, 0x5555), load, nullptr) &&
            e.matches(data_rsp(load, 0), load, nullptr),
        "store still open at the FLUSH may stay dirty");

  done(m, 0, make(Op::kStore, 3, c, 0xBBBB));
  done(m, 0, flush);
  m.walker_done(0, false);
  done(m, 0, make(Op::kCboInval, 3, c));
  expect_data(m, 0, make(Op::kLoad, 3, c), 0xBBBB, "line untouched during the walk is exact");
  check(m.bank_word(c).single(), "bank exact after the walk");
}

void test_loads_stores() {
  MemModel m(Config::full());
  const uint32_t a = 0x1000;
  expect_data(m, 0, make(Op::kLoad, 3, a), 0, "swept memory reads zero");
  expect_ack(m, 0, make(Op::kStore, 3, a, 0x8877'6655'4433'2211ull), false, "store ack");
  expect_data(m, 0, make(Op::kLoad, 0, a + 7), 0x88, "byte 7");
  expect_data(m, 0, make(Op::kLoad, 1, a + 2), 0x4433, "half 1");
  expect_data(m, 0, make(Op::kLoad, 2, a + 4), 0x8877'6655, "word 1 zero-extended");
  m.apply(0, make(Op::kStore, 0, a + 1, 0xAB));
  m.apply(0, make(Op::kStore, 1, a + 6, 0xCDEF));
  m.apply(0, make(Op::kStore, 2, a + 8, 0xFFFF'FFFFull));
  expect_data(m, 0, make(Op::kLoad, 3, a), 0xCDEF'6655'4433'AB11ull, "merged sub-word stores");
  expect_data(m, 0, make(Op::kLoad, 3, a + 8), 0xFFFF'FFFFull, "word store leaves upper half");
  // the slice ignores placement bits above the offset
  expect_data(m, 0, make(Op::kLoad, 3, 0x8000'0000u | (0b01000u << 21) | a), 0xCDEF'6655'4433'AB11ull,
              "tag bits ignored by the slice");

  // cbo.clean and flush keep values; inval of a dirty line may discard
  expect_ack(m, 0, make(Op::kCboClean, 3, a), false, "cbo.clean ack");
  expect_data(m, 0, make(Op::kLoad, 3, a), 0xCDEF'6655'4433'AB11ull, "value after clean");
  m.apply(0, make(Op::kStore, 3, a, 0x5555));
  Expect inval = m.apply(0, make(Op::kCboInval, 3, a));
  check(inval.ack && inval.checked, "cbo.inval ack");
  Request load = make(Op::kLoad, 3, a);
  Expect e = m.apply(0, load);
  check(e.matches(data_rsp(load, 0x5555), load, nullptr) &&
            e.matches(data_rsp(load, 0xCDEF'6655'4433'AB11ull), load, nullptr) &&
            !e.matches(data_rsp(load, 0), load, nullptr),
        "inval of a dirty line: new or cleaned value");
  m.apply(0, make(Op::kStore, 3, a, 0x6666));
  m.apply(0, make(Op::kCboFlush, 3, a));
  m.apply(0, make(Op::kCboInval, 3, a));
  expect_data(m, 0, make(Op::kLoad, 3, a), 0x6666, "inval after flush is exact");
  check(m.bank_word(a).single() && m.bank_word(a).values()[0].data == 0x6666, "bank after flush");

  test_flush_register();
}

// a dirty line stays in its slice until the eviction of its cbo, so it is absent only once
// the cbo has been answered
void test_missed() {
  MemModel m(Config::full());
  const uint32_t a = 0x1000;
  check(done(m, 0, make(Op::kLoad, 3, a)).missed, "first load finds the line absent");
  check(!done(m, 0, make(Op::kLoad, 3, a)).missed, "held line");
  done(m, 0, make(Op::kStore, 3, a, 0x1234));

  Request flush = make(Op::kCboFlush, 3, a);
  m.apply(0, flush);
  check(!m.apply(0, make(Op::kLoad, 3, a)).missed, "load beside an open flush may hit");
  m.answered(0, flush);
  check(!done(m, 0, make(Op::kLoad, 3, a)).missed, "line read before the flush was answered");

  Request inval = make(Op::kCboInval, 3, a);
  m.apply(0, inval);
  m.apply(0, flush);
  m.answered(0, inval);
  check(!m.apply(0, make(Op::kLoad, 3, a)).missed, "second cbo still open");
  m.answered(0, flush);

  done(m, 0, make(Op::kCboInval, 3, a));
  check(done(m, 0, make(Op::kLoad, 3, a)).missed, "absent after the inval was answered");
}

void test_amo() {
  struct Case {
    Amo kind;
    unsigned size;
    uint64_t old_value;
    uint64_t operand;
    uint64_t result;
  };
  const Case cases[] = {
      {Amo::kSwap, 3, 0x1111, 0x2222, 0x2222},
      {Amo::kAdd, 3, 0xFFFF'FFFF'FFFF'FFFFull, 2, 1},
      {Amo::kAdd, 2, 0xFFFF'FFFF, 2, 1},
      {Amo::kXor, 3, 0xF0F0, 0xFF00, 0x0FF0},
      {Amo::kAnd, 2, 0xF0F0, 0xFF00, 0xF000},
      {Amo::kOr, 2, 0xF0F0'0000, 0x0F0F, 0xF0F0'0F0F},
      {Amo::kMin, 3, 0xFFFF'FFFF'FFFF'FFFEull, 1, 0xFFFF'FFFF'FFFF'FFFEull},
      {Amo::kMin, 2, 0x8000'0000, 0x7FFF'FFFF, 0x8000'0000},
      {Amo::kMax, 2, 0x8000'0000, 0x7FFF'FFFF, 0x7FFF'FFFF},
      {Amo::kMax, 3, 5, 0x8000'0000'0000'0000ull, 5},
      {Amo::kMinu, 2, 0x8000'0000, 0x7FFF'FFFF, 0x7FFF'FFFF},
      {Amo::kMaxu, 3, 0x8000'0000'0000'0000ull, 7, 0x8000'0000'0000'0000ull},
      {Amo::kMinu, 3, 3, 9, 3},
  };
  for (const Case &c : cases) {
    MemModel m(Config::full());
    const uint32_t a = 0x2000 + (c.size == 2 ? 4 : 0);
    m.apply(1, make(Op::kStore, 3, 0x2000, 0xAAAA'AAAA'AAAA'AAAAull));
    m.apply(1, make(Op::kStore, c.size, a, c.old_value));
    std::string name = std::string(amo_name(c.kind)) + (c.size == 2 ? ".w" : ".d");
    expect_data(m, 1, amo(c.kind, c.size, a, c.operand), c.old_value, name + " old value");
    expect_data(m, 1, make(Op::kLoad, c.size, a), c.result, name + " result");
    if (c.size == 2) {
      expect_data(m, 1, make(Op::kLoad, 2, 0x2000), 0xAAAA'AAAA, name + " other half kept");
    }
  }
}

void test_lrsc() {
  MemModel m(Config::full());
  const uint32_t a = 0x3000;
  const uint32_t b = 0x3008;
  expect_data(m, 2, make(Op::kLr, 3, a, 0, 4), 0, "lr");
  expect_data(m, 2, make(Op::kSc, 3, a, 7, 4), 0, "sc succeeds");
  expect_data(m, 2, make(Op::kLoad, 3, a), 7, "sc wrote");
  expect_data(m, 2, make(Op::kSc, 3, a, 8, 4), 1, "second sc fails");
  expect_data(m, 2, make(Op::kLoad, 3, a), 7, "failed sc wrote nothing");

  // a store to another word of the line clears the reservation
  m.apply(2, make(Op::kLr, 3, a, 0, 4));
  m.apply(2, make(Op::kStore, 0, b, 1, 9));
  expect_data(m, 2, make(Op::kSc, 3, a, 8, 4), 1, "store from another source breaks lr/sc");
  m.apply(2, make(Op::kLr, 2, a, 0, 4));
  m.apply(2, amo(Amo::kAdd, 3, b, 1, 9));
  expect_data(m, 2, make(Op::kSc, 2, a, 8, 4), 1, "amo breaks lr/sc");
  m.apply(2, make(Op::kLr, 3, a, 0, 4));
  m.apply(2, make(Op::kStore, 3, a + 64, 1, 9));
  expect_data(m, 2, make(Op::kSc, 3, a, 9, 4), 0, "store to another line keeps it");

  // two threads race, the first sc wins and clears the other
  m.apply(2, make(Op::kLr, 3, a, 0, 4));
  m.apply(2, make(Op::kLr, 3, a, 0, 5));
  expect_data(m, 2, make(Op::kSc, 3, a, 10, 5), 0, "first sc of a race succeeds");
  expect_data(m, 2, make(Op::kSc, 3, a, 11, 4), 1, "second sc of a race fails");
  // a reservation belongs to its slice
  MemModel other(Config::full());
  other.apply(2, make(Op::kLr, 3, a, 0, 4));
  expect_data(other, 3, make(Op::kSc, 3, a, 12, 4), 1, "reservation of another slice");
  // sc.w writes four bytes
  m.apply(2, make(Op::kLr, 2, a + 4, 0, 6));
  expect_data(m, 2, make(Op::kSc, 2, a + 4, 0x1234'5678, 6), 0, "sc.w succeeds");
  expect_data(m, 2, make(Op::kLoad, 3, a), 0x1234'5678'0000'000Aull, "sc.w merged");
  // mesh reservations outside a known lifetime are open
  Request lr = make(Op::kLr, 3, a, 0, 3);
  lr.src.mesh = true;
  m.apply(2, lr);
  Request sc = make(Op::kSc, 3, a, 99, 3);
  sc.src.mesh = true;
  Expect e = m.apply(2, sc);
  check(e.matches(data_rsp(sc, 0), sc, nullptr) && e.matches(data_rsp(sc, 1), sc, nullptr),
        "mesh sc with unknown lifetime is open");
  Request load = make(Op::kLoad, 3, a);
  e = m.apply(2, load);
  check(e.matches(data_rsp(load, 99), load, nullptr) &&
            e.matches(data_rsp(load, 0x1234'5678'0000'000Aull), load, nullptr),
        "memory after an open sc");

  MemOptions options;
  options.mesh_resv_lifetime = 1000;
  MemModel timed(Config::full(), options);
  for (unsigned id = 0; id < 5; id++) {
    Request r = make(Op::kLr, 3, 0x4000 + 64 * id, 0, id);
    r.src.mesh = true;
    r.cycle = 10 + id;
    timed.apply(0, r);
    timed.answered(0, r);
  }
  MemModel racing(Config::full(), options);
  for (unsigned id = 0; id < 5; id++) {
    Request r = make(Op::kLr, 3, 0x4000 + 64 * id, 0, id);
    r.src.mesh = true;
    r.cycle = 10 + id;
    racing.apply(0, r);
  }
  // the first LR is still open, so the fifth may have taken its entry first
  Request first_sc = make(Op::kSc, 3, 0x4000, 1, 0);
  first_sc.src.mesh = true;
  first_sc.cycle = 100;
  Expect first = racing.apply(0, first_sc);
  check(first.matches(data_rsp(first_sc, 0), first_sc, nullptr) &&
            first.matches(data_rsp(first_sc, 1), first_sc, nullptr),
        "open mesh lr overtaken by a later one");
  Request race_sc = make(Op::kSc, 3, 0x4000 + 64 * 4, 1, 4);
  race_sc.src.mesh = true;
  race_sc.cycle = 100;
  Expect race = racing.apply(0, race_sc);
  check(race.matches(data_rsp(race_sc, 0), race_sc, nullptr) &&
            race.matches(data_rsp(race_sc, 1), race_sc, nullptr),
        "fifth mesh lr racing four open ones");
  for (unsigned id = 0; id < 5; id++) {
    Request r = make(Op::kSc, 3, 0x4000 + 64 * id, 1, id);
    r.src.mesh = true;
    r.cycle = 100;
    Expect e = timed.apply(0, r);
    if (id < 4) {
      expect_only(e, r, 0, "mesh entry " + std::to_string(id));
    } else {
      check(e.matches(data_rsp(r, 0), r, nullptr) && e.matches(data_rsp(r, 1), r, nullptr),
            "fifth mesh lr may find an entry cleared meanwhile");
    }
  }
  // entries ended by their sc may stay taken until they expire
  Request crowd = make(Op::kLr, 3, 0x4800, 0, 6);
  crowd.src.mesh = true;
  crowd.cycle = 110;
  Expect open_lr = timed.apply(0, crowd);
  Request crowd_sc = make(Op::kSc, 3, 0x4800, 1, 6);
  crowd_sc.src.mesh = true;
  crowd_sc.cycle = 120;
  Expect open_sc = timed.apply(0, crowd_sc);
  check(open_sc.matches(data_rsp(crowd_sc, 0), crowd_sc, nullptr) &&
            open_sc.matches(data_rsp(crowd_sc, 1), crowd_sc, nullptr),
        "mesh lr while ended entries may still be taken");
  Request late_lr = make(Op::kLr, 3, 0x5000, 0, 7);
  late_lr.src.mesh = true;
  late_lr.cycle = 200;
  timed.apply(0, late_lr);
  Request late_sc = make(Op::kSc, 3, 0x5000, 1, 7);
  late_sc.src.mesh = true;
  late_sc.cycle = 200 + 1100;
  expect_only(timed.apply(0, late_sc), late_sc, 1, "expired mesh reservation fails");
}

void test_poison() {
  MemModel m(Config::full());
  const uint32_t a = 0x5000;
  m.window_write(a, 0x1122'3344'5566'7788ull);
  m.inject_bank_poison(a);
  Request load = make(Op::kLoad, 3, a);
  Expect e = m.apply(0, load);
  check(e.matches(data_rsp(load, 0, true), load, nullptr) &&
            e.matches(data_rsp(load, 0x1122'3344'5566'7788ull), load, nullptr),
        "uncorrectable bank word: poison, or the copy still cached");
  m.apply(0, make(Op::kStore, 3, a, 0x99));
  expect_data(m, 0, make(Op::kLoad, 3, a), 0x99, "full store overwrites poison");

  Request store = make(Op::kStore, 3, a, 0, 0);
  store.wpoison = true;
  m.apply(0, store);
  e = m.apply(0, load);
  check(e.matches(data_rsp(load, 0x1234, true), load, nullptr) &&
            !e.matches(data_rsp(load, 0), load, nullptr),
        "sd of a poisoned register writes poison");
  m.apply(0, make(Op::kStore, 1, a + 2, 0xFFFF));
  e = m.apply(0, load);
  check(e.matches(data_rsp(load, 0, true), load, nullptr) &&
            !e.matches(data_rsp(load, 0xFFFF'0000), load, nullptr),
        "partial store keeps poison");
  Request add = amo(Amo::kAdd, 3, a, 1);
  e = m.apply(0, add);
  check(e.matches(data_rsp(add, 0, true), add, nullptr) && !e.matches(data_rsp(add, 0), add, nullptr),
        "amo on poison answers poison");
  e = m.apply(0, load);
  check(e.matches(data_rsp(load, 0, true), load, nullptr), "amo wrote nothing");
  m.apply(0, make(Op::kStore, 3, a, 5));
  expect_data(m, 0, make(Op::kLoad, 1, a), 5, "store after poison");
}

// both tag copies of a dirty way fail: the next access to the set is refused, the data is lost
void test_tag_lost() {
  MemModel m(Config::full());
  const uint32_t a = 0x6040;
  const uint32_t other = a + 0x1000;
  m.window_write(a, 0x0102'0304'0506'0708ull);
  m.window_write(other, 0x77);
  done(m, 5, make(Op::kStore, 3, a, 0xE2E2));
  m.tag_lost(5, a);
  Request first = make(Op::kLoad, 3, other);
  Expect e = m.apply(5, first);
  check(e.matches(data_rsp(first, 0, true), first, nullptr) && !e.matches(data_rsp(first, 0x77), first, nullptr),
        "the access that finds the lost line gets poison, even to another line of the set");
  expect_data(m, 5, make(Op::kLoad, 3, other), 0x77, "the next access is served");
  Request again = make(Op::kLoad, 3, a);
  e = m.apply(5, again);
  check(e.matches(data_rsp(again, 0x0102'0304'0506'0708ull), again, nullptr), "the line reads the bank's data");
  m.tag_lost(2, a + 0x40);
  Request store = make(Op::kStore, 3, a + 0x40, 1);
  check(m.apply(2, store).matches(ack_rsp(store, true), store, nullptr), "a store that finds it is refused");
  expect_data(m, 2, make(Op::kLoad, 3, a + 0x40), 0, "and not performed");
}

// a word written past the model is unknown, and a window write of half of it fixes that half
void test_forget() {
  MemModel m(Config::full());
  const uint32_t a = 0x7000;
  m.window_write(a, 0x1111'2222'3333'4444ull);
  m.forget(a);
  check(m.window_read(a).all_wild(), "forgotten word allows any value");
  m.window_write(a, 0x5555'6666ull, 0x0F);
  ValueSet low = m.window_read(a);
  check(low.wild() == 0xF0, "window write fixes its own half only");
  check(low.contains(Value{0xDEAD'BEEF'5555'6666ull, false}) && !low.contains(Value{0x1111'2222'5555'6667ull, false}),
        "unwritten half open, written half exact");
  check(!low.contains(Value{0, true}), "a clean window write leaves no poison");

  Request half = make(Op::kLoad, 2, a);
  Expect e = m.apply(0, half);
  check(e.matches(data_rsp(half, 0x5555'6666), half, nullptr) && !e.matches(data_rsp(half, 0x5555'6667), half, nullptr),
        "load of the known half is checked");
  Request whole = make(Op::kLoad, 3, a);
  e = m.apply(0, whole);
  check(e.matches(data_rsp(whole, 0x1234'5678'5555'6666ull), whole, nullptr) &&
            e.matches(data_rsp(whole, 0), whole, nullptr),
        "load that touches an unknown byte is open");

  m.apply(0, make(Op::kStore, 0, a, 0x77));
  e = m.apply(0, half);
  check(e.matches(data_rsp(half, 0x1234), half, nullptr), "a sub-word store gives the partly known word up");
  m.apply(0, make(Op::kStore, 3, a, 0x0A0B'0C0D'0E0F'1011ull));
  expect_data(m, 0, make(Op::kLoad, 3, a), 0x0A0B'0C0D'0E0F'1011ull, "a full store makes the word exact");

  const uint32_t b = 0x7040;
  m.forget(b);
  m.window_write(b, 0x0102'0304'0000'0000ull, 0xF0);
  m.window_write(b, 0x0000'0000'0506'0708ull, 0x0F);
  ValueSet both = m.window_read(b);
  check(both.single() && both.values()[0].data == 0x0102'0304'0506'0708ull, "both halves written: exact");
}

Request amo_on(Request r, Amo kind) {
  r.amo = kind;
  return r;
}

void test_scratch() {
  MemModel m(Config::full());
  auto sp = [](Op op, unsigned size, unsigned way, unsigned byte, uint64_t wdata = 0) {
    Request r = make(op, size, 0x4000'0000u | (way << 12) | byte, wdata);
    r.space = Space::kScratch;
    return r;
  };
  auto reg = [](Op op, uint32_t offset, uint64_t wdata = 0) {
    Request r = make(op, 3, 0x4008'0000u | offset, wdata);
    r.space = Space::kSliceReg;
    return r;
  };
  Request stale = sp(Op::kLoad, 3, 7, 0);
  Expect e = m.apply(0, stale);
  check(e.matches(data_rsp(stale, 0, true), stale, nullptr) &&
            !e.matches(data_rsp(stale, 0), stale, nullptr),
        "scratchpad load with k = 0 is poisoned");
  expect_ack(m, 0, sp(Op::kStore, 3, 7, 0, 1), true, "scratchpad store with k = 0 is refused");

  expect_ack(m, 0, reg(Op::kStore, kRegPartition, 2), false, "partition 2");
  Request status = reg(Op::kLoad, kRegStatus);
  e = m.apply(0, status);
  check(e.matches(data_rsp(status, 0x21), status, nullptr) &&
            e.matches(data_rsp(status, 0x00), status, nullptr) &&
            !e.matches(data_rsp(status, 0x10), status, nullptr),
        "status while the walker runs");
  m.walker_done(0, true);
  expect_data(m, 0, reg(Op::kLoad, kRegStatus), 0x20, "status after the walker");
  expect_data(m, 0, reg(Op::kLoad, kRegPartition), 2, "partition reads k");
  expect_data(m, 0, sp(Op::kLoad, 3, 6, 0x808), 0, "new scratchpad way reads zero");
  m.apply(0, sp(Op::kStore, 3, 6, 0x808, 0x0102'0304'0506'0708ull));
  m.apply(0, sp(Op::kStore, 0, 7, 0xFFF, 0xEE));
  expect_data(m, 0, sp(Op::kLoad, 1, 6, 0x80A), 0x0506, "scratchpad half");
  expect_data(m, 0, sp(Op::kLoad, 3, 7, 0xFF8), 0xEE00'0000'0000'0000ull, "scratchpad byte");
  expect_ack(m, 0, sp(Op::kStore, 3, 5, 0, 1), true, "way 5 is still cache");

  m.apply(0, reg(Op::kStore, kRegPartition, 1));
  m.walker_done(0, true);
  expect_ack(m, 0, sp(Op::kStore, 3, 6, 0x808, 1), true, "returned way is stale");
  expect_data(m, 0, sp(Op::kLoad, 0, 7, 0xFFF), 0xEE, "remaining way keeps its data");
  m.apply(0, reg(Op::kStore, kRegPartition, 2));
  m.walker_done(0, true);
  expect_data(m, 0, sp(Op::kLoad, 3, 6, 0x808), 0, "retaken way reads zero");
  expect_data(m, 0, sp(Op::kLoad, 3, 7, 0xFF8), 0xEE00'0000'0000'0000ull, "kept way");

  Request poisoned = sp(Op::kStore, 3, 6, 0, 0);
  poisoned.wpoison = true;
  m.apply(0, poisoned);
  Request load = sp(Op::kLoad, 2, 6, 4);
  e = m.apply(0, load);
  check(e.matches(data_rsp(load, 0, true), load, nullptr) &&
            !e.matches(data_rsp(load, 0), load, nullptr),
        "poisoned scratchpad word");
  // amo on the scratchpad, cbo does nothing
  m.apply(0, sp(Op::kStore, 3, 7, 0x10, 40));
  expect_data(m, 0, amo_on(sp(Op::kAmo, 3, 7, 0x10, 2), Amo::kAdd), 40, "scratchpad amo old value");
  expect_ack(m, 0, sp(Op::kCboFlush, 3, 7, 0x10), false, "scratchpad cbo acknowledged");
  expect_data(m, 0, sp(Op::kLoad, 3, 7, 0x10), 42, "scratchpad amo result");
  Request stale_amo = amo_on(sp(Op::kAmo, 2, 3, 0x10, 2), Amo::kSwap);
  e = m.apply(0, stale_amo);
  check(e.matches(data_rsp(stale_amo, 0, true), stale_amo, nullptr) &&
            !e.matches(data_rsp(stale_amo, 0), stale_amo, nullptr),
        "stale scratchpad amo is poisoned");

  // refused register accesses
  auto refused = [&](Request r, const std::string &what) {
    Expect x = m.apply(0, r);
    // an error acknowledgment for a store, poison for a load
    Response good = r.op == Op::kStore ? ack_rsp(r, true) : data_rsp(r, 0, true);
    good.err = true;
    Response bad = good;
    bad.err = false;
    bad.poison = false;
    check(x.checked && x.matches(good, r, nullptr) && !x.matches(bad, r, nullptr), what);
  };
  Request narrow = reg(Op::kLoad, kRegStatus);
  narrow.size = kSizeH;
  refused(narrow, "half-word register read is refused");
  refused(reg(Op::kLoad, kRegFlush), "FLUSH read is refused");
  refused(reg(Op::kStore, kRegStatus, 1), "STATUS write is refused");
  refused(reg(Op::kLoad, 0x018), "unlisted offset is refused");
  refused(amo_on(reg(Op::kAmo, kRegPartition, 1), Amo::kOr), "amo on a register is refused");
  expect_data(m, 0, reg(Op::kLoad, kRegPartition), 2, "refused accesses change nothing");

  expect_ack(m, 1, reg(Op::kStore, kRegFlush, 0), false, "flush ack");
  check(m.walker_busy(1), "flush occupies the walker");
  m.walker_done(1, false);
  check(!m.walker_busy(1), "walker idle again");
}

void test_private_copies() {
  MemModel m(Config::full());
  const uint32_t off = 0x8000;
  // quad 0 writes its private copy, quad 1 reads its own copy
  auto access = [&](unsigned thread, unsigned tag, Op op, uint64_t wdata = 0) {
    Request r = make(op, 3, 0, wdata, thread);
    return m.thread_access(thread, kLocalBase | (tag << 21) | off, r);
  };
  MemModel::Access w = access(0, 0, Op::kStore, 0x77);
  check(w.applied && w.place.slice == 0, "private store at slice 0");
  MemModel::Access own = access(1, 0, Op::kLoad);
  expect_only(own.expect, make(Op::kLoad, 3, 0, 0, 1), 0x77, "same quad sees its copy");
  MemModel::Access other = access(4, 0, Op::kLoad);
  Request probe = make(Op::kLoad, 3, 0, 0, 4);
  check(other.expect.matches(data_rsp(probe, 0), probe, nullptr) &&
            other.expect.matches(data_rsp(probe, 0x77), probe, nullptr),
        "another quad may see old or new");
  // after both copies are flushed, a shared access is exact again
  access(0, 0, Op::kCboFlush);
  access(4, 0, Op::kCboFlush);
  access(8, 0b01011, Op::kStore, 0x88);
  MemModel::Access home = access(20, 0b01011, Op::kLoad);
  expect_only(home.expect, make(Op::kLoad, 3, 0, 0, 20), 0x88, "home copy exact after flushes");
  check(home.place.slice == 3, "named slice 3 is home");
  // a slice that never held the line reads the bank, which may be stale
  MemModel::Access fresh = access(28, 0, Op::kLoad);
  Request probe7 = make(Op::kLoad, 3, 0, 0, 28);
  check(fresh.expect.matches(data_rsp(probe7, 0x88), probe7, nullptr) &&
            fresh.expect.matches(data_rsp(probe7, 0x77), probe7, nullptr),
        "private copy of quad 7 may be stale");
}

// barrier

void test_barrier() {
  BarrierModel b;
  b.set_enabled(0x0000'000Fu);
  b.write(0, 0x01);
  b.write(5, 0x04);
  check(b.read(0) == 0, "or not visible at once");
  b.step();
  b.step();
  check(b.visible_or() == 0, "or hidden for two cycles");
  b.step();
  check(b.visible_or() == 0x01 && b.read(0) == 0x01 && b.read(1) == 0, "or after three cycles");

  // thread 0 writes 0: reads 1 until the or has been 0
  b.write(0, 0x00);
  b.write(1, 0x01);
  b.step();
  check(b.read(0) == 0x01, "held view after writing 0");
  for (int i = 0; i < 5; i++) {
    b.step();
  }
  check(b.read(0) == 0x01, "held while thread 1 keeps the bit");
  b.write(1, 0x00);
  b.step();
  b.step();
  check(b.read(0) == 0x01 && b.read(1) == 0x01, "still held two cycles after the last write");
  b.step();
  check(b.read(0) == 0x00 && b.read(1) == 0x00, "released three cycles after the last write");
  // a fast re-arm after release does not set the held bit again
  b.write(1, 0x01);
  b.step();
  b.step();
  b.step();
  check(b.read(0) == 0x00 && b.read(1) == 0x01, "held view ignores a later re-arm");

  b.stop(1);
  b.step();
  b.step();
  b.step();
  check(b.visible_or() == 0, "stop clears mbar");
  b.preset(0x0A, 0x0000'0012u);
  check(b.mbar(1) == 0x0A && b.mbar(4) == 0, "preset loads stopped, enabled threads");
}

}  // namespace

int main() {
  struct Group {
    const char *name;
    std::function<void()> run;
  };
  const Group groups[] = {
      {"ecc", test_ecc},
      {"placement", test_placement},
      {"bank remap", test_remap},
      {"loads and stores", test_loads_stores},
      {"missed bit", test_missed},
      {"amo", test_amo},
      {"lr/sc", test_lrsc},
      {"poison", test_poison},
      {"tag loss", test_tag_lost},
      {"forgotten words", test_forget},
      {"scratchpad", test_scratch},
      {"private copies", test_private_copies},
      {"barrier", test_barrier},
  };
  for (const Group &g : groups) {
    int before = g_failures;
    g.run();
    std::printf("%-18s %s\n", g.name, g_failures == before ? "ok" : "FAILED");
  }
  std::printf("refmodel self-test: %d checks, %d failed: %s\n", g_checks, g_failures,
              g_failures == 0 ? "PASS" : "FAIL");
  return g_failures == 0 ? 0 : 1;
}
