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
   * - the voter masks any single corrupted copy, and a triplicated register follows its loads
     - ``tmr_voter``
     - prove, k-induction depth 4, smtbmc with Yices
     - WIDTH 4
   * - bank swaps and settings switches happen only at crossing boundaries
     - ``bank_swap``
     - prove, k-induction depth 8, smtbmc with Yices
     - N_MODULES 1, weight storage replaced by an empty stand-in that cannot reach the bank pointer
   * - fixed slots are never displaced: the slot map depends only on the output-side settings
     - ``sched_slots``
     - prove, k-induction depth 4, smtbmc with Yices
     - N_MODULES 2, N_LANES 5
   * - every unmasked module gets its guaranteed words each crossing (a[m] >= min(g, E)), grants stay within cap and eligible words, and the pool is kept full
     - ``sched_guarantee``
     - bmc, depth 16 (two crossings), smtbmc with Bitwuzla
     - N_MODULES 2, N_LANES 5
   * - buffer pointers never leave their module's region, and writes land only in free space
     - ``sched_region``
     - bmc, depth 24, smtbmc with Bitwuzla
     - N_MODULES 2
   * - no threshold word is lost or duplicated except by a flagged truncation (pushed = sent + dropped + queued, every drop counted)
     - ``sched_words``
     - bmc, depth 30, smtbmc with Bitwuzla
     - N_MODULES 1, N_LANES 4

The scheduler harnesses assume only facts that the other units guarantee, each stated in a comment in the harness: the beat schedule of the threshold stream, settings that pass the swap checks, and records stored back to back.
The three bounded proofs cover two to three crossings from reset, which is less than the lifetime of a record at large L, so the simulation twins in the RTL carry the same properties over every top-level case.
