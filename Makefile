VARIANT ?= dmt
TEST ?= all
SEED ?= 1
BUILD ?= build
JOBS ?= 2

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
RUMUR ?= rumur
CC ?= cc

RTL_INC := -Irtl
MODELS_F := dv/models/models.f
TOPS := rhn_top_dmt rhn_top_axi
UNITS := hazard sf

VERILATOR_WARN := -Wall
VERILATOR_SIM := --binary --timing --assert -j $(JOBS) -Wno-fatal --x-assign unique --x-initial unique
VERILATOR_SIM_ERR := -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM

.PHONY: all lint test elab model unit top mutants coverage formal synth synth-units pnr gate clean help

all: lint test elab

help:
	@echo "make lint | test | elab | model | unit UNIT=hazard|sf | test VARIANT=dmt|axi [TEST=name] [SEED=n]"

# lint: every shipped build under Verilator -Wall and slang
lint:
	@set -e; for top in $(TOPS); do \
	  if [ ! -f rtl/$$top.f ]; then echo "lint: rtl/$$top.f missing"; exit 1; fi; \
	  echo "lint verilator $$top"; \
	  $(VERILATOR) --lint-only $(VERILATOR_WARN) $(RTL_INC) rtl/rhn.vlt -f $(MODELS_F) -f rtl/$$top.f --top-module $$top; \
	  echo "lint slang $$top"; \
	  $(SLANG) -q $(RTL_INC) -f $(MODELS_F) -f rtl/$$top.f --top $$top; \
	done

# elab: yosys reads the whole design; no latch, loop, undriven or multiply driven net
elab:
	@set -e; mkdir -p $(BUILD)/elab; for top in $(TOPS); do \
	  echo "elab $$top"; \
	  TOP=$$top BUILD=$(BUILD)/elab $(YOSYS) -q -l $(BUILD)/elab/$$top.log -c syn/elab.tcl; \
	done

# unit testbenches
unit:
	@$(MAKE) --no-print-directory -f dv/unit/$(UNIT)/unit.mk BUILD=$(BUILD)/unit/$(UNIT) SEED=$(SEED) JOBS=$(JOBS) run

test:
	@set -e; for unit in $(UNITS); do \
	  $(MAKE) --no-print-directory unit UNIT=$$unit SEED=$(SEED); \
	done
	@$(MAKE) --no-print-directory top VARIANT=$(VARIANT) TEST=$(TEST) SEED=$(SEED)

top:
	@$(MAKE) --no-print-directory -f dv/tb/tb.mk VARIANT=$(VARIANT) TEST=$(TEST) SEED=$(SEED) \
	  BUILD=$(BUILD)/tb_$(VARIANT) JOBS=$(JOBS) run

# line, branch and cover-point coverage of the dmt build over the top-level tests
coverage:
	@$(MAKE) --no-print-directory -f dv/cov/cov.mk VARIANT=$(VARIANT) SEED=$(SEED) \
	  BUILD=$(BUILD)/cov JOBS=$(JOBS) run

BUILD ?= build
SEED ?= 1
JOBS ?= 4
VERILATOR ?= verilator
SBY ?= sby

# formal: every SymbiYosys proof must end in PASS, then each harness runs its concurrent
# assertions under Verilator with random stimulus
FORMAL_PROOFS := hazard credit snapshot pools fairness fifo
FORMAL_SIMS := hazard:rhn_hazard_fv_tb credit:rhn_credit_fv_tb snapshot:rhn_ingress_snap_fv_tb \
               pools:rhn_ingress_alloc_fv_tb fairness:rhn_ingress_retry_fv_tb fifo:rhn_fifo_fv_tb

formal:
	@set -e; mkdir -p $(BUILD)/formal; for proof in $(FORMAL_PROOFS); do \
	  echo "formal $$proof"; \
	  if ! $(SBY) -f -j 2 --prefix $(BUILD)/formal/$$proof formal/$$proof.sby \
	      > $(BUILD)/formal/$$proof.log 2>&1; then \
	    grep -E 'DONE|failed assertion|unreached' $(BUILD)/formal/$$proof.log; \
	    echo "formal: $$proof did not pass"; exit 1; \
	  fi; \
	  grep -E 'DONE' $(BUILD)/formal/$$proof.log | sed 's/^.*\[/  [/'; \
	done
	@set -e; for sim in $(FORMAL_SIMS); do \
	  proof=$${sim%%:*}; top=$${sim##*:}; \
	  echo "formal sim $$proof"; \
	  mkdir -p $(BUILD)/formal/sim/$$proof; \
	  $(VERILATOR) --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) -Wno-fatal \
	    -f formal/$$proof.f --top-module $$top --Mdir $(BUILD)/formal/sim/$$proof -o $$top \
	    > $(BUILD)/formal/sim_$$proof.log 2>&1 || { tail -20 $(BUILD)/formal/sim_$$proof.log; exit 1; }; \
	  $(BUILD)/formal/sim/$$proof/$$top +SEED=$(SEED) > $(BUILD)/formal/sim_$$proof.out 2>&1 || \
	    { tail -20 $(BUILD)/formal/sim_$$proof.out; exit 1; }; \
	  grep harness $(BUILD)/formal/sim_$$proof.out; \
	done

# planted faults, each on its own copy of the tree; fails on an unwaived survivor
mutants:
	@mutants/run.sh -b $(BUILD)/mutants

# full-size synthesis with timing before placement, layout at reduced sizes and gate-level checks;
# outside CI
synth:
	@$(MAKE) --no-print-directory -f syn/syn.mk VARIANT=$(VARIANT) BUILD=$(BUILD) JOBS=$(JOBS) synth

synth-units:
	@$(MAKE) --no-print-directory -f syn/syn.mk VARIANT=$(VARIANT) BUILD=$(BUILD) JOBS=$(JOBS) synth-units

pnr:
	@$(MAKE) --no-print-directory -f syn/syn.mk VARIANT=$(VARIANT) BUILD=$(BUILD) JOBS=$(JOBS) \
	  $(if $(UNIT),UNIT="$(UNIT)") pnr

gate:
	@$(MAKE) --no-print-directory -f syn/syn.mk VARIANT=$(VARIANT) BUILD=$(BUILD) JOBS=$(JOBS) gate

# rumur models, outside CI
MODELS := rhn_protocol rhn_pipeline

model:
	@set -e; mkdir -p $(BUILD)/model; for m in $(MODELS); do \
	  echo "model $$m"; \
	  $(RUMUR) --output $(BUILD)/model/$$m.c model/$$m.m; \
	  $(CC) -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread; \
	  timeout 300 $(BUILD)/model/$$m; \
	done

clean:
	rm -rf $(BUILD)
