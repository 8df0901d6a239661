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
1     failing test    top_fairness fails on the scheduler: the weight-1 channels
                      take more than their share. With the held-credit rule of
                      section 10.2 of the interface specification, before the
                      takeover moved the idle charge, the weight-1 channels took
                      0.1317 and 0.1326 of the charged engine-cycles against
                      0.125 in their worst windows of 100 frames (5.4 % and
                      6.1 %, team simulator), and the weight-2 and weight-4
                      channels 2.3 % and 1.4 %. A grant monitor (the share
                      monitor of the debug folder) found no cut to one quantum
                      and no missed grant while the four channels were
                      backlogged: 138 of the 139 grants of that span reached all
                      four, and the last came as channel 1 left the backlog. The
                      excess comes from the deficit swing of the wide channels.
                      At the grants the weight-4 channel stood between -11,919
                      and 0 engine-cycles and the weight-2 channel between -5,394
                      and 0, because an 8-slice frame with the idle engines of
                      its reservation costs up to about 12,000 engine-cycles,
                      while a weight-1 channel's own share of a window is about
                      48,700. Without the takeover the weight-1 channels reached
                      4.6 % and 5.5 %, but the weight-2 channel had no whole
                      window before the first channel ran dry, which fails the
                      test, so the takeover is kept. Picking the most-owed
                      channel (largest deficit over weight) instead of the next
                      in pointer order gave 5.3 % and 3.0 %, and neither the
                      weight-2 nor the weight-4 channel had a whole window, so
                      it was not kept. With the idle charge moved to the taker,
                      the weight-1 channels reached 5.9 % and 4.5 % and the
                      others 0.1 % and 1.8 % (team simulator). These figures
                      were taken with a top-level fairness charge that left the
                      idle engines of a reservation with the channel that held
                      it in each cycle. The scheduler monitor now moves that
                      charge to a taker as the scheduler does, and top_fairness
                      has not been run since.
2     failing test    top_credit_fetching checks every window of 100 frames of a
                      weight-4 and a weight-1 channel within 5 %, with a 400-cycle
                      descriptor fetch. The weight-1 channel takes 0.2634 against
                      0.200 (32 %) and the weight-4 channel 0.6842 against 0.800
                      (team simulator). Its worst 10-frame windows, printed and not
                      checked, are 0.4200 and 0.5648, past the 20 % of the former
                      rule. The weight-1 channel takes engines while the weight-4
                      channel's next descriptor is still being fetched, which the
                      held-credit rule of item 1 addresses.
3     failing test    top_ctx_two_gangs and top_ctx_eight_gangs time every context
                      load from its first memory read against the 300 cycles of
                      section 10.5 of the interface specification. Partition 2's
                      bank now takes two writes a cycle, the lines of the two
                      largest banks are read first, and a load's beats leave the
                      memory interface ahead of stream beats. The team simulator
                      then sees at most 285 cycles in top_ctx_two_gangs and 278 in
                      top_ctx_eight_gangs (it saw 299 and 295 before), and the
                      jk_ctx unit test 249 cycles (265 before). The Verilator build
                      of the 8-engine model stopped at its 3,600 s limit on the
                      loaded machine, so neither test has run in Verilator on this
                      design and both stay marked. Before the change Verilator saw
                      302 and 309 cycles. A load still ends about 48 cycles after the first
                      beat of partition 3's bank, and the test memory picks at
                      random among the due reads, so that beat can wait behind up
                      to 32 stream beats.
4     failing test    top_isolation misses the 5 % limit on the other channels'
                      rates, and top_isolation_loaded fails its premise in
                      Verilator. In top_isolation the healthy channels are
                      backlogged, so they receive the engine time that the faulty
                      and the stopped channel leave, as section 10.2 of the
                      interface specification requires, and ran 25 % (Verilator) and
                      42 to 46 % (team simulator) faster than in the clean run.
                      top_isolation_loaded paces four healthy channels of mixed gang
                      widths so that the engines are busy 0.876 of the clean run. In
                      the team simulator every healthy channel kept its rate within
                      -0.20 to +2.01 % and the worst bad frame retired 1,153 cycles
                      after its final error, and the test passes. In Verilator the
                      rates stayed within -0.71 to +4.27 % (worst retire 1,374
                      cycles), but channel 5 needed 1.669 engines against its 1.600
                      share in the faulty run, which breaks the test's premise that
                      the healthy channels stay within their share, so the test
                      fails there. Healthy frames wait up to about 9,000 cycles
                      behind 8-slice reservations, so the channels' engine needs
                      move by several percent between runs. top_isolation_paced,
                      whose other channels stay well below their share, passes
                      within 0.85 %. The healthy channels of
                      top_isolation_loaded now ring every 4,400 cycles instead of
                      3,500, and each must need at most 90 % of its share in the
                      clean run. On the held-credit rule in the team simulator
                      that pacing still fails: channels 2 to 5 needed 0.682,
                      0.914, 1.234 and 1.518 engines against the limit of 1.440,
                      and the engines were owned 0.832 of the clean run against
                      0.85. The rates stayed within +1.65 to +3.33 % and the
                      worst bad frame retired 1,289 cycles after its final
                      error. It has not been run in Verilator, and the test
                      stays marked.
5     weakness        Planted faults M018 and M024 of the mutant table are waived.
                      M024 is equivalent while the position it changes is defined
                      (shown by induction at depth 6), and M018 only delays
                      slice_done by one cycle in a halt during the context load,
                      which no rule fixes (bounded check to depth 40). M025 is
                      recorded as equivalent: the credit-check pointer only takes 0
                      to NUM_CHANNELS - 1, shown with Yosys equiv_induct at
                      NUM_CHANNELS 16, 4 and 3. An eqy run of it stopped at its time
                      limit.
6     not built       ``make pnr`` lays out 8 of the 12 units of the e2c4 build.
                      jk_pe_tu, jk_bsfe, jk_ctx_stage and jk_regs have not been laid
                      out, and the slice engine's FIFOs, control and record
                      assembler belong to no unit of the list, so the block is not
                      laid out whole. Of the 8, jk_ctx, jk_se_neighbor, jk_rec,
                      jk_gang and jk_sched passed every check including the proof of
                      the routed netlist. jk_memif's routed netlist was proved equal
                      to its RTL, but the control run with a planted difference ran
                      out of its 1,800 s budget, so it counts as failed, and the
                      proofs of jk_pe_lvl and jk_pe_tree were stopped unfinished. No
                      whole-block proof exists. ``make gates`` runs the reset check
                      and top_e2c4_frames on the flat e2c4 netlist with the
                      testbench's unit monitors left out, so the engine-cycle
                      counters, the retire bound and the gang hand-over are not
                      checked at gate level. Both passed on the synthesized netlist
                      and on netlists written from the placed design and after clock
                      tree synthesis, and neither has run on the routed netlist,
                      which the layout had not yet written. The
                      register-file macros are placed by the layout's own script
                      rather than by the macro placer, whose placement left several
                      hundred shorts, and the platform times them with a typical
                      model at both corners.
7     missed target   The default build misses 533 MHz at the slow corner by 192.5
6     not built       ``make pnr`` lays out the e2c4 build whole and flat. Its first
                      run routed the build with no router design rule violation and
                      met setup (+114.7 ps at WC) and hold (+10.9 ps at BC) in the
                      final report, and passed the final check (every net routed, no
                      design rule violation after fill, every port with both
                      delays), but the proof of the routed netlist against the RTL
                      has not been run, so the build does not yet pass ``make pnr``
                      as a whole. That run skipped the repair after global routing
                      to save run time, and after global routing 51 end points
                      missed hold at BC by up to 13.6 ps, which detailed routing
                      cleared. The settings now keep that repair, which has not yet
                      run on the flat build. The unit-by-unit list went with the
                      change to the whole layout, before the whole layout had
                      passed. After placement every failing path started at the
                      reset input (-672.3 ps at WC), which reaches every control
                      register in one cycle and is met only after the repair. The
                      gate-level top-level test (``make gates``) runs on a
                      hierarchical netlist of the one-engine build, because the
                      testbench reads unit ports by name, so the flat e2c4 netlist
                      gets only the reset check. The register-file macros are placed
                      by the layout's own script rather than by the macro placer,
                      whose placement left several hundred shorts, and the platform
                      times them with a typical model at both corners.
7     missed target   The default build misses 533 MHz at the slow corner by 218.9
                      ps in the synthesis timer's ideal-clock report, while its
                      layout estimate meets by 3.6 ps (``make synth``). That run was
                      ended by the machine's memory limit after it had written every
                      report, so it counts as failed and its figures are read from
                      those reports. The worst paths run from the significance
                      partition's request registers (tag_read_reg and state_reg of
                      jk_pe_tu) through the context index it forms in the request
                      cycle into the forwarding select of bank 3 of jk_ctx, in
                      engines 6, 4, 5, 2 and 1, followed by the transform node's
                      size to its z-order position and partition 0's decoder. The
                      layout does not see them as failing, because the ideal-clock
                      report takes wire loads by fan-out and leaves the nets of high
                      fan-out on these paths unbuffered and unsized. In the whole
                      e2c4 layout the same paths met the clock after placement
                      (worst register-to-register slack +157.2 ps at WC), and no end
                      point failed after the clock tree. Registering the bank
                      address a cycle ahead in every partition is not built. A
                      request stage in jk_pe_front, enabled for partition 3 only,
                      with the significance map taking each returning flag directly
                      and a coded group marked one cycle late, was built and
                      measured (the default build at -241.1 ps against -246.2 ps in
                      one pair of runs, within the run-to-run spread) and left out,
                      because it cost a cycle after each coded-group flag: jk_se
                      fell from 1.732 to 1.698 bins per cycle on the typical stream,
                      1.499 to 1.400 on the coarse one and 1.932 to 1.919 at 2160p
                      density, and top_e1_frames from 1.26 to 1.23 bins per
                      engine-cycle. Enabled for partition 2 it cut the typical
                      stream to 1.241. Results move by up to about 180 ps between
                      runs after unrelated edits.
8     weakness        The level run's request bound follows a result by two cycles,
                      because its parse reads only the carry register. Groups with
                      few coefficients take up to two cycles more than with one-bin
                      requests, so one engine at 2160p density fell from 2.045 to
                      1.932 bins per cycle (``jk_se``) and top_e1_frames from 1.31
                      to 1.26 bins per engine-cycle.
9     weakness        Partition 0 decodes at most 0.5 bins per cycle, because each
                      of its bins decides the next request. Reading the candidate
                      contexts of the next bin ahead needs a second read port or a
                      copy of the bank and is not built. The partition holds 0.5 to
                      15 % of an engine's bins on the jk_se rate streams and runs
                      four CTUs ahead of the others, so it does not limit the
                      engine.
10    weakness        After a completion write fails for good, the younger frames of
                      that channel are discarded, and software must rewrite
                      DESC_CONSUMER to submit them again.
11    weakness        Context loads of different gangs overlap, but the memory
                      interface gives context loads 16 read slots, exactly one load,
                      so the next load's reads go out only as the previous load's
                      data returns. A gang therefore still waits about one read
                      latency for each load ahead of it (235 cycles in the jk_ctx
                      unit test and 250 to 270 in top_ctx_eight_gangs in the team
                      simulator, at a 200-cycle latency), not only for their
                      write-out. The staging holds 6,948 registers once per block
                      (``make synth-unit UNIT=jk_ctx_stage``), down from 8,441 now
                      that partition 2's FIFO holds one image.
12    weakness        While the channel under the scheduler's pointer has credit but
                      no free engine, other channels may start only frames that fit
                      the free engines, and none is admitted while its next
                      descriptor is fetched, for up to one descriptor read.
13    weakness        top_throughput covers four gangs of 3840x512 frames in four
                      slices, each running a whole frame and the gap to the next
                      inside the interval, while twelve channels wait. Several
                      frames of every channel would take about 3.2 million cycles,
                      past the per-run limit of make test. ``make throughput-full``
                      ran once in Verilator only, with one whole 3840x2160 frame per
                      channel, on the design before the overlapped context loads and
                      the timing changes; the team simulator's run was stopped after
                      900,000 cycles. ``make fairness-full`` has not been run.
14    weakness        The read-ID bookkeeping of jk_memif is proved by k-induction
                      at 2 IDs and 4 slots (``make formal``, memif_read_ids), not at
                      the shipped 16 IDs and 32 slots, where the checker assertion
                      formal_id_open shows in every simulation that no read falls
                      back to ID 0 while every ID holds two. return_owed and
                      nothing_lost stay bounded at 12 cycles of that build
                      (memif_returns_bmc12), because their induction did not end
                      within 400 s. The scheduler proofs run only at 4 engines and 2
                      channels, by k-induction at depth 6 (sched_exclusive) and 18
                      (sched_progress), on the held-credit rule with the
                      widest-first head and the takeover of a narrower reservation.
                      sched_progress bounds the reserved head's wait only while its
                      holder stays admissible (credit, in-flight limit, pool slot),
                      which depends on the host's consumer index. A reservation
                      taken over is held to the same bound under its new holder, but
                      the head that lost it has no bound. On a heavily loaded
                      machine sched_progress took 83 s and, on an earlier state of
                      the rule, 294 s of its 400 s limit (58 s before the rule and
                      the 72-bit deficit). That the harness reaches a takeover at
                      all is not shown: the takeover cover run, made by hand to
                      depth 60 on an earlier state of the rule, reached neither of
                      its covers up to depth 44 before it was stopped.
15    weakness        ``make coverage`` runs in ``make ci`` on the Verilator runs of
                      ``make test``, which are built with coverage. Its figures
                      (99.4 % of lines, 98.6 % of branches, 15 of 15 cover points)
                      come from one whole run in which the cover point of every
                      engine owned at once was read with a pattern that the new
                      top_throughput no longer printed; the pattern was corrected
                      after the run, and the report of the same run's data then
                      passed. That run of make ci took 2,740 s on a machine shared
                      with other jobs, past the half hour it aims at: test 2,257 s,
                      mutants 476 s after it, and lint (567 s), elab and formal
                      beside the tests. The coverage builds of the top-level models
                      take the largest part of the test target.
16    weakness        The write-forward select of the one-read one-write RAM wrapper
                      (forward_reg in jk_ram_1r1w) has no reset, because the wrapper
                      has no reset input. It only chooses between forwarded and
                      stored read data, and every reader qualifies that data with
                      its own valid flag. A reset needs a new port on every instance
                      of the wrapper.
17    weakness        Partition 2's context bank is built as two halves, so jk_ctx
                      has 7 register-file macros instead of 6, and a context read
                      drains ahead of the stream reads in jk_memif. The layout of
                      both units, the whole-build synthesis figures and the e2c4
                      macro count predate these changes. ``make equiv-unit
                      UNIT=jk_ctx`` proved the new jk_ctx. ``make equiv-unit
                      UNIT=jk_memif`` proved the new jk_memif equal to its netlist
                      in 147 s, but its check of the planted difference ran out of
                      its budget after 1,922 s on the loaded machine, so it counts
                      as failed. The slice engine's slack moved from -101.0 to
                      -121.6 ps (``make synth-unit UNIT=jk_se``), and none of its
                      twelve worst paths enters bank 2. top_throughput, top_e8_frames
                      and top_reset_busy have not run in Verilator on these changes.
                      top_throughput passed its 900 s limit in the team simulator on
                      the loaded machine, and the same case run there without the
                      limit passed at 12.355 bins per cycle, against 12.354 before
                      the changes.
17    weakness        The 72-bit deficit covers eight engines held idle through
                      the longest frame at the largest WATCHDOG_LIMIT. With the
                      watchdog disabled a frame has no bound, and a holder's
                      deficit saturates at -2^71 after that many idle
                      engine-cycles.
18    failing test    top_desc_flood fails on the held-credit rule (team
                      simulator, with 640 descriptors on channel 0). The engines
                      were in use 0.7194 of the backlogged interval against the
                      0.85 that the test asks, and the DESC frames retired up to
                      6,236 cycles after their descriptors returned (mean 1,295)
                      against 2,000. Channel 0 ran dry at cycle 226,956, before
                      any of the three other channels had a whole window of 100
                      frames, so their shares were not measured. Channel 0 now
                      sends 900 descriptors so that it outlasts them, and that
                      size has not been run. The test has not been run in
                      Verilator.
19    weakness        top_wide_header_errors holds the two 4-slice channels to
                      at least 95 % of their share of the engine-cycles spent,
                      not to within 5 % both ways. On the held-credit rule they
                      took 0.3193 and 0.3603 against 0.3333 over the backlogged
                      interval (team simulator), so channel 2 took 8.1 % more
                      than its share, and on the earlier scheduler 0.3606 and
                      0.3537, which left the 8-slice channel 14 % below its
                      share.
20    weakness        The team simulator restarted two long top-level runs from
                      the beginning after an internal fault of its own, each
                      after about 270,000 cycles on a heavily loaded machine
                      (top_desc_flood and top_isolation_loaded on the earlier
                      scheduler), which doubles their time. Neither ended with
                      an error line.
====  ==============  ==============================================================
