#include "alp_model_place.h"

#include <bit>

namespace alp {

Config Config::full() { return Config{}; }

Config Config::reduced() {
  Config cfg;
  cfg.num_quads = 2;
  cfg.num_slices = 2;
  cfg.num_banks = 2;
  cfg.bank_rows = 512;
  return cfg;
}

bool Config::quad_enabled(unsigned quad) const {
  return quad < num_quads && !((quad_defect >> quad) & 1);
}

bool Config::bank_good(unsigned bank) const {
  return bank < num_banks && !((bank_defect >> bank) & 1);
}

unsigned Config::good_banks() const {
  unsigned n = 0;
  for (unsigned b = 0; b < kMaxBanks; b++) {
    n += bank_good(b) ? 1 : 0;
  }
  return n;
}

unsigned Config::subst(unsigned slice) const {
  for (unsigned step = 0; step < kMaxSlices; step++) {
    unsigned candidate = (slice + step) % kMaxSlices;
    if (slice_enabled(candidate)) {
      return candidate;
    }
  }
  return slice;
}

uint32_t Config::subst_reg() const {
  uint32_t reg = 0;
  for (unsigned s = 0; s < kMaxSlices; s++) {
    reg |= subst(s) << (3 * s);
  }
  return reg;
}

uint8_t Config::bank_defect_reg() const {
  uint8_t reg = 0;
  for (unsigned b = 0; b < kMaxBanks; b++) {
    reg |= bank_good(b) ? 0 : (1u << b);
  }
  return reg;
}

uint8_t Config::quad_defect_reg() const {
  uint8_t reg = 0;
  for (unsigned q = 0; q < kMaxQuads; q++) {
    reg |= quad_enabled(q) ? 0 : (1u << q);
  }
  return reg;
}

BankRow bank_remap(const Config &cfg, uint32_t offset) {
  std::vector<unsigned> good;
  for (unsigned b = 0; b < kMaxBanks; b++) {
    if (cfg.bank_good(b)) {
      good.push_back(b);
    }
  }
  uint32_t line = offset / kLineBytes;
  uint32_t half = (offset / kRowBytes) & 1;
  uint32_t lines_per_bank = cfg.bank_rows / 2;
  unsigned count = static_cast<unsigned>(good.size());
  unsigned first = 0;
  uint32_t base = 0;

  // ranges of 4, 2 and 1 banks (or all 8), largest first
  for (int digit = 3; digit >= 0; digit--) {
    unsigned banks = 1u << digit;
    if (!(count & banks)) {
      continue;
    }
    uint32_t lines = banks * lines_per_bank;
    if (line < base + lines) {
      uint32_t rel = line - base;
      BankRow loc;
      loc.bank = good[first + rel % banks];
      loc.row = (rel / banks) * 2 + half;
      return loc;
    }
    base += lines;
    first += banks;
  }
  return BankRow{};
}

unsigned line_hash(uint32_t line) {
  unsigned hash = 0;
  for (unsigned group = 0; group < 5; group++) {
    hash ^= (line >> (3 * group)) & 7;
  }
  return hash;
}

unsigned home_slice(unsigned tag, uint32_t line, unsigned own_quad) {
  unsigned hash = line_hash(line);
  if (tag == 0) {
    return own_quad;
  }
  if (tag == 1) {
    return hash;
  }
  if ((tag >> 1) == 1) {
    return ((tag & 1) << 2) | (hash & 3);
  }
  if ((tag >> 2) == 1) {
    return ((tag & 3) << 1) | (hash & 1);
  }
  return tag & 7;
}

namespace {

Placement fault() {
  Placement p;
  p.fault = true;
  return p;
}

Placement place_memory(const Config &cfg, unsigned thread, uint32_t addr) {
  Placement p;
  p.space = Space::kMem;
  p.target = Target::kSlice;
  p.tag = (addr >> 21) & 0x1F;
  p.offset = addr & kOffsetMask;
  if (p.tag & 0x10) {
    return fault();
  }
  if (p.offset >= cfg.mem_size()) {
    return fault();
  }
  unsigned own_quad = thread / kThreadsPerQuad;
  p.private_copy = p.tag == 0;
  p.slice = cfg.subst(home_slice(p.tag, p.offset / kLineBytes, own_quad));
  return p;
}

}  // namespace

Placement place(const Config &cfg, unsigned thread, uint64_t addr64, unsigned size) {
  Placement p;
  if (addr64 >> 32) {
    return fault();
  }
  uint32_t addr = static_cast<uint32_t>(addr64);
  unsigned own_quad = thread / kThreadsPerQuad;

  if ((addr & kLocalMask) == kLocalBase) {
    p = place_memory(cfg, thread, addr);
  } else if ((addr & kRemoteMask) == kRemoteBase) {
    unsigned cluster = (addr >> 26) & 0xF;
    unsigned tag = (addr >> 21) & 0x1F;
    if (cluster == cfg.cluster_id) {
      p = place_memory(cfg, thread, addr);
    } else if (tag == 0 || (tag & 0x10)) {
      return fault();
    } else {
      // the remote cluster checks its own MEM_SIZE
      p.space = Space::kRemote;
      p.target = Target::kMesh;
      p.cluster = cluster;
      p.tag = tag;
      p.offset = addr & kOffsetMask;
    }
  } else if ((addr & kOwnScratchMask) == kOwnScratchBase) {
    p.space = Space::kScratch;
    p.target = Target::kSlice;
    p.slice = own_quad;
    p.offset = addr & 0x7FFF;
  } else if ((addr & kScratchMask) == kScratchBase) {
    p.space = Space::kScratch;
    p.target = Target::kSlice;
    p.slice = (addr >> 15) & 7;
    p.offset = addr & 0x7FFF;
  } else if ((addr & kSliceRegMask) == kSliceRegBase) {
    p.space = Space::kSliceReg;
    p.target = Target::kSlice;
    p.slice = (addr >> 12) & 7;
    p.offset = addr & 0xFFF;
  } else if ((addr & kCtrlMask) == kCtrlBase) {
    p.space = Space::kCtrl;
    p.target = Target::kCtrl;
    p.offset = addr & 0xFFF;
  } else {
    return fault();
  }
  if (p.fault) {
    return p;
  }
  if ((p.space == Space::kScratch || p.space == Space::kSliceReg) &&
      !cfg.slice_enabled(p.slice)) {
    return fault();
  }
  p.misaligned = (addr & ((1u << size) - 1)) != 0;
  return p;
}

bool fetch_allowed(const Config &cfg, uint64_t addr64) {
  if (addr64 >> 32) {
    return false;
  }
  uint32_t addr = static_cast<uint32_t>(addr64);
  return (addr & kLocalMask) == kLocalBase && (addr & kOffsetMask) < cfg.mem_size();
}

}  // namespace alp
