# ============================================================================
# formal.mk : SymbiYosys proofs at small sizes
# ============================================================================
# Included by the top Makefile, which sets BUILD.

BUILD ?= build
SBY   ?= sby

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
FORMAL_JOBS    ?= 4
FORMAL_TIMEOUT ?= 1200
FORMAL_DIR     := dv/formal

# Proofs are FILE or FILE.TASK for dv/formal/FILE.sby, the longest first
FORMAL_PROOFS := vec_abort_bound abort_bound vec_seq_rows vec_row_bound.row vec_writer_region \
                 drain_credit writer_region rd_mux_order vec_row_bound.command vec_writer_reach \
                 vec_out_credit counters vec_read_credit.port_a vec_read_credit.port_b \
                 vec_read_credit_full vec_stats_slots fifo_order.depth3 fifo_order.depth4 \
                 seq_retire vec_stats_fifo

# Known failures still run and are reported, but do not fail the target.
# Each entry is a proof name, with its reason in the known-issues list.
FORMAL_KNOWN_FAIL ?=

FORMAL_RES := $(addprefix $(BUILD)/formal/,$(addsuffix .res,$(FORMAL_PROOFS)))

.PHONY: formal formal-force

formal-force:

# ----------------------------------------------------------------------------
# One proof
# ----------------------------------------------------------------------------
# The proof kind comes from the mode, engine and depth of the .sby file. Any
# result other than PASS, including a time-out, is a failure.
$(BUILD)/formal/%.res: formal-force
	@mkdir -p $(@D)
	@name=$*; file=$${name%%.*}; task=$${name#*.}; [ "$$task" = "$$name" ] && task=; \
	sby_file=$(FORMAL_DIR)/$$file.sby; work=$(CURDIR)/$(@D)/$$name; \
	mode=$$(sed -n 's/^mode[[:space:]]*//p' $$sby_file | head -n 1); \
	depth=$$(sed -n -E 's/^depth[[:space:]]+([0-9]+)[[:space:]]*$$/\1/p' $$sby_file | head -n 1); \
	engine=$$(sed -n '/^\[engines\]/{n;p;}' $$sby_file); \
	case "$$mode/$$engine" in \
	  prove/abc\ pdr*) kind="pdr, unbounded" ;; \
	  prove/*)         kind="k-induction, depth $$depth" ;; \
	  bmc/*)           kind="bounded, depth $$depth" ;; \
	  *)               kind="mode $$mode" ;; \
	esac; \
	start=$$(date +%s); rc=0; \
	(cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$work $$file.sby $$task) \
	  > $(@D)/$$name.log 2>&1 || rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(head -n 1 $$work/status 2>/dev/null | cut -d ' ' -f 1); \
	if [ $$rc -eq 124 ]; then status="FAIL"; kind="$$kind, stopped after $(FORMAL_TIMEOUT) s"; \
	elif [ "$$status" != "PASS" ] || [ $$rc -ne 0 ]; then kind="$$kind, sby $${status:-no status}"; status="FAIL"; fi; \
	printf '%-28s %-5s %-36s %5d s\n' "$$name" "$$status" "$$kind" "$$seconds" > $@; cat $@

# ----------------------------------------------------------------------------
# All proofs
# ----------------------------------------------------------------------------
formal:
	@rm -f $(FORMAL_RES)
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) -k $(FORMAL_RES) > /dev/null 2>&1 || true
	@pass=0; fail=0; bad=0; \
	for res in $(FORMAL_RES); do \
	  name=$$(basename $$res .res); \
	  line=$$(cat $$res 2>/dev/null || printf '%-28s %-5s %s' "$$name" FAIL "no result"); \
	  if echo "$$line" | grep -q '^[^ ]* *PASS '; then \
	    pass=$$((pass + 1)); echo "$$line"; \
	  elif echo " $(FORMAL_KNOWN_FAIL) " | grep -q " $$name "; then \
	    fail=$$((fail + 1)); echo "$$line (known failure)"; \
	  else \
	    fail=$$((fail + 1)); bad=$$((bad + 1)); echo "$$line"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$bad -eq 0
