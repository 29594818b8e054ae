#ifndef ALP_BANK_ACCESS_H
#define ALP_BANK_ACCESS_H

#include <cstdint>
#include <string>
#include <vector>

// Direct access to the local memory of a cluster through the bank macro models, by
// local-memory offset as the memory window addresses it. It only names plain types, so
// that both harnesses can use it.
namespace alp::bank {

// what the remap needs: the build's banks and the BANK_DEFECT register as it reads
struct Map {
  unsigned banks = 8;
  uint32_t bank_rows = 8192;
  uint8_t bank_defect = 0;
  uint32_t mem_size() const;
};

struct Word {
  uint32_t value = 0;
  bool corrected = false;
  bool uncorrectable = false;
  bool poison = false;
};

// clusters whose bank macros were found, in the order of their hierarchy names
unsigned clusters();
std::string cluster_path(unsigned cluster);
// empty if every row of every bank of the build has its macros, else what is missing
std::string check(unsigned cluster, const Map &map);

// Writes 32-bit words from offset on as the window would: each 64-bit word encoded into its
// code word in place, a half word merged into the corrected old word, an uncorrectable old
// word written back as poison. Returns the number of words that met an uncorrectable one.
unsigned write(unsigned cluster, const Map &map, uint32_t offset, const std::vector<uint32_t> &words);
Word read(unsigned cluster, const Map &map, uint32_t offset);

struct Location {
  unsigned bank = 0;
  uint32_t row = 0;
};
Location locate(const Map &map, uint32_t offset);
// the same for messages
std::string where(const Map &map, uint32_t offset);

}  // namespace alp::bank

#endif
