# Yarram-SDA build, lint and test targets

SHELL := /bin/bash
BUILD ?= build
SEED ?= 1

include tools/flow.mk

RTL_F := rtl/yr_engine.f
LINT_TOPS ?= yr_engine
VERILATOR ?= verilator
SLANG ?= slang
# Build the slow code of each model at -O0, since the coverage points make it slow to compile
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -Irtl/include -O2 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -j 4

# Count lines, branches and cover points in every Verilator run of make test
COVERAGE ?= 1
export COVERAGE
VERILATOR_COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)

include $(wildcard dv/unit/*/unit.mk)

.PHONY: all lint elab test test-units test-top mutants coverage perf soak model formal clean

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
	@rm -f $(BUILD)/unit/$(1)/coverage_*.dat
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(VERILATOR_COVERAGE_FLAGS) -f dv/unit/$(1)/tb.f $$($(1)_C) --top-module tb_$(1) \
	  -Mdir $(BUILD)/unit/$(1)/vl -o Vtb > $(BUILD)/unit/$(1)/vl_build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/$(1)/vl_build.log; echo "unit $(1): FAIL"; exit 1; }
	@for s in $$($(1)_SEEDS); do \
	  echo "unit $(1): verilator, seed $$$$s"; \
	  $(BUILD)/unit/$(1)/vl/Vtb +verilator+rand+reset+2 +verilator+seed+$$$$s +seed=$$$$s \
	    +verilator+coverage+file+$(BUILD)/unit/$(1)/coverage_$$$$s.dat \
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

# Merge the coverage files that make test wrote and judge the figures; every case and seed must
# have written one
COVERAGE_FILES = $(patsubst dv/tests/cases/%.cmd,$(BUILD)/dv/top/run/%/coverage.dat,$(wildcard dv/tests/cases/*.cmd)) \
  $(foreach u,$(UNITS),$(foreach s,$($(u)_SEEDS),$(BUILD)/unit/$(u)/coverage_$(s).dat))

coverage:
	@python3 dv/scripts/coverage_report.py --out $(BUILD)/coverage \
	  --exclusions dv/tests/coverage_exclusions.txt $(COVERAGE_FILES)

# Measured targets: read-beat share, FORK of 32,768 tokens, fairness of 16 tenants and start latency
# The fairness cases at other STINT and QUANTUM settings run only here, from dv/tests/cases/perf
PERF_CASES := target_read_beats read_share_fixed_500 read_share_spread_bursts \
  read_share_spread_beats fork_timing fork_latency_500 fork_latency_quiet sched_fairness \
  sched_start_latency sched_start_cold_table sched_two_newcomers sched_fill_newcomer \
  sched_one_node_newcomer \
  sched_fairness_stint0_quantum1 sched_fairness_stint0_quantum2 sched_fairness_stint0_quantum4 \
  sched_fairness_stint0_quantum8 \
  sched_fairness_stint1536_quantum2 sched_fairness_stint1536_quantum4 \
  sched_fairness_stint1536_quantum8
PERF_FILES = $(foreach c,$(PERF_CASES),$(firstword $(wildcard dv/tests/cases/$(c).cmd dv/tests/cases/perf/$(c).cmd) \
  dv/tests/cases/$(c).cmd))

perf:
	@bash dv/scripts/run_top.sh $(PERF_FILES); status=$$?; \
	for c in $(PERF_CASES); do \
	  grep -H "measure:" $(BUILD)/dv/top/run/$$c/sim.log || { echo "perf: $$c printed no figure"; status=1; }; \
	done; exit $$status

# Random generators on seeds that CI does not run, SOAK_SEEDS of each (outside CI)
soak:
	@bash dv/scripts/soak.sh

model:
	@bash model/run.sh

# Proofs of the unit properties with SymbiYosys, each under its own time limit
FORMAL_JOBS ?= 4
FORMAL_LIMIT ?= 520

formal:
	@python3 formal/run.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) --limit $(FORMAL_LIMIT)

clean:
	rm -rf $(BUILD)

# Synthesis for ASAP7 at the slow corner, with the constraints that layout reads
SYNTH_TOP ?= yr_engine
SYNTH_THREADS ?= 3
SYNTH_ARRAY_BITS ?= 4096
SYNTH_SDC := syn/yr_engine.sdc
SYNTH_DIR ?= $(BUILD)/syn/$(SYNTH_TOP)
SYNTH_PARAMS ?=
SYNTH_UNITS ?= yr_regs yr_ring_fe yr_cpl yr_seq_table yr_page_alloc yr_count_share yr_fork_cow \
  yr_kv_write yr_tree_mask yr_sched yr_kv_fetch yr_qk_array yr_softmax yr_pv_array yr_axi_wr

.PHONY: synth synth-units

synth:
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: $(SYNTH_TOP), $(SYNTH_THREADS) threads"
	@$(call SYN_RUN,$(SYNTH_TOP),$(RTL_F),$(SYNTH_SDC),$(SYNTH_DIR),$(SYNTH_THREADS),$(SYNTH_ARRAY_BITS),$(SYNTH_DEFINES),$(SYNTH_PARAMS)) \
	  > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/synth.log; echo "synth: FAIL"; exit 1; }
	@set -o pipefail; $(call SYN_SUMMARY,$(SYNTH_DIR)) | tee $(SYNTH_DIR)/summary.txt

# Each unit of the top level alone, from the same script and constraints
synth-units:
	@status=0; for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth SYNTH_TOP=$$unit || status=1; \
	done; exit $$status

# Layout for ASAP7, outside CI: synthesis, place and route, the report check, equivalence and the
# reset check of the routed netlist, one unit at a time. The units in PNR_REDUCED_UNITS are built at
# the reduced sizes of yr_pkg (define YR_REDUCED), the others at full size. A layout of a module at
# other parameters than its defaults has a name of its own, which PNR_MODULE_ and PNR_PARAMS_ map to
# the module and its parameters.
PNR_UNITS := yr_cpl yr_axi_wr yr_count_share yr_tree_mask yr_kv_write yr_ring_fe yr_regs yr_fork_cow \
  yr_softmax yr_kv_fetch yr_seq_table yr_page_alloc yr_sched yr_qk_array_lane yr_pv_array_lane \
  yr_adder_tree_4 yr_adder_tree_128 yr_qk_array_16 yr_pv_array_8
PNR_REDUCED_UNITS := yr_seq_table yr_page_alloc yr_sched
PNR_TOP ?= yr_cpl
PNR_CORES ?= 2
PNR_DIR = $(BUILD)/pnr/$(PNR_TOP)
PNR_FINAL = $(PNR_DIR)/results/asap7/$(PNR_TOP)/base/6_final.v
PNR_DEFINES = $(if $(filter $(PNR_TOP),$(PNR_REDUCED_UNITS)),YR_REDUCED)

# Adder tree of the QK array, at its own 128 inputs and at 4, the fewest with a stage of adders fed
# by adders
PNR_MODULE_yr_adder_tree_4 := yr_adder_tree
PNR_PARAMS_yr_adder_tree_4 := INPUTS=4 SATURATE=1
PNR_MODULE_yr_adder_tree_128 := yr_adder_tree
PNR_PARAMS_yr_adder_tree_128 := INPUTS=128 SATURATE=1
# Whole arrays at fewer lanes. Each keeps the product's RAM macro for its context rows: a 16-lane Q
# row and an 8-lane accumulator row each fill one fakeram7_64x256 tile, as the full rows fill eight
# and sixteen.
PNR_MODULE_yr_qk_array_16 := yr_qk_array
PNR_PARAMS_yr_qk_array_16 := LANES=16
PNR_MODULE_yr_pv_array_8 := yr_pv_array
PNR_PARAMS_yr_pv_array_8 := LANES=8
PNR_MODULE = $(or $(PNR_MODULE_$(PNR_TOP)),$(PNR_TOP))
PNR_PARAMS = $(PNR_PARAMS_$(PNR_TOP))

.PHONY: pnr pnr-unit pnr-x-start test-reduced

pnr:
	@failed=""; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_TOP=$$unit || failed="$$failed $$unit"; \
	done; \
	echo "pnr: all $(words $(PNR_UNITS)) units"; \
	python3 syn/check_layout.py $(addprefix $(BUILD)/pnr/,$(PNR_UNITS)) || failed="$$failed (report check)"; \
	if [ -z "$$failed" ]; then echo "pnr: PASS"; else echo "pnr: FAIL:$$failed"; exit 1; fi

pnr-unit:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME names no flow"; exit 1; }
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)
	@echo "pnr: $(PNR_TOP), $(if $(PNR_DEFINES),reduced,full) sizes$(if $(PNR_PARAMS), ($(PNR_MODULE) $(PNR_PARAMS)))"
	@$(MAKE) --no-print-directory synth SYNTH_TOP=$(PNR_MODULE) SYNTH_THREADS=$(PNR_CORES) \
	  SYNTH_DIR=$(PNR_DIR)/syn SYNTH_DEFINES="$(PNR_DEFINES)" SYNTH_PARAMS="$(PNR_PARAMS)"
	@echo "pnr: $(PNR_TOP), place and route on $(PNR_CORES) cores"
	@$(call PNR_RUN,$(CURDIR)/syn/config.mk,$(abspath $(PNR_DIR)),$(PNR_MODULE),$(abspath $(PNR_DIR)/syn/$(PNR_MODULE).v),$(PNR_CORES),$(PNR_TOP)) \
	  > $(PNR_DIR)/flow.log 2>&1 || { tail -20 $(PNR_DIR)/flow.log; echo "pnr: $(PNR_TOP): FAIL"; exit 1; }
	@echo "pnr: $(PNR_TOP), report check"
	@status=0; python3 syn/check_layout.py $(PNR_DIR) || status=1; \
	$(call EQUIV_RUN,$(PNR_MODULE),$(RTL_F),$(PNR_FINAL),$(PNR_DIR)/syn/stages,$(PNR_DIR)/equiv,$(PNR_DEFINES),$(PNR_PARAMS)) \
	  || status=1; \
	$(MAKE) --no-print-directory pnr-x-start PNR_TOP=$(PNR_TOP) || status=1; \
	if [ $$status -eq 0 ]; then echo "pnr: $(PNR_TOP): PASS"; else echo "pnr: $(PNR_TOP): FAIL"; fi; \
	exit $$status

# Routed netlist from unknown values: every control output known after reset
X_START_NETLIST = $(PNR_FINAL)
X_START_TOP = $(PNR_MODULE)
X_START_DIR = $(PNR_DIR)/x_start
X_START_CYCLES = 32
X_START_THREADS = 1

pnr-x-start:
	@mkdir -p $(X_START_DIR)
	@python3 syn/x_start_tb.py $(X_START_NETLIST) $(X_START_TOP) $(X_START_DIR)/tb_x_start.sv $(X_START_CYCLES)
	@{ ls $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v; \
	  echo $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v; \
	  grep '^rtl/macros/' $(RTL_F); \
	  echo $(X_START_NETLIST); \
	  echo $(X_START_DIR)/tb_x_start.sv; } > $(X_START_DIR)/files.f
	@/usr/bin/time -f "x_start: %e s wall, %M kB peak" \
	  $(call GATE_SIM_RUN,$(X_START_DIR)/files.f,tb_x_start,1,$(X_START_THREADS)) > $(X_START_DIR)/sim.log 2>&1 \
	  || { tail -20 $(X_START_DIR)/sim.log; echo "x_start: $(X_START_TOP): FAIL"; exit 1; }
	@grep "^x_start: PASS" $(X_START_DIR)/sim.log || { echo "x_start: $(X_START_TOP): FAIL"; exit 1; }
	@grep "x_start:.*wall" $(X_START_DIR)/sim.log

# Synthesized yr_engine at the reduced sizes from unknown values. Synthesis needs about 11 GB.
ENGINE_REDUCED_DIR = $(BUILD)/syn/yr_engine_reduced

.PHONY: synth-x-start

synth-x-start:
	@$(MAKE) --no-print-directory synth SYNTH_TOP=yr_engine SYNTH_DEFINES=YR_REDUCED \
	  SYNTH_DIR=$(ENGINE_REDUCED_DIR)
	@$(MAKE) --no-print-directory pnr-x-start X_START_NETLIST=$(ENGINE_REDUCED_DIR)/yr_engine.v \
	  X_START_TOP=yr_engine X_START_DIR=$(ENGINE_REDUCED_DIR)/x_start X_START_CYCLES=300 X_START_THREADS=2

# Unit testbenches of the reduced units at the reduced sizes, in the simulator
REDUCED_TESTS := seq_table page_alloc sched

test-reduced:
	@for unit in $(REDUCED_TESTS); do \
	  mkdir -p $(BUILD)/reduced/$$unit; \
	  { echo "+define+YR_REDUCED"; cat dv/unit/$$unit/tb.f; } > $(BUILD)/reduced/$$unit/tb.f; \
	done
	@for unit in $(REDUCED_TESTS); do \
	  for seed in 1 2 3; do \
	    echo "reduced $$unit: simulator, four-state, seed $$seed"; \
	    $(call SIM_RUN,$(BUILD)/reduced/$$unit/tb.f,,tb_$$unit,$$seed) > $(BUILD)/reduced/$$unit/sim4_$$seed.log 2>&1 \
	      || { tail -20 $(BUILD)/reduced/$$unit/sim4_$$seed.log; echo "reduced $$unit: FAIL"; exit 1; }; \
	    echo "reduced $$unit: simulator, random start, seed $$seed"; \
	    $(call SIM_RUN_RANDOM,$(BUILD)/reduced/$$unit/tb.f,,tb_$$unit,$$seed,yr_$$unit) > $(BUILD)/reduced/$$unit/sim2_$$seed.log 2>&1 \
	      || { tail -20 $(BUILD)/reduced/$$unit/sim2_$$seed.log; echo "reduced $$unit: FAIL"; exit 1; }; \
	  done; \
	done
	@echo "reduced: PASS"

# Top-level case on the synthesized control units at full size, with the arrays, softmax and
# floating-point datapath in RTL (outside CI)
GLS_UNITS ?= yr_regs yr_ring_fe yr_cpl yr_axi_wr yr_count_share yr_tree_mask yr_fork_cow yr_kv_write \
  yr_seq_table yr_page_alloc yr_kv_fetch yr_sched
GLS_CASE ?= dv/tests/cases/two_tenant_step.cmd
GLS_DIR = $(BUILD)/gls
GLS_RUN_DIR ?= $(GLS_DIR)/top
GLS_THREADS ?= 3
GLS_JOBS ?= 2
GLS_FREE_GB ?= 4
GLS_SYN_FREE_GB ?= $(GLS_FREE_GB)
GLS_NETLISTS = $(foreach unit,$(GLS_UNITS),$(GLS_DIR)/netlist/$(unit).v)
RTL_SOURCES := $(filter-out +%,$(shell cat $(RTL_F))) $(wildcard rtl/include/*.svh)

.PHONY: gls-top gls-netlists
.SECONDARY: $(foreach unit,$(GLS_UNITS),$(GLS_DIR)/syn/$(unit).time)

gls-netlists: $(GLS_NETLISTS)

# Synthesize one unit, refusing to start where the machine lacks the memory. The time file marks a
# finished run.
$(GLS_DIR)/syn/%.time: $(RTL_SOURCES) $(SYNTH_SDC)
	@free_gb=$$(awk '/MemAvailable/ { print int($$2 / 1048576) }' /proc/meminfo); \
	if [ $$free_gb -lt $(GLS_SYN_FREE_GB) ]; then \
	  echo "gls: $* not synthesized, $$free_gb GB available, $(GLS_SYN_FREE_GB) GB needed"; exit 1; fi
	@mkdir -p $(@D)
	@/usr/bin/time -f "gls: $* synthesized in %e s wall, %U s user, %M kB peak" -o $@.part \
	  $(MAKE) --no-print-directory synth SYNTH_TOP=$* SYNTH_THREADS=$(GLS_THREADS) SYNTH_DIR=$(GLS_DIR)/syn/$* \
	  SYNTH_DEFINES= || { cat $@.part; exit 1; }
	@cat $@.part
	@mv $@.part $@

$(GLS_DIR)/netlist/%.v: $(GLS_DIR)/syn/%.time syn/gls_netlist.py
	@mkdir -p $(@D)
	@python3 syn/gls_netlist.py $* rtl/core/$*.sv $(GLS_DIR)/syn/$*/$*.v $@

# Build the harness on the netlists and run the case through the top-level runner
GLS_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v))

gls-top: gls-netlists
	@test -n "$(GLS_CELLS)" || { echo "gls: no ASAP7 cell models under FLOW_HOME"; exit 1; }
	@for unit in $(GLS_UNITS); do \
	  grep -qx "rtl/core/$$unit.sv" $(RTL_F) || { echo "gls: $$unit is not a file of $(RTL_F)"; exit 1; }; \
	done
	@{ printf '%s\n' $(GLS_CELLS); \
	  grep -vx $(foreach unit,$(GLS_UNITS),-e rtl/core/$(unit).sv) $(RTL_F); \
	  printf '%s\n' $(GLS_NETLISTS); } > $(GLS_RUN_DIR).f
	@free_gb=$$(awk '/MemAvailable/ { print int($$2 / 1048576) }' /proc/meminfo); \
	if [ $$free_gb -lt $(GLS_FREE_GB) ]; then \
	  echo "gls: harness not built, $$free_gb GB available, $(GLS_FREE_GB) GB needed"; exit 1; fi
	@echo "gls: netlists of $(GLS_UNITS), every other unit in RTL"
	@rm -rf $(GLS_RUN_DIR)
	@TOP_BUILD=$(GLS_RUN_DIR) ENGINE_F=$(GLS_RUN_DIR).f ENGINE_BUILDER="$(HARNESS_BUILDER)" COVERAGE=0 \
	  JOBS=$(GLS_JOBS) bash dv/scripts/run_top.sh $(GLS_CASE); status=$$?; \
	for file in $(GLS_RUN_DIR)/run/*/time.txt; do \
	  [ -f $$file ] && echo "gls: $$(basename $$(dirname $$file)) ran in $$(cat $$file)"; \
	done; exit $$status

# The same case with one datapath unit at a time as a netlist, every other unit in RTL, since the
# harness build on all three at once needs more memory than a shared machine has. A run starts only
# where its synthesis and its harness build fit the free memory with 4 GB to spare.
GLS_DATAPATH_UNITS ?= yr_softmax yr_qk_array yr_pv_array
GLS_SYN_FREE_GB_yr_softmax := 5
GLS_FREE_GB_yr_softmax := 6
GLS_SYN_FREE_GB_yr_qk_array := 10
GLS_FREE_GB_yr_qk_array := 11
GLS_SYN_FREE_GB_yr_pv_array := 10
GLS_FREE_GB_yr_pv_array := 14

.PHONY: gls-datapath

gls-datapath:
	@status=0; \
	$(foreach unit,$(GLS_DATAPATH_UNITS),echo "gls: run of $(unit)"; \
	  $(MAKE) --no-print-directory gls-top GLS_UNITS=$(unit) GLS_RUN_DIR=$(GLS_DIR)/$(unit) \
	    GLS_SYN_FREE_GB=$(GLS_SYN_FREE_GB_$(unit)) GLS_FREE_GB=$(GLS_FREE_GB_$(unit)) \
	    || { echo "gls: run of $(unit) FAIL"; status=1; };) \
	if [ $$status -eq 0 ]; then echo "gls: PASS"; else echo "gls: FAIL"; fi; exit $$status

# The same case on the whole engine's netlist at full size, from make synth. The harness and the
# reference model take the product's sizes, so the reduced netlist of make synth-x-start cannot
# run it. The harness build has passed 16 GB, so it is refused below 20 GB of free memory.
GLS_ENGINE_NETLIST ?= $(BUILD)/syn/yr_engine/yr_engine.v
GLS_ENGINE_FREE_GB ?= 20

.PHONY: gls-engine

gls-engine:
	@test -n "$(GLS_CELLS)" || { echo "gls: no ASAP7 cell models under FLOW_HOME"; exit 1; }
	@test -f $(GLS_ENGINE_NETLIST) || { echo "gls: no netlist $(GLS_ENGINE_NETLIST), run make synth"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@{ printf '%s\n' $(GLS_CELLS); grep '^rtl/macros/' $(RTL_F); echo $(GLS_ENGINE_NETLIST); } > $(GLS_DIR)/engine_whole.f
	@free_gb=$$(awk '/MemAvailable/ { print int($$2 / 1048576) }' /proc/meminfo); \
	if [ $$free_gb -lt $(GLS_ENGINE_FREE_GB) ]; then \
	  echo "gls: harness not built, $$free_gb GB available, $(GLS_ENGINE_FREE_GB) GB needed"; exit 1; fi
	@echo "gls: the whole engine's netlist, $(GLS_ENGINE_NETLIST)"
	@rm -rf $(GLS_DIR)/whole
	@TOP_BUILD=$(GLS_DIR)/whole ENGINE_F=$(GLS_DIR)/engine_whole.f ENGINE_BUILDER="$(HARNESS_BUILDER)" COVERAGE=0 \
	  JOBS=$(GLS_JOBS) bash dv/scripts/run_top.sh $(GLS_CASE); status=$$?; \
	for file in $(GLS_DIR)/whole/run/*/time.txt; do \
	  [ -f $$file ] && echo "gls: $$(basename $$(dirname $$file)) ran in $$(cat $$file)"; \
	done; exit $$status
