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

The steps sum to about 1,387 cycles. The rest of the measured 1,445 comes from
the first block-table line, the key block running one page ahead of the value
block, the score array (8 cycles) and softmax (9 cycles) on the last page, and
the drain of 32 accumulator beats ahead of the last row's writes.
