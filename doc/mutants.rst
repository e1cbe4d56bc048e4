Mutation testing
================

A mutant is a copy of the source tree in which exactly one RTL line has been
changed by a simple operator fault, such as ``==`` turned into ``!=`` or a
``!`` dropped. Each mutant is a deliberate test bug. It is applied only to a
copy under the build folder, never to the product, and it is run against the
unit test named for it. The test must fail on the mutant, which shows that the
test would catch a fault of that kind on that line.

The mutant table
----------------

The mutants are listed in ``dv/mutants/mutants.tsv``, one row each with the
unit, whether the line is control or data logic, the file and line, the old
text, the new text, the unit test suite that must catch it, and a targeted
command for CI (``-`` when the row has none yet). The rows are drawn by
``scripts/mutants.py``, which takes every candidate line of the unit's files,
shuffles them once with ``shuf`` from a fixed seed, takes equal numbers of
control and data lines, and applies the first operator from a fixed list that
fits the line. A draw names the unit, its test, the number of rows and the
unit's source files:

.. code-block:: bash

   python3 scripts/mutants.py --unit UNIT --test TEST --command COMMAND --count N FILE...

A draw numbers its rows from the highest existing row at or above
``--first`` (default 1), so that draws made side by side can use separate
ranges. It skips a line that a row already names, by its number or, after
edits moved the line, by its text. With an odd count the extra row goes to
the kind, control or data, that the table holds fewer of.

The table is committed before any run. Later draws only add rows. A row leaves
the table only if its mutant does not build or its line no longer exists, and
the reason is given here. The specification's target is 30 rows across the
units. Rows M01 to M15 cover the decoder core and the code memory, M16 to M25
the DMA engine, the unload unit and the control block, M26 to M30 the receive
path, M31 replaces M20, M36 to M41 cover the dispatcher's fault
recovery, M42 to M44 cover the ARQ combiner (``dv/rx/run_arq.sh``), M45 to
M49 the unload kill, M55 to M59 the return buffer credit and control of the
read engine, M50, M51 and M53 the fault event queues of the reorder buffer
and the cores (M52 left the table because it does not build), and M65 to M79
the transmit path around the encoder core (``dv/enc/run_encoder.sh``).

Running the mutants
-------------------

You run every row with ``make mutants``, or a subset with the runner directly:

.. code-block:: bash

   scripts/mutants.sh build/mutants            # every row
   scripts/mutants.sh build/mutants code       # the code memory rows
   MUTANT_IDS="M04 M09" scripts/mutants.sh build/mutants

For each row the runner copies ``rtl``, ``dv``, ``scripts`` and the
``Makefile`` into ``build/mutants/<id>/tree``. It then finds the old text in
the named file, as the exact stripped line nearest to the recorded line number
because the number can drift as the file is edited, and puts the new text in
its place. The copy must differ from the working tree in exactly one line
(``mutant.diff`` holds the diff). The row's test then runs inside the copy
with its own build folder, and its output goes to ``test.log``. The decoder
core vectors are written once by the reference model and shared by every core
mutant.

Before the mutants, the runner runs each test once on an unmutated copy
(``BASELINE_core``, ``BASELINE_code`` and so on). A kill only counts when the
same test passes on the product. A failing baseline fails the run, and every
kill by that test counts as a failure.

.. list-table::
   :header-rows: 1

   * - variable
     - default
     - meaning
   * - ``MUTANT_JOBS``
     - 4
     - mutants run at once, each limited to its share of the CPUs
   * - ``MUTANT_TIMEOUT``
     - 2400
     - CPU-time limit of each process of one test run in seconds, with four
       times as much wall-clock time as a backstop
   * - ``MUTANT_IDS``
     - every row
     - space-separated row ids to run
   * - ``SEED``
     - 1
     - simulation seed passed to the tests
   * - ``MUTANT_SCHEMATA_OPT``
     - ``-O0``
     - compiler optimisation of the shared schemata builds (``--ci`` only)

Mutants in CI
-------------

``make ci`` runs ``scripts/mutants.sh --ci`` (also ``make mutants-ci``) beside
the tests, and its result is one line of the closing summary. It runs only the
rows that have a targeted command, each against that command instead of the
whole suite, with a limit of 1500 seconds of CPU per process, and it leaves
the committed record alone. A row gets a command once its unit's tests pass, so a
row without one has its unit's suite failing or no short test yet.

A command is a shell command that runs in the root of the mutated copy and
ends with the usual ``N passed, M failed`` line. It sees ``BUILD`` (the row's
own build folder), ``SEED`` and ``VECTORS`` (decoder-core vectors written once
by the reference model), for example ``dv/ctrl/run.sh $BUILD $SEED``. Each
distinct command also runs once on an unmutated copy, and a kill only counts
when that baseline passes. With ``--ci``, ``MUTANT_JOBS`` defaults to the
number of cores and ``MUTANT_TIMEOUT`` to 1500. The limit only catches a hang,
because a targeted test ends by its own verdict or cycle watchdog in seconds,
but the build of every row and baseline shares the machine with the tests.

A row whose command reads ``equiv MODULE FILELIST [OPTION...]`` is not
simulated. The runner proves the module of the mutated copy equivalent to the
product's (files from the list, read by slang with the options and flattened,
and the register file macros of the RAM wrapper read from the ASAP7 Liberty
files as black boxes) with Yosys's equivalence passes: ``equiv_make``,
``equiv_simple -seq 2``, ``equiv_induct -seq 2`` and ``equiv_status
-assert``. Each side is cleaned with ``opt_clean -purge`` before the pairing,
so that a net that drives nothing (a tie-off reduction such as
``unused_flip``) is not compared. These are the SAT and induction proofs that ``eqy``
runs on each of its partitions. ``eqy`` itself splits a module into one
partition per output and register bit, and on the gearbox it ran past the
runner's limit, so the runner proves the whole module at once. A proof gives
``EQUIVALENT``, which counts as a pass, and a failed proof leaves the row a
survivor. Its baseline proves the unmutated copy equivalent, which shows that
the flow runs.

Every row ends in one of the results below. The runner prints one ``PASS`` or
``FAIL`` line per row and closes with ``N passed, M failed``.

.. list-table::
   :header-rows: 1

   * - result
     - meaning
     - counted as
   * - ``KILLED``
     - the test ran and reported a failure, including its cycle watchdog or a
       bound checker's assertion
     - pass
   * - ``SURVIVED``
     - the test passed on the mutant, or its equivalence was not proved
     - fail
   * - ``EQUIVALENT``
     - the mutated module was proved equivalent to the product's
     - pass
   * - ``TIMEOUT``
     - the CPU-time or wall-clock limit ended the test, which is no kill
     - fail
   * - ``ERROR``
     - the copy differed in more than one line, or the test gave no verdict
     - fail
   * - ``NOT_BUILT``
     - the mutated copy did not compile, which is no kill
     - listed, the row leaves the table
   * - ``LINE_GONE``
     - the old text is no longer in the file
     - listed, the row leaves the table

The runner writes ``build/mutants/results.tsv`` and updates the committed
record ``dv/mutants/results.tsv`` with the rows that ran. The record keeps
the first failing check of each kill, so you can see what caught it. A run
with ``--ci`` leaves the record alone. The results of M58, M65 to M79, M85,
M95, M124, M126, M134 and M143 to M173 in the record come from such runs in this release, and
were copied from the runs' own ``results.tsv``.

Shared schemata builds
----------------------

Most of the CPU time of a row used to go into compiling its testbench, and
very little into the targeted test itself. With ``--ci`` the runner
therefore builds each test script's testbenches once for all of the
script's rows, from a generated copy that carries every row's change behind
a run-time selection (a mutant schema). The product RTL has no such
selection; it exists only in the copy under the build folder.

For each test script (``dv/ctrl/run.sh``, ``dv/core/run.sh``,
``dv/mutants/run_top.sh`` and so on) the script's first baseline writes a
copy of ``rtl``, ``dv``, ``scripts`` and the ``Makefile`` into
``build/mutants/schemata/<script>/tree``, in which
``scripts/mutant_schemata.py`` rewrites the line of every row of that script
that it can make selectable. It finds each line exactly as the one-line
runner does (the nearest exact match of the stripped old text). Each
rewritten module gets a module variable ``crn_mutant_sel``, which an initial
block reads once from the plusarg ``+crn_mutant=N`` and leaves at 0 without
it. Row M123 is selected by ``+crn_mutant=123``, and with no selection the
copy behaves as the product. ``rows.tsv`` in the script's folder lists each
row with its verdict (selectable or not, and why) and its generated line.

.. list-table::
   :header-rows: 1

   * - old line
     - generated line
   * - a statement ``x = e;``, ``x <= e;`` or ``return e;``, also behind a
       case label or an unchanged ``if (...)`` or ``else`` on the same line
     - ``begin if (crn_mutant_sel == N) NEW else OLD end``
   * - ``assign x = e;`` with the same left side
     - ``assign x = (crn_mutant_sel == N) ? (e_new) : (e_old);``
   * - an ``if`` or ``else if`` header with the same tail
     - ``if ((crn_mutant_sel == N) ? (c_new) : (c_old)) begin``
   * - anything else, when the change lies inside one parenthesised
       expression, or is a literal or a name with its unary operator
     - that operand becomes ``((crn_mutant_sel == N) ? (new) : (old))``

Rows on the same line chain their selections. A port connected to an
expression (M169) or a literal (M80) is an input, so its expression becomes
the operand. A change that does not fit one of these forms keeps its own
build. Of the 203 rows with a simulation command, 162 run on the schemata
builds. These keep their own:

.. list-table::
   :header-rows: 1

   * - rows
     - reason
   * - M24, M28, M30, M37, M40, M48, M49, M67, M70, M88, M91, M107, M122,
       M130, M136, M139, M147, M148, M165, M167, M201, M202, M224, M225,
       M226, M228, M240
     - the changed operator joins operands on other lines of a multi-line
       expression, or the change is not one whole operand
   * - M170, M273
     - a parameter override, and a port connected to a plain signal, which
       can be an output
   * - M266
     - a ``for`` statement
   * - M05
     - the line lies in a package function, which has no module variable to
       read
   * - M82, M90, M92, M125, M163
     - the generated line fails ``-Wall``, as the one-line mutant does, see
       below
   * - M149, M151, M158, M159, M160
     - the line is gone, so the row is ``LINE_GONE`` as before

The first baseline of each script builds its testbenches from the copy into
``build/mutants/schemata/<script>/build``, at ``-O0`` (``MUTANT_SCHEMATA_OPT``
sets another level). The other baselines of the script run one after another
and reuse that build, or add a testbench that the first one did not need.
Each row then links the compiled testbench folders into its own build folder
and runs its own command in the copy with ``CRN_PREBUILT=1`` and
``CRN_SIM_PLUSARGS=+crn_mutant=N``. Every unit test script and
``dv/top/run.sh`` honour the two variables: the first skips the Verilator
build when the testbench binary is already there, and the second is added
to every simulation's plusargs. ``dv/top/run.sh`` already reuses an
up-to-date build by itself. A row's logs, vectors and coverage files go to
its own folder, and only the compiled testbench is shared, so rows side by
side never write the same file. A row is still applied to a copy of its
file in ``build/mutants/<id>/copy``, which must differ from the product in
exactly one line (``mutant.diff``), and its verdict is judged as before.

A schemata build must pass ``-Wall`` as the product does, but some one-line
mutants are warnings themselves (a compare that is always true, or a
narrowing cast). When a baseline's build fails, the runner reads the build
logs for file and line references, takes the rows on the named generated
lines out of the copy, generates it again and rebuilds. Those rows then
build on their own, where their one-line mutants fail the same warning, and
they stay ``NOT_BUILT``. A failed build that names no generated line takes
every row of the script out.

The limits are unchanged: 1500 s of CPU per process with ``--ci``, and
eight times as much wall-clock time. A row on a schemata build only
simulates (the 158 such rows of the run below used 50 s of CPU in all), and
the backstop still allows a top-level baseline's build to wait for a core on
a 2-core machine. A baseline that builds again after taking rows out gets
the same limits for each attempt.

The rows that keep their own build run as before. The runner copies the
tree into ``build/mutants/<id>/tree``, compiles the generated model and the
Verilator runtime at ``-O0``, and passes every compile through ``ccache``
(installed by ``.ci/run`` from the Debian package), with one cache under
``build/mutants/ccache`` (``CRN_CCACHE_DIR`` names another). Rows of the same
testbench find each other's unchanged objects in the cache. The runner
prints the cache's hits and misses, the CPU time of every row and baseline,
and their sum. Without ``ccache`` it says so and compiles every file.

The rows that run top-level tests take the options of ``make test``'s own
top-level builds, coverage and optimisation included, because ``make ci``
shares its cache with those builds (``build/ccache``). With
``MUTANT_TOP_GATE`` set, as ``make ci`` sets it, these rows and their
baselines wait until that file exists, which ``dv/top/run.sh all`` makes
once its builds are done.

The baselines run on the schemata build with no selection, not on a separate
product build. A separate build would cost one more testbench build per
script, and the copy at selection 0 was proved equivalent to the product for
every rewritten module (see below), so a pass there is a pass on the
product. The exception is a baseline after a script's first one whose rows
all keep their own build, such as ``tx_read_errors`` for M170: no row would
use a schemata build of its testbench, so it runs in a plain copy of the
product like those rows, and at top level its build finds the objects of
``make test``'s build of the same testbench in the shared cache. Built from
the copy, that baseline compiled the whole 256-lane top-level testbench
(about 470 s of CPU in the CI run of the release before). ``make mutants`` (without ``--ci``) does not use the schemata. Each
row there runs its unit's whole suite in its own copy, as before.

Proof of the generator
~~~~~~~~~~~~~~~~~~~~~~

``dv/mutants/prove_schemata.py`` checks the generator with Yosys. It is not
part of CI, because its proofs cost more CPU than the builds they save, and
it must be run again when the generator or a rewritten module changes. For
each test script it generates the copy with every row that the generator
makes selectable, with ``crn_mutant_sel`` a constant instead of the plusarg,
and proves two things per module, with ``read_slang`` (every other module a
black box, default parameters), ``prep``, ``flatten``, ``equiv_make``,
``equiv_struct``, ``equiv_simple -seq 2``, ``equiv_induct -seq 2`` and ``equiv_status
-assert``:

* each rewritten module at selection 0 is equivalent to the product's module,
* each row's module at selection N is equivalent to the row's one-line
  mutant of the product file.

The proof was run once for this release, with the generator as committed
(the selection-0 proofs of ``crn_top`` and ``crn_stats`` again after M169
and M80 became selectable):

.. list-table::
   :header-rows: 1

   * - check
     - result
   * - selection 0 against the product, 45 rewritten modules
     - 44 proved at their default parameters. ``crn_enc_core`` did not finish
       in 600 s and was proved with ``--parameter crn_enc_core:LANES=16``.
   * - selection N against the one-line mutant, 166 rows
     - 165 proved, the 10 rows of ``crn_enc_core`` at 16 lanes. M125's
       one-line mutant does not elaborate (a cast to zero bits), which is
       also why it does not build, and the runner takes it out of the copy.
   * - the product against M109's mutant, to show that the check can fail
     - not proved (8 unproven cells), as it must be

The 166 rows include the five that the build takes out (M82, M90, M92,
M125, M163). A proof compares the module alone at its default parameters,
so it does not show that a narrower instance behaves the same. The full run
below, in which every row kept the result class that this guide gives it,
covers the instances that the testbenches build.

.. code-block:: bash

   python3 dv/mutants/prove_schemata.py --jobs 2                  # every row
   python3 dv/mutants/prove_schemata.py --part zero M32 M33       # selection 0 only

CPU time of the CI step
-----------------------

The whole step was run once in one piece with the schemata builds, with
``MUTANT_JOBS=2 scripts/mutants.sh --ci build/mutants`` in a fresh build
folder. The machine was shared and loaded (a load average between 15 and
35 on 8 cores), and the run had its own empty compiler cache, without the
objects of ``make test``'s top-level builds that ``make ci`` shares. Every
row gave the result class that this guide gives it: 191 killed, 8 proved equivalent,
the two waivers M27 and M39, and M82, M90, M92, M125 and M163 (not built)
and M149, M151 and M158 to M160 (line gone) leave the table. All 61
baselines passed. The step used 5,403 s of CPU and 51 minutes of wall-clock
time, against 6,621 s of CPU in the last clean ``make ci`` run.

.. list-table::
   :header-rows: 1

   * - part of the run
     - CPU time (s)
   * - 59 baselines of the unit scripts, which build the schemata testbenches
     - 815
   * - 158 rows on the schemata builds
     - 50
   * - 50 rows on their own builds, equivalence and line-gone rows included
     - 724
   * - two top-level baselines and the three top-level rows
     - 3,813

That run used an earlier generator, which put no waiver on the selection
variable. M168's line lies in a generate branch that the default top-level
build leaves out, so that build failed ``UNUSEDSIGNAL`` on the variable, and
all three top-level rows took their own builds (M168 707 s, M169 788 s, and
140 s for the failed attempt). It also left M80 and M169 on their own
builds. The generator now waives the warning and selects both rows. A
Verilator lint of the top-level copy in the default and ``no_encoder_arq``
builds passed, and the statistics rows ran again with M80 selected (63 s,
every row as recorded). The top-level rows and the whole step have not been
run again with it. The runner file was also edited while the run was in
progress, which stopped its closing tally, so the tally above was taken
again from the rows' result files by the same code.

The schemata builds compile at ``-O0``, as the rows' own builds do, because
the targeted tests are short. The rows and baselines of ``dv/ctrl/run.sh`` and
``dv/enc/run_encoder.sh`` (50 rows on the schemata builds, 13 baselines)
were run once at each level, each time with an empty cache and
``MUTANT_IDS`` set to those rows. At ``-O1`` (in the full run above) the
baselines used 163 s and the rows 19 s, and at ``-O0`` (one at a time) the
baselines used 74 s and the rows 79 s, 152 s against 182 s in all. The full
run above still used ``-O1``.

The figures below were measured before the schemata builds, when every row
compiled its own testbench. They give the CPU time of rows and baselines
run with ``scripts/mutants.sh --ci`` (``MUTANT_IDS`` set to the rows, two at
a time, with the cache filled by each testbench's first baseline), and of the
product's testbenches run a second time on their finished build.

.. list-table::
   :header-rows: 1

   * - run
     - CPU time (s)
   * - one recovery row (M143 to M157), Verilator 3 to 4 s of it
     - 18 to 40
   * - one decoder core row (M158 to M160)
     - 39 to 40
   * - one transmit path row (M65 to M79)
     - 16 to 42
   * - one unload row (M162, M164)
     - 8 to 9
   * - one equivalence row (M161, M171, M172, M173)
     - 2 to 26
   * - the whole control suite on a finished build, against ``+test=ring_basic``
     - 0.9 against 0.2
   * - ``codes``, ``errors`` and ``abort`` of the transmit path on a finished
       build, against ``codes`` alone
     - 2.1 against 0.7
   * - the whole DMA testbench on a finished build, against ``+phases=3``
       and ``+phases=5``
     - 4.0 against 1.5 and 0.3
   * - the code memory testbench (``code``) on a finished build, against
       ``code +test=generation_starts``
     - 2.7 against 1.6
   * - the statistics testbench on a finished build
     - 3.7
   * - the CRC testbench on a finished build, vector generation included
     - 1.3

Each transmit path row (M65 to M79) now runs only the test that kills it
(``codes``, or ``errors`` for M65 and M75), and each was run again and killed
with its new command. This saves about 1.4 seconds of CPU a row. M124 and
M126 ran the whole DMA testbench (4.0 seconds of simulation CPU) and now run
``+phases=5`` and ``+phases=3`` (0.3 and 1.5 seconds), and both were killed
again with their new commands. The 13
rows that run the whole control suite keep their commands, because a single
test would save about 0.7 seconds a row, and the run that shows each new
command killing its row costs far more than it saves. The code memory rows
keep ``code`` for the same reason, because its validation cases run with any
test. The statistics and CRC testbenches have no test selection, so their
rows keep the whole testbench. No row has left CI.

The runner itself now avoids compiling the same testbench twice. Before, all
baselines started together, so two baselines of the same testbench
compiled every file side by side, and every row waited for the slowest
baseline. Now the first baseline of each test script runs alone, the other
baselines of the script find its objects in the cache, and each row starts
as soon as its own baseline is done. The Verilator runtime is also compiled
at ``-O0``. Finer splitting of the generated C++ (``--output-split 3000
--output-split-cfuncs 300``, so that a mutant recompiles smaller files) was
tried on M143, M158, M67 and M162. It cut the recovery row from 20 to 15
seconds of CPU and left the others within 2 seconds, so the runner does not
use it.


Results
-------

The table below is the last run of M01 to M15 (``make mutants``, seed 1).
Every row built, and every line was found at its recorded number. The line of M05 lies
in the ``value_of`` function, which has moved from ``crn_check_pipe`` into the
shared package, and its row follows it. Both baselines passed
(236 checks on the decoder core, 39 on the code memory).

.. list-table::
   :header-rows: 1

   * - id
     - kind
     - fault
     - result
     - first failing check
   * - M01
     - control
     - decode and unload reads enable the other channel buffer
     - killed
     - ``z16_mb3_et0_iterations``, unsatisfied check count differs from the
       model
   * - M02
     - control
     - copy port reads enable the other channel buffer
     - killed
     - ``z16_mb3_et0_full``, copy port words differ from the loaded frame
   * - M03
     - control
     - channel parity event needs both sources at once
     - killed
     - ``uc1_fixed10_0_fault_chan``, no channel parity event logged
   * - M04
     - data
     - unload finishes only while a sweep word is being checked
     - killed
     - ``z16_mb3_et0_iterations``, unload did not finish
   * - M05
     - data
     - ternary message value wrong for the zero and minus codes
     - killed
     - ``z16_mb3_et0_iterations``, unsatisfied check count differs from the
       model
   * - M06
     - control
     - message parity sweep starts only after one is done
     - killed
     - ``uc1_fixed10_0_fault_msg_sweep``, no flip was read
   * - M07
     - control
     - unload column count compared inverted
     - killed
     - ``z16_mb3_et0_iterations``, unload did not finish
   * - M08
     - data
     - early termination on a changed iteration
     - killed
     - ``z16_mb3_et0_iterations``, converged flag differs from the model
   * - M09
     - data
     - sweep reads issued outside the sweep
     - killed
     - ``z16_mb3_et0_iterations``, unload did not finish
   * - M10
     - data
     - layer buffer hazard inverted
     - killed
     - ``z16_mb3_et0`` cycle watchdog (no end of decode), then assertion
       ``core_load_other_buffer``
   * - M11
     - control
     - validator walk takes every entry but the last as the last
     - killed
     - ``validate valid_z16_mb3``
   * - M12
     - control
     - validator walk takes entries outside the stream state
     - killed
     - assertion ``a_finishes`` in the code check checker
   * - M13
     - data
     - parity column flagged on a zero shift instead of a nonzero one
     - killed
     - ``validate valid_z16_mb3``
   * - M14
     - data
     - degree-one parity column check inverted
     - killed
     - ``validate valid_z16_mb3``
   * - M15
     - control
     - end-of-layer count rule marks only after an earlier mark
     - killed
     - ``validate rule3_extra_end``

When the channel buffer select widened to two bits for the spare buffer, the
lines of M01 and M02 changed from ``1'(buffer)`` to ``CHAN_SEL_W'(buffer)``,
and the unload read of M01 now comes from a register (``unload_rd_p1``). Both
rows now name the current lines with the same fault, ``==`` turned into
``!=``. The line of M10 moved with the first-phase issue stage from
``crn_check_pipe.sv`` into ``crn_check_issue.sv``, and its row names the new
file with the same text.

The command of each core row runs one short case of the core suite (the
fourth argument of ``dv/core/run.sh``, or ``CORE_CASES``), which kills the
row's mutant in about a second once the testbench is built. Each was checked
on a mutated copy, and each passes on the product.

.. list-table::
   :header-rows: 1

   * - rows
     - case
   * - M01, M02, M04, M05, M07, M08, M09, M10
     - ``z16_mb3_et0:quick``
   * - M03
     - ``z16_mb3_et0:fault_chan``
   * - M06
     - ``z16_mb3_et0:fault_msg_sweep``

Rows M16 to M31 were run with ``MUTANT_TIMEOUT=600`` against their unit
tests (``dv/dma/run.sh``, ``dv/dma/run_unload.sh``, ``dv/ctrl/run.sh`` and
``dv/rx/run.sh``), whose baselines all passed.

.. list-table::
   :header-rows: 1

   * - id
     - result
     - note
   * - M16
     - killed
     - assertion ``ar_page`` in the read engine checker
   * - M17
     - killed
     - DMA check ``stage_ecc`` sees no ECC flag on the request whose staged
       beat had a double error (``MUTANT_IDS=M17 scripts/mutants.sh``)
   * - M18
     - killed
     - assertion ``data_stable`` in the read engine checker
   * - M19
     - killed
     - the unload testbench's cycle limit on a job hand-over (``unload never
       ready``) and assertion ``job_stable``
   * - M20
     - not built
     - the narrowed cast leaves a width warning, which ``-Wall`` makes an
       error, so the row has left the table and M31 was drawn in its place
   * - M21 to M25
     - killed
     - ring manager checker assertions and register read checks of the
       control testbench
   * - M26, M27, M28, M30
     - survived (first run)
     - see below
   * - M29
     - time-out (first run)
     - see below
   * - M31
     - killed
     - unload case 3 output differs from the model

Rows M32 to M35 were drawn from ``rtl/tx/crn_enc_core.sv`` and run with
``MUTANT_TIMEOUT=1200`` against the encoder core testbench
(``dv/enc/run.sh BUILD SEED``), whose baseline passed. Their targeted command
runs the core testbench only (``dv/enc/run.sh BUILD SEED "" core``), so that
the transmit path testbench, which joined the suite later, does not add its
build to those rows in CI. Each run simulates
every team code in well under a second after a Verilator build of about a
minute on an idle machine.

.. list-table::
   :header-rows: 1

   * - id
     - kind
     - fault
     - result
     - first failing check
   * - M32
     - control
     - output valid while the queue is empty
     - killed
     - assertion ``a_queue_bound`` in the encoder core checker
   * - M33
     - control
     - a column is taken when either valid or ready is high
     - killed
     - assertion ``a_queue_no_overflow``
   * - M34
     - data
     - p_0 borrows rotators 1 to 7 instead of rotator 0
     - killed
     - parity columns differ from the model
   * - M35
     - data
     - job geometry latched on every column but the first
     - killed
     - assertion ``a_parity_lanes``

Rows M42 to M44 were drawn from ``rtl/rx/crn_arq_combine.sv`` and run with
``MUTANT_TIMEOUT=900`` against ``dv/rx/run_arq.sh``, whose baseline passed
its four tests.

.. list-table::
   :header-rows: 1

   * - id
     - kind
     - fault
     - result
     - first failing check
   * - M42
     - data
     - merged hard bit taken from the first copy where the line is not erased
     - killed
     - ``arq_merge``, case 0 column 0 differs from the model
   * - M43
     - control
     - first-copy request never offered
     - killed
     - ``arq_merge`` cycle watchdog
   * - M44
     - control
     - combiner idle flag inverted
     - killed
     - ``arq_merge``, case 0 not idle after the frame

Rows M55 to M59 were drawn from the lines of ``rtl/dma/crn_dma_rd.sv`` that
set each client's buffer depth, split requests and keep buffer credit, and
that control the return buffer (lines 53 to 66, 116 to 170 and 291 to 384):

.. code-block:: bash

   python3 scripts/mutants.py --unit dma --test dv/dma/run.sh \
       --command 'dv/dma/run.sh $BUILD $SEED +phases=2' --count 5 \
       --lines 53-66,116-170,291-384 rtl/dma/crn_dma_rd.sv

The draw numbered them M45 to M49, and they were renumbered into M55 to M59
before the table was committed. They were run with
``MUTANT_IDS="M16 M18 M42 M43 M44 M55 M56 M57 M58 M59" scripts/mutants.sh
--ci build/mutants``, together with the older rows on the read engine and
the combiner, whose lines moved or whose tests changed. The baselines of
``dv/dma/run.sh +phases=2`` and of ``arq_merge`` and ``arq_error`` passed.
M16, M18 and M42 to M44 are killed again (M18 now first by assertion
``read_has_beat``). M57 first ran into the wall-clock limit, because the DMA
testbench had no cycle watchdog and a client waited for ever on a request
that was never taken. The testbench now ends a run after 500,000 cycles, and
M57 is killed by that watchdog
(``MUTANT_IDS=M57 scripts/mutants.sh --ci build/mutants``).

.. list-table::
   :header-rows: 1

   * - id
     - kind
     - fault
     - result
     - first failing check
   * - M55
     - data
     - return buffer read pointer counts down
     - killed
     - ``read_data``, 16,192 beats differ
   * - M56
     - control
     - burst completion pointer counts down
     - killed
     - assertion ``read_has_beat``
   * - M57
     - control
     - burst record queue full when empty
     - killed
     - the DMA testbench's cycle watchdog (the first request is never
       taken)
   * - M58
     - data
     - page room taken also when it equals the burst length
     - proved equivalent
     - see below
   * - M59
     - control
     - returned beats written for every other client
     - killed
     - assertion ``read_has_beat``

Rows M45 to M49 were drawn from the unload kill lines only: the kill take,
the column drain, the zero padding and the kill finish of ``crn_unload.sv``
(lines 165, 166, 211, 217, 233, 241, 243, 283, 286, 290 and 523 to 527), and
the kill request, kill tracking and killed pulse of ``crn_disp_cores.sv``
(lines 211, 212, 225, 226, 232, 239, 240 and 253). Each file was copied under
the build folder with every other line left blank, so that the line numbers
stay, and ``scripts/mutants.py`` was run on the copy with ``--unit unload
--count 6`` and ``--unit recovery --count 4``. Every kill line is a control
line, so the unload draw gave three rows, and the last of the four recovery
rows was left out to stay in M45 to M49. They were run with
``OMP_NUM_THREADS=1 MUTANT_IDS="M19 M31 M45 M46 M47 M48 M49" scripts/mutants.sh
--ci build/mutants unload recovery``, together with M19 and M31, whose lines
moved when the kill drain was added. The four baselines passed.

.. list-table::
   :header-rows: 1

   * - id
     - fault
     - result
     - first failing check
   * - M45
     - a kill is taken only while the unit is idle
     - killed
     - assertion ``no_record_after_kill`` in the unload checker
   * - M46
     - the kill finishes only with a write beat pending
     - killed
     - ``+kill=3``, the case's cycle limit (neither killed nor done)
   * - M47
     - the kill finishes only with a save beat pending
     - killed
     - ``+kill=3``, the case's cycle limit (neither killed nor done)
   * - M48
     - the dispatcher passes a killed pulse only for a buffer other than the
       one its kill entry names
     - killed
     - recovery ``abort_unload``, cycle watchdog with both buffers left in
       ``BUF_UNLOADING``
   * - M49
     - a kill is asked for every buffer in the unload
     - killed
     - recovery ``abort_unload``, a kill of a job that is neither aborted nor
       faulted

M48 and M49 were moved onto the kill entries when the unload kill became a
held request that names its core and buffer, and their faults are the ones
above. Rows M220 to M228 were drawn by ``scripts/mutants.py`` from the new
lines: the kill entries, the offer and the killed pulse of
``crn_disp_cores.sv`` (lines 214 to 295 at the draw), the kill take of
``crn_unload.sv`` (lines 165 to 176) and ``crn_watchdog.sv``. M223 was first
drawn on the take of a kill, which the unload takes in every cycle, so it was
moved by hand to the offer in the cycle of a fault pulse. M225 (the buffer
compare of the kill take) and M226 (the end of a sent kill entry) were added
by hand with the first operator that fits. The rows of the kill were run with
``MUTANT_IDS="M45 M48 M49 M220 M221 M222 M223 M224 M225 M226"
scripts/mutants.sh --ci``, and the baselines passed.

.. list-table::
   :header-rows: 1

   * - id
     - fault
     - result
     - first failing check
   * - M220
     - a kill is offered when no core asks
     - killed
     - recovery ``kill_meet``, a kill of a job that is neither aborted nor
       faulted
   * - M221
     - the lowest asking core is offered only while an offer is held
     - killed
     - recovery ``kill_meet``, an unload fault without a kill
   * - M222
     - an offer is held only when it is taken
     - killed
     - assertion that an unload kill stays until taken, in ``kill_meet``
   * - M223
     - a kill is not offered in the cycle of the fault pulse
     - killed
     - recovery ``unload_fault``, an unload fault without a kill
   * - M224
     - a kill is taken only in the cycle the record is taken
     - killed
     - assertion ``no_record_after_kill`` in the unload checker, ``+kill=3``
   * - M225
     - a kill ends the job only if it names another buffer
     - killed
     - assertion ``no_column_on_kill`` in the unload checker, ``+kill=3``
   * - M226
     - a sent kill entry ends only when the killed pulse and the buffer's
       leaving meet
     - killed
     - recovery ``kill_meet``, an unload fault without a kill in the third
       part
   * - M227
     - the watchdog count runs down instead of up
     - killed
     - recovery ``watchdog``, a core killed 5 cycles after its start with
       WATCHDOG 50
   * - M228
     - the watchdog expires only with WATCHDOG 0
     - killed
     - recovery ``watchdog``, jobs complete OK instead of REPEAT_FAULT

M227 and M228 were run with ``MUTANT_IDS="M227 M228" scripts/mutants.sh
--ci``, and the baseline passed.

The unload's control moved from ``crn_unload.sv`` into ``crn_unload_ctrl.sv``
when the output queue moved into a RAM, and its rows M19, M31, M45, M46, M47,
M224 and M225 moved with their lines. M46's line now ends the kill on an
empty output queue (``out_empty``) instead of no beat offered to the write
client, which is the same condition, and the row negates it as before. The
moved rows were run with ``MUTANT_IDS="M19 M31 M45 M46 M47 M224 M225"
scripts/mutants.sh --ci build/mutants unload``. The three baselines passed
and all seven rows were killed: M19 and M31 by a wrong case 0 and case 3,
M45 and M224 by assertion ``no_record_after_kill``, M225 by assertion
``no_column_on_kill``, and M46 and M47 by case 20, killed in the save pass.

The unload now acts on a kill one cycle after its offer, and the ring
manager loads ``ring_aborting`` into a register. M45 moved onto the kill
match (``kill_hit``), whose compare it negates as before, and M224 and M225
stay on the same compares of that match. M121 moved with the abort latch of
the ring manager into the abort flag of the next cycle (``abort_next``), and
the other rows of the ring manager, the unload control and the buffer table
moved with their lines. Assertion ``no_column_on_kill`` of the unload checker
now expects ``unld_core_ready`` low in the cycle after a kill that ends the
job. The changed rows were run with ``MUTANT_IDS="M121 M45 M224 M225"
scripts/mutants.sh --ci``. Both baselines passed and all four rows were
killed: M45, M224 and M225 by assertion ``no_column_on_kill`` and M121 by
``abort_stopping``.

Rows M264 to M266 were added by hand on the first-copy priority of
``crn_dma_rd.sv``, with the first operator that fits each line. They run the
read phases of the DMA suite (``dv/dma/run.sh BUILD SEED +phases=67``), whose
``copy_priority``, ``read_reserve`` and ``frame_cap`` checks and the read
engine checker's priority assertions were written from the arbitration rule
of the microarchitecture. They were run with ``MUTANT_IDS="M264 M265 M266" scripts/mutants.sh --ci``
(115 s of CPU with the baseline). The baseline passed, and the rows of the read engine
that were drawn earlier (M16, M18, M55 to M57, M59 and M262) were run again
against the moved lines and are still killed. M58 is still proved equivalent.

.. list-table::
   :header-rows: 1

   * - id
     - fault
     - result
     - first failing check
   * - M264
     - a ready first-copy burst wins the address arbitration only when no
       other client asks
     - killed
     - read engine checker assertion ``copy_first``
   * - M265
     - a first copy counts as in flight only while it both splits and has
       bursts outstanding
     - killed
     - read engine checker assertion ``frame_cap_beside_copy``
   * - M266
     - every client may take one of the slots kept for first copies
     - killed
     - read engine checker assertion ``other_grant_room``

When the burst planners of both engines took their next page from a copy of
the page plus one, every row of ``crn_dma_rd.sv`` and ``crn_dma_wr.sv`` moved
to its new line, and M262 took the new alignment of its line. All 16 rows
were run again with ``MUTANT_IDS="M16 M17 M18 M55 M56 M57 M58 M59 M124 M125
M126 M262 M263 M264 M265 M266" scripts/mutants.sh --ci build/mutants`` (121 s
of CPU). The baselines passed, M58 is still proved equivalent, M125 is still
not built, and the other 14 rows were killed, M262 by assertion
``ar_len_limit``.

Rows M267 and M268 were added by hand on the two-stage table build of
``crn_enc_table.sv`` and the egress lead of ``crn_enc_out.sv``, with the first
operator that fits each line. Rows M211 and M212, whose text the two-stage
build rewrote, were moved to the new lines, and every row of the two files
was run again with ``MUTANT_IDS="..." scripts/mutants.sh --ci`` and killed.

.. list-table::
   :header-rows: 1

   * - id
     - fault
     - result
     - first failing check
   * - M267
     - the head pool word moves on only while the placement stage does not
       move
     - killed
     - ``a_word_moves`` in the table checker, transmit path ``alternate``
   * - M268
     - the egress queue takes a beat with one place less left than its lead
       allows
     - killed
     - ``a_tx_queue_lead`` in the egress checker, transmit path ``codes``

The per-bank enables of the encoder table moved the lines of every
``crn_enc_table.sv`` row without changing their text, so only their line
numbers were updated. All ten rows (M71 to M74, M210 to M214 and M267) were
run again with ``MUTANT_IDS="..." scripts/mutants.sh --ci`` against their
targeted commands, whose baselines passed, and all are killed. M71 is killed
by the cycle watchdog as before, and M267 by ``a_word_moves``.

The table build now counts each column's entries as a sum, which removed the
lines of M213 and M214. M213 subtracts the column's count instead of adding
it, and M214 counts the earlier entries of other columns as those of the
entry's own column, as before. M213 now runs on the schemata build. Both rows,
M69, M70, M73, M74, M210 to M212 and M267 were run with ``MUTANT_IDS="..."
scripts/mutants.sh --ci``, and all are killed. M213 and M214 trip
``a_last_row`` in the encoder core checker.

The completion queue, register file, statistics and code table were
restructured for timing, which removed the lines of M108, M113 and M135.
Each of the three was moved to the line that now does the same job with the
same operator (the ring accept, the idle test of a ring and the invalidate
shift). Rows M269 to M277 were added by hand on the new lines, two or three
per unit, with the first operator that fits each line. Every row of the four
units was run again with ``MUTANT_IDS="..." scripts/mutants.sh --ci``: all
are killed, M134 is still proved equivalent and M82 still does not build.

.. list-table::
   :header-rows: 1

   * - id
     - unit
     - fault
     - command
   * - M269
     - ``crn_cq``
     - the write room ignores a write in stage 1
     - control suite
   * - M270
     - ``crn_cq``
     - a ring is ready without write room
     - control suite
   * - M271
     - ``crn_regs``
     - a ring write is taken without the ring being idle
     - control suite
   * - M272
     - ``crn_regs``
     - a global write is taken without its write check
     - control suite
   * - M273
     - ``crn_stats``
     - the fault counter takes its low snapshot on the snapshot pulse
     - statistics suite
   * - M274
     - ``crn_stats_counter``
     - the high half steps without the low half at all ones
     - statistics suite
   * - M275
     - ``crn_code_table``
     - an install shifts without the previous generation drained
     - code suite, ``drain_refusals``
   * - M276
     - ``crn_code_table``
     - the job count pick with ``==`` for ``!=``
     - code suite
   * - M277
     - ``crn_code_table``
     - an invalidate shifts without the previous generation drained
     - code suite, ``drain_refusals``

The single-event statistics counters later took their high half step from a
registered all-ones flag instead of the compare of the low half. M274 now
drops that flag, which is the same change of behaviour, and M83 moved with
its line. The seven statistics rows (M80 to M83, M142, M273 and M274) were
run again with ``MUTANT_IDS`` and ``scripts/mutants.sh --ci``, seed 1. All
are killed, M274 by the counter checker's ``high_steps_on_wrap`` and M273 by
the readback, and M82 still does not build.

Rows M278 to M280 were added by hand on the egress drop of a frame cut
before any of its beats was offered (``crn_enc_out.sv``) and on the CONTROL
write completion of ``crn_regs.sv``, with the first operator that fits each
line. They were run with ``MUTANT_IDS="M278 M279 M280" scripts/mutants.sh
--ci`` (280 s of CPU with the baselines). Both baselines passed and every row
is killed.

.. list-table::
   :header-rows: 1

   * - id
     - fault
     - result
     - first failing check
   * - M278
     - the queued beats are dropped when the cut frame is on the egress
       instead of behind earlier frames
     - killed
     - ``a_tx_queue_bound`` in the egress checker, transmit path
       ``abort_held``
   * - M279
     - a frame's count of beats ahead leaves out the beats queued and taken
       in its load cycle
     - killed
     - transmit path ``abort_held``, the job behind a held last beat sends a
       data beat and a discard beat
   * - M280
     - a CONTROL write completes before the ring manager has taken it
     - killed
     - control suite ``desc_posted``, the ring is not aborting in the cycle
       its abort write completes

The egress drop of a frame that an abort cuts on the port added lines to
``crn_enc_out.sv`` and moved every row of the file without changing its
text, so only the line numbers of M75 to M79, M268, M278 and M279 were
updated. M75 now names the push of the discard beat, as its fault says. Its
old line number lay nearer the push of a data beat, which has the same text.
The eight rows were run again with ``MUTANT_IDS="..." scripts/mutants.sh
--ci`` (50 s of CPU with the baselines). All four baselines passed and every
row is killed.

The install of a good code commit no longer waits for a cycle without job
events of its code, which removed the line of M261. The row was moved to the
line that now guards the install against a job of that code in its cycle,
the drain test of the previous generation, and drops the late start from it.
Its command is the code suite's ``commit_traffic``. Only the line numbers of
M133 to M135 and M275 to M277 changed. The seven rows of
``crn_code_table.sv`` were run again with ``MUTANT_IDS="M133 M134 M135 M261
M275 M276 M277" scripts/mutants.sh --ci`` (160 s of CPU with the baselines).
Every baseline passed, M134 is still proved equivalent and the other six are
killed.

.. list-table::
   :header-rows: 1

   * - id
     - fault
     - result
     - first failing check
   * - M261
     - a start of the previous generation in the install cycle does not hold
       off the shift
     - killed
     - ``a_install_shift`` in the code table checker, code suite
       ``commit_traffic``

The register block and the decoder core were each split in two with no
change of logic. The access decode and read multiplexer of ``crn_regs`` moved
to ``crn_regs_decode``, which took the lines of M112 and M114, and their unit
is now ``crn_regs_decode``. The copy reads, unload and message parity sweep
of ``crn_dec_core`` moved to ``crn_core_out``, which took the lines of M04,
M06, M07 and M09. The new unit receives the core state and the job fields as
inputs of their own, so the lines of M04, M06 and M07 now read
``state_unload``, ``state_hold`` and ``job_n_b`` in place of ``state_q`` and
``job_q``, and M04's expression fits on one line. Each row keeps its
operator. M01 to M03, M113, M271, M272 and M280 kept their text and only
their line numbers changed. The 13 rows were run again with
``MUTANT_IDS="M01 M02 M03 M04 M06 M07 M09 M112 M113 M114 M271 M272 M280"
scripts/mutants.sh --ci`` (101 s of CPU with the baselines). All four
baselines passed and every row is killed.

.. list-table::
   :header-rows: 1

   * - id
     - fault
     - result
     - first failing check
   * - M04
     - unload finishes only while a sweep word is being checked
     - killed
     - ``z16_mb3_et0_iterations``, unload did not finish
   * - M06
     - message parity sweep starts only after one is done
     - killed
     - ``z16_mb3_et0_fault_msg_sweep``, no flip was read
   * - M07
     - unload column count compared inverted
     - killed
     - assertion ``core_unload_stable`` in ``z16_mb3_et0_quick``
   * - M09
     - sweep reads issued outside the sweep
     - killed
     - ``z16_mb3_et0_iterations``, unload did not finish
   * - M112
     - every access is taken as a pool window access
     - killed
     - control suite ``reset_values``, register reads differ
   * - M114
     - every access is refused
     - killed
     - control suite ``reset_values``, PSLVERR on a read

Rows M65 to M79 were drawn from the transmit path files around the encoder
core, four from ``crn_enc_in.sv``, two from ``crn_enc_pack.sv``, four from
``crn_enc_table.sv`` and five from ``crn_enc_out.sv``, eight on control lines
and seven on data lines. They were run with ``scripts/mutants.sh --ci`` only,
against their targeted command, the ``codes``, ``errors`` and ``abort`` tests
of the transmit path testbench (``dv/enc/run_encoder.sh BUILD SEED "codes
errors abort"``), whose baseline passed. The run with the whole encoder suite
(``make mutants``) has not been made, so ``dv/mutants/results.tsv`` holds no
record of these rows.

.. list-table::
   :header-rows: 1

   * - id
     - kind
     - fault
     - result
     - first failing check
   * - M65
     - control
     - CODE_ECC_ERROR never recorded after a failed build
     - killed
     - ``errors``, the job with an uncorrectable entry completes OK
   * - M66
     - control
     - a job's bank claim counted on the other bank
     - killed
     - assertion ``a_no_read_of_build_bank``
   * - M67
     - data
     - bank hit when the generation differs
     - killed
     - ``codes``, table builds above the two-table bound
   * - M68
     - data
     - picked ring index ANDed instead of ORed
     - killed
     - ``codes``, records of another job
   * - M69
     - data
     - beat former's last-beat test inverted
     - killed
     - assertion ``a_job_order``
   * - M70
     - control
     - CRC beat taken when either the code has a CRC or the index matches
     - killed
     - ``codes``, cycle watchdog (the former waits for a CRC that never comes)
   * - M71
     - control
     - pool words requested only when none are left
     - killed
     - ``codes``, cycle watchdog
   * - M72
     - data
     - words left counted up
     - killed
     - ``codes``, frames differ from the model (``abort`` also trips the
       encoder core checker's ``a_last_row``)
   * - M73
     - data
     - layer count never advances during a build
     - killed
     - ``codes``, frames differ from the model
   * - M74
     - control
     - slots written only for uncorrectable entries
     - killed
     - assertion ``a_last_row`` in the encoder core checker
   * - M75
     - control
     - discard beat of a cut frame never queued
     - killed
     - ``errors``, TDEST changes inside a frame (the cut frame has no TLAST)
   * - M76
     - control
     - staged next job never marked valid
     - killed
     - ``codes``, cycle watchdog
   * - M77
     - control
     - frames counted as gone on any pop or any TLAST offered
     - killed
     - assertion ``a_lasts_bound``
   * - M78
     - data
     - column index counted down
     - killed
     - assertion ``a_last_empties``
   * - M79
     - data
     - a column is taken only when the normal and the chained take meet
     - killed
     - ``codes``, cycle watchdog

M68 first ended as ERROR, because the run script then printed only the first
twelve error lines and its verdict line fell outside them. The script now
prints every test's verdict, and M68 was run again with a fresh baseline,
which passed, and was killed. Each row took 1.5 to 10 minutes on a shared,
heavily loaded machine, mostly the Verilator build.

Rows M50 to M53 were drawn for the fault event queues. M50 comes from the
reorder buffer's event lines (``rtl/rx/crn_rob.sv``, the event valid and
fields) and is run against ``dv/rx/run_rob.sh``. M51 to M53 come from the
holding queue ``rtl/ctrl/crn_log_hold.sv``, which takes a core's decode and
copy events (two inputs) and the reorder buffer's events (one input), and
are run against the ``log_hold_pairs`` test of ``dv/ctrl/run.sh``. The copy
event lines of ``crn_dec_core.sv`` give the draw no candidate line (each is
a plain register assignment), so the copy event path is covered by its queue.
Each draw was made on a copy of the file in which every other line was blank,
so that the line numbers stay those of the file:

.. code-block:: bash

   python3 scripts/mutants.py --unit rob_events --test dv/rx/run_rob.sh \
       --command 'dv/rx/run_rob.sh $BUILD $SEED' --count 1 rtl/rx/crn_rob.sv
   python3 scripts/mutants.py --unit log_hold --test dv/ctrl/run.sh \
       --command 'dv/ctrl/run.sh $BUILD $SEED +test=log_hold_pairs' --count 2 \
       rtl/ctrl/crn_log_hold.sv

The script numbered the first three M45 to M47, and they were renumbered M50
to M52. M52 (``(COUNT_W + 1)'(DEPTH)`` turned into ``(COUNT_W - 1)'(DEPTH)``
in the pointer wrap) does not build, because Verilator rejects the constant
comparison it makes, so it left the table, and M53 was drawn from the same
file with ``--count 1``. The rows were run with ``MUTANT_IDS="M50 M51 M52"``
and then ``MUTANT_IDS="M53"`` ``scripts/mutants.sh --ci build/mutants``, and
both baselines passed.

.. list-table::
   :header-rows: 1

   * - id
     - kind
     - fault
     - result
     - first failing check
   * - M50
     - control
     - an event only for a record with both a corrected and an
       uncorrectable slice
     - killed
     - ``rob_events``, 0 events logged and 0 lost for 4 records
   * - M51
     - control
     - the queue offers an event only while it is empty
     - killed
     - assertion ``count_bound`` of ``crn_log_hold_chk``
   * - M53
     - control
     - an event taken when the queue has no free slot
     - killed
     - assertion ``count_bound`` of ``crn_log_hold_chk``

Rows M80 to M142 give every unit without three rows of its own its share:
the statistics unit and its counter, the gearbox, the ingress, the shifter,
the check update stage, the iteration control and its population count, the
layer sequencer, the column scoreboard, the completion queue, the interrupt
unit, the register file, the fault log and its holding queue, the ring
manager, the DMA write engine, the CRC unit, the code store, table and
validator, and the SECDED encoder and decoder. They were drawn one unit at a
time with ``--first 80 --count 3`` and the unit's own test command:

.. code-block:: bash

   python3 scripts/mutants.py --first 80 --count 3 --unit crn_irq \
       --test dv/ctrl/run.sh --command 'dv/ctrl/run.sh $BUILD $SEED' rtl/ctrl/crn_irq.sv

``crn_stats_counter`` and ``crn_popcount`` have one drawable line each, and
``crn_ctrl`` none, because their other lines are port connections and
declarations. M82, M90 and M92 do not build (a mutated compare that is
always true, or an index out of range, is a ``-Wall`` warning) and leave the
table. M142 replaces M82. ``crn_shift`` has no further candidate line, so it
keeps one row. Each row's command is its unit testbench, restricted where the
script allows to the bench or test that reaches the line.

The rows were run with ``scripts/mutants.sh --ci`` (``MUTANT_IDS`` set to
the rows, seed 1) on this release, and every baseline passed. The table gives
the result of each row with its last command.

.. list-table::
   :header-rows: 1

   * - rows
     - result
   * - M80, M81, M83, M142
     - killed, statistics readback and the counter checker's
       ``settled_adds_event``
   * - M84, M86
     - killed, gearbox output differs from the model
   * - M85
     - proved equivalent
   * - M87, M88, M89
     - killed by ``rx_path`` (M87 and M88 only with the bench changes below)
   * - M91
     - killed, assertion ``a_rotate``
   * - M93, M94
     - killed, check pipeline and check update checker assertions
   * - M95
     - survived the core case, then proved equivalent at 16 lanes, see below
   * - M96, M97, M98, M99
     - killed by ``iter_ctrl_tb``
   * - M100 to M105
     - killed by the layer sequencer and scoreboard benches
   * - M106 to M115, M117, M122, M123
     - killed by the control testbench (register reads, interrupts, the
       fault log and checker assertions)
   * - M118, M119, M120
     - killed by the control testbench when drawn, then left the table,
       because the holding register they were drawn from was replaced by the
       four-event queue and their lines are gone
   * - M116, M121
     - survived, then killed by ``log_stamps`` and ``abort_stopping``, see
       below
   * - M124, M126
     - killed by the DMA testbench
   * - M127 to M132, M135 to M141
     - killed by the CRC, code memory and SECDED testbenches
   * - M133
     - survived, then killed by the code testbench's
       ``generation_starts``, see below
   * - M134
     - survived the code testbench, then proved equivalent
   * - M82, M90, M92, M125
     - not built, leave the table

Rows M143 to M173 give the units that had no rows of their own, or fewer
than three, their share: the five dispatcher sub-units, the check pipeline,
the core memories, the unload packer, the transmit rejection unit and the
top level. They were drawn one unit at a time with ``--first 143 --count 3``
on the unit's own file, for example:

.. code-block:: bash

   python3 scripts/mutants.py --first 143 --count 3 --unit crn_disp_copy \
       --test dv/rx/run_recovery.sh rtl/rx/crn_disp_copy.sv

``crn_core_mem`` has four candidate lines, the ``ram_flip_en`` tie-off of each
RAM wrapper, and they are the same text. The script used to take a line by
its text as well as by its number, so it gave the unit one row. It now takes
a repeated text only once every copy of it has a row, and M171 and M172 were
drawn with ``--count 2``. M163 does not build (the narrowed cast of
``(WIDTH_W - 1)'(fill_q)`` is a ``-Wall`` width warning), so it is not
counted, and M173 was drawn in its place.

Some units stay below three rows, because the fixed operator list finds no
further line in them. ``crn_ctrl`` and ``crn_encoder`` hold only instances,
and ``crn_parity_gen`` holds only an XOR reduction, so they have no
candidate line. ``crn_shift`` has three candidate lines, two of which (M90
and M92) do not build, and ``crn_stats_counter`` and ``crn_popcount`` have
one candidate line each, which M83 and M99 hold.

The rows were run with ``scripts/mutants.sh --ci`` and ``MUTANT_IDS`` set to
them, two at a time, seed 1. Every baseline passed.

.. list-table::
   :header-rows: 1

   * - id
     - unit
     - fault
     - result
     - command and first failing check
   * - M143
     - ``crn_disp_admit``
     - a valid code is looked up as CODE_INVALID
     - killed
     - ``fault_first``, the job does not complete OK
   * - M144
     - ``crn_disp_admit``
     - every nonzero iteration limit is a bad descriptor
     - killed
     - ``fault_first``, the job does not complete OK
   * - M145
     - ``crn_disp_admit``
     - the memory ring pick ORs the rotation mask into the requests
     - killed
     - ``rx_path`` of ``dv/rx/run.sh``, the dispatcher pops a line ring
   * - M146
     - ``crn_disp_bufs``
     - a decode end is taken in every buffer state but decoding
     - killed
     - ``fault_first``
   * - M147
     - ``crn_disp_bufs``
     - an unload kill is matched against the other cores
     - killed
     - ``abort_unload``
   * - M148
     - ``crn_disp_bufs``
     - a placement is matched against the other buffers of the core
     - killed
     - ``fault_first``, assertion: the spare buffer loads a new frame
   * - M149
     - ``crn_disp_cores``
     - every core is killed unless a kill condition clears it
     - killed when drawn, now ``LINE_GONE``: its line was rewritten since, so the row leaves the table
     - ``fault_first``
   * - M150
     - ``crn_disp_cores``
     - a core fault never raises its fault log event
     - killed
     - ``repeat_fault``, 0 fault events logged, 3 expected
   * - M151
     - ``crn_disp_cores``
     - an unload is never killed
     - killed when drawn, now ``LINE_GONE``: its line was rewritten since, so the row leaves the table
     - ``abort_unload``
   * - M152
     - ``crn_disp_copy``
     - copy words are taken from every core but the source
     - killed
     - ``fault_first``
   * - M153
     - ``crn_disp_copy``
     - a waiting copy below the rotation pointer is never picked
     - killed
     - ``all_faulted``, assertion ``copy_progress``
   * - M154
     - ``crn_disp_copy``
     - copy reads go to every core but the source
     - killed
     - ``fault_first``, assertion: the copy reads two cores
   * - M155
     - ``crn_disp_records``
     - a buffer counts as waiting for the unload in every other state
     - killed
     - ``fault_first``
   * - M156
     - ``crn_disp_records``
     - a core asks for an unload when none of its buffers waits
     - killed
     - ``fault_first``
   * - M157
     - ``crn_disp_records``
     - after a wrap, the unload goes to the highest waiting core
     - killed
     - ``unload_rotation``, unload request out of rotation
   * - M158
     - ``crn_check_pipe``
     - a row state is pushed on any valid or end-of-layer entry
     - killed when drawn, now ``LINE_GONE``: its line was rewritten since, so the row leaves the table
     - ``z16_mb3_et0:quick``, assertion of the check update checker
   * - M159
     - ``crn_check_pipe``
     - the zero-message flag is inverted
     - killed when drawn, now ``LINE_GONE``: its line was rewritten since, so the row leaves the table
     - ``z16_mb3_et0:quick``, unsatisfied count differs from the model
   * - M160
     - ``crn_check_pipe``
     - an erased decision is zeroed for nonzero sums instead of zero sums
     - killed when drawn, now ``LINE_GONE``: its line was rewritten since, so the row leaves the table
     - ``z16_mb3_et0:quick``, iteration count differs from the model
   * - M161, M171, M172
     - ``crn_core_mem``
     - the fault injection enable of the layer buffer, message and channel
       RAMs is tied high (one RAM kind a row)
     - proved equivalent
     - see below
   * - M162
     - ``crn_unload_pack``
     - the save pass ORs the lane mask into the hard bits
     - killed
     - ``+only=1``, case 1 output differs from the model
   * - M163
     - ``crn_unload_pack``
     - narrowed cast in the fill sum
     - not built
     - leaves the count
   * - M164
     - ``crn_unload_pack``
     - the fill count also advances on cycles without a column
     - killed
     - ``+only=1``, case 1 output differs from the model
   * - M165, M166, M167
     - ``crn_tx_reject``
     - reserved-field check inverted, ring mask ORed, ring type compare
       inverted
     - killed
     - ``rx_path`` of the receive path testbench, in 16, 19 and 37 s of CPU
   * - M168, M169
     - ``crn_top``
     - TX valid tied high without the encoder, CQ write error needs both
       error and ECC flags
     - killed
     - ``tx_unsupported`` (M168) and ``cq_write_error`` (M169) on the
       ``no_encoder_arq`` build
   * - M170
     - ``crn_top``
     - reorder buffer RX filler mask inverted
     - killed
     - ``tx_read_errors`` on the default build, generation of a TX read
       error completion differs
   * - M173
     - ``crn_unload_pack``
     - ``>`` turned into ``>=`` in the column clip
     - proved equivalent
     - see below

M145, M150, M153, M157, M162 and M164 survived their first command. M150,
M153, M162 and M164 are killed by another existing test or case. The recovery suite's
``fault_first`` reads no fault log events, while ``repeat_fault`` counts
them. A copy from a buffer below the rotation pointer happens only when
several copies wait, as in ``all_faulted``. Unload case 3 (``+only=3``) has
no save pass and starts from reset, while case 1 runs a whole-frame job whose
fill count and padding expose both faults.

M157 turns the fallback of the unload pick, taken when every waiting core
lies at or below the last one unloaded, into a mask that selects several
cores, and the highest waiting one wins. Every unload is still served, so
no existing test saw it. The new recovery test ``unload_rotation`` makes
cores 0 and 1 finish while core 2 waits behind the save pass of core 3, and
a monitor checks every unload request against the rotation (the lowest
waiting core above the last one, else the lowest waiting core) and requires
at least one request that wraps with two cores waiting. It passes on the
product and fails on M157.

M145 ORs the rotation mask into the memory ring requests, so the first pick
after reset takes ring 0 whenever any memory ring requests. In the receive
path testbench ring 0 is a line ring that holds a valid descriptor at that
moment, so the dispatcher consumed a line descriptor as a memory job, and
every count and status still matched. The testbench now flags any
dispatcher pop of a ring that is not a memory ring, and ``rx_path`` fails on
M145 at 23 ns. The recovery test ``skip_removed`` was written first for
M145, on the reading that its line was the core pick. It removes core 1,
sends three long frames and checks that none runs on core 1. It passes on
the product and does not reach M145's line, and it stays in the suite as a
check of the placement rule.

M161, M171 and M172 tie the ``ram_flip_en`` input of a RAM wrapper high
while its flip mask stays zero. At every shipped size these RAMs are
macros, whose wrapper sends the flip inputs only into an unused reduction,
so the rows are equivalent. They are proved at 16 lanes (``equiv
crn_core_mem dv/mutants/crn_core_mem.f -G LANES=16`` with the macro models
read as black boxes through ``--blackboxed-module``), where each proof takes
about 2 seconds of CPU. At 256 lanes the flattened module has 81,928 bit
pairs, and the proof was stopped after 10 minutes. The proofs first failed
on the wrapper's ``unused_flip`` net, which the mutant changes and which
drives nothing, so the runner now cleans each side with ``opt_clean -purge``
before the pairing. As a check of the flow, a copy with the read enable of
the accumulator RAM inverted is still reported as not equivalent, and M58,
M85, M95 and M134 are still proved equivalent with the cleaned sides.

M173 turns ``distance > z`` into ``distance >= z`` in the unload clip. At
``distance == z`` both arms return ``z``, so the row is equivalent, and it is
proved at full size (``equiv crn_unload_pack dv/mutants/crn_unload_pack.f``,
26 seconds of CPU).

M165, M166 and M167 change lines of ``crn_tx_reject``, which exists only
in the build without the encoder. The receive path testbench builds that
unit, and its ``rx_path`` test kills all three, so these rows need no
top-level build.

M168 to M170 run top-level tests through ``dv/mutants/run_top.sh``, which
runs the named tests in the row's own build, with the options of ``make
test``'s build of the same name, and stops at the first failure. M168 and
M169 share one command, ``tx_unsupported`` then ``cq_write_error`` on the
64-lane ``no_encoder_arq`` build (``no_encoder`` before that build took the
tests without the combiner too), so they share one baseline. No earlier test answered a completion queue write with an error,
so ``cq_write_error`` was written for M169 from the ring rules of the
interface specification.

M170 inverts the mask of the reorder buffer's RX filler, which clears the
code generation of a TX completion that ends with a read error. Its first
command, ``tx_unsupported``, and ``cq_write_error`` both pass on it, so the
row was a survivor. ``tx_read_errors`` compares the generation of every
completion with the model and kills it. That test needs the use case 1 code,
so the row builds the default 256-lane testbench.

The rows were run with ``OMP_NUM_THREADS=2 MUTANT_JOBS=1
MUTANT_IDS="..." scripts/mutants.sh --ci build/mutants``, at ``-O0`` without
coverage. The shared ``no_encoder`` baseline took 1,056 s of CPU with an
empty compiler cache and 175 s with a warm one. M168 was killed in 1,044 s,
because tying an output to a constant changes the generated classes and only
4 of 306 objects came from the cache. M169 was killed in 253 s. The
``tx_read_errors`` baseline took 1,060 s and M170 was killed in 348 s.

M168 and M169 were run again on ``no_encoder_arq`` with the options of the
test build, after ``dv/top/run.sh build no_encoder_arq`` had filled the cache
(``CRN_CCACHE_DIR=build/ccache OMP_NUM_THREADS=2 MUTANT_JOBS=1
MUTANT_IDS="M168 M169" scripts/mutants.sh --ci build/mutants_top``). The
baseline passed both tests in 219 s of CPU with all 219 objects from the
cache. M168 was killed by ``tx_unsupported`` (``tx_tvalid`` high in reset) in
1,307 s, with 5 of 219 objects from the cache, and M169 by ``cq_write_error``
in 409 s, with 217. The three took 1,935 s together, against 2,353 s before.
M170 was not run again with the new build options, so its figures above are
from ``-O0`` without coverage.

Survivors
---------

M96 and M97 survived the decoder core's quick case, and M99 was drawn on the
same path. The core's pipeline drains for longer than the population count's
two cycles after the last check report, and no vector has an iteration without
an unsatisfied check but with a changed decision in an entry other than the
last, so the core testbench cannot see these faults. The iteration control
bench (``dv/core/run.sh ... iter_ctrl_tb``) was written from the
specification's stop rule. It passes on the product and fails on M96, M97,
M98 and M99, which now use it as their command.

M85 turns ``<`` into ``<=`` in the gearbox's chunk length select. When the
two operands are equal, both arms give the same value, so the row is proved
equivalent (its command is ``equiv crn_derate dv/mutants/crn_derate.f``).

M87 (ingress: a posted descriptor that is not fetched yet is taken as a
drop) survived the receive path testbench, which made every descriptor valid
in the cycle it was posted. The bench now makes a descriptor valid six cycles
after its producer write, so line frames wait for the fetch, and ``rx_path``
fails on M87.

M95 (check update: ``<`` turned into ``<=`` in the slot select of a message
word) and M134 (code table: ``>`` turned into ``>=`` in the job count that
saturates at 255) survive because both arms agree where the operators
differ: the ``==`` branch before M95's line takes the equal slot, and a count
of 255 reads 255 either way. Their rows are now equivalence proofs
(``equiv crn_check_update dv/mutants/crn_check_update.f -G LANES=16`` and
``equiv crn_code_table dv/mutants/crn_code_table.f``). M134 was proved
equivalent in about four minutes, after its baseline passed. The baseline
proof of ``crn_check_update`` at 256 lanes ran for more than 20 minutes on a
shared machine and was stopped, so M95 is proved at 16 lanes instead, where
its baseline and the mutant each take about ten seconds. The proof holds at
256 lanes because the operands of M95's line (the slot index, the entry's slot
and the number of edges in a message word) do not depend on ``LANES``, which
sets only the width of each slot's data.

M116 (fault log: the time stamp counts down), M121 (ring manager: an abort
command is latched in a ring that is not stopping) and M133 (code table: a job
start is counted against the previous snapshot only when it also starts the
current one) survived their unit testbenches. No test checked the stamp's
direction, an abort of a ring that is not running, or a job start on a code
whose snapshot was replaced while jobs of the old one ran. Each now has a
targeted test written from the specification:

- ``log_stamps`` (control testbench) sends four fault events 3, 7 and 40
  cycles apart to an idle log and checks that each record's stamp exceeds
  the one before by exactly the cycles between the sends. M116 fails it.
- ``abort_stopping`` (control testbench) aborts a disabled ring, which must
  be ignored, then disables a running ring while two of its jobs wait for
  completion queue room and aborts it in STOPPING, where the abort must be
  taken (``ring_aborting`` is raised). It then aborts the stopped ring, which
  must be ignored, restarts it and checks that its next jobs run and complete
  normally with ``ring_aborting`` never raised. M121 ignores the abort in
  STOPPING after a plain disable and fails it.
- ``generation_starts`` (code testbench, ``dv/code/run.sh BUILD SEED code
  +test=generation_starts``, which runs the validation cases first) recommits
  code 1 while a job of the old generation runs, starts a late job on the old
  generation and one on the new, and checks CODE_INFO's job counts and that a
  recommit is refused with result 11 until the old generation's last job is
  done. M133 counts no late start on the old generation and fails it.

The three rows were run with ``MUTANT_IDS="M116 M121" scripts/mutants.sh --ci
build/mutants`` and ``MUTANT_IDS=M133 scripts/mutants.sh --ci build/mutants``.
Every baseline passed and every mutant was killed by a failed check.

M88 (ingress: a frame accepted when either a reorder entry is free or a core
is in service) survived because the receive path testbench never took a core
out of service. ``rx_path`` now ends by removing both cores and sending one
more line frame, which the specification's admission rule drops, and it fails
on M88.

When the ingress began to judge every ring on its own, M87 moved to the wait
mask (``~ring_desc_valid`` turned into ``ring_desc_valid``) and M88 to the
per-ring eligible term, with the same changes as before. Both were killed
again by ``rx_path``, as was M89, with ``MUTANT_IDS="M87 M88 M89"
scripts/mutants.sh --ci build/mutants``.

M58 turns ``page_room < burst_beats`` into ``<=`` in the burst length
choice. When the two are equal both arms give the same length, so the mutant
is equivalent by reading, and it is proved equivalent with Yosys:

.. code-block:: bash

   dv/mutants/equiv_dma_rd.sh M58

The script applies the row to a copy of ``crn_dma_rd.sv``, reads the product
and the copy at full size with the buffer macros as black boxes, pairs their
signals with ``equiv_make`` and proves all 20,803 pairs with ``equiv_simple``
and ``equiv_induct`` in about four minutes. The proof is not an ``eqy`` run.
``eqy`` splits the 288-bit buffer datapath into per-bit partitions (11,016
of them even with one client and an eight-beat buffer) and proved about 100
a minute, so that run was stopped after a few minutes. The same proof now
runs in the mutant runner. M58's row is ``equiv crn_dma_rd
dv/mutants/crn_dma_rd.f``, and ``MUTANT_IDS=M58 scripts/mutants.sh --ci
build/mutants`` proves its baseline and the mutant equivalent in about 80
seconds each.

M17 survived the first run because no test injected a staging-buffer error
during a write. The DMA testbench now flips one bit and then two bits of a
beat staged for client 1 while client 0 writes alongside (phase 5,
``stage_ecc``), and the mutant is killed.

M26 to M30 are dispatcher lines: two answers to the ingress, the watchdog
fault event, the kill on abort or watchdog, and the fault-limit compare. The
receive-path unit tests did not reach these branches. When ``crn_dispatch.sv``
was split, each of these lines moved unchanged into ``crn_disp_admit.sv`` or
``crn_disp_cores.sv``, so the rows stay with their new file and line, and
their test is now the recovery suite ``dv/rx/run_recovery.sh``. When the fault
limit compare was registered one cycle ahead, the lines of M28 and M30 were
rewritten. M28 still turns the first OR of the core fault event into an AND,
and M30 still inverts the saturation guard of the limit compare, now on the
fault count of the next cycle. Both were run again with
``MUTANT_IDS="M28 M29 M30 M37 M39 M48 M49 M150 M220 M221 M222 M223 M226"
scripts/mutants.sh --ci build/mutants``, and every row was killed except the
waived M39. M30 now fails first on the ``limit_flag_exact`` assertion of
``crn_disp_cores_chk``. The rows of the admission lines that moved, M26, M27
and M143 to M145, were run again in the same way, and all were killed except
the waived M27. Rows M36 to
M41 were drawn for the recovery lines of ``crn_disp_bufs.sv``,
``crn_disp_copy.sv``, ``crn_disp_cores.sv`` and ``crn_load_bus.sv`` (three
control, three data):

.. code-block:: bash

   python3 scripts/mutants.py --unit recovery --test dv/rx/run_recovery.sh \
       --count 6 rtl/rx/crn_disp_bufs.sv rtl/rx/crn_disp_copy.sv \
       rtl/rx/crn_disp_cores.sv rtl/rx/crn_load_bus.sv

They were run with
``MUTANT_IDS="M26 M27 M28 M29 M30 M36 M37 M38 M39 M40 M41" MUTANT_TIMEOUT=900
scripts/mutants.sh build/mutants``, whose baseline (the recovery suite on the
unmutated tree) passed all nine tests.

.. list-table::
   :header-rows: 1

   * - id
     - result
     - first failing check
   * - M26
     - killed
     - ``dr3``, the waiting line frame never gets its NO_CORE answer
   * - M27
     - survived
     - see below
   * - M28
     - killed
     - ``fault_first``, fault count of the faulted core
   * - M29
     - killed
     - ``watchdog``, jobs complete OK instead of REPEAT_FAULT
   * - M30
     - killed
     - ``fault_limit``, the core stays in service
   * - M36
     - killed
     - assertion: two buffers hold the same job
   * - M37
     - killed
     - assertion: core 0 decodes two buffers
   * - M38
     - killed
     - ``repeat_fault``, a job completes twice
   * - M39
     - survived
     - see below
   * - M40
     - killed
     - assertion: two buffers hold the same job
   * - M41
     - killed
     - ``fault_first``, cycle watchdog (the loaded job never starts)

M27 removes the ABORTED answer to a line frame that waits for a buffer when
its ring aborts. Admission then returns to idle, takes the same request again,
which the ingress holds until it is answered, and answers ABORTED from the
code lookup three cycles later. The frame was counted in its code's generation
when it took its snapshot, but the second answer carries generation zero,
because the lookup of an aborting frame counts nothing, so the count would
never be released. The dispatcher checker's assertion on the generation that
a job ending in admission hands on fails in ``abort_wait``, and the row is
killed. When the admission lines moved down by eight lines, M26, M27 and
M143 to M145 were given their new line numbers (274, 271, 171, 109 and 128).
Every row whose command runs the recovery suite or the receive path suite
(41 rows) was then run with ``MUTANT_IDS="..." scripts/mutants.sh --ci
build/mutants``. Every baseline passed, and every row was killed except the
waived M39.

M39 turns ``core_end_unload = done && !fault`` into ``done || !fault``. The
buffer state machine reads it only after the abort, code-ECC and fault
branches, which cover every way a decode can end without ``done`` (an abort
or watchdog kill), so the mutant is equivalent by that reading. It has not
been proved with ``eqy`` and counts as the one waiver. Yosys's
equivalence passes, run on the flattened four-core dispatcher as the
runner's ``equiv`` rows do, proved all 41,708 output and register bits equal,
but left 12 bits of the mutated net ``core_end_unload`` itself unproven,
because the flow also matches internal nets by name. The row stays waived
until the flow compares only outputs and registers.

The waived row is listed with a short reason in
``dv/mutants/waivers.tsv``. The runner reports such a survivor as WAIVED with
its reason and counts it neither as a kill nor as a failure. A file with more
than two waivers voids them all, so every survivor then fails the run.

A survivor is handled in one of two ways. Either a new test is added in the unit's test folder that fails on the
mutant and passes on the product, or the mutant is proved equivalent to the
product with ``eqy`` or ``mcy`` on its module, and the proof is kept beside
the table. At most two survivors may be waived, each with its reason given in
this section.
