Tiburon-MIMO implementation
===========================

We implement the block with the stock OpenROAD flow on the ASAP7 PDK. One
flow configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``) serve every run. Synthesis reads the RTL with the
slang front end and defines ``TBR_ASAP7_MACROS``, so the RAM wrapper
``tbr_ram_1r1w`` maps every array onto fakeregfile macros. Timing is checked
at the slow (WC) and fast (BC) corners at 368.64 MHz (2713 ps).

Every target below works in its own folder under ``build/syn/`` and ends with
a summary of the measured figures and a verdict line. A target passes only if
the verdict reads PASS, so a run that stops early, or a summary that misses a
figure, fails.

=====================  =========================================================
Target                 Run
=====================  =========================================================
``make synth``         Large build, whole top, synthesis and timing
``make synth-unit``    Large build, one unit (``UNIT=tbr_srch``), same checks
``make synth-units``   ``synth-unit`` for every unit in turn
``make pnr``           Small build, one unit, through detailed routing
``make gate-check``    Small build, one unit's netlist from X through reset
=====================  =========================================================

Constraints
-----------

Every input and output has a maximum delay of 40% of the period and a
minimum delay that leaves 50 ps of hold margin. The port delays refer to a
virtual clock with 100 ps of source latency, which stands for the clock tree
of the neighbouring unit. Before clock tree synthesis the block clock carries
the same 100 ps as ideal latency, so the port budgets are the same before and
after the tree is built.

The latency matters where a unit writes an input record straight into a RAM
macro, as tbr_egr does with ``i_llr`` and its reorder buffer. The
macro clock pin sits at the end of the tree, about 155 ps from the clock port
at the fast corner, and the macro has a 50 ps hold requirement. Against a bare
clock edge such a path fails hold by up to 177 ps, and the hold repair runs
out of buffers on tbr_egr. At the top level the driving flop in tbr_llr sits on
the same tree, so the virtual clock gives the realistic case.

Before placement the reset net has no buffer tree, so ``make synth`` times
data pins only (reset paths are set false in the timing script). Hold is
reported there but judged only after routing, because the flow repairs hold
after clock tree synthesis. After routing, parasitics are extracted with
OpenRCX and every path, reset included, is judged at both corners.

Synthesis
---------

``make synth`` runs the flow's synthesis step on the whole large build and
then times the netlist. The summary gives the cell, flop, latch and macro
counts, the worst setup and hold slack at each corner with the start and end
point of each worst path, and the number of macros under each RAM owner. It
fails on a latch, on a negative setup slack, or on an owner without a macro.
The owners are the reorder buffers (``u_egr``) and the RE wait buffers
(``u_rot`` and ``u_irc``).

Whole-design synthesis does not finish on our machines. The slang front end
gives every instance its own module, so the flow synthesizes sixteen separate
copies of the engine, and one engine alone takes 11 to 14 minutes in Yosys
and comes to about 190,000 cells. We stopped the whole-design run after 33 minutes,
still in the coarse synthesis pass, with a projected size of about 3 million
cells. The large build is therefore synthesized unit by unit with
``make synth-units``, from the same configuration and constraints. tbr_list
is synthesized inside tbr_srch.

Measured with ``make synth-unit`` (large build, slack in ps, "internal" is
register to register only):

========  ======  =====  ======  ========  ========  =======  =======  ===========  ============
Unit      Cells   Flops  Macros  Setup WC  Setup BC  Hold WC  Hold BC  Internal WC  Result
========  ======  =====  ======  ========  ========  =======  =======  ===========  ============
tbr_cmd   9152    1589   0       243.6     398.9     38.4     -6.4     1983.5       pass
tbr_ing   31866   5601   0       26.0      291.0     37.8     -6.8     1808.7       pass
tbr_irc                                                                             fail, see below
tbr_qr                                                                              not finished
tbr_rot                                                                             not finished
tbr_disp                                                                            not finished
tbr_srch  190554  35552  0       217.7     386.2     64.7     5.4      1071.8       pass
tbr_llr                                                                             not finished
tbr_egr                                                                             not finished
========  ======  =====  ======  ========  ========  =======  =======  ===========  ============

The engine's worst path runs from ``i_epoch`` to ``o_load_ready``. Its worst
register to register path, inside the expansion, holds 1072 ps at the slow
corner. tbr_ing has the smallest margin, 26 ps on a combinational path from
``i_s_tdata`` to ``o_desc_pop``, which sees 20% of the period once the port
budgets are taken and has no wire load yet.

``make synth-unit UNIT=tbr_irc`` failed in both of its runs, so tbr_irc has
no timing figure. The first run stopped after 91 seconds, when Yosys crashed
(signal 11) in the first OPT_CLEAN of the fine synthesis pass. We have not
found which construct it failed on. The revision of the second run differs in
its bit-length search, now a halving tree, and its diagonal compares, and it
passed that point. That run stopped after 14 minutes, when ABC failed with
status F while mapping ``tbr_irc_apply`` of the H columns, a module the
rework left unchanged.

The runs of the units marked not finished were stopped before they ended,
to free the machine for other runs. In the small build the reorder buffer of tbr_egr maps onto three
fakeregfile_128x64 macros, as the netlists of ``make pnr UNIT=tbr_egr`` and
``make gate-check UNIT=tbr_egr`` show. The large-build check of the reorder
and wait buffers is part of the unfinished runs.

Layout
------

``make pnr UNIT=<unit>`` takes one unit of the small build through the flow to
detailed routing. It then checks that every signal net has a wire, that the
router left no DRC marker, and that setup and hold slack are not negative at
either corner.

Measured with ``make pnr`` (small build, slack in ps, parasitics from
OpenRCX):

=======  =====  =====  ======  ========  ========  =======  =======  ========  ===  ==============================
Unit     Cells  Flops  Macros  Setup WC  Setup BC  Hold WC  Hold BC  Unrouted  DRC  Result
=======  =====  =====  ======  ========  ========  =======  =======  ========  ===  ==============================
tbr_cmd  5652   867    0       247.5     398.4     56.1     -31.4    0         0    fail, hold at BC
tbr_egr                                                                             not finished (detailed routing)
=======  =====  =====  ======  ========  ========  =======  =======  ========  ===  ==============================

tbr_cmd routes with every net wired and no DRC marker in 67 minutes on one
core, 49 of them in detailed routing. It meets setup at both corners but
misses hold at the fast corner by 31 ps on output ports that a flop drives
directly (``o_desc_view``). Its own clock tree is only about 60 ps deep at the
fast corner, so the 100 ps virtual clock latency asks for more hold than a
neighbour on the same tree would. The flow's hold repair after global
routing, on estimated parasitics and with no margin, reported hold met, so
the gap opens between estimate and extraction. The run predates the 10 ps
hold repair margin now in ``syn/config.mk``, which alone does not close 31 ps.
The latency figure is a known issue of the constraints and is not yet fixed.

Gate-level reset check
----------------------

``make gate-check UNIT=tbr_egr`` simulates the synthesized small-build netlist
of tbr_egr in Icarus Verilog with the ASAP7 cell models. Every flop and macro
word starts unknown. The testbench holds reset for four cycles with the
handshake inputs low and the record payload unknown, then checks for 64
cycles that the handshakes, abort status, slot returns and counter events are
known, and that no output beat appears. The fakeregfile macros use our own
model (``syn/tbr_fakeregfile.v``), because the platform's Verilog model has
single-port pins that do not match the liberty view.

``make gate-check UNIT=tbr_egr`` passes. The check also fails as it should
when the reset is never asserted, since every control output then stays
unknown.

Not run
-------

- ``make synth`` on the whole large build, stopped as described above.
- ``make synth-unit`` to the end for tbr_irc, tbr_qr, tbr_rot, tbr_disp,
  tbr_llr and tbr_egr.
- ``make pnr UNIT=tbr_egr`` to the end, and ``make pnr`` on any other unit
  than tbr_cmd.
- The synthesized netlist in a top-level test. Only the reset check of one
  unit is run at gate level.
