#include <algorithm>
#include <map>
#include <set>

#include "alp_bank_access.h"
#include "alp_tb.h"

namespace alp {

namespace {

constexpr unsigned kRandomLines = 32;
constexpr unsigned kEdgeLines = 4;

// lines at both ends of memory, on both sides of every bank-sized boundary, where the
// ranges of the remap meet, and at random
std::vector<uint32_t> pick_offsets(Tb &tb, uint32_t mem_size) {
  uint32_t lines = mem_size / 64;
  uint32_t bank_lines = tb.cfg.bank_bytes / 64;
  std::set<uint32_t> picked;
  for (uint32_t l = 0; l < kEdgeLines; l++) {
    picked.insert(l);
    picked.insert(lines - 1 - l);
  }
  for (uint32_t edge = bank_lines; edge < lines; edge += bank_lines)
    for (uint32_t l = edge - kEdgeLines; l < edge + kEdgeLines; l++) picked.insert(l);
  for (unsigned i = 0; i < kRandomLines; i++) picked.insert((uint32_t)tb.rnd(lines));
  std::vector<uint32_t> offsets;
  for (uint32_t l : picked) offsets.push_back(l * 64 + 4 * tb.rnd(16));
  return offsets;
}

bool set_map(Tb &tb, uint32_t bank_defect) {
  if (tb.reg_write(REG_BANK_DEFECT, bank_defect) != kRespOkay) {
    tb.error("BANK_DEFECT write of %#x refused", bank_defect);
    return false;
  }
  return true;
}

// Words placed straight in the banks must read back through the window, without a corrected
// or uncorrectable error, and words written through the window must read back straight from
// the banks, clean. Earlier words must survive the later ones.
void check_map(Tb &tb, uint32_t bank_defect, std::set<unsigned> &banks_seen) {
  if (!set_map(tb, bank_defect)) return;
  uint32_t mem_size = tb.reg_read(REG_MEM_SIZE);
  bank::Map map;
  map.banks = tb.cfg.banks;
  map.bank_rows = tb.cfg.bank_bytes / 32;
  map.bank_defect = (uint8_t)tb.reg_read(REG_BANK_DEFECT);
  if (map.mem_size() != mem_size) tb.error("MEM_SIZE %#x, the remap gives %#x", mem_size, map.mem_size());
  tb.reg_write(REG_ERR_CORRECTED, 0);
  tb.reg_write(REG_ERR_UNCORRECTED, 0);

  std::vector<uint32_t> direct = pick_offsets(tb, mem_size);
  std::vector<uint32_t> window = pick_offsets(tb, mem_size);
  std::set<uint32_t> taken;
  for (uint32_t at : direct) taken.insert(at & ~7u);
  window.erase(std::remove_if(window.begin(), window.end(), [&](uint32_t at) { return taken.count(at & ~7u) != 0; }),
               window.end());

  std::map<uint32_t, uint32_t> expect;
  for (uint32_t at : direct) {
    expect[at] = (uint32_t)tb.rng();
    if (!direct_write(tb, at, {expect[at]})) return;
  }
  std::vector<LiteOpP> ops;
  for (uint32_t at : direct) ops.push_back(tb.lite.read(kWindowBit | at));
  for (uint32_t at : window) {
    expect[at] = (uint32_t)tb.rng();
    ops.push_back(tb.lite.write(kWindowBit | at, expect[at]));
  }
  tb.run_until([&] { return tb.lite.idle(); }, 60 * ops.size() + 1000, "the window accesses");
  unsigned wrong = 0;
  for (size_t i = 0; i < direct.size(); i++) {
    uint32_t at = direct[i];
    if (ops[i]->done && ops[i]->resp == kRespOkay && ops[i]->rdata == expect[at]) continue;
    if (wrong++ < 8)
      tb.error("map %#x: word placed at %#x (%s) reads %#x resp %u through the window", map.bank_defect, at,
               bank::where(map, at).c_str(), ops[i]->rdata, ops[i]->resp);
  }
  for (size_t i = direct.size(); i < ops.size(); i++)
    if (!ops[i]->done || ops[i]->resp != kRespOkay)
      tb.error("map %#x: window write at %#x answered %u", map.bank_defect, ops[i]->addr & 0x1FFFFF, ops[i]->resp);

  for (auto &[at, value] : expect) {
    bank::Word w = bank::read(0, map, at);
    banks_seen.insert(bank_defect << 8 | bank::locate(map, at).bank);
    if (!w.corrected && !w.uncorrectable && !w.poison && w.value == value) continue;
    if (wrong++ < 16)
      tb.error("map %#x: word at %#x (%s) reads %#x straight from the banks%s, expected %#x", map.bank_defect, at,
               bank::where(map, at).c_str(), w.value,
               w.corrected ? ", corrected" : w.uncorrectable ? ", uncorrectable" : w.poison ? ", poisoned" : "", value);
  }
  uint32_t corrected = tb.reg_read(REG_ERR_CORRECTED);
  uint32_t uncorrected = tb.reg_read(REG_ERR_UNCORRECTED);
  if (corrected || uncorrected)
    tb.error("map %#x: the window found %u corrected and %u uncorrectable words", map.bank_defect, corrected,
             uncorrected);
  printf("load check, map %02x: %zu words placed and read through the window, %zu written through the window and "
         "read straight, %u wrong\n",
         map.bank_defect, direct.size(), window.size(), wrong);
}

int scenario_load_check(Tb &tb) {
  reset_all(tb);
  if (!wait_memory(tb)) return 1;
  // every bank good, seven good banks in three ranges, three in two, and one
  std::vector<uint32_t> maps = tb.cfg.banks == 8 ? std::vector<uint32_t>{0x00, 0x10, 0x6B, 0xFE}
                                                 : std::vector<uint32_t>{0x00, 0x01, 0x02};
  std::set<unsigned> banks_seen;
  for (uint32_t m : maps) check_map(tb, m, banks_seen);

  // every good bank of every map was reached
  for (uint32_t m : maps)
    for (unsigned b = 0; b < tb.cfg.banks; b++)
      if (!((m >> b) & 1) && !banks_seen.count(m << 8 | b)) tb.error("map %#x: bank %u was not reached", m, b);

  return tb.errors ? 1 : 0;
}

ScenarioRegistration load_check("load_check", scenario_load_check);

}  // namespace

}  // namespace alp
