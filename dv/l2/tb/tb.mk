TEST ?= all
SEED ?= 1
BUILD ?= build/tb_l2
JOBS ?= 2
NUM_SETS ?= 64
VERILATOR ?= verilator
TEST_TIMEOUT ?= 3600

TB_DIR := dv/l2/tb
MODEL_DIR := dv/l2/model
RTL_F := rtl/rhn_l2_top.f
MODELS_F := dv/models/models.f

TESTS := l2_register_reset_values l2_random l2_completion_paths l2_snoop_any_time l2_errors l2_reset_traffic l2_first_cycle_after_reset \
         l2_load_parks_on_retried_writeback l2_clean_shared_dirty_gives_up_line l2_grant_before_retry_ack \
         l2_request_meets_writeback_free l2_hits_beside_loads_parked_on_writeback \
         l2_snoop_after_compack_before_fill l2_flush_waits_for_outstanding_miss l2_mru_loses_copy_keeps_way \
         l2_clean_shared_comp_overtaken_by_snoop l2_store_after_snp_clean_shared \
         l2_hit_latency l2_hit_rate l2_partial_store_rate l2_hit_under_miss l2_miss_latency l2_miss_stream \
         l2_snoop_latency l2_snoop_crosses_fill l2_forward_to_evicted_line l2_all_ways_reserved l2_all_mshrs_busy \
         l2_all_slots_live l2_buffer_full l2_flush_under_snoops l2_flush_with_make_read_unique \
         l2_id_reuse_at_response \
         l2_error_log_fields l2_compack_behind_snoop_responses \
         l2_repeated_retry_to_writeback l2_link_down_at_first_idle l2_hits_beside_parked_loads \
         l2_dropped_flits l2_retry_ack_to_free_entries
# the flush target is for the full array, so it runs on its own build
FULL_SIZE_TESTS := l2_flush_full

TB_SOURCES := $(TB_DIR)/rhn_l2_tb_if.sv $(TB_DIR)/rhn_l2_tb_pkg.sv $(TB_DIR)/rhn_l2_tb_sva.sv $(TB_DIR)/rhn_l2_tb.sv
MODEL_SOURCES := $(MODEL_DIR)/rhn_l2_model.c $(MODEL_DIR)/rhn_l2_dpi.c $(MODEL_DIR)/rhn_l2_model.h

VERILATOR_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal --x-assign unique --x-initial unique \
                   -CFLAGS -O1 -Irtl -I$(MODEL_DIR) --top-module rhn_l2_tb

KNOWN_FAILING := dv/tests/cases/known_failing.txt

.PHONY: run build check

check:
	@if [ ! -f $(RTL_F) ]; then echo "tb l2: $(RTL_F) missing, the cache top is not built"; exit 1; fi
	@if [ ! -f $(MODELS_F) ]; then echo "tb l2: $(MODELS_F) missing"; exit 1; fi

$(BUILD)/sets%/Vrhn_l2_tb: $(TB_SOURCES) $(MODEL_SOURCES) $(wildcard rtl/*.sv rtl/*.f dv/models/*)
	@mkdir -p $(BUILD)/sets$*
	$(VERILATOR) $(VERILATOR_FLAGS) -GNumSets=$* -Mdir $(BUILD)/sets$* -o Vrhn_l2_tb \
	  -f $(MODELS_F) -f $(RTL_F) $(TB_SOURCES) $(MODEL_DIR)/rhn_l2_model.c $(MODEL_DIR)/rhn_l2_dpi.c \
	  > $(BUILD)/sets$*.log 2>&1 || { tail -40 $(BUILD)/sets$*.log; exit 1; }

ifeq ($(TEST),all)
SIZES := $(NUM_SETS) 1024
else ifneq ($(filter $(TEST),$(FULL_SIZE_TESTS)),)
SIZES := 1024
else
SIZES := $(NUM_SETS)
endif

build: check $(foreach size,$(SIZES),$(BUILD)/sets$(size)/Vrhn_l2_tb)

# every test prints PASS or FAIL with its name, and a test that prints neither has failed
run: build
	@mkdir -p $(BUILD)/logs
	@if [ "$(TEST)" = all ]; then runs="$(TESTS) $(FULL_SIZE_TESTS)"; else runs="$(TEST)"; fi; \
	case " $(TESTS) $(FULL_SIZE_TESTS) all " in *" $(TEST) "*) ;; *) echo "tb l2: no test $(TEST)"; exit 1;; esac; \
	failed=0; \
	for t in $$runs; do \
	  bin=$(BUILD)/sets$(NUM_SETS)/Vrhn_l2_tb; \
	  case " $(FULL_SIZE_TESTS) " in *" $$t "*) bin=$(BUILD)/sets1024/Vrhn_l2_tb;; esac; \
	  log=$(BUILD)/logs/$$t.$(SEED).log; \
	  timeout $(TEST_TIMEOUT) $$bin +TEST=$$t +SEED=$(SEED) > $$log 2>&1; \
	  reason=$$(awk -v t=$$t '$$1 == t { $$1 = ""; sub(/^ +/, ""); print; exit }' $(KNOWN_FAILING)); \
	  if grep -q "^PASS $$t" $$log; then \
	    if [ -n "$$reason" ]; then echo "XPASS $$t seed $(SEED)"; else echo "PASS $$t seed $(SEED)"; fi; \
	  elif [ -n "$$reason" ]; then echo "KNOWN FAIL $$t seed $(SEED) ($$reason)"; \
	  else echo "FAIL $$t seed $(SEED) ($$log)"; grep -m 8 -E "ERROR|FAIL" $$log || tail -5 $$log; failed=1; fi; \
	done; \
	exit $$failed
