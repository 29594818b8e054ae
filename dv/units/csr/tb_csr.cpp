#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "Valp_thread_csr.h"
#include "verilated.h"

namespace {

enum : unsigned {
  kFflags = 0x001,
  kFrm = 0x002,
  kFcsr = 0x003,
  kCycle = 0xC00,
  kTime = 0xC01,
  kInstret = 0xC02,
  kMstatus = 0x300,
  kMisa = 0x301,
  kMieReg = 0x304,
  kMtvec = 0x305,
  kMcounteren = 0x306,
  kMenvcfg = 0x30A,
  kMscratch = 0x340,
  kMepc = 0x341,
  kMcause = 0x342,
  kMtval = 0x343,
  kMip = 0x344,
  kPmpcfg0 = 0x3A0,
  kPmpcfg1 = 0x3A1,
  kPmpcfg2 = 0x3A2,
  kPmpaddr0 = 0x3B0,
  kMcycle = 0xB00,
  kMinstret = 0xB02,
  kMvendorid = 0xF11,
  kMhartid = 0xF14,
  kMbar = 0x7C0,
  kMsterr = 0x7C1,
};

enum : unsigned { kRw = 1, kRs = 2, kRc = 3 };

constexpr uint64_t kHartId = 37;
constexpr uint64_t kUxl64 = 2ULL << 32;
constexpr uint64_t kMie = 1ULL << 3;
constexpr uint64_t kMpie = 1ULL << 7;
constexpr uint64_t kMppM = 3ULL << 11;
constexpr uint64_t kFsInitial = 1ULL << 13;
constexpr uint64_t kFsDirty = 3ULL << 13;
constexpr uint64_t kMprv = 1ULL << 17;
constexpr uint64_t kTw = 1ULL << 21;
constexpr uint64_t kSd = 1ULL << 63;

struct Access {
  uint64_t data;
  bool poison;
  bool illegal;
};

class Bench {
 public:
  Bench() : context_(std::make_unique<VerilatedContext>()) {
    context_->randReset(2);
    context_->randSeed(11);
    dut_ = std::make_unique<Valp_thread_csr>(context_.get());
    idle();
    dut_->i_hartid = kHartId;
    dut_->i_rst_n = 0;
    for (int i = 0; i < 3; i++) clock();
    dut_->i_rst_n = 1;
  }

  ~Bench() {
    dut_->final();
#if VM_COVERAGE
    context_->coveragep()->write("coverage.dat");
#endif
  }

  Valp_thread_csr* dut() { return dut_.get(); }

  void idle() {
    dut_->i_start = 0;
    dut_->i_stop_clear = 0;
    dut_->i_mbar_preset_valid = 0;
    dut_->i_mbar_preset = 0;
    dut_->i_csr_valid = 0;
    dut_->i_csr_op = 0;
    dut_->i_csr_addr = 0;
    dut_->i_csr_wdata = 0;
    dut_->i_csr_wpoison = 0;
    dut_->i_csr_write = 0;
    dut_->i_csr_commit = 0;
    dut_->i_trap = 0;
    dut_->i_trap_cause = 0;
    dut_->i_trap_epc = 0;
    dut_->i_trap_tval = 0;
    dut_->i_mret = 0;
    dut_->i_retire = 0;
    dut_->i_fflags_valid = 0;
    dut_->i_fflags = 0;
    dut_->i_fs_dirty = 0;
    dut_->i_store_err = 0;
    dut_->i_hpm_events = 0;
  }

  void clock() {
    dut_->i_clk = 0;
    dut_->eval();
    dut_->i_clk = 1;
    dut_->eval();
    idle();
    dut_->eval();
  }

  // one CSR instruction in MEM; committed unless illegal or told otherwise
  Access csr(unsigned op, unsigned addr, uint64_t wdata, bool write = true, bool poison = false,
             bool commit = true) {
    dut_->i_csr_valid = 1;
    dut_->i_csr_op = op;
    dut_->i_csr_addr = addr;
    dut_->i_csr_wdata = wdata;
    dut_->i_csr_wpoison = poison;
    dut_->i_csr_write = write;
    dut_->eval();
    Access result{dut_->o_csr_rdata, dut_->o_csr_rpoison != 0, dut_->o_csr_illegal != 0};
    dut_->i_csr_commit = commit && !result.illegal;
    clock();
    return result;
  }

  uint64_t read(unsigned addr) { return csr(kRs, addr, 0, false).data; }
  bool illegal_read(unsigned addr) { return csr(kRs, addr, 0, false).illegal; }
  bool illegal_write(unsigned addr, uint64_t value) { return csr(kRw, addr, value, true, false, false).illegal; }
  void write(unsigned addr, uint64_t value) { csr(kRw, addr, value); }

  void trap(uint64_t cause, uint64_t epc, uint64_t tval) {
    dut_->i_trap = 1;
    dut_->i_trap_cause = cause;
    dut_->i_trap_epc = epc;
    dut_->i_trap_tval = tval;
    dut_->eval();
    trap_pc_ = dut_->o_trap_pc;
    clock();
  }

  void mret() {
    dut_->i_mret = 1;
    dut_->eval();
    mepc_out_ = dut_->o_mepc;
    clock();
  }

  uint64_t trap_pc() const { return trap_pc_; }
  uint64_t mepc_out() const { return mepc_out_; }

  void check(bool ok, const std::string& what) {
    checks_++;
    if (!ok) {
      errors_++;
      std::printf("FAIL %s\n", what.c_str());
    }
  }

  void check_eq(uint64_t got, uint64_t expected, const std::string& what) {
    checks_++;
    if (got != expected) {
      errors_++;
      std::printf("FAIL %s: got %016llx expected %016llx\n", what.c_str(), static_cast<unsigned long long>(got),
                  static_cast<unsigned long long>(expected));
    }
  }

  int finish() {
    std::printf("csr: %ld checks, %ld errors\n", checks_, errors_);
    const bool pass = errors_ == 0 && checks_ > 0;
    std::printf("%s: csr\n", pass ? "PASS" : "FAIL");
    return pass ? 0 : 1;
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Valp_thread_csr> dut_;
  uint64_t trap_pc_ = 0;
  uint64_t mepc_out_ = 0;
  long checks_ = 0;
  long errors_ = 0;
};

void test_reset_values(Bench& b) {
  auto* d = b.dut();
  b.check(d->o_priv_m, "reset: machine mode");
  b.check_eq(b.read(kMstatus), kUxl64, "reset: mstatus");
  b.check_eq(b.read(kMisa), 0x8000000000101129ULL, "misa");
  b.check_eq(b.read(kMhartid), kHartId, "mhartid");
  b.check_eq(b.read(kMvendorid), 0, "mvendorid");
  b.check_eq(b.read(kMtvec), 0, "reset: mtvec");
  b.check_eq(b.read(kMieReg), 0, "reset: mie");
  b.check_eq(b.read(kPmpcfg0), 0, "reset: pmpcfg0");
  b.check(b.illegal_read(kFflags), "reset: FS off makes fflags illegal");
  b.check(b.illegal_read(0x7FF), "unknown CSR");
  b.check(!b.illegal_read(0x320), "mcountinhibit exists");
  b.check(b.illegal_read(kPmpcfg1), "pmpcfg1 does not exist in RV64");
  b.check(!b.illegal_read(kMhartid), "read-only CSR read");
  b.check(b.illegal_write(kMhartid, 1), "write to mhartid");
  b.check(b.illegal_write(kCycle, 1), "write to cycle");
  b.check(!b.illegal_write(kMisa, 0), "misa writes are ignored, not illegal");
  b.write(kMisa, 0);
  b.check_eq(b.read(kMisa), 0x8000000000101129ULL, "misa after write");
}

void test_mstatus(Bench& b) {
  b.write(kMstatus, ~0ULL);
  const uint64_t all = kSd | kUxl64 | kTw | kMprv | kFsDirty | kMppM | kMpie | kMie;
  b.check_eq(b.read(kMstatus), all, "mstatus legal fields");
  b.check(b.dut()->o_tw && b.dut()->o_fs == 3, "o_tw and o_fs");
  // MPP written with S keeps M
  b.write(kMstatus, 1ULL << 11);
  b.check_eq(b.read(kMstatus), kUxl64 | kMppM, "MPP=S is ignored");
  b.write(kMstatus, 0);
  b.check_eq(b.read(kMstatus), kUxl64, "mstatus cleared");
  // set and clear
  b.csr(kRs, kMstatus, kMie | kFsInitial);
  b.check_eq(b.read(kMstatus), kUxl64 | kMie | kFsInitial, "csrrs mstatus");
  b.csr(kRc, kMstatus, kMie);
  b.check_eq(b.read(kMstatus), kUxl64 | kFsInitial, "csrrc mstatus");
  // no commit, no write
  b.csr(kRw, kMstatus, kMie, true, false, false);
  b.check_eq(b.read(kMstatus), kUxl64 | kFsInitial, "uncommitted write");
  b.write(kMstatus, 0);
}

void test_trap_and_mret(Bench& b) {
  auto* d = b.dut();
  b.write(kMtvec, 0x80001000ULL);
  b.write(kMstatus, kMie);
  b.trap(2, 0x80000124ULL, 0xDEADBEEF);
  b.check_eq(b.trap_pc(), 0x80001000ULL, "direct trap pc");
  b.check_eq(b.read(kMepc), 0x80000124ULL, "mepc");
  b.check_eq(b.read(kMcause), 2, "mcause");
  b.check_eq(b.read(kMtval), 0xDEADBEEF, "mtval");
  b.write(kMcause, 0x8000000000000007ULL);
  b.check_eq(b.read(kMcause), 0x8000000000000007ULL, "mcause write");
  b.write(kMtval, 0x0123456789ABCDEFULL);
  b.check_eq(b.read(kMtval), 0x0123456789ABCDEFULL, "mtval write");
  b.check_eq(b.read(kMstatus), kUxl64 | kMpie | kMppM, "trap from M with MIE");
  b.check(d->o_priv_m, "trap enters M");

  // mret to U
  b.write(kMstatus, kMpie | kMprv);
  b.write(kMepc, 0x80000200ULL | 3);
  b.check_eq(b.read(kMepc), 0x80000200ULL, "mepc low bits read zero");
  b.check(!d->o_ld_priv_m, "MPRV with MPP=U: loads as U");
  b.mret();
  b.check_eq(b.mepc_out(), 0x80000200ULL, "o_mepc");
  b.check(!d->o_priv_m, "mret to U");
  b.check(!d->o_ld_priv_m, "loads in U");

  // user-mode access rules
  b.check(b.illegal_read(kMstatus), "U reads mstatus");
  b.check(b.illegal_read(kMbar), "U reads mbar");
  b.check(b.illegal_read(kCycle), "U reads cycle without mcounteren");
  b.check(b.illegal_read(kFflags), "U reads fflags with FS off");

  // trap from U: MPP=U, MIE was 1 (set by mret from MPIE)
  b.trap(8, 0x80000204ULL, 0);
  b.check(d->o_priv_m, "trap from U enters M");
  const uint64_t status = b.read(kMstatus);
  b.check_eq(status, kUxl64 | kMpie, "trap from U: MPP=U, MPIE=MIE=1, MIE=0, MPRV cleared by mret");

  // mret with MPP=M keeps MPRV
  b.write(kMstatus, kMppM | kMprv);
  b.check(d->o_ld_priv_m, "MPRV with MPP=M: loads as M");
  b.mret();
  b.check(d->o_priv_m, "mret to M");
  b.check_eq(b.read(kMstatus), kUxl64 | kMpie | kMprv, "mret to M: MPP=U, MPIE=1, MPRV kept");
  b.write(kMstatus, 0);

  // vectored mtvec affects interrupts only
  b.write(kMtvec, 0x80002001ULL);
  b.check_eq(b.read(kMtvec), 0x80002001ULL, "vectored mtvec");
  b.trap(5, 0x80000300ULL, 0x40000000ULL);
  b.check_eq(b.trap_pc(), 0x80002000ULL, "vectored: exception at base");
  b.trap((1ULL << 63) | 3, 0x80000304ULL, 0);
  b.check_eq(b.trap_pc(), 0x8000200CULL, "vectored: MSI at base + 12");
  b.check_eq(b.read(kMcause), (1ULL << 63) | 3, "interrupt mcause");
  // reserved mode leaves mtvec unchanged
  b.write(kMtvec, 0x80003002ULL);
  b.check_eq(b.read(kMtvec), 0x80002001ULL, "reserved mtvec mode ignored");
  b.write(kMtvec, 0x80001000ULL);
}

void test_counters(Bench& b) {
  auto* d = b.dut();
  b.write(kMcycle, 1000);
  const uint64_t c0 = b.read(kMcycle);
  const uint64_t c1 = b.read(kCycle);
  b.check_eq(c0, 1000, "mcycle write then read next cycle");
  b.check_eq(c1, 1001, "cycle counts every clock");
  b.check_eq(b.read(kTime), 1002, "time follows cycle");

  // the writer's own retirement, the first one after the write, is not counted
  b.write(kMinstret, 50);
  d->i_retire = 1;
  b.clock();
  b.check_eq(b.read(kMinstret), 50, "minstret write replaces the writer's increment");
  d->i_retire = 1;
  b.clock();
  d->i_retire = 2;
  b.clock();
  b.clock();
  b.clock();
  b.check_eq(b.read(kMinstret), 53, "minstret counts retirements");
  // older instructions retiring in the cycle of the read are counted
  d->i_retire = 2;
  b.check_eq(b.read(kInstret), 55, "instret read sees same-cycle retirements");
  b.check_eq(b.read(kInstret), 55, "instret after them");
  // a write replaces the increments of its cycle
  d->i_retire = 2;
  b.write(kMinstret, 7);
  b.check_eq(b.read(kInstret), 7, "minstret write wins");
  d->i_retire = 1;
  b.clock();
  d->i_retire = 1;
  b.clock();
  b.check_eq(b.read(kInstret), 8, "counting resumes after the writer");

  // mcounteren in U mode
  b.write(kMcounteren, 0x5);
  b.check_eq(b.read(kMcounteren), 0x5, "mcounteren");
  b.check_eq(d->o_mcounteren, 0x5, "o_mcounteren");
  b.write(kMstatus, 0);
  b.mret();
  b.check(!d->o_priv_m, "in U");
  b.check(!b.illegal_read(kCycle), "U cycle with CY");
  b.check(b.illegal_read(kTime), "U time without TM");
  b.check(!b.illegal_read(kInstret), "U instret with IR");
  b.check(b.illegal_read(kMcycle), "U mcycle");
  b.trap(2, 0x80000000ULL, 0);
  b.write(kMcounteren, 0);
}

// counts across the boundary of the low and high words, and writes beside it
void test_counter_words(Bench& b) {
  auto* d = b.dut();
  const uint64_t starts[] = {0x00000000FFFFFFFDULL, 0x00000000FFFFFFFFULL, 0x12345678FFFFFFFEULL,
                             0xFFFFFFFFFFFFFFFDULL, 0x7FFFFFFF00000000ULL};
  for (const uint64_t start : starts) {
    b.write(kMcycle, start);
    for (uint64_t i = 0; i < 5; i++) {
      b.check_eq(b.read(i % 2 ? kCycle : kMcycle), start + i, "mcycle counts across the low word");
    }
  }

  // a write in the cycle in which the low word wraps replaces the count
  b.write(kMcycle, 0x00000004FFFFFFFEULL);
  b.clock();
  b.write(kMcycle, 0x0000000900000010ULL);
  b.check_eq(b.read(kMcycle), 0x0000000900000010ULL, "mcycle write in the wrap cycle");
  b.write(kMcycle, 0x00000004FFFFFFFFULL);
  b.write(kMcycle, 0x00000002FFFFFFFFULL);
  b.check_eq(b.read(kMcycle), 0x00000002FFFFFFFFULL, "mcycle written at the wrap, all ones low");
  b.check_eq(b.read(kMcycle), 0x0000000300000000ULL, "mcycle carries after that write");

  // set and clear of one word take the value of their cycle
  b.write(kMcycle, 0x00000001FFFFFFF0ULL);
  b.csr(kRc, kMcycle, 0xFFFFFFFFULL);
  b.check_eq(b.read(kMcycle), 0x0000000100000000ULL, "csrrc clears the low word");
  b.csr(kRs, kMcycle, 0xFFFFFFFFULL);
  b.check_eq(b.read(kMcycle), 0x00000001FFFFFFFFULL, "csrrs fills the low word");
  b.check_eq(b.read(kMcycle), 0x0000000200000000ULL, "count after csrrs of the low word");
  b.write(kMcycle, 0x00000000FFFFFFFFULL);
  b.csr(kRs, kMcycle, 0xABCD000000000000ULL);
  b.check_eq(b.read(kMcycle), 0xABCD0000FFFFFFFFULL, "csrrs of the high word keeps the low count");
  b.check_eq(b.read(kMcycle), 0xABCD000100000000ULL, "carry after csrrs of the high word");
  const Access old = b.csr(kRc, kMcycle, 0xFFFFFFFF00000000ULL);
  b.check_eq(old.data, 0xABCD000100000001ULL, "csrrc reads the old value");
  b.check_eq(b.read(kMcycle), 0x0000000000000001ULL, "csrrc clears the high word");

  // minstret: the writer is not counted, then one or two a cycle across the low word
  struct Step {
    unsigned retire;
    uint64_t after;
  };
  b.write(kMinstret, 0x00000003FFFFFFFDULL);
  d->i_retire = 2;
  b.clock();
  const Step steps[] = {{1, 0x00000003FFFFFFFFULL}, {1, 0x0000000400000000ULL}, {0, 0x0000000400000000ULL},
                        {2, 0x0000000400000002ULL}};
  for (const Step& step : steps) {
    d->i_retire = step.retire;
    b.clock();
    b.check_eq(b.read(kMinstret), step.after, "minstret across the low word");
  }
  const uint64_t retire_starts[] = {0x00000005FFFFFFFEULL, 0x00000005FFFFFFFFULL, 0xFFFFFFFFFFFFFFFFULL};
  for (const uint64_t start : retire_starts) {
    for (unsigned retire = 1; retire <= 2; retire++) {
      b.write(kMinstret, start - 1);
      d->i_retire = 1;
      b.clock();
      d->i_retire = 1;
      b.clock();
      b.check_eq(b.read(kMinstret), start, "minstret before the carry");
      d->i_retire = retire;
      b.check_eq(b.read(kInstret), start + retire, "instret view carries with same-cycle retirements");
      b.check_eq(b.read(kInstret), start + retire, "minstret after the carry");
    }
  }

  // a write beside retirements that would carry replaces them
  b.write(kMinstret, 0x00000006FFFFFFFEULL);
  d->i_retire = 1;
  b.clock();
  d->i_retire = 2;
  b.write(kMinstret, 0x0000000AFFFFFFFFULL);
  d->i_retire = 1;
  b.clock();
  b.check_eq(b.read(kMinstret), 0x0000000AFFFFFFFFULL, "minstret write beside a carry, writer not counted");
  d->i_retire = 1;
  b.clock();
  b.check_eq(b.read(kMinstret), 0x0000000B00000000ULL, "minstret carries after the write");

  // set and clear of minstret start from the view of their cycle
  b.write(kMinstret, 0x00000001FFFFFFFEULL);
  d->i_retire = 1;
  b.clock();
  d->i_retire = 2;
  const Access before = b.csr(kRs, kMinstret, 0x1000000000000000ULL);
  b.check_eq(before.data, 0x0000000200000000ULL, "csrrs minstret reads the carried view");
  d->i_retire = 1;
  b.clock();
  b.check_eq(b.read(kMinstret), 0x1000000200000000ULL, "csrrs minstret sets the high word");

  // start clears the counters and their flags
  b.write(kMcycle, 0x00000000FFFFFFFFULL);
  b.write(kMinstret, 0x00000000FFFFFFFFULL);
  d->i_start = 1;
  b.clock();
  b.check_eq(b.read(kMcycle), 0, "start clears mcycle at the wrap");
  b.check_eq(b.read(kMcycle), 1, "no carry after start");
  d->i_retire = 2;
  b.check_eq(b.read(kMinstret), 2, "no minstret carry after start");
}

void test_fp(Bench& b) {
  auto* d = b.dut();
  b.write(kMstatus, kFsInitial);
  b.check(!b.illegal_read(kFflags), "fflags legal with FS on");
  d->i_fflags_valid = 1;
  d->i_fflags = 0x01;
  b.clock();
  d->i_fflags_valid = 1;
  d->i_fflags = 0x04;
  b.clock();
  b.check_eq(b.read(kFflags), 0x05, "fflags accumulate");
  d->i_fflags_valid = 1;
  d->i_fflags = 0x02;
  b.check_eq(b.read(kFflags), 0x07, "fflags read sees same-cycle flags");
  b.check_eq(b.read(kMstatus), kSd | kUxl64 | kFsDirty, "flags set FS dirty");
  b.write(kMstatus, kFsInitial);
  b.write(kFcsr, 0xFF);
  b.check_eq(b.read(kFrm), 7, "frm from fcsr");
  b.check_eq(b.read(kFflags), 0x1F, "fflags from fcsr");
  b.check_eq(b.read(kMstatus) & kFsDirty, kFsDirty, "fcsr write dirties FS");
  b.write(kFrm, 2);
  b.check_eq(d->o_frm, 2, "o_frm");
  b.csr(kRc, kFflags, 0x3);
  b.check_eq(b.read(kFcsr), 0x5C, "fcsr after csrrc fflags");
  // a write in the same cycle as flags from an older operation replaces them
  d->i_fflags_valid = 1;
  d->i_fflags = 0x10;
  b.write(kFflags, 0);
  b.check_eq(b.read(kFflags), 0, "fflags write wins over same-cycle flags");
  b.write(kMstatus, kFsInitial);
  d->i_fs_dirty = 1;
  b.check_eq(b.read(kMstatus), kSd | kUxl64 | kFsDirty, "mstatus read sees same-cycle i_fs_dirty");
  b.write(kMstatus, kFsInitial);
  d->i_fs_dirty = 1;
  b.clock();
  b.check_eq(b.read(kMstatus) & kFsDirty, kFsDirty, "i_fs_dirty");
  // with FS off no state may become dirty
  b.write(kMstatus, 0);
  d->i_fs_dirty = 1;
  b.clock();
  b.check_eq(b.read(kMstatus), kUxl64, "FS off stays off");
  b.write(kMstatus, kFsInitial);
  b.write(kFcsr, 0);
  b.write(kMstatus, 0);
}

void test_mscratch_poison(Bench& b) {
  Access a = b.csr(kRw, kMscratch, 0x1234, true, true);
  b.check(!a.poison, "old mscratch clean");
  a = b.csr(kRw, kMscratch, 0x5678, true, false);
  b.check(a.poison && a.data == 0x1234, "poison moves into mscratch and back out");
  a = b.csr(kRs, kMscratch, 0, false);
  b.check(!a.poison && a.data == 0x5678, "clean source clears the poison");
  a = b.csr(kRw, kMscratch, 0x9, true, true);
  b.check(!a.illegal, "poisoned csrrw is legal");
  a = b.csr(kRs, kMscratch, 0x30, true, false);
  b.check(a.poison, "csrrs keeps the poison");
  a = b.csr(kRs, kMscratch, 0, false);
  b.check(a.poison && a.data == 0x39, "poison stays after set");
  b.write(kMscratch, 0);
  b.check(!b.csr(kRs, kMscratch, 0, false).poison, "cleared");
  b.check(!b.csr(kRs, kMepc, 0, false).poison, "no poison outside mscratch");
}

void test_mbar_msterr(Bench& b) {
  auto* d = b.dut();
  d->i_mbar_view = 0xA5;
  b.check_eq(b.read(kMbar), 0xA5, "mbar reads the view");
  b.write(kMbar, 0x03);
  b.check_eq(d->o_mbar, 0x03, "mbar write");
  d->i_mbar_view = 0xF0;
  // set and clear act on the written value, not the view
  b.csr(kRs, kMbar, 0x10);
  b.check_eq(d->o_mbar, 0x13, "csrrs mbar");
  b.csr(kRc, kMbar, 0x01);
  b.check_eq(d->o_mbar, 0x12, "csrrc mbar");
  d->i_stop_clear = 1;
  b.clock();
  b.check_eq(d->o_mbar, 0, "stop clears mbar");
  d->i_mbar_preset_valid = 1;
  d->i_mbar_preset = 0x44;
  b.clock();
  b.check_eq(d->o_mbar, 0x44, "preset loads mbar");
  d->i_mbar_view = 0;

  b.check_eq(b.read(kMsterr), 0, "msterr clear");
  d->i_store_err = 1;
  b.clock();
  b.check_eq(b.read(kMsterr), 1, "store error sets msterr");
  b.check_eq(b.read(kMsterr), 1, "msterr is sticky");
  b.write(kMsterr, 0);
  b.check_eq(b.read(kMsterr), 0, "msterr cleared by a write of 0");
  d->i_store_err = 1;
  b.write(kMsterr, 0);
  b.check_eq(b.read(kMsterr), 1, "same-cycle store error survives the clear");
  b.write(kMsterr, 0);
}

void test_interrupts(Bench& b) {
  auto* d = b.dut();
  b.write(kMstatus, 0);
  b.write(kMieReg, 0);
  d->i_msip = 1;
  d->eval();
  b.check(!d->o_irq_take && !d->o_wfi_wake, "MSIE off");
  b.check_eq(b.read(kMip), 8, "mip.MSIP");
  b.write(kMip, 0);
  b.check_eq(b.read(kMip), 8, "mip.MSIP is read-only");
  b.write(kMieReg, ~0ULL);
  b.check_eq(b.read(kMieReg), 8, "only MSIE is implemented");
  d->eval();
  b.check(!d->o_irq_take && d->o_wfi_wake, "M with MIE off: no take, wfi wakes");
  b.write(kMstatus, kMie);
  d->eval();
  b.check(d->o_irq_take, "M with MIE on: take");
  b.check_eq(d->o_irq_cause, (1ULL << 63) | 3, "irq cause");
  b.write(kMstatus, 0);
  b.mret();
  d->eval();
  b.check(!d->o_priv_m && d->o_irq_take, "U takes regardless of MIE");
  d->i_msip = 0;
  d->eval();
  b.check(!d->o_irq_take && !d->o_wfi_wake, "nothing pending");
  b.trap(2, 0x80000000ULL, 0);
  b.write(kMieReg, 0);
}

void test_envcfg(Bench& b) {
  auto* d = b.dut();
  b.write(kMenvcfg, 0x30 | 0x40);
  b.check_eq(b.read(kMenvcfg), 0x70, "menvcfg CBIE and CBCFE");
  b.check(d->o_cbie == 3 && d->o_cbcfe, "o_cbie o_cbcfe");
  b.write(kMenvcfg, 0x20);
  b.check_eq(b.read(kMenvcfg), 0x30, "CBIE reserved value keeps the old one");
  b.write(kMenvcfg, ~0ULL & ~0x30ULL);
  b.check_eq(b.read(kMenvcfg), 0x40, "menvcfg other fields read zero");
  b.write(kMenvcfg, 0);
}

void test_pmp(Bench& b) {
  auto* d = b.dut();
  auto cfg_out = [&](int i) { return static_cast<unsigned>((d->o_pmp_cfg >> (8 * i)) & 0xFF); };
  auto addr_out = [&](int i) {
    uint64_t value = 0;
    for (unsigned bit = 0; bit < 30; bit++) {
      const unsigned pos = 30 * i + bit;
      value |= static_cast<uint64_t>((d->o_pmp_addr[pos / 32] >> (pos % 32)) & 1) << bit;
    }
    return value;
  };

  // NA4 is not selectable with a 32-byte grain, W without R drops the byte
  b.write(kPmpcfg0, 0x0000000000007F17ULL | (0x02ULL << 16));
  b.check_eq(b.read(kPmpcfg0), 0x0000000000001F1FULL, "NA4 reads NAPOT, W-only dropped, bits 6:5 zero");
  b.check_eq(cfg_out(0), 0x1F, "o_pmp_cfg entry 0");

  // address views by mode
  b.write(kPmpaddr0 + 0, 0x3FFFFFFFFFFFFFULL);
  b.check_eq(b.read(kPmpaddr0 + 0), 0x3FFFFFFFULL, "pmpaddr holds 30 bits");
  b.write(kPmpaddr0 + 0, 0x20000004ULL);
  b.check_eq(b.read(kPmpaddr0 + 0), 0x20000007ULL, "NAPOT: bits 1:0 read ones");
  b.check_eq(addr_out(0), 0x20000007ULL, "o_pmp_addr NAPOT view");
  b.write(kPmpcfg0, 0x001F);
  b.write(kPmpaddr0 + 1, 0x20000007ULL);
  b.check_eq(b.read(kPmpaddr0 + 1), 0x20000000ULL, "entry OFF: bits 2:0 read zero");
  b.write(kPmpcfg0, 0x0F0F);
  b.check_eq(b.read(kPmpaddr0 + 1), 0x20000000ULL, "TOR: bits 2:0 read zero");
  b.write(kPmpcfg0, 0x1F1F);
  b.check_eq(b.read(kPmpaddr0 + 1), 0x20000007ULL, "hidden bit 2 returns under NAPOT");

  b.check(!b.illegal_read(kPmpcfg2), "pmpcfg2 exists");
  b.write(kPmpcfg2, ~0ULL);
  b.check_eq(b.read(kPmpcfg2), 0, "pmpcfg2 reads zero");
  b.write(kPmpaddr0 + 9, ~0ULL);
  b.check_eq(b.read(kPmpaddr0 + 9), 0, "pmpaddr9 reads zero");
  b.check(b.illegal_read(0x3C0), "pmpaddr16 does not exist");

  // lock: entry 3 TOR locked also locks pmpaddr2
  b.write(kPmpaddr0 + 2, 0x100);
  b.write(kPmpaddr0 + 3, 0x200);
  b.write(kPmpcfg0, 0x8B000000ULL);
  b.check_eq(b.read(kPmpcfg0), 0x8B000000ULL, "entry 3 TOR locked");
  b.write(kPmpaddr0 + 2, 0x300);
  b.write(kPmpaddr0 + 3, 0x400);
  b.check_eq(b.read(kPmpaddr0 + 2), 0x100, "pmpaddr2 locked by TOR above");
  b.check_eq(b.read(kPmpaddr0 + 3), 0x200, "pmpaddr3 locked");
  b.write(kPmpcfg0, 0x0F0F0F0F0F0F0F0FULL);
  b.check_eq(b.read(kPmpcfg0), 0x0F0F0F0F8B0F0F0FULL, "locked byte unchanged, others written");
  b.csr(kRc, kPmpcfg0, 0x00000000FF000000ULL);
  b.check_eq(b.read(kPmpcfg0), 0x0F0F0F0F8B0F0F0FULL, "locked byte survives csrrc");
  b.write(kPmpaddr0 + 4, 0x500);
  b.check_eq(b.read(kPmpaddr0 + 4), 0x500, "entry 4 unlocked");

  // only start (or reset) unlocks
  d->i_start = 1;
  b.clock();
  b.check_eq(b.read(kPmpcfg0), 0, "start clears the lock");

  // a locked TOR entry locks its own address and the one below
  b.write(kPmpaddr0 + 1, 0x20000140);
  b.write(kPmpaddr0 + 2, 0x20000180);
  b.write(kPmpcfg0, 0x981B8B0099ULL);
  b.check_eq(b.read(kPmpcfg0), 0x981B8B0099ULL, "mixed locked configuration");
  b.check_eq(b.read(kPmpaddr0 + 2), 0x20000180, "locked TOR address view");
  b.write(kPmpaddr0 + 2, 0);
  b.write(kPmpaddr0 + 1, 0);
  b.check_eq(b.read(kPmpaddr0 + 2), 0x20000180, "locked TOR address kept");
  b.check_eq(b.read(kPmpaddr0 + 1), 0x20000140, "address below a locked TOR kept");
  d->i_start = 1;
  b.clock();
  b.write(kPmpaddr0 + 2, 0x300);
  b.check_eq(b.read(kPmpaddr0 + 2), 0x300, "pmpaddr2 writable after start");
}

void test_start(Bench& b) {
  auto* d = b.dut();
  b.write(kMbar, 0x81);
  b.write(kMscratch, 0x77);
  b.write(kMtvec, 0x80004000ULL);
  b.write(kMstatus, kFsInitial | kMppM);
  b.write(kMcounteren, 7);
  d->i_store_err = 1;
  b.clock();
  b.mret();
  b.check(d->o_priv_m, "mret with MPP=M stays in M");
  b.write(kMstatus, 0);
  b.mret();
  b.check(!d->o_priv_m, "in U before start");
  d->i_start = 1;
  b.clock();
  b.check_eq(b.read(kMcycle), 0, "start clears mcycle");
  b.check(d->o_priv_m, "start enters M");
  b.check_eq(d->o_mbar, 0x81, "start keeps mbar");
  b.check_eq(b.read(kMscratch), 0, "start clears mscratch");
  b.check_eq(b.read(kMtvec), 0, "start clears mtvec");
  b.check_eq(b.read(kMstatus), kUxl64, "start clears mstatus");
  b.check_eq(b.read(kMcounteren), 0, "start clears mcounteren");
  b.check_eq(b.read(kMsterr), 0, "start clears msterr");
}


// Reference of the CSR file for random sequences, written from the privileged
// specification and the legal values this design keeps.
struct Model {
  bool priv_m = true;
  bool mie = false;
  bool mpie = false;
  bool mpp_m = false;
  bool mprv = false;
  bool tw = false;
  unsigned fs = 0;
  bool msie = false;
  uint64_t mtvec = 0;
  uint64_t mepc = 0;
  uint64_t mcause = 0;
  uint64_t mtval = 0;
  uint64_t mscratch = 0;
  bool poison = false;
  unsigned mcounteren = 0;
  unsigned cbie = 0;
  bool cbcfe = false;
  unsigned fflags = 0;
  unsigned frm = 0;
  uint8_t cfg[8] = {};
  uint64_t addr[8] = {};
  uint8_t mbar = 0;
  bool msterr = false;
  uint64_t mcycle = 0;
  uint64_t minstret = 0;
  bool minstret_written = false;
  // counter registers with no events driven: mcountinhibit, mhpmevent3-6, mhpmcounter3-6
  unsigned inhibit = 0;
  unsigned selector[4] = {};
  uint64_t hpm[4] = {};

  static unsigned mode(uint8_t c) { return (c >> 3) & 3; }

  uint64_t addr_view(int i) const { return (mode(cfg[i]) & 2) ? (addr[i] | 3) : (addr[i] & ~7ULL); }

  bool addr_locked(int i) const {
    return (cfg[i] & 0x80) || (i < 7 && (cfg[i + 1] & 0x80) && mode(cfg[i + 1]) == 1);
  }

  uint64_t pmpcfg0() const {
    uint64_t v = 0;
    for (int i = 0; i < 8; i++) v |= static_cast<uint64_t>(cfg[i]) << (8 * i);
    return v;
  }

  uint64_t mstatus(unsigned fs_seen) const {
    uint64_t v = kUxl64;
    v |= mie ? kMie : 0;
    v |= mpie ? kMpie : 0;
    v |= mpp_m ? kMppM : 0;
    v |= static_cast<uint64_t>(fs_seen) << 13;
    v |= mprv ? kMprv : 0;
    v |= tw ? kTw : 0;
    v |= fs_seen == 3 ? kSd : 0;
    return v;
  }

  static bool known(unsigned a) {
    switch (a) {
      case kFflags: case kFrm: case kFcsr: case kCycle: case kTime: case kInstret: case kMstatus:
      case kMisa: case kMieReg: case kMtvec: case kMcounteren: case kMenvcfg: case kMscratch:
      case kMepc: case kMcause: case kMtval: case kMip: case kPmpcfg0: case kPmpcfg2: case kMcycle:
      case kMinstret: case kMvendorid: case 0xF12: case 0xF13: case kMhartid: case kMbar: case kMsterr:
        return true;
      case 0x320:
        return true;
      default:
        if ((a >= 0x323 && a <= 0x33F) || (a >= 0xB03 && a <= 0xB1F) || (a >= 0xC03 && a <= 0xC1F)) return true;
        return a >= 0x3B0 && a <= 0x3BF;
    }
  }

  bool illegal(unsigned a, bool write) const {
    if (!known(a)) return true;
    if (!priv_m && ((a >> 8) & 3) != 0) return true;
    if (write && ((a >> 10) & 3) == 3) return true;
    if (a <= kFcsr && fs == 0) return true;
    if (a >= kCycle && a <= kInstret && !priv_m && !((mcounteren >> (a & 3)) & 1)) return true;
    if (a >= 0xC03 && a <= 0xC1F && !priv_m && (a > 0xC06 || !((mcounteren >> (a & 7)) & 1))) return true;
    return false;
  }
};

void test_random(Bench& b) {
  auto* d = b.dut();
  std::mt19937_64 rng(0x637372);
  Model m;
  d->i_start = 1;
  b.clock();
  d->i_stop_clear = 1;
  b.clock();
  m.mcycle = 1;

  const unsigned addresses[] = {kFflags,   kFrm,      kFcsr,     kCycle,     kTime,     kInstret,  kMstatus,
                                kMisa,     kMieReg,   kMtvec,    kMcounteren, kMenvcfg, kMscratch, kMepc,
                                kMcause,   kMtval,    kMip,      kPmpcfg0,  kPmpcfg2,  kPmpcfg1,  kMcycle,
                                kMinstret, kMvendorid, kMhartid, kMbar,     kMsterr,   0x7FF,     0x100,
                                0x320,     0xC03,     0x3C0,     0x7C2,     kPmpaddr0, kPmpaddr0 + 3, kPmpaddr0 + 7,
                                kPmpaddr0 + 12, kMstatus, kMscratch, kPmpcfg0, kPmpaddr0 + 1, kPmpaddr0 + 2,
                                0x323,     0x326,     0x327,     0x33F,     0xB03,     0xB06,     0xB07,
                                0xC06,     0xC1F,     0x321};
  const size_t address_count = sizeof(addresses) / sizeof(addresses[0]);
  const int steps = 200000;
  long mismatches = 0;
  long user_steps = 0;
  long illegal_seen = 0;
  long writes = 0;
  long traps = 0;
  long carries = 0;

  auto expect = [&](uint64_t got, uint64_t want, const char* what, int step) {
    if (got != want && mismatches < 10) {
      std::printf("random step %d: %s\n", step, what);
    }
    if (got != want) mismatches++;
    b.check_eq(got, want, std::string("random: ") + what);
  };

  for (int step = 0; step < steps; step++) {
    // level inputs and events of this cycle
    const bool msip = rng() % 3 == 0;
    const uint8_t view = static_cast<uint8_t>(rng());
    const unsigned retire = static_cast<unsigned>(rng() % 3);
    const bool flags_valid = rng() % 6 == 0;
    const unsigned flags = static_cast<unsigned>(rng() % 32);
    const bool fs_dirty = rng() % 8 == 0;
    const bool store_err = rng() % 40 == 0;
    d->i_msip = msip;
    d->i_mbar_view = view;
    d->i_retire = retire;
    d->i_fflags_valid = flags_valid;
    d->i_fflags = flags;
    d->i_fs_dirty = fs_dirty;
    d->i_store_err = store_err;

    // what this cycle's events do, before any write
    const unsigned fflags_seen = m.fflags | (flags_valid ? flags : 0);
    const unsigned fs_seen = ((flags_valid || fs_dirty) && m.fs != 0) ? 3 : m.fs;
    const bool inhibit_cy = m.inhibit & 1;
    const bool inhibit_ir = (m.inhibit >> 2) & 1;
    const uint64_t minstret_seen =
        inhibit_ir ? m.minstret : m.minstret + retire - ((retire != 0 && m.minstret_written) ? 1 : 0);

    Model next = m;
    next.fflags = fflags_seen;
    next.fs = fs_seen;
    next.mcycle = m.mcycle + (inhibit_cy ? 0 : 1);
    next.minstret = minstret_seen;
    next.minstret_written = m.minstret_written && retire == 0;

    const unsigned kind = static_cast<unsigned>(rng() % 16);
    if (kind < 12) {
      // one CSR instruction
      const unsigned a = addresses[rng() % address_count];
      const unsigned op = 1 + static_cast<unsigned>(rng() % 3);
      const bool write = rng() % 5 != 0;
      const bool wpoison = (a == kMscratch) && rng() % 4 == 0;
      const bool commit = rng() % 8 != 0;
      uint64_t wdata = rng();
      if (rng() % 4 == 0) wdata &= 0xFF;
      if (rng() % 8 == 0) wdata = ~0ULL;
      // counter values a few counts below the end of the low word or of the whole register
      if (rng() % 6 == 0) wdata = (wdata & 0xFFFFFFFF00000000ULL) | (0xFFFFFFFFULL - rng() % 4);
      if (rng() % 16 == 0) wdata = ~0ULL - rng() % 4;

      d->i_csr_valid = 1;
      d->i_csr_op = op;
      d->i_csr_addr = a;
      d->i_csr_wdata = wdata;
      d->i_csr_wpoison = wpoison;
      d->i_csr_write = write;
      d->eval();

      const bool illegal = m.illegal(a, write);
      illegal_seen += illegal;
      expect(d->o_csr_illegal, illegal, "illegal", step);
      uint64_t rv = 0;
      switch (a) {
        case kFflags: rv = fflags_seen; break;
        case kFrm: rv = m.frm; break;
        case kFcsr: rv = (m.frm << 5) | fflags_seen; break;
        case kCycle: case kTime: case kMcycle: rv = m.mcycle; break;
        case kInstret: case kMinstret: rv = minstret_seen; break;
        case kMstatus: rv = m.mstatus(fs_seen); break;
        case kMisa: rv = 0x8000000000101129ULL; break;
        case kMieReg: rv = m.msie ? 8 : 0; break;
        case kMtvec: rv = m.mtvec; break;
        case kMcounteren: rv = m.mcounteren; break;
        case kMenvcfg: rv = (m.cbie << 4) | (m.cbcfe ? 0x40 : 0); break;
        case kMscratch: rv = m.mscratch; break;
        case kMepc: rv = m.mepc; break;
        case kMcause: rv = m.mcause; break;
        case kMtval: rv = m.mtval; break;
        case kMip: rv = msip ? 8 : 0; break;
        case kPmpcfg0: rv = m.pmpcfg0(); break;
        case kMhartid: rv = kHartId; break;
        case kMbar: rv = view; break;
        case kMsterr: rv = m.msterr; break;
        case 0x320: rv = m.inhibit; break;
        default:
          if (a >= kPmpaddr0 && a < kPmpaddr0 + 8) rv = m.addr_view(static_cast<int>(a - kPmpaddr0));
          if (a >= 0x323 && a <= 0x326) rv = m.selector[a - 0x323];
          if (a >= 0xB03 && a <= 0xB06) rv = m.hpm[a - 0xB03];
          if (a >= 0xC03 && a <= 0xC06) rv = m.hpm[a - 0xC03];
          break;
      }
      if (!illegal) {
        expect(d->o_csr_rdata, rv, "read value", step);
        expect(d->o_csr_rpoison, a == kMscratch && m.poison, "read poison", step);
      }

      if (commit && !illegal) {
        d->i_csr_commit = 1;
        if (write) {
          writes++;
          const uint64_t old = (a == kMbar) ? m.mbar : rv;
          const uint64_t v = op == kRs ? (old | wdata) : (op == kRc ? (old & ~wdata) : wdata);
          switch (a) {
            case kFflags: next.fflags = v & 31; next.fs = 3; break;
            case kFrm: next.frm = v & 7; next.fs = 3; break;
            case kFcsr: next.fflags = v & 31; next.frm = (v >> 5) & 7; next.fs = 3; break;
            case kMcycle: next.mcycle = v; break;
            case kMinstret:
              next.minstret = v;
              next.minstret_written = true;
              break;
            case kMstatus: {
              next.mie = (v >> 3) & 1;
              next.mpie = (v >> 7) & 1;
              const unsigned mpp = (v >> 11) & 3;
              if (mpp == 3) next.mpp_m = true;
              if (mpp == 0) next.mpp_m = false;
              next.fs = (v >> 13) & 3;
              next.mprv = (v >> 17) & 1;
              next.tw = (v >> 21) & 1;
              break;
            }
            case kMieReg: next.msie = (v >> 3) & 1; break;
            case kMtvec: if (!(v & 2)) next.mtvec = v; break;
            case kMcounteren: next.mcounteren = v & 0x7F; break;
            case 0x320: next.inhibit = v & 0x7D; break;
            case kMenvcfg:
              if (((v >> 4) & 3) != 2) next.cbie = (v >> 4) & 3;
              next.cbcfe = (v >> 6) & 1;
              break;
            case kMscratch:
              next.mscratch = v;
              next.poison = op == kRw ? wpoison : (m.poison || wpoison);
              break;
            case kMepc: next.mepc = v & ~3ULL; break;
            case kMcause: next.mcause = v & 0x800000000000003FULL; break;
            case kMtval: next.mtval = v; break;
            case kPmpcfg0:
              for (int i = 0; i < 8; i++) {
                uint8_t c = static_cast<uint8_t>((v >> (8 * i)) & 0x9F);
                if (Model::mode(c) == 2) c |= 0x18;
                const bool write_only = (c & 2) && !(c & 1);
                if (!(m.cfg[i] & 0x80) && !write_only) next.cfg[i] = c;
              }
              break;
            case kMbar: next.mbar = static_cast<uint8_t>(v); break;
            case kMsterr: next.msterr = v & 1; break;
            default:
              if (a >= kPmpaddr0 && a < kPmpaddr0 + 8) {
                const int i = static_cast<int>(a - kPmpaddr0);
                if (!m.addr_locked(i)) next.addr[i] = v & 0x3FFFFFFFULL;
              }
              if (a >= 0x323 && a <= 0x326) next.selector[a - 0x323] = v & 31;
              if (a >= 0xB03 && a <= 0xB06) next.hpm[a - 0xB03] = v;
              break;
          }
        }
      }
    } else if (kind < 14) {
      // a trap
      uint64_t cause = rng() % 12;
      if (cause == 9 || cause == 10) cause = 2;
      if (rng() % 3 == 0) cause = (1ULL << 63) | 3;
      const uint64_t epc = rng() & ~3ULL;
      const uint64_t tval = rng();
      traps++;
      d->i_trap = 1;
      d->i_trap_cause = cause;
      d->i_trap_epc = epc;
      d->i_trap_tval = tval;
      d->eval();
      uint64_t target = m.mtvec & ~3ULL;
      if ((m.mtvec & 1) && (cause >> 63)) target += 4 * (cause & 0x3F);
      expect(d->o_trap_pc, target, "trap pc", step);
      next.mepc = epc;
      next.mcause = cause;
      next.mtval = tval;
      next.mpie = m.mie;
      next.mie = false;
      next.mpp_m = m.priv_m;
      next.priv_m = true;
    } else if (kind < 15 && m.priv_m) {
      // mret
      d->i_mret = 1;
      d->eval();
      expect(d->o_mepc, m.mepc, "mepc", step);
      next.priv_m = m.mpp_m;
      next.mie = m.mpie;
      next.mpie = true;
      next.mpp_m = false;
      if (!m.mpp_m) next.mprv = false;
    }

    if (store_err) next.msterr = true;
    user_steps += !m.priv_m;
    // counts that carry into the high word
    if (next.mcycle == m.mcycle + 1 && (next.mcycle >> 32) != (m.mcycle >> 32)) carries++;
    if (next.minstret - m.minstret <= 2 && (next.minstret >> 32) != (m.minstret >> 32)) carries++;
    b.clock();
    m = next;

    d->i_msip = msip;
    d->i_mbar_view = view;
    d->eval();
    expect(d->o_priv_m, m.priv_m, "o_priv_m", step);
    expect(d->o_ld_priv_m, m.mprv ? m.mpp_m : m.priv_m, "o_ld_priv_m", step);
    expect(d->o_tw, m.tw, "o_tw", step);
    expect(d->o_fs, m.fs, "o_fs", step);
    expect(d->o_frm, m.frm, "o_frm", step);
    expect(d->o_mcounteren, m.mcounteren, "o_mcounteren", step);
    expect(d->o_cbie, m.cbie, "o_cbie", step);
    expect(d->o_cbcfe, m.cbcfe, "o_cbcfe", step);
    expect(d->o_pmp_cfg, m.pmpcfg0(), "o_pmp_cfg", step);
    expect(d->o_mbar, m.mbar, "o_mbar", step);
    expect(d->o_irq_take, msip && m.msie && (m.mie || !m.priv_m), "o_irq_take", step);
    expect(d->o_wfi_wake, msip && m.msie, "o_wfi_wake", step);
    for (int i = 0; i < 8; i++) {
      uint64_t got = 0;
      for (unsigned bit = 0; bit < 30; bit++) {
        const unsigned pos = 30 * i + bit;
        got |= static_cast<uint64_t>((d->o_pmp_addr[pos / 32] >> (pos % 32)) & 1) << bit;
      }
      expect(got, m.addr_view(i), "o_pmp_addr", step);
    }
    if (mismatches > 50) break;
  }
  d->i_msip = 0;
  d->i_mbar_view = 0;
  std::printf("random: %d steps, %ld in U mode, %ld illegal accesses, %ld writes, %ld traps, %ld counter carries\n",
              steps, user_steps, illegal_seen, writes, traps, carries);
  b.check(carries > 0, "random: counters carried into the high word");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench b;
  test_reset_values(b);
  test_mstatus(b);
  test_trap_and_mret(b);
  test_counters(b);
  test_counter_words(b);
  test_fp(b);
  test_mscratch_poison(b);
  test_mbar_msterr(b);
  test_interrupts(b);
  test_envcfg(b);
  test_pmp(b);
  test_start(b);
  test_random(b);
  return b.finish();
}
