#include <cstdint>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <map>
#include <sstream>
#include <string>

#include "../../sw/alp_regs.h"
#include "../tests/cases/perf_miss.h"
#include "alp_refmodel.h"

namespace {

std::map<std::string, uint64_t> read_symbols(const char *path) {
  std::map<std::string, uint64_t> table;
  std::ifstream in(path);
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream fields(line);
    std::string address, kind, name;
    if (fields >> address >> kind >> name) table[name] = std::stoull(address, nullptr, 16);
  }
  return table;
}

alp::Request request(const perf_miss_step &s) {
  alp::Request req;
  req.size = alp::kSizeD;
  req.src.id = s.thread;
  switch (s.op) {
    case PERF_LW: req.size = alp::kSizeW; break;
    case PERF_LR_D: req.op = alp::Op::kLr; break;
    case PERF_LR_W: req.op = alp::Op::kLr; req.size = alp::kSizeW; break;
    case PERF_AMO_D: req.op = alp::Op::kAmo; req.amo = alp::Amo::kAdd; req.wdata = 1; break;
    case PERF_AMO_W: req.op = alp::Op::kAmo; req.amo = alp::Amo::kAdd; req.wdata = 1; req.size = alp::kSizeW; break;
    case PERF_SD: req.op = alp::Op::kStore; req.wdata = 1; break;
    case PERF_FLUSH: req.op = alp::Op::kCboFlush; break;
    default: break;
  }
  return req;
}

}  // namespace

int main(int argc, char **argv) {
  const char *sym = nullptr;
  const char *out = nullptr;
  std::string config = "full";
  for (int i = 1; i + 1 < argc; i += 2) {
    if (!std::strcmp(argv[i], "--sym")) sym = argv[i + 1];
    if (!std::strcmp(argv[i], "--out")) out = argv[i + 1];
    if (!std::strcmp(argv[i], "--config")) config = argv[i + 1];
  }
  if (!sym || !out || (config != "full" && config != "reduced")) {
    std::fprintf(stderr, "usage: %s --sym FILE --out FILE [--config full|reduced]\n", argv[0]);
    return 2;
  }
  std::map<std::string, uint64_t> symbols = read_symbols(sym);
  if (!symbols.count("perf_lines") || !symbols.count("perf_miss_counts")) {
    std::fprintf(stderr, "%s: perf_lines or perf_miss_counts missing\n", sym);
    return 2;
  }

  const alp::Config cfg = config == "full" ? alp::Config::full() : alp::Config::reduced();
  alp::MemModel model(cfg);
  uint64_t counts[ALP_MAX_THREADS][PERF_MISS_EVENTS] = {};
  const uint64_t tag_bits = static_cast<uint64_t>(ALP_PTAG_MASK) << ALP_PTAG_SHIFT;
  for (const perf_miss_step &s : perf_miss_steps) {
    uint64_t *count = counts[s.thread];
    if (s.op == PERF_CTRL) {
      count[PERF_MISS_LOADS]++;
      continue;
    }
    const uint64_t base = symbols["perf_lines"] + (s.line * ALP_LINE_BYTES) + 8 * s.word;
    const uint64_t addr = (base & ~tag_bits) | (static_cast<uint64_t>(s.tag) << ALP_PTAG_SHIFT);
    const alp::Request req = request(s);
    const alp::MemModel::Access access = model.thread_access(s.thread, addr, req);
    if (!access.applied) {
      std::fprintf(stderr, "step of thread %u at %#llx is not a slice access\n", s.thread,
                   static_cast<unsigned long long>(addr));
      return 1;
    }
    count[PERF_MISS_COUNT] += access.expect.missed;
    if (s.op == PERF_LD || s.op == PERF_LW || s.op == PERF_LD_X0) count[PERF_MISS_LOADS]++;
    if (req.op == alp::Op::kLr || req.op == alp::Op::kAmo) count[PERF_MISS_ATOMICS]++;
    if (req.op == alp::Op::kStore) count[PERF_MISS_STORES]++;
    model.answered(access.place.slice, access.request);
  }

  std::ofstream file(out);
  const uint32_t counts_offset = static_cast<uint32_t>(symbols["perf_miss_counts"] & ALP_OFFSET_MASK);
  for (unsigned t = 0; t < cfg.num_quads * alp::kThreadsPerQuad; t++) {
    for (unsigned e = 0; e < PERF_MISS_EVENTS; e++) {
      const uint32_t offset = counts_offset + 8 * (t * PERF_MISS_EVENTS + e);
      char text[40];
      std::snprintf(text, sizeof text, "%08x %08x\n%08x %08x\n", offset, static_cast<unsigned>(counts[t][e]),
                    offset + 4, static_cast<unsigned>(counts[t][e] >> 32));
      file << text;
    }
    if (counts[t][PERF_MISS_COUNT] || counts[t][PERF_MISS_LOADS]) {
      std::printf("thread %u: %llu misses of %llu loads and %llu atomics\n", t,
                  static_cast<unsigned long long>(counts[t][PERF_MISS_COUNT]),
                  static_cast<unsigned long long>(counts[t][PERF_MISS_LOADS]),
                  static_cast<unsigned long long>(counts[t][PERF_MISS_ATOMICS]));
    }
  }
  return 0;
}
