Proofs
======

``make formal`` runs every SymbiYosys proof below ``dv/formal``.
Each harness states its properties as immediate assertions, because the proof flow reads SystemVerilog through read_slang and takes no implication or sequence.
The same properties are written as concurrent assertions in the RTL, so every Verilator simulation checks them too.
A proof in prove mode is complete (k-induction).
A proof in bmc mode is bounded, and its depth is the number of clock cycles from reset that it covers.

.. list-table::
   :header-rows: 1

   * - property
     - proof
     - mode and depth
     - size
     - time
   * - the voter masks any single corrupted copy, and a triplicated register follows its loads
     - ``tmr_voter``
     - prove, k-induction depth 4, smtbmc with Yices
     - WIDTH 4
     - 2 s
   * - bank swaps and settings switches happen only at crossing boundaries
     - ``bank_swap``
     - prove, k-induction depth 8, smtbmc with Yices
     - N_MODULES 1, weight storage replaced by an empty stand-in that cannot reach the bank pointer
     - 7 s
   * - fixed slots are never displaced: the slot map depends only on the output-side settings
     - ``sched_slots``
     - prove, k-induction depth 4, smtbmc with Yices
     - N_MODULES 2, N_LANES 5
     - 92 s
   * - every unmasked module gets its guaranteed words each crossing (a[m] >= min(g, E)), grants stay within cap and eligible words, and the pool is kept full
     - ``sched_guarantee``
     - bmc, depth 45 (five crossings), smtbmc with Bitwuzla
     - N_MODULES 2, N_LANES 5
     - 216 s
   * - buffer pointers never leave their module's region, and writes land only in free space
     - ``sched_region``
     - bmc, depth 27 (three crossings), smtbmc with Bitwuzla
     - N_MODULES 2
     - 230 s
   * - no threshold word is lost or duplicated except by a flagged truncation (pushed = sent + dropped + queued, every drop counted)
     - ``sched_words``
     - bmc, depth 36 (four crossings), smtbmc with Bitwuzla
     - N_MODULES 1, N_LANES 4
     - 306 s

The times are wall-clock times of one ``make formal`` run with three jobs on the shared build machine, so they move with its load.
``sched_slots`` was timed alone in a later run, after its harness followed the formatter's lane register, which a relock flush clears.
Its harness assumes that a flush falls only on phase 0 and never right after the last phase, because the timer flushes only at a relock boundary.

The scheduler harnesses assume only facts that the other units guarantee, each stated in a comment in the harness: the beat schedule of the threshold stream, settings that pass the swap checks, and records stored back to back.
The last of these is checked by ``sched_region`` to its depth, in a buffer environment that contains those of the other two proofs.

Scheduler invariants
--------------------

``sched_guarantee``, ``sched_region`` and ``sched_words`` read the RTL with its own assertions removed (``delete t:$check`` on the ``vae_*`` sources), so each harness states every fact that its proof checks.
The register and voter assertions are proved by ``tmr_voter``.
Note that read_slang checks a clocked assertion one cycle after the cycle it samples, so an RTL assertion cannot serve as the hypothesis of an induction step of length one.

Along with its property, each harness checks these invariants in every cycle:

- ``sched_region`` (``fv_queue_check``): an empty queue has equal pointers, the head record starts at the read pointer, and queued records lie back to back up to the write pointer, each inside the used part of the region, with at most 48 entries and no more words left than its size gives. Only the oldest record with words left is part-sent. Within a record, the running entry count before slot cycle k is at most 16k.
- ``sched_guarantee`` (``fv_alloc_check``): both round-robin pointers name a module. From the plan phase to the commit the grants and the rest add up to the pool, every grant lies between min(g, E) and the limit, and the limit and the fetched records match their sources. No crossing needs more than two extra reads.
- ``sched_words``: records wait in input-crossing order, 2 to 21 crossings older than the crossing being built, with a deadline 10 to 20 crossings after their input crossing, and the head record is at most one crossing past its deadline. The writer bound of ``sched_region`` is checked here as well.
- All three: no triplicated register has differing copies. This holds only because no upset is injected in a proof, so it has no RTL twin.

The RTL states the same invariants as concurrent assertions (``a_back_to_back``, ``a_record_inside``, ``a_queue_age``, ``a_pool_account`` and their neighbours in ``vae_tbuf``, ``vae_sched`` and ``vae_alloc``).
It also states three that an induction step needs but that are too costly to check at depth: the scan registers equal a scan of the current queue (``a_scan_current``), the send lists equal what the fetched records give (``a_plan_current``), and the first four eligible records hold at least the words that can be granted (``a_list_cover``).
The scheduler unit testbench checks all of them.

Induction attempts
------------------

We tried to close these three proofs by k-induction at their sizes, with the invariants above and the three costly ones as hypotheses.

- abc pdr, with the RTL assertions in the model and no invariants yet, was stopped after 3 to 8 minutes per proof without a result.
- smtbmc with Yices or Bitwuzla, first with the RTL assertions as hypotheses at depth 2 and 4, then with the register assertions removed, and last with every RTL assertion removed and every invariant in the harness at depth 2, did not decide the induction step of any proof within 10 to 15 minutes.

The costly invariants compare a register with a fresh computation of the same logic one cycle later, and the solvers do not prove such equalities quickly.
The three proofs therefore stay in bmc mode (see ``weakness:bounded-proofs`` in Known issues).
The three costly invariants are left out of the harnesses, and ``sched_words`` leaves the queue and allocator invariants to the other two proofs.
The depths keep each proof at about five minutes, because ``make formal`` is part of the CI run with its half-hour aim.
When the machine was more heavily loaded, single runs of the same harnesses reached 42 cycles (``sched_guarantee``), 26 (``sched_region``) and 33 (``sched_words``) after seven to eight minutes, so one record lifetime at the smallest L (L + 4 = 10 crossings, 90 cycles) is out of reach in ten minutes for all three.
