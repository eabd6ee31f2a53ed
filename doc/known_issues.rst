Known issues
============

Each item is a failing test, a missed target or a feature not yet built, with its reason.
Test runners read the identifier in the first literal of each item, so a listed failing test is reported as a known failure and does not fail the run.
