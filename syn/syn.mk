FLOW_HOME ?= /opt/orfs/flow
IVERILOG ?= iverilog
VVP ?= vvp
SYN_BUILD := $(BUILD)/syn
SYN_CORES ?= 3
SYN_JOBS ?= 4
UNIT ?= tbr_egr
# Largest first, so the parallel parts of a whole-design run end together
SYN_UNITS := tbr_srch tbr_irc tbr_qr tbr_rot tbr_llr tbr_disp tbr_egr tbr_ing tbr_cmd

# Units mapped with the flow's ABC area script (one mapping pass and gate
# sizing) instead of its speed script (five restructuring and mapping rounds).
# They are wide adder arrays with much setup slack, and the speed script spent
# hours on them: 26 s against 9 s for one tbr_qr CORDIC stage, which tbr_qr has
# 228 of. Their timing is still checked at both corners like every unit's.
SYN_AREA_UNITS := tbr_qr tbr_irc

# RAM wrappers that must land on fakeregfile macros, per synthesized top
MACRO_OWNERS_tbr_top := u_egr u_rot*u_wait
MACRO_OWNERS_tbr_egr := g_carrier
MACRO_OWNERS_tbr_rot := u_wait
MACRO_OWNERS_tbr_irc := u_wait

# Unit pairs, sender first, whose worst paths the whole-design summary records
LINKS_tbr_top := u_cmd:u_ing u_ing:u_cmd u_ing:u_irc u_irc:u_ing u_irc:u_cmd \
  u_irc:u_qr u_qr:u_irc u_irc:u_rot u_rot:u_irc u_qr:u_rot u_rot:u_qr u_rot:u_disp u_disp:u_rot \
  u_cmd:u_disp u_disp:g_engine.u_srch g_engine.u_srch:u_disp u_cmd:g_engine.u_srch \
  g_engine.u_srch:u_llr u_llr:g_engine.u_srch u_cmd:u_llr u_disp:u_llr u_llr:u_disp \
  u_llr:u_egr u_cmd:u_egr u_egr:u_cmd u_egr:u_disp

.PHONY: synth synth-top-shell synth-unit synth-units pnr pnr-parts gate-netlist gate-check gate-smoke

# STOCK FLOW
# Arguments: work folder, top module, build. Our own make flags are dropped,
# so the flow runs serially with its own defaults.
orfs = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp \
  make --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk TBR_ROOT=$(CURDIR) \
  WORK_HOME=$(abspath $(1)) DESIGN_NAME=$(2) TBR_BUILD=$(3) NUM_CORES=$(SYN_CORES) \
  $(if $(filter $(2),$(SYN_AREA_UNITS)),ABC_AREA=1)

# Arguments: work folder, top module, build, stage, and for a linked design
# the netlist to time instead of the flow's database and the views of its
# blocks. The summary is removed first, so a run that stops early leaves no
# verdict behind.
define sta_check
	rm -f $(1)/$(4).summary
	$(call orfs,$(1),$(2),$(3)) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl \
	  RUN_LOG_NAME_STEM=sta_$(4) TBR_STAGE=$(4) TBR_SUMMARY=$(abspath $(1))/$(4).summary \
	  TBR_NETLIST=$(5) TBR_MACRO_OWNERS="$(MACRO_OWNERS_$(2))" TBR_LINKS="$(LINKS_$(2))" $(6) \
	  > $(1)/sta_$(4).log 2>&1 || true
	@echo "$(2) $(3) build, $(4):"
	@cat $(1)/$(4).summary 2>/dev/null || \
	  { echo "no timing summary, see $(1)/sta_$(4).log"; exit 1; }
	@grep -qx "result PASS" $(1)/$(4).summary
endef

# Arguments: message, names, summary path with % for the name. Shell lines
# that fail, naming every one whose summary does not end in result PASS.
all_pass = failed=""; for name in $(2); do \
	  grep -qx "result PASS" $(subst %,$$name,$(3)) 2>/dev/null || failed="$$failed $$name"; \
	done; \
	[ -z "$$failed" ] || { echo "$(1):$$failed"; exit 1; }

# FULL-SIZE SYNTHESIS
# Every unit is synthesized on its own, as by synth-unit and in the same
# folder, and the top is synthesized with the units as black boxes. The
# netlists are then linked by module name and timed together. The engine,
# tbr_qr and tbr_irc enter as abstract views made from their own netlists,
# because with their real logic the linked design does not fit in memory
# (4.6 million cells, stopped at 23.1 GB before timing).
part_netlist = $(abspath $(SYN_BUILD))/large-$(1)/results/asap7/$(1)/base/1_2_yosys.v
view_dir = $(abspath $(SYN_BUILD))/large-$(1)/abstract
TOP_RESULTS = $(abspath $(SYN_BUILD))/large/results/asap7/tbr_top/base
BLOCK_UNITS := tbr_qr tbr_irc tbr_srch
LINKED_UNITS := $(filter-out $(BLOCK_UNITS),$(SYN_UNITS))
BLOCK_VIEWS = TBR_BLOCK_LEFS="$(foreach unit,$(BLOCK_UNITS),$(call view_dir,$(unit))/$(unit).lef)" \
  TBR_BLOCK_LIBS_WC="$(foreach unit,$(BLOCK_UNITS),$(call view_dir,$(unit))/$(unit)_WC.lib)" \
  TBR_BLOCK_LIBS_BC="$(foreach unit,$(BLOCK_UNITS),$(call view_dir,$(unit))/$(unit)_BC.lib)" \
  TBR_BLOCK_SUMMARIES="$(foreach unit,$(BLOCK_UNITS),$(unit)=$(abspath $(SYN_BUILD))/large-$(unit)/synth.summary)"

.PHONY: synth-link synth-abstract

synth:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(SYN_JOBS) \
	  $(addprefix synth-block-,$(BLOCK_UNITS)) $(addprefix synth-part-,$(LINKED_UNITS)) synth-top-shell
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-link

synth-part-%:
	@mkdir -p $(SYN_BUILD)/large-$*
	$(call orfs,$(SYN_BUILD)/large-$*,$*,large) $(call part_netlist,$*) \
	  > $(SYN_BUILD)/large-$*/synth.log 2>&1 || { tail -20 $(SYN_BUILD)/large-$*/synth.log; exit 1; }

# The views of tbr_qr and tbr_irc take 9.3 GB and 7.5 GB, so they are made
# one at a time.
synth-block-%: synth-part-%
	@mkdir -p $(SYN_BUILD)
	@flock $(SYN_BUILD)/abstract.lock \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-abstract UNIT=$*

# The unit's own check and its views come from one OpenROAD run on the
# existing netlist, so tbr_qr's 1.5 million cells are read once. A unit that
# fails its check still gets its views, so that its links are timed, and the
# linked run then fails on the unit's summary.
synth-abstract:
	rm -rf $(call view_dir,$(UNIT)) $(SYN_BUILD)/large-$(UNIT)/synth.summary
	@mkdir -p $(call view_dir,$(UNIT))
	$(call orfs,$(SYN_BUILD)/large-$(UNIT),$(UNIT),large) run RUN_SCRIPT=$(CURDIR)/syn/abstract.tcl \
	  RUN_LOG_NAME_STEM=abstract TBR_STAGE=synth TBR_NETLIST=1_2_yosys.v \
	  TBR_SUMMARY=$(abspath $(SYN_BUILD))/large-$(UNIT)/synth.summary \
	  TBR_MACRO_OWNERS="$(MACRO_OWNERS_$(UNIT))" TBR_ABSTRACT_DIR=$(call view_dir,$(UNIT)) \
	  > $(SYN_BUILD)/large-$(UNIT)/abstract.log 2>&1 || { tail -20 $(SYN_BUILD)/large-$(UNIT)/abstract.log; exit 1; }
	@cat $(SYN_BUILD)/large-$(UNIT)/synth.summary
	@for view in $(UNIT).lef $(UNIT)_WC.lib $(UNIT)_BC.lib; do \
	  test -s $(call view_dir,$(UNIT))/$$view || { echo "no $$view for $(UNIT)"; exit 1; }; \
	done

# The top shell keeps the units' local parameters on its black-box instances,
# and OpenSTA's Verilog reader refuses a named parameter override, so the
# overrides are dropped before linking. The units have no parameter ports.
synth-link:
	perl -0pe 's/ #\(\n(?:[ \t]*\.\w+\([^()\n]*\),?\n)*[ \t]*\) / /g' $(TOP_RESULTS)/1_2_yosys.v | \
	  cat - $(foreach unit,$(LINKED_UNITS),$(call part_netlist,$(unit))) > $(TOP_RESULTS)/1_2_linked.v
	$(call sta_check,$(SYN_BUILD)/large,tbr_top,large,synth,1_2_linked.v,$(BLOCK_VIEWS))

# Flat, because the flow cannot weigh a black box when it keeps hierarchy
synth-top-shell:
	@mkdir -p $(SYN_BUILD)/large
	$(call orfs,$(SYN_BUILD)/large,tbr_top,large) SYNTH_HIERARCHICAL=0 SYNTH_BLACKBOXES="$(SYN_UNITS)" \
	  $(TOP_RESULTS)/1_2_yosys.v > $(SYN_BUILD)/large/synth.log 2>&1 || \
	  { tail -20 $(SYN_BUILD)/large/synth.log; exit 1; }

# One unit of the large build, for when the whole top does not fit
synth-unit:
	@mkdir -p $(SYN_BUILD)/large-$(UNIT)
	$(call orfs,$(SYN_BUILD)/large-$(UNIT),$(UNIT),large) synth
	$(call sta_check,$(SYN_BUILD)/large-$(UNIT),$(UNIT),large,synth)

# Every unit judged on its own, SYN_JOBS at a time. Each check starts as soon
# as its netlist is ready, and the verdicts are collected at the end.
synth-units:
	@rm -f $(foreach unit,$(SYN_UNITS),$(SYN_BUILD)/large-$(unit)/synth.summary)
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(SYN_JOBS) \
	  $(addprefix synth-check-,$(SYN_UNITS))
	@$(call all_pass,synthesis checks failed,$(SYN_UNITS),$(SYN_BUILD)/large-%/synth.summary)

synth-check-%: synth-part-%
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-unit UNIT=$*

# THROUGH PATHS
# Every input that reaches an output of a unit without a register, in both
# builds, one line per input and output. The list of tbr_list is apart from
# that of tbr_srch, which contains it.
THROUGH_UNITS := $(SYN_UNITS) tbr_list
THROUGH_DIR := $(SYN_BUILD)/through

.PHONY: through

through: $(foreach build,$(BUILDS),$(foreach unit,$(THROUGH_UNITS),$(THROUGH_DIR)/$(unit)-$(build).txt))
	cat $^ > $(THROUGH_DIR)/through.txt
	@cat $(THROUGH_DIR)/through.txt

$(THROUGH_DIR)/%.txt: syn/through.tcl $(RTL)
	@mkdir -p $(THROUGH_DIR)
	TBR_UNIT=$(word 1,$(subst -, ,$*)) TBR_BUILD=$(word 2,$(subst -, ,$*)) TBR_THROUGH=$@.part \
	  TMPDIR=/tmp $(YOSYS) -q -l $(THROUGH_DIR)/$*.log -c syn/through.tcl
	mv -f $@.part $@

# LAYOUT
# A unit past PNR_MAX_CELLS after synthesis is laid out by its parts, each
# part synthesized as a top of its own with the small build's sizes. Routing
# takes about an hour per 30,000 cells here, so the size is checked before
# placement starts.
PNR_MAX_CELLS ?= 40000
# The lists of one engine do not split further, so tbr_list is laid out whole
# 7% past the guide. Its detailed routing takes about 16 GB.
PNR_MAX_CELLS_tbr_list := 45000
PNR_LIMIT = $(or $(PNR_MAX_CELLS_$(UNIT)),$(PNR_MAX_CELLS))
PNR_PARTS_tbr_srch := tbr_srch_expand tbr_list
PNR_PARTS_tbr_irc := tbr_irc_apply_row tbr_irc_buffer tbr_irc_lane_half tbr_irc_scale_root \
  tbr_irc_scale_entry
PNR_PARTS_tbr_rot := tbr_rot_row
PNR_PARTS_tbr_llr := tbr_llr_leaf tbr_llr_bit
PNR_PARTS_tbr_qr := tbr_qr_scale tbr_qr_pivot tbr_qr_cordic tbr_qr_out
# The first step, because only it has the column keys and it has the most rows.
PART_ARGS_tbr_qr_pivot := SYNTH_SLANG_ARGS="-G STEP=0"
# A gain-factor stage of the first step's last level, the widest of the array
PART_ARGS_tbr_qr_cordic := SYNTH_SLANG_ARGS="-G ROWS=6 -G LEVEL=3 -G ITER=1 -G IN_W=28 -G OUT_W=28"
# Row 3 has the most products of the whitening rows
PART_ARGS_tbr_irc_apply_row := SYNTH_SLANG_ARGS="-G ROW=3"
# The group store (u_store) is the wider buffer, 865 bits by 32 in the small build
# Its 14 macros leave short rows between them, where CTS could not place a
# dummy clock load at 40% utilization. At 22%, 24% and 25% detailed placement
# found no site for an input buffer or a clock buffer.
PART_ARGS_tbr_irc_buffer := SYNTH_SLANG_ARGS="-G WIDTH=865 -G DEPTH=32" CORE_UTILIZATION=26
# The halves of a lane differ only in the sign of their third product, so the real half stands for both
PART_ARGS_tbr_irc_lane_half := SYNTH_SLANG_ARGS="-G PART=0"
PNR_STAT = $(SYN_BUILD)/small-$(UNIT)/reports/asap7/$(UNIT)/base/synth_stat.txt

# Without UNIT, make pnr lays out the whole small build, one unit or part at
# a time, and collects the verdicts at the end
PNR_WHOLE := tbr_cmd tbr_egr tbr_disp tbr_ing
PNR_SPLIT := tbr_srch tbr_llr tbr_rot tbr_qr tbr_irc
PNR_BLOCKS := $(PNR_WHOLE) $(foreach unit,$(PNR_SPLIT),$(PNR_PARTS_$(unit)))

ifeq ($(origin UNIT),file)
pnr:
	-@for unit in $(PNR_WHOLE); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr UNIT=$$unit; \
	done
	-@for unit in $(PNR_SPLIT); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-parts UNIT=$$unit; \
	done
	@$(call all_pass,layout failed for,$(PNR_BLOCKS),$(SYN_BUILD)/small-%/route.summary)
	@echo "layout of $(words $(PNR_BLOCKS)) units and parts: result PASS"
else
# A part can set its own flow variables in PART_ARGS_<module>, such as the
# parameters of the instance it stands for (SYNTH_SLANG_ARGS=-G...). They
# apply to the layout alone, never to the large build's synthesis. The flow
# has no view of a black box (SYNTH_BLACKBOXES), so a part that keeps one
# synthesizes but cannot be placed.
pnr:
	@mkdir -p $(SYN_BUILD)/small-$(UNIT)
	$(call orfs,$(SYN_BUILD)/small-$(UNIT),$(UNIT),small) $(PART_ARGS_$(UNIT)) synth
	@cells=$$(awk '/ cells$$/ { count = $$1 } END { print count + 0 }' $(PNR_STAT)); \
	echo "$(UNIT) small build, synthesis: $$cells cells"; \
	[ $$cells -gt 0 ] && [ $$cells -le $(PNR_LIMIT) ] || \
	  { echo "$(UNIT) is past $(PNR_LIMIT) cells, $(if $(PNR_PARTS_$(UNIT)),lay out its parts with make pnr-parts,and it has no parts)"; exit 1; }
	$(call orfs,$(SYN_BUILD)/small-$(UNIT),$(UNIT),small) $(PART_ARGS_$(UNIT)) route
	$(call sta_check,$(SYN_BUILD)/small-$(UNIT),$(UNIT),small,route,,$(PART_ARGS_$(UNIT)))
endif

# Every part is laid out, and the verdicts are collected at the end
pnr-parts:
	@test -n "$(PNR_PARTS_$(UNIT))" || { echo "$(UNIT) has no parts, use make pnr"; exit 1; }
	-@for part in $(PNR_PARTS_$(UNIT)); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr UNIT=$$part; \
	done
	@$(call all_pass,layout of $(UNIT) failed for,$(PNR_PARTS_$(UNIT)),$(SYN_BUILD)/small-%/route.summary)

# LAYOUT BY BLOCKS
# The shell of a unit is laid out whole, with each part of PNR_PARTS_<unit>
# as a hard block. The blocks are laid out first, in the shell's own work
# folder under the nickname <unit>_<part>, as the flow's BLOCKS would place
# them, and each is judged on its own route like make pnr judges a part. A
# block that fails its check still gets its views, so that the shell is laid
# out, and the shell's check then fails on the block's summary.
#
# BLOCKS itself is not set, because it feeds one <block>_typ.lib to both
# corners, while the abstract step writes <block>_WC.lib and <block>_BC.lib
# under CORNERS. The views enter through the TBR_BLOCK variables instead, so
# each corner gets its own timing model. The shell then names the platform's
# BLOCKS power grid itself, which the platform picks only when BLOCKS is set.
.PHONY: pnr-shell pnr-block pnr-block-check

SHELL_DIR = $(SYN_BUILD)/shell-$(UNIT)
SHELL_PARTS = $(PNR_PARTS_$(UNIT))
SHELL_STAT = $(SHELL_DIR)/reports/asap7/$(UNIT)/base/synth_stat.txt
PDN_DIR = $(FLOW_HOME)/platforms/asap7/openRoad/pdn
block_results = $(abspath $(SHELL_DIR))/results/asap7/$(UNIT)_$(1)/base

# A block routes on M2 to M5 only. Its own grid has its power pins on M5, so
# M6 and M7 stay free above it for the shell's M6 stripes, which connect to
# those pins, and for the shell's wires across the block.
block_args = DESIGN_NICKNAME=$(UNIT)_$(1) PDN_TCL=$(PDN_DIR)/BLOCK_grid_strategy.tcl \
  MAX_ROUTING_LAYER=M5 $(PART_ARGS_$(1))

# A shell with RAM macros of its own also joins their M4 supply pins
SHELL_PDN = $(if $(MACRO_OWNERS_$(UNIT)),$(CURDIR)/syn/shell_pdn.tcl,$(PDN_DIR)/BLOCKS_grid_strategy.tcl)

# The parts enter synthesis as black boxes of the flow, so every instance gets
# the ports of the first, and one block stands for every instance. These parts
# have instances with other parameters than their layout, so their units
# cannot be laid out this way (tbr_qr_pivot of the later steps, the
# tbr_qr_cordic stages of other sizes, tbr_irc_apply_row at rows 0 to 2, the
# RE wait buffer of tbr_irc and the imaginary lane halves).
SHELL_MIXED_PARTS := tbr_qr_pivot tbr_qr_cordic tbr_irc_apply_row tbr_irc_buffer tbr_irc_lane_half

# FLOORPLAN OF A SHELL
# The core margin is 2 um against the flow's 1 um, because the block grid's
# M5 and M6 core rings need 1.7 um between core and die. The blocks get a
# 5 um halo against the 2 um of the RAM macros, because over a block only M6
# runs horizontally, under the shell's M6 stripes. With 2 um, the shell of
# tbr_llr kept an overflow of about 2,200 in global routing, four fifths of
# it horizontal over blocks, and it grew from the 5th to the 10th iteration.
# With 5 um it cleared in four iterations.
SHELL_ARGS = SYNTH_HIERARCHICAL=0 SYNTH_BLACKBOXES="$(SHELL_PARTS)" PDN_TCL=$(SHELL_PDN) \
  CORE_MARGIN=2 MACRO_PLACE_HALO="5 5" \
  TBR_BLOCK_LEFS="$(foreach part,$(SHELL_PARTS),$(call block_results,$(part))/$(part).lef)" \
  TBR_BLOCK_LIBS_WC="$(foreach part,$(SHELL_PARTS),$(call block_results,$(part))/$(part)_WC.lib)" \
  TBR_BLOCK_LIBS_BC="$(foreach part,$(SHELL_PARTS),$(call block_results,$(part))/$(part)_BC.lib)"
SHELL_SUMMARIES = TBR_BLOCK_SUMMARIES="$(foreach part,$(SHELL_PARTS),$(part)=$(abspath $(SHELL_DIR))/$(part).summary)"

pnr-shell:
	@test -n "$(SHELL_PARTS)" || { echo "$(UNIT) has no parts, use make pnr"; exit 1; }
	@test -z "$(filter $(SHELL_MIXED_PARTS),$(SHELL_PARTS))" || \
	  { echo "$(filter $(SHELL_MIXED_PARTS),$(SHELL_PARTS)) of $(UNIT) differ by instance"; exit 1; }
	@mkdir -p $(SHELL_DIR)
	-@for part in $(SHELL_PARTS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-block UNIT=$(UNIT) BLOCK=$$part; \
	done
	$(call orfs,$(SHELL_DIR),$(UNIT),small) $(SHELL_ARGS) synth
	@cells=$$(awk '/ cells$$/ { count = $$1 } END { print count + 0 }' $(SHELL_STAT)); \
	echo "$(UNIT) shell, synthesis: $$cells cells and $(words $(SHELL_PARTS)) kinds of block"; \
	[ $$cells -gt 0 ] && [ $$cells -le $(PNR_MAX_CELLS) ] || \
	  { echo "the shell of $(UNIT) is past $(PNR_MAX_CELLS) cells"; exit 1; }
	$(call orfs,$(SHELL_DIR),$(UNIT),small) $(SHELL_ARGS) route
	$(call sta_check,$(SHELL_DIR),$(UNIT),small,route,,$(SHELL_ARGS) $(SHELL_SUMMARIES))

# One block and its views, judged on its route. The views are written from
# the finished block with its extracted parasitics, by the flow's abstract
# step (do-generate_abstract) and only when they are older than the block.
# The flow's generate_abstract target is not used, because it remakes its GDS
# merge and the views on every call, which would send the shell back to
# synthesis. The check runs in a make of its own, so that its summary is
# renamed for the shell (<block>.summary) whatever the verdict.
BLOCK_FINAL = $(call block_results,$(BLOCK))/6_final

pnr-block:
	@mkdir -p $(SHELL_DIR)
	rm -f $(SHELL_DIR)/$(BLOCK).summary
	$(call orfs,$(SHELL_DIR),$(BLOCK),small) $(call block_args,$(BLOCK)) $(addprefix $(BLOCK_FINAL).,def v sdc)
	test $(call block_results,$(BLOCK))/$(BLOCK).lef -nt $(BLOCK_FINAL).def || \
	  $(call orfs,$(SHELL_DIR),$(BLOCK),small) $(call block_args,$(BLOCK)) do-generate_abstract
	@for view in $(BLOCK).lef $(BLOCK)_WC.lib $(BLOCK)_BC.lib; do \
	  test -s $(call block_results,$(BLOCK))/$$view || { echo "no $$view for $(BLOCK)"; exit 1; }; \
	done
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-block-check UNIT=$(UNIT) BLOCK=$(BLOCK)
	mv -f $(SHELL_DIR)/route.summary $(SHELL_DIR)/$(BLOCK).summary
	@grep -qx "result PASS" $(SHELL_DIR)/$(BLOCK).summary

pnr-block-check:
	$(call sta_check,$(SHELL_DIR),$(BLOCK),small,route,,$(call block_args,$(BLOCK)))

# ASSEMBLED TIMING AFTER LAYOUT
# The small build's top is linked with a timing model of each unit on the
# abort paths and timed as synth-link times the large build. A unit
# laid out whole by make pnr enters with its routed delays and the parasitics
# extracted from its route. The engine, tbr_rot and tbr_llr are laid out by
# parts, so they enter as models of their synthesized netlists, without wires.
# tbr_irc and tbr_qr are on none of these paths and are left out of the
# netlist. The top's own wires are not placed, so they count as zero.
# PNR_HOME is the folder that holds the layouts (small-<unit>).
.PHONY: pnr-link pnr-view

PNR_HOME ?= $(SYN_BUILD)
LINK_ROUTED ?= tbr_cmd tbr_egr tbr_ing tbr_disp
LINK_SYNTH ?= tbr_srch tbr_rot tbr_llr
LINK_UNITS = $(LINK_ROUTED) $(LINK_SYNTH)
LINK_DIR := $(SYN_BUILD)/link-small
LINK_TOP = $(abspath $(LINK_DIR))/results/asap7/tbr_top/base
link_view = $(abspath $(PNR_HOME))/small-$(1)/view
LINK_VIEWS = TBR_BLOCK_LEFS="$(foreach unit,$(LINK_UNITS),$(call link_view,$(unit))/$(unit).lef)" \
  TBR_BLOCK_LIBS_WC="$(foreach unit,$(LINK_UNITS),$(call link_view,$(unit))/$(unit)_WC.lib)" \
  TBR_BLOCK_LIBS_BC="$(foreach unit,$(LINK_UNITS),$(call link_view,$(unit))/$(unit)_BC.lib)" \
  TBR_BLOCK_SUMMARIES="$(foreach unit,$(LINK_UNITS),$(unit)=$(call link_view,$(unit))/$(unit).summary)"
# A model has no registers inside, so a link from a unit to itself is a path
# that leaves it and comes back through another unit.
LINKS_small ?= u_cmd:u_egr u_cmd:u_ing u_cmd:u_cmd u_cmd:u_disp u_cmd:g_engine.u_srch u_cmd:u_llr u_cmd:u_rot \
  u_disp:g_engine.u_srch g_engine.u_srch:u_disp g_engine.u_srch:g_engine.u_srch u_rot:u_disp

pnr-link: $(addprefix pnr-view-,$(LINK_UNITS))
	@mkdir -p $(LINK_DIR)
	$(call orfs,$(LINK_DIR),tbr_top,small) SYNTH_HIERARCHICAL=0 SYNTH_BLACKBOXES="$(SYN_UNITS)" \
	  $(LINK_TOP)/1_2_yosys.v > $(LINK_DIR)/synth.log 2>&1 || { tail -20 $(LINK_DIR)/synth.log; exit 1; }
	DROPPED='$(subst $(eval) ,|,$(filter-out $(LINK_UNITS),$(SYN_UNITS)))' perl -0pe \
	  's/ #\(\n(?:[ \t]*\.\w+\([^()\n]*\),?\n)*[ \t]*\) / /g; \
	  s/^(?:[ \t]*\(\*[^\n]*\*\)\n)*[ \t]*(?:$$ENV{DROPPED}) \S+\s+\(\n.*?\n[ \t]*\);\n//gms' \
	  $(LINK_TOP)/1_2_yosys.v > $(LINK_TOP)/1_2_linked.v
	$(call sta_check,$(LINK_DIR),tbr_top,small,synth,1_2_linked.v,$(LINK_VIEWS) \
	  TBR_LINKS="$(LINKS_small)" TBR_MACRO_OWNERS=)

pnr-view-%:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-view UNIT=$*

# One unit judged again and its models written, from its route or, for a unit
# in LINK_SYNTH, from its synthesis in the folder that make pnr uses. A unit
# that fails its check still gets its models, and pnr-link then fails on it.
VIEW_STAGE = $(if $(filter $(UNIT),$(LINK_SYNTH)),synth,route)
VIEW_HOME = $(PNR_HOME)/small-$(UNIT)

pnr-view:
	rm -rf $(VIEW_HOME)/view
	@mkdir -p $(VIEW_HOME)/view
ifneq ($(filter $(UNIT),$(LINK_SYNTH)),)
	$(call orfs,$(VIEW_HOME),$(UNIT),small) synth > $(VIEW_HOME)/view/synth.log 2>&1 || \
	  { tail -20 $(VIEW_HOME)/view/synth.log; exit 1; }
else
	@test -f $(VIEW_HOME)/results/asap7/$(UNIT)/base/5_route.odb || \
	  { echo "no route of $(UNIT) in $(VIEW_HOME), lay it out with make pnr"; exit 1; }
endif
	$(call orfs,$(VIEW_HOME),$(UNIT),small) run RUN_SCRIPT=$(CURDIR)/syn/abstract.tcl \
	  RUN_LOG_NAME_STEM=view TBR_STAGE=$(VIEW_STAGE) $(if $(filter synth,$(VIEW_STAGE)),TBR_NETLIST=1_2_yosys.v) \
	  TBR_SUMMARY=$(call link_view,$(UNIT))/$(UNIT).summary TBR_MACRO_OWNERS="$(MACRO_OWNERS_$(UNIT))" \
	  TBR_ABSTRACT_DIR=$(call link_view,$(UNIT)) > $(VIEW_HOME)/view/view.log 2>&1 || \
	  { tail -20 $(VIEW_HOME)/view/view.log; exit 1; }
	@echo "$(UNIT) small build, $(VIEW_STAGE) view:"
	@cat $(VIEW_HOME)/view/$(UNIT).summary
	@for view in $(UNIT).lef $(UNIT)_WC.lib $(UNIT)_BC.lib; do \
	  test -s $(VIEW_HOME)/view/$$view || { echo "no $$view for $(UNIT)"; exit 1; }; \
	done

# GATE-LEVEL RESET CHECK
# GATE_ARGS=+no_reset leaves reset deasserted, and the check must then fail.
GATE_DIR = $(SYN_BUILD)/gate-$(GATE_TOP)$(if $(GATE_SHELL),-shell)
GATE_NETLIST = $(GATE_DIR)/results/asap7/$(GATE_TOP)/base/1_2_yosys.v
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)

# BY PARTS
# A unit too large to simulate whole is simulated by the netlists in
# GATE_PARTS_<unit>, chosen so that every block of the unit is at gate level
# in one of them. PART=<unit> takes the unit's own module with the modules in
# GATE_BLACKBOXES_<unit> left as black boxes. PART=<part> takes one instance
# of a part, at the path GATE_INSTANCE_<part> in the unit, with that
# instance's parameters (GATE_PARAMS_<part>) and its own black boxes. These
# lists are apart from the layout's, because simulator memory limits them
# (about 13 KB a cell in Icarus), not the size of a placement.
GATE_PARTS_tbr_irc := tbr_irc tbr_irc_factor tbr_irc_step tbr_irc_lane tbr_irc_scale tbr_irc_apply
GATE_BLACKBOXES_tbr_irc := tbr_irc_factor tbr_irc_apply
GATE_INSTANCE_tbr_irc_factor := u_factor
GATE_BLACKBOXES_tbr_irc_factor := tbr_irc_step tbr_irc_scale
# The first step has the most updates per group
GATE_INSTANCE_tbr_irc_step := u_factor.g_step[0].u_step
GATE_PARAMS_tbr_irc_step := STEP=0
GATE_BLACKBOXES_tbr_irc_step := tbr_irc_lane
GATE_INSTANCE_tbr_irc_lane := u_factor.g_step[0].u_step.g_lane[0].u_lane
GATE_INSTANCE_tbr_irc_scale := u_factor.u_scale
# The group path, because its side field is two bits against 212 on the RE path
GATE_INSTANCE_tbr_irc_apply := u_group_apply
GATE_PARAMS_tbr_irc_apply := SIDE_W=2

GATE_PARTS_tbr_qr := tbr_qr tbr_qr_scale tbr_qr_step tbr_qr_pivot tbr_qr_cordic tbr_qr_out
GATE_BLACKBOXES_tbr_qr := tbr_qr_scale tbr_qr_step tbr_qr_out
GATE_INSTANCE_tbr_qr_scale := u_scale
GATE_INSTANCE_tbr_qr_step := g_step[0].g_first.u_step
GATE_PARAMS_tbr_qr_step := STEP=0
GATE_BLACKBOXES_tbr_qr_step := tbr_qr_pivot tbr_qr_cordic
GATE_INSTANCE_tbr_qr_pivot := g_step[0].g_first.u_step.u_pivot
GATE_PARAMS_tbr_qr_pivot := STEP=0
# The stage of the layout part, the widest of the array
GATE_INSTANCE_tbr_qr_cordic := g_step[0].g_first.u_step.g_stage[44].g_chain.u_cordic
GATE_PARAMS_tbr_qr_cordic := ROWS=6 LEVEL=3 ITER=1 IN_W=28 OUT_W=28
GATE_INSTANCE_tbr_qr_out := u_out

GATE_TOP = $(or $(PART),$(UNIT))
GATE_SHELL = $(filter $(UNIT),$(PART))
INSTANCE = $(GATE_INSTANCE_$(PART))
GATE_PARAMS = $(GATE_PARAMS_$(PART))
GATE_BLACKBOXES = $(GATE_BLACKBOXES_$(PART))
GATE_PATH = $(UNIT)$(if $(GATE_SHELL),,.$(INSTANCE))
GATE_RTL_FILES = $(filter-out +%,$(shell cat rtl/tbr_small.f))

# Icarus cannot read our RTL, and a black box in the netlist carries every
# local parameter of its module, which Verilator refuses. The rest of the
# unit is therefore simulated as the flow's own front end reads it, written
# out as word-level Verilog with one module per instance, named
# <module>$<unit>.<path> as the netlist names its black boxes. The module
# that the netlist replaces is dropped from it.
GATE_SWAP = $(if $(GATE_SHELL),$(UNIT),$(PART)$$$(GATE_PATH))
GATE_SIM_FILES = $(if $(PART),$(GATE_DIR)/netlist.v $(GATE_DIR)/unit_rtl.v,$(GATE_NETLIST))

# A netlist with black boxes is flat, as the top shell is, because the flow
# cannot weigh a black box when it keeps hierarchy. A part is mapped with its
# unit's ABC script. The black boxes are made per instance after elaboration
# (syn/gate_blackbox.tcl), because the flow's SYNTH_BLACKBOXES elaborates a
# black box once and gives every instance the port widths of the first.
gate-netlist:
	@test -z "$(PART)" -o -n "$(filter $(PART),$(GATE_PARTS_$(UNIT)))" || \
	  { echo "$(PART) is not in GATE_PARTS_$(UNIT)"; exit 1; }
	@test -z "$(PART)" -o -n "$(GATE_SHELL)" -o -n "$(INSTANCE)" || \
	  { echo "no GATE_INSTANCE_$(PART) for $(PART)"; exit 1; }
	@mkdir -p $(GATE_DIR)
	$(call orfs,$(GATE_DIR),$(GATE_TOP),small) $(if $(filter $(UNIT),$(SYN_AREA_UNITS)),ABC_AREA=1) \
	  $(if $(GATE_PARAMS),SYNTH_SLANG_ARGS="$(addprefix -G ,$(GATE_PARAMS))") \
	  $(if $(GATE_BLACKBOXES),SYNTH_HIERARCHICAL=0 SYNTH_BLACKBOXES= TBR_BLACKBOXES="$(GATE_BLACKBOXES)" \
	    SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/gate_blackbox.tcl) \
	  $(if $(PART),$(abspath $(GATE_NETLIST)),synth) > $(GATE_DIR)/synth.log 2>&1 || \
	  { tail -20 $(GATE_DIR)/synth.log; exit 1; }
ifneq ($(PART),)
	cd $(GATE_DIR) && TMPDIR=/tmp $(YOSYS) -q -l unit_rtl.log -p "read_slang -D SYNTHESIS \
	  --keep-hierarchy --compat=vcs --ignore-assertions -D TBR_BUILD_SMALL \
	  $(addprefix $(CURDIR)/,$(GATE_RTL_FILES)) --top $(UNIT); proc; opt_clean; \
	  bmuxmap; demuxmap; bwmuxmap; write_verilog -noattr unit_full.v"
	GATE_SWAP='$(GATE_SWAP)' perl -0pe 's/^module \\?\Q$$ENV{GATE_SWAP}\E ?\(.*?^endmodule\n//ms or \
	  die "no module $$ENV{GATE_SWAP}\n"' $(GATE_DIR)/unit_full.v > $(GATE_DIR)/unit_rtl.v
	perl -pe '$(if $(GATE_BLACKBOXES),s/^(\s*\\(?:$(subst $(eval) ,|,$(GATE_BLACKBOXES)))\$$)$(GATE_TOP)\./$$1$(GATE_PATH)./)' \
	  $(GATE_NETLIST) > $(GATE_DIR)/netlist.v
endif

# With PART set, Icarus must also report no port width mismatch, because a
# black box of the wrong width still compiles.
gate-check: gate-netlist
	@test -f syn/$(GATE_TOP)_gate_tb.sv || { echo "no gate-level testbench for $(GATE_TOP)"; exit 1; }
	$(IVERILOG) -g2012 -o $(GATE_DIR)/gate_tb.vvp -s $(GATE_TOP)_gate_tb -DTBR_BUILD_SMALL \
	  $(addprefix -P$(GATE_TOP)_gate_tb.,$(GATE_PARAMS)) \
	  rtl/tbr_pkg.sv syn/tbr_gate_check.sv syn/$(GATE_TOP)_gate_tb.sv syn/tbr_fakeregfile.v \
	  $(GATE_SIM_FILES) $(GATE_CELLS) $(if $(PART),2>&1 | tee $(GATE_DIR)/gate_compile.log; \
	  test $${PIPESTATUS[0]} = 0 && ! grep "port.*expects" $(GATE_DIR)/gate_compile.log)
	$(VVP) -n $(GATE_DIR)/gate_tb.vvp $(GATE_ARGS) | tee $(GATE_DIR)/gate_check.log
	@grep -qx "GATE CHECK PASSED" $(GATE_DIR)/gate_check.log

# GATE-LEVEL TOP-LEVEL TEST
# One unit's small-build netlist stands in for its RTL inside the small
# build's top-level testbench, which runs GATE_TEST against the model. The
# netlist keeps the RTL's port names as flat vectors, so the top's by-name
# connections still bind, and its inner modules carry their instance path in
# their names, so they never clash with the RTL's. With PART set, the unit is
# simulated as for the reset check, and a part's netlist takes the name of
# the module it replaces, so that no other instance of the part binds to it.
# GATE_TEST can list several tests, which then share one build.
GATE_TEST ?= smoke
GATE_SMOKE_DIR = $(BUILD)/gate-smoke/$(patsubst gate-%,%,$(notdir $(GATE_DIR)))
# The platform's flop models race in Verilator, so our own flop models stand
# in for its sequential cells here (see syn/tbr_gate_flops.sv). A netlist
# with a sequential cell that has no model there stops before the build.
GATE_SEQ_CELLS = $(filter %_SEQ_RVT_TT_220101.v,$(GATE_CELLS))
GATE_SMOKE_CELLS = $(filter-out $(GATE_SEQ_CELLS),$(GATE_CELLS)) syn/tbr_gate_flops.sv
GATE_DEFINE = TBR_GATE_$(shell echo $(UNIT) | tr a-z A-Z)
GATE_SMOKE_FILES = $(if $(PART),$(if $(GATE_SHELL),$(GATE_DIR),$(GATE_SMOKE_DIR))/netlist.v \
  $(GATE_DIR)/unit_rtl.v,$(GATE_NETLIST))

# The log is line buffered, so a run stopped by TEST_TIMEOUT still shows what
# it printed.
gate-smoke: gate-netlist $(BUILD)/tb/libtbc.a
	@mkdir -p $(GATE_SMOKE_DIR)
	grep -vx rtl/$(UNIT).sv rtl/tbr_small.f > $(GATE_SMOKE_DIR)/files.f
ifneq ($(PART),$(GATE_SHELL))
	GATE_SWAP='$(GATE_SWAP)' perl -pe 's/^module $(PART)\(/module \\$$ENV{GATE_SWAP} (/' \
	  $(GATE_DIR)/netlist.v > $(GATE_SMOKE_DIR)/netlist.v
endif
	rm -f $(GATE_SMOKE_DIR)/Vtbr_tb
	@test -n "$(GATE_SEQ_CELLS)" || { echo "no sequential cell models in $(FLOW_HOME)"; exit 1; }
	@sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $(GATE_SEQ_CELLS) | \
	  grep -vxF -f <(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' syn/tbr_gate_flops.sv) > $(GATE_SMOKE_DIR)/unmodeled.txt; \
	cells=$$(grep -ohwF -f $(GATE_SMOKE_DIR)/unmodeled.txt $(GATE_SMOKE_FILES) | sort -u | tr '\n' ' '); \
	test -z "$$cells" || { echo "no model in syn/tbr_gate_flops.sv for sequential cells $$cells"; exit 1; }
	$(call verilate_tb,$(GATE_SMOKE_DIR),-D$(GATE_DEFINE) -f $(GATE_SMOKE_DIR)/files.f \
	  $(GATE_SMOKE_FILES) syn/tbr_fakeregfile.v $(GATE_SMOKE_CELLS))
	@for test in $(GATE_TEST); do \
	  echo "timeout $(TEST_TIMEOUT) $(GATE_SMOKE_DIR)/Vtbr_tb +TEST=$$test +verilator+rand+reset+2"; \
	  timeout $(TEST_TIMEOUT) stdbuf -oL -eL $(GATE_SMOKE_DIR)/Vtbr_tb +TEST=$$test +verilator+rand+reset+2 \
	    > $(GATE_SMOKE_DIR)/$$test.log 2>&1; \
	  grep -m5 "^TEST \|^ERROR\|%Error" $(GATE_SMOKE_DIR)/$$test.log || \
	    echo "no verdict in $(GATE_SMOKE_DIR)/$$test.log"; \
	done
	@for test in $(GATE_TEST); do grep -q "^TEST PASSED" $(GATE_SMOKE_DIR)/$$test.log || exit 1; done
