VERILATOR ?= verilator
BUILD ?= build
SBY ?= sby

# One line per proof: a name, its .sby file and the task, if any. The longest
# proofs come first, so the parallel runs finish close together. The whole-merge
# proof of the large build's leaf merge (task leaf_large of tbr_list.sby) is
# left out, because it does not finish, and the stage proofs of stages_large
# stand in for it.
FORMAL_PROOFS := \
	list_stages_large:tbr_list:stages_large \
	list_a_large:tbr_list:a_large \
	srch_small:tbr_srch:small \
	list_b_large:tbr_list:b_large \
	list_sorted_large:tbr_list:sorted_large \
	ing:tbr_ing: \
	cmd_large:tbr_cmd:large \
	list_leaf_small:tbr_list:leaf_small \
	srch_large:tbr_srch:large \
	flow_small:tbr_flow:small \
	list_sorted_small:tbr_list:sorted_small \
	srch_cover:tbr_srch:cover_small \
	list_a_small:tbr_list:a_small \
	list_b_small:tbr_list:b_small \
	flow_large:tbr_flow:large \
	cmd_small:tbr_cmd:small \
	llr_large:tbr_llr:large \
	flow_cover:tbr_flow:cover_small \
	egr_large:tbr_egr:large \
	expand_large:tbr_expand:large \
	llr_small:tbr_llr:small \
	disp_large:tbr_disp:large \
	egr_small:tbr_egr:small \
	disp_small:tbr_disp:small \
	expand_small:tbr_expand:small \
	disp_pool_small:tbr_disp_pool:small \
	disp_pool_large:tbr_disp_pool:large \
	cmd_flight_large:tbr_cmd_flight:large \
	cmd_flight_small:tbr_cmd_flight:small \
	fifo_depth3:tbr_fifo:depth3 \
	fifo_depth4:tbr_fifo:depth4

FORMAL_SV := $(wildcard dv/formal/*.sv)
FORMAL_RTL := rtl/tbr_pkg.sv rtl/tbr_fifo.sv rtl/tbr_ram_1r1w.sv rtl/tbr_cmd_flight.sv rtl/tbr_cmd.sv \
	rtl/tbr_ing_out.sv rtl/tbr_ing.sv rtl/tbr_llr_pkg.sv rtl/tbr_llr_leaf.sv rtl/tbr_llr_bit.sv rtl/tbr_llr.sv \
	rtl/tbr_disp_queue.sv rtl/tbr_disp_pool.sv \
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
# bench forces two counters close to saturation, which Verilator reports as a
# second driver.
FORMAL_SVA_FLAGS := --assert --x-assign unique --x-initial unique -Wall --timing --binary \
	-Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-BLKSEQ -Wno-PROCASSINIT -Wno-MULTIDRIVEN \
	--build-jobs 2 -j 2 +define+TBR_BUILD_SMALL --top-module tbr_fv_tb -CFLAGS -O0

FORMAL_JOBS ?= 2
# The limit is on each process's CPU time, because on a small machine the
# proofs share their cores with the other CI stages. The wall-clock limit only
# stops a proof that hangs without using the CPU.
FORMAL_TIMEOUT ?= 1800
FORMAL_WALL_LIMIT ?= 3600
FORMAL_NAMES := $(foreach p,$(FORMAL_PROOFS),$(firstword $(subst :, ,$(p))))
formal_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(FORMAL_PROOFS))))

.PHONY: formal test-formal-sva FORCE

# A proof passes only when sby reports PASS. FAIL, UNKNOWN, ERROR and a
# timeout all count as failures. Proofs run FORMAL_JOBS at a time. Each
# result line gives the wall time and the CPU time of sby and every process
# it ran, which the shell's times builtin reports once sby has ended.
formal:
	@mkdir -p $(BUILD)/formal; rm -f $(BUILD)/formal/*.result; start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) \
	  $(patsubst %,$(BUILD)/formal/%.result,$(FORMAL_NAMES)) > /dev/null 2>&1; \
	status=0; for name in $(FORMAL_NAMES); do \
	  if [ -f $(BUILD)/formal/$$name.result ]; then cat $(BUILD)/formal/$$name.result; \
	  else echo "ERROR   $$name (no result)"; status=1; fi; \
	  grep -q '^PASS' $(BUILD)/formal/$$name.result 2>/dev/null || status=1; \
	done; \
	cpu=$$(cat $(BUILD)/formal/*.result 2>/dev/null | awk '{ sum += $$5 } END { print sum + 0 }'); \
	echo "formal: $$(( $$(date +%s) - start ))s with $(FORMAL_JOBS) jobs, $$cpu CPU seconds"; exit $$status

$(BUILD)/formal/%.result: FORCE
	@t0=$$(date +%s); \
	(ulimit -t $(FORMAL_TIMEOUT); TMPDIR=/tmp timeout $(FORMAL_WALL_LIMIT) $(SBY) -f -d $(BUILD)/formal/$* \
	  dv/formal/$(call formal_field,$*,2).sby $(call formal_field,$*,3)) > $(BUILD)/formal/$*.log 2>&1; \
	rc=$$?; times > $(BUILD)/formal/$*.times; \
	cpu=$$($(call times_cpu,$(BUILD)/formal/$*.times)); rm -f $(BUILD)/formal/$*.times; \
	result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(BUILD)/formal/$*.log | tail -1); \
	[ -n "$$result" ] || result=ERROR; [ $$rc -eq 124 ] && result=TIMEOUT; \
	[ $$rc -eq 0 ] || [ "$$result" != PASS ] || result=ERROR; \
	printf '%-7s %-18s %5ss wall %5ss CPU  (%s)\n' "$$result" "$*" "$$(( $$(date +%s) - t0 ))" \
	  "$$cpu" "$(BUILD)/formal/$*.log" > $@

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
