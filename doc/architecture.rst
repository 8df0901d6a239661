.. ============================================================================
.. architecture.rst
.. Jackstay-CABAC design description
.. ============================================================================

=============================
Jackstay-CABAC Design
=============================

1. Design
=========

Jackstay-CABAC decodes frames of the bitstream format into 64-bit syntax
records. Host software places frames, context images and descriptors in
memory and rings a doorbell. The block fetches each descriptor, allocates an
aligned gang of slice engines, decodes the frame's slices in parallel and
writes the records and a completion entry into the channel's output ring.
All memory traffic uses one AXI4 manager port, and software configures the
block through one AXI4-Lite subordinate port.

A frame of S slices runs on S engines whose first index is a multiple of S.
Each engine decodes the CTU rows of its slice. Inside an engine the five
partitions of the slice run concurrently on different CTUs, each with its
own arithmetic decoder, context bank and substream. Engines of one gang pass
the neighbor properties of each committed CTU to the engine of the next row.
The split of a frame into interleaved entropy slices, each on a slice engine
of its own, and of a slice into five syntax-element partitions follows the
decoder described in A Highly Parallel and Scalable CABAC Decoder for Next
Generation Video Coding (Figures 7.2.1 and 7.2.2), as do the neighbor FIFOs
between engines and the last line buffer.

The units are listed below in data-flow order.

.. table:: Units

   ==================  =====================  ==========================================
   Unit                Instances              Role
   ==================  =====================  ==========================================
   jk_regs             1                      register file, doorbells, counters, interrupt
   jk_sched            1                      descriptor fetch and checks, deficit
                                              selection, head-of-line reservation, gang
                                              allocation, frame control, completion order
   jk_gang             1                      neighbor routing and gang-wide status
                                              inside every gang
   jk_se               NUM_ENGINES            slice engine
   jk_bsfe             1 per engine           header checks, five prefetch streams
   jk_ctx              1 per engine           five context banks and the image loader
   jk_ctx_stage        1                      context image staging for every engine
   jk_pe_modes         1 per engine           partition 0, tree and modes
   jk_pe_prediction    1 per engine           partition 1, prediction and CU records
   jk_pe_transform     1 per engine           partition 2, transform tree and last position
   jk_pe_significance  1 per engine           partition 3, significance
   jk_pe_lvl           1 per engine           partition 4, levels and signs
   jk_pe_front         5 per engine           decoder, request tags, CTU position, bin cap
                                              and reports of every partition
   jk_ad               5 per engine           arithmetic decoder
   jk_rec              1                      record lanes, slice regions, completion entries
   jk_memif            1                      AXI4 manager, read slots, write combining,
                                              window checks
   ==================  =====================  ==========================================

jk_pe_tree wraps partitions 0 and 1, and jk_pe_tu wraps partitions 2 and 3.
Partition 2 keeps its token slots, its current CU and transform node, and the
resolution of a waiting state in jk_pe_transform_slots, jk_pe_transform_node
and jk_pe_transform_resolve. Partition 3 keeps its scan tables in
jk_pe_significance_scan and its context template in
jk_pe_significance_template. Partitions 2 and 3 order their output tokens in
the same ring of four slots, jk_pe_slot_ring, and each keeps its own slot
contents.
RAM arrays sit behind jk_ram_1r1w and FIFOs behind jk_fifo. Shared widths and
encodings are in rtl/include/jk_defs.vh.

1.1 Descriptor Fetch
--------------------

Each channel keeps two descriptor slots in jk_sched_fetch, its head and the
next descriptor. Each slot is fetched and checked as soon as the ring holds
its descriptor and the slot is empty, so a channel holds at most two
descriptors, fetched or in flight, and the head is always the descriptor at
the consumer index. When the head is taken at admission, the consumer index
advances by one and the next descriptor becomes the head in the following
cycle. A backlogged channel therefore waits for a descriptor read only after
its ring was empty, and the fetch latency is hidden from the selection
instead of making other channels wait for it. A descriptor that fails its
check fills its slot and becomes the head like any other, as a DESC frame.
A fetched descriptor in the next slot does not move the consumer index.

A new head, fetched or moved up, is offered to the selection three cycles
after it enters the head slot, so a head moved up at a take is ready four
cycles after the take. The output-ring check of the admission takes three
cycles, and the wait keeps a verdict made on the old head from being taken
for the new one.

The fetcher picks a channel with an empty slot and a descriptor past its
claims in round robin, claims the slot in the next cycle from registered
selects, and issues a one-beat read to jk_memif. At most eight descriptor
reads are in flight. They return in issue order, so an order FIFO gives each
returning beat its channel, its slot entry, its generation and its ring
index. The raw fields are written to the slot memory as the beat returns,
and jk_sched_check makes the descriptor checks and sizes the reservation in
nine stages before the slot is marked full. Each channel owns two entries of
the slot memories, and moving the next descriptor up flips the entry that
holds the head. The per-channel state is given below.

.. table:: Fetch state of a channel

   ================  =====  ==================================================
   Register          Bits   Content
   ================  =====  ==================================================
   consumer_reg      16     DESC_CONSUMER, advanced at each take
   fetch_index_reg   16     ring index of the next fetch, the consumer index
                            plus the claims
   claimed_reg       2      slots full or being fetched
   outstanding_reg   2      fetches between their claim and the end of their
                            check, dropped ones included
   generation_reg    1      fetch generation
   stale_reg         1      every fetch in flight is of an older generation
   head_entry_reg    1      slot-memory entry of the head
   ================  =====  ==================================================

Both slots are emptied while the channel is disabled or stopped on a failed
completion write, and on a write of DESC_CONSUMER. The ring registers
(DESC_BASE, DESC_SIZE and the window) are CFG registers, which accept a
write only while the channel is disabled and idle, so the disable has
emptied the slots before any of them changes and they need no write event
of their own. Each fetch carries the channel's fetch generation. Such an
event advances the generation when fetches of the current generation are in
flight, and a descriptor whose generation is no longer current, or whose
check ends in the cycle of the event, is dropped. A channel claims no new
fetch while a dropped one is still in flight, so the fetches in flight of a
channel always share one generation and one bit holds it. A channel enabled
again at that point makes its first fetch when the dropped one has returned.
The channel reports idle only when no fetch of its own is outstanding,
dropped ones included, and both slots are empty.

2. Clock and Reset
==================

The block has one clock, 533 MHz at the ASAP7 slow corner (1.876 ns), and
one synchronous active-low reset. Reset disables every channel, frees every
engine and clears all control state. RAM contents are not cleared, so every
RAM word is qualified by reset state before it is read. While reset is
asserted the AXI4-Lite ready outputs and every AXI4 valid output are low.
The AXI subordinate and the interconnect are reset together with the block.

rst_n is sampled by one register in jk_cabac and reaches each unit through a
register of its own. There is one such copy for each of jk_regs, jk_sched,
jk_gang, jk_memif, jk_rec, the context staging and each engine, so no single
reset net spans the block and the reset paths are timed like any other. All
copies load the sampled value on the same edge, so the units enter and leave
reset together, two edges after rst_n. The copies are equal by design and
carry an attribute that keeps synthesis from joining them.

Every valid and ready output of the two ports is also gated by the first
register and by the copy of the unit behind the port. A port therefore
closes one cycle after rst_n is sampled low, whatever the pulse width, and
stays closed until that unit has left reset. The matching valid and ready
inputs are gated in the same way, so a unit sees exactly the handshakes that
the bus sees. The first transfer is accepted a fixed number of cycles after
rst_n rises. The interface specification gives that number and the shortest
reset pulse, which covers the depth of the distribution.

The bound checkers of a unit are enabled only once they have seen that
unit's own reset asserted, because the copy registers start from unknown
values.

Control state covers states, valid and pending flags, counters, pointers,
indices, kinds, masks and the slice settings. Data registers have no reset
when they are written before the valid flag that qualifies them is set, as
with bitstream words, coefficients, addresses and bus payloads. The RAM
wrapper has no reset input, so its write-forward select is not reset either.
Its readers qualify the read data with their own valid flags.

3. Partition Pipeline
=====================

3.1 Context Modeler and Decoder
-------------------------------

Each partition is a two-stage pipeline. In the first stage the partition's
FSM forms the next request (a context bin with its context index, a group of
up to four bypass bins, a terminate bin or the initialization) and jk_ad
reads the context bank. The bank's read register separates this stage from
the decoder stage, in which jk_ad decodes the bins, renormalizes and writes
the context back. A request accepted in cycle t returns its result in cycle
t + 2. A request whose context does not depend on the bin in flight is
issued in t + 1, so a partition sustains one context bin per cycle. A
request that branches on a result is issued in t + 2, one bubble later.
A request is held until jk_ad takes it, except that a partition halting on
its stop point or an error may withdraw it, because jk_ad samples a request
only when it takes it. The partitions, their decoders and the FIFOs between
them are reset at the start of every frame, so no request of a stopped
slice survives into the next.

3.2 Arithmetic Decoder
----------------------

jk_ad keeps the 9-bit range and offset. The LPS subinterval is the product of
six range bits and five probability bits, placed at the bottom of the range,
so the compare of the offset with rLPS runs beside the subtraction from the
range. The renormalization shift of an LPS comes from a lookup beside the
product rather than a priority encoder after it, the range is shifted early,
and the offset shift is applied at the start of the next cycle. While a bin
decodes, jk_ad computes the updated estimates for both bin values and the
sums of their high bits, so a following bin on the same context only selects
between them. Bypass requests take up to four bins per cycle. A terminate
bin of 1 is checked against the partition's declared length. The rLPS
placement at the bottom of the range, the shift lookup beside it, the early
range shift and the late offset shift follow the partition engine
described in the same paper (Figures 7.2.3 and 7.2.4).

3.3 Context Store
-----------------

jk_ctx holds one bank per partition, each a jk_ram_1r1w of up to 128 words.
The loader of the gang's first engine issues the sixteen 64-byte reads of a
context image once per gang. The other engines of the gang only clear their
load status at the frame start and begin their load with the gang's first
image beat, so a frame that ends before its load, such as one with a HEADER
error, leaves no engine waiting.

Before the first engine asks for its load turn, its jk_bsfe reads the frame
header and every line of the length table and checks the entries of every
slice, so that a frame which fails its table check in any slice never reads
its image. The table beats come back in order, and each carries four entries.
A three-step pipeline beside the header checks registers the low half of
offset + L with the placement, idle-slice and in-table flags of each entry,
then the high half, then compares the end with the frame length, so the last
beat's result is ready when the header checks report. The other engines read
only the header and the two beats of their own entries. For an 8-slice frame
the first engine's header phase takes six reads instead of two, which costs
the frame the slowest of six read latencies before its load turn.

The beats are staged once for the whole block in jk_ctx_stage, which keeps a
FIFO per bank and broadcasts one context per bank and cycle to the banks of
every engine in the beats' engine mask. The banks of partitions 2 and 3 (64
and 94 contexts) are built as even and odd halves on two lanes each, so they
take two contexts per cycle, 32 and 48 cycles for a whole image. The loader
reads the lines of these two banks first, alternating between them, then the
lines of the small banks, and the three lines that feed no bank last. With
the beats back to back, partition 3's bank finishes 48 cycles after the first
beat and about 17 cycles after the last, and the load ends about 250 cycles
after its first memory read at a 200-cycle read latency.
A loader issues its reads only while it holds the staging unit's grant, and
the grant goes to one load at a time, the oldest request first. It passes to
the next load at the last image beat of the current one, once every FIFO has
room for a whole image, so the next gang's reads are out while the load ahead
is still written to the banks. The memory interface keeps one load's reads in
flight, so those reads reach memory as the data of the load ahead returns.
Each FIFO entry carries a tag of its load, and the entries of a load are
written only after the load ahead has been written, because the banks of
every engine share one set of write lanes and one engine mask.

The reads of a resume return as context beats too, with the resuming
engine's mask alone. jk_ctx_stage takes a beat only when its mask holds the
engine whose turn it is, and jk_ctx takes no beat after the 32 of its load
until the next load starts.

The FIFOs of partitions 0, 1 and 4 hold two beats, at least one image.
Partition 2's holds one image and two beats more (10 beats), and partition
3's one image and four beats more (16 beats), which covers the beats still
waiting in that bank at the last image beat of a load. A turn can therefore
pass when the load ahead still has two and four beats to write in these banks,
which takes up to 8 and 16 cycles. Deeper FIFOs would pass the turn sooner,
down to the last image beat, at 189 flops a beat.

A suspension and a resume reach the estimates through two ports of jk_ctx,
which share the bank ports with the partitions and are used only while these
are idle. A save read gives p1 and p0 of an image index two cycles after its
enable, and zero for an index that no context uses. A restore write reads the
context's word, keeps the shifts of the staged image and writes the new
estimates, with their MPS and q >> 1, two cycles after its enable.

3.4 Partition Front End
-----------------------

Every partition contains a jk_pe_front, which holds the partition's jk_ad with
its bank and substream wiring, a queue of four request tags, the CTU
position, the bin cap and the report registers. Each request carries a tag
chosen by the partition, such as its syntax element or the token slot it
fills, and the front end returns each result with the tag of its request,
because results come back in request order. After a decoder error the
requests behind it return nothing, and their tags are dropped one per cycle.

A bypass request counts its bins against the cap, a context or terminate
request counts one bin and the initialization none. The bins of a request
are taken off the count one cycle later, and the partition sees the headroom
saturated at seven, so the wide subtraction stays off the request path.
Every partition gates a request with the headroom before its FSM takes the
transition that follows the request. A request withheld at the cap thus
leaves the partition on that bin until the requests ahead of it have
returned, and the partition then raises BINCAP.

The front end also compares the stop point with the CTU position. Partitions
2 and 3 compare it in the same cycle. Partitions 0, 1 and 4 take it one
cycle late, and the compare is made with the position of the next cycle and
registered, so their request and push paths start at a flop.

Partition 0 waits for the result of each bin before its next request,
because every bin of the quadtree and the modes selects the next context.
It therefore takes at most one bin every two cycles. This does not limit the
engine, because partition 0 holds a small share of the bins and runs up to
four CTUs ahead of the partitions after it.

Partition 0 keeps its property grid, neighbor contexts and following node in
jk_pe_modes_context, and partition 1 issues its requests from
jk_pe_prediction_issue while jk_pe_prediction builds and queues the records.
A record is registered before it enters the record FIFO, because the push
follows late from the result. The space for it is reserved when its CTU
or CU starts, so the staged record never finds the FIFO full.

3.5 Level Partition
-------------------

jk_pe_lvl decodes each coefficient group in two parts. Its group FSM issues
the greater1 flags one per cycle and, once the last flag has returned, the
greater2 flag. The group then passes to the run unit, jk_pe_lvl_run, which
decodes the group's bypass run: the signs, then for every coded coefficient
the unary part followed by its fixed-length suffix or by the EG(k + 1)
escape. No context bin falls inside the run, so the run unit asks jk_ad for
up to four of its bins per cycle and parses a variable number of them.
Requests pass to the front end through a one-entry hold register that keeps
their tag, and a request longer than the cap headroom is cut to it, so the
cap error is raised on the exact bin.

A bypass bin that is decoded but not consumed would move the decoder past
the next group's first context bin. The run unit therefore requests only
bins that the syntax is certain to consume. It keeps a lower bound on the
length of the run and requests up to four bins per cycle while the bins
requested stay below it. The bound is the bins parsed so far plus the
minimum still to come, given below for the element being parsed. Later
coefficients count 1 + k each, because k never falls within a group. A full
group of four unary bins can be requested although the unary part may end
at its first bin, because the bins after the 0 belong to the suffix or to a
later coefficient, and the bound counts both. Until the greater2 flag
returns, the first greater1 position counts as uncoded.

.. table:: Minimum bins still to come in a run

   ===============================  ============================================
   Element being parsed             Minimum bins still to come
   ===============================  ============================================
   signs                            signs left, plus 1 per coded coefficient
   unary part                       1 + k for it and for every later one
   fixed-length suffix              suffix bins left, plus 1 + k per later one
   escape prefix, o ones so far     k + o + 2
   escape suffix                    suffix bins left, plus 1 + min(k + 1, 4)
                                    per later one
   ===============================  ============================================

The bound is exact once the last coded coefficient has reached its suffix,
or at once for a group without coded coefficients. The next group's first
greater1 request then follows the run's last request.

Results arrive two cycles after their request, so requests are issued
every cycle while the bound stays four or more bins ahead of them. In one
cycle the parse takes the available signs, or the rest of a unary part, an
escape prefix or a suffix, up to four bins. A unary part may thus end inside
a group of four, and a suffix may straddle two groups. Bins left over are
carried to the next cycle, and at most 12 bins of the run are requested
ahead of the parse. Arriving bins join the carry register and the parse
reads only that register, which keeps the decoder's result and its
qualification off the parse. The bound is registered as well, so a result
that arrives in cycle t is parsed in t + 1, raises the bound in t + 2, and
the bins it allows arrive in t + 4. The Rice update of a level takes effect
before the next coefficient's unary part is parsed.

A bypass request that meets a read fault or the end of the substream
reports the fault for all its bins. The run unit therefore never lets one
request hold both the bin of a SYNTAX error and a later bin. While an escape
prefix lasts, the bound leaves out the later coefficients and never reaches
past the prefix's sixteenth bin. An escape suffix of 14 bins or more, the
shortest that can take a level past 32767, also leaves the later
coefficients out of the bound until it is parsed, so a request ends at its
last bin. A decoder error is reported only after the bins carried ahead of it
have been parsed, so the partition reports the error of its earliest bin
(Jackstay-CABAC Bitstream Format, section 8.1).

4. Slice Engine
===============

4.1 Data Flow
-------------

Partition 0 walks each CTU's quadtree and pushes one CU descriptor per CU
into two FIFOs of 256 entries, one for partition 1 and one for partition 2.
A CTU of 64 8x8 CUs fills 64 entries, so the FIFOs hold four worst-case CTUs,
and partition 0 may start CTU n only after CTU n - 4 has committed. Partition
2 passes TU descriptors, each carrying its TU record, through a FIFO to
partition 3, which passes them with the coefficient-group maps to partition
4. End-of-CTU tokens travel the same chain, so each partition knows the CTU
boundaries without a side channel.

4.2 Record Assembly and Commit
------------------------------

The assembler takes, for each CTU, partition 1's records up to its end
marker and then partition 4's records up to its end marker, and passes one
record per cycle to the engine's lane in jk_rec. Partitions 1 and 4 depend
on partition 0 only, and the CU FIFOs hold four worst-case CTUs, so neither
can block the other through the assembler.

A CTU commits when all five partitions have reported it finished (for the
slice's last CTU, after its terminate bins), the assembler has passed its
last record, its records fit the slice's region, and it lies before the
frame's earliest error. The engine keeps its byte and CTU counts at the last
commit and at the start of its current row.

4.3 Neighbors and Wavefront
---------------------------

Partition 0 produces the properties of each CTU's bottom 8x8 row. They are
staged until the CTU commits and then passed through jk_gang to the engine of
the next row. jk_gang holds a four-entry queue in front of every engine, so
that neither the properties nor the ready cross the engine array in one
cycle. A property reaches the next engine one cycle after it leaves, and a
row end sent without a property travels in the same queue behind the
properties before it. The first engine of a gang writes what it receives
from the gang's last engine into its line buffer, a jk_ram_1r1w of
ceil(MAX_WIDTH / 64) words of eight 8-bit entries. Every other engine takes
its top neighbors from a small FIFO fed by the engine before it. A gang of
one engine feeds its own line buffer. Partition 0 may start CTU (r, x) when
CTU (r - 1, x + 1) has committed, or row r - 1 has ended.

The line buffer has a read and a write port for the save area, each a word
a cycle while the wavefront does not use the buffer. A read gives its word
two cycles after its enable. jk_se_neighbor pulses line_row_end in the cycle
after the last property of a row from the previous engine is written. At a
resume, line_row_loaded counts the loaded row as a row that the previous
engine has ended, so the first row of the next group reads it as its top
neighbors.

4.4 Errors and Stop
-------------------

A partition that finds an error reports its CTU and stops. The engine keeps
its earliest error in raster order (row, column, then partition, with
BUDGET ranked after all partitions) and reports it to jk_sched, which keeps
the earliest across the gang and broadcasts it. Each partition compares its
current CTU and its own index with the earliest known error, and works on a
CTU only while it lies before that point. Lower partitions therefore finish
the erroneous CTU and higher ones the CTU before it, which gives the
specification's result. A result that returns after the stop point has
reached its CTU, such as partition 4's terminate bin of a slice's last CTU,
is discarded, and the partition reports nothing more for that CTU. A stopped
partition keeps taking and discarding its
inputs, so no other partition or engine is blocked by it.

4.5 Limits
----------

Each partition counts its bins in the current CTU and raises BINCAP instead
of decoding bin number cap + 1. The watchdog of an engine counts consecutive
cycles in which the engine has work and no engine of its gang advances, and
raises WATCHDOG at the programmed limit. An engine advances in a cycle in
which a partition decodes a bin or finishes a CTU, the record assembler takes
a record, commits a CTU or passes a record to its lane, the neighbor port
moves a property, or a read returns to the engine. jk_gang forms the OR over
each gang from registered copies, so the count restarts at once when the
engine advances and two cycles after another engine of the gang does. A slice
that waits for the rows of the slices above it therefore never fires while
they are decoded, and a hung partition, a memory that stops answering or a
neighbor that never delivers is detected once every engine of the gang has
stopped.

5. Memory Interface
===================

jk_memif issues reads of one or two 32-byte beats over 16 IDs, with at most
32 outstanding. A read takes a free ID, or one with a single read
outstanding, and per-ID FIFOs of slot numbers steer the returning beats.
Every requester issues a read only when it has landing space reserved for
the data, so returned data always drains at once and no waiting requester
can hold the slots that another needs. Context loads own 16 slots and are
served one at a time. All other reads share the other 16 slots. The arbiter
serves the context load first, then header and descriptor reads, then the
prefetch streams round-robin. The return bus likewise drains a completed
context read ahead of the round robin of the other slots, so the stream
reads of running engines do not spread a load's beats. Every request is
checked against its channel's window. A refused read returns poisoned data
and a refused write fails. Record writes of one lane are combined into
64-byte bursts.

Each prefetch stream of jk_bsfe keeps a 64-byte buffer of two 32-byte halves
and issues a read only for a free half, or one two-beat read when both
halves are free at a line start. A stream therefore never has more than its
64 bytes in flight and holds no read slot beyond its buffer. Reads in flight
beyond the buffer would let data that a stream cannot take wait in the
shared slots, and the streams of engines waiting on the wavefront could then
hold all of them (Design Review Results, section 3, fault 2.1). The cost is
a rate of at most 64 bytes per read latency for each stream, about 1.3 bits
per cycle at a 400-cycle latency, and the bit-stream front-end unit test
measures the rate at 200 cycles.

6. Admission and Completion
===========================

A channel's head frame is admitted only when its output ring has free space
for the frame's whole reservation, as the interface specification lays it
out. A frame whose descriptor check failed (a DESC frame) still needs the 64
bytes of its completion entry, and it is retired without engines, in order
with the other frames of its channel. Its error is detected when it is taken
from the head with those 64 bytes reserved, because until then a disable of
the channel or a write of its ring registers can still remove it. The frame
retires within 2,000 cycles of the take.

In jk_sched, jk_sched_admit picks the channel, holds the head-of-line
reservation and shows the head. jk_sched_commit, which it contains, checks
each channel's output-ring room in JK_CREDIT_STAGES (3) register stages, one
channel a cycle, and then commits the picked frame, allocates its slot and
ring space, and starts its gang. The fetch unit holds a new head out of ready
for as many cycles, so a verdict made on an old head is never taken for a new
one.

The completion path keeps that bound when one channel sends nothing but bad
descriptors while every other channel completes frames, so it takes a new
completion entry while earlier ones are still being written. jk_sched_retire
hands the entry of a ready frame slot to jk_rec without waiting for the
answers to earlier entries, and its answer FIFO matches the answers to the
slots in hand-over order. Ready slots are handed over in turn, starting
from the slot after the one handed over last, so a ready slot waits for at
most F - 1 other entries (31 in the default build) and a run of completions
in low slots cannot hold back a high one. Each frame retires and frees its
slot on its own answer. Frames of a channel still become visible in admission order, so
OUT_PRODUCER and IRQ_STATUS.COMPLETE advance only over contiguous retired
frames.

jk_rec forms the line address of the entry on offer while the entry before
it is still being sent, and it takes a new entry when its send stage is free
and fewer than JK_COMPLETION_OUTSTANDING (8) entries are unanswered. The
eight words of an entry leave on the completion lane as one 64-byte line.
jk_memif answers every completion line in the order the line left its line
queue. A line refused by the window check is answered when it reaches the
front of the order queue, and a written line with the next write responses
on ID NUM_ENGINES, since AXI4 returns the responses of one ID in order. The
completion lane pushes no line while 8 of its lines are unanswered, so the
order and response queues never overflow. A failed completion write is
retried and, after its third attempt, stops the channel as the interface
specification describes.

The stages of an entry are given below.

.. table:: Completion path stages

   ==============================  ===============  ===================================
   Stage                           Unit             Cycles
   ==============================  ===============  ===================================
   Pick of a ready slot, entry     jk_sched_retire  3
   build and offer
   Line address in two halves      jk_rec           3, beside the previous entry's send
   Send of the eight words         jk_rec           8 or more, one entry every 9 at best
   Line queue and write issue      jk_memif         2 or more, shared with record lines
   Write response                  memory           50 to 400 in the testbench
   Answer to jk_sched              jk_memif,        4 from the response
                                   jk_rec
   ==============================  ===============  ===================================

7. Interfaces Between Units
===========================

The main internal interfaces are given below. Valid and ready pairs follow
the AXI stream rules.

.. table:: Internal interfaces

   ==========================  ==============================================
   Interface                   Signals
   ==========================  ==============================================
   Read request (per           m_read_valid, m_read_ready, m_read_address,
   requester to jk_memif)      m_read_beats, m_read_channel (and the gang
                               mask for context reads)
   Read return (jk_memif to    return_valid, return_kind, return_engine_mask,
   all requesters)             return_data, return_poison,
                               return_poison_window
   Record lane (jk_se to       m_lane_valid, m_lane_ready, m_lane_data,
   jk_rec)                     m_lane_end, and for preemption m_lane_save,
                               m_lane_address, m_lane_seek
   Write lane (jk_rec to       write_valid, write_ready, write_address,
   jk_memif)                   write_data, write_channel, write_flush,
                               lane_idle, lane_failed, lane_clear
   Completion entry (jk_sched  completion_valid, completion_ready,
   to jk_rec)                  completion_channel, completion_offset,
                               completion_data, completion_done,
                               completion_failed
   Completion answer           completion_answer_valid,
   (jk_memif to jk_rec)        completion_answer_error
   Engine start (jk_sched to   start_valid with channel, frame address and
   jk_se)                      length, slices, slice index, rows, bin cap,
                               region size, gang mask and first flag
   Engine status (jk_se to     header_done, header_error, error_valid with
   jk_sched)                   status, row, column and rank, slice_done,
                               committed_bytes, committed_ctus
   Frame stop (jk_sched to     frame_stop_valid, frame_stop_row,
   jk_se)                      frame_stop_column, frame_stop_rank
   Gang status (jk_se to       progress, and gang_progress back to each
   jk_gang and back)           engine
   Suspension (jk_sched to     suspend_request, suspend_group_valid,
   jk_se)                      suspend_group, and start_resume and
                               start_save_address with a start
   Suspension status (jk_se    suspend_ready, remaining_bits,
   to jk_sched)                suspend_answer_valid, suspend_answer_take,
                               suspend_answer_group, suspend_done
   Bank save and restore       save_read_enable, save_read_index,
   (within jk_se, to jk_ctx)   save_read_data, restore_write_enable,
                               restore_write_index, restore_write_data
   Line buffer save and        line_read_enable, line_read_index,
   restore (within jk_se, to   line_read_data, line_write_enable,
   jk_se_neighbor)             line_write_index, line_write_data,
                               line_row_end
   Decoder state (within       decoder_range, decoder_offset,
   jk_se)                      decoder_restore_valid, decoder_restore_range,
                               decoder_restore_offset, stream_bit_count,
                               stream_remaining_bits, stream_resume,
                               stream_restore_valid, stream_restore_bit_count
   Bin request (partition to   s_bin_valid, s_bin_ready, s_bin_kind,
   jk_ad)                      s_bin_context, s_bin_count
   Bin result (jk_ad to        m_bin_valid, m_bin_values, m_bin_count,
   partition)                  m_bin_error, m_bin_status
   Bits (jk_bsfe to jk_ad)     bits_window, bits_valid, bits_past_end,
                               bits_poison_window, bits_poison_read,
                               bits_length_zero, bits_at_end, bits_consume
   ==========================  ==============================================

8. Layout
=========

The layout build is ``e2c4`` of ``rtl/builds.list``: two engines, four
channels and MAX_WIDTH 8192. ``make pnr-synth`` synthesizes it flat under the
layout's SDC, and ``make pnr`` lays out that netlist whole and flat, checks
the routed design and proves its netlist equal to the RTL, so the paths
between units are timed as they are placed. One ``config.mk`` and one SDC in
``syn/pnr`` hold every setting, on the ASAP7 platform of the stock flow, at
the WC corner (0.63 V, 100 C) and the BC corner (0.77 V, 25 C). The core is
sized for 40 % utilization with a square outline. Setup and hold are
repaired after the clock tree and again after global routing. The routed
netlist is written to ``build/pnr/e2c4/routed.v``, and without fill and tap
cells to ``build/pnr/e2c4/routed_logic.v``.

8.1 Constraints
---------------

The clock period is 1.876 ns (533 MHz). Every input but the clock, the reset
included, and every output carries a maximum delay of 20 % and a minimum
delay of 5 % of the period. The reset input is sampled by one register in
jk_cabac and reaches each unit through a register of its own (section 2), so
it is constrained like any other input and the layout has no hooks of its
own for it. The final check reads the port delays back from the routed
design's SDC.

8.2 Macros
----------

jk_ram_1r1w maps an array of more than 4,096 bits with at most 128 words to
the platform's ``fakeregfile_128x64`` register file (one read port, one write
port, the write mask tied high), one macro for each 64 bits of width. Smaller
arrays are flops. ``rtl/jk_rf_128x64.v`` is the project's simulation model of
the macro. No wrapper maps to ``fakeram``, whose single port cannot read and
write in the same cycle. The platform has only a typical timing model of the
macro, so both corners time its arcs at typical conditions. The instances of
the e2c4 build are listed below.

.. table:: Register-file macros of the e2c4 build

   ================================  ===============  ==================
   Array                             Macros per unit  Count in e2c4
   ================================  ===============  ==================
   Context banks 0 to 4 (jk_ctx),    7                14
   banks 2 and 3 in two halves
   Line buffer (jk_se_neighbor)      1                2
   Read return buffer, 256 bits      4                4
   wide (jk_memif)
   Total                                              20
   ================================  ===============  ==================

The macro has some 200 pins on M4 along one edge, beside its own M4 supply
bars. The macros are placed by the project's own script
(``syn/pnr/macro_place.tcl``), not by the flow's macro placer, whose places
let the router stack the vias of neighbouring pins on one M5 track and left
several hundred shorts. The script places each macro unrotated, in rows with
10 um channels from the lower left corner of the core, with its pin column
halfway between two M5 tracks, and blocks M5 over a strip along that column.
The router then reaches every pin along M4 from the channel. In the e2c4
layout the 20 macros fill one row along the bottom edge of the core.

8.3 Results
-----------

The e2c4 build, synthesized under the layout's SDC by ``make pnr-synth``,
has 309,757 cells, 68,392 registers and 20 register-file macros. Its worst
slack at the slow corner is -186.2 ps in the synthesis timer's ideal-clock
report and +5 ps in its layout estimate. The ideal-clock report takes wire
loads by fan-out and leaves the nets of high fan-out unbuffered, so its
negative slack does not carry over to the layout, where every path meets the
clock at both corners.

``make pnr`` passes when every signal net with two pins or more has wires,
the router's design rule check after fill finds no violation, setup and hold
slack are not negative at either corner, every port but the clock has a
minimum and a maximum delay, and the routed netlist is proved equal to the
RTL. The proof takes two steps. The synthesized netlist is proved equal to
the RTL as a whole, and the routed netlist without fill and tap cells is
then proved equal to the synthesized one register by register, because the
layout keeps every register that is read under its name. Each step runs
again on a copy of its netlist with a planted difference, and the step
fails unless that copy is reported as not equal.

The layout of the release's RTL passed. Its final check is listed below.

.. table:: Final check of the routed e2c4 layout (``make pnr``)

   ==========================  ===================================
   Figure                      Value
   ==========================  ===================================
   Setup slack, WC             +199.4 ps
   Hold slack, WC              +46.8 ps
   Setup slack, BC             +957.6 ps
   Hold slack, BC              +18.2 ps
   Signal nets routed          331,876 of 331,876
   Design rule violations      0
   Ports with both delays      all 811 but the clock
   Proof of routed netlist     equal, in two steps, and both
                               planted differences reported
   ==========================  ===================================

The layout took 476 s on four threads and has 326,138 cells, fill and taps
included. The first step of the proof took 415 s and its planted
difference 1,255 s of a 3,600 s budget, and the second step took 12 s and
its planted difference 11 s.

8.4 Gate-Level Simulation
-------------------------

``make gates`` runs two testbenches on the netlist of the e2c4 build in the
team simulator, with the platform's cell models without their timing and the
project's model of the register-file macro. Every register of the netlist
starts unknown. The make variable GATE_NETLIST names the netlist, by default
the routed one that ``make pnr`` leaves in ``build/pnr/e2c4/routed.v``. When
the file is absent, the target fails with its name and falls back to no other
netlist. A copy of the netlist gets the three build parameters declared on its
top module, so that both testbenches instantiate it as they do the RTL, from
one shared instance. The copy stops the run when an instance passes other
values.

The reset check holds the reset for 32 cycles with the ports idle and then
fails on any unknown handshake output or interrupt in the next 64 cycles. It
also fails when no control output is unknown before the first clock edge,
since the run would then not have started from unknown values.

top_e2c4_frames runs a one-slice and a two-slice frame on each of the four
channels end to end, with 10 % AXI4 backpressure. The top-level testbench is
compiled with JK_TB_PORTS_ONLY, which leaves out the scheduler, engine and
load monitors, because they read unit ports that a flat netlist does not
keep. The scoreboard works from the block's ports and the memory model. It
compares every completion entry, committed record, output ring word, final
register and interrupt with the reference model, and ENGINE_BUSY must once
show both engines owned. The checks that need the monitors (the engine-cycle
counters against the scheduler's starts, the retire bound, and the gang
starts and completion hand-over) print a line saying that they did not run.
Of the bound checkers only that of the AXI ports is compiled. The same test
runs at RTL in ``make test``, in the same mode, in both simulators.

The earlier run of top_e1_frames on a hierarchical one-engine netlist was
dropped. It added only the monitors' checks, on a netlist that is not the
one laid out.

Both runs of ``make gates`` passed on the routed netlist of the layout of
section 8.3 and on the synthesized netlist of ``make pnr-synth`` of the same
RTL, the latter named by GATE_NETLIST. The results are listed below, with
the cycle counts of the team simulator's RTL run of the same test.

.. table:: Gate-level results of ``make gates`` on the release's RTL

   ============  ===============  =======  ===============================
   Netlist       Testbench        Cycles   Result
   ============  ===============  =======  ===============================
   synthesized   reset check      96       passed, 11 control outputs
                                           unknown before reset
   synthesized   top_e2c4_frames  14,322   passed, 8 frames, 0 errors
   routed        reset check      96       passed, 11 control outputs
                                           unknown before reset
   routed        top_e2c4_frames  14,322   passed, 8 frames, 0 errors
   ============  ===============  =======  ===============================

The runs on netlists of the first layout of the e2c4 build, on an earlier
RTL in which the reset input reached every control register directly, also
took netlists written from the layout flow's design once placed and once
after clock tree synthesis, and all passed. On a copy of the routed netlist
of that layout with an inverter placed on m_axi_araddr[7],
top_e2c4_frames failed with 40 errors, as it should. That planted
difference was not run on the release's netlist. The reset check looks only
for unknown outputs, so it cannot catch an output that is known but wrong.

9. Preemption
=============

This section describes preemption, a later feature. Every unit of the RTL
has its share of it, but the first engine of a gang does not yet offer
suspension to the scheduler, so no frame is suspended.

A running frame can be suspended at a row-group boundary. Its gang saves the
state of every slice to the channel's memory and is freed, and the frame is
later resumed on any free aligned gang of its width, which need not hold the
engines it left. The records, completion entry and status of a resumed frame
are exactly those of an uninterrupted decode, so every check of the output
applies unchanged. The reference model gives the state of every slice at each
boundary and decodes a frame resumed from it, and the testbench compares the
save area with that state.

9.1 Row-Group Boundary
----------------------

Row group j of a frame of S slices holds rows jS to jS + S - 1, one row of
each slice. A suspension takes effect at the end of one row group, the target
group. Every partition of every engine finishes its slice's row of that
group, and none begins a CTU of the next group. Partition 0 of the first
engine runs ahead of the gang, so the target group is the group of the row
that it began last when the suspension is requested. An engine that is still
on an earlier group finishes that row and then its row of the target group.

At the boundary the neighbor FIFOs between the engines are empty, and the
first engine's line buffer holds the properties of row jS + S - 1, which are
the top neighbors of the next group's first row. The last row group of a
frame is never a boundary, and a request that falls in it lets the frame
finish.

9.2 Slice State
---------------

Only the items below cross a row boundary within a slice, so they are all
that a suspension saves of it.

.. table:: State of a slice at a boundary

   ================  ====================================================
   Item              Content
   ================  ====================================================
   Context banks     both 15-bit estimates of every context of the five
                     banks, by context image index
   Decoders          range, offset and bit count of each of the five
                     decoders (Jackstay-CABAC Bitstream Format, section
                     3.2)
   Committed counts  bytes and CTUs of the records written so far
   Ended             the slice owns no row after the boundary
   ================  ====================================================

The adaptation shifts are not saved, because the resume takes them from the
frame's context image again. The bit count is measured from the start of the
partition's substream, so a resumed stream continues at the same bit. A slice
that has ended keeps only its counts. The gang also saves the first engine's
line buffer, one 8-bit property for each 8x8 column of the frame width.

9.3 Save and Restore
--------------------

A channel that allows preemption has a save area at SAVE_BASE, inside its
window. The area holds for each slice a 1 KB context block, with one 32-bit
word per context at its image index, and a 64-byte state block. It also holds
one line-buffer block of ceil(MAX_WIDTH / 64) 64-bit words, which is 1 KB at
a MAX_WIDTH of 8192. At eight slices the area takes 9,728 bytes, within
three 4 KB granules. Its layout is given in the interface specification,
section 10.10. A save area holds one frame, so a channel has at most one
frame suspending or suspended.

To suspend, each engine waits until it has reached the boundary and its
record lane has flushed. It then reads its banks out through their read
ports, which its idle partitions no longer use, and writes its context and
state blocks through its own record lane. The final engine reaches the
boundary last and is still sending the properties of its row while the
others save. The first engine therefore writes the line-buffer block only
after jk_gang has written the final engine's last property of the target
group into its line buffer. The gang is freed as at retire, once every write
of the frame has its response and the engines' reads have drained. The frame
keeps its frame slot and its output reservation, so the order in which the
channel's frames become visible does not change.

To resume, the gang reads the frame header and the length table again and
stages the context image once, as at a start. Each engine loads its context
block into its banks, merged with the image's shifts, and sets each decoder
from its state block without the initial 9-bit read. It starts each
partition's stream at the saved bit count and continues its record lane at
the slice's committed byte count. The first engine loads its line buffer from
the line-buffer block. The engines then begin the next row group on the
normal wavefront, two CTUs apart. A slice that has ended is not restarted.

The engine-cycles of a suspend and of a resume are charged to the frame's
channel like decoding.

9.4 Policy
----------

Preemption adds the registers below, which the interface specification,
section 5, defines.

.. table:: Preemption registers

   =================  =======  =================================================
   Register           Page     Content
   =================  =======  =================================================
   CONTROL.PREEMPT    channel  allows the channel's frames to be suspended
   SAVE_BASE          channel  4 KB granule of the save area, checked at enable
                               to place the whole area inside the window
   SUSPENDS           channel  count of the channel's suspensions
   PREEMPT_THRESHOLD  global   threshold T in engine-cycles
   =================  =======  =================================================

A frame qualifies for suspension when its channel is enabled with PREEMPT set,
which the enable rules allow only with the save area inside the window, the
channel's deficit is below -T, no error of the frame has been flagged, and the
channel has no frame suspending or suspended. The interface specification,
section 10.9, gives the full conditions. While a head with credit holds the
head-of-line reservation, jk_sched requests the suspension of the qualifying
frames on the reserved block. It makes at most one request per channel, for
the frame on the lowest engine, and marks the channel as suspending from the
request, so that two frames of one channel never share its save area.

With preemption enabled, the reserved block is the aligned block of the
head's size with the fewest busy engines whose frames do not qualify, then
with the fewest busy engines, then with the lowest index. The frame that is
cut is then an expensive frame of a channel far over its share rather than
cheaper frames on a lower block.

A request, once made, is carried out at the end of the target group even if
the reservation has gone in the meantime, unless an error intervenes or the
frame is near its end. A boundary is used only when at least two row groups of
the frame follow it and the frame's remaining declared substream bits (the
partitions' lengths less their bit counts) exceed what the gang could decode
at its peak rate within the suspend bound of section 9.5, which the interface
specification, section 10.9, puts at 60,000 bits per engine. Otherwise the
request lapses and the frame runs on, so a suspension never ends later than
the frame would have. The reservation is the one signal that a channel with
credit is waiting for engines, so no other trigger is needed. T keeps frames
of similar cost from being cut where deficit round robin already shares the
engines well.

A suspended frame is its channel's head for selection, ahead of both
descriptor slots. It needs no output-ring check, because its reservation is
held. It is selected by deficit like any head, takes and holds reservations,
and can take over a narrower reservation. Every start and every resume runs
at least one row group before its next boundary, so each resume makes
progress and two channels cannot pass a gang back and forth without
decoding.

A suspended frame is in flight. While RUN is 1, a channel with a suspended
frame is backlogged and can hold credit whatever its ENABLE and STOPPED, so
the frame is still selected and resumes. Clearing ENABLE does not stop the
resume, and the channel reports idle only after the frame has retired. When
the channel stops on a failed completion write, a suspended frame younger
than the failed one is discarded without resuming and its slot is freed,
while an older one is resumed and finishes. Clearing RUN holds resumes as it
holds starts, and a reset discards every suspended frame.

9.5 Errors and Bounds
---------------------

An error flagged before the boundary takes precedence. The suspension is
then dropped and the frame ends as section 4.4 describes. A save write that
fails or is refused by the window check ends the frame with status WRITE. A
restore read that fails or is refused ends it with status RESTORE, code 12
(interface specification, section 10.12). Both results are imprecise
and report zero records, like WRITE, and both are detected at the failing
response and retired within 2,000 cycles of it. The dependency watchdog
counts only while the engine decodes, so a save or a restore cannot fire it.

The bounds of preemption are given below. They are measured at the top
level.

.. table:: Preemption bounds

   ==========  ================================================================
   Item        Bound
   ==========  ================================================================
   Suspend     gang free within 2,000 cycles of the last engine reaching the
               boundary, with a write latency of at most 400 cycles
   Resume      every engine of an 8-slice gang restored with its streams
               filled, and the first engine decoding, within 4,000 cycles of
               the gang's allocation, at a 200-cycle read latency
   Throughput  at least 10 bins per cycle in the throughput scenario with
               preemption enabled on every channel at the reset threshold
   ==========  ================================================================

The resume bound covers about 1 KB of context and 64 bytes of state per slice,
loaded one engine at a time, with the context image read once, the header read
again and one line buffer. A suspension costs more than its save and restore.
The engines that reach the boundary first stand idle while the final engine
finishes its row, and at the resume the engines start two CTUs apart on the
wavefront, which costs about S(S - 1) CTU-engine-times each way. The reset
value of PREEMPT_THRESHOLD, 1,048,576 engine-cycles, is chosen with these
costs counted (interface specification, section 10.13). The fairness target is
measured with preemption enabled and the threshold that each test states. With
preemption, the largest frame that a channel can be ahead or behind by in a
window is replaced by the threshold plus one row group of that frame and its
suspend and resume.
