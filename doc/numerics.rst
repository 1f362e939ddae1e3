..
   ===========================================================================
   numerics.rst
   Number formats, widths and rounding of the datapath
   ===========================================================================

4. Number Formats
=================

The datapath is defined bit for bit by this section. The C++ model in
``dv/model`` implements it, and the RTL must produce the same bits. Every
operation below names its rounding. Where no rounding is named the operation is
exact.

4.1 Formats and common rules
----------------------------

Queries, keys, values and outputs are BF16. The probability p and the
value-scaled probability pv are X40, a 40-bit format with the FP32 exponent and
a 32-bit significand. The softmax scale, the FP8 scales and the running sum l
are FP32. The output accumulators, partial sums and merge bank use a wide
fixed-point format with its own exponent. FP8 keys and values are OCP E4M3
(bias 7, largest finite value 448, S.1111.111 is NaN, no infinity). The formats
are listed in the following table.

==========  =====  ======================================  ==================================
format      bits   fields                                  value
==========  =====  ======================================  ==================================
BF16        16     [15] sign, [14:7] exponent, [6:0]       1.f x 2^(e - 127)
FP32        32     [31] sign, [30:23] exponent, [22:0]     1.f x 2^(e - 127)
X40         40     [39] sign, [38:31] exponent, [30:0]     1.f x 2^(e - 127), 32-bit significand
score       48     two's complement                        s x 2^-32 (16.32)
wide acc    61     [60] nan, [59:48] exp, [47:0] man       man x 2^exp, exp and man signed
==========  =====  ======================================  ==================================

The following rules hold for every BF16, FP32 and X40 operation unless a step
says otherwise.

* An input whose exponent field is zero is a zero of the same sign (flush to
  zero), and its significand is taken as 0. FP8 inputs are the exception. E4M3
  subnormals are exact BF16 normals and are converted exactly.
* An exponent field of 255 is an infinity when the fraction is zero and a NaN
  otherwise.
* ``rnd32(x)`` rounds the exact value ``x`` to a 24-bit significand with round
  to nearest, ties to even, and an unbounded exponent. A result below
  2\ :sup:`-126` in magnitude is then replaced by a zero of the same sign, and a
  result of 2\ :sup:`128` or more by an infinity of the same sign.
  ``rnd16(x)`` does the same with an 8-bit significand (BF16) and ``rnd40(x)``
  with a 32-bit significand (X40). ``rnd40u(x)`` rounds like ``rnd40`` but
  keeps the unbounded exponent, so it never flushes or overflows.
* An exact zero sum of operands of opposite sign is +0. The sum of two -0 is -0.
* A product of an infinity and a zero is NaN. A NaN produced anywhere is the
  canonical NaN (FP32 ``0x7FC00000``, BF16 ``0x7FC0``, X40 ``0x7F_C000_0000``).

A BF16 or converted FP8 element that is nonzero and finite is written with its
8-bit significand ``m`` (hidden bit included) and its exponent field ``e``, so
that its value is ``m x 2^(e - 134)``.

4.2 Query store and combined scale
----------------------------------

The query loader keeps each element ``q[r][d]`` as the BF16 value read from
memory. The softmax scale is not applied to the query. For each row it records
``Eq[r]``, the largest exponent field of ``q[r][d]`` over the row's D elements,
which is 0 when every element is zero or flushed. A row with a BF16 NaN or
infinity is a nonfinite row if it sees a token.

The softmax scale c (the descriptor's FP32 value, which already includes
log2 e) and, with FP8 keys, the page's K scale ks are combined into one scale
cs per page, which multiplies the exact dot product once (section 4.3). The
combined scale is formed as listed below.

==========  ===============================  ======================================
keys        operands                         cs
==========  ===============================  ======================================
BF16        c finite                         ``c``
FP8         c and ks finite                  ``rnd40u(c x ks)``
both        c or ks zero                     0
both        c or ks NaN or infinity          none, rows are nonfinite (below)
==========  ===============================  ======================================

With BF16 keys ks is not read. The product ``c x ks`` is exact before its one
rounding, and zero means an exponent field of 0. A nonzero cs is written as
``(-1)^sign x mcs x 2^ecs`` with ``2^31 <= mcs < 2^32``. With BF16 keys
``mcs`` is the 24-bit significand of c (hidden bit included) times 2\ :sup:`8`
and ``ecs = ec - 158``, where ``ec`` is the exponent field of c, so cs equals c
exactly. With FP8 keys the 48-bit product of the two significands is rounded to
32 bits, and ``ecs`` lies between -283 and 224. The sign of cs is the sign of c,
or the sign of c xor the sign of ks with FP8 keys.

A nonfinite c makes every row of the command that sees a token a nonfinite
row. A nonfinite ks makes every row that sees a token of the page
a nonfinite row. These rules take precedence over the zero rule, so a zero c
with a NaN ks still gives nonfinite rows.

4.3 Scores
----------

For token t the staging buffer forms ``Ek[t]``, the largest exponent field of
the token's D key elements (after FP8 conversion). The row bound is
``E = Eq[r] + Ek[t]``.

Each product of a nonzero query element (significand ``mq``, exponent field
``eq``) and a nonzero key element (``mk``, ``ek``) is aligned to the row bound
and truncated toward zero in magnitude::

   sh   = (Eq[r] - eq) + (Ek[t] - ek)
   a    = floor(mq * mk * 2^22 / 2^sh)         (0 when sh >= 38)
   term = sign(q) xor sign(k) ? -a : a

A product with a zero operand contributes 0. The sum ``S`` of the D terms is
exact in a 47-bit two's complement integer, because ``a < 2^38`` and D is at
most 256. One LSB of ``S`` weighs ``2^(E - 290)``, and ``S`` differs from the
exact dot product by less than D of these LSBs.

The score is the product of the sum and the combined scale, truncated once
onto the 16.32 grid::

   s = floor(sign(cs) * mcs * S * 2^(ecs + E - 258))     saturated to [-2^47, 2^47 - 1]

``s`` is in LSBs of 2\ :sup:`-32`. The product ``mcs x S`` of the 32-bit
unsigned ``mcs`` and the 47-bit signed ``S`` is exact (79 bits signed). A right
shift is arithmetic, so the floor rounds negative values toward minus infinity,
and a left shift saturates. A zero cs, a zero ``S`` or an all-zero key
(``Ek[t] = 0``) gives ``s = 0``.

The fields of a NaN or infinity (exponent field 255) enter ``Eq``, ``Ek`` and
the sum like those of a finite element. The scores of a nonfinite row are
never used, because its outputs are set by section 4.7.

4.4 Exponential and running state
---------------------------------

Each row keeps an integer running maximum ``m`` (18-bit signed, with a flag for
minus infinity before the first visible token) and an FP32 running sum ``l``.
For each page, over the tokens the row sees::

   mx    = largest visible s of the page
   mc    = ceil(mx / 2^32)                   (integer)
   m_new = max(m_old, mc)                    (m_old when no token is visible)
   k     = m_new - m_old                     (k >= 0, and 0 when m_old is minus infinity)

For a visible token, ``x = s - m_new * 2^32`` is at most 0. Its integer part
``i = floor(x / 2^32)`` and fraction ``f = x mod 2^32`` give 2\ :sup:`f` as the
product of a coarse and a fine table value. Every bit of ``f`` is used::

   p = 0                                            when i < -126
   j = f[31:22]    h = f[21:12]    u = f[11:0]
   V = D2[h] + floor((D2[h+1] - D2[h]) * u / 2^12)
   y = T1[j] + floor((T1[j] >> 9) * V / 2^31)        2^40 <= y < 2^41
   p   = rne(y / 2^9)  * 2^(i - 31)                 X40, 32-bit significand
   p24 = rne(y / 2^17) * 2^(i - 23)                 FP32

The coarse table holds ``T1[j] = floor(2^(j/1024) * 2^40 + 1/2)`` (41 bits, j
from 0 to 1023) and the fine table ``D2[h] = floor((2^(h/2^20) - 1) * 2^40 +
1/2)`` (30 bits, h from 0 to 1024, steps below 2\ :sup:`20`). Both roundings
are taken from ``y``, never from each other. When a rounding carries to
2\ :sup:`32` (or 2\ :sup:`24`) the significand becomes 2\ :sup:`31` (2\ :sup:`23`)
and the exponent rises by one. p goes to the output array and p24 to the
running sum. A masked or flushed token has p = p24 = +0.

The running sum is updated once per page. The page's 16 p24 values are added in
a fixed tree, each node rounded with ``rnd32``::

   level 1   a[n] = rnd32(p24[2n] + p24[2n+1])     n = 0..7
   level 2   b[n] = rnd32(a[2n] + a[2n+1])         n = 0..3
   level 3   c[n] = rnd32(b[2n] + b[2n+1])         n = 0..1
   level 4   ps   = rnd32(c[0] + c[1])
   l_new = rnd32(rnd32(l_old * 2^-k) + ps)

``l_old * 2^-k`` is exact unless it falls below 2\ :sup:`-126`, where it flushes
to zero. With m_old at minus infinity, ``l_old`` is 0.

The floor keeps p inside the X40 and FP32 exponent range, because p of
2\ :sup:`-126` has the exponent field 1.

With FP8 values, the page's V scale ``vs`` is folded into the probability sent
to the output array, ``pv = rnd40(p * vs)``, while ``l`` sums the unscaled p24.
A nonfinite ``vs`` makes every column NaN in each row that sees a token of the
page. pv flushes below 2\ :sup:`-126` like any X40 result, so with ``|vs|``
below 1 a token whose p lies just above the floor can still add nothing to the
output (section 4.9).

4.5 Output accumulation
-----------------------

Each lane of the output array holds four wide accumulators per row. Token t of
a page (t from 0 to 15) and element d of the token go to accumulator
``acc[a][d mod 64]`` with::

   D = 256   a = d / 64
   D = 128   a = d / 64 + 2 * (t mod 2)
   D = 64    a = t mod 4

An accumulator holds ``man x 2^exp`` with a 48-bit signed ``man``, a 12-bit
signed ``exp`` and a sticky ``nan`` flag. At the start of a partition it is
fresh (``nan = 0``, ``man = 0``, ``exp = -2048``). At every page, before the
page's first add, every accumulator of the row is rescaled with the code
``g = min(k, 255)`` of the page's row state, whether or not a visible token of
the page reaches it::

   nan set                          unchanged
   g = 255 or exp - g < -2048       man = 0, exp = -2048
   otherwise                        exp = exp - g

Then each token the row sees adds its product, in token order within the page
and in page order. With the significands ``sig``
(32 bits for pv, 8 bits for v) and exponent fields ``ef``::

   nan set                          unchanged
   v or pv NaN or infinite          nan = 1, man and exp unchanged
   pv zero or v zero                unchanged
   B    = sig(pv) * sig(v) * 2^5                     (exact, B < 2^45)
   ep   = ef(pv) + ef(v) - 297                       (weight of B's LSB)
   big  = man < -2^45 or man >= 2^45
   e1   = (man = 0) ? ep : exp + big
   enew = max(e1, ep)
   man  = rsh(man, enew - exp) + rsh(sign ? -B : B, enew - ep)
   exp  = enew

``sign`` is ``sign(pv) xor sign(v)``. ``rsh(x, n)`` is ``x x 2^-n`` rounded to
nearest with ties to even, for either sign (-1.5 gives -2, -0.5 gives 0, -2.5
gives -2), exact for n = 0 and 0 for a large n. When ``man`` is 0 the first
term is 0, so an accumulator that cancelled exactly takes the next product at
full precision. Each rounded operand is at most 2\ :sup:`46` in magnitude, so
the sum fits 48 bits, and ``exp`` stays well inside 12 bits.

The accumulator's error is relative to the running peak of its own sum. A
column that nearly cancels after values far larger than its result (for example
+2\ :sup:`40` and -2\ :sup:`40` followed by small values) keeps the resolution
of the peak.

4.6 Wide add and split-K merge
------------------------------

Partial sums are combined by the wide add, which floors both operands onto the
larger exponent of its nonzero operands and moves an operand up by one step only
when its ``man`` has reached 2\ :sup:`45`::

   ex   = x.exp + big(x)
   ey   = y.exp + big(y)
   e    = ey                   x.man = 0 and y.man != 0
          ex                   y.man = 0 and x.man != 0
          max(ex, ey)          otherwise
   man  = floor(x.man * 2^(x.exp - e)) + floor(y.man * 2^(y.exp - e))
   nan  = x.nan or y.nan

An operand with ``man = 0`` takes no part in the choice of e, so a partial that
cancelled exactly does not floor a small partial beside it, as in the
accumulator of section 4.5. When both are 0 the result is 0 at the larger
exponent. Each shifted operand lies in [-2\ :sup:`46`, 2\ :sup:`46`), so the
sum fits 48 bits. A NaN operand's ``man`` and ``exp`` are used as for a finite
one, the rule for ``man = 0`` included.

A pass is cut into partitions of P pages (the descriptor's partition size, or
the CSR default when it is 0), counted from the first fetched page. Each
partition starts from fresh state. At the end of a partition its state is merged
into the row's merge bank in partition order. The first partition that saw a
token is copied into the bank. A partition in which the row saw no token leaves
the bank unchanged. Later partitions are merged with ``M_new = max(M, m_p)``::

   bank = wadd(scale(bank, M_new - M), scale(acc_p, M_new - m_p))
   L    = rnd32(ftz(L * 2^(M - M_new)) + ftz(l_p * 2^(m_p - M_new)))

for each of the four accumulators of each lane. ``scale(z, n)`` with n >= 0 of
any size leaves a NaN accumulator unchanged, clears it (``man = 0``,
``exp = -2048``) when ``exp - n < -2048`` and otherwise lowers ``exp`` by n.

The suspend image holds the same 61-bit accumulators, stored as 64 bits, so one
image of 8 rows by 256 elements takes 16 KB.

4.7 Finalize
------------

For each row the four accumulators of each lane are first combined in a fixed
order, with ``c = d / 64`` and ``n = d mod 64``::

   D = 256   o[d] = acc[c][n]
   D = 128   o[d] = wadd(acc[c][n], acc[c+2][n])
   D = 64    o[d] = wadd(wadd(acc[0][d], acc[1][d]), wadd(acc[2][d], acc[3][d]))

The reciprocal of ``l`` comes from a table with interpolation. With ``l`` =
1.f x 2\ :sup:`e`, ``j = f[22:13]`` and ``u = f[12:0]``::

   R[j]   = floor(2^24 / (1 + j/1024) + 1/2)        j = 0..1024
   rc     = R[j] - floor((R[j] - R[j+1]) * u / 2^13)
   out[d] = rnd16(o.man * rc * 2^(o.exp - 24 - e))

The product ``o.man * rc`` is exact and rounded once, directly to BF16. A
result below 2\ :sup:`-126` in magnitude is a zero with the sign of ``man``,
one of 2\ :sup:`128` or more an infinity with that sign. ``o.nan`` gives the
BF16 NaN, and ``o.man = 0`` gives +0.

The log-sum-exp in natural log units comes from a log2 table::

   G[j]  = floor(log2(1 + j/1024) * 2^30 + 1/2)    j = 0..1024
   lg    = G[j] + floor((G[j+1] - G[j]) * u / 2^13)
   tl    = rnd32((m + e) + lg * 2^-30)
   lse   = rnd32(tl * ln2)                          ln2 = FP32 0x3F317218

Special rows are handled first. A row that saw no token writes +0 in every
column and an LSE of minus infinity (``0xFF800000``), whatever its query and c.
Only a row that sees a token can be nonfinite. Such a row (with a NaN or
infinity in its query, a nonfinite c, or a nonfinite key element or K scale on
a token it sees) writes BF16 NaN in every column and an LSE of NaN. The completion record's nonfinite flag is
set when any output or LSE of the command is NaN.

4.8 Masks
---------

Row r of a command serves query token ``i = r / G`` at position
``P = L - T + i``. Position ``pos`` is visible to the row when all of the
following hold:

* ``pos < L`` (tail mask),
* ``pos >= P - W + 1`` when the window is enabled,
* ``pos < L - T``, or the mask mode is none, or the tree bit
  ``tree[i][pos - (L - T)]`` is set. Causal mode uses ``j <= i`` as the tree bit.

Pages run from the first fetched page, ``floor(max(0, L - T - W + 1) / 16)``
with a window and 0 without, to ``floor((L - 1) / 16)``. The descriptor's first
page must equal that value.

4.9 Tables and accurate domain
------------------------------

The four tables are written into the RTL by ``rtl/gen/ew_gen_tables.py`` from
exact rationals and 80-digit decimals. The C++ model computes the same entries
from the formulas above with its own fixed-point code, and ``model_unit``
checks that the generated modules hold the model's entries. The tables are
listed below.

===========================  =======  =======  ==========================================
module                       entries  width    entry
===========================  =======  =======  ==========================================
``ew_exp2_coarse_table``     1,024    41       T1[j] = floor(2^(j/1024) x 2^40 + 1/2)
``ew_exp2_fine_table``       1,025    30       D2[h] = floor((2^(h/2^20) - 1) x 2^40 + 1/2)
``ew_recip_table``           1,025    25       R[j] = floor(2^24 / (1 + j/1024) + 1/2)
``ew_log2_table``            1,025    31       G[j] = floor(log2(1 + j/1024) x 2^30 + 1/2)
===========================  =======  =======  ==========================================

The accuracy target of section 6.3 holds inside the following domain, and the
results stay defined bit for bit outside it.

* Scores saturate at 16.32, so a score of magnitude 2\ :sup:`15` or more (in
  log2 units) is outside it.
* The aligned sum changes a score by less than
  ``D x 2^-36 x |cs| x max|q| x max|k|`` (section 6.3). That stays within the
  per-score budget of 2\ :sup:`-22` (log2 units) while
  ``|cs| x max|q| x max|k|`` is at most 2\ :sup:`14` / D (2\ :sup:`6` at
  D = 256, 2\ :sup:`8` at D = 64).
* With FP8 keys the rounding of cs changes a score by up to 2\ :sup:`-32` of
  its magnitude, differently on pages with different K scales. That stays
  within 2\ :sup:`-22` while every score the row sees is at most 2\ :sup:`10`
  in magnitude.
* Beyond these two limits the score error grows in proportion. A score error
  of ``e`` moves an output by at most about ``e x ln 2`` times the largest
  distance between the output and a value the row sees.
* Tokens with p below 2\ :sup:`-126`, and with FP8 values tokens with
  ``p x |vs|`` below 2\ :sup:`-126`, add nothing to the output, which the
  float64 reference keeps. Because the largest p of a row is above 1/2, they
  move an output by less than ``2^-107 x M``, where M is the largest of
  ``|v|`` and ``|v x vs|`` over the tokens the row sees. An output whose
  magnitude is below ``2^-96 x M`` (for example a column whose tokens above the
  floor all hold a zero value) is outside the domain.
* Outputs below 2\ :sup:`-126` in magnitude are flushed to zero (section 4.7)
  and are outside the domain.
* An accumulator keeps the resolution of its own running peak (section 4.5),
  and over up to 2\ :sup:`17` adds of half an LSB each its error can reach
  about 2\ :sup:`-30` of that peak. An output below about 2\ :sup:`-24` of
  ``sum(p x |v|) / l`` over the tokens the row sees is outside the domain.
* The wide add of section 4.6 floors both operands onto the exponent of the
  larger nonzero one, which follows that operand's running peak. Each add loses
  less than 2\ :sup:`-42` of that peak, which the accumulator limit above
  covers. An operand that cancelled exactly to ``man = 0`` takes no part, so a
  small partial sum beside it is kept.
* The two per-score limits above are separate budgets. Where both are reached
  at once a score error can approach 2\ :sup:`-21`.
