Known issues
============

Each item is a failing test, a missed target, a feature not yet built or a weakness found by a probe or by reasoning, with its reason.
Test runners read the identifier in the first literal of each item, so a listed failing test is reported as a known failure and does not fail the run.

Features not yet built
----------------------

- ``feature:pnr``: ``make pnr`` (place and route of the block with the OpenROAD flow at both corners, and the gate-level test of the routed netlist from X in Icarus) is not built yet. It is a release step outside the per-landing CI, and this landing is not a release.

- ``target:timing``: ``make synth`` of the full default design (717,887 cells, 92,559 flops, flat synthesis in about 106 minutes) misses 2778 ps at the slow corner by 540.7 ps (TNS -352,274 ps). Every failing path starts at ``i_bx_strobe``, which drives the timer outputs combinationally in the first-strobe and relock cycles (see ``weakness:strobe-path``) and so reaches the allocator scan, the calibration stage and the health counters within the 30% input budget. Flop to flop the worst slack is +110.6 ps, and from every other input +276 ps. Hold at the fast corner is met (+16.7 ps before clock-tree synthesis). No RTL fix round has been made yet. All 279 triplicated registers keep their three copies (11,737 flops per copy).

Weaknesses
----------

- ``weakness:bounded-proofs``: three of the six proofs (``sched_guarantee``, ``sched_region``, ``sched_words``) are bounded at 16 to 30 cycles, two to three crossings from reset, at reduced sizes. Longer record lifetimes are covered only by the concurrent twins of the same properties in simulation.
- ``weakness:sched-model``: the scheduler's unit testbench model was written by the scheduler's designer from the specification, so it is not independent of the RTL's reading. The top-level reference model is independent and agrees with the design on every top-level case.
- ``weakness:werr-corr``: the top-level cases read ``WERR_CORR`` without comparing its value wherever a single-bit error sits in the active bank, because the count depends on the exact cycle at which the dense stage reads each slice relative to the scrubber.
- ``weakness:relock-threshold``: the relock case runs encoder modules only. A relock that cuts a crossing short while threshold records are being allocated is specified (the queued records are flushed and counted) but not exercised at the top level.
- ``weakness:apb-bound-stopped-timer``: a shadow write that meets a pending swap while the timer is stopped (no strobe yet) stalls until the timer runs, so the 36-cycle access bound holds only while the timer runs.
- ``weakness:strobe-path``: in the cycle of the first strobe after reset and in a relock cycle, the timer outputs follow ``i_bx_strobe`` combinationally, so the strobe input drives the phase decode of every unit in that cycle.
- ``weakness:sweep-not-in-ci``: the parameter sweep (lint, elab and one top-level case for each N_MODULES 1 to 3 and N_LANES 4 to 8) takes longer than the CI time aim, so it runs under ``make sweep`` and not in ``make ci``.
