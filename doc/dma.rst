DMA
===

``rpk_dma`` is the engine's only AXI4 manager. It fetches descriptors, loads
big-endian operands into the working half of the scratchpad, stores results
back as big-endian byte strings and writes completion records. The data bus is
128 bits wide, addresses are 40 bits and every transaction uses ID 0.

Structure
---------

A command is first taken into a one-entry command register. From there it is
dispatched to the read side (FETCH, LOAD) or the write side (STORE, RECORD).
Each side keeps its own command queues and runs its commands in order.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``rpk_dma``
     - command register, dispatch, command queues, outstanding-AR count,
       scratchpad port mux, done, idle and commit-point outputs
   * - ``rpk_dma_burst``
     - splits a command into INCR bursts (one instance for AR, one for AW)
   * - ``rpk_dma_load``
     - R beat queue, descriptor capture, load aligner, scratchpad writes
   * - ``rpk_dma_store``
     - scratchpad reads, store aligner, W beat assembly
   * - ``rpk_dma_write``
     - W channel, zero-strobe drain, B responses, write-side done
   * - ``rpk_dma_fifo``
     - small flop FIFO used for every queue
   * - ``rpk_dma_pkg``
     - internal widths, command records and the byte-swap helper

We keep reads and writes apart. A command of the other kind is dispatched only
when every earlier command has ended. This keeps the done pulses in command
order without a reorder buffer, and it keeps a STORE from reading words that an
earlier LOAD has not yet written. Commands of one kind overlap freely, so LOAD
A, LOAD B and LOAD N queued back to back share the eight outstanding ARs.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``ctl`` (``rpk_dma_if.dma``)
     - in/out
     - commands, done and errors, descriptor, abort, idle, ``record_issued``
   * - ``spad`` (``rpk_spad_if.requester``, ``Aw = HalfAw``)
     - out/in
     - one 64-bit word per cycle into the working half
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - out/in
     - AXI4 write channels
   * - ``m_axi_ar*``, ``m_axi_r*``
     - out/in
     - AXI4 read channels

Every AR and AW carries these fixed attributes:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - AxID
     - 0
   * - AxSIZE
     - 3'b100 (16 bytes)
   * - AxBURST
     - INCR
   * - AxLOCK
     - 0
   * - AxCACHE
     - 4'b0010
   * - AxPROT
     - {0, ``cmd.nonsecure``, 0}

Commands
--------

.. list-table::
   :header-rows: 1

   * - Command
     - Transfer
     - done pulses
   * - FETCH
     - one 4-beat read at a 64-byte aligned address. Byte k of memory lands
       at ``desc_data[8k+7:8k]``.
     - with ``desc_valid``
   * - LOAD
     - ``len`` bytes (0 to 512) at any byte address into words ``base`` to
       ``base + words - 1``, zero-filled above the operand
     - after the last scratchpad write is granted
   * - STORE
     - the low ``len`` bytes (1 to 512) of words ``base`` upward, written at
       any byte address with WSTRB set on exactly those bytes
     - after the last B response
   * - RECORD
     - one 16-byte beat at a 16-byte aligned address, all strobes set
     - after its B response

Bursts have at most 16 beats and never cross a 4 KiB boundary. A 512-byte
operand at an odd address needs 33 beats, so it becomes three bursts, or four
when it straddles a page. At most eight ARs and eight AWs are outstanding. An
address counts from the first cycle of its VALID until its last R beat or its
B response.

``record_issued`` is asserted in the first cycle of the RECORD's AWVALID and
stays asserted until the next command is accepted.

Alignment
---------

The operand is a big-endian byte string, so the first byte in memory is the
most significant. The load aligner cuts each R beat into two 8-byte chunks and
forms one little-endian word from the previous chunk and the current one with a
byte shift and a byte swap. The shift is fixed for the whole command (operand
address plus the byte count of the top word, modulo 8). Words leave from the
top word down, and bytes in front of the operand in the first beat are cleared,
so the top word reads its missing high bytes as zero. Zero-fill words are
written first, while the first read is still in flight.

The store aligner runs the same steps in reverse. Words are read from the top
word down, byte-swapped and shifted into a 16-byte window. The low half
completes a chunk together with the carry from the previous word, and the high
half becomes the next carry. Two chunks make one W beat. Strobes come from
the chunk index alone, and bytes without a strobe are driven as zero.

Both aligners move one word per cycle, which is one beat every two cycles. The
unit testbench's throughput test measured 68 cycles from the first R beat to
done for a 32-beat LOAD, and 62 cycles from the first to the last W beat of a
32-beat STORE, with a memory that is always ready (``make unit``).

Errors
------

An R beat or B response with SLVERR or DECERR marks the command that owns it.
The done pulse then carries ``err``, ``err_write`` (set for STORE and RECORD)
and the first error response seen. A LOAD with an error still takes all of its
beats and writes them to the scratchpad as received.

Abort
-----

While ``ctl.abort`` is high, ``cmd_ready`` is low and no new AR or AW is
presented. An AR or AW that is already valid is held until it is accepted,
because AXI does not allow a valid address to be withdrawn.

- Every AW counts as owing data from the first cycle of its AWVALID. Each W
  beat it still owes goes out with WSTRB = 0 and the right WLAST. W beats are
  sent without waiting for AWREADY, because a subordinate may wait for WVALID
  before it raises AWREADY.
- A W beat that is already valid keeps its data and strobes until it is
  accepted.
- R beats still owed are taken and dropped, and B responses are taken.
- Once nothing is owed, every command still open ends with its done pulse,
  one per cycle and in order. A FETCH that ends this way has no
  ``desc_valid``, and a LOAD may have written only part of its words.

``ctl.idle`` is high when no command is held or queued, no scratchpad write is
pending and no AXI transaction is open.

Reset
-----

Every control flop has a synchronous reset. AWVALID, ARVALID, WVALID, RREADY
and BREADY are also masked with ``rst_n``, so they are low for the whole
reset, including its first cycle, and no beat is taken while the DMA is in
reset. A reset drops every open command without a done pulse, so the
interconnect port must be reset with the block.

Limits
------

- ``len`` is taken modulo 1,024, so LOAD and STORE lengths above 512 are outside
  the contract. A STORE of zero bytes is also outside the contract.
- During an abort, errors are reported on the oldest command still open,
  because beats are no longer matched to commands.
- A STORE waits for every earlier LOAD to end. The host never needs the
  overlap, because a result is stored only after its job has run.
- A scratchpad read request is withdrawn without a grant only when an abort
  starts.

Verification
------------

The unit testbench (``dv/unit/dma``) runs the DMA against its own AXI4 memory
model and a scratchpad model. Expected bytes and words are computed in the
testbench from a byte-level big-endian model of the operand, never from the
design. The memory model answers with random latency and random ready and valid
gaps, can hold AWREADY until W data has arrived, and returns SLVERR or DECERR on
a configurable range of lines. It also checks burst attributes, 4 KiB
crossings, the eight-transaction limits and WLAST against each accepted AW.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - fetch
     - 17 FETCHes, including the last descriptor of a page
   * - load_lengths
     - LOAD of every length 0 to 512 with rotating offsets and zero fill, then
       lengths 1 to 24 and 500 to 512 at each offset 0 to 15
   * - store_lengths
     - the same sweep for STORE with lengths 1 to 512, with guard bytes on
       both sides
   * - page_crossing
     - LOAD and STORE starting 1 to 48 bytes below a 4 KiB boundary
   * - queued_loads
     - four LOADs queued at 150 to 200 cycles of read latency, checks that
       exactly eight ARs were open at the peak
   * - errors
     - SLVERR and DECERR on FETCH, LOAD, STORE and RECORD, and on one command
       of a queue of overlapping LOADs or STOREs
   * - records
     - STORE and RECORD pairs with the commit-point checks
   * - abort_reads
     - abort with eight ARs open, then a clean LOAD
   * - abort_store
     - abort during a 512-byte STORE with W backpressure and an AW not yet
       accepted, then a clean STORE and RECORD
   * - reset
     - reset during a LOAD and during a half-sent STORE, with the memory reset
       too, each followed by a command in the first cycle after reset. In
       every reset cycle of the run, ARVALID, AWVALID, WVALID, RREADY and
       BREADY must be low
   * - throughput
     - the beat-rate check above
   * - random
     - 300 random commands with random timing and AxPROT, drained after each
   * - mixed_queue
     - 200 random commands queued back to back
   * - abort_sweep
     - a FETCH and two LOADs, then a STORE and a RECORD, each group aborted
       0 to 119 cycles after its last command was accepted, with random
       memory timing. Every abort must end with all done pulses and nothing
       open, and a clean LOAD, STORE and RECORD after it must be exact. At
       least half of the aborts must meet open work, and some W beats must
       go out with zero strobes

``dv/unit/dma/run.sh`` builds the testbench and runs seeds 1, 2 and 3. Every
test prints one ``RESULT`` line, and the run passes only on
``RESULT PASS dma_unit``.

``rpk_dma_checker`` is bound to ``rpk_dma`` and ``rpk_dma_fifo_checker`` to every
``rpk_dma_fifo``. They assert:

- VALID held and payload stable until READY on AR, AW and W
- no AR or AW crossing 4 KiB, and no burst longer than 16 beats
- at most eight ARs and eight AWs outstanding, counted from the first VALID
  cycle
- no R beat or B response without an open address
- every W beat belongs to an AW already presented (stricter than one burst
  ahead), and WLAST on exactly the last beat of each burst
- done only with an open command, in command order, with the error kind that
  fits the command, and ``desc_valid`` only for a FETCH at the head
- ``cmd_ready`` low during abort, ``idle`` only with nothing open
- ``record_issued`` rising only with AWVALID and an open RECORD
- scratchpad writes only with a LOAD open and reads only with a STORE open
- no FIFO overflow or underflow
