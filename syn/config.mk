# OpenROAD flow configuration on ASAP7, of a whole build (WKL_TOP) or of one layout unit of the hybrid build (WKL_UNIT)

WKL_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)
WKL_TOP ?= wkl_lbist_insys
WKL_FILELIST_wkl_lbist_insys := rtl/wkl_insys.f
WKL_FILELIST_wkl_lbist_hybrid := rtl/wkl_hybrid.f

# Layout units
WKL_UNIT ?=
WKL_UNIT_TOP_occ := wkl_occ
WKL_UNIT_TOP_tap := wkl_pnr_tap
WKL_UNIT_TOP_slice := wkl_pnr_slice
WKL_UNIT_TOP_slice_shared := wkl_pnr_slice
WKL_UNIT_TOP_seq := wkl_seq
WKL_UNIT_TOP_regs := wkl_pnr_regs
WKL_UNIT_TOP_cmp := wkl_cmp
WKL_UNIT_TOP_stimulus := wkl_pnr_stimulus
WKL_UNIT_TOP_quiesce := wkl_pnr_quiesce
WKL_UNIT_TOP_tester_io := wkl_tester_io
WKL_UNIT_TOP_collar := wkl_pnr_collar
WKL_UNIT_TOP_mbist := wkl_mbist
WKL_UNIT_TOP_fetch := wkl_fetch

# The collar is placed by the integrator outside both builds, so its unit reads
# the collar's own file list and wrapper only.
WKL_UNIT_FILELIST_collar := rtl/wkl_mbist_collar.f
WKL_UNIT_FILES_collar := syn/pnr/wkl_pnr_collar.sv

# The collar at any other size, for the netlist simulations, with its parameters in
# WKL_COLLAR_PARAMS as name and value pairs
WKL_UNIT_TOP_collar_sized := wkl_mbist_collar
WKL_UNIT_FILELIST_collar_sized := rtl/wkl_mbist_collar.f
WKL_UNIT_PARAMS_collar_sized = $(WKL_COLLAR_PARAMS)

# The shared partition's slice is the same wrapper around the 64-chain compactor
WKL_UNIT_PARAMS_slice_shared := SHARED 1

ifneq ($(WKL_UNIT),)
  ifeq ($(WKL_UNIT_TOP_$(WKL_UNIT)),)
    $(error WKL_UNIT '$(WKL_UNIT)' is not a layout unit)
  endif
  ifeq ($(WKL_UNIT)$(WKL_COLLAR_PARAMS),collar_sized)
    $(error WKL_UNIT collar_sized needs the collar parameters in WKL_COLLAR_PARAMS)
  endif
  WKL_DESIGN := $(WKL_UNIT_TOP_$(WKL_UNIT))
  WKL_FILELIST ?= $(WKL_ROOT)/$(or $(WKL_UNIT_FILELIST_$(WKL_UNIT)),$(WKL_FILELIST_wkl_lbist_hybrid))
  ifneq ($(WKL_UNIT_FILELIST_$(WKL_UNIT)),)
    WKL_EXTRA_FILES := $(addprefix $(WKL_ROOT)/,$(WKL_UNIT_FILES_$(WKL_UNIT)))
  else
    WKL_EXTRA_FILES := $(filter-out $(WKL_ROOT)/$(WKL_UNIT_FILES_collar),$(wildcard $(WKL_ROOT)/syn/pnr/*.sv))
  endif
  export VERILOG_TOP_PARAMS = $(WKL_UNIT_PARAMS_$(WKL_UNIT))
else
  WKL_DESIGN := $(WKL_TOP)
  WKL_FILELIST ?= $(WKL_ROOT)/$(WKL_FILELIST_$(WKL_TOP))
  WKL_EXTRA_FILES :=
endif

export PLATFORM = asap7
export DESIGN_NAME = $(WKL_DESIGN)
export DESIGN_NICKNAME = $(WKL_DESIGN)

export VERILOG_FILES = $(foreach file,$(shell sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' $(WKL_FILELIST)),$(if $(filter /%,$(file)),$(file),$(WKL_ROOT)/$(file))) $(WKL_EXTRA_FILES)
export VERILOG_DEFINES = -D WKL_ASAP7
export SDC_FILE = $(WKL_ROOT)/syn/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Signature history macro
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Timing corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# Layout units
# The yosys netlist has no buffers to remove, and timing repair at the
# floorplan would work on the unbuffered reset tree, so it is left to the
# placement and clock-tree steps.
ifneq ($(WKL_UNIT),)
  export REMOVE_ABC_BUFFERS = 1
endif

# Hold is repaired to 20 ps beyond the constraint, because detailed routing
# moves the hold slack of the partition controls against their gated clocks by
# about 10 ps from the global-route estimate the repair works on.
ifneq ($(WKL_UNIT),)
  export HOLD_SLACK_MARGIN = 20
endif

# Units with wide configuration and status ports need a die whose edges hold
# all their pins, at about ten pins per micron, so their utilization is lower.
WKL_UNIT_UTILIZATION_occ := 14
WKL_UNIT_UTILIZATION_slice := 25
WKL_UNIT_UTILIZATION_slice_shared := 25
WKL_UNIT_UTILIZATION_seq := 20
WKL_UNIT_UTILIZATION_regs := 16
WKL_UNIT_UTILIZATION_stimulus := 17
WKL_UNIT_UTILIZATION_tester_io := 8
WKL_UNIT_UTILIZATION_collar := 25
WKL_UNIT_UTILIZATION_fetch := 25
ifneq ($(WKL_UNIT_UTILIZATION_$(WKL_UNIT)),)
  export CORE_UTILIZATION = $(WKL_UNIT_UTILIZATION_$(WKL_UNIT))
endif

# Routing near the die edges
# With pins two tracks apart, the logic behind them packs into a band along
# each edge. The slices and the memory BIST controller space their pins further and
# cap the placement density so that the band spreads, which eases routing.
WKL_UNIT_PIN_TRACKS_slice := 3
WKL_UNIT_PIN_TRACKS_slice_shared := 3
WKL_UNIT_PIN_TRACKS_mbist := 3
ifneq ($(WKL_UNIT_PIN_TRACKS_$(WKL_UNIT)),)
  export PLACE_PINS_ARGS = -min_distance $(WKL_UNIT_PIN_TRACKS_$(WKL_UNIT)) -min_distance_in_tracks
endif

WKL_UNIT_DENSITY_slice := 0.40
WKL_UNIT_DENSITY_slice_shared := 0.40
WKL_UNIT_DENSITY_mbist := 0.40
ifneq ($(WKL_UNIT_DENSITY_$(WKL_UNIT)),)
  export PLACE_DENSITY = $(WKL_UNIT_DENSITY_$(WKL_UNIT))
endif

# Hold buffer allowance, in percent of the instances
# Every scan-enable and PE clock-force copy of the clock controller drives its port
# straight from its own flop, and each of these 33 paths needs hold delay against its
# partition's clock, which arrives after the clock gate. That is more buffers than
# the repair's default allowance in a unit of this size.
WKL_UNIT_MAX_BUFFER_PERCENT_occ := 50
WKL_UNIT_MAX_BUFFER_PERCENT_mbist := 50
ifneq ($(WKL_UNIT_MAX_BUFFER_PERCENT_$(WKL_UNIT)),)
  export WKL_MAX_BUFFER_PERCENT = $(WKL_UNIT_MAX_BUFFER_PERCENT_$(WKL_UNIT))
  export PRE_CTS_TCL = $(WKL_ROOT)/syn/pnr/hold_buffers.tcl
  export PRE_GLOBAL_ROUTE_TCL = $(WKL_ROOT)/syn/pnr/hold_buffers.tcl
endif

# Global routing layer adjustment
WKL_UNIT_LAYER_ADJUSTMENT_mbist := 0.18
ifneq ($(WKL_UNIT_LAYER_ADJUSTMENT_$(WKL_UNIT)),)
  export WKL_LAYER_ADJUSTMENT = $(WKL_UNIT_LAYER_ADJUSTMENT_$(WKL_UNIT))
  export FASTROUTE_TCL = $(WKL_ROOT)/syn/pnr/fastroute.tcl
endif

# Setup repair aims past the constraint in the register file, whose decode paths
# lose a few picoseconds between the global-route estimate and detailed routing.
WKL_UNIT_SETUP_MARGIN_regs := 20
ifneq ($(WKL_UNIT_SETUP_MARGIN_$(WKL_UNIT)),)
  export SETUP_SLACK_MARGIN = $(WKL_UNIT_SETUP_MARGIN_$(WKL_UNIT))
endif
