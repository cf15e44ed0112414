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
``CORE_UTILIZATION``            40, or 10 to 28 for three units      room for many pins or for tall macros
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
separates the two. The gap matters for the ``fakeram7_128x64``, which is exactly 80 rows high and,
stacked without it, has its lowest read data pin within M4 spacing of the blockage of the macro below. The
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
between them. The grid connects the M4 rails of each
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

One unit through global routing only, timed at both corners by ``syn/grt_report.tcl`` with a propagated
clock and parasitics estimated from the global route (report in ``build/flow/<unit>/reports_grt``)::

   make pnr-grt UNIT=btm_regs JOBS=4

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
either size. The figures are of the RTL at the time of each run, and several units have grown since
(the time base almost fivefold with its servo), so they do not predict the size of a layout.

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

The resampler, synthesized on its own at full size (resampler.rst), has 76,741 cells, 12,100 flops and
871 ps of setup slack at SS, the worst path being the tick length into the group delay partial product.

Whole design
~~~~~~~~~~~~

``make synth SYNTH_STAGES="floorplan place" JOBS=2`` at full size (NumChannels 128, NumModulators 2,
MaxTaps 256) of the RTL of release 1.0, before the IEEE 1588 time input, on two cores of a host shared with unit layouts and simulations, took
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

The slacks use an ideal clock and parasitics estimated from placement, and the hold failures,
output ports among them, are left to the repair after clock tree synthesis. The minimum period the report gives
after detailed placement is 2,357 ps, within the 2,441 ps of 409.6 MHz.

Reduced size of the whole design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At NumChannels 2, NumModulators 2 and MaxTaps 64 the whole design was run as a trial
(``syn/unit_run.sh btm_dfe "NumChannels 2 NumModulators 2 MaxTaps 64" reduced``) on an earlier
version of the design. It had 238,510 standard cells and 48,861 flops, because no
array reaches the 4,096 bits of a macro and every RAM becomes flops. Its worst register-to-register slack
was 1095 ps for setup at SS and 28 ps for hold at FF. The halfband alone has 37,799 standard cells at full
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
``btm_local_cfg`` (161 port bits, 10 %) and ``btm_timebase`` (1,098 port bits, 15 %). The final filter
at NumChannels 16 gets 28 %, because its two history macros (166.6 um tall) set the height of its core.

The hold repair at clock tree synthesis and after global routing uses the parasitics estimated from
placement and global routing, and the extracted parasitics of the routed layout cost hold at the ports
and setup a few ps more. Repair therefore leaves a margin of 25 ps for hold and for setup
(``HOLD_SLACK_MARGIN`` and ``SETUP_SLACK_MARGIN``). This margin changes only how far the flow repairs,
not what is checked.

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

Unit layouts
^^^^^^^^^^^^

The table gives one row for each unit of ``PNR_UNITS``. Every figure comes from
``scripts/btm_flow_report.py`` after ``make pnr UNIT=<unit>``, on the routed layout with parasitics
extracted by OpenRCX and a propagated clock. Slacks are in ps, setup and hold at WC and at BC, and are
checked unrounded together with the failing endpoint counts. Cells are standard cells without fill, tap
and end cap cells. Hold buffers are the cells of the flow's hold repair at clock tree synthesis and
after global routing, in all and, in parentheses, those in the fan-out of the inputs and the most on one
hold path from an input. DRC is the number of violations left by the detailed router. Wall time is the
sum of the flow's stage logs, and memory the largest peak among them. In the Size column C is
NumChannels and S is NumStreams.

=================  ======  ======  ==============  ======  ======  ======  ======  ======  ======  =========  =======  ======
Unit               Size    Cells   Hold buffers    Macros  Setup   Setup   Hold    Hold    DRC     Wall time  Memory   Result
                                                           WC      BC      WC      BC
=================  ======  ======  ==============  ======  ======  ======  ======  ======  ======  =========  =======  ======
``btm_local_cfg``  full    471     0 (0, 0)        0       1269.8  1503.3  47.7    31.9    0       2.6 min    1.2 GB   met
``btm_token_gen``  full    44,400  1,324 (543, 3)  6       681.6   1216.1  86.5    27.2    0       71.5 min   9.1 GB   met
``btm_timebase``   full    29,964  311 (296, 2)    0       35.0    67.5    36.1    21.5    0       120.6 min  7.5 GB   met
``btm_ptp``        full    39,974  44 (26, 1)      0       40.0    70.5    32.3    24.5    0       40.8 min   9.0 GB   met
``btm_framer``     full    5,183   152 (5, 3)      4       769.2   874.1   74.1    26.7    0       18.2 min   4.4 GB   met
``btm_sinc``       full    10,543  13 (6, 1)       1       534.5   771.6   68.8    18.7    0       18.6 min   3.3 GB   met
``btm_test``       full    39,862  33 (1, 1)       1       368.3   1089.3  51.4    5.1     0       65.0 min   8.8 GB   met
``btm_final_fir``  C = 16  20,865  124 (85, 2)     4       783.1   1251.0  47.2    32.8    0       67.7 min   9.0 GB   met
``btm_droop``      full    20,450  748 (24, 2)     3       613.5   817.4   71.9    16.5    0       52.6 min   5.7 GB   met
``btm_pair``       C = 2   61,648  174 (174, 1)    0       102.6   661.1   26.2    19.3    0       62.4 min   13.2 GB  met
``btm_modif``      C = 8   16,783  1 (1, 1)        0       7.4     86.1    44.4    25.2    0       35.6 min   4.3 GB   met
``btm_resampler``  C = 16  48,853  258 (199, 1)    8       236.6   749.9   50.5    5.9     0       49.1 min   14.1 GB  met
``btm_halfband``   S = 64  43,678  4,142 (65, 6)   13      525.3   1150.6  38.1    11.0    0       108.3 min  17.1 GB  met
``btm_regs``       full    49,464  98 (98, 1)      0       75.3    823.0   44.6    27.7    0       102.4 min  12.3 GB  met
=================  ======  ======  ==============  ======  ======  ======  ======  ======  ======  =========  =======  ======

The register unit and the time base were laid out again when the register unit's rule on stale
generator pulses and pulses of the other source changed both, and the other twelve rows are of RTL that
this change left alone. The register unit's detailed routing was ended by the host's out-of-memory
handler beside the time base's router and a compiler and was run again from its global route, and its
row adds up the stage logs of the finished runs.

The layouts ran with ``make pnr UNIT=<unit>`` and ``JOBS`` of 2 to 6, up to three at once on six cores
of an 8-core host with 24 GB of memory, beside simulations. The wall times are therefore those of a
shared host. They include the time a detailed router was paused for memory: 31 minutes for the final
filter. The pair's row adds up the stage logs of two runs of its
detailed routing, the first of which the host's out-of-memory handler ended. The halfband's and the
resampler's detailed routing ran alone with ``JOBS`` of 5 and 6 from their global routes, after
earlier runs of it beside other routers had been stopped, and their rows add up the stage logs of the
finished run of each stage.

Reduced sizes
^^^^^^^^^^^^^

Five units are laid out at the reduced size of ``BTM_SIZE_<unit>`` in ``syn/config.mk``, because at
full size the memory of their detailed router exceeds what one layout can take beside the others on such
a host. The modulator interface, the resampler and the pair have 76,000 to 146,000 cells at full size
in their trial runs, well above the 60,000 cells that such a host routes, and the datapaths of the
resampler and the pair do not shrink with the channel count. The final filter and the halfband have
fewer cells, but their full-size dies (390 and 324 um) carry 20 and 13 macros, and their detailed
routers did not finish within the memory left to one layout. The modulator interface at NumChannels 32
(43,063 cells) would fit, and eight channels are used to keep its layout short on a shared host.

At NumChannels 16 the final filter keeps one ``fakeram7_2048x39`` for each history bank and one
``fakeram7_256x34`` for each coefficient bank.

Timing ports
^^^^^^^^^^^^

The worst setup paths of ``btm_ptp`` and ``btm_timebase`` at WC are the windows of ``ptp_event_i`` and
``timepulse_i``. Taken from the slacks of the window checks at both corners, the layouts hold
``ptp_event_i`` to -16 to +63 ps and ``timepulse_i`` to -12 to +65 ps after the reference flop's clock,
inside the -50 to +100 ps of the constraints.

Modulator clock window
^^^^^^^^^^^^^^^^^^^^^^

The worst setup path of ``btm_modif`` at WC is the window of the modulator clocks. Each clock leaves
the inverting output of its asynchronously reset flop (``DFFASRHQNx1``, the library's only flop with an
asynchronous reset, which has no true output) through the port buffer, because the flop holds the
clock inverted (modif.rst). The layout holds ``mod_clk_a_o`` to 62.0 to 142.6 ps and ``mod_clk_b_o`` to
60.0 to 137.9 ps after the reference flop's clock, inside the 0 to 150 ps of the constraints. With an
inverter after the flop, the unit's first layout missed the window by 9.3 ps at WC.

Hold margin of the token generator
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The token generator's context inputs reach the write data of its FIFO macros without a register, and
the macros ask for 50 ps of hold. With the repair's margin of 25 ps, four of these inputs missed hold at
BC by up to 2.9 ps in the extracted layout. ``syn/config.mk`` therefore gives this unit a margin of
50 ps (``BTM_HOLD_MARGIN_btm_token_gen``), and its row is of that run.

Hold buffers at the ports
^^^^^^^^^^^^^^^^^^^^^^^^^

The port delays of a unit are referred to a flop of median clock latency in its own tree (Constraints),
so a path from an input needs hold buffers only where its endpoint sees the clock later than that flop.
Such chains come from skew inside the tree and from inputs that reach a macro pin without a register,
because a macro's clock pin is reached later than a flop's. The last figure of the Hold buffers column
is the longest such chain. The repair builds its chains from ``BUFx2`` and from the hold cells
``HB1xp67`` to ``HB4xp67``, which the platform marks as not to be used and ``syn/cts_pre.tcl`` allows
again. At BC a ``BUFx2`` adds about 13 ps and an ``HB4xp67`` about 37 ps, at 1.4 times the area.

Not run
-------

At full size the design has been taken through detailed placement (``3_5``, Whole design). Clock tree
synthesis, routing and post-layout timing of the whole design have not been run, so the paths between
units are timed only against the port delays of the constraints. No routed netlist has been simulated
at gate level (verification.rst, Gate-level run). The slacks of the trial runs and of the whole design
use an ideal clock and either no wires or wires estimated from placement, so they must not be read as
sign-off figures.
