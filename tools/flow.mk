# Simulator, synthesis and equivalence commands of the team flow

SIM_VERSION_CMD := poppy --version
SYN_VERSION_CMD := gatesyn --version

# $(1) file list, $(2) C files, $(3) top, $(4) seed
SIM_RUN = poppy sim -f $(1) $(2) --top $(3) --seed $(4) +seed=$(4) --stop-after-errors 50

# $(1) file list, $(2) C files, $(3) top, $(4) seed, $(5) module started from random state
SIM_RUN_RANDOM = poppy sim -f $(1) $(2) --top $(3) --seed $(4) +seed=$(4) --stop-after-errors 50 \
  --two-state=random:$(4) --two-state-module $(5)

# $(1) top, $(2) file list, $(3) trusted macro models
ELAB_RUN = gatesyn lint --top $(1) --rules chip --no-latches $(foreach m,$(3),--ours $(m)) -f $(2)

# $(1) top, $(2) file list, $(3) constraints, $(4) output folder, $(5) threads, $(6) largest array built from flops,
# $(7) defines, $(8) parameters of the top as NAME=VALUE
SYN_RUN = TMPDIR=/tmp gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(5) $(6) "$(7)" "$(8)"

# $(1) output folder of one run
SYN_SUMMARY = bash tools/synth_summary.sh $(1)

# $(1) file list with cell models, $(2) top, $(3) seed, $(4) threads (1 if empty). Four states with
# the cells' specify blocks off
GATE_SIM_RUN = poppy sim -nospecify -f $(1) --top $(2) --seed $(3) --stop-after-errors 50 \
  --threads $(or $(4),1) --build-threads $(or $(4),1)

# $(1) layout config, $(2) work folder, $(3) top, $(4) netlist, $(5) cores, $(6) name of the layout. The
# virtual clock of the port delays follows the arrival of the clock tree at the registers.
PNR_RUN = MAKEFLAGS= OPENROAD_EXE=/usr/local/bin/laypnr make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) \
  WORK_HOME=$(2) YR_TOP=$(3) YR_LAYOUT=$(6) SYNTH_NETLIST_FILES=$(4) NUM_CORES=$(5) \
  POST_FLOORPLAN_TCL=$(CURDIR)/tools/follow_clocks.tcl

# $(1) top, $(2) file list, $(3) netlist, $(4) synthesis stage files, $(5) work folder, $(6) defines,
# $(7) parameters of the top as NAME=VALUE
EQUIV_RUN = FLOW_HOME=$(FLOW_HOME) bash tools/equiv.sh $(1) $(2) $(3) $(4) $(5) "$(6)" 2 "$(7)"

# Builder of the C++ top-level harness on the control units' netlists. It takes Verilator's options.
HARNESS_BUILDER := poppy verilate
