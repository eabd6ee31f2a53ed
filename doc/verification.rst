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

Stimulus commands (``stim.txt``):

.. list-table::
   :header-rows: 1

   * - command
     - meaning
   * - ``P n_modules n_lanes``
     - first line, the parameters the case was generated for
   * - ``F k p m gaps word0 .. word5``
     - send a frame on module m, first word at crossing k phase p; bit i of gaps (decimal) inserts one idle cycle before word i; words in hex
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
     - lanes of crossing k are not compared (only after a reset or relock, with the reason in a comment)

The testbench fails a case at the first mismatch it reports after 20 mismatches, at a missing lane strobe, at an APB access that does not finish within 64 cycles, or when its cycle watchdog expires.
