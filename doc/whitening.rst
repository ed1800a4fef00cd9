Whitening unit
==============

tbr_irc sits between tbr_ing and tbr_qr. When a job has irc=1 it turns each
group's noise covariance C into a lower-triangular whitening matrix W with
W C W^H = kappa^2 I, where kappa is a power of two chosen per group, and
multiplies the group's channel estimate and every RE's received vector by W.
The noise seen by tbr_qr is then white with variance kappa^2, which is passed
on as the group's sigma squared. tbr_qr therefore sees the same formats in
both modes: s16 H and a u32 sigma squared in units of the squared input LSB.
When a job has irc=0 the unit passes H, sigma squared and the REs on
unchanged.

W is found without a square root or a division on the serial path. We
eliminate the normalized covariance column by column with integer row
operations that scale rows instead of dividing them, apply the same
operations to the identity, and normalize each row of the result once at the
end with a reciprocal square root. The covariance is brought to a per-group
block-floating scale first, so every covariance level in the input range is
handled with the same precision.

Ports
-----

=================  ===  =============================  ===========================================
Port               Dir  Type                           Description
=================  ===  =============================  ===========================================
``i_clk``          in   logic                          Clock
``i_rst_n``        in   logic                          Synchronous reset, active low
``i_grp_valid``    in   logic                          A group record is offered by tbr_ing
``o_grp_ready``    out  logic                          The group record is taken
``i_grp``          in   ``grp_rec_t``                  H, covariance and sigma squared
``i_re_valid``     in   logic                          An RE record is offered by tbr_ing
``o_re_ready``     out  logic                          The RE record is taken
``i_re``           in   ``re_rec_t``                   Received samples of one RE
``o_grp_valid``    out  logic                          A group record is offered to tbr_qr
``i_grp_ready``    in   logic                          tbr_qr takes the group record
``o_grp``          out  ``grp_rec_t``                  Whitened H and its sigma squared
``o_re_valid``     out  logic                          An RE record is offered to tbr_rot
``i_re_ready``     in   logic                          tbr_rot takes the RE record
``o_re``           out  ``re_rec_t``                   Whitened received samples
``o_pivot_flag``   out  ``[NUM_CARRIERS]``             One-cycle pulse per group that loaded
                                                       the pivot floor, by carrier
=================  ===  =============================  ===========================================

Streams
-------

Groups and REs arrive on separate streams and leave on separate streams.
Every group enters the factor pipeline and a record store (``tbr_ram_1r1w``)
in the same cycle, whatever its mode, and ``o_grp_ready`` is high when both
can take it. The factor pipeline accepts a group at most once in 8 cycles
in which it advances (see Pipeline). When a group's factor and its stored
record are both at the head, they are combined:

* An irc=0 group leaves unchanged as soon as no irc=1 group is ahead of it in
  the H multiplier.
* An irc=1 group sends its H columns through a vector multiplier, one column a
  cycle, and leaves with the whitened H once the last column is back.

Either way the group pushes its factor (W, or a mark that the group is not
whitened) into a factor FIFO for the RE side.

Every RE record is written into the RE wait buffer, a FIFO held in
``tbr_ram_1r1w``. The head of the buffer is released under the pairing rule
of the design note:

* An RE with ``grp_first`` set and ``erased`` clear pops the next factor and
  the group's clamp flag (see Saturation). It waits until both are there.
* Any other non-erased RE uses the factor popped last.
* An erased RE uses no factor and passes unchanged.

An RE of an irc=1 job is multiplied by its factor, and every other RE passes
unchanged. The unit never reorders, so records of one carrier stay in order
on both streams, and so do records of different carriers.

The RE path sustains one RE a cycle. The wait buffer holds the REs that
arrive during one group latency. When it fills, ``o_re_ready`` falls and
tbr_ing waits.

Both outputs come from two-entry FIFOs, which hold the record stable while
valid is high and ready is low. A full output stalls the stage behind it and
never drops a record. Neither input is ready while ``i_rst_n`` is low, and
reset empties every buffer and pipeline of the unit.

Number formats
--------------

All arithmetic is on integers. ``>>`` is an arithmetic shift right (floor),
``bitlen(x)`` is the number of bits of a non-negative x (0 for 0, so
``floor(log2 x) = bitlen(x) - 1``), ``rnd(x, n) = (x + 2^(n-1)) >> n``,
``clampA(x)`` clamps to -(2^30 - 1) to 2^30 - 1 and ``sat16(x)`` clamps to
-32768 to 32767. Complex values have their real and imaginary parts
rounded, shifted and clamped separately. Every product is exact, and every
sum is formed in full before it is shifted.

==========================  =================  =======================================
Quantity                    Format             Meaning
==========================  =================  =======================================
Normalized covariance A     s31 parts          C times 4^-t, largest diagonal entry
                                               in [2^28, 2^30)
Pivot p_j                   u30                Diagonal of A when row j is eliminated
Row transform E             s31 parts          2^20 on the diagonal at the start
Row scale r_i               u16                About 2^31 / sqrt(m_i)
Whitening matrix W          s16 parts, Q.15    Largest part of magnitude in [2^14, 2^15)
Whitened H and y            s16 parts          Input LSB, noise variance kappa^2
sigma squared out           u32                kappa^2 = 4^q squared input LSB
==========================  =================  =======================================

Algorithm
---------

R is the job's ``rx`` (2 to 4). Indices i, j and k run from 0 to R - 1, and
covariance entries with a row or column at or above R are ignored. The
diagonal entries are d_i (u32) and the upper off-diagonal entries b_ij
(i < j, s32 parts) as ``cov_t`` holds them.

Normalization
~~~~~~~~~~~~~

1. ``M`` is the largest d_i. If M is zero the group is degenerate, as
   described below, and the steps that follow are skipped.
2. ``z = bitlen(M) - 1`` (0 to 31) and ``t = floor((z - 28) / 2)``, from -14
   to 1. A value x is normalized as ``x >> 2t`` when t >= 0 and as
   ``x * 4^-t`` otherwise.
3. The diagonal of A is ``A_ii`` = normalized d_i, real. Below the diagonal
   (i > j), A_ij is the conjugate of b_ji. Its real part is
   ``clampA(n_re)`` and its imaginary part ``clampA(-n_im)``, where n_re and
   n_im are the normalized real and imaginary parts of b_ji. Note that the
   imaginary part is normalized before it is negated. A is Hermitian, and
   only its lower triangle is kept.
4. The group's noise level is its smallest normalized diagonal entry
   ``m = min A_ii``, and the pivot floor is ``phi = max(m >> 20, 1)``.
5. E starts as ``E_ii = 2^20`` on the diagonal and zero elsewhere.

The largest diagonal entry of A lies in [2^28, 2^30), and every other
diagonal entry is smaller, so the diagonal needs no clamp.

Elimination
~~~~~~~~~~~

For j = 0 to R - 1, in order:

1. ``p_j = A_jj``. When ``p_j < phi`` (zero and negative included) it is set
   to phi and the group's pivot flag is set.
2. When j = R - 1 the elimination ends.
3. ``s_j = bitlen(p_j)`` (1 to 30).
4. For every row i with j < i < R:

   * ``A_ik = clampA((p_j * A_ik - A_ij * conj(A_kj)) >> s_j)`` for
     j < k <= i,
   * ``E_ik = clampA((p_j * E_ik - A_ij * E_jk) >> s_j)`` for k <= j and for
     k = i.

All updates of step j read the values from before step j. Neither A_ij
(column j) nor row j of E changes in step j, and the imaginary part of A_ii
stays zero. The two products of an update and their difference fit in 64
bits.

Row j of E is final after step j - 1. The factor ``p_j / 2^s_j`` lies in
[1/2, 1), so E_ii falls from 2^20 to no less than 2^17, and the trailing part
of A keeps its scale. Setting p_j to phi loads the diagonal of the
remaining covariance by the difference, so the rest of the elimination whitens
that loaded covariance.

Whitening matrix
~~~~~~~~~~~~~~~~

In exact arithmetic E C E^H is diagonal, with entry i equal to
``4^t 2^20 p_i E_ii``. Each row of E is therefore scaled by the reciprocal
square root of ``p_i E_ii``, and the whole matrix by a power of two that puts
its largest part at the top of the s16 range.

1. ``P_i = p_i * E_ii`` (below 2^50), ``e_i = floor((bitlen(P_i) - 1) / 2)``
   and ``m_i = P_i >> (2 e_i - 30)`` when 2 e_i >= 30, else
   ``P_i << (30 - 2 e_i)``. m_i lies in [2^30, 2^32).
2. ``r_i = RSQRT(m_i >> 16)``.
3. ``e_min`` is the smallest e_i and ``V_ik = (E_ik * r_i) >> (e_i - e_min)``
   for k <= i.
4. ``b = bitlen`` of the bitwise OR of the magnitudes of the real and
   imaginary parts of every V_ik (k <= i < R), and ``h = b - 15``. b is at
   least 32, so h is positive.
5. ``W_ik = sat16(rnd(V_ik, h))`` for k <= i. W_ii is real. W is zero above
   the diagonal and in rows and columns at or above R.
6. ``q = t + 26 + e_min - b``. Sigma squared out is 0 when q < 0,
   ``2^32 - 1`` when q >= 16 and ``4^q`` otherwise.

W then approximates 2^15 kappa L^-1 with kappa = 2^q, where C = L L^H is the
Cholesky factorization of the received covariance.

Whitening
~~~~~~~~~

For an irc=1 group that is not degenerate, each whitened vector is

``x'_i = sat16(rnd(sum over k <= i of W_ik x_k, 15))`` for i < R,

with full complex products, and ``x'_i = x_i`` for i >= R. This applies to
every non-erased RE's samples y and to every column of H (all four layer
columns). The group record leaves with the whitened H, sigma squared out and
its covariance unchanged.

Saturation
~~~~~~~~~~

A part that sat16 clamps in the whitening marks REs as saturated, on top of
the flag that tbr_ing sets:

* An RE is saturated when a part of x'_i (i < R) of its whitened y is
  clamped.
* Every RE of a group is saturated when a part of x'_i (i < R) of one of the
  group's first ``layers`` whitened H columns is clamped. The other columns
  are whitened as well, but a clamp there marks nothing.
* An erased RE is never saturated, and a group that is not whitened (irc=0 or
  degenerate) adds no flag.

The clamp is detected in the rounding stage of the vector multiplier
(``o_clip`` of ``tbr_irc_apply``). On the H side the flags of the used
columns are OR-ed while the columns are collected, and the result is pushed
into a clamp FIFO when the group record enters its output FIFO. An irc=0
group pushes a clear flag when it leaves, so the clamp FIFO holds the groups
in the order of the factor FIFO. The group's first non-erased RE pops the
flag with the factor, and the flag is kept for the group's other REs as the
factor is. It is OR-ed into ``pos.sat`` of every non-erased RE as the RE
enters the RE multiplier, and the RE's own y clamp is OR-ed in as it leaves.

Degenerate groups and the pivot flag
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A degenerate group (M = 0) is not whitened. Its H and its REs pass
unchanged, and its sigma squared out is 0, which tbr_qr clamps to its floor.

``o_pivot_flag[carrier]`` pulses once for an irc=1 group when one of its R
pivots was set to phi or when the group is degenerate. An irc=0 group never
pulses it. The pulse comes in the cycle after the group's factor is combined
with its stored record, so it can follow the cycle the group was taken by
any number of cycles while the group output stalls.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

RSQRT(x) for x in [2^14, 2^16) comes from a seed table and one Newton step.
The table is ``TS[i] = round(2^19 / sqrt(2i + 1))`` for i = 32 to 127, where
no entry lies on a rounding tie.

1. ``y0 = TS[x >> 9]``
2. ``s = (y0 * y0) >> 16``, ``u = (x * s) >> 14``, ``v = 3 * 2^16 - u``
3. ``y1 = (y0 * v) >> 17``
4. ``RSQRT = min(y1, 65535)``

RSQRT(x) is within 2^-13 of 2^23 / sqrt(x), relative.

Precision
---------

We compare the unit with floating-point whitening of the same integer
inputs: ``x_ref = 2^q L^-1 x`` in double precision, where L is the Cholesky
factor of the received covariance (R x R, as integers) and q is the unit's
own. The bound applies to a covariance that is positive definite and whose
pivots are not floored. With ``delta`` the smallest diagonal entry of L
squared and M the largest diagonal entry of C, every part of every whitened
H column and y that is not saturated in the reference meets

``|x' - x_ref| <= 1 + 2^-9 g S``, with ``g = max(1, 2^-17 M / delta)``

where S is the sum of the magnitudes of the real and imaginary parts of the
input vector over the first R antennas. Over interference-to-noise ratios of
0 to 40 dB, g is 1 unless the noise is below a few squared LSB, where the
integer covariance itself is close to singular.

The choice of q is checked on the same groups. The largest part of
``2^(15+q) L^-1`` in floating point lies in [2^14 - 16, 2^15 + 16], which is
the range of the largest part of W widened by the error of the factor.

Pipeline
--------

The factor takes a group at most once every 8 cycles, the rate of tbr_qr,
and shares its multipliers over those cycles. It is one fixed-latency
pipeline that advances as a whole and stops only while its two-entry output
FIFO is full and a result is due. The spacing of groups is counted in cycles
in which the pipeline advances:

* ``o_grp_ready`` is low in every cycle in which the pipeline stands still,
* after the factor takes a group, ``o_grp_ready`` stays low for the next 7
  cycles in which the pipeline advances.

Two groups are therefore at least 8 stages apart however the stops fall,
which the shared lanes of each step need.

==============  ======  ===========================================================
Part            Cycles  Work
==============  ======  ===========================================================
Front           4       Used entries, largest and smallest diagonal, t,
                        normalization and the floor
Step 0          15      12 updates on two lanes in 6 cycles
Step 1          14      9 updates on two lanes in 5 cycles
Step 2          12      5 updates on two lanes in 3 cycles
Row scaling     20      P_i, e_i, RSQRT, V, b, q and W
==============  ======  ===========================================================

Each elimination step (``tbr_irc_step``) floors its pivot as the group
arrives and keeps the entries its updates read in one of two banks. The two
banks alternate between groups, so a group's unchanged rows are still in
place when its last update leaves the lanes 9 cycles later. Update n of a
step goes to lane n mod 2 in cycle n / 2. The order is row by row: covariance
columns j+1 to i, then row transform columns 0 to j, then the row transform
diagonal.

A lane (``tbr_irc_lane``) computes one update in 8 stages: operand registers,
24 partial products of 16 x 16 bits (each 31-bit operand split into a signed
high half and a 15-bit low half), four stages of sums split at 15-bit
boundaries, so that no add is wider than 36 bits, and a last stage that
shifts by s_j and clamps. The real and the imaginary part of an update each
run through a module of their own (``tbr_irc_lane_half``), which holds its
own operand registers and shift delay, and the lane keeps only the valid and
update pipeline.

The row scaling (``tbr_irc_scale``) keeps the transform in one of two banks
while it forms the row scales, and reads it back only for V. Its arithmetic
is placed in two modules:

- ``tbr_irc_scale_root``, one per row, forms P_i, e_i, the mantissa and the
  reciprocal square root up to the last Newton product (stages 0 to 11).
- ``tbr_irc_scale_entry``, one per entry of the lower triangle, holds the
  entry's part of the banks and forms its own copy of r_i, then V_ik with its
  alignment and magnitude, and W_ik (stages 12 to 19).

The smallest row exponent, b, q and sigma squared stay in
``tbr_irc_scale``. The lane and the row scaling are cut this way so that the
factor pipeline can be laid out by parts.

The multipliers are 144 in the six lanes, 28 in the row scales, 40 in V, and
40 each in the H and RE vector multipliers. The H multiplier is busy for
MAX_LAYERS of every 8 cycles and the lanes for 3 to 6.

The vector multiplier has six stages: operand registers, 40 real products,
complex terms, two adder levels and the rounding. The first five stages of
each output row are a module of their own (``tbr_irc_apply_row``), so that
the widest row can be laid out alone, while the rounding and the values
carried alongside stay in ``tbr_irc_apply``. The row registers its operands
before the products because its inputs come through the column select of the
H side and the factor FIFO and factor select of the RE side. One instance
serves the REs at one a cycle and a second one the H columns, one column a
cycle. Each stops as a whole while a result is due and its output FIFO is
full. A group's latency from the cycle it is taken to the cycle its record is
first offered is 77 cycles in the large build and 75 in the small build,
within the unit's share of 96 cycles of the latency budget. REs wait in the
wait buffer (64 records) for their group's factor and clamp flag. The flag of
an irc=1 group is known once its last H column is back, 10 cycles after the
group is combined in the large build and 8 in the small build, so its first RE
leaves the wait buffer no earlier than the cycle in which the group record is
first offered.

Verification
------------

``make test-irc`` runs the unit bench (``dv/irc``) in both builds. It drives
groups and REs with random gaps and output stalls, a reset in mid-traffic and
traffic from the first cycle after it, and checks every group and RE against
floating-point whitening written independently in C, to the bound of the
precision section:

* one interferer at 0 to 40 dB in 5 dB steps, at line rate and with irc=0
  and irc=1 groups alternating,
* two interferers, a rank-one covariance whose second pivot is zero, an all
  zero covariance, an indefinite one, a noise of a few squared LSB and a plain
  diagonal one,
* covariance levels from 1 to 2^30 squared LSB, and samples from the group's
  channel and noise or at random full scale down to 2^-15 of it.

It also checks that q puts the largest part of W where the precision section
says, that every pivot flag belongs to a group and is raised where the float
factor shows a pivot far below the floor and not where it shows one far above,
and that irc=0 groups, erased REs and degenerate groups pass unchanged. With
``IRC_MODEL=1`` it compares every group, flag and RE bit for bit with the
reference model's tbr_irc functions.

Review cases
~~~~~~~~~~~~

The cases W1 to W6 of the whitening review (design review, Review of the
whitening rework) run as directed cases of the same bench, one make target
each, in both builds with seed 1. W5 needs the interrupt and runs as the
top-level test ``irc_abort_pivot``. Each unit case applies every check
above, compares every group, flag and RE bit for bit with the reference
model, and adds its own check:

===============  ==================================  ===========================================
Target           Stimulus                            Added check
===============  ==================================  ===========================================
``test-irc-w1``  24 rounds of 24 groups with one     A group is taken at least 8 advancing cycles
                 interferer. The first 8 rounds      after the last and never while the factor
                 offer a group every 8 cycles into   stands still, and the factor stops at least
                 a held group output, the others     once one advancing cycle after a group with
                 add input gaps and 90% output       the next group offered
                 stalls
``test-irc-w2``  The review's W2 covariance, with    None. The precision bound applies at g = 1
                 its RE as y and as H column 0
``test-irc-w3``  The review's W3 covariance. One     An RE is flagged as saturated when float
                 group has y = (-20,000, 20,000),    whitening with the model's q takes a part of
                 the other has that vector as H      its y, or of a used H column of its group,
                 column 0                            beyond the s16 range
``test-irc-w4``  The review's W4 covariance          The pivot flag equals the floor rule of the
                                                     Algorithm section applied to the exact
                                                     Cholesky pivots of A
``test-irc-w6``  The review's W6 covariance          None. The check of q applies
===============  ==================================  ===========================================

Results
~~~~~~~

Measured with ``make test-irc`` (seeds 1 and 2) in Verilator 5.052 with
assertions on. Each run checks 1,250 groups and about 5,000 REs, and every
group, flag and RE matched the reference model's tbr_irc functions bit for
bit in both builds. The bench's float check of an RE lets a clamp set the
saturation flag but never clear it. Seeds 3 to 8 have not been run since REs
are marked on a clamp.

=============================================  ===============  ===============
Figure                                         Large build      Small build
=============================================  ===============  ===============
Group latency, taken to offered                77 cycles        75 cycles
RE output at line rate (4 REs every 8 cycles)  0.501 RE/cycle   0.501 RE/cycle
Worst whitened H error, against its bound      0.49             0.49
Worst whitened y error, against its bound      0.49             0.49
Largest W part implied by q                    16384 to 32768   16389 to 32768
=============================================  ===============  ===============

The review cases gave the same outcome in both builds, and every group, flag
and RE of them matched the reference model bit for bit. W1 holds, because
the spacing rule of the Pipeline section is the one the RTL implements. W3
passes, because the unit now marks clamped REs. W2, W4 and W6 fail as the
review predicted and stand in the known-issues list with their make
targets.

===============  ========  ==================================================================
Target           Outcome   Seen
===============  ========  ==================================================================
``test-irc-w1``  passes    576 groups, no group taken early. The factor stopped one advancing
                           cycle after a group 70 times (large) and 73 times (small), 51 and
                           46 of them with the next group offered, and 16 and 17 times 2 to
                           8 advancing cycles after a group
``test-irc-w2``  fails     Whitened y and H column 0 are 164.0 LSB off where the bound
                           allows 136.2 (1.205 of it)
``test-irc-w3``  passes    The 3 REs whose float whitening clips are flagged as saturated
``test-irc-w4``  fails     Pivot flag raised on both groups, where the floor rule on the
                           exact pivots raises none
``test-irc-w6``  fails     Largest part of 2^17 L^-1 is 16,363.4, below the 16,368 that the
                           check of q allows, with the whitened H at 0.055 of its bound
===============  ========  ==================================================================

The top-level test ``irc_abort_pivot`` (both builds) sends one irc=1 job of
two groups whose covariance has the row and column of antenna 0 cleared, so
both groups load the pivot floor. It aborts carrier 0 as soon as the
packet's TLAST is accepted and clears causes 5 and 6 once ``ABORT`` reads 0.
The model raised cause 5 as the groups arrived, before the abort, so its
cause 5 stays clear after the clear. In both builds ``ABORT`` read 0 in cycle
49, tbr_irc pulsed the flag in cycles 106 and 114, and cause 5 read set. The
test fails and stands in the known-issues list. No RE of the aborted job
leaves the block, so no data is corrupted. The test runs in ``make test``
in both builds.
