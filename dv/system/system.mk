VARIANT ?= dmt
TEST ?= all
SEED ?= 1
BUILD ?= build/system_$(VARIANT)
JOBS ?= 2
VERILATOR ?= verilator
TEST_TIMEOUT ?= 600

TB_DIR := dv/system
RTL_F := rtl/rhn_top_$(VARIANT).f
L2_F := rtl/rhn_l2_top.f
MODELS_F := dv/models/models.f

TESTS := system_random_few_lines system_random_many_lines system_config_under_traffic system_cache_reset \
         system_exit_read_unique_in_flight system_exit_under_traffic system_make_read_unique_race system_snoop_crosses_writeback \
         system_forward_to_evicting_owner system_victim_with_waiting_request
RANDOM_TESTS := system_random_few_lines system_random_many_lines
RANDOM_SEEDS := 1 2 3

DEFINES_axi := +define+RHN_AXI
TB_SOURCES := $(TB_DIR)/rhn_sys_tb.sv
TB_INCLUDES := $(wildcard $(TB_DIR)/*.svh)

VERILATOR_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND \
                   --x-assign unique --x-initial unique -CFLAGS -O1 -Irtl -I$(TB_DIR) --top-module rhn_sys_tb \
                   --unroll-count 1 \
                   $(DEFINES_$(VARIANT))

# the cache file list also names the shared library, which the slice list already brings in
BIN := $(BUILD)/obj/Vrhn_sys_tb
KNOWN_FAILING := dv/tests/cases/known_failing.txt

.PHONY: run build check

check:
	@if [ "$(VARIANT)" != "dmt" ] && [ "$(VARIANT)" != "axi" ]; then \
	  echo "system: no build for VARIANT=$(VARIANT)"; exit 1; fi
	@for f in $(RTL_F) $(L2_F) $(MODELS_F); do \
	  if [ ! -f $$f ]; then echo "system: $$f missing"; exit 1; fi; done

build: check $(BIN)

$(BIN): $(TB_SOURCES) $(TB_INCLUDES) $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/models/*)
	@mkdir -p $(BUILD)/obj
	$(VERILATOR) $(VERILATOR_FLAGS) -Mdir $(BUILD)/obj -o Vrhn_sys_tb \
	  -f $(MODELS_F) -f $(RTL_F) $$(grep -v '^-f' $(L2_F)) \
	  $(TB_SOURCES) > $(BUILD)/build.log 2>&1 || { tail -40 $(BUILD)/build.log; exit 1; }

# TEST=all runs every test at SEED and the random tests on the fixed seeds as well, JOBS at a time
run: build
	@mkdir -p $(BUILD)/logs
	@if [ "$(TEST)" = "all" ]; then \
	  runs=""; \
	  for t in $(TESTS); do runs="$$runs $$t:$(SEED)"; done; \
	  for s in $(RANDOM_SEEDS); do for t in $(RANDOM_TESTS); do \
	    case " $$runs " in *" $$t:$$s "*) ;; *) runs="$$runs $$t:$$s";; esac; done; done; \
	else \
	  case " $(TESTS) " in *" $(TEST) "*) ;; \
	    *) echo "system: no test $(TEST) (see dv/system/system.mk)"; exit 1;; esac; \
	  runs="$(TEST):$(SEED)"; \
	fi; \
	printf '%s\n' $$runs | xargs -P $(JOBS) -n 1 sh -c \
	  'timeout $(TEST_TIMEOUT) $(BIN) +TEST=$${1%%:*} +SEED=$${1#*:} > $(BUILD)/logs/$${1%%:*}.$${1#*:}.log 2>&1' run; \
	failed=0; \
	for r in $$runs; do \
	  t=$${r%%:*}; s=$${r#*:}; \
	  log=$(BUILD)/logs/$$t.$$s.log; \
	  reason=$$(awk -v t=$$t -v v=$$t:$(VARIANT) '$$1 == t || $$1 == v { $$1 = ""; sub(/^ +/, ""); print; exit }' \
	    $(KNOWN_FAILING)); \
	  if grep -q "^TEST $$t SEED $$s PASSED" $$log; then \
	    if [ -n "$$reason" ]; then echo "XPASS $$t seed $$s"; else echo "PASS $$t seed $$s"; fi; \
	  elif [ -n "$$reason" ]; then echo "KNOWN FAIL $$t seed $$s ($$reason)"; \
	  else echo "FAIL $$t seed $$s ($$log)"; grep -m 8 -E "ERROR|Error|FAILED|Assertion" $$log || tail -5 $$log; failed=1; fi; \
	done; \
	exit $$failed
