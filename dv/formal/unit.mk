VERILATOR ?= verilator
BUILD ?= build
SBY ?= sby

# One line per proof: a name, its .sby file and the task, if any
FORMAL_PROOFS := \
	fifo_depth4:tbr_fifo:depth4 \
	fifo_depth3:tbr_fifo:depth3 \
	cmd_small:tbr_cmd:small \
	cmd_large:tbr_cmd:large \
	ing:tbr_ing: \
	llr_small:tbr_llr:small \
	llr_large:tbr_llr:large \
	disp_pool_small:tbr_disp_pool:small \
	disp_pool_large:tbr_disp_pool:large \
	disp_small:tbr_disp:small \
	disp_large:tbr_disp:large \
	egr_small:tbr_egr:small \
	egr_large:tbr_egr:large

FORMAL_SV := $(wildcard dv/formal/*.sv)
FORMAL_RTL := rtl/tbr_pkg.sv rtl/tbr_fifo.sv rtl/tbr_ram_1r1w.sv rtl/tbr_cmd.sv \
	rtl/tbr_ing_out.sv rtl/tbr_ing.sv rtl/tbr_llr.sv rtl/tbr_disp_queue.sv rtl/tbr_disp_pool.sv \
	rtl/tbr_disp.sv \
	rtl/tbr_egr_lane.sv rtl/tbr_egr.sv \
	rtl/tbr_srch_pkg.sv rtl/tbr_list_level.sv rtl/tbr_list.sv rtl/tbr_srch_expand.sv rtl/tbr_srch.sv
# The stand-in expansion is for the proofs only, and the bench runs the real one.
FORMAL_TB_SV := $(filter-out dv/formal/tbr_fv_tb.sv dv/formal/tbr_fv_srch_expand.sv,$(FORMAL_SV)) \
	dv/formal/tbr_fv_tb.sv
FORMAL_SEEDS ?= 1 2 3

# Bench waivers: package parameters that other units use, harness outputs and
# formal-only history registers that no concurrent property reads, blocking
# stimulus on the falling edge and bench declarations with initial values. The
# flop FIFO's own count check is constant at DEPTH = 3, where the count width
# is exactly full. The bench forces two counters close to saturation, which
# Verilator reports as a second driver.
FORMAL_SVA_FLAGS := --assert --x-assign unique --x-initial unique -Wall --timing --binary \
	-Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-BLKSEQ -Wno-PROCASSINIT -Wno-CMPCONST -Wno-MULTIDRIVEN \
	--build-jobs 2 -j 2 +define+TBR_BUILD_SMALL --top-module tbr_fv_tb -CFLAGS -O0

.PHONY: formal test-formal-sva

# A proof passes only when sby reports PASS. FAIL, UNKNOWN, ERROR and a
# timeout all count as failures.
formal:
	@mkdir -p $(BUILD)/formal; status=0; start=$$(date +%s); \
	for p in $(FORMAL_PROOFS); do \
	  name=$${p%%:*}; rest=$${p#*:}; file=$${rest%%:*}; task=$${rest#*:}; \
	  t0=$$(date +%s); \
	  TMPDIR=/tmp timeout 600 $(SBY) -f -d $(BUILD)/formal/$$name dv/formal/$$file.sby $$task \
	    > $(BUILD)/formal/$$name.log 2>&1; rc=$$?; \
	  result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(BUILD)/formal/$$name.log | tail -1); \
	  [ -n "$$result" ] || result=ERROR; \
	  [ $$rc -eq 0 ] && [ "$$result" = PASS ] || { status=1; [ $$rc -eq 124 ] && result=TIMEOUT; }; \
	  printf '%-7s %-16s %4ss  (%s)\n' "$$result" "$$name" "$$(( $$(date +%s) - t0 ))" \
	    "$(BUILD)/formal/$$name.log"; \
	done; \
	echo "formal: $$(( $$(date +%s) - start ))s"; exit $$status

$(BUILD)/formal/sva/Vtbr_fv_tb: $(FORMAL_TB_SV) $(FORMAL_RTL)
	@mkdir -p $(BUILD)/formal/sva
	rm -f $@
	$(VERILATOR) $(FORMAL_SVA_FLAGS) --Mdir $(BUILD)/formal/sva $(FORMAL_RTL) $(FORMAL_TB_SV) \
	  -o Vtbr_fv_tb

test-formal-sva: $(BUILD)/formal/sva/Vtbr_fv_tb
	@status=0; for s in $(FORMAL_SEEDS); do \
	  log=$(BUILD)/formal/sva/seed-$$s.log; \
	  $(BUILD)/formal/sva/Vtbr_fv_tb +verilator+rand+reset+2 +verilator+seed+$$s > $$log 2>&1; \
	  rc=$$?; echo "formal properties as SVA, seed $$s:"; grep -E "pops|grants|holds|evictions|TEST|Error" $$log; \
	  { [ $$rc -eq 0 ] && grep -q "^TEST PASSED" $$log; } || status=1; \
	done; exit $$status

UNIT_TESTS += test-formal-sva
