MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_SRC := $(filter-out %_test.c %_dpi.c,$(wildcard $(MODEL_DIR)/*.c))
MODEL_HDR := $(wildcard $(MODEL_DIR)/*.h) include/tbr_regs.h
MODEL_CFLAGS := -std=c99 -O2 -Wall -Wextra -Werror -Iinclude -I$(MODEL_DIR)
MODEL_VERILATOR_ROOT := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)

# The package parameters that the packing harness does not use are waived.
# The generated DPI header is forced into every C file, so a signature that
# differs from the import fails to compile.
MODEL_PACK_FLAGS := --binary -Wall --assert -Wno-UNUSEDPARAM --top-module tbr_pack_check \
	-CFLAGS "-O1 -I$(CURDIR)/$(MODEL_DIR) -I$(CURDIR)/include -include Vtbr_pack_check__Dpi.h" \
	-LDFLAGS -lm -j 2
MODEL_PACK_SRC := rtl/tbr_pkg.sv $(MODEL_DIR)/tbr_pack_check.sv \
	$(CURDIR)/$(MODEL_DIR)/tbr_pack_dpi_test.c $(CURDIR)/$(MODEL_DIR)/tbr_model_dpi.c \
	$(addprefix $(CURDIR)/,$(MODEL_SRC))

UNIT_TESTS += test-model

.PHONY: test-model

test-model: $(MODEL_BUILD)/tbr_model_test $(MODEL_BUILD)/tbr_model_dpi.o \
	$(MODEL_BUILD)/pack_large/Vtbr_pack_check $(MODEL_BUILD)/pack_small/Vtbr_pack_check
	$(MODEL_BUILD)/tbr_model_test
	$(MODEL_BUILD)/pack_large/Vtbr_pack_check
	$(MODEL_BUILD)/pack_small/Vtbr_pack_check

$(MODEL_BUILD)/tbr_model_test: $(MODEL_SRC) $(MODEL_DIR)/tbr_model_test.c $(MODEL_HDR)
	@mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CFLAGS) -o $@ $(MODEL_SRC) $(MODEL_DIR)/tbr_model_test.c -lm

# The DPI entry points only need to compile cleanly against svdpi.h here.
$(MODEL_BUILD)/tbr_model_dpi.o: $(MODEL_DIR)/tbr_model_dpi.c $(MODEL_HDR)
	@mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CFLAGS) -I$(MODEL_VERILATOR_ROOT)/include/vltstd -c -o $@ $<

$(MODEL_BUILD)/pack_large/Vtbr_pack_check: $(MODEL_PACK_SRC) $(MODEL_HDR)
	@mkdir -p $(MODEL_BUILD)/pack_large
	$(VERILATOR) $(MODEL_PACK_FLAGS) --Mdir $(MODEL_BUILD)/pack_large $(MODEL_PACK_SRC) \
	  -o Vtbr_pack_check > $(MODEL_BUILD)/pack_large.log 2>&1 || \
	  { tail -20 $(MODEL_BUILD)/pack_large.log; exit 1; }

$(MODEL_BUILD)/pack_small/Vtbr_pack_check: $(MODEL_PACK_SRC) $(MODEL_HDR)
	@mkdir -p $(MODEL_BUILD)/pack_small
	$(VERILATOR) $(MODEL_PACK_FLAGS) +define+TBR_BUILD_SMALL --Mdir $(MODEL_BUILD)/pack_small \
	  $(MODEL_PACK_SRC) -o Vtbr_pack_check > $(MODEL_BUILD)/pack_small.log 2>&1 || \
	  { tail -20 $(MODEL_BUILD)/pack_small.log; exit 1; }
