#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "../tests/cases/mesh_hol.h"
#include "alp_mesh_world.h"

namespace alp {

namespace {

// remote timeouts must not fire while a VC is held, so the tick is slowed far down
constexpr uint32_t kSlowTick = 0x10000;

// Head-of-line bounds of the mesh interface. A request of one VC waits behind the other VC's
// stalled requests in the switch path for fewer than 54 credits of that VC. A request at the head
// of its slice queue is shown at most NUM_SLICES - 1 cycles late, and its answer may wait up to
// four more cycles in the injection round robin. Line writes come in at one flit a cycle.
constexpr uint64_t kVcHoldCredits = 54;
constexpr uint64_t kSliceHoldBound = 7 + 4;
constexpr double kLineRateMin = 0.9;

// the stalled VC gets one credit back every so many cycles while the probes wait
constexpr uint64_t kCreditGap = 20;

constexpr unsigned kWorldLatency = 10;
constexpr uint64_t kStallQuiet = 300;
constexpr uint64_t kProbeWait = 4000;
constexpr uint64_t kPhaseLimit = 60000;
constexpr unsigned kIngressBatches = 8;
constexpr unsigned kBusyPerBatch = 4;
constexpr unsigned kFreePerBatch = 2;
constexpr uint64_t kIngressOff = 0x1C0000;
constexpr uint32_t kLineBase = 0x6000;
constexpr unsigned kLines = 16;
constexpr unsigned kRequester = 4;
constexpr unsigned kLineSender = 1;

uint64_t wide_bits(const VlWide<17> &v, unsigned lsb, unsigned width) {
  uint64_t out = 0;
  for (unsigned b = 0; b < width; b++) out |= (uint64_t)((v[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1) << b;
  return out;
}

Flit flit_at(const VlWide<17> &v, unsigned dir) {
  unsigned base = dir * kFlitBits;
  Flit f;
  f.lo = wide_bits(v, base, 64);
  f.hi = wide_bits(v, base + 64, 64);
  f.poison = (unsigned)wide_bits(v, base + kFlitPoisonLsb, 2);
  f.vc = (unsigned)wide_bits(v, base + kFlitVcLsb, 2);
  f.tail = wide_bits(v, base + kFlitTailBit, 1);
  f.head = wide_bits(v, base + kFlitHeadBit, 1);
  return f;
}

// flits on the east link in both directions and requests entering on the south link
struct LinkWatch {
  Tb &tb;
  explicit LinkWatch(Tb &t) : tb(t) {}
  int vc_of[32];
  uint64_t out_flits[kMeshVcs] = {};
  uint64_t out_last[kMeshVcs] = {};
  uint64_t in_flits = 0, in_first = 0, in_last = 0;
  std::map<uint32_t, uint64_t> entered;

  // the first request of each thread after a mark, and the credits returned by then
  uint64_t mark = UINT64_MAX;
  unsigned credits_returned = 0;
  std::map<unsigned, unsigned> credits_at_first;

  void sample() {
    Valp_cluster *d = tb.dut;
    if ((d->o_mesh_valid >> kDirE) & 1) {
      Flit f = flit_at(d->o_mesh_flit, kDirE);
      out_flits[f.vc]++;
      out_last[f.vc] = tb.cycle;
      if (f.head && f.get(kKind, kKindW) == PKT_REQ) {
        unsigned id = (unsigned)f.get(kId, kIdW);
        vc_of[id] = (int)f.vc;
        if (tb.cycle >= mark && !credits_at_first.count(id)) credits_at_first[id] = credits_returned;
      }
    }
    if ((d->i_mesh_valid >> kDirE) & 1) {
      if (!in_flits) in_first = tb.cycle;
      in_flits++;
      in_last = tb.cycle;
    }
    if ((d->i_mesh_valid >> kDirS) & 1) {
      Flit f = flit_at(d->i_mesh_flit, kDirS);
      if (f.head) entered[RetTag::of(f).key()] = tb.cycle;
    }
  }
};

struct Hol {
  Tb &tb;
  MeshWorld &w;
  LinkWatch watch;
  unsigned open = 0;
  Hol(Tb &t, MeshWorld &world) : tb(t), w(world), watch(t) { std::fill(watch.vc_of, watch.vc_of + 32, -1); }

  void gate(unsigned phase) { tb.reg_write(REG_MAILBOX + 4 * HOL_GATE_MAILBOX, phase); }

  bool reached(uint32_t threads, unsigned phase) {
    WorldCluster &report = w.cluster(HOL_REPORT_CLUSTER);
    for (unsigned t = 0; t < 32; t++)
      if (((threads >> t) & 1) && report.read(HOL_DONE_OFF + 8 * t, 8) < phase) return false;
    return true;
  }

  bool wait_done(uint32_t threads, unsigned phase, const char *what) {
    return tb.run_until([&] { return reached(threads, phase); }, kPhaseLimit, what);
  }

  uint64_t figure(unsigned thread, unsigned index) {
    return w.cluster(HOL_REPORT_CLUSTER).read(HOL_FIGURE_OFF + 8 * (HOL_FIG_WORDS * thread + index), 8);
  }

  // batches of loads from the south requester, most to slice 0 and the rest to slice 1
  bool ingress(const char *label, uint64_t *worst_free, uint64_t *worst_busy) {
    *worst_free = *worst_busy = 0;
    unsigned serial = 0;
    for (unsigned batch = 0; batch < kIngressBatches; batch++) {
      open = 0;
      for (unsigned j = 0; j < kBusyPerBatch + kFreePerBatch; j++) {
        bool free_slice = j >= kBusyPerBatch;
        uint64_t tag = free_slice ? 0x09 : 0x08;
        uint64_t off = kIngressOff + 64 * serial++;
        Flit f = w.request(kRequester, w.own, OP_LOAD, 0, 8, tag << 21 | off, 0);
        f.set(kId, kIdW, j);
        Outstanding o;
        o.op = OP_LOAD;
        o.value = 0;
        o.on_answer = [this, free_slice, worst_free, worst_busy](const Flit &answer) {
          auto it = watch.entered.find(RetTag::of(answer).key());
          if (it == watch.entered.end()) {
            tb.error("ingress: answer to a request that never entered the cluster");
          } else {
            uint64_t latency = tb.cycle - it->second;
            uint64_t &worst = free_slice ? *worst_free : *worst_busy;
            worst = std::max(worst, latency);
            watch.entered.erase(it);
          }
          open--;
        };
        open++;
        w.issue(kRequester, kDirS, f, o);
      }
      if (!tb.run_until([&] { return open == 0; }, 4000, label)) return false;
    }
    return true;
  }
};

int scenario_mesh_hol(Tb &tb) {
  MeshWorld &w = mesh_world(tb);
  std::vector<uint32_t> words = read_words(plusarg_str("image", ""));
  if (words.empty()) {
    tb.error("no program image");
    return 1;
  }
  if (!boot(tb, w) || !load_image(tb, words)) return 1;
  tb.reg_write(REG_TICK_PERIOD, kSlowTick);
  Hol hol(tb, w);
  tb.samplers.push_back([&] { hol.watch.sample(); });
  w.latency_min = w.latency_max = kWorldLatency;
  for (unsigned d = 0; d < kMeshDirs; d++) w.link(d).gap_percent = 0;
  WorldCluster &data = w.cluster(HOL_DATA_CLUSTER);
  for (unsigned i = 0; i < HOL_DATA_WORDS; i++) data.write(HOL_DATA_OFF + 8 * i, 8, HOL_PATTERN(i));

  const uint32_t threads = HOL_THREADS;
  tb.reg_write(REG_BOOT_PC, (uint32_t)kLocalBase);
  tb.reg_write(REG_BAR_PRESET, 0x55);
  tb.retire.set_participants(threads, 0x55);
  tb.reg_write(REG_RUN_START, threads);

  // the VC of every thread, as its first request shows it
  hol.gate(HOL_PHASE_WARM);
  if (!hol.wait_done(threads, HOL_PHASE_WARM, "the first request of every thread")) return 1;
  int held = hol.watch.vc_of[0];
  uint32_t flooders = 0, probes = 0;
  int probe_far = -1, probe_near = -1;
  for (unsigned t = 0; t < 28; t++) {
    int vc = hol.watch.vc_of[t];
    if (vc < 0) tb.error("thread %u: no request seen on the east link", t);
    if (vc == held && t < 16) flooders |= 1u << t;
    if (vc >= 0 && vc != held && t >= 16 && probe_far < 0) probe_far = (int)t;
    if (vc >= 0 && vc != held && t < 16 && probe_near < 0) probe_near = (int)t;
  }
  if (probe_far < 0 || probe_near < 0 || !flooders) {
    tb.error("no thread on the other VC to probe with (VC of thread 0 is %d)", held);
    return 1;
  }
  probes = 1u << probe_far | 1u << probe_near;
  tb.note("VC %d held for threads %#x, probes %d (own quad free) and %d (quad shared)", held, flooders, probe_far,
          probe_near);
  tb.reg_write(REG_MAILBOX + 4 * HOL_FLOOD_MAILBOX, flooders);
  tb.reg_write(REG_MAILBOX + 4 * HOL_PROBE_MAILBOX, probes);
  hol.gate(HOL_PHASE_IDLE);
  if (!hol.wait_done(threads, HOL_PHASE_IDLE, "the idle probes")) return 1;

  // the east neighbor stops returning credits of the flood's VC, and the probes go once it stands
  w.link(kDirE).credit_hold[held] = true;
  uint64_t before = hol.watch.out_flits[held];
  hol.gate(HOL_PHASE_FLOOD);
  if (!tb.run_until(
          [&] {
            return hol.watch.out_flits[held] >= before + kMeshVcDepth &&
                   tb.cycle - hol.watch.out_last[held] > kStallQuiet;
          },
          kPhaseLimit, "the flood to stall"))
    return 1;
  // the stalled VC gets its credits back one at a time while the probes wait
  hol.watch.mark = tb.cycle;
  hol.gate(HOL_PHASE_PROBE);
  uint64_t probe_start = tb.cycle;
  MeshLink &east = w.link(kDirE);
  while (!hol.reached(probes, HOL_PHASE_FLOOD) && tb.cycle - probe_start < kProbeWait && !tb.watchdog_fired) {
    for (uint64_t i = 0; i < kCreditGap; i++) tb.step();
    east.credit_allow[held]++;
    hol.watch.credits_returned++;
  }
  if (!hol.reached(probes, HOL_PHASE_FLOOD)) tb.note("probes still waiting after %" PRIu64 " cycles", kProbeWait);
  east.credit_hold[held] = false;
  east.credit_allow[held] = 0;
  if (!hol.wait_done(threads, HOL_PHASE_FLOOD, "the flood to drain")) return 1;
  for (int p : {probe_far, probe_near}) {
    uint64_t idle = hol.figure(p, HOL_FIG_IDLE_WORST), stalled = hol.figure(p, HOL_FIG_STALL_WORST);
    uint64_t held_back = stalled > idle ? stalled - idle : 0;
    auto first = hol.watch.credits_at_first.find((unsigned)p);
    unsigned credits = first == hol.watch.credits_at_first.end() ? UINT32_MAX : first->second;
    printf("mesh hol: VC %d request of thread %d (%s), load-to-use %" PRIu64 " to %" PRIu64 " idle, %" PRIu64
           " to %" PRIu64 " behind a stalled VC %d, held back %" PRIu64 " cycles and %u returned credits (bound %" PRIu64
           " credits)\n",
           1 - held, p, p == probe_far ? "own quad free" : "quad shared with the flood", hol.figure(p, HOL_FIG_IDLE_BEST),
           idle, hol.figure(p, HOL_FIG_STALL_BEST), stalled, held, held_back, credits, kVcHoldCredits);
    if (credits >= kVcHoldCredits)
      tb.error("thread %d: a VC %d request waited for %u credits of the stalled VC %d", p, 1 - held, credits, held);
  }

  // requests for a free slice among requests for a slice that every thread hammers
  uint64_t idle_free, idle_busy, busy_free, busy_busy;
  if (!hol.ingress("the idle ingress batches", &idle_free, &idle_busy)) return 1;
  hol.gate(HOL_PHASE_HAMMER);
  for (int i = 0; i < 1000; i++) tb.step();
  if (!hol.ingress("the ingress batches beside a busy slice", &busy_free, &busy_busy)) return 1;
  hol.gate(HOL_PHASE_QUIET);
  if (!hol.wait_done(threads, HOL_PHASE_HAMMER, "the hammer to stop")) return 1;
  uint64_t slice_held = busy_free > idle_free ? busy_free - idle_free : 0;
  printf("mesh hol: free-slice request worst %" PRIu64 " cycles idle, %" PRIu64
         " beside a busy slice (busy-slice requests %" PRIu64 " and %" PRIu64 "), held back %" PRIu64
         " cycles (bound %" PRIu64 ")\n",
         idle_free, busy_free, idle_busy, busy_busy, slice_held, kSliceHoldBound);
  if (busy_busy <= idle_busy) tb.error("slice 0 was not busy: its requests took %" PRIu64 " cycles", busy_busy);
  if (slice_held > kSliceHoldBound)
    tb.error("a request for a free slice held back %" PRIu64 " cycles behind a busy slice", slice_held);

  // back-to-back line writes from the east neighbor
  uint64_t line_words[kLines][8];
  hol.watch.in_flits = 0;
  unsigned acked = 0;
  for (unsigned i = 0; i < kLines; i++) {
    for (unsigned k = 0; k < 8; k++) line_words[i][k] = tb.rng();
    Packet p = w.line_write(kLineSender, w.own, kLineBase + i, line_words[i], 0);
    Flit head = p[0];
    head.set(kId, kIdW, i);
    Outstanding o;
    o.op = OP_STORE;
    o.check_value = false;
    o.on_answer = [&acked](const Flit &) { acked++; };
    w.issue(kLineSender, kDirE, head, o, Packet(p.begin() + 1, p.end()));
  }
  if (!tb.run_until([&] { return acked == kLines; }, 20000, "the line write acknowledgments")) return 1;
  uint64_t span = hol.watch.in_last - hol.watch.in_first + 1;
  double rate = (double)hol.watch.in_flits / (double)span;
  printf("mesh hol: %" PRIu64 " flits of %u line writes taken in %" PRIu64 " cycles, %.2f flits a cycle (at least %.2f)\n",
         hol.watch.in_flits, kLines, span, rate, kLineRateMin);
  if (hol.watch.in_flits != kLines * (1 + kLineDataFlits))
    tb.error("line writes: %" PRIu64 " flits on the east link, expected %u", hol.watch.in_flits,
             kLines * (1 + kLineDataFlits));
  if (rate < kLineRateMin) tb.error("incoming line writes at %.2f flits a cycle", rate);
  unsigned wrong = 0;
  for (unsigned i = 0; i < kLines; i++)
    for (unsigned k = 0; k < 8; k++) {
      uint32_t off = (kLineBase + i) * 64 + 8 * k;
      uint64_t got = (uint64_t)tb.window_read(off + 4) << 32 | tb.window_read(off);
      if (got != line_words[i][k] && wrong++ < 4)
        tb.error("line %#x word %u reads %#" PRIx64 ", written %#" PRIx64, kLineBase + i, k, got, line_words[i][k]);
    }

  hol.gate(HOL_PHASE_END);
  uint32_t passed = 0;
  tb.run_until(
      [&] {
        for (unsigned t = 0; t < 32; t++)
          if (((threads & ~passed) >> t) & 1) {
            uint32_t v = tb.reg_read(REG_MAILBOX + 4 * t);
            if (v == kMailboxPass) passed |= 1u << t;
            else if (v != 0) {
              tb.error("thread %u reported %#x", t, v);
              return true;
            }
          }
        return passed == threads;
      },
      kPhaseLimit, "every thread to report");
  tb.reg_write(REG_RUN_STOP, threads);
  tb.run_until([&] { return (tb.reg_read(REG_STOPPED) & threads) == threads; }, 20000, "the threads to stop");
  tb.retire.finish();
  tb.samplers.clear();
  w.finish();
  check_err_mesh(tb, w, "end");
  return tb.errors ? 1 : 0;
}

ScenarioRegistration mesh_hol_registration("mesh_hol", scenario_mesh_hol);

}  // namespace

}  // namespace alp
