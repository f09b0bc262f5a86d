Planted faults
==============

The planted-fault table ``dv/mutants/mutants.tsv`` holds thirty one-line faults in
the RTL. They are deliberate test bugs, used to measure whether the tests notice a
wrong line, and each one is only ever applied to a copy of ``rtl/``. The lines were
drawn once with ``shuf`` across the units by ``dv/mutants/draw_mutants.py``, fifteen
from control logic and fifteen from data paths, and each line got the first
operator of a fixed list that applies to it. A row gives the file, the drawn line,
the old and new text, and either the test that must fail on the copy or the
equivalence job that proves the copy equal to the unchanged design. Rows are never
edited apart from their test and waiver columns. A later draw only adds rows.

Running the table
-----------------

``make mutants`` runs the rows of the units listed in ``dv/mutants/enabled.txt``,
which is the part that runs in CI. A unit is listed once every row of it is
killed, proved equal or waived. To run every row, call the runner directly::

    python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv \
        --enabled dv/mutants/enabled.txt --all --work build/mutants-all --jobs 2 \
        --top-run "..." --gate-run "..."

with the two run commands that the Makefile passes (``MUTANT_TOP_RUN`` and
``MUTANT_GATE_RUN``). ``--only 10,12`` limits the run to a few rows.

The runner first runs every named test on the unchanged design, and a row whose
test fails there counts as a failure. It then copies ``rtl/``, replaces the drawn
line with the new text, and runs the test in the simulator or the eqy job. The
results are:

======================  ========================================================
Result                  Meaning
======================  ========================================================
``KILLED``              The test failed: a check, a bound assertion or the
                        testbench's cycle watchdog fired
``PROVED``              The eqy job proved every partition of the copy equal
``SURVIVED``            The test still passes. With a waiver the row passes.
``BUILD-ERROR``         The test never started. This is no kill.
``TIMEOUT``             The wall-clock limit was reached. This is no kill.
``NOT-PROVED``          The proof failed, was undecided or ran out of time
``LINE-GONE``           The drawn line can no longer be found
``BASELINE-FAILS``      The named test fails on the unchanged design
======================  ========================================================

Only ``KILLED``, ``PROVED`` and a waived ``SURVIVED`` pass. Each simulation gets a
compile cache of its own, which is deleted once the test has run.

Edits above a drawn line move it. The runner finds the commit in which the row
entered the table, maps the line through ``git diff`` from that commit to the
working copy, and reports each moved line as "line N followed to M". A line that
was itself rewritten is followed only to its one new copy. In a clone without
history, a moved line is taken only when exactly one copy is left in its file, and
otherwise the row fails. Following the nearest copy instead picked the wrong
statement for rows 1, 12 and 30, so the results of those rows before this change
don't hold.

Equivalence proofs
------------------

Rows 20 and 29 change the reset value of a register that is reloaded in the first
cycle after reset, before any cycle reads it. Each unit is proved equal to its copy
in a small wrapper (``dv/mutants/eqy/``) that drives the one input the proof
depends on from a register that resets low, as the sequencer does:

* Row 20, ``delay_line_reset.eqy``: the record request of ``cpo_delay_line`` comes
  from ``rep_record_reg`` in the sequencer. The skew selects are reloaded while the
  line is not recording, and the fill count masks the output in that cycle. The
  line is built one data bit wide, because the skew selects don't depend on the
  data.
* Row 29, ``rep_freeze_reset.eqy``: ``irq_freeze`` of ``cpo_rep`` comes from
  ``irq_freeze_reg`` in the sequencer. ``frozen_irq_reg`` is reloaded while the
  freeze is off. The units inside ``cpo_rep`` are the same in both copies, so they
  are cut out, with their inputs compared and their outputs shared. Only the outputs
  in the fan-out of ``frozen_irq_reg`` are compared, because the others are driven
  by the same logic in both copies.

Both jobs finish with the ``abc pdr`` engine, which gives an unbounded proof. To check that
the proofs depend on the wrapper, each job was also run by hand with the wrapper's
register reset high, and both then failed.

Rows 5 and 22 are proved on ``cpo_gate_fwd`` built with 8 lines:

* Row 5, ``m5.eqy``: ``job_ready_reg`` resets to ones. Reset also clears
  ``job_valid_reg``, allocation clears the ready bit again, and a ready bit only
  counts through ``own``, which needs the valid bit. The ready and valid bits and the
  owner match are left unmatched, so they sit in one partition and the proof can
  carry that rule forward from reset. Ten partitions need ``abc pdr`` after
  induction, the longest (``own_data``) about 4 minutes. As a check, the job was run
  by hand, before its data partitions were merged, on a copy that also sets the
  ready bit at allocation, and ``m_axi_rready`` and ``out_valid`` then failed.
* Row 22, ``m22.eqy``: the free-job default differs only while every job is busy.
  The read pipeline allocates a job only while ``job_free`` is high, which the bound
  assertion ``a_alloc_free`` checks in simulation, and the wrapper
  ``cpo_gate_fwd_env.v`` gates ``job_alloc`` with ``job_free`` in the same way. The
  proof holds under that rule only.

Both jobs merge the per-bit partitions of the job data, the byte valids and the
per-ID read counters, so ``m5.eqy`` has 392 partitions and ``m22.eqy`` has 1,338.
Run side by side, they took 3 min 49 s and 6 min 0 s. Without the merge,
``m22.eqy`` ran past the runner's 15-minute limit.

eqy compares a bit only where the unchanged copy is defined. Registers start
undefined, so each of these proofs covers every run from its first reset and says
nothing about the cycles before it.

Row 28 is not proved. With ``pass_reg`` reset low, ``cpo_gate`` spends the first
cycle after reset in buffered mode and then follows the unchanged copy. Every port
is closed in that cycle, so by inspection no valid, ready or response differs, but
the AW and W payload outputs select the drain's registers instead of the input
slices'. Neither
is reset, so after a reset in mid-traffic the payload seen while ``m_axi_awvalid``
and ``m_axi_wvalid`` are low differs between the copies. The copies are equal only
with the payload compared under its valid, which no job here does.

Waivers
-------

Row 13 changes the credit check of ``cpo_align`` from ``<`` to ``<=`` against the
limit of 8. Both cores hold ``st_ready`` high while drained and answer every state
read within 4 cycles, so reads in flight plus buffered words never exceed 6, and
the two checks never differ in the block. The unit alone would differ, so no
equivalence proof was made, and the row is waived.

Row 18 runs the owner loop of ``cpo_gate_fwd`` one pass past its four jobs. The
extra pass reads ``own[4]``, one bit past the vector. The simulator drops the write
to that bit and never reads it as true, so ``own_data`` and ``own_bytes`` are
unchanged and no simulation of the RTL can see the fault. Synthesis treats the bit
as undefined, so a netlist of the copy can differ. ``m18.eqy`` compares the two
copies and is expected to fail, but it was not run for this table. Neither
Verilator ``-Wall`` nor slang flags the index. The row is waived, and it is the
second and last waiver the table allows.

Results
-------

The last full run of ``make mutants`` (8 jobs, on the design after the
checker-responder and fault-counting changes) ran 27 rows of eleven units. Rows 7
and 16 are killed again now that ``reset_regs`` passes. 26 rows passed: 20 killed,
4 proved equal and 2 waived. Row 14 failed as ``LINE-GONE``: its drawn line, the
self-test fault in ``cpo_seq``, was rewritten when the sequencer began to count
faults in fault mode, and the statement now stands in three places, so the runner
refuses to pick one. Until the row is resolved, ``cpo_seq`` is out of
``dv/mutants/enabled.txt``, and its rows 1, 3, 6, 9, 12 and 14 do not run in CI.

Rows 19, 28 and 30 of ``cpo_gate`` were run with ``--all --only 19,28,30``. Rows 19
and 30 are killed and row 28 survives, so ``cpo_gate`` stays out of
``dv/mutants/enabled.txt``. Both waivers are used, so row 28 needs a new test or a
proof.

==  =====================  =======  ============  ===================================
ID  Unit                   Class    Result        Test or proof
==  =====================  =======  ============  ===================================
1   ``cpo_seq``            control  killed        ``rollback_recover``
2   ``cpo_gate_drain``     control  killed        ``cross_id_order_8`` (gate unit)
3   ``cpo_seq``            control  killed        ``lock_entry_exit``
4   ``cpo_ckpt``           control  killed        ``rollback_recover``
5   ``cpo_gate_fwd``       control  proved equal  ``m5.eqy``
6   ``cpo_seq``            control  killed        ``drain_timeout``
7   ``cpo_regs``           control  killed        ``reset_regs``
8   ``cpo_align``          control  killed        ``lock_entry_exit``
9   ``cpo_seq``            control  killed        ``lock_entry_exit``
10  ``cpo_ckpt``           control  killed        ``rollback_restore_words``
11  ``cpo_gate_drain``     control  killed        ``cross_id_order_8`` (gate unit)
12  ``cpo_seq``            control  killed        ``clear_pending_flush``
13  ``cpo_align``          control  waived        ``entry_exit_time_64``
14  ``cpo_seq``            control  line gone     ``selftest_stuck_lane``
15  ``cpo_align``          control  killed        ``lock_entry_exit``
16  ``cpo_regs``           data     killed        ``reset_regs``
17  ``cpo_chk_responder``  data     killed        ``rollback_recover``
18  ``cpo_gate_fwd``       data     waived        ``forward_versions_8`` (gate unit)
19  ``cpo_gate``           data     killed        ``refusals_8`` (gate unit)
20  ``cpo_delay_line``     data     proved equal  ``delay_line_reset.eqy``
21  ``cpo_ckpt``           data     killed        ``rollback_recover``
22  ``cpo_gate_fwd``       data     proved equal  ``m22.eqy``
23  ``cpo_delay_line``     data     killed        ``lock_skew2``
24  ``cpo_cmp``            data     killed        ``mismatch_lanes``
25  ``cpo_chk_responder``  data     killed        ``rollback_recover``
26  ``cpo_cmp``            data     killed        ``mismatch_lanes``
27  ``cpo_gate_read``      data     killed        ``device_read_order_8`` (gate unit)
28  ``cpo_gate``           data     survived      ``passthrough_8`` (gate unit)
29  ``cpo_rep``            data     proved equal  ``rep_freeze_reset.eqy``
30  ``cpo_gate``           data     killed        ``reset_traffic_8`` (gate unit)
==  =====================  =======  ============  ===================================

Rows 1, 10, 12 and 14 name tests that were added or chosen for them. Row 1 moved to
the rollback flush, which ``lock_entry_exit`` never reaches. ``rollback_restore_words``
checks that every rollback writes image words 0 to N-1 into both cores and counts
exactly one rollback per divergence. ``clear_pending_flush`` clears a fault while
the checker is still undrained with its flush unacknowledged, and checks that the
flush request stays up until the acknowledge. ``selftest_stuck_lane`` holds the
AW lane's stage-1 flags of the comparator at zero from the testbench and expects the
self-test fault.
