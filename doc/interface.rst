..
   ===========================================================================
   interface.rst
   Ports, registers, memory layouts and ordering rules
   ===========================================================================

3. Interface
============

The engine is seen through four AXI ports and one interrupt. Software writes
descriptors into rings in memory and rings a doorbell through the CSR port. The
engine reads descriptors, block tables, queries, keys and values through two
read managers, and writes outputs, log-sum-exp values and completion records
through one write manager.

3.1 Ports
---------

All ports are synchronous to ``clk_i``. The top-level ports are listed below.

==========================  =====  =======================================================
port                        dir    description
==========================  =====  =======================================================
``clk_i``                   in     clock, 333 MHz
``rst_ni``                  in     active-low asynchronous reset, released through a synchronizer
``s_axil_*``                       AXI4-Lite subordinate, 12-bit address, 32-bit data
``m_axi_rd0_*``                    AXI4 read manager 0 (AR and R), 48-bit address, 512-bit data, 6-bit ID
``m_axi_rd1_*``                    AXI4 read manager 1, as read manager 0
``m_axi_wr_*``                     AXI4 write manager (AW, W and B), 48-bit address, 512-bit data, 6-bit ID
``irq_o``                   out    level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` ORed
==========================  =====  =======================================================

The AXI4 managers use the signal names of the AXI4 specification with the port
prefix and an ``_o`` or ``_i`` suffix (for example ``m_axi_rd0_arvalid_o``).
Every burst is INCR with 64-byte beats (``ARSIZE`` and ``AWSIZE`` 6). Read
bursts are four beats for keys and values, two for descriptors and one for
block-table lines. A pass's query rows are read in four-beat bursts, and the
last burst holds only the beats that remain, so at D = 64 a pass with an odd
number of rows ends with a two-beat burst. A read goes to the manager selected by bit 8 of its
address. Each outstanding read on a manager has its own ARID, so bursts may
return in any order and beats of different IDs may interleave. ``RREADY`` of
``m_axi_rd1`` is high whenever the engine is out of reset, and ``RREADY`` of
``m_axi_rd0`` is high except in the replay windows of section 3.7. Writes use
AWID 0 and bursts of at most four beats that never cross a 256-byte boundary. ``BREADY`` is high
whenever the engine is out of reset.

The AXI4-Lite port takes one read and one write at a time. AW and W may arrive
in either order. Byte lanes whose ``WSTRB`` bit is clear are not written. A read
of an unmapped address returns 0, a write to one is ignored, and both answer
OKAY.

3.2 Registers
-------------

The registers are listed below. Addresses are byte offsets on the CSR port. RW
registers read back what was written to their fields, RO registers ignore
writes, WO registers read 0, and W1C bits are cleared by writing 1. The last
column gives the outcome of a write while ``STATUS.busy`` is set. Every
register takes its new value in the cycle in which the write's B response is
presented. A descriptor read that the engine requested before a write that
clears ``CTRL.enable`` still issues its AR afterwards, and ``STATUS.busy`` is
set from that request.

======  =================  ====  ==========  ============================================================  ==============================
offset  name               type  reset       description                                                   write while busy
======  =================  ====  ==========  ============================================================  ==============================
0x000   ``ID``             RO    0x45575041  block identifier                                              ignored
0x004   ``VERSION``        RO    0x00010001  major in [31:16], minor in [15:0]                             ignored
0x008   ``BUILD``          RO    build       [0] FP8 path, [1] append writer, [2] tree masks               ignored
0x010   ``CTRL``           RW    0           [0] enable: descriptors are fetched only while set            takes effect
0x014   ``STATUS``         RO    0           [0] busy, [1] normal ring halted, [2] high ring halted        ignored
0x018   ``RESUME``         WO    0           writing 1 to bit 1 or bit 2 restarts that halted ring         takes effect
0x020   ``NRING_BASE_LO``  RW    0           normal ring base [31:7], [6:0] read 0 and ignore writes       ignored
0x024   ``NRING_BASE_HI``  RW    0           normal ring base [47:32]                                      ignored
0x028   ``NRING_SIZE``     RW    1           log2 of the ring's entries, 1 to 16                           ignored
0x02C   ``NRING_HEAD``     RO    0           index of the next descriptor the engine fetches               ignored
0x030   ``NRING_TAIL``     RW    0           index after the last descriptor software wrote                takes effect
0x040   ``HRING_BASE_LO``  RW    0           high ring base [31:7], [6:0] read 0 and ignore writes         ignored
0x044   ``HRING_BASE_HI``  RW    0           high ring base [47:32]                                        ignored
0x048   ``HRING_SIZE``     RW    1           log2 of the ring's entries, 1 to 16                           ignored
0x04C   ``HRING_HEAD``     RO    0           index of the next descriptor the engine fetches               ignored
0x050   ``HRING_TAIL``     RW    0           index after the last descriptor software wrote                takes effect
0x060   ``CRING_BASE_LO``  RW    0           completion ring base [31:5], [4:0] read 0 and ignore writes   ignored
0x064   ``CRING_BASE_HI``  RW    0           completion ring base [47:32]                                  ignored
0x068   ``CRING_SIZE``     RW    1           log2 of the ring's records, 1 to 16                           ignored
0x06C   ``CRING_HEAD``     RW    0           index of the next record software reads                       takes effect
0x070   ``CRING_TAIL``     RO    0           index after the last record the engine wrote                  ignored
0x080   ``IRQ_STATUS``     W1C   0           [0] record written, [1] ring halted, [2] record write failed  takes effect
0x084   ``IRQ_ENABLE``     RW    0           enables for ``IRQ_STATUS`` bits                               takes effect
0x090   ``ERR_CODE``       RO    0           [3:0] last error, [9:8] response                              ignored
0x094   ``ERR_ADDR_LO``    RO    0           address of the failed access [31:0]                           ignored
0x098   ``ERR_ADDR_HI``    RO    0           address of the failed access [47:32]                          ignored
0x0A0   ``PART_DEFAULT``   RW    64          split-K partition size in pages when a descriptor gives 0     for descriptors accepted later
0x0A4   ``STARVE_LIMIT``   RW    10000       cycles a suspended task may wait before it resumes first      takes effect
0x0A8   ``STARVE_PAGES``   RW    16          pages a resumed task completes before it can be suspended     takes effect
0x0C0   ``STAT_DONE``      RO    0           completion records written                                    ignored
0x0C4   ``STAT_ERR``       RO    0           completion records with a status other than 0                 ignored
0x0C8   ``STAT_SAT``       RO    0           append saturations                                            ignored
0x0D0   ``STAT_CTRL``      WO    0           [0] snapshot, [1] clear (section 3.2.1)                       takes effect
0x100   ``STAT_*``         RO    0           statistics copies from 0x100 to 0x193 (section 3.2.1)         ignored
======  =================  ====  ==========  ============================================================  ==============================

A ring holds ``2^SIZE`` entries. It is empty when head equals tail, so software
can fill at most ``2^SIZE - 1`` entries. Head and tail are indices from 0 to
``2^SIZE - 1``, and only their low ``SIZE`` bits are kept. The base and size
registers of the three rings are written only while ``CTRL.enable`` and
``STATUS.busy`` are both clear, and writes at other times are ignored. Writing a
size register sets that ring's head and tail to 0. A size write outside 1 to 16
is ignored, head and tail included.

``STATUS.busy`` is set while any descriptor is between its fetch request and
its completion record. ``ERR_CODE[3:0]`` is 1 for a normal ring read error, 2
for a high ring read error and 3 for a record write error. ``PART_DEFAULT`` is
sampled when a descriptor is accepted. A ``PART_DEFAULT`` of 0 is taken as one
partition per pass, so a descriptor with ``part_pages`` 0 is then not split.
``STARVE_LIMIT`` is 32 bits wide, and
``STARVE_PAGES`` and ``PART_DEFAULT`` are 16 bits wide. The two starvation
limits are sampled by the scheduler when a suspended task's timer is compared
and when its guaranteed pages are counted (section 2.3), and a ``STARVE_PAGES``
of 0 is taken as 1. Address bits 1 and 0 are ignored, and ``CTRL``,
``IRQ_ENABLE``, ``IRQ_STATUS``, ``RESUME`` and ``STAT_CTRL`` act only when byte
strobe 0 is set. The other RW registers take the bytes whose strobes are set.
An interrupt event wins over a W1C clear of the same bit in the same cycle. When
errors coincide, ``ERR_CODE`` keeps a record write error first, then the high
ring, then the normal ring.

``BUILD`` reports an option only when the build configures it and the RTL
implements it. Bits 0 to 2 read 1 in the default build and 0 in the minimal and
small builds, so ``BUILD`` reads 0x7 in the default build. A descriptor that asks for an option whose ``BUILD``
bit is 0 fails rule 5 (tree mask) or rule 6 (FP8 or append flag) of section 3.3.

``STAT_DONE``, ``STAT_ERR`` and ``STAT_SAT`` are 32-bit live counts that stop
at 0xFFFFFFFF. ``STAT_DONE`` and ``STAT_ERR`` count at the B handshake of each
record write, a failed one included, and ``STAT_SAT`` adds each record's
saturation count at the same point. ``STAT_CTRL`` does not affect them.

The engine holds at most four commands between descriptor fetch and completion
record, invalid ones included, and the normal ring may hold at most three of
them, so one is always left for the high class. Each ring has at most one
descriptor read in flight.

3.2.1 Statistics
~~~~~~~~~~~~~~~~

The engine keeps a set of live statistics counters that software cannot read
directly. Writing ``STAT_CTRL`` with bit 0 set copies every live counter into
its readable copy in the same cycle, so the copies form one consistent set. A
copy changes only on a snapshot, so the LO and HI words of one counter can be
read in either order. Writing bit 1 clears every live counter. When both bits
are written together, the copies take the values from before the clear. An
event in the cycle of a clear is counted after it, so no event is lost or
counted twice across a snapshot and clear. The write has taken effect by the
time its B response is returned. A port handshake reaches its counter two
cycles after it occurs, so a snapshot holds every handshake up to the cycle
before the later of the write's AW and W handshakes, and a clear counts from
that cycle on. Software that needs exact totals takes the snapshot while
``STATUS.busy`` is clear. After reset the live counters and the copies are 0.

Every event counter is 64 bits wide, as a LO word at the lower offset and a HI
word 4 bytes above it. With a fast memory each of these events can occur more
often than once in 280 cycles, which would wrap a 32-bit counter within an hour
at 333 MHz. Every counter stops at its largest value instead of wrapping. The
copies are listed below, with the event that increments each live counter.

=====  ========================  =======================================================================================
LO     name                      event
=====  ========================  =======================================================================================
0x100  ``STAT_CPL_NORMAL``       B handshake of a completion record write for a descriptor read from the normal ring
0x108  ``STAT_CPL_HIGH``         B handshake of a completion record write for a descriptor read from the high ring
0x110  ``STAT_ERR_INVALID``      B handshake of a completion record write with status 1
0x118  ``STAT_ERR_PAGEFAULT``    B handshake of a completion record write with status 2
0x120  ``STAT_ERR_RDERR``        B handshake of a completion record write with status 3
0x128  ``STAT_ERR_WRERR``        B handshake of a completion record write with status 4
0x130  ``STAT_PREEMPT``          a running normal task is suspended
0x138  ``STAT_RESUME``           a suspended normal task resumes
0x140  ``STAT_RD0_KV_BURSTS``    AR handshake on ``m_axi_rd0`` of a key or value burst (256 bytes of page data)
0x148  ``STAT_RD1_KV_BURSTS``    as ``STAT_RD0_KV_BURSTS`` on ``m_axi_rd1``
0x150  ``STAT_RD0_BYTES``        adds 64 at every R handshake on ``m_axi_rd0``
0x158  ``STAT_RD1_BYTES``        adds 64 at every R handshake on ``m_axi_rd1``
0x160  ``STAT_WR_BYTES``         adds 64 at every W handshake on ``m_axi_wr``
0x168  ``STAT_SAT_ELEMS``        adds the saturation count of every completion record at its B handshake
0x170  ``STAT_BUSY``             a cycle with ``STATUS.busy`` set
0x178  ``STAT_STALL_TRACKER``    a cycle in which a read manager has a read ready to issue and no tracker entry for it
0x180  ``STAT_STALL_STAGING``    a cycle in which the fetch engine refuses a page job that the staging buffer has no room for
0x188  ``STAT_STALL_OUTPUT``     a cycle in which a value chunk waits for the output array
0x190  ``STAT_HIGH_LAT_MAX``     largest first-key-read latency of a high-class command (32 bits, no HI word)
=====  ========================  =======================================================================================

A completion record is counted by class and by status when its write's B
handshake arrives, whether that response is OKAY or not, and records with
status 0 are counted only by class. ``STAT_DONE`` is therefore the sum of
``STAT_CPL_NORMAL`` and ``STAT_CPL_HIGH`` over the same interval.
``STAT_PREEMPT`` counts the suspend requests of the scheduler, one per high
command that finds a running normal task, and ``STAT_RESUME`` counts the
resumes. A suspend whose cut falls on the task's last page needs no resume, so
with no task suspended ``STAT_PREEMPT`` is at least ``STAT_RESUME``. The byte counters count
every beat whatever its response, strobes or later use, including beats of
reads that are discarded and the 64-byte beat of each completion record. A key
or value burst is a four-beat read at ``k_base`` or ``v_base`` plus a multiple
of 256 bytes within a block that the command fetches, and such bursts are
counted at issue, including bursts that are later discarded.

The three stall counters look inside the engine and cannot be derived from the
ports. ``STAT_STALL_TRACKER`` counts a cycle when, on either read port, the AR
register is free and a client read or page burst is waiting but the tracker has
no entry that the read may take (in the default build a normal-class read may
hold at most 60 of the 64 entries of a port). ``STAT_STALL_STAGING`` counts a cycle when a translated
page job is offered to the fetch engine and not taken while the key or value
side of the staging buffer has fewer free 256-byte units than one block of
that job needs. ``STAT_STALL_OUTPUT`` counts a cycle when the staging buffer
offers a value chunk and the output array does not take it. All three are 0
while the engine is idle.

``STAT_HIGH_LAT_MAX`` holds the largest latency seen since reset or the last
clear, in cycles, and stops at 0xFFFFFFFF. The latency of a high-class command
is the number of cycles from the R handshake of its descriptor's last beat (its
acceptance) to the first AR handshake, on either read port, of any of its key
bursts. A
command that passes the checks of section 3.3 and completes without issuing a
key burst (a read error on its first pages, for example) leaves the value
unchanged, and key bursts issued after the command has failed do not count.
The value is updated within four cycles of the AR handshake, long before the
command's completion record can be written.

3.3 Descriptor
--------------

A descriptor is 128 bytes (32 little-endian words) at ``base + 128 x index`` of
its ring. Its words are listed below. 64-bit addresses are two words, low word
first, and must have bits 63 to 48 clear.

=====  ==========================  ===========================================================
word   field                       description
=====  ==========================  ===========================================================
0      ``tag[15:0]``               returned in the completion record
0      ``flags[23:16]``            [0] FP8 cache, [2:1] mask mode (0 none, 1 causal, 2 tree), [3] window, [4] append
0      ``opcode[31:24]``           0x01 attend
1      ``G[3:0]``                  query heads per KV head, 1 to 8
1      ``T[7:4]``                  query tokens, 1 to 8
1      ``dcode[9:8]``              head dimension 64 << dcode (0, 1, 2)
1      ``page_shift[21:16]``       log2 of the page stride of the K and V caches
1      ``scale_shift[29:24]``      log2 of the scale-table stride, at least 3
2      ``L``                       context length in tokens, 1 to 131,072, including the new tokens
3      ``first_page[15:0]``        logical index of the first page fetched
3      ``part_pages[31:16]``       split-K partition size in pages, 0 for ``PART_DEFAULT``
4-7    ``inline_page[0..3]``       physical indices of the first four pages fetched
8-9    ``bt_base``                 block table, 64-byte aligned
10-11  ``k_base``                  key cache of this KV head, 512-byte aligned
12-13  ``v_base``                  value cache of this KV head, 512-byte aligned
14-15  ``scale_base``              scale table of this KV head, 8-byte aligned
16-17  ``q_addr``                  queries, 256-byte aligned
18-19  ``o_addr``                  outputs, 256-byte aligned
20-21  ``lse_addr``                log-sum-exp values, 64-byte aligned
22-23  ``app_addr``                append source, 64-byte aligned
24     ``scale_c``                 softmax scale c as FP32, already multiplied by log2 e
25     ``window``                  sliding-window size W in tokens, used when flag [3] is set
26-27  ``tree``                    byte i is row i of the tree mask, bit j set when token i sees new token j
28-29  ``k_inv[0]``, ``v_inv[0]``  FP32 inverse scales of the append for the page of position L - T
30-31  ``k_inv[1]``, ``v_inv[1]``  FP32 inverse scales of the append for the next page
=====  ==========================  ===========================================================

A descriptor is accepted in the cycle its last read beat is taken. It is then
checked, and each failed rule sets one bit of the completion record's detail
word. A descriptor that fails any rule completes with status 1, and nothing else
is read or written for it. The rules are listed below.

====  ===============================================================================================
bit   rule
====  ===============================================================================================
0     opcode is 0x01
1     dcode is 0, 1 or 2
2     G is 1 to 8
3     T is 1 to 8
4     L is 1 to 131,072 and T <= L
5     mask mode is 0, 1 or 2, and mode 2 only with the tree-mask build option
6     the FP8 and append flags only with their build options
7     W is at least 1 when the window is enabled
8     ``first_page`` is ``floor(max(0, L - T - W + 1) / 16)`` with a window and 0 without
9     alignments as in the table above, and ``page_shift`` at least log2 of the block size (16 x D x element bytes)
10    bits 63 to 48 of every address are clear
====  ===============================================================================================

3.4 Completion record
---------------------

The engine writes one 32-byte record per command at ``base + 32 x tail`` of the
completion ring. The record's words are listed below.

=====  ======================  ================================================
word   field                   description
=====  ======================  ================================================
0      ``tag[15:0]``           the descriptor's tag
0      ``status[23:16]``       status code (section 3.5)
0      ``flags[31:24]``        [0] an output or LSE is NaN, [1] the append saturated
1      ``detail``              page index, response code or failed-rule mask
2      ``sat_count``           elements saturated by the append
3-7    reserved                0
=====  ======================  ================================================

The record is written as one beat (AWLEN 0, the address rounded down to 64
bytes) with the strobes of its 32 bytes. The detail word is 0 when the status is
0. It is
written only after the B responses of all the command's output, LSE and append
writes have returned. Records are written in the order commands finish: a command finishes when its
end of writes and its last B response have both arrived, and ties go to the
lower command slot. An invalid descriptor's record is queued when the
descriptor is checked. The tail
advances and ``IRQ_STATUS[0]`` is set when the record's B response returns. When
the ring is full (``tail + 1`` equals head), records wait in the engine and the
other writes go on. A record whose write fails sets ``IRQ_STATUS[2]`` and
``ERR_CODE`` and is counted as written, so the ring does not stall.

3.5 Status codes
----------------

The status codes are listed below. Only the command concerned is affected. The
first error in processing order is reported: the append's source read, then the
translation of its pages, then the passes in order, and within a pass the query
read, then the pages in order, and within a page its translation, then its key
block, then its value block.

====  ===============  ===========================================  ========================================
code  name             cause                                        effect
====  ===============  ===========================================  ========================================
0     OK
1     invalid          a descriptor rule failed                     nothing is read or written
2     page fault       an all-ones block-table entry                detail is the logical page, the pass stops
3     read error       SLVERR or DECERR on a read of the command    detail is the response code, the pass stops
4     write error      SLVERR or DECERR on a write of the command   detail is the response code, writes go on
====  ===============  ===========================================  ========================================

The detail of a write error is the response code of the first failing append
write when any append write of the command failed. For this rule the append
writes are taken in source order (every key row, then every value row, and the
beats of a row by address), whatever order the engine issues them in. When no
append write failed, the detail is the code of the first failing output or LSE
write in issue order, which is each pass's output rows in row order followed by
the pass's LSE beat.

Read responses apply to whole 64-byte beats. A query pass, a key or value
block, a block-table entry or a source row fails when a beat that holds any of
its bytes returns SLVERR or DECERR. A key or value burst that lies wholly within
appended rows is not read (section 3.7), so its bytes cannot fail the block. A
scale entry is read with its whole 64-byte line, so an error response on that
line fails every page whose scale entry lies in it, including entries that the
faulty bytes do not touch.

A read error on a scale entry stops the pass at its page as a key read error
does, and the detail is its response code. A failed append (a read error on a
source beat, or a read error or an all-ones entry in the block-table line of a
new position's page) stops every pass of its command when the response that
fails it returns. The append writer still reads the rest of its source after a
failed translation, because a failing source beat is reported ahead of the
translation. A read error on a query row stops the command at that pass, and
no later pass of it is read. After any of these errors, the page bursts of
pages that were given staging units before the error response still issue,
and their data is not used. No other page burst of the command issues, except
those of the passes before a failed query's pass, which complete. This holds
also for a command that has not started when the response returns, such as a
high command waiting behind another high command, which then issues no page
burst apart from its first key burst, read at acceptance. With a
read latency of 200 cycles the testbench requires the last page burst of the
command to issue within 200 cycles of the error response
(``top_rule_abort_scale``, ``top_rule_abort_append``).

When a pass stops, its in-flight reads land and are dropped, and nothing of it
or of a later pass is written. A page fault, or a read error on a page's key
block or value block, does not affect the passes before it. The value block
of the previous pass's last page can return after the error response, and the
previous pass still completes and writes its rows. Rows of passes already
finished stay in memory. A command whose append fails writes no output or LSE.
A command whose append succeeds and whose page, scale or query read fails later still writes every
appended row, and its record keeps the saturation count and flag bit 1. A source read error may
leave some of the appended cache rows written and others not (which is free),
and a failed translation writes none of them. A write
error is reported only when the command has no read-side error. A read
error on a descriptor halts its ring (``STATUS`` bit 1 or 2, ``IRQ_STATUS[1]``,
``ERR_CODE``, ``ERR_ADDR``) at that descriptor, and writing ``RESUME`` fetches
it again.

A suspend never changes a completion record. A command that is suspended and
resumed completes with the status, detail, flags and saturation count that it
has when it runs alone, error cases included. An error on a page after the cut
is not reported, even when its response returns before the cut is fixed. The
page is read again after the resume, and its error is reported then. An error
on a page up to the cut, or an append that fails while the command is
suspended, stops the resumed task before it reads any page, and the record
carries the first error in the order given above.

3.6 Memory layouts
------------------

All addresses are byte addresses. The structures in memory are listed below.

=================  =================================================================================
structure          layout
=================  =================================================================================
block table        32-bit physical page indices, logical page n at ``bt_base + 4n``, all ones invalid
key block          ``k_base + (P << page_shift)`` for physical page P, 16 tokens x D elements, token-major
value block        ``v_base + (P << page_shift)``, as the key block
scale entry        ``scale_base + (P << scale_shift)``, FP32 K scale then FP32 V scale (FP8 only)
queries            R = G x T rows of D BF16, row r at ``q_addr + 2rD``, row r is token r / G, head r mod G
outputs            R rows of D BF16, row r at ``o_addr + 2rD``
log-sum-exp        FP32 natural-log value of row r at ``lse_addr + 4r``
append source      T key rows then T value rows of D BF16 at ``app_addr``
=================  =================================================================================

3.7 Ordering rules
------------------

The outcome where requests meet on one address or resource is listed below.

===========================================  =====================================================================
case                                         outcome
===========================================  =====================================================================
both command rings hold descriptors          the high ring is fetched first; within a ring, in ring order
completion ring full                         records wait in the engine; outputs of running commands still write
records waiting and slots exhausted          no new descriptor is fetched until a record is written
tracker entries or staging units exhausted   reads wait; no error and no reordering of pages
two commands write the same bytes            writes land in issue order (one AWID); between a high command and the normal command it cuts the order is free
a command reads bytes an earlier one wrote   the order is free; software waits for the earlier completion
block table changed while in use             the order is free; software may change a table once no accepted command uses it
table reused by the next command             the walker's cache is cleared at every command's first page, so new entries are seen
append rows and the command's page reads     the command reads its appended tokens from the append store, whatever the page read returns; bursts wholly within appended rows are not read (below)
append store and a later command of a slot   the store is released at its owner's done, before the slot can be reused, so no command reads another's rows
another logical page maps to the tail page   that page's reads meet the command's own append writes at the appended positions; the order is free
append rows and another command's reads      the order is free; software waits for the appending command's completion
two append commands of one class             the second starts its append when the first command's record is queued
preemption in mid-page                       the page whose values are being accumulated completes; later pages are refetched
stale read of a suspended task               its beats land and are dropped, and its staging units may already hold another page
error on a page after the suspend point      not reported, even when it returns before the cut is fixed; the page is read again on resume and fails then
error on a page up to the suspend point      the resumed task reads no page and writes nothing; its record carries the first error of section 3.5
append fails while its command is suspended  the resumed task reads no page and writes nothing; its record carries the append's error
append fails while its command is queued     no page is read apart from a high command's first key burst, nothing is written, and the record carries the append's error
scale read error or failed append            page reads of the command's pages without staging units do not issue (section 3.5)
query read error                             no later pass of the command is read or written, nor pages of the pass without staging units (section 3.5)
error on a pass's first key block            the previous pass completes and writes its rows, even while its last value block is still being read
two high commands queued                     served in acceptance order; the second has the 96-cycle first-read bound when accepted after the first one's replay window (below)
first-key replay and R beats of port 0       ``m_axi_rd0`` holds ``RREADY`` low for four cycles (below); ``m_axi_rd1`` is not affected
high command while a command has failed      the failed command is not suspended and runs its remaining jobs without reads
error in mid-command                         section 3.5
``CTRL.enable`` cleared while busy           commands already fetched complete; no new descriptor is fetched
base or size written while enabled or busy   ignored
``PART_DEFAULT`` written while busy          commands accepted later use the new value
===========================================  =====================================================================

The first key burst of a high command is read at acceptance into a buffer
outside the staging banks and is later replayed into the staging unit of the
command's first page. Read port 0 holds ``RREADY`` low for the replay. For each
replayed burst, ``m_axi_rd0_rready_o`` is low for exactly four consecutive
cycles, and it is never low at other times out of reset. The window opens in
cycle max(t + 2, b + 1), where t is the cycle of the R handshake of the burst's
last beat and b is the cycle in which the first page is given its staging
units. A page is given its units at least 2 cycles before the AR handshake of
any burst of its key block, so the window opens no later than cycle
max(t + 2, A - 1), where A is the first AR handshake of another burst of that
key block. A burst is replayed when the command's first page is given staging
units and reads its key block's first burst, also when the command fails
later. It is not replayed, and ``RREADY`` stays high, when the first page
carries an error, reads another address or has that burst skipped as appended
rows. A high command accepted after the previous high command's first-key
burst has landed and that burst's window, if any, has closed issues its first
key read within the 96-cycle bound of the targets. A high command accepted
while the buffer is still busy has its first key burst read into the buffer
once the buffer is free, and replayed, unless its first page has been given
staging units by then. That page then reads every burst itself and nothing is
replayed.

A key or value block is read as 256-byte bursts at 256-byte offsets of the
block. In a page that holds appended positions (L - T to L - 1), a burst whose
bytes all belong to appended tokens is not issued, and those tokens are taken
from the append store. With a token of S bytes (2D at BF16, D at FP8) and the
page's appended tokens a to h, the bursts lo to hi - 1 of each block are
skipped, where lo = ceil(a x S / 256) and hi = floor((h + 1) x S / 256), and none
is skipped when lo is not below hi. The other bursts of the page are read, in
every pass and again after a resume. The first-key burst of a high command is
issued at acceptance even when it lies within appended rows, and it is then
dropped with its response.

3.8 Reset
---------

``rst_ni`` resets every control register, clears queues, trackers, staging and
credit counters, the suspend point, the first-key buffer, the suspend
store's valid bits and the append writer's queues and store valid bits, and returns the CSRs to their reset values. A task
suspended at the reset is lost with every other accepted command. Datapath registers
and RAM contents are not reset. While ``rst_ni`` is low, every VALID and READY
output of the engine is low, so no port accepts a transfer. The reset is
released through a two-flop synchronizer, and a CSR access in the first cycle
after the synchronized release completes normally.

The AXI interconnect and the memory subordinates attached to the engine must be
reset together with it. The CSR port's ready outputs are low in the first cycle after the synchronized
release, so an access presented then is taken one cycle later.

After a reset the engine reuses ARID and AWID values
from 0, so a response to a request issued before the reset would be taken as
the answer to a new request.
