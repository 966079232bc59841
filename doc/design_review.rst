Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and were given only the requirements and the plan. They worked concrete
cases through it and reported the faults they could show. A second reading
of the plan against the requirements added the cases R14 to R19. Every
finding is listed below with its failing case, its severity, the fix now in
the design or the specification, and the test or run that covers it.

Tests are named as in the test plan (``make sim T=<name>``). A finding whose
part is not in this build has its rule in the specification and its test in
the test plan, and says so.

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
     - The multiplier bench runs the 64 x 1 word plain product to the stream.
       The blinded jobs are not in this build.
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
     - Not in this build (secret path).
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
     - ``corner`` runs e = 5. Clock gating is not in this build.
   * - R8
     - A reset in mid-traffic leaves R beats, W beats and key-stream words
       owed across the reset, and a Q-Channel that leaves reset accepting.
     - high
     - The AXI port resets with its interconnect port, ``km_req`` drops the
       key stream, and ``qacceptn`` resets low.
     - ``reset`` (reset with reads in flight and a half-sent burst, then an
       access on every port in the first cycle after reset). Key manager and
       Q-Channel are not in this build.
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
     - Not in this build. Decode already rejects every slot use with
       ``SLOT_EMPTY`` (``corner``).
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
     - Not in this build (secret path).
   * - R13
     - The target runs at full size do not fit in CI.
     - high
     - Each target is measured at the size it names, and only what it leaves
       open is made small.
     - ``naf_density`` runs 500 random 2,048-bit exponents against a
       one-word modulus in ``make test``.
   * - R14
     - A secure ring posts ``MODEXP_SEC`` on a 2,048-bit EXP slot with a
       declared exponent length of 64 bits. The ladder runs over one word
       of the slot's exponent and returns g^w, so each 64-bit word of the
       hardware-only key can be solved for in about 2^32 steps.
     - high
     - A slot exponent always runs over all s stored words, and a descriptor
       that uses a slot exponent must give ``ebits`` = 0, or it is rejected
       with ``BAD_SIZE``.
     - Not in this build. The rule is in the specification, and the test plan
       lists the case.
   * - R15
     - A ``KEY_LOAD`` into a full slot is aborted after n, e and p were
       written. The slot holds a mix of two keys and is still marked full,
       and a later job without VERIFY returns a wrong signature. An aborted
       ``ZEROIZE`` leaves a partly cleared slot marked full.
     - high
     - The slot is marked empty before the first write of a ``KEY_LOAD`` or
       ``ZEROIZE``, marked full only after every load check passes, and an
       abort finishes the slot's sweep before the ``ABORTED`` record.
     - Not in this build. The rule is in the specification, and the test plan
       lists the case.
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
     - Not in this build (Q-Channel). ``pready`` is already low between
       transfers. The rule is in the specification, and the test plan lists
       the case with a stopped clock.
   * - R19
     - A key with q > p, for example p = 11, q = 13, m_p = 0, m_q = 12.
       Garner's subtraction m_p - m_q wraps and the result is right modulo q
       only, which reveals q through a gcd.
     - high
     - m_q is reduced modulo p with Montgomery products before the
       subtraction.
     - Not in this build. The rule is in the specification, and the test plan
       lists keys with p and q swapped.
