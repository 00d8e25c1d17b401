BUILD ?= build/l2model
CC ?= cc
CFLAGS ?= -Wall -Wextra -O2

MODEL_DIR := dv/l2/model

.PHONY: check

$(BUILD)/check: $(MODEL_DIR)/rhn_l2_model.c $(MODEL_DIR)/rhn_l2_model.h $(MODEL_DIR)/rhn_l2_model_check.c
	@mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -o $@ $(MODEL_DIR)/rhn_l2_model_check.c $(MODEL_DIR)/rhn_l2_model.c

# the model prints every mismatch it is shown on purpose, so only the verdict is kept
check: $(BUILD)/check
	@$(BUILD)/check 2>$(BUILD)/check.log
