QR and rotation units
=====================

tbr_qr turns each channel group into a noise-normalized upper-triangular
problem. It takes the group's H and sigma squared, forms the augmented matrix
[H; sigma I] in lattice units, and reduces it with a sorted Givens QR built
from CORDIC stages. It emits R scaled by c_M / sigma, the rotation
G = Q1^H / sigma, the column permutation and the rank flags. tbr_rot multiplies
every RE's received vector by its group's G and hands the RE on with its
group's R.

Both units are fixed point throughout, and the reference model must match
them bit for bit. Every integer step is therefore given below. Unless stated
otherwise, ``>>>`` is an arithmetic right shift of a two's complement value
(floor), ``rnd(x, n)`` is ``(x + 2^(n-1)) >>> n`` (round half up), and
``sat16(x)`` clamps x to [-32768, 32767].

Ports
-----

===============  ===  ==============  ==========================================
Port             Dir  Type            Description
===============  ===  ==============  ==========================================
``i_grp_valid``  in   logic           A group is offered by tbr_irc
``o_grp_ready``  out  logic           tbr_qr takes the group
``i_grp``        in   ``grp_rec_t``   H, sigma squared and the job sideband
``o_qr_valid``   out  logic           A decomposition is offered to tbr_rot
``i_qr_ready``   in   logic           tbr_rot takes the decomposition
``o_qr``         out  ``qr_rec_t``    R, G, shift e, permutation and rank flags
``i_re_valid``   in   logic           An RE is offered by tbr_irc (tbr_rot)
``o_re_ready``   out  logic           tbr_rot takes the RE
``i_re``         in   ``re_rec_t``    Received samples of one RE
``o_lat_valid``  out  logic           An RE in lattice form is offered
``i_lat_ready``  in   logic           tbr_disp takes it
``o_lat``        out  ``lat_rec_t``   y-hat with the group's R, perm and rank
===============  ===  ==============  ==========================================

Both units also have ``i_clk`` and ``i_rst_n``. Every handshake follows the
rule of the design note: a record moves when valid and ready are both high,
and an offered record is held stable until it moves.

Rates and latency
-----------------

tbr_qr accepts a group at most once every 8 cycles and, when it is fed that
fast and its output is taken, it accepts one every 8 cycles with no cycle lost
between groups, symbols or jobs. Its datapath never stalls. A group that has
been taken runs through the pipeline at a fixed latency into a 64-entry
output buffer, and admission is by credit, so the buffer always has room:

* ``o_grp_ready`` is a flop gated by ``i_rst_n``, so no group is taken in
  reset and one can be taken in the first cycle after it. The flop is high
  in a cycle when no group was taken in the previous 7 cycles and fewer
  than 64 groups have been taken and not yet passed to tbr_rot, counted at
  the start of that cycle.
* Records are offered in the order their groups were taken.

We chose credit admission over a stall. A stall must reach every pipeline
register of the unit in the cycle it is decided, and that enable net set the
worst path of the earlier design. Without it no datapath register has an
enable. The cost is the output buffer, which sits in ``tbr_ram_1r1w``. Its 64
entries hold the groups in flight (the latency over 8, about 38) and still
let tbr_rot hold back about 25 records before admission stops.

The latency from the cycle a group is taken to the cycle its record is first
offered, with an empty output buffer, is 309 cycles in the large build and
161 cycles in the small build (``make test-qr``), inside the unit's budget of
320 cycles.

tbr_rot rotates one RE every 2 cycles in the large build (0.5 RE a cycle) and
one every cycle in the small build, using 8 complex multiply-accumulates a
cycle. Erased REs pass at one a cycle in both builds. These rates hold for as
long as REs wait, their decompositions are there and ``i_lat_ready`` stays
high, and the rate assertions of the unit check them in every test. Its latency
is 9 cycles in the large build and 8 in the small build, from the cycle an RE
is issued to the cycle its record is offered.

While ``i_rst_n`` is low, the readies of both units are low (``o_grp_ready``
of tbr_qr, ``o_qr_ready`` and ``o_re_ready`` of tbr_rot), and both units drop
every record they hold. They take traffic again in the first cycle after
reset.

Number formats
--------------

================================  ===================  =========================
Quantity                          Format               Meaning of one LSB
================================  ===================  =========================
H, received sample                s16                  Input LSB
sigma squared                     u32                  Squared input LSB
Column entry between steps        s25                  2^-(12+b[l]) lattice unit
Column entry inside a step        s25 to s28           as above, see Ranges
Column key                        u54                  2^-26 lattice unit squared
Side value, R and G before gain   s16                  see below
``r_diag``, ``r_off``, y-hat      s16, Q9.6            2^-6 lattice unit
``g`` mantissa                    s16                  see G format
================================  ===================  =========================

A lattice unit is the unit of the noise-normalized problem: an odd-integer
PAM symbol s is received as R s plus noise of unit complex variance.

Per-QAM constants
~~~~~~~~~~~~~~~~~

The job's ``qam`` field selects four constants. CM is round(2^16 c_M),
MC is ``(CM + 8) >> 4`` (c_M in internal units), RTH is round(96 c_M), the
strict rank threshold of r/sigma = 1.5 in Q9.6, and LTH is
round(8 log2(4096 c_M^2) + 10), the offset of the loose rank test. Any qam
value other than 2, 4, 6 or 8 uses the 1024-QAM row.

=====  ===========  =====  ====  ===  ===
qam    c_M          CM     MC    RTH  LTH
=====  ===========  =====  ====  ===  ===
2      1/sqrt(2)    46341  2896  68   98
4      1/sqrt(10)   20724  1295  30   79
6      1/sqrt(42)   10112  632   15   63
8      1/sqrt(170)  5026   314   7    47
10     1/sqrt(682)  2510   157   4    31
=====  ===========  =====  ====  ===  ===

Decomposition
-------------

The decomposition works on a matrix of 8 rows and NCOL = MAX_LAYERS + MAX_RX
columns (8 in the large build, 6 in the small). Columns 0 to MAX_LAYERS-1 are
the data columns, one per original layer. Column MAX_LAYERS + r is the G
column of receive antenna r. Below, L is the job's ``layers``, X its ``rx``
and ML, MR the build's MAX_LAYERS and MAX_RX.

Noise level and scale factor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

1. The noise variance is clamped to a floor of 16, zero included:
   ``s2 = max(sigma2, 16)``.
2. ``z`` is the number of leading zeros of s2 as a 32-bit word (0 to 27) and
   ``e = z >> 1`` (0 to 13). ``m = s2 << 2e`` lies in [2^30, 2^32).
3. The table index is ``i = m >> 24`` (64 to 255) and
   ``T = RSQRT[i]``, where
   ``RSQRT[i] = floor(2^14 / sqrt((i + 0.5) / 256) + 0.5)`` evaluated in IEEE
   double precision (16400 to 32641). T approximates 2^(30-e) / sigma within
   0.4%.
4. ``S = CM * T`` (unsigned, below 2^31) and ``S16 = rnd(S, 16)``. S16
   approximates 2^(30-e) c_M / sigma.
5. Each data column l gets b[l] extra fraction bits, as many as its entries
   allow, so that a weak column keeps its precision next to a strong one.
   ``nh[l]`` is the bit length of the bitwise OR of the magnitudes ``|re|``
   and ``|im|`` of the used entries h[r][l], r < X (with
   ``|-32768| = 32768``), and ``ns`` the bit length of S16. The bit length of
   0 is 0. Then ``b[l] = max(0, min(40 - nh[l] - ns - e, 10, 17 - e))``.
   Because a rotation acts on every column separately, each column can keep
   its own scale.

The table is ``rtl/tbr_qr_rsqrt.sv``, generated by ``rtl/gen/gen_rsqrt.py``.

Initial matrix
~~~~~~~~~~~~~~

Every entry is complex with s28 real and imaginary parts. All entries not set
below are zero.

* Data column l < L, row r < X:
  ``a = clamp(rnd(h[r][l] * S16, 18 - e - b[l]), -(2^22 - 1), 2^22 - 1)``, for
  the real and imaginary parts separately. The product of the s16 sample and
  the unsigned S16 is exact.
* Data column l < L, row MR + l: real part ``MC << b[l]``, imaginary part 0.
* G column ML + r with r < X, row r: real part ``T << 5``, imaginary part 0.

Entries of H with r >= X or l >= L are ignored, so unused antennas and layers
cannot affect the result. In the small build rows 6 and 7 start at zero.

Steps
~~~~~

The decomposition runs ML steps, k = 0 to ML-1. Step k takes a pivot column,
rotates every column with the rotations that reduce the pivot column to its
row 0, and then retires row 0. Every column keeps a side value ``sv[c][k]``
taken from its row 0 at the end of step k.

The initial matrix has NR = MR + ML live rows (8 in the large build, 6 in the
small), and the rows from NR up are zero in every column. Each step retires
one row, so step k works on n = NR - k live rows, rows 0 to n-1 (8, 7, 6 and
5 in the large build, 6 and 5 in the small). Every row from n up is zero in
every column throughout step k. Those rows are neither stored nor rotated.

**Column keys.** At the start of step k every data column c not yet taken as
a pivot gets a key. If c >= L the key is 2^54 - 1. Otherwise, with
``q(x) = clamp(x >>> 9, -32767, 32767)``, the key is
``(sum over the live rows of q(re)^2 + q(im)^2) << 2 (10 - b[c])``. The sum
is exact and stays below 2^34, and the shift brings every column to the
common scale of 2^-26 lattice unit squared, so the key is a u54. The last
step has a single column left and needs no key.

**Pivot.** The pivot p is the data column not yet taken with the smallest
key, the lowest column index on equal keys. ``perm[k] = p``. Unused layers
therefore always come last and in order, so ``perm[k] = k`` for k >= L.

**Rotation.** Every column, the pivot included, is transformed by the same
sequence of operations, each of which reads the pivot column's values at that
point to set its directions. Each live row is first rotated by its own phase
(phase level). Three real levels then combine rows in pairs until only row 0
of the pivot is left. A pair is used only when both its rows are live, and a
live row that is in no used pair of a level sits that level out:

===  ===============================  ==========  ==========  ===============
n    Level 1 pairs                    Level 2     Level 3     Rows sitting out
===  ===============================  ==========  ==========  ===============
8    (0,1) (2,3) (4,5) (6,7)          (0,2)       (0,4)       level 2: 1 3 5 7,
                                      (4,6)                   level 3: 1 2 3 5 6 7
7    (0,1) (2,3) (4,5)                (0,2)       (0,4)       level 1: 6,
                                      (4,6)                   level 2: 1 3 5,
                                                              level 3: 1 2 3 5 6
6    (0,1) (2,3) (4,5)                (0,2)       (0,4)       level 2: 1 3 4 5,
                                                              level 3: 1 2 3 5
5    (0,1) (2,3)                      (0,2)       (0,4)       level 1: 4,
                                                              level 2: 1 3 4,
                                                              level 3: 1 2 3
===  ===============================  ==========  ==========  ===============

This is seven pair rotations at n = 8 (four, two and one) and n - 1 in
general. Each level has 14 micro-rotations, i = 0 to 13.

Every shifted term of a micro-rotation or of a gain factor is rounded half
up, ``rs(x, i) = rnd(x, i)`` for i >= 1 and ``rs(x, 0) = x``. A floor shift
would pull every update towards minus infinity, and over the 56 updates of a
step this bias reaches G on channels whose entries are a few LSBs.

* Phase level, pre-rotation of row r < n. With (x, y) the pivot's entry in
  row r: if x >= 0 nothing changes. If x < 0 and y >= 0, every column's entry
  (re, im) becomes (im, -re). If x < 0 and y < 0, it becomes (-im, re).
* Phase level, micro-rotation i of row r < n. ``d = +1`` if the pivot's
  imaginary part in row r is >= 0, else -1. Every column's entry becomes
  ``re' = re + d * rs(im, i)`` and ``im' = im - d * rs(re, i)``, both
  computed from the values before the micro-rotation.
* Real level, micro-rotation i of the row pair (ra, rb). ``d = +1`` if the
  real part of the pivot's row rb is >= 0, else -1. In every column, and
  separately for the real parts and for the imaginary parts,
  ``u' = u + d * rs(w, i)`` and ``w' = w - d * rs(u, i)``, where u is the
  entry of row ra and w that of row rb.
* Real level, micro-rotation i of a row that sits the level out. For
  i = 0 to 3, every column's entry becomes ``x' = x + rs(x, s[i])`` with
  s = (1, 4, 5, 9), for the real and the imaginary part separately. For
  i = 4 to 13 the row is unchanged.

Every update of one micro-rotation reads the values from before it, so the
order in which rows and pairs are computed does not matter.

The four factors of a row that sits a level out give
(1 + 2^-1)(1 + 2^-4)(1 + 2^-5)(1 + 2^-9) = 1.6467648, which is the level's
CORDIC gain A = 1.6467603 (14 iterations) within 2.8e-6. Every live row
therefore leaves every level with one scale, and a row that sits out
level 1 meets its partner of level 2 at the partner's scale.

**Renormalization.** Every entry of the live rows becomes ``rnd(x, 3)``. The
four levels have a gain of A^4, so each step scales the matrix by
A^4 / 8 = 0.9192455.

**Side values and row retirement.** For every column,
``sv[c][k] = (sat16(rnd(re0, 6 + bc)), sat16(rnd(im0, 6 + bc)))`` where
(re0, im0) is the column's row 0, bc is b[c] for a data column and 0 for a
G column. Then rows 1 to n-1 move up to rows 0 to n-2, and row n-1 becomes
zero.

After step k the pivot column holds r_kk (times the accumulated gain) in the
real part of its side value, and every data column j taken later holds r_kj.
Only row 0 of the last step is used, so the other rows of the last step, and
every row that no longer reaches row 0, need not be computed.

Ranges
~~~~~~

Let N be the norm of a column in its own scale. At the input every real and
imaginary part of a data column is at most 2^22 - 1 in magnitude in the rows
of H, and ``MC << b[l]`` is at most 2,965,504, so N < 12,228,313 (2^23.544).
A G column starts with N = T << 5 < 2^20. The rotations keep N up to their
gain, the renormalization shrinks it by 0.919 and the retirement only
removes entries, so N never grows from one step to the next. Inside a step
every part of every entry is bounded by N times the gain accumulated so far,
and both the CORDIC pair magnitude and the product of the four factors grow
monotonically within a level, so the bound at the end of a level holds
throughout it.

========================================  ===================  ======
Point in step k                           Bound on a part      Format
========================================  ===================  ======
Rows read from the reorder RAM            N < 2^23.544         s25
After the pre-rotation                    N                    s25
Phase level                               A N < 2^24.264       s26
Level 1                                   A^2 N < 2^24.983     s26
Level 2                                   A^3 N < 2^25.703     s27
Level 3, input of the renormalization     A^4 N < 2^26.423     s28
After the renormalization                 A^4 N / 8 + 1        s25
                                          < 2^23.423
========================================  ===================  ======

The rounding of the shifts moves an entry by a few LSBs at most, far inside
every margin, so no format ever wraps. A model with wider integers gives the
same bits.

Output scaling
~~~~~~~~~~~~~~

The side values of step k carry the gain (A^4 / 8)^(k+1). The gain constant
of step k is ``C[k] = round(2^14 (8 / A^4)^(k+1))``:

====  =====
k     C[k]
====  =====
0     17823
1     19389
2     21092
3     22945
====  =====

``fix(v, k) = sat16(rnd(v * C[k], 14))``, applied to the real and imaginary
parts separately, removes it. The fields of the output record are:

* ``r_diag[k] = fix(re of sv[perm[k]][k], k)`` for k < L, else 0.
* ``r_off[k][j] = fix(sv[perm[j]][k], k)`` for k < j < L, else 0 (the
  diagonal and the lower triangle are zero).
* ``g[k][r] = fix(sv[ML + r][k], k)`` for k < L and r < X, else 0.
* ``shift`` is the group shift e, as given under G format below.
* ``perm[k]`` as chosen by the pivot rule.
* ``rank[k]`` as given under Rank flags below.
* ``job`` and ``group_id`` are copied from the input record.

A scaled R entry larger than 512 lattice units saturates. This happens only
at a signal-to-noise ratio so high that the search outcome does not change.

Rank flags
~~~~~~~~~~

A layer is flagged when its diagonal is small against the noise alone, or
when it is small against the geometric mean of the noise and its own column
while another layer of the group is small in the same way. Both tests read
the R of the output record, after the gain removal and saturation above.
For every sorted position k < L:

* ``a[k] = r_diag[k]^2``, an exact unsigned integer below 2^31.
* ``n[k] = a[k] + sum over i < k of (re(r_off[i][k])^2 + im(r_off[i][k])^2)``,
  exact and below 2^33. It is the energy of the augmented column ``perm[k]``
  in Q9.6 squared, because the rotations leave a column's norm unchanged.
* ``lg(v)`` is a log estimate with three fraction bits. ``lg(0) = 0``, and
  for v > 0 with b the bit length of v,
  ``lg(v) = 8 b + (((v << 3) >> (b - 1)) & 7)``. This is eight times the bit
  length plus the three bits below the leading one, with zeros shifted in
  when v < 8. It never exceeds 8 (log2 v + 1) and is at most 1.7 below it.
* The strict test passes when ``r_diag[k] < RTH``, compared as signed
  values. This is r_kk / sigma below 1.5.
* The loose test passes when ``2 lg(a[k]) < lg(n[k]) + LTH``. Up to the log
  estimate this is ``r_kk^4 < 2^(1/4) sigma^2 ||c_k||^2``, where c_k is the
  augmented column, so r_kk^2 lies below 2^(1/8) times the geometric mean
  of sigma^2 and the column's energy.
* ``count`` is the number of positions k < L whose loose test passes.
* ``rank[k] = 1`` when k < L and either the strict test passes, or the loose
  test passes and ``count >= 2``. Otherwise ``rank[k] = 0``, and always for
  k >= L.

Every comparison is strict, so a tie does not flag.

The augmented matrix keeps r_kk at or above sigma. A column spanned by the
columns taken before it, with combining weights w on them, keeps r_kk close
to sigma sqrt(1 + ||w||^2), while its own norm grows with the weights.
A threshold on r_kk / sigma alone therefore misses spanned columns with large
weights, and the loose test catches them as long as
``(1 + ||w||^2)^2 < 2^(1/4) ||c_k||^2 / sigma^2``. A column of an ordinary
channel at useful SNR has r_kk^2 of the order of its own energy, far above
the geometric mean. An i.i.d. Rayleigh channel close to singular has one
small diagonal and seldom two, while a rank-2 group at 4 layers always has
two spanned columns. Requiring two loose positions therefore keeps ordinary
channels clear, and a rank-2 group is flagged unless one of its spanned
columns has weights beyond the loose test's reach. A group with only one
spanned column (rank L-1) is flagged by the strict test alone, that is when
``||w||^2 < 1.25``.

G format
~~~~~~~~

G is stored in block-floating form. The mantissa ``g[k][r]`` approximates
2^(29-e) times the true entry of Q1^H / sigma, and is below 2^14 in magnitude.
Every mantissa keeps all of its bits. The group shift e (0 to 13) travels in
a field of its own, ``shift`` (4 bits), beside G in ``qr_rec_t``.

Rotation
--------

For a non-erased RE with received samples y[r] (s16, complex) and its group's
record:

* ``acc_re[k] = sum over r < MR of (G_re[k][r] * y_re[r] - G_im[k][r] * y_im[r])``
* ``acc_im[k] = sum over r < MR of (G_re[k][r] * y_im[r] + G_im[k][r] * y_re[r])``
* ``y_hat[k] = sat16(rnd(acc, 23 - e))`` for the real and imaginary parts.

The sums are exact (they fit in 34 bits). Because G is zero beyond the job's
layers and antennas, y_hat is zero for k >= L and samples of unused antennas
have no effect.

The outgoing ``lat_rec_t`` carries the RE's ``job`` and ``pos``, the y-hat
above and the group's ``r_diag``, ``r_off``, ``perm`` and ``rank`` as tbr_qr
emitted them. An erased RE carries its ``job`` and ``pos`` and zero in every
other field.

Pairing groups and REs
~~~~~~~~~~~~~~~~~~~~~~

REs leave in the order they arrive. A non-erased RE with ``grp_first`` set
takes the next decomposition from tbr_qr and waits until there is one. Any
other non-erased RE uses the decomposition taken last. An erased RE takes
none. The RE's ``group_id`` equals that of its decomposition, and the
assertions check it.

Structure
---------

tbr_qr
~~~~~~

* ``tbr_qr_scale`` takes the group, computes e, T, S16 and the column scales
  in five stages and emits the live rows of one column per cycle, data
  columns first. The group's sideband (job, group id and shift e) is written
  into a 64-entry RAM at the group's sequence number, and the output stage
  reads it back at the same number.
* ``tbr_qr_step`` is one step k, instantiated ML times. It holds a
  ``tbr_qr_pivot``, the CORDIC array and the renormalization. The columns
  leave the pivot module in pivot order and pass through 59 stages: the
  pre-rotation, 4 levels of 14 micro-rotation stages, the renormalization,
  and the side value with the row retirement.
* ``tbr_qr_pivot`` is the front of a step, ahead of the array. It writes
  the incoming columns, n live rows of s25 each, into a reorder RAM
  (4 groups of 8 columns in ``tbr_ram_1r1w``) and computes each column's
  key on the way in. Once the keys of all candidate columns are known it
  chooses the pivot, then reads the pivot column out first and the others
  in index order. The last step has no key pipeline. Its one candidate is
  the pivot, and it starts its reads once all 8 columns of the group are
  written, at a fixed offset from the group's first column, so its latency
  does not depend on where the pivot arrives.
* Each micro-rotation stage is a ``tbr_qr_cordic`` with the rows, pairs and
  width of its level. It latches the pivot's directions as the pivot passes,
  and the columns behind it use them. A rotating row spends one add per part
  in every stage, and a row that sits out spends one in each of the first
  four stages of the level. The rounding bit of a shifted term is the
  adder's carry-in, and a subtraction is an add of the inverted term with
  the inverted rounding bit. In the last step the rows that no longer reach
  row 0 are dropped after their last use.
* A column's tag (index, scale, pivot flags and the side values of the steps
  before) is read by no stage of the array. It waits in a delay line on
  ``tbr_ram_1r1w`` in ``tbr_qr_pivot`` and rejoins the rows at the side
  value stage.
* ``tbr_qr_out`` collects the side values of the last step's columns,
  applies the gain constants in one multiply stage and a rounding stage, and
  computes the rank flags in five more stages: the squares of the R entries,
  three adder levels for the column energies, and the log estimates. The
  record is then written into the output buffer.
* The output stage reads the group's sideband two cycles before its record
  is complete and holds it in a register of its own. The rank flags and the
  record are therefore formed from registers only, and every path through
  ``tbr_qr_out`` passes a register of the stage, so that it can be laid out
  alone with port delays on both sides.
* The output buffer is a 64-entry ``tbr_ram_1r1w`` addressed by the group's
  sequence number, with a one-record output register. Only the entries of
  the record that can be nonzero are stored (the upper triangle of R).

A group is streamed as a run of consecutive columns, so one group takes 8
column slots of every step, which is the rate limit. No register of the
datapath has an enable. Only the pivot directions of each stage, the
admission state and the buffer pointers are held.

tbr_rot
~~~~~~~

* The group store holds two decompositions. The next group's record lands
  while the REs of the current one are rotated.
* The RE wait buffer is a 256-entry FIFO of ``re_rec_t`` in ``tbr_ram_1r1w``.
  REs arrive about one QR latency ahead of their decomposition, which at
  0.5 RE a cycle is about 160 REs.
* A head FIFO behind the wait buffer holds the REs read ahead of the issue
  logic. A read reaches it two cycles after it is issued, and the read
  credit counts the entries before the pop of the same cycle, so three
  entries keep one read a cycle going.
* The multiplier array has 8 complex multipliers in two rows. In the large
  build an RE uses it for two cycles (layers 0 and 1, then 2 and 3). Each
  row is a ``tbr_rot_row``, which registers its row of G and its own copy of
  the received vector, forms the four complex products, sums them in an
  adder tree and adds the rounding half. tbr_rot shifts and saturates the
  sums, and the record goes into a 9-entry output FIFO. An RE is issued only
  when the FIFO will have room for it, counting the REs still in the array,
  so the array itself never stalls.
* An RE holds its credit for 8 cycles after the cycle of its last issue: 7 in
  the array and one in the output FIFO when tbr_disp takes it at once. The
  9 credits therefore let an RE issue every cycle while the output keeps up.

Verification
------------

The unit testbench in ``dv/qr/`` (``make test-qr``) drives tbr_qr and tbr_rot
together, in both builds, and compares every bit of every decomposition and
every lattice RE with the reference model. It runs random channels at every
layer, antenna and QAM count, rank-2 channels at 4 layers, sigma squared of 0
and of 2^32 - 1, tiny and full-scale entries, garbage in unused entries,
erased REs, random stalls on both sides and a reset in mid-traffic. In
every cycle it checks ``o_grp_ready`` against the admission rule, and a
phase that holds REs back fills the output buffer, so admission must stop
at exactly 64 groups outstanding. The latency of every group must equal the
figure stated above.

``make test-qr-tiny`` runs the large bench with 3,000 extra groups of
1024-QAM whose entries are about one input LSB and whose sigma squared is
below 41. There the forward sigma G check is at its tightest.

The bench also measures the rank flag rate on full-size 16-QAM groups
(4 layers by 4 antennas in the large build, 2 by 4 in the small) with unit
average channel gain at 2048 input LSBs. The channels are i.i.d. Rayleigh
and, in the large build, exact rank-2 channels A B / sqrt(2), where A has two
columns and the combining weights B are random as well. Each point has 500
groups, and ``make test-qr QR_ARGS=+rate_groups=N`` sets another count. The
bench fails if more than 0.5% of i.i.d. groups are flagged at 20 or 30 dB,
or fewer than 80% of rank-2 groups at 20 dB.

It also checks the design against a floating-point sorted MMSE QR written
independently in C, taken in the design's column order. Groups with a scaled
input entry beyond 1024 lattice units are left out, because the design clips
those on purpose. Two checks follow, and neither applies to a group with a
saturated R entry.

* The forward check compares R and G entry by entry. It applies where the
  largest R entry is at most 256 times the smallest diagonal, because in a
  worse conditioned group the rows after a small diagonal are not determined
  to the design's word length, in the float QR as much as in the design.
* The backward check applies to every group and tests that the design's R
  and G decompose the group's own matrix: R^H R against the Gram matrix of
  [H; sigma I], and R^H (sigma G) against H^H, both scaled by c_M / sigma in
  Q9.6.

==============  ==============================================================
Quantity        Tolerance (Q9.6 LSBs, r_max the group's largest R entry)
==============  ==============================================================
R, forward      4 plus 1% of r_max, plus r_max times the G term
                (2^-12 r_max over the smallest diagonal of rows 0 to k)
                for an entry of row k, because that row is formed with the
                direction that G row k gives
sigma G,        0.01 plus 2^-12 times r_max over the smallest diagonal of
forward         rows 0 to k, because row k inherits the error of the rows
                above it
R^H R, (k, j)   2% of n_k n_j, plus 16 (n_k + n_j), plus 64, where n_k is the
                norm of the design's R column k
R^H (sigma G)   4 plus 1% of n_k
Rank flags      equal wherever the outcome of both tests is clear. The strict
                test is clear where r_kk is further from RTH than 1.5 plus
                1% of RTH, 1% of r_kk and 2^-12 of r_max (call this t). The
                loose test is clear outside the log estimate's error
                (1.7 eighths of an octave below the threshold, 3.4 above),
                widened by twice the error t in r_kk and by 2% in the
                column energy, and only in groups with no saturated R entry
Column order    equal wherever every step's two smallest norms differ by 5%
                and every r_kk is at least one lattice unit
==============  ==============================================================

The 2^-12 terms stand for a residual that is formed from columns r_max / r_kk
times larger than itself, and the 1% terms mostly for the reciprocal square
root table (0.4%).

Results
~~~~~~~

Measured on the current RTL, in which the QR record carries the group shift
of G in a field of its own, with ``make test-qr`` at seeds 1 and 22 (the
default) and at seeds 11, 33, 44, 55, 66, 77, 100 to 104 and 120 to 124
(``QR_SEEDS``), in both builds, in Verilator 5.052 with assertions on. Every
decomposition and every lattice RE matched the reference model bit for bit in
every run, the admission rule held in every cycle, and no rank flag disagreed
with the float rule where its outcome was clear. The errors in the table are
the worst over the seeds.

===================================================  ===============  ===============
Figure                                               Large build      Small build
===================================================  ===============  ===============
tbr_qr latency, group taken to record offered        309 cycles       161 cycles
Group spacing when fed back to back                  8 cycles         8 cycles
Groups outstanding, at most                          64               64
tbr_rot output rate, groups of 4 REs at full rate    0.50 RE/cycle    0.50 RE/cycle
Worst forward R error, against its tolerance         0.40             0.39
Worst forward sigma G error, against its tolerance   0.50             0.42
Worst backward error, against its tolerance          0.79             0.79
===================================================  ===============  ===============

``make test-qr-tiny`` passes at seed 1, and RTL and model agree bit for bit.
Its worst forward sigma G error, over the near-zero groups and the seed's
other groups together, is 0.50 of the tolerance. The large bench run with
``+tiny_groups=3000`` and ``+seed=2``, ``+seed=3`` or ``+seed=4`` gives 0.43,
0.48 and 0.47. With floor shifts, 6 of these groups exceeded the tolerance at
seed 1.

We chose the rounding on the model alone, outside any make target, with
180,000 such groups (three seeds of 60,000) and the bench's float check:

==================================================  ===========  =============
Shifts                                              Groups over  Worst sigma G
                                                    tolerance    error
==================================================  ===========  =============
Floor everywhere                                    518          1.39
Gain factors rounded half up                        299          1.34
Gain factors with 8 guard bits, rounded once        335          1.30
Every micro-rotation and gain factor rounded        0            0.52
==================================================  ===========  =============

The gain factors alone are therefore not the cause, although a floor shift
takes an entry of -1 to -5 over the four of them. The floor shifts of the 56
micro-rotations of a step bias the small data columns far more. Rounding
every shifted term half up brings the mean sigma G error on these groups
from 0.55 to 0.20 of the tolerance.

The flag rates below count groups with at least one flagged layer, which is
what the rank counter counts. They were measured on the current RTL with
``make test-qr QR_SEEDS=1 QR_ARGS=+rate_groups=8000``, on 8,000 groups a
point.

===========================  ==========  ==========  ==========
Channel                      10 dB       20 dB       30 dB
===========================  ==========  ==========  ==========
i.i.d. Rayleigh, 4 by 4      0.050%      0.025%      0
i.i.d. Rayleigh, 2 by 4      0           0           0
Rank 2, 4 by 4               75.7%       90.5%       96.9%
===========================  ==========  ==========  ==========

The flag catches a rank-2 group when both spanned columns pass the loose
test, or one of them the strict test. It misses a group when one spanned
column has combining weights beyond the loose test's reach, so that only one
position passes. At 20 dB a column with four antennas' worth of energy is
reached up to 1 + ||w||^2 of about 20, and the reach grows with the SNR,
which is why the rate rises from 76% at 10 dB to 97% at 30 dB. A group with a
single spanned column is caught only when ||w||^2 is below 1.25.

The reworked unit passes ``make lint`` and ``make elab`` in both builds,
and its synthesis figures are in the implementation notes.
