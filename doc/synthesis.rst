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
* ``syn/report.py`` prints the cell count, the area, the macro and flop
  counts, the worst slack of every path group and the ten worst paths. It
  fails when a report is missing or cannot be parsed, and when any group
  has negative setup slack.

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

Paths are grouped as ``in2out`` (input to output), ``in2reg`` (input to
flop or macro), ``reg2out`` (flop or macro to output) and ``clk`` (flop or
macro to flop or macro).

Limits
------

* Only setup at the slow corner is reported. Hold is checked after clock
  tree synthesis in the layout flow.
* Wires have no load model before placement, so slack is optimistic on long
  nets, most of all around the SRAM macros.
* The fake macros carry their own flat timing (218 ps clock to output,
  50 ps setup), which is not a model of a real memory compiler.
