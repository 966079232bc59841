Ruacana-PKE test plan
=====================

The top-level tests drive ``rpk_top`` the way enclave firmware would. They
set up rings over APB, place big-endian operands in the AXI memory model,
write descriptors, ring the doorbell, wait for the consumer index and then
check every completion record, every output area and every AXI write. The
tests were written from *Ruacana-PKE interface* alone, without reading the
RTL.

Expected values have two independent sources:

* The transaction-level reference model (``rpk_model_pkg``) predicts the
  status of every job and, on ``OK``, the exact output bytes. It calls
  OpenSSL BN through DPI-C for the arithmetic.
* The case generator (``dv/tests/gen_cases.py``) writes directed jobs with
  their expected status, output and ``products1`` computed with Python
  ``pow`` into ``dv/tests/cases/``. Where a job comes from a case file the
  record and output must agree with both sources, and the model must agree
  with the case file.

Reference model
---------------

The model takes one descriptor, the security of its ring and the operand
bytes as the memory holds them. It applies the decode checks and then the
operand checks in the order of the specification's tables, so the first
failing check gives the status. On ``OK`` it computes the result with BN
(``BN_mod_mul``, ``BN_mod_exp``, ``BN_mod_inverse``) and pads it to
``len_out`` bytes.

For ``MODEXP_PUB`` the model also predicts ``products1``. It recodes the
masked exponent into minimal signed-digit form and counts its nonzero digits.
When some digit is negative it forms D, the product of base^(2^i) over the
negative digits, and tests gcd(D, N). If that gcd is not 1 the job reruns in
plain binary and the popcount of the exponent is added.

Where the specification leaves a prediction open, the model makes the
following choices. A test that disagrees with one of them points at the
specification as much as at the design.

* ``KEY_LOAD`` and ``ZEROIZE`` name a slot, but the ``SLOT_EMPTY`` and
  ``SLOT_MISMATCH`` checks are read as applying only to opcodes that read a
  key (``RSA_CRT_PRIV`` and ``MODEXP_SEC`` with ``SLOT_EXP``). The model
  gives these two opcodes their decode status only. ``KEY_FORMAT`` and the
  slot contents come from the test.
* An operand of length 0 fails the address check only through bits 63:40,
  since it has no last byte.
* A job rejected at decode or by an operand check ran no product, so both
  record counts must be 0.
* ``products0`` is checked only where it must be 0. Its value on other jobs
  depends on the micro-program and is not in the specification.
* The record's ``cycles`` field must be nonzero and no larger than the
  cycles the testbench saw between the doorbell write and the consumer
  index update.

Secret jobs in the model
~~~~~~~~~~~~~~~~~~~~~~~~

The model keeps a table of the eight slots. A test fills an entry after a
``KEY_LOAD`` record says ``OK`` (type, s, prime flag, bit length of e and the
key values), and the decode checks read that table in the order of the
decode table. Predictions for the secret opcodes are:

* ``MODEXP_SEC`` with the exponent in memory gives base^e mod N, e being the
  low ``ebits`` bits of B, after the same modulus and range checks as
  ``MODEXP_PUB``.
* A job on a slot must have ``len_out`` = 8s, or it ends with ``BAD_SIZE``
  in the size row of the decode table. A slot keeps no bit length, so its
  modulus can be longer than ``bits``, and the model pads every slot result
  to 8s bytes.
* ``MODEXP_SEC`` with ``SLOT_EXP`` gives base^x mod N for the slot's
  modulus and exponent. ``BLIND`` does not change the result, because the
  slot is prime and x + r(N - 1) is x modulo the group order. 0^0 is 1.
* ``RSA_CRT_PRIV`` is computed from the slot's own p, q, dp, dq and qinv by
  Garner's formula, not as m^d mod n, so a key with a wrong dp gives the
  wrong result the engine would write. With ``VERIFY`` the model raises that
  result to e and gives ``VERIFY_FAULT`` when it is not m.
* ``BLIND`` on ``RSA_CRT_PRIV`` cancels for a consistent key. For a key
  with a wrong dp the written result depends on the blinding factor, which
  the model does not know, so with ``BLIND`` and without ``VERIFY`` the
  test checks the result against m^d mod n itself (see ``rsa_crt_priv``).
  With ``VERIFY`` the fault is predicted from the unblinded result. This
  holds unless m is 0 modulo p, which the tests avoid.
* The number of TRNG words is 1 for ``MODEXP_SEC`` with ``BLIND``, s + 1 for
  ``RSA_CRT_PRIV`` with ``BLIND`` and 0 otherwise. A job ended by an operand
  check takes none, because the checks run before any computation.
* Product counts of the secret opcodes are not in the specification. The
  model gives only a lower bound, one product per ladder step on each
  multiplier: ``ebits`` or 64s (64(s + 1) with ``BLIND``) for
  ``MODEXP_SEC``, and twice 64h (64(h + 1) with ``BLIND``) for
  ``RSA_CRT_PRIV``.

Firmware helpers
----------------

``rpk_fw.svh`` holds the helpers as methods of class ``rpk_fw``, and
``rpk_tests.svh`` derives ``rpk_tests`` from it. They are class methods
because Verilator inlines module tasks into their caller. Inlined, the tests
formed one coroutine whose C++ file had not finished compiling after 15
minutes, where the class version builds in about a minute.

* Ring setup writes the bases, size, security and interrupt enable while the
  ring is disabled, zeroes the completion area and then enables the ring.
* ``fw_post`` writes the descriptor at the next index, reads the operands
  back from memory for the model, fills the output area with 0xA5 and
  records which bytes the job may write (its record and, for an expected
  ``OK``, its output).
* ``fw_run`` rings the doorbell, polls ``CONS`` with a cycle timeout and
  checks each record in ring order. A timeout is a failure.
* ``fw_check_job`` checks status, phase, index, the bus error fields, the
  counts the model predicts, the cycle bound and the output bytes, and prints
  one ``JOB`` line per job.
* A record that is not ``ABORTED`` must also count the clear or sweep that
  its job has to finish first. A ``MODEXP_SEC`` or ``RSA_CRT_PRIV`` that
  passed decode needs at least 1,024 cycles, whatever its status, and a
  ``ZEROIZE`` at least 128 cycles for one slot and 1,024 with ``ALL``.
* ``fw_check_writes`` runs at the end of every test and before any log is
  cleared. Every strobed byte of every W beat must fall in an area some job
  was allowed to write.

Tests
-----

Every test starts by reading ``ID`` and ``CAPS`` and waiting for the reset
sweep to end. The seeds below are those of the ``make test`` list.

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - Test
     - Runs in ``make test``
     - What it checks
   * - ``doc_example``
     - seed 1
     - N = 1517, M = 127, E = 1213 gives 1048, from the model alone and from
       the design against the case file (``products1`` = 5).
   * - ``modmul``, ``modexp_pub``, ``modinv``
     - BITS 61, 128, 190, 300, 1000, 1500, 2048, 3072, 4000 and 4096
       (s = 1, 2, 3, 5, 16, 24, 32, 48, 63, 64), seeds 11 to 40
     - The case-file jobs of that size, then random jobs against the model
       with random byte offsets and both short and full operand lengths.
       There are 16 random jobs for s <= 5, 4 up to s = 32 and 2 above.
       Exponents of ``MODEXP_PUB`` random jobs are up to 256 bits for s <= 5
       and up to 64 bits above. Runs on a non-secure ring, and every request
       must carry ``AxPROT`` 0b010 and ``AxCACHE`` 0b0010.
   * - ``corner``
     - seeds 41, 141
     - The corner case file (exponent 0 and 1, base 0 and N-1, base equal to
       and above N, 0^0, ebits masking the exponent, ebits beyond the
       exponent's bytes, leading zero bytes, e = 5, e = 2^31 - 1 and
       2^64 - 1 with a carry into a new top digit, the plain-binary rerun for
       a base sharing a factor with N and for base 0, N = 3, one-word moduli,
       even modulus, modulus shorter and longer than ``bits``, check order,
       zero-length operands, ``MODINV`` of 0, 1, N-1 and of a shared factor).
       Then descriptors that must run: reserved fields set, all six
       defined flags on ``MODEXP_PUB``, an unused operand with a bad address,
       an operand ending at byte 2^40 - 1, ``MODEXP_SEC`` with the flags it
       does not use and with 0^0, ``ZEROIZE`` with every other field out of
       range, and ``ZEROIZE`` with ``ALL``. Three ``MODEXP_SEC`` jobs with
       the exponent in memory must run on a non-secure ring. Last come 49
       decode rejects on a secure ring and 53 on a non-secure ring. They
       cover every row of the decode table except ``SLOT_MISMATCH``, which
       needs a loaded key. ``KEY_LOAD`` and ``ZEROIZE`` that would pass
       decode are posted on the non-secure ring only. Each reject
       carries the status the decode table gives it on each ring, and the
       model must agree. The rejects must read exactly their descriptors and
       write exactly their records.
   * - ``dma``
     - seeds 42, 142
     - Byte offsets 0 to 15 for every operand and the output. Operand lengths
       1 to 512 bytes against a 4,096-bit modulus, output lengths at both ends
       of their range, operands and outputs across 4 KiB boundaries, random
       latency with 40 % backpressure, then AW that waits for W. SLVERR and
       DECERR on the descriptor fetch, an operand load and the result store
       (``BUS_ERROR`` with ``bus_write`` and ``bus_resp``, ``DONE`` only).
       SLVERR on the record write (``ERROR`` interrupt, ``irq`` high, ring
       halted and disabled, ``CONS`` advanced, next descriptor not fetched,
       W1C and re-enable resume the ring).
   * - ``abort``
     - seeds 43, 143
     - Abort of an idle ring (no record, no AXI traffic, ``ENABLE`` clear).
       Abort during the operand load of a 4,096-bit ``MODMUL`` with 400-cycle
       read latency once as many reads are in flight as a run without abort
       reached (at most eight). Abort during the store of a 4,096-bit result
       with 50 % backpressure and AW waiting for W. Abort swept from 8 cycles
       before to 4 cycles after the record's AW of a reference run. Each case
       needs exactly one record at the job's index, ``ABORTED`` before the
       commit point and ``OK`` after it, ``ENABLE`` clear, nothing at the next
       index, the next descriptor never fetched and no AXI transaction left
       open. A doorbell written while the aborted job drains must be recorded,
       and the remaining descriptors must run once the ring is re-enabled.
   * - ``rings``
     - seeds 44, 144
     - Register reset values, unmapped offsets, writes to read-only
       registers, partial strobes and bad ``SIZE`` values (``PSLVERR``).
       ``ENTROPY_TIMEOUT`` reads 0 after reset from both sides, takes a
       secure write of any 32-bit value, is read back by both sides, and
       refuses a non-secure or partial-strobe write with ``PSLVERR``. Wrap
       and phase over four passes of a four-entry ring. Doorbells at or above
       the entry count. Locked fields while enabled. ``SIZE`` clearing the
       indices and phase. Non-secure access to a secure ring, non-secure
       writes of ``SECURE``, and ``IRQ_SUMMARY`` seen from both sides.
       ``IRQ_ENABLE`` masking ``irq``. Four rings busy at once, served in
       the order 0, 1, 2, 3, 0, 1, 2, 3 with their own ``AxPROT``. A
       1,024-entry ring with both bases above 4 GiB, run through its wrap
       with 1,400 decode rejects, and the base bits that read as zero. A
       secure ring disabled during its job: the job completes with secure
       requests at its original completion address, locked writes fail
       while ``ACTIVE``, and the next descriptor is not fetched.
   * - ``reset``
     - seed 45
     - Reset with operand reads in flight and again with a store burst half
       sent, the memory port reset too, then reset of an idle block. While
       ``rst_n`` is low no AXI valid may be high. In the first cycle after
       reset no AXI valid is high, ``km_req``, ``km_ready``, ``trng_ready``
       and ``pready`` are low, and an APB read of ``ID`` works. Registers
       read their reset values (``ENTROPY_TIMEOUT``, set before each reset,
       reads 0), ``STATUS.SWEEP`` is
       set, no descriptor is fetched before the sweep ends, and a job then
       runs normally.
   * - ``naf_density_part``
     - seeds 46 to 49, 125 jobs each
     - ``MODEXP_PUB`` with random 2,048-bit exponents (top bit set) against
       the one-word prime 2^64 - 59 and random nonzero bases. Every result is
       checked, every ``products1`` must equal the model's signed-digit
       weight, and the mean ``products1``/m (m = 2048) must be at most 0.36.
   * - ``naf_density``
     - not in the list
     - The same over 500 exponents in one run. It takes about 25 million
       cycles and raises the watchdog for itself.
   * - ``stress``
     - seeds 50, 150
     - About 200 random jobs on all four rings at once, in epochs. Each epoch
       gives every ring up to eight jobs (never more than the ring holds),
       posted in chunks with doorbells at random times so the rings overlap.
       The mix is ``MODMUL``, ``MODEXP_PUB``, ``MODEXP_SEC`` with the
       exponent in memory, ``MODINV`` and ``ZEROIZE`` of one slot or of all
       slots (``PRIVILEGE`` on a non-secure ring), with moduli of 2
       to 4,096 bits (45 % up to 128 bits, 8 % above 1,536, which run
       ``MODMUL`` only), operand and output lengths anywhere in their legal
       range, byte offsets 0 to 15, 4 KiB crossings, random defined flags,
       the operand values 0, 1, N-1 and N, even and wrong-length moduli, and
       decode rejects taken from the ``corner`` list. Each epoch draws a new
       memory setting (fixed latency, random latency up to 120 cycles,
       backpressure up to 60 %, AW waiting for W on or off). About 5 % of
       the jobs that pass decode get SLVERR or DECERR on one operand byte,
       and about 5 % of those the model predicts ``OK`` get it on one output
       byte. Four epochs in ten abort a random ring, half of them once that
       ring's job is running, sometimes with a doorbell written during the
       abort, and then enable the ring again. Now and then a ring gets
       a new size (4 to 32 entries) and security, keeping at least one
       secure and one non-secure ring. After each epoch every record is
       checked against the model, every descriptor must have been fetched
       once and have one record write, every AR and AW must lie in an area
       of its own ring with that ring's ``AxPROT``, every strobed byte must
       lie in an allowed area, ``CONS`` must only move forward and end at
       ``PROD``, and ``IRQ_STATUS``, ``IRQ_SUMMARY`` (both views) and
       ``irq`` must match the rings that ran.
   * - ``secret_stress``
     - seeds 170, 270
     - Key and secret traffic beside public jobs on all four rings, at least
       two of them secure and one non-secure, in epochs as in ``stress``
       until about 20 million job cycles (an estimate from the ladder
       lengths) have been posted. A secure ring gets ``KEY_LOAD`` of RSA and
       EXP keys from the key files (61 to 1,024 bits, and at most two jobs
       per run on a 2,048-bit key), and now and then one of the bad keys
       that fail a load check. It also gets ``ZEROIZE`` of one slot, mostly
       one that a job posted shortly before names, or of all slots,
       ``RSA_CRT_PRIV`` with every combination of ``BLIND`` and ``VERIFY``,
       and ``MODEXP_SEC`` on EXP slots with and without ``BLIND``. A
       message is random below n, or 0, 1, n or 8s bytes of ones. Most slot jobs
       name a slot that the jobs posted before them leave holding a key of
       the right kind, and the rest name any slot with the size of any key,
       which gives empty slots, wrong types and wrong sizes. Non-secure
       rings post the same key and slot jobs, which must give
       ``PRIVILEGE``. Every ring also gets the public jobs, memory
       exponents and decode rejects of ``stress``, without its bus errors.
       Each epoch draws ``ENTROPY_TIMEOUT`` (0 in half of them, else 16 to
       2,500), a memory setting as in ``stress`` and a key manager rate of 5
       to 100 percent. While it runs, the TRNG changes its rate and starves
       for 100 to 5,000 cycles at a time, and the Q-Channel controller
       requests now and then, held up to 1,500 cycles when granted. Three
       epochs in ten abort a ring. After each epoch the jobs are put in the
       order of their record writes, which must keep each ring's order and
       must not overlap, and the model predicts each job from the slots as
       the jobs before it left them. Every record and output must match,
       ``ENTROPY_TIMEOUT`` is expected exactly where a wait reached the
       timeout, each job must take the TRNG and key words the interface
       note gives it, and every full slot must hold its header and stream
       in the vault and every empty slot must read zero. The area, fetch,
       ``CONS`` and interrupt checks of ``stress`` apply too, and the run
       must have passed at least one ``KEY_LOAD`` and one ``RSA_CRT_PRIV``
       and ``MODEXP_SEC`` slot job with and without ``BLIND``.
   * - ``secret_bus_error``
     - seed 153
     - At 71 and 600 bits, a public ``MODMUL`` that leaves its operands in
       the unit buffers, then a ``MODEXP_SEC`` on a secure ring whose load
       of A, B or N, or whose store, gets SLVERR. Each record must say
       ``BUS_ERROR`` with the right ``bus_write``, must count the 1,024-cycle
       clear, and the clear monitor must find every unit buffer zero at the
       record's AW.
   * - ``error_stress``
     - seeds 156, 356
     - About 200 public jobs (``MODMUL``, ``MODEXP_PUB`` and ``MODINV`` at 64
       to 1,024 bits, now and then with an even modulus or an operand of 0, 1,
       N-1 or N) on all four rings at once, in epochs of up to ten jobs per
       ring, posted in chunks with doorbells at random times and with the
       memory settings of ``stress``. The memory gives SLVERR or DECERR on one
       byte of about 8 % of the descriptors, of one used operand of about 10 %
       of the jobs and of the output of about 10 % of those the model predicts
       ``OK``, and on the record write of about 10 % of the jobs. Firmware
       aborts up to two rings per epoch, two in three of them the ring whose
       job runs, writes random ``IRQ_ENABLE`` values and clears ``DONE`` at
       random times. When a ring halts, firmware must read ``ENABLE`` clear,
       ``HALTED`` and ``ERROR`` set and ``irq`` high if ``ERROR`` is enabled.
       It leaves the ring halted for up to 3,000 cycles or until every other
       ring has drained, checks that ``CONS`` has not moved and that a
       descriptor waiting at ``CONS`` was not fetched, clears ``ERROR`` and
       sets ``ENABLE``, after which ``HALTED`` must read 0. An aborted ring is
       released the same way. After each epoch every record is checked against
       the model and the injected error (``BUS_ERROR`` with ``bus_write`` and
       ``bus_resp``). A failed record write is checked on its W beat. A record
       must be ``ABORTED`` when an ``ABORT`` access phase lies two or more
       cycles before its first ``AWVALID`` and must not be when the phase lies
       in or after that cycle. The output must be untouched unless the status
       is ``OK`` or a store ran, in which case each byte holds the fill or the
       result's byte. A failed fetch must read no operand. Each record's B
       response must match its injection, every failed record write must have
       halted its ring, and ``IRQ_STATUS`` must follow the record responses and
       W1C writes, with ``IRQ_SUMMARY`` (both views) and ``irq`` following
       ``IRQ_ENABLE``. The run fails if a kind of fault was never injected, if
       no abort hit a running job, if no ring was stopped with descriptors
       waiting, or if no other ring completed a record while a ring was halted.
   * - ``irq_race``
     - seed 51
     - With a fixed 4-cycle memory, a W1C of ``DONE`` is swept from 3 cycles
       before to 3 cycles after the cycle in which a record's OKAY response
       sets ``DONE``, and likewise ``ERROR`` with a SLVERR on the record
       write. The bit is set before each run. A W1C at or before that cycle
       must leave the bit set, a later one must clear it, and ``irq`` must
       follow. Every offset must be hit at least once.
   * - ``doorbell_race``
     - seed 52
     - A second doorbell swept from 3 cycles before to 3 cycles after the
       ``CONS`` update of the ring's only job, with ring 1 idle and with
       ring 1 waiting. A doorbell written right after an abort and swept
       around the completion of the ``ABORTED`` record, after which the
       ring is enabled again. An abort whose access phase ends 2 to 9
       cycles after a doorbell on an idle ring, where either nothing was
       fetched and the job runs after the ring is enabled again, or the job
       gets one ``ABORTED`` record. No job may be lost or run twice, and
       ``PROD`` must keep every doorbell.

The four ``naf_density_part`` runs cover 500 exponents between them and run
in parallel, which keeps ``make test`` within its time. Each must meet 0.36
on its own, so the mean over all 500 meets it as well.

Signed-digit density
--------------------

The requirement is a mean of at most 0.36m accumulator products over 500
random 2,048-bit exponents. These figures were measured by the
``naf_density_part`` runs of ``make test`` and by one ``naf_density`` run
with the same testbench. In every run each ``products1`` equalled the model's
signed-digit weight.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Run
     - Jobs
     - Mean ``products1``/m
   * - ``naf_density_part``, seed 46
     - 125
     - 0.3334
   * - ``naf_density_part``, seed 47
     - 125
     - 0.3334
   * - ``naf_density_part``, seed 48
     - 125
     - 0.3332
   * - ``naf_density_part``, seed 49
     - 125
     - 0.3335
   * - ``naf_density``, seed 46
     - 500
     - 0.3332

Secret exponentiation and RSA tests
-----------------------------------

These tests live in ``rpk_tests_secret.svh`` (class ``rpk_tests_secret``,
derived from the key helpers' class). Keys come from the key files and from
``dv/tests/gen_secret_cases.py``, which also writes the ``MODEXP_SEC``
memory-exponent cases and Python ``pow`` results for corner messages on the
RSA keys. Each job runs alone on its ring, so the checks below can be tied
to it:

* the record and the output against the model, as for every job;
* the number of TRNG words the job took;
* no strobed AXI write byte in the output area unless the status is ``OK``;
* on ``OK``, both product counts at least the ladder bound of the model.

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - Test
     - Runs in ``make test``
     - What it checks
   * - ``rsa_crt_priv``
     - BITS 128, 192, 576, 1024, 2048 (two seeds, one of them 4), 3072 and
       4096 (two seeds)
     - Every combination of ``BLIND`` and ``VERIFY``, with keys rotating
       over the file's keys of that size, so ``VERIFY`` meets e = 3 and
       e = 65537 at 1,024 and 2,048 bits. Messages are random below n, 0, 1,
       n - 1, a multiple of p and a multiple of q. All six run per
       combination up to 1,024 bits, two at 2,048 and one above, chosen by
       seed. At 4,096 bits each seed runs two of the four combinations.
       m = n and m of 8s bytes of 0xFF give ``OPERAND_RANGE``. The wrong-dp
       key of that size gives ``VERIFY_FAULT`` with ``VERIFY`` (with and
       without ``BLIND``) and no AXI write to the output, and without any
       flag the wrong result, which is written. With ``BLIND`` alone it
       must end ``OK`` with every output byte written, and its result must
       be below n, differ from m^d mod n and agree with it modulo q, whose
       exponent is right, since r^(e dq) r^-1 is 1 mod q. At 1,024 bits a
       key with e = d = dp = dq = 1 runs under every combination, and one with
       dp = dq = 0 without flags. Before any job, the model's CRT result for
       the corner messages of ``secret_crt.txt`` must equal Python ``pow``.
   * - ``modexp_sec``
     - BITS 2, 61, 64, 65, 128, 190, 300, 512, 1000, 1024, 2048, 3072,
       4000 and 4096
     - Memory exponents on a non-secure ring from ``secret_modexp.txt``:
       ``ebits`` of 1, 2, 63, 64 and 65 (plus 130 and ``bits`` up to
       s = 16) with exponent bytes above ``ebits`` that must be ignored,
       exponent 0 and 1, base 0, 1 and N - 1, 0^0, base equal to N and all
       ones, even and short moduli. ``BLIND`` without ``SLOT_EXP`` gives
       ``BAD_FLAGS``. Up to 2,048 bits every EXP key of the size runs with
       base random, 0, 1 and N - 1 (random only above s = 16), base N, and
       ``BLIND`` on a slot not marked prime (``SLOT_MISMATCH``).
   * - ``modexp_sec_slot``
     - BITS 3072, seed 224, and BITS 4096, seed 225
     - One ``MODEXP_SEC`` job without ``BLIND`` on an EXP slot above
       2,048 bits. The key (random odd modulus, random 64s-bit exponent, not
       marked prime) and a random base come from ``secret_slot.txt`` and
       ``secret_keys.txt``, which ``gen_secret_cases.py`` writes with the
       Python ``pow`` result. The record and output must match the model,
       and the model must match Python ``pow``. The 4,096-bit ladder runs
       about 17 million cycles.
   * - ``modexp_sec_blind``
     - BITS 61, 64, 128, 190, 256, 512, 1024, 2048, 3072 and 4096
     - ``BLIND`` on prime EXP slots. Up to s = 16 every prime key of the
       size runs with base random, 0, 1 and N - 1, and at 61, 190 and 512
       bits the exponents are random, 0 and 1, which covers 0^0 = 1. Above
       s = 16 one FFDHE key picked by seed runs with a random base.
   * - ``trng``
     - seed 240
     - ``ENTROPY_TIMEOUT`` reads 0 after reset, can be read by a non-secure
       access and written only by a secure one. Words per job for each
       opcode with and without ``BLIND``. A starvation of 3,000 cycles in
       the middle of the RSA-1024 blinding fill, with no timeout and with a
       timeout of 20,000, and one during the ``MODEXP_SEC`` fill: each job
       completes with the right result. With a timeout of 500 and a starved
       source an RSA job and then a ``MODEXP_SEC`` job end with
       ``ENTROPY_TIMEOUT`` and no output write, the RSA record with a count
       of at least 500 and the ``MODEXP_SEC`` job with no word taken. Then
       a job after the source recovers, and one with a source that offers a
       word on 3% of cycles. Last, the timeout boundary: with
       ``ENTROPY_TIMEOUT`` at T = 16 and a starved source, one 128-bit
       ``MODEXP_SEC`` job with ``BLIND`` (one word) for each offset d from
       T - 4 to T + 4, where the source offers its word d cycles after
       ``trng_ready`` rises. A job that took the word must end ``OK`` with
       the model's result, a job that ends with ``ENTROPY_TIMEOUT`` must
       have taken none, and ``trng_ready`` must be low in every cycle after
       a wait of T cycles without a word. A wait that ends without a word
       before T - 1 cycles fails. A word left on the port is taken by an
       extra ``BLIND`` job before the next offset.
   * - ``rsa2048_cycles``
     - seed 241
     - One RSA-2048 ``BLIND|VERIFY`` job, e = 65537, at a fixed 100-cycle
       read latency. The testbench counts from the cycle of the doorbell's
       APB access phase to the handshake of the record's AW, prints it
       beside the record's own count (which starts later, at the descriptor
       fetch request) and fails above 750,000 cycles.
   * - ``constant_time``
     - BITS 1024, seeds 248 to 255, and BITS 512, seeds 256 to 259
     - At a fixed 20-cycle read latency with a TRNG that never starves,
       and with the same operand and output offsets and lengths for every
       job, because a different byte offset can change the number of AXI
       beats.
       At 1,024 bits the 200 keys of ``keys_ct1024.txt`` run
       ``RSA_CRT_PRIV`` with ``BLIND|VERIFY`` and random messages, 25 keys
       per seed. At 512 bits ``MODEXP_SEC`` runs on 200 random EXP keys and
       bases made by the testbench, 50 per seed. Within a run every job must
       give the first job's record cycles, both product counts and
       doorbell-to-record figure, and the run prints them in one
       ``CONSTANT_TIME`` line. After the list has run, ``dv/run_tests.sh``
       compares these lines across the shards of each size (see below).

``MODEXP_SEC`` is measured at 512 bits because its modulus then has s = 8,
the word count of the RSA-1024 halves, so both runs time the same product
length. A 512-step ladder at that size takes under 60,000 cycles, so 200
jobs fit four runs of well under two minutes. The equality itself does not
depend on the size, since the specification fixes the count from the
descriptor.

Note that a key with a wrong dp loads without complaint, because
``KEY_LOAD`` checks only n, p and q. Without ``VERIFY`` such a key gives a
wrong result, which is written to the output with status ``OK``. Only
``VERIFY`` catches it.

Each shard prints one line in a fixed format:

.. code-block:: text

   CONSTANT_TIME op=RSA_CRT_PRIV bits=1024 shard=0 jobs=25 cycles=<n> p0=<n> p1=<n> doorbell=<n> result=equal

``result`` is ``equal`` when every job of the shard gave the first job's
figures, ``differ`` when one did not, and ``unmeasured`` below two jobs.
The last step of ``dv/run_tests.sh`` (``dv/ct_shards.awk``) takes every
``constant_time`` line of the test list, groups the lines by ``BITS`` and
prints ``RESULT PASS constant_time_all_<op>_<bits>`` or ``RESULT FAIL`` for
each size, so ``make test`` compares all 200 jobs of each opcode. A size
fails when a shard's log has no ``CONSTANT_TIME`` line or one that does not
parse, when a shard is not ``equal``, when two lines name different
opcodes or sizes or the same shard, and when any figure differs between
shards. A list without ``constant_time`` lines prints nothing for them.
``make cycles`` runs the twelve shards and ``rsa2048_cycles`` again and
uses the same comparison.

Measured results
~~~~~~~~~~~~~~~~

These figures were printed by ``make cycles``. The constant-time rows hold
for every job of every shard (200 jobs each).

.. list-table::
   :header-rows: 1
   :widths: 34 18 30 18

   * - Figure
     - Doorbell to record AW
     - Record (cycles, products0/1)
     - Target
   * - RSA-2048 CRT, ``BLIND|VERIFY``, 100-cycle reads
     - 686,671
     - 686,669, 2,263/2,210
     - at most 750,000 from the doorbell
   * - ``RSA_CRT_PRIV`` 1,024 bits, ``BLIND|VERIFY``, 20-cycle reads
     - 151,310 in every job
     - 151,308, 1,236/1,186 in every job
     - one count for all 200
   * - ``MODEXP_SEC`` 512 bits, EXP slot, 20-cycle reads
     - 59,476 in every job
     - 59,474, 525/512 in every job
     - one count for all 200

Gaps in the secret-path tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A ``MODEXP_SEC`` slot ladder has 64s steps. Without ``BLIND`` it is run
  on every EXP key up to 2,048 bits, and at 3,072 and 4,096 bits on one
  key each (``modexp_sec_slot``). With ``BLIND`` one FFDHE key runs at
  each of these two sizes. A single 4,096-bit job takes about 17 million
  cycles, so the 4,096-bit runs of ``modexp_sec_slot`` and
  ``modexp_sec_blind`` are the longest tests of the list and exceed two
  minutes of simulation.
* ``BLIND`` on an RSA half whose exponent is 0 is not run. The interface
  note gives 0^0 = 1 only for ``MODEXP_SEC``.
* The order in which the s + 1 TRNG words of an RSA job are used is not in
  the specification, so the tests count words but do not predict results
  that depend on them.
* With every TRNG word 0 an exponent blinding factor is 2^63, and
  2^63(N - 1) is a multiple of 2^64 for every odd N. The lowest word of
  x + r(N - 1) is then the lowest word of x, and the same holds for dp and
  dq. The sequencer note keeps the blinded exponent in the working half, so
  ``blind_zero_words`` must report word 0 of x, dp and dq on a design that
  follows the specification, and it is listed as a known issue. The rule
  that r is never 0 does not keep a key word out of the working half.
* Every slot job of the secret-path tests that is meant to run has
  ``len_out`` = 8s, so output padding above ceil(bits/8) is run on public
  jobs and on slot jobs whose ``bits`` is a multiple of 64.
* ``trng`` places its boundary words at offsets T - 4 to T + 4 after
  ``trng_ready`` rises, on one job size and one T. *Ruacana-PKE interface*
  (section Random words) ends a wait without a word after exactly T cycles,
  but the test accepts a wait that ends after T - 1 or T cycles.

Power control, reset and clearing
---------------------------------

These tests run on every seed with the toggle monitor and the clear monitor
of ``rpk_tb``, which also watch every other test.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Test
     - Seed
     - What it checks
   * - ``qch``
     - 81
     - The block leaves reset in Q_STOPPED and reaches Q_RUN within 8 cycles
       of the first cycle after reset with ``qreqn`` high. A request during
       the reset sweep, during a 1,024-bit ``MODEXP_PUB`` and during the
       record write (100-cycle write response, ``CONS`` not yet advanced)
       is denied with ``qacceptn`` high and ``qdeny`` high, and the release
       returns to Q_RUN with the job's result right. A request while idle is
       accepted: no gated clock edge for 300 cycles, ``qactive`` low, then
       a doorbell is recorded in ``PROD``, ``qactive`` rises, nothing is
       fetched and ``CONS`` stays, and after the release the job runs. A
       reset with ``qreqn`` held low leaves the block in Q_STOPPED with
       ``STATUS.SWEEP`` set, no sweep, no fetch and no gated clock edge,
       and a doorbell on a new ring runs once ``qreqn`` rises.
   * - ``reset_ports``
     - 82
     - Reset in mid-job with at least four reads in flight (memory port reset
       too), in mid-``KEY_LOAD`` with the key manager at 10 % rate, in the
       middle of a reset sweep, and in Q_STOPPED (memory port left running).
       While ``rst_n`` is low ``pready``, ``km_req``, ``km_ready``,
       ``trng_ready``, ``m_axi_awvalid``, ``m_axi_arvalid``,
       ``m_axi_wvalid``, ``m_axi_rready``, ``m_axi_bready`` and ``qacceptn``
       must be low, the AXI ones already before the first edge of the
       reset. In the first cycle after reset an APB read of ``ID`` starts,
       the key manager holds a stream, the TRNG offers a word and the
       Q-Channel controller requests. Until the reset sweep ends no key or
       TRNG word may be taken, ``km_req`` stays low and no AR or AW is
       issued, the request is denied, and afterwards every scratchpad bank
       and every unit buffer reads zero. The cut key stream must have been
       dropped, the slot must be empty (``SLOT_EMPTY``), and a job after
       each reset must be right. No TRNG word is taken in the whole test.
   * - ``reset_one_edge``
     - 330 to 341
     - The first reset of the run holds ``rst_n`` low for one rising edge
       of ``clk``, with every flop at its random power-up value and
       ``qreqn`` low, and every assertion is on from the first cycle after
       it. In that cycle no AXI valid is high, ``km_req``, ``km_ready``,
       ``trng_ready`` and ``pready`` are low, the block is in Q_STOPPED,
       and an APB read of ``ID`` starts and must complete. For 300 cycles
       no gated clock may run and the reset sweep must not start. Once
       ``qreqn`` rises, no key or TRNG word may be taken and no AR or AW
       issued until the sweep ends. Then every scratchpad bank and unit
       buffer must read zero, every register its reset value, and every
       key slot must give ``SLOT_EMPTY``. ``MODMUL``, ``MODEXP_PUB`` and
       ``MODINV`` then run on a secure and a non-secure ring at once, an
       EXP key is loaded into slot 3 and used by ``MODEXP_SEC``, and one
       more job runs on each ring, all against the model.
   * - ``reset_round_robin``
     - 342 to 345
     - Ring 0 must count as served last after every reset. Three times all
       four rings are set up with two small jobs each while no job can
       start, and the descriptor fetches must come in the order 1, 2, 3, 0,
       1, 2, 3, 0, with every record against the model. The first time is
       the run's power-up reset, held with ``qreqn`` low and the rings set
       up in Q_STOPPED. The second is a reset in Q_STOPPED with ``qreqn``
       low after a job on ring 3 alone. The third is a reset with a
       4,096-bit job open on ring 2 and reads in flight, with the rings set
       up during the reset sweep, and ``STATUS`` must still show the sweep
       after the last doorbell. A deliberate test bug on a copy of the
       design, which leaves the scheduler's served-last ring out of reset,
       fails the second and third parts on all four seeds and the first on
       seed 343, the one whose random power-up value of that ring was not 0.
   * - ``idle_all``
     - 83
     - One job of each type (``MODMUL``, ``MODEXP_PUB``, ``MODINV``,
       ``MODEXP_SEC``, ``KEY_LOAD``, ``RSA_CRT_PRIV``, ``ZEROIZE``), each
       followed by 332 idle cycles with APB reads only. After each job the
       toggle monitor must have opened exactly one idle window of at least
       284 cycles with no gated clock edge. Then a granted request reaches
       Q_STOPPED, and ``test_en`` is raised with ``dut_clk`` stopped. After
       the restart every gated clock must have 100 edges in 100 cycles, with
       the block still in Q_STOPPED. ``test_en`` is lowered with the clock
       stopped again, and after the restart no gated clock may run for 100
       cycles. No output port may change in either stop. After the release a
       ``MODMUL`` must be right and leave an idle window again.
   * - ``gate_modexp``
     - 84
     - ``MODEXP_PUB`` with e = 5 at 64, 256, 1,024 and 2,048 bits and eight
       random exponents of 2 to 300 bits, every result against the model.
       The test recodes each exponent, and its signed-digit weight must
       equal the model's. The toggle monitor must see exactly one
       zero-digit step for every zero digit below the last digit position,
       and on a binary rerun one more for every zero bit below the top one.
       No step may be met by an abort, and no step with ``mont1`` off may
       break the monitor's rule for ``mont1``'s enable.
   * - ``clear_abort``
     - 85
     - A 192-bit ``MODEXP_SEC`` with the exponent in memory and a 1,024-bit
       ``RSA_CRT_PRIV`` on slot 2, at a fixed 20-cycle memory latency. A
       reference run gives the record's AW cycle and the cycles of the pair
       clear, ``AI_CLEAR`` and the working-half sweep, each of which must
       occur. Then ten aborts spread evenly from the doorbell to the record
       AW and one in the middle of each clear, each followed by a 512-bit
       ``MODMUL`` from a non-secure ring. Each secret record, ``ABORTED`` or
       ``OK``, must find every unit buffer, the working half and the read
       data of all four scratchpad banks zero.
   * - ``clear_abort_public``
     - 86
     - Ten 1,024-bit ``MODMUL`` and ``MODEXP_PUB`` jobs, each after a
       finished 512-bit ``MODMUL`` that leaves words in the unit buffers. Six
       are aborted 1 to 6
       cycles after the doorbell (around the descriptor fetch request) and
       four 1,500 to 6,000 cycles after it. Every ``ABORTED`` record must
       find the unit buffers and the working half zero (*Ruacana-PKE
       interface*, section Abort).
   * - ``clear_bus_error``
     - 87
     - Four ``MODEXP_SEC`` jobs (71 and 512 bits, exponent in memory) with
       SLVERR or DECERR on the exponent load, each after a finished
       ``MODMUL`` from a non-secure ring. Each gets ``BUS_ERROR``, and its
       record must find every unit buffer, the working half and the read
       data of all four scratchpad banks zero (*Ruacana-PKE interface*,
       section Secret jobs).
   * - ``qch_clock_stop``
     - seeds 311, 411
     - An RSA-576 key is loaded into slot 2 and a 300-bit EXP key into slot
       5. After a granted request, an ``RSA_CRT_PRIV`` with ``BLIND`` and
       ``VERIFY`` and a ``MODEXP_SEC`` with ``SLOT_EXP`` are posted on the
       secure ring 0, a 512-bit ``MODMUL`` and a 256-bit ``MODEXP_PUB`` on
       the non-secure ring 1, and both doorbells are written. ``PROD`` must
       read back, ``CONS`` and ``RING_STATUS.ACTIVE`` must not move and
       ``qactive`` must rise. The testbench then stops ``dut_clk`` for 600
       cycles while the memory, TRNG, key manager and Q-Channel models run
       on, and no output port of ``rpk_top`` may change in either phase of
       any of those cycles. After the restart the block must stay in
       Q_STOPPED for 32 cycles with no AXI request and no gated clock edge.
       Once ``qreqn`` rises all four jobs must match the model. The slots
       must then hold their keys in the vault and run ``RSA_CRT_PRIV``
       without flags and with ``BLIND`` and ``VERIFY``, and ``MODEXP_SEC``.
       A second stop of 300 cycles with nothing waiting must keep
       ``qactive`` low, and jobs must run after it.
   * - ``qch_request_race``
     - seeds 310, 410
     - A 64-bit job's doorbell is aimed at each cycle from 7 before to 4
       after the Q_REQUEST cycle, with a fixed 4-cycle memory. The
       Q-Channel model lowers ``qreqn`` three cycles ahead of Q_REQUEST
       (two synchronizer flops, then the state). The Q_REQUEST cycle is
       taken as the cycle before the answer and the doorbell's cycle as its
       access phase, and both must land where aimed. A doorbell in the
       Q_REQUEST cycle or the one after has ``psel`` high in Q_REQUEST and
       must be denied. One in the cycle before, or two or more cycles
       after, must be accepted. An earlier one is denied if its job opened
       before Q_REQUEST and accepted otherwise. A denial must see the
       descriptor fetched before the release. An acceptance must see
       ``CONS`` and ``RING_STATUS.ACTIVE`` unchanged and no gated clock edge
       for 64 cycles, and the fetch only after the return to Q_RUN. At
       every point no ``ARVALID``, ``AWVALID`` or ``WVALID`` may be high
       with ``qacceptn`` low, ``qactive`` must be high from the doorbell's
       setup phase to the record's write response and equal ``psel`` from
       the second cycle after the response on and before the doorbell, and
       the job must be fetched once and match the model.
       The sweep must reach both answers and a denial by a job that opened
       before Q_REQUEST.

The clock-gate part of ``naf_density_part`` comes from the toggle monitor,
which checks ``mont1``'s enable cycle by cycle in every zero-digit step of
its 125 jobs and prints how many cycles of those steps had it high.

Known issues and gaps in these tests:

* The toggle monitor counts edges of the gated clocks. A flop in a gated
  unit that runs on the free clock, or a flop whose clock runs but whose
  value does not change, is not seen by it.
* The toggle monitor takes a zero-digit step by its form, a squaring of
  region S on ``mont0`` alone. Only ``gate_modexp`` compares their number
  with the exponents. Elsewhere a zero digit issued in another form would
  be checked as one of the other steps with ``mont1`` off but left out of
  the zero-digit counts. The rule is checked in ``MODEXP_PUB`` jobs only.
* The clear monitor reads the unit buffers, the working half and the read
  data of the four scratchpad banks only. The n0' registers, pipeline
  registers and the DMA buffers are not read. The read data is checked at
  the record of secret jobs only. ``vault_read_data`` checks the vault
  banks at the records of ``KEY_LOAD`` and ``ZEROIZE`` on its own jobs.
* The Q-Channel latency limits (8 cycles from a request to the answer and
  from ``qreqn`` high to Q_RUN) are the testbench's. *Ruacana-PKE
  interface* gives the two-flop synchronizer and the one-cycle states but
  no total. ``qch`` in ``make test`` measured 6 cycles for the answer and
  5 for the exit, with ``rpk_pwr`` in place.
* *Ruacana-PKE interface* (section Power control) decides a request on
  ``quiet``, and ``psel`` high makes the block not quiet, so a doorbell
  whose setup or access phase falls in the Q_REQUEST cycle is always
  denied, whatever its job does. The note reads ``quiet`` in the Q_REQUEST
  cycle, and so does ``qch_request_race``.
* The interface note leaves free whether a doorbell written shortly before
  Q_REQUEST opens its job first, so ``qch_request_race`` accepts either
  answer for a doorbell two or more cycles before Q_REQUEST. It does not
  check that the answers of those points change only once along the sweep.
* ``CONS`` advances at the end of the cycle after a record's write
  response, and the job counts as open until then, so
  ``qch_request_race`` requires ``qactive`` high in that cycle.
* In Q_STOPPED the block is still with its clock running as well, so the
  output check of ``qch_clock_stop`` would also pass if the testbench's
  gate did not close. The stop shows that the waiting doorbells, the
  ``qreqn`` synchronizer, the Q-Channel state and the key slots survive a
  stopped clock. The testbench counts ``dut_clk`` edges during the stop,
  which fails on a gate that does not close.
* The key manager model offers words only while ``km_req`` is high, as the
  interface asks, so the first-cycle check of the key port is that
  ``km_req`` and ``km_ready`` stay low while a stream waits. A key manager
  that offers without ``km_req`` is not modelled.
* *Ruacana-PKE interface* (section Power control) keeps the block from
  being quiet until the reset sweep has ended, so ``qactive`` is high in
  Q_STOPPED after a reset. No top-level test checks this without a waiting
  doorbell. ``STATUS.SWEEP`` is expected to read 1 then, by section Reset.

Formal proofs
-------------

``make formal`` runs ``dv/formal/run.sh``, which starts every task of every
``dv/formal/*.sby`` file with SymbiYosys, each in its own folder under
``build/formal``, up to ``nproc`` at a time, and prints one ``RESULT`` line
per task (``formal_<file>_<task>``). A task passes only when sby reports
``PASS``. ``UNKNOWN``, ``FAIL``, ``ERROR``, a missing engine or status, and
the wall-clock limit (``FORMAL_TIMEOUT``, 900 s a task, raised to 1,800 s
by ``.ci/run`` because formal shares the cores with coverage there) all fail
it.

Ring order
~~~~~~~~~~

``ring.sby`` proves the ring rules on ``rpk_host`` with ``rpk_pwr`` in
``rpk_ring_formal``. Everything around them is free: APB, ``qreqn``, the
DMA's ``cmd_ready``, ``done``, ``err``, ``idle`` and ``record_issued``, the
sequencer, the sweeps and the key port. Only their handshake rules are
assumed, and each of those is asserted on the real units in simulation
(see below). The proof starts in reset and later resets are free.

The ghost state in ``rpk_ring_ghost`` follows the accepted APB writes and
the command port. Per ring it keeps ``SIZE``, ``PROD``, ``ENABLE`` and
``HALTED`` as the specification defines them, a consumer index advanced by
each record written, the count of posted indices not yet recorded and
two-bit counts of fetches and records. Per job it keeps the ring, the index
fetched, whether an abort hit before the commit point and whether the
record was committed. A job is fetched in the first cycle its FETCH is
presented and committed in the first cycle of the record's ``AWVALID``.
The same module forms the index and alignment of the FETCH and RECORD
addresses and tracks the decode rules given below. The formal properties
and the simulation checker each hold one instance of it, share its port
list and are bound into ``rpk_host`` through one list of connections, so
both read exactly the same ghost state.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Rule
   * - ``a_fetch_ready``
     - A FETCH follows a pick cycle in which the ring was enabled, not
       halted, had a posted index, was not being disabled or aborted, and
       ``hold`` was low (so no fetch in Q_STOPPED).
   * - ``a_fetch_alone``
     - No FETCH while a job is open, so no descriptor is fetched twice and
       no job overlaps another.
   * - ``a_fetch_index``
     - The FETCH address is the ring's next index in order (``DESC_BASE +
       64*CONS``, index bits).
   * - ``a_record_open``, ``a_record_index``, ``a_record_addr``
     - A RECORD is presented only for the open job, on its ring, with its
       index in the record and in the address.
   * - ``a_record_alone``, ``a_record_last``
     - A RECORD goes to a DMA with nothing outstanding and nothing follows it
       before its ``done``.
   * - ``a_record_cleared``
     - No RECORD is presented while ``job.abort`` is high, so the record
       follows the unit clear an abort starts.
   * - ``a_commit_once``
     - One committed record per fetched job.
   * - ``a_commit_status``
     - The committed record says ``ABORTED`` exactly when an abort hit the
       job before its commit point.
   * - ``a_active``
     - ``ACTIVE`` is high exactly from the fetch to the response of the
       committed record, so a job ends only with its record.
   * - ``a_abort_hit``
     - ``dma.abort`` rises only for an abort of the open job's ring before
       its commit point. An abort of a ring with no running job only
       disables it.
   * - ``a_cons``
     - ``CONS`` equals the ghost consumer index.
   * - ``a_counts``
     - Fetches minus records is 1 on the ring of the open job and 0
       elsewhere.
   * - ``a_locked``
     - A base or ``SIZE`` write is accepted only while the ring is disabled
       and has no job.
   * - ``a_turn_served``
     - A waiting ring sees at most three jobs of other rings before its
       FETCH.
   * - ``a_turn_free``
     - A waiting ring sees at most four free cycles before its FETCH.
   * - ``a_job_quiet``
     - An open job has at most 16 cycles in which no unit owes it an answer.
   * - ``a_job_visits``
     - A job passes through at most 13 scheduler states from its FETCH to
       its record.
   * - ``a_pending``
     - The ghost count of outstanding DMA commands equals the scheduler's.
   * - ``a_dwell``
     - With the answer bounds below, the scheduler leaves every state of a
       job within 16 cycles (``progress`` task only).

The environment rules are: a ``done`` only for an accepted command, the
record's ``record_issued`` rising only while its RECORD is out and not in
the cycle after ``dma.abort`` or after an accepted command, held until the
cycle after the next accepted command, a RECORD dropped without
``AWVALID`` only after an abort, the sequencer's ``done`` only after its
start or with ``job.abort``, ``ABORTED`` from it only after an abort,
``job.idle`` low while it runs or clears, and the key port's ``done`` only
after its start.

The decode is cut out with ``cutpoint``, so its outputs are free apart from
these rules: ``valid`` two cycles after ``start``, ``job_t`` held from one
start to the next, LOAD and STORE commands only, and no ``ABORTED`` status.
The ``job_t`` registers have no reset and may load at a reset edge, so the
rule leaves them free in the first cycle after a reset.
Every decode outcome and every timing of the key port, sequencer and sweeps
is therefore covered, the slot checks included.

The proof runs at small sizes:

* ``SIZE`` writes are limited to 2 and 3 (4 and 8 entries). Rings of 16
  to 1,024 entries are left out. The index logic is the same masked
  increment at every size.
* Base writes have the low 16 address bits at 0, so the index bits of an
  address carry nothing from the base. ``a_fetch_index`` and
  ``a_record_addr`` therefore check the index bits only. The whole FETCH
  and RECORD addresses are compared with the ring registers by
  ``rpk_host_checker`` in every simulation.
* The two address properties are proven only to a depth of 24 cycles (see
  below).
* It shows that nothing is duplicated or reordered and that a job ends
  only with its record. That nothing is lost is shown by the progress
  properties below.

.. list-table::
   :header-rows: 1
   :widths: 14 30 18 38

   * - Task
     - Checks
     - Engine
     - Result
   * - ``prove``
     - every property above except the two address ones and ``a_dwell``
     - ``abc pdr``
     - complete, PASS in 65 s
   * - ``progress``
     - ``a_dwell`` under the answer bounds, with the ``prove`` properties
       assumed
     - ``abc pdr``
     - complete, PASS in 133 s
   * - ``addr``
     - ``a_fetch_index`` and ``a_record_addr``, with the others assumed
     - ``abc bmc3``
     - bounded, depth 24, PASS in 30 s
   * - ``cover``
     - a written record, an abort before the descriptor arrives that ends
       in a committed ``ABORTED`` record, an abort of an idle ring with
       work, a RECORD dropped by an abort, a halt on a failed record write,
       and a doorbell that gives an empty ring work in Q_STOPPED and is
       fetched after Q_RUN
     - ``btor btormc``, depth 20
     - every cover reached by step 14, PASS in 8 s
   * - ``reach``
     - the covers of ``cover`` and ``c_turn_last`` under the answer bounds
     - ``btor btormc``, depth 40
     - every cover reached by step 25, PASS in 24 s
   * - ``wrap``
     - the fetch of index 0 after the fetch of index 3 on a 4-entry ring
     - ``btor btormc``, depth 32
     - reached at step 30, PASS in 25 s

The run times are the wall-clock times of single ``sby`` runs of each
task, started as ``dv/formal/run.sh`` starts them but outside ``make
formal``, with up to three tasks and a simulation build at a time on an
8-core machine shared with other jobs. The ``addr`` time was taken on two
busy cores, where ``btor btormc`` needed 431 s for the same 24 steps.

``addr`` is a bounded check, because ``abc pdr`` did not decide the two
address properties within 10 minutes. A depth of 24 reaches four picks
after reset (a job takes at least six cycles and the first pick comes five
cycles after reset), so the FETCH and RECORD addresses of indices 0 to 3
are checked after reset, after records, aborts and halts and after
ring-register writes. We take that as enough for the address path,
because an address is formed at the pick from a flop that is recomputed
every cycle from the base and ``CONS`` of the cycle before, and those are
covered without bound by ``a_cons`` and ``a_locked`` in ``prove``. The
check does not reach indices 4 to 7 of an 8-entry ring or a pick after a
wrap, which only the simulations cover.

A cover that is not reached within its depth fails its task. The ``wrap``
task steers the free inputs (no abort, FETCHes that fail, records that
succeed, APB writes to ring 0 only), because the fifth job on a ring lies
30 cycles from reset and a free search does not get there in time. Its
witness is still a legal run.

``rpk_ring_order_checker`` holds the same properties as concurrent SVA on
the same ghost state, at every ring size and with any base, and asserts
the environment and decode rules above on the real units. It is bound to
``rpk_host`` in every top-level test (``dv/checkers/units.f``). Every line
of the test list passes with it, the progress assertions below included.

Findings of the ring proof:

* An abort that landed in the cycle in which the last sweep of a job ended
  raised ``job.abort`` but let the record go out at once, so the record was
  written while the unit clear that the abort started still ran, and
  ``job.abort`` stayed high after the record. ``a_record_cleared`` failed
  in a 21-cycle trace (a secret job, a load bus error, the work sweep, and
  the abort in the sweep's last cycle). ``S_SWEEP_WAIT`` now waits out an
  abort in that cycle.

Ring progress
~~~~~~~~~~~~~

The order properties alone would pass a scheduler that never serves a
ready ring. The progress properties close that gap in safety form, with
counters kept in ``rpk_ring_ghost`` next to the order state.

A ring waits while it is ready by the pick rule of ``a_fetch_ready`` and
has no job of its own open. The scheduler is free while no job is open,
``hold`` is low and the reset sweep has ended. A free cycle in which a ring
is ready is always a pick, and the search starts after the ring served
last, so while a ring waits:

* each other ring is picked at most once, and a job already open when the
  wait begins is one of those, so at most three jobs of other rings run
  (``a_turn_served``),
* at most four free cycles pass, the three picks of other rings and its
  own (``a_turn_free``).

A wait ends with the ring's FETCH, or when the ring is no longer ready
(disabled, aborted, halted, emptied by a ``PROD`` write, or reset). Cycles in which ``hold`` is high (Q_STOPPED, Q_EXIT, Q_REQUEST) or
the reset sweep runs are not free, and no pick can happen in them. Both
counts hold in the free environment of ``prove``, so they hold for any
latency of the DMA, the sequencer and the sweeps.

Within a job, ``a_job_visits`` limits the scheduler to 13 states from the
FETCH to the record. A secret job that is aborted in ``S_RECORD`` before
its commit point takes 13: FETCH, DECODE, LOAD, START, RUN, STORE,
SWEEP_REQ, SWEEP_WAIT, RECORD, DRAIN, SWEEP_REQ, SWEEP_WAIT and RECORD
again. With a limit of 12 in a copy of the harness, ``prove`` fails on
exactly that path. ``a_job_quiet`` limits to 16 the cycles of an open job in
which no unit owes it an answer, that is, no command is presented or
outstanding, the DMA is idle, the sequencer is idle and neither runs nor
clears, the key port is neither busy nor running, and no sweep is
requested, pending or busy. These cycles are the scheduler's own steps
between answers, such as the two-cycle decode.

For a bound in cycles, the ``progress`` task adds the following answer
bounds to the environment. Each row is the longest run of consecutive
cycles in which the condition may hold.

.. list-table::
   :header-rows: 1
   :widths: 76 24

   * - Condition
     - Cycles
   * - a command is presented and not accepted
     - 1
   * - a command is outstanding and no ``done`` comes
     - 2
   * - the DMA is not idle with nothing presented or outstanding
     - 2
   * - the sequencer is not idle while it neither runs nor clears
     - 2
   * - the sequencer runs or is aborted and gives no ``done``
     - 4
   * - a requested sweep has not raised ``busy``
     - 2
   * - ``sweep.busy`` is high
     - 4
   * - ``key.busy`` is high
     - 2
   * - a started key load gives no ``done``
     - 4

The task also assumes that ``boot_done`` stays high until the next reset
and that ``sweep.busy`` rises only for a requested sweep or while the reset
sweep runs. Under these bounds ``a_dwell`` shows that the scheduler leaves
every state of a job within 16 cycles. The properties proven by ``prove``
are assumed there.

The cycle bounds follow from these properties:

* A job ends with its record at most J = 13 x 16 = 208 cycles after its
  FETCH, because it visits at most 13 states and stays at most 16 cycles
  in each.
* A ring that becomes ready (by a doorbell on an empty ring, by being
  enabled, or by the record of its previous descriptor) gets its FETCH
  within B = 3 x J + 4 = 628 cycles, counting only cycles with ``hold``
  low after the reset sweep. Each such cycle of the wait is either free
  (at most 4) or has a job of another ring open (at most 3 jobs of at most
  J cycles each).
* A descriptor posted behind k others on its ring gets its FETCH within
  (k + 1) x (B + J) counted cycles of its doorbell.

B and J are sums of proven bounds, not properties of their own. Counters
of the cycles of a job and of a wait, asserted directly against such
bounds, were tried first, and ``abc pdr`` had not decided them after four
minutes, so the proof bounds the parts instead.

``reach`` is a cover task under the same answer bounds. It reaches the
covers of ``cover`` and ``c_turn_last``, a FETCH of a ring that waited
through three jobs of other rings, so the answer bounds leave the long
waits reachable.

``rpk_ring_order_checker`` asserts ``a_turn_served``, ``a_turn_free`` and
``a_job_quiet`` in every top-level test. They count jobs and cycles in
which the scheduler is free to act, not cycles of the DMA or sequencer, so
the testbench's random latency, backpressure and long exponentiations do
not change them. The cycle properties stay in the formal harness, because
their answer bounds do not hold for the testbench's memory model.

With these assertions, sixteen runs of the test list passed: ``rings``
seeds 44 and 144, ``abort`` seeds 43 and 143, ``doorbell_race`` seed 52,
``irq_race`` seed 51, ``stress`` seeds 50 and 150, ``qch`` seed 81,
``qch_psel`` seed 308, ``qch_doorbell`` seed 309, ``reset`` seed 45,
``reset_ports`` seed 82, ``halt_race`` seed 303, ``clear_abort`` seed 85
and ``cover_busy_abort`` seed 91. One run of ``dv/run_tests.sh`` over the
whole list (all 127 lines, as ``make test`` starts it but without the unit
benches, two at a time) also passed, in 20 minutes.

A deliberate test bug, applied to a copy of the tree and never to the
design, checks that these properties catch a starved ring. In the copy, the
round-robin search of ``rpk_host_sched`` skips ring 2. ``prove`` failed
``a_turn_free`` of ring 2 after 6 s, at step 13 of a trace in which ring 2
is ready and the scheduler stays idle through five free cycles. Against the
same copy, ``rings`` seeds 44 and 144, ``doorbell_race`` seed 52,
``cover_busy_abort`` seed 91 and ``stress`` seed 50 failed ``a_turn_free``
of ring 2, and ``stress`` seed 150 failed ``a_turn_served`` of ring 2, each
as its first error and not through the watchdog. The other ten of the
sixteen runs passed.

Cover points
------------

The cover points are ``cover property`` statements labelled ``cp_<name>``
in the cover monitor ``u_cover`` (*Ruacana-PKE testbench*, section Cover
monitor). ``dv/cover_points.txt`` lists every one of them with a short
description, and ``make coverage`` fails when a listed point is missing from
the merged coverage data or has a count of 0. Every point must be hit by a
line of ``dv/tests/test_list.txt``.

The counts come from a testbench built with ``--coverage-user`` and are read
from the coverage data with ``verilator_coverage``, because
``get_coverage()`` returns 0 under Verilator. The tables name one test of
the list that hits each point, read from coverage runs of 53 of the list's
tests with such a build. Most points are hit by several.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 44 24

   * - Name
     - Samples
     - Hit by
   * - ``cp_status_ok``
     - Record with status ``OK``
     - ``modmul`` BITS 61, seed 11
   * - ``cp_status_bad_opcode``
     - Record with status ``BAD_OPCODE``
     - ``corner`` seed 41
   * - ``cp_status_bad_size``
     - Record with status ``BAD_SIZE``
     - ``corner`` seed 41
   * - ``cp_status_bad_address``
     - Record with status ``BAD_ADDRESS``
     - ``corner`` seed 41
   * - ``cp_status_privilege``
     - Record with status ``PRIVILEGE``
     - ``corner`` seed 41
   * - ``cp_status_slot_empty``
     - Record with status ``SLOT_EMPTY``
     - ``corner`` seed 41
   * - ``cp_status_slot_mismatch``
     - Record with status ``SLOT_MISMATCH``
     - ``slot_reject`` seed 67
   * - ``cp_status_bad_flags``
     - Record with status ``BAD_FLAGS``
     - ``corner`` seed 41
   * - ``cp_status_even_modulus``
     - Record with status ``EVEN_MODULUS``
     - ``corner`` seed 41
   * - ``cp_status_modulus_length``
     - Record with status ``MODULUS_LENGTH``
     - ``corner`` seed 41
   * - ``cp_status_operand_range``
     - Record with status ``OPERAND_RANGE``
     - ``corner`` seed 41
   * - ``cp_status_not_invertible``
     - Record with status ``NOT_INVERTIBLE``
     - ``modinv`` BITS 61, seed 31
   * - ``cp_status_verify_fault``
     - Record with status ``VERIFY_FAULT``
     - ``rsa_crt_priv`` BITS 1024, seed 204
   * - ``cp_status_key_format``
     - Record with status ``KEY_FORMAT``
     - ``key_load`` seed 61
   * - ``cp_status_entropy_timeout``
     - Record with status ``ENTROPY_TIMEOUT``
     - ``trng`` seed 240
   * - ``cp_status_bus_error``
     - Record with status ``BUS_ERROR``
     - ``dma`` seed 42
   * - ``cp_status_aborted``
     - Record with status ``ABORTED``
     - ``abort`` seed 43

Opcodes by ring security
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 44 24

   * - Name
     - Samples
     - Hit by
   * - ``cp_modmul_secure``
     - ``MODMUL`` with ``OK`` on a secure ring
     - ``corner`` seed 41
   * - ``cp_modmul_nonsecure``
     - ``MODMUL`` with ``OK`` on a non-secure ring
     - ``modmul`` BITS 61, seed 11
   * - ``cp_modexp_pub_secure``
     - ``MODEXP_PUB`` with ``OK`` on a secure ring
     - ``corner`` seed 41
   * - ``cp_modexp_pub_nonsecure``
     - ``MODEXP_PUB`` with ``OK`` on a non-secure ring
     - ``modexp_pub`` BITS 61, seed 21
   * - ``cp_modinv_secure``
     - ``MODINV`` with ``OK`` on a secure ring
     - ``corner`` seed 41
   * - ``cp_modinv_nonsecure``
     - ``MODINV`` with ``OK`` on a non-secure ring
     - ``modinv`` BITS 61, seed 31
   * - ``cp_modexp_sec_secure``
     - ``MODEXP_SEC``, exponent in memory, with ``OK`` on a secure ring
     - ``corner`` seed 41
   * - ``cp_modexp_sec_nonsecure``
     - ``MODEXP_SEC``, exponent in memory, with ``OK`` on a non-secure ring
     - ``corner`` seed 41
   * - ``cp_modexp_sec_slot_secure``
     - ``MODEXP_SEC`` with ``SLOT_EXP`` and ``OK`` on a secure ring
     - ``key_load`` seed 61
   * - ``cp_modexp_sec_slot_nonsecure``
     - ``MODEXP_SEC`` with ``SLOT_EXP`` on a non-secure ring, ``PRIVILEGE``
     - ``corner`` seed 41
   * - ``cp_rsa_crt_priv_secure``
     - ``RSA_CRT_PRIV`` with ``OK`` on a secure ring
     - ``key_load`` seed 61
   * - ``cp_rsa_crt_priv_nonsecure``
     - ``RSA_CRT_PRIV`` on a non-secure ring, ``PRIVILEGE``
     - ``corner`` seed 41
   * - ``cp_key_load_secure``
     - ``KEY_LOAD`` with ``OK`` on a secure ring
     - ``key_load`` seed 61
   * - ``cp_key_load_nonsecure``
     - ``KEY_LOAD`` on a non-secure ring, ``PRIVILEGE``
     - ``corner`` seed 41
   * - ``cp_zeroize_secure``
     - ``ZEROIZE`` with ``OK`` on a secure ring
     - ``corner`` seed 41
   * - ``cp_zeroize_nonsecure``
     - ``ZEROIZE`` on a non-secure ring, ``PRIVILEGE``
     - ``corner`` seed 41

Decode rejects by ring security
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 44 24

   * - Name
     - Samples
     - Hit by
   * - ``cp_reject_bad_opcode_secure``
     - ``BAD_OPCODE`` on a secure ring
     - ``corner`` seed 41
   * - ``cp_reject_bad_opcode_nonsecure``
     - ``BAD_OPCODE`` on a non-secure ring
     - ``corner`` seed 41
   * - ``cp_reject_bad_flags_secure``
     - ``BAD_FLAGS`` on a secure ring
     - ``corner`` seed 41
   * - ``cp_reject_bad_flags_nonsecure``
     - ``BAD_FLAGS`` on a non-secure ring
     - ``corner`` seed 41
   * - ``cp_reject_privilege_nonsecure``
     - ``PRIVILEGE`` on a non-secure ring
     - ``corner`` seed 41
   * - ``cp_reject_slot_empty_secure``
     - ``SLOT_EMPTY`` on a secure ring
     - ``corner`` seed 41
   * - ``cp_reject_slot_mismatch_secure``
     - ``SLOT_MISMATCH`` on a secure ring
     - ``slot_reject`` seed 67
   * - ``cp_reject_bad_size_secure``
     - ``BAD_SIZE`` on a secure ring
     - ``corner`` seed 41
   * - ``cp_reject_bad_size_nonsecure``
     - ``BAD_SIZE`` on a non-secure ring
     - ``corner`` seed 41
   * - ``cp_reject_bad_address_secure``
     - ``BAD_ADDRESS`` on a secure ring
     - ``corner`` seed 41
   * - ``cp_reject_bad_address_nonsecure``
     - ``BAD_ADDRESS`` on a non-secure ring
     - ``corner`` seed 41

Operands and recoding
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 44 24

   * - Name
     - Samples
     - Hit by
   * - ``cp_pub_exp_zero``
     - ``MODEXP_PUB`` with ``OK`` and a masked exponent of 0
     - ``corner`` seed 41
   * - ``cp_pub_exp_one``
     - ``MODEXP_PUB`` with ``OK`` and a masked exponent of 1
     - ``corner`` seed 41
   * - ``cp_pub_base_zero``
     - ``MODEXP_PUB`` with ``OK``, base 0 and a nonzero exponent
     - ``corner`` seed 41
   * - ``cp_pub_zero_pow_zero``
     - ``MODEXP_PUB`` with ``OK``, base 0 and exponent 0
     - ``corner`` seed 41
   * - ``cp_pub_base_n_minus_1``
     - ``MODEXP_PUB`` with ``OK`` and base N-1
     - ``corner`` seed 41
   * - ``cp_pub_base_at_least_n``
     - ``MODEXP_PUB`` with base at least N, ``OPERAND_RANGE``
     - ``corner`` seed 41
   * - ``cp_modmul_b_at_least_n``
     - ``MODMUL`` with A below N and B at least N, ``OPERAND_RANGE``
     - ``corner`` seed 41
   * - ``cp_even_modulus``
     - Even N as loaded, ``EVEN_MODULUS``
     - ``corner`` seed 41
   * - ``cp_one_word_modulus``
     - Job with N from memory, s = 1 and ``OK``
     - ``modmul`` BITS 61, seed 11
   * - ``cp_sec_exp_zero``
     - ``MODEXP_SEC``, exponent in memory, ``OK`` and exponent 0
     - ``corner`` seed 41
   * - ``cp_sec_exp_one``
     - ``MODEXP_SEC``, exponent in memory, ``OK`` and exponent 1
     - ``corner`` seed 41
   * - ``cp_sec_base_zero``
     - ``MODEXP_SEC``, exponent in memory, ``OK`` and base 0
     - ``corner`` seed 41
   * - ``cp_sec_base_n_minus_1``
     - ``MODEXP_SEC``, exponent in memory, ``OK`` and base N-1
     - ``modexp_sec`` BITS 61, seed 211
   * - ``cp_modinv_shared_factor``
     - ``MODINV`` of a value sharing a factor with N, ``NOT_INVERTIBLE``
     - ``modinv`` BITS 61, seed 31
   * - ``cp_pub_no_negative_digit``
     - ``MODEXP_PUB`` with ``OK`` whose signed-digit form has no negative digit
     - ``modexp_pub`` BITS 61, seed 21
   * - ``cp_pub_negative_digits``
     - ``MODEXP_PUB`` with ``OK``, negative digits and no rerun
     - ``modexp_pub`` BITS 61, seed 21
   * - ``cp_pub_recode_carry``
     - ``MODEXP_PUB`` with ``OK`` whose recoding carries into a digit at position ebits
     - ``modexp_pub`` BITS 61, seed 21
   * - ``cp_pub_rerun_shared_factor``
     - ``MODEXP_PUB`` with ``OK``, a nonzero base sharing a factor with N, binary rerun
     - ``modexp_pub`` BITS 61, seed 21
   * - ``cp_pub_rerun_base_zero``
     - ``MODEXP_PUB`` with ``OK``, base 0 and negative digits, binary rerun
     - ``corner`` seed 41

Public opcodes by size
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 44 24

   * - Name
     - Samples
     - Hit by
   * - ``cp_modmul_s1``
     - ``MODMUL`` with ``OK`` at s = 1
     - ``modmul`` BITS 61, seed 11
   * - ``cp_modmul_s2``
     - ``MODMUL`` with ``OK`` at s = 2
     - ``modmul`` BITS 128, seed 12
   * - ``cp_modmul_s3``
     - ``MODMUL`` with ``OK`` at s = 3
     - ``modmul`` BITS 190, seed 13
   * - ``cp_modmul_s5``
     - ``MODMUL`` with ``OK`` at s = 5
     - ``modmul`` BITS 300, seed 14
   * - ``cp_modmul_s16``
     - ``MODMUL`` with ``OK`` at s = 16
     - ``modmul`` BITS 1000, seed 15
   * - ``cp_modmul_s24``
     - ``MODMUL`` with ``OK`` at s = 24
     - ``modmul`` BITS 1500, seed 16
   * - ``cp_modmul_s32``
     - ``MODMUL`` with ``OK`` at s = 32
     - ``modmul`` BITS 2048, seed 17
   * - ``cp_modmul_s48``
     - ``MODMUL`` with ``OK`` at s = 48
     - ``modmul`` BITS 3072, seed 18
   * - ``cp_modmul_s63``
     - ``MODMUL`` with ``OK`` at s = 63
     - ``modmul`` BITS 4000, seed 19
   * - ``cp_modmul_s64``
     - ``MODMUL`` with ``OK`` at s = 64
     - ``modmul`` BITS 4096, seed 20
   * - ``cp_modexp_pub_s1``
     - ``MODEXP_PUB`` with ``OK`` at s = 1
     - ``modexp_pub`` BITS 61, seed 21
   * - ``cp_modexp_pub_s2``
     - ``MODEXP_PUB`` with ``OK`` at s = 2
     - ``modexp_pub`` BITS 128, seed 22
   * - ``cp_modexp_pub_s3``
     - ``MODEXP_PUB`` with ``OK`` at s = 3
     - ``modexp_pub`` BITS 190, seed 23
   * - ``cp_modexp_pub_s5``
     - ``MODEXP_PUB`` with ``OK`` at s = 5
     - ``modexp_pub`` BITS 300, seed 24
   * - ``cp_modexp_pub_s16``
     - ``MODEXP_PUB`` with ``OK`` at s = 16
     - ``modexp_pub`` BITS 1000, seed 25
   * - ``cp_modexp_pub_s24``
     - ``MODEXP_PUB`` with ``OK`` at s = 24
     - ``modexp_pub`` BITS 1500, seed 26
   * - ``cp_modexp_pub_s32``
     - ``MODEXP_PUB`` with ``OK`` at s = 32
     - ``modexp_pub`` BITS 2048, seed 27
   * - ``cp_modexp_pub_s48``
     - ``MODEXP_PUB`` with ``OK`` at s = 48
     - ``modexp_pub`` BITS 3072, seed 28
   * - ``cp_modexp_pub_s63``
     - ``MODEXP_PUB`` with ``OK`` at s = 63
     - ``modexp_pub`` BITS 4000, seed 29
   * - ``cp_modexp_pub_s64``
     - ``MODEXP_PUB`` with ``OK`` at s = 64
     - ``modexp_pub`` BITS 4096, seed 30
   * - ``cp_modinv_s1``
     - ``MODINV`` with ``OK`` at s = 1
     - ``modinv`` BITS 61, seed 31
   * - ``cp_modinv_s2``
     - ``MODINV`` with ``OK`` at s = 2
     - ``modinv`` BITS 128, seed 32
   * - ``cp_modinv_s3``
     - ``MODINV`` with ``OK`` at s = 3
     - ``modinv`` BITS 190, seed 33
   * - ``cp_modinv_s5``
     - ``MODINV`` with ``OK`` at s = 5
     - ``modinv`` BITS 300, seed 34
   * - ``cp_modinv_s16``
     - ``MODINV`` with ``OK`` at s = 16
     - ``modinv`` BITS 1000, seed 35
   * - ``cp_modinv_s24``
     - ``MODINV`` with ``OK`` at s = 24
     - ``modinv`` BITS 1500, seed 36
   * - ``cp_modinv_s32``
     - ``MODINV`` with ``OK`` at s = 32
     - ``modinv`` BITS 2048, seed 37
   * - ``cp_modinv_s48``
     - ``MODINV`` with ``OK`` at s = 48
     - ``modinv`` BITS 3072, seed 38
   * - ``cp_modinv_s63``
     - ``MODINV`` with ``OK`` at s = 63
     - ``modinv`` BITS 4000, seed 39
   * - ``cp_modinv_s64``
     - ``MODINV`` with ``OK`` at s = 64
     - ``modinv`` BITS 4096, seed 40

Secret jobs and keys
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 44 24

   * - Name
     - Samples
     - Hit by
   * - ``cp_rsa_blind_verify``
     - ``RSA_CRT_PRIV`` with ``BLIND``, ``VERIFY`` and ``OK``
     - ``slot_reject`` seed 67
   * - ``cp_sec_slot_blind``
     - ``MODEXP_SEC`` with ``SLOT_EXP``, ``BLIND`` and ``OK``
     - ``slot_reject`` seed 67
   * - ``cp_key_load_rsa``
     - ``KEY_LOAD`` of an RSA key with ``OK``
     - ``key_load`` seed 61
   * - ``cp_key_load_exp``
     - ``KEY_LOAD`` of an EXP key with ``OK``
     - ``key_load`` seed 61
   * - ``cp_key_load_aborted``
     - ``KEY_LOAD`` ended by ``ABORTED``
     - ``key_load`` seed 61
   * - ``cp_zeroize_all``
     - ``ZEROIZE`` with ``ALL`` and ``OK``
     - ``corner`` seed 41
   * - ``cp_zeroize_aborted``
     - ``ZEROIZE`` ended by ``ABORTED``
     - ``zeroize`` seed 68
   * - ``cp_trng_starve_rsa_blind``
     - TRNG wait of 256 cycles in an ``RSA_CRT_PRIV`` job with ``BLIND``
     - ``trng`` seed 240
   * - ``cp_trng_starve_sec_blind``
     - TRNG wait of 256 cycles in a ``MODEXP_SEC`` job with ``BLIND``
     - ``trng`` seed 240

DMA
~~~

.. list-table::
   :header-rows: 1
   :widths: 32 44 24

   * - Name
     - Samples
     - Hit by
   * - ``cp_offsets_all_a``
     - Byte offsets 0 to 15 of A seen on jobs with ``OK``
     - ``dma`` seed 42
   * - ``cp_offsets_all_b``
     - Byte offsets 0 to 15 of B seen on jobs with ``OK``
     - ``dma`` seed 42
   * - ``cp_offsets_all_n``
     - Byte offsets 0 to 15 of N seen on jobs with ``OK``
     - ``dma`` seed 42
   * - ``cp_offsets_all_out``
     - Byte offsets 0 to 15 of the output seen on jobs with ``OK``
     - ``dma`` seed 42
   * - ``cp_operand_length_one``
     - Operand of 1 byte on a job with ``OK``
     - ``modexp_pub`` BITS 61, seed 21
   * - ``cp_operand_length_512``
     - Operand of 512 bytes on a job with ``OK``
     - ``modmul`` BITS 4096, seed 20
   * - ``cp_operand_length_zero``
     - Operand of 0 bytes on a job with ``OK``
     - ``corner`` seed 41
   * - ``cp_operand_4k_crossing``
     - Operand across a 4 KiB boundary on a job with ``OK``
     - ``modmul`` BITS 2048, seed 17
   * - ``cp_output_4k_crossing``
     - Output across a 4 KiB boundary on a job with ``OK``
     - ``modmul`` BITS 4000, seed 19
   * - ``cp_bus_error_fetch_slverr``
     - ``BUS_ERROR`` from ``SLVERR`` on the descriptor fetch
     - ``dma`` seed 42
   * - ``cp_bus_error_fetch_decerr``
     - ``BUS_ERROR`` from ``DECERR`` on the descriptor fetch
     - ``dma`` seed 42
   * - ``cp_bus_error_load_slverr``
     - ``BUS_ERROR`` from ``SLVERR`` on an operand load
     - ``dma`` seed 42
   * - ``cp_bus_error_load_decerr``
     - ``BUS_ERROR`` from ``DECERR`` on an operand load
     - ``dma`` seed 42
   * - ``cp_bus_error_store_slverr``
     - ``BUS_ERROR`` from ``SLVERR`` on the result store
     - ``dma`` seed 42
   * - ``cp_bus_error_store_decerr``
     - ``BUS_ERROR`` from ``DECERR`` on the result store
     - ``dma`` seed 42
   * - ``cp_record_write_error``
     - Error response to a record write
     - ``dma`` seed 42

Abort
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 44 24

   * - Name
     - Samples
     - Hit by
   * - ``cp_abort_idle_ring``
     - ``ABORT`` of a ring without work or a running job
     - ``abort`` seed 43
   * - ``cp_abort_reads_8``
     - ``ABORT`` of the running job with eight reads in flight
     - ``abort`` seed 43
   * - ``cp_abort_store``
     - ``ABORT`` of the running job during its result store
     - ``abort`` seed 43
   * - ``cp_abort_commit_before``
     - ``ABORT`` after the result store ended and before the record ``AWVALID``, ``ABORTED`` record
     - ``abort`` seed 43
   * - ``cp_abort_commit_at``
     - ``ABORT`` access phase in the cycle the record ``AWVALID`` first rises
     - ``abort`` seed 43
   * - ``cp_abort_commit_after``
     - ``ABORT`` after the record ``AWVALID`` rose, before its response
     - ``abort`` seed 43
   * - ``cp_abort_four_rings_busy``
     - ``ABORT`` while all four rings have work
     - ``cover_busy_abort`` seed 91
   * - ``cp_abort_after_doorbell``
     - ``ABORT`` 2 to 9 cycles after a doorbell on an idle ring
     - ``doorbell_race`` seed 52
   * - ``cp_doorbell_during_abort``
     - Doorbell of a ring whose aborted job has not ended
     - ``abort`` seed 43

Rings
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 44 24

   * - Name
     - Samples
     - Hit by
   * - ``cp_ring_phase0_4``
     - Record with phase 0 on a 4-entry ring
     - ``rings`` seed 44
   * - ``cp_ring_phase0_1024``
     - Record with phase 0 on a 1,024-entry ring
     - ``rings`` seed 44
   * - ``cp_ring_above_4g``
     - Record written above 4 GiB
     - ``rings`` seed 44
   * - ``cp_all_rings_work``
     - All four rings with work at once
     - ``rings`` seed 44
   * - ``cp_disable_during_job``
     - ``ENABLE`` cleared on the ring of the running job
     - ``rings`` seed 44

Reset
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 44 24

   * - Name
     - Samples
     - Hit by
   * - ``cp_reset_reads``
     - Reset with reads in flight, APB setup in the first cycle after it
     - ``reset`` seed 45
   * - ``cp_reset_write``
     - Reset with a write burst open, APB setup in the first cycle after it
     - ``reset`` seed 45
   * - ``cp_reset_key_load``
     - Reset with ``km_req`` high, APB setup in the first cycle after it
     - ``key_load`` seed 61
   * - ``cp_reset_sweep``
     - Reset during the reset sweep, APB setup in the first cycle after it
     - ``reset_ports`` seed 82
   * - ``cp_reset_stopped``
     - Reset in a granted ``Q_STOPPED``, APB setup in the first cycle after it
     - ``reset_ports`` seed 82
   * - ``cp_reset_idle``
     - Reset of an idle block, APB setup in the first cycle after it
     - ``reset`` seed 45

Q-Channel
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 44 24

   * - Name
     - Samples
     - Hit by
   * - ``cp_qch_request_job``
     - ``qreqn`` falls during a job
     - ``qch`` seed 81
   * - ``cp_qch_deny_job``
     - ``qdeny`` rises during a job
     - ``qch`` seed 81
   * - ``cp_qch_deny_sweep``
     - ``qdeny`` rises during the reset sweep
     - ``qch`` seed 81
   * - ``cp_qch_deny_record``
     - ``qdeny`` rises after the record AW, before its response
     - ``qch`` seed 81
   * - ``cp_qch_accept``
     - ``qacceptn`` falls, request granted
     - ``qch`` seed 81
   * - ``cp_qch_doorbell_request``
     - ``PROD`` write access phase in the Q_REQUEST cycle, the cycle before
       the answer
     - ``qch_request_race`` seed 310
   * - ``cp_qch_accept_work``
     - ``qacceptn`` falls with ``qactive`` high and ``psel`` low, a doorbell
       waiting at the grant
     - ``qch_request_race`` seed 310
   * - ``cp_qch_clock_stop_work``
     - ``dut_clk`` stopped for 256 cycles in Q_STOPPED with ``qactive`` high
     - ``qch_clock_stop`` seed 311

Some points of the earlier prose list are not cover properties:

* The W1C of ``DONE`` and ``ERROR`` on each cycle from 3 before to 3 after
  the status event, and the doorbell on each cycle around a ``CONS``
  update. The event cycle lies inside the block, so ``irq_race`` and
  ``doorbell_race`` check these offsets themselves and fail when one is
  missed.
* The secret opcodes at each size of the sized tests. ``MODEXP_SEC`` has no
  test at s = 24 and ``RSA_CRT_PRIV`` runs at its key sizes only, so the
  size points cover ``MODMUL``, ``MODEXP_PUB`` and ``MODINV``.
* ``UNSUPPORTED``, which this build never gives, and ``NOT_INVERTIBLE``
  from an RSA blinding factor, which a working TRNG gives with probability
  below 2^-100. The monitor reports an ``UNSUPPORTED`` record as an error.
  ``blind_zero_words`` forces that ``NOT_INVERTIBLE`` with zero TRNG words
  and checks its record.
* An abort on each cycle around the commit point. The monitor cannot see a
  commit point that an abort prevented, so its points are an abort between
  the end of the store and the record, an abort in the first cycle of the
  record's ``AWVALID`` and an abort after it. ``abort`` sweeps every offset
  from 8 cycles before to 4 after the commit point of a reference run.

``cover_busy_abort`` is the directed test for ``cp_abort_four_rings_busy``,
which ``stress`` seeds 50 and 150 do not reach:

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Test
     - Seed
     - What it checks
   * - ``cover_busy_abort``
     - 91
     - Two 1,024-bit ``MODMUL`` jobs on each of four rings, two secure and
       two non-secure. Once ``STATUS`` shows a running job, its ring is
       aborted, and so is the ring two places on, which has work but no
       running job. The running ring must record ``ABORTED`` at its first
       index and nothing at its second, the waiting ring must record and
       fetch nothing, and both must read ``ENABLE`` clear. The other two
       rings run both jobs. After both rings are enabled again, every
       remaining job must run and match the model.

Register, timing and port details
---------------------------------

These tests close rows of *Ruacana-PKE interface* that no earlier test
checked on its own. Each runs in well under a minute.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Test
     - Seed
     - What it checks
   * - ``reg_fields``
     - 301
     - ``ABORT`` reads 0 without ``PSLVERR``, and writes with bit 0 clear
       leave the ring enabled and running. ``SIZE`` and ``PROD`` writes with
       a bit set outside the field give ``PSLVERR`` and change nothing.
       Reserved bits of the bases, ``IRQ_ENABLE``, ``CTRL``,
       ``IRQ_STATUS``, ``RING_STATUS``, ``CAPS``, ``STATUS`` and
       ``IRQ_SUMMARY`` read 0 after all-ones writes. During a job of ring 2,
       ``STATUS`` reads 0xA from a non-secure access and the ring reads
       ``ACTIVE``, and ``STATUS`` reads 0 afterwards. Last, every ring is
       set up above 4 GiB with a 16-entry size, runs a job and has ``DONE``
       set and enabled, and after a reset of the idle block every ring
       register, ``IRQ_SUMMARY`` and ``irq`` read their reset values.
   * - ``record_cycles``
     - 302
     - The record's ``cycles`` must equal the first cycle of the record's
       ``AWVALID`` less the first cycle of the descriptor's ``ARVALID``,
       plus 4. It runs ``MODMUL``, ``MODEXP_PUB``, ``MODINV``, a decode
       reject and a descriptor fetch with SLVERR, at a fixed 4-cycle memory
       and at random latency with 30 % backpressure. Each descriptor must be
       read once with ``ARLEN`` 3, and each record written once with
       ``AWLEN`` 0.
   * - ``halt_race``
     - 303
     - A ``CTRL`` write that sets ``ENABLE`` is swept from 3 cycles before to
       3 cycles after the cycle in which a record SLVERR halts the ring. The
       ring is disabled once its descriptor has been read, so the write sets
       ``ENABLE``. At or before that cycle the ring must end ``HALTED`` with
       ``ENABLE`` clear, and after it enabled and not halted. The halt cycle
       is found as in ``irq_race``, and every offset must be hit.
   * - ``slot_decode``
     - 304
     - Slots loaded with RSA-576, EXP-128, the prime EXP-128 key and
       RSA-2048, then jobs that pass the slot checks and fail a later row:
       ``SLOT_EXP`` with ``ebits`` 64, 1 and, on the prime slot with
       ``BLIND``, 128 (``BAD_SIZE``), ``ebits`` with a size mismatch
       (``SLOT_MISMATCH`` first), ``len_a`` and ``len_out`` out of range
       (``BAD_SIZE``), an output with bit 40 or 63 set, an A that ends above
       2^40 - 1 and an empty A with bit 45 set (``BAD_ADDRESS``), and size
       before address. Jobs with bad lengths and addresses in B and N, which
       slot jobs do not use, must run. Then ``bits`` below the slot's
       modulus length with the same s: 100 bits on EXP-128 with ``len_out``
       13 and 15, 520 bits on RSA-576 with 65 and 71, and 1,985 bits on
       RSA-2048 with 249 must give ``BAD_SIZE``, and the same jobs with
       ``len_out`` = 8s (16, 72 and 256) must write the model's whole
       result. The model must give the status of the decode table, the
       record must match the model, and every rejected job may read only
       its descriptor and write only its record.
   * - ``blind_zero_words``
     - 305
     - Every TRNG word is 0. ``RSA_CRT_PRIV`` with ``BLIND`` (with and
       without ``VERIFY``) then has r = 0, which has no inverse mod n, so
       the job must end with ``NOT_INVERTIBLE``, after its clear and with no
       output write. Its r_p and r_q are 2^63. ``MODEXP_SEC`` with
       ``BLIND`` on a prime slot has r = 2^63 and must give the model's
       result. Every nonzero word of the prime slot's x and of the RSA
       slot's dp and dq is watched by the work monitor, and none may be
       written into the working half during any of these jobs. Each job must
       show working-half writes to the monitor. Every word taken must be 0,
       and a blinded RSA job with normal words runs afterwards. The TRNG
       model has no knob for chosen words, so the test writes the model's
       offered word and its splitmix64 state every cycle.
   * - ``trng_wait``
     - 306
     - With a starved source: ``ENTROPY_TIMEOUT`` set from 0 to 20 during a
       ``MODEXP_SEC`` wait must not end the wait within 300 cycles, and the
       job must complete ``OK`` when the word comes. Set from 200 to 0 during
       a wait, the job must end with ``ENTROPY_TIMEOUT`` and take no word.
       An abort during a wait of 100 cycles, in a ``MODEXP_SEC`` and in an
       ``RSA_CRT_PRIV`` job with ``BLIND``, must give an ``ABORTED`` record,
       no output write, no word taken, ``trng_ready`` low and ``ENABLE``
       clear.
   * - ``vault_read_data``
     - 307
     - In the first cycle of the record's ``AWVALID`` of a ``KEY_LOAD`` of
       an RSA key and of an EXP key, of a ``KEY_LOAD`` ended by
       ``KEY_FORMAT``, of a ``KEY_LOAD`` over the full RSA slot and of a
       ``ZEROIZE`` of one slot and of all slots, the read data of banks 2
       and 3 must be zero. The load over the full slot must show nonzero
       read data before its record, which shows that the check can see a
       key word, and the new key must then read back from the vault and run
       a job. The banks are read by hierarchical name, so the test fails at
       gate level.
   * - ``qch_psel``
     - 308
     - In a granted Q_STOPPED with no work, ``qactive`` must be high in
       every cycle with ``psel`` high and low again afterwards. A request
       made while back-to-back APB reads keep ``psel`` high must be denied.
       A request after the reads is granted, and a job then runs.
   * - ``qch_doorbell``
     - 309
     - A doorbell on an idle ring is swept from 6 cycles before to 10 cycles
       after the fall of ``qreqn``, with a fixed 4-cycle memory. No AR may be
       presented in a cycle with ``qacceptn`` low. After a granted request
       nothing may be read for 64 cycles and ``qactive`` must be high. After
       the release the job must be fetched once and match the model. The
       sweep must see both answers.

The ``halt_race`` offsets rest on the same assumption as ``irq_race``,
that a register write and the ring's own event reach their flops in the
same way, and ``record_cycles`` reads the first cycle of each valid with
the same 0.4 ns sampling delay as the race monitor, so both ends of the
count are seen alike.

Requests that meet
------------------

Two requests meet where they reach one register, ring, key slot or port
in the same cycle, or where one arrives while the other is still open.
*Ruacana-PKE interface* gives the outcome at such a point, or says that
the order is free. Most points are checked by the race tests above
(``irq_race``, ``doorbell_race``, ``halt_race``, ``qch_request_race``),
by ``abort`` and ``clear_abort`` and by the cover monitor's abort rule.
The tests below add points that had no test. They aim each request from
a reference run at a fixed 4-cycle memory, and where the note allows two outcomes
they accept either, but only whole: a job is fetched once and has one
record, or it waits unfetched with ``CONS`` unchanged.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Test
     - Seed
     - What it checks
   * - ``lock_race``
     - 312
     - A ``SIZE`` write with the other size is swept from 3 cycles before to
       3 cycles after the ``CONS`` update of a job, on a ring disabled once
       the descriptor has been read and on an enabled ring whose record
       write gets SLVERR. Before the update cycle the write must give
       ``PSLVERR`` and leave ``SIZE``, ``PROD`` and ``CONS`` as they were.
       After it the write must be taken, with ``PROD`` and ``CONS`` at 0,
       the phase at 1 and ``ACTIVE`` low. In the update cycle the job is
       still open, so both rings must refuse. Every offset must be hit.
   * - ``abort_meet``
     - 313
     - A 512-bit ``MODMUL`` whose store gets SLVERR is aborted at 20 points
       from 60 cycles before to 3 cycles after the commit point of a
       reference run, with fixed operand offsets so that the commit cycle
       does not move. An abort two or more cycles before it must give
       ``ABORTED`` without bus error fields, an abort in or after it the
       job's own ``BUS_ERROR`` record at the reference cycle, and an abort
       in the cycle before may give either. The sweep must see both. Then a
       ring is disabled during a 1,024-bit ``MODEXP_PUB`` and aborted: one
       ``ABORTED`` record, ``CONS`` past that index only, ``ENABLE`` clear
       and the next descriptor unread until the ring is enabled again.
   * - ``enable_race``
     - 316
     - A ``CTRL`` write that clears ``ENABLE`` is swept from 3 cycles before
       to 8 cycles after the ``CONS`` update of the first of two jobs, and
       written 0 to 6 cycles after a doorbell on an idle ring. Up to the
       update cycle the ring is still busy with the first job, so the
       second must not be fetched. Later the job is either fetched and
       completes with its own record or waits unfetched, and it runs exactly
       once after ``ENABLE`` is set again. Every offset must be hit. On this
       build a write up to one cycle after the update stops the fetch, and
       every write after a doorbell comes too late to stop it.
   * - ``abort_fetch_security``
     - 318, 418
     - One ring runs a 256-bit ``MODMUL`` while a ring of the other
       security has two jobs waiting, at a fixed 4-cycle memory. An
       ``ABORT`` of the waiting ring is aimed from the first job's record
       AW so that its access phase falls from the B handshake of that
       record to 8 cycles after it, one job per offset, with the secure
       ring first and then the non-secure ring first. The race monitor
       gives the B handshake. Up to the cycle after the handshake the first
       job is open, so the abort must only clear ``ENABLE``. Later it may
       also give one ``ABORTED`` record at the waiting ring's index, with or
       without a descriptor read, and a descriptor read before the abort
       must give that record. The record and any descriptor read must
       carry the waiting ring's ``AxPROT``. In every case ``ENABLE`` and
       ``ACTIVE`` are clear, ``CONS``, ``IRQ_STATUS``, ``IRQ_SUMMARY`` and
       ``irq`` follow the outcome, the first job's record is right and the
       next descriptor is not read. Once the ring is enabled again its
       remaining jobs run once each against the model, and a
       ``MODEXP_PUB`` on each ring ends the test. Every offset must be hit,
       and each order must reach an ``ABORTED`` record without a
       descriptor read. On this RTL an abort up to 2 cycles after the
       handshake only clears ``ENABLE``, one 3 to 6 cycles after it gives
       the record without a descriptor read, and one 7 or 8 cycles after it
       gives the record after the read.
   * - ``slot_meet``
     - 314
     - Two secure rings share a key slot. The second ring's job is posted
       only once the first ring's job has been fetched, so it waits and is
       decoded on the slot the first job left: ``ZEROIZE`` then
       ``RSA_CRT_PRIV`` (``SLOT_EMPTY``), ``RSA_CRT_PRIV`` then ``ZEROIZE``,
       ``KEY_LOAD`` then ``RSA_CRT_PRIV``, ``KEY_LOAD`` of an EXP key over
       the RSA key then ``RSA_CRT_PRIV`` (``SLOT_MISMATCH``),
       ``MODEXP_SEC`` then ``KEY_LOAD`` over its slot, a ``KEY_LOAD`` with
       an early ``km_last`` then ``RSA_CRT_PRIV`` (``KEY_FORMAT``, then
       ``SLOT_EMPTY``), and ``ZEROIZE`` with ``ALL`` then ``MODEXP_SEC`` on
       another slot (``SLOT_EMPTY``). The second descriptor must be read
       after the first record, and the vault must hold what the first job
       left. Then an abort of an RSA-576 ``KEY_LOAD`` is swept from 260
       cycles before to 2 cycles after the commit point of a reference
       load. Two or more cycles before it the record must be ``ABORTED``
       and the slot swept and empty, also when every key word had been
       taken. From the commit cycle on the record must be ``OK`` with the
       key in the vault. The sweep must see both, and an ``ABORTED`` load
       after its last word.
   * - ``qch_ring_stopped``
     - 315
     - In a granted Q_STOPPED with the clock running, a doorbell raises
       ``qactive``, and an ``ABORT`` of its ring, which has no running job,
       clears ``ENABLE``, keeps ``PROD`` and ``CONS`` and drops ``qactive``.
       Another ring is set up again with a new size and given work. For 300
       cycles there is no AXI request and no gated clock edge. After the
       release only the enabled ring runs. In a second stop a W1C of
       ``DONE`` drops ``irq``, and setting ``ENABLE`` on the aborted ring
       raises ``qactive`` without a fetch. After the release its job runs
       once and ends ``OK``.
   * - ``qch_end_race``
     - 317
     - A Q-Channel request whose Q_REQUEST cycle is swept from 3 cycles before
       to 3 cycles after the ``CONS`` update of a 64-bit job with fixed operand
       offsets, aimed from the doorbell, with no APB transfer between the
       doorbell and the answer. The job counts as open until that update, so a
       request decided in or before its cycle must be denied and one decided
       later must be accepted, with no AXI valid while ``qacceptn`` is low.
       Q_REQUEST is taken as the cycle before the answer, as in
       ``qch_request_race``, and every offset must be hit.

A point where the note gives no outcome is not tested, because a test
would have to choose one. We list it as a gap:

* How soon ``trng_ready`` falls after an abort ends a TRNG wait. The note
  gives the cycle from which ``km_req`` is low but no bound for the TRNG
  port, so ``trng_wait`` checks ``trng_ready`` only after the ``ABORTED``
  record.

``trng_wait`` is stricter than the note. It writes ``ENTROPY_TIMEOUT``
during a wait and requires the running job to keep its old value, which
this build does, while the note lets such a write apply to that job as
well. A design that applies it would fail the test.

These points have an outcome in the note but no test of their own:

* A ``CTRL`` write that sets ``ENABLE`` while an aborted job drains, before
  its ``ABORTED`` record. In one probe run on this build, which is not in
  the list, the write took effect and the ring's next descriptor ran after
  the record.
* The record's AW after every write response of an ``OK`` store. The
  ring-order checker asserts inside the block that a RECORD command goes to
  a DMA with nothing outstanding (``a_record_alone``), but no test checks
  the order at the AXI port.
* A ``KEY_LOAD`` or ``ZEROIZE`` aborted before its descriptor arrives.
  ``zeroize`` and ``secret_stress`` accept a slot either unchanged or empty
  after an aborted ``ZEROIZE``, and ``secret_stress`` also after an aborted
  ``KEY_LOAD`` that took no word, but no test aims an abort at that point.
* A reset of one edge during a job. ``reset`` resets an idle block with
  one edge, and the shortest reset during a job is two cycles (``reset``,
  ``reset_ports``).
* The first pick after reset with several rings ready, which starts at
  ring 1.
* ``STATUS.BUSY`` in the first and last cycle of a job. ``rings`` reads it
  during a job, and the helpers read it to wait for an idle block.
* The cycle from which ``km_req`` is low after an abort write. ``key_load``
  checks it to within four cycles, not to the cycle.
* ``MODEXP_SEC`` on an EXP slot whose modulus is 1. No key file holds one.
* An ``IRQ_ENABLE`` write in the cycle of a status event. ``irq`` follows
  the OR of both one cycle later, and ``rings`` checks only the masking.
* An abort after the commit point of a job whose record write then fails,
  which leaves the job's own record and the halt. An abort of a halted
  ring or of a ring during the reset sweep, which has no running job and
  only clears ``ENABLE``. The note does not say whether an abort leaves
  ``HALTED`` alone.
* An APB transfer whose access phase spans a reset. ``pready`` is low
  while ``rst_n`` is low, so the transfer completes after the reset.

Design review cases
-------------------

Four findings of the design review were first planned as tests of their
own. They are covered by the tests below instead.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Where it runs
   * - A slot exponent with a nonzero ``ebits``
     - The decode matrix of the host unit bench posts ``MODEXP_SEC`` with
       ``SLOT_EXP`` and ``ebits`` = 1 against every slot kind and expects
       ``BAD_SIZE`` where the slot checks pass. At the top level,
       ``corner`` posts it against an empty slot, ``slot_reject`` posts
       slot exponents with ``ebits`` = 0 only, and ``slot_decode`` posts
       ``ebits`` of 1, 64 and 128 against loaded EXP slots. That a slot exponent
       runs over all s stored words is shown by ``modexp_sec`` on EXP slots
       up to 2,048 bits and by ``modexp_sec_slot`` at 3,072 and 4,096 bits,
       each against the model.
   * - Aborted ``KEY_LOAD`` into a full slot and aborted ``ZEROIZE``
     - ``key_load`` (aborts in mid-stream, each followed by a good load into
       the same slot) and ``zeroize`` (aborted ``ZEROIZE`` of one and of all
       slots, and aborted ``KEY_LOAD`` into full slots).
   * - p and q in either order
     - ``rsa_crt_priv`` rotates over keys with p > q and with p < q at every
       size. The smallest RSA key is 128 bits, so keys as small as p = 11,
       q = 13 are not run.
   * - A doorbell after a granted quiescence request
     - ``qch`` writes a doorbell in Q_STOPPED, sees ``qactive`` rise and the
       job run after the release. ``qch_clock_stop`` also stops the design's
       clock for 600 cycles with jobs on two rings waiting. That ``psel``
       alone makes the block not quiet is checked by the host unit bench
       and at the top level by ``qch_psel``, and that a request without
       ``quiet`` is denied by the power-control unit bench.

The abort of an AW that has not been accepted, with a subordinate that waits
for WVALID, is in ``abort`` and in the DMA unit bench. A ring disabled
during its job, whose new owner cannot change its security or addresses
before ``ACTIVE`` falls, is in ``rings``. The request
during APB transfers, with the clock running, is in ``qch_psel``.

Add/inv command order
---------------------

The sequencer issues an add/inv command only after the previous one has
given ``done``, and its done flag depends on that order. ``a_ai_one_open``
and ``a_ai_loaded_closed`` in ``rpk_expseq_checker`` check it in every
top-level test and in the sequencer's unit bench (see the sequencer note
for the rule). On this build they held in these lines of the test list,
run with ``dv/run_tests.sh`` as ``make test`` runs them: ``doc_example``
(seed 1, whose exponent has two negative digits, so D^-1 runs on the
add/inv unit), ``modmul`` at 61 and 1,000 bits, ``modexp_pub`` at 61 and
1,000 bits, ``modinv`` at 128 and 1,000 bits, ``rsa_crt_priv`` at 128,
1,024 and 2,048 bits (both seeds), whose ``BLIND`` jobs run r^-1 during the
ladders, and ``modexp_sec_blind`` at 256 and 1,024 bits. Because an abort
ends a command without ``done``, they were also run in every line of
``abort``, ``stress``, ``corner``, ``reset``, ``reset_ports``, ``trng``,
``clear_abort``, ``clear_abort_public``, ``clear_bus_error``,
``secret_bus_error`` and ``cover_busy_abort``, where they held as well,
and in ``make -C dv/unit/expseq test`` and ``make -C dv/unit/expseq real``,
whose abort sweeps stop a public job in every cycle and a secret job in
every 29th cycle and every cycle of its final clear. The add/inv unit bench
does not bind this checker.

The rule was run once against a deliberate test bug in a copy of the tree,
never in the product:

.. list-table::
   :header-rows: 1
   :widths: 40 22 38

   * - Deliberate test bug
     - Test
     - Outcome
   * - In the ``MODMUL`` routine, the wait after the first range compare
       (instruction 12) replaced by a copy of the branch that follows it, so
       the second compare is issued while the first runs
     - ``modmul``, 61 bits, seed 11, and ``make -C dv/unit/expseq test``
       with the ``modmul`` cases
     - ``a_ai_loaded_closed`` fails when the second compare is loaded,
       which stops the run. With ``+verilator+error+limit+20``
       ``a_ai_one_open`` fails four cycles later, when that compare is
       accepted in the cycle of the first one's ``done``. With the checker
       of the previous build, which lacks both assertions, the unit bench
       found the bug only through the status of the four B-range cases of
       ``expseq_modmul`` (``OK`` instead of ``OPERAND_RANGE``).

Known issues and gaps
---------------------

* ``corner`` and ``stress`` load no key, so ``RSA_CRT_PRIV`` and
  ``MODEXP_SEC`` with ``SLOT_EXP`` appear there only as decode rejects, and
  a ``KEY_LOAD`` that passes decode is never posted, because it would wait
  for a key stream. Slot jobs and key loads are in the key and secret
  tests.
* ``secret_stress`` takes the order of the jobs from the record writes
  on the port, because *Ruacana-PKE interface* leaves the order between
  rings to the scheduler's timing. It checks each ring's order and that
  jobs do not overlap, but not the round-robin choice itself.
* In ``secret_stress`` an aborted ``KEY_LOAD`` or ``ZEROIZE`` whose
  descriptor was read, but which took no key word, leaves its slots unsure,
  as the interface note allows (see section Key slots). Such a slot is
  predicted empty or unchanged, a later job on it must give the status of
  one of the two, and its record then settles every slot of that abort.
  Until then the vault check accepts a swept slot or the old key.
* ``secret_stress`` changes ``ENTROPY_TIMEOUT`` only between epochs, when no
  job is open, because a write while a job is open may apply to that job or
  only to later ones. It injects no bus errors and uses no key with a wrong
  dp, whose ``BLIND`` result the model cannot predict. The product counts of
  its slot jobs are checked only against the ladder bound.
* The secret exponentiation and RSA tests have their own gaps, listed in
  section Secret exponentiation and RSA tests.
* ``irq_race`` and ``doorbell_race`` cannot see a status bit or ``CONS``
  change inside the block. They watch the AXI and APB ports each cycle, aim
  each write from the record's AW handshake and find the event cycle from
  the first cycle ``irq`` is high after a reference run, less the delay
  from a W1C access phase to ``irq`` falling. This holds as long as a W1C
  and a new event reach ``irq`` through the same path.
* An ``ABORT`` that ends two to five cycles after the ``PROD`` access phase
  on an idle ring gets an ``ABORTED`` record and a ``CONS`` step with no
  descriptor fetch on AXI, because the job started when its fetch was
  requested inside the block (*Ruacana-PKE interface*, section Abort).
  ``doorbell_race`` and ``stress`` accept a missing fetch for an
  ``ABORTED`` record on that rule, and the host checker opens a job when
  its fetch is requested.
* ``stress`` checks that an aborted job really stopped only in epochs with
  neither backpressure nor AW waiting for W, where a handshake cycle is also
  the request cycle. Elsewhere an ``ABORTED`` record needs only a record AW
  after the abort. At most one abort is made per epoch. Descriptor fetch
  and record write errors are not injected in ``stress``. ``dma`` injects
  them one at a time and ``error_stress`` under traffic on every ring.
* ``error_stress`` accepts each output byte of a store that met an error
  as either the fill or the result's byte, because the interface note does
  not say whether the store goes on after the first error response. It
  checks no product count of a ``BUS_ERROR`` record, which the note does
  not fix.
* ``error_stress`` leaves a ``DONE`` or ``ERROR`` bit free when its event
  lies within one cycle of the last W1C of that bit, which ``irq_race``
  checks to the cycle. Like the cover monitor, it leaves free the outcome
  of an ``ABORT`` whose access phase lies in the cycle just before the
  commit point. It does not check that an aborted job issues no new read,
  which ``abort`` checks with a fixed memory latency.
* ``error_stress`` runs public opcodes only. Bus errors on secret jobs are
  in ``secret_bus_error`` and ``clear_bus_error``, on loads and stores only.
* ``reset`` resets the memory port together with the block whenever AXI
  traffic is open, because the interface allows a reset of the block alone
  only after a granted Q-Channel request.
* The product counts are checked only where the specification fixes them.
  Cycle counts are checked against the window the testbench saw, not
  against a predicted value.
* The abort sweep lets the outcome go either way within one cycle of the
  commit point, because the testbench sees the end of the ``ABORT`` access
  phase only to within one cycle. The cover monitor checks the outcome of
  every aborted job in every test at the other offsets, from the port
  cycles themselves.

Key slots
---------

The key tests predict from a shadow of the eight slots kept by the key
helpers (see the testbench note), from ``key_decode``, which follows the
decode table of *Ruacana-PKE interface* with the slot checks, and from BN
through DPI-C for the results of slot jobs. The key scoreboard runs in
every test of the list, not only in these.

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - Test
     - Runs in ``make test``
     - What it checks
   * - ``key_load`` BITS 0
     - seeds 61, 161
     - Load errors on RSA-576 and EXP-128 keys, each followed by a good
       ``KEY_LOAD`` into the same slot and a job on it: a short stream, a
       long stream, ``km_last`` missing, ``km_last`` early and on the first
       word, every key of ``keys_bad.txt`` that fails a load check, an even
       EXP modulus, three aborts in mid-stream and a reset in mid-stream.
       After each error the record is ``KEY_FORMAT``, the slot is swept
       (256 zero words) and a job on it gets ``SLOT_EMPTY``. The engine must
       take exactly the stream prefix the rules allow, and ``km_req`` must
       fall within four cycles of the end of the abort write. After the
       reset, a stream is offered through the reset sweep and no word may be
       taken, and the whole vault must read zero. ``km_valid`` gaps are
       random (rate 20 to 100 percent, 5 percent for the abort and reset
       cases).
   * - ``key_load_small``
     - seed 62
     - Every key of the key files up to 1,024 bits, loaded with random
       ``km_valid`` gaps. Each slot must then hold the header and the stream
       in layout order, and a job on it must give the BN result.
   * - ``key_load`` BITS 2048, 3072, 4000, 4096
     - seeds 63 to 66
     - The same for every key of that size. Jobs follow only for RSA up to
       2,048 bits and EXP up to 1,000 bits, because the larger ladders take
       too long for one list line. Larger keys get the vault check alone.
   * - ``slot_reject``
     - seed 67
     - Slot 0 empty, 1 RSA-576, 2 EXP-128, 3 prime EXP-128. Opcodes 0x00,
       0x08, 0xff and 0x01 to 0x07 against each slot, with every
       combination of ``BLIND``, ``VERIFY`` and ``SLOT_EXP`` and with a
       reserved flag bit, at the slot's size and at 200 bits, from a secure
       and a non-secure ring. Each record must carry the first failing
       status of the decode order with zero product counts, and the output
       area of every rejected job must be untouched. A third size, 100 bits
       (520 for the RSA slot), has the slot's s but a ``len_out`` of
       ceil(bits/8) below 8s, so its slot jobs must give ``BAD_SIZE``. ``KEY_LOAD`` and
       ``ZEROIZE`` jobs that would pass decode are left out, because they
       would change the slots. Of the jobs that pass decode, one in four
       (chosen by the seed) is run, and its result is checked. Ten
       ``KEY_LOAD`` descriptors with ``bits`` out of range (RSA below 128,
       either type above 4,096 or at 0) must give ``BAD_SIZE``.
   * - ``key_scoreboard``
     - seed 69
     - Self-test of the key scoreboard on ``MODMUL`` jobs whose result
       carries a planted key word, in big-endian and little-endian order,
       inside one beat and across two beats. Each must be reported, a word
       with 4 set bits must not, and a planted half on ``PRDATA`` must be
       reported for both halves. For the work monitor, a watched word that
       only a ``MODMUL`` result holds must be reported when the result is
       written into the working half, and one that operand A also holds in
       memory must be excused. The test takes the reports it planted out of
       the error count.
   * - ``zeroize``
     - seeds 68, 168
     - Eight loaded slots. ``ZEROIZE`` of one slot sweeps it and leaves the
       other seven as loaded, a job on it gets ``SLOT_EMPTY``, and a job on
       its neighbour still runs. A non-secure ``ZEROIZE`` gets
       ``PRIVILEGE`` and changes nothing. ``ZEROIZE`` with ``ALL`` sweeps the
       whole vault. Four aborted ``ZEROIZE`` jobs (one slot and all slots,
       20 to 600 cycles after the doorbell) and two aborted ``KEY_LOAD``
       jobs into full slots follow.

Choices where the interface note is silent:

* After a load check fails on a value (an even p, for example) the engine
  may stop taking words at once or later. The tests require only that it
  takes a prefix of the stream, no more words than the stream shape
  allows, and at least the offending word.
* Words of a slot beyond the layout of a newly loaded key are not required
  to be zero, and are not checked.
* ``ZEROIZE`` runs no product, so its record must carry zero counts.

The interface note lets an aborted ``KEY_LOAD`` or ``ZEROIZE`` leave its
slot either unchanged or empty. After an aborted ``ZEROIZE`` each slot it
names must be either swept and empty or untouched and full, and a job on it
must agree. A partly swept slot fails. The tests abort a ``KEY_LOAD`` only
after at least one word was taken, when ``km_req`` has risen, so its slot
must be swept and empty.

Known issues and gaps of the key tests:

* The key scoreboard reports an output that legitimately repeats a word of
  a public modulus (RSA on m = n - 1) as a leak, unless the test exempts
  that word.
* ``slot_reject`` runs a quarter of the jobs that pass decode.
* The work monitor watches the EXP exponent, dp and dq of every key loaded
  through the key helpers, but in every test other than
  ``blind_zero_words`` only words with 16 to 48 set bits. p, q and qinv are
  not watched, because a Montgomery product of a message that is a
  multiple of p is p itself, and such derived values may be kept in the
  working half. n and e are public. A watched word is matched by value, so
  a word that a test also placed in memory is excused, and the top word of
  an operand shorter than a whole word, which has no eight bytes in
  memory, is not. The monitor is not built at gate level.
* The bad keys with a wrong dp are not used here. They pass the load
  checks, and their ``RSA_CRT_PRIV`` results need a prediction from the
  CRT fields rather than from d.

Key firewall proofs
-------------------

The key firewall has three walls: the scratchpad gives the DMA no path into
the vault, the host starts no slot job, ``KEY_LOAD`` or vault sweep for a
non-secure ring, and the sequencer moves vault words only into the
arithmetic units' own buffers. We prove each wall with SymbiYosys. Every
proof is a ``fw_*.sby`` file in ``dv/formal`` next to its property wrapper,
and its ``[files]`` paths are relative to that folder, so ``sby -f`` must
run there. Properties are immediate assertions read through ``read_slang``.
Every proof of a clocked unit starts in reset and leaves ``rst_n`` free
afterwards.

.. list-table::
   :header-rows: 1
   :widths: 14 46 14 12 14

   * - Proof
     - Property
     - Engine
     - Kind
     - Wall time
   * - ``fw_spad_miter``
     - Two scratchpads that differ only in ``km_data`` give equal DMA
       grants, read valids and read data, equal sweep outputs, equal
       sequencer grants and returns outside the vault, and equal inputs on
       every cycle of banks 0 and 1.
     - smtbmc yices
     - complete, k = 4
     - 25 s
   * - ``fw_spad_declass``
     - With key words that agree in bit 0 and in bit length, every output of
       the two scratchpads is equal except the data of sequencer reads from
       the vault.
     - smtbmc yices
     - complete, k = 4
     - 34 s
   * - ``fw_spad_reach``
     - A granted key write lands in bank 2 or 3 at its own row, the key port
       never takes bank 0 or 1, the DMA never enables bank 2 or 3, and a DMA
       grant is an access of its own bank and row. Banks 0 and 1 are
       written only with sweep zeros, sequencer words and DMA words, banks 2
       and 3 only with sweep zeros and key words.
     - smtbmc yices
     - complete, k = 2
     - 7 s
   * - ``fw_decode``
     - A ``KEY_LOAD``, ``ZEROIZE``, ``RSA_CRT_PRIV`` or ``MODEXP_SEC`` with
       ``SLOT_EXP`` from a non-secure ring never decodes as ``OK``, and the
       job presented with the verdict is the checked descriptor.
     - smtbmc yices
     - complete, k = 5
     - 6 s
   * - ``fw_host``
     - With a free APB, DMA, sequencer and scratchpad side, ``rpk_host``
       never pulses ``job.start`` for a slot job, ``key.start``, or a
       ``SWEEP_SLOT`` or ``SWEEP_ALL`` request while its job comes from a
       non-secure ring.
     - abc pdr
     - complete
     - 25 s
   * - ``fw_rom``
     - At every opcode and instruction address, a move from the vault has an
       operand-file or add/inv destination, only moves, digit loops and
       ladders read the vault, and no instruction writes it.
     - smtbmc yices
     - exhaustive, combinational
     - 135 s
   * - ``fw_mover``
     - During a transfer from the vault the mover requests no scratchpad
       write, and no word that entered its FIFO from a vault read is ever
       written to the scratchpad.
     - smtbmc yices
     - complete, k = 8
     - 5 s

The wall times are of one ``sby -f`` run each in ``dv/formal``,
elaboration included, on an 8-core machine shared with other jobs. Most of the time of ``fw_rom`` is the elaboration of the routine table
by ``read_slang``, and its solver takes a few seconds.

Each property is also written as concurrent SVA in
``dv/checkers/rpk_firewall_checker.sv``, with one checker module per bound
unit. The checkers run in every top-level test and in the scratchpad and
host unit testbenches.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Checker
     - Bound into
     - Assertions
   * - ``rpk_firewall_spad_checker``
     - ``rpk_spad``
     - ``key_never_work``, ``key_write_lands``, ``dma_never_vault``,
       ``dma_lands``, ``dma_return_work``, ``work_write_source``,
       ``vault_write_source``
   * - ``rpk_firewall_decode_checker``
     - ``rpk_host_decode``
     - ``privilege_denied``
   * - ``rpk_firewall_sched_checker``
     - ``rpk_host_sched``
     - ``slot_job_secure``, ``key_load_secure``, ``vault_sweep_secure``
   * - ``rpk_firewall_expseq_checker``
     - ``rpk_expseq``
     - ``vault_move_to_unit``, ``vault_never_destination``,
       ``mover_start_idle``
   * - ``rpk_firewall_mover_checker``
     - ``rpk_expseq_mover``
     - ``no_spad_write_in_vault_transfer``, ``no_vault_word_to_spad``

The two-copy proofs cannot be a single-instance assertion. Their SVA
counterparts are ``work_write_source``, which leaves no path from the key
port into a working bank, and ``dma_return_work``, which ties every DMA read
return to the working bank that was read.

Scratchpad two-copy proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~

``rpk_fw_spad_miter`` instantiates ``rpk_spad`` twice on shared inputs and
gives each copy its own ``km_data``. The bank models are cut to two rows
each with ``defparam`` on the ``Depth`` parameter of ``rpk_ram_sp``, so the
bank address folds onto its bit 0. Note that this leaves nothing out for
the working half. The proof shows that banks 0 and 1 receive equal
``ce``, ``we``, full 10-bit addresses and write data in both copies on
every cycle, and a RAM of any depth fed equal inputs holds equal words.
The induction is helped by three proven invariants: equal sweep state in
both copies, ``boot_done`` or a running reset sweep, and equal working rows
once the reset sweep has passed them.

The host rules of the scratchpad note are assumed: ``sweep.req`` only while
``sweep.busy`` is low and ``key.start`` only while ``key.busy`` is low. The
sequencer and DMA ports are free, including sequencer writes into the
vault.

``fw_spad_miter`` leaves out the key-port outputs (``km_req``,
``km_ready``, ``key.busy``, ``key.done``, ``key.ok``, ``key.ebits``) and
the sequencer's grants and returns on vault addresses. These depend on the
key words by design, because a load stops on an even word 0 or a zero top
word, reports the bit length of e, and its vault writes outrank the
sequencer. ``fw_spad_declass`` closes this. It assumes that the two key
streams agree in bit 0 and in the bit length of every word, which is
exactly what the load checks and the header read, and then proves every
output equal except the data of sequencer reads from the vault. A run of
the same wrapper without that assumption, on a copy whose reset sweep was
shortened, fails in six cycles, so the assumption is needed and not vacuous.

The APB side has no port into the scratchpad. ``rpk_top`` connects
``dma_port`` to the DMA, ``seq_port`` to the sequencer and ``sweep`` and
``key`` to the host, which was read, not proved. The ASAP7 macro branch of
``rpk_ram_sp`` (``RPK_ASAP7``) is not read by any proof.

Host and sequencer proofs
~~~~~~~~~~~~~~~~~~~~~~~~~

``fw_decode`` compares the decode verdict with its own classification of
the descriptor, written from the opcode and flag encodings. Its second
assertion, that the job shown with the verdict is the checked descriptor,
holds only when starts are at least two cycles apart, which is how the
scheduler issues them, and the assertion is waived on a cycle after a
second start. ``fw_host`` proves the same rule at the ports of
``rpk_host``, where ``nonsecure_q`` is the ring's ``SECURE`` bit latched at
the pick. The same flop drives the decode's ``nonsecure`` input and
``AxPROT[1]`` of the job's DMA commands.

``fw_rom`` reads ``rpk_expseq_rom`` at a free opcode and a free 9-bit
address, so all 512 instructions are covered. ``fw_mover`` tracks the
origin of every FIFO word of ``rpk_expseq_mover``. It assumes that a
transfer starts only while the mover is idle, which ``rpk_expseq`` meets by
starting it from ``!mover_busy`` and which ``mover_start_idle`` checks in
simulation. The link between the two, that ``rpk_expseq`` hands the
instruction's endpoint kinds to the mover unchanged, was read and is
checked by ``vault_move_to_unit`` in simulation, not proved. The exponent
readers of the digit loop and the ladder read vault words into their own
registers and have no write request on the scratchpad port.

Each proof was run once against a deliberate test bug in a copy of the
RTL, never in the product:

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Proof
     - Deliberate test bug
     - Outcome
   * - ``fw_spad_miter``
     - bit 8 of the staging register XORed into the DMA read data
     - induction fails
   * - ``fw_spad_reach``
     - DMA write data XORed into the key write data of the vault banks
     - induction fails
   * - ``fw_decode``
     - privilege check on ``RSA_CRT_PRIV`` only, not on ``SLOT_EXP``
     - counterexample, step 4
   * - ``fw_host``
     - privilege check on every ``MODEXP_SEC`` instead of slot jobs
     - counterexample, step 25
   * - ``fw_rom``
     - ``qinv`` moved from the vault into the working half
     - counterexample
   * - ``fw_mover``
     - scratchpad writes allowed in a vault transfer
     - counterexample, step 5

The scratchpad bugs give no counterexample from reset, because the reset
sweep takes 1,024 cycles, beyond the base-case depth. A failed induction
step still fails the proof.
