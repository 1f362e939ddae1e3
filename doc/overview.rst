..
   ===========================================================================
   overview.rst
   Design overview, units and build options
   ===========================================================================

1. Design
=========

Englewood-PAE computes decode attention for one sequence, one KV head and up to
eight query rows at a time. It streams the head's keys and values from a paged
cache once, keeps scores, probabilities and running sums on chip, and writes
BF16 outputs with the FP32 natural-log log-sum-exp of every row. The engine has
1,024 multipliers (512 in the score array and 512 in the output array), one
clock of 333 MHz and one active-low asynchronous reset.

The block diagram is shown below. Every memory read passes through the KV fetch
engine and every memory write through the write path.

.. code-block:: text

          AXI4-Lite                                             irq_o
              |                                                   ^
      +-------v--------+  commands  +-----------+  page jobs  +---+--------+
      | command        +----------->| job       +------------>| block-table|
      | processor      |            | scheduler |             | walker     |
      +---+--------^---+            +-----+-----+             +-----+------+
          |        |                      | passes                  |
          |        | done, records  +-----v------+                  |
          |        |                | query      |                  |
          |        |                | loader     |                  |
          |        |                +-----+------+                  v
          |        |                      | q, masks         +------------+  AR/R x 2
          |        |                +-----v------+  keys     | KV fetch   +<=========> memory
          |        |                | score      |<----+     | engine     |
          |        |                | array      |     |     +-----+------+
          |        |                +-----+------+     |           | beats
          |        |                      | scores  +--+-----------v--+
          |        |                +-----v------+    | KV staging     |
          |        |                | online     |    | buffer (64 KB) |
          |        |                | softmax    |    +--+-------------+
          |        |                +-----+------+       | values
          |        |                      | p      +-----v------+
          |        |                      +------->| output     |
          |        |                               | array      |
          |        |                +------------+ +-----+------+
          |        +----------------+ write path |<------+ merge and finalize
          |                         +-----+------+
          |                               | AW/W/B
          +--- descriptor reads           v memory

The units are listed below.

=====================  ==================  ====================================================
unit                   module              job
=====================  ==================  ====================================================
command processor      ``ew_cmd_proc``     CSRs, two command rings, descriptor checks, completion ring, interrupt
job scheduler          ``ew_sched``        passes of eight rows, page jobs in block-table order
block-table walker     ``ew_bt_walker``    logical to physical pages, 8-line cache, faults
KV fetch engine        ``ew_kv_fetch``     two AXI4 read managers, 64 trackers each, staging allocation
KV staging buffer      ``ew_kv_stage``     8 key and 8 value slots of 4 KB in 32 SRAM macros, per-token readiness
query loader           ``ew_query_load``   query rows, softmax scale, masks, two query buffers
score array            ``ew_score_array``  8 x 64 products per cycle, block floating-point sum
online softmax         ``ew_softmax``      running maximum, coarse and fine exp2 tables, running sum, rescale
output array           ``ew_out_array``    8 x 64 multiply-adds per cycle into 8 x 256 wide accumulators
merge and finalize     ``ew_merge_fin``    partial sums, reciprocal, BF16 rounding, log-sum-exp
write path             ``ew_write_path``   AXI4 write manager, B tracking, completions
=====================  ==================  ====================================================

1.1 Features
------------

* Head dimensions of 64, 128 and 256, grouped-query groups G of 1 to 8 and 1 to
  8 query tokens T, with R = G x T rows served in passes of eight.
* Contexts of 1 to 131,072 tokens in 16-token pages, with the first four pages
  of every command inline in its descriptor.
* Causal, tree, sliding-window and tail masks.
* A bit-accurate number pipeline defined in section 4 and by the C++ model.
* Errors complete only the command concerned.

1.2 Configuration
-----------------

``ew_top`` has one parameter, ``CFG`` of type ``ew_pkg::ew_cfg_t``. Three
builds are shipped, each with its own file list. They are listed below.

=============  ====================  ==========================================================
build          file list             setting
=============  ====================  ==========================================================
default        ``rtl/ew_default.f``  every size of this datasheet, FP8, append and tree options on
minimal        ``rtl/ew_minimal.f``  default sizes, the three build options off
small          ``rtl/ew_small.f``    8 tracker entries per port, 16 KB staging, 2 command slots, for proofs, layout trials and the ``top_small_*`` tests
=============  ====================  ==========================================================

The build options select what descriptors may ask for (section 3.3), and
``BUILD`` reports the options of the build.
