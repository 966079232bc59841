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
     - Scan-test enable. Holds every clock gate open, in Q_STOPPED too. In
       functional operation it may change only while ``clk`` is stopped.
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
     - Interrupt, level, high while any ring has an enabled status bit set
       (registered, see `Interrupts`_).

The key-manager, TRNG and Q-Channel ports are described in `Key slots`_,
`Random words`_ and `Power control`_.

Operation
---------

Firmware sets up a ring while it is disabled (descriptor base, completion
base, size), enables it, writes descriptors at consecutive indices and writes
the index after the last one to the ring's producer register. A ring has work
while its producer index differs from its consumer index. The scheduler picks
rings with work round-robin, starting after the ring served last, fetches the
descriptor at the consumer index and runs it. After reset, ring 0 counts as
the ring served last. When the job's completion record has been written and
its write response has returned, the consumer index advances by one (modulo
the ring size), the ring's DONE status bit is set, and the next job may
start.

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
       [1] ``BUSY``: a job is open, from the cycle its fetch is requested to
       the edge at which ``CONS`` advances. [3:2] ring of that job, 0 when
       none is open. Readable by every access.
   * - 0x00C
     - ``IRQ_SUMMARY``
     - RO
     - Bit r is ring r's ``IRQ_STATUS & IRQ_ENABLE`` reduced by OR. Bits of
       secure rings read as 0 for a non-secure access.
   * - 0x010
     - ``ENTROPY_TIMEOUT``
     - RW
     - [31:0] cycles a routine waits for one TRNG word before the job ends
       with ``ENTROPY_TIMEOUT``. 0 waits forever. Resets to 0. Readable by
       every access, written only by a secure access (a non-secure write gives
       ``pslverr``). A write while a job is open may apply to that job or
       only to later ones.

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
       job is open. It falls at the edge at which ``CONS`` advances
       (`Interrupts`_). [1] ``HALTED``. [2] current phase.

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
  and ``ACTIVE`` stays high until ``CONS`` advances after its record. A
  write that clears ``ENABLE`` with its access phase no later than the cycle
  that ends with the previous job's ``CONS`` update always stops the next
  fetch, because that job is still open then. A write shortly after that
  cycle, or shortly after a doorbell on an idle ring, meets the fetch in one
  of two ways, and the order is free: either the job is fetched and runs to
  completion with its own record, or nothing is fetched and the job waits
  until ``ENABLE`` is set again.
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
``CONS``, ``DONE`` and ``ERROR`` change at the clock edge that ends the cycle
after the response handshake, and the job counts as open until that edge.
``irq`` is the OR over rings of ``IRQ_STATUS & IRQ_ENABLE``, taken from a
flop, so it changes one cycle after the status or enable bit that moves it.
When a W1C write and a new event hit the same bit in one cycle, the bit ends
up set.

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
``ABORTED`` record at that index and a sweep. This note does not fix how
soon after a doorbell the fetch is requested, so an abort shortly after a
doorbell on an idle ring meets the request in one of two ways, and the order
is free: either ``ENABLE`` is cleared and nothing is fetched, or the job
gets one ``ABORTED`` record, with or without a descriptor read. An
``ABORTED`` record carries the product counts of the work that ran, or 0.

In every case the abort clears ``ENABLE`` and leaves the ring's remaining
descriptors untouched. A ``CTRL`` write that sets ``ENABLE`` while an aborted
job drains takes effect, and the ring's next descriptor is fetched after the
``ABORTED`` record. A doorbell write during an abort is recorded as usual.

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
     - Exponent length in bits for ``MODEXP_PUB`` and for ``MODEXP_SEC``
       with the exponent in memory, 1 to 4,096. 0 for ``MODEXP_SEC`` with
       ``SLOT_EXP``.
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
     - A = base, B = exponent, N, or A = base and an EXP slot
     - base^e mod N by a Montgomery ladder whose timing does not depend on
       the base or the exponent. See `Secret exponentiation`_.
   * - 0x04
     - ``RSA_CRT_PRIV``
     - A = m and an RSA slot
     - m^d mod n in CRT form. See `RSA private operation`_.
   * - 0x05
     - ``MODINV``
     - A = a, N
     - a^-1 mod N. a must be below N.
   * - 0x06
     - ``KEY_LOAD``
     - key-manager stream
     - Loads a slot. See `Key slots`_.
   * - 0x07
     - ``ZEROIZE``
     - none
     - Clears one slot, or every slot with ``ALL``, and marks it empty.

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
   * - ``MODEXP_SEC`` with ``BLIND`` but without ``SLOT_EXP``
     - ``BAD_FLAGS``
   * - Non-secure ring with ``KEY_LOAD``, ``ZEROIZE``, ``RSA_CRT_PRIV`` or
       ``MODEXP_SEC`` with ``SLOT_EXP``
     - ``PRIVILEGE``
   * - ``RSA_CRT_PRIV`` or ``MODEXP_SEC`` with ``SLOT_EXP`` naming an empty
       slot
     - ``SLOT_EMPTY``
   * - The named slot's type is not RSA for ``RSA_CRT_PRIV`` or not EXP for
       ``MODEXP_SEC``, its s differs from ceil(``bits``/64), or
       ``MODEXP_SEC`` with ``BLIND`` names a slot not marked prime
     - ``SLOT_MISMATCH``
   * - ``bits`` outside 2 to 4,096 (128 to 4,096 for an RSA ``KEY_LOAD``),
       ``ebits`` outside 1 to 4,096 where the exponent is in memory,
       ``ebits`` not 0 for ``MODEXP_SEC`` with ``SLOT_EXP``, an operand
       length above 8*s bytes (the exponent's above 8*ceil(ebits/64)),
       ``len_out`` outside ceil(bits/8) to 8*s, or ``len_out`` not 8*s for
       ``RSA_CRT_PRIV`` and ``MODEXP_SEC`` with ``SLOT_EXP``
     - ``BAD_SIZE``
   * - An address of a used operand or the output with bits 63:40 set, or
       whose last byte lies above 2^40 - 1
     - ``BAD_ADDRESS``

A slot keeps no bit length, and its modulus has only a nonzero top word, so
it can be longer than ``bits``. A job on a slot therefore writes all 8*s
bytes of its result.

Only the operands an opcode uses are checked, and a used ``len_n`` must also
be at least 1. An operand of length 0 is checked only for address bits
63:40. The operands in use are:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Opcode
     - Checked fields
   * - ``MODMUL``, ``MODEXP_PUB``, ``MODEXP_SEC`` without a slot
     - ``bits``, A, B, N, output
   * - ``MODINV``
     - ``bits``, A, N, output
   * - ``MODEXP_SEC`` with ``SLOT_EXP``, ``RSA_CRT_PRIV``
     - ``bits``, A, output
   * - ``KEY_LOAD``
     - ``bits``
   * - ``ZEROIZE``
     - none

``ZEROIZE`` and ``KEY_LOAD`` name a slot that may be empty or full. No key
word is read before every decode check has passed, and a job rejected at
decode reads no key word and runs no product.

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

The modulus checks apply where N comes from memory. A slot's modulus was
checked by its ``KEY_LOAD``, so ``MODEXP_SEC`` with ``SLOT_EXP`` and
``RSA_CRT_PRIV`` check only A against the slot's modulus.

Completion record
-----------------

The record is 16 bytes at ``CPL_BASE + 16*index``, two little-endian 64-bit
words, written as one AXI beat. The record's AW is issued after every write
response of the job's store has returned.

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
     - With ``BUS_ERROR``: 1 if the error was on a write. 0 with every other
       status.
   * - 0
     - 11:10
     - ``bus_resp``
     - With ``BUS_ERROR``: the first error response (2 SLVERR, 3 DECERR). 0
       with every other status.
   * - 0
     - 25:16
     - ``index``
     - Ring index of the descriptor.
   * - 0
     - 63:32
     - ``cycles``
     - Cycles from the descriptor fetch request to the record's write. The
       cycle in which the fetch is requested is counted, and the first cycle
       with the record's ``AWVALID`` high is not. The fetch is requested 4
       cycles before the descriptor read's first ``ARVALID``. The count
       saturates at 2^32 - 1.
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
     - Reserved flag bits set, or ``BLIND`` on ``MODEXP_SEC`` without
       ``SLOT_EXP``. Flags an opcode does not use are ignored.
   * - 0x08
     - ``UNSUPPORTED``
     - Not given by this build. The code is kept for later opcodes.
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
     - ``MODINV`` of a value sharing a factor with N, or an
       ``RSA_CRT_PRIV`` blinding factor without an inverse mod n, which a
       working TRNG gives with probability below 2^-100.
   * - 0x14
     - ``VERIFY_FAULT``
     - ``RSA_CRT_PRIV`` with ``VERIFY``: the result raised to e was not m.
       Nothing was written to the output.
   * - 0x15
     - ``KEY_FORMAT``
     - ``KEY_LOAD``: the stream was short or long, ``km_last`` was
       misplaced, or a load check failed. The slot is empty.
   * - 0x16
     - ``ENTROPY_TIMEOUT``
     - A wait for one TRNG word reached ``ENTROPY_TIMEOUT`` cycles. Nothing
       was written to the output.
   * - 0x20
     - ``BUS_ERROR``
     - SLVERR or DECERR on a descriptor fetch, an operand load or the result
       store.
   * - 0x21
     - ``ABORTED``
     - The job was aborted before its commit point.

A bus error on the descriptor fetch gives a record with ``BUS_ERROR`` at the
descriptor's index. A bus error on a load ends the job after the load. A bus
error on the record write itself sets ``ERROR`` and halts the ring.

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

Key slots
---------

The engine holds eight key slots that no bus can read. A slot is filled only
by ``KEY_LOAD`` from the key manager and emptied by ``ZEROIZE``, by a failed
``KEY_LOAD`` and by reset (for an abort see `Key-manager stream`_). Each slot
is either empty or holds one RSA key or one EXP key (a modulus and a secret
exponent). Decode keeps a copy of every slot's type, s, prime flag and, for
RSA, the bit length of e, so its checks read no key word.

Slot layouts
~~~~~~~~~~~~

Each value is stored least significant word first. s = ceil(``bits``/64)
and h = ceil(s/2).

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Field
     - RSA slot
     - EXP slot
   * - header
     - word 0
     - word 0
   * - n or modulus
     - s words from word 1
     - s words from word 1
   * - e
     - 1 word at 1 + s
     - s words at 1 + s (the secret exponent)
   * - p
     - h words at 2 + s
     -
   * - q
     - h words at 2 + s + h
     -
   * - dp
     - h words at 2 + s + 2h
     -
   * - dq
     - h words at 2 + s + 3h
     -
   * - qinv
     - h words at 2 + s + 4h
     -

The header word holds the type in bits 1:0 (1 RSA, 2 EXP), the prime flag in
bit 8, s in bits 22:16 and the bit length of e in bits 38:32 (RSA only).
Other bits are 0.

Key-manager stream
~~~~~~~~~~~~~~~~~~

A ``KEY_LOAD`` descriptor gives the slot, ``bits`` (the length of n or of the
EXP modulus), ``KEY_EXP`` for an EXP key (otherwise RSA) and ``PRIME`` to
mark an EXP modulus as prime. The key manager sends the slot's fields after
the header in layout order, one 64-bit word per transfer:

* RSA: n (s words), e (1 word), p, q, dp, dq and qinv (h words each), that
  is s + 1 + 5h words.
* EXP: the modulus and the exponent, s words each, that is 2s words.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Signal
     - Rule
   * - ``km_req``
     - High while a ``KEY_LOAD`` job can take words, from after decode until
       the last expected word is taken or the load fails. It is low from
       the fourth cycle after the access phase of an abort write, and words
       taken before then are dropped. It falls after a format error and
       while ``rst_n`` is low, and it stays low until the reset sweep has
       ended.
   * - ``km_valid``, ``km_data``, ``km_last``
     - A word is taken in a cycle with ``km_valid`` and ``km_ready`` high.
       ``km_last`` marks the last word of the stream. The key manager offers
       words only while it sees ``km_req`` and drops the rest of its stream
       when ``km_req`` falls.
   * - ``km_ready``
     - High only while ``km_req`` is high.

The load checks run as the words arrive:

* ``km_last`` on a word before the last expected word (a short stream), or
  ``km_last`` low on the last expected word (a long stream or a missing
  ``km_last``), gives ``KEY_FORMAT``. In the second case ``km_req`` falls
  after the last expected word and no further word is taken.
* n, p and q of an RSA key and the EXP modulus must be odd with a nonzero top
  word, otherwise ``KEY_FORMAT``. The other fields are not checked.

A ``KEY_LOAD`` marks its slot empty before it takes the first word. It writes
the header and marks the slot full only after the last word has passed every
check. On ``KEY_FORMAT``, or an abort after ``km_req`` has risen, the slot is
swept (128 cycles) and left empty before the record is written. An
``ABORTED`` ``KEY_LOAD`` or ``ZEROIZE`` leaves its slot either unchanged or
empty. A ``KEY_LOAD`` into a full slot replaces its key. The record of a
``KEY_LOAD`` carries zero product counts.

Key firewall
~~~~~~~~~~~~

Key words reach only the arithmetic units' own buffers. They never appear in
the working half of the scratchpad, on AXI, on APB or in a completion record.
Values derived from key words (blinded exponents, CRT half results) do pass
through the working half, which is cleared before the job's record is
written.

``ZEROIZE``
~~~~~~~~~~~

``ZEROIZE`` marks the named slot empty and clears its 256 words in 128
cycles, or with ``ALL`` marks every slot empty and clears the whole vault in
1,024 cycles. Its record follows the sweep. An abort of a ``ZEROIZE`` never
cuts its sweep short.

Random words
------------

``trng_valid``, ``trng_data`` and ``trng_ready`` form a valid/ready port. A
word is taken in a cycle with ``trng_valid`` and ``trng_ready`` high.
``trng_ready`` is high only while a routine waits for a word, so the source
may hold a word for any time. Words are taken only by jobs with ``BLIND``:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Job
     - Words
   * - ``MODEXP_SEC`` with ``BLIND``
     - 1 (exponent blinding)
   * - ``RSA_CRT_PRIV`` with ``BLIND``
     - s - 1 (the base blinding factor r, below 2^(64(s-1))) and 2 (the
       exponent blinding factors of the two halves)

An exponent blinding factor is the word taken with bits 63 and 0 set. It is
therefore odd and never 0, so a blinded exponent never equals the key's
exponent, and even a zero word changes its lowest word unless the modulus
(p or q for ``RSA_CRT_PRIV``) is 1 mod 2^64. The words of
the base blinding factor are used as taken.

A routine that waits stalls until a word arrives. A wait cycle is a cycle in
which ``trng_ready`` is high and ``trng_valid`` is low. The engine counts wait
cycles in a row, and any other cycle sets the count back to 0, so it
restarts after every word taken. When ``ENTROPY_TIMEOUT`` is not 0, the
timeout is detected in the cycle after the ``ENTROPY_TIMEOUT``-th wait cycle
in a row. ``trng_ready`` is low in that cycle and stays low until the job
ends, so a word offered from that cycle on is not taken, and the job ends
with ``ENTROPY_TIMEOUT``. For example, with ``ENTROPY_TIMEOUT`` = 1 a word
offered in the first cycle of ``trng_ready`` is taken, and a word first
offered one cycle later is not.

Every word taken (``trng_valid`` and ``trng_ready`` high in one cycle) goes
into the job, so a job that has taken its last needed word never ends with
``ENTROPY_TIMEOUT``. An abort also ends a wait.

Secret exponentiation
---------------------

``MODEXP_SEC`` computes base^e mod N with a Montgomery ladder. The ladder
takes one step per exponent bit, most significant first, and the steps
differ only in which operand each multiplier reads. The number of steps is
fixed by the descriptor:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Exponent
     - Ladder steps
   * - In memory (B, ``ebits``)
     - ``ebits``
   * - In an EXP slot
     - 64s
   * - In a prime EXP slot with ``BLIND``
     - 64(s + 1), on x + r(N - 1) with r a TRNG word with bits 63 and 0 set

0^0 is 1, with and without ``BLIND``. Every result is below N, so a slot
modulus of 1 gives 0. The job's cycle count and product counts depend only
on the opcode, flags, ``bits``, ``ebits`` and the memory and TRNG timing,
never on the base, the exponent or the modulus.

RSA private operation
---------------------

``RSA_CRT_PRIV`` computes m^d mod n on an RSA slot as
m_p = m^dp mod p and m_q = m^dq mod q, each on a Montgomery ladder of 64h
steps, recombined by Garner's formula m_q + q * (qinv * (m_p - m_q) mod p).
p and q may be stored in either order, because m_q is reduced mod p before
the subtraction. Options:

* ``BLIND``: the base is multiplied by r^e mod n for a random r below
  2^(64(s-1)), and the result by r^-1 mod n. Each half's exponent is blinded
  as dp + r_p(p - 1) and dq + r_q(q - 1), with r_p and r_q TRNG words
  with bits 63 and 0 set, so each ladder takes 64(h + 1) steps.
* ``VERIFY``: the result s is raised to e mod n and compared with m. On a
  mismatch the job ends with ``VERIFY_FAULT`` and nothing is written to the
  output.

m must be below n (``OPERAND_RANGE``). The job's cycle count and product
counts depend only on the flags, ``bits``, the bit length of e and the
memory and TRNG timing.

Secret jobs
~~~~~~~~~~~

A ``MODEXP_SEC`` or ``RSA_CRT_PRIV`` job that passed decode, whatever its
outcome, clears every arithmetic unit buffer and then the working half of the
scratchpad (1,024 cycles) before its record is written. The clears run to
their end whatever happens meanwhile (an abort, a bus error, a fault), and
the record waits for them.

Each scratchpad bank is an SRAM that keeps the last word it read or
overwrote on its read data output. In the cycle in which the record's
``AWVALID`` first rises, the read data of all four banks is zero for every
``MODEXP_SEC`` and ``RSA_CRT_PRIV`` job that passed decode, whatever its
outcome. In the same cycle of the record of a ``KEY_LOAD`` or ``ZEROIZE``,
the read data of the two vault banks is zero.

Power control
-------------

The block has one clock gate per unit below the host, so every unit that has
no work has its clock stopped. From 32 cycles after a completion record's
write response, with no further job, every gated clock is off. The host
and power control run on ``clk`` and hold every register still in that
time, except where an APB write or a change of ``qreqn`` acts on them.

The Q-Channel lets the SoC power controller stop the block's clock.
``qreqn`` is asynchronous and passes through a two-flop synchronizer.

.. list-table::
   :header-rows: 1
   :widths: 14 10 12 64

   * - State
     - ``qacceptn``
     - ``qdeny``
     - Behaviour
   * - Q_STOPPED
     - 0
     - 0
     - The state after reset. No job starts, and every gated clock is off
       unless ``test_en`` is high. With ``qreqn`` high the block moves to
       Q_EXIT.
   * - Q_EXIT
     - 0
     - 0
     - One cycle, then Q_RUN.
   * - Q_RUN
     - 1
     - 0
     - Normal operation. ``qreqn`` low moves the block to Q_REQUEST.
   * - Q_REQUEST
     - 1
     - 0
     - No new job starts. In the next cycle the block accepts (Q_STOPPED)
       if it is quiet, and otherwise denies (Q_DENIED).
   * - Q_DENIED
     - 1
     - 1
     - Normal operation. With ``qreqn`` high the block returns to Q_RUN.

The block is quiet when no job is open (``STATUS.BUSY`` low), no DMA
transaction is outstanding, no sweep runs and ``psel`` is low. From reset until the reset sweep has ended the block is
not quiet, also in Q_STOPPED, so a request in that time is denied. Doorbells
and every other APB access work in Q_STOPPED while ``clk`` runs, and jobs
wait until Q_RUN. ``qactive`` is high while the block is not quiet, while an
enabled ring has work, and while ``psel`` is high.

The request is decided on ``quiet`` in the Q_REQUEST cycle. An APB transfer
with ``psel`` high in that cycle therefore gives Q_DENIED. A doorbell written
shortly before Q_REQUEST meets the request in one of two ways, and the order
is free: either its job opens before the Q_REQUEST cycle and the request is
denied, or the job has not opened by then, the request is accepted,
``qactive`` stays high, and the job starts after Q_EXIT. A job that has not
opened by the Q_REQUEST cycle never opens in it.

In Q_STOPPED the SoC may stop ``clk``. Every register, key slot and pending
doorbell keeps its state, and when ``clk`` runs again the block carries on
from Q_STOPPED as before. ``qreqn`` must stay low while ``clk`` is stopped.

Reset
-----

One rising edge of ``clk`` with ``rst_n`` low is a full reset. A reset of
the block drops every job without a completion record, disables every ring,
sets every ring register to its reset value (``PROD``, ``CONS``, the bases,
``CTRL``, ``IRQ_STATUS`` and ``IRQ_ENABLE`` to 0, ``SIZE`` to 2, phase 1),
``ENTROPY_TIMEOUT`` to 0, empties every key slot, clears every
arithmetic unit buffer and starts the reset sweep, which clears all four
scratchpad banks in 1,024 cycles. The block leaves reset in Q_STOPPED, so
the reset sweep starts once the block has passed Q_EXIT. Until the reset
sweep ends, no descriptor is fetched (``STATUS.SWEEP`` is high) and
``km_req`` is low. APB accesses work from the first cycle after reset.

While ``rst_n`` is low, no port accepts or starts a transfer: ``pready``,
``km_req``, ``km_ready``, ``trng_ready``, ``m_axi_awvalid``,
``m_axi_arvalid``, ``m_axi_wvalid``, ``m_axi_rready`` and ``m_axi_bready``
are low, and ``qacceptn`` is low.

AXI does not allow a transaction to be abandoned. The AXI port must therefore
be reset together with the interconnect port it connects to, so that the
subordinate drops every transaction in flight. A system that resets the
block alone must first obtain a granted Q-Channel quiescence request, which
guarantees that no AXI transaction is open.

With a synchronous reset a flop clears only at the first clock edge of the
reset, so the AXI and APB valid and ready outputs listed above are also
forced low by ``rst_n`` itself. Every clock gate is open while ``rst_n`` is
low.
