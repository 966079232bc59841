Ruacana-PKE testbench
=====================

The top-level testbench ``rpk_tb`` puts ``rpk_top`` between behavioral models
of the devices around it. An AXI4 memory answers the DMA, a TRNG source and a
key manager feed their ports, and a Q-Channel controller drives ``qreqn``. The
tests drive the APB port through a driver task in the testbench. Every model
and checker runs in every simulation, and each one counts its own errors, so
a single verdict line at the end covers them all.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Instance
     - Module
     - Role
   * - ``dut``
     - ``rpk_top``
     - Design under test, every port connected by name.
   * - ``u_mem``
     - ``rpk_axi_mem``
     - AXI4 subordinate memory on the DMA port.
   * - ``u_trng``
     - ``rpk_trng_model``
     - Random word source on the TRNG port.
   * - ``u_km``
     - ``rpk_km_model``
     - Key manager on the key port.
   * - ``u_qch``
     - ``rpk_qch_model``
     - Q-Channel power controller.
   * - ``u_axi_chk``
     - ``rpk_axi_checker``
     - AXI4 port rules as concurrent assertions.
   * - ``u_apb_chk``
     - ``rpk_apb_checker``
     - APB4 port rules as concurrent assertions.
   * - ``u_toggle``
     - ``rpk_toggle_monitor``
     - Gated-clock edges, the idle window and ``mont1``'s enable on
       zero-digit steps.
   * - ``u_clear``
     - ``rpk_clear_monitor``
     - Unit buffers and the working half at the record of every secret job.
   * - ``u_work``
     - ``rpk_work_monitor``
     - Every write into the working half, against the watched exponent
       words of the loaded keys.
   * - ``dut.u_host_idle``
     - ``rpk_host_idle_monitor``
     - Register toggles of the ungated host and power control in the idle
       window, bound into ``rpk_top``.
   * - ``u_cover``
     - ``rpk_cover_monitor``
     - The cover points of the test plan, from the APB, AXI, TRNG, key and
       Q-Channel ports.

The clock runs at 400 MHz (2.5 ns). ``rpk_top`` gets it through a gate in
the testbench (``dut_clk``), which stands for the SoC's clock controller.
The models, checkers, monitors and tests stay on ``clk`` and keep running
while the design's clock is stopped. The gate's enable changes on the
falling edge of ``clk``, so no pulse is cut short, and with the gate open
``dut_clk`` has the edges of ``clk`` in the same time step.

The tests' firmware helpers and the tests themselves are included into the
module (``rpk_fw.svh`` and ``rpk_tests.svh``), so they call the API below
without a hierarchical prefix and reach the models as ``u_mem``,
``u_trng``, ``u_km`` and ``u_qch``. The log record types and the seeded
generator live in ``rpk_tb_pkg``.

The testbench drives every port 0.2 ns after the rising edge, with blocking
assignments. We do not drive with nonblocking assignments from tasks because
Verilator 5.052 can commit two of them to one signal in one time step in the
wrong order, which turned a back-to-back APB transfer into a transfer with
``penable`` high and ``psel`` low. The models sample at the rising edge and
drive their own outputs with nonblocking assignments from one clocked process
each.

Building and running
--------------------

The file list ``dv/dv.f`` holds the testbench in compile order, with paths
from the repository root. It follows the RTL list and the bound checkers of
``dv/checkers/units.f``, and the reference model's DPI source is linked with
OpenSSL. ``make sim`` and ``make test`` build it into ``build/tb`` with this
command (``-j`` takes ``JOBS``):

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 3 \
     --x-assign unique --x-initial unique -O2 -MAKEFLAGS OPT_FAST=-O2 \
     -MAKEFLAGS OPT_GLOBAL=-O3 -CFLAGS -flto -LDFLAGS -flto=3 \
     --top-module rpk_tb -o Vrpk_tb --timescale 1ns/1ps \
     -Idv/tb -Idv/tests -Idv/model rtl/rpk.vlt -f rtl/rpk.f \
     -f dv/checkers/units.f -f dv/dv.f dv/model/rpk_bn_dpi.c -LDFLAGS -lcrypto

``--timescale`` is needed because only ``rpk_tb`` carries a timescale.
Every assertion asks the Verilator runtime in every cycle whether it is
enabled, and without link-time optimization each of those queries is a call
into the runtime library. With ``-flto`` gcc inlines them. On the coverage
build, ``modexp_sec`` at 512 bits, ``rsa_crt_priv`` at 576 bits and
``stress`` took 34 to 36 % less CPU time, with identical logs and coverage
files. The build took 125 s on two cores (214 s of CPU time), against
139 s (228 s) without it.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Plusarg
     - Default
     - Meaning
   * - ``+T=<name>``
     - required
     - Test passed to ``run_test``. Without it the run fails.
   * - ``+SEED=<n>``
     - 1
     - Seeds ``$urandom`` of the main process once, and every model's own
       stream.
   * - ``+BITS=<n>``
     - 0
     - Operand size for tests that take one. 0 leaves the choice to the test.
   * - ``+TIMEOUT=<n>``
     - 20,000,000
     - Cycle watchdog.

The main process resets the DUT and the memory, calls ``run_test``, waits two
cycles and gives the verdict. ``rst_n`` is low from time 0 and the first reset
lasts 17 rising edges of ``clk``. For ``reset_one_edge`` it lasts the first
edge only, so that edge acts on the power-up value of every flop, and ``qreqn``
is already low at that edge, which keeps the block in Q_STOPPED until the test
releases it. The test then starts in the first cycle after reset. For
``reset_round_robin`` the first reset keeps its 17 edges, but ``qreqn`` is
low from the first of them, again with the block held in Q_STOPPED. The run
prints exactly one line ``TEST <name> SEED=<seed> PASS`` and ends with
``$finish``, or prints ``TEST <name> SEED=<seed> FAIL errors=<n>`` and ends
with ``$fatal``, so the exit code is nonzero. The error count adds the
testbench's ``tb_error`` calls and the errors of every model and checker. A
test that never increments ``tb_check_count`` fails with one error. When the
watchdog expires the run prints ``TEST <name> SEED=<seed> FAIL watchdog`` and
exits nonzero. Every error is printed as a line starting with ``ERROR:`` and
ending with the cycle.

Test API
--------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Name
     - Behaviour
   * - ``apb_write(addr, data, secure, slverr)``
     - One APB4 write with ``pstrb`` 4'hf and ``pprot`` {0, !secure, 0}.
   * - ``apb_write_strb(addr, data, strb, secure, slverr)``
     - The same with chosen strobes.
   * - ``apb_read(addr, secure, data, slverr)``
     - One APB4 read. ``pstrb`` is 0.
   * - ``wait_cycles(n)``
     - Returns at the n-th rising edge.
   * - ``cycle_now()``
     - Rising edges since time 0.
   * - ``dut_reset(cycles, with_memory)``
     - Holds ``rst_n`` low for ``cycles`` cycles. With ``with_memory`` the
       memory model is reset too and drops its transactions in flight.
       Without it the memory keeps them, which is legal only after a granted
       Q-Channel request.
   * - ``design_clock_stop()``
     - Stops ``dut_clk`` after the current cycle and returns once the gate
       has closed. It is an error unless ``qreqn``, ``qacceptn`` and
       ``qdeny`` are all low (a granted Q_STOPPED).
   * - ``design_clock_hold(cycles, changes, first)``
     - Waits ``cycles`` cycles of ``clk`` and compares every output port of
       ``rpk_top`` 0.4 ns after each rising and each falling edge with its
       value at the start. Returns the count of changes and the first one.
       A ``dut_clk`` edge in that time is an error.
   * - ``design_clock_start()``
     - Opens the gate again. The first design edge is the next rising edge
       of ``clk``.
   * - ``tb_error(msg)``
     - Prints ``ERROR: <msg> (cycle <n>)`` and counts an error.
   * - ``irq_w``
     - Follows ``dut.irq``.
   * - ``tb_seed``, ``tb_bits``, ``test_name``
     - Plusarg values.
   * - ``tb_check_count``, ``tb_error_count``
     - Checks run and errors found by the tests.

The APB tasks run a setup phase and then an access phase, wait for
``pready`` and return ``prdata`` and ``pslverr``. ``psel`` falls after the
transfer unless the next task is called in the same time step, which gives a
back-to-back transfer. Tasks called from parallel threads take turns.
``dut_reset`` returns just after ``rst_n`` rises, so an APB task called
straight after it starts its setup phase in the first cycle after reset.
An APB task called while the design's clock is stopped is an error and
returns ``pslverr`` without a transfer, because the SoC cannot reach the
block then.

AXI4 memory model
-----------------

The memory is sparse, a byte array keyed by address. Unwritten bytes read as 0,
or as the value of the latest fill region that covers them.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Function
     - Behaviour
   * - ``write_byte(addr, data)``, ``read_byte(addr)``
     - One byte, no bus traffic.
   * - ``write_bytes(addr, data[$])``, ``read_bytes(addr, len, data[$])``
     - A byte string from ``addr`` upward.
   * - ``fill(addr, len, value)``
     - Writes ``len`` bytes of ``value``.
   * - ``set_region_fill(lo, hi, value)``
     - Unwritten bytes in [lo, hi] read as ``value``.
   * - ``set_latency(min, max)``
     - Random latency for every burst, 1 <= min <= max. Default 1 to 16.
   * - ``set_fixed_latency(cycles)``
     - Exact latency, no backpressure and no gaps.
   * - ``set_backpressure(percent)``
     - Random low cycles on ``arready``, ``awready`` and ``wready``, and
       random gaps before R beats and B responses. Leaves fixed mode.
   * - ``set_aw_waits_for_w(on)``
     - ``awready`` only once a W beat of that burst has been accepted or is
       being presented.
   * - ``add_error(lo, hi, resp, on_read, on_write)``, ``clear_errors()``
     - SLVERR or DECERR on every beat whose 16-byte window touches [lo, hi].
   * - ``set_legal_range(lo, hi)``, ``add_legal_range(lo, hi)``,
       ``clear_legal_ranges()``
     - Bytes read or strobed outside every legal range are errors. With no
       range set, every address is legal.
   * - ``clear_logs()``
     - Empties the logs and restarts the maxima from the current counts.
   * - ``reset_model()``
     - Back to the state after elaboration: contents, regions, ranges, logs
       and configuration.
   * - ``final_check()``
     - Called by the verdict. W beats that never got an AW are an error.

Latency counts from the AR handshake cycle to the first cycle with
``rvalid`` high. At a latency of 100 the first beat of an AR accepted in cycle
c is presented in cycle c + 100 and the rest follow back to back while
``rready`` is high. A burst whose data channel is still busy with an earlier
burst waits for it, because R data is in order. A B response follows the
later of the AW and the last W beat by the same latency. Outstanding
transactions are unlimited, and responses are in order.

Writes apply ``wstrb`` byte by byte, with byte lane i of a beat at the beat's
16-byte aligned address plus i. A beat that touches an error range is not
written, and the burst's B carries the error. R beats with an error carry
random data. The memory reads its contents when it presents a beat, so a
write that completes before a beat is presented is seen by that beat.

The memory has its own reset, which follows ``rst_n`` when ``dut_reset`` is
called with ``with_memory``. While it is low the memory drops every
transaction in flight and holds its ready and valid outputs low. Contents,
configuration and logs are kept.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Log or counter
     - Contents
   * - ``ar_log``, ``aw_log``
     - One ``axi_addr_rec_t`` per handshake: ``addr``, ``len``, ``size``,
       ``burst``, ``prot``, ``cache`` and the handshake ``cycle``.
   * - ``w_log``
     - One ``axi_w_rec_t`` per W beat once its AW is known: ``addr`` (byte
       lane 0), ``strb``, ``data`` and the W handshake ``cycle``.
   * - ``reads_outstanding``, ``writes_outstanding``
     - ARs without their last R beat, AWs without their B.
   * - ``max_reads_outstanding``, ``max_writes_outstanding``
     - Maxima since the last ``clear_logs``.

The memory reports these errors itself: an ID other than 0, a size other than
16 bytes, a burst type other than INCR, a length over 16 beats, a burst that
crosses 4 KiB, an exclusive access, ``wlast`` on the wrong beat, W beats
without an AW at the end of the test, and accesses outside the legal ranges.

Other models
------------

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - Model
     - Knobs and state
     - Behaviour
   * - TRNG
     - ``set_starve(on)``, ``set_rate(percent)``, ``offer_at(cycle)``,
       ``words_taken[$]``, ``clear_log()``
     - Offers a new word from its seeded stream on ``percent`` of idle cycles
       (default 100). Starving stops new offers, and a word already offered
       stays valid until taken. ``offer_at`` offers one word with
       ``trng_valid`` first high in the given cycle, also while starved, and
       is an error while a word is already offered. Every word taken is
       logged.
   * - Key manager
     - ``load_stream(words[$], last_at)``, ``stream_done()``,
       ``set_rate(percent)``, ``words_taken[$]``, ``streams_dropped``,
       ``clear_log()``
     - Streams the loaded words only while ``km_req`` is high. ``km_last`` is
       raised on word ``last_at``, so a test can misplace it or leave it out.
       When ``km_req`` falls the rest of the stream, the word on the port
       included, is dropped. ``stream_done()`` is true when no word is left.
       A new ``load_stream`` replaces a stream not yet sent.
   * - Q-Channel
     - ``request(accepted)``, ``request_now(accepted)``,
       ``release_request()``, ``set_response_timeout(cycles)``,
       ``last_response``, ``accepts``, ``denials``, ``qactive_cycles``
     - ``request`` waits for Q_RUN, lowers ``qreqn`` and waits for
       ``qacceptn`` low (accepted) or ``qdeny`` high (denied).
       ``request_now`` lowers ``qreqn`` at once with a blocking assignment,
       for a caller that has placed itself in a cycle after the drive skew,
       and is an error outside Q_RUN. ``release_request`` raises ``qreqn``
       and waits for Q_RUN through Q_EXIT or Q_CONTINUE. ``release`` is a
       keyword, hence the name.

The TRNG reports ``trng_ready`` high while ``rst_n`` is low. The key manager
reports ``km_req`` or ``km_ready`` high from the second edge of a reset on,
because a flop clears only at the first, and a word taken with ``km_req``
low. The Q-Channel model checks the device's side of the protocol
every cycle out of reset: ``qacceptn`` and ``qdeny`` never change together,
``qacceptn`` low with ``qdeny`` high never occurs, ``qacceptn`` falls and
``qdeny`` rises only on a pending request, and ``qacceptn`` rises and
``qdeny`` falls only with ``qreqn`` high. It also checks its own ``qreqn``
changes, and reports a change of ``qreqn`` and a release while the
design's clock is stopped, because a controller restarts the clock before
it raises ``qreqn``. A device that neither accepts nor denies within the
response timeout (default 10,000 cycles) is an error, and ``qreqn`` then
stays low because the controller cannot leave Q_REQUEST.

The model keeps ``qreqn`` high unless a test calls ``request``, and it
leaves ``qreqn`` as it is across a reset, so a test can hold a granted
request through one. From the second edge of a reset on, ``qacceptn`` and
``qdeny`` must both be low (Q_STOPPED), and the model reports the first
cycle of each reset in which they are not.

Secret-path tests
-----------------

``rpk_tests_secret.svh`` holds class ``rpk_tests_secret``, derived from the
key helpers' class ``rpk_tests_keys``, and its dispatch task
``run_test_secret``. The tests load keys with ``key_load`` and then record
the slot in the reference model (``slot_fill_rsa`` or ``slot_fill_exp``),
so that decode and prediction of later jobs see it. A slot that already
holds the wanted key is reused.

``sec_run`` posts one job, rings the doorbell and waits for it alone, which
ties the TRNG log and the AXI logs to that job. It returns the record and
the doorbell-to-record figure, and a ring timeout ends the test. The figure
runs from the doorbell's APB access phase, as seen by the race monitor of
``rpk_tests``, to the record's AW handshake in the memory log. Both use the
memory log's cycle numbering.

A message or base of n - 1 gives a result of n - 1 (or 1), which repeats
every word of the modulus but the lowest. Before such a job the tests
exempt the key's modulus words from the key scoreboard, since the modulus
is public.

The TRNG model's ``set_starve`` and ``set_rate`` drive the starvation cases.
Because the model keeps an offered word valid until it is taken, a job that
starts while a word is on the port takes that word before it starves.
``trng`` places single words with ``offer_at`` around the end of a wait, and
a watcher samples ``trng_valid`` and ``trng_ready`` at every edge of those
jobs.

``secret_stress`` (class ``rpk_tests_secret_stress`` in
``rpk_tests_secret_stress.svh``, derived from ``rpk_tests_secret``) runs
jobs of four rings at once, so it cannot tie port events to a job by
running the job alone. A watcher samples the ports every
cycle and takes the running job from the last descriptor read in a ring's
descriptor area. It counts that job's TRNG words and its longest wait, and
when ``km_req`` rises it hands the job's key stream to the key manager, so
``KEY_LOAD`` jobs of several rings can be waiting at once. It fails on
``trng_ready`` after a wait of ``ENTROPY_TIMEOUT`` cycles, on ``km_req`` for
a job that loads no key, and on ``ARVALID``, ``AWVALID``, ``WVALID``,
``km_req`` or ``trng_ready`` high while ``qacceptn`` is low.

Protocol checkers
-----------------

The checkers are instantiated in ``rpk_tb`` on the port signals. Each failure
prints an ``ERROR:`` line and is counted in the verdict.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Rules
   * - ``rpk_axi_checker``
     - AW, W and AR valid held until ready with a stable payload, and the same
       for R and B. No ``awvalid``, ``wvalid`` or ``arvalid`` while ``rst_n``
       is low. ID 0, size 16 bytes, INCR, at most 16 beats, no 4 KiB
       crossing, ``AxLOCK`` 0, ``AxCACHE`` 4'b0010, ``AxPROT[0]`` and
       ``AxPROT[2]`` 0. At most eight ARs and eight AWs outstanding. No R beat
       or B response without a transaction outstanding. ``wlast`` exactly on
       the last beat of each burst, in AW order, also when W beats run ahead
       of their AW.
   * - ``rpk_apb_checker``
     - ``pready`` low while ``rst_n`` is low, high only in an access phase,
       and high in every access phase (no wait states). A read with
       ``pslverr`` returns 0. On the requester side: ``penable`` only with
       ``psel``, a setup phase followed by its access phase with the same
       address, control and data, the access phase held until ``pready``,
       ``penable`` low after the transfer, and ``pstrb`` 0 on reads.

Assertions are disabled while ``rst_n`` is low, except the reset rules. The
outstanding counts and the burst tracking restart at reset.

The unit checkers of ``dv/checkers/units.f`` are bound into their units.
They run in every top-level test and in the unit benches that compile them,
and their rules are listed in the unit notes. One rule covers the command
port between the sequencer and the add/inv unit. ``rpk_expseq_checker``
asserts that no add/inv command is accepted while another is open, that is
from the cycle after its acceptance through the cycle of its ``done`` or of
the abort pulse that ends it (``a_ai_one_open``), and that no command is
loaded while another is open (``a_ai_loaded_closed``). It runs in the
sequencer's unit bench against the add/inv model, and against
``rpk_addinv`` at the top level and in that bench's ``make real`` build.

Cover monitor
-------------

``u_cover`` (``rpk_cover_monitor``) holds the cover points of the test plan
as ``cover property`` statements labelled ``cp_<name>``. It sees the ports
only and rebuilds each job from them:

* The ring bases, sizes, security, ``PROD`` and ``CONS`` follow the APB
  writes that complete without ``pslverr`` and the record write responses.
  Reset restores the reset values.
* While no job is open, a 4-beat read at a 64-byte aligned address inside a
  ring's descriptor area is the fetch of the next job. The bytes of every
  other R beat of the job are kept by address.
* A single-beat write into a completion area is the job's record. W bursts
  are paired with their AWs in order, also when the W beats run ahead, and
  the job ends with the record's write response.
* At the record the monitor decodes the descriptor, rebuilds A, B and N as
  the engine loaded them and evaluates the operand corners with the BN
  functions of the reference model.

A point that samples a record is high for one cycle after both the record's
AW and its W beat have been seen. The monitor also checks two rules of
*Ruacana-PKE interface*, and a violation is an error in the verdict:

* A record status must be in the status table and must not be
  ``UNSUPPORTED``, which this build never gives.
* A job whose ``ABORT`` access phase lies two or more cycles before the
  first cycle of its record's ``AWVALID`` must record ``ABORTED``, and a job
  whose ``ABORT`` access phase lies in or after that cycle must not. The
  access phase ends at the edge after its cycle, so an access phase in the
  cycle just before the commit point may go either way.

Because it sees the ports only, the monitor cannot see the cycle a job's
fetch is requested inside the block. A job that is aborted before its
descriptor read gets a record without a descriptor, and only the points on
the record's status and ring see it.

Keys
----

Key files are written by ``dv/tests/gen_key_cases.py`` into
``dv/tests/cases/keys_*.txt``, one key per line:

.. code-block:: text

   rsa <name> bits=<n> n=<hex> e=<hex> d=<hex> p=<hex> q=<hex> dp=<hex> dq=<hex> qinv=<hex>
   exp <name> bits=<n> prime=<0|1> mod=<hex> exp=<hex>

qinv is q^-1 mod p. Values are big-endian hex with an even digit count.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - File
     - Keys
   * - ``keys_rsa.txt``
     - RSA with e = 65537 at 1,024 and 2,048 bits (four each), 3,072 and
       4,096 bits (three each), and 128, 192 and 576 bits (one each). RSA
       with e = 3 at 1,024 and 2,048 bits (two each). Keys with an even
       index have p > q, the others p < q.
   * - ``keys_exp.txt``
     - Random odd moduli with random s-word exponents at 2, 61, 64, 65, 128,
       190, 300, 1,000, 2,048, 4,000 and 4,096 bits (s = 1, 1, 1, 2, 2, 3,
       5, 16, 32, 63 and 64), exponents 0 and 1 at 128 bits, random primes
       at 64, 128, 256 and 1,024 bits, and the RFC 7919 groups ffdhe2048,
       ffdhe3072 and ffdhe4096 with two exponents each.
   * - ``keys_ct1024.txt``
     - 200 RSA-1,024 keys with e = 65537.
   * - ``keys_bad.txt``
     - Keys that fail a load check (even n, p or q, a zero top word of n, p
       or q, an even EXP modulus) and two RSA keys with a wrong dp that pass
       the load checks.

The generator is deterministic. Primes come from a seeded search with
Miller-Rabin (40 rounds after trial division), and the cryptography package
computes dp, dq and qinv and checks every RSA key through OpenSSL. Each key
is also checked with Python ``pow`` (d e = 1 mod lcm(p-1, q-1) and a random
message round trip). The RFC 7919 primes are computed from the formula of
*Negotiated Finite Field Diffie-Hellman Ephemeral Parameters for TLS*,
Appendix A, with e taken from its series to 64 guard bits, and must pass
Miller-Rabin together with (p-1)/2. A full run takes about two minutes.

``rpk_keys.svh`` holds ``class rpk_key`` (``name``, ``rsa``, ``bits``,
``prime`` and the big-endian byte queues ``n``, ``e``, ``d``, ``p``, ``q``,
``dp``, ``dq``, ``qinv``, where an EXP key keeps its modulus in ``n`` and its
exponent in ``e``), ``keys_read(file, keys)`` and ``keys_find(keys, name)``.
A missing file, a bad line, an empty file or an unknown name fails the test.

The key helpers live in ``class rpk_tests_keys extends rpk_tests``
(``rpk_tests_keys.svh``). They keep a shadow of the eight slots as the
interface note defines them, and predict from it.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Helper
     - Behaviour
   * - ``key_load(ring, slot, key, status)``
     - Loads the key manager with the slot's fields in layout order, least
       significant word first, posts a ``KEY_LOAD`` with ``KEY_EXP`` and
       ``PRIME`` from the key, runs it and returns the record status. The
       record is checked against the decode order and the load checks, and
       the words taken against the stream.
   * - ``key_load_stream(ring, slot, key, words, last_at, status)``
     - The same with any stream and ``km_last`` on word ``last_at`` (-1 for
       none).
   * - ``zeroize(ring, slot, all, status)``
     - Posts and runs a ``ZEROIZE`` and returns the record status.
   * - ``key_post(ring, job)``, ``key_job(...)``, ``key_random_job(slot, key, flags)``
     - Post any job, slot jobs included, with its prediction from the slot
       shadow. ``fw_run`` then runs and checks it. The output area is filled
       before every job whose output address is valid.
   * - ``key_decode(desc, secure)``
     - The decode order of the interface note, slot checks included.
   * - ``key_vault_word(slot, i)``, ``key_check_vault``, ``key_check_swept``
     - Read the vault banks by hierarchical name
       (``dut.u_spad.g_bank[b].u_ram.mem``, b = 2, 3). Slot k's word i is
       vault word 256k + i, in bank 2 + (i & 1) at row (256k + i) >> 1.

The RSA prediction is m^d mod n, so a key whose CRT fields disagree with d
(the wrong-dp keys) must be predicted by the caller.

While a key test runs, a watcher samples the key port 0.2 ns after every edge
and fails on ``km_ready`` without ``km_req``, on ``km_req`` with no
``KEY_LOAD`` running, and on ``km_req`` in the cycle after the last word the
load may take.

Key scoreboard
--------------

``u_key_sb`` (``rpk_key_scoreboard``) runs in every top-level test. Every
word taken on the key port is a key word, whatever the job did with it, and
stays one for the rest of the run (a reset or ``ZEROIZE`` does not forgive
a later leak). The scoreboard checks:

* every W beat, all 16 lanes whatever the strobes, for each key word in
  big-endian and little-endian byte order at every byte offset,
* the strobed bytes of consecutive W beats as one stream, so a word split
  across two beats is found,
* every APB read, ``prdata`` against each 32-bit half of each key word in
  both byte orders.

Completion records are W beats, so they are covered by the first check.
A word with fewer than 16 or more than 48 set bits is skipped, and a half
with fewer than 8 or more than 24, because such values turn up in ordinary
data by chance. This rule drops an RSA e, zero words and the all-ones words
of the RFC 7919 moduli. A test can exempt one public word with
``u_key_sb.exempt(word, reason)``, which prints the word and the reason.
The error count is part of the verdict, and the verdict prints a ``KEYSB``
line with the words taken and skipped, the beats and reads checked and the
errors.

Note that an output that legitimately repeats a word of the public modulus,
such as RSA on m = n - 1, whose result n - 1 shares every word of n but the
lowest, is reported as a leak unless that word is exempted. The
secret-path tests call ``sec_exempt_modulus(key)`` before such a job, which
exempts every word of the key's modulus and no other word. The key helper
``key_exempt_modulus(key, reason)`` does the same and is not called by any
test of the list.

Work monitor
------------

``u_work`` (``rpk_work_monitor``) runs in every top-level test. It is
clocked by the scratchpad's own clock (``dut.u_spad.clk``) and reads the
write enables, row addresses and write data of the two working banks
(``dut.u_spad.bank_we``, ``bank_addr`` and ``bank_wdata``, bits 1:0), so it
sees every write into the working half, from the DMA, the sequencer and the
sweeps.

The key helpers call ``u_work.watch(word, reason)`` for the secret
exponents of every key that loads with ``OK``: the EXP exponent, and dp and
dq of an RSA key. Only words with 16 to 48 set bits are watched, by the rule
of the key scoreboard, unless a test asks for every nonzero word
(``key_watch_exponents(key, 1)``). Zero is never watched. A write of a
watched word is an error naming the word, its reason and the working word
address, unless the memory model holds the same eight bytes in a row, first
byte most significant (``u_mem.holds_word``), because the DMA then brought
it in from an operand. Such a write is counted as excused. Watched words stay
watched for the rest of the run.

Tests read ``writes_seen``, ``leaks`` and ``excused``. ``claim_leaks()``
hands the errors made so far to a self-test. The verdict prints a
``WORKMON`` line with the watched words, the writes seen, the leaks, the
excused writes and the errors. Like the other monitors that read signals
inside the design, it is not built at gate level.

Power and clearing monitors
---------------------------

The toggle and clear monitors are instantiated in ``rpk_tb`` and run in
every test. They take the port signals, a few unit interfaces of
``rpk_top`` (``dma_ctl``, ``pair_ctl``, ``addinv_ctl``, ``sweep``,
``pwr_ctl``) and, for the toggle monitor, the ``gclk`` port and the
``enable`` vector of ``u_pwr``. They find a job's record as the AW whose
address the DMA's ``RECORD`` command gave, and they take the job's opcode
from the descriptor the DMA delivered.

The toggle monitor counts rising edges of every gated clock
(``u_pwr.gclk[g]`` for each ``gate_e``). An idle window opens 32 cycles
after the write response of a completion record and stays open while all
of these hold:

* no job is open (from a FETCH command presented to the DMA, or an AR, to the
  next record's B response),
* ``pwr_ctl.work`` is low,
* no APB write reaches a ring's ``CTRL`` or ``PROD``,
* no AR or AW is valid, ``rst_n`` is high and ``test_en`` is low.

After one of the writes above, an AR or an AW, only the next record's write
response opens a window again, because a doorbell can start a job that an
abort ends before its descriptor is fetched. After ``work`` or ``test_en``
falls a window opens again 32 cycles later.
Any gated-clock edge inside a window is an error naming the gate. While
``rst_n`` is low every gate must be open, so from the second cycle of a
reset a cycle without an edge on some gate is an error too. Tests read
``windows``, ``window``, ``window_length`` and ``edges_of(g)``.

The toggle monitor also checks the gate of ``mont1`` in every step of a
``MODEXP_PUB`` job that leaves ``mont1`` off (``step.mont1.en`` low). It
samples at each rising edge of ``clk`` before the edge's updates, so a
sample holds the values of the cycle that the edge ends.
``enable[GATE_MONT1]`` is combinational and the gate latches it while
``clk`` is low, so a sample with the enable high is a cycle that ends in a
``mont1`` clock edge (``test_en`` aside).

A step starts in the cycle of its handshake (``step_valid`` and
``step_ready`` high) and ends in the cycle before the next handshake or
before the job's ``RECORD`` command is accepted. The next handshake may open
``mont1`` by rule, so its cycle belongs to the next step. A zero-digit step
is a step in which ``mont0`` alone squares S, that is a modular product
with B = P and both P and the destination in region S (``RegS``). The
other steps with ``mont1`` off are the conversions and final products of
the routine.

In every cycle of such a step that comes more than four cycles after the
last cycle with ``pair_ctl.busy[1]``, ``clear``, ``clearing`` or ``abort``
high, or with ``rst_n`` low, ``enable[GATE_MONT1]`` must be low. These are
the terms of the gate's rule, and ``busy[1]`` stays high until the last
word of ``mont1``'s output pass is written, so the enable must fall four
cycles after the output pass and stay low to the end of the step. A step
with the enable high in any later cycle is one error, which gives the
number of such cycles and the first of them.

An abort ends the job, so a step that a pair abort, a clear or a reset
meets is not a step of a completed job. It is counted in ``steps_cut`` and
not checked. Its abort and clear cycles still count as open cycles for the
steps that follow.

For each zero-digit step the monitor counts the cycles with the enable
high, and where ``busy[1]`` falls inside the step, the cycles from that
fall to the enable's fall. The ``NOTE`` lines at the end of every test give
these counts, and tests read them:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Count
     - Meaning
   * - ``zero_steps``
     - zero-digit steps checked
   * - ``zero_steps_failed``
     - zero-digit steps with the enable high past the four cycles
   * - ``zero_cycles``, ``zero_clocked``
     - cycles of the zero-digit steps, and those with the enable high
   * - ``zero_clocked_max``
     - cycles with the enable high in the worst zero-digit step
   * - ``zero_tail_min``, ``zero_tail_max``, ``zero_tails``
     - cycles from the fall of ``busy[1]`` to the enable's fall, and the
       number of zero-digit steps in which ``busy[1]`` fell
   * - ``other_steps``, ``other_steps_failed``
     - the other steps with ``mont1`` off, and those that failed
   * - ``steps_cut``
     - steps met by an abort, a clear or a reset

The gated units cannot move without a gated-clock edge, but ``rpk_host``
and ``rpk_pwr`` run on ``clk``. The host idle monitor is bound into
``rpk_top`` and compares every flop of ``rpk_host_sched``,
``rpk_host_regs``, ``rpk_host_decode`` and ``rpk_pwr`` (the ``qreqn``
synchronizer included) at each falling edge with its value one cycle
earlier. It reads ``window`` from the toggle monitor, so it uses the same
idle window. A changed bit inside a window is an error naming the module and
the lowest changed bit of its register list. Two causes are excused because
firmware and the SoC may act during a window:

* the two edges after the access phase of an APB write, which covers the
  written register and the flops loaded from it one cycle later (``irq_q``
  and the entry addresses),
* the five edges after a change of ``qreqn``, which covers the synchronizer
  and the Q-Channel state.

APB reads and every other cause are not excused. The monitor's error count
is part of the verdict.

The clear monitor reads every word of these buffers in the cycle in which
the record's ``AWVALID`` first rises:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Buffer
     - Instance
   * - operand file regions 0 to 3
     - ``u_mont_pair.g_region[r].u_region``
   * - modulus buffer
     - ``u_mont_pair.u_modulus``
   * - T and T-N of both multipliers
     - ``u_mont_pair.g_unit[u].u_mont.u_t``, ``.u_tn``
   * - add/inv buffers 0 to 5
     - ``u_addinv.g_buf[k].u_buf``
   * - working half (banks 0 and 1)
     - ``u_spad.g_bank[b].u_ram``

A nonzero word at the record of a ``MODEXP_SEC`` or ``RSA_CRT_PRIV`` job
that passed decode is an error, whatever the record's status. At any other
``ABORTED`` record the same scan is counted in ``aborted_dirty`` and printed
as a ``NOTE``, and only ``clear_abort_public`` fails on it.

At the record of such a secret job the monitor also reads the output of
every scratchpad bank (``u_spad.g_bank[b].u_ram.rdata``, b = 0 to 3), which
must be zero. A sweep of the working half, like the scrub of the vault banks,
must end with a read of a zero row in each bank, so that no word of the job
is left in the SRAM output latches. A nonzero output is an error naming the
bank and its word.

The DMA delivers a descriptor also when its fetch got an error response, and
the memory fills a failed beat with random data. Such a job never reaches
decode, so the monitor skips the descriptor when an R beat with SLVERR or
DECERR arrived between the last record's AW and the descriptor. The fetch is
the only read in that time.

The monitor also keeps the start and end cycles of the last pair clear
(``pair_ctl.clearing``), ``AI_CLEAR`` command and working-half sweep, which
``clear_abort`` uses to aim its aborts, and ``bank_words(b)`` for the check
after the reset sweep.

Coverage
--------

``make coverage`` builds the top-level testbench and the seven unit benches
with ``--coverage-line --coverage-user`` and otherwise the flags of their
plain builds (``COVERAGE=1`` in each makefile). It runs the unit benches
beside the test list, and every run writes its own data file
(``+verilator+coverage+file+<run>.dat``, next to the run's log).
``verilator_coverage`` merges them into ``merged.dat`` and ``merged.info``
(lcov) in ``build/coverage``, and the figures are read from ``merged.dat``.

We count only the files under ``rtl/``. Testbenches, models and checkers do
not count.

* A line is a source line that holds a Verilator line or branch point or lies
  in the statement range of one. It is covered when any of these points was
  counted, in any instance and any bench. These are the ``DA`` records of
  ``merged.info``.
* A branch is an arm of an ``if`` (an implicit ``else`` included), an arm of
  ``?:`` or a ``case`` item, taken once per source position over every
  instance and bench.

Note that Verilator 5.052 places the counter of a ``case`` arm that ends in
``return`` after the ``return``, so such an arm never counts even when it
runs (the arms of ``gcd_buffers`` in the add/inv unit, for example). These
arms stay in the figures as misses.

The target fails below 90 % of the lines or 90 % of the branches of
``rtl/`` as a whole. The figures of each unit (each folder of ``rtl/``) are
printed for information, and every uncovered line and branch is written by
file to ``build/coverage/gaps.txt``.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Line
     - Meaning
   * - ``RESULT PASS|FAIL coverage_lines <n>%``
     - Line figure of ``rtl/`` against 90 %.
   * - ``RESULT PASS|FAIL coverage_branches <n>%``
     - Branch figure of ``rtl/`` against 90 %.
   * - ``RESULT PASS|FAIL cp_<name> count=<n> ...``
     - One per listed cover point.
   * - ``RESULT PASS|FAIL <test>``, ``RESULT PASS|FAIL unit_<unit>``
     - The runs, as ``make test`` prints them.

Both figures also fail when a test or a unit bench run left no data file,
when a line of the merged data, of the exclusion list or of the cover point
list cannot be parsed, or when ``rtl/`` holds a point of another type.
Verilator writes no data file for a run that ends in ``$fatal``, so a
failing test has none. For a listed known issue this is printed as a
``NOTE`` and does not fail the target.

Exclusions
~~~~~~~~~~

Every excluded line is listed in ``dv/coverage_exclusions.txt`` as
``<file>:<line>`` followed by its reason. An exclusion removes the line and
every branch arm that starts on it. A line may be listed only when no
stimulus can reach it (the ``default`` arm of a full ``unique case``, for
example) or when it has no function in simulation. A reachable line that
the tests miss is a test gap and stays counted. No file or unit is excluded
as a whole. A listed line that carries no point, or that a test reaches,
fails the target, so a stale entry is found when the RTL moves.

Cover points
~~~~~~~~~~~~

``dv/cover_points.txt`` names the cover points of the test plan, one per
line as ``cp_<name>`` followed by a short description. Each is a
``cover property`` labelled ``cp_<name>`` in a bound checker or in the
testbench, or a covergroup coverpoint of that name. A missing list, a
listed name that is not in the merged data and a count of 0 each fail the
target.

Verilator 5.052 writes a labelled ``cover property`` as a point of type
``user`` whose ``o`` field is the label and whose ``h`` field is the
instance path ending in the label
(``rpk_tb.dut.u_spad.u_spad_checker.cp_name``). An unlabelled one gets
``o=cover`` and cannot be named. A coverpoint bin is
a point of type ``covergroup`` whose ``h`` is
``<covergroup>.<coverpoint>.<bin>``, without an instance path. A cover
property passes when its count summed over its instances is nonzero, and a
coverpoint only when every one of its bins was hit.

Run time
~~~~~~~~

``dv/run_tests.sh`` starts the longest tests first, by the CPU seconds in
``dv/tests/test_times.txt``, so the tail of the parallel queue is short.
Lines that are not in that file start before all others. ``make coverage``
writes the same table for its own run to ``build/coverage/test_times.txt``,
from the CPU time Verilator prints at the end of each test, and the
committed file is a copy of it.

CI runs the unit benches and the test list once, on the coverage build, and
takes their ``RESULT`` lines as those of ``make test``. ``make test`` and
``make coverage`` still run their own list when called alone.

The unit benches take more CPU time to build than to run, and the mutant
runner builds one of them again for every row. Two build flags make this
cheaper without changing the model:

- ``--output-groups 0`` keeps Verilator from concatenating its C++ into one
  file per build job, so that ccache in the mutant runner recompiles only
  the files whose text a mutant changed.
- The host, scratchpad, DMA, ``rpk_mont`` and power benches compile their
  per-cycle C++ without optimization (``OPT_FAST=-O0``). Each of them runs
  for seconds. The host bench then built in 64 s of CPU time instead of
  220 s. The add/inv and sequencer benches keep ``-Os``, because at
  ``-O0`` their coverage runs took 107 s and 276 s instead of 11 s and
  139 s.

With both flags, the coverage builds and runs of all seven benches
(``COVERAGE=1 dv/run_units.sh``) took 746 s of CPU time on two cores
instead of 1,338 s, and every one of their 52 coverage files was identical
to the one before.
