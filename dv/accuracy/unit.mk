PYTHON ?= python3
ACC_CC ?= gcc
ACC_BUILD := $(BUILD)/accuracy
ACC_JOBS ?= 2
# Reduced runs for iteration, for example ACC_ARGS="--runs white --white-vectors 20000"
ACC_ARGS ?=

ACC_MODEL := $(filter-out %_test.c %_dpi.c,$(wildcard dv/model/*.c))
ACC_BACK := dv/model/tbr_pool.c dv/model/tbr_search.c dv/model/tbr_llr.c
ACC_HEADERS := $(wildcard dv/model/*.h dv/accuracy/*.h include/*.h)
ACC_CFLAGS := -O2 -std=gnu11 -Wall -Wextra -Iinclude -Idv/model -Idv/accuracy
ACC_OBJ_DIR := $(ACC_BUILD)/obj

# The back end and the accuracy sources must build without a warning.
ACC_OWN := $(ACC_BACK) $(wildcard dv/accuracy/*.c)

$(ACC_OBJ_DIR)/%.o: dv/model/%.c $(ACC_HEADERS)
	@mkdir -p $(ACC_OBJ_DIR)
	$(ACC_CC) $(ACC_CFLAGS) $(if $(filter $<,$(ACC_OWN)),-Werror) -c $< -o $@

$(ACC_OBJ_DIR)/%.o: dv/accuracy/%.c $(ACC_HEADERS)
	@mkdir -p $(ACC_OBJ_DIR)
	$(ACC_CC) $(ACC_CFLAGS) -Werror -c $< -o $@

ACC_MODEL_OBJ := $(patsubst dv/model/%.c,$(ACC_OBJ_DIR)/%.o,$(ACC_MODEL)) $(ACC_OBJ_DIR)/tbr_chain.o

$(ACC_BUILD)/tbr_single: $(ACC_OBJ_DIR)/tbr_single.o $(ACC_MODEL_OBJ)
	$(ACC_CC) $^ -lm -o $@

$(ACC_BUILD)/tbr_back_test: $(ACC_OBJ_DIR)/tbr_back_test.o $(ACC_OBJ_DIR)/tbr_ref.o $(ACC_MODEL_OBJ)
	$(ACC_CC) $^ -lm -o $@

$(ACC_BUILD)/tbr_accuracy: $(ACC_OBJ_DIR)/tbr_accuracy.o $(ACC_OBJ_DIR)/tbr_ref.o $(ACC_MODEL_OBJ)
	$(ACC_CC) $^ -lm -o $@

.PHONY: test-back test-py3gpp accuracy

test-back: $(ACC_BUILD)/tbr_back_test
	$(ACC_BUILD)/tbr_back_test

test-py3gpp: $(ACC_BUILD)/tbr_single
	$(PYTHON) dv/accuracy/tbr_py3gpp.py $(ACC_BUILD)/tbr_single

accuracy: $(ACC_BUILD)/tbr_accuracy
	$(PYTHON) dv/accuracy/tbr_accuracy.py $(ACC_BUILD)/tbr_accuracy --jobs $(ACC_JOBS) $(ACC_ARGS)

UNIT_TESTS += test-back test-py3gpp
