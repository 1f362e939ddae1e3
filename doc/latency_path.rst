..
   ===========================================================================
   latency_path.rst
   Stage count of the 256-token path
   ===========================================================================

The stages are listed below in the order the path crosses them. Unit latencies
were measured by the unit testbenches with idle units, and the total by
``top_meas_256``.

==============================================================  ========  ==============================
step                                                            cycles    measured by
==============================================================  ========  ==============================
descriptor check, queue and hand-over to the scheduler          about 4   (not measured alone)
scheduler, command to first job                                 2         ``unit_sched_walker``
walker, inline page passed through                              2         ``unit_sched_walker``
fetch engine, job to first AR handshake                         5         ``unit_kv_fetch``
memory read latency, AR to first R beat                         200       memory model setting
16 pages of 4 KB keys and 4 KB values at 128 bytes per cycle    1,024     arithmetic
staging, last burst done to its token's first chunk             3 to 5    ``unit_kv_stage``
last value chunk of the pass to first drain beat                1         ``unit_out_array``
first drain beat to first write beat                            8         ``unit_out_array``
8 rows of 256 bytes and one LSE beat on W                       33        arithmetic
write-response latency, last W to B                             100       memory model setting
last B to the completion record's AW                            5         ``unit_cmd_write``
==============================================================  ========  ==============================

The steps sum to about 1,387 cycles. The rest of the measured 1,415 comes from
the first block-table line, the key block running one page ahead of the value
block, the score array (8 cycles) and softmax (9 cycles) on the last page, and
the drain of 32 accumulator beats ahead of the last row's writes. A landing
beat that meets a chunk read waits one cycle in its port's landing register
(section 5.5), so the value stream keeps the port rate through the last two
value blocks. The row state leaves the softmax unit six cycles after the
page's last token reaches the row sum (section 5.7) and is on this path. The
row sum's input register added one cycle to this figure and to every other
end-to-end figure of section 6.4 except the FP8 4,096-token figure at
D = 256.

The same context at G = 1 with an append of eight tokens takes 1,439 cycles in
BF16 and 1,395 in FP8 (``top_append_meas_256_t8_bf16`` and
``top_append_meas_256_t8_fp8``, which also measure 1,415 and 1,025 for the
same shapes without append). The appended tokens are the last eight of the
last page, and their 16 value chunks leave the append store after the page's
eight read tokens, one chunk per cycle. The difference of 24 cycles in BF16
was not broken down by stage.
