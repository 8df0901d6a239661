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
                      take far more than their share. With the reserved idle engines
                      charged to their holder, the weight-1 channels took 0.1851 of
                      the engine-cycles against 0.125 in their worst window of 100
                      frames (48 %, team simulator) and 0.2030 (62 %, Verilator,
                      with the earlier 112, 112, 130 and 180 frames), and the
                      weight-2 and weight-4 channels had no whole window before the
                      first channel ran dry, which fails the test on its own.
                      top_wait_wide passes in both simulators now that the wait is
                      taken from the scheduler's head outputs. A second credit rule
                      was built, measured in the team simulator (its Verilator
                      builds did not finish on the loaded machine) and taken back.
                      Its grant of WEIGHT x 512 waited while any channel with a
                      positive deficit still held credit, that is, while it was
                      fetching its next descriptor with no checked head, had a ready
                      head other than DESC (also one waiting out a reservation or
                      its output-ring check) or held the reservation; a head held
                      back only by its own frames in flight or by the frame slots
                      did not count. Only eligible heads of the widest gang, and
                      DESC heads, went round the pointer, which moved to the channel
                      picked, and a ready channel with credit whose head was wider
                      than the reserved block and found no free block took the
                      reservation over while the holder could not start, the old
                      block staying reserved until the new one was claimed. Its unit
                      case with weights 1, 1, 2 and 4 stayed within 2.5 % over every
                      100-frame window at 8, 4 and 1 engines, and top_fairness, with
                      150, 170 and 220 frames for weights 1, 2 and 4 so that every
                      channel has whole windows, reached 5.4 % and 6.1 % for the
                      weight-1 channels and 2.3 % and 1.4 % for the others (team
                      simulator). Together with the overlapped context loads it left
                      channel 2 of top_wide_header_errors at 0.3145 of the engines
                      against 0.3333 in a 6-frame window (5.7 % below, team
                      simulator), a check that passes with either change alone, so
                      the rule was not kept.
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
                      section 10.5 of the interface specification. With the
                      overlapped loads the team simulator sees at most 299 and 295
                      cycles, but Verilator sees one load of 302 cycles in
                      top_ctx_two_gangs and one of 309 in top_ctx_eight_gangs. The
                      waits before the first read stay within the 305 cycles per
                      load ahead that section 10.5 states. The loads share the
                      return bus with the stream reads of running engines, and
                      partition 2's bank takes 64 cycles of writes after its first
                      beat, so a load whose beats return late ends past 300.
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
                      within 0.85 %.
5     weakness        Planted faults M018 and M024 of the mutant table are waived.
                      M024 is equivalent while the position it changes is defined
                      (shown by induction at depth 6), and M018 only delays
                      slice_done by one cycle in a halt during the context load,
                      which no rule fixes (bounded check to depth 40). M025 is
                      recorded as equivalent: the credit-check pointer only takes 0
                      to NUM_CHANNELS - 1, shown with Yosys equiv_induct at
                      NUM_CHANNELS 16, 4 and 3. An eqy run of it stopped at its time
                      limit.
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
                      unit test and 252 to 278 at the top level, at a 200-cycle
                      latency), not only for their write-out. The staging grew from
                      5,453 to 8,441 registers once per block (``make synth-unit
                      UNIT=jk_ctx_stage``).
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
                      channels, and sched_progress bounds the reserved head's wait
                      only while its holder stays admissible (credit, in-flight
                      limit, pool slot), which depends on the host's consumer index
                      and is assumed.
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
====  ==============  ==============================================================
