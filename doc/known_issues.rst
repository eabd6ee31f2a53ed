Known issues
============

Each item is a failing test, a missed target, a feature not yet built or a weakness found by a probe or by reasoning, with its reason.
Test runners read the identifier in the first literal of each item, so a listed failing test is reported as a known failure and does not fail the run.

Features not yet built
----------------------

- ``feature:pnr``: ``make pnr UNIT=name`` lays out one unit alone at WC and BC, because the full default design (717,887 cells) is far past what this machine can place and route in one run. Each unit is its own top, at the smallest legal size where it scales with N_MODULES or N_LANES, and the timer and the health counters are laid out side by side through syn/vae_timer_health.sv. Only the timer with health has been laid out so far, and it meets every pass criterion (figures in the README, from ``make pnr UNIT=timer_health`` on the current timer). The other units have not been laid out. One layout runs at a time on this shared machine, the timer with health alone took 35 minutes on its last run and 98 on a busier machine, and three units are too large to lay out whole:

  - select (19,995 cells from the synthesis step of ``make pnr UNIT=select``) was started, and the run stopped in its first detailed-routing pass without finishing, so it has no result.
  - input (36,554 cells at N_MODULES 1) and conv (54,469 cells) were synthesized alone by the synthesis step of ``make pnr`` but not laid out. Input should fit whole. Conv should need about 16 GB, because 60,000 cells take about 18 GB, so it can run whole only while the machine has no other large job.
  - cfg with the weight banks is 181,623 cells even at N_MODULES 1 and N_LANES 4 (synthesis step of ``make pnr UNIT=cfg``), three times what this machine can route, so the whole unit will not be laid out. Of its 20,456 flops, 12,714 hold the two weight banks of vae_wbank (163 words of 39 bits each). The APB slave, the swap controller and the settings of one module are covered by the slices cfg_apb, cfg_swap and cfg_settings (cell counts in the README). None of these three has been laid out yet, and the five global settings registers of vae_cfg are in no slice. The weight banks are not laid out at all. vae_wbank alone is 150,045 cells with 17,529 flops (synthesis step of ``make pnr UNIT=cfg_wbank``), and its storage, read multiplexers and decoders for both banks sit in that one module with no module inside it to cut at. A bank slice therefore needs an RTL change, and even one bank would still be near 75,000 cells if the count halves (not synthesized), so the bank storage and the dense slice decode would need separate modules as well. cfg_swap was synthesized on the working copy of vae_swap.sv during its change to the swap boundary rule.
  - sched is 88,330 cells at N_MODULES 1 and N_LANES 4 (synthesis step of ``make pnr UNIT=sched``, run with the committed vae_tbuf.sv because the working copy did not parse at the time). That is past what this machine can route, so the whole unit will not be laid out. It is covered instead by its four submodules, each a slice of its own at the same size: sched_ring, sched_tbuf, sched_alloc (the allocator with its scan) and sched_format (cell counts in the README). Only the upset OR and the next-crossing adder of vae_sched are in none of them. A path from one submodule into another is timed against the port budgets of the SDC on each side and never whole. This makes sched_alloc fail by itself, because it has combinational paths from its queue pointer inputs to ``o_trunc`` that keep only the 1,061 ps left between the two budgets. OpenSTA at WC on the netlist of the synthesis step of ``make pnr UNIT=sched_alloc`` (run by hand, no make target) gives -403.0 ps on ``i_head`` to ``o_trunc``. Inside vae_sched the same path starts at the voted head register of vae_tbuf and ends in the health counters, so its layout slack has to be read without those port-to-port paths. None of the four slices has been laid out yet.
  - dense is 100,025 cells (synthesis step of ``make pnr UNIT=dense``), also past what this machine can route, so the whole unit will not be laid out. Its slice dense_column (syn/vae_dense_slice.sv) holds the whole vae_dense with the weights and biases of every latent but one tied to zero and the other latents left open, so synthesis keeps one latent column (16 products, the group sums, the accumulator, shift and clamp) with the shared tag pipeline and activation delay. It is 10,545 cells with 1,820 flops for column 0 (synthesis step of ``make pnr UNIT=dense_column``). The other 15 columns come from the same loops and are not laid out. The slice has not been laid out yet.

  No unit registers the reset locally, so every flop takes ``i_rst_n`` through the buffer tree that the flow builds. ``make pnr UNIT=gate`` runs the gate-level checks on the netlist of ``make synth``. The reset check from X in Icarus passes on that netlist, and its top-level case was not run (``gate:case_topn``). No routed netlist has been simulated.

- ``target:timing``: ``make synth`` with the units kept as hierarchy misses 2778 ps at the slow corner by 57.6 ps (33 endpoints, TNS -1,119.9 ps). Every failing path runs from the timer phase register (``u_timer/u_phase``) through the phase decode of the scheduler into the allocator scan registers (``u_sched/u_alloc.g_scan[2].u_scan``), about 485 ps in the timer and the rest in the scheduler. The same path had +29.0 ps in the run of the RTL before the strobe and BCR were registered, so the margin moves with the mapping and the path needs its own pipeline stage or a decode from a registered next phase. The inputs now meet their 30% budget with at least +519.5 ps (i_mod_data into the delay lines, +610.5 ps into the aligner CRC), and hold at the fast corner is met (+16.7 ps before clock-tree synthesis). One RTL fix round followed that run. The timer now decides a relock one cycle ahead from its next-state values, so the phase that every unit decodes comes from the phase register through one multiplexer, and the phase, wrong-phase and count compares that made up most of the 485 ps in the timer leave the path. That fix passes the timer unit test and every relock case, but it has not been synthesized, because a kept-hierarchy run takes over two hours on the shared machine, so -57.6 ps stays the measured figure.

Failing tests
-------------

- ``gate:case_topn``: the ``topn`` case has not been run on the synthesized netlist, because at the measured growth the Verilator build of the testbench around it would take far longer than a working day on this machine. Verilator time grows faster than the cell count on an ASAP7 netlist: one unit of 17,434 cells took 30 to 90 s to convert, one of 68,738 cells took 466 s (half of it in module inlining), and a 378,322-cell netlist of the whole design at N_MODULES 1 and N_LANES 4 (from a plain Yosys run outside the flow) had not finished converting after 70 minutes at 4.1 GB. The full netlist has 727,559 cells. Building the 68,738-cell unit without inlining moved the time into scope linking (567 s), and flattening the cell models into it with Yosys first saved only a third (325 s).

Weaknesses
----------

- ``weakness:bounded-proofs``: three of the six proofs are still bounded, at reduced sizes: ``sched_guarantee`` to 45 cycles (five crossings), ``sched_region`` to 27 (three) and ``sched_words`` to 36 (four), each in about four to five minutes of ``make formal``. One record lifetime at the smallest L is 90 cycles, and k-induction with strengthening invariants did not decide a step within 15 minutes for any of them (see Proofs). Longer record lifetimes are covered only by the concurrent twins of the properties and invariants in simulation.
- ``weakness:sched-model``: the scheduler's unit testbench model was written by the scheduler's designer from the specification, so it is not independent of the RTL's reading. The top-level reference model is independent and agrees with the design on every top-level case.
- ``weakness:discard-relock-timing``: the specification places a fixed discard of an L decrease anywhere within L_old crossings after X. The model counts each one when its due crossing is allocated, so the count after a relock between X + L_new - 1 and X + L_old - 1 follows that choice and is not a rule of the specification. ``review_t7_discard_relock`` puts its relocks at X and X + 1, where the model expects no count and the design agrees.
- ``weakness:stall-cycles``: the expectation files give the data and PSLVERR of every APB access but not the cycle in which it completes, so a stall that ends a few cycles late passes as long as the access finishes within 36 cycles. ``review_t1_swap_stopped`` pins the cycle of a swap applied while the timer is stopped with ``SWAP_STATUS`` reads in the cycle after the access cycle and in X, but the end of the bank-write hold at X + 2 is not pinned.
- ``weakness:sweep-not-in-ci``: the parameter sweep (lint, elab and one top-level case for each N_MODULES 1 to 3 and N_LANES 4 to 8) takes longer than the CI time aim, so it runs under ``make sweep`` and not in ``make ci``.
- ``weakness:ci-two-cores``: the stages of ``make ci`` took about 100 CPU minutes in all, measured with ``JOBS=3`` on a busy 8-core machine (top-level cases 28, unit scripts 13, proofs 4 at the depths of the last commit, lint and elab 1, and about 52 for the mutants, which is estimated from the unit scripts that each mutant runs again). The deeper proofs add about ten more. A CI machine with two cores therefore needs 50 to 55 minutes and misses the half-hour aim. On eight cores the longest chain is the generation, build and run of ``top:fixed_latency_100k`` (about 8 minutes), followed by the mutants.
