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
   * - bank swaps and settings switches happen only at crossing boundaries, or in any cycle while the timer is stopped
     - ``bank_swap``
     - prove, k-induction depth 8, smtbmc with Yices
     - N_MODULES 1, weight storage replaced by an empty stand-in that cannot reach the bank pointer
     - 6 s
   * - fixed slots are never displaced: the slot map depends only on the output-side settings
     - ``sched_slots``
     - prove, k-induction depth 4, smtbmc with Yices
     - N_MODULES 2, N_LANES 5
     - 92 s
   * - every unmasked module gets its guaranteed words each crossing (a[m] >= min(g, E)), grants stay within cap and eligible words, and the pool is kept full
     - ``sched_guarantee``
     - prove, k-induction depth 6, smtbmc with Bitwuzla, and two covers at depth 8
     - N_MODULES 2, N_LANES 5
     - 176 s
   * - buffer pointers never leave their module's region, and writes land only in free space
     - ``sched_region``
     - bmc, depth 27 (three crossings), smtbmc with Bitwuzla, and depth 90 under ``make formal-deep``
     - N_MODULES 2
     - 203 s, deep not finished
   * - no threshold word is lost or duplicated except by a flagged truncation (pushed = sent + dropped + queued, every drop counted)
     - ``sched_words``
     - bmc, depth 36 (four crossings), smtbmc with Bitwuzla, and depth 90 under ``make formal-deep``
     - N_MODULES 1, N_LANES 4, fixed-record rings and lane formatter replaced by empty stand-ins
     - 308 s, deep not finished

The times are wall-clock times of one ``make formal`` run with three jobs on the shared build machine, so they move with its load.
``sched_slots`` was timed alone in a later run, after its harness followed the formatter's lane register, which a relock flush clears.
Its harness assumes that a flush falls only on phase 0 and never right after the last phase, because the timer flushes only at a relock boundary.
``sched_guarantee``, ``sched_region`` and ``sched_words`` were timed in a later ``make formal`` run with one job, after the changes described under Induction attempts (all six proofs in 12 minutes).
The deep figures are from ``make formal-deep``, which is not part of ``make ci``.

The scheduler harnesses assume only facts that the other units guarantee, each stated in a comment in the harness: the beat schedule of the threshold stream, settings that pass the swap checks, and records stored back to back.
The last of these is checked by ``sched_region`` to its depth, in a buffer environment that contains those of the other two proofs.
``sched_guarantee`` is therefore complete only relative to this assumption, which is itself proved to 27 cycles in ``make formal`` (45 in the unfinished deep run below).

Scheduler invariants
--------------------

``sched_guarantee``, ``sched_region`` and ``sched_words`` read the RTL with its own assertions removed (``delete t:$check`` on the ``vae_*`` sources), so each harness states every fact that its proof checks.
The register and voter assertions are proved by ``tmr_voter``.
Note that read_slang checks a clocked assertion one cycle after the cycle it samples, so an RTL assertion cannot serve as the hypothesis of an induction step of length one.

Along with its property, each harness checks these invariants in every cycle:

- ``sched_region`` (``fv_queue_check``): an empty queue has equal pointers, the head record starts at the read pointer, and queued records lie back to back up to the write pointer, each inside the used part of the region, with at most 48 entries and no more words left than its size gives. Only the oldest record with words left is part-sent. Within a record, the running entry count before slot cycle k is at most 16k.
- ``sched_guarantee`` (``fv_alloc_check``): both round-robin pointers name a module. From the plan phase to the commit the grants and the rest add up to the pool, every grant lies between min(g, E) and the limit, and the limit and the fetched records match their sources. No crossing needs more than two extra reads.
- ``sched_guarantee`` (harness): the eligible word count of the allocator equals the harness's own demand count, saturated at 8, in every cycle, because both are taken from the same queue at phase 0. From the phase after the fill to the commit, either no rest is left or every module holds exactly its limit. These two close the induction step.
- ``sched_words``: records wait in input-crossing order, 2 to 21 crossings older than the crossing being built, with a deadline 10 to 20 crossings after their input crossing, and the head record is at most one crossing past its deadline. The writer bound of ``sched_region`` is checked here as well.
- All three: no triplicated register has differing copies. This holds only because no upset is injected in a proof, so it has no RTL twin.

The property of ``sched_words`` is checked against the word account that ``vae_sched`` keeps for simulation, so the proof and the simulations share one account.
The harness instantiates ``vae_sched`` and reads it with ``--no-synthesis-define``, because the account sits in a block that synthesis leaves out.
The fixed-record rings and the lane formatter are replaced by empty stand-ins of ``vae_ring`` and ``vae_format``, which the account never reads.
The harness keeps only its own count of dropped records, because the RTL checks just that a drop raises the truncation count and the proof checks the exact count.
``sched_guarantee`` also runs two covers, a crossing where both modules share a full pool and one where every module gets all it may take with pool words left, and both are reached at step 6.

The RTL states the same invariants as concurrent assertions (``a_back_to_back``, ``a_record_inside``, ``a_queue_age``, ``a_pool_account`` and their neighbours in ``vae_tbuf``, ``vae_sched`` and ``vae_alloc``).
It also states three that an induction step needs but that are too costly to check at depth: the scan registers equal a scan of the current queue (``a_scan_current``), the send lists equal what the fetched records give (``a_plan_current``), and the first four eligible records hold at least the words that can be granted (``a_list_cover``).
The scheduler unit testbench checks all of them.

Induction attempts
------------------

``sched_guarantee`` is complete.
With the two harness invariants above, the induction step closes at length 5 in about two and a half minutes, with the RTL's own triplicated registers.
Without them, a run with Yices found step counterexamples up to length 4 in five minutes and was stopped at length 5.
The three costly invariants are not needed, because a step of length 5 that ends at the checked phase starts at the scan of its crossing.

Earlier attempts on all three proofs at their sizes, with the invariants the CI harnesses then held and the three costly ones as hypotheses, did not decide:

- abc pdr, with the RTL assertions in the model and no invariants yet, was stopped after 3 to 8 minutes per proof without a result.
- smtbmc with Yices or Bitwuzla, first with the RTL assertions as hypotheses at depth 2 and 4, then with the register assertions removed, and last with every RTL assertion removed and every invariant in the harness at depth 2, did not decide the induction step of any proof within 10 to 15 minutes.

The costly invariants compare a register with a fresh computation of the same logic one cycle later, and the solvers do not prove such equalities quickly.

For ``sched_region`` the following were then tried, all with a step of length 1 and Bitwuzla, and none decided it:

- the CI harness with the register copies replaced by a single-copy stand-in: open after 5 minutes;
- the queue invariants rewritten per descriptor slot instead of per queue position, so that the head rotation leaves the invariants, with a pairwise order of the record offsets added: open after 10 minutes (Yices open after 4);
- the same at N_MODULES 1: open after 2 minutes;
- only the pointer and offset invariants, without the word counts and part-sent order: open after 3 minutes, and also without the commit assumptions: open after 6.

For ``sched_words`` we added the slot-wise queue invariants and the pointer ranges, with single-copy registers.
Steps up to length 8 fail, and the counterexample starts in mid-crossing from scan registers that do not match the queue (two candidates valid in an empty queue, so two words are counted as sent that were never queued).
Length 9, the first that reaches back to the scan of the crossing, was still open after 24 minutes.
Closing it needs the scan, fetch and plan registers tied to the queue, which are the costly invariants.

These two proofs therefore stay in bmc mode (see ``weakness:bounded-proofs`` in Known issues).
Their CI harnesses leave out the three costly invariants, and ``sched_words`` leaves the queue and allocator invariants to the other two proofs.
The CI depths keep each at about five minutes, because ``make formal`` is part of the CI run with its half-hour aim.
``make formal-deep`` runs both to 90 cycles, one record lifetime at the smallest L (L + 4 = 10 crossings).
Its first run did not finish, so it is no pass.
Both proofs ran side by side on the shared machine and were stopped after about an hour:

- ``sched_region`` had covered 45 cycles (five crossings) after 56 minutes, and each further cycle took three to four minutes;
- ``sched_words`` had covered 55 cycles (six crossings and one cycle) after 44 minutes, and the next cycle was still open eight minutes later.

No assertion failed in the steps that were checked.
At the growth seen, 90 cycles would need several hours for each, so ``make formal-deep`` is meant for an otherwise idle machine.
