Exponent sequencer
==================

``rpk_expseq`` runs one micro-programmed routine per job. A routine is a
short list of instructions in a constant table (``rpk_expseq_rom``). The
engine steps through it, driving the scratchpad port, the Montgomery pair,
the add/inv unit and their buffer ports. Three helpers sit beside the
engine:

- the mover, which copies words between any two endpoints,
- the recoder, which turns the exponent into signed digits on the fly,
- the operand checks, which look at the modulus as the mover copies it.

Every unit command is issued through a registered valid/ready pair, and
the engine waits on the unit's own completion signals, so no routine depends
on the latency of the pair or the add/inv unit.

Ports
-----

=================  ===========  =============================================
Port               Direction    Use
=================  ===========  =============================================
``job``            seq          start, abort, done, status, product counts
``spad``           requester    working half and key vault, 12-bit address
``pair``           seq          steps, product stream, abort, clear
``pair_buf``       requester    operand-file regions, N and n0'
``addinv``         seq          commands, done and flag, abort
``addinv_buf``     requester    add/inv buffers and n0'
``trng_*``         in/out       not used in this build, ``trng_ready`` is low
=================  ===========  =============================================

Instruction set
---------------

An instruction is one ``instr_t`` (``rpk_expseq_pkg``). The table is
written with small constructor functions, one row per instruction, with the
program counter as the row key.

=================  ==========================================================
Instruction        Action
=================  ==========================================================
``MOVE``           Copy s, ewords or one word from one endpoint to another,
                   and wait until the last word is written. The check bit
                   lets the operand checks see the words.
``STEP``           Issue one pair step with symbolic regions. With the
                   repeat bit the step is issued 6 + j times (s = m 2^j).
``MSD``            Issue one step per exponent digit until the recoder ends.
``AI``             Issue an add/inv command with s words.
``AI_WAIT``        Wait for the add/inv done and keep its flag.
``PAIR_WAIT``      Wait until every issued product is written and the pair
                   is idle.
``BRANCH``         Jump on a condition (always, even modulus, bad length,
                   add/inv flag, no negative digit).
``DONE``           Wait until every unit is quiet, then end the job with a
                   status.
=================  ==========================================================

Mover endpoints are a working-half word address (``EP_SPAD``), a pair
buffer select (``EP_PAIR``), an add/inv buffer select (``EP_AI``) and the
plain-product stream (``EP_STREAM``, source only). Reads and writes of one
transfer overlap. A read is issued only while the four-word skid FIFO has
room for it and for every word still in flight, so the mover keeps one word
per cycle at the fixed read latency and simply stalls when the destination
withholds ``gnt``. When source and destination share a port, the write wins.
The mover never writes the key vault, because every scratchpad endpoint is a
working-half address.

Operand regions
---------------

==========  ======  ===========================================
Region      Name    Contents
==========  ======  ===========================================
0           RegR2   R^2 mod N
1           RegS    base, then its squares
2           RegC    positive accumulator, C
3           RegD    negative accumulator, D
==========  ======  ===========================================

Routines
--------

Every routine starts with the operand checks. The modulus is copied into
the pair's N buffer (and the add/inv N buffer), and the checks look at word
0 and word s-1 as they pass. The branches then run in this order, so the
first failing check gives the status:

#. N even gives ``ST_EVEN_MODULUS``.
#. The top word of N is not exactly ``bits`` long, meaning a bit above bit
   (bits-1) mod 64 is set or that bit is clear, gives ``ST_MODULUS_LENGTH``.
#. A base or operand at least N gives ``ST_OPERAND_RANGE`` (``AI_CMP``
   against the add/inv N buffer).

No product runs and WorkOut is not written before these checks pass.

R^2 mod N comes from ``AI_R2`` (2^m R mod N with s = m 2^j), moved into
RegR2 and squared 6 + j times on mont0. n0' comes from ``AI_N0`` and is
moved into the pair's n0' register.

MODMUL
~~~~~~

a and b are copied to RegS and RegC while ``AI_R2`` runs. Two products on
mont0 give aR = a R^2 R^-1 and then ab mod N, which is moved to WorkOut.

MODINV
~~~~~~

This routine uses the add/inv unit only. a is checked against N and
inverted with ``AI_INV``. A set flag ends the job with ``ST_NOT_INVERTIBLE``
and nothing is written to WorkOut.

MODEXP_PUB
~~~~~~~~~~

We compute S = base R, C = D = R mod N on mont0, then run the ``MSD``
instruction over digit positions 0 to ebits-1, plus position ebits when the
recoding carry is still set. Each digit step squares S on mont0 (A = P = S,
B = P, dst = S). On +1 mont1 multiplies C by the old S (A = Q = C, B = P),
and on -1 it multiplies D by the old S. On a zero digit mont1 is not
started. The squaring after the last digit is dropped, and a step with
neither product is not issued.

At the end:

- With no negative digit, the result is C*1 on mont0.
- Otherwise d = D*1 leaves Montgomery form, is moved to the add/inv unit and
  inverted, and the result is the Montgomery product of C and d^-1, which is
  c/d mod N.
- If d has no inverse (the base shares a factor with N), the routine reloads
  the base, rebuilds S and C from RegR2, and reruns the loop with plain
  binary digits (positions 0 to ebits-1, C only). The result is C*1.

Exponent bits at or above ``ebits`` are ignored, so exponent 0 gives 1 and
base 0 gives 0 for a nonzero exponent. Opcodes other than MODMUL, MODINV and
MODEXP_PUB end at once with ``ST_UNSUPPORTED``.

Signed-digit recoder
--------------------

The recoder reads the exponent one word at a time from WorkB and keeps the
current and the next word. For bit e_i, the next bit e_(i+1) and carry c it
forms c' = maj(e_i, e_(i+1), c) and the digit e_i + c - 2c'. A digit is
nonzero when e_i xor c is set, and negative when it is nonzero and e_(i+1)
is set. Words past ``ewords`` are filled with zero without a read. One read
is in flight at a time, which is enough because every word feeds 64 steps.

Product counts
--------------

The job record carries the number of ``product_done`` pulses of each
multiplier from start to done. For a routine that ends with ``ST_OK`` they
are:

============  ===========================================  ==================
Routine       mont0                                        mont1
============  ===========================================  ==================
MODMUL        (6 + j) + 2                                  0
MODINV        0                                            0
MODEXP_PUB    (6 + j) + 3 + (ebits + carry - 1) + 1,       nonzero digits
              plus 1 with a negative digit, plus           (NAF weight),
              2 + (ebits - 1) on a rerun                   plus the binary
                                                           weight on a rerun
============  ===========================================  ==================

Here carry is 1 when the recoding adds the top digit. A job that ends on a
failed operand check has no products.

Abort
-----

``job.abort`` stops the engine in any state. In the next cycle we pulse
``pair.abort`` and ``addinv.abort`` and flush the mover and the recoder. A
pending step or add/inv command stays valid through that cycle and is
withdrawn after it, because each unit sees only its own abort pulse and its
handshake allows a withdrawal only together with that pulse. Words of reads
already granted are dropped as they return. When the mover is empty, the
pair is idle and the add/inv unit is not busy, we pulse ``pair.clear``,
issue ``AI_CLEAR`` and wait for both to finish before ``job.done`` with
``ST_ABORTED``.

The engine waits three cycles after the abort pulses and after the clear
before it trusts ``pair.idle`` and ``addinv.busy``, because a unit may
report its new state one or two cycles after the pulse. A unit that takes
longer than that to drop ``idle`` after ``pair.clear`` breaks this
sequence.

A product that ends just as the abort arrives still gives a
``product_done`` pulse in the cycle of ``pair.abort``. The counts of issued products that
``PAIR_WAIT`` and ``DONE`` wait on are therefore held at zero outside a
running routine, so such a pulse cannot leave a count behind for the next
job. The pulse is still counted in the record of the aborted job.

Verification
------------

The unit testbench (``dv/unit/expseq``) runs the sequencer against
behavioural models of the pair, the add/inv unit and the scratchpad port.
The pair model computes with word-serial Montgomery reduction using the n0'
that the routine loaded, so a wrong n0' or a wrong R^2 gives a wrong
result. The models withhold ``gnt`` and ``step_ready`` at random, report
any contract violation (operand not below N, clear while busy, INV with
dst equal to a), and the add/inv model fills its scratch buffers with junk
after every inverse. Region words above s and exponent bits above ebits are
filled with junk too.

Expected values come from ``gen_expseq_cases.py`` (Python ``pow``), which
writes the case files ``expseq_*.txt``. Every case checks the status, the
result or an untouched WorkOut, and the product counts where the table above
gives them. After an abort the model buffers must all read zero. The bound
checker ``rpk_expseq_checker`` holds the port assertions: a step or an
add/inv command held until accepted unless the abort pulse of its unit is
high, other requests held until granted unless the job is aborted, no
scratchpad write into the vault,
one job at a time, no issued product still counted while the sequencer is
idle, clear only while idle, and ``trng_ready`` low.
``rpk_expseq_mover_checker`` covers the skid FIFO (credit bound, no pop
when empty, no push when full) and the fixed read latency of the source.

======================  =====  ===============================================
Case file               Cases  Contents
======================  =====  ===============================================
``expseq_modmul``       38     s = 1, 2, 3, 16: random, N-1, zero, both range
                               checks, even, short and long N, check priority
``expseq_modinv``       24     random, N-1, shared factor, zero, range, even
``expseq_modexp_pub``   67     document example, e = 0, 1, 5, 65537, carry at
                               8 and 70 bits, base 0 and N-1, range, even,
                               short N, reruns, 1,000 and 4,096-bit exponents
``expseq_unsupported``  4      MODEXP_SEC, RSA_CRT_PRIV, KEY_LOAD, ZEROIZE
``expseq_random``       48     random opcode, s from 1 to 16 (odd, powers of
                               two and mixed), operands and exponents
``expseq_abort``        18     six aborts and three resets in mid-job, each
                               followed by a clean job, which after a reset
                               starts in the first cycle out of reset
======================  =====  ===============================================

The abort sweep (``+abort_sweep=<case>``) takes one case from a file and
aborts it in every cycle of its clean run, each abort followed by the same
case run cleanly. It runs at 0 percent hold-off, where the run length is
repeatable, on ``pub_s1_e65537``, ``pub_s1_rerun_e7`` (the binary rerun),
``modmul_s2_random`` and ``modinv_s2_random``. An abort that leaves state
behind shows up as a wrong result, a wrong count or a watchdog on the clean
run.

``make -C dv/unit/expseq test`` runs every file against the models with
0, 20 and 60 percent of requests held off by the models, then the four
abort sweeps, and ``make -C dv/unit/expseq real`` runs the same files and
sweeps against ``rtl/mont`` and ``rtl/addinv`` in place of the two unit
models. The buffer check after an abort and the model contract checks need
the models, so they are skipped in the ``real`` run. Both targets start
from a random initial state.

=========================  ============================  ===================
Target                     Units                         Result
=========================  ============================  ===================
``test``                   behavioural models            199 of 199 pass at
                                                         each rate, and
                                                         every job of the
                                                         four abort sweeps
                                                         passes (1,197,
                                                         1,357, 833 and 631
                                                         jobs)
``real``                   ``rtl/mont``, ``rtl/addinv``  199 of 199 pass,
                                                         and every job of
                                                         the four abort
                                                         sweeps passes
                                                         (3,473, 5,019,
                                                         3,177 and 4,211
                                                         jobs)
=========================  ============================  ===================

Known limits
------------

- The ``EP_STREAM`` endpoint, plain pair steps and scratchpad-to-scratchpad
  transfers are built but no routine of this build uses them, and no test
  covers them.
- A digit step is issued one cycle after the previous step is accepted,
  because the step register is loaded from the recoder after the handshake.
- mont0 counts of MODEXP_PUB follow the routine as written here. Dropping
  the last squaring is allowed, so another routine can give fewer products.
- The models report their new idle and busy state one cycle after an abort
  or clear pulse, so the unit test does not exercise the three settle
  cycles.
- Flushing the mover on abort only shortens the abort. A flush that did
  nothing would let the transfer finish before the clear, and no test
  measures the abort time.
- The abort sweeps cover s = 1 and 2 only. Larger s is aborted only at
  the fixed cycles of ``expseq_abort``.
