VARIANT ?= dmt
TEST ?= all
SEED ?= 1
BUILD ?= build/tb_$(VARIANT)
JOBS ?= 2
VERILATOR ?= verilator
TEST_TIMEOUT ?= 3600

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
         axi_write_order axi_mem_errors \
         throughput domain_exit_under_load register_reset_values \
         hazard_back_to_back random_few_lines victim_insert_same_cycle saturation_small_filter retry_fairness \
         quiesce_grant_resend reset_mid_traffic exit_victim_bi throughput_saturation config_toggle_under_traffic \
         walk_changes errors_same_cycle victim_burst mem_order_waiters alloc_same_way_back_to_back \
         errors_flow_same_cycle snoop_errors_back_to_back make_invalid_writeback_crossing mem_order_two_waiters \
         error_request_in_chain retry_lane1_backpressure axi_wdata_first \
         read_entry_reuse home_read_same_line txdat_starved_reads axi_read_error_retired reset_mid_read \
         mem_read_error_after_exok mem_exok_not_error \
         txdat_return_alternation axi_unexpected_b \
         random random_small random_config
RANDOM_TESTS := random random_small random_config
RANDOM_SEEDS := 1 2 3

# tests of one variant only
#   read_dmt, read_dmt_sep: ReadNoSnp and ReadNoSnpSep with data straight to the requester exist only on the
#     subordinate port, and their home paths are covered by read_home and read_sep
#   dmt_read_then_snoop_before_data: needs subordinate data that bypasses the home
#   mem_read_error_after_exok, mem_exok_not_error: RespErr per SN RXDAT beat and on SN RXRSP, flits that only the
#     subordinate port has, while axi_mem_errors covers RRESP and BRESP
#   axi_mem_errors: SLVERR and DECERR on RRESP and BRESP, the AXI form of the memory errors in errors
#   axi_wdata_first: W beats taken ahead of their AW, which only a manager port can be offered
#   axi_read_error_retired: an entry retires before its memory data only where the AXI port returns that data
#     itself, and the DMT form of a read error on a retired entry is the ReadReceipt error in errors
#   txdat_return_alternation: only the AXI port's read data queue shares TXDAT with the data buffer
#   axi_unexpected_b: B responses whose BID names no write waiting for one, on the B channel that only the
#     manager port has
DMT_ONLY := read_dmt read_dmt_sep dmt_read_then_snoop_before_data mem_read_error_after_exok mem_exok_not_error
AXI_ONLY := axi_mem_errors axi_wdata_first axi_read_error_retired txdat_return_alternation axi_unexpected_b
OTHER_ONLY_dmt := $(AXI_ONLY)
OTHER_ONLY_axi := $(DMT_ONLY)
TESTS := $(filter-out $(OTHER_ONLY_$(VARIANT)),$(TESTS))

DEFINES_axi := +define+RHN_AXI

TB_SOURCES := $(TB_DIR)/rhn_tb_flow_probe.sv $(TB_DIR)/rhn_tb_pkg.sv $(TB_DIR)/rhn_tb.sv
TB_INCLUDES := $(wildcard $(TB_DIR)/*.svh)
MODEL_SOURCES := $(MODEL_DIR)/rhn_model.c $(MODEL_DIR)/rhn_dpi.c $(MODEL_DIR)/rhn_model.h

# -O1 builds in about 60% of the CPU time of -O2, and the tests run as fast
VERILATOR_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND \
                   --x-assign unique --x-initial unique -CFLAGS -O1 -Irtl -I$(TB_DIR) --top-module rhn_tb \
                   $(DEFINES_$(VARIANT))

BIN := $(BUILD)/obj/Vrhn_tb

# tests that fail on the design as it stands, one line each: name, or name:variant, then the reason
KNOWN_FAILING := dv/tests/cases/known_failing.txt

.PHONY: run build check_variant

check_variant:
	@if [ "$(VARIANT)" != "dmt" ] && [ "$(VARIANT)" != "axi" ]; then \
	  echo "tb: no top-level testbench for VARIANT=$(VARIANT)"; exit 1; fi
	@if [ ! -f $(RTL_F) ]; then echo "tb: $(RTL_F) missing"; exit 1; fi
	@if [ ! -f $(MODELS_F) ]; then echo "tb: $(MODELS_F) missing"; exit 1; fi

build: check_variant $(BIN)

$(BIN): $(TB_SOURCES) $(TB_INCLUDES) $(MODEL_SOURCES) $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/models/*)
	@mkdir -p $(BUILD)/obj
	$(VERILATOR) $(VERILATOR_FLAGS) -Mdir $(BUILD)/obj -o Vrhn_tb \
	  -f $(MODELS_F) -f $(RTL_F) $(TB_SOURCES) $(MODEL_DIR)/rhn_model.c $(MODEL_DIR)/rhn_dpi.c \
	  > $(BUILD)/build.log 2>&1 || { tail -40 $(BUILD)/build.log; exit 1; }

# TEST=all runs every test of the variant at SEED and the random tests on the fixed seeds as well, JOBS at a
# time, and reports them in the order of the list
run: build
	@mkdir -p $(BUILD)/logs
	@if [ ! -f $(KNOWN_FAILING) ]; then echo "tb: $(KNOWN_FAILING) missing"; exit 1; fi
	@if [ "$(TEST)" = "all" ]; then \
	  runs=""; \
	  for t in $(TESTS); do runs="$$runs $$t:$(SEED)"; done; \
	  for s in $(RANDOM_SEEDS); do for t in $(RANDOM_TESTS); do \
	    case " $$runs " in *" $$t:$$s "*) ;; *) runs="$$runs $$t:$$s";; esac; done; done; \
	else \
	  case " $(TESTS) " in *" $(TEST) "*) ;; \
	    *) echo "tb: test $(TEST) is not in the $(VARIANT) suite (see dv/tb/tb.mk)"; exit 1;; esac; \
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
