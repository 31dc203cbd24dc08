# OpenROAD flow configuration of both builds on ASAP7, chosen by WKL_TOP

WKL_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)
WKL_TOP ?= wkl_lbist_insys
WKL_FILELIST_wkl_lbist_insys := rtl/wkl_insys.f
WKL_FILELIST_wkl_lbist_hybrid := rtl/wkl_hybrid.f
WKL_FILELIST ?= $(WKL_ROOT)/$(WKL_FILELIST_$(WKL_TOP))

export PLATFORM = asap7
export DESIGN_NAME = $(WKL_TOP)
export DESIGN_NICKNAME = $(WKL_TOP)

export VERILOG_FILES = $(foreach file,$(shell sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' $(WKL_FILELIST)),$(if $(filter /%,$(file)),$(file),$(WKL_ROOT)/$(file)))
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

# Floorplan for the layout run
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
