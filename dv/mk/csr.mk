CSR_BUILD := $(BUILD)/csr$(COV_TAG)
CSR_PKG := rtl/pkg/alp_cfg_full_pkg.sv rtl/pkg/alp_pkg.sv
# the runs take a second or two, so the C++ is built without optimization
CSR_VFLAGS := --cc --exe --build --build-jobs 2 --assert -O2 -Wno-fatal \
  -CFLAGS "-O0 -std=c++17" --x-assign unique --x-initial unique $(if $(COV_DATA),$(COV_FLAGS))
CSR_UNITS := mul pmp csr

CSR_RTL_mul := rtl/thread/alp_thread_mul.sv
CSR_RTL_pmp := rtl/thread/alp_pmp.sv
CSR_RTL_csr := rtl/thread/alp_thread_pkg.sv rtl/thread/alp_thread_hpm.sv rtl/thread/alp_thread_csr.sv
CSR_TOP_mul := alp_thread_mul
CSR_TOP_pmp := alp_pmp
CSR_TOP_csr := alp_thread_csr

.PHONY: test-csr $(addprefix test-csr-,$(CSR_UNITS))

$(addprefix $(CSR_BUILD)/,$(addsuffix /tb,$(CSR_UNITS))): $(CSR_BUILD)/%/tb: dv/units/csr/tb_%.cpp $(CSR_PKG) rtl/thread/alp_thread_mul.sv rtl/thread/alp_pmp.sv rtl/thread/alp_thread_pkg.sv \
  rtl/thread/alp_thread_hpm.sv rtl/thread/alp_thread_csr.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(CSR_VFLAGS) --top-module $(CSR_TOP_$*) --Mdir $(@D)/obj -o ../tb \
	  $(CSR_PKG) $(CSR_RTL_$*) $(abspath $<) > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

# the testbenches write coverage.dat into their working folder
$(addprefix test-csr-,$(CSR_UNITS)): test-csr-%: $(CSR_BUILD)/%/tb
	@$(cov_start) rm -f $(CSR_BUILD)/$*/coverage.dat; rc=0; \
	  ( cd $(CSR_BUILD)/$* && ./tb +verilator+seed+1 ) > $(CSR_BUILD)/$*/run.log 2>&1 || rc=$$?; \
	  cat $(CSR_BUILD)/$*/run.log; \
	  $(if $(COV_DATA),mv $(CSR_BUILD)/$*/coverage.dat $(COV_DATA)/csr_$*.dat || rc=1;) \
	  $(call cov_rc,csr_$*) exit $$rc

test-csr: $(addprefix test-csr-,$(CSR_UNITS))
	@echo "test-csr: $(words $(CSR_UNITS)) suites passed"

TEST_TARGETS += test-csr
COV_SUITES += test-csr
cov_runs_test-csr = $(addprefix csr_,$(CSR_UNITS))
