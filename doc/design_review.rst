Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and were given only the requirements and the plan. They worked concrete
cases through it and reported the faults they could show. A second reading
of the plan against the requirements added the cases R14 to R19, and a code
review of the public path added R20 and R21. R22 and R23 were found by the
top-level tests of the secret path and are kept here because they changed a
rule. A code review of the secret path and of power control added R24 to
R29, and the ring proof of ``make formal`` found R30. A review of the
coverage, formal, gate-level and layout work added R31 to R35. A code review
of release 1.0 added R39 to R43. Every finding is listed below with its
failing case, its severity, the fix now in the design or the specification,
and the test or run that covers it.

Tests are named as in the test plan (``make sim T=<name>``).

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - R^2 mod N built by squaring the Montgomery form of 2 is only right
       when s is a power of two. At 3,072 bits (s = 48) every conversion is
       off by a constant, while s = 1, 16 and 32 still pass.
     - high
     - Write s = m*2^j with m odd. Double 2^(64(s-1)) with conditional
       subtraction 64 + m times, then square 6 + j times.
     - ``modmul`` and ``modexp_pub`` at s = 1, 2, 3, 5, 16, 24, 32, 48, 63
       and 64. The add/inv unit bench checks R2 at the same sizes.
   * - R2
     - With plain products limited to 64 result words, r*(p-1) cannot be
       formed at s = 48 or 64, and the 65-word blinded exponent has no home.
     - high
     - The plain mode takes a one-word B at any A length up to 64 words and
       streams results over 64 words to the scratchpad. The blinded exponent
       lives in the working half.
     - The multiplier bench runs the one-word-B plain product at every s and
       the 65-word product to the stream. ``modexp_sec_blind`` runs 3,072 and
       4,096-bit prime slots, and ``rsa_crt_priv`` runs RSA-4096 with
       ``BLIND``.
   * - R3
     - Forming q = t0*n0' on one of the two 64x64 multipliers gives s + 1
       issues per outer iteration, s^2 + s cycles per product.
     - medium
     - Each multiplier has its own low-half quotient multiplier.
     - ``make cycles`` prints the product time at s = 1, 16, 32, 48 and 64
       next to s^2 + 40.
   * - R4
     - B words captured as the stream passes in the same outer iteration
       arrive too late for the quotient chain and stall the last iterations.
     - high
     - B words are captured at least one outer iteration ahead, and the A
       stream runs ahead of the q*N stream by a fixed skew.
     - ``make cycles`` at s = 16.
   * - R5
     - The MSD form of e = 3 has a negative digit, so the s^e check and r^e
       would need inverses the RSA budget does not have.
     - medium
     - Verify and r^e use plain binary digits. The C = m*D check is not used.
     - ``rsa_crt_priv`` with ``VERIFY`` for e = 3 and e = 65537, and a key
       with a wrong dp that must end with ``VERIFY_FAULT`` and no output
       write. ``rsa2048_cycles`` measures the budget.
   * - R6
     - Newton's iteration from x = N converges to +1/N, so every product
       built on it is wrong.
     - medium
     - n0' = -x mod 2^64.
     - ``doc_example``. The add/inv unit bench checks N*n0' = -1 mod 2^64
       for random odd N.
   * - R7
     - With e = 5 (digits +1, 0, +1) a ``mont1`` clock enable that follows
       the digit alone gates the instance while its first result streams out.
     - note
     - An instance is busy until its output pass ends.
     - ``gate_modexp`` runs e = 5 and random exponents with the clock-gate
       monitor, and ``naf_density_part`` checks that ``mont1``'s enable was
       low on every zero digit.
   * - R8
     - A reset in mid-traffic leaves R beats, W beats and key-stream words
       owed across the reset, and a Q-Channel that leaves reset accepting.
     - high
     - The AXI port resets with its interconnect port, ``km_req`` drops the
       key stream, and ``qacceptn`` resets low.
     - ``reset`` (reset with reads in flight and a half-sent burst, then an
       access on every port in the first cycle after reset), ``reset_ports``
       (reset in mid-job, mid-``KEY_LOAD``, mid-sweep and in Q_STOPPED) and
       ``key_load`` (reset in mid-stream).
   * - R9
     - Abort with three accepted AWs of a 33-beat store and only the open
       burst completed leaves two AWs without data.
     - high
     - Zero-strobe W beats for every AW that owes data, then R and B are
       drained before the record.
     - ``abort`` (4,096-bit store under write backpressure, eight reads in
       flight). The DMA bench runs the same cases.
   * - R10
     - A slot of the wrong type or size is read as another key's words.
     - high
     - A slot header with type and s, checked at decode before any key word
       is read.
     - ``slot_reject`` runs every opcode against every slot type and a wrong
       size and checks the status, no AXI write and zero product counts.
   * - R11
     - An abort that arrives after the OK record was issued overwrites it
       or writes a second record at the next index.
     - high
     - The record's AW is the commit point. Before it exactly one
       ``ABORTED`` record, after it normal completion, and with no job only a
       disable.
     - ``abort`` sweeps the abort across the cycles around the record's AW.
   * - R12
     - With BLIND, base 0 and exponent 0 gives 0^(r(p-1)) = 0 instead of 1.
     - medium
     - A zero exponent is detected during the blinding add and 1 is selected
       in constant time.
     - ``modexp_sec_blind`` runs base 0 and 1 against exponent 0 and 1.
   * - R13
     - The target runs at full size do not fit in CI.
     - high
     - Each target is measured at the size it names, and only what it leaves
       open is made small.
     - ``naf_density_part`` runs 500 random 2,048-bit exponents against a
       one-word modulus in four shards of 125 in ``make test``, and
       ``make cycles`` gives the mean over all 500.
   * - R14
     - A secure ring posts ``MODEXP_SEC`` on a 2,048-bit EXP slot with a
       declared exponent length of 64 bits. The ladder runs over one word
       of the slot's exponent and returns g^w, so each 64-bit word of the
       hardware-only key can be solved for in about 2^32 steps.
     - high
     - A slot exponent always runs over all s stored words, and a descriptor
       that uses a slot exponent must give ``ebits`` = 0, or it is rejected
       with ``BAD_SIZE``.
     - The decode matrix of the host unit bench (``ebits`` = 1 on a slot
       exponent against every slot kind). No top-level test posts a nonzero
       ``ebits`` against a loaded EXP slot.
   * - R15
     - A ``KEY_LOAD`` into a full slot is aborted after n, e and p were
       written. The slot holds a mix of two keys and is still marked full,
       and a later job without VERIFY returns a wrong signature. An aborted
       ``ZEROIZE`` leaves a partly cleared slot marked full.
     - high
     - The slot is marked empty before the first write of a ``KEY_LOAD`` or
       ``ZEROIZE``, marked full only after every load check passes, and an
       abort finishes the slot's sweep before the ``ABORTED`` record.
     - ``key_load`` (abort and reset in mid-stream, then a good load into the
       same slot) and ``zeroize`` (abort of a ``ZEROIZE``, read-back of the
       swept words).
   * - R16
     - Abort while a store's AWVALID is high and AWREADY low, with a
       subordinate that waits for WVALID before AWREADY. Only accepted AWs
       get zero-strobe data, so both sides wait for ever.
     - high
     - An AW owes data from the cycle its AWVALID rises. Its W beats are
       driven without waiting for AWREADY.
     - ``abort`` with the memory's AW-waits-for-W mode. The DMA bench runs
       the same case.
   * - R17
     - A non-secure ring is disabled during a long job whose output lies in
       secure memory. Secure firmware then sets the ring secure, and the old
       job's store goes out as a secure transaction.
     - high
     - Base, completion base, size and secure stay locked until the ring is
       disabled and its fetched job's record has its write response
       (``RING_STATUS.ACTIVE``). Each job uses the security and addresses
       captured at fetch.
     - ``rings`` (disable during a job, then check AxPROT and the record
       address, and the locked fields).
   * - R18
     - After a granted quiescence request the SoC stops ``clk``. A doorbell
       written then is lost, because APB and ``qactive`` run on ``clk``.
     - high
     - ``qactive`` includes the raw ``psel``, a request is denied during an
       APB transfer, and ``pready`` stays low between transfers, so an access
       waits for the clock.
     - ``qch`` (a doorbell written in Q_STOPPED raises ``qactive`` and runs
       after the exit). The host unit bench checks that ``psel`` alone
       clears ``quiet``, and the power-control bench that a request without
       ``quiet`` is denied. No test stops ``clk``.
   * - R19
     - A key with q > p, for example p = 11, q = 13, m_p = 0, m_q = 12.
       Garner's subtraction m_p - m_q wraps and the result is right modulo q
       only, which reveals q through a gcd.
     - high
     - m_q is reduced modulo p with Montgomery products before the
       subtraction.
     - ``rsa_crt_priv`` runs keys with p < q and with p > q.
   * - R20
     - A secret job is aborted while the pair or the add/inv unit clears
       its buffers. The clear stops halfway and leaves key-derived words for
       the next job, which may come from a non-secure ring. An abort before
       the sequencer starts leaves the buffers of the previous job.
     - high
     - Both clears run to their end whatever arrives, and the record waits
       for them. Every abort reaches the sequencer, which runs the clear of
       every unit buffer also when no routine runs. The holding registers
       that carried key words are cleared too.
     - ``clear_abort`` and ``clear_abort_public`` with the clear monitor,
       which reads every unit buffer at the record AW of every secret job and
       every ``ABORTED`` record. The pair and add/inv benches abort inside
       their clears.
   * - R21
     - The RSA-2048 figure is read from the record, whose count starts at
       the descriptor fetch request, not at the doorbell.
     - medium
     - The testbench measures from the doorbell's APB write to the record's
       AW handshake, and the interface note gives the span of the record's
       count.
     - ``rsa2048_cycles`` prints both figures, and ``make cycles`` shows
       them.
   * - R22
     - In the CRT halves the low and high halves of the base, and m_q with
       q > p, can exceed p. Used as the streamed A operand of a Montgomery
       product they break the bound T < 2N after an outer iteration.
     - high
     - Such values enter as B, which only has to be below R. A is always
       below the modulus.
     - The multiplier checker asserts T < 2N after every outer iteration in
       every top-level test. ``key_load`` and ``rsa_crt_priv`` run keys whose
       base halves exceed p.
   * - R23
     - ``km_req`` cannot fall in the cycle after an abort write, because the
       abort passes the scheduler before it reaches the key port.
     - note
     - ``km_req`` is low from the fourth cycle after the abort write's
       access phase, and words taken before then are dropped.
     - ``key_load`` (abort in mid-stream).
   * - R24
     - The host's 32-bit cycle counter counts in every cycle, also with no
       job open, so a register of the ungated host toggles in every idle
       cycle. The toggle monitor counts only gated-clock edges and cannot
       see it.
     - medium
     - The counter advances only while a job is open and holds its value
       between jobs, which keeps the record's span (``rsa2048_cycles`` still
       reads 686,669). No other register of the host or of power control
       moves while the block is idle.
     - ``idle_all``, and the host idle monitor in every test, which compares
       every flop of the host and of power control in each idle window.
   * - R25
     - After a secret job the output latches of the working-half SRAM banks
       hold the last word read, which may be derived from a key. The ASAP7
       macro model also returns a row's old contents on a write, so the
       header write of a ``KEY_LOAD`` leaves the slot's previous header on
       the bank 2 output.
     - medium
     - Every sweep of the working half ends with a read of a zero row in
       each working bank, and a vault bank scrubs after a key write as after
       a sequencer read. The behavioral SRAM model returns the old row on a
       write. At the record AW of every secret job the read data of every
       bank is zero.
     - The clear monitor in every secret test. The spad unit bench checks
       the working bank outputs after the reset sweep and a working sweep,
       and the vault outputs after every load.
   * - R26
     - A TRNG word offered in the cycle in which an entropy timeout is
       detected is taken and dropped. A job that took its last needed word
       in that cycle still ends with ``ENTROPY_TIMEOUT``.
     - medium
     - ``trng_ready`` is low from the cycle in which the timeout is detected
       until the job ends. The interface note gives the cycle from which the
       wait is counted and the cycle of the timeout.
     - ``trng``, and the expseq unit bench (``sec_trng_at_timeout`` and
       ``sec_trng_at_timeout_1``, with a check that ``trng_ready`` is low
       after the timeout).
   * - R27
     - The Montgomery pair note still said that both multiplier clocks are
       ``clk`` in the top level until power control is connected, although
       ``rpk_top`` drives them from ``rpk_pwr``.
     - note
     - The unit notes were read against ``rpk_top.sv`` and corrected: the
       multiplier clocks, the power control note's timing limit, the
       testbench note's key helper and clear monitor tables, which had been
       swapped, and the scratchpad note's assumption about a write.
     - None. The notes have no test.
   * - R28
     - Constant time is compared within each shard of ``constant_time``
       only. Two shards whose jobs each agree among themselves but not with
       each other pass ``make test``.
     - medium
     - Each shard prints one line with its opcode, size, job count, cycles
       and product counts, and the last step of the test run compares the
       lines of all shards of one opcode and size. A missing or unreadable
       line fails.
     - ``constant_time`` (``constant_time_all_<op>_<bits>`` in
       ``make test``).
   * - R29
     - ``MODEXP_SEC`` on an EXP slot without ``BLIND`` ran only up to
       2,048 bits, so the vault layout and the exponent length of the two
       largest sizes were never exercised on that path.
     - low
     - Runs at 3,072 and 4,096 bits were added.
     - ``modexp_sec_slot`` at 3,072 and 4,096 bits.
   * - R30
     - An abort that lands in the cycle in which the scheduler sees the last
       sweep of a job end starts a unit clear, but the job moves on to its
       record in the same cycle. The record is written while that clear
       still runs, and the abort stays raised after the record.
     - medium
     - The scheduler leaves the sweep wait only when no abort arrives in
       that cycle, so the record waits for the clear as for any other
       abort.
     - ``formal_ring_prove`` (``make formal``), and the ring-order checker
       in every top-level test.
   * - R31
     - The ring proof shows that no descriptor is duplicated or reordered,
       but a scheduler that never serves a ready ring passes it, and so
       does the ring checker of the simulations.
     - medium
     - A ready ring waits for at most three jobs of other rings and four
       free scheduler cycles, which is proved and asserted in every test.
       Under stated answer bounds of the units, the proof also bounds the
       cycles from FETCH to record. A copy of the scheduler that skips
       ring 2, a deliberate test bug, fails the proof and six top-level
       tests on the new assertions.
     - ``formal_ring_prove`` and ``formal_ring_progress`` (``make
       formal``), and the ring-order checker in every top-level test.
   * - R32
     - No test stopped ``clk`` after a granted Q-Channel request, and no
       test aimed a doorbell at the Q_REQUEST cycle. The interface note did
       not say on which cycle the request is decided or what a doorbell
       meeting it does.
     - low
     - The interface note now decides the request on ``quiet`` in the
       Q_REQUEST cycle, leaves free whether a doorbell written just before
       opens its job first, and says that ``clk`` may stop in Q_STOPPED.
       The testbench gates the block's clock.
     - ``qch_clock_stop`` and ``qch_request_race``.
   * - R33
     - The sequencer's add/inv done flag is only right if no add/inv command
       is issued while another is open. This was read in the routine table
       and not asserted, so a routine-table change could break it silently.
     - medium
     - Two assertions in the sequencer checker. A routine-table copy that
       issues a second compare without waiting, a deliberate test bug,
       fires them in ``modmul`` at 61 bits and in the sequencer bench.
     - The sequencer checker in every top-level test and in
       ``dv/unit/expseq``.
   * - R34
     - The layout boundary rule put the far side's register at a fixed
       150 ps after the clock edge. The scratchpad's macros are clocked
       303 ps after it at BC, so its layout stopped in clock tree synthesis
       with 1,006 input-to-macro endpoints short of hold.
     - high
     - Every unit's port delays are given from one of its own flop clock
       pins (``-reference_pin``), so the far side follows the unit's own
       tree at each corner. The scratchpad's macros stand in columns
       around two channels on a core sized to them, which brought their
       clock within reach of the flops'.
     - ``make pnr`` under the new rule for every unit (synthesis note,
       layout results).
   * - R35
     - Several release figures came from older trees than the RTL they
       describe (``make synth``, ``make gls``, the cycle table and the
       multiplier layouts).
     - low
     - ``make synth``, ``make gls`` and ``make cycles`` were run again on
       this RTL. Layout figures count only under the new boundary rule.
     - ``make synth``, ``make gls``, ``make cycles``, ``make pnr``.
   * - R36
     - A zero TRNG word turned exponent blinding off. With r = 0,
       x + r(N - 1) of a prime EXP slot and dp + r_p(p - 1), dq + r_q(q - 1)
       of an RSA slot copied the slot's exponent into the working half, and
       the job ended OK (``modexp_sec_blind`` at 128 bits, seed 232, with
       every TRNG word 0). Setting bit 63 alone would not do, because
       2^63(N - 1) is a multiple of 2^64 for odd N, so the low word of the
       exponent would stay.
     - high
     - Every exponent blinding factor is the TRNG word with bits 63 and 0
       set, from a mover source of its own (``EP_BLIND``). The base factor
       of ``RSA_CRT_PRIV`` keeps its words as taken, so r = 0 still ends
       with ``NOT_INVERTIBLE``. Cycle counts are unchanged.
     - ``blind_zero_words``, the work monitor in every top-level test, the
       mover checker's ``a_blind_word_odd``, and the blinded-exponent check
       of ``dv/unit/expseq`` with three zero-word cases.
   * - R37
     - A slot keeps only its word count, and decode took ``len_out`` down to
       ceil(bits/8). ``RSA_CRT_PRIV`` with ``bits`` 1985 and ``len_out`` 249
       on a 2,048-bit RSA slot passed decode, wrote only the low 249 bytes
       of the result and ended OK.
     - high
     - A slot job must have ``len_out`` of exactly 8*s, otherwise
       ``BAD_SIZE``. Decode compares ``len_out`` with 8*ceil(bits/64),
       which equals 8*s for every job past the slot checks.
     - ``slot_decode``, ``slot_reject`` and the host unit bench.
   * - R38
     - The interface note defined ``ACTIVE`` by the record's write response
       but kept the job open until ``CONS`` advanced one cycle later, so a
       ``SIZE`` write in that cycle on a disabled ring could be taken or
       refused under the note.
     - low
     - ``ACTIVE`` now falls at the edge at which ``CONS`` advances, which is
       what the design does, so the write is refused.
     - ``lock_race``, which sweeps the write from 3 cycles before to 3
       after that edge on a disabled and on a halted ring.
   * - R39
     - In the ASAP7 build a scratchpad bank is four ``fakeram_256x64``
       macros, and the scrub read reached only the macro that holds row
       1,023. After a ``ZEROIZE``, a failed or aborted ``KEY_LOAD`` with its
       slot sweep, or the working sweep of a secret job, the other three
       macros of a bank kept the last word they read or overwrote, which
       could be a key word, a blinded exponent or a CRT half. The scrub of a
       working bank was also dropped when a port reached the bank first,
       which left the words of the macros that the port did not touch. The
       ASAP7 build of the scratchpad bench on the release 1.0 RTL
       (seed 1) finds words on macros 0 to 2 after the reset sweep, after
       vault read-backs, after ``SWEEP_SLOT`` and after ``SWEEP_WORK``.
     - high
     - ``rpk_ram_sp`` has a ``scrub`` input, with which every macro that
       the cycle's access leaves out reads its last row. A vault bank is
       scrubbed in its first idle cycle after a sequencer read or a key
       write, where that row holds slot words 254 and 255, which stay zero.
       A working bank is scrubbed in the cycle after every sweep of it,
       when every row is zero, together with any port access.
     - The ``RPK_ASAP7`` build of ``dv/unit/spad`` with the gate-level
       ``fakeram_256x64`` model, which reads every macro output of the
       swept banks after every timed sweep (``SWEEP_SLOT`` after every
       failed and aborted load, ``SWEEP_ALL``, ``SWEEP_WORK``) and after
       every read-back. ``make pnr UNIT=rpk_spad`` passes on this RTL.
   * - R40
     - The output FIFO of ``rpk_mont`` carried no assertion, although the
       requirements ask for them on every FIFO. An overrun or a lost word
       showed only as a wrong product.
     - medium
     - ``rpk_mont_fifo_checker`` keeps a queue model and asserts no write
       when full, no read when empty, ``out_valid`` exactly when words are
       held, the count against the model and against writes and reads, the
       order of the words, and an empty FIFO at the unit clear. Deliberate
       test bugs in a copy of the RTL, each failing ``dv/unit/mont`` as its
       first error: a room check of ``<=`` for ``<``, which lets the
       read-ahead write a full FIFO (``a_no_write_full``), and a count that
       ignores reads (``a_valid_not_empty``).
     - The checker in every top-level test, in ``dv/unit/mont`` and in the
       ``make real`` build of ``dv/unit/expseq``.
   * - R41
     - The recoder of ``rpk_expseq`` carried no assertion on its digits, so
       a recoding fault showed only as a wrong result or a wrong product
       count.
     - medium
     - ``rpk_expseq_recoder_checker`` rebuilds the exponent from the words
       the recoder reads and asserts that every digit is -1, 0 or +1, that
       no two adjacent signed digits are nonzero, that the digits so far
       give back the exponent bits so far (with the extra top digit when the
       last carry is set), and that the step count equals the digit count.
       Deliberate test bugs in a copy, each failing ``expseq_modexp_pub`` of
       ``dv/unit/expseq``: the term carry AND next bit dropped from the
       carry (adjacent nonzero digits at positions 6 and 7, stall 0), the
       sign taken from the inverted next bit (digits 0 to 1 do not give
       back the exponent, stall 0) and a digit that leaves on
       ``step_valid`` without ``step_take`` (``a_stepless_last``, stall 20).
       The first also fails ``modexp_pub`` at 128 bits, seed 22.
     - The checker in every top-level test and in ``dv/unit/expseq``.
   * - R42
     - The ladder carried no assertion on its bit order, its B sources or
       its step count. Equal counts were checked only per case group in the
       sequencer bench with nothing withheld and by the ``constant_time``
       test.
     - high
     - ``rpk_expseq_ladder_checker`` rebuilds the exponent from the words
       the ladder reads and asserts that bits are consumed from the top
       over exactly the run length, that both instances take B from P on a
       0 and from Q on a 1 and that nothing else in a step changes within a
       run, and that every job of one opcode, size and flag set issues the
       same steps and products. Deliberate test bugs in a copy, each
       failing ``expseq_modexp_sec`` of ``dv/unit/expseq``: mont1 taking B
       from P on every bit (B sources 1 and 0 for bit 1) and a top word one
       bit short (step 35 took 0 where exponent bit 64 is 1). The first
       also fails ``modexp_sec`` at 128 bits, seed 214.
     - The checker in every top-level test and in ``dv/unit/expseq``.
   * - R43
     - ``rpk_expseq.sv`` held 649 lines of logic, past the split guide of
       about 600, and ``rpk_addinv`` named its flops without the ``_q``
       suffix.
     - low
     - The step, size and address builders and the vault field bases moved
       into ``rpk_expseq_build``, which leaves 575 lines of logic in
       ``rpk_expseq.sv``. The flops of ``rpk_addinv``, ``rpk_addinv_dp`` and
       ``rpk_addinv_newton`` take the ``_q`` suffix. Neither change alters
       function.
     - ``dv/run_equiv.sh expseq`` and ``dv/run_equiv.sh addinv`` with
       revision 7e997f2 prove both units equivalent to release 1.0 with eqy
       (1,499 and 1,921 partitions), and both fail on a one-line change in
       a copy.

Elliptic-curve engine
---------------------

The plan of the elliptic-curve engine was reviewed the same way before its
RTL was written, and E1 to E5 are the faults that review showed. E6 to E8
were found by the block's unit checkers and top-level tests while it was
integrated, and are kept here because they changed a rule or the design.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A fault that zeroes R0 in mid-ladder keeps it (0:0:0) through both
       complete formulas, so Z = 0 gave ``POINT_INFINITY``, and a
       ``VERIFY`` after the conversion to affine never looked at it.
       Running ``VERIFY`` on an identity result instead failed correct jobs
       (k = n gives the affine (0, 0), which is off the curve).
     - high
     - ``VERIFY`` runs on the projective R0 and R1 before the identity
       decision: the homogeneous curve equation of each, no all-zero point
       (Z = 0 only with X = 0 and Y nonzero on the NIST curves, Z nonzero on
       Ed25519), and R0 + P = R1 by cross-multiplied coordinates.
       ``POINT_INFINITY`` is decided only after it has passed.
     - ``ecc_verify_fault`` on every curve: the results of ``mont0`` (which
       writes R0) and then of ``mont1`` (which writes R1) are forced to zero
       for longer than a ladder step in mid-ladder, and both jobs must end
       ``VERIFY_FAULT`` with nothing stored. ``ecc_corner_e1``: k = 0 and
       k = n with ``VERIFY`` end ``POINT_INFINITY`` on every curve.
   * - E2
     - ``rpk_mont`` takes its stream words in fixed slots and has no stall,
       so a multiplier read that lost an arbitration got a wrong word, and
       stalling the output pass instead would have put P-256 and P-384 over
       their budgets.
     - high
     - The register file is 256 words of flops with a read port for each
       multiplier and the ALU and a write enable per word, so no access ever
       waits. ``out_ready`` of both instances is tied high, and a read of a
       word written in the same cycle takes it through a bypass.
     - ``rpk_ecc_rf_checker`` (no two writes to one word in a cycle, every
       unit read against a shadow copy) and ``rpk_ecc_mul_checker`` (no
       stream read of a word an output pass has not yet written) in every
       top-level test and in ``dv/unit/ecc_mul``. ``make cycles``
       (``ecc_cycles``) gives the P-256 and P-384 budgets.
   * - E3
     - In the cited complete addition a product still streams t4 while the
       ALU writes t4 again a few cycles later, so t3 and every sum after it
       came out wrong. The inversion had the same hazard between its
       squaring and its multiply.
     - medium
     - The scoreboard holds an instruction until no earlier instruction
       still reads or writes its destination. The two products of an
       inversion step are issued as a pair in one cycle, and the squaring
       alternates between two registers.
     - ``a_product_hazard`` and ``a_alu_hazard`` of ``rpk_ecc_seq_checker``
       rebuild the rule from the unit ports in every top-level test and in
       ``dv/unit/ecc_seq``. ``ecc_basic``, ``ecc_random`` and the
       ``ecc_corner_*`` tests run ``EC_ADD`` and ``EC_MUL`` on every curve
       against the model.
   * - E4
     - With n and h held apart, ``BLIND`` on Ed25519 multiplied by
       k + r*l, which changes the result for points outside the prime-order
       subgroup (the order-2 point (0, p - 1) with k = 1 gave the identity),
       and the ALU had no plain add.
     - medium
     - The curve table holds the whole group order h*n as one constant. The
       blinding product is r*(h*n) on one multiplier in plain mode, and
       ``ALU_ADDC`` adds k over s + 1 words with the carry in word s + 1.
     - ``ecc_corner_e4``: ``EC_MUL`` with ``BLIND`` on the Ed25519 points of
       order 2, 4 and 8 with k = 1, 2 and 3, against the model and against
       the same job without ``BLIND``. The scalar scoreboard checks every
       AXI beat and record for k and k'.
   * - E5
     - A reset drops the job without a record, so no clear ran, and the
       register file and the multipliers' T stores, which are not reset,
       kept k, k', R0 and R1 until the next job.
     - low
     - Every reset starts the sequencer's clear, the host fetches no
       descriptor before it ends (``sweep.boot_done``), and the block is not
       quiet meanwhile, so a Q-Channel request is denied.
     - ``ecc_reset``: a reset in mid-ladder, then every register-file word,
       the read registers and both T and T-N stores read zero when the clear
       has ended, and an access on every port in the first cycle after
       reset.
   * - E6
     - The sequencer left reset in its clear state, so its clear pulse was
       high during reset, while the units' ``clearing`` flags were held low
       by reset. The units took the clear only at their first clock after
       reset, which the ALU and register-file checkers report as a clear
       that did not follow its pulse (every top-level test at 51 ns).
     - low
     - The sequencer leaves reset in a boot state and pulses the clear one
       cycle later, so no unit sees it while in reset.
     - ``a_clear_low_in_reset`` of ``rpk_ecc_alu_checker`` and
       ``clear_low_in_reset`` of ``rpk_ecc_rf_checker`` in every top-level
       test.
   * - E7
     - An identity result skipped its two export products, so a
       ``POINT_INFINITY`` job ran one product fewer on each multiplier, and
       its record came 97 cycles earlier than a finite job's on P-256 and
       Ed25519 and 125 on P-384, of which the skipped store accounts for 38
       and 42 (``ecc_err_infinity_time`` at a fixed 20-cycle latency).
     - medium
     - The export products run before the identity decision. The interface
       note states that such a record comes earlier than an ``OK`` record by
       the same number of cycles in every such job of one curve and flag set.
     - ``ecc_err_infinity_time`` on every curve: the same product counts as
       a finite job of its kind, and every identity job shorter by the same
       number of cycles.
   * - E8
     - An abort that arrived while the host's work sweep ran the
       sequencer's clear was ignored by that clear. The sequencer went idle
       without a ``done`` while the host held the abort and waited for one,
       and only then ran a second clear (``ecc_err_abort``, job
       ``abort_in_clear``, ``m_job_idle`` of the ring-order checker).
     - medium
     - An abort seen during any clear makes that clear end with ``done``
       and ``ABORTED``. The clear still runs to its end.
     - ``ecc_err_abort`` on every curve, with the ring-order checker in
       every top-level test.
