..
   ===========================================================================
   performance.rst
   Throughput, latency path, error budget and measured results
   ===========================================================================

6. Performance
==============

6.1 Throughput
--------------

The two read managers carry 128 bytes per cycle together. A BF16 token of one
KV head takes ``4 x D / 128`` cycles of port time for its key and value, so at
D = 128 a page of 16 tokens streams in 64 cycles, and the score array and the
output array (one 64-element chunk per cycle each) are half busy. A 4,096-token
BF16 context at D = 128 therefore needs 16,384 cycles of streaming, and the
limit of 1.08 x 16,384 + 350 = 18,044 cycles leaves about 1,300 cycles for the
start, the block-table reads and the finish.

Sixty-four bursts of 256 bytes in flight per manager cover 256 cycles of that
manager's data, above the 200-cycle memory latency plus the issue and return
pipeline. The normal class may hold 56 of them, which still covers 224 cycles.

6.2 Latency of a 256-token context
----------------------------------

The 256-token target is 1,450 cycles from the acceptance of the descriptor (the
cycle its last read beat is taken) to the handshake of the completion record's
AW, with 200 cycles of read latency and 100 cycles of write-response latency.
The path is listed below stage by stage for BF16, G = 8 and D = 128.

.. include:: latency_path.rst

6.3 Error budget
----------------

The exponential follows the phase-to-amplitude converter of a DDS generator:
the top bits of an accumulated phase address a table of one period, and the
lower bits are dropped (DDSWG: Direct Digital Synthesis Waveform Generator,
sections 3.2 and 4.1, where 10 of 38 and 8 of 32 phase bits address the table).
Here the fraction f of s - m plays the phase. Its top 10 bits address 1,025
entries of 2\ :sup:`f`, the next 14 bits interpolate linearly between two
entries, and the last 8 bits are dropped. The terms of the budget, as relative
errors of one probability p, are listed below.

=========================================  ==========================  ======================
term                                       bound                       relative to p
=========================================  ==========================  ======================
dropped fraction bits f[7:0]               2^-24 x ln 2                2^-24.5
linear interpolation over 2^-10            (ln 2)^2 x 2^-20 / 8        2^-24.1
table entries, 30 fraction bits            2^-31                       2^-31
rounding p to 24 significand bits          2^-24                       2^-24
score fraction truncated at 2^-32          2^-32 x ln 2                2^-32.5
product alignment, 36 bits below the bound 256 x 2^-36 of the bound    2^-28 of the largest product
=========================================  ==========================  ======================

The exponential's own error is at most about 2^-23 (measured 2^-23.04 over
2,020,000 points by ``model_unit``), and the reciprocal's about 2^-21.6. Each
FP32 accumulation adds at most half a unit in the 24th bit of the running sum,
and split-K keeps every running sum to one partition (64 pages by default).
Rounding the output to BF16 adds half a BF16 ULP. Against an output ULP of
2^-8 of the output, the terms before the final rounding are near 2^-12 ULP
relative to the spread of the outputs. They move an output past 1 ULP only when
the output nearly cancels (its magnitude far below the spread of its
column), which the runs below show to happen for about 0.02% of outputs at
131,072 tokens.

The figures below were measured by ``make accuracy`` on the C++ model with
zero-mean random inputs, G = 8, T = 1, the default partition size and seed 1
(512, 1,024 or 2,048 outputs per run). Each cell gives the fraction of outputs
within 1 BF16 ULP of float64 attention on the same rounded inputs and the
largest distance in ULP.

=============  ====================  ====================  ====================
run            L = 256               L = 4,096             L = 131,072
=============  ====================  ====================  ====================
BF16, D = 64   100% / 0.499          100% / 0.498          99.80% / 2.502
BF16, D = 128  100% / 0.501          100% / 0.499          100% / 0.500
BF16, D = 256  100% / 0.500          100% / 0.924          100% / 0.500
FP8, D = 64    100% / 0.499          100% / 0.499          100% / 0.499
FP8, D = 128   100% / 0.499          100% / 0.500          100% / 0.500
FP8, D = 256   100% / 0.500          100% / 0.513          99.95% / 2.738
=============  ====================  ====================  ====================

The BF16 run at D = 64 and 131,072 tokens misses the 99.9% target with one
output of 512 (row 6, column 34, model -6.566e-8 against -6.449e-8, 2.5 ULP).
That output nearly cancels, at about 10^-3 of the typical output. Three more
runs of the same shape with T = 8 (4,096 outputs each, seeds 11 to 13) gave 0,
1 and 0 misses, about 0.02%. No output is beyond 4 ULP. The miss is listed in
section 10. A variant of the model with 28-bit significands in the accumulators,
the merge bank and the partial sums cleared both misses. It was measured on a
copy of the model only and is not part of this specification.

The same holds at the top level. Over seeds 1 to 12 of ``top_random`` (about
493,000 outputs of mixed shapes and contexts up to a few hundred tokens) 3
outputs were beyond 1 ULP and 2 beyond 4 ULP (26.7 and 25.2 ULP), all nearly
cancelling, while the engine matched the model bit for bit. With FP32
accumulators the bound of no output beyond 4 ULP therefore fails for about 4 in
a million outputs of zero-mean data. The failing seeds stay in the suite and are
listed in section 10.

6.4 Measured results
--------------------

.. include:: measured.rst
