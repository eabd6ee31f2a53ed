Proofs
======

``make formal`` runs every SymbiYosys proof below ``dv/formal``.
Each proof folder has a ``run.sh`` that hands its ``.sby`` file and task names to ``dv/formal/run_sby.sh``, which runs sby once per task in the build folder and prints a PASS or FAIL line for each task.
A task passes only when sby exits with 0 and its status file reads PASS.
A failed or undecided proof, a time-out, an sby error and a missing status file all fail the task.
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
     - 20 s
   * - every unmasked module gets its guaranteed words each crossing (a[m] >= min(g, E)), grants stay within cap and eligible words, and the pool is kept full
     - ``sched_guarantee``
     - prove, k-induction depth 6, smtbmc with Bitwuzla, and two covers at depth 8
     - N_MODULES 2, N_LANES 5
     - 408 s, covers 56 s
   * - the scan picks the first ready records in queue order and they hold at least min(E, 7) words, and every word of a send list names the record and kind that the fetched records give
     - ``sched_scan``
     - prove, k-induction depth 1 (every state of the scan phase), smtbmc with Bitwuzla
     - N_MODULES 1, N_LANES 4, with sixteen and with four descriptor slots
     - 61 s with sixteen slots, 5 s with four
   * - buffer pointers never leave their module's region, and writes land only in free space
     - ``sched_region``
     - prove, k-induction depth 1, smtbmc with Bitwuzla, with four descriptor slots, and bmc depth 27 (three crossings) with sixteen, depth 90 under ``make formal-deep``
     - N_MODULES 2, and N_MODULES 1 with four slots
     - 51 s and 37 s with four slots (N_MODULES 2 and 1), 182 s with sixteen, deep not finished
   * - no threshold word is lost or duplicated except by a flagged truncation (pushed = sent + dropped + queued, every drop counted)
     - ``sched_words``
     - prove, k-induction depth 1, smtbmc with Bitwuzla, with four descriptor slots, and bmc depth 36 (four crossings) with sixteen, depth 90 under ``make formal-deep``
     - N_MODULES 1, N_LANES 4, fixed-record rings and lane formatter replaced by empty stand-ins
     - 306 s with four slots, 130 s with sixteen, deep not finished
   * - event buffer: the descriptor queue never loses, duplicates or reorders an accepted L1A, each copy start carries its own event number, miss field and slot, and occupancy equals accepted minus freed
     - ``evb_queue`` (task ``order``)
     - prove, abc pdr
     - EVENTS 4
     - about 50 s
   * - event buffer: accepted plus missed L1As equal the valid ones, and the event counter equals the valid L1As
     - ``evb_queue`` (task ``account``)
     - prove, k-induction depth 2, smtbmc with Yices
     - EVENTS 4
     - 3 s
   * - event buffer: the copy reads the row written for each module's input crossing (every macro enable and address in every cycle, writes of row a in phase k of crossing a + 1)
     - ``evb_ring_row``
     - prove, k-induction depth 24, smtbmc with Yices
     - N_MODULES 2, macros and SECDED decoder replaced by stand-ins with free outputs, relock boundaries at least 18 cycles apart
     - 13 s
   * - event buffer: the stream holds data and last while valid is high and ready low, and no row is read or word sent before its packet is copied
     - ``evb_stream``
     - prove, k-induction depth 4, smtbmc with Yices, and three covers within 16 cycles
     - EVENTS 4, store replaced by a stand-in with free outputs and no double-bit errors
     - 5 s, covers 2 s

The times are wall-clock times of one ``make formal`` run with two jobs on the shared build machine, so they move with its load, and a proof with several tasks runs them one after another.
The run took 11 min 48 s beside two layouts and a parameter sweep, and the seven concentrator proofs used about 22 CPU minutes. The event buffer proofs were timed one by one.
``sched_guarantee`` took 176 s in an earlier run, which read the allocator before its scan was rebuilt as balanced trees.
The harness of ``sched_slots`` follows the formatter's lane register, which a relock flush clears.
Its harness assumes that a flush falls only on phase 0 and never right after the last phase, because the timer flushes only at a relock boundary.
The deep figures are from ``make formal-deep``, which is not part of ``make ci``.

The scheduler harnesses assume the beat schedule of the threshold stream, settings that pass the swap checks and change only at phase 0, and a flush only at a crossing boundary, which the other units guarantee (each stated in a comment in the harness).
The facts that one scheduler proof takes from another are discharged as follows:

- The queue shape (records back to back in the used part of the region, none above 48 entries, at most the oldest one part-sent) is checked by ``sched_region``. The four-slot tasks of ``sched_scan`` and ``sched_words`` assume it at the sizes of the four-slot tasks of ``sched_region``, where it is complete. ``sched_guarantee`` and the sixteen-slot task of ``sched_scan`` assume it with sixteen slots, where it is proved to 27 cycles.
- The commit rule (a commit only takes words away, and only the oldest record that keeps words may be part-sent) is assumed by ``sched_region`` and checked by ``sched_words`` in both of its tasks.
- The scan results at the scan phase and the send list at the plan phase are assumed by the four-slot task of ``sched_words`` and checked by the four-slot task of ``sched_scan``, at the same sizes.

``sched_region`` and ``sched_words`` take facts from each other.
This is sound, because the shape in a cycle depends only on commits in earlier cycles, and the commit rule in a cycle is proved from the shape up to that cycle, so an induction over the cycles gives both.
The buffer's environment in ``sched_region`` contains the one in ``sched_words`` (any commit cycle, any flush, any tag crossing).

The four-slot tasks read a copy of the package with DESCRIPTORS 4 and DESC_W 2, which the runner writes from ``vae_pkg.sv`` with ``small_pkg.sh`` and checks before the run.
The buffer and the allocator hold the same logic at both sizes, because every descriptor index is taken modulo DESCRIPTORS with one wrap bit, and no rule depends on the number of slots except that a full queue refuses a record.
We take the four-slot proofs as the unbounded argument for sixteen slots.
That step is an argument and not a proof, so the sixteen-slot bmc tasks stay in ``make formal``.

Scheduler invariants
--------------------

``sched_guarantee``, ``sched_region``, ``sched_words`` and ``sched_scan`` read the RTL with its own assertions removed (``delete t:$check`` on the ``vae_*`` sources), so each harness states every fact that its proof checks.
The register and voter assertions are proved by ``tmr_voter``.
Note that read_slang checks a clocked assertion one cycle after the cycle it samples, so an RTL assertion cannot serve as the hypothesis of an induction step of length one.

Along with its property, each harness checks these invariants in every cycle:

- ``sched_region`` (``fv_queue_check``): an empty queue has equal pointers, the head record starts at the read pointer, and queued records lie back to back up to the write pointer, each inside the used part of the region, with at most 48 entries and no more words left than its size gives. Only the oldest record with words left is part-sent. Within a record, the running entry count before slot cycle k is at most 16k.
- ``sched_guarantee`` (``fv_alloc_check``): both round-robin pointers name a module. From the plan phase to the commit the grants and the rest add up to the pool, every grant lies between min(g, E) and the limit, and the limit and the fetched records match their sources. No crossing needs more than two extra reads.
- ``sched_guarantee`` (harness): the eligible word count of the allocator equals the harness's own demand count, saturated at 8, in every cycle, because both are taken from the same queue at phase 0. From the phase after the fill to the commit, either no rest is left or every module holds exactly its limit. These two close the induction step.
- ``sched_words``, four-slot task: every record with words left has a deadline 10 to 20 crossings after its input crossing, lies 2 to 21 crossings behind the crossing being built and at most one crossing past its deadline, and from the fetch phase on is not past its deadline unless the scan marked it for a drop. The records pushed in the current crossing, which the harness counts, are the last ones in the queue, and every other record is at least 3 crossings old.
- ``sched_words``, four-slot task: from the fetch phase to the commit the scan registers pass the checks of ``sched_scan`` against the current queue, the fetched records and the limit match their sources, and no grant exceeds the limit. After the plan phase the send list passes the checks of ``sched_scan`` against the fetched records.
- ``sched_words``, four-slot task: at the commit every queued record keeps exactly its words less a drop and less the words that the send-list rule takes from it, the records ahead of the new head keep none, the words taken add up to the grant, and the words that leave add up to the grant and the drops. The sixteen-slot task checks only the property and the commit rule.
- ``sched_region``, ``sched_guarantee`` and ``sched_words``: no triplicated register has differing copies. This holds only because no upset is injected in a proof, so it has no RTL twin.

The property of ``sched_words`` is checked against the word account that ``vae_sched`` keeps for simulation, so the proof and the simulations share one account.
The harness instantiates ``vae_sched`` and reads it with ``--no-synthesis-define``, because the account sits in a block that synthesis leaves out.
The fixed-record rings and the lane formatter are replaced by empty stand-ins of ``vae_ring`` and ``vae_format``, which the account never reads.
The harness keeps only its own count of dropped records, because the RTL checks just that a drop raises the truncation count and the proof checks the exact count.
``sched_guarantee`` also runs two covers, a crossing where both modules share a full pool and one where every module gets all it may take with pool words left, and both are reached at step 6.

The RTL states the same invariants as concurrent assertions (``a_back_to_back``, ``a_record_inside``, ``a_queue_age``, ``a_pool_account`` and their neighbours in ``vae_tbuf``, ``vae_sched`` and ``vae_alloc``).
It also states three that an induction step needs but that are too costly to check at depth: the scan registers equal a scan of the current queue (``a_scan_current``), the send lists equal what the fetched records give (``a_plan_current``), and the first four eligible records hold at least the words that can be granted (``a_list_cover``).
The scheduler unit testbench checks all of them.
The proofs do not need them in that form any more: ``sched_scan`` checks the scan and the send list in the cycle they are loaded, and ``sched_words`` carries weaker facts from there to the commit.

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

With sixteen slots these two proofs therefore stay in bmc mode (see ``weakness:bounded-proofs`` in Known issues).
Their sixteen-slot tasks leave out the three costly invariants, and the CI depths keep ``make formal`` near its time, because it is part of the CI run with its half-hour aim.
``make formal-deep`` runs both to 90 cycles, one record lifetime at the smallest L (L + 4 = 10 crossings).
Its first run, with the harnesses of that time, did not finish, so it is no pass.
Both proofs ran side by side on the shared machine and were stopped after about an hour:

- ``sched_region`` had covered 45 cycles (five crossings) after 56 minutes, and each further cycle took three to four minutes;
- ``sched_words`` had covered 55 cycles (six crossings and one cycle) after 44 minutes, and the next cycle was still open eight minutes later.

No assertion failed in the steps that were checked.
At the growth seen, 90 cycles would need several hours for each, so ``make formal-deep`` is meant for an otherwise idle machine.

Four-slot proofs
----------------

The next attempts on the sixteen-slot harnesses did not decide either:

- abc pdr on ``sched_region`` with single-copy register stand-ins and all properties folded into one output had reached frame 20 after 12 minutes without converging (frame 29 after 25 minutes with N_MODULES 1), and both runs were stopped.
- abc bmc3 on the same model reached 31 cycles in four minutes and then slowed below smtbmc. The single-copy stand-ins did not shorten the smtbmc run either (27 cycles in about three minutes with and without them).
- The ``sched_region`` step of length 1 with eight slots was still open after five minutes.
- ``sched_words`` with the queue shape and the scan results assumed, and without the commit account below, left the step open after ten minutes.

With four slots the ``sched_region`` step of length 1 closes in under a minute, with the harness otherwise unchanged.
For ``sched_words`` we split the step by phase, with an assumption that held the phase to one transition.
Every transition but the commit closed in seconds, and the commit closed once the harness stated the account of the commit per record (the words taken by the send-list rule, the words kept and the words that leave).
The complete step then closes in about four minutes, with the RTL's own triplicated registers.
A cover run of the four-slot harness (outside ``make formal``) reached a commit with words sent, a drop, and a queue with words left after a commit within 22 cycles, so its assumptions leave the account reachable.

