Field multipliers
=================

``rpk_ecc_mul`` runs the two Montgomery multipliers of the elliptic-curve
engine, ``mont0`` and ``mont1``, on operands in the field register file.
Both are ``rpk_mont`` instances, the same module as in the exponentiation
engine's pair and unchanged. Each instance has its own command register and
its own slot generator (``rpk_mont_gen``), so the two run different formulas
side by side. ``rpk_mont_gen`` holds the step acceptance, the slot schedule
and the stream-read delay, and ``rpk_mont_pair`` uses the same module for
its one shared schedule. The Montgomery pair note describes the schedule, the
output pass and the gated clocks, which stay as they are there.

An instance streams register ``a`` as its A operand and register ``b`` as its
B operand through its own register-file port (``rpk_mont`` with the P stream
as A and ``BSRC_Q`` as B). A stream read is issued ``StreamStage`` (2)
cycles after its slot, and the port returns the word one cycle later, at
``OperandStage``, as the pair's operand file does. The modulus words and n0'
come from the curve table (``curve_p`` and ``curve_n0`` of ``ctl.curve``),
and the N word is registered at the same stage as the register-file words.
Every command uses s = ``ctl.words`` words.

n0' and s are registered once in every cycle, so ``ctl.curve`` and
``ctl.words`` must be stable for one cycle before a command is accepted.
The sequencer sets both at decode, long before the first product. The
registers keep two long paths off the unit's input ports: the quotient
multiplier of ``rpk_mont``, which needs nearly half the cycle from its n0'
port, and the step acceptance of ``rpk_mont_gen``, which would otherwise
carry s through to ``ctl.ready``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Port
     - Interface or width
     - Use
   * - ``clk``
     - 1
     - stream control, the ``EGATE_RF`` clock
   * - ``mont_clk``
     - 2
     - gated clocks of ``mont0`` and ``mont1``
   * - ``ctl``
     - ``rpk_ecc_mul_if.mul``
     - commands, status, abort and clear
   * - ``mont0_port``
     - ``rpk_ecc_rf_port_if.unit``
     - stream reads and result writes of ``mont0``
   * - ``mont1_port``
     - ``rpk_ecc_rf_port_if.unit``
     - stream reads and result writes of ``mont1``

Commands
--------

Instance u accepts ``ctl.cmd[u]`` in a cycle with ``ctl.valid[u]`` and
``ctl.ready[u]`` both high. Both instances can accept in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Command
     - Result
   * - ``MUL_MONT``
     - a * b * R^-1 mod p with R = 2^(64s), into words 0 to s - 1 of dst.
       a and b must be below p.
   * - ``MUL_PLAIN``
     - a * (word 0 of b), s + 1 words into words 0 to s of dst, not reduced.
       The other words of b are read but not used.

The result goes through the output pass into register ``dst``, one word per
cycle from word 0, with ``out_ready`` of both instances tied high. The other
words of ``dst`` keep their values. Because the next command can be accepted
while the output pass still runs, the destination is taken from the command
register at the final close of the schedule.

Timing rules
------------

Every latency depends only on the command and s. The figures below are the
``LATENCY`` and ``PRODUCT_CYCLES`` lines of ``make -C dv/unit/ecc_mul
test``, counted from the accepting cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Event
     - Cycle
     - s = 4
     - s = 6
   * - ``MUL_MONT``, ready again
     - 12s + 11
     - 59
     - 83
   * - ``MUL_MONT``, result word j written
     - 12s + 14 + j
     - 62 + j
     - 86 + j
   * - ``MUL_MONT``, done
     - 13s + 14
     - 66
     - 92
   * - ``MUL_PLAIN``, done
     - 2s + 26
     - 34
     - 38
   * - ``MUL_PLAIN``, ready again
     - 2s + 27
     - 35
     - 39

The sequencer's scoreboard relies on three rules:

- When ``ready[u]`` is high again after a command, every stream read of that
  command has been issued, so its sources may be overwritten from that
  cycle on.
- A command accepted on either instance in or after that cycle may stream
  the destination of u's command. Its first read of word 0 comes three cycles
  after it is accepted, which is no earlier than the cycle in which u writes
  word 0, and the register file's bypass hands that word over. Later words
  are read after they have been written. A chain of products, each on the
  previous result, therefore takes 12s + 11 cycles per product on one
  instance, in place (S = S * S) or alternating between the instances.
- After a ``MUL_PLAIN`` command ``ready[u]`` stays low until its output pass
  has ended, one cycle after done.

``ctl.done[u]`` pulses in the cycle after the last result word of u was
written, from which the ALU may read it. ``ctl.busy[u]`` is high from the
accepting cycle until the output pass has ended, and it gives the enable of
the ``mont_clk[u]`` gate with the rules of the Montgomery pair note (section
Clocking): the gate must also be open with ``valid[u]``, ``clearing``,
``abort`` and in reset, with at least one cycle more.

Abort and clear
---------------

``ctl.abort`` drops both commands and both output passes in the next cycle.
``ready`` is low in the abort cycle, and the destination words of a dropped
command are undefined.

A pulse on ``ctl.clear`` starts a clear of 64 cycles, with ``ctl.clearing``
high from the next cycle on. It drops every command as an abort does and
zeroes T and T-N of both instances and every register of ``rpk_mont`` that
can hold an operand word (``clear_we`` and ``clear_addr``), and the N word
register here. No abort or second pulse ends it early, and no command is
accepted until it has ended. The register file must be cleared in the same
cycle or later, because a result word written after its clear would survive
it.

Checker
-------

``rpk_ecc_mul_checker`` (dv/checkers) is bound into every ``rpk_ecc_mul``
and asserts:

- that ``out_ready`` of both instances is tied high,
- that ``ready`` is low during abort, clear and clearing, and that a clear
  lasts exactly 64 cycles,
- that ``ready`` high again means every stream read of the last command has
  been issued (2 + s^2 reads for ``MUL_MONT``, 2 + s for ``MUL_PLAIN``), and
  that after a plain product it waits for the done pulse,
- that each instance writes its destination register word by word, in order,
  with at most one output pass and one command open,
- that a stream read of a register that an older command of either instance
  has still to write comes no earlier than the cycle that word is written,
- busy from the accepting cycle and done only while busy.

The ``rpk_mont`` checker and idle check of the pair bench are bound into both
instances too.

Verification
------------

The unit testbench (dv/unit/ecc_mul) runs ``rpk_ecc_rf`` and ``rpk_ecc_mul``
together, plays the ALU and the DMA on their ports, and issues the commands
of the scripts in dv/tests/cases (``ecc_mul_directed``, ``ecc_mul_random``
and ``ecc_mul_control``), which dv/tests/gen_ecc_mul_cases.py writes from
Python integers and ``pow`` with a fixed seed. It issues one command per
cycle at most, in order, under the scoreboard rules above, and it compares
every register with the script at the end of each case. Both gated clocks
use the enable of the Montgomery pair bench, and every flop starts from a
random value.

- The directed script times, for each of the three curve primes, a chain on
  one instance, an in-place squaring chain, a chain that alternates between
  the instances and two chains side by side, and checks that every product
  takes 12s + 11 cycles. It also runs plain products with all-ones operands
  and with b words above word 0 that must not be used.
- The random script runs four chains of 60 commands per curve, on both
  instances, with sources taken from the last result of either instance,
  in-place destinations and some plain products.
- The control script aborts in five places of a running chain, clears when
  idle and while both instances run (once at s = 6), and checks the DMA
  window at s = 4 and 6, with writes to every index of every region and to
  addresses outside it. After each clear the testbench reads every
  register-file word, every read register and T and T-N of both instances by
  hierarchical name.

Both instances run with their clock gates closed for part of the run, and
the run ends with a ``PASS`` line and the product times.
