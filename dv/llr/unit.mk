VERILATOR ?= verilator
BUILD ?= build

LLR_TB := dv/llr/tbr_llr_tb.sv
LLR_RTL := rtl/tbr_pkg.sv rtl/tbr_llr_pkg.sv rtl/tbr_fifo.sv rtl/tbr_llr_leaf.sv rtl/tbr_llr_bit.sv \
	rtl/tbr_llr.sv
LLR_JOBS ?= 2

# The bench is built once per build, since the records differ in width.
# Waived for the bench only: package parameters that other units use, and the
# scoreboard's blocking updates and wide loop variables, which are intended.
# Each run takes about two seconds, so the C++ is compiled with the top-level
# testbench's optimization levels, which build in a fifth less time than -O1.
LLR_FLAGS := --assert --x-assign unique --x-initial unique -Wall --timing --binary \
	-Wno-UNUSEDPARAM -Wno-BLKSEQ -Wno-UNUSEDSIGNAL \
	--build-jobs $(LLR_JOBS) -j $(LLR_JOBS) --top-module tbr_llr_tb \
	-CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/include" -LDFLAGS -lm $(UNIT_COV_FLAGS) \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# The model comes from the testbench's C library
LLR_LIB := $(BUILD)/tb/libtbc.a

UNIT_PASS_llr := ^TEST PASSED

.PHONY: test-llr
test-llr: $(BUILD)/llr/large/Vtbr_llr_tb $(BUILD)/llr/small/Vtbr_llr_tb
	@status=0; $(foreach b,large small, \
	  echo "$(BUILD)/llr/$(b)/Vtbr_llr_tb +verilator+rand+reset+2"; \
	  $(call unit_run,llr/$(b),,$(BUILD)/llr/$(b).log); tail -3 $(BUILD)/llr/$(b).log;) \
	exit $$status

# Verilator's own makefile does not see the library, so the old binary goes
# first to force the link.
$(BUILD)/llr/large/Vtbr_llr_tb: $(LLR_TB) $(LLR_RTL) $(LLR_LIB) $(UNIT_COV_STAMP)
	@mkdir -p $(BUILD)/llr/large
	rm -f $@
	$(VERILATOR) $(LLR_FLAGS) --Mdir $(BUILD)/llr/large $(LLR_RTL) $(LLR_TB) \
	  $(abspath $(LLR_LIB)) -o Vtbr_llr_tb

$(BUILD)/llr/small/Vtbr_llr_tb: $(LLR_TB) $(LLR_RTL) $(LLR_LIB) $(UNIT_COV_STAMP)
	@mkdir -p $(BUILD)/llr/small
	rm -f $@
	$(VERILATOR) $(LLR_FLAGS) +define+TBR_BUILD_SMALL --Mdir $(BUILD)/llr/small $(LLR_RTL) \
	  $(LLR_TB) $(abspath $(LLR_LIB)) -o Vtbr_llr_tb

UNIT_TESTS += test-llr
