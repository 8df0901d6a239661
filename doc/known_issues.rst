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
1     not built       The top level ``jk_cabac`` does not exist yet, so the shipped
                      builds are neither linted nor elaborated and no top-level
                      test runs.
2     not built       No mutant has been drawn, because the table waits for the
                      first units whose own tests pass.
3     not built       Line and branch coverage, formal proofs and the layout flow
                      have no make target yet.
====  ==============  ==============================================================
