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
1     failing test    Two top-level tests fail. top_status_desc: a descriptor whose
                      read returns SLVERR is reported with the tag and slice field
                      of the poisoned beat, where the model gives zero; the
                      specification does not yet say which. top_status_header: after
                      a gang runs a HEADER frame, the engines that listened for a
                      context image that never came start the next load while the
                      old one is still waiting, and jk_ctx_checker flags it; the
                      output is correct. The other thirteen top-level tests pass in
                      both simulators.
2     weakness        Planted fault M025 of the mutant table (the reset value of the
                      scheduler's credit-check pointer) survives the scheduler test
                      and stays out of the CI run. M018 and M024 are waived: M024 is
                      equivalent while the position it changes is defined (shown by
                      induction at depth 6), and M018 only delays slice_done by one
                      cycle in a halt during the context load, which no rule fixes
                      (bounded check to depth 40).
3     not built       Line and branch coverage, formal proofs (gang exclusivity, the
                      reservation's bound, the read-ID bookkeeping), the layout
                      flow, gate-level simulation, equivalence checking and the
                      full-size synthesis have no make target yet.
4     not built       Deficit accounting by weight, the head-of-line reservation and
                      the charge for reservation idle time are not built; channels
                      are selected in plain round robin and WEIGHT is stored but
                      unused. The fairness, isolation and full-frame throughput
                      tests do not exist yet.
5     missed target   One slice engine misses 533 MHz at the slow corner by 177.5 ps
                      in the synthesis timer's ideal-clock report (``make synth-unit
                      UNIT=jk_se``, 20 % port delays), while the layout estimate of
                      the same run is met by 0.4 ps. The worst paths are the
                      decoders' offset update after a pending shift, and outside the
                      decoders the prefetch beat counter of ``jk_bsfe_stream``
                      (about -93 ps). The decoder alone meets the clock by 39.3 ps
                      (``make synth-unit UNIT=jk_ad``) after two attempts, and
                      partitions 0 and 1 together miss by 28.5 ps (``make synth-unit
                      UNIT=jk_pe_tree``).
6     missed target   The scheduler misses 533 MHz by 45 to 75 ps in unit synthesis
                      (``make synth-unit UNIT=jk_sched``), on adds of 34 to 39 bits
                      in the descriptor check that synthesis builds as ripple
                      chains.
7     weakness        A prefetch stream reaches 2.25 to 2.43 bits per cycle at a
                      200-cycle read latency (``jk_bsfe`` test of ``make test``),
                      because every read needs reserved landing space in the
                      stream's 64-byte buffer.
8     missed target   On a dense stream (64 8x8 CUs per CTU, every TU coded) one
                      engine decodes 1.329 bins per cycle against the 1.34 that the
                      aggregate target needs per busy engine (``jk_se`` test of
                      ``make test``). Partition 4 sets the rate, because unary and
                      escape prefixes take one bin per request.
9     weakness        Partition 0 decodes at most 0.5 bins per cycle, because each
                      of its bins decides the next request.
10    weakness        ``jk_pe_transform.v`` and ``jk_pe_significance.v`` hold about
                      720 and 640 lines of logic, past the 600-line split guideline.
11    weakness        ``jk_ctx`` holds about 5,600 registers per engine, mostly its
                      image staging buffers, and the bank word still carries the 3 x
                      (q >> 1) field, which the decoder writes but no longer reads.
12    weakness        The scheduler has 2 x NUM_ENGINES frame slots, at most
                      NUM_ENGINES per channel. Frames that retired behind a long
                      older frame hold their slots, so two such channels can block
                      the others.
13    weakness        After a completion write fails for good, the younger frames of
                      that channel are discarded, and software must rewrite
                      DESC_CONSUMER to submit them again.
14    weakness        The team simulator's runner cannot yet start a test from a
                      random two-state initial state, so top_random_init starts from
                      random state only in Verilator. Run by hand with that option,
                      the testbench passed, and jk_regs_checker fired at the first
                      clock for three seeds because its past-reset check reads the
                      value before any reset edge.
15    not built       The top-level testbench does not report the two retire
                      intervals (from the first error flag and from the frame's
                      final error) or the context-load time at the top level.
====  ==============  ==============================================================
