Ruacana-PKE interface
=====================

Ruacana-PKE computes modular exponentiations and products for odd moduli of
2 to 4,096 bits. Firmware writes 64-byte descriptors into rings in system
memory and rings a doorbell. The engine fetches each descriptor over AXI4,
loads its operands, runs the job on two 64-bit-word Montgomery multipliers and
writes a 16-byte completion record into the ring's completion area. Jobs run
one at a time. Everything runs on ``clk`` with one synchronous active-low
reset ``rst_n``.

This note is the contract at the block's ports. Unit internals are in the unit
notes.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``test_en``
     - in
     - 1
     - Scan-test enable, forces every clock gate open.
   * - ``paddr``
     - in
     - 12
     - APB4 byte address.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control.
   * - ``pwdata``
     - in
     - 32
     - APB4 write data.
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes. Writes must have all four set.
   * - ``pprot``
     - in
     - 3
     - APB4 protection. ``pprot[1]`` low marks a secure access.
   * - ``pready``, ``prdata``, ``pslverr``
     - out
     - 1, 32, 1
     - APB4 response.
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - AXI4 manager write channels: 40-bit address, 128-bit data, 4-bit ID
       (always 0), ``awlen``, ``awsize``, ``awburst``, ``awlock``,
       ``awcache``, ``awprot``.
   * - ``m_axi_ar*``, ``m_axi_r*``
     - 
     - 
     - AXI4 manager read channels, same widths.
   * - ``km_req``
     - out
     - 1
     - Key manager: the engine is ready to take a key stream.
   * - ``km_valid``, ``km_data``, ``km_last``
     - in
     - 1, 64, 1
     - Key manager stream.
   * - ``km_ready``
     - out
     - 1
     - Key manager stream ready.
   * - ``trng_valid``, ``trng_data``
     - in
     - 1, 64
     - Random words.
   * - ``trng_ready``
     - out
     - 1
     - Random word taken.
   * - ``qreqn``
     - in
     - 1
     - Q-Channel quiescence request, asynchronous.
   * - ``qacceptn``, ``qdeny``, ``qactive``
     - out
     - 1
     - Q-Channel response.
   * - ``irq``
     - out
     - 1
     - Interrupt, level, high while any ring has an enabled status bit set.

In this build the key-manager and TRNG ports are held at their idle values
(``km_req``, ``km_ready`` and ``trng_ready`` low). The block never grants
quiescence: ``qacceptn`` stays high, ``qactive`` stays high, and every
request is denied (``qdeny`` follows the synchronized inverse of ``qreqn``, so
it rises a few cycles after ``qreqn`` falls and falls a few cycles after it
rises again).

Operation
---------

Firmware sets up a ring while it is disabled (descriptor base, completion
base, size), enables it, writes descriptors at consecutive indices and writes
the index after the last one to the ring's producer register. A ring has work
while its producer index differs from its consumer index. The scheduler picks
rings with work round-robin, fetches the descriptor at the consumer index and
runs it. When the job's completion record has been written and its write
response has returned, the consumer index advances by one (modulo the ring
size), the ring's DONE status bit is set, and the next job may start.

A descriptor is consumed exactly once, whatever its outcome. Every fetched
descriptor gets exactly one completion record at its own index, unless a reset
intervenes. Jobs of different rings never overlap, and jobs of one ring
complete in order.

A job proceeds in this order:

1. Fetch the 64-byte descriptor (one 4-beat burst).
2. Decode. A descriptor that fails a decode check gets its record with the
   reject status, and no operand is read.
3. Load the operands the opcode uses (see `Opcodes`_).
4. Compute. The operand checks of the opcode run first. A failed check ends
   the job with its status and stores nothing.
5. On ``OK``, store the result at the output address.
6. Write the completion record at the same index in the completion area.

Every AXI transaction of a job carries the ring's security in
``AxPROT[1]`` (high for a non-secure ring), with the value the ring had when
the job was fetched.

Registers
---------

The APB port has no wait states: ``pready`` is high in every access phase and
low outside transfers. Registers are 32 bits wide and word aligned. An access
to an unmapped or unaligned address (``paddr[1:0]`` not 0), a write with
``pstrb`` other than ``4'b1111``, a write to a read-only register, or a write
that a rule below forbids completes with ``pslverr`` high and changes
nothing. A read with ``pslverr`` returns 0. Reserved bits read as 0 and are
ignored on writes, except in ``SIZE`` and ``PROD``, where a write with any
bit set outside the field gives ``pslverr``. A read of the write-only
``ABORT`` register returns 0 without ``pslverr``.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x52504B01.
   * - 0x004
     - ``CAPS``
     - RO
     - [3:0] rings (4), [7:4] slots (8), [20:8] maximum modulus bits (4096).
   * - 0x008
     - ``STATUS``
     - RO
     - [0] ``SWEEP``: a scratchpad sweep runs (the reset sweep included).
       [1] ``BUSY``: a job runs. [3:2] ring of the running job, 0 when none
       runs. Readable by every access.
   * - 0x00C
     - ``IRQ_SUMMARY``
     - RO
     - Bit r is ring r's ``IRQ_STATUS & IRQ_ENABLE`` reduced by OR. Bits of
       secure rings read as 0 for a non-secure access.

Ring registers
~~~~~~~~~~~~~~

Ring r (0 to 3) occupies offsets ``0x100 + 0x40*r`` to ``0x13F + 0x40*r``.
Offsets below are relative to the ring's base.

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``DESC_BASE_LO``
     - RW, locked
     - [31:6] descriptor ring base address bits 31:6. Bits 5:0 read 0.
   * - 0x04
     - ``DESC_BASE_HI``
     - RW, locked
     - [7:0] base address bits 39:32.
   * - 0x08
     - ``CPL_BASE_LO``
     - RW, locked
     - [31:4] completion ring base address bits 31:4. Bits 3:0 read 0.
   * - 0x0C
     - ``CPL_BASE_HI``
     - RW, locked
     - [7:0] completion base bits 39:32.
   * - 0x10
     - ``SIZE``
     - RW, locked
     - [3:0] log2 of the entry count, 2 to 10. Other values give
       ``pslverr``. A write also sets ``PROD`` and ``CONS`` to 0 and the
       phase to 1. Resets to 2.
   * - 0x14
     - ``CTRL``
     - RW
     - [0] ``ENABLE``. [1] ``SECURE``, locked, written only by a secure
       access.
   * - 0x18
     - ``PROD``
     - RW
     - [9:0] producer index (doorbell). A value at or above the entry count
       gives ``pslverr``.
   * - 0x1C
     - ``CONS``
     - RO
     - [9:0] consumer index.
   * - 0x20
     - ``IRQ_STATUS``
     - W1C
     - [0] ``DONE``: a record was written. [1] ``ERROR``: a record write
       failed and the ring halted.
   * - 0x24
     - ``IRQ_ENABLE``
     - RW
     - [0] ``DONE``, [1] ``ERROR``.
   * - 0x28
     - ``ABORT``
     - WO
     - Writing 1 to bit 0 aborts the ring. Writing 0 does nothing.
   * - 0x2C
     - ``RING_STATUS``
     - RO
     - [0] ``ACTIVE``: a descriptor of this ring has been fetched and its
       record's write response has not returned. [1] ``HALTED``. [2] current
       phase.

Access rules:

* A ring whose ``SECURE`` bit is set can be accessed only by secure accesses.
  A non-secure read or write of any of its registers gives ``pslverr``.
* ``SECURE`` can be written only by a secure access. A non-secure write of
  ``CTRL`` that would change ``SECURE`` gives ``pslverr`` and changes nothing.
* The locked fields (``DESC_BASE_*``, ``CPL_BASE_*``, ``SIZE``, ``SECURE``)
  can be written only while ``ENABLE`` is 0 and ``ACTIVE`` is 0. Otherwise
  the write gives ``pslverr`` and changes nothing. A ``CTRL`` write that
  keeps ``SECURE`` unchanged is allowed at any time.
* Clearing ``ENABLE`` stops further fetches from the ring. A job already
  fetched runs to completion with the security and addresses it started with,
  and ``ACTIVE`` stays high until its record's write response returns.
* Setting ``ENABLE`` clears ``HALTED``. If a failed record write halts the
  ring in the cycle a ``CTRL`` write sets ``ENABLE``, the halt wins.

Ring indices and phase
~~~~~~~~~~~~~~~~~~~~~~

The ring has ``2^SIZE`` entries. Descriptor i is at ``DESC_BASE + 64*i``
and its record at ``CPL_BASE + 16*i``. Firmware keeps at least one entry
free, so ``PROD == CONS`` always means empty. The phase starts at 1 and
flips each time ``CONS`` wraps from the last entry to 0. Each record carries
the phase of the pass that wrote it, so firmware that zeroes the completion
area before use can tell a new record from an old one.

Interrupts
~~~~~~~~~~

``DONE`` is set when a record's write response returns with OKAY. ``ERROR``
is set when a record's write response is SLVERR or DECERR. In that case the
consumer index still advances, ``ENABLE`` is cleared and ``HALTED`` is set.
``irq`` is the OR over rings of ``IRQ_STATUS & IRQ_ENABLE``. When a W1C
write and a new event hit the same bit in one cycle, the bit ends up set.

Abort
~~~~~

Writing ``ABORT`` acts by the running job's commit point, which is the cycle
in which the ``AWVALID`` of its record write is first high.

* No job of this ring is running: ``ENABLE`` is cleared. No record is
  written and no AXI transaction is issued.
* The ring's job is running and the abort write's access phase ends before
  the commit point: the job stops. The engine issues no new AXI transaction,
  completes every write burst already started or presented with zero-strobe
  beats, drains every outstanding response, clears the working half of the
  scratchpad and every unit buffer, and then writes exactly one record with
  status ``ABORTED`` at the job's index. The output area may hold part of the
  result.
* The abort write's access phase ends in or after the commit point cycle:
  the job completes normally with its own record.

A job is running from the cycle its descriptor fetch is requested, so an
abort that lands before the descriptor has arrived still gives an
``ABORTED`` record at that index and a sweep. An ``ABORTED`` record carries the
product counts of the work that ran, or 0.

In every case ``ENABLE`` is then 0 and the ring's remaining descriptors are
untouched. A doorbell write during an abort is recorded as usual.

Descriptor
----------

A descriptor is 64 bytes at a 64-byte aligned address, read as eight
little-endian 64-bit words.

.. list-table::
   :header-rows: 1
   :widths: 10 12 18 60

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 7:0
     - ``opcode``
     - See `Opcodes`_.
   * - 0
     - 15:8
     - ``flags``
     - [0] ``BLIND``, [1] ``VERIFY``, [2] ``SLOT_EXP``, [3] ``ALL``,
       [4] ``KEY_EXP``, [5] ``PRIME``. Bits 7:6 must be 0.
   * - 0
     - 18:16
     - ``slot``
     - Key slot 0 to 7.
   * - 0
     - 44:32
     - ``bits``
     - Modulus length in bits, 2 to 4,096. s = ceil(bits/64) words.
   * - 0
     - 60:48
     - ``ebits``
     - Exponent length in bits for ``MODEXP_PUB``, 1 to 4,096.
   * - 1
     - 15:0
     - ``len_a``
     - Byte length of operand A.
   * - 1
     - 31:16
     - ``len_b``
     - Byte length of operand B.
   * - 1
     - 47:32
     - ``len_n``
     - Byte length of the modulus.
   * - 1
     - 63:48
     - ``len_out``
     - Byte length of the output.
   * - 2
     - 63:0
     - ``addr_a``
     - Address of operand A.
   * - 3
     - 63:0
     - ``addr_b``
     - Address of operand B.
   * - 4
     - 63:0
     - ``addr_n``
     - Address of the modulus.
   * - 5
     - 63:0
     - ``addr_out``
     - Address of the output.
   * - 6, 7
     - 
     - reserved
     - Ignored.

Other bits of words 0 and 1 are reserved and ignored.

Operands are big-endian byte strings at any byte address: the byte at the
operand's address is the most significant. An operand of length 0 has the
value 0. The output is written as exactly ``len_out`` bytes, big-endian, the
result padded with leading zero bytes.

Opcodes
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 22 54

   * - Code
     - Name
     - Operands
     - Result
   * - 0x01
     - ``MODMUL``
     - A = a, B = b, N
     - a*b mod N. Both a and b must be below N.
   * - 0x02
     - ``MODEXP_PUB``
     - A = base, B = exponent, N
     - base^e mod N, where e is the exponent's low ``ebits`` bits. The base
       must be below N. 0^0 gives 1.
   * - 0x03
     - ``MODEXP_SEC``
     - 
     - Montgomery ladder on a secret exponent. Not in this build.
   * - 0x04
     - ``RSA_CRT_PRIV``
     - 
     - RSA private operation in CRT form on a key slot. Not in this build.
   * - 0x05
     - ``MODINV``
     - A = a, N
     - a^-1 mod N. a must be below N.
   * - 0x06
     - ``KEY_LOAD``
     - 
     - Key load from the key manager. Not in this build.
   * - 0x07
     - ``ZEROIZE``
     - 
     - Slot zeroization. Not in this build.

Decode checks
~~~~~~~~~~~~~

Decode runs on the fetched descriptor alone, before any operand is read. The
first failing check in this order gives the status:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Check
     - Status
   * - Opcode not in the table above
     - ``BAD_OPCODE``
   * - ``flags[7:6]`` not 0
     - ``BAD_FLAGS``
   * - Non-secure ring with ``KEY_LOAD``, ``ZEROIZE``, ``RSA_CRT_PRIV`` or
       ``MODEXP_SEC`` with ``SLOT_EXP``
     - ``PRIVILEGE``
   * - Slot named and empty (every slot is empty in this build)
     - ``SLOT_EMPTY``
   * - ``MODEXP_SEC`` without a slot, ``KEY_LOAD`` or ``ZEROIZE``
     - ``UNSUPPORTED``
   * - ``bits`` outside 2 to 4,096, ``ebits`` outside 1 to 4,096 for
       ``MODEXP_PUB``, an operand length above 8*s bytes (the exponent's
       above 8*ceil(ebits/64)), or ``len_out`` outside ceil(bits/8) to 8*s
     - ``BAD_SIZE``
   * - An address of a used operand or the output with bits 63:40 set, or
       whose last byte lies above 2^40 - 1
     - ``BAD_ADDRESS``

Only the operands an opcode uses are checked (``MODINV`` ignores B), and
``len_n`` must also be at least 1. An operand of length 0 is checked only for
address bits 63:40.

Operand checks
~~~~~~~~~~~~~~

After the load, before any product runs, in this order:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Check
     - Status
   * - N even
     - ``EVEN_MODULUS``
   * - N not exactly ``bits`` long (bit bits-1 clear, or a higher bit set)
     - ``MODULUS_LENGTH``
   * - A (or B for ``MODMUL``) at least N
     - ``OPERAND_RANGE``

Completion record
-----------------

The record is 16 bytes at ``CPL_BASE + 16*index``, two little-endian 64-bit
words, written as one AXI beat.

.. list-table::
   :header-rows: 1
   :widths: 10 12 18 60

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 7:0
     - ``status``
     - See `Status codes`_.
   * - 0
     - 8
     - ``phase``
     - Phase of the ring pass.
   * - 0
     - 9
     - ``bus_write``
     - With ``BUS_ERROR``: 1 if the error was on a write.
   * - 0
     - 11:10
     - ``bus_resp``
     - With ``BUS_ERROR``: the first error response (2 SLVERR, 3 DECERR).
   * - 0
     - 25:16
     - ``index``
     - Ring index of the descriptor.
   * - 0
     - 63:32
     - ``cycles``
     - Cycles from the descriptor fetch request to the record's AW,
       saturating.
   * - 1
     - 31:0
     - ``products0``
     - Products run by ``mont0`` for this job.
   * - 1
     - 63:32
     - ``products1``
     - Products run by ``mont1`` for this job.

Reserved bits are 0. A job rejected at decode or by an operand check
carries zero product counts.

In ``MODEXP_PUB``, ``mont1`` runs only the accumulator multiplies, so
``products1`` is the number of nonzero digits of the exponent's minimal
signed-digit form, plus the number of set bits when the job reran in plain
binary.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Meaning
   * - 0x00
     - ``OK``
     - The result was written.
   * - 0x01
     - ``BAD_OPCODE``
     - Unknown opcode.
   * - 0x02
     - ``BAD_SIZE``
     - A size or length out of range.
   * - 0x03
     - ``BAD_ADDRESS``
     - An address above 40 bits.
   * - 0x04
     - ``PRIVILEGE``
     - A non-secure ring named a key slot or a key operation.
   * - 0x05
     - ``SLOT_EMPTY``
     - The named slot holds no key.
   * - 0x06
     - ``SLOT_MISMATCH``
     - The slot's type or size disagrees with the opcode and ``bits``.
   * - 0x07
     - ``BAD_FLAGS``
     - Reserved flag bits set. Flags an opcode does not use are ignored.
   * - 0x08
     - ``UNSUPPORTED``
     - The opcode is known but not present in this build.
   * - 0x10
     - ``EVEN_MODULUS``
     - N is even.
   * - 0x11
     - ``MODULUS_LENGTH``
     - N is not exactly ``bits`` long.
   * - 0x12
     - ``OPERAND_RANGE``
     - An operand is at least N.
   * - 0x13
     - ``NOT_INVERTIBLE``
     - ``MODINV`` of a value sharing a factor with N.
   * - 0x14
     - ``VERIFY_FAULT``
     - Reserved for the secret path.
   * - 0x15
     - ``KEY_FORMAT``
     - Reserved for the secret path.
   * - 0x16
     - ``ENTROPY_TIMEOUT``
     - Reserved for the secret path.
   * - 0x20
     - ``BUS_ERROR``
     - SLVERR or DECERR on a descriptor fetch, an operand load or the result
       store.
   * - 0x21
     - ``ABORTED``
     - The job was aborted before its commit point.

A bus error on the descriptor fetch gives a record with ``BUS_ERROR`` at the
descriptor's index. A bus error on a load ends the job after the load, and on
the store after every response has returned. A bus error on the record write
itself sets ``ERROR`` and halts the ring.

AXI4 manager
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - ID
     - 0 on every transaction. Read data returns in order.
   * - Size, burst
     - 16 bytes per beat, INCR, at most 16 beats, never crossing a 4 KiB
       boundary.
   * - Outstanding
     - At most eight reads and eight writes.
   * - ``AxCACHE``, ``AxLOCK``
     - 4'b0010, 0.
   * - ``AxPROT``
     - {0, non-secure ring, 0}.
   * - Strobes
     - Exactly the bytes of the operand or record.

Operand reads cover the 16-byte aligned span of the operand. A write burst's
W beats may be presented before its AW is accepted. The engine holds
``AWVALID`` and ``WVALID`` until accepted, with stable payload.

Reset
-----

A reset of the block drops every job without a completion record, disables
every ring, sets every ring register to its reset value (``PROD``, ``CONS``,
the bases, ``CTRL``, ``IRQ_STATUS`` and ``IRQ_ENABLE`` to 0, ``SIZE`` to 2,
phase 1), empties every key slot and starts
the reset sweep, which clears all four scratchpad banks in 1,024 cycles.
Until the reset sweep ends, no descriptor is fetched (``STATUS.SWEEP`` is
high). APB accesses work from the first cycle after reset.

While ``rst_n`` is low, no port accepts or starts a transfer: ``pready``,
``km_req``, ``km_ready``, ``trng_ready``, ``m_axi_awvalid``,
``m_axi_arvalid``, ``m_axi_wvalid``, ``m_axi_rready`` and ``m_axi_bready``
are low.

AXI does not allow a transaction to be abandoned. The AXI port must therefore
be reset together with the interconnect port it connects to, so that the
subordinate drops every transaction in flight. An integrator who resets the
block alone must first obtain a granted Q-Channel quiescence request, which
guarantees that no AXI transaction is open. In this build the block never
grants quiescence, so it must be reset together with its interconnect port.

With a synchronous reset a flop clears only at the first clock edge of the
reset, so the AXI and APB valid and ready outputs listed above are also
forced low by ``rst_n`` itself.

Rules for parts not in this build
---------------------------------

The secret path (``MODEXP_SEC``, ``RSA_CRT_PRIV``, ``KEY_LOAD``,
``ZEROIZE``), the key-manager and TRNG ports and the Q-Channel are not in this
build. These rules already bind them:

* A job that takes its exponent from a key slot always runs over all s
  stored exponent words. Its descriptor must give ``ebits`` = 0, or decode
  rejects it with ``BAD_SIZE``, so firmware cannot run the ladder over part
  of a stored exponent.
* A ``KEY_LOAD`` or ``ZEROIZE`` marks its slot empty before its first write.
  A ``KEY_LOAD`` marks the slot full only after every load check has passed.
  An abort of either finishes the sweep of that slot before the ``ABORTED``
  record is written, so an aborted job never leaves a partial key in a slot
  marked full.
* ``RSA_CRT_PRIV`` accepts p and q in either order. The q-half result is
  reduced modulo p before Garner's subtraction.
* ``qactive`` is high while ``psel`` is high, and a quiescence request that
  meets an APB transfer is denied. ``pready`` is low between transfers, so an
  access made while the clock is stopped waits until the controller restarts
  the clock and then completes.
