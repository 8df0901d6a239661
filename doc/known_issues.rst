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
4     missed target   One slice engine misses 533 MHz at the slow corner by 177.5 ps
                      in the synthesis timer's ideal-clock report (``make synth-unit
                      UNIT=jk_se``, 20 % port delays), while the layout estimate of
                      the same run is met by 0.4 ps. The worst paths are the
                      decoders' offset update after a pending shift, and outside the
                      decoders the prefetch beat counter of ``jk_bsfe_stream``
                      (about -93 ps). The decoder alone meets the clock by 39.3 ps
                      (``make synth-unit UNIT=jk_ad``) after two attempts, and
                      partitions 0 and 1 together miss by 28.5 ps (``make
                      synth-unit UNIT=jk_pe_tree``).
5     weakness        A prefetch stream reaches 2.25 to 2.43 bits per cycle at a
                      200-cycle read latency (``jk_bsfe`` test of ``make test``),
                      because every read needs reserved landing space in the
                      stream's 64-byte buffer.
6     missed target   On a dense stream (64 8x8 CUs per CTU, every TU coded) one
                      engine decodes 1.329 bins per cycle against the 1.34 that the
                      aggregate target needs per busy engine (``jk_se`` test of ``make
                      test``). Partition 4 sets the rate, because unary and escape
                      prefixes take one bin per request.
7     weakness        ``jk_pe_transform.v`` and ``jk_pe_significance.v`` hold about
                      720 and 640 lines of logic, past the 600-line split guideline.
8     weakness        ``jk_ctx`` holds about 5,600 registers per engine, mostly its
                      image staging buffers.
9     weakness        Partition 0 decodes at most 0.5 bins per cycle, because each
                      of its bins decides the next request.
====  ==============  ==============================================================
