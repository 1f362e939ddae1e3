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

A tracker entry is held from the cycle its burst issues to the cycle after its
last beat, which is the read latency plus 5 cycles (the AR register and four
beats). Each entry carries 4 cycles of its manager's data, so a manager runs at
the full rate while 4 times its entries reach the read latency plus 5. The 64
entries of a manager cover 256 cycles, or a read latency of up to 251 cycles.

The normal class may hold 60 entries per manager, which cover 240 cycles and
keep the full rate up to a read latency of 235 cycles. At 250 cycles a manager
runs at 240/255 of its rate, and the 4,096-token context above takes 17,877
cycles against the limit plus the 50 added cycles of latency, 18,094
(``make test`` (``top_meas_4k_lat250``)). The share is not larger because every
entry beyond the 205 cycles of a 200-cycle latency adds a burst to the memory's
queue and 4 cycles to every client read issued behind it. The append source
takes four such round trips, so the 256-token context with an eight-token
append at G = 1 and D = 128 (``top_append_meas_256_t8_bf16``) took 1,455 cycles
with a share of 61, against the limit of 1,450, and 1,439 with 60. One of
the four entries left is kept for the first key read of a high command
(section 5.4.2), and high page data may take the other three.

6.2 Latency of a 256-token context
----------------------------------

The 256-token target is 1,450 cycles from the acceptance of the descriptor (the
cycle its last read beat is taken) to the handshake of the completion record's
AW, with 200 cycles of read latency and 100 cycles of write-response latency.
The path is listed below stage by stage for BF16, G = 8 and D = 128.

.. include:: latency_path.rst

6.3 Error budget
----------------

The accuracy target is stated against float64 attention on the same rounded
inputs: at least 99.9% of outputs within 1 BF16 ULP and none beyond 4 ULP. An
output that nearly cancels, with a magnitude far below the spread of the values
its column averages, has an ULP far below that spread. Every error term that
scales with the values rather than with the output must therefore stay far
below the spread, and the widths of section 4 were chosen for that. The
exponential follows the phase-to-amplitude converter of a DDS generator, in
which the top bits of an accumulated phase address a table of one period
(DDSWG: Direct Digital Synthesis Waveform Generator, sections 3.2 and 4.1).
Here the fraction f of s - m plays the phase. Its top 10 bits address the
coarse table, the next 10 the fine table, and the last 12 interpolate within
the fine table, so unlike the converter no phase bit is dropped.

The terms are listed below with their bounds and their measured contributions.
Each contribution was measured by ``make accuracy`` with that stage bit-exact
and every other stage exact (long double), as the largest error over the
budget's runs divided by the RMS of the values the row sees in that column. The
runs are BF16 at D = 64, 128 and 256 and FP8 at D = 64 and 256 with 4,096
tokens (G = 8), BF16 at D = 64 with 4,096 tokens in partitions of one page
(255 merges), BF16 and FP8 at D = 64 and FP8 at D = 256 with 131,072 tokens
(G = 2), all with zero-mean inputs and seed 1. The last column gives the
largest error of the stage in ULPs of the output over the same runs. A 0 means
no error above that of the study with every stage exact, which reproduces
float64 attention to 2\ :sup:`-51` of the spread.

===============================  =============================================  =========  =========  =========
term                             bound                                          BF16       FP8        ULP
===============================  =============================================  =========  =========  =========
query store                      BF16 kept, c applied after the sum             0          0          0
aligned sum                      D x 2^(E-290) x abs(cs) per score (log2)       2^-47.1    0          2^-26.9
combined scale                   2^-32 of the score, FP8 only                   0          2^-32.6    2^-13.5
16.32 score floor                2^-32 per score (log2 units)                   2^-37.6    2^-35.7    2^-13.0
exponential                      4.9 x 2^-40 of y, 2^-37.7 of p                 2^-44.3    2^-43.0    2^-20.0
p floor and pv flush             2^-107 of the largest abs(v) seen              0          0          0
p and pv rounding                2^-32 of p, another 2^-32 of pv with FP8       2^-36.5    2^-34.6    2^-10.4
accumulation                     one LSB per token, 2^-43 of the running peak   2^-44.4    2^-43.3    2^-20.2
finalize and merge wide adds     two LSBs per wide add                          2^-41.2    2^-42.7    2^-18.7
l and the reciprocal             2^-21.6 + 2^-24 per FP32 add, of the output    2^-25.3    2^-24.2    2^-13.0
BF16 rounding                    half an ULP, 2^-9 of the output                2^-12.0    2^-10.3    0.500
===============================  =============================================  =========  =========  =========

Only the BF16 rounding reaches a visible size, and the largest term before it
stays near 2^-10 ULP. The term of l and the reciprocal scales with the output,
so it moves an output by a small fraction of its own ULP whatever the output's
size (the reciprocal by at most 2^-13.6 ULP). The terms that scale with the
values stay below 2^-32 of the spread, so an output must cancel to about 2^-24
of its column's spread before they reach 1 ULP. With every stage bit-exact the
study equals the model's outputs bit for bit.

The widths follow from these terms. The query is kept as BF16 and the scale
multiplies the exact sum once per score, so the query store adds nothing and
the score is truncated only once. Each aligned product keeps 22 bits below the
product of the row's largest exponents, which holds the alignment error inside
the budget while ``|cs| x max|q| x max|k|`` stays within 2\ :sup:`14` / D
(section 4.9). The combined scale keeps a 32-bit significand. Its rounding
differs between pages with different K scales, so it does not cancel in the
normalization and becomes the largest value-scaled term with FP8 keys. With a
24-bit significand ``make accuracy`` found nearly cancelling FP8 outputs up to
20.1 ULP from float64. p keeps a 32-bit significand, and the two-table
exponential is kept an order of magnitude below it. The wide accumulator
rounds to nearest with a 48-bit mantissa, so its error is unbiased and about
2\ :sup:`-44` of the running peak, and the wide add moves up only when a
mantissa reaches 2\ :sup:`45`, so the merge keeps that resolution over any
number of partitions. The running sum l, its page tree and the reciprocal stay
at FP32, because their error is relative to the output and far below its ULP.
The area cost of these widths is reported by ``make synth``.

The figures below were measured by ``make accuracy`` on the C++ model with
zero-mean random inputs, G = 8, T = 1, the default partition size (64 pages)
and seed 1 (512, 1,024 or 2,048 outputs per run). Each cell gives the fraction
of outputs within 1 BF16 ULP of float64 attention on the same rounded inputs
and the largest distance in ULP.

=============  ====================  ====================  ====================
run            L = 256               L = 4,096             L = 131,072
=============  ====================  ====================  ====================
BF16, D = 64   100% / 0.499          100% / 0.498          100% / 0.499
BF16, D = 128  100% / 0.500          100% / 0.499          100% / 0.500
BF16, D = 256  100% / 0.500          100% / 0.500          100% / 0.500
FP8, D = 64    100% / 0.499          100% / 0.499          100% / 0.499
FP8, D = 128   100% / 0.499          100% / 0.500          100% / 0.500
FP8, D = 256   100% / 0.500          100% / 0.499          100% / 0.500
=============  ====================  ====================  ====================

``make accuracy`` also runs 3,456 short commands of mixed shape (seeds 1 to
3,456, BF16 and FP8, D = 64, 128 and 256, G and T from 1 to 8, contexts up to
1,024 tokens, every mask mode, some with a window or with partitions of 1 to 4
pages). Of their 10,064,832 outputs none is beyond 1 ULP, and the largest
distance is 0.523 ULP (FP8, D = 256, 645 tokens, seed 3,018). No output of
either measurement misses the target.

6.4 Measured results
--------------------

.. include:: measured.rst

6.5 Synthesis and timing
------------------------

``make synth`` synthesizes and times the default build in three levels with the
OpenROAD flow for ASAP7 and the project's SDC (3.0 ns clock), because the flat
design does not fit one synthesis run. Every level uses the same flow
configuration and SDC. The levels are listed in ``syn/units.mk``.

* Leaves are synthesized and timed alone. OpenSTA then writes each leaf's
  netlist as a Liberty timing model per corner (``write_timing_model``), and
  an abstract LEF is written from the model so that OpenROAD can link it.
* Parents (the score array, the output array, the softmax unit, the merge and
  finalize unit and the query loader) are synthesized with their replicated
  cells taken from the leaf models. The cell's source is left out of the run,
  so the slang front end takes the cell from the model's Liberty view, and every
  cell type is mapped once instead of once per instance. Each parent is then
  written as a model in turn.
* The top (``ew_top``) holds every unit as its model. Its register-to-register
  paths are the paths between units, timed with the delay inside each unit.

Setup and hold are timed at the slow corner (WC) and the fast corner (BC), and
each corner reads the models written for it. The SDC places an external delay
of 30% of the period on every port of the design being run. Below the top that
budget stands for the parent, and a port path of a leaf or a parent is timed
again through the unit's model one level up, so it is reported for
information. Register-to-register setup paths at every level and every setup
path group at the top must have no negative slack.

Timing is taken before placement, with an ideal clock and without wire
parasitics, so the setup slack is optimistic. Hold is checked with the SDC's
10 ps of hold uncertainty and repaired after clock tree synthesis in
``make pnr``, so the hold figures below are given for information. ABC leaves
the reset net unbuffered and sees a model cell as one load, so the timing step
first buffers the design with ``repair_design -pre_placement``, and reset
recovery and removal are timed with the data pins. Every output carries the
minimum output delay of -200 ps of section 6.5.3, so before the clock tree the
worst hold slack of nearly every unit is about -120 ps at WC and -170 ps at
BC.

A leaf's row gives the cells and area of its synthesis. Its Liberty model
also holds the buffers of its timing step, so a parent's area counts each
model instance at the model's area, and the area of the design with every
model expanded is larger than the sum of the synthesis areas (the 512
``ew_out_mac`` models of the output array take 866.7 um2 each against the
828.7 um2 of the leaf's row).

Run time is the elapsed time of a unit's synthesis and timing steps, and peak
memory the largest resident size of any of those steps. They were measured
with three units run at once (``make synth SYN_JOBS=3``) on a shared machine
with eight cores, beside three layout runs and testbench builds at a load of
10 to 15, so they are upper bounds.

The figures below come from one pass of ``make synth SYN_JOBS=3`` over every
leaf, parent and the top on ``73f7797``. No register path or path group of any
level has negative setup slack at either corner, and no port path of a leaf
misses its budget one level up. The whole design has 8,038,260 cells and
1,123,348.1 um2 with every model expanded.

6.5.1 Leaves
~~~~~~~~~~~~

The leaf results are listed below. The four setup columns give the worst slack
of each path group at WC, followed by the worst setup slack at BC and the
worst hold slack at each corner, all in picoseconds ("none" marks a group
without paths). The landing register of each side of ``ew_kv_stage`` holds
two landed beats (section 5.5). Its worst input path runs from a landing beat's
data (``stage_wr_i``) through the largest BF16 exponent into a register file
macro of the key exponents (+262.9 ps).

========================  =======  ========  ==========  =========  ==========  =========  ========  =======  =======  =======  =======
unit                      cells    area um2  reg to reg  in to reg  reg to out  in to out  BC setup  WC hold  BC hold  minutes  peak MB
========================  =======  ========  ==========  =========  ==========  =========  ========  =======  =======  =======  =======
``ew_out_mac``            7,057    828.7     1,755.0     862.8      932.6       874.2      1,020.3   -119.5   -165.1   0.5      328
``ew_out_bank``           2,356    298.2     2,274.7     1,399.0    1,820.4     913.4      1,038.5   -122.2   -166.8   0.3      311
``ew_score_row``          70,043   8,391.4   1,511.8     703.9      1,950.6     none       1,411.7   -121.8   -166.6   11.4     772
``ew_score_scale``        10,804   1,308.6   1,530.5     531.6      1,950.7     none       1,324.9   -121.8   -166.6   1.4      343
``ew_softmax_exp2``       27,914   3,112.2   1,430.0     1,103.0    1,950.7     none       1,606.2   -121.7   -166.5   2.5      437
``ew_softmax_sum``        18,629   2,111.9   205.6       1,565.0    1,947.4     none       1,644.3   -129.7   -171.5   1.5      390
``ew_fp8_vscale``         6,181    743.3     1,717.6     783.7      1,950.6     none       1,448.3   -121.7   -166.5   0.8      322
``ew_merge_lane``         15,749   1,869.5   1,078.9     43.7       638.3       none       1,094.3   -95.9    -154.8   3.0      386
``ew_merge_prep``         23,662   2,594.4   1,303.7     1,201.1    1,926.0     none       1,640.4   -129.7   -171.5   7.6      465
``ew_cmd_proc``           62,461   8,837.2   1,680.8     946.8      1,267.5     1,126.6    1,138.8   -129.7   -171.5   3.2      665
``ew_sched``              14,872   2,207.0   1,660.7     888.9      1,696.3     1,037.7    1,099.4   -129.7   -171.5   2.1      400
``ew_bt_walker``          39,298   5,064.5   1,910.5     1,228.4    1,462.8     805.4      985.3     -129.7   -171.5   7.1      556
``ew_kv_fetch``           86,130   11,125.4  1,221.7     607.2      1,281.8     596.4      878.9     -129.7   -171.5   8.3      846
``ew_kv_stage``           128,570  77,320.1  891.1       262.9      1,445.5     none       1,184.5   -129.7   -171.5   11.4     1,159
``ew_susp_store``         36,542   41,048.0  2,357.9     1,597.8    1,771.0     none       1,810.8   -129.7   -171.5   3.6      623
``ew_write_path``         20,605   2,862.1   1,991.7     1,260.4    1,599.1     977.0      1,064.7   -129.7   -171.5   1.1      438
``ew_append``             54,313   8,425.4   721.2       1,166.8    867.1       none       1,473.6   -129.7   -171.5   2.9      620
``ew_stats``              14,718   2,108.6   1,626.3     1,325.9    1,705.9     635.2      909.3     -61.9    -138.1   0.8      382
``ew_fp8_scale``          20,236   2,512.8   2,165.0     1,126.1    1,610.1     685.4      931.2     -96.4    -154.5   0.9      414
``ew_csr``                4,354    578.0     2,164.1     1,307.6    1,274.2     none       1,688.4   -129.7   -171.5   0.5      320
``ew_score_convert_syn``  3,010    330.9     2,003.5     2,020.0    1,950.8     none       2,004.7   -121.6   -166.5   0.3      313
========================  =======  ========  ==========  =========  ==========  =========  ========  =======  =======  =======  =======

Before the changes to the area of ``ew_kv_stage`` described below, ``make
synth UNIT=ew_kv_stage`` on ``907edc3`` gave 175,718 cells and 81,862.8 um2, and its
setup slack was +744.4 ps on register paths and +279.8 ps on input paths at
WC and +1,182.7 ps at BC.

Before the suspend store stopped copying save beats and gathering restore
words (section 5.9), the pass on ``4f6fe49`` gave it 55,469 cells and
44,937.8 um2. Its 24 macros take 36,417.6 um2, so the logic outside them went from
8,520.2 um2 with 12,108 flops to 4,630.4 um2 with 5,270 flops, of which the
restore beat's output register holds 3,904 and the row state 1,264.

Before the read trackers of ``ew_kv_fetch`` were narrowed, ``make synth
UNIT=ew_kv_fetch`` on ``907edc3`` gave 101,433 cells and 12,878.1 um2 and the
same setup slacks as the pass on ``4f6fe49`` (reg to reg +1,317.2 ps, in to reg
+598.7 ps, reg to out +1,349.2 ps, in to out +518.4 ps, BC +850.1 ps). The
flow keeps the unit's hierarchy, and its cells and area per part before the
change and in the pass on ``73f7797`` are listed below.

====================================  ============  ==========  ===========  =========
part                                  cells before  um2 before  cells after  um2 after
====================================  ============  ==========  ===========  =========
read trackers (two)                   61,206        7,413.1     46,344       5,699.0
read managers without trackers (two)  15,148        1,890.9     14,597       1,842.6
planner and its intake register       13,397        1,936.7     13,464       1,944.4
first-key buffer and top level        10,923        1,556.9     10,966       1,558.8
client arbiter                        759           80.6        759          80.6
``ew_kv_fetch``                       101,433       12,878.1    86,130       11,125.4
====================================  ============  ==========  ===========  =========

A tracker entry held 48 bits, although a page burst needs 35 (class, side,
unit, beat count, response, the stale and drop marks, and command, pass and
page for the marks) and a client read needs its client and tag, which now
share the page bits. The burst length was stored only for an assertion. Each
entry also compared its position with a failing page chosen by its command
from four, where only two pages (one per port) can fail in one cycle. The
parts were estimated outside the make targets by Yosys on ``ew_rd_tracker``
alone (``synth``, then ``dfflibmap`` and ``abc`` on the ASAP7 RVT slow-corner
Liberty files), which maps one tracker to 22,899 cells and 3,133.0 um2 before
the change and 17,174 cells and 2,356.5 um2 after it, so these figures compare
only with each other. Removing a part from a copy of the tracker saved the
amounts listed below.

==========================================  ======  =======
part removed                                cells   um2
==========================================  ======  =======
per-entry abort compare                     7,165   714.9
per-entry suspend cut compare               2,740   301.7
client and tag fields                       2,743   447.3
burst length field                          363     74.2
abort compare with two positions, not four  2,480   242.2
==========================================  ======  =======

After the change the entry flops of a tracker are 2,240 (848.7 um2 with the
85 other flops). The two per-entry position compares remain the largest logic
of the tracker, because an abort or a cut marks every outstanding burst of
its command at or after a page in the cycle it is seen. The 13-bit page
numbers and the compares that use them take about 1,300 um2 per tracker in the
estimate above, and a cheaper scheme would change how stale bursts are marked.

``ew_fp8_scale`` and ``ew_csr`` are parts of ``ew_kv_stage`` and
``ew_cmd_proc``. The timing wrapper ``ew_score_convert_syn`` is timed only. It
places the register-free score conversion between the product and plan
registers of the score array's stage 6 and a register that stands for the
FIFO write. The area of ``ew_kv_stage`` includes its 40 RAM macros and that of
``ew_susp_store`` its 24 (1,517.4 um2 each). ``ew_kv_stage`` also holds 22
register file macros (twenty ``fakeregfile_32x46`` of 82.4 um2 and two
``fakeregfile_64x64`` of 229.4 um2).

The worst register path of the row sum runs from the scaled sum
(``scaled_q``) into the bank sum register (+205.6 ps), and that of merge and
finalize from a stage's job fields into the lanes' ``dcode_i`` (+731.9 ps).
The row sum takes its token into a register at its input and hands its sums
out from registers (section 5.7), so its ports meet a register or a rescale,
and its worst input path runs from ``part_shift_i`` through the partition
sum's rescale into ``part_scaled_q`` (+1,565.0 ps).

The staging buffer's 64 KB of key and value slots and its append store are 40
macros (60,696 um2 of its 77,320.1 um2), and its page jobs and key exponents
are 22 register file macros (2,107 um2). Its cells are divided among its
modules as listed below, from the synthesis reports of ``make synth
UNIT=ew_kv_stage`` on ``907edc3`` (before) and ``7723e44`` (after).

==============================================  ========  ========
module                                          before    after
==============================================  ========  ========
``ew_kv_stage_side``, keys                      59,579    38,097
``ew_kv_stage_side``, values                    58,770    38,590
``ew_kv_stage_kexp``, key exponents             18,440    12,919
``ew_kv_stage_e4m3``, two FP8 converters        3,905     3,916
``ew_fp8_scale``, scale store                   20,180    20,180
``ew_kv_stage``, page records and job stores    14,778    14,802
macros and their wrappers                       66        66
total                                           175,718   128,570
==============================================  ========  ========

Within a side the logic was divided by group with Yosys alone, outside the
make targets (``synth -flatten -noabc`` on ``ew_kv_stage_side`` of the default
build, counting the generic gates and flops of each source line). ABC maps
these 24,546 generic cells of the values side to 38,590 cells, mostly because
a two-input mux becomes two cells. The groups of the values side are listed
below with an estimate of what each needs, and the key exponents of the keys
side are listed in the last row.

===========================================  ========  ========  ========
group (generic cells)                        before    after     estimate
===========================================  ========  ========  ========
bank write data, address and enables         12,639    4,455     4,400
landing registers and their select           1,396     2,420     2,350
chunk select (banks, append store, format)   9,472     5,377     5,400
FP8 conversion                               3,136     3,136     1,300
unit readiness and the page's units          8,588     6,860     5,500
output stage                                 1,088     1,089     1,090
issue sequencer, store and stage registers   614       616       600
no source line (inverters, reductions)       1,097     583       none
key exponents (keys side only)               23,532    14,256    13,000
===========================================  ========  ========  ========

The estimate takes a 256-bit two-way select per bank between the landing and
held beat of its half, one 512-bit select of the beat landing in each half,
1,024 landing flops, a five-way select of 1,024 bits from four banks or the
append store, a select of the FP8 half, the format select and 1,024 output
flops. Readiness needs 512 flops written from four done records through a
decoder each, and the page's units. The key exponents need, for each of the
two landing beats and the store write, 31 maxima of 8-bit BF16 exponents and
63 maxima of 4-bit FP8 exponent fields.

The excess was found in four places and removed without a change at the ports
or in cycle timing.

* Every bank took its write data from a four-way select of both ports'
  landing and held beats. Two beats landing together are in different halves
  of the banks and a held beat is written in the next cycle, so each half now
  selects its landing beat once and keeps it in one landing register that loads
  in every cycle, and a bank selects between two beats. The select now depends
  on the landing registers only, not on the chunk read, which raised the
  register setup slack from +744.4 ps to +891.1 ps.
* An FP8 chunk was taken from the banks by an eight-way select beside the
  four-way select of the BF16 chunk. It is now one half of the BF16 chunk.
* The key exponent logic formed the FP8 code of every byte, with an adder
  each, before the maximum. The code is now formed once from the largest
  exponent field, any NaN and the OR of the mantissas. The append rows' maxima
  share one comparator, and a token's FP8 code is converted once after its
  maximum.
* Readiness read the page's units at each done record's unit. Each unit now
  takes its done through one decoder per record, and the page's units are a
  rotated run of ones. This saved about 2,200 generic cells of a side but only
  about 450 cells of the unit after ABC.

The flow maps the FP8 conversion to about 1,960 cells per side. A form with the
exponent sum written out gave the same count in a Yosys and ABC run of the
converter alone, so it was left. The worst input path (+262.9 ps) runs through
BF16 exponent maxima that were not changed, and it read +309.4 ps on
``2f40f6b``, whose key exponent logic is the same. The scale store and the
page records were not examined.

The append writer had 171,456 cells and 21,695.7 um2 in the pass on
``6dd30bb``, before four changes to its area. The landing FIFO keeps its beat data in two register files of eight words (24
``fakeregfile_32x46`` macros) instead of 8,352 flops, and a BF16 beat reads
its data there as it leaves, so the beat pipeline holds no data. The
quantizer has eight lanes and takes an FP8 beat in four cycles. The
descriptor fields are kept once per command slot instead of in every class
queue entry and in a copy per class. The effect was estimated outside the
make targets by Yosys on ``ew_append`` alone (``synth``, then ``dfflibmap``
and ``abc`` on the ASAP7 RVT slow-corner Liberty files with the flow's
excluded cells left out), on the RTL before and after the changes, and is
listed below. This mapping gives fewer cells and less area than the flow
(125,027 cells and 18,131.8 um2 before the changes, against the flow's
171,607 cells and 21,719.3 um2 on the same RTL), so its two columns compare
only with each other.

==================================  ============  ==========  ===========  =========
part                                cells before  um2 before  cells after  um2 after
==================================  ============  ==========  ===========  =========
quantizer                           41,768        5,480.1     10,435       1,370.1
landing FIFO and beat pipeline      51,137        8,024.7     8,255        952.4
landing register files              none          none        24 macros    1,977.9
class queues                        16,994        2,608.2     158          23.4
descriptor fields and sequencers    15,128        2,018.8     21,387       2,900.8
``ew_append``                       125,027       18,131.8    40,259       7,224.7
==================================  ============  ==========  ===========  =========

The descriptor fields of the four slots (495 bits each) and their selection by
each class's current slot are now the largest part. The FP8 append of eight
tokens at D = 128 takes 1,395 cycles (``top_append_meas_256_t8_fp8``), in part
because its last landed beats leave the FIFO one per four cycles.

6.5.2 Parents and top
~~~~~~~~~~~~~~~~~~~~~

The parent and top results are listed below in the same form. A parent's cell
count holds each model instance as one cell, and its area includes the area of
its models.

==================  =======  ===========  ==========  =========  ==========  =========  ========  =======  =======  =======  =======
unit                cells    area um2     reg to reg  in to reg  reg to out  in to out  BC setup  WC hold  BC hold  minutes  peak MB
==================  =======  ===========  ==========  =========  ==========  =========  ========  =======  =======  =======  =======
``ew_score_array``  98,962   91,402.3     1,197.5     1,159.2    1,376.1     614.2      890.5     -121.5   -166.4   8.0      983
``ew_out_array``    137,410  612,982.7    1,597.6     1,139.4    1,146.1     359.2      780.2     -129.7   -171.5   13.4     1,526
``ew_softmax``      147,270  71,265.1     932.2       1,165.6    1,344.5     733.6      956.4     -98.2    -155.8   14.6     1,247
``ew_merge_fin``    58,765   131,509.6    731.9       1,362.3    1,528.0     690.4      931.0     -121.8   -166.6   4.6      1,213
``ew_query_load``   219,744  41,973.0     1,405.4     959.2      1,058.0     577.0      876.4     -129.7   -171.5   8.7      1,897
``ew_top``          121      1,123,348.1  187.9       660.8      1,670.6     none       1,016.9   -127.5   -127.5   1.2      1,052
==================  =======  ===========  ==========  =========  ==========  =========  ========  =======  =======  =======  =======

The query loader's worst register path runs from a landed beat
(``land0_data_q``) through the beat's exponent maximum into ``land1_exp_q``
(+1,405.4 ps), and its worst register-to-port path from the buffer pointer
(``cur_ptr_q``) through the mask logic to ``mask_o`` (+1,058.0 ps). The chunk
read from ``q_chunk_sel_i`` into ``q_chunk_o`` is its worst path (+577.0 ps
from port to port).

The worst register path of the output array runs from a cell's staged
accumulator (``stage_acc_q``) into the multiply-add cells' ``read_acc_i``
inputs (+1,597.6 ps after buffering), that of the softmax unit from the read
side's buffer half (``rsel_o``) into an exp2 row's score input (+932.2 ps),
and that of the score array from the stage 1 key register (``s1_key_q``) into
the rows' significand inputs (+1,197.5 ps). The softmax unit's worst port path
runs from ``cut_i`` to ``score_ready_o`` (+733.6 ps), because a score that a
cut makes stale is taken and dropped at the unit's input in the same cycle.

The top holds 121 cells, its 14 unit models, the buffers that the timing step
inserts and the wires between them, so its paths are the paths between
units. Every path group passes at both corners. Its worst register path runs
from the append writer's store ready (``app_ready_o``) through the abort of a
failed append into the fetch engine's ``drop_pass_i`` (+187.9 ps), and its
worst input path from ``m_axi_rd0_arready_i`` into the query loader's
``rd_req_ready_i`` (+660.8 ps).
The restore path from the suspend store into the output array meets a
register at the output array's input (section 5.7), so it does not carry the
load of the 1,024 lane cells.

The query loader holds 67,897 flops (24,700 um2), of which 65,536 form the
query store. Before the leaf cells had models, the flow's slang front end (run
with ``--keep-hierarchy``) made every instance of a replicated cell a module
of its own and mapped each one separately, about one minute per merge lane.

Each port's beats land in that port's half of every query store row (section
5.6), so a store bit has one write source instead of two, and its hold select
is registered beside its write select, so that the bit maps to one AND-OR cell
instead of three cells. The flow counts 219,744 cells and 41,973.0 um2 for the
unit, where the RTL before this arrangement had 460,267 cells, 59,671.3 um2 and
85.7 minutes of synthesis. The change was first estimated by a
Yosys run on ``ew_query_load`` alone, outside the make targets, which reads the
default build with ``read_slang``, runs ``synth -flatten`` and maps onto the
flow's slow-corner ASAP7 cells with ``dfflibmap`` and ABC's default script at a
3,000 ps delay target. The flow's speed script and buffering are left out, so
its counts are lower than those of ``make synth``. The chunk read is the
difference from a copy whose ``q_chunk_o`` is tied to zero and whose store is
brought out to a port. The estimates before (``6dd30bb``) and after the change
are listed below.

=========================================  ============  ==========  ===========  =========
part                                       cells before  um2 before  cells after  um2 after
=========================================  ============  ==========  ===========  =========
flops                                      68,043        24,803.8    68,295       24,899.4
store writes, beat bounds, masks, control  209,136       19,350.2    78,011       9,775.5
chunk read into ``q_chunk_o``              41,177        6,115.1     36,179       4,781.9
whole unit                                 318,356       50,269.1    182,485      39,456.8
=========================================  ============  ==========  ===========  =========

What is left is close to the floor of a flop store. The 65,536 store flops
each need a hold cell, because the ASAP7 flops have no enable, and each of the
8,192 output bits selects among eight words. The unit therefore stays above the
60,000 cells that one layout run can take (section 6.5.3). Register file
macros would replace the flops and their hold cells, but their read data
follows the address by a cycle, while the score array reads the chunk in the
cycle it selects it (section 5.6).

6.5.3 Layout
~~~~~~~~~~~~

``make pnr UNIT=<unit>`` takes one unit of the small build through the stock
OpenROAD flow for ASAP7 (floorplan, placement, clock tree, global and detailed
routing) with the flow configuration and SDC that synthesis uses. The design is
far above the 40,000 cells that one run can hold on the project's machine,
where about 60,000 cells take 18 GB, so the units are laid out one at a time.
After the flow, ``syn/corners.tcl`` reads the routed layout with its extracted
parasitics and reports the worst setup and hold slack of each corner.
``tools/pnr_check.py`` then fails the run on a missing report or section, an
incomplete detailed route, a router DRC violation, negative slack at either
corner or a port bit without both a minimum and a maximum delay.

The SDC places a maximum delay of 30% of the period on every port except the
clock. The clock uncertainty is 50 ps for setup and 10 ps for hold, because
cycle jitter does not enter a check made on one edge and the propagated clock
carries the skew once the tree is built. The flow repairs hold to a margin of
30 ps (``HOLD_SLACK_MARGIN``), since routing changes the skew by a few
picoseconds after the last repair.

The routed clock tree can reach the flops earlier than the estimate of the
global route on which hold was last repaired, and an output path carries that
difference whole, while a path between two flops of the unit sees only the
difference of two branches. ``make pnr`` therefore takes ``OUT_HOLD_MARGIN``
(0 unless given), by which the layout's minimum output delay is made earlier
for the repairs. The report of ``syn/corners.tcl`` reads the SDC again
without it, so the sign-off figures below are timed on the constraint itself.
A run of ``ew_out_bank`` with a margin of 40 ps stopped after global routing
at the resizer's limit on inserted buffers (RSZ-0060), so the margin is given
only to a unit whose outputs need it. A repair after detailed routing on the
extracted parasitics was tried on ``ew_out_bank`` and is not part of the
flow, because the resizer's update of the routed design crashed the router
with two threads, and the incremental detailed route that followed with one
thread left broken nets.

The hold budgets of two neighbouring units compose. A port changes no earlier
than 200 ps after the clock edge at the unit's clock pin, counting the
driving unit's own clock tree, so every input has a minimum delay of +200 ps
and every output a minimum delay of -200 ps. A receiver may assume what the
driver must show, and the two runs together check every hold path between
units without a top-level layout. 200 ps is about the insertion delay of a
unit's clock tree at the slow corner (69 to 139 ps in ``ew_sched``, 197 ps in
``ew_bt_walker``), so a unit with a short tree pads its outputs and a unit
with a long tree pads its inputs. The reset port is timed like any other input
below the top, where it carries the synchronizer's output, and recovery and
removal are checked at both corners. Only at the top, where ``rst_ni`` reaches
nothing but the synchronizer's clear pins, is the port a false path.

Layouts before ``bdea50b`` took the minimum output delay as +150 ps, which no
hold check can fail, false-pathed the reset port in every run, and from
``b9657b7`` raised the minimum input delay after the clock tree by the unit's
earliest sink arrival (``syn/port_latency.tcl``, no longer part of the flow).
Their hold results therefore do not compose and are superseded by the runs
under the present SDC.

The layout results are listed below, with the worst slack of each corner in
picoseconds, the run time as the sum of the flow's steps in minutes, the memory
as the largest peak of one step, the result of ``tools/pnr_check.py`` and the
commit the run was made on. Every run used two cores of the shared machine and
ran beside two or three other layout runs and the testbench builds, at a lower
priority than the builds, so the run times are upper bounds. The hold column
counts the buffers that hold repair inserted after the clock tree and after
global routing.

====================  =======  ========  ========  =======  ========  =======  =====  =======  ====  =====  ========  ============================================
unit                  cells    area um2  WC setup  WC hold  BC setup  BC hold  hold   minutes  GB    check  commit    target
====================  =======  ========  ========  =======  ========  =======  =====  =======  ====  =====  ========  ============================================
``ew_out_mac``        8,486    928.6     +531.1    +84.0    +863.1    +6.5     535    13       2.9   pass   bdea50b   ``make pnr UNIT=ew_out_mac PNR_CORES=2``
``ew_out_bank``       4,091    419.6     +487.3    +94.7    +832.5    +15.3    328    6        1.8   pass   bdea50b   ``make pnr UNIT=ew_out_bank PNR_CORES=2``
``ew_sched``          21,426   2,721.6   +762.6    +68.3    +1,044.4  +2.1     2,391  61       6.0   pass   bdea50b   ``make pnr UNIT=ew_sched PNR_CORES=2``
``ew_score_scale``    11,959   1,378.2   +630.8    +91.7    +1,408.0  +7.6     201    34       3.6   pass   bdea50b   ``make pnr UNIT=ew_score_scale PNR_CORES=2``
``ew_stats``          17,971   2,311.6   +365.4    +68.4    +743.2    +3.1     280    56       5.5   pass   bdea50b   ``make pnr UNIT=ew_stats PNR_CORES=2``
``ew_fp8_vscale``     6,832    780.9     +773.9    +91.1    +1,477.3  +16.1    164    17       2.4   pass   bdea50b   ``make pnr UNIT=ew_fp8_vscale PNR_CORES=2``
``ew_merge_lane``     16,040   1,880.4   +201.3    +65.5    +1,161.6  +3.6     134    37       5.1   pass   bdea50b   ``make pnr UNIT=ew_merge_lane PNR_CORES=2``
``ew_softmax_exp2``   28,034   3,112.8   +1,196.9  +90.8    +1,681.5  +0.5     268    106      8.9   pass   bdea50b   ``make pnr UNIT=ew_softmax_exp2 PNR_CORES=2``
``ew_softmax_sum``    19,178   2,131.0   +77.8     +72.0    +1,618.5  +10.1    169    40       6.0   pass   4f6fe49   ``make pnr UNIT=ew_softmax_sum PNR_CORES=2``
``ew_csr``            7,798    810.0     +926.5    +48.2    +1,531.8  +11.9    253    64       2.5   pass   95fa440   ``make pnr UNIT=ew_csr PNR_CORES=2``
``ew_fp8_scale``      21,660   2,659.6   +291.9    +72.4    +720.4    +6.3     231    68       6.9   pass   907edc3   ``make pnr UNIT=ew_fp8_scale PNR_CORES=2``
``ew_bt_walker``      51,533   6,059.2   +620.4    +75.7    +908.8    +28.2    1,717  108      13.2  pass   907edc3   ``make pnr UNIT=ew_bt_walker PNR_CORES=2 OUT_HOLD_MARGIN=40``
``ew_write_path``     30,500   3,606.6   +768.1    +76.4    +1,005.3  +28.6    2,965  72       7.9   pass   436e72b   ``make pnr UNIT=ew_write_path PNR_CORES=2 OUT_HOLD_MARGIN=40``
``ew_merge_prep``     23,163   2,527.5   +692.7    +63.3    +1,385.0  +4.2     280    112      8.6   pass   436e72b   ``make pnr UNIT=ew_merge_prep PNR_CORES=2``
====================  =======  ========  ========  =======  ========  =======  =====  =======  ====  =====  ========  ============================================

Every run in the table routed every net with no router DRC violation, and every
port bit of each unit (329, 268, 2,173, 161, 110, 114, 120, 142, 132, 460, 1,285, 2,082, 2,468 and 467)
has a minimum and a maximum delay, the reset port included. The worst setup
path of ``ew_softmax_sum`` leaves 77.8 ps at WC. The composed hold budget costs area
where a unit drives its outputs straight from flops with a short clock tree.
``ew_out_bank`` grew from 2,765 cells and 322.4 um2 under the earlier SDC to
4,091 cells and 419.6 um2, and ``ew_out_mac`` from 7,380 cells to 8,486.

``ew_bt_walker`` is laid out with ``OUT_HOLD_MARGIN=40``. Its worst hold
paths run from the job output flops (``job_o``) to the ports, and a run
without the margin on ``4f6fe49`` missed hold at BC by 5.9 ps on them
(49,660 cells, 7,601 hold buffers), because the clock tree of the routed
layout reaches those flops earlier than the global route's estimate on which
hold was repaired. With the margin, hold repair inserted 1,717 buffers and
the routed layout keeps +28.2 ps at BC against the SDC itself. The flow's own
report times the outputs 40 ps earlier and gives -6.7 ps, so
``tools/pnr_check.py`` takes hold from the corner report alone when a margin
is given.

``ew_write_path`` is laid out with ``OUT_HOLD_MARGIN=40`` as well. A run
without the margin on ``285fd94`` missed hold at BC by 3.9 ps (27,757 cells,
433 hold buffers), and its worst path was not read. With the margin, hold
repair inserted 2,965 buffers and the routed layout keeps +28.6 ps at BC.

Of the command processor only its register block ``ew_csr`` has been laid
out. The other control units (``ew_cmd_proc``, ``ew_kv_fetch``,
``ew_kv_stage``, ``ew_append`` and ``ew_susp_store``) have
not been laid out, and neither have ``ew_score_row`` and the query loader,
whose sizes need their sub-blocks (for example a lane group of a score row)
to be laid out instead. A run of ``ew_susp_store`` on ``436e72b`` stopped in
global placement (GPL-0305, the placer diverged), which the flow relates to
numerical instability or a high placement density. Its 24 RAM macros are
placed by the flow's default macro placement at the core utilization of 40%,
and no other setting was tried.

6.5.4 Gate level
~~~~~~~~~~~~~~~~

No build of the engine synthesizes whole on the project's machine, because
every build keeps the full array of 8 rows by 64 lanes (the output array alone
holds 512 MAC cells of about 7,000 cells each). This was estimated from the
unit results above and not tried. The gate-level checks therefore stitch the
netlists of the units that hold control state into ``ew_top``, each from
``make synth`` at the default size (``1_2_yosys.v`` of each unit, section
6.5.1). Those units are listed below.

* The nine control leaves: ``ew_cmd_proc``, ``ew_sched``, ``ew_bt_walker``,
  ``ew_kv_fetch``, ``ew_kv_stage``, ``ew_susp_store``, ``ew_write_path``,
  ``ew_append`` and ``ew_stats``.
* The five parents of section 6.5.2: ``ew_query_load``, ``ew_score_array``,
  ``ew_softmax``, ``ew_out_array`` and ``ew_merge_fin``.
* ``ew_merge_prep``, a leaf cell of merge and finalize.

For each parent, its own netlist is the control state to check, and its leaf
cells stay RTL. The parent holds the unit's sequencing (page and token
counters, FIFOs, pointers and the valids of its pipeline), while its cells
are the replicated datapath of the rows and lanes (score rows and scale,
exponential, row sum, FP8 value scale, output banks and multiply-add cells,
merge lanes), whose registers are datapath registers and are not reset
(section 3.8). The row sum (``ew_softmax_sum``) is one of eight identical
cells but holds reset valid flags of its own pipeline, and it stays RTL too.
The merge preparation cell (``ew_merge_prep``) is used once and holds its own
busy flag and row state, so it is checked as a netlist of its own, in place of
its RTL inside merge and finalize. The query loader has no leaf cells, so its
netlist is the whole unit.

``make gate`` synthesizes any netlist that is missing or older than the RTL,
and ``GATE_SYNTH=no`` takes the netlists as they are (for example those of a
``make synth`` of the same commit in another folder). Yosys flattens each
netlist without changing a cell, and the RAM macros and the leaf cells of a
parent stay instances. The two checks then read the netlists in two forms:

* The reset check runs ``ew_top`` in Icarus with the flat netlists on the
  ASAP7 standard-cell models of the platform
  (``platforms/asap7/verilog/stdcell``), whose primitives propagate unknown
  values. Yosys reads the netlists as black boxes and the rest of ``ew_top``
  from the RTL (the reset synchronizer, the units left in RTL, the leaf cells
  of a parent netlist and the RAM simulation models) and writes it out as
  plain Verilog with its module hierarchy, so the units are wired exactly as
  in ``ew_top`` and every net of ``ew_top`` keeps its name.
* The top-level test replaces every cell by the function of its Liberty cell,
  read from the slow-corner Liberty files that synthesis used
  (``asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm``). A logic cell becomes
  an assignment of AND, OR and NOT terms, and a flop an ``always`` block on the
  state variable of its Liberty ``ff`` group. The unused inverted state of each
  Liberty flop is removed, and a netlist holding a clock gate, which has no
  Liberty function, is refused. Each netlist is verilated alone into a library
  (``--lib-create``), one at a time, and ``tb_top`` is built with those
  libraries in place of the units' RTL.

The cell models are not used in Verilator because its front end grows faster
than the cell count with them. Six copies of one 15,264-cell netlist (the
scheduler of the small build, 91,584 cells and 17,658 flops) took 623 CPU
seconds in Verilator's front end with the cell models and wrote 132 MB of C++,
against 166 seconds and 34 MB with the Liberty functions. One copy took 30 and
24 seconds. The same netlist was also run side by side in both forms in Icarus
for 20,000 cycles of random inputs after reset, and no output bit with a known
value in the cell models differed in the Liberty form. Both measurements were
made outside the make targets.

One Verilator build that reads every netlist does not fit the machine. With
three netlists (``ew_cmd_proc``, ``ew_kv_fetch`` and ``ew_write_path``) its
front end was stopped after 25 minutes at 4.4 GB and still growing. A
hierarchical build (``--hierarchical``, with the netlist a ``hier_block``) was
tried with the ``ew_kv_stage`` netlist alone and stopped, because every
block's own Verilator run reads all the input files, and Verilator 5.052 ran
that run twice side by side under the make job server (the rule of its
generated makefile names two targets), each at 2.2 GB. A library holds one
netlist per front end, and its C++ is compiled at ``-O0``.

The reset check runs in groups of netlists (``GATE_GROUPS``, the units of a
group joined by ``+``), one Icarus build per group with the rest of ``ew_top``
from the RTL, and ``make gate-reset`` fails if any group fails. Icarus holds
every cell instance of a run in memory, and the groups keep each build below
6 GB. The replicated datapath cells of the parents (``ew_score_row``,
``ew_score_scale``, ``ew_softmax_exp2``, ``ew_fp8_vscale``, ``ew_out_bank``,
``ew_out_mac`` and ``ew_merge_lane``) hold no reset state and are left as
empty modules in every group, so their outputs float, which can only add
unknown bits. The row sum and ``ew_merge_prep`` stay RTL wherever their parent
is a netlist. The shell keeps its module hierarchy because Icarus looks up a
signal by a linear search of its scope, and a shell written as one flat
module held it in code generation for many CPU minutes.

The netlists of both checks come from the ``make synth`` pass of section
6.5 on ``73f7797``, in a folder outside the tree, and the checks ran with
``GATE_SYNTH=no`` and ``BUILD`` naming that folder. Every Icarus and
Verilator step ran under a 6 GB limit of virtual memory. Each group below
ran as ``make gate-reset-group`` with its units in ``GATE_UNITS``, three
groups at a time on six cores of the machine, beside a CI run on the other
two.

The reset check results are listed below, with the standard cells of each
group's netlists and the CPU seconds (user and system) and peak resident
memory of the Icarus build and of the run. Each run makes 3,403 checks.

=====  ======================================  =======  ======  =======  ========  =====  ======
group  netlists                                cells    result  build s  build MB  run s  run MB
=====  ======================================  =======  ======  =======  ========  =====  ======
1      ``ew_cmd_proc``, ``ew_sched``,          175,616  pass    160.1    2,854     20.1   939
       ``ew_bt_walker``, ``ew_write_path``,
       ``ew_stats``, ``ew_merge_prep``
2      ``ew_kv_fetch``, ``ew_susp_store``      122,648  pass    82.7     2,103     18.7   702
3      ``ew_kv_stage``, ``ew_append``          182,797  pass    81.5     2,808     18.6   930
4      ``ew_query_load``                       219,744  pass    250.0    3,110     28.4   1,102
5      ``ew_score_array``, ``ew_softmax``,     304,892  pass    118.3    3,993     30.5   1,342
       ``ew_merge_fin``
6      ``ew_out_array``                        136,386  pass    83.0     2,647     16.9   830
=====  ======================================  =======  ======  =======  ========  =====  ======

The top-level test ran as ``bf16_d64`` with seed 1 and all fifteen
netlists, with the leaf cells of the parents in RTL (``make gate-test`` with
the default ``GATE_UNITS``). The cover test reads the cover bind, so the
gate build compiles it out as the small build's testbench does
(``EW_TB_NO_COVER``). The libraries were built, one at a time, by a first
make and ``tb_top`` and the test by a second, listed below with the CPU
seconds and peak resident memory of each.

===  ==============================================  ======  =====  =======
run  make                                            result  CPU s  peak MB
===  ==============================================  ======  =====  =======
1    fifteen libraries                               built   2,466  4,868
2    ``tb_top`` and the test (35.5 CPU s)            pass    225    406
===  ==============================================  ======  =====  =======

Every one of the 1,088 outputs was within 1 ULP of float64 (largest 0.499
ULP).

The top-level test compares every output and log-sum-exp with the C++ model
and passes the float64 accuracy check, as in the suite. The testbench's own
port checks stay on, but the RTL is read without its assertions and without
the cover bind and the property bind, because both binds read names inside the
replaced units.

In the reset check, every valid input of the engine is held low and every
payload input is unknown, and the readies from outside are unknown in reset
and high after it. The engine runs 4 cycles from unknown state, is held in
reset for 8 cycles and runs 32 idle cycles after the release. In reset and
after it, every AXI valid, the interrupt, and every valid and strobe between
units (read requests and responses, commands, passes, page jobs, staging
writes and pages, key and value chunks, scores, probabilities, row states,
drains, suspend and restore streams, write requests, completions, append
streams, abort, cut and drop strobes and the statistics strobes) must be low.
The fetch engine's page and key flags for the statistics unit are held in the
AR payload registers, which are not reset, and ``ew_top`` counts them only
with the AR handshake, so the check takes them through that handshake. The
AXI readies must be low in reset and known after it, and every ready between
units must be known in both, except the three readies below. The units left in
RTL are simulated as Yosys writes them, so an unknown value that RTL semantics
resolve (an ``if`` on an unknown condition) is not seen there.

Three readies between units are formed from their sender's payload, which is
not reset (section 3.8). The write path's ``wr_ready_o`` follows the request's
``first`` flag and end marker whenever the unit is live. The drain ready and
the row state ready of merge and finalize (``drain_ready_o`` and
``rowst_ready_o``) follow the suspend flag of the drain and of the row state,
and the drain ready also its row. After reset each can be unknown in a netlist
while its valid is low. The stream rule of section 5 puts no condition on a
ready between units while its valid is low, and a handshake needs both, so
the specification allows it. The check requires these three readies to be
known only while their valid is not low.
