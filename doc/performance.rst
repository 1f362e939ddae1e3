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
(255 merges), and BF16 and FP8 at D = 64 with 131,072 tokens (G = 2), all with
zero-mean inputs and seed 1. The last column gives the largest error of the
stage in ULPs of the output over the same runs.

===============================  =============================================  =========  =========  =========
term                             bound                                          BF16       FP8        ULP
===============================  =============================================  =========  =========  =========
q' scaling                       exact (8 x 24-bit product in 32 bits)          0          0          0
score alignment and floors       D x 2^(E-298) + 2^-32 per score (log2 units)   2^-37.6    2^-36.3    2^-13.1
exponential                      4.9 x 2^-40 of y, 2^-37.7 of p                 2^-44.3    2^-43.0    2^-20.0
p and pv rounding                2^-32 of p, another 2^-32 of pv with FP8       2^-36.5    2^-34.6    2^-10.4
accumulation                     one LSB per token, 2^-43 of the running peak   2^-44.4    2^-43.3    2^-20.2
finalize and merge wide adds     two LSBs per wide add                          2^-41.2    2^-43.5    2^-18.7
l and the reciprocal             2^-21.6 + 2^-24 per FP32 add, of the output    2^-25.3    2^-24.2    2^-13.0
BF16 rounding                    half an ULP, 2^-9 of the output                2^-12.0    2^-10.3    0.500
===============================  =============================================  =========  =========  =========

Only the BF16 rounding reaches a visible size, and the largest term before it
stays near 2^-10 ULP. The term of l and the reciprocal scales with the output,
so it moves an output by a small fraction of its own ULP whatever the output's
size (the reciprocal by at most 2^-13.6 ULP). The terms that scale with the
values stay below 2^-34 of the spread, so an output must cancel to about 2^-26
of its column's spread before they reach 1 ULP. With every stage exact the
study reproduces float64 attention to 2^-52 of the spread, and with every stage
bit-exact it equals the model's outputs bit for bit.

The widths follow from these terms. q' keeps the whole product of a BF16 query
and the FP32 scale, so scaling adds nothing. The score sum keeps 46 bits per
aligned product, which holds the alignment error inside the budget while
``max|q'| x max|k|`` stays within 2\ :sup:`11`. p keeps a 32-bit significand,
the largest value-scaled term that remains, and the two-table exponential is
kept an order of magnitude below it. The wide accumulator rounds to nearest
with a 48-bit mantissa, so its error is unbiased and about 2\ :sup:`-44` of
the running peak, and the wide add moves up only when a mantissa reaches
2\ :sup:`45`, so the merge keeps that resolution over any number of
partitions. The running sum l, its page tree and the reciprocal stay at FP32,
because their error is relative to the output and far below its ULP. The area
cost of these widths is reported by ``make synth``.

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

``make accuracy`` also runs 3,584 short commands of mixed shape (seeds 1 to
3,584, BF16 and FP8, D = 64, 128 and 256, G and T from 1 to 8, contexts up to
1,024 tokens, every mask mode, some with a window or with partitions of 1 to 4
pages). Of their 10,470,208 outputs none is beyond 1 ULP, and the largest
distance is 0.500 ULP. No output of either measurement misses the target.

6.4 Measured results
--------------------

.. include:: measured.rst

6.5 Synthesis and timing
------------------------

``make synth`` synthesizes and times units one at a time in the OpenROAD flow
for ASAP7, at the slow corner (WC) with the 3.0 ns clock and the project's SDC,
because the flat default build does not fit one synthesis run. The SDC places
an external delay of 30% of the period on every unit port. The replicated cells
(one output-array MAC, one score-array row, one exponential, one merge lane and
one merge bank) are synthesized alone. Two cells are timed inside a wrapper
that places the registers of their parent around them. Every port of the row
sum (``ew_softmax_sum``) is one FP32 add from a register of the softmax unit,
so it is synthesized inside ``ew_softmax_sum_syn``, which drives its inputs
from registers and writes ``l_o`` into a register as the row-state FIFO does.
The score conversion (``ew_score_convert``) has no register, and
``ew_score_convert_syn`` places it between the stage 6 registers of the score
array and a register that stands for the FIFO write. Timing is taken before
placement, without wire parasitics and with reset recovery checks off, so the
slack is optimistic.

The results are listed below, as the worst setup slack of each path group. The
figures were measured by ``make synth UNIT=<unit>``. Rows marked "current"
were measured on the present RTL. Rows marked "earlier" come from runs on older
RTL and were not run again.

========================  ========  ==========  ==========  ==========  ==========  ==========  =======
unit                      cells     area um2    reg to reg  in to reg   reg to out  in to out   RTL
========================  ========  ==========  ==========  ==========  ==========  ==========  =======
``ew_cmd_proc``           62,230    8,810.7     1,739.7     1,011.8     1,344.4     1,126.6     current
``ew_sched``              14,819    2,192.6     1,722.6     954.6       1,765.4     1,038.4     earlier
``ew_bt_walker``          35,709    4,984.0     1,999.6     1,281.0     1,479.5     747.2       current
``ew_kv_fetch``           81,687    10,879.2    1,614.8     919.4       1,319.0     681.5       current
``ew_susp_store``         53,918    44,684.0    1,463.1     1,687.0     1,722.7     none        current
``ew_stats``              14,718    2,108.6     1,707.0     1,425.5     1,699.2     709.3       current
``ew_query_scale``        54,867    6,534.3     2,268.6     751.0       1,950.6     none        current
``ew_merge_prep``         23,662    2,594.4     1,373.4     1,241.4     1,926.0     none        current
``ew_out_mac``            6,907     814.2       1,956.6     1,141.7     1,836.6     914.5       current
``ew_csr``                4,233     563.3       2,109.6     1,382.2     1,261.5     none        current
``ew_rd_tracker``         22,465    2,917.9     2,346.7     1,536.7     1,626.3     684.5       current
``ew_fp8_scale``          20,236    2,512.8     2,246.2     1,226.6     1,589.5     666.5       current
``ew_score_convert_syn``  2,331     274.9       2,129.0     2,020.0     1,950.8     none        current
``ew_kv_stage``           284,437   93,937.8    1,111.1     468.0       1,335.8     none        current
``ew_append``             170,787   21,625.3    1,430.1     1,070.1     1,505.1     none        current
``ew_out_bank``           5,127     582.9       847.3       33.6        not kept    not kept    earlier
``ew_softmax_exp2``       28,197    3,141.9     1,631.0     1,106.9     not kept    not kept    earlier
``ew_softmax_sum_syn``    18,985    2,163.5     386.4       2,020.0     1,950.7     none        earlier
``ew_merge_lane``         15,555    1,846.0     1,301.1     301.9       not kept    not kept    earlier
``ew_score_row``          159,673   19,595.6    1,100.5     304.8       not kept    not kept    earlier
``ew_fp8_kscale``         11,963    1,400.2     1,787.2     836.8       781.0       none        earlier
``ew_fp8_vscale``         6,181     743.3       1,739.8     908.9       1,950.6     none        earlier
``ew_cmd_check``          6,012     797.5       2,742.3     1,350.9     1,568.0     541.3       earlier
``ew_cmd_cpl``            3,392     475.7       2,550.3     1,741.8     1,675.1     923.5       earlier
``ew_rd_mgr``             15,813    2,146.3     2,031.3     1,266.1     1,744.3     1,053.6     earlier
``ew_write_path``         18,866    2,628.3     2,041.1     1,293.5     1,681.4     999.2       current
========================  ========  ==========  ==========  ==========  ==========  ==========  =======

Slacks are in picoseconds, and "none" marks a group without paths. The rows of
``ew_softmax_exp2``, ``ew_merge_lane`` and ``ew_score_row`` come from a run
after the wide number pipeline, which kept only two groups. The other earlier
rows were measured before the append store fields were added to the package,
and the ``ew_sched`` row before the scheduler filled the append fields of its
page jobs. The ``ew_kv_stage`` row includes the append store (eight macros),
and the ``ew_append`` row was measured before its landing FIFO and beat
pipeline moved into ``ew_append_beat``, which changed no logic.
``ew_cmd_check`` and ``ew_cmd_cpl`` are also part of ``ew_cmd_proc``, and
``ew_rd_mgr`` part of ``ew_kv_fetch``, both of which were timed on the current
RTL. The page-record array of ``ew_kv_stage`` (32 entries of 460 bits) is read
at four pointers in one cycle, which no platform macro serves, so the flow
configuration lets that unit keep it in flops. The area of ``ew_susp_store``
includes its 24 RAM macros (1,517.4 um2 each), which leave 8,266.4 um2 of
logic.

Three units of the default build have no row of their own. The synthesis of
``ew_query_load`` was stopped after 31 minutes, still in the coarse passes of
Yosys on the query loader's array multiplexers, and its beat scaling
(``ew_query_scale``) is timed alone. The synthesis of ``ew_merge_fin`` was
stopped after 23 minutes, when technology mapping had reached the fourth of
its 64 merge lanes, because the flow maps every lane instance separately at
about one minute each. Its parts ``ew_merge_prep`` and ``ew_merge_lane`` are
timed alone. ``ew_softmax`` was not run, because it holds eight exponentials
and eight row sums that the flow would map one by one in the same way, and
those two cells are timed alone. The score array and the output array are too
large for one run and are timed through their replicated cells only.

Synthesized alone, ``ew_softmax_sum`` (18,797 cells, 2,116.5 um2) misses the
port budget from ``p_i`` through the first tree adder (-312.4 ps) and from both
the running-sum adder and the partition merge adder to ``l_o`` (worst
-448.8 ps). Inside ``ew_softmax_sum_syn`` these paths start or end at a
register and pass, and the worst path of the unit is the merge add into the
row-state register (+386.4 ps).

``ew_out_bank`` first missed its port budget by 64.3 ps (4,892 cells) from
``merge_acc_i`` through the four-to-one bank read, the exponent scaling and
the wide add. The bank entry for the merge is now read into a register one
cycle early, which keeps the merge at four cycles, and the unit passes with
+33.6 ps (from ``acc_i`` into ``bank_q``). The other two slack columns of that
run were not kept. In the output array the merge select comes from one
register that drives all 512 banks and MACs, which no run has timed.

The datapath cells grew with the number formats of section 4. Before them, the
same flow gave 5,809 cells (681.5 um2) for ``ew_out_mac``, 12,910 cells
(1,400.3 um2) for ``ew_softmax_exp2``, 10,742 cells (1,238.0 um2) for
``ew_merge_lane`` and 127,739 cells (15,634.5 um2) for ``ew_score_row``. The
output array holds 512 MACs and the score array 8 rows, so the wide pipeline
adds about 0.24 million cells to the output array and about 0.26 million to
the score array. The failing paths are listed in section 10.
