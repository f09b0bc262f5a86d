Layout
======

The block is placed and routed for ASAP7 with the stock OpenROAD-flow-scripts at 450 MHz.
The full design holds about 314,000 cells, far past the 40,000 above which a block is laid out
in parts, so every unit of ``cpo_pair`` and ``cpo_top`` is laid out on its own, and the pair
and the top are then laid out whole as well. Each run is synthesized first, then floorplanned, placed, given a
clock tree, routed and timed with extracted parasitics at the slow (``WC``) and the fast
(``BC``) corner. The gate buffers, the state image and the skew delay lines stay in the ASAP7
memory macros in every run that holds them. The router and its version are listed in ``tools/README.rst``.

Running layout
--------------

You need OpenROAD-flow-scripts with ``FLOW_HOME`` set to its ``flow`` folder, KLayout for the
GDS merge, and the synthesis tool and router of ``tools/README.rst``. Then run::

    make pnr

This lays out every run of ``PNR_RUNS`` in turn and prints the summary of all of them. A run
that fails does not stop the others, but the target fails. You can lay out one run with
``make pnr-RUN`` (for example ``make pnr-cpo_seq``), which prints the summary of that run, and
print the summary of runs already done with ``make pnr-report``.

================  ===============  ========================================================
Variable          Default          Meaning
================  ===============  ========================================================
``PNR_RUNS``      every run        Runs that ``make pnr`` lays out and sums up
``PNR_CORES``     4                Threads given to each step of the flow
``PNR_DIR``       ``build/pnr``    Folder of the runs, one subfolder each
``PNR_TARGET``    ``finish``       Last target of the flow
================  ===============  ========================================================

A run fails in these cases:

* Synthesis stops, relaxes the clock or drops a constraint.
* A step of the flow stops with an error.
* A net is left unrouted, or the router's final DRC report lists a violation.
* The setup or hold slack is negative at either corner.
* A report is missing, lacks a figure or has a line that the summary can't read. The summary
  then exits with code 2.

Every run writes into ``build/pnr/RUN``, where the flow's own folders are named after the run.

============================================  =================================================
File                                          Contents
============================================  =================================================
``synth/``                                    Netlist and tables of the run's synthesis
``flow.log``                                  Log of every step of the flow
``wall_seconds``                              Wall time of the flow, synthesis excluded
``results/asap7/RUN/base/6_final.v``          Routed netlist, without fillers and taps
``results/asap7/RUN/base/6_final.sdc``        Constraints as the final timing read them
``results/asap7/RUN/base/6_final.def``        Routed layout
``results/asap7/RUN/base/6_final.gds``        Merged GDS
``results/asap7/RUN/base/6_final.spef``       Extracted parasitics
``reports/asap7/RUN/base/6_figures.rpt``      Counts and slack per corner, read by the summary
``reports/asap7/RUN/base/5_route_drc.rpt``    The router's final DRC report
``reports/asap7/RUN/base/6_finish.rpt``       The flow's final timing report
============================================  =================================================

How a run is built
------------------

A run is synthesized by the same script as ``make synth``, with the module and parameters
that ``syn/asap7/units.mk`` gives it. Its netlist and constraints (``syn/cpo_top.sdc``, or
``syn/asap7/cpo_bist_top.sdc`` for the logic BIST controller) are then put where the flow
keeps the results of its own synthesis, and the flow starts at its floorplan. The
flow reads ``syn/asap7/config.mk``, the one configuration of every run, which picks the
module by the run's name.

===========================  ======================  ============================================
Setting                      Value                   Reason
===========================  ======================  ============================================
``CORNER``                   ``WC``                  Placement and repair work at the slow corner
``CORNERS``                  ``WC BC``               Setup and hold are timed at both corners
``CORE_UTILIZATION``         40                      Every run but the three below
\                            20                      ``cpo_cmp``, whose pins need more edge than
                                                     40 gives
\                            15                      ``cpo_gate_intake``, for the same reason,
                                                     with 1,505 pins
\                            3                       ``cpo_gate_read``, which takes the tag of
                                                     every line, over 10,000 pins
\                            1                       ``cpo_sync``, because the power straps need
                                                     a core of about 15 um
``PLACE_DENSITY``            0.60
``MACRO_PLACE_HALO``         2 2
``MACRO_PLACEMENT_TCL``      ``gate_macros.tcl``     ``cpo_gate``, places its macros in five
                                                     columns
\                            ``column_macros.tcl``   ``cpo_pair`` and ``cpo_top``, place their
                                                     macros in columns by unit
``MACRO_ROWS_HALO_X``        2                       Every other run
\                            6                       ``cpo_gate``, ``cpo_pair`` and
                                                     ``cpo_top``, for a wider channel at the
                                                     macro pins
``MACRO_ROWS_HALO_Y``        2
``HOLD_SLACK_MARGIN``        20 ps                   Routed parasitics come out a little worse
                                                     than the estimate that hold repair uses
``ADDITIONAL_LEFS``          five macros             LEF views of the RAM wrappers' macros
``ADDITIONAL_LIBS``          five macros             Liberty views of the same macros
``GDS_ALLOW_EMPTY``          ``fake.*``              The macros have no GDS of their own
``CPO_PRE_LAYOUT``           1                       Leaves ``rst_n`` untimed before placement
``PRE_CTS_TCL``              ``time_reset.tcl``      Port timing once the clock tree exists
``POST_FINAL_REPORT_TCL``    ``figures.tcl``         Writes the figures that the summary reads
===========================  ======================  ============================================

The per-run values are set in ``syn/asap7/units.mk`` (``PNR_UTILIZATION_RUN``,
``PNR_MACRO_PLACEMENT_TCL_RUN`` and ``PNR_MACRO_ROWS_HALO_RUN``). Because a unit laid out alone
has every port on its edge, its utilization is set by its pins, not by its cells, and says little about the full design.

The port delays are those of the Constraints section of the synthesis guide. Every port but
the clock has a maximum and a minimum delay of its own, inputs and outputs apart. Two things
change once the clock tree exists, and ``syn/asap7/time_reset.tcl`` makes both at the start of
the clock tree step.

Before placement the reset is one unbuffered net to every flop, so the constraints leave
``rst_n`` untimed while ``CPO_PRE_LAYOUT`` is 1, which the configuration sets for the flow.
Placement buffers the net, and the clock tree step takes the exception back. The repair after
the clock tree, the repair after global routing and the final timing all time ``rst_n`` as a
data input with the port delays, and the constraints written from the clock tree step on
(``4_cts.sdc`` and later) hold no exception on it. The false path from the interrupt inputs
stays, for the reason given in the constraints.

A unit laid out alone faces neighbors that sit at the leaves of the same clock tree in the
full design. The port delays therefore count from the clock's arrival at one register clock
pin of the unit (``-reference_pin``), which the step picks and prints in ``flow.log``. Counted
from the clock port, every input would need the whole insertion delay of the tree in hold
buffers, and every output would lose it from its setup budget. In a run that counted them that way, the
replicator grew from about 43,000 cells to 71,400, mostly in hold buffers on its inputs, and
still missed hold by 188 ps at ``WC``.

Runs and sizes
--------------

Every unit runs at full size where it stays near or under 40,000 cells. The replicator
(``cpo_rep``) has about 43,000 after synthesis and runs at full size. The gate (``cpo_gate``)
has about 87,000 at 256 lines, and fewer lines do not make it smaller, because the line
buffers of its drain and forwarding jobs do not depend on the line count. At 128 lines it has
92,000 cells after synthesis, and at 64 it has 76,000, but its line attributes (``u_attr``)
then fall into flops and the synthesized netlist misses the clock by 172 ps through them. The
gate is therefore laid out by its own units (``cpo_gate_dev``, ``cpo_gate_intake``,
``cpo_gate_read``, ``cpo_gate_drain`` and ``cpo_gate_fwd``), each at full size, and the whole
gate is laid out at full size as well.

The pair (``cpo_pair``, about 155,000 cells after synthesis) and the top (``cpo_top``, about
315,000) are laid out whole at full size as well, with their macros placed by hand (see
`Whole pair and top`_). The shared modules (the AXI register slice, the FIFO and the RAM
wrappers) are laid out only as parts of the units that contain them.

Reading the summary
-------------------

Cells are every placed instance but fillers, taps and macros, so they include the port
buffers, the clock tree and the hold buffers that layout adds. Area is the footprint of those
cells and the macros in square micrometers. A routed net is a signal or clock net with two or
more pins that has wires, out of every such net. DRC counts the violations in the router's
final report. Slack comes from the final timing with parasitics extracted from the routed
layout, at each corner apart, and the total is the sum of the negative slacks. The wall time
covers the flow alone.

Results
-------

Measured with ``make pnr-RUN`` for each run, and summed up with ``make pnr-report``, on a
shared machine with two to four threads a run and up to three runs at a time. The runs of
``cpo_cmp``, ``cpo_gate_read``, ``cpo_gate``, ``cpo_pair``, ``cpo_top`` and
``cpo_bist_top`` were made on the present RTL. The other units' RTL has not changed since
their runs below. All runs take the clock at 2,222 ps.

===================  =======  ======  ========  =======  ===  ======
Run                  Cells    Macros  Area um2  Nets     DRC  Wall s
===================  =======  ======  ========  =======  ===  ======
``cpo_sync``         101      0       14.9      119      0    144
``cpo_seq``          998      0       120.4     1,079    0    62
``cpo_cmp``          1,506    0       163.9     2,216    0    36
``cpo_axi_mux``      4,617    0       580.5     5,341    0    55
``cpo_ckpt``         5,825    4       3,617.4   6,350    0    61
``cpo_regs``         6,596    0       873.1     6,797    0    63
``cpo_align``        7,031    0       967.2     7,463    0    69
``cpo_log``          11,971   0       1,640.9   12,422   0    76
``cpo_gate_dev``     435      0       50.9      521      0    57
``cpo_gate_intake``  2,764    0       282.5     2,999    0    74
``cpo_gate_read``    26,243   0       2,897.3   35,609   0    64
``cpo_gate_drain``   11,834   0       1,700.1   12,486   0    84
``cpo_gate_fwd``     25,637   0       3,380.7   27,590   0    141
``cpo_rep``          48,658   8       7,132.6   51,919   0    119
``cpo_gate``         91,905   20      18,410.3  94,329   0    126
``cpo_pair``         168,903  32      32,404.5  174,509  0    181
``cpo_top``          351,739  64      66,128.0  362,576  0    531
===================  =======  ======  ========  =======  ===  ======

===================  ======  ===========  ===========  ==========  ==========
Run                  Corner  Setup worst  Setup total  Hold worst  Hold total
===================  ======  ===========  ===========  ==========  ==========
``cpo_sync``         WC      1,549.8      0.0          54.2        0.0
\                    BC      1,666.3      0.0          23.7        0.0
``cpo_seq``          WC      1,104.7      0.0          45.6        0.0
\                    BC      1,230.4      0.0          26.0        0.0
``cpo_cmp``          WC      1,205.9      0.0          38.3        0.0
\                    BC      1,501.2      0.0          26.0        0.0
``cpo_axi_mux``      WC      945.9        0.0          41.1        0.0
\                    BC      1,143.9      0.0          26.5        0.0
``cpo_ckpt``         WC      1,009.9      0.0          38.7        0.0
\                    BC      1,246.7      0.0          25.2        0.0
``cpo_regs``         WC      675.2        0.0          36.5        0.0
\                    BC      1,139.5      0.0          28.2        0.0
``cpo_align``        WC      1,221.3      0.0          47.2        0.0
\                    BC      1,278.9      0.0          27.3        0.0
``cpo_log``          WC      1,108.4      0.0          23.1        0.0
\                    BC      1,244.2      0.0          20.0        0.0
``cpo_gate_dev``     WC      1,126.8      0.0          49.9        0.0
\                    BC      1,236.0      0.0          34.4        0.0
``cpo_gate_intake``  WC      1,028.3      0.0          50.4        0.0
\                    BC      1,187.6      0.0          32.4        0.0
``cpo_gate_read``    WC      493.6        0.0          43.2        0.0
\                    BC      926.4        0.0          28.8        0.0
``cpo_gate_drain``   WC      1,029.2      0.0          39.3        0.0
\                    BC      1,191.5      0.0          22.1        0.0
``cpo_gate_fwd``     WC      578.2        0.0          40.6        0.0
\                    BC      963.0        0.0          32.2        0.0
``cpo_rep``          WC      888.4        0.0          31.8        0.0
\                    BC      1,120.8      0.0          20.8        0.0
``cpo_gate``         WC      724.5        0.0          25.2        0.0
\                    BC      1,048.3      0.0          20.1        0.0
``cpo_pair``         WC      721.4        0.0          44.5        0.0
\                    BC      1,208.4      0.0          19.7        0.0
``cpo_top``          WC      638.1        0.0          36.3        0.0
\                    BC      1,070.3      0.0          19.4        0.0
===================  ======  ===========  ===========  ==========  ==========

The logic BIST controller, laid out whole from its own file list and constraints with
``make pnr-cpo_bist_top`` on the present RTL:

================  ======  ======  ========  ======  ===  ======
Run               Cells   Macros  Area um2  Nets    DRC  Wall s
================  ======  ======  ========  ======  ===  ======
``cpo_bist_top``  24,460  0       3,491.1   25,008  0    102
================  ======  ======  ========  ======  ===  ======

================  ======  ===========  ===========  ==========  ==========
Run               Corner  Setup worst  Setup total  Hold worst  Hold total
================  ======  ===========  ===========  ==========  ==========
``cpo_bist_top``  WC      742.3        0.0          42.7        0.0
\                 BC      1,322.4      0.0          21.0        0.0
================  ======  ===========  ===========  ==========  ==========

Slack is in picoseconds. Every run passes: every net is routed, the router reports no DRC
violation, and no setup or hold slack is negative at either corner. The worst setup slack is
493.6 ps (``cpo_gate_read``, ``WC``), and the worst hold slack 19.4 ps (``cpo_top``, ``BC``).

Every routed netlist of these runs was proved equal to its RTL with ``make equiv-pnr-RUN``
(*Netlist sign-off*).

Whole gate
----------

Every pin of the ``fakeregfile_128x64`` macro is on its left edge, on ``M4``, 24 nm wide at a
pitch of 144 nm. The macro's own ``VDD`` and ``VSS`` stripes on ``M4`` begin 24 nm to the right
of the pins. ``syn/asap7/gate_macros.tcl`` places the 20 macros of the gate unmirrored in five
columns of four, each near the middle of a fifth of the core, so that every pin faces a channel
of standard cells and none faces the core edge. The data macros of bank 0 fill the first two
columns and those of bank 1 the last two, and the valid and attribute macros share the middle
one. The rows stop 6 um short of each macro on its left and right.

The x of each macro's origin is 0.122 um past a multiple of 0.144 um, so that no ``M3`` or
``M5`` track crosses a pin, and the router reaches the pins along ``M4`` from the left. Where a
track crossed the pins, the router dropped vias on them, next to the supply stripes, and most
columns kept hundreds of spacing violations. The y of the origin is a multiple of 2.16 um,
which is on the rows and puts every pin on an ``M4`` track. If you move the columns, keep both
rules.

The router reports its violation count after each of its passes. In the first three runs the
macro placer placed the macros. It put two columns at the core's left edge, the first with its
pins facing the edge, and mirrored some macros (``MY`` and ``R180``), whose pins then faced away
from the cells. Those three runs were stopped by hand, and the fourth was stopped by the router
once its count no longer fell.

=====================================  ======  ======  ======  ===============================
Gate run                               Passes  Lowest  Last    Kind of violation
=====================================  ======  ======  ======  ===============================
Macro placer, halo of 2 um             10      1,304   1,304   Spacing on ``M4`` at the pins
                                                               of mirrored macros
Macro placer, halo of 6 um             13      888     2,089   The same
Macro placer, halo of 6 um, mirrored   8       786     1,970   Same-net spacing on ``M4`` at
macros turned back                                             the pins of the two macro
                                                               columns nearest the core edge
Five columns, a track on each pin      10      2,328   5,734   Spacing and shorts on ``M4``
                                                               beside the pins of four of the
                                                               five columns
Five columns, no track on the pins     7       0       0       None
=====================================  ======  ======  ======  ===============================

The last two runs differ only in the x of the origins. In the fourth, an ``M3`` track crossed
each pin 9 nm and an ``M5`` track 12 nm from its left edge. Its first column, with the same
offsets, was routed along ``M4`` and had six violations, so a track on the pins does not always
draw vias onto them. The fifth run passed, and a second run with the same settings gave the
same figures. Its detailed route took 61 s.

Whole pair and top
------------------

The pair and the top are laid out whole at full size with ``make pnr-cpo_pair`` and
``make pnr-cpo_top``, from the same configuration and constraints as the units.
``syn/asap7/column_macros.tcl`` places the macros of each pair unmirrored in seven columns by
unit: the replicator's skew delay line (eight ``fakeregfile_32x46``), the gate in the five
columns of the whole gate, and the checkpoint unit's state image (four ``fakeram_256x64``). In
the top, the columns of ``g_pair[0]`` fill the lower half of the core and those of
``g_pair[1]`` the upper half.

Every signal pin of these two macros is on the left edge on ``M4``, with the same x extent as
in ``fakeregfile_128x64``, so the origin rules of the whole gate also keep ``M3`` and ``M5``
tracks off their pins and put each pin on an ``M4`` track. Note that the ``M4`` obstruction of
``fakeram_256x64`` covers its pins as well, and the router still reached them. A macro that
matches no column stops the floorplan, so a renamed wrapper or a new macro needs a column in
the script.

Both runs passed at the first attempt each time they were made, the latest on the present
RTL. In the first runs the router took at
most 2.95 GB for the pair and 5.72 GB for the top. The hold slack at ``BC`` is thin in both
(about 20 ps, against the 20 ps margin that hold repair aims for).

Known limits
------------

* The placement of the whole gate's macros relies on the ASAP7 track grid and on the pin
  layout of ``fakeregfile_128x64``. Another macro or platform needs the offsets worked out anew.
* The placement of the pair's and the top's macros goes by the instance names of the RAM
  wrappers.
* A unit that is laid out alone has every port on its edge. The read unit of the gate, with
  over 10,000 pins, needs a utilization of 3 percent, so its wire lengths do not stand for the
  full design.
* The gate-level tests run on the synthesized netlists only, so no routed netlist has been
  simulated.
