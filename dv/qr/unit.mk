VERILATOR ?= verilator
BUILD ?= build

QR_TB := dv/qr/tbr_qr.vlt dv/qr/tbr_qr_tb.sv
QR_INC := dv/common/tbr_random.svh dv/common/tbr_source.svh
QR_RTL := rtl/tbr_pkg.sv rtl/tbr_qr_pkg.sv rtl/tbr_rot_pkg.sv rtl/tbr_fifo.sv rtl/tbr_ram_1r1w.sv \
	rtl/tbr_qr_rsqrt.sv rtl/tbr_qr_scale.sv rtl/tbr_qr_cordic.sv rtl/tbr_qr_pivot.sv \
	rtl/tbr_qr_step.sv rtl/tbr_qr_out.sv rtl/tbr_qr.sv rtl/tbr_rot_row.sv rtl/tbr_rot.sv
QR_JOBS ?= 2
TB_C += dv/qr/tbr_qr_float.c

# Waived for the bench only: package parameters that other units use, and the
# bench's blocking updates, declaration initial values and counters shared by
# its monitors, which are intended.
QR_FLAGS := --assert --x-assign unique --x-initial unique -Wall --timing --binary \
	-Wno-UNUSEDPARAM -Wno-BLKSEQ -Wno-UNUSEDSIGNAL -Wno-PROCASSINIT -Wno-MULTIDRIVENPROC \
	--build-jobs $(QR_JOBS) -j $(QR_JOBS) --top-module tbr_qr_tb +incdir+dv/common \
	-LDFLAGS -lm $(UNIT_COV_FLAGS)
# The large bench is compiled at -O1, which costs half a minute to a minute
# more CPU time than -O0 and makes its runs ten times faster. The small
# bench runs for seconds, so -O0 costs less there.
QR_OPT_large := -O1
QR_OPT_small := -O0

# The model and the float reference come from the testbench's C library
QR_LIB := $(BUILD)/tb/libtbc.a

.PHONY: test-qr
QR_SEEDS ?= 1 22
# Extra plusargs, for example +rate_groups=20000 for tighter flag rates
QR_ARGS ?=
UNIT_PASS_qr := ^TEST PASSED

test-qr: $(BUILD)/qr/large/Vtbr_qr_tb $(BUILD)/qr/small/Vtbr_qr_tb
	@status=0; $(foreach b,large small,$(foreach s,$(QR_SEEDS), \
	  $(call unit_run,qr/$(b),+seed=$(s) $(QR_ARGS),$(BUILD)/qr/$(b)-$(s).log); \
	  echo "tbr_qr bench, $(b) build, seed $(s):"; grep -v "^ " $(BUILD)/qr/$(b)-$(s).log | tail -20 | head -17;)) \
	exit $$status

# Verilator's own makefile does not see the library, so the old binary goes
# first to force the link.
$(BUILD)/qr/large/Vtbr_qr_tb: $(QR_TB) $(QR_INC) $(QR_RTL) $(QR_LIB) $(UNIT_COV_STAMP)
	@mkdir -p $(BUILD)/qr/large
	rm -f $@
	$(VERILATOR) $(QR_FLAGS) -CFLAGS $(QR_OPT_large) --Mdir $(BUILD)/qr/large $(QR_RTL) $(QR_TB) \
	  $(abspath $(QR_LIB)) -o Vtbr_qr_tb

$(BUILD)/qr/small/Vtbr_qr_tb: $(QR_TB) $(QR_INC) $(QR_RTL) $(QR_LIB) $(UNIT_COV_STAMP)
	@mkdir -p $(BUILD)/qr/small
	rm -f $@
	$(VERILATOR) $(QR_FLAGS) -CFLAGS $(QR_OPT_small) +define+TBR_BUILD_SMALL --Mdir $(BUILD)/qr/small \
	  $(QR_RTL) $(QR_TB) $(abspath $(QR_LIB)) -o Vtbr_qr_tb

# Near-zero 1024-QAM channels (entries of about 1 LSB, sigma squared under
# 41), where the forward sigma G check is tightest. The run uses the large
# bench of test-qr, and make test starts it after test-qr, which builds it.
.PHONY: test-qr-tiny
test-qr-tiny: $(BUILD)/qr/large/Vtbr_qr_tb
	@status=0; $(call unit_run,qr/large,+seed=1 +tiny_groups=3000,$(BUILD)/qr/large-tiny.log); \
	echo "tbr_qr bench, large build, seed 1, 3000 tiny groups:"; \
	grep -v "^ " $(BUILD)/qr/large-tiny.log | tail -20 | head -17; \
	exit $$status

UNIT_TESTS += test-qr test-qr-tiny
$(BUILD)/unit/test-qr-tiny.result: | $(BUILD)/unit/test-qr.result
