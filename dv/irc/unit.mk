IRC_TB := dv/irc/tbr_irc_tb.sv
IRC_INC := dv/common/tbr_random.svh dv/common/tbr_source.svh
IRC_RTL := rtl/tbr_pkg.sv rtl/tbr_irc_pkg.sv rtl/tbr_fifo.sv rtl/tbr_ram_1r1w.sv \
	rtl/tbr_irc_buffer.sv rtl/tbr_irc_apply_row.sv rtl/tbr_irc_apply.sv rtl/tbr_irc_lane_half.sv \
	rtl/tbr_irc_lane.sv rtl/tbr_irc_step.sv rtl/tbr_irc_scale_root.sv \
	rtl/tbr_irc_scale_entry.sv rtl/tbr_irc_scale.sv rtl/tbr_irc_factor.sv rtl/tbr_irc.sv
IRC_JOBS ?= 2
TB_C += dv/irc/tbr_irc_float.c
IRC_SEEDS ?= 1 2
# The bit-exact comparison with the reference model's tbr_irc functions
IRC_MODEL ?= 1

# Waived for the bench only: package parameters that other units use, and the
# bench's blocking updates, declaration initial values and counters shared by
# its monitors, which are intended.
IRC_FLAGS := --assert --x-assign unique --x-initial unique -Wall --timing --binary \
	-Wno-UNUSEDPARAM -Wno-BLKSEQ -Wno-UNUSEDSIGNAL -Wno-PROCASSINIT -Wno-MULTIDRIVENPROC \
	--build-jobs $(IRC_JOBS) -j $(IRC_JOBS) --top-module tbr_irc_tb +incdir+dv/common \
	-CFLAGS "-O0" -LDFLAGS -lm

# The model and the float reference come from the testbench's C library
IRC_LIB := $(BUILD)/tb/libtbc.a

.PHONY: test-irc

test-irc: $(BUILD)/irc/large/Vtbr_irc_tb $(BUILD)/irc/small/Vtbr_irc_tb
	@status=0; for b in large small; do for s in $(IRC_SEEDS); do \
	  log=$(BUILD)/irc/$$b-$$s.log; \
	  $(BUILD)/irc/$$b/Vtbr_irc_tb +verilator+rand+reset+2 +seed=$$s +model=$(IRC_MODEL) \
	    > $$log 2>&1; \
	  rc=$$?; grep -A10 "^tbr_irc bench" $$log; grep -v "^ \|^ERROR\|^- " $$log | tail -6; \
	  { [ $$rc -eq 0 ] && grep -q "^TEST PASSED" $$log; } || status=1; \
	done; done; exit $$status

# Verilator's own makefile does not see the library, so the old binary goes
# first to force the link.
$(BUILD)/irc/large/Vtbr_irc_tb: $(IRC_TB) $(IRC_INC) $(IRC_RTL) $(IRC_LIB)
	@mkdir -p $(BUILD)/irc/large
	rm -f $@
	$(VERILATOR) $(IRC_FLAGS) --Mdir $(BUILD)/irc/large $(IRC_RTL) $(IRC_TB) \
	  $(abspath $(IRC_LIB)) -o Vtbr_irc_tb

$(BUILD)/irc/small/Vtbr_irc_tb: $(IRC_TB) $(IRC_INC) $(IRC_RTL) $(IRC_LIB)
	@mkdir -p $(BUILD)/irc/small
	rm -f $@
	$(VERILATOR) $(IRC_FLAGS) +define+TBR_BUILD_SMALL --Mdir $(BUILD)/irc/small $(IRC_RTL) \
	  $(IRC_TB) $(abspath $(IRC_LIB)) -o Vtbr_irc_tb

UNIT_TESTS += test-irc

# Cases of the whitening review, one target each on the benches of test-irc,
# which make test builds first
IRC_CASE_TESTS := test-irc-w1 test-irc-w2 test-irc-w3 test-irc-w4 test-irc-w6
.PHONY: $(IRC_CASE_TESTS)

$(IRC_CASE_TESTS): test-irc-w%: $(BUILD)/irc/large/Vtbr_irc_tb $(BUILD)/irc/small/Vtbr_irc_tb
	@status=0; for b in large small; do \
	  log=$(BUILD)/irc/$$b-w$*.log; \
	  $(BUILD)/irc/$$b/Vtbr_irc_tb +verilator+rand+reset+2 +seed=1 +model=1 +case=$* > $$log 2>&1; \
	  rc=$$?; grep -A7 "^tbr_irc review" $$log; grep -m6 "^ERROR" $$log; \
	  { [ $$rc -eq 0 ] && grep -q "^TEST PASSED" $$log; } || status=1; \
	done; exit $$status

UNIT_TESTS += $(IRC_CASE_TESTS)
$(IRC_CASE_TESTS:%=$(BUILD)/unit/%.result): | $(BUILD)/unit/test-irc.result
