VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
BUILD ?= build
SHELL := /bin/bash
TEST_TIMEOUT ?= 900
# The large top generates about 100 MB of C++, which gcc compiles in a few
# minutes at -O0 and in far longer with optimization.
TB_OPT ?= -O0
JOBS ?= $(shell n=$$(nproc); [ $$n -gt 2 ] && n=2; echo $$n)

BUILDS := large small
TOP := tbr_top
RTL := $(wildcard rtl/*.sv)

TB_DIR := dv/tb
TB_SV := $(TB_DIR)/tbr_tb.sv $(TB_DIR)/tbr_tests.svh $(TB_DIR)/tbr_tb.vlt
# The model's C sources, less any file with its own main (self-tests)
TB_C := $(wildcard $(TB_DIR)/*.c) $(shell grep -L '^int main' $(filter-out %_test.c,$(wildcard dv/model/*.c)) 2>/dev/null)
TB_H := $(wildcard $(TB_DIR)/*.h dv/model/*.h include/*.h)
TEST_LIST := dv/tests/cases/tests.txt
KNOWN_ISSUES := dv/tests/cases/known_issues.txt
VERILATOR_ROOT_DIR := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)
CC ?= gcc
TB_CFLAGS := -O2 -std=gnu11 -Wall -Iinclude -Idv/model -I$(TB_DIR) \
	-I$(VERILATOR_ROOT_DIR)/include -I$(VERILATOR_ROOT_DIR)/include/vltstd

# Random initial state everywhere, assertions on. RTL warnings are fatal in
# lint, where each waiver has its reason, and only logged here. The C side is
# built by gcc as C into one library, because Verilator would compile it as
# C++.
VERILATOR_FLAGS := --assert --x-assign unique --x-initial unique -Wall -Wno-fatal --timing --binary \
	--timescale 1ns/1ps \
	--build-jobs $(JOBS) -j $(JOBS) -MAKEFLAGS "OPT_FAST=$(TB_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O1"

UNIT_TESTS :=
-include dv/*/unit.mk
include syn/syn.mk

.PHONY: all lint elab test test-top test-long ci clean mutants $(addprefix lint-,$(BUILDS)) \
	$(addprefix elab-,$(BUILDS)) $(addprefix tb-,$(BUILDS)) filelist-check

all: ci

# Every mutant of dv/mutants/mutants.tsv against its test, outside CI
mutants:
	bash dv/mutants/run.sh -j $(JOBS)

# Every stage runs even when an earlier one fails, so one run shows them all
# The closing line counts the tests and, as failures, any other stage that failed
ci:
	@mkdir -p $(BUILD); status=0; stages_failed=0; \
	for stage in lint test elab formal; do \
	  $(MAKE) --no-print-directory $$stage 2>&1 | tee $(BUILD)/ci-$$stage.log; \
	  if [ $${PIPESTATUS[0]} -ne 0 ]; then \
	    echo "make $$stage failed"; status=1; \
	    [ $$stage = test ] || stages_failed=$$((stages_failed+1)); \
	  fi; \
	done; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/ci-test.log | tail -1); \
	passed=$${summary%% passed*}; failed=$${summary#*, }; failed=$${failed%% failed}; \
	[ -n "$$summary" ] || { passed=0; failed=1; status=1; }; \
	echo "$$passed passed, $$((failed+stages_failed)) failed"; \
	exit $$status

# LINT

lint:
	@status=0; for target in filelist-check $(addprefix lint-,$(BUILDS)); do \
	  $(MAKE) --no-print-directory $$target || status=1; \
	done; exit $$status

# Every RTL file must be in both file lists, so no unit escapes lint or elab.
filelist-check:
	@fail=0; for f in $(RTL); do for b in $(BUILDS); do \
	  grep -qx "$$f" rtl/tbr_$$b.f || { echo "$$f missing from rtl/tbr_$$b.f"; fail=1; }; \
	done; done; \
	for b in $(BUILDS); do for f in $$(grep -v '^+' rtl/tbr_$$b.f); do \
	  [ -f "$$f" ] || { echo "rtl/tbr_$$b.f names $$f, which does not exist"; fail=1; }; \
	done; done; exit $$fail

$(addprefix lint-,$(BUILDS)): lint-%:
	@status=0; \
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(wildcard rtl/*.vlt) -f rtl/tbr_$*.f || status=1; \
	$(SLANG) --top $(TOP) -f rtl/tbr_$*.f --error-limit 50 || status=1; \
	[ $$status -eq 0 ] && echo "lint-$*: clean"; exit $$status

# ELAB

# The two builds run side by side, since each spends minutes in one Yosys pass
elab:
	@$(MAKE) --no-print-directory -j $(JOBS) $(addprefix elab-,$(BUILDS))

# check -assert turns every latch, loop, undriven or multiply driven net into
# an error, and the log must end with its clean summary, so a run that stops
# early fails too. The check runs module by module, because flattening the
# large build takes Yosys far longer than CI allows. A loop through module
# ports is still caught, by Verilator in lint (UNOPTFLAT), which flattens.
$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	rm -f $(BUILD)/elab/$*.log
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log -p \
	  "read_slang --top $(TOP) -f rtl/tbr_$*.f; hierarchy -check -top $(TOP); proc; \
	   select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; check -assert"
	@grep -q "Found and reported 0 problems" $(BUILD)/elab/$*.log || \
	  { echo "elab-$*: no clean check report in $(BUILD)/elab/$*.log"; exit 1; }
	@echo "elab-$*: no latch, loop, undriven or multiply driven net"

# TOP-LEVEL TESTBENCH

$(addprefix tb-,$(BUILDS)): tb-%: $(BUILD)/tb/%/Vtbr_tb
	@true

$(BUILD)/tb/libtbc.a: $(TB_C) $(TB_H)
	@mkdir -p $(BUILD)/tb/obj
	rm -f $(BUILD)/tb/obj/*.o $@
	for f in $(TB_C); do \
	  $(CC) $(TB_CFLAGS) -c $$f -o $(BUILD)/tb/obj/$$(basename $$f .c).o || exit 1; \
	done
	ar rcs $@ $(BUILD)/tb/obj/*.o

$(BUILD)/tb/large/Vtbr_tb: $(RTL) $(TB_SV) $(BUILD)/tb/libtbc.a rtl/tbr_large.f
$(BUILD)/tb/small/Vtbr_tb: $(RTL) $(TB_SV) $(BUILD)/tb/libtbc.a rtl/tbr_small.f

$(BUILD)/tb/%/Vtbr_tb:
	@mkdir -p $(BUILD)/tb/$*
	rm -f $@
	$(VERILATOR) $(VERILATOR_FLAGS) --Mdir $(BUILD)/tb/$* --top-module tbr_tb \
	  -LDFLAGS "$(abspath $(BUILD)/tb/libtbc.a) -lm" \
	  -f rtl/tbr_$*.f -I$(TB_DIR) $(TB_DIR)/tbr_tb.vlt $(TB_DIR)/tbr_tb.sv \
	  -o Vtbr_tb > $(BUILD)/tb/$*/build.log 2>&1 || \
	  { grep -m20 '%Error' $(BUILD)/tb/$*/build.log; tail -5 $(BUILD)/tb/$*/build.log; exit 1; }

# One line per test in the list: test, build, kind (short or long) and
# plusargs. A test is named test.build in logs and in the known-issues list.
run_tests = dv/tb/run_tests.sh $(TEST_LIST) $(1) $(BUILD) $(KNOWN_ISSUES) $(JOBS) $(TEST_TIMEOUT)

test-top:
	@status=0; for b in $(BUILDS); do $(MAKE) --no-print-directory tb-$$b || status=1; done; \
	[ $$status -eq 0 ] || echo "testbench build failed, its tests fail"
	@$(call run_tests,short)

test-long:
	@for b in $(BUILDS); do $(MAKE) --no-print-directory tb-$$b || true; done
	@$(call run_tests,long)

# Unit tests first, then the top level. Every target runs, so the summary
# counts them all.
test:
	@pass=0; fail=0; known=0; \
	mkdir -p $(BUILD); unit_status=0; \
	for t in $(UNIT_TESTS); do \
	  if $(MAKE) --no-print-directory $$t > $(BUILD)/$$t.log 2>&1; then \
	    echo "PASS  $$t"; pass=$$((pass+1)); \
	  elif grep -q "^$$t " $(KNOWN_ISSUES) 2>/dev/null; then \
	    echo "KNOWN $$t (see $(BUILD)/$$t.log)"; known=$$((known+1)); \
	  else echo "FAIL  $$t (see $(BUILD)/$$t.log)"; fail=$$((fail+1)); unit_status=1; fi; \
	done; \
	$(MAKE) --no-print-directory test-top | tee $(BUILD)/test-top.log; top=$${PIPESTATUS[0]}; \
	tp=$$(tail -1 $(BUILD)/test-top.log | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed.*/\1/p'); \
	tf=$$(tail -1 $(BUILD)/test-top.log | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed.*/\2/p'); \
	tk=$$(tail -2 $(BUILD)/test-top.log | sed -n 's/^\([0-9]*\) known issues failed.*/\1/p'); \
	[ -n "$$tp" ] || { tp=0; tf=1; top=1; }; \
	echo "$$((known+$${tk:-0})) known issues failed as listed in $(KNOWN_ISSUES)"; \
	echo "$$((pass+tp)) passed, $$((fail+tf)) failed"; \
	[ $$unit_status -eq 0 ] && [ $$top -eq 0 ]

clean:
	rm -rf $(BUILD)
