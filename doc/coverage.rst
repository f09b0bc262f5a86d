Coverage
========

Line and branch coverage of the RTL is measured in Verilator, for each of the two blocks on
its own. Chirripo-DCLS (``cpo_top``) is counted from every test of the top-level testbench
(``tb_top``) and of the gated write buffer's own testbench (``tb_gate``). The logic BIST
controller (``cpo_bist_top``) is counted from every test of its testbench (``tb_bist``).
Each testbench is built with line and user coverage in a build folder of its own, and every
test on its list is run once for each of its seeds. The data of the runs that pass is merged
per block and counted per RTL file. The requirement is 90% of each block's lines and 90% of
its branches, after the exclusions listed below.

Running coverage
----------------

Run::

    make coverage JOBS=4

The target builds ``build/cov-vl/Vtb_top``, ``build/cov-gate/Vtb_gate`` and
``build/bist-vl/Vtb_bist``, runs the tests of ``dv/tests/tests.txt``,
``dv/unit/gate/tests.txt`` and ``dv/bist/tests.txt`` with their known-issues lists and seeds
(``SEEDS`` sets the seeds of tests that name none), and writes one data file a run to
``build/cov-data`` (Chirripo-DCLS) and ``build/cov-data-bist`` (logic BIST controller). It then
merges the passing runs of each block into ``build/coverage.dat`` and
``build/coverage-bist.dat`` and prints each block's table, every line led by the block's name,
which it also writes to ``build/coverage.txt`` and ``build/coverage-bist.txt``. The last two
lines of the output give each block's figures: lines, branches, and the cover points of the
test plan and of the checkers that were hit. To see which lines were missed, annotate the
merged data::

    verilator_coverage --annotate build/cov-annotate build/coverage.dat
    verilator_coverage --annotate build/cov-annotate-bist build/coverage-bist.dat

The annotated copies of the sources in ``build/cov-annotate`` mark every point that was never
reached.

These coverage builds are also the Verilator builds of ``make test`` (``test-verilator``,
``test-gate`` and ``test-bist-verilator``). Its Verilator runs write the same data files and,
when every run passes, a stamp in the data folder, so a later ``make coverage`` with the same
seeds reuses them and only merges and reports. A change of the sources, the test lists or the
known-issues lists runs them again.

The target fails in these cases:

* The line or the branch figure of either block is below 90%.
* Verilator or ``verilator_coverage`` is missing, or a build fails.
* A test that is not on a known-issues list fails or times out.
* A testbench gives no data from a passing run, a passing run leaves no data file, or a data
  file has a line that can't be read.
* An exclusion has no reason, matches nothing, names a file of neither block, or no longer
  fits the line it names.
* A cover point of a test plan or of a bound checker was never hit and is not listed in
  ``dv/coverage/known_misses`` with a reason, or a cover point of a test plan or a checker is
  missing from the data.

Both blocks are always judged, so one failing block does not hide the other's figures.

How the figures are counted
---------------------------

Verilator places a point on every block of statements and on every arm of a decision. The
report folds the instances of a module together, so a point counts as hit when any instance
reached it.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Figure
     - Counted
   * - Lines
     - Source lines of the statement blocks. A line is hit when every block that holds it ran.
   * - Branches
     - Arms of ``if``, ``else if`` and ``else`` (including the implied ``else`` of an ``if``
       without one), every ``case`` item, and both arms of every ``?:``, in procedural code and
       in continuous assignments.

Note that a continuous assignment without ``?:`` has no point, so ``cpo_pair``, ``cpo_top``
and ``cpo_bist_top``, which hold only instances and wiring, show no points. Only code that the
testbenches elaborate is counted. The ASAP7 macro branch of the RAM wrappers (``CPO_ASAP7``)
is never built by either testbench and is not measured.

Data of a run that fails, including a known issue, is left out, because its checks did not
hold. The report names each dropped run.

Exclusions
----------

``dv/coverage/exclusions`` lists code that can't be reached, in both blocks. Each line gives
the file, the place and the reason. Each block's report judges the lines that name its own
files. A place is a line or range (``588-589``), which may end in
``@PATTERN`` that its first line must still match, or ``re:PATTERN`` for every line of the
file that matches. The anchored form is preferred, so an edit that moves the code makes the
target fail instead of excluding the wrong lines.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Code
     - Reason
   * - ``cpo_align``, ``cpo_log`` and ``cpo_seq``, the ``default`` arm of the state case
     - The state register is reset to a listed state and only ever assigned listed states, so
       the arm runs only after an upset.
   * - ``cpo_regs``, the saturation of the fault counter
     - The counter saturates after 2\ :sup:`32` - 1 faults, which no test can reach.
   * - ``cpo_bist_occ``, the ``default`` arm of the phase case
     - The waveform phase is reset to idle and only ever assigned one of its seven listed
       phases, so the arm runs only after an upset.
   * - ``cpo_bist_stim``, the ``default`` arm of the stimulus source case
     - The waveform unit drives the source select only with its three listed codes, so the
       arm runs only after an upset.

Cover points
------------

The test plan's cover points of Chirripo-DCLS are in ``dv/tb/tb_cov.sv``, bound into the
top-level testbench. They count events at the ports and the corner cases that the
requirements name for each pair: a mode request during rollback, a mismatch in the entry
readback and in the checkpoint readback, a full buffer while a held device read waits for a
checkpoint, a diverging replay, and an interrupt rising in the release cycle. The bound
checkers in ``dv/sva`` carry cover points of their own, one labelled ``cover property`` each.
Verilator's ``get_coverage()`` returns 0, so the report reads each point's count from the
merged data and lists it as hit or missed.

The report finds the checkers' points by reading every ``cover property`` in the files of
each block's checker list (``dv/sva/sva.f`` and ``dv/sva/bist_sva.f``), and the plan's points
by reading the plan file, so a new point is judged as soon as it is written. A point that is
never hit fails the target unless its label is listed in ``dv/coverage/known_misses``, one a
line with the reason. A point that is missing from the data, or a checker point written
without a label, also fails it. No point is listed today.

The hazard paths below are reached only by the tests named beside them, which sweep their
stimulus a cycle at a time across the window in which the point can fire.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Cover point
     - Case
     - Test
   * - ``c_back_to_back`` (``cpo_regs``)
     - APB transfers with each setup phase right after the previous access phase
     - ``cover_back_to_back``
   * - ``c_request_during_rollback`` (``cpo_seq``)
     - A mode request taken while a rollback restores the image
     - ``cover_request_in_restore``
   * - ``c_discard_answer`` (``cpo_log``)
     - A device read that passed the gate reaches the log after a rollback has started
     - ``cover_discard_answer``
   * - ``c_restore_latched`` (``cpo_ckpt``)
     - A restore requested while the state reads of an abandoned compare still return
     - ``cover_restore_latched``
   * - ``c_commit_cancel`` (``cpo_ckpt``)
     - A comparator mismatch flagged in the cycle a checkpoint compare matches
     - ``cover_commit_cancel``

``cover_commit_cancel`` sweeps the device latency and delays the exit request a cycle at a
time, because the flag must land in the one cycle between a matching compare and its commit,
and that cycle moves with the program's state at each exit. On the RTL of release 1.1 the
Verilator run of the sweep reaches ``c_commit_cancel``. Earlier RTL moved the window so that
only the team simulator's run reached it, and the point was then listed as a known miss. A
change that moves the window again can make ``make coverage`` fail on this point.

Note that ``c_restore_latched`` needs a rollback flush that ends in the cycle after the
cores see it. The core models take 64 cycles, so ``cover_restore_latched`` lets both cores of
the pair acknowledge the flush at once, which the core contract allows.

Logic BIST controller test plan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The logic BIST controller's test plan cover points are in ``dv/bist/tb_bist_cov.sv``. The
file binds itself into ``tb_bist``, and only the Verilator build compiles it, because the other
simulators count no coverage. It follows the settings through the APB writes and takes them
at each accepted START, as the controller does, and watches the test port of the core under
test. Each point has a label of its own, so the report judges all 40 one by one.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Points
     - Values
     - Counted when
   * - ``c_end_<result>``
     - every result a test can end with: PASS, SIG_FAIL, CHAIN_FAIL, DENIED,
       OFFLINE_TIMEOUT, FETCH_ERROR, FETCH_TIMEOUT and ABORTED
     - STATUS is read with BUSY 0 and ``irq_o`` high, and shows that result
   * - ``c_abort_<step>``
     - every step from IDLE to DRAIN, 11 in all
     - a write of CTRL.ABORT is answered without PSLVERR while STATUS shows that step
   * - ``c_mode_prpg``, ``c_mode_det``, ``c_mode_chain``
     - MODE PRPG, DETERMINISTIC and CHAIN
     - a test started in that mode ends with PASS
   * - ``c_divider_1`` to ``c_divider_16``
     - every DIVIDER from 1 to 16
     - two strobes of one load, unload or chain test lie exactly DIVIDER cycles apart
   * - ``c_pulses_1``, ``c_pulses_2``
     - PULSES 1 and 2
     - a capture ends after exactly that many clock pulses

The step of an abort is taken from the value that STATUS would return in the abort's access
cycle. The dividers from 4 to 15 are reached only by ``divider_sweep``, which runs one test at
each divider, and the one-cycle COMPARE step only by ``status_compare`` (the checker's
``c_step_compare``) and ``abort_compare``. ``abort_compare`` writes the abort in the COMPARE
cycle and expects ABORTED, because the end causes win over the compare fixed in the same
cycle. ``abort_chain_end`` checks the same rule in the cycle in which the chain check is
final.

Note that the report reads a checker's cover point by its label, so the copies of a point in a
``generate`` loop (``c_result`` for each result, ``c_core_shifts`` for each core) count as one,
hit when any copy is hit.

Results
-------

Chirripo-DCLS
~~~~~~~~~~~~~

The figures below were measured with ``make coverage`` in CI (``.ci/run`` in a fresh clone on
8 cores), on the Verilator runs of ``make test`` that it reuses, one seed per test except where
the test list names more, on the present RTL. Every one of the 146 top-level and gate runs
passed and gave data.
Each unit includes the modules that only it instantiates (``cpo_rep`` holds the delay lines,
the checker's responder and the retire signatures), and the shared row holds the AXI
multiplexer, register slice, FIFO, RAM wrappers, synchronizer and priority picker.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Lines hit
     - Branches hit
   * - ``cpo_seq``
     - 196 of 196 (100%)
     - 129 of 130 (99.2%)
   * - ``cpo_align``
     - 63 of 63 (100%)
     - 53 of 55 (96.4%)
   * - ``cpo_rep``
     - 102 of 102 (100%)
     - 149 of 149 (100%)
   * - ``cpo_cmp``
     - 52 of 52 (100%)
     - 48 of 48 (100%)
   * - ``cpo_gate``
     - 221 of 225 (98.2%)
     - 294 of 297 (99%)
   * - ``cpo_ckpt``
     - 103 of 103 (100%)
     - 83 of 83 (100%)
   * - ``cpo_log``
     - 61 of 64 (95.3%)
     - 78 of 81 (96.3%)
   * - ``cpo_regs``
     - 168 of 168 (100%)
     - 106 of 106 (100%)
   * - Shared
     - 32 of 32 (100%)
     - 68 of 68 (100%)
   * - Total
     - 998 of 1,005 (99.3%)
     - 1,008 of 1,017 (99.1%)

Seven lines were excluded. All 21 cover points of the test plan were hit, and all 80 cover
points of the bound checkers, ``c_commit_cancel`` included.
The misses left, as the report lists them, are the branch of the log after a diverged replay
(``cpo_log.v`` 531 to 533) and two other log branches (568 and 621), the clamp of more than
seven pending protection errors and a watermark that converts to zero lines (``cpo_gate.v``
1071 and 1000), a wrapping burst in the gate's forwarding (``cpo_gate_fwd.v`` 449), two
waits for a free state port (``cpo_align.v`` 323 and 334) and one branch of the sequencer
(``cpo_seq.v`` 762).

The report step took 9 s, because the runs of ``make test`` were reused.

Logic BIST controller
~~~~~~~~~~~~~~~~~~~~~

The figures below were measured by the same run of ``make coverage``, on the Verilator runs of
``test-bist-verilator`` that coverage reuses, seed 1. Every one of the 66 runs passed and gave
data.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Lines hit
     - Branches hit
   * - ``cpo_bist_regs``
     - 168 of 168 (100%)
     - 105 of 105 (100%)
   * - ``cpo_bist_seq``
     - 72 of 72 (100%)
     - 57 of 57 (100%)
   * - ``cpo_bist_occ``
     - 127 of 127 (100%)
     - 72 of 72 (100%)
   * - ``cpo_bist_stim``
     - 22 of 22 (100%)
     - 14 of 14 (100%)
   * - ``cpo_bist_resp``
     - 27 of 27 (100%)
     - 16 of 16 (100%)
   * - ``cpo_bist_fetch``
     - 72 of 72 (100%)
     - 56 of 56 (100%)
   * - ``cpo_bist_port``
     - 14 of 14 (100%)
     - 13 of 13 (100%)
   * - Total
     - 502 of 502 (100%)
     - 333 of 333 (100%)

Three lines were excluded. All 40 cover points of the test plan and all 39 cover points of
the bound checkers were hit. The excluded lines are the two ``default`` arms of
``cpo_bist_occ.v`` and ``cpo_bist_stim.v``, which run only after an upset.

Judging this block adds about 11 seconds of CPU time to ``make test coverage`` on 2 cores,
because its Verilator runs are not repeated. It was measured on 2 cores (``JOBS=2``) against
the design before the change, on a machine loaded by other work, so wall times were two to
three times the CPU times and are not given. The coverage build of ``test-bist-verilator``
took about 5 seconds more CPU time (the spread of repeated builds is as large), the four new
tests took 0.9 seconds in Verilator and 2.3 in the team simulator (``test-bist-sim``), and
``coverage-report`` took 2.6 seconds more, of which the check of every data file before the
merge is 1.6 and the second block's report 1.0.

What was not run
----------------

* Toggle and expression coverage were not measured.
* Icarus and the team simulator count no line or branch coverage, so their runs are not part
  of the figure.
* Only ``SEEDS=1`` (and the seeds the test lists name) was run.
* The ASAP7 macro build (``CPO_ASAP7``) was not measured.
* The cluster testbench (``dv/cluster``) runs both blocks together, but its runs are not
  counted for either block.
