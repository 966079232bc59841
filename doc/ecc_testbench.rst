Elliptic-curve engine testbench and test plan
=============================================

The testbench ``rpk_ecc_tb`` puts ``rpk_ecc_top`` between the engine's
behavioral models. The AXI4 memory answers the DMA, the TRNG model feeds the
TRNG port and the Q-Channel model drives ``qreqn``. The tests drive the APB
port with the engine's driver tasks (``rpk_tb_drive.svh``) and firmware
helpers (``rpk_fw.svh``), which ``rpk_ecc_fw.svh`` extends for the three
elliptic-curve opcodes. Every model, monitor and checker runs in every test
and counts its own errors, and one verdict line at the end covers them all.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Instance
     - Module
     - Role
   * - ``dut``
     - ``rpk_ecc_top``
     - Design under test, every port connected by name. It runs on ``clk``
       itself.
   * - ``u_mem``
     - ``rpk_axi_mem``
     - AXI4 memory of the engine's testbench, with its own reset.
   * - ``u_trng``
     - ``rpk_trng_model``
     - Random word source of the engine's testbench.
   * - ``u_qch``
     - ``rpk_qch_model``
     - Q-Channel controller of the engine's testbench, with ``clock_on``
       tied high.
   * - ``u_axi_chk``, ``u_apb_chk``
     - ``rpk_axi_checker``, ``rpk_apb_checker``
     - AXI4 and APB4 port rules as concurrent assertions.
   * - ``u_scalar``
     - ``rpk_ecc_scalar_scoreboard``
     - Scalar, blinded scalar and TRNG words on AXI write data and APB
       reads, through an instance of the engine's ``rpk_key_scoreboard``.
   * - idle counter
     - processes of ``rpk_ecc_tb``
     - Edges of the six gated clocks in the idle window.
   * - clear check
     - processes of ``rpk_ecc_tb``
     - Register file and multiplier stores at every record.
   * - reset check
     - processes of ``rpk_ecc_tb``
     - Valid and ready outputs in reset, and every gate open in reset.

The clock runs at 400 MHz and the testbench drives every port 0.2 ns after
the rising edge, as in the engine's testbench. Unlike there, the design's
clock is never stopped (``clk_stop`` stays 0), and the block sees Q_STOPPED
only through its handshake.

The tests are methods of ``rpk_ecc_tests``, ``rpk_ecc_tests_errors`` and
``rpk_ecc_tests_corner``, which derive in turn from ``rpk_ecc_fw`` and the
engine's ``rpk_fw``. ``run_ecc_test`` dispatches on ``+T``. The main process
resets the design and the memory for 16 cycles, runs the test, waits two
cycles and gives the verdict. In ``ecc_reset_one_edge`` that first reset is
the first edge of ``clk`` alone, and in ``ecc_reset_round_robin`` it keeps its
length but has ``qreqn`` low from the start, so both tests begin in
Q_STOPPED. The run prints ``TEST <name> SEED=<seed>
PASS`` and ends with ``$finish``, or prints ``FAIL errors=<n>`` and ends with
``$fatal``. The error count adds ``tb_error``, the memory, TRNG and
Q-Channel models, both port checkers, the scalar scoreboard, the idle
counter, the clear check and the reset check. A test that never increments
``tb_check_count`` fails with one error, and the cycle watchdog fails the
run with ``FAIL watchdog``. A bound assertion that fails stops the run, so
it leaves no ``PASS`` line.

Reference model
---------------

``rpk_ecc_model_pkg`` predicts every job from its descriptor and the operand
bytes as the memory holds them. It applies the decode checks in the order of
*Ruacana-PKE elliptic-curve engine interface*, section Decode checks, then
the point checks (P before Q), and on ``OK`` computes the result. A result at
the identity gives ``POINT_INFINITY``. The arithmetic is done in C through
DPI-C (``rpk_ecc_dpi.c``).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Source
     - Expected values
   * - ``rpk_ecc_dpi.c``, P-256 and P-384
     - OpenSSL ``EC_POINT_mul`` and ``EC_POINT_add``. A point is on the
       curve when both coordinates are below p and OpenSSL accepts it, and
       the model stops if its own evaluation of y^2 = x^3 - 3x + b
       disagrees.
   * - ``rpk_ecc_dpi.c``, Ed25519
     - Affine unified addition and double-and-add from the top bit over
       OpenSSL BN, with d and the generator computed from their
       definitions. This is a different algorithm from the RTL's ladder in
       extended coordinates.
   * - ``dv/tests/cases/ecc_keys.txt``, ``ecc_mul.txt``, ``ecc_add.txt``
     - Written by ``dv/tests/gen_ecc_cases.py`` (seed 20260323) with the
       Python cryptography package. Eight keys per curve (1, 2, n - 1 and
       five random scalars on the NIST curves, eight random seeds on
       Ed25519), six products and six sums per NIST curve, the last sum a
       doubling.
   * - ``dv/tests/fixtures/ecc_*``
     - Published vectors, their source named by title and section in each
       file: the five Ed25519 keys of the EdDSA test vectors, and the 256-
       and 384-bit ECDH vectors of the IKE ECP groups. The generator stops
       when one of them disagrees with the cryptography package.

A test that reads a case or fixture requires the design's output to equal
the model's, and the model's to equal the file's. The model predicts the
TRNG words (two for an ``EC_MUL`` with ``BLIND`` that passes its point
checks, none otherwise). It predicts product counts only for decode rejects,
which must carry zero. A random point is k*G for a k in 1 to n - 1 from the
model's own generator, seeded with one ``$urandom`` word of the test. A
random scalar is B random bytes (B being the curve's byte length, 32 or 48)
and may reach or pass n.

Firmware helpers
----------------

``ecc_setup`` reads ``ID`` (0x52504B45) and ``CAPS``, waits up to 5,000
cycles for ``STATUS`` to show neither a sweep nor a job, and sets up the four
rings with 16 entries each, ring 0 secure and the others non-secure. Every
operand starts at a chosen byte offset past a 256-byte boundary.

``ecc_post`` writes the descriptor, asks the model, fills the output area
with 0xA5, allows the record and, for a job that may store, the output area
to be written, and gives the scalar of an ``EC_MUL`` to the scalar
scoreboard. ``ecc_run`` rings the doorbell, polls ``CONS`` and checks every
record of the ring in ring order:

* status, phase and index, and ``bus_write`` and ``bus_resp`` for an
  expected ``BUS_ERROR``
* ``cycles`` between 1 and the cycles the test saw since the doorbell
* zero product counts after a decode reject
* on ``OK`` the output bytes against the model, and on every other status an
  output area still filled with 0xA5
* the TRNG words the batch took against the sum of the model's counts, when
  every job of the batch ended as predicted

``ecc_finish`` runs at the end of each test. Every strobed byte of every W
beat must lie in an allowed area, and every request must carry ``AxCACHE``
0b0010 and ``AxPROT[0]`` 0. Each job prints one ``JOB`` line.

Scalar scoreboard
-----------------

``rpk_ecc_scalar_scoreboard`` feeds an instance of the engine's key
scoreboard through its key-manager port, so the engine's rules apply. Every
lane of every W beat and the strobed byte stream across beats (records
included) are searched for a watched word or its byte-swapped form, and
every APB read for a 32-bit half of one. The watched words are:

* every nonzero 64-bit word of each ``EC_MUL`` scalar k that passed decode
* every TRNG word taken, as it came, with bits 63 and 0 set (r') and with
  bit 63 set (lambda)
* for every ``BLIND`` scalar posted so far, ``k + r'*h*n`` for every TRNG
  word taken afterwards, with ``h*n`` from the model (512-bit arithmetic)

A word with fewer than 16 or more than 48 set bits is not watched, by the
key scoreboard's rule. The scoreboard never forgets a word, except when a
self-test claims its reports.

Idle counter
------------

The counter counts rising edges of the six gated clocks of ``rpk_pwr``. A
window opens once 32 cycles have passed since the write response of a
record, with no read address, no write address, no APB write to a ring's
``CTRL`` or ``PROD`` and ``test_en`` low meanwhile. Any of these closes it.
An edge of a gated clock inside a window is an error. The same processes
require every gate to give edges in reset from its second cycle, because a
gate latches its enable while ``clk`` is low. Each run prints the windows,
their cycles and the toggles seen.

Clear check at each record
--------------------------

In the cycle in which a record's ``AWVALID`` first rises, the testbench reads
by hierarchical name the 256 words of the register file, its three pairs of
read registers, its DMA read register and the T and T-N stores of both
multipliers. A nonzero word is an error naming the first one. The check runs
at every record, decode rejects included, because a job that passed decode
clears the block before its record and a reject leaves it clear. Each run
prints the records checked.

In reset, ``pready``, ``trng_ready``, ``awvalid``, ``arvalid``, ``wvalid``,
``rready`` and ``bready`` must be low, and ``qacceptn`` too from the first
reset edge on.

Bound assertions
----------------

``dv/ecc.f`` compiles these checkers after the RTL of ``rtl/rpk_ecc.f``.
``rpk_mont_pair_checker`` is compiled as well, but ``rpk_mont_pair`` is not
part of this block. ``rpk_host_checker`` is not bound here, because it reads
the engine decode's slot table.

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Checker
     - Bound into
     - Rules
   * - ``rpk_ecc_rf_checker``
     - ``rpk_ecc_rf``
     - No two writers on one word in a cycle. From the first clear on,
       every unit read against a shadow copy kept from the write ports.
       ``clearing`` exactly one cycle after ``clear``
       (``clear_one_cycle``), and ``clear`` low from the second reset edge
       on (``clear_low_in_reset``, E6). DMA grant and read latency.
   * - ``rpk_ecc_mul_checker``
     - ``rpk_ecc_mul``
     - ``out_ready`` of both ``rpk_mont`` instances tied high (E2). No ready
       during an abort or a clear, ``clearing`` for ``MaxWords`` cycles.
       Output passes write their destination words in order. Ready only
       after every stream read of the command and after a plain product's
       output pass. No stream read of a word that an older command has not
       yet written, the bypass cycle allowed.
   * - ``rpk_ecc_alu_checker``
     - ``rpk_ecc_alu``
     - Command held until taken or aborted, legal command, curve and s.
       Fixed latency of each command, done in order. Reads, writes and
       scalar words owned by a command and in order. Quiet after an abort,
       clear only when idle, ``clearing`` one cycle after ``clear``
       (``a_clearing_follows``), and ``clear`` low from the second reset
       edge on (``a_clear_low_in_reset``, E6).
   * - ``rpk_ecc_seq_checker``
     - ``rpk_ecc_seq``
     - The register hazard rule rebuilt from the unit ports
       (``a_product_hazard``, ``a_alu_hazard``, E3). Paired products accepted
       in one cycle. Every ``ALU_SWAP`` carries the scalar bit XOR the
       previous one from the checker's own copy of the scalar
       (``a_swap_bit``), and no other command a condition. TRNG ready only
       while running, held until taken, timed out or aborted, and low after
       the timeout. Call stack depth. Clear on all units together and only
       when idle, and every clear ends with the units idle and the scalar
       register, random words and swap bit zero (``a_clear_ends_clean``).
   * - ``rpk_pwr_checker``
     - ``rpk_pwr``
     - Q-Channel handshake. Each gate open in reset, closed in Q_STOPPED,
       and otherwise open exactly while its unit was active in this cycle
       or one of the last four.
   * - ``rpk_ring_order_checker``
     - ``rpk_host``
     - Ring order, ``CONS``, records and commit point against the ghost
       state of the formal ring proof, and the proof's assumptions about
       the DMA and the sequencer.
   * - ``rpk_dma_checker``, ``rpk_dma_fifo_checker``
     - ``rpk_dma``, ``rpk_dma_fifo``
     - AXI handshake stability, burst shape, outstanding addresses, W beats
       per burst, command order, commit point, FIFO overflow and underflow.
   * - ``rpk_mont_checker``, ``rpk_mont_fifo_checker``
     - ``rpk_mont``
     - Quotient, T below 2N, output below N, operand isolation and port
       sharing of each multiplier, and its output FIFO against a queue.

No rule of the four ``rpk_ecc_*`` checkers compares a sample taken at or
before a reset edge with a later one. A reset edge samples the inputs of a
unit before they are reset, and the unit clocks stay off in Q_STOPPED, so a
unit checker's next sample can come many cycles later, after Q_EXIT. In
that first sample after reset, a rule that looks back uses the reset values
or is not checked.

Building and running
--------------------

``dv/ecc/ecc.mk`` is included by the top ``Makefile`` and builds the bench
into ``build/ecc_tb`` with the flags of the engine's testbench, top module
``rpk_ecc_tb``, the lists ``rtl/rpk_ecc.f`` and ``dv/ecc.f``, the waivers of
``rtl/rpk.vlt`` and both DPI sources linked with OpenSSL.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Command
     - Runs
   * - ``make ecc-test``
     - Every line of ``dv/tests/ecc_test_list.txt`` with
       ``dv/run_tests.sh``, logs in ``build/ecc_test``, then the
       constant-time comparison across shards into
       ``build/ecc_test/constant_time.txt``. Either failing fails the
       target. ``make test`` runs it after the unit benches and the
       engine's list.
   * - ``make sim T=ecc_corner_e4 BITS=255 SEED=834``
     - One test. A name among the test names of ``rpk_ecc_tests*.svh``
       selects this bench.
   * - ``make cycles``
     - The engine's figures, then ``make ecc-cycles``: ``ecc_cycles`` on
       each curve at seed 1 with a table against the budgets, then all 48
       constant-time shards and their comparison, in ``build/ecc_cycles``.

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Plusarg
     - Default
     - Meaning
   * - ``+T=<name>``
     - required
     - Test name.
   * - ``+SEED=<n>``
     - 1
     - Seeds the main process and every model.
   * - ``+BITS=<n>``
     - 0
     - Curve by field size: 384 for P-384, 255 for Ed25519, anything else
       P-256. ``ecc_random`` takes it as its number of rounds (2 when 0).
   * - ``+TIMEOUT=<n>``
     - 20,000,000
     - Cycle watchdog. ``ecc_setup`` raises it to the test's own limit.

Tests
-----

Unless a row says otherwise, a test runs on ring 0 with the memory's default
latency of 1 to 16 cycles and a TRNG that offers a word in every idle cycle.
The tests named ``ecc_err_*`` and ``ecc_corner_*``, except
``ecc_corner_e4``, also check after each job or batch of up to 15 jobs that
``IRQ_STATUS`` shows ``DONE`` (or ``ERROR``), that ``irq`` is high, and that
the W1C write clears both.

In the last column, requirement sections are those of *Ruacana-PKE
elliptic-curve engine interface*, corner cases those of the block's plan
(k = 0, 1, 2, n - 1, n, n + 1 and 2^L - 1; P = G and P = -G; EC_ADD with
Q = P, Q = -P and G; coordinates p and p + 1; off-curve and twist points;
small-order Ed25519 points with and without BLIND; TRNG starvation during
blinding; abort in mid-ladder; bus errors on every operand; a Q-Channel
request during a job; a fault forced in mid-ladder), and E1 to E8 the items
of *Design review*, section Elliptic-curve engine.

.. list-table::
   :header-rows: 1
   :widths: 15 14 47 24

   * - Test
     - Curves and seeds
     - What it checks
     - Covers
   * - ``ecc_basic``
     - 384, 256, 255, seeds 11, 12, 13
     - ``EC_MUL`` with no flag, ``BASE``, ``BLIND``, ``VERIFY`` and all
       three, each on a random k and P at byte offsets 0 to 4. ``EC_ADD`` of
       two random points, P + P, and G + (-G), which ends
       ``POINT_INFINITY``. ``EC_CHECK`` of a random point and of G.
     - Opcodes, Results, E3
   * - ``ecc_random``
     - 2 rounds, seeds 21, 22
     - Each round posts 2 to 5 jobs on each ring, one an ``EC_MUL`` with
       random flags, the others ``EC_ADD`` (Q = P in one of five) or
       ``EC_CHECK``, each on a random curve at a byte offset of 0 to 15, and
       rings all four doorbells together. Memory latency 1 to 40 with 25 %
       backpressure, TRNG offering in half the idle cycles. The TRNG words
       are counted over the round, and every request must carry the
       ``AxPROT`` of its ring (0b000 on ring 0, 0b010 on the others).
     - E3, all four rings at once
   * - ``ecc_constant_time``, ``ecc_constant_time_blind``
     - 256, 384, 255, seeds 400 to 407, 410 to 417, 420 to 427 (``VERIFY``)
       and 430 to 437, 440 to 447, 450 to 457 (``BLIND`` and ``VERIFY``)
     - The seed modulo 8 is the shard, and a shard runs 25 ``EC_MUL``
       jobs on random k and P, alone, at a fixed latency of 20 and offset 0.
       A job that ends ``OK`` or ``POINT_INFINITY`` must equal the shard's
       first job in record cycles, both product counts and cycles from the
       ``PROD`` write to the record's AW, and an ``OK`` job also in the
       length and doorbell offset of every AR and AW. The eight shards of a
       curve and flag set must then agree on the four figures
       (``dv/ct_shards.awk``), 200 jobs in all.
     - Constant time, the constant-time budget
   * - ``ecc_cycles``
     - 384, 256, 255, seed 1
     - One ``EC_MUL`` with ``BLIND`` and ``VERIFY`` at a fixed latency of
       100, which must end ``OK``. The cycles from the ``PROD`` write's
       access phase to the record's AW handshake must be at most 340,000 on
       P-256, 660,000 on P-384 and 230,000 on Ed25519.
     - Cycle budgets, E2
   * - ``ecc_verify_fault``
     - 384, 256, 255, seeds 71, 72, 73
     - A ``VERIFY`` reference job gives its length, and its ``ALU_SWAP``
       commands give the ladder registers, exactly three per point on the
       NIST curves and four on Ed25519, swapped at least 8B times. Then for
       ``mont0`` and for ``mont1`` a new ``VERIFY`` job whose multiplier
       write data is forced to zero for 2,000 cycles from half that length,
       assertions off meanwhile. Both must end ``VERIFY_FAULT`` with the
       output area untouched.
     - E1, fault in mid-ladder
   * - ``ecc_idle``
     - 256, 255, seeds 31, 32
     - Nine jobs, ``EC_MUL`` with no flag, with ``BLIND`` and ``VERIFY``,
       with ``BASE`` and with k = 0, ``EC_ADD``, ``EC_ADD`` of G and -G,
       ``EC_CHECK`` of a good and of a bad point, and opcode 0x13. 232
       cycles after each job's check a new idle window must have opened,
       and the latest must have lasted at least 150 cycles. Then
       every ``active`` input of ``rpk_pwr`` is forced high for 8 cycles in
       the window, and the counter must report edges.
     - Power, idle budget
   * - ``ecc_reset``
     - 256, 255, seeds 41, 42
     - A ``BLIND`` and ``VERIFY`` job is reset at half the length of a
       reference job. In the first cycle after reset an APB write of
       ``ENTROPY_TIMEOUT``, which must read back, then ``ID`` and ring 0's
       ``CTRL``, ``CONS`` and ``SIZE`` at their reset values. The Q-Channel
       request made next must be denied. After the reset clear, 400 cycles
       without ``trng_ready``, TRNG word or read, and every
       register-file word, read register and T and T-N word zero. The
       dropped job has no record and no output, and a job runs after the
       rings are set up again.
     - E5, Clearing
   * - ``ecc_reset_one_edge``
     - 256, 384, 255 in turn, seeds 90 to 101
     - The run's first reset holds ``rst_n`` low for one rising edge of
       ``clk`` alone, with ``qreqn`` low and every flop at a random
       power-up value (``dv/run_tests.sh`` passes
       ``+verilator+rand+reset+2`` and the seed, ``make sim`` does not).
       The bound assertions run from the first cycle after reset. In that
       cycle the block must be in Q_STOPPED, and an APB write of
       ``ENTROPY_TIMEOUT`` with its setup phase there must end in its
       access phase without ``PSLVERR`` and read back. ``ID``, ``STATUS``
       (``SWEEP`` high, no job) and every register of the four rings but
       ``ABORT`` must hold their reset values. Once ``qreqn`` has risen, the
       reset clear must end within 5,000 cycles and leave every
       register-file word, read register and T and T-N word zero. An
       ``EC_MUL`` with ``BLIND`` and ``VERIFY``, an ``EC_ADD`` and an
       ``EC_CHECK`` on random operands follow.
     - E6, Clearing
   * - ``ecc_reset_round_robin``
     - 256, 384, 255, 256 in turn, seeds 840 to 843
     - Three parts, each after its own reset. All four rings are set up
       while no job can start, each gets an ``EC_CHECK`` and a
       ``BAD_OPCODE`` descriptor, and every doorbell is rung. Ring 0 counts
       as served last after reset, so the descriptor fetches in the AR log
       must come from rings 1, 2, 3, 0, 1, 2, 3, 0, and every record must
       match the model. The first part follows the run's first reset,
       held with ``qreqn`` low, and sets up in Q_STOPPED. The
       second follows a job on ring 3 alone and an accepted request, resets
       with ``qreqn`` held low and sets up in Q_STOPPED. The third resets
       2,000 cycles into an ``EC_MUL`` on ring 2 with ``qreqn`` high and
       sets up the rings from their reset values while the reset clear
       runs, which ``STATUS.SWEEP`` must show after the last doorbell. A
       part whose setup state cannot be shown fails. A deliberate test bug
       on a copy of the design, which leaves the scheduler's served-last
       ring out of reset, fails the second and third parts on all four
       seeds and the first on seeds 840, 841 and 843, whose random
       power-up value of that ring was not 0.
     - Operation (round-robin order), Reset
   * - ``ecc_qch``
     - 256, seed 51
     - A request 2,000 cycles into an ``EC_MUL`` with ``BLIND`` and
       ``VERIFY`` is denied and the job completes. Once idle a request is
       accepted. A doorbell in Q_STOPPED fetches no descriptor within 200
       cycles and raises ``qactive``, and its ``EC_CHECK`` runs after the
       release. A ``VERIFY`` job follows.
     - Q-Channel request during a job
   * - ``ecc_scoreboard``
     - 255, 384, seeds 61, 62
     - The model's k' of a ``BLIND`` job, from the first TRNG word it took,
       must be among the scoreboard's watched words. Then the x coordinate
       of a job's predicted result is watched, and the scoreboard must
       report it when the block stores it.
     - Clearing (no scalar word on AXI or APB)
   * - ``ecc_model_check``
     - seed 800
     - No job. The model against the three case files, the fixtures, the
       group laws of each curve (0*G, n*G, (n - 1)*G = -G, (n + 1)*G = G,
       (2^L - 1)*G, 2*G = G + G, P + -P, ``BLIND`` unchanged results), the
       rejection of off-curve, twist and p and p + 1 coordinates, the
       Ed25519 points of order 2, 4 and 8 and a point outside the
       prime-order group, and 16 descriptors with hand-written statuses.
     - Reference model
   * - ``ecc_err_decode``
     - 256, 384, 255, seeds 801 to 803
     - 97 descriptors: 8 unknown opcodes, every flag bit an opcode does not
       take, slots 3 to 7, every used length field at five wrong values,
       every used area with bit 40, bit 63, or its last byte one past
       2^40 - 1, and five that fail two or more checks, where the first
       check in order must win. Each must end with the status the test
       names, which the model must predict too, with zero products, only
       descriptor reads and record writes, and no TRNG word.
     - Decode checks
   * - ``ecc_err_decode_ignored``
     - 256, 384, 255, seeds 804 to 806
     - Length and address fields an opcode does not use hold illegal
       values, and reserved bits of word 0 and words 6 and 7 are set, and
       the jobs end ``OK``. A scalar, an output and a point that end exactly
       at 2^40 - 1 are accepted.
     - Decode checks
   * - ``ecc_err_point``
     - 256, 384, 255, seeds 807 to 809
     - x = p, x = p + 1, y = p, y = p + 1 (with the other coordinate of a
       curve point where one exists), y + 1 off the curve and a twist point,
       each as P of ``EC_MUL`` with ``BLIND`` and ``VERIFY``, of
       ``EC_CHECK`` and of ``EC_ADD``, and as Q, and one ``EC_ADD`` with the
       off-curve point as P and the twist point as Q. All end
       ``BAD_POINT`` with no store and no TRNG word. -G, and on Ed25519 the
       identity and the points of order 2, 4 and 8, pass ``EC_CHECK``.
     - Point checks, coordinates p and p + 1, off-curve and twist points
   * - ``ecc_err_infinity``
     - 256, 384, 255, seeds 810 to 812
     - k = 0 and k = n on P and with ``BASE``, without flags, with
       ``VERIFY`` and with ``BLIND`` and ``VERIFY``, P + (-P) and -G + G,
       and on Ed25519 the points of order 2, 4 and 8 times their order, 8
       and three times their order (this one with ``BLIND`` and
       ``VERIFY``), and the identity doubled. All end
       ``POINT_INFINITY``. Fixed latency 20.
     - Results, Ed25519 small-order points
   * - ``ecc_err_infinity_time``
     - 256, 384, 255, seeds 813 to 815
     - The same jobs, each kind (opcode and flags) after a finite reference
       job. Each identity job must have the reference's product counts and
       a shorter record, and every one of them the same difference.
     - E7, Results
   * - ``ecc_err_entropy``
     - 256, 384, 255, seeds 816 to 818
     - ``ENTROPY_TIMEOUT`` reads 0 after reset. A secure write of 500
       reads back on a non-secure read, and a non-secure write gets
       ``PSLVERR`` and changes nothing. With the source starved and a
       timeout of 500, a ``BLIND`` job takes the word the source held, if
       any, and ends
       ``ENTROPY_TIMEOUT`` after a wait of exactly 500 cycles with
       ``trng_ready`` low afterwards. The same with a timeout of 1. Jobs
       that take no word complete while starved. A starvation of 3,000
       cycles that ends completes the job with no timeout and with one of
       12,000.
     - Random words, TRNG starvation during blinding
   * - ``ecc_err_bus``
     - 256, 384, 255, seeds 819 to 821
     - SLVERR and then DECERR on one byte of k (also with ``BASE``), P of
       each opcode, Q, the descriptor fetch, and the first and last byte
       of the store. Each ends ``BUS_ERROR`` with its ``bus_write`` and
       ``bus_resp``, and no job takes a TRNG word. A failed record write
       gives ``ERROR``, halts the ring with ``ENABLE`` clear and leaves the
       stored result intact, and the ring runs after ``ENABLE``.
     - Bus errors on every operand
   * - ``ecc_err_abort``
     - 256, 384, 255, seeds 822 to 824
     - An abort at half a ``BLIND`` and ``VERIFY`` job ends it ``ABORTED``,
       and the descriptor behind it is not fetched until ``ENABLE``. An
       abort of an ``EC_ADD`` while ``STATUS.SWEEP`` is high ends it
       ``ABORTED`` and the record waits for the clear. Then aborts of an
       ``EC_ADD`` are aimed from 6 cycles before to 2 after the first record
       ``AWVALID`` of a reference job. An abort written two or more cycles
       before the job's own first record ``AWVALID`` must give ``ABORTED``,
       one in or after that cycle ``OK``, and one a cycle before either.
       Fixed latency 20.
     - Abort in mid-ladder
   * - ``ecc_corner_scalar``
     - 256, 384, 255, seeds 825 to 827
     - k = 0, 1, 2, n - 1, n, n + 1 and 2^L - 1 on a random P and with
       ``BASE``, ``VERIFY`` on every other one. A random k on G and on -G,
       2 on -G, n - 1 on G. On Ed25519 a point outside the prime-order
       group times n, n + 1 and a random k with ``BLIND`` and ``VERIFY``.
     - Corner scalars, P = G and P = -G, E4
   * - ``ecc_corner_e1``
     - 256, 384, 255, seeds 828 to 830
     - k = 0 and k = n with ``VERIFY``, with and without ``BLIND`` and
       ``BASE``, all ``POINT_INFINITY``.
     - E1
   * - ``ecc_corner_add``
     - 256, 384, 255, seeds 831 to 833
     - Q = P, Q = -P, G + G, G + (-G), (-G) + (-G), G + Q, Q + G and
       (-G) + Q. On Ed25519 the identity on either side, the points of order
       2, 4 and 8 doubled and added to Q. On the NIST curves the six
       generated sums of the curve.
     - ``EC_ADD`` corner cases
   * - ``ecc_corner_e4``
     - 255, seed 834
     - The Ed25519 points of order 2, 4 and 8 times 1, 2 and 3, without and
       with ``BLIND``. Both against the model, the same status and output
       bytes, and the model's k' with the r the job took gives the same
       point.
     - E4, small-order points with and without ``BLIND``
   * - ``ecc_corner_vectors``
     - 256, 384, 255, seeds 835 to 837
     - On Ed25519 the secret scalar of each published seed times G, with
       ``BASE`` and as P = G with ``BLIND`` and ``VERIFY``, against the
       decoded public key. On the NIST curves i*G, r*G, i*g^r and r*g^i of
       the published vector against g^i, g^r and g^ir. Then the generated
       keys with ``BASE`` (every third with ``BLIND``) and the generated
       products of the curve.
     - Published and generated results

Unit benches
------------

The unit benches run in ``make test`` through ``dv/run_units.sh``. The case
files of the first three are generated with Python integers and ``pow`` by
the scripts named below, which are committed with them.

.. list-table::
   :header-rows: 1
   :widths: 14 14 48 24

   * - Bench
     - Seeds
     - What it checks
     - Covers
   * - ``dv/unit/ecc_mul``
     - Verilator seed 1, cases of ``gen_ecc_mul_cases.py`` (20250305)
     - Register file and both multipliers with their checkers and clock
       gates. Per curve, chains on one instance, on both, in-place squaring
       and reads as early as allowed, plain products (the blinding
       product), and four random chains of 60 products. Aborts at five
       points, clears when idle and while both run, the DMA window. Every
       register at the end of each case, every word zero after a clear,
       the product interval against 12s + 11, and each gate closing at
       least once.
     - E2, product budget
   * - ``dv/unit/ecc_alu``
     - Verilator seed 11, cases of ``gen_ecc_alu_cases.py`` (20250314)
     - The ALU with its checker against a register file that returns noise
       on cycles without a read. Directed and random programs back to back
       and with gaps, then six runs cut by an abort or a reset at a random
       cycle, after which nothing may move, a clear must zero every data
       register and a program must run.
     - ALU rules
   * - ``dv/unit/ecc_seq``
     - seed 3, cases of ``gen_ecc_seq_cases.py`` (20260)
     - The sequencer with its checker and the bench's own routine table
       against models of the other units, at 0, 20 and 60 % withheld ALU
       ready. ``EC_CHECK`` ranges, the ``EC_ADD`` hazard, ``EC_MUL`` with
       k = 0, 1, 2, n - 1, 2^L - 1 and random, with and without ``BLIND``,
       TRNG gaps at and one short of the timeout and a stopped source,
       aborts at 0 to 33,000 cycles and in the TRNG wait, and resets at 2,
       500 and 30,000 cycles. Status, products, output, one cycle count per
       group and a clean clear after every job.
     - E3, E5, TRNG starvation
   * - ``dv/unit/ecc_rom``
     - ``rom_check.py`` seed 7
     - The real routine table on an instruction-level model against affine
       double-and-add. ``EC_CHECK`` of good points, p and p + 1 coordinates
       and off-curve points, the ``EC_ADD`` corner sums, four random
       ``EC_MUL`` per flag set (all eight) with one cycle count and one
       trace, the corner scalars with the same cycles and products, the
       small-order points with and without ``BLIND``, and faults in and
       after the ladder that must give ``VERIFY_FAULT``, with ``VERIFY``
       alone and with ``BLIND``.
     - E1, E4, E7, constant time of the table

Not covered
-----------

These are not checked by any test or bench of ``make test``:

* Product counts of a job that passed decode are never predicted. They are
  checked only as equal within a constant-time group and between identity
  and finite jobs. The record check's lower bound of one product per
  ladder step is not armed for this block, because the model leaves
  ``ladder_products`` at 0.
* Constant time is measured for ``EC_MUL`` with ``VERIFY`` and with
  ``BLIND`` and ``VERIFY`` only. ``EC_MUL`` without flags, with ``BASE`` or
  with ``BLIND`` alone, and ``EC_ADD`` and ``EC_CHECK``, which the
  interface's Constant time section also covers, are not. The AXI request
  sequence is compared within a shard, not across shards, and the order of
  unit operations and clock enables only on the model of ``dv/unit/ecc_rom``.
* The forced fault is the all-zero one, made by holding a multiplier's
  write data at zero, on jobs with ``VERIFY`` alone, at one point of the
  ladder, with the assertions off for its 2,000 cycles. No single word or
  bit of the register file is changed in the RTL.
* k = 1, 2, n - 1, n + 1 and 2^L - 1 never run with ``BLIND`` at the top
  level, so the longest k' is not exercised there.
* ``ecc_qch`` runs on P-256 only, ``ecc_idle`` and ``ecc_reset`` not on
  P-384, and ``ecc_scoreboard`` not on P-256. The design's clock is never
  stopped, so Q_STOPPED with its clock off is not exercised.
* The idle counter sees the gated clocks only. Flops on the ungated clock
  (host and power control) are not watched in the idle window.
* The clear check does not read the ALU's buffers, the scalar register,
  the TRNG words or the DMA's buffers. Of these, ``a_clear_ends_clean``
  covers the scalar register, the random words and the swap bit, and the
  ALU's buffers are read only in the ALU's unit bench. At the top level the
  ALU's and the DMA's buffers are never read after a clear.
* The scalar scoreboard does not watch words with fewer than 16 or more
  than 48 set bits, which leaves out small scalars such as 1, 2 and 3 and
  all-ones words such as those of 2^L - 1.
* Aborts land in the ladder, in the clear and around the record only. No
  top-level abort lands in the operand loads, the TRNG wait or the store of
  an ``EC_MUL``.
* No operand or output crosses a 4 KiB boundary, and byte offsets stay
  between 0 and 15.
* ``make -C dv/unit/ecc_seq rom``, which runs the real routine table against
  the sequencer's unit models on ``ecc_seq_real.txt``, is not part of
  ``make test``.
* ``make coverage`` neither builds nor runs this bench, and the block has no
  cover points.
