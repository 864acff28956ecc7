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

# Planted faults, each in a copy of the tree, against the unit testbench that must catch it
mutants:
	@bash dv/mutants/run.sh

test: test-units test-top mutants

# Measured targets: read-beat share, FORK of 32,768 tokens, fairness of 16 tenants and start latency
PERF_CASES := target_read_beats fork_timing sched_fairness sched_start_latency

perf:
	@bash dv/scripts/run_top.sh $(foreach c,$(PERF_CASES),dv/tests/cases/$(c).cmd); status=$$?; \
	for c in $(PERF_CASES); do \
	  grep -h "measure:" $(BUILD)/dv/top/run/$$c/sim.log || { echo "perf: $$c printed no figure"; status=1; }; \
	done; exit $$status

model:
	@bash model/run.sh

clean:
	rm -rf $(BUILD)
