VERILATOR ?= verilator
BUILD ?= build

SRCH_BUILD := $(BUILD)/srch
SRCH_RTL := rtl/tbr_pkg.sv rtl/tbr_srch_pkg.sv rtl/tbr_list_level.sv rtl/tbr_list.sv rtl/tbr_srch_expand.sv rtl/tbr_srch.sv
# The model comes from the testbench's C library
SRCH_LIB := $(BUILD)/tb/libtbc.a
# The shared package holds the parameters of every unit, and one engine uses few of them.
# The generated C++ is compiled without optimization, because the bench runs for seconds only.
# Modules are kept out of line, which cuts the large build's generated C++ by a third.
SRCH_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique -Wall -Wno-UNUSEDPARAM -j 2 --top-module tbr_srch_tb \
	-fno-inline $(UNIT_COV_FLAGS) \
	-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

UNIT_TESTS += test-srch
UNIT_PASS_srch := ^1 passed, 0 failed
SRCH_SEED_large := 1
SRCH_SEED_small := 2

.PHONY: test-srch synth-engine place-engine

test-srch: $(SRCH_BUILD)/large/Vtbr_srch_tb $(SRCH_BUILD)/small/Vtbr_srch_tb
	@status=0; $(foreach b,large small, \
	  echo "$(SRCH_BUILD)/$(b)/Vtbr_srch_tb +verilator+rand+reset+2 +seed=$(SRCH_SEED_$(b))"; \
	  $(call unit_run,srch/$(b),+seed=$(SRCH_SEED_$(b)),$(SRCH_BUILD)/$(b).log); cat $(SRCH_BUILD)/$(b).log;) \
	exit $$status

# Verilator's own makefile does not see the library, so the old binary goes
# first to force the link.
$(SRCH_BUILD)/large/Vtbr_srch_tb: $(SRCH_RTL) dv/srch/tbr_srch_tb.sv $(SRCH_LIB) $(UNIT_COV_STAMP)
	@mkdir -p $(SRCH_BUILD)/large
	rm -f $@
	$(VERILATOR) $(SRCH_VFLAGS) --Mdir $(SRCH_BUILD)/large -o Vtbr_srch_tb \
		$(SRCH_RTL) dv/srch/tbr_srch_tb.sv $(abspath $(SRCH_LIB)) -LDFLAGS -lm

$(SRCH_BUILD)/small/Vtbr_srch_tb: $(SRCH_RTL) dv/srch/tbr_srch_tb.sv $(SRCH_LIB) $(UNIT_COV_STAMP)
	@mkdir -p $(SRCH_BUILD)/small
	rm -f $@
	$(VERILATOR) $(SRCH_VFLAGS) +define+TBR_BUILD_SMALL --Mdir $(SRCH_BUILD)/small -o Vtbr_srch_tb \
		$(SRCH_RTL) dv/srch/tbr_srch_tb.sv $(abspath $(SRCH_LIB)) -LDFLAGS -lm

synth-engine:
	@mkdir -p $(SRCH_BUILD)/syn
	syn/engine/run.sh $(SRCH_BUILD)/syn

# Placement reuses a netlist that is newer than the RTL and the synthesis scripts.
$(SRCH_BUILD)/syn/tbr_srch_netlist.v: $(SRCH_RTL) syn/engine/engine.tcl syn/engine/abc.script syn/engine/run.sh
	@mkdir -p $(SRCH_BUILD)/syn
	syn/engine/run.sh $(SRCH_BUILD)/syn

# Global placement, repair and slow-corner timing with parasitics estimated from placement
place-engine: $(SRCH_BUILD)/syn/tbr_srch_netlist.v
	OUT=$(abspath $(SRCH_BUILD)/syn) openroad -no_init -exit syn/engine/engine_place.tcl \
		> $(SRCH_BUILD)/syn/place.rpt
	grep -e '^worst slack' -e '^tns' -e '^failing endpoints' $(SRCH_BUILD)/syn/place.rpt
