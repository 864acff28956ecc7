# Layout settings of yr_engine and its units for ASAP7

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PROJECT_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

# Top module of this layout, yr_engine or one of its units, and the name of the layout, which
# differs from the module's where the module is laid out at other parameters
YR_TOP ?= yr_engine
YR_LAYOUT ?= $(YR_TOP)

export DESIGN_NAME = $(YR_TOP)
export DESIGN_NICKNAME = $(YR_LAYOUT)
export PLATFORM = asap7

# Netlist of make synth, and the constraints it was built for
export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/syn/$(YR_TOP)/$(YR_TOP).v
export SDC_FILE = $(SYN_DIR)/yr_engine.sdc

# RAM macros that the wrappers can place, as the file list names their models
YR_MACROS = $(basename $(notdir $(filter rtl/macros/%,$(shell cat $(PROJECT_DIR)/rtl/yr_engine.f))))
export ADDITIONAL_LEFS = $(foreach m,$(YR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(YR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = $(or $(HALO_$(YR_LAYOUT)),2 2)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan. Most units have far more port bits than their cells need perimeter for, so their
# utilization is set low enough for the pin placer to find a slot for every bit.
UTILIZATION_yr_cpl = 12
UTILIZATION_yr_axi_wr = 13
UTILIZATION_yr_count_share = 25
UTILIZATION_yr_ring_fe = 6
UTILIZATION_yr_regs = 10
UTILIZATION_yr_sched = 14
UTILIZATION_yr_pv_array_8 = 30
export CORE_UTILIZATION ?= $(or $(UTILIZATION_$(YR_LAYOUT)),40)
export PLACE_DENSITY ?= 0.60

# Give the pin edges of the register-file macros of yr_fork_cow more room. At 40% and a 2 um halo
# the router ended with 693 violations on M4 along those edges, many of them on the nets of the
# tie cells that drive constant macro pins.
UTILIZATION_yr_fork_cow = 25
HALO_yr_fork_cow = 6 6

# Place the register files of yr_fork_cow by hand, in back-to-back pairs with their pin edges facing
# open rows. The macro placer set two pin edges face to face 12.6 um apart, and the router ended
# with 314 violations on M4 where it dropped vias into the pins of one of them.
MACRO_TCL_yr_fork_cow = $(SYN_DIR)/fork_cow_macros.tcl
ifneq ($(MACRO_TCL_$(YR_LAYOUT)),)
export MACRO_PLACEMENT_TCL = $(MACRO_TCL_$(YR_LAYOUT))
endif

# Repair hold in yr_sched to 30 ps on the estimates, and let hold repair add up to as many buffers
# as the unit has cells. With no margin the routed layout missed hold by 20.7 ps at WC, and with the
# margin alone repair stopped at its cap of 20% with hold 134 ps short after the clock tree. The
# port clock takes its early latency from BC and its late one from WC, which differ by about 250 ps
# on this die, so port paths need far more padding than a neighbour's tree would ask.
HOLD_MARGIN_yr_sched = 30
HOLD_BUFFERS_yr_sched = 100

# Repair hold in yr_kv_write to 20 ps on the estimates. With no margin the routed layout missed
# hold at BC by 1.2 ps, on a register that drives a RAM macro's write data through one inverter.
HOLD_MARGIN_yr_kv_write = 20
export HOLD_SLACK_MARGIN ?= $(HOLD_MARGIN_$(YR_LAYOUT))
ifneq ($(HOLD_BUFFERS_$(YR_LAYOUT)),)
export HOLD_BUFFER_PERCENT = $(HOLD_BUFFERS_$(YR_LAYOUT))
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/hold_buffers.tcl
endif

# Time recovery and removal at the reset pins from the clock tree on (and take the larger hold
# buffer cap there too, where a unit has one)
export PRE_CTS_TCL = $(SYN_DIR)/reset_checks.tcl

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Time data pins only until global placement
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/data_pins_only.tcl
export PRE_MACRO_PLACE_TCL = $(SYN_DIR)/data_pins_only.tcl
export PRE_IO_PLACEMENT_TCL = $(SYN_DIR)/data_pins_only.tcl

# Figures of the finished layout at each corner
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/report_layout.tcl
