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
                      engine-cycles against 0.125 in its worst window (Verilator; in
                      the team simulator it ran dry before a whole window), and in
                      top_wait_wide an 8-slice frame waited 3,795 cycles where the
                      longest frame running at its head had 3,059 left (``make
                      test``). A reading of the RTL and a small model point to two
                      causes. First, the engine-cycles that a reservation holds idle
                      are charged to the waiting channel, as section 10.2 of the
                      interface specification requires, while the test's share and
                      the CYCLES counter count only engines of running gangs, so the
                      two rules disagree by about a sixth of the engine capacity in
                      this traffic. Second, credit is granted when no selectable
                      channel has a positive deficit, and a channel is not
                      selectable for some tens of cycles after each of its
                      admissions, so light channels gain credit while a heavy
                      channel waits with credit. The wide-frame wait is suspected to
                      come from a narrow head taking the single reservation. The
                      scheduler shows neither its head nor its reservation at its
                      ports, so the wait check places the head by a copy of the
                      deficit rule.
2     failing test    top_ctx_two_gangs: context loads take 279 to 304 cycles from
                      their first memory read at a fixed 200-cycle latency, against
                      the 300 cycles of the interface specification, section 10.5.
                      One load, which overlapped the loads of two other gangs, took
                      304 cycles in the team simulator, while Verilator saw every
                      load within 300. The wait from gang start to the first request
                      was 225 to 579 cycles.
3     failing test    top_isolation: with one channel sending corrupted frames and
                      another channel's consumer stopped, the two other channels ran
                      25 % (Verilator) and 42 to 46 % (team simulator) faster than
                      in the clean reference run, against the 5 % limit. The faulty
                      channel's frames end early, and the scheduler gives their
                      engine time to the others. Whether a rise counts against the
                      target, and how the faulty channel's unused share should be
                      handed out, is not settled. The retire bound holds in the same
                      run (worst 813 cycles from the final error).
4     failing test    top_reset_busy: the reset is placed by a memory stop
                      calibrated on the design before the shared context staging and
                      the new scheduler, and it no longer meets a context load and a
                      completion retry in progress together, so the test's own
                      precondition check fails. The reset does not meet a
                      head-of-line reservation either.
5     weakness        Planted faults M018 and M024 of the mutant table are waived.
                      M024 is equivalent while the position it changes is defined
                      (shown by induction at depth 6), and M018 only delays
                      slice_done by one cycle in a halt during the context load,
                      which no rule fixes (bounded check to depth 40). M025 is
                      recorded as equivalent: the credit-check pointer only takes 0
                      to NUM_CHANNELS - 1, shown with Yosys equiv_induct at
                      NUM_CHANNELS 16, 4 and 3. An eqy run of it stopped at its time
                      limit.
6     not built       Line and branch coverage, formal proofs (gang exclusivity, the
                      reservation's bound, the read-ID bookkeeping), the layout flow
                      (make pnr), gate-level simulation and equivalence checking
                      have no make target yet.
7     missed target   The default build misses 533 MHz at the slow corner by 261.7
                      ps in the synthesis timer's ideal-clock report, while its
                      layout estimate meets by 3.8 ps (``make synth``). The worst
                      paths run from the even/odd select register of partition 3's
                      split context bank into its decoder, and from partition 0's
                      node depth into its split context (-199.9 ps). By unit (``make
                      synth-unit``), jk_se misses by 85.4 ps, jk_pe_tree by 63.0 ps
                      and jk_pe_tu by 25.9 ps, every failing path inside a jk_ad
                      instance and starting on a net of fan-out 44 to 79. jk_ad
                      (+25.7 ps), jk_pe_lvl (+17.7 ps), jk_sched (+4.7 ps), jk_ctx
                      (+104.8 ps) and jk_ctx_stage (+40.0 ps) meet. Results move by
                      up to about 180 ps between runs after unrelated edits.
8     weakness        The level run's request bound follows a result by two cycles,
                      because its parse reads only the carry register. Groups with
                      few coefficients take up to two cycles more than with one-bin
                      requests, so one engine at 2160p density fell from 2.045 to
                      1.932 bins per cycle (``jk_se``) and top_e1_frames from 1.31
                      to 1.26 bins per engine-cycle.
9     weakness        Partition 0 decodes at most 0.5 bins per cycle, because each
                      of its bins decides the next request. It holds 0.5 to 15 % of
                      an engine's bins on the jk_se rate streams and runs four CTUs
                      ahead of the others, so it does not limit the engine.
10    weakness        After a completion write fails for good, the younger frames of
                      that channel are discarded, and software must rewrite
                      DESC_CONSUMER to submit them again.
11    weakness        The context staging unit serves one load at a time, so a
                      gang's first read request can wait about 270 cycles for each
                      load ahead of it at a 200-cycle latency. The specification
                      does not bound this wait.
12    weakness        While the channel under the scheduler's pointer has credit but
                      no free engine, other channels may start only frames that fit
                      the free engines, and none is admitted while its next
                      descriptor is fetched, for up to one descriptor read.
13    weakness        jk_sched_admit.v and jk_sched_fetch.v hold about 650 lines
                      each including ports, near the 600-line split guideline.
14    not built       top_throughput covers only the first two 3840-wide frames of
                      each channel, so the gap between frames is not measured.
                      ``make fairness-full`` and ``make throughput-full`` have not
                      been run, because full 2160p frames take hours in one
                      simulator.
15    weakness        top_credit_fetching checks weights 4 and 1 over windows of 10
                      frames with a 20 % tolerance, because 5 % is not reachable
                      over such short windows. Its worst windows gave 0.933 against
                      0.800 and 0.225 against 0.200 (``make test``), inside 20 % but
                      not inside 5 %.
16    weakness        The full synthesis reports four x-propagation warnings from
                      the prefetch streams' poison registers into jk_ad. No cause
                      was found, and both simulators pass.
====  ==============  ==============================================================
