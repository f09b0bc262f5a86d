Synthesis and timing
====================

The block is synthesized for the ASAP7 slow corner and timed at the 450 MHz core clock, with
the gated write buffer, the state image and the skew delay lines in ASAP7 memory macros. The
whole design is built at full size (256 gate lines and a skew of up to 16 cycles). Every unit is
kept as a module of its own, so cells and slack can be counted per unit, and the logic between
units is not merged. The synthesis tool, its version and its script are described in
``tools/README.rst``.

Running synthesis
-----------------

You need OpenROAD-flow-scripts, with ``FLOW_HOME`` set to its ``flow`` folder, for the ASAP7
platform's Liberty files. Then run::

    make synth

This builds ``cpo_top`` in ``build/synth/cpo_top`` and prints a summary. You can build any
module alone with ``make synth-MODULE`` (for example ``make synth-cpo_gate``), or every unit
alone with ``make synth-units``. ``SYNTH_EFFORT`` sets the effort (``low``, ``medium`` or
``high``), and ``SYNTH_DIR`` moves the output.

The target fails in these cases:

* Synthesis stops with an error, or a source, library or constraint file is missing.
* The clock was out of reach, so synthesis relaxed it for the whole design. The log names the
  path to shorten first.
* An SDC command was not applied.
* A table of the summary is missing or has a line that can't be read (exit code 2).
* The netlist misses the clock at the given period (exit code 1).

Every figure is taken at the 2,222 ps period of ``syn/cpo_top.sdc``, never at a relaxed one.

============================  ====================================================
File in ``build/synth/TOP``   Contents
============================  ====================================================
``TOP.v``                     Gate netlist, with the kept units as modules
``synth.log``                 Log of the run
``summary.txt``               The printed summary
``units.tsv``                 Cells, registers, macros and area per unit instance
``macros.tsv``                Every macro instance and its owner
``endpoints.tsv``             Slack, startpoint and endpoint of every timed endpoint
``timing.tsv``                Clock, worst and total negative slack
``paths.txt``                 The ten worst paths, cell by cell
============================  ====================================================

Libraries and macros
--------------------

The standard cells are the platform's RVT NLDM libraries at the slow corner (``SS``): the
``AO``, ``INVBUF``, ``OA``, ``SEQ`` and ``SIMPLE`` groups. They are read before the macros
because the first library sets the time unit. The cells use picoseconds and the macros
nanoseconds, so every time in the constraints and the reports is in picoseconds. The cells that
the platform keeps out of layout (``*x1p*``, ``*xp*``, ``SDF*`` and ``ICG*``) are not used.

The RAM wrappers place a macro for every array over 4,096 bits when ``CPO_ASAP7`` is defined,
which synthesis always does.

======================  =======================  =========================================
Macro                   Kind                     Used by
======================  =======================  =========================================
``fakeregfile_128x64``  1R1W, bit write mask     gate data, byte-valid and line attributes
``fakeregfile_64x64``   1R1W, bit write mask     none at full size
``fakeregfile_32x46``   1R1W, bit write mask     skew delay line of the primary's outputs
``fakeram_256x64``      single port              checkpoint image
``fakeram7_128x64``     single port              none at full size
======================  =======================  =========================================

Constraints
-----------

``syn/cpo_top.sdc`` serves synthesis, each unit alone and layout. Every port but the clock gets
a maximum and a minimum delay of its own, inputs and outputs apart.

=====================  ========  =========================================================
Setting                Value     Reason
=====================  ========  =========================================================
Clock ``clk``          2,222 ps  450 MHz, shared with the cores
Input delay, maximum   444 ps    A fifth of the cycle for the far side of the port
Input delay, minimum   35 ps     The neighbor register's clock-to-output at the fast corner
Output delay, maximum  444 ps    A fifth of the cycle for the far side of the port
Output delay, minimum  -20 ps    The neighbor register's hold time and the clock skew
=====================  ========  =========================================================

There are two timing exceptions, and the reason for each stands beside it in the file.

=====================  ===================  ================================================
Exception              Applies              Reason
=====================  ===================  ================================================
From ``irq_i`` false   Always               The levels come from other clock domains and
                                            reach only the two-flop synchronizer
                                            (``cpo_sync``).
From ``rst_n`` false   Before placement     The reset is one unbuffered net to every flop
                                            until layout buffers it, so its delay is not
                                            known before then.
=====================  ===================  ================================================

Synthesis sets ``CPO_PRE_LAYOUT`` to 1 in the environment, which selects the reset exception.
Layout leaves it unset and times ``rst_n`` as a data input with the delays above.

No ready or valid output of a unit depends on ``rst_n`` in the same cycle. Each unit opens its
ports from a flop that reset clears, and the port multiplexer (``cpo_axi_mux``) leaves through a
register slice on each of the five channels, so no path runs from the replicator through the
multiplexer into the gate, or back.

Reading the summary
-------------------

Cells include flops and macros. Area is the Liberty area in square micrometers, macros
included. The worst slack of a unit is that of the worst endpoint inside it, so a path that
starts in one unit and ends in another counts for the second. The row of the top module holds
the few cells outside every unit.

Two worst slacks are given. The netlist slack times the netlist with an ideal clock and wire
loads by fan-out, before layout buffers long nets, and it is the figure that decides the exit
code. The layout estimate adds the wires, the clock tree and the port buffers that synthesis
expects from layout, and it can be better or worse. Neither replaces the timing after layout.
Hold is not timed in synthesis.

A unit built alone gets the same port delays as the top, a fifth of the cycle on each side. Its
ports mostly face other units that register them, so its slack at the ports is pessimistic, and
only its internal paths compare with the full design.

Results
-------

Measured with ``make synth`` (``cpo_top``, medium effort, 256 lines, skew up to 16, 512 image
words) on the present RTL. The run took 21 s with three threads.

===========  =========  =======  ======  ======  ========  ==============
Unit         Instances  Cells    Flops   Macros  Area um2  Worst slack ps
===========  =========  =======  ======  ======  ========  ==============
cpo_align    2          12,101   3,326   0       1,769.9   967.7
cpo_axi_mux  2          6,417    1,776   0       931.2     670.6
cpo_ckpt     2          10,565   2,676   8       7,019.5   875.5
cpo_cmp      2          1,619    156     0       225.9     796.8
cpo_gate     2          168,606  39,466  40      35,142.3  284.6
cpo_log      2          22,558   5,364   0       3,145.6   378.5
cpo_regs     1          5,711    1,337   0       788.0     211.3
cpo_rep      2          85,772   18,668  16      13,046.6  331.4
cpo_seq      2          1,821    338     0       233.7     420.9
cpo_sync     1          81       32      0       12.9      2,094.0
cpo_top      1          12       0       0       3.3       729.6
Total        19         315,263  73,139  64      62,318.9  211.3
===========  =========  =======  ======  ======  ========  ==============

The netlist meets the clock with a worst slack of 211.3 ps over 81,595 timed endpoints. The
worst path runs from the APB address port, with its input delay of 444 ps, through the
register file's value checks into its static error flag. The worst path between registers
has 284.6 ps, inside the gate from the device-read slot into the forwarding unit's queue.

The same RTL at high effort (``make synth SYNTH_EFFORT=high``, 166 s on a loaded host) meets
with 228.2 ps on 311,033 cells.

==============================  ===============  ===============
Figure                          Medium effort    High effort
==============================  ===============  ===============
Cells                           315,263          311,033
Worst slack, ideal clock        211.3 ps         228.2 ps
Failing endpoints               0                0
Whole-top layout estimate       met, 79 ps       met, 58 ps
Worst path across a unit port   -20.9 ps         -19.7 ps
in the layout estimate
==============================  ===============  ===============

For the whole top the layout estimate meets the clock with 79 ps at medium effort and 58 ps
at high effort, the latest path lying inside the gate in both, from the read unit's line map
select into the forwarding unit's queue. The estimate also times each
kept unit apart and gives a path that crosses a unit's port only a share of the cycle on each
side. Some such paths still keep less than 100 ps in that share, and the summary takes the
worst of them as the estimate's worst slack:

* Flops of the gate at its outputs toward the sequencer, the register file and the
  multiplexer, such as the empty flag into ``gate_empty`` (-20.9 ps at medium effort,
  -19.7 ps at high effort). The gate's
  share is the flop's clock-to-output and an output buffer, so no change inside the gate can
  shorten it. A flop at the far side's inputs would close them.
* The gate's AW outputs into the top's output ports (-9.0 ps). The estimate gives the gate
  1,466 ps of this path, for its selection between pass-through and drained lines, and the
  top's output buffer the rest, less the output delay. An output slice after that selection
  closes the path but adds a cycle to every split-mode write, and with it the test
  ``selftest_stuck_lane`` saw two self-test misses in consecutive cycles and counted two
  faults, so that change was left out.
* The multiplexer's AR slice into the gate's ``s_axi_arlen`` (5.8 ps at high effort), from a
  flop at the port, the register file's watermark setting into the gate (11.6 ps), the
  fabric's ``m_axi_bid`` into the gate (15.0 ps), and the log's ``log_room`` into the gate's
  flop (41.5 ps), which the estimate lets start 2,085 ps into the cycle.

Timed as one netlist, each of these paths meets the clock, because no endpoint of the netlist
has less than 211.3 ps, and the whole top, laid out in one piece, meets the clock at both corners (*Layout*, section Whole
pair and top). The paths are listed in the README's known issues.

Paths closed for this result
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL before these changes missed the clock by 104.1 ps at medium effort, at the payload
flops of the gate's AW register slice, and by 87.5 ps at high effort, from the queue head of
the checker responder into its B pick. Each path below was moved in the RTL, and the clock was
not relaxed.

=====================================  =====================================================
Path                                   Change
=====================================  =====================================================
Gate AW slice address, through the     The gate decides before the slice whether a write is
intake's acceptance, into the slice's  refused, is a device write, or has the line address
load enable (-104.1 ps)                and attributes of the last write taken, and carries
                                       these flags in the payload. The intake keeps its full
                                       flag in a flop, so the acceptance decodes nothing
                                       from the slice that it loads.
Far side's ready into the data         Every register slice copies each accepted beat into
enables of a register slice            its skid entry, so the far side's ready drives only
                                       the output register.
Checker responder queue head into      The responder keeps the oldest queued ID one-hot, with
its B pick (-87.5 ps at high effort)   a ready flag for each group of eight IDs, and takes
                                       the pick from these flops every cycle.
Multiplexer's ready into the           The replicator queues AW, W and AR in two-entry
replicator's AW, W and AR data         queues, which pass the same beats in the same cycles
enables (66.6 ps in the estimate)      as the slices, so the ready only moves a read pointer.
Gate read issue into every line's      Each line keeps in a flop whether its B is still out,
valid bit                              the read stage carries its line-crossing flag in the
                                       AR slice, and it holds its line map in two registers
                                       that take turns.
Log room and write state into the      The gate samples ``log_room`` in a flop, and the slot
device-read slot                       sees the write state a cycle late. It answers a read
                                       that a discard overtook from the discard's second
                                       cycle.
Forwarding queue head into its line    The head job is kept one-hot, the lines are marked
marks and pick (47.5 ps in the         from the head a cycle late, and the answer's ID is
estimate)                              read by a last select.
APB address into the armed refusal     The armed flags leave out the value checks, which join
flags of the register file (27.0 ps    from the registered static error.
in an intermediate run)
=====================================  =====================================================

None of these changes moves a target. ``stream_skew1`` and ``stream_skew16`` still measure one
beat a cycle in and out with no bubble, ``mismatch_lanes`` skew + 2 cycles, and the entry,
exit and rollback tests the figures in the README.

The macros are 8 ``fakeram_256x64``, 40 ``fakeregfile_128x64`` and 16 ``fakeregfile_32x46``.

Layout settings
---------------

``syn/asap7/config.mk`` is the design configuration for OpenROAD-flow-scripts. It reads the RTL
through ``rtl/cpo_top.f`` with ``CPO_ASAP7`` defined, takes its constraints from
``syn/cpo_top.sdc``, adds the macros' LEF and Liberty files, builds at the slow corner and times
both the slow and the fast corner. Because the full design is far above 40,000 cells, you can
set ``DESIGN_NAME`` to a unit, or ``VERILOG_TOP_PARAMS`` to reduced sizes, from the same
configuration. The runs, their settings and their results are described in the layout guide
(*Layout*).

Logic BIST controller
---------------------

The logic BIST controller (``cpo_bist_top``) is synthesized on its own, with the same script,
libraries, checks and summary as the main block. It reads ``rtl/cpo_bist_top.f`` and the
constraints in ``syn/asap7/cpo_bist_top.sdc``, and no macro library, because its stream buffer
of 32 beats (4,096 bits) stays in flops. Each of its seven units is kept as a module of its own.
Run::

    make synth-bist

The netlist, the tables and the summary are written to ``build/synth/cpo_bist_top``, and the
target fails in the same cases as ``make synth``.

The constraints follow those of the main block: a 2,222 ps clock, 444 ps maximum delays and
35 ps and -20 ps minimum delays on every input and output, the core test ports included, and
``rst_n`` left untimed before placement. The controller has no other clock domain, so there is
no other exception.

Measured with ``make synth-bist`` (medium effort, three threads, 4 s) on the RTL of this
release:

==================  =======  ======  ========  ==============
Unit                Cells    Flops   Area um2  Worst slack ps
==================  =======  ======  ========  ==============
cpo_bist_fetch      15,911   4,436   2,348.3   398.5
cpo_bist_occ        906      157     114.7     1,153.8
cpo_bist_port       1,086    336     165.5     1,006.7
cpo_bist_regs       2,492    662     355.7     750.8
cpo_bist_resp       1,487    335     203.3     1,355.7
cpo_bist_seq        532      88      69.2      1,211.1
cpo_bist_stim       502      130     79.3      1,307.2
cpo_bist_top        32       0       2.3       1,102.0
Total               22,948   6,144   3,338.3   398.5
==================  =======  ======  ========  ==============

The netlist meets the clock with a worst slack of 398.5 ps over 6,496 timed endpoints, and the
layout estimate with 407.5 ps. The worst paths run through the fetch unit's shift-and-add
multiply that sizes the pattern stream (``size_low_reg`` to ``size_high_reg``). At 22,948 cells
the controller is well under the 40,000 cells up to which a block is laid out whole.

The first run missed the clock by 23.7 ps at two endpoints. The path ran from the offset bits of
the stream's end (``size_low_reg``) through the borrow, which fanned out to 35 loads, into the
36-bit subtract of the group count and the group counter of the fetch unit. The fetch unit now
loads the group count in one cycle and subtracts the registered borrow in the next, and the
clock was not relaxed.
