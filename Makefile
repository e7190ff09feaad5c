# ============================================================================
# Makefile : Coot-MXE build, lint, test and implementation targets
# ============================================================================
SHELL      := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD      ?= build
RTL_F      := rtl/cmx.f
RTL_SRC    := $(shell cat $(RTL_F))
TOP        := cmx_top
LINT_DIMS  := 32 8
VEC_F      := rtl/cmx_vec.f
VEC_SRC    := $(shell cat $(VEC_F))
VEC_TOP    := cmx_vec_top
JOBS       ?= $(shell nproc)
SYNTH_TOPS ?= $(TOP) $(VEC_TOP)

VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys

.PHONY: all lint lint-verilator lint-slang elab test coverage formal mutants mutants-draw synth pnr gls xcheck clean help

all: lint elab test

help:
	@echo "lint      Verilator -Wall and slang on the DIM 32 and DIM 8 builds and the vector unit"
	@echo "elab      Yosys elaboration: no latch, loop, undriven or multiply driven net"
	@echo "test      unit, model and top-level tests (DIM 8 and a DIM 32 subset)"
	@echo "test-util utilization targets at DIM 32"
	@echo "coverage  line, branch and functional coverage from the make test runs"
	@echo "formal    SymbiYosys proofs at small sizes"
	@echo "mutants   deliberate one-line faults from dv/mutants.tsv against their tests"
	@echo "synth     synthesis and timing of DIM 8, DIM 32 and the vector unit, bottom up (outside CI)"
	@echo "pnr       place and route of the DIM 8 units on ASAP7 (outside CI)"
	@echo "gls       DIM 8 and vector netlists from make synth in one top-level test each (outside CI)"
	@echo "xcheck    DIM 8 and vector netlists from X in Icarus, control outputs known after reset (outside CI)"
	@echo "          GLS_BLOCKS selects cmx_top, cmx_vec_top or both, GLS_SYN the synthesis folder"

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	@for dim in $(LINT_DIMS); do \
	  echo "verilator lint Dim=$$dim"; \
	  $(VERILATOR) --lint-only -Wall --top-module $(TOP) -GDim=$$dim rtl/lint.vlt $(RTL_SRC) || exit 1; \
	done
	@echo "verilator lint $(VEC_TOP)"
	@$(VERILATOR) --lint-only -Wall --top-module $(VEC_TOP) rtl/lint.vlt $(VEC_SRC)

lint-slang:
	@for dim in $(LINT_DIMS); do \
	  echo "slang lint Dim=$$dim"; \
	  $(SLANG) -q --top $(TOP) -G Dim=$$dim $(RTL_SRC) || exit 1; \
	done
	@echo "slang lint $(VEC_TOP)"
	@$(SLANG) -q --top $(VEC_TOP) $(VEC_SRC)

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@for dim in $(LINT_DIMS); do \
	  echo "yosys elab Dim=$$dim"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/elab_dim$$dim.log -p \
	    "read_slang --top $(TOP) -G Dim=$$dim --ignore-assertions $(RTL_SRC); \
	     hierarchy -check -top $(TOP); proc; opt_clean; \
	     check -assert -nolatches" || { tail -n 30 $(BUILD)/elab/elab_dim$$dim.log; exit 1; }; \
	done
	@echo "yosys elab $(VEC_TOP)"
	@TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/elab_vec.log -p \
	  "read_slang --top $(VEC_TOP) --ignore-assertions $(VEC_SRC); \
	   hierarchy -check -top $(VEC_TOP); proc; opt_clean; \
	   check -assert -nolatches" || { tail -n 30 $(BUILD)/elab/elab_vec.log; exit 1; }
	@echo "elab: no latch, combinational loop, undriven or multiply driven net"

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
-include dv/tests.mk

# ----------------------------------------------------------------------------
# Formal
# ----------------------------------------------------------------------------
-include dv/formal/formal.mk

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
mutants:
	scripts/mutants_run.sh dv/mutants.tsv $(BUILD)/mutants

mutants-draw:
	scripts/mutants_draw.sh dv/mutants.tsv

# One mutant copy: TEST is a unit testbench (unit_*), the top-level suite of
# either block (mutant_regress, vec_regress), one vector test (vec_*) or one
# DIM 8 test
MUTANT_SUITE := gemm_single gemm_edge gemm_k1_m33 gemm_b2b gemm_stall.1 gemm_formats \
                read_errors param_edge validation desc_budget doorbell regs inplace \
                prefetch_pause abort_stalled abort_sweep conv_rand.1 nan_rows
VEC_MUTANT_SUITE := vec_regs vec_ops vec_formats vec_rand.1 vec_rand.2 vec_rand_stall.2 \
                    vec_len_one vec_inplace vec_backpressure vec_irq vec_counters vec_masks \
                    vec_specials vec_nan_edges vec_read_errors vec_causal_errors \
                    vec_error_then_read vec_error_then_abort vec_abort_points \
                    vec_abort_traffic.1 vec_reset.1 vec_strays vec_validation vec_desc_budget \
                    vec_e4m3_fast vec_rate_short

.PHONY: mutant-build mutant-run
mutant-build:
	@case "$(TEST)" in \
	  unit_*) $(MAKE) --no-print-directory $(BUILD)/tb/unit/tb_cmx_$(TEST:unit_%=%)/Vtb ;; \
	  vec_*)  $(MAKE) --no-print-directory $(BUILD)/vec/Vtb_vec_top ;; \
	  *)      $(MAKE) --no-print-directory $(BUILD)/dim8/Vtb_top ;; \
	esac

mutant-run:
	@case "$(TEST)" in \
	  unit_*) $(MAKE) --no-print-directory $(BUILD)/tb/unit/tb_cmx_$(TEST:unit_%=%).res; \
	          grep -q '^PASS' $(BUILD)/tb/unit/tb_cmx_$(TEST:unit_%=%).res ;; \
	  mutant_regress) \
	          for name in $(MUTANT_SUITE); do \
	            $(MAKE) --no-print-directory $(BUILD)/dim8/results/$$name.res; \
	            grep -q '^PASS' $(BUILD)/dim8/results/$$name.res || exit 1; \
	          done ;; \
	  vec_regress) \
	          for name in $(VEC_MUTANT_SUITE); do \
	            $(MAKE) --no-print-directory $(BUILD)/vec/results/$$name.res; \
	            grep -q '^PASS' $(BUILD)/vec/results/$$name.res || exit 1; \
	          done ;; \
	  vec_*)  $(MAKE) --no-print-directory $(BUILD)/vec/results/$(TEST).res; \
	          grep -q '^PASS' $(BUILD)/vec/results/$(TEST).res ;; \
	  *)      $(MAKE) --no-print-directory $(BUILD)/dim8/results/$(TEST).res; \
	          grep -q '^PASS' $(BUILD)/dim8/results/$(TEST).res ;; \
	esac

# ----------------------------------------------------------------------------
# Implementation (outside CI)
# ----------------------------------------------------------------------------
GLS_BLOCKS  ?= $(TOP) $(VEC_TOP)
GLS_SYN     ?= $(BUILD)/syn
GLS_DIM     := 8
GLS_NETLIST ?= $(GLS_SYN)/results/asap7/cmx_dim$(GLS_DIM)/base/1_2_yosys.v
GLS_TESTS   := gls_gemm
ASAP7_CELLS  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS    = $(wildcard $(ASAP7_CELLS)/asap7sc7p5t_*RVT*.v) $(ASAP7_CELLS)/empty.v
GLS_MACROS   = $(filter rtl/cmx_regfile_model.sv rtl/fakeregfile_%,$(RTL_SRC))
GLS_SEQ      = dv/gls/asap7_seq.v
GLS_COPIES  := 16
GLS_LIBRARY := $(BUILD)/gls/cells.v
GLS_SPREAD  := $(BUILD)/gls/netlist.v
RES_GLS     := $(addprefix $(BUILD)/gls/results/,$(addsuffix .res,$(GLS_TESTS)))

# Vector unit: the top netlist holds the lanes as black boxes, and the two
# lane netlists fill them. GLS_VEC_SCOPE=lanes runs the lane netlists inside
# the RTL of the rest of the block instead.
GLS_VEC_SCOPE    ?= netlist
GLS_VEC_LANES    := cmx_vec_stats_lane cmx_vec_out_lane
GLS_VEC_TOP_NET   = $(GLS_SYN)/results/asap7/cmx_vec_hier/base/1_2_yosys.v
GLS_VEC_LANE_NET  = $(GLS_VEC_LANES:%=$(GLS_SYN)/results/asap7/%/base/1_2_yosys.v)
GLS_VEC_MACROS    = $(filter rtl/cmx_regfile_model.sv rtl/fakeregfile_% rtl/fakeram7_%,$(VEC_SRC))
GLS_VEC_TESTS    := gls_vec
GLS_VEC_DIR      ?= $(BUILD)/gls_vec$(if $(filter lanes,$(GLS_VEC_SCOPE)),_lanes)
GLS_VEC_LIBRARY   = $(GLS_VEC_DIR)/cells.v
GLS_VEC_LANE_LIBS = $(GLS_VEC_LANES:%=$(GLS_VEC_DIR)/lib%.a)
RES_GLS_VEC       = $(addprefix $(GLS_VEC_DIR)/results/,$(addsuffix .res,$(GLS_VEC_TESTS)))

ifeq ($(GLS_VEC_SCOPE),lanes)
GLS_VEC_NETLISTS  = $(GLS_VEC_LANE_NET)
GLS_VEC_DESIGN    = $(filter-out $(GLS_VEC_LANES:%=rtl/%.sv),$(VEC_SRC))
else
GLS_VEC_NETLISTS  = $(GLS_VEC_TOP_NET) $(GLS_VEC_LANE_NET)
GLS_VEC_DESIGN    = rtl/cmx_pkg.sv rtl/cmx_vec_pkg.sv $(GLS_VEC_MACROS) $(GLS_VEC_DIR)/netlist.v \
                    $(GLS_VEC_LIBRARY)
endif

# The vector X check reads the whole netlist, whose Icarus compile takes
# about 11 GiB. XCHECK_VEC_LANES=unknown replaces every lane with a module
# whose outputs are unknown, which covers every value that a lane netlist
# can give and takes about 3 GiB.
XCHECK_VEC_LANES ?= netlist
XCHECK_VEC_DIR    = $(BUILD)/xcheck_vec/$(XCHECK_VEC_LANES)
XCHECK_VEC_FILES  = $(if $(filter netlist,$(XCHECK_VEC_LANES)),$(GLS_VEC_LANE_NET),dv/gls/vec_lanes_x.v)

# Virtual memory limit of every vector build and X check step, in KiB
GLS_VMEM_KB ?= 12582912

# Netlist build flags: no coverage, and the C++ model is compiled in a
# separate step at lower optimization to keep its compile short
GLS_BASE_VFLAGS = $(subst --binary,--main --exe,$(subst -O2 ,,$(filter-out $(COV_FLAGS),$(TB_VFLAGS)))) \
                  -Wno-PINNOTFOUND -Wno-SPECIFYIGN -DGLS
GLS_VFLAGS      = $(GLS_BASE_VFLAGS) -GDim=$(GLS_DIM)
GLS_CXXOPT      = OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

.PHONY: gls-cells gls-dim8 gls-vec xcheck-dim8 xcheck-vec

synth:
	SYNTH_TOPS="$(SYNTH_TOPS)" scripts/flow.sh synth $(BUILD)/syn

pnr:
	scripts/flow.sh pnr $(BUILD)/pnr

gls: $(if $(filter $(TOP),$(GLS_BLOCKS)),gls-dim8) $(if $(filter $(VEC_TOP),$(GLS_BLOCKS)),gls-vec)

gls-dim8: $(RES_GLS)
	$(call tb_summary,$^)

gls-vec: $(RES_GLS_VEC)
	$(call tb_summary,$^)

xcheck: $(if $(filter $(TOP),$(GLS_BLOCKS)),xcheck-dim8) $(if $(filter $(VEC_TOP),$(GLS_BLOCKS)),xcheck-vec)

# Runs one X check and passes on its PASS line alone
define xcheck_run
	@$(1) > $(2) 2>&1 || { tail -n 5 $(2); exit 1; }
	@grep -E '^(PASS|FAIL)' $(2) | head -n 20
	@grep -q '^PASS' $(2) && ! grep -q '^FAIL' $(2)
endef

xcheck-dim8: $(BUILD)/xcheck/tb_xcheck.vvp
	$(call xcheck_run,vvp -n $<,$(BUILD)/xcheck/xcheck.log)

xcheck-vec: $(XCHECK_VEC_DIR)/tb_xcheck.vvp
	$(call xcheck_run,ulimit -v $(GLS_VMEM_KB); /usr/bin/time -v -o $(<D)/vvp.time vvp -n $<,$(<D)/xcheck.log)

$(GLS_NETLIST) $(GLS_VEC_TOP_NET) $(GLS_VEC_LANE_NET):
	@echo "missing $@, run make synth first"; exit 1

gls-cells:
	@test -d "$(ASAP7_CELLS)" -a -f "$(ASAP7_CELLS)/empty.v" || \
	  { echo "no ASAP7 cell models in '$(ASAP7_CELLS)', FLOW_HOME must hold the OpenROAD flow"; exit 1; }

# Verilator 5.052 counts the instances of a module again for every instance
# while it decides on inlining, which is quadratic in the instances of one
# cell type (over 40,000 in the Dim 8 netlist). The build therefore reads
# GLS_COPIES renamed copies of the cell models and spreads the netlist
# instances over them in turn.
# The flip-flops come from GLS_SEQ, behavioural models of the vendor cells
# (the file says why); a vendor cell that still instantiates a sequential
# UDP fails the build. The timing-check notifier of the vendor cells is tied
# low, because Verilator never writes it. Only the cell types that the
# netlists instantiate are copied.
define gls_library
	@mkdir -p $(@D)
	@cat $(1) | awk 'FNR == NR { if ($$0 ~ /^  [A-Za-z0-9]+_ASAP7_75t_R /) used[$$1] = 1; next } \
	      FILENAME == seq && /^module / { own[$$2] = 1 } \
	      /^module / { keep = $$2 !~ /_ASAP7_75t_R$$/ || (($$2 in used) && (FILENAME == seq || !($$2 in own))) } \
	      keep { print } \
	      /^endmodule/ { keep = 1 }' keep=1 seq=$(GLS_SEQ) - $(GLS_SEQ) $(GLS_CELLS) > $(@D)/cells_used.v
	@! grep -nE '^\s+altos_(dff|latch)' $(@D)/cells_used.v || \
	  { echo "a sequential cell of the netlist has no model in $(GLS_SEQ)"; exit 1; }
	@for copy in $$(seq 0 $$(($(GLS_COPIES) - 1))); do \
	  sed -e "s/\([A-Za-z0-9]*_ASAP7_75t_R\)\b/\1_$$copy/g" \
	      -e "s/^\(\s*\)reg notifier;/\1wire notifier = 1'b0;/" $(@D)/cells_used.v; \
	done > $@
endef

# The black-box instances of a hierarchical netlist carry the RTL parameters
# of their module, which the lane netlists do not have, so they are removed.
# The second argument is the number of cell copies, none for Icarus.
GLS_BOXES := $(subst $(eval) ,|,$(strip $(GLS_VEC_LANES)))

define gls_spread
	@mkdir -p $(@D)
	@awk -v copies=$(2) -v boxes='$(GLS_BOXES)' \
	  'skip && /^ *\) / { sub(/^ *\) /, ""); print type " " $$0; skip = 0; next } \
	   skip { next } \
	   $$0 ~ "^ *(" boxes ") #\\($$" { type = $$0; sub(/ #\($$/, "", type); skip = 1; next } \
	   copies && /^  [A-Za-z0-9]+_ASAP7_75t_R / { sub(/_ASAP7_75t_R /, "_ASAP7_75t_R_" (count++ % copies) " ") } \
	   { print }' $(1) > $@
endef

$(GLS_LIBRARY): $(GLS_NETLIST) $(GLS_SEQ) | gls-cells
	$(call gls_library,$<)

$(GLS_SPREAD): $(GLS_NETLIST)
	$(call gls_spread,$<,$(GLS_COPIES))

$(GLS_VEC_LIBRARY): $(GLS_VEC_NETLISTS) $(GLS_SEQ) | gls-cells
	$(call gls_library,$(GLS_VEC_NETLISTS))

$(GLS_VEC_DIR)/netlist.v: $(GLS_VEC_TOP_NET)
	$(call gls_spread,$<,$(GLS_COPIES))

$(GLS_VEC_DIR)/%/netlist.v: $(GLS_SYN)/results/asap7/%/base/1_2_yosys.v
	$(call gls_spread,$<,$(GLS_COPIES))

# The netlist replaces the RTL of cmx_top and has no Dim parameter, so the
# testbench override of it is let through with -Wno-PINNOTFOUND. GLS leaves
# out coverage, whose module reads internal nets of the RTL. Verilator exits
# before the C++ compile, because it would otherwise hold its memory (8 to
# 9 GB on the Dim 8 netlist) through the compile.
$(BUILD)/gls/Vtb_top: $(GLS_SPREAD) $(GLS_LIBRARY) $(GLS_MACROS) $(TB_SRC) $(TB_INC) $(MODEL) $(MODEL_H)
	@mkdir -p $(@D)
	@echo "build tb_top on the Dim=$(GLS_DIM) netlist"
	@$(VERILATOR) $(GLS_VFLAGS) --top-module tb_top --Mdir $(@D)/obj -o $(CURDIR)/$@ \
	  rtl/cmx_pkg.sv $(filter-out %/tb_coverage.sv,$(TB_SRC)) $(MODEL) $(GLS_SPREAD) $(GLS_LIBRARY) \
	  $(GLS_MACROS) > $(@D)/build.log 2>&1 || { grep -E '%Error' $(@D)/build.log | head -n 20; exit 1; }
	@$(MAKE) --no-print-directory -C $(@D)/obj -f Vtb_top.mk -j $(TB_JOBS) $(GLS_CXXOPT) \
	  >> $(@D)/build.log 2>&1 || { grep -E 'error' $(@D)/build.log | head -n 20; exit 1; }

$(BUILD)/gls/results/%.res: $(BUILD)/gls/Vtb_top tb-force
	$(call tb_run,gls,$(BUILD)/gls/Vtb_top)

# Verilator copies the logic of a module into every instance, so the 32
# lanes alone would make a model of about 980,000 cells. Each lane netlist
# is therefore verilated once into a library of its own (--lib-create),
# whose wrapper module of the same name the testbench build reads, and the
# library is linked into the model. The lanes take no --timing, which
# --lib-create does not accept beside the timing controls of the testbench.
# Every step runs under GLS_VMEM_KB, so that a build too large for the
# host stops with an error instead of taking the memory of other jobs, and
# records its time and peak memory in a .time file beside its log.
.PRECIOUS: $(GLS_VEC_DIR)/lib%.a $(GLS_VEC_DIR)/%/netlist.v

$(GLS_VEC_DIR)/lib%.a: $(GLS_VEC_DIR)/%/netlist.v $(GLS_VEC_LIBRARY)
	@echo "build the $* netlist library"
	@ulimit -v $(GLS_VMEM_KB); /usr/bin/time -v -o $(GLS_VEC_DIR)/$*/verilator.time \
	  $(VERILATOR) --cc --lib-create $* --top-module $* --Mdir $(GLS_VEC_DIR)/$* \
	  --x-assign unique --x-initial unique --timescale 1ns/1ps \
	  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD $< $(GLS_VEC_LIBRARY) \
	  > $(GLS_VEC_DIR)/$*/build.log 2>&1 || \
	  { grep -E '%Error' $(GLS_VEC_DIR)/$*/build.log | head -n 20; exit 1; }
	@ulimit -v $(GLS_VMEM_KB); /usr/bin/time -v -o $(GLS_VEC_DIR)/$*/compile.time \
	  $(MAKE) --no-print-directory -C $(GLS_VEC_DIR)/$* -f V$*.mk -j $(TB_JOBS) $(GLS_CXXOPT) lib$*.a \
	  >> $(GLS_VEC_DIR)/$*/build.log 2>&1 || \
	  { grep -E 'error' $(GLS_VEC_DIR)/$*/build.log | head -n 20; exit 1; }
	@cp $(GLS_VEC_DIR)/$*/lib$*.a $@

$(GLS_VEC_DIR)/Vtb_vec_top: $(GLS_VEC_DESIGN) $(GLS_VEC_LANE_LIBS) $(VEC_TB_SRC) $(VEC_TB_INC) \
                            $(MODEL) $(MODEL_H)
	@mkdir -p $(@D)
	@echo "build tb_vec_top on the vector netlist ($(GLS_VEC_SCOPE))"
	@ulimit -v $(GLS_VMEM_KB); /usr/bin/time -v -o $(@D)/verilator.time \
	  $(VERILATOR) $(GLS_BASE_VFLAGS) --top-module tb_vec_top --Mdir $(@D)/obj -o $(CURDIR)/$@ \
	  $(GLS_VEC_DESIGN) $(foreach lane,$(GLS_VEC_LANES),$(GLS_VEC_DIR)/$(lane)/$(lane).sv) \
	  $(VEC_TB_SRC) $(MODEL) $(abspath $(GLS_VEC_LANE_LIBS)) \
	  > $(@D)/build.log 2>&1 || { grep -E '%Error' $(@D)/build.log | head -n 20; exit 1; }
	@ulimit -v $(GLS_VMEM_KB); /usr/bin/time -v -o $(@D)/compile.time \
	  $(MAKE) --no-print-directory -C $(@D)/obj -f Vtb_vec_top.mk -j $(TB_JOBS) $(GLS_CXXOPT) \
	  >> $(@D)/build.log 2>&1 || { grep -E 'error' $(@D)/build.log | head -n 20; exit 1; }

$(GLS_VEC_DIR)/results/%.res: $(GLS_VEC_DIR)/Vtb_vec_top tb-force
	$(call tb_vec_run,$(GLS_VEC_DIR)/Vtb_vec_top,gls_vec)

# The X check reads the vendor models of every cell, flip-flops included
$(BUILD)/xcheck/tb_xcheck.vvp: $(GLS_NETLIST) dv/gls/tb_xcheck.v | gls-cells
	@mkdir -p $(@D)
	@iverilog -g2012 -s tb_xcheck -o $@ dv/gls/tb_xcheck.v $(GLS_NETLIST) $(GLS_CELLS) $(GLS_MACROS) \
	  > $(@D)/build.log 2>&1 || { grep -v '^.*: sorry: ifnone' $(@D)/build.log | head -n 20; exit 1; }

$(BUILD)/xcheck_vec/netlist.v: $(GLS_VEC_TOP_NET)
	$(call gls_spread,$^,0)

$(XCHECK_VEC_DIR)/tb_xcheck.vvp: $(BUILD)/xcheck_vec/netlist.v $(XCHECK_VEC_FILES) dv/gls/tb_xcheck.v \
                                   $(GLS_VEC_MACROS) | gls-cells
	@mkdir -p $(@D)
	@echo "compile the vector netlist for the X check (lanes: $(XCHECK_VEC_LANES))"
	@ulimit -v $(GLS_VMEM_KB); /usr/bin/time -v -o $(@D)/iverilog.time \
	  iverilog -g2012 -s tb_xcheck -DXCHECK_TOP=$(VEC_TOP) -o $@ dv/gls/tb_xcheck.v $< \
	  $(XCHECK_VEC_FILES) $(GLS_CELLS) $(GLS_VEC_MACROS) \
	  > $(@D)/build.log 2>&1 || { grep -v '^.*: sorry: ifnone' $(@D)/build.log | head -n 20; exit 1; }

clean:
	rm -rf $(BUILD)
