#include <cinttypes>
#include <cstdio>
#include <vector>

#include "alp_tb.h"

namespace alp {

namespace {

constexpr uint32_t kRegBlkCmdLo = 0x0A0;
constexpr uint32_t kRegBlkCmdHi = 0x0A4;
constexpr uint32_t kRegBlkStatus = 0x0A8;
constexpr uint32_t kRegBlkDone = 0x0AC;
constexpr uint32_t kRegBlkError = 0x0B0;
constexpr unsigned kToAxi = 0;
constexpr unsigned kFromAxi = 1;
constexpr uint32_t kBlockBytes = 1024;
constexpr uint32_t kBeatBytes = 16;
constexpr uint64_t kLimit = 20000;
constexpr uint32_t kLocal = 0x2000;
constexpr unsigned kHeldAfterReset = 40;

int issue(Tb &tb, unsigned kind, uint32_t local, uint64_t far) {
  uint64_t bits = (uint64_t)kind << 62 | (uint64_t)(local >> 10) << 48 | (far & 0xFFFFFFFFFFFFull);
  uint32_t tag = tb.reg_read(kRegBlkStatus) & 0xF;
  tb.reg_write(kRegBlkCmdLo, (uint32_t)bits);
  if (tb.reg_write(kRegBlkCmdHi, (uint32_t)(bits >> 32)) != kRespOkay) {
    tb.error("orphan beat: block command refused");
    return -1;
  }
  return (int)tag;
}

bool run(Tb &tb, unsigned kind, uint32_t local, uint64_t far, const char *what) {
  int tag = issue(tb, kind, local, far);
  uint64_t start = tb.cycle;
  while (tag >= 0 && tb.cycle - start < kLimit && !tb.watchdog_fired) {
    if ((tb.reg_read(kRegBlkDone) >> tag) & 1) {
      if ((tb.reg_read(kRegBlkError) >> tag) & 1) {
        tb.error("orphan beat: %s failed", what);
        return false;
      }
      return true;
    }
    for (int i = 0; i < 8; i++) tb.step();
  }
  tb.error("orphan beat: %s never completed", what);
  return false;
}

std::vector<uint8_t> axi_bytes(Tb &tb, uint64_t addr) {
  std::vector<uint8_t> out;
  for (uint32_t i = 0; i < kBlockBytes; i++) out.push_back(tb.axi.peek(addr + i));
  return out;
}

std::vector<uint8_t> fill(Tb &tb, uint64_t addr) {
  for (uint32_t i = 0; i < kBlockBytes; i++) tb.axi.poke(addr + i, (uint8_t)tb.rng());
  return axi_bytes(tb, addr);
}

bool settle(Tb &tb, const char *what) {
  bool ok = tb.run_until([&] { return tb.axi.idle(); }, kLimit, what);
  for (int i = 0; i < 64; i++) tb.step();
  uint64_t start = tb.cycle;
  while (((tb.reg_read(kRegBlkStatus) >> 8) & 1) && tb.cycle - start < kLimit && !tb.watchdog_fired)
    for (int i = 0; i < 16; i++) tb.step();
  if ((tb.reg_read(kRegBlkStatus) >> 8) & 1) {
    tb.error("orphan beat: %s: BLK_STATUS stays busy", what);
    ok = false;
  }
  return ok;
}

// The fabric holds off the address of a bank-to-AXI4 move and takes up to `early` write beats
// ahead of it, from `take_at` cycles after the address is first offered. The cluster resets
// from `reset_at` cycles after that offer. The offered address stays up until taken, the burst
// it opens is completed with WSTRB zero, and the taken beats never pair with a later address.
struct Timing {
  unsigned reset_cycles;
  unsigned early;
  unsigned take_at;
  unsigned reset_at;
};

void round(Tb &tb, const Timing &t, unsigned index) {
  char what[128];
  snprintf(what, sizeof what, "cluster reset of %u cycles at +%u, up to %u beat%s taken from +%u", t.reset_cycles,
           t.reset_at, t.early, t.early > 1 ? "s" : "", t.take_at);
  const uint64_t source_far = 0x10000000ull + index * 0x100000;
  const uint64_t cut_far = source_far + 0x10000;
  const uint64_t next_far = source_far + 0x20000;
  std::vector<uint8_t> source = fill(tb, source_far);
  if (!run(tb, kFromAxi, kLocal, source_far, "the source block")) return;
  std::vector<uint8_t> cut_old = fill(tb, cut_far);
  std::vector<uint8_t> next_old = fill(tb, next_far);
  uint64_t beats = tb.axi.write_beats, addressed = tb.axi.write_beats_addressed;

  // the timing follows the first cycle in which the address is offered
  tb.axi.hold_aw = true;
  tb.axi.hold_w = true;
  tb.axi.early_beats_max = t.early;
  uint64_t offered_cycle = 0, offered = 0;
  unsigned offered_id = 0, dropped = 0, reset_left = 0;
  bool offered_seen = false, reset_done = false, aw_seen = false;
  uint64_t first_aw = 0, release_cycle = 0;
  unsigned first_id = 0;
  tb.committers.push_back([&] {
    Valp_cluster *d = tb.dut;
    if (!offered_seen && d->o_axi_awvalid) {
      offered_seen = true;
      offered_cycle = tb.cycle + 1;
      offered = d->o_axi_awaddr;
      offered_id = d->o_axi_awid;
    }
    if (!offered_seen) return;
    uint64_t since = tb.cycle + 1 - offered_cycle;
    if (since == t.take_at) tb.axi.hold_w = false;
    if (since == t.reset_at) {
      tb.rst_n = false;
      reset_left = t.reset_cycles;
    } else if (reset_left && --reset_left == 0) {
      tb.rst_n = true;
      reset_done = true;
      release_cycle = tb.cycle + 1;
    }
  });
  tb.samplers.push_back([&] {
    Valp_cluster *d = tb.dut;
    if (offered_seen && !aw_seen && !d->o_axi_awvalid) dropped++;
    if (!aw_seen && d->o_axi_awvalid && d->i_axi_awready) {
      aw_seen = true;
      first_aw = d->o_axi_awaddr;
      first_id = d->o_axi_awid;
    }
  });
  bool started = issue(tb, kToAxi, kLocal, cut_far) >= 0 &&
                 tb.run_until([&] { return reset_done && tb.cycle >= release_cycle + kHeldAfterReset + tb.reset_latency; },
                              4000, "the reset after the address was offered");
  if (!started) {
    tb.committers.pop_back();
    tb.samplers.pop_back();
    tb.rst_n = true;
    return;
  }
  tb.note("orphan beat: %s, address %#" PRIx64 " ID %u, %u beats taken ahead of it", what, offered, offered_id,
          tb.axi.early_beats());
  if (dropped) tb.error("orphan beat: %s: AWVALID low in %u cycles while AWREADY was held low", what, dropped);
  tb.axi.hold_aw = false;
  tb.axi.hold_w = false;
  tb.axi.early_beats_max = ~0u;
  bool settled = settle(tb, what);
  tb.committers.pop_back();
  tb.samplers.pop_back();
  if (!aw_seen)
    tb.error("orphan beat: %s: the offered address was never taken", what);
  else if (first_aw != offered || first_id != offered_id)
    tb.error("orphan beat: %s: first address taken %#" PRIx64 " ID %u, offered %#" PRIx64 " ID %u", what, first_aw,
             first_id, offered, offered_id);
  if (!settled) return;
  if (tb.axi.write_beats - beats != tb.axi.write_beats_addressed - addressed)
    tb.error("orphan beat: %s: %" PRIu64 " write beats taken for addresses of %" PRIu64, what,
             tb.axi.write_beats - beats, tb.axi.write_beats_addressed - addressed);

  // the beats taken ahead of the address and the one offered at the limit carry the move's
  // data, every later beat WSTRB zero
  std::vector<uint8_t> cut = axi_bytes(tb, cut_far);
  for (uint32_t i = 0; i < kBlockBytes; i++) {
    bool may_be_new = i < (t.early + 1) * kBeatBytes;
    if (cut[i] != cut_old[i] && !(may_be_new && cut[i] == source[i])) {
      tb.error("orphan beat: %s: byte %u of the cut block holds %#x, old %#x, move's %#x", what, i, cut[i],
               cut_old[i], source[i]);
      break;
    }
  }

  // a later move writes exactly its own data
  if (!wait_memory(tb)) return;
  std::vector<uint8_t> fresh = fill(tb, source_far + 0x30000);
  if (!run(tb, kFromAxi, kLocal, source_far + 0x30000, "the source block after the reset")) return;
  beats = tb.axi.write_beats;
  addressed = tb.axi.write_beats_addressed;
  if (!run(tb, kToAxi, kLocal, next_far, "the move to AXI4 after the reset")) return;
  settle(tb, what);
  std::vector<uint8_t> next = axi_bytes(tb, next_far);
  for (uint32_t i = 0; i < kBlockBytes; i++)
    if (next[i] != fresh[i]) {
      tb.error("orphan beat: %s: byte %u of the later move holds %#x, expected %#x (old %#x)", what, i, next[i],
               fresh[i], next_old[i]);
      break;
    }
  if (tb.axi.write_beats - beats != tb.axi.write_beats_addressed - addressed)
    tb.error("orphan beat: %s: the later move gave %" PRIu64 " write beats for addresses of %" PRIu64, what,
             tb.axi.write_beats - beats, tb.axi.write_beats_addressed - addressed);
}

int reset_orphan(Tb &tb) {
  reset_all(tb);
  if (tb.reg_read(REG_ID) != kClusterMagic) {
    tb.error("orphan beat: ID does not read back");
    return 1;
  }
  if (!wait_memory(tb)) return 1;
  tb.axi.ready_percent = 100;
  unsigned index = 0;
  for (unsigned cycles : {1u, 16u})
    for (unsigned early : {1u, 3u})
      for (unsigned reset_at : {0u, 1u, 3u})
        for (unsigned take_at : {0u, reset_at + 1})
          if (!tb.watchdog_fired) round(tb, {cycles, early, take_at, reset_at}, index++);
  printf("orphan beat: %u cluster resets with write beats taken ahead of a held address, %" PRIu64
         " bursts written\n",
         index, tb.axi.bursts_written);
  return tb.errors ? 1 : 0;
}

ScenarioRegistration reg_reset_orphan("reset_orphan", reset_orphan);

}  // namespace

}  // namespace alp
