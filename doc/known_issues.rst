Known issues
============

Each item is a failing test, a missed target, a feature not yet built or a weakness found by a probe or by reasoning, with its reason.
Test runners read the identifier in the first literal of each item, so a listed failing test is reported as a known failure and does not fail the run.

Features not yet built
----------------------

- ``feature:pnr``: ``make pnr UNIT=name`` lays out one unit alone at WC and BC, because the full default design (717,887 cells) is far past what this machine can place and route in one run. Each unit is its own top, at the smallest legal size where it scales with N_MODULES or N_LANES, and the timer and the health counters are laid out side by side through syn/vae_timer_health.sv. Seven runs have finished, and each meets every pass criterion (table under Layout in the README): the timer with health and select whole, and the slices dense_column, sched_format, cfg_apb, cfg_settings and cfg_swap. Input and conv have no layout result, and neither have the other three sched slices. One large layout runs at a time on this shared machine, a slice of about 10,000 cells takes about 45 minutes, and three units are too large to lay out whole:

  - input (36,554 cells at N_MODULES 1) and conv (54,469 cells) were synthesized alone by the synthesis step of ``make pnr`` but not laid out. Input should fit whole. Conv should need about 16 GB, because 60,000 cells take about 18 GB, so it can run whole only while the machine has no other large job.
  - cfg with the weight banks is 181,623 cells even at N_MODULES 1 and N_LANES 4 (synthesis step of ``make pnr UNIT=cfg``), three times what this machine can route, so the whole unit will not be laid out. Of its 20,456 flops, 12,714 hold the two weight banks of vae_wbank (163 words of 39 bits each). The APB slave, the swap controller and the settings of one module are covered by the slices cfg_apb, cfg_swap and cfg_settings (cell counts in the README). These three have been laid out and pass, and the five global settings registers of vae_cfg are in no slice. The weight banks are not laid out at all. vae_wbank alone is 150,045 cells with 17,529 flops (synthesis step of ``make pnr UNIT=cfg_wbank``), and its storage, read multiplexers and decoders for both banks sit in that one module with no module inside it to cut at. A bank slice therefore needs an RTL change, and even one bank would still be near 75,000 cells if the count halves (not synthesized), so the bank storage and the dense slice decode would need separate modules as well. cfg_swap was synthesized on the working copy of vae_swap.sv during its change to the swap boundary rule.
  - sched is 88,330 cells at N_MODULES 1 and N_LANES 4 (synthesis step of ``make pnr UNIT=sched``, run with the committed vae_tbuf.sv because the working copy did not parse at the time). That is past what this machine can route, so the whole unit will not be laid out. It is covered instead by its four submodules, each a slice of its own at the same size: sched_ring, sched_tbuf, sched_alloc (the allocator with its scan) and sched_format (cell counts in the README). Only the upset OR and the next-crossing adder of vae_sched are in none of them. A path from one submodule into another is timed against the port budgets of the SDC on each side and never whole. This makes sched_alloc fail by itself, because it has combinational paths from its queue pointer inputs to ``o_trunc`` that keep only the 1,061 ps left between the two budgets. OpenSTA at WC on the netlist of the synthesis step of ``make pnr UNIT=sched_alloc`` (run by hand, no make target) gives -403.0 ps on ``i_head`` to ``o_trunc``. Inside vae_sched the same path starts at the voted head register of vae_tbuf and ends in the health counters, so its layout slack has to be read without those port-to-port paths. Of the four, only sched_format has been laid out, and it passes.
  - dense is 100,025 cells (synthesis step of ``make pnr UNIT=dense``), also past what this machine can route, so the whole unit will not be laid out. Its slice dense_column (syn/vae_dense_slice.sv) holds the whole vae_dense with the weights and biases of every latent but one tied to zero and the other latents left open, so synthesis keeps one latent column (16 products, the group sums, the accumulator, shift and clamp) with the shared tag pipeline and activation delay. It is 10,545 cells with 1,820 flops for column 0 (synthesis step of ``make pnr UNIT=dense_column``). The other 15 columns come from the same loops and are not laid out. The slice has been laid out and passes.

  No unit registers the reset locally, so every flop takes ``i_rst_n`` through the buffer tree that the flow builds. ``make pnr UNIT=gate`` runs the gate-level checks on the netlist of ``make synth``. The reset checks from X and the ``topn`` case with the flops started at 0 or 1 pass in Icarus on that netlist, and the same case with the flops started at X fails (``gate:case_topn_x``). No routed netlist has been simulated.

Failing tests
-------------

- ``gate:case_topn_x``: the ``topn`` case fails on the synthesized netlist when every flop starts at X, while it passes with the flops started at 0 or 1 (``gate:case_topn``). The first mismatch is in crossing 8, the first crossing whose header carries the BX of a bound input crossing, before any frame has been sent. The model expects the header ``80004104`` (BX 0). The netlist of the ``make synth`` run on commit d0738cd gives ``X0004104`` (BX bit 11 unknown) and the netlist of the run before it gives ``80X04104`` (BX bit 3 unknown), and the case stops after 20 such mismatches. The source is that bit of the timer's BX register (``u_timer.u_bx``), whose three copies never leave X. Yosys built its next state in the form (~v | a) & (k | v), where v is the voted bit and a and k are low in reset, so the bit resets to 0 for either value of v, but a three-valued simulator computes ~X & X = X. This is pessimism of the gate-level simulation and not a fault of the netlist. The reset checks do not see it because they send no strobe, so no BX reaches the lanes.

Weaknesses
----------

- ``weakness:bounded-proofs``: with sixteen descriptor slots, the size of the design, ``sched_region`` and ``sched_words`` are still bounded, to 27 cycles (three crossings) and 36 (four) in ``make formal``. Both are complete with four slots (k-induction, ``sched_words`` with the scan facts that ``sched_scan`` proves at that size). We take the four-slot proofs as the argument for sixteen, because the queue logic takes every descriptor index modulo the number of slots, but that step is not itself proved (see Proofs). ``make formal-deep`` takes the sixteen-slot tasks to 90 cycles, one record lifetime at the smallest L, and stays out of ``make ci`` because of its run time. Its first run, with the harnesses of that time, was stopped after about an hour without finishing, with ``sched_region`` covered to 45 cycles and ``sched_words`` to 55, so the deep target is not a pass. ``sched_guarantee`` runs with sixteen slots and assumes that queued records lie back to back, which ``sched_region`` proves at that size only to its depth. With sixteen slots, longer record lifetimes are covered only by the concurrent twins of the properties and invariants in simulation.
- ``weakness:sched-model``: the scheduler's unit testbench model was written by the scheduler's designer from the specification, so it is not independent of the RTL's reading. The top-level reference model is independent and agrees with the design on every top-level case.
- ``weakness:discard-relock-timing``: the specification places a fixed discard of an L decrease anywhere within L_old crossings after X. The model counts each one when its due crossing is allocated, so the count after a relock between X + L_new - 1 and X + L_old - 1 follows that choice and is not a rule of the specification. ``review_t7_discard_relock`` puts its relocks at X and X + 1, where the model expects no count and the design agrees.
- ``weakness:timing-margin``: ``make synth`` meets setup at WC with +4.0 ps before placement. The worst paths run from the strobe port register (``u_port``) through the relock multiplexer of the timer phase into the allocator scan registers of the scheduler (``u_sched/u_alloc.g_scan``). Placement and wires will lengthen them, and no layout contains that path, because the whole design is not laid out and the ``sched_alloc`` slice does not hold the timer. If a layout of the path misses, the allocator can decode its scan phases a cycle early from the timer's next phase and register them.
- ``weakness:stall-cycles``: the expectation files pin the cycle in which every APB access completes (``E`` lines), except where the specification leaves it open. These are a PSLVERR write at a shadow address (a bank-window word >= 163 or a module page m >= ``N_MODULES``) that meets a pending swap or a bank-write hold, a bank write in X or X + 1 of a refused bank swap, and an access whose setup phase waits for one of these. The model writes a comment for them in place of the ``E`` line, and no generated case contains one. An ``E`` line is also not compared when an earlier access that completed in another cycle has moved the setup phase of its operation, so only the first of a chain of late accesses is reported.
- ``weakness:sweep-not-in-ci``: the parameter sweep (lint, elab and one top-level case for each N_MODULES 1 to 3 and N_LANES 4 to 8) takes longer than the CI time aim, so it runs under ``make sweep`` and not in ``make ci``.
- ``weakness:ci-two-cores``: the stages of ``make ci`` took about 100 CPU minutes in all, measured with ``JOBS=3`` on a busy 8-core machine (top-level cases 28, unit scripts 13, proofs 4 at the depths of that time, lint and elab 1, and about 52 for the mutants, which is estimated from the unit scripts that each mutant runs again). The proofs now take about 10 CPU minutes (sched_guarantee, sched_region and sched_words 3 to 4 minutes each in the last CI run). A CI machine with two cores therefore needs 50 to 55 minutes and misses the half-hour aim. On eight cores the longest chain is the generation, build and run of ``top:fixed_latency_100k`` (about 8 minutes), followed by the mutants.
