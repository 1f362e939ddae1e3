# Englewood-PAE

Englewood-PAE is a paged-KV-cache decode attention engine. It computes scaled
dot-product attention with an online softmax for one sequence, one KV head and
up to eight query rows at a time, streaming BF16 or FP8 E4M3 keys and values
from a paged cache once through two 512-bit AXI4 read ports. It has 1,024 multipliers, runs
on one 333 MHz clock and targets ASAP7. The datasheet is in `doc/` (start at
`doc/index.rst`), and the register header for software is `sw/ew_regs.h`.

```
  AXI4-Lite ──> command processor ──> job scheduler ──> block-table walker
                   ^        │               │ passes             │ page jobs
                   │        │ descriptors   v                    v
                   │        │          query loader        KV fetch engine <══> AXI4 read x 2
                   │        │               │ q', masks          │ beats
                   │        │               v                    v
                   │        │          score array <── keys ── KV staging buffer (64 KB)
                   │        │               │ scores             │ values
                   │        │               v                    v
                   │        │          online softmax ── p ──> output array
                   │        │                                    │ accumulators
                   │        │                                    v
                   └────────┴────────── write path <──── merge and finalize
                                           │
                                           v AXI4 write
```

## Features

- BF16 queries; BF16 or FP8 E4M3 keys and values with per-page, per-head
  scales; head dimension 64, 128 or 256; G = 1 to 8 query heads per KV head and
  T = 1 to 8 query tokens, served in passes of eight rows.
- Contexts of 1 to 131,072 tokens in 16-token pages, with the first four pages
  inline in the descriptor and an 8-line block-table cache.
- Causal, tree, sliding-window and tail masks.
- Split-K partitions of the descriptor's size (or the `PART_DEFAULT` CSR),
  merged by log-sum-exp into an in-place merge bank through the lanes'
  multiply-add adders, which holds the value stream for at most four cycles
  per boundary.
- Bit-accurate number pipeline (datasheet section 4): BF16 queries kept as
  read, 47-bit exact score sums of 8 x 8 products, the softmax scale (and the
  FP8 key scale) applied once per score as a 32-bit combined scale, a
  two-table exponential, 32-bit p and 61-bit wide accumulators, defined by the
  C++ model in `dv/model` and checked bit for bit at unit and top level.
- Two command rings, a completion ring, a level interrupt, 64-bit statistics
  counters with a snapshot rule, and errors (page fault, read error, write
  error, invalid descriptor) that complete only the command concerned.

- Two priority classes: a high command suspends the running normal command at
  the next page boundary, its first key read issues from a reserved tracker
  entry into a dedicated buffer, the suspended state moves to a three-slot
  suspend store, and a starvation limit brings the suspended command back.

- KV append: the step's new keys and values are read from the append source,
  quantized to E4M3 with per-page inverse scales for an FP8 cache (saturating
  at 448 and counting saturations), written into the tail pages and kept in an
  append store in the staging buffer, so the command attends to its own new
  tokens without waiting for the writes.

Every open item is listed in `doc/known_issues.rst`.

## Build and test

The test command is `make ci`, which runs lint, elaboration of the three
builds, the formal proofs and the testbench builds, then the test suite (its
lines in parallel, the longest first), the coverage check and the mutants.
Each step uses every make job slot and prints its CPU time. CI runs it
through `.ci/run` as `make -j $(nproc) ci`, after installing the packages it
needs (ccache from Debian, NumPy and ml-dtypes from PyPI). The tools are
Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, g++, ccache and
Python 3.11.

A CI run must finish in 120 minutes on a machine that may have two cores, so
the whole run must stay under about 7,200 CPU seconds. The CPU times below
(user plus system, as `make ci` prints them) come from one whole run of
`.ci/run` on `5594ed9` with `CI=true` in a clean clone with an empty `HOME`
and compiler cache, held to two cores of the machine with `taskset -c 0,1`
while other work ran on the other six. It passed in 66 minutes with 7,825 CPU
seconds in all, over the budget by about 600 seconds (`doc/known_issues.rst`).
Its suite has 313 lines, of which two are listed failures.

| step                                  | make target            | CPU time   |
|---------------------------------------|------------------------|------------|
| lint                                  | `make lint`            | 118 s      |
| elaboration of the three builds       | `make elab`            | 147 s      |
| formal proofs                         | `make formal`          | 1,075 s    |
| testbench builds, empty cache         | `make ci`              | 1,479 s    |
| suite, with coverage                  | `make test`            | 4,312 s    |
| coverage check                        | `make coverage-check`  | 3 s        |
| mutants                               | `make mutants`         | 689 s      |
| whole run                             | `.ci/run`              | 7,825 s    |

The mutant copies hit the main builds' entries in the compiler cache because
the Makefile fixes the locale, which ccache hashes. The open items are listed
in `doc/known_issues.rst`.

Each suite line's wall-clock and CPU seconds are kept in
`build/suite/<test>.rc`, and the suite report ends with their CPU total.
`nproc` reports two cores under `taskset -c 0,1`, so the builds, the suite and
the mutants then run two at a time.

| target          | what it does                                                     | in CI |
|-----------------|------------------------------------------------------------------|-------|
| `make lint`     | Verilator `-Wall` and slang on the default, minimal and small builds, the top-level testbench and the synthesis wrapper | yes |
| `make test`     | model, unit and top-level tests of `dv/tests/suite.txt`          | yes   |
| `make coverage-check` | line and branch coverage of the RTL and the `cp_` cover points, from the data of `make test` | yes |
| `make coverage` | `make test`, then `make coverage-check`                          | yes, as the two steps |
| `make elab`     | Yosys elaboration of the default, minimal and small builds: no latch, loop, undriven or multiply driven net | yes |
| `make mutants`  | the deliberate test bugs of `dv/mutants/table.csv`               | yes   |
| `make formal`   | SymbiYosys proofs of the fetch engine, read managers, block-table walker, scheduler, staging side, output array, merge and finalize, softmax row and read side, completion queue, write path, FIFO and skid buffer, and the known failure `ew_softmax_row.room` (`doc/known_issues.rst`) | yes |
| `make formal-open` | the proofs of the output array with merge and finalize that end undecided at their time-out (`doc/known_issues.rst`) | no |
| `make accuracy` | full float64 accuracy sweep of the model, up to 131,072 tokens   | no    |
| `make model`    | Murphi models of the fetch protocol (needs `rumur`)              | no    |
| `make synth`    | OpenROAD flow synthesis and timing in levels, or single units (`UNIT=...`) | no    |
| `make pnr`      | OpenROAD flow to a routed layout of one unit of the small build (`UNIT=...`), then the report check | no    |
| `make gate`     | the `make synth` netlists of the units that hold control state, wired into `ew_top`: one top-level test on their cells' Liberty functions in Verilator, and reset from unknown state on the ASAP7 cell models in Icarus | no    |

## Measured results

Memory read latency 200 cycles unless another is named, write-response latency
100 cycles, no backpressure, G = 8, BF16 unless FP8 is named.

| figure                                         | limit  | measured | target |
|------------------------------------------------|--------|----------|--------|
| 256-token context, D = 128, acceptance to record AW | 1,450 | 1,415 | `make test` (`top_meas_256`) |
| 4,096-token context, D = 128                   | 18,044 | 16,783   | `make test` (`top_meas_4k_d128`) |
| 4,096-token context, D = 64                    | none   | 8,656    | `make test` (`top_meas_4k_d64`) |
| 4,096-token context, D = 256                   | none   | 33,211   | `make test` (`top_meas_4k_d256`) |
| 4,096-token context, D = 128, read latency 250 | 18,094 | 17,877   | `make test` (`top_meas_4k_lat250`) |
| 256-token context, write-response latency 200  | none   | 1,515    | `make test` (`top_meas_256_b200`) |
| 4,096-token context, D = 128, partitions of 4 pages | 18,044 | 16,785 | `make test` (`top_splitk_meas_4k_p4`) |
| FP8, 256-token context, D = 128                | 1,450  | 1,025    | `make test` (`top_fp8_meas_256`) |
| FP8, 4,096-token context, D = 128              | 9,197  | 8,823    | `make test` (`top_fp8_meas_4k_d128`) |
| FP8, 4,096-token context, D = 128, partitions of 4 pages | 9,197 | 8,951 | `make test` (`top_fp8_meas_4k_p4`) |
| FP8, 4,096-token context, D = 128, partitions of 3 pages | 9,197 | 9,036 | `make test` (`top_fp8_meas_4k_p3`) |
| FP8, 4,096-token context, D = 128, partitions of 2 pages | 9,197 | 9,200 | `make test` (`top_fp8_meas_4k_p2`) |
| FP8, 4,096-token context, D = 128, partitions of 1 page | 9,197 | 9,700 | `make test` (`top_fp8_meas_4k_p1`) |
| FP8, 4,096-token context, D = 64               | none   | 4,776    | `make test` (`top_fp8_meas_4k_d64`) |
| FP8, 4,096-token context, D = 256              | none   | 17,027   | `make test` (`top_fp8_meas_4k_d256`) |
| first high-priority key read, 15 normal commands queued, BF16 and FP8, D = 64 to 256 | 96 | 7 | `make test` (`top_preempt_lat_*`) |
| 256-token context with a one-token append, D = 128 | 1,450 | 1,419 | `make test` (`top_append_meas_256`) |
| 4,096-token context with a one-token append, D = 128 | 18,044 | 16,788 | `make test` (`top_append_meas_4k_bf16`) |
| FP8, 4,096-token context with a one-token append, D = 128 | 9,197 | 8,823 | `make test` (`top_append_meas_4k_fp8`) |
| first key read of a high command with append, D = 256, 15 normal commands queued | 96 | 7 | `make test` (`top_append_preempt_lat`) |
| 256-token context, D = 128, G = 1, T = 8, no append | 1,450 | 1,415 | `make test` (`top_append_meas_256_t8_bf16`) |
| 256-token context with an eight-token append, D = 128, G = 1 | 1,450 | 1,439 | `make test` (`top_append_meas_256_t8_bf16`) |
| FP8, 256-token context, D = 128, G = 1, T = 8, no append | 1,450 | 1,025 | `make test` (`top_append_meas_256_t8_fp8`) |
| FP8, 256-token context with an eight-token append, D = 128, G = 1 | 1,450 | 1,395 | `make test` (`top_append_meas_256_t8_fp8`) |
| 4,096-token context, D = 128, alone and cut once by a 64-token high command | none | 16,783 and 17,427 | `make test` (`top_preempt_cost_4k`) |
| the same in partitions of 4 pages, alone and cut once | none | 16,785 and 17,598 | `make test` (`top_preempt_cost_4k_p4`) |
| the 64-token high command of each cut | none | 702 and 684 | `make test` (`top_preempt_cost_4k`, `top_preempt_cost_4k_p4`) |
| first output write of a 16-token normal command, idle | none | 331 | `make test` (`top_replay_busy`) |
| first output write of a 16-token high command, idle and cutting a streaming command | none | 337 and 383 | `make test` (`top_replay_busy`) |
| first output write of a 160-token normal command, idle | none | 891 | `make test` (`top_replay_busy`) |
| first output write of a 160-token high command, idle and cutting a streaming command | none | 893 and 978 | `make test` (`top_replay_busy`) |
| R beats on read port 0 after a high command's first key burst lands, 16 and 160 tokens | none | 1 and 1 | `make test` (`top_replay_busy`) |
| first key read of a second high command accepted after the first one's replay, 15 normal commands queued | 96 | 7 | `make test` (`top_preempt_after_replay`) |
| bits reached by the widest statistics counter, of 64 | none | 21 | `make test` (`top_stats_range`) |
| outputs within 1 BF16 ULP of float64 (model, 18 runs up to 131,072 tokens and 10.06 million short-context outputs) | 99.9%, none beyond 4 | 100%, largest 0.523 ULP | `make accuracy` |
| cells and slack at 333 MHz, ASAP7 WC and BC, before placement | no negative slack | section 6.5 of the datasheet, one pass over every level on 73f7797 with reset recovery and removal timed: every register path and path group of every leaf, parent and the top passes setup at both corners (worst +187.9 ps, the top's path from the append writer into the fetch engine); the whole design has 8,038,260 cells and 1,123,348.1 um2 | `make synth SYN_JOBS=3` |
| line and branch coverage of the RTL under the suite, and cover points | 90%, every point | 98.7% (2,952 of 2,991, 5594ed9); 177 of 185 points hit, the other 8 listed with reasons | `make coverage-check` |
| layout of `ew_out_mac` (small build, bdea50b): routed, router DRC, worst setup and hold slack at WC and at BC, port delays, under the composed port hold budgets | clean, no negative slack, every port | all nets, 0, +531.1 and +84.0 ps at WC, +863.1 and +6.5 ps at BC, 329 of 329 port bits; check passes | `make pnr UNIT=ew_out_mac PNR_CORES=2` |
| layout of `ew_out_bank` (small build, bdea50b): the same figures | clean, no negative slack, every port | all nets, 0, +487.3 and +94.7 ps at WC, +832.5 and +15.3 ps at BC, 268 of 268 port bits; check passes | `make pnr UNIT=ew_out_bank PNR_CORES=2` |
| layout of `ew_sched` (small build, bdea50b): the same figures | clean, no negative slack, every port | all nets, 0, +762.6 and +68.3 ps at WC, +1,044.4 and +2.1 ps at BC, 2,173 of 2,173 port bits; check passes | `make pnr UNIT=ew_sched PNR_CORES=2` |
| layout of `ew_score_scale` (small build, bdea50b): the same figures | clean, no negative slack, every port | all nets, 0, +630.8 and +91.7 ps at WC, +1,408.0 and +7.6 ps at BC, 161 of 161 port bits; check passes | `make pnr UNIT=ew_score_scale PNR_CORES=2` |
| layout of `ew_stats` (small build, bdea50b): the same figures | clean, no negative slack, every port | all nets, 0, +365.4 and +68.4 ps at WC, +743.2 and +3.1 ps at BC, 110 of 110 port bits; check passes | `make pnr UNIT=ew_stats PNR_CORES=2` |
| layout of `ew_fp8_vscale` (small build, bdea50b): the same figures | clean, no negative slack, every port | all nets, 0, +773.9 and +91.1 ps at WC, +1,477.3 and +16.1 ps at BC, 114 of 114 port bits; check passes | `make pnr UNIT=ew_fp8_vscale PNR_CORES=2` |
| layout of `ew_merge_lane` (small build, bdea50b): the same figures | clean, no negative slack, every port | all nets, 0, +201.3 and +65.5 ps at WC, +1,161.6 and +3.6 ps at BC, 120 of 120 port bits; check passes | `make pnr UNIT=ew_merge_lane PNR_CORES=2` |
| layout of `ew_softmax_exp2` (small build, bdea50b): the same figures | clean, no negative slack, every port | all nets, 0, +1,196.9 and +90.8 ps at WC, +1,681.5 and +0.5 ps at BC, 142 of 142 port bits; check passes | `make pnr UNIT=ew_softmax_exp2 PNR_CORES=2` |
| layout of `ew_softmax_sum` (small build, 4f6fe49): the same figures | clean, no negative slack, every port | all nets, 0, +77.8 and +72.0 ps at WC, +1,618.5 and +10.1 ps at BC, 132 of 132 port bits; check passes | `make pnr UNIT=ew_softmax_sum PNR_CORES=2` |
| layout of `ew_csr` (small build, 95fa440): the same figures | clean, no negative slack, every port | all nets, 0, +926.5 and +48.2 ps at WC, +1,531.8 and +11.9 ps at BC, 460 of 460 port bits; check passes | `make pnr UNIT=ew_csr PNR_CORES=2` |
| layout of `ew_fp8_scale` (small build, 907edc3): the same figures | clean, no negative slack, every port | all nets, 0, +291.9 and +72.4 ps at WC, +720.4 and +6.3 ps at BC, 1,285 of 1,285 port bits; check passes | `make pnr UNIT=ew_fp8_scale PNR_CORES=2` |
| layout of `ew_bt_walker` (small build, 907edc3, outputs repaired for hold 40 ps early): the same figures | clean, no negative slack, every port | all nets, 0, +620.4 and +75.7 ps at WC, +908.8 and +28.2 ps at BC, 2,082 of 2,082 port bits; check passes | `make pnr UNIT=ew_bt_walker PNR_CORES=2 OUT_HOLD_MARGIN=40` |
| layout of `ew_write_path` (small build, 436e72b, outputs repaired for hold 40 ps early): the same figures | clean, no negative slack, every port | all nets, 0, +768.1 and +76.4 ps at WC, +1,005.3 and +28.6 ps at BC, 2,468 of 2,468 port bits; check passes | `make pnr UNIT=ew_write_path PNR_CORES=2 OUT_HOLD_MARGIN=40` |
| layout of `ew_merge_prep` (small build, 436e72b): the same figures | clean, no negative slack, every port | all nets, 0, +692.7 and +63.3 ps at WC, +1,385.0 and +4.2 ps at BC, 467 of 467 port bits; check passes | `make pnr UNIT=ew_merge_prep PNR_CORES=2` |
| gate level: top-level test `bf16_d64` with the `make synth` netlists (73f7797) of the nine control leaves, `ew_merge_prep` and the five parents in place of their RTL, the parents' leaf cells in RTL | pass | pass, 1,088 of 1,088 outputs within 1 ULP (section 6.5.4 of the datasheet) | `make gate-test` |
| gate level: `ew_top` from unknown state through reset in Icarus, with the `make synth` netlists (73f7797) of the nine control leaves, `ew_merge_prep` and the five parents, in groups | every AXI valid and the interrupt low, AXI readies low in reset and known after, every valid and ready between units low or known | pass in every group (section 6.5.4 of the datasheet) | `make gate-reset` |

The 256-token target with a write-response latency of 200 cannot be met by any
design and is reported for information.
The preemption, replay and statistics figures have no limit. Synthesis is timed
in levels (the flat design does not fit one run), and every level meets its
clock.
Layout runs one unit of the small build at a time, because the design is far
above the 40,000 cells of one run on the project's machine. Under the present
SDC, whose port hold budgets compose between neighbouring units and which
times the reset port below the top, `ew_out_mac`, `ew_out_bank`, `ew_sched`,
`ew_score_scale`, `ew_stats`, `ew_fp8_vscale`, `ew_merge_lane`,
`ew_softmax_exp2`, `ew_softmax_sum`, `ew_csr`, `ew_fp8_scale`,
`ew_bt_walker`, `ew_write_path` and `ew_merge_prep` have been laid out with a
passing check. No other unit has been laid out, and a run of `ew_susp_store`
stopped in global placement (section 6.5.3 of the datasheet).
`syn/port_latency.tcl` is outside the flow. It raised the minimum input delay
by the unit's earliest sink arrival in the layouts from `b9657b7` to
`90453f5`, and runs with that flow at those commits. No build synthesizes whole, so the gate-level checks
stitch the netlists of the units that hold control state into `ew_top`. The
reset check, run in groups of netlists, and the top-level test pass with the
netlists of `73f7797` (section 6.5.4 of the datasheet).
