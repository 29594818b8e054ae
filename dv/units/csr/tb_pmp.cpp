#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>

#include "Valp_pmp.h"
#include "verilated.h"

namespace {

constexpr int kEntries = 8;
constexpr unsigned kGrainShift = 3;  // G = 3, 32-byte regions
constexpr uint64_t kAddrMask = (1ULL << 30) - 1;

enum Mode { kOff = 0, kTor = 1, kNa4 = 2, kNapot = 3 };

struct Entry {
  uint8_t cfg = 0;
  uint64_t addr = 0;  // pmpaddr as software reads it back
  unsigned mode() const { return (cfg >> 3) & 3; }
  bool r() const { return cfg & 1; }
  bool w() const { return cfg & 2; }
  bool x() const { return cfg & 4; }
  bool locked() const { return cfg & 0x80; }
};

// Privileged specification, physical memory protection: the lowest-numbered
// entry that matches any byte decides, it must match every byte, an M-mode
// access without a locked match succeeds, a U-mode access without a match fails.
bool reference_allows(const Entry* entries, bool priv_m, uint64_t addr, uint64_t size, bool read, bool write,
                      bool exec) {
  const uint64_t last = addr + size - 1;
  for (int i = 0; i < kEntries; i++) {
    const Entry& e = entries[i];
    uint64_t lo = 0;
    uint64_t hi = 0;  // exclusive
    if (e.mode() == kTor) {
      // bounds below the grain are ignored in TOR comparisons
      const uint64_t grain_mask = ~((1ULL << kGrainShift) - 1);
      lo = i == 0 ? 0 : (entries[i - 1].addr & grain_mask) << 2;
      hi = (e.addr & grain_mask) << 2;
      if (lo >= hi) continue;
    } else if (e.mode() == kNapot) {
      unsigned ones = 0;
      while (ones < 30 && ((e.addr >> ones) & 1)) ones++;
      const uint64_t size_bytes = 1ULL << (ones + 3);
      lo = (e.addr << 2) & ~(size_bytes - 1);
      hi = lo + size_bytes;
    } else {
      continue;
    }
    const bool any = addr < hi && last >= lo;
    const bool all = addr >= lo && last < hi;
    if (!any) continue;
    if (!all) return false;
    if (priv_m && !e.locked()) return true;
    return (!read || e.r()) && (!write || e.w()) && (!exec || e.x());
  }
  return priv_m;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Valp_pmp>(context.get());
  std::mt19937_64 rng(0x706d70);

  long checks = 0;
  long errors = 0;
  long allowed = 0;
  const int configs = 4000;
  const int accesses = 150;

  for (int config = 0; config < configs; config++) {
    Entry entries[kEntries];
    // a few shared anchors make regions nest, overlap and touch
    uint64_t anchors[4];
    for (auto& anchor : anchors) {
      anchor = rng() & kAddrMask;
      if (rng() % 3 == 0) anchor = (0x80000000ULL >> 2) + (rng() & 0xFFFF);
    }
    for (int i = 0; i < kEntries; i++) {
      Entry& e = entries[i];
      const unsigned mode_pick = rng() % 8;
      const unsigned mode = mode_pick < 2 ? kOff : (mode_pick < 5 ? kTor : kNapot);
      const bool lock = (rng() % 4) == 0;
      e.cfg = static_cast<uint8_t>((rng() & 7) | (mode << 3) | (lock ? 0x80 : 0));
      uint64_t raw = (rng() % 2) ? anchors[rng() % 4] + (rng() % 64) : rng() & kAddrMask;
      if (rng() % 16 == 0) raw = kAddrMask;
      if (mode == kNapot) {
        // trailing ones select the size, from 32 bytes up to the whole space
        const unsigned ones = (rng() % 4 == 0) ? 2 + rng() % 29 : 2 + rng() % 8;
        raw = ones >= 30 ? kAddrMask : ((raw & ~((1ULL << (ones + 1)) - 1)) | ((1ULL << ones) - 1));
        e.addr = raw & kAddrMask;
      } else {
        e.addr = raw & kAddrMask & ~((1ULL << kGrainShift) - 1);
      }
    }
    uint64_t cfg_word = 0;
    for (int i = 0; i < kEntries; i++) {
      cfg_word |= static_cast<uint64_t>(entries[i].cfg) << (8 * i);
    }
    dut->i_cfg = cfg_word;
    for (int i = 0; i < kEntries; i++) {
      // packed [7:0][29:0]: entry i at bits 30i+29..30i
      const unsigned lsb = 30 * i;
      for (unsigned bit = 0; bit < 30; bit++) {
        const unsigned pos = lsb + bit;
        const uint32_t mask = 1u << (pos % 32);
        if ((entries[i].addr >> bit) & 1) {
          dut->i_addr[pos / 32] |= mask;
        } else {
          dut->i_addr[pos / 32] &= ~mask;
        }
      }
    }

    for (int n = 0; n < accesses; n++) {
      uint64_t addr;
      const unsigned pick = rng() % 4;
      const Entry& near = entries[rng() % kEntries];
      if (pick < 3) {
        addr = ((near.addr << 2) + (rng() % 128) - 64) & 0xFFFFFFFFULL;
      } else {
        addr = rng() & 0xFFFFFFFFULL;
      }
      const bool priv_m = rng() % 2;
      bool read = false;
      bool write = false;
      bool exec = false;
      uint64_t size;
      switch (rng() % 4) {
        case 0:
          exec = true;
          size = 32;
          break;
        case 1:
          read = true;
          size = 1ULL << (rng() % 4);
          break;
        case 2:
          write = true;
          size = 1ULL << (rng() % 4);
          break;
        default:
          read = true;
          write = true;
          size = 4ULL << (rng() % 2);
          break;
      }
      addr &= ~(size - 1);

      dut->i_priv_m = priv_m;
      dut->i_access_addr = static_cast<uint32_t>(addr);
      dut->i_read = read;
      dut->i_write = write;
      dut->i_exec = exec;
      dut->eval();

      const bool expected_allow = reference_allows(entries, priv_m, addr, size, read, write, exec);
      checks++;
      if (expected_allow) allowed++;
      if (dut->o_fault == expected_allow) {
        if (errors < 10) {
          std::printf("FAIL config %d: priv_m %d addr %08llx size %llu r%d w%d x%d fault %d expected %d\n", config,
                      priv_m, static_cast<unsigned long long>(addr), static_cast<unsigned long long>(size), read,
                      write, exec, dut->o_fault, !expected_allow);
          for (int i = 0; i < kEntries; i++) {
            std::printf("  entry %d cfg %02x addr %08llx\n", i, entries[i].cfg,
                        static_cast<unsigned long long>(entries[i].addr));
          }
        }
        errors++;
      }
    }
  }

  dut->final();
#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  std::printf("pmp: %ld checks (%ld allowed), %ld errors\n", checks, allowed, errors);
  const bool pass = errors == 0 && checks > 0 && allowed > checks / 10 && allowed < checks - checks / 10;
  std::printf("%s: pmp\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}
