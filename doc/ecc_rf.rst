Field register file
===================

``rpk_ecc_rf`` holds the field elements of the elliptic-curve engine: 32
registers of eight 64-bit words, 256 words in all, word 0 least significant.
A curve uses s = 4 or 6 words of a register, and a plain product or the
blinded scalar uses up to s + 2.

We keep the words in flops (16,384 of them) rather than behind
``rpk_rf_1r1w`` banks. Every word has its own write enable and every port
has its own read multiplexer, so the file has enough ports for all its users
at once: nothing ever waits, and no register placement has to be checked
against the routine table. This matters most for the two multipliers, which
take their stream words in fixed slots and cannot stall. Each read is a
registered 256:1 word multiplexer, which fits the 400 MHz clock.

The words are held in eight banks of four registers (``rpk_ecc_rf_bank``),
so that each bank can be laid out as a block. A bank takes every write port
with an enable decoded from the upper three address bits and has a 32:1
word multiplexer for each of the seven read ports. The file selects the
bank outputs of each read with an 8:1 multiplexer, applies the same-cycle
write bypass and registers the result, so the banks change no port timing.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Port
     - Interface
     - Use
   * - ``ctl``
     - ``rpk_ecc_rf_if.rf``
     - s of the decoded job (``words``), clear
   * - ``mont0_port``
     - ``rpk_ecc_rf_port_if.rf``
     - stream reads and result writes of ``mont0``
   * - ``mont1_port``
     - ``rpk_ecc_rf_port_if.rf``
     - stream reads and result writes of ``mont1``
   * - ``alu_port``
     - ``rpk_ecc_rf_port_if.rf``
     - operand reads and result writes of the ALU
   * - ``dma_port``
     - ``rpk_spad_if.responder``, ``Aw = HalfAw``
     - operand loads and result stores through the DMA window

Unit ports
----------

A unit port reads two registers (``rd_reg_a``, ``rd_reg_b``) at one word
index (``rd_word``) per cycle while ``rd_en`` is high. The words appear on
``rd_data_a`` and ``rd_data_b`` in the next cycle (``RfReadLat`` = 1) and
stay there until the next read. A read returns the word as it stands after
the writes of its own cycle, so a word written in the cycle it is read comes
through a bypass. A chained product can therefore stream a result word in the
cycle the other instance writes it.

A unit port writes one word per cycle (``wr_en``, ``wr_reg``, ``wr_word``,
``wr_data``), and the write is never refused. The sequencer never lets two
ports write one word in the same cycle. If it did, mont0 would win over
mont1, mont1 over the ALU and the ALU over the DMA, and the checker fires.

DMA window
----------

The DMA port takes one request per cycle, and ``gnt`` equals ``req`` except
in the cycle of a clear pulse and the clearing cycle after it. Read data
comes with ``rvalid`` exactly ``PortReadLat`` (2) cycles after the granting
cycle. The first cycle registers the decoded word address and the second
the word. A word address selects a window region with bits 10 to 6 and an
index with bits 5 to 0.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Address
     - Region
     - Target
   * - 0x000
     - scalar
     - index i below 8 is word i of ``RegK``
   * - 0x040
     - P
     - index i below s is word i of ``RegPy``, s to 2s - 1 is word i - s of
       ``RegPx``
   * - 0x080
     - Q
     - ``RegQy`` and ``RegQx`` in the same way
   * - 0x0C0
     - out
     - ``RegOutY`` and ``RegOutX`` in the same way

A write anywhere else is dropped and a read anywhere else returns zero. The
point regions follow the DMA's big-endian load of x followed by y, which
leaves y in the low words. s comes from ``ctl.words``, which must hold the
decoded job's s before the first load.

Clear
-----

A pulse on ``ctl.clear`` zeroes every register, the six unit read registers
and the DMA read register at the end of the next cycle, in which
``ctl.clearing`` is high. The clear takes priority over every write of that
cycle. A DMA read granted in the cycle before the pulse still returns its
word, in the clearing cycle.

Only control state is reset: ``ctl.clearing`` and the DMA read valid
stages. The register words are not, which is why the sequencer starts a
clear after every reset.

Checker
-------

``rpk_ecc_rf_checker`` (dv/checkers) is bound into every ``rpk_ecc_rf`` and
asserts:

- that no two writers write one word in the same cycle,
- that every multiplier write is in its word in the next cycle, because a
  multiplier has no way to retry,
- that every unit read returns the word as it stands after its own cycle,
  which checks the bypass,
- that every word is zero after a clear and that ``clearing`` follows the
  pulse by one cycle,
- the DMA port rules: grant only with a request and outside a clear, a grant
  for every request outside a clear, and read data exactly ``PortReadLat``
  cycles after a granted read.

The register file is tested together with the multipliers by the unit
testbench in dv/unit/ecc_mul (Field multipliers, section Verification).
