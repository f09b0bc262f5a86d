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
words) on the RTL that carries the offline handshake (``cpo_seq``, ``cpo_rep``, ``cpo_regs``,
``cpo_pair``, ``cpo_top``) and the boot-address copies of ``cpo_align``. The run took 34 s.

===========  =========  =======  ======  ======  ========  ==============
Unit         Instances  Cells    Flops   Macros  Area um2  Worst slack ps
===========  =========  =======  ======  ======  ========  ==============
cpo_align    2          12,149   3,326   0       1,770.4   634.6
cpo_axi_mux  2          6,139    1,776   0       928.7     399.7
cpo_ckpt     2          10,323   2,676   8       7,004.8   523.4
cpo_cmp      2          1,540    144     0       217.7     847.6
cpo_gate     2          173,786  37,862  40      35,091.3  -104.1
cpo_log      2          21,884   5,364   0       3,098.0   358.8
cpo_regs     1          5,661    1,336   0       784.5     438.9
cpo_rep      2          85,898   18,640  16      13,154.2  121.2
cpo_seq      2          1,823    338     0       233.2     500.7
cpo_sync     1          81       32      0       13.0      2,095.6
cpo_top      1          13       0       0       1.9       816.5
Total        19         319,297  71,494  64      62,297.7  -104.1
===========  =========  =======  ======  ======  ========  ==============

The netlist misses the clock by 104.1 ps, with 140 failing endpoints of 79,950 and a total
negative slack of 11,210.1 ps. Every failing endpoint is a payload flop of the gate's AW register
slice (``u_aw_slice.m_data_reg``) in either pair. The path runs from the slice's address bits
through the intake's acceptance of the write into the slice's load enable, which drives about 70
flops through a single gate with no buffer tree (about 600 ps in those two cells alone). The
gate's RTL has not changed since the run that met the clock by 13.5 ps, in which these paths had
83.1 ps to spare. A run at high effort (``make synth SYNTH_EFFORT=high``) missed by 87.5 ps on
another path of unchanged RTL, from the queue head of the checker responder in ``cpo_rep`` into
its B pick. The full-size result thus moves by about 100 ps with changes elsewhere in the
design, and the miss is listed in the README's known issues.

An earlier run of the same RTL missed by 0.1 ps at the register file's refused-request counter,
whose enable ran from PSEL into the counter's carry chain. The register file now arms that count
in the APB setup phase, and its slack is 438.9 ps.

The layout estimate misses the clock by 20.8 ps, on paths between units as before. Every unit
that has been laid out alone met the clock at both corners after routing (*Layout*, section
Results), but the units changed by the offline handshake have not been laid out again.

Two changes closed the paths of an earlier run, which missed by 259.5 ps. The register file
clears its read data by the address decode alone, so the range checks of written values no
longer sit on the read path. The gate selects the tag register of an allocated line from a
one-hot copy of the tail pointer, so no index decode sits between the merge decision and the
256 tag registers.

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

Measured with ``make synth-bist`` (medium effort, four threads, 12 s) on the RTL with the fetch
unit's stream-end fix:

==================  =======  ======  ========  ==============
Unit                Cells    Flops   Area um2  Worst slack ps
==================  =======  ======  ========  ==============
cpo_bist_fetch      15,840   4,436   2,344.9   398.6
cpo_bist_occ        936      157     116.5     1,143.0
cpo_bist_port       1,085    336     165.3     1,027.5
cpo_bist_regs       2,509    660     355.5     730.6
cpo_bist_resp       1,488    335     203.3     1,355.7
cpo_bist_seq        532      86      68.6      1,126.7
cpo_bist_stim       502      130     79.4      1,328.4
cpo_bist_top        32       0       2.3       917.3
Total               22,924   6,140   3,335.8   398.6
==================  =======  ======  ========  ==============

The netlist meets the clock with a worst slack of 398.6 ps over 6,492 timed endpoints, and the
layout estimate with 414.0 ps. The worst paths run through the fetch unit's shift-and-add
multiply that sizes the pattern stream (``size_low_reg`` to ``size_high_reg``). At 22,924 cells
the controller is well under the 40,000 cells up to which a block is laid out whole.

The first run missed the clock by 23.7 ps at two endpoints. The path ran from the offset bits of
the stream's end (``size_low_reg``) through the borrow, which fanned out to 35 loads, into the
36-bit subtract of the group count and the group counter of the fetch unit. The fetch unit now
loads the group count in one cycle and subtracts the registered borrow in the next, and the
clock was not relaxed.
