..
   ===========================================================================
   design_review.rst
   Review findings of the plan and their resolution
   ===========================================================================

9. Design Review
================

The plan was reviewed before design work by reviewers who had no part in it and
who worked concrete cases through it. A second review of the plan, again by
reading, added rows 12 to 17. A review of the revised number formats, by a
reviewer who was given only the requirements and the draft of section 4,
added rows 19 to 26. A review of the preemption protocol (suspend point,
stale reads, marker job, first-key buffer, suspend store), by a reviewer given
only the requirements, the plan, the datasheet and the protocol, added rows 27
to 38. A review of the append writer's plan, by a reviewer given the
requirements, the plan, the datasheet, the model and the append plan, added
rows 39 to 48. A review of the query path's number formats (BF16 queries
kept, the softmax scale applied once after the exact dot product), by a reviewer
given only the requirements and the revised section 4, added rows 49 to 55.
Rows 61 to 66 are the failing cases worked through the bounded first-key
replay, the skipped append bursts and the append store release before their
RTL, and rows 67 to 70 those of the error records under preemption and the
scale-read and append aborts. Rows 71 and 72 are failing cases found by
reading the RTL of the query loader and by tracing the 256-token path with an
eight-token append. Rows 78 and 79 are faults of the error paths found by
reading the RTL of the fetch engine and the scheduler. A review of the
partition merge on the multiply-add adders, by a reviewer given only the
requirements, the revised section 5.7 and the accumulation, merge and
finalize sections of chapter 4, added rows 80 to 88. Rows 89 to 92 are faults
of the softmax unit's running state under preemption, the first three
reported from top-level runs and the fourth found by the unit test of the
second. Row 93 is a fault of the row state path found in a top-level run of
the small build with write backpressure, row 94 a shortfall of the normal
share of tracker entries found by measuring at a longer read latency, and row
95 a fault that the restore assertion of row 89 found in an existing top-level
test. Row 98 is a fault of the softmax unit's running sum found by a seeded
top-level run with random memory timing, row 99 a fault of the
first-key buffer found in a top-level run with drawn write holds, and row 100
a fault of the softmax read side found by a seeded top-level run with short
memory timing.
Each finding is listed below with its failing
case, severity, resolution and the test or run that covers it. A test named
here that is listed in section 10 does not yet pass.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - #
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - 1
     - FP8, D = 128, 4,096 tokens: a 4 KB page held a whole 8 KB slot from its
       first key read until its values were consumed, so the slots allowed one
       page per 38 cycles instead of 32 (about 10,250 cycles against 9,197).
       BF16 and FP8 at D = 64 ran at half the port rate.
     - high
     - Key and value slots of 4 KB are allocated independently as a ring of
       256-byte units, small blocks pack into one slot, and key units are freed
       once scored.
     - ``top_meas_4k_d64``, ``top_meas_4k_d128``, ``top_meas_4k_d256``,
       ``top_fp8_meas_4k_d64``, ``top_fp8_meas_4k_d128``,
       ``top_fp8_meas_4k_d256``
   * - 2
     - 256-token context: the plan's terms summed to 1,441 cycles, and the last
       page waited for all its bursts before a 32-cycle value pass and a
       32-cycle drain, about 1,457 against 1,450.
     - high
     - Per-token readiness, finalize streaming into W, and a stage-by-stage
       count of the path in section 6.
     - ``top_meas_256``
   * - 3
     - Accuracy: q' and p rounded to 16 significand bits gave score errors near
       2^-13 relative to p, an estimated 0.18% of outputs beyond 1 ULP and some
       beyond 4 ULP.
     - high
     - q' and p keep 24 significand bits, the exp2 table is accurate to about
       2^-22, scores keep 32 fraction bits, and split-K bounds every FP32 sum.
       The budget is checked in float64 before the datapath RTL. These widths
       were later found short of the target and replaced (row 18).
     - ``model_accuracy`` and ``make accuracy`` (section 6.4)
   * - 4
     - A high command (G = 8, D = 256) accepted while a normal one holds 56
       entries per port: the high query took all 8 reserved entries and the
       first key read waited about 135 cycles.
     - high
     - The first key burst of a high command issues before its other reads,
       and one reserved entry per port is kept for high-class page data.
     - ``top_preempt_lat_bf16_d256`` and the other ``top_preempt_lat_*``
       cases (7 cycles), the ``ew_kv_hoist`` proof of the fetch engine
   * - 5
     - Preemption while the score array is on page 9 and the output array on
       page 8: m and l already held page 9, so the saved state mixed two pages,
       and a suspend with page 9's values not yet issued hung.
     - high
     - The suspend point is the output array's page, and the softmax unit keeps
       m and l as of every page whose p it still holds.
     - ``top_preempt_phases``, ``top_preempt_backpressure``,
       ``unit_out_array``, ``unit_softmax``
   * - 6
     - Append with L = 20, T = 1: every key read waited for the append's source
       read and B response, about 310 cycles, breaking the 96-cycle bound.
     - medium
     - Appended tokens are read from an append store in the staging buffer
       in place of their landed beats, so no read waits for the append's
       source read or B response. Only the appended tokens wait for the
       store.
     - ``top_append_contexts`` (L = 1, L = 20, L = T), ``top_append_cross``,
       ``top_append_preempt_lat`` (7 cycles against 96),
       ``top_append_meas_256``, ``unit_kv_stage_app*``
   * - 7
     - Sliding window L = 8,192, W = 4,096: pages 0 to 255 are never fetched,
       so inline pages 0 to 3 were useless and the first key read waited for a
       block-table line.
     - medium
     - The inline pages are the first four pages fetched, and the descriptor
       names the first page (checked by rule 8 of section 3.3).
     - ``top_window_mid``
   * - 8
     - Split-K merge through the one-port suspend store cost 128 cycles per
       partition boundary with the output array stalled.
     - medium
     - A merge bank of 8 x 256 FP32 in the output array, merged in place in
       about 8 to 12 cycles.
     - ``model_unit`` (split-K against one partition), ``top_splitk_p1`` to
       ``top_splitk_p5``, ``top_splitk_meas_4k_p4``, ``top_splitk_fp8``
   * - 9
     - FP8, D = 128: four inline pages cover 128 cycles of port time but the
       first block-table line lands at about 205, an 80-cycle gap budgeted as 8.
     - medium
     - The first block-table line read issues when the command's first job
       arrives, and the gap is in the FP8 budget.
     - ``unit_sched_walker`` (line read at the first job),
       ``top_fp8_meas_4k_d128``
   * - 10
     - A suspended normal task behind a continuous stream of high commands never
       resumed.
     - medium
     - A CSR age limit after which the task resumes first and completes a
       CSR-set number of pages.
     - ``top_preempt_starve_stream``, ``unit_sched_walker``
   * - 11
     - 1.08 x 16,384 + 350 = 18,044.7, so the limit is 18,044 cycles, and the
       large-context budgets left out the W beats.
     - low
     - Limit and budgets corrected.
     - ``top_meas_4k_d128`` uses 18,044
   * - 12
     - The walker's line cache is cleared only by reset. A next command with the
       same table address hits a line cached by the previous one and sees an
       old entry, either a false page fault or another sequence's pages.
     - high
     - Every line is invalidated at a command's first job, and fills still in
       flight carry a generation number and are dropped. Software may change a
       table once no accepted command uses it.
     - ``unit_sched_walker`` (table changed between two commands)
   * - 13
     - A high command accepted during a resumed task's guaranteed pages takes a
       staging slot for its first key read. Slots are freed in consumption
       order, so the normal task's later pages wait for that slot and both
       commands hang.
     - high
     - The waiting high command's first key burst lands in a dedicated 256-byte
       buffer, and its other page reads wait until the guaranteed pages are
       fetched (section 2.3). Every high command's first key burst now takes
       this path.
     - ``top_preempt_starve_window``, ``unit_kv_fetch_preempt1``, Murphi
       ``fetch_preempt`` (``KEY_SLOT`` variant)
   * - 14
     - High commands spaced so that the high queue empties between them let the
       normal task resume and be suspended again before it finishes a page,
       while its suspension timer restarts each time and never expires.
     - medium
     - The timer starts at the first suspension, runs across resumes and is
       cleared only after the guaranteed pages (section 2.3).
     - ``top_preempt_spaced``, ``unit_sched_walker``
   * - 15
     - Beats from the two read managers can need the same one-port bank in one
       cycle while R is always accepted, so one beat is lost.
     - high
     - Each read goes to the manager chosen by address bit 8, and offset bit 8
       selects the half of the banks, so the two managers never write one bank.
     - ``unit_kv_stage`` (bank assertion), ``unit_kv_fetch`` (port check)
   * - 16
     - An FP8 append crossing a page boundary used one inverse scale for pages
       with different scales, storing wrong values that a model written from
       the plan would share.
     - medium
     - The descriptor carries two pairs of inverse scales, chosen by the page a
       token lands in.
     - ``model_unit`` (append across a page boundary), ``top_append_cross``,
       ``unit_append``
   * - 17
     - A reset in mid-traffic while the memory system keeps running lets old
       read beats answer new reads with the same ARID, and a cut write burst
       take W beats from the next write.
     - high
     - The AXI interconnect and memory subordinates are reset with the engine
       (section 3.8), and the testbench's memory model drops its outstanding
       transactions on reset.
     - ``top_reset_mid``, ``unit_kv_fetch`` (reset in mid-traffic)
   * - 18
     - With FP32 accumulators and 24-bit q' and p, outputs that nearly cancel
       reached 26.7 and 25.2 ULP (``top_random8``, ``top_random10``), and BF16
       at D = 64 with 131,072 tokens gave 99.80% within 1 ULP.
     - high
     - The number formats of section 4: exact X40 q', X40 p, 56-bit exact score
       sums, a coarse and a fine exp2 table, and wide accumulators. The budget
       of section 6.3 leaves BF16 rounding as the only visible term.
     - ``model_unit``, ``make accuracy`` (section 6.3), ``top_random8``,
       ``top_random10``, ``top_num_cancel``, ``top_num_big_v``
   * - 19
     - Wide add of the first draft raised the exponent on every call, so the
       split-K merge lost one bit per partition: 39 one-token partitions gave
       1.1875 instead of 1.234375 (6 ULP), and the exponent overflowed after
       about 1,800 merges.
     - high
     - The wide add raises the exponent only when an operand is within a factor
       of four of the mantissa's range (section 4.5).
     - ``model_unit`` (split-K against one partition), ``unit_out_array``
   * - 20
     - A floor on every alignment shift of the accumulator biased each add by
       half an LSB. Over 131,072 tokens the bias reached 2^-26.1 of the column
       spread, above the 2^-30 that the target needs.
     - high
     - Both alignment shifts of the accumulator add round to nearest even.
     - ``model_unit`` (wide accumulator against exact sums), ``make accuracy``
   * - 21
     - The accumulator image grows from 32 to 61 bits per element, so a suspend
       image is 16 KB rather than the 8 rows by 256 FP32 of the requirements,
       and a save or restore takes 128 cycles at 128 bytes per cycle.
     - medium
     - None in the formats, because the accuracy target needs the width. The
       suspend store is to be sized for 16 KB images, and the deviation is
       listed in section 10.
     - ``unit_out_array`` (save and restore through the store)
   * - 22
     - Scores saturate at 16.32, so two tokens with scores 33,424 and 39,170
       both saturate and the engine averages their values where float64 picks
       one.
     - medium
     - None. Scores of 2^15 or more in magnitude are outside the accurate
       domain, which section 4.3 states.
     - ``unit_score_array`` (sums at the saturation bounds),
       ``top_num_saturate``
   * - 23
     - The score alignment error scales with the largest product
       max(abs(q')) x max(abs(k)), and beyond about 2^11 it exceeds the budget.
     - medium
     - None. Section 4.3 states the domain.
     - ``top_num_big_q``, ``top_num_small_q``
   * - 24
     - With FP8, pv = rnd40(p x vs) flushes below 2^-126 while l still counts
       the token's p24, so a V scale below 2^-62 can change an output's sign.
     - low
     - None. V scales below 2^-62 are outside the accurate domain (section 4.4).
     - FP8 scale tests
   * - 25
     - An accumulator that cancelled exactly to zero kept its large exponent,
       so later small products kept only the old resolution (about 500 ULP for
       +2^40, -2^40 and then small values).
     - low
     - An accumulator at zero takes the next product at full precision. A
       column that nearly cancels after far larger values keeps the resolution
       of its peak, which section 4.5 states.
     - ``unit_out_array`` (cancellation followed by small products),
       ``top_num_cancel``
   * - 26
     - Two implementations could differ on a zero q' element's significand, the
       product sign, subnormal k and v, the fields of a NaN accumulator, empty
       partitions, a masked page with a nonfinite V scale, the D = 128 indices
       and the final rounding.
     - low
     - Each rule is stated in section 4.
     - ``model_unit``, unit testbenches
   * - 27
     - A cut with nothing to save (no page accumulated, or a cut at a pass end)
       still made the restart a resume job, so the softmax unit would load row
       state left by another command.
     - high
     - A resume job restores only the images the cut saved, and a task cut
       before its first page restarts from its first pass with fresh state.
     - ``unit_out_array`` (cuts with nothing saved), ``top_preempt_phases``
   * - 28
     - A read error on a high command's first-key burst aborted the command,
       its first job then issued nothing and the buffer was never released, so
       the next high command's request waited for ever.
     - high
     - The buffer is released when its command's first job needs no read or
       names another address, and a request whose job has passed is dropped.
     - ``unit_kv_fetch_preempt1`` (read error on the first-key burst)
   * - 29
     - Errors across a suspend: an error of the cut page, or a page fault on a
       page after the cut found just before the cut registered, could change
       the completion status of the resumed command or leave it unfinished.
     - high
     - Stale jobs and the marker leave the walker's and fetch engine's
       per-command error state alone, an abort of the suspended command during
       the suspend is recorded, the row state carries the pass's first error
       through the suspend store, and the output array clears its pass error
       after a save. A command that has already failed is not suspended. The
       output array's own first error is not restored (section 10).
     - ``top_preempt_errors``, ``unit_sched_walker`` (abort in suspend),
       ``unit_out_array`` (cut page with a read error)
   * - 30
     - One first-key buffer: a high command accepted while another high
       command runs waits for the buffer, far beyond 96 cycles.
     - high
     - The replay is bounded (row 61), so the buffer is free within six
       cycles of the later of its burst's last beat and its first page's
       staging allocation. A high command accepted after that meets the bound
       (section 3.7). One accepted earlier waits for the buffer, and the
       scheduler still holds one high command.
     - ``top_preempt_restore``, ``top_preempt_spaced``,
       ``top_preempt_starve_stream`` (measured)
   * - 31
     - An AR held by backpressure when the cut registers cannot be withdrawn,
       and its beats would land in units already reused.
     - high
     - Every place a stale burst can sit (block queues, burst generator, AR
       register, tracker entry) takes a drop mark in the cut's first cycle, and
       a marked burst's beats and done record are discarded.
     - ``unit_kv_fetch_preempt1``, ``unit_kv_fetch_prand2``,
       ``top_preempt_backpressure``
   * - 32
     - The first-key replay and a landing beat of read port 0 could write the
       same staging banks in one cycle.
     - high
     - The replay uses the landing path of port 0 in cycles without an R beat
       there, so the key exponent and readiness are formed as for any beat.
     - ``unit_kv_fetch_preempt1``, ``top_preempt_lat_*``
   * - 33
     - A marker sent while a pass request led its first job could leave that
       pass's query buffer unreleased, shifting every later pass's query.
     - medium
     - A pass is open from its request to its last job, and the marker closes
       an open pass.
     - ``unit_sched_walker``, ``top_preempt_random1`` to ``top_preempt_random3``
   * - 34
     - A high command accepted during the guaranteed pages could suspend the
       task at once, defeating the guarantee.
     - medium
     - The task cannot be suspended until its guaranteed pages are complete,
       and the high command's jobs follow them.
     - ``top_preempt_starve_window``, ``unit_sched_walker``
   * - 35
     - Save and restore move up to two 16 KB images each at 128 B per cycle,
       and the restore starts only when the resume job reaches the output
       array, adding about 256 cycles to every preemption.
     - medium
     - None. No target bounds the suspended command's added time, and the
       cost is listed in section 10.
     - none
   * - 36
     - A resumed task preempted again in the middle of its first page after
       the resume could need a third and fourth image.
     - low
     - A resumed task that has finished no page keeps its earlier cut and
       images, and its open page is abandoned and read again. The store also
       frees the old images when the first resumed page ends in the cycle of
       the new suspend request.
     - ``unit_out_array`` (kept cuts), Murphi ``fetch_preempt`` (``SAVE_KEPT``)
   * - 37
     - An older normal command still in the pipeline is never suspended, so a
       high command's first values can wait about 550 cycles.
     - low
     - None. The first key read bound holds, and the case is listed in
       section 10.
     - none
   * - 38
     - With ``STARVE_PAGES`` = 0 a resumed task has no guaranteed pages and
       can be suspended for ever without progress.
     - low
     - A written 0 is taken as 1.
     - ``unit_sched_walker``
   * - 39
     - BF16, D = 128, L = 32, T = 1: the appended token 15 is exactly burst 15
       of the key block. A token ready as soon as the append store is valid
       could leave before that burst landed, and its late beats would land in
       units already given to the next page, while an error on that burst was
       lost.
     - high
     - An appended token waits for its own bursts as every token does, and for
       the store as well. A failed burst fails the page as any other.
     - ``unit_kv_stage_app5``, ``unit_kv_stage_app6``, ``top_append_random*``
   * - 40
     - The source read adds read traffic while both ports stream the context,
       so the 256-token target loses one cycle per extra beat on a port, about
       1,478 cycles with G = 1, T = 8 and no margin with G = 8, T = 1.
     - high
     - Page bursts that lie wholly within appended rows are not read, and
       their tokens come from the append store (row 62). With G = 1 and T = 8
       at D = 128 that removes 64 page beats, as many as the source adds. The
       BF16 case meets the limit with the staging landing register (1,433,
       row 72).
     - ``top_append_meas_256`` (1,418 against 1,450),
       ``top_append_meas_256_t8_bf16``, ``top_append_meas_256_t8_fp8``
   * - 41
     - The source is read after the translation, with four bursts in flight,
       so a large append (FP8, D = 256, T = 8) makes its store valid about
       1,870 cycles after acceptance, well after a short context's tail page
       lands.
     - medium
     - The source is read in parallel with the translation, so the
       block-table read no longer adds to the store wait. The landing FIFO
       still holds 16 beats, so 64 source beats take four read round trips,
       or five when the source does not start on a 256-byte boundary. The
       remaining wait is listed in section 10. Since bursts within appended
       rows are skipped (row 62), the tail page's appended tokens wait for the
       store alone.
     - ``top_append_back2back`` prints the cycles of two append commands,
       ``top_append_meas_256_t8_fp8`` times an FP8 append of 64 source beats,
       ``unit_append`` lands source beats during the translation
   * - 42
     - A failing source beat returned before the beats of other rows let the
       plan write the failing beat and later rows into the cache.
     - medium
     - No cache write follows the first failing source beat, and the failing
       beat is never written. Rows written before it may remain, which
       section 2.5 states.
     - ``unit_append``, ``top_append_src_error``
   * - 43
     - A failed append (invalid tail-page entry, source read error) does not
       stop the command, so a long command streams every pass before it fails
       at its tail page.
     - medium
     - The append writer aborts the command when the failing response returns,
       so its passes stop there instead of at their first appended token. The
       walker and the fetch engine drop the command's jobs that have no staging
       units yet. The writer still reads the rest of its source after a failed
       translation, because a failing source beat is reported first (section
       3.5).
     - ``top_append_page_fault``, ``top_append_src_error``,
       ``top_append_fail_stop``, ``top_rule_abort_append``, ``unit_append``
   * - 44
     - Two logical pages of one command mapped to the same physical page see
       the appended row only at its new position, while the model patches
       every block read that holds those bytes.
     - low
     - Section 3.7 makes such reads of the appended bytes free, and the test
       generators keep a command's physical pages distinct.
     - none
   * - 45
     - The model wrote an appended row as one access and dropped all of it on a
       write error, while the engine writes single beats.
     - low
     - The model writes each source beat's bytes as its own beat and applies
       the error per 64-byte beat.
     - ``top_append_write_error`` (error on one beat of a row)
   * - 46
     - With two failing beats of different response codes the reported code
       depends on arrival order.
     - low
     - The writer reports the code of the lowest failing source beat, as the
       model does. A write error names the first failing append row in row
       order, and only without one the first failing output or LSE write in
       issue order (section 3.5). Each append beat carries its row position to
       the write path for this.
     - ``unit_append``, ``unit_cmd_write``, ``top_rule_wrerr_order``,
       ``top_rule_wrerr_mix``
   * - 47
     - The appended rows' key exponents were never cleared, so a later command
       could keep an earlier command's larger exponent.
     - low
     - The staging buffer clears them when a class's store is claimed.
     - ``unit_kv_stage_app5``, ``unit_kv_stage_app6``
   * - 48
     - The two classes share one landing FIFO, which drains only when the
       write path takes the beat, so a high command's rows can wait behind a
       normal command's.
     - low
     - None. High requests are issued first, the wait is bounded by one
       FIFO of beats, and it is listed in section 10.
     - none
   * - 49
     - D = 64, L = 17: the tail page holds one visible token with a score 10
       above the running maximum. Read literally, section 4.5 rescaled only
       the accumulator that the token reaches, leaving three accumulators at
       the old scale (output 10.83 against -0.969).
     - high
     - The model and the engine rescale every accumulator of the row at every
       page, and section 4.5 now says so, with the order of the adds.
     - ``top_tail_one``, ``top_random``, ``model_accuracy``
   * - 50
     - D = 64, scores 0, one column with +1 and -1 in one partial and
       2^-50 in another: the first partial cancels to ``man = 0`` at a high
       exponent, and the wide add floors the small partial onto that exponent,
       so the output is +0 against 2^-50 / 5.
     - medium
     - The wide add leaves an operand with ``man = 0`` out of the exponent
       choice (section 4.6). The model and ``ew_wacc_add`` carry the rule, so
       the output array's merge bank and the finalize adds both have it.
     - ``top_num_wadd_cancel``, ``model_unit``
   * - 51
     - D = 256, one accumulator takes 2^-50, +1 and -1: the small term is
       shifted out when +1 arrives, and the output is +0 against 2^-50 / 3.
       Section 4.9 did not exclude such outputs.
     - medium
     - Section 4.9 now bounds the domain by the accumulator's running peak
       (outputs below about 2^-24 of the sum of p x abs(v) over l are outside).
     - none (domain statement)
   * - 52
     - The flush-floor bound of section 4.9 was 2^-108 x M, but a dropped
       weight moves an output by up to 2w M / l.
     - low
     - The bound is 2^-107 x M in sections 4.9 and 6.3.
     - none (text)
   * - 53
     - D = 256, FP8: the aligned-sum limit and the combined-scale limit of
       section 4.9 can both be reached in one score, about 1.8 x 2^-22.
     - low
     - Section 4.9 states that the two limits add.
     - none (text)
   * - 54
     - ``mc = ceil(mx)`` read literally on the 16.32 grid, ``k`` naming both
       the rescale and the fine-table index, ``c`` both the scale and the
       rescale code, and a NaN query on a row that sees no token.
     - low
     - ``mc = ceil(mx / 2^32)``, the fine-table index is ``h`` and the rescale
       code ``g``, and a nonfinite query row is nonfinite only when it sees a
       token, as the model does.
     - ``model_unit``
   * - 55
     - The requirements' unit list applies the softmax scale in the query
       loader. Section 4.2 keeps the query as BF16 and the score array applies
       the scale after the exact sum.
     - low
     - Deliberate: the scale is one scalar per page, so one multiply per row
       and token replaces the per-element product and its 40-bit store. The
       datasheet and section 10 state the change from the unit list.
     - ``unit_score_array``, ``unit_query_load``
   * - 61
     - Streaming normal command on read port 0 (top_preempt_spaced): the
       first-key replay waited for a cycle without an R beat, so the buffer
       was held for 200 to 870 cycles and the next high command's first key
       read waited 99 cycles, 141 in top_preempt_restore.
     - high
     - Port 0 holds ``RREADY`` low for the four replay cycles, which start 2
       cycles after the burst's last beat or 1 cycle after the binding,
       whichever is later (section 3.7). The replay still goes through port
       0's landing register, so the case of row 32 cannot return.
     - ``unit_kv_fetch_replay1``, ``top_preempt_spaced``,
       ``top_preempt_restore``, ``top_replay_busy``
   * - 62
     - BF16, D = 128, L = 256, G = 1, T = 8: the eight appended key and value
       rows of page 15 were read as 16 bursts (64 beats) that the staging
       buffer never used, and with the 64 source beats the command took
       1,477 cycles against 1,450.
     - high
     - Bursts wholly within appended rows are skipped by the burst
       generators, and the staging buffer counts their units as finished
       (sections 5.4 and 5.5). A burst that holds any token outside the
       appended rows is still read, and that token waits for it, so no beat
       lands after its block is freed (row 39).
     - ``unit_kv_fetch_skip1``, ``unit_kv_stage_skip7``,
       ``top_append_meas_256_t8_bf16``
   * - 63
     - BF16, D = 128, L = 250, T = 8: the appended tokens 2 to 9 of page 15
       lie between read bursts, since tokens 10 to 15 lie beyond the context.
       A generator that only shortened the block would read them all.
     - medium
     - Each port's generator jumps over the skipped range and reads the
       bursts after it.
     - ``unit_kv_fetch_skip1``
   * - 64
     - FP8, D = 64, a high command with L = 16 and T = 8: units 2 and 3 of its
       first key block are skipped, and unit 0 is the read-ahead burst, so
       port 0 has no burst left for the block and must pass it at once. With
       L = T = 8 unit 0 itself is appended, and a replay would send a done
       record for a skipped unit.
     - medium
     - A block with no burst left on a port leaves that port's generator in
       the cycle it is loaded. A first job that skips its first key burst
       does not bind the buffer, and the request is dropped when the burst
       lands.
     - ``unit_kv_fetch_skip1``
   * - 65
     - An append command in slot s of one class completes, and a new command
       with L = T = 8 takes slot s in the same class. Its only page needs no
       read, so its tokens wait only for a store valid for slot s, which the
       earlier command left set until the new command's claim.
     - high
     - The writer releases the store in the cycle after the owner's done is
       taken, which comes before the record's B response frees the slot
       (section 5.10).
     - ``unit_append`` (release at done), ``unit_kv_stage_skip7``
   * - 66
     - The done of the normal class's owner is taken in the cycle that a
       high append command is picked, and both need a pulse on the single
       claim port in the next cycle.
     - low
     - A claim waits one cycle when a release is due.
     - ``unit_append`` (release at done)
   * - 67
     - An error response on a page after the cut, returned in the cycles between
       the suspend request and the cut's registration, aborted the task. The
       abort was kept across the suspend, so the resumed task ended at once with
       read error detail 0, where the command run alone reports the page's own
       status and detail.
     - medium
     - The scheduler drops the task's page aborts from the suspend decision
       until the marker reaches the output array, and the walker and the fetch
       engine clear the slot's abort state when they see the cut. The output
       array reports with the marker whether a page up to the cut failed, and
       only then is the task resumed as its end job.
     - ``unit_sched_walker``, ``unit_sched_walker2``, ``top_preempt_errors``,
       ``unit_out_array`` (``marker_fail``)
   * - 68
     - A value-block error of the suspended pass was not saved with the images.
       After the resume the output array started with no pass error, so a later
       error could be named in the record.
     - medium
     - The save's beats carry the pass error, the suspend store holds it with
       the images, and the output array loads it with the last restore beat.
     - ``unit_out_array`` (value-block error up to the cut, later end job
       error), no top-level test (section 10)
   * - 69
     - A scale read error failed its page but did not stop the command's later
       reads, as a key or value read error does.
     - low
     - The staging buffer aborts the command when an error response to a scale
       read of a page that is not stale returns. The abort reaches the
       scheduler, the walker and the fetch engine, which drops the command's
       jobs that have no staging units yet, as for a failing page burst.
     - ``top_fp8_errors``, ``top_rule_scale_line``, ``top_scale_err_stop``,
       ``top_rule_abort_scale``, ``unit_kv_fetch_drop1``
   * - 70
     - An append failure reported while its command was suspended would have
       been dropped with the page aborts of the suspend window, so the resumed
       task would have streamed to its first appended token.
     - low
     - The append writer's fail report reaches the scheduler on its own input,
       which no suspend filters.
     - none
   * - 71
     - A read error on a query row failed its pass but raised no abort, so the
       command's later passes were still read and written, where section 3.5
       stops the command at the error.
     - medium
     - The query loader pulses an abort for the command at each error
       response, with the failing pass and the response code, and the scheduler
       stops the command as for a page abort. The walker and the fetch engine
       drop the jobs of that pass and later passes that have no staging units
       yet and mark them with a read error of the query's code, so the record
       is unchanged and the pass before still completes. Merge and finalize
       writes nothing for a pass after a failed pass of the same command,
       whichever order the reads return in.
     - ``unit_query_load``, ``unit_query_load2``, ``unit_query_load3``,
       ``unit_sched_walker``, ``unit_kv_fetch_drop1``, ``top_verif_query_err``
   * - 72
     - 256 tokens, D = 128, BF16, G = 1 and an eight-token append: 1,453
       cycles against 1,450. While both ports landed on one staging side, a
       chunk read met a landing write in half of the cycles and lost, so the
       value stream ran at half the port rate through the last two value
       blocks and ended 38 cycles after the last read beat without append and
       45 with it. A landing register that let the chunk read win then made
       tag 263 of top_preempt_random4 fail: a high command that cut a normal
       task whose restore was still waiting in the softmax unit started its
       running sums from the task's saved sums.
     - high
     - A landed beat that meets the chunk read waits one cycle in a landing
       register of its port, with its done record (section 5.5), which gives
       1,433 cycles with the append and 1,414 without. The failure was in the
       softmax unit. The resumed task's row state is restored at its first
       score, and its restore pages wait until the pages ahead of the resume
       page have been issued. A cut during that wait did not cancel them, so
       they went into the sum after the cut's flush page, ahead of the new
       command's first page. A cut that makes the resume page stale now drops
       restore pages that have not started. With both halves of the page
       buffer full at the restore, no score of the task had been taken, so
       the cut also left the restored maximum and flags in place. The restore
       now counts as the task's state for the cut.
     - ``top_append_meas_256_t8_bf16``, ``top_meas_256``,
       ``top_preempt_random4``, ``top_race_restore_cut``,
       ``top_race_restore_full``, ``unit_kv_stage``
   * - 73
     - The page jobs and the key exponents moved from flops into one-read
       one-write register files. A word read in the cycle it is written
       returns its old contents, so a record pushed while its side's retire
       pointer is about to reach it, or a key exponent landing while its token
       is looked up, could go out stale.
     - medium
     - The job store is read at the next retire pointer in every cycle, and a
       record's first chunk leaves at least three cycles after its push. A
       key exponent word holds one 256-byte unit, which is looked up only
       after its done record and written again only after it is freed.
       Assertions check both the token alignment and that no looked-up word
       is being written.
     - ``unit_kv_stage`` (all seeds), ``top_preempt_random4``,
       ``top_append_random1``, ``top_fp8_random1``, ``top_append_cross``
   * - 74
     - A normal command taken while the resumed command before it still has
       pages in flight is cut. The older command's last page completes under
       that cut, and its suspend images were released only when no cut at all
       was held, so they stayed held and the next saving cut needed a fourth
       slot. The output array kept its record of held images by the same rule.
     - high
     - Both the suspend store and the output array release a command's images
       when one of its pages completes while no cut of that command is held.
     - ``ew_susp_store`` proof, ``unit_susp_store``
   * - 75
     - A cut of another command during a restore abandoned the restore in the
       suspend store, while the output array abandons one only for a kept cut
       of the restoring command and waited for the rest of the restore.
     - high
     - The store records the restoring command and abandons the restore only
       for a cut of that command.
     - ``ew_susp_store`` proof, ``unit_susp_store``
   * - 76
     - A task whose last page finished just before its suspend request was cut
       as none and resumed, so its command ran again and completed twice.
     - high
     - The scheduler ends such a suspend without a resume.
     - ``ew_sched`` proof, ``unit_sched_walker``
   * - 77
     - A high command loaded while the running task's starvation guard held
       off its suspend left the sequencer's slot in the suspend marker, which
       then named the high command instead of the task.
     - medium
     - The marker carries the task's slot.
     - ``ew_sched`` proof, ``unit_sched_walker``
   * - 78
     - A read error on the first key block of a pass, which is read before the
       value block of the previous pass's last page, marked every outstanding
       burst of the command stale, so that value block was emptied and the
       previous pass failed and wrote no rows, where the model writes them.
     - high
     - The abort carries the failing burst's pass and page, and only bursts of
       that page and of later pages are marked stale.
     - ``unit_kv_fetch_pass_err1``, ``unit_kv_fetch_pass_err2``,
       ``unit_kv_fetch_smperr3``, ``ew_rd_mgr`` proof
   * - 79
     - An append that failed while its command was still waiting in the
       scheduler's high register, or while the command's first jobs waited at
       the walker or the fetch engine behind another command's jobs, was
       dropped by units that had not started the command, so its pages were
       still read.
     - medium
     - The scheduler keeps the abort of its waiting high command and ends the
       command at its first job. The walker and the fetch engine keep a
       slot's aborts from the command's acceptance to its first job.
     - ``unit_sched_walker_queued1``, ``unit_sched_walker_queued2``,
       ``unit_kv_fetch_queued1``, ``unit_kv_fetch_queued2``,
       ``unit_kv_fetch_smqueued3``, ``ew_sched`` proof
   * - 80
     - FP8, D = 128, 4,096 tokens: every partition boundary holds the value
       stream for 4 cycles, so the 9,197-cycle target depends on the partition
       size. P = 4 gives about 9,146 cycles, and P = 3, 2 and 1 about 9,234,
       9,402 and 9,914. The merge with the bank's own adder held the stream for
       the same 4 cycles, and the same test on that RTL took the same 9,143
       cycles, so the cost is not new.
     - medium
     - The dependence is stated in section 5.7 and listed in section 10.4. The
       command with 4-page partitions is measured. A boundary's merge
       operations issue back to back once one holds a chunk, which keeps the
       FP8 figures of section 6.4. Skipping the merge operations of a boundary
       at which no row saw a token was not done.
     - ``top_fp8_meas_4k_p4`` (8,950 cycles), ``unit_out_merge1`` to
       ``unit_out_merge3`` (at most 4 held cycles per boundary)
   * - 81
     - Whether the drain and the save read the bank through the
       ``bank_shift`` lowering in front of the read register, and what a drain
       beat carries while merge terms are still held.
     - low
     - None needed. The drain and the save read the entries through their own
       port without the lowering, and the merge terms act only on merge
       operations.
     - ``unit_out_array``, ``unit_out_merge1`` to ``unit_out_merge3``
   * - 82
     - ``bank_shift`` has 13 bits. A shift above 4,096 would wrap the 14-bit
       lowered exponent and leave an entry uncleared.
     - low
     - The softmax unit limits both shifts to 4,096, as section 5.7 now states,
       and ``a_merge_shift`` checks the limit at every boundary.
     - ``unit_out_merge1`` to ``unit_out_merge3`` (shifts of 2,047 to 4,096)
   * - 83
     - Whether the bank-side lowering follows ``scale()`` of section 4.6 for a
       NaN entry and for a clear below -2,048.
     - low
     - It is ``scale()`` itself. A NaN entry passes unchanged and an entry
       with ``exp - n < -2048`` is cleared.
     - ``unit_out_merge1`` to ``unit_out_merge3`` (clears at 4,096, NaN in
       the bank)
   * - 84
     - A copy into an empty bank could take the accumulator after its
       ``part_shift`` lowering when ``part_shift`` is not 0.
     - low
     - The softmax unit gives 0 in that case, and the array also loads a
       shift of 0 for a copy, so the copy is the accumulator before lowering.
     - ``unit_out_array``, ``unit_out_merge1`` to ``unit_out_merge3``
   * - 85
     - Two boundaries could overlap if a partition ended less than eight
       chunks after the last one, for example at a one-valid-token tail page
       at D = 64.
     - low
     - None needed. Every page that is not stale delivers all 16 tokens and
       every chunk of each in order, so a one-page partition has at least 16
       chunks. ``a_merge_overlap`` checks that no partition ends while a merge
       is pending.
     - ``unit_out_merge1`` to ``unit_out_merge3`` (one-page partitions at
       every D), ``top_tail_one``
   * - 86
     - A merge with a NaN operand could take the skip path of a value
       operation and lose the other operand's ``man`` and ``exp``.
     - medium
     - A merge operation never skips for a NaN. It adds ``man`` and ``exp`` as
       the wide add does and ORs the flags.
     - ``unit_out_merge1`` to ``unit_out_merge3`` (a NaN page per pass)
   * - 87
     - A cut page that ends a partition in which no row saw a token could send
       no save beat and never assert ``last``. The timing of the registered
       cut, the moment a token counts as taken and the fate of an abandoned
       restore's remaining beats were not stated.
     - low
     - The merge marks the bank used, so the save sends all 32 bank beats
       with ``last``. Section 5.7 now states that the cut judges tokens from
       the cycle after ``susp_req``, that a page begins with its first chunk
       and that an abandoned restore's remaining beats are never sent.
     - ``unit_out_merge1`` to ``unit_out_merge3`` (cuts 0 to 4 cycles after a
       partition's last chunk), ``unit_out_array``
   * - 88
     - What reset does to pending merge operations, held merge terms and the
       registered cut.
     - low
     - Reset clears the pending merge, its index, the stage flags and the cut.
       The held terms and read register are datapath and are read only by a
       merge issued after a later partition end.
     - ``unit_out_merge1`` to ``unit_out_merge3`` (reset with merge operations
       pending)
   * - 89
     - A normal FP8 task (D = 256, G = 4) resumed at page 7 while another
       normal command that had not started was cut as none. The cut cleared
       the softmax unit's restored flag while the resume page was still
       coming in, so its next score asked for the restore again, and a second
       running-sum restore page added the saved l onto the restored one. The
       task's l doubled from page 7 on, every output was halved and every
       LSE was ln 2 too large, with status 0.
     - high
     - Only a cut that makes the resume job stale clears the restored flag.
       ``a_fill_once`` checks that restore pages are fed once for each resume
       job until it reaches the sum or a cut makes it stale.
     - ``unit_softmax_cut_other``, ``unit_softmax``
   * - 90
     - A normal BF16 task was cut at page 8 while a high command's passes had
       been emitted behind the task's later pages and ahead of the cut's
       marker. The high command's first page reached the row sum after the
       cut page and before the marker's flush page, so it started from the
       task's running sum (18.28), and row 0 of the high command's first pass,
       which sees only token 0, was divided by 29.4 with status 0. When the
       high page had been taken before the cut, its maximum, NaN and error
       flags and split-K bank continued the task's in the same way.
     - high
     - A partition's first page starts from l = 0 (a new ``part_first_i`` of
       ``ew_softmax_sum``) and no running maximum, a pass's first partition
       from an empty bank and its first page from clear flags.
       ``a_first_zero``, ``a_first_m``, ``a_first_bank`` and
       ``a_first_flags`` check these starts.
     - ``unit_softmax_high_ahead``, ``unit_softmax``
   * - 91
     - Normal A (BF16, D = 128, L = 16) ran alone, and normal B took the same
       command slot. A high command cut B while B's page 0 was still in the
       row sum. The save matched the page record of A's last page, which had
       the same slot, pass 0 and page 0, and saved l = 0 and A's maximum as
       B's state, so every output of B was wrong and its LSE was 5.840
       against 5.613, with status 0.
     - high
     - The save never takes the record of a pass's last page, because a cut
       there saves nothing, so it waits for the cut page's own record.
       ``a_save_own`` checks that the saved record is the cut page's.
     - ``unit_softmax_slot_reuse``, ``unit_softmax``
   * - 92
     - In the window of row 90, with the high page taken before the cut
       behind the task's next page, the cut discarded the stale page and the
       live high page behind it, so the high command lost a page. When the
       stale page had started its issue, the tokens it summed before the cut
       stayed in the row sum's tree, and the high page's tokens could follow
       them out of order (``a_tok_order`` fails).
     - high
     - Stale pages stay in the buffer and leave it one at a time at the read
       position, in order. A stale page that runs out requests a flush page,
       as the marker does, before the next page is issued.
     - ``unit_softmax_high_ahead``, ``unit_softmax``, ``top_wbp_random5``
       (``a_tok_order`` during random preemption with write holds)
   * - 93
     - A resumed normal task on its last page: the softmax unit sums the page
       and its row state reaches merge and finalize while the output array is
       still short of the page's last token. A high command then takes a kept
       cut, which drops the page, so the row state waits for a drain that never
       comes and the high command's drain is paired with it
       (``a_drain_pairs``). With assertions off the task reports success with
       most of its outputs unwritten.
     - high
     - A row state whose last page a cut makes stale is withdrawn with the
       page, from the sum, from the row state FIFO or from merge and finalize
       before its first drain beat. ``a_rowst_next`` states that a row state
       waiting in merge and finalize belongs to the pass whose drain comes
       next.
     - ``top_race_drain_kept`` (write responses and then WREADY held low for
       600 cycles after the cut, withdrawal from merge and finalize),
       ``top_wbp_withdraw`` (withdrawal from the sum), ``top_small_kept_b``
   * - 94
     - 4,096 tokens, BF16, D = 128, G = 8, T = 1 at a read latency of 250: the
       normal class held 56 entries per port, 224 cycles of a port's data
       against the 255 that an entry is held, so each port ran at 224/255 of
       its rate and the command took 19,120 cycles against 18,094 (18,044 plus
       the 50 added cycles of latency).
     - medium
     - The normal share is 60 of 64 entries (section 6.1), which holds the
       rate up to 235 cycles and gives 17,877 cycles at 250. A larger share
       queues the append source reads behind more page bursts at 200 cycles,
       and 61 put the 256-token context with an eight-token append over
       1,450. The full rate at 250 needs all 64 entries (section 10.4).
     - ``top_meas_4k_lat250``, ``top_append_meas_256_t8_bf16`` (1,439),
       ``top_preempt_lat_*``, ``top_append_preempt_lat`` and
       ``top_preempt_after_replay`` (7 cycles against 96), ``unit_kv_fetch``
   * - 95
     - A resumed task's restore page was due to start in the cycle in which a
       kept cut made the resume page stale. The cut dropped only a restore
       page that had not started, so the stale restore page entered the row
       sum, and the task's next resume fed a second one for the same page
       (``a_fill_once`` in ``top_race_restore_kept_jit2``).
     - medium
     - A cut that makes the resume page stale also holds back a restore page
       due to start in the same cycle.
     - ``top_race_restore_kept_jit2``
   * - 96
     - Command A in a slot runs a two-page pass and command B takes the slot
       at once with the same pass. A saving cut falls on B's first page while
       A's last page end is still on its way to the row sum's page record,
       which holds A's first page, with B's pass and page. The save took A's
       row state as B's saved state. With the save held for that page end,
       the cut withdrew A's pass-end row state instead, as a page of B after
       the cut.
     - low
     - The case cannot occur in the engine. A slot is given to a new command
       only after the previous command's completion record (section 5.1),
       which follows that command's last drain and row state, so A has left
       the softmax unit before B's first score arrives (section 5.7). The save
       still waits while a page end of the cut's slot is on its way to the
       record, but the withdrawal and the stale checks of every unit rely on
       the slot rule.
     - ``unit_softmax_late_record`` (B follows A as soon as A's probabilities
       and row state are taken, and the cut falls on B's first page while the
       record holds A's last page), proof ``ew_softmax_row.save``
       (``save_own``, unbounded)
   * - 97
     - Merge and finalize chose whether a beat in the lane pipeline takes the
       second partial-sum stage from the drain input's head dimension code,
       whether or not a beat was taken. An idle drain input naming another
       head dimension in the cycle after a D = 64 beat would skip the stage
       and lose the beat, and the select was unknown after reset in a netlist
       simulation.
     - low
     - The select takes the code of the last beat taken, from a register with
       a reset. The output array holds its last drain's job on its output, so
       the design did not reach the loss.
     - proof ``ew_merge_fin`` (a cover on a copy of the wrapper reached the
       loss before the change), ``make gate-reset``
   * - 98
     - A resumed normal task was cut at page 1, and its marker reached the
       softmax unit behind the first pass and three of the four pages of the
       second pass of the high command tag 351 (G = 5, T = 2, D = 256, L =
       51), which the scheduler had emitted ahead of it (seed 2128 of
       wbp_random with read, R gap and B jitter). The marker's flush page
       followed the third page and cleared the row sum, so the second pass's l
       held only its last page (positions 48 to 50) while the output array
       kept all four. Rows 8 and 9 were written about 10.9 and 19.7 times too
       large, with LSE values 2.39 and 2.98 too small and status 0.
     - high
     - The flush page runs only when the sum holds a page cut short or the
       running sum of the cut command (section 5.7), so a partition of any
       other command that is open in the sum keeps its running sum.
       ``a_sum_continues`` checks that every page that continues a partition
       finds the running sum of its own command in the sum, and
       ``a_fill_empty`` that a restore page starts on an empty sum. The
       maximum, flags and bank of the write side were already cleared only
       for a cut of the command whose score was taken last, and the flush
       page writes no page record, so the save is not affected.
     - ``unit_softmax_marker_mid``, ``unit_softmax``,
       ``top_wbp_random_jit2128``, ``top_wbp_random_gap10013`` (R gaps
       alone), ``top_state_random_11112`` (read latency 1 to 12)
   * - 99
     - A high command's first-key burst returned SLVERR, and the next high
       command's request waited for the buffer. The replay's abort of the
       first command arrives in the cycle after the replay's last beat, which
       is the cycle in which the waiting request is kept, and the buffer still
       named the first command and its binding then. The abort marked the new
       burst stale, so the second command's first key unit held no data and
       the command completed with status 3 and detail 0 and wrote no output
       (``top_append_random_hold2138``, tags 285 and 287).
     - high
     - Only a held burst takes an abort of its command, and a stale mark
       requires a bound burst (``a_hoist_stale_bound``). The same rule covers
       an abort from a later page burst of the freed burst's command, which
       can meet a keep at any time.
     - ``unit_kv_fetch_chain1``, ``unit_kv_fetch_chain2``,
       ``unit_kv_fetch_smchain3`` (every episode keeps the second request in
       the cycle of the first command's abort, and all three failed on the
       RTL before the fix), proof ``ew_kv_hoist.prove`` (``f_stale_bound``,
       and ``f_stale_cause`` for an abort of any timing),
       ``top_append_random_hold2138``, ``top_append_random_hold9031`` (holds
       of up to 150 cycles), ``top_append_random_stall9017`` (no write hold)
   * - 100
     - A resumed normal command was cut at page 1 (seed 11014 of
       state_random, read latency 1 to 12), which made pages 2 and 3 stale.
       The softmax read side discarded page 2 from its other half and started
       the high command's first page in page 1's half while page 1's last
       tokens were still in the exponential stages. Each token reads its job,
       rescale and merge terms from its half's page record at stage 4, so
       those tokens left with the high page's job, a value chunk of page 1
       met a probability of the high page (``a_pair_match``), and the normal
       class hung.
     - high
     - A page's first token, which writes the half's page record, waits while
       a token of the same half is in stages 0 to 4 (section 5.7). Two pages
       of one half are otherwise apart by the other half's 16 tokens. The
       merge terms are written at the last token and are then at least 16
       tokens from the next write.
     - ``unit_softmax_discard_half`` (failed on the RTL before the fix, with
       and without an output hold), proof ``ew_softmax_read.record``
       (unbounded, failed at step 31 on the RTL before the fix),
       ``top_state_random_11014`` (also passes with ``+MEM_JITTER``)
