#include <cinttypes>
#include <cstdio>
#include <memory>

#include "alp_scoreboard.h"
#include "alp_tb.h"

namespace alp {

namespace {
constexpr uint32_t kMailboxStep = REG_MAILBOX + 4 * 20;
constexpr uint32_t kMailboxGo = REG_MAILBOX + 4 * 21;
constexpr uint32_t kMailboxOffset = REG_MAILBOX + 4 * 22;
constexpr uint32_t kCleanWindowWord = 0x7A6E0001;
constexpr unsigned kHomeSlice = 5;
constexpr unsigned kSteps = 3;

struct Step {
  unsigned number = 0;
  unsigned slice = 0;
  unsigned set = 0;
  unsigned way = 0;
  uint16_t copy = 0;
};

struct TagParity {
  uint32_t offset = 0;
  unsigned requested = 0;
  unsigned phase = 0;
  unsigned done = 0;
  LiteOpP op;
  Step step;
  std::vector<uint32_t> written_back;
};

// the way of a slice whose two tag copies name the line; the tag sits in the low nine bits
// of an entry or above a parity bit, so both are tried
bool find_line(Tb &tb, uint32_t offset, Step &step) {
  unsigned set = (offset >> 6) % tags::kSets;
  uint16_t tag = (offset >> 12) & 0x1FF;
  unsigned found = 0;
  for (unsigned s = 0; s < tags::slices(); s++) {
    for (unsigned w = 0; w < tags::kWays; w++) {
      tags::Entry e = tags::entry(s, set, w);
      bool named = (e.copy[0] & 0x1FF) == tag || ((e.copy[0] >> 1) & 0x1FF) == tag;
      if (!e.valid || e.copy[0] != e.copy[1] || !named) continue;
      step.slice = s;
      step.set = set;
      step.way = w;
      step.copy = e.copy[0];
      found++;
    }
  }
  if (found != 1) {
    tb.error("tag parity: line at %#x found in %u ways of set %u, expected one", offset, found, set);
    return false;
  }
  return true;
}

void inject(Tb &tb, TagParity &t) {
  Step &s = t.step;
  s.number = t.requested;
  if (!find_line(tb, t.offset, s)) {
    t.phase = 2;
    return;
  }
  tags::Entry e = tags::entry(s.slice, s.set, s.way);
  bool want_dirty = s.number != 1;
  if (e.dirty != want_dirty)
    tb.error("tag parity: step %u finds the line %s, expected %s", s.number, e.dirty ? "dirty" : "clean",
             want_dirty ? "dirty" : "clean");
  tb.note("tag parity: step %u, line %#x in %s set %u way %u, tag entry %#x", s.number, t.offset,
          tags::slice_path(s.slice).c_str(), s.set, s.way, s.copy);
  switch (s.number) {
    case 1:
      tags::flip(s.slice, s.set, s.way, 0, 3);
      t.op = tb.lite.write(kWindowBit | t.offset, kCleanWindowWord);
      t.phase = 1;
      return;
    case 2:
      tags::flip(s.slice, s.set, s.way, 1, 3);
      // a write-back through the broken copy would land where a flipped tag bit points
      t.written_back = {(t.offset ^ (1u << 14)) + 8, (t.offset ^ (1u << 15)) + 8};
      break;
    default:
      tags::flip(s.slice, s.set, s.way, 0, 1);
      tags::flip(s.slice, s.set, s.way, 1, 2);
      scoreboard::tag_lost(0, kHomeSlice, t.offset);
      break;
  }
  t.phase = 2;
}

// the harness answers each step of the program in its mailboxes
void advance(Tb &tb, TagParity &t) {
  if (t.requested == 0 || t.requested == t.done) return;
  if (t.phase == 0) {
    inject(tb, t);
  } else if (t.phase == 1) {
    if (!t.op->done) return;
    if (t.op->resp != kRespOkay) tb.error("tag parity: window write at %#x answered %u", t.offset, t.op->resp);
    t.phase = 2;
  } else {
    tags::Entry e = tags::entry(t.step.slice, t.step.set, t.step.way);
    if (e.flip_waiting) return;
    tb.lite.write(kMailboxGo, t.requested);
    t.done = t.requested;
    t.phase = 0;
  }
}

int corner_tagpar(Tb &tb) {
  auto t = std::make_shared<TagParity>();
  scoreboard::set_ctrl_watch([t](const scoreboard::CtrlWrite &w) {
    if (w.reg == kMailboxOffset) t->offset = w.value;
    if (w.reg == kMailboxStep) t->requested = w.value;
  });
  tb.committers.push_back([&tb, t] { advance(tb, *t); });
  tb.before_start.push_back([&tb] {
    if (tags::slices() != tb.cfg.slices) tb.error("tag parity: %u slice tag backdoors, expected %u", tags::slices(),
                                                  tb.cfg.slices);
    tb.reg_write(REG_ERR_TAG, 0);
    tb.reg_write(REG_ERR_UNCORRECTED, 0);
  });
  int rc = scenario_run(tb);

  uint32_t tag_errors = tb.reg_read(REG_ERR_TAG);
  uint32_t uncorrected = tb.reg_read(REG_ERR_UNCORRECTED);
  uint32_t corrected = tb.reg_read(REG_ERR_CORRECTED);
  printf("tag parity: %u of %u steps, ERR_TAG %u, ERR_UNCORRECTED %u, ERR_CORRECTED %u\n", t->done, kSteps,
         tag_errors, uncorrected, corrected);
  if (t->done != kSteps) tb.error("tag parity: the program asked for %u of %u steps", t->done, kSteps);
  if (tag_errors < kSteps) tb.error("ERR_TAG reads %u after %u tag errors", tag_errors, kSteps);
  if (uncorrected != 1) tb.error("ERR_UNCORRECTED reads %u, expected 1", uncorrected);
  if (corrected != 0) tb.error("ERR_CORRECTED reads %u, expected 0", corrected);

  // the scoreboard holds these reads against the model, which never saw the line there
  for (uint32_t offset : t->written_back) {
    uint32_t resp;
    uint32_t v = tb.window_read(offset, &resp);
    tb.note("tag parity: word at %#x reads %#x after the write-back", offset, v);
  }
  scoreboard::set_ctrl_watch(nullptr);
  return rc || tb.errors ? 1 : 0;
}

ScenarioRegistration tagpar_registration("corner_tagpar", corner_tagpar);

}  // namespace

}  // namespace alp
