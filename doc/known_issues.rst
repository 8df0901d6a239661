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
1     not built       The top level ``jk_cabac`` is not on main yet, so the shipped
                      builds are neither linted nor elaborated and no top-level test
                      runs. Units are linted, elaborated and tested on their own.
2     not built       No mutant has joined CI. The table waits for the draw over the
                      units whose own tests pass.
3     not built       Line and branch coverage, formal proofs, the layout flow and
                      the full-size synthesis have no make target yet.
4     failing test    ``jk_se`` (slice-engine test): every case check passes, but a
                      halted ``jk_pe_significance`` withdraws a decoder request
                      before ``jk_ad`` takes it, and ``jk_ad_checker`` requires
                      requests to be held.
5     missed target   ``jk_ad`` alone misses 533 MHz at the slow corner by 90.4 ps
                      (``make synth-unit UNIT=jk_ad``, ideal clock, 20 % port
                      delays). The path runs from the bank read data through the
                      next-state precompute. Inside the partition wrappers the same
                      path misses by 170 to 230 ps.
6     weakness        A prefetch stream reaches 2.25 to 2.43 bits per cycle at a
                      200-cycle read latency (``jk_bsfe`` test of ``make
                      test``), because every
                      read needs reserved landing space in the stream's 64-byte
                      buffer.
7     missed target   On a dense stream (64 8x8 CUs per CTU, every TU coded) one
                      engine decodes 1.329 bins per cycle against the 1.34 that the
                      aggregate target needs per busy engine (``jk_se`` test of ``make
                      test``). Partition 4 sets the rate, because unary and escape
                      prefixes take one bin per request.
8     weakness        ``jk_pe_transform.v`` and ``jk_pe_significance.v`` hold about
                      720 and 640 lines of logic, past the 600-line split guideline.
9     weakness        ``jk_ctx`` holds about 5,600 registers per engine, mostly its
                      image staging buffers.
10    weakness        Partition 0 decodes at most 0.5 bins per cycle, because each
                      of its bins decides the next request.
====  ==============  ==============================================================
