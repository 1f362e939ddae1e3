..
   ===========================================================================
   measured.rst
   Measured targets
   ===========================================================================

The targets below were measured by the top-level testbench with a read latency
of 200 cycles, a write-response latency of 100 cycles and no backpressure, with
G = 8 and T = 1, in BF16 unless the row says FP8. Each is printed as a ``MEASURE`` line by its test under
``make test``.

=================================================  ========  ========  ============================
figure                                             limit     measured  test
=================================================  ========  ========  ============================
256 tokens, D = 128, acceptance to record AW       1,450     1,445     ``top_meas_256``
4,096 tokens, D = 128                              18,044    16,813    ``top_meas_4k_d128``
4,096 tokens, D = 64                               none      8,670     ``top_meas_4k_d64``
4,096 tokens, D = 256                              none      33,262    ``top_meas_4k_d256``
256 tokens, D = 128, write-response latency 200    none      1,545     ``top_meas_256_b200``
4,096 tokens, D = 128, partitions of 4 pages       18,044    16,815    ``top_splitk_meas_4k_p4``
FP8, 256 tokens, D = 128                           1,450     1,038     ``top_fp8_meas_256``
FP8, 4,096 tokens, D = 128                         9,197     8,898     ``top_fp8_meas_4k_d128``
FP8, 4,096 tokens, D = 64                          none      4,872     ``top_fp8_meas_4k_d64``
FP8, 4,096 tokens, D = 256                         none      17,117    ``top_fp8_meas_4k_d256``
first high-priority key read, 15 normal queued     96        7         ``top_preempt_lat_*``
256 tokens, D = 128, one-token append              1,450     1,449     ``top_append_meas_256``
4,096 tokens, D = 128, one-token append            18,044    16,790    ``top_append_meas_4k_bf16``
FP8, 4,096 tokens, D = 128, one-token append       9,197     8,902     ``top_append_meas_4k_fp8``
first high key read, high command with append      96        7         ``top_append_preempt_lat``
=================================================  ========  ========  ============================

The 256-token figure with a write-response latency of 200 is for information,
because no design can meet 1,450 cycles with it. The first key read is
measured from the R handshake of the high descriptor's last beat to the AR
handshake of its first key burst, with a normal command holding its full share
of tracker entries, at BF16 and FP8 with D = 64, 128 and 256 and with a
window starting mid-page. It holds for a high command with no other high
command running or queued (section 10.4).
