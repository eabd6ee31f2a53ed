Known issues
============

Each item is a failing test, a missed target, a feature not yet built or a weakness found by a probe or by reasoning, with its reason.
Test runners read the identifier in the first literal of each item, so a listed failing test is reported as a known failure and does not fail the run.

Features not yet built
----------------------

- ``feature:pnr``: ``make pnr UNIT=name`` lays out one unit alone at WC and BC, because the full default design (716,814 cells in ``make synth``) is far past what this machine can place and route in one run. Each unit is its own top, at the smallest legal size where it scales with N_MODULES or N_LANES, and the timer and the health counters are laid out side by side through syn/vae_timer_health.sv. Ten runs have finished, and each meets every pass criterion (table under Layout in the README). They are the timer with health, input, conv and select whole, and the slices dense_column, sched_ring, sched_format, cfg_apb, cfg_settings and cfg_swap. The slices sched_tbuf, sched_alloc, cfg_wbank_group, cfg_wbank_set and cfg_wbank_dense have no layout result. One large layout runs at a time on this shared machine (input took 1 h 37 min with four threads and 12.1 GB), and three units are too large to lay out whole:

  - cfg with the weight banks is 181,623 cells even at N_MODULES 1 and N_LANES 4 (synthesis step of ``make pnr UNIT=cfg``, before the weight banks were split), three times what this machine can route, so the whole unit will not be laid out. The APB slave, the swap controller and the settings of one module are covered by the slices cfg_apb, cfg_swap and cfg_settings, which pass, and the five global settings registers of vae_cfg are in no slice. The weight banks (vae_wbank, 124,739 cells with 17,529 flops) are built from submodules that are slices of their own: per bank three groups of 48 dense slice words (vae_wbank_words, slice cfg_wbank_group, 17,233 cells), the 19 conv, bias and shift words with their decoders (vae_wbank_set, slice cfg_wbank_set, 10,934 cells), and one dense slice read behind the bank and group multiplexer (vae_wbank_dense, slice cfg_wbank_dense, 14,192 cells). The multiplexers, the APB encoder and decoder, the scrubber and the error capture stay in vae_wbank and are in no slice. cfg_wbank_dense stopped in clock-tree synthesis in its first two runs, alone and with its codewords registered by the wrapper, with hold at -119.7 ps at best after 11,384 hold buffers, when the repair reached its limit of 60% new buffers. Its 1,872 codeword bits ran from ports straight into flops, while the SDC launches every input from the ideal clock edge and the flops sit about 300 ps down the clock tree. The wrapper syn/vae_wbank_dense_slice.sv now holds one group of 48 bank words (vae_wbank_words), written through one codeword port, in front of the slice read, as the banks do in the design, so only 48 bits of the write port reach flops from inputs (22,843 cells). Its first start passed clock-tree synthesis and global routing and was stopped by hand in detailed routing, and two later starts were stopped in placement, each to free memory for the conv layout. A fourth start passed clock-tree synthesis with 655 hold buffers and global routing, and was stopped at 40% of the first detailed-routing iteration (3,763 violations) at the end of the session to free the machine for a CI run, so it has no layout result yet. cfg_wbank_group has not been laid out. cfg_wbank_set has been started twice and stopped by hand in detailed routing both times, to free memory for a CI run and then for the conv layout. The second run passed clock-tree synthesis and global routing with no overflow and had 5,061 violations after the first routing iteration and 2,366 at 80% of the second, so it has no result.
  - sched is 88,330 cells at N_MODULES 1 and N_LANES 4 (synthesis step of ``make pnr UNIT=sched``), past what this machine can route, so the whole unit will not be laid out. It is covered instead by its four submodules at the same size: sched_ring, sched_tbuf, sched_alloc and sched_format. Only the upset OR and the next-crossing adder of vae_sched are in none of them. A path from one submodule into another is timed against the port budgets of the SDC on each side and never whole. The sched_alloc slice is the wrapper syn/vae_alloc_slice.sv, which registers the descriptor, sum, head and tail inputs of vae_alloc because vae_tbuf drives them from its own registers. These wrapper flops drive only the allocator, while the head register of vae_tbuf is voted and also drives vae_tbuf's own logic (its ``o_head`` arrives at 435.4 ps in the sched_tbuf netlist), so the register paths of the slice are optimistic by up to about 340 ps. Before layout, OpenSTA on the netlists of the synthesis steps (run by hand, no make target, reset set false as in ``make synth``) gives setup at WC and hold at BC of +623.3 ps and +13.7 ps for sched_alloc (28,166 cells), +408.7 ps and +34.8 ps for sched_ring and +353.0 ps and +30.8 ps for sched_tbuf. vae_alloc builds its counts and word sums as balanced trees, because the first check of the slice failed setup by -496.1 ps on a truncation count that added 33 terms in one chain and a scan about 2.2 ns deep. eqy, run by hand with the registers matched by name, proves the new allocator equal to the old one at N_MODULES 1 with N_LANES 4 and at N_MODULES 3 with N_LANES 7. Of the four slices sched_ring and sched_format have been laid out, and both pass.
  - dense is 100,025 cells (synthesis step of ``make pnr UNIT=dense``), also past what this machine can route, so the whole unit will not be laid out. Its slice dense_column (syn/vae_dense_slice.sv) holds the whole vae_dense with the weights and biases of every latent but one tied to zero and the other latents left open, so synthesis keeps one latent column (16 products, the group sums, the accumulator, shift and clamp) with the shared tag pipeline and activation delay. It is 10,545 cells with 1,820 flops for column 0. The other 15 columns come from the same loops and are not laid out. The slice has been laid out and passes.

  No unit registers the reset locally, so every flop takes ``i_rst_n`` through the buffer tree that the flow builds. ``make pnr UNIT=gate`` runs the gate-level checks on the netlist of ``make synth``. The reset checks from X and the ``topn`` case with the flops started at 0 or 1 pass in Icarus on that netlist, and the same case with the flops started at X fails (``gate:case_topn_x``). No routed netlist has been simulated.

Failing tests
-------------

- ``gate:case_topn_x``: the ``topn`` case fails on the synthesized netlist when every flop starts at X, while it passes with the flops started at 0 or 1 (``gate:case_topn``). The first mismatch is in crossing 8, the first crossing whose header carries the BX of a bound input crossing, before any frame has been sent. The model expects the header ``80004104`` (BX 0). The netlists of the ``make synth`` runs on commits 7cc1ffd (this release) and d0738cd give ``X0004104`` (BX bit 11 unknown) and the netlist of the run before d0738cd gives ``80X04104`` (BX bit 3 unknown), and the case stops after 20 such mismatches. The source below was traced in the d0738cd netlist and not again in the 7cc1ffd one. It is that bit of the timer's BX register (``u_timer.u_bx``), whose three copies never leave X. Yosys built its next state in the form (~v | a) & (k | v), where v is the voted bit and a and k are low in reset, so the bit resets to 0 for either value of v, but a three-valued simulator computes ~X & X = X. This is pessimism of the gate-level simulation and not a fault of the netlist. The reset checks do not see it because they send no strobe, so no BX reaches the lanes.

Weaknesses
----------

- ``weakness:bounded-proofs``: with sixteen descriptor slots, the size of the design, ``sched_region`` and ``sched_words`` are still bounded, to 27 cycles (three crossings) and 36 (four) in ``make formal``. Both are complete with four slots (k-induction, ``sched_words`` with the scan facts that ``sched_scan`` proves at that size). We take the four-slot proofs as the argument for sixteen, because the queue logic takes every descriptor index modulo the number of slots, but that step is not itself proved (see Proofs). ``make formal-deep`` takes the sixteen-slot tasks to 90 cycles, one record lifetime at the smallest L, and stays out of ``make ci`` because of its run time. Its first run, with the harnesses of that time, was stopped after about an hour without finishing, with ``sched_region`` covered to 45 cycles and ``sched_words`` to 55, so the deep target is not a pass. ``sched_guarantee`` runs with sixteen slots and assumes that queued records lie back to back, which ``sched_region`` proves at that size only to its depth. With sixteen slots, longer record lifetimes are covered only by the concurrent twins of the properties and invariants in simulation.
- ``weakness:sched-model``: the scheduler's unit testbench model was written together with the scheduler RTL from the specification, so it is not independent of the RTL's reading. The top-level reference model is independent and agrees with the design on every top-level case.
- ``weakness:timing-margin``: ``make synth`` on commit 7cc1ffd meets setup at WC with +271.3 ps before placement, where the run before the allocator's sums were rebuilt as trees met it with +4.0 ps. The worst paths run from the strobe port register (``u_port``) through the relock multiplexer of the timer phase into the allocator's DRR registers (``u_sched/u_alloc.g_work``). Placement and wires will lengthen them, and no layout contains them, because the whole design is not laid out and the ``sched_alloc`` slice does not hold the timer. If a layout of the path misses, the allocator can decode its phases a cycle early from the timer's next phase and register them.
- ``weakness:stall-cycles``: the expectation files pin the cycle in which every APB access completes (``E`` lines), PSLVERR writes at shadow addresses, bank writes after a refused bank swap and accesses stalled across a reset edge included. An ``E`` line is not compared when an earlier access that completed in another cycle has moved the setup phase of its operation, so only the first of a chain of late accesses is reported.
- ``weakness:watchdog-top-level``: no top-level case makes the latency watchdog count, because no stimulus that the specification allows gives a late or missing fixed record or an overdue threshold word. Every top-level case that reads ``WATCHDOG`` expects 0 from the model and gets it. The formatter's reports are checked in unit:sched, which leaves out encoder beats so that fixed records go missing, and their counting and interrupt bit in unit:health.
- ``weakness:sweep-not-in-ci``: the parameter sweep (lint, elab and one top-level case for each N_MODULES 1 to 3 and N_LANES 4 to 8) takes longer than the CI time aim, so it runs under ``make sweep`` and not in ``make ci``.
- ``weakness:ci-two-cores``: the stages of ``make ci`` took about 100 CPU minutes in all, measured with ``JOBS=3`` on a busy 8-core machine (top-level cases 28, unit scripts 13, proofs 4 at the depths of that time, lint and elab 1, and about 52 for the mutants, which is estimated from the unit scripts that each mutant runs again). The proofs now take about 20 CPU minutes (sched_guarantee 8, sched_words 6, sched_region 4 and sched_scan 1 in a ``make formal`` run with ``JOBS=2``). A CI machine with two cores therefore needs about an hour and misses the half-hour aim. On eight cores the longest chain is the generation, build and run of ``top:fixed_latency_100k`` (about 8 minutes), followed by the mutants.
