#include "alp_bank_access.h"
#include "alp_scoreboard.h"
#include "alp_tb.h"

namespace alp {

namespace {

bank::Map bank_map(Tb &tb) {
  bank::Map map;
  map.banks = tb.cfg.banks;
  map.bank_rows = tb.cfg.bank_bytes / 32;
  map.bank_defect = (uint8_t)tb.reg_read(REG_BANK_DEFECT);
  return map;
}

// the sweep clears every row after a cluster reset, so nothing may be placed before it ends
bool memory_ready(Tb &tb, const char *what) {
  if (!tb.rst_n || !(tb.reg_read(REG_MEM_STATUS) & ALP_MEM_STATUS_READY)) {
    tb.error("%s before the banks' power-up sweep has finished", what);
    return false;
  }
  return true;
}

bool layout_checked(Tb &tb, const bank::Map &map) {
  static bool checked = false;
  if (checked) return true;
  std::string why = bank::clusters() <= 1 ? bank::check(0, map) : "bank macros of " +
                                                                      std::to_string(bank::clusters()) +
                                                                      " clusters found, expected 1";
  if (!why.empty()) {
    tb.error("direct memory access: %s", why.c_str());
    return false;
  }
  checked = true;
  return true;
}

}  // namespace

bool direct_write(Tb &tb, uint32_t offset, const std::vector<uint32_t> &words) {
  if (!memory_ready(tb, "direct write")) return false;
  bank::Map map = bank_map(tb);
  if (!layout_checked(tb, map)) return false;
  if (offset % 4 || offset + 4 * words.size() > map.mem_size()) {
    tb.error("direct write of %zu words at %#x beyond MEM_SIZE %#x", words.size(), offset, map.mem_size());
    return false;
  }
  unsigned lost = bank::write(0, map, offset, words);
  if (lost) tb.error("direct write at %#x met %u uncorrectable words", offset, lost);

  // the scoreboard learns the words as it would from the window
  if (scoreboard::instances()) {
    for (size_t i = 0; i < words.size(); i++) {
      uint32_t at = offset + 4 * (uint32_t)i;
      unsigned half = at & 4;
      scoreboard::loaded(0, at & ~7u, uint64_t{words[i]} << (8 * half), (uint8_t)(0xF << half));
    }
  }
  return lost == 0;
}

std::vector<uint32_t> direct_read(Tb &tb, uint32_t offset, unsigned count) {
  std::vector<uint32_t> offsets;
  for (unsigned i = 0; i < count; i++) offsets.push_back(offset + 4 * i);
  return direct_read(tb, offsets);
}

std::vector<uint32_t> direct_read(Tb &tb, const std::vector<uint32_t> &offsets) {
  std::vector<uint32_t> values(offsets.size(), 0);
  if (offsets.empty() || !memory_ready(tb, "direct read")) return values;
  bank::Map map = bank_map(tb);
  if (!layout_checked(tb, map)) return values;
  for (size_t i = 0; i < offsets.size(); i++) {
    uint32_t at = offsets[i];
    if (at % 4 || at >= map.mem_size()) {
      tb.error("direct read at %#x, MEM_SIZE %#x", at, map.mem_size());
      continue;
    }
    bank::Word w = bank::read(0, map, at);
    if (w.uncorrectable || w.poison)
      tb.error("direct read at %#x (%s): %s word", at, bank::where(map, at).c_str(),
               w.poison ? "poisoned" : "uncorrectable");
    values[i] = w.value;
  }
  return values;
}

std::vector<uint32_t> memory_read(Tb &tb, const std::vector<uint32_t> &offsets) {
  std::vector<uint32_t> values;
  if (!tb.window_load) return direct_read(tb, offsets);
  std::vector<LiteOpP> ops;
  for (uint32_t at : offsets) ops.push_back(tb.lite.read(kWindowBit | at));
  tb.run_until([&] { return tb.lite.idle(); }, 40 * ops.size() + 1000, "window reads");
  for (size_t i = 0; i < ops.size(); i++) {
    if (!ops[i]->done || ops[i]->resp != kRespOkay)
      tb.error("window read at %#x answered %u", offsets[i], ops[i]->done ? ops[i]->resp : 0xFFFFFFFFu);
    values.push_back(ops[i]->rdata);
  }
  return values;
}

}  // namespace alp
