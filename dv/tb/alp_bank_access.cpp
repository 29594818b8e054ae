// The code and the remap are the reference model's, which the scoreboard compiles into the
// harness under this namespace. Only their declarations are read here.
#define alp alp_ref
#include "../model/alp_model_ecc.h"
#include "../model/alp_model_place.h"
#undef alp

#include "alp_bank_access.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <tuple>

#include "alp_scoreboard.h"

namespace alp::bank {

namespace {

namespace ref = ::alp_ref;

constexpr unsigned kRowBits = 288;
constexpr unsigned kCodeBits = 72;
constexpr unsigned kPartRowsMax = 2048;

struct Macro {
  unsigned ram = 0;
  unsigned depth = 0;
  unsigned width = 0;
};

// macros of one bank by part, macro row and column
using BankMacros = std::map<std::tuple<unsigned, unsigned, unsigned>, Macro>;

struct Cluster {
  std::string path;
  std::map<unsigned, BankMacros> banks;
};

using Row = std::array<uint64_t, 5>;

std::vector<Cluster> clusters_;
bool found_ = false;
unsigned rams_seen_ = 0;

// index of a generate block such as g_part[2]
bool index_of(const std::string &path, const std::string &block, unsigned &index) {
  size_t at = path.find("." + block + "[");
  if (at == std::string::npos) return false;
  index = (unsigned)strtoul(path.c_str() + at + block.size() + 2, nullptr, 10);
  return true;
}

void find() {
  if (found_) return;
  found_ = true;
  std::map<std::string, Cluster> by_path;
  rams_seen_ = backdoor::rams();
  for (unsigned r = 0; r < backdoor::rams(); r++) {
    std::string path = backdoor::ram_path(r);
    size_t bank_at = path.find(".g_bank[");
    if (bank_at == std::string::npos || path.find(".u_bank.") == std::string::npos) continue;
    unsigned bank = 0, part = 0, row = 0, col = 0, depth = 0, width = 0;
    index_of(path, "g_bank", bank);
    index_of(path, "g_part", part);
    index_of(path, "g_row", row);
    index_of(path, "g_col", col);
    size_t col_at = path.find(".g_col[");
    size_t kind = col_at == std::string::npos ? col_at : path.find(".g_", col_at + 1);
    if (kind == std::string::npos || sscanf(path.c_str() + kind, ".g_%ux%u", &depth, &width) != 2) continue;
    std::string prefix = path.substr(0, bank_at);
    Cluster &c = by_path[prefix];
    c.path = prefix;
    c.banks[bank][{part, row, col}] = {r, depth, width};
  }
  for (auto &entry : by_path) clusters_.push_back(entry.second);
}

uint64_t bits(const Row &row, unsigned lsb, unsigned width) {
  uint64_t v = 0;
  for (unsigned b = 0; b < width; b++) v |= ((row[(lsb + b) / 64] >> ((lsb + b) % 64)) & 1) << b;
  return v;
}

void set_bits(Row &row, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned b = 0; b < width; b++) {
    uint64_t m = uint64_t{1} << ((lsb + b) % 64);
    if ((value >> b) & 1)
      row[(lsb + b) / 64] |= m;
    else
      row[(lsb + b) / 64] &= ~m;
  }
}

ref::Config model_config(const Map &map) {
  ref::Config cfg;
  cfg.num_banks = map.banks;
  cfg.bank_rows = map.bank_rows;
  cfg.bank_defect = map.bank_defect;
  return cfg;
}

// The macros of one bank row and their address. alp_bank splits its rows into parts of at
// most 2048, and alp_ram_sp stacks macros and places them side by side in a part.
struct Place {
  std::vector<std::pair<const Macro *, unsigned>> columns;
  unsigned address = 0;
};

Place place(const Cluster &c, const Map &map, unsigned bank, uint32_t bank_row) {
  Place p;
  auto b = c.banks.find(bank);
  if (b == c.banks.end()) return p;
  uint32_t part_rows = std::min(map.bank_rows, (uint32_t)kPartRowsMax);
  unsigned part = bank_row / part_rows;
  uint32_t part_row = bank_row % part_rows;
  for (unsigned col = 0;; col++) {
    const Macro *m = nullptr;
    for (auto &entry : b->second) {
      auto [mp, mr, mc] = entry.first;
      if (mp == part && mc == col && part_row / entry.second.depth == mr) m = &entry.second;
    }
    if (!m) break;
    p.columns.push_back({m, col});
    p.address = part_row % m->depth;
  }
  return p;
}

bool read_row(const Place &p, Row &row) {
  row.fill(0);
  unsigned lsb = 0;
  for (auto &[m, col] : p.columns) {
    for (unsigned chunk = 0; chunk * 64 < m->width; chunk++) {
      unsigned width = std::min(64u, m->width - chunk * 64);
      unsigned at = lsb + chunk * 64;
      if (at >= 320) break;
      uint64_t v = backdoor::peek(m->ram, p.address, chunk);
      set_bits(row, at, std::min(width, 320 - at), v);
    }
    lsb += m->width;
  }
  return lsb >= kRowBits;
}

void write_row(const Place &p, const Row &row) {
  unsigned lsb = 0;
  for (auto &[m, col] : p.columns) {
    for (unsigned chunk = 0; chunk * 64 < m->width; chunk++) {
      unsigned width = std::min(64u, m->width - chunk * 64);
      unsigned at = lsb + chunk * 64;
      // the padding above the row is written 0, as alp_ram_sp does
      uint64_t v = at < kRowBits ? bits(row, at, std::min(width, kRowBits - at)) : 0;
      backdoor::poke(m->ram, p.address, chunk, v);
    }
    lsb += m->width;
  }
}

ref::CodeWord code_word(const Row &row, unsigned index) {
  ref::CodeWord cw;
  cw.data = bits(row, kCodeBits * index, 64);
  cw.check = (uint8_t)bits(row, kCodeBits * index + 64, 8);
  return cw;
}

void set_code_word(Row &row, unsigned index, const ref::CodeWord &cw) {
  set_bits(row, kCodeBits * index, 64, cw.data);
  set_bits(row, kCodeBits * index + 64, 8, cw.check);
}

}  // namespace

uint32_t Map::mem_size() const { return model_config(*this).mem_size(); }

unsigned clusters() {
  find();
  return (unsigned)clusters_.size();
}

std::string cluster_path(unsigned cluster) {
  find();
  return cluster < clusters_.size() ? clusters_[cluster].path : std::string();
}

std::string check(unsigned cluster, const Map &map) {
  find();
  if (cluster >= clusters_.size())
    return "no bank macros of cluster " + std::to_string(cluster) + " among " + std::to_string(rams_seen_) +
           " macro backdoors" + (rams_seen_ ? ", the first " + backdoor::ram_path(0) : std::string());
  const Cluster &c = clusters_[cluster];
  if (c.banks.size() != map.banks)
    return c.path + ": macros of " + std::to_string(c.banks.size()) + " banks, the build has " +
           std::to_string(map.banks);
  for (unsigned b = 0; b < map.banks; b++)
    for (uint32_t r = 0; r < map.bank_rows; r++) {
      Place p = place(c, map, b, r);
      unsigned width = 0;
      for (auto &col : p.columns) width += col.first->width;
      if (width < kRowBits) return c.path + ": bank " + std::to_string(b) + " row " + std::to_string(r) + " has no macro";
    }
  return "";
}

Location locate(const Map &map, uint32_t offset) {
  ref::BankRow br = ref::bank_remap(model_config(map), offset);
  return {br.bank, br.row};
}

std::string where(const Map &map, uint32_t offset) {
  ref::BankRow br = ref::bank_remap(model_config(map), offset);
  char text[64];
  snprintf(text, sizeof text, "bank %u row %u word %u", br.bank, br.row, (offset >> 3) & 3);
  return text;
}

unsigned write(unsigned cluster, const Map &map, uint32_t offset, const std::vector<uint32_t> &words) {
  find();
  const Cluster &c = clusters_.at(cluster);
  ref::Config cfg = model_config(map);
  unsigned bad = 0;
  size_t i = 0;
  while (i < words.size()) {
    uint32_t at = offset + (uint32_t)(4 * i);
    ref::BankRow br = ref::bank_remap(cfg, at);
    Place p = place(c, map, br.bank, br.row);
    Row row;
    read_row(p, row);
    uint32_t row_end = (at & ~31u) + 32;
    for (; i < words.size() && offset + 4 * i < row_end; i++) {
      at = offset + (uint32_t)(4 * i);
      unsigned index = (at >> 3) & 3;
      ref::CodeWord old = code_word(row, index);
      ref::EccResult dec = ref::secded_decode(old);
      bool lost = dec.status == ref::EccStatus::kUncorrectable || dec.status == ref::EccStatus::kPoison;
      uint64_t data = dec.data;
      unsigned shift = (at & 4) ? 32 : 0;
      data = (data & ~(uint64_t{0xFFFFFFFF} << shift)) | (uint64_t{words[i]} << shift);
      if ((at & 4) == 0 && i + 1 < words.size() && offset + 4 * (i + 1) < row_end) {
        data = (data & 0xFFFFFFFFull) | (uint64_t{words[i + 1]} << 32);
        i++;
      }
      set_code_word(row, index, ref::secded_encode(data, lost));
      bad += lost;
    }
    write_row(p, row);
  }
  return bad;
}

Word read(unsigned cluster, const Map &map, uint32_t offset) {
  find();
  const Cluster &c = clusters_.at(cluster);
  ref::BankRow br = ref::bank_remap(model_config(map), offset);
  Row row;
  Word w;
  if (!read_row(place(c, map, br.bank, br.row), row)) {
    w.uncorrectable = true;
    return w;
  }
  ref::EccResult dec = ref::secded_decode(code_word(row, (offset >> 3) & 3));
  w.corrected = dec.status == ref::EccStatus::kCorrected;
  w.uncorrectable = dec.status == ref::EccStatus::kUncorrectable;
  w.poison = dec.status == ref::EccStatus::kPoison;
  w.value = (w.uncorrectable || w.poison) ? 0 : (uint32_t)(dec.data >> ((offset & 4) ? 32 : 0));
  return w;
}

}  // namespace alp::bank
