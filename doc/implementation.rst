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
``make synth-units``   ``synth-unit`` for every unit, four at a time
``make pnr``           Small build, one unit, through detailed routing
``make gate-check``    Small build, one unit's netlist from X through reset
=====================  =========================================================

Constraints
-----------

Every input and output has a maximum delay of 40% of the period and a
minimum delay that leaves 50 ps of hold margin. The neighbouring units sit on
the same clock tree, so the port delays are counted from the clock arrival at
one of the unit's own flops rather than from the clock port
(``set_input_delay -reference_pin``). The flop is the first standard-cell flop
by name, so every stage of a run and every rerun use the same one. Before
clock tree synthesis that arrival is the ideal clock edge. After it, the
arrival is the propagated latency of that leaf at the corner being timed, which
is what a neighbour's flop on the same tree sees.

A fixed latency cannot follow the corners. After clock tree synthesis of
tbr_cmd (``make pnr UNIT=tbr_cmd``) the reference flop is clocked 157 ps after
the clock port at the slow corner and 89 ps at the fast corner. The earlier
constraint gave a virtual clock 100 ps of source latency, which asked for more
hold on outputs driven straight from flops (``o_desc_view``) than the tree
provides, and the first routed tbr_cmd missed hold at the fast corner by
31 ps. A bare clock edge is wrong the other way. An input that is written
straight into a RAM macro, as ``i_llr`` is into the reorder buffer of tbr_egr,
then sees the whole tree as a hold requirement and misses by up to 177 ps.
Note that OpenSTA drops the latency of a virtual clock given without
``-source`` once the clock is propagated, so a virtual clock is not used at
all.

Before placement the reset net has no buffer tree, so ``make synth`` times
data pins only (reset paths are set false in the timing script). Hold is
reported there but judged only after routing, because the flow repairs hold
after clock tree synthesis. After routing, parasitics are extracted with
OpenRCX and every path, reset included, is judged at both corners.

Synthesis
---------

``make synth-unit UNIT=<unit>`` runs the flow's synthesis step on one unit of
the large build and then times the netlist. The summary gives the cell, flop,
latch and macro counts, the worst setup and hold slack at each corner with
the start and end point of each worst path, the number of macros under each
RAM owner, and the worst setup path into each part of the unit (its own
registers, and each child instance). It fails on a latch, on a negative setup
slack, or on an owner without a macro. The owners are the reorder buffers
(``u_egr``) and the RE wait buffers (``u_rot`` and ``u_irc``). tbr_list is
synthesized inside tbr_srch.

Most units are mapped with the flow's ABC speed script, which restructures
the logic in five rounds before mapping it. tbr_qr and tbr_irc are wide adder
arrays with much setup slack, and they use the flow's area script instead
(``SYN_AREA_UNITS`` in ``syn/syn.mk``), a single mapping pass followed by gate
sizing. On one tbr_qr CORDIC stage the speed script takes 26 s of ABC and the
area script 9 s, and tbr_qr holds 228 such stages. The area script costs
area. tbr_irc maps to 129,695 um2 with it and to 97,565 um2 with the speed
script, about a third more, and it meets timing either way (+557 ps and
+646 ps at the slow corner).

``make synth`` covers the whole large build. The slang front end gives every
instance its own module, so a single flow run would synthesize sixteen copies
of the engine. Such a run was stopped after 33 minutes, still in the coarse
pass. Instead we synthesize every unit on its own, in the folder and with the
settings of ``make synth-unit``, four units at a time (``SYN_JOBS``). The top
is synthesized flat with all units as black boxes. The netlists are then
concatenated, linked by module name and timed by OpenROAD as one flat design,
so every path between units is timed with the real logic on both sides. The
top shell keeps the units' local parameters on its black-box instances, and
OpenSTA's Verilog reader refuses a named parameter override, so the overrides
are removed before linking. No unit has a parameter port.

The engine is the exception. Its netlist first passes its own check, as in
``make synth-unit UNIT=tbr_srch``, and ``syn/abstract.tcl`` then writes an
abstract view of it: a timing model per corner (``write_timing_model``) and a
LEF outline. Nothing in the netlist is repaired or moved for this. The sixteen
engine instances in the top are timed through that view. Linking sixteen
engine netlists instead would need about 11.7 GB in OpenROAD for one corner
(0.73 GB per instance, measured with four), which this machine cannot spare.
The summary adds the engine's cells, flops and macros sixteen times over, and
the run fails if the engine fails its own check.

Besides the unit figures, the whole-design summary records the worst setup
path into each unit and of each link below. An engine instance counts as a
register here, with its clock pin as start point and its inputs as end
points. A link without registers on either side, or without a timed path,
fails the run.

======================================  ==========================================
Link (sender to receiver)               Signals
======================================  ==========================================
``u_cmd`` to ``u_ing``                  Descriptor view, epochs, abort
``u_ing`` to ``u_cmd``                  Descriptor pop, framing counts
``u_disp`` to ``g_engine.u_srch``       Search record broadcast, load valid
``g_engine.u_srch`` to ``u_disp``       Load ready
``g_engine.u_srch`` to ``u_llr``        Results into the 17-way selection
``u_llr`` to ``g_engine.u_srch``        Result ready
``u_llr`` to ``u_disp``                 Refund
``u_egr`` to ``u_disp``                 Slot free
======================================  ==========================================

Measured with ``make synth-unit`` for each unit (large build, slack in ps,
"internal" is register to register only):

========  =======  ======  ======  ========  ========  =======  =======  ===========  ============
Unit      Cells    Flops   Macros  Setup WC  Setup BC  Hold WC  Hold BC  Internal WC  Result
========  =======  ======  ======  ========  ========  =======  =======  ===========  ============
tbr_cmd   9019     1589    0       236.5     399.3     38.4     -6.5     1982.5       pass
tbr_ing   32208    5603    0       982.1     1316.9    37.8     -6.8     1795.7       pass
tbr_irc   1093701  54108   22      556.9     1204.9    0.0      -6.8     1188.7       pass
tbr_qr    1491442  98637   48      1367.2    1487.8    32.6     -6.4     1517.4       pass
tbr_rot   100066   13986   8       1091.6    1438.1    0.0      0.0      1091.6       pass
tbr_disp  37391    6230    14      114.8     336.6     0.0      -6.4     1357.1       pass
tbr_srch  149726   29849   0       229.4     391.1     64.9     5.5      1072.6       pass
tbr_llr   262302   19367   0       633.8     1150.3    37.8     -6.8     1224.8       pass
tbr_egr   24538    3452    12      301.9     425.9     0.0      -6.4     1383.9       pass
========  =======  ======  ======  ========  ========  =======  =======  ===========  ============

The tbr_irc and tbr_llr rows come from the netlists of the ``make synth``
run below, timed by ``make synth-unit`` in the same folder, and tbr_irc is
mapped with the area script there. The tbr_qr row comes from its own
``make synth-unit`` run on the reworked unit, also with the area script. The
other rows
come from an earlier ``make synth-units`` run on RTL that is the same for
those units. The tbr_srch row is the retimed engine under the unit
settings. The search note gives its figures
under ``make synth-engine`` and ``make place-engine``. The fast-corner hold
figures are before placement, where no hold repair has run.

- tbr_llr used to fail by 523 ps at the slow corner on the path from
  ``i_result_valid`` to ``o_result_ready``, because the 17-way result
  selection decided its grant combinationally from every requester's valid.
  The port owner is now chosen a cycle ahead, so the readies leave flops.
  Its worst path now runs from ``i_result_valid`` into the owner register
  and holds 634 ps.
- tbr_irc is the largest unit after tbr_qr, mostly in its two
  ``tbr_irc_apply`` instances and the factor pipeline. With the area script
  its worst path runs from ``i_grp_valid`` into the group store and holds
  557 ps. Its worst register to register path, from the read pointer of the
  RE wait buffer into the product registers of the RE apply, holds 1,189 ps.
  The wait buffer sits on four fakeregfile macros.
- tbr_qr used to fail by 94 ps at the slow corner, from the count of its
  output FIFO to ``o_grp_ready``, because one compare on that count enabled
  all 159,477 flops and also gated the ready. Its pipeline now never stalls.
  Groups are admitted by credit against a 64-entry output buffer, so no
  datapath register has an enable and ``o_grp_ready`` leaves a flop. Its
  worst path now runs from ``i_qr_ready`` into the read pointer of the
  output buffer and holds 1,367 ps. The worst register to register path,
  from a tag delay line macro into the step's output tag, holds 1,517 ps.
- The smallest passing margin is in tbr_disp, 115 ps from ``i_epoch`` to
  ``o_search``, a path that is combinational through the unit and therefore
  also carries both port budgets. Since tbr_ing registers its descriptor
  pop, its worst path starts at ``i_abort`` and holds 982 ps.

The rework of tbr_qr rotates only the row pairs each pivot needs, keeps
only the live rows of each step, sizes each level to its range, and moves
the column tags and the group sideband from flop pipelines into RAM delay
lines. The table gives its area by part before and after. The figures after
come from the hierarchical netlist of ``make synth-unit UNIT=tbr_qr``. Whole
modules count by their role (the CORDIC stages, the scale and output
stages, each RAM by its owner), and inside each step and the top every
flop counts by its register and every gate by the register or RAM input it
feeds. The version before was not mapped again, so its cells are known in
total only. Its flops by part are counted in the RTL of that version
elaborated by Yosys, which gives 157,323 of the 159,477 mapped flops.

======================  ============  ============  ===========  ===========
Part                    Cells before  Flops before  Cells after  Flops after
======================  ============  ============  ===========  ===========
CORDIC data path                      103,800       1,186,531    78,304
Tags and side values                  29,074        4,195        565
Keys and pivot choice                 8,068         107,216      5,615
Reorder RAM                           52            262          52
Scale                                 4,597         87,174       4,546
Output                                11,732        105,454      9,507
Other gates                                         658          0
Total                   3,015,578     159,477       1,491,490    98,589
======================  ============  ============  ===========  ===========

The totals after are those of Yosys's own statistics (1,491,490 cells with
the 48 macros, 186,513 um2), which the summary counts as 1,491,442 cells
and 98,637 flops. The macros are 26 for the reorder RAMs, 6 for the tag
delay lines, 2 for the sideband and 14 for the output buffer, against 40
reorder RAM macros before. The CORDIC data path holds 80% of the cells, and
its flops carry no enable now.

The engine's worst path runs from ``i_epoch`` to ``o_load_ready``, which is
combinational inside the engine. At the top it starts at the epoch register
in tbr_cmd and ends in tbr_disp, so it is one of the links to watch in the
whole-design figure. The engine's worst register to register path, inside
the expansion, holds 1,073 ps at the slow corner.

Yosys took 12 minutes for the engine and for tbr_rot, 24 minutes for
tbr_llr, 57 minutes for tbr_irc and 1 hour 15 minutes for tbr_qr, and 2 to
5 minutes for each of the other units, on a machine shared with other jobs.
tbr_qr is the long pole. It maps to about 1.5 million cells (186,513 um2),
down from 3.0 million (345,612 um2) before its rework, and Yosys spent
55 minutes of CPU time on it, 26 minutes of that in ABC. The slang front end gives each of its 228
CORDIC stage instances its own module, so ABC maps every stage apart,
although the four steps hold the same 57 stages.

tbr_llr could not be synthesized at first. Its pipeline stages were declared
as unpacked arrays, which Yosys infers as memories, and the flow refuses a
memory above 4,096 bits (one of them held 6,144). The stages are now packed
arrays, so they map to flops like every other pipeline register.

In the large build the reorder buffers of tbr_egr sit on twelve fakeregfile
macros, the wait buffer of tbr_rot on eight and that of tbr_irc on four, and
tbr_disp holds fourteen.

Whole-design synthesis
~~~~~~~~~~~~~~~~~~~~~~

``make synth`` has synthesized every part of the large build but has not
timed the linked design, because the timing run does not fit in this
machine's 23.5 GB. Its fourth attempt synthesized every unit with the
settings above, the top shell and the engine's abstract view. tbr_llr was
synthesized again in the same folder after its selection was registered,
and the target was then run again to link and time. OpenROAD read the
linked netlist of about 4.6 million cells (tbr_qr 3.0 million, tbr_irc 1.1
million), linked it in 173 seconds, and was stopped at 23.1 GB resident,
before any path was timed. The earlier attempts stopped on tbr_llr, on
tbr_irc and on tbr_qr as described here.

The way forward is to time tbr_qr, and if needed tbr_irc, through abstract
views made from their own netlists, as the engine already is. The paths
between units are then timed with the real logic of every other unit and
the timing models of those blocks.

Two faults in the linking step had never been reached before this attempt
and are fixed. OpenSTA refused the parameter overrides of the top shell, as
described above. The timing script also matched the escaped names of the
engine instances (``g_engine\[0\].u_srch``) against plain ones, so every
engine link would have reported no registers.

The two earlier ``make synth-unit UNIT=tbr_irc`` runs did not fail on the
RTL:

- The first run stopped after 91 seconds, when Yosys crashed (signal 11) in
  the first OPT_CLEAN of the fine synthesis pass. The kernel log shows the
  fault on a call instruction writing just below the stack pointer, so Yosys
  ran out of its 8 MB stack. That run read the revision before the
  bit-length search became a halving tree.
- The second run stopped after 14 minutes, when ABC failed with status F
  while mapping ``tbr_irc_apply``. Yosys prints the raw wait status of its
  ABC process in hex, so F means that ABC was ended by SIGTERM from outside
  the flow. A crash inside ABC reads B (SIGSEGV), and a kill by the kernel
  for lack of memory reads 9.

Layout
------

``make pnr UNIT=<unit>`` takes one unit of the small build through the flow to
detailed routing. It synthesizes the unit first, prints its cell count and
stops there if the netlist is past 40,000 cells (``PNR_MAX_CELLS``), because
routing takes about an hour per 30,000 cells on this machine and up to 9 GB
per 20,000. After routing, parasitics are extracted with OpenRCX, and the run
checks that every signal net has a wire, that the router left no DRC marker,
and that setup and hold slack are not negative at either corner.

A larger unit is laid out by its parts with ``make pnr-parts UNIT=<unit>``,
which runs ``make pnr`` on each part and collects the verdicts. A part is
synthesized as a top of its own from the small build's file list, so it
keeps the small build's sizes. The glue logic in the unit's own module is not
laid out this way.

=========  ===========  ==========================================================
Unit       Synthesized  How it is laid out
=========  ===========  ==========================================================
tbr_cmd    4,946        Whole
tbr_egr    7,274        Whole
tbr_disp   13,701       Whole
tbr_ing    28,293       Whole
tbr_llr    60,006       Not laid out, one module with no parts
tbr_rot    76,763       Not laid out, one module with no parts
tbr_srch   94,471       By parts: ``tbr_srch_expand`` and ``tbr_list``
tbr_irc    not run      By parts: ``tbr_irc_factor`` and ``tbr_irc_apply``
tbr_qr     not run      Left out while its pipeline is reworked
=========  ===========  ==========================================================

The synthesized cell counts are printed by ``make pnr UNIT=<unit>`` before
placement. tbr_llr and tbr_rot hold their datapath in a single module, and
the small build is the smallest size the RTL offers, so neither can be laid
out here at reduced size or by parts. A reduced layout of either needs a
size parameter that the RTL does not have yet. ``tbr_irc_apply`` is laid out
with its default side field of one bit, which leaves its arithmetic as it is
in the unit. The parts of tbr_qr are to be chosen once its rework lands,
because the rework changes its pipeline.

Measured with ``make pnr UNIT=<unit>`` (small build, slack in ps, parasitics
from OpenRCX, run time on two cores of a machine shared with other jobs):

=========  =====  =====  ======  ========  ========  =======  =======  ========  ===  ========  ==============
Unit       Cells  Flops  Macros  Setup WC  Setup BC  Hold WC  Hold BC  Unrouted  DRC  Run time  Result
=========  =====  =====  ======  ========  ========  =======  =======  ========  ===  ========  ==============
tbr_cmd    5407   867    0       217.6     387.7     69.9     7.9      0         0    90 min    pass
tbr_egr    7268   1273   3       407.5     477.2     50.6     8.2      0         0    128 min   pass
tbr_disp                                                                                        not finished
tbr_ing                                                                                         not finished
=========  =====  =====  ======  ========  ========  =======  =======  ========  ===  ========  ==============

tbr_cmd now meets hold at the fast corner with 7.9 ps to spare, on the same
outputs that missed by 31 ps under the old constraint (``o_desc_view``). The
flow's hold repair keeps 10 ps on estimated parasitics, and extraction takes
about 2 ps of that back. Detailed routing took 75 of the 90 minutes and
2.4 GB.

tbr_egr passes with its reorder buffer on three fakeregfile macros. The
inputs written straight into them (``i_llr``) keep 50.6 ps of hold at the
slow corner, and its worst hold path at the fast corner is an output driven
from a flop (``o_m_tuser``, 8.2 ps). Detailed routing took 99 of the
128 minutes and 3.6 GB, in five passes of the detailed router (2,493
violations after the first).

tbr_disp and tbr_ing were started after these two, each once enough memory
was free, and had not finished when these figures were recorded.

Gate-level simulation
---------------------

We simulate the small-build netlist of one unit at a time, as the flow's
synthesis step writes it (``make gate-netlist UNIT=<unit>``, in
``build/syn/gate-<unit>``), with the platform's ASAP7 cell models. The
fakeregfile macros use our own model (``syn/tbr_fakeregfile.v``), because the
platform's Verilog model has single-port pins that do not match the liberty
view. Its array starts unknown.

Reset check
~~~~~~~~~~~

``make gate-check UNIT=<unit>`` runs the netlist in Icarus Verilog under its
own testbench (``syn/<unit>_gate_tb.sv``). Every flop and macro word starts
unknown. The testbench holds reset for four cycles with every valid input
low, every ready input high and every payload input unknown. It then checks
for 64 cycles that every control output is known and that no output valid,
pop, count, event or interrupt is asserted. Payload outputs are qualified by their valids and
may stay unknown.

========  =============================================================================  =======
Unit      Control outputs checked                                                        Result
========  =============================================================================  =======
tbr_cmd   APB ready and error, queue valid bits and job index, epochs, abort, interrupt  pass
tbr_ing   TREADY, descriptor pop, abort done, framing counts, group and RE valids        pass
tbr_irc   Group and RE readies and valids, pivot flag                                    not run
tbr_qr    Group ready, decomposition valid                                               not run
tbr_rot   Decomposition and RE readies, lattice valid                                    pass
tbr_disp  Lattice ready, engine load valids, bypass valid                                pass
tbr_srch  Load ready, result valid                                                       pass
tbr_llr   Result and bypass readies, refund valid, LLR valid                             pass
tbr_egr   LLR ready, abort done, slot returns, event counts, TVALID                      pass
========  =============================================================================  =======

With ``GATE_ARGS=+no_reset`` the testbench never asserts reset, so the check
must fail. We ran that case once on every unit that passes, and each run
failed with control outputs unknown in every cycle.

The check of tbr_irc has not run. Its netlist holds 1,084,235 cells, and
Icarus stopped with an allocation failure after 55 seconds of compilation
under a 5 GB limit, which we set to protect the other jobs on the machine.
At the 834 MB that tbr_rot's 76,755 cells took, it would need about 12 GB.
tbr_qr has no netlist yet. Its synthesis was stopped early to free memory
for the other jobs, and at the unit level of the large build it takes over
two hours.

Top-level test
~~~~~~~~~~~~~~

``make gate-smoke UNIT=<unit>`` puts one unit's netlist in place of its RTL
inside the small build's top-level testbench and runs ``smoke`` against the
C model (``GATE_TEST`` selects another test). It removes the unit's own file
from ``rtl/tbr_small.f``, adds the netlist and the cell models, and builds
``dv/tb/tbr_tb.sv`` with Verilator as the top-level tests are built, with
random initial state and assertions on but without coverage. The netlist
keeps the RTL's port names as flat vectors of the same widths, so the top's
by-name connections bind, and Verilator reports no width or pin warning on
them. The netlist's inner modules carry their instance path in their names
and never clash with RTL modules. Verilator 5.052 runs the sequential UDPs of
the cell models as they are.

The testbench reads one net inside each engine (``result_wait``) for a
figure that no check uses. With the engine's netlist in place
(``TBR_GATE_TBR_SRCH``) that figure reads zero.

We swap one unit at a time because the whole small-build netlist is out of
reach here. tbr_irc alone maps to 1,084,235 cells in the small build, and
Verilator took 30 minutes to build the testbench around the 76,755 cells of
tbr_rot.

Measured with ``make gate-smoke`` (``JOBS=2``, on a machine shared with other
jobs, so the build times are only a guide):

========  =======================  =============  =============================================
Unit      Cells                    Build (min)    Result
========  =======================  =============  =============================================
tbr_cmd   4,946                    4.5            pass, 739 cycles
tbr_ing   28,293                   10.2           pass, 739 cycles
tbr_egr   7,271 and 3 macros       6.8            pass, 739 cycles
tbr_disp  13,698 and 3 macros      9.2            pass, 739 cycles
tbr_llr   60,006                   18.6           pass, 739 cycles
tbr_rot   76,755 and 8 macros      29.8           fail, ``a_sc_order`` of tbr_disp at cycle 280
tbr_srch  94,471 per engine        41.5           not finished, see below
tbr_irc   1,084,235 and 18 macros                 not run
tbr_qr                                            not run
========  =======================  =============  =============================================

Every passing run takes 739 cycles, as the RTL build of the same testbench
does (``make tb-small COVERAGE=0``, then ``+TEST=smoke``). The testbench
compares every output beat with the model's and checks the counters and the
interrupt at the end.

The tbr_rot run fails the same way under every initial state we tried (all
zeros, all ones, and random under three seeds). An RE reaches tbr_disp out
of subcarrier order at cycle 280, and the ``a_sc_order`` assertion of
tbr_disp stops the test. ``random`` and ``abort`` stop on the same
assertion, and ``regs`` passes. We then compared the tbr_rot netlist with
its RTL in Verilator under random records and stalls, in a one-off bench
that no make target runs. The first lattice record already differs
(``pos.sc`` reads 3384 where the RTL gives 3884). The RE wait buffer, the
head FIFO and the output FIFO of the same netlist, each driven alone with
random data in Icarus, return every word they were given. A trace of the
comparison shows the head record equal on both sides, so the fault lies
after the head FIFO, in the control pipeline or the record assembly as
synthesized, and it is not yet found. The large-build tbr_rot netlist timed above comes from the same RTL
and flow, so it may carry the same fault.

The tbr_srch run built in 41.5 minutes (6.4 GB in Verilator, four engine
netlists), and the target's limit (``TEST_TIMEOUT``, 900 seconds) stopped
the simulation before it printed anything, so it is listed as not
finished.

tbr_irc and tbr_qr have no top-level result. The tbr_irc netlist took 1 hour
37 minutes of Yosys, and we did not build a testbench around its 1.08 million
cells, because the tbr_rot build needed 1.9 GB for 77,000 cells and this
machine's memory was shared with other long jobs. tbr_qr was not
synthesized, as described below.

Not run
-------

- The timing step of ``make synth``, which ran out of memory as described
  above.
- ``make pnr UNIT=tbr_egr`` to the end, and ``make pnr`` on any other unit
  than tbr_cmd.
- ``make gate-check`` on tbr_irc and tbr_qr, and ``make gate-smoke`` on
  tbr_irc and tbr_qr, as described under gate-level simulation.
- ``make gate-smoke UNIT=tbr_srch`` to its end.
