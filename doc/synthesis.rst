Synthesis and timing
====================

We synthesize the full engine to ASAP7 standard cells with Yosys and time
the netlist with OpenSTA at the slow corner before placement. The flow is a
few short files in ``syn/`` and runs with::

   make synth

``FLOW_HOME`` must point to the OpenROAD flow folder, whose
``platforms/asap7`` holds the cell libraries and the memory macros. Results
go to ``build/synth``. The target runs ``syn/synth.sh`` with the file list
and the output folder. A third argument names another top module with flat
ports, which must then come with its own SDC in ``RPK_SDC``.

Flow
----

* Yosys reads the slow-corner (SS, RVT) cell libraries and the
  ``fakeram_256x64`` and ``fakeregfile_64x64`` libraries as blackboxes,
  then reads the shipped file list with ``read_slang`` and ``RPK_ASAP7``
  defined. With that define the wrappers instantiate the macros and the
  ``ICGx1_ASAP7_75t_R`` clock gate themselves, so no RAM or latch is
  inferred from the wrappers.
* The design is flattened and synthesized with ``synth``. Register arrays
  that remain in the units are mapped to flops and listed in
  ``memories.txt``.
* Flops are mapped with ``dfflibmap`` and logic with ``abc`` at a 2,500 ps
  delay target, with the platform's do-not-use cells excluded. Constants
  are tied with ``TIEHIx1`` and ``TIELOx1`` cells.
* OpenSTA reads the netlist and ``syn/rpk.sdc``, checks the constraints
  (``check_setup``) and reports setup slack per path group, the worst paths
  and the total negative slack.
* OpenSTA also reports the worst path between two flops of the Montgomery
  multipliers and the worst path that starts at the carry register ``k_q``
  of the FIOS recurrence.
* ``syn/report.py`` prints the cell count, the area, the macro and flop
  counts, the worst slack of every path group, the ten worst paths and the
  two Montgomery paths. It fails when a report is missing or cannot be
  parsed, when any group has negative setup slack, and when the carry
  recurrence does not fit in one cycle.

Stage contents
--------------

Before synthesis, ``syn/stages.py`` checks how the multipliers are staged.
Yosys elaborates the top level, runs ``proc``, ``flatten`` and ``opt`` and
writes the generic netlist as JSON, where every multiply is still one
``$mul`` cell. The script walks the combinational paths between flops,
memory ports and module ports, and prints one ``RESULT`` line per check:

.. list-table::
   :header-rows: 1

   * - Check
     - Fails when
   * - ``stage_mul_found``
     - the netlist holds no ``$mul`` cell
   * - ``stage_mul_16x16``
     - an operand of a ``$mul`` is wider than 16 bits, not counting the
       constant zeros the frontend adds
   * - ``stage_one_mul``
     - a combinational path leads from one ``$mul`` to another
   * - ``stage_mul_alone``
     - an adder, subtractor or ``$macc`` shares a stage with a ``$mul``
   * - ``stage_mul_registered_inputs``
     - a ``$mul`` shares its stage with a module input, where the rest of
       the stage cannot be seen

A stage may hold one 16x16 multiply or about two 32-bit adds at the slow
corner, so a multiply must stand alone in its stage. The check covers the
sixteen pieces of each ``rpk_mont_mul64``, the ten pieces of each
``rpk_mont_mul_lo`` and the Newton multiplier of ``rpk_addinv``. It runs on
the top level and not on ``rpk_mont`` alone, because the quotient multiplier
takes n0' from a port of ``rpk_mont`` and its register is in
``rpk_mont_pair``. Timing of the carry recurrence is left to OpenSTA,
because it is an adder chain and not a count of cells.

.. list-table::
   :header-rows: 1

   * - File in ``build/synth``
     - Contents
   * - ``netlist.v``
     - mapped netlist
   * - ``stat.txt``
     - cell counts and area from Yosys ``stat``
   * - ``memories.txt``
     - register arrays mapped to flops
   * - ``check.txt``
     - Yosys ``check`` of the mapped netlist
   * - ``sta_groups.rpt``
     - worst setup slack per path group
   * - ``sta_paths.rpt``
     - up to ten worst setup paths per group
   * - ``sta_tns.rpt``
     - total negative slack
   * - ``sta_check.rpt``
     - unconstrained endpoints and other constraint problems
   * - ``sta_mont.rpt``
     - worst path between two flops of ``rpk_mont``
   * - ``sta_mont_carry.rpt``
     - worst path from the carry register ``k_q``
   * - ``stages.json``, ``stages.txt``
     - generic netlist for the stage check and its result

Constraints
-----------

There is one clock, ``clk``, at 2,500 ps (400 MHz). Clocks are ideal before
placement, and a 50 ps setup uncertainty stands in for skew and jitter. Every
input except ``clk`` has an input delay of 750 ps maximum and 50 ps minimum,
and is driven by a ``BUFx2_ASAP7_75t_R``. Every output has an output delay
of 750 ps maximum and -50 ps minimum and a 4 fF load.

.. list-table::
   :header-rows: 1

   * - Exception
     - Reason
   * - false path from ``rst_n``
     - The reset reaches every control flop unbuffered until the reset tree
       is built in placement, so it is timed there.
   * - false path from ``qreqn``
     - The Q-Channel request is asynchronous and is read only through
       ``rpk_sync``.
   * - ``test_en`` held at 0
     - Scan test mode is not timed here. ``test_en`` only changes with the
       functional clock stopped.

The false path from ``qreqn`` leaves the data pin of the first ``rpk_sync``
flop without a constraint, so ``check_setup`` reports exactly that one
unconstrained endpoint.

Paths are grouped as ``in2out`` (input to output), ``in2reg`` (input to
flop or macro), ``reg2out`` (flop or macro to output) and ``clk`` (flop or
macro to flop or macro).

Results
-------

The figures of the latest run of ``make synth`` on the full engine are in
the README, with the target that measured them.

The APB inputs arrive 750 ps into the cycle, which leaves about 1,700 ps
for the register decode and whatever follows it. The ring address adders
therefore run one cycle ahead on registered values and stay out of that
cone (Host interface and scheduler, Job lifecycle). The tightest input paths
run from ``paddr`` to ``prdata`` and ``pslverr``, and the abort, which must
reach the DMA in its own access phase.

Limits
------

* Only setup at the slow corner is reported. Hold is checked after clock
  tree synthesis in the layout flow.
* Wires have no load model before placement, so slack is optimistic on long
  nets, most of all around the SRAM macros.
* The fake macros carry their own flat timing (218 ps clock to output,
  50 ps setup), which is not a model of a real memory compiler.
