Design review
=============

Each row is a case that broke the architecture as first planned, with the fix
now in the design and the test that would have failed before it. Tests named
``gate.<name>`` are in the gated write buffer's unit testbench (``dv/unit/gate``)
and run at LINES = 256 and LINES = 8.

.. list-table::
   :header-rows: 1
   :widths: 4 34 9 29 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - ID 1 writes X = a into line 5 and gets B, ID 2 writes X = b into line 6
       and gets B, then ID 1 writes X = c, which merges into line 5 as ID 1's
       youngest line. A forwarded read returns b and memory ends at b.
     - critical
     - A write merges only into the youngest line of all, and only while it is
       open.
     - ``gate.merge_youngest``, ``forward_versions`` (this sequence at the top
       level), and the formal task ``reads_deep`` (depth 11, outside CI).
   * - 2
     - X = 1 under ID 1, B from the gate, then X = 2 under ID 2. The fabric
       completes ID 2 first and X ends at 1. A device DATA and GO pair can
       arrive GO first.
     - critical
     - Every normal line of a pair drains under fabric ID 0. A device line
       issues only after every older line has its B, and nothing younger until
       its own B.
     - ``gate.cross_id_order`` (fabric reorders IDs, final memory checked),
       ``gate.device_write_order``, and ``cross_id_order`` at the top level
       (DATA and GO writes counted in order).
   * - 3
     - A device read is in flight when an interval checkpoint starts. Its R is
       logged in the closing epoch and freed at commit, so a rollback in the
       next epoch reads the device twice, or the load retires while drained and
       tears the image.
     - critical
     - A drained core in lock mode keeps its waiting device load un-retired
       until ``drain_req`` falls. The log keeps that read as the first entry of
       the new epoch.
     - ``device_checkpoint`` (device reads held across checkpoints, counted)
       and ``device_replay`` (divergence in a later epoch, device pops checked
       against committed loads by the reference model), and
       ``slow_device_ckpt`` (a slow device read across an interval
       checkpoint, then divergence, every pop counted), and
       ``device_compare_replay`` (the device latency swept until a device R
       reaches the fabric after both drain acks and before the commit, then
       divergence once the held load has retired, with the replayed value and
       the device pops checked).
   * - 4
     - A diverged checker issues an AR the primary never made and its flush
       never completes. The primary's last responses reach the checker after
       the rollback. Clearing the delay line after the restore costs 6 cycles
       over N + 64.
     - critical
     - During a rollback the checker is cut off the delay line and a responder
       answers its outstanding requests. The delay line clears at the flush
       request.
     - ``rollback_budget_64`` and ``rollback_budget_512`` (rollback time
       measured against N + 64), ``rollback_checker_only`` and
       ``rollback_primary_only``.
   * - 5
     - At skew 16 an interrupt reaches the checker 16 cycles after the
       primary. A state read in that window mismatches, and at retry limit 0
       the pair faults. The entry verify fails the same way.
     - major
     - Interrupt levels to both cores are frozen from the drain request until
       release.
     - ``irq_toggle_skew16`` (interrupts toggling during checkpoint compares
       and entry verifies at skew 16 and retry limit 0, no rollback).
   * - 6
     - Watermark 100 with two interleaved store streams: the open epoch holds
       192 lines and the store buffer cannot empty into the 64 free lines, so
       ``drain_ack`` never rises.
     - critical
     - A drain discards un-retired work. The open limit is 176 lines with an
       80-line reserve, and an assertion checks the sum.
     - ``gate.watermark``, ``gate.open_limit`` (trigger points and full
       stall), ``watermark_25`` and ``watermark_100`` (two store streams at
       the maximum rate), ``full_gate_device_read``.
   * - 7
     - A store is open, a device read is held, and a younger normal miss waits
       behind it, so the drain hangs. Let past under the same ID, its R returns
       before the device data.
     - critical
     - The held device read waits in a side slot that normal reads pass.
       Responses the gate or log makes itself wait behind older reads of the
       same ID.
     - ``gate.device_read_order`` with per-ID R order checked on every test.
   * - 8
     - A device write sits in the epoch that the exit commits, behind many
       lines. The released primary reads the device status and reaches the
       device first.
     - major
     - After an exit every access still goes through the gate until it is
       empty, and device reads wait for empty.
     - ``gate.post_exit_drain``, ``doorbell_status`` (in lock and across an
       exit, order checked at the device model).
   * - 9
     - An entry queued behind an exit waits for the gate to empty, about 976
       cycles over 2N + 64.
     - major
     - An entry does not wait. Its open epoch queues behind the committed
       lines.
     - ``gate.post_exit_drain`` (re-entry while draining) and
       ``exit_then_entry`` (entry overhead measured with 223 to 231 lines still
       held, for N = 64, 256 and 512).
   * - 10
     - Single-beat stores that never merge need a line read every cycle, and a
       load matching k versions stalls the drain for k cycles.
     - major
     - Two banks by line index bit 0. The drain has priority and forwarding
       reads the other bank.
     - ``gate.stream_forward`` (release rate measured at one beat a cycle) and
       ``stream_forward`` at the top level.
   * - 11
     - The self-test masks all of ``mismatch`` in its cycle, so a real
       difference on a ready bit or an ack in that cycle is lost.
     - major
     - Per-lane flags in stage 2. The self-test uses a lane idle on both sides
       and masks that lane alone.
     - ``selftest_real_mismatch``.
   * - 12
     - A faulty device AR reaches the device before the comparator flags it,
       and the device state can't be rolled back.
     - critical
     - In lock mode a device read is held at least skew + 4 cycles after it is
       taken (the protocol model showed skew + 3 to be one cycle short). A
       rollback meanwhile answers it with zero data.
     - ``gate.device_read_hold``, ``gate.discard_state``,
       ``review_device_addr_flip`` (a flipped device address at skew 16 pops
       nothing and is recovered) and ``device_hold_skews`` (the hold from the
       primary's AR to the fabric port, measured at skew 1, 2 and 16).
   * - 13
     - In split mode a drained core keeps an issued device load un-retired, so
       an entry copies a state that is waiting on a read.
     - major
     - With the control word bit 0 clear the core completes and retires the
       load before raising ``drain_ack``.
     - ``review_entry_device_load`` (the load retires once, one pop).
   * - 14
     - After a rollback a checkpoint or a new interrupt level during replay
       changes the re-executed path, so logged reads go unused.
     - major
     - While replay entries remain, checkpoints and new interrupt levels are
       deferred.
     - ``review_exit_after_rollback`` (an exit whose checkpoint mismatches, an
       exit queued during a rollback, and an interrupt raised during it).
   * - 15
     - After an exit a new write from the released cores could pass the
       committed lines, and an exclusive could meet gated lines.
     - major
     - The gate takes no write until it is empty and every B is back. Reads are
       forwarded, device reads wait.
     - ``gate.post_exit_drain`` and ``review_post_exit_writes`` (the device
       read completes, exclusives meet the fabric's own monitor).
   * - 16
     - The fault-clear sequence did not say which PC each core restarts at.
     - minor
     - Both cores are flushed, both control words cleared, the primary starts
       at PBOOT and the checker at BOOT, released together in split mode.
     - ``review_fault_clear_contexts``.
   * - 17
     - A lock-mode epoch with a few stores and no further retirement never
       reaches a trigger, so its writes never leave.
     - major
     - An idle checkpoint runs when the open epoch holds a line and nothing has
       retired for 2^IDLE cycles.
     - ``review_wfi_idle``.
   * - 18
     - Port readies were formed from ``rst_n`` and, through the port
       multiplexer, from the payload offered in the same cycle, so one path ran
       from the replicator's slice through the mux and the gate and back.
     - major
     - Every unit opens its ports from a reset flop (ports accept from cycle
       1), the mux registers all five channels, and the gate decides a refusal
       from its registered beat.
     - ``reset_traffic``, ``reset_regs``, ``gate.reset_traffic``, the formal
       task ``reset``, and ``make synth`` (no failing path from ``rst_n`` or
       across a unit boundary).
   * - 19
     - The gate converted WATERMARK in the cycle of the entry's load pulse,
       while the register file's active copy still held the old value, so
       every entry used the previous setting.
     - major
     - The gate converts one cycle after the load.
     - ``watermark_25``, ``watermark_100`` and the gate testbench, which now
       changes the setting only after the load as the register file does.
   * - 20
     - An exit whose checkpoint commits while the primary's device read is
       held leaves the checker's copy of the read unanswered, so the checker's
       exit flush never completes.
     - major
     - The exit cuts the checker off the delay line and the responder answers
       its outstanding requests before the flush ends.
     - ``review_exit_device_hold``.
   * - 21
     - A W beat offered with its AW after a checkpoint release waited a cycle
       in the port multiplexer's order queue, so an epoch change cost a cycle
       at the primary's port.
     - major
     - A primary W beat bypasses the order queue while the queue is empty.
     - ``stream_skew1``, ``stream_skew16``, ``stream_forward``.

Logic BIST controller and the offline handshake
-----------------------------------------------

The plan of the logic BIST controller and of the offline handshake that it
needs in Chirripo-DCLS was reviewed in the same way. Rows B1 and B5 are covered
by the top-level tests of ``dv/tests/tests.txt`` and rows B2 to B6 by the tests of
the controller's own testbench (``dv/bist/tests.txt``, named ``bist.<name>``).

.. list-table::
   :header-rows: 1
   :widths: 4 34 9 29 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - Core 1 of a split pair goes offline after a drain alone. Its dirty L1D
       lines are lost at ``core_reset``, so memory keeps stale data, and a
       device read still outstanding returns after the isolation, where it
       blocks the pair's R path or reaches the freshly reset core.
     - critical
     - An accepted request drains and then flushes the core, and
       ``offline_ack`` rises only on ``flush_ack``. A drain or flush that
       reaches its timeout is answered by ``offline_deny``.
     - ``offline_dirty_device`` (dirty lines and a slow device read at the
       request, every dirty byte checked in memory after the ack, final memory
       against the reference model, the partner's reads timed through the
       isolation), ``offline_deny_timeout``.
   * - B2
     - The scan-in and scan-out pipeline flops move every cycle while the
       stimulus and the MISR move on the shift strobe. At divider 2 a good
       core's chain test reads 1100 for 0011, and in deterministic mode a
       stall skips a stimulus bit.
     - critical
     - Every scan-path register moves only on the strobe, and a load has
       LENGTH + P strobes with P = 2.
     - ``bist.prpg_div2``, ``bist.prpg_div16``, ``bist.det_div2``,
       ``bist.det_div16`` (signatures and chain tests against the reference
       model), ``bist.random_fabric`` (random stream stalls), and the strobe
       checks of ``cpo_bist_port_sva``, ``cpo_bist_stim_sva`` and
       ``cpo_bist_resp_sva``.
   * - B3
     - LENGTH 4,096 with one chain of 4,095 flops. A chain test that compares
       every chain with one phase of 0011 fails the short chain on a good core
       and raises the fault.
     - major
     - Each chain's output must be the inverse of its own output two steps
       earlier, which holds at any phase.
     - ``bist.unequal_chains`` (chains of many lengths down to 1 pass),
       ``bist.length_4096`` (chains of 4,095 and 1,000 flops),
       ``bist.broken_chain`` and ``bist.stuck_chain`` (first failing chain and
       count).
   * - B4
     - An abort with bursts outstanding at long latency, then an immediate
       deterministic test that takes the old beats as its stream or overflows
       the buffer. The same after a fetch timeout.
     - major
     - A test ends only when no burst is outstanding, and beats that arrive
       after the stream stopped are dropped.
     - ``bist.fetch_error``, ``bist.fetch_timeout`` and ``bist.abort_bursts``,
       each followed at once by a second test whose signature must match.
   * - B5
     - An offline drain runs for 500 cycles and a lock request for the pair is
       taken meanwhile, so the entry copies into the isolated core. A pair
       that faults while a core is offline releases that core from reset
       inside the faulted pair.
     - major
     - A core counts as offline from acceptance until ``offline_ack`` falls.
       Mode requests and fault clears are refused in that window, a
       same-cycle tie goes to the mode request, and in fault mode
       ``drain_req`` stays high at the release.
     - ``offline_mode_window`` (a MODE_REQ write in every cycle of the window
       and in the acceptance cycle, a FAULT_CLEAR in the window),
       ``offline_pair_fault`` (a write error in the post-exit drain while a
       core is offline, release, fault clear), and the sequencer proof's
       ``offline`` task.
   * - B6
     - Bursts of 16 beats, issued only when a 32-beat buffer has room for all
       of them, leave the stream dry on every burst at 256-cycle latency.
     - minor
     - Bursts of at most 8 beats into a 32-beat buffer.
     - ``bist.no_stall`` (no stall at divider 1 with a first beat 256 cycles
       after its address, then a beat a cycle).

Tests run without the fix
-------------------------

A test that names a review row should fail once the row's fix is taken out. For
every critical row whose fix is a few RTL lines, ``dv/faults/review_faults.tsv``
holds a deliberate test bug that takes the fix out of a copy of ``rtl/``. Rows of
the table with the same fault id are applied together, and the first of them
lists the tests to run. The product itself is never switched or changed.

``make review-faults`` runs every listed test once on its fault's copy, in the
simulator and with the bound assertion checkers, and ``make review-faults-bare``
runs the same tests without the checkers, so you can tell which failures come
from the testbench's own checks. Neither target is part of CI. A fault is shown
when at least one of its tests fails on the copy, and the runner fails if a fault
is not shown or a run could not finish. A wall-clock time-out is never counted as
a failure of the test.

.. list-table::
   :header-rows: 1
   :widths: 5 25 35 35

   * - Row
     - Fault in the copy
     - With the checkers
     - Without the checkers
   * - 1
     - The intake keeps the youngest line of the first ID and lets a write of
       that ID merge into it after another ID has allocated a younger line
       (three lines of ``cpo_gate_intake.v``).
     - ``gate.merge_youngest`` (both sizes) and ``forward_versions`` fail on
       ``a_youngest_is_last``.
     - All three fail on their own checks: ``gate.merge_youngest`` on the
       fabric's bytes ("byte 8: cc, expected aa") at 256 lines and on the
       trigger point at 8, ``forward_versions`` on the reference model's
       prediction of a drained line.
   * - 2
     - (a) Normal lines drain under their own ID instead of ID 0.
     - ``gate.cross_id_order`` (both sizes) fails on its own check ("drained
       AW id 1 ..., expected id 0"). ``cross_id_order`` fails on
       ``a_normal_line_id``.
     - All three fail on their own checks. ``cross_id_order`` fails on the
       reference model's prediction of a drained line.
   * - 2
     - (b) A device line issues without waiting for the B of every older line.
     - ``gate.device_write_order`` (both sizes), ``cross_id_order`` and
       ``doorbell_status`` fail on ``a_device_alone``.
     - ``gate.device_write_order`` (both sizes) and ``cross_id_order`` fail on
       their own checks. ``doorbell_status`` passes, because it checks a
       device read against older device writes, not two writes.
   * - 2
     - (c) Younger lines issue while a device line waits for its B.
     - ``gate.device_write_order`` (both sizes) fails on its own check ("line
       issued while a device line waits for its B"). ``cross_id_order`` and
       ``doorbell_status`` fail on ``a_nothing_passes_device_line``.
     - The same as (b): ``doorbell_status`` passes, the other three fail.
   * - 3
     - A commit frees every log entry, including the read that the drained
       cores still wait on (one line of ``cpo_log.v``).
     - ``slow_device_ckpt`` and ``device_compare_replay`` fail on
       ``a_commit_keeps_waiting``. ``device_checkpoint`` and
       ``device_replay`` pass.
     - ``device_compare_replay`` fails on its own checks. The replayed load
       gets the next FIFO value (0xd000000000000004 where the first read gave
       0xd000000000000003), and the device is popped 15 times for 14
       committed device loads. The other three pass.
   * - 4
     - The delay line starts recording at the end of the restore instead of
       at the flush request (two lines of ``cpo_seq.v``).
     - ``rollback_budget_64``, ``rollback_budget_512``,
       ``rollback_checker_only`` and ``rollback_primary_only`` fail on
       ``a_line_b_filled``.
     - All four fail, but not on the time budget. ``rollback_budget_64`` and
       ``rollback_budget_512`` find no opportunity for their next injected
       divergence, and the other two see no release after the rollback.
   * - 6
     - The open limit is 192 lines, as first planned, which leaves a reserve
       of 64 (``cpo_defs.vh``).
     - ``gate.watermark`` and ``gate.open_limit`` (both sizes) fail on their
       own check of the trigger point. ``watermark_100`` and
       ``full_gate_device_read`` fail on ``a_open_and_late_fit`` and
       ``a_limit_requests``. ``watermark_25`` passes.
     - The gate's tests fail as with the checkers. ``watermark_100`` fails on
       its own check that a checkpoint starts at the watermark, and
       ``full_gate_device_read`` on its check that a checkpoint comes while the
       gate is full. ``watermark_25`` passes.
   * - 7
     - A response that the gate makes itself no longer waits for older reads
       of the same ID (one line of ``cpo_gate_fwd.v``).
     - ``gate.device_read_order`` (both sizes) fails on its own per-ID order
       check ("read id 9 beat 0 RLAST 1, length 4").
     - The same as with the checkers.
   * - 12
     - A held device read waits skew + 3 cycles instead of skew + 4 (one line
       of ``cpo_gate_dev.v``).
     - ``gate.device_read_hold`` (both sizes), ``review_device_addr_flip``
       and ``device_hold_skews`` fail on ``a_hold_in_lock``.
       ``gate.discard_state`` passes.
     - ``device_hold_skews`` fails on its own check of the hold at the
       ports, skew + 10 cycles from the primary's port to the fabric ("a
       locked device read reached the fabric before skew + 10 cycles had
       passed"). The other four pass.
   * - B1
     - An offline request is acknowledged at the drain ack, with no flush step
       (one line of ``cpo_seq.v``).
     - ``offline_dirty_device`` fails on its own cycle check of the
       handshake ("an answer in the first cycle of the flush").
     - The same as with the checkers.

Row 4 is only partly covered by its fault. The responder that answers the
checker's outstanding requests is a unit of its own (``cpo_chk_responder``), so
taking it out is an architectural change, not a few lines, and no fault was
made for it. Row 7 is covered for the ordering of the gate's own responses only.
The side slot that lets normal reads pass a held device read is a module of its
own (``cpo_gate_dev``) and was not taken out. The core's side of rows 3 and 6 (a
drained core keeps its waiting device load un-retired, and a drain discards
un-retired work) lives in the core models of the testbench, not in the RTL, so
it has no fault either.

Every fault is shown with the checkers and without them. The results above come
from ``make review-faults`` and ``make review-faults-bare`` on the present RTL, seed
1, with row 1 run again with ``--only 1`` after its fault text was matched to the
formatted RTL. ``device_compare_replay`` also fails on its
copy at seeds 2 and 3, and both new tests pass on the design at seeds 1 to 3
(``device_compare_replay`` also at seed 4). The tests that pass on their copy
do so for these reasons:

* ``device_checkpoint`` and ``device_replay`` send each held device read to the
  fabric only after the checkpoint it forced has committed, so its R always
  lands in the new epoch and the kept entry is never needed.
  ``slow_device_ckpt`` does reach a commit with a device read at the fabric, but
  its 300-cycle device latency returns the R after the commit, not during the
  compare, which is the case that row 3 describes. ``device_compare_replay``
  reaches that case with 512 state words and a 120-cycle device latency.
* ``watermark_25`` accepts a checkpoint start up to 16 lines past its
  watermark, and 25 percent of 192 lines (48) is within 16 lines of 25 percent
  of 176 (44).
* ``gate.discard_state`` checks the answer to a read that a rollback overtook,
  not the length of the hold.
* ``gate.device_read_hold`` and ``review_device_addr_flip`` do not measure the
  hold, and only ``a_hold_in_lock`` sees a hold one cycle short. At the top
  level the flipped read is still stopped in time.
* ``device_hold_skews`` measures the hold at the ports, from the cycle the
  primary's port takes the AR to the first cycle of ARVALID at the fabric port.
  It reads skew + 10 cycles on the design and skew + 9 on the copy, at every
  skew, so both meet the specification's skew + 4. The specification counts
  the hold from the AR but gives no latency for the path from the core port to
  the fabric port, so the six cycles beyond skew + 4 seen at the ports can't
  be checked there, and a hold one cycle short goes unseen.
  A comparator flag comes at most skew + 3 cycles after the AR at the port, so
  the copy still stops a faulty read, which is also why
  ``review_device_addr_flip`` recovers on it.
* ``doorbell_status`` checks that a device read waits for older device writes,
  which faults 2b and 2c leave in place.
