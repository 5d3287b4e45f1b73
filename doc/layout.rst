Layout
======

The layout runs the stock OpenROAD flow on IHP SG13G2, platform ``ihp-sg13g2``. The baseband is
far past 40,000 cells (460,243 in ``make synth``), so it is laid out unit by unit, with each unit's
own ports as the block boundary. The time-transfer core ``mrl_tts`` is laid out whole. You run
every layout with::

   make pnr

The target lays out the units below and prints each unit's report and then one line per unit. It
exits with 0 only when every unit meets every target.

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - Unit
     - Size laid out
     - Notes
   * - ``mrl_acq``
     - whole
     - With both 2,048-point transforms and the cross-correlation check, about 205,000 cells.
   * - ``mrl_tts``
     - whole
     - The time-transfer core, with its own configuration and constraints (see below).
   * - ``mrl_corr``
     - reduced, 4 channels on 2 lanes
     - The size of the correlator's small testbench (``NUM_CHANNELS_P = 4``,
       ``NUM_LANES_P = 2``), about 41,000 cells. Every lane, channel and slot structure of the full
       size is there, with half the lanes and two slots per lane instead of four.
   * - ``mrl_loop``
     - whole
     - About 42,000 cells with the channel state macro.
   * - ``mrl_ffe``
     - whole
     -
   * - ``mrl_time``
     - whole
     -
   * - ``mrl_csr``
     - whole
     - With the event FIFO macro.
   * - ``mrl_fe``
     - whole
     - With the two snapshot macros.

``mrl_top`` itself holds no logic of its own, only the unit instances, so the units cover every cell
of the baseband. The transforms of ``mrl_acq`` are laid out inside it and not again alone.

Running the layouts
-------------------

``make pnr`` runs several units at once. By default it runs half as many units as ``nproc`` reports
cores, at most four, and gives each run an equal share of the cores. You can set both figures::

   make pnr PNR_JOBS=2 PNR_CORES=4
   make pnr PNR_UNITS="mrl_fe mrl_time"

You lay out one unit alone with ``UNIT``, which uses all cores unless you set ``NUM_CORES``::

   make pnr UNIT=mrl_fe
   make pnr UNIT=mrl_time NUM_CORES=2

Each run takes place in ``build/pnr/<unit>``, outside the sources, and ``scripts/pnr.sh`` calls the
flow once per stage (``synth``, ``floorplan``, ``place``, ``cts``, ``grt``, ``route``, ``finish``).
It prints a line when each stage starts and ends, stops at the first stage that fails, and then
prints the report of ``scripts/pnr_report.py`` for whatever the stages left behind. The flow log is
``build/pnr/<unit>/flow.log``. With several units, ``scripts/pnr_all.sh`` writes each unit's output
to ``build/pnr/<unit>.log`` and the closing lines to ``build/pnr/summary.txt``.

The flow skips a stage whose results are newer than its inputs. It does not track the configuration
files, so you must delete ``build/pnr/<unit>`` after you change any file in ``syn/``.

The target is not part of CI. The detailed router's pin access is slow on this platform (27 minutes
for ``mrl_loop`` before global route and again before detailed routing, on two cores of a loaded
machine), so a unit of 40,000 cells takes several hours.

File list
---------

A unit with its own file list (``rtl/<folder>/<unit>.f``, for example ``rtl/fe/mrl_fe.f``) is
built from that list. A unit without one (``mrl_time``, ``mrl_csr``) is built from the lines of
``rtl/mrl_top.f`` that name a package (``*_pkg.sv``), a module in ``rtl/common/`` or a file in the
unit's own folder. The folder is the unit name without its ``mrl_`` prefix. Modules that the unit
does not instantiate are dropped by the front end. The rule lives in ``syn/unit_files.mk``, which
``make synth-unit`` shares. ``mrl_tts`` is built from ``rtl/mrl_tts.f``.

Configuration
-------------

``syn/pnr/config.mk`` includes the synthesis configuration of the unit's block, so synthesis and
layout cannot drift apart: ``syn/config.mk`` for a baseband unit and ``syn/tts/config.mk`` for the
core. It then sets what differs.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``, ``SYNTH_ARGS``
     - ``slang``, ``-noabc``
     - Taken from synthesis.
   * - ``SYNTH_HIERARCHICAL``, ``SYNTH_CANONICALIZE_TCL``
     - ``1``, ``syn/canonicalize.tcl``
     - Taken from synthesis. The hook keeps state encodings because Yosys 0.69 crashes in its FSM
       pass on this design.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_GDS``, ``ADDITIONAL_*_LIBS``
     - every IHP SRAM macro
     - Taken from synthesis, so the wrappers can pick any macro size.
   * - ``CORNERS``
     - ``slow fast``
     - 1.08 V at 125 °C and 1.32 V at −40 °C (−55 °C for the macros).
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40 %, 0.6
     - Taken from synthesis. The macros count toward the utilization.
   * - ``HOLD_SLACK_MARGIN``
     - 0.2 ns
     - Taken from synthesis. Used by the hold repair of clock tree synthesis and the first repair
       after global route.
   * - ``MRL_ROUTE_HOLD_MARGIN``
     - 0.45 ns
     - The second hold repair after global route, see below.
   * - ``SETUP_SLACK_MARGIN``
     - 0.3 ns
     - Setup is repaired to 0.3 ns of slack from the floorplan on, because the extracted parasitics
       of the routed design cost some of the slack that the estimates show.
   * - ``CORE_MARGIN``
     - 20 µm
     - The power ring needs a core that lies 20 µm inside the die.
   * - ``DESIGN_NAME``, ``VERILOG_FILES``
     - from ``UNIT``
     - See the file list above.
   * - ``VERILOG_TOP_PARAMS``
     - ``mrl_corr`` only
     - The reduced size of the correlator.
   * - ``SDC_FILE``
     - per block
     - ``syn/constraint.sdc`` for a baseband unit, ``syn/tts/constraint.sdc`` for the core.
   * - ``PDN_TCL``
     - ``syn/pnr/pdn.tcl``
     - The platform grid plus the SRAM supplies, see below.
   * - ``PRE_IO_PLACEMENT_TCL``
     - ``syn/pnr/io_exclude.tcl``
     - Keeps pins off the die edges behind a macro, see below.
   * - ``POST_GLOBAL_ROUTE_TCL``
     - ``syn/pnr/grt_repair.tcl``
     - The second hold repair and the antenna margin, see below.
   * - ``POST_*_TCL``
     - ``syn/pnr/corner_slack.tcl``
     - Writes the slack of each corner after floorplan, detailed placement, clock tree synthesis,
       global route and the final report.

No flow limit is changed. ``SYNTH_MEMORY_MAX_BITS`` keeps the flow's default. The margins only
make the repair steps leave more slack than the final checks ask for, and the final checks are
those of the constraints.

Repair after global route
-------------------------

The SRAM macros ask for a long hold time at the slow corner (about 0.7 ns at the address pins of the
512x64 and 2048x64 macros), and it rises steeply as the data slew falls. The global route estimate
gives longer wires and slower slews at these pins than the extracted routing. In the first layout of
``mrl_fe`` the address pins had 0.212 ns of hold slack after global route, repaired to the 0.2 ns
margin, and missed hold by 0.122 ns in the final timing. The load of one address buffer was
0.129 pF in the estimate and 0.076 pF after extraction.

``syn/pnr/grt_repair.tcl`` therefore repairs hold a second time after the flow's own repair, to
0.45 ns (``MRL_ROUTE_HOLD_MARGIN``), and lets the repair add buffers up to 60 % of the cell count.
The flow's own call stops with an error at 20 %, which a margin of 0.4 ns already exceeded in
``mrl_fe`` at clock tree synthesis, so clock tree synthesis keeps the synthesis margin of 0.2 ns.
The repair does not trade setup for hold.

The same hook repairs antennas again with a 30 % margin on the ratios. Global route found no
antenna violation in the first ``mrl_fe`` layout, and the detailed router then found 17, 2 and 1
in three rounds of its own loop, each of which repeats pin access and routing (2,127 s of the
4,056 s of detailed routing).

Power grid
----------

``syn/pnr/pdn.tcl`` builds the platform's core grid: a TopMetal1 and TopMetal2 ring, Metal1 rails
along the rows, and TopMetal1 and TopMetal2 stripes at a 75.6 µm pitch. It also joins the SRAM
supply pins to the core nets (``VDD!`` and ``VDDARRAY!`` to ``VDD``, ``VSS!`` to ``VSS``). The
macros bring these out as vertical Metal4 rails, so a macro grid lays horizontal Metal5 stripes
(2.2 µm wide, 30 µm pitch) over every macro, with vias down to Metal4 and up to the TopMetal1
stripes. The macro grid is only defined when the unit contains a macro, and the script prints the
macro names it covers.

Pins beside macros
------------------

The macro placer pushes the SRAMs against the die edges. Their obstructions cover Metal1 to Metal4,
and the router uses Metal2 to Metal5, so no vertical route can cross a macro. A pin on the die edge
behind a macro cannot be reached, which in an early ``mrl_fe`` run left 630 congested global-route
cells over the 512x64 macro and 3,727 violations after the first detailed-route pass.
``syn/pnr/io_exclude.tcl`` therefore runs before pin placement. For every macro within three halo
widths (120 µm) of an edge, it excludes that edge along the macro's extent plus its halo from
``place_pins`` and prints the excluded spans.

Constraints
-----------

A baseband unit is timed with ``syn/constraint.sdc`` exactly as the top is. The clock is 12.219 ns
(81.84 MHz) on ``i_clk``. Every input except ``i_event`` has a maximum and a minimum input delay,
and every output has a maximum and a minimum output delay. The values are given in the Synthesis
and timing document (Constraints). The false path from the asynchronous ``i_event`` is only set
where the unit has that port (``mrl_time`` and the top).

Note that a unit port is given the same budget as a top-level port. The path usually continues
inside a neighbouring unit, so a unit input-to-output path has only 4.887 ns, and a miss at a unit
boundary must be read together with the logic on the other side.

``mrl_tts`` is timed with ``syn/tts/constraint.sdc``: the three clocks at 125 MHz, the crossing
bounds, the port budgets and the stamp windows of the interface specification (Timing
constraints). The windows are set as maximum and minimum delays that include clock latency, so
from clock tree synthesis on they show in the setup and hold slack of the core, and the hold repair
adds the delay that matches the input paths to the clock latency of their first flops.

Report
------

``scripts/pnr_report.py`` reads the flow's files and prints three tables: the status and wall time
of each stage, the setup and hold slack per corner after each stage, and the final figures.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Figure
     - Source
   * - Stage status and wall time
     - ``stage_times.txt``, written by ``scripts/pnr.sh``
   * - Worst and total slack, setup and hold, per corner
     - ``reports/.../corner_slack.rpt``, written by ``syn/pnr/corner_slack.tcl``
   * - Router DRC violations
     - ``detailedroute__route__drc_errors`` in ``logs/.../5_2_route.json``
   * - Antenna violations, nets and pins
     - ``detailedroute__antenna__violating__nets`` and ``__pins`` in ``logs/.../5_2_route.json``,
       from the check after the last router pass
   * - Die, core, cell and macro area, utilization
     - ``logs/.../6_report.json``
   * - Ports with a minimum and a maximum delay
     - ``results/.../6_final.sdc`` against the ports of ``results/.../6_final.v``. Clock ports and
       inputs with a false path and no input delay (``i_event``) are left out.
   * - Power per corner
     - the ``report_power`` sections of ``reports/.../6_finish.rpt``

Before placement the clock is ideal and no wire is estimated, so the floorplan slack only shows
gross problems. From placement on, wires are estimated from the placement, from global route on
from the routing, and the final figures use parasitics extracted by OpenRCX. The clock is
propagated from clock tree synthesis on.

The script exits with 1 when any stage did not finish or any section is missing or cannot be
parsed, and with 2 when every section is there but a target is missed. The targets are every net
routed (the router stops otherwise), no router DRC violation, no antenna violation, no negative
setup or hold slack at either corner after the final stage, and a minimum and a maximum delay on
every port.

Results
-------

The runs of the baseband units below were made on 3 January 2027 with ``make pnr UNIT=<unit>
NUM_CORES=2``, each on a clean clone of the sources of that time, which this release keeps, up to nine at once on an 8-core machine (load average 15
to 20), so the wall times are long. Only ``mrl_fe`` finished. The others were stopped in detailed
routing or earlier, when the session ended. The core was laid out again on its current sources, as
its row says. Which sources and which version of
``syn/pnr/grt_repair.tcl`` each run used is given in the table. The first version repaired hold to
0.45 ns after global route without keeping the setup margin and had no repair to zero slack. The
last change of the configuration (the second hold repair keeps the setup margin, and a repair to
zero slack follows) came after the ``mrl_fe``, ``mrl_csr``, ``mrl_corr`` and ``mrl_loop`` runs had
passed global route, so those four were not run again with it.

.. list-table::
   :header-rows: 1
   :widths: 12 20 12 56

   * - Unit
     - Sources, hook
     - Last stage
     - Outcome
   * - ``mrl_fe``
     - this release, first hook
     - finish
     - Every target met: routed with no DRC or antenna violation, setup 1.216 ns slow and 4.109 ns
       fast, hold 0.366 ns slow and 0.170 ns fast, every one of 266 ports with both delays. 6,234
       cells, 41.7 % utilization, die 1,852,390 µm², 3.970 mW slow and 6.450 mW fast.
   * - ``mrl_csr``
     - this release, first hook
     - grt
     - Setup 0.007 ns slow and 2.803 ns fast after global route, hold 0.712 ns and 0.373 ns.
       Detailed routing was in its second iteration with 22,939 violations after 2 h 30 min.
   * - ``mrl_time``
     - this release, last hook
     - grt
     - Setup 0.185 ns slow and 3.001 ns fast, hold 0.942 ns and 0.423 ns after global route.
       Detailed routing was in its first iteration (32,440 violations after the initial pass).
   * - ``mrl_ffe``
     - this release, last hook
     - grt
     - Setup 0.161 ns slow and 2.960 ns fast, hold 0.747 ns and 0.395 ns after global route.
       Detailed routing was in its first iteration (31,368 violations after the initial pass).
   * - ``mrl_loop``
     - this release, first hook
     - grt
     - Setup 0.073 ns slow and 2.973 ns fast, hold 0.755 ns and 0.317 ns after global route.
       Detailed routing was in its initial pass.
   * - ``mrl_corr``
     - this release, first hook
     - grt
     - Setup missed at the slow corner after global route by 0.258 ns (total −5.243 ns), at
       ``start_index_r`` of channel 3: the second hold repair put three delay cells on a path from
       ``i_bb_index`` that is also the long path into that register, and the routes after the
       repair took the rest. Fast corner 3.236 ns, hold 0.834 ns and 0.401 ns. Detailed routing was
       in its initial pass.
   * - ``mrl_tts``
     - this release, last hook
     - grt
     - Run on 4 January 2027 with ``make pnr UNIT=mrl_tts NUM_CORES=4``, with the helpers and
       simulations of that day on the other cores. After clock tree synthesis setup −0.508 ns slow
       (total −7.651 ns, worst from ``i_rst_n`` to ``o_pslverr``) and 1.121 ns fast. After global
       route setup −1.365 ns slow (total −366.843 ns), worst from ``o_slew_remain`` of the
       time-of-day counter to an interrupt status flop through a chain of about 30 buffers left by
       the repairs, and 0.875 ns fast. Hold missed at the pulse windows by 1.275 ns slow and
       0.776 ns fast. Detailed routing was running when these results were written.
   * - ``mrl_acq``
     - this release, last hook
     - cts
     - 231,233 cells after clock tree synthesis, die 15.8 mm². After clock tree synthesis setup
       misses by 2.628 ns at the slow corner (total −313.534 ns), worst on ``o_result`` from the
       result table macro of ``u_results`` to the unit port, and has 2.765 ns at the fast corner.
       Hold 0.374 ns and 0.200 ns. After placement the slow setup slack was −0.411 ns. Stopped in
       global route.

Worst setup and hold slack in ns after each stage of the runs of this release that reached global
route, from ``corner_slack.rpt``:

.. list-table::
   :header-rows: 1
   :widths: 14 12 14 14 14 14

   * - Unit
     - Stage
     - Setup, slow
     - Setup, fast
     - Hold, slow
     - Hold, fast
   * - ``mrl_fe``
     - cts
     - 2.182
     - 4.275
     - 0.208
     - 0.200
   * - ``mrl_fe``
     - grt
     - 0.632
     - 4.068
     - 0.803
     - 0.449
   * - ``mrl_fe``
     - final
     - 1.216
     - 4.109
     - 0.366
     - 0.170
   * - ``mrl_csr``
     - cts
     - 0.332
     - 2.956
     - 0.203
     - 0.200
   * - ``mrl_csr``
     - grt
     - 0.007
     - 2.803
     - 0.712
     - 0.373
   * - ``mrl_time``
     - grt
     - 0.185
     - 3.001
     - 0.942
     - 0.423
   * - ``mrl_ffe``
     - cts
     - 0.304
     - 2.976
     - 0.214
     - 0.200
   * - ``mrl_ffe``
     - grt
     - 0.161
     - 2.960
     - 0.747
     - 0.395
   * - ``mrl_loop``
     - cts
     - 0.300
     - 3.025
     - 0.303
     - 0.200
   * - ``mrl_loop``
     - grt
     - 0.073
     - 2.973
     - 0.755
     - 0.317
   * - ``mrl_corr``
     - cts
     - 0.303
     - 3.325
     - 0.396
     - 0.200
   * - ``mrl_corr``
     - grt
     - −0.258
     - 3.236
     - 0.834
     - 0.401
   * - ``mrl_tts``
     - cts
     - −0.508
     - 1.121
     - −1.280
     - −0.801
   * - ``mrl_tts``
     - grt
     - −1.365
     - 0.875
     - −1.275
     - −0.776

Stage wall times in seconds (synthesis, floorplan, placement, clock tree synthesis, global route,
detailed route, finish): ``mrl_fe`` 16, 23, 81, 17, 369, 4,489, 230; ``mrl_csr`` 55, 52, 195, 73,
3,028; ``mrl_time`` 194, 72, 409, 120, 1,592; ``mrl_ffe`` 365, 196, 735, 154, 2,405; ``mrl_loop``
131, 70, 623, 383, 5,646; ``mrl_corr`` 114, 53, 422, 223, 5,433; ``mrl_tts`` 224, 85, 504, 181,
3,511; ``mrl_acq`` 1,218, 434, 3,516, 2,004. Pin access took most of each global route, and the detailed router of ``mrl_fe`` still ran
its antenna loop twice after the antenna margin of the hook.

What was not run
----------------

No unit but ``mrl_fe`` was routed to the end in this release, so the other units have no DRC,
antenna or final timing figures, and ``make pnr`` as a whole was not run. ``mrl_acq`` was stopped after clock tree synthesis, and the core was in detailed routing when the results were written. The whole design is not laid out as one block. KLayout DRC and LVS were not
run on any unit.
