FPU_BUILD := $(BUILD)/fpu$(COV_TAG)
FPU_SEED ?= 1
FPU_SCALE ?= 10
FPU_SRCS := rtl/pkg/alp_cfg_full_pkg.sv rtl/pkg/alp_pkg.sv rtl/common/alp_fifo.sv \
  rtl/common/alp_rr_arb.sv $(shell cat rtl/fpu/alp_fpu.f) dv/units/fpu/alp_fpu_tb.sv

.PHONY: test-fpu

$(FPU_BUILD)/obj/Valp_fpu_tb: $(FPU_SRCS)
	@mkdir -p $(FPU_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique --build-jobs 2 -CFLAGS -O1 $(if $(COV_DATA),$(COV_FLAGS)) \
	  --Mdir $(FPU_BUILD)/obj --top-module alp_fpu_tb $(FPU_SRCS) > $(FPU_BUILD)/build.log

test-fpu: $(FPU_BUILD)/obj/Valp_fpu_tb
	python3 dv/units/fpu/gen_vectors.py --seed $(FPU_SEED) --scale $(FPU_SCALE) \
	  --out $(FPU_BUILD)/vectors.txt
	@$(cov_start) rc=0; $(FPU_BUILD)/obj/Valp_fpu_tb +vectors=$(FPU_BUILD)/vectors.txt +seed=$(FPU_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(FPU_SEED) $(call cov_file,fpu) | tee $(FPU_BUILD)/test.log \
	  || rc=$$?; $(call cov_rc,fpu) exit $$rc

TEST_TARGETS += test-fpu
COV_SUITES += test-fpu
cov_runs_test-fpu = fpu
