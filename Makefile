VARIANT ?= dmt
BLOCK ?= slice
TEST ?= all
SEED ?= 1
BUILD ?= build
JOBS ?= 2

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
RUMUR ?= rumur
SBY ?= sby
CC ?= cc

RTL_INC := -Irtl
MODELS_F := dv/models/models.f
TOPS := rhn_top_dmt rhn_top_axi rhn_l2_top
# cluster cache units also built alone
UNIT_BUILDS := rhn_l2_req rhn_l2_pipe rhn_l2_data rhn_l2_mshr rhn_l2_wb rhn_l2_snoop rhn_l2_link \
               rhn_l2_cfg
UNITS := hazard sf l2_pipe

VERILATOR_WARN := -Wall
VERILATOR_SIM := --binary --timing --assert -j $(JOBS) -Wno-fatal --x-assign unique --x-initial unique
VERILATOR_SIM_ERR := -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM

.PHONY: all lint test elab model unit l2 system top mutants coverage formal synth synth-units pnr gate clean help

all: lint test elab

help:
	@echo "make lint | test | elab | model | unit UNIT=hazard|sf|l2_pipe | test VARIANT=dmt|axi [TEST=name] [SEED=n]"
	@echo "make test BLOCK=l2 [TEST=name] [SEED=n]"
	@echo "make test BLOCK=system VARIANT=dmt|axi [TEST=name] [SEED=n]"

# lint: every shipped build and unit build under Verilator -Wall and slang
lint:
	@set -e; for top in $(TOPS) $(UNIT_BUILDS); do \
	  if [ ! -f rtl/$$top.f ]; then echo "lint: rtl/$$top.f missing"; exit 1; fi; \
	  waivers=rtl/rhn.vlt; if [ -f rtl/$$top.vlt ]; then waivers="$$waivers rtl/$$top.vlt"; fi; \
	  echo "lint verilator $$top"; \
	  $(VERILATOR) --lint-only $(VERILATOR_WARN) $(RTL_INC) $$waivers -f $(MODELS_F) -f rtl/$$top.f --top-module $$top; \
	  echo "lint slang $$top"; \
	  $(SLANG) -q $(RTL_INC) -f $(MODELS_F) -f rtl/$$top.f --top $$top; \
	done

# elab: yosys reads the whole design; no latch, loop, undriven or multiply driven net
# Yosys runs on one thread here: its threaded opt_clean once ran for 29 minutes without ending on rhn_top_axi,
# where one thread takes under two minutes.
elab:
	@set -e; mkdir -p $(BUILD)/elab; for top in $(TOPS) $(UNIT_BUILDS); do \
	  echo "elab $$top"; \
	  TOP=$$top BUILD=$(BUILD)/elab YOSYS_MAX_THREADS=1 $(YOSYS) -q -l $(BUILD)/elab/$$top.log -c syn/elab.tcl; \
	done

# unit testbenches
unit:
	@$(MAKE) --no-print-directory -f dv/unit/$(UNIT)/unit.mk BUILD=$(BUILD)/unit/$(UNIT) SEED=$(SEED) JOBS=$(JOBS) run

# A named TEST is a top-level test, so the unit testbenches and the cluster cache tests run only with
# TEST=all; BLOCK=l2 runs the cluster cache tests alone.
test:
ifeq ($(BLOCK),l2)
	@$(MAKE) --no-print-directory l2 TEST=$(TEST) SEED=$(SEED)
else ifeq ($(BLOCK),system)
	@$(MAKE) --no-print-directory system VARIANT=$(VARIANT) TEST=$(TEST) SEED=$(SEED)
else
	@set -e; if [ "$(TEST)" = all ]; then for unit in $(UNITS); do \
	  $(MAKE) --no-print-directory unit UNIT=$$unit SEED=$(SEED) TEST=all; \
	done; \
	$(MAKE) --no-print-directory l2 TEST=all SEED=$(SEED); fi
	@$(MAKE) --no-print-directory top VARIANT=$(VARIANT) TEST=$(TEST) SEED=$(SEED)
endif

# cluster cache top-level testbench
l2:
	@$(MAKE) --no-print-directory -f dv/l2/tb/tb.mk TEST=$(TEST) SEED=$(SEED) BUILD=$(BUILD)/tb_l2 JOBS=$(JOBS) run

# system test: four cluster caches and one slice of the variant through a behavioural fabric
system:
	@$(MAKE) --no-print-directory -f dv/system/system.mk VARIANT=$(VARIANT) TEST=$(TEST) SEED=$(SEED) \
	  BUILD=$(BUILD)/system_$(VARIANT) JOBS=$(JOBS) run

top:
	@$(MAKE) --no-print-directory -f dv/tb/tb.mk VARIANT=$(VARIANT) TEST=$(TEST) SEED=$(SEED) \
	  BUILD=$(BUILD)/tb_$(VARIANT) JOBS=$(JOBS) run

# coverage: both variants' top-level tests merged into one figure, whatever VARIANT is
coverage:
	@$(MAKE) --no-print-directory -f dv/cov/cov.mk SEED=$(SEED) BUILD=$(BUILD)/cov JOBS=$(JOBS) run


# formal: every SymbiYosys task must end in PASS, and each harness then runs its concurrent
# assertions under Verilator with random stimulus; tasks run JOBS at a time
# the longest task comes first, so that the others run beside it
FORMAL_TASKS := fairness.medium hazard.prove hazard.cover credit.depth8 credit.depth2 \
                credit.depth1 credit.cover_depth2 snapshot.prove snapshot.cover pools.prove \
                pools.cover entries.prove entries.cover fairness.small fairness.cover \
                fifo.depth4 fifo.depth3 fifo.depth1 fifo.cover
FORMAL_SIMS := hazard.rhn_hazard_fv_tb credit.rhn_credit_fv_tb snapshot.rhn_ingress_snap_fv_tb \
               pools.rhn_ingress_alloc_fv_tb entries.rhn_ingress_entries_fv_tb \
               fairness.rhn_ingress_retry_fv_tb fifo.rhn_fifo_fv_tb

formal:
	@rm -rf $(BUILD)/formal; mkdir -p $(BUILD)/formal/sim
	@start=$$(date +%s); status=0; $(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix formal-task-,$(FORMAL_TASKS)) \
	  $(addprefix formal-sim-,$(FORMAL_SIMS)) || status=1; \
	echo "formal summary"; \
	for task in $(FORMAL_TASKS); do \
	  proof=$${task%%.*}; \
	  formal/report.sh $(BUILD)/formal/$${proof}_$${task##*.} || status=1; \
	done; \
	for sim in $(FORMAL_SIMS); do \
	  proof=$${sim%%.*}; \
	  if grep -q 'harness:' $(BUILD)/formal/sim_$$proof.out 2>/dev/null; then \
	    grep -h 'harness:' $(BUILD)/formal/sim_$$proof.out | sed 's/^/  /'; \
	  else echo "  $$proof testbench failed"; status=1; fi; \
	done; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -ne 0 ]; then echo "formal: FAIL after $$seconds s"; exit 1; fi; \
	echo "formal: PASS in $$seconds s with JOBS=$(JOBS)"

formal-task-%:
	@task=$*; proof=$${task%%.*}; name=$${task##*.}; \
	$(SBY) -f -j 1 -d $(BUILD)/formal/$${proof}_$$name formal/$$proof.sby $$name \
	  > $(BUILD)/formal/$${proof}_$$name.log 2>&1; \
	formal/report.sh $(BUILD)/formal/$${proof}_$$name

formal-sim-%:
	@sim=$*; proof=$${sim%%.*}; top=$${sim##*.}; \
	$(VERILATOR) --binary --timing --assert -j 1 --build-jobs 1 -Wno-fatal \
	  -f formal/$$proof.f --top-module $$top --Mdir $(BUILD)/formal/sim/$$proof -o $$top \
	  > $(BUILD)/formal/sim_$$proof.log 2>&1 || { tail -n 20 $(BUILD)/formal/sim_$$proof.log; exit 1; }; \
	$(BUILD)/formal/sim/$$proof/$$top +SEED=$(SEED) > $(BUILD)/formal/sim_$$proof.out 2>&1 || \
	  { tail -n 20 $(BUILD)/formal/sim_$$proof.out; rm -f $(BUILD)/formal/sim_$$proof.out; exit 1; }; \
	echo "  $$proof testbench passed, seed $(SEED)"

# planted faults on one schema build per testbench; fails on an unwaived survivor
# BLOCK=l2 runs the cluster cache's own tables alone
mutants:
ifeq ($(BLOCK),l2)
	@mutants/run.sh -b $(BUILD)/mutants_l2 -j $(JOBS) -T mutants/l2_mutants.tsv -T mutants/l2_reported.tsv
else
	@mutants/run.sh -b $(BUILD)/mutants -j $(JOBS) -T mutants/mutants.tsv -T mutants/reported.tsv
endif

# full-size synthesis with timing before placement, layout at reduced sizes and gate-level checks;
# outside CI
synth:
	@$(MAKE) --no-print-directory -f syn/syn.mk VARIANT=$(VARIANT) BLOCK=$(BLOCK) BUILD=$(BUILD) JOBS=$(JOBS) synth

synth-units:
	@$(MAKE) --no-print-directory -f syn/syn.mk VARIANT=$(VARIANT) BLOCK=$(BLOCK) BUILD=$(BUILD) JOBS=$(JOBS) synth-units

pnr:
	@$(MAKE) --no-print-directory -f syn/syn.mk VARIANT=$(VARIANT) BUILD=$(BUILD) JOBS=$(JOBS) \
	  $(if $(UNIT),UNIT="$(UNIT)") pnr

gate:
	@$(MAKE) --no-print-directory -f syn/syn.mk VARIANT=$(VARIANT) BUILD=$(BUILD) JOBS=$(JOBS) gate

# rumur models, outside CI
# a run is a model, then a colon and the constants it overrides
# the message model runs twice, because with three clusters it leaves out domain exit and liveness
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300
MODEL_MEMORY_KB ?= 4000000
MODEL_RUMUR_FLAGS ?= --pack-state off --scalarset-schedules off
MODEL_RUNS ?= rhn_protocol:NC=2,QMAX=3 \
              rhn_protocol:DOMAIN_EXIT=false,CHECK_LIVENESS=false \
              rhn_pipeline \
              rhn_l2_protocol \
              rhn_l2_pipeline

model:
	@set -e; mkdir -p $(BUILD)/model; for run in $(MODEL_RUNS); do \
	  m=$${run%%:*}; sets=$$(echo "$${run#$$m}" | tr -d : | tr , ' '); \
	  name=$$m$$(echo "$$sets" | tr -d ' =,' | tr A-Z a-z | sed 's/^./_&/'); \
	  cp model/$$m.m $(BUILD)/model/$$name.m; \
	  for s in $$sets; do \
	    grep -q "^  $${s%%=*}: " $(BUILD)/model/$$name.m || { echo "model: no constant $${s%%=*}"; exit 1; }; \
	    sed -i "s/^  $${s%%=*}: [^;]*;/  $${s%%=*}: $${s#*=};/" $(BUILD)/model/$$name.m; \
	  done; \
	  echo "model $$m $$sets"; \
	  $(RUMUR) --threads $(MODEL_THREADS) $(MODEL_RUMUR_FLAGS) --output $(BUILD)/model/$$name.c $(BUILD)/model/$$name.m; \
	  $(CC) -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  ( ulimit -v $(MODEL_MEMORY_KB); timeout $(MODEL_TIMEOUT) $(BUILD)/model/$$name ); \
	done

clean:
	rm -rf $(BUILD)
