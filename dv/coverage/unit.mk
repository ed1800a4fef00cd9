COV_BUILD := $(BUILD)/cov
COV_KIND ?= short
COV_MIN ?= 90
COV_VERILATOR := $(VERILATOR) --coverage-line --coverage-user
COV_SV := dv/coverage/tbr_cover.vlt dv/coverage/tbr_cover.sv
COV_EXCLUDE := dv/coverage/exclusions.txt
PYTHON ?= python3

.PHONY: coverage coverage-build coverage-run coverage-units coverage-report

# Every step runs even when an earlier one fails, so the report shows what
# was measured. The target still fails on any failed build or test. An RTL
# file edited after the start fails the report, because the line numbers of
# the data and of the exclusions would no longer agree.
coverage:
	@rm -rf $(COV_BUILD)/data; mkdir -p $(COV_BUILD)/data; touch $(COV_BUILD)/data/started; status=0; \
	$(MAKE) --no-print-directory coverage-build || status=1; \
	$(MAKE) --no-print-directory coverage-run || status=1; \
	$(MAKE) --no-print-directory coverage-units || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	[ $$status -eq 0 ] || echo "coverage: a build, test or threshold failed, see above"; \
	exit $$status

coverage-build: $(addprefix $(COV_BUILD)/tb/,$(addsuffix /Vtbr_tb,$(BUILDS)))

# The testbench library is the one the top Makefile builds, in this folder.
$(COV_BUILD)/tb/libtbc.a: $(TB_C) $(TB_H)
	$(MAKE) --no-print-directory BUILD=$(COV_BUILD) $@

$(COV_BUILD)/tb/%/Vtbr_tb: $(RTL) $(TB_SV) $(COV_SV) $(COV_BUILD)/tb/libtbc.a rtl/tbr_%.f
	@mkdir -p $(COV_BUILD)/tb/$*
	rm -f $@
	$(COV_VERILATOR) $(VERILATOR_FLAGS) --Mdir $(COV_BUILD)/tb/$* --top-module tbr_tb \
	  -LDFLAGS "$(abspath $(COV_BUILD)/tb/libtbc.a) -lm" \
	  -f rtl/tbr_$*.f -I$(TB_DIR) $(TB_DIR)/tbr_tb.vlt $(TB_DIR)/tbr_tb.sv \
	  $(COV_SV) -o Vtbr_tb > $(COV_BUILD)/tb/$*/build.log 2>&1 || \
	  { grep -m20 '%Error' $(COV_BUILD)/tb/$*/build.log; tail -5 $(COV_BUILD)/tb/$*/build.log; exit 1; }

# Each test writes its own data file, named as in the test logs. A failing
# test in the known-issues list does not fail the target, as in test-top.
coverage-run:
	@mkdir -p $(COV_BUILD)/data $(COV_BUILD)/logs; \
	while read -r test bin kind args; do \
	  case "$$test" in ''|'#'*) continue ;; esac; \
	  [ "$$kind" = "$(COV_KIND)" ] || continue; \
	  id=$$test.$$bin; [ -n "$$args" ] && id=$$id.$$(echo "$$args" | tr -d ' +=' | tr 'A-Z' 'a-z'); \
	  while [ "$$(jobs -rp | wc -l)" -ge $(JOBS) ]; do wait -n; done; \
	  ( if timeout $(TEST_TIMEOUT) $(COV_BUILD)/tb/$$bin/Vtbr_tb +TEST=$$test $$args \
	      +verilator+rand+reset+2 +verilator+coverage+file+$(COV_BUILD)/data/$$id.dat \
	      > $(COV_BUILD)/logs/$$id.log 2>&1 && grep -q "^TEST PASSED" $(COV_BUILD)/logs/$$id.log; \
	    then echo "PASS  $$id"; elif grep -q "^$$id " $(KNOWN_ISSUES) 2>/dev/null; \
	    then echo "KNOWN $$id (see $(COV_BUILD)/logs/$$id.log)"; \
	    else echo "FAIL  $$id (see $(COV_BUILD)/logs/$$id.log)"; fi ) & \
	done < $(TEST_LIST) > $(COV_BUILD)/run.txt; wait; \
	cat $(COV_BUILD)/run.txt; ! grep -q "^FAIL" $(COV_BUILD)/run.txt

# The unit benches take VERILATOR from the command line, so they build with
# coverage in this folder through their own makefiles. Their test targets
# write coverage.dat into the working directory, so the binaries are run here
# with the arguments their makefiles give them.
COV_UNIT := $(COV_BUILD)/unit
COV_UNIT_BINS := llr/large/Vtbr_llr_tb llr/small/Vtbr_llr_tb qr/large/Vtbr_qr_tb \
	qr/small/Vtbr_qr_tb srch/large/Vtbr_srch_tb srch/small/Vtbr_srch_tb
COV_UNIT_RUNS := llr/large: llr/small: \
	qr/large:+seed=1 qr/large:+seed=22 qr/small:+seed=1 qr/small:+seed=22 \
	srch/large:+seed=1 srch/small:+seed=2

coverage-units:
	@mkdir -p $(COV_BUILD)/data $(COV_BUILD)/logs; fail=0; \
	for bin in $(COV_UNIT_BINS); do \
	  $(MAKE) --no-print-directory BUILD=$(COV_UNIT) VERILATOR="$(COV_VERILATOR)" \
	    $(COV_UNIT)/$$bin > $(COV_BUILD)/logs/unit-build-$$(echo $$bin | tr / -).log 2>&1 || \
	    { echo "FAIL  unit bench $$bin did not build with coverage"; fail=1; }; \
	done; \
	for run in $(COV_UNIT_RUNS); do \
	  dir=$${run%%:*}; arg=$${run#*:}; unit=$${dir%%/*}; \
	  id=unit-$$(echo $$dir | tr / -); [ -n "$$arg" ] && id=$$id-$$(echo $$arg | tr -d ' +='); \
	  bin=$$(ls $(COV_UNIT)/$$dir/V*_tb 2>/dev/null | head -1); \
	  if [ -n "$$bin" ] && timeout $(TEST_TIMEOUT) $$bin +verilator+rand+reset+2 $$arg \
	      +verilator+coverage+file+$(COV_BUILD)/data/$$id.dat > $(COV_BUILD)/logs/$$id.log 2>&1 && \
	    { [ $$unit = srch ] || grep -q "^TEST PASSED" $(COV_BUILD)/logs/$$id.log; }; then \
	    echo "PASS  $$id"; else echo "FAIL  $$id (see $(COV_BUILD)/logs/$$id.log)"; fail=1; fi; \
	done; exit $$fail

coverage-report:
	@ls $(COV_BUILD)/data/*.dat > /dev/null 2>&1 || { echo "coverage: no data files"; exit 1; }
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/data/*.dat
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat \
	  > /dev/null
	$(PYTHON) dv/coverage/report.py --data $(COV_BUILD)/merged.dat \
	  --exclude $(COV_EXCLUDE) --plan doc/testplan.rst --min $(COV_MIN) --since $(COV_BUILD)/data/started \
	  --gaps $(COV_BUILD)/gaps.txt | tee $(COV_BUILD)/report.txt; exit $${PIPESTATUS[0]}
