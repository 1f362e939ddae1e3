..
   ===========================================================================
   known_issues.rst
   Known issues, unbuilt features and unmet checks
   ===========================================================================

10. Known Issues
================

This list holds every test that fails, every feature of the specification that
is not built, every target that is missed and every check that is skipped or
waived, each with its reason. A test named here in literal text (for example
``top_d128``) is reported by the test runner as a known failure instead of
failing the suite.

10.1 Features not built
-----------------------

* The wide accumulator makes a suspend image 16 KB (61 bits per element,
  stored as 64), against the 8 rows by 256 FP32 of the requirements (design
  review row 21). The suspend store holds three such images.

10.2 Checks not run or not complete
-----------------------------------

* ``make coverage-check`` runs in CI over the whole suite. In the ``.ci/run``
  of ``5594ed9`` the suite covered 2,952 of 2,991 line and branch points of
  the RTL (98.7%, no exclusion) and hit 177 of the 185 cover points of
  section 8.6.1. The other eight are excluded as unreachable or listed, among
  them cp_full_tracker_port1, because the first-key burst, the only read that
  may take a port's last entry, always goes to port 0, and the row state FIFO
  full. top_ver_fetch_records reaches the planner's record FIFO full when run
  alone with coverage.
* The proof of ``ew_append`` runs on the small build, which has no FP8 path,
  so the FP8 beats' early data read and entry release are not in it. They
  are checked in simulation only, by the unit test and the top-level append
  tests with the entry order and one-read assertions of ``ew_append_beat``.
* The exclusion of the row state FIFO full rests on its depth of two, which
  no document gives. The depth and the largest fill (one row state) were read
  through a hierarchical probe of the FIFO in a testbench build outside the
  tree, during top_random and a run of one-row commands behind commands of
  one to eight rows with AW and W held, and the argument of section 8.6.1 was
  written from sections 5.7 and 6.5 of the datasheet.
* The cover points of FIFOs and counters and of the first-key buffer read
  internal names of ``ew_cmd_proc``, ``ew_append``, ``ew_bt_walker``,
  ``ew_kv_fetch``, ``ew_kv_stage``, ``ew_score_array``, ``ew_softmax``,
  ``ew_merge_fin``, ``ew_write_path`` and ``ew_susp_store`` through the bind in
  ``dv/tb/ew_tb_cover.sv``, so renaming one of them breaks the top-level
  testbench build until the bind follows.
* ``make pnr`` has laid out fourteen units of the small build under the
  present SDC with a passing report check (section 6.5.3): ``ew_out_mac``,
  ``ew_out_bank``, ``ew_sched``, ``ew_score_scale``, ``ew_stats``,
  ``ew_fp8_vscale``, ``ew_merge_lane``, ``ew_softmax_exp2``,
  ``ew_softmax_sum``, ``ew_csr``, ``ew_fp8_scale``, ``ew_bt_walker``,
  ``ew_write_path`` and ``ew_merge_prep``, the walker and the write path with
  an output hold repair margin of 40 ps. The layout of ``ew_write_path``
  without the margin missed hold at BC by 3.9 ps. ``ew_cmd_proc``,
  ``ew_kv_fetch``, ``ew_kv_stage``, ``ew_append`` and ``ew_susp_store`` have
  no layout, nor have ``ew_score_row`` or the query loader. The run of
  ``ew_susp_store`` stopped in global placement (GPL-0305) with its 24 RAM
  macros at the flow's default settings. Three runs of up to 9 GB each do
  not fit beside the other work on the project's machine. The datapath units
  and the top have not been laid out through their sub-blocks.
* The port hold budget (section 6.5.3) assumes that the top's clock tree
  delivers the edge to every unit's clock pin at the same time, within the
  10 ps of hold uncertainty. The top is not laid out, so that skew is not
  checked.
* No build synthesizes whole, so the gate-level checks stitch the netlists of
  the units that hold control state into ``ew_top`` (section 6.5.4). On the
  ``make synth`` netlists of ``73f7797``, the nine control leaves,
  ``ew_merge_prep`` and the five parents pass the reset check in its six
  groups, and ``make gate-test`` passes with those fifteen netlists. One test
  (``bf16_d64``) runs at gate level.
  The replicated datapath cells of the parents are empty modules with
  floating outputs in the reset check, and the row sum with its reset valid
  flags stays RTL in both checks.
  The top-level test simulates the Liberty function of every cell instead of
  the ASAP7 cell models, and it reads the RTL without its assertions, the
  cover bind and the property bind, since the binds read names inside the
  replaced units.
  In the reset check the units left in RTL are simulated as Yosys writes them
  from the RTL, so an unknown value that RTL semantics resolve is not seen
  there. The write path's ``wr_ready_o`` and the drain and row state readies
  of merge and finalize follow unreset payload while their valid is low,
  which the specification allows, so the check requires them known only while
  their valid is not low.
* ``make synth`` times the design in levels before placement, without wire
  parasitics (section 6.5).
* The softmax row's control is proved over a stand-in of the row sum
  without arithmetic (``dv/formal/ew_softmax_row_fv.sv``).
  ``ew_softmax_row.fill`` (k-induction) shows that a restore feeds at most
  one restore page and that a dropped or stale restore feeds none,
  ``ew_softmax_row.first`` (abc pdr) that a partition's first page enters
  the sum with a zero running sum, and ``ew_softmax_row.save`` (k-induction)
  that a save pushes the row state of the cut page itself.
  ``ew_softmax_row.kept`` (k-induction) shows that the page record is not
  overwritten while the save waits, and it assumes that no later page ends
  at the sum between a saving cut and its save. The output array holds its
  inputs after the cut page only until its own images have left, and merge
  and finalize and the suspend store take those images whatever the row
  state does, so this assumption is stronger than the output array gives
  (read from ``ew_out_array``, ``ew_merge_fin`` and ``ew_susp_store``).
* ``ew_softmax_row.room`` checks the same property without that assumption,
  under three rules of the output array, merge and finalize and the
  scheduler (``dv/formal/README.rst`` section 3.8), which are read from the
  datasheet and the RTL and not proved. It passes only as a BMC to depth 40,
  so its unbounded proof is not met. A k-induction failed on the row state
  place count, which no invariant yet ties to the pass-last pages between
  issue and the row state push, and an abc pdr run did not end within 600
  seconds.
* Formal proofs of the acceptance properties are split over units (section
  8.4). The scheduler proof is unbounded but uses two slots,
  shapes of at most three pages and two passes, and an abstract output array
  that clears a slot's kept-cut record when a page of the slot finishes under
  no cut of that slot, as ``ew_out_array`` does. That every accepted
  command completes exactly once is proved on the completion queue, the
  scheduler, the output array and the write path (unbounded), each with
  abstract neighbours, and not across the units. The output array proof
  (``ew_out_cpl`` ``array``) shows that every pass end gives exactly one
  drain, in order, with its command end, and ``array_bound`` that the drain's
  last beat is taken within 68 cycles of the pass end while the drain's ready
  is low for at most one cycle at a time. Merge and finalize is proved alone
  (``ew_merge_fin.prove`` and ``ew_merge_fin.records``, unbounded) over
  free drain, row state and cut inputs: every drain beat pairs with the row
  state of its own pass, a withdrawn row state is never paired and queues
  nothing, every other row state taken pairs with one drain in order, a
  command's END is queued at most once, with its error state, and no later
  pass's drain is taken before it has been queued. The records are checked
  where they enter the write queue and where the queue head becomes a
  request, not at the write path. That a record is queued at all when no
  later drain follows, and that every output chunk is written, are not
  proved. The rules of the output array and the softmax unit
  that this proof assumes are proved only for the drain order
  (``dv/formal/README.rst`` section 3.7). ``ew_out_cpl.prove``,
  ``ew_out_cpl.bound``, ``ew_out_cpl.fin``, ``ew_out_cpl.fin_ok``,
  ``ew_out_cpl.array_err``, ``ew_out_cpl.bmc``, ``ew_out_cpl.fin_bmc`` and
  ``ew_out_cpl.cover`` take in merge and finalize or the drain's error state
  and ended undecided at the 900-second time-out of their sby file, so they
  are listed in ``FV_OPEN`` (``make formal-open``, outside CI). The two units
  are therefore in no proof together, and the drain's error state and the
  bound to the write path are not proved. Beyond the drain bound, no proof
  shows that a command completes at all, only that it completes at most once
  and at its last page.
  Page order is proved in ``make formal`` on
  the scheduler, the walker, the fetch plan and one staging side, each unit
  alone with abstract neighbours. Their assumptions on each other are matched
  to the neighbours' assertions in an assume-guarantee table
  (``dv/formal/README.rst`` section 3.5), and no proof takes two units
  together. The lanes are in no proof and the output array only in the
  completion proof, so the
  scheduler proof's abstract output array (page order and cut rule) and its
  rule that a command never enters a live slot are not proved, nor are the
  staging side's head dimension codes and its 4 waiting records. The walker's
  translation is checked on one block-table entry picked freely for the run,
  and its proof assumes that the suspend cut clears only with the walker
  empty. The staging side is proved without the record store, scale reads
  and append claims around it, with a free stale state that stays set in
  place of the cut. Read tracking with the suspend cut is proved unbounded on
  one read manager, with the read-ahead burst and its replay tied off and the
  cut assumed valid for two cycles at least. With the reserved entries and the
  first-key buffer it is proved unbounded on the fetch engine. The
  high-priority bound is proved as a chain from the landing of the
  descriptor's last beat (command processor, scheduler, fetch engine). The
  slot order that the fetch engine's link assumes (one request per high
  command of a slot, and the first job after its request, once) is asserted
  by the scheduler and walker proofs, which assume of the fetch planner what
  the fetch engine proof shows. The scheduler proof also assumes that the
  output array finishes a high command's first job only after the planner has
  passed it on, which no proof shows. The suspend
  store's slot count is proved with abstract neighbours. The rules it
  assumes of them (a cut is kept
  exactly when the store holds its command's images, and only a saving cut
  sends images) are checked only by assertions in simulation, and one older
  normal command at most is modelled behind the running task. Across the units
  the five properties are checked only in simulation, by
  ``dv/tb/ew_tb_props.sv`` in every top-level test.
* The top-level property module ``dv/tb/ew_tb_props.sv`` reads internal names
  of ``ew_cmd_proc``, ``ew_kv_fetch`` (its read managers and trackers),
  ``ew_write_path``, ``ew_append``, ``ew_susp_store`` and ``ew_score_array``
  through its bind, so renaming one of them breaks the top-level testbench
  build until the bind follows. Its first-key assertion takes the condition
  of section 3.7 from the ports and two internal names (the first-key flag of
  the tracker entry and the replay end), and settles a landed burst that is
  not replayed only one cycle after the latest close its window may have, or
  at its command's record when the command issues no second key burst, so a
  high command accepted in between is not checked. It counts from the last
  beat of the latest two-beat read, which falls short of the command's own
  descriptor if another descriptor lands before the acceptance. It counts the
  cycles with port 0's AR refused, as the latency of section 3.2.1 does,
  although the datasheet measures its targets without backpressure, so a
  memory that refuses AR long enough fails it.
* The two suspend store faults that its proof found (section 8.4) are
  reached only by unit_susp_store. top_cut_behind_resume cuts a normal
  command behind a resumed one while the resumed one restores and while it
  completes its last page, and passes, but it was not run on the RTL before
  the fix, so it is not known whether it would catch either fault.
* The requirements' unit list applies the softmax scale in the query loader.
  The query loader now keeps the BF16 query and the score array applies the
  scale once per score after the exact sum (section 4.2, design review row
  55), which moves the multiply but not the result's definition.
* The score conversion has no register and is timed only inside
  ``ew_score_convert_syn``, whose registers stand for those of the score array.
* The query store lands each port's beats in that port's half of every row
  (section 5.6). Its 68,295 flops alone are above the 60,000 cells that one
  layout run can take, so the query loader cannot be laid out whole.
* Timing before placement uses no wire parasitics, and the buffers that
  ``repair_design -pre_placement`` adds to runs with models leave slew
  violations (182 in the output array run) that placement would repair. The
  missing parasitics make the slack optimistic, and the delays of those slow
  transitions are extrapolated beyond the library tables.
* Hold is timed before clock tree synthesis, with an ideal clock and the 50 ps
  clock uncertainty, and register paths with little logic have down to
  -19.2 ps of hold slack at BC. Hold buffers are inserted only by
  ``make pnr``, so ``make synth`` lists hold slack without a limit.
* The staging buffer (``ew_kv_stage``) has 128,570 cells and 77,320.1 um2
  with +891.1 ps of register setup slack at WC (section 6.5.1). Each side
  takes about 38,000 cells, whose generic gates are about a fifth above the
  estimate of its groups, mostly in the FP8 conversion and readiness, and the
  key exponents take 12,919. The scale store (``ew_fp8_scale``, 20,180 cells) and
  the page records (14,802 cells) were not examined for area.
* The tests top_preempt_random1, top_preempt_random2 and top_preempt_random4
  reached their former 900 s time-out in a run of the preemption lines on a
  heavily loaded machine, after 236, 218 and 323 CPU seconds, and
  top_rule_ring_base its former 600 s after 132. Run again alone without the
  time-out, top_preempt_random1 passed in 460 CPU seconds (1,463 s of wall
  time), top_preempt_random2 in 376 (931 s) and top_preempt_random4 in 421
  (823 s). Every time-out is now at least eight times the line's CPU time in
  an 8-core run (2,460, 1,500, 2,160 and 1,260 s for these four, section 8.1),
  but a machine loaded beyond that ratio can still end a passing line by its
  time-out.
* The test top_append_random2 failed once on a heavily loaded machine, with
  the accuracy script exiting 1, and the same script passed on the same dump
  when run again. The cause was not found.
* Mutant 16 is waived as equivalent by reasoning, because an eqy run on it had
  not finished after 17 minutes and was stopped.
* The Murphi models of ``make model`` do not include the append writer or the
  append store. Appended tokens wait for their own bursts and for the store,
  and the store is held until the command's record, which the unit and
  top-level tests cover, but no model checks that protocol.
* Mutant 5 is waived as equivalent. Its proof (equiv_mutant_05) is a k-induction
  on a miter of the scheduler with and without the fault, not an eqy or mcy
  run, because eqy compares the changed register itself.
* A high command whose first pass added onto a suspended task's running sum,
  because the task's marker trailed that command's jobs behind the task's
  guaranteed pages, is not reached by top_state_guard_high. On the RTL before
  the softmax fix none of its 63 rounds differed from the model and each
  counted two suspends. top_state_first_live reaches the window in 11 of its
  12 rounds (cover point cp_first_page_open_sum) and failed those 11 rounds on the
  RTL before the softmax fix, where the four-pass high command's outputs and
  LSE differed from the model with status 0. It reaches the window only
  through the starvation limit running out inside the task's guaranteed
  pages, which the ports do not show, and it fails when no round reaches the
  point. The unit test unit_softmax_high_ahead reaches it in the softmax unit.
  top_state_restore_other and top_state_slot_reuse reached their faults in 5
  of 80 and 5 of 48 rounds on that RTL, and a change of timing can move their
  windows away from the rounds.
* The small build runs at the top level in the four top_small lines only
  (section 8.12). The other top-level tests are not run on it, for their
  CPU time, and those that send FP8, append or tree-mask commands cannot run
  on it, because its ``BUILD`` reads 0. It is built without coverage or the
  cover bind, so its runs add nothing to the figures of section 8.6.
* top_state_random1 passed on the RTL before the softmax fix, as did seeds 2
  to 4, so it is not known to catch any of the three state faults.
* top_small_slot_reuse and top_small_kept_b pass on the present RTL and were
  not run against the slot reuse fault or the kept-cut fault of the small
  build that they are aimed at, so it is not known whether they would catch
  them.
* The suspend store writes a save beat straight from ``save_i`` over four
  cycles (section 5.9), so the beat must stay unchanged until it is taken.
  The store's proof assumes this (``m_save_hold_legal``). No proof shows that
  the output array and merge and finalize keep the rule, and ``a_save_held``
  checks it in simulation only.
* The softmax save's wait for a page end of the cut's slot on its way to the
  row sum's page record (design review row 96) is reached by no simulation,
  because a slot is reused only after its command's completion. The proof
  ``ew_softmax_row.save`` covers it, because its wrapper lets a slot be
  reused right after its command's last page. The unit test of row 96
  reaches only the nearest window that the slot rule allows.

10.3 Failing tests
------------------

* ``top_fp8_meas_4k_p2`` takes 9,200 cycles and ``top_fp8_meas_4k_p1`` 9,700
  cycles for the FP8 4,096-token command at D = 128 with partitions of 2 and 1
  pages, against the limit of 9,197 (section 10.4). Their outputs match the
  model and the float64 bound.

10.4 Targets
------------

* A whole CI run must stay under about 7,200 CPU seconds, so that it finishes
  in 120 minutes on two cores. The run of ``5594ed9`` on two cores took
  7,825 CPU seconds and 66 minutes (section 8.1), so the budget is missed by
  about 600 seconds while the time limit is met. The suite took 4,312 CPU
  seconds of it, against 3,507 in a run of ``7ddd4ce`` on eight cores.

* First high-priority key read within 96 cycles: met (7 cycles in every
  ``top_preempt_lat_*`` case run) for a high command with no other high
  command running or queued, and for one accepted after the previous high
  command's replay window (7 cycles for both such commands of
  top_preempt_restore, 141 before the replay was bounded). A high command
  accepted before that window waits for the first-key buffer, and one accepted
  while the scheduler still holds another high command waits for the
  scheduler (design review row 30). A D = 256, G = 8 high command with a
  two-token append behind a D = 256 normal command without append read its
  first key 7 cycles after acceptance in top_verif_high_lat_append.
  Under the random memory timing of section 8.2.1 the first-key assertion of
  section 8.4.1 counted at most 23 cycles for a command that section 3.7
  bounds.
* The 256-token target of 1,450 cycles: met with G = 8 and T = 1, with or
  without a one-token append (1,419 in top_append_meas_256), and with an
  eight-token append at G = 1 and D = 128 (1,439 cycles in BF16 and 1,395 in
  FP8).
* Requirement 3 sizes the ports for 250 cycles of memory latency. The 64
  entries of a port cover up to 251 cycles, but the normal class may hold 60
  of them (section 6.1), which keep the full rate only up to 235 cycles. At
  250 cycles a port runs at 240/255 of its rate, and the 4,096-token BF16
  context at D = 128 takes 17,877 cycles in top_meas_4k_lat250, within its
  limit of 18,094. A larger share delays the client reads queued behind page
  bursts at 200 cycles (section 6.1), and the one entry kept for a high
  command's first key read leaves at most 63.
* The FP8 throughput target of 9,197 cycles depends on the partition size,
  because each boundary holds the value stream for 4 cycles. It is met with
  partitions of 4 and 3 pages (8,951 cycles in top_fp8_meas_4k_p4 and 9,036 in
  top_fp8_meas_4k_p3) and missed with partitions of 2 and 1 pages (9,200 and
  9,700 cycles, section 10.3), where the bounds of section 5.7 are 9,337 and
  9,849 cycles.

10.5 Weaknesses found by probes and reviews
-------------------------------------------

* Some random top-level tests set memory knobs of their own over those given
  on the command line, without a message. wbp_random and small_random
  replace ``+READ_LATENCY``, ``+WRITE_LATENCY``, ``+WR_HOLD_MAX`` and
  ``+WR_HOLD_GAP``, and state_random replaces the latencies and the read and
  B jitter, so a suite line that names those knobs for these tests does not
  run with them.
* top_race_drain_kept withdraws a row state that merge and finalize has
  already loaded, and top_wbp_withdraw one that is still in the row sum (3 of
  its 13 rounds on the suite's seed, ``cp_rowst_drop_sum`` and
  ``cp_rowst_drop_head``). top_cover_rowst_fifo raises the mark of a row state
  held in the row state FIFO (cp_rowst_drop_fifo) in one round, in the cycle
  in which merge and finalize takes that row state, so the row state is
  withdrawn by merge and finalize. That no row state waits longer in the FIFO,
  so that no entry marked there is ever dropped at the FIFO's head, rests on
  reasoning (section 8.6.1), and the head drop of such an entry runs in no
  test. A temporary cover point, not committed, counted no cycle in which
  merge and finalize refused the row state at the FIFO's head over ten
  top-level lines (top_random, top_preempt_random_jit1, top_splitk_random3,
  top_preempt_backpressure, top_race_restore_kept, top_race_drain_kept,
  top_wbp_random1, top_state_random1 and the two top_cover lines). The round that reaches the point is the one whose cut is first seen
  in the cycle after the push (53 cycles on the present RTL). A change of
  more than three cycles in the path from the key burst to the push, or in
  the path from the descriptor to the cut, moves that round out of the sweep,
  and the test then fails.
* A sweep of state_random over seeds 11000 to 11299, outside the suite,
  passed every seed but 11091 on the present RTL. Seed 11091 fails the
  testbench's latency check with "high tag 275 issued no first key burst",
  with every output, LSE and status equal to the model's, and fails the same
  way on the RTL before the softmax read side's wait (design review row 100).
  Tag 275 (FP8, D = 256, L = 4, with append) was accepted while the previous
  high command was running, and its first page reads only the bursts at
  offsets 4 to 15 of its blocks, since offsets 0 to 3 lie wholly within its
  appended rows. Section 3.7 of the interface lets such a page read every
  burst itself, skipping appended ones, when its first key burst was not read
  into the buffer, so the check, which requires that burst of every high
  command with status 0, is likely stricter than the datasheet. The cause
  inside the design was not traced.
* That a cut with ``none`` set never makes a summed last page stale rests on
  reasoning: the sum runs at most a few tokens ahead of the output array, so
  the page is open there and the cut falls on it.
* The output array starts a save once the cut page has closed, and an open
  page of a high command does not hold it. A saving cut that arrived while a
  high page emitted ahead of the marker (design review row 98) was being
  accumulated would save that page's partial sums as the task's image. That
  this never happens rests on reasoning from ``ew_sched`` and
  ``ew_out_array``. A high command's pages go ahead of a marker only when the
  task has already emitted its last page under its starvation guard, so by
  the time such a page reaches the array the task's last page has finished
  and cleared the record, and the cut is ``none``. No assertion checks it.

* A probe fault that dropped the exponent raise of the first operand in
  ``ew_wacc_add`` survived unit_out_array. It moves one floor bit of a
  48-bit mantissa, which a BF16 output almost never shows, and no test looks at
  the wide add's result directly.
* With FP8 values and ``|vs|`` below 1, ``pv = rnd40(p x vs)`` flushes below
  2^-126, so a token whose p lies between 2^-126 and 2^-126 / ``|vs|`` counts
  in l but adds nothing to the output. An output that depends on such tokens
  lies outside the accurate domain (section 4.9). The model's own unit test
  checks the floor of p with BF16 values only.
* The rounding carry of p in the exponential cannot occur with the committed
  tables (y is at most 2^41 - 356), so unit_softmax reports that cover point
  as unreachable.
* The limit counters of unit_score_array and unit_query_load count when
  a case is generated, not when it is checked.
* No test reaches the saturation of a statistics counter or the carry into the
  HI word of a 64-bit counter. Over the interval of top_stats_range the widest
  counter (``STAT_RD0_BYTES``) reaches 1,740,736, 21 of its 64 bits, and the
  32-bit ``STAT_DONE``, ``STAT_SAT`` and ``STAT_HIGH_LAT_MAX`` reach 22, 361
  and 297. A carry into the HI word of a byte counter needs 2^32 bytes on one
  port, about 67 million cycles of reads at the full rate, and a 32-bit count
  needs 2^32 records, saturations or cycles, which no test can run. The three
  stall counters are checked exactly only by unit_cmd_write, and at the top
  level only against the busy count. The staging-stall counter counts refusals
  at the fetch engine's input, not at the planner's allocation stage.
* The testbench memory answers every beat of a read burst with the error of any
  range that the burst touches, so no top-level test returns an error on one
  beat of a burst while its other beats succeed. The engine's query, key, value
  and source bursts hold bytes of one structure each (top_rule_query_tail
  shows a pass's last query burst ending at its last row), so the outcome of
  the per-beat rule of section 3.5 is the same, except which appended rows of a
  failed source read are written, which is free.
* The float64 check of FP8 commands applies to power-of-two, zero and flushed
  scales only. Commands with other FP32 scales, NaN on a visible token,
  nonfinite scales or saturated scores are compared with the model alone,
  because the accuracy script reads the cache as BF16 with one scale per
  position.
* The rule that the first partition to see a token is copied into the bank
  rather than added to an empty one changes a result only when an accumulator
  is at 2^45 or more, and no test forces that.
* High-class client reads (query and scale) are counted in the normal share of
  tracker entries, because a client request carries no class. Only the
  first-key burst has an entry of its own on each port. They also queue at the
  memory behind the page bursts that the normal task has in flight, so a
  16-token high command that cuts a streaming command writes its first output
  383 cycles after acceptance, against 337 on an idle engine
  (top_replay_busy).
* A value block may go ahead of the next page's key block while that job waits
  for staging units, and unit_kv_fetch accepts that order only then. With the
  share of 60 the staging ring fills in that test, because its memory returns
  ready bursts in random order. A probe fault that sent the value block
  whenever both managers were idle failed unit_kv_fetch with a share of 56 but
  passed it with 60.
* The bound of the first-key replay window (section 3.7) is checked against
  the AR of the page's next key burst by the fetch engine's unit tests
  (the replay and preemption cases of the fetch engine's testbench). The top-level
  memory model checks only that ``RREADY`` of port 0 is low for exactly four
  cycles at a time and that port 1 never lowers it.
* The fetch engine's proofs pass with the bounded replay, whose RREADY window
  on port 0 they allow, but the read manager's proof holds the skip range
  empty, so the skipped bursts are covered by simulation only, and the Murphi
  models of ``make model`` include neither change.
* The suspend save and the restore each move their images one after the other
  at 128 bytes per cycle (up to 256 cycles with a merge bank), and the restore
  starts only when the resume job reaches the output array, so every
  preemption adds up to about 256 cycles to the suspended command (design
  review row 35). The softmax unit reloads its running sum through the sum
  pipeline, up to 16 cycles per suspend and 32 per resume. These parts are
  not measured apart. In top_preempt_cost_4k a 4,096-token command (BF16,
  D = 128, G = 8) cut once by a 64-token high command, and resumed at page
  127, completes 644 cycles later than alone, while the high command takes 702
  cycles. With partitions of 4 pages, where the merge bank is saved as well,
  it completes 813 cycles later and the high command takes 684
  (top_preempt_cost_4k_p4).
* The preemption tests bound the suspend cut from above only (section 8.7),
  by the held page and its pass, and take the cut from the resumed reads. A
  cut any number of pages before the held page therefore passes the port
  checks, and a cut placed too early is caught only by the comparison with the
  model. The resumed pass is taken from the task's first query read from 64
  cycles after the acceptance on, so a query read of a later pass requested
  before the cut but issued after that would be taken for the resumed pass.
  Value bursts issued while the high command streams are compared with the
  cut by page index only.

* An older normal command whose pages are still in the pipeline is never
  suspended, so a high command's first values wait for its pages (design review
  row 37).
* The staging buffer's masking of a done record that arrives in the cycle its
  stale page is released was caught by two of four seeds of a deliberate fault,
  and the case of a stale page retiring before its FP8 scale lands occurs only
  one to four times per seed. top_stale_done_release and top_stale_scale_late
  make both on purpose (section 8.11), but neither was run against that fault.
  The first reaches its cover point in one of its 11 rounds, and the point
  takes the first cycle of the cut as the release cycle, which the staging
  buffer's ports do not show.
* The append's source and block-table reads share the ports with page data.
  Page bursts that lie wholly within appended rows are not read, but a burst
  that also holds a token outside them is, so at D = 64 in BF16 and in FP8 an
  append that does not start on a burst boundary still reads its first
  appended rows. The 256-token target with a one-token append is met with
  1,419 cycles in top_append_meas_256, and with G = 1 and T = 8 it is met with
  1,439 cycles in BF16 and 1,395 in FP8.
* The append writer reads its source in parallel with the translation, with
  at most 16 beats in flight, so 64 source beats take four read round trips,
  or five when the source does not start on a 256-byte boundary. A class's
  store is held until its command's record is queued. A large append of a
  short context therefore waits for its store (design review row 41), and the
  next append command of the same class starts its source read only after that
  record. Six such commands of one class (contexts of 20 to 165 tokens, one
  doorbell) take 9,221 cycles in the normal class and 9,235 in the high class
  from the first acceptance to the last record AW in top_append_back2back,
  which has no limit to compare with.
* The output array testbench's cases with two cuts can draw a first resumed
  page that is the last page of the pass. When that page ends in the cycle of
  the second request (D = 64, the trigger on token 14, no gap), the cut ends the
  command, which the specification allows, but the testbench still expects a
  resume and a pass still to be written. A variant of the plan with three more
  error cases drew it on seed 3, where the testbench reported a wrong
  ``marker_fail`` expectation and merge and finalize's ``a_drain_pairs`` then
  fired. The three suite seeds of the committed plan do not draw it.
* top_verif_cut_value_err makes a value-block error on a page up to a cut
  that a later error of the same pass follows (design review row 68), in four
  cases at D = 128 and 256, one of which lands before the acceptance, and a
  fifth case at D = 64 has no later error. The output array's unit test makes
  one as well, with the key stream, the row state and the failed task's end
  job driven by its testbench, and checks ``marker_fail`` and the restored
  pass error.
* A failed append translation stops the command's page reads at once, but the
  append writer still reads the rest of its source, because a failing source
  beat later in the source is reported ahead of the translation (section 3.5)
  and the model does the same. Stopping those reads as well needs the
  translation reported first in the specification and the model.
* The two classes share the append writer's landing FIFO, which drains only
  when the write path takes a beat, and a class's beats leave it only after
  that class's translation. A high command's rows can therefore wait behind a
  normal command's, including for up to two block-table reads (design review
  row 48). An FP8 beat takes four cycles to leave the FIFO, because the
  quantizer has eight lanes, and an FP8 beat behind a BF16 beat waits up to
  three cycles more for that beat's data read.
* A cut that arrived while the softmax unit held a resumed task's restore
  pages behind the previous high command's last page let those pages feed the
  task's saved running sum into the next high command's rows (design review
  row 72). The landing register of the staging buffer exposed it in
  top_preempt_random4, where a check of every chunk read against the last
  beat landed at its address had found nothing, because the staging data was
  right. top_race_restore_cut and top_race_restore_full make that case on the
  suite's seed by delaying the last one or two value blocks of the first high
  command by 1,000 cycles, and both failed before the fix. They reach the
  window only while the resumed task's first scores arrive within that delay,
  which no check of the tests confirms from the ports, so a change of timing
  can make them pass without reaching the case. A restored maximum that a cut
  left in place when the page buffer was full (design review row 72), now
  cleared, changes an output only when it flushes the next command's
  probabilities. No test forces that, so no test fails without that part of
  the fix.

* top_ver_cut_error_stop accepts a resume from any page up to the failing
  page, which a cut before the held page allows (section 8.7), and then
  checks only the record. On the suite's seed neither round reads a page after
  the cut, so both reach the check that the resumed task reads nothing, but a
  change of timing can move a round to the weaker check.
* top_race_restore_kept and top_race_restore_next were not run against a
  fault that lets a restore run into the next command's pass, so it is not
  known whether they would catch one. The ports do not show when a restore
  starts. On the suite's seed every round of top_race_restore_kept makes a
  kept cut (cp_cut_kept), and 11 of its 26 rounds make it while the restore
  is requested or its images move (cp_preempt_restore). top_race_restore_next
  places its cut while the restore waits behind the first high command's late
  values, which the ports show, and none of its rounds cuts while images move
  (cp_cut_next_restore), a case that top_cut_behind_resume reaches.

* The datasheet gives the number of commands the engine holds (four, at most
  three of them normal) for the default build only. On the small build a
  second normal command is accepted only after the first one's record, and a
  second high command only after the first high command has freed its slot
  (section 8.12), which no document states.
* On the small build the sweeps of top_wbp_kept_b and top_wbp_kept_w do not
  sweep, because the second high command waits for the first one's slot.
  top_small_kept_b steps the release from the landing of the resumed values, but the ports do not show whether the task's row state had
  left the softmax unit at the cut, and its first three rounds give the same
  acceptance cycle relative to the first high command's record.
* Four tests of the default build stop on the small build on a premise of
  their own (section 8.12). cring_full stops because its four-entry
  completion ring never filled, since the small build's records did not
  arrive faster than the test's software drained them. preempt_errors,
  preempt_reset and preempt_restore hold a page's value bursts and wait for
  the next page's keys, which never land. By the sizes of the small build
  (six normal tracker entries per port, 16 KB of staging per side) the held
  bursts leave no room for those reads, but this was reasoned and not
  traced. None of the four is in the suite on that build.
* The read trackers of ``ew_kv_fetch`` still take 2,878.7 and 2,807.5 um2, of
  which 848.7 um2 each are flops (section 6.5.1).
  Every entry keeps its 16-bit page position and compares it with the failing
  page of an abort and with the suspend cut in every cycle, so that the stale
  and drop marks are set in the cycle the event is seen. A scheme with fewer
  compares would change how stale bursts are marked and was not attempted.
