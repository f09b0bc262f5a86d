Netlist sign-off
================

Every netlist of the block is checked against the RTL before it is released. The full-size
synthesized netlist of ``cpo_top`` and every routed netlist, those of the whole pair and the
whole top included, are proved equivalent to the RTL by the equivalence checker. The synthesized netlist of ``cpo_top`` also runs one top-level
test in the simulator, with the kit's cell models and the macro models of ``dv/models``, and a
testbench that resets it from an unknown state and checks every control output. These runs take
too long for CI and have make targets of their own. The tools and their versions are listed in
``tools/README.rst``.

Running the checks
------------------

You need ``FLOW_HOME`` set to the ``flow`` folder of OpenROAD-flow-scripts, for the ASAP7
Liberty files and cell models. The targets that need the synthesized netlist build it first,
at full size and with the synthesis stages that guide the proof, in ``build/equiv/synth``. It is
the same netlist that ``make synth`` writes, because the stages do not change it.

=======================  ====================================================================
Target                   What it does
=======================  ====================================================================
``make equiv-synth``     Proves the synthesized ``cpo_top`` equal to the RTL
``make equiv-routed``    Proves one routed netlist equal to the RTL (see below)
``make equiv-pnr``       Proves the routed netlist of every layout run in ``PNR_RUNS``
``make gls-top``         Runs one top-level test on the synthesized ``cpo_top``
``make gls-reset``       Resets the synthesized ``cpo_top`` from X and checks its outputs
=======================  ====================================================================

A routed netlist is named by its path, its module and the parameters that it was built with,
for example::

    make equiv-routed EQ_NETLIST=build/pnr/cpo_sync/results/asap7/cpo_sync/base/6_final.v \
        EQ_TOP=cpo_sync EQ_PARAMS=WIDTH=16

``make equiv-pnr`` takes the module and parameters of each run from the layout settings and
fails if a run has no routed netlist. ``GLS_TEST`` and ``GLS_SEED`` pick another test and seed
for ``make gls-top``, and ``GLS_NETLIST`` another netlist for both simulation targets.

Equivalence
-----------

The reference is the RTL of the named module, elaborated with ``CPO_ASAP7`` and the same
parameters as the netlist. The memory macros are library cells in both designs, so they are
compared at their pins. The synthesized ``cpo_top`` is proved whole, in one job, with the
synthesis stages as hints. ``make equiv-pnr`` gives a routed netlist the stages of its own
layout run's synthesis as hints (in ``build/pnr/RUN/synth/stages``), which every layout run
now writes.

==================  =======  ==============================================================
Setting             Value    Meaning
==================  =======  ==============================================================
``EQ_BUDGET``       3600 s   Wall-clock limit of one proof
``EQ_THREADS``      3        Threads of one proof
X in the RTL        free     The netlist must match whatever value an X of the RTL holds
Registers           free     Flops need not pair one to one, so merged, copied and
                             inverted flops are allowed
Power-up            any      Every power-up state of the netlist must act as some
                             power-up state of the RTL
Clock               ``clk``  The only clock, so no clock crossing is checked
==================  =======  ==============================================================

Only a proof passes. A difference, a proof that ends without an answer (the budget included)
and a job that can't run all fail the target. Each job runs in ``build/equiv/NAME``, where
``run.log`` and ``report.json`` hold the result and ``in/findings.txt`` lists, among other
things, where the reference holds X. The reference of ``cpo_top`` holds X from a constant and
from an index that can pass the end of an array. Both are left free, which is the stricter
setting.

Gate-level test
---------------

The top-level testbench runs on the netlist from ``dv/gls/gls_top.f``, which holds the macro
models, ``dv/gls/gls_names.sv`` and the testbench's own file list. The bound assertion checkers
of ``dv/sva`` are left out, because they read RTL signals that the netlist does not have. The
coverage monitor and one test also name signals inside ``cpo_pair``. ``gls_names.sv`` binds
modules into the netlist's top that carry these names, held at X, so that the testbench
compiles unchanged. The coverage monitor's corner-case counts are therefore meaningless at gate
level, and ``selftest_stuck_lane``, which forces a flop of the comparator, can't be run there.

The test is ``rollback_recover``. It enters lock on pair 0, flips a state word of the checker,
expects CNT_ROLLBACK to read 1 and CNT_CKPT to be nonzero after the rollback, and leaves lock in
its final checks. The final checks also compare both fabric memories with the reference model.
Every register starts at X.

Reset from X
------------

``dv/gls/gls_reset.sv`` drives the netlist alone and checks the outputs in every cycle, once the
rising edge has settled. Each output that is X is named with its X bits and the phase and cycle
in which it was first seen, and so is every output that holds a wrong value in reset.

======================  ======  ==============================================================
Phase                   Cycles  Inputs
======================  ======  ==============================================================
Reset, inputs X         4       ``rst_n`` low, every other input X
Reset, inputs idle      4       ``rst_n`` low, every valid, ready, PSEL, PENABLE and interrupt
                                input low, data inputs X
After reset             16      As before, with ``rst_n`` high
======================  ======  ==============================================================

These outputs must be known in every cycle, and must hold their reset values while ``rst_n``
is low: AWREADY, WREADY, BVALID, ARREADY and RVALID of the four core ports, AWVALID, WVALID,
BREADY, ARVALID and RREADY of the two fabric ports, ``core_drain_req``, ``core_flush_req``,
``core_st_valid``, ``core_irq_o`` (0) and ``fault_o`` (2'b01). PREADY and PSLVERR are checked
from the idle phase on. They are only required to be known, because their value outside an
access phase is not specified.

Results
-------

Every run below was made on the present RTL, with two to four threads a run on a shared
machine, except the proofs of the units whose RTL has not changed since their layout runs
(``cpo_sync``, ``cpo_seq``, ``cpo_axi_mux``, ``cpo_ckpt``, ``cpo_regs``, ``cpo_align``,
``cpo_log``, ``cpo_gate_dev``, ``cpo_gate_intake``, ``cpo_gate_drain``, ``cpo_gate_fwd`` and
``cpo_rep``). The synthesized netlist is the same as that of ``make synth`` (315,263 cells,
73,139 flops and 64 macros). Each routed netlist comes from the layout run of the same RTL (*Layout*,
section Results), and each proof took the module and parameters of its run from the layout
settings (``cpo_sync`` with ``WIDTH=16``, every other run at its defaults) and the stages of
the run's synthesis as hints.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Run
     - Result
     - Figures
   * - ``make equiv-synth``
     - Proved
     - The whole ``cpo_top``, with its 64 macros compared at their pins, in 71 s
   * - ``make equiv-pnr-cpo_sync``
     - Proved
     - In 1 s
   * - ``make equiv-pnr-cpo_seq``
     - Proved
     - In 1 s
   * - ``make equiv-pnr-cpo_cmp``
     - Proved
     - In 1 s
   * - ``make equiv-pnr-cpo_axi_mux``
     - Proved
     - In 1 s
   * - ``make equiv-pnr-cpo_ckpt``
     - Proved
     - In 3 s, with its 4 macros compared at their pins
   * - ``make equiv-pnr-cpo_regs``
     - Proved
     - In 3 s
   * - ``make equiv-pnr-cpo_align``
     - Proved
     - In 2 s
   * - ``make equiv-pnr-cpo_log``
     - Proved
     - In 4 s
   * - ``make equiv-pnr-cpo_gate_dev``
     - Proved
     - In 1 s
   * - ``make equiv-pnr-cpo_gate_intake``
     - Proved
     - In 2 s
   * - ``make equiv-pnr-cpo_gate_read``
     - Proved
     - In 1 s
   * - ``make equiv-pnr-cpo_gate_drain``
     - Proved
     - In 3 s
   * - ``make equiv-pnr-cpo_gate_fwd``
     - Proved
     - In 12 s
   * - ``make equiv-pnr-cpo_rep``
     - Proved
     - In 12 s, with its 8 macros compared at their pins
   * - ``make equiv-pnr-cpo_gate``
     - Proved
     - In 16 s, with its 20 macros compared at their pins
   * - ``make equiv-pnr-cpo_pair``
     - Proved
     - In 35 s, with its 32 macros compared at their pins
   * - ``make equiv-pnr-cpo_top``
     - Proved
     - The whole top's routed netlist, 351,739 cells with its 64 macros compared at their
       pins, in 93 s
   * - ``make gls-top``
     - Passed
     - ``rollback_recover`` with seeds 1, 2 and 3 (8 s, 10 s and 9 s)
   * - ``make gls-top GLS_TEST=...``
     - Passed
     - ``refused_read_fault``, ``refused_read_discard``, ``cmp_drained_checker``,
       ``device_read_exit_stall``, ``reset_lock_gate`` and ``fault_discard_reads``, each with
       seed 1 (10 s to 66 s)
   * - ``make gls-reset``
     - Passed
     - 24 cycles, with no control output X and every reset value as specified (1 s)

In an earlier release, the equivalence check and the reset check were each also run on a copy
with a planted fault, to show that they can fail. A copy of the synthesized ``cpo_top`` whose
``fault_o[0]`` flop drives an open net failed the reset check, which named ``fault_o`` bits 0
and 1 in the first reset cycle. A copy of the routed ``cpo_seq`` with one AND2 cell replaced
by an OR2 was found not equivalent by ``make equiv-routed`` in 2 s. These copies were not made
again on this release.

Logic BIST controller
---------------------

The logic BIST controller (``cpo_bist_top``) is signed off the same way, from its own file list
``rtl/cpo_bist_top.f``. Its full synthesized netlist and its routed netlist, laid out whole by
``make pnr-cpo_bist_top``, are proved equivalent to the RTL. The synthesized netlist also runs
one logic BIST test and the reset check of ``dv/gls/gls_bist_reset.sv``. The controller has no
macros, so neither the proofs nor the simulations take the macro models.

=================================  =========================================================
Target                             What it does
=================================  =========================================================
``make equiv-bist-synth``          Proves the synthesized ``cpo_bist_top`` equal to the RTL
``make equiv-pnr-cpo_bist_top``    Proves the routed ``cpo_bist_top`` equal to the RTL
``make gls-bist``                  Runs one logic BIST test on the synthesized
                                   ``cpo_bist_top``
``make gls-bist-reset``            Resets the synthesized ``cpo_bist_top`` from X and checks
                                   its outputs
=================================  =========================================================

The synthesized netlist is built in ``build/equiv/synth/cpo_bist_top``, with the stages that
guide the proof. It is the netlist of ``make synth-bist``. ``make pnr-cpo_bist_top`` keeps the
stages of its own synthesis in ``build/pnr/cpo_bist_top/synth/stages``, and
``make equiv-pnr-cpo_bist_top`` takes them as hints, without which the proof gets no answer.
You must lay the controller out again after a change of the RTL, because a routed netlist of
older RTL fails the proof.
``GLS_BIST_TEST`` and ``GLS_SEED`` pick another test and seed for ``make gls-bist``, and
``GLS_BIST_NETLIST`` another netlist for both simulation targets. Every target fails where its
netlist, the cell models or the checker's answer is missing.

The proofs use the settings of the main block. The reference holds X from one constant, which
is left free.

The gate-level test runs the testbench of ``dv/bist`` unchanged from ``dv/gls/gls_bist.f``,
without the bound checkers. It names no signal inside the controller. The test is
``pulses2``. It takes core 0 offline, runs a PRPG test and then a deterministic test, each with
two capture pulses, and returns the core after each. The expected signatures come from the
testbench's reference model. The testbench also checks the pulses that the core took, the
32-cycle exit reset and the release of ``offline_req``.

The reset check runs the phases of the main block's check (4 cycles of reset with every other
input X, 4 with the handshake inputs low and 16 after reset). It checks these outputs once the
rising edge has settled, in every cycle:

====================================================  ======  ==========================
Output                                                Bits    Value in and after reset
====================================================  ======  ==========================
``offline_req``                                       4       0
``core_test_mode``, ``core_scan_en``, ``core_reset``  4 each  0
``core_clk_en``                                       4       all 1
``core_scan_in``                                      256     0
``m_axi_arvalid``                                     1       0
``m_axi_rready``, ``s_apb_pready``                    1 each  0 in reset, 1 from cycle 1
``irq_o``                                             1       0
``fault_o``                                           2       2'b01
``s_apb_pslverr``                                     1       known, from the idle phase
====================================================  ======  ==========================

These are 12 outputs of 283 bits. The values in reset are those of the Logic BIST controller
interface specification, section Reset. After reset no test is started, so the values that its
section Core test port gives outside a test hold there too.

BIST results
~~~~~~~~~~~~

These runs were made on the present RTL, with three cores each on a shared machine.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Run
     - Result
     - Figures
   * - ``make synth-bist``
     - Met
     - 22,948 cells and 6,144 flops, worst slack 398.5 ps, in 3 s
   * - ``make equiv-bist-synth``
     - Proved
     - In 7 s
   * - ``make pnr-cpo_bist_top``
     - Passed
     - 24,460 cells, every net routed, 0 DRC, worst setup slack 742.3 ps (WC), worst hold
       slack 21.0 ps (BC), 102 s in the router
   * - ``make equiv-pnr-cpo_bist_top``
     - Proved
     - In 10 s, with the stages of the layout run's synthesis as hints
   * - ``make gls-bist``
     - Passed
     - ``pulses2`` with seed 1, in 1 s
   * - ``make gls-bist GLS_BIST_TEST=...``
     - Passed
     - Every one of the 66 tests of ``dv/bist/tests.txt``, each with seed 1
   * - ``make gls-bist-reset``
     - Passed
     - 24 cycles, with none of the 283 bits X and every value as specified, in under 1 s

In an earlier run, on the RTL before the fault rails were kept apart and before a run ended in
its compare cycle, the routed netlist without hints got no answer after 1,179 s, which failed
the target, so the hints are needed.

Both checks were also run on copies of the synthesized netlist with a planted fault. A copy in
which the flop of ``fault_o[1]`` drives an open net failed the reset check, which named
``fault_o`` bits 0 and 1 in the first reset cycle. A copy in which bit 5 of the MISR loads bit
6 failed ``pulses2`` on RESULT, FAULT_STATUS and the signature, in both of its tests.

Synthesis used to join the two flops of ``fault_o`` into one flop and an inverter, because
their values are always complementary, and the proofs allow joined flops, so they did not see
it. Both fault registers of both blocks now carry the ``keep`` attribute, and the netlists hold
two flops for each fault output, as the Logic BIST controller interface specification (section
Ports) asks.
