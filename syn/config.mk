# OpenROAD flow configuration for wtn_top on ASAP7
#
# WTN_SIZE selects the build: full (make synth) or pnr, two banks of 512 sets
# and a 16-entry overflow store (make pnr), since the full array is far too
# large to route here. The pnr size also takes 512 VRFs, because the default
# table is swept by set number and a VRF must fit in a set index.

# WTN_UNIT names one unit of wtn_top (wtn_cmp, say) to build on its own. make
# synth maps and times the whole design at full size, and with SYNTH_UNITS it
# times the units named there alone. make pnr lays out each unit alone at the
# pnr size, because the whole pnr size synthesizes to over 100,000 cells,
# which do not route here in useful time.

export WTN_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)
export WTN_SIZE ?= full
export WTN_UNIT ?=

export PLATFORM        = asap7
export DESIGN_NAME     = $(if $(WTN_UNIT),$(WTN_UNIT),wtn_top)
export DESIGN_NICKNAME = wtn
export FLOW_VARIANT    = $(WTN_SIZE)$(if $(WTN_UNIT),_$(WTN_UNIT))

# Sources
export VERILOG_FILES = $(addprefix $(WTN_ROOT)/, \
  $(filter %.v %.sv,$(shell cat $(WTN_ROOT)/rtl/wtn.f)))
export VERILOG_INCLUDE_DIRS = $(WTN_ROOT)/rtl
export VERILOG_DEFINES      = -DWTN_ASAP7_MACROS
export SDC_FILE             = $(WTN_ROOT)/syn/constraint.sdc

ifeq ($(WTN_SIZE),pnr)
export VERILOG_TOP_PARAMS = NUM_BANKS 2 SET_BITS 9 VRF_BITS 9 OVF_DEPTH 16 ACL_OVF_DEPTH 4
endif

# Synthesis
#
# The design is read by the Yosys Verilog frontend and kept hierarchical, so
# every distinct module (one bank, one compare slice, one overflow entry) is
# mapped once. The slang frontend elaborates every instance into a module of
# its own, and the full size then needs more memory than the machine has.
export SYNTH_HIERARCHICAL = 1
export SYNTH_ARGS         = -noabc

# The adder map would replace our adders with the platform's ripple cells.
export ADDER_MAP_FILE :=

# SRAM macros
MACROS = fakeram7_256x256 fakeram7_256x32 fakeram7_64x28
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# The units that carry the ACL key and the register fields beside the route
# fields have more ports than a 40% core has pin positions on its edge, so
# they get a larger core
PIN_BOUND_UNITS         = wtn_slot_pipe wtn_csr wtn_del
export CORE_UTILIZATION = $(if $(filter $(PIN_BOUND_UNITS),$(WTN_UNIT)),24,40)
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 2 2

# The macro placer faces the pin edges of wtn_bank's macros across one
# narrow channel, so that unit gets a placement of its own
export MACRO_PLACEMENT_TCL = $(if $(filter wtn_bank,$(WTN_UNIT)),$(WTN_ROOT)/syn/macros_wtn_bank.tcl)

# The macros of wtn_arb (default table) and wtn_bank (rows) hang on a clock
# tree of their own, later than the flops whose clock pins time their inputs,
# so hold repair there aims 20 ps past zero to survive the routed parasitics.
# A larger margin makes the repair buffer every write data pin of the bank
# macros and stop at the flow's buffer limit.
ifneq ($(filter wtn_arb wtn_bank,$(WTN_UNIT)),)
export HOLD_SLACK_MARGIN = 20
endif

# Slack per corner, routed nets and the router's DRC count for make pnr
export POST_FINAL_REPORT_TCL = $(WTN_ROOT)/syn/pnr_signoff.tcl
