# read by the OpenROAD flow as DESIGN_CONFIG, from the syn targets of the Makefile

RHN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

VARIANT ?= dmt

export PLATFORM = asap7
# the home slice (whole, or one unit of it alone: RHN_UNIT=sf, for example) or the cluster cache
RHN_BLOCK ?= slice
RHN_UNIT ?=
ifeq ($(RHN_BLOCK),l2)
export DESIGN_NAME = rhn_l2_top
export DESIGN_NICKNAME = rhn_l2
RHN_FILE_LIST = rtl/rhn_l2_top.f
else ifeq ($(RHN_UNIT),)
export DESIGN_NAME = rhn_top_$(VARIANT)
export DESIGN_NICKNAME = rhn_$(VARIANT)
RHN_FILE_LIST = rtl/rhn_top_$(VARIANT).f
else
export DESIGN_NAME = rhn_$(RHN_UNIT)
export DESIGN_NICKNAME = rhn_$(VARIANT)_$(RHN_UNIT)
RHN_FILE_LIST = rtl/rhn_top_$(VARIANT).f
endif

# sources from the shipped file list, without the behavioral macro models
rhn_read_f = $(if $(1),$(foreach line,$(shell sed -e 's/^-f /-f:/' -e '/^[[:space:]]*$$/d' -e '/^\#/d' -e '/^\/\//d' $(RHN_ROOT)/$(1)),$(if $(filter -f:%,$(line)),$(call rhn_read_f,$(patsubst -f:%,%,$(line))),$(RHN_ROOT)/$(line))))

export VERILOG_FILES = $(call rhn_read_f,$(RHN_FILE_LIST))
export VERILOG_INCLUDE_DIRS = $(RHN_ROOT)/rtl
export SDC_FILE = $(RHN_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# full size unless the caller reduces it (make pnr)
RHN_NUM_ENTRIES ?= 64
RHN_NUM_SETS ?= 1024
RHN_WRITE_SLOTS ?= 32
# units that take the sizes as parameters; a filter bank (sf_bank) and the memory ordering table
# (mem_order) can be laid out alone as well
RHN_SET_UNITS = sf cfg sf_bank
RHN_ENTRY_UNITS = sf cfg ingress hazard flow snoop dbuf mem_dmt mem_axi mem_order
# the axi top builds the flow engines and the registers without direct memory transfer
RHN_VARIANT_UNITS = cfg flow
RHN_SLOT_UNITS = mem_dmt
ifeq ($(RHN_BLOCK),l2)
export VERILOG_TOP_PARAMS = NumSets $(RHN_NUM_SETS)
else
export VERILOG_TOP_PARAMS = $(if $(filter-out $(RHN_ENTRY_UNITS),$(RHN_UNIT)),,NumEntries $(RHN_NUM_ENTRIES)) \
  $(if $(filter-out $(RHN_SET_UNITS),$(RHN_UNIT)),,NumSets $(RHN_NUM_SETS)) \
  $(if $(filter $(RHN_VARIANT_UNITS),$(RHN_UNIT)),DmtSupported $(if $(filter axi,$(VARIANT)),0,1)) \
  $(if $(filter $(RHN_SLOT_UNITS),$(RHN_UNIT)),WriteSlots $(RHN_WRITE_SLOTS))
endif

# The memory ordering table keeps its line addresses in flops (128 rows of 39 bits once indexed),
# which is over the flow's default limit for inferred arrays.
export SYNTH_MEMORY_MAX_BITS = 8192

# macros
RHN_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(RHN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RHN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# corners: setup at the slow corner, hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the platform's adder cells are left out so that adders are mapped like any logic
export ADDER_MAP_FILE :=

# layout
export MACRO_PLACE_HALO = 2 2
export POST_FINAL_REPORT_TCL = $(RHN_ROOT)/syn/signoff_report.tcl
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55

# The read data of a filter bank's four macros leaves each macro on the edge facing the others, so
# a 2 um halo leaves too few tracks between them and global routing overflows there. The bank gets
# 8 um channels.
ifeq ($(RHN_UNIT),sf_bank)
export MACRO_PLACE_HALO = 8 8
endif

# The register files of rhn_dbuf are placed by hand in two columns at the left and right edges of
# a taller core. The columns cover those edges, so the pins go on the top and bottom edges.
ifeq ($(RHN_UNIT),dbuf)
export MACRO_PLACEMENT_TCL = $(RHN_ROOT)/syn/dbuf_macros.tcl
export CORE_ASPECT_RATIO = 1.2
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
endif
