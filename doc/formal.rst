Formal proofs
=============

The formal proofs check the units whose ordering and progress rules simulation
misses most easily: the gated write buffer (``cpo_gate``), the phase sequencer
(``cpo_seq``), and the checkpoint unit (``cpo_ckpt``) together with the
sequencer where they decide a commit. Each proof wraps its units in a property
module under ``formal/``. The module instantiates the units, drives every input
through assumptions that encode the AXI rules and the core contract, keeps a
small reference of what the units must do, and states the properties as
immediate assertions. SymbiYosys runs them at small sizes, with Yosys reading
the RTL and the property modules through its built-in SystemVerilog frontend.

Running the proofs
------------------

You run the CI set with ``make formal``. The target calls
``formal/run_formal.py``, which starts each task listed in
``formal/tasks.txt``, prints a line when a task starts and when it ends, and
closes with ``N passed, N failed``. A task passes only when SymbiYosys reports
PASS. A failed, undecided, timed-out or broken task counts as failed, and the
target then exits non-zero. Every CI task has a time limit of 600 s in its
``.sby`` file. The work folders and logs go to ``build/formal/``, one folder
per task, and a failing task leaves its counterexample there as a VCD trace.

``make formal-deep`` runs the longer tasks of ``formal/tasks_deep.txt`` in the
same way, with work in ``build/formal-deep/`` and a time limit of 4 hours a
task (1 hour for ``phase_count_deep`` and the tasks of ``commit.sby``). It is
not part of CI.

``FORMAL_JOBS`` (default 4) sets how many tasks run at once, and
``FORMAL_ONLY`` takes a comma-separated list of task names. You need ``sby``,
Yosys with ``read_slang``, Bitwuzla, Yices and ABC on the path.

Sizes and environment
---------------------

The gate runs with ``LINES`` = 4, so the open limit is 2 lines. The pair side
uses two IDs (0 and 1), bursts of up to 4 beats with every AXI burst type and
size up to 16 bytes, and a skew of 1 to 3 cycles. The watermark is any value in
its range. Both stay fixed during a run, as they do between entries.

The environment follows these rules, each taken from the interface
specification or the AXI protocol:

* A valid stays high until its ready, with its payload stable. W beats follow
  AW order, may lead their AW, carry WLAST on the burst's last beat and strobe
  only the beat's active lanes.
* At most three write bursts and two reads are outstanding on the pair side.
  Device accesses go one at a time, and no read uses the ID of an outstanding
  device read (core contract, Device accesses).
* ``epoch_commit`` comes only in lock mode outside discard state, with no write
  in progress and every B handed over. ``lock_active`` rises only with the pair
  idle, and falls either with the open epoch empty and no write in progress or
  while ``gate_discard`` is high (a fault). ``gate_discard`` rises only in lock
  mode and falls only with the pair idle, after at least 16 cycles. The pair
  may offer writes in fault mode.
* The fabric takes a W beat only after its AW, answers writes in AW order and
  reads in order per ID, and accepts at most three writes and two reads at once.
  A write reaches fabric memory at its B, and a read samples memory when its AR
  is taken, which is the worst case for the gate's forwarding.

Every byte of a W beat carries the beat's sequence number (1, 2, 3 and so on),
so that any byte seen later names the write that produced it. The gate never
looks at data values, so this costs no coverage of the merge, drain and
forwarding paths. A chosen byte address A (and a second one, B, for ordering)
is free and stays fixed during a run.

The sequencer runs with every timeout class at 2^8 cycles, the smallest in the
specified range. Its other inputs are free, except that mode requests are SPLIT
or LOCK, a fault clear comes only while ``clear_ready`` is high (in
``CPO_PH_FAULT``, but not in the cycle of a new fault or the next), and the
retry count
follows the checkpoint unit: it counts each ``rb_start``, clears at a commit
that no rollback cancels and while the pair is out of lock, and
``retry_exceeded`` reports a count above RETRY_LIMIT in the cycle after
``rb_start``. RETRY_LIMIT is any value from 0 to 7 in ``phase_count_deep`` and
``phase_time``, and from 0 to 3 in ``phase_count``. ``phase_count`` also frees
the phase timer (``tmo_count_reg`` takes any value in any cycle), so a timeout
may end a phase at any time. That only adds behaviour, so a pass still holds
for the real timer.

The offline requests are tied low in every sequencer task but ``offline``,
where ``offline_req`` is free for both cores in every cycle, without the
four-phase rule, and the drain and flush fields of the written TIMEOUT copy are
at 2^8. Mode requests stay free there too, so a request may meet an offline
request in any cycle.

The commit proof runs ``cpo_seq`` and ``cpo_ckpt`` together in
``cpo_commit_formal``, built with IMG_WORDS = 4. IMAGE_WORDS is any value from
1 to 4, the skew 1 to 3 cycles, RETRY_LIMIT 0 to 7, and all of them stay fixed
during a run. The timeouts are at 2^8 cycles with the phase timer freed as in
``phase_count``. Reset may come in any cycle, not only the first. Mode
requests and fault clears follow the same rules as in the sequencer tasks.
The other units of the pair are free inputs under these rules:

* The comparator's mismatch and self-test failure, the gate's and log's status
  and checkpoint requests, and the primary's retire valids are free.
* The transfer unit (``cpo_align``) answers with ``align_done`` only while an
  operation the sequencer started is running, and writes the image only
  during an entry operation. Its state port multiplexer is left out, so
  ``cpo_ckpt`` drives the cores' state ports directly.
* Each core raises ``drain_ack`` or ``flush_ack`` only if it saw the request
  in the previous cycle, so an ack falls at the latest in the cycle after its
  request. A core with ``drain_ack`` high has its state port ready. Read
  responses come back in order after a fixed latency of 1 to 4 cycles, chosen
  per core, with free data.
* In lock mode, while the sequencer does not drive the checker directly, the
  checker sees the primary's drain and flush requests delayed by the skew.

A chosen image word W (free, fixed during a run) is watched. For each core the
proof keeps the data of the first response for W to a read issued in the
current checkpoint, where a checkpoint starts with the ``ckpt_start`` pulse.

Properties
----------

The four proofs of the requirements map onto the tasks as follows.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Proof
     - Tasks
   * - No write reaches the fabric before its epoch commits on matching
       states.
     - ``lines`` (line addresses), ``writes`` (bytes), and ``commit`` and
       the ``commit_words`` tasks for the commit itself
   * - Every committed write leaves exactly once, in order per ID.
     - ``lines`` (line addresses and order), ``writes`` (bytes)
   * - Reads see the youngest bytes.
     - ``reads``
   * - Every mode request ends in its target mode or in fault within its
       timeouts.
     - ``phase_time`` and ``phase_count``

.. list-table::
   :header-rows: 1
   :widths: 16 10 50 24

   * - Task
     - Unit
     - Property
     - Environment
   * - ``phase_time``
     - cpo_seq
     - While a mode request is pending, no phase lasts longer than
       2^k + 4 cycles, where k is the phase's timeout field. Steady lock with
       a pending exit counts too, because the replay wait there has its own
       timeout.
     - as above
   * - ``phase_count``, ``phase_count_deep``
     - cpo_seq
     - A request ends in its target mode or in fault mode after at most
       2 x (6 x (R + 1) + 6) phase changes, where R is the largest retry limit
       of the run (60 for R = 3, 108 for R = 7). That covers the operation
       ahead of it and its own, each with every rollback that the retry limit
       allows.
     - as above
   * - ``offline``
     - cpo_seq
     - An accepted offline request is answered, by ``offline_ack`` or
       ``offline_deny``, no later than 2^kd + 2^kf + 3 cycles after its
       acceptance cycle (515 at 2^8), where kd and kf are the drain and flush
       fields. A request that is seen and not accepted is denied in the next
       cycle. While a core counts as offline no entry, exit or fault clear
       starts, and ``mode_req_ready`` and ``clear_ready`` are low. Ack and deny
       are never high together.
     - as above
   * - ``commit``
     - cpo_ckpt, cpo_seq
     - ``epoch_commit`` comes only in a checkpoint that has started and not
       yet committed, so at most once per checkpoint. No comparator mismatch
       came from the checkpoint's start up to the cycle before the commit,
       and no ``rb_start``, ``ckpt_abort`` or ``fault_event`` from the start
       up to the commit cycle. The gate's control rules hold (see the next
       table).
     - commit proof
   * - ``commit_words``, ``commit_words_4``, ``commit_words_deep``
     - cpo_ckpt, cpo_seq
     - When ``epoch_commit`` rises and W is below IMAGE_WORDS, both cores
       answered a read of W in this checkpoint and the two words are equal.
       Because W is free, this holds for every word of the image.
     - commit proof, with IMAGE_WORDS 1 to 3 in ``commit_words`` and 4 in
       ``commit_words_4``
   * - ``lines``, ``lines_deep``
     - cpo_gate
     - Line-level ordering. Every AW that the gate issues from a line comes
       from a committed line, and the k-th such AW has the line address of the
       k-th committed line. Whenever the gate reports empty, every committed
       line has left and has its B. After an exit no write is taken before
       every committed line has its B.
     - all rules, no reads
   * - ``writes``, ``writes_deep``
     - cpo_gate
     - The checks of ``lines`` plus byte-level ones. Every byte that leaves for
       A or B comes from a committed write (or, when passed through, from a
       live write), and no byte of a discarded epoch or of discard state
       leaves. Bytes for A and B leave in increasing write order, a write to B
       becomes visible only with every older committed write to A, and when
       the gate reports empty the last byte that left for A is the youngest
       committed write to A.
     - all rules
   * - ``reads``, ``reads_deep``
     - cpo_gate
     - Reads see the youngest bytes. One chosen write carries 1 in every byte
       and all others carry 0. An R beat that returns 1 for A must come from
       the chosen write, which must be live and no older than the youngest
       write to A whose B was handed over before the AR was taken. When the
       chosen write is that youngest write and no write to A has been taken
       since, the R beat must return 1. Every R and B belongs to an outstanding
       request of its ID, with RLAST on the burst's last beat.
     - all rules
   * - ``reset``
     - cpo_gate
     - From the first clock edge at which ``rst_n`` is sampled low until
       reset ends (cycle 0 included), no valid or ready output is high. In
       cycle 1 every ready output is high.
     - reset at any time, control inputs low in cycles 0 and 1
   * - ``cover_lines``, ``cover_reads``
     - cpo_gate
     - Cover statements that show how deep a run must go to reach each
       scenario (see the next section).
     - as ``lines`` and ``reads``
   * - ``cover_commit``
     - cpo_ckpt, cpo_seq
     - Cover statements for a commit, a second commit, the end of a discard
       after a rollback and after a fault, and an exit.
     - commit proof

Reads are switched off in ``lines`` because the read path only delays the
freeing of lines, and without it the task reaches a depth at which lines
drain. The byte-level checks of ``writes`` cost far more per step, so that task
runs shallower and the line-level checks are its backstop.

Rules the gate takes as given
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The gate proofs take ``lock_active``, ``gate_discard``, ``epoch_commit`` and
``cfg_load`` as inputs under the rules in the left column. The ``commit`` task
asserts the rule in the right column on the outputs of ``cpo_seq`` and
``cpo_ckpt``. A core counts as held drained from a cycle in which it shows
``drain_ack`` while its drain request is high, for as long as that request
stays high, and as held flushed once it has also shown ``flush_ack`` to a
flush request in that time. N is IMAGE_WORDS.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Assumption in the gate proofs
     - Assertion in ``commit``
   * - All four are low while ``rst_n`` is low.
     - All four are low in the two cycles after every cycle in which
       ``rst_n`` is low.
   * - ``epoch_commit`` comes only in lock mode outside discard state, with no
       write in progress and every B handed over.
     - ``epoch_commit`` comes only with ``lock_active`` high, ``gate_discard``
       low and the primary held drained up to the cycle before.
   * - ``lock_active`` rises only with the pair idle and outside discard
       state.
     - When ``lock_active`` rises, ``gate_discard`` is low and both cores are
       held drained and flushed up to the cycle before.
   * - ``lock_active`` falls only in discard state, or with the open epoch
       empty and no write in progress.
     - When ``lock_active`` falls, ``gate_discard`` is high, or an
       ``epoch_commit`` came while the primary was held drained and it has
       stayed held since.
   * - ``gate_discard`` rises only in lock mode.
     - The same.
   * - ``gate_discard`` falls only with the pair idle, at least 16 cycles
       after it rose.
     - When ``gate_discard`` falls, both cores are held drained and flushed.
       It has been high for at least N + 5 cycles if a rollback raised it and
       no fault came meanwhile, and for at least 5 cycles otherwise.
   * - ``cfg_load`` comes only outside lock mode.
     - The same.

In the first cycle of a reset the sequencer's flops still hold their old
values, because reset is synchronous, so that cycle is left out of the first
rule. The gate is in reset in the same cycle.

Two links of the chain stay outside the proofs. First, a held drain and the
gate's idle pair side are connected through the core contract (a drained core
issues no new request and has every write answered), the queues and register
slices of ``cpo_rep`` and ``cpo_axi_mux``, which no proof covers. Second, the 16-cycle
minimum of a discard is shown only after a rollback at the specified image
sizes (N of 64 or more). After a fault the discard ends with the fault
clear's drain, flush and state writes, which the proof bounds by 5 cycles
only, because the transfer unit is a free input there. A discard rises at
step 2 at the earliest, so no gate task up to depth 18 reaches the end of a
discard. The 16-cycle rule therefore changes none of their results, and in
return they show nothing about the gate after a discard ends. A run of
``lines`` with the rule at 6 cycles passed to step 14 and was stopped after
7 minutes in step 15.

Depths and what they leave out
------------------------------

A bounded proof covers every trace of up to its depth in cycles, counted from
the reset cycle. The cover tasks give the first step at which each scenario
appears, in the environment of ``lines`` (``cover_lines``) or of ``reads``
(``cover_reads``):

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Scenario
     - First step
   * - a pass-through AW
     - 2
   * - a discard of open lines
     - 3
   * - a commit of an open epoch
     - 7
   * - a read answered with a gated byte of A (``cover_reads``)
     - 10
   * - the AW of a committed line
     - 11
   * - its W beat for A
     - 12
   * - its B
     - 13
   * - the gate empty again after the drain
     - 15

Each CI depth therefore leaves out the following:

* ``lines`` at depth 16 (steps 0 to 15) reaches every scenario of
  ``cover_lines``, up to the gate empty again after one committed line has
  drained, but not a second line to drain after that.
* ``writes`` at depth 7 reaches pass-through writes and discards of open lines,
  but not a commit. Its byte-level checks on committed writes are therefore
  not proved in CI, and ``lines`` stands in for them at line level.
  ``writes_deep`` at depth 13 would reach the W beat for A of a committed line,
  but it has not been run.
* ``reads`` at depth 9 reaches no read answered with a gated byte, which first
  appears at step 10. The forwarding of the youngest bytes is therefore not
  proved in CI, only the response bookkeeping of reads. ``reads_deep`` at
  depth 11 reaches one such read, but not a read that meets a line being
  freed or a second forwarded version.
* No gate task reaches a second epoch that commits after a discard of 16
  cycles, or a line freed and allocated again.

Raising ``writes`` and ``reads`` to depth 14, where a commit, the drain of its
line and the line's B all fit, does not fit the 600 s limit of a CI task.
Two runs of ``writes`` at depth 14 on this host were stopped in step 8, one
with reads (step 8 reached after 273 s) and one without (after 194 s). Each
step took about three times as long as the one before, so step 13 would need
hours. Splitting the byte checks into separate tasks does not help, because
they share the whole model. In CI the byte-level checks on committed writes
and the forwarding of gated bytes therefore remain unproved, and ``lines``
stands in for them at line level.

``commit`` is a full proof and has no depth. For the word check the cover
task ``cover_commit`` gives the first step of each scenario, on the current
RTL where it got that far and otherwise on the RTL before the restore fix:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Scenario
     - First step
   * - the end of a discard after a fault and its clear
     - 17 (16 before the fix)
   * - the end of a discard after a rollback
     - 18
   * - a commit
     - 19
   * - a commit with IMAGE_WORDS = 4
     - 22
   * - an exit (``lock_active`` falls outside discard state)
     - 23 (before the fix)
   * - a second commit in one run
     - not reached by step 25 (before the fix)

The compare takes one word a cycle, so a commit of N words first appears at
step 18 + N. The word check is split by image size so that each task reaches
the first commit of its sizes within 600 s. ``commit_words`` (1 to 3 words)
runs to depth 22, steps 0 to 21, and ``commit_words_4`` to depth 23, steps 0
to 22. Neither reaches a second checkpoint. ``commit_words_deep`` runs every
size to depth 26, which still ends before a second commit (not reached by
step 25).

The sequencer tasks are full proofs and have no depth. ``offline`` is a
4-induction, like ``phase_time``, and reuses that task's invariants. The bound
of 2^kd + 2^kf + 3 is tight for its invariants: with 2^kd + 2^kf + 2 the
induction step fails.

Results
-------

The CI set was last run with ``make formal FORMAL_JOBS=2`` on a host with 8
hardware threads that other builds loaded at the same time (a load average
between 7 and 17 during the run), on the RTL in which a fault stops a
rollback's restore. Every task passed. The wall-clock and CPU time of each
task are below, and the whole target took 11 minutes. A task's CPU time is
roughly what it would take on an idle host. With the default of 4 tasks at a
time the target is bounded by ``commit_words`` and ``lines``. The gate's RTL
was not changed by the restore fix, so its tasks give the same results on the
RTL before it.

The CI set was run again by ``.ci/run`` in a fresh clone on 8 cores, on the RTL that also
takes the boot addresses when an exit or a fault clear starts and returns the checkpoint unit
to idle after a fault. Every task passed again: ``commit_words`` in 314 s, ``lines`` in
254 s, ``commit_words_4`` in 159 s, ``reads`` in 89 s, ``writes`` in 68 s, ``commit`` in
47 s, ``reset`` in 40 s, ``phase_count`` in 37 s and ``phase_time`` in 2 s.

After the offline handshake was added to the sequencer, its tasks and those of
``commit.sby``, which also run ``cpo_seq``, were run again with ``make formal
FORMAL_JOBS=3`` restricted to them, on a shared host. All six passed:
``commit_words`` in 148 s, ``commit_words_4`` in 109 s, ``commit`` in 27 s,
``phase_count`` in 27 s, ``phase_time`` in 1 s and ``offline`` in 1 s. The
commit proof leaves the new inputs of ``cpo_seq`` unconnected, so it passed with
the offline requests free. The gate's tasks were not run again, because no
unit they read changed.

The whole CI set was last run by ``.ci/run`` in a fresh clone on 8 cores, on the
present RTL. Every task passed: ``commit_words`` in 80 s, ``lines`` in 64 s,
``commit_words_4`` in 60 s, ``reads`` in 27 s, ``phase_count`` in 27 s,
``writes`` in 23 s, ``commit`` in 20 s, ``reset`` in 12 s, and ``phase_time`` and
``offline`` in 1 s each. The table below keeps the times of the earlier run
with CPU times.

The word tasks are the ones closest to their limit. Under a load average near
50, in an earlier run, ``commit_words`` took 525 s at depth 21 with all four
image sizes in one task, and ``lines`` took 480 s.

.. list-table::
   :header-rows: 1
   :widths: 16 18 24 12 12 18

   * - Task
     - Engine
     - Depth
     - Wall time
     - CPU time
     - Result
   * - ``lines``
     - smtbmc Bitwuzla
     - 16
     - 250 s
     - 195 s
     - pass to the depth
   * - ``commit_words_4``
     - smtbmc Yices
     - 23
     - 190 s
     - 134 s
     - pass to the depth
   * - ``commit_words``
     - smtbmc Yices
     - 22
     - 345 s
     - 221 s
     - pass to the depth
   * - ``writes``
     - smtbmc Bitwuzla
     - 7
     - 74 s
     - 48 s
     - pass to the depth
   * - ``reads``
     - smtbmc Bitwuzla
     - 9
     - 91 s
     - 62 s
     - pass to the depth
   * - ``commit``
     - abc pdr
     - full proof
     - 94 s
     - 46 s
     - pass
   * - ``phase_count``
     - abc pdr
     - full proof, retry limit 0 to 3
     - 140 s
     - 100 s
     - pass
   * - ``reset``
     - smtbmc Bitwuzla
     - 6
     - 59 s
     - 33 s
     - pass to the depth
   * - ``phase_time``
     - smtbmc Yices
     - full proof (4-induction)
     - 1 s
     - 1 s
     - pass
   * - ``offline``
     - smtbmc Yices
     - full proof (4-induction)
     - 1 s
     - not recorded
     - pass

On the RTL before the restore fix, the word check passed to depth 21 in
476 s with all four image sizes in one task (the split tasks were not run
there), and ``commit`` failed. A run of ``commit`` found the counterexample of
case 2 at step 38 after 59 s of CPU time. A later run in the form above timed
out after 602 s (118 s of CPU time) without an answer, which also counts as
failed.

The word check was also run on a copy of the RTL in which the compare looks
at the low 32 bits of each word only. The word check, as one task at depth
21, failed at step 19.

``make formal-deep`` was run task by task, with two tasks at a time, on the
same host but with less load, and on the RTL before the restore fix. The
sequencer changed with that fix, so ``phase_count_deep`` has not been run on
the current RTL. The run time of PDR varies from run to run: an earlier run
of ``phase_count_deep`` took 914 s. ``cover_commit`` and
``commit_words_deep`` ran on the current RTL, beside other proofs, and
``cover_commit`` was stopped in step 22.

.. list-table::
   :header-rows: 1
   :widths: 16 18 18 12 12 24

   * - Task
     - Engine
     - Depth
     - Wall time
     - CPU time
     - Result
   * - ``phase_count_deep``
     - abc pdr
     - full proof, retry limit 0 to 7
     - 278 s
     - 167 s
     - pass
   * - ``cover_lines``
     - smtbmc Bitwuzla
     - 16
     - 562 s
     - 406 s
     - pass, all seven covers reached
   * - ``cover_reads``
     - smtbmc Bitwuzla
     - 12
     - 855 s (stopped)
     - not recorded
     - cover reached at step 10 after 344 s, then the run was stopped, so it
       counts as failed
   * - ``lines_deep``
     - smtbmc Bitwuzla
     - 18
     - 919 s
     - 599 s
     - pass to the depth
   * - ``reads_deep``
     - smtbmc Bitwuzla
     - 11
     - 2050 s
     - 1938 s
     - pass to the depth
   * - ``writes_deep``
     - smtbmc Bitwuzla
     - 13
     - not run
     - not run
     - not run
   * - ``cover_commit``
     - smtbmc Yices
     - 30
     - 600 s (stopped)
     - not recorded
     - four of six covers reached by step 22, the exit and a second commit
       not by then, so it counts as failed
   * - ``commit_words_deep``
     - smtbmc Yices
     - 26
     - 1584 s
     - 1312 s
     - pass to the depth, which reaches a commit of every image size but no
       second checkpoint

Taken together, ``phase_time`` and ``phase_count_deep`` show that every mode
request ends in its target mode or in fault mode within 108 x (2^8 + 4) cycles
at the smallest timeouts, and within 108 x (2^k + 4) cycles for the largest
timeout field k in general.

Counterexamples
---------------

Each case gives the stimulus, the expected result and the result seen.

1. Ready outputs high in cycle 0 (``reset``, fixed)

   Stimulus: ``rst_n`` low for one cycle, then high, with the control inputs
   low.

   Expected: every ready output is low in cycle 0 and high in cycle 1
   (interface specification, section Reset).

   Seen: ``s_axi_awready``, ``s_axi_wready``, ``s_axi_arready``,
   ``m_axi_bready`` and ``m_axi_rready`` are high in cycle 0. The register
   slices and the gate's B path drive their readies as ``rst_n`` and a flop
   term, so they follow ``rst_n`` in the same cycle instead of opening from a
   flop that reset clears.

   Fix: every unit now opens its ports from a flop that reset clears, and
   the task passes.

2. A rollback released without its restore (``commit``, on the RTL before the
   restore fix)

   Stimulus: IMAGE_WORDS = 3. A comparator mismatch starts a rollback, and a
   fault comes in the cycle its restore is requested, while a core holds its
   state port not ready. The fault clear follows and the pair returns to
   split mode. A new entry reaches lock, a second comparator mismatch starts
   another rollback, and the state ports become ready.

   Expected: the second rollback writes all three image words into both cores
   before its release, so ``gate_discard`` stays high for at least N + 5 = 8
   cycles.

   Seen: the checkpoint unit is still in the first restore, which the fault
   did not stop. That restore ends while the sequencer waits in
   ``CPO_PH_RB_RESTORE``, and its ``ckpt_restore_done`` releases the second
   rollback 7 cycles after ``gate_discard`` rose, with none of its own words
   written. The assertion fails at step 38.

   Fix: a fault now stops the restore, and ``commit`` passes on that RTL.

What is not proved
------------------

* The gate proofs are bounded, to the depths in the tables. Nothing about the
  gate is proved at LINES = 256.
* ``lines`` leaves out reads, so a line held by a forwarding read is covered
  only by ``writes`` and ``reads``, at their smaller depths.
* Only the chosen bytes are watched in a run. They are free, so the proof
  covers every choice, but the byte-level checks look at those bytes alone.
* The gate proofs take ``epoch_commit``, ``lock_active`` and ``gate_discard``
  as free inputs under their rules. ``commit`` proves those rules on the
  sequencer and checkpoint unit, except for the two links named under Rules
  the gate takes as given.
* The word check is bounded. In CI it covers the first checkpoint of a run
  and no second one (see Depths). ABC's PDR did not prove it within 600 s,
  even with each state word reduced to one replicated bit, so no unbounded
  proof of it exists.
* The commit proof takes the comparator's ``cmp_mismatch`` as a free input.
  That the comparator flags every divergence is shown only by the top-level
  tests.
* The commit proof leaves out ``cpo_align`` and the delay lines. The transfer
  unit's state writes, the entry verify and the restore's data are not
  checked, only the compare that decides a commit.
* The gate's timing targets (throughput, B and AR latency, the side-slot hold
  of skew + 4 cycles), the watermark and open-limit checkpoint requests, the
  protocol-error pulses and device-read issue rules beyond ordering are not
  checked here. The gate's own testbench covers them.
* ``writes_deep`` has not been run, so the byte-level checks on committed
  writes are not proved at any depth.
* The sequencer proofs take the other units' handshakes as free inputs. They
  show bounded progress and say nothing about the values the sequencer drives
  on its other outputs. In CI the phase count is proved for retry limits up to
  3 only.

Simulation versions
-------------------

Each property also has a concurrent SVA version in ``formal/sva/``, written as
a checker module with a ``bind`` statement, in the same way as the unit
checkers under ``dv/sva/``.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - File
     - Binds to
     - Checks
   * - ``cpo_seq_props_sva.sv``
     - cpo_seq
     - the phase time (outside the steady phases) and the phase count of each
       request, and the checks of ``offline`` with the bound taken from the
       written TIMEOUT copy at acceptance
   * - ``cpo_gate_props_sva.sv``
     - cpo_gate
     - committed lines only, no write taken after an exit before the drain,
       every committed line once, the youngest committed byte last, reads of
       the youngest bytes
   * - ``cpo_gate_reset_sva.sv``
     - cpo_gate
     - the checks of the ``reset`` task
   * - ``cpo_commit_props_sva.sv``
     - cpo_pair
     - the checks of ``commit`` and ``commit_words``, with every image word
       kept rather than one watched word

In simulation the watched byte is the first byte that the gate takes in lock
mode, and values are compared as written rather than by sequence number.
``formal/sva/sva.f`` lists the sequencer, gate and commit checkers, and
``formal/sva/sva_reset.f`` adds the reset checker.

``make formal-sva`` runs, in the simulator, a few gate tests with
``formal/sva/sva.f`` added to the gate's own testbench, a few top-level tests
with it added next to ``dv/sva/sva.f``, and the reset tests of both with
``formal/sva/sva_reset.f``. Known failures with the reset checker would be
listed in ``formal/sva/known_issues.txt``, which is empty. The results of one
run on the current RTL, measured with ``make formal-sva JOBS=2``:

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Group
     - Tests
     - Result
   * - gate unit, ``sva.f``
     - ``commit_discard_8``, ``queued_epochs_8``, ``forward_versions_8``,
       ``discard_state_8``, ``post_exit_drain_8``, ``device_write_order_8``,
       and ``random_8`` and ``random_256`` at seeds 1 to 3
     - 12 runs pass
   * - top level, ``sva.f``
     - ``lock_entry_exit``, ``mode_queue``, ``rollback_recover``,
       ``drain_timeout``, ``retry_limit_7``, ``device_replay``,
       ``ckpt_compare_mismatch``, ``fault_retry_limit``,
       ``fault_restore_clear``
     - 9 runs pass
   * - gate unit, ``sva_reset.f``
     - ``reset_traffic_8``, ``reset_traffic_256``
     - 2 runs pass
   * - top level, ``sva_reset.f``
     - ``reset_regs``, ``reset_traffic``
     - 2 runs pass

After the offline handshake was added, ``make formal-sva JOBS=3`` was run with
the eight offline tests (``offline_each_core``, ``offline_dirty_device``,
``offline_mode_window``, ``offline_pair_fault``, ``offline_deny_modes``,
``offline_deny_timeout``, ``offline_reset``, ``offline_status``) added to the
top-level list on the command line. All 33 runs passed (12, 17, 2 and 2).

On the RTL before the restore fix, with the first six top-level tests only,
all 22 runs passed as well. ``fault_restore_clear`` fails there on its own
checks, and the commit checker does not fire in it, because the test ends
before a second rollback could use the stale ``ckpt_restore_done`` of case 2.

Two planted faults were run, each on a copy of the RTL. In the first the
drain reads open lines (the drain's ``commit_ptr`` tied to the tail pointer).
In the simulator ``a_line_after_commit`` fired in ``commit_discard_8``, and
``lines`` (at depth 10) failed at step 7 on the same assertion in its formal
form. In the second the checkpoint compare treats every pair of words as
equal. In the simulator ``a_commit_words_equal`` fired in
``ckpt_compare_mismatch``, and the test failed on its own check as well.

Logic BIST controller
---------------------

The proofs of the logic BIST controller drive ``cpo_bist_top`` whole through
its ports from ``formal/cpo_bist_formal.sv``. Software, Chirripo-DCLS and the
fabric are free inputs under the rules below, and a start is an APB write of
CTRL.START like any other. The tasks are in ``formal/bist.sby``, and you run
them with ``make formal-bist``, which starts every task of
``formal/tasks_bist.txt`` through ``formal/run_formal.py`` and fails on any
result but a clean pass. ``FORMAL_BIST_JOBS`` (default 2) sets how many tasks
run at once, ``FORMAL_BIST_WORK`` the work folder (default
``build/formal-bist/``), and ``FORMAL_ONLY`` a comma-separated list of task
names. Each task has a time limit of 240 s.

Environment
~~~~~~~~~~~

Reset is applied in the first cycle only. The environment follows these
rules, taken from the logic BIST controller interface specification and the
APB and AXI protocols:

* An APB transfer has a setup phase followed by an access phase, with
  address, direction, data and strobes held until PREADY. No access phase
  comes without its setup. Addresses and data are otherwise free, so every
  setting in its range, refused writes, aborts and starts at any time are
  covered.
* For each core, ``offline_ack`` and ``offline_deny`` are never high
  together, low in the first two cycles, rise only in the cycle after the
  request was seen high and fall only in the cycle after it was seen low.
* ``m_axi_arready`` is free. ``m_axi_rvalid`` comes only while a beat of an
  accepted burst is owed, with free RRESP (errors included), RID and RLAST.

``core_scan_out`` and ``m_axi_rdata`` are tied to zero, because none of the
properties depends on data values. The stimulus, the MISR and the stream
buffer still run, and the results that depend on data are still reached
through free settings. With zero scan-out every unmasked chain fails the chain
check, so a passing chain test needs every chain masked, and the signature
matches only when EXPECT is 0. What this leaves out is any trace in which a
chain fails and another passes in one test, which the control logic does not
distinguish.

The progress task adds the following limits:

* Chirripo-DCLS answers a request, and releases its answer after the request
  falls, within A = 4 cycles (``ANSWER_MAX``).
* The fabric accepts an AR within R = 4 cycles (``READ_MAX``), and while beats
  are owed it never goes R cycles without returning one.
* LENGTH is 16, PATTERNS 1 or 2, DIVIDER 1 or 2, SETTLE 2 or 3, INIT 0 to 2,
  and a start is written only with TIMEOUT.FETCH at 8 (2^8 cycles). PULSES,
  MODE, CHAIN_FIRST, CORE, the masks and TIMEOUT.OFFLINE are free in their
  ranges.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Task
     - Property, for every core
     - Engine
   * - ``handshake``
     - ``offline_req`` falls only after ``offline_ack`` or ``offline_deny``
       has been high during the request, and rises only when both were low
       in the cycle before.
     - ABC PDR, unbounded
   * - ``exit_reset``
     - When ``offline_req`` falls after the core was in test mode, a run of
       exactly 32 cycles with ``core_reset`` high, ``core_clk_en`` high and
       ``core_test_mode`` and ``core_scan_en`` low has ended since the last
       cycle of test mode, and ``core_reset`` is low. ``core_reset`` is never
       high outside such a run, and never for more than 32 cycles in a row.
     - ABC PDR, unbounded
   * - ``clamp``
     - Unless the core is under test (``offline_req`` and ``offline_ack``
       both high), it sees ``core_test_mode`` 0, ``core_scan_en`` 0,
       ``core_clk_en`` 1, ``core_scan_in`` 0 and ``core_reset`` 0, from the
       cycle after the reset edge on. ``core_clk_en`` is low only with
       ``core_test_mode`` high.
     - ABC PDR, unbounded
   * - ``progress``
     - While STATUS.BUSY is high, the count of busy cycles of the test never
       exceeds the bound B below, computed from the settings the test took.
     - smtbmc Bitwuzla, k-induction with k = 3, unbounded
   * - ``cover_release``
     - Cover: for each core, a release after test mode, a release of an ack
       without test mode, and a release after a deny.
     - smtbmc Bitwuzla, cover to depth 100

The bound is the sum of the longest time of every step of a test, with
P = 2, D = DIVIDER, S = SETTLE, N = PULSES, L = LENGTH, I = INIT in
deterministic mode and 0 otherwise, and T = TIMEOUT.FETCH:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Part of the test
     - Cycles
   * - start to request, answer, ENTER and settle
     - A + 3 + S
   * - chain test and its check, when it runs
     - (2L + P) x D + 3
   * - each pattern, load and capture
     - (I + L + P) x D + 2S + N, plus (I + L + P) x (2^T + 4) in
       deterministic mode
   * - unload, compare and exit
     - (L + P) x D + 34
   * - release, answer falling, outstanding reads and the end
     - A + 3 + 33R

B = 2A + 40 + S + chain test + PATTERNS x pattern + (L + P) x D + 33R. At
the largest settings of the task (deterministic mode, chain test first,
PATTERNS 2, DIVIDER 2, SETTLE 3, PULSES 2, INIT 2) B is 10,786 cycles, and in
PRPG mode with the chain test 378 cycles.

Two terms are loose on purpose. A step that waits for pattern data is bounded
by the fetch timeout, because the step's wait either ends or the timeout ends
the test, so each load step is charged 2^T + 4 cycles of wait. The reads still
owed when the test leaves its core are charged R cycles for each of the 32
beats that the stream buffer can have in flight, plus one AR. A bound that
charges the stream waits to R instead of the timeout is not proved.

The bound is shown with a ranking function: the harness computes the cycles
left in the test from the sequencer step, the waveform unit's phase, part,
step and pattern counters, the wait timer, the handshake and the reads in
flight, and the task proves that the busy count plus this value never exceeds
B. The helper invariants that make it inductive (settings in range, the
units' copies of the settings, the sequencer step against the waveform phase
and the request, the positions of the waveform counters, and the beat counts
of the fetch unit, and the sequencer's held fetch timeout against the wait
timer) are asserted in the same task, so they are proved with it.
``exit_reset`` has two helper invariants of the same kind, tying the reset run
to the waveform unit's exit count.

Results
~~~~~~~

Run with ``make formal-bist`` (2 tasks at a time) in ``.ci/run`` from a fresh
clone on a host with 8 hardware threads, on the current RTL. Wall and CPU times
are those that the prover reports for each task.

.. list-table::
   :header-rows: 1
   :widths: 18 26 16 14 26

   * - Task
     - Engine
     - Wall time
     - CPU time
     - Result
   * - ``progress``
     - smtbmc Bitwuzla, k = 3
     - 38 s
     - 39 s
     - pass, unbounded
   * - ``exit_reset``
     - ABC PDR
     - 16 s
     - 17 s
     - pass, unbounded
   * - ``cover_release``
     - smtbmc Bitwuzla
     - 25 s
     - 28 s
     - every cover reached, the release after test mode first at step 43
   * - ``clamp``
     - ABC PDR
     - 5 s
     - 6 s
     - pass, unbounded
   * - ``handshake``
     - ABC PDR
     - 3 s
     - 3 s
     - pass, unbounded

No property failed on the RTL. ABC PDR did not prove ``progress`` in time:
without the ranking function, and with it but without the helper invariants,
it reached frame 100 or so and ran out of its 240 s, and with the helper
invariants it had not finished after 110 s, when the k-induction run had
already passed. That task therefore uses k-induction.

Four planted faults were run, each on a copy of the RTL, and each made its
task fail: the exit reset cut to 31 cycles (``exit_reset``, at step 14), the
clock enable of the cores not under test taken from the waveform unit
(``clamp``, step 11), an abort in OFFLINE that drops the request before the
answer (``handshake``, step 6), and a sequencer that never leaves ONLINE in
deterministic mode (``progress``, induction fails).

What is not proved
~~~~~~~~~~~~~~~~~~

* Reset comes in the first cycle only. A reset in mid-test is not covered.
* The progress bound holds only at the small settings above. For other
  settings the formula is given, and it is checked in the simulator only.
* The wait for pattern data is bounded through the fetch timeout, not
  through the fabric's latency.
* The cover task does not reach a complete test with patterns within its
  depth, only releases after an abort, an ack without test mode and a deny.
* Data values (stimulus, signature, failing-chain record, stream contents)
  are not checked here. The block's testbench checks them.

Simulation version
~~~~~~~~~~~~~~~~~~

``formal/sva/cpo_bist_props_sva.sv`` holds the same properties as concurrent
SVA, in a checker bound to ``cpo_bist_top``. Its progress check computes B
from the settings in force, with A and R taken as the longest answer and read
latency seen so far in the run, so it holds for any settings.
``make formal-bist-sva`` runs a set of the block's tests in the simulator with
the checker added to the block's own bound checkers, in a build folder of its
own. On the current RTL all 17 tests of ``FORMAL_BIST_SVA_TESTS`` passed. With
B lowered by 400 cycles in a copy of the checker, ``a_busy_bound`` fired in
``prpg_basic``.
