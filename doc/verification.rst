Verification
============

The testbench and the reference model are written from the interface specification alone.
A Python scenario generator writes a stimulus file and an expectation file for each test case.
The SystemVerilog testbench plays the stimulus through bus-functional models of the module links and the APB master, and compares every lane word of every crossing, every register read and the cycle in which each register access completes with the expectation file.
The expected values come from the bit-exact reference model in ``dv/model``.

Stimulus and expectation files
------------------------------

Both files are plain text with one command per line.
Fields are separated by single spaces, numbers are decimal unless written as hexadecimal without a prefix where marked (hex).
Lines starting with ``#`` are comments.
Times are given as testbench crossing k and phase p.
The design samples ``i_bx_strobe`` and ``i_bcr`` into a register, so the testbench drives the strobe of crossing k in phase 8 of crossing k - 1, and the design starts crossing k in the cycle after.
Testbench crossing 0 starts in the cycle after the first strobe the testbench drives.
Link words and APB phases are not delayed, so their times are phases of the design's own crossings for as long as the design stays on the grid.
The testbench counts its own crossings from its own strobe pattern, so its numbering does not restart after a DUT reset.
Commands for the same cycle are applied in file order.
The testbench holds ``i_rst_n`` low from the start of simulation and releases it so that the first cycle with ``i_rst_n`` high is nine cycles before testbench crossing 0 phase 0.
Nothing else is driven before crossing 0, and the scrubber schedule of the model counts from that first cycle.
Those nine cycles are crossing -1, so a command may give k = -1 (a frame sent ahead of crossing 0, or the strobe of crossing 0 itself).
The testbench keeps its crossings at exactly nine cycles.
After the design relocks, its boundaries fall in another phase of the testbench crossings, and the expectation moves the lane checks to that phase with ``G`` lines.

Stimulus commands (``stim.txt``):

.. list-table::
   :header-rows: 1

   * - command
     - meaning
   * - ``P n_modules n_lanes``
     - first line, the parameters the case was generated for
   * - ``F k p m gaps word0 .. word5``
     - send a frame on module m from crossing k phase p; word i goes out i cycles after that plus one idle cycle for every set bit of gaps (decimal) among bits 0 to i; words in hex
   * - ``J k p m word``
     - send one raw link word (hex) on module m at crossing k phase p
   * - ``W k p addr data``
     - APB write, setup phase at crossing k phase p (address and data hex); the testbench waits for PREADY and checks ``o_pslverr`` against the expectation file
   * - ``R k p addr``
     - APB read, setup phase at crossing k phase p
   * - ``B k p``
     - ``i_bcr`` high for one cycle, taken by the design in the cycle after
   * - ``S k p``
     - extra strobe at crossing k phase p (a strobe in phase 8 is the regular one of crossing k + 1)
   * - ``N k``
     - no strobe for crossing k, that is no strobe in phase 8 of crossing k - 1
   * - ``X k p n``
     - ``i_rst_n`` low for n cycles starting at crossing k phase p
   * - ``U k p``
     - flip one bit of one copy of a randomly chosen triplicated register (testbench seed)
   * - ``V k p bank word bit``
     - flip bit ``bit`` of weight word ``word`` of bank ``bank``
   * - ``Q k``
     - end of the case after crossing k

APB operations are issued in file order, one at a time, and an operation whose time has passed starts as soon as the previous one has finished.
The setup phase of an operation is in its own cycle or in the cycle after the previous operation's last access cycle, whichever is later, so two operations given the same time take four cycles.
The model relies on this exact timing, because the boundary at which a swap lands depends on the phase of the ``SWAP_CMD`` setup cycle.

Expectation commands (``expect.txt``):

.. list-table::
   :header-rows: 1

   * - command
     - meaning
   * - ``L k w0 .. w(N_LANES-1)``
     - the lane words (hex) with ``o_lane_strobe`` at the lane phase of testbench crossing k, held until the next boundary
   * - ``Z k``
     - no lane strobe and all lanes zero from the lane phase of crossing k to the next boundary
   * - ``G k p``
     - from crossing k on, the lane phase is p (0 until the first ``G`` line)
   * - ``R k p``
     - the design relocks at crossing k phase p: no lane strobe, the lanes keep the words of the cycle before, and they read zero from the next cycle to the next boundary
   * - ``A i data mask err``
     - the i-th APB operation (counting from 0, writes included) returns ``o_prdata & mask == data`` for a read (hex) and ``o_pslverr == err``
   * - ``E i k p``
     - the last access cycle of the i-th APB operation, the one with ``o_pready`` high, is at crossing k phase p
   * - ``I k level``
     - ``o_irq`` equals level at phase 0 of crossing k
   * - ``D k``
     - lanes and lane strobe are not compared from the lane phase of crossing k to the next boundary (hand-written cases only, with the reason in a comment)
   * - ``K k n``
     - crossing k carries n fixed records of unmasked modules that leave exactly L crossings after their input crossing; the testbench counts them as checked when the ``L`` line of crossing k matches and as off otherwise
   * - ``O k [m]``
     - crossing k is over demand: the sum over threshold-mode modules of min(eligible words, cap) exceeds the pool; the testbench reports pool words used over pool words offered across these crossings as the utilization figure, and when the flooding module m is given, the truncated flags of the other modules in these crossings
   * - ``M k f0 .. f(N_MODULES-1)``
     - optional: from crossing k on, module m has f_m fixed lanes and the pool starts at lane 1 + f0 + ...; written for the first ``L`` line and again whenever the output-side slot map changes
   * - ``T k m bx n sum age cut e0 .. e(n-1)``
     - the last word of a threshold record of module m leaves in crossing k; bx (hex) is the BX of its input crossing, and the entries are in hex; a reference receiver that rebuilds records from the pool words must find exactly these records, in this order
   * - ``C n i0 i1 ..``
     - the values returned by APB operations i0, i1, ... add up to n (used for the SEU counters, whose group the testbench chooses at random)

An ``A`` line with mask 0 checks only ``o_pslverr``.
The generator uses mask 0 or a partial mask for values that a case does not pin, such as the SEU counters of a case with random upsets.
Every crossing has exactly one ``L``, ``Z`` or ``D`` line, except a crossing whose only boundary is a relock, which has its ``R`` line alone.
A boundary of either kind ends the mode of the one before, so a crossing shortened by a relock is held only up to the relock.

The model writes an ``E`` line for every APB operation.
Reads and writes that do not stall complete in their first access cycle, or in the second cycle with ``i_rst_n`` high when the first access cycle is the first.
A write that stalls completes in the first cycle in which no stall rule holds it.
That is the cycle after X for a shadow write that met a pending swap, because the stall lasts through X, and the boundary of X + 2 for a shadow-bank write after a bank swap.
With the timer stopped and a the access cycle of ``SWAP_CMD``, these are cycles a + 4 and a + 5.
A write that returns PSLVERR never stalls, also at a shadow address, and a refused swap holds bank writes only while it is pending and in X.
An access that is still stalled at the first reset edge is dropped and completes in the second cycle with ``i_rst_n`` high, with zero read data.

The testbench fails a case at the first mismatch it reports after 20 mismatches, at a missing lane strobe, at an APB access that does not finish within 64 cycles, or when its cycle watchdog expires.

``make test`` runs every case on its own generator seed with testbench seed 1.
A probe outside ``make ci``, with a driver script that is not kept, ran 60 generated cases (all but ``fixed_latency_100k``, ``bx_wrap`` and the sweep cases, on the generator and RTL of commit 4bc4dee) with seeds 1 to 24 for both the generator and the testbench.
Every run compared clean, except that on start-up seeds 2, 16 and 22 three select-unit assertions fired at the first reset edge, where they sampled power-up tag values.
Those assertions are now disabled in reset, and ``topn``, ``thr_entries`` and ``enc_showers`` pass on those seeds and on 34, 48, 54 and 57.

Testbench
---------

The testbench (``dv/tb``) is built by Verilator with ``N_MODULES`` and ``N_LANES`` from the ``P`` line.
It drives its inputs one time unit after the rising edge and samples the outputs at the falling edge, so ``o_pready`` is seen in the cycle it is asserted.
Idle link and APB cycles carry random data.
Frames of one link may interleave through their gaps, but two words of one link in the same cycle make the case fail.

Beyond the ``L``, ``Z``, ``A``, ``E``, ``I`` and ``C`` lines, every case checks these rules of the specification:

- In every cycle that follows a cycle with ``i_rst_n`` low, up to and including the first cycle with ``i_rst_n`` high, ``o_pready``, ``o_lane_strobe`` and ``o_irq`` are low and the lanes are zero. The first cycle of a reset is not checked, because every output still shows the state from before it.
- The lane words of an ``L`` crossing are held with ``o_lane_strobe`` low until the next boundary, a relock or a reset edge. After a reset edge the lanes must stay zero until the next boundary.
- An APB access that meets no reset completes within 36 cycles of its setup phase.

An APB operation of the stimulus without an ``E`` line is an error in the case files, and the testbench fails the case before it starts.
An ``E`` line is compared only when the setup phase of its operation is where the model puts it, which is the operation's own time or the cycle after the ``E`` cycle of the operation before, whichever is later.
An operation that an earlier one has moved by completing in another cycle is counted on the closing ``NOTE`` line and not compared, so one late access gives one mismatch.

A reference receiver splits the pool of every ``L`` crossing by the per-module word counts of the design's own crossing header and rebuilds the threshold records of each module from bits 31 and 30 of the words.
Every complete record is compared with the next ``T`` line of its module.
A record that stops before its last word is accepted only when the next header 0 of the module has its cut bit set, and is otherwise reported as lost words.
A header 1 that does not follow a header 0, or a payload word outside a record, is reported as a misparsed or duplicated word.
The pool starts after the fixed lanes of the ``M`` line.
Without ``M`` lines the testbench takes the pool start from each ``L`` line instead.
No threshold word is zero, so the last nonzero lane of the line holds its last pool word, and the pool starts W - 1 lanes before it, where W is the number of pool words in the expected header.
A crossing whose pool start is unknown while it carries pool words or an ``O`` line fails the case.

Target figures are printed on lines of their own and fail the case when they miss:

.. list-table::
   :header-rows: 1

   * - line
     - meaning
     - target
   * - ``FIGURE fixed_records n``
     - fixed records of unmasked modules in ``K`` crossings
     -
   * - ``FIGURE fixed_off n``
     - those whose words differ from the ``L`` line (per module with a slot map, per crossing without)
     - 0
   * - ``FIGURE utilization u``
     - pool words sent over pool words offered in the ``O`` crossings, from the design's headers
     - at least 0.95
   * - ``FIGURE other_truncations n``
     - truncated flags of the modules that do not flood, in the ``O`` crossings that name the flooding module (not printed when none does)
     - 0

A ``U`` command flips one bit of one copy of ``copy_r`` in a ``vae_tmr_reg`` instance at the falling edge of the clock.
A hook module is placed into every ``vae_tmr_reg`` with ``bind`` and reaches ``copy_r`` through an upward reference, so the design carries no test port.
Verilator accepts this second writer of a variable that an ``always_ff`` drives, while a strict tool such as slang rejects it, so the testbench builds with Verilator only.
Each hook registers itself with the testbench package at time zero, and the testbench picks the instance, copy and bit from its seed.
A ``V`` command inverts one bit of a weight word at the falling edge, in ``u_cfg.u_wbank.g_bank[bank].g_dense[k].u_words.mem_r[i]`` for word 48k + i below 144 and in ``u_cfg.u_wbank.g_bank[bank].u_set.u_words.mem_r[i]`` for word 144 + i.

``python3 dv/run_tests.py`` builds the testbench once per parameter pair in the build folder (``--build``, default ``build/tb`` in the project root), generates every case and runs it with ``+verilator+rand+reset+2``.
It also runs the hand-written cases in ``dv/tests/cases``.
It prints one line per case and closes with ``N passed, N failed``.
A failing case that is listed in the known issues is reported as a known failure and does not fail the run.
The options are ``--jobs``, ``--filter`` (a regular expression on case names), ``--seed`` and ``--coverage``.

Generating a case
-----------------

``python3 dv/model/gen_case.py --list`` prints one line per case with its name, ``N_MODULES`` and ``N_LANES``.
``python3 dv/model/gen_case.py NAME --seed S --out DIR`` writes ``DIR/stim.txt`` and ``DIR/expect.txt``, and every case has a fixed default seed.
The generator prints the number of fixed records checked and, for flood cases, the utilization the model expects.

A flood case names its flooding module on every ``O`` line.
The generator stops when the model expects a truncated flag on any other module in those crossings, because the target for that figure is zero.
Some cases also check a property of their own expectation before it is written (the share of pool words that deficit round robin gives each module, for example) and print the result.

The model refuses stimulus that the testbench cannot play, such as two words on one link in the same cycle.

Timing cases
------------

The model takes ``i_bx_strobe`` and ``i_bcr`` one cycle after the pin and never from a cycle with ``i_rst_n`` low.
In the first cycle of a reset it runs one ordinary cycle, so an APB access phase there completes with the data from before, and then it clears its state.
APB setup phases are taken in every cycle, reset cycles included, while an access phase completes only in a cycle that follows a cycle with ``i_rst_n`` high.
An access set up in a cycle with ``i_rst_n`` low is not decoded, so it completes in the second cycle with ``i_rst_n`` high with zero read data, PSLVERR and no effect, and so does an access that is still stalled at the first reset edge.
A read takes its data from the state of its setup cycle, so the read that ``first_strobe`` sets up in the cycle of the first strobe on the pin expects ``STATUS`` bit 12 (timer running) low.
``o_irq`` is compared with the interrupt state of the cycle before.
Encoder reads, scrubber steps and the ``WERR_CORR``, ``WERR_UNCORR`` and ``SCRUB_PASS`` counts are kept as events at their own cycles, so a flip is seen only by the reads that follow it and every case compares ``WERR_CORR`` and ``SCRUB_PASS`` in full.
A count in cycle n is seen by a read set up in cycle n + 1 or later.
While the timer is stopped, the model counts every cycle as a boundary for the swap rules (the pending, busy and bank-write hold counts and the output-side switch) and for nothing else.

These cases check the timing rules directly:

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
   * - ``first_strobe``
     - accesses in the first strobe cycle and in crossing 0 phase 0, a reset that ends on a strobe, a strobe and a BCR in the last reset cycle, and a strobe in the first cycle after a reset off the grid, which the regular strobes then relock
   * - ``relock``
     - encoder, top-N and threshold traffic while the strobe moves to phase 3 for good
   * - ``bcr_strobe``
     - a BCR one cycle before, in and one cycle after the strobe on the pins
   * - ``apb_after_reset``
     - setup phases in the first cycle after the initial reset, a mid-traffic reset, a one-cycle reset and two resets one cycle apart, access phases in the first cycle of a reset, and setup phases in a held reset cycle, in the last and in the first reset cycle and in a one-cycle reset, each followed by reads that show the access had no effect
   * - ``relock_threshold``
     - two threshold modules over demand and one encoder module, with the strobe in phase 3 for three strobes and later in phase 5 for fifteen, so four flushes meet queued records
   * - ``stall_bank_hold``
     - bank swaps with the timer running, each followed by a bank write whose first access cycle is the cycle after the ``SWAP_CMD`` access cycle, the last pending cycle, X, the last cycle of the hold, the boundary of X + 2 or the cycle after it, with reads and settings writes inside the hold and a bank write after a settings-only swap. Then bank swaps while the timer is stopped, and with the first strobe one to six cycles after the access cycle.
   * - ``status_bit_cycles``
     - reads of ``STATUS``, ``IRQ_STATUS`` and the ``BX_MISMATCH``, ``CRC_ERR`` and ``LOCK_LOSS`` counters in the cycle before and the first cycle of 375 changes on every module, with ``DELAY`` 0 and 2: BX mismatches with ``MISMATCH_COUNT`` 1 and 0, a good frame after them, a crossing without a frame, a CRC error, a lock loss, a realign, and a ``CTRL.CLEAR`` and a write-1-to-clear in the count cycle
   * - ``relock_check_cut``
     - 320 relocks whose boundary F falls in each cycle from P + 1 to P + 8 of a crossing in which every module carries a wrong BX, with ``MISMATCH_COUNT`` 1, and 2 after a mismatching crossing before, and ``DELAY`` 0 and 2 on module 1, with ``STATUS``, ``IRQ_STATUS`` and ``BX_MISMATCH`` read on both sides of F and of F + 3m + 1
   * - ``relock_deadline_l16``
     - two flooding threshold modules and a top-N module at L 16 and then L 6, with 17 relocks whose boundary falls in each phase of the crossing before an allocation that drops a record at its deadline, so that the flush counts the record instead
   * - ``scrub_fix_clear``
     - ``CTRL.CLEAR`` with its access cycle one cycle before, in and one cycle after the scrub writeback of a single-bit error, with ``SCRUB_FIX`` read after each clear and after the next pass
   * - ``reset_stalled_access``
     - shadow writes stalled by a pending swap and shadow-bank writes stalled by the bank hold, each held through a reset into the cycles after it, and reads held through a reset after a read of a register that is not zero
   * - ``stall_pslverr_shadow``, ``stall_pslverr_shadow_m2``
     - writes that return PSLVERR at shadow addresses in every cycle from the ``SWAP_CMD`` access cycle to X + 2, with and without a bank swap (bank-window words above 162, and module pages past ``N_MODULES`` at N_MODULES 2)
   * - ``stall_refused_bank``
     - shadow-bank writes in each cycle around X to X + 2 of a bank swap that the check refuses
   * - ``output_switch_reads``
     - reads of output-active L, ``QUOTA`` and output ``MODE`` in every phase of crossings X + L_new - 2 to X + L_new, for an L decrease and an increase, with and without a relock in that window
   * - ``discard_relock_16_to_6``, ``discard_relock_8_to_6``, ``discard_relock_topn_16_to_6``, ``discard_relock_topn_8_to_6``, ``discard_relock_to_threshold``
     - L decreases with encoder and top-N records, and with a module that changes to threshold mode in the same swap, with relocks at several crossings from X to X + L_old and ``FIXED_DISCARD`` read on both sides of each count cycle
   * - ``trunc_edge_deadline``, ``trunc_edge_write``, ``trunc_edge_switch``, ``trunc_edge_flush``
     - ``TRUNC`` and ``IRQ_STATUS`` read in the cycle of each counting edge and in the cycle after it, and ``CTRL.CLEAR`` with its access cycle at the edge and one cycle earlier, for deadline drops, drops at write, output-side switches and relock flushes
   * - ``latency_two_swaps``, ``latency_two_swaps_modes``, ``latency_two_swaps_replace``, ``latency_two_swaps_m1_l4``, ``latency_two_swaps_m2_l8``
     - L from 16 to 6 and, as soon as that swap is no longer busy, a second swap to L 12 (to L 8 in the replace case), so the records due in X2 + 6 to X2 + 11 are never replaced. The modes case also changes module 0 to top-N with N = 5 and disables modules 1 and 2 in the decrease. ``FIXED_DISCARD`` is read around every count cycle, and the generator recomputes the bound input crossing of every crossing from X + 6 on and each count cycle from the rules on their own
   * - ``latency_two_swaps_relock``
     - the same two swaps with a relock boundary in phase 4 and phase 8 of the crossing before an unreplaced record is due and in phase 1 of the crossing in which it is due
   * - ``swap_status_in_x``, ``swap_status_in_x_m1_l4``, ``swap_status_in_x_m2_l8``
     - refused swaps with ``SWAP_STATUS``, ``IRQ_STATUS`` and ``SWAP_REFUSED`` read in X - 1, X and X + 1, accepted settings, bank and combined swaps after a refusal with ``SWAP_STATUS``, the active settings and the active bank read in X, and refused swaps while the timer is stopped
   * - ``apb_reset_cut``, ``apb_reset_cut_m1_l4``, ``apb_reset_cut_m2_l8``
     - ``MODE`` writes stalled by a pending swap and cut by a one-cycle reset before and in X, and ``ID`` reads and ``G_LATENCY`` writes set up in the first cycle of one- and two-cycle resets, each followed by reads that show no effect and an ordinary access, with a write cut in X + 1 as the contrast
   * - ``stall_settings_pending``
     - settings swaps with the ``SWAP_CMD`` setup phase in each phase of a crossing, each followed by a write to ``G_LATENCY``, ``G_BCR``, ``G_LINK``, ``MODE``, ``QUOTA`` or ``CAL`` whose first access cycle is the cycle after the access cycle, the last pending cycle, X or X + 1, a bank write after a settings-only swap, and a read, an ``IRQ_ENABLE`` write and a refused ``SWAP_CMD`` while the swap is pending. Then the same while the timer is stopped, and with the first strobe one to five cycles after the access cycle.

The relock cases also check that every frame they send carries the BX the model expects, so the crossings after a relock are compared with real data and not with masked modules.
The ``stall`` cases work out the completion cycle of each probe access from the stall rules on their own, and the generator stops when an ``E`` line of the model differs.

The ``review_t`` cases check the rules that the review of the timer change settled, one case per rule:

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
   * - ``review_t1_swap_stopped``
     - four runs, each after a reset, in which both banks are loaded and settings and bank are swapped while the timer is stopped, with a bank write, a settings write or two ``SWAP_STATUS`` reads right after ``SWAP_CMD``. A second swap follows with its access cycle one, two, three or four cycles before the boundary of crossing 0, and stalled writes after it. The first run also reads ``SCRUB_PASS`` in the cycle of its first count and two cycles later.
   * - ``review_t3_swap_relock``
     - three permanent strobe moves, with the ``SWAP_CMD`` access cycle one, two and three cycles before the relock boundary, each swap changing modes and bank words
   * - ``review_t4_bcr_stopped``
     - a BCR with the first strobe after the initial reset, BCRs while the timer is stopped after a later reset, and a BCR with the first strobe after a third reset
   * - ``review_t5_trunc_edges``
     - threshold records on all three modules meeting relocks whose third strobe is in phase 1, 2, 4, 5 and 7 and in phase 0 of the next crossing, with ``TRUNC`` read after each
   * - ``review_t6_frame_at_relock``
     - a frame whose sixth word arrives in the relock boundary cycle on module 0 and one cycle earlier on module 1, with ``DELAY`` 0
   * - ``review_t7_discard_relock``
     - L going from 10 to 6 with the relock boundary at X, at X + 1 and without a relock, with ``FIXED_DISCARD`` read after each

Each case also checks its own expectation before it is written, for example that the swaps land on the boundaries the rule gives and that every relock adds the truncations the queue edge gives.

Open cases of the specification
-------------------------------

The cases that the specification first left open are settled in its Details section, and the model follows them.

A relock flush counts every record that has not fully reached the lanes.
The words allocated for the crossing that the relock removes never appear, so the records they belong to are counted as well, the ones that this allocation would have finished included.
Record c of module m joins the queue at the end of cycle P + 3m + 11, with P the boundary of c, and a relock boundary F counts it only when that edge comes before F.
When the record was dropped at write and F comes first, the model takes the drop back with its count, flag and interrupt bit.
The model counts each fixed record that an L decrease discards in cycle P + 3m + 16 of the input crossing whose record of the same module takes its place, or in phase 8 of crossing d - 1 when no record does, where d is its due crossing, and a relock flush drops the counts whose cycle is F or later.
A count that lands in the cycle of a ``CTRL.CLEAR`` write is lost with the clear.

Test plan cover points
----------------------

The cover points of the test plan sit in ``dv/tb/vae_tb_cover.sv``, which is bound into the top level.
``make coverage`` sums their hits over every top-level case and fails when one is never hit, unless the known-issues list names it.

.. list-table::
   :header-rows: 1

   * - group
     - cover points
   * - links and timer
     - strobe error, relock flush, CRC error, lock loss, BX mismatch, misaligned status
   * - selection and threshold records
     - top-N with N = 12 and N = 1, a threshold beat with 16 entries and one with none, a truncation, truncations of two modules in one crossing
   * - swaps and weights
     - refused swap, fixed discard, scrub writeback, scrub pass, double-bit error found by the scrubber, encoder record with a corrected and with an uncorrectable weight error
   * - register port and upsets
     - stalled APB access, PSLVERR, an access held from a reset cycle into its PSLVERR completion, interrupt, SEU in the global group and in a module group

Gate-level checks
-----------------

``make gate`` simulates the netlist that ``make synth`` writes (``1_2_yosys.v``), or the netlist given as ``GATE_NETLIST``, with the ASAP7 RVT cell models of the installed flow (``$FLOW_HOME/platforms/asap7/verilog/stdcell``: the AO, OA, SIMPLE, INVBUF and SEQ RVT files and ``empty.v``).
The models are read where the flow keeps them and are never copied into the project.
``dv/gate/run_gate.py`` copies the netlist into the build folder with its top module renamed to ``vae_gate_netlist``, and ``dv/gate/vae_gate_top.sv`` places a parameterized ``vae_top`` around it, so the testbenches connect to the netlist as they do to the RTL.
``N_MODULES`` and ``N_LANES`` are read from the widths of ``i_mod_valid`` and ``o_lane_data``.
The script fails when a tool, a cell model or the netlist is missing, and prints one line per check in the same form as the other runners.

.. list-table::
   :header-rows: 1

   * - id
     - simulator
     - check
   * - ``gate:reset_held``
     - Icarus Verilog
     - reset from X, every other input held low
   * - ``gate:reset_random``
     - Icarus Verilog
     - reset from X, inputs random during reset
   * - ``gate:case_topn``
     - Icarus Verilog
     - the ``topn`` top-level case against the reference model, every flop started at 0 or 1
   * - ``gate:case_topn_x``
     - Icarus Verilog
     - the same case with every flop started at X

Reset from X
~~~~~~~~~~~~

Icarus starts every net and flop of the netlist at X, and ``dv/gate/vae_gate_reset_tb.sv`` gives no initial values.
The testbench holds ``i_rst_n`` low for 4 cycles from the start of simulation and checks the 200 cycles after that, sampling the outputs at the falling edge:

- From the cycle after the first reset edge until ``i_rst_n`` rises, the lanes are zero and ``o_lane_strobe``, ``o_irq`` and ``o_pready`` are low.
- In every cycle after reset, ``o_lane_strobe``, ``o_irq``, ``o_pready`` and ``o_pslverr`` are 0 or 1, and the lanes are zero.
- ``o_pready`` is low in the first cycle with ``i_rst_n`` high.

In the held run every other input stays low.
In the random run every input is random while ``i_rst_n`` is low (seed ``--seed``, default 1).
After reset the strobe, BCR, valid, PSEL and PENABLE inputs stay low, so the timer never starts and the lanes must stay zero, while the link data, PADDR, PWDATA and PWRITE keep changing.
``o_prdata`` is not checked because APB gives it a meaning only in the access cycle of a read, and the log notes the cycles in which it has unknown bits.

Icarus prints ``sorry: ifnone with an edge-sensitive path is not supported`` for the specify blocks of some sequential cells.
The simulation runs without delays, so these lines do not affect the result.

Top-level case
~~~~~~~~~~~~~~

The ``topn`` case runs a top-N module beside an encoder module and a threshold module, then widens N from 2 to 12, so the encoder, top-N and threshold paths all carry records in the same crossings.
It is 240 crossings (2,177 cycles), and the longest part is the load of the 163 weight words over APB.
``dv/gate/vae_gate_case_tb.sv`` plays the ``stim.txt`` of the case and compares against the ``expect.txt`` that ``dv/model/gen_case.py`` writes, with the same timing as the RTL testbench of ``dv/tb``, which Icarus cannot compile because it uses unpacked structures and associative arrays.
It checks in every cycle:

- every lane word and ``o_lane_strobe`` at each lane boundary, the held words between boundaries, zero lanes after a reset or relock, and ``o_irq`` where the case gives a level,
- every APB result (PRDATA under its mask, PSLVERR, the 36-cycle access bound, the completion cycle of its ``E`` line) and the sums of reads,
- that ``o_lane_strobe``, ``o_irq`` and ``o_pready`` are 0 or 1 from the end of the initial reset.

The T, K, O and M lines of ``expect.txt`` carry records, slot maps and flood figures that the RTL testbench parses back from the lane words.
Every lane word is already compared here, so these lines are only checked for their form.
The script refuses a case with ``U`` or ``V`` commands, which need the bind files of the RTL testbench, and a case generated for other parameters than the netlist.
We validated the testbench by running it with Verilator around the RTL, where it passes the 37 cases for N_MODULES 3 and N_LANES 7 that have no ``U`` or ``V`` commands, and by changing a lane word, a read value and an interrupt level in ``expect.txt``, each of which it reports.
The ``E`` line check was added later. With Verilator around the RTL it passes ``topn`` with every ``E`` line compared, and on the netlist of ``make synth`` it compared all 211 completion cycles of ``topn``.
It has also been compiled with Icarus against stand-ins with the ports of ``vae_top`` and run there on the ``smoke`` case with its lane checks off, where it reports a changed ``E`` line and a missing one.

The case runs on two copies of the netlist.
For ``gate:case_topn`` ``run_gate.py`` swaps every ``DFFHQx4`` flop for a wrapper from ``dv/gate/vae_gate_powerup.sv``, which keeps the ASAP7 flop model and loads 0 or 1 (drawn from ``--seed``) at the first clock edge, as the RTL testbench starts its flops at random values.
A sequential cell of another type stops this check, because it would start at X.
``gate:case_topn_x`` runs the unchanged netlist, where every flop starts at X.

On the full default netlist (731,406 and 738,891 cells in the two netlists run so far) each Icarus build takes about 1.5 minutes and 7.5 GB (8.4 GB with the wrappers), each reset run about 2.5 minutes and 2.7 GB, and the case about 22 to 28 minutes and 3.5 GB, at 1.3 to 1.6 cycles per second on the shared machine (``make gate``, 26 minutes in all).
The builds run one at a time, and at most two builds or simulations run at once (``--jobs``).
Both reset runs pass on both netlists, and ``o_prdata`` has unknown bits in every checked cycle while no access is made.
``gate:case_topn_x`` fails because one bit of the timer's BX register never leaves X in simulation, as its item in the known issues describes.
