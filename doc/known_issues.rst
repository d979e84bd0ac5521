Known issues
============

Each entry is a test that fails, a missed target or a feature not yet built, with its reason. The
regression runner reads the test names at the start of the entries: a failing test listed here does
not fail ``make test``, and any other failure does.

