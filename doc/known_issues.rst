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
1     failing test    top_fairness fails: the weight-1 channels take more than their
                      share. The held-credit rule of section 10.2 of the interface
                      specification is built and kept, with DESC frames charged one
                      quantum, the 72-bit deficit, widest heads first and the
                      takeover of a narrower reservation, whose idle charge on the
                      engines of the new block moves to the taker. In the team
                      simulator the weight-1 channels' worst windows of 100 frames
                      were 5.9 % and 4.5 % over their share and those of the
                      weight-2 and weight-4 channels 0.1 % and 1.8 %. Before the
                      charge moved they were 5.4 %, 6.1 %, 2.3 % and 1.4 %. A share
                      monitor (dv/debug) counted each channel's grants, charges,
                      cuts to one quantum and cycles of held credit and found no cut
                      and no missed grant while the four channels were backlogged
                      (138 of 139 grants reached all four). The excess comes from
                      the deficit swing of the wide channels. At each grant the
                      weight-4 channel stood between -11,919 and 0 engine-cycles and
                      the weight-2 channel between -5,394 and 0, because an 8-slice
                      frame with the idle engines of its reservation costs up to
                      about 12,000 engine-cycles, against about 48,700 for a
                      weight-1 channel's share of a window. Without the takeover the
                      weight-1 channels reached 4.6 % and 5.5 %, but the weight-2
                      channel had no whole window, which fails the test. Picking the
                      most-owed channel gave 5.3 % and 3.0 %, with no whole window
                      for the weight-2 and weight-4 channels. Neither was kept.
                      Reservations held about 20 % of the engine capacity idle in
                      this test. These were the two attempts at the figure. In
                      Verilator (``make test``) the weight-1 channels reached 6.6 %
                      and 4.4 % and the weight-4 channel 1.2 %, and the weight-2
                      channel had no whole window of 100 frames while backlogged,
                      which fails the test on its own.
2     failing test    top_desc_flood fails on the held-credit rule. Channel 0 rings
                      900 descriptors, each failing one descriptor check, beside
                      three backlogged channels of weights 1, 1 and 2. The engines
                      were owned or reserved 0.7263 (team simulator) and 0.7125
                      (Verilator) of the backlogged interval against the 0.85 that
                      the test asks, and DESC frames retired up to 6,236 cycles
                      (mean 1,259) and 5,603 cycles (mean 1,294) after their
                      descriptors returned, against 2,000, most of it before the
                      completion entry was handed to the record writer. The three
                      other channels held their shares within 4.42 % and 3.89 %. The
                      85 % threshold is the test's own, and a control run of the
                      three channels without the flood, which would show whether the
                      flood causes the idle time, has not ended.
3     weakness        Context loads end within 300 cycles of their first memory read
                      with little margin: the worst is 293 cycles in
                      top_ctx_eight_gangs in Verilator, against 278 in the team
                      simulator and 249 in the jk_ctx unit test (``make test``). A
                      load still ends about 48 cycles after the first beat of
                      partition 3's bank, and the test memory picks at random among
                      the due reads, so that beat can wait behind up to 32 stream
                      beats.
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
                      within 0.85 %. The healthy channels of top_isolation_loaded
                      now ring every 4,400 cycles instead of 3,500, and each must
                      need at most 90 % of its share in the clean run. On the
                      held-credit rule in the team simulator that pacing still
                      fails: channels 2 to 5 needed 0.682, 0.914, 1.234 and 1.518
                      engines against the limit of 1.440, and the engines were owned
                      0.832 of the clean run against 0.85. The rates stayed within
                      +1.65 to +3.33 % and the worst bad frame retired 1,289 cycles
                      after its final error. In Verilator with the same pacing the
                      engines were owned 0.8026 of the clean run, every healthy
                      channel stayed under its limit and the rates within 3.33 %,
                      and the test stays marked.
5     weakness        Planted faults M018 and M024 of the mutant table are waived.
                      M024 is equivalent while the position it changes is defined
                      (shown by induction at depth 6), and M018 only delays
                      slice_done by one cycle in a halt during the context load,
                      which no rule fixes (bounded check to depth 40). M025 is
                      recorded as equivalent: the credit-check pointer only takes 0
                      to NUM_CHANNELS - 1, shown with Yosys equiv_induct at
                      NUM_CHANNELS 16, 4 and 3. An eqy run of it stopped at its time
                      limit.
6     not built       ``make pnr`` lays out the e2c4 build whole and flat. Its one
                      run, on the design before partition 2's context bank was built
                      in halves and before the held-credit rule (18 register-file
                      macros then, 20 now), routed all 323,439 signal nets with no
                      design rule violation, met setup (+114.7 ps at WC, +689.3 ps
                      at BC) and hold (+45.1 ps at WC, +10.9 ps at BC) and passed
                      the final check. It skipped the repair after global routing to
                      save time, and after global routing 51 end points missed hold
                      at BC by up to 13.6 ps, which detailed routing cleared. The
                      committed settings keep that repair and have not run on the
                      flat build. The proof of the routed netlist against its RTL
                      did not decide within its budget of 2,400 s on four threads of
                      a loaded machine, so it counts as failed and ``make pnr`` has
                      not passed as a whole. The layout's timing repair rebuilt 573
                      cones of logic and swapped pins on 303 instances, the likely
                      reason, and the default budget of 1,800 s in the proof script
                      is too small for this build. A second attempt with 6,000 s had
                      not decided when this list was written. ``make gates`` passed
                      on the routed netlist in the team simulator: the reset check
                      from unknown values and top_e2c4_frames (8 frames, 14,015
                      cycles), which failed as it should on a copy with an inverter
                      on an address output. The reset check only looks for unknown
                      outputs, so it cannot catch a known but wrong one. The
                      gate-level runs leave out the testbench's unit monitors and
                      use no cell delays. The layout has not been run on the current
                      design, and the unit-by-unit list went with the change to the
                      whole layout. The register-file macros are placed in one row
                      by the layout's own script rather than by the macro placer,
                      whose placement of the units left several hundred shorts and
                      which was not tried on the whole layout, and the platform
                      times them with a typical model at both corners. The layout
                      took 6,710 s on a heavily loaded machine.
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
                      past the per-run limit of make test. Its figure is 12.353 bins
                      per cycle in Verilator with the held-credit rule in place
                      (``make test``), and 12.355 in the team simulator before the
                      rule. ``make throughput-full`` ran once in Verilator only,
                      with one whole 3840x2160 frame per channel (13.54 bins per
                      cycle), on an earlier design. A team-simulator run on the
                      held-credit rule restarted from its first cycle twice after
                      internal faults of the simulator and had checked 6 of 16
                      frames when this list was written. ``make fairness-full`` ran
                      once in the team simulator, on the held-credit rule before the
                      takeover moved its idle charge (1,571 s, 507,444 cycles, 2,760
                      frames), and failed, because the two weight-4 channels had no
                      whole window of 100 frames before the first channel ran dry.
                      Every other channel stayed within 5 % (weight 1 within 3.37 to
                      4.05 %, weight 2 within 2.35 to 3.96 %). It has not been run
                      in Verilator.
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
15    weakness        ``make ci`` has not been shown to end within 100 minutes on
                      two cores. It runs lint, elaboration and the proofs beside the
                      tests and the mutants after them, shares one compiled design
                      between the runs of one top and file list in both simulators,
                      and builds the default top's Verilator model at -O1 and every
                      other model at -O0 (Top-Level Test Plan, section 9). Two runs
                      with two jobs on two cores of a loaded machine did not end
                      (Top-Level Test Plan, section 9.3). In the first the mutants
                      still shared the cores equally with the tests, and the default
                      top's Verilator build passed its 3,600 s limit. No run on
                      eight cores of an idle machine has been made with the current
                      design. The team simulator's top-level runs take about four
                      times the processor time of the same runs in Verilator, and
                      the whole target is estimated at over 12,000 s of processor
                      time. The build limit of 3,600 s is wall time, so a starved
                      build on a busy two-core machine can pass it, as it did in a
                      measured run while the mutants still shared the cores equally.
                      Running the mutants beside the tests was built and taken back:
                      at a lower priority a vector generator of their baseline
                      passed its 900 s run limit while the tests ran. The coverage
                      figures of the README (99.4 % of lines, 98.6 % of branches, 15
                      of 15 cover points) come from the last whole run of ``make
                      ci`` before the current design.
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
                      twelve worst paths enters bank 2. The context store grew by
                      one macro per engine, to 68 in the default build.
18    weakness        The 72-bit deficit covers eight engines held idle through the
                      longest frame at the largest WATCHDOG_LIMIT. With the watchdog
                      disabled a frame has no bound, and a holder's deficit
                      saturates at -2^71 after that many idle engine-cycles.
19    weakness        top_wide_header_errors holds the two 4-slice channels to at
                      least 95 % of their share of the engine-cycles spent, not to
                      within 5 % both ways. On the held-credit rule they took 0.3193
                      and 0.3603 against 0.3333 over the backlogged interval (team
                      simulator), so channel 2 took 8.1 % more than its share, and
                      on the earlier scheduler 0.3606 and 0.3537, which left the
                      8-slice channel 14 % below its share.
20    weakness        The team simulator restarted two long top-level runs from the
                      beginning after an internal fault of its own, each after about
                      270,000 cycles on a heavily loaded machine (top_desc_flood and
                      top_isolation_loaded on the earlier scheduler), which doubles
                      their time. Neither ended with an error line.
21    weakness        The reset input reaches every control register in one cycle.
                      In the e2c4 layout its paths failed by 672.3 ps after
                      placement and met only after the repair at the clock tree
                      (+69.9 ps from rst_n to m_axi_bready), and the default build
                      has over three times as many registers. A registered reset
                      distribution was built and measured but not merged. It sampled
                      rst_n in one register and gave each unit (jk_regs, jk_sched,
                      jk_gang, jk_memif, jk_rec, jk_ctx_stage and each engine) its
                      own copy register, marked keep and also cleared directly by
                      rst_n, with a second chain that gated both sides of every port
                      handshake, so that the register port first accepted a transfer
                      two edges after rst_n was sampled high and the units left
                      reset together. Synthesis of the e2c4 build kept the 11
                      registers of the tree apart, and the team simulator passed the
                      reset and frame tests, but in Verilator the bound checkers,
                      disabled by their unit's own reset copy, ran on its random
                      power-up value at the first edge and failed. Each checker must
                      be disabled until its unit has seen a reset before such a tree
                      can be merged.
22    weakness        top_e2c4_frames and the gate-level runs use the testbench's
                      ports-only mode, which does not check the CYCLES counters, the
                      retire bound, gang starts or the completion hand-over.
                      jk_tb_port_checks.svh repeats the names of the system-check
                      tasks that tb_jk_cabac.sv calls, so a new one needs a matching
                      stub there.
23    weakness        The scheduler unit test's case of a long frame under an
                      8-engine reservation runs 5 million cycles, so jk_sched takes
                      about 4 minutes in Verilator and 2 minutes or more in the team
                      simulator, and its watchdog grew to 8 million cycles, so a
                      planted fault that hangs it runs that long before it is
                      caught.
24    weakness        A channel that holds the reservation keeps it while its output
                      ring has no room, because the reservation is dropped only when
                      the channel is disabled or its head is no longer ready. A
                      channel whose ready head fits nowhere beside the reserved
                      block then keeps holding credit, and no channel is refilled
                      until the host frees that ring. This was found by reading the
                      RTL and has not been simulated.
25    weakness        The scheduler checker's own count of the wait on a busy block
                      still restarts at a DESC frame of the holder's channel, where
                      the shared reference count does not.
====  ==============  ==============================================================
