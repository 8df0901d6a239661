..
   =============================================================================
   known_issues.rst
   Known failures, missed targets and missing features
   =============================================================================

============
Known issues
============

1. Scope
========

This list holds every test that fails, every target that is missed, every
feature that is not yet built and every known weakness of the design or its
verification. Failing tests stay in the suite, marked ``xfail`` in
the test list with their item of this list as the reason. An item
leaves the list in the change that fixes it.

2. Open items
=============

The table below lists the open items. The kind is one of failing test, missed
target, not built or weakness.

====  ==============  ==============================================================
Item  Kind            Reason
====  ==============  ==============================================================
1     failing test    top_fairness and top_wait_wide fail on the scheduler. In
                      top_fairness channel 0 (weight 1) took 0.167 of the
                      engine-cycles against 0.125 in its worst window (Verilator),
                      and in top_wait_wide an 8-slice frame waited 3,795 cycles
                      where the longest frame running at its head had 3,059 left
                      (``make test``). The tests count only engines of running
                      gangs, while section 10.2 of the interface specification also
                      charges the engines that a reservation holds idle to the
                      waiting channel. A second attempt was built and measured on
                      its own branch and left out of the design. It granted credit
                      only when no backlogged channel had credit left (counting
                      channels whose next descriptor is queued or being fetched),
                      picked ready heads of the widest gang ahead of narrower frames
                      with a takeover of a narrower reservation, showed the head at
                      the scheduler's ports, and counted the reserved idle engines
                      for the holder in the tests. With it top_fairness met the
                      target (worst window 4.55 % off) and top_wait_wide met its
                      bound (worst ratio 0.991) in both simulators, but
                      top_credit_fetching's weight-1 channel took 0.2465 against
                      0.200 in a 10-frame window, past its 20 % tolerance (0.225
                      before). Holding credit only for channels whose next
                      descriptor is queued or being fetched kept top_credit_fetching
                      and top_wait_wide passing but left top_fairness at 6.5 %
                      (Verilator) and top_wide_header_errors without a whole 6-frame
                      window of a narrow channel before the wide channel ran dry, in
                      both simulators. The earlier credit rule with the widest-first
                      pick left top_fairness at 14.9 % (Verilator). Each variant
                      broke a passing test, so none was merged.
2     failing test    top_ctx_two_gangs: context loads take 279 to 304 cycles from
                      their first memory read at a fixed 200-cycle latency, against
                      the 300 cycles of the interface specification, section 10.5.
                      One load, which overlapped the loads of two other gangs, took
                      304 cycles in the team simulator, while Verilator saw every
                      load within 300. The wait from gang start to the first request
                      was 225 to 579 cycles.
3     failing test    top_isolation: with one channel sending corrupted frames and
                      another channel's consumer stopped, channels 2 and 3 ran 25 %
                      (Verilator) and 42 to 46 % (team simulator) faster than in the
                      clean reference run, against the 5 % limit. The test cannot
                      tell a fault from correct sharing. Each of the two channels
                      rings a frame of about 7,000 engine-cycles every 2,500 cycles,
                      about 2.8 engines against the 2 of its quarter share, so both
                      are backlogged in both runs and receive what channels 0 and 1
                      leave. In the reference run the clean channel 0 spent 147,470
                      engine-cycles (42 % of the engine capacity), while in the
                      faulty run its corrupted frames spent 47,527, and channel 1
                      was not backlogged while its ring was full (team simulator).
                      The scheduler gives the freed engine time to the backlogged
                      channels, as section 10.2 of the interface specification
                      requires. top_isolation_paced, whose other channels stay below
                      their share, passes within 0.85 %. The retire bound holds in
                      both (worst 1,213 cycles from the final error).
4     weakness        Planted faults M018 and M024 of the mutant table are waived.
                      M024 is equivalent while the position it changes is defined
                      (shown by induction at depth 6), and M018 only delays
                      slice_done by one cycle in a halt during the context load,
                      which no rule fixes (bounded check to depth 40). M025 is
                      recorded as equivalent: the credit-check pointer only takes 0
                      to NUM_CHANNELS - 1, shown with Yosys equiv_induct at
                      NUM_CHANNELS 16, 4 and 3. An eqy run of it stopped at its time
                      limit.
5     not built       The layout flow (``make pnr``) and gate-level simulation have
                      no make target yet. Equivalence is checked unit by unit for
                      jk_ad, jk_sched, jk_memif, jk_gang, jk_ctx and jk_pe_lvl
                      (``make equiv``, outside CI), not for the slice engine or the
                      whole block.
6     missed target   The default build misses 533 MHz at the slow corner by 216.1
                      ps in the synthesis timer's ideal-clock report, while its
                      layout estimate meets by 0.7 ps (``make synth``). The worst
                      paths run from the significance partition's request logic,
                      through the context index it forms in the request cycle, into
                      the forwarding select of partition 3's bank. By unit (``make
                      synth-unit``), jk_se misses by 101.7 ps, jk_pe_tree by 57.2 ps
                      and jk_pe_lvl by 15.8 ps, while jk_ad (+9.0 ps), jk_pe_tu
                      (+15.2 ps), jk_pe_modes (+11.0 ps), jk_ctx (+119.8 ps),
                      jk_sched (+4.7 ps) and jk_ctx_stage (+40.0 ps) meet. The
                      ideal-clock report leaves nets of high fan-out unbuffered, and
                      results move by up to about 180 ps between runs after
                      unrelated edits.
7     weakness        The level run's request bound follows a result by two cycles,
                      because its parse reads only the carry register. Groups with
                      few coefficients take up to two cycles more than with one-bin
                      requests, so one engine at 2160p density fell from 2.045 to
                      1.932 bins per cycle (``jk_se``) and top_e1_frames from 1.31
                      to 1.26 bins per engine-cycle.
8     weakness        Partition 0 decodes at most 0.5 bins per cycle, because each
                      of its bins decides the next request. It holds 0.5 to 15 % of
                      an engine's bins on the jk_se rate streams and runs four CTUs
                      ahead of the others, so it does not limit the engine.
9     weakness        After a completion write fails for good, the younger frames of
                      that channel are discarded, and software must rewrite
                      DESC_CONSUMER to submit them again.
10    weakness        The context staging unit serves one load at a time, so a
                      gang's first read request can wait about 270 cycles for each
                      load ahead of it at a 200-cycle latency. The specification
                      does not bound this wait.
11    weakness        While the channel under the scheduler's pointer has credit but
                      no free engine, other channels may start only frames that fit
                      the free engines, and none is admitted while its next
                      descriptor is fetched, for up to one descriptor read.
13    not built       top_throughput covers only the first two 3840-wide frames of
                      each channel, so the gap between frames is not measured.
                      ``make fairness-full`` and ``make throughput-full`` have not
                      been run, because full 2160p frames take hours in one
                      simulator.
14    weakness        top_credit_fetching checks weights 4 and 1 over windows of 10
                      frames with a 20 % tolerance, because 5 % is not reachable
                      over such short windows. Its worst windows gave 0.933 against
                      0.800 and 0.225 against 0.200 (``make test``), inside 20 % but
                      not inside 5 %.
15    weakness        The full synthesis reports four x-propagation warnings from
                      the prefetch streams' poison registers into jk_ad. No cause
                      was found, and both simulators pass.
16    weakness        The read-ID bookkeeping of jk_memif is proved by k-induction
                      at 2 IDs and 4 slots (``make formal``, memif_read_ids), not at
                      the shipped 16 IDs and 32 slots, where the checker assertion
                      formal_id_open shows in every simulation that no read falls
                      back to ID 0 while every ID holds two. return_owed and
                      nothing_lost stay bounded at 12 cycles of that build
                      (memif_returns_bmc12), because their induction did not end
                      within 400 s. The scheduler proofs run only at 4 engines and 2
                      channels, and sched_progress bounds the reserved head's wait
                      only while its holder stays admissible (credit, in-flight
                      limit, pool slot), which depends on the host's consumer index
                      and is assumed.
17    weakness        ``make coverage`` is not part of CI, because its coverage
                      builds of the top-level models add about an hour. Its figures
                      (99.4 % of lines, 98.4 % of branches, 13 of 13 cover points)
                      come from one run in parts over 49 of the 50 Verilator runs of
                      the suite, before the last timing and reset changes;
                      top_e6c3w1920 was not measured because its coverage build did
                      not finish, so the target reports a failure until a whole run
                      completes.
18    weakness        The write-forward select of the one-read one-write RAM wrapper
                      (forward_reg in jk_ram_1r1w) has no reset, because the wrapper
                      has no reset input. It only chooses between forwarded and
                      stored read data, and every reader qualifies that data with
                      its own valid flag. A reset needs a new port on every instance
                      of the wrapper.
====  ==============  ==============================================================
