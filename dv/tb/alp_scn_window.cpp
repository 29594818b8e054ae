#include <cstdio>
#include <vector>

#include "alp_scoreboard.h"
#include "alp_tb.h"

namespace alp {

namespace {
constexpr unsigned kFromAxi = ALP_BLK_AXI_TO_BANK;
constexpr uint32_t kBlockBytes = 1024;
constexpr uint32_t kRowBytes = 32;
constexpr uint64_t kDoneTimeout = 60000;

// blocks of local memory inside the reduced build's 32 KB, and their AXI4 sources
constexpr uint32_t kLocalBase = 0x4000;
constexpr unsigned kLocalBlocks = 8;
constexpr uint64_t kFarBase = 0x100000000ull;
constexpr unsigned kRounds = 24;

void put_word(Tb &tb, uint64_t addr, uint32_t value) {
  for (int i = 0; i < 4; i++) tb.axi.poke(addr + i, (uint8_t)(value >> (8 * i)));
}

// Moves AXI4 blocks into local memory while the host writes one 32-bit word of every row of
// the same block through the window. The block carries the same value in that word, so both
// orders of the two writes end alike, and a row that holds older words after the round can
// only come from a window write-back that straddled the block engine's row write. After the
// completion the host writes the other half of each of those code words, which the scoreboard
// then knows while the half written during the move stays open to it.
int window_race(Tb &tb) {
  reset_all(tb);
  if (!wait_memory(tb)) return 1;

  unsigned window_writes = 0;
  unsigned checked = 0;
  unsigned wrong = 0;
  for (unsigned round = 0; round < kRounds && !tb.watchdog_fired; round++) {
    uint32_t local = kLocalBase + (round % kLocalBlocks) * kBlockBytes;
    uint64_t far = kFarBase + (uint64_t)round * kBlockBytes;

    // block source, with each row's window word placed in it
    std::vector<uint32_t> source(kBlockBytes / 4);
    for (auto &w : source) w = (uint32_t)tb.rng();
    std::vector<uint32_t> window_word(kBlockBytes / kRowBytes);
    for (uint32_t row = 0; row < window_word.size(); row++) {
      window_word[row] = row * 8 + tb.rnd(8);
    }
    for (uint32_t i = 0; i < source.size(); i++) put_word(tb, far + 4 * i, source[i]);

    // command and window writes, the writes starting at a random point of the move
    uint32_t tag = ALP_BLK_STATUS_TAG(tb.reg_read(REG_BLK_STATUS));
    tb.reg_write(REG_BLK_CMD_LO, (uint32_t)far);
    if (tb.reg_write(REG_BLK_CMD_HI, block_command_hi(kFromAxi, local, far)) != kRespOkay) {
      tb.error("round %u: block command refused", round);
      break;
    }
    unsigned delay = tb.rnd(160);
    for (unsigned i = 0; i < delay; i++) tb.step();
    bool reverse = tb.rnd(2);
    for (uint32_t k = 0; k < window_word.size(); k++) {
      uint32_t row = reverse ? (uint32_t)window_word.size() - 1 - k : k;
      uint32_t word = window_word[row];
      tb.lite.write(kWindowBit | (local + 4 * word), source[word]);
      window_writes++;
    }
    tb.run_until([&] { return tb.lite.idle(); }, 60 * window_word.size() + 4000, "window writes of a round");

    uint64_t start = tb.cycle;
    while (!((tb.reg_read(REG_BLK_DONE) >> tag) & 1)) {
      if (tb.cycle - start > kDoneTimeout || tb.watchdog_fired) {
        tb.error("round %u: block command with tag %u never completed", round, tag);
        return 1;
      }
      for (int i = 0; i < 8; i++) tb.step();
    }
    if ((tb.reg_read(REG_BLK_ERROR) >> tag) & 1) tb.error("round %u: block command ended with an error", round);

    // the other half of each written code word, now that the block is complete
    for (uint32_t row = 0; row < window_word.size(); row++) {
      uint32_t word = window_word[row] ^ 1;
      source[word] = (uint32_t)tb.rng();
      tb.lite.write(kWindowBit | (local + 4 * word), source[word]);
      window_writes++;
    }
    tb.run_until([&] { return tb.lite.idle(); }, 60 * window_word.size() + 4000, "late window writes of a round");

    // every word of the block, read back through the window
    std::vector<LiteOpP> reads;
    for (uint32_t i = 0; i < source.size(); i++) reads.push_back(tb.lite.read(kWindowBit | (local + 4 * i)));
    tb.run_until([&] { return tb.lite.idle(); }, 40 * reads.size() + 4000, "the window reads of a round");
    for (uint32_t i = 0; i < source.size(); i++) {
      checked++;
      if (!reads[i]->done || reads[i]->resp != kRespOkay || reads[i]->rdata != source[i]) {
        if (wrong++ < 8)
          tb.error("round %u: offset %#x reads %#x resp %u, expected %#x", round, local + 4 * i, reads[i]->rdata,
                   reads[i]->resp, source[i]);
      }
    }
  }

  if (tb.reg_read(REG_ERR_CORRECTED) != 0 || tb.reg_read(REG_ERR_UNCORRECTED) != 0)
    tb.error("ECC counters changed during the window race");
  printf("window race: %u rounds, %u window writes, %u words checked, %u wrong\n", kRounds, window_writes,
         checked, wrong);
  return tb.errors ? 1 : 0;
}

ScenarioRegistration reg_window_race("window_race", window_race);

}  // namespace

}  // namespace alp
