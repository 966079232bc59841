Ruacana-PKE elliptic-curve engine interface
===========================================

The elliptic-curve engine (``rpk_ecc_top``, file list ``rtl/rpk_ecc.f``)
multiplies points of P-256, P-384 and Ed25519 by secret scalars in constant
time, adds points and checks them. It is a block of its own, usable without
the exponentiation engine, and it keeps that engine's programming model:
firmware writes 64-byte descriptors into four rings in system memory, rings a
doorbell, and the block fetches each descriptor over AXI4, loads its
operands, runs the job and writes a 16-byte completion record. Jobs run one
at a time. Everything runs on ``clk`` with one synchronous active-low reset
``rst_n``.

Where this note says nothing else, the block behaves exactly as
*Ruacana-PKE interface* specifies for the exponentiation engine: the
round-robin order of rings, APB register access rules, ring registers, ring
indices and phase, interrupts, abort and its commit point, the completion
record and its order against the store, AXI4 manager rules, the TRNG
handshake and ``ENTROPY_TIMEOUT``, power control and the Q-Channel, and
reset. The sections below give what differs.

Ports
-----

The ports are those of ``rpk_top`` without the key-manager port
(``km_req``, ``km_valid``, ``km_ready``, ``km_data``, ``km_last``), with the
same names, widths and rules.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Group
     - Width
     - Signals
   * - Clock, reset, test
     - 1 each
     - ``clk``, ``rst_n``, ``test_en``
   * - APB4 subordinate
     - 12-bit address, 32-bit data
     - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``,
       ``pprot``, ``pready``, ``prdata``, ``pslverr``
   * - AXI4 manager
     - 40-bit address, 128-bit data, 4-bit ID
     - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``,
       ``m_axi_r*`` as on ``rpk_top``
   * - TRNG
     - 64-bit data
     - ``trng_valid``, ``trng_ready``, ``trng_data``
   * - Q-Channel
     - 1 each
     - ``qreqn``, ``qacceptn``, ``qdeny``, ``qactive``
   * - Interrupt
     - 1
     - ``irq``

Registers
---------

The register map is the engine's. Two global registers read differently:

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Offset
     - Name
     - Value
   * - 0x000
     - ``ID``
     - 0x52504B45.
   * - 0x004
     - ``CAPS``
     - [3:0] rings (4), [7:4] slots (0), [20:8] largest field size in bits
       (384).

``STATUS.SWEEP`` is high while the block clears its arithmetic state: after
reset and before every completion record of a job that passed decode (see
`Clearing`_). There are no key slots, so ``SECURE`` rings differ from
non-secure ones only in the APB access rules and in ``AxPROT[1]``.

Descriptor
----------

The descriptor keeps the engine's 64-byte layout. Fields used by this block:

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
     - [0] ``BLIND``, [1] ``VERIFY``, [2] ``BASE``. Bits 7:3 must be 0.
   * - 0
     - 18:16
     - ``slot``
     - Curve: 0 P-256, 1 P-384, 2 Ed25519.
   * - 1
     - 15:0
     - ``len_a``
     - Byte length of the scalar k.
   * - 1
     - 31:16
     - ``len_b``
     - Byte length of the point P.
   * - 1
     - 47:32
     - ``len_n``
     - Byte length of the point Q.
   * - 1
     - 63:48
     - ``len_out``
     - Byte length of the output point.
   * - 2
     - 63:0
     - ``addr_a``
     - Address of k.
   * - 3
     - 63:0
     - ``addr_b``
     - Address of P.
   * - 4
     - 63:0
     - ``addr_n``
     - Address of Q.
   * - 5
     - 63:0
     - ``addr_out``
     - Address of the output point.

Every other bit, ``bits`` and ``ebits`` included, is reserved and ignored.

A scalar is a big-endian integer of exactly the curve's byte length B (32
for P-256 and Ed25519, 48 for P-384). A point is its affine x followed by
its affine y, each a big-endian integer of B bytes, 2B bytes in all, at any
byte address. The output point has the same form. Ed25519 points are given
as integers (x, y) on -x^2 + y^2 = 1 + d x^2 y^2 mod 2^255 - 19, so firmware
converts the little-endian encodings and does point compression and
decompression itself. The Ed25519 identity (0, 1) is a valid input point.
The NIST curves have no affine encoding of the identity.

Opcodes
-------

.. list-table::
   :header-rows: 1
   :widths: 8 14 16 62

   * - Code
     - Name
     - Operands
     - Result
   * - 0x10
     - ``EC_MUL``
     - k, P (none with ``BASE``)
     - k*P, or k*G with ``BASE`` where G is the curve's generator. Flags
       ``BASE``, ``BLIND`` and ``VERIFY``.
   * - 0x11
     - ``EC_ADD``
     - P, Q
     - P + Q. No flags.
   * - 0x12
     - ``EC_CHECK``
     - P
     - Status only: ``OK`` if P is a point of the curve, otherwise
       ``BAD_POINT``. No flags. Nothing is stored.

k may be any integer below 2^(8B), including 0 and values at or above the
group order. On Ed25519 the result is the exact group operation on the whole
curve, so a point outside the prime-order subgroup times k gives k times that
point, with or without ``BLIND``.

``BLIND`` replaces k by k' = k + r*(h*n), where n is the group order, h the
cofactor (1 for the NIST curves, 8 for Ed25519) and r a TRNG word with bits
63 and 0 set, and multiplies the projective coordinates of P by a second TRNG
word lambda with bit 63 set. The result is the same as without ``BLIND``.

``VERIFY`` checks the projective ladder results before anything is decided
about the identity: both must lie on the curve, neither may be all-zero, and
their difference must be P. A failed check gives ``VERIFY_FAULT`` and nothing
is stored. A correct computation never fails it.

Decode checks
-------------

Decode runs on the fetched descriptor alone, before any operand is read. The
first failing check in this order gives the status:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Check
     - Status
   * - Opcode not in the table above
     - ``BAD_OPCODE``
   * - A flag bit the opcode does not take (any of bits 7:3, and bits 2:0
       for ``EC_ADD`` and ``EC_CHECK``)
     - ``BAD_FLAGS``
   * - ``slot`` not 0, 1 or 2
     - ``BAD_CURVE``
   * - A used length field not the curve's: ``len_a`` not B for
       ``EC_MUL``; ``len_b`` not 2B for ``EC_MUL`` without ``BASE``, for
       ``EC_ADD`` and for ``EC_CHECK``; ``len_n`` not 2B for ``EC_ADD``;
       ``len_out`` not 2B for ``EC_MUL`` and ``EC_ADD``
     - ``BAD_SIZE``
   * - A used operand or the output with address bits 63:40 set, or whose
       last byte lies above 2^40 - 1
     - ``BAD_ADDRESS``

Length and address fields an opcode does not use are ignored: ``len_n`` and
``addr_n`` for ``EC_MUL``, ``len_b`` and ``addr_b`` for ``EC_MUL`` with
``BASE``, ``len_a`` and ``addr_a`` for ``EC_ADD`` and ``EC_CHECK``, and
``len_out`` and ``addr_out`` for ``EC_CHECK``. A job rejected at decode reads
no operand, runs no product and takes no TRNG word. There is no ``PRIVILEGE``
check: every ring may run every opcode.

Point checks
------------

After the loads, before any scalar-dependent work, each input point (P, and
Q for ``EC_ADD``) is checked:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Check
     - Status
   * - x or y at least p
     - ``BAD_POINT``
   * - (x, y) not on the curve (a point of the quadratic twist included)
     - ``BAD_POINT``

A job that fails a point check stores nothing and takes no TRNG word.

Results
-------

``EC_MUL`` and ``EC_ADD`` store the affine result (x, y), 2B bytes, at
``addr_out``. When the result is the identity (for example k = 0, k a
multiple of the order of P, or Q = -P), the job ends with ``POINT_INFINITY``
and stores nothing. ``EC_MUL`` reports it only after the whole ladder,
``VERIFY`` (when flagged), the conversion to affine and the export products,
so such a job runs the same products as any other of its kind and differs
only in the store it skips (see `Constant time`_), which its status reveals
anyway.

Statuses of this block:

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Meaning
   * - 0x00
     - ``OK``
     - The result was stored (``EC_MUL``, ``EC_ADD``) or P is valid
       (``EC_CHECK``).
   * - 0x01
     - ``BAD_OPCODE``
     - Unknown opcode.
   * - 0x02
     - ``BAD_SIZE``
     - A used length field is not the curve's.
   * - 0x03
     - ``BAD_ADDRESS``
     - An address above 40 bits.
   * - 0x07
     - ``BAD_FLAGS``
     - A flag the opcode does not take.
   * - 0x09
     - ``BAD_CURVE``
     - The ``slot`` field names no curve.
   * - 0x14
     - ``VERIFY_FAULT``
     - ``EC_MUL`` with ``VERIFY``: the ladder results failed the check.
       Nothing was stored.
   * - 0x16
     - ``ENTROPY_TIMEOUT``
     - A wait for one TRNG word reached ``ENTROPY_TIMEOUT`` cycles. Nothing
       was stored.
   * - 0x17
     - ``BAD_POINT``
     - An input coordinate is at least p, or an input point is not on the
       curve. Nothing was stored.
   * - 0x18
     - ``POINT_INFINITY``
     - The result is the identity. Nothing was stored.
   * - 0x20
     - ``BUS_ERROR``
     - SLVERR or DECERR on the descriptor fetch, an operand load or the
       result store, with the engine's rules for ``bus_write`` and
       ``bus_resp``.
   * - 0x21
     - ``ABORTED``
     - The job was aborted before its commit point.

The record's ``products0`` and ``products1`` count the field products run by
the two multipliers for the job (Montgomery products and the one plain
product of ``BLIND``). A job rejected at decode carries zero counts.

Random words
------------

Only ``EC_MUL`` with ``BLIND`` takes TRNG words: exactly two, r first and
lambda second, both after the point checks and before the ladder. The
handshake, the wait count and ``ENTROPY_TIMEOUT`` follow the engine's rules.

Clearing
--------

Every job that passed decode, whatever its outcome (``ABORTED``,
``BUS_ERROR`` and the reject statuses of the point checks included), clears
every field register, the scalar register, the ALU's buffers, both
multipliers' accumulator stores and every TRNG word it kept before its
record is written. The clear runs to its end whatever happens meanwhile,
and the record waits for it. ``STATUS.SWEEP`` is high while it runs.

Every reset starts the same clear. Until it has ended no descriptor is
fetched and the block is not quiet, so a Q-Channel request in that time is
denied. As in the engine, the block leaves reset in Q_STOPPED, so the reset
clear runs once the block has passed Q_EXIT.

No scalar word, blinded scalar word or TRNG word ever appears on AXI write
data, in a completion record or on an APB read.

Constant time
-------------

For one curve and one set of flags, every ``EC_MUL`` that passes its point
checks has the same record product counts and presents the same sequence of
AXI transactions up to the store, and all of them that end ``OK`` take the
same number of cycles from the descriptor fetch request to the record,
whatever the scalar and the point, as long as the memory answers with a fixed
latency and the TRNG never makes the block wait. A ``POINT_INFINITY`` result
skips the store, and its record comes earlier than an ``OK`` record by the
same number of cycles in every such job of one curve and flag set. The same
holds for ``EC_ADD`` and ``EC_CHECK`` jobs that pass their point checks.

Power
-----

The block has one clock gate for each of the DMA, the field register file,
each multiplier, the ALU and the sequencer datapath. From 32 cycles after a
completion record's write response, with no further job, every gated clock
is off and no datapath flop changes.
