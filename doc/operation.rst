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

The running task is the most recently accepted normal command whose last page
has not yet been accumulated by the output array. When a high-class command is
accepted while a running task exists, the scheduler suspends the task at the
next page boundary. It stops emitting the task's jobs at once, asks the output
array for the suspend point (the cut) and emits one suspend marker job behind
the task's last job. The cut is the page whose values the output array is
accumulating, or the last page it finished when it is between pages. Jobs of
the task after the cut are stale. Every unit passes a stale job on without work
(the walker without translation, the fetch engine without reads), their beats
land and are dropped, and their staging units are freed at once. The high
command's first key burst is requested at acceptance from its first inline
page and issues from a tracker entry reserved for the high class.

The output array finishes the cut page. Merge and finalize then moves the
accumulators, the merge bank when the pass has merged a partition, and each
row's softmax state into the three-slot suspend store. Nothing is saved when no
page of the task had been accumulated, when the cut page ends a pass, or when
the store already holds the images of the same cut. The suspend ends when the
marker has reached the output array and the save is complete. Only the marker
and high-class jobs leave the scheduler until then.

High commands run one at a time in acceptance order and are never suspended.
The task resumes once the scheduler has emitted the last job of every queued
high command. Its reads then follow the high command's reads in job order on
each read port, while the two ports can each be a few bursts apart, so a
resumed task's first bursts on one port can issue before the high command's
last bursts on the other. A command that has already failed (page fault or read
error) is not suspended, because its remaining jobs issue no page reads. A high
command accepted while another high command is running or queued is served
after it. Its first key read keeps the bound once the earlier command's
first-key burst has landed and that burst's replay window has closed (section
3.7). The resumed task refetches the query of the pass it was in and restarts
from the page after the cut (from the
next pass when the cut page ended a pass, and from the first pass when nothing
had been accumulated). Its first job carries ``resume`` and the store slots of
its images, and the softmax unit and the output array restore the images when
that job reaches them. A resumed task produces the same bits as an
uninterrupted one, because partitions depend only on the descriptor and every
merge is done in the same order.

A suspend also leaves the completion record unchanged, errors included. An
error response on a page after the cut can return before the units have
registered the cut. The scheduler therefore drops the task's page aborts from
the suspend request until the marker has reached the output array, and the
walker and the fetch engine clear the task's error state when they see the cut
and drop its aborts while the cut is held. A page after the cut is read again
after the resume and fails then. The errors of the pages up to the cut travel in the task's own
streams, so at the marker the output array knows whether the task has failed.
A failed task resumes with its end job, which carries an error and reads
nothing. The first error of the open pass is saved with the task's images and
restored with them, so a value-block error before the cut is still reported
ahead of any later error. An append that fails while the task is suspended
also makes its first resumed job the end job.

A suspended task must not starve. Its timer starts at its first suspension,
keeps running across resumes, and is cleared once the task has completed
``STARVE_PAGES`` pages after a resume. When the timer passes ``STARVE_LIMIT``
cycles the task resumes ahead of the next queued high command, and it cannot be
suspended again until it has completed ``STARVE_PAGES`` pages after that resume
(one page when the register holds 0). A high command accepted during those pages
still has its first key burst issued at once into a dedicated 256-byte buffer
outside the staging slots. Its jobs follow the guaranteed pages, which keeps the
slots, allocated in fetch order and freed in consumption order, from holding a
page that cannot be consumed. ``STAT_PREEMPT`` counts suspends and
``STAT_RESUME`` counts resumes.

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
accumulators into the merge bank in place at each partition end through the
lanes' multiply-add adders, one accumulator index per cycle over every row and
lane, in cycles the value stream leaves free. A boundary holds the stream for
at most four cycles, and for none in BF16 when the value chunks arrive every
other cycle (section 5.7). A pass of one partition skips the merge and drains the
accumulators directly, and finalize otherwise reads the bank. A suspend saves
the bank through the drain stream and restores it through the restore port,
one accumulator index of one row per beat.

2.5 Append
----------

A descriptor with the append flag brings the step's new keys and values. Its
source holds T key rows and then T value rows of D BF16 elements at
``app_addr``, and the rows belong at positions L - T to L - 1 of the context,
which lie in one page or in two consecutive pages. The append writer reads the
source, quantizes each element for an FP8 cache, writes the rows into the cache
and keeps a copy in the staging buffer's append store, from which the command's
own attention reads the new tokens in every pass.

For an FP8 cache each element is multiplied by the inverse scale of the page it
lands in (``k_inv[0]`` and ``v_inv[0]`` for the page of position L - T,
``k_inv[1]`` and ``v_inv[1]`` for the next page), with the FP32 product rounded
to nearest even. The product is rounded to nearest even on the E4M3 grid. A
product beyond 448 in magnitude, or infinite, becomes 448 with its sign and is
counted as one saturation, and a zero keeps its sign. A NaN source element
becomes S.1111.111 with the element's sign, and a NaN that the product makes (a
NaN inverse scale, or an infinity times a zero) becomes 0x7F.
A BF16 cache takes the rows unchanged and never saturates. The count goes into
the completion record (word 2 and flag bit 1) and into ``STAT_SAT`` and
``STAT_SAT_ELEMS``.

The writer first translates the one or two pages of the new positions, from the
inline pages when the page is among the first four fetched and otherwise from
its block-table entry, which it reads itself. At the same time it reads the source in bursts
of up to 256 bytes. Each 64-byte source beat is quantized as it lands, written
into the append store and, when both pages were translated, written into the
cache as one single-beat burst (the 32 bytes of an FP8 beat with their strobes).
Every token of a page that lies at an appended position is read from the append
store instead of the staging slot, so it does not matter whether a page read of
the same bytes returns the old or the new contents, and no page read waits for
an append write. The completion record waits for every append write's B
response.

Each class has one append store, which a command holds from the start of its
append until its completion record is queued. The next append command of the
same class starts reading its source only then, and its appended tokens wait
for that read. The other pages of both commands are not held up.

The append's own errors come first in the command's status. A read error on a
source beat completes the command with a read error, and a read error on a
block-table line or an all-ones entry of a new position's page completes it
with a read error or a page fault. Such a command writes no output or LSE, its
passes stop as section 2.6 describes, and its record carries no flags and a
saturation count of 0. When a source beat fails, the rows whose source beats
had already arrived may have been written to the cache. Which of them were is
free, and software must treat the tail page rows as unknown. A failed
translation writes no cache row. SLVERR or DECERR on an append write reports a
write error, as for any other write of the command. An append that succeeds is
kept when a page, scale or query read of the same command fails. Every
appended row is written, and the record keeps the saturation count and flag
bit 1.

2.6 Errors
----------

Errors complete only the command concerned (section 3.5). A page fault or a
read error stops the pass at that page and every later pass of the command.
The walker forwards every later job of the command without translation, the
fetch engine marks stale the outstanding bursts of the failing page and of the
command's later pages, and the staging buffer delivers the remaining tokens of
the pass as empty tokens so that every unit reaches the pass end in step.
Bursts of earlier pages are still used. The value block of a pass's last page
can still be in flight when the first key block of the next pass fails, and
that pass then completes and writes its rows. Merge and finalize writes nothing for a failed pass. A write error does
not stop the command's other writes.

A scale read error, a failed append and a read error on a query row stop the
command in the same way. The staging buffer aborts the command when an error
response to a scale read of a page that is not stale returns, the append writer
aborts its command when the response that fails the append returns, and the
query loader aborts the command when a query beat fails. The scheduler ends the
command at its next job, and the walker and the fetch engine drop the jobs of
the command that have no staging units yet, so only the bursts of pages that
already hold staging units are still read. The append writer starts when the
scheduler accepts the command, so an append can fail while the command still
waits in the scheduler or while its first jobs wait behind another command's
jobs. The scheduler, the walker and the fetch engine keep such an abort from
the acceptance on, so those jobs are dropped as well, and a command that fails
before its first job reaches the fetch engine reads no page. A high command's
first key burst, read at acceptance, is then its only read of page data. A query abort applies to the failing
pass and later passes only, because jobs of the pass before may still wait in
the walker, and the dropped jobs carry a read error with the query's response
code. A pass still waiting for its appended tokens also ends with an error when
it reaches them.

2.7 Reset
---------

Reset behaviour is specified in section 3.8. The engine has one clock domain,
so there is no partial reset.
