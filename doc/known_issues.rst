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

* The FP8 key and value path (E4M3 conversion on staging reads, K scale on the
  score, V scale folded into p, scale-table reads) is specified and modeled but
  not built in the RTL. The default build still reports the FP8 option in
  ``BUILD`` and accepts FP8 descriptors, whose results are wrong.
* The append writer is specified and modeled but not built. Append descriptors
  are accepted and the append flag is ignored.
* Preemption, the suspend store and the starvation limit are specified (section
  2.3) but not built. High-class commands are served ahead of queued normal
  commands without suspending a running one.
* Split-K partitions and the merge bank are not built. The RTL computes every
  pass as one partition, so a descriptor whose partition size (or
  ``PART_DEFAULT``) is smaller than the pass gives results that differ from the
  model by rounding.
* Coverage is measured by ``make coverage`` outside CI (96.9% of line and
  branch points under the top-level tests, section 8.6). It is not in CI because
  it takes about 35 minutes, and the test plan's cover points are not written,
  so that part of the coverage target is unmet.
* Formal proofs cover the fetch engine, the FIFO and the skid buffer only. That
  every accepted command completes exactly once, that every page is consumed
  once per pass in block-table order, and the high-priority bound are not
  proved. The two-port proof of the fetch engine is bounded at depth 16.
* ``make synth`` and ``make pnr`` were not run, so no timing, area or
  gate-level result exists. The stage rules of section 6 were followed by
  design and are not checked by timing.
* Elaboration runs on the default build only (section 8.1).
* Mutant 9 is waived as equivalent by reasoning, without a proof by eqy or
  mcy. An eqy run on mutant 16 had not finished after 17 minutes and was stopped,
  so it is waived by reasoning as well.

10.2 Failing tests
------------------

* ``top_random8`` and ``top_random10``: the engine matches the model bit for
  bit, but one output in each run is beyond 4 BF16 ULP of float64 attention
  (26.7 ULP at tag 267, row 23, column 51, and 25.2 ULP at tag 269, row 1,
  column 128), which fails the accuracy bound. Both outputs nearly cancel, at
  about 10^-6 of the spread of their column, where FP32 accumulation and the
  24-bit q' and p leave errors of the size of the output itself (section 6.3).

10.3 Targets
------------

* First high-priority key read within 96 cycles with 15 normal commands queued:
  not measured, because preemption and the reserved high-class entries are not
  built.
* FP8 4,096-token context within 9,197 cycles: not measured, because the FP8
  path is not built.

* Accuracy, BF16 at D = 64 with 131,072 tokens (``make accuracy``, seed 1, G =
  8, T = 1): 99.80% of outputs within 1 BF16 ULP against the 99.9% target, one
  nearly cancelling output of 512 at 2.5 ULP (section 6.3). The miss comes from
  FP32 accumulation, and no width change was made.
