SEED ?= 1
BUILD ?= build/cov
JOBS ?= 2
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

COV_DIR := dv/cov
COV_MK := $(COV_DIR)/cov.mk
TB_MK := dv/tb/tb.mk
VARIANTS := dmt axi

# the two testbenches build side by side, each with half the jobs
BUILD_JOBS := $(shell expr $(JOBS) / 2 \| 1)

# sources, flags and test lists come from the testbench makefile
tb_var = $(shell MAKEFLAGS= $(MAKE) -s --no-print-directory -f $(TB_MK) VARIANT=$(1) JOBS=$(BUILD_JOBS) \
           --eval='cov-print-%: ; @echo $$($$*)' cov-print-$(2))

$(foreach v,$(VARIANTS),$(eval FLAGS_$(v) := $(call tb_var,$(v),VERILATOR_FLAGS)))
$(foreach v,$(VARIANTS),$(eval RTL_F_$(v) := $(call tb_var,$(v),RTL_F)))
$(foreach v,$(VARIANTS),$(eval TESTS_$(v) := $(call tb_var,$(v),TESTS)))
MODELS_F := $(call tb_var,dmt,MODELS_F)
TB_SOURCES := $(call tb_var,dmt,TB_SOURCES)
TB_INCLUDES := $(call tb_var,dmt,TB_INCLUDES)
MODEL_SOURCES := $(call tb_var,dmt,MODEL_SOURCES)
RANDOM_TESTS := $(call tb_var,dmt,RANDOM_TESTS)
RANDOM_SEEDS := $(call tb_var,dmt,RANDOM_SEEDS)
KNOWN_FAILING := $(call tb_var,dmt,KNOWN_FAILING)
TEST_TIMEOUT := $(call tb_var,dmt,TEST_TIMEOUT)

LONG_TESTS := config_toggle_under_traffic domain_exit_under_load victim_window victim_insert_same_cycle

COV_FLAGS := --coverage-line --coverage-user
BINS := $(foreach v,$(VARIANTS),$(BUILD)/$(v)/obj/Vrhn_tb)
MERGED := $(BUILD)/merged.dat

.PHONY: run build bins check

check:
	@for v in FLAGS_dmt FLAGS_axi RTL_F_dmt RTL_F_axi TESTS_dmt TESTS_axi MODELS_F TB_SOURCES MODEL_SOURCES \
	  RANDOM_TESTS RANDOM_SEEDS KNOWN_FAILING TEST_TIMEOUT; do \
	  case "$$v" in \
	    FLAGS_dmt) x="$(FLAGS_dmt)";; FLAGS_axi) x="$(FLAGS_axi)";; \
	    RTL_F_dmt) x="$(RTL_F_dmt)";; RTL_F_axi) x="$(RTL_F_axi)";; \
	    TESTS_dmt) x="$(TESTS_dmt)";; TESTS_axi) x="$(TESTS_axi)";; \
	    MODELS_F) x="$(MODELS_F)";; TB_SOURCES) x="$(TB_SOURCES)";; MODEL_SOURCES) x="$(MODEL_SOURCES)";; \
	    RANDOM_TESTS) x="$(RANDOM_TESTS)";; RANDOM_SEEDS) x="$(RANDOM_SEEDS)";; \
	    KNOWN_FAILING) x="$(KNOWN_FAILING)";; TEST_TIMEOUT) x="$(TEST_TIMEOUT)";; \
	  esac; \
	  if [ -z "$$x" ]; then echo "cov: $$v not found in $(TB_MK)"; exit 1; fi; \
	done
	@for f in $(RTL_F_dmt) $(RTL_F_axi) $(MODELS_F) $(KNOWN_FAILING) $(COV_DIR)/exclusions.txt \
	  $(COV_DIR)/known_miss.txt; do \
	  if [ ! -f $$f ]; then echo "cov: $$f missing"; exit 1; fi; done

build: check
	@$(MAKE) --no-print-directory -f $(COV_MK) -j 2 bins

bins: $(BINS)

# MAKEFLAGS is cleared so that the C++ build of each testbench keeps its own job count
$(BUILD)/%/obj/Vrhn_tb: $(TB_SOURCES) $(TB_INCLUDES) $(MODEL_SOURCES) \
    $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/models/*)
	@mkdir -p $(BUILD)/$*/obj
	@echo "cov: building the $* testbench"
	@MAKEFLAGS= $(VERILATOR) $(FLAGS_$*) $(COV_FLAGS) -Mdir $(BUILD)/$*/obj -o Vrhn_tb \
	  -f $(MODELS_F) -f $(RTL_F_$*) $(TB_SOURCES) $(filter %.c,$(MODEL_SOURCES)) \
	  > $(BUILD)/$*/build.log 2>&1 || { tail -40 $(BUILD)/$*/build.log; exit 1; }

# every run of make top TEST=all for both variants, JOBS at a time, each writing its own data file
# the longest runs start first, so that they do not set the wall time at the end of the list
# only passing runs are merged, and a failure still ends in the summary so that the figures are seen
run: build
	@rm -rf $(BUILD)/dat $(BUILD)/logs $(BUILD)/annotated $(MERGED) $(BUILD)/times.txt
	@mkdir -p $(BUILD)/dat $(BUILD)/logs
	@runs=""; \
	for v in $(VARIANTS); do \
	  case $$v in dmt) tests="$(TESTS_dmt)";; axi) tests="$(TESTS_axi)";; esac; \
	  for t in $(LONG_TESTS); do \
	    case " $$tests " in *" $$t "*) runs="$$runs $$v:$$t:$(SEED)";; esac; \
	  done; \
	done; \
	for v in $(VARIANTS); do \
	  case $$v in dmt) tests="$(TESTS_dmt)";; axi) tests="$(TESTS_axi)";; esac; \
	  for s in $(RANDOM_SEEDS); do for t in $(RANDOM_TESTS); do \
	    case " $$runs " in *" $$v:$$t:$$s "*) ;; *) runs="$$runs $$v:$$t:$$s";; esac; done; done; \
	  for t in $$tests; do \
	    case " $$runs " in *" $$v:$$t:$(SEED) "*) ;; *) runs="$$runs $$v:$$t:$(SEED)";; esac; \
	  done; \
	done; \
	printf '%s\n' $$runs > $(BUILD)/runs.txt; \
	start=$$(date +%s); \
	xargs -P $(JOBS) -n 1 sh -c 'v=$${1%%:*}; r=$${1#*:}; t=$${r%%:*}; s=$${r#*:}; begin=$$(date +%s); \
	  timeout $(TEST_TIMEOUT) $(BUILD)/$$v/obj/Vrhn_tb +TEST=$$t +SEED=$$s \
	    +verilator+coverage+file+$(BUILD)/dat/$$v.$$t.$$s.dat > $(BUILD)/logs/$$v.$$t.$$s.log 2>&1; \
	  echo "$$v $$t $$s $$(( $$(date +%s) - begin ))" >> $(BUILD)/times.txt' run < $(BUILD)/runs.txt; \
	echo "cov: $$(wc -l < $(BUILD)/runs.txt) runs in $$(( $$(date +%s) - start )) s"; \
	failed=0; passed=""; \
	for r in $$runs; do \
	  v=$${r%%:*}; r=$${r#*:}; t=$${r%%:*}; s=$${r#*:}; \
	  log=$(BUILD)/logs/$$v.$$t.$$s.log; dat=$(BUILD)/dat/$$v.$$t.$$s.dat; \
	  reason=$$(awk -v t=$$t -v tv=$$t:$$v '$$1 == t || $$1 == tv { $$1 = ""; sub(/^ +/, ""); print; exit }' \
	    $(KNOWN_FAILING)); \
	  if grep -q "^TEST $$t SEED $$s PASSED" $$log; then \
	    passed="$$passed $$dat"; \
	    if [ -n "$$reason" ]; then echo "XPASS $$v $$t seed $$s"; else echo "PASS $$v $$t seed $$s"; fi; \
	  elif [ -n "$$reason" ]; then echo "KNOWN FAIL $$v $$t seed $$s ($$reason)"; \
	  else echo "FAIL $$v $$t seed $$s ($$log)"; failed=1; fi; \
	  if ! grep -q "^C '" $$dat 2>/dev/null; then echo "cov: no coverage data from $$v $$t seed $$s"; failed=1; fi; \
	done; \
	if [ -z "$$passed" ]; then echo "cov: no test passed"; echo "coverage: FAILED"; exit 1; fi; \
	$(VERILATOR_COVERAGE) --write $(MERGED) $$passed || exit 1; \
	$(VERILATOR_COVERAGE) --annotate $(BUILD)/annotated --annotate-all --annotate-min 1 $(MERGED) \
	  > $(BUILD)/annotate.log || exit 1; \
	$(PYTHON) $(COV_DIR)/summary.py --data $(MERGED) --annotated $(BUILD)/annotated \
	  --filelist $(RTL_F_dmt) --filelist $(RTL_F_axi) --exclusions $(COV_DIR)/exclusions.txt \
	  --known-miss $(COV_DIR)/known_miss.txt --report $(BUILD)/summary.txt || failed=1; \
	if [ $$failed -ne 0 ]; then echo "coverage: FAILED"; exit 1; fi; \
	echo "coverage: PASSED"
