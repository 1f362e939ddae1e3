..
   ===========================================================================
   verification.rst
   Test plan, checks run in CI and what is not yet run
   ===========================================================================

8. Verification
===============

The C++ model in ``dv/model`` is the interface control document, after the
practice of the LWA DRX C Language Simulation Report (sections 1 and 4.2): a
bit-accurate software model stands between the requirements and the RTL, and
fixed-point results are compared with a floating-point reference in units of
the last place. The model and the top-level testbench were written from this
datasheet without reading the RTL. Every expected value comes from the model or
from float64, never from the design. The float64 check of a dumped command
(``dv/tb/ew_tb_accuracy.py``) counts every output inside the accuracy domain
of section 4.9. An output whose float64 value is nonzero and below 2\
:sup:`-126` in magnitude is listed and not counted, while the engine's output
there is at most 2\ :sup:`-126`, and a zero reference stays in the count.

8.1 Checks in CI
----------------

CI runs ``make ci``, which is the targets listed below.

==================  ======================================================================
target              what it runs
==================  ======================================================================
``lint``            Verilator ``-Wall`` and slang ``-Werror`` on the default, minimal and small
                    builds, and Verilator ``-Wall`` on the top-level testbench
``test``            every line of ``dv/tests/suite.txt`` (model, unit and top-level tests)
``coverage-check``  line and branch coverage of ``rtl/`` and the ``cp_`` cover points, from
                    the top-level runs of ``test`` (section 8.6)
``elab``            Yosys with ``read_slang`` on the default, minimal and small builds: no
                    latch, logic loop, undriven or multiply driven net
``formal``          the SymbiYosys proofs of ``dv/formal`` and their concurrent form in Verilator
``mutants``         the rows of ``dv/mutants/table.csv`` whose test passes, each on a copy of
                    the tree
==================  ======================================================================

A CI run must end within 120 minutes on a machine of two cores, which allows
about 7,200 CPU seconds. The table below gives the user plus system seconds
that ``make ci`` prints for each step, from two whole runs of ``.ci/run`` in a
clean clone with an empty ``HOME`` and so an empty compiler cache, with
``CI=true``. The first ran on ``1ee77e4`` on all eight cores of the shared
machine at a load average of about 10 and passed in 34 minutes. It was made
before the locale fix described below. The second ran on ``277b162`` on two
cores, as ``env -i PATH="$PATH" HOME=<empty folder> CI=true TMPDIR=/tmp
taskset -c 0,1 bash .ci/run``, with every other process of the machine held
to its other six cores, and passed in 38 minutes of wall time. Its suite had
261 lines, of which one was a listed failure.

=========================================  ==========================  ============  ============
step                                       command                     ``1ee77e4``   ``277b162``
=========================================  ==========================  ============  ============
lint                                       ``make lint``               229 s         123 s
elaboration, three builds                  ``make elab``               411 s         159 s
formal proofs                              ``make formal``             923 s         376 s
testbench builds, empty cache              ``make ci``                 2,228 s       1,052 s
suite, with coverage                       ``make test``               2,470 s       2,104 s
coverage check                             ``make coverage-check``     3 s           1 s
mutants                                    ``make mutants``            4,475 s       638 s
whole run                                  ``.ci/run``                 10,744 s      4,455 s
=========================================  ==========================  ============  ============

The run on two cores is the one that the budget applies to. Lint, the
elaboration and the testbench builds took about half the CPU time of the run
on eight cores, where every core was shared with other work, and the formal
step is smaller because its bounded runs have been replaced by inductive
ones (section 8.4). The commits after ``277b162`` add suite lines, tests and
RTL changes. A whole run of ``0746d83`` in the same way on all eight cores
passed in 22 minutes and 5,100 CPU seconds (lint 156, elaboration 183, formal
424, testbench builds 1,420, suite 2,230 with 267 lines, coverage check 1,
mutants 683), and it was not repeated on two cores. A whole run of
``27f312a`` on six cores shared with a layout run passed in 25 minutes and
5,437 CPU seconds (lint 126, elaboration 149, formal 656, testbench builds
1,110, suite 2,717 with 277 lines, coverage check 1, mutants 676). The
formal step grew with the staging side and output array proofs (section
8.4). A whole run
of ``43e4f69`` on the eight cores shared with a layout run passed in 17
minutes and 6,583 CPU seconds (lint 125, elaboration 140, formal 682,
testbench builds 1,257, suite 3,612 with 291 lines, coverage check 1, mutants
764). The suite grew with the top-level preemption sweeps under short
latency and write holds (``top_state_*`` and ``top_wbp_*``, about 1,000 CPU
seconds together), and it was not repeated on two cores.
A whole run of ``5125b60`` on the eight cores shared with a layout run
passed in 31 minutes and 9,130 CPU seconds (lint 123, elaboration 137,
formal 915, testbench builds 2,554, suite 4,335 with 298 lines, coverage
check 2, mutants 1,061), over the budget of 7,200. The formal step grew with
the merge and finalize and softmax row proofs and the suite with the
small-build lines. The run was not repeated on two cores.
A whole run of ``7ddd4ce`` in the same way on the eight cores shared with a
layout run passed in 19 minutes and 6,530 CPU seconds (lint 95, elaboration
124, formal 917, testbench builds 1,310, suite 3,507 with 312 lines of which
three are listed failures, coverage check 1, mutants 574), under the budget.
A whole run of ``5594ed9`` on two cores (``taskset -c 0,1``, the other six
cores busy with other work) passed in 66 minutes and 7,825 CPU seconds (lint
118, elaboration 147, formal 1,075, testbench builds 1,479, suite 4,312 with
313 lines of which two are listed failures, coverage check 3, mutants 689),
over the budget of 7,200 by about 600 seconds.

Its testbench builds took twice the CPU time of the run of ``43e4f69``,
because of two builds. The small build's testbench is new, and the softmax
unit testbench's initial block grew into one generated C++ function that g++
compiles slowly at ``-O1``. In the measurement below the two took 621 and
1,100 CPU seconds, and the softmax build of ``43e4f69`` took 350 under the
same load. The other builds of ``43e4f69`` were not measured again.

The table below gives each build of ``make -j2 $(TEST_BINS)`` (with
``VJOBS=2``) on ``fb7a6d7``, whose build inputs are those of ``5125b60``,
from an empty compiler cache of its own. The machine was shared with other
builds and a layout run at a load average of about 13 on its eight cores, so
the builds took 3,419 CPU seconds in all against 2,554 in the run above. The
CPU time is that of the whole build, Verilator's own time is its front end,
and the cache hits are the runtime library and model objects that an
earlier build had compiled with the same flags.

==========================  ==========  ==========  ===================
build                       CPU time    Verilator   compiles, hits
==========================  ==========  ==========  ===================
``unit/softmax``            1,100 s     177 s       42, 6
``tb`` (coverage)           751 s       47 s        212, 0
``tb_small``                621 s       49 s        171, 7
``unit/out_array``          282 s       39 s        83, 6
``unit/score_array``        170 s       35 s        42, 3
``unit/kv_stage``           142 s       9 s         31, 5
``unit/cmd_write``          83 s        8 s         40, 7
``unit/query_load``         81 s        6 s         23, 1
``unit/sched_walker``       48 s        4 s         26, 6
``unit/append``             43 s        2 s         18, 6
``unit/kv_fetch``           39 s        3 s         19, 5
``unit/kv_fetch_small``     36 s        3 s         20, 5
``unit/susp_store``         4 s         1 s         6, 5
==========================  ==========  ==========  ===================

The softmax testbench calls ``directed_susp`` from seven places, and each
call holds four calls of ``gen_susp``, each with four calls of ``gen_pass``.
Verilator inlines a task into every call site, so the initial block is one
coroutine with 34 copies of ``gen_susp`` and 136 of ``gen_pass`` in a file of
16.3 MB, on which g++ took 725 CPU seconds at ``-O1``. At ``43e4f69``, before
the late-record case added the fourth call, the file was 7.3 MB and took 120
CPU seconds (g++ ``-ftime-report`` put 54% of it in the incremental SSA
update), and the whole build took 350 CPU seconds on the loaded machine with
``VJOBS=1``. Compiled at ``-O0`` the file takes 30 CPU seconds and the
softmax build 292, of which
Verilator's own front end is still 177 (63 at ``43e4f69``). The front end
runs again for each of the three mutant rows of the softmax unit. On a copy
of the testbench whose ``directed_susp`` draws its arguments in the case and
calls ``gen_susp`` once, the coroutine was 3.9 MB and the build took 211 CPU
seconds at ``-O1``, with 39 in Verilator. The testbench now does so, and
its build from an empty cache takes 176 CPU seconds at ``-O1``
(``make build/unit/softmax/Vtb_softmax VJOBS=2``, same loaded machine), with
the same output on its seven suite lines as before.

The suite of ``fb7a6d7``, with the softmax testbench then at ``-O0``, was run with
``make test JOBS=2`` on the same loaded machine and stopped after 214 of its
298 lines, which had taken 7,529 CPU seconds. Its longest lines were
``top_wbp_kept_b`` (417 CPU seconds when its time-out of 420 ended it, still
making progress), the state and race sweeps (``top_state_guard_high``,
``top_state_restore_other``, ``top_race_restore_kept`` and
``top_race_restore_next`` with their jittered runs) and the preemption random
runs, at 132 to 367 CPU seconds each. Time-outs under eight times a line's CPU
time in that run were raised to it.

In the first run the mutants were the largest step, because each row's copy of its testbench was rebuilt almost whole
(345 CPU seconds for each output array row, against 0.1 to 8 seconds for its
test). The cause was the locale. ccache hashes ``LANG``, ``LC_ALL``,
``LC_CTYPE`` and ``LC_MESSAGES`` with every compile, and Python started in the
C locale, as it is under the empty environment of CI, sets
``LC_CTYPE=C.UTF-8`` for its children (PEP 538). The main builds, started by
make, ran without that variable and the copies, started by
``tools/mutants.py``, with it, so no file of a copy could hit an entry of the
main builds. The ccache debug logs (``CCACHE_DEBUG=1``) of one unchanged file
in the main build and in a copy differed only in that variable. A shell with
``LANG`` set hides the fault, which is why copies made by hand had hit. The
Makefile now exports ``LC_ALL=C`` to every recipe.

The rows below were measured in a clone of the tree, run under ``env -i``
with an empty ``HOME``, ``CI=true`` and the clone's own compiler cache
(``build/ccache``). The row's main testbench was built from an empty cache
with ``make -j 3 JOBS=3``, and then ``make -j 3 JOBS=3 mutants`` ran on a copy
of the table cut down to the measured rows, once with a cache that held only
the main builds, as in CI, and once more with the rows' own files in it. The
shared machine was at a load average of about 28 on eight cores. Before the
locale was fixed, rows 19 and 21 took 96.1 and 90.7 CPU seconds to build in
the same setting.

=====  ================  ==================  ==================  ===========
row    testbench         build, main only    build, row cached   test
=====  ================  ==================  ==================  ===========
1      ``cmd_write``     10.9 s              9.0 s               0.0 s
4      ``sched_walker``  6.8 s               4.8 s               0.1 s
5      ``sched_walker``  6.5 s               not run             2.0 s
10     ``kv_fetch``      7.7 s               5.1 s               0.0 s
12     ``kv_stage``      15.6 s              9.6 s               0.2 s
16     ``query_load``    7.4 s               not run             0.2 s
17     ``query_load``    6.3 s               4.6 s               0.1 s
19     ``score_array``   17.6 s              18.0 s              0.0 s
20     ``score_array``   38.9 s              19.0 s              0.0 s
21     ``score_array``   20.8 s              18.3 s              0.0 s
23     ``softmax``       11.4 s              9.4 s               0.0 s
26     ``out_array``     30.7 s              29.3 s              0.0 s
28     ``out_array``     31.3 s              24.2 s              0.5 s
30     ``out_array``     35.9 s              not run             0.0 s
31     ``out_array``     80.2 s              31.3 s              0.1 s
32     ``out_array``     84.1 s              not run             1.3 s
=====  ================  ==================  ==================  ===========

Row 26's copy compiled one generated file again and took the other 83
compiles from the cache. Rows 20, 31 and 32 change a module that Verilator
keeps as a class of its own (``ew_score_row`` and ``ew_out_mac``), and a change
there alters many generated files (16 for row 20 and 44 for row 31), which are
compiled again. Each of the 13 rows not measured was given the figure of the
measured rows of its testbench, taken from rows of its own unit where there
are any, and as their mean where there are two. That puts the builds of all
29 rows at about 562 CPU seconds and the tests at about 7, so the mutant step
should take about 570 CPU seconds from a cache that holds the main builds.
The run on two cores then took 638 CPU seconds for the mutant step.

No row of the table runs a top-level test. To see what one would cost, rows
1, 26 and 31 were run in the same clone against ``top_invalid_desc`` and
``top_bf16_d64`` after ``make build/tb/Vtb_top``, which took 538 CPU seconds
from a cache that held only the runtime library. The copies built for 50.9,
48.1 and 110.3 CPU seconds, and for 47.7, 47.2 and 45.7 with their own files
in the cache, and their tests stopped after 0.3 to 0.7 seconds.

Nearly all of a top-level run is RTL evaluation. A ``perf`` profile of
``top_bf16_d128`` put 44% of the CPU time in the 512 lanes of the output array
(``ew_out_mac`` 25% and ``ew_out_bank`` 19%), about 27% in the rest of the
RTL, 8% in the assertion runtime and sampled values, and 16% in the float64
accuracy script. The lanes now compute their merge add and alignment only in
the cycles that load them, which halved the CPU time of six top-level runs
(705 to 336 CPU seconds together), and the suite fell from 7,368 CPU seconds
to 2,470. The testbench's classes, memory model and DPI calls took
under 1%. The engine is busy for nearly every simulated cycle of the long runs
(``top_preempt_random1`` counts 141,958 busy cycles of 142,500), so no idle
stretch can be skipped. The generated C++ is compiled at ``-O1``. A build at
``-O2`` took about 2,500 CPU seconds instead of about 1,100, and the same two
runs were 11% and 14% slower on it.

Because importing ml-dtypes alone took about 2 CPU seconds, the float64
reference imports it only where a value is rounded, which the check of dumped
bit patterns never does. The accuracy script also decodes each command's
dumped rows in one pass. On the dumps of ``top_bf16_d128`` and
``top_preempt_random4`` the script took 0.33 and 0.58 CPU seconds instead of
1.77 and 2.04, and the whole ``top_bf16_d128`` line took 10.6 CPU seconds
instead of 13.9. Its printed output and exit status were the same as before
on all 162 dumps of the last 8-core run.

The top-level testbench is built once, with line and user coverage, and the
suite runs that build. Line points are kept out of the testbench's own code
(``tools/tb_coverage.vlt``), which leaves the RTL's lines and branches and the
cover properties. Two runs side by side against an uninstrumented build of the
same tree (``bf16_d128`` and ``random``, seed 1) took 5% and 9% more CPU time
with coverage. A second, uninstrumented build for the lines that the coverage
figures do not need would cost about 1,000 CPU seconds to save about 400, so
it is not used.

Every generated C++ file includes a precompiled header, which takes about one
CPU second per file to load in the top-level build. The unit testbenches whose
suite lines each run for a second or less (``UNIT_QUICK`` in the Makefile:
the command processor with the write path, the query loader, and the scheduler
with the walker) are compiled wholly at ``-O0``. The table below gives
their C++ compile from an empty cache and the CPU time of all their suite
lines, with three testbenches kept at ``-O1`` for comparison.

======================  ========================  ========================
testbench               compile, -O1 and -O0      suite lines, -O1 and -O0
======================  ========================  ========================
``cmd_write``           304 s and 130 s           1.2 s and 12.4 s
``query_load``          103 s and 63 s            0.2 s and 1.3 s
``sched_walker``        138 s and 73 s            0.6 s and 4.9 s
``append``              69 s and 49 s             2.0 s and 20.5 s
``kv_fetch``            77 s and 51 s             9.7 s and 164.7 s
``score_array``         183 s and 120 s           3.2 s and 27.9 s
======================  ========================  ========================

The append, fetch engine and score array testbenches stay at ``-O1``,
because the slower runs would cost about as much as the build saves, or more.
The small build's top-level testbench stays at ``-O1`` as well. At ``-O0`` its
build took 429 CPU seconds instead of 621, but its four suite lines took 573
instead of 155, and two of them ran into their time-outs.

The output array testbench builds its test plan as a list of steps and runs it
from one loop, so each task that generates passes has one call site. Verilator
inlines a task into every call site, and when the plan called the pass tasks
from each of its groups, the build was dominated by one generated C++ function
of about 100,000 lines. With the compiler cache off and the machine shared with
other jobs, ``make build/unit/out_array/Vtb_out_array`` took 543 CPU seconds,
and the earlier testbench, built the same way under the same load, 917. A run
of a ``unit_out_array`` line took 140 to 190 CPU seconds. The softmax
testbench still calls its pass tasks from many sites (above).

Before ``check``, the elaboration rewrites the table reads as ``$pmux`` cells
and splits bitwise cells and muxes of 1,024 bits or more into one-bit gates,
because the loop search in ``check`` costs the square of a cell's port width.
The rewrite keeps every driver and removes no path from an input bit to an
output bit. No ``opt_clean`` runs before the check. It took 56 CPU seconds on
the default build, more than the check, and the unused cells that it would
remove can only add to what the check reports. Each of the three builds is
read and checked flat in one Yosys run, which took 115 to 133 CPU seconds and
under 4 GB (149 to 177 with ``opt_clean``).

Each mutant row builds its testbench in a copy of the tree, and every C++ file
that Verilator writes is compiled on its own through ccache, with the cache in
the build folder, so a row recompiles only the files that its changed line
alters. Paths are hashed relative to the main tree (``CCACHE_BASEDIR``) and
without the working folder, so the copies under ``build/mutants`` share the
main builds' entries. The cache is told to trust headers that were written
just before the compile (``include_file_mtime`` and ``include_file_ctime``).
Without that it compiled each copy's precompiled header again, and a new
precompiled header never matches the cached one byte for byte, so every
object of the copy was compiled again too.

A row's test runs under ``stdbuf`` with line-buffered output, and the row
stops at its first failing line. Through a pipe the test's C library held its
lines until the test ended, so a killed row ran its whole test, and row 26
had used 484 CPU seconds in its test when the run was ended. Line-buffered,
it stopped after 0.2. ``make mutants`` prints each row's build and test CPU
seconds and their totals.

Each suite line's time-out is at least eight times its CPU time in the last
8-core run, because on the loaded machine a line's wall time reached three to
five times its CPU time. The time-out only ends a stuck process, since every
testbench ends a hung run with its own cycle watchdog.

The suite starts its longest lines first (by their time in the previous run
of the same log folder, or else by their time-out), and the mutant rows start
in the order of their tests' times in the suite. ``nproc`` reports two cores
under ``taskset -c 0,1``, so ``make``, the suite and the mutants each run two
jobs at a time.

A test passes when it exits 0 and prints ``TEST PASSED``. A failing test listed
in section 10 is reported as known and does not fail CI. Unit and top-level
tests run with assertions on, from random initial state
(``+verilator+rand+reset+2``), on fixed seeds, and every testbench ends a hung
run with a cycle watchdog.

8.2 Tests
---------

The tests are listed below by level.

=======================  ================================================================================
test                     what it checks
=======================  ================================================================================
``model_unit``           model kernels against float64, exact rationals and hand values, the generated
                         tables against the model's own, every descriptor rule, masks, NaN rules, split-K,
                         append and error statuses (331 checks)
``model_accuracy``       model against float64 on zero-mean inputs, BF16 and FP8, D = 64, 128 and 256,
                         L = 256 and 4,096: at least 99.9% within 1 ULP and none beyond 4, misses printed
``unit_score_array``     scores bit for bit against ``ew_k_score``: D = 64 to 256, q' at exponents 1 and
                         254, products at shifts 45 and 46, sums built at the saturation bounds,
                         nonfinite keys and queries, empty tokens, masks, backpressure
``unit_query_load``      q' and exponent bounds against the model (exponents 1 and 254, overflow and flush
                         of q x c), mask bits against section 4.8
``unit_softmax``         p, p24, rescales and row state against the model kernels, x on integer
                         boundaries, f all ones, i = -64 and -65, rounding ties and carries, m rising by
                         0 to 256 or more, a cut that arrives with the last score of a high page.
                         Suspend windows also run alone: ``_slot_reuse`` cuts a page whose slot, pass
                         and page match the last page of the command before it, ``_high_ahead`` sends
                         the high pass ahead of the marker (behind the task's stale pages, or taken
                         before the cut behind one), ``_cut_other`` cuts another command as none while
                         a restored resume page comes in, ``_late_record`` cuts a command's first page
                         while the page record still holds the last page of the slot's previous command,
                         ``_marker_mid`` sends the marker between two pages of one partition of the
                         high pass, ``_discard_half`` cuts a page while its last tokens are in the
                         exponential stages, so the stale page after it is discarded and a high page
                         sent ahead of the marker is due in the same half before those tokens have
                         read the half's page record. Half of its cases hold the output from the cut
                         page's last token until the high page is in, and the others run with no
                         output backpressure or input gaps
``unit_out_array``       every drain image and write request bit for bit against the model kernels,
                         extreme exponents, the big and zero rules, the exponent floor, rescales of 254
                         and 255, exact cancellation, BF16 rounding ties, NaN values, suspend cuts and
                         kept cuts, ``marker_fail``, the pass error restored from the suspend store
``unit_out_merge``       the same checks on partition merges: the drain latency after a merge (5
                         cycles), one-page partitions at every D with a chunk offered in every cycle (at
                         most 4 held per boundary) and every other cycle (none held), zero operands,
                         merge shifts of 2,047 to 4,096, NaN on either side of a merge, cuts 0 to 4
                         cycles after a partition's last chunk, a resumed page that ends a partition,
                         reset with merge operations pending
``unit_kv_fetch``        tracker, out-of-order and interleaved returns, AR backpressure, error responses
                         and stale discard, K one page ahead of V (a value block may go first only
                         while the next job waits for staging units), port by address bit 8, reset
                         in mid-traffic, in the default and small builds. ``_drop*`` drives the aborts of
                         the other units for commands of up to four passes, from a drawn pass on: jobs
                         taken after the abort from that pass on carry the abort's code and no units,
                         and jobs of earlier passes are read. A stale burst must lie at or after the
                         failing page of an abort. ``_pass_err*`` fails the first key block of a
                         pass, or a second page's key block, while the value block before it is in
                         flight, and that block must land unmarked. ``_queued*`` drops every second
                         command between its acceptance and its first job, whose jobs then get no
                         units. ``_chain*`` and ``_smchain*`` follow a high command whose first
                         key burst fails with a second high command whose request waits for the
                         buffer and is taken in the cycle of the first one's abort, and the second
                         burst must replay unmarked
``unit_kv_stage``        staged data and key exponents, token order, bank conflicts, empty and failed
                         pages, frees in order, FP8 conversion, backpressure, reset in mid-traffic
``unit_sched_walker``    job stream, passes, inline pages, translations, faults, line errors, aborts,
                         the cache cleared between commands that share a table, suspends around the
                         task's last page, a suspend after a high command loaded under the
                         starvation guard, and query aborts of the pass the scheduler is in, some of
                         them as a pass starts with the walker output mostly stalled, so that jobs of
                         the pass before leave the walker translated. ``_queued*`` makes append aborts
                         of a high command waiting behind another one and of a normal command whose
                         first job waits at the walker's input, and each must end at its first job
                         with a read error
``unit_cmd_write``       CSRs, descriptor rules, rings, completion ring full, write errors, descriptor
                         read errors, reset in mid-traffic with a CSR access right after, statistics
                         snapshot and clear under traffic, the busy lock, the ``BUILD`` options
``top_bf16_d64`` to      one command at each head dimension, outputs, LSE and record bit for bit
``top_bf16_d256``
``top_shapes``           G and T combinations including G = 3, T = 3 and 32 rows in four passes
``top_ctx_one``          a context of one token
``top_tail_one``         a tail page with one valid token
``top_masked_row``       a row that sees no token (zeros, LSE of minus infinity)
``top_window_mid``       a sliding window starting mid-page, inline pages at the window
``top_causal``           causal mask with T > 1
``top_back2back``        commands of different shapes queued together
``top_page_fault``       an invalid block-table entry mid-sequence, other commands unaffected
``top_read_error``       SLVERR and DECERR on reads of one command while others complete
``top_write_error``      SLVERR and DECERR on writes of one command while others complete
``top_invalid_desc``     one descriptor per rule of section 3.3
``top_cring_full``       a small completion ring that software drains slowly
``top_reset_mid``        reset in mid-traffic, a CSR access in the first cycle after, a command after
``top_random``           mixed shapes on fixed seeds with backpressure on every channel
``top_meas_*``           the targets of section 6 (``MEASURE`` lines)
``top_csr_*``            every register's reset value, access type and strobes with random AXI4-Lite
                         backpressure, writes while busy, ring halt and resume, ``BUILD`` and the
                         descriptors it refuses, a read and a write in the first cycle after reset, and
                         the statistics against the testbench's own port counts across snapshots
                         (``STAT_PREEMPT`` and ``STAT_RESUME`` only as the bounds of section 8.7)
``top_fp8_*``            FP8 at D = 64, 128 and 256, G and T mixes, one-token context, one-token tail page,
                         window starting mid-page, causal and tree masks, NaN codes on seen and masked
                         tokens, zero, subnormal, negative and nonfinite scales, 448, scale and block
                         read errors, reset in mid-traffic, FP8 and BF16 queued together, random mixes and
                         the FP8 targets, the 4,096-token one also with partitions of 1 to 4 pages. Commands with power-of-two, zero or flushed scales also go to the
                         float64 check on dequantized data
``top_splitk_*``         partitions of 1, 2, 3 and 5 pages, the ``PART_DEFAULT`` CSR and its write while
                         busy, rows that see no token in some partitions, windows starting mid-page,
                         several passes, FP8 partitions, random partition sizes and the 4,096-token target
                         with partitions of four pages
``top_num_*``            the number formats at their limits: largest and smallest query, key and value
                         exponents, softmax scales that overflow or flush q', one dominant token, scores
                         past saturation, every token masked but one, a column that nearly cancels
``top_num_zero_dom_*``   row 0 of a G = 4 command scores one token 70 log2 units above the next, and that
                         token's value is an exact zero in column 7, so the column comes only from tokens whose
                         p lies between 2\ :sup:`-126` and 2\ :sup:`-64`. The softmax scale is computed from the
                         data, and the test stops if any other token's p falls outside that range. BF16
                         (``_bf16``) and FP8 with unit key scales (``_fp8``) at D = 64, 128 and 256, bit for
                         bit with the model and within the float64 bound
``top_preempt_*``        preemption, suspend points, starvation and the first key read bound (section 8.7)
``top_state_*``          row state across suspends at short read latency, swept over the high command's
                         arrival, and a random stress of short high commands (section 8.11)
``top_small_*``          the small build at the top level: a BF16 case, slot reuse and kept-cut sweeps with
                         two command slots, and a write-hold stress (section 8.12)
``top_append_*``         appends with BF16 and FP8 caches, their errors, saturation and targets (section 8.8)
``top_rule_*``           write error details when append rows and outputs fail with different codes
                         (``_wrerr_mix``), a failing key row written after a failing value row because
                         every source beat of the key row returns late (``_wrerr_order``), output and LSE writes failing
                         with two codes (``_wrerr_outputs``), ring base low bits written as ones and
                         rings used after such writes (``_ring_base``), a ``PART_DEFAULT`` of 0 with
                         ``part_pages`` 0 (``_part_zero``), an error on one unused FP8 scale entry in a
                         line with and without fetched entries (``_scale_line``), an error on the
                         beat after a pass's last query row (``_query_tail``), and the read stops of
                         ``_abort_scale`` and ``_abort_append``. These hold the query rows of a 40-page
                         command, so the staging buffer fills and translated jobs wait in the fetch
                         engine, then fail a scale entry of page 4, 5 or 6 (FP8 at D = 64, 128 and 256)
                         or the append (an all-ones tail entry, DECERR on the tail page's table line,
                         SLVERR on a source beat, in BF16 and FP8). The rows are released 800 cycles
                         after the error response. The record must match the model, and no page burst
                         of the command may issue more than 200 cycles after the error response
``top_scale_err_stop``   FP8 commands of 40 pages whose scale entry of an inline page (0, 2 or 3) returns
                         SLVERR or DECERR. The block-table line of pages 4 to 15 is held until 200 cycles
                         after the error response, so no later job can be translated before the abort. The
                         record must match the model, and no page burst past page 3 may issue (section 3.5)
``top_*_jit*``           seeds of the random tests of sections 8.2, 8.7 and 8.8 with the memory timing
                         jitter of section 8.2.1
=======================  ================================================================================

8.2.1 Memory model
~~~~~~~~~~~~~~~~~~

The top-level testbench answers both read ports and the write port from one
sparse memory image, and every write that a test makes to it is also made in
the C++ model's memory. A read burst presents its first beat the read latency
after its AR handshake (200 cycles unless the test sets another), and a write
burst gets its B response the write-response latency after its last W beat
(100 cycles). A test can lower ``ARREADY``, ``AWREADY`` and ``WREADY`` in a set
share of cycles, return the ready bursts of a port in random order with their
beats interleaved, hold or delay the bursts of an address range, and answer an
address range with SLVERR or DECERR, with or without telling the model. Every
transfer is checked against section 3.1: INCR bursts of 64-byte beats and at
most four beats, reads that do not cross 4 KB and sit on the port of their
address bit 8, no ARID reused while outstanding, AWID 0, writes that do not
cross 256 bytes, and ``WLAST`` on the last beat only.

Random timing is added by the plusargs below, which are off by default. Each
port draws from a generator of its own, seeded from ``+SEED`` and the port
number, and draws nothing while its knobs are off. A run therefore repeats
exactly, and a line without the plusargs keeps its stimulus, its other random
draws and its timing cycle for cycle.

==========================  ====================================================================  ======
plusarg                     effect                                                                preset
==========================  ====================================================================  ======
``+MEM_JITTER``             sets every knob below to its preset, and the others then override it
``+JITTER_READ=n``          extra read latency of each burst, drawn from 0 to n cycles            300
``+JITTER_GAP=p``           chance in percent that R presents no beat in a cycle                  15
``+JITTER_STALL=p``         chance in percent per cycle that ``ARREADY``, ``AWREADY`` or          3
                            ``WREADY`` starts a low run, each channel on its own
``+JITTER_STALL_MAX=n``     longest low run, drawn from 1 to n cycles                             16
``+JITTER_B=n``             extra delay of each B response, drawn from 0 to n cycles              200
``+WR_HOLD_MAX=n``          holds ``BVALID`` or ``WREADY`` low for runs drawn from 1 to n cycles,
                            one channel at a time, off at 0 and not set by ``+MEM_JITTER``
``+WR_HOLD_GAP=n``          cycles between two drawn write holds, drawn from 0 to n
==========================  ====================================================================  ======

The knobs add to the latency, backpressure and hooks that the test sets. With
the drawn latency, bursts of a port return out of the order of their AR
handshakes, which the engine allows because every outstanding burst has its
own ARID. The beats of one burst always return in order, and a gap keeps the
burst on R. B responses return in AW order, as one AWID requires, so a short
delay drawn behind a long one waits for it. A test can also hold ``BVALID`` or
``WREADY`` low over a set window of cycles. The write holds draw from a
generator of their own (stream 3 of ``+SEED``), so they change no other draw.

The ``top_*_jit*`` lines of the suite run seeds of the random tests with the
preset, and some of them with a read latency of up to 600 extra cycles, R gaps
in 40% of cycles or B delays of up to 1,500 cycles. They are listed below with
the CPU time of one run of each line, three at a time on the build of
``make build/tb/Vtb_top`` beside other jobs, except ``top_random_jit12``,
whose time is from a later run on the RTL of ``2127ca6``. Each
passed. Seeds 3 of
``preempt_random`` and 10 of ``random`` gave the same log and the same dump in
a second run. Without the plusargs, ``top_meas_256``, ``top_random10`` and
``top_preempt_random3`` gave the same log, apart from the lines of the property
module, and the same dump as the testbench before the change.

===============================  ====================================  =======
line                             knobs beyond the preset               CPU
===============================  ====================================  =======
``top_random_jit2``                                                    58 s
``top_random_jit10``                                                   21 s
``top_random_jit11``             read up to 600, gaps 40%              15 s
``top_random_jit12``             B up to 1,500                         44 s
``top_preempt_random_jit1``                                            100 s
``top_preempt_random_jit3``                                            32 s
``top_preempt_random_jit5``      read up to 600                        35 s
``top_preempt_random_jit6``      gaps 40%, B up to 800                 45 s
``top_race_restore_kept_jit1``                                         142 s
``top_race_restore_kept_jit2``                                         158 s
``top_race_restore_next_jit1``                                         69 s
``top_race_restore_next_jit2``                                         67 s
``top_splitk_random_jit4``                                             15 s
``top_splitk_random_jit5``                                             29 s
``top_splitk_random_jit6``       read up to 600                        46 s
``top_append_random_jit1``                                             21 s
``top_append_random_jit2``                                             11 s
``top_append_random_jit3``       read up to 600, B up to 800           41 s
``top_fp8_random_jit2``                                                20 s
``top_fp8_random_jit3``                                                33 s
``top_fp8_random_jit4``          gaps 40%                              21 s
===============================  ====================================  =======

The 16 passing lines took 542 CPU seconds together. The four
``top_race_restore_*_jit*`` lines (section 8.11) were run later, three at a
time on a heavily loaded machine, and passed in 436 CPU seconds together. In
the preemption and append lines of the 16 the first-key assertion checked 44
high commands and left 5 unchecked, and the longest count it printed was 23
cycles, 16 of them with port 0's AR refused.

8.3 Cases for parts not built
-----------------------------

The cases below are planned for features that are specified but not built
(section 10). Each becomes a test when its feature lands.

* None at present. The append cases are the ``top_append_*`` tests of section
  8.8, which fail while ``BUILD`` bit 1 reads 0.

8.4 Model checking and formal proofs
------------------------------------

``make model`` runs the three Murphi models of ``dv/murphi`` (outside CI). What
they check, what they found and what they leave out is in their README.

``make formal`` proves the acceptance properties on the units that carry them,
at the small size (2 command slots, a completion queue of 2, 8 tracker entries
per port, 64 staging units per side), with abstract neighbours in each wrapper.
The wrappers, assumptions and internal names read are described in
``dv/formal/README.rst``. The results are listed below, with CPU time as sby
reports it from one run of ``make -j2 formal`` on a shared machine. The whole
target took 807 CPU seconds (user and system time of ``make`` and its
children), the Verilator compile of the wrappers and the known failure below
included. Each property is also compiled as concurrent SVA by Verilator
(``make formal-lint``).

=============================  ================================  ==================  ========================  ======
unit and tasks                 properties                        engine              result                    CPU
=============================  ================================  ==================  ========================  ======
``ew_fifo`` (depth 2, 3)       count bound, no loss, order       abc pdr             proved unbounded          1 s
``ew_skid``                    no loss, no duplicate, order      abc pdr             proved unbounded          < 1 s
``ew_kv_fetch_plan``           staging free counters exact,      abc pdr             proved unbounded          47 s
                               ring order, record FIFO bound,
                               with and without the cut
``ew_rd_mgr`` (port 0, 1)      every beat lands once, no entry   smtbmc bitwuzla     proved unbounded,         116 s
                               or ARID reused while              (cover boolector)   k-induction, k = 1
                               outstanding, stale and dropped
                               beats write nothing, class
                               counts bounded, AR rules, with
                               the cut active and the skip
                               range free
``ew_kv_fetch`` (cut_prove)    the same across both ports,       smtbmc bitwuzla     proved unbounded,         65 s
                               beats of untouched commands       (cover boolector)   k-induction, k = 3
                               land once, beats of a page named
                               by the cut write nothing, client
                               and first-key beats land once,
                               tracker class and staging
                               counters exact, with the cut,
                               reserved entries and first-key
                               buffer active and the aborts of
                               other units free
``ew_kv_hoist`` (prove,        first-key request taken at once   smtbmc bitwuzla     proved unbounded,         29 s
bound)                         into a free buffer, kept unless   (cover boolector)   k-induction, k = 4
                               its command's first job has left
                               the planner, its AR presented
                               two cycles later with ARREADY
                               high, a held burst marked stale
                               only by an abort of its own
                               command after its request was
                               kept
``ew_cmd_cpl``                 slots given once, one record      abc pdr             proved unbounded          4 s
                               per command and per invalid
                               descriptor, sent and retired
                               once in order, queue counters
``ew_cmd_fetch`` (2 and 4      descriptor credits exact per      abc pdr             proved unbounded          3 s
slots)                         class, within the slots, one
                               kept for the high class, a
                               read error and a retiring record
                               of one class in the same cycle
``ew_append``                  landing credits exact, FIFO       smtbmc boolector    proved unbounded,         50 s
                               within its 16 beats, entries                          k-induction, k = 6
                               left unread only by BF16 beats
                               in stages 0 to 2
``ew_sched`` (free shapes)     finished pages in order per       smtbmc bitwuzla     proved unbounded,         30 s
                               pass from the first page to the                       k-induction, k = 4
                               last, pass and command ends
                               exactly at the last page unless
                               aborted, nothing after the
                               command's last page, across
                               cuts and resumes, with append
                               aborts and marker failures; high
                               command taken at once, its
                               first-key request in the next
                               cycle, held and before its first
                               job, one request per slot phase,
                               the first job once after it,
                               jobs held, a job that needs
                               translation of the last started
                               command
``ew_high_cmd``                high descriptor checked two       smtbmc bitwuzla     proved unbounded,         12 s
                               cycles after its last beat,                           k-induction, k = 2
                               offered in the next cycle ahead
                               of normal commands, offers held
                               until taken, with aligned key
                               base and page shift
``ew_write_path``              done only after every B and the   smtbmc bitwuzla     proved unbounded,         26 s
                               append end, one done per END,     (cover boolector)   k-induction, k = 3
                               done order queue bounded
``ew_susp_store``              at most two of three slots held,  abc pdr             proved unbounded          39 s
                               a slot taken only when free and   (cover boolector)
                               released once, by the owner's
                               page, restores read held slots
                               and run to their end
``ew_bt_walker`` (order)       jobs leave once and in order,     smtbmc bitwuzla     proved unbounded,         10 s
                               every field but the translation   (cover boolector)   k-induction, k = 3
                               and error kept, a translated job
                               carries its block-table entry,
                               one line read per cache slot, a
                               high command's first job after
                               its slot's request and once,
                               output held, with the cut and
                               aborts free
``ew_kv_fetch_plan`` (order)   records in job order, whole       smtbmc bitwuzla     proved unbounded,         8 s
                               blocks at the ring heads, a key   (cover boolector)   k-induction, k = 3
                               block with each record that
                               reads, value blocks in key order
                               with their stale and drop marks,
                               keys at most one page ahead,
                               with the cut, aborts and append
                               skip ranges
``ew_kv_stage_side``           tokens and chunks of each record  smtbmc bitwuzla     proved unbounded,         151 s
(keys, values)                 in order, a stale record ended    (cover boolector)   k-induction, k = 3
                               by one nodata token, data only
                               from landed units or the append
                               store, each block freed once in
                               consumption order
``ew_out_array`` in            every pass end gives exactly one  abc pdr             proved unbounded for the  185 s
``ew_out_cpl`` (``array``,     drain, in order, of its pass,     (cover boolector)   array alone; records at
``array_bound``,               with its command end, its last                        the write path, error
``array_cover``,               beat within 68 cycles of the                          states and the write
``fin_cover``)                 pass end, page completions one                        path bound undecided
                               cycle after each page end,
                               across cuts, saves, restores,
                               aborts and errors
``ew_softmax_row``             a save pushes the cut page's      smtbmc bitwuzla     proved unbounded,          6 s
(``fill``, ``first``,          own row state, never another      (first abc pdr)     k-induction, k = 2,
``save``, ``kept``)            page's record with its slot,                          ``first`` by pdr,
                               pass and page, the record kept                        ``kept`` with the output
                               while the save waits, one                             array's hold assumed
                               restore page per restore and
                               none for a stale one, a
                               partition's first page added
                               to a zero sum
``ew_softmax_row``             the record kept while the save    smtbmc yices        BMC to depth 40 only,     192 s
(``room``)                     waits, without the hold, and the                      unbounded proof not met
                               save never waiting for room
``ew_softmax_read``            every token reads its own page's  abc pdr             proved unbounded           2 s
(``record``, ``cover``)        page record and its last token    (cover yices)
                               its own merge terms, across
                               discards, markers, fills and
                               output holds
=============================  ================================  ==================  ========================  ======

The rows of ``ew_sched`` and ``ew_high_cmd`` come from a
later run of the whole target, which took 991 CPU seconds on a busier machine,
where the unchanged rows took up to 35% longer than listed.

The four ``ew_kv_fetch`` tasks of ``make formal`` (``cut_prove`` 10 s and
three cover runs) and the three ``ew_kv_hoist`` tasks were run one task at a
time with ``make`` on a shared machine. They replace in ``make formal`` the bounded runs
``bmc`` and ``hoist`` (depth 16) and ``cut`` (depth 10), which took 308 CPU
seconds together and now run with ``make formal-covers``. The inductions rest on invariants asserted in the
wrappers (``dv/formal/README.rst`` section 3.4). Three copies of the fetch
engine outside the tree with one fault each (a first-key request dropped when
any job leaves the planner, the tracker's last entry given to normal and high
reads, a client response for a first-key beat) did not pass these proofs, and
a BMC of the same wrapper reached each fault from reset.

The three order rows and the ``ew_write_path`` row were run one task at a time
with ``sby`` on a shared machine (load average 17 to 24), not as part of those
runs. The walker and plan tasks add about 19 CPU seconds to the target, and the
write path's induction takes about 8 CPU seconds more than the depth 8 bound it
replaces. A copy of the write path outside the tree that let a command become
ready with its append still open did not pass the write path proof. They prove
page order on the walker (``ew_bt_order``), the fetch plan (``ew_plan_order``)
and one staging side (``ew_stage_order``), each at the small sizes with the FP8
path and the append writer added for the plan and the staging side, a ring of
32 units and 4 waiting records for the staging side, and abstract neighbours.
The staging side proofs and their cover run are part of ``make formal``. The
rows of ``ew_sched``, ``ew_kv_hoist``, ``ew_bt_walker`` and
``ew_kv_stage_side`` were run again one task at a time with ``sby`` after the
slot order properties were added and the staging side proofs were moved into
``make formal``. A later run of ``make -j2 formal`` at a load average of 23 to
31 passed and took 516 CPU seconds in all (user and system time of ``make`` and
its children), 189 s of them in the staging side tasks (91 s keys, 84 s values,
14 s cover). The staging side proof had failed its induction step on
``done_ok`` since a landing beat that meets the chunk read is held for one
cycle with its burst's done, and its invariant now counts a held done as
landed. Two copies of the scheduler outside the tree with one deliberate fault
each (a first-key request presented again after it was taken, another
block-table base on the jobs after a command's first) did not pass the
scheduler proof, and a BMC from reset reached each fault. Copies of the three
units outside the tree with one fault each (the walker reading the next entry
of the line, the value block taking the key address, the record error set over
an earlier error, a token read when only its first unit had landed) did not
pass their proofs. In each the induction step failed, and no counterexample
from reset was produced within the proof depth.

The ``ew_kv_hoist`` tasks were run again one task at a time with ``make``
after ``f_stale_bound`` and ``f_stale_cause`` were added, and took 25 CPU
seconds together (prove 7 s, bound 6 s, cover 13 s). A copy of the fetch
engine outside the tree without the held-burst term of the stale mark failed
the induction step of ``ew_kv_hoist.prove``, and a BMC of the same wrapper
reached both properties from reset at step 15, where a request is kept in the
cycle after a failed replay.

The CPU column includes each task's cover run, except the append writer's
cover, which is kept out of ``make formal`` for its CPU time. It holds every
landing FIFO credit at step 9 and takes an APP_END at step 11 (``make
formal-covers``, 63 CPU seconds). The rows of ``ew_rd_mgr`` and
``ew_susp_store`` come from a later run of ``make formal`` (one job) at a load
average of about 23, which took 972 CPU seconds in all and in which the other
rows' tasks took from 18% less to 54% more than listed. Run alone at a lower
load, their tasks took 43, 24 and 22 s (``ew_rd_mgr`` port 0, port 1 and
cover, against 149 s for the bounded runs they replace) and 14 s
(``ew_susp_store`` prove). The other cover traces that set
the depths are listed in the README. The descriptor credit proof found that a
descriptor read error and a record retirement of the same class in one cycle
gave back one credit instead of two. The counter now takes both, and the
cover run reaches that meeting at step 9.

The high-priority bound is proved as a chain (``dv/formal/README.rst`` section
3.1). The command processor checks a high descriptor two cycles after its last
beat lands and offers the command in the next cycle when no other high command
waits in its queue, the scheduler takes it at once while no other high command
is live and presents its first-key request in the next cycle, and the fetch
engine issues the AR within two cycles of keeping the request with ARREADY
high. The first key read therefore follows the descriptor's last R beat on the
port by at most 7 cycles, against the 96 of the specification, whatever the
number of normal commands queued. Each link's assumption on its neighbour is an
assertion of the neighbour's proof. The slot order that the fetch engine's
link assumes is asserted on the same signals by the scheduler proof (one
request per high command of a slot) and the walker proof (the first job after
its request, once), which assume of the planner what the fetch engine proof
shows, and the scheduler proof also assumes that the output array finishes a
high command's first job only after the planner has passed it on. The
scheduler can present a slot's next request in the cycle in which the slot's
phase ends (a request taken late as its slot is freed, reached by the
scheduler cover run at step 8), so the fetch engine proof now allows a
request in that cycle. The assumptions of the order and first-key proofs are
matched to the assertions of their neighbours' proofs, or listed as not
proved, in ``dv/formal/README.rst`` section 3.5. The bound needs the first-key buffer free and
port 0 accepting the AR, as the specification's bound does. The 4-slot run of the command processor proof
(13 CPU seconds) and its cover run (4 of 4 covers reached, 22 CPU seconds) are
kept out of ``make formal`` and run with ``make formal-covers``.

The scheduler proof found that a task whose last page finished just before its
suspend request was cut as none and resumed, so the command ran and completed
twice. The scheduler now ends such a suspend without a resume, and the
scheduler testbench reaches the case (``unit_sched_walker``, 5 and 6 times with
seeds 1 and 2). Writing the proof's invariants also showed that the suspend
marker took the sequencer's slot, which is not the task's when a high command
was loaded while the task's starvation guard held off its suspend and the guard
ended before a second high command arrived. The marker now carries the task's
slot. The testbench reaches that sequence 8 times with each seed, and without
the change the walker's ``a_marker_untouched`` fails there.

The suspend store proof drives the store from abstract neighbours that follow
the preemption protocol, including a normal command taken while the resumed
command before it still restores and completes its pages. It found two faults
there, both fixed in ``ew_susp_store``. Images were released only by a page of
their owner completing with no cut held, so the older command's last page under
the next command's cut left them held, and the next saving cut then needed a
fourth slot (``one_owner`` failed at step 154 of the counterexample). The output
array forgot the images by the same rule and now follows the store. A new cut
of any command also abandoned a restore in progress, while the output array
abandons one only for a kept cut of the restoring command, so it would have
waited for the rest of the restore (``restore_kept`` failed at step 18). The
unit test ``unit_susp_store`` reaches both and fails on the earlier RTL. The
proof assumes that a cut is kept exactly when the store holds its command's
images and that only a saving cut sends images. ``ew_susp_store`` asserts both
(``a_kept_cut`` and ``a_save_needed``) in every simulation.

The ``ew_out_cpl`` wrapper follows the scheduler's pass and command ends
through the output array and merge and finalize to the write path's input
(``dv/formal/README.rst`` section 3.6). Its passing runs prove the output
array alone in 11 s (``array``), 88 s (``array_bound``) and 37 s
(``array_cover``, 5 of 5 covers reached by step 14), and reach an END record
after its LSE beat and an END with an error from merge and finalize alone in
49 s (``fin_cover``, 4 of 4 covers reached by step 25), as sby reports them,
each run with ``sby`` beside up to four other runs of the same wrapper on a
shared machine at a load average of about 25. The drain bound of 68 cycles holds with the drain's ready low for at
most one cycle at a time. Copies of the RTL with a fault were not run. The
runs that take in merge and finalize, and the error state of the drain,
ended undecided at the 900-second time-out of their sby files (``make
formal-open``, ``doc/known_issues.rst``).

Merge and finalize is proved alone in the ``ew_merge_fin`` wrapper
(``dv/formal/README.rst`` section 3.7), over free drain, row state and cut
inputs held to the rules of the output array and the softmax unit. ``prove``
(abc pdr) shows that every drain beat meets the row state of its own pass,
that a row state is taken only after the one before it has drained or been
withdrawn, and that a row state is withdrawn exactly when a cut makes its
pass stale before its first drain beat. ``records`` (k-induction at depth 3)
shows that every END record is queued once, in order and with its error
status, before any later pass's drain is taken, and that the records reach
the write port unchanged. The two runs and ``cover`` take 143 CPU seconds.
The drain's error state, the two units together and the 220-cycle bound to
the write path are not proved. No proof found a fault in either unit.

The softmax row is proved in the ``ew_softmax_row`` wrapper over a stand-in of
the row sum that keeps its control and latency (``dv/formal/README.rst``
section 3.8). ``save`` shows that a save pushes the row state of the cut page
itself, never the record of an earlier page with the same slot, pass and page,
also when a later page ends before the save. ``kept`` shows that the cut
page's record is not replaced while the save waits. It assumes that no later
page ends at the sum before the save. The output array holds its inputs after
the cut page only until its own images have left (section 5.7), so this is
more than the array gives. ``room`` drops that assumption and takes instead
three rules of the neighbours (``dv/formal/README.rst`` section 3.8): at a
saving cut at most four tokens past the cut page are in the sum, no row state
place is held by a save or by a page issued before the cut page, and no
other cut has been held since the cut page was issued. Under them the record
is kept and the save never waits for room once the cut page's record is in.
``room`` passes as a BMC to depth 40 (192 CPU seconds), and its unbounded
proof is not met (``doc/known_issues.rst``). The cover runs (``make
formal-covers``) reach a restore page at step 2, a partition's first page at
its add at step 26, a save of the watched page at step 30 and, without the
three rules, a save waiting for room at step 33 (``cover``, 11 CPU
seconds). Under the rules ``room_cover`` (181 CPU seconds) reaches a
place claimed by a later page while the save waits at step 20, a cut with a
later page's token in the sum and a save waiting with it at step 23, and a
pass's last page waiting for room under the saving cut at step 36. Two copies
of the row outside the tree with one fault each in the save's record match
did not pass ``save``, and a search from reset reached each fault
(``dv/formal/README.rst`` section
3.8). The seven runs were made with ``make`` on a shared machine, at most two
at a time, not as part of a run of the whole target.

8.4.1 Top-level properties
~~~~~~~~~~~~~~~~~~~~~~~~~~

The five acceptance properties are also written as concurrent assertions in
``dv/tb/ew_tb_props.sv``, which is bound into ``ew_top`` and so runs in every
top-level test, at the default size. The module keeps reference state of its
own (each slot's life, the last page consumed of each command, the length,
kind and beat count of every outstanding ARID of each port, the wait of a
high command) and reads internal state where no port shows it. Its assertions
are listed below.

====  ==========================  ============================================================
no.   assertions                  statement
====  ==========================  ============================================================
1     ``a_cpl_accept_idle``,      a slot is accepted only when idle, handed to the scheduler
      ``a_cpl_sched_once``,       once, done once and freed once after its done, an invalid
      ``a_cpl_done_once``,        descriptor retires one record, and a done comes only with
      ``a_cpl_free_once``,        every write burst of its command answered and its append
      ``a_cpl_invalid_once``,     closed
      ``a_cpl_done_after_b``
2     ``a_page_order``,           a page finished by the output array is the next page of its
      ``a_page_live``,            pass, a pass starts after the last page of the one before,
      ``a_page_first``,           pages finish only for a running command, the command's first
      ``a_page_in_pass``          page opens pass 0, and no page lies past its pass's last
                                  page (across partitions, suspends and resumes)
3     ``a_trk0_*``, ``a_trk1_*``  an AR takes an ARID that is not outstanding, every R beat
                                  has an outstanding ARID and RLAST on beat ARLEN, the tracker
                                  entry's kind matches the AR, and in the next cycle each
                                  client beat gives exactly one client response, each
                                  first-key beat one buffer write, each page beat of a burst
                                  neither stale nor cut off one staging write, each last beat
                                  of a burst not cut off and each replay end one done record
                                  with its stale bit, and nothing else lands
4     ``a_high_first_key``        a high command accepted once the previous high command's
                                  first-key burst has landed and its replay window, if any,
                                  has closed (section 3.7) has its first key AR handshake
                                  within 96 cycles of its descriptor's last R beat, every
                                  cycle counted, those with port 0's AR refused included
5     ``a_cnt_*``                 tracker classes within their limits and equal to the
                                  outstanding ARIDs plus the presented AR, staging free
                                  counters within the ring and equal to the planner's,
                                  completion queue, descriptor credits (within the slots,
                                  the normal class below them, and at least the slots in use
                                  plus the invalid records owed), suspend store at most two
                                  images, write path order queue, B queue and bursts awaiting
                                  B, append landing credits, score array credits
====  ==========================  ============================================================

The tests below were run with the module bound, each as its suite line alone
on the build of ``make build/tb/Vtb_top``, and each passed with no assertion
failing. The CPU times were taken while other jobs shared the machine, and the
module's cost on a run was not measured apart.

=============================  ========  =======
test                           result    CPU
=============================  ========  =======
``top_meas_256``               passed    11 s
``top_random``                 passed    133 s
``top_splitk_p1``              passed    81 s
``top_splitk_random3``         passed    226 s
``top_preempt_lat_bf16_d128``  passed    53 s
``top_preempt_restore``        passed    44 s
``top_preempt_after_replay``   passed    60 s
``top_preempt_back_to_back``   passed    52 s
``top_preempt_errors``         passed    70 s
``top_preempt_reset``          passed    42 s
``top_preempt_splitk``         passed    48 s
``top_preempt_random2``        passed    374 s
``top_replay_busy``            passed    66 s
``top_append_meas_256``        passed    10 s
``top_append_preempt``         passed    68 s
``top_append_page_fault``      passed    31 s
``top_append_src_error``       passed    31 s
``top_page_fault``             passed    14 s
``top_read_error``             passed    23 s
``top_write_error``            passed    21 s
``top_fp8_errors``             passed    19 s
``top_invalid_desc``           passed    17 s
``top_cring_full``             passed    35 s
``top_reset_mid``              passed    15 s
=============================  ========  =======

The other top-level lines of the suite, the unit testbenches and the coverage
check were not run with the module. No assertion of the module other than
``a_high_first_key`` was shown to fire on a fault. As a probe, a copy of the
tree with that bound set to 6 cycles was built outside the working tree and
run on ``top_preempt_lat_bf16_d128``. It stopped at ``a_high_first_key`` with
a count of 7 cycles, the latency that the test prints, and printed no
``TEST PASSED``.

``a_high_first_key`` decides at the acceptance of each high command whether
the bound applies. The ports do not show whether a landed first-key burst will
be replayed, so the previous high command counts as settled when a replay
ends after its burst has landed and ``RREADY`` of port 0 is high again, one
cycle after the latest close its window may have (four cycles after
max(t + 2, A - 1) of section 3.7, with A taken as the AR of the command's
second key burst), or when its slot is released. The count starts at the last
R beat of the latest two-beat burst, the length that only descriptors use
among the reads of section 3.1, and it takes in every cycle up to the AR
handshake of the command's first key burst. The module prints the count of
every checked command, how many of its cycles saw port 0's AR refused, and at
the end of the run how many high commands it checked and how many it did not.

The lines below were run with the present form, three at a time on the build
of ``make build/tb/Vtb_top`` beside other jobs. Each passed, and the count the
module printed for every checked command equals the port-level latency that
the test printed.

==============================  ========  ========  ====================  =======
test                            checked   not       first key read        CPU
==============================  ========  ========  ====================  =======
``top_preempt_lat_bf16_d64``    1         0         7                     5 s
``top_preempt_lat_bf16_d128``   1         0         7                     7 s
``top_preempt_lat_bf16_d256``   1         0         7                     10 s
``top_preempt_lat_fp8_d64``     1         0         7                     4 s
``top_preempt_lat_fp8_d128``    1         0         7                     5 s
``top_preempt_lat_fp8_d256``    1         0         7                     7 s
``top_preempt_lat_window``      1         0         7                     7 s
``top_preempt_restore``         4         0         7 for each            6 s
``top_preempt_after_replay``    4         0         7 for each            8 s
``top_verif_high_lat_append``   1         0         7                     4 s
``top_preempt_random1``         5         2         7 or 8                64 s
==============================  ========  ========  ====================  =======

The 88 other top-level lines whose tests use the preemption, append, replay,
statistics, CSR, error rule, closure and verification groups were then run
with the suite runner, three at a time, in 671 CPU seconds. Every line passed
except the known failure ``top_append_meas_256_t8_bf16`` (section 10.3), and
no assertion of the module fired. The module checked 208 high commands and
left 55 unchecked (27 of them in ``top_preempt_starve_stream``, whose high
commands share one doorbell), and its longest count was 10 cycles. In
``top_ver_ring_order`` it counted 5 cycles where the test measured 7 from the
command's own descriptor, because another two-beat burst landed in between.

8.5 Mutants
-----------

``dv/mutants/table.csv`` holds 30 deliberate test bugs, one line each, drawn
once with ``shuf`` by ``tools/mutants.py`` over the eleven units (15 in control
units and 15 in datapath units) with a fixed list of operators. Each row names
the test that must catch it. ``make mutants`` applies every row to a copy of the
tree, rebuilds that test and runs it. A failing test, including its cycle
watchdog, kills the mutant, while a build error or a wall-clock time-out does
not. A survivor fails the target unless it is waived in the table with its
reason, and so does a time-out or a row that no longer builds or whose line is
gone, because such a row must leave the table.

A mutant's test stops at its first failing line, which is an ``ERROR`` or
``TEST FAILED`` line of the testbench or a Verilator ``%Error`` or ``%Fatal``.
Every testbench counts such a line into its exit status, so the rest of the
run cannot make the test pass, and no passing test of the suite prints one.
With the test stopped there, rows 24 and 35 (softmax) took 44 CPU seconds
together, their builds included. In an earlier run the eleven rows of the
output array and command testbenches took 2,089 CPU seconds in all, and a row
in the MAC of the output array, which Verilator keeps as its own class,
recompiled for 176 to 193 s.

Rows 25, 27 and 29 left the table when the wide number pipeline removed their
lines, and rows 31 to 33 were drawn in the same units to replace them
(``tools/mutants.py draw --kind datapath --units``). Rows 9 (walker) and 22
(softmax) left it when the preemption changes split their lines, and rows 34
and 35 were drawn in the same units and kinds. Row 14 (write path) left it
when the append port split its line, and row 36 was drawn in the same unit and
kind. Rows whose lines moved keep
their text and carry the new line number. Row 32 also carries the wider
alignment of its register block, which the formatter changed when stage 1 of
the multiply-add cell gained its merge registers. Of the original 30 rows, 27 were
killed on the first run. Mutant 11 (the abort pulse
ANDed over the two ports) survived because no check looked at the abort pulse,
and ``unit_kv_fetch`` now checks that every failing burst aborts its command in
the cycle of its done record. Mutant 16 is waived as equivalent, with its
reason in the table.

Rows 5, 7 and 35 survived the run after the preemption changes. Mutant 7 (the
walker's read-ahead steps past a line whose read request cannot leave) is
killed by ``unit_sched_walker``, which runs six commands of eight passes with
16 table lines per pass while the line read port is stalled half the time, and
checks that each pass reads every line once and in line order. Mutant 35 (the
softmax unit latches the page's job and V scale on tokens 1 to 15) is killed by
``unit_softmax``. A new suspend case sends only the first score of the page
after the cut page before the cut arrives, so the unit must discard that page's
write count, and the test then checks that the unit takes as many scores with
its probabilities held off as an idle unit does. The mutant first trips the
unit's score order assertion, and in a build without the assertions
(``SYNTHESIS`` defined, run by hand) the testbench's own check fails, because
the unit then takes fewer scores after the suspends.

Mutant 5 (``aborted_q`` reset to 1 in ``ew_sched``) is equivalent. The register
is read only while the scheduler runs or emits a job, and every command load
writes it. ``equiv_mutant_05`` (``dv/unit/sched_walker/equiv_aborted.py``)
proves this on a miter of the original and the mutated scheduler. It asserts
that the other 245 register pairs are equal and that the two ``aborted_q``
differ only while the scheduler is idle, assumes equal registers and reset in
the initial state, and passes by k-induction at depth 2 (SymbiYosys, smtbmc
with bitwuzla). The same harness does not prove row 6 (its induction fails)
or the same change on the reset value of ``pass_open_q`` (its base case fails
at step 1). eqy alone cannot decide the row, because its partition of
``aborted_q`` compares the register itself. Row 5 is marked waived in the
table with this reason, which makes it the second and last waived row.

8.6 Coverage
------------

The top-level testbench is built with Verilator's line and user coverage. Every
branch arm is a line point of its own, so the line figure covers lines and
branches together, and each cover property is a user point. Every top-level run
of ``make test`` writes its own data file into ``build/cov/data``
(``tools/tb_top_main.cpp``), and ``make coverage-check`` sums the points of
``rtl/`` over all of them (``tools/cov_summary.py``). The unit testbenches are
not counted.

The check fails when fewer than 90% of the line and branch points are hit, and
when a point whose name contains ``cp_`` was never hit and is not listed in
``dv/tests/coverage_exclusions.txt``. Every line of that file excludes points
and gives its reason, as one of the forms below.

==============================  ==================================================
line                            points left out
==============================  ==================================================
``file <path> <reason>``        every line and branch point of the file
``line <path>:<n> <reason>``    the line and branch points of line n (or n-m)
``cover <name> <reason>``       the cover point of that name
==============================  ==================================================

A missing data folder, a data file with an unparsed line, an exclusion without
a reason or a run with no point under ``rtl/`` fails the check. An exclusion
that matches no point is reported. A cover point that no test reaches and
that section 10 names is reported as known instead of failing the check, as a
listed test is.

The whole suite covered 2,952 of 2,991 line and branch points of the RTL
(98.7%, no exclusion) in the ``.ci/run`` of ``5594ed9``, and 177 of the 185
cover points. The other eight are excluded as unreachable or listed, as
section 8.6.1 describes.

8.6.1 Cover points
~~~~~~~~~~~~~~~~~~

The points that needed a directed test, a run of their own, an exclusion or a
note are listed below with their outcome.

=====================================  =================================================================
point                                  outcome
=====================================  =================================================================
``cp_full_fetch_records``              reached by ``top_ver_fetch_records`` (section 8.10), run alone
                                       with coverage (1,192 cycles full). Holding the scale table alone
                                       (``top_verif_fetch_records``) runs out of staging units and page
                                       records together, so the planner stops before its FIFO fills.
                                       A cut before any page is accumulated frees the units of the
                                       stale pages while their records wait for the held scale reads
``cp_first_page_open_sum``             added after that run. It is reached by ``top_state_first_live``
                                       and by none of the 11 preemption lines run with it, and the
                                       whole suite has not been run with it
``cp_full_scale_queue``                reached by ``top_cover_scale_queue`` (section 8.11). A longer
                                       read latency alone does not fill the queue, because a page burst
                                       frees its tracker entry at its last beat and the waiting scale read,
                                       a client read, takes the next free entry ahead of page data. The
                                       test holds a normal command's page bursts in memory, so the normal
                                       class keeps its 60 entries on both ports and every client read is
                                       refused, while the FP8 high command's page bursts use the entries
                                       above the share and land. Its page records keep entering the
                                       staging buffer and the fourth fills the queue
``cp_rowst_drop_fifo``                 reached by ``top_cover_rowst_fifo`` (section 8.11), in one round.
                                       A row state leaves the FIFO in the cycle after its push, so the
                                       mark rises on a held entry only when the cut is first seen in that
                                       cycle. Merge and finalize takes the row state in the same cycle
                                       and withdraws it in the next. It is free by then because it takes
                                       the next row state once the previous pass's LSE and end requests
                                       are queued, which follows that pass's last drain beat within
                                       about eight cycles (the write queue reserves both with that beat),
                                       while the output array takes no probability of the next pass before
                                       the drain is done and the sum ends a page only after most of its
                                       16 tokens have passed to the output array. An entry marked while
                                       it waits longer, and dropped at the FIFO's head by that mark, is
                                       therefore not reached, and this rests on reasoning
``cp_full_rowstate_queue``             excluded as unreachable. Finalize takes a pass's drain only with
                                       its row state and takes the next row state only after the
                                       previous pass's LSE and end requests are queued, and the output
                                       array takes no probability after a pass's last token until its
                                       drain is taken (section 5.7). The softmax unit forms a row state
                                       from the probabilities it has issued (section 6.5), and a page's
                                       16 tokens are more than the skid between the units holds, so a
                                       second row state is formed only after the first is taken. At
                                       most one of the FIFO's two entries is used
=====================================  =================================================================

8.7 Preemption tests
--------------------

The preemption tests are listed below.

=============================  ==========================================================================
test                           what it checks
=============================  ==========================================================================
``top_preempt_lat_*``          first key read of a G = 8 high command (BF16 and FP8 at D = 64, 128 and
                               256, and a BF16 window starting mid-page) while a 100-page normal command
                               streams with its tracker share in flight and 15 normal commands wait in
                               the ring, against 96 cycles (``MEASURE`` lines)
``top_preempt_phases``         score and output arrays on different pages, between pages, the first
                               page, mid-page at D = 256 and the last page
``top_preempt_backpressure``   three suspend points with 40% AR backpressure and out-of-order returns
``top_preempt_splitk``         the second split-K partition, and the second pass of 16-row and 12-row
                               commands
``top_preempt_restore``        a second high command accepted as the task resumes, before it finishes a
                               page
``top_preempt_stale_late``     the counterexample of the preemption Murphi model: the normal command's
                               first key burst held in memory, the high command accepted before it
                               lands, and the stale burst returned after the high command's first page
                               has landed, at D = 64, 128 and 256
``top_preempt_errors``         page faults past the suspend point and inside the read-ahead, read errors
                               on a refetched page and on the first page after the cut, an error
                               response on a stale burst only (which must be dropped), a read error of
                               the high command while a task is suspended
``top_preempt_reset``          reset while a task is suspended, a CSR read in the first cycle after it,
                               the starvation registers and counters at reset values, then a new
                               preempted pair
``top_preempt_starve_stream``  28 high commands queued back to back behind one normal command, with
                               ``STARVE_LIMIT`` 1,500 and ``STARVE_PAGES`` 4
``top_preempt_starve_window``  a high command accepted during the guaranteed pages, with
                               ``STARVE_LIMIT`` 800 and ``STARVE_PAGES`` 8
``top_preempt_spaced``         ten high commands, each let in as the task resumes, with ``STARVE_LIMIT``
                               2,500 and ``STARVE_PAGES`` 4
``top_preempt_random*``        normal and high commands of drawn shapes and partitions at drawn times,
                               drawn starvation limits, 25% backpressure and out-of-order returns
                               (seeds 1 to 4)
``top_preempt_free_order``     a high command accepted before any value of the task lands, with its own
                               values held, then a second one accepted as the task resumes and before
                               any value of its first page lands
``top_preempt_replay_idle``    high commands accepted with the staging ring empty, alone and zero to
                               two cycles after a normal command completes
``top_preempt_key_slot``       the task cut before any value lands by a long high command with three
                               more queued, ``STARVE_LIMIT`` 600 and ``STARVE_PAGES`` 1
``top_preempt_back_to_back``   two high commands in one doorbell while a task streams
``top_preempt_bank_recut``     a task with partitions of eight pages cut in its second partition, resumed
                               with its bank restored, and cut again in the same partition after resumed
                               pages have finished, so the second save carries the restored bank sum
``top_replay_bound``           the first-key replay windows of section 3.7, for a high command on an idle
                               engine, for high commands cutting normal commands that hold their tracker
                               share on both ports (BF16 at D = 128 and 256, FP8 at D = 64), and for high
                               commands with append whose first key burst is read or is skipped as
                               appended rows (``MEASURE replay_window`` lines)
``top_preempt_after_replay``   the set-up of ``top_preempt_lat_bf16_d128`` with a second high command let
                               in once the first one's first key burst has landed and its window has
                               closed. With 15 normal commands queued the four command slots are full,
                               so the second is read when the first one's record frees its slot
                               (``MEASURE preempt_lat_after_replay``). Without them it is accepted while
                               the first one runs (``MEASURE preempt_lat_after_replay_running``). Each
                               first key read must come within 96 cycles
``top_preempt_err_window``     a page fault (its block-table line held) and a read error (its key burst
                               held) on page 4 of a normal command, released from 8 cycles before to 4
                               cycles after the high descriptor, so that the error lands before the
                               suspend request, between it and the cut, and after the cut. Then value
                               errors on the cut page, or on the page after the cut, that land after the
                               suspend, with a DECERR two pages later. Every record must equal the
                               model's record of the command run alone
``top_preempt_hoist_held``     two high commands in one doorbell, the first of 640 tokens, so the second
                               one's first key burst lands while its first job still waits behind the
                               first command's pages. Its replay window must open more than two cycles
                               after the landing and within section 3.7's bound
                               (``MEASURE hoist_held_window_after_landing``)
=============================  ==========================================================================

Every top-level test checks at the ports that ``RREADY`` of read port 1 is
never low out of reset and that ``RREADY`` of read port 0 is low only four
cycles at a time. ``top_replay_bound`` and ``top_preempt_after_replay`` also
tie each window to its burst. A high command whose first key burst is not
skipped as appended rows must own exactly one window, which opens between
t + 2 and max(t + 2, A - 1) (section 3.7, where t is the R handshake of the
burst's last beat and A the first AR of another burst of its key block), and
no other window may occur. The second high command of
``top_preempt_after_replay`` is let in once the window has closed or, when
none shows, four cycles after the latest cycle in which it may open.

The memory model can hold the bursts of an address range until the test
releases them, add latency to them, and return an error response that the C++
model is not told of. The backpressure and random tests return some stale
bursts late through the added latency. The preemption tests use these hooks to place the
suspend point. A test holds the value bursts of page n from a chosen burst on,
waits until the bursts before them (and, where the two arrays must be on
different pages, the keys of page n + 1) have landed, and only then releases
the read of the high descriptor, which is accepted a cycle later.

Section 2.3 puts the cut on the page whose values the output array is
accumulating, or on the last page it finished. The output array cannot start
page n before a token of it has landed, so the ports bound the cut from above.
The bound is page n of the held pass once a token of page n has landed, and
otherwise the page before it in command order, which is the last page of the
previous pass when n is the first page, or nothing accumulated in pass 0. The
ports give no lower bound, because section 2.3 gives no latency from a landed
value to its accumulation, so the output array may be any number of pages
behind, in an earlier pass as well. Each test therefore takes the cut from the
resumed reads. The page is that of the task's first key burst after its port
window (below), and the pass that of its first query read from 64 cycles after
the acceptance on, because the resumed pass's query is read again. The cut
must not lie past the bound, and a cut before it is printed with its distance.
A test that cuts a resumed task again bounds the second cut by the furthest
page of the resumed run with a value burst landed by 64 cycles after the
second acceptance. It bounds it by the first cut when the last value burst of
the high command ahead of the task had not landed by then, because the output
array takes that command's pages first.

Every preemption test compares each command's outputs, LSE and completion
record bit for bit with the model of an uninterrupted run, and checks the
following at the ports:

* The first key read of every high command with no other high command running
  or queued at its acceptance, the AR of the first 256 bytes of its first
  inline page's key block, comes within 96 cycles of its descriptor's last R
  beat, except under backpressure. A high command is taken to be running
  until its completion record is written. The latency of a command accepted
  behind another one is printed and not checked, because section 2.3 bounds
  only the first. ``STAT_HIGH_LAT_MAX`` must equal the
  worst latency to the first key burst of any page, which section 3.2.1
  defines and which is the same burst once the first inline burst issues
  first.
* On each read port, from 64 cycles after the acceptance (the scheduler takes
  the descriptor a few cycles after it lands) until the high command's last
  key burst on that port, the task issues no key burst, and no value burst of
  a page after the cut. The window is taken per port because the resumed reads
  follow the high command's reads in job order on each port only, and a
  resumed task's first bursts on one port can issue before the high command's
  last bursts on the other. A port on which the high command issued no key
  burst ends its window at the high command's first key burst. When the
  high command's last key burst on a port, other than its first-key burst,
  comes earlier than 64 cycles after the acceptance, the resumed key burst is
  taken from after that burst, and the resumed pass from the first query read
  after the high command's first key burst.
* The cut given by the resumed reads lies at or before the bound above, and
  a task cut on its last page issues no page read after its window. Value
  bursts are compared with the cut by page index, so a value burst of a later
  pass is caught only when its page lies after the cut's page.
* ``STAT_PREEMPT`` and ``STAT_RESUME`` equal the number of suspensions. A task
  cut at its last page has nothing to resume, and section 2.3 does not say
  whether that counts a resume, so either count is accepted there. Where the
  count depends on timing (starvation and random tests), ``STAT_PREEMPT`` must
  reach a floor and ``STAT_RESUME`` must not exceed it. A command that has
  already failed is not suspended, so ``top_preempt_errors`` checks the counts
  case by case. A read error whose response landed more than 64 cycles before
  the acceptance gives no suspension, one that landed after it gives one, and
  one in between gives either. The page fault inside the read-ahead may give
  either, because the ports do not show when the walker reaches the faulting
  page. Each case must add as many resumes as suspensions.

``top_csr_stats`` sends high commands while normal commands run, so the number
of suspensions depends on timing. It checks that ``STAT_PREEMPT`` does not
exceed the number of high commands accepted while a normal command was in
flight (accepted and its completion record not yet written), and that
``STAT_RESUME`` does not exceed ``STAT_PREEMPT``. A starvation resume can add
a cut beyond that bound, but the traffic never waits the reset
``STARVE_LIMIT`` behind high commands.

The counterexamples of the preemption Murphi model (section 3 of the fetch
protocol models) are covered by the tests in the table below. The ports do not
show which internal order was taken, so each test places the sequence and
checks the outputs bit for bit with the port checks above.

==============================  ===============================================================
counterexample                  test
==============================  ===============================================================
value block order               not reproducible, because every configured size holds two of
                                the largest blocks per side
stale reads after an abort      ``top_preempt_errors`` (read error on a refetched key burst)
stale reads after a preemption  ``top_preempt_stale_late``
ring order of stale frees       ``top_preempt_free_order``
replay of the first-key buffer  ``top_preempt_replay_idle``
first key outside the ring      ``top_preempt_key_slot`` and ``top_preempt_starve_window``
one buffered request            ``top_preempt_back_to_back`` and the second command of
                                ``top_preempt_restore``
kept cut                        ``top_preempt_restore`` and ``top_preempt_spaced``
a page dropped more than once   ``top_preempt_starve_window``, ``top_preempt_key_slot`` and
                                ``top_preempt_starve_stream``
==============================  ===============================================================

Section 2.3 gives no cycle bound for the completion of a task behind a stream
of high commands, so the starvation tests check its ordering rule as seen at
the ports. A pause of more than 400 cycles in the task's page reads counts as
a suspension, and the reads between two pauses form a run. The timer is taken
to start at the end of the run before the first pause and to be cleared by a
run that reads at least ``STARVE_PAGES`` pages. Every pause must end within
``STARVE_LIMIT`` plus the longest page-read span of any high command plus 1,000
cycles of the timer start, and a run that starts more than ``STARVE_LIMIT`` plus
500 cycles after it must read at least ``STARVE_PAGES`` pages. The margins
cover the cycles between a task's last read and its suspension, which the ports
do not show. The stream test
also checks that the normal command completes before the last high command. In
``top_preempt_starve_window`` the page reads of the high commands, other than
their first key burst, must follow the key and value reads of the guaranteed
pages.

8.8 Append tests
----------------

Every append test places T key rows and T value rows of random BF16 at a fresh
64-byte aligned source in memory and in the model's memory, with a guard line
of NaN after them. Before the command, the cache rows of positions L - T to L -
1 hold nonfinite data, so attention that reads those rows from memory instead
of the appended data gives a mismatch. The outputs, LSE and completion record
are compared bit for bit with the model. After the record is read, every byte
of the key and value rows of the page of L - T, the page of L - 1 and the first
page is compared with the model's memory image, which covers the appended rows
and a sample of rows the append must leave alone. Writes to bytes outside the
outputs, LSE, ring and the appended rows of a command in flight fail the test.
After a failed source read the appended rows are left out of that comparison,
because rows whose beats arrived before the failure may be written. After a
failed translation no write to the appended rows is allowed. A record's AW must
come at least the write latency after the AW of its command's last appended
row, less two cycles, because the record waits for that row's B response. A
test ends with a failure when ``BUILD`` bit 1 reads 0, after its records (then
all invalid) are compared, and when fewer appended rows were compared than its
commands write. With ``+APPEND_MODEL`` the model runs appends whatever
``BUILD`` says, so the statuses and saturation counts that each case was built
for can be checked against the model while the engine refuses appends. Such a
run fails on its record comparisons.

The float64 check of a successful command with append reads the appended
positions from the source rows (BF16) or from the model's quantized bytes
(FP8), not from the cache rows the engine wrote, and every other position from
the cache. Every command has cache pages of its own, and no other command may
write them, so the cache rows read after the record are the rows the command
attended to. An FP8 command built without the FP8 test class (in
``top_csr_build`` and ``top_csr_stats``) has no scales in the testbench and is
compared with the model only. In ``top_append_saturate``,
``top_append_nonfinite`` and ``top_append_write_error`` no command is within
the float64 check's domain (sources past the FP8 range, nonfinite sources, or
an error status), so the check is not run and the test prints one line saying
so. The check still runs if one of their commands is dumped.

The tests are listed below.

==============================  ==========================================================================
test                            what it checks
==============================  ==========================================================================
``top_append_bf16_d64`` to      T = 1 to 8 at one head dimension, G of 1 to 8, contexts that often cross a
``top_append_fp8_d256``         page, FP8 with power-of-two inverse scales
``top_append_cross``            T = 8 over the first page boundary and T = 4 over a block-table page
                                boundary, with different inverse scales on the two pages, powers of two
                                and random significands
``top_append_contexts``         L = 1 with T = 1, L = 20 with T = 1, L = T (T = 8 and 3), and rows of
                                cache data ahead of the appended rows in their page
``top_append_saturate``         large FP8 sources, 448 and the values just past it, signed zeros. The
                                model's ``sat_count`` must equal a float64 count, flag bit 1 must follow
                                it, and ``STAT_SAT`` and ``STAT_SAT_ELEMS`` must equal the records' sum.
                                The same sources in a BF16 append never saturate
``top_append_nonfinite``        NaN and infinity of both signs in key and value sources, and a NaN
                                inverse scale
``top_append_page_fault``       an all-ones tail entry past the inline pages (on the first and on the
                                second page of the append) and a DECERR on the table line, with no
                                appended row written
``top_append_src_error``        SLVERR and DECERR on the first value beat and on the last source beat,
                                and on the first beat with an append command queued behind it
``top_append_write_error``      SLVERR and DECERR on an appended row (write error, outputs still
                                written), SLVERR on one beat inside a row whose other beats are
                                written, and a page fault of the passes that wins over the write error
``top_append_masks``            causal and tree masks, windows, and a window with a causal mask
``top_append_splitk``           partitions of 1, 2 and 3 pages and several passes (G x T above 8)
``top_append_back2back``        six append commands of one class in one doorbell, in each class. The
                                cycles from the first acceptance to the last record are printed as
                                ``MEASURE append_back2back_normal`` and ``_high``
``top_append_preempt``          a high command with append cutting a normal command with append, and
                                one cutting a normal command without append, with the checks of
                                section 8.7
``top_append_preempt_lat``      the first key read bound of ``top_preempt_lat_bf16_d256`` for a D = 256,
                                G = 8 high command with append behind a normal command with append
``top_append_meas_256``         the 256-token target with a one-token append (1,450 cycles)
``top_append_meas_4k_bf16``     the 4,096-token BF16 target with a one-token append (18,044 cycles)
``top_append_meas_4k_fp8``      the 4,096-token FP8 target with a one-token append (9,197 cycles)
``top_append_slot_reuse``       five high commands with append in one doorbell (BF16 and FP8, L = T in
                                three of them) while three normal commands hold the normal share of
                                command slots, the first of them long enough to outlast the five. Each
                                high command must be accepted after the record of the one before and
                                before the first normal command completes, so it takes the slot that
                                the one before freed. Run at read latencies of 200 and 24 cycles
``top_append_fail_stop``        40-page commands (BF16 and FP8) whose source beat fails, and others whose
                                tail-page entry is all ones, with the block-table line of pages 4 to 15
                                held until 200 cycles after the source has landed. The record must match
                                the model, and no page burst past page 3 may issue (section 3.5)
``top_append_random*``          BF16 and FP8 commands of drawn shapes, masks, windows and partitions,
                                two thirds with append, in both classes at drawn times, with 25%
                                backpressure, out-of-order returns, drawn inverse scales, some large
                                sources, and one drawn fault in a quarter of the append commands
                                (source read error, row write error, tail page fault, key read error)
==============================  ==========================================================================

The measurements run as their ``top_meas_*`` and ``top_fp8_meas_*`` variants
(G = 8, D = 128, read latency 200 and write latency 100 cycles, no
backpressure), from the descriptor's last R beat to the AW handshake of the
completion record.

8.9 Error rule, cover point and bound tests
-------------------------------------------

The tests below check rules of sections 3.5 and 2.3 at the ports and reach
cover points of section 8.6.1 that the other tests do not. Each compares every
record, output and LSE with the model. Where a test places an error range that
the model is not told of (a descriptor or a record), it says so.

==============================  ==========================================================================
test                            what it checks
==============================  ==========================================================================
``top_verif_query_err``         SLVERR on the query of pass 0 of a 12-row normal command, DECERR on the
                                query of pass 1 of a 16-row normal command, and SLVERR on the query of
                                pass 1 of a 16-row high command that cuts a streaming normal command. The
                                record is read error with the response code, no output or LSE of the
                                failing pass or a later one is written, and rows of earlier passes are.
                                The failed command issues no page burst more than 400 cycles after the
                                error response, other than the bursts of earlier passes, and the first
                                command issues none past its inline pages, whose table line is held for
                                those 400 cycles. A normal command queued behind each and a high command
                                after each error complete bit for bit
``top_verif_cut_value_err``     SLVERR on a value burst of the cut page, released 40 cycles after the
                                high descriptor (D = 128, and D = 64 with 16 rows), with it (D = 256, at
                                a partition's last page) and 3 cycles before it (D = 128), and on the
                                first value burst of the page after the cut (D = 128). Where the context
                                reaches nine pages past the cut page, a key and a value burst there
                                answer DECERR. The record equals the model's record of the command alone
``top_verif_desc_err_high``     DECERR on the second descriptor of the high ring (not told to the
                                model): ``STATUS[2]``, ``HRING_HEAD``, ``IRQ_STATUS[1]``, ``ERR_CODE``
                                0x302 and ``ERR_ADDR``, a normal command completing while the ring is
                                halted, and both descriptors read again after ``RESUME``
``top_verif_record_err``        SLVERR on the record write of ring slot 2 (not told to the model): the
                                tail passes the slot, ``IRQ_STATUS[2]``, ``ERR_CODE`` 0x203 and
                                ``ERR_ADDR`` are set, the slot keeps its old contents, the record seen on
                                W equals the model's, ``STAT_DONE`` counts it, and 14 more commands wrap
                                the ring
``top_verif_cpl_queue_full``    a two-entry completion ring filled by one record, then three normal and
                                one high command finishing while it is full: the tail stays, a fifth
                                command is not fetched, and the records follow one by one as software
                                frees the ring
``top_verif_write_queues``      a 64-row command at D = 64 with AW and W held for 1,500 cycles, then
                                64-row and 32-row commands at D = 256 with a write latency of 700 cycles
``top_verif_fetch_records``     80-page FP8 commands at D = 64 whose scale table is held for 1,500
                                cycles, with 8-byte and 512-byte scale strides
``top_verif_tracker_port1``     a D = 64 normal command streaming at a read latency of 600 cycles with
                                its tracker share taken on both ports when a D = 64, G = 8 high command
                                is accepted. The largest number of reads in flight on each port while
                                the high command runs is printed, and port 1, which never carries a
                                first key burst, must keep one of its 64 entries free
``top_verif_cut_pass_end``      the value bursts of the last page of pass 0 held in 16-row and 12-row
                                commands, so the cut ends a pass and the task resumes at pass 1 (or
                                earlier in pass 0 when the cut lies before that page)
``top_verif_preempt_seek``      a 64-row command cut in pass 7. One round finds when the resumed pass's
                                query is read, and four rounds accept a second high command 12 to 66
                                cycles before that read, while the scheduler skips the earlier passes.
                                Each round lets the high command in only after the first output AW of
                                pass 6, because the fetch runs up to a pass ahead of the output array and
                                the cut must land in pass 7. The cut check of section 8.7 does not rely
                                on that wait
``top_verif_seek_early``        the rounds of ``top_verif_preempt_seek`` without that wait. On the suite's
                                seed every cut lies on the last page of pass 6, two pages before the
                                held page, and the task resumes at the first page of pass 7
``top_verif_high_lat_append``   the first key read of a D = 256, G = 8 high command with a two-token
                                append while a D = 256 normal command holds its tracker share on both
                                ports and 15 normal commands wait in the ring, against 96 cycles
                                (``MEASURE verif_high_lat_append_d256``)
==============================  ==========================================================================

Each test was run alone with coverage on the build of ``make build/tb/Vtb_top``.
The points of the list of section 10.2 that each reached are given below.

==============================  ===============================================
test                            points reached
==============================  ===============================================
``top_verif_desc_err_high``     ``cp_err_desc_high``
``top_verif_record_err``        ``cp_err_record_write``
``top_verif_cpl_queue_full``    ``cp_full_cpl_queue``
``top_verif_write_queues``      ``cp_full_b_queue``
``top_verif_cut_pass_end``      ``cp_cut_pass_end``
``top_verif_preempt_seek``      ``cp_preempt_seek``
``top_verif_fetch_records``     none (``cp_full_fetch_records`` not reached)
``top_verif_tracker_port1``     none (``cp_full_tracker_port1`` not reached)
==============================  ===============================================

8.10 Ordering rule and reset tests
----------------------------------

Every row of the ordering table of section 3.7 whose outcome is fixed is
checked at the ports by the tests listed below. Rows whose order is free have
no test. Each test compares every record, output and LSE with the model.

===========================================  ===========================================================
case of section 3.7                          test
===========================================  ===========================================================
both command rings hold descriptors          ``top_ver_ring_order``
completion ring full                         ``top_cring_full``, ``top_verif_cpl_queue_full``
records waiting and slots exhausted          ``top_verif_cpl_queue_full``
tracker entries or staging units exhausted   ``top_verif_tracker_port1``, ``top_verif_fetch_records``,
                                             ``top_ver_fetch_records``
two commands write the same bytes            ``top_ver_same_bytes``
table reused by the next command             ``top_ver_table_reuse`` (``unit_sched_walker`` at the unit)
append rows and the command's page reads     every ``top_append_*`` test (section 8.8)
append store and a later command of a slot   ``top_append_slot_reuse``
two append commands of one class             ``top_ver_append_order``
preemption in mid-page                       ``top_preempt_phases`` and the tests of section 8.7
stale read of a suspended task               ``top_preempt_stale_late``
error on a page after the suspend point      ``top_preempt_errors``, ``top_preempt_err_window``
error on a page up to the suspend point      ``top_ver_cut_error_stop``, ``top_verif_cut_value_err``,
                                             ``top_preempt_err_window``
append fails while its command is suspended  ``top_ver_append_suspended``
scale read error or failed append            ``top_scale_err_stop``, ``top_append_fail_stop``,
                                             ``top_rule_abort_scale``, ``top_rule_abort_append``
query read error                             ``top_verif_query_err``
two high commands queued                     ``top_preempt_back_to_back``, ``top_preempt_after_replay``
first-key replay and R beats of port 0       ``top_replay_bound`` and the port check of every test
high command while a command has failed      ``top_ver_failed_high``, ``top_preempt_errors``
error in mid-command                         ``top_page_fault``, ``top_read_error``, ``top_write_error``
``CTRL.enable`` cleared while busy           ``top_csr_busy``
base or size written while enabled or busy   ``top_csr_busy``
``PART_DEFAULT`` written while busy          ``top_splitk_csr_default``, ``top_csr_busy``
===========================================  ===========================================================

``top_verif_cut_value_err`` and ``top_preempt_err_window`` compare the record
of a task that fails on a page up to its cut. ``top_ver_cut_error_stop`` also
checks at the ports that the resumed task reads no page and writes nothing,
except where the cut lies before the failing page (section 8.7) and the task
reads from the page after its cut. ``top_ver_append_suspended`` checks the same outcome for a failed
append. The reset rules of section 3.8 are checked by
``top_reset_mid``, ``top_fp8_reset_mid``, ``top_preempt_reset`` (a suspended
task lost at the reset), ``top_csr_first_cycle`` (a read and a write in the
first cycle after reset) and ``top_ver_reset_held``, and the testbench checks
in every test that no VALID or READY output is high while ``rst_ni`` is low.

The tests added for these rules and for the record FIFO of section 8.6.1 are
listed below.

=============================  ==============================================================================
test                           what it checks
=============================  ==============================================================================
``top_ver_ring_order``         three normal and two high descriptors written while ``CTRL.enable`` is clear.
                               Once it is set, the first descriptor read is of the high ring, each ring is
                               read in ring order with no read issued before the previous one of its ring has
                               landed, and the second high descriptor is read before the third normal one
                               (D = 128 and 64)
``top_ver_same_bytes``         a second command whose output and LSE addresses are the first one's, in one
                               doorbell. Every shared byte is written exactly twice, first with the first
                               command's model value and then with the second's, and memory ends with the
                               second command's results (three shapes, 10% backpressure)
``top_ver_table_reuse``        the table of a completed 17-page command rewritten with other physical pages
                               and read by the next command, normal at D = 64 and 128 and high at D = 128
``top_ver_append_suspended``   a normal command with append whose source is held with SLVERR on its first
                               beat (BF16, D = 128) or DECERR on its last beat (FP8, D = 64), cut by a high
                               command and released 200 cycles after the acceptance. The record is the
                               model's read error, no output or LSE is written, no page burst of the command
                               issues from 64 cycles after the acceptance on, and ``STAT_PREEMPT`` and
                               ``STAT_RESUME`` each rise by one
``top_ver_append_order``       three append commands of one class in one doorbell, in each class. Each one's
                               first source read follows the last B of the previous command's writes
``top_ver_failed_high``        a normal command whose key burst of page 5 answers SLVERR, or whose page 6
                               entry is all ones, while the values of page 2 are held, and a high command
                               accepted 300 cycles after the error response or the table line has landed.
                               The failed command issues no page burst after the acceptance and is not
                               suspended
``top_ver_cut_error_stop``     value bursts of page 4 held from burst 2, which answers SLVERR, in
                               8-row commands at D = 128 and 256, a high command let in once the earlier
                               bursts and the next page's keys have landed, and the values released 100
                               cycles after it. The record is the model's read error, no output or LSE is
                               written, and no page burst of the task issues from 64 cycles after the
                               acceptance on, unless its cut lay before page 4 and the task reads from
                               the page after the cut
``top_ver_reset_held``         reset while a normal command with append streams with its source landed, a
                               second append command of its class waits for the store, and a high command's
                               first key burst has landed in the first-key buffer while its first job waits
                               behind another high command. The ID register is read in the first cycle after
                               reset, and the same four descriptors are sent again with a new append source
                               and new first keys, so they take the same command slots and would differ from
                               the model with rows or keys kept from before the reset
``top_ver_fetch_records``      an 80-page FP8 command at D = 64 with its scale table held, cut by a high
                               command (D = 64, then D = 128) before any page is accumulated. The task's
                               pages go stale and free their staging units, while their page records wait
                               for the held scale reads, so the high command's page records fill the
                               planner's record FIFO. The task resumes at its first page, and
                               ``STAT_PREEMPT`` and ``STAT_RESUME`` each rise by one
=============================  ==============================================================================

8.11 Error path and preemption corner tests
-------------------------------------------

The tests below make the error and preemption cases that the other tests reach
by chance or not at all. Each compares every record, output and LSE with the
model, checks the outcome named below at the ports and reaches the cover point
given with it. A key block read in both passes of a command can fail in its
second read only, which the model is told with a count of reads that still
succeed (``ew_model_read_error_after``), and the testbench memory gives the
error from the AR after the first one. Each test runs a few seconds of CPU
time.

=============================  ==============================================================================
test                           what it checks
=============================  ==============================================================================
``top_err_pass_lead``          a 16-row command (D = 128, SLVERR) and a 12-row command (D = 64, DECERR) of 20
                               pages whose key burst of the first page fails in pass 1 only, while the value
                               block of pass 0's last page returns 400 cycles late and is still in flight at
                               the error. The record is the model's read error, pass 0 writes its rows and
                               its LSE beat, pass 1 writes nothing, and pages 10 to 19 are read in pass 0
                               only (``cp_err_lead_behind``)
``top_err_app_queued``         an append command with one new token that fails on SLVERR on its first
                               source beat or on an all-ones entry of its tail page, behind a long command
                               of its class. In the normal class the command ahead holds every value slot
                               while its delayed values are out, and in the high class a 64-page high
                               command runs ahead. The failed command issues no page burst before the error
                               response other than a high command's first key burst and none later than 200
                               cycles after it, writes no output or LSE, and its record carries the append's
                               status and detail with no flags and a count of 0
                               (``cp_err_app_unstaged_normal``, ``cp_err_app_unstaged_high``)
``top_cut_behind_resume``      two normal commands with partitions of two pages. The first is cut at page 8
                               and resumed, and the second, taken behind its last jobs, is cut while the
                               first restores its images or while its delayed last page completes. A third
                               high command then cuts the second at page 5, a save of two images. The first
                               command is not cut again, the second resumes at its first page and then after
                               page 5 (or earlier when the cut lies before it), every command completes once, and
                               ``STAT_PREEMPT`` and ``STAT_RESUME`` rise by three each round
                               (``cp_cut_next_restore``, ``cp_cut_next_last_page``)
``top_stale_done_release``     key burst 3 of page 5 of a D = 128 command held, so the key side waits at that
                               page and the output array finishes page 4, a high command accepted, and the
                               burst let go 1 to 10 cycles after the acceptance in 11 rounds (the first two
                               at 1 cycle). The task resumes at page 5 (``cp_stale_done_release``)
``top_stale_scale_late``       FP8 commands (D = 128 and 64) with one scale line per page, cut at page 6 or
                               9 with the scale lines of the next four pages held from before the
                               acceptance. The high command completes while those lines are still held,
                               they were read before the acceptance and none has landed, and the task
                               resumes after the cut (``cp_stale_scale_open``)
``top_race_restore_kept``      a 30-page normal command at D = 128 with partitions of two pages, cut at page 8
                               by a 64-token high command, so the save holds the accumulators and the merge
                               bank. A second high command is let in 0 to 600 cycles after the first one's
                               last value burst lands, in 26 rounds 24 cycles apart, so it cuts the resumed
                               task again while its restore waits or runs. The scheduler resumes the task
                               before its resumed reads show, so a round may count one suspend or two, and
                               at least one round must count two. Both cuts are checked as in section 8.7
                               (``cp_cut_kept``, ``cp_preempt_restore``)
``top_race_restore_next``      a 10-page normal command with partitions of two pages cut at page 8, so it
                               resumes on its last page with two images, while the first high command's last
                               value block returns 1,000 cycles late. A second normal command is taken
                               behind it, and a second high command cuts that one 0 to 336 cycles after the
                               first command's last key burst, in 15 rounds, before the late values land, so
                               the first command's restore is still pending behind that page. The restore
                               and the first command's last page then run into the second high command's
                               pass. The first command is not cut again, the second resumes at its first
                               page, and ``STAT_PREEMPT`` and ``STAT_RESUME`` rise by two each round
                               (``cp_cut_next_last_page``)
``top_race_drain_kept``        a 4-page normal command at D = 128 cut at page 2 by a 64-token high command,
                               so it resumes on its last page with the read of that page's last value burst
                               held. Once its other values have landed and 400 cycles have passed, its row
                               state has left the softmax unit while the output array waits for token 15. A
                               7-token high command then takes the kept cut, which drops the page, and B
                               (first round) or WREADY (second round) is held low for 600 cycles. Both
                               commands write the model's outputs, and ``STAT_PREEMPT`` and ``STAT_RESUME``
                               rise by two each round
``top_state_restore_other``    an FP8 command (D = 256, G = 4, 10 pages) cut at page 6 with its images saved
                               and resumed at page 7, with an FP8 command (D = 128, G = 2, T = 3, tree mask)
                               queued behind it, at a read latency of 1 with out-of-order interleaved returns
                               and B after 1 to 2 cycles. A second high command is let in 0 to 390 cycles
                               after the resumed key read in 80 rounds, every other one with the resumed
                               page's keys 400 cycles late, so it can cut the queued command before it starts
                               while the resumed job waits for its scores. Failing rounds are printed
``top_state_guard_high``       a BF16 command (D = 64, G = 7, 23 pages) in slot 1, cut at page 2 by a
                               420-token high command, resumes on the starvation limit (600 cycles, 5 pages)
                               at a read latency of 1 to 12. A four-pass high command (G = 4, T = 8, L = 8,
                               causal) is let in 0, 80 or 160 cycles after the resume and a second one (D =
                               256, G = 5, T = 6) 0 to 480 cycles after that, in 63 rounds, so the second can
                               cut the task behind the first one's jobs
``top_state_slot_reuse``       a one-page command (BF16, D = 128, G = 1) runs alone, then a ten-page one of
                               the same shape takes its slot and is cut by a one-page high command let in 120
                               to 496 cycles after its first key read, in 48 rounds at a read latency of 200,
                               so the cut falls on or around page 0
``top_state_random1``          three batches of four normal commands (BF16 or FP8, drawn partitions, masks
                               and appends), each with 8 to 16 high commands of up to 64 tokens arriving 50 to
                               400 cycles apart, a read latency of 1 to 12, B after 1 to 2 cycles and drawn
                               starvation settings down to 0. At least one suspend must be counted
``top_state_first_live``       a BF16 command (D = 64, G = 7, 23 pages) cut at page 2 by a 32-token high
                               command, with ``STARVE_LIMIT`` 400 and ``STARVE_PAGES`` 16 and the timing of
                               ``top_state_guard_high``. The task resumes before its limit, which runs out
                               while it completes its 16 pages. A four-pass high command (G = 4, T = 8,
                               L = 8, causal) is let in 320 to 540 cycles after the first acceptance in 12
                               rounds, and a D = 256 one (G = 5, T = 6) 360 cycles after it, so the four-pass
                               command's jobs follow the task's without a suspend and the second one
                               suspends the task behind them. At least one round must reach
                               ``cp_first_page_open_sum``, and each round prints its hits (11 of 12
                               rounds reach it, 17 CPU seconds)
``top_wbp_kept_b``             a D = 128 command (six rows with a causal window of 11 tokens over pages 2 and
                               3, or eight rows of 64 tokens) cut at page 2 with a save and resumed at page 3,
                               then cut again by a second high command let in 150 to 1,050 cycles after the
                               resumed key burst (16 steps of 60). Either the first high command's last value
                               block returns 1,000 cycles late, or the resumed read of the task's last token
                               is held until 100 cycles after the write hold. ``BVALID`` is low for 600, 900
                               or 400 cycles around the acceptance, 144 rounds in 215 CPU seconds. At least
                               one round must show a kept cut at the ports (42 do, all with late high values,
                               ``cp_cut_kept``)
``top_wbp_kept_w``             as ``top_wbp_kept_b`` with ``WREADY`` held low instead of ``BVALID``
``top_wbp_withdraw``           the task and first high command of ``top_race_drain_kept``, with the resumed
                               reads of both the last key burst and the last value burst of the task's last
                               page held. Once the other bursts have landed, the key burst is let go and the
                               7-token high command 36 to 60 cycles later (13 rounds 2 cycles apart), so the
                               kept cut falls while the page's last scores are in the row sum in some rounds.
                               Both cuts are checked as in section 8.7, both commands write the model's
                               outputs, and ``STAT_PREEMPT`` and ``STAT_RESUME`` rise by two each round,
                               15 CPU seconds (``cp_rowst_drop_sum`` and ``cp_rowst_drop_head`` in 3 rounds)
``top_wbp_random*``            short normal commands (often windowed, some with partitions of one to three
                               pages and late last value blocks) under high commands that come singly or in
                               pairs 200 to 900 cycles apart, a drawn low starvation limit, and drawn write
                               holds of up to 900 cycles on B or W throughout, 40 CPU seconds per seed
``top_cover_scale_queue``      a 32-page BF16 command (D = 64, G = 1) whose key and value bursts are held in
                               memory until 60 reads are in flight on each port, so the normal class holds
                               its share, then a four-page FP8 high command (D = 64, G = 1) whose page bursts
                               land after 40 cycles. The scale reads wait while the high command's page
                               records fill the queue, and the holds are let go once it has been full for 50
                               cycles. The queue must fill, the task resumes at its first page, both commands
                               write the model's outputs, and ``STAT_PREEMPT`` and ``STAT_RESUME`` are 1,
                               3 CPU seconds (``cp_full_scale_queue``)
``top_cover_rowst_fifo``       the rounds of ``top_wbp_withdraw`` with the second high command let in 50 to 56
                               cycles after the last key burst is let go, one cycle apart. The task's row
                               state is pushed 57 cycles after that burst lands, so the kept cut is first
                               seen in the cycle after the push in the round at 53 and the mark rises on the
                               held entry. At least one round must reach it, with the checks of
                               ``top_wbp_withdraw`` in every round, 25 CPU seconds against 52 for
                               ``top_wbp_withdraw`` in the same run (``cp_rowst_drop_fifo``)
=============================  ==============================================================================

The other ``top_state_*`` tests name no cover point and take 30 to 131 CPU
seconds each. A sweep reaches its case only when a round's arrival lands in the window,
which the ports do not show, so each round prints its arrival and every round
that differs from the model is listed at the end.

The cover points of these tests observe the events listed below.

=============================  ==============================================================================
point                          event
=============================  ==============================================================================
``cp_err_lead_behind``         an error done record of a key unit of the first page of pass 1 or later,
                               while a value unit of the previous pass's last page of the same command has
                               no done record
``cp_err_app_unstaged_*``      a failed ``app_ready`` of a command of that class before any staging page
                               record of the command
``cp_cut_next_restore``        a suspend request of one command while a restore of another is in progress
``cp_cut_next_last_page``      the last value chunk of a resumed command's last page taken under the cut of
                               another command
``cp_stale_done_release``      a done record, not marked stale, of a unit of a stale page in the first cycle
                               of the cut, with that page the oldest one held on its side, which the staging
                               buffer releases in that cycle
``cp_stale_scale_open``        the token that retires a stale FP8 page, taken while a scale read of the
                               page's scale line has not returned
``cp_rowst_drop_sum``          a row state pushed into the softmax unit's row state FIFO already marked for
                               withdrawal, because the cut came while it was in the row sum
``cp_rowst_drop_fifo``         the withdrawal mark of a row state FIFO entry rising while the FIFO holds it
                               and no push writes it
``cp_rowst_drop_head``         a withdrawn entry leaving the row state FIFO at its head
``cp_first_page_open_sum``     the first sum event of a partition's first page, taken from a change of
                               the page record, with the sum not empty
=============================  ==============================================================================

The staging units are followed as rings of 128 units per side (section 5.4),
from the staging page records, the done records and the free pulses. The
release cycle of a stale page is not seen at the staging buffer's ports. In
``top_stale_done_release`` the token that retires page 5 leaves two cycles after
the first cycle of the cut and its units are freed one cycle later, while the
held burst's done record reaches the staging buffer in the first cycle of the
cut only when it is let go 2 cycles after the acceptance, and later done records
of it are dropped by the fetch engine. The point therefore takes the first cycle
of the cut as the release of a stale page that is already the oldest on its side.
``cp_err_lead_behind`` and ``cp_err_app_unstaged_*`` are reached only by
``top_err_pass_lead`` and ``top_err_app_queued``.

The entries of the row state FIFO are followed from its pushes, the save's
among them, its head drops and every row state handshake. The bind takes the
FIFO depth from the width of the softmax unit's withdrawal marks, which a cut
also sets on entries that have already left, so ``cp_rowst_drop_fifo`` counts a
mark only on an entry held in the cycle before.

8.12 Small build at the top level
---------------------------------

The top-level testbench is also built on the small build (``rtl/ew_small.f``).
Its two command slots, two descriptor queue entries per class, eight tracker
entries per port (six for the normal class) and 16 KB of staging per side make
slot reuse and the tracker limits occur with short commands. The testbench
takes the engine's sizes from the build's ``EW_TOP_CFG`` (``TB_CFG`` in
``ew_tb_pkg``) and its options from ``BUILD``, which reads 0 on this build, so
no FP8, append or tree-mask command is sent to it. The two top-level builds
are listed below.

=========  ===========================  ====================  ==================================  ======================
build      make target                  file list             instrumentation                     suite lines
=========  ===========================  ====================  ==================================  ======================
default    ``build/tb/Vtb_top``         ``rtl/ew_default.f``  line and user coverage, cover bind  every other ``top_*``
small      ``build/tb_small/Vtb_top``   ``rtl/ew_small.f``    none, no cover bind                 ``top_small_*``
=========  ===========================  ====================  ==================================  ======================

The cover bind is left out of the small build, because its scale queue point
reads a block of the FP8 path that this build does not have. Coverage and the
cover points of section 8.6 come from the default build only. The property
module is bound in both.

The small build's lines are listed below with the CPU time of one run of each,
two at a time through ``tools/run_suite.sh`` on the shared machine. Every
record, output and LSE is compared with the model, and the outputs go to the
float64 check.

========================  ====================  ========================================================  =====
line                      test                  what it checks                                            CPU
========================  ====================  ========================================================  =====
``top_small_bf16_d128``   ``bf16_d128``         the three BF16 commands of ``top_bf16_d128``              5 s
``top_small_slot_reuse``  ``small_slot_reuse``  two normal commands (BF16, D = 128, 48 tokens at G = 2    21 s
                                                and 96 tokens at G = 3) on one doorbell, so the second
                                                takes the first one's slot. A one-page high command is
                                                let in 440 to 752 cycles after the first command's first
                                                key read in 40 steps of 8, at a read latency of 40 and a
                                                write latency of 20, so it cuts the first command near
                                                its end, arrives between the first record and the second
                                                acceptance, or cuts the second command's first pages.
                                                At least one round must accept the high command while
                                                the second command holds the slot (22 of 40 do)
``top_small_kept_b``      ``small_kept_b``      the round of ``top_race_drain_kept`` with ``BVALID`` low  19 s
                                                for 600 cycles, at a read latency of 200 and a write
                                                latency of 100. The second high command is let go 0 to
                                                420 cycles after the resumed values land, in 8 steps of
                                                60. ``STAT_PREEMPT`` and ``STAT_RESUME`` must rise by
                                                two each round
``top_small_random1``     ``small_random``      four batches of the write-hold stress of                  20 s
                                                ``top_wbp_random*``, at least one suspend counted
========================  ====================  ========================================================  =====

``make -j2 VJOBS=2 build/tb_small/Vtb_top`` took 375 CPU seconds with the
compiler cache off, at a load average of about 11. The build and the four
lines therefore add about 440 CPU seconds to a CI run.

With two slots the normal class holds one command. The second normal command
of ``top_small_slot_reuse`` is accepted 65 cycles after the first one's record
AW, and a second high command is accepted only once the first one has freed
its slot. The sweeps of ``top_wbp_kept_b`` and ``top_wbp_kept_w`` step the
second high command's release from the resume, so on this build its acceptance
does not follow the step. ``top_small_kept_b`` steps the release from the
landing of the resumed values instead, and in its first three rounds the
acceptance still falls 305 cycles after the first high command's record. With
eight tracker entries the task's last value burst is still unread at the cut
in every round, so the round holds the first read of that burst after the cut,
which on the default build is its second read.

The other top-level tests are not run on the small build, for their CPU time.
Some were run on it once, on seed 1. ``random`` passed in 90 CPU seconds,
``state_slot_reuse`` in 117, and ``wbp_kept_b`` with ``+WBP_HOLD=0`` in 128,
with 16 of its 48 rounds making the kept cut. ``back2back``, ``page_fault``,
``read_error``, ``write_error``, ``reset_mid``, ``ctx_one``, ``tail_one``,
``window_mid``, ``causal``, ``shapes``, ``preempt_phases`` and
``preempt_starve_stream`` passed. ``preempt_lat_bf16_d128`` passed with the
first key read 7 cycles after the acceptance, against 96, with 6 reads in
flight on each port. ``cring_full``, ``preempt_errors``, ``preempt_reset`` and
``preempt_restore`` stopped on a premise of the test (section 10.5), with no
record or output differing from the model before the stop.
