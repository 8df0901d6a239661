.. ============================================================================
.. design_review.rst
.. Faults found in the plan and their cover
.. ============================================================================

=====================
Design Review Results
=====================

1. Scope
========

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. A second review of the plan and the
requirements followed, the held-credit rule of fair selection was reviewed
again when it entered the design, and the descriptor slots, the release of
the reservation, the registered reset and preemption were reviewed before
they were built. Each fault below was shown with a concrete failing case.
The table gives the case, its severity, the fix taken into the design and
the test or run that covers it. Where the covering test does not exist yet
or fails, the last column says so, and the fault is listed in the known
issues.

2. First Review
===============

The faults of the first review are given below.

.. list-table:: First review
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A CTU of 64 8x8 CUs with about 190 coded TUs deadlocks the record
       assembler if it drains partition 2's TU records before partition 4's
       records.
     - high
     - TU records travel with the TU descriptors from partition 2 through
       partitions 3 and 4, and partition 4 emits each ahead of its
       run-level records. The assembler drains partition 1, then partition
       4, per CTU.
     - Slice-engine test (``jk_se``), dense CTU case with the lane stalled,
       and ``top_dense_ctu``, whose frames in one and two slices hold only
       CTUs of 64 8x8 CUs with every TU coded, with the write channels held
       low in 80 % of cycles.
   * - 2
     - An even split of the frame budget fails legal frames (2160p in four
       slices has 9, 9, 8 and 8 rows).
     - high
     - The descriptor declares a budget per CTU row, and slice s gets
       ceil((R - s) / S) rows of it.
     - Top-level test ``top_budget``: 3840-wide frames in four slices at
       exactly their budget, and a frame with fewer rows than slices.
   * - 3
     - A context load needs about 1,600 cycles with one ID and two reads
       per ID.
     - high
     - Context loads own 16 return slots, reads complete in any order, the
       context set is at most 256 words, the banks of partitions 2 and 3
       are written as even and odd halves, the image lines of those banks
       are read first, and a load's beats leave the memory interface ahead
       of stream beats.
     - Context store unit test (``jk_ctx``, 249 cycles at 200-cycle
       latency, with the loads of four gangs overlapped) and
       memory-interface unit test (``jk_memif``). At the top level
       ``top_ctx_two_gangs`` (two gangs loading together) and
       ``top_ctx_eight_gangs`` (eight one-slice gangs starting together)
       report every load time and the wait before it and check both against
       section 10.5 of the interface specification. Both pass in both
       simulators, the worst load at 293 cycles (``top_ctx_eight_gangs``,
       Verilator).
   * - 4
     - Fairness read as 5 % of the total lets a weight-1 channel starve.
     - high
     - 5 % is relative to the channel's weighted share over every window
       of 100 frames of the channel.
     - ``top_fairness``: weights 1, 1, 2 and 4, gangs of 1 to 8 engines,
       every window of 100 frames of each channel within 5 %, with the
       engines that a reservation holds idle charged to its holder, and
       ``top_credit_fetching``, the same rule for weights 4 and 1 with a
       400-cycle descriptor fetch. ``top_credit_fetching`` passes in both
       simulators on the held-credit rule, and ``top_fairness`` fails in
       Verilator (item 1 of the known issues). The full-size run, ``make
       fairness-full``, gives every channel whole windows of 100 frames and
       fails in both simulators on the weight-1 windows (item 13 of the
       known issues).
   * - 5
     - The 2,000-cycle retire bound cannot hold from the first error flag
       when a row above still has to finish.
     - high
     - The exact raster-order result is kept, and the bound starts when
       the frame's first error in raster order becomes final. The interval
       from the first flag is reported, and the reading is an open
       question.
     - Every top-level test with bad frames checks the 2,000 cycles from
       the final error and reports the interval from the first flag.
       ``top_isolation_paced`` holds 40 bad frames of every kind, sent to
       the end of the run, to the bound while a consumer is stopped, and
       ``top_isolation_loaded`` does the same with the engines loaded by
       paced channels of mixed gang widths (a known failure, item 4 of the
       known issues).
   * - 6
     - Update, mean, product and compare on one context in one cycle take
       about twice the clock period.
     - medium
     - Both next states and the high bits of their mean are computed while
       the bin decodes, and the bin selects one. The product uses six bits
       of range and five bits of probability.
     - Timing run of the arithmetic decoder alone (``make synth-unit
       UNIT=jk_ad``), and back-to-back same-context bins in its unit test
       (``jk_ad``).
   * - 7
     - A 64-byte prefetch buffer with space reserved at issue gives about
       1.3 bits per cycle per partition at 400-cycle latency.
     - medium
     - Replaced by fault 2.1 of the second review. Reads are issued only
       with landing space reserved, in 32-byte units, so the buffer keeps
       two reads in flight. The per-partition figure is measured.
     - Bit-stream front-end unit test (bits per cycle at 200-cycle
       latency) and the slice-engine test's stall counts.
   * - 8
     - The committed counts of a WRITE or WATCHDOG frame depended on
       response timing.
     - medium
     - Both report zero committed CTUs and bytes with the failing slice as
       the location.
     - Top-level tests ``top_write_error`` (SLVERR on a record line and on
       a completion line) and ``top_watchdog`` (a memory that withholds a
       partition's reads).
   * - 9
     - A reservation larger than the output ring could never be admitted.
     - medium
     - The descriptor check fails such a frame with DESC.
     - Scheduler unit test, and ``top_budget`` (such a descriptor followed
       by a good frame).
   * - 10
     - The wavefront rule within a row allowed one CTU in the engine at a
       time.
     - medium
     - The wavefront applies across rows only. Partition 0 runs up to four
       CTUs ahead of the last commit.
     - Slice-engine test (``jk_se``) checking the four-CTU lead.
   * - 11
     - The line buffer is one word short when MAX_WIDTH is not a multiple
       of 64.
     - low
     - Depth and column counters are ceil(MAX_WIDTH / 64).
     - Slice-engine test in the MAX_WIDTH = 2000 build (``jk_se_w2000``)
       with a 2000-wide frame over several rows, and the top-level builds
       ``top_e1c1w1920``, ``top_e2c3w4100``, ``top_e3c4w2000`` and
       ``top_e6c3w1920`` with frames at and 8 samples below MAX_WIDTH over
       several rows.

3. Second Review
================

The faults of the second review are given below. All six held for the plan.

.. list-table:: Second review
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 2.1
     - Streams of engines waiting on the wavefront hold all 32 read slots
       with data they cannot drain, and the engine they wait on starves.
     - high
     - Every read is issued only with landing space reserved at its
       requester, so a returned slot always drains. Context loads own 16
       slots and all other reads share the other 16.
     - Memory-interface unit test (``jk_memif``), whose streams that never
       drain do not block the others, and ``top_wide_long_streams``
       (8-slice frames with long substreams beside narrow frames, with no
       starvation and no watchdog).
   * - 2.2
     - An 8-slice frame that fails early idles a reservation for many
       cycles and is charged almost nothing, starving a narrow channel.
     - high
     - The engine-cycles that a reservation holds idle are charged to the
       waiting frame's channel.
     - Scheduler unit test (``jk_sched``), full-width reservation case with
       the idle engine-cycles charged, and ``top_wide_header_errors``
       (8-slice frames with header errors among long 4-slice frames of two
       other channels, whose narrow channels keep their share). The latter
       fails in Verilator with one narrow channel at 92.6 % of its share over
       the test's one window of ten frames (Known issues document, item 39).
   * - 2.3
     - Disabling the channel that holds the reservation leaves the
       reservation in place and stops every other channel.
     - high
     - Disable cancels the reservation and discards the head slot and any
       descriptor read in flight. The consumer index advances only at
       admission or DESC retirement.
     - Scheduler unit test (head slot and reservation cancel cases), and
       ``top_disable_reserved`` (a descriptor read in flight and a head
       slot discarded while an 8-slice frame waits).
   * - 2.4
     - A CTU commits before a slower partition reports a TERMINATE error
       in it, so the result depends on memory timing.
     - high
     - A CTU commits only after all five partitions report it finished,
       the terminate bin included. BUDGET is decided at the same point and
       ranks after every partition error.
     - Slice-engine test (``jk_se``) with an error in the slice's last
       CTU, and ``top_last_ctu_full`` (an error in slice 0's last CTU while
       the neighbor FIFO toward engine 1 is full).
   * - 2.5
     - A failed completion write lets the host read a stale entry as
       valid.
     - high
     - The producer index never passes an unwritten entry. After a bounded
       retry the channel stops, and its registers give the tag and WRITE
       status with an error interrupt.
     - Scheduler unit test, and ``top_write_error`` (a completion line
       that fails for good, and one that fails once and is retried).
   * - 2.6
     - A backlogged channel loses its credit while its next descriptor is
       being fetched, so weights 4 and 1 share 1 to 1.
     - medium
     - For credit, a channel counts as eligible while its next descriptor
       is queued or being fetched.
     - Scheduler unit tests (``jk_sched``, ``jk_sched_e4``,
       ``jk_sched_e1``), where weights 4 and 1 share 0.79 to 0.80 with an
       extra 60-cycle descriptor latency, and ``top_credit_fetching`` at a
       400-cycle latency over windows of 100 frames, which passes in both
       simulators on the held-credit rule.

4. Review of the Held-Credit Rule
=================================

The fair-selection rule that holds credit while a channel can still use it
changes the sharing design, so it was reviewed in the same way by one
reviewer who had the requirements, the plan, the operation section of the
interface specification and the known issues. The faults are given below.

.. list-table:: Review of the held-credit rule
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 3.1
     - A channel whose every descriptor fails its check always has a
       descriptor queued or being fetched, so it holds credit forever while
       its DESC frames are never charged. No channel is refilled again, and
       all engines stand idle once the others have spent their quantum. A
       channel stopped by a failed completion write holds credit the same
       way.
     - high
     - A DESC frame is charged one quantum, first when it retired and now
       when it is taken from the head (row 4.5). A channel holds credit only
       while RUN and its ENABLE are 1 and it has not stopped on a failed
       completion write.
     - ``top_desc_flood``: one channel sends only failing descriptors beside
       three backlogged channels, and the engines' use, the DESC retire
       bound and the others' shares are checked. The retire bound holds,
       with DESC frames retired at most 423 cycles after the take, but the
       test is a known failure in Verilator on its rate check against the
       control run (item 2 of the known issues).
   * - 3.2
     - A head that reserved one block of its size waits while another block
       of that size frees first, because no other channel is refilled while
       the head holds credit.
     - high
     - The head starts on the first aligned block of its size that is free,
       the reserved one or another.
     - Scheduler unit test (``jk_sched``), case of the other block of the
       head's size freeing first, and ``top_throughput``.
   * - 3.3
     - With a stalled consumer or an idle channel, the backlogged channels
       receive its share, so a healthy backlogged channel runs faster than
       in the clean run.
     - high
     - None. The scheduler stays work-conserving, and the isolation target
       is read at the application's offered load, with the healthy channels
       paced at their frame rate.
     - ``top_isolation_paced`` in both simulators, and
       ``top_isolation_loaded``, a known failure (item 4 of the known
       issues), which runs in Verilator in ``make test`` and in both
       simulators in ``make test-all``. ``top_isolation``, whose healthy
       channels are backlogged, checks that each keeps at least 95 % of its
       weight's share of the engine-cycles spent while they have work, and
       prints its rate against the clean run without checking it.
   * - 3.4
     - A long one-slice frame under an 8-slice reservation charges the
       holder past the floor of a 26-bit deficit, and the holder later takes
       more than its weight.
     - medium
     - The deficit is wide enough that eight engines held idle for the
       longest frame that the bin cap allows do not reach its floor.
     - Scheduler unit test (``jk_sched``), a long frame under an 8-engine
       reservation: the holder is charged 35,003,107 engine-cycles, past the
       old 26-bit floor, and its deficit moves by exactly the charge.
   * - 3.5
     - A wider head that takes a reservation over leaves the old holder
       charged for idle engines that it never gets.
     - medium
     - Takeover is kept, because without it the weight-2 channels of
       ``top_fairness`` had no whole window of 100 frames. The idle charge
       already made on the engines of the new block moves from the old
       holder to the new one.
     - Scheduler unit test (``jk_sched``), a takeover with both channels'
       charges checked against the testbench's own count.

5. Review of Descriptor Slots, Reservation Release and Reset
============================================================

Two descriptor slots per channel, the DESC charge at the take, holds that
never stop another channel's start, the release of a reservation whose holder
can't start and the registered reset were reviewed before they were built.
The faults found are given below.

.. list-table:: Review of descriptor slots, reservation release and reset
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 4.1
     - A DESC frame fetched into the next slot waits behind its channel's
       good head, which may wait a long time for credit and a block, and at
       the head it can wait without bound for 64 bytes of ring room. Counted
       from its check, it misses the 2,000-cycle retire bound by far.
     - high
     - A DESC error is detected when the frame is taken from the head with
       its 64 bytes reserved, because until then a disable or a ring write
       can still remove it, and it retires within 2,000 cycles of that.
     - ``top_desc_flood`` measures each DESC frame from its take and prints
       the time from its check too. The DESC cases of the scheduler unit
       test (``jk_sched``) place a DESC frame behind a good head of 8, 4 or
       1 slices that waits for a block, and check that it is taken after
       the head, charged one quantum, made visible after the head and
       retired within 2,000 cycles of its take.
   * - 4.2
     - A channel stops on a failed completion write with a frame in its
       head slot and the next descriptor's fetch in flight. The host
       disables it, rewinds DESC_CONSUMER and enables it. The slotted frame
       runs ahead of the rewound one and again after it, and the late fetch
       fills a slot from the old ring position.
     - high
     - Both slots are emptied at a disable, a stop and a DESC_CONSUMER
       write. Each fetch carries the channel's fetch generation, which those
       events advance, so a late return is dropped. A channel reports idle
       only with no fetch outstanding.
     - Scheduler unit test (``jk_sched``), slot cases of a disable with both
       slots full and of a disable with the head full and the next
       descriptor's fetch in flight, each followed by a rewind, and of a
       stop with both slots full. ``top_rewind_stopped`` at the top level
       stops the channel with the head slot full and the next descriptor's
       fetch in flight, and checks the records against the model for order
       and duplicates. A channel holds at most two descriptors, so both
       slots full with a third fetch in flight cannot occur (item 27 of the
       known issues).
   * - 4.3
     - A 2-slice head reserves first, narrow frames keep filling the other
       engines, and the 8-slice head reserves only after the 2-slice frame
       starts, so it waits nearly twice the longest frame running when it
       reached the head.
     - high
     - A wider head with credit and no free block takes over a narrower
       reservation as a rule.
     - ``top_wait_wide``, the takeover case of the scheduler unit test, and
       the proofs: ``sched_progress`` with heads of two widths and the
       bounded cover ``sched_takeover``, which reaches a 4-engine head
       taking over a 2-engine reservation.
   * - 4.4
     - A registered reset also delays its assertion. With a pulse of one or
       two cycles the memory port still drives a read that the interconnect,
       already out of reset, accepts, and a later read of the same ID takes
       the orphaned data. The register unit accepts a write just before its own
       reset copy falls and never answers it.
     - medium
     - Every port's valid and ready outputs are gated by the first reset
       register as well, so each port closes one cycle after the reset
       input is sampled low. The interface specification gives the shortest
       pulse and the first cycle in which each port takes a transfer.
     - ``top_reset_first_access`` (an access on each port in the first
       cycle allowed and one cycle before) in both simulators, and
       ``top_reset_pulses`` (pulses of one and three cycles in mid-traffic
       on both ports) in both simulators. ``top_reset_after_answer`` and
       ``top_reset_mid_traffic`` with their one-engine builds (one-edge
       resets after a completion answer, and at stop points among failing
       writes, with every bound checker) in both simulators. The reset
       monitor checks every reset of every top-level test.
   * - 4.5
     - A channel that sends only bad descriptors is charged a quantum per
       DESC frame while refills give back a fraction of that, so its deficit
       falls without bound and, once its stream is fixed, it gets no engines
       for several times as long as the flood lasted.
     - medium
     - A DESC charge never takes the deficit below minus the weight times
       the quantum, and the checker asserts that no deficit reaches the end
       of its range.
     - Scheduler unit test (``jk_sched``), a run of 40 DESC frames followed
       by good frames: the deficit stops at -1,024 for weight 2, and the
       first good frame starts within the bound that the testbench computes.

6. Review of Preemption
=======================

Preemption at row-group boundaries, the first feature after release 1.0,
changes fair selection, the reservation, the registers and the budgets. It
was reviewed before it was built by one reviewer who had only the
requirements and the plan. The faults found are given below. Preemption is
not yet in the RTL, and the feature is listed in the known issues (item 29).
The top-level tests named in the last column exist and fail on their
suspensions check alone until it is built (Top-Level Test Plan, section
3.16). The other tests named there are not built.

.. list-table:: Review of preemption
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 5.1
     - The host clears ENABLE after a suspension is requested, the frame
       suspends, and its channel can no longer hold credit, so the frame is
       never selected again. Its frame slot, output reservation and save
       area stay held, the channel never reports idle and its configuration
       stays locked. A stop on a failed completion write with an older frame
       suspended ends the same way.
     - high
     - While RUN is 1, a channel with a suspended frame is backlogged and
       can hold credit whatever its ENABLE and its stop.
     - top_preempt_disable clears ENABLE while a frame is suspended and
       requires the frame to retire before the channel reports IDLE.
       Planned top-level tests that clear ENABLE while a frame is
       suspending, and a stop with an older suspended frame, each ending
       with the frame retired and the channel idle. Not built.
   * - 5.2
     - A channel runs 4-slice frames on engines 0 to 3 and 4 to 7, an
       8-slice head reserves all eight, and the channel's deficit crosses
       the threshold. Both frames pass the one-per-channel test in the same
       cycle and write the same offsets of the one save area, so one resumes
       with the other's contexts and counts.
     - high
     - At most one request per channel, lowest engine first, and the
       channel is marked as suspending from the request.
     - Planned scheduler unit case with two qualifying frames of one
       channel on the reserved block, and an assertion of at most one
       suspending or suspended frame per channel in the checker and the
       proof. Not built.
   * - 5.3
     - With 4 slices and 60 columns, engine 0 reaches the boundary while
       engine 3 is still on column 54 of its row. Saving the line buffer as
       each engine arrives writes columns 54 to 59 with the row before, and
       the resumed row decodes against stale neighbors.
     - high
     - The line-buffer block is written only after the final engine's last
       property of the target group is in the first engine's line buffer.
     - top_preempt_widths suspends a 3840-wide 4-slice and a 1920-wide
       8-slice frame and checks the line-buffer block against the model at
       every suspension, and top_preempt_gangs does so for gangs of 1, 2,
       4 and 8. The model gives those properties at every boundary
       (``model/pytest``). The RTL is not built.
   * - 5.4
     - Short frames on block 0 tie with a long frame of an over-served
       channel on block 1. The lowest index wins, block 0 is reserved every
       time, and the long frame runs to its end, so the window error stays
       a whole frame as without preemption.
     - medium
     - With preemption, the reservation takes the block with the fewest
       busy engines whose frames do not qualify.
     - Planned scheduler unit case with a qualifying frame on the higher
       block, and the fairness run with preemption. Not built.
   * - 5.5
     - The drain and ramp of the wavefront were left out. Engines that
       reach the boundary first stand idle while the final engine ends its
       row, and at the resume engine 7 starts 14 CTU-times after engine 0,
       so the resume budget cannot be met, the overhead is underestimated,
       and a frame suspended just before a short last group frees its
       engines later than it would have ended.
     - high
     - The resume budget counts every engine restored and the first one
       decoding. The drain and ramp count in the overhead that sets the
       threshold's reset value. A boundary is used only with at least two
       row groups after it and more remaining declared bits than the gang
       could decode during the suspend.
     - top_preempt_gangs requires that no save is made at a group past
       G - 3. Planned resume budget measurement in top_preempt_basic and
       the full-size runs, throughput with preemption, and the 8-slice wait
       test with preemption. Not built.
