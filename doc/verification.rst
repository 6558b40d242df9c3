Verification
============

The top-level testbench drives ``qd_top`` at its ports and closes the loop through the C plant.
Around the block sit the models of the analog macros: the Vout, current and auxiliary ADCs, the
overcurrent, zero-cross and overvoltage comparators, and the edge cells that rebuild every gate
edge at fine-step resolution and step the plant once per clock with the sub-clock edge times.
Observer modules are bound to the ports of ``qd_regs``, ``qd_sample``, ``qd_comp`` and
``qd_dpwm``. They pass every transaction to the C reference model by direct DPI-C calls and
compare what comes back. Expected values come from the reference model, from the plant, from the
floating-point scripts or from the testbench's own implementation of a documented rule, never
from the design.

Every case starts from a random state of every register that reset does not set
(``+verilator+rand+reset+2``), runs on a fixed seed with assertions on, prints its progress and
its figures, and ends with ``PASS`` or ``FAIL`` and its wall time. Each run ends with the line
``N passed, N failed``. An assertion that fires inside a case fails that case.

Suites
------

``make test`` builds and runs every suite below and closes with one ``N passed, N failed`` line
over all of them. A case listed in ``dv/known_issues.txt`` still runs and is reported as a known
failing case. Every other failing case, a missing closing line, a crash or a time-out fails the
run.

==============  ===========================================================================
Suite           Contents
==============  ===========================================================================
model           Hand-computed cases of the C reference model, from the unit documents
plant           Physics of the C plant at a fixed duty, against figures computed apart
loopcheck       Floating-point loop on the C plant, 10 A to 50 A step at 100 A/us
loopsteady      Floating-point loop on the C plant, phase duties in steady state at 45 A
comp_s1, s2     ``qd_comp`` unit bench, every output clock-exact against the model
sample_s1, s3   ``qd_sample`` unit bench, every output clock-exact against the model
dpwm            ``qd_dpwm`` unit bench, edge cells, invariants and the model, 26 tests
matrix_s1, s2   ``qd_matrix`` unit bench, every output clock-exact against the model
matrix_loop     Balancing loop with the committed design banks on the averaged array
offset_s1, s2   ``qd_offset`` unit bench, every output clock-exact against the model
fault_sat       ``qd_fault_sat`` unit bench, the saturation condition clock-exact against the
                model
top_*           Top-level testbench below
top_float_*     Closed loop at 10 A, 45 A and 60 A at 48 V, and at 10 A and 45 A at 36 V and
                60 V, replayed with the compensator preloads and the Vin samples through the
                floating-point compensator and feed-forward (``comp_response.py
                --compare``), every latched duty in a 300 us window within 2 LSB
==============  ===========================================================================

The unit benches of ``qd_comp``, ``qd_sample`` and ``qd_dpwm`` drive the unit's ports with
directed and random stimulus on fixed seeds, with reset asserted in mid-operation, and compare
every output in every clock with the C reference model (``dv/model``). The DPWM bench rebuilds
every gate edge in fine steps and checks the gate invariants at that resolution.

The benches of ``qd_matrix`` and ``qd_offset`` serve the load port from a store model that
follows the rules of the interface specification (Load ports): a read requested in clock t
returns in clock t + 2, and the bench checks the burst length and the address range. Their
models (``model_matrix.c``, ``model_offset.c``) follow the unit documents clock by clock.

The bench of ``qd_fault_sat`` (``make run-fault_sat``) checks the saturation rule of the fault
manager document (Inductor saturation) with ``model_fault_sat.c``, which follows that section
clock by clock. A ``>=`` in place of the ``>`` of the rule survives ``top_fault``, whose cases
never bring the rise exactly to the limit, so the bench places it there. Every directed case
also checks the expected condition after each sample, apart from the model, and a concurrent
assertion keeps the samples of each phase at least 16 clocks apart.

=================  ======================================================================
Case               What it checks
=================  ======================================================================
matrix arithmetic  Error rule of the matrix document against hand-computed values
first_load         No trim moves before the first bank load, then the load and its timing
random_stream      Period schedule of samples with 15% tainted, random gains and shifts
random_times       Samples and update points at random clocks, several in one clock
active_sets        Every one of the 63 active sets with its design bank
corners            Gains 0 to 65535, shifts 0 to 15, trim limits 0 to 32767, full-scale
                   coefficients and errors, clamp at the limit
pause_enable       Pause and enable toggled in mid-stream and inside rows
mask_change        Active set changed in mid-stream, loads requested late, early or twice
reload             Store rewritten under a running bank, commit reloads, reload and request
                   in one clock, reload during a load
late_rows          Peaks 0 to 60 clocks before their own update points, all six in one clock
reset (matrix)     Reset in mid-operation and a load request in the first clock after it
offset arithmetic  Run extension of the offset document against hand-computed values
loads              Even offsets before any load, loads from an enable rise and from
                   ``load_i``, write-back, a request replacing a pending one, requests while
                   disabled
descent_four       Descent on four phases at 25% duty from skewed bank offsets, 300 periods
descent_five,      The same on five phases, on three phases at 40% duty, and in leading and
three, leading,    dual-edge modulation with a wider sample-window guard
dual
taint_dither       8% tainted sums, dithered period, settle and measure counts changed
halving            A flat estimate: delta halves at every sweep down to the floor, a lower
                   ``delta_init`` and a zero step during the descent
rejection          Candidates outside the bound and inside sample windows
pause_mask         Pause, disable and mask changes with write-back in mid-descent
reset (offset)     Reset in mid-descent and a load request in the first clock after it
run_after_taint    Two phases with a fixed stream in which every other window ends with a
                   tainted sum, which is an after-sample only at the bank offset. No run
                   may start from it, so every clean window measures 30 codes at every
                   offset and no candidate is better
run_before_pair    The same with two before-samples 40 clocks apart. The second one has
                   its edge 8 clocks after its sample at the bank offset and at its
                   sample elsewhere. No run may join them, so every window measures 300
                   codes
exact_limit        Rise 360 against E 5760 at factor 16 (limit 92160, 256 times 360) never
                   trips, rise 361 trips on its second sample, on every phase
boundary           60 random operating points, each with the largest rise below the limit
                   and the smallest one above it
run_count          Alternating hits never trip, the run stops at 3, and a miss or a
                   falling current ends it
taint              Tainted valley, tainted peak and a 200-clock gap neither count nor
                   clear the run
limit_zero         A slope, factor, on-time or Vin headroom of 0 clears the run at any rise
rise_clamp         E clamped at 65535 with a factor of 1: rise 255 never trips, 256 does
all_phases         Six captures in one clock enter the check one after another
stopped            A phase that stops for one clock loses its run, a stop in each clock of
                   a check in flight, and 400 random samples among random stops
random             4,000 samples over the legal ranges, half near the limit, each taint
                   flag on 10%, operating point and factor moved with checks in flight
reset (fault_sat)  Reset with checks in flight and a sample in the first clock after it
=================  ======================================================================

No case of the offset bench reaches the give-up rule (16 unclean windows before the last clean
one of a measurement), so that rule is not covered by the bench yet.

``matrix_loop`` runs the fixed-point rules of the matrix document with the committed banks on
the averaged coupled array of the plant parameters, with a duty skew of up to 9 LSB per phase,
at 40 A for 3,000 periods in every active set of two or more phases. Each row takes the codes of
the period before, as the window means of the unit do. It checks that the imbalance ends within
two current LSB (0.125 A) and that no trim ends at its limit.

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate test bugs: one-line faults drawn with ``shuf`` from
the lines of the built units by ``scripts/mutants.py``, each with the fault operator from a fixed
list, the test run that must catch it and, in the ``args`` column, the plusargs of the case that
kills it (``+CASE=name``, with ``+ROW=name`` for a row of the fault table). The table is committed
before it is run. A row whose ``test`` column reads ``equiv`` is not simulated: it counts only when
``make mutant-equiv ROW=n`` proves with a tool that the mutant equals the design.

The table holds 35 rows: ``qd_dpwm`` 4, ``qd_sample`` 4, ``qd_comp`` 5, ``qd_regs`` 3,
``qd_telem`` 2, ``qd_matrix`` 2, ``qd_offset`` 4, ``qd_fault`` 4, ``qd_phase`` 2,
``qd_transient`` 3 and ``qd_seq`` 2. ``MUTANT_UNITS`` names every unit, so ``make mutants`` runs
the whole table. ``make mutants MUTANT_ONLY=10,24`` runs the rows you list.

Rows that came back
~~~~~~~~~~~~~~~~~~~

Five rows had left the table, and four rows were drawn in their place: row 11 for row 10, row 33
for row 24, and rows 34 and 35 for rows 22 and 28. Each of the five is back under its own id with
its original fault, on the line that now does the job of its old line, and the rows drawn in their
place stay.

===  ===================================  ==================================  ===============
Row  Why it left                          Line now                            Fault
===  ===================================  ==================================  ===============
10   It did not build: on                 ``qd_pkg.sv`` 671, the bound of     ``(width - 1)``
     ``qd_comp_window.sv`` line 109 the   ``sat_signed``, which gives the     to
     widened constant raised Verilator's  negative saturation of the          ``(width + 1)``
     WIDTHTRUNC warning, which is fatal   compensator error
11   Its line went when the rewrite fit   ``qd_comp_run.sv`` 300, the fit     ``==`` to
     check was rewritten                  check now                           ``!=``
22   Its line (``after16_q``) went        ``qd_offset_check.sv`` 187,         ``+`` to ``-``
                                          ``low_rise_q``, ``own_after_i``
                                          plus the guard
24   Its line went                        ``qd_fault_resp.sv`` 70, the retry  ``<`` to ``<=``
                                          limit compare
28   Its line went                        ``qd_transient_duty.sv`` 95,        ``==`` to
                                          ``duty_count_q``                    ``!=``
===  ===================================  ==================================  ===============

The compensator error has been saturated by the package function ``sat_signed`` since the window
was rewritten, so row 10 now puts its fault, ``(ErrorW - 1)`` to ``(ErrorW + 1)`` on the old
line, on the bound of that function. It builds there without a warning,
and no mutant copy is built with warnings made non-fatal. The function also saturates the rewrite
output and the accumulator sum of ``qd_comp``, so the fault reaches them too. Row 11 now has the
same line and the same fault as row 30, so the two rows are one mutant. The sum of row 22 is formed
twice, on line 187 for the turn-on window and on line 188 for the turn-off window, where the old
``after16_q`` fed both, and only line 187 is faulted. The counter of row 28 counted the duty
words, which ``duty_count_q`` does now. The block mean of u beside it was added later with a
counter of its own.

No fault was rewritten and no other row was redrawn. Row 8 follows the renamed step constant of
its line (``StepPoleAddFirst`` became ``StepAddA1``) with the same fault, and the other rows have
followed their lines as these moved.

Running the table
~~~~~~~~~~~~~~~~~

``make mutants`` applies each row to a copy of its own, builds only the bench of the row's test
and runs the case that the ``args`` column selects, or the whole test where the column is empty.
If the selected case does not kill the row, the whole test runs as well, and the row's line says
that its ``args`` column names the wrong case. A waived row, and a row listed in
``dv/known_issues.txt``, runs its own case alone. The rows of top-level tests start first. A
time-out ends every process of the run, the simulation included.

A row is killed only by a test failure: a failing case that is not in ``dv/known_issues.txt``, or
an assertion that stops a unit bench before its closing line. The cycle limit of the top-level
testbench (``+CYCLE_LIMIT=n``) fails the running case, so it counts too. None of the following is
a kill: a build error, a wall-clock time-out (``MUTANT_TIMEOUT``, 900 s), a run step that fails
before its test writes a log, a selection that ran no case, or a failing run whose log names no
failure. An ``equiv`` row that ``make mutant-equiv`` does not prove, because the target is
missing, the tool fails or the proof times out, counts as survived. At most two rows of the
table may be waived, and a third waiver fails the run.

Each row's line names the failing cases and gives its build and run time and how many of its
compiles came from the cache. The run closes with ``N passed, N failed`` (killed and proved rows,
then survivors) and, on the last line, ``mutant counts: K killed, P proved equivalent, W waived,
S survived, T total``.

Every Verilator build compiles each generated C++ file on its own (``--output-groups 0``) through
ccache, whose cache is ``build/ccache``. Each make takes its own tree as the ccache base
(``CCACHE_BASEDIR``), so a mutant copy sees the same relative paths as the main tree and shares
its cache. Run ``make builds`` or ``make test`` before ``make mutants`` so that the copies find the
main tree's objects there. A fault on one RTL line then changes only a few of the generated C++
files of the top-level testbench (two for row 5), and a mutant build verilates the tree, compiles
those few files and links.

ccache also hashes the locale variables (``LANG``, ``LC_ALL``, ``LC_CTYPE`` and
``LC_MESSAGES``). When the locale is C, as with the empty environment of CI, Python sets
``LC_CTYPE=C.UTF-8`` for itself and every process it starts, so the copies, which
``scripts/mutants.py`` builds, missed every object of the main tree, built from the shell, and
found only those of the copies before them. That is why the first copies of each bench compiled
cold in the earlier CI runs. ``make mutants`` therefore runs the script with
``PYTHONCOERCECLOCALE=0``. In a clone run with an empty environment, the copy of row 8 took 0 of
its 23 compiles from the cache before this change, and the copy of row 9 took 22 of 23 after it.

A fault that changes a parameter of an instance (row 17) gives the module a class of its own,
which changes the class header that every generated file includes, so that copy compiles cold
whatever the cache holds. The script finds such rows by a parameter name in CamelCase at the start
of the line, starts them first, and compiles their copies with ``OPT_FAST=-O0`` as in the macro
build. Without ccache on the path, every build still runs, only slower.

Results
~~~~~~~

The table below is the mutant stage of a ``.ci/run`` on a clean clone (``make mutants``
with ``MUTANT_JOBS=3`` and ``VJOBS=4``, beside ``make test`` on the eight cores, while other
simulations shared the machine at a load average of about 30). Build is the time of the row's own
bench build, with the compiles of it that came from the cache, and run is the time of its runs, or
of its proof for an ``equiv`` row. The stage took 1,039 s. In the later run with little other load the stage took
609 s with the same verdict for every row.

===  =========  ================================================  ========  ==================  ============
Row  Unit       Test and case                                     Verdict   Build, cache hits   Run
===  =========  ================================================  ========  ==================  ============
1    dpwm       ``dpwm``                                          killed    19 s, 41 of 44      10 s
2    dpwm       ``dpwm``                                          killed    16 s, 41 of 44      7 s
3    dpwm       ``dpwm``                                          killed    17 s, 42 of 44      9 s
4    dpwm       ``dpwm``                                          killed    15 s, 42 of 44      40 s
5    regs       ``top_regs`` ``regs_crc``                         killed    71 s, 141 of 143    2 s
6    regs       ``top_regs`` ``regs_crc``                         killed    69 s, 140 of 143    2 s
7    regs       ``top_regs`` ``regs_access``                      killed    60 s, 141 of 143    3 s
8    comp       ``comp_s1``                                       killed    13 s, 21 of 23      8 s
9    comp       ``comp_s1``                                       killed    10 s, 22 of 23      1 s
10   comp       ``comp_s1``                                       killed    13 s, 20 of 23      7 s
11   comp       ``equiv``                                         proved                        16 s proof
12   sample     ``sample_s1``                                     killed    10 s, 22 of 24      49 s
13   sample     ``sample_s1``                                     killed    10 s, 22 of 24      43 s
14   sample     ``sample_s1``                                     killed    9 s, 22 of 24       43 s
15   sample     ``sample_s1``                                     killed    9 s, 23 of 24       41 s
16   telem      ``equiv``                                         proved                        133 s proof
17   telem      ``top_regs`` ``regs_telemetry``                   killed    535 s, 12 of 143    88 s
18   matrix     ``matrix_s1``                                     killed    8 s, 19 of 21       7 s
19   matrix     ``matrix_s1``                                     killed    13 s, 19 of 21      8 s
20   offset     ``offset_s1``                                     killed    7 s, 19 of 21       28 s
21   offset     ``offset_s1`` ``run_after_taint``                 killed    7 s, 20 of 21       1 s
22   offset     ``offset_s1``                                     killed    8 s, 20 of 21       28 s
23   fault      ``top_fault`` ``fault_ov_warn``                   killed    65 s, 140 of 143    3 s
24   fault      ``top_fault`` ``fault_adciph_hiccup_persistent``  killed    51 s, 168 of 170    3 s
25   fault      ``fault_sat`` ``exact_limit``                     killed    6 s, 21 of 22       0 s
26   phase      ``top_phase`` ``phase_load_ramp``                 killed    75 s, 142 of 143    231 s
27   phase      ``top_phase`` ``phase_store_load``                killed    66 s, 142 of 143    3 s
28   transient  ``top_trn_step`` ``trn_step_10_50``               killed    70 s, 142 of 143    127 s
29   transient  ``top_trn_step`` ``trn_step_10_50``               killed    70 s, 141 of 143    116 s
30   comp       ``equiv``                                         proved                        15 s proof
31   seq        ``top_seq`` ``seq_prebias_below``                 killed    66 s, 141 of 143    17 s
32   seq        ``top_reset`` ``reset_closed_loop``               waived    66 s, 141 of 143    180 s
33   fault      ``top_fault`` ``fault_ov_latch``                  killed    68 s, 141 of 143    3 s
34   offset     ``offset_s1``                                     killed    8 s, 19 of 21       28 s
35   transient  ``top_trn_step`` ``trn_step_10_50``               killed    69 s, 142 of 143    128 s
===  =========  ================================================  ========  ==================  ============

Row 24 was run alone again (``make mutants MUTANT_ONLY=24``) after its case became
``fault_adciph_hiccup_persistent``, and its line shows that run. In all, 31 rows were killed, 3
were proved equal to the design, 1 was waived and none survived, of 35. Every row built only the bench of its test. Every copy but that of row 17 took all but one
to three of its compiles from the cache, the first copy of each bench included, and a top-level
copy took 60 to 75 s, mostly verilation. Row 17 changes a parameter and compiled cold at -O0 in
535 s, and its case ran in 88 s. In the run of the tree before these changes, on the same loaded
machine, the copies of rows 5, 6 and 17 took 0 to 3 of their 143 compiles from the cache and built
in 1,088 to 1,096 s each, row 17 at -O1, and the first copy of each unit bench took 6 or 7 of its
compiles from it.

Row 32 is the one waived row. It moves the negative saturation bound of the sequencer's preload
error by two, so of every preload error only -131071 changes (to -131072, one LSB of ``sat_18``
in the Sequencer document, Soft start). No case sets the prebias codes and ``CMP_VREF`` that give
exactly that error, and ``qd_seq`` has no unit bench, so it is neither killed nor proved.

Rows 11, 16 and 30 were waived or survived before and are now proved equal by
``make mutant-equiv``. Row 25 is killed by the exact-limit case of the saturation bench
``fault_sat``, whose rise equals the limit exactly. Row 27 survived ``phase_load_ramp``, and the
whole ``top_phase`` with no failing case. Its only effect is that the first bank request after
reset names bank 0 instead of the active mask. The matrix observer now checks that request after
every reset in every top-level case (see Checks in every closed-loop case), so the row names
``phase_store_load``, the shortest case of ``top_phase``.

Two rows first ran a case that did not kill them, and their ``args`` column was changed to the
case that does: row 23 survived ``fault_ov_latch`` and is killed by ``fault_ov_warn``, and row 31
survived ``reset_closed_loop`` and the whole ``top_reset`` and is killed by ``seq_prebias_below``
of ``top_seq``. Row 24 is killed by ``fault_adciph_hiccup_persistent``, whose current ADC misses
every request through every restart. It first named ``fault_adciph_hiccup``, whose restart now
succeeds because the missing run is dropped while the phase does not run. ``make lint`` fails
when a row no longer names the line that holds its fault (``scripts/mutants.py check``), so a moved
line is found before the mutants run.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A row that is argued equivalent is proved with ``make mutant-equiv ROW=N``. The script
``scripts/mutant_equiv.py`` reads the row and applies its fault to a copy of the file, as
``make mutants`` does, and fails when the line does not match the ``old`` column. Yosys reads both
versions of the row's module with ``read_slang`` and ``QD_NO_ASSERT``, as synthesis does, so
assertions and cover points are left out and are never compared. ``miter -equiv`` gives both
copies the same inputs, and a wrapper asserts in every step that each output of the design equals
the same output of the mutant. Reset is asserted in the first step and is free after it.

SymbiYosys runs two engines side by side on the miter: ``smtbmc bitwuzla``, a base case and
k-induction to depth 40, and ``abc scorr; pdr``, register correspondence followed by PDR. The
target exits 0 only on a full proof. A counterexample, an undecided proof (``EQUIV_TIMEOUT``,
900 s) or a tool error fails it. For a counterexample the script prints the trace file, the reset
input over the steps and the first step at which an output differs, with both values.

Both copies start every register from zero, and undefined constants become zero in both. No start
value reaches an output, because reset is asserted in the first step, and the equal start values
let ABC match the registers of the two copies. A register without a reset fails the target,
because each copy would start it from a free value of its own. The proof uses the default
parameters of the module, which are those that ``qd_top`` sets for the rows below.

===  =================  ===================================================  =======
Row  Module             Result of ``make mutant-equiv``                      Time
===  =================  ===================================================  =======
8    ``qd_comp_run``    Counterexample from the smtbmc base case: ``sum_o``  90 s
                        differs in step 16 (design 0x400002, mutant
                        0x8000000000)
11   ``qd_comp_run``    Proved by ``abc scorr; pdr`` (same fault and line    17 s
                        as row 30)
16   ``qd_telem``       Proved by ``abc scorr; pdr``                         173 s
30   ``qd_comp_run``    Proved by ``abc scorr; pdr``                         21 s
===  =================  ===================================================  =======

Row 8 is not equivalent and shows that the target fails. In rows 16 and 30 register
correspondence reduced every compared output to a constant, so PDR closed at frame 0. The smtbmc
engine had not closed its induction when ABC ended either run. PDR without register
correspondence (``--engine "abc pdr"``) left row 16 undecided after 600 s.

Continuous integration
----------------------

``bash .ci/run`` installs the packages that the checks need, ccache among them, and runs the
checks in three stages. Each check writes its own log in ``build/ci``, and when it ends the script
prints the log in full with the check's run time and exit status. Every check runs even after
another has failed, and the script fails if any check failed. The log ends with a table of every
check: its start and run time in seconds from the end of the package setup, and its exit status.

=====  =========================================================================================
Stage  Checks
=====  =========================================================================================
1      ``make test`` with ``-j`` set to the number of cores and at a lower priority (``nice -n
       10``), and beside it ``make lint``, ``make elab`` and ``make formal``
2      ``make mutants``, started once ``make test`` has linked the top-level testbench, with three
       eighths of the cores as rows (``MUTANT_JOBS``) and each copy built with ``VJOBS`` set to
       half the cores. It runs beside ``make test``.
3      ``make coverage`` over the runs of ``make test``
=====  =========================================================================================

On two cores the mutants run one row at a time. ``make test`` runs every build and every part in
one make, so the compiles of the Verilator builds and the test runs share its job slots. Verilator
passes no ``-j`` of its own to the make of a build when it runs under a make with job slots, and
that make then takes its jobs from the outer one, so ``VJOBS`` only sets the verilation threads
there. The former ``make builds`` stage ran four builds at a time in a make of four slots, so its
compiles shared four slots on eight cores whatever ``VJOBS`` was. ``make builds`` still does so
outside CI.

The three testbench builds start first, and each part waits on its own build only, so the unit
benches, ``macro_regs`` and ``top_models`` run while the top level compiles. When a build ends,
make starts the parts that wait on it in the order of ``RUN_ORDER``, but from where it stands in
that list: a part whose build ends while make is starting later parts waits until make has
started them all. ``RUN_ORDER`` therefore names the parts on other builds (``UNIT_PARTS``) first
and the parts of the top-level build after them, those of ``FIRST_PARTS`` first, longest first,
then the other shards and the remaining tests in the order of ``TESTS``. A new test runs last
unless you add it to one of the two lists. When the top-level parts came after unit parts in the
order of ``TESTS``, a CI run had not started the parts of ``FIRST_PARTS`` eight minutes into
``make test``, while ``top_regs``, ``top_latency``, ``top_missed`` and ``top_dead`` ran. For the
same reason ``macro_regs`` starts only after every top-level part if the macro build ends after
the top-level one. It compiles at -O0 and ended first in both runs below.

The mutants wait for the top-level binary, because a copy that compiles before the main tree's
objects are in the cache compiles cold. The long top-level tests run in shards:
``top_loop`` in 5, ``top_fault`` in 4, ``top_fault_spike`` in 2, ``top_fault_long`` in 5,
``top_seq`` in 5, ``top_hiccup`` in 2, ``top_trn_step`` in 4, ``top_xient`` in 9, ``top_audit`` in
14 and ``top_phase`` in 4, so every shard but those of ``top_fault`` and the first of
``top_xient`` holds one case. Shard i of n (``make run-top_NAME@i``, ``+SHARD=i/n``) takes every
n-th case of the test from the i-th, leaves its own log, and the closing line counts the cases of
every shard. ``make run-top_NAME`` still runs the whole test in one process.

Two whole runs of ``.ci/run`` on a clean clone with an empty home folder were made on the
eight-core machine while other simulations and builds ran on it (load average 23 to 41),
so the wall times below are several times those of an idle machine and depend on that load more
than on the flow. The run of the tree before these changes took 6,397 s: package setup 14 s,
``make builds`` 979 s, then ``make test`` 5,413 s beside the mutants 2,017 s, and coverage 5 s.
The run with one make for the builds and tests, the locale fix and the cold row at -O0 took
6,445 s: package setup 43 s, ``make test`` 6,440 s from the start, the mutants 1,039 s from
2,301 s (when the top level was linked), coverage 5 s, lint 103 s, elab 66 s and formal 1,028 s.
Its test tally was 892 passed and 0 failed, with the 14 listed cases failing as listed, as in the
run before, and coverage gave the same figures. Every part on the unit benches had ended before
the top level was linked, and the top-level parts started in the order of ``FIRST_PARTS``. Formal
failed in that run: ``phase_mask`` reached its 240 s time-out after 92 s of solver time, while the
builds of ``make test`` ran beside it at the same priority. In the run before, formal took 70 s
in all, and ``make formal`` run alone afterwards, at a load average of about 23, passed every
check in 87 s with ``phase_mask`` in 14 s. ``make test`` has run at ``nice -n 10`` since, and
``.ci/run`` has not been run whole after that change. ``make formal`` now writes its summary to
``build/formal/formal.log``, because ``make test`` clears ``build/logs`` when it starts and the two
now start together.

A later whole run of ``.ci/run`` on a clean clone with an empty home folder, with this flow and
one other simulation on the machine for part of the time, passed in 1,412 s: package setup 12 s,
lint 8 s, elab 5 s, formal 72 s, ``make test`` 1,407 s from the start, the mutants 609 s from
330 s (when the top level was linked) and coverage 5 s. Its test tally was 973 passed and
0 failed, with the 11 cases then listed failing as listed.
The run of the tree with the review cases and the stop preloads, with no other load, passed in
1,336 s: package setup 10 s, lint 8 s, elab 4 s, formal 70 s, ``make test`` 1,331 s, the
mutants 678 s from 260 s and coverage 5 s, with 975 passed, 0 failed and the 12 listed cases
failing as listed.
The run of the tree with the release rule of the fault manager, the input hold-off of the
transient unit, the cluster total of the phase manager and the clocked reset of the bank stores
passed in 1,391 s with no other load: package setup 11 s, lint 7 s, elab 5 s, formal 103 s,
``make test`` 1,384 s, the mutants 668 s from 290 s and coverage 7 s (lines 98.2%, 5,156 of
5,252; branches 97.4%, 9,233 of 9,479; 35 of 35 cover points), with 1,004 passed, 0 failed and
the 15 listed cases failing as listed. The mutant counts were 31 killed, 3 proved equal,
1 waived and 0 survived of 35 rows.
The run of the tree with the time-mean cluster total, the hold cases at every phase count and the
long-period commit case passed in 1,545 s with no other load: package setup 12 s, lint 10 s,
elab 7 s, formal 76 s, ``make test`` 1,539 s, the mutants 789 s from 331 s and coverage 6 s
(lines 98.1%, 5,227 of 5,327; branches 97.4%, 9,268 of 9,519; 35 of 35 cover points), with
1,012 passed, 0 failed and the 13 listed cases failing as listed. The mutant counts were
31 killed, 3 proved equal, 1 waived and 0 survived of 35 rows.

The testbench draws the plant seed of each case from the random sequence of the run, so a case that
moved to the head of a shard with these counts meets another seed than before. Of those cases,
``phase_store_load``, ``loop_reference_step``, ``loop_load_step``, ``loop_constant_on_time`` and
``xient_commit`` passed in their new shards, and ``diode_emulation_light`` and
``phase_fault_excluded`` failed with the errors that the known issues give. ``fault_saturation``, a
known issue, was not run in its new shard.

Every Verilator build is compiled with ``OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2`` (``VOPT``),
except the macro build, whose fast files are compiled at -O0 as well. The C flags carry no ``-O``
of their own, because one there would override these levels for every file. The slow files hold
only code that runs once: constructors, the initial settle and the coverage table. The coverage
table of the top-level testbench is one function of about 12,700 points in
``Vtb_top_tb_top__3__Slow.cpp``. At -O1 it took longer than the rest of the build on eight cores,
and it ended the top-level build.

The figures below were measured on the eight-core build machine while other builds shared it
(load average 12 to 19), so the wall times are about twice those of an idle machine. Compare the
CPU times and the ratios. ``.ci/run`` was not run whole after these changes.

============================================  ==============================  ==================================
Step                                          Before                          After
============================================  ==============================  ==================================
Coverage table of the top-level testbench     over 360 s CPU at -O1           12.6 s CPU at -O0
Top-level rebuild for the new slow flags                                      232 s wall, 95 s CPU (verilation
                                                                              and 28 slow files, ``VJOBS=2``)
Unchanged copy of the top level, warm cache                                   83 s wall, 114 of 114 compiles
                                                                              from the cache, ``VJOBS=2``
Mutant row 5 build after ``make build-top``   137 s wall, one slow file at    102 s wall, the same file at -O0,
                                              -O1                             then a run of 8 s
Serial build of every row test first          751 s                           none, each row builds only its
                                                                              own bench
Mutant rows 8, 9 and 30 (``qd_comp``)         327 s wall, one at a time       82 s wall, one at a time, builds
                                                                              18 to 23 s
Mutant rows 5, 6, 7, 16 and 17 (top level)    751 s for the unchanged copy,   builds of 76 to 137 s and runs of
                                              then about 530 s for each of    5 to 85 s for rows 5, 6, 7 and 16.
                                              the first three rows            Row 17 changes the class header
                                                                              and recompiled every file in
                                                                              1,478 s
============================================  ==============================  ==================================

With the parent's ccache base passed on to the unchanged copy, which lies inside the main tree,
the copy also took all 114 compiles from the cache, so the base does not explain the slow copies
of the earlier CI runs. A row whose fault changes the coverage table recompiles that file, which
at -O1 took longer than the rest of a row's build. Run side by side on the same load,
``top_latency`` took 27.95 s of CPU with the slow files at -O1 and 28.24 s at -O0.

CPU times of single test parts, each run alone with the binary and ``+SHARD=i/n``:

================================  ==========  =====================================
Part                              CPU time    Case
================================  ==========  =====================================
``top_phase@3``                   501.9 s     ``phase_fault_excluded``
``top_phase@2``                   363.6 s     ``diode_emulation_light``
``top_fault_long@1``              342.4 s     ``fault_adc_steady``
``top_loop@3``                    326.2 s     ``loop_reference_step``
``top_fault_spike@1``             290.8 s     ``fault_spike_target``
``top_balance@1``                 246.1 s     ``balance_natural``
``top_balance@2``                 113.7 s     ``balance_programmed``
``top_loop@5``                    229.4 s     ``loop_constant_on_time``
``top_seq@1``                     227.0 s     ``seq_cold_start``
``top_loop@4``                    214.0 s     ``loop_load_step``
``top_xient@9``                   189.3 s     ``xient_commit``
``top_xient@5``                   152.5 s     ``xient_repeat``
``top_xient@2``                   151.3 s     ``xient_vin_low``
``top_xient@1``                   134.8 s     ``xient_start``
``top_latency``                   26.8 s      ``latency_sweep``
``top_phase@4``                   0.8 s       ``phase_store_load``
================================  ==========  =====================================

The other parts were ordered from the wall times in the result tables below, scaled by the ratio of
the measured cases. The last whole runs of ``.ci/run`` on a clean clone took 3,436 s (builds 1,054
s, then ``make test`` 1,890 s beside the mutants 2,351 s, coverage 7 s) and 56 minutes (builds 1,432
s, ``make test`` 2,239 s beside the mutants 1,354 s, coverage 7 s), both before these changes.
With them, a whole run of ``.ci/run`` on a clean clone with an empty home folder, on eight cores
with no other load, took 2,320 s: package setup 15 s, builds 441 s, then ``make test`` 1,873 s
beside the mutants 491 s, and coverage 6 s. With the case processes of the top-level testbench
waiting on a change of their counts (below) and the whole mutant table in the mutant stage, the
last run took 2,051 s: package setup 15 s, builds 486 s, then ``make test`` 1,558 s beside the
mutants 1,432 s, and coverage 7 s. That is inside the 45-minute limit and over the 30-minute
aim. ``make test`` is the long pole, and within it the longest top-level parts.

With the new top_audit shards, the 10 A float points, ``balance_programmed`` and the diode-emulation
entry and exit, the next whole run took 2,593 s: package setup 20 s, builds 609 s, ``make test``
1,976 s beside the mutants 1,654 s, and coverage 8 s, with a tally of 892 passed and 0 failed and
the 14 listed cases failing as listed. The first three top-level mutant copies compiled side by
side and cold (about 800 s each), and every later top-level copy found 139 to 141 of its 142
objects in the cache. A run that held the other top-level rows back until the first (row 17)
was done still saw rows 5, 6 and 7 compile nearly cold (12 to 40 of 143 objects from the
cache), so that scheduling was taken back. These copies missed the main build's objects because
Python had set ``LC_CTYPE`` for them, which ccache hashes (see Running the table), and the later
copies hit the objects of the first ones.

The figures below come from single builds and runs on the same machine while a whole CI run and
other builds shared it (27 runnable processes on eight cores), so only the CPU times compare. The
"before" figures of the ``dpwm``, ``comp_s1`` and ``macro_regs`` runs, of the whole DPWM build and
of mutant row 7 come from that CI run, the others from single runs.

============================================  ==============================  ==================================
Step                                          Before                          After
============================================  ==============================  ==================================
Largest DPWM bench file                       232.9 s CPU at -O2              170.0 s CPU at -O1
DPWM bench, whole build                       1,198 s wall in the CI run,     293 s CPU, ``VJOBS=2``
                                              every file at -O2
``dpwm`` run                                  48.5 s CPU                      59.0 s CPU
Compensator bench, whole build                165 s CPU, every file at -O2    74 s CPU
``comp_s1`` run                               10.8 s CPU                      12.4 s CPU
Sampling bench, whole build                   133 s CPU, every file at -O2    77 s CPU
``sample_s1`` run                             76.6 s CPU                      86.1 s CPU
Top-level file ``Vtb_top_tb_top__41.cpp``     21.2 s CPU at -O1               7.6 s CPU at -O0
Macro build                                   not measured alone at -O1       691 s CPU at -O0, ``VJOBS=3``
``macro_regs`` run                            77.5 s CPU                      324.8 s CPU
Mutant row 7                                  whole ``top_regs``: build 587   ``+CASE=regs_access``: 69 s CPU
                                              s, run 577 s wall               for the row, run 3 s wall
============================================  ==============================  ==================================

In that CI run the copies of mutant rows 5 and 6 took every unchanged object from the cache
within seconds of their verilation, so the cache serves the copies. Their builds still took 786 s
of wall time on that load, mostly verilation, and a top-level row costs about 70 s of CPU before
its run. ``.ci/run`` was not run whole after these changes.

Simulation speed of the top level
---------------------------------

Every case of the top-level testbench runs in a process of its own that waits for its start.
Verilator 5.052 resumes a process that waits in ``wait()`` at every time step to test its
condition again, and with about 85 case processes that polling took most of the run time. The
case processes and the case runner therefore block on a change of the case counts instead, in a
loop that tests the condition first (``while (cases_started == seen) @(cases_started)``).

Every case keeps its random draws and its output. The logs of ``top_regs``, ``top_latency``,
``top_missed``, ``top_dead``, ``top_fault@1`` to ``@4``, ``top_seq@2``, ``top_seq@3``,
``top_hiccup@2``, ``top_vin@3``, ``top_phase@3``, ``top_trn_step@1``, ``top_float_nominal`` and
``top_models`` match those of the last CI run line for line, except the wall times, the path of
the record file and ``models_crc``, whose expected CRC changed after that run. ``trn_step_10_50`` still deviates 101.1 mV and
``top_float_nominal`` still ends 0.559 LSB from the floating-point compensator.

The APB driver keeps its two ``wait()`` calls. With the same pattern there, a case resumed after a
register access in another order against the plant step of that clock, so a plant call right
after the access (a load or Vin step) moved by one clock. The figures of ``top_vin@3`` then moved
by 0.1 mV and the Vout values in the progress lines of ``top_phase@3`` by up to 12 mV, although
both still passed. Keep this in mind before you change how a process that drives the plant wakes
up.

The figures below were measured with ``make run-top_phase@3``, ``make run-top_trn_step@1`` and
``make run-top_float_nominal`` on the eight-core machine under a load average of 15 to 29, so the wall
times compare only side by side. The "before" binary is the one of the last CI run.

==========================================  ===============================  ===============================
Run                                         Before                           After
==========================================  ===============================  ===============================
``top_phase@3`` (the longest shard)         387.2 s CPU in the CI run        206.8 s CPU
``top_trn_step@1``                          194.3 s CPU in the CI run        112.1 s CPU
``top_float_nominal``                       133.9 s CPU in the CI run        80.0 s CPU
First 300,000 clocks of ``trn_step_10_50``  47.7 s CPU                       17.2 s CPU
==========================================  ===============================  ===============================

The build that also changed the APB driver ran ``top_trn_step@1`` in 104.2 s of CPU and 415 s of
wall time, while the binary of the CI run took 254.1 s of CPU and 985 s beside it. It ran the
300,000 clocks in 16.9 s of CPU, and the profile and the -O2 comparison below were taken on it. A
perf profile of those clocks put 36% of the samples in the resumed case processes and the trigger
scheduler before the change and 4% after it. After it, 68% of the samples fall in the clocked
processes of the design and the testbench, 15% in the assertion checks (``assertCtlGet`` and the
sampling of concurrent assertions), 2% in the plant and its DPI calls and 0.4% in the delay
scheduler that drives the clock. The clock generator and the plant were therefore left as they are.
Compiling the ten generated files that hold the clocked processes at -O2 instead of -O1 made
``top_trn_step@1`` run in 116.7 s of CPU against 126.2 s side by side, with the same log, and cost
442 s of CPU against 163 s for those files. The gain over a CI run about equals the longer build,
and the files cannot be named ahead of verilation, so the levels of ``VOPT`` stay as they are. The
top-level build generates about the same C++ as before (97 MB in 117 files against 118), and it
took 28.7 minutes of wall time and 20.3 minutes of CPU with ``VJOBS=2`` under that load.

A list schedule of the part times of the last CI run over six jobs, in the order that
``make test`` starts them, ends within 1% of the total divided by six, and a longest-first order of
every part does no better, so ``FIRST_PARTS`` and the shard counts stay as they are.
``.ci/run`` was not run whole after this change.

Coverage
--------

Every simulation build counts lines, branches and the cover points of the RTL
(``--coverage-line --coverage-user``), and every run writes its counts to
``build/logs/cov_<run>.dat``. ``make coverage`` merges the runs of the last ``make test`` with
``verilator_coverage``, keeps the files under ``rtl/`` with ``lcov``, prints the figures per file
and judges the whole RTL against the limits of the requirements: 90% of the lines, 90% of the
branches and every cover point (``QD_COVER``) hit at least once. A figure below its limit, a
missing run file or a missing figure in the ``lcov`` summary is a failing case. No line or branch
is excluded.

Formal proofs
-------------

``make formal`` proves the control properties of the sequencer, the fault manager and the phase
manager with SymbiYosys. Each unit has a proof wrapper in ``dv/formal`` that instantiates it with
free inputs, keeps the past values that a property looks back to, and states each property as an
immediate assertion. Timers and periods are shrunk so that the engines converge: the sequencer
runs with a master period of 2 clocks, ``FillSamples`` 1 and ``PgoodCountW`` 2, the fault manager
with ``RetryClearPeriods`` 2, and the phase manager with ``dwell_periods`` of at most 3. The fault
manager wrapper holds ``qd_fault_log`` and ``qd_fault_resp`` with all 28 fault conditions free,
so its proofs hold for every behaviour of the detectors. ``make formal`` runs every proof task
below, and every one is unbounded (``abc pdr``).

================  ======  =========  ==========  =======  ==========================================================
Proof             Unit    Engine     Kind        Result   Property
================  ======  =========  ==========  =======  ==========================================================
``seq:state``     seq     abc pdr    unbounded   PASS     The state is always one of the seven legal codes
``seq:state``     seq     abc pdr    unbounded   PASS     ``run`` is high exactly in the three run states
``seq:state``     seq     abc pdr    unbounded   PASS     ``rearm`` is high exactly in the first clock of soft start
                                                          entered from prebias
``seq:state``     seq     abc pdr    unbounded   PASS     ``pgood`` is high only in ``SeqRegulate``
``seq:state``     seq     abc pdr    unbounded   PASS     A hiccup in the clock after a restart, found in
                                                          ``SeqPrebias``, gives ``SeqHiccupWait`` next
``seq:state``     seq     abc pdr    unbounded   PASS     The sequencer holds no channel in diode emulation
                                                          outside ``SeqSoftStart``
``seq:stop``      seq     abc pdr    unbounded   PASS     ``SeqOff`` is reached within 40 clocks of enable low with
                                                          no fault and a stop step of at least 0xF000
``fault:kill``    fault   abc pdr    unbounded   PASS     Every latch or hiccup trip has the kill mask all ones in
                                                          the next clock, and every phase-off trip its phase
``fault:events``  fault   abc pdr    unbounded   PASS     Every event belongs to exactly one logged trip and carries
                                                          the response that the trip applied
``fault:bound``   fault   abc pdr    unbounded   PASS     No logged trip waits for its event more than 29 clocks
                                                          after the last trip of any source
``fault:retry``   fault   abc pdr    unbounded   PASS     A wait starts only while fewer than ``retry_limit`` waits
                                                          have started since the retry count last cleared
``fault:latch``   fault   abc pdr    unbounded   PASS     The latch holds until a clear or a falling enable
``fault:latch``   fault   abc pdr    unbounded   PASS     The hiccup wait and the latch are never set together
``phase:mask``    phase   abc pdr    unbounded   PASS     ``ctrl_o.active`` never holds a phase outside the
                                                          candidates
``phase:mask``    phase   abc pdr    unbounded   PASS     The mask in use moves only in the clock after a boundary
                                                          with both banks ready, apart from a transient add or a
                                                          lost candidate
``phase:mask``    phase   abc pdr    unbounded   PASS     A joining phase was named in the last bank request, apart
                                                          from a transient add
``phase:mask``    phase   abc pdr    unbounded   PASS     Diode emulation turns on only with a cluster total above
                                                          0 two clocks before, at least ``PhaseDeRetry`` boundaries
                                                          after it was last on and at least ``PhaseDeSteady - 1``
                                                          boundaries after the active mask last changed
``phase:mask``    phase   abc pdr    unbounded   PASS     The unit's diode-emulation retry count equals the
                                                          wrapper's count of boundaries since it was last on, its
                                                          steady count is at most the wrapper's count since the
                                                          mask changed, both counts stopped at the property's
                                                          bounds, and its sign of ``A`` is the wrapper's (the
                                                          lemma that makes the entry property inductive)
``phase:dwell``   phase   abc pdr    unbounded   PASS     A count change is decided only after at least
                                                          ``dwell_periods`` boundaries without a change or a
                                                          transient add
================  ======  =========  ==========  =======  ==========================================================

Every other input is free. The wrappers assume reset in the first clock only. The sequencer
wrapper makes no assumption about the fault inputs, so its proofs also cover a hiccup that trips
again in the clock after a restart. The sequencer's master start comes from a counter in its wrapper, and
the phase manager wrapper limits ``dwell_periods`` to 3, both to keep the proofs short. The progress bound of the sequencer is counted over clocks in which enable is low, no
hiccup or latch is present and the stop step is at least 0xF000, so the ramp from full scale
takes at most 18 master periods. The proof also holds with a bound of 39 clocks and fails with 36.

Outside ``FORMAL``, each wrapper states the same properties as concurrent assertions.
``make formal`` also builds each wrapper in Verilator with ``dv/formal/tb_formal.sv``, which
drives the free inputs at random under the same input rules for 200,000 clocks on seeds 1, 2
and 3, with the unit's own assertions on. A failing assertion is reported as its own case, and
the run prints four activity counts per seed so that you can see what it reached (sequencer:
rearms, clocks of power good, ends of soft stop, entries into regulation; fault manager: events,
waits, latches, restarts; phase manager: joins, drops, bank requests, clocks of diode emulation).
The sequencer run lets a hiccup trip again in the clock after one restart in three, and it checks
every preload word against the measurement rule of the sequencer document (u from the 16
newest codes at the nominal input, error from the 12 newest codes and the reference).

==========  ================================================  ==================================
Wrapper     Activity, seed 1                                  Result
==========  ================================================  ==================================
seq         80, 21799, 55, 62                                 PASS
fault       16266, 1728, 640, 1519                            PASS
phase       43, 285, 667, 35331                               PASS
==========  ================================================  ==================================

The figures are those of ``make formal`` in a run of ``.ci/run``, where every proof passed and no
wrapper run failed an assertion.

Building and running
--------------------

The testbench has two builds. The top-level build contains the whole block, the observers and
the ``QD_TB_HOOKS`` testbench hook of ``qd_regs``. The stand-in build replaces the block with an
open-loop stand-in and tests the converter models against the plant alone.

.. code-block:: sh

   verilator --binary --timing --assert -O2 --timescale 1ps/1ps \
     --x-assign unique --x-initial unique -Wno-fatal -DQD_TB_HOOKS \
     -Idv/tb --top-module tb_top --Mdir build/tb/top -o tb_top \
     -CFLAGS -I$PWD/dv/model -CFLAGS -I$PWD/dv/plant --output-groups 0 \
     -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" -f dv/tb/tb_top.f -j 8
   verilator --binary --timing --assert -O2 --timescale 1ps/1ps \
     --x-assign unique --x-initial unique -Wno-fatal -DTB_STANDIN \
     -Idv/tb --top-module tb_top --Mdir build/tb/standin -o tb_standin \
     -CFLAGS -I$PWD/dv/plant --output-groups 0 \
     -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" -f dv/tb/tb_standin.f -j 8
   python3 dv/tb/tb_loop_expect.py build/tb/loop_expect.txt

The last command writes the coefficient banks and the floating-point steady-state duties that the
closed-loop cases read. It needs NumPy and SciPy. Run a test with

.. code-block:: sh

   build/tb/top/tb_top +TEST=loop +verilator+rand+reset+2 +verilator+seed+1 \
     +verilator+error+limit+10000

``+TEST`` selects ``regs``, ``loop``, ``latency``, ``missed``, ``spike``, ``reset``, ``fault``,
``fault_spike``, ``fault_long``, ``seq`` or ``hiccup`` in the top-level build and ``models`` in the stand-in build. ``+CASE=name`` runs one case of the test,
``+ROW=fault_ovpfast_latch`` runs one row of the fault table, ``+ERROR_LIMIT=n`` prints more errors per case, ``+PROGRESS`` prints the loop state every 50 us
instead of every 250 us, and ``+LOOP_EXPECT=file`` reads another expectation file. The error
limit plusarg of Verilator keeps the simulation running after an assertion, so that the case that
contains it fails and the others still run.

``+SHARD=i/n`` runs shard i of n: every n-th case of the test in the order the test starts them,
beginning with the i-th, so the n shards together run every case once. A run whose ``+CASE`` or
``+ROW`` selects no case fails with the case ``case_selection``, so a misspelt name never passes.
``+CYCLE_LIMIT=n`` stops the run after n clocks and fails the case that is running.

Converter models
----------------

Each ADC samples the plant at the clock on which its request is high and returns the code after a
programmable latency with a one-clock valid, in request order. Noise is off in every case below.
A request closer to the previous one than the macro limit fails the case.

=============  ==========  ==================================================================
ADC            Spacing     Injections
=============  ==========  ==================================================================
Vout           96 clocks   Latency spread, late valids, dropped conversions, stuck code, one
                           overridden code, full-scale spikes from the plant
Current (six)  16 clocks   Latency, spikes from the plant
Auxiliary      48 clocks   Latency
=============  ==========  ==================================================================

The codes follow the plant description (ADC codes).

Inverter edges come from the plant. For the spike case the testbench places an edge within a few
clocks of a drawn share of the predicted Vout samples, and the plant then spikes every conversion
taken within 2 clocks before to 8 clocks after an edge. The strobe pin follows the plant's edges
and is high for 4 clocks per edge.

The comparators compare the plant with the threshold codes every clock, with the scales of the
interface (Comparators and inverter strobe). Each trips while its quantity is above the threshold.

The edge cells rebuild every edge at fine time ``16 c + f`` and check that the fine code was set
in the clock before the coarse transition. They check at fine resolution that the two gates of a
phase are never on together, that every dead time is at least its programmed value and that no
high-side pulse or off interval is shorter than its minimum, except a pulse cut by kill or reset.
The plant keeps its own records of the shortest dead times and pulses, and every closed-loop case
checks them too.

Protection and sequencing
-------------------------

The fault and sequencer cases drive the block only at its ports and read it through the register
map. Their expected values come from the fault and sequencer documents, from the plant and from
the testbench's own rules. The observer of ``qd_regs`` also publishes the status inputs of the
register block (sequencer state, power good, fault, active and allowed masks) and every
``fault_event_i`` with the count of master period starts before it, and the observer of
``qd_dpwm`` publishes the armed mask, the rearm pulse, each phase's period starts and the clock in
which each phase last started to run (``timing_o[k].run``).

The plant has four fault injections, each off by default so that every other case runs as
before: shorted turns that scale one winding's inductance, the saturating winding switched on at
run time, an overvoltage source (a source voltage through a resistance and a diode into the
output node), and the trapezoidal Vin dip. The source voltage can step or ramp at a set rate
from a start voltage to a final one, and it then holds. The prebias is the plant's start voltage. The
comparator models take a forced level on every overcurrent pin and on the overvoltage pin, which a
case raises at any fine step of a clock.

The safe-state timer starts at the comparator pin, in fine steps, or at the start of the clock in
which the faulting sample's ``vout_valid_i`` is high, and stops at the last falling edge of a gate
of the affected phases as the edge cells place it, fine code included. The faulting sample is
found by the testbench's own run counter over the received conversions and its own taint
decision. The limit is 8 clocks (128 fine steps). A deglitch count above one clock adds its
extra clocks to the limit and is reported as an extension.

A hiccup row follows the rail past its wait. A condition that is still true trips again in the
restart clock, and the trips go on until the retry count reaches ``retry_limit`` and the trip
latches. The runs of the current ADC and saturation sources are dropped while their phase does not
run (fault manager document, Trips and events), so a restart finds them false. Their rows end the
injection in the wait, and they expect the restart to succeed with no further trip over eight
periods of the phase. ``fault_adciph_hiccup_persistent`` keeps the converter missing instead. Each
restart then trips again one or two clocks after the missing pulse (request plus 43 clocks) that
completes a new run of 8, counted from the clock in which the phase runs again, and the fourth trip
latches. A ``CTRL.FAULT_CLR`` releases the latch, and the next new run starts a hiccup again.

The sequencer expectation FSM (``tb_top_seq_expect``) runs beside the design for the long
timers, as the parallel verification FSM of the paper Comprehensive & Configurable Ethernet IP
Verification Strategy (section V) does. It follows the state at the register port and checks
every transition against the transition table, predicts the soft-start level and the reference
at every master period start from the active configuration and checks the compensator's
``vref_i`` exactly two clocks later, checks the ramp start against its own window of the 16
newest clean codes as it stands in the first clock of prebias (codes with their valid up to the
clock before), predicts the clock in which the soft-start ramp is done and
soft stop is empty, checks that the handover to regulation ends within 4,000 clocks of the ramp,
and predicts power good clock by clock from its own count of master periods inside the
window. A transition or power-good edge more than two clocks away from its prediction fails the
case.

Checks in every closed-loop case
--------------------------------

==========================  =======================================================================
Check                       Rule
==========================  =======================================================================
Compensator                 Clock-exact against the model: every duty word, tag, preload flag and
                            the bank
Clean Vout stream           Every sample against the model with the testbench's own taint
                            decision (own-edge windows from the timing bus, inverter windows from
                            the strobe pin), the raw stream in clock 1, the tags and the due tag
Duty path                   Every next-duty write against the model two clocks after the common
                            duty
Path latency                From every ``vout_valid_i`` at the top port (or request plus 41 for a
                            missing sample) to the next-duty registers of every phase that is not
                            killed, exactly MainPathLatency (18 clocks), reported as a figure
Update points               Each update point's missed decision from the tags, against
                            ``missed_o`` and the duty in use, and ``CNT_MISSED`` against the count
Missed updates              Zero in every fault-free case
Gate invariants             Edge cells and plant records as above, no fault raised
First bank request          After every reset, the first request that reaches ``qd_matrix`` comes
                            in the second clock out of reset and names the active mask of the
                            first clock, because phase management is off after reset (Phase
                            manager, Reset)
==========================  =======================================================================

Steady-state duty
-----------------

The 2 LSB target is measured at the transaction level by ``top_float_*``. The case ``loop_float``
writes a record of the whole run from reset: every accepted clean sample with the reference of
the clock before it, the freeze input, the duty limits and the duty word it gave, every preload
into ``qd_comp`` with its duty and error, every bank swap, and every duty latched at an update
point with its tag. ``comp_response.py --compare`` replays the record through a floating-point
compensator. It forms the window error and the dead band exactly, runs the filter and its clamp in
double precision, and applies each preload with the rewrite of the compensator document (Bumpless
rewrite), which sets the output history to a whole duty. The record also holds every auxiliary
sample with the Vin hold, the jump limit and the undervoltage threshold of its clock, every duty
word and every change of the pin. The replay runs the Vin filter of the compensator document
(Input feed-forward) exactly on those samples, limits u to the duty limits times Vu / 3000 and
scales u by 3000 / Vu in double precision, so the 2 LSB target is judged on the duty word that
the phases latch. A latched word that was pinned fails the replay. A preload sampled in clock t reaches the
samples accepted from clock t + 21 on, and a sample that is in flight or abandons the rewrite run
is computed from the old state (compensator document, Preload). The sequencer's prebias preload
is therefore part of the replayed stream. A bank swap is not modeled and fails the replay. Every
duty latched in the 300 us window (about 120 master periods), which opens 2.5 ms after the enable,
must lie within 2 LSB of the floating-point duty of its sample.

The dead band (compensator document, Dead band) stops the integrator wherever the window mean lies
within half a code of the reference. The loop therefore rests anywhere within half a code of Vout
of the plant's operating point, which is 2.73 duty LSB at 48 V, and a change of one clean code in
the window moves the duty word by about b0 times 32 (15 LSB) through the proportional path. A
check of each duty in use against the plant's operating point within 2 LSB (``loop_steady``, and
the largest-duty check of ``loopsteady``) compares with a point the design is not meant to reach,
and stays in the suite as a known issue. The settled-duty check of ``loopcheck`` also assumes the
mean truncation of half a fine step (1.71 LSB), which holds only when several codes are in use.
``loop_settled``, ``loop_reference_step`` and the settled checks of ``loopcheck`` and
``loopsteady`` measure what the band promises instead: the mean clean code within half a code of
the reference, and the mean on-time (at the pins, or of the loop on the plant) within half a code
of Vout of the floating-point operating point.

``loop_reference_step`` used to judge each duty in use 400 us after a 100 mV step. The sampled loop
with bank 0 has closed-loop poles with time constants of 0.51 to 0.76 ms at 48 V and 45 A, and
near the band the integrator sees only the error beyond half a code, so the output was still
4 mV below 12.1 V 500 us after the step (12.0961 V), the window error lay outside the band, and the
duty words spread over 137 LSB with the changing codes. The case now waits 1.2 ms after each step.

Input feed-forward
------------------

The compensator bench checks the feed-forward of the compensator document (Input feed-forward)
at the unit's ports. Every output, the duty word, ``input_limited_o`` and ``vin_gain_o``
included, is compared with the model in every clock, and the cases below add checks of their own
that do not use the model.

==================  ===============================================================================
Case                What it checks
==================  ===============================================================================
feed_arithmetic     Table entries 0, 124 and 171, K and G at codes 3000 and 3750, the rounding and
                    limits of Vu and of u_max, against the figures of the compensator document, and
                    K at every code against 3000 / Vu in reals: largest relative error 2.06e-5 from
                    36 V to 60 V (limit 2.1e-5) and 6.25e-5 over the table (limit 6.3e-5)
vin_sweep           Vin steps from 36 V to 60 V and back at a fixed u, a ramp of 15 codes per
                    sample, codes above the range, below the table and below the undervoltage
                    threshold. Each duty word within one LSB and the table error of
                    u x 3000 / Vu, and ``vin_gain_o`` equal to the gain formula
vin_rails           Codes 0 and 4095, tainted samples and temperature samples leave the gain as it
                    was, and the next clean sample is taken
vin_jumps           A jump of J + 1 is ignored twice and taken the third time, a plausible sample
                    between clears the count, a jump of exactly J shifts in, J of 16 and of 0
vin_trend           The code in use after two steps: half the smaller step, halved toward zero,
                    when both point the same way (falls of 10 and 9, a rise of 9, rises of 20 and
                    10), no trend for an alternating code, a single step or a flat step, and the
                    clamps at the table floor and the top of the range
vin_hold            No sample enters while ``vin_hold_i`` is high, also when the hold rises in the
                    clock of the sample
input_limited       u held at its limit at 36 V (34,406 for a duty limit of 45,875) with the flag
                    set and the duty word at the clamp, the limit following Vin, and u leaving it
                    in the sample whose error changes sign
limit_hold          With the regulate bank at Vin code 1150, u held at its upper limit (17,587) with
                    the flag set for every sample of a window error that falls in steps from 60 to
                    4 codes, u rising to a limit raised by ten Vin codes without falling, u leaving
                    the limit within two samples of the error reaching the band, u neither
                    following a limit raised by 150 codes nor falling in the first sample after it
                    and the hold ended there, a preload below the limit taken exactly, and u held
                    at its lower limit (4,599) while a negative error rises toward the band
pin                 A pinned value is scaled in place of u while u keeps following the filter
follow              Reference moves of 100/256 code inside the dead band from a flat u of 20,000:
                    no move without ``follow_i``, 19,998 after the move down and 20,000 after the
                    move back (the compensator document, Reference feed-forward), no move across
                    a frozen commit, and the moved history clamped to u_max (20,001) and taken
                    down from it to 19,999. The random case also toggles ``follow_i`` and moves
                    the reference in small steps
feed_random         3,000 samples with random Vin codes, rails, jumps, taint, hold, threshold, jump
                    limit, pin, duty limits, preloads and resets
==================  ===============================================================================

The top-level cases of ``top_vin`` (``make run-top_vin``, three shards) regulate in closed loop
with a noiseless Vout converter and the reset fault responses, so the auxiliary ADC fault is a
warning. Each starts from the plant prebiased at its operating point and settles for 400 us.

=====================  ===========================================================================
Case                   What it checks
=====================  ===========================================================================
vin_ramp               36 V to 60 V and back at 80 mV/us at 45 A: no fault event and no ADC fault,
                       Vout within 1%, the duty word times Vin at 60 V within 2% of its value at
                       36 V, and the mean of u over a master period within the bound below
vin_dip                48 V to 16.5 V in 20 us, held 150 us, back in 20 us, at 45 A with the
                       transient response on: the duty word reaches its clamp, the input-limited
                       flag is set, no transient entry, the flag clears within 20 us of Vin's
                       return, Vout is back within 1% within 100 us of it and does not overshoot
                       1%, no fault event
vin_rail_high,         The Vin conversion held at 4095 or at 0 for 200 us while the source stays
vin_rail_low           at 48 V: the auxiliary ADC warning is the only event and Vout stays within
                       1%
vin_source_steps       Source steps from 48 V to 40 V and from 40 V to 60 V at 45 A: deviation
                       at most 360 mV and within 1% after at most 30 us, no fault event
vin_source_load_step   The same source steps 2 us into a load step from 10 A to 50 A and into its
                       release at 100 A/us, with the transient response on, to the same limits
vin_clamp_dip_20a      48 V to 16.5 V in 20 us, held 40 us, back in 20 us, at 20 A with the
                       transient response on: the duty word reaches its clamp, and from the start
                       of the fall to 300 us after the rise no transient entry, no change of
                       CNT_TRANSIENT, no clock with a forced gate, no fault event and no missed
                       update. The recovery time is left to ``vin_dip``
vin_clamp_dip_45a      The same dip at 45 A, and at 20 A with a fall and a rise of 5 us
                       (``vin_clamp_dip_fast``), to the same checks
=====================  ===========================================================================

The entry cases count over 300 us after the rise although the compensator document bounds the
recovery at 100 us, because the recovery of the banks in use still takes about 300 us.

The bound on u in ``vin_ramp`` is derived, not measured. A Vin in use that lags the ramp by one
master period (2.5 us) needs u to move by u times the ramp rate times 2.5 us over Vin, once on
the way up and once on the way down. One master period was the interval of the Vin conversions
when the bound was set. Vin is now converted about every 0.21 us, but a duty word still acts on
pulses up to about a period after its Vin sample, so the bound keeps its lag. At 36 V, 80 mV/us
and u of 16,419 that is 182.4 LSB. The dead band lets the loop rest anywhere within one Vout code,
which is 5.5 LSB of u at 48 V. The case rounds the sum up to 188 LSB. It judges the mean of the
last 12 words of u, one master period, because a single word also carries the proportional
response to each new clean code (15 LSB per code of the window sum), which does not depend on
Vin.

The recovery figure of ``vin_dip`` is a requirement of the case itself, because the requirements
give none for a dip. It is the 100 us that the earlier ``fault_vin_dip`` case held the recovery
to, timed from the end of the rise.

``make run-comp_s1 run-comp_s2`` passed 20 of 20 cases on each seed against the RTL with the
extrapolating Vin filter, with the RTL's assertions on.

The figures below were measured on the RTL with the extrapolating Vin filter and
``CMP_CTRL.VIN_JUMP`` resetting to 1500. Each case was run alone with the top-level build of
``make build-top`` (``make run-top_vin PLUSARGS=+CASE=name`` runs the same), and
the ``top_float_*`` points other than ``float_nominal`` were not run again.
``vin_rail_high`` ran on the build with ``VIN_JUMP`` at 1024, which does not act on rail codes.

=====================  ===========================================================================
Case                   Figures
=====================  ===========================================================================
vin_ramp               Passes. Vout 11.9748 V to 12.0250 V, no fault event, duty word 21,892 at
                       36 V and 13,130 at 60 V (duty word times Vin 0.9996 of its 36 V value).
                       The mean of u over a master period moved from 16,312.5 to 16,495.2
                       (182.7 LSB, bound 188), single words from 16,228 to 16,576. With the
                       four-tap filter the words had moved from 16,095 to 16,682
vin_dip                Fails. The duty word reaches its clamp 17.8 us into the dip with the flag
                       set, but the transient unit enters once early in the fall, and
                       ``FaultUv`` starts a hiccup at the bottom of the dip (see the known
                       issues). With the four-tap filter the duty word never reached its clamp
vin_rail_high          auxiliary ADC warning 37.6 us after the code stuck, duty word 16,359 to
                       16,482 (16,420 before), Vout 11.9792 V to 12.0073 V, no other event
vin_rail_low           the same figures as vin_rail_high
vin_source_steps       48 V to 40 V: 65.1 mV, never outside 1%. 40 V to 60 V: 142.7 mV, 9.7 us
                       (266.9 mV and 20.3 us with ``VIN_JUMP`` at 1024). With the four-tap filter
                       369.9 mV and 291.6 mV
vin_source_load_step   Passes. 110.3 mV and never outside 1% for the step to 50 A with the source
                       to 40 V, 134.1 mV and 2.0 us for the release to 10 A with the source to
                       60 V, two transient entries. With ``VIN_JUMP`` at 1024 the release gave
                       676.2 mV, because the step to 60 V was held off for three master periods
float_nominal          Passes. 720 latched duties within 0.559 LSB of the floating-point duty word
                       (48 V), whose replay runs the same Vin filter, and ``loop_float`` passes
=====================  ===========================================================================

With Vin converted at every Vout conversion (see the sampling document, Auxiliary sampling) the
cases of ``top_vin`` were run again, each shard with the arguments of ``make run-top_vin@i`` on
one top-level build, with these figures.

=====================  ===========================================================================
Case                   Figures
=====================  ===========================================================================
vin_ramp               Passes. Vout 11.9749 V to 12.0164 V, duty word 21,892 at 36 V and 13,134
                       at 60 V (duty word times Vin 0.9999 of its 36 V value). The mean of u over
                       a master period moved from 16,345.6 to 16,528.8 (183.2 LSB, bound 188),
                       single words from 16,267 to 16,591
vin_dip                Fails. No fault event, but two transient entries in the fall and Vout
                       within 1% only 298.7 us after the rise (see the compensator document,
                       Recovery after an input dip, and the known issues)
vin_rail_high,         Pass. Auxiliary ADC warning 3.3 us after the code stuck (16 rail codes at
vin_rail_low           about 12 Vin conversions per master period), duty word 16,359 to 16,482,
                       Vout 11.9792 V to 12.0073 V
vin_source_steps       Passes. 48 V to 40 V: 65.1 mV, never outside 1%. 40 V to 60 V: 142.7 mV,
                       9.7 us
vin_source_load_step   Passes. 110.3 mV and never outside 1% for the step to 50 A with the source
                       to 40 V, 160.5 mV and 28.3 us (limit 30 us) for the release to 10 A with
                       the source to 60 V, against 134.1 mV and 2.0 us with one Vin conversion per
                       master period
=====================  ===========================================================================

The banks of the design script (see the compensator document, Bank design) were run only in two
closed-loop cases, on the RTL before the input feed-forward, with the bank lines of the expectation file
replaced. ``trn_step_10_50`` passed: 101.4 mV and never outside 1% for the step, 236.6 mV and
28.8 us for the release (141.4 mV and 23.3 us with the banks in use). ``seq_track_margin`` still
failed, but margining now ends inside its band (12.111 V and 11.900 V 200 us after each commit,
against 11.924 V after margining down with the banks in use), while tracking at 11.0 V gives
11.052 V, tracking above the target 11.943 V and the release 11.940 V, against 40 mV bands.
``top_loop``, ``top_seq``, the other ``top_trn_step`` cases and ``top_float_*`` were not run with
these banks, so the suite keeps the banks in use.

Test plan
---------

The findings are the rows of the design review table.

=====================  ======================================================  =====================  ==============
Case                   What it checks                                          Finding or             Make target
                                                                               requirement
=====================  ======================================================  =====================  ==============
models_crc             Testbench CRC of the reset set against zlib             Review 9               top-models
models_edges           Edge cells rebuild every scheduled edge exactly         Edge placement         top-models
models_adc             ADC codes and latency against the plant                 Macro limits           top-models
models_adc_faults      Late, dropped and too close conversions are seen        Review 1               top-models
models_comparators     Comparators follow the plant from a ringing start       Interface              top-models
regs_reset_values      Reset value of every register, CRC of the reset set     Registers              top-regs
regs_access            Access types, unmapped and read-only PSLVERR, store     Registers              top-regs
                       range errors and address wrap
regs_strobes           PSTRB on every writable register and on store words     Registers              top-regs
regs_commit            Atomic commit, held shadow write ends two clocks        Registers              top-regs
                       after the copy and lands in the next set, repeated
                       COMMIT
regs_commit_hold\_     COMMIT ending 1 to 30 clocks after a master start at    Registers              top-regs
long_period            PWM_PERIOD 2,047 with and without dither, 1,600 with
                       dither and 1,400: a shadow write at once after it
                       waits until the copy and ends two clocks after it,
                       lands in the next set, COMMIT_PENDING set through the
                       copy clock, master periods as planned, no assertion
regs_same_clock        COMMIT ending in a master start, W1C against            Registers, same-clock  top-regs
                       COMMIT_DONE, IRQ_ENABLE against the event                rules
regs_crc               Back-to-back commits with checking on never mismatch,   Review 9               top-regs
                       a flipped active bit is caught within 117 clocks,
                       CRC_EN counts only at the end of a pass, a result in
                       the copy clock is discarded
regs_minmax_read       A min/max read and a sample in one clock                Same-clock rules       top-regs
regs_reset_traffic     Reset during an access and during a held write, an      Reset                  top-regs
                       access in the first clock after reset
regs_header            Register header against the register map, header CRC    Registers              top-regs
                       accepted by the block
regs_telemetry         Filtered Vin and temperature against the documented     Telemetry              top-regs
                       recurrence, also after a Vin step, and one Vin or
                       temperature conversion per Vout conversion
loop_steady            Regulation at 45 A, duty in use of every phase within   Acceptance, closed     top-loop
                       2 LSB of the plant's operating point                    loop
loop_settled           Mean clean code within half a code of the reference     Dead band, closed      top-loop
                       and mean on-time within half a code of Vout of the      loop
                       plant's operating point, at 45 A
loop_reference_step    Steps to 12.1 V and back, each judged as loop_settled   Closed loop            top-loop
                       1.2 ms after the step
loop_load_step         45 A to 50 A at 10 A/us                                 Closed loop            top-loop
loop_constant_on_time  Over 1 ms at 48 V and 45 A every high-side pulse keeps  No limit cycle         top-loop
                       its width at the pins, except after a change of the
                       clean Vout codes or while their window error lies
                       outside the dead band, and such an excuse covers at
                       most half of the judged pulses
loop_float             Settled loop at one operating point, every accepted     Steady-state duty      top-float-*
                       sample, compensator preload and latched duty recorded   within 2 LSB
                       and replayed through the floating-point compensator of
                       the scripts. A point above 45 A starts at 45 A and
                       ramps the load at 0.1 A/us 500 us after the enable
dead_below_minimum     Dead times of 7 and 0 fine steps act as 16 at the       Dead time, one rule    top-dead
                       plant, with the grid fixed so that Vout samples fall
                       4 to 6 clocks ahead of the high-side turn-ons, where
                       the rise dead time decides the blanking
latency_sweep          Path latency on every sample with Vout latencies from   MainPathLatency        top-latency
                       1 to 40 clocks and 2% missing conversions
missed_late_valids     10% of valids 41 to 90 clocks late: CNT_MISSING and     Missed updates         top-missed
                       CNT_MISSED counted exactly
spike_inverter         10% full-scale spikes at inverter edges for 2 ms,       Review 3 and 4, spike  top-spike
                       Vout within 0.5%, every spike tainted                   target
reset_closed_loop      Reset during APB traffic with the loop running,         Reset                  top-reset
                       outputs at reset values, an access in the first clock
                       after reset, regulation again
fault_<code>_<resp>    One row per fault source and response that applies to   Faults, log,           top-fault
                       it (57 rows): event, LOG_ENTRY, LOG_TIME, IRQ_STATUS,   interrupts
                       ``irq_o``, ``fault_o``, STATUS, safe-state time where
                       a budget applies, held kill, other phases switching,
                       hiccup end and restart
fault_pin_to_gate      Fast overvoltage pin at each fine step of a clock to    Review 7               top-fault
                       both gates low, fine-resolved, 8 clocks; deglitch 4
                       as a stated extension
fault_crc_commit       Twelve back-to-back commits with CRC checking on and    Review 9               top-fault
                       the converter running, then a flipped active bit
fault_log_overflow     Seventeen events: 16 entries with their timestamps,     Fault log              top-fault
                       overflow count 1, LOG_OVERFLOW interrupt
fault_adciph\_         A current ADC that misses every request: every          Hiccup, latch          top-fault
hiccup_persistent      restart trips again after a new run of 8 missing
                       requests, the fourth trip latches, and FAULT_CLR
                       releases the latch until the next run
fault_spike_target     10% full-scale spikes for 2 ms with the fault manager   Spike target,          top-fault-spike
                       at reset configuration: Vout within 0.5%, no event,     missed updates
                       0 missed updates, then a real overvoltage trips
                       within 2 us under the spikes
fault_strobe\_         Continuous inverter strobes while a real overvoltage    Corner case            top-fault-spike
overvoltage            rises: the fast comparator trips within 2 us, no
                       tainted sample counts
fault_ov_sampled_ramp  Fast comparator threshold at 4095, sampled threshold    Spike target           top-fault-spike
                       at 13.8 V, 10% spikes: Vout rising behind a 1 V/us
                       source trips the raw-sample rule within 2 us of 13.8 V
                       and within 8 clocks of the faulting sample's valid
fault_ov_sampled\_     The same with the fast comparator at its reset          Spike target           top-fault-spike
ignore                 threshold and the ignore response
fault_ov_sampled\_     The same with inverter edges at the crossing and at     Corner case            top-fault-spike
strobe                 the next Vout conversion
fault_ov_sampled\_     Source held at 13.78 V for 50 us, Vout just below       Spike target           top-fault-spike
below                  13.8 V: no fault event; the rise then goes on to
                       14 V and trips within 2 us
fault_adc_steady       2 ms noiseless closed loop: no ADC fault; a Vout code   Review 2               top-fault-long
                       stuck at mid-scale while the duty moves trips
fault_vin_dip          Dip to 16.5 V holds the duty at its clamp: no input     Corner case            top-fault-long
                       undervoltage, no windup, recovery; dip to 10 V trips
fault_faulted_phase    Shorted turns on phase 4: phase-off, five phases        Corner case            top-fault-long
                       regulate within 1%
fault_saturation       12 A a phase, six phases at 72 A in closed loop with    Review 11              top-fault-long
                       balancing, four at 48 A with the duty held: no trip
                       without saturation, a saturating inductor trips its
                       phase-off
seq_cold_start         Soft start from 0 V (800 periods), power good after     Sequencing             top-seq
                       400 periods, soft stop (800 periods), expectation FSM
seq_prebias_below      Soft start from 6 V: Vout never 50 mV below the         Prebias                top-seq
                       prebias, no phase current below -0.5 A
seq_prebias_above      Prebias 13 V: reference starts at the target, no        Corner case            top-seq
                       discharge through the low side
seq_track_margin       Margining by +-30 codes, tracking below, above and      Sequencing             top-seq
                       released, reference checked every period
seq_stop_restart       Enable dropped in soft start and returned in soft       Sequencing             top-seq
                       stop: no rearm, the ramp turns around
seq_start_full_load    Start from 12 V into a 60 A constant-current load with  Sequencing             top-seq
                       no inductor current: regulate and power good, no
                       fault event
hiccup_clamp_restart   Hiccup with the duty at its clamp, each channel         Review 6               top-hiccup
                       restarts at its own boundary, below the stale duty
hiccup_retry_latch     A fault that stays: three restarts, then the latch,     Hiccup, latch          top-hiccup
                       released by FAULT_CLR
=====================  ======================================================  =====================  ==============

The coupled-phase cases run with the offset observer, which runs the offset model beside
``qd_offset`` and compares every output in every clock, and with the matrix observer, which
compares every step of the integrators with the floating-point row of the plant's inductance
matrix over 2500 nH fed with the exact means of the same sample windows, blended with the
floating-point row of the phase's last written row as the matrix document gives. In both
balancing cases the observer also integrates every written row in floating point, with the share
of the step and the removal of the set mean that the matrix document gives, from the integrators
in use at the start of a 400 us window. At the end of the window the trims on ``trim_o`` and the
floating-point trims must agree within 2 LSB, each taken from the mean of its set, because the
compensator sets the common duty and the matrix document lets the fixed-point integrators sum to
anything within the number of phases. The 0.125 A limit of the balanced currents is the figure
of the matrix document (Choosing the gain), and the highest phase current in the window must stay
below the 18 A of the reset overcurrent threshold. ``balance_trim_gain`` forces one trim at the
ports of ``qd_matrix`` with balancing off and measures the phase current it moves.
The ripple is the peak-to-peak total inductor current of the
plant over each window of 1,200 clocks. ``dv/tb/tb_ripple_check.py`` then runs the brute-force
sweep of ``offset_sweep.py`` at the duty and Vin that each case measured, and it also evaluates
the plant model at the offsets that the block reached, as a check of the measurement.

=======================  ======================================================  =====================  ==============
Case                     What it checks                                          Finding or             Make target
                                                                                 requirement
=======================  ======================================================  =====================  ==============
shed_to_four_ripple      Optimizer on from even banks, 24 A, shed from six to    Review 10 and 14,      top-ripple
                         four phases by ``PWM_MODE.PHASE_EN``: ripple at period  ripple target
                         300 within 10% of the brute-force minimum, qd_offset
                         against its model, gate invariants, no missed update
shed_to_five_ripple      The same for five phases                                Ripple target          top-ripple
shed_to_three_ripple     The same for three phases                               Ripple target          top-ripple
shed_to_four_ripple_40v  Four phases at 40 V input (30% duty)                    Ripple target          top-ripple
balance_natural          Balancing on at 45 A with the design bank: phase        Coupled balancing,     top-balance@1
                         currents within 0.125 A of their mean, settled trims    2 LSB
                         within 2 LSB of the floating-point integration, every
                         step within its rounding bound, highest phase current
                         below 18 A, no late row
balance_programmed       0.75 mOhm added to phase 2 and 1.5 mOhm to phase 5 at   Coupled balancing,     top-balance@2
                         45 A: at least 0.5 A from the mean with balancing       2 LSB
                         off, within 0.125 A with the design bank, settled
                         trims within 2 LSB of the floating-point integration,
                         every step within its rounding bound, highest phase
                         current below 18 A, no late row or missed update
balance_trim_gain        Trim 2 forced to +24 LSB at 45 A with balancing off:    Coupled balancing      top-balance@1
                         phase 2 current per LSB after 3 ms within 10% of
                         48 V / 65,536 over its path resistance
phase_load_ramp          Phase management on, load 45 A to 3 A and back at       Phase management       top-phase
                         20 A/ms: every count from six to one and back, one
                         change per count each way, no missed update
diode_emulation_light    Diode emulation at 1.5 A: no phase current below        Diode emulation        top-phase
                         zero by more than six clocks of its fall
diode_emulation_hold\_   Six phases kept by the add and shed thresholds, load    Diode emulation        top-phase
six                      from 10 A to 1.5 A at 0.5 A/us, PH_DE 200 and 32:
                         diode emulation enters with the lowest phases of the
                         reset shedding order and holds for 400 us, the entry
                         preload equals the entry duty of the block mean (Entry
                         duty of the phase document), entry preload and
                         high-side pulses within two steps of a sixteenth of
                         the discontinuous duty of the plant's load (0.886 to
                         1.138 times), Vout within 1%, no fault event or missed
                         update
diode_emulation_hold\_   The same at 3 A on six phases (``_3a``), and at 1.5 A   Diode emulation        top-phase
3a, _three, _one         on three phases and on phase 0 alone
diode_emulation_hold\_   The same at 1.5 A on two, four and five phases. The     Diode emulation        top-phase
two, _four, _five        thresholds of the case reach every count from one to
                         six
diode_emulation_hold\_   The same at 1 A on three phases, where the cluster      Diode emulation        top-phase
1a_three                 total still reads above zero
=======================  ======================================================  =====================  ==============

The planned cases below are not written as cases of their own. ``xient_handback`` and the
compensator checks of every load-step case compare the first word after each handback preload
with the rewrite, and the words of a repeated code with the handback duty, which covers the second.
Of the first, ``top_trn_step`` checks the 1% band within 30 us and one transient entry for the step
and one for the release up to 100 us after the release, but not the end of force-on or the hold
that follows it.

========================  ======================================================  =================
Planned case              What it checks                                          Finding
========================  ======================================================  =================
handback_charge_balance   After a 10 A to 50 A step, force-on ends by charge       Review 15
                          balance, the phases stay off until the current meets
                          the load, and the rail settles within 1% in 30 us
                          without a second transient
handback_first_duty       The first duty after handback equals the handback duty  Review 5
========================  ======================================================  =================

The same-clock rules of the register document that need a fault event or a bank load (fault log
push against pop and clear, store access against a load port) are not reachable until
``qd_fault``, ``qd_matrix`` and ``qd_offset`` exist, and the energy read rule is not covered yet.

Test plan items and their cases
-------------------------------

The tables below set each item of the top-level test plan against the cases that do what it
asks, judged from the code of each case and what it checks, not from its name. An item is full
when its cases check every part of it and partial when a part is not checked, which the last
column names. Cases marked (new) were added for parts that no case checked. They are described
after the tables.

Protection and sequencing
~~~~~~~~~~~~~~~~~~~~~~~~~

==============================  ===============================  =======  ===================================
Item                            Cases                            Status   Not checked
==============================  ===============================  =======  ===================================
Every fault source with every   ``fault_<code>_<resp>`` (57      full     The ``audit_resp`` rows do not
applicable response, with the   rows), ``fault_log_overflow``,            follow a hiccup past its wait (the
log, ``fault_o``, interrupt     ``fault_crc_commit``,                     ``fault_<code>_hiccup`` rows do), and
and status read back            ``audit_ocp_every_phase``,                they leave ``COMMIT_DONE`` unread.
                                ``audit_adciph_every_phase``,             ``ADC_FAULT`` is read only on the ADC
                                ``audit_sat_every_phase``,                sources, and ``PGOOD_FALL`` and
                                ``audit_hiccup_readback``,                ``STATUS.PGOOD`` of ignore and warn
                                ``audit_irq_sources``,                    are not read on the sources that
                                ``audit_resp_<code>_<resp>``              move the Vout codes (overvoltage,
                                (60 rows, new)                            undervoltage, Vout ADC, taint run)
Safe-state time on every trip,  Rows with a budget,              partial  The trips inside
from the pin and from           ``fault_pin_to_gate``,                    ``fault_faulted_phase``,
``vout_valid_i``, against 8     ``fault_ov_sampled_*``,                   ``phase_fault_excluded``,
clocks                          ``xient_fault``,                          ``fault_saturation`` and the hiccup
                                ``audit_xient_ov_sample``,                re-trips are not timed. The sources
                                ``audit_xient_uv_sample``,                without a pin or a Vout sample have
                                ``audit_ocp_every_phase``,                no budget at the ports, and their
                                ``audit_hiccup_readback``,                ``audit_resp`` rows check only that
                                ``audit_soft_start_pin``,                 the gates are low by the event
                                ``audit_soft_start_sample``,              clock. The overcurrent rows of
                                ``audit_repeat_pin``, the                 ``top_fault`` and
                                overcurrent, fast overvoltage,            ``audit_ocp_every_phase`` keep their
                                overvoltage and undervoltage              timer, which starts after the
                                rows of ``audit_resp``,                   truncation has ended the pulse, and
                                ``audit_plant_ocp``,                      the ``audit_resp_ocp`` rows time the
                                ``audit_plant_ovp``,                      kill instead. The comparator models
                                ``audit_plant_ovp_strobe``                change only at clock edges, so a
                                (new)                                     closed-loop pin is always at fine
                                                                          step 0
Spike target with ``qd_fault``  ``fault_spike_target``,          full
active, real overvoltage        ``fault_strobe_overvoltage``,
within 2 us, strobe at the      ``fault_ov_sampled_ramp``,
overvoltage                     ``_ignore``, ``_strobe``,
                                ``_below``
Prebias above and below the     ``seq_prebias_above``,           full
target                          ``seq_prebias_below``
Vin dip that holds the duty at  ``fault_vin_dip``, ``vin_dip``,  full     The compensator document states
its clamp                       ``vin_clamp_dip_20a``,                    the recovery figures (Recovery after
                                ``_45a``, ``_fast``                       an input dip) that the first two
                                                                          cases check, and the entry cases
                                                                          check that the transient unit
                                                                          stays out. The 20 us dips pass,
                                                                          the other three fail (known
                                                                          issues)
Faulted phase in the coupled    ``fault_faulted_phase``          full
array
Soft start, soft stop,          ``seq_cold_start``,              full
tracking, margining and power   ``seq_track_margin``,
good with the expectation FSM   ``seq_stop_restart``
Review findings on stuck        ``fault_adc_steady``,            full
detection, kill release, the    ``hiccup_clamp_restart``,
8-clock budget, the CRC commit  ``fault_pin_to_gate``,
and the saturation check        ``fault_crc_commit``,
                                ``fault_saturation``
Zero missed updates in every    ``loop_finish``, called by       full     Before the new case, the commits
fault-free case                 every fault-free closed-loop              of ``fault_crc_commit`` were made
                                case, ``audit_commit_missed``             with no count of missed updates
                                (new)
==============================  ===============================  =======  ===================================

Load transients
~~~~~~~~~~~~~~~

==============================  ===============================  =======  ===================================
Item                            Cases                            Status   Not checked
==============================  ===============================  =======  ===================================
10 A to 50 A step at 100 A/us   ``trn_step_10_50``,              full
at 48 V, 36 V and 60 V, and     ``trn_step_36v``,
the release figure              ``trn_step_60v``,
                                ``xient_vin_low``,
                                ``xient_vin_high``
Handback without a bump, and    Compensator checks of every      full     Before the new check, one entry per
no second entry after a         load-step case,                           step was held only in
handback in any step case       ``xient_handback``, one entry             ``xient_handback``
                                per step (new check)
Phase shed during a load step,  ``xient_shed``,                  full
bank commit mid-transient       ``xient_commit``
Repeated steps, a step in soft  ``xient_repeat``,                full     ``xient_repeat`` fails (known issue)
start and a fault in a          ``xient_soft_start``,
transient, with the safe state  ``xient_fault``,
within 8 clocks                 ``audit_xient_ov_sample``,
                                ``audit_xient_uv_sample``,
                                ``audit_soft_start_pin``,
                                ``audit_soft_start_sample``,
                                ``audit_repeat_pin`` (new)
Review findings on the          ``xient_handback``,              full
handback bump and the late      ``xient_two_phases``
phase add
Zero missed updates             ``xient_finish``, ``trn_steps``  full
==============================  ===============================  =======  ===================================

Coupled phases
~~~~~~~~~~~~~~

==============================  ===============================  =======  ===================================
Item                            Cases                            Status   Not checked
==============================  ===============================  =======  ===================================
Balancing from a programmed     ``balance_natural``,             full     The step response of the balancing
imbalance, trims within 2 LSB   ``balance_programmed``,                   loop is checked on the averaged
of the floating-point matrix    ``balance_trim_gain`` (new)               array only (``matrix_loop``)
Load ramp through every phase   ``phase_load_ramp``,             full     The noise is on the current
count, no chatter under ripple  ``audit_load_ramp_noise``                 conversions only
and noise, banks of each set    (new)
Diode emulation at light load   ``diode_emulation_light``,       full
and the return to forced        ``diode_emulation_hold_six``,
conduction                      ``_3a``, ``_five``, ``_four``,
                                ``_three``, ``_1a_three``,
                                ``_two``, ``_one``
Faulted phase excluded from     ``phase_fault_excluded``,        full     Before the new case, the Vout ADC
every later mask, its set's     ``audit_fault_excluded_reset``            fault was set to warn and its
banks loaded                    (new)                                     warnings were not counted
Review findings on the ripple   ``make ripple-check``,           full     Some shed cases miss the ripple
weighting and the late phase    ``shed_to_four_ripple``,                  target (known issues)
add                             ``xient_two_phases``
Zero missed updates with the    ``phase_load_ramp``,             full
update points moving            ``balance_natural``, the shed
                                cases of ``top_ripple``
==============================  ===============================  =======  ===================================

Models
~~~~~~

==============================  ===============================  =======  ===================================
Item                            Cases                            Status   Not checked
==============================  ===============================  =======  ===================================
2 LSB on the duty word at 36,   ``top_float_*``, with            full     Before the new points, 10 A was run
48 and 60 V and 10 and 45 A,    ``light_vin_low`` and                     at 48 V only
and at 60 A                     ``light_vin_high`` (new)
Slow Vin ramp with a noiseless  ``vin_ramp``                     full
ADC
Vin dip below the clamp at      ``vin_dip``                      partial  As for the Vin dip above
45 A
Vin ADC stuck at each rail      ``vin_rail_high``,               full     The cases hold Vout within 1%,
                                ``vin_rail_low``                          inside the band of the step target
Source steps in regulation and  ``vin_source_steps``,            full
during a load step              ``vin_source_load_step``
==============================  ===============================  =======  ===================================

New cases
~~~~~~~~~

``balance_programmed`` runs in the second shard of ``top_balance`` (``make run-top_balance@2``),
``balance_trim_gain`` in the first, and both are described with the coupled-phase cases above.

The cases below were added to ``top_audit`` for the parts that no case checked. Each runs in a
shard of its own (``make run-top_audit@4`` to ``@14``). Like the rows of the fault table, the
per-phase, hiccup and interrupt cases hold the duty at a quarter with the duty limits.

===========================  ======================================================================
Case                         What it checks
===========================  ======================================================================
audit_ocp_every_phase        Overcurrent with the phase-off response on each of the six phases in
                             turn: safe state within 8 clocks of the pin, exactly one event in
                             100 us, ``LOG_ENTRY`` and ``LOG_TIME``, ``IRQ_STATUS`` ``TRIP``,
                             ``PHASE_CHANGE`` and ``PGOOD_FALL``, ``irq_o``, ``fault_o`` and
                             ``STATUS.FAULT`` low, ``STATUS.ALLOWED`` and ``STATUS.ACTIVE``
                             without the phase, power good low while the phase-off holds, the
                             phase held off and the others switching
audit_adciph_every_phase     The same for missing conversions of each current ADC in turn, with
                             ``IRQ_STATUS.ADC_FAULT``. The trip is timed from the first dropped
                             conversion and has no budget
audit_sat_every_phase        The same for the saturation check on each phase in turn, injected as
                             the saturation row of the fault table does it (a coefficient of a
                             quarter of the measured rise)
audit_hiccup_readback        Fast overvoltage with the hiccup response: safe state within 8 clocks
                             of the pin, the event and log, ``TRIP`` and ``PGOOD_FALL``,
                             ``fault_o`` high from within 3 clocks of the trip clock, ``STATUS``
                             with ``SEQ_STATE`` hiccup wait and power good low, the gates held, and
                             ``fault_o`` low again within 3 clocks after the eighth master start
                             after the trip clock (``FLT_HICCUP`` time 8), then the restart
                             through soft start with no further event
audit_irq_sources            Every response ignore: twelve dropped Vout conversions set
                             ``ADC_FAULT``, a tainted run of 1,400 clocks sets ``TAINT_RUN`` and
                             a CRC mismatch sets ``CRC_ERR`` and ``STATUS.CRC_ERR``, with no event,
                             ``fault_o`` low and every phase switching. ``irq_o`` is low with only
                             clear bits enabled and high with ``CRC_ERR`` enabled
audit_soft_start_pin         A step from 5 A to 50 A 250 us into soft start, then the fast
                             overvoltage pin 20 us later: safe state within 8 clocks of the pin,
                             the event with its reset response, the log, ``TRIP``, ``fault_o``,
                             the latched state and the gates held for 20 us
audit_soft_start_sample      The same with a run of Vout codes 100 above the reset ``FLT_OV``
                             threshold, timed from the faulting sample's ``vout_valid_i``
audit_repeat_pin             Steps to 50 A, 10 A and 50 A 10 us apart at 48 V, then the fast
                             overvoltage pin 1 us into the third: no event before the pin, safe
                             state within 8 clocks, latched, the transient ended
audit_load_ramp_noise        ``phase_load_ramp`` with 2 LSB rms of Gaussian noise on every current
                             conversion: every count from six to one and back, five changes each
                             way, one reversal, the banks of each new set in use
audit_commit_missed          Twelve back-to-back commits with CRC checking on in closed loop at
                             45 A: no event, no ``CRC_ERR`` or ``MISSED_UPDATE`` interrupt, and
                             the checks of every closed-loop case, zero missed updates among them
audit_fault_excluded_reset   ``phase_fault_excluded`` with the Vout ADC fault at its reset
                             response instead of warn, and no Vout ADC fault event allowed
===========================  ======================================================================

The new cases and the changed load-step and float cases were run on seed 1 with their make
targets (``make run-top_audit@N``, ``make run-top_trn_step@N``, ``make run-top_xient@N`` and
``make run-top_float_light_vin_low``, ``_high``), two at a time on a shared machine.

===========================  =====================================================================  ======
Case                         Figure                                                                 Result
===========================  =====================================================================  ======
audit_ocp_every_phase        safe state 33 to 47 fine steps after the pin on the six phases, one    pass
                             event each
audit_adciph_every_phase     each phase off 424 clocks after its first dropped conversion, one      pass
                             event each
audit_sat_every_phase        each phase off 1,309 to 2,310 clocks after the coefficient of a        pass
                             quarter of its rise was loaded, one event each
audit_hiccup_readback        safe state 68 fine steps after the pin, ``fault_o`` high from the      pass
                             clock after the trip clock to the clock after the eighth master
                             start, restart in soft start
audit_irq_sources            ``ADC_FAULT``, ``TAINT_RUN`` and ``CRC_ERR`` set with no event         pass
audit_soft_start_pin         Vout 1.27 V 20 us after the step, safe state 84 fine steps after the   pass
                             pin
audit_soft_start_sample      safe state 92 fine steps after the faulting sample's valid             pass
audit_repeat_pin             entries for the first two steps, the unit idle at the third, safe      pass
                             state 88 fine steps after the pin
audit_load_ramp_noise        five count changes each way, one reversal, banks in use after 10 of    pass
                             10 changes, Vout 11.855 to 12.120 V, 0 missed updates
audit_commit_missed          no fault event, 0 missed of 6,078 update points                        pass
audit_fault_excluded_reset   phase-off of phase 4, counts 1 to 5, eight changes, banks in use       pass
                             after 8 of 8, no Vout ADC fault event
trn_step_10_50, _36v,        one entry for each step and each release, two in all up to 100 us      pass
_60v, _40v_slow_adc          after the release
xient_vin_low, _vin_high,    one entry per step in each window and one per step in all, 100 us      pass
_handback, _shed, _commit,   after the last step
_two_phases
float_light_vin_low          36 V, 10 A: 720 latched duties within 0.454 LSB                        pass
float_light_vin_high         60 V, 10 A: 720 latched duties within 0.170 LSB                        pass
===========================  =====================================================================  ======

The cases below were added to ``top_audit`` for the review of the reference feed-forward (see the
design review document). They were run on seed 1 with ``make run-top_audit PLUSARGS=+CASE=...``.

================================  ======================================================================  =========
Case                              Figure when the case was written                                        Result
================================  ======================================================================  =========
review_stop_from_soft_start       enable cleared at vref 11.6 V in a cold start at 5 A, u 8,874 against   fail, then
                                  15,548, Vout 11.39 V to 5.97 V within 40 us, up to 4.8 V below the      pass
                                  reference, no fault
review_stop_from_diode_emulation  enable cleared at 1.5 A in diode emulation, -79.9 A phase current,      fail, then
                                  overcurrent hiccup of phase 0                                           pass
review_margin_in_diode_emulation  +30 code margin at 1.5 A in diode emulation, 12.071 V 200 us after      fail
                                  the commit, no transient entry
================================  ======================================================================  =========

The first two cases pass since soft stop brings the continuous duty into u before diode emulation
ends (rows 43 and 44 of the design review). The third still fails, with 12.071 V 200 us after the
commit, because the output settles slowly on one phase in continuous conduction after the sag exit
of diode emulation (row 45).

``phase_load_ramp``, which now calls the same ramp as ``audit_load_ramp_noise`` with no noise, was
run again with ``make run-top_phase@1`` and passes with five changes each way, one reversal and the
banks in use after 10 of 10 changes. ``phase_fault_excluded``, which now calls the same task as
``audit_fault_excluded_reset`` with the warn response, was run again with
``make run-top_phase@3`` and passes with the same figures and no Vout ADC event. The shards
``top_audit@1`` to ``@3``, ``top_xient@5`` to ``@7`` and the rest of ``top_phase`` were not run.

Release of current ADC faults
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_release`` (``make run-top_release``) trips ``FaultAdcIph`` in regulation and releases it.
Each case starts the converter as the rows of the fault table do, with the duty held at a quarter
and every other response ignored, and waits for power good. The missing runs drop exactly
``MissingRun`` (8) conversions of one current ADC, which then answers every request 10 clocks
later. A trip must show its event with the applied response, ``drv_en_o`` without the phase (or 0
for a latch or a hiccup) and ``STATUS.ALLOWED`` without the phase. The release is made two master
periods after the trip.

After a release the case checks that the rail regulates on six phases again. The documents give
no bound for the return of a released phase, so the bounds are generous: ``SeqRegulate`` within
2.5 ms (the soft start after the enable toggle ramps from about 0 V at ``SEQ_RAMP.SS_STEP``, 2 ms
to 12 V), ``drv_en_o`` all ones and three pulses of the released phase within 4 master periods,
power good within 40 master periods, ``STATUS.ALLOWED`` and ``STATUS.ACTIVE`` all ones and
``STATUS.FAULT`` low. A window of 20 master periods follows, with Vout inside the power-good
window, no missed update and no fall of power good. No ``FaultAdcIph`` event of the phase may
come from the release to the end of the window. Every case starts in closed loop at 10 A, with
every other response ignored.

======================  =========================================================================
Case                    What it checks
======================  =========================================================================
release_missing_clear   Phase-off of phase 2 released by ``CTRL.FAULT_CLR``, then a second
                        missing run of 8 trips the phase again with a new event
release_missing_enable  Phase-off of phase 4 released by clearing ``CTRL.EN``, waiting for
                        ``SeqOff`` (stop step 256 codes per master period) and setting it again
release_missing_latch   ``FaultAdcIph`` set to latch: the clear restarts the rail with no new
                        event
release_missing_hiccup  ``FaultAdcIph`` set to hiccup: the restart after the wait of 8 master
                        periods succeeds with no new event
release_missing_still   Phase 3 still missing after the clear: a new phase-off event within 6
                        master periods, and the phase held off
release_flat_clear      Current ADC 4 repeating its code until the flat rule trips (limit
                        100 us), then following the current again, released by the clear
release_rail_clear      Current ADC 0 at full scale until the rail rule trips, then released the
                        same way
======================  =========================================================================

Bank stores across a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_store`` and ``macro_store`` (``make run-top_store`` and ``make run-macro_store``) run the
same three cases, on the top-level build with the stores in flops and on the build with the
ASAP7 macro models. Each case fills both stores through ``STORE_DATA``. It then pulls ``rst_ni``
low 458 ps after the falling edge of a clock in which a store takes a write, 584 ps before the
rising edge, and compares the pins of both stores with their values just before the fall every
50 ps up to 1 ps before that edge. These are the ``qd_ram_1p`` ports in the top-level build and
every pin of the three macros (``ce_in``, ``we_in``, ``addr_in``, ``wd_in``) in the macro build.
After the release, a read of ``STORE_ADDR`` whose setup phase is the first clock after reset must
complete two clocks later with 0, and every word of both stores is read back. Only the word of a
``STORE_DATA`` write cut by the reset may hold its new value.

=======================  ========================================================================
Case                     What it checks
=======================  ========================================================================
store_reset_writeback    ``OFS_CTRL`` with EN and WRITEBACK, then phase 5 removed from
                         ``PWM_MODE.PHASE_EN``: reset in the third write of the write-back of bank
                         63 (word 380). The converter is off, so the write-back writes each word
                         as it was loaded and every word keeps its fill
store_reset_data_matrix  Reset in the store write of a ``STORE_DATA`` write to matrix word 517
store_reset_data_offset  Reset in the store write of a ``STORE_DATA`` write to offset word 203
=======================  ========================================================================

The cases above were run on seed 1 from the top-level binary with ``+TEST=release`` and
``+TEST=store`` and from the macro binary with ``+TEST=store``, one or two at a time on a shared
machine, on the design before the release rule of the fault manager and the clocked reset of the
bank stores. The figures of the release cases below were taken with the duty word held at a
quarter. Started in closed loop, ``release_missing_clear``, ``_enable``, ``_latch`` and
``_hiccup`` failed on that design the same way (a new ``FaultAdcIph`` event at the clear, the enable
fall or each restart). With both changes all seven release cases and the three store cases pass
on both builds (``make test``).

=======================  ========================================================================  ======  =====
Case                     Figure                                                                    Result  Wall
=======================  ========================================================================  ======  =====
release_missing_clear    the clear trips phase 2 again (event two clocks after the write), the     fail    6 s
                         phase stays off and power good low, the second run gives no event
release_missing_enable   the enable fall trips phase 4 again, the rail regulates on five phases    fail    7 s
                         at 11.875 to 12.010 V
release_missing_latch    the clear logs a new latch event, ``SeqLatched`` for 1 ms                 fail    28 s
release_missing_hiccup   every restart trips again, the third one latches                          fail    25 s
release_missing_still    the clear trips phase 3 again, the phase stays off                        pass    1 s
release_flat_clear       trip 42.3 us after the code froze, the clear trips phase 4 again          fail    5 s
release_rail_clear       trip 1.6 us after full scale, the clear trips phase 0 again               fail    4 s
store_reset_*            every pin of both stores held in 13 of 13 samples up to the edge, every   pass    2 s,
                         word read back as expected, the word of a ``STORE_DATA`` write with its           10 s
                         new value (wall time on the top-level build, then on the macro build)
=======================  ========================================================================  ======  =====

Response table and closed-loop trips
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases below were added to ``top_audit`` for three parts that the cases above leave open: the
time of the overcurrent kill itself, the effect of every response on the phases that did not
fault, and the safe-state time of trips that the plant drives in closed loop. They are called
after the cases above, one case per row, so the shards share them. To run one row, give its name
with the row process, for example
``make run-top_audit PLUSARGS="+CASE=resp_row_case +ROW=audit_resp_ocp_phaseoff_p0"``.

These cases read ``hs_o``, ``ls_o`` and both fine codes at the ports into a history of 4,096
clocks. The safe state is reached at the last fall of a gate of the affected phases after which
every one of their gates stays low. A gate that is high in clock c and low in clock c + 1 falls at
fine time 16 (c + 1) plus the code it holds in clock c, which is the frozen code of a kill. From
then on every killed gate is watched until the end of the row, or until ``fault_o`` falls at the
end of a hiccup wait.

After a truncation the low side waits for its scheduled turn-on, the scheduled high-side fall
plus the fall dead time, so an overcurrent phase has no gate on when its kill is due, and a late
kill cannot be seen on it. The overcurrent rows therefore set ``PWM_DEAD.FALL`` to 16 and raise
every pin of the run four clocks before the scheduled fall of the high side, which they take from
the last pulse that ended on its own. The truncation then ends the pulse one clock early, and the
low side turns on in clock 5 after the pin, so the kill of clock 6 has a gate to turn off. Every
timed row checks that a killed gate is on in the clock before the kill is due.

The phases that a response leaves alone are compared clock by clock with the same clock one period
(1,200 clocks) earlier, from the injection to 300 clocks after the event. The duty limits hold the
duty at a quarter, so the gates repeat exactly, which each row checks over one period before the
injection. The event clock is taken from ``irq_o`` with only ``WARN`` and ``TRIP`` enabled, two
clocks after the event. ``LOG_TIME`` is checked against the master starts of the timebase rule in
the DPWM document (the first in the third clock after the one in which ``rst_ni`` rises, then
one every 1,200 clocks), and each row checks that the register observer sees a master start on
that grid.

=============================  ====================================================================
Case                           What it checks
=============================  ====================================================================
audit_resp_<code>_<resp>       One row per fault source and per response that applies to it (60
                               rows): ignore, warn, hiccup and latch on every source, phase-off on
                               the per-phase sources, and overcurrent phase-off on each of the six
                               phases. The other per-phase rows rotate the phase (``_p<k>``). Each
                               row checks the safe state of the killed phases and that they stay
                               off, the other phases unchanged, the rise of ``irq_o``, every
                               ``IRQ_STATUS`` bit that the response or the source sets, ``irq_o``
                               with every bit enabled, exactly one log entry with its code, phase,
                               response and ``LOG_TIME``, ``STATUS`` (``FAULT``, ``SEQ_STATE``,
                               ``ACTIVE``, ``ALLOWED``, ``PGOOD`` and ``CRC_ERR``) and the rises and
                               falls of ``fault_o``. The rows with a pin or a Vout sample are timed
                               against 8 clocks and against the clocks of the safe-state tables
                               (gates low in clock 6 after an overcurrent pin, clock 5 after the
                               fast overvoltage pin or the faulting sample's valid, ``irq_o`` two
                               clocks after the event). The other killing rows check that the
                               killed gates are low by the event clock
audit_plant_ocp                Closed loop at 45 A, then the load steps to 130 A at 100 A/us, above
                               the six 18 A limits together. The first log entry must be
                               ``FaultOcp`` with the hiccup response, and the safe state of every
                               phase is timed from the comparator rise of that phase that the
                               trip follows (``irq_o`` 8 clocks after it)
audit_plant_ovp                Closed loop at 45 A with ``FLT_OV.OV_THR`` at 4095, then the
                               overvoltage source of ``fault_spike_target``. The safe state is
                               timed from the rise of ``ovp_cmp_i``, the pin must not fall before
                               the trip, and the latch holds for 10 us
audit_plant_ovp_strobe         The same with the strobe held high by inverter edges every 3 clocks
                               and the taint-run warning ignored. The clocks that the strobe blanks
                               follow the fast overvoltage rule of the fault document, must reach
                               ``FLT_OVP.STROBE_LIMIT`` and are added to the budget as a programmed
                               extension
=============================  ====================================================================

The raw-sample trip that the plant drives in closed loop was already timed from the faulting
sample's ``vout_valid_i`` against 8 clocks by ``fault_ov_sampled_ramp``, ``_ignore``, ``_strobe``
and ``_below`` (``make run-top_fault_spike``), so no new case repeats it.

The cases were run with ``make run-top_audit@1`` to ``@14`` on seed 1, two at a time on the shared
machine. Each shard runs four or five of them after its own case from the tables above, and they
add 11 to 26 s of wall time to a shard, against 2 to 324 s for that case, so no shard becomes
much longer than the others (``top_audit@11`` and ``@14`` stay the longest, at about 300 s).

=============================  ====================================================================  ======
Case                           Figure                                                                Result
=============================  ====================================================================  ======
audit_resp_<code>_<resp>       All 60 rows. Overcurrent phase-off on the six phases: the low side    pass
                               on in clock 5 and off in clock 6, safe state 82 to 96 fine steps
                               after the pin. Overcurrent hiccup and latch 85 and 83 fine steps,
                               fast overvoltage 65 to 67 fine steps after the pin, overvoltage and
                               undervoltage 80 fine steps after the faulting valid. ``irq_o``
                               exactly 8 clocks after an overcurrent pin and 7 after the other
                               references, the killed gates of the 20 other killing rows low in
                               the event clock, no clock of the other phases changed in 306 to
                               26,483 compared clocks, one log entry with the predicted
                               ``LOG_TIME``
audit_plant_ocp                Phase 2 trips first, 11 us after the step, with the hiccup            pass
                               response. Its comparator rose 8 clocks before ``irq_o``, safe state
                               111 fine steps (6.94 clocks) after it, 5 gates on when the kill was
                               due
audit_plant_ovp                Comparator 7 clocks before ``irq_o``, safe state 85 fine steps        pass
                               (5.31 clocks) after it, latched
audit_plant_ovp_strobe         4 clocks blanked (``STROBE_LIMIT``), comparator 11 clocks before      pass
                               ``irq_o``, safe state 149 fine steps (9.31 clocks) after it against
                               the 12 clocks of the extended budget
=============================  ====================================================================  ======

Load transients
---------------

The cases of ``top_xient`` (``make run-top_xient``, or ``+TEST=xient``) start the converter as you
would. Each case programs ``TRN_CTRL.EN``, ``SMP_LEAD.IPH_LEAD`` of 12, the reset soft-start step
of 960 (800 master periods, about 2,000 us to 12 V) and a power-good delay of 40 periods, enables
the converter from 0 V at 5 A, waits for regulation and power good, ramps the load to 10 A at
0.5 A/us and lets it settle for 150 us. The steps then run at 100 A/us. The input range is taken
as 36 V to 60 V, as in the compensator and plant documents, because the requirements name only the
48 V nominal input.

The start is made at a light load because the plant's load is a constant current sink. Enabled
into 25 A, it pulled the output to -0.9 V before the first pulse, and the soft start tripped
overcurrent and latched before regulation.

Vout is the plant's output voltage. The deviation is the largest distance from 12 V in the 60 us
after a step starts, and the settling time is the last clock in that window with Vout outside
12 V +/- 1%. The 10 A to 50 A step is checked against 360 mV and 30 us. The release from 50 A to
10 A is only reported, because the requirement gives no limit for it. Transient entries are read
from ``CNT_TRANSIENT``.

Beside the observers of every closed-loop case, the cases check the ports of ``qd_comp`` against
the transient and compensator documents. Every handback preload must carry the window error that
the compensator would form if the next sample repeated the newest clean code. The first sample
after each preload must give the output of the rewritten state, computed from the preload duty,
its error, the sample's window error and the coefficients as written, and it must equal the
preload duty when the sample repeats the newest code. The first preload after an entry must lie
within the duty words of the 96 idle words before the entry, leaving out the newest 16, moved by
the change of the load term. The handback duty is the averaged u minus the load term of its block
plus the present load term (transient document, Handback duty), so the testbench forms the load
term from the current samples at the ports of ``qd_top`` as that document gives it. It records the
term with every idle word and over the last 12 clocks before the preload, and it moves the lower
bound by the lowest term at the preload minus the highest term of the words, and the upper bound
by the highest term at the preload minus the lowest term of the words. Where the plant's source
has moved since a word, the bound on that side is also scaled by the ratio of the two input
voltages and widened by the dead-time duty of 327 LSB times the change of that ratio and by
2 LSB. Each check prints the preload duty, the bounds and both ranges of the load term.

================  ==========================================================================
Case              What it checks
================  ==========================================================================
xient_start       Regulation, power good no earlier than its delay with Vout within 1%,
                  no fault event, no missed update
xient_vin_low     The step and the release at 36 V
xient_vin_high    The step and the release at 60 V
xient_handback    Two steps up and down at 48 V: one entry per step, the preload and first
                  word rules above
xient_repeat      Five steps 10 us apart ending at 50 A: no fault, no missed update, within
                  1% 30 us after the last step
xient_soft_start  A step from 5 A to 50 A 250 us into soft start: soft start ends,
                  power good only in regulation and after its delay, no fault event
xient_fault       A fast overvoltage pin 48 clocks into a transient with the reset latch
                  response: safe state within 8 clocks of the pin, the transient aborted,
                  the event in the log, ``fault_o`` latched
xient_shed        Phase management sheds to three phases at 10 A. A new shed threshold then
                  makes the shed to two phases pending, and the step comes once its bank
                  load is requested: the shed is never applied, every allowed phase is
                  active within 4 clocks of the entry, and the step meets its targets
xient_commit      A trial step measures the entry delay and length of a transient. A bank
                  swap is then committed so that the copy lands inside the next transient:
                  bank 0 until the handback, bank 1 from the commit of the first sample after
                  it, ``STATUS.BANK`` 1 after it
xient_two_phases  Phase management sheds to two phases at 10 A, and the step to 50 A then
                  comes from that set: every allowed phase is active within 4 clocks of the
                  entry, and the step meets 360 mV and 30 us
================  ==========================================================================

Every case except ``xient_fault`` also checks zero missed updates, no fault event and the gate
invariants. Every step of ``xient_vin_low``, ``xient_vin_high``, ``xient_handback``,
``xient_shed``, ``xient_commit`` and ``xient_two_phases`` must give exactly one transient entry
in its 60 us window (``CNT_TRANSIENT``), and 100 us after the last step the entries at the port
of ``qd_transient`` must number one per step, so that no handback is followed by a second entry.

The cases of ``top_trn_step`` (``make run-top_trn_step``, or ``+TEST=trn_step``) make the same
start with the power-good delay of 400 periods, ramp the load from 5 A to 10 A at 0.1 A/us, let it
settle for 400 us and then step to 50 A and back to 10 A at 100 A/us. ``trn_step_40v_slow_adc``
moves the source from 48 V to 40 V at 5 A and sets the Vout conversion latency to 40 clocks. These
cases hold both the step and the release to 360 mV and 30 us, and each to exactly one transient
entry, counted from the step up to 100 us after the release.

Every case of both tests was run once on seed 1 in ``make test`` of ``bash .ci/run``, in the
shards of the Makefile. The deviation is in mV and the settling time is the time to stay within
1% of 12 V, in us, where 0.0 means that Vout never left the band.

=====================  ======  ====================  ====================  ======
Case                   Input   10 A to 50 A          50 A to 10 A          Result
=====================  ======  ====================  ====================  ======
trn_step_10_50         48 V    101.1 mV, 0.0 us      141.4 mV, 23.3 us     pass
trn_step_36v           36 V    115.3 mV, 0.0 us      212.3 mV, 21.8 us     pass
trn_step_60v           60 V    116.0 mV, 0.0 us      187.4 mV, 25.8 us     pass
trn_step_40v_slow_adc  40 V    114.0 mV, 0.0 us      128.6 mV, 2.8 us      pass
xient_vin_low          36 V    114.5 mV, 0.0 us      213.5 mV, 21.8 us     pass
xient_vin_high         60 V    130.5 mV, 2.1 us      169.4 mV, 35.8 us     pass
=====================  ======  ====================  ====================  ======

Every step met the target of 360 mV and 30 us. The xient cases report the release without
holding it to 30 us, and the release of ``xient_vin_high`` stays outside 1% for 35.8 us. Of the
xient cases only ``xient_repeat`` fails (see the known issues).

=================  ======  =============================================================
Case               Result  Figure
=================  ======  =============================================================
xient_start        pass    800 soft-start periods, regulate 2,026.7 us after the enable,
                           power good 98.3 us later at 12.005 V, 12.003 V at 10 A
xient_vin_low      pass    as in the table above
xient_vin_high     pass    as in the table above
xient_handback     pass    four entries for two steps and releases, 112.3 and 147.1 mV
                           up (within 1% after 0.0 and 1.0 us), 261.0 and 252.3 mV
                           down (38.3 and 43.3 us outside 1%, not held to 30 us)
xient_repeat       fail    steps 0 and 1 enter, steps 2 to 4 come before Vout is back
                           in the exit window and have none, then overcurrent hiccups
xient_soft_start   pass    step to 50 A at 1.25 V in soft start, regulate 2,300.1 us
                           after soft start began, no entry and no fault event
xient_fault        pass    safe state 84 fine steps after the pin, 49 clocks into a
                           transient with six gates on (limit 128)
xient_shed         pass    107.3 mV with a shed to 0x03 pending, every allowed phase
                           active one clock after the entry
xient_commit       pass    trial entry 572 clocks after the step; the commit inside
                           the transient takes bank 1 after the handback, 108.2 mV
xient_two_phases   pass    two active phases at 10 A, 102.1 mV, every allowed phase
                           active one clock after the entry, Vout never outside 1%
=================  ======  =============================================================

The reason of the failing case is listed in the known issues. No other seed was run.
``xient_two_phases`` was added later. It and the other cases of ``top_xient`` were run again
in their eight shards (``make run-top_xient@i``) after the change of the expectation FSM, with
the same results as above. In ``xient_repeat`` the FSM's prebias measurement of both restarts
equals the ramp start of the design (700768 and 629760 in 1/256 code). ``hiccup_clamp_restart``,
``hiccup_retry_latch``, ``seq_prebias_below`` and ``seq_prebias_above``, which also restart
through prebias, pass with the changed FSM. ``top_trn_step`` and the other sequencer cases were
not run again.

Results
-------

Measured by ``make test`` on seed 1, with every suite run in parallel on one machine. The wall
time does not include the builds.

=====================  ============================================================  ======  =========
Case                   Figure                                                        Result  Wall time
=====================  ============================================================  ======  =========
models (5 cases)       every scheduled edge rebuilt at its fine time, ADC codes      pass    1 s
                       and latencies exact, comparators follow the plant
regs (10 cases)        register header agrees with the register map, CRC of the      pass    7 s
                       header helper accepted, TLM_VIN and TLM_TEMP on the filter
                       recurrence, also after a Vin step
latency_sweep          18 to 18 clocks over 2,400 samples (limit 48), 1,200 update   pass    8 s
                       points, 0 missed
missed_late_valids     late conversions counted in CNT_MISSING, 0 missed updates,    pass    9 s
                       CNT_MISSED 0
spike_inverter         9.8% of 9,602 Vout samples spiked, every one tainted, Vout    pass    40 s
                       11.986 to 12.013 V (largest deviation 0.11%, limit 0.5%)
loop_steady            Vout 11.987 to 12.012 V, mean duty 16,428.46 against          fail    (loop)
                       16,426.35, largest single duty 74.65 LSB away (limit 2)
loop_reference_step    after the step to 12.1 V and back, largest deviation 78.92    fail    (loop)
                       and 81.65 LSB
loop_load_step         45 A to 50 A at 10 A/us, Vout 11.965 to 12.012 V in the       fail    (loop)
                       first 50 us, largest deviation 73.83 LSB at 50 A
reset_closed_loop      outputs at their reset values in reset, a read in the first   pass    (reset)
                       clock after reset completes, regulation again
=====================  ============================================================  ======  =========

Protection and sequencing cases, run once on seed 1 against the merged fault manager and
sequencer, every suite in parallel on a heavily shared machine, so the wall times are several
times those of an idle machine:

=========================  =========================================================  =======  =========
Case                       Figure                                                     Result   Wall time
=========================  =========================================================  =======  =========
fault table (56 rows)      every source with every response: event, log, LOG_TIME,    49 pass  15 to 30 s
                           interrupts, STATUS and ``fault_o`` as specified; the       7 fail   per row
                           four saturation rows fail (coefficients 0 in ``qd_top``),
                           three on testbench faults fixed after the run
safe-state time            overcurrent pin 86 to 92 fine steps, faulting              pass
                           overvoltage and undervoltage sample 80 (limit 128)
fault_pin_to_gate          fast overvoltage pin at fine steps 0 to 15: 80 down to     pass
                           65 fine steps; deglitch 4: 128 (limit 176, extension 48)
fault_crc_commit           12 back-to-back commits with CRC checking: no event; a     pass     9 s
                           flipped active bit: CRC fault, latch, safe state
fault_log_overflow         17 events: 16 entries with their timestamps, overflow 1    pass
fault_spike_target         10.3% of 9,600 samples spiked, Vout 11.985 to 12.012 V     pass     1,352 s
                           (0.12%), no event, 0 missed updates; real overvoltage
                           (15 V through 0.5 mOhm) to safe state in 0.014 us
fault_strobe_overvoltage   continuous strobes: fast overvoltage latch, safe state     pass
                           0.017 us after the onset, no sample-path trip
fault_adc_steady           2 ms noiseless, Vout 11.987 to 12.012 V, no event, 0       pass     1,353 s
                           missed; stuck mid-code 2999 gives the Vout ADC latch
fault_vin_dip              latched within 250 us of the dip start, output collapsed   fail     1,195 s
fault_faulted_phase        phase-off of phase 4 as specified, then a false Vout ADC   fail     1,208 s
                           stuck latch 1,493 clocks later
fault_saturation           coefficients from the plant 8,618 to 10,478 (1.7 to 2.1    fail
                           uH); no trip without saturation; no trip with it
seq_cold_start             soft start 800 periods as specified, FSM 0 deviations in   fail     1,357 s
                           1,789 reference checks; two fault trips at 5 A
seq_prebias_below          lowest Vout 5.995 V from 6 V, lowest phase current         fail     378 s
                           -0.09 A; one fault trip in soft start at 1 A
seq_prebias_above          Vout rose from 13.0 V to 13.21 V and latched               fail     524 s
seq_stop_restart           four fault trips in the start from 3 V at 5 A              fail     401 s
seq_track_margin           latched in the start from 12 V at 10 A                     fail
hiccup_clamp_restart       first pulses 4,905 to 5,126 fine steps, one phase at a     fail     894 s
                           time, each at its own period start (stale clamp 13,440);
                           soft start did not end at 16.5 V and 5 A
hiccup_retry_latch         latched in the start at 10 A before the injection          fail     382 s
regs, latency, missed,     unchanged by the new testbench files                       pass
reset
=========================  =========================================================  =======  =========

The expectation FSM reported no deviation in any sequencer case that finished: every transition was
legal and every reference step matched its prediction. The sequencer cases that failed did so on
the plant or on fault trips at light load (1 to 10 A): the soft start in diode emulation lifts the
output above the reference, which the preload of prebias over Vin does not allow for, and the trips
that follow stop the sequence. Three testbench faults seen in this run were fixed after it and not
run again: the expected ``STATUS.ALLOWED`` of a phase-off row (``fault_ocp_phaseoff``, the design
showed 0x3E as specified), the start level read one clock early in ``seq_prebias_above``, the
period-start comparison of ``hiccup_clamp_restart``, which now takes the distance modulo the
period, a current ADC drop injection that outlasted the hiccup wait (``fault_adciph_hiccup``), and
the safe-state timer, which took both gates low in a dead time for the safe state
(``fault_adciph_phaseoff``). The timer now waits for 24 quiet clocks and takes the last falling
edge before them, so the phase-off rows of this run measured the truncation rather than the kill,
and only the all-phase figures above are kept. The sequencer cases were changed after the run to
check the output once power good has risen, because the output lags a fast reference ramp, and
``seq_cold_start`` now soft-stops at four times the reset step. ``run-top_loop``, ``run-top_spike``
and ``run-macro_regs`` were not run against the merged design.

The sampled overvoltage cases of ``top_fault_spike`` show the raw-sample rule on its own, with
10% full-scale spikes at inverter edges from 100 us before the overvoltage to the end of the case.
Each starts the loop at 45 A from a 12 V prebias and programs ``FLT_OV.OV_THR`` to 3450 (13.8 V,
15% above the target) with ``OV_RUN`` 2. The fast comparator is taken out of reach by
``FLT_OVP.CODE`` 4095, or in ``fault_ov_sampled_ignore`` by the ignore response at its reset
threshold. The plant's overvoltage source then ramps through 0.5 mOhm from the present output at
1 V/us to 14.0 V and holds there. The output follows it through the capacitor and the current
that the converter sinks, so it crosses 13.8 V at about 0.07 V/us and settles just above it,
which puts the first samples only a few codes over the threshold. The time is counted from the
clock in which the plant's Vout first exceeds 13.8 V to the last gate fall of the safe state
(limit 2 us). The sample that completes the run, found by the testbench's own taint decision, must
also reach the safe state within 8 clocks of its valid. The cases run before power good, so the
undervoltage and ADC stuck rules are not armed yet.

=========================  ========================================================  ======
Case                       Figure                                                    Result
=========================  ========================================================  ======
fault_ov_sampled_ramp      safe state 0.409 us after the crossing, faulting sample   pass
                           191 clocks after it, safe state 5.50 clocks after its
                           valid
fault_ov_sampled_ignore    0.408 us after the crossing, 5.94 clocks after the        pass
                           faulting valid, fast comparator pin high with no event
fault_ov_sampled_strobe    edges at the crossing and at the next conversion: one     pass
                           sample above the threshold tainted, safe state 0.562 us
                           after the crossing, 5.81 clocks after the faulting valid
fault_ov_sampled_below     Vout 13.604 V to 13.726 V in the 50 us hold (highest      pass
                           untainted code 3431), no event; the rise to 14.0 V then
                           trips 0.362 us after the crossing
=========================  ========================================================  ======

The cases were run on seed 1 in the two shards of ``make run-top_fault_spike``, where
``fault_spike_target`` gave the same figures as before (9.8% of the samples spiked, Vout 11.986 to
12.011 V, safe state 0.014 us after the onset). A run of ``fault_ov_sampled_strobe`` on its own
tainted three samples above the threshold and reached the safe state 1.031 us after the crossing.
``fault_ov_sampled_below`` first held the source at 13.82 V, where Vout reached 13.8035 V on the
way up and the rule tripped as it should. Its hold level is now 13.78 V, and that version was run
on its own with ``+CASE``, so its figures above come from that run.

Every coupled top-level case sets ``SMP_LEAD.IPH_LEAD`` to 12, because with the reset lead of 8
every valley sample falls in the blanking of the low-side turn-off (see the offset document), so
neither the matrix nor the phase manager nor the optimizer sees a clean current. The figures below
marked with the reset lead were taken before that change. The coupled-phase suites below were run
one at a time with their make targets or the binary and ``+CASE``, on seeds 1 and 2 for the unit
benches, on a machine shared with other builds. The top-level wall times were taken at a load
average near 50 on eight cores and are several times what the same cases take on an idle machine.
``diode_emulation_light`` ran later under ``make run-top_phase@2``, with the hold count of the
Vout span rule and its restart at a preload, at a load average near 15.

=======================  ==========================================================  ======  =========
Case                     Figure                                                      Result  Wall time
=======================  ==========================================================  ======  =========
matrix_s1, matrix_s2     11 cases each, every output clock-exact against the model   pass    14 s each
                         with the window means, the blended step and the
                         integrators, 16.6 million checks, 132 late rows in
                         late_rows, 63 banks loaded in active_sets, largest trim
                         32,767 in corners
offset_s1, offset_s2     14 cases each, every output clock-exact against the model,  pass    35 s each
                         34.3 and 34.1 million checks, the descent over 300
                         periods on four and five phases, halving to the floor,
                         every candidate of the rejection case rejected, 555 of
                         746 and 641 of 833 rejected in all, no measurement
                         gave up, every measurement of the two run-rule cases
                         at 60 and 600 codes
matrix_loop balance      every one of the 57 active sets within 0.125 A after at     pass    21 s
                         most 392 periods, at most 0.038 A over the last 200
matrix_loop headroom     no trim at the limit of 2,048 in any set                    pass    (above)
shed_to_four_ripple      SMP_LEAD.IPH_LEAD 12: 3.61 A at period 300 against a        fail    189 s
                         brute-force minimum of 2.38 A at duty 0.2505 (1.52
                         times, limit 1.10), 3.45 A at period 400; plant model
                         3.56 A at the offsets reached (0, 15873, 32895, 49534)
                         and 3.86 A at the even offsets; qd_offset equal to its
                         model in all 1,708,813 clocks; 0 missed updates, gate
                         invariants hold
shed_to_five_ripple      7.70 A at period 300 against 5.07 A at duty 0.2453 (1.52    fail    78 s
                         times), plant model 7.33 A at the offsets reached
shed_to_three_ripple     6.67 A at period 300 against 6.60 A at duty 0.2508 (1.01    pass    81 s
                         times), plant model 7.14 A at the offsets reached
shed_to_four_ripple_40v  4.89 A at period 300 against 4.28 A at 40 V, duty 0.3006    fail    82 s
                         (1.14 times), plant model 4.80 A at the offsets reached
balance_natural          Window means: 0.345 A largest distance from the mean with   pass    364 s
                         balancing off, plant 0.352 A; 0.013 A with it on (plant
                         7.488 to 7.510 A); window means within 0.006 A of the
                         plant's mean currents (0.014 A with balancing off);
                         trims -2 to 3 over the 400 us
                         window, at most 3 LSB of movement, 0.62 LSB from the
                         floating-point integration at the end (1.37 LSB at the
                         worst row); 960 steps, up to 1.16 LSB from the
                         floating-point step, none outside the bound; highest
                         phase current 13.97 A (13.95 A with balancing off);
                         0 late rows
balance_programmed       0.75 mOhm on phase 2 and 1.5 mOhm on phase 5: 2.062 A       pass    436 s
                         largest distance from the mean with balancing off
                         (plant 5.438 to 8.383 A), 0.006 A with it on; trims
                         -5 to 14, at most 2 LSB of movement over the 400 us
                         window, 0.85 LSB from the floating-point integration at
                         the end (1.69 LSB at the worst row); 960 steps, up to
                         1.69 LSB from the floating-point step, none outside the
                         bound; highest phase current 13.96 A (14.59 A with
                         balancing off); 0 late rows, 0 missed updates
balance_trim_gain        Trim 2 forced to +24 LSB at 45 A: phase 2 up by 0.470 A     pass    (in @1)
                         after 100 us, 2.220 A after 500 us and 4.387 A after
                         3 ms, 0.219 A per LSB of the 20 LSB differential step
                         (0.222 A expected), the other phases down by 0.84 to
                         0.92 A
phase_load_ramp          SMP_LEAD.IPH_LEAD 12: six to one phase between 35.8 A and   pass    254 s
                         3.2 A, back to six at 39.0 A, one change per count each
                         way, Vout 11.862 to 12.120 V, 0 missed updates
diode_emulation_light    SMP_LEAD.IPH_LEAD 12: entry on one phase at 1.5 A with u    pass    189 s
                         7819, steps to 8422, 9052 and 8395; lowest phase current
                         -0.059 A (limit -0.075 A), Vout 11.9985 to 12.0386 V;
                         on the ramp to 10 A the sag exit at 4.25 A preloads u
                         from 9154 to 16067, then two phases at 10 A, Vout
                         11.768 to 12.052 V, no fault event
=======================  ==========================================================  ======  =========

The three closed-loop cases regulate Vout and fail only the 2 LSB duty target. The compensator
takes its error from the mean of the last 12 grid samples, so the master-period ripple no longer
sets the duty of each phase, and the phase currents stay within 7.2 A to 7.8 A at 45 A. The mean
duty agrees with the floating-point response within 2.1 LSB. One fine step of on-time is 3.4
duty LSB, however, and the loop moves between two fine steps, so the duty that each phase loads
at its update point moves by up to 75 LSB. The floating-point loop on the plant shows the same
effect (``loopsteady``, 50 LSB spread), so it comes from the loop and not from the RTL. These
cases stay in the suite as known issues.

The loop cases below were run on the integrated design, on seed 1, one case at a time with the
binary and ``+CASE`` (the float points with the commands of ``run-top_float_*``), on a machine
shared with other builds. ``loop_steady`` and ``loop_load_step`` were not run again, and
``run-top_loop`` was not run as a whole.

=======================  ===========================================================  ======  =========
Case                     Figure                                                       Result  Wall time
=======================  ===========================================================  ======  =========
float_nominal            48 V, 45 A: 720 latched duties over 120 master periods,      pass    4.4 min
                         largest 0.557 LSB from the floating-point compensator
                         (limit 2), the prebias preload replayed
float_vin_low            36 V, 45 A: 720 latched duties, largest 0.425 LSB            pass    4.4 min
float_vin_high           60 V, 45 A: 720 latched duties, largest 0.340 LSB            pass    4.4 min
float_light              48 V, 10 A: ``fault_o`` rises in the start and the           fail    4.4 min
                         converter stays off, no duty latched in the window
float_full               48 V, 60 A: the same, Vout -0.71 V                           fail    4.4 min
loop_settled             mean clean code 2,999.583 (reference 3,000), mean on-time    pass    4.1 min
                         16,424.90 LSB against 16,426.35 (-1.45, band 2.73)
dead_below_minimum       plant 16 and 16 fine steps; Vout samples tainted at grid     pass    1.2 min
                         position 94: 240 of 480 with dead times 96 and 64, 87 of
                         480 after the change; at position 95: 246 of 480; every
                         taint decision equal to the testbench's own
loop_reference_step      1.2 ms after the step to 12.1 V: mean code 3,024.619         pass    2.7 min
                         (reference 3,025), on-time -1.49 LSB from 16,562.92; back
                         at 12 V: mean code 3,000.417, on-time +2.02 LSB (band 2.73)
loop_constant_on_time    400 pulses per phase, one or two on-times, 150 moves, each   pass    1.9 min
                         after a change of the clean codes (270 of 4,800 samples);
                         a move would be excused at 981 of 2,373 judged pulses
loopcheck                step 193 mV, within 1% after 13.9 us; settled duty 4.23      fail    7 s
                         LSB (limit 4); mean code +0.417 codes (limit 0.5), mean
                         on-time +2.57 LSB from the model (limit 2.73)
loopsteady               duty code 16,431 against 16,426.35 (4.65, limit 2); mean     fail    1 s
                         code +0.417 codes, mean on-time +2.02 LSB (limit 2.73)
=======================  ===========================================================  ======  =========

The cases below were run once each with ``+CASE`` on seed 1 from the top-level binary, four at a
time on a heavily shared machine. The first five ran after the plant fix of the voltage induced in
an open winding with shorted turns and with the test changes of this table, and ``fault_vin_dip``
ran before them, which it does not use. ``float_full`` was replayed by ``comp_response.py
--compare`` as ``make run-top_float_full`` does it. ``fault_adc_steady`` ran later, with the hold
count of the Vout span rule, under ``make run-top_fault_long@1``.

=======================  ==========================================================  ======  =========
Case                     Figure                                                      Result  Wall time
=======================  ==========================================================  ======  =========
fault_faulted_phase      phase-off of phase 4 (clock 1,207,094) and no other event,  pass    11.9 min
                         five phases hold Vout at 11.987 to 12.026 V for 200 us
fault_saturation         six phases at 72 A with balancing and four at 48 A with     pass    5.9 min
                         the duty held: no trip in 200 us without saturation, a
                         phase-off of phase 2 with it
float_full               48 V, 60 A after a ramp from 45 A: 720 latched duties,      pass    12.4 min
                         largest 0.360 LSB from the floating-point compensator
phase_fault_excluded     shorted phase 4 turned off, 8 count changes (4 down) over   pass    11.8 min
                         1 to 5 phases, phase 4 never active again, banks of the
                         new set in use after 8 of 8 changes
seq_start_full_load      60 A from 12 V: overcurrent hiccups of phases 4, 2 and 2,   fail    3.6 min
                         then the latch on phase 3, regulate never reached
fault_vin_dip            duty word at its clamp 27.7 us into the dip, FaultUv        fail    9.7 min
                         warning, overcurrent latch of phase 1, Vout not back
                         within 1% in 100 us; the dip to 10 V trips
fault_adc_steady         2 ms noiseless with no event; the code frozen at 2998       pass    21.0 min
                         under the reference step latches the Vout ADC fault 36.41
                         us after the step (limit 100 us)
=======================  ==========================================================  ======  =========
