Planted faults
==============

The planted-fault table ``dv/mutants/mutants.tsv`` holds sixty one-line faults in
the RTL, thirty in the main block and thirty in the logic BIST controller. They are deliberate test bugs, used to measure whether the tests notice a
wrong line, and each one is only ever applied to a copy of ``rtl/``. The first
thirty lines were drawn once with ``shuf`` across the units by
``dv/mutants/draw_mutants.py``, fifteen from control logic and fifteen from data
paths, and each line got the first operator of a fixed list that applies to it. A row gives the file, the drawn line,
the old and new text, and either the test that must fail on the copy or the proof
that the copy is equal to the unchanged design. Rows are never edited apart from
their test and waiver columns. A row leaves the table only when its copy does not
build or its drawn line is gone, and it is then kept as a comment line that starts
with ``# left``, so its number is never used again. A later draw only adds rows.

A later draw keeps the table half control. It takes only lines whose text occurs
once in their file and are not already in the table, so that the runner can follow
each line through later edits. That rule came after the first draw, so the first
thirty rows come out again only from the script and the RTL of the commit that drew
them. You draw more rows with::

    python3 dv/mutants/draw_mutants.py --table dv/mutants/mutants.tsv --count 1

The table must be committed with its new rows before any of them is run.

Running the table
-----------------

``make mutants`` runs the rows of the units listed in ``dv/mutants/enabled.txt``,
which is the part that runs in CI. A unit is listed once every row of it is
killed, proved equal or waived, and every unit with a row is now listed. To run a
few rows, call the runner directly::

    python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv \
        --enabled dv/mutants/enabled.txt --all --only 10,12 \
        --work build/mutants-some --jobs 2 --top-run "..." --gate-run "..."

with the two run commands that the Makefile passes (``MUTANT_TOP_RUN`` and
``MUTANT_GATE_RUN``). ``--all`` also takes rows of units that are not listed.

The runner first runs every named test on the unchanged design, and a row whose
test fails there counts as a failure. It then copies ``rtl/``, replaces the drawn
line with the new text, and runs the test in the simulator, the eqy job
(``eqy:`` in the test column) or the miter script (``sby:``). The results are:

======================  ========================================================
Result                  Meaning
======================  ========================================================
``KILLED``              The test failed: a check, a bound assertion or the
                        testbench's cycle watchdog fired
``PROVED``              The eqy job or the miter proved the copy equal
``SURVIVED``            The test still passes. With a waiver the row passes.
``BUILD-ERROR``         The test never started. This is no kill.
``TIMEOUT``             The wall-clock limit was reached. This is no kill.
``NOT-PROVED``          The proof failed, was undecided or ran out of time
``LINE-GONE``           The drawn line can no longer be found
``BASELINE-FAILS``      The named test fails on the unchanged design
======================  ========================================================

Only ``KILLED``, ``PROVED`` and a waived ``SURVIVED`` pass. Each simulation gets a
compile cache of its own, which is deleted once the test has run. A simulation or
an eqy job is stopped after 15 minutes (``--timeout``), and a miter after
10 minutes, its elaboration included.

Edits above a drawn line move it. The runner finds the commit in which the row
entered the table, maps the line through ``git diff`` from that commit to the
working copy, and reports each moved line as "line N followed to M". A line that
was itself rewritten is followed only to its one new copy. In a clone without
history, a moved line is taken only when exactly one copy is left in its file, and
otherwise the row fails. Rows 1, 3, 6, 10 and 12 have more than one copy of their
text in their file, so they need the history. Following the nearest copy instead
picked the wrong statement for rows 1, 12 and 30, so the results of those rows
before this change don't hold.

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
per-ID read counters, so ``m5.eqy`` has 393 partitions and ``m22.eqy`` has 1,339.
Run side by side, they took 3 min 49 s and 6 min 0 s. Without the merge,
``m22.eqy`` ran past the runner's 15-minute limit.

eqy compares a bit only where the unchanged copy is defined. Registers start
undefined, so each of these proofs covers every run from its first reset and says
nothing about the cycles before it.

Miter proof of row 28
---------------------

Row 28 resets ``pass_reg`` of ``cpo_gate`` low. The copy then spends the first
cycle after a reset in buffered mode and follows the design from the next cycle.
Every port is closed in that cycle, but the AW and W payload outputs select the
drain's registers instead of the input slices', and neither is reset. The copies
are therefore equal only with each payload compared while its valid is high, which
eqy does not offer, so the row is proved with a SymbiYosys miter
(``sby:gate_miter``).

``dv/mutants/sby/gate_miter.py`` builds both copies with 4 lines, as the formal
proofs of the gate do, maps their RAMs to flops and pairs every flop of one copy
with the same flop of the other. It then writes a miter and proves it by
k-induction (``smtbmc``, depth 3), which is unbounded. The miter works as follows:

* Both copies start in reset from one arbitrary state, and they see the same
  inputs in every cycle.
* Valids, readies and the status outputs must agree in every cycle. Each payload
  (B, R, AW, W and AR) must agree while its valid is high.
* Every paired flop must agree, except ``pass_reg`` in the cycle after a reset.
  This is the invariant that makes the induction close.
* The planted copy reads the design's flops in place of its own, ``pass_reg``
  aside. While the states agree this changes nothing, and it lets the solver merge
  the logic of the two copies. Without it the induction step did not finish in
  5 minutes.

The miter starts from a reset, so it says nothing about the cycles before the first
one. Before it the copies run the same logic from the same state.

To check that the miter can fail, it was run on two copies that must differ. The
copy of row 30 (``aw_routed_reg`` resets high) failed the flop check in the first
cycle after reset. A hand-made copy that inverts ``m_axi_awaddr`` when it comes from
the drain failed the AW payload check in the base case. Both runs ended with a
trace, after 220 s and 221 s on the loaded machine. The script is run by hand for such a check, for example::

    python3 dv/mutants/sby/gate_miter.py --gold rtl --copy build/copy/rtl \
        --work build/copy/miter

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

Rows that left the table
------------------------

Row 14 (``cpo_seq``, the self-test fault ``fault_now = 1'b1;``) left the table
because its line is gone. The statement was rewritten when the sequencer began to
count faults in fault mode, and the same text now stands in six places of the fault
logic, so no single line is the drawn one. Row 31 replaces it. It was drawn by the
script with its default seed, which took one control line because the table then
held 14 control and 15 data rows. It changes the commit wait of ``cpo_ckpt`` from
``done_reg && match_reg && !cancel`` to ``done_reg || match_reg && !cancel``.

Results
-------

The last full run of ``make mutants`` ran in ``.ci/run`` from a fresh clone on 8 cores, on the
present RTL, with every unit listed in ``dv/mutants/enabled.txt``, the seven units of the logic
BIST controller included. It ran all 60 rows, and all 60 passed: 46 killed, 12 proved equal and
2 waived. The 30 rows of the main block gave the results in the table below (23 killed, 5
proved equal and 2 waived), and the 30 rows of the controller are given under `Logic BIST
controller rows`_ (23 killed and 7 proved equal). The miter of row 28 took 53 s. The runner
followed every row whose line has moved since it was drawn to its present line.

The full run of ``make mutants JOBS=3`` before it, on 2026-12-21 from 02:31:19 to 02:45:57
UTC (14 min 38 s), on the RTL of release 1.1, gave the same results. Its miter of row 28 took
112 s, and the eqy jobs of rows 5 and 22 took 544 s and 563 s side by side, at a load average
of about 15 on the 8 cores.

The run before it, on 2026-12-20 from 20:52 to 21:10 UTC, ran the 30 rows of the main block
alone, with the same results. The miter of row 28 then took 167 s, and the eqy job of row 22
about 10 minutes of its 15.

The same 30 rows passed again in ``.ci/run`` from a fresh clone on 8 cores, on the RTL with
every fault-path fix: 23 killed, 5 proved equal and 2 waived.

The machine is shared, and an earlier run on 2026-12-20 (19:59 to 20:26 UTC, at a load
average of 40 to 49 on 8 cores) gave the same results except for rows 5 and 22,
whose eqy jobs reached the 15-minute limit and failed as ``NOT-PROVED``. The miter
of row 28 then took 529 s of its 600 s. On a busy machine the two eqy jobs of
``cpo_gate_fwd`` can therefore fail ``make mutants``.

==  =====================  =======  ============  =====================================
ID  Unit                   Class    Result        Test or proof
==  =====================  =======  ============  =====================================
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
28  ``cpo_gate``           data     proved equal  ``gate_miter`` (SymbiYosys miter)
29  ``cpo_rep``            data     proved equal  ``rep_freeze_reset.eqy``
30  ``cpo_gate``           data     killed        ``reset_traffic_8`` (gate unit)
31  ``cpo_ckpt``           control  killed        ``rollback_recover``
==  =====================  =======  ============  =====================================

Rows 11, 27 and 30 are killed by the testbench's cycle watchdog, the others by a
failed check or a bound assertion. Row 31 is killed by the checkpoint checker's
``a_commit_after_match``. ``match_reg`` of ``cpo_ckpt`` stays set after a matching
checkpoint, so the copy commits the epoch in every cycle that no rollback or abort
cancels.

Rows 1, 10 and 12 name tests that were added or chosen for them. Row 1 moved to
the rollback flush, which ``lock_entry_exit`` never reaches. ``rollback_restore_words``
checks that every rollback writes image words 0 to N-1 into both cores and counts
exactly one rollback per divergence. ``clear_pending_flush`` clears a fault while
the checker is still undrained with its flush unacknowledged, and checks that the
flush request stays up until the acknowledge.

Logic BIST controller rows
--------------------------

Rows 32 to 61 are planted in the units of the logic BIST controller. They were drawn in one
go, after the RTL of all seven units had landed and before any of them was run, with::

    python3 dv/mutants/draw_mutants.py --table dv/mutants/mutants.tsv \
        --files 'cpo_bist_*.v' --seed cpo-bist-mutants-1 --count 30

``--files`` limits the draw to the controller's files, and the top (``cpo_bist_top.v``), which
holds only instances and wiring, is skipped. Every line of the sequencer (``cpo_bist_seq``) and
of the waveform unit (``cpo_bist_occ``) counts as control, as for the phase machines of the main
block. The draw kept the table half control, so 15 of the 30 rows are control and 15 data. The
stimulus unit (``cpo_bist_stim``) got no row.

A row that names a test of the controller's own testbench (``bist:`` in the test column) runs it
in the simulator with every checker of ``dv/sva/bist_sva.f`` bound. All seven units are listed in
``dv/mutants/enabled.txt``, so ``make mutants`` and CI run these rows with the others. To run
only the controller's rows, whether or not their units are listed, you use::

    make mutants-bist

Miter proofs of the controller rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows 33, 34, 36, 45, 48, 50 and 61 change the reset value of a register that is reloaded before
any cycle reads it:

* ``run_exit_reg`` (row 33) is a pulse whose reader is idle in the first cycle after reset.
* ``gen_clear_reg`` (row 34) clears a ring generator that reset has already cleared.
* ``offline_mask_reg`` and ``abort_reg`` (rows 36 and 45) are the offline timeout mask and the
  abort flag, which a start loads.
* ``base_active_reg`` (row 50) is the active base address, which a start loads.
* ``slice_index_reg`` and ``last_offset_reg`` (rows 48 and 61) are the slice index and the last
  burst offset of the fetch unit, which the start of a stream loads.

No test can catch them, so each is proved equal to the design on the whole controller by
``dv/mutants/sby/bist_miter.py``. The test column names the script and the flattened name of
the planted flop, for example ``sby:bist_miter:u_seq.run_exit_reg``, and the runner passes the
flop to the script. The miter is built as the one of row 28, with these differences:

* Both copies are the whole controller (``cpo_bist_top``), flattened, with the stream buffer
  mapped to flops. The planted copy reads the design's flops in place of its own, the planted
  flop aside.
* Every output of the controller must agree in every cycle. Every other flop of the planted
  copy must agree with the design's from the first cycle after reset. The planted flop itself may
  differ in any cycle, because its reload can wait as long as software waits to start a test.
* Five rows are proved by ``abc pdr``, which finds the needed invariant by itself. For rows 36
  and 48 it did not finish within 2 minutes (row 36 was stopped after 152 s at frame 461, still
  walking the offline timer, and row 48 passed after 134 s). For these two the script also
  asserts the state in which the design must be while the planted flop differs, and the whole
  miter is proved by k-induction (``smtbmc`` with yices, depth 2), which is also unbounded.
  These facts are proved with the rest, not assumed:

  - Row 36: the sequencer is in IDLE (``u_seq.state_reg`` is 0), because only a start leaves
    IDLE and every start loads the mask.
  - Row 48: the fetch unit is idle, with no burst outstanding, no beat buffered and the head
    beat invalid and cleared, because no burst is asked for before the first stream start, and
    that start clears the slice index.

Like the other proofs, the miter starts from a reset and says nothing about the cycles before
the first one.

To check that the miter can fail, it was run by hand on three copies that must differ. Row 60's
copy (``clk_en_reg`` of the port unit resets low) failed under ``abc pdr`` in 12 s. A copy of
row 36 that also keeps the mask at a start with the reset timeout setting, and a copy of row 48
whose stream start also leaves the slice index alone, each failed its state check in the
induction step after about 10 s.

Results of the controller rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A run of these rows by hand, on 2026-12-21 at 01:45 UTC and before the proofs and the two new
tests below, killed 21 rows and left rows 33, 34, 36, 37, 45, 48, 50, 53 and 61 surviving. The
results below are those of the full run given under `Results`_. Every named test passed on
the unchanged design first. All 30 rows passed: 23 killed and 7 proved equal, with no waiver.
Every row of the fetch unit was followed through the edits made to its file since the draw. The
30 rows ran from 02:40:50 to 02:43:05 UTC, 2 min 15 s of wall time, beside the last two eqy
jobs of the main block.

==  ==================  =======  ============  ========================  ===============================
ID  Unit                Class    Result        Test or proof             Caught by
==  ==================  =======  ============  ========================  ===============================
32  ``cpo_bist_seq``    control  killed        offline_timeout_ack       sequencer checker
33  ``cpo_bist_seq``    control  proved equal  bist_miter                ``abc pdr``, 43 s
34  ``cpo_bist_occ``    control  proved equal  bist_miter                ``abc pdr``, 22 s
35  ``cpo_bist_resp``   control  killed        prpg_basic                response checker
36  ``cpo_bist_seq``    control  proved equal  bist_miter                k-induction, 12 s
37  ``cpo_bist_regs``   control  killed        start_end_cycle           PSLVERR check, register checker
38  ``cpo_bist_fetch``  control  killed        det_basic                 fetch checker
39  ``cpo_bist_occ``    control  killed        reset_values              waveform checker
40  ``cpo_bist_occ``    control  killed        prpg_basic                waveform checker
41  ``cpo_bist_occ``    control  killed        chain_only                register check of the test
42  ``cpo_bist_occ``    control  killed        init_range                waveform checker
43  ``cpo_bist_occ``    control  killed        prpg_div2                 waveform checker
44  ``cpo_bist_occ``    control  killed        prpg_basic                waveform checker
45  ``cpo_bist_seq``    control  proved equal  bist_miter                ``abc pdr``, 13 s
46  ``cpo_bist_occ``    control  killed        length_odd                waveform checker
47  ``cpo_bist_resp``   data     killed        chain_only                result check of the test
48  ``cpo_bist_fetch``  data     proved equal  bist_miter                k-induction, 9 s
49  ``cpo_bist_resp``   data     killed        broken_chain              response checker
50  ``cpo_bist_regs``   data     proved equal  bist_miter                ``abc pdr``, 13 s
51  ``cpo_bist_port``   data     killed        every_core                port checker (``a_undisturbed``)
52  ``cpo_bist_regs``   data     killed        register_access           register check of the test
53  ``cpo_bist_fetch``  data     killed        fetch_error_beats         fetch checker
54  ``cpo_bist_fetch``  data     killed        det_basic                 fetch checker
55  ``cpo_bist_fetch``  data     killed        det_basic                 fetch checker
56  ``cpo_bist_fetch``  data     killed        det_basic                 fetch checker
57  ``cpo_bist_regs``   data     killed        range_settings            PSLVERR check of the test
58  ``cpo_bist_fetch``  data     killed        no_stall                  fetch checker
59  ``cpo_bist_fetch``  data     killed        det_basic                 fetch checker
60  ``cpo_bist_port``   data     killed        reset_values              test port checker
61  ``cpo_bist_fetch``  data     proved equal  bist_miter                ``abc pdr``, 15 s
==  ==================  =======  ============  ========================  ===============================

The times are those of the proofs in that run, elaboration included, with three rows at a time
on the shared machine.

Row 37 drops ``busy_reg`` from the refusal of a START, so a START is refused only while the
sequencer is not idle, or while it is both busy and pending. The copy differs from the design
only in a cycle in which the register file is busy and the sequencer already idle. The sequencer
is idle in the cycle in which it signals the end of a test, and busy falls only at the end of
that cycle. ``start_end_cycle`` takes the end cycle from a reference run, then writes START with
its access phase in the last cycle in which STATUS.BUSY reads 1, which must be refused with
PSLVERR and change nothing, and in a later run in the next cycle, which must be taken. The copy
takes the first START, so the test's PSLVERR check fails, and the register checker's
``a_start_after_idle`` fires as well. ``start_busy``, which the row named before, writes START
only while idle or well inside a test.

Row 53 keeps the fetch unit's error flag from ever being set, so ``fetch_error`` is reported
for every error beat of a stream and not once. The sequencer fixes the result at the first
report, so the ports do not change. ``fetch_error``, which the row named before, has one error
beat in each stream. ``fetch_error_beats`` answers eight beats in a row with SLVERR, and the
copy then reports the second one as well. The fetch checker's ``a_error_once`` and
``a_error_pulse_once`` (at most one report between two stream starts) both fire.
