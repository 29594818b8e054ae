#ifndef ALP_MESH_WORLD_H
#define ALP_MESH_WORLD_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "alp_tb.h"

namespace alp {

constexpr unsigned kMeshDirs = 4;
constexpr unsigned kMeshVcs = 4;
constexpr unsigned kMeshVcDepth = 4;
constexpr unsigned kDirN = 0, kDirE = 1, kDirS = 2, kDirW = 3;
constexpr unsigned kMeshClusters = 16;
constexpr unsigned kLineDataFlits = 4;

// flit_t on the link ports: data, then poison, vc, tail and head above it
constexpr unsigned kFlitBits = 134;
constexpr unsigned kFlitPoisonLsb = 128;
constexpr unsigned kFlitVcLsb = 130;
constexpr unsigned kFlitTailBit = 132;
constexpr unsigned kFlitHeadBit = 133;

// head fields, by their top bit, from bit 127 down
constexpr unsigned kUndeliv = 127;
constexpr unsigned kHdrPar = 126;
constexpr unsigned kRetPar = 125;
constexpr unsigned kKind = 124, kKindW = 3;
constexpr unsigned kDst = 121, kClusterW = 4;
constexpr unsigned kSrc = 117;
constexpr unsigned kId = 113, kIdW = 5;
constexpr unsigned kSlot = 108, kSlotW = 2;
constexpr unsigned kGen = 106, kGenW = 2;
constexpr unsigned kEpoch = 104, kEpochW = 2;
constexpr unsigned kRun = 102, kRunW = 2;
constexpr unsigned kRetFieldsW = kClusterW + kIdW + kSlotW + kGenW + kEpochW + kRunW;
constexpr unsigned kBodyTop = 100;

// request body
constexpr unsigned kOp = 100, kOpW = 4;
constexpr unsigned kAmo = 96, kAmoW = 4;
constexpr unsigned kSize = 92, kSizeW = 2;
constexpr unsigned kAddr = 90, kAddrW = 26;
constexpr unsigned kWpoison = 64;
constexpr unsigned kWdata = 63;

// response body
constexpr unsigned kAck = 100;
constexpr unsigned kPoison = 99;
constexpr unsigned kErr = 98;
constexpr unsigned kRdata = 97;

// line write head
constexpr unsigned kLine = 100, kLineW = 15;

enum PktKind : unsigned { PKT_REQ = 0, PKT_RSP = 1, PKT_LINE = 2, PKT_LINE_ACK = 3 };
enum MemOp : unsigned { OP_LOAD = 0, OP_STORE = 1, OP_LR = 2, OP_SC = 3, OP_AMO = 4 };
enum AmoOp : unsigned {
  AMO_SWAP = 0,
  AMO_ADD = 1,
  AMO_XOR = 2,
  AMO_AND = 3,
  AMO_OR = 4,
  AMO_MIN = 5,
  AMO_MAX = 6,
  AMO_MINU = 7,
  AMO_MAXU = 8
};

constexpr unsigned kTagPrivate = 0;
constexpr unsigned kTagAll = 1;
constexpr unsigned kTagReserved = 0x10;

struct Flit {
  bool head = false;
  bool tail = false;
  unsigned vc = 0;
  unsigned poison = 0;
  uint64_t hi = 0;
  uint64_t lo = 0;
  uint64_t get(unsigned msb, unsigned width) const;
  void set(unsigned msb, unsigned width, uint64_t value);
  bool operator==(const Flit &o) const {
    return head == o.head && tail == o.tail && vc == o.vc && poison == o.poison && hi == o.hi && lo == o.lo;
  }
  bool operator<(const Flit &o) const;
};
using Packet = std::vector<Flit>;
bool ends_in_error_tail(const Packet &p);

uint64_t parity(uint64_t v);
unsigned ret_parity(const Flit &f);
unsigned hdr_parity(const Flit &f);
void seal(Flit &f);
std::string describe(const Flit &f);
uint64_t amo_apply(unsigned amo, unsigned bytes, uint64_t old, uint64_t operand);
unsigned cluster_x(unsigned id);
unsigned cluster_y(unsigned id);

// return fields of a packet, compared as one number
struct RetTag {
  unsigned src = 0, id = 0, slot = 0, gen = 0, epoch = 0, run = 0;
  uint32_t key() const { return src << 13 | id << 8 | slot << 6 | gen << 4 | epoch << 2 | run; }
  void put(Flit &f) const;
  static RetTag of(const Flit &f);
};

class MeshWorld;

// one neighbor port: a flit-level sender and receiver with credits and link-up
class MeshLink {
 public:
  MeshLink(Tb &tb, MeshWorld &world, unsigned dir) : tb_(tb), world_(world), dir_(dir) {}
  void drive(Valp_cluster *d);
  void sample(Valp_cluster *d);
  void send(const Packet &p);
  void go_down(unsigned low_cycles, unsigned after_flits = 0);
  void hold_down(bool hold);
  // the neighbor's own reset: link-up low for low_cycles, and after credit_wait cycles a high
  // link-up of the cluster is taken as a rise, as a router does after its reset
  void restart(unsigned low_cycles, unsigned credit_wait);
  unsigned credits(unsigned vc) const { return credits_[vc]; }
  bool idle() const;
  bool ready() const { return tx_live_; }
  bool can_send(unsigned vc) const;
  unsigned dir() const { return dir_; }
  uint64_t flits_in = 0, flits_out = 0, cut_in = 0, cut_out = 0;
  uint64_t credits_ignored = 0, falls = 0, went_live = 0, late_flits = 0;
  unsigned gap_percent = 20;
  unsigned credit_delay_max = 3;
  // cycles of link-up low after the cluster's link-up fell, 2 to 7 at random when 0
  unsigned fall_low_cycles = 0;
  // credits of a held VC are kept back until released, as from a full receiver
  bool credit_hold[kMeshVcs] = {};
  unsigned credit_allow[kMeshVcs] = {};

 private:
  void link_lost(bool cluster_fell);
  void deliver(unsigned vc);
  Tb &tb_;
  MeshWorld &world_;
  unsigned dir_;

  // toward the cluster
  std::deque<Packet> queue_[kMeshVcs];
  size_t sent_in_packet_[kMeshVcs] = {};
  unsigned credits_[kMeshVcs] = {};
  bool tx_live_ = false;
  bool cluster_up_ = false;
  bool saw_fall_ = true;
  int drive_vc_ = -1;
  bool armed_down_ = false;
  unsigned down_after_flits_ = 0;
  unsigned pending_low_ = 0;
  bool restarting_ = false;
  unsigned restart_left_ = 0;

  // from the cluster
  bool my_up_ = true;
  bool held_ = false;
  bool drove_up_ = false;
  unsigned low_run_ = 0;
  unsigned low_left_ = 0;
  unsigned occupancy_[kMeshVcs] = {};
  std::deque<uint64_t> credit_due_[kMeshVcs];
  bool drive_credit_[kMeshVcs] = {};
  Packet open_[kMeshVcs];
};

// what a requester of the harness expects back for one request. A request to the cluster
// that a cluster reset may catch gets its data or an error answer from the cluster, exactly once.
enum class Expect { kData, kError, kNone, kDataOrNone, kAnyOrNone, kDataOrError };

struct Outstanding {
  Flit request;
  Expect expect = Expect::kData;
  unsigned kind = PKT_REQ;
  unsigned op = OP_LOAD;
  unsigned bytes = 8;
  uint64_t offset = 0;
  uint64_t value = 0;
  bool check_value = true;
  uint64_t issue_cycle = 0;
  // the cluster reset that caught the request, counted from 1, and whether it was sent before it
  unsigned reset = 0;
  bool before_reset = false;
  std::function<void(const Flit &)> on_answer;
};

// a cluster of the harness beyond one link: a memory for the cluster's remote
// requests, and a requester that sends into or through the cluster
struct WorldCluster {
  enum class Behavior { kNormal, kSilent, kCorrupt };
  unsigned id = 0;
  Behavior behavior = Behavior::kNormal;
  unsigned inject_dir = kDirE;
  std::map<uint64_t, uint8_t> memory;
  std::set<uint64_t> poisoned;
  std::map<uint32_t, uint64_t> reservations;
  std::map<uint32_t, Outstanding> outstanding;
  unsigned next_tag = 0;
  uint64_t requests_served = 0, responses_corrupted = 0, requests_swallowed = 0;
  uint64_t read(uint64_t offset, unsigned bytes) const;
  void write(uint64_t offset, unsigned bytes, uint64_t value);
};

// an answer that a neighbor keeps back until the scenario sends it
struct HeldAnswer {
  Flit request;
  Packet answer;
  unsigned dir = 0;
  // cycle in which the request or line write reached the neighbor
  uint64_t arrived = 0;
  bool released = false;
  // cycle in which the cluster took the answer's last flit, 0 until then
  uint64_t delivered = 0;
};

struct RandomTraffic {
  unsigned requests = 0;
  unsigned max_outstanding = 6;
  unsigned gap_max = 12;
  uint64_t region = 0;
  uint64_t region_bytes = 0;
  unsigned forward_percent = 0;
};

class MeshWorld {
 public:
  explicit MeshWorld(Tb &tb);
  void drive();
  void sample();

  // from the links
  void receive(unsigned dir, const Packet &p);
  void cut_from_cluster(unsigned dir, const Packet &partial);
  void cut_toward_cluster(unsigned dir, const Packet &partial, bool cluster_fell);

  // requests of the harness
  uint32_t issue(unsigned src, unsigned dir, Flit head, Outstanding o, const Packet &rest = {},
                 const std::function<void(Flit &)> &mutate = nullptr);
  Flit request(unsigned src, unsigned dst, unsigned op, unsigned amo, unsigned bytes, uint64_t addr26, uint64_t data);
  Packet line_write(unsigned src, unsigned dst, uint32_t line, const uint64_t words[8], unsigned poison_mask);
  void start_traffic(unsigned src, const RandomTraffic &t);
  bool traffic_done() const;
  bool quiet() const;
  void drop_transit(uint32_t key);
  unsigned open_requests() const;
  void finish();

  unsigned route(unsigned dst) const;
  bool xy_turn(unsigned in, unsigned out) const;
  WorldCluster &cluster(unsigned id) { return clusters_[id]; }
  MeshLink &link(unsigned dir) { return *links_[dir]; }

  // write hook of the remote memory, for the ordering checks of a program
  std::function<void(unsigned cluster, uint64_t offset, unsigned bytes, uint64_t value, unsigned src)> on_write;
  // every request and line write of the cluster, in the cycle it arrives
  std::function<void(unsigned dir, const Packet &p)> on_request;

  // The answers whose request or line write hold selects are kept in held, in the order in
  // which they were formed, until release sends them. Return fields are echoed as they came,
  // so a held answer goes back with whatever the cluster put there.
  std::function<bool(const Flit &request)> hold;
  std::deque<HeldAnswer> held;
  void release(size_t index, uint64_t delay = 0, const std::function<void(Flit &)> &edit = nullptr);
  void packet_taken(unsigned dir, const Packet &p);

  // scratch areas of the scenarios in the upper quarter of local memory, clear of
  // the program images; they scale with the memory to fit both builds
  uint64_t traffic_base() const { return mem_size / 4 * 3; }
  uint64_t traffic_bytes() const { return mem_size / 128; }
  uint64_t inject_base() const { return traffic_base() + 4 * traffic_bytes(); }
  uint64_t line_base() const { return mem_size / 8 * 7 / 64; }

  unsigned own = 0;
  uint64_t mem_size = 0;
  unsigned latency_min = 2, latency_max = 30;
  uint64_t expected_err_mesh = 0;
  uint64_t packets_in = 0, packets_out = 0, forwarded = 0;
  uint64_t lrsc_pairs = 0, sc_failed = 0;
  bool paused = false;

  // Cluster resets as the units see them, from the port's i_rst_n: the first cycle in reset
  // and the first cycle out of it (0 while the reset lasts).
  struct ResetWindow {
    uint64_t start = 0;
    uint64_t end = 0;
  };
  std::vector<ResetWindow> resets;
  bool in_reset_window() const;
  // answers to requests that a cluster reset caught: error answers, and data answers, of which
  // those taken after the reset are not compared with a value
  uint64_t reset_errors = 0, reset_data = 0, reset_data_unchecked = 0;
  std::map<std::string, uint64_t> fault_count;

 private:
  struct Pending {
    uint64_t ready;
    uint64_t seq;
    unsigned cluster;
    unsigned dir;
    Packet packet;
    uint64_t arrived;
    bool operator<(const Pending &o) const { return ready != o.ready ? ready > o.ready : seq > o.seq; }
  };
  struct Traffic {
    RandomTraffic cfg;
    unsigned issued = 0;
    unsigned open = 0;
    unsigned generation = 0;
    uint64_t next_cycle = 0;
    std::map<uint64_t, uint8_t> shadow;
    std::set<uint64_t> uncertain;
    std::set<unsigned> lr_open;
  };
  void schedule(unsigned dir, const Packet &p, const char *what);
  void perform(const Pending &p);
  void answer_thread_request(unsigned dir, const Flit &req);
  void answer_response(unsigned dir, const Flit &rsp);
  void watch_reset();
  void cluster_reset();
  void answer_line_write(unsigned dir, const Packet &p);
  void step_traffic(unsigned src);
  void check_route(unsigned dir, const Flit &f, const char *what);
  Packet respond(unsigned cluster, const Flit &req, bool ack, bool poison, bool err, uint64_t data);
  void send_toward(unsigned dir, const Packet &p);
  void answer(unsigned dir, const Flit &request, uint64_t arrived, const Packet &p);
  void watch(const char *what, unsigned cluster, const Flit &f, uint64_t extra = 0);
  Tb &tb_;
  std::vector<std::unique_ptr<MeshLink>> links_;
  WorldCluster clusters_[kMeshClusters];
  std::vector<Pending> heap_;
  std::multimap<uint64_t, size_t> releases_;
  uint64_t seq_ = 0;
  std::map<std::pair<uint64_t, uint64_t>, uint64_t> word_ready_;
  std::multiset<std::vector<Flit>> in_transit_;
  // heads sent through the cluster, in sending order per source, VC and output link
  std::map<uint32_t, std::deque<Flit>> transit_order_;
  uint32_t order_key(const Flit &head) const;
  std::map<unsigned, Traffic> traffic_;
  bool port_rst_n_ = false;

  // one word of one cluster whose packets are traced, from +mesh_watch=<cluster << 32 | offset>
  bool watching_ = false;
  uint64_t watch_word_ = 0;
};

// shared steps of the mesh scenarios
MeshWorld &mesh_world(Tb &tb);
bool links_up(Tb &tb, MeshWorld &w);
bool check_err_mesh(Tb &tb, MeshWorld &w, const char *when);
bool boot(Tb &tb, MeshWorld &w);
void start_traffic(MeshWorld &w, unsigned requests, unsigned forward_percent);
bool wait_quiet(Tb &tb, MeshWorld &w, const char *what);
// a cluster reset in the cluster's own remote move to the east neighbor, whose VC 0 credits are
// held after stall_flits flits when that is not 0; the line writes that end in an error tail are
// added to error_tails
void own_move_reset(Tb &tb, MeshWorld &w, unsigned reset_cycles, unsigned stall_flits, unsigned &error_tails);

}  // namespace alp

#endif
