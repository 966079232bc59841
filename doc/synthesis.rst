Synthesis and timing
====================

We synthesize both blocks, the full engine and the elliptic-curve engine,
to ASAP7 standard cells with Yosys and time each netlist with OpenSTA at the
slow corner before placement. The flow is a few short files in ``syn/`` and
runs with::

   make synth

``FLOW_HOME`` must point to the OpenROAD flow folder, whose
``platforms/asap7`` holds the cell libraries and the memory macros. The
target runs ``syn/synth.sh`` once per block with its file list, output
folder and top module: ``rtl/rpk.f`` into ``build/synth`` for ``rpk_top``,
then ``rtl/rpk_ecc.f`` into ``build/synth_rpk_ecc_top`` for
``rpk_ecc_top`` (Elliptic-curve engine, below). The ``RESULT`` lines of
``rpk_ecc_top`` end in ``_ecc``, as in ``make lint`` and ``make elab``, and
the target fails if any check of either block fails. ``SYNTH_TOP=rpk_top`` or ``SYNTH_TOP=rpk_ecc_top`` runs one
block. Another top module with flat ports must come with its own SDC in
``RPK_SDC`` unless its ports are among the engine's.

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
flop without a constraint. ``check_setup`` also lists ``m_axi_bready``,
which depends only on ``rst_n``, so it reports two unconstrained endpoints.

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

Elliptic-curve engine
~~~~~~~~~~~~~~~~~~~~~

``rpk_ecc_top`` goes through the same scripts and constraints, second in
``make synth`` or alone with ``make synth SYNTH_TOP=rpk_ecc_top``. Its
netlist goes to its own folder, so the engine's netlist for ``make gls``
stays in place. Every port that ``syn/rpk.sdc`` names is also a port of
``rpk_ecc_top``, so the SDC serves unchanged. The block carries two
``rpk_mont`` instances in ``rpk_ecc_mul``, and ``report.py`` reports and
checks their two Montgomery paths as it does for the engine. The stage
check finds 84 multiply cells (64 in ``rpk_mont_mul64``, 20 in
``rpk_mont_mul_lo``) and passes all five checks.

The figures of the latest run are in the README, beside the engine's. The
worst path of each group runs as follows:

* ``in2out``: ``paddr`` to ``prdata``, through the register decode.
* ``in2reg``: ``paddr`` to the DMA command register of ``rpk_host_sched``
  (``dma_ctl.cmd`` in the netlist).
* ``clk``: from ``q_in_q`` into the quotient multiplier ``u_mul_qn`` of
  ``mont0``. The worst path from an input to a clock gate's enable, also in
  this group, ends at a gate of ``rpk_pwr``.
* ``reg2out``: ``size_q`` of ``rpk_host_regs`` to ``pslverr``.

The enable pin of a clock gate is not a register data pin, so paths from
the inputs to the gates fall into the ``clk`` group. No group has negative
slack. Every path among the ten worst of each group ends at an output, at
a clock gate or in a unit taken from the engine (``rpk_host``, ``rpk_mont``),
and none in the field register file, the ALU or the sequencer.

``check_setup`` reports three unconstrained endpoints: ``m_axi_bready`` and
the ``qreqn`` synchronizer, as in the engine, and bit 0 of the sequencer's
``state_q``. Yosys recodes that state register one-hot, and bit 0 is the
boot state, which only ``rst_n`` sets, so it is not timed here.

The register file's 16,384 data flops are read through the multiplexers of
its eight banks and an 8-to-1 select per read (Field register file). This
synthesis has no wire load. The layouts of the block's units are given
below (Elliptic-curve engine units).

Layout
------

The engine is too large to route in one piece on the 24 GB build machine
(60,000 ASAP7 cells take about 18 GB in detailed routing), so we lay it out
unit by unit with the stock OpenROAD flow. Every unit is built from the same
``syn/pnr/config.mk`` and ``syn/pnr/rpk_unit.sdc``, and ``RPK_UNIT`` names
the module::

   make pnr                  # every unit of both blocks in turn
   make pnr UNIT=rpk_dma     # one unit
   make pnr UNIT=ecc         # the elliptic-curve engine's units
   make pnr UNIT=rpk_top     # hierarchical synthesis only, for the counts

``syn/pnr/run.sh`` calls the flow's own Makefile with ``DESIGN_CONFIG`` and
keeps its work, results, logs and reports under ``build/pnr`` (the flow's
``WORK_HOME``), with the log of each unit in ``build/pnr/<unit>.log``. After
each unit, ``syn/pnr/report.py`` reads the flow's reports and prints one
``RESULT`` line per check.

Flow settings
~~~~~~~~~~~~~

* ``SYNTH_HDL_FRONTEND = slang`` with ``--allow-toplevel-iface-ports``,
  because every unit below the top has interface ports. The flow flattens
  them into one pin per signal (``ctl.cmd_valid`` and so on).
* ``SYNTH_ARGS = -noabc``, an empty ``ADDER_MAP_FILE`` and ``RPK_ASAP7``
  defined, so the wrappers instantiate ``fakeram_256x64``,
  ``fakeregfile_64x64`` and the ``ICGx1_ASAP7_75t_R`` clock gate.
* ``SYNTH_MEMORY_MAX_BITS = 55296``. The only array above the flow's
  4,096-bit limit is the micro-program ROM of ``rpk_expseq`` (512 x 108),
  whose words are constants, so it maps to gates.
* ``CORNERS = WC BC``. Both Liberty lists include the macro libraries, and
  the abstracts of laid-out blocks at their own corner.
* ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` for the two macros,
  ``MACRO_PLACE_HALO = 2 2``, ``GDS_ALLOW_EMPTY = fake.*``.
* ``CORE_UTILIZATION = 40``, ``PLACE_DENSITY = 0.60``, aspect ratio 1,
  except for ``rpk_spad`` and the elliptic-curve engine's register file,
  bank and multiplier unit (Elliptic-curve engine units). The scratchpad
  is nearly all SRAM, so its die is set to 124 by 204 um around the macro
  columns of its placement script (Layout results).
* The power grid is nested over three levels. ``rpk_mont_mul64`` takes the
  platform's block grid (``BLOCK_grid_strategy.tcl``: pins and ring on M4
  and M5) and routes no higher than M5. ``rpk_mont`` takes
  ``syn/pnr/pdn_parent.tcl`` with straps on M5 and M6 and its pins on M6,
  connects each multiplier's M5 grid to its M6 straps, and routes no higher
  than M6. ``rpk_mont_pair`` takes the same file with M7 straps added over
  the whole core, and connects the M6 grid of each ``rpk_mont`` to them.
  The same file gives ``fakeram`` and ``fakeregfile``, whose power pins
  are on M4, the platform's M4 to M5 macro grid, because a connection from
  M5 or M6 would not reach them.
* A unit that places blocks merges each block's final GDS
  (``ADDITIONAL_GDS``). The pair's macros are placed by
  ``syn/pnr/macros_rpk_mont_pair.tcl``.
* ``HOLD_SLACK_MARGIN = 20``. Hold is repaired to 20 ps, so that the small
  changes from detailed routing leave it positive.
* ``SKIP_INCREMENTAL_REPAIR = 1``, to avoid the DRT-9419 stop of detailed
  routing that a far-missed clock can cause. ``rpk_ecc_mul`` sets it to 0
  and repairs hold again after global routing (Elliptic-curve engine
  units).
* ``POST_FINAL_REPORT_TCL`` runs ``syn/pnr/corner_report.tcl`` on the
  extracted layout. The stock final report takes the worst of both
  corners, so setup and hold at each corner and the unconstrained
  endpoints are written to ``6_corners.rpt`` by this hook.

Unit sizes
~~~~~~~~~~

The counts come from the flow's hierarchical synthesis of ``rpk_top``
(``SYNTH_HIERARCHICAL = 1``, synthesis step only, ``make pnr UNIT=rpk_top``,
printed by ``syn/pnr/counts.py``). Cells are standard cells without the
macros. The flow keeps only modules above its minimum size of 1,000 gate
equivalents, so the few glue cells of ``rpk_host`` and all of ``rpk_pwr``
land in ``rpk_top``. The host row is the sum of its three submodules, and
the power row is the unit's own synthesis in the layout flow. The two
``rpk_mont`` instances differ by their tied A-operand port. The flow's
total is 231,223 cells, against 209,320 from ``make synth``, which
flattens the design and maps it with its own ``abc`` script. Both runs
are on the release 1.0 RTL (commit 7e997f2).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Layout
   * - ``rpk_mont_pair`` with both multipliers
     - 162,526
     - 10,402
     - 9
     - split, see below
   * - ``rpk_mont`` (one instance)
     - 78,491 and 78,494
     - 4,922
     - 2
     - split, see below
   * - ``rpk_mont_mul64`` (one of four)
     - 26,465
     - 1,044
     - 0
     - whole
   * - ``rpk_addinv``
     - 23,612
     - 2,131
     - 6
     - whole
   * - ``rpk_dma``
     - 15,634
     - 2,997
     - 0
     - whole
   * - ``rpk_host``
     - 14,186
     - 2,132
     - 0
     - whole
   * - ``rpk_expseq``
     - 10,562
     - 1,031
     - 0
     - whole
   * - ``rpk_spad``
     - 4,540
     - 307
     - 16
     - whole
   * - ``rpk_pwr``
     - 155
     - 26
     - 0
     - whole

Two units are above the limit and are split at their own module
boundaries, with no parameter reduced:

* ``rpk_mont`` is laid out with its two ``rpk_mont_mul64`` instances as
  macros from the abstract of the ``rpk_mont_mul64`` layout. What is left
  is about 25,500 cells (the FIOS datapath, the quotient multiplier
  ``rpk_mont_mul_lo`` and control) and the two ``fakeregfile_64x64``.
* ``rpk_mont_pair`` is laid out with both ``rpk_mont`` instances as macros
  from the abstract of the ``rpk_mont`` layout, which leaves the operand
  file, the pair control (5,542 cells) and five ``fakeregfile_64x64``.
  ``mont1`` differs from ``mont0`` only in the A operand source, which is
  a port of ``rpk_mont`` (``a_from_q``) tied at the pair, so both instances
  take the one abstract.

``run.sh`` lays the units out one at a time, largest first, with each
block ahead of the unit that places it.

Constraints
~~~~~~~~~~~

``syn/pnr/rpk_unit.sdc`` serves every unit. ``clk`` is 2,500 ps. The two
gated clocks of ``rpk_mont_pair`` (``mont_clk``) come from the same root and
are further sources of the same clock. A 50 ps setup uncertainty stays on
after clock tree synthesis as jitter margin.

Every port of a unit faces a register of a neighbouring unit or of the SoC.
At the top level that register hangs on the same balanced clock tree as the
unit's own registers, so its clock arrives with theirs. Port delays are
therefore given from the clock pin of one of the unit's own flops
(``-reference_pin``), the first flop clock pin of ``clk`` in name order.
Before clock tree synthesis the clock is ideal and the reference arrives at
the edge. After it, the far side launches and captures at the unit's own
insertion delay at each corner, for setup as well as for hold. Every input
and output, ``rst_n`` included, takes the same rule:

.. list-table::
   :header-rows: 1

   * - Delay
     - Value
     - Stands for
   * - input and output, ``-max``
     - 30 percent of the period (750 ps)
     - the far side's logic and clock-to-output, or its logic and setup
   * - input, ``-min``
     - 0
     - the far side's clock-to-output at BC (about 25 ps) less the skew
       between the two sinks
   * - output, ``-min``
     - minus 2 percent of the period (-50 ps)
     - the far side's hold time at BC plus that skew

Macros, laid-out blocks and clock gates are not taken as the reference,
because clock tree synthesis balances their clock pins against other
targets than the flops. A port that feeds a macro whose clock arrives later
than the reference therefore needs the difference as extra hold delay,
which the layout inserts.

The rule replaced an earlier one with fixed minimum delays of plus and minus
6 percent (150 ps) from the ideal edge, which stood for a far-side tree
ending at 150 ps. That tree matched ``rpk_mont_mul64`` and ``rpk_mont``, but
not ``rpk_spad``, whose macros are clocked 303 ps after the edge at BC. Its
first layout stopped in clock tree synthesis on 1,006 input-to-macro hold
endpoints. A fixed far-side latency cannot match units whose trees range
from about 60 ps (``rpk_pwr``) to over 300 ps, so the far side now follows
each unit's own tree. Every unit is laid out again under this rule, and
only runs under it count as results.

Inputs are driven by a ``BUFx2_ASAP7_75t_R`` and outputs carry 4 fF. The
gated clock outputs of ``rpk_pwr`` (``gclk``) are generated clocks of
``clk`` and take no output delay, because they are clocks. The level above
builds its clock trees from them and balances their insertion delay.

.. list-table::
   :header-rows: 1

   * - Exception
     - Reason
   * - false path from ``qreqn``
     - The Q-Channel request is asynchronous and is read only through
       ``rpk_sync``.
   * - ``test_en`` held at 0
     - Scan test mode is not timed. ``test_en`` only changes with the
       functional clock stopped.

The false path from ``rst_n`` of ``syn/rpk.sdc`` is not used here. Layout
builds the reset buffer tree, so ``rst_n`` is timed like any other input.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - ``RESULT`` line
     - Fails when
   * - ``pnr_<unit>_finish``
     - the flow wrote no final metrics
   * - ``pnr_<unit>_routed``
     - detailed routing did not end with every net routed
   * - ``pnr_<unit>_drc``
     - the router reports any DRC violation, or no count
   * - ``pnr_<unit>_corner_report``
     - a section of ``6_corners.rpt`` is missing or a line is not parsed
   * - ``pnr_<unit>_setup_wc``, ``pnr_<unit>_setup_bc``
     - any setup slack at WC or at BC is negative
   * - ``pnr_<unit>_hold_bc``, ``pnr_<unit>_hold_wc``
     - any hold slack at BC or at WC is negative
   * - ``pnr_<unit>_unconstrained``
     - OpenSTA lists an unconstrained endpoint other than the ``qreqn``
       synchronizer and the gated clock outputs of ``rpk_pwr``

A failing path is fixed in the RTL, not by a slower clock or a new
exception.

Layout results
~~~~~~~~~~~~~~

Each row is one run of ``make pnr UNIT=<unit>`` under the boundary rule
above, on the RTL of this build. Cells are the standard cells of the final
layout (buffers, clock tree and tap cells included, fillers not). Slacks
are from ``6_corners.rpt``, and run time and peak memory (largest process)
from ``/usr/bin/time`` around the flow. The flow ran on two to seven cores
each, with up to three layouts and other builds beside it, so the run
times are long.

.. list-table::
   :header-rows: 1

   * - Unit
     - Layout
     - Cells
     - Macros
     - Core area (um^2)
     - Utilization
     - Setup WNS / TNS at WC (ps)
     - Worst hold at BC / WC (ps)
     - DRC
     - Unrouted nets
     - Run time
     - Peak memory
   * - ``rpk_mont_pair``
     - operand file and pair control, two ``rpk_mont`` blocks
     - 22,876
     - 7
     - 290,493
     - 40.2 %
     - +401.2 / 0
     - **-1.7** / +42.5
     - 0
     - 0
     - 116 min from global placement on
     - 10,867 MiB
   * - ``rpk_mont``
     - two ``rpk_mont_mul64`` blocks, as a block
     - 30,703
     - 4
     - 55,229
     - 40.7 %
     - +116.0 / 0
     - +2.4 / +55.2
     - 0
     - 0
     - 31 min from routing on
     - 14,814 MiB
   * - ``rpk_mont_mul64``
     - whole, as a block
     - 27,291
     - 0
     - 8,304
     - 41.0 %
     - +119.6 / 0
     - +15.6 / +59.3
     - 0
     - 0
     - 47 min
     - 8,171 MiB
   * - ``rpk_addinv``
     - whole
     - 24,616
     - 6
     - 10,593
     - 41.1 %
     - +593.6 / 0
     - +20.0 / +70.9
     - 0
     - 0
     - 47 min
     - 8,416 MiB
   * - ``rpk_dma``
     - whole
     - 17,356
     - 0
     - 5,481
     - 43.7 %
     - +671.2 / 0
     - +15.2 / +39.8
     - 0
     - 0
     - 42 min
     - 5,944 MiB
   * - ``rpk_host``
     - whole
     - 13,049
     - 0
     - 4,102
     - 43.1 %
     - +188.0 / 0
     - +13.7 / +39.5
     - 0
     - 0
     - 26 min
     - 4,919 MiB
   * - ``rpk_expseq``
     - whole
     - 10,115
     - 0
     - 2,957
     - 42.0 %
     - +427.2 / 0
     - +12.1 / +39.3
     - 0
     - 0
     - 25 min
     - 3,978 MiB
   * - ``rpk_spad``
     - whole, macros placed by script
     - 11,670
     - 16
     - 23,963
     - 50.1 %
     - +383.7 / 0
     - +5.8 / +57.2
     - 0
     - 0
     - 20 min
     - 6,499 MiB
   * - ``rpk_pwr``
     - whole
     - 233
     - 0
     - 51
     - 48.7 %
     - +734.4 / 0
     - +21.5 / +41.3
     - 0
     - 0
     - 3 min
     - 1,189 MiB

Every unit in the table passes every check of ``syn/pnr/report.py`` but
``rpk_mont_pair``, which misses hold at BC by 1.7 ps on one endpoint, the
``start`` pin of ``mont1``. A block pin's hold time stands for the block's
clock tree, and detailed routing took the rest of the 20 ps repaired after
clock tree synthesis. ``rpk_mont`` takes the abstract of the
``rpk_mont_mul64`` run in the table, and ``rpk_mont_pair`` that of the
``rpk_mont`` run. 15,833 of the pair's cells are tap and end cap cells on its 543 um
die, which is sized by the two blocks. Its detailed routing ended with no
violation after seven iterations.

``rpk_mont_mul64``, ``rpk_mont``, ``rpk_dma`` and ``rpk_mont_pair`` were
laid out again on this build's RTL, with setup at BC checked (+925.8,
+947.8, +817.8 and +698.8 ps). The first three came out with the figures
of their release 1.0 runs. ``rpk_mont`` and ``rpk_mont_pair`` were resumed
from a stage of an earlier run with the same RTL and settings, so their run
times are partial. The pair's RTL had changed since release 1.0 (the step
acceptance and slot generator moved into ``rpk_mont_gen``), and this is its
first layout since.

Four other units were changed after their release 1.0 layouts without a
change of function. The step and command builders of ``rpk_expseq`` moved
into ``rpk_expseq_build``, the flops of ``rpk_addinv`` were renamed to the
``_q`` suffix, ``rpk_host`` and its register and scheduler modules take the
parameter ``Ecc``, which selects the decode, and ``rpk_pwr`` takes its gate
count from ``GateCount``. ``make equiv`` proves each of them and the pair
equivalent with eqy to its RTL of release 1.0, built for ASAP7 with the
engine's parameters (``Ecc`` off, ``GateCount`` equal to ``NumGates``).
``rpk_host``, ``rpk_expseq``, ``rpk_addinv`` and ``rpk_pwr`` were then laid
out again on this build's RTL, before setup at BC was checked, and their
rows are from those runs. The scratchpad changed in function and was laid
out again at that time too. These five were not run again since, because
their RTL and settings are unchanged.

The hold slack at BC ends at +5.8 ps in the scratchpad, +2.4 ps in
``rpk_mont`` and -1.7 ps in ``rpk_mont_pair``. Hold is repaired to 20 ps after clock tree synthesis, and
detailed routing took the rest.

The scratchpad took three runs. The first, under the earlier rule, stopped
in clock tree synthesis with 1,006 input-to-macro endpoints short of hold
(worst -270 ps), which led to the present rule. The second, under the
present rule with the macro placer's floorplan on a 175 um die, stopped at
the same place with 673 endpoints (worst -156 ps). Its flops were clocked
250 ps after the edge at BC and its macros 453 ps after it, 197 ps of that
in the wire from one leaf buffer to a macro's clock pin, because the
placer had spread the macros over the die with their pins facing away
from each other. Since every SRAM pin is on one edge, the macros now stand
in four columns of four, in pairs facing two 22 um channels, on a 124 by
204 um die (``syn/pnr/macros_rpk_spad.tcl``). The third run repaired the
remaining 375 endpoints with 662 buffers in clock tree synthesis and
passed.

The first run of ``rpk_expseq`` stopped in synthesis, because its
micro-program ROM had grown to 512 x 108 bits, above the flow's memory
limit of that time. The limit now matches the ROM.

Earlier runs found these faults, all fixed:

* The first run of ``rpk_pwr`` failed hold at both corners. Its gated
  clock outputs were timed as data against the minimum output delay, and
  are now generated clocks with no output delay.
* The first run of ``rpk_mont`` stopped in the power grid step (``[ERROR
  PDN-0006] VSS on M6 is blocked by obstructions on M7 for u_mul_ab``),
  because the multiplier had been laid out with the flat grid and routing
  up to M7. A later run stopped in clock tree synthesis with 1,776 input
  endpoints short of hold, with minimum port delays of 50 ps from the
  ideal edge. The GDS merge of ``rpk_mont`` also stopped once, because the
  multiplier's GDS was not among the merged files, and ``config.mk`` now
  adds every block's final GDS to ``ADDITIONAL_GDS``.
* The first run of ``rpk_mont_pair`` stopped in macro placement (``[ERROR
  MPL-0045] Cannot find a balanced partitioning for the clusters``) with
  its two 239 um blocks, so its macros are placed by
  ``syn/pnr/macros_rpk_mont_pair.tcl``.

Elliptic-curve engine units
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units of ``rpk_ecc_top`` are laid out with the same ``config.mk`` and
``rpk_unit.sdc``, after the engine's units in ``make pnr``. A unit whose
name begins with ``rpk_ecc_`` takes its sources from ``rtl/rpk_ecc.f``. The
host and power control are the engine's modules with the parameters of
``rpk_ecc_top``. They are laid out as the flow variant ``ecc``
(``FLOW_VARIANT=ecc``), with those parameters given to slang (``-G Ecc=1``
and ``-G GateCount=6``) and the block's file list, and their work and
``RESULT`` lines carry the suffix ``_ecc``::

   make pnr UNIT=rpk_ecc_alu    # one unit
   make pnr UNIT=rpk_host:ecc   # a shared unit in the block's parameters
   make pnr UNIT=ecc            # every unit of the block in turn

``rpk_dma`` is the same module with the same parameters in both blocks, so
its one layout serves both. Two units are above the 40,000-cell limit and
are split at module boundaries, with no parameter reduced:

* ``rpk_ecc_rf`` holds its 256 words in eight ``rpk_ecc_rf_bank``
  instances of 32 words each (the field register file note). The bank is
  laid out as a block like ``rpk_mont_mul64`` (the platform's block grid,
  routing up to M5), and the register file places the eight banks from
  its abstract in a grid of two rows (``syn/pnr/macros_rpk_ecc_rf.tcl``),
  with the power grid of ``rpk_mont``. Every word feeds seven read
  multiplexers, so the bank has about three times the wire of a
  multiplier block per cell, and it is placed at 30 percent utilization
  and a placement density of 0.45. The register file's own die is set by
  70 percent utilization, which counts the banks, at an aspect ratio of
  0.5, which leaves channels of 15 to 20 um between the banks by our
  estimate from the bank's cell area. The register file's settings have
  not been run.
* ``rpk_ecc_mul`` places the engine's ``rpk_mont`` block twice, as
  ``rpk_mont_pair`` does, with the pair's macro placement script and power
  grid, on a 520 by 275 um die that holds the two 239 um blocks side by
  side. It needs the ``rpk_mont_mul64`` and ``rpk_mont`` layouts of the
  engine's list in the same work folder first.

Each row below is one run of ``make pnr UNIT=<unit>`` (or the flow's own
targets with the same settings, where a run was resumed) with the figures
taken as for the engine's table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Layout
     - Cells
     - Core area (um^2)
     - Utilization
     - Setup WNS at WC / BC (ps)
     - Worst hold at BC / WC (ps)
     - DRC
     - Unrouted nets
     - Run time
     - Peak memory
   * - ``rpk_ecc_mul``
     - two ``rpk_mont`` blocks
     - 6,324
     - 139,715
     - 82.2 %
     - +161.0 / +523.9
     - **-30.8** / +17.7
     - 0
     - 0
     - 29 min from clock tree synthesis on
     - 6,133 MiB
   * - ``rpk_host`` (variant ``ecc``)
     - whole
     - 11,344
     - 3,544
     - 43.3 %
     - +154.4 / +536.0
     - +16.1 / +49.7
     - 0
     - 0
     - 86 min on one core
     - 3,742 MiB
   * - ``rpk_pwr`` (variant ``ecc``)
     - whole
     - 209
     - 44
     - 50.1 %
     - +740.0 / +854.8
     - +21.0 / +47.2
     - 0
     - 0
     - 6 min
     - 931 MiB
   * - ``rpk_ecc_seq``
     - whole, routine table in gates
     - 11,475
     - 3,710
     - 40.7 %
     - +412.9 / not run
     - +17.1 / +52.0
     - 0
     - 0
     - 11 min
     - 4,850 MiB
   * - ``rpk_ecc_alu``
     - whole
     - 10,786
     - 3,408
     - 40.5 %
     - +659.5 / not run
     - +13.0 / +41.4
     - 0
     - 0
     - 12 min
     - 4,589 MiB

The utilization of ``rpk_ecc_mul`` counts its two blocks. Its layout
fails hold at BC on 155 endpoints (total -1,179 ps), every one an input pin
of an ``rpk_mont`` block fed from a unit port or a flop of the unit
(``rst_n``, ``flush``, ``len_a``, ``words``, ``slot`` and the operand
words). A block pin's hold time stands for the block's clock tree, so data
must arrive at these pins 170 to 215 ps after the edge at BC. Hold is repaired to 20 ps after clock tree synthesis and again after
global routing (``SKIP_INCREMENTAL_REPAIR = 0`` for this unit), and
detailed routing then took up to 50 ps of it. A margin of 60 ps in clock
tree synthesis stopped on the resizer's buffer limit (``RSZ-0060``). Before
n0' and s were registered in the unit, its layout missed setup after clock
tree synthesis by 273 ps on the path from ``ctl.curve`` through the curve
table to the n0' pin, and with n0' registered alone by 14 ps on the path
from ``ctl.words`` to ``ctl.ready``.

``rpk_ecc_rf_bank`` and ``rpk_ecc_rf`` have no finished layout. The bank
maps to 38,760 cells in the flow's synthesis. Its first run, at 40 percent
utilization and a density of 0.60, left 24,468 router violations after the
first iteration and 9,038 after the second, and was stopped. The second
run, at the settings above, reached clock tree synthesis with a worst
setup slack of +21.3 ps at WC, on the path from a read address input to a
read data output, which the boundary rule gives 40 percent of the period,
and was stopped there to free memory for the other layouts. ``rpk_ecc_rf``
needs the bank's abstract and was not run.

The rows of ``rpk_ecc_seq`` and ``rpk_ecc_alu`` are from runs before setup
at BC was checked, and were not run again. Their RTL and settings are
unchanged since.

Gate-level checks
-----------------

``make gls`` runs on the flat netlist of ``make synth`` (built first when it
is missing), with the macros replaced by our own models in ``syn/gls/``.
They are written from the pin lists of the platform's LEF and Liberty
files, with a clocked read like the flops of the Liberty timing. A write
to ``fakeram_256x64`` also puts the row's old contents on its output, as in
the platform's model and the wrapper's behavioral model, and a read of the
``fakeregfile_64x64`` word written on the same edge returns the old word.

* The reset check runs the netlist in Icarus with the platform's RVT cell
  models and ``empty.v``. Every flop starts from X. ``rst_n`` is held low
  for 16 cycles, the length the top-level testbench uses. A reset of one
  edge, which the interface note allows, is not run at gate level. In the
  last reset cycle every control output must be known and at the value the
  interface note gives for reset: ``pready``, ``pslverr``, every AXI valid
  and ready, ``km_req``, ``km_ready``, ``trng_ready``, ``qacceptn``,
  ``qdeny`` and ``irq`` low, and ``qactive`` high, because the reset sweep
  has not run and the block is not quiet. In the first cycle after reset
  they must still be known. A single X fails the check (``gls_reset``).
* For Verilator, Yosys reads the cell libraries with
  ``read_liberty -ignore_miss_func``, flattens the netlist into the cell
  functions and writes it out. Every net except the ports and the flop
  outputs gets a short internal name, which halved Verilator's memory on
  ``rpk_mont_mul64`` (1,024 MB against 462 MB), and every cell instance
  keeps its name. The clock gate has only a Liberty
  statetable, so it keeps its own small model, ``ICGx1_ASAP7_75t_R.v``,
  because the platform's model is built on a UDP table that Verilator does
  not read. The top-level testbench is built on that netlist with
  ``RPK_GLS`` defined, ``--x-initial unique`` and ``--x-assign unique``, and
  runs with ``+verilator+rand+reset+2``. It runs ``doc_example``
  (``gls_doc_example``) and ``rsa_crt_priv`` at 128 bits, seed 201
  (``gls_rsa_crt_priv``).

With ``RPK_GLS`` the testbench leaves out the toggle and clear monitors,
which read signals inside the design, and does not build the power tests,
which read the gated clocks and the sweep state. The bound unit checkers
are not compiled. The key scoreboard watches only ports and stays in. The
key tests read the vault through the four macro models of each bank. The
normal build is unchanged.

Verilator runs with ``-fno-dfg`` and ``--output-groups 0``, and every
generated file is compiled alone at ``-O0``, because the default grouping
at ``-Os`` had not compiled after 20 minutes. ``make gls GLS_STEPS="..."``
runs a subset of the steps ``reset``, ``netlist``, ``tb`` and ``tests``, in
that order, and the two tests run side by side.

All three checks pass on the netlist of the ``make synth`` run in the
README (``make gls``: ``gls_reset``, ``gls_doc_example`` and
``gls_rsa_crt_priv``, the last with 27 jobs in 270,000 cycles). One whole
run took 24 minutes on three cores shared with other jobs, with 3.2 GB in
its largest process, 2.78 GB of it in Verilator. A copy of the reset check
with no clock edge in reset fails on ``qactive`` and ``irq`` at X, so the
check can fail.

Limits
------

* Only setup at the slow corner is reported. Hold is checked after clock
  tree synthesis in the layout flow.
* Wires have no load model before placement, so slack is optimistic on long
  nets, most of all around the SRAM macros.
* Each unit is timed alone, with 30 percent of the period given to the far
  side of every port. Paths between units are not timed together, because
  there is no layout of the top level.
* The fake macros carry their own flat timing (218 ps clock to output,
  50 ps setup), which is not a model of a real memory compiler.
