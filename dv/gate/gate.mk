VARIANT ?= dmt
BUILD ?= build/gate_$(VARIANT)
PNR_WORK ?= build/pnr_$(VARIANT)
JOBS ?= 2
TEST ?= smoke
SEED ?= 1
TEST_TIMEOUT ?= 3600
NUM_ENTRIES ?= 32
NUM_SETS ?= 256
VERILATOR ?= verilator
IVERILOG ?= iverilog
VVP ?= vvp
YOSYS ?= yosys

TOP := rhn_top_$(VARIANT)
RESULTS := $(PNR_WORK)/results/asap7/rhn_$(VARIANT)/base

# synthesized netlist by default, the routed one with STAGE=final
STAGE ?= synth
ifeq ($(STAGE),final)
NETLIST := $(RESULTS)/6_final.v
else
NETLIST := $(RESULTS)/1_2_yosys.v
endif

PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7
CELL_MODELS := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v)) $(PLATFORM_DIR)/verilog/stdcell/empty.v
CELL_LIBS := $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*))
MODELS := $(shell grep -v '^\s*$$' dv/models/models.f)

# RAM macros as the netlist instantiates them, each with its Liberty and a behavioral model
MACROS := $(shell sed -nE 's/^[[:space:]]*(fake[A-Za-z0-9_]+)[[:space:]].*/\1/p' $(NETLIST) 2>/dev/null | sort -u)
MACRO_LIBS := $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# msb of every flit and AXI vector port, read from the netlist's declarations
PORT_PATTERN := ^[[:space:]]*(input|output)[[:space:]]+\[([0-9]+):0\][[:space:]]+([a-z_]*flit_[io]|m_axi_[a-z]+_[io]);
PORT_WIDTHS := $(shell sed -nE 's/$(PORT_PATTERN)/-DW_\3=\2/p' $(NETLIST) 2>/dev/null)

# the same define that dv/tb/tb.mk gives each variant
ifeq ($(VARIANT),axi)
RESET_DEFINES := -DRHN_AXI
TB_DEFINES := +define+RHN_AXI
endif
TB_SOURCES := dv/tb/rhn_tb_flow_probe.sv dv/tb/rhn_tb_pkg.sv dv/tb/rhn_tb.sv

.PHONY: run reset test netlist

run: reset test

netlist:
	@if [ "$(VARIANT)" != "dmt" ] && [ "$(VARIANT)" != "axi" ]; then \
	  echo "gate: no top-level testbench for VARIANT=$(VARIANT)"; exit 1; fi
	@if [ ! -f "$(NETLIST)" ]; then echo "gate: $(NETLIST) missing, run make gate first"; exit 1; fi
	@if ! grep -q '^module $(TOP)\b' $(NETLIST); then echo "gate: no module $(TOP) in $(NETLIST)"; exit 1; fi
	@if [ -z "$(CELL_MODELS)" ] || [ -z "$(CELL_LIBS)" ]; then echo "gate: ASAP7 cell models not found"; exit 1; fi
	@for macro in $(MACROS); do \
	  if [ ! -f $(PLATFORM_DIR)/lib/NLDM/$$macro.lib ]; then echo "gate: no Liberty for $$macro"; exit 1; fi; \
	  if ! grep -q "/$$macro\.sv$$" dv/models/models.f; then \
	    echo "gate: no model of $$macro in dv/models/models.f"; exit 1; fi; \
	done
	@echo "gate: $(TOP) from $(NETLIST), macros $(or $(MACROS),none)"

# Icarus from X: every flop starts unknown and the reset alone must make the control outputs known
reset: netlist
	@mkdir -p $(BUILD)
	@if [ -z "$(PORT_WIDTHS)" ]; then echo "gate: no port widths found in $(NETLIST)"; exit 1; fi
	$(IVERILOG) -g2012 $(RESET_DEFINES) $(PORT_WIDTHS) -o $(BUILD)/reset.vvp -s rhn_gate_reset_tb \
	  $(CELL_MODELS) $(MODELS) $(NETLIST) dv/gate/rhn_gate_reset_tb.sv > $(BUILD)/reset_build.log 2>&1 || \
	  { tail -20 $(BUILD)/reset_build.log; exit 1; }
	@if grep -E 'expects [0-9]+ bit\(s\), given' $(BUILD)/reset_build.log; then \
	  echo "gate: port width mismatch"; exit 1; fi
	$(VVP) -n $(BUILD)/reset.vvp > $(BUILD)/reset.log 2>&1 || { tail -20 $(BUILD)/reset.log; exit 1; }
	@grep -E '^gate:' $(BUILD)/reset.log | head -5 || true
	@grep -q '^GATE RESET PASSED' $(BUILD)/reset.log || { tail -3 $(BUILD)/reset.log; exit 1; }
	@grep '^GATE RESET PASSED' $(BUILD)/reset.log

# One top-level test on the netlist at the layout sizes, with every flop started from a random value. Width
# warnings stay on because a port of the wrong width would otherwise be padded or cut without notice. The
# model is compiled without optimization, because gcc at -O2 takes hours on the flattened netlist and the test
# runs for only about a thousand cycles. Verilator holds about 8 GB on the axi netlist, so it only writes the
# model and exits before gcc starts.
test: netlist
	@mkdir -p $(BUILD)/obj
	GATE_CELL_LIBS="$(CELL_LIBS)" GATE_MACRO_LIBS="$(MACRO_LIBS)" GATE_NETLIST=$(NETLIST) GATE_TOP=$(TOP) \
	  GATE_OUT=$(BUILD)/$(TOP)_flat.v $(YOSYS) -q -l $(BUILD)/flatten.log -c dv/gate/flatten.tcl
	$(VERILATOR) --main --exe --timing --assert -Wno-fatal -Wno-PINNOTFOUND --x-assign unique \
	  --x-initial unique -CFLAGS -O0 -Irtl -Idv/tb --top-module rhn_tb \
	  $(TB_DEFINES) -GNumEntries=$(NUM_ENTRIES) -GNumSets=$(NUM_SETS) -Mdir $(BUILD)/obj -o Vrhn_tb \
	  rtl/rhn_pkg.sv $(MODELS) $(BUILD)/$(TOP)_flat.v $(TB_SOURCES) \
	  dv/model/rhn_model.c dv/model/rhn_dpi.c > $(BUILD)/build.log 2>&1 || { tail -30 $(BUILD)/build.log; exit 1; }
	@if grep -E "port connection '[^']+' expects" $(BUILD)/build.log; then echo "gate: port width mismatch"; exit 1; fi
	$(MAKE) --no-print-directory -C $(BUILD)/obj -f Vrhn_tb.mk -j $(JOBS) Vrhn_tb > $(BUILD)/compile.log 2>&1 || \
	  { tail -30 $(BUILD)/compile.log; exit 1; }
	timeout $(TEST_TIMEOUT) $(BUILD)/obj/Vrhn_tb +TEST=$(TEST) +SEED=$(SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(SEED) > $(BUILD)/$(TEST).$(SEED).log 2>&1 || true
	@grep -q "^TEST $(TEST) SEED $(SEED) PASSED" $(BUILD)/$(TEST).$(SEED).log || \
	  { grep -m 8 -E "ERROR|Error|FAILED|Assertion" $(BUILD)/$(TEST).$(SEED).log || \
	    tail -5 $(BUILD)/$(TEST).$(SEED).log; exit 1; }
	@grep "^TEST $(TEST) SEED $(SEED) PASSED" $(BUILD)/$(TEST).$(SEED).log
