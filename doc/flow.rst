Build and check flow
====================

The Makefile at the top of the repository runs every check of the block. Each
target writes its logs and results under ``build/`` (``BUILD=dir`` moves it),
and a target fails when a tool, a file or a report section it needs is
missing. The commands of the team's simulator and synthesis tool stand in
``tools/tools.mk``, which the Makefile includes, and ``tools/README.rst`` says
which tool runs each step.

``make ci`` is the test command of the repository. It runs ``lint``, ``elab``,
``test`` and ``mutants``, each whatever the others gave, prints the time of
each, and ends with the test summary line.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make ci``
     - ``lint``, ``elab``, ``test``, ``coverage``, ``formal`` and ``mutants``,
       as CI runs them
   * - ``make lint``
     - ``filelist-check``, ``lint-format``, ``lint-rtl``, ``lint-tb`` and
       ``lint-sw``
   * - ``make lint-format``
     - fails when a Verilog or SystemVerilog file differs from what the Verible
       formatter writes
   * - ``make lint-rtl``
     - Verilator ``--lint-only -Wall`` and slang on ``rft_rdc`` at four sizes
   * - ``make lint-tb``
     - slang on every testbench build named in ``dv/tests/*.txt``
   * - ``make lint-sw``
     - compiles the C register header on its own and compares its offsets and
       TRK_CTRL fields with ``rtl/include/rft_regmap.vh``
   * - ``make filelist``
     - rewrites ``rtl/rft_rdc.f`` and ``rtl/sim.f`` from the tree
   * - ``make filelist-check``
     - fails when the two file lists differ from the tree
   * - ``make test``
     - every test of ``dv/tests/*.txt`` but those tagged ``@slow``
   * - ``make test-all``
     - every test, ``@slow`` ones included
   * - ``make test TESTS="a b"``
     - the tests named, slow or not
   * - ``make test SIM=verilator``
     - the same tests in Verilator
   * - ``make test-verilator``
     - every top-level test that is not tagged ``@slow``, in Verilator
   * - ``make coverage``
     - line and branch coverage of the shipped RTL per unit, and every cover
       point, over the top-level tests in Verilator
   * - ``make lock``
     - the lock and gain tests at three seeds each, and the worst lock bit and
       the late tracks of each test and rate
   * - ``make ber-cal``
     - searches the jitter at which the floating-point model of the learned
       detector reads 1e-3 within 15%, and writes it to
       ``build/ber_setting.txt``
   * - ``make ber``
     - the two error-rate runs at that jitter (learned and Euclidean), the
       rate against the model, the data-dependent gain and the rate per
       reliability value
   * - ``make servo-accuracy``
     - the servo demodulator's accuracy runs (500 frames of each head at 1, 4
       and 12 m/s in both directions, the LPOS runs and the full speed ramp)
       and the rms position error of the design against the floating-point
       demodulator on the same samples
   * - ``make elab``
     - the synthesis tool reads ``rft_rdc`` and refuses latches, combinational
       loops, undriven and multiply driven nets
   * - ``make synth``
     - synthesis of the default build (8 lanes, 4 tracks per lane, 10 FIR
       taps)
   * - ``make synth-lane``
     - synthesis of one ``rft_lane``, for quick turns on a unit
   * - ``make pnr``
     - synthesis and layout of one lane with its shared control at both
       corners, and the layout summary
   * - ``make eqcheck``
     - proves the routed netlist of ``make pnr`` equal to its RTL
   * - ``make netlist-sim``
     - runs ``basic_l1`` on the synthesized netlist of the layout build,
       from unknown register values
   * - ``make formal``
     - every proof job ``dv/formal/*.sby``
   * - ``make mutants``
     - the whole fault table: each row's test on a copy with the fault, the
       proofs of the equivalent rows, and the count of each outcome
   * - ``make mutants-equiv``
     - reruns the proof of every equivalent row of the fault table on the
       tree, one row per job, and fails unless every row proves
   * - ``make versions``
     - the version of every tool
   * - ``make clean``
     - removes ``build/``

``make pnr``, ``make eqcheck``, ``make netlist-sim``, ``make test-verilator``
and ``make mutants-equiv`` run outside ``make ci``.

File lists
----------

``rtl/rft_rdc.f`` lists every RTL file of the shipped build, which is every
``rtl/**/*.v`` outside ``rtl/sim/``, with ``+incdir+include``. ``rtl/sim.f``
lists the macro models of ``rtl/sim/``, which only simulation reads. Paths are
relative to the list, so other lists include them with ``-F``. Both lists are
written by ``make filelist`` and must be committed again whenever a file is
added or removed. ``make lint`` checks that they match the tree.

Lint
----

Verilator (``--lint-only -Wall``) and slang check ``rft_rdc`` at the sizes
below. slang reads the RTL with the keywords of Verilog-2005 and turns its
extra warnings into errors (``dv/lint/slang.args``).

.. list-table::
   :header-rows: 1

   * - ``NUM_LANES``
     - ``TRACKS_PER_LANE``
     - ``FIR_TAPS``
   * - 8
     - 4
     - 10
   * - 1
     - 2
     - 8
   * - 2
     - 3
     - 10
   * - 8
     - 4
     - 14

Waivers live in ``dv/lint/verilator.vlt``, each with its reason. Every name
declared in ``rtl/include/*.vh`` is also waived for the unused parameter
warning, because each module includes all of them. ``make lint`` writes that
waiver list from the include files, so it follows them. ``make lint-tb`` runs slang once per testbench
build (file list, top, parameters and defines) of the test lists, with
``dv/lint/slang_tb.args``.

Tests
-----

``dv/run_tests.py`` reads every ``dv/tests/*.txt``. ``tests.txt`` holds the
top-level tests and the other lists hold unit tests. A line is one test, ``#``
starts a comment, and fields are separated by blanks::

   NAME FILELIST TOP [-GNAME=VALUE ..] [+PLUSARG ..] [DEFINE=NAME[=VALUE] ..]
        [PRE:path/script.py] [POST:path/script.py] [@randinit] [@known] [@slow]

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``NAME``
     - unique name of the test, also its folder ``build/tests/NAME/``
   * - ``FILELIST``
     - ``.f`` file relative to the repository root, which includes
       ``rtl/rft_rdc.f`` and ``rtl/sim.f`` with ``-F``
   * - ``TOP``
     - top module of the testbench
   * - ``-GNAME=VALUE``
     - parameter of the top
   * - ``+PLUSARG``
     - passed to the simulation; ``+seed=N`` sets the seed, which is 1 if not
       given
   * - ``DEFINE=NAME[=VALUE]``
     - macro definition for the build
   * - ``PRE:script``
     - runs as ``python3 script --dir TESTDIR --seed N`` before the build
   * - ``POST:script``
     - runs as ``python3 script --dir TESTDIR`` after the simulation
   * - ``@randinit``
     - every flop of ``rft_rdc`` starts from a random value of the seed
       (``@randinit:MODULE`` names another design top, for unit tests)
   * - ``@known``
     - a known issue: it runs and is reported, but does not fail the suite
   * - ``@slow``
     - runs only in ``make test-all`` or when named

The simulation always gets ``+seed=N`` and ``+casedir=TESTDIR``, the absolute
path of the test's folder, where PRE may write stimulus and expected values and
where the simulation runs. A test passes when the simulator exits with 0, its
output has a line that starts with ``TEST PASSED``, no line holds ``TEST
FAILED``, the simulator reported no error, fatal error or failed assertion,
and POST, if given, exits with 0. A test that does not build, runs past the
time limit (``TEST_TIMEOUT``, 900 s by default and four times that for
``@slow``) or whose PRE fails has failed too.

The runner builds each distinct set of file list, top, parameters and defines
once, runs the tests in parallel (``JOBS``, the number of cores by default)
and prints one line per test.

.. list-table::
   :header-rows: 1

   * - Line
     - Meaning
   * - ``PASS``
     - the test passed
   * - ``FAIL``
     - the test failed, with the reason and the log to read
   * - ``KNOWN-FAIL``
     - a known issue that still fails, not counted as failed
   * - ``KNOWN-PASS``
     - a known issue that now passes, so its tag can go

The run ends with ``known issues:`` and the names of the known failures, if
any, and then with ``N passed, N failed``. It exits with an error when a test
that is not a known issue failed, or when no test ran. Each test folder holds
``test.log`` (every step with its command), ``sim.log`` and ``result.json``.

``make test SIM=verilator`` runs the same lists in Verilator (``--binary
--timing --assert``) with the same plusargs, into ``build/tests-verilator/``,
and ``make test-verilator`` runs only the top-level tests there. Tests with
the same file list, top, parameters and defines share one build, and
``@randinit`` shares it too, because Verilator takes the random start state
as a run option (every variable starts from a random value). The runner
starts the first test of every build first, so that different builds go
side by side. Warnings do not stop that build, because ``make lint`` covers
them, but an elaboration ``$error`` does. Verilator stops at the first
failed assertion unless the run gets ``+verilator+error+limit+N``.

Verilator inlines every task and function of a module at each call, and the
tests are tasks of ``rft_tb_top``, so the whole test library ends up in one
initial block. Two settings keep its build short. Gate deduplication is off
(``-fno-dedup``), because it compares the block's statements pairwise, and
``dv/tb/verilator.mk``, which Verilator's make reads after its own
makefile, compiles the file that holds the block's one function of about
20 MB of C++ at ``-O0``, because gcc spends minutes optimizing it. That file
is the first of the root module's (``V<top>___024root__0.cpp``). The rest
of the design is compiled at ``-O1``, which ran an 80-row version of
lms_converge in 7 s where ``-O0`` took 55 s, and the precompiled header is
not used, because it would have to match each file's optimization level.
The register port requester is a class behind a virtual interface
(``dv/tb/rft_tb_apb.svh``), which Verilator does not inline, so the block
is about half as large as with a requester written as tasks. Keep new
shared test helpers small, or put them in a class, for the same reason.
``VLT_BUILD_JOBS`` (2 by default) sets the make jobs of one build. At most
two builds run at once (``dv/run_tests.py --builds``), because gcc takes
over 6 GB for the testbench's initial block, and six of the builds of
``make coverage`` at once ran out of 23 GB.

Coverage
--------

``make coverage`` builds the testbench in Verilator with ``--coverage-line
--coverage-user`` and ``dv/lint/verilator.vlt``, whose ``coverage_off`` lines
leave the testbench, the checkers and the macro models out, and runs every
top-level test that is not tagged ``@slow`` into ``build/coverage/tests/``
(``TESTS`` narrows it). A test that fails in the simulation leaves no
coverage data, because Verilator stops at its first error without writing
it, while a test that fails only in its POST step keeps its data. The
report is still printed, and the target then fails if a test that is not
tagged ``@known`` failed. ``verilator_coverage`` merges the data of
every test into ``build/coverage/merged.dat`` and writes ``merged.info``
(lcov) and annotated sources (``annotated/``). ``dv/cov_report.py`` then
prints, and writes into ``report.txt``, the lines and branches hit per RTL
file, counting each point once over all its instances, and every covergroup
bin with its count. It fails on an unparsed line of the data, on a shipped
file that has procedural code but no coverage point, when the data holds no
covergroup bin, and when the whole design is below 90% of lines or of
branches. Files left out (``COV_EXCLUDE``) are named in the report, and
:doc:`verification` gives the reason for each.

Elaboration check
-----------------

``make elab`` has synthesis read the whole ``rft_rdc`` at its default size
under its rules for hand-written RTL and refuse any latch, combinational loop,
undriven or multiply driven net. The macro models are read as trusted black
boxes.

Synthesis
---------

``make synth`` synthesizes the default build to the ASAP7 regular-Vt cells at
the slow corner, with the macros as black boxes with their Liberty timing, and
keeps every ``rft_*`` module apart so that cells can be counted per unit.
``syn/constraints.sdc`` holds one clock of 3,000 ps with 50 ps of setup
uncertainty, the hold margin that the layout meets (Hold margin, below), and
separate minimum and maximum delays on every port. The reset input reaches
only the reset synchronizer, which asserts at once and releases through two
flops, so that input is never timed. The synchronized reset net is not
buffered before placement, so the asynchronous pins of the registers are not
timed before then either.

The summary (``build/synth/summary.txt``, also printed) gives the cells, the
standard cells per track (all standard cells over 32 tracks, against the
target of 30,000), the cells of each unit of one lane (the mean over the
lanes) against its line in ``syn/budget.tsv``, the cells of the shared control
per lane, the cells of every module of the first lane and the macros with
their counts. It gives the setup slack twice.
The first figure is synthesis' own estimate of the laid-out netlist, with its
wires, clock tree and port buffers. The second, with the five worst paths, is a
timing of the netlist with an ideal clock and wires estimated by fan-out, which
is more pessimistic on nets that layout will buffer. In the list of paths the
lane index is masked, so a path that every lane repeats takes one row, and the
``lanes`` column counts its copies among the 200 worst endpoints. A missing
report or report section fails the target. The target fails when the
cells per track exceed 30,000 or either figure of the setup slack is
negative. A unit over its budget line is shown, but does not fail the
target. ``make synth-lane`` does the same for one lane alone, into
``build/synth-lane/``.

Layout
------

The layout takes one lane with its shared control, that is ``rft_rdc`` with
``NUM_LANES=1``, ``TRACKS_PER_LANE=4`` and ``FIR_TAPS=10``, because the full
block is far past the 40,000 cells up to which a block is laid out whole. The
full size is synthesized and timed by ``make synth``.

``make pnr`` synthesizes that build into ``build/pnr/synth/`` with the inner
stages that the equivalence checker uses as hints, and with every register
keeping the polarity of its RTL value. The router then runs the stock
OpenROAD-flow-scripts on the netlist, with ``syn/layout.mk`` as the design
config and the flow's work folder in ``build/pnr/flow/``. The config names the
ASAP7 platform and the three register-file macros, the slow (WC) and fast (BC)
corners, and the same ``syn/constraints.sdc`` as synthesis. Four scripts of
the flow's steps stand beside it:

.. list-table::
   :header-rows: 1

   * - File
     - Step
     - What it does
   * - ``syn/macro_place.tcl``
     - macro placement (``MACRO_PLACEMENT_TCL``)
     - places every register file, fixed, before the macro placer runs, which
       then finds nothing left to place
   * - ``syn/pdn.tcl``
     - power grid (``PDN_TCL``)
     - the grid of the standard cells and one grid per register file
   * - ``syn/time_resets.tcl``
     - before the clock tree
     - drops the exception on the asynchronous pins, because the placement
       steps have buffered the reset net by then
   * - ``syn/layout_checks.tcl``
     - after the final report
     - writes the setup and hold slack at each corner, on the extracted
       parasitics, and the signal and clock nets that have no wires

Floorplan
~~~~~~~~~

The core is sized by ``CORE_UTILIZATION`` (55%) with a height of 1.4 times
its width and a margin of 2 um. The lane has 13 register files
(:doc:`memories`), each with every signal pin in one strip of M4 along a long
edge, which is the west edge in R0. They stand in a column on the west core
edge, mirrored (MY) so that the pins face east into the cells, and in a column
on the east edge in R0, with the pins facing west. ``macro_place.tcl``
computes the places from the core area of the run, so it does not depend on
the cell count:

* The macros are grouped by the module that holds their RAM wrappers (the
  survivor memory, the moments memory and so on). The tallest group goes
  first, and each group goes to the side with less height so far, so a
  group is never split. At the current size the survivor memory's six
  macros fill the west column, and the moments memory, the codeword delay,
  the segment ring and the retiming buffer the east one.
* A column is centred in the core height, with 1.44 um between macros. The
  places snap to the M4 pitch (0.048 um) in y, so the pins lie on their M4
  tracks. In x each macro moves by less than 0.144 um (the common pitch of
  the M3 and M5 tracks) to the first place where no M3 or M5 track crosses
  its pin strip and the first M5 track outside runs 4 nm beyond the pin
  edge. The router then reaches each pin by a via just outside the macro.
* A side whose column would run past the core starts another column 20 um
  further in, and the script stops with an error if the columns would meet.
* The I/O pins go on the north and south edges (``PLACE_PINS_ARGS``).

A pin strip that an M3 or M5 track crosses, or one with an M5 track just
outside its edge, leaves the router without clean access to those pins, and
the layout then ends with violations at the macro columns. The height of 1.4
times the width leaves the east column room in the core height.

The rows are cut 3 um off each macro's west and east edges
(``MACRO_ROWS_HALO_X``) and 2 um off its top and bottom, so no cell stands in
front of the pins.

The power grid has rails on M1 and M2 along the rows and pairs of VDD and VSS
straps on M5 (0.12 um wide, every 5.4 um) and M6. The register files have
their supply pins on M4, beside the signal pins. With the stock grid the core's
M5 straps cross the macros wherever their pitch puts them and drop vias onto
those supply pins, also within a few tracks of the signal pins. Each register
file therefore has a grid of its own in ``pdn.tcl``, with two pairs of M5
straps 3 um or more from the pin edge, tied to the macro's M4 supply pins and
to the M6 straps above. The halo of that grid on the pin side keeps the core's
M5 straps 3 um off the pin edge, as far as the rows are cut (the grid refuses
a halo that overlaps rows). No grid has straps on M4, so no strap or grid via
stands within 3 um of the pins on M4 or M5.

``syn/layout_report.py`` reads the flow's final metrics, the detailed router's
violation report and metrics, the file of ``layout_checks.tcl``, every stage
log and every SDC that the flow wrote, prints the summary below and writes it to
``build/pnr/summary.txt``. It fails on a missing report or section, on a line
of the check file or of the violation report that it does not understand, on
a violation count that differs between the router's report and its metrics,
on an error line in any stage log, on a stage log without its closing time,
which is a stage that did not finish, on a repair log without its line of
hold buffers, and on timing derates that differ between the SDCs of the flow.
The target fails unless every net is routed, the router leaves no violation,
and no setup or hold slack is negative at either corner.

.. list-table::
   :header-rows: 1

   * - Figure
     - Source
   * - Standard cells (taps included, fill not), macros, areas, utilization
     - the flow's final metrics
   * - Setup and hold slack at WC and BC
     - ``layout_checks.tcl``
   * - Timing derate
     - the ``set_timing_derate`` lines of every SDC that the flow wrote
   * - Hold buffers of each repair
     - the repair's count in the logs of the clock-tree and global-route
       steps
   * - Nets without wires
     - ``layout_checks.tcl``
   * - Violations after routing, by type and layer
     - the detailed router's metrics and ``5_route_drc.rpt``
   * - Run time
     - the closing line of every stage log, summed

Hold margin
~~~~~~~~~~~

The ASAP7 libraries carry no on-chip variation and the platform sets no
derate, so ``syn/constraints.sdc`` gives the hold margin as a budget of its
own in three terms.

.. list-table::
   :header-rows: 1

   * - Term
     - Value
     - What it covers
   * - Early derate on clock cells and wires
     - 0.95
     - local variation between the launch and capture branches of the tree
       below their common point
   * - Early derate on data cells and wires
     - 0.95
     - a short data path running faster than the fast corner's tables
   * - Hold uncertainty
     - 10 ps
     - what does not scale with delay: tree jitter from supply noise, which
       moves the two branches apart, and the extraction's error on short
       wires

The kit gives no figure for local variation, so 5% is our budget for it.
The whole spread sits on the early side. The capture branch keeps the delay
of the corner's tables, while the launch branch and the data may run 5%
faster. The timer removes reconvergence pessimism, so the part of the tree
that launch and capture share gets its derate back. A path whose launch
branch runs L below the common point and whose data take D therefore loses
0.05 (L + D) of hold slack to the derates. Period jitter does not move an
edge against itself, so it takes no hold margin. The derates also make the
capture clock of a setup check 5% early, which costs setup slack in the same
way.

Every step of the flow reads the SDC that the step before it wrote. The
derate stays in each of them, from ``1_synth.sdc`` to ``6_1_fill.sdc``, which
the final report reads, as one line (``set_timing_derate -early 0.95``,
because the four are equal). The hold repair and the final slack therefore
time against it, and ``layout_report.py`` fails the run when an SDC of the
flow lacks the derate of the constraints or differs from the others. The
repair runs in the clock-tree step and again after global routing, aims at
20 ps over the margin (``HOLD_SLACK_MARGIN``), and pads only the paths under
that. A flat uncertainty in place of the derates would have to cover the
deepest branches on every path, and at 50 ps the clock-tree step's repair
runs into its buffer limit (:doc:`design_review`).

Results
~~~~~~~

The last run of ``make pnr``, on the current tree, closed. The figures are
those of its summary.

.. list-table::
   :header-rows: 1

   * - Measure
     - Value
   * - Standard cells (taps included, fill not)
     - 159,330
   * - Hold buffers (clock-tree step and global routing)
     - 11,961 and 1,492
   * - Macros
     - 13
   * - Standard-cell area
     - 22,587.7 um2
   * - Cell area with macros
     - 26,005.3 um2
   * - Core area
     - 43,826.4 um2
   * - Utilization
     - 59.3%
   * - Setup slack at WC and BC
     - +668.3 ps and +1,586.0 ps
   * - Hold slack at WC and BC
     - +43.2 ps and +14.7 ps
   * - Nets without wires
     - 0 of 165,868
   * - Violations after routing
     - 0
   * - Run time of the stages
     - 3.4 min with ``JOBS=8``

The worst hold path at BC (``6_finish.rpt``) runs from a write data register
of the traceback through one inverter into a write data pin of the register
file of the retiming buffer, whose hold time is 50 ps. The repair ends under
its own aim at BC (+14.7 ps against 20 ps), because the final timing on
extracted wires differs from the global-route estimate that it works on.

Equivalence
~~~~~~~~~~~

``make eqcheck`` proves the routed netlist of ``make pnr`` (the flow's
``6_final.v``, without fill and tap cells) equal to the RTL of the same build,
with the macros compared at their pins and the synthesis stages as hints. The
reference is written from the RTL with every out-of-range select read as x,
and such an x is a don't-care of the proof. The proof does not look for
glitches on clocks and clears, because the checker's rule for them cannot be
met on the reset synchronizer (``tools/README.rst`` gives the details). The target passes only when the
checker ends with a proof of equality, so a difference, an undecided proof or
a time-out (an hour) fails it. Its files are in ``build/pnr/equivalence/``.
On the routed netlist of the last ``make pnr`` (Results, above) the checker
found no difference and ended with exit 0.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make netlist-sim`` runs the top-level test ``basic_l1`` on the synthesized
netlist of the layout build with the ASAP7 cell models and without their
timing. Every register starts unknown. The testbench is built with
``RFT_TB_PORTS_ONLY``, which leaves out its probes of the internal streams and
the bound checkers, so the test's POST step compares the output stream with
the model. The stand-in ``dv/tb/gate/rft_rdc.sv`` wraps the netlist (renamed
``rft_rdc_gates``) and fails the run when any control output (``afe_valid``,
``wr_tready``, ``wb_strobe``, ``wb_gate``, ``pready``, ``pslverr``,
``m_axis_tvalid``, ``m_axis_tlast``, ``irq``) is unknown at a clock edge after
the reset was released. The test passes on the same rules as in ``make test``,
and the run is in ``build/netlist-sim/``. On the synthesized netlist of the
last ``make pnr`` it passed, with the control outputs known in all 19,216
cycles after reset.

Proofs
------

``make formal`` runs every ``dv/formal/*.sby`` with SymbiYosys from the
repository root, so the ``[files]`` of a job name paths from there, into
``build/formal/NAME/``, one task at a time and ``JOBS`` tasks at once. It
fails when there is no job, and when a task ends in anything but a pass, an
undecided proof included. A task that runs longer than ``FORMAL_TIMEOUT``
(600 s by default) is stopped and fails. The tasks named in
``dv/formal/known.txt`` fail on the current design. They are run and
reported as known, with their result, and do not fail the target. The last
line gives the passed and known tasks and the run time.

Mutants
-------

``dv/mutants/mutants.tsv`` holds deliberate one-line faults of the RTL, with
the old and the new text of the line and the test that must catch each one.

``dv/mutants/draw.py FILES..`` (or ``--units fe,eq,..`` with ``--skip FILE``
for files of those units to leave out) draws lines of the given unit files with
``shuf`` from a byte stream fixed by ``--seed``, half of them control and half
data, and picks each line's fault from a fixed list of operators: ``==`` and
``!=`` swapped, ``<`` and ``>=`` (and ``>`` and ``<=``) swapped, ``&&`` and
``||`` swapped, ``+`` and ``-`` swapped, ``&`` and ``|`` swapped, ``<<`` and
``>>`` swapped, an ``if`` condition inverted, ``1'b0`` and ``1'b1`` swapped, a
constant assignment (a reset value, for example) replaced by a hold of the
register, and a constant off by one. A line is control when its code (after a
case label) holds a condition (``if``, ``case``, ``?``), a comparison or a
logical operator, or when the signal it assigns is named for control (valid,
enable, state, count and similar words). Every other line is data. The script
only appends rows, with ``test`` unset, ``in_ci`` 0 and the status ``new``,
and skips lines that already have a row. When an edit moves a row's line, the
row keeps its old and new text, and ``draw.py --relocate`` updates its line
number. With ``--since REV`` it follows each line through the diff of its file
from that revision, so a text that stands on several lines (M052, M131) is
placed too. Without it, and in run.py when the number is stale, a line is
found by its text only where exactly one line of the file holds it.
``draw.py --add FILE:LINE --new TEXT`` appends one given fault, for a row that
comes back on the line that now does the job of a line that was rewritten.

Two draws made at the same time must not give out the same ids, so
``--first-id N`` starts the new rows at N when the table's highest id is
lower. The rows from M100 up were drawn this way.

``dv/mutants/run.py`` copies the tree to ``build/mutants/ID/tree``, applies a
row and runs its test there through the test runner. The test must first pass
on an unchanged copy. A row is killed when its test fails, and it survives
when the test passes. A build error or a wall-clock time-out is no kill, so it
fails the run, and so does a row whose line no longer holds the old text.
Such rows are the only ones that may leave the table.

``make mutants`` runs the whole table, ``JOBS`` rows at a time. A row with a
test runs it on its copy with ``MUTANT_TIMEOUT`` seconds a step (300 by
default). A row with the
status ``equivalent: proof`` runs ``equiv.py`` on its proof files, with
``EQUIV_TIMEOUT`` seconds each, and the proofs start first because they take
longest. A row with the status ``waived: reason`` (two at most) is listed with
its reason and not run. Its ``in_ci`` is 0, as is a new row's until its
test or proof is filled in, and every other row's is 1. The
target prints one line per row and then the rows killed, proved equivalent,
waived, survived and not built, and the rest (undecided, timed out or not
run). It fails unless every row is killed, proved or waived, except that a
row whose status in the table is already ``survived`` is a known issue and
does not fail it, as a test tagged ``@known`` does not. A row without a test
and without a proof fails it. ``make mutants MUTANTS="M045 M046"`` or
``python3 dv/mutants/run.py ID..`` runs given rows, and ``--update`` writes
the test results into the status column.

``python3 dv/mutants/equiv.py ID..`` proves rows equivalent. It copies
``rtl/`` twice, applies the row to the second copy and runs every proof file
of the row on the pair, and each must pass:

* ``dv/mutants/eqy/ID.eqy`` and ``ID_NAME.eqy`` run eqy, with induction of up
  to five steps per partition, from any state. A build with other parameters
  gets a file of its own (``M038_tpl2.eqy``).
* ``dv/mutants/eqy/ID.equiv`` runs Yosys's own equivalence passes on the two
  designs, flattened, for a row that changes logic but no register. Registers
  are paired by name, and ``equiv_simple`` and ``equiv_induct`` prove every
  output and register input equal from any state in which the paired
  registers agree. ``reader = slang`` reads the RTL with read_slang instead of
  Yosys's own reader, and the proof then also fails on a net with two
  drivers. M059 needs it, because Yosys's reader spent over 20 minutes in
  ``proc`` on the loops of the output scheduler.
* ``dv/mutants/eqy/ID.reset`` runs SymbiYosys on a wrapper that holds both
  designs, flattened, with every register made an output. Both are in reset
  in step 0 and get the same inputs after it. A register without a reset in
  both designs starts at any value, the same in both, and one with a reset in
  only one of them (a row that replaces a reset value by a hold) starts at any
  value in the other. The outputs must agree from step 1 (an output listed in
  ``care`` only while its condition holds, such as a write address beside its
  enable). The registers must agree in every step, or match by ``relation``
  where ``exclude`` names them, and k-induction of ``depth`` steps proves it
  for every step after reset. A relation names a register or output as
  ``gold_NAME`` or ``gate_NAME`` and the step count as ``step``. For a row
  that changes a reset value, ``settle`` lets the registers differ before
  that step, and an induction of ``settle`` + 1 steps closes the proof,
  because two designs with the same state and next-state logic stay equal.
  ``mode`` must be ``prove``, because a bounded check proves nothing past its
  last step.
* Sections ``[reset NAME]`` after ``[reset]`` are further builds of the same
  proof, and their keys replace those of ``[reset]`` (``params =
  TRACKS_PER_LANE=2``). Every build must pass.
* ``shared = 1`` also compares the registers and the
  relation in the reset step. The equalities then hold with no condition, so
  the solver merges the two copies of the unchanged logic. Without it, the
  induction of ``rft_pqual`` had no answer after five minutes, and with it
  and ``engine = smtbmc bitwuzla`` M041 takes a few seconds.
* ``engine = abc dprove`` skips SymbiYosys. The script prepares the wrapper
  as SymbiYosys prepares a model for ABC, writes it as AIGER and runs ABC's
  dprove, which merges the registers that agree in both designs and proves
  every assertion from reset. Only "Networks are equivalent" passes. M006,
  M013 and M104 need it, because the smtbmc induction of ``rft_eq`` and
  ``rft_agc`` had no answer within minutes.

The outputs of the reset step itself are not compared, because every
register of the block is in reset then and no memory is written. A missing
proof file, an undecided partition or proof, or a time-out fails it. ``make
mutants`` reruns the proofs of every equivalent row, each row with one job.

``make mutants-equiv`` runs ``equiv.py --all``, which takes every row whose
status is ``equivalent``, or the rows named in ``MUTANTS``. It first checks that the row's old text is still at
the row's line. A row whose text moved is reported with its new line, and
``python3 dv/mutants/draw.py --relocate`` then updates the table. A row whose
text is gone leaves the table. The status must name exactly the row's proof
files in ``dv/mutants/eqy/``. Each row runs in its own folder
``build/mutants-equiv/ID/``. The rows without an eqy file run first, up to
``JOBS`` at once and each on one core. The eqy rows follow one at a time, and
eqy runs ``JOBS`` partitions at once. eqy splits a unit into a thousand or
more small partitions, and on one core the equalizer's row (M020) alone took
13 minutes. Each proof file has ``EQUIV_TIMEOUT`` seconds (1,200 by
default). The target prints one line per row as it finishes:

* ``proved`` when every proof file of the row passed,
* ``NOT PROVED`` when a tool finished with a counterexample, a failed or
  undecided partition, or an undecided proof,
* ``ERROR`` with its reason for a moved or missing line, a missing tool or
  proof file, a design that does not read, a crash or a time-out.

The last line gives the rows proved, not proved and in error, and the time.
The target fails unless every row is proved.

CI
--

``.ci/run`` runs from a clean clone with an empty home folder and no input. It
installs the Debian packages it needs if they are missing and the Python
packages of ``dv/model/requirements.txt``, checks that every tool of the flow
is installed (they come with the machine and no package registry serves
them), prints their versions and runs ``make ci``.
