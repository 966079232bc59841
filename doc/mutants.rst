RTL mutants
===========

We measure how well the unit testbenches catch real faults by planting
one-line faults in the RTL and running each one against a test that should
fail. These are deliberate test bugs. Each is applied to a copy of the tree
under ``build/mutants/<id>/``, never to ``rtl/``, and never through a switch
in the design.

The table ``dv/mutants/table.tsv`` holds 62 rows, 32 of the exponentiation
engine and 30 of the elliptic-curve engine, whose rows have a section of
their own below. Of the engine's rows, the first draw gave 30 rows, six of them left when the secret path and power control removed their
lines, and a later draw added a replacement of the same unit and class for
each of the six and two rows of power control. Every draw was committed
before any of its mutants ran. A row holds the file, the line number, the
class, the old and new text of the line, and the test that must catch it. A row leaves the table only if its mutant does not
build or its line is gone. A later draw (``draw.py --append <seed>``, with
``--replace <unit>:<class>`` for one line of that unit and class) only adds
rows, numbers them after the highest row, and never draws a line already in
the table.

Drawing the lines
-----------------

Candidate lines are the lines of ``rtl/host``, ``rtl/dma``, ``rtl/spad``,
``rtl/mont``, ``rtl/addinv``, ``rtl/expseq`` and ``rtl/pwr`` whose code
(comments and strings removed) contains an operator from the list below. Declarations
(ports, parameters, typedefs, signal declarations) are left out. The shared
package, the interfaces, the wrappers and the top level are not drawn from.

A line is control if its code has any of these, and datapath otherwise:

- an ``if`` or ``case`` condition, or a ``?:`` select
- a comparison, or a logical ``&&``, ``||`` or ``!``
- an assignment of the constant ``1'b0`` or ``1'b1`` (a flag)
- a name with one of these parts between underscores: state, valid, ready,
  req, gnt, grant, done, busy, en, enable, start, abort, flush, idle, fire,
  we, re, count, cnt, last, load, run, running, finish, active, pending,
  stall, hold

The draw takes 15 lines of each class. Every unit gets one line of each
class, and the other nine of each class are shared out in proportion to the
unit's candidate count (largest remainder). Within a unit and class the lines
are picked by ``shuf -n`` with a fixed random source, which the script builds
from SHA-256 of a fixed seed, so the draw can be repeated exactly on the same
RTL.

Operators
---------

The first operator of this list that applies to the line is used, at its
first place in the line:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Old
     - New
     - Note
   * - ``==``
     - ``!=``
     -
   * - ``!=``
     - ``==``
     -
   * - ``&&``
     - ``||``
     -
   * - ``||``
     - ``&&``
     -
   * - ``>=``
     - ``>``
     -
   * - ``<=``
     - ``<``
     - Only a comparison. A ``<=`` inside brackets, or after an assignment
       on the same line, is a comparison. Otherwise it is a nonblocking
       assignment and is skipped.
   * - ``<``
     - ``<=``
     - Not part of ``<<`` or ``<=``.
   * - ``>``
     - ``>=``
     - Not part of ``>>``, ``>=`` or ``->``.
   * - `` + ``
     - `` - ``
     - With a space on each side.
   * - `` - ``
     - `` + ``
     - With a space on each side.
   * - ``~``
     - removed
     -
   * - ``!``
     - removed
     - Not part of ``!=``.
   * - ``1'b1``
     - ``1'b0``
     -
   * - ``1'b0``
     - ``1'b1``
     -
   * - ``&``
     - ``|``
     - Not part of ``&&``.
   * - ``|``
     - ``&``
     - Not part of ``||`` or ``|->``.
   * - ``^``
     - ``&``
     -

Running
-------

``make mutants`` runs ``dv/mutants/run.sh``, which takes every row (or the
ids given on its command line) and runs it on its own copy of ``rtl/``,
``dv/`` and the Makefile under ``build/mutants/<id>/``. The script writes
its tasks into ``build/mutants/tasks.mk`` and runs them with make, one job
per core (``nproc``, or ``MUTANT_JOBS``):

- ``build_<bench>`` builds one unit bench on an unchanged copy
  (``build/mutants/ref_<bench>/``).
- ``reference_<n>`` runs one test of the table on that unchanged copy once
  its build is done.
- ``<id>`` applies the row's mutant to its copy and runs the row's test. It
  waits only for the build of its own bench, and an ``eqy:`` row waits for
  nothing.

Make starts the tasks in list order as their inputs are ready. The builds
come first, then the ``eqy:`` rows, then the references and mutants of each
bench. The sequencer bench leads both lists because its runs are the
longest, followed by the host, DMA and add/inv benches, whose builds are.
The elliptic-curve engine's benches follow those of the exponentiation
engine, its sequencer bench and top-level testbench first.

The test column takes four forms:

- ``unit:<unit>`` runs ``make -C dv/unit/<unit> test`` in the copy.
- ``unit:<unit>:<make arguments>`` first runs the bench's ``test`` target
  with those arguments, which select the part of the bench that kills the
  mutant (for example ``STALLS=0 CASES=modexp_pub SWEEPS= SECRET_SWEEPS=``
  on the sequencer bench). A failure there is a kill. If that part passes,
  the whole bench runs as for ``unit:<unit>``, so the verdict is the same as
  with the whole bench alone.
- ``top:<test>:<seed>[:<bits>]`` builds the top-level testbench in the copy
  and runs that one test.
- ``ecctop:<test>:<seed>[:<bits>]`` does the same with the elliptic-curve
  engine's testbench (``make ecc-tb``).
- ``eqy:<unit>`` compares the mutated unit with the unchanged one by eqy
  instead of a test, for a mutant shown to be equivalent.

Every test named in the table, and every part a row names, is also run
once on the unchanged copy. If that reference run fails, no row that uses
it gets a verdict.

A mutant is killed when its test fails: a failed check, an assertion, or
the testbench's own cycle watchdog. Each copy builds its bench under a
wall-clock limit of 3,600 s (``MUTANT_BUILD_TIMEOUT``) and then runs each
test command under a limit of 1,800 s (``MUTANT_TIMEOUT``). A build error
and a build or run past its wall-clock limit are never counted as kills.

Shared builds
~~~~~~~~~~~~~

The copies of one bench differ in one RTL line, so most of the C++ that
Verilator writes for them is the same. When ``ccache`` is installed, the
script sets Verilator's ``OBJCACHE`` to it, with one cache in
``build/mutants/ccache``. The reference build fills the cache, and each
mutant build compiles only the C++ files whose text changed. The Verilator
runtime objects are shared by every bench. The benches build with
``--output-groups 0``, because by default Verilator concatenates its output
into one file per build job, and a mutant then recompiles about half of the
bench. Without the groups, m01 recompiled one of the host bench's 43 C++
files, m02 six of them and m21 eight of the scratchpad bench's 28. Those
three rows with their two reference builds took 394 s of CPU time on two
cores, against 1,461 s with the earlier build flags (``MUTANT_JOBS=2``, both
runs side by side).

The benches are given ``ROOT`` as the relative path ``../../..``. With an
absolute ``ROOT`` every assertion and ``$display`` in the generated C++
carries the copy's own path, and no file would match the cache. The mont
and DMA benches already build from relative paths.

Without ``ccache`` the script runs the same tasks and every copy builds its
bench in full, which is slower but gives the same verdicts.

Moved lines
~~~~~~~~~~~

Edits above a row's line move it. ``dv/mutants/apply.py`` uses the row's
line when it holds the old text exactly. Otherwise it looks for the old
text as a whole line in the same file. If the text occurs exactly once, the
mutant is applied there and the run prints
``NOTE mutant_<id> <file> moved from line <a> to line <b>``. If it occurs
nowhere or on more than one line, the row prints ``RESULT FAIL mutant_<id>
line gone`` with the reason, and the row must then be taken out of the
table by hand as the rule above says. The script never rewrites the table.

When the RTL was brought to the Verible format, rows m34, m35 and m36 were
re-aligned to the formatted source (line number, and the spacing of the old
and new text), and their mutations are unchanged.

When the A operand source of ``rpk_mont`` became a port instead of a
parameter, the lines of m10, m23, m24 and m25 moved up by one. Their line
numbers in the table were corrected and their text is unchanged. Every
other row of the table holds its old text exactly on its own line. The four
rows were then run on their own (``dv/mutants/run.sh m10 m23 m24 m25`` with
``MUTANT_JOBS=2``). The mont reference run passed, every mutant was applied
at its own line with no ``moved`` note, and all four were killed by the
mont bench's assertions.

The scrub of every SRAM macro added two lines above m21 and m31, and the
split of ``rpk_expseq`` moved m34 and m35 up. Their line numbers were
corrected and their text is unchanged. The step, size and address builders
of the sequencer now sit in ``rpk_expseq_build``, whose inputs drop the
``_q`` suffix, so m36 names that file and the line
``exp_bits  = {half + 1'b1, 6'd0};``. The flops of ``rpk_addinv`` took the
``_q`` suffix, so the old and new text of m11, m26, m27 and m33 name
``op_q``, ``words_q``, ``mul_b_q``, ``acc_q`` and ``state_q``. Every one of
these nine mutations is unchanged.

Result lines
~~~~~~~~~~~~

Each row prints one line:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Line
     - Meaning
   * - ``RESULT PASS mutant_<id> killed``
     - The test failed on the mutant.
   * - ``RESULT PASS mutant_<id> equivalent``
     - eqy proved the mutated unit equivalent to the unchanged one.
   * - ``RESULT PASS mutant_<id> waived: <reason>``
     - The mutant survived and the table's waiver column gives the reason.
   * - ``RESULT FAIL mutant_<id> survived``
     - The test passed on the mutant.
   * - ``RESULT FAIL mutant_<id> build_error``
     - The copy did not build (no kill, the row leaves the table).
   * - ``RESULT FAIL mutant_<id> timeout``
     - The copy ran past the wall-clock limit (no kill).
   * - ``RESULT FAIL mutant_<id> line gone``
     - The old text is not on the row's line and not on exactly one other
       line of the file.
   * - ``RESULT FAIL mutant_<id> no_reference``
     - The test or part fails on the unchanged tree, so the row has no
       verdict.
   * - ``RESULT FAIL mutant_<id> not_proved``
     - eqy did not prove an ``eqy:`` row equivalent.
   * - ``RESULT FAIL mutant_<id> unknown_test``
     - The test column names no bench that the script knows.

The script exits non-zero on any FAIL line, including a failed reference
build or reference run.

Equivalence runs
----------------

Row m32 uses eqy (``eqy:mont``), which reads ``rpk_mont_mul64`` alone. The
eqy runs read the unit with ``read_slang`` and ``-DRPK_ASAP7``, so the
SRAM macros are black boxes (``dv/mutants/fakeram_256x64.sv``) and the proof
covers the logic around them as it is built. A unit with interface ports is
read through a flat-port shell (``rpk_spad_flat`` for the scratchpad and
``rpk_ecc_mul_flat`` for the elliptic-curve multiplier control, whose
register file macros are black boxes from
``dv/mutants/fakeregfile_64x64.sv``). Both
sides run ``prep``, ``opt -full`` and ``opt_clean -purge`` before eqy
partitions them, and the ``sat`` strategy proves each partition by
induction.

Results
-------

The first 30 rows were all killed or waived (m14) before the secret path
and power control were added. Of the 32 rows now in the table, 16 are
control and 16 datapath, and every row is caught by its own unit bench or
proved by eqy, so no top-level test is needed. The eight rows of the second
draw were run on their own, each after a reference run of its bench on the
unchanged tree: six were killed, m32 was proved equivalent and m34 survived
and is waived.

With the shared builds the whole table was run once more through
``dv/mutants/run.sh``, in two calls that split the rows by bench (host, DMA,
add/inv and scratchpad rows in one, the others in the other), on a machine
shared with other builds at a load average of 20 to 47. Every reference
run that finished passed, and the verdicts are in the table below. The
column gives the verdict of that run, and ``earlier`` marks a row whose run
did not finish in it, with the verdict of the previous full run.

.. list-table::
   :header-rows: 1
   :widths: 6 8 10 26 8 8 14 20

   * - ID
     - Unit
     - Class
     - Line
     - Old
     - New
     - Test
     - Result
   * - m01
     - host
     - control
     - ``rpk_host_decode.sv:93``
     - ``&&``
     - ``||``
     - ``unit:host``
     - killed
   * - m02
     - host
     - control
     - ``rpk_host_decode.sv:91``
     - ``&&``
     - ``||``
     - ``unit:host``
     - killed
   * - m03
     - host
     - control
     - ``rpk_host_sched.sv:62``
     - ``<=``
     - ``<``
     - ``unit:host``
     - killed
   * - m04
     - dma
     - control
     - ``rpk_dma.sv:110``
     - ``+``
     - ``-``
     - ``unit:dma``
     - killed
   * - m05
     - dma
     - control
     - ``rpk_dma_store.sv:168``
     - ``!``
     - removed
     - ``unit:dma``
     - killed
   * - m06
     - dma
     - control
     - ``rpk_dma_load.sv:144``
     - ``==``
     - ``!=``
     - ``unit:dma``
     - killed
   * - m08
     - mont
     - control
     - ``rpk_mont_gen.sv:102``
     - ``==``
     - ``!=``
     - ``unit:mont``
     - killed
   * - m10
     - mont
     - control
     - ``rpk_mont.sv:181``
     - ``||``
     - ``&&``
     - ``unit:mont``
     - killed
   * - m11
     - addinv
     - control
     - ``rpk_addinv.sv:251``
     - ``==``
     - ``!=``
     - ``unit:addinv``
     - killed
   * - m14
     - expseq
     - control
     - ``rpk_expseq_check.sv:30``
     - ``1'b0``
     - ``1'b1``
     - ``unit:expseq``
     - waived
   * - m16
     - host
     - datapath
     - ``rpk_host_sched.sv:197``
     - ``+``
     - ``-``
     - ``unit:host``
     - killed
   * - m17
     - host
     - datapath
     - ``rpk_host_decode.sv:120``
     - ``+``
     - ``-``
     - ``unit:host``
     - killed
   * - m18
     - dma
     - datapath
     - ``rpk_dma_write.sv:99``
     - ``+``
     - ``-``
     - ``unit:dma``
     - killed
   * - m19
     - dma
     - datapath
     - ``rpk_dma_load.sv:279``
     - ``+``
     - ``-``
     - ``unit:dma``
     - killed
   * - m20
     - dma
     - datapath
     - ``rpk_dma_load.sv:231``
     - ``-``
     - ``+``
     - ``unit:dma``
     - killed
   * - m21
     - spad
     - datapath
     - ``rpk_spad.sv:392``
     - ``1'b1``
     - ``1'b0``
     - ``unit:spad``
     - killed (earlier)
   * - m22
     - mont
     - datapath
     - ``rpk_mont_gen.sv:141``
     - ``+``
     - ``-``
     - ``unit:mont``
     - killed
   * - m23
     - mont
     - datapath
     - ``rpk_mont.sv:416``
     - ``+``
     - ``-``
     - ``unit:mont``
     - killed
   * - m24
     - mont
     - datapath
     - ``rpk_mont.sv:42``
     - ``&``
     - ``|``
     - ``unit:mont``
     - killed
   * - m25
     - mont
     - datapath
     - ``rpk_mont.sv:260``
     - ``+``
     - ``-``
     - ``unit:mont``
     - killed
   * - m26
     - addinv
     - datapath
     - ``rpk_addinv.sv:257``
     - ``-``
     - ``+``
     - ``unit:addinv``
     - killed
   * - m27
     - addinv
     - datapath
     - ``rpk_addinv_newton.sv:82``
     - ``-``
     - ``+``
     - ``unit:addinv``
     - killed
   * - m28
     - addinv
     - datapath
     - ``rpk_addinv_dp.sv:78``
     - ``+``
     - ``-``
     - ``unit:addinv``
     - killed
   * - m29
     - expseq
     - datapath
     - ``rpk_expseq_recoder.sv:94``
     - ``^``
     - ``&``
     - ``unit:expseq``
     - killed
   * - m31
     - spad
     - control
     - ``rpk_spad.sv:301``
     - ``1'b1``
     - ``1'b0``
     - ``unit:spad``
     - killed (earlier)
   * - m32
     - mont
     - control
     - ``rpk_mont_mul64.sv:30``
     - ``<``
     - ``<=``
     - ``eqy:mont``
     - equivalent
   * - m33
     - addinv
     - control
     - ``rpk_addinv.sv:363``
     - ``==``
     - ``!=``
     - ``unit:addinv``
     - killed
   * - m34
     - expseq
     - control
     - ``rpk_expseq.sv:392``
     - ``1'b0``
     - ``1'b1``
     - ``unit:expseq``
     - waived
   * - m35
     - expseq
     - control
     - ``rpk_expseq.sv:395``
     - ``1'b0``
     - ``1'b1``
     - ``unit:expseq``
     - killed
   * - m36
     - expseq
     - datapath
     - ``rpk_expseq.sv:213``
     - ``+``
     - ``-``
     - ``unit:expseq``
     - killed
   * - m37
     - pwr
     - control
     - ``rpk_pwr.sv:78``
     - ``||``
     - ``&&``
     - ``unit:pwr``
     - killed
   * - m38
     - pwr
     - datapath
     - ``rpk_pwr.sv:48``
     - ``1'b0``
     - ``1'b1``
     - ``unit:pwr``
     - killed

Survivors
---------

Second draw:

- m32 (``rpk_mont_mul64``, ``k <= Limbs``). The extra iteration indexes past
  the last limb of both operands and of the piece array, so the read is out
  of range and the write is dropped. eqy proves the mutated multiplier
  equivalent to the unchanged one.
- m34 (``rpk_expseq``, reset value of ``timeout_on_q``). Every job start
  loads the flag before any TRNG wait can read it, so its reset value can
  never be seen. The row is waived with that reason, for the same reason as
  m14.
- m33 (``rpk_addinv``, ``gnt`` only while busy) first ran into the
  wall-clock limit, because the add/inv bench waited for a grant with no
  cycle limit. The bench now stops with a failure after 20 million cycles
  (a full run takes about 2.4 million), and m33 is killed by that watchdog.

First draw:

Two rows survived their unit bench on the first run, and one could not be
decided. m09 and m13 later left the table with their lines.

- m09 (``rpk_mont``, ``t_re``). With ``&&`` turned into ``||`` the T file is
  read in every slot that is not a prologue or first-iteration slot, and in
  every idle cycle. No result changes, because every extra read lands in a
  cycle whose data is never used. We added a bound assertion to the
  multiplier bench (``rpk_mont_idle_check``), which fails if either
  accumulator file is read while its instance is not busy, because such a
  read costs power and is never needed. The unchanged tree passes it and m09
  now fails it.
- m14 (``rpk_expseq_check``, reset value of ``length_bad``). The flag is
  cleared in the cycle a job starts, and only the routines read it, so its
  reset value can never be seen. The row is waived with that reason. No
  eqy run was made for it, because the two sides differ in a register's
  reset value and only a reachability argument shows that the difference
  is masked, which eqy's partition induction does not supply.
- m13 (``rpk_expseq``, ``quiet``). The sequencer never finishes, the first
  case fails on its cycle watchdog, and the bench then waited for
  ``job.idle`` with no cycle limit, so the run hung until the wall-clock
  limit. We added an idle watchdog to the sequencer bench, which stops the
  run once ``job.idle`` stays low for twice the per-case watchdog. The
  unchanged tree passes, and m13 is now killed in about two minutes.

m21 (``rpk_spad``, ``key_bank``) is killed by the scratchpad bench, which
forces the vault write port from the testbench. In the design as built the
port is tied off (``key_write_valid`` is 0), and an eqy run of the runner's
``eqy:spad`` route proves the mutated scratchpad equivalent to the unchanged
one. The same route fails to prove m07 (``km_ready`` tied high), as it must.
The bench verdict stands in the table.

Elliptic-curve engine
---------------------

The rows m39 to m68 come from a draw of their own, ``draw.py --block ecc
--append ruacana-pke-ecc-mutants-1``, with the operators, the class rule
and the shares of the engine's draw. The units share ``rtl/ecc``, so each
one names its files:

.. list-table::
   :header-rows: 1
   :widths: 16 54 15 15

   * - Unit
     - Files
     - Control lines
     - Datapath lines
   * - ecc_rf
     - ``rpk_ecc_rf.sv``
     - 17
     - 1
   * - ecc_mul
     - ``rpk_ecc_mul.sv``, ``rpk_mont_gen.sv``
     - 53
     - 3
   * - ecc_alu
     - ``rpk_ecc_alu.sv``
     - 80
     - 21
   * - ecc_seq
     - ``rpk_ecc_seq.sv``, ``rpk_ecc_seq_issue.sv``,
       ``rpk_ecc_seq_scalar.sv``
     - 194
     - 16
   * - ecc_rom
     - ``rpk_ecc_rom.sv``
     - 1
     - 0
   * - ecc_decode
     - ``rpk_ecc_decode.sv``
     - 20
     - 1

The write loop of m39 has since moved with the storage into
``rpk_ecc_rf_bank.sv``, and the row names the line there, with the same
fault.

The slot generator ``rpk_mont_gen`` is shared with the exponentiation
engine. It is drawn under ecc_mul too, because the field multipliers run on
it, and its lines already in the table (m08 and m22) are not drawn again.
The packages, the interfaces and ``rpk_ecc_top`` are not drawn from. The
routine table has a single candidate line, because its entries are function
calls with no operator. The draw gave 15 control and 15 datapath rows.

The register file has no bench of its own, and the multiplier bench holds
it, so its rows use ``unit:ecc_mul``. The decode has no unit bench, so its
rows use ``ecctop:ecc_err_decode:801:256``, which runs every decode reject
on P-256 in under a second. Every other row uses its own unit bench, or the
route given for it below.

The rows were first run while the sequencer bench failed its abort cases at
a stall rate of 60 (assertion ``a_alu_held``, a checker fault since fixed),
so they ran the bench at stall rates 0 and 20 only. ``dv/mutants/run.sh``
now runs the whole bench, and ``make mutants`` runs every row again.

All 30 rows were run together (``MUTANT_JOBS=4 bash dv/mutants/run.sh m39
... m68``), each after a reference run of its test on the unchanged tree.
28 were killed, m40 was proved equivalent and m51 survived and is waived.

The operand span check of m53 and m68 was drawn in ``rpk_ecc_decode`` and
later moved into the function ``span_bad`` of ``rpk_host_pkg``, which both
decodes call. The two rows now name that file and line with the same old
and new text, and their test still runs on the elliptic-curve engine's
decode. A mutant there also reaches the engine's decode, which their test
does not run. Both were killed again after the move (``dv/mutants/run.sh
m53 m68``).

.. list-table::
   :header-rows: 1
   :widths: 6 8 10 26 8 8 14 20

   * - ID
     - Unit
     - Class
     - Line
     - Old
     - New
     - Test
     - Result
   * - m39
     - ecc_rf
     - control
     - ``rpk_ecc_rf_bank.sv:26``
     - ``>=``
     - ``>``
     - ``unit:ecc_mul``
     - killed
   * - m40
     - ecc_mul
     - control
     - ``rpk_ecc_mul.sv:134``
     - ``1'b1``
     - ``1'b0``
     - ``eqy:ecc_mul``
     - equivalent
   * - m41
     - ecc_mul
     - control
     - ``rpk_mont_gen.sv:76``
     - ``==``
     - ``!=``
     - ``unit:ecc_mul``
     - killed
   * - m42
     - ecc_alu
     - control
     - ``rpk_ecc_alu.sv:321``
     - ``1'b0``
     - ``1'b1``
     - ``unit:ecc_alu``
     - killed
   * - m43
     - ecc_alu
     - control
     - ``rpk_ecc_alu.sv:113``
     - ``!=``
     - ``==``
     - ``unit:ecc_alu``
     - killed
   * - m44
     - ecc_alu
     - control
     - ``rpk_ecc_alu.sv:68``
     - ``!``
     - removed
     - ``unit:ecc_alu``
     - killed
   * - m45
     - ecc_seq
     - control
     - ``rpk_ecc_seq.sv:402``
     - ``1'b0``
     - ``1'b1``
     - ``unit:ecc_seq``
     - killed
   * - m46
     - ecc_seq
     - control
     - ``rpk_ecc_seq_issue.sv:119``
     - ``1'b1``
     - ``1'b0``
     - ``unit:ecc_seq:rom``
     - killed
   * - m47
     - ecc_seq
     - control
     - ``rpk_ecc_seq_issue.sv:336``
     - ``1'b1``
     - ``1'b0``
     - ``unit:ecc_seq``
     - killed
   * - m48
     - ecc_seq
     - control
     - ``rpk_ecc_seq.sv:336``
     - ``&&``
     - ``||``
     - ``unit:ecc_seq``
     - killed
   * - m49
     - ecc_seq
     - control
     - ``rpk_ecc_seq.sv:273``
     - ``==``
     - ``!=``
     - ``unit:ecc_seq``
     - killed
   * - m50
     - ecc_seq
     - control
     - ``rpk_ecc_seq.sv:186``
     - ``!``
     - removed
     - ``unit:ecc_seq``
     - killed
   * - m51
     - ecc_rom
     - control
     - ``rpk_ecc_rom.sv:146``
     - ``1'b1``
     - ``1'b0``
     - ``unit:ecc_rom``
     - waived
   * - m52
     - ecc_decode
     - control
     - ``rpk_ecc_decode.sv:44``
     - ``==``
     - ``!=``
     - ``ecctop:ecc_err_decode:801:256``
     - killed
   * - m53
     - ecc_decode
     - control
     - ``rpk_host_pkg.sv:123``
     - ``!=``
     - ``==``
     - ``ecctop:ecc_err_decode:801:256``
     - killed
   * - m54
     - ecc_rf
     - datapath
     - ``rpk_ecc_rf.sv:45``
     - ``-``
     - ``+``
     - ``unit:ecc_mul``
     - killed
   * - m55
     - ecc_mul
     - datapath
     - ``rpk_ecc_mul.sv:139``
     - ``1'b0``
     - ``1'b1``
     - ``unit:ecc_mul``
     - killed
   * - m56
     - ecc_mul
     - datapath
     - ``rpk_mont_gen.sv:144``
     - ``+``
     - ``-``
     - ``unit:ecc_mul``
     - killed
   * - m57
     - ecc_alu
     - datapath
     - ``rpk_ecc_alu.sv:122``
     - ``+``
     - ``-``
     - ``unit:ecc_alu``
     - killed
   * - m58
     - ecc_alu
     - datapath
     - ``rpk_ecc_alu.sv:124``
     - ``-``
     - ``+``
     - ``unit:ecc_alu``
     - killed
   * - m59
     - ecc_alu
     - datapath
     - ``rpk_ecc_alu.sv:429``
     - ``^``
     - ``&``
     - ``unit:ecc_alu``
     - killed
   * - m60
     - ecc_alu
     - datapath
     - ``rpk_ecc_alu.sv:44``
     - ``+``
     - ``-``
     - ``unit:ecc_alu``
     - killed
   * - m61
     - ecc_alu
     - datapath
     - ``rpk_ecc_alu.sv:35``
     - ``+``
     - ``-``
     - ``unit:ecc_alu``
     - killed
   * - m62
     - ecc_alu
     - datapath
     - ``rpk_ecc_alu.sv:79``
     - ``+``
     - ``-``
     - ``unit:ecc_alu``
     - killed
   * - m63
     - ecc_seq
     - datapath
     - ``rpk_ecc_seq_issue.sv:404``
     - ``+``
     - ``-``
     - ``unit:ecc_seq``
     - killed
   * - m64
     - ecc_seq
     - datapath
     - ``rpk_ecc_seq_issue.sv:356``
     - ``~``
     - removed
     - ``unit:ecc_seq``
     - killed
   * - m65
     - ecc_seq
     - datapath
     - ``rpk_ecc_seq_issue.sv:400``
     - ``+``
     - ``-``
     - ``unit:ecc_seq``
     - killed
   * - m66
     - ecc_seq
     - datapath
     - ``rpk_ecc_seq_scalar.sv:50``
     - ``+``
     - ``-``
     - ``unit:ecc_seq``
     - killed
   * - m67
     - ecc_seq
     - datapath
     - ``rpk_ecc_seq_scalar.sv:82``
     - ``^``
     - ``&``
     - ``unit:ecc_seq``
     - killed
   * - m68
     - ecc_decode
     - datapath
     - ``rpk_host_pkg.sv:122``
     - ``+``
     - ``-``
     - ``ecctop:ecc_err_decode:801:256``
     - killed

Three rows survived their unit bench on the first run:

- m40 (``rpk_ecc_mul``, the ``en`` field of the multiplier configuration).
  ``rpk_mont`` never reads ``cfg.en``, which only the exponentiation
  engine's pair control uses to start an instance. The ``eqy:ecc_mul`` route
  reads ``rpk_ecc_mul`` with both multiplier instances through
  ``rpk_ecc_mul_flat`` and proves the mutant equivalent (6,088 partitions,
  194 s). The same route fails to prove m55 (``a_from_q`` tied high), as it
  must.
- m46 (``rpk_ecc_seq_issue``, ``read_b`` of ``ALU_EQ``). The routine table
  of the sequencer bench has one equality test, and nothing writes its
  second register. The real routine table compares registers that products
  have just written, and with it the checker's hazard assertion
  ``a_alu_hazard`` fails ("register 17 read before unit 1 wrote it"). The
  row's test is ``unit:ecc_seq:rom``, which adds the bench's ``rom``
  target, the real table against the unit models.
- m51 (``rpk_ecc_rom``, ``with_next`` of ``mont1_pair``) is waived. In the
  inversion of Z, the multiply of a set exponent bit and the square start
  together. Neither product uses a register the other writes, so issuing
  them one cycle apart gives the same results. The instruction model of
  ``dv/unit/ecc_rom/rom_check.py`` counts 4 cycles more per job on P-256
  and P-384 and 3 more on Ed25519, the same in every job of a curve because
  the exponent p - 2 is fixed. On the mutant the routine-table bench and
  the sequencer bench's ``rom`` target both pass. No eqy run was made,
  because the mutant changes timing and is not equivalent.

Limits
------

- CI must run all six targets within 30 minutes on 8 cores and within 90
  minutes on 2 cores. In full runs of ``.ci/run`` on the same tree,
  ``make mutants`` took 737 s with eight jobs, 893 s with five, 1,337 s
  with three and 2,068 s with two, each time with 29 rows killed, m32
  proved equivalent and the two waived rows surviving. In the five-job run
  each row took 5 to 192 s from its copy to its verdict, build included,
  and ccache counted 360 hits and 163 misses. The README gives the CI
  figures.
- The 30 rows of the elliptic-curve engine took 326 s with four jobs and
  585 s with two (``dv/mutants/run.sh m39 ... m68``), each time from an
  empty compiler cache and with the six reference runs, on a machine shared
  with other builds at a load average of about 10. The longest tasks are the
  eqy run of m40 (about 200 s) and the sequencer bench's ``rom`` target on
  the unchanged tree (about 130 s with its build). Added to the 2,068 s of
  the engine's rows, ``make mutants`` should take about 2,650 s on two
  cores. That sum was not measured in one run.
- Earlier runs on a machine kept at a load average of 20 to 47 by other
  builds took far longer: 705 to 767 s on 8 cores when every copy built its
  bench from scratch, and up to 1,848 s for the host reference build alone.
  The sequencer bench runs longest, and the two waived rows and its
  reference run the whole bench.
- No row names a part of its bench yet. Every killed row of the sequencer
  bench fails in a case file of the first stall pass, so a named part would
  save little.
- Nine rows ran past the 15-minute wall-clock limit of the first run: m05,
  m06, m18, m19, m20, m26, m27 and m28 while still building, and m13 while
  running. The limit is now 30 minutes for a run and 60 minutes for a
  build.
- The sequencer bench failed on the unchanged tree during the first run
  (abort sweep case ``pub_s1_e65537_abort604`` gave status 00 where 21 was
  expected), and the DMA bench failed on the unchanged tree in one rerun (a
  valid or ready output high in reset). Those verdicts were dropped, and the
  rows were run again once the benches passed on the unchanged tree.
