Tiburon-MIMO implementation
===========================

We implement the block with the stock OpenROAD flow on the ASAP7 PDK, from one
flow configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``). Synthesis reads the RTL with the slang front end and
defines ``TBR_ASAP7_MACROS``, so the RAM wrapper ``tbr_ram_1r1w`` maps its
arrays onto fakeregfile macros. Timing is checked at the slow (WC) and fast
(BC) corners at 368.64 MHz, constrained at 2,712 ps.

The large build is synthesized and timed. The small build is laid out and
simulated at gate level one unit or part at a time, because the block is far
past the 40,000-cell layout guide. Each target works in a separate folder
under ``build/syn/`` and passes only if its summary ends with ``result PASS``,
so a run that stops early fails. ``SYN_CORES`` (3) sets the flow's
``NUM_CORES``, and ``SYN_JOBS`` (4) the number of units synthesized side by
side.

===================================  ==========================================================
Target                               Run
===================================  ==========================================================
``make synth``                       Large build, every unit, three timing views, linked timing
``make synth-unit UNIT=<unit>``      Large build, one unit synthesized and timed
``make synth-units``                 ``synth-unit`` on each unit, ``SYN_JOBS`` at a time
``make synth-abstract UNIT=<unit>``  One unit's check and timing views from its netlist
``make synth-link``                  Linking and timing of the existing netlists and views
``make pnr UNIT=<unit>``             Small build, one unit or part through detailed routing
``make pnr-parts UNIT=<unit>``       ``make pnr`` on each part of a unit in turn
``make pnr-view UNIT=<unit>``        One routed unit judged again, and its timing models
``make pnr-link``                    Small-build top linked with unit models, after layout
``make gate-check UNIT=<unit>``      Small-build netlist started from X through reset
``make gate-smoke UNIT=<unit>``      Small-build netlist in the top-level testbench
``make synth-engine``                One engine, Yosys and OpenSTA, ideal clock
``make place-engine``                That engine placed and repaired, slow corner
===================================  ==========================================================

The engine targets time one engine with zero port delays. Their figures are in
the search engine note (Timing).

Constraints
-----------

There is one clock (``core_clock`` on ``i_clk``, 2,712 ps). Each unit is
laid out on its own, so its port delays stand for its neighbours. The
maximum delay of a unit port is half the period unless the table in
``syn/constraint.sdc`` gives it another share. The shares are chosen so that
on every link the sender's output delay and the receiver's input delay add up
to one period. Where a unit has a path from an input to an output without a
register, the shares along the whole chain add up to one period as well:

=================================  ================  ================  ================
Chain                              Start             Through           End
=================================  ================  ================  ================
APB request to response            30%, APB master   40%, tbr_cmd      30%, APB master
Descriptor pop to read data        30%, tbr_ing      40%, tbr_cmd      30%, APB master
Abort to abort done                25%, tbr_cmd      25%, tbr_egr      50%, tbr_cmd
Sink ready to event counts         40%, sink         20%, tbr_egr      40%, tbr_cmd
Load ready to load valid           55%, tbr_srch     20%, tbr_disp     25%, tbr_srch
Bypass ready to load valid         30%, tbr_llr      45%, tbr_disp     25%, tbr_srch
Lattice record to lattice ready    30%, tbr_rot      30%, tbr_disp     40%, tbr_rot
Drop flag to lattice ready         25%, tbr_cmd      35%, tbr_disp     40%, tbr_rot
Reset to a ready or valid          25%, reset tree   15% or more       60% or less
=================================  ================  ================  ================

``o_abort`` and ``o_lat_drop`` of tbr_cmd leave from registers, so they take
an output delay of 75% and every receiver sees them at 25%. No unit passes
``i_abort`` to an output without a register, except tbr_egr's abort done. The reset reaches
the top's ``i_rst_n`` at 10% and every unit's ``i_rst_n`` at 25%. These rest
on two assumptions that no run checks: the system drives the reset from a
synchronizer flop on ``core_clock``, and the top's reset buffer tree takes at
most 15% (407 ps). The top is not laid out, and before placement the reset
paths are cut.

``syn/sta.tcl`` lists every input of the design that reaches an output without
a register (``through`` in the summary) and fails the run on a pair that the
table in ``syn/constraint.sdc`` does not list, so a new through path cannot
pass unnoticed. A listed pair that is not found is given as
``through_unused``. The check runs on the units and the top, at synthesis and
after routing. ``make through`` finds the same paths in the RTL with Yosys, in
both builds.

The parts of split units (``PNR_PARTS_<unit>`` in ``syn/syn.mk``) and
tbr_list keep 40% on every port, and their port budgets do not add up. The
paths between the parts of a unit are timed only by the unit's own synthesis
in ``make synth``, before placement. The minimum delays (50 ps on inputs,
-50 ps on outputs) give 50 ps of hold margin both ways on every design.

Port delays are counted from the clock pin of the unit's first flop by name
(``-reference_pin``), because the neighbouring units sit on the same clock
tree. After clock tree synthesis that pin carries the propagated latency of
the corner being timed, as a neighbour's flop would. A fixed latency cannot
follow the corners, and a bare clock edge leaves a RAM macro that an input
writes directly (``i_llr`` of tbr_egr) up to 177 ps short of hold. A virtual
clock is not used, because OpenSTA drops its latency once the clock is
propagated unless it is given with ``-source``.

The exceptions are these:

- Before placement, paths from ``i_rst_n`` are false (``syn/sta.tcl``),
  because the reset net has no buffer tree yet. After routing they are timed
  like the rest.
- Before placement, hold is reported but not judged, because the flow repairs
  hold after clock tree synthesis.
- Hold is repaired with a margin of 30 ps (``HOLD_SLACK_MARGIN``), because the
  repair sees estimated parasitics and sign-off sees extracted ones. On the
  layouts timed with their extracted parasitics (Layout) the smallest hold
  slack is 14.2 ps, at BC in ``tbr_list``, which is 15.8 ps below the
  repair's target. Every layout keeps a positive hold slack with this margin,
  so it stays at 30 ps.
- tbr_qr and tbr_irc are mapped with the flow's ABC area script
  (``SYN_AREA_UNITS``) to save synthesis time. They are wide adder arrays with
  much setup slack, and the speed script takes 26 s of ABC on a CORDIC stage
  against 9 s, with 228 stages in tbr_qr. The cost is area. tbr_irc maps to
  129,695 um2 with the area script and to 97,565 um2 with the speed script,
  which meets timing as well (+646 ps at WC, ``make synth-unit UNIT=tbr_irc
  SYN_AREA_UNITS=tbr_qr``, which maps it with the speed script).
- In the linked timing, the engine, tbr_qr and tbr_irc enter as abstract
  views, because with their real logic the linked design holds about 4.6
  million cells and OpenROAD reached 23.1 GB before timing a path.
- ``tbr_list`` is 7% past the layout guide and is laid out whole, with a
  limit of 45,000 cells of its own (``PNR_MAX_CELLS_tbr_list``).

Synthesis
---------

``make synth-unit`` runs the flow's synthesis step on one unit of the large
build and times the netlist. Its summary gives the counts, the worst paths at
each corner, the worst setup path into each child instance and the macros
under each RAM owner (``MACRO_OWNERS_<unit>``). It fails on a latch, a
negative setup slack or an owner without a macro. tbr_list is synthesized
inside tbr_srch.

Measured with ``make synth`` on commit 85acef1 for tbr_irc, tbr_qr and
tbr_srch, whose netlists are checked by ``make synth-abstract`` inside it.
The other rows are ``make synth-unit`` on older commits: tbr_cmd, tbr_ing,
tbr_rot and tbr_disp on 5a83d5d, tbr_llr and tbr_egr on ead3267. Of these
only tbr_rot is unchanged since, and the linked run below times the others on
this RTL with their real logic (large build, port shares above, slack in ps,
hold before any repair, "Internal" is register to register at WC):

========  =========  ======  ======  ========  ========  =======  =======  ========  ======
Unit      Cells      Flops   Macros  Setup WC  Setup BC  Hold WC  Hold BC  Internal  Result
========  =========  ======  ======  ========  ========  =======  =======  ========  ======
tbr_cmd   10,463     1,752   0       407.8     628.9     38.4     -6.4     1923.8    pass
tbr_ing   32,181     5,603   0       709.0     765.8     37.8     -6.8     1743.3    pass
tbr_irc   1,154,210  57,800  22      363.4     960.5     0.0      -6.8     1344.0    pass
tbr_qr    1,466,642  98,722  48      977.3     1185.9    32.6     -6.4     1466.5    pass
tbr_rot   118,881    17,600  8       375.4     606.7     0.0      0.0      1151.6    pass
tbr_disp  37,473     6,246   14      327.2     438.6     0.0      -6.8     1355.1    pass
tbr_srch  155,248    29,841  0       249.6     560.3     60.7     5.4      987.1     pass
tbr_llr   294,178    19,758  0       207.4     526.3     37.8     -6.8     1005.5    pass
tbr_egr   24,697     3,450   12      372.6     459.6     0.0      -6.4     1344.0    pass
========  =========  ======  ======  ========  ========  =======  =======  ========  ======

The tbr_llr check took 159 minutes, most of it in the timing of its 294,178
cells. The 48 macros of tbr_qr are 26 for the reorder RAMs, 6 for the tag
delay lines, 2 for the sideband and 14 for the output buffer, and its CORDIC
data path holds 80% of its cells.

Whole-design synthesis
~~~~~~~~~~~~~~~~~~~~~~

The slang front end gives every instance its own module, so one flow run on
the top would synthesize sixteen copies of the engine. ``make synth``
synthesizes each unit as ``synth-unit`` does, in the same folder and largest
first, and the top flat with the units as black boxes. The netlists are
concatenated, linked by module name and timed by OpenROAD as one design. The
top's parameter overrides are removed before linking, because OpenSTA's
Verilog reader refuses a named override, and no unit has a parameter port.

The engine, tbr_qr and tbr_irc enter as views from ``make synth-abstract``
(``syn/abstract.tcl``), which runs the unit's check and then writes a timing
model per corner and a LEF outline without changing the netlist. The model
carries no clock latency, which the linked top supplies. Paths inside a
view are judged by the unit's check, and a unit that fails it fails the linked
run. The views of tbr_qr and tbr_irc are made one at a time, because each
takes several gigabytes. The other units are linked with their real logic.

For each link (``LINKS_tbr_top``) the summary gives the worst setup and hold
path from a register of the sender to a register of the receiver, where a view
counts as one register. A link without registers on either side, or without a
timed path, fails the run. There is no link from tbr_egr to tbr_llr, because
the LLR ready of tbr_egr is its reset alone.

``make synth`` passes on commit 85acef1. The linked design holds 5,619,439
cells, 688,085 flops and 104 macros, with the views counted per instance.
Its worst setup slack is +437.0 ps at WC and +979.4 ps at BC, both on the
link from an engine's load ready into the expansion pool of tbr_disp. Inside
the units linked with their real logic the worst setup slack at WC is
+437.0 ps for tbr_disp, +653.0 for tbr_egr, +723.9 for tbr_ing, +786.5 for
tbr_cmd and +1,066.8 for tbr_llr. Its worst hold figure, -6.4 ps at BC on
``o_m_tuser[22]``, comes before any clock tree or hold repair.

The run took 48 minutes (2,908 s) with ``SYN_JOBS=4`` and ``SYN_CORES=3``,
unpinned, on a machine that ran two layouts and other builds at the same
time, and its CPU time was not measured. The longest chain was tbr_qr, with
33 minutes of Yosys (3.4 GB). Yosys took 26 minutes on tbr_irc (2.6 GB) and
13 on tbr_llr. The release run took 41 minutes and 5,589 CPU seconds on four
cores.

Measured with ``make synth`` on commit 85acef1 (port shares above, slack in ps, before
placement, hold reported only, ``u_srch`` for the sixteen ``g_engine.u_srch``):

=================================  ================================  ========  ========  =======  =======
Link                               Signals                           Setup WC  Setup BC  Hold WC  Hold BC
=================================  ================================  ========  ========  =======  =======
``u_cmd`` to ``u_ing``             Descriptor view, abort              1868.9    2304.1    137.7     69.1
``u_ing`` to ``u_cmd``             Descriptor pop, framing counts      1970.2    2357.6    112.1     54.9
``u_ing`` to ``u_irc``             Group and RE records                1199.0    2071.2     92.7     18.7
``u_irc`` to ``u_ing``             Group and RE ready                  2008.4    2166.4    298.7    268.2
``u_irc`` to ``u_cmd``             Pivot flags                         2563.9    2591.7    107.0     96.6
``u_irc`` to ``u_qr``              Whitened group record               2340.8    2397.6    207.7    180.9
``u_qr`` to ``u_irc``              Group ready                         2407.9    2495.6    185.8    155.4
``u_irc`` to ``u_rot``             Whitened RE record                  2243.2    2390.2    242.9    169.4
``u_rot`` to ``u_irc``             RE ready                            2246.1    2490.2    197.7     92.3
``u_qr`` to ``u_rot``              QR record                           2306.1    2462.9    128.8    107.8
``u_rot`` to ``u_qr``              QR ready                            2183.1    2467.6    195.9     94.1
``u_rot`` to ``u_disp``            Rotated RE record                   1634.3    2209.9    119.5     31.1
``u_disp`` to ``u_rot``            Rotated RE ready                    2113.0    2427.1    293.1    145.2
``u_cmd`` to ``u_disp``            Abort, drop flags                   1984.3    2374.9    137.7     69.1
``u_disp`` to ``u_srch``           Search record, load valid           1879.9    2314.7    190.0     95.6
``u_srch`` to ``u_disp``           Load ready                           437.0     985.5   1233.2   1164.0
``u_cmd`` to ``u_srch``            Abort                               2364.3    2545.5    197.8     98.6
``u_srch`` to ``u_llr``            Results                             1710.6    2123.0    286.9    251.0
``u_llr`` to ``u_srch``            Result ready                        1536.8    2147.9    197.4     92.6
``u_cmd`` to ``u_llr``             Abort                               2293.6    2509.9    203.3    101.0
``u_disp`` to ``u_llr``            Erased RE bypass                    1980.9    2362.1    133.5     65.7
``u_llr`` to ``u_disp``            Refund                              1292.0    2037.6    150.9     74.9
``u_llr`` to ``u_egr``             LLR record                          1681.4    2277.3    110.1     26.9
``u_cmd`` to ``u_egr``             Abort                               1276.2    2009.8    131.9     67.0
``u_egr`` to ``u_cmd``             Abort done, counter events          1758.2    2251.6    163.1     78.8
``u_egr`` to ``u_disp``            Slot free                           2098.3    2419.8    234.6    111.5
=================================  ================================  ========  ========  =======  =======

The smallest link margin runs from the load ready of an engine into the
expansion pool of tbr_disp (``surplus_r``).

Layout
------

``make pnr UNIT=<unit>`` synthesizes one unit or part of the small build and
stops if it is past ``PNR_MAX_CELLS`` (40,000), because routing takes about an
hour per 30,000 cells here and up to 9 GB per 20,000 (``PNR_MAX_CELLS=0``
gives the count alone). It then routes, extracts parasitics with OpenRCX and
checks that each signal net has a wire, that the router left no DRC marker,
and that no setup or hold slack is negative at either corner.

``make pnr`` without ``UNIT`` lays out the whole small build one block at a
time: tbr_cmd, tbr_egr, tbr_disp and tbr_ing whole and the other units by
their parts. It passes only if every one of them passes, and it has not been
run as one target here, because it would take most of a day. A unit past
the limit is laid out by parts with ``make pnr-parts UNIT=<unit>``. A part is one copy of a block that the unit
repeats, synthesized as a top with the parameters of its largest instance
(``PART_ARGS_<module>`` in ``syn/syn.mk``). The shell, which is the unit's
module with the glue of its intermediate modules, is laid out only with its
parts as blocks (Shells, below). Cell counts are from ``make pnr`` before
placement:

========  =======================  ==========================================  ======  ======
Unit      Laid out as              Parameters                                  Copies  Cells
========  =======================  ==========================================  ======  ======
tbr_cmd   whole                                                                        4,998
tbr_egr   whole                                                                        7,495
tbr_disp  whole                                                                        13,849
tbr_ing   whole                                                                        28,242
tbr_llr   ``tbr_llr_leaf``                                                     8       4,195
          ``tbr_llr_bit``                                                      16      1,131
tbr_rot   ``tbr_rot_row``                                                      2       30,811
tbr_srch  ``tbr_srch_expand``                                                  4
          ``tbr_list``                                                         4       42,690
tbr_qr    ``tbr_qr_scale``                                                     1       36,073
          ``tbr_qr_pivot``         ``STEP=0``                                  2       23,925
          ``tbr_qr_cordic``        ``ROWS=6 LEVEL=3 ITER=1 IN_W=28 OUT_W=28``  114     3,567
          ``tbr_qr_out``                                                       1       33,193
tbr_irc   ``tbr_irc_apply_row``    ``ROW=3``                                   8       34,006
          ``tbr_irc_buffer``       ``WIDTH=865 DEPTH=32``                      2       7,679
          ``tbr_irc_lane_half``    ``PART=0``                                  12      23,867
          ``tbr_irc_scale_root``                                               4       9,922
          ``tbr_irc_scale_entry``                                              10      11,495
========  =======================  ==========================================  ======  ======

tbr_llr synthesizes to 66,579 cells (``make gate-netlist``) and tbr_srch to
94,471 per engine (``make pnr``). tbr_qr and tbr_irc have not been synthesized
whole in the small build. The counts of ``tbr_qr_pivot`` and
``tbr_irc_buffer`` include 6 and 14 macros.

- ``tbr_qr_pivot`` comes from the first step, which alone computes column keys
  and has six rows against five. It holds the step's logic ahead of the CORDIC
  array, and the renormalization and side value in ``tbr_qr_step`` are in no
  part.
- ``tbr_qr_cordic`` is a gain-factor stage of the first step's last level.
  Level 3 holds the widest entries (28 bits), every row adds in its iterations
  0 to 3, and iteration 0 reads 27-bit entries, so iteration 1 is the widest
  stage.
- ``tbr_irc_apply_row`` is row 3, with four complex products, the most of any
  whitening row. ``tbr_irc_buffer`` is the group store, which is wider than
  the RE wait buffer.
- The two halves of an elimination lane differ only in the sign of their third
  product, so ``tbr_irc_lane_half`` lays out the real half.

Each multiplier of a part is fed from a register of the part, so that no
product path starts at a part port. In the small build this adds a copy of a
pipeline register in the leaves of tbr_llr and the rows of tbr_rot (112 and
128 flops), of the operands and shift in each half of an elimination lane (190
flops per lane), and of r_i and the magnitudes in the scale entries (96 and
423 flops). Each complex product of ``tbr_irc_apply_row`` gets operand
registers (64 flops), with one more stage in ``tbr_irc_apply``. The shell of
tbr_llr holds 15,651 cells (``make pnr-shell``).

Measured with ``make pnr UNIT=<unit>`` (small build, unit ports on the
shares above, parts on 40%, timed with the extracted parasitics read back,
slack in ps). Each layout read the text of its modules as it stands in the
commit of the last column. Where that commit is older than 85acef1, the
part's module text is unchanged since and the part uses none of the records
that lost the job epoch (``job_t`` and the records that carry it, and
``re_tag_t``), so its synthesized logic is the same. The RTL of commit
5a83d5d differs from ead3267 only in the package function ``epoch_bit``,
since removed, which no part used:

=========================  ======  ======  ======  ========  ========  =======  =======  ========  ===  ========  =======  ======
Unit or part               Cells   Flops   Macros  Setup WC  Setup BC  Hold WC  Hold BC  Unrouted  DRC  Run time  Commit   Result
=========================  ======  ======  ======  ========  ========  =======  =======  ========  ===  ========  =======  ======
tbr_cmd                    6,262   884     0       409.3     586.5     71.6     30.7     0         0    22 min    85acef1  pass
tbr_egr                    8,115   1,269   3       370.3     467.5     69.1     28.4     0         0    39 min    85acef1  pass
tbr_disp                   14,577  2,190   3       298.3     455.6     62.9     25.9     0         0    45 min    85acef1  pass
tbr_ing                    28,827  4,789   0       248.6     575.6     90.0     24.7     0         0    60 min    85acef1  pass
``tbr_srch_expand``        19,662  970     0       49.1      507.0     35.8     25.7     0         0    48 min    5a83d5d  pass
``tbr_list``               41,927  10,557  0       439.5     496.2     31.6     14.2     0         0    87 min    9a3674e  pass
``tbr_llr_leaf``           4,453   556     0       388.9     1068.3    89.5     30.6     0         0    14 min    ead3267  pass
``tbr_llr_bit``            1,301   90      0       872.1     1282.1    78.4     33.8     0         0    6 min     5a83d5d  pass
``tbr_qr_scale``           36,460  2,881   0       749.3     1509.9    32.0     22.8     0         0    49 min    85acef1  pass
``tbr_qr_pivot``           24,880  1,273   6       38.0      874.8     67.5     19.4     0         0    82 min    ead3267  pass
``tbr_qr_cordic``          4,804   339     0       675.3     1179.3    60.8     26.9     0         0    14 min    ead3267  pass
``tbr_qr_out``             32,929  3,483   0       698.5     1194.4    34.5     20.8     0         0    41 min    85acef1  pass
``tbr_rot_row``            30,567  1,312   0       338.7     1017.2    37.9     24.3     0         0    58 min    9a3674e  pass
``tbr_irc_apply_row``      33,417  1,238   0       924.0     1271.8    80.7     26.5     0         0    52 min    9a3674e  pass
``tbr_irc_buffer``         12,324  1,765   14      457.5     501.6     74.6     16.5     0         0    54 min    94b217c  pass
``tbr_irc_lane_half``      23,372  1,237   0       903.4     1256.3    87.2     31.2     0         0    58 min    ead3267  pass
``tbr_irc_scale_root``     9,696   601     0       957.7     1278.8    90.7     31.1     0         0    37 min    ead3267  pass
``tbr_irc_scale_entry``    11,493  757     0       45.8      883.5     83.3     32.0     0         0    27 min    5a83d5d  pass
=========================  ======  ======  ======  ========  ========  =======  =======  ========  ===  ========  =======  ======

Every route summary reports no unannotated driver that reaches a load. The
drivers without a load (the clock tree's dummy loads and unused inputs) are
counted apart. The cell counts are those after routing. The run times leave
out the time a run waited for memory before its detailed routing, and are
those of a machine shared with other layouts and builds. Detailed routing
peaked at 11.4 GB on ``tbr_qr_scale``, 10.9 GB on ``tbr_qr_out``, 10.5 GB
on ``tbr_irc_apply_row``, 9.8 GB on ``tbr_rot_row`` and 9.7 GB on tbr_ing.

``tbr_list`` ran last, because its detailed routing (17.0 GB) runs here only
with no other detailed routing beside it.

``tbr_qr_out`` keeps its side value registered inside the part, because
without that register it missed setup by 194.8 ps after global routing.
``tbr_irc_buffer`` is laid out at 26% utilization (``PART_ARGS_tbr_irc_buffer``),
because at 40% the short rows between its 14 macros left no site for a dummy
clock load in CTS, and at 22%, 24% and 25% detailed placement found no site
for an input buffer or a clock buffer. ``tbr_list`` (42,690 cells after
synthesis) is 7% past the layout guide.

Shells
~~~~~~

``make pnr-shell UNIT=<unit>`` lays out the shell of a unit with its parts as
hard blocks, in one work folder (``build/syn/shell-<unit>``). Each part is
laid out first as a block that routes on M2 to M5 under the platform's block
power grid, is judged as ``make pnr`` judges a part, and gives a LEF outline
and a timing model per corner from its extracted route. The shell is then
synthesized with the parts as black boxes, its blocks are placed by the
flow's macro placer with a 5 um halo, and it is routed and judged under the
platform's power grid for blocks. A block that fails its own check fails the
shell. The stock ``BLOCKS`` variable is not used, because it gives both
corners one ``_typ`` timing model, and the views enter through the same
variables as the views of the whole-design synthesis. One block stands for
every instance of a part, so a unit whose parts differ by instance cannot be
laid out this way (tbr_qr and tbr_irc, ``SHELL_MIXED_PARTS``).

Measured with ``make pnr-shell UNIT=tbr_llr`` on commit 85acef1. Both blocks
passed (``tbr_llr_leaf`` 4,425 cells, +431.9 and +1,084.4 ps of setup slack
at WC and BC, +88.6 and +28.8 ps of hold, and ``tbr_llr_bit`` 1,301 cells,
+869.1, +1,282.7, +81.4 and +33.9 ps, each with every net routed and no DRC
marker). The shell holds 24 blocks:

==========================  ======  =====  ========  ========  =======  =======  ========  ===  ======
Layout                      Cells   Flops  Setup WC  Setup BC  Hold WC  Hold BC  Unrouted  DRC  Result
==========================  ======  =====  ========  ========  =======  =======  ========  ===  ======
tbr_llr shell with blocks   75,020  7,363  450.8     639.5     90.6     25.8     0         0    pass
==========================  ======  =====  ========  ========  =======  =======  ========  ===  ======

The counts include the 24 blocks. The worst setup path at WC runs from the
count of the output FIFO to ``o_bypass_ready``, and the worst path between a
shell register and a block ends at the QAM input of a leaf. Detailed routing
took 55 minutes on three threads and peaked at 19.1 GB, so it ran with no
other detailed routing beside it, and the whole run took about 100 minutes.
The shell layouts of tbr_rot and tbr_srch have not been run. Each lays out
its parts again as blocks (``tbr_rot_row``, and ``tbr_list``, whose detailed
routing takes 16.3 GB), which did not fit beside the runs above.

Assembled timing
~~~~~~~~~~~~~~~~

Each unit meets its own port budgets, and ``make pnr-link`` times the paths
that cross several units with the delays of their layouts. It links the small
build's top, synthesized flat with every unit as a black box, with a timing
model per corner of each unit on the abort and drop-flag paths, and times it
as ``make synth-link`` times the large build. Units that are not on these
paths (tbr_irc and tbr_qr) are removed from the linked netlist.

``make pnr-view UNIT=<unit>`` makes the models. For a unit laid out whole
(tbr_cmd, tbr_egr, tbr_ing and tbr_disp, ``LINK_ROUTED``) it judges the route
again as ``make pnr`` does, with the extracted parasitics read back, and
writes the models from that timing with the unit's own propagated clock. The
engine, tbr_rot and tbr_llr (``LINK_SYNTH``) are laid out by parts and have no routed
view of the whole unit, so their models come from the synthesized small-build
netlist, without wires and with an ideal clock. The engine's side of each path
is therefore timed before placement, and only its parts are timed after
routing, at 40% on their ports. ``PNR_HOME`` names the folder that holds the
layouts (``small-<unit>``), which is ``build/syn`` by default.

The links of ``LINKS_small`` are reported at both corners, and a link without
a timed path fails the run, as does a unit that fails its own check. A model
holds no register, so the link from tbr_cmd to itself is the abort that
returns as abort done through tbr_egr, and the link from the engine to itself
is the load ready that returns as load valid through tbr_disp. The top's
wires are not placed and count as zero, and hold is reported but not judged,
because the top has no clock tree of its own.

Measured with ``make pnr-link`` on commit 85acef1, with the routes of the
layout table above for tbr_cmd, tbr_egr, tbr_ing and tbr_disp and the
synthesis of this commit for the engine, tbr_rot and tbr_llr (slack in ps):

===========================  ========  ========  =======  =======
Link                         Setup WC  Setup BC  Hold WC  Hold BC
===========================  ========  ========  =======  =======
tbr_cmd to tbr_egr           1215.0    1848.5    280.2    328.6
tbr_cmd to tbr_ing           1371.7    1869.5    308.9    343.4
tbr_cmd to tbr_cmd           1872.8    2092.8    426.5    457.1
tbr_cmd to tbr_disp          2177.7    2301.2    267.6    322.2
tbr_cmd to engine            2349.8    2436.9    278.1    241.9
tbr_cmd to tbr_llr           2276.3    2410.4    312.9    257.9
tbr_cmd to tbr_rot           2189.9    2297.6    415.1    367.4
tbr_disp to engine           2186.1    2309.3    230.1    209.5
engine to tbr_disp           840.7     1133.8    1165.7   1163.7
engine to engine             1119.7    1244.8    1162.5   1126.5
tbr_rot to tbr_disp          1948.1    2068.7    309.5    321.3
===========================  ========  ========  =======  =======

Every link and every unit passes. The linked top has +273.3 ps of setup
slack at WC, from the input stream's ``i_s_tuser`` into tbr_ing, and +602.6
ps at BC, from ``i_psel`` to ``o_prdata``. The smallest link margin is
+840.7 ps at WC, from the engine's load ready into tbr_disp.

Gate-level simulation
---------------------

We simulate the small-build netlist of one unit or part at a time, as the
flow's synthesis step writes it (``make gate-netlist``), with the platform's
cell models. The fakeregfile macros use our model (``syn/tbr_fakeregfile.v``),
because the platform's model has single-port pins that do not match the
liberty view.

``make gate-check`` runs the netlist in Icarus Verilog under a testbench
(``syn/<unit>_gate_tb.sv``), with all flops and macro words unknown at the
start. Reset is held for four cycles with the valid inputs low, the ready
inputs high and the payload unknown. For the next 64 cycles the testbench
checks that each control output is known and that no valid, pop, count, event
or interrupt is asserted. With ``GATE_ARGS=+no_reset`` reset is never
asserted, and the check must fail.

``make gate-smoke`` puts the netlist in place of the unit's RTL in the small
build's top-level testbench and runs ``GATE_TEST`` (default ``smoke``, 16 REs
of one irc=0 symbol) against the C model. The platform's flops are replaced by
our models (``syn/tbr_gate_flops.sv``), because Verilator 5.052 turns each
flop UDP into a clocked block with a blocking update, so a flop fed by another
flop could take the new value at the same edge. A netlist with a flop type
that has no model of ours stops before the build. With the engine's netlist in
place, a net that the testbench reads for a figure that no check uses
(``result_wait``) reads zero.

Measured with ``make gate-check``, with and without ``+no_reset``, and
``make gate-smoke`` with ``GATE_TEST="smoke abort abort_repeat"``
(``JOBS=2``, cells without macros, top level giving the cycles of each test,
times only a guide). ``abort_repeat`` aborts eight times back to back while
the aborted job is still in the block:

========  ========  ===========  ================  =======================  =========
Unit      Cells     Reset check  ``+no_reset``     Top level                Run, min
========  ========  ===========  ================  =======================  =========
tbr_cmd   4,998     pass         fail, all cycles  pass, 736, 1,157, 781    3.2
tbr_ing   28,242    pass         fail, all cycles  pass, 736, 1,157, 781    3.7
tbr_rot             pass         fail, all cycles  pass, 736                18.2
tbr_disp  13,849    pass         fail, all cycles  pass, 736, 1,157, 781    2.8
tbr_srch  90,550    pass         fail, all cycles  pass, 736, 1,157, 781    9.8
tbr_llr   66,179    pass         fail, all cycles  pass, 736, 1,157, 781    5.6
tbr_egr   7,495     pass         fail, all cycles  pass, 736, 1,157, 781    2.3
tbr_irc   by parts
tbr_qr    by parts
========  ========  ===========  ================  =======================  =========

The rows of tbr_cmd, tbr_ing, tbr_disp, tbr_srch, tbr_llr and tbr_egr are of
the RTL of commit 85acef1, the reset checks run on that commit and the
top-level runs on caaa56c, which changes only the testbench. Their run time is
that of ``make gate-smoke``, with its testbench build and the three tests.
The tbr_rot row is of the release RTL. The tbr_rot module text is unchanged
since, but the job sideband it carries has lost the 3-bit abort epoch, so
its netlist now differs by those bits and has not been simulated again. It
ran ``smoke`` only, its time is that of the testbench build
alone, and its cells were not counted. ``smoke`` takes 736 cycles, as on the
RTL. tbr_disp and tbr_egr add 3 macros each.

tbr_irc and tbr_qr are too large to simulate whole here (Icarus takes about
13 KB per cell, and we allow it 4 GB), so they run as the netlists in
``GATE_PARTS_<unit>``, chosen with ``PART``. ``PART=<unit>`` is the unit's
module with ``GATE_BLACKBOXES_<unit>`` as black boxes, and any other netlist
is one instance (``GATE_INSTANCE_<part>``, ``GATE_PARAMS_<part>``). They are
mapped with the area script, unlike the layout parts. The rest of the unit
runs as the flow's front end reads the RTL, written out as word-level Verilog,
because Icarus cannot read our RTL and Verilator refuses the local parameters
that a black box carries. The concurrent assertions inside the unit are
therefore not compiled in these runs. The black boxes are made per instance
(``syn/gate_blackbox.tcl``), because the flow's ``SYNTH_BLACKBOXES`` gives
every instance the port widths of the first, and ``gate-check`` with ``PART``
fails on any port width warning.

Measured with ``make gate-check`` and ``make gate-smoke`` with
``PART=<netlist>``, the tbr_irc parts with
``GATE_TEST="smoke irc_interferer"`` (cells without macros and black boxes,
``+no_reset`` giving the cycles with a control output unknown, top level
giving the cycles of each test):

==================  ==============================================  =======  =====  =============  ==========
Netlist             Instance                                        Cells    Check  ``+no_reset``  Top level
==================  ==============================================  =======  =====  =============  ==========
``tbr_irc``         Unit module, factor and multipliers as boxes     45,747   pass   fail, all      736, 1,734
``tbr_irc_factor``  ``u_factor``, steps and scaling as boxes        28,945   pass   fail, all      736, 1,734
``tbr_irc_step``    ``u_factor.g_step[0].u_step``, ``STEP=0``       19,018   pass   fail, 0 to 10  736, 1,734
``tbr_irc_lane``    ``u_factor.g_step[0].u_step.g_lane[0].u_lane``  78,591   pass   fail, 0 to 3   736, 1,734
``tbr_irc_scale``   ``u_factor.u_scale``                            229,872  pass   fail, 0 to 15  736, 1,734
``tbr_irc_apply``   ``u_group_apply``, ``SIDE_W=2``                 158,173  pass   fail, 0 to 1   736, 1,734
``tbr_qr``          Unit module, scale, steps and output as boxes    1,611    pass   fail, all      736
``tbr_qr_scale``    ``u_scale``                                     55,626   pass   fail, all      736
``tbr_qr_step``     ``g_step[0].g_first.u_step``, ``STEP=0``        2,454    pass   fail, all      736
``tbr_qr_pivot``    ``g_step[0].g_first.u_step.u_pivot``            26,692   pass   fail, all      736
``tbr_qr_cordic``   ``g_stage[44]`` of the first step, as laid out  5,053    pass   no check       736
``tbr_qr_out``      ``u_out``                                       35,731   pass   fail           736
==================  ==============================================  =======  =====  =============  ==========

The shells add 18 macros (tbr_irc) and 9 (tbr_qr), and ``tbr_qr_pivot`` adds
6. The ``tbr_qr_out`` runs are of the part with its side value registered.
The step netlists keep their lanes, or their pivot and CORDIC stages, as
black boxes. ``tbr_irc_apply`` is the group multiplier, whose side field is 2
bits against 212 on the RE path. The ``tbr_irc`` and ``tbr_irc_apply`` rows
are of the RTL at commit 7b76ece, where a clamped whitened sample marks the
RE saturated. The other rows are of the release RTL, whose modules in these
netlists are unchanged, or of an earlier text with the same logic for
``tbr_qr_scale`` and ``tbr_qr_pivot``. The netlists that carry the job
sideband (``tbr_irc``, ``tbr_irc_factor``, ``tbr_qr``, ``tbr_qr_scale`` and
``tbr_qr_out``) have since lost its 3-bit abort epoch and were not simulated
again. The top-level testbench reads the pivot flag from the top level's net,
because a small-build netlist of tbr_irc declares its ``o_pivot_flag`` as a
single bit.
``irc_interferer`` compares 96 output beats against 4 for ``smoke``, and
covers the group multiplier, the column issue and the whitened values. A
tbr_irc testbench build took 5 to 31 minutes and up to 6.2 GB (``tbr_irc_scale``),
and a tbr_qr build 1.5 minutes and 2.6 GB, on a shared machine with a warm
compiler cache.

The reset check cannot fail on ``tbr_qr_cordic``, so its ``+no_reset`` run
is no check and is not counted. The stage has no reset on
its data path and loads its valid from ``i_valid`` at each edge, and the
testbench holds ``i_valid`` low during reset, so the output valid is known
from the first edge with or without reset.

Not run
-------

- ``make synth`` on a machine that runs nothing else, and its CPU time.
- ``make pnr`` without ``UNIT``, and ``make pnr-parts``, as one target. Each
  unit and part was laid out with its own ``make pnr UNIT=<unit>``.
- ``make pnr-shell`` on tbr_rot and tbr_srch.
- Gate-level simulation of the whole small build, and of tbr_irc and tbr_qr as
  whole netlists.
- Gate-level runs of steps 1 and 2 of the tbr_irc factor and its other five
  lanes, of its RE multiplier (``u_re_apply``), of the last step of tbr_qr and
  of its other 113 CORDIC stages. These stay at RTL level in all runs.
- Gate-level runs of tbr_rot and of the tbr_irc and tbr_qr netlists on this
  RTL, and ``abort`` on any of them.
