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

Queries, keys, values and outputs are BF16 (1 sign, 8 exponent, 7 fraction
bits). Scales, running sums and accumulators are FP32. FP8 keys and values are
OCP E4M3 (bias 7, largest finite value 448, S.1111.111 is NaN, no infinity).

The following rules hold for every FP32 and BF16 operation unless a step says
otherwise.

* An input whose exponent field is zero is a zero of the same sign (flush to
  zero). FP8 inputs are the exception. E4M3 subnormals are exact BF16 normals
  and are converted exactly.
* ``rnd32(x)`` rounds the exact value ``x`` to a 24-bit significand with round
  to nearest, ties to even, and an unbounded exponent. A result below
  2\ :sup:`-126` in magnitude is then replaced by a zero of the same sign, and a
  result of 2\ :sup:`128` or more by an infinity of the same sign.
  ``rnd16(x)`` does the same with an 8-bit significand (BF16).
* An exact zero sum of operands of opposite sign is +0. The sum of two -0 is -0.
* A NaN produced anywhere is the canonical NaN (FP32 ``0x7FC00000``, BF16
  ``0x7FC0``).

4.2 Query scaling
-----------------

Each query element is scaled by the descriptor's softmax scale c (FP32, which
already includes log2 e)::

   q'[r][d] = rnd32(q[r][d] * c)

The query loader records ``Eq[r]``, the largest biased exponent field of
``q'[r][d]`` over the row's D elements (0 when the row is all zero). A row whose
``q'`` holds a NaN or infinity is a nonfinite row (section 4.7).

4.3 Scores
----------

For token t the staging buffer forms ``Ek[t]``, the largest biased exponent
field of the token's D key elements (after FP8 conversion). The row bound is
``E = Eq[r] + Ek[t]``.

A nonzero q' element has the 24-bit significand ``mq`` (hidden bit included)
and exponent field ``eq``. A nonzero key element has the 8-bit significand
``mk`` and exponent field ``ek``. Each product is aligned to the row bound and
truncated toward zero in magnitude::

   sh   = (Eq[r] - eq) + (Ek[t] - ek)
   a    = floor(mq * mk * 2^6 / 2^sh)          (0 when sh >= 38)
   term = sign(q') xor sign(k) ? -a : a

A product with a zero operand contributes 0. The sum ``S`` of the D terms is
exact in a 48-bit two's complement integer, because ``a < 2^38`` and D is at
most 256. One LSB of ``S`` weighs ``2^(E - 254 - 36)``.

The score is ``S`` converted once to a 48-bit two's complement fixed-point
value with 32 fraction bits (16.32)::

   s = floor(S * 2^(E - 258))     saturated to [-2^47, 2^47 - 1] (in LSBs)

A left shift saturates, and a right shift is arithmetic, so negative values
round toward minus infinity.

With FP8 keys, the page's K scale ``ks`` (FP32) multiplies the score once. The
exact product ``s * ks`` is truncated toward minus infinity onto the 2\ :sup:`-32`
grid and saturated as above. A nonfinite ``ks`` makes every row that sees a token
of the page a nonfinite row.

4.4 Exponential and running state
---------------------------------

Each row keeps an integer running maximum ``m`` (18-bit signed, with a flag for
minus infinity before the first visible token) and an FP32 running sum ``l``.
For each page, over the tokens the row sees::

   mx    = largest visible s of the page
   mc    = ceil(mx)                          (integer)
   m_new = max(m_old, mc)                    (m_old when no token is visible)
   k     = m_new - m_old                     (k >= 0, and 0 when m_old is minus infinity)

For a visible token, ``x = s - m_new * 2^32`` is at most 0. Its integer part
``i = floor(x / 2^32)`` and fraction ``f = x mod 2^32`` (32 bits) give::

   p = 0                                     when i < -64
   j = f[31:22]                              table index, 10 bits
   u = f[21:8]                               interpolation bits, 14 bits
   y = T[j] + floor((T[j+1] - T[j]) * u / 2^14)
   p = rne(y / 2^7) * 2^(i - 23)             24-bit significand

Bits ``f[7:0]`` are dropped. The table holds
``T[j] = floor(2^(j/1024) * 2^30 + 1/2)`` for j from 0 to 1024, so ``y`` is
2\ :sup:`f` with 30 fraction bits. When the rounding carries to 2\ :sup:`24` the
significand becomes 2\ :sup:`23` and the exponent rises by one. p is an FP32
value. A masked token has p = +0.

The running sum is updated once per page. The page's 16 p values (zero where
masked or flushed) are added in a fixed tree, each node rounded with ``rnd32``::

   level 1   a[n] = rnd32(p[2n] + p[2n+1])     n = 0..7
   level 2   b[n] = rnd32(a[2n] + a[2n+1])     n = 0..3
   level 3   c[n] = rnd32(b[2n] + b[2n+1])     n = 0..1
   level 4   ps   = rnd32(c[0] + c[1])
   l_new = rnd32(rnd32(l_old * 2^-k) + ps)

``l_old * 2^-k`` is exact unless it falls below 2\ :sup:`-126`, where it flushes
to zero. With m_old at minus infinity, ``l_old`` is 0.

With FP8 values, the page's V scale ``vs`` is folded into the probability sent
to the output array, ``pv = rnd32(p * vs)``, while ``l`` sums the unscaled p.
A nonfinite ``vs`` makes every column NaN in each row that sees a token of the
page.

4.5 Output accumulation
-----------------------

Each lane of the output array holds four FP32 accumulators per row, all +0 at
the start of a partition. Token t of a page (t from 0 to 15) and element d of
the token go to accumulator ``acc[a][d mod 64]`` with::

   D = 256   a = d / 64
   D = 128   a = d / 64 + 2 * (t mod 2)
   D = 64    a = t mod 4

The first time a page touches an accumulator, the accumulator is rescaled by
``2^-k`` of that page's row state (exact, flushing to a signed zero below
2\ :sup:`-126`; a shift of 255 or more always gives zero, and a NaN stays NaN).
Then, for every token with ``pv`` other than zero::

   acc = rnd32(acc + pv * v[t][d])

The product is exact (24 by 8 bits) and is rounded only once, together with the
sum. A token with ``pv = 0`` leaves the accumulator unchanged apart from the
rescale. When the row sees the token and ``v[t][d]`` is a NaN or an infinity,
the accumulator becomes NaN whatever pv is, and stays NaN.

4.6 Split-K merge
-----------------

A pass is cut into partitions of P pages (the descriptor's partition size, or
the CSR default when it is 0), counted from the first fetched page. Each
partition starts from fresh state. At the end of a partition its state is merged
into the row's merge bank in partition order. The first partition that saw a
token is copied into the bank. Later ones are merged with
``M_new = max(M, m_p)``::

   bank = rnd32(ftz(bank * 2^(M - M_new)) + ftz(acc_p * 2^(m_p - M_new)))

for each of the four accumulators of each lane, and the same for ``l``. A
partition in which the row saw no token leaves the bank unchanged. NaN flags
are ORed.

4.7 Finalize
------------

For each row the four accumulators of each lane are first summed in a fixed
order::

   D = 256   o[d] = acc[d/64][d mod 64]
   D = 128   o[d] = rnd32(acc[c][n] + acc[c+2][n])            c = d/64, n = d mod 64
   D = 64    o[d] = rnd32(rnd32(acc[0][d] + acc[1][d]) + rnd32(acc[2][d] + acc[3][d]))

The reciprocal of ``l`` comes from a table with interpolation. With ``l`` =
1.f x 2\ :sup:`e`, ``j = f[22:13]`` and ``u = f[12:0]``::

   R[j]  = floor(2^24 / (1 + j/1024) + 1/2)        j = 0..1024
   rc    = R[j] - floor((R[j] - R[j+1]) * u / 2^13)
   out[d] = rnd16(o[d] * rc * 2^(-24 - e))

The product ``o * rc`` is exact and rounded once, directly to BF16.

The log-sum-exp in natural log units comes from a log2 table::

   G[j]  = floor(log2(1 + j/1024) * 2^30 + 1/2)    j = 0..1024
   lg    = G[j] + floor((G[j+1] - G[j]) * u / 2^13)
   tl    = rnd32((m + e) + lg * 2^-30)
   lse   = rnd32(tl * ln2)                          ln2 = FP32 0x3F317218

Special rows are handled first. A nonfinite row (a nonfinite q', or a nonfinite
key element or K scale on a token the row sees) writes BF16 NaN in every column
and an LSE of NaN. A row that saw no token writes +0 in every column and an LSE
of minus infinity (``0xFF800000``). The completion record's nonfinite flag is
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

4.9 Tables
----------

The three tables (``T``, ``R``, ``G``, 1,025 entries each) are written into the
RTL by ``rtl/gen/ew_gen_tables.py``. The C++ model computes the same entries
from the formulas above with its own code.
