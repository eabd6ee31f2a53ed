Event buffer verification
=========================

Case files
----------

The top-level cases of the event buffer use the file conventions of the concentrator (Veronica-AE verification, section Stimulus and expectation files).
Times are testbench crossing k and phase p, the strobe of crossing k is driven in phase 8 of crossing k - 1, and the first cycle with ``i_rst_n`` high is nine cycles before crossing 0 phase 0.
APB operations are issued in file order, one at a time, with the setup rule of the concentrator.
Each case is a folder with ``stim.txt`` and ``expect.txt``.

``python dv/model/gen_evb_case.py NAME --seed S --out DIR`` writes a generated case from the reference model in ``dv/model/evb_model.py``, and every case has a fixed default seed.
``--list`` prints one line per case with its name, ``N_MODULES`` and ``EVENTS``.
The generator prints the number of packets, accepted and missed events, cut copies, events before the start and L1A errors, and for cases with ``G`` lines the utilization the model expects.

Stimulus
~~~~~~~~

The commands ``P``, ``F``, ``J``, ``W``, ``R``, ``B``, ``S``, ``N``, ``X``, ``U`` and ``Q`` mean what they mean for the concentrator, except that ``P`` gives ``N_MODULES`` and ``EVENTS``.

.. list-table::
   :header-rows: 1

   * - command
     - meaning
   * - ``T k p``
     - ``i_l1a`` high for one cycle at crossing k phase p
   * - ``Y k p percent seed``
     - from crossing k phase p, ``i_ro_ready`` follows a xorshift generator (see below); percent 0 is always high, 100 always low, and a later line replaces the generator
   * - ``V k p R j addr bit``
     - flip bit ``bit`` of ring macro j word ``addr`` at crossing k phase p
   * - ``V k p S j addr bit``
     - the same for store word j of the row at ``addr``, bit 0 to 38 of its codeword
   * - ``M seed``
     - before the first clock edge, fill every ring and store word with random 39-bit values from the testbench's own generator

The generator starts at x = seed (0 acts as 1).
In every cycle from the ``Y`` cycle on it first steps x ^= x << 13, x ^= x >> 17, x ^= x << 5 modulo 2^32, and then drives ready low when x mod 100 < percent.

Expectation
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - command
     - meaning
   * - ``K i f w0 .. wn``
     - the i-th packet on the stream; f = 1 complete with a matching CRC-32 trailer, f = 0 complete with a failing CRC (a store word sent as zero), f = 2 cut by a design reset, only these words and no ``o_ro_last``
   * - ``O i k p``
     - the first cycle with ``o_ro_valid`` high for packet i
   * - ``A i data mask err``, ``E i k p``
     - APB result and completion cycle, one pair for every operation
   * - ``I k level``, ``H k level``
     - ``o_irq`` and ``o_busy`` at phase 0 of crossing k
   * - ``L k p level``
     - ``o_irq`` is level from crossing k phase p up to the next ``L`` line, in file order and in increasing cycles
   * - ``G k p n``
     - a window of n cycles in which a stored packet is not yet completely sent; the testbench fails the case when the share of ready cycles with a valid word over all windows is below 95.0%
   * - ``Z n``
     - the number of packets seen
   * - ``C n i0 i1 ..``
     - the reads of operations i0, i1, ... add up to n

The ``L`` line of the event buffer gives interrupt levels and is unrelated to the lane line of the concentrator.
The receiver also checks on every packet the length field, ``o_ro_last``, the CRC-32 against f, the event number sequence with the miss field, the hold rule under backpressure and the outputs after reset.

Model conventions
~~~~~~~~~~~~~~~~~

The model runs every cycle, because misses under backpressure depend on the exact cycle of each store read.
An event counted in cycle n, such as ``L1A`` in cycle s or ``RING_CORR`` in P1 + 10, is applied after the APB access of cycle n, so a read set up in n + 1 sees it and a ``CTRL.CLEAR`` in cycle n loses it.

``o_irq`` is modelled as a flop of ``|(IRQ_STATUS & IRQ_ENABLE)``, so in cycle n it shows the bits held in cycle n - 1, and it is low in the cycle after every reset edge.
A bit set or cleared in cycle n is therefore seen on ``o_irq`` from cycle n + 2.
The model writes an ``L`` line for the first cycle with ``i_rst_n`` high and one for every cycle in which the level changes, for every generated case.

We still write an ``I`` line only where the interrupt level is the same in the cycle before phase 0, in phase 0 and in the cycle after.
These lines pass with one or two cycles of delay, and the ``L`` lines pin the cycle.

RAM words that the testbench leaves unknown (``M`` or the random start) and words written in the first cycle of a reset are unknown to the model.
The model stops with an error when a packet needs one, so every case reads only rows written since the start.
The checks of a row whose write a relock cut read only its word 11, which holds the cut mark, so such a relock may fall in the first 512 crossings after an ``M`` fill.
For ``relock_first_pass`` and ``reset_stale_row`` the generator finds the cut rows from a timer pass and stops when a module row or BX word read from a cut row is neither stale nor BX bad in the model, or when a copy that starts at such a relock is not cut.

A relock boundary ends its crossing as any boundary does, so the model writes the frame stored in that crossing into its row and the generator keeps every such frame.
A frame whose sixth word arrives in the relock boundary cycle belongs to the new crossing.
The model stops with an error when a relock boundary comes less than 19 cycles after the start or the relock boundary before it, which the timer rules never allow.

The model takes every ``T`` line of one cycle as one pulse on the pin, as the testbench does, and the generator writes at most one ``T`` line per cycle.

A ``U`` line is an upset in its cycle, which counts and sets ``IRQ_STATUS.SEU`` in that cycle.
The testbench picks the register, so the model knows only the sum over the SEU counters, and a ``C`` line gets the sum of the upsets counted before the setup phases of its reads.
The model stops with an error when an upset counts between the setup phases of the reads of one ``C`` line, and when one cycle has two ``U`` lines, because they count once or twice as the testbench puts them in one group or in two.

The cases write their frame streams past both ends of the case.
The generator then leaves out every frame that starts before the first cycle with ``i_rst_n`` high or ends after the ``Q`` crossing, because the testbench rejects such lines.
Any other command outside the case stops the generator with an error.

A packet still on the stream at the end of a case is an error in the case, and the generator stops.

Cases
-----

.. list-table::
   :header-rows: 1

   * - case
     - parameters
     - checks
   * - ``basic``, ``basic_m1``, ``basic_m2``, ``basic_e4``
     - 3/32, 1/32, 2/32, 3/4
     - raw and zero-suppressed modules with random thresholds and a delay of 2, L1As in single crossings and in a run of twenty, before-start events, counters at the end; the ``EVENTS`` 4 variant misses events
   * - ``l1a_flood``
     - 3/32
     - an L1A in every crossing while ready is low, until the store is full and beyond, ``BUSY_LEVEL`` 20 with ``o_busy`` at every crossing, misses and the miss field, then the drain with ``G`` windows
   * - ``start_l8``, ``start_l500``
     - 3/32
     - ``M`` fill, ``L1_LATENCY`` applied while the timer is stopped, L1As in the first crossings after the start and around S = L, delays 0, 3 and 6 for stale rows, a reset and the same again after the restart
   * - ``delays``
     - 3/32
     - module delays 0, 6 and 3, then 6, 0 and 1 after an APPLY
   * - ``frame_phases``
     - 3/32
     - link frames whose sixth word arrives in each phase 0 to 8 on each module, some with gaps
   * - ``packet_sizes``
     - 3/32
     - every cell above threshold, no cell above, random codes, twelve combinations of modes with random thresholds, and one 45-word packet on an idle store whose first word must be on the port 37 cycles after its sampled L1A (P1 + 23 + R)
   * - ``apply_traffic``
     - 3/32
     - mode and threshold changes under traffic with APPLY in each phase, a second APPLY while pending, a stalled shadow write, and L1As in the crossings around the apply boundary
   * - ``relock_cuts``
     - 3/32
     - relock boundaries at P1 + 1 to P1 + 8 of a copy and so also at P + 1 to P + 3 of ring row writes, with later L1As that read the cut rows and their BX words
   * - ``relock_first_pass``
     - 3/32
     - ``M`` fill and the relocks of ``relock_cuts`` within the first 300 crossings, so six row writes over unknown RAM are cut (three by the relock and three by the regular strobes' relock three crossings later), with L1As whose row X or module row (delays 0, 6 and 2) is a cut row and one L1A sampled in each cut crossing
   * - ``reset_stale_row``
     - 3/32
     - frames into rows 0 to 478, a reset, and in the new run relocks at P + 1, P + 2 and P + 3 of the writes of rows 150, 290 and 430, which hold the same tag from the run before the reset. The L1As whose row X or module row (delays 0, 6 and 3) is such a row must give BX bad or stale, and the L1A sampled in each cut crossing a header-only packet with the relock flag
   * - ``ram_errors``
     - 3/32
     - single and double-bit errors in ring words (data, check bits, word 10 and the tag word), in the BX word of row X, and in stored header, length, code and trailer words held back by a stall
   * - ``link_bx``
     - 3/32
     - CRC errors and a lock loss on module 1, wrong frame BX on module 2, with ``STATUS``, ``IRQ_STATUS`` and write-1-to-clear reads
   * - ``l1a_errors``
     - 3/32
     - L1As while the timer is stopped, the first L1A sampled in crossing 0, and two L1As in one crossing
   * - ``reset_mid_packet``
     - 3/32
     - a reset while a packet is on the stream, and an APB read and an L1A in the first cycle with ``i_rst_n`` high
   * - ``long_stall``
     - 3/32
     - ready low for 205 crossings with L1As, ``BUSY_LEVEL`` 16 and ``o_busy`` every five crossings
   * - ``upsets``
     - 3/32
     - 3,000 crossings with one ``U`` per crossing and one single-bit RAM error every 64 crossings, alternating between ring and store, with the SEU counters summed by a ``C`` line
   * - ``registers``, ``registers_m2_e8``
     - 3/32, 2/8
     - reset values, PSLVERR for every class, field ranges and unused bits, APPLY rules, counters, ``CTRL.CLEAR``, realign and write-1-to-clear
   * - ``apb_reset_cut``, ``apb_reset_cut_m1_e4``
     - 3/32, 1/4
     - shadow writes stalled behind a pending ``APPLY`` and cut by a reset before X, in X and over two cycles, and reads and writes set up in a reset cycle and held through one-, two- and three-cycle resets, each completing with PSLVERR and followed by reads that show no effect and an ordinary access, with an access phase in the first reset cycle as the contrast
   * - ``link_modules``
     - 3/32
     - CRC errors and a lock loss on modules 0 and 2, each followed by ``STATUS``, ``IRQ_STATUS``, the module's ``CRC_ERR`` and ``LOCK_LOSS`` and a write-1-to-clear
   * - ``link_counts``
     - 3/32
     - ``LOCK_COUNT`` and ``UNLOCK_COUNT`` 0 (one bad frame loses lock and one good frame locks again), then 15 and 15 with runs of 14 and 15 bad frames, 15 good frames after a lock loss and after a realign, and ``STATUS`` inside the runs
   * - ``miss_saturated``
     - 3/32
     - ready low for 332 crossings with an L1A in every crossing, so more than 255 events in a row are missed and the first accepted event after the release has a miss field of 255, with ``MISS`` read during the stall
   * - ``bx_wrap``
     - 3/32
     - 3,704 crossings without a BCR and few L1As, most of them with X next to the wrap of the BX from 3563 to 0, delays 0, 3 and 6, and module 1 swapping the frame BX of the crossings on both sides of the wrap
   * - ``register_edges_m1``, ``register_edges_m2``, ``register_edges_m3``
     - 1/32, 2/32, 3/32
     - reads and writes of the pages of missing modules up to 0xF00 (page 3 at every register offset and at 0x70 and 0x74), of every unmapped word of the existing pages and of the global space, addresses with bits 1:0 set, error writes that complete at once while an apply is pending, and every register read back afterwards
   * - ``irq_apply_edges``, ``irq_apply_edges_m1_e4``
     - 3/32, 1/4
     - every active setting (the four active global settings and each module's active ``MODE`` and ``THRESHOLD`` words) read in a setup phase in X - 1, X and X + 1 of its own applies, then ``o_irq`` raised by an L1A error and a strobe error, lowered by a write-1-to-clear, kept high by a strobe error in the access cycle of its clear, masked and unmasked by ``IRQ_ENABLE`` writes and lowered by a reset. The generator stops when the model's apply cycles, read values or ``o_irq`` edges differ from the ones it derives from the rules
   * - ``long_100k``
     - 3/32
     - 100,000 crossings with L1As at 1 in 40 on average and bursts past the store depth, random backpressure with long stalls, a BCR, a link loss, a realign, a relock and an ``L1_LATENCY`` change, with ``G`` windows; about a minute to generate
   * - ``stress_mix_a``, ``stress_mix_b``, ``stress_mix_c``
     - 3/32
     - constrained-random runs of 4,000, 4,000 and 6,000 crossings: L1As at 1 in 4 on average with bursts past the store depth and some second L1As in a crossing, backpressure with random shares, stalls of up to 150 crossings and ready toggling every one or two cycles, applies of modes, thresholds, delays, ``L1_LATENCY``, ``BUSY_LEVEL`` and link counts under traffic, BCRs with a random ``BCR_DELAY``, single strobe errors, two relocks in phase 3 or 4 (which cut no row write), runs of bad CRCs, realigns, ``CTRL.CLEAR``, write-1-to-clear and reads of every counter, status and active setting at random times; ``stress_mix_b`` has a reset in the middle
   * - ``stress_mix_m1_e4``, ``stress_mix_m2_e8``, ``stress_mix_m3_e8``, ``stress_mix_m3_e16``
     - 1/4, 2/8, 3/8, 3/16
     - the same on the smaller builds, with a reset in ``stress_mix_m1_e4`` and ``stress_mix_m3_e8``
   * - ``stress_ready_toggle``
     - 3/32
     - ready low and high for one and one, two and one, one and two, then two and two cycles for 540 crossings, with an L1A every two crossings and more on phase 8
   * - ``stress_busy_e4``, ``stress_busy_e32``
     - 3/4, 3/32
     - ``BUSY_LEVEL`` 0, ``EVENTS``, 1, ``EVENTS`` - 1, half and 0 again, each applied in another phase while bursts fill the store under stalls, with ``o_busy`` at every crossing, ``STATUS`` every three crossings and the refused levels ``EVENTS`` + 1 and 0x3F
   * - ``stress_apply_queue``
     - 3/32
     - a second ``APPLY`` in each of the eleven cycles after a first one (so one lands in cycle X), with shadow writes, reads and a third ``APPLY`` queued behind the stalls, ``L1_LATENCY`` changes to 300, 8, 500, 40 and 9 under an L1A in every crossing, ``APPLY`` accesses next to relock boundaries, and an ``APPLY`` in the first cycle after a reset while the timer is stopped
   * - ``stress_bcr``
     - 3/32
     - a BCR with the first strobe, then BCRs in every phase with every ``BCR_DELAY`` from 0 to 15, several in flight at once, and frame BX values that follow the BCRs for delays 0, 3 and 6
   * - ``stress_strobes``
     - 3/32
     - a strobe error in each phase 0 to 7, two in one crossing, three in one phase with good strobes between them, two runs of two without a good strobe between, relocks in phases 3 and 4 with an L1A in every crossing around them, and a relock with a BCR in its short crossing and a realign after it
   * - ``stress_error_counts_m1_e4``
     - 1/4
     - a strobe error in phases 0 to 7 and an L1A on the pin in every cycle for 8,590 crossings with every module off, so ``L1A_ERR`` and ``STROBE_ERR`` saturate at 0xFFFF, and a ``CTRL.CLEAR`` in a cycle with a strobe error and an L1A error
   * - ``stress_crossing_wrap``
     - 3/32
     - 66,636 crossings with a stall and an L1A in every crossing until ``MISS`` and ``L1A`` saturate, L1As whose crossing and X wrap from 65535 to 0 at ``L1_LATENCY`` 8, and whose X alone wraps at 500, delays 0, 3 and 6; about 10 s to generate
   * - ``fault_mix_a``, ``fault_mix_b``, ``fault_mix_c``
     - 3/32
     - constrained-random runs of 3,000, 3,000 and 4,000 crossings: relocks with their strobes in any phase 0 to 7 (so boundaries cut row writes and copies, and copies start at a relock that cuts a row write), an L1A in every crossing around each relock boundary, L1As that read the cut rows, L1As at 1 in 4 with bursts past the store depth, backpressure with stalls and ready toggling, applies of modes, delays, thresholds, ``BUSY_LEVEL`` and link counts (some next to a relock), realigns, write-1-to-clear, random reads, a ``U`` line in about half the cycles around every relock, apply and reset, single and double-bit errors in ring words (the tag word and the cut-marked tag word included) read by a later copy and in stored words between their write and their read, placed from model passes, and ``C`` lines on the SEU counters; ``fault_mix_b`` has an ``M`` fill and two resets, ``fault_mix_c`` one reset, and every reset is released so that the timer starts in the first cycle high
   * - ``fault_mix_m1_e4``, ``fault_mix_m2_e4``
     - 1/4, 2/4
     - the same with one reset, ``fault_mix_m2_e4`` with an ``M`` fill
   * - ``relock_windows``
     - 3/32
     - 48 relocks, six with their strobes in each phase 0 to 7, an L1A in every crossing from three before each relock boundary to three after it (a quarter of them with a second L1A), in turn the last cycle of the crossing that the relock ends and the first cycle after it, and L1As whose row X or module row is a cut row, with the generator check of ``relock_first_pass``
   * - ``reset_phases``, ``reset_phases_m1_e4``
     - 3/32, 1/4
     - 51 resets, each at P1 + 0 to P1 + 32 of a copy (so in each cycle of a row write, the ring reads, the counting, the store writes and the readout) or at F + 0 to F + 5 of a relock that cuts a row write in P + 1, P + 2 or P + 3 (so before, in and after the cycle of the cut mark), released in phase 8 or with a strobe in a random first cycle high, settings written in the first cycle high, and an L1A in each of crossings 9 to 21 of every run
   * - ``upset_windows``
     - 3/32
     - a ``U`` line in every cycle around sixteen relocks (two in each phase), an ``APPLY`` next to each of their boundaries and sixteen more between them, and nine resets in the phases 0 to 8, released in phase 8 or with a strobe in a random first cycle high and followed by settings in that cycle, with the SEU counters summed by a ``C`` line before every reset and at the end
   * - ``ram_cut_marks``
     - 3/32
     - relocks that cut the row writes in P + 1 to P + 3, L1As that read the cut rows, and single and double-bit errors in word 11 of the cut rows and of the rows three crossings later (tag, cut mark, check and BX bits) before their copies read them, then errors in stored words held back by a stall
   * - ``relock_frames``
     - 3/32
     - 24 relocks, three with their strobes in each phase 0 to 7, so the crossings that they and the regular strobes' relocks end last 1 to 8 cycles. In every such crossing each module has a frame whose sixth word arrives in turn in each cycle of the crossing or in the relock boundary, with frames in the crossings before and after, and L1As read these rows through delays 0, 3 and 6 and also read the cut rows. The generator stops when a frame of such a crossing is not in the packet that reads its row, when a frame of a relock boundary is in the row before or when some crossing length and phase has no frame read with cell data, and it runs the cut-row check of ``relock_first_pass``
   * - ``relock_spacing``
     - 3/32
     - twelve pairs of relocks. The first of a pair has its strobes in phase 0, 1 or 2, so its boundary F cuts a row write, and the second has its strobes in the same phase of the crossings that begin at F, so it comes at F + 19 (the smallest spacing), F + 20 or F + 21 and cuts the row write of its crossing as well. Its first strobe is where a count that kept the first relock's strobes would relock at once. An L1A in every crossing from two before each relock boundary to two after it, L1As that read the cut rows, one that starts at each cutting relock, and the cut-row check of ``relock_first_pass``. The generator stops when a pair is not where it was placed, when a cut mark is missing or when the closest relock boundaries are not 19 cycles apart
   * - ``upset_irq``
     - 3/32
     - 50 upsets with ``IRQ_ENABLE.SEU`` set and ``IRQ_STATUS`` read in setup phases two and one cycles before, in and one to three cycles after the upset's cycle, the SEU counters summed by ``C`` lines whose reads end in that cycle or the one before and start in the cycle after or the one after that, write-1-to-clear and ``CTRL.CLEAR`` with their access cycles before, in and after an upset's cycle, upsets one and two cycles apart, and upsets next to a write-1-to-clear that leave ``o_irq`` high for one cycle or low for one or two. The generator stops when a read, a sum or an ``o_irq`` edge of the model differs from the one it derives from the rule
   * - ``before_start_pairs``, ``before_start_pairs_m1_e4``, ``before_start_pairs_m2_e8``
     - 3/32, 1/4, 2/8
     - sixteen pairs of a copy before the start and a copy that a relock starts 1 to 8 cycles after it, with random codes in zero-suppressed mode and ready 30% low. An ``APPLY`` at the first copy's boundary changes every threshold and in most pairs lowers ``L1_LATENCY`` from 500 to 12, so the second copy reads the ring with the thresholds loaded for the first one while the other threshold slot holds older ones. The generator stops when a gap of 1 to 3 cycles has no cut second copy, or a gap of 4 to 8 no second copy with cell data
   * - ``first_word_relock``
     - 3/32
     - on an idle store with ready high, a one-row packet followed by a copy that a relock starts 1, 2, 3 or 4 cycles later, once before the start and four times after it. The generator stops unless the first packet's header word is on the port in P1 + 25 after a relock in P1 + 1 and in P1 + 24 otherwise

Test plan cover points
----------------------

``dv/tb_evb/vae_evb_tb_cover.sv`` holds the test plan of the event buffer as 46 cover points, taken at the ports of the design and from the pins the testbench drives, never from inside the RTL.
It decodes the headers of packets whose trailer is their CRC-32.
``make coverage`` fails when one of them is never hit over the cases, unless the known-issues list names it as ``cover:NAME``.

.. list-table::
   :header-rows: 1

   * - group
     - points
   * - packets
     - the 45-word packet, a header-only packet with the relock flag alone, a packet before the start, the BX-bad flag, a packet whose CRC check fails, a miss field above 0 and at 255
   * - modes and subpacket flags
     - each mode (off, raw, zero-suppressed), a zero-suppressed subpacket with every cell kept and with none kept, and each of the five subpacket flags
   * - stream and backpressure
     - back-to-back packets, a stall with valid high, a stall on a last word, three words taken in consecutive cycles after a stall (the skid register), ``o_busy`` high under a stall, low under a stall and falling
   * - trigger
     - an L1A while the timer is stopped, and a nonzero ``L1A_ERR`` count read
   * - register port
     - PSLVERR, a write that stalls behind a pending apply, and an access held from a reset cycle into its PSLVERR completion
   * - interrupt bits read
     - every bit of ``IRQ_STATUS`` read as set (lock loss, CRC error and BX mismatch for each module), and ``o_irq`` high
   * - reset
     - a reset with a packet on the stream

Testbench
---------

The testbench (``dv/tb_evb``) plays one case against ``vae_evb_top`` and is built by Verilator with ``N_MODULES`` and ``EVENTS`` from the ``P`` line.
It reuses the concentrator's link and APB bus-functional models, its upset hook and its package from ``dv/tb`` unchanged, so links, APB timing and ``U`` behave as in the concentrator's testbench.
Inputs change one time unit after the rising edge and outputs are sampled at the falling edge.
Idle link and APB cycles carry random data.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``vae_evb_tb.sv``
     - top level, case reader, strobe, BCR and reset pattern, APB, level, window and reset checks, verdict
   * - ``vae_evb_tb_pkg.sv``
     - schedules, expected packets, receiver figures, CRC-32, the generators and the mismatch count
   * - ``vae_evb_trigger_bfm.sv``
     - drives ``i_l1a`` from the ``T`` lines and ``i_ro_ready`` from the ``Y`` lines
   * - ``vae_evb_rx.sv``
     - the receiver on ``o_ro_data``, ``o_ro_valid`` and ``o_ro_last``
   * - ``vae_evb_tb_ram.sv``
     - ``M`` fill and ``V`` flips in the ring and store macros

Receiver
~~~~~~~~

A word is taken in every cycle with ``o_ro_valid`` and ``i_ro_ready`` high, reset cycles included.
A packet ends at a taken word with ``o_ro_last``, or as a cut packet (f = 2) in the first cycle with ``i_rst_n`` low while some of its words have been taken.
A packet that reaches 64 words without ``o_ro_last`` is reported and closed.
The first-word cycle of an ``O`` line is the first cycle with ``o_ro_valid`` high after the previous packet ended or after a reset, so a word shown under backpressure counts from its first cycle.
Every packet is compared word by word with the ``K`` line of its index, and a packet without a ``K`` line fails the case.

A complete packet is good when its last word equals ``zlib.crc32`` of the earlier words, and f must agree.
The header checks apply to good packets only, because a store word with a double-bit error goes out as zero and may be a header word:

- word 0 carries the marker ``EB``,
- the packet length in bits 8:3 of word 1 equals the number of words, between 3 and 45,
- the event number follows the one of the previous good packet, next = previous + 1 + miss modulo 2^24, or next - previous >= 256 modulo 2^24 when the miss field is 255.

The event number chain starts again after a cut packet, a packet with a failing CRC and every reset.
While ``o_ro_valid`` is high and ``i_ro_ready`` low, ``o_ro_valid``, ``o_ro_data`` and ``o_ro_last`` must hold in the next cycle, unless ``i_rst_n`` is low in the cycle of the stall.

Other checks
~~~~~~~~~~~~

- In every cycle after a cycle with ``i_rst_n`` low, up to and including the first cycle with ``i_rst_n`` high, ``o_ro_valid``, ``o_ro_last``, ``o_busy``, ``o_irq`` and ``o_pready`` are low and ``o_ro_data`` is zero. One mismatch is counted per reset.
- ``A``, ``E`` and ``C`` lines are checked as in the concentrator's testbench. An ``E`` line is compared only when the setup phase of its operation is where the model puts it, and an access that meets no reset must complete within 36 cycles of its setup phase.
- ``I`` and ``H`` lines compare ``o_irq`` and ``o_busy`` at phase 0 of their crossing.
- From the cycle of the first ``L`` line to the end of the case, ``o_irq`` is compared in every cycle, reset cycles and the cycles before crossing 0 included. One mismatch is counted for each run of cycles that differ.
- Inside the union of the ``G`` windows the testbench counts the cycles with ``i_ro_ready`` high and among them those with ``o_ro_valid`` high.
- ``Z`` is compared with the number of complete and cut packets. A packet still open at the end of the case is not counted.

A command after the ``Q`` crossing or inside the initial reset, an APB operation without an ``E`` line, and a ``K`` line for a complete packet outside 3 to 45 words are errors in the case files, and the testbench fails the case before it starts.
It stops after 20 mismatches, at an APB access without ``PREADY`` for 64 cycles, and at a watchdog 200 crossings after the ``Q`` crossing.

Fault injection
~~~~~~~~~~~~~~~

A ``V`` line inverts one bit at the falling edge of its cycle, bit ``bit`` of ``u_ring.g_macro[j].u_ram.mem_r[addr]`` in the ring, and bit 39(j mod 5) + ``bit`` of ``u_store.g_macro[j div 5].u_ram.mem_r[addr]`` in the store.
Generate-block indices must be constants, so ``vae_evb_tb_ram.sv`` places one hook for each macro, 3 ``N_MODULES`` in the ring and two in the store.
The ring macros have 2,048 words and the store macros 5 ``EVENTS``.

An ``M`` line fills every word of every macro at time zero, after the case files are read and before the first clock edge.
Each macro draws from its own 64-bit xorshift stream (shifts 13 left, 7 right, 17 left), started at ``{seed, stream} ^ 0x9E3779B97F4A7C15`` with stream j for ring macro j and 3 ``N_MODULES`` + j for store word j, and each codeword takes the low 39 bits of the state.
The model never needs these values, and the streams only make a run repeatable.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - line
     - meaning
   * - ``MISMATCH ...``
     - one difference from the expectation or one receiver rule broken
   * - ``ERROR ...``
     - an error in the case files or a fault hook that did not act
   * - ``UTILIZATION words/cycles percent``
     - printed when the case has ``G`` lines, and the case fails below 95.0%
   * - ``NOTE receiver: ...``
     - packets seen, cut and with a failing CRC, words taken and event numbers chained
   * - ``NOTE o_irq compared ...``
     - cycles compared against the ``L`` lines and cycles that differ
   * - ``PASS: ...`` or ``FAIL: ...``
     - the verdict, with packets compared, first-word cycles, APB results and levels

Runner
~~~~~~

``python3 dv/run_tests.py --block evb`` runs the generated cases of ``dv/model/gen_evb_case.py`` and the hand-written cases in ``dv/tests/evb_cases``.
It builds the testbench once per ``N_MODULES`` and ``EVENTS`` pair with ``rtl/evb.f`` and ``dv/tb_evb/vae_evb_tb.f``, in ``build/tb_evb`` unless ``--build`` is given, and runs every case with ``+verilator+rand+reset+2``.
The options are those of the concentrator's runner (``--jobs``, ``--filter``, ``--seed``, ``--timeout``, ``--coverage``, ``--plain``).
Results are named ``evb:NAME``, so the known-issues list can name an event buffer case apart from a concentrator case of the same name.
When the design lacks the RAM macros, the runner builds without the RAM hooks and then also without the upset hooks, prints a note, and a case that needs them fails inside the testbench.
Without ``--block`` the runner runs the concentrator as before.

Parameter sweep
---------------

``make sweep BLOCK=evb`` checks every size of the event buffer, ``N_MODULES`` 1 to 3 with ``EVENTS`` 4, 8, 16 and 32.
For each of the 12 builds it runs ``make lint-evb`` and ``make elab-evb`` with both parameters passed on, and the case ``sweep_mM_eE`` of that size (``sweep_m1_e4``, ``sweep_m1_e8`` and so on up to ``sweep_m3_e32``), and it prints one table row per build.
A build that fails lint, elab or its case, or whose case gives no result, fails the run.
The sweep cases are generated from the model like every other case. They are left out of ``make ci`` to keep it within its time aim, because each needs a testbench build of its own, which takes about a minute.

Each sweep case is a few hundred crossings long and contains:

- modules 0 and 2 in raw mode and module 1 zero-suppressed, with random thresholds and delays 0, 2 and 5, and the modes swapped by an ``APPLY`` after the burst, so every module sends both kinds of subpacket,
- random L1As in about one crossing in five with ``i_ro_ready`` 20 to 30% low,
- a burst of ``EVENTS`` + 6 L1As in consecutive crossings with ready held low, so the store fills and the last events are missed, with ``BUSY_LEVEL`` at half of ``EVENTS`` and ``o_busy`` compared in every crossing around it,
- one ``U`` line and one single-bit error in a stored word between its write and its read, placed from a model pass,
- a ``C`` line on the SEU counters and a read of every counter at the end.

The generator stops when the model sees only one of the two modes, no missed event, or a ``STORE_CORR`` count other than 1.

``make sweep BLOCK=evb JOBS=3`` on commit 1704c6a passed lint, elab and the case of all 12 builds in 16 min 21 s on the shared machine. The testbench builds ran one at a time and took 50 to 85 s each, and each case ran in under a second.
After the store, copy and register changes the sweep cases stopped in the generator, because they still used the model's old name for the words of a store row. With that fixed, the 12 cases pass through ``dv/run_tests.py --filter '^sweep_'``, and ``make lint-evb`` and ``make elab-evb`` pass for every build. ``make sweep BLOCK=evb`` itself has not been run on that RTL.

Gate-level checks
-----------------

``make gate BLOCK=evb`` runs ``dv/gate/run_gate.py --block evb`` on the netlist of ``make synth BLOCK=evb``, or on ``GATE_NETLIST``, in Icarus with the ASAP7 RVT cell models of the installed flow.
The PDK's Verilog views of fakeram7_2048x39 and fakeram7_256x256 write the OR of the new and the old word, so ``dv/gate/vae_gate_ram.sv`` takes their place with one model of each size.
It has the macro's pins, returns the word in the cycle after the read, writes the whole word, starts with random contents from ``+ram_seed`` and gives random data after a cycle without a read, as the RTL model of ``vae_ram_1rw`` does.
It also counts every clock edge with an unknown enable, write enable or address once the testbench arms it, and both testbenches fail on any count.

.. list-table::
   :header-rows: 1

   * - result
     - check
   * - ``gate:evb_reset_held``
     - started from X with no initial values and the inputs held, every control output is known and ``o_ro_data`` is zero for 200 cycles after reset
   * - ``gate:evb_reset_random``
     - the same with random inputs
   * - ``gate:evb_case_l1a_flood``
     - the ``l1a_flood`` case against the model's ``expect.txt``, with the flops started at 0 or 1, in ``dv/gate/vae_gate_evb_case_tb.sv``

Icarus cannot compile the testbench of ``dv/tb_evb``, so ``dv/gate/vae_gate_evb_case_tb.sv`` is a plain bench with the same receiver checks, the ``A``, ``E`` and ``C`` lines, the levels and the ``L`` lines.
``--case name`` runs another case, and a case that needs the fault hooks (``U`` or ``V`` lines) cannot run on a netlist.
