Known issues
============

Each item is a failing test, a missed target, a feature not yet built or a weakness found by a probe or by reasoning, with its reason.
Test runners read the identifier in the first literal of each item, so a listed failing test is reported as a known failure and does not fail the run.

Missed targets
--------------

The concentrator has no missed target. The event buffer's are listed under Event buffer.

Features not yet built
----------------------

- ``feature:uplink-framer``: the requirements ask for a radiation-tolerant uplink framer with FEC next to the event buffer, usable on its own. It is not built. It follows the event buffer's release in the build order, and the work since that release has gone to faults found at the ports of both blocks.

Failing tests
-------------

- ``gate:case_topn_x``: the ``topn`` case fails on the synthesized netlist when every flop starts at X, while it passes with the flops started at 0 or 1 (``gate:case_topn``). The first mismatch is in crossing 8, the first crossing whose header carries the BX of a bound input crossing, before any frame has been sent. The model expects the header ``80004104`` (BX 0). The netlists of the ``make synth`` runs on commits 76865ee (this release), 7cc1ffd and d0738cd give ``X0004104`` (BX bit 11 unknown) and the netlist of the run before d0738cd gives ``80X04104`` (BX bit 3 unknown), and the case stops after 20 such mismatches. The source is that bit of the timer's BX register (``u_timer.u_bx``), whose three copies never leave X, as a three-valued evaluation of the 7cc1ffd netlist's timer shows. Yosys built their shared next state in the form (~v | a) & (k | v), where v is the voted bit and a and k are low in reset, so the bit resets to 0 for either value of v, but a three-valued simulator computes ~X & X = X. This is pessimism of the gate-level simulation and not a fault of the netlist. The reset checks do not see it because they send no strobe, so no BX reaches the lanes.

Weaknesses
----------

- ``weakness:pnr-slices``: ``make pnr`` lays out one unit or slice alone, because the full design (716,814 cells in ``make synth``) is far past what this machine can place and route in one run. dense (100,025 cells), sched (88,330 at N_MODULES 1 and N_LANES 4) and cfg (181,623 at that size, before the weight banks were split) are each past what it can route too, so they are laid out as slices (table under Layout in the README). The logic in no slice is the five global settings registers of vae_cfg, the bank and group multiplexers, the APB encoder and decoder, the scrubber and the error capture of vae_wbank, and the upset OR and next-crossing adder of vae_sched. Of dense only latent column 0 is laid out, and the other 15 columns come from the same loops. A path from one slice into another is timed against the port budgets of the SDC on each side and never whole. The sched_alloc wrapper (syn/vae_alloc_slice.sv) holds its own copies of the queue registers that vae_tbuf drives into vae_alloc from voted registers, which also drive vae_tbuf's own logic (``o_head`` arrives at 435.4 ps in the sched_tbuf netlist), so its register paths are optimistic by up to about 340 ps. No unit registers the reset locally, so every flop takes ``i_rst_n`` through the buffer tree that the flow builds. No routed netlist has been simulated.
- ``weakness:bounded-proofs``: with sixteen descriptor slots, the size of the design, ``sched_region`` and ``sched_words`` are still bounded, to 27 cycles (three crossings) and 36 (four) in ``make formal``. Both are complete with four slots (k-induction, ``sched_words`` with the scan facts that ``sched_scan`` proves at that size). We take the four-slot proofs as the argument for sixteen, because the queue logic takes every descriptor index modulo the number of slots, but that step is not itself proved (see Proofs). ``make formal-deep`` takes the sixteen-slot tasks to 90 cycles, one record lifetime at the smallest L, and stays out of ``make ci`` because of its run time. Its first run, with the harnesses of that time, was stopped after about an hour without finishing, with ``sched_region`` covered to 45 cycles and ``sched_words`` to 55, so the deep target is not a pass. ``sched_guarantee`` runs with sixteen slots and assumes that queued records lie back to back, which ``sched_region`` proves at that size only to its depth. With sixteen slots, longer record lifetimes are covered only by the concurrent twins of the properties and invariants in simulation.
- ``weakness:sched-model``: the scheduler's unit testbench model was written together with the scheduler RTL from the specification, so it is not independent of the RTL's reading. The top-level reference model is independent and agrees with the design on every top-level case.
- ``weakness:timing-margin``: ``make synth`` on commit 76865ee meets setup at WC with +320.2 ps before placement, where the run before the allocator's sums were rebuilt as trees met it with +4.0 ps. The worst paths run from the strobe port register (``u_port``) through the relock multiplexer of the timer phase into the formatter's lane registers (``u_sched/u_format``) and the allocator's DRR registers (``u_sched/u_alloc.g_work``). Placement and wires will lengthen them, and no layout contains them, because the whole design is not laid out and neither the ``sched_alloc`` nor the ``sched_format`` slice holds the timer. If a layout of the path misses, the scheduler can decode its phases a cycle early from the timer's next phase and register them.
- ``weakness:stall-cycles``: the expectation files pin the cycle in which every APB access completes (``E`` lines), PSLVERR writes at shadow addresses, bank writes after a refused bank swap and accesses stalled across a reset edge included. An ``E`` line is not compared when an earlier access that completed in another cycle has moved the setup phase of its operation, so only the first of a chain of late accesses is reported.
- ``weakness:watchdog-top-level``: no top-level case makes the latency watchdog count, because no stimulus that the specification allows gives a late or missing fixed record or an overdue threshold word. Every top-level case that reads ``WATCHDOG`` expects 0 from the model and gets it. The formatter's missing and overdue reports are checked in unit:sched, which leaves out encoder beats so that fixed records go missing, and their counting and interrupt bit in unit:health. Because the ring binds a fixed record only at the output-active latency, the formatter's late report cannot fire in the design, and no test makes the formatter raise it. It stays as a check of the formatter's own inputs.
- ``weakness:sweep-not-in-ci``: the parameter sweeps (lint, elab and one top-level case for each N_MODULES 1 to 3 and N_LANES 4 to 8 of the concentrator, and for each N_MODULES 1 to 3 and EVENTS 4, 8, 16 and 32 of the event buffer) take longer than the CI time aim allows, so they run under ``make sweep`` and ``make sweep BLOCK=evb`` and not in ``make ci``.
- ``weakness:ci-two-cores``: ``make ci`` runs its checks side by side in one pool of ``JOBS`` slots. Its last run on a clean clone (commit 987e4fb, ``JOBS=8`` on the 8-core machine) took 25.9 minutes beside layouts, a synthesis and both sweeps at low priority, and 152 CPU minutes of its own. A CI machine with two cores therefore needs about an hour and a quarter and misses the half-hour aim. On the idle 8-core machine the run was not repeated.

Event buffer
------------

- ``target:evb-layout``: the plan asks for a layout of the whole event buffer with its macros at 360 MHz at WC and BC. The whole block is past what this machine can route at its default size (137,181 cells in ``make synth BLOCK=evb``) and still at its smallest, N_MODULES 1 and EVENTS 4 (78,790 cells in the flow's synthesis step on commit 2b59a10, where the copy alone is 41,027). It is therefore laid out as four units from the same config and SDC (``make pnr UNIT=evb_ring``, ``evb_store_readout``, ``evb_pack`` and ``evb_cfg``), which between them hold every macro and the large logic, and the README's Layout table gives each run. The input unit (3,765 cells at that size), the trigger (1,934), the timer (829) and the top level are in no layout, and a path from one unit into another is timed only against the port budgets of the SDC on each side.
- ``weakness:evb-unit-models``: the unit testbenches of the event buffer (ring with input and timer, trigger, copy, store with readout, registers) each check their unit against a model written by the author of that unit's RTL, so they are not independent of its reading of the specification. The copy's model is a separate Python packer, and it agrees with the top-level reference model on every packet of a one-off comparison (not in the suite). The top-level reference model and testbench were written from the specification and the ports only, and every top-level case passes against them.
- ``weakness:evb-copy-spacing``: the copy's one zero-suppression pipeline, its reuse of the previous copy's threshold slot for a start less than nine cycles after it, and its row writer reading the body register in place rely on the spacing of copy starts that the trigger, the ring and the timer give (a copy that reads the ring has no other start in the eight cycles after its first boundary, and relocks are at least 19 cycles apart). Assertions in vae_evb_pack check these rules in every simulation, and the review of the closure changes worked them through by hand, but no proof covers them.
- ``weakness:evb-gate``: the gate-level checks of the event buffer (``make gate BLOCK=evb``) simulate the synthesized netlist without delays, and the RAM macros with the project's behavioural models of fakeram7_2048x39 and fakeram7_256x256 (dv/gate/vae_gate_ram.sv), because the PDK's Verilog views write the OR of the new word and the old one. The model follows the macro's pins and the read timing of the RAM wrapper, so a way in which the real macro differs from both is not found. After a cycle without a read it gives random data, as the RTL model does, where the PDK's view gives X without ``ce_in`` and the old word in a write cycle. On the netlist only ``l1a_flood`` runs in ``make gate``, once with the flops started at 0 or 1 and once at X. ``relock_cuts`` and ``irq_apply_edges`` were run by hand only on the netlist of commit 6030f48, which had the store of ten macros and the copy with three pipelines, and ``packet_sizes`` and ``reset_mid_packet`` on the netlist before the ring's cut mark. The upset and RAM fault cases cannot run on a netlist, because they need the hooks of the RTL testbench. No routed netlist has been simulated.
