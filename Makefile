# Yarram-SDA build, lint and test targets

SHELL := /bin/bash
BUILD ?= build
SEED ?= 1

include tools/flow.mk

RTL_F := rtl/yr_engine.f
LINT_TOPS ?= yr_engine
VERILATOR ?= verilator
SLANG ?= slang
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -Irtl/include -O2 -CFLAGS -O1 -j 4

include $(wildcard dv/unit/*/unit.mk)

.PHONY: all lint elab test test-units test-top mutants perf model clean

all: lint elab test

# Lint every shipped build with both front ends
lint:
	@for top in $(LINT_TOPS); do \
	  echo "lint: $$top (verilator)"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(RTL_F) --top-module $$top || exit 1; \
	  echo "lint: $$top (slang)"; \
	  $(SLANG) -Irtl/include -f $(RTL_F) --top $$top -q || exit 1; \
	done
	@echo "lint: PASS"

# Elaborate with the chip rules, no latches, loops or undriven nets; macro models are trusted
MACRO_MODELS := $(filter rtl/macros/%,$(shell cat $(RTL_F)))

elab:
	@mkdir -p $(BUILD)
	@grep -v '^rtl/macros/' $(RTL_F) > $(BUILD)/elab.f
	@for top in $(LINT_TOPS); do \
	  echo "elab: $$top"; \
	  $(call ELAB_RUN,$$top,$(BUILD)/elab.f,$(MACRO_MODELS)) || exit 1; \
	done
	@echo "elab: PASS"

# Unit testbenches: four-state run, random two-state runs and Verilator runs per seed
define unit_rules
.PHONY: test-$(1) test-$(1)-sim test-$(1)-vl
test-$(1): test-$(1)-sim test-$(1)-vl

test-$(1)-sim:
	@mkdir -p $(BUILD)/unit/$(1)
	@echo "unit $(1): simulator, four-state, seed $$(firstword $$($(1)_SEEDS))"
	@$$(call SIM_RUN,dv/unit/$(1)/tb.f,$$($(1)_C),tb_$(1),$$(firstword $$($(1)_SEEDS))) \
	  > $(BUILD)/unit/$(1)/sim4.log 2>&1 || { tail -40 $(BUILD)/unit/$(1)/sim4.log; echo "unit $(1): FAIL"; exit 1; }
	@for s in $$($(1)_SEEDS); do \
	  echo "unit $(1): simulator, random start, seed $$$$s"; \
	  $$(call SIM_RUN_RANDOM,dv/unit/$(1)/tb.f,$$($(1)_C),tb_$(1),$$$$s,$$($(1)_DUT)) \
	    > $(BUILD)/unit/$(1)/sim2_$$$$s.log 2>&1 || { tail -40 $(BUILD)/unit/$(1)/sim2_$$$$s.log; echo "unit $(1): FAIL"; exit 1; }; \
	done

test-$(1)-vl:
	@echo "unit $(1): verilator build"
	@mkdir -p $(BUILD)/unit/$(1)
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) -f dv/unit/$(1)/tb.f $$($(1)_C) --top-module tb_$(1) \
	  -Mdir $(BUILD)/unit/$(1)/vl -o Vtb > $(BUILD)/unit/$(1)/vl_build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/$(1)/vl_build.log; echo "unit $(1): FAIL"; exit 1; }
	@for s in $$($(1)_SEEDS); do \
	  echo "unit $(1): verilator, seed $$$$s"; \
	  $(BUILD)/unit/$(1)/vl/Vtb +verilator+rand+reset+2 +verilator+seed+$$$$s +seed=$$$$s \
	    > $(BUILD)/unit/$(1)/vl_$$$$s.log 2>&1 || { tail -40 $(BUILD)/unit/$(1)/vl_$$$$s.log; echo "unit $(1): FAIL"; exit 1; }; \
	done
	@echo "unit $(1): PASS"
endef
$(foreach u,$(UNITS),$(eval $(call unit_rules,$(u))))

test-units: $(addprefix test-,$(UNITS))

test-top:
	@bash dv/scripts/run_top.sh

# Planted faults, each in a copy of the tree, against the test that must catch it
mutants:
	@bash dv/mutants/run.sh --top

# Start the top level and the planted faults first, since the engine build, the longest cases and
# the proofs of equivalence set the run time
test: test-top mutants test-units

# Measured targets: read-beat share, FORK of 32,768 tokens, fairness of 16 tenants and start latency
PERF_CASES := target_read_beats read_share_fixed_500 read_share_spread_bursts \
  read_share_spread_beats fork_timing fork_latency_500 sched_fairness sched_start_latency \
  sched_two_newcomers sched_fairness_stint0_quantum1 sched_fairness_stint0_quantum2 \
  sched_fairness_stint0_quantum4 sched_fairness_stint0_quantum8 sched_fairness_stint1536_quantum2 \
  sched_fairness_stint1536_quantum4 sched_fairness_stint1536_quantum8

perf:
	@bash dv/scripts/run_top.sh $(foreach c,$(PERF_CASES),dv/tests/cases/$(c).cmd); status=$$?; \
	for c in $(PERF_CASES); do \
	  grep -H "measure:" $(BUILD)/dv/top/run/$$c/sim.log || { echo "perf: $$c printed no figure"; status=1; }; \
	done; exit $$status

model:
	@bash model/run.sh

clean:
	rm -rf $(BUILD)

# Synthesis for ASAP7 at the slow corner, with the constraints that layout reads
SYNTH_TOP ?= yr_engine
SYNTH_THREADS ?= 3
SYNTH_ARRAY_BITS ?= 4096
SYNTH_SDC := syn/yr_engine.sdc
SYNTH_UNITS ?= yr_regs yr_ring_fe yr_cpl yr_seq_table yr_page_alloc yr_count_share yr_fork_cow \
  yr_kv_write yr_tree_mask yr_sched yr_kv_fetch yr_qk_array yr_softmax yr_pv_array yr_axi_wr

.PHONY: synth synth-units

synth:
	@mkdir -p $(BUILD)/syn/$(SYNTH_TOP)
	@echo "synth: $(SYNTH_TOP), $(SYNTH_THREADS) threads"
	@$(call SYN_RUN,$(SYNTH_TOP),$(RTL_F),$(SYNTH_SDC),$(BUILD)/syn/$(SYNTH_TOP),$(SYNTH_THREADS),$(SYNTH_ARRAY_BITS)) \
	  > $(BUILD)/syn/$(SYNTH_TOP)/synth.log 2>&1 \
	  || { tail -20 $(BUILD)/syn/$(SYNTH_TOP)/synth.log; echo "synth: FAIL"; exit 1; }
	@$(call SYN_SUMMARY,$(BUILD)/syn/$(SYNTH_TOP)) | tee $(BUILD)/syn/$(SYNTH_TOP)/summary.txt

# Each unit of the top level alone, from the same script and constraints
synth-units:
	@status=0; for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth SYNTH_TOP=$$unit || status=1; \
	done; exit $$status
