#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "alp_model_types.h"

namespace alp {

struct Config {
  unsigned num_quads = 8;
  unsigned num_slices = 8;
  unsigned num_banks = 8;
  // 32-byte rows per bank
  uint32_t bank_rows = 8192;
  // 1 = disabled; bits of absent quads and banks are ignored
  uint8_t quad_defect = 0;
  uint8_t bank_defect = 0;
  unsigned cluster_id = 0;

  static Config full();
  static Config reduced();

  bool quad_enabled(unsigned quad) const;
  bool slice_enabled(unsigned slice) const { return quad_enabled(slice); }
  bool bank_good(unsigned bank) const;
  unsigned good_banks() const;
  uint32_t bank_bytes() const { return bank_rows * kRowBytes; }
  uint32_t mem_size() const { return good_banks() * bank_bytes(); }
  // slice that serves slice s
  unsigned subst(unsigned slice) const;
  // the SLICE_SUBST register
  uint32_t subst_reg() const;
  uint8_t bank_defect_reg() const;
  uint8_t quad_defect_reg() const;
};

// location of one 32-byte row of local memory
struct BankRow {
  unsigned bank = 0;
  uint32_t row = 0;
};

// defect remap of the memory switch; offset must be below mem_size
BankRow bank_remap(const Config &cfg, uint32_t offset);

unsigned line_hash(uint32_t line);
// home slice before substitution
unsigned home_slice(unsigned tag, uint32_t line, unsigned own_quad);

enum class Target : uint8_t { kSlice, kCtrl, kMesh, kNone };

struct Placement {
  bool fault = false;
  bool misaligned = false;
  Space space = Space::kMem;
  Target target = Target::kNone;
  unsigned slice = 0;
  // cluster of a remote access
  unsigned cluster = 0;
  // local-memory offset, scratchpad way and byte, or register offset
  uint32_t offset = 0;
  unsigned tag = 0;
  bool private_copy = false;
};

// placement decoder of a data access by thread
Placement place(const Config &cfg, unsigned thread, uint64_t addr, unsigned size);
// instruction fetch: local memory only, tag ignored
bool fetch_allowed(const Config &cfg, uint64_t addr);

}  // namespace alp
