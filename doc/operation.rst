..
   ===========================================================================
   operation.rst
   Command flow, passes, preemption, split-K, append and errors
   ===========================================================================

2. Operation
============

2.1 Commands and passes
-----------------------

Software writes a 128-byte descriptor into the normal or high command ring and
advances the ring's tail register. The command processor reads the descriptor,
checks it and queues it by class. The scheduler takes one command at a time and
cuts it into passes of up to eight rows. Row r of a command is query token r / G
and head r mod G. For every pass the query loader reads the pass's rows and
scales them, while the scheduler emits one page job per page, from the first
page that any row can see to the last page of the context.

A page job travels from the scheduler through the block-table walker to the KV
fetch engine, which reads the page's key block and value block into the staging
buffer. The staging buffer hands each token's key to the score array and its
value to the output array as soon as the token's beats have landed. The online
softmax unit turns each page's scores into probabilities, and the output array
accumulates probability times value. At the end of a pass, merge and finalize
divides by the running sum, rounds to BF16 and streams the rows into the write
path. The completion record is written once every output write of the command
has been acknowledged.

2.2 Pages and memory traffic
----------------------------

The first four pages of every pass come from the descriptor's inline page
indices, so the first key reads issue without a block-table read. The walker
reads the block-table line of the fifth page when the command's first job
arrives, and then keeps two lines ahead of translation.

Each read goes to the read manager selected by bit 8 of its address. Page
blocks are read as 256-byte bursts, which therefore alternate between the two
managers. Keys run one page ahead of values (K0, K1, V0, K2, V1, ...), so the
probabilities of a page are ready when its values land. A read issues only when
its tracker entry and its staging space are reserved, which is why ``RREADY`` is
never low.

2.3 Preemption and the suspend store
------------------------------------

This section specifies preemption. It is not built in this release (section
10), and high-class commands are served ahead of queued normal commands without
suspending a running one.

When a high-class descriptor is accepted while a normal task runs, the
scheduler fixes the suspend point at the page whose values the output array is
accumulating, or at the last page it finished when it is between pages. Reads of
later pages become stale at once: their beats land and are dropped, and their
staging slots are freed. The high command's first key read uses its first
inline page and a tracker entry reserved for the high class. The output array
finishes the suspend-point page, and merge and finalize saves the accumulators,
the merge bank when the task has finished partitions, and each row's m and l
into the three-slot suspend store. The normal task resumes after the last queued
high command, restores its images, refetches its query and its pages from the
page after the suspend point, and produces the same bits as an uninterrupted
run.

A suspended task must not starve. Its suspension timer starts at its first
suspension and keeps running across resumes that complete no page. When the
timer passes ``STARVE_LIMIT`` the task resumes ahead of the next queued high
command and completes ``STARVE_PAGES`` pages before it can be suspended again.
The timer is cleared only when those pages are complete. A high command accepted
during those pages lands its first key burst in a dedicated 256-byte buffer
outside the staging slots, so its first read still issues within the bound, and
its remaining page reads issue only after the guaranteed pages have been
fetched. This keeps the slots, which are allocated in fetch order and freed in
consumption order, from holding a page that cannot be consumed.

2.4 Split-K partitions
----------------------

A pass is cut into partitions of the descriptor's partition size, or of
``PART_DEFAULT`` pages (reset value 64) when the descriptor gives 0. Every
partition starts from fresh running state and is merged into the row's merge
bank at its end (section 4.6). Partitions depend only on the descriptor and the
CSR, never on scheduling, so results are reproducible.

The softmax unit restarts m and l at every partition end and forms the merge
terms of each row in the model's order (skip a row that saw no token, copy the
first partition that saw one, otherwise scale both to the larger maximum and
add), and merges the running sum L itself. The output array merges its
accumulators into the merge bank in place at each partition end, one
accumulator index per cycle over every row and lane, so a boundary stalls it
for four cycles. A pass of one partition skips the merge and drains the
accumulators directly, and finalize otherwise reads the bank. The bank has a
save and restore port of one accumulator index of one row per beat, which the
suspend store will use.

2.5 Append
----------

This section specifies the append writer, which is not built in this release.
With the append flag, the engine reads the T new key rows and T new value rows
from the append source, quantizes them for an FP8 cache, and writes them into
the cache at positions L - T to L - 1. For an FP8 cache each element is
multiplied by the inverse scale of the page it lands in (the first pair of
inverse scales for the page of position L - T, the second pair for the next
page, because eight tokens touch at most two pages), rounded to E4M3, and
saturated to 448 in magnitude with each saturation counted. The same rows are
written into the staging slots of their pages, and a per-beat patch mask drops
the memory beats of those rows, whichever arrives first. No page read waits for
the append's write responses, while the completion record does.

2.6 Errors
----------

Errors complete only the command concerned (section 3.5). A page fault or a
read error stops the pass at that page: the walker forwards every later job of
the command without translation, the fetch engine marks the command's
outstanding page bursts stale, and the staging buffer delivers the remaining
tokens of the pass as empty tokens so that every unit reaches the pass end in
step. Merge and finalize writes nothing for a failed pass. A write error does
not stop the command's other writes.

2.7 Reset
---------

Reset behaviour is specified in section 3.8. The engine has one clock domain,
so there is no partial reset.
