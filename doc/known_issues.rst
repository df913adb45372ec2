Known issues
============

Each line names a missing feature, a missed target or a failing test, with
its reason. Tests listed here still run in ``make test``. Their failures are
reported as known and do not fail the target.

Features not built yet
----------------------

* Counters and meters (``dfc_cntmtr``) are not built. ``CNT_READ`` and
  ``MTR_CONFIG`` are answered with BAD_OPCODE, the result color is always
  none, and counter updates named by actions are dropped at the end of the
  pipeline.
* RSS (``dfc_rss``) is not built. ``RSS_KEY`` and ``RSS_TABLE`` are answered
  with BAD_OPCODE, and fate RSS gives queue 0, hash 0 and ``rss_v`` 0.
* The length correction at ``tlast`` for frames longer than the window is not
  built, because it feeds only the counters and meters.
* The exact fill to 95% is tested in the suite (``exact_fill``) on the
  transmit instance only. Each insert takes at least two update slots, so the
  transmit fill runs for about 211,000 cycles (12 minutes in the simulator),
  and the receive fill (``+fill=rx``, about 440,000 cycles) is run by hand.
* The coverage, formal, synthesis and layout targets are not built.

Failing tests
-------------

None listed.
