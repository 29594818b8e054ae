#include <cinttypes>
#include <cstdio>

#include "alp_tb.h"

namespace alp {

namespace {

constexpr uint64_t kResponseLimit = 4000;
constexpr int kEarliest = -4;
constexpr int kLatestPastLatency = 5;
constexpr uint32_t kWindowWords = 0x1000;

struct Pulse {
  unsigned length;
  int offset;
};

// what one round saw, by where the write was accepted against the units' reset
struct Tally {
  unsigned before = 0;
  unsigned in_pulse = 0;
  unsigned in_latency = 0;
  unsigned after = 0;
};

// A transfer is presented at `offset` cycles from the first cycle of i_rst_n low, and i_rst_n is
// low for `length` cycles. The units see the reset from cycle reset_latency on. A transfer
// accepted before they leave reset is answered SLVERR, unless its OKAY was already shown, and
// one accepted after completes. A write presented in the first cycle out of reset follows.
// Kinds: 0 a MAILBOX write, 1 a window write, 2 a window read.
void round(Tb &tb, const Pulse &p, unsigned kind, unsigned index, Tally &tally) {
  const unsigned slot = 8 + index % 8;
  const uint32_t addr = kind == 0 ? REG_MAILBOX + 4 * slot : kWindowBit | (kWindowWords + 4 * slot);
  const uint32_t value = 0xA5000000u | index << 8 | p.length;
  const uint32_t follow_value = 0x5A000000u | index;
  const uint64_t start = tb.cycle + 8;
  const uint64_t unit_reset = start + tb.reset_latency;
  const uint64_t unit_release = unit_reset + p.length;
  const int64_t present = (int64_t)start + p.offset;
  if (!tb.lite.idle()) tb.error("reset pulse: the driver is busy before round %u", index);

  unsigned saved_delay = tb.lite.valid_delay_max;
  tb.lite.valid_delay_max = 0;
  LiteOpP op, follow;
  uint64_t follow_presented = 0;
  while (tb.cycle < unit_release + 2 || !op) {
    if ((int64_t)tb.cycle == present) op = kind == 2 ? tb.lite.read(addr) : tb.lite.write(addr, value);
    if (tb.cycle == unit_release) {
      follow = tb.lite.write(REG_MAILBOX + 4 * (slot + 8), follow_value);
      follow_presented = tb.cycle;
    }
    tb.rst_n = !(tb.cycle >= start && tb.cycle < start + p.length);
    tb.step();
  }
  tb.rst_n = true;
  tb.lite.valid_delay_max = saved_delay;

  bool done = tb.run_until([&] { return op->done && follow->done; }, kResponseLimit, "the transfers of a round");
  LiteOpP check = tb.lite.read(addr);
  LiteOpP check_follow = tb.lite.read(REG_MAILBOX + 4 * (slot + 8));
  tb.run_until([&] { return tb.lite.idle(); }, kResponseLimit, "the read-back of a round");
  static const char *kinds[] = {"register write", "window write", "window read"};
  char where[112];
  snprintf(where, sizeof where, "reset pulse of %u cycles, %s at %+d", p.length, kinds[kind], p.offset);
  if (!done) {
    tb.error("%s: accepted transfer without a response (%s, follow %s)", where,
             op->accepted ? "accepted" : "not accepted", follow->accepted ? "accepted" : "not accepted");
    return;
  }

  // the transfer of the round; memory and registers are cleared by every reset
  uint64_t at = op->accept_cycle;
  int64_t rel = (int64_t)(at - start);
  bool before = at < unit_reset;
  if (at >= unit_reset && at < unit_release)
    tb.error("%s: accepted in cycle %+" PRId64 " while the units were in reset", where, rel);
  if (before) {
    if (op->shown_cycle > unit_reset && op->resp != kRespSlverr)
      tb.error("%s: accepted in cycle %+" PRId64 " before the reset, answered %u, expected SLVERR", where, rel,
               op->resp);
    if (kind == 2 && op->resp == kRespSlverr && op->rdata != 0)
      tb.error("%s: SLVERR with read data %#x", where, op->rdata);
    if (kind != 2 && check->rdata != 0)
      tb.error("%s: %#x reads %#x after the reset, expected 0", where, addr, check->rdata);
    if (at < start)
      tally.before++;
    else if (at < start + p.length)
      tally.in_pulse++;
    else
      tally.in_latency++;
  } else {
    tally.after++;
    uint32_t want = kind == 2 ? 0 : value;
    if (op->resp != kRespOkay || (kind == 2 && op->rdata != 0))
      tb.error("%s: accepted in cycle %+" PRId64 " after the reset, answered %u with %#x", where, rel, op->resp,
               op->rdata);
    if (check->rdata != want) tb.error("%s: %#x reads %#x, expected %#x", where, addr, check->rdata, want);
  }

  // the write presented in the first cycle out of reset
  if (follow->resp != kRespOkay || check_follow->rdata != follow_value)
    tb.error("%s: first write after the reset answered %u, MAILBOX[%u] reads %#x, expected %#x", where, follow->resp,
             slot + 8, check_follow->rdata, follow_value);
  if (follow->accept_cycle < unit_release)
    tb.error("%s: first write after the reset accepted %" PRIu64 " cycles before the units left reset", where,
             unit_release - follow->accept_cycle);
  if (op->done_cycle < follow_presented && follow->accept_cycle > follow_presented)
    tb.error("%s: first write after the reset presented in cycle %+" PRId64 " and accepted only in %+" PRId64, where,
             (int64_t)(follow_presented - start), (int64_t)(follow->accept_cycle - start));
  if (check->resp != kRespOkay || check_follow->resp != kRespOkay)
    tb.error("%s: read-back answered %u and %u", where, check->resp, check_follow->resp);
}

int reset_pulse(Tb &tb) {
  reset_all(tb);
  uint32_t resp;
  if (tb.reg_read(REG_ID, &resp) != kClusterMagic || resp != kRespOkay) {
    tb.error("reset pulse: ID does not read back");
    return 1;
  }
  tb.note("reset pulse: reset latency %u cycles", tb.reset_latency);

  // a one-cycle pulse at every offset from before it to after the latency, then longer ones
  std::vector<Pulse> pulses;
  int latest = (int)tb.reset_latency + kLatestPastLatency;
  for (unsigned repeat = 0; repeat < 2; repeat++)
    for (int offset = kEarliest; offset <= latest; offset++) pulses.push_back({1, offset});
  size_t short_pulses = pulses.size();
  for (unsigned length : {2u, 16u})
    for (int offset = kEarliest; offset <= latest + (int)length; offset++) pulses.push_back({length, offset});

  // the longer pulses with register writes alone, because window transfers wait for the sweep
  Tally tally;
  unsigned index = 0;
  for (size_t i = 0; i < pulses.size(); i++)
    for (unsigned kind = 0; kind < (i < short_pulses ? 3u : 1u) && !tb.watchdog_fired; kind++)
      round(tb, pulses[i], kind, index++, tally);

  // a read after the last pulse reaches the ID register
  uint32_t id = tb.reg_read(REG_ID, &resp);
  if (id != kClusterMagic || resp != kRespOkay) tb.error("reset pulse: ID reads %#x resp %u at the end", id, resp);
  printf("reset pulse: %u rounds, transfers accepted before the pulse %u, in it %u, after it within the latency %u, "
         "after the reset %u\n",
         index, tally.before, tally.in_pulse, tally.in_latency, tally.after);
  if (!tally.before || !tally.after)
    tb.error("reset pulse: the rounds did not place transfers both before and after the reset");
  return tb.errors ? 1 : 0;
}

ScenarioRegistration reg_reset_pulse("reset_pulse", reset_pulse);

}  // namespace

}  // namespace alp
