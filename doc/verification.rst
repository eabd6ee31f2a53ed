Verification
============

The testbench and the reference model are written from the interface specification alone.
A Python scenario generator writes a stimulus file and an expectation file for each test case.
The SystemVerilog testbench plays the stimulus through bus-functional models of the module links and the APB master, and compares every lane word of every crossing, and every register read, with the expectation file.
The expected values come from the bit-exact reference model in ``dv/model``.

Stimulus and expectation files
------------------------------

Both files are plain text with one command per line.
Fields are separated by single spaces, numbers are decimal unless written as hexadecimal without a prefix where marked (hex).
Lines starting with ``#`` are comments.
Times are given as testbench crossing k and phase p, where testbench crossing 0 starts with the first ``i_bx_strobe`` the testbench drives, and the testbench drives the strobe at every phase 0 unless told otherwise.
The testbench counts its own crossings from its own strobe pattern, so its numbering does not restart after a DUT reset.
Commands for the same cycle are applied in file order.
The testbench holds ``i_rst_n`` low from the start of simulation and releases it so that the first cycle with ``i_rst_n`` high is nine cycles before testbench crossing 0 phase 0.
Nothing else is driven before crossing 0, and the scrubber schedule of the model counts from that first cycle.
Those nine cycles are crossing -1, so a command may give k = -1 (a frame sent ahead of crossing 0, for example).
The testbench keeps its crossings at exactly nine cycles, so after the design relocks its phase 0 falls elsewhere in the testbench crossing and the expectation marks those crossings with ``D``.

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
     - ``i_bcr`` high for one cycle
   * - ``S k p``
     - extra strobe at crossing k phase p
   * - ``N k``
     - no strobe at phase 0 of crossing k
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
     - the lane words (hex) with ``o_lane_strobe`` at phase 0 of testbench crossing k
   * - ``Z k``
     - no lane strobe at crossing k, and all lanes zero
   * - ``A i data mask err``
     - the i-th APB operation (counting from 0, writes included) returns ``o_prdata & mask == data`` for a read (hex) and ``o_pslverr == err``
   * - ``I k level``
     - ``o_irq`` equals level at phase 0 of crossing k
   * - ``D k``
     - lanes and lane strobe of crossing k are not compared, and a missing strobe is not an error (only after a relock, with the reason in a comment)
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
The model uses mask 0 or a partial mask for values that the specification leaves to the pipeline timing, such as ``WERR_CORR`` while single-bit errors sit in the active bank.

The testbench fails a case at the first mismatch it reports after 20 mismatches, at a missing lane strobe, at an APB access that does not finish within 64 cycles, or when its cycle watchdog expires.

Testbench
---------

The testbench (``dv/tb``) is built by Verilator with ``N_MODULES`` and ``N_LANES`` from the ``P`` line.
It drives its inputs one time unit after the rising edge and samples the outputs at the falling edge, so a combinational ``o_pready`` is seen in the cycle it is asserted.
Idle link and APB cycles carry random data.
Frames of one link may interleave through their gaps, but two words of one link in the same cycle make the case fail.

Beyond the ``L``, ``Z``, ``A``, ``I`` and ``C`` lines, every case checks these rules of the specification:

- In every cycle with ``i_rst_n`` low, the first one included, ``o_pready``, ``o_lane_strobe`` and ``o_irq`` are low and the lanes are zero.
- The lane words of an ``L`` crossing are held for its nine cycles with ``o_lane_strobe`` low after phase 0, unless a reset falls into the crossing or the next crossing is a ``D`` crossing. The lanes of a ``Z`` crossing are zero in all nine cycles.
- An APB access that meets no reset completes within 36 cycles of its setup phase.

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
A ``V`` command inverts the bit of ``u_cfg.u_wbank.mem_r[bank][word]`` at the falling edge.

``python3 dv/run_tests.py`` builds the testbench once per parameter pair in the build folder (``--build``, default ``/work/build/tb``), generates every case and runs it with ``+verilator+rand+reset+2``.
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

The model refuses stimulus that the testbench cannot play or whose outcome the specification leaves open:

- two words on one link in the same cycle;
- a read of ``TRUNC`` or ``FIXED_DISCARD``, a ``CTRL.CLEAR`` write, or an ``IRQ_STATUS`` access that covers a truncation bit, while a count of that counter may still land.

A drop at the allocation of crossing c may be counted in any cycle of crossing c - 1, and a drop at write in any cycle of the crossing that writes the record.
The discards of an L decrease at X may be counted up to crossing X + L_old.
The model adds two cycles to each of these windows for the counter register, and cases read these counters only after their traffic has drained.

Open cases of the specification
-------------------------------

The cases that the specification first left open are settled in its Details section, and the model follows them.
Where the specification leaves a cycle within a crossing free (when a drop or a fixed discard reaches its counter), the model refuses any read of that counter inside the window, so no case depends on it.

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
     - stalled APB access, PSLVERR, interrupt, SEU in the global group and in a module group
