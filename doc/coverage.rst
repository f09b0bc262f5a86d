Coverage
========

Line and branch coverage of the RTL is measured in Verilator, from every test of the
top-level testbench (``tb_top``) and of the gated write buffer's own testbench (``tb_gate``).
Both testbenches are built a second time with line and user coverage, each in a build folder of
its own, and every test on both lists is run once for each of its seeds. The data of the runs
that pass is merged and counted per RTL file. The requirement is 90% of the RTL's lines and
90% of its branches, after the exclusions listed below.

Running coverage
----------------

Run::

    make coverage JOBS=4

The target builds ``build/cov-vl/Vtb_top`` and ``build/cov-gate/Vtb_gate``, runs the tests of
``dv/tests/tests.txt`` and ``dv/unit/gate/tests.txt`` with their known-issues lists and seeds
(``SEEDS`` sets the seeds of tests that name none), and writes one data file a run to
``build/cov-data``. It then merges the passing runs into ``build/coverage.dat`` and prints the
table that it also writes to ``build/coverage.txt``. To see which lines were missed, annotate
the merged data::

    verilator_coverage --annotate build/cov-annotate build/coverage.dat

The annotated copies of the sources in ``build/cov-annotate`` mark every point that was never
reached.

These coverage builds are also the Verilator builds of ``make test``. Its Verilator runs
write the same data files and, when every run passes, a stamp in ``build/cov-data``, so a
later ``make coverage`` with the same seeds reuses them and only merges and reports. A change
of the sources, the test lists or the known-issues lists runs them again.

The target fails in these cases:

* The line or the branch figure of the RTL as a whole is below 90%.
* Verilator or ``verilator_coverage`` is missing, or a build fails.
* A test that is not on a known-issues list fails or times out.
* Either testbench gives no data from a passing run, a passing run leaves no data file, or a
  data file has a line that can't be read.
* An exclusion has no reason, matches nothing, or no longer fits the line it names.
* A cover point of the test plan or of a bound checker was never hit and is not listed in
  ``dv/coverage/known_misses`` with a reason, or a checker's cover point is missing from the
  data.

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

Note that a continuous assignment without ``?:`` has no point, so ``cpo_pair`` and
``cpo_top``, which hold only instances and wiring, show no points. Only code that the two
testbenches elaborate is counted. The ASAP7 macro branch of the RAM wrappers (``CPO_ASAP7``)
is never built by either testbench and is not measured.

Data of a run that fails, including a known issue, is left out, because its checks did not
hold. The report names each dropped run.

Exclusions
----------

``dv/coverage/exclusions`` lists code that can't be reached. Each line gives the file, the
place and the reason. A place is a line or range (``588-589``), which may end in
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

Cover points
------------

The test plan's cover points are in ``dv/tb/tb_cov.sv``, bound into the top-level testbench.
They count events at the ports and the corner cases that the requirements name for each pair:
a mode request during rollback, a mismatch in the entry readback and in the checkpoint
readback, a full buffer while a held device read waits for a checkpoint, a diverging replay,
and an interrupt rising in the release cycle. The bound checkers in ``dv/sva`` carry cover
points of their own, one labelled ``cover property`` each. Verilator's ``get_coverage()``
returns 0, so the report reads each point's count from the merged data and lists it as hit or
missed.

The report finds the checkers' points by reading every ``cover property`` in ``dv/sva/*.sv``,
so a new point is judged as soon as it is written. A point that is never hit fails the target
unless its label is listed in ``dv/coverage/known_misses``, one a line with the reason. A
checker point that is missing from the data, or written without a label, also fails it. The
list is empty today.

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
and that cycle moves with the program's state at each exit. In the team simulator the sweep
reaches ``c_commit_cancel`` once, but the Verilator run of the same sweep misses it, so the
point is listed in ``dv/coverage/known_misses`` with that reason.

Note that ``c_restore_latched`` needs a rollback flush that ends in the cycle after the
cores see it. The core models take 64 cycles, so ``cover_restore_latched`` lets both cores of
the pair acknowledge the flush at once, which the core contract allows.

Results
-------

The figures below were measured with ``make coverage`` in a fresh clone on 8 cores, on the
Verilator runs of ``make test`` that it reuses, one seed per test except where the test list
names more, on the RTL with the offline handshake. Every one of the 139 top-level and gate runs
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
     - 129 of 129 (100%)
     - 169 of 169 (100%)
   * - ``cpo_cmp``
     - 48 of 48 (100%)
     - 45 of 45 (100%)
   * - ``cpo_gate``
     - 184 of 188 (97.9%)
     - 262 of 265 (98.9%)
   * - ``cpo_ckpt``
     - 103 of 103 (100%)
     - 83 of 83 (100%)
   * - ``cpo_log``
     - 61 of 64 (95.3%)
     - 78 of 81 (96.3%)
   * - ``cpo_regs``
     - 168 of 168 (100%)
     - 105 of 106 (99.1%)
   * - Shared
     - 32 of 32 (100%)
     - 67 of 67 (100%)
   * - Total
     - 984 of 991 (99.3%)
     - 991 of 1,001 (99.0%)

Seven lines were excluded. All 21 cover points of the test plan were hit, and 79 of the 80
cover points of the bound checkers, the one missed being ``c_commit_cancel`` (see above). The logic BIST controller's Verilator runs collect their data in
a folder of their own, which this target does not judge yet.
The misses left, as the report lists them, are the branch of the log after a diverged replay
(``cpo_log.v`` 531 to 533) and two other log branches (568 and 621), the clamp of more than
seven pending protection errors and a watermark that converts to zero lines (``cpo_gate.v``
956 and 885), a wrapping burst in the gate's forwarding (``cpo_gate_fwd.v`` 365), two
waits for a free state port (``cpo_align.v`` 323 and 334), one branch of the protocol-error
counter (``cpo_regs.v`` 545) and one branch of the sequencer (``cpo_seq.v``).

The report step took under a minute, because the runs of ``make test`` were reused. Building
and running the coverage builds alone took 10 minutes on 8 cores.

What was not run
----------------

* Toggle and expression coverage were not measured.
* Icarus and the team simulator count no line or branch coverage, so their runs are not part
  of the figure.
* Only ``SEEDS=1`` (and the seeds the test lists name) was run.
* The ASAP7 macro build (``CPO_ASAP7``) was not measured.
