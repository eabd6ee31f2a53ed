Veronica-AE event buffer interface specification
================================================

The event buffer keeps the full-resolution cell codes of every module for the level-1 trigger latency.
On a level-1 accept (L1A) it copies the accepted crossing into an event store as one zero-suppressed packet, and it sends the stored packets in L1A order on a 32-bit stream.
It is a block of its own (``vae_evb_top``), usable without the concentrator, with its own links, timer, APB port and counters.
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
   * - ``EVENTS``
     - 4, 8, 16 or 32
     - 32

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
   * - ``i_bx_strobe``, ``i_bcr``
     - in
     - 1
     - crossing strobe and bunch-counter reset, as in the concentrator
   * - ``i_l1a``
     - in
     - 1
     - level-1 accept, one-cycle pulse, sampled by a flop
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
   * - ``i_paddr``, ``i_pwdata``
     - in
     - 12, 32
     - APB byte address (bits 1:0 ignored) and write data
   * - ``o_prdata``, ``o_pready``, ``o_pslverr``
     - out
     - 32, 1, 1
     - APB3 response, may follow ``i_psel`` and ``i_penable`` within the access cycle
   * - ``o_ro_data``
     - out
     - 32
     - packet word, from a flop
   * - ``o_ro_valid``, ``o_ro_last``
     - out
     - 1
     - word valid and last word of a packet, from flops
   * - ``i_ro_ready``
     - in
     - 1
     - the receiver takes the word in every cycle with ``o_ro_valid`` and ``i_ro_ready`` high
   * - ``o_busy``
     - out
     - 1
     - store occupancy at or above ``BUSY_LEVEL``, from a flop
   * - ``o_irq``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)`` of the cycle before, low in the cycle after every reset edge

Every output is driven by a flop or by the voter of a triplicated flop, apart from the APB response.

Reset
-----

Reset follows the rules of the Veronica-AE interface specification, section Reset.
From the second cycle with ``i_rst_n`` low, ``o_ro_valid``, ``o_ro_last``, ``o_busy``, ``o_irq`` and ``o_pready`` are low and ``o_ro_data`` reads zero.
Link words, strobes, BCRs and L1As are ignored in every cycle with ``i_rst_n`` low.
Every register, setting, counter, descriptor and the event counter return to their reset values, and every stored packet is discarded.
The RAM contents are not cleared.
A ring row written before the reset never passes the row checks of a later copy: a row not written since the start is stale, and a row whose write a relock cut carries the cut mark (see Latency ring).
A packet cut by reset is not resumed, so a receiver finds the next packet by its header marker.
An APB access, a link word, a strobe or an L1A in the first cycle with ``i_rst_n`` high is taken as in the concentrator, and the timer is stopped until the first strobe.

Crossing timer and links
------------------------

The crossing timer, its relock and flush, the BCR, the link frame, the CRC-8 and the aligner are those of the Veronica-AE interface specification, sections Crossing timer, Link frames and Alignment, with the same ``BCR_DELAY``, ``LOCK_COUNT`` and ``UNLOCK_COUNT`` settings.
The crossing counter is 16 bits and wraps, and crossing 0 is the first crossing after the timer starts.
A frame belongs to the crossing in which its sixth word arrives.
A good frame is stored only when the aligner is locked after it and the timer runs, and when two good frames complete in one crossing the later one is kept.
A relock boundary ends its crossing as any boundary does, so the frame stored in the crossing that it ends goes into that crossing's row, and the flush of the event buffer discards no frame. It acts only on the row write and the copies that it cuts (see Latency ring and Ring reads).

A relock takes three strobes of its own, because the timer clears its count of strobes in a wrong phase at every relock boundary, so a strobe that counted towards one relock never counts towards the next.
After a relock boundary F, the three strobes of the next relock are on the pin in one wrong phase of the crossings that begin at F, the earliest in phase 0 of the first three (cycles F, F + 9 and F + 18).
The next relock boundary is therefore F + 19 at the earliest, and relock boundaries are at least 19 cycles apart.
The same holds for the first relock boundary after the start, because no strobe before the start counts.

We call the count of boundaries since the timer started, saturating at 1023, the start count S.
In crossing c (counted from 0 at the start) S equals c while c is below 1023.

Latency ring
------------

The ring keeps crossings 0 to 511 back, row r holding arrival crossing a with r = a mod 512.
Each module has 12 ring words per row, word w in sub-row w div 3 of the module's macro w mod 3.

.. list-table::
   :header-rows: 1

   * - word
     - content
   * - 0 to 9
     - bits 335 - 32w : 304 - 32w of the code vector C
   * - 10
     - [31:16] C[15:0], [15:4] frame BX, [3] frame present, [2] locked, [1:0] 0
   * - 11
     - [31:25] tag, bits 15:9 of the arrival crossing a, [24] cut mark, [23:12] 0, [11:0] BX of crossing a

C is the 336-bit vector of the 48 codes with cell 0 in bits 335:329, as in the link frame.
Frame present is set when a good frame of arrival crossing a was stored, and C and the frame BX are then that frame's; otherwise they are zero.
Locked is the aligner's lock state after every word that arrived in crossing a.
The BX of crossing a is the timer's BX of that crossing.

Row a is written in crossing a + 1.
With P the boundary of crossing a + 1, sub-row k of every module is written in cycle P + k (k = 0 to 3), so the tag is written last.
A relock boundary F with P < F <= P + 3 cuts the write, so the sub-rows from cycle F on are not written and keep their old contents.
In cycle F + 4 the ring then writes word 11 of row a for every module with the cut mark: tag a[15:9], bit 24 set and bits 23:0 zero.
The next relock boundary comes 19 cycles after F at the earliest (see Crossing timer and links), so the cut mark is always written before it.
A cut row therefore fails its tag check whatever the row held before, also when it was written before a reset with the same crossing number.
The cut mark takes a port cycle of every module's macro 2, so a relock boundary that cuts a row write also cuts the copy that starts there (see Ring reads).
The row writes of the new crossing start in cycle F as at any boundary.
No row is written before the timer starts.

Trigger
-------

``i_l1a`` high on the pin in cycle t is sampled in cycle s = t + 1 and belongs to the crossing c of cycle s.
A sampled L1A is an L1A error when the timer is stopped in cycle s, or when an earlier sampled L1A of crossing c was valid.
An L1A error is ignored apart from its count on ``L1A_ERR`` and ``IRQ_STATUS.L1A_ERR``.
Every other sampled L1A is valid.

A valid L1A takes the current event number, and the 24-bit event counter increments (wrapping).
It accepts crossing X = c - ``L1_LATENCY`` (modulo 65536), with the ``L1_LATENCY`` active in crossing c.
The L1A is accepted when the store occupancy in cycle s is below ``EVENTS``, and missed otherwise.

- An accepted event takes the next store slot. The k-th accepted event since reset (k from 0) uses slot k mod ``EVENTS``. The occupancy includes it from cycle s + 1.
- A missed event counts on ``MISS`` and sets ``IRQ_STATUS.MISS``, and it increments the miss field (8 bits, saturating at 255). The miss field goes into the header of the next accepted event and is then cleared.

``L1A`` counts every valid L1A, accepted or missed, and not the L1A errors.
``L1A``, ``MISS`` and ``L1A_ERR`` count in cycle s, and the event counter increments in cycle s, so a read of these or of ``EVENT_COUNT`` whose setup phase is in cycle s + 1 or later sees the new value.
The occupancy is the number of accepted events whose packet has not yet been read completely from the store (see Readout).
``o_busy`` is high in cycle t + 1 when the occupancy in cycle t is at or above the ``BUSY_LEVEL`` active in cycle t.

Copy
----

The copy of an accepted event runs on its own cycle count from P1, the first boundary after cycle s, which is the boundary of crossing c + 1.
Its settings are those active in crossing c + 1: every module's mode, thresholds and delay d.
An event is before the start when S < ``L1_LATENCY`` in crossing c.

Ring reads
~~~~~~~~~~

For an event that is not before the start, module m reads its 12 words of row a_m = X - 1 - d_m (modulo 65536), sub-row k in cycle P1 + 4 + k.
Word 11 of module 0 in row X is read in cycle P1 + 8 and gives the event BX.
A relock boundary F with P1 < F <= P1 + 8 cuts the copy.
A relock boundary F = P1 cuts the copy as well when F cuts a row write (see Latency ring), so the copy of an L1A sampled in a crossing of at most 3 cycles that a relock ends is cut.
A cut copy gives a header-only packet with the relock flag (see Packet), and its reads count nothing.
An event before the start reads no RAM and is never cut.

Each ring word is decoded with the SECDED code of the weight banks (Hsiao, 7 check bits in bits 38:32).
A single-bit error is corrected, and a double-bit error is flagged.

Event BX
~~~~~~~~

The event BX is bad when word 11 of module 0 in row X has a double-bit error, its tag is not X[15:9] or its cut mark is set.
The event BX is then 0 and the event header's BX-bad flag is set.
Otherwise the event BX is bits 11:0 of that word.
A double-bit error there counts one on ``RING_UNCORR``, and a single-bit error one on ``RING_CORR``.
A word without a double-bit error whose tag mismatches or whose cut mark is set counts nothing, so its single-bit error is not counted either.

Module checks
~~~~~~~~~~~~~

Every module whose mode is not off gets a subpacket with these flags, checked in this order.

1. Event before the start: no frame.
2. S < c - a_m in crossing c (row not written since the start): no frame and stale.
3. Word 11 has a double-bit error: double-bit error. It counts one on ``RING_UNCORR``.
4. The tag in word 11 is not a_m[15:9], or its cut mark is set: no frame and stale.
5. Otherwise the row is good. Any double-bit error in words 0 to 10 gives the double-bit error flag and counts one on ``RING_UNCORR``. Else any single-bit error in words 0 to 11 counts one on ``RING_CORR``.
6. For a good row without a double-bit error: frame present clear gives no frame, and locked clear gives unlocked. A frame present whose frame BX differs from the event BX gives BX mismatch.
7. When the event BX is bad, BX mismatch is set as well, in every case above except 1.

A module has cell data when none of its flags is set.
Every BX mismatch counts one on the module's ``BX_MISMATCH`` and sets its interrupt bit.
Its frame BX is the row's frame BX after step 6 when the row is good, has no double-bit error and frame present, and 0 otherwise.
``RING_CORR``, ``RING_UNCORR`` and ``BX_MISMATCH`` count in cycle P1 + 10 of the copy, so a read whose setup phase is in cycle P1 + 11 or later sees them.
``RING_UNCORR`` also sets ``IRQ_STATUS.RING_UNCORR``.

Zero suppression
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - mode
     - subpacket with cell data
   * - 0, off
     - none, and the module's bit is clear in the event header
   * - 1, raw
     - header word and the 48 codes packed
   * - 2, zero-suppressed
     - header word, a 48-bit bitmap in two words, and the codes of the kept cells packed

In zero-suppressed mode cell i is kept when its code is above ``THRESHOLD[i]``, both taken as unsigned 7-bit numbers.
A subpacket without cell data is its header word alone, in either mode, with kept count 0 and the module's mode in its mode field.
Kept codes are packed as 7-bit fields in cell order, the first in bits 31:25 of the first code word, continuous across words, and the last word is padded with zeros.
The bitmap has bit 31 - i of its first word for cell i (i < 32) and bit 31 - (i - 32) of its second word for cell i >= 32, and bits 15:0 of the second word are zero.
A raw subpacket has kept count 48 and 11 code words.

Packet
------

Words of one packet, in order:

.. list-table::
   :header-rows: 1

   * - word
     - bits
   * - header 0
     - [31:24] marker ``8'hEB``, [23:0] event number
   * - header 1
     - [31:20] event BX, [19:12] miss field, [11:9] module mask, [8:3] packet length, [2] BX bad, [1] relock, [0] before start
   * - subpacket header
     - [31:30] module, [29:18] frame BX, [17:12] kept count, [11:10] mode, [9:5] 0, [4] double-bit error, [3] stale, [2] BX mismatch, [1] unlocked, [0] no frame
   * - bitmap and codes
     - as under Zero suppression
   * - trailer
     - CRC-32 over every earlier word of the packet

- Subpackets follow the event header for every module with mode not off, module 0 first, and the module mask has bit m set for each of them.
- The packet length counts every word, headers and trailer included, from 3 to 45.
- The CRC-32 is the one of IEEE 802.3 (reflected polynomial ``0xEDB88320``, initial value and final XOR ``0xFFFFFFFF``), taken over the bytes of the earlier words, each word most significant byte first. For any byte string it equals ``zlib.crc32``.
- An event before the start has event BX 0, the before-start flag, and a header-only subpacket with the no-frame flag for every module whose mode is not off.
- A cut copy gives a three-word packet: both event header words with event BX 0, module mask 0, the relock flag as the only flag and the miss field of the event, and the trailer.
- An event before the start never has the BX-bad flag.

Event store
-----------

The store has two one-port macros with 256-bit words, and a store row is one word of each.
Word i of a packet sits in row i div 10 at word position j = i mod 10, so a packet takes R = ceil(length / 10) rows.
Row r of slot k is at address 5k + r of both macros.
Word position j is held in macro j div 5, in the 39-bit field at bits 39(j mod 5) + 38 to 39(j mod 5), with the packet word in the low 32 bits of the field and its 7 SECDED check bits in the top 7.
The upper 61 bits of every macro word are unused and written as zero.
A row is written whole in one cycle and read whole in one cycle.
The copy feeds its modules through one zero-suppression pipeline in successive cycles.
It writes row r of its packet in cycle P1 + 20 + r, r = 0 to R - 1, on its own cycle count and for every ``N_MODULES``.
The packet counts as stored, and the readout may take it, from cycle P1 + 20 + R.

Readout
-------

The readout reads the packets in slot order, one store row per read, into a read-ahead buffer of 20 words, and sends them through an output register with one skid register.
Cycle by cycle, for a cycle t:

- A read takes the next unread row of the oldest packet that has rows left to read. It is issued in cycle t when that packet is stored, no copy writes a store row in cycle t, and B(t) + I(t) + n <= 20. B(t) is the number of words in the buffer at the start of cycle t, I(t) the number of words of the row read in cycle t - 1 (0 if none), and n the number of packet words in the row to read.
- The words of a row read in cycle t enter the buffer at the end of cycle t + 1.
- After the read of the last row of a packet in cycle t, its slot is free and leaves the occupancy from cycle t + 1, and the next packet's first row may be read in cycle t + 1.
- The buffer gives one word in cycle t when B(t) > 0 and the skid register is empty at the start of cycle t.
- In the output stage, a word is taken in cycle t when ``o_ro_valid`` and ``i_ro_ready`` are high. When the output register is empty or taken in cycle t, it loads the skid word if there is one, else the word given by the buffer in cycle t, else it becomes empty, and the skid register then holds the word given by the buffer if the skid word moved on. When the output register is full and not taken, a word given by the buffer goes to the skid register.
- ``o_ro_valid`` is high while the output register holds a word, and ``o_ro_last`` marks the last word of a packet, by the packet length that the copy wrote into the event's descriptor.

Each word read is decoded.
A single-bit error is corrected and counts one on ``STORE_CORR``.
A word with a double-bit error is sent as zero and counts one on ``STORE_UNCORR``, and sets ``IRQ_STATUS.STORE_UNCORR``, so the receiver's CRC check fails for that packet while the framing holds.
These count in cycle t + 1 for a row read in cycle t, so a read whose setup phase is in cycle t + 2 or later sees them.

With the store empty and ``i_ro_ready`` high throughout, the first header word of an event is on the port in cycle P1 + 23 + R.
For a 45-word packet and an L1A sampled at a boundary, that is 37 cycles after the sampled cycle s.
The one exception is a one-row packet followed by a copy that a relock boundary in P1 + 1 starts.
That copy writes its row in P1 + 21, where the first read of the packet would fall, so the read waits a cycle and the first word is on the port in P1 + 25.

Settings and apply
------------------

Software writes the shadow settings and then ``APPLY``.
The apply is pending from the access cycle a of the ``APPLY`` write until the first boundary X at least 3 cycles later, with the rules of the Veronica-AE interface specification, section Configuration and swaps, for a stopped timer and a relock boundary.
At X every shadow setting becomes active together, so crossing X and later crossings use the new values, and a read of an active setting whose setup phase is in cycle X returns the new value.
``APPLY_STATUS`` reads the apply as no longer pending in cycle X, and an ``APPLY`` write whose access cycle is X starts the next apply.
There are no checks at X, because every field is checked at its write.
While the apply is pending, and in cycle X itself, writes to shadow settings stall, so a stalled write completes in cycle X + 1 at the earliest.
An ``APPLY`` write while an apply is pending returns PSLVERR and is ignored, and an ``APPLY`` write of 0 does nothing.

Registers
---------

All registers are 32 bits and reads of unused bits return 0.
PSLVERR is returned for an unmapped address, a write to a read-only register, a module page m >= ``N_MODULES``, an ``APPLY`` write while an apply is pending, and a write with a field out of its range (mode 3, delay 7, ``L1_LATENCY`` outside 8 to 500, ``BUSY_LEVEL`` above ``EVENTS``).
An access with PSLVERR changes nothing, completes in its first access cycle and reads zero.
The range check looks at the bits of the field alone.
Reads of the write-only registers ``CTRL`` and ``APPLY`` return zero without PSLVERR.
A read returns the value its register holds in the cycle of the setup phase.
Reads and writes that do not stall complete in their first access cycle, except an access phase in the first cycle with ``i_rst_n`` high, which completes in the second.
Counters are 16 bits, saturate at ``0xFFFF`` and are cleared by ``CTRL.CLEAR``, and a counter event in the same cycle as the clear is lost.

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
     - ``0x56414502``
   * - 0x004
     - ``PARAMS``
     - RO
     - [3:0] ``N_MODULES``, [15:8] ``EVENTS``
   * - 0x008
     - ``CTRL``
     - WO
     - [2:0] ``REALIGN`` per module (bits of modules that do not exist are ignored), [8] ``CLEAR`` counters; writing 1 acts once, reads return 0
   * - 0x00C
     - ``APPLY``
     - WO
     - [0] apply
   * - 0x010
     - ``APPLY_STATUS``
     - RO
     - [0] pending
   * - 0x014
     - ``STATUS``
     - RO
     - [2:0] locked, [12] timer running, [13] ``o_busy``, [21:16] occupancy
   * - 0x018
     - ``IRQ_STATUS``
     - W1C
     - [0] ``STROBE``, [1] ``L1A_ERR``, [2] ``MISS``, [3] ``RING_UNCORR``, [4] ``STORE_UNCORR``, [5] ``SEU``, [8 + m] lock loss, [12 + m] CRC error, [16 + m] BX mismatch
   * - 0x01C
     - ``IRQ_ENABLE``
     - RW
     - same bits as ``IRQ_STATUS``, reset 0
   * - 0x020
     - ``EVENT_COUNT``
     - RO
     - [23:0] the next event number
   * - 0x040
     - ``G_L1_LATENCY``
     - RW
     - [8:0] ``L1_LATENCY``, 8 to 500, reset 100
   * - 0x044
     - ``G_BCR``
     - RW
     - [3:0] ``BCR_DELAY``, reset 0
   * - 0x048
     - ``G_LINK``
     - RW
     - [3:0] ``LOCK_COUNT`` reset 3, [7:4] ``UNLOCK_COUNT`` reset 3
   * - 0x04C
     - ``G_BUSY``
     - RW
     - [5:0] ``BUSY_LEVEL``, 0 to ``EVENTS``, reset ``EVENTS``
   * - 0x060 to 0x06C
     - active copies of 0x040 to 0x04C
     - RO
     - active values
   * - 0x080 to 0x0A4
     - global counters
     - RO
     - ``L1A``, ``MISS``, ``L1A_ERR``, ``RING_CORR``, ``RING_UNCORR``, ``STORE_CORR``, ``STORE_UNCORR``, ``SEU``, ``STROBE_ERR``, ``RELOCK_CUT``, in that order at 4-byte steps

The interrupt bits are set by their events and cleared by writing 1, and an event in the same cycle as the clear leaves the bit set.
``STROBE`` is set by a strobe error, lock loss and CRC error by the aligner events of the Veronica-AE interface specification, section Alignment, and ``SEU`` by any SEU count.
A strobe error on the pin in cycle t counts on ``STROBE_ERR`` and sets ``IRQ_STATUS.STROBE`` in cycle t + 1, where the timer samples it, so a read whose setup phase is in cycle t + 2 or later sees it.
``RELOCK_CUT`` counts each cut copy in cycle P1 + 10.
``IRQ_ENABLE`` stores only the bits of modules that exist.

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
     - [1:0] mode (0 off, 1 raw, 2 zero-suppressed), [6:4] delay d, 0 to 6; reset mode 2, delay 0
   * - 0x40 to 0x6C
     - ``THRESHOLD``
     - RW
     - word w holds cells 4w to 4w + 3, cell 4w + b in bits 8b + 6 : 8b; reset 0
   * - 0x80
     - active ``MODE``
     - RO
     - active value
   * - 0xC0 to 0xEC
     - active ``THRESHOLD``
     - RO
     - active values
   * - 0xF0 to 0xFC
     - counters
     - RO
     - 0xF0 ``SEU``, 0xF4 ``CRC_ERR``, 0xF8 ``BX_MISMATCH``, 0xFC ``LOCK_LOSS``

Radiation tolerance
-------------------

Every FSM, counter, pointer, descriptor, setting and the event counter is held in three copies that are voted and refreshed every cycle.
The groups are the modules (their aligner, their capture and write flags in the input unit, and their settings) and the global group (everything else).
RAM words carry SECDED, and data registers (capture and write registers, the copy's data path and the read-ahead buffer) have one copy.

An upset in cycle u changes one copy of a register after the rising edge that starts cycle u, and the edge that ends cycle u repairs it.
A testbench makes one by inverting a bit of ``copy_r`` at the falling edge of cycle u (see Fault injection points).
A cycle with a copy mismatch in any register of a group counts one SEU on that group's counter and sets ``IRQ_STATUS.SEU`` in that cycle, so an upset in cycle u takes effect at the end of cycle u like every other counter event:

- a read whose setup phase is in cycle u + 1 or later sees the count and the bit, and a read set up in cycle u sees neither,
- with ``IRQ_ENABLE.SEU`` set, ``o_irq`` is high from cycle u + 2,
- a write-1-to-clear of ``IRQ_STATUS.SEU`` whose access cycle is u leaves the bit set, and a ``CTRL.CLEAR`` whose access cycle is u loses the count (see Registers).

Upsets of one cycle count once for every group that they hit.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - two sampled L1As in one crossing
     - the first is taken, the second is an L1A error
   * - L1A with a full store
     - the event number is used, the event is missed and counted, and the next accepted header reports it
   * - store write and readout read
     - the write takes the cycle and the read waits
   * - relock and a ring row write
     - the sub-rows from the relock boundary on are not written, and the cut mark written in cycle F + 4 makes the row fail its tag check
   * - relock and a copy's ring reads
     - the event is sent as a header-only packet with the relock flag, also for a copy starting at a relock boundary that cuts a row write
   * - settings change and a copy
     - the copy keeps the settings of its crossing c + 1 to its end
   * - apply and a shadow write
     - the write stalls until cycle X + 1
   * - event and write-1-to-clear of the same interrupt bit
     - the bit stays set
   * - realign command and a link word of that module in its access cycle
     - the word is dropped, as in the concentrator

Fault injection points
----------------------

Testbenches inject upsets through these names only.

.. list-table::
   :header-rows: 1

   * - target
     - name
   * - any triplicated register
     - ``copy_r`` inside every ``vae_tmr_reg`` instance
   * - ring word w of module m, row r
     - ``u_ring.g_macro[3m + w mod 3].u_ram.mem_r[4r + w div 3]``, 39 bits, data in bits 31:0
   * - store word i of slot k, with j = i mod 10
     - ``u_store.g_macro[j div 5].u_ram.mem_r[5k + i div 10]``, bits 39(j mod 5) + 38 : 39(j mod 5), data in the low 32 of them

The RAM models start from unknown contents, so a testbench that starts them at random values must do so through these names or the simulator's random initial state.
