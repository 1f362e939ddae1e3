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

* ``make coverage-check`` runs in CI over the whole suite. The suite covered
  2,725 of 2,766 line and branch points of the RTL (98.5%, no exclusion), and
  158 of the 174 cover points of section 8.6.1. Six of the others are
  excluded as unreachable. Of the ten that no test reached, the first-key
  buffer point has since been redefined on a landed burst that waits for its
  page (section 8.6.1) and is reached by top_preempt_hoist_held, and the
  coverage check was not run again. The nine below are reachable and no test
  reaches them, so the check reports them as known:

  - ``cp_cut_pass_end``, ``cp_preempt_seek``, ``cp_err_desc_high``,
    ``cp_err_record_write``, ``cp_full_cpl_queue``,
    ``cp_full_fetch_records``, ``cp_full_tracker_port1``,
    ``cp_full_rowstate_queue`` and ``cp_full_b_queue``, each with the test
    change that would reach it in section 8.6.1.
* The cover points of FIFOs and counters and of the first-key buffer read
  internal names of ``ew_cmd_proc``, ``ew_append``, ``ew_bt_walker``,
  ``ew_kv_fetch``, ``ew_kv_stage``, ``ew_score_array``, ``ew_softmax``,
  ``ew_merge_fin``, ``ew_write_path`` and ``ew_susp_store`` through the bind in
  ``dv/tb/ew_tb_cover.sv``, so renaming one of them breaks the top-level
  testbench build until the bind follows.
* ``make pnr`` has laid out one unit, ``ew_out_mac`` of the small build
  (section 6.5). Every net was routed with no router DRC violation, the worst
  setup slack over the WC and BC corners is +703.2 ps and the worst hold slack
  +25.9 ps (7,657 cells, 865.2 um2, 69 minutes on one core, 2.4 GB). A first
  run without a hold margin ended at -2.9 ps of hold slack, so the flow now
  repairs hold with a 30 ps margin. ``make pnr UNIT=ew_sched`` stopped in
  clock tree synthesis (RSZ-0060, maximum buffer count), after the hold repair
  found 2,908 endpoints with hold violations and inserted 3,327 buffers. The
  SDC's 50 ps clock uncertainty applies to hold as well as setup, and the
  inputs' minimum delay is 5% of the period, which was not revised. No other
  unit has been laid out, the flat design was not synthesized, and the gate-level test and the reset check from
  unknown values were not run. ``make synth`` times the design in levels before
  placement, without wire parasitics (section 6.5).
* Formal proofs of the acceptance properties are partly bounded and split over
  units (section 8.4). The scheduler proof is bounded at depth 12 with two
  fixed command shapes, so the resume of a suspended task (reached at step 15)
  and a second pass (step 14) lie beyond it, and it ties the append abort and
  the output array's marker failure to zero. That every accepted command
  completes exactly once is proved on the completion queue (unbounded), the
  scheduler (depth 12) and the write path (depth 8), each with abstract
  neighbours, and not across the units. Page order is proved on the
  scheduler only. Read tracking with the suspend cut, the reserved entries
  and the first-key buffer is bounded at depth 10 on the fetch engine. The
  high-priority bound is proved in two pieces (scheduler, then fetch engine),
  not from descriptor acceptance. The append landing, suspend store, write
  path order and descriptor credit counters are in no proof.
* The concurrent forms of the acceptance properties for the top-level
  testbench were written, but they read internal names of units that changed
  after they were written and were not run against the present RTL, so they
  are not in the tree and no top-level test asserts them.
* The read manager proofs (``ew_rd_mgr``, both ports) are bounded at depth 8.
  They were unbounded by k-induction at k = 8 before the generator learned to
  skip bursts within appended rows, and with its new position registers the
  induction at k = 8 failed after 11 minutes, while the base case to depth 8
  passed. Their environment holds the skip range empty, so the skip itself is
  not proved.
* The score array (``ew_score_array``, 96,729 cells) was synthesized and timed
  with the 24-bit combined scale. Its scale multiply (``ew_score_scale``) was
  run again with the 32-bit combined scale (10,804 cells, +1,615.9 ps register
  to register), but the score array was not run again on its new model.
* The requirements' unit list applies the softmax scale in the query loader.
  The query loader now keeps the BF16 query and the score array applies the
  scale once per score after the exact sum (section 4.2, design review row
  55), which moves the multiply but not the result's definition.
* The top (``ew_top``) has not been timed, so no result covers the paths
  between units, among them the combinational read of the query store into
  the score rows' stage 1 registers. Its run waits for the model of every
  unit.
* The score conversion has no register and is timed only inside
  ``ew_score_convert_syn``, whose registers stand for those of the score array.
  The row-sum wrapper, ``ew_fp8_scale`` and ``ew_csr`` were not run again on
  the present RTL. The rows of ``ew_append`` and
  ``ew_write_path`` come from their RTL before the last change to each, and
  the row of ``ew_softmax_exp2`` from its RTL before its flush floor moved to
  -126.
* The staging buffer holds a landing beat that meets a chunk read in a
  register of its port (two 512-bit beats per side), the query loader keeps a
  cut flag per buffer, and merge and finalize checks for an earlier failed
  pass. The synthesis rows of ``ew_kv_stage``, ``ew_query_load`` and
  ``ew_merge_fin`` (section 6.5) come from their RTL before these changes and
  were not run again.
* Timing before placement uses no wire parasitics, and the buffers that
  ``repair_design -pre_placement`` adds to runs with models leave slew
  violations (182 in the output array run) that placement would repair. The
  missing parasitics make the slack optimistic, and the delays of those slow
  transitions are extrapolated beyond the library tables.
* Elaboration runs on the default build only, as one flat run. Wide cells are
  split into one-bit gates before the loop check, which keeps every driver and
  path (section 8.1). The minimal and small builds are linted but not
  elaborated, because each elaboration takes about 14 minutes and the two
  would add about 1,700 CPU seconds to a CI run that is already over its
  budget.
* A CI run is over the 7,200 CPU seconds that two cores give in the
  120-minute limit, so it would not finish on such a machine. It was not run
  on two cores. On 8 cores with a warm compiler cache, ``.ci/run`` took 25
  minutes and about 10,900 CPU seconds up to the coverage check, of which the
  suite's tests took 7,497 CPU seconds with coverage, and the mutant stage
  followed. A cold build adds about 3,000 CPU seconds (section 8.1).
* The output array's unit testbench inlines its pass tasks into one function of
  about 100,000 generated lines, whose compile (about 330 s) dominates a cold
  build of that testbench. A version that runs its plan from one loop built in
  366 CPU seconds instead of 875, but its changed random sequence made one of
  the three seeds fail a suspend check (seed 2, and seed 1 in a second
  version): a second suspend within the first resumed page did not keep the
  images ("cut kept 0, expected 1"). Whether the design or the
  test's expectation is wrong was not analysed, and the testbench is unchanged.
* The test top_rule_ring_base reached its 600 s time-out on a heavily loaded
  machine after 132 CPU seconds, so its CPU time is not known.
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

10.3 Failing tests
------------------

* ``top_verif_query_err``: every command whose query read fails completes
  with the model's record, writes nothing of the failing pass or a later one
  and reads no later pass, but the page jobs that the scheduler had already
  emitted are still translated and read. The test counts 96 page bursts more
  than 400 cycles after the error in pass 0 of a normal command (the jobs past
  the inline pages, held on their block-table line), 126 in pass 1 of a normal
  command and none in pass 1 of a high command, against 112, 756 and 148
  before the query abort. The abort reaches the scheduler only (section 10.5).

* ``top_preempt_random4``: tag 263 (G = 3, T = 6, D = 256, L = 290, causal)
  writes 2,021 output and 14 LSE values that differ from the model by a few
  LSB. The test passes without the staging buffer's landing register and
  fails with it alone, so the register corrupts page data in this preemption
  case. The cause was not analysed.

10.4 Targets
------------

* First high-priority key read within 96 cycles: met (7 cycles in every
  ``top_preempt_lat_*`` case run) for a high command with no other high
  command running or queued, and for one accepted after the previous high
  command's replay window (7 cycles for both such commands of
  top_preempt_restore, 141 before the replay was bounded). A high command
  accepted before that window waits for the first-key buffer, and one accepted
  while the scheduler still holds another high command waits for the
  scheduler (design review row 30).
* The 256-token target of 1,450 cycles: met with G = 8 and T = 1 (1,414
  cycles in top_meas_256, 1,418 with a one-token append in
  top_append_meas_256), and with an eight-token append at G = 1 and D = 128
  (1,433 cycles in BF16 and 1,335 in FP8, top_append_meas_256_t8_bf16 and
  top_append_meas_256_t8_fp8).

10.5 Weaknesses found by probes and reviews
-------------------------------------------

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
  first-key burst has an entry of its own on each port.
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
  127, completes 668 cycles later than alone, while the high command takes 882
  cycles. With partitions of 4 pages, where the merge bank is saved as well,
  it completes 824 cycles later and the high command takes 862
  (top_preempt_cost_4k_p4).
* Where a token of the held page has landed, the preemption tests cannot tell
  from the ports whether the output array has started that page, so they
  accept a cut at that page or the one before and check the rest against the
  cut the resumed reads show.
* top_preempt_spaced failed on the online softmax unit's assertion
  ``a_meta_free`` from the bounding of the first-key replay until the staging
  buffer's landing register was added, and passes since. The cause was not
  analysed, so a fault of the softmax unit's page bookkeeping under closely
  spaced preemptions remains possible, hidden by the changed timing.
* The softmax bank sum restored before a second cut in the same partition is
  reached only by top_preempt_random2, and no directed test covers it.
* An older normal command whose pages are still in the pipeline is never
  suspended, so a high command's first values wait for its pages (design review
  row 37).
* The staging buffer's masking of a done record that arrives in the cycle its
  stale page is released was caught by two of four seeds of a deliberate fault,
  and the case of a stale page retiring before its FP8 scale lands occurs only
  one to four times per seed.
* The append's source and block-table reads share the ports with page data.
  Page bursts that lie wholly within appended rows are not read, but a burst
  that also holds a token outside them is, so at D = 64 in BF16 and in FP8 an
  append that does not start on a burst boundary still reads its first
  appended rows. The 256-token target with a one-token append is met with
  1,418 cycles in top_append_meas_256, and with G = 1 and T = 8 with 1,433
  cycles in BF16 and 1,335 in FP8 (section 10.4).
* The append writer reads its source in parallel with the translation, with
  at most 16 beats in flight, so 64 source beats take four read round trips,
  or five when the source does not start on a 256-byte boundary. A class's
  store is held until its command's record is queued. A large append of a
  short context therefore waits for its store (design review row 41), and the
  next append command of the same class starts its source read only after that
  record. Six such commands of one class (contexts of 20 to 165 tokens, one
  doorbell) take 9,150 cycles in the normal class and 9,116 in the high class
  from the first acceptance to the last record AW in top_append_back2back,
  which has no limit to compare with.
* A scale read error and a failed append abort their command through the
  scheduler and the walker only. The page bursts of jobs already translated,
  which a key or value read error drops in the fetch engine, are still read. A
  failed append translation aborts the command only after the whole source has
  been read, because the writer reads its source to the end (design review
  rows 43 and 69).
* No unit test checks ``marker_fail`` of the output array or the pass error
  that it restores from the suspend store, and no test yet makes a value-block
  error on a page up to the cut that a later error of the same pass follows
  (design review row 68).
* A read error on a query row aborts its command through the scheduler only,
  so the page reads of jobs that the scheduler had already emitted are still
  read, and a pass after the failed one whose jobs went out first is computed
  but writes nothing. The walker marks the jobs that an abort stops with read
  error detail 0, which would name the wrong detail when the failing pass's
  first job is still in the walker, and it would also fail an earlier pass's
  jobs still in it, so the query abort is not sent there. The abort and its
  suppression behind a suspend cut are checked by unit_query_load (design
  review row 71).
* The two classes share the append writer's landing FIFO, which drains only
  when the write path takes a beat, and a class's beats leave it only after
  that class's translation. A high command's rows can therefore wait behind a
  normal command's, including for up to two block-table reads (design review
  row 48).

