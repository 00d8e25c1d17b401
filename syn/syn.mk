# synthesis and layout through the OpenROAD flow; called from the top Makefile
VARIANT ?= dmt
# slice or l2 (the cluster cache, which has one build whatever VARIANT is)
BLOCK ?= slice
BUILD ?= build
JOBS ?= 2

# reduced sizes for layout, stated in the README
PNR_NUM_ENTRIES ?= 32
PNR_NUM_SETS ?= 256
# the flow engines grow by about 2,000 cells an entry, so they are laid out at 16
PNR_FLOW_ENTRIES ?= 16
# rhn_mem_dmt keeps per-entry read state beside an ordering table with a row per entry and per
# write slot, so it is laid out at 16 entries and 16 write slots
PNR_MEM_ENTRIES ?= 16
PNR_WRITE_SLOTS ?= 16
# Units that are the same modules with the same parameters in both tops are laid out under
# VARIANT=dmt only. A filter bank stands for the four banks of rhn_sf.
PNR_SHARED_UNITS := hazard ingress snoop dbuf sf_bank
PNR_UNITS_dmt := $(PNR_SHARED_UNITS) cfg flow mem_dmt
PNR_UNITS_axi := cfg flow mem_axi
PNR_UNITS ?= $(PNR_UNITS_$(VARIANT))

SYN_NAME := $(if $(filter l2,$(BLOCK)),l2,$(VARIANT))
SYN_DIR := $(abspath syn)
SYN_WORK := $(abspath $(BUILD))/synth_$(SYN_NAME)
UNITS_WORK := $(abspath $(BUILD))/units_$(SYN_NAME)
PNR_WORK := $(abspath $(BUILD))/pnr_$(VARIANT)
ORFS = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_DIR)/config.mk \
       VARIANT=$(VARIANT) RHN_BLOCK=$(BLOCK) NUM_CORES=$(JOBS)

.PHONY: synth synth-units pnr gate flow-check slice-only

flow-check:
	@if [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "syn: FLOW_HOME does not point to the OpenROAD flow"; exit 1; \
	fi
	@case "$(BLOCK)" in slice|l2) ;; *) echo "syn: BLOCK must be slice or l2"; exit 1;; esac

# the cluster cache is synthesized at full size only
slice-only:
	@if [ "$(BLOCK)" != slice ]; then echo "syn: $(MAKECMDGOALS) is not set up for BLOCK=$(BLOCK)"; exit 1; fi

# full size, timed before placement at the slow corner
synth: flow-check
	$(ORFS) WORK_HOME=$(SYN_WORK) synth
	$(ORFS) WORK_HOME=$(SYN_WORK) RUN_SCRIPT=$(SYN_DIR)/synth_timing.tcl \
	  RUN_LOG_NAME_STEM=1_4_timing run

# full size with every unit kept as a module, for the cell count per unit
synth-units: flow-check
	$(ORFS) WORK_HOME=$(UNITS_WORK) SYNTH_HIERARCHICAL=1 \
	  SYNTH_MINIMUM_KEEP_SIZE=1000000000 SYNTH_CANONICALIZE_TCL=$(SYN_DIR)/keep_units.tcl synth
	@grep -A40 'design hierarchy' $(UNITS_WORK)/reports/asap7/rhn_$(SYN_NAME)/base/synth_stat.txt

# Each unit is laid out alone at the reduced sizes, to the end of routing, and its sign-off figures
# are checked. UNIT=name runs one of them.
UNIT ?= $(PNR_UNITS)

pnr: flow-check slice-only
	@failed=""; for unit in $(UNIT); do \
	  entries=$(PNR_NUM_ENTRIES); \
	  if [ "$$unit" = flow ]; then entries=$(PNR_FLOW_ENTRIES); fi; \
	  if [ "$$unit" = mem_dmt ]; then entries=$(PNR_MEM_ENTRIES); fi; \
	  echo "pnr $$unit, $$entries entries"; \
	  $(ORFS) WORK_HOME=$(PNR_WORK)_$$unit RHN_UNIT=$$unit RHN_NUM_ENTRIES=$$entries \
	    RHN_NUM_SETS=$(PNR_NUM_SETS) RHN_WRITE_SLOTS=$(PNR_WRITE_SLOTS) finish && \
	  python3 $(SYN_DIR)/check_pnr.py --work $(PNR_WORK)_$$unit --design rhn_$(VARIANT)_$$unit || \
	    failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

# Whole block at the reduced sizes, synthesized, timed before placement and checked at gate level.
# The timing covers the paths between units and through a unit, which a unit laid out alone leaves out.
gate: flow-check slice-only
	$(ORFS) WORK_HOME=$(PNR_WORK) RHN_NUM_ENTRIES=$(PNR_NUM_ENTRIES) RHN_NUM_SETS=$(PNR_NUM_SETS) synth
	$(ORFS) WORK_HOME=$(PNR_WORK) RHN_NUM_ENTRIES=$(PNR_NUM_ENTRIES) RHN_NUM_SETS=$(PNR_NUM_SETS) \
	  RUN_SCRIPT=$(SYN_DIR)/synth_timing.tcl RUN_LOG_NAME_STEM=1_4_timing run
	@$(MAKE) --no-print-directory -f dv/gate/gate.mk VARIANT=$(VARIANT) BUILD=$(abspath $(BUILD))/gate_$(VARIANT) \
	  PNR_WORK=$(PNR_WORK) NUM_ENTRIES=$(PNR_NUM_ENTRIES) NUM_SETS=$(PNR_NUM_SETS) JOBS=$(JOBS) run
