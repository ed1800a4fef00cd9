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

=======================  =========================================================
Target                   Run
=======================  =========================================================
``make synth``           Large build, every unit, the views and the linked timing
``make synth-unit``      Large build, one unit (``UNIT=tbr_srch``), same checks
``make synth-units``     ``synth-unit`` for every unit, four at a time
``make synth-abstract``  Large build, one unit's check and its timing views
``make synth-link``      Large build, linking and timing of existing netlists
``make pnr``             Small build, one unit, through detailed routing
``make pnr-parts``       Small build, ``make pnr`` on each part of a large unit
``make gate-check``      Small build, one unit's netlist from X through reset
``make gate-smoke``      Small build, one unit's netlist in the top-level test
=======================  =========================================================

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

The tbr_rot row predates the resizing of its credits (9) and head FIFO
(3 entries), which adds about 3,400 flops in the large build and has not
been synthesized. The tbr_irc and tbr_llr rows come from the netlists of the ``make synth``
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
55 minutes of CPU time on it, 26 minutes of that in ABC. The slang front
end gives each of its 228 CORDIC stage instances its own module, so ABC maps
every stage apart.

tbr_llr could not be synthesized at first. Its pipeline stages were declared
as unpacked arrays, which Yosys infers as memories, and the flow refuses a
memory above 4,096 bits (one of them held 6,144). The stages are now packed
arrays, so they map to flops like every other pipeline register.

In the large build the reorder buffers of tbr_egr sit on twelve fakeregfile
macros, the wait buffer of tbr_rot on eight and that of tbr_irc on four, and
tbr_disp holds fourteen.

Whole-design synthesis
~~~~~~~~~~~~~~~~~~~~~~

``make synth`` covers the whole large build. The slang front end gives every
instance its own module, so a single flow run would synthesize sixteen copies
of the engine. Such a run was stopped after 33 minutes, still in the coarse
pass. Instead we synthesize every unit on its own, in the folder and with the
settings of ``make synth-unit``, four units at a time (``SYN_JOBS``). The top
is synthesized flat with all units as black boxes. The netlists are then
concatenated, linked by module name and timed by OpenROAD as one design. The
top shell keeps the units' local parameters on its black-box instances, and
OpenSTA's Verilog reader refuses a named parameter override, so the overrides
are removed before linking. No unit has a parameter port.

Linked with the real logic of every unit, the design holds about 4.6 million
cells, and OpenROAD was stopped at 23.1 GB resident, the whole of this
machine's memory, before it timed a path. The three largest units therefore
enter as abstract views made from their own netlists: the engine (sixteen
instances of 150,000 cells), tbr_qr (1.5 million cells) and tbr_irc (1.1
million). tbr_cmd, tbr_ing, tbr_rot, tbr_disp, tbr_llr and tbr_egr are linked
with their real logic, so a path between two of them is timed gate by gate.

The work is split into three targets, which can also be run alone on
existing netlists:

============================================  ==================================================
Target                                        Run
============================================  ==================================================
``make synth``                                Every part, the three views, then ``synth-link``
``make synth-abstract UNIT=<unit>``           One unit's own check and its views
``make synth-link``                           Linking and timing of the netlists and views
============================================  ==================================================

``make synth-abstract`` reads the unit's netlist once. It runs the same
check as ``make synth-unit`` and writes the same summary, and
``syn/abstract.tcl`` then writes a timing model per corner
(``write_timing_model``) and a LEF outline taken from a bare floorplan.
Nothing in the netlist is repaired or moved. The model holds the setup and
hold checks from each input to the first registers, the delay from the clock
to each output, and the delay of every path that crosses the unit without a
register. Paths between two registers of the unit are judged by its own
check alone. The model carries no clock latency, because the linked design
is timed with an ideal clock before placement. A unit that fails its own check still gets
its views, so that its links are timed, and the linked run then fails on
that unit's summary. The linked summary adds the cells, flops and macros of
each view once per instance, and the macro check of the top covers only the
linked units (tbr_irc checks its own wait buffer).

The linked summary gives, for each link below, the worst setup and hold path
from a register of the sender to a register of the receiver at both
corners, and the same for the paths into each unit. A unit that enters as a
view counts as one register here, with its clock pin as the start point and
its inputs as end points, so a path that starts in a view starts at one of
its outputs. A link without registers on either side, or without a timed
path, fails the run. Hold is reported but not judged before placement, as
for a single unit.

======================================  ==========================================
Link (sender to receiver)               Signals
======================================  ==========================================
``u_cmd`` to ``u_ing``                  Descriptor view, epochs, abort
``u_ing`` to ``u_cmd``                  Descriptor pop, framing counts
``u_ing`` to ``u_irc``                  Group and RE records
``u_irc`` to ``u_ing``                  Group and RE ready
``u_irc`` to ``u_cmd``                  Pivot flags
``u_irc`` to ``u_qr``                   Whitened group record
``u_qr`` to ``u_irc``                   Group ready
``u_irc`` to ``u_rot``                  Whitened RE record
``u_rot`` to ``u_irc``                  RE ready
``u_qr`` to ``u_rot``                   QR record
``u_rot`` to ``u_qr``                   QR ready
``u_rot`` to ``u_disp``                 Rotated RE record (``lat_rec_t``)
``u_disp`` to ``u_rot``                 Rotated RE ready
``u_cmd`` to ``u_disp``                 Epochs
``u_disp`` to ``g_engine.u_srch``       Search record broadcast, load valid
``g_engine.u_srch`` to ``u_disp``       Load ready
``u_cmd`` to ``g_engine.u_srch``        Epochs
``g_engine.u_srch`` to ``u_llr``        Results into the 17-way selection
``u_llr`` to ``g_engine.u_srch``        Result ready
``u_cmd`` to ``u_llr``                  Epochs
``u_disp`` to ``u_llr``                 Erased RE bypass
``u_llr`` to ``u_disp``                 Refund
``u_llr`` to ``u_egr``                  LLR record
``u_cmd`` to ``u_egr``                  Epochs, abort
``u_egr`` to ``u_cmd``                  Abort done, counter events
``u_egr`` to ``u_disp``                 Slot free
======================================  ==========================================

There is no link from ``u_egr`` to ``u_llr``. The LLR ready of tbr_egr is
its reset alone, and reset paths are not timed before routing.

Status of the linked timing
^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make synth`` ran as one target and passes. It synthesized every part,
made the three views and timed the linked design, in 3 hours 27 minutes
(12,401 seconds, from 11:13 to 14:40). Every link below has a timed path at
both corners, no path fails, and no timing exception was added. The run
read the RTL before the arithmetic of tbr_irc's factor pipeline moved into
``tbr_irc_lane_half``, ``tbr_irc_scale_root`` and ``tbr_irc_scale_entry``,
and before a few type declarations of tbr_rot, tbr_llr and tbr_qr moved into
their packages. The later tbr_irc has more flops, the operand copies of the factor
pipeline's parts, and has not been synthesized in the large build. Every
other unit reads the same logic, except that the head FIFO of tbr_rot then
had 4 entries, one more than now.

The aim of well under two hours is missed here. The machine was loaded
about four times over (load average near 30 on 8 cores) by layouts, unit
benches and a CI run beside it, and memory ran out, so that layouts were
paused to let the views run. We raised the run's priority for that reason.
Its longest chain was tbr_qr:

=========================================  ==========  =========  =========
Step                                       Cells       Wall       Peak
=========================================  ==========  =========  =========
Yosys, tbr_qr                              1,491,159   3 h 02 m   4.96 GB
Yosys, tbr_irc                             1,103,097   2 h 37 m   2.43 GB
Yosys, tbr_llr                                         1 h 21 m   1.31 GB
Yosys, tbr_rot                                         1 h 18 m   0.37 GB
Yosys, tbr_srch                            149,726     1 h 07 m   0.45 GB
Yosys, other units and the top shell                   0 to 12 m
View of tbr_qr (``synth-abstract``)                    13 m
Linked timing (``synth-link``)             5,505,259   11 m
=========================================  ==========  =========  =========

The Yosys figures are the flow's own (``1_2_yosys.log``), and the run as a
whole peaked at 7.96 GB in one process. On this load Yosys had the CPU for
only 13 to 32% of its wall time, so the same run on a quiet machine is
expected to be much shorter. We have not measured that.

The views were made from this run:

=========================================  ==========  =========
Unit (``make synth-abstract``)             Cells       Own check
=========================================  ==========  =========
tbr_srch                                   149,726     +229.4 ps
tbr_irc                                    1,103,097   +556.9 ps
tbr_qr                                     1,491,159   +1,367.2 ps
=========================================  ==========  =========

The linked design holds 5,505,259 cells and 685,178 flops counted through
the views, and 104 macros. Its worst setup slack is +171.0 ps at WC and
+425.6 ps at BC, both from the APB input ``i_psel``. Its worst hold figure,
-6.4 ps at BC on the output ``o_m_tuser[22]``, comes before any clock tree
or hold repair and is reported, not judged, as for a single unit. The
small-build layout of tbr_egr, with its clock tree, meets hold on that
output (+8.2 ps at BC).

Measured with ``make synth`` (slack in ps, before placement, hold reported
only):

======================================  ========  ========  ========  ========
Link                                    Setup WC  Setup BC  Hold WC   Hold BC
======================================  ========  ========  ========  ========
``u_cmd`` to ``u_ing``                  1690.2    2216.7    157.5     77.6
``u_ing`` to ``u_cmd``                  1993.8    2368.9    111.6     54.7
``u_ing`` to ``u_irc``                  1139.6    2053.6    92.7      18.7
``u_irc`` to ``u_ing``                  2031.1    2188.4    277.5     250.8
``u_irc`` to ``u_cmd``                  2564.9    2592.7    107.0     96.6
``u_irc`` to ``u_qr``                   2345.9    2361.7    202.5     175.3
``u_qr`` to ``u_irc``                   2403.0    2491.6    196.5     164.2
``u_irc`` to ``u_rot``                  2240.0    2374.6    217.7     181.5
``u_rot`` to ``u_irc``                  2271.2    2504.8    204.6     97.4
``u_qr`` to ``u_rot``                   2337.8    2478.3    128.8     107.8
``u_rot`` to ``u_qr``                   2291.5    2497.1    179.2     88.4
``u_rot`` to ``u_disp``                 1684.5    2242.8    119.5     31.1
``u_disp`` to ``u_rot``                 2071.2    2406.8    238.3     116.5
``u_cmd`` to ``u_disp``                 1401.3    1937.7    149.7     77.1
``u_disp`` to ``g_engine.u_srch``       1849.2    2299.9    187.9     94.4
``g_engine.u_srch`` to ``u_disp``       604.5     1023.2    1407.2    1302.0
``u_cmd`` to ``g_engine.u_srch``        1636.1    2052.4    249.8     122.6
``g_engine.u_srch`` to ``u_llr``        1645.8    2071.7    327.2     292.9
``u_llr`` to ``g_engine.u_srch``        1590.3    2168.3    181.2     86.0
``u_cmd`` to ``u_llr``                  2222.2    2478.6    274.8     138.5
``u_disp`` to ``u_llr``                 2002.5    2370.5    133.4     65.6
``u_llr`` to ``u_disp``                 1344.9    2056.4    161.4     76.4
``u_llr`` to ``u_egr``                  1593.0    2235.2    110.1     26.9
``u_cmd`` to ``u_egr``                  1119.1    1950.4    149.6     77.1
``u_egr`` to ``u_cmd``                  1777.7    2264.4    163.0     78.7
``u_egr`` to ``u_disp``                 2139.4    2440.1    198.2     94.1
======================================  ========  ========  ========  ========

The smallest link margin, 604.5 ps at WC, runs from the load ready of an
engine (``g_engine[0].u_srch/o_load_ready``) into the pool of tbr_disp
(``u_disp/g_carrier[1].u_pool/surplus_r[1]``). Into tbr_irc the worst path,
1,139.6 ps at WC, runs from the RE FIFO read pointer of tbr_ing to
``u_irc/i_grp_valid``. The smallest margin of the whole run, 171.0 ps at WC,
starts at the APB input ``i_psel``, which carries the 40% input budget, and
ends in the reorder buffer state of tbr_egr
(``u_egr/g_carrier[1].u_lane/filled_r[126]``). The smallest link hold
figure, 18.7 ps at BC from the group FIFO of tbr_ing into ``u_irc/i_grp``,
comes before any clock tree or hold repair.

The worst path of each link, setup at WC and hold at BC, runs as follows:

- ``u_cmd`` to ``u_ing``: setup from ``u_cmd/sel_r[6]$_DFF_P_/Q`` to
  ``u_ing/u_out/u_grp_fifo/mem_r[763]$_DFFE_PP_/D``, hold from
  ``u_cmd/o_desc_view[57]$_DFFE_PP_/Q`` to ``u_ing/grp_in[1116]$_DFFE_PP_/D``.
- ``u_ing`` to ``u_cmd``: setup from ``u_ing/o_framing_inc[1]$_SDFF_PN0_/Q``
  to ``u_cmd/cnt_framing_r[58]$_SDFF_PN0_/D``, hold from
  ``u_ing/o_framing_inc[0]$_SDFF_PN0_/Q`` to
  ``u_cmd/irq_status_r[1]$_SDFF_PN0_/D``.
- ``u_ing`` to ``u_irc``: setup from
  ``u_ing/u_out/g_lane[1].u_re_fifo/rd_ptr_r[0]$_SDFFE_PP0P_/Q`` to
  ``u_irc/i_grp_valid``, hold from
  ``u_ing/u_out/u_grp_fifo/mem_r[1000]$_DFFE_PP_/Q`` to ``u_irc/i_grp[1000]``.
- ``u_irc`` to ``u_ing``: setup from ``u_irc/o_grp_ready`` to
  ``u_ing/u_out/g_lane[0].u_re_fifo/o_count[0]$_SDFF_PP0_/D``, hold from
  ``u_irc/o_re_ready`` to ``u_ing/u_out/re_done_r$_SDFF_PN0_/D``.
- ``u_irc`` to ``u_cmd``: setup from ``u_irc/o_pivot_flag[1]`` to
  ``u_cmd/irq_status_r[13]$_SDFF_PN0_/D``, hold from ``u_irc/o_pivot_flag[1]``
  to ``u_cmd/irq_status_r[13]$_SDFF_PN0_/D``.
- ``u_irc`` to ``u_qr``: setup from ``u_irc/o_grp_valid`` to
  ``u_qr/i_grp_valid``, hold from ``u_irc/o_grp_valid`` to
  ``u_qr/i_grp_valid``.
- ``u_qr`` to ``u_irc``: setup from ``u_qr/o_grp_ready`` to
  ``u_irc/i_grp_ready``, hold from ``u_qr/o_grp_ready`` to
  ``u_irc/i_grp_ready``.
- ``u_irc`` to ``u_rot``: setup from ``u_irc/o_re_valid`` to
  ``u_rot/wait_count_r[5]$_SDFF_PN0_/D``, hold from ``u_irc/o_re[203]`` to
  ``u_rot/u_wait/g_bank[0].g_column[3].g_128.u_macro/wdata_in[11]``.
- ``u_rot`` to ``u_irc``: setup from ``u_rot/wait_count_r[3]$_SDFF_PN0_/Q`` to
  ``u_irc/i_re_ready``, hold from ``u_rot/wait_count_r[8]$_SDFF_PN0_/Q`` to
  ``u_irc/i_re_ready``.
- ``u_qr`` to ``u_rot``: setup from ``u_qr/o_qr_valid`` to
  ``u_rot/next_r[1000]$_DFFE_PP_/D``, hold from ``u_qr/o_qr[0]`` to
  ``u_rot/next_r[0]$_DFFE_PP_/D``.
- ``u_rot`` to ``u_qr``: setup from ``u_rot/next_valid_r$_SDFFE_PN0P_/Q`` to
  ``u_qr/i_qr_ready``, hold from ``u_rot/next_valid_r$_SDFFE_PN0P_/Q`` to
  ``u_qr/i_qr_ready``.
- ``u_rot`` to ``u_disp``: setup from
  ``u_rot/u_lat/rd_ptr_r[1]$_SDFFE_PP0P_/Q`` to
  ``u_disp/g_carrier[1].u_queue.stored_r[0]$_SDFF_PP0_/D``, hold from
  ``u_rot/u_lat/mem_r[6444]$_DFFE_PP_/Q`` to
  ``u_disp/g_carrier[0].u_queue.u_ram/g_bank[0].g_column[0].g_128.u_macro/wdata_in[0]``.
- ``u_disp`` to ``u_rot``: setup from ``u_disp/epoch_r[3]$_SDFF_PN0_/Q`` to
  ``u_rot/u_lat/o_count[2]$_SDFF_PP0_/D``, hold from
  ``u_disp/g_carrier[1].u_queue.stored_r[5]$_SDFF_PP0_/Q`` to
  ``u_rot/u_lat/rd_ptr_r[0]$_SDFFE_PP0P_/D``.
- ``u_cmd`` to ``u_disp``: setup from ``u_cmd/o_epoch[4]$_SDFFE_PN0P_/Q`` to
  ``u_disp/g_carrier[1].u_pool/surplus_r[1]$_SDFFE_PP0P_/D``, hold from
  ``u_cmd/o_epoch[5]$_SDFFE_PN0P_/Q`` to ``u_disp/epoch_r[5]$_SDFF_PN0_/D``.
- ``u_disp`` to ``g_engine.u_srch``: setup from
  ``u_disp/epoch_r[3]$_SDFF_PN0_/Q`` to ``g_engine[0].u_srch/i_search[518]``,
  hold from ``u_disp/stage_r[79]$_DFFE_PP_/Q`` to
  ``g_engine[0].u_srch/i_search[111]``.
- ``g_engine.u_srch`` to ``u_disp``: setup from
  ``g_engine[0].u_srch/o_load_ready`` to
  ``u_disp/g_carrier[1].u_pool/surplus_r[1]$_SDFFE_PP0P_/D``, hold from
  ``g_engine[9].u_srch/o_load_ready`` to
  ``u_disp/stage_valid_r[1]$_SDFFE_PP0P_/D``.
- ``u_cmd`` to ``g_engine.u_srch``: setup from
  ``u_cmd/o_epoch[4]$_SDFFE_PN0P_/Q`` to ``g_engine[14].u_srch/i_load_valid``,
  hold from ``u_cmd/o_epoch[0]$_SDFFE_PN0P_/Q`` to
  ``g_engine[0].u_srch/i_epoch[0]``.
- ``g_engine.u_srch`` to ``u_llr``: setup from
  ``g_engine[1].u_srch/o_result_valid`` to
  ``u_llr/owner_index_r[3]$_SDFFE_PN0P_/D``, hold from
  ``g_engine[0].u_srch/o_result_valid`` to
  ``u_llr/after_r[1]$_SDFFE_PN0P_/D``.
- ``u_llr`` to ``g_engine.u_srch``: setup from
  ``u_llr/u_out_fifo/o_count[0]$_SDFF_PP0_/Q`` to
  ``g_engine[14].u_srch/i_load_valid``, hold from
  ``u_llr/owner_r[5]$_SDFFE_PN0P_/Q`` to
  ``g_engine[5].u_srch/i_result_ready``.
- ``u_cmd`` to ``u_llr``: setup from ``u_cmd/o_epoch[3]$_SDFFE_PN0P_/Q`` to
  ``u_llr/o_refund[2]$_SDFFCE_PP0P_/D``, hold from
  ``u_cmd/o_epoch[5]$_SDFFE_PN0P_/Q`` to
  ``u_llr/o_refund[0]$_SDFFCE_PP0P_/D``.
- ``u_disp`` to ``u_llr``: setup from ``u_disp/o_bypass_valid$_SDFFE_PN0P_/Q``
  to ``u_llr/after_r[1]$_SDFFE_PN0P_/D``, hold from
  ``u_disp/o_bypass[20]$_DFFE_PP_/Q`` to ``u_llr/head_r[22]$_DFFE_PP_/D``.
- ``u_llr`` to ``u_disp``: setup from
  ``u_llr/u_out_fifo/o_count[0]$_SDFF_PP0_/Q`` to
  ``u_disp/g_carrier[1].u_pool/surplus_r[1]$_SDFFE_PP0P_/D``, hold from
  ``u_llr/o_refund[6]$_SDFFCE_PP0P_/Q`` to
  ``u_disp/g_carrier[0].u_pool/unused_r[4]$_SDFF_PP0_/D``.
- ``u_llr`` to ``u_egr``: setup from
  ``u_llr/u_out_fifo/rd_ptr_r$_SDFFE_PP0P_/Q`` to
  ``u_egr/g_carrier[0].u_lane/filled_r[108]$_SDFF_PP0_/D``, hold from
  ``u_llr/u_out_fifo/mem_r[326]$_DFFE_PP_/Q`` to
  ``u_egr/g_carrier[0].u_lane/u_ram/g_bank[0].g_column[0].g_128.u_macro/wdata_in[0]``.
- ``u_cmd`` to ``u_egr``: setup from ``u_cmd/pending_r$_SDFFE_PN0P_/Q`` to
  ``u_egr/g_carrier[1].u_lane/filled_r[126]$_SDFF_PP0_/D``, hold from
  ``u_cmd/o_epoch[5]$_SDFFE_PN0P_/Q`` to ``u_egr/epoch_r[5]$_SDFF_PN0_/D``.
- ``u_egr`` to ``u_cmd``: setup from ``u_egr/out_valid_r$_SDFFE_PN0P_/Q`` to
  ``u_cmd/cnt_rank_r[28]$_SDFF_PN0_/D``, hold from
  ``u_egr/out_events_r[10]$_SDFFCE_PP0P_/Q`` to
  ``u_cmd/cnt_sat_r[32]$_SDFF_PN0_/D``.
- ``u_egr`` to ``u_disp``: setup from ``u_egr/owed_r[5]$_SDFF_PP0_/Q`` to
  ``u_disp/g_carrier[0].u_pool/held_r[7]$_SDFF_PP0_/D``, hold from
  ``u_egr/owed_r[8]$_SDFF_PP0_/Q`` to
  ``u_disp/g_carrier[1].u_pool/held_r[1]$_SDFF_PP0_/D``.

The worst paths into the registers of each unit, from any start point
(slack in ps):

======================================  ========  ========  ========  ========
Into                                    Setup WC  Setup BC  Hold WC   Hold BC
======================================  ========  ========  ========  ========
``g_engine.u_srch``                     848.3     1139.8    181.2     86.0
``u_cmd``                               826.0     1241.1    52.3      49.5
``u_disp``                              604.5     1023.2    86.1      16.4
``u_egr``                               171.0     929.5     79.9      13.4
``u_ing``                               753.6     1203.6    61.6      50.9
``u_irc``                               1139.6    2053.6    92.7      18.7
``u_llr``                               989.7     1939.7    99.2      49.4
``u_qr``                                2291.5    2361.7    179.2     88.4
``u_rot``                               1152.6    1973.2    73.8      19.7
======================================  ========  ========  ========  ========

Three faults in the linking step had never been reached by a run and are
fixed. OpenSTA refused the parameter overrides of the top shell, as
described above. The timing script matched the escaped names of the engine
instances (``g_engine\[0\].u_srch``) against plain ones, so every engine
link would have reported no registers. It also read only two-word lines of
a view's summary, so the verdict of a unit that fails its own check was
never read and the linked run would have stopped instead of failing on it.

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

=========  ===========  ====================================================================================
Unit       Synthesized  How it is laid out
=========  ===========  ====================================================================================
tbr_cmd    4,946        Whole
tbr_egr    7,274        Whole
tbr_disp   13,701       Whole
tbr_ing    28,293       Whole
tbr_llr    66,579       By parts: ``tbr_llr_leaf`` and ``tbr_llr_bit``
tbr_rot    88,232       By parts: ``tbr_rot_row``
tbr_srch   94,471       By parts: ``tbr_srch_expand`` and ``tbr_list``
tbr_irc    not run      By parts, see below
tbr_qr     not run      By parts: ``tbr_qr_scale``, ``tbr_qr_pivot``, ``tbr_qr_cordic`` and ``tbr_qr_out``
=========  ===========  ====================================================================================

The synthesized cell counts are printed by ``make pnr UNIT=<unit>`` before
placement. Those of tbr_llr and tbr_rot come from ``make gate-netlist``,
which runs the same synthesis step. Each leaf of tbr_llr and each row of
tbr_rot keeps its own copy of one pipeline register (112 and 128 more
flops in the small build), so that no multiplier of a part is fed from a
port. A part is laid out once, although tbr_rot holds 2 rows and tbr_llr
8 leaves and 16 bits in the small build. The parts and the shell that each
unit keeps in its own module synthesize to these sizes in the small build:

================  ======  ==========================================================
Module            Cells   Contents
================  ======  ==========================================================
tbr_rot_row       30,811  One row of G times y, with 16 products, the adder tree and
                          the rounding half
tbr_rot shell     26,098  Group store, RE wait buffer on 8 macros, head FIFO, issue,
                          shift and saturation, output FIFO
tbr_llr_leaf      4,195   Rescoring, labels and difference of one leaf
tbr_llr_bit       1,131   Minimum over the leaves whose label differs, one bit
tbr_llr shell     15,790  Arbitration, refund, sideband, pairwise order, best leaf,
                          LLR scaling, packing, output FIFO
================  ======  ==========================================================

The parts were measured with ``make pnr UNIT=<module> PNR_MAX_CELLS=0``,
which stops after synthesis. The shells were synthesized by the same target
with the parts as black boxes, set on the command line
(``PART_ARGS_tbr_rot="SYNTH_HIERARCHICAL=0 SYNTH_BLACKBOXES=tbr_rot_row"``,
and likewise for tbr_llr with both of its parts). Their counts include the
black-box instances and are read from the flow's ``synth_stat.txt``, because
the flow then stops in its ``synth_odb`` step (ORD-2013), as a black box has
no LEF view. The shells are therefore not laid out, like the glue logic of
the other units that are laid out by parts.

The tbr_rot netlist was made when its head FIFO had 4 entries. It now has 3,
one record of 212 bits fewer in the small build, and the netlist has not been
made again, so the counts of tbr_rot and its shell and the gate-level runs of
tbr_rot below are of the 4-entry FIFO.

tbr_qr instantiates ``tbr_qr_cordic`` 114 times in the small build, 57 times
in each of its two steps, so it is laid out as one copy of each distinct
block. Each part takes the parameters of the instance it stands for, given
in ``PART_ARGS_<module>`` in ``syn/syn.mk``:

=================  ==============================================  ===========
Part               Stands for                                      Synthesized
=================  ==============================================  ===========
``tbr_qr_scale``   ``u_scale`` with its ``tbr_qr_rsqrt``           36,027
``tbr_qr_pivot``   Keys, pivot and reorder of ``STEP=0``           23,925
``tbr_qr_cordic``  Level 3, iteration 1 of the first step          3,567
``tbr_qr_out``     ``u_out``                                       33,537
=================  ==============================================  ===========

The counts were measured with ``make pnr UNIT=<part> PNR_MAX_CELLS=0``,
which stops after synthesis. The count of ``tbr_qr_pivot`` includes six
fakeregfile macros, five for the reorder RAM and one for the tag delay line.

The CORDIC stages round their shifted terms half up. Each update is one
adder whose second operand is inverted for a subtraction, because an add and
a subtraction behind a mux, with the rounding bit as carry-in, mapped 35%
larger with the area script that tbr_qr is synthesized with. We checked this
outside any make target, with the flow's Yosys and ABC steps on 32 stage
configurations (6 and 8 rows, every level, iterations 0, 1, 3 and 6). The
single-adder form totals 204,264 cells against 206,039 for the truncating
stages, with 0.3% more cell area, so the size of tbr_qr should not change
much. The full-size synthesis of tbr_qr has not been run again since.

We took the first step because only it computes the column keys and
compares them for the pivot, and it has six rows against five in the last
step. The stage is set to ``ROWS=6``, ``LEVEL=3``, ``ITER=1``, ``IN_W=28``
and ``OUT_W=28``. Level 3 holds the widest entries of the array (28 bits),
and in its iterations 0 to 3 every row adds, either in a rotated pair or at
the constant gain factor. Iteration 0 reads 27-bit entries from level 2, so
iteration 1 is the widest stage.

A step is laid out through ``tbr_qr_pivot``, which holds its logic ahead of
the CORDIC array and no stage. A part with the stages as black boxes cannot
be placed, because the flow has no view of them. The renormalization and
the side value stay in ``tbr_qr_step`` beside the array, so no part covers
them. The layouts of the four parts are in the results table below.

tbr_irc is laid out in the same way, as one copy of each distinct block with
the parameters of its largest instance in the small build:

========================  ========================  =========  ======
Part                      Parameters                Instances  Cells
========================  ========================  =========  ======
``tbr_irc_apply_row``     ``ROW=3``                 8          34,006
``tbr_irc_buffer``        ``WIDTH=868 DEPTH=32``    2          7,704
``tbr_irc_lane_half``     ``PART=0``                12         23,867
``tbr_irc_scale_root``    none                      4          9,922
``tbr_irc_scale_entry``   none                      10         11,495
========================  ========================  =========  ======

The counts were measured with ``make pnr UNIT=<part> PNR_MAX_CELLS=0``, and
that of ``tbr_irc_buffer`` includes 14 fakeregfile macros. All five parts are
under 40,000 cells and can be laid out. Their layouts are in the results
table below.

- The whitening products are represented by their widest row, with four
  complex products, and the buffers by the group store, which is wider than
  the RE wait buffer.
- The factor pipeline is represented by the real half of an elimination
  lane, by the exponent and reciprocal square root of one row, and by one
  entry of V and W. The two halves of a lane differ only in the sign of
  their third product.

A whole lane synthesized to 47,368 cells and the whole row scaling to
147,975, so their arithmetic was moved into these modules. A module for one
row of V and W still came to 42,988 cells with the four entries of the last
row, so the row scaling is cut per entry.

Every multiplier of the factor pipeline's parts is fed from a register of
its own part. Each half of a lane therefore registers its own copy of the
operands and the shift (190 more flops per lane, six lanes), and each entry
forms its own copy of r_i (96 more flops). Each entry also registers its own magnitude, where the
row scaling registered only their OR (423 more flops). The glue in
``tbr_irc``, ``tbr_irc_apply``, ``tbr_irc_factor``, ``tbr_irc_step``,
``tbr_irc_lane`` and ``tbr_irc_scale`` is not laid out. The products of
``tbr_irc_apply_row`` are fed from registers of their own part as well
(64 flops per complex product, one more stage in ``tbr_irc_apply``), because
tbr_irc drives its ports through column and FIFO read muxes.

Measured with ``make pnr UNIT=<unit>`` (small build, slack in ps, parasitics
from OpenRCX). tbr_cmd and tbr_egr were laid out earlier, with a hold margin
of 10 ps in the repair, and were not run again at 30 ps. The other runs
started together on a machine loaded about four times over, and several were
paused while ``make synth`` made its views, because memory ran out. Their
run times are therefore only a guide. Since these runs, ``tbr_rot_row``,
``tbr_llr_leaf`` and ``tbr_qr_pivot`` have only had port types and one
constant moved into their packages, which leaves their logic as it was.
``tbr_list`` is 7% past the 40,000-cell guide, so it was run with
``PNR_MAX_CELLS=45000`` and laid out whole. ``tbr_qr_cordic`` was laid out
again on its own, with ``SYN_CORES=1``, once its shifted terms were rounded.

=======================  =====  =====  ======  ========  ========  =======  =======  ========  ===  ========  ==============================
Unit or part             Cells  Flops  Macros  Setup WC  Setup BC  Hold WC  Hold BC  Unrouted  DRC  Run time  Result
=======================  =====  =====  ======  ========  ========  =======  =======  ========  ===  ========  ==============================
tbr_cmd                  5407   867    0       217.6     387.7     69.9     7.9      0         0    90 min    pass
tbr_egr                  7268   1273   3       407.5     477.2     50.6     8.2      0         0    128 min   pass
tbr_disp                 14236  2203   3       298.1     424.5     12.1     3.8      0         0    169 min   pass
tbr_ing                                                                                                       not finished (5_2_route)
``tbr_srch_expand``                                                                                           not finished (5_2_route)
``tbr_list``                                                                                                  not finished (5_2_route)
``tbr_llr_leaf``         4424   556    0       514.7     1094.7    90.3     31.0     0         0    28 min    pass
``tbr_llr_bit``          1301   90     0       915.0     1283.8    82.9     32.6     0         0    13 min    pass
``tbr_rot_row``          30568  1312   0       478.5     1066.8    38.5     18.8     0         0    238 min   pass
``tbr_qr_scale``                                                                                              not finished (5_2_route)
``tbr_qr_pivot``         24822  1273   6       211.0     956.1     47.3     17.9     0         0    206 min   pass
``tbr_qr_cordic``        4655   339    0       737.0     1190.6    57.7     30.7     0         0    34 min    pass
``tbr_qr_out``                                                                                                not finished (5_2_route)
``tbr_irc_apply_row``    33431  1238   0       1088.6    1367.6    91.0     19.3     0         0    126 min   pass
``tbr_irc_buffer``                                                                                            not finished (4_1_cts)
``tbr_irc_lane_half``                                                                                         not finished (5_2_route)
``tbr_irc_scale_root``                                                                                        not finished (5_2_route)
``tbr_irc_scale_entry``                                                                                       not finished (5_2_route)
=======================  =====  =====  ======  ========  ========  =======  =======  ========  ===  ========  ==============================

tbr_cmd meets hold at the fast corner with 7.9 ps to spare, on the same
outputs that missed by 31 ps under the old constraint (``o_desc_view``). The
flow's hold repair then kept 10 ps on estimated parasitics, and extraction
took about 2 ps of that back.

tbr_egr passes with its reorder buffer on three fakeregfile macros. The
inputs written straight into them (``i_llr``) keep 50.6 ps of hold at the
slow corner, and its worst hold path at the fast corner is an output driven
from a flop (``o_m_tuser``, 8.2 ps).

tbr_disp passes on its second attempt, the first with 30 ps of hold margin.
The first attempt missed hold at the fast corner by 9.0 ps, from a read
pointer of a carrier queue (``rd_ptr_r``) into the address pin of its RAM
macro. The same path is now its worst hold path at the fast corner, with
3.8 ps to spare.

``tbr_rot_row`` passes with its 16 products and adder tree. Its run time
includes two pauses of its detailed routing, while the views of
``make synth`` took the memory.

``tbr_qr_pivot`` passes on its second run, with 211.0 ps of setup slack at
the slow corner and 17.9 ps of hold at the fast corner. Its RTL has not
changed since.

``tbr_irc_apply_row`` passes with the operand registers that now feed its
products, with 1,088.6 ps of setup slack at the slow corner. Its run
before them was stopped in global routing and is not counted.

The runs marked not finished have no verdict. ``tbr_qr_scale``,
``tbr_qr_pivot``, ``tbr_qr_out``, ``tbr_list``, ``tbr_irc_lane_half`` and the
reworked ``tbr_irc_apply_row`` were run a second time, six at once beside a
CI run and the gate-level builds, which pushed the machine's memory into
swap. So that two of them could finish, we paused the detailed routing of
``tbr_qr_scale``, ``tbr_qr_out``, ``tbr_irc_lane_half`` and ``tbr_list``, and
they were stopped there when this release was cut. ``tbr_srch_expand``
started again only in the last minutes and was stopped in synthesis, and
tbr_ing, ``tbr_irc_buffer``, ``tbr_irc_scale_root`` and
``tbr_irc_scale_entry`` did not start again.
Their earlier runs were stopped as well, tbr_ing's by a lack of memory and
by a shutdown of the machine.

Global routing finished on the paused runs, and the flow's estimate of the
worst setup slack at the slow corner after it is the best figure they have:

========================  ===============
Part                      Setup WC, ps
========================  ===============
``tbr_qr_scale``          +699.3
``tbr_qr_out``            -194.8
``tbr_list``              +436.4
``tbr_irc_lane_half``     +714.2
========================  ===============

``tbr_qr_out`` misses setup there by 194.8 ps, on a path from its side-value
input (``i_side``) through the rank-flag logic to its record output
(``o_qr``). The part forms its record from ``i_side`` and its own rank
registers without a register in between, so as a top of its own this path
gets only the 20% of the period that the input and output delays leave it.
Inside tbr_qr the same logic runs from the read port of the side-value RAM
into the output RAM. A register for the side value inside ``tbr_qr_out``
would give the part a register at each end of the path. It has not been
added, and the miss is listed as a known issue.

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
tbr_irc   Group and RE readies and valids, pivot flag                                    by parts
tbr_qr    Group ready, decomposition valid                                               by parts
tbr_rot   Decomposition and RE readies, lattice valid                                    pass
tbr_disp  Lattice ready, engine load valids, bypass valid                                pass
tbr_srch  Load ready, result valid                                                       pass
tbr_llr   Result and bypass readies, refund valid, LLR valid                             pass
tbr_egr   LLR ready, abort done, slot returns, event counts, TVALID                      pass
========  =============================================================================  =======

With ``GATE_ARGS=+no_reset`` the testbench never asserts reset, so the check
must fail. On the current RTL we ran ``make gate-check UNIT=<unit>
SYN_CORES=2`` on every unit in the table except tbr_irc and tbr_qr, each
followed by the same target with ``GATE_ARGS=+no_reset``. Every check
passed, and every run without reset failed with control outputs unknown in
all 64 cycles.

The whole netlist of tbr_irc has not been checked. It holds 1,084,235
cells, and Icarus stopped with an allocation failure after 55 seconds of
compilation under a 5 GB limit, which we set to protect the other jobs on
the machine. At the 834 MB that tbr_rot's 76,755 cells took, it would need
about 12 GB. The whole netlist of tbr_qr has not been made. Both units are
checked by parts instead, as described under units simulated by parts.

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
and never clash with RTL modules.

The platform's sequential cells are replaced here by our own flop models
(``syn/tbr_gate_flops.sv``), which update Q with a nonblocking assignment.
Verilator 5.052 turns each flop UDP of the platform's models into a clocked
block with a blocking update, so a flop whose D is another flop's Q could take
the new value at the same edge. The reset check in Icarus keeps the
platform's models.

The testbench reads one net inside each engine (``result_wait``) for a
figure that no check uses. With the engine's netlist in place
(``TBR_GATE_TBR_SRCH``) that figure reads zero.

We swap one unit at a time because the whole small-build netlist is out of
reach here. tbr_irc alone maps to 1,084,235 cells in the small build, and
Verilator took 18 minutes and 1.9 GB to build the testbench around the 88,232
cells of tbr_rot.

Measured with ``make gate-smoke`` (``JOBS=2``, on a machine shared with other
jobs, so the build times are only a guide):

========  =======================  =============  =============================================
Unit      Cells                    Build (min)    Result
========  =======================  =============  =============================================
tbr_cmd   4,946                    6.4            pass, 736 cycles
tbr_ing   28,293                   7.0            pass, 736 cycles
tbr_egr   7,271 and 3 macros       6.7            pass, 736 cycles
tbr_disp  13,698 and 3 macros      6.5            pass, 736 cycles
tbr_llr   66,579                   10.6           pass, 736 cycles
tbr_rot   88,232 and 8 macros      18.2           pass, 736 cycles
tbr_srch  94,471 per engine                       not run on the current RTL, see below
tbr_irc   1,084,235 and 18 macros                 by parts
tbr_qr                                            by parts
========  =======================  =============  =============================================

Every passing run takes 736 cycles, as the RTL build of the same testbench
does (``make tb-small COVERAGE=0``, then ``+TEST=smoke``). The ``smoke`` test
sends 16 REs on one carrier, and the testbench compares every output beat
with the model's and checks the counters and the interrupt at the end.

We also ran each of the six passing testbenches directly with ``+TEST=random``
and ``+TEST=abort``, in the same way as the target runs ``smoke``. Both tests
passed on every unit, in 1,424 and 1,157 cycles, as they do on the RTL build.
``make gate-smoke GATE_TEST=<test>`` gives the same run but rebuilds the
testbench first.

Before the flop models were added, the tbr_rot run failed. An RE reached
tbr_disp out of subcarrier order at cycle 280, and the ``a_sc_order``
assertion of tbr_disp stopped the test. A cycle trace of the control
pipeline of tbr_rot showed stage 3 taking the new value of stage 2 at the
same clock edge, in flops whose D input is the previous stage's Q with no
cell between, so the control word left the seven-stage pipeline two cycles
early. The same netlist matched the RTL record for record in Icarus Verilog.
We changed no RTL for this. With the flop models the tbr_rot run passes.

The tbr_srch run has not been repeated with the flop models. Its netlist
passes the reset check, but its testbench build needs about 6.4 GB and took
41.5 minutes with the platform's models, and the other jobs on this machine
left too little free memory for it. That earlier run was stopped by the
target's limit (``TEST_TIMEOUT``, 900 seconds) before its log showed any
output. The log is now line buffered, so a run stopped by the limit shows
how far it got. A longer limit can be given on the command line
(``make gate-smoke UNIT=tbr_srch TEST_TIMEOUT=5400``).

tbr_irc and tbr_qr have no top-level result as whole netlists. The tbr_irc
netlist took 1 hour 37 minutes of Yosys, and we did not build a testbench
around its 1.08 million cells, because the tbr_rot build needed 1.9 GB for
77,000 cells and this machine's memory was shared with other long jobs.
tbr_qr was not synthesized whole. Both run the test by parts instead.

Units simulated by parts
~~~~~~~~~~~~~~~~~~~~~~~~

tbr_irc and tbr_qr are simulated as a set of smaller netlists, listed in
``GATE_PARTS_<unit>`` in ``syn/syn.mk``. Simulator memory sets their size
(Icarus took about 13 KB per cell, and we allow it at most 4 GB here), so
the list is apart from the layout parts. ``make gate-netlist``,
``gate-check`` and ``gate-smoke`` take ``PART`` for this:

- ``PART=<unit>`` synthesizes the unit's own module flat, with the modules
  in ``GATE_BLACKBOXES_<unit>`` left as black boxes
  (``build/syn/gate-<unit>-shell``).
- ``PART=<part>`` synthesizes one instance of a part, at the path
  ``GATE_INSTANCE_<part>`` in the unit, with that instance's parameters
  (``GATE_PARAMS_<part>``). A part can keep black boxes of its own
  (``GATE_BLACKBOXES_<part>``), and it is then flat as well.

Every netlist is mapped with its unit's ABC script (the area script for both
units), so the part netlists differ from the layout's. The rest of the unit
is simulated as the flow's own front end reads the RTL (``read_slang`` with
the flow's options, then ``proc``), written out as word-level Verilog with
one module per instance, named ``<module>$<unit>.<path>``. We do this
because Icarus cannot read the RTL (named assignment patterns, packed array
parameters, concurrent assertions) and because a black box in a netlist
carries every local parameter of its module, which Verilator refuses. The
module that the netlist replaces is removed from that model. In the
top-level test a part's netlist takes that module's name, so only the chosen
instance runs at gate level, and the other instances of the part keep their
own parameters. Note that the logic around the netlist is Yosys's reading of
the RTL in these runs, and the concurrent assertions inside the unit are not
compiled. The flop cells use our own models in the top-level test, as for
the whole units (``syn/tbr_gate_flops.sv``).

The black boxes are made after elaboration, one per instance, by a script
that the flow runs before synthesis (``syn/gate_blackbox.tcl``). With the
flow's ``SYNTH_BLACKBOXES`` a black box is elaborated once, and every
instance takes the port widths of the first. A shell netlist of tbr_irc made
that way connected 2 of the 212 bits of the side field of ``u_re_apply``.
For this reason ``gate-check`` with ``PART`` set fails on any port width
warning from Icarus.

The netlists together hold every block of both units at gate level at
least once:

==================  ==========================================================  =================================================
Netlist             Instance and parameters                                     Blocks at gate level
==================  ==========================================================  =================================================
``tbr_irc``         Own module, ``tbr_irc_factor`` and ``tbr_irc_apply`` as     Group intake and output, column issue and
                    black boxes                                                 collection, pivot flag, RE pairing, both
                                                                                ``tbr_irc_buffer`` with their RAMs, FIFOs
``tbr_irc_factor``  ``u_factor``, steps and row scaling as black boxes          Pipeline control, front stages 0 to 3, output FIFO
``tbr_irc_step``    ``u_factor.g_step[0].u_step``, ``STEP=0``, lanes as         Pivot floor, group banks, issue and results of
                    black boxes                                                 step 0
``tbr_irc_lane``    ``u_factor.g_step[0].u_step.g_lane[0].u_lane``              One elimination lane
``tbr_irc_scale``   ``u_factor.u_scale``                                        Row scaling
``tbr_irc_apply``   ``u_group_apply``, ``SIDE_W=2``                             Vector multiplier with its four
                                                                                ``tbr_irc_apply_row``
``tbr_qr``          Own module, ``tbr_qr_scale``, ``tbr_qr_step`` and           Admission credits, sideband RAM, output buffer
                    ``tbr_qr_out`` as black boxes
``tbr_qr_scale``    ``u_scale``                                                 Column scaling with ``tbr_qr_rsqrt``
``tbr_qr_step``     ``g_step[0].g_first.u_step``, ``STEP=0``,                   Renormalization, side value and row retirement
                    ``tbr_qr_pivot`` and ``tbr_qr_cordic`` as black boxes       of step 0
``tbr_qr_pivot``    ``g_step[0].g_first.u_step.u_pivot``, ``STEP=0``            Column keys, pivot, reorder RAM, tag delay
``tbr_qr_cordic``   ``g_step[0].g_first.u_step.g_stage[44].g_chain.u_cordic``    One CORDIC stage (level 3, iteration 1)
                    ``ROWS=6 LEVEL=3 ITER=1 IN_W=28 OUT_W=28``
``tbr_qr_out``      ``u_out``                                                   Gain removal, permutation, rank flags, record
==================  ==========================================================  =================================================

Each block is taken once, so some instances never run at gate level. These
stay at the RTL level in every run:

- steps 1 and 2 of the tbr_irc factor, whose ``STEP`` parameter changes
  their update lists, and the other five lanes;
- ``u_re_apply`` of tbr_irc, the same multiplier with a 212-bit side field;
- the last step of tbr_qr (``STEP=1``), whose pivot has no column keys and
  which keeps only the rows that reach row 0;
- the other 113 CORDIC stages of tbr_qr, including the pre-rotation stage
  at the head of each step.

Measured with ``make gate-check UNIT=<unit> PART=<netlist>``, once as it is
and once with ``GATE_ARGS=+no_reset``, and with ``make gate-smoke
UNIT=<unit> PART=<netlist>`` (``SYN_CORES=2``, ``JOBS=2``, one run at a time
on a machine shared with other jobs). The ``tbr_qr_cordic`` row was measured
again with ``SYN_CORES=1`` and ``JOBS=1`` once its shifted terms were
rounded. The tbr_irc parts ran the top-level test with ``GATE_TEST="smoke
irc_interferer"`` (``SYN_CORES=1``, ``JOBS=1``), and the figures give the
cycles of each test. The checks of ``tbr_irc_lane`` and ``tbr_irc_scale``
were run again after their arithmetic was cut into smaller modules, and the
factor and step counts were taken then. These tbr_irc runs read the RTL
before the products of ``tbr_irc_apply_row`` got their operand registers.
Cells are those of the flow's synthesis report, without macros and black
boxes:

==================  ====================  =======  ====================  ================
Netlist             Cells                 Check    ``+no_reset``         Top-level test
==================  ====================  =======  ====================  ================
``tbr_irc``         46,047 and 18 macros  pass     fail, every cycle     pass, 736 cycles
``tbr_irc_factor``  29,296                pass     fail, every cycle     pass, 736 and 1733
``tbr_irc_step``    19,018                pass     fail, cycles 0 to 10  pass, 736 and 1733
``tbr_irc_lane``    78,591                pass     fail, cycles 0 to 3   pass, 736 and 1733
``tbr_irc_scale``   229,872               pass     fail, cycles 0 to 15  pass, 736 and 1733
``tbr_irc_apply``   155,570               pass     fail, cycle 0         pass, 736 and 1733
``tbr_qr``          1,604 and 9 macros    pass     fail, every cycle     pass, 736 cycles
``tbr_qr_scale``    55,626                pass     fail, every cycle     pass, 736 cycles
``tbr_qr_step``     2,454                 pass     fail, every cycle     pass, 736 cycles
``tbr_qr_pivot``    26,692 and 6 macros   pass     fail, every cycle     pass, 736 cycles
``tbr_qr_cordic``   5,053                 pass     pass, see below       pass, 736 cycles
``tbr_qr_out``      35,217                pass     fail, cycles 0 to 4   pass, 736 cycles
==================  ====================  =======  ====================  ================

The part testbenches are ``syn/<part>_gate_tb.sv``, and the shells use the
unit testbenches. All of them use the shared checker
(``syn/tbr_gate_check.sv``), and a part's parameters reach its testbench as
parameter overrides. The control outputs of a part are its readies and
valids (``o_ready`` and ``o_valid`` of the factor, ``o_side_valid`` and
``o_valid`` of the QR scaling, ``o_side_read`` and ``o_valid`` of the QR
output stage, ``o_valid`` of the others). Operation tags, first-column
flags, side fields and data are payload.

With ``+no_reset`` the check failed on every netlist but one. In most of
them the control outputs stayed unknown in all 64 cycles. The valid
pipelines of ``tbr_irc_lane``, ``tbr_irc_step``, ``tbr_irc_apply`` and
``tbr_qr_out`` are loaded from the input valid at every edge, so with that
held low their valids became known after 4, 11, 1 and 5 cycles, and the
check failed in those cycles only. The check of ``tbr_qr_cordic`` passes
with ``+no_reset``. That stage has no reset on its data path and loads its
valid from ``i_valid`` at every edge. The testbench holds the valid input
low during the four cycles in which reset would be held, so the output valid
is known from the first edge whether reset is asserted or not, and the check
cannot fail on this netlist. We did not change the check or the stimulus to
make it fail.

Icarus took at most 2.7 GB per check, for the 229,872 cells of
``tbr_irc_scale``. Every passing top-level run compares every output beat
with the model's, 4 beats of ``smoke`` and 96 of ``irc_interferer``. The
tbr_qr runs took 3 to 8 minutes each to build and run, with Verilator at up
to 1.3 GB. A tbr_irc run carries a word-level model of the rest of the unit
(about 10 MB of Verilog) and took 16 to 63 minutes and 2.5 to 6.1 GB, the
most for ``tbr_irc_scale`` and ``tbr_irc_apply``. The shell of tbr_irc has
run ``smoke`` only, because its run with ``irc_interferer`` needed more free
memory than the machine had beside the layouts.

Note that ``smoke`` sends one irc=0 symbol. In tbr_irc it exercises the
direct group path, RE pairing and both buffers, and it runs the factor,
whose result an irc=0 group does not use. The group multiplier, the column
issue and collection and every whitened value stay unused. ``irc_interferer`` covers them.
``GATE_TEST`` takes a list of tests that share one build for this
(``GATE_TEST="smoke irc_interferer"``), but no irc test has run at gate
level yet.

``tbr_irc_scale`` has not been synthesized for this, so neither check has
run on it, and its size is not known. No top-level run has failed. The
top-level test has not run on the parts of tbr_irc, for the reason above.


Not run
-------

- ``make synth`` on the current tbr_irc, whose factor pipeline was cut into
  parts after the run of the linked timing section.
- ``make pnr`` to its end on every run marked not finished in the layout
  table, and ``make pnr-parts`` as one target.
- ``make gate-check`` and ``make gate-smoke`` on the whole netlists of
  tbr_irc and tbr_qr. Both run by parts, as described under gate-level
  simulation. The tbr_irc parts were checked on the RTL before its lane and
  row scaling were cut into ``tbr_irc_lane_half``, ``tbr_irc_scale_root``
  and ``tbr_irc_scale_entry``.
- ``make gate-check`` on ``tbr_irc_scale``, and ``make gate-smoke`` on the
  parts of tbr_irc.
- Any irc=1 test at gate level.
- ``make gate-smoke UNIT=tbr_srch`` with the flop models.
