VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
YOSYS ?= yosys
BUILD ?= build
SHELL := /bin/bash
TEST_TIMEOUT ?= 900
# The long suite runs several full symbols per test, up to ten
LONG_TEST_TIMEOUT ?= 3600
# The top-level testbench is compiled at -O1, which costs the large build a
# third more CPU time than -O0 and runs its tests ten times faster. The file
# that holds the testbench's initial process is the exception. Every test is
# inlined there into one function of 25 to 30 MB, which gcc compiles in under
# two CPU minutes at -O0 and had not finished after seven at -O1, so that
# file stays at -O0 and uses the -O0 header of the slow files. Gate-level builds
# stay at -O0.
TB_OPT ?= -O1
TB_INITIAL := Vtbr_tb_tbr_tb__0
TB_LEVEL := -O0
# One job per core, and at most one per 3 GB, because a large-build compile
# job can take that much. Unit benches build with two jobs each.
ifeq ($(origin JOBS),undefined)
JOBS := $(shell n=$$(nproc); m=$$(awk '/^MemTotal/ { print int($$2 / 3000000) }' /proc/meminfo); \
	[ $$m -ge 1 ] || m=1; [ $$n -gt $$m ] && n=$$m; echo $$n)
endif
UNIT_JOBS := $(shell n=$$(( $(JOBS) / 2 )); [ $$n -ge 1 ] || n=1; echo $$n)
PYTHON ?= python3

# COMPILER CACHE
# Mutant copies build in subfolders of this tree, so the base folder makes
# their compile lines match those of the unmodified build. Settings given by
# a calling make win.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

BUILDS := large small
TOP := tbr_top
RTL := $(wildcard rtl/*.sv)

TB_DIR := dv/tb
TB_SV := $(TB_DIR)/tbr_tb.sv $(TB_DIR)/tbr_tests.svh $(TB_DIR)/tbr_tb.vlt
# The model's C sources, less any file with its own main (self-tests). Every
# bench links this one library, and the unit benches add their float references.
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
# C++. Output files are not grouped, so that the compiler cache serves the
# files that a change leaves alone.
VERILATOR_FLAGS := --assert --x-assign unique --x-initial unique -Wall -Wno-fatal --timing --binary \
	--timescale 1ns/1ps --output-groups 0 \
	--build-jobs $(JOBS) -j $(JOBS)
# The settings for that one file are private, so that the precompiled header
# of the fast files keeps OPT_FAST, and the rule it gains leaves the default
# goal alone.
TB_MAKEFLAGS = -MAKEFLAGS "OPT_FAST=$(TB_LEVEL) OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
	'--eval=.DEFAULT_GOAL := default' \
	'--eval=$(TB_INITIAL).o: private override OPT_FAST = -O0' \
	'--eval=$(TB_INITIAL).o: private override VK_PCH_I_FAST = -include Vtbr_tb__pch.h.slow' \
	'--eval=$(TB_INITIAL).o: Vtbr_tb__pch.h.slow.gch'"

# The top-level testbench is built with line, branch and cover-point coverage,
# so make test leaves the data that make coverage reports. COVERAGE=0 gives a
# plain build for quicker iteration. With coverage, Verilator's gate pass took
# 192 of its 212 seconds in make tb-small, so it is turned off there. The C++
# came out smaller, and the short tests ran as fast and left the same coverage
# data, count for count, in both builds.
COVERAGE ?= 1
COV_SV := dv/coverage/tbr_cover.vlt dv/coverage/tbr_cover.sv
TB_COV_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user -fno-gate $(COV_SV))
# The QR, engine and LLR benches are built with line and branch coverage as
# well, so make coverage can read the data of their runs in make test.
UNIT_COV_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
UNIT_COV_STAMP := $(BUILD)/unit/coverage.flags

# Children's CPU seconds, user and system, from a file written by the shell's
# times builtin, rounded to the second
times_cpu = tail -1 $(1) | tr 'ms' '  ' | awk '{ printf "%d\n", $$1 * 60 + $$2 + $$3 * 60 + $$4 + 0.5 }'

UNIT_TESTS :=
-include dv/*/unit.mk
include syn/syn.mk

CI_STAGES := lint elab formal test coverage mutants

.PHONY: all lint elab test test-top test-long ci clean mutants \
	$(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix tb-,$(BUILDS)) \
	filelist-check format-check tb ci-tblib $(addprefix ci-,$(CI_STAGES) $(addprefix tb-,$(BUILDS)))

all: ci

# Every mutant of dv/mutants/mutants.tsv, each on a copy of the tree
mutants: $(BUILD)/tb/libtbc.a
	@JOBS=$(JOBS) bash dv/mutants/run.sh -j $(JOBS)

# CI
# The stages run side by side, each into its own log, and every stage runs
# even when another fails. Coverage reads the data that the test stage leaves.
# The mutant stage builds its copies without coverage, so it needs only the C
# library of the testbench. Each
# stage records its wall time and the CPU time of everything it ran, because
# their sum over the stages, divided by the core count, bounds the wall time
# on a smaller machine. The closing line counts the tests and, as failures,
# any other stage that failed.
CI_TIMES = echo "==== make $$stage ($$(cat $(BUILD)/ci/$$stage.time 2>/dev/null || echo ?) s, \
  $$(cat $(BUILD)/ci/$$stage.cpu 2>/dev/null || echo ?) s CPU)"

ci:
	@mkdir -p $(BUILD)/ci; rm -f $(BUILD)/ci/*; start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(words $(CI_STAGES) $(BUILDS)) $(addprefix ci-,$(CI_STAGES)) || true; \
	status=0; stages_failed=0; \
	for stage in $(addprefix tb-,$(BUILDS)); do $(CI_TIMES); done; \
	for stage in $(CI_STAGES); do \
	  $(CI_TIMES); \
	  cat $(BUILD)/ci/$$stage.log 2>/dev/null; \
	  if [ "$$(cat $(BUILD)/ci/$$stage.status 2>/dev/null)" != 0 ]; then \
	    echo "make $$stage failed"; status=1; \
	    [ $$stage = test ] || stages_failed=$$((stages_failed+1)); \
	  fi; \
	done; \
	cpu=$$(cat $(BUILD)/ci/*.cpu 2>/dev/null | awk '{ s += $$1 } END { print s + 0 }'); \
	echo "make ci: $$(( $$(date +%s) - start )) s with JOBS=$(JOBS) on $$(nproc) cores, $$cpu s CPU"; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/ci/test.log 2>/dev/null | tail -1); \
	passed=$${summary%% passed*}; failed=$${summary#*, }; failed=$${failed%% failed}; \
	[ -n "$$summary" ] || { passed=0; failed=1; status=1; }; \
	echo "$$passed passed, $$((failed+stages_failed)) failed"; \
	exit $$status

# The C library is built once, before the two testbench builds that link it
ci-coverage: ci-test
ci-test: ci-tb-small ci-tb-large
ci-mutants: ci-tblib
ci-tb-small ci-tb-large: ci-tblib
ci-tblib:
	@$(MAKE) --no-print-directory $(BUILD)/tb/libtbc.a $(BUILD)/tb/flags > $(BUILD)/ci/tblib.log 2>&1 || true

# A failed testbench build shows up as the failing tests of its build
$(addprefix ci-,$(CI_STAGES) $(addprefix tb-,$(BUILDS))): ci-%:
	@t0=$$(date +%s); $(MAKE) --no-print-directory $* > $(BUILD)/ci/$*.log 2>&1; \
	echo $$? > $(BUILD)/ci/$*.status; echo $$(( $$(date +%s) - t0 )) > $(BUILD)/ci/$*.time; \
	times > $(BUILD)/ci/$*.times; $(call times_cpu,$(BUILD)/ci/$*.times) > $(BUILD)/ci/$*.cpu

# LINT

lint:
	@status=0; for target in filelist-check format-check $(addprefix lint-,$(BUILDS)); do \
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

format-check:
	@fail=0; for f in $(RTL); do \
	  $(VERIBLE_FORMAT) --verify $$f > /dev/null 2>&1 || { echo "$$f differs from $(VERIBLE_FORMAT)"; fail=1; }; \
	done; [ $$fail -eq 0 ] && echo "format-check: clean"; exit $$fail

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

tb:
	@$(MAKE) --no-print-directory -k -j 2 $(addprefix tb-,$(BUILDS))

$(addprefix tb-,$(BUILDS)): tb-%: $(BUILD)/tb/%/Vtbr_tb
	@true

# A file added to or dropped from TB_C changes no date, so a library whose
# members are not exactly the objects of TB_C is rebuilt as well
ifneq ($(sort $(notdir $(TB_C:.c=.o))),$(sort $(shell ar t $(BUILD)/tb/libtbc.a 2>/dev/null)))
$(BUILD)/tb/libtbc.a: FORCE
endif

$(BUILD)/tb/libtbc.a: $(TB_C) $(TB_H)
	@mkdir -p $(BUILD)/tb/obj
	rm -f $(BUILD)/tb/obj/*.o $@
	for f in $(TB_C); do \
	  $(CC) $(TB_CFLAGS) -c $$f -o $(BUILD)/tb/obj/$$(basename $$f .c).o || exit 1; \
	done
	ar rcs $@ $(BUILD)/tb/obj/*.o

# A change of coverage or optimization rebuilds the testbench, and a change
# of coverage the unit benches that use it
$(BUILD)/tb/flags: FORCE
	@mkdir -p $(@D); echo '$(TB_OPT) $(TB_COV_FLAGS)' | cmp -s - $@ || echo '$(TB_OPT) $(TB_COV_FLAGS)' > $@

$(UNIT_COV_STAMP): FORCE
	@mkdir -p $(@D); echo '$(UNIT_COV_FLAGS)' | cmp -s - $@ || echo '$(UNIT_COV_FLAGS)' > $@

FORCE:

$(BUILD)/tb/large/Vtbr_tb: $(RTL) $(TB_SV) $(COV_SV) $(BUILD)/tb/libtbc.a $(BUILD)/tb/flags rtl/tbr_large.f
$(BUILD)/tb/small/Vtbr_tb: $(RTL) $(TB_SV) $(COV_SV) $(BUILD)/tb/libtbc.a $(BUILD)/tb/flags rtl/tbr_small.f

# Arguments: output folder, design sources, options after the testbench.
# make gate-smoke builds the same testbench around a netlist.
define verilate_tb
	$(VERILATOR) $(VERILATOR_FLAGS) $(TB_MAKEFLAGS) --Mdir $(1) --top-module tbr_tb \
	  -LDFLAGS "$(abspath $(BUILD)/tb/libtbc.a) -lm" \
	  $(2) -I$(TB_DIR) $(TB_DIR)/tbr_tb.vlt $(TB_DIR)/tbr_tb.sv $(3) \
	  -o Vtbr_tb > $(1)/build.log 2>&1 || \
	  { grep -m20 '%Error' $(1)/build.log; tail -5 $(1)/build.log; exit 1; }
endef

$(BUILD)/tb/%/Vtbr_tb: TB_LEVEL = $(TB_OPT)
$(BUILD)/tb/%/Vtbr_tb:
	@mkdir -p $(BUILD)/tb/$*
	rm -f $@
	$(call verilate_tb,$(BUILD)/tb/$*,-f rtl/tbr_$*.f,$(TB_COV_FLAGS))

# One line per test in the list: test, build, kind (short or long) and
# plusargs. A test is named test.build in logs and in the known-issues list.
run_tests = dv/tb/run_tests.sh $(TEST_LIST) $(1) $(BUILD) $(KNOWN_ISSUES) $(JOBS) $(2)

test-top:
	@$(MAKE) --no-print-directory tb || echo "testbench build failed, its tests fail"
	@$(call run_tests,short,$(TEST_TIMEOUT))

test-long:
	@for b in $(BUILDS); do $(MAKE) --no-print-directory tb-$$b || true; done
	@$(call run_tests,long,$(LONG_TEST_TIMEOUT))

# The unit benches run alongside the top-level tests, UNIT_JOBS at a time,
# their output kept in one log each. Every target runs, so the summary counts
# them all. The C library goes first, because every bench links it, and a
# target that shares a bench with another waits for the one that builds it.
test:
	@mkdir -p $(BUILD)/unit; rm -f $(BUILD)/unit/*.result; \
	$(MAKE) --no-print-directory $(BUILD)/tb/libtbc.a $(UNIT_COV_STAMP) > $(BUILD)/unit/tblib.log 2>&1 || \
	  cat $(BUILD)/unit/tblib.log; \
	$(MAKE) --no-print-directory -k -j $(UNIT_JOBS) $(UNIT_TESTS:%=$(BUILD)/unit/%.result) \
	  > $(BUILD)/unit/make.log 2>&1 & \
	$(MAKE) --no-print-directory test-top > $(BUILD)/test-top.log 2>&1; top=$$?; \
	wait; \
	for t in $(UNIT_TESTS); do cat $(BUILD)/unit/$$t.result 2>/dev/null || echo "FAIL  $$t (no result)"; done \
	  | tee $(BUILD)/unit/summary.txt; \
	cat $(BUILD)/test-top.log; \
	pass=$$(grep -c '^PASS' $(BUILD)/unit/summary.txt); known=$$(grep -c '^KNOWN' $(BUILD)/unit/summary.txt); \
	fail=$$(grep -c '^FAIL' $(BUILD)/unit/summary.txt); \
	tp=$$(tail -1 $(BUILD)/test-top.log | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed.*/\1/p'); \
	tf=$$(tail -1 $(BUILD)/test-top.log | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed.*/\2/p'); \
	tk=$$(tail -2 $(BUILD)/test-top.log | sed -n 's/^\([0-9]*\) known issues failed.*/\1/p'); \
	[ -n "$$tp" ] || { tp=0; tf=1; top=1; }; \
	echo "$$((known+$${tk:-0})) known issues failed as listed in $(KNOWN_ISSUES)"; \
	echo "$$((pass+tp)) passed, $$((fail+tf)) failed"; \
	[ $$fail -eq 0 ] && [ $$top -eq 0 ]

# Each target runs serially in a make of its own, so that UNIT_JOBS bounds
# the benches that run at once. Its result line gives the CPU time of the
# target, bench builds included.
$(BUILD)/unit/%.result: FORCE
	@if $(MAKE) --no-print-directory -j1 $* > $(BUILD)/$*.log 2>&1; then r="PASS  $*"; \
	elif grep -q "^$* " $(KNOWN_ISSUES) 2>/dev/null; then r="KNOWN $* (see $(BUILD)/$*.log)"; \
	else r="FAIL  $* (see $(BUILD)/$*.log)"; fi; \
	times > $(BUILD)/unit/$*.times; echo "$$r, $$($(call times_cpu,$(BUILD)/unit/$*.times)) s CPU" > $@; \
	rm -f $(BUILD)/unit/$*.times

clean:
	rm -rf $(BUILD)
