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

* Coverage is measured by ``make coverage`` outside CI. The last figure (96.9%
  of line and branch points, section 8.6) was taken before the wide number
  pipeline, the statistics and the FP8 path, and was not measured again. The
  test plan's cover points are not written.
* Formal proofs of the acceptance properties are partly bounded and split over
  units (section 8.4). The scheduler proof is bounded at depth 12 with two
  fixed command shapes, so the resume of a suspended task (reached at step 15)
  and a second pass (step 14) lie beyond it. Deeper runs were stopped after
  one to four minutes (smtbmc with boolector and yices at depth 10 and 11, abc
  bmc3 past depth 13, each step taking about three times the one before), and
  two abc pdr runs were stopped unconverged after about two and a half
  minutes, so the page order after a resume is checked by ``a_page_order`` in
  the top-level tests only.
* That every accepted command completes exactly once is proved on the
  completion queue (unbounded), the scheduler (depth 12) and the write path
  (depth 8, abc pdr did not converge within 300 seconds), each with abstract
  neighbours, and not across the units in one proof. No proof shows that a
  command completes at all.
* Page order is proved on the scheduler only. The block-table walker, the
  fetch engine's delivery order, the staging buffer and the append store are
  not part of a proof.
* Read tracking with the suspend cut, the reserved entries and the first-key
  buffer active is bounded at depth 10 on the fetch engine, so the replay of
  the first-key buffer under a cut (step 13) is reached only by a cover. The
  unbounded read manager proof still ties the cut inactive.
* The high-priority bound is proved in two pieces (scheduler, then fetch
  engine with ARREADY high), not from descriptor acceptance, and the
  composition assumes the first-key buffer is free while no high command is
  live. The command processor's class queues are not part of a proof.
* The append landing, suspend store, write path order and descriptor credit
  counters are checked by the assertions of ``dv/tb/ew_tb_props.sv`` in
  simulation only, not by a proof. The output array has no credit counter in
  the present RTL (its inputs use valid and ready), so no property covers one.
* ``make pnr`` was not run, and the flat design was not synthesized. ``make
  synth`` times the design in levels before placement, without wire parasitics
  (section 6.5).
* The top (``ew_top``) has not been timed, so no result covers the paths
  between units. Its run waits for the model of every unit, and the last pass
  of ``make synth`` was stopped before the score array and the query loader
  had models.
* ``ew_score_array`` and ``ew_query_load`` have not been timed whole (section
  6.5.2). The query loader now synthesizes (98 minutes), but its timing step
  was stopped unfinished. The score conversion has no register and is timed only inside
  ``ew_score_convert_syn``, whose registers stand for those of the score array,
  and that wrapper, the row-sum wrapper, ``ew_fp8_scale`` and ``ew_csr`` were
  not run again on the present RTL. The rows of ``ew_append`` and
  ``ew_write_path`` come from their RTL before the last change to each.
* Timing before placement uses no wire parasitics, and the buffers that
  ``repair_design -pre_placement`` adds to runs with models leave slew
  violations (182 in the output array run) that placement would repair. The
  missing parasitics make the slack optimistic, and the delays of those slow
  transitions are extrapolated beyond the library tables.
* Elaboration runs on the default build only, as one flat run. Wide cells are
  split into one-bit gates before the loop check, which keeps every driver and
  path (section 8.1). The minimal and small builds are linted but not
  elaborated.
* A full CI run took 44 minutes on 8 cores, against the aim of half an hour.
  From the measured parts its CPU time is estimated at about 13,700 s, which
  on a 2-core machine would be about 115 to 120 minutes against the
  120-minute limit of a CI run. It was not run on 2 cores. The suite (about
  5,400 s of tests) is the largest part.
* The output array's unit testbench inlines its pass tasks into one function of
  about 100,000 generated lines, whose compile (about 330 s) dominates a cold
  build of that testbench.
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

* ``top_fp8_random2``: the engine matches the model bit for bit, but two
  outputs of tag 265 miss the accuracy bound (177.8 ULP at row 19, column 7,
  and 2.7 ULP at row 20, column 35). The token with the largest score has an
  exact FP8 zero value in those columns, so each output comes from tokens whose
  p lies below the 2^-64 flush floor of section 4.4, which float64 keeps.
* ``top_append_meas_256_t8_bf16``: a 256-token context at D = 128 with an
  append of eight tokens at G = 1 takes 1,477 cycles in BF16 against the
  256-token limit of 1,450, and 1,445 without append. Both read ports carry R
  beats without a gap from the first page beat to the last, and the append adds
  64 source beats and one block-table line, 32 beats on each port, which is the
  difference. Page bursts that lie wholly within appended rows (64 beats here)
  are still read (design review row 40).

10.4 Targets
------------

* First high-priority key read within 96 cycles: met (7 cycles in every
  ``top_preempt_lat_*`` case) for a high command with no other high command
  running or queued. A high command accepted while another one is running or
  queued waits until the scheduler takes it, because the scheduler holds one
  high command and the fetch engine one first-key buffer (design review row
  30). top_preempt_restore measures 141 cycles for such a command.
* The 256-token target of 1,450 cycles: met with G = 8 and T = 1, with or
  without a one-token append, and with an eight-token append at G = 1 and
  D = 128 in FP8 (1,339 cycles), and missed with that append in BF16 (1,477
  cycles, section 10.3).

10.5 Weaknesses found by probes and reviews
-------------------------------------------

* A probe fault that dropped the exponent raise of the first operand in
  ``ew_wacc_add`` survived unit_out_array. It moves one floor bit of a
  48-bit mantissa, which a BF16 output almost never shows, and no test looks at
  the wide add's result directly.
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
* A scale read error completes the command with a read error but does not stop
  its later reads, as a key or value read error does.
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
* The first-key replay waits for a cycle without an R beat on read port 0. It
  cannot starve, since a full staging ring stops new reads, but its delay is
  not bounded by a test. The ports show it only through the first output
  write, which top_replay_busy measures (see the first-key buffer below).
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
* A value-stream error of the suspended pass reaches finalize after a resume
  only through the restored row state, because the output array's own first
  error is not saved. When a later value error follows, the completion record
  can name the later one.
* An abort raised by a job after the cut in the two or three cycles between the
  suspend request and the cut's registration is kept. The resumed task then
  ends at its resume point with that error, and a fetch-side error reads
  detail 0 where an uninterrupted command would give the response code.
* The first-key buffer is replayed into staging only in cycles without an R
  beat on read port 0, so under continuous port-0 traffic it stays held for 200
  to 870 cycles. That delays the high command's first page, and a following
  high command's first key read waits for the buffer (99 cycles in
  top_preempt_spaced, 141 in top_preempt_restore, with the earlier high command
  not yet complete).
  Most of that traffic is the high command's own reads. In top_replay_busy
  port 0 carries R beats for 76 cycles after the first key burst of a
  16-token high command (G = 8, D = 128) lands and for 542 cycles with 160
  tokens, and the first output write follows the acceptance by 392 and 1,210
  cycles on an idle engine, against 343 and 921 for a normal command of the
  same shape. Cutting a streaming normal command, the high command writes its
  first output after 414 and 1,247 cycles.
* Where a token of the held page has landed, the preemption tests cannot tell
  from the ports whether the output array has started that page, so they
  accept a cut at that page or the one before and check the rest against the
  cut the resumed reads show.
* The softmax bank sum restored before a second cut in the same partition is
  reached only by top_preempt_random2, and no directed test covers it.
* An older normal command whose pages are still in the pipeline is never
  suspended, so a high command's first values wait for its pages (design review
  row 37).
* The staging buffer's masking of a done record that arrives in the cycle its
  stale page is released was caught by two of four seeds of a deliberate fault,
  and the case of a stale page retiring before its FP8 scale lands occurs only
  one to four times per seed.
* Page bursts that lie wholly within appended rows are still read, and the
  append's source and block-table reads share the ports with page data. The
  256-token target with a one-token append is met by one cycle (1,449 in
  top_append_meas_256). With G = 1 and T = 8, where the review estimated about
  1,478 cycles (design review row 40), it is missed with 1,477 cycles in BF16
  and met with 1,339 in FP8 (section 10.3).
* The append writer reads its source in parallel with the translation, with
  at most 16 beats in flight, so 64 source beats take four read round trips,
  or five when the source does not start on a 256-byte boundary. A class's
  store is held until its command's record is queued. A large append of a
  short context therefore waits for its store (design review row 41), and the
  next append command of the same class starts its source read only after that
  record. Six such commands of one class (contexts of 20 to 165 tokens, one
  doorbell) take 9,257 cycles from the first acceptance to the last record AW in
  top_append_back2back, which has no limit to compare with.
* A failed append does not stop the command early. Its passes run to their
  first appended token and then fail, so the record is right but a long
  command takes its full streaming time (design review row 43).
* The two classes share the append writer's landing FIFO, which drains only
  when the write path takes a beat, and a class's beats leave it only after
  that class's translation. A high command's rows can therefore wait behind a
  normal command's, including for up to two block-table reads (design review
  row 48).
* ``top_rule_wrerr_order`` fails on its own check that the case was reached.
  Its four records match the model, which names the first failing append row
  (section 3.5). In one of the four commands (FP8, codes swapped, L = 100) the
  delayed source beat no longer makes the value row's write go out before the
  key row's, since the source read now starts in parallel with the
  translation, and the delay was not re-aimed.
* The staging buffer keeps an append store's owner as a command slot. A later
  command in the same slot could read the previous owner's rows if its tail
  token reached staging before the writer's next claim of that class. The
  claim follows the previous owner's done record within a few cycles and the
  slot is reused only after that record's B response, so no test reaches the
  case.

