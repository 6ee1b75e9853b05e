Known issues
============

This list holds every test that fails, every target that is not met and every
feature that is not built yet, each with its reason. The test runner reads the
failing-tests section, so a listed test is reported but does not fail the run.

Failing tests
-------------

None.

Targets not met
---------------

None measured yet.

Features not built
------------------

None listed yet.
