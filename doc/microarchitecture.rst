..
   ===========================================================================
   microarchitecture.rst
   Units, internal streams and their ordering rules
   ===========================================================================

5. Microarchitecture
====================

The top level, ``ew_top``, instances eleven units and the append writer. Every internal stream is a
valid and ready handshake carrying one of the structs of ``ew_pkg``, and every
stream is in page-job order. A page job travels with its data, so no unit keeps
a side table of another unit's position. The stream types and their producers
are listed below.

===================  ===================  ==================  =====================
stream               type                 producer            consumer
===================  ===================  ==================  =====================
command              ``ew_cmd_t``         command processor   scheduler
pass                 ``ew_pass_t``        scheduler           query loader
page job             ``ew_job_t``         scheduler           block-table walker
translated job       ``ew_job_t``         block-table walker  KV fetch engine
staging page         ``ew_stage_page_t``  KV fetch engine     KV staging buffer
key chunk            ``ew_kchunk_t``      KV staging buffer   score array
value chunk          ``ew_vchunk_t``      KV staging buffer   output array
score                ``ew_score_t``       score array         online softmax
probability          ``ew_prob_t``        online softmax      output array
row state            ``ew_rowstate_t``    online softmax      merge and finalize
drain                ``ew_drain_t``       output array        merge and finalize
write request        ``ew_wr_req_t``      merge and finalize  write path
done                 ``ew_done_t``        write path          command processor
record               ``ew_rec_t``         command processor   write path
append write         ``ew_wr_req_t``      append writer       write path
append store write   ``ew_app_wr_t``      append writer       KV staging buffer
append store ready   ``ew_app_ready_t``   append writer       KV staging buffer
===================  ===================  ==================  =====================

5.1 Command slots
-----------------

The command processor gives each accepted command one of four command slots
(``EW_CMD_W`` bits) and keeps the slot's tag. Every job, pass and write request
names its slot. The slot is freed when the completion record's B response
returns. A descriptor that fails validation takes no slot. Its record is queued
directly.

The normal ring may hold at most three slots, so one is always left for the
high class, and each ring has at most one descriptor read in flight. The high
ring's read is chosen first, its landed descriptor is checked first, and a
queued high command is offered to the scheduler ahead of the normal queue even
while a normal command runs. An offered normal command is replaced by a high
command that is queued behind it. The command processor also passes
``STARVE_LIMIT`` and ``STARVE_PAGES`` to the scheduler.

5.2 Scheduler
-------------

The scheduler cuts one command at a time into passes and page jobs. For each
pass of up to eight rows it first emits a pass request to the query loader,
then one page job per page from the first fetched page to the last, then moves
to the next pass. The first four jobs of every pass carry the descriptor's
inline physical pages with ``ppage_ok`` set. The first job of a command has
``cmd_first`` set, the last job of a pass ``pass_last``, and the last job of the
command ``cmd_last``. The job's ``o_addr`` and ``lse_addr`` are already offset
to the pass's first row (``o_addr + 2 x 8p x D`` and ``lse_addr + 32p``). The
row's query token and head are stepped by counters across passes.

A pass is cut into partitions of P pages counted from its first fetched page,
where P is the descriptor's partition size after the command check has put
``PART_DEFAULT`` in place of 0 (a P of 0 left by a ``PART_DEFAULT`` of 0 makes
the pass one partition). ``part`` numbers the partitions of the pass, and
``part_first`` and ``part_last`` mark each partition's first and last page.

A normal command is accepted only when the scheduler is idle, no high command
waits and no task is suspended. Its first job is valid two cycles after the
handshake. A high command is accepted whenever the one-entry high register is
empty and the previous first-key request has been taken, even while a normal
command is being cut into jobs. At acceptance the scheduler presents the
first-key request (``ew_hoist_t``) with the address
``k_base + (inline_page[0] << page_shift)``. The high command is loaded into
the job sequencer once the sequencer is free, so high commands run one at a
time in acceptance order. Pass request p is presented no later than pass p's
first job, and jobs do not wait for the pass request to be taken. The row
counters step one row per cycle, so a pass of fewer than eight pages can delay
the next pass request by up to eight cycles.

When ``abort_i`` or ``app_abort_i`` names the running command, the scheduler
turns the command's next job into its end job (``pass_last``, ``part_last`` and
``cmd_last`` set, ``ppage_ok`` clear). When the abort falls between passes, the
next pass request is still sent and is followed by the end job, so every pass
request is matched by a pass end downstream. An abort naming another slot is
ignored, except that an abort of a suspended task is kept and makes its first
resumed job the end job. ``abort_i`` carries the page aborts of the walker, the
fetch engine and the staging buffer's scale reads and the query loader's query
aborts, and ``app_abort_i`` the append writer's abort at its first failure and
its failed ``app_ready``. The append writer starts at the command's
acceptance, so an abort can name the high command waiting in the one-entry
high register. That abort is kept, and the command's first job is then its
end job, which carries read error with detail 0 as an aborted resume does.

5.2.1 Suspend and resume
~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler keeps a record of the running task: its descriptor, whether it is
live (cleared by ``page_done_i`` for its ``cmd_last`` page), aborted or
suspended. A waiting high command suspends a live task that is not aborted,
not already suspended and not inside its guaranteed pages. The suspend follows
the steps below.

#. ``susp_req_o`` pulses with ``susp_cmd_o`` two cycles after the high
   command's acceptance. No job of the task is emitted from the cycle before.
#. The marker job is emitted next (``susp`` set, the task's slot, its open pass
   with ``pass_last`` set when that pass is open, otherwise its last pass).
#. The high command is loaded and its jobs follow the marker.
#. The cut is taken from ``cut_i`` while it is valid. ``cut_clear_o`` pulses
   once ``marker_done_i`` and ``save_done_i`` have been seen. ``save_done_i`` is
   not awaited when the cut has ``none``, ``kept``, ``pass_last`` or
   ``cmd_last`` set. The slots reported with ``save_done_i`` are kept for the
   resume, and a ``kept`` cut leaves the slots of the earlier save in place.

A page abort of the task between the cycle of the suspend decision and the
marker's arrival at the output array (``marker_done_i``) is dropped, because it
may come from a page after the cut. With ``marker_done_i`` the output array
reports on ``marker_fail_i`` whether a page of the task up to the cut carried an
error, and that sets the task's abort. Aborts from ``app_abort_i`` are never
dropped. An aborted task resumes with its end job, which carries read error
with detail 0, because the walker and the fetch engine keep no abort of a
suspended task across its cut. That error is never the first of the pass, since
the failing page or the restored pass error comes ahead of it.

A task whose cut has ``cmd_last`` set is complete and is not resumed. Otherwise
the task is reloaded from its saved descriptor when the cut is cleared, the
sequencer is idle, and no high command waits in the scheduler or is offered by
the command processor. The resume point is formed from the cut as the table
below gives.

==========================  ================  ================  =====================
cut                         pass              first page        partition
==========================  ================  ================  =====================
``none``                    0                 first fetched     0
``pass_last``               ``pass + 1``      first fetched     0
``part_last``               ``pass``          ``lpage + 1``     ``part + 1``
other                       ``pass``          ``lpage + 1``     ``part``
==========================  ================  ================  =====================

Earlier passes are skipped at the pace of the row counters (nine cycles each),
with the pass addresses stepped as for an emitted pass, and the page index within the
partition is ``lpage + 1 - first - part x P`` from a product formed while the
task is suspended. The resumed pass is requested again, and its first job has
``resume`` set, ``cmd_first`` clear, ``susp_slot``, and ``susp_bank`` with
``susp_bank_slot`` when a bank image was saved.

The starvation timer counts cycles from the task's first suspension and is
cleared when ``page_done_i`` has reported ``STARVE_PAGES`` pages of the task
since its last resume, or when the task ends. While the timer exceeds
``STARVE_LIMIT`` the task resumes even with a high command waiting, and a task
that is running with an expired timer cannot be suspended. A waiting high
command then holds the task's jobs after ``STARVE_PAGES`` jobs since the
resume, and the suspend follows once those pages are complete. A
``STARVE_PAGES`` of 0 is taken as 1, so a task resumed by its timer always
completes a page before it can be suspended again. ``stat_preempt_o`` pulses for
every suspend and ``stat_resume_o`` for every resume.

5.3 Block-table walker
----------------------

The walker passes jobs with ``ppage_ok`` unchanged, one per cycle. For other
jobs it reads entry ``lpage`` of the table at ``bt_base + 4 x lpage`` from an
8-line cache of 16 entries (one 64-byte line each). A miss reads the line
through the fetch engine and holds the stream until the line lands, so order is
kept. When the first job of a command arrives, every line is invalidated and
fills still in flight are dropped when they land (they carry a generation
number in their tag). At that point the walker reads the line that holds the
first non-inline page, and as translation enters line n it reads lines n + 1
and n + 2 when they lie within the pass (``lpage_end``).

The cache is direct-mapped by line number modulo the line count, and each
line has at most one fill outstanding. A line whose fill was dropped is filled
again only after that fill lands. Every pass's first job starts the reads from
the line of its fifth page, and the read-ahead moves back to the line of the
job being translated when that line was passed over while its cache slot was
busy. The walker adds two cycles of latency.

A job that ``ew_pkg::job_stale`` marks against ``cut_i`` (a job after the cut,
or the suspend marker) is forwarded unchanged, with no line read, no fault and
no change to the read-ahead. A ``resume`` job is treated like the first job of a
command for the cache (every line invalid) but keeps any error the slot has
taken. Its read-ahead starts at its own line when it is past the inline pages. A
stale job, a stale ``cmd_last`` job included, leaves the slot's open state
unchanged. While a cut without ``cmd_last`` is held, the slot's error is cleared
and aborts of the slot are dropped. A job translated in the few cycles before
the cut is registered can still fault. Its page is after the cut, so the fault
is forgotten and the page faults again after the resume. An abort taken after
the cut is cleared marks the resumed jobs.

An all-ones entry, or an error response on the line read, makes the job a
fault: ``err`` is set to page fault (detail: the logical page) or read error
(detail: the response code), ``ppage_ok`` stays clear, and the walker pulses
``abort_o`` for the slot. Every later job of the same command up to its
``cmd_last`` is forwarded with the same error and no translation. The walker
does the same for a slot named by ``abort_i``, from pass ``abort_pass_i`` on,
with read error and detail ``abort_resp_i``. ``abort_i`` carries the aborts of
the fetch engine, the staging buffer's scale reads and the append writer with
pass 0 and detail 0, and the query loader's aborts with the failing pass and
its response code. A job of an earlier pass is translated as if there were no
abort, and an abort from an earlier pass replaces the one held. The walker and
the fetch engine take ``accept_i``, one bit per slot, pulsed in the cycle of
the scheduler's command handshake. From that pulse to the command's first job
an abort of the slot is kept as for an open command, because the first job can
wait behind other commands' jobs for longer than an append or query read takes
to fail. An abort of a slot that is neither open nor accepted comes from the
slot's previous command after its last job and is dropped. One job already
presented on ``job_o`` may leave unmarked, and the fetch engine's own
per-command state covers it. Every job with an error leaves the
walker with ``ppage_ok`` clear.

5.4 KV fetch engine
-------------------

For each translated job without an error, the fetch engine reads the page's key
block from ``k_base + (ppage << page_shift)`` and its value block from
``v_base + (ppage << page_shift)``. A block is ``16 x D x 2`` bytes at BF16,
read as INCR bursts of four 64-byte beats. Key blocks run one page ahead of
value blocks (K0, K1, V0, K2, V1, ...). When no next job is waiting, or the
next job waits for staging units, the value block of the current page is
issued without waiting.

Each burst goes to the read port selected by bit 8 of its address, so a port
writes only its own half of the staging banks. A burst issues only when its port
has a free tracker entry and its block has staging space. Staging space is a
ring of 256-byte units per side, allocated in fetch order when a block's first
burst issues and freed in consumption order by ``stage_free`` pulses from the
staging buffer. Each port issues at most one AR per cycle. ARID is the tracker
entry index.

The tracker entries of a port are shared by three classes. The normal class
(normal page data and every client read) may hold ``trk_normal`` entries. High
page data may take any free entry. Page data and client reads together leave
one entry free at all times, and only the first key read of a high command
(below) may take it. Client reads are counted in the normal class, so they
never hold a reserved entry.

An entry holds the burst's class, its landing place (side, unit and beat
count), the running response, the stale and drop marks, and the command, pass
and page that the marks are tested against. A client read keeps its client
number and tag in the page field, which only page data uses. At most two pages
fail in one cycle, one per port, so every entry compares its position with the
failing page of the port that the fetch engine chose for its command.

Client reads (descriptors, block-table lines, query rows) win over page data at
the port their address selects. A client response is delivered on the port it
returned on (``cl_rsp_valid[client][port]``). A client must accept every beat
in the cycle it is presented, since the port cannot hold a beat after its R
handshake.

Both blocks' staging units are reserved when a job is taken, and its staging
page record, naming the key and value units, goes to the staging buffer in job
order at once, ahead of the page's first AR. Units are reserved for the whole
block even when some of its bursts are skipped as appended rows (below). A
value block issues right after
the next page's key block, or as soon as no key block can issue and both
managers' block queues are empty. Because every block is an even number of
units and ``k_base`` and ``v_base`` are 512-byte aligned, a unit's parity equals
bit 8 of its address, so each manager writes only its own half of the banks. A job with an
error produces a staging page record with ``unit_count = 0`` and issues nothing. An
error response on a page burst is reported with its ``stage_done`` record, and
the fetch engine pulses ``abort_o`` for the command. The planner then gives no
staging units to a later job of the command and records it with read error and
the burst's response code. ``drop_i`` does the same for the aborts of the
staging buffer's scale reads, the append writer and the query loader, for jobs
of pass ``drop_pass_i`` and later passes, with detail ``drop_resp_i``. Blocks
already given units are still read, and only a page burst error marks them
stale. A page burst error carries the pass and page of its burst, and only the
bursts of that page and of later pages of the command (by pass, then page) are
marked, so the value block of a previous pass's last page is still used when
the next pass's first key block fails. When both ports report an error of one
command in the same cycle, the earlier page marks the bursts and gives the
code. The planner keeps both kinds of abort from the command's ``accept_i``
pulse on, so a job that waited behind another command's jobs is dropped as
well.

A job with ``app_here`` set names its appended tokens ``app_tok`` to ``tok_hi``.
Its blocks skip the bursts ``skip_lo`` to ``skip_hi - 1`` (units of the block),
where ``skip_lo`` is the appended tokens' first byte rounded up to 256 bytes and
``skip_hi`` their end rounded down, both formed by ``app_skip_lo`` and
``app_skip_hi`` of ``ew_kv_fetch_pkg`` and carried in the block. Each port's
burst generator steps through its own units of the block (every second unit,
starting at the port number) and jumps over the skipped range, so a block may
issue no burst at all on a port. No ``stage_done`` is sent for a skipped unit,
and the staging buffer forms the same range from the job (section 5.5).

5.4.1 Suspend cut
~~~~~~~~~~~~~~~~~

While ``cut_i.valid`` is set, a job for which ``job_stale(cut_i, job)`` holds,
and the suspend marker, reserves no units and issues no read. Its staging page
record still goes to the staging buffer in job order, with ``unit_count = 0``
and the job unchanged. A stale page whose key block had already gone out keeps
the units it reserved, and the staging buffer frees them. A stale job or the
marker leaves the command's abort state unchanged. While a cut without
``cmd_last`` is held, the slot's abort state is cleared and its aborts do not
set it, because an abort raised just before the cut may come from a page after
the cut. The bursts that an abort drops are dropped as before.

Page data of a stale page is marked for drop wherever it is held. The marks take
effect in the first cycle the cut is seen, which is never later than the cycle
in which the staging buffer releases the page's units, and they stay set after
the cut is cleared. The places and their effect are listed below.

=========================  ===================================================
place                      effect of the drop mark
=========================  ===================================================
waiting value block        the block goes to the managers and is discarded
manager block queue        the block is discarded by the burst generator
burst generator            the rest of the block is discarded with no AR
tracker entry              beats and the done record are discarded, no abort
=========================  ===================================================

An AR already presented stays presented until it is taken, and its entry is
marked like any other. A dropped burst's entry is freed by its last beat, so a
beat of a dropped burst can never land in a unit that has been given to
another page. Dropped bursts are never reported as errors.

5.4.2 First key read
~~~~~~~~~~~~~~~~~~~~

The first key burst of a high command is read ahead of its page job. The
request is accepted whenever the read-ahead buffer is empty. The ports that
the cut and the request add to the fetch engine are listed below.

=================  =========  ==============  ==================================
port               direction  type            meaning
=================  =========  ==============  ==================================
``cut_i``          in         ``ew_cut_t``    suspend cut from the output array
``hoist_valid_i``  in         1               first key request
``hoist_ready_o``  out        1               request taken
``hoist_i``        in         ``ew_hoist_t``  command slot and burst address
=================  =========  ==============  ==================================

The address must be the first burst of a key block, so it is 512-byte aligned
and the burst goes to port 0. The burst is issued ahead of every other read of
port 0 from the spare tracker entry, and its four beats land in a 256-byte
buffer outside the staging banks. When the command's first job (``cmd_first``
and ``high``) reaches allocation with the same slot and key block address, the
key block's first burst is skipped by port 0's generator and the buffer is
bound to the block's first unit. Once the burst has landed and the buffer is
bound, it is replayed into that unit as four stage writes and one done record
through port 0's landing register, one beat per cycle. Port 0 holds
``RREADY`` low in those four cycles, so the replay never waits for a gap in the
R beats and never meets one in the landing register. The replay starts two
cycles after the last beat's R handshake or one cycle after the binding,
whichever is later (section 3.7), and the buffer is free in the cycle after the
replay. The done record carries the burst's response, and an error response
aborts the command as on any page burst. A first job whose key block skips its
first burst as appended rows does not need the buffer, so the request is
dropped. A replay of a command aborted before it is replayed writes no
data and reports a stale done. Only an abort of the command whose burst the
buffer holds marks it, so a request kept in the cycle in which the previous
replay's error aborts that replay's command starts unmarked.

The buffer is released after its replay. A request whose first job needs no
read or has a different address is dropped when the burst has landed, and the
job reads all its bursts. A request that arrives after its command's first job
has gone by is taken and dropped at once with no read, so a late request never
holds the buffer. The dropped state is kept per slot until the next request for
that slot, so a slot's high command must always send its request. With
``arready`` high, the AR handshake of the burst follows the acceptance of the
request by 2 cycles, and by at most 5 cycles with ``arready`` low 30% of the
time, while a normal command holds its full share of entries (``make test``,
tests ``unit_kv_fetch_preempt1`` and ``unit_kv_fetch_prand*``). The 2-cycle
bound with ``arready`` high is also proved unbounded on the small build by the
``ew_kv_hoist`` formal proof of the fetch engine.

5.5 KV staging buffer
---------------------

Each side holds 32 KB in 16 banks of 2 KB (``ew_sram_1p``, one
``fakeram7_64x256`` each). Byte offset ``o`` of a side lies in bank
``{o[8], o[7:5]}`` at word ``o[14:9]``, so bit 8 of the offset (which equals bit
8 of the memory address) selects the half of the banks written by one port, and
two beats landing in one cycle never meet in a bank. A landed beat is written at
once unless it meets the chunk read issued in the same cycle. Such a beat is
held for one cycle and written in the next, when it wins its banks, and a done
record that came with it is held with it, so its token never becomes ready
before its data is written. The held beat's place is kept per port and its
data in one landing register per half of the banks, which loads the beat
landing in its half in every cycle. Two beats landing together are in
different halves, so a bank selects its write data only between its half's
landing beat and held beat. A chunk
read that meets a held beat retries the next cycle. A held beat and a new beat
of the same port are written together when they use different banks,
otherwise the new beat is held in turn. Without the register the chunk read
lost every other cycle while both ports landed on its side, so the value
stream fell behind the ports in the last pages of a pass. A held beat of a
page released by a cut is still written into its freed units, which no other
page can have been given in that cycle, and its done record is masked as any
done that names a released unit.

Tokens are delivered in page order and token order. A token's key chunks go to
the score array once every burst covering the token has finished and every
earlier token has been delivered. A unit that the fetch engine skips as
appended rows (section 5.4) never gets a done record and counts as finished,
so a token held wholly in skipped units waits only for the append store. Every
burst that is read holds a token that is not appended, and that token waits for
it, so every read burst has landed before its block is freed. Value chunks go to the output array the same
way, independently of the keys. A token is ``D x 2`` bytes and is delivered as
``D / 64`` chunks of 128 bytes (``chunk`` 0 first, ``tok_end`` on the last). The
key chunk carries the token's largest key exponent field, formed from the beats
as they land. A page record with ``unit_count = 0``, or a page whose bursts returned
an error, is delivered as 16 tokens with ``nodata`` set, zero data and the job's
``err`` filled in. A block's units are freed when its last chunk has been read.

The staging buffer keeps 32 page records. A record holds in flops only the
fields that place and qualify the page's chunks: the key and value units, the
unit count, the shape, the command slot, pass, page and class for the cut, the
error state and the append range (56 bits). The page job, which goes out with
every chunk, is written into one register file per side (``ew_rf_1r1w``, ten
``fakeregfile_32x46`` macros) and read in every cycle at the side's next retire
pointer. A record is written at least three cycles before its first chunk goes
out, and its entry is written again only after both sides have retired it.

The largest exponent of each key beat (the BF16 exponent and the FP8 code) is
written as the beat lands into one register file per half of the key banks
(``fakeregfile_64x64``), at the word of its 256-byte unit and the column of its
beat. The FP8 code is formed once per beat from the largest exponent field,
any NaN and the OR of the mantissas, which decides only when every exponent
field is 0. A token lies within one row of eight beats, so its words are read at
once when its first chunk read issues, and the token's maximum is formed in
the read stage. A unit is read only after its done record, which comes with
or after its last beat, and is written again only after it is freed, so no
word is read in the cycle it is written.

The staging buffer takes the cut on its own ``cut_i`` port. A stale page
(``job_stale(cut_i, job)``) or the suspend marker holds no slot.
When such a record reaches a side's issue stage, the side delivers one token
for it with ``nodata`` set, ``tok = 15``, ``chunk = D / 64 - 1``, ``tok_end``
set, zero data and the job unchanged, and releases the page's units without
waiting for their data. A token whose first chunk was already delivered is
completed first, and a page whose 16 tokens were all delivered on a side gets
nothing more on that side. The units are freed when the single token is taken,
so frees stay in ring order behind the live pages ahead. A done record that was
already on its way when the cut came and that names a unit released in the
same cycle is ignored. Every FP8 page record pushed into the staging buffer
queues one read of the 64-byte line that holds the page's scale entry, in a
queue of four requests ahead of the fetch engine's scale client, and a page
record is not taken while that queue is full or while the record slot's
earlier scale read is out. FP8 scale reads of stale pages are not waited for. Their
responses are still accepted, and a page record slot is not reused until its
scale read has returned. An error response to a scale read of a page that is
not stale pulses ``scale_abort_o`` for the page's command one cycle later, which
the scheduler, the walker and the fetch engine take as a page abort.

5.6 Query loader and score array
--------------------------------

The query loader holds two query buffers. For each pass request it reads the
pass's rows (``rows x D x 2`` bytes from ``q_addr``) and stores them as read, in
BF16. For each row it records the exponent bound ``Eq`` and the nonfinite flag
of section 4.2, and for the pass the softmax scale c and the mask parameters.
The buffer becomes current (``q_valid``) when complete. The score array selects
one 64-element chunk of all eight rows with ``q_chunk_sel`` and reads the page's
mask bits by presenting ``mask_lpage``. Both are combinational reads of the
current buffer. The score array pulses ``q_release`` after it has read the
query for the last chunk of a job with ``pass_last``. Rows beyond ``rows`` are
masked for every token.

The buffers are flops, 2 x 8 rows x 256 elements x 16 bits (65,536 bits). The
current buffer is read at 8,192 bits a cycle while the other one takes up to
two 512-bit beats a cycle. The platform's macro (``fakeram7_64x256``) has one
port and 256-bit words, so an SRAM store would need 32 macros per buffer for
the read width alone and a separate set for the buffer being filled. The 64
macros would take about 97,100 um2 (1,517.4 um2 each) and hold 16 times the
data, while the whole loader in flops takes 59,671.3 um2, of which its
67,897 flops take 24,700 um2 (section 6.5.2). The register file macros are
1R1W, but their read data follows the address by a cycle, and stage 0 of the
score array reads the chunk in the cycle it selects it. The store is therefore
kept in flops.

A query burst returns on the port that bit 8 of its address selects, so the
bursts of a pass alternate between the ports from the port of ``q_addr``. Each
row of a buffer is held as two halves of four beats, one half per port, and a
beat is written at its row, in its own port's half, at its beat number within
the burst. Every store word therefore has one write source. The word select
of each beat is decoded when the beat arrives and registered with its data.
A 64-element chunk is two beats of one burst, so the chunk read picks one of
eight words per row (two buffers, two halves and two chunk positions).

The query loader's read tags are ``{3'b000, buffer, burst[3:0]}``, and a beat's
index within the pass is ``{burst, beat}``. A pass is accepted once the previous
pass's reads have all issued, its eight-cycle row setup is done and the next
buffer is free. The first read issues one cycle after acceptance. A landed beat
is written into its buffer one cycle after it arrives, its largest exponent
field and nonfinite flag are folded into the row's bound a cycle later, and the
buffer becomes current four cycles after its last beat lands. The first error
response sets the buffer's error, and the buffer still becomes current so that
the pass reaches its end. Every error response also pulses ``abort_o`` for the
pass's command one cycle after the beat arrives, with the pass in
``abort_pass_o`` and the response code in ``abort_resp_o``. The scheduler takes
it as a page abort, so no later pass of the command is requested, and the
walker and the fetch engine drop the jobs of that pass and later passes that
have no staging units yet. A buffer whose pass a
suspend cut has placed after the suspend point (``cut_i``) aborts nothing,
because that pass is read again after the resume and fails then.

The score array takes one key chunk per cycle and emits one ``ew_score_t`` per
token after its last chunk, following section 4.3. Its stages are listed
below. Each stage is the logic behind the named registers.

=====  =====================================================================
stage  work
=====  =====================================================================
0      input slice, query chunk and mask reads, query match and release
1      8 x 8 significand products, alignment to ``E = Eq + Ek`` with 22
       fraction bits, negative terms as ones' complements, first 4:2 level
       (64 vectors to 32), partial products of ``c x ks``
2      count of negative terms added back, 4:2 levels to two vectors,
       accumulation over the token's chunks, ``c x ks`` summed to 48 bits
3      carry-save accumulator, ``cs`` rounded to 32 bits and signed
4      exact 47-bit sum ``S`` and ``cs``, six 16 x 16 pieces of ``cs x S``,
       the shift plan of each row
5      carry-save sum of the pieces and one carry-propagate add to the
       79-bit product
6      truncating shift onto the 16.32 grid with saturation, into the score
       FIFO
=====  =====================================================================

The combined scale is formed in stages 1 to 3 from the c of the current query
buffer and the K scale that travels with the chunk, and it is taken with the
token's last chunk. Every chunk of a page carries the same K scale, so every
token of the page sees the same ``cs``, and one 24 x 24 multiplier serves all
eight rows. A BF16 page multiplies c by 1.0, which leaves it exact. A key chunk
reaches the score FIFO eight cycles after it is taken, with BF16 and FP8 keys
alike, and eight FIFO entries keep an always-ready consumer at one score per
cycle.

The array ORs the query buffer's error into the job's ``err`` when the job has
none. A row's ``vis`` is its mask bit for rows below ``rows`` and tokens with
data, and 0 otherwise. Its ``nonfinite`` flag is set, for rows below ``rows``,
when the row's query, any key element of the token, c, or the K scale of an
FP8 page is a NaN or an infinity. A nonfinite c or K scale gives the token a
zero scale, so its scores are 0. The score array raises ``q_release`` as the last chunk of a pass
enters its first stage, so the next buffer is current without a bubble.

While a cut is held (section 5.9), the score array passes chunks of stale jobs
on without waiting for their query, because a stale page's pass may already have
been released. The chunk that releases a query still waits for it. Every last
chunk of a job with ``pass_last`` releases the query, stale or not and the
marker included, so every pass request is matched by exactly one release. The
closing token of a stale page may follow part of a token, and its score is
dropped by the softmax unit.

5.7 Online softmax, output array, merge and finalize
----------------------------------------------------

The softmax unit collects a page's 16 scores per row into one half of a
ping-pong buffer, then updates ``m``, emits one ``ew_prob_t`` per token of the
page (``rescale`` set on every token, taken from the page) and updates ``l``.
After the last page of a pass it emits one ``ew_rowstate_t``.

``ew_softmax`` contains only the connections of three submodules, which share
the page record and merge term types of ``ew_softmax_pkg``. They are
synthesized inside ``ew_softmax``, and only the exp2 rows, the sum rows and the
FP8 V scale rows are leaves with timing models. The submodules are listed below.

====================  ==============================================================
module                contents
====================  ==============================================================
``ew_softmax_write``  score intake and stale score drop, the ping-pong page score
                      buffer, page maximum, running maximum m and the page records,
                      partition merge terms and bank maximum, the restore of m and
                      the bank terms
``ew_softmax_read``   read position and buffer halves, token issue, marker and fill
                      slots, eight ``ew_softmax_exp2`` rows, output fields, the FP8
                      V scale stages (``ew_fp8_vscale``)
``ew_softmax_row``    sum fills, eight ``ew_softmax_sum`` rows, the row state at each
                      page end, the save, the row state FIFO and its room count
====================  ==============================================================

**Row sum.** Each ``ew_softmax_sum`` row takes its token (valid, index and
p24) into a register at its input, so its first tree adder starts from that
register, and it hands the sums out from its own running sum and bank
registers (``run_sum_o`` and ``bank_sum_o``). Its partition end flag
(``part_end_o``) is also a register, asserted in the cycle of the last add of
the partition. The row state FIFO is written in that cycle with every field
but l, and l follows from the bank register one cycle later into a store of
its own beside the FIFO, from which a row state at the FIFO's head in that
cycle reads it directly. The schedule for a page whose last token reaches the
sum in cycle t is listed below.

=====  ==============================================================
cycle  row sum
=====  ==============================================================
t      last token taken into the input register
t + 1  tree level 1
t + 2  tree level 2
t + 3  tree level 3
t + 4  tree level 4 (page sum), running sum rescaled
t + 5  running sum add, ``part_end_o`` at a partition end without merge
t + 6  row state at the FIFO's head, bank and partition sums rescaled
t + 7  bank merge add, ``part_end_o`` at a partition end with merge
t + 8  row state at the FIFO's head after a merge, page record for the save
=====  ==============================================================

The input register costs the row state and the save one cycle and the
probability stream none. The row state and the probability stream are not
ordered against each other, so a pass's row state can leave ahead of its last
probabilities when FP8 pages or backpressure hold them. A cut can then make the
pass's last page stale after its row state has left the sum, for example a kept
cut of a resumed task whose output array is still short of that page's last
token. The row state is then withdrawn with the page. The FIFO marks an entry
whose page the cut makes stale and drops it at the head, and merge and finalize
drops a loaded row state of a stale page before its first drain beat. A cut
with ``none`` set withdraws nothing, because it can follow a command's last
page by a cycle or two.

The output array pairs each probability with the value chunks of the same token
of the same page and accumulates (section 4.5). After the last token of a job
with ``pass_last`` it drains the pass: for each row 0 to 7 and each accumulator
0 to 3, one ``ew_drain_t`` of 64 wide accumulator images (``ew_wacc_t``), with
``last`` on the final beat. An accumulator is set fresh at its first touch in a
partition, so the drain does not clear it. A pass without a merge starts its
drain in the cycle after its last value chunk, because the last four chunks go
to accumulators 0 to 3 in the order the drain reads them.

**Lane datapath.** Each row and lane holds one multiply-add cell
(``ew_out_mac``) with its four accumulators and one bank cell (``ew_out_bank``)
with the four merge bank entries and their read register. The multiply-add
cell's adder serves both the value stream and the partition merge, and the bank
cell has no adder. In a cycle the array loads its operation register with at
most one operation, either one value chunk (a value operation) or one
accumulator index of a merge (a merge operation), and the operation passes
through the stages below.

=====  ==========================================  ==========================================
stage  value operation                             merge operation
=====  ==========================================  ==========================================
1      read accumulator a and rescale it at the    read accumulator a and lower it by
       page's first visit, exact 32 x 8 product    ``part_shift``, take bank entry a from the
       of pv and v, exponent difference, ``big``   bank cell's read register, exponent
       and zero flags of both terms                difference, ``big`` and zero flags of
                                                   both terms
2      both terms onto the common exponent,        both terms onto the common exponent,
       shifts rounded to nearest even, a           shifts floored
       negative product inverted with a carry
3      add, write accumulator a                    add, write bank entry a
=====  ==========================================  ==========================================

The adder's operands and rules for each kind of operation are listed below.

==============  ====================================  ====================================
item            value operation                       merge operation
==============  ====================================  ====================================
first operand   accumulator a, rescaled by g at the   accumulator a, lowered by
                page's first visit, fresh at the      ``part_shift``
                partition's first visit
second operand  ``sign x B`` with LSB weight ep       bank entry a, lowered by
                                                      ``bank_shift``
shift rounding  nearest, ties to even                 floor
carry operand   rounding of both terms                0
exponent rule   section 4.5                           wide add, section 4.6
result          accumulator a                         bank entry a of each row with
                                                      ``part_seen``
==============  ====================================  ====================================

The alignment takes the ``big`` and zero flags of both operands. A product is
never big and a zero product skips the add, so value operations keep the rule of
section 4.5. A merge operation floors both shifts and adds no carry, which forms
the wide add of section 4.6 bit for bit, NaN flags and zero operands included.
A NaN operand does not take the skip path of a value operation. Its ``man`` and
``exp`` are added as for a finite one and the NaN flags are ORed, as section 4.6
requires. A row whose bank has seen no token copies instead. Its merge
operation takes the skip path, which passes accumulator a to the bank unchanged,
and the array loads a shift of 0 for it whatever ``part_shift`` holds, so the
copy is the accumulator before any lowering. The softmax unit sets
``part_shift`` to 0 for such a row in any case. A row with ``part_seen`` clear
writes nothing.

The shift in the operation register has 13 bits. A value operation loads g, or
4096 for g = 255, and a merge operation loads the row's ``part_shift``, which
the softmax unit limits to 4096. A lowering by 4096 clears every accumulator
that is not NaN, because no exponent exceeds 2047, so one lowering serves both
rules. ``bank_shift`` also has 13 bits and the same limit, and the lowered
exponent is formed in 14 bits, which hold -2048 - 4096 without wrapping. The
assertion ``a_merge_shift`` checks both limits at every boundary. The bank cell
lowers entry a by ``bank_shift`` in front of its read register with
``scale()`` of section 4.6, which leaves a NaN entry unchanged and clears an
entry whose ``exp - bank_shift`` is below -2048. The register is loaded in
every cycle from the entry of the next merge operation, so it holds entry a in
the cycle after merge operation a issues. The entries are written by stage 3
and by a restore. The drain and the save read them through a port of their
own, without the lowering, so a drain beat carries the entry as stage 3 wrote
it, whatever merge terms are still held.

**Partition merge.** With the last value chunk of a partition (a job with
``part_last`` or ``pass_last``) the array registers each row's merge terms
(``part_seen``, ``bank_seen``, ``bank_shift`` and ``part_shift``), which come
with the probability. It then issues four merge operations, for accumulators 0
to 3 in that order, one in every cycle in which no value chunk is taken,
starting in the cycle after the last chunk. A value chunk is held while the
next merge operation's accumulator index is at most the chunk's, and the merge
operation issues in its place. Once a merge operation has held a chunk, the
remaining merge operations of the boundary issue in consecutive cycles and every
chunk waits for them, so a stream with a chunk in every cycle (FP8) stops once
per boundary, for four cycles. With the interleaved order the FP8 4,096-token
command at D = 128 took 8,908 cycles against 8,890 (``top_fp8_meas_4k_d128``),
a difference whose cause was not traced. At a pass end every chunk is held until the
drain is done. The first partition of a pass that is also its last skips the
merge, and the drain reads the accumulators.

The last four chunks of every page go to accumulators 0 to 3 in that order, and
so do the first four, for every head dimension (section 4.5).

=====  ===================================  ===================================
D      last four chunks of a page           first four chunks of a page
=====  ===================================  ===================================
256    token 15, chunks 0 to 3              token 0, chunks 0 to 3
128    tokens 14 and 15, chunks 0 and 1     tokens 0 and 1, chunks 0 and 1
64     tokens 12 to 15                      tokens 0 to 3
=====  ===================================  ===================================

The merge operation for accumulator a therefore issues at least four cycles
after the last value operation on it and reads the accumulator after that
operation's write. The next partition's first value operation on accumulator a,
which sets it fresh, issues after the merge operation has read it. The table
below gives the schedule after a partition's last chunk in cycle c, with the
next partition's chunks offered as early as they can be taken (every other
cycle in BF16 and every cycle in FP8).

=====  ==========================  ==========================  ==========================
cycle  BF16                        FP8                         pass end
=====  ==========================  ==========================  ==========================
c + 1  merge 0                     merge 0, chunk held         merge 0
c + 2  chunk to accumulator 0      merge 1, chunk held         merge 1
c + 3  merge 1                     merge 2, chunk held         merge 2
c + 4  chunk to accumulator 1      merge 3, chunk held         merge 3
c + 5  merge 2                     chunk to accumulator 0      drain, row 0, entry 0
c + 6  chunk to accumulator 2      chunk to accumulator 1      drain, row 0, entry 1
c + 7  merge 3                     chunk to accumulator 2      drain, row 0, entry 2
c + 8  chunk to accumulator 3      chunk to accumulator 3      drain, row 0, entry 3
=====  ==========================  ==========================  ==========================

The cycles a partition boundary adds to a command are listed below.

=================================  ==============================================
boundary                           cycles added
=================================  ==============================================
BF16, inside a pass                none with chunks every other cycle, at most 4
FP8, inside a pass                 4
on a pass's last page              4, before the drain
=================================  ==============================================

In BF16 the output array is half busy (section 6.1), so a boundary inside a
pass costs no streaming time, and a chunk held for a merge operation is made up
in the array's idle cycles. A 4,096-token BF16 command at D = 128 with
partitions of 4 pages (64 partitions) is therefore slowed only by the 4 cycles
of its pass end, against the limit of 18,044 cycles (measured by
``top_splitk_meas_4k_p4``, section 6.4). In FP8 the array takes a chunk in every
cycle, so each of the 64 boundaries of the same command in FP8 adds 4 cycles,
256 in all. Added to the 8,823 cycles measured without partitions by
``top_fp8_meas_4k_d128``, this gives at most 9,079 cycles against the limit of
9,197, and ``top_fp8_meas_4k_p4`` measures 8,951 cycles, because part of each
hold falls in cycles that the ports leave idle. The FP8 cost grows with the
number of partitions. Partitions of 3, 2 and 1 pages give 86, 128 and 256
boundaries and bounds of 9,169, 9,337 and 9,849 cycles, so the FP8
4,096-token target is certain only for partitions of 3 pages or more. The
same command measures 9,036, 9,200 and 9,700 cycles with them
(``top_fp8_meas_4k_p3``, ``top_fp8_meas_4k_p2`` and ``top_fp8_meas_4k_p1``),
so partitions of 2 and 1 pages miss the target (section 10.4).

**Merge rules.** A merge that has started always completes, and a cut never
stops it. When the cut page ends a partition, the chunks behind it are stale
and dropped, so the four merge operations issue in the four cycles after the
page, and the save, which then sends the bank alone, sends its first beat two
cycles after the last one. When a chunk of the next page was taken before the cut, that page
is the cut page, and the merge has finished by its fourth chunk, long before the
save. A cut page that ends a partition in which no row saw a token still
issues its four merge operations. They write nothing, but the bank counts as
used, so the save sends all 32 bank beats with ``last`` on the final one. The
drain and a save of the bank start no earlier than the cycle after merge
operation 3. Bank entry a of every row is written at the end of the third
cycle after its merge operation issues, and the drain reads entry a of row 0
four cycles after that issue, so every read follows its write.

A restore starts only when no merge operation is pending and no operation is in
the pipeline. Both always hold when a resume job's first token arrives, because
the job follows a drained pass. The restored bank entries are written before
the first token is taken, so a partition that ends on the resumed page merges
with them.

A boundary on a pass's last page merges with every chunk held and drains the
bank from the cycle after merge operation 3. Every page that is not stale
delivers all 16 of its tokens and every value chunk of each, in order, whether
a token is visible, masked, past the context's tail or marked ``nodata``
(section 5.5), and the single token of a stale page is dropped. One-page partitions
therefore end at most every 16 chunks, even a tail page with one valid token at
D = 64, and every merge operation of a boundary issues before the fourth chunk
of the next partition. Two boundaries never overlap, and the merge terms
registered at a boundary are held until its last bank write. The assertion
``a_merge_overlap`` checks that no partition ends while a merge operation is
pending.

Reset clears the pending merge, its next index, the stage valid and merge flags
and the registered cut. The held merge terms, the operation register's data and
the bank read register are datapath registers and are not reset, because only a
merge operation issued after a later partition end reads them.

Merge and finalize pairs each drain with the pass's row state, forms the outputs
(section 4.7), and sends write requests: each row's outputs as bursts of at most
four beats aligned to 256 bytes, then the pass's LSE as one beat with a byte
strobe for each valid row. When the pass's job has an error, or an earlier
pass of its command failed, it writes nothing. After the last pass of a command
it sends one ``EW_WR_END`` request with the command's first error.

Each probability carries the pass's first error as of the end of its page, and
the row state and every drain beat carry the pass's first error from either
stream. The output array treats a token with ``nodata`` as masked, drains rows 0
to ``rows - 1``, and takes no input after a pass's last token until its drain is
done (about ``4 x rows + 1`` cycles, or ``4 x rows + 5`` after a merge). Output bursts stay within one row and break
at 256-byte boundaries. Row r's LSE goes in the 4-byte lane ``lse_addr[5:2] + r``
of its beat. In finalize a NaN row outranks a row that saw no token. Merge and
finalize takes the next row state only after the previous pass's LSE and end
requests are queued, and after the row sequence of a withdrawn row state has
ended.

Latencies with idle units are nine cycles from a page's last score to its first
probability, one cycle from a pass's last value chunk to its first drain beat
(five after a merge), and six to ten cycles (D = 256 to 64) from the first drain beat to the first
write beat.

**Cut.** The output array registers the cut (``ew_cut_t``) in the cycle after
``susp_req`` and holds it until ``cut_clear``. The cut page is the page of the
suspended command whose values are being accumulated, including a page whose
first token is taken in the ``susp_req`` cycle, or else the last page of that
command the array finished. A page whose last value chunk is taken in the
``susp_req`` cycle counts as finished. A page is begun when its first value
chunk is taken, and a token's probability is taken with its last chunk. The
registered cut judges tokens from the cycle after ``susp_req``. The array records the last finished page
of each command slot and whether the suspend store holds that slot's images. A
resumed task that has finished no page since its resume gets the cut of its
previous suspend with ``kept`` set. Its open page is then dropped and a restore in
progress is abandoned. The array lowers ``restore_ready`` from the cycle after
``susp_req``, and the suspend store drops its output beat and stops reading
when it sees the cut, so the remaining beats of an abandoned restore are never
sent and the images stay in the store. ``none`` is set when no page of the command has been
taken. The array also keeps a fail bit per command slot, set when a page of the
slot completes with an error in either stream and cleared by the completion of
its ``cmd_last`` page. A page dropped by a ``kept`` cut never completes and sets
nothing. ``marker_fail`` is the fail bit of the cut's command, presented with
``marker_done``.

**Stale tokens and the save.** Stale probabilities and stale value chunks are
taken and dropped on each input on its own. The cut page completes normally,
with its partition merge when it ends a partition. When the cut needs a save
(none of ``none``, ``kept``, ``pass_last`` and ``cmd_last`` set), the array then
holds its inputs and sends the task's images on the drain stream with
``job.susp`` set. The accumulators of all eight rows go first, unless the cut
page ended a partition, and the merge bank follows when it holds a partition,
with ``job.susp_bank`` set on its beats. ``last`` marks the final beat of the
save. The bank leaves through the drain stream, which already reads it, so it
has no save port of its own. ``marker_done`` pulses once the marker has arrived on both inputs, and
``page_done`` pulses with ``page_done_job`` after the last token of every page
that is not stale. The save's beats carry the pass's first error as the array
has seen it, and the suspend store returns it with the images. That error is
cleared when the save ends, and when a ``kept`` cut drops an open page or a
restore, so the next command does not inherit it.

**Restore.** When the first token of a ``resume`` job reaches the output array
and the job continues a partition or names a bank image, the array waits for
its pipeline, any merge and any drain to finish and sends the job on ``restore_req``. It
then takes one restore beat per row and accumulator index, into the
accumulators or, with ``restore_bank``, into the merge bank, until
``restore_last``. Each beat is held in a register at the array's input and
written in the next cycle, so each restore input drives one flop or a few
gates instead of every lane. The write enables are registered per row. The
job's tokens are taken from the cycle after the last beat, so the first
accumulator read follows the last write. With the last beat the array loads the pass error that the
store returns (``restore_err`` and ``restore_detail``), so a value-block error
before the cut stays the pass's first error. A job that starts a partition without a bank image starts
fresh and needs no restore.

**Softmax unit.** The softmax unit drops scores of stale jobs. A stale page
stays in its buffer half and is discarded when it reaches the read position, so
a high command's page emitted ahead of the cut's marker keeps its place behind
it. Each token reads its job, rescale and merge terms from its half's page
record at stage 4 of the six exponential stages, and a page writes the
record with its first token. That token therefore waits while a token of the
same half is in stages 0 to 4, because a discarded page leaves no tokens of
the other half between two pages of one half. A stale page that is partly issued runs out and its probabilities are
dropped by the output array. Every other page is kept, including a high
command's page whose last score is taken in the cycle the cut arrives. Running
state that belongs to the cut command returns to its fresh value at the cut.
Every partition's first page starts from l = 0 and no running maximum, and
every pass starts with an empty bank and clear NaN and error flags, whatever
page came before it. State loaded by a restore belongs to its command even when
the buffer was full and none of its scores was taken, and only a cut that makes
the resume job stale drops it. The marker leaves as one probability
(p = 0, no visible row, no rescale) after the pages ahead of it. Stale tokens and
the marker are not added to the running sum.

The running sum has no load port, so the unit sets it with pages of its own,
fed into the sum between pages while issue waits. A flush page follows a
marker or a stale page that ran out when the sum holds a page cut short or the
running sum of the cut command. It completes the page with zeros and clears the
sum. A high command's pages emitted ahead of the marker can leave a partition
of that command open in the sum, and its running sum is kept, so the
partition's later pages add to it. The row
state to save is taken at the end of the cut page's sum: m, valid and the
pass's NaN and error flags from the page record, l from the sum's running value
at that page end (zero after a partition end), and the split-K bank terms (bank
maximum, bank seen and bank sum). A record of a pass's last page is never
taken, because a cut there saves nothing and the record can belong to an
earlier command in the same slot. The save also waits while a page end of the
cut's slot is on its way to the record. The unit tells pages apart by command
slot, pass and page, as the other units do. A slot is given to a new command
only after the completion record of the one before it (section 5.1), and that
record follows the command's last drain and row state, so every probability
and row state of the earlier command has left the unit before the first score
of the new one arrives. The saved row state leaves on the row state stream with
``job.susp`` set and the bank terms on ``rowst_bank_m``, ``rowst_bank_l`` and
``rowst_bank_seen``. Before the first score of a ``resume`` job that continues a
partition or names a bank image, the unit loads m, valid, the flags and the
bank terms from the store. Once the pages ahead of the resume page have been
issued, it feeds a bank page, which carries the bank sum
as its first token and clears, and a running page, which carries the running
sum as its first token. Both sums are positive or zero and every other token is
an exact zero, so the tree returns them unchanged. A cut that makes the resume
page stale before these pages have started, or in the cycle the first of them
would start, drops them, because the command that preempted the task would
otherwise start from the task's saved sum and its next resume would feed the
pages again. A restore page already started is cleared by the flush page of
the cut's marker.

**Merge and finalize.** Drain beats and row states marked ``susp`` go to the
suspend store on ``susp_*`` and ``susp_rowst_*``, and nothing is written for
them.

5.8 Write path
--------------

The write path issues AW and W for each write request (AWID 0, INCR, 64-byte
beats) and counts outstanding bursts per command slot. B responses return in AW
order. When a command's ``EW_WR_END`` has arrived and its last B has returned,
it sends ``ew_done_t``, with write error status and the response code when any B
of the command was SLVERR or DECERR and the command had no earlier error. It
writes completion records from the command processor as one beat with the
record's 32 strobes and pulses ``rec_done`` when its B returns.

The append writer's requests arrive on a second port and are taken between the
bursts of merge and finalize. ``app_start`` sets a command's append-pending bit
when the scheduler accepts an append command, and the writer's
``EW_WR_APP_END`` clears it, with the append's status, detail and saturation
count. A command is done once its ``EW_WR_END`` is in, its append-pending bit is
clear and its last B has returned. The done status is the append's when that is
an error (with no flags and no saturations), otherwise the ``EW_WR_END`` status
when that is an error, otherwise write error when a B failed.

5.9 Suspend store
-----------------

The suspend store (``ew_susp_store``) holds three slots of one 16 KB image each
in 24 ``fakeram7_64x256`` macros behind ``ew_sram_1p``. Six rows of four macros
give a 1,024-bit word, which is one quarter of a drain beat (16 lanes of
``ew_wacc_t``, each stored as 64 bits). Slot s holds word ``{row, acc, quarter}``
of its image at address ``128 x s`` onward. A drain beat is written in four
cycles and a restore beat is read in four, so an image moves in 128 cycles. The
row state and the split-K bank terms are held in flops.

The store keeps no copy of a save beat. It writes the four words straight from
``save_i`` and raises ``save_ready`` with the last one, so the beat must stay
unchanged from the cycle it is offered until it is taken. The output array
holds its drain outputs while a beat waits, and ``a_save_held`` checks the rule
in every simulation.

Restore words land directly in the output register, each in its quarter of the
beat. A word whose quarter still belongs to a beat on offer waits at the macro
output, and no further read issues until it is placed. The restore therefore
runs at one beat per four cycles while ``restore_ready`` stays set.

A save takes the lowest free slot for each image at the image's first beat (row
0, accumulator 0) and records the owning command slot. ``save_done`` pulses once
the beat marked ``last`` is written and the row state has arrived, and
``save_slot``, ``save_bank`` and ``save_bank_slot`` then name the slots used.
The error and detail of the first beat of each image are held for the restore.
The images and the row state are released when a page of the owning command
completes while no cut of that command is held, which is the resumed task's first
page after its resume or the end of the command. A cut of another command does not
hold them, because a resumed command's last pages can still complete behind the cut
of the normal command accepted after it, and the output array forgets the images on
the same rule. A page whose last token was taken in the cycle
of ``susp_req`` is reported in the first cycle of the cut and also releases
them, because that cut saves new images. One suspended task holds at most two images,
so a third is never needed. The assertions ``a_slot_free`` and ``a_two_images``
fail if one is. A new cut of the restoring command abandons a restore in
progress, and a cut of another command leaves it running, as the output array
does.

The unit's ports beyond clock and reset are listed below.

=======================  =========  ==================  ==========================================
port                     direction  peer                meaning
=======================  =========  ==================  ==========================================
``cut_i``                in         output array        cut, held until ``cut_clear``
``save_valid_i``         in         merge and finalize  image beat ``save_i`` (``ew_drain_t``) marked ``susp``
``save_ready_o``         out        merge and finalize  image beat taken
``rowst_valid_i``        in         merge and finalize  row state ``rowst_i`` marked ``susp``, with ``bank_m_i``, ``bank_l_i`` and ``bank_seen_i``
``rowst_ready_o``        out        merge and finalize  row state taken
``save_done_o``          out        scheduler           pulse, the cut's images and row state are stored
``save_slot_o``          out        scheduler           slot of the accumulator image, held
``save_bank_o``          out        scheduler           a bank image is stored, held
``save_bank_slot_o``     out        scheduler           slot of the bank image, held
``page_done_i``          in         output array        page completion with ``page_done_job_i``, which frees the images
``restore_req_valid_i``  in         output array        the resume job ``restore_req_i`` asks for its images
``restore_req_ready_o``  out        output array        request taken
``restore_valid_o``      out        output array        restore beat ``restore_data_o`` for ``restore_row_o`` and ``restore_acc_o``, into the bank when ``restore_bank_o`` is set
``restore_ready_i``      in         output array        restore beat taken
``restore_last_o``       out        output array        last beat of the restore
``restore_err_o``        out        output array        pass error saved with the images, with ``restore_detail_o``, held
``rowst_valid_o``        out        online softmax      row state ``rowst_o`` held, with ``bank_m_o``, ``bank_l_o`` and ``bank_seen_o``
=======================  =========  ==================  ==========================================

5.10 Append writer
------------------

The append writer (``ew_append``) watches the command handshake at the
scheduler's input. Each append command is queued in its class's queue, and the
two classes are served independently. The queues hold command slots, and the
descriptor fields the writer needs are kept once per slot, from the handshake
until the append's end record, which the command's done always follows. A command starts when its class's append
store is free, which is after reset and after the previous owner's done record
has been taken by the command processor. The writer pulses ``app_claim`` to the
staging buffer in the cycle after that done record is taken (the release) and
again at the next command's start (the claim), and each pulse makes the
staging buffer forget the class's rows, valid bit and key exponents. A release
and a claim of the other class never share a cycle, because a claim waits one
cycle when a release is due.

The writer translates the page of position L - T and, when different, the page
of position L - 1, each from the descriptor's inline pages or with one
single-beat read of its block-table line on the append read client. The source
is read in parallel with the translation, in bursts of up to four beats that
never cross a 256-byte boundary, and a block-table read of the same class goes
first. Bursts are issued only while the landing FIFO (16 beats) has room for
all their beats, so the client never refuses a response, and the FIFO takes the
beats of both ports in one cycle. A beat leaves the FIFO only once its class's
translation is over, because its write address needs the page base. Until then
it also holds back the other class's beats behind it, for up to two
block-table reads. The FIFO and the beat pipeline are in
``ew_append_beat``. The FIFO keeps the beat data in two register files of
eight words (``ew_rf_1r1w``), one for the even and one for the odd entries, so
the two beats of a cycle always land in different files, and each beat's
class, index and response stay in flops. A beat passes four stages (decode
and scale select, row offset, page address, and the write). A BF16 beat reads
its data from the register file as it enters the last stage and an FP8 beat
as it enters the first, and the entry takes a new beat only after that read.
An FP8 beat leaves the FIFO only when no BF16 beat ahead of it still has its
read to come, which keeps the reads apart and the entries freed in order. A
BF16 beat leaves the FIFO every cycle, and an FP8 beat every four cycles,
because the quantizer
(``ew_append_quant``) has eight lanes and takes the beat's 32 elements in
four parts, one per cycle, through its three stages (the 8 x 24-bit products,
FP32 rounding, and E4M3 rounding with saturation). The first three parts wait
in flops for the last. The quantized beat is written into the
staging buffer's append store as an ``ew_app_wr_t`` (side, class, row, beat and
the 32-byte halves written) and, when the translations succeeded, sent to the
write path as a single-beat burst. When the last beat has left, the writer
pulses ``app_ready`` (``ew_app_ready_t``: class, command slot and fail) and sends
``EW_WR_APP_END``. At the first failure of an append (a failing source beat, a
failing block-table line or an all-ones entry) the writer pulses ``abort_o`` for
its command one or two cycles after the response, so the command's page reads
stop while the writer finishes with its source. A failed source beat stops the
source reads, and a failed translation does not, because a failing source beat
later in the source is still reported ahead of it.

Each staging side keeps its append store in four ``fakeram7_64x256`` macros
behind ``ew_sram_1p``. Byte offset ``o`` of an appended row lies in macro
``o[6:5]`` at word ``{class, row, o[8:7]}``, so a class holds up to eight rows
of 512 bytes. Each class has a valid bit with its
command slot and a fail bit. The valid bit is set by ``app_ready`` and cleared
by the release at its owner's done. A command slot is given to a new command
only after the B response of the previous owner's completion record, which
follows that done, so a command that finds the bit set for its own slot is the
command whose rows the store holds. The owner reads no appended token after its
done, because the done waits for the command's last pass to end. A token of a page job is appended when
``app_here`` is set and the token lies between ``app_tok`` and ``tok_hi``, and
its row is ``app_row`` plus its distance from ``app_tok``. An appended token of
a live page waits until its class's store is valid for its command, then its
chunks are read from the store in place of the banks, through the same E4M3
conversion for FP8, and the key side delivers the row's largest key exponent,
formed as the store was written. A failed append makes every appended token
nodata with an error, so the pass ends without outputs. A store write wins its
macros, and a chunk read that meets it retries the next cycle. Bursts wholly
within appended rows are not read (section 5.4). Memory beats of appended rows
in the other bursts are written to the banks and never read.

