Design review
=============

The plan was reviewed before design work, with only the requirements and the plan at hand.
They worked concrete cases through it and reported the faults they could show.
A second review of the plan added the R-rows.
For timing closure the strobe and BCR pins are now sampled before the timer acts, and every output port comes from a flop.
That change got the same kind of review and added the T-rows.
A code review of the landed block added the C-rows.
Each row gives the failing case, its severity, the fix now in the specification or the reason for none, and the test that covers it.
Tests named ``top:NAME`` are top-level cases run by ``make test``, ``unit:NAME`` are unit testbenches and ``formal:NAME`` are proofs run by ``make formal``.
Cases named ``evb:NAME`` are top-level cases of the event buffer, also run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - A frame fails CRC or is missing in crossing 100, and slot 100 mod 8 still holds the valid frame of crossing 92. Input crossing 101 sends crossing 92's cells as its own record, unflagged, because a single BX mismatch only counted towards misalignment.
     - high
     - Every crossing clears the valid bit of its own slot at its boundary. A crossing whose frame BX mismatches is masked at once, and the consecutive count only drives the misaligned status.
     - ``top:link_errors``
   * - D2
     - With a delay of 7 and 8 slots, crossing c reads slot c mod 8 while it is being written, and gets frame c or half of it depending on the link phase.
     - high
     - The delay runs from 0 to 6, so the slot read is never the slot being written.
     - ``top:delay_sweep``
   * - D3
     - L drops from 8 to 6 at boundary 100. Record 99, still in the pipeline, is placed with the live L at due crossing 105, overwrites record 97 which is legitimately due there, and leaves under the wrong BX.
     - high
     - The due crossing and the threshold deadline are fixed at the datapath boundary and carried in the tag. Records of input crossings before the swap that fall due at or after X + L_new are discarded and counted.
     - ``top:latency_8_to_6``, ``top:latency_6_to_16``
   * - D4
     - The rest of a threshold record is dropped at its deadline. The module's next pool word is a new header, and a receiver still expecting payload misparses every later word of that module.
     - high
     - Bit 31 marks every threshold header word, and the first header after a drop carries a cut flag.
     - ``top:thr_flood``, ``top:thr_flood_quota`` (the reference receiver parses every pool word), ``unit:sched``
   * - D5
     - The threshold header needs count (6) + BX (12) + sum (14) = 32 bits and has no room for flags.
     - medium
     - The first header word carries count, sum, a 5-bit age and the cut flag. The BX goes into a second header word (see R2).
     - ``top:thr_entries``
   * - D6
     - 15, 16 and 16 entries in a module's three cycles (47), or 1, 0 and 16 (17), need nine whole words in the last cycle, more than eight word banks can take.
     - high
     - The buffer is interleaved by entry over 16 banks, so each cycle writes exactly the entries it produced.
     - ``top:thr_entries``, ``unit:sched``
   * - D7
     - A shadow-bank write that completes one cycle before the swap boundary lands after the bank is activated, so module 0 reads the old word and module 1 the new one in the same crossing.
     - medium
     - Shadow-settings and shadow-bank writes stall while a swap is pending, and bank writes also until boundary X + 2.
     - ``top:apb_around_swap``, ``top:stall_bank_hold``, ``top:stall_settings_pending``
   * - D8
     - Two top-N modules with N = 7 (3 words each) and a threshold module with g = 0 pass the check with a pool of zero, and the threshold module truncates every record on an idle detector.
     - medium
     - The check requires g >= 2 for every threshold-mode module, enough for an empty record every crossing.
     - ``top:refused_swaps``
   * - R1
     - The tag (module, due crossing, bank, mask, mode) travels through the pipeline in plain registers. An upset of the module field in the dense stage makes module 1's latents overwrite module 0's ring entry unflagged.
     - high
     - Every tag field and pipeline valid bit is held in triplicated registers at each stage. Only cells, activations, latents, sums and entries are single registers.
     - ``top:tmr_upsets`` (upsets are drawn over every triplicated register, pipeline tags included)
   * - R2
     - A threshold record carries only an age, and the receiver derives its BX from the crossing header. Around a bunch-counter reset, or after L drops from 16 to 6, the derived BX is wrong.
     - medium
     - The record carries its own 12-bit BX in a second header word, counted in the record length, the word counts and the guarantee (g >= 2).
     - ``top:review_bcr_threshold_bx``, ``top:bcr_in_flight``, ``top:thr_entries``
   * - R3
     - A swap at L = 16 puts a quiet module into threshold mode. The input side switches at X but the output side only at X + 16, so at least 12 records queue, and eight descriptors drop four of them.
     - medium
     - 16 descriptors and 256 entries per module, enough for the backlog at L = 16 with records that fill the largest legal guarantee.
     - ``top:review_quiet_to_threshold``, ``top:thr_mode_change``
   * - R4
     - After L drops from 16 to 6, records with earlier deadlines queue behind a live record, and only a prefix of the queue is checked, so expired records are sent late.
     - medium
     - Every queued record's own deadline is checked at each allocation, wherever it stands, and expired records are dropped and flagged. Eligible words count live records only.
     - ``top:review_deadline_order``, ``unit:sched``
   * - R5
     - With the start pointer rotating every crossing, deficit round robin with quanta 3, 1, 1 gives equal shares or unbounded deficits.
     - medium
     - The pointer, the deficits and an in-turn bit persist across crossings, a quantum is added once per turn, and a capped module's deficit is bounded by its quantum.
     - ``top:review_drr_shares``, ``unit:sched``, ``formal:sched_guarantee``
   * - R6
     - No rule says what a strobe at the wrong phase does to the running schedule. Following it cuts module slots and half-built lanes, and ignoring it never recovers from a real shift.
     - medium
     - Isolated wrong-phase strobes are counted and ignored. Three consecutive strobes at one new phase relock the timer and flush the pipeline, with flags.
     - ``top:strobe_errors``
   * - T1
     - Software writes ``SWAP_CMD`` after reset but before the first strobe. The swap stays pending until the first boundary, so a shadow write set up two cycles later stalls until the timer runs, and without a strobe the bus never completes.
     - high
     - While the timer is stopped every cycle counts as a boundary for the swap rules (pending, busy, output-active switch and bank-write hold), and nothing else changes. Unless a strobe comes first, a swap written then is applied 3 cycles after its access cycle, when no crossing is in flight. Shadow writes then stall for at most 3 cycles, and the access bound holds with or without a running timer.
     - ``unit:cfg`` (swaps while stopped, a first strobe 1 to 5 cycles after the access cycle, the bank-write hold in stopped cycles), ``formal:bank_swap``, ``top:review_t1_swap_stopped``, ``top:stall_bank_hold``, ``top:stall_settings_pending``
   * - T2
     - A reset in mid-traffic with an enabled interrupt bit set. The rule that ``o_irq`` shows the status of the cycle before gives 1 in the cycle after the first reset edge, while the Reset section says 0.
     - medium
     - The ``o_irq`` flop has its own synchronous reset, and the port table says it is low in the cycle after every reset edge.
     - ``unit:health``, the testbench's reset rule in every top-level case with a reset
   * - T3
     - A relock boundary falls two cycles after a ``SWAP_CMD`` access. The three-cycle rule puts X at the boundary after it, while the phase table puts X at the relock boundary.
     - medium
     - The three-cycle rule decides, and a relock boundary counts as a boundary in it. The phase table holds when no relock intervenes.
     - ``top:review_t3_swap_relock``
   * - T4
     - A BCR in the first cycle after reset, before the first strobe, has no crossing to belong to, so BX(1) is 1 or 0.
     - medium
     - A BCR taken while the timer is stopped is ignored, and one on the pin with the first strobe belongs to crossing 0.
     - ``top:review_t4_bcr_stopped``
   * - T5
     - A relock while a threshold record is being written. Whether the flush counts it on ``TRUNC`` depends on a cycle that the specification did not give.
     - medium
     - The record of module m in input crossing c is queued at the edge that ends cycle P + 3m + 11. A flush before that edge discards it without a count.
     - ``top:review_t5_trunc_edges``, ``top:relock_threshold``
   * - T6
     - A good frame completes in the relock boundary cycle. The flush could discard it or the slot rule could keep it.
     - low
     - The frame belongs to the new crossing and is kept, as at any boundary.
     - ``top:review_t6_frame_at_relock``
   * - T7
     - A relock at the boundary X of an L decrease. The latency rule counts discarded records on ``FIXED_DISCARD`` while the flush discards the rings without a count.
     - low
     - Records that a flush discards are never counted there.
     - ``top:review_t7_discard_relock``
   * - T8
     - An APB write whose access phase is in the first cycle with ``i_rst_n`` low completes and is then lost, and an access set up during reset completes one cycle late.
     - low
     - PREADY may not follow the reset pin, so both are stated in the Reset section: the write is lost, and an access set up during reset completes in the second cycle after reset with no effect.
     - ``unit:cfg``
   * - C1
     - Two modules flood threshold mode while the strobe moves to a new phase. The relock flush with records queued and being allocated was specified but never run at the top level, so a lost or doubled pool word across the flush would go unseen.
     - medium
     - A top-level case now runs it and compares every lane word and each module's ``TRUNC`` count with the model.
     - ``top:relock_threshold``
   * - C2
     - A single-bit error sits in the active bank while the cases read ``WERR_CORR``. The cases masked the value, so a miscount of corrected reads would pass.
     - low
     - The specification gives the cycle of every encoder weight read, scrub visit and count, the model computes the count, and the cases compare it.
     - ``top:tmr_upsets``
   * - C3
     - The guarantee, region and word proofs covered two to three crossings from reset, less than one record lifetime.
     - medium
     - Invariants over the descriptor queue, the region pointers and the word accounts were added to the harnesses and the RTL, and the proofs were deepened. Two more invariants close the induction of the guarantee proof, which is now complete. The region and word proofs are complete with four descriptor slots, with the scan facts proved by a scan proof at that size, and stay bounded with sixteen (depths and attempts in the proof notes).
     - ``formal:sched_guarantee``, ``formal:sched_region``, ``formal:sched_words``, ``formal:sched_scan``, ``weakness:bounded-proofs``
   * - C4
     - A read of ``STATUS`` set up in the cycle of the first strobe on the pin. The specification did not say in which cycle a read samples, and the timer runs from the next cycle.
     - low
     - Every read returns the value held in the cycle of its setup phase.
     - ``top:first_strobe``

Event buffer
------------

The plan of the event buffer was reviewed in the same way, with the requirements, its own plan and the plan of the concentrator at hand.
The port budgets of the ring and store macros, the overwrite margin at an L1 latency of 500 with a module delay of 6, and the 45-word packet were recomputed and found to fit.
The review showed the faults below, and each fix is in the specification of the event buffer.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - EB-1
     - Two upsets hit word 17 of a stored packet during a long stall. A readout that computes the CRC while sending would cover the wrong word with a fresh CRC, and a hit on the length word would put the last flag on the wrong word and run into the next slot.
     - high
     - The copy computes the CRC and stores it with the packet. Length and framing come from the triplicated descriptor. A word with a double-bit error is sent as zero and counted, so the receiver's CRC check fails while the framing holds.
     - ``evb:ram_errors``, ``unit:evb_readout``
   * - EB-2
     - A link frame ends in phase 1. Frame a is captured in crossing a, and row a is written in phases 0 to 3 of crossing a + 1, when frame a + 1 reloads a single holding register, so the later sub-rows get the next crossing's cells under a matching tag.
     - high
     - Each module has a capture register and a write register, and the write register takes over from the capture register at the boundary.
     - ``evb:frame_phases``, ``unit:evb_ring``
   * - EB-3
     - The timer starts at crossing 0 with an L1 latency of 8, and an L1A arrives in crossing 3. Crossing X = -5 reads row 507, which was never written, so ECC counts false errors and the packet cannot be predicted.
     - medium
     - A saturating count of crossings since the start. An event before the start reads no RAM and gives a defined packet (BX 0, before-start flag, every module without a frame). A row counts ECC results only when it passes the tag and start checks.
     - ``evb:start_l8``, ``evb:start_l500``, ``unit:evb_ring``
   * - EB-4
     - Module 1's 48 thresholds are reloaded in 12 APB writes with beam on, and events pick up a mix of old and new thresholds. A copy that spans a boundary could also take its mode and thresholds from different crossings.
     - medium
     - Shadow settings with an apply command at a crossing boundary, and every event uses the settings of the crossing after its L1A, latched at its first boundary.
     - ``evb:apply_traffic``, ``unit:evb_pack``
   * - EB-5
     - A relock cuts the crossing while an event's ring reads or a row write are under way. The descriptor stays queued and the readout sends stale slot contents or a half-written row.
     - medium
     - Every descriptor has a copied bit that the readout waits for. A copy cut by a relock gives a header-only packet with the relock flag. The row tag is written last, and a relock that cuts a row write has the ring write the row's tag word again with a cut mark four cycles later, so a cut row fails its check even when it holds words of a run before a reset. The copy that starts at such a relock is cut as well, which frees the port cycle for the mark.
     - ``evb:relock_cuts``, ``evb:relock_first_pass``, ``evb:reset_stale_row``, ``unit:evb_ring``, ``unit:evb_pack``, ``formal:evb_stream``

A code review of the event buffer's RTL, with its specification at hand, added the EC-rows.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - EC-1
     - Word 11 of row X keeps an old tag after a relock cut its write, and one bit of it is upset. The BX is bad and the packet is right, but the single-bit error counts on ``RING_CORR``.
     - medium
     - A word 11 without a double-bit error whose tag mismatches counts nothing, as the specification now says plainly.
     - ``unit:evb_ring``
   * - EC-2
     - An L1A before the start, a second L1A at the next boundary and a relock four cycles later start two copies four cycles apart. The packets are right, but an assertion of the copy, which took copies less than nine cycles apart to be cut, stops the simulation.
     - low
     - The assertion exempts a copy before the start, which is never cut and writes one row, and the comments no longer state the false premise.
     - ``unit:evb_pack``, ``unit:evb_ring``
   * - EC-3
     - One upset in a single-copy length or mode tag of the copy's pipeline gives a packet of the wrong length with a valid CRC, and no SEU is counted.
     - medium
     - Every tag and length that sets a packet's framing or its descriptor's length is triplicated.
     - ``unit:evb_pack``
   * - EC-4
     - In the macro build, one upset of the RAM wrapper's unreset read flag makes it return an older word with valid ECC.
     - medium
     - The wrapper passes the macro's output through, and the simulation model turns its output to random data in every cycle that follows no read, so a caller that used a word late would fail.
     - ``unit:evb_ring``, ``unit:evb_readout``, every evb case
   * - EC-5
     - An upset in a module's capture flags counted on that module's SEU counter, while the specification put only the aligner and the settings in the module's group.
     - low
     - The specification puts a module's capture and write flags in its group.
     - ``unit:evb_ring``

A review of the event buffer's closure changes (the store in two wide macros, the copy's shared zero-suppression pipeline and the shared register modules), with the requirements, the specification and the RTL of the changed units at hand, added the EL-rows.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - EL-1
     - The store change renamed the model's count of words in a store row, and the sweep cases still placed their store flip with the old name. ``gen_evb_case.py sweep_m1_e4``, like every other ``sweep_mM_eE`` case, stopped with an AttributeError before it wrote a file, so ``make sweep BLOCK=evb`` failed on all 12 builds. N_MODULES 1 with EVENTS 8 or 16 and N_MODULES 2 with EVENTS 16 have no other case, so no test ran the two-macro store and the shared pipeline at those sizes.
     - medium
     - The sweep cases use the model's new name. The 12 cases pass, and lint and elab pass for every build.
     - ``evb:sweep_m1_e4`` to ``evb:sweep_m3_e32`` (``make sweep BLOCK=evb``)
   * - EL-2
     - The store is empty and ``i_ro_ready`` is high. ``i_l1a`` is high in phase 3 and in phase 8 of crossing c, so the first copy starts at P1 and the second L1A is sampled in P1 itself. The strobe pin is high in phase 0 of crossings c - 1, c and c + 1 in place of the regular strobes, so a relock boundary falls at P1 + 1. It cuts the first copy, and the second copy starts there and is cut as well. The first copy writes its row in P1 + 20 and the second in P1 + 21. The specification put the first header word at P1 + 23 + R = P1 + 24, but its own read rule lets no read share P1 + 21 with that write, and the design and the model send the word in P1 + 25. A copy before the start in either place gives the same.
     - low
     - The specification names this exception. It is the only one, because a copy that reads the ring has no other copy start in the eight cycles after its P1, and the 45-cycle limit holds for it.
     - ``evb:first_word_relock``

The budgets of the changed design were recomputed and found to fit.
A copy writes at most five store rows in a crossing, on both macros in the same cycles, and at most six rows fall in any nine cycles (a cut copy with a full copy four cycles behind it), while the readout needs one row read for every ten words it sends.
The first word of a 45-word packet comes 37 cycles after an L1A sampled at a boundary, and that of an EL-2 packet at most 34 cycles after its L1A, against the limit of 45.
A copy that reads the ring fetches its last row from the body register in P1 + 22, and the next such copy starts nine cycles later at the earliest and loads the body at the end of its P1 + 14, a cycle after that fetch.
At most two copies are between P1 + 10 and P1 + 17, one for each copy context.
Modes are read in P1 + 10 and their slot is loaded again at the end of P1 + 10 at the earliest, and thresholds are read in P1 + 10 to P1 + 12 and their slot is loaded again in P1 + 18 at the earliest.

Faults found at the ports after release 1.1
-------------------------------------------

Three faults were found at the ports of the released blocks, each with its input, the rule it broke and its cause in the RTL, and they added the P-rows.
Each fix is in the RTL and the specification, and each row's cases fail on the RTL of release 1.1 and pass on the fixed RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - P-1
     - Every module in encoder mode at L 16. L goes to 6 at X = 80, and as soon as that swap is no longer busy a second swap sets L 12 at X2 = 87. The records of input crossings 77 to 79, due in 93 to 95 under L 16, are never replaced, because no input crossing is written with those due crossings after X2. The ring bound any valid entry whose due crossing matched, so crossings 93 to 95 sent them 16 crossings old, ``FIXED_DISCARD`` counted 21 of 30, and the watchdog counted them as late. With module 0 changed to top-N in the decrease, its slot carried the latents of an encoder record. The busy rule lets this happen whenever L_old >= 2 L_new + 2.
     - high
     - A fixed record is bound only at its own age under the output-active latency of the crossing being built. A record that a decrease left and that no later record replaced is counted in phase 8 of the crossing before its due crossing and cleared, and the specification gives that cycle and the effect of a relock flush on it.
     - ``top:latency_two_swaps``, ``top:latency_two_swaps_modes``, ``top:latency_two_swaps_replace``, ``top:latency_two_swaps_relock``, ``top:latency_two_swaps_m1_l4``, ``top:latency_two_swaps_m2_l8``, ``unit:sched``
   * - P-2
     - A swap with ``G_LATENCY`` 5 is refused in X, and a read of ``SWAP_STATUS`` is set up in X. Pending and busy followed the decision made in X, while last-refused and the reason still came from the state before it, so the read gave 0 and a driver that polls until pending clears took the refusal for an accepted swap. An accepted swap after a refusal read as busy with last-refused set.
     - medium
     - Last-refused and the reason follow the decision in X as well, and the specification says what a read in X sees.
     - ``top:swap_status_in_x``, ``top:swap_status_in_x_m1_l4``, ``top:swap_status_in_x_m2_l8``, ``unit:cfg``
   * - P-3
     - A shadow write stalled by a pending swap is cut by a one-cycle reset, or a read of ``ID`` is set up in the first reset cycle, and the requester holds the access phase. After the reset it completed with PREADY high and PSLVERR low, with no effect and read data zero, so the requester took it as carried out. The event buffer's register port did the same.
     - medium
     - An access phase with no decode behind it completes with PSLVERR in ``vae_apb`` and in the shared ``vae_apb_completer``, and the Reset section says so.
     - ``top:apb_reset_cut``, ``top:apb_reset_cut_m1_l4``, ``top:apb_reset_cut_m2_l8``, ``evb:apb_reset_cut``, ``evb:apb_reset_cut_m1_e4``, ``unit:cfg``, ``unit:evb_cfg``
