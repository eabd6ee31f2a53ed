Veronica-AE interface specification
===================================

Veronica-AE takes one 48-cell frame per bunch crossing from each of up to three sensor modules and sends one set of lane words per crossing.
Each module is compressed by a quantized convolution and dense encoder, or reduced by a top-N or threshold selection.
Everything runs on one clock (``i_clk``, 360 MHz) with nine cycles per crossing.
This note gives what is seen at the ports and registers, exactly enough to build a reference model and a testbench from it.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - range
     - default
   * - ``N_MODULES``
     - 1 to 3
     - 3
   * - ``N_LANES``
     - 4 to 8
     - 7

Constants used below: ``REGION_ENTRIES`` = 256 threshold entries per module, 16 threshold descriptors per module, ``BX_MAX`` = 3563.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``i_clk``
     - in
     - 1
     - core clock, every port is synchronous to its rising edge
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_bx_strobe``
     - in
     - 1
     - one-cycle pulse every nine cycles, expected in phase 8, sampled by a flop
   * - ``i_bcr``
     - in
     - 1
     - bunch-counter reset, one-cycle pulse, sampled by a flop
   * - ``i_mod_valid``
     - in
     - ``N_MODULES``
     - link word valid, one bit per module
   * - ``i_mod_data``
     - in
     - ``N_MODULES`` x 64
     - link word, module m in bits ``[64m+63:64m]``
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB3
   * - ``i_paddr``
     - in
     - 12
     - APB byte address, bits 1:0 are ignored
   * - ``i_pwdata``
     - in
     - 32
     - APB write data
   * - ``o_prdata``, ``o_pready``, ``o_pslverr``
     - out
     - 32, 1, 1
     - APB3 response, may follow ``i_psel`` and ``i_penable`` within the access cycle
   * - ``o_lane_data``
     - out
     - ``N_LANES`` x 32
     - lane n in bits ``[32n+31:32n]``, from a flop
   * - ``o_lane_strobe``
     - out
     - 1
     - high in the first cycle of every crossing's lane words, from a flop
   * - ``o_irq``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)`` of the cycle before, low in the cycle after every reset edge

Reset
-----

There is one clock domain and one reset.
The first rising edge with ``i_rst_n`` low is called the first reset edge.
From the cycle after it, which is the second cycle with ``i_rst_n`` low, ``o_lane_data`` reads zero and ``o_lane_strobe``, ``o_irq`` and ``o_pready`` are low, and they stay so while ``i_rst_n`` is low.
Link words, strobes and BCRs are ignored in every cycle with ``i_rst_n`` low.
Every register, setting and counter returns to its reset value, both weight banks return to all-zero codewords, and all buffered frames and records are discarded.

In the first cycle with ``i_rst_n`` low, before the first reset edge, every output still shows its value from before.
An APB access phase in that cycle can therefore complete with PREADY high.
Its write is lost to the reset, and its read data is from before the reset.
An access whose setup phase falls in a cycle with ``i_rst_n`` low is not decoded, and an access that is still stalled at the first reset edge is dropped.
If the requester holds either into the first cycle with ``i_rst_n`` high, it completes in the second with PSLVERR, read data zero and no effect.

After reset, ``o_pready`` is low in the first cycle with ``i_rst_n`` high and follows the access from the second.
Apart from PREADY, the first cycle with ``i_rst_n`` high is an ordinary cycle, so an APB setup phase, a link word or a strobe on the pin in that cycle is taken.
The timer is stopped until the first strobe.

Crossing timer
--------------

``i_bx_strobe`` and ``i_bcr`` are sampled into one register at every rising edge, and the timer acts only on the sampled values.
The rules below are written for the pins, so each takes effect one cycle after the pin.

When the first strobe after reset is high on the pin in cycle s, cycle s + 1 is phase 0 of crossing 0.
From there the phase counts 0 to 8 and wraps, the crossing counter (16 bits, wrapping) increments at every phase 0, and the bunch counter (BX, 12 bits) increments at every phase 0 and wraps from 3563 to 0.
Crossing 0 has BX 0.
We call the first cycle of crossing c (its phase 0) the boundary of crossing c.

A strobe is expected on the pin in the last cycle of a crossing (phase 8), so that the sampled strobe falls on phase 0.
A strobe on the pin in any other phase is a strobe error.
It is counted and sets ``IRQ_STATUS.STROBE``, and it does not move the phase.
A strobe error on the pin in cycle t counts on ``STROBE_ERR`` and sets ``IRQ_STATUS.STROBE`` in cycle t + 1, so a read whose setup phase is in cycle t + 2 or later sees it.
A missing strobe is not an error and the timer keeps running.
When three consecutive strobes, none of them in phase 8, all arrive on the pin in the same wrong phase p, the timer relocks.
The count of such strobes starts again at every relock boundary, so each relock needs three strobes of its own.
If the third of them is on the pin in cycle s, cycle s + 1 becomes phase 0 of the next crossing and the block flushes.
The crossing counter and BX step by one as at any boundary.
We call a boundary made by a relock a relock boundary.
A flush discards every frame in the delay lines, every record in the pipeline and in the fixed rings, and every queued threshold record.
A frame whose sixth word arrives in the relock boundary cycle belongs to the new crossing and is kept, as at any boundary.
Each discarded threshold record counts as a truncation of its module and sets its truncated flag in the next crossing header.
Until new records arrive, crossings carry the empty header described under Lanes.

A BCR on the pin in cycle b is taken in cycle b + 1 and belongs to the crossing t that cycle b + 1 is in, which after a relock is the new crossing.
It makes the BX of crossing t + 1 + ``BCR_DELAY`` equal 0, and counting continues from there.
Several BCRs may be in flight.
A BCR taken while the timer is stopped is ignored, and one on the pin in the same cycle as the first strobe belongs to crossing 0.
Ages, deadlines and due crossings use the crossing counter and never BX, so a BCR changes no latency.

Link words are not delayed.
A frame belongs to the crossing in which its sixth word arrives, with the boundaries placed one cycle after the strobe pin as above.

Link frames
-----------

Each module sends six 64-bit words per frame, one word in each cycle with ``i_mod_valid`` high.
Gaps (valid low) may fall anywhere.
Taking the six words as one 384-bit vector F = {word0, word1, ..., word5}, with word0 in the top bits:

.. list-table::
   :header-rows: 1

   * - bits of F
     - field
   * - 383:368
     - sync pattern ``16'hA5C3``
   * - 367:356
     - BX of the frame
   * - 355:344
     - reserved, ignored
   * - 343:336
     - CRC-8
   * - 335 - 7i : 329 - 7i
     - code of cell i (i = 0 to 47)

The CRC is CRC-8 with polynomial ``0x07``, initial value 0, no reflection and no final XOR, computed MSB first over the 376 bits F[383:344] followed by F[335:0].

Alignment
~~~~~~~~~

Each module has its own aligner with two states, searching and locked.
While searching, every valid word whose bits 63:48 equal the sync pattern starts a candidate frame, and the next five valid words complete it.
The candidate is good when its CRC matches.
After a bad candidate the search resumes with the next valid word.
``LOCK_COUNT`` consecutive good frames give lock.
Valid words that start no candidate leave the run as it is, and a bad candidate ends it.
While locked, every six valid words form a frame, and the frame is bad when its sync pattern or its CRC is wrong.
A bad frame while locked is discarded and counted as a CRC error.
``UNLOCK_COUNT`` consecutive bad frames lose lock, count a lock loss and return to searching.
A realign command (``CTRL.REALIGN``) drops lock at once, counts a lock loss and returns to searching.
A lock or unlock count of 0 acts as 1.

A frame belongs to the crossing in which its sixth word arrives.
For a frame whose sixth word arrives in cycle w, the locked bit in ``STATUS`` changes from cycle w + 1, and a CRC error or a lock loss counts in cycle w + 1, on its counter and its interrupt bit, so that a read whose setup phase is in cycle w + 2 or later sees it.
A realign command acts in the same way, with w the access cycle of its ``CTRL`` write.
A good frame is stored only when the aligner is locked after it, so the frame that completes lock is stored.
Frames arriving while the timer is stopped are not stored.

Delay line and BX check
~~~~~~~~~~~~~~~~~~~~~~~

Each module keeps eight frame slots.
Crossing c owns slot c mod 8: its valid bit is cleared at the boundary of c and set when a good frame is stored during c.
If two good frames complete in one crossing, the later one is kept.
Input crossing c of module m reads slot (c - 1 - ``DELAY``) mod 8, with ``DELAY`` from 0 to 6.
With delay 0, the frame completing in crossing c - 1 is used by input crossing c.

At the read, the frame BX is compared with the BX of crossing c.
A mismatch masks the module for that crossing and counts one BX mismatch.
``MISMATCH_COUNT`` consecutive mismatching crossings set the module's misaligned status, which clears at the next crossing whose slot is valid and whose BX matches.

Module m is read and checked in cycle P + 3m, with P the boundary of input crossing c.
Its masked and misaligned bits in ``STATUS`` show the result to a read whose setup phase is in cycle P + 3m + 1 or later.
A BX mismatch and a rising misaligned status count in cycle P + 3m + 1, on ``BX_MISMATCH`` and on the misaligned interrupt bit, and a read whose setup phase is in cycle P + 3m + 2 or later sees them.
A relock boundary F in or before cycle P + 3m cuts the check of module m for a crossing c that started before F.
Its slot is then not read, and its status bits, ``BX_MISMATCH``, the misaligned interrupt bit and its run of mismatches stay as they were.
A check in cycle P + 3m before F shows and counts as above, also when its count cycle is F itself.
The flush empties every slot, so a crossing after F that reads a slot from before F finds no valid frame.

Module m is masked in input crossing c when its slot is not valid, its BX mismatches, or its mode is disabled.
A masked module's cells are all zero, its fixed record is zero and flagged masked, and it produces no threshold record.

Datapath
--------

Binding
~~~~~~~

The input-side settings, the latency L and the weight bank of input crossing c are those in force at the boundary of c, and they travel with the crossing through the whole pipeline.
A crossing's fixed records leave in crossing c + L (its due crossing), and its threshold record may leave from crossing c + 3 up to its deadline c + L + 4.
One crossing never mixes two banks or two settings.

Cells form a 6 x 8 grid, and cell i sits at row i div 8, column i mod 8.

Decode and calibrate
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - step
     - definition
   * - decode
     - code = {e[3:0], m[2:0]}; lin = m when e = 0, else (8 + m) << (e - 1)
   * - calibrate
     - cell = min(255, (lin x cal) >> ``CAL_SHIFT``), with cal the module's unsigned calibration byte of that cell

Encoder
~~~~~~~

.. list-table::
   :header-rows: 1

   * - step
     - definition
   * - conv
     - acc[f][i][j] = bc[f] + sum over u, v in 0..2 of wc[f][u][v] x cell[2i+u-1][2j+v-1], with cells outside the grid taken as 0; f 0..3, i 0..2, j 0..3
   * - requant
     - act = min(255, (max(acc, 0) + r) >> sc), with r = 2^(sc-1) when sc > 0 and r = 0 when sc = 0
   * - flatten
     - a[12f + 4i + j] = act[f][i][j]
   * - dense
     - acc_o = bd[o] + sum over k in 0..47 of wd[o][k] x a[k], o 0..15
   * - latent
     - z_o = clamp((acc_o + r) >>> sd, -8, 7), arithmetic shift, r as in requant with sd

The weights wc and wd are 6-bit two's complement, the biases bc and bd 16-bit two's complement, and sc and sd 4-bit unsigned.
No intermediate value overflows: every sum is exact.

A double-bit error in any weight word read for a module's crossing makes all 16 latents of that record zero and sets its weight-error flag.
Single-bit errors are corrected and have no effect on the result.

Selection
~~~~~~~~~

Selection works on the calibrated 8-bit cells.
An entry is 13 bits, {address[5:0], code[6:0]}, where the code re-encodes the cell value v in the 4E3M format, rounded down: code = {0, v[2:0]} for v < 8, else e = p - 2 and m = (v >> (p - 3)) - 8, with p the index of the highest set bit of v.

- Top-N returns the N largest values in descending order, and equal values go in ascending address order.
- Threshold mode returns every cell with v >= ``THRESHOLD``, in ascending address order, and the sum of all 48 cells (14 bits).

Lanes
-----

The lane words of crossing c are loaded at the edge that ends the last cycle of crossing c - 1.
They appear at the boundary of c, with ``o_lane_strobe`` high in that cycle, and are held for the nine cycles of c.
The first strobe after the timer starts is at the boundary of crossing 1.
A relock boundary R has no lane strobe.
In cycle R the lanes still hold the words of the interrupted crossing, and from R + 1 until the next boundary they read zero.
The boundaries after R are as usual.
The fixed records in crossing c come from the input crossing whose due crossing is c, called the bound input crossing of c.
There is none for crossings 1 to L - 1, in the gap after L increases, and after a flush.
Input crossing 0 has every module masked.

Slot map
~~~~~~~~

The slot map of crossing c depends only on the output-side settings used for c (see Swaps).

.. list-table::
   :header-rows: 1

   * - lanes
     - content
   * - lane 0
     - crossing header
   * - next F lanes
     - fixed records, module 0 first; encoder 2 words, top-N ceil(13N/32) words, threshold and disabled none
   * - remaining P = ``N_LANES`` - 1 - F lanes
     - the pool: threshold words of module 0, then module 1, then module 2, then zero words

Crossing header
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 31:30
     - marker ``2'b10``
   * - 29:18
     - BX of the bound input crossing, 0 when there is none
   * - 17 - 6m : 12 - 6m
     - module m: {words[2:0], masked, werr, truncated}; zero for m >= ``N_MODULES``

- words is the number of pool words of module m in crossing c.
- masked is set when module m was masked in the bound input crossing, and for every module when there is none.
- werr is set when module m's encoder record in crossing c had a double-bit weight error.
- truncated is set when a threshold record of module m was dropped or cut at the allocation of crossing c (see Truncation).

Fixed records
~~~~~~~~~~~~~

An encoder record is two words, latent o in bits 4(o mod 8) + 3 : 4(o mod 8) of word o div 8, two's complement.
A top-N record packs N entries into a bit string, entry e in bits 13e + 12 : 13e, with string bit b in word b div 32, bit b mod 32.
Unused bits are zero.
When the module was masked in the bound input crossing, or there is none, its fixed words are zero.

Threshold records
~~~~~~~~~~~~~~~~~

A threshold record is two header words followed by ceil(n/2) payload words, where n is its entry count.

.. list-table::
   :header-rows: 1

   * - word
     - bits
   * - header 0
     - [31] 1, [30] 0, [29:24] n, [23:10] sum, [9:5] age, [4] cut, [3:0] 0
   * - header 1
     - [31] 1, [30] 1, [29:12] 0, [11:0] BX of the record's input crossing
   * - payload i
     - [31:26] 0, [25:13] entry 2i + 1 (0 past the end), [12:0] entry 2i

Age is the sending crossing minus the record's input crossing, counted when header 0 is sent.
Cut is set on the first header 0 that a module sends in or after a crossing whose header has its truncated flag set.
A record's words may be spread over several crossings.

Threshold scheduling
--------------------

Queue
~~~~~

Each module queues its threshold records in input-crossing order in a region of 256 entries with 16 descriptors.
A threshold-mode module that is not masked writes one record per input crossing, even with no entries.
Record c is written during crossing c + 1.
It is stored when its entries fit into the free part of the region and a descriptor is free, both counted after the allocation of crossing c + 1.
Otherwise it is dropped at write, and the drop is reported in the header of crossing c + 3.
The region space and the descriptor of a record are freed when the record has been fully sent or dropped and every older record is gone too.

Allocation
~~~~~~~~~~

Crossing c is allocated during crossing c - 1.
For each module, the allocation first drops every queued record whose deadline is before c, wherever it stands in the queue, including the unsent rest of a record already started.
A record is eligible in crossing c when c >= its input crossing + 3 and it is not dropped.
E[m] is the number of unsent words of module m's eligible records.
Only modules whose output-side mode is threshold take part, and P is the pool size of crossing c.
A module that does not take part is visited as one with want = 0.

1. Guarantee: a[m] = min(g[m], E[m]) for every taking part module.
2. Deficit round robin, R = P - sum a. The allocator keeps a pointer ptr, a deficit D[m] and an in-turn bit across crossings, all reset to 0. It visits ptr, ptr + 1, ... (mod ``N_MODULES``), each module at most once, while R > 0. At a visit to m, with want = min(E[m] - a[m], cap[m] - a[m]):

   - when want = 0: D[m] = 0, in-turn = 0, ptr = next module;
   - otherwise, when in-turn is 0: D[m] = D[m] + q[m] and in-turn = 1; then t = min(D[m], want, R), a[m] += t, D[m] -= t, R -= t;
   - the turn ends when D[m] = 0 or t = want: then D[m] = 0 if a[m] = E[m], else D[m] = min(D[m], q[m]) if a[m] = cap[m]; in-turn = 0 and ptr = next module;
   - otherwise R = 0 and the turn goes on in the next crossing.

3. Fill: while R > 0, visit modules from ptr in the same order, each once, and give each t = min(E[m] - a[m], cap[m] - a[m], R). The fill changes neither ptr nor D.

A flush leaves ptr, D and the in-turn bits as they are.

Module m sends its first a[m] eligible words in queue order in crossing c.

Truncation
~~~~~~~~~~

The truncated flag of module m in crossing c is set when any of these happened to module m:

- a record was dropped at the allocation of crossing c because of its deadline;
- a record of input crossing c - 3 was dropped at write;
- at the output-side switch of a swap that takes the module out of threshold mode, its queued records were dropped (allocation of the switch crossing).

Each dropped record counts one on the module's truncation counter.
A flush drops every queued record of every module, with the same counting and flag.
The threshold record of module m in input crossing c is queued at the edge that ends cycle P + 3m + 11, where P is the boundary of c.
A flush at a relock boundary F counts it as a truncation when P + 3m + 11 < F, and otherwise discards it in the datapath without a count.

The counts land at these edges, and a read of ``TRUNC`` or ``IRQ_STATUS`` whose setup phase is in the cycle after the edge sees them:

- drops at the allocation of crossing c, deadline drops and the drops of an output-side switch alike, at the edge that ends the last cycle of crossing c - 1;
- a drop at write of record c - 3 at the edge that ends cycle P + 3m + 11, with P the boundary of c - 3, where it would have been queued;
- the records of a flush at the edge that ends the relock boundary F.

The drops of one allocation or one flush add to the counter in one step.
A relock boundary in crossing c - 1 abandons the allocation of crossing c, and the flush counts its records instead, so no record counts twice.
A ``CTRL.CLEAR`` whose access cycle ends at the counting edge loses the whole step, so ``TRUNC`` can read 0 while the truncation interrupt bit is set.

Configuration and swaps
-----------------------

Every setting has a shadow copy (written over APB), an input-active copy and an output-active copy (scheduler fields only).
Software writes the shadow settings and the shadow weight bank, then writes ``SWAP_CMD``.

- The swap is pending from the access cycle of the ``SWAP_CMD`` write (the cycle with ``i_penable`` and ``o_pready`` high) until the cycle before X, the first boundary at least 3 cycles later. A write whose setup phase is in phase 0 to 5 of crossing k therefore takes effect at X = k + 1, and one whose setup phase is in phase 6 to 8 at X = k + 2. A relock boundary counts as a boundary here, so a relock within two cycles of the access cycle moves X to the boundary after it.
- At X the shadow settings are checked (Checks). On success the input-active settings and, for a bank swap, the active bank switch at X. The output-active settings are used for crossings from X + L_new on. They switch in the boundary of crossing X + L_new - 1, where the allocation of crossing X + L_new starts, so a read of an output-active register whose setup phase is in that cycle or later returns the new value.
- The swap is busy from X until crossing X + L_new starts. A refused swap is never busy.
- A read whose setup phase is in X sees the outcome in ``SWAP_STATUS`` (busy, or last refused with its reason) and, after an accepted swap, the new input-active settings and active bank. A refusal counts on ``SWAP_REFUSED`` and sets ``IRQ_STATUS.SWAP_REFUSED`` at the edge that ends X.
- A ``SWAP_CMD`` write while a swap is pending or busy returns PSLVERR and is ignored, whatever its value. At other times a write of 0 does nothing.
- While a swap is pending and in boundary X itself, writes to the shadow settings and the shadow bank stall (PREADY low), so a stalled write completes in cycle X + 1 at the earliest. The stall covers X because the shadow settings are checked in that cycle. After an accepted bank swap, shadow-bank writes also stall until the boundary of X + 2. A refused swap sets no such hold.
- An access that returns PSLVERR never stalls. It completes in its first access cycle, also at a shadow address while a swap is pending, in X and during the bank-write hold.

While the timer is stopped, from reset until the first boundary, every cycle counts as a boundary in these rules, and nothing else changes.
X + k is then the k-th boundary after X under the same rule, for the busy count, the output-active switch (boundary X + L_new - 1) and the bank-write hold.
When the timer is still stopped 3 cycles after the access cycle a, the swap is applied in cycle a + 3, where no crossing is in flight, so crossing 0 and every later crossing see one bank and one set of settings.
The aligners, which run while the timer is stopped, use the new link counts from X on.
When no strobe is on the pin in cycles a + 1 to a + 3, shadow-settings writes complete by cycle a + 4 and shadow-bank writes after a bank swap by cycle a + 5, so no shadow write stalls for more than 3 cycles.
The access bound under Registers therefore holds whether or not the timer runs.

A first strobe within the lead moves X to the first boundary at least 3 cycles after a, whether a stopped cycle or a phase 0.
A strobe on the pin in cycle a + 1 makes a + 2 the boundary of crossing 0 and X the boundary of crossing 1 (a + 11).
With the strobe in cycle a + 2, X is the boundary of crossing 0 (a + 3).
With the strobe in cycle a + 3, X is the stopped cycle a + 3 and the boundary of crossing 0 (a + 4) is X + 1.
Busy and the bank-write hold count on through the boundaries of the running timer.

Checks
~~~~~~

The checks run in this order, and the first that fails gives the reason code.

.. list-table::
   :header-rows: 1

   * - code
     - check
   * - 1
     - 1 + F + sum of g over threshold-mode modules <= ``N_LANES``
   * - 2
     - g >= 2 for every threshold-mode module
   * - 3
     - g <= cap for every threshold-mode module
   * - 4
     - q >= 1 for every threshold-mode module
   * - 5
     - N in 1..12 for every top-N module
   * - 6
     - ``DELAY`` <= 6 for every module
   * - 7
     - L in 6..16

A refused swap keeps every active setting and the bank, and counts one refused swap.

Latency changes
~~~~~~~~~~~~~~~

When L decreases at X, fixed records of input crossings before X that are due at or after X + L_new are discarded, one count per module record on ``FIXED_DISCARD``, whatever later swaps do.
None of them is sent, because crossing d carries only the fixed records of input crossing d - L, with L the output-active latency of crossing d.
The record of module m due in crossing d is counted when a record of the same module with due crossing d takes its place in the ring, in cycle P + 3m + 16, with P the boundary of that record's input crossing c.
This is c = d - L_new, unless a later swap has changed L by crossing c.
When no record takes its place, it is counted in phase 8 of crossing d - 1, the cycle in which the lane words of crossing d are loaded.
A register read returns the count when its setup phase is in the cycle after its count cycle or later.
A flush at a relock boundary F discards without counting the records whose count cycle is F or later, so unlike a weight error a discard whose count cycle is F itself is not counted.
A relock that cuts crossing d - 1 before its phase 8 therefore discards the record due in d uncounted.
When L increases, crossings X + L_old to X + L_new - 1 have no bound input crossing.

Weight banks
------------

There are two banks of 163 words.
Each word holds 32 data bits and 7 check bits of a Hsiao (39,32) SECDED code.
The APB window always addresses the shadow bank, the one that is not active.
Writes compute the check bits.
Reads return the corrected data.

.. list-table::
   :header-rows: 1

   * - words
     - content
   * - 0 to 143
     - dense weights; slice k (words 48k to 48k + 47) as one 1536-bit string, word 48k + w in bits 32w + 31 : 32w; weight t = 16o + 4f + j of slice k is wd[o][12f + 4k + j], in bits 6t + 5 : 6t
   * - 144 to 151
     - conv weights, five per word; weight n = 9f + 3u + v is wc[f][u][v], in word 144 + n div 5, bits 6(n mod 5) + 5 : 6(n mod 5)
   * - 152, 153
     - conv biases, bc[2w] in bits 15:0 and bc[2w + 1] in bits 31:16 of word 152 + w
   * - 154 to 161
     - dense biases, bd[2w] in bits 15:0 and bd[2w + 1] in bits 31:16 of word 154 + w
   * - 162
     - sc in bits 3:0, sd in bits 7:4

Unused bits are stored but ignored.

A double-bit error found by the scrubber or by the datapath sets ``IRQ_STATUS.WERR`` and, if ``WERR_INFO`` is empty, records its bank and word there.

Reads and errors
~~~~~~~~~~~~~~~~

A word is read in cycle n when it is sampled at the rising edge that ends cycle n.
A bit that a testbench flips during cycle n is seen by a read in cycle n.
A write at the end of cycle n (reset, APB or scrub writeback) replaces the whole codeword, and a flip made during cycle n is lost with it.
A read finds a single-bit error when one of the 39 bits differs from the codeword last written, and a double-bit error when two differ.
Testbenches must not flip a third bit in a word, because the code cannot classify it.

Scrubber
~~~~~~~~

The scrubber visits one word every 4 cycles, bank 0 words 0 to 162 then bank 1 words 0 to 162, and starts again.
A full pass takes 1,304 cycles (145 crossings).
It runs whether or not the timer runs, and every reset restarts it at bank 0 word 0.
With T the first cycle with ``i_rst_n`` high after a reset, visit k (k = 0, 1, 2, ...) handles word k mod 163 of bank (k div 163) mod 2.

.. list-table::
   :header-rows: 1

   * - cycle
     - step of visit k
   * - T + 4k
     - the word is read
   * - T + 4k + 2
     - a word read with a single-bit error is written back corrected and counts on ``SCRUB_FIX``
   * - T + 4k + 2
     - a word read with a double-bit error sets ``IRQ_STATUS.WERR`` and is left as it is
   * - T + 4k + 3
     - ``SCRUB_PASS`` counts when k mod 326 = 325

The writeback is dropped, and the APB data kept, when an APB write to the same word completes in cycle T + 4k, T + 4k + 1 or T + 4k + 2.
Flips made in cycles T + 4k + 1 and T + 4k + 2 are lost with the writeback.

Encoder reads
~~~~~~~~~~~~~

In every crossing the encoder stages read the bank of that crossing for every module m below ``N_MODULES``, whatever its mode and whether it is masked or not.
With P the boundary of crossing c, module m is read in three beats j = 0, 1, 2:

.. list-table::
   :header-rows: 1

   * - words
     - read in cycle
   * - 144 to 153 and 162
     - P + 3m + j + 2
   * - 48j to 48j + 47 (slice j)
     - P + 3m + j + 8
   * - 154 to 162
     - P + 3m + j + 9

The record of module m in crossing c has a double-bit error when any of these reads found one, and a single-bit error when any found a single-bit error and none found a double-bit error.
Every read is taken on its own.
A word that the scrubber writes back in cycle T + 4k + 2 is seen with its error by reads up to that cycle and corrected by later ones, even within one record.

An encoder record (input-active mode of module m in crossing c) counts in cycle P + 3m + 16, once on ``WERR_CORR`` when it has a single-bit error and once on ``WERR_UNCORR`` when it has a double-bit error.
Records of other modes never count.
A register read returns the count when its setup phase is in cycle P + 3m + 17 or later.
A flush at a relock boundary F discards, without counting them, the records of crossings that started before F whose count cycle is after F.

Radiation tolerance
-------------------

Every FSM, counter, pointer, valid bit, descriptor, setting and pipeline tag is held in three copies that are voted and refreshed every cycle.
A single upset is outvoted at once and repaired at the next edge.
A cycle with a copy mismatch in any register of a group counts one SEU on that group's counter.
The groups are the modules (their aligner, delay-line control, settings and queues) and the global group (everything else).

Health
------

Counters are 16 bits, saturate at ``0xFFFF`` and are cleared by ``CTRL.CLEAR``.
The latency watchdog checks every crossing sent: a fixed record must be exactly L old, a threshold word may be at most L + 4 old, and a module with a fixed slot must have a record whenever the crossing has a bound input crossing.
Each violation counts one ``WATCHDOG`` event.

Registers
---------

All registers are 32 bits.
Reads of unused bits return 0.
PSLVERR is returned for an unmapped address, a write to a read-only register, a module page m >= ``N_MODULES``, a bank-window word >= 163, and a ``SWAP_CMD`` write while a swap is pending or busy.
An access with PSLVERR changes nothing.
Every access completes within 36 cycles of its setup phase.
A read returns the value that its register or bank-window word holds in the cycle of the setup phase, so a read set up in the cycle of the first strobe on the pin sees the timer stopped.
Writes that do not stall complete with PREADY in their first access cycle, and so do all reads, except an access phase in the first cycle with ``i_rst_n`` high, which completes in the second.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields
   * - 0x000
     - ``ID``
     - RO
     - ``0x56414501``
   * - 0x004
     - ``PARAMS``
     - RO
     - [3:0] ``N_MODULES``, [7:4] ``N_LANES``
   * - 0x008
     - ``CTRL``
     - WO
     - [2:0] ``REALIGN`` per module, [8] ``CLEAR`` counters; writing 1 acts once, reads return 0
   * - 0x00C
     - ``SWAP_CMD``
     - WO
     - [0] settings, [1] bank; reads return 0
   * - 0x010
     - ``SWAP_STATUS``
     - RO
     - [0] pending, [1] busy, [2] active bank, 0 after reset, [3] last swap refused, [7:4] reason code of the last refusal
   * - 0x014
     - ``STATUS``
     - RO
     - [2:0] locked, [6:4] masked in the last input crossing, 0 until the module's first check after reset, [10:8] misaligned, [12] timer running
   * - 0x018
     - ``IRQ_STATUS``
     - W1C
     - see below
   * - 0x01C
     - ``IRQ_ENABLE``
     - RW
     - same bits as ``IRQ_STATUS``, reset 0
   * - 0x020
     - ``WERR_INFO``
     - RO
     - [0] valid, [1] bank, [15:8] word; cleared when ``IRQ_STATUS.WERR`` is cleared
   * - 0x040
     - ``G_LATENCY``
     - RW
     - [4:0] L, reset 8
   * - 0x044
     - ``G_BCR``
     - RW
     - [3:0] ``BCR_DELAY``, reset 0
   * - 0x048
     - ``G_LINK``
     - RW
     - [3:0] ``LOCK_COUNT`` reset 3, [7:4] ``UNLOCK_COUNT`` reset 3, [11:8] ``MISMATCH_COUNT`` reset 3
   * - 0x060, 0x064, 0x068
     - active copies of 0x040 to 0x048
     - RO
     - input-active values
   * - 0x06C
     - ``A_OUT_LATENCY``
     - RO
     - [4:0] output-active L
   * - 0x080 to 0x0A0
     - global counters
     - RO
     - ``SEU``, ``WERR_CORR``, ``WERR_UNCORR``, ``SCRUB_FIX``, ``SCRUB_PASS``, ``WATCHDOG``, ``STROBE_ERR``, ``SWAP_REFUSED``, ``FIXED_DISCARD``, in that order at 4-byte steps

Interrupt status bits (write 1 to clear, set again by a later event): [0] ``WATCHDOG``, [1] ``STROBE``, [2] ``WERR``, [3] ``SWAP_REFUSED``, [4] ``SEU``, [8 + m] truncation, [12 + m] lock loss, [16 + m] CRC error, [20 + m] misaligned set.
An event in the same cycle as a write-1-to-clear of its bit leaves the bit set.

Module pages
~~~~~~~~~~~~

Module m has a page at 0x100 + 0x100 m.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x00
     - ``MODE``
     - RW
     - [1:0] mode (0 disabled, 1 encoder, 2 top-N, 3 threshold), [7:4] N, [15:8] ``THRESHOLD``, [19:16] ``CAL_SHIFT``, [26:24] ``DELAY``
   * - 0x04
     - ``QUOTA``
     - RW
     - [2:0] g, [6:4] cap, [11:8] q
   * - 0x40 to 0x6C
     - ``CAL``
     - RW
     - word w holds the calibration bytes of cells 4w to 4w + 3, cell 4w + b in bits 8b + 7 : 8b
   * - 0x80, 0x84
     - active ``MODE``, ``QUOTA``
     - RO
     - input-active ``MODE``, output-active ``QUOTA``
   * - 0x88
     - active output ``MODE``
     - RO
     - output-active mode and N, same bits as ``MODE``
   * - 0xC0 to 0xEC
     - active ``CAL``
     - RO
     - input-active calibration bytes
   * - 0x8C, 0xF0 to 0xFC
     - counters
     - RO
     - 0x8C ``LOCK_LOSS``, 0xF0 ``SEU``, 0xF4 ``CRC_ERR``, 0xF8 ``TRUNC``, 0xFC ``BX_MISMATCH``

Reset values: mode encoder when 1 + 2(m + 1) <= ``N_LANES`` and disabled otherwise, N = 4, ``THRESHOLD`` = 0, ``CAL_SHIFT`` = 7, ``DELAY`` = 0, every calibration byte 128, g = 2, cap = ``N_LANES`` - 1, q = 1.

Weight window
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - access
     - content
   * - 0x400 + 4w
     - RW
     - shadow bank word w, w < 163
   * - 0x800 + 4w
     - RO
     - active bank word w, corrected, w < 163

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - APB shadow write and pending swap
     - the write stalls until the swap is applied or refused, so the check sees the values from before the write
   * - APB shadow-bank write and bank swap
     - the write stalls while the swap is pending and until boundary X + 2 after it, so the pipeline never reads a bank that is being written
   * - APB bank write and scrub writeback to the same word
     - the APB data is kept, the writeback is dropped
   * - swap and the pipeline
     - crossings bound before X finish on the old bank and settings, crossings from X use the new ones
   * - event and write-1-to-clear of the same interrupt bit
     - the bit stays set
   * - ``CTRL.CLEAR`` and a counter event in the same cycle
     - the counter is cleared and the event is lost
   * - two frames completing in one crossing
     - the later good frame is kept
   * - realign command and a link word of that module in its access cycle
     - the word is dropped and the search starts with the next valid word, so a frame that would have completed in that cycle is not stored and a sync word in that cycle starts no candidate

Details
-------

These rules settle cases that the sections above leave open.

- The aligners run while the timer is stopped. Frames completing then count towards lock but are not stored.
- Every strobe in a wrong phase is a strobe error, the three strobes of a relock included.
- Every output port is driven by a flop or by the voter of a triplicated flop, so no input pin reaches an output within a cycle, ``i_rst_n`` included. The APB3 response is the one exception, as ``o_pready``, ``o_prdata`` and ``o_pslverr`` may follow ``i_psel`` and ``i_penable`` within the access cycle. ``make elab`` checks this on the flattened design.
- A crossing with no valid frame ends a run of BX mismatches and leaves the misaligned status as it is. ``MISMATCH_COUNT`` 0 acts as 1. The BX check and its counting run in every mode, disabled included.
- A realign command counts a lock loss even when the aligner is already searching.
- A flush counts truncations only for records already queued, not for a record still in the datapath.
- Every swap runs the checks on the shadow settings, a bank-only swap included. A bank-only swap is busy for the active L. A successful swap clears the last-refused bit and keeps the last reason code.
- Every encoder-mode record reads all 163 words of its bank, so a double-bit error anywhere in the active bank zeroes that crossing's encoder records and sets their weight-error flags, masked modules included.
- A shadow-bank write that stalled lands in the bank that is the shadow bank when it completes.
- ``FIXED_DISCARD`` counts masked (zero) encoder and top-N records as well. A disabled or threshold-mode module has no fixed record, so it has none to discard.
- ``IRQ_ENABLE`` stores only the bits of modules that exist.
- One watchdog report can count several events, one for each module flag that is set.

Fault injection points
----------------------

Testbenches inject upsets through these names only, never through a port or a mode of the design.

.. list-table::
   :header-rows: 1

   * - target
     - name
   * - any triplicated register
     - ``copy_r`` inside every ``vae_tmr_reg`` instance, an unpacked array of three ``WIDTH``-bit copies
   * - weight word
     - below the top level, ``u_cfg.u_wbank.g_bank[bank].g_dense[k].u_words.mem_r[i]`` for word 48k + i below 144 and ``u_cfg.u_wbank.g_bank[bank].u_set.u_words.mem_r[i]`` for word 144 + i, 39 bits, data in bits 31:0 and check bits in bits 38:32

A bit flipped in one copy of a triplicated register is repaired at the next rising edge and counts one SEU.
A bit flipped in a weight word stays until the scrubber or an APB write replaces the word.
