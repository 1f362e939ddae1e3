..
   ===========================================================================
   measured.rst
   Measured targets
   ===========================================================================

The targets below were measured by the top-level testbench with a read latency
of 200 cycles, a write-response latency of 100 cycles and no backpressure, with
G = 8 and T = 1, in BF16, unless the row says otherwise. Each is printed as a
``MEASURE`` line by its test under ``make test``. The 4,096-token context at a
read latency of 250 cycles is held to the 4,096-token limit plus the 50 added
cycles of latency (section 6.1).

=======================================================  ========  ========  ===================================
figure                                                   limit     measured  test
=======================================================  ========  ========  ===================================
256 tokens, D = 128, acceptance to record AW             1,450     1,415     ``top_meas_256``
4,096 tokens, D = 128                                    18,044    16,783    ``top_meas_4k_d128``
4,096 tokens, D = 64                                     none      8,656     ``top_meas_4k_d64``
4,096 tokens, D = 256                                    none      33,211    ``top_meas_4k_d256``
4,096 tokens, D = 128, read latency 250                  18,094    17,877    ``top_meas_4k_lat250``
256 tokens, D = 128, write-response latency 200          none      1,515     ``top_meas_256_b200``
4,096 tokens, D = 128, partitions of 4 pages             18,044    16,785    ``top_splitk_meas_4k_p4``
FP8, 256 tokens, D = 128                                 1,450     1,025     ``top_fp8_meas_256``
FP8, 4,096 tokens, D = 128                               9,197     8,823     ``top_fp8_meas_4k_d128``
FP8, 4,096 tokens, D = 128, partitions of 4 pages        9,197     8,951     ``top_fp8_meas_4k_p4``
FP8, 4,096 tokens, D = 128, partitions of 3 pages        9,197     9,036     ``top_fp8_meas_4k_p3``
FP8, 4,096 tokens, D = 128, partitions of 2 pages        9,197     9,200     ``top_fp8_meas_4k_p2``
FP8, 4,096 tokens, D = 128, partitions of 1 page         9,197     9,700     ``top_fp8_meas_4k_p1``
FP8, 4,096 tokens, D = 64                                none      4,776     ``top_fp8_meas_4k_d64``
FP8, 4,096 tokens, D = 256                               none      17,027    ``top_fp8_meas_4k_d256``
first high-priority key read, 15 normal queued           96        7         ``top_preempt_lat_*``
256 tokens, D = 128, one-token append                    1,450     1,419     ``top_append_meas_256``
4,096 tokens, D = 128, one-token append                  18,044    16,788    ``top_append_meas_4k_bf16``
FP8, 4,096 tokens, D = 128, one-token append             9,197     8,823     ``top_append_meas_4k_fp8``
first high key read, high command with append            96        7         ``top_append_preempt_lat``
256 tokens, D = 128, G = 1, T = 8, no append             1,450     1,415     ``top_append_meas_256_t8_bf16``
256 tokens, D = 128, G = 1, T = 8, with append           1,450     1,439     ``top_append_meas_256_t8_bf16``
FP8, 256 tokens, D = 128, G = 1, T = 8, no append        1,450     1,025     ``top_append_meas_256_t8_fp8``
FP8, 256 tokens, D = 128, G = 1, T = 8, with append      1,450     1,395     ``top_append_meas_256_t8_fp8``
4,096 tokens, D = 128, alone                             none      16,783    ``top_preempt_cost_4k``
4,096 tokens, D = 128, cut once by a high command        none      17,427    ``top_preempt_cost_4k``
high command of that cut, 64 tokens, D = 128             none      702       ``top_preempt_cost_4k``
4,096 tokens, D = 128, partitions of 4 pages, alone      none      16,785    ``top_preempt_cost_4k_p4``
4,096 tokens, D = 128, partitions of 4 pages, cut once   none      17,598    ``top_preempt_cost_4k_p4``
high command of that cut, 64 tokens, D = 128             none      684       ``top_preempt_cost_4k_p4``
first output write, normal command, 16 tokens, idle      none      331       ``top_replay_busy``
first output write, high command, 16 tokens, idle        none      337       ``top_replay_busy``
first output write, high command, 16 tokens, cutting     none      383       ``top_replay_busy``
first output write, normal command, 160 tokens, idle     none      891       ``top_replay_busy``
first output write, high command, 160 tokens, idle       none      893       ``top_replay_busy``
first output write, high command, 160 tokens, cutting    none      978       ``top_replay_busy``
port 0 busy after the first key lands, 16 tokens         none      1         ``top_replay_busy``
port 0 busy after the first key lands, 160 tokens        none      1         ``top_replay_busy``
bits reached by the widest statistics counter (of 64)    none      21        ``top_stats_range``
=======================================================  ========  ========  ===================================

The accuracy target was measured on the C++ model by ``make accuracy``
against float64 attention on the same rounded inputs (section 6.3), as listed
below.

=======================================================  ========  ========  ===================================
figure                                                   limit     measured  make target
=======================================================  ========  ========  ===================================
short commands, outputs within 1 BF16 ULP (10,064,832)   99.9%     100%      ``make accuracy``
short commands, largest distance in BF16 ULP             4         0.523     ``make accuracy``
18 runs to 131,072 tokens, outputs within 1 ULP          99.9%     100%      ``make accuracy``
18 runs to 131,072 tokens, largest distance in ULP       4         0.500     ``make accuracy``
=======================================================  ========  ========  ===================================

The 256-token figure with a write-response latency of 200 is for information,
because no design can meet 1,450 cycles with it. The first key read is
measured from the R handshake of the high descriptor's last beat to the AR
handshake of its first key burst, with a normal command holding its full share
of tracker entries, at BF16 and FP8 with D = 64, 128 and 256 and with a
window starting mid-page. It holds for a high command with no other high
command running or queued (section 10.4).

The 1,450-cycle limit of the specification applies to the shapes of its
targets: D = 128, BF16 and FP8, eight rows per pass (G = 8 with T = 1, and
G = 1 with T = 8), with or without append. Other shapes have no limit. The
eight-token append at G = 1 is held to it, and the same shape without append
runs first in each test.

The cost of a preemption is the difference between the completion times of a
4,096-token command cut once and of the same shape alone. The high command
(G = 8, 64 tokens, D = 128) is let in when the normal command issues the key
burst of its page 128, and the cut command resumes at page 127. With
partitions of 4 pages that page lies in the 32nd partition, so the merge bank
is saved with the row state.
The cut command finishes 644 cycles later than alone, and 813 cycles later
with partitions. No limit applies, and the save, the restore and the reload of
the running sum cannot be told apart from the high command's own time at the
ports.

The first-key replay into staging is not seen at the ports, so
``top_replay_busy`` measures from the acceptance to the AW of the command's
first output or LSE write. A high command (G = 8, D = 128) is measured on an
idle engine and while it cuts a normal command that holds its share of tracker
entries on both ports, and a normal command of the same shape on an idle
engine gives the reference. The two rows of port 0 count the cycles of
continuous R beats on read port 0 after the last beat of the high command's
first key burst, in the cutting case. The first-key buffer is replayed only in
a cycle without an R beat on port 0, so it is held at least that long. Most of
those beats belong to the high command's own reads.

``top_stats_range`` checks every statistics counter against the ports over one
interval (a command cut once, every completion status of both classes, a
saturating FP8 append and a long FP8 command) and prints the value each one
reaches. The widest is ``STAT_RD0_BYTES`` at 1,740,736 (21 bits). No HI word
and no saturation is reached (section 10.5).
