COV_BUILD := $(BUILD)/cov
COV_MIN ?= 90
COV_EXCLUDE := dv/coverage/exclusions.txt
COV_TOP := $(COV_BUILD)/short

.PHONY: coverage coverage-units coverage-report

# The top-level data are those that the short tests of make test left behind.
# They are measured again when missing, taken from another list, or older than
# the RTL or the testbench. Every step runs even when an earlier one fails,
# so the report shows what was measured.
coverage:
	@mkdir -p $(COV_BUILD); status=0; \
	if [ ! -f $(COV_TOP)/complete ] || ! cmp -s $(TEST_LIST) $(COV_TOP)/list || \
	   [ -n "$$(find $(RTL) $(TB_SV) $(COV_SV) $(TEST_LIST) $(BUILD)/tb/*/Vtbr_tb \
	     -newer $(COV_TOP)/started 2>/dev/null)" ]; then \
	  echo "coverage: no current top-level data, running the short tests"; \
	  $(MAKE) --no-print-directory COVERAGE=1 test-top > $(COV_BUILD)/test-top.log 2>&1 || status=1; \
	  tail -2 $(COV_BUILD)/test-top.log; \
	fi; \
	$(MAKE) --no-print-directory coverage-units || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	[ $$status -eq 0 ] || echo "coverage: a build, test or threshold failed, see above"; \
	exit $$status

# UNIT BENCH DATA
# The QR, engine and LLR benches are built with coverage too (COVERAGE=1), in
# their own folders, so make test and make coverage share one build. Each run
# of make test keeps its data, named after the run, only when it passed, and
# make coverage runs a bench again only where that left no data newer than
# the binary.
COV_UNIT := $(COV_BUILD)/unit
COV_UNIT_BINS := llr/large/Vtbr_llr_tb llr/small/Vtbr_llr_tb qr/large/Vtbr_qr_tb \
	qr/small/Vtbr_qr_tb srch/large/Vtbr_srch_tb srch/small/Vtbr_srch_tb
COV_UNIT_RUNS := llr/large: llr/small: \
	qr/large:+seed=1 qr/large:+seed=22 qr/small:+seed=1 qr/small:+seed=22 \
	srch/large:+seed=1 srch/small:+seed=2

# Name of a run's data, from its bench folder and plusargs (qr/large and
# +seed=1 give unit-qr-large-seed1). make test writes the data under this
# name and make coverage merges them, so it is derived here alone.
unit_cov_id = unit-$(subst /,-,$(1))$(addprefix -,$(subst +,,$(subst =,,$(subst $(eval) ,,$(strip $(2))))))
unit_cov_data = $(COV_UNIT)/data/$(call unit_cov_id,$(1),$(2)).dat
unit_bin = $(BUILD)/$(1)/Vtbr_$(firstword $(subst /, ,$(1)))_tb

# Shell lines that run the bench of a folder (qr/large) with plusargs into a
# log, under an optional wrapper, and look for the bench's pass line
# (UNIT_PASS_qr). A failed run sets status and leaves no coverage data.
unit_run = mkdir -p $(COV_UNIT)/data; rm -f $(call unit_cov_data,$(1),$(2)); \
	$(4) $(call unit_bin,$(1)) +verilator+rand+reset+2 $(2) +verilator+coverage+file+$(call unit_cov_data,$(1),$(2)) \
	  > $(3) 2>&1 && grep -q "$(UNIT_PASS_$(firstword $(subst /, ,$(1))))" $(3) || \
	  { status=1; rm -f $(call unit_cov_data,$(1),$(2)); }

# Folder and plusargs of an entry of COV_UNIT_RUNS
cov_run_folder = $(firstword $(subst :, ,$(1)))
cov_run_args = $(word 2,$(subst :, ,$(1)))

# Shell lines that run a bench in the background, JOBS at a time, unless
# make test left its data newer than the binary
cov_unit_run = while [ $$(jobs -rp | wc -l) -ge $(JOBS) ]; do wait -n; done; \
	if [ -x $(call unit_bin,$(1)) ] && [ $(call unit_cov_data,$(1),$(2)) -nt $(call unit_bin,$(1)) ]; then \
	  echo "PASS  $(call unit_cov_id,$(1),$(2)) (make test)"; \
	else ( status=0; \
	  $(call unit_run,$(1),$(2),$(COV_UNIT)/logs/$(call unit_cov_id,$(1),$(2)).log,timeout $(TEST_TIMEOUT)); \
	  [ $$status -eq 0 ] && echo "PASS  $(call unit_cov_id,$(1),$(2))" || \
	  echo "FAIL  $(call unit_cov_id,$(1),$(2)) (see $(COV_UNIT)/logs/$(call unit_cov_id,$(1),$(2)).log)" ) & fi;

coverage-units:
	@mkdir -p $(COV_UNIT)/data $(COV_UNIT)/logs; fail=0; \
	$(MAKE) --no-print-directory -k -j $(UNIT_JOBS) COVERAGE=1 \
	  $(addprefix $(BUILD)/,$(COV_UNIT_BINS)) > $(COV_UNIT)/logs/build.log 2>&1 || \
	  { echo "FAIL  a unit bench did not build with coverage, see $(COV_UNIT)/logs/build.log"; fail=1; }; \
	{ $(foreach run,$(COV_UNIT_RUNS),$(call cov_unit_run,$(call cov_run_folder,$(run)),$(call cov_run_args,$(run)))) \
	  wait; } > $(COV_UNIT)/results.txt; \
	cat $(COV_UNIT)/results.txt; ! grep -q "^FAIL" $(COV_UNIT)/results.txt && [ $$fail -eq 0 ]

# The runs of COV_UNIT_RUNS are merged, and every one must have left its data
COV_UNIT_DATA = $(foreach run,$(COV_UNIT_RUNS),$(call unit_cov_data,$(call cov_run_folder,$(run)),$(call cov_run_args,$(run))))

coverage-report:
	@ls $(COV_TOP)/*.dat > /dev/null 2>&1 || { echo "coverage: no top-level data files"; exit 1; }
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_TOP)/*.dat $(COV_UNIT_DATA)
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat \
	  > /dev/null
	$(PYTHON) dv/coverage/report.py --data $(COV_BUILD)/merged.dat --runs $(COV_TOP) \
	  --exclude $(COV_EXCLUDE) --plan doc/testplan.rst --min $(COV_MIN) --since $(COV_TOP)/started \
	  --gaps $(COV_BUILD)/gaps.txt | tee $(COV_BUILD)/report.txt; exit $${PIPESTATUS[0]}
