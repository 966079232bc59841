Montgomery pair
===============

``rpk_mont_pair`` holds two FIOS Montgomery multipliers (``rpk_mont``, called
``mont0`` and ``mont1``), the operand file and the n0' register. Both
instances follow one slot schedule built from a shared (i, j) word counter,
so one read of the operand file feeds both of them every cycle. The step
acceptance and the slot generator are a module of their own
(``rpk_mont_gen``), which the elliptic-curve engine's multipliers use as
well, one per instance. Each
instance has two pipelined 64x64 multipliers (``rpk_mont_mul64``), one for
a_j * b_i and one for q_i * n_j, and a small low-half multiplier
(``rpk_mont_mul_lo``) for the quotient.

Storage
-------

Every array below is one ``rpk_rf_1r1w`` of 64 x 64 bits.

.. list-table::
   :header-rows: 1

   * - Array
     - Count
     - Contents
   * - region 0 to 3
     - 4
     - operands and results, word 0 least significant
   * - modulus buffer
     - 1
     - N
   * - T
     - 1 per instance
     - accumulator, and the high words of a plain product
   * - T-N
     - 1 per instance
     - T - N of the last outer iteration, and the low words of a plain product

n0' = -N^-1 mod 2^64 is a 64-bit register. The operand file has two read
streams: P reads region ``step.p_region`` and feeds ``mont0``'s A operand, Q
reads region ``step.q_region`` and feeds ``mont1``'s. Both streams and the
N stream read the same word index in the same cycle.

Mover port
----------

The sequencer's mover reaches the operand file through ``buf_port``, one
access per cycle. ``gnt`` follows ``req`` while ``ctl.idle`` is high and is
low otherwise. Read data returns with ``rvalid`` exactly ``PortReadLat``
(2) cycles after the granting cycle, in order.

.. list-table::
   :header-rows: 1

   * - ``sel``
     - Target
     - ``addr``
   * - 0 to 3
     - region
     - word 0 to 63
   * - 4 (``PairSelN``)
     - modulus buffer
     - word 0 to 63
   * - 5 (``PairSelN0``)
     - n0' register
     - ignored
   * - 6, 7
     - none (writes are dropped, reads return zero)
     - ignored

Modular product
---------------

With ``cfg.plain = 0`` an instance computes A * B * R^-1 mod N with
R = 2^(64s), s = ``len_a`` (1 to 64). A must be below N and B below R, and
the result is below N. A enters every outer iteration whole, so it alone
keeps T below 2N after each of them. The B operand comes from P, from Q or
is the constant 1 (``cfg.bsrc``).

A step runs in three parts:

- A prologue of two stream slots. Word 0 gives a_0 * b_0 and word 1 passes
  b_1 into the B queue.
- s outer iterations with a period of d cycles. Slot j of iteration i
  streams word j and issues a_j * b_i and q_i * n_j. Slot 0 instead issues
  a_0 * b_(i+1), the product that the next quotient needs, one full
  iteration early. Word b_(i+2) is taken from the stream as it passes
  (slot j = i + 2), so a short queue of three words replaces a third read
  port.
- A close of each iteration, which adds the top word of T and the high
  halves of the last products. When the period is longer than s, the close
  takes its own slot right after word s - 1. Otherwise it shares slot 0 of
  the next iteration.

Every column sum (t_j, the two low halves and the two previous high halves)
is compressed and added before the carry loop, so the loop itself only adds
a 3-bit carry to a 67-bit column in one cycle.

The quotient q_(i+1) = (t_0 + a_0 * b_(i+1)) * n0' mod 2^64 comes from
column 1 of iteration i. Its column stages add a_0 * b_(i+1) beside the
column sum, so the carry stage delivers t_0 + a_0 * b_(i+1) together with
t_0. The chain from slot 1 of one iteration to slot 0 of the next (the
q * n product, two column stages, the carry stage and the low-half
multiplier) takes 10 cycles. The period is therefore d = max(s, 11), which
is 2L + 3 cycles for the multiplier latency L = 4, and no iteration waits
for its quotient when s >= 11.

During the last iteration each T word is also written, less N and the
running borrow, into T-N. After the close, T-N is selected if the top word of
T is nonzero or the subtraction did not borrow. This choice costs no cycle,
so the timing depends only on s.

Plain product
-------------

With ``cfg.plain = 1`` an instance computes A * B with A = ``len_a`` words
(1 to 64) from its own stream and B = ``len_b`` words (1 to 32) from
``cfg.bsrc``. The quotient is held at zero. Each iteration streams
W = max(``len_a``, ``len_b``) words, and A words at or above ``len_a`` enter
the multiplier as zero. The low word of each open column is final and is
kept in T-N, and the high ``len_a`` words are left in T. The output pass
sends ``len_a`` + ``len_b`` words, word 0 first. The period is
d = max(W, 6) cycles.

The result goes to region ``cfg.dst`` when it has at most 64 words, or to
the stream port when ``cfg.dst = DstStream``. The stream port is a
valid/ready handshake and may stall for any time.

Output pass and forwarding
--------------------------

The output pass reads T and T-N together and writes one word per cycle into
the destination region, word 0 first. It starts 13 cycles after the final
close. The next step is accepted 12 cycles after the final close, while the
output pass runs (except in the two cases under `Cycle counts`_), and its
first stream read of word 0 falls in the cycle in which word 0 is written. A
stream read of a word written in the same cycle takes the word through a
one-cycle bypass, because the register file returns the old word. Later
words are read from the register file after they have been written, so a
stream never reads a word before its output pass has written it.

Every stream read of a step ends before its own output pass writes, so a
destination may equal a source region of the same step (S = S * S, or the
ladder writing R0 and R1 while both instances read them).

Cycle counts
------------

A step is accepted when ``ctl.step_ready`` is high. The time from one
accepted step to the next in a back-to-back chain is

    cycles = 22 + (n - 1) * d + W

with n outer iterations (s for a modular product, ``len_b`` for a plain
product), W words per iteration and period d. For a modular product this is
s^2 + 22 for s >= 11 and 12s + 11 for s < 11.

.. list-table::
   :header-rows: 1

   * - s
     - Measured (cycles)
     - Target s^2 + 40 (cycles)
   * - 1
     - 23
     - 41
   * - 16
     - 278
     - 296
   * - 32
     - 1,046
     - 1,064
   * - 48
     - 2,326
     - 2,344
   * - 64
     - 4,118
     - 4,136

The figures are the ``PRODUCT_CYCLES`` lines of ``make -C dv/unit/mont
test``, measured on back-to-back MSD steps with both instances. The in-place
squaring chain gives the same counts.

In two cases the next step is accepted only once both output passes have
ended:

- after a plain step or a step that sends a result to the stream, because a
  stalled stream would otherwise let the next step overwrite T while it is
  still being read,
- when the next step streams fewer words per iteration (W) than the step
  before it.

In the second case a short step would otherwise start its own output pass, or
read T for its second iteration, while the long pass still runs. With s = 64
followed by s = 32 on one instance the two T reads meet, and with s = 64
followed by s = 1 on the other instance both passes write the same region in
one cycle. A step with at least as many words as the one before it never
waits. Both waits depend only on the sizes and destinations of the steps.

Step semantics
--------------

The sequencer relies on these step forms.

.. list-table::
   :header-rows: 1

   * - Step
     - P, Q
     - ``mont0``
     - ``mont1``
   * - MSD exponentiation
     - P = S, Q = C or D
     - A = P, B = P, dst = S
     - A = Q, B = P, dst = C or D
   * - Ladder
     - P = R0, Q = R1
     - A = P, B = P or Q, dst = R0
     - A = Q, B = P or Q, dst = R1
   * - Conversion
     - P = operand, Q = R^2 or unused
     - A = P, B = Q or ONE
     - off

The rules below are the sequencer's and are asserted by the pair checker.

- At least one instance is enabled, and two enabled instances have the same
  ``plain`` flag.
- The two destinations differ, and at most one of them is the stream.
- A plain product has a B of 1 to 32 words, and one into a region has at
  most 64 words.
- A step request is held, unchanged, until it is accepted. It may be dropped
  only in a cycle with ``ctl.abort`` high, in which no step is accepted.

Status, abort and clear
-----------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``busy[k]``
     - high from the accepting cycle of a step that enables instance k until
       its output pass has written the last word
   * - ``product_done[k]``
     - one-cycle pulse in the cycle after instance k wrote its last word
   * - ``idle``
     - no step, output pass or clear runs
   * - ``clearing``
     - a clear runs
   * - ``step_ready``
     - a step can be accepted this cycle

``ctl.abort`` drops the running step and every output pass in the next
cycle, after which the pair is idle. The destination words of a dropped
output pass are undefined.

Clear
-----

A pulse on ``ctl.clear`` starts a clear, and ``ctl.clearing`` is high for
the 64 cycles that follow the pulse. The pulse may come at any time. It
drops a running step, every output pass and a waiting stream word, as an
abort does. Once started, the clear runs to its end. An abort or another
clear pulse during it changes nothing, and no step is accepted and no mover
request is granted until ``clearing`` falls. A mover read granted in the
pulse cycle still returns its word.

The clear writes zero into one address of every array per cycle and zeroes
the registers that can hold an operand or result word:

.. list-table::
   :header-rows: 1

   * - Storage
     - How it is cleared
   * - regions 0 to 3, modulus buffer, T and T-N of both instances
     - every word written with zero
   * - n0'
     - set to zero
   * - B queue, column and carry registers, T-N write register and output
       FIFO of each instance
     - set to zero
   * - read registers of every array
     - each array reads word 0 from the second cycle of the clear on, after
       that word has been zeroed
   * - mover read-return register and the n0' read copy
     - set to zero
   * - operand bypass registers
     - take the zero write data of the clear
   * - multiplier input registers, multiplier pipelines and the N side
       pipeline
     - the inputs are held at zero while an instance runs no step, so the
       pipelines hold zero products by the end of the clear

Registers that hold no operand word are not cleared: the step
configuration, the slot tokens and the write addresses.

An instance that runs no step loads zero into its multiplier input
registers, so its multipliers do not toggle.

Clocking
--------

The pair has three clock inputs. ``clk`` runs the step control, the slot
generator, the operand file, the modulus buffer and n0', and must run
whenever a step, a mover access or a clear is issued. ``mont_clk[0]`` and
``mont_clk[1]`` run everything inside ``mont0`` and ``mont1``, T and T-N
included. They must be ``clk`` gated by ``rpk_clock_gate``, with no other
delay, because signals cross between ``clk`` and each ``mont_clk`` without
synchronizers.

Instance k needs the edge that ends every cycle in which any of these is
high, and at least one more edge after the last such cycle:

- ``busy[k]``,
- ``step_valid`` with ``step.mont<k>.en`` (the accepting cycle),
- ``clearing``,
- ``abort``,
- ``rst_n`` low.

The extra edge drops the ``product_done`` pulse of the last output word
and, after an abort, loads zero into the multiplier input registers. An
instance outside these cycles holds no running state. It has no free-running
counter, its outputs (``busy``, the output stream and ``product_done``) are
low, and its multiplier input registers hold zero, so its multipliers do not
toggle when the clock runs either.

Power control enables ``mont_clk[k]`` on the same condition without the
reset term, plus four cycles. Every gate of the block is open while
``rst_n`` is low, which covers the reset term. The unit testbench drives
both clocks through ``rpk_clock_gate`` with that enable and the reset term,
so every result of the tests below is computed with gated instances. In the top
level ``mont_clk[0]`` and ``mont_clk[1]`` are the ``GATE_MONT0`` and
``GATE_MONT1`` clocks of ``rpk_pwr``, and ``clk`` is the ``GATE_FILE`` clock
(Ruacana-PKE power control note, section "Clock gates").

We also ran copies of the testbench with other enables. One extra edge
instead of four passes. No extra edge fails on the ``product_done`` check,
and an enable without the reset term fails at the first product, because an
instance that saw no reset edge starts from random state.

Verification
------------

The unit testbench drives the pair from the scripts in dv/tests/cases
(``mont_modular``, ``mont_plain``, ``mont_control``, ``mont_random``,
``mont_hazard``, ``mont_clear``, ``mont_secret_plain`` and ``mont_ladder``),
which are written by dv/tests/gen_mont_cases.py from Python
integers and ``pow`` with a fixed seed. ``make -C dv/unit/mont test`` builds
it with dv/unit/mont/rpk_mont_unit.f and runs it from a random initial state.

The run ends with a ``PASS`` or ``FAIL`` line and a nonzero exit code on
failure. The scripts cover s = 1, 2, 3, 5, 16, 24, 32, 48, 63 and 64,
single and dual steps, all three B sources, ladder and MSD steps, in-place
and forwarded back-to-back chains, plain products into a region and to the
stream (64 x 1 and 64 x 32 words), B longer than A, abort in each phase,
reset in mid-step, and clear. The random script issues back-to-back steps
with random regions, B sources, destinations and instance enables, at sizes
from 1 to 17 words and as plain products of up to 39 x 32 words.

The hazard script runs the step pairs that meet on shared state:

- s = 64 followed at once by s = 1, 4 and 32 on the same instance,
- s = 64 followed by s = 1 into the same region from the other instance,
- s = 64 followed by s = 2 that reads the long result through the bypass,
- a modular product to the stream held off for 400 cycles, followed by a
  product on the same instance,
- forwarding into the other instance, steps with one instance idle, and a
  plain step right after a modular one,
- an abort in each of the first 56 cycles after an s = 3 step is accepted,
  which spans its iterations and its output pass, each followed by a product
  that must be right.

The secret path uses two more step forms, each with its own script:

- ``mont_secret_plain`` runs a one-word B at every s from 1 to 63 into a
  region (s + 1 words), alternating the instance, and at s = 64 to the
  stream (65 words) from each instance under random backpressure, once with
  the stream held off as the output pass starts. It then runs an h x h
  product into a region for every h from 1 to 32. All-ones operands are
  used at a few sizes to carry through every word.
- ``mont_ladder`` runs 16 back-to-back ladder steps with random bits at
  s = 1, 2, 8 and 11, 16 at s = 16, 10 at s = 17 and 33, and 6 at s = 64.
  The generator checks its own expected R0 and R1 against
  ``pow(x, e, N)``.

For every chain, the testbench checks that the time from one accepted step
to the next is the same for every step, which covers both bit values. The
ladder figures below come from the ``chain ladder`` lines of
``make -C dv/unit/mont test``.

.. list-table::
   :header-rows: 1

   * - s
     - Ladder step (cycles)
   * - 1
     - 23
   * - 2
     - 35
   * - 8
     - 107
   * - 11
     - 143
   * - 16
     - 278
   * - 17
     - 311
   * - 33
     - 1,111
   * - 64
     - 4,118

The clear script starts a clear on an idle pair, during a modular step on
both instances, while a plain product waits on a stalled stream and during
the output passes of a step at s = 32. Aborts come with the pulse and at
cycles 1, 2, 5, 10 to 12, 33, 63 and 64 of the clear, and a second pulse at
cycles 1, 20 and 64. A step is held from cycle 10 of each clear on and must
be accepted only after it. In the first cycle after each clear the
testbench reads every word of every array (576 words) and 214 register words
by hierarchical name, and fails on any that is not zero.

The mover port stalls at random. The stream stalls at random and also holds
``stream_ready`` low for over 100 cycles while an output pass waits, once
with an abort in the stall. Every register starts from a random value. The
testbench counts the ``product_done`` pulses of each instance against the
steps that enabled it.

The checkers assert:

- every handshake of the step, stream and mover ports, including the fixed
  read latency,
- that the open column of a modular product has a zero low word,
- that T is below 2N after every outer iteration, which includes the
  product before its final subtraction, and that the output is below N, all
  rebuilt from the words the instance writes,
- that no stream read reaches a word before its output pass has written it,
- that the output pass and the column stage never read T in the same cycle,
- that two output passes never write one region in the same cycle,
- that an instance without a step holds its multiplier input registers at
  zero,
- that the output FIFO matches a queue model: no write when full, no read
  when empty, ``out_valid`` exactly when words are held, the count, the word
  order, and an empty FIFO after a clear.

Known limitations
-----------------

- After an abort, the four extra edges of the gated clock do not flush the
  whole pipeline. The product register of each 64x64 multiplier and the last
  stages of the N side pipeline keep words of the aborted step until the
  instance is clocked again, and the T read register and the column
  registers keep words of the last product after any step. None of these
  reaches an output, and the clear that ends every secret job zeroes them.
- The low words of a plain product leave with the output pass after the
  last iteration, not as each outer iteration finishes. The stream can stall
  for any time and the slot schedule cannot, so the low words are kept in
  T-N until the output pass. This costs ``len_b`` extra output cycles per
  plain product, and it lets a plain product write a region that is also its
  A or B source.
- ``make synth`` checks that every multiply is a registered 16x16 piece
  alone in its stage and times the flat netlist at the slow corner before
  placement, with an ideal clock and no wire load. ``rpk_mont_mul64`` and
  ``rpk_mont`` with its two multipliers as blocks each have a layout that
  passes every check. The layout of ``rpk_mont_pair``, with both
  ``rpk_mont`` as blocks, misses hold at BC by 1.7 ps on one block pin
  (Synthesis and timing, section Layout results).
