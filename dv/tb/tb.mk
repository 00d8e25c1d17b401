VARIANT ?= dmt
TEST ?= all
SEED ?= 1
BUILD ?= build/tb_$(VARIANT)
JOBS ?= 2
VERILATOR ?= verilator

TB_DIR := dv/tb
MODEL_DIR := dv/model
RTL_F := rtl/rhn_top_$(VARIANT).f
MODELS_F := dv/models/models.f

TESTS := smoke read_home read_sep read_dmt read_dmt_sep forward snoop_data make_read_unique writes cmo errors \
         retry quiesce latency link_toggle victims victim_window way_disable domain_exit exit_victim reset \
         compack_before_snprespfwded read_once_holder_writes_after_snoop read_unique_sd_with_sharers_no_forward \
         mru_loses_copy_to_back_invalidation mru_loses_copy_to_racing_read_unique stale_writeback_dropped \
         writeback_snoop_crossing forward_to_silently_evicted_owner dmt_read_then_snoop_before_data \
         evict_retried_then_read_shared victim_bi_with_waiting_request exit_with_read_unique_in_flight \
         mem_write_txnid_reuse ordered_read_snoop victim_token_deadlock idle_with_mem_writes reset_link_credits \
         throughput domain_exit_under_load \
         random random_small
RANDOM_TESTS := random random_small
RANDOM_SEEDS := 1 2 3

TB_SOURCES := $(TB_DIR)/rhn_tb_flow_probe.sv $(TB_DIR)/rhn_tb_pkg.sv $(TB_DIR)/rhn_tb.sv
TB_INCLUDES := $(TB_DIR)/rhn_tb_tests.svh
MODEL_SOURCES := $(MODEL_DIR)/rhn_model.c $(MODEL_DIR)/rhn_dpi.c $(MODEL_DIR)/rhn_model.h

VERILATOR_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND \
                   --x-assign unique --x-initial unique -CFLAGS -O2 -Irtl -I$(TB_DIR) --top-module rhn_tb

BIN := $(BUILD)/obj/Vrhn_tb

# tests that fail on the design as it stands, one line each: name, then the reason
KNOWN_FAILING := dv/tests/cases/known_failing.txt

.PHONY: run build check_variant

check_variant:
	@if [ "$(VARIANT)" != "dmt" ]; then \
	  echo "tb: no top-level testbench for VARIANT=$(VARIANT)"; exit 1; fi
	@if [ ! -f $(RTL_F) ]; then echo "tb: $(RTL_F) missing"; exit 1; fi
	@if [ ! -f $(MODELS_F) ]; then echo "tb: $(MODELS_F) missing"; exit 1; fi

build: check_variant $(BIN)

$(BIN): $(TB_SOURCES) $(TB_INCLUDES) $(MODEL_SOURCES) $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/models/*)
	@mkdir -p $(BUILD)/obj
	$(VERILATOR) $(VERILATOR_FLAGS) -Mdir $(BUILD)/obj -o Vrhn_tb \
	  -f $(MODELS_F) -f $(RTL_F) $(TB_SOURCES) $(MODEL_DIR)/rhn_model.c $(MODEL_DIR)/rhn_dpi.c \
	  > $(BUILD)/build.log 2>&1 || { tail -40 $(BUILD)/build.log; exit 1; }

# TEST=all runs every test at SEED and the random tests on the fixed seeds as well
run: build
	@mkdir -p $(BUILD)/logs
	@failed=0; \
	if [ "$(TEST)" = "all" ]; then \
	  runs=""; \
	  for t in $(TESTS); do runs="$$runs $$t:$(SEED)"; done; \
	  for s in $(RANDOM_SEEDS); do for t in $(RANDOM_TESTS); do \
	    case " $$runs " in *" $$t:$$s "*) ;; *) runs="$$runs $$t:$$s";; esac; done; done; \
	else \
	  runs="$(TEST):$(SEED)"; \
	fi; \
	if [ ! -f $(KNOWN_FAILING) ]; then echo "tb: $(KNOWN_FAILING) missing"; exit 1; fi; \
	for r in $$runs; do \
	  t=$${r%%:*}; s=$${r#*:}; \
	  log=$(BUILD)/logs/$$t.$$s.log; \
	  reason=$$(awk -v t=$$t '$$1 == t { $$1 = ""; sub(/^ +/, ""); print; exit }' $(KNOWN_FAILING)); \
	  $(BIN) +TEST=$$t +SEED=$$s > $$log 2>&1; \
	  if grep -q "^TEST $$t SEED $$s PASSED" $$log; then \
	    if [ -n "$$reason" ]; then echo "XPASS $$t seed $$s"; else echo "PASS $$t seed $$s"; fi; \
	  elif [ -n "$$reason" ]; then echo "KNOWN FAIL $$t seed $$s ($$reason)"; \
	  else echo "FAIL $$t seed $$s ($$log)"; grep -m 8 -E "ERROR|Error|FAILED|Assertion" $$log || tail -5 $$log; failed=1; fi; \
	done; \
	exit $$failed
