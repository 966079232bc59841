Power control
=============

``rpk_pwr`` owns one ``rpk_clock_gate`` per unit below the host and runs the
Q-Channel handshake with the SoC power controller. It stays on the free
clock, together with ``rpk_host``. Each unit's gate is opened by an active
term that the top level builds from the unit's own interface signals, and
stays open for four more cycles after the term falls. The Q-Channel state
decides whether any gate may open at all and tells the host, through
``hold``, when to start no new job.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``clk``, ``rst_n``
     - in
     - free clock and synchronous active-low reset
   * - ``test_en``
     - in
     - scan enable, opens every gate through the gate's own test input
   * - ``qreqn``
     - in
     - Q-Channel request, asynchronous, through ``rpk_sync``
   * - ``qacceptn``, ``qdeny``, ``qactive``
     - out
     - Q-Channel response
   * - ``pwr`` (``rpk_pwr_if.pwr``)
     - ``hold`` out, ``quiet`` and ``work`` in
     - quiescence handshake with the host
   * - ``active[NumGates-1:0]``
     - in
     - per-gate active terms, indexed by ``gate_e``
   * - ``gclk[NumGates-1:0]``
     - out
     - gated clocks, indexed by ``gate_e``

Clock gates
-----------

A gate's enable (``enable[g]`` inside ``u_pwr``) is high in three cases:

- while ``rst_n`` is low, because every unit resets synchronously and needs
  its clock to do so,
- outside Q_STOPPED, while ``active[g]`` is high,
- outside Q_STOPPED, for the four cycles after ``active[g]`` falls.

The four-cycle tail covers a scratchpad or buffer read return
(``PortReadLat`` is 2) and the registered done or valid pulse behind it,
which must see one more edge to fall again. A new active cycle restarts the
tail. ``test_en`` is not part of ``enable``. It goes to the gate's own
scan-enable input, which is ORed in ahead of the latch, so it opens every gate
in every state.

The active terms are combinational, and the gate latch is transparent while
``clk`` is low. A command or request pulse from the host therefore opens its
unit's gate for the edge that ends the same cycle, and no unit misses a
pulse.

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Gate
     - Clocks
     - Active term
   * - ``GATE_DMA``
     - ``u_dma``
     - ``dma_ctl.cmd_valid || !dma_ctl.idle || dma_ctl.abort``
   * - ``GATE_SPAD``
     - ``u_spad``
     - ``sweep.req || sweep.busy || !sweep.boot_done || dma_spad.req ||
       seq_spad.req || key_ctl.start || key_ctl.busy``
   * - ``GATE_FILE``
     - ``u_mont_pair`` (``clk``)
     - ``pair_ctl.step_valid || !pair_ctl.idle || pair_ctl.clear ||
       pair_ctl.clearing || pair_ctl.abort || pair_buf.req || |pair_ctl.busy``
   * - ``GATE_MONT0``
     - ``u_mont_pair`` (``mont_clk[0]``)
     - ``pair_ctl.busy[0] || (pair_ctl.step_valid && pair_ctl.step_ready &&
       pair_ctl.step.mont0.en) || pair_ctl.clear || pair_ctl.clearing ||
       pair_ctl.abort``
   * - ``GATE_MONT1``
     - ``u_mont_pair`` (``mont_clk[1]``)
     - ``pair_ctl.busy[1] || (pair_ctl.step_valid && pair_ctl.step_ready &&
       pair_ctl.step.mont1.en) || pair_ctl.clear || pair_ctl.clearing ||
       pair_ctl.abort``
   * - ``GATE_ADDINV``
     - ``u_addinv``
     - ``addinv_ctl.cmd_valid || addinv_ctl.busy || addinv_ctl.abort ||
       addinv_buf.req``
   * - ``GATE_SEQ``
     - ``u_expseq``
     - ``!job.idle || job.start || job.abort``

``pair_ctl.busy[1]`` stays high until ``mont1``'s output pass has ended, so
``mont1`` is never gated while its result still streams out. An instance
term takes a new step only in the cycle it is accepted. The sequencer offers
the next step while the pair still holds it back for the previous output
pass, and a term on ``step_valid`` alone would keep ``mont1`` running through
a whole zero-digit step of ``MODEXP_PUB`` in that case. With ``step_ready``
in the term, the enable of ``mont1`` falls four cycles after its output pass
ends, and it stays low to the end of every zero-digit step.

The instance terms are the clocking rule of the Montgomery pair note,
section "Clocking", with the reset term covered by the open gates in reset.
The clear pulse also opens the instance gates in its own cycle, and
``pair_ctl.clearing`` keeps them open for the 64 cycles of the clear.

Q-Channel
---------

The state table of the Q-Channel is in the Ruacana-PKE interface note,
section "Power control". ``qreqn`` passes a two-flop ``rpk_sync`` that
resets to 0, so a request that is already low at the end of reset is never
mistaken for a release. A change of ``qreqn`` reaches the state register on
the third rising edge after it.

.. list-table::
   :header-rows: 1

   * - State
     - Encoding
     - ``hold``
     - Gates
     - Next state
   * - Q_STOPPED
     - ``000``
     - 1
     - all closed
     - Q_EXIT when the synchronized ``qreqn`` is high
   * - Q_EXIT
     - ``001``
     - 1
     - by enable
     - Q_RUN
   * - Q_RUN
     - ``010``
     - 0
     - by enable
     - Q_REQUEST when the synchronized ``qreqn`` is low
   * - Q_REQUEST
     - ``011``
     - 1
     - by enable
     - Q_STOPPED if ``quiet``, otherwise Q_DENIED
   * - Q_DENIED
     - ``110``
     - 0
     - by enable
     - Q_RUN when the synchronized ``qreqn`` is high

Bit 1 of the state is ``qacceptn`` and bit 2 is ``qdeny``, so both outputs
come straight from flops and cannot glitch. Both are also ANDed with
``rst_n``, because with a synchronous reset the state register clears only
at the first edge of the reset, and ``qacceptn`` must be low for the whole
reset (Ruacana-PKE interface note, section "Reset"). ``hold`` is high in
reset as well.

Q_REQUEST lasts exactly one cycle. The answer depends only on ``quiet`` in
that cycle. The host sees ``hold`` high in the same cycle and starts no job,
so a job that opens in the cycle the request arrives has already made
``quiet`` low. ``qactive`` is ``!quiet || work``, without a register.

An accepted request closes every gate in the next cycle, including a gate
whose four-cycle tail is still running. This is safe because ``quiet``
requires the job's record response to have returned and the DMA to be idle,
which is at least one cycle after the last done pulse of the job.

Ungated registers
-----------------

``rpk_host`` and ``rpk_pwr`` run on ``clk``, so the gates cannot stop
their flops. They are built so that no register moves while the block is
idle:

* the host's cycle counter advances only while a job is open (Host
  interface and scheduler note, section "Cycle count"),
* the hold counters count down to 0 and stop there,
* the ``qreqn`` synchronizer and the Q-Channel state move only when
  ``qreqn`` changes,
* the other host registers load only on an APB write, a pick or a job
  event, and the registers that load every cycle (the entry addresses and
  ``irq_q``) take values that change only after an APB write or a record.

The testbench checks this in every test with the host idle monitor
(Ruacana-PKE testbench, section "Power and clearing monitors").

Simulation model of the gate
----------------------------

``rpk_clock_gate`` maps to ``ICGx1_ASAP7_75t_R`` in synthesis. For
simulation it is a latch that is transparent while ``clk`` is low, followed
by an AND with ``clk``. Verilator 5.052 schedules the latch and the AND with
the clock triggers, ahead of the non-blocking updates of the edge, so a flop
on a gated clock and a flop on ``clk`` sample the same values. The unit
testbench checks this with a flop per gated clock that samples a counter
kept on ``clk``, and no change to the wrapper was needed. The latch is the
only one in the design, and ``syn/elab.sh`` excludes latches inside
``rpk_clock_gate.sv`` from its latch check.

Elliptic-curve engine
---------------------

The number of gates is the parameter ``GateCount``, which defaults to the
engine's ``NumGates``. ``rpk_ecc_top`` sets it to ``EccNumGates`` and indexes
``active`` and ``gclk`` by ``ecc_gate_e``. The enables, the hold tail and the
Q-Channel are the same for every gate count. eqy (sat strategy, depth 5, the
clock-gate cell as a black box) proves ``rpk_pwr`` at the default equivalent
to its release 1.0 source. The active terms of that block are:

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Gate
     - Clocks
     - Active term
   * - ``EGATE_DMA``
     - ``u_dma``
     - as ``GATE_DMA``
   * - ``EGATE_RF``
     - ``u_rf``, ``u_mul`` (``clk``)
     - ``dma_rf.req || rf_ctl.clear || rf_ctl.clearing``, or any multiplier
       or ALU term below
   * - ``EGATE_MONT0``
     - ``u_mul`` (``mont_clk[0]``)
     - ``mul_ctl.busy[0] || (mul_ctl.valid[0] && mul_ctl.ready[0]) ||
       mul_ctl.clear || mul_ctl.clearing || mul_ctl.abort``
   * - ``EGATE_MONT1``
     - ``u_mul`` (``mont_clk[1]``)
     - the same with index 1
   * - ``EGATE_ALU``
     - ``u_alu``
     - ``alu_ctl.valid || alu_ctl.busy || alu_ctl.clear ||
       alu_ctl.clearing || alu_ctl.abort``
   * - ``EGATE_SEQ``
     - ``u_seq``
     - ``!job.idle || job.start || job.abort || sweep.req || sweep.busy ||
       !sweep.boot_done``

The register file's gate follows both arithmetic units, because every unit
port write lands in ``u_rf`` and the multipliers' stream control runs on
that clock. For the multiplier part of its term, a command counts from
``mul_ctl.valid`` on, whether or not it is accepted. The sequencer's gate
stays open until the reset clear has ended, because the sequencer runs that
clear.

Verification
------------

The unit testbench (``dv/unit/pwr``, run by ``make unit``) drives
``qreqn``, ``quiet``, ``work``, the active terms, ``test_en`` and ``rst_n``,
and compares the outputs and the rising edges of every gated clock each
cycle with a reference model written from the state table. The directed
cases are:

- reset with every active term high (one edge per gate per reset cycle) and
  the exit through Q_EXIT,
- an accepted request, active terms in Q_STOPPED (no edge), ``work`` raising
  ``qactive``, and the exit,
- a denied request held until ``qreqn`` rises,
- ``quiet`` changing in the Q_REQUEST cycle, in both directions,
- ``qreqn`` changes in Q_STOPPED, Q_EXIT, Q_REQUEST and Q_DENIED,
- reset in Q_STOPPED, with ``qreqn`` low and then high,
- a ``qreqn`` glitch between two edges (ignored) and across one edge (a full
  request, accepted or denied),
- the hold tail for active lengths 1 to 6, and a restart inside the tail,
- ``test_en`` in Q_STOPPED.

A random phase then runs 200,000 cycles of random inputs with rare resets.

``rpk_pwr_checker`` is bound to ``rpk_pwr`` in the unit and top-level
testbenches. It asserts that ``qacceptn`` low and ``qdeny`` high never meet,
that ``qacceptn`` falls and ``qdeny`` rises only after a quiet or busy
Q_REQUEST, that Q_REQUEST lasts one cycle, that ``hold`` is high whenever
``qacceptn`` is low, that ``qactive`` is ``!quiet || work``, and that every
enable follows the rule above, which closes every gate in Q_STOPPED and
opens every gate in reset.

The top-level tests (``make test``) run with every gate in place and the
checker bound. The testbench's own Q-Channel, reset, idle and gating tests
are listed in the Ruacana-PKE test plan.

Limits
------

- The enable path runs from unit outputs through the active terms into the
  gate latch within one cycle. ``make synth`` instantiates
  ``ICGx1_ASAP7_75t_R``, whose enable pin has setup arcs to its clock, but
  we have not looked that path up in the reports, and the gated clocks have
  no insertion delay before placement.
