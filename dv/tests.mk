# ============================================================================
# tests.mk : unit, model and top-level test recipes
# ============================================================================
# Included by the top Makefile, which sets BUILD, RTL_F, RTL_SRC and VERILATOR.

BUILD     ?= build
RTL_F     ?= rtl/cmx.f
RTL_SRC   ?= $(shell cat $(RTL_F))
VERILATOR ?= verilator
PYTHON    ?= python3
CC        ?= cc
VERILATOR_COVERAGE ?= verilator_coverage

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
TB_JOBS       ?= 2
TB_TIMEOUT    ?= 1200
TB_INIT       ?= +verilator+rand+reset+2
VERILATOR_INC := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include

# Compiler cache for the generated C++, used when ccache is installed. The
# mutant copies rebuild the unchanged modules of the DIM 8 model, and the
# cache serves those objects. Paths under the tree are hashed relative to it,
# so copies placed below it share entries with the tree.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE       ?= ccache
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif

# The vector checkers import the vector package, so only vector builds read them
BIND_SRC := $(filter-out dv/bind/cmx_vec_%,$(wildcard dv/bind/*.sv))
TB_COMMON_SRC := dv/tb/tb_cmx_if.sv dv/tb/tb_common_pkg.sv
TB_COMMON_INC := dv/tb/cmx_spad_dpi.svh dv/tb/tb_ring_env.svh
TB_SRC := $(TB_COMMON_SRC) dv/tb/tb_cmx_pkg.sv dv/tb/tb_spad_rd.sv \
          dv/tb/tb_spad_wr.sv dv/tb/tb_checks.sv dv/tb/tb_coverage.sv dv/tb/tb_top.sv
TB_INC := $(TB_COMMON_INC) dv/tb/cmx_dpi.svh dv/tb/tb_env.svh \
          $(filter-out dv/tests/tests_vec_%,$(wildcard dv/tests/*.svh))
MODEL  := dv/model/cmx_spad.c dv/model/cmx_model.c dv/model/cmx_vec_model.c
MODEL_H := dv/model/cmx_spad.h dv/model/cmx_model.h dv/model/cmx_vec_model.h

# Line and user coverage only, because toggle coverage would slow the DIM 32
# runs several times over. The mutants share the instrumented DIM 8 build,
# which builds and runs within a few percent of a plain one.
COV_FLAGS := --coverage-line --coverage-user dv/coverage.vlt

TB_VFLAGS := --binary --timing --assert --timescale 1ns/1ps $(COV_FLAGS) \
             --x-assign unique --x-initial unique \
             -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
             -Idv/tb -Idv/tests \
             -CFLAGS "-O2 -I$(CURDIR)/dv/model" \
             --build-jobs $(TB_JOBS) -j $(TB_JOBS)

# The mutant copies rebuild the DIM 8 model and the unit testbenches. Those
# builds compile every generated file on its own, so that a one-line fault
# recompiles only the files it changes and the compiler cache serves the rest.
UNGROUPED_VFLAGS := --output-groups 0

# Tests are NAME or NAME.SEED, and run with +test=NAME +seed=SEED. The DIM 32
# list starts with its longest runs.
TESTS_DIM8 := regs doorbell coincident \
              fp8_rand.1 fp8_rand.2 fp8_rand.3 fp8_formats fp8_nan_rows float_round \
              int4_extremes fp32_wide fp8_maxacc \
              gemm_single gemm_multi gemm_edge gemm_k1_m33 gemm_maxacc gemm_b2b \
              gemm_stall.1 gemm_stall.2 gemm_rand.1 gemm_rand.2 gemm_rand.3 \
              gemm_formats param_wide conv_rand.1 conv_rand.2 inplace region_edges region_long_k \
              validation desc_budget read_errors param_edge nan_rows \
              reset_traffic.1 reset_traffic.2 prefetch_pause abort_stalled abort_enable \
              abort_sweep abort_queued_reads abort_window \
              conv_kernels conv_channels conv_strides conv_padding conv_shapes \
              conv_int4 conv_fp8 conv_validation conv_region_end conv_read_error \
              conv_sweep.1 conv_sweep.2 conv_sweep.3 \
              err_precedence err_read_faults err_abort_points err_doorbells \
              err_reset_points err_coincident err_counters err_abort_retire err_enable_retire \
              cover_formats cover_edges cover_nan cover_conv cover_read_errors cover_abort \
              cover_counters cover_doorbells cover_prefetch_hold \
              rd_extra_rsp chain_reads write_order overlap_inputs poison_counts \
              spec_axil_access spec_read_update spec_enable_abort_done spec_abort_counts \
              spec_malformed_prefetch spec_slot_rewrite spec_stray_response spec_stray_abort \
              spec_head_wrap \
              sweep_long.1 sweep_long.2 sweep_conv_wide.1 sweep_conv_wide.2 \
              sweep_read_faults.1 sweep_read_faults.2 sweep_abort_drain.1 sweep_abort_drain.2 \
              sweep_reset_random.1 sweep_reset_random.2 sweep_enable_toggle.1 sweep_enable_toggle.2 \
              sweep_axil_backpressure.1 sweep_axil_backpressure.2
TESTS_DIM32 := util util_stall abort_sweep \
               regs gemm_single gemm_edge gemm_k1_m33 gemm_rand.1 conv_rand.1 inplace \
               fp8_rand.1 fp8_formats float_round fp8_nan_rows fp32_wide \
               param_edge validation desc_budget reset_traffic prefetch_pause abort_stalled \
               conv_kernels conv_padding conv_fp8 conv_validation conv_read_error \
               conv_sweep.1 err_precedence err_read_faults err_abort_points err_counters
TESTS_UTIL  := util util_stall

# Extra plusargs per test
TB_ARGS_gemm_stall.2 := +latency=11
TB_ARGS_gemm_rand.3  := +latency=1

# Known failures still run and are reported, but do not fail the target.
# Each entry is DIR/TEST, for example dim8/gemm_stall.2, with its reason in
# the known-issues list.
KNOWN_FAIL ?=

UNIT_TESTS := tb_cmx_pe_drain tb_cmx_pe_array tb_cmx_post_lane tb_cmx_ram_fifo tb_cmx_csr_table

# Arithmetic units of the vector unit
FP_UNIT_TESTS := tb_cmx_fp_add tb_cmx_fp_mul tb_cmx_fp_exp2 tb_cmx_fp_recip tb_cmx_fp_rsqrt \
                 tb_cmx_fp_decode tb_cmx_fp_encode tb_cmx_fp_ceil tb_cmx_fp_to_fixed \
                 tb_cmx_fp_from_fixed

# Output path of the vector unit
OUT_UNIT_TESTS := tb_cmx_vec_writer tb_cmx_vec_out

# Statistics path of the vector unit
STATS_UNIT_TESTS := tb_cmx_vec_stats

# ----------------------------------------------------------------------------
# Result files
# ----------------------------------------------------------------------------
RES_DIM8  := $(addprefix $(BUILD)/dim8/results/,$(addsuffix .res,$(TESTS_DIM8)))
RES_DIM32 := $(addprefix $(BUILD)/dim32/results/,$(addsuffix .res,$(TESTS_DIM32)))
RES_UTIL  := $(addprefix $(BUILD)/dim32/results/,$(addsuffix .res,$(TESTS_UTIL)))
RES_UNIT  := $(addprefix $(BUILD)/tb/unit/,$(addsuffix .res,$(UNIT_TESTS) $(FP_UNIT_TESTS))) \
             $(addprefix $(BUILD)/tb/unit/,$(addsuffix .res,$(OUT_UNIT_TESTS))) \
             $(BUILD)/tb/model/selftest.res \
             $(addprefix $(BUILD)/tb/model/vec_,$(addsuffix .res,units exp2 commands wide))

RES_UNIT  += $(addprefix $(BUILD)/tb/unit/,$(addsuffix .res,$(STATS_UNIT_TESTS)))

# Counts PASS and FAIL lines, prints one summary and fails on unknown failures
define tb_summary
	@pass=0; fail=0; bad=0; \
	for res in $(1); do \
	  line=$$(cat $$res 2>/dev/null || echo "FAIL $$res: no result"); \
	  id=$$(echo $$res | sed -e 's#^$(BUILD)/##' -e 's#/results/#/#' -e 's#\.res$$##'); \
	  case "$$line" in \
	    PASS*) pass=$$((pass + 1)) ;; \
	    *) fail=$$((fail + 1)); \
	       if echo " $(KNOWN_FAIL) " | grep -q " $$id "; then \
	         echo "known failure: $$id"; \
	       else bad=$$((bad + 1)); fi ;; \
	  esac; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$bad -eq 0
endef

.PHONY: test test-dim8 test-dim32 test-unit test-util tb-force

# Results are remade on every run, the binaries only when a source changes
tb-force:

.PRECIOUS: $(BUILD)/tb/unit/%/Vtb $(BUILD)/dim%/Vtb_top

# Under make -j the jobs start in this order, and the DIM 32 build followed
# by its longest runs is the longest chain, so it goes first.
test: $(RES_DIM32) $(RES_UNIT) $(RES_DIM8)
	$(call tb_summary,$(filter %.res,$^))

test-dim8: $(RES_DIM8)
	$(call tb_summary,$(filter %.res,$^))

test-dim32: $(RES_DIM32)
	$(call tb_summary,$(filter %.res,$^))

test-unit: $(RES_UNIT)
	$(call tb_summary,$(filter %.res,$^))

test-util: $(RES_UTIL)
	$(call tb_summary,$(filter %.res,$^))

# ----------------------------------------------------------------------------
# Top-level builds, one per DIM
# ----------------------------------------------------------------------------
$(BUILD)/dim%/Vtb_top: $(RTL_SRC) $(BIND_SRC) $(TB_SRC) $(TB_INC) $(MODEL) $(MODEL_H) dv/coverage.vlt
	@mkdir -p $(@D)
	@echo "build tb_top Dim=$*"
	@$(VERILATOR) $(TB_VFLAGS) $(if $(filter 8,$*),$(UNGROUPED_VFLAGS)) -GDim=$* \
	  --top-module tb_top --Mdir $(@D)/obj \
	  -o $(CURDIR)/$@ $(RTL_SRC) $(BIND_SRC) $(TB_SRC) $(MODEL) > $(@D)/build.log 2>&1 || \
	  { grep -E '%Error' $(@D)/build.log | head -n 20; exit 1; }

# ----------------------------------------------------------------------------
# Top-level runs
# ----------------------------------------------------------------------------
# A run passes when the simulation prints PASS and neither the NumPy checker
# nor the exact FP8 checker finds a failure in its trace. A wall-clock limit
# only stops a stuck process and is reported as such; hangs are caught by the
# cycle watchdog in the testbench.
define tb_run
	@mkdir -p $(@D)
	@stem=$*; name=$${stem%%.*}; seed=$${stem#*.}; [ "$$seed" = "$$stem" ] && seed=1; \
	dir=$(@D); log=$$dir/$$stem.log; trace=$$dir/$$stem.trace; \
	rm -f $$trace $$dir/$$stem.dat; \
	rc=0; timeout $(TB_TIMEOUT) $(2) +test=$$name +seed=$$seed +verilator+seed+$$seed $(TB_INIT) \
	  +trace=$$trace +verilator+coverage+file+$$dir/$$stem.dat $(TB_ARGS_$*) > $$log 2>&1 || rc=$$?; \
	if [ $$rc -eq 124 ]; then \
	  result="FAIL $(1)/$$stem: stopped by the wall-clock limit, no result"; \
	elif grep -q "^PASS " $$log && [ $$rc -eq 0 ]; then \
	  check=$$($(PYTHON) dv/py/check_int.py $$trace 2>&1 | tail -n 1) || true; \
	  fp8=$$($(PYTHON) dv/py/check_fp8.py $$trace 2>&1 | tail -n 1) || true; \
	  if echo "$$check" | grep -Eq '^[0-9]+ passed, 0 failed' && \
	     echo "$$fp8" | grep -Eq '^[0-9]+ passed, 0 failed'; then \
	    run=$$(grep -m1 '^PASS ' $$log | sed 's/^PASS [^ ]* //'); \
	    result="PASS $(1)/$$stem ($$run, numpy $$check, fp8 $$fp8)"; \
	  else \
	    result="FAIL $(1)/$$stem: NumPy check: $$check, FP8 check: $$fp8"; \
	  fi; \
	else \
	  why=$$(grep -m1 -E '^ERROR|^FAIL|%Error' $$log || echo "exit code $$rc"); \
	  result="FAIL $(1)/$$stem: $$why"; \
	fi; \
	echo "$$result" > $@; echo "$$result"
endef

$(BUILD)/dim8/results/%.res: $(BUILD)/dim8/Vtb_top tb-force
	$(call tb_run,dim8,$(BUILD)/dim8/Vtb_top)

$(BUILD)/dim32/results/%.res: $(BUILD)/dim32/Vtb_top tb-force
	$(call tb_run,dim32,$(BUILD)/dim32/Vtb_top)

# ----------------------------------------------------------------------------
# Vector unit top level
# ----------------------------------------------------------------------------
# One model of tb_vec_top serves every vector test. A bind file whose target
# module is not in the design binds nothing, so the matrix bind files are
# read as well.
VEC_RTL_F    := rtl/cmx_vec.f
VEC_RTL_SRC  := $(shell cat $(VEC_RTL_F) 2>/dev/null)
VEC_BIND_SRC := $(BIND_SRC) $(wildcard dv/bind/cmx_vec_*.sv)
VEC_TB_SRC := $(TB_COMMON_SRC) dv/tb/tb_vec_pkg.sv dv/tb/tb_spad_rd.sv dv/tb/tb_spad_wr.sv \
              dv/tb/tb_checks.sv dv/tb/tb_vec_coverage.sv dv/tb/tb_vec_top.sv
VEC_TB_INC := $(TB_COMMON_INC) dv/tb/cmx_vec_dpi.svh dv/tb/tb_vec_env.svh \
              $(wildcard dv/tests/tests_vec_*.svh dv/tests/tests_ring_*.svh)

# The rate runs come first, as they are the longest
TESTS_VEC := vec_rate_norm vec_rate_norm_stall vec_rate_long vec_rate_long_stall \
             vec_rate_mid vec_rate_mid_stall vec_rate_short vec_rate_short_stall \
             vec_regs vec_ops vec_formats vec_rand.1 vec_rand.2 vec_rand.3 \
             vec_rand_stall.1 vec_rand_stall.2 vec_rand_stall.3 vec_len_one vec_len_max \
             vec_inplace vec_backpressure vec_irq vec_counters vec_e4m3_fast vec_specials \
             vec_nan_edges vec_masks vec_read_errors vec_causal_errors vec_error_then_read \
             vec_error_then_abort vec_abort_points vec_abort_traffic.1 vec_abort_traffic.2 \
             vec_abort_queued_reads vec_abort_window \
             vec_reset.1 vec_reset.2 vec_strays vec_validation vec_desc_budget \
             vec_sum_limit vec_short_rows vec_short_rows_stall vec_abort_last_write \
             vec_abort_unwritten vec_empty_row_timing gls_vec \
             vec_cover_classes vec_cover_errors vec_cover_aborts vec_cover_full

TB_ARGS_vec_rand.2 := +latency=1
TB_ARGS_vec_rand.3 := +latency=13

RES_VEC := $(addprefix $(BUILD)/vec/results/,$(addsuffix .res,$(TESTS_VEC)))

.PHONY: test-vec
.PRECIOUS: $(BUILD)/vec/Vtb_vec_top

test: $(RES_VEC)

test-vec: $(RES_VEC)
	$(call tb_summary,$(filter %.res,$^))

$(BUILD)/vec/Vtb_vec_top: $(VEC_RTL_F) $(VEC_RTL_SRC) $(VEC_BIND_SRC) $(VEC_TB_SRC) $(VEC_TB_INC) \
                          $(MODEL) $(MODEL_H) dv/coverage.vlt
	@mkdir -p $(@D)
	@echo "build tb_vec_top"
	@$(VERILATOR) $(TB_VFLAGS) --top-module tb_vec_top --Mdir $(@D)/obj \
	  -o $(CURDIR)/$@ $(VEC_RTL_SRC) $(VEC_BIND_SRC) $(VEC_TB_SRC) $(MODEL) > $(@D)/build.log 2>&1 || \
	  { grep -E '%Error' $(@D)/build.log | head -n 20; exit 1; }

# A run passes when the simulation prints PASS and check_vec.py finds every
# declared command within the bounds in its trace. The arguments are the
# binary and the label of the result line.
define tb_vec_run
	@mkdir -p $(@D)
	@stem=$*; name=$${stem%%.*}; seed=$${stem#*.}; [ "$$seed" = "$$stem" ] && seed=1; \
	dir=$(@D); log=$$dir/$$stem.log; trace=$$dir/$$stem.trace; \
	rm -f $$trace $$dir/$$stem.dat; \
	rc=0; timeout $(TB_TIMEOUT) $(1) +test=$$name +seed=$$seed +verilator+seed+$$seed $(TB_INIT) \
	  +trace=$$trace +verilator+coverage+file+$$dir/$$stem.dat $(TB_ARGS_$*) > $$log 2>&1 || rc=$$?; \
	if [ $$rc -eq 124 ]; then \
	  result="FAIL $(2)/$$stem: stopped by the wall-clock limit, no result"; \
	elif grep -q "^PASS " $$log && [ $$rc -eq 0 ]; then \
	  check=$$($(PYTHON) dv/py/check_vec.py $$trace 2>&1 | tail -n 1) || true; \
	  if echo "$$check" | grep -Eq '^[0-9]+ passed, 0 failed'; then \
	    run=$$(grep -m1 '^PASS ' $$log | sed 's/^PASS [^ ]* //'); \
	    result="PASS $(2)/$$stem ($$run, numpy $$check)"; \
	  else \
	    result="FAIL $(2)/$$stem: NumPy check: $$check"; \
	  fi; \
	else \
	  why=$$(grep -m1 -E '^ERROR|^FAIL|%Error' $$log || echo "exit code $$rc"); \
	  result="FAIL $(2)/$$stem: $$why"; \
	fi; \
	echo "$$result" > $@; echo "$$result"
endef

$(BUILD)/vec/results/%.res: $(BUILD)/vec/Vtb_vec_top tb-force
	$(call tb_vec_run,$(BUILD)/vec/Vtb_vec_top,vec)

# ----------------------------------------------------------------------------
# Unit testbenches
# ----------------------------------------------------------------------------
UNIT_INC := $(wildcard dv/unit/*.svh)

$(BUILD)/tb/unit/%/Vtb: dv/unit/%.sv $(UNIT_INC) $(RTL_SRC) $(BIND_SRC) $(MODEL) $(MODEL_H) dv/coverage.vlt
	@mkdir -p $(@D)
	@echo "build $*"
	@$(VERILATOR) $(TB_VFLAGS) $(UNGROUPED_VFLAGS) -Idv/unit --top-module $* --Mdir $(@D)/obj \
	  -o $(CURDIR)/$@ \
	  $(RTL_SRC) $(BIND_SRC) dv/unit/$*.sv $(MODEL) > $(@D)/build.log 2>&1 || \
	  { grep -E '%Error' $(@D)/build.log | head -n 20; exit 1; }

# The writer bench builds from the writer, its FIFO and the encoder alone.
OUT_WRITER_SRC := rtl/cmx_pkg.sv rtl/cmx_vec_pkg.sv rtl/cmx_fifo.sv rtl/cmx_fp_encode.sv \
                  rtl/cmx_vec_writer.sv

$(BUILD)/tb/unit/tb_cmx_vec_writer/Vtb: dv/unit/tb_cmx_vec_writer.sv $(OUT_WRITER_SRC) dv/coverage.vlt
	@mkdir -p $(@D)
	@echo "build tb_cmx_vec_writer"
	@$(VERILATOR) $(TB_VFLAGS) --top-module tb_cmx_vec_writer --Mdir $(@D)/obj \
	  -o $(CURDIR)/$@ \
	  $(OUT_WRITER_SRC) dv/unit/tb_cmx_vec_writer.sv > $(@D)/build.log 2>&1 || \
	  { grep -E '%Error' $(@D)/build.log | head -n 20; exit 1; }

# The output path bench builds from the parameter buffer, the output lanes
# and the writer, and takes its expected values from the model arithmetic.
OUT_PATH_SRC := rtl/cmx_pkg.sv rtl/cmx_vec_pkg.sv rtl/cmx_fifo.sv rtl/cmx_regfile_model.sv \
                rtl/fakeregfile_32x46.sv rtl/fakeregfile_64x64.sv rtl/fakeregfile_128x64.sv \
                rtl/cmx_ram_1r1w.sv rtl/cmx_ram_fifo.sv rtl/fakeram7_256x256.sv rtl/cmx_ram_1p.sv \
                rtl/cmx_fp_imul.sv rtl/cmx_fp_add.sv rtl/cmx_fp_mul.sv rtl/cmx_fp_exp2.sv \
                rtl/cmx_fp_decode.sv rtl/cmx_fp_encode.sv rtl/cmx_vec_params.sv \
                rtl/cmx_vec_out_lane.sv rtl/cmx_vec_out.sv rtl/cmx_vec_writer.sv
OUT_PATH_MODEL := dv/model/cmx_spad.c dv/model/cmx_vec_model.c

$(BUILD)/tb/unit/tb_cmx_vec_out/Vtb: dv/unit/tb_cmx_vec_out.sv $(OUT_PATH_SRC) $(OUT_PATH_MODEL) \
                                    $(MODEL_H) dv/coverage.vlt
	@mkdir -p $(@D)
	@echo "build tb_cmx_vec_out"
	@$(VERILATOR) $(TB_VFLAGS) --top-module tb_cmx_vec_out --Mdir $(@D)/obj \
	  -o $(CURDIR)/$@ \
	  $(OUT_PATH_SRC) dv/unit/tb_cmx_vec_out.sv $(OUT_PATH_MODEL) > $(@D)/build.log 2>&1 || \
	  { grep -E '%Error' $(@D)/build.log | head -n 20; exit 1; }

# The arithmetic benches build from their own units and the C reference, and
# without coverage, since the exhaustive sweeps run tens of millions of cycles.
FP_UNIT_SRC := rtl/cmx_pkg.sv rtl/cmx_vec_pkg.sv rtl/cmx_fp_imul.sv rtl/cmx_fp_newton_round.sv \
               rtl/cmx_fp_add.sv rtl/cmx_fp_mul.sv rtl/cmx_fp_exp2.sv rtl/cmx_fp_recip.sv \
               rtl/cmx_fp_rsqrt.sv rtl/cmx_fp_decode.sv rtl/cmx_fp_encode.sv rtl/cmx_fp_ceil.sv \
               rtl/cmx_fp_to_fixed.sv rtl/cmx_fp_from_fixed.sv
FP_TB_VFLAGS := --binary --timing --assert --timescale 1ns/1ps \
                --x-assign unique --x-initial unique \
                -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -Idv/unit \
                -CFLAGS -O2 --build-jobs $(TB_JOBS) -j $(TB_JOBS)

.PRECIOUS: $(BUILD)/tb/unit/tb_cmx_fp_%/Vtb

$(BUILD)/tb/unit/tb_cmx_fp_%/Vtb: dv/unit/tb_cmx_fp_%.sv dv/unit/tb_cmx_fp.svh dv/unit/cmx_fp_ref.c \
                                 $(FP_UNIT_SRC)
	@mkdir -p $(@D)
	@echo "build tb_cmx_fp_$*"
	@$(VERILATOR) $(FP_TB_VFLAGS) --top-module tb_cmx_fp_$* --Mdir $(@D)/obj \
	  -o $(CURDIR)/$@ \
	  $(FP_UNIT_SRC) dv/unit/tb_cmx_fp_$*.sv dv/unit/cmx_fp_ref.c > $(@D)/build.log 2>&1 || \
	  { grep -E '%Error' $(@D)/build.log | head -n 20; exit 1; }

# The statistics bench builds from the unpack, statistics and row math units
# with their arithmetic, and checks them against its own C reference.
STATS_PATH_SRC := rtl/cmx_pkg.sv rtl/cmx_vec_pkg.sv rtl/cmx_fifo.sv rtl/cmx_regfile_model.sv \
                  rtl/fakeregfile_32x46.sv rtl/fakeregfile_64x64.sv rtl/fakeregfile_128x64.sv \
                  rtl/cmx_ram_1r1w.sv rtl/cmx_ram_fifo.sv rtl/cmx_screen_count.sv \
                  rtl/cmx_fp_imul.sv rtl/cmx_fp_newton_round.sv rtl/cmx_fp_add.sv \
                  rtl/cmx_fp_mul.sv rtl/cmx_fp_ceil.sv rtl/cmx_fp_decode.sv rtl/cmx_fp_exp2.sv \
                  rtl/cmx_fp_recip.sv rtl/cmx_fp_rsqrt.sv rtl/cmx_fp_to_fixed.sv \
                  rtl/cmx_fp_from_fixed.sv rtl/cmx_vec_unpack.sv rtl/cmx_vec_stats_lane.sv \
                  rtl/cmx_vec_stats.sv rtl/cmx_vec_rowmath.sv

$(BUILD)/tb/unit/tb_cmx_vec_stats/Vtb: dv/unit/tb_cmx_vec_stats.sv dv/unit/cmx_vec_stats_ref.c \
                                      $(STATS_PATH_SRC) dv/coverage.vlt
	@mkdir -p $(@D)
	@echo "build tb_cmx_vec_stats"
	@$(VERILATOR) $(TB_VFLAGS) --top-module tb_cmx_vec_stats --Mdir $(@D)/obj \
	  -o $(CURDIR)/$@ \
	  $(STATS_PATH_SRC) dv/unit/tb_cmx_vec_stats.sv dv/unit/cmx_vec_stats_ref.c \
	  > $(@D)/build.log 2>&1 || { grep -E '%Error' $(@D)/build.log | head -n 20; exit 1; }

$(BUILD)/tb/unit/%.res: $(BUILD)/tb/unit/%/Vtb tb-force
	@log=$(@D)/$*.log; rm -f $(@D)/$*.dat; \
	rc=0; timeout $(TB_TIMEOUT) $< +verilator+seed+1 $(TB_INIT) \
	  +verilator+coverage+file+$(@D)/$*.dat > $$log 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ] && ! grep -Eq '^FAIL|%Error|%Fatal' $$log; then \
	  result="PASS unit/$*"; \
	else \
	  result="FAIL unit/$*: $$(grep -m1 -E '^FAIL|%Error|%Fatal' $$log || echo "exit code $$rc")"; \
	fi; \
	echo "$$result" > $@; echo "$$result"

# ----------------------------------------------------------------------------
# Reference model self-test
# ----------------------------------------------------------------------------
$(BUILD)/tb/model/selftest: dv/model/cmx_model_selftest.c $(MODEL) $(MODEL_H) sw/cmx_regs.h
	@mkdir -p $(@D)
	@$(CC) -O2 -std=gnu11 -Idv/model -Isw -I$(VERILATOR_INC)/vltstd -o $@ \
	  dv/model/cmx_model_selftest.c $(MODEL) -lm

$(BUILD)/tb/model/selftest.res: $(BUILD)/tb/model/selftest tb-force
	@log=$(@D)/selftest.log; \
	if timeout $(TB_TIMEOUT) $< > $$log 2>&1; then result="PASS model/selftest"; \
	else result="FAIL model/selftest: $$(tail -n 1 $$log)"; fi; \
	echo "$$result" > $@; echo "$$result"

# The vector model runs in four groups, and the random commands of the last two
# are checked by the NumPy checker as those of a top-level test are.
$(BUILD)/tb/model/vec_selftest: dv/model/cmx_vec_model_selftest.c $(MODEL) $(MODEL_H)
	@mkdir -p $(@D)
	@$(CC) -O2 -std=gnu11 -Idv/model -I$(VERILATOR_INC)/vltstd -o $@ \
	  dv/model/cmx_vec_model_selftest.c $(MODEL) -lm

$(BUILD)/tb/model/vec_%.res: $(BUILD)/tb/model/vec_selftest dv/py/check_vec.py tb-force
	@log=$(@D)/vec_$*.log; trace=$(@D)/vec_$*.trace; rm -f $$trace; \
	if ! timeout $(TB_TIMEOUT) $< $* $$trace > $$log 2>&1; then \
	  result="FAIL model/vec_$*: $$(grep -m1 '^FAIL' $$log || tail -n 1 $$log)"; \
	elif [ -f $$trace ]; then \
	  check=$$($(PYTHON) dv/py/check_vec.py $$trace 2>&1 | tail -n 1) || true; \
	  if echo "$$check" | grep -Eq '^[0-9]+ passed, 0 failed'; then \
	    result="PASS model/vec_$* (numpy $$check)"; \
	  else result="FAIL model/vec_$*: NumPy check: $$check"; fi; \
	else result="PASS model/vec_$*"; fi; \
	echo "$$result" > $@; echo "$$result"

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# Every make test run writes its own coverage file. The target reuses them when
# each is newer than its binary and the binaries are current, and otherwise
# runs make test first. The verdicts of the runs must stand as in make test.
# The arithmetic benches are built without coverage, so the cmx_fp_* units
# are measured through the vector runs and the two path benches.
COV_UNIT_TESTS := $(UNIT_TESTS) $(OUT_UNIT_TESTS) $(STATS_UNIT_TESTS)
COV_DAT := $(RES_DIM8:.res=.dat) $(RES_DIM32:.res=.dat) $(RES_VEC:.res=.dat) \
           $(addprefix $(BUILD)/tb/unit/,$(addsuffix .dat,$(COV_UNIT_TESTS)))
COV_BIN := $(BUILD)/dim8/Vtb_top $(BUILD)/dim32/Vtb_top $(BUILD)/vec/Vtb_vec_top \
           $(addprefix $(BUILD)/tb/unit/,$(addsuffix /Vtb,$(COV_UNIT_TESTS)))

# A plan without bins in the data fails the report
COV_PLANS := dv/tb/tb_coverage.sv dv/tb/tb_vec_coverage.sv

.PHONY: coverage
coverage:
	@fresh=1; \
	$(MAKE) --no-print-directory -q $(COV_BIN) 2>/dev/null || fresh=0; \
	for dat in $(COV_DAT); do \
	  case $$dat in \
	    $(BUILD)/dim8/*)  bin=$(BUILD)/dim8/Vtb_top ;; \
	    $(BUILD)/dim32/*) bin=$(BUILD)/dim32/Vtb_top ;; \
	    $(BUILD)/vec/*)   bin=$(BUILD)/vec/Vtb_vec_top ;; \
	    *)                bin=$${dat%.dat}/Vtb ;; \
	  esac; \
	  [ -f $$dat ] && [ $$dat -nt $$bin ] || fresh=0; \
	done; \
	if [ $$fresh -eq 0 ]; then \
	  echo "coverage: running make test"; \
	  $(MAKE) --no-print-directory test || true; \
	fi
	$(call tb_summary,$(RES_UNIT) $(RES_DIM8) $(RES_DIM32) $(RES_VEC))
	@mkdir -p $(BUILD)/coverage
	@$(VERILATOR_COVERAGE) -write $(BUILD)/coverage/merged.dat \
	  --annotate $(BUILD)/coverage/annotated $(COV_DAT) > $(BUILD)/coverage/merge.log 2>&1 || \
	  { tail -n 20 $(BUILD)/coverage/merge.log; exit 1; }
	@rc=0; $(PYTHON) scripts/coverage_report.py --waivers dv/coverage_waivers.txt \
	  $(addprefix --plan ,$(COV_PLANS)) $(COV_DAT) > $(BUILD)/coverage/report.txt || rc=$$?; \
	  cat $(BUILD)/coverage/report.txt; exit $$rc
