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
1     failing test    top_fairness fails on its weight-1 channels. In Verilator
                      channels 0 and 1 had worst windows of 100 frames 5.73 % and
                      5.14 % over their share, and those of the weight-2 and
                      weight-4 channels 2.96 % and 2.82 % (``make test``). In the
                      team simulator channel 1 was 5.23 % over and channel 0 4.80 %
                      (a run of the test alone), where the test passed before (item
                      42). Its line in the test list takes, in both simulators, the
                      fairness errors of channels 0 and 1 above their share and no
                      other error, and ``make test`` runs it in Verilator only. The
                      held-credit rule of section 10.2 of the interface
                      specification is built as written. The test prints the bound
                      of that rule computed from its own frames, one largest frame
                      of the channel with the idle engines of its reservation plus
                      one quantum over the window's engine-cycles: 3.24, 2.99, 4.73
                      and 5.24 % for the four channels. The weight-1 channels exceed
                      it, because the other channels' lag in a window also moves the
                      window's total. Adding every channel's largest frame, each
                      weighted by its share, gives 9.91, 8.93, 8.99 and 9.61 %, and
                      every measured figure stays under that. In this test one
                      8-slice frame with its reservation costs about a quarter of a
                      weight-1 channel's window, so the miss comes from the size of
                      the frames, which preemption at row boundaries, a later
                      feature, would shrink. The figures move by about half a
                      percent with the timing of the gangs' starts: before the first
                      engine read the whole length table (item 42) they were 5.84
                      and 4.86 % for channels 0 and 1. An earlier share monitor run
                      (dv/debug) found no missed grant and no wrong cut. Moving the
                      takeover's idle charge and picking the most-owed channel were
                      the two attempts at the figure, and the second was not kept.
2     failing test    top_desc_flood fails in the team simulator on its rate check
                      against a control run: channel 2 ran 5.16 % slower than in a
                      run of the same three channels without the flood, against 5 %
                      (a run of the test alone, as ``make test-all`` runs it). Its
                      line in the test list takes, in the team simulator only, the
                      isolation error of channel 2 slower than the control run and
                      no other error. In Verilator the three backlogged channels ran
                      within -2.21 to -1.01 % of the control run and the test passes
                      (``make test``). Each channel's rate depends on the order in
                      which the three run dry, and a change of the gangs' start
                      timing alone (item 42) moved the figures by several percent:
                      before it channel 2 ran 5.42 % faster in Verilator, and the
                      team simulator passed. The engines were in use 0.967 and 0.948
                      of the backlogged interval in Verilator against the test's
                      0.85, and all 900 DESC frames that the generator sends were
                      taken and retired within 2,000 cycles of their take. Pacing
                      the channels below their share does not give a stable measure:
                      one doorbell per channel every 1,649 cycles held the rates
                      within 0.2 % but kept the engines in use only 0.55 of the
                      interval, and with 1,200 descriptors doorbells every 1,150 and
                      1,000 cycles moved channels 1 and 2 by up to 7.74 %. The DESC
                      cases of the scheduler unit test place a DESC frame behind a
                      good head of 8, 4 or 1 slices that waits for a block (design
                      review row 4.1): in both simulators it was taken 10 to 13
                      cycles after the head's commit, charged exactly one quantum,
                      became visible after the head and retired 10 to 44 cycles
                      after its take.
3     weakness        Context loads end within 300 cycles of their first memory read
                      with little margin: the worst at the top level is 288 cycles
                      in top_ctx_two_gangs in Verilator and 286 in the team
                      simulator, against 249 in the jk_ctx unit test (``make
                      test-all``). A load still ends about 48 cycles after the first
                      beat of partition 3's bank, and the test memory picks at
                      random among the due reads, so that beat can wait behind up to
                      32 stream beats. Under write backpressure and random latency,
                      where the 300-cycle check is not applied, loads of ``make
                      throughput-full`` took up to 311 cycles (Verilator) and 313
                      (team simulator).
4     weakness        top_isolation_loaded passes its premise that the engines are
                      loaded with little margin. It paces four healthy channels of
                      mixed gang widths at one frame every 4,400 cycles beside a
                      faulty and a stopped channel, and needs the engines owned 85 %
                      of the clean run. They were owned 85.88 % in Verilator (``make
                      test``), and their rates stayed within +1.66 to +3.45 % of the
                      clean run. Most idle time is the drain of channel 0's 8-slice
                      reservations while healthy gangs finish, and the figure moves
                      by several percent with the order of the drains: the same test
                      gave 83.6 % (Verilator) and 82.8 % (team simulator) with the
                      gangs' start timing of before item 42. Three other pacings
                      were run in the team simulator: one 8-slice frame of channel 0
                      in nine gave 86.6 %, one in thirteen 84.4 %, and one in nine
                      with larger frames on channels 2 and 3 gave 83.9 %, so none
                      gave margin and none was kept. top_isolation, whose healthy
                      channels are backlogged, checks instead that each keeps at
                      least 95 % of its weight's share of the engine-cycles spent
                      while they have work. Channels 2 and 3 took 0.3162 and 0.3205
                      (Verilator) and 0.2990 and 0.3282 (team simulator) against a
                      floor of 0.2375, and their rates against the clean run, +20.99
                      % and +22.74 % in Verilator, are printed without a check,
                      because a race at the end of the clean run sets them. A trace
                      of top_isolation showed free engines idle for about 300 cycles
                      while channel 2 had frames waiting, and the held-credit rule
                      of section 10.2 of the interface specification makes that
                      wait. Such a wait lasts at most the hold, which ends when the
                      fetch returns. A monitor over the whole run found no channel
                      with credit and a ready head that fitted the free engines
                      waiting more than 21 cycles. top_isolation_paced passes within
                      -0.40 to +0.44 % (Verilator) and -0.96 to +0.41 % (team
                      simulator).
5     weakness        Planted faults M018 and M024 of the mutant table are waived.
                      M024 is equivalent while the position it changes is defined
                      (shown by induction at depth 6), and M018 only delays
                      slice_done by one cycle in a halt during the context load,
                      which no rule fixes (bounded check to depth 40). M025 is
                      recorded as equivalent: the credit-check pointer only takes 0
                      to NUM_CHANNELS - 1, shown with Yosys equiv_induct at
                      NUM_CHANNELS 16, 4 and 3. An eqy run of it stopped at its time
                      limit.
6     weakness        ``make pnr`` lays out the e2c4 build whole and flat and passed
                      on the release's RTL: 331,876 of 331,876 nets routed with no
                      design rule violation, setup +199.4 ps at WC and +957.6 ps at
                      BC, hold +46.8 ps at WC and +18.2 ps at BC, and both delays on
                      all 811 ports. Its routed netlist is proved equal to the RTL
                      in two steps, the synthesized netlist against the RTL as a
                      whole (415 s) and the routed netlist against the synthesized
                      one register by register (12 s), and each step's planted
                      difference was caught. The margins are thin: the synthesized
                      e2c4 build meets by only +5 ps in the layout estimate, and
                      -186.2 ps in the ideal-clock report. The planted difference of
                      the synthesis step took 1,255 s of its 3,600 s budget (2,198 s
                      in an earlier run on a more loaded machine), and that step
                      peaked at 6.7 GB when it was measured, so the default build,
                      which has about three times the cells, has not been proved.
                      The layout's removal of dead logic deletes 4,480 instances,
                      158 of them registers that synthesis kept but nothing reads.
                      The register-file macros are placed in one row by the layout's
                      own script and timed with a typical model at both corners. The
                      gate-level runs (``make gates``) use no cell delays, and the
                      reset check from unknown values only looks for unknown
                      outputs, so it cannot catch a known but wrong one.
7     missed target   The default build misses 533 MHz at the slow corner. On the
                      release's RTL ``make synth`` gave -132.4 ps in the synthesis
                      timer's ideal-clock report and +94 ps in its layout estimate
                      (1,101,350 cells, 227,571 registers, run twice with the same
                      result). Two attempts have been made at the clock since, each
                      on the worst paths of its time, and the miss is kept with
                      those figures. The first closed the deficit update loop of
                      jk_sched_share (+24.6 ps in ``make synth-unit UNIT=jk_sched``,
                      which gives -91.4 ps in the admission) and the bank-3 address
                      path of partition 3 (no path into jk_ctx among the 200 worst
                      of ``make synth-unit UNIT=jk_se``). The second took the next
                      paths. The consumed-bit count of jk_ad reads its own copy of
                      the bin count, and the stream forms its offered and end counts
                      through written-out borrow networks, which moved the stream's
                      offered count from +100.5 to +234.2 ps and its end flag from
                      +88.4 to +156.7 ps in ``make synth-unit UNIT=jk_se``. jk_regs
                      decodes the read channel as the address is taken and ORs the
                      channels' words, which moved the read data from +234.6 to
                      +350.3 ps in ``make synth-unit UNIT=jk_regs``. ``make
                      equiv-unit`` proved jk_ad, jk_bsfe and jk_regs, and the bins
                      per cycle of jk_se and top_e1_frames are unchanged. In the
                      whole design neither path stayed among the 200 worst end
                      points, but the ideal-clock slack of a ``make synth`` run with
                      these changes and a RAM wrapper change that was then taken
                      back was -237.2 ps (estimate +2 ps), on paths that did not
                      change: the memory interface's read return (drain_single_reg
                      into return_poison_reg, -237.2 ps), partition 3's state
                      (-195.0 ps), the level decoder's context update (-182.1 ps)
                      and partition 2's tag count (-171.1 ps). Paths that did not
                      change moved by up to 100 ps between runs. On the current RTL
                      ``make synth`` gives -169.2 ps (estimate -51 ps, 1,277,701
                      cells, 271,389 registers, one run), its worst paths engine 0's
                      header sequence into its streams' line issue (state_reg into
                      issue_beats_left_reg, -169.2 ps) and partition 3's tag read
                      into its coded-group registers (-158.4 ps). Three earlier runs
                      on the RTL of the last few changes gave -277.3 ps (estimate
                      -38 ps), worst on the memory interface's read return
                      (drain_single_reg into return_poison_reg), -158.4 ps (estimate
                      -72 ps), worst on the reservation's channel in jk_sched_admit
                      into the claim, and -160.5 ps (estimate +42 ps), worst on
                      partition 3's tag read, although none of those changes touched
                      the memory interface or partition 3. ``make synth-unit
                      UNIT=jk_pe_lvl`` gives -4.2 ps on the current RTL, in the
                      level partition's emitter, and gave -9.1 ps before the change
                      of its terminate result. ``make synth-unit UNIT=jk_se`` gave
                      -120.8 ps (estimate +50 ps) from the start input into the
                      streams' line issue, which the resume added, and ``make
                      synth-unit UNIT=jk_sched`` -101.9 ps (estimate +26 ps) from
                      the retire's visible sequence into the admission's head, each
                      one run on commit 9583e0d. These paths have had no attempt.
                      Two changes were taken back: kept count steps in jk_fifo moved
                      the partition queues' late pop onto the stored count (-173.6
                      ps), and a held copy in the RAM wrapper took the
                      forwarded-data enable of bank 2 (-51.7 ps) off the late read
                      enable but put a select in front of the decoders' bank data
                      (-143.1 ps). The reservation's channel into the claim was not
                      attempted, because the preemption policy was changing the
                      reservation's block choice there at the time. The ideal-clock
                      report takes wire loads by fan-out and leaves the nets of high
                      fan-out unbuffered, and the whole e2c4 layouts of the
                      release's RTL and of the current RTL met setup and hold at
                      both corners (``make pnr``).
8     weakness        The level run's request bound follows a result by two cycles,
                      because its parse reads only the carry register. Groups with
                      few coefficients take up to two cycles more than with one-bin
                      requests, so one engine at 2160p density fell from 2.045 to
                      1.931 bins per cycle (``jk_se``) and top_e1_frames from 1.31
                      to 1.271 bins per engine-cycle (1.260 in the team simulator).
9     weakness        Partition 0 decodes at most 0.5 bins per cycle, because each
                      of its bins decides the next request. Reading the candidate
                      contexts of the next bin ahead needs a second read port or a
                      copy of the bank and is not built. The partition holds 0.5 to
                      15 % of an engine's bins on the jk_se rate streams and runs
                      four CTUs ahead of the others, so it does not limit the
                      engine.
10    weakness        After a completion write fails for good, the younger frames of
                      that channel are discarded, and software must rewrite
                      DESC_CONSUMER to submit them again. This is the recovery that
                      section 10.7 of the interface specification gives, with the
                      channel stopped, STATUS.WRITE_FAILED set and the interrupt
                      raised, so no record is lost unseen, but a host that does not
                      follow it loses those frames.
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
12    weakness        Descriptor fetches start at most once every three cycles
                      across all channels, against two with one slot. A channel
                      enabled again while a dropped descriptor read is still in
                      flight makes no fetch until that read returns, at most one
                      read latency. The two slots doubled the slot memories to 32
                      entries of flip-flops and added about 35 bits of registers per
                      channel. A head at its channel's limit of frames in flight
                      (NUM_ENGINES, or two with one engine) holds no credit even
                      while no block of its size is free, although it then waits for
                      engines as well.
13    missed target   ``make fairness-full`` gives every channel at least one whole
                      window of 100 frames while all sixteen are backlogged, and
                      fails in both simulators on the release commit: the worst
                      weight-1 windows were 5.82 % (Verilator, three channels over 5
                      %) and 5.47 % (team simulator, one channel) over their share,
                      the weight-2 channels 4.78 % and 4.85 % and the weight-4
                      channels 4.36 % and 4.61 %, over 490,307 and 486,751 cycles.
                      The bound of section 10.2 of the interface specification
                      computed from its own frames is 2.6 to 5.4 % per channel, and
                      7.7 to 9.4 % with every channel's largest frame, so the misses
                      come from the frame sizes as in item 1. ``make
                      throughput-full`` passed with one whole 3840x2160 frame per
                      channel in the team simulator on the release commit (13.534
                      bins per cycle) and in Verilator on commit 19f7fe9 (13.533),
                      whose RTL and testbench the release keeps but for the checks
                      added after it. top_throughput covers four gangs of 3840x512
                      frames in four slices, each running a whole frame and the gap
                      to the next inside the interval, while twelve channels wait
                      (12.346 and 12.344 bins per cycle, ``make test-all``).
14    weakness        The read-ID bookkeeping of jk_memif is proved by k-induction
                      at 2 IDs and 4 slots (``make formal``, memif_read_ids), not at
                      the shipped 16 IDs and 32 slots, where the checker assertion
                      formal_id_open shows in every simulation that no read falls
                      back to ID 0 while every ID holds two. return_owed and
                      nothing_lost stay bounded at 12 cycles of that build
                      (memif_returns_bmc12), because their induction did not end
                      within 400 s. The scheduler proofs run only at 4 engines and 2
                      channels, by k-induction at depth 6 (sched_exclusive) and 18
                      (sched_progress). sched_progress shows that a reserved head
                      that stays admissible starts within 16 cycles of a free block
                      of its size, and that a holder that can't start for a reason
                      other than engines (RUN, ENABLE, a stop, its head gone or no
                      room in its output ring) loses the reservation within
                      NUM_CHANNELS + 4 cycles. A holder that waits only on its own
                      frames in flight or a frame slot keeps the reservation as long
                      as those frames take, and the head that lost a reservation to
                      a takeover has no bound, neither proved. Directed builds of
                      the harness reach a takeover of a narrower reservation (cycle
                      40), a wait after one (cycle 58) and releases for RUN, ENABLE
                      and the output ring (cycle 35), in bounded cover runs that
                      check only from cycles 36, 58 and 33. No cover reaches a
                      release on a stop after a failed completion write. The
                      descriptor slots and the fetch generation are checked in
                      simulation by their checker and not proved.
15    missed target   ``make ci`` misses 60 minutes on two cores, and the
                      requirements' aim of half an hour, after two attempts. On a
                      clean clone of the second attempt's commit, with an empty home
                      folder, under ``taskset -c 0,1`` and two jobs, it took 5,666 s
                      (94.4 minutes) with 10,698 s of processor time (Top-Level Test
                      Plan, section 9.3): lint 778 s, elaboration 64 s and the
                      proofs 1,364 s beside the tests, the tests 4,138 s (7,323 s of
                      processor time), coverage 8 s and the mutants 1,520 s (2,720
                      s), while the other six cores of the machine were loaded. The
                      first attempt's commit took 5,510 s. That run failed because
                      the proof sched_takeover_wait, sharing the two cores with the
                      tests' two jobs, was stopped at its limit of 400 s of wall
                      time; alone it passed in 321 s. The tests and mutants of
                      ``make ci`` now run at a lower priority than lint, elaboration
                      and the proofs, so a proof keeps a whole core, but no two-core
                      run has been made since that change, nor with the preemption
                      tests, which add about 1,700 s of processor time
                      (top_preempt_gangs and top_preempt_widths take about 530 s
                      each in Verilator on a loaded machine). The models that no
                      mutant rebuilds compile their C++ in four groups, which took
                      the Verilator builds from 3,543 s to 2,930 s of processor
                      time, and a mutant's model takes every generated file that its
                      one-line change leaves alone from the compiler cache. The rest
                      goes to the Verilator runs (3,019 s, the longest set by the
                      fairness, throughput and isolation figures that they measure),
                      the team simulator's runs (1,094 s) and the mutants; three of
                      the scheduler mutants run to the testbench's watchdog, and the
                      last of them ran alone on one core for 343 s. Coverage
                      instrumentation costs about 2 % of a build and is kept. The
                      team simulator runs top_credit_fetching, top_isolation_paced
                      and top_stall_holder_four only in ``make test-all``, because
                      their runs there took 502, 367 and 259 s; their Verilator runs
                      stay in ``make ci`` with every check and figure, and the
                      scheduler unit test runs their rules in both simulators. The
                      team simulator runs every unit test but only the top-level set
                      of section 9.4 of the Top-Level Test Plan, so a difference
                      between the simulators in the other top-level tests is found
                      only by ``make test-all``, which runs outside CI and was not
                      run on the current commit. On a newer eight-core machine, a
                      clean clone of commit 8927000 with an empty home folder took
                      2,554 s (42.6 minutes, a miss of the aim of half an hour) with
                      14,975 s of processor time: the tests 1,665 s (10,298 s), the
                      mutants 874 s (3,994 s) and the proofs 408 s beside the tests.
                      Commit b9dabf8, before the nine one-edge reset tests, took
                      2,531 s on the same machine, against 1,404 s on the earlier
                      one, and the new tests ran for 582 s of the tests' run time
                      over both simulators.
16    weakness        The write-forward select of the one-read one-write RAM wrapper
                      (forward_reg in jk_ram_1r1w) has no reset, because the wrapper
                      has no reset input. It only chooses between forwarded and
                      stored read data, and every reader qualifies that data with
                      its own valid flag. A reset needs a new port on every instance
                      of the wrapper.
17    weakness        Partition 2's context bank is built as two halves, so jk_ctx
                      has 7 register-file macros instead of 6 (68 in the default
                      build and 20 in the e2c4 build, both synthesized and the
                      latter laid out on the current design), and a context read
                      drains ahead of the stream reads in jk_memif. ``make equiv``
                      on the release's RTL proved jk_ctx and jk_memif equal to their
                      netlists, each planted difference reported. The slice engine's
                      slack moved from -101.0 to -121.6 ps (``make synth-unit
                      UNIT=jk_se``), and none of its twelve worst paths enters bank
                      2.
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
21    weakness        The reset input is sampled by one register and reaches each
                      unit through a copy of its own, and both ports are gated by
                      the first register and by the copy of the unit behind each
                      port. The copies are kept apart only by a dont_touch
                      attribute. The bound checkers start once they have seen their
                      unit's reset. Each checker has one default disable that reads
                      the unit's reset copy as sampled at the clock edge, and the
                      disables that add a term (slice_start, start_valid,
                      deficit_last_valid) read that term as sampled too, so both
                      simulators keep them off at the same edges. The cover points
                      are not gated in that way, so a random start state can count a
                      cover before the first reset. irq is not gated by the first
                      register and falls two edges after rst_n is sampled low. The
                      port gates' term of the unit's own copy is redundant today,
                      because jk_regs and jk_memif already hold their ports closed
                      in reset, so no test can catch its removal.
22    weakness        top_e2c4_frames, top_reset_first_access, top_reset_pulses and
                      the gate-level runs use the testbench's ports-only mode, which
                      does not check the CYCLES counters, the retire bound, gang
                      starts or the completion hand-over. A statement that needs the
                      monitors must be wrapped in JK_TB_MONITORED, or the ports-only
                      build fails to compile, and an option that leads to such a
                      statement must also be on the ports-only option list, or a
                      ports-only case silently skips that statement.
23    weakness        The scheduler unit test's case of a long frame under an
                      8-engine reservation runs 5 million cycles, so its watchdog is
                      8 million cycles and a planted fault that hangs it runs that
                      long before it is caught. The three jk_sched builds are
                      compiled at -O1 for that reason, and jk_sched takes about 100
                      s in Verilator and 70 s in the team simulator.
24    weakness        A holder's output ring loses room for its head only if the
                      host moves OUT_CONSUMER backwards, so the release of the
                      reservation for that reason cannot happen in normal use. The
                      scheduler unit case and the proof reach it that way, and the
                      STALL_ROOM check of top_stall_holder_eight and
                      top_stall_holder_four has never fired. Both stall tests also
                      passed on the scheduler before the release was built, so they
                      guard the isolation of the other channels rather than tell the
                      two rules apart. The unit case of a head gone while its
                      channel stays enabled forces head_ready low inside jk_sched,
                      and after such a release the old holder holds credit as if it
                      were fetching.
25    weakness        The completion writer keeps at most 8 completion lines
                      unanswered, which caps completion writes at about one per 50
                      cycles at a 400-cycle write latency. A completion line refused
                      by the window check waits for the answers of the lines ahead
                      of it. Younger frames of a channel that stops may already have
                      their completion entries in memory beyond OUT_PRODUCER, where
                      they never become visible.
26    weakness        The reset tests never complete a handshake at the edge that
                      first samples rst_n low, because the testbench drops its valid
                      signals before it, and they do not check the outcomes of
                      transfers cut by a reset (the rest of a write burst, a cut
                      register write). A one-cycle reset in mid-traffic runs only on
                      the e2c4 build, and its reset points depend on random
                      backpressure, so a change of timing can move them, and a
                      missed point fails the test rather than passing it.
27    weakness        A channel holds at most two descriptors, fetched or in flight,
                      so both slots full with a third fetch in flight cannot occur.
                      top_rewind_stopped checks the reachable case of a full head
                      slot and the next descriptor's fetch in flight at the stop,
                      whose margin was 1,400 to 2,600 cycles in the runs made and
                      depends on timing.
28    weakness        The change that named the scheduler's and the top's widths and
                      descriptor fields in jk_defs.vh was tested (lint, elaboration,
                      the three scheduler unit tests and top_e1_frames,
                      top_e2c4_frames and top_e4c16w8192 in both simulators) but not
                      proved unchanged: a Yosys equivalence run of jk_sched before
                      and after did not decide within 15 minutes, and a generic
                      synthesis of both gave the same registers and 0.11 % more
                      gates after. The shared descriptor decode of jk_sched_check
                      and jk_sched_fetch gave a netlist identical to the one before
                      it, but ``make equiv-unit UNIT=jk_sched`` did not pass on it:
                      its proof was equivalent in 404 s, and the run of its planted
                      difference had no answer within a 900 s budget on two threads
                      of a loaded machine, which counts as a failure. The target was
                      not run again with its default four threads and 1,800 s. Short
                      local names E and I (engine and stream index) remain in the
                      requester blocks of jk_memif_read.
29    not built       Preemption at row-group boundaries, the first later feature,
                      is built in every unit but not switched on. The first engine
                      of a gang holds suspend_ready at 0 (jk_se), so jk_sched never
                      requests a suspension, and a channel with PREEMPT set decodes
                      exactly as one without it. SUSPENDS is a real counter and
                      reads zero because nothing increments it. VERSION stays 1.0.
                      Each unit was tested alone. jk_sched applies the policy of
                      section 10.9 of the interface specification (qualifying
                      frames, requests on the reserved block, the remaining-bits
                      rule, the reserved block's choice, suspended heads, resumes,
                      SUSPENDS increments, errors and mode changes), tested in its
                      unit test with behavioural engines, and the five scheduler
                      proofs show that no suspension starts while the engines never
                      offer one. The slice engine's suspend and resume sequencers
                      (jk_se_suspend, jk_se_resume) answer a request, stop every
                      partition at the boundary, write the context, state and
                      line-buffer blocks through the record lane, and on a resume
                      read them back, restore the banks, decoders, streams, line
                      buffer and counts and continue the lane. jk_se_preempt checks
                      the save words against the model's state at the boundary and
                      the records after a resume against the uninterrupted decode,
                      for a one-slice gang and for slice 1 of a two-slice gang.
                      jk_ad, jk_bsfe, jk_ctx, jk_se_neighbor, jk_rec and jk_memif
                      have their save and restore ports and their unit tests. Not
                      unit-tested: a frame stop (rather than an abort) during a
                      save, a header or image failure at a resume, a first engine of
                      a gang of more than one waiting for the final engine's row; in
                      jk_sched a suspended holder keeping its reservation through a
                      disable, a holder without credit, a suspended frame taking
                      over a narrower reservation, a stop with an older suspended
                      frame and a reset in mid-run. No suspension has run at the top
                      level. A trial with suspend_ready connected (the one line in
                      jk_se that holds it at 0 replaced by the sequencer's own
                      ready) ran top_preempt_basic in Verilator and still saw no
                      suspension, because the policy's condition on the holder's
                      credit closes before a request can be made (item 35). With
                      that condition also removed, as an experiment, one frame was
                      requested, saved, counted in SUSPENDS, resumed and finished,
                      and the testbench found its save area equal to the model's and
                      every record and count exact, but the test still failed its
                      own expectation of two suspensions of one frame and a resume
                      on other engines, which one frame suspending or suspended per
                      channel and its single competing channel do not allow; the
                      test's scenario needs changing with the policy. The top-level
                      tests top_preempt_basic, top_preempt_gangs,
                      top_preempt_widths, top_preempt_error_row,
                      top_preempt_save_error, top_preempt_restore_error,
                      top_preempt_disable and top_preempt_run_clear compare every
                      save area with the model at the first resume read, SUSPENDS
                      with the suspensions seen and the error and mode-change
                      outcomes, and they fail on their suspensions check alone in
                      both simulators, as their lines in the test list say;
                      top_preempt_off passes. The testbench's monitors count one
                      start per frame, and top_preempt_registers sets PREEMPT
                      without save expectations, so both need changes once
                      suspensions happen. ENABLE or RUN cleared while a frame is
                      suspending, stops with older and younger suspended frames, a
                      reset during a save and a resume, top_preempt_random, and the
                      suspend, resume, fairness and throughput figures with
                      preemption are not built or measured.
30    weakness        The scheduler checker's own count of the wait on a busy block
                      ends only at a frame of the holder placed on engines, as the
                      shared reference count does, but it does not require the
                      holder to be admissible while it counts, where the reference
                      count does. A holder that waits only on its own frames in
                      flight after its block is freed could therefore trip it,
                      although no test has done so. A DESC frame of the holder's
                      channel cannot be taken while its head waits, because a
                      channel's frames leave in order, so the unit cases show the
                      changed count only through a standalone run of the checker
                      that was not committed.
31    weakness        top_dense_ctu runs two frames of dense CTUs (64 8x8 CUs with
                      every TU coded) in one and two slices, with the write channels
                      held low in 80 % of cycles, in Verilator only in ``make
                      test``. Its final three-row form was not run in the team
                      simulator, where an earlier four-row form passed. That it
                      fails on a lost record was shown only through a changed
                      expected ring word, and on a WATCHDOG retire through a
                      watchdog limit of 40.
33    weakness        Two rules of the suspension policy are built more narrowly
                      than the interface specification states. A frame qualifies
                      only when its whole length, from the descriptor, is below 2^29
                      bytes, where section 10.9 asks for every partition's length
                      below 2^29 bytes, because no port carries the partitions'
                      lengths to the scheduler. A frame of 2^29 bytes or more
                      therefore runs uninterrupted even when every partition is
                      shorter. A resumed gang is given the WATCHDOG_LIMIT in force
                      at the resume, not the value at the frame's first start.
                      Neither can be seen while no suspension is requested (item
                      29).
34    weakness        At a suspension the save sequencer reads each decoder's range
                      and offset and each stream's bit count in its state-block
                      phase, at least 256 cycles after the save starts, with the
                      decoders told to take their pending renormalization shifts
                      from the start of the save. A decoder whose pending shift
                      still lacks stream bits by then, which would need a memory
                      slower than the bound of section 10.13 of the interface
                      specification, would save a state that does not match its
                      stream. No flag tells the sequencer that every shift has been
                      taken. The case cannot arise while no suspension is requested
                      (item 29).
35    weakness        A frame can be suspended only while the reservation's holder
                      holds credit (section 10.9 of the interface specification),
                      and that credit is short. The engines that a reservation holds
                      idle are charged to the holder, and no channel gains a quantum
                      while the holder waits and no other channel is selectable
                      (section 10.2), so the holder's positive deficit lasts about
                      its deficit at the reservation divided by its idle reserved
                      engines, a few hundred cycles. A gang that starts beside a new
                      reservation begins its first CTU, which it must before it
                      qualifies, only after that (in top_preempt_basic channel 1
                      reserved all eight engines with a deficit of +1,384 at cycle
                      4,263, lost its credit at 4,542 with five engines idle, and
                      channel 0's gangs began their first CTUs at 4,931 and 5,361),
                      so none of its frames is ever requested. The rule is built as
                      written. Preemption needs a change of the policy before it can
                      be switched on, for example a holder's credit that counts from
                      the reservation whatever its deficit for a bounded time, and
                      the test scenarios need frames that the policy can cut. In the
                      same run channel 0's 1-slice head reserved engine 0 at cycle
                      277 and lost the reservation at 2,174 to an 8-slice frame of
                      channel 1, and why it was dropped was not traced.
36    weakness        The interface specification (section 10.4) counts the
                      2,000-cycle retire bound of each status from a port event. The
                      testbench measures WRITE from the failing write response
                      (top_write_abort) and DESC from the take, but HEADER, errors
                      of the context image and stream errors only from the cycle in
                      which the error becomes final, so their bound from the port
                      events of that table is stated from the design and not
                      measured.
38    missed target   ``make equiv`` did not decide jk_sched (NUM_ENGINES 8,
                      NUM_CHANNELS 16, 156,561 cells). Its proof ran out of its
                      1,800 s budget on four threads beside the layout (35 compare
                      points undecided), and again alone with ``make equiv-unit
                      UNIT=jk_sched`` on eight threads, beside a ``make ci`` run for
                      its last ten minutes (63 points undecided, among them
                      channel_bins_reg and frame.gang_watchdog_slice_reg). An
                      undecided proof counts as a failure. The release's jk_sched
                      (107,646 cells) was proved in 64 s, and the unit has not been
                      proved since the preemption units were added to it. The
                      scheduler's RTL is proved inside the whole e2c4 build by
                      ``make pnr``, at two engines and four channels, and the five
                      scheduler proofs of ``make formal`` pass. A third run with a
                      budget of 5,400 s, at a lower priority beside the layout's
                      proofs and ``make ci`` for most of its time, left 3 compare
                      points undecided (bits of retire.pool_used_reg) after 5,388 s.
                      A fourth run, ``make equiv`` on the current RTL with three
                      threads beside ``make ci``, ran out of its 1,800 s budget
                      after 1,790 s.
39    failing test    top_wide_header_errors fails in Verilator: channel 2 took
                      0.3085 of the engine-cycles spent over the backlogged interval
                      against a floor of 0.3167 (95 % of 0.3333), while channel 1
                      took 0.3935 (``make test``). In the team simulator the two
                      took 0.3696 and 0.3237 and the test passes. Its line in the
                      test list takes, in Verilator only, the fairness error of
                      channel 2 below its share and no other error. Each narrow
                      channel sends ten frames, so the interval is the test's one
                      window, and one 4-slice frame is about 6 % of it. The bound
                      that the test prints for the held-credit rule over this window
                      is 18.01 % for channel 2, and the requirement's figure is
                      taken over windows of 100 frames. The check is therefore
                      stricter than the requirement, and the rule of section 10.5 of
                      the interface specification that moved it (item 42) is kept.
                      With the gangs' start timing of before that rule the channels
                      took 0.3600 and 0.3610.
40    failing test    top_rewind_stopped fails its premise in the team simulator: no
                      descriptor fetch of channel 0 was in flight when the channel
                      stopped, where the test needs one. The test holds the
                      channel's later descriptor reads 5,000 cycles in the testbench
                      memory, so that a fetch is out at the stop. In the team
                      simulator the context load of a frame ahead of the stop took
                      4,730 cycles after its first memory read, which is the hold,
                      and every later load waited for its turn behind it. The held
                      read and an image read share one AXI ID (the memory interface
                      gives a read a free ID, or else an ID with one read
                      outstanding), and the memory returns the reads of an ID in
                      order, so the stop came only after the held read had returned.
                      The rest of the test, the rewind and the frames after it,
                      passes in both simulators, and the line in the test list
                      takes, in the team simulator only, this premise error and no
                      other. The cause is also a weakness of the design: one slow
                      read delays a context load that shares its ID, and with it
                      every load queued behind that one. The same test passed in
                      both simulators with the gangs' start timing of before item
                      42, whose extra header reads changed the IDs' sharing.
41    weakness        The image read of a frame whose header or table beat fails
                      only on the read of an engine other than the first is given in
                      the interface specification, section 10.5. The testbench
                      memory fails a beat by its address, so every read of those
                      bytes fails and the case is never run.
42    weakness        The first engine of a gang reads the frame header and the
                      whole length table before it asks for its load turn (interface
                      specification, section 10.5), two to six line reads where its
                      own entries took two. In top_fairness, whose reads return
                      after a short latency, the time from an 8-slice gang's start
                      to its load request rose from a mean of 57 to 91 cycles (most
                      76 to 103), and smaller gangs changed by no more than 4
                      cycles, as measured with a probe of the load request against
                      the gang start that was not kept. Read from the memory
                      interface's design, the rise comes from the round robin of its
                      header requesters, which grants the first engine one of its
                      six reads a round beside the other engines' header reads, and
                      from the return of its twelve beats among theirs, but this was
                      not measured. Serving the header reads of gangs' first engines
                      ahead of the other header reads could take much of it back,
                      and has not been built. The shift moved the fairness and
                      isolation figures of items 1, 2, 4, 39 and 40.
43    weakness        The bound checks of the suspension path (the suspension answer
                      and done of jk_se, the save and restore steps of
                      jk_se_control) look back across a reset only from edges at
                      which the unit's reset copy was high, as every bound check
                      does, but no test places a one-edge reset during a suspension,
                      a save or a restore, because no suspension is requested yet
                      (item 29). Their reset-value checks were seen to fire in the
                      unit tests only on scratch copies of the RTL with changed
                      reset values. The partitions take a reset that jk_se holds for
                      one more edge, so a one-edge reset of the block reaches their
                      checkers as a reset of two edges, and their one-edge case is
                      run only by the partition reset at each frame start.
====  ==============  ==============================================================
