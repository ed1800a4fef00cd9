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
tbr_qr    3015578  159477  40      -94.2     895.2     47.7     -2.0     235.5        fail
tbr_rot   100066   13986   8       1091.6    1438.1    0.0      0.0      1091.6       pass
tbr_disp  37391    6230    14      114.8     336.6     0.0      -6.4     1357.1       pass
tbr_srch  149726   29849   0       229.4     391.1     64.9     5.5      1072.6       pass
tbr_llr   262302   19367   0       633.8     1150.3    37.8     -6.8     1224.8       pass
tbr_egr   24538    3452    12      301.9     425.9     0.0      -6.4     1383.9       pass
========  =======  ======  ======  ========  ========  =======  =======  ===========  ============

The tbr_irc, tbr_qr and tbr_llr rows come from the netlists of the
``make synth`` run below, timed by ``make synth-unit`` in the same folder.
tbr_irc and tbr_qr are mapped with the area script there. The other rows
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
- tbr_qr fails by 94 ps at the slow corner, from the count of its output
  FIFO to ``o_grp_ready``. The whole pipeline advances only while that FIFO
  has room, so one compare on the count enables all 159,477 flops and also
  gates ``o_grp_ready``, which carries the 40% output budget. The same net
  sets the worst register to register path (+236 ps, into the step
  sequencer). The room flag is to be registered a cycle ahead, with one more
  FIFO entry to cover the late stall, and ``o_grp_ready`` is to leave a flop.
  This is the first complete synthesis of tbr_qr, and the change has not
  been made.
- The smallest passing margin is in tbr_disp, 115 ps from ``i_epoch`` to
  ``o_search``, a path that is combinational through the unit and therefore
  also carries both port budgets. Since tbr_ing registers its descriptor
  pop, its worst path starts at ``i_abort`` and holds 982 ps.

The engine's worst path runs from ``i_epoch`` to ``o_load_ready``, which is
combinational inside the engine. At the top it starts at the epoch register
in tbr_cmd and ends in tbr_disp, so it is one of the links to watch in the
whole-design figure. The engine's worst register to register path, inside
the expansion, holds 1,073 ps at the slow corner.

Yosys took 12 minutes for the engine and for tbr_rot, 24 minutes for
tbr_llr, 57 minutes for tbr_irc and 2 hours 10 minutes for tbr_qr, and 2 to
5 minutes for each of the other units, on a machine shared with other jobs.
tbr_qr is the long pole. It maps to about 3.0 million cells (345,612 um2),
more than all other units together, and Yosys spent 1 hour 52 minutes of CPU time on
it, 56 minutes of that in ABC. The slang front end gives each of its 228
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
detailed routing. It then checks that every signal net has a wire, that the
router left no DRC marker, and that setup and hold slack are not negative at
either corner.

Measured with ``make pnr`` (small build, slack in ps, parasitics from
OpenRCX):

=======  =====  =====  ======  ========  ========  =======  =======  ========  ===  ==============================
Unit     Cells  Flops  Macros  Setup WC  Setup BC  Hold WC  Hold BC  Unrouted  DRC  Result
=======  =====  =====  ======  ========  ========  =======  =======  ========  ===  ==============================
tbr_cmd  5652   867    0       247.5     398.4     56.1     -31.4    0         0    fail, hold at BC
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
