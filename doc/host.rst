Host interface and scheduler
============================

``rpk_host`` holds the APB4 register file, the state of the four descriptor
rings and the scheduler that runs one job at a time through the DMA, the
sequencer and the scratchpad sweep. It is split into three modules and a
package.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``rpk_host_regs``
     - APB4 decode and response, ring registers, consumer index and phase,
       interrupt status, ``irq`` flop
   * - ``rpk_host_sched``
     - round-robin pick, job context, DMA command register, lifecycle state
       machine, abort, sweep request, record build, cycle counter
   * - ``rpk_host_decode``
     - two-stage decode checks, key slot table, ``job_t`` and the LOAD and
       STORE commands
   * - ``rpk_host_pkg``
     - register map, widths and the lifecycle states

The APB port answers in the access phase with ``pready = psel & penable``,
gated by ``rst_n``. ``prdata`` and ``pslverr`` are combinational from the
registers, and ``prdata`` is 0 outside a read access and on an error.

Job lifecycle
-------------

The scheduler waits in ``S_IDLE`` until ``sweep.boot_done`` is high and a
ring is ready. A ring is ready when it is enabled, not halted, has
``PROD != CONS`` and is not being disabled or aborted by the APB access of
that same cycle. The pick starts after the ring served last. In the pick
cycle we capture the ring, the index (``CONS``), the phase, the security and
the record address, set ``ACTIVE`` and load the FETCH command. Nothing else in
the job reads the ring registers again.

The descriptor and record addresses of every ring's consumer entry are kept
in flops in ``rpk_host_regs`` and refreshed every cycle, so the pick only
selects them and no address adder sits behind the APB decode. They are
formed from the index the ring will have in the next cycle, which covers a
job picked right after its ring's record. That look-ahead follows the
record's response (``record_response``) and not ``record_done``, whose abort
override would put the APB decode back in front of the adders. The bases and
``SIZE`` can change only while the ring is disabled, and enabling it takes a
later APB transfer, so a pick never sees an old sum. The host checker
compares both command addresses with the ring registers on every job.

.. list-table::
   :header-rows: 1

   * - State
     - Action
     - Next
   * - ``S_FETCH``
     - FETCH at ``DESC_BASE + 64*index``, descriptor captured on
       ``desc_valid``
     - ``S_DECODE`` on ``done``, or a ``BUS_ERROR`` record on ``done`` with
       ``err``
   * - ``S_DECODE``
     - decode checks, two cycles
     - ``S_LOAD``, or a record with the reject status
   * - ``S_LOAD``
     - LOADs of A, B and N back to back (only those the opcode uses), then
       all their ``done`` pulses
     - ``S_START``, or a ``BUS_ERROR`` record with the first error
   * - ``S_START``
     - ``job.start`` pulse once ``job.idle`` is high
     - ``S_RUN``
   * - ``S_RUN``
     - wait for ``job.done``, keep ``products0`` and ``products1``
     - ``S_STORE`` on ``ST_OK``, else a record with the sequencer status
   * - ``S_STORE``
     - STORE of ``len_out`` bytes from ``WorkOut``
     - an ``OK`` record, or ``BUS_ERROR`` with ``bus_write`` set
   * - ``S_RECORD``
     - RECORD at ``CPL_BASE + 16*index``
     - ``S_IDLE`` on ``done``

The LOADs place A at ``WorkA``, B at ``WorkB`` and N at ``WorkN``, each with
s words, except the ``MODEXP_PUB`` exponent, which gets ceil(ebits/64) words.
Every command of a job carries the security captured at the pick.

The ``done`` of the RECORD ends the job. ``CONS`` advances modulo the ring
size, the phase flips on a wrap and ``DONE`` is set. A record ``done`` with
``err`` sets ``ERROR`` instead and also clears ``ENABLE`` and sets
``HALTED``. When that cycle also carries a ``CTRL`` write that sets
``ENABLE``, the halt wins, because firmware must see the error first.

Cycle count
-----------

The record must hold the cycles from the FETCH request to the record's first
``AWVALID``, but the record is part of the RECORD command and is fixed before
the DMA raises ``AWVALID``. We count from the first cycle in which the FETCH
is presented to the first cycle in which the RECORD is presented and add
``RecordAwDelay`` (4). That constant is the delay from the acceptance of a
RECORD by an idle ``rpk_dma`` to its ``AWVALID``. The RECORD is always sent to
an idle DMA, which takes it in the same cycle. A change to the DMA's command
pipeline must update the constant. The count saturates at 2^32 - 1.

Decode
------

The first stage registers one flag per check of the specification's table
and builds ``job_t`` and the commands. The second stage picks the status in
the table's order. A few points the table leaves open are settled this way:

* A slot is named by ``RSA_CRT_PRIV`` and by ``MODEXP_SEC`` with
  ``SLOT_EXP``. ``KEY_LOAD`` and ``ZEROIZE`` from a secure ring give
  ``UNSUPPORTED``.
* A secret opcode that passes the slot checks gives ``UNSUPPORTED``. In this
  build every slot is empty, so that only happens for ``MODEXP_SEC`` without a
  slot, ``KEY_LOAD`` and ``ZEROIZE``.
* ``MODINV`` ignores ``len_b`` and ``addr_b`` entirely.
* An operand is out of range when ``addr + len`` exceeds 2^40. An operand of
  length 0 is checked only for bits 63:40.

The slot table has eight entries (valid, type, s and the prime flag), all
empty after reset. Only the valid bit is read in this build.

Registers
---------

These readings of the register rules are ours and may need the
specification's text:

* An address with ``paddr[1:0]`` not zero is unmapped.
* A read of ``ABORT`` returns 0 without ``pslverr``.
* ``SIZE`` and ``PROD`` compare the whole 32-bit write value, so a value with
  stray upper bits gives ``pslverr``. Other registers ignore bits they do not
  define.
* ``STATUS.SWEEP`` is high while ``sweep.busy`` is high or the reset sweep
  has not ended. ``STATUS[3:2]`` reads 0 without a job and is not masked for
  non-secure reads.

Abort
-----

An ``ABORT`` write clears ``ENABLE`` in every case. It hits the job when the
job's ring is written, no abort is already in progress and the job is not
committed. The job is committed in ``S_RECORD`` from the first cycle in which
``dma.record_issued`` is high, so an abort in that cycle or later has no
effect on the job.

A hit moves the scheduler to ``S_DRAIN``:

* ``dma.abort`` rises in the cycle of the APB write itself, because a
  registered abort would let a queued RECORD raise ``AWVALID`` one cycle
  later. It stays high until ``dma.idle`` is high and every command has had
  its ``done``.
* A command that is presented but not yet accepted is withdrawn.
* ``job.abort`` is raised only if the sequencer was started, and held until
  ``job.done``.

Then one ``SWEEP_WORK`` is requested and the scheduler waits for
``sweep.busy`` to rise and fall, and the ``ABORTED`` record is written at the
job's index. This happens even when the abort came before the descriptor was
read. A descriptor that has been picked always gets its record. The record
carries the sequencer's product counts if it ran, and 0 otherwise.

The abort path relies on three properties of the DMA:

* it raises no new ``AWVALID`` in the cycle after ``abort`` is high,
* a queued RECORD whose ``AWVALID`` has not been raised is dropped with its
  ``done`` pulse and never written,
* ``record_issued`` does not depend combinationally on ``abort``.

Assertions
----------

``rpk_host_checker`` is bound to every ``rpk_host`` and checks:

* ``pready`` exactly in the access phase, ``pslverr`` only with ``pready``,
  ``prdata`` 0 outside reads,
* DMA commands stable until accepted (except at an abort), no ``done``
  without a command, ``dma.abort`` held until ``dma.idle``,
* no FETCH before ``boot_done``, the FETCH and every later command with the
  captured security,
* ``job.start`` only while idle and one cycle long, ``job.abort`` only after a
  start and held until ``job.done``, ``sweep.req`` only while not busy,
* one job in flight, exactly one record issued per fetched descriptor, the
  record index equal to ``CONS``,
* the FETCH address equal to ``DESC_BASE + 64*CONS`` and the RECORD address
  equal to ``CPL_BASE + 16*CONS`` of the job's ring,
* every RECORD accepted by an idle DMA, and its ``record_issued`` rising
  exactly ``RecordAwDelay`` cycles after the acceptance unless an abort
  drops it first,
* ``record_done`` with every response to a RECORD, so the abort override in
  the scheduler never applies to a record,
* ``CONS`` changes only by one step per record of its ring, or to 0 on a
  ``SIZE`` write.

Unit testbench
--------------

``dv/unit/host`` holds a SystemVerilog bench with models of the DMA
(in-order commands, random latency and ``cmd_ready``, error injection by
address, abort drop), the sequencer and the sweeps. Expected values come from
the specification: register reset values and rules, decode statuses for 42
descriptors, round-robin order over four rings, record fields and cycle
count, bus errors on every command kind, a halted ring, an abort at every
cycle offset across a whole job, a doorbell during an abort and a reset in
mid-job. ``make -C dv/unit/host test`` runs it on four seeds with random
initial state, and ``make -C dv/unit/host lint`` runs Verilator ``-Wall`` and
slang on the unit.

The bench's DMA model raises a RECORD's ``AWVALID`` exactly
``RecordAwDelay`` cycles after an idle acceptance. Against the real
``rpk_dma``, the delay is checked by the host checker in every top-level
test, so a change to the DMA's command pipeline that moves the record's
``AWVALID`` fails them all until the constant follows it.
