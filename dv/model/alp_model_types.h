#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace alp {

// encodings of alp_pkg
enum class Op : uint8_t {
  kLoad = 0,
  kStore = 1,
  kLr = 2,
  kSc = 3,
  kAmo = 4,
  kCboClean = 5,
  kCboFlush = 6,
  kCboInval = 7
};

enum class Amo : uint8_t {
  kSwap = 0,
  kAdd = 1,
  kXor = 2,
  kAnd = 3,
  kOr = 4,
  kMin = 5,
  kMax = 6,
  kMinu = 7,
  kMaxu = 8
};

enum class Space : uint8_t {
  kMem = 0,
  kScratch = 1,
  kSliceReg = 2,
  kCtrl = 3,
  kRemote = 4
};

// log2 of the access size in bytes
enum Size : uint8_t { kSizeB = 0, kSizeH = 1, kSizeW = 2, kSizeD = 3 };

constexpr unsigned kMaxQuads = 8;
constexpr unsigned kMaxSlices = 8;
constexpr unsigned kMaxBanks = 8;
constexpr unsigned kMaxThreads = 32;
constexpr unsigned kThreadsPerQuad = 4;
constexpr unsigned kSliceWays = 8;
constexpr unsigned kSliceSets = 64;
constexpr unsigned kLineBytes = 64;
constexpr unsigned kRowBytes = 32;
constexpr unsigned kOffsetBits = 21;
constexpr uint32_t kOffsetMask = (1u << kOffsetBits) - 1;
constexpr unsigned kWayBytes = 4096;
constexpr unsigned kWayWords = kWayBytes / 8;
constexpr unsigned kLocalResv = 32;
constexpr unsigned kMeshResv = 4;

// address map
constexpr uint32_t kLocalBase = 0x8000'0000u;
constexpr uint32_t kLocalMask = 0xFC00'0000u;
constexpr uint32_t kRemoteBase = 0xC000'0000u;
constexpr uint32_t kRemoteMask = 0xC000'0000u;
constexpr uint32_t kScratchBase = 0x4000'0000u;
constexpr uint32_t kScratchMask = 0xFFFC'0000u;
constexpr uint32_t kOwnScratchBase = 0x4004'0000u;
constexpr uint32_t kOwnScratchMask = 0xFFFF'8000u;
constexpr uint32_t kSliceRegBase = 0x4008'0000u;
constexpr uint32_t kSliceRegMask = 0xFFFF'8000u;
constexpr uint32_t kCtrlBase = 0x4010'0000u;
constexpr uint32_t kCtrlMask = 0xFFFF'F000u;

// slice registers
constexpr uint32_t kRegPartition = 0x000;
constexpr uint32_t kRegFlush = 0x008;
constexpr uint32_t kRegStatus = 0x010;

constexpr unsigned kClusters = 16;

// a local thread has cluster 0; a mesh requester names its own cluster
struct Source {
  bool mesh = false;
  uint8_t cluster = 0;
  uint8_t id = 0;

  unsigned key() const { return (unsigned{cluster} << 6) | (mesh ? 32u : 0u) | id; }
  unsigned mesh_index() const { return (unsigned{cluster} % kClusters) * 32u + (id & 31u); }
  bool operator==(const Source &other) const {
    return mesh == other.mesh && cluster == other.cluster && id == other.id;
  }
};

// creq_t
struct Request {
  Op op = Op::kLoad;
  Amo amo = Amo::kSwap;
  uint8_t size = kSizeD;
  Space space = Space::kMem;
  uint32_t addr = 0;
  uint64_t wdata = 0;
  bool wpoison = false;
  Source src;
  uint8_t slot = 0;
  uint8_t gen = 0;
  uint8_t epoch = 0;
  // cycle of acceptance, used only for the expiry of mesh reservations
  uint64_t cycle = 0;
};

// crsp_t
struct Response {
  Source dst;
  bool ack = false;
  uint8_t slot = 0;
  uint8_t gen = 0;
  uint8_t epoch = 0;
  uint64_t data = 0;
  bool poison = false;
  bool err = false;
  bool missed = false;
};

// one allowed answer; a poisoned answer leaves data unchecked
struct Outcome {
  uint64_t data = 0;
  bool poison = false;
  bool err = false;
  bool check_data = true;
  bool check_err = true;
  bool check_poison = true;
};

// what the model allows for one request
struct Expect {
  bool checked = true;
  bool ack = false;
  // a load, LR or AMO that found its line absent from the slice; the answer carries the missed
  // bit. A request that waits behind such a miss carries it too, which the model does not tell
  bool missed = false;
  std::vector<Outcome> outcomes;

  bool matches(const Response &rsp, const Request &req, std::string *why) const;
  std::string describe() const;
};

struct Value {
  uint64_t data = 0;
  bool poison = false;

  bool operator==(const Value &other) const {
    return poison == other.poison && (poison || data == other.data);
  }
};

std::string to_string(const Request &req);
std::string to_string(const Response &rsp);
const char *op_name(Op op);
const char *amo_name(Amo amo);

}  // namespace alp
