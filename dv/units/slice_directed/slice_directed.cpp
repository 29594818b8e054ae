#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <string>
#include <vector>

#include "slice_tb.h"
#include "verilated.h"

namespace {

constexpr int OWN = 1;      // a thread of the own quad of slice 0
constexpr int REMOTE = 9;   // a thread of quad 2
constexpr int MESH = 0x23;  // a remote request table entry

uint32_t line_addr(int tag, int set, int word = 0) {
  return (uint32_t(tag) << 12) | (uint32_t(set) << 6) | (uint32_t(word) << 3);
}

Req mk(int op, int src, uint32_t addr, uint64_t data = 0, int size = 3) {
  Req r;
  r.op = op;
  r.src = src;
  r.addr = addr;
  r.wdata = data;
  r.size = size;
  return r;
}

Req reg_write(int offset, uint64_t data) {
  Req r = mk(STORE, OWN, uint32_t(offset), data, 3);
  r.space = SLICE_REG;
  return r;
}

Req scratch(int op, int way, int byte, uint64_t data = 0, int size = 3) {
  Req r = mk(op, OWN, (uint32_t(way) << 12) | uint32_t(byte), data, size);
  r.space = SCRATCH;
  return r;
}

// fill ways 0..n-1 of a set in order: an invalid way is taken lowest first
void fill_set(SliceTb &tb, int set, int first_tag, int n, bool dirty) {
  for (int i = 0; i < n; i++) {
    uint32_t a = line_addr(first_tag + i, set);
    tb.preload_line(a);
    tb.issue(mk(dirty ? STORE : LOAD, OWN, a, 0x1111000000000000ull + i));
  }
  tb.drain();
}

void partition(SliceTb &tb, int k) {
  int id = tb.issue(reg_write(0x000, k));
  tb.drain();
  tb.expect_true(tb.result(id).done, "partition write not acknowledged");
  tb.k_scratch = k;
}

// -------- tests --------

void t_hit_miss_sizes(SliceTb &tb) {
  uint32_t a = line_addr(3, 5);
  tb.preload_line(a);
  tb.issue(mk(LOAD, OWN, a));
  tb.drain();
  for (int size = 0; size < 4; size++) {
    for (int off = 0; off < 8; off += (1 << size)) {
      tb.issue(mk(STORE, OWN, a + 8 + off, 0xA5C3F00F12345678ull + off, size));
      tb.issue(mk(LOAD, OWN, a + 8 + off, 0, size));
    }
  }
  tb.drain();
  // hit latency: answered in the second cycle after the handshake
  int id = tb.issue(mk(LOAD, OWN, a + 16));
  tb.drain();
  const Expect &e = tb.result(id);
  tb.expect_true(e.rsp_cycle - e.accept_cycle == 2, "local hit not answered two cycles after acceptance");
  // a cold miss with a two-cycle memory is answered from the fill
  tb.mem_delay_min = tb.mem_delay_max = 2;
  uint32_t m = line_addr(4, 6);
  tb.preload_line(m);
  tb.preload_line(line_addr(5, 6));
  id = tb.issue(mk(LOAD, OWN, m + 8));
  tb.drain();
  int id2 = tb.issue(mk(LOAD, REMOTE, line_addr(5, 6) + 40));
  tb.drain();
  tb.mem_delay_max = 6;
  uint64_t lat0 = tb.result(id).rsp_cycle - tb.result(id).accept_cycle;
  uint64_t lat1 = tb.result(id2).rsp_cycle - tb.result(id2).accept_cycle;
  tb.stats["miss latency, first half"] = lat0;
  tb.stats["miss latency, second half"] = lat1;
  tb.expect_true(lat0 <= 9 && lat1 <= 10, "miss not answered from the fill within 9 and 10 cycles");
}

void t_store_load_same_row(SliceTb &tb) {
  uint32_t a = line_addr(7, 9);
  tb.preload_line(a);
  tb.issue(mk(LOAD, OWN, a));
  tb.drain();
  tb.issue(mk(STORE, OWN, a, 0x1));
  tb.issue(mk(LOAD, OWN, a));
  tb.issue(mk(STORE, REMOTE, a + 8, 0x2));
  tb.issue(mk(STORE, OWN, a + 8, 0x3, 2));
  tb.issue(mk(LOAD, REMOTE, a + 8));
  tb.issue(mk(STORE, OWN, a + 2, 0xBEEF, 1));
  tb.issue(mk(STORE, OWN, a + 4, 0xCAFE, 1));
  tb.issue(mk(LOAD, OWN, a));
  Req amo = mk(AMO, OWN, a + 16, 5);
  amo.amo = ADD;
  tb.issue(amo);
  tb.issue(mk(LOAD, OWN, a + 16));
  tb.issue(amo);
  tb.issue(amo);
  tb.issue(mk(LOAD, REMOTE, a + 16));
  tb.issue(mk(LOAD, REMOTE, a + 40));
  tb.drain();
}

void t_one_request_a_cycle(SliceTb &tb) {
  std::vector<uint32_t> lines;
  for (int i = 0; i < 8; i++) {
    uint32_t a = line_addr(20 + i, 10 + i);
    tb.preload_line(a);
    tb.issue(mk(LOAD, OWN, a));
    lines.push_back(a);
  }
  tb.drain();
  uint64_t first = 0, last = 0;
  for (int i = 0; i < 248; i++) {
    int src = 1 + (i % 31);
    uint32_t a = lines[i % 8] + 8 * (i % 7);
    int id = tb.issue(mk((i & 1) ? STORE : LOAD, src, a, uint64_t(i) * 77));
    if (i == 0) first = tb.result(id).accept_cycle;
    last = tb.result(id).accept_cycle;
  }
  tb.expect_true(last - first == 247, "hits and stores were not accepted one a cycle");
  int id = tb.issue(mk(LOAD, 0, lines[0]));
  tb.drain();
  tb.expect_true(tb.result(id).rsp_cycle - tb.result(id).accept_cycle == 2, "32nd thread delayed");
}

void t_ecc_in_lookup(SliceTb &tb) {
  uint32_t a = line_addr(40, 12);
  tb.preload_line(a);
  tb.bank_flip(a + 8, 17);
  int c0 = tb.corrected;
  int id = tb.issue(mk(LOAD, OWN, a + 8));
  tb.drain();
  tb.expect_true(tb.corrected == c0 + 1, "single-bit error on fill not counted once");
  // poisoned store, then a load finds poison through the lookup without a new count
  Req p = mk(STORE, OWN, a + 16, 0x55);
  p.wpoison = true;
  tb.issue(p);
  int u0 = tb.uncorrected;
  id = tb.issue(mk(LOAD, OWN, a + 16));
  tb.issue(mk(LOAD, OWN, a + 8));
  tb.drain();
  tb.expect_true(tb.uncorrected == u0, "poison read back was counted");
  tb.expect_true(tb.corrected == c0 + 1, "corrected word counted again");
  tb.expect_true(tb.result(id).rsp_cycle - tb.result(id).accept_cycle == 2, "lookup with ECC not in two cycles");
}

void t_tag_parity(SliceTb &tb) {
  int set = 14;
  // clean line, copy A fails: refetched, counted
  uint32_t a = line_addr(50, set);
  tb.preload_line(a);
  tb.issue(mk(LOAD, OWN, a));
  tb.drain();
  int t0 = tb.tag_errors;
  tb.tag_flip(set, 0, 0, 3);
  tb.issue(mk(LOAD, OWN, a + 8));
  tb.drain();
  tb.expect_true(tb.tag_errors == t0 + 1, "tag error on a clean line not reported");
  // dirty line, copy B fails: written back from copy A and refetched
  tb.issue(mk(STORE, OWN, a + 24, 0xD1D1));
  tb.drain();
  int way = -1;
  for (int w = 0; w < 8; w++)
    if (tb.tag_valid(set, w) && tb.tag_dirty(set, w)) way = w;
  tb.expect_true(way >= 0, "dirty line not found");
  if (way < 0) return;
  tb.tag_flip(set, way, 1, 5);
  tb.issue(mk(LOAD, OWN, a + 24));
  tb.drain();
  tb.expect_true(tb.bank_matches(a), "dirty line with a tag error not written back");
  // dirty line, both copies fail: the line is lost and the access poisoned
  tb.issue(mk(STORE, OWN, a + 32, 0xE2E2));
  tb.drain();
  way = -1;
  for (int w = 0; w < 8; w++)
    if (tb.tag_valid(set, w) && tb.tag_dirty(set, w)) way = w;
  if (way < 0) {
    tb.fail("dirty line not found");
    return;
  }
  tb.tag_flip(set, way, 0, 1);
  tb.tag_flip(set, way, 1, 2);
  int u0 = tb.uncorrected;
  Req probe = mk(LOAD, OWN, line_addr(51, set));
  tb.preload_line(probe.addr);
  // the access that finds the lost line is answered with poison
  tb.poison_next = true;
  tb.issue(probe);
  tb.drain();
  tb.forget_line(a);
  tb.expect_true(tb.uncorrected == u0 + 1, "lost dirty line not counted");
  tb.issue(mk(LOAD, OWN, a + 32));
  tb.issue(probe);
  tb.drain();
}

void t_repartition_dirty_way(SliceTb &tb) {
  int set = 20;
  fill_set(tb, set, 100, 8, true);
  uint32_t in7 = line_addr(107, set);
  tb.issue(mk(STORE, OWN, in7 + 8, 0x7777));
  partition(tb, 1);
  tb.expect_true(tb.bank_matches(in7), "dirty line of a taken way not written back");
  tb.issue(mk(LOAD, OWN, in7 + 8));
  tb.issue(scratch(STORE, 7, 64 * set + 8, 0xABC));
  tb.issue(scratch(LOAD, 7, 64 * set + 8));
  tb.issue(scratch(STORE, 6, 64 * set + 8, 0xDEF));
  tb.drain();
  // lowering k: an access right behind the write is already stale
  tb.issue(reg_write(0x000, 0));
  tb.k_scratch = 0;
  tb.issue(scratch(STORE, 7, 64 * set, 0x1));
  tb.issue(scratch(LOAD, 7, 64 * set));
  tb.drain();
}

void t_ack_after_bank_write(SliceTb &tb) {
  // four dirty lines in bank 7, acknowledgments held back
  std::vector<uint32_t> lines;
  for (int i = 0; i < 4; i++) {
    uint32_t a = line_addr(200 + i * 8 + 7 - ((200 + i * 8) & 7), 63);
    a = (a & ~0x1C0u) | (7u << 6) | (uint32_t(i) << 9);
    tb.preload_line(a);
    tb.issue(mk(STORE, OWN, a, 0xF00 + i));
    lines.push_back(a);
  }
  tb.drain();
  tb.hold_writes = true;
  int id = tb.issue(reg_write(0x008, 1));
  tb.idle(400);
  tb.expect_true(!tb.result(id).done, "FLUSH acknowledged before the bank wrote its lines");
  tb.hold_writes = false;
  tb.drain();
  tb.expect_true(tb.result(id).done, "FLUSH never acknowledged");
  uint64_t last_ack = 0;
  for (uint32_t a : lines) {
    tb.expect_true(tb.bank_matches(a), "flushed line not in the bank");
    last_ack = std::max(last_ack, tb.last_write_ack[a >> 6]);
  }
  tb.expect_true(tb.result(id).rsp_cycle > last_ack, "FLUSH answered before the last write acknowledgment");

  // cbo.clean and cbo.flush of a dirty line
  for (int op : {CBO_CLEAN, CBO_FLUSH}) {
    uint32_t a = lines[0];
    tb.issue(mk(STORE, REMOTE, a + 8, 0x5150 + op));
    tb.drain();
    tb.hold_writes = true;
    id = tb.issue(mk(op, REMOTE, a));
    tb.idle(200);
    tb.expect_true(!tb.result(id).done, "cbo acknowledged before the bank write");
    tb.hold_writes = false;
    tb.drain();
    tb.expect_true(tb.bank_matches(a), "cbo line not in the bank");
  }

  // a cbo.flush that finds its line already in the victim buffer
  int set = 30;
  fill_set(tb, set, 300, 8, true);
  tb.hold_writes = true;
  uint32_t newline = line_addr(320, set);
  tb.preload_line(newline);
  tb.issue(mk(LOAD, OWN, newline));
  tb.idle(30);
  uint32_t victim = line_addr(300, set);
  id = tb.issue(mk(CBO_FLUSH, OWN, victim));
  tb.idle(200);
  tb.expect_true(!tb.result(id).done, "cbo.flush of a line in the victim buffer answered before the bank write");
  tb.hold_writes = false;
  tb.drain();
  tb.expect_true(tb.result(id).done, "cbo.flush never answered");
  tb.expect_true(tb.result(id).rsp_cycle > tb.last_write_ack[victim >> 6], "cbo.flush answered early");
  tb.expect_true(tb.bank_matches(victim), "victim line not in the bank");
}

void t_write_back_order(SliceTb &tb) {
  // two write-backs of one line in the victim buffer, the newer in a lower entry
  uint32_t other = line_addr(40, 12);
  uint32_t a = line_addr(41, 13);
  tb.preload_line(other);
  tb.preload_line(a);
  tb.issue(mk(STORE, OWN, other, 0x0123));
  tb.issue(mk(STORE, OWN, a + 16, 0x24));
  tb.issue(mk(STORE, OWN, a + 40, 0x12));
  tb.drain();

  // entry 0 stays busy while its acknowledgments are held
  tb.hold_writes = true;
  int keep = tb.issue(mk(CBO_CLEAN, OWN, other));
  tb.idle(20);

  // stall the port: entry 1 takes the old data of the line
  tb.mreq_ready_pct = 0;
  int first = tb.issue(mk(CBO_CLEAN, REMOTE, a));
  tb.idle(10);
  tb.issue(mk(STORE, OWN, a + 16, 0xD5D6ACFE, 2));
  tb.issue(mk(STORE, OWN, a + 40, 0xBA34BE6E));
  tb.idle(10);

  // entry 0 is freed and takes the new data
  tb.hold_writes = false;
  tb.idle(20);
  tb.expect_true(tb.result(keep).done, "cbo.clean of the other line not answered");
  int second = tb.issue(mk(CBO_CLEAN, MESH, a));
  tb.idle(10);
  tb.expect_true(tb.top->rootp->alp_slice__DOT__vb_held == 0x3, "line not held twice in the victim buffer");
  tb.mreq_ready_pct = 100;
  tb.drain();
  tb.expect_true(tb.result(first).done && tb.result(second).done, "cbo.clean not answered");
  tb.expect_true(tb.bank_matches(a), "older write-back overwrote the newer one in the bank");

  // a refetch must return the stored word
  tb.issue(mk(CBO_FLUSH, OWN, a));
  tb.drain();
  Req amo = mk(AMO, MESH, a + 16, 0x2C);
  amo.amo = OR;
  tb.issue(amo);
  tb.issue(mk(LOAD, REMOTE, a + 16));
  tb.issue(mk(LOAD, REMOTE, a + 40));
  tb.drain();
}

void t_scratch_zeroed(SliceTb &tb) {
  partition(tb, 3);
  for (int way = 5; way < 8; way++) {
    for (int i = 0; i < 16; i++) {
      int byte = int((tb.rng() % 512) * 8);
      tb.issue(scratch(LOAD, way, byte));
    }
  }
  tb.drain();
  tb.issue(scratch(STORE, 5, 0x100, 0x1234, 2));
  tb.issue(scratch(LOAD, 5, 0x100, 0, 3));
  tb.issue(scratch(STORE, 4, 0x100, 0x1234, 2));
  tb.issue(scratch(LOAD, 4, 0x100));
  Req amo = scratch(AMO, 6, 0x40, 3, 3);
  amo.amo = ADD;
  tb.issue(amo);
  tb.issue(amo);
  tb.issue(scratch(LOAD, 6, 0x40));
  tb.drain();
  partition(tb, 0);
}

void t_scratch_scrub(SliceTb &tb) {
  // a single-bit error in a scratchpad word is corrected, written back and counted once
  partition(tb, 2);
  int way = 7, byte = 0x148;
  int row = ((byte >> 6) << 1) | ((byte >> 5) & 1);
  int word = (byte >> 3) & 3;
  tb.issue(scratch(STORE, way, byte, 0x0123456789ABCDEFull));
  tb.drain();
  uint64_t clean[5];
  for (int c = 0; c < 5; c++) clean[c] = tb.ram_read(way, row, c);
  tb.ram_flip(way, row, word * 72 + 13);
  int c0 = tb.corrected;
  int u0 = tb.uncorrected;
  tb.issue(scratch(LOAD, way, byte));
  tb.drain();
  tb.expect_true(tb.corrected == c0 + 1, "single-bit scratchpad error not counted");
  bool scrubbed = true;
  for (int c = 0; c < 5; c++) scrubbed = scrubbed && tb.ram_read(way, row, c) == clean[c];
  tb.expect_true(scrubbed, "corrected scratchpad word not written back");
  tb.issue(scratch(LOAD, way, byte));
  tb.drain();
  tb.expect_true(tb.corrected == c0 + 1, "scrubbed scratchpad word counted again");
  tb.expect_true(tb.uncorrected == u0, "single-bit scratchpad error counted as uncorrectable");
  partition(tb, 0);
}

void t_cx_order_rq(SliceTb &tb) {
  tb.mem_delay_min = tb.mem_delay_max = 80;
  for (int i = 0; i < 8; i++) {
    uint32_t a = line_addr(400 + i, 40 + i);
    tb.preload_line(a);
    tb.issue(mk(LOAD, 2, a));
  }
  uint32_t l = line_addr(420, 50);
  tb.preload_line(l);
  tb.issue(mk(STORE, REMOTE, l, 1));
  tb.issue(mk(LOAD, REMOTE, l));
  tb.issue(mk(STORE, REMOTE, l, 2));
  tb.issue(mk(STORE, OWN, l, 3));
  tb.issue(mk(LOAD, REMOTE, l));
  tb.mem_delay_min = 2;
  tb.mem_delay_max = 6;
  for (int d = 0; d < 120; d += 7) {
    tb.idle(7);
    tb.issue(mk(STORE, REMOTE, l + 8, uint64_t(d)));
    tb.issue(mk(LOAD, REMOTE, l + 8));
  }
  tb.drain();
}

void t_cx_wait_vb(SliceTb &tb) {
  int set = 33;
  fill_set(tb, set, 500, 8, true);
  tb.hold_writes = true;
  uint32_t n = line_addr(520, set);
  tb.preload_line(n);
  tb.issue(mk(LOAD, OWN, n));
  tb.idle(20);
  // way 0 was the victim: its line is in the victim buffer now
  uint32_t v = line_addr(500, set);
  tb.issue(mk(LOAD, REMOTE, v));
  tb.issue(mk(STORE, OWN, v + 8, 0x99));
  tb.issue(mk(LOAD, OWN, v + 8));
  tb.idle(100);
  tb.hold_writes = false;
  tb.drain();
}

void t_cx_fix_tags(SliceTb &tb) {
  uint32_t a = line_addr(600, 41);
  tb.preload_line(a);
  tb.issue(mk(STORE, OWN, a, 0x42));
  tb.drain();
  tb.issue(mk(CBO_FLUSH, OWN, a));
  tb.issue(mk(LOAD, OWN, a));
  tb.issue(mk(STORE, OWN, a + 8, 0x43));
  tb.issue(mk(CBO_CLEAN, REMOTE, a));
  tb.issue(mk(STORE, OWN, a + 16, 0x44));
  tb.issue(mk(CBO_FLUSH, OWN, a));
  tb.issue(mk(LOAD, REMOTE, a + 16));
  tb.drain();
  tb.issue(mk(CBO_INVAL, OWN, a));
  tb.issue(mk(LOAD, OWN, a + 8));
  tb.drain();
}

void t_cx_mshr_first(SliceTb &tb) {
  for (int d = 0; d < 30; d++) {
    uint32_t l = line_addr(700 + d, 42);
    tb.preload_line(l);
    tb.issue(mk(STORE, REMOTE, l, 1));
    tb.issue(mk(STORE, REMOTE, l, 2));
    tb.idle(d);
    tb.issue(mk(LOAD, REMOTE, l));
    tb.issue(mk(STORE, OWN, l, 3));
    tb.issue(mk(LOAD, REMOTE, l));
    tb.drain();
  }
}

void t_cx_rq_first(SliceTb &tb) {
  for (int d = 0; d < 24; d += 3) {
    tb.mem_delay_min = tb.mem_delay_max = 40;
    for (int i = 0; i < 7; i++) {
      uint32_t a = line_addr(800 + d * 8 + i, i);
      tb.preload_line(a);
      tb.issue(mk(LOAD, 2, a));
    }
    uint32_t l = line_addr(900 + d, 60);
    tb.preload_line(l);
    for (int i = 0; i < 7; i++) tb.issue(mk(STORE, REMOTE, l, uint64_t(i)));
    tb.mem_delay_min = 2;
    tb.mem_delay_max = 6;
    tb.idle(d);
    for (int i = 0; i < 4; i++) {
      tb.issue(mk(LOAD, REMOTE, l));
      tb.issue(mk(STORE, REMOTE, l, uint64_t(100 + i)));
    }
    tb.drain();
  }
}

void t_remote_miss_local_hit(SliceTb &tb) {
  uint32_t l = line_addr(1000, 43);
  tb.preload_line(l);
  tb.issue(mk(LOAD, REMOTE, l));
  tb.issue(mk(STORE, OWN, l, 0x77));
  tb.issue(mk(LOAD, OWN, l));
  tb.issue(mk(LOAD, REMOTE, l));
  tb.drain();
  tb.issue(mk(LOAD, REMOTE, l + 8));
  tb.issue(mk(LOAD, OWN, l + 8));
  tb.drain();
}

void t_repartition_with_misses(SliceTb &tb) {
  for (int set = 0; set < 4; set++) fill_set(tb, set, 1100 + set * 16, 8, true);
  tb.mem_delay_min = 20;
  tb.mem_delay_max = 60;
  for (int i = 0; i < 12; i++) {
    uint32_t a = line_addr(1200 + i, 4 + i);
    tb.preload_line(a);
    tb.issue(mk(i & 1 ? STORE : LOAD, REMOTE, a, uint64_t(i)));
  }
  int id = tb.issue(reg_write(0x000, 2));
  for (int set = 0; set < 4; set++) {
    tb.issue(mk(LOAD, OWN, line_addr(1100 + set * 16 + 7, set)));
    tb.issue(mk(STORE, OWN, line_addr(1100 + set * 16 + 1, set), 0x66));
  }
  tb.drain();
  tb.mem_delay_min = 2;
  tb.mem_delay_max = 6;
  tb.expect_true(tb.result(id).done, "partition not acknowledged");
  tb.k_scratch = 2;
  for (int set = 0; set < 4; set++)
    for (int i = 0; i < 8; i++) tb.issue(mk(LOAD, OWN, line_addr(1100 + set * 16 + i, set)));
  tb.drain();
  partition(tb, 0);
}

// a queued flush removes the line under the replays behind it, which fetch it again
void t_replay_refetch(SliceTb &tb) {
  for (int round = 0; round < 8; round++) {
    tb.mem_delay_min = tb.mem_delay_max = 30;
    uint32_t a = line_addr(2600 + round, 30 + round);
    tb.preload_line(a);
    tb.issue(mk(STORE, REMOTE, a, 0x10 + round));
    tb.issue(mk(LOAD, OWN, a + 8));
    tb.issue(mk(round & 1 ? CBO_INVAL : CBO_FLUSH, REMOTE, a));
    for (int i = 0; i < round % 4; i++) tb.issue(mk(LOAD, OWN, a + 16));
    tb.issue(mk(LOAD, REMOTE, a));
    tb.issue(mk(STORE, OWN, a + 24, 0x20 + round));
    tb.issue(mk(LOAD, OWN, a + 24));
    tb.mem_delay_min = 2;
    tb.mem_delay_max = 6;
    tb.drain();
  }
}

// every word of a line right behind its miss: the queued requests replay back to back
void t_streaming_misses(SliceTb &tb) {
  tb.mem_delay_min = tb.mem_delay_max = 8;
  uint64_t first = 0;
  int last = -1;
  for (int l = 0; l < 32; l++) {
    uint32_t a = line_addr(2400 + l, l);
    tb.preload_line(a);
    for (int w = 0; w < 8; w++) {
      last = tb.issue(mk(LOAD, 1 + (l % 4), a + 8 * w));
      if (l == 0 && w == 0) first = tb.result(last).accept_cycle;
    }
  }
  tb.drain();
  uint64_t span = tb.result(last).rsp_cycle - first;
  tb.stats["256 streaming loads, cycles"] = span;
  tb.expect_true(span < 580, "streaming misses slower than 0.44 requests a cycle");
  tb.mem_delay_max = 6;
  tb.mem_delay_min = 2;
}

// lines of the taken ways turn dirty while the walker is on their sets
void t_walk_abort(SliceTb &tb) {
  for (int set = 0; set < 16; set++) fill_set(tb, set, 2200 + set * 8, 8, false);
  int id = tb.issue(reg_write(0x000, 4));
  tb.idle(3);
  int n = 0;
  while (tb.walker_busy() && n < 4000) {
    int set = tb.walker_set();
    int way = 4 + (n & 3);
    if (set < 16) tb.issue(mk(STORE, OWN, line_addr(2200 + set * 8 + way, set) + 8 * (n % 8), uint64_t(n)));
    else tb.idle(1);
    n++;
  }
  tb.drain();
  tb.expect_true(tb.result(id).done, "partition not acknowledged");
  tb.k_scratch = 4;
  for (int set = 0; set < 16; set++) {
    for (int way = 0; way < 8; way++) {
      uint32_t a = line_addr(2200 + set * 8 + way, set);
      tb.issue(mk(LOAD, REMOTE, a));
      tb.issue(mk(LOAD, REMOTE, a + 40));
    }
  }
  tb.drain();
  partition(tb, 0);
}

void t_lrsc(SliceTb &tb) {
  uint32_t a = line_addr(1300, 44);
  tb.preload_line(a);
  tb.issue(mk(LR, OWN, a));
  tb.issue(mk(SC, OWN, a, 0x10));
  tb.issue(mk(LR, OWN, a));
  tb.issue(mk(STORE, REMOTE, a + 8, 0x20));
  tb.issue(mk(SC, OWN, a, 0x30));
  tb.preload_line(a + 64);
  tb.issue(mk(LOAD, OWN, a + 64));
  tb.drain();
  tb.issue(mk(LR, OWN, a));
  tb.issue(mk(LR, OWN, a + 64));
  tb.issue(mk(SC, OWN, a, 0x40));
  tb.issue(mk(LR, MESH, a, 0, 2));
  tb.issue(mk(SC, MESH, a, 0x50, 2));
  for (int m = 0; m < 5; m++) tb.issue(mk(LR, 0x20 | m, a + 128));
  tb.issue(mk(SC, 0x24, a + 128, 1));
  tb.issue(mk(SC, 0x20, a + 128, 2));
  tb.issue(mk(LR, 0x21, a + 192));
  tb.drain();
  tb.idle(1200);
  tb.issue(mk(SC, 0x21, a + 192, 3));
  tb.issue(mk(SC, 0x22, a + 128, 3));
  tb.drain();
}

void t_poison_fill(SliceTb &tb) {
  uint32_t a = line_addr(1400, 45);
  tb.preload_line(a);
  tb.bank_flip(a + 8, 3);
  tb.bank_flip(a + 8, 40);
  int u0 = tb.uncorrected;
  tb.issue(mk(LOAD, OWN, a + 8));
  tb.issue(mk(LOAD, OWN, a + 8));
  tb.drain();
  tb.expect_true(tb.uncorrected == u0 + 1, "double-bit fill error not counted exactly once");
  tb.issue(mk(STORE, OWN, a + 8, 0xFF, 0));
  Req amo = mk(AMO, OWN, a + 8, 1);
  amo.amo = ADD;
  tb.issue(amo);
  tb.issue(mk(LOAD, OWN, a + 8));
  tb.issue(mk(CBO_FLUSH, OWN, a));
  tb.drain();
  RawWord w = tb.bank_raw(a + 8);
  tb.expect_true(uint8_t(tb.ecc.check(w.data) ^ w.check) == 0xFF, "poison not written back as the poison pattern");
  tb.issue(mk(LOAD, OWN, a + 8));
  tb.drain();
  tb.expect_true(tb.uncorrected == u0 + 1, "refilled poison counted again");
  tb.issue(mk(STORE, OWN, a + 8, 0x1234));
  tb.issue(mk(LOAD, OWN, a + 8));
  tb.drain();
}

void t_error_words_counted(SliceTb &tb) {
  // one fill beat with two corrected words, the other with two uncorrectable words
  uint32_t a = line_addr(1410, 44);
  tb.preload_line(a);
  tb.bank_flip(a + 0, 5);
  tb.bank_flip(a + 24, 60);
  tb.bank_flip(a + 32, 3);
  tb.bank_flip(a + 32, 40);
  tb.bank_flip(a + 48, 9);
  tb.bank_flip(a + 48, 22);
  int c0 = tb.corrected;
  int u0 = tb.uncorrected;
  tb.issue(mk(LOAD, OWN, a + 8));
  tb.drain();
  tb.expect_true(tb.corrected == c0 + 2, "corrected words of one fill beat not counted one by one");
  tb.expect_true(tb.uncorrected == u0 + 2, "uncorrectable words of one fill beat not counted one by one");

  // back-to-back beats of two lines, eight bad words in four cycles
  uint32_t b = line_addr(1411, 45);
  uint32_t c = line_addr(1412, 46);
  tb.preload_line(b);
  tb.preload_line(c);
  for (int w = 0; w < 8; w++) {
    tb.bank_flip(b + 8 * w, 11);
    tb.bank_flip(c + 8 * w, 30 + w);
  }
  c0 = tb.corrected;
  tb.issue(mk(LOAD, OWN, b));
  tb.issue(mk(LOAD, REMOTE, c));
  tb.drain();
  tb.expect_true(tb.corrected == c0 + 16, "corrected words of back-to-back fills not all counted");
}

void t_full_mshr_replay(SliceTb &tb) {
  tb.mem_delay_min = 10;
  tb.mem_delay_max = 50;
  for (int i = 0; i < 24; i++) {
    uint32_t a = line_addr(1500 + i, (i * 5) % 64);
    tb.preload_line(a);
    tb.issue(mk(i % 3 == 0 ? STORE : LOAD, 1 + (i % 20), a + 8 * (i % 8), uint64_t(i)));
    if (i % 4 == 0)
      for (int j = 0; j < 6; j++) tb.issue(mk(j & 1 ? LOAD : STORE, 1 + j, a + 8 * j, uint64_t(j) << 8));
  }
  tb.drain();
  tb.mem_delay_min = 2;
  tb.mem_delay_max = 6;
}

void t_victim_hits(SliceTb &tb) {
  int set = 46;
  fill_set(tb, set, 1600, 8, true);
  tb.write_ack_extra = 60;
  for (int i = 0; i < 8; i++) {
    uint32_t n = line_addr(1620 + i, set);
    tb.preload_line(n);
    tb.issue(mk(LOAD, OWN, n));
    tb.issue(mk(LOAD, REMOTE, line_addr(1600 + i, set) + 8));
    tb.issue(mk(STORE, OWN, line_addr(1600 + i, set) + 16, uint64_t(i)));
  }
  tb.drain();
  tb.write_ack_extra = 0;
}

void t_amo_all(SliceTb &tb) {
  uint32_t a = line_addr(1700, 47);
  tb.preload_line(a);
  for (int pass = 0; pass < 2; pass++) {
    if (pass) tb.issue(mk(CBO_FLUSH, OWN, a));
    for (int op = SWAP; op <= MAXU; op++) {
      for (int size : {2, 3}) {
        for (int off : {0, 4}) {
          if (size == 3 && off) continue;
          Req r = mk(AMO, (op & 1) ? OWN : REMOTE, a + 8 * (op % 8) + off, 0x80000001FFFF0000ull * (op + 1), size);
          r.amo = op;
          tb.issue(r);
          tb.issue(mk(LOAD, OWN, a + 8 * (op % 8)));
        }
      }
    }
  }
  tb.drain();
}

Req amo_req(int src, uint32_t addr, uint64_t data, int op) {
  Req r = mk(AMO, src, addr, data);
  r.amo = op;
  return r;
}

// requests issued back to back: cycles from the first acceptance to the last
int accept_span(SliceTb &tb, const std::vector<Req> &reqs) {
  uint64_t first = 0, last = 0;
  for (size_t i = 0; i < reqs.size(); i++) {
    int id = tb.issue(reqs[i]);
    if (i == 0) first = tb.result(id).accept_cycle;
    last = tb.result(id).accept_cycle;
  }
  return int(last - first + 1);
}

void t_amo_followers(SliceTb &tb) {
  std::vector<uint32_t> lines;
  for (int i = 0; i < 8; i++) {
    uint32_t a = line_addr(2200 + i, 56 + i);
    tb.preload_line(a);
    tb.issue(mk(LOAD, OWN, a));
    lines.push_back(a);
  }
  tb.drain();

  // AMOs to other sets are accepted one a cycle
  uint64_t first = 0, last = 0;
  for (int i = 0; i < 32; i++) {
    int id = tb.issue(amo_req(1 + i % 31, lines[i % 8] + 8 * ((i / 8) % 8), 3 + i, (i & 1) ? SWAP : ADD));
    if (i == 0) first = tb.result(id).accept_cycle;
    last = tb.result(id).accept_cycle;
  }
  tb.stats["32 AMOs to other sets, cycles"] = last - first + 1;
  tb.expect_true(last - first == 31, "AMOs to other sets were not accepted one a cycle");
  tb.drain();

  // AMOs to one word, every kind and both halves, take the new value of the one ahead
  std::vector<Req> series;
  for (int i = 0; i < 18; i++) {
    Req r = amo_req(1 + i, lines[0] + 16, 0x8000000000000001ull * uint64_t(i + 3) + uint64_t(i) * 0x10001, i % 9);
    if (i % 3 == 1) {
      r.size = 2;
      r.addr += 4 * uint32_t(i & 1);
    }
    series.push_back(r);
  }
  tb.expect_true(accept_span(tb, series) == 18, "AMOs to one word were not accepted one a cycle");
  tb.stats["18 AMOs to one word, cycles"] = accept_span(tb, series);
  tb.drain();

  // AMOs to the words of one line, both halves, and to four lines of one set
  series.clear();
  for (int i = 0; i < 16; i++) series.push_back(amo_req(1 + i, lines[1] + 8 * uint32_t((i * 3) % 8), 5 + i, i % 9));
  tb.expect_true(accept_span(tb, series) == 16, "AMOs to one line were not accepted one a cycle");
  std::vector<uint32_t> in_set;
  for (int i = 0; i < 4; i++) {
    uint32_t a = line_addr(2240 + i, 50);
    tb.preload_line(a);
    tb.issue(mk(LOAD, OWN, a));
    in_set.push_back(a);
  }
  tb.drain();
  series.clear();
  for (int i = 0; i < 24; i++) series.push_back(amo_req(1 + i % 31, in_set[i % 4] + 8 * uint32_t(i % 3), 7 + i, (i & 1) ? SWAP : ADD));
  tb.expect_true(accept_span(tb, series) == 24, "AMOs to lines of one set were not accepted one a cycle");
  tb.stats["24 AMOs to four lines of one set, cycles"] = 24;
  tb.drain();

  // loads, LR, stores and SC of those words mixed behind the AMOs
  series.clear();
  uint32_t w = lines[2] + 8;
  series.push_back(mk(LR, REMOTE, w));
  series.push_back(amo_req(OWN, w, 3, ADD));
  series.push_back(mk(LOAD, REMOTE, w));
  series.push_back(mk(LOAD, MESH, w + 4, 0, 2));
  series.push_back(mk(SC, REMOTE, w, 0x55));
  series.push_back(mk(LR, OWN, w + 8));
  series.push_back(amo_req(REMOTE, w, 0xFFFF, XOR));
  series.push_back(mk(STORE, MESH, w + 2, 0xA5, 0));
  series.push_back(amo_req(OWN, w + 4, 0x7FFFFFFF, MAX));
  series.push_back(mk(SC, OWN, w + 8, 0x66));
  series.push_back(mk(LOAD, OWN, w));
  series.push_back(amo_req(MESH, w, 9, SWAP));
  series.push_back(mk(STORE, REMOTE, w, 0x1234));
  series.push_back(amo_req(OWN, w, 1, ADD));
  series.push_back(mk(LR, REMOTE, w));
  series.push_back(mk(SC, REMOTE, w, 0x77));
  series.push_back(amo_req(OWN, w, 2, ADD));
  series.push_back(mk(LOAD, REMOTE, w + 8));
  series.push_back(amo_req(OWN, w - 8, 4, OR));
  series.push_back(mk(STORE, OWN, w + 32, 0x99));
  series.push_back(amo_req(REMOTE, w + 32, 4, MINU));
  series.push_back(mk(LOAD, MESH, w + 32));
  series.push_back(mk(LOAD, OWN, w - 8));
  tb.expect_true(accept_span(tb, series) == int(series.size()),
                 "loads, LR, stores and SC behind AMOs of their words were not accepted one a cycle");
  tb.drain();

  // loads behind AMOs, to other sets and to the AMO's row and word, follow at once
  int a0 = tb.issue(amo_req(OWN, lines[1], 7, ADD));
  int l0 = tb.issue(mk(LOAD, REMOTE, lines[2]));
  tb.expect_true(tb.result(l0).accept_cycle == tb.result(a0).accept_cycle + 1,
                 "load to another set did not follow an AMO at once");
  tb.issue(amo_req(OWN, lines[3] + 8, 9, ADD));
  tb.issue(mk(LOAD, REMOTE, lines[3] + 8));
  int l1 = tb.issue(mk(LOAD, OWN, lines[3] + 24));
  tb.issue(amo_req(REMOTE, lines[4], 11, XOR));
  tb.issue(mk(LOAD, OWN, lines[4]));
  tb.issue(amo_req(MESH, lines[4], 13, ADD));
  tb.issue(mk(LR, OWN, lines[5]));
  tb.issue(amo_req(REMOTE, lines[4], 5, MAXU));
  tb.issue(mk(LOAD, MESH, lines[4]));
  tb.drain();
  tb.stats["load behind AMO to its row, accept to next"] =
      tb.result(l1).accept_cycle - tb.result(l1 - 1).accept_cycle;

  // stores and SC follow at once and write late
  a0 = tb.issue(amo_req(OWN, lines[5] + 8, 21, ADD));
  int s0 = tb.issue(mk(STORE, REMOTE, lines[6], 0xABCD));
  tb.expect_true(tb.result(s0).accept_cycle == tb.result(a0).accept_cycle + 1,
                 "store to another set did not follow an AMO at once");
  tb.issue(mk(STORE, OWN, lines[7] + 8, 0x99, 1));
  tb.issue(mk(LOAD, REMOTE, lines[6]));
  tb.issue(mk(LOAD, OWN, lines[7] + 8));
  tb.issue(amo_req(OWN, lines[6] + 8, 22, ADD));
  tb.issue(mk(STORE, REMOTE, lines[6] + 8, 0x1234, 2));
  tb.issue(mk(LOAD, OWN, lines[6] + 8));
  tb.issue(mk(LR, REMOTE, lines[3]));
  tb.issue(amo_req(OWN, lines[2], 2, ADD));
  tb.issue(mk(SC, REMOTE, lines[3], 0x77));
  tb.issue(mk(STORE, OWN, lines[3] + 8, 0x78));
  tb.issue(mk(LOAD, REMOTE, lines[3]));
  tb.issue(amo_req(REMOTE, lines[7], 1, OR));
  tb.issue(mk(CBO_CLEAN, OWN, lines[7]));
  tb.issue(mk(LOAD, OWN, lines[7]));
  tb.drain();

  // a request parked behind an AMO can still be killed
  tb.issue(amo_req(OWN, lines[1] + 32, 3, ADD));
  tb.issue(mk(STORE, OWN, lines[2] + 32, 0xDEAD), true);
  tb.issue(mk(LOAD, OWN, lines[2] + 32));
  tb.issue(amo_req(OWN, lines[1] + 32, 4, ADD));
  tb.issue(mk(LOAD, OWN, lines[1] + 32), true);
  tb.issue(mk(LOAD, OWN, lines[1] + 40));
  tb.drain();

  // acceptance of AMOs alternating with stores, to other sets
  for (int i = 0; i < 32; i++) {
    uint32_t a = lines[i % 8] + 8 * ((i / 8) % 8);
    int id = tb.issue((i & 1) ? mk(STORE, 1 + i, a, 0x5000 + i) : amo_req(1 + i, a, 1, ADD));
    if (i == 0) first = tb.result(id).accept_cycle;
    last = tb.result(id).accept_cycle;
  }
  tb.stats["16 AMOs and 16 stores to other sets, cycles"] = last - first + 1;
  tb.expect_true(last - first == 31, "AMOs and stores to other sets were not accepted one a cycle");
  tb.drain();
}

// Requests of more sources than an MSHR queue holds, offered every cycle to one line that is
// absent when they start, so that the late ones wait in the replay queue behind a full MSHR
// queue. From 100 cycles after the first answer on, at most 4 cycles of every 200 may close
// the port to a waiting request. The model checks every answer and the final word.
void replay_queue_stream(SliceTb &tb, bool mixed) {
  const uint64_t kSettle = 100, kWindow = 200, kLowMax = 4, kAfterFill = 1500;
  tb.mem_delay_min = tb.mem_delay_max = 20;
  uint32_t a = line_addr(2700 + (mixed ? 1 : 0), 57);
  uint32_t w = a + 8;
  tb.preload_line(a);

  std::vector<uint64_t> accepted;
  std::vector<int> ids;
  int first = -1;
  for (int n = 0;; n++) {
    int src = 1 + n % 31;
    Req r = amo_req(src, w, uint64_t(n) * 0x10001, (n / 4) % 2 ? SWAP : ADD);
    if (mixed) {
      switch (n % 8) {
        case 1: r = mk(LOAD, src, w); break;
        case 2: r = mk(STORE, src, a + 16 + 8 * uint32_t(n % 3), uint64_t(n)); break;
        case 3: r = amo_req(src, w + 4, uint64_t(n), (n % 3) ? XOR : MAXU); r.size = 2; break;
        case 5: r = mk(LOAD, src, a + 40); break;
        case 6: r = mk(STORE, n % 16 ? src : MESH, w, uint64_t(n) << 8); break;
        case 7: r = mk(LOAD, src, w + 2, 0, 1); break;
        default: break;
      }
    }
    int id = tb.issue(r);
    if (first < 0) first = id;
    accepted.push_back(tb.result(id).accept_cycle);
    ids.push_back(id);
    if (tb.result(first).done && tb.cycle > tb.result(first).rsp_cycle + kAfterFill) break;
    if (n > 40000) {
      tb.fail("first request of the stream never answered");
      break;
    }
  }

  // cycles with the port closed to a waiting request, by window after the settle time
  uint64_t settle = tb.result(first).rsp_cycle + kSettle;
  std::vector<uint64_t> low;
  for (size_t i = 1; i < accepted.size(); i++) {
    if (accepted[i - 1] < settle) continue;
    size_t window = size_t((accepted[i] - settle) / kWindow);
    if (low.size() <= window) low.resize(window + 1, 0);
    low[window] += accepted[i] - accepted[i - 1] - 1;
  }
  uint64_t worst = 0;
  for (size_t i = 0; i + 1 < low.size(); i++) worst = std::max(worst, low[i]);
  std::string name = std::string("replay-queue stream") + (mixed ? " mixed" : "");
  tb.stats[name + ", requests"] = accepted.size();
  tb.stats[name + ", worst closed cycles in 200"] = worst;
  char buf[160];
  std::snprintf(buf, sizeof buf, "stream to one line not taken one a cycle after its fill: %lu of %lu cycles closed",
                (unsigned long)worst, (unsigned long)kWindow);
  tb.expect_true(low.size() > 5 && worst <= kLowMax, buf);
  tb.expect_true(tb.top->rootp->alp_slice__DOT__u_mshr__DOT__valid_r == 0, "MSHR of the line kept by the stream");
  tb.drain();
  int missed = 0;
  for (int id : ids)
    if (tb.result(id).accept_cycle >= settle && tb.result(id).missed_seen) missed++;
  tb.expect_true(missed == 0, "answers after the fill and the drain marked missed");

  tb.issue(mk(LOAD, OWN, w));
  tb.issue(mk(LOAD, REMOTE, a + 16));
  tb.issue(mk(CBO_FLUSH, OWN, a));
  tb.drain();
  tb.expect_true(tb.bank_matches(a), "line written back after the stream differs from the model");
  tb.mem_delay_min = 2;
  tb.mem_delay_max = 6;
}

void t_replay_queue_amo_stream(SliceTb &tb) { replay_queue_stream(tb, false); }

void t_replay_queue_mixed_stream(SliceTb &tb) { replay_queue_stream(tb, true); }

// Loads or AMOs of 31 sources, one a cycle, to a line that is absent when they start and comes
// back within a few cycles, so that they queue behind its MSHR and few reach the replay queue.
// Once the queue has replayed, the MSHR is released and the stream hits one a cycle.
void mshr_stream(SliceTb &tb, bool amo, uint32_t a) {
  const int kCount = 600, kLate = 300;
  tb.mem_delay_min = tb.mem_delay_max = 4;
  tb.preload_line(a);
  std::vector<int> ids;
  for (int n = 0; n < kCount; n++) {
    int src = 1 + n % 31;
    ids.push_back(tb.issue(amo ? amo_req(src, a + 8, uint64_t(n), n % 2 ? SWAP : ADD) : mk(LOAD, src, a + 8 * uint32_t(n % 8))));
  }
  uint64_t span = tb.result(ids.back()).accept_cycle - tb.result(ids[kCount - kLate]).accept_cycle + 1;
  bool released = tb.top->rootp->alp_slice__DOT__u_mshr__DOT__valid_r == 0;
  tb.drain();
  int missed = 0;
  for (int i = kCount - kLate; i < kCount; i++) missed += tb.result(ids[i]).missed_seen ? 1 : 0;
  tb.stats[std::string("last 300 of 600 ") + (amo ? "AMOs" : "loads") + " to a new line, cycles"] = span;
  tb.expect_true(span <= kLate + 4, "stream behind an MSHR not taken one a cycle after its replays");
  tb.expect_true(released, "MSHR kept by the stream of its line");
  tb.expect_true(missed == 0, "answers after the replays marked missed");
  tb.mem_delay_min = 2;
  tb.mem_delay_max = 6;
}

void t_mshr_stream_release(SliceTb &tb) {
  mshr_stream(tb, true, line_addr(2760, 59));
  mshr_stream(tb, false, line_addr(2761, 59));
}

// A PARTITION write that takes way 7 waits until no MSHR is bound to it. The line in way 7 is
// fetched under a stream of loads, which must not keep its MSHR, so the walk ends beside the
// stream within the bound of late_stream_internal.
void t_partition_beside_stream(SliceTb &tb) {
  const int set = 58;
  fill_set(tb, set, 2740, 7, false);
  uint32_t hot = line_addr(2750, set);
  tb.preload_line(hot);
  tb.mem_delay_min = tb.mem_delay_max = 4;
  int write = -1;
  int after = 0;
  for (int n = 0; n < 4000 && after < 300; n++) {
    if (n == 40) {
      write = tb.issue(reg_write(0x000, 1));
      continue;
    }
    tb.issue(mk(LOAD, 1 + n % 31, hot + 8 * uint32_t(n % 8)));
    if (write >= 0 && tb.result(write).done) after++;
  }
  tb.drain();
  tb.k_scratch = 1;
  const Expect &e = tb.result(write);
  uint64_t span = e.done ? e.rsp_cycle - e.accept_cycle : ~uint64_t(0);
  tb.stats["partition walk beside a stream to a new line, cycles"] = span;
  tb.expect_true(e.done && span <= uint64_t(64 * (6 + 2 * 2)), "partition walk held by the stream");
  tb.mem_delay_min = 2;
  tb.mem_delay_max = 6;
  partition(tb, 0);
}

// The replay queue holds a cbo.clean of a dirty line that waits for a held acknowledgment,
// a miss, and two requests of the first line. When the acknowledgments come, the cbo.clean
// succeeds and the miss behind it fails, because all eight MSHRs wait for slow reads. The
// requests of the first line behind the miss must wait for its next retry and keep their order.
void t_replay_queue_failed_retry(SliceTb &tb) {
  uint32_t hit = line_addr(2720, 20);
  uint32_t miss = line_addr(2721, 21);
  uint32_t held[2] = {line_addr(2722, 22), line_addr(2723, 23)};
  for (uint32_t a : {hit, miss, held[0], held[1]}) tb.preload_line(a);
  for (uint32_t a : {hit, held[0], held[1]}) tb.issue(mk(STORE, OWN, a + 8, a));
  tb.drain();

  // both held-acknowledgment entries wait for write-backs in banks 6 and 7
  tb.hold_writes = true;
  int cleans[2];
  for (int i = 0; i < 2; i++) cleans[i] = tb.issue(mk(CBO_CLEAN, REMOTE, held[i]));
  tb.idle(10);

  // eight MSHRs wait for reads in banks 0 to 3, whose data comes late
  tb.mem_delay_min = tb.mem_delay_max = 300;
  for (int i = 0; i < 8; i++) {
    uint32_t l = line_addr(2730 + i, i < 4 ? i : i + 4);
    tb.preload_line(l);
    tb.issue(mk(LOAD, 2, l));
  }
  tb.idle(10);

  int clean = tb.issue(mk(CBO_CLEAN, OWN, hit));
  int load = tb.issue(mk(LOAD, OWN, miss));
  tb.issue(mk(LOAD, MESH, hit + 8));
  tb.issue(amo_req(REMOTE, hit + 8, 5, ADD));
  tb.idle(30);
  tb.expect_true(!tb.result(clean).done && !tb.result(cleans[0]).done, "cbo.clean answered before the bank");
  uint64_t dropped = tb.stats["replay-queue retries dropped"];
  uint64_t failed = tb.stats["replay-queue failures inside a pass"];
  tb.hold_writes = false;
  tb.idle(60);
  tb.expect_true(!tb.result(load).done, "miss answered before its fill");
  tb.expect_true(tb.stats["replay-queue failures inside a pass"] > failed &&
                     tb.stats["replay-queue retries dropped"] > dropped,
                 "no retry dropped behind the miss that failed after the cbo.clean");
  tb.drain();
  tb.expect_true(tb.result(clean).done, "cbo.clean never answered");
  tb.issue(mk(LOAD, OWN, hit + 8));
  tb.drain();
  tb.mem_delay_min = 2;
  tb.mem_delay_max = 6;
}

// a watcher of internal signals for the length of one test
struct Probe {
  SliceTb &tb;
  Probe(SliceTb &t, std::function<void()> fn) : tb(t) { tb.probe = std::move(fn); }
  ~Probe() { tb.probe = nullptr; }
};

uint32_t line_of(uint32_t a) { return (a & 0x1FFFFF) >> 6; }

void set_delay(SliceTb &tb, int d) { tb.mem_delay_min = tb.mem_delay_max = d; }

void default_delay(SliceTb &tb) {
  tb.mem_delay_min = 2;
  tb.mem_delay_max = 6;
}

// Takes all eight MSHRs. MSHR 0 loads the second half of a line in bank 7 that returns after
// `fast` cycles, so the load is answered from the second beat and the MSHR is released in the
// next cycle. Three more reads go out with `slow` cycles, and the last four MSHRs wait for read
// credits, which return only with fill beats.
uint32_t busy_mshrs(SliceTb &tb, int tag, int fast, int slow) {
  uint32_t f = line_addr(tag, 15);
  tb.preload_line(f);
  set_delay(tb, fast);
  tb.issue(mk(LOAD, OWN, f + 40));
  tb.idle(8);
  set_delay(tb, slow);
  for (int i = 0; i < 7; i++) {
    uint32_t l = line_addr(tag + 1 + i, 8 + i);
    tb.preload_line(l);
    tb.issue(mk(LOAD, OWN, l));
  }
  return f;
}

// A miss waits in the replay queue for an MSHR, with `ahead` requests of its line behind it,
// and a load or AMO of the line is offered a swept number of cycles later. At some point of the
// sweep the request joins the queue while the pass that the freed MSHR kicks is in flight, and
// the head is popped in the cycle the retry of the joined entry is issued. An AMO in S1 delays
// the head's retry by a cycle, so the AMO meets the pop only with a request ahead of it. The
// joined entry must be retried once: a doubled load answers twice, and a doubled AMO answers
// twice and adds twice.
void t_rq_pass_join(SliceTb &tb) {
  int joined = 0;
  uint64_t pass_start = 0;
  uint64_t pushed_at[4] = {};
  Probe probe(tb, [&] {
    auto *rp = tb.top->rootp;
    if (rp->alp_slice__DOT__act_to_rq)
      pushed_at[(rp->alp_slice__DOT__rq_head_idx + rp->alp_slice__DOT__rq_count) & 3] = tb.cycle;
    if (rp->alp_slice__DOT__s0_rq && rp->alp_slice__DOT__rq_head_due) pass_start = tb.cycle;
    if (rp->alp_slice__DOT__s0_rq && rp->alp_slice__DOT__act_rq_pop &&
        pushed_at[rp->alp_slice__DOT__rq_next_idx] >= pass_start)
      joined++;
  });

  int tag = 3000;
  for (int amo = 0; amo < 2; amo++) {
    for (int ahead = 0; ahead < 2; ahead++) {
      int before = joined;
      for (int delay = 0; delay < 40; delay++, tag++) {
        busy_mshrs(tb, tag, 40, 200);
        uint32_t a = line_addr(tag, 24);
        tb.preload_line(a);
        tb.issue(mk(LOAD, OWN, a + 16));
        if (ahead) tb.issue(mk(LOAD, REMOTE, a + 24));
        tb.idle(delay);
        int id = tb.issue(amo ? amo_req(REMOTE, a + 8, 0x1001 * uint64_t(delay + 1), ADD) : mk(LOAD, REMOTE, a + 8));
        default_delay(tb);
        tb.drain();
        tb.expect_true(tb.result(id).done, "request that joined a pass never answered");
        tb.issue(mk(LOAD, OWN, a + 8));
        tb.issue(mk(CBO_FLUSH, OWN, a));
        tb.drain();
        tb.expect_true(tb.bank_matches(a), "line differs from the model after a request joined a pass");
      }
      std::string name = std::string("pops beside the retry of a joined ") + (amo ? "AMO" : "load") +
                         (ahead ? ", one ahead" : "");
      tb.stats[name] = uint64_t(joined - before);
      if (amo == ahead) tb.expect_true(joined > before, "no pop in the cycle the retry of a joined entry was issued");
    }
  }
}

// Answers to another quad are held off by the port, so the response queue is nearly full when
// a pass over four loads starts. Each retry must wait until the queue can take its answer
// beside every answer in flight. First the loads wait for an MSHR and the pass moves them into
// its queue. Then three loads wait behind a cbo.clean that lacks a held-acknowledgment entry,
// hit, and answer inside the pass.
void t_rq_pass_response_full(SliceTb &tb) {
  uint32_t z = line_addr(3200, 40);
  uint32_t y = line_addr(3201, 41);
  uint32_t held[2] = {line_addr(3202, 42), line_addr(3203, 43)};
  uint32_t y2 = line_addr(3204, 44);
  for (uint32_t a : {z, held[0], held[1], y2}) {
    tb.preload_line(a);
    tb.issue(mk(LOAD, OWN, a));
  }
  tb.preload_line(y);
  for (uint32_t a : {held[0], held[1], y2}) tb.issue(mk(STORE, OWN, a + 8, a));
  tb.drain();

  int waits = 0;
  Probe probe(tb, [&] {
    auto *rp = tb.top->rootp;
    int inflight = rp->alp_slice__DOT__rq_inflight_r;
    bool due = rp->alp_slice__DOT__rq_head_due || (inflight != 0 && inflight != rp->alp_slice__DOT__rq_count);
    if (due && !rp->alp_slice__DOT__rsp_room) waits++;
  });

  // four loads wait for an MSHR
  busy_mshrs(tb, 3210, 80, 300);
  tb.rsp_ready_pct = 0;
  for (int i = 0; i < 6; i++) tb.issue(mk(LOAD, REMOTE + i, z + 8 * uint32_t(i)));
  std::vector<int> loads;
  for (int i = 0; i < 4; i++) loads.push_back(tb.issue(mk(LOAD, 16 + i, y + 8 * uint32_t(i))));
  tb.idle(4);
  tb.expect_true(tb.top->rootp->alp_slice__DOT__rq_count == 4, "four loads not in the replay queue");
  tb.idle(120);
  tb.expect_true(waits > 0, "pass over loads waiting for an MSHR never waited for the response queue");
  tb.expect_true(tb.top->rootp->alp_slice__DOT__rq_count == 0, "pass over loads waiting for an MSHR stopped");
  tb.stats["retry cycles waiting for the response queue, misses"] = uint64_t(waits);
  tb.rsp_ready_pct = 100;
  default_delay(tb);
  tb.drain();
  for (int id : loads) tb.expect_true(tb.result(id).done, "load of the pass never answered");

  // three loads behind a cbo.clean
  tb.hold_writes = true;
  for (uint32_t a : held) tb.issue(mk(CBO_CLEAN, OWN, a));
  tb.idle(10);
  tb.rsp_ready_pct = 0;
  for (int i = 0; i < 6; i++) tb.issue(mk(LOAD, REMOTE + i, z + 8 * uint32_t(i)));
  int clean = tb.issue(mk(CBO_CLEAN, 20, y2));
  loads.clear();
  for (int i = 0; i < 3; i++) loads.push_back(tb.issue(mk(LOAD, 21 + i, y2 + 8 * uint32_t(i))));
  tb.idle(10);
  tb.expect_true(tb.top->rootp->alp_slice__DOT__rq_count == 4, "cbo.clean and three loads not in the replay queue");
  int before = waits;
  tb.hold_writes = false;
  tb.idle(60);
  tb.expect_true(waits > before, "pass over hits never waited for the response queue");
  tb.stats["retry cycles waiting for the response queue, hits"] = uint64_t(waits - before);
  tb.rsp_ready_pct = 100;
  tb.drain();
  tb.expect_true(tb.result(clean).done, "cbo.clean of the pass never answered");
  for (int id : loads) tb.expect_true(tb.result(id).done, "load of the pass never answered");
}

// 31 sources store to one line, load it, add to it and write it back with cbo.clean, and the
// bank acknowledges write-backs late. A cbo.clean that finds both held-acknowledgment entries
// busy waits in the replay queue, and the later requests of the line queue behind it. The
// model checks every answer against the order of acceptance, and the queue must empty once the
// stream stops.
void t_rq_cbo_stream(SliceTb &tb) {
  const int kCount = 600, kEmptyBound = 400;
  uint32_t a = line_addr(3300, 45);
  tb.preload_line(a);
  tb.issue(mk(LOAD, OWN, a));
  tb.drain();
  tb.write_ack_extra = 30;
  uint64_t busy = 0;
  Probe probe(tb, [&] {
    if (tb.top->rootp->alp_slice__DOT__rq_count) busy++;
  });
  uint64_t start = tb.cycle;
  for (int n = 0; n < kCount; n++) {
    int src = 1 + n % 31;
    switch (n % 4) {
      case 0: tb.issue(mk(STORE, src, a + 8 * uint32_t(n % 8), uint64_t(n) * 0x100010001ull)); break;
      case 1: tb.issue(mk(LOAD, src, a + 8 * uint32_t((n + 3) % 8))); break;
      case 2: tb.issue(amo_req(src, a + 8 * uint32_t((n + 6) % 8), uint64_t(n), ADD)); break;
      default: tb.issue(mk(CBO_CLEAN, src, a)); break;
    }
  }
  uint64_t span = tb.cycle - start;
  int wait = 0;
  while (tb.top->rootp->alp_slice__DOT__rq_count && wait < kEmptyBound) {
    tb.step();
    wait++;
  }
  tb.stats["cbo stream, percent of cycles with the replay queue busy"] = busy * 100 / span;
  tb.stats["cbo stream, cycles to an empty replay queue"] = uint64_t(wait);
  tb.expect_true(busy > 0, "no request of the cbo stream waited in the replay queue");
  tb.expect_true(tb.top->rootp->alp_slice__DOT__rq_count == 0, "replay queue not empty after the cbo stream");
  tb.drain();
  tb.write_ack_extra = 0;
  tb.issue(mk(CBO_FLUSH, OWN, a));
  tb.drain();
  tb.expect_true(tb.bank_matches(a), "line written back after the cbo stream differs from the model");
}

// Two misses wait in the replay queue for an MSHR. The port holds off answers until the
// response queue is full, so the pass that the freed MSHR kicks starts only after the MSHR's
// pop and release are over. The head takes the MSHR and the miss behind it fails, and no
// second pass may run before another event. Then three misses wait, and the release of a held
// acknowledgment kicks one pass in which the head fails, with the port closed for three cycles.
void t_rq_pass_fail(SliceTb &tb) {
  const int kSlow = 400;
  uint32_t z = line_addr(3400, 40);
  uint32_t dirty = line_addr(3401, 47);
  for (uint32_t a : {z, dirty}) {
    tb.preload_line(a);
    tb.issue(mk(LOAD, OWN, a));
  }
  tb.issue(mk(STORE, OWN, dirty + 8, 0x5A5A));
  tb.drain();

  int passes = 0, closed = 0;
  Probe probe(tb, [&] {
    auto *rp = tb.top->rootp;
    if (rp->alp_slice__DOT__s0_rq && rp->alp_slice__DOT__rq_head_due) passes++;
    if (rp->alp_slice__DOT__rq_go) closed++;
  });
  auto *rp = tb.top->rootp;

  busy_mshrs(tb, 3410, 80, kSlow);
  std::vector<int> misses;
  uint32_t miss[4];
  for (int i = 0; i < 4; i++) {
    miss[i] = line_addr(3420 + i, 24 + i);
    tb.preload_line(miss[i]);
  }
  for (int i = 0; i < 2; i++) misses.push_back(tb.issue(mk(LOAD, OWN, miss[i])));
  tb.idle(10);
  tb.rsp_ready_pct = 0;
  for (int i = 0; i < 7; i++) tb.issue(mk(LOAD, REMOTE, z + 8 * uint32_t(i)));
  tb.idle(100);
  tb.expect_true((rp->alp_slice__DOT__u_mshr__DOT__valid_r & 1) == 0, "MSHR of the fast line not released");
  tb.expect_true(rp->alp_slice__DOT__rq_count == 2, "two misses not waiting in the replay queue");

  // one freed MSHR, one pass
  int p0 = passes, c0 = closed;
  tb.rsp_ready_pct = 100;
  tb.idle(60);
  tb.stats["passes after one freed MSHR"] = uint64_t(passes - p0);
  tb.stats["closed cycles after one freed MSHR"] = uint64_t(closed - c0);
  tb.expect_true(passes - p0 == 1, "replay queue retried again after its pass with nothing freed");
  tb.expect_true(closed - c0 == 2, "pass over two misses did not close the port for two cycles");
  tb.expect_true(rp->alp_slice__DOT__rq_count == 1 && !tb.result(misses[1]).done, "second miss left the queue");

  // a head that fails with two misses behind it
  set_delay(tb, 4);
  tb.hold_writes = true;
  int clean = tb.issue(mk(CBO_CLEAN, OWN, dirty));
  for (int i = 2; i < 4; i++) misses.push_back(tb.issue(mk(LOAD, OWN, miss[i])));
  tb.idle(30);
  tb.expect_true(rp->alp_slice__DOT__rq_count == 3, "three misses not waiting in the replay queue");
  p0 = passes;
  c0 = closed;
  tb.hold_writes = false;
  tb.idle(40);
  tb.stats["passes after a released acknowledgment"] = uint64_t(passes - p0);
  tb.stats["closed cycles after a released acknowledgment"] = uint64_t(closed - c0);
  tb.expect_true(tb.result(clean).done, "cbo.clean not answered");
  tb.expect_true(passes - p0 == 1, "replay queue not retried once after a released acknowledgment");
  tb.expect_true(closed - c0 == 3, "failing pass over three misses did not close the port for three cycles");

  default_delay(tb);
  tb.drain();
  for (int id : misses) tb.expect_true(tb.result(id).done, "miss of the replay queue never answered");
}

// A cbo.flush and a cbo.clean of dirty lines take both held-acknowledgment entries, and their
// write-backs are held in banks 5 and 6. A cbo.flush of a third dirty line then joins the
// replay queue, whose push kicks one retry. The bank 5 write-back is let through a swept number
// of cycles later, and at one point of the sweep its acknowledgment frees an entry in the very
// cycle in which that retry fails in S2. The kick of the release must outlast the failure, so
// the cbo.flush is answered while the bank 6 write-back is still held.
void t_cx_kick_kept(SliceTb &tb) {
  const int kBound = 40;
  int met = 0, freed = 0;
  Probe probe(tb, [&] {
    auto *rp = tb.top->rootp;
    if (rp->alp_slice__DOT__act_rq_fail && rp->alp_slice__DOT__rsp_released) freed++;
  });
  auto *rp = tb.top->rootp;

  uint64_t slowest = 0;
  for (int d = 0; d < 12; d++) {
    uint32_t flushed = line_addr(3700 + d, 13);
    uint32_t cleaned = line_addr(3720 + d, 14);
    uint32_t waiting = line_addr(3740 + d, 15);
    for (uint32_t a : {flushed, cleaned, waiting}) {
      tb.preload_line(a);
      tb.issue(mk(STORE, OWN, a + 8, 0x77000000ull + a));
    }
    tb.drain();

    // both entries wait for the bank
    tb.hold_writes = true;
    int first = tb.issue(mk(CBO_FLUSH, REMOTE, flushed));
    int second = tb.issue(mk(CBO_CLEAN, MESH, cleaned));
    tb.idle(20);
    tb.expect_true(rp->alp_slice__DOT__u_rsp__DOT__hold_valid_r == 3, "held-acknowledgment entries not both busy");

    // one write-back let through
    int before = freed;
    int id = tb.issue(mk(CBO_FLUSH, OWN, waiting));
    tb.idle(d);
    tb.held_banks = 1u << 6;
    uint64_t released = tb.cycle;
    while (!tb.result(id).done && tb.cycle < released + kBound) tb.step();
    if (freed > before) met++;
    tb.expect_true(tb.result(first).done, "cbo.flush of the released write-back not answered");
    tb.expect_true(tb.result(id).done, "cbo.flush not answered within " + std::to_string(kBound) +
                                           " cycles of a released acknowledgment, release " + std::to_string(d) +
                                           " cycles after it was accepted");
    tb.expect_true(!tb.result(second).done, "cbo.clean answered before its write-back");
    if (tb.result(id).done) slowest = std::max(slowest, tb.result(id).rsp_cycle - released);

    tb.hold_writes = false;
    tb.held_banks = 0xFF;
    tb.drain();
    tb.expect_true(tb.result(second).done, "cbo.clean never answered");
    tb.expect_true(tb.result(id).rsp_cycle > tb.last_write_ack[line_of(waiting)],
                   "cbo.flush answered before its own write-back");
    for (uint32_t a : {flushed, cleaned, waiting}) tb.issue(mk(LOAD, REMOTE, a + 8));
    tb.drain();
    for (uint32_t a : {flushed, cleaned, waiting})
      tb.expect_true(tb.bank_matches(a), "line written back by a cbo differs from the model");
  }
  tb.stats["releases in the cycle a cbo retry failed"] = uint64_t(met);
  tb.stats["most cycles from a release to the cbo.flush answer"] = slowest;
  tb.expect_true(met > 0, "no acknowledgment freed an entry in the cycle the retry of the cbo.flush failed");
}

// A lone load miss is answered from its fill beat, so its MSHR has an empty queue once the
// second beat writes the tags. Loads of the line offered one a cycle from a point swept across
// the fill include one that enters S0 right behind the second beat and compares its tags before
// they are written. It must queue behind the MSHR, so the line is fetched once and held in one
// way, which the one-hot hit assertion checks at the next lookup.
void t_mshr_fill_pass_over(SliceTb &tb) {
  bool beat_before = false;
  int behind = 0, drained_miss = 0;
  Probe probe(tb, [&] {
    auto *rp = tb.top->rootp;
    if (beat_before && rp->alp_slice__DOT__req_fire) behind++;
    beat_before = rp->alp_slice__DOT__s0_fill && rp->alp_slice__DOT__fillq_half;
    if (rp->alp_slice__DOT__s2_live && rp->alp_slice__DOT__s2_mem && rp->alp_slice__DOT__mshr_match &&
        rp->alp_slice__DOT__mshr_match_drained && !rp->alp_slice__DOT__s2_hit_any)
      drained_miss++;
  });
  set_delay(tb, 6);
  for (int d = 0; d < 20; d++) {
    uint32_t a = line_addr(3500 + d, 50 + d % 4);
    tb.preload_line(a);
    tb.issue(mk(LOAD, OWN, a + (d & 1 ? 40 : 8)));
    tb.idle(d);
    for (int i = 0; i < 4; i++) tb.issue(mk(LOAD, 2 + i, a + 8 * uint32_t(i)));
    tb.drain();
    tb.issue(mk(LOAD, OWN, a + 56));
    tb.drain();
    tb.expect_true(tb.line_reads[line_of(a)] == 1, "line fetched twice around its second fill beat");
  }
  default_delay(tb);
  tb.stats["loads right behind a second fill beat"] = uint64_t(behind);
  tb.stats["misses beside a drained MSHR, fill"] = uint64_t(drained_miss);
  tb.expect_true(behind > 0 && drained_miss > 0, "no load entered S0 right behind the second beat of a lone miss");
}

// The last request queued behind a miss is a cbo.flush, whose replay removes the line and
// empties the queue. A load of the line offered at a point swept across the fill reaches S2 in
// the cycle after that replay and misses while the MSHR is drained. It must queue behind the
// MSHR, whose replay of it fetches the line again, and its answer sets missed. When the last
// queued request is a load instead, a load that hits in the cycle the MSHR is released is
// answered with missed clear.
void t_mshr_flush_pass_over(SliceTb &tb) {
  std::vector<uint64_t> miss_at, hit_at;
  Probe probe(tb, [&] {
    auto *rp = tb.top->rootp;
    if (rp->alp_slice__DOT__s2_live && rp->alp_slice__DOT__s2_mem && rp->alp_slice__DOT__mshr_match &&
        rp->alp_slice__DOT__mshr_match_drained)
      (rp->alp_slice__DOT__s2_hit_any ? hit_at : miss_at).push_back(tb.cycle);
  });
  set_delay(tb, 6);
  int flushed = 0, released = 0;
  for (int flush = 1; flush >= 0; flush--) {
    for (int d = 0; d < 20; d++) {
      uint32_t a = line_addr(3600 + 20 * flush + d, 54 + d % 4);
      tb.preload_line(a);
      uint64_t refetches = tb.stats["refetches"];
      tb.issue(mk(LOAD, OWN, a + 8));
      tb.issue(flush ? mk(CBO_FLUSH, REMOTE, a) : mk(LOAD, REMOTE, a + 16));
      tb.idle(d);
      int x = tb.issue(mk(LOAD, 3, a + 24));
      tb.drain();
      const Expect &e = tb.result(x);
      auto &at = flush ? miss_at : hit_at;
      if (std::find(at.begin(), at.end(), e.accept_cycle + 2) == at.end()) continue;
      if (flush) {
        flushed++;
        tb.expect_true(e.done && e.missed_seen, "load behind the replay of a cbo.flush answered with missed clear");
        tb.expect_true(tb.stats["refetches"] == refetches + 1 && tb.line_reads[line_of(a)] == 2,
                       "line not fetched again once for the load behind the replay of a cbo.flush");
      } else {
        released++;
        tb.expect_true(e.done && !e.missed_seen, "hit in the cycle its MSHR is released answered with missed set");
        tb.expect_true(tb.line_reads[line_of(a)] == 1,
                       "line fetched again for a hit in the cycle its MSHR is released");
      }
    }
  }
  default_delay(tb);
  tb.stats["loads behind the replay of a cbo.flush"] = uint64_t(flushed);
  tb.stats["hits in the cycle an MSHR is released"] = uint64_t(released);
  tb.expect_true(flushed > 0, "no load reached S2 in the cycle after the replay of a cbo.flush");
  tb.expect_true(released > 0, "no load hit in the cycle its MSHR was released");
}

void t_scrub_beside_amo(SliceTb &tb) {
  // a load behind an AMO writes a corrected word back late and counts it at once
  uint32_t a = line_addr(2300, 40);
  uint32_t b = line_addr(2301, 41);
  tb.preload_line(a);
  tb.preload_line(b);
  tb.issue(mk(LOAD, OWN, a));
  tb.issue(mk(LOAD, OWN, b));
  tb.drain();
  tb.ram_flip(0, 41 * 2, 72 + 9);
  int c0 = tb.corrected;
  tb.issue(amo_req(OWN, a, 1, ADD));
  tb.issue(mk(LOAD, REMOTE, b + 8));
  tb.drain();
  tb.expect_true(tb.corrected == c0 + 1, "corrected word behind an AMO write not counted");
  tb.issue(mk(LOAD, REMOTE, b + 8));
  tb.drain();
  tb.expect_true(tb.corrected == c0 + 1, "corrected word counted twice");

  // in the AMO's own row, during a series of AMOs and loads
  tb.ram_flip(0, 40 * 2, 144 + 5);
  c0 = tb.corrected;
  for (int i = 0; i < 6; i++) {
    tb.issue(amo_req(1 + i, a, uint64_t(i), ADD));
    tb.issue(mk(LOAD, REMOTE, a + 16));
  }
  tb.drain();
  tb.expect_true(tb.corrected == c0 + 1, "corrected word in the AMO's row not counted once");

  // an uncorrectable word found behind an AMO is written back as poison, then overwritten
  tb.ram_flip(0, 40 * 2, 216 + 3);
  tb.ram_flip(0, 40 * 2, 216 + 11);
  int u0 = tb.uncorrected;
  tb.issue(amo_req(OWN, a, 5, ADD));
  tb.poison_next = true;
  tb.issue(mk(LOAD, REMOTE, a + 24));
  tb.poison_next = true;
  tb.issue(mk(LOAD, OWN, a + 24));
  tb.poison_next = true;
  tb.issue(amo_req(MESH, a + 24, 5, ADD));
  tb.issue(mk(STORE, OWN, a + 24, 0x4242));
  tb.issue(amo_req(REMOTE, a + 24, 1, ADD));
  tb.issue(mk(LOAD, OWN, a + 24));
  tb.drain();
  tb.expect_true(tb.uncorrected == u0 + 1, "uncorrectable word in the AMO's row not counted once");
}

// pipeline model: without the S3 forward a load or AMO right behind an AMO reads the old word
void t_cx_late_forward(SliceTb &tb) {
  uint32_t a = line_addr(2380, 48);
  tb.preload_line(a);
  tb.issue(mk(LOAD, OWN, a));
  tb.drain();
  tb.issue(amo_req(OWN, a + 8, 1, ADD));
  tb.issue(mk(LOAD, REMOTE, a + 8));
  tb.issue(amo_req(REMOTE, a + 8, 2, ADD));
  tb.issue(amo_req(OWN, a + 8, 3, ADD));
  tb.issue(mk(LOAD, MESH, a + 8));
  tb.drain();
}

// pipeline model: a store right behind an AMO writes in its S3, or two writes meet on the port
void t_cx_late_follower(SliceTb &tb) {
  uint32_t a = line_addr(2381, 49);
  tb.preload_line(a);
  tb.issue(mk(LOAD, OWN, a));
  tb.drain();
  tb.issue(amo_req(OWN, a + 8, 1, ADD));
  tb.issue(mk(STORE, REMOTE, a + 16, 0x5151));
  tb.issue(mk(STORE, OWN, a + 8, 0x5252));
  tb.issue(mk(LOAD, REMOTE, a + 16));
  tb.issue(mk(LOAD, OWN, a + 8));
  tb.drain();
}

// poison and bad words met by series of AMOs, stores and loads to one word
void t_amo_series_ecc(SliceTb &tb) {
  uint32_t a = line_addr(2320, 42);
  tb.preload_line(a);
  tb.issue(mk(LOAD, OWN, a));
  tb.drain();

  // a poisoned store behind an AMO writes late and its poison reaches the requests behind it
  std::vector<Req> series;
  series.push_back(amo_req(OWN, a + 8, 3, ADD));
  Req p = mk(STORE, REMOTE, a + 8, 0xBAD);
  p.wpoison = true;
  series.push_back(p);
  series.push_back(mk(LOAD, OWN, a + 8));
  series.push_back(mk(STORE, MESH, a + 9, 0x5A, 0));
  series.push_back(amo_req(REMOTE, a + 8, 1, ADD));
  series.push_back(mk(LOAD, OWN, a + 8));
  series.push_back(amo_req(OWN, a + 8, 2, SWAP));
  series.push_back(mk(LR, REMOTE, a + 8));
  series.push_back(mk(STORE, OWN, a + 8, 0x1111));
  series.push_back(amo_req(REMOTE, a + 8, 2, ADD));
  series.push_back(mk(LOAD, MESH, a + 8));
  series.push_back(p);
  series.push_back(amo_req(OWN, a + 16, 4, ADD));
  series.push_back(mk(LOAD, OWN, a + 8));
  series.push_back(mk(STORE, OWN, a + 8, 0x2222));
  tb.expect_true(accept_span(tb, series) == int(series.size()),
                 "AMOs, stores and loads of one word were not accepted one a cycle");
  tb.drain();

  // a corrected word is counted once by the first AMO of a series and rewritten by it
  tb.ram_flip(0, 42 * 2, 72 * 3 + 40);
  int c0 = tb.corrected;
  series.clear();
  for (int i = 0; i < 8; i++) series.push_back(amo_req(1 + i, a + 24, uint64_t(i + 1), i % 9));
  series.push_back(mk(LOAD, OWN, a + 24));
  accept_span(tb, series);
  tb.drain();
  tb.issue(mk(LOAD, OWN, a + 24));
  tb.drain();
  tb.expect_true(tb.corrected == c0 + 1, "corrected word under an AMO series not counted once");

  // a word poisoned and a word corrected by the fill, met by the first series after it
  uint32_t m = line_addr(2321, 43);
  tb.preload_line(m);
  tb.bank_flip(m + 16, 2);
  tb.bank_flip(m + 16, 30);
  tb.bank_flip(m + 24, 7);
  series.clear();
  series.push_back(amo_req(OWN, m, 1, ADD));
  series.push_back(amo_req(REMOTE, m + 16, 1, ADD));
  series.push_back(amo_req(MESH, m + 16, 2, ADD));
  series.push_back(mk(LOAD, OWN, m + 16));
  series.push_back(mk(STORE, REMOTE, m + 16, 0x3333));
  series.push_back(amo_req(OWN, m + 16, 5, ADD));
  series.push_back(mk(LR, REMOTE, m + 16));
  series.push_back(mk(SC, REMOTE, m + 16, 0x4444));
  series.push_back(amo_req(OWN, m + 16, 6, ADD));
  series.push_back(amo_req(OWN, m + 24, 7, ADD));
  series.push_back(mk(LOAD, MESH, m + 24));
  series.push_back(mk(LOAD, MESH, m + 16));
  accept_span(tb, series);
  tb.drain();
}

// internal operations enter while AMOs to one word arrive every cycle
void t_late_stream_internal(SliceTb &tb) {
  const int kDelay = 4;
  tb.mem_delay_min = tb.mem_delay_max = kDelay;
  uint32_t hot = line_addr(2340, 45);
  tb.preload_line(hot);
  tb.issue(mk(LOAD, OWN, hot));
  fill_set(tb, 46, 2350, 8, true);
  tb.drain();

  int n = 0;
  auto stream = [&](int count) {
    for (int i = 0; i < count; i++, n++) tb.issue(amo_req(1 + n % 31, hot, uint64_t(n), (n % 3) ? ADD : SWAP));
  };
  stream(8);

  // a miss, answered from its fill, and a second request replayed from its MSHR
  uint32_t miss = line_addr(2360, 47);
  tb.preload_line(miss);
  int m0 = tb.issue(mk(LOAD, REMOTE, miss + 40));
  stream(1);
  int m1 = tb.issue(mk(LOAD, MESH, miss));
  stream(40);

  // a miss in a set of dirty lines, which evicts one first
  uint32_t evict = line_addr(2370, 46);
  tb.preload_line(evict);
  int e0 = tb.issue(mk(LOAD, OWN, evict + 8));
  stream(40);

  // walker steps
  int w0 = tb.issue(reg_write(0x000, 1));
  while (!tb.result(w0).done && n < 4000) stream(1);
  tb.drain();
  tb.k_scratch = 1;

  // An internal operation that is ready closes the request port, so it enters S0 within two
  // cycles however many AMOs wait. The bounds are the miss answer time of the slice chapter
  // (7 cycles and the memory delay, one more for the second half) and two cycles for every
  // eviction step, fill beat and replay on the way, and 6 cycles a set with two steps each
  // waiting two cycles for the walk.
  auto span = [&](int id) { return tb.result(id).rsp_cycle - tb.result(id).accept_cycle; };
  tb.stats["miss beside AMOs, cycles"] = span(m0);
  tb.stats["replay beside AMOs, cycles"] = span(m1);
  tb.stats["miss with eviction beside AMOs, cycles"] = span(e0);
  tb.stats["partition walk beside AMOs, cycles"] = span(w0);
  tb.expect_true(tb.result(m0).done && span(m0) <= uint64_t(7 + kDelay + 1 + 2 * 2), "miss starved by AMOs");
  tb.expect_true(tb.result(m1).done && span(m1) <= uint64_t(7 + kDelay + 2 * 3), "replay starved by AMOs");
  tb.expect_true(tb.result(e0).done && span(e0) <= uint64_t(7 + kDelay + 2 * 4), "eviction starved by AMOs");
  tb.expect_true(tb.result(w0).done && span(w0) <= uint64_t(64 * (6 + 2 * 2)), "walker starved by AMOs");
  tb.mem_delay_min = 2;
  tb.mem_delay_max = 6;
  partition(tb, 0);
}

void t_kill(SliceTb &tb) {
  uint32_t a = line_addr(1800, 48);
  tb.preload_line(a);
  tb.issue(mk(LOAD, OWN, a));
  tb.drain();
  tb.issue(mk(STORE, OWN, a, 0xDEAD), true);
  tb.issue(mk(LOAD, OWN, a));
  uint32_t b = line_addr(1801, 48);
  tb.preload_line(b);
  tb.issue(mk(STORE, OWN, b, 0xBEEF), true);
  tb.issue(mk(LOAD, OWN, b + 8), true);
  tb.issue(mk(LOAD, OWN, b));
  tb.drain();
}

void t_backpressure(SliceTb &tb) {
  tb.rsp_ready_pct = 30;
  tb.mreq_ready_pct = 60;
  std::vector<uint32_t> lines;
  for (int i = 0; i < 6; i++) {
    uint32_t a = line_addr(1900 + i, 49 + (i % 2));
    tb.preload_line(a);
    lines.push_back(a);
  }
  for (int i = 0; i < 600; i++) {
    int src = int(tb.rng() % 36);
    if (src >= 32) src = 0x20 | (src - 32);
    uint32_t a = lines[tb.rng() % lines.size()] + 8 * (tb.rng() % 8);
    int op = int(tb.rng() % 4);
    Req r = mk(op == 0 ? LOAD : op == 1 ? STORE : op == 2 ? LOAD : AMO, src, a, tb.rng(), int(2 + tb.rng() % 2));
    r.amo = int(tb.rng() % 9);
    tb.issue(r, tb.rng() % 10 == 0);
  }
  tb.drain();
  tb.rsp_ready_pct = 100;
  tb.mreq_ready_pct = 100;
}

void t_random_mix(SliceTb &tb) {
  std::vector<uint32_t> lines;
  for (int i = 0; i < 24; i++) {
    uint32_t a = line_addr(2000 + i, 52 + (i % 3));
    tb.preload_line(a);
    lines.push_back(a);
  }
  tb.mem_delay_max = 30;
  for (int i = 0; i < 3000; i++) {
    int src = int(tb.rng() % 40);
    if (src >= 32) src = 0x20 | (src - 32);
    uint32_t a = lines[tb.rng() % lines.size()];
    int size = int(tb.rng() % 4);
    a += uint32_t(tb.rng() % 64) & ~((1u << size) - 1);
    int pick = int(tb.rng() % 20);
    int op = pick < 7 ? LOAD : pick < 13 ? STORE : pick < 15 ? AMO : pick < 16 ? LR : pick < 17 ? SC
           : pick < 18 ? CBO_CLEAN : pick < 19 ? CBO_FLUSH : LOAD;
    if (op == AMO || op == LR || op == SC) {
      size = 2 + int(tb.rng() % 2);
      a &= ~((1u << size) - 1);
    }
    Req r = mk(op, src, a, tb.rng(), op >= CBO_CLEAN ? 3 : size);
    r.amo = int(tb.rng() % 9);
    tb.issue(r, tb.rng() % 16 == 0);
    if (tb.rng() % 8 == 0) tb.idle(int(tb.rng() % 6));
  }
  tb.drain();
  tb.mem_delay_max = 6;
}

void t_reset_mid_traffic(SliceTb &tb) {
  uint32_t a = line_addr(2100, 55);
  tb.preload_line(a);
  for (int i = 0; i < 10; i++) tb.issue(mk(STORE, REMOTE, a + 8 * (i % 8), uint64_t(i)));
  tb.reset();
  tb.expect_true(true, "");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  bool stats = false;
  for (int i = 1; i < argc; i++) {
    if (std::string(argv[i]).rfind("+seed=", 0) == 0) seed = uint32_t(std::atoi(argv[i] + 6));
    if (std::string(argv[i]) == "+stats") stats = true;
  }

  struct Test {
    const char *name;
    std::function<void(SliceTb &)> fn;
  };
  std::vector<Test> tests = {
      {"hit_miss_sizes", t_hit_miss_sizes},
      {"store_load_same_row", t_store_load_same_row},
      {"one_request_a_cycle", t_one_request_a_cycle},
      {"ecc_in_lookup", t_ecc_in_lookup},
      {"tag_parity", t_tag_parity},
      {"repartition_dirty_way", t_repartition_dirty_way},
      {"ack_after_bank_write", t_ack_after_bank_write},
      {"write_back_order", t_write_back_order},
      {"scratch_zeroed_on_partition", t_scratch_zeroed},
      {"scratch_scrub", t_scratch_scrub},
      {"model_order_replay_queue", t_cx_order_rq},
      {"model_wait_victim_buffer", t_cx_wait_vb},
      {"model_invalidate_then_lookup", t_cx_fix_tags},
      {"model_mshr_before_hit", t_cx_mshr_first},
      {"model_replay_queue_before_mshr", t_cx_rq_first},
      {"model_late_forward", t_cx_late_forward},
      {"model_late_follower", t_cx_late_follower},
      {"model_kick_at_failed_retry", t_cx_kick_kept},
      {"remote_miss_local_hit", t_remote_miss_local_hit},
      {"repartition_with_misses", t_repartition_with_misses},
      {"walker_abort", t_walk_abort},
      {"streaming_misses", t_streaming_misses},
      {"replay_refetch", t_replay_refetch},
      {"lr_sc", t_lrsc},
      {"poisoned_fill", t_poison_fill},
      {"error_words_counted", t_error_words_counted},
      {"full_mshrs_replay_queue", t_full_mshr_replay},
      {"victim_buffer_hits", t_victim_hits},
      {"amo_all", t_amo_all},
      {"amo_followers", t_amo_followers},
      {"replay_queue_amo_stream", t_replay_queue_amo_stream},
      {"replay_queue_mixed_stream", t_replay_queue_mixed_stream},
      {"replay_queue_failed_retry", t_replay_queue_failed_retry},
      {"mshr_stream_release", t_mshr_stream_release},
      {"partition_beside_stream", t_partition_beside_stream},
      {"rq_pass_join", t_rq_pass_join},
      {"rq_pass_response_full", t_rq_pass_response_full},
      {"rq_cbo_stream", t_rq_cbo_stream},
      {"rq_pass_fail", t_rq_pass_fail},
      {"mshr_fill_pass_over", t_mshr_fill_pass_over},
      {"mshr_flush_pass_over", t_mshr_flush_pass_over},
      {"scrub_beside_amo", t_scrub_beside_amo},
      {"amo_series_ecc", t_amo_series_ecc},
      {"late_stream_internal", t_late_stream_internal},
      {"kill", t_kill},
      {"response_backpressure", t_backpressure},
      {"random_mix", t_random_mix},
      {"reset_mid_traffic", t_reset_mid_traffic},
  };

  SliceTb tb(seed);
  int failed = 0;
  for (auto &t : tests) {
    tb.test_name = t.name;
    int before = tb.errors();
    tb.reset();
    // an access in the first cycle after reset
    t.fn(tb);
    tb.drain();
    bool ok = tb.errors() == before;
    std::printf("%-36s %s\n", t.name, ok ? "PASS" : "FAIL");
    if (!ok) failed++;
  }
  if (stats)
    for (auto &kv : tb.stats) std::printf("  %-32s %lu\n", kv.first.c_str(), (unsigned long)kv.second);
  std::printf("missed bit of loads, LR and AMOs checked set %lu, clear %lu, left open %lu\n",
              (unsigned long)tb.stats["missed bit set"], (unsigned long)tb.stats["missed bit clear on a hit"],
              (unsigned long)tb.stats["missed bit open"]);
  std::printf("slice directed: %zu tests, %d failed, seed %u: %s\n", tests.size(), failed, seed,
              failed ? "FAIL" : "PASS");
  return failed ? 1 : 0;
}
