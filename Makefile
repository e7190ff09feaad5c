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
	@echo "gls       DIM 8 netlist from make synth in one top-level test (outside CI)"
	@echo "xcheck    DIM 8 netlist from X in Icarus, control outputs known after reset (outside CI)"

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
GLS_DIM     := 8
GLS_NETLIST := $(BUILD)/syn/results/asap7/cmx_dim$(GLS_DIM)/base/1_2_yosys.v
GLS_TESTS   := gls_gemm
ASAP7_CELLS  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS    = $(wildcard $(ASAP7_CELLS)/asap7sc7p5t_*RVT*.v) $(ASAP7_CELLS)/empty.v
GLS_MACROS   = $(filter rtl/cmx_regfile_model.sv rtl/fakeregfile_%,$(RTL_SRC))
GLS_SEQ      = dv/gls/asap7_seq.v
GLS_COPIES  := 16
GLS_LIBRARY := $(BUILD)/gls/cells.v
GLS_SPREAD  := $(BUILD)/gls/netlist.v
RES_GLS     := $(addprefix $(BUILD)/gls/results/,$(addsuffix .res,$(GLS_TESTS)))

# Netlist build flags: no coverage, and the C++ model is compiled in a
# separate step at lower optimization to keep its compile short
GLS_VFLAGS   = $(subst --binary,--main --exe,$(subst -O2 ,,$(filter-out $(COV_FLAGS),$(TB_VFLAGS)))) \
               -Wno-PINNOTFOUND -Wno-SPECIFYIGN -DGLS -GDim=$(GLS_DIM)
GLS_CXXOPT   = OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

.PHONY: gls-cells

synth:
	SYNTH_TOPS="$(SYNTH_TOPS)" scripts/flow.sh synth $(BUILD)/syn

pnr:
	scripts/flow.sh pnr $(BUILD)/pnr

gls: $(RES_GLS)
	$(call tb_summary,$^)

xcheck: $(BUILD)/xcheck/tb_xcheck.vvp
	@vvp -n $< > $(BUILD)/xcheck/xcheck.log 2>&1 || { tail -n 5 $(BUILD)/xcheck/xcheck.log; exit 1; }
	@grep -E '^(PASS|FAIL)' $(BUILD)/xcheck/xcheck.log | head -n 20
	@grep -q '^PASS' $(BUILD)/xcheck/xcheck.log && ! grep -q '^FAIL' $(BUILD)/xcheck/xcheck.log

$(GLS_NETLIST):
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
# netlist instantiates are copied.
$(GLS_LIBRARY): $(GLS_NETLIST) $(GLS_SEQ) | gls-cells
	@mkdir -p $(@D)
	@awk 'FNR == NR { if ($$0 ~ /^  [A-Za-z0-9]+_ASAP7_75t_R /) used[$$1] = 1; next } \
	      FILENAME == seq && /^module / { own[$$2] = 1 } \
	      /^module / { keep = $$2 !~ /_ASAP7_75t_R$$/ || (($$2 in used) && (FILENAME == seq || !($$2 in own))) } \
	      keep { print } \
	      /^endmodule/ { keep = 1 }' keep=1 seq=$(GLS_SEQ) $< $(GLS_SEQ) $(GLS_CELLS) > $(@D)/cells_used.v
	@! grep -nE '^\s+altos_(dff|latch)' $(@D)/cells_used.v || \
	  { echo "a sequential cell of the netlist has no model in $(GLS_SEQ)"; exit 1; }
	@for copy in $$(seq 0 $$(($(GLS_COPIES) - 1))); do \
	  sed -e "s/\([A-Za-z0-9]*_ASAP7_75t_R\)\b/\1_$$copy/g" \
	      -e "s/^\(\s*\)reg notifier;/\1wire notifier = 1'b0;/" $(@D)/cells_used.v; \
	done > $@

$(GLS_SPREAD): $(GLS_NETLIST)
	@mkdir -p $(@D)
	@awk -v copies=$(GLS_COPIES) \
	  '/^  [A-Za-z0-9]+_ASAP7_75t_R / { sub(/_ASAP7_75t_R /, "_ASAP7_75t_R_" (count++ % copies) " ") } { print }' \
	  $< > $@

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

$(BUILD)/xcheck/tb_xcheck.vvp: $(GLS_NETLIST) dv/gls/tb_xcheck.v | gls-cells
	@mkdir -p $(@D)
	@iverilog -g2012 -s tb_xcheck -o $@ dv/gls/tb_xcheck.v $(GLS_NETLIST) $(GLS_CELLS) $(GLS_MACROS) \
	  > $(@D)/build.log 2>&1 || { grep -v '^.*: sorry: ifnone' $(@D)/build.log | head -n 20; exit 1; }

clean:
	rm -rf $(BUILD)
