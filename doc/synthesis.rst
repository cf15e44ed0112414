Synthesis and timing
====================

The design is synthesized for the ASAP7 PDK with the OpenROAD flow scripts (ORFS), RVT standard cells and
one clock ``clk`` of 2441 ps (409.6 MHz). Setup is timed at the slow corner (WC: SS, 0.63 V, 100 C) and
hold at the fast corner (BC: FF, 0.77 V, 0 C), and the finished layouts are timed for both at both
corners. The flow is configured by ``syn/config.mk`` and constrained by ``syn/constraint.sdc``, the same
two files for the whole design and for each unit. ``make synth`` takes the whole design at full size
through Yosys synthesis, the flow's floorplan stage and, on request, later stages. ``make pnr`` lays out
the units of ``btm_dfe`` one at a time through the whole flow. A trial run synthesizes one unit with the
same cells and times it with OpenSTA to find long paths early.

The whole design has about 540,000 standard cells, and a build host with 24 GB of memory routes at most
about 60,000 ASAP7 cells (18 GB for the router). Every layout is therefore made unit by unit, each unit
at full size where the flow fits and otherwise at a reduced size, so that a layout checks the units'
timing with real clock trees and wires, and the routability of their macro floorplans. The paths between
units are only budgeted by the port delays of the constraints, because no layout of the whole design
times them.

Flow settings
-------------

``make synth`` runs the flow's ``synth`` target and then the targets named by ``SYNTH_STAGES``
(``floorplan`` by default) in ``build/flow/full``, with ``BTM_ROOT`` set to the repository and
``FLOW_HOME`` taken from the environment. The flow's own dependencies decide what is rerun, so
``SYNTH_STAGES="place cts"`` continues from an existing floorplan. ``make pnr`` runs the flow's
``finish`` target for each unit of ``PNR_UNITS``, or of ``UNIT`` when it is given, with ``DESIGN_NAME``
set to the unit, in ``build/flow/<unit>`` with the flow's output in ``build/flow/<unit>.log``. A unit's
size is ``BTM_SIZE_<unit>`` of ``syn/config.mk`` (its RTL defaults when there is none), passed to the
flow as ``VERILOG_TOP_PARAMS``. After each unit ``scripts/btm_flow_report.py`` reads its reports,
prints the unit's row of the results table and fails the target if a report or section is missing or
a goal is missed. Every unit is run even when an earlier one misses.

==============================  ===================================  ===================================================
Setting                         Value                                Reason
==============================  ===================================  ===================================================
``SYNTH_HDL_FRONTEND``          ``slang``                            SystemVerilog front end of Yosys
``SYNTH_ARGS``                  ``-noabc``                           mapping is done once, by the flow's timed ABC call
``VERILOG_DEFINES``             ``-D BTM_ASAP7``                     selects the macro mapping in ``btm_ram_core``
``VERILOG_FILES``               files of ``rtl/btm_dfe.f``           macros are black boxes from their Liberty files
``ABC_CLOCK_PERIOD_IN_PS``      2441                                 ABC maps for the real clock period
``CORNER``, ``CORNERS``         ``WC``, ``WC BC``                    setup at SS, hold at FF
``ADDITIONAL_LEFS``, ``_LIBS``  the five ``fakeram7`` macros used    macro views for the flow
``VERILOG_TOP_PARAMS``          ``BTM_SIZE_<unit>``                  reduced size of a unit too large to route here
``CORE_UTILIZATION``            40, 10 or 15 for a few units         a unit with many ports gets room for its pins
``PLACE_DENSITY``               0.55
``HOLD_SLACK_MARGIN``           25                                   see Layout unit by unit
``SETUP_SLACK_MARGIN``          25                                   see Layout unit by unit
``MACRO_PLACE_HALO``            2 2
``MACRO_PLACEMENT_TCL``         ``syn/macro_place.tcl``              macro columns, see Floorplan
``POST_PDN_TCL``                ``syn/pdn_post.tcl``                 whole design only, pins placed in the floorplan
``PLACE_PINS_ARGS``             no pins on the left and right edges  the same rule when placement moves the pins
``POST_FINAL_REPORT_TCL``       ``syn/corner_report.tcl``            figures of the layout at both corners
``GDS_ALLOW_EMPTY``             ``fake.*``                           the fake macros have no layout
``ADDER_MAP_FILE``              empty                                adders are left to ABC
``PRE_FLOORPLAN_TCL``           ``syn/floorplan_pre.tcl``            see below
``PRE_CTS_TCL``                 ``syn/cts_pre.tcl``                  port delays of a unit, see Constraints, and the
                                                                     hold buffers of the repair (Layout unit by unit)
``PDN_TCL``                     ``syn/pdn.tcl``                      the platform's grid with fewer M1 to M2 rail vias
==============================  ===================================  ===================================================

The fakeram macros have one Liberty file each, with a single corner, so the same file is read for both
corners.

Before placement the reset net is one unbuffered tree from the reset synchronizer to every flop (about
8,000 asynchronous set and reset pins), so its recovery and removal checks fail by tens of nanoseconds until
placement buffers it. ``syn/floorplan_pre.tcl`` turns recovery and removal checks off for the floorplan
stage only, so that the floorplan's timing repair and its report deal with data pins. The later stages of
the flow time the reset net in full.

Floorplan
---------

The core is square and sized by ``CORE_UTILIZATION``. At full size this gives a die of 718 um by
718 um. The macros are placed by ``syn/macro_place.tcl`` rather than by the flow's macro placer, which
then finds every macro placed and skips its own run (MPL-0017). The script sorts the macros by height
and then by instance name, so that the tiles of one RAM stay together, and stacks them from the bottom
of the core in columns. Each column goes to the left or the right core edge, whichever is less full.
The ``fakeram7`` pins are on the left edge of the cell, so the left columns are mirrored (``MY``) and
every column has its pins towards the centre of the core. Macros in one column are planned two rows
apart. ``place_macro`` then moves each macro by up to a row to align its pins with the routing tracks,
so the script reads back where it landed and raises the next macro until at least one row (0.27 um)
separates the two. Without that gap the ``fakeram7_128x64``, which is exactly 80 rows high, stood on the
macro below with its lowest read data pin within M4 spacing of that macro's blockage (Results). The
halos of one column still overlap, so no rows are left between its macros. Neighbouring columns are
10.8 um apart.

The power grid (``syn/pdn.tcl``) is the platform's (``grid_strategy-M1-M2-M5-M6.tcl``), with
followpin rails on M1 and M2, a VDD and VSS pair of M5 straps every 5.4 um and of M6 straps every
5.4 um, except for the vias between the two rail layers. The platform fills the whole overlap of each
M1 and M2 rail pair with cuts, 8.5 million V1 shapes on the final filter's 390 um die against
1.6 million shapes on every other layer together. The detailed router copies the fixed shapes of its
window into each of its workers and keeps batches of workers in memory, so on the large dies of the
units with many macros these cuts set its memory. ``syn/pdn.tcl`` places one cut every ten sites
(0.54 um), 0.61 million on the same die, which still ties the two rails together at every strap and
between them. The units laid out before this change (Results before the timing windows) have the
platform's grid. It connects the M4 rails of each
macro to the M5 straps, and the core straps stop at the edge of a 2 um halo around each macro. The rows
are cut 2 um around each macro as well (``MACRO_ROWS_HALO_X`` and ``_Y``). A followpin rail reaches the
grid only through a via to an M5 strap, or along the rail to a place where it has one.

With the flow's macro placer (``rtl_macro_placer``, about 20 minutes at full size) and a 2 um halo, the
power grid step stopped at 40 % and at 30 % utilization. In the 30 % run the placer put a row of ``fakeram7_256x256`` along the bottom edge with its top at
87.096 um, off the 0.27 um row grid. The first rail above that row, at 89.1 um, then overlapped the start
of the M5 straps at 89.096 um by a few nanometres, too little for a via, and other macro halos closed the
rail at both ends (147 um and 597 um). pdngen reported the rail as a remaining channel on M2 for VSS
(PDN-0178) and could not fit a repair strap into the halo (PDN-0179).

The column floorplan avoids such rails by construction. Within a column the halos overlap, so no rows
are left between macros, and every row segment next to a column runs on into a channel. A 10.8 um channel
(two strap pitches) keeps 6.8 um of rows, wider than one pitch and a strap pair, so every channel has at
least one whole VDD and VSS pair above its rows. In a trial of the same floorplan with narrower
channels, 4 um (no rows left) and 7 um (3 um of rows), pdngen also completed, so the margin of the
chosen spacing is not needed by the present macro set.

The power grid step warns 868 times (PDN-0110 and PDN-0195) that a via between a macro's M4 rail and an
M5 strap is left out. These are straps that cross the end of a macro's rails by less than a via width.
Every macro is wider than a strap pitch, so its rails are still connected by the straps over its
middle.

The 682 pins are placed by ``syn/pdn_post.tcl`` at the end of the floorplan, on the top and bottom edges,
because the macro columns take up the left and right edges. With every pin placed the flow skips its
first global placement (``3_1``), which exists only to place the pins. ``PLACE_PINS_ARGS`` keeps the
same edges when the flow places the pins again (``3_2``).

Constraints
-----------

The constraints are written once and select their port lists by the design's name (``DESIGN_NAME`` of
the flow). Every port but ``clk`` has a maximum and a minimum delay, given as a fraction of the period.
The fractions sit in a table of the file, with one row for the units and one for the whole design.

=====================  ===============================  ===============================
Ports                  Units, max and min               Whole design, max and min
=====================  ===============================  ===============================
synchronous inputs     30 % (732 ps), 1 % (24 ps)       30 % (732 ps), 5 % (122 ps)
asynchronous inputs    as above, false path             as above, false path
timing inputs          none, window below               none, window below
all outputs            30 % (732 ps), -1 % (-24 ps)     30 % (732 ps), -5 % (-122 ps)
=====================  ===============================  ===============================

In the whole design the ports of a unit are driven and sampled by flops of its neighbours, on the same
clock tree. A unit laid out on its own therefore takes its port delays from the clock at one of its own
flops (``-reference_pin`` of ``set_input_delay`` and ``set_output_delay``) and not from the ``clk`` port.
The analysis adds that flop's clock arrival at each corner and for each check, none while the clock is
ideal and the propagated arrival once the tree is built. Until clock tree synthesis the reference is
the first flop by name. ``syn/cts_pre.tcl`` then moves it to the flop of median clock latency at WC,
after the tree is built and before the flow's repair at clock tree synthesis, so that the hold repair
already sees the delays of the tree. The later stages read the constraints that the flow writes after
clock tree synthesis, which keep that reference. This serves as the virtual clock with the tree's
insertion delay that such a unit would otherwise need. A virtual clock takes one latency for all
corners and, without ``-source``, loses it once the clocks are propagated, while the reference pin
gives the tree's own arrival at WC and at BC with no value to keep up to date.

The maximum budgets leave 40 % of the period (976 ps) to the part of a path inside a unit. The two
minimum budgets are one promise seen from its two sides: an output holds its value for 24 ps after the
clock, and an input of the neighbour assumes exactly that. A flop and a port buffer take about 70 ps at
BC, so with the repair margin of 25 ps neither side of a port needs hold buffers. The whole design keeps
its delays at the ``clk`` pin and its minimum budgets of 5 %, because its ports are pins of the chip.

============================  ==============================================  ==========================
Design                        Asynchronous inputs                             Timing inputs
============================  ==============================================  ==========================
``btm_dfe``                   ``rst_n``, ``mod_data_a_i``, ``mod_data_b_i``   ``timepulse_i``,
                                                                              ``ptp_event_i``
``btm_timebase``              none                                            ``timepulse_i``
``btm_ptp``                   none                                            ``ptp_event_i``
``btm_modif``                 ``mod_data_a_i``, ``mod_data_b_i``              none
other units                   none                                            none
============================  ==============================================  ==========================

Every asynchronous input enters through a two-flop synchronizer (``btm_sync`` or ``btm_reset_sync``).
The instant of a modulator bit or of the reset release does not matter within a cycle, so no path from
those inputs is timed (a false path). The instant of a timing input enters a timestamp, so its path to
the synchronizer's first flop is held in a window by a maximum and a minimum delay (``set_max_delay``
and ``set_min_delay``). The input is launched at the clock of the reference flop with no input delay,
and the capture flop's own clock arrival and its setup and hold times enter the checks. The modulator
clock outputs leave within a window after the clock, set by their output delays.

==========================  ===============  ===================================================
Port                        Window           Reason
==========================  ===============  ===================================================
``ptp_event_i``             -50 to +100 ps   the port buffer and the flop's setup time take about
                                             60 ps at WC, the rest is left to clock skew
``timepulse_i``             -50 to +100 ps   as above, part of the ports' 0.25 ns of the
                                             timing budget (grid.rst, Timing budget)
``mod_clk_a_o``,            0 to 150 ps      every sample's instant follows these edges, the
``mod_clk_b_o``                              rest of the ports' 0.25 ns
==========================  ===============  ===================================================

In the whole design the windows start at the ``clk`` port, which holds while its clock is ideal, as in
``make synth``. With a propagated clock the tree's latency would enter both checks, and the whole design
would need its windows taken from the tree's insertion delay, as each unit takes its own from a
reference flop. The whole design is not taken through clock tree synthesis here.

These windows and the false paths are the only timing exceptions. At a unit's boundary
``rst_ni`` comes from the reset synchronizer of the top, so it is synchronous there and its recovery and
removal checks are timed. Every input but ``clk`` is driven by a ``BUFx2_ASAP7_75t_R``, the port buffer of
a neighbour, and every output carries 3.898 fF, the net load that the platform gives its mapping (a few
cell inputs and a short wire). The whole design takes the same drive and load, because its ports meet the
chip's own logic and pad drivers. In the whole design a minimum output delay of -122 ps asks for 122 ps of hold
at the receiver, which a flop driving an output port cannot give while the clock is ideal. The hold
repair at clock tree synthesis buffers these paths.

RAM macros
----------

``btm_ram_core`` maps every array over 4,096 bits to tiles of one of five ``fakeram7`` macros, chosen by
depth (64, 128 or 256 rows, otherwise 2,048) and by width at 256 rows (at least 128 bits take the 256-bit
macro). Smaller arrays stay flops. Read data of a tile row is selected by the row of the last read. At full
size the design contains 63 macros:

==================  =====================================================  ==========================  ======
Unit                RAM                                                    Macro                       Tiles
==================  =====================================================  ==========================  ======
``btm_modif``       ``u_detect.u_state``                                   ``fakeram7_256x34``         2
``btm_sinc``        ``u_state_ram``                                        ``fakeram7_256x256``        1
``btm_droop``       ``u_window_ram``                                       ``fakeram7_256x256``        3
``btm_halfband``    ``u_datapath.g_hb_ram[0..4]`` (H1 to H5 windows)       ``fakeram7_256x256``        2 each
``btm_halfband``    ``u_datapath.u_h6_ram``                                ``fakeram7_256x256``        3
``btm_pair``        ``g_pair.u_combiner.u_state_ram``                      ``fakeram7_128x64``         1
``btm_token_gen``   ``u_fifo.u_ram`` (context FIFO)                        ``fakeram7_128x64``         6
``btm_resampler``   ``u_history.g_bank[0..3]``                             ``fakeram7_2048x39``        1 each
``btm_resampler``   ``u_mac.u_even``, ``u_mac.u_odd``                      ``fakeram7_2048x39``        2 each
``btm_resampler``   ``g_setup[0..1].u_setup``                              ``fakeram7_256x34``         2 each
``btm_final_fir``   ``g_hist[0..1].u_hist`` (history, two banks)           ``fakeram7_2048x39``        8 each
``btm_final_fir``   ``g_coef[0..1].u_coef`` (coefficients)                 ``fakeram7_256x34``         1 each
``btm_final_fir``   ``u_buffer.g_bank[0..1].u_ram`` (input buffer)         ``fakeram7_64x256``         1 each
``btm_framer``      ``u_fifo.g_bank[0..1].u_bank`` (record FIFO)           ``fakeram7_2048x39``        2 each
``btm_test``        ``u_count.u_ram``                                      ``fakeram7_256x34``         1
==================  =====================================================  ==========================  ======

By macro this is 28 ``fakeram7_2048x39``, 17 ``fakeram7_256x256``, 9 ``fakeram7_256x34``, 7
``fakeram7_128x64`` and 2 ``fakeram7_64x256``. The context FIFO took five ``fakeram7_128x64`` until its
entry grew from 310 to 350 bits with the drift per tick. The table leaves out the RAMs of the pair
estimator (``btm_pair_lms``), which the full-size ``make synth`` maps as well. The present full-size run
reports 70 macros (Whole design), 14 of them ``fakeram7_128x64``, seven more than the table. The
difference is taken to be the estimator's tiles, which have not been traced to its instances. The
test unit's sine table (512 x 61 bits) is read by Yosys as a ROM, so ``SYNTH_MEMORY_MAX_BITS`` is raised
to 32,768 in ``syn/config.mk``. Every RAM above 4,096 bits is a macro through the RAM wrapper, so only
constant tables pass the raised limit.

Commands
--------

The full-size run, with three threads for the flow, and its continuation through placement and clock
tree synthesis::

   make synth JOBS=3
   make synth JOBS=3 SYNTH_STAGES="place cts"

Note that ``syn/macro_place.tcl`` is a dependency of the flow's macro placement step, so an edit to it
reruns the layout from the floorplan on.

The layout of every unit in turn, of one unit, and of two units with four threads for the flow::

   make pnr JOBS=4
   make pnr UNIT=btm_timebase JOBS=4
   make pnr UNIT="btm_local_cfg btm_modif" JOBS=4

The flow's dependencies are files, so a unit is laid out again from the start only after its folder
``build/flow/<unit>`` has been removed.

A trial run of one unit, with its parameters and a folder name (results in ``build/syn/<name>/<unit>``)::

   syn/unit_run.sh btm_sinc "NumStreams 4" small
   syn/unit_run.sh btm_final_fir "NumChannels 128 MaxTaps 256" full

``syn/unit_synth.tcl`` reads the design with ``read_slang -D SYNTHESIS -D BTM_ASAP7``, runs ``synth
-flatten`` with the flow's Kogge-Stone carry map, maps flops to the SS sequential library and logic with
ABC (the flow's speed script at a 2441 ps target, same driver, load and excluded cells as the flow).
``syn/unit_timing.tcl`` times the netlist in OpenSTA with the SS and FF libraries, an ideal clock and no
wire load. Inputs and outputs carry no delay there, so only paths between flops and macros are timed. The
same script times the flow's netlist when ``BTM_NETLIST`` names it.

``syn/flow_timing.tcl`` reports a stage of the flow at both corners, data pins only, through the flow's
``run`` target (``BTM_STAGE`` selects the stage, ``2_floorplan`` by default)::

   make -C build/flow/full -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk BTM_ROOT=$PWD \
       run RUN_SCRIPT=$PWD/syn/flow_timing.tcl

Results
-------

Trial runs per unit
~~~~~~~~~~~~~~~~~~~

Both tables come from ``syn/unit_run.sh`` (Commands), run on each unit with those of the parameters
named above that it has. Slack is the worst register-to-register slack in ps, setup at SS and hold at
FF, with ideal clock and no wire load. Areas are in square micrometres. No unit has a failing path at
either size.

At small size (NumStreams 4, NumChannels 2, NumModulators 2, MaxTaps 64) no array is large enough for a
macro, so every RAM is flops:

==================  ==========  ======  ===========  ===========  ==========
Unit                Std cells   Flops   Cell area    Setup (SS)   Hold (FF)
==================  ==========  ======  ===========  ===========  ==========
``btm_timebase``    4,221       991     686          1436         31
``btm_regs``        9,197       1,307   1,235        1505         31
``btm_modif``       7,768       1,600   1,172        1682         29
``btm_sinc``        12,550      1,862   1,728        1429         28
``btm_droop``       36,211      6,905   5,423        1669         28
``btm_halfband``    94,575      19,037  13,800       1493         29
``btm_pair``        16,214      2,935   2,333        1226         31
``btm_final_fir``   43,401      8,552   6,377        1633         40
``btm_framer``      41,160      9,199   6,315        1507         33
==================  ==========  ======  ===========  ===========  ==========

At full size (NumStreams 256, NumChannels 128, NumModulators 2, MaxTaps 256):

==================  ==========  ======  ======  ===========  ===========  ===========  ==========
Unit                Std cells   Flops   Macros  Cell area    Macro area   Setup (SS)   Hold (FF)
==================  ==========  ======  ======  ===========  ===========  ===========  ==========
``btm_timebase``    4,221       991     0       686          0            1436         31
``btm_regs``        42,146      7,619   0       5,970        0            1307         31
``btm_modif``       94,008      16,482  2       12,963       731          1627         10
``btm_sinc``        9,394       1,168   1       1,254        2,752        1381         14
``btm_droop``       20,249      3,086   3       2,981        8,256        1750         14
``btm_halfband``    37,799      5,988   13      5,196        35,774       1579         15
``btm_pair``        15,996      2,788   1       2,268        344          1224         10
``btm_final_fir``   17,242      2,416   20      2,327        57,428       1518         18
``btm_framer``      5,012       946     4       719          13,415       1677         26
==================  ==========  ======  ======  ===========  ===========  ===========  ==========

The worst paths at full size are the reciprocal iteration of the pair combiner
(``u_recip.quotient_q`` to ``u_recip.step_q``, 20 levels), the event counters of the registers (write
decode into the 32-bit increment, 19 to 20 levels) and the sinc between its fourth and fifth pipeline stages (20 levels).
Note that the small builds are larger than the full ones in four units, because their RAMs are flops.

Whole design
~~~~~~~~~~~~

``make synth SYNTH_STAGES="floorplan place" JOBS=2`` at full size (NumChannels 128, NumModulators 2,
MaxTaps 256) of the present RTL, on two cores of a host shared with unit layouts and simulations, took
9,519 s (2 hours 39 minutes) with a peak of 8.7 GB and gave:

===============================  ==================================================
Quantity                         Value
===============================  ==================================================
Standard cells and macros        540,661, 70 of them macros (14 ``fakeram7_128x64``, 28
                                 ``fakeram7_2048x39``, 17 ``fakeram7_256x256``, 9
                                 ``fakeram7_256x34``, 2 ``fakeram7_64x256``)
Flops                            85,800
Floorplan                        setup 470 ps at WC
Resizing, ``3_4``                setup 21 ps at WC
Detailed placement, ``3_5``      setup 84 ps at WC (worst path from the pair estimator's pipeline
                                 register into its squarer), hold -59 ps at BC on 257 endpoints,
                                 13 slew violations of up to 2.1 ps
===============================  ==================================================

As below, the slacks use an ideal clock and parasitics estimated from placement, and the hold failures,
output ports among them, are left to the repair after clock tree synthesis. The minimum period the report gives
after detailed placement is 2,357 ps, within the 2,441 ps of 409.6 MHz.

The earlier run below, on one core of a machine shared with other jobs, was of the design before the
write register of the final filter's input buffer (about 1,200 cells at full size, 16,779 to 18,015 in
the unit's own synthesis) and before the drift, pair, resampler and register changes.

===============================  ==================================================
Quantity                         Value
===============================  ==================================================
Standard cells                   520,598 after synthesis
Flops                            83,790 (15,788 with asynchronous reset)
Macros                           69
Standard cell area               71,800 um2
Macro area (Liberty)             151,500 um2
Synthesis run time               54 min, 2.1 GB peak memory
Floorplan, ``2_1`` to ``2_4``    setup 518 ps at WC, 40 % utilization, 13 min, 3.0 GB
Global placement, ``3_3``        setup 159 ps at WC, 81 min, 8.4 GB
Resizing, ``3_4``                setup 159 ps at WC, 16 min, 4.1 GB
Detailed placement, ``3_5``      setup 195 ps at WC, hold -60 ps, 593,320 cells, 20 min, 5.9 GB
===============================  ==================================================

Slacks use an ideal clock, and those after placement parasitics estimated from it. The floorplan's
repair inserted 40,090 buffers on 6,198 nets before its figure was taken, and the cell count after
detailed placement includes those buffers and the tap cells. The 256 hold failures after detailed
placement are output ports (the modulator resets among them), which ask for 122 ps of hold at the
receiver while the clock is still ideal, and are left to the repair after clock tree synthesis.

``make synth`` at full size (NumChannels 128, NumModulators 2, MaxTaps 256) with every unit, the pair
estimator included. The run was made before the register unit's registered APB address, the test unit's
word-bound injection and the resampler's start strobe were added, so its figures are of the design
without those changes. The machine was shared with other jobs, so the run times are long by an unknown
factor.

===============================  ============================
Quantity                         Value
===============================  ============================
Standard cells                   520,249
Flops                            83,181 (15,516 with asynchronous reset)
Macros                           69
Standard cell area               71,600 um2
Macro area (Liberty)             151,500 um2
Synthesis run time               40 min, 2.1 GB peak memory
Floorplan, ``2_1`` to ``2_4``    setup 394 ps, hold -84 ps, 41 % utilization, 32 min, 3.0 GB
===============================  ============================

The pair estimator adds about 130,000 cells and 21,000 flops to the design before it (389,987 cells,
62,302 flops and 62 macros). At the end of the floorplan the worst setup path runs inside the estimator,
from its pipeline into the partial products of its squarer, and the hold failures are the output ports,
which ask for 122 ps of hold at the receiver while the clock is still ideal. Placement of this design
was started and stopped before global placement had finished, to leave the machine to the simulations.

The resampler was also synthesized on its own at full size (resampler.rst): 76,741 cells, 12,100 flops and
871 ps of setup slack at SS, the worst path being the tick length into the group delay partial product.

Layout at full size
~~~~~~~~~~~~~~~~~~~

The layout below is of the design before the pair estimator. The floorplan was run with ``make synth
JOBS=3``, and the placement by the flow's ``place`` target in the same folder, which is what ``make synth SYNTH_STAGES=place`` runs. The machine was shared with other
jobs, so the run times are long by an unknown factor. Slack is the flow's own report at the end of each
step, setup at SS and hold at FF, with an ideal clock. Cells are all instances, including macros, tie
cells, tap cells and end caps. Utilization is instance area over core area, macros included.

=============================  ==========  =========  =======  ===========  ========  ======
Step                           Setup (ps)  Hold (ps)  Cells    Utilization  Run time  Memory
=============================  ==========  =========  =======  ===========  ========  ======
Floorplan, ``2_1`` to ``2_4``  427         -84        473,200  41 %         7 min     2.3 GB
Global placement, ``3_3``      -295        -59        464,814  41 %         86 min    7.0 GB
Resizing, ``3_4``              -295        -59        464,948  41 %         9 min     3.3 GB
Detailed placement, ``3_5``    -267        -59        464,948  41 %         13 min    4.8 GB
=============================  ==========  =========  =======  ===========  ========  ======

Most of the global placement time went into routability: the placer inflated cells in 23 rounds until its
weighted congestion estimate fell from 1.39 to 1.008. The reset tree is buffered during placement, and
its recovery check then passes with more than 900 ps. Resizing repairs slew and capacitance only (134
buffers on 77 nets) and leaves the slack as it was, because the flow repairs setup and hold at clock tree
synthesis.

The worst setup path after placement runs from ``paddr[2]`` into the group delay read of the registers
(-267 ps after detailed placement, -14.4 ns in total). The pins were placed at the end of the floorplan,
before any cell had a position, so the APB pins are not near the register block and the path crosses
about 340 ps of repeaters before the address decode. The path had 427 ps of slack without wires. Placing
the APB pins next to the registers, or placing the pins again after a first global placement, should
recover it. The worst hold slack (-59 ps) is still the output ports against their -122 ps minimum output
delay with an ideal clock, which is left to the hold repair after clock tree synthesis.

The register unit has since been changed so that this path ends earlier. ``paddr`` now goes only
through the address decode into the address and index registers of the setup cycle, and the read
multiplexer and the group delay RAM take their address from those registers, at the cost of one more
wait state on reads (interface.rst, APB timing). The figures above are of the design before that
change, and the layout has not been repeated since.

Reduced size of the whole design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At NumChannels 2, NumModulators 2 and MaxTaps 64 the whole design was run as a trial
(``syn/unit_run.sh btm_dfe "NumChannels 2 NumModulators 2 MaxTaps 64" reduced``) on an earlier
version of the design. It has 238,510 standard cells and 48,861 flops, more than at full size, because no
array reaches the 4,096 bits of a macro and every RAM becomes flops. Its worst register-to-register slack
is 1095 ps for setup at SS and 28 ps for hold at FF. The halfband alone has 37,799 standard cells at full
size, where its RAMs are macros, and its datapath does not shrink with the channel count. No reduced
build of the whole design comes near the 60,000 cells that such a host routes, so layout is done unit by
unit.

Layout unit by unit
~~~~~~~~~~~~~~~~~~~

``make pnr`` takes each unit instantiated in ``btm_dfe`` through the flow's ``finish`` target, with the
unit as ``DESIGN_NAME`` and the same configuration, constraints, macros and clock as the whole design.
The goal for each unit is every net routed, no violation left by the detailed router, and no negative
setup or hold slack at WC or BC, timed with the parasitics extracted by OpenRCX and a propagated clock.

A unit's core is square and sized by ``CORE_UTILIZATION``, 40 % by default. The pins go on the top and
bottom edges, because the macro columns of ``syn/macro_place.tcl`` take the left and right edges, and the
flow places them after its first global placement (``3_1`` and ``3_2``), so each pin lies near its logic.
Two units have many ports for their area and get a sparser core, so that their pins fit along two edges:
``btm_local_cfg`` (161 port bits, 10 %) and ``btm_timebase`` (1,098 port bits, 15 %).

The hold repair at clock tree synthesis and after global routing uses the parasitics estimated from
placement and global routing. In the first layout of ``btm_local_cfg``, repaired to 0 ps, five output
ports failed hold at BC by up to 7 ps once the extracted parasitics were read. Repair therefore leaves a
margin of 25 ps for hold and for setup (``HOLD_SLACK_MARGIN`` and ``SETUP_SLACK_MARGIN``). This margin
changes only how far the flow repairs, not what is checked.

``syn/corner_report.tcl`` runs after the flow's final report, in the same OpenROAD run, and writes
``btm_corners.rpt`` to the unit's report folder: the worst setup and hold slack and the number of failing
endpoints at each corner, the counts of standard cells (fill, tap and end cap cells left out), macros and
signal nets, the number of signal nets with two or more pins and no routed wire, and the hold buffers
of the flow's repair (instances named ``hold``). These are counted in all, in the fan-out of the inputs
up to the first register or macro, and on the one path from an input that has the most, among the worst
hold paths at BC from the inputs into each endpoint (with the input's name). The flow's own
``6_finish.rpt`` takes the worst of both corners. ``scripts/btm_flow_report.py`` reads
``btm_corners.rpt``, checks that ``6_finish.rpt`` holds its timing sections, takes the router's last
violation count from its log and its report ``5_route_drc.rpt``, and adds up the run times of the
stage logs. A missing report, section or count fails the check, and so does a missed goal.

Units and sizes
^^^^^^^^^^^^^^^

A unit runs at full size when its trial synthesis (or the flow's synthesis) stays well below the 60,000
cells that such a host routes, and otherwise at the size of ``BTM_SIZE_<unit>`` in ``syn/config.mk``.
The pair estimator and the resampler do not get much smaller with fewer channels: their datapaths do not
depend on the channel count, and below a certain size their RAMs fall under 4,096 bits and become flops.

==================  =====================================  ============  ============================
Unit                Size                                   Trial cells   Reason
==================  =====================================  ============  ============================
``btm_modif``       NumChannels 8, NumModulators 2         15,778        94,008 at full size
``btm_resampler``   NumChannels 16, NumModulators 2        49,679        76,741 at full size
``btm_pair``        NumChannels 2, NumModulators 2         62,797        about 146,000 at full size
other units         full size (RTL defaults)
==================  =====================================  ============  ============================

Trial cell counts are from ``syn/unit_run.sh`` at the sizes given. The modulator interface has 43,063
cells at NumChannels 32, and the resampler 69,133 at NumChannels 4, where its history RAMs are flops.
The pair has 103,475 at NumChannels 16. The modulator interface at NumChannels 32 would fit the memory
of such a host, but its layout would take several hours on the shared machine, so eight channels were
chosen. The resampler and the pair have no size that fits in the memory left to one layout on such a
host.

The flow's own synthesis, the first stage of ``make pnr``, gives the sizes of the units at the time of
each unit's layout. The final filter's count is that of the present RTL, with the write register of its
input buffer (16,779 before it). Its counts are of standard cells before placement, so they leave out
the buffers of timing repair and the tap and end cap cells.

==================  =================  ============  =========================
Unit                Size               Std cells     Macros
==================  =================  ============  =========================
``btm_sinc``        full               10,246        1 ``fakeram7_256x256``
``btm_modif``       NumChannels 8      15,857        none
``btm_final_fir``   full               18,015        20
``btm_droop``       full               20,039        3 ``fakeram7_256x256``
``btm_halfband``    full               38,092        13 ``fakeram7_256x256``
``btm_token_gen``   full               25,311        5 ``fakeram7_128x64``
``btm_test``        full               37,585        1 ``fakeram7_256x34``
``btm_timebase``    full               20,063        none
==================  =================  ============  =========================

Results with the timing windows
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The units below were laid out on the present RTL and constraints, with the windows of the timing ports
and the modulator clocks and a drive and a load on every port (Constraints), by ``make pnr
UNIT=<unit>`` with ``JOBS`` of 2 to 4, pinned to six cores of an 8-core host beside other layouts and a
CI run. ``scripts/btm_flow_report.py`` checked each on unrounded slacks and failing endpoints. Slacks
are in ps to 0.1 ps, and the other columns are as in the next section.

==================  ======  ======  ==================  ======  ======  ======  =====  =====  ===  =========  ======
Unit                Size    Cells   Hold buffers        Macros  Setup   Setup   Hold   Hold   DRC  Wall time  Memory
                                                                WC      BC      WC     BC
==================  ======  ======  ==================  ======  ======  ======  =====  =====  ===  =========  ======
``btm_local_cfg``   full    471     0 (0, 0)            0       1269.8  1503.3  47.7   31.9   0    2.6 min    1.2 GB
``btm_sinc``        full    10,543  13 (6, 1)           1       534.5   771.6   68.8   18.7   0    18.6 min   3.3 GB
``btm_ptp``         full    39,974  44 (26, 1)          0       40.0    70.5    32.3   24.5   0    40.8 min   9.0 GB
``btm_timebase``    full    30,043  391 (380, 1)        0       34.6    71.8    34.9   21.1   0    65.9 min   7.8 GB
``btm_modif``       C = 8   16,710  8 (6, 1)            0       -9.3    77.8    48.8   26.9   0    27.5 min   4.0 GB
``btm_pair``        C = 2   61,648  174 (174, 1)        0       102.6   661.1   26.2   19.3   0    62.4 min   13.2 GB
==================  ======  ======  ==================  ======  ======  ======  =====  =====  ===  =========  ======

The worst setup paths of ``btm_ptp`` and ``btm_timebase`` at WC are the windows of ``ptp_event_i`` and
``timepulse_i``. Taken from the slacks of the window checks at both corners, the layouts hold
``ptp_event_i`` to -16 to +63 ps and ``timepulse_i`` to -13 to +65 ps. ``btm_modif`` misses the
modulator clocks' window at WC: ``mod_clk_a_o`` leaves 159.3 ps and ``mod_clk_b_o`` 154.6 ps after the
reference clock, through the asynchronously reset flop (101 ps from clock to output at WC), an
inverter and the port buffer. At BC both lie 74.6 ps or more inside the window. The time
base's wall time includes about 20 minutes for which its detailed router was paused for memory. The
pair's first detailed routing was ended by the host's out-of-memory handler at 13.1 GB, while another
router and a CI run's builds shared the host. The second run continued from the first run's global
route, and its row sums the stage logs of both.

``btm_regs`` went through global routing on the present RTL and constraints (``make pnr-grt``) with
48,440 cells and 86 hold buffers and no failing endpoint: 75.4 ps of setup at WC, 813.8 ps at BC, and
46.5 ps and 30.6 ps of hold, on parasitics estimated from the global route. Its detailed routing was not
run, for time.

Results before the timing windows
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The units below were laid out with the port delays referred to their own clock tree and minimum
budgets of 1 % (Constraints), and with a row between stacked macros. Slacks are in ps, with extracted
parasitics and a propagated clock. Cells are standard cells without fill, tap and end cap cells. Hold
buffers are those of the flow's repair at clock tree synthesis and after global routing, in all and, in
parentheses, those in the fan-out of the inputs and the most on one hold path from an input
(``btm_corners.rpt``). The report first counted both pins of each buffer on that path, so the counts
of one path given here for the earlier runs are half the reported figure. The wall time is the sum of
the flow's stage logs, pinned to six cores beside other jobs, and includes the time a flow was paused
for memory. Peak memory is the largest of the stage logs, which is the detailed router's in every
finished run.

The first five units were run with the platform's power grid and with the repair's hold buffers built
from ``BUFx2``, before ``syn/pdn.tcl`` and the hold cells of ``syn/cts_pre.tcl``. The local
configuration unit, the framer and the sinc ran with ``make pnr UNIT=<unit> JOBS=3``, and the time
base and the token generator on their present RTL through the flow's ``grt`` target and then its
``finish`` target with ``NUM_CORES=2``, which is what ``make pnr UNIT=<unit> JOBS=2`` runs, in two
steps so that only one detailed router ran at a time. ``scripts/btm_flow_report.py`` then checked each.

==================  ======  ======  ==================  ======  =====  =====  =====  =====  ===  =========  ======
Unit                Size    Cells   Hold buffers        Macros  Setup  Setup  Hold   Hold   DRC  Wall time  Memory
                                                                WC     BC     WC     BC
==================  ======  ======  ==================  ======  =====  =====  =====  =====  ===  =========  ======
``btm_local_cfg``   full    471     0 (0, 0)            0       1276   1506   43     31     0    3.9 min    1.5 GB
``btm_framer``      full    5,193   163 (11, 5)         4       727    896    47     29     0    34.3 min   9.7 GB
``btm_sinc``        full    10,579  50 (14, 2)          1       586    790    39     16     0    31.4 min   4.9 GB
``btm_timebase``    full    26,020  391 (373, 3)        0       921    1329   33     22     0    91.6 min   10.3 GB
``btm_token_gen``   full    43,782  696 (696, 4)        6       702    1203   38     7      0    81.8 min   13.7 GB
==================  ======  ======  ==================  ======  =====  =====  =====  =====  ===  =========  ======

The pair, the droop filter, the modulator interface, the resampler and the test unit were then laid
out on the same RTL with ``syn/pdn.tcl`` and the hold cells. The pair ran with ``make pnr UNIT=btm_pair
JOBS=4`` and the others with ``make pnr-grt UNIT=<unit> JOBS=2`` (the resampler with ``make pnr
UNIT=btm_resampler JOBS=3``) and then ``make pnr UNIT=<unit> JOBS=2``, which continues from the global
route. Up to two detailed routers ran together, beside the long tier, on an 8-core host.

==================  ======  ======  ==================  ======  =====  =====  =====  =====  ===  =========  ======
Unit                Size    Cells   Hold buffers        Macros  Setup  Setup  Hold   Hold   DRC  Wall time  Memory
                                                                WC     BC     WC     BC
==================  ======  ======  ==================  ======  =====  =====  =====  =====  ===  =========  ======
``btm_pair``        C = 2   61,865  204 (204, 1)        0       215    676    22     22     0    75.9 min   13.4 GB
``btm_droop``       full    20,480  781 (40, 2)         3       649    828    57     10     0    45.2 min   5.8 GB
``btm_modif``       C = 8   16,708  11 (10, 1)          0       870    1316   38     27     0    29.7 min   4.7 GB
``btm_resampler``   C = 16  48,824  265 (222, 1)        8       270    748    48     23     0    85.7 min   13.2 GB
``btm_test``        full    39,846  26 (5, 1)           1       385    1091   38     0      0    79.0 min   8.6 GB
==================  ======  ======  ==================  ======  =====  =====  =====  =====  ===  =========  ======

The pair at NumChannels 2 has no macro and a core of 22,326 um^2. Its worst setup path at WC runs
inside the estimator, from its input pipeline into the squarer (``u_lms.u_square.high_wide``), and its
router took 13.4 GB, well under the whole memory that the trial synthesis had suggested. The droop
filter's worst setup path at WC runs through the unit from ``in_i`` to ``in_ready_o``, and its worst
hold path at BC ends at a write data pin of its first window RAM macro (10 ps). The modulator
interface's worst setup path at WC runs from ``inst_cfg_i`` into the detector's pipeline, and its worst
hold path at BC lies inside a bitstream synchronizer. The resampler, whose earlier global route missed
setup at WC by 6 ps, now has 270 ps there, on a path from ``cfg_gen_i`` into the pass offset register.

The final filter and the halfband were then run with ``syn/pdn.tcl`` and the hold cells, from their
synthesis through global routing (the flow's ``grt`` target with ``NUM_CORES=2``). Their slacks are
from the global route, timed with a propagated clock and parasitics estimated from the global route by
``syn/grt_report.tcl``, the script that ``make pnr-grt UNIT=<unit>`` runs (here run by hand through the
flow's ``run`` target, before that target existed), so they rest on estimated parasitics, and their
cells are counted at that stage. Neither has a finished layout.

==================  ======  ======  ==================  ======  =====  =====  =====  =====  =============  ===============
Unit                Size    Cells   Hold buffers        Macros  Setup  Setup  Hold   Hold   To global      Router memory
                                                                WC     BC     WC     BC     routing
==================  ======  ======  ==================  ======  =====  =====  =====  =====  =============  ===============
``btm_final_fir``   full    21,354  795 (560, 4)        20      492    1167   83     26     22.1 min       8.0 GB, halfway
                                                                                                           through its first
                                                                                                           pass
``btm_halfband``    full    41,133  598 (93, 1)         13      500    1109   29     25     44.4 min       not run
==================  ======  ======  ==================  ======  =====  =====  =====  =====  =============  ===============

With the platform's grid and the ``BUFx2`` repair the final filter had 22,993 cells and 2,434 hold
buffers after global routing, with 514 ps of setup slack at WC, and its detailed router grew to
19.9 GB in its second pass and was ended by the host's out-of-memory handler (13.3 GB with the earlier
constraints). The halfband had 41,810 cells and 1,275 hold buffers, with 503 ps at WC, and its detailed
routing was stopped at about 16 GB. On the same global route of the final filter, the router with the
platform's grid took 6.7 GB at a tenth of its first pass and was ended at 7.2 GB soon after, while
with ``syn/pdn.tcl`` it took 3.6 GB at a tenth, 6.3 GB at a fifth, 7.5 GB at half (3,518 violations)
and 8.0 GB at most, and its pin access took 2.3 minutes instead of 5.5. That run was ended at half its
first pass, when a synthesis and another unit's router beside it left the host under 0.4 GB free, so
whether the router finishes within the memory of such a host is not shown. Global routing is not the
limit: it uses 3 % of the final filter's resources and 12 % of the halfband's, with no overflow.

The final filter was then laid out at a reduced size, as the pair, the modulator interface and the
resampler are, because its full-size detailed router grew past the memory of these hosts in both of
its attempts. NumChannels 16 with MaxTaps 256 keeps the two history banks as one ``fakeram7_2048x39``
each and the coefficient banks as one ``fakeram7_256x34`` each, and the two 166.6 um tall history
macros set the core's height, so ``CORE_UTILIZATION`` is 28 % for this unit (``BTM_UTIL_btm_final_fir``)
instead of 40 %, which gave a 162 um core that the macros did not fit. It ran alone on the host with
``make pnr UNIT=btm_final_fir JOBS=4``.

==================  ======  ======  ==================  ======  =====  =====  =====  =====  ===  =========  ======
Unit                Size    Cells   Hold buffers        Macros  Setup  Setup  Hold   Hold   DRC  Wall time  Memory
                                                                WC     BC     WC     BC
==================  ======  ======  ==================  ======  =====  =====  =====  =====  ===  =========  ======
``btm_final_fir``   C = 16  20,858  129 (89, 2)         4       955    1360   36     29     0    45.4 min   10.4 GB
==================  ======  ======  ==================  ======  =====  =====  =====  =====  ===  =========  ======

Every one of its 20,725 nets is routed. The input write register of the final filter's buffer, which had
drawn up to 28 hold buffers a bit from skew inside the unit's tree on the earlier constraints and four
after global routing on the present ones, now carries at most two on one input path, so the clock tree
options and the register's placement were left as they are. Whether a larger size (NumChannels 32)
would stay within about 16 GB of router memory was not tried.

The halfband was run once at NumStreams 64 with ``make pnr UNIT=btm_halfband JOBS=6``. Each of its
13 window RAMs is one ``fakeram7_64x256`` at any stream count up to 64, so the reduced size keeps every
macro and most of the die. After global routing it had 45,151 cells, 323 ps of setup slack at WC after
the repair (estimated parasitics) and 1,318 hold buffers, with 437 endpoints left within the 25 ps
hold margin. Its detailed router reached 14.5 GB at 80 % of its first pass (10,629 violations) and was
then ended by the host's out-of-memory handler at 14.8 GB, while a simulation build of 6.5 GB ran
beside it. No finished layout of the halfband exists.

The time base with its servo, on its present RTL with the drift divider, has 26,020 cells (26,894 in
its earlier layout). Its tree reaches its flops 286 to 338 ps after the ``clk`` port at WC, and the port
delays refer to a flop at 306 ps. Of its 391 hold buffers 373 are in the fan-out of its 1,098 input
and output bits, at most three on one path (``window_i[5]``).

The token generator on its present RTL, with the nine-stage drift datapath and a 350-bit context FIFO
in six ``fakeram7_128x64``, has 43,782 cells against 27,294 in its layout before the drift per tick.
Its tree reaches its flops 328 to 354 ps after the port at WC, and the port delays refer to a flop at
340 ps. With a row between the stacked macros the router left no violation, where the earlier layout
kept four M4 spacing violations at the joints of the column. All 696 hold buffers are in the fan-out
of the inputs, at most four on one path (``ctx_i[312]``), because the context inputs reach the FIFO's
macros without a register and the macros' clock pins are later than the reference flop. The worst
setup path at WC is the recovery check from ``rst_ni`` (702 ps).

The local configuration unit's tree reaches its flops 99 to 102 ps after the ``clk`` port at WC, and
the port delays refer to a flop at 101 ps. The timing report of the routed unit starts every input
path from that flop's clock arrival, 44 ps at BC and 95 ps at WC for setup (88 ps for the hold check at
WC), and adds the input delay to it. No path needed a hold buffer, and the unit has 471 cells against 705
in its earlier layout. The worst hold path at BC runs from a flop to an output port, 31 ps beyond the
24 ps that the output's minimum delay asks for, and the worst setup path at WC from ``mod_period_i``
into ``local_run_o``.

The sinc's tree reaches its flops 222 to 266 ps after the port at WC, and the port delays refer to a
flop at 238 ps. In the routed unit the input paths start from that flop's clock, 102 ps at BC and
185 ps at WC (172 ps for the hold check at WC). Clock tree synthesis added 14 hold buffers and the
repair after global routing 36, and the unit has 10,579 cells against 10,664 in its earlier layout.
The most on one input path are two, on ``word_i[15]``. The worst setup
path at WC again runs through the unit from ``word_i`` to ``word_ready_o`` (586 ps), and the worst hold
path at BC ends at a write data pin of the macro (16 ps), whose library asks for 50 ps of hold.

The framer's tree reaches its flops 348 to 469 ps after the port at WC, and the port delays refer to a
flop at 368 ps. Clock tree synthesis added 163 hold buffers, 11 of them in the fan-out of the inputs.
The most on one input path are five, on ``rst_ni`` into a removal check, so the other inputs carry
at most one between them. The worst setup path at WC runs from ``cfg_i`` into the gap counter (727 ps, 688 ps with
the earlier constraints), and the worst hold path at BC ends at a write data pin of a record FIFO
macro (29 ps).

With the platform's grid and the ``BUFx2`` repair, the final filter's tree reached its flops 703 to
934 ps after the ``clk`` port at WC (placement parasitics), and the port delays referred to a flop at
733 ps. Clock tree synthesis added 2,397 hold
buffers for 431 endpoints and the repair after global routing 37 more, against 8,523 with the earlier
constraints. The cells fell from 29,138 to 22,993 after global routing, and the worst setup slack at WC
rose from 30 to 514 ps. After global routing no endpoint fails at either corner. The inputs still
carry long chains in one place. The write register of the input buffer (``u_buffer.write_data_q``)
stands near the buffer's macros, and its clock comes through a long wire and a late leaf buffer, 463 ps
at BC for ``write_data_q[89]`` where the reference flop has 361 ps and most flops 351 to 382 ps. At WC
the latest flops see the clock about 200 ps after the reference. The hold repair covered that skew of the unit's own tree with
up to 14 ``BUFx2`` on each ``in_i`` bit, about 13 ps each at BC. The platform marks every ``xp`` cell
as not to be used, the hold buffers ``HB1xp67`` to ``HB4xp67`` among them, and ``syn/cts_pre.tcl`` now
allows them in the repair. ``HB4xp67`` gives about 37 ps at 1.4 times the area of ``BUFx2``, and with
it the chains fell to four on each bit (the second table), with the write register then clocked 185 ps
after the reference flop at BC. Referring the port delays to the tree does not remove chains that the
tree's skew inside the unit calls for, and a tree that reaches that register with the others would be
needed for that. It has not been tried.

The final filter's detailed router grew to 19.9 GB during its second pass (the first optimization
iteration, 40 % done after 70 minutes in all), with the halfband's global routing paused beside it,
and the host's out-of-memory handler ended it. The new constraints did not cut the router's memory,
which was 13.3 GB in the first pass of the earlier run with two threads and reached 18.5 GB at the end
of this run's first pass with three, although the unit has about 6,100 fewer cells. The die (390 um) and its
20 macros are the same as before, and the rail vias on that die set the router's memory (Floorplan).
This unit still has no finished layout.

The halfband's tree reaches its flops 635 to 753 ps after the port at WC, and the port delays refer to
a flop at 664 ps. Clock tree synthesis added 1,262 hold buffers for 505 endpoints, against 6,434 with
the earlier constraints. Of the 154 inputs with a hold path at BC, 68 carry no hold buffer and the
others one to three. The three are on ``rst_ni`` (removal checks) and on the run bit
``cfg_gen_i[56]``, which reaches the address pins of a halfband RAM without a register, as before. Its
first global routing was paused for memory beside the final filter's router and, when the free memory
fell below 1 GB, ended to keep that router alive (36 minutes, not in the wall time). Run again after
the final filter had stopped, global routing added 13 hold buffers and left no failing endpoint. The
worst setup slack at WC is 503 ps after global routing, against 277 ps with the earlier constraints.
Its detailed routing with that grid was stopped at about 16 GB.

Results on the earlier constraints
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These layouts were made with every port delay taken from the clock at the ``clk`` port and minimum
budgets of 5 % (122 ps), and with stacked macros less than a row apart. Slacks are in ps, with extracted
parasitics and a propagated clock. Cells are standard cells without fill, tap and end cap cells. The
wall time is the sum of the flow's stage logs for ``make pnr UNIT=<unit>``, on a machine shared with
other jobs, so it is long by an unknown factor. The rows above
``btm_sinc`` ran with ``JOBS=4``. ``btm_sinc`` ran with ``JOBS=2`` on two cores, and the two units after
it with ``JOBS=1``, side by side on the same two cores. Peak memory is the largest of the stage logs.
The rows from ``btm_droop`` on ran with ``JOBS=2``, up to seven flows at once on eight cores. Detailed
routing takes most of a layout's memory, 8.6 to 9.7 GB for the droop, the token generator and the
timebase and more than 13 GB for the final filter, so the detailed routers were paused and resumed to
let at most two run at once. Their wall times include those pauses. The host's out-of-memory handler
still ended two routers, the timebase's second run and the final filter's, and both had to start their
detailed routing again or were left at global routing. The stopped rows give figures from the last
stage that finished, global routing, timed with estimated parasitics.

=================================  ==============  ======  ======  =====  =====  =====  =====  =====  =========  =======
Unit                               Size            Cells   Macros  Setup  Setup  Hold   Hold   DRC    Wall time  Memory
                                                                   WC     BC     WC     BC
=================================  ==============  ======  ======  =====  =====  =====  =====  =====  =========  =======
``btm_local_cfg``, first run       full            583     0       1371   1553   46     -7     0      13.2 min   1.6 GB
``btm_local_cfg``                  full            705     0       1334   1536   49     21     0      6.2 min    1.6 GB
``btm_timebase``, stopped          full            26,894  0       1040   1407   40     28     --     82 min     8.8 GB
``btm_framer``                     full            6,433   4       688    840    81     26     0      43.6 min   9.7 GB
``btm_sinc``                       full            10,664  1       535    769    66     19     0      58.6 min   4.5 GB
``btm_final_fir``, stopped         full            27,862  20      -58    989    89     39     --     70.8 min   4.1 GB
``btm_modif``                      NumChannels 8   17,020  0       1033   1387   55     27     0      124.5 min  5.4 GB
``btm_droop``                      full            21,134  3       466    744    70     8      0      92.4 min   8.6 GB
``btm_timebase``, third run        full            26,894  0       1063   1413   53     25     0      101.7 min  9.6 GB
``btm_token_gen``                  full            27,294  5       926    1339   67     26     4      115.1 min  9.7 GB
``btm_final_fir``, run 2, stopped  full            29,138  20      30     975    83     29     --     105.7 min  13.3 GB
``btm_halfband``, stopped          full            47,087  13      277    881    85     39     --     42.0 min   2.3 GB
``btm_regs``, stopped              full            47,986  0       34     526    71     33     --     49.2 min   1.4 GB
``btm_test``                       full            40,761  1       460    1172   43     1      0      51.3 min   14.4 GB
``btm_resampler``, stopped         NumChannels 16  55,436  8       -6     618    74     31     --     28.0 min   1.9 GB
=================================  ==============  ======  ======  =====  =====  =====  =====  =====  =========  =======

The first run of ``btm_local_cfg`` repaired hold to 0 ps and missed by 7 ps at BC on five output ports.
They are flops that drive a port through an inverter and the output buffer, 115 ps in all, against the
122 ps asked by the -5 % minimum output delay. The second run, with the 25 ps repair margin, meets every
goal: 767 signal nets routed, no router violation, and no failing endpoint at either corner.

The framer's four ``fakeram7_2048x39`` form four macro columns, with the standard cells in the 64 um
between them, on a die of 191 um. The router's first pass left 1,032 violations, and its fourth pass
none. The worst setup path at WC runs from the ``cfg_i`` input to the ``in_ready_o`` output, through the
unit, against the input and output delays of 732 ps each.

The timebase with its servo has 20,063 cells from synthesis (3,853 flops), far more than the 4,221 of
the trial run in the table above, which is of the timebase before the servo. Clock tree synthesis added
2,527 hold buffers for 1,087 endpoints, among them a chain on the reset input for the removal checks.
Detailed routing was stopped after 41 minutes in the router's first pass, at 80 % with 3,419 violations
and 8.8 GB, to leave the machine to the smaller units. Its slacks were taken from the flow's global
route result (``5_1_grt.odb``) by a one-off OpenSTA script, not kept in the repository, through the
flow's ``run`` target (``load_design``, ``set_propagated_clock``,
``estimate_parasitics -global_routing``, the worst path of each corner), so they rest on estimated
parasitics. The worst setup path at WC runs in the servo, from the sequencer's step into the operand
select of its ALU (1040 ps), and the worst recovery path, from the reset input through the hold buffers
of its removal check, has 1070 ps.

The sinc's ``fakeram7_256x256`` stands mirrored at the left edge of a 104 um die. The router's first
pass left 1,995 violations and its fourth pass none (11,279 signal nets). The worst setup path at WC is
again one through the unit between ports, from ``word_i`` to ``word_ready_o`` (nine cells with the port
buffers, 442 ps) against the input and output delays. The worst hold path at BC ends at a write data
pin of the macro, whose library asks for 50 ps of hold.

The modulator interface at NumChannels 8 has no macro, since its detector state is then below 4,096
bits. On a die of 78 um, clock tree synthesis added 326 hold buffers. Detailed routing ran with one
thread beside the final filter and took 93 minutes, three quarters of the unit's time. Its first pass
left 3,206 violations and its sixth none (16,863 signal nets). The worst setup path at WC runs from the
``inst_cfg_i`` input into the detector's pipeline (``u_detect.p5_state_q``) through nine gates. The
worst hold path at BC is the second flop of a synchronizer of the capture stage.

The stopped row of ``btm_final_fir`` is not from a finished layout. Its slacks come from the flow's
global route result (``5_1_grt.odb``), timed the same way as the timebase's by a script not kept in the
repository, so they rest on estimated parasitics. Its cells are the standard cells after global routing
without tap and end cap cells, and its wall time and memory are those of the stages run, the stopped one
included.

The final filter's 20 macros stand in ten columns, six on the left and four on the right, on a die of
390 um, with about 75 um of standard cell rows between them. The rows are cut at every macro, so the
floorplan holds 19,128 end caps. After global routing the flow's skew report gives a clock latency of
527 ps at a macro clock pin, against 330 ps at the flop of the same pair. The input ports have a
minimum delay of 122 ps against the clock at the port, so a path from a port needs a hold chain about
as long as the clock tree. The hold repair at clock tree synthesis buffered 2,853 endpoints with 8,323
buffers. The longest chain is on ``in_i``, which the input buffer writes into its ``fakeram7_64x256``
without a register. The path from ``in_i[1]`` to the macro's write data passes 57 buffers, 52 of them
from the hold repair, and misses setup at WC by 58 ps (two failing endpoints) while its hold is met.
Detailed routing was stopped after 20 minutes of pin access and the start of the router's first pass,
at 4.1 GB, to keep within the memory left beside the full-size run, because it could not finish in the
time left for layout.

The droop's three ``fakeram7_256x256`` stand in columns at the left and right edges of a 170 um die.
Clock tree synthesis added 793 hold buffers for 512 endpoints, and the repair after global routing 642
more. The router's first pass left 3,901 violations and its fifth none (21,564 signal nets). The worst
setup path at WC runs between ports, from the run bit of ``cfg_i`` to ``in_ready_o`` (466 ps against
the input and output delays). Ten of its sixteen cells are hold buffers, which the same input needs on
its way to ``run_q``. The worst hold path at BC ends at a write data pin of a macro, whose library asks
for 50 ps of hold.

The timebase met every goal on its third run. Its first run was stopped in detailed routing (above),
and in the second the host's out-of-memory handler ended the router in its third pass. In the third run
the router's passes left 6,525, 869, 500 and 12 violations and the fifth none (26,915 signal nets).

The token generator's five ``fakeram7_128x64`` form one mirrored column at the left edge of a 118 um
die. Clock tree synthesis added 2,170 hold buffers for 424 endpoints. The router's first pass left 4,291
violations and its fourth 5, and four then remained to its last pass, the 60th (27,633 signal nets, no
failing endpoint). They are metal spacing violations on M4, one at each joint of the macro column. The
``fakeram7_128x64`` is exactly 80 rows (21.6 um) high, so ``syn/macro_place.tcl`` stacks the tiles with
no gap, and the read data pin ``rd_out[0]`` of each upper macro then lies 48 nm above the M4 blockage of
the one below. The other macro types are not a whole number of rows high and keep a gap of 0.12 to
0.26 um. A gap of one row between stacked macros would remove the violations. It changes the
floorplan of the whole design, which has the same column, and has not been made or run. The worst
setup path at WC runs from the ``token_ready_i`` input into the load enable of the datapath's
``merge_rows`` register (926 ps).

The final filter was laid out a second time after its input buffer gained a write register
(``final_fir.rst``), so that ``in_i`` ends in flops and no longer in the write data of a RAM macro, and
the buffer's read enable and address come from registers as well. After clock tree synthesis the clock
reaches that register 943 ps late at WC, and the hold repair buffered 2,960 endpoints with 8,523
buffers (20,609 cells before it, 29,132 after). After global routing no endpoint fails: the worst setup
slack at WC is 30 ps and the worst hold slack at BC 29 ps, with estimated parasitics. The detailed
router grew to 13.3 GB within its first pass, beside another unit's router, and was ended by the host's
out-of-memory handler, so this run has no finished layout either. Its wall time includes the pauses of
its stages. The coefficient port (``coef_write_valid_i`` and ``coef_write_i``) still drives the enable,
address and data of the two coefficient macros without a register.

The halfband's thirteen ``fakeram7_256x256`` stand in five columns on a 324 um die, seven on the left
and six on the right. Clock tree synthesis added 6,434 hold buffers for 2,140 endpoints, and global
routing left no overflow (49,531 nets). Its detailed routing was held for lack of memory and stopped
before its first pass, so its row is from global routing. The worst setup path at WC runs from the
read pointer of the H6 output queue to ``grid_o`` through four fanout buffers and the read multiplexer
(277 ps). The run bits of ``cfg_gen_i`` reach the address and enable pins of the halfband RAMs without
a register, through the H6 drop and the arbiter's grant. After global routing that path carries 26 hold
buffers and still has 285 ps of setup at WC.

The register unit has 43,802 cells from synthesis (8,331 flops), 1,620 port bits and no macro, since
the group delay table (128 x 24 bits) stays below 4,096 bits. At 40 % the die is 127 um, the pins take
1,620 of the 2,616 places on the top and bottom edges, and global routing left no overflow. Clock tree
synthesis added 2,333 hold buffers for 1,357 endpoints. Detailed routing was stopped at 10 % of its
first pass, at 7.2 GB, for memory, so its row is from global routing. The worst setup path at WC goes
through the unit, from ``framer_generation_i`` to ``pslverr_o`` (34 ps): the input forms the transition
flag that refuses a group delay write and sets the APB error in the same cycle. The RTL now registers
``framer_generation_i`` and the local stage inputs before they form the transition, so only the test
unit window reaches the APB outputs without a flop of the unit (interface.rst). The unit has not been
laid out since.

The test unit's ``fakeram7_256x34`` stands mirrored at the lower left corner of a 116 um die. Clock tree
synthesis added 920 hold buffers and global routing 21 more, with no overflow. A first run of its
detailed routing, with two threads, was stopped in the second pass for lack of time. It was then run
again from the global route result with ``JOBS=8`` on the otherwise idle machine (19 minutes, 14.4 GB),
and the router's passes left 10,740, 885 and 11 violations and the fourth none (40,416 signal nets).
Its wall time is the sum of the stage logs of the finished run. The worst setup path at WC runs from the
``mod_phase_i`` input through its input and hold buffers and about 25 gates into the DAC phase register.
The worst hold path at BC, 1 ps, ends at a write data pin of the macro, whose library asks for 50 ps of
hold.

The resampler at NumChannels 16 has 49,672 cells from synthesis and eight macros. Its flow waited for
memory after global placement and was stopped before detailed routing, so its row is from global
routing (28.0 minutes in the stages run). One endpoint fails setup at WC by 6 ps: ``gen_start_period_i``
enters the prologue's first step, which selects the generation's start period and adds 1 - 512 x 2^r to
it in the same cycle (``pass_base_hi_q``), after the input's 732 ps and its hold buffers. The RTL now
takes the start period straight into a flop in the prologue's first step, with only the generation
select before it, and forms the sum in the second (resampler.rst). The unit has not been laid out
since.

Port delays and the clock tree
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

In a unit laid out on its own the clock tree starts at the ``clk`` port, and its sinks see the clock
0.1 to 0.9 ns after it. With the earlier constraints the minimum input delay of 122 ps was given against
the clock at the port, so a path from an input needed about the insertion delay of the tree to meet
hold, and the flow's repair put long buffer chains on the inputs: 8,523 buffers in the final filter,
6,434 in the halfband, 2,527 in the timebase and 2,333 in the register unit. In the whole design the flop
that drives such an input sits in a neighbouring unit on the same clock tree, so most of these chains
would not be needed there. The present constraints refer the port delays to the unit's own tree
(Constraints), and the repair added the hold buffers below.

==================  ===========================  ==========================  ===========================
Unit                Earlier constraints          Present constraints         Most on one input path
==================  ===========================  ==========================  ===========================
``btm_local_cfg``   705 cells in all             0                           0
``btm_sinc``        10,664 cells in all          50                          2 (``word_i``)
``btm_framer``      6,433 cells in all           163                         5 (``rst_ni``)
``btm_timebase``    2,527                        391                         3 (``window_i``)
``btm_token_gen``   not counted                  696                         4 (``ctx_i``)
``btm_final_fir``   8,523                        2,434, 795 with hold cells  14, 4 with hold cells (``in_i``)
``btm_halfband``    6,434                        1,275, 598 with hold cells  3, 1 with hold cells
==================  ===========================  ==========================  ===========================

The earlier layouts of the three small units and of the token generator did not count their hold
buffers, so cell counts or nothing are given. The chains that remain come from skew inside a unit's
tree, which the reference flop cannot cover, and from ports that reach a macro pin without a register,
whose clock arrives later than a flop's. The units not named here have been laid out only with the
earlier constraints.

Not run
-------

At full size the present design went through detailed placement (``3_5``, Whole design). Clock tree
synthesis, routing and post-layout timing of the whole design have not been run, and the paths between
units are timed only against the port delays of the constraints.

On the present constraints ``btm_local_cfg``, ``btm_framer``, ``btm_sinc``, ``btm_timebase``,
``btm_token_gen``, ``btm_pair``, ``btm_droop``, ``btm_modif``, ``btm_resampler`` and ``btm_test`` were
laid out to the end and met every goal (Results before the timing windows). ``btm_final_fir`` and
``btm_halfband`` were taken through global routing twice each. In the first attempt the final filter's
detailed router was stopped by the out-of-memory handler and the halfband's had not finished, and in
the second, with the spaced rail vias of ``syn/pdn.tcl``, the final filter's detailed router was
stopped with the host before it finished its first pass, and the halfband's was not started.
``btm_regs`` was stopped in detailed routing for memory on the earlier constraints, and its second run,
on the present RTL and constraints with ``make pnr UNIT=btm_regs JOBS=4``, was stopped in detailed
routing when no time was left. Its global route gave 45,790 cells, 104 hold buffers (at most one on
an input path), 34 ps of setup slack at WC, 811 ps at BC and 47 and 27 ps of hold at WC and BC, on
parasitics estimated by ``make pnr-grt UNIT=btm_regs``. These three units have no finished layout,
extracted parasitics or router violation count, and are listed with their figures after global
routing. Some trial cell counts in the tables above predate the present RTL (the timebase has grown
almost fivefold since its trial), so they do not predict a layout's size.

The gate-level simulation of a routed unit from X in Icarus has not been run. The slacks of the trial
runs and of the whole design use an ideal clock and either no wires or wires estimated from placement,
so they must not be read as sign-off figures.
