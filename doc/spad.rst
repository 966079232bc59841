Scratchpad and key vault
========================

``rpk_spad`` holds the 4,096-word scratchpad in four banks of 1,024 x 64
bits, each one ``rpk_ram_sp`` with a one-cycle read. Banks 0 and 1 form the
working half and banks 2 and 3 the key vault. Within each half, word address
bit 0 picks the bank and bits 10 to 1 address the word inside it, so a
sequential stream alternates between the two banks of its half.

.. list-table::
   :header-rows: 1

   * - Word addresses
     - Region
     - Banks
   * - 0 to 2,047
     - working half
     - 0 (even), 1 (odd)
   * - 2,048 + 256k to 2,048 + 256k + 255
     - key slot k (k = 0 to 7)
     - 2 (even), 3 (odd), 128 words in each

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Address
     - Reach
   * - ``dma_port``
     - 11 bits
     - working half, read and write
   * - ``seq_port``
     - 12 bits
     - working half read and write, key vault read only
   * - ``sweep``
     - none
     - sweep requests from the host, ``busy`` and ``boot_done``
   * - ``km_req``, ``km_valid``, ``km_ready``, ``km_data``, ``km_last``
     - none
     - key-manager stream into the vault, closed in this build

Both word ports follow ``rpk_spad_if``. A request is taken in the cycle in
which ``gnt`` is high, and ``gnt`` is combinational from ``req``, ``we``,
``addr`` and the state of the addressed bank. A requester that is refused
may hold, change or drop its request. A granted read returns ``rdata`` with
``rvalid`` exactly two cycles (``PortReadLat``) after the granting cycle, so
reads on each port return in order. The bank read takes one cycle and
``rdata`` is registered once more at the port. A granted write lands at the
end of its granting cycle, so a read granted in the next cycle sees it.

Arbitration
-----------

Every bank is arbitrated on its own in every cycle, in this order:

1. the sweep, when it covers the bank,
2. the vault write port, on banks 2 and 3 only,
3. the sequencer,
4. the DMA, on banks 0 and 1 only.

A port is refused only by a sweep on its bank or by a source above it on
the same bank. The DMA and the sequencer do not stream together in normal
operation, but when they meet on one bank the sequencer wins and the DMA
waits. Accesses to different banks in one cycle are all granted.

A sequencer write into the vault is granted and dropped. It does not touch
the bank, and the checker flags it as a protocol error of the requester.

Firewall
--------

The DMA decode produces enables for banks 0 and 1 only, and its read return
multiplexer selects between those two banks, so there is no path from the
DMA port into the vault in either direction. Vault banks are written only
by the sweep and by the vault write port. Vault words leave only on
``seq_port``.

Sweeps
------

A sweep writes zeros through a counter, one word per bank per cycle, and
blocks every port from the banks it covers while it runs. ``sweep.busy`` is
high for exactly the cycles listed below, starting in the cycle after the
request. The host may pulse ``sweep.req`` only while ``busy`` is low. A
request is taken after the port grants of its own cycle, so a write granted
together with the request is cleared as well.

.. list-table::
   :header-rows: 1

   * - Sweep
     - Banks
     - Words per bank
     - Cycles
   * - reset sweep
     - 0, 1, 2, 3
     - 1,024
     - 1,024
   * - ``SWEEP_WORK``
     - 0, 1
     - 1,024
     - 1,024
   * - ``SWEEP_SLOT``
     - 2, 3
     - 128 (slot ``sweep.slot``)
     - 128
   * - ``SWEEP_ALL``
     - 2, 3
     - 1,024
     - 1,024

The reset sweep starts in the first cycle after reset. No port is granted
until it has ended, and ``sweep.boot_done`` rises in the cycle after its
last write and stays high until the next reset. An undefined sweep kind is
treated as ``SWEEP_ALL``, which clears more than was asked rather than less.

Reset
-----

While ``rst_n`` is low, ``gnt`` is low on both ports and ``km_req`` and
``km_ready`` are low. A read granted before the reset never returns, except
when its ``rvalid`` falls in the first reset cycle. Bank contents are not
reset directly. The reset sweep clears them.

Key-manager port
----------------

``KEY_LOAD`` is not part of this build, so ``km_req`` and ``km_ready`` are
held low and the stream inputs are ignored. Inside the unit, a vault write
port (``key_write_valid``, ``key_write_addr``, ``key_write_data`` and
``key_write_ready``) already reaches banks 2 and 3 below the sweep and above
the sequencer. It takes a vault word address and is ready in the same cycle
unless a sweep covers the bank. The stream protocol will drive it once
``KEY_LOAD`` exists.

Assertions
----------

``rpk_spad_checker`` is bound into every instance and checks:

* ``gnt`` only with ``req``, no grant in reset or before ``boot_done``, and
  known handshake signals out of reset,
* ``rvalid`` exactly ``PortReadLat`` cycles after every granted read and at
  no other time,
* at most one source per bank per cycle, and never a DMA and a sequencer
  grant on one bank,
* no DMA enable on a vault bank, vault writes only from the sweep or the
  vault write port, and no sequencer write request into the vault,
* sweep requests only while idle and with a defined kind, ``busy`` held for
  exactly 1,024 or 128 cycles, ``boot_done`` rising at the end of the reset
  sweep and never falling,
* ``km_req`` and ``km_ready`` low.

Unit testbench
--------------

``make -C dv/unit/spad test`` builds ``rpk_spad_tb`` with Verilator and runs
it on four seeds from random initial state, then once more with sequencer
writes into the vault. The testbench keeps its own 4,096-word model and
checks every returned word, the return cycle of every read and every grant
decision against the arbitration rules. Each run goes through the reset
sweep with requests waiting from the first cycle after reset, a full read
back, random traffic on both ports, timed sweeps of every kind, random
traffic with sweeps, a reset in mid-traffic and a reset during a sweep. Key
words are written through the vault write port, which the testbench forces
because nothing drives it yet, and every word on the DMA port is checked
not to be a key word.

The testbench does not cover the key-manager stream, which does not exist
yet, or the ASAP7 macro mapping of ``rpk_ram_sp``.
