#include "slice_tb.h"

#include <cstdio>

#include "verilated.h"

namespace {

template <typename W>
void set_bits(W &w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    uint32_t m = 1u << (b & 31);
    if ((v >> i) & 1) {
      w[b >> 5] |= m;
    } else {
      w[b >> 5] &= ~m;
    }
  }
}

template <typename W>
uint64_t get_bits(const W &w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    if ((w[b >> 5] >> (b & 31)) & 1) v |= uint64_t(1) << i;
  }
  return v;
}

// creq_t, crsp_t, mreq_t and mrsp_t field positions, counted from bit 0
constexpr int RQ_EPOCH = 0, RQ_GEN = 2, RQ_SLOT = 4, RQ_SRC = 6, RQ_WPOISON = 16, RQ_WDATA = 17,
              RQ_ADDR = 81, RQ_SPACE = 113, RQ_SIZE = 116, RQ_AMO = 118, RQ_OP = 122;
// src_t is {mesh, cluster[3:0], id[4:0]}; the testbench keeps {mesh, id} and cluster 0
constexpr int SRC_MESH_BIT = 9;
constexpr int RS_MISSED = 0, RS_ERR = 1, RS_POISON = 2, RS_DATA = 3, RS_EPOCH = 67, RS_GEN = 69,
              RS_SLOT = 71, RS_ACK = 73, RS_DST = 74;
constexpr int MQ_WDATA = 0, MQ_ID = 288, MQ_ROW = 292, MQ_WE = 308;
constexpr int MS_RDATA = 0, MS_ID = 288, MS_ACK = 292;

uint64_t size_mask(int size) { return size == 3 ? ~uint64_t(0) : ((uint64_t(1) << (8 << size)) - 1); }

int64_t sext32(uint64_t v) { return int64_t(int32_t(uint32_t(v))); }

}  // namespace

Ecc::Ecc() {
  int n = 0;
  for (int v = 0; v < 256 && n < 64; v++)
    if (__builtin_popcount(v) == 3) col[n++] = uint8_t(v);
  for (int v = 0; v < 256 && n < 64; v++)
    if (__builtin_popcount(v) == 5) col[n++] = uint8_t(v);
}

uint8_t Ecc::check(uint64_t d) const {
  uint8_t c = 0;
  for (int i = 0; i < 64; i++)
    if ((d >> i) & 1) c ^= col[i];
  return c;
}

RawWord Ecc::encode(uint64_t d, bool poison) const { return {d, uint8_t(check(d) ^ (poison ? 0xFF : 0))}; }

int Ecc::decode(RawWord w, uint64_t &d) const {
  uint8_t syn = check(w.data) ^ w.check;
  d = w.data;
  if (syn == 0) return 0;
  if (syn == 0xFF) return 3;
  for (int i = 0; i < 64; i++) {
    if (syn == col[i]) {
      d ^= uint64_t(1) << i;
      return 1;
    }
  }
  if (__builtin_popcount(syn) == 1) return 1;
  return 2;
}

SliceTb::SliceTb(uint32_t seed) : top(new Valp_slice), rng(seed) {
  for (auto &way : scratch_)
    for (auto &w : way) w = {0, true};
}

SliceTb::~SliceTb() { top->final(); }

void SliceTb::fail(const std::string &msg) {
  errors_++;
  if (errors_ <= 20) std::printf("  [%s] cycle %lu: %s\n", test_name.c_str(), (unsigned long)cycle, msg.c_str());
}

RawWord &SliceTb::raw_ref(uint32_t widx) {
  auto it = bank_.find(widx);
  if (it == bank_.end()) {
    // power-up contents: random data and random check bits
    RawWord w{rng(), uint8_t(rng())};
    it = bank_.emplace(widx, w).first;
  }
  return it->second;
}

Word &SliceTb::word_ref(uint32_t widx) {
  auto it = ref_.find(widx);
  if (it == ref_.end()) {
    uint64_t d;
    int st = ecc.decode(raw_ref(widx), d);
    it = ref_.emplace(widx, Word{d, st >= 2}).first;
  }
  return it->second;
}

void SliceTb::preload_line(uint32_t offset) {
  uint32_t base = (offset & 0x1FFFC0) >> 3;
  for (uint32_t i = 0; i < 8; i++) {
    uint64_t d = rng();
    bank_[base + i] = ecc.encode(d, false);
    ref_[base + i] = {d, false};
  }
}

void SliceTb::bank_flip(uint32_t offset, int bit) {
  uint32_t widx = (offset & 0x1FFFFF) >> 3;
  RawWord &w = raw_ref(widx);
  if (bit < 64)
    w.data ^= uint64_t(1) << bit;
  else
    w.check ^= uint8_t(1 << (bit - 64));
  uint64_t d;
  int st = ecc.decode(w, d);
  ref_[widx] = {d, st >= 2};
}

RawWord SliceTb::bank_raw(uint32_t offset) { return raw_ref((offset & 0x1FFFFF) >> 3); }

Word SliceTb::logical(uint32_t offset) { return word_ref((offset & 0x1FFFFF) >> 3); }

bool SliceTb::bank_matches(uint32_t offset) {
  uint32_t base = (offset & 0x1FFFC0) >> 3;
  for (uint32_t i = 0; i < 8; i++) {
    uint64_t d;
    int st = ecc.decode(raw_ref(base + i), d);
    Word &w = word_ref(base + i);
    if ((st >= 2) != w.poison) return false;
    if (!w.poison && d != w.data) return false;
  }
  return true;
}

void SliceTb::tag_flip(int set, int way, int copy, int bit) {
  presence.taint(set);
  int b = (set * 8 + way) * 10 + bit;
  auto &arr = copy ? top->rootp->alp_slice__DOT__u_tags__DOT__tag_b_r : top->rootp->alp_slice__DOT__u_tags__DOT__tag_a_r;
  arr[b >> 5] ^= 1u << (b & 31);
}

#define RAM_PFX alp_slice__DOT__u_data__DOT__g_way__BRA__
#define RAM_MID __KET____DOT__u_ram__DOT__g_macro__DOT__g_row__BRA__0__KET____DOT__g_col__BRA__
#define RAM_SFX __KET____DOT__g_128x64__DOT__u_macro__DOT__mem
#define RAM_CAT(a, b, c, d, e) a##b##c##d##e
#define RAM_NAME(a, b, c, d, e) RAM_CAT(a, b, c, d, e)
#define RAM_COL(w, c) &rp->RAM_NAME(RAM_PFX, w, RAM_MID, c, RAM_SFX)
#define RAM_WAY(w) {RAM_COL(w, 0), RAM_COL(w, 1), RAM_COL(w, 2), RAM_COL(w, 3), RAM_COL(w, 4)}

VlUnpacked<QData, 128> &SliceTb::ram_col(int way, int col) {
  auto *rp = top->rootp;
  VlUnpacked<QData, 128> *cols[8][5] = {RAM_WAY(0), RAM_WAY(1), RAM_WAY(2), RAM_WAY(3),
                                        RAM_WAY(4), RAM_WAY(5), RAM_WAY(6), RAM_WAY(7)};
  return *cols[way][col];
}

#undef RAM_WAY
#undef RAM_COL
#undef RAM_NAME
#undef RAM_CAT
#undef RAM_SFX
#undef RAM_MID
#undef RAM_PFX

uint64_t SliceTb::ram_read(int way, int row, int col) { return ram_col(way, col)[row]; }

void SliceTb::ram_flip(int way, int row, int bit) { ram_col(way, bit >> 6)[row] ^= uint64_t(1) << (bit & 63); }

bool SliceTb::tag_valid(int set, int way) {
  int b = set * 8 + way;
  return (top->rootp->alp_slice__DOT__u_tags__DOT__valid_r[b >> 5] >> (b & 31)) & 1;
}

bool SliceTb::tag_dirty(int set, int way) {
  int b = set * 8 + way;
  return (top->rootp->alp_slice__DOT__u_tags__DOT__dirty_r[b >> 5] >> (b & 31)) & 1;
}

void SliceTb::reset() {
  top->i_rst_n = 0;
  top->i_req_valid = 0;
  top->i_req_kill = 0;
  top->i_mrsp_valid = 0;
  top->i_slice_id = slice_id;
  for (auto &q : bank_q_) q.clear();
  for (int i = 0; i < 4; i++) {
    top->i_clk = 0;
    top->eval();
    top->i_clk = 1;
    top->eval();
    cycle++;
  }
  top->i_rst_n = 1;
  outstanding_.clear();
  kill_next_ = 0;
  rq_pass_popped_ = false;
  line_reads.clear();
  k_target = k_scratch = 0;
  for (auto &v : resv_valid_) v = false;
  for (auto &v : mesh_valid_) v = false;
  presence.reset();
}

namespace {

bool removes_line(const Req &r) { return r.space == MEM && (r.op == CBO_FLUSH || r.op == CBO_INVAL); }

// a PARTITION write walks only when it raises k
bool walks(const Req &r, int k) {
  uint32_t a = r.addr & 0xFFF;
  bool write = r.space == SLICE_REG && r.op == STORE && r.size >= 2;
  return write && (a == 0x008 || (a == 0x000 && int(r.wdata & 7) > k));
}

}  // namespace

uint32_t SliceTb::key_of(const Req &r) const {
  if (r.space == MEM) return (r.addr & 0x1FFFFF) >> 6;
  if (r.space == SCRATCH) return 0x10000 | ((r.addr >> 6) & 0x1FF);
  return 0x20000;
}

void SliceTb::apply(Expect &e) {
  Req &r = e.req;
  Rsp &s = e.rsp;
  s.dst = r.src;
  s.ack = r.op == STORE || r.op >= CBO_CLEAN;
  uint32_t key = key_of(r);
  bool mesh = (r.src >> 5) & 1;
  int id = r.src & 31;
  auto clear_line = [&](uint32_t k) {
    for (int t = 0; t < 32; t++)
      if (resv_valid_[t] && resv_key_[t] == k) resv_valid_[t] = false;
    for (int m = 0; m < 4; m++)
      if (mesh_valid_[m] && mesh_key_[m] == k) mesh_valid_[m] = false;
  };
  auto mesh_live = [&](int m) { return mesh_valid_[m] && cycle < mesh_expire_[m]; };

  if (r.space == SLICE_REG) {
    uint32_t a = r.addr & 0xFFF;
    bool size_ok = r.size == 2 || r.size == 3;
    if (!size_ok || (r.op != LOAD && r.op != STORE)) {
      s.err = true;
      e.check_data = false;
    } else if (r.op == LOAD) {
      if (a == 0x000) {
        s.data = k_target;
      } else if (a == 0x010) {
        s.data = uint64_t(k_scratch) << 4;
        e.check_data = false;
      } else {
        s.err = true;
        e.check_data = false;
      }
    } else if (a == 0x000) {
      int k = r.wdata & 7;
      if (k > k_scratch) {
        for (int w = 8 - k; w < 8 - k_scratch; w++)
          for (auto &x : scratch_[w]) x = {0, false};
      } else {
        k_scratch = k;
      }
      k_target = k;
    } else if (a != 0x008) {
      s.err = true;
    }
    return;
  }

  Word *w;
  if (r.space == SCRATCH) {
    int way = (r.addr >> 12) & 7;
    if (way < 8 - k_scratch) {
      if (s.ack)
        s.err = true;
      else
        s.poison = true;
      e.check_data = false;
      return;
    }
    w = &scratch_[way][(r.addr & 0xFFF) >> 3];
  } else {
    w = &word_ref((r.addr & 0x1FFFFF) >> 3);
  }

  int sh = (r.addr & 7) * 8;
  uint64_t mask = size_mask(r.size) << sh;
  switch (r.op) {
    case LOAD:
    case LR:
      s.poison = w->poison;
      s.data = (w->data >> sh) & size_mask(r.size);
      e.check_data = !w->poison;
      if (r.op == LR) {
        if (!mesh) {
          resv_valid_[id] = true;
          resv_key_[id] = key;
        } else {
          int own = -1, freee = -1;
          for (int m = 0; m < 4; m++) {
            if (mesh_live(m) && mesh_id_[m] == id) own = m;
            if (!mesh_live(m) && freee < 0) freee = m;
          }
          int m = own >= 0 ? own : freee;
          if (m >= 0) {
            mesh_valid_[m] = true;
            mesh_id_[m] = id;
            mesh_key_[m] = key;
            mesh_expire_[m] = cycle + 1000;
          }
        }
      }
      break;
    case STORE:
    case SC: {
      bool ok = true;
      if (r.op == SC) {
        if (!mesh) {
          ok = resv_valid_[id] && resv_key_[id] == key;
          resv_valid_[id] = false;
        } else {
          ok = false;
          for (int m = 0; m < 4; m++) {
            if (mesh_live(m) && mesh_id_[m] == id) {
              ok = mesh_key_[m] == key;
              mesh_valid_[m] = false;
            }
          }
        }
        s.data = ok ? 0 : 1;
      }
      if (ok) {
        if (r.size == 3) {
          w->data = r.wdata;
          w->poison = r.wpoison;
        } else {
          w->data = (w->data & ~mask) | ((r.wdata << sh) & mask);
        }
        clear_line(key);
      }
      break;
    }
    case AMO: {
      uint64_t old = w->data;
      s.poison = w->poison;
      e.check_data = !w->poison;
      bool word = r.size == 2;
      bool upper = (r.addr >> 2) & 1;
      uint64_t a = word ? (upper ? old >> 32 : old & 0xFFFFFFFF) : old;
      s.data = a;
      if (w->poison) break;
      uint64_t b = r.wdata;
      int64_t as = word ? sext32(a) : int64_t(a), bs = word ? sext32(b) : int64_t(b);
      uint64_t au = word ? uint64_t(uint32_t(a)) : a, bu = word ? uint64_t(uint32_t(b)) : b;
      uint64_t res = 0;
      switch (r.amo) {
        case SWAP: res = b; break;
        case ADD: res = a + b; break;
        case XOR: res = a ^ b; break;
        case AND: res = a & b; break;
        case OR: res = a | b; break;
        case MIN: res = as < bs ? a : b; break;
        case MAX: res = as < bs ? b : a; break;
        case MINU: res = au < bu ? a : b; break;
        case MAXU: res = au < bu ? b : a; break;
      }
      if (word) {
        res &= 0xFFFFFFFF;
        w->data = upper ? ((old & 0xFFFFFFFF) | (res << 32)) : ((old & ~uint64_t(0xFFFFFFFF)) | res);
      } else {
        w->data = res;
      }
      clear_line(key);
      break;
    }
    case CBO_INVAL:
      if (r.space == MEM) {
        // the cached copy is dropped, memory is what the bank holds
        uint32_t base = (r.addr & 0x1FFFC0) >> 3;
        for (uint32_t i = 0; i < 8; i++) ref_.erase(base + i);
      }
      break;
    default:
      break;
  }
}

int SliceTb::issue(const Req &r, bool kill) {
  auto e = std::make_unique<Expect>();
  e->id = next_id_++;
  e->req = r;
  // a tag no request of this source is waiting with
  for (int tries = 0; tries < 64; tries++) {
    int t = next_tag_++ & 63;
    bool busy = false;
    for (auto *o : outstanding_)
      if (o->req.src == r.src && o->rsp.tag == t) busy = true;
    e->rsp.tag = t;
    if (!busy) break;
  }
  Expect *ep = e.get();
  expects_[ep->id] = std::move(e);

  top->i_req_valid = 1;
  auto &q = top->i_req;
  set_bits(q, RQ_OP, 4, r.op);
  set_bits(q, RQ_AMO, 4, r.amo);
  set_bits(q, RQ_SIZE, 2, r.size);
  set_bits(q, RQ_SPACE, 3, r.space);
  set_bits(q, RQ_ADDR, 32, r.addr);
  set_bits(q, RQ_WDATA, 64, r.wdata);
  set_bits(q, RQ_WPOISON, 1, r.wpoison);
  set_bits(q, RQ_SRC, 5, r.src & 31);
  set_bits(q, RQ_SRC + SRC_MESH_BIT, 1, (r.src >> 5) & 1);
  set_bits(q, RQ_SLOT, 2, ep->rsp.tag & 3);
  set_bits(q, RQ_GEN, 2, (ep->rsp.tag >> 2) & 3);
  set_bits(q, RQ_EPOCH, 2, (ep->rsp.tag >> 4) & 3);
  int guard = 0;
  for (;;) {
    top->i_clk = 0;
    top->eval();
    bool taken = top->o_req_ready;
    if (taken) {
      ep->accept_cycle = cycle;
      if (!kill) {
        uint32_t line = (r.addr & 0x1FFFFF) >> 6;
        if (r.space == MEM && (r.op == LOAD || r.op == LR || r.op == AMO)) {
          ep->missed = presence.classify(line, cycle);
        }
        if (r.space == MEM) ep->settled_hit = presence.opened(line, r.op == CBO_CLEAN, removes_line(r), cycle);
        ep->walks = walks(r, k_target);
        if (ep->walks) presence.walk_opened();
        apply(*ep);
        if (poison_next) {
          ep->rsp.poison = true;
          ep->check_data = false;
          poison_next = false;
        }
        outstanding_.push_back(ep);
      } else {
        ep->done = true;
      }
    }
    step();
    if (taken) break;
    if (++guard > 20000) {
      fail("request never accepted");
      dump();
      break;
    }
  }
  top->i_req_valid = 0;
  kill_next_ = kill;
  return ep->id;
}

void SliceTb::on_response(const Rsp &r) {
  for (size_t i = 0; i < outstanding_.size(); i++) {
    Expect *e = outstanding_[i];
    if (e->rsp.dst != r.dst || e->rsp.tag != r.tag) continue;
    char buf[256];
    if (r.ack != e->rsp.ack || r.err != e->rsp.err || r.poison != e->rsp.poison ||
        (e->check_data && r.data != e->rsp.data)) {
      std::snprintf(buf, sizeof buf,
                    "response op %d addr %08x src %02x: got ack %d err %d poison %d data %016lx, "
                    "expected ack %d err %d poison %d data %016lx",
                    e->req.op, e->req.addr, e->req.src, r.ack, r.err, r.poison, (unsigned long)r.data,
                    e->rsp.ack, e->rsp.err, e->rsp.poison, (unsigned long)e->rsp.data);
      fail(buf);
    }
    if (e->missed == SlicePresence::kOpen) {
      stats["missed bit open"]++;
    } else {
      bool load_like = e->req.space == MEM && (e->req.op == LOAD || e->req.op == LR || e->req.op == AMO);
      stats[e->missed == SlicePresence::kMiss ? "missed bit set"
            : load_like                      ? "missed bit clear on a hit"
                                             : "missed bit clear, other"]++;
      if (r.missed != (e->missed == SlicePresence::kMiss)) {
        std::snprintf(buf, sizeof buf, "response op %d addr %08x src %02x accepted %lu: missed bit %d, expected %d",
                      e->req.op, e->req.addr, e->req.src, (unsigned long)e->accept_cycle, r.missed, int(e->missed));
        fail(buf);
      }
    }
    if (e->req.space == MEM)
      presence.closed((e->req.addr & 0x1FFFFF) >> 6, e->settled_hit, removes_line(e->req), e->accept_cycle, cycle);
    if (e->walks) presence.walk_closed((e->req.addr & 0xFFF) == 0x008, e->accept_cycle, cycle);
    e->rsp_cycle = cycle;
    e->missed_seen = r.missed;
    e->done = true;
    outstanding_.erase(outstanding_.begin() + i);
    return;
  }
  char buf[128];
  std::snprintf(buf, sizeof buf, "unexpected response dst %02x tag %d", r.dst, r.tag);
  fail(buf);
}

void SliceTb::mem_cycle() {
  // one response a cycle, each bank in order
  top->i_mrsp_valid = 0;
  std::vector<int> ready;
  for (int b = 0; b < 8; b++) {
    if (bank_q_[b].empty()) continue;
    MemOp &m = bank_q_[b].front();
    if (m.ready > cycle) continue;
    if (m.we && hold_writes && ((held_banks >> b) & 1)) continue;
    ready.push_back(b);
  }
  if (ready.empty()) return;
  int b = ready[rng() % ready.size()];
  MemOp m = bank_q_[b].front();
  bank_q_[b].pop_front();
  auto &s = top->i_mrsp;
  top->i_mrsp_valid = 1;
  set_bits(s, MS_ID, 4, m.id);
  set_bits(s, MS_ACK, 1, m.we);
  for (int w = 0; w < 4; w++) {
    uint32_t widx = m.row * 4 + w;
    if (m.we) {
      bank_[widx] = m.words[w];
    } else {
      RawWord &x = raw_ref(widx);
      set_bits(s, MS_RDATA + w * 72, 64, x.data);
      set_bits(s, MS_RDATA + w * 72 + 64, 8, x.check);
    }
  }
  if (!m.we) presence.beat_arrived(m.row >> 1, (m.row & 1) != 0, cycle);
  if (m.we) {
    write_ack_cycles.push_back(cycle);
    last_write_ack[m.row >> 1] = cycle;
  }
}

void SliceTb::step() {
  top->i_req_kill = kill_next_;
  kill_next_ = 0;
  top->i_mreq_ready = int(rng() % 100) < mreq_ready_pct;
  mem_cycle();
  top->i_clk = 0;
  top->eval();
  int dst = int(get_bits(top->o_rsp, RS_DST, 5) | (get_bits(top->o_rsp, RS_DST + SRC_MESH_BIT, 1) << 5));
  bool own = !((dst >> 5) & 1) && ((dst >> 2) & 7) == slice_id;
  top->i_rsp_ready = own || int(rng() % 100) < rsp_ready_pct;
  top->eval();

  if (top->o_rsp_valid && top->i_rsp_ready) {
    Rsp r;
    r.dst = dst;
    r.ack = get_bits(top->o_rsp, RS_ACK, 1);
    r.tag = int(get_bits(top->o_rsp, RS_SLOT, 2) | (get_bits(top->o_rsp, RS_GEN, 2) << 2) |
                (get_bits(top->o_rsp, RS_EPOCH, 2) << 4));
    r.data = get_bits(top->o_rsp, RS_DATA, 64);
    r.poison = get_bits(top->o_rsp, RS_POISON, 1);
    r.err = get_bits(top->o_rsp, RS_ERR, 1);
    r.missed = get_bits(top->o_rsp, RS_MISSED, 1);
    on_response(r);
  }
  if (top->o_mreq_valid && top->i_mreq_ready) {
    MemOp m;
    m.we = get_bits(top->o_mreq, MQ_WE, 1);
    m.row = uint32_t(get_bits(top->o_mreq, MQ_ROW, 16));
    m.id = int(get_bits(top->o_mreq, MQ_ID, 4));
    for (int w = 0; w < 4; w++) {
      m.words[w].data = get_bits(top->o_mreq, MQ_WDATA + w * 72, 64);
      m.words[w].check = uint8_t(get_bits(top->o_mreq, MQ_WDATA + w * 72 + 64, 8));
    }
    int span = mem_delay_max - mem_delay_min + 1;
    m.ready = cycle + mem_delay_min + (rng() % span) + (m.we ? write_ack_extra : 0);
    if (!m.we && (m.row & 1) == 0) {
      presence.read_issued(m.row >> 1, cycle);
      line_reads[m.row >> 1]++;
    }
    int bank = (m.row >> 1) & 7;
    if (!bank_q_[bank].empty() && bank_q_[bank].back().ready > m.ready) m.ready = bank_q_[bank].back().ready;
    bank_q_[bank].push_back(m);
  }
  corrected += top->o_err_corrected;
  uncorrected += top->o_err_uncorrected;
  tag_errors += top->o_err_tag;

  auto *rp = top->rootp;
  if (rp->alp_slice__DOT__rq_count) stats["replay queue busy cycles"]++;
  if (rp->alp_slice__DOT__mshr_refetch) stats["refetches"]++;
  if (rp->alp_slice__DOT__mshr_retry) stats["replays retried"]++;
  if (rp->alp_slice__DOT__s2_valid_r && rp->alp_slice__DOT__s2_replay_stale) stats["replays dropped"]++;
  if (rp->alp_slice__DOT__s2_valid_r && rp->alp_slice__DOT__s2_rq_stale) stats["replay-queue retries dropped"]++;
  if (rp->alp_slice__DOT__s0_rq && rp->alp_slice__DOT__rq_inflight_r) stats["replay-queue retries behind another"]++;
  // a retry that fails after one of its pass succeeded, with another in flight behind it
  if (rp->alp_slice__DOT__act_rq_fail && rq_pass_popped_ && rp->alp_slice__DOT__rq_inflight_r > 1)
    stats["replay-queue failures inside a pass"]++;
  if (rp->alp_slice__DOT__s0_rq && !rp->alp_slice__DOT__rq_inflight_r) rq_pass_popped_ = false;
  if (rp->alp_slice__DOT__act_rq_pop) rq_pass_popped_ = true;
  if (rp->alp_slice__DOT__u_word__DOT__fwd) stats["forwarded lookups"]++;
  if (rp->alp_slice__DOT__u_rsp__DOT__i_hold) stats["acks held for write-backs"]++;
  if (rp->alp_slice__DOT__u_victim__DOT__i_cap && !rp->alp_slice__DOT__u_victim__DOT__i_cap_half)
    stats["victim captures"]++;
  if (rp->alp_slice__DOT__u_mshr__DOT__i_push) stats["secondary requests"]++;
  if (rp->alp_slice__DOT__s3_valid_r) stats["amo writes"]++;
  if (rp->alp_slice__DOT__u_walker__DOT__i_op_abort && rp->alp_slice__DOT__u_walker__DOT__i_op_done)
    stats["walker aborts"]++;
  if (probe) probe();

  top->i_clk = 1;
  top->eval();
  cycle++;
}

void SliceTb::idle(int n) {
  for (int i = 0; i < n; i++) step();
}

bool SliceTb::quiet() {
  if (!outstanding_.empty()) return false;
  for (auto &q : bank_q_)
    if (!q.empty()) return false;
  return !top->o_mreq_valid;
}

bool SliceTb::drain(int limit) {
  int quiet_for = 0;
  for (int i = 0; i < limit; i++) {
    step();
    quiet_for = quiet() ? quiet_for + 1 : 0;
    if (quiet_for > 40) return true;
  }
  char buf[96];
  std::snprintf(buf, sizeof buf, "not drained: %zu responses outstanding", outstanding_.size());
  fail(buf);
  dump();
  outstanding_.clear();
  return false;
}

void SliceTb::forget_line(uint32_t offset) {
  uint32_t base = (offset & 0x1FFFC0) >> 3;
  for (uint32_t i = 0; i < 8; i++) ref_.erase(base + i);
}

void SliceTb::dump() {
  auto *r = top->rootp;
  for (auto *e : outstanding_)
    std::printf("    waiting: op %d space %d addr %08x src %02x tag %d accepted %lu\n", e->req.op, e->req.space,
                e->req.addr, e->req.src, e->rsp.tag, (unsigned long)e->accept_cycle);
  std::printf("    mshr valid %02x", int(r->alp_slice__DOT__u_mshr__DOT__valid_r));
  for (int m = 0; m < 8; m++) {
    if (!((r->alp_slice__DOT__u_mshr__DOT__valid_r >> m) & 1)) continue;
    int st = int((r->alp_slice__DOT__u_mshr__DOT__state_r >> (3 * m)) & 7);
    int cnt = int((r->alp_slice__DOT__u_mshr__DOT__count_r >> (3 * m)) & 7);
    uint32_t line = uint32_t(get_bits(r->alp_slice__DOT__u_mshr__DOT__line_r, 15 * m, 15));
    std::printf(" [%d st %d cnt %d line %05x]", m, st, cnt, line);
  }
  std::printf("\n    rq %d kick %d inflight %d evq %d second %d ackw %d credit %d walker %d\n",
              int(r->alp_slice__DOT__rq_count), int(r->alp_slice__DOT__rq_kick_r),
              int(r->alp_slice__DOT__rq_inflight_r), int(r->alp_slice__DOT__evq_count_r),
              int(r->alp_slice__DOT__evict_second_r), int(r->alp_slice__DOT__u_rsp__DOT__hold_valid_r),
              int(r->alp_slice__DOT__fill_credit_r), int(r->alp_slice__DOT__u_walker__DOT__state_r));
  std::printf("    vb state %02x sent %02x acked %02x ready %d\n", int(r->alp_slice__DOT__u_victim__DOT__state_r),
              int(r->alp_slice__DOT__u_victim__DOT__sent_r), int(r->alp_slice__DOT__u_victim__DOT__acked_r),
              int(top->o_req_ready));
}
