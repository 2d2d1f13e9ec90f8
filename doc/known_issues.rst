Known issues
============

Each line is a test that fails today, a target that is missed, or a feature that is not built yet. A test
listed here still runs in ``make test`` and is reported as an expected failure, so it cannot fail CI, and it
leaves this list when it passes.

Failing tests
-------------

Missed targets
--------------

Features not built
------------------

* PCM/FM detection. The branch metrics, the feed-forward filter and the decision feedback are not built, and
  the detector gives zero branch metrics in this mode.
* ARTM CPM detection. The pseudo-symbol weights, the trellis connectivity and the parity retry are not built,
  and the detector gives zero branch metrics in this mode.
