Whitening unit
==============

tbr_irc sits between tbr_ing and tbr_qr. When a job has irc=1 it factors
each group's noise covariance C = L L^H and multiplies the group's channel
estimate and every RE's received vector by a lower-triangular matrix W, so
that the noise seen by tbr_qr is white with a variance equal to the mean of
C's diagonal. That level is passed on as the group's sigma squared, so tbr_qr
sees the same formats in both modes: s16 H and a u32 sigma squared in units
of the squared input LSB. When a job has irc=0 the unit passes H, sigma
squared and the REs on unchanged.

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
``o_re``           out  ``re_rec_t``                  Whitened received samples
``o_pivot_flag``   out  ``[NUM_CARRIERS]``             One-cycle pulse per group that loaded
                                                       the pivot floor, by carrier
=================  ===  =============================  ===========================================

Streams
-------

Groups and REs arrive on separate streams and leave on separate streams.
Every group enters the factor pipeline and a record store of 32 groups
(``tbr_ram_1r1w``) in the same cycle, whatever its mode, and ``o_grp_ready``
is high when both can take it. The pipeline has a fixed depth of 92 stages and
takes a new group every cycle. When a group's factor and its stored record are
both at the head, they are combined:

* An irc=0 group leaves unchanged as soon as no irc=1 group is ahead of it in
  the H multiplier.
* An irc=1 group sends its H columns through a vector multiplier, one column a
  cycle, and leaves with the whitened H once the last column is back. A new
  irc=1 group can start every ``MAX_LAYERS + 1`` cycles (5 in the large build),
  which is faster than the five input beats such a group takes.

Either way the group pushes its factor (W, or a mark that the group is irc=0)
into a factor FIFO of four entries for the RE side.

Every RE record is written into the RE wait buffer, a FIFO of 64 records held
in ``tbr_ram_1r1w``. The head of the buffer is released under the pairing rule
of the design note:

* An RE with ``grp_first`` set and ``erased`` clear pops the next factor. It
  waits while the factor FIFO is empty.
* Any other non-erased RE uses the factor popped last.
* An erased RE uses no factor and passes unchanged.

An RE of an irc=1 job is multiplied by its factor, and every other RE passes
unchanged. Records of one carrier therefore stay in order on both streams,
and so do records of different carriers, because the unit never reorders.

The RE path sustains one RE a cycle. The wait buffer must hold the REs that
arrive during one group latency, which at 0.5 RE a cycle is about half the
pipeline depth. When it fills, ``o_re_ready`` falls and tbr_ing waits.

Both outputs come from two-entry FIFOs, which hold the record stable while
valid is high and ready is low. A full output stalls the stage behind it and
never drops a record. Neither input is ready while ``i_rst_n`` is low, and
reset empties every buffer and pipeline of the unit.

Level and normalization
-----------------------

All arithmetic below is on integers. ``floor`` rounds towards minus infinity,
``>>`` is a shift with floor, and ``sat16`` clamps to -32768 to 32767. The
receive antennas used are R = rx (2 to 4). Covariance entries and H rows
beyond R are ignored and passed on unchanged. The diagonal entries are d_i
(u32) and the upper off-diagonal entries b_ij (i < j, complex, s32 parts).

1. ``S = d_0 + ... + d_(R-1)``, unsigned, 34 bits.
2. If S is zero the group is degenerate. W is the identity (1024 on the
   diagonal, zero elsewhere), sigma squared out is zero, and the pivot flag
   pulses. The steps below are skipped.
3. ``E = floor(log2 S)`` and ``sh = E - 15`` (from -15 to 18). A value x is
   normalized as ``x >> sh`` when sh >= 0 and ``x << -sh`` otherwise.
4. ``S_n`` = normalized S, which lies in [2^15, 2^16). Normalized diagonal
   ``a_i`` (u16, it always fits) and off-diagonal ``sat16`` of the normalized
   real and imaginary parts of b_ij.
5. Level: ``lam_n = (S_n * K_R) >> 16`` with K_2 = 32768, K_3 = 21846 and
   K_4 = 16384. Sigma squared out is ``min(lam_n << sh, 2^32 - 1)`` when
   sh >= 0 and ``lam_n >> -sh`` otherwise.
6. ``q = RECIP(S_n)``, about 2^31 / S_n (see below).
7. Unit-mean covariance in Q.14: ``c_ii = min((R * a_i * q) >> 17, 65535)``
   (u16) and ``c_ij = sat16((R * b_ij * q) >> 17)`` for each part of i < j.
   The lower entries are the conjugates, ``c_ji = (re c_ij, -im c_ij)``, and
   the negation is done in the 32-bit domain of the next step, so it never
   saturates.

W does not depend on the exponent, because normalization scales C and the
level alike.

Cholesky factor
---------------

The factor L of the unit-mean covariance is kept as reciprocal pivots r_j
(Q.10, u15) and off-diagonal entries l_ij (Q.14, s16 parts). For j = 0 to
R - 1, in order:

1. Pivot in Q.28: ``P_j = (c_jj << 14) - sum over k < j of (re l_jk^2 +
   im l_jk^2)``, signed 34 bits. The sum is exact and never wraps, so a
   covariance that is not positive definite gives a negative pivot.
2. When ``P_j < 2^18`` (a pivot below 2^-10 of the level, zero or negative
   included) P_j is set to 2^18 and the group's pivot flag is set.
3. ``r_j = RSQRT(P_j)``, about 2^24 / sqrt(P_j).
4. For each i > j, complex: ``A_ij = (c_ij << 14) - sum over k < j of l_ik
   conj(l_jk)``, signed 34 bits per part and exact, then ``a = sat16((A_ij +
   2^13) >> 14)`` and ``l_ij = sat16((a * r_j + 2^9) >> 10)`` per part.

Every product here is exact, and the sums are formed in full before any
rounding, so their order does not matter.

Whitening matrix
----------------

W = L^-1 in Q.10 with s16 parts, column by column:

* ``W_jj = r_j`` (real).
* For i > j: ``t = sat16((sum over k = j to i-1 of l_ik W_kj + 2^13) >>
  14)`` per part, where l_ik W_kj is a full complex product, and then
  ``W_ij = sat16(-((r_i * t + 2^9) >> 10))`` per part.

The entries above the diagonal are zero. For an irc=1 job each whitened
vector is ``x'_i = sat16((sum over j <= i of W_ij x_j + 2^9) >> 10)`` per
part, for i < R, with full complex products. This applies to every RE's
samples y and to every column of H (all four layer columns). An irc=1 group
record leaves with the whitened H, sigma squared out from step 5 and its
covariance unchanged.

The pivot flag pulses ``o_pivot_flag[carrier]`` once for a group when any of
its R pivots was floored, or when the group is degenerate. An irc=0 group
never pulses it.

Reciprocal and reciprocal square root
-------------------------------------

Both come from a seed table and one Newton step. The tables are

* ``TR[i] = round(2^23 / (2i + 1))`` for i = 64 to 127,
* ``TS[i] = round(2^19 / sqrt(2i + 1))`` for i = 32 to 127,

where no entry lies on a rounding tie.

``RECIP(x)`` for x in [2^15, 2^16):

1. ``y0 = TR[x >> 9]``
2. ``t = x * y0`` (u32), ``e = (2^32 - t) >> 16``
3. ``RECIP = min((y0 * e) >> 15, 65535)``

``RSQRT(P)`` for P in [2^18, 2^31):

1. ``k = floor(floor(log2 P) / 2) - 7`` (2 to 8) and ``m = P >> 2k``, which
   lies in [2^14, 2^16)
2. ``y0 = TS[m >> 9]``
3. ``s = (y0 * y0) >> 16``, ``t = (m * s) >> 14``, ``e = 3 * 2^16 - t``
4. ``y1 = (y0 * e) >> 17``
5. ``RSQRT = min(y1 >> (k - 1), 32767)``

Precision
---------

The unit-mean covariance has 14 fraction bits, and the pivot floor is 2^-10
of the level. Against the same integers in floating point, W C W^H stays
within a few 10^-3 of the level times the identity for covariances without a
strong interferer. With an interferer 20 dB or more above the noise the small
pivots lose relative precision, and the interference is suppressed only
partly. A pivot below the floor is loaded with it, so the affected direction
is whitened as if the noise there were 30 dB below the level.

Pipeline
--------

Each stage holds one multiply of at most 16 x 18 bits or one add of at most
36 bits, in parallel over the entries of the matrix. The factor pipeline has
11 stages for the level, the reciprocal and the unit-mean covariance, 15 for
each Cholesky column (products, three adder levels, pivot and floor, seven
for the reciprocal square root, then the products and rounding of l) and 7
for each row of W. The multiplication by R is one add (R = 3) or a shift.

The vector multiplier has five stages: 40 real products, complex terms, two
adder levels and the rounding. One instance serves the REs at one a cycle and
a second one the H columns. The RE path advances unless its output FIFO is
full, and the factor pipeline advances unless its own two-entry output FIFO is
full.

Groups take about 100 cycles from input to output in both modes, and REs
wait in the buffer for their group's factor for about as long. Many registers
of the factor pipeline hold values that later stages no longer read, and
synthesis removes them. The live values of the groups in flight still make
the pipeline the largest part of the unit. Because irc=1 groups arrive at
most every five cycles, each stage could be shared over four cycles to cut
its size.

Verification
------------

tbr_irc has no unit testbench in the project and is covered by the top-level
tests. During design it was compared record by record with the reference
model in both builds, over about 1,400 groups (1,000 of them irc=1, with
positive definite, indefinite, zero and interferer-dominated covariances) and
5,000 REs with random stalls, and it matched bit for bit, pivot flags
included.
