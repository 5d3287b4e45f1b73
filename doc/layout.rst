Layout
======

The layout runs the stock OpenROAD flow on IHP SG13G2, platform ``ihp-sg13g2``, one unit at a time
or on the whole design. Every unit is laid out alone with its own ports as the block boundary, and
the whole design (``UNIT=mrl_top``) from the top file list. All runs share one configuration
(``syn/pnr/config.mk``) and the synthesis constraints (``syn/constraint.sdc``). Only the top module
name and the file list change with the unit. A run of the whole design takes hours on 2 cores
(about 31 minutes of synthesis, 22 minutes of floorplan and 1 h 45 min of global placement in the
one run made so far), so you should start it in the background.

Running a unit
--------------

You name the unit with ``UNIT``::

   make pnr UNIT=mrl_fe
   make pnr UNIT=mrl_time NUM_CORES=2

``NUM_CORES`` defaults to the output of ``nproc``. On a shared machine you should set it lower. The
run takes place in ``build/pnr/<unit>``, outside the sources, and ``scripts/pnr.sh`` calls the flow
once per stage (``synth``, ``floorplan``, ``place``, ``cts``, ``grt``, ``route``, ``finish``). It
prints a line when each stage starts and ends, stops at the first stage that fails, and then prints
the report of ``scripts/pnr_report.py`` for whatever the stages left behind. The flow log is
``build/pnr/<unit>/flow.log``, and the flow's own logs, reports and results are under
``logs``, ``reports`` and ``results`` in the same folder.

The flow skips a stage whose results are newer than its inputs. It does not track the configuration
files, so you must delete ``build/pnr/<unit>`` after you change any file in ``syn/``.

The target is not part of CI. It exits with 0 only when every target below is met.

File list
---------

A unit with its own file list (``rtl/<folder>/<unit>.f``, for example ``rtl/fe/mrl_fe.f``) is
built from that list. A unit without one (``mrl_time``, ``mrl_csr``) is built from the lines of
``rtl/mrl_top.f`` that name a package (``*_pkg.sv``), a module in ``rtl/common/`` or a file in the
unit's own folder. The folder is the unit name without its ``mrl_`` prefix. Modules that the unit
does not instantiate are dropped by the front end. The whole design (``UNIT=mrl_top``) is built
from all of ``rtl/mrl_top.f``. The rule lives in ``syn/unit_files.mk``, which ``make synth-unit``
shares.

Configuration
-------------

``syn/pnr/config.mk`` includes ``syn/config.mk``, so synthesis and layout cannot drift apart, and
then sets what differs.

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
   * - ``HOLD_SLACK_MARGIN``
     - 0.2 ns
     - Taken from synthesis. Hold is repaired with this margin after clock tree synthesis and
       global route.
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40 %, 0.6
     - Taken from synthesis. The macros count toward the utilization.
   * - ``CORE_MARGIN``
     - 20 µm
     - The power ring needs a core that lies 20 µm inside the die.
   * - ``DESIGN_NAME``, ``VERILOG_FILES``
     - from ``UNIT``
     - See the file list above.
   * - ``PDN_TCL``
     - ``syn/pnr/pdn.tcl``
     - The platform grid plus the SRAM supplies, see below.
   * - ``PRE_IO_PLACEMENT_TCL``
     - ``syn/pnr/io_exclude.tcl``
     - Keeps pins off the die edges behind a macro, see below.
   * - ``POST_*_TCL``
     - ``syn/pnr/corner_slack.tcl``
     - Writes the slack of each corner after floorplan, detailed placement, clock tree synthesis,
       global route and the final report.

No flow limit is changed. ``SYNTH_MEMORY_MAX_BITS`` keeps the flow's default.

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

The unit is timed with ``syn/constraint.sdc`` exactly as the top is. The clock is 12.219 ns
(81.84 MHz) on ``i_clk``. Every input except ``i_event`` has a maximum and a minimum input delay,
and every output has a maximum and a minimum output delay. The values are given in the Synthesis
and timing document (Constraints). The false path from the asynchronous ``i_event`` is only set
where the unit has that port (``mrl_time`` and the top).

Note that a unit port is given the same budget as a top-level port. The path usually continues
inside a neighbouring unit, so a miss at a unit boundary must be read together with the logic on
the other side.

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
   * - Power per corner
     - the ``report_power`` sections of ``reports/.../6_finish.rpt``

Before placement the clock is ideal and no wire is estimated, so the floorplan slack only shows
gross problems. From placement on, wires are estimated from the placement, from global route on
from the routing, and the final figures use parasitics extracted by OpenRCX. The clock is
propagated from clock tree synthesis on.

The script exits with 1 when any stage did not finish or any section is missing or cannot be
parsed, and with 2 when every section is there but a target is missed. The targets are every net
routed, no router DRC violation, no antenna violation, and no negative setup or hold slack at either
corner after the final stage.

Results
-------

The runs below were made with ``make pnr UNIT=<unit> NUM_CORES=2`` on 20 December 2026 between
13:00 and 14:30 UTC, on the sources of that day, with up to three units running at once on a
machine shared with other jobs (load average 10 to 30 on 8 cores). Wall times are therefore long.
The ``mrl_csr`` run was stopped during placement when the
pin hook was added and was resumed from placement, so its synthesis (145 s) and floorplan (405 s)
times come from the first call. The ``mrl_csr`` run was stopped during detailed routing at 14:29
for lack of time. ``mrl_time`` and ``mrl_ffe`` were laid out again on the sources that synthesis reads in this release
(section Runs of this release).

.. list-table::
   :header-rows: 1
   :widths: 14 12 10 22 42

   * - Unit
     - Cells
     - Macros
     - Last stage finished
     - Outcome
   * - ``mrl_fe``
     - 4,450
     - 2
     - finish
     - Routed with no DRC or antenna violation (41 diodes). Setup missed at the slow corner on the
       64 ``o_snap_rd_data`` outputs, and hold missed by 0.010 ns at two macro address pins at the
       slow corner. 5,101 cells after the final stage, 41.1 % utilization, die 1,355.66 µm square,
       3.150 mW at the slow corner and 5.190 mW at the fast corner.
   * - ``mrl_csr``
     - 19,573
     - 1
     - grt
     - Setup missed at the slow corner at 9 endpoints from ``i_paddr`` to ``o_prdata``. No antenna
       violation after global route. Detailed routing was stopped in its first pass with 9,923
       violations at 40 % of the pass.

Cells are the standard cells after floorplan, with tap cells and the buffers of the floorplan repair.
``mrl_fe`` holds the 2048x64 and 512x64 single-port macros of the snapshot, and ``mrl_csr`` holds a
256x32 dual-port macro.

Worst setup and hold slack in ns after each stage:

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
     - floorplan
     - −0.622
     - 4.604
     - −0.686
     - −0.255
   * - ``mrl_fe``
     - place
     - −1.342
     - 4.507
     - −0.451
     - −0.160
   * - ``mrl_fe``
     - cts
     - −1.952
     - 4.251
     - 0.276
     - 0.202
   * - ``mrl_fe``
     - grt
     - −1.949
     - 4.197
     - 0.314
     - 0.202
   * - ``mrl_fe``
     - final
     - −1.715
     - 4.282
     - −0.010
     - 0.007
   * - ``mrl_csr``
     - floorplan
     - 2.214
     - 3.768
     - −0.500
     - −0.195
   * - ``mrl_csr``
     - place
     - −1.184
     - 2.323
     - −0.067
     - −0.031
   * - ``mrl_csr``
     - cts
     - −0.079
     - 2.564
     - 0.230
     - 0.200
   * - ``mrl_csr``
     - grt
     - −0.189
     - 2.451
     - 0.249
     - 0.201

Stage wall times in seconds:

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 12 12 12 12

   * - Unit
     - synth
     - floorplan
     - place
     - cts
     - grt
     - route
     - finish
   * - ``mrl_fe``
     - 34
     - 30
     - 200
     - 20
     - 320
     - 1593
     - 177
   * - ``mrl_csr``
     - 145
     - 405
     - 360
     - 112
     - 1175
     - 1318 (stopped)
     - not run

The floorplan figures come before any buffering of the reset and other high-fanout nets, and hold
is only repaired during clock tree synthesis, so negative slack before that stage is expected.
The setup misses that remain after clock tree synthesis are listed as known issues. Every one lies
on a path from a unit input or a macro output to a unit output, where the port budgets leave
4.887 ns or less.

Later runs
----------

Four more runs were made on 20 December 2026 after the table above, each with ``NUM_CORES=2``.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Unit
     - Sources
     - Outcome
   * - ``mrl_fe``
     - with the snapshot read data register
     - Routed with no DRC or antenna violation. Setup met at both corners (1.857 ns slow, 4.296 ns
       fast). Hold missed by 0.122 ns at the slow corner (total −0.827 ns, at an address pin of the
       512x64 macro) and by 0.017 ns at the fast corner. 5,660 cells, 41.1 % utilization, 3.870 mW
       slow and 6.290 mW fast.
   * - ``mrl_top``
     - the whole design before the last area cuts (563,766 cells, 30 macros)
     - Synthesis 1,859 s, floorplan 1,301 s, die 5.64 mm square. After the floorplan setup −0.023 ns
       slow and 3.669 ns fast, hold −0.728 ns slow and −0.273 ns fast. Placement took about
       2 h 30 min. After placement setup −5.737 ns slow (total −3,059 ns) and 0.458 ns fast, hold
       −0.354 ns slow and −0.118 ns fast. Clock tree synthesis was running when this was written.
   * - ``mrl_loop``
     - shipped
     - Placement 462 s, clock tree 148 s, global route 1,020 s, die 1.44 mm square. After global
       route setup 0.035 ns slow and 2.943 ns fast, hold 0.501 ns slow and 0.143 ns fast. Detailed
       routing was running when this was written.
   * - ``mrl_fft``
     - shipped
     - Placement 492 s, clock tree 137 s, die 1.92 mm square. After clock tree synthesis setup
       1.700 ns slow and 5.904 ns fast, hold 0.223 ns slow and 0.200 ns fast. Global route was
       running when this was written.

Runs of this release
--------------------

``mrl_time`` and ``mrl_ffe`` were laid out again on the sources that synthesis reads in this release, with
``make pnr UNIT=<unit> NUM_CORES=2``, started on 21 December 2026 at 12:34 UTC (``mrl_ffe``) and
12:36 UTC (``mrl_time``), each pinned to two cores of a machine shared with other jobs at a load
average of about 8. Both used the shared configuration and constraints. Detailed routing was still
in its second optimization pass for both units when these figures were written, with 18,849
violations left in ``mrl_time`` and 17,144 in ``mrl_ffe``, so no DRC, antenna or final timing figure
exists.

.. list-table::
   :header-rows: 1
   :widths: 14 12 10 22 42

   * - Unit
     - Cells
     - Macros
     - Last stage finished
     - Outcome
   * - ``mrl_time``
     - 25,622
     - 0
     - grt
     - Setup missed at the slow corner at 2 endpoints after global route, by 0.142 ns at
       ``u_pps/commit_refused_r`` (total −0.146 ns) and by less than 0.005 ns at
       ``u_pps/commit_apply_r``. Both paths start at the cycle counter ``u_base/o_cycle`` and run
       through the edge compare of the running schedule into the registered commit judge. Hold met
       at both corners. 25,336 cells after global route, 42.2 % utilization, die 902 µm square.
   * - ``mrl_ffe``
     - 33,197
     - 1
     - grt
     - Setup missed at the slow corner at 12 endpoints after global route, by up to 0.291 ns (total
       −1.531 ns), all outputs reached from unit inputs (worst ``i_result`` to ``o_refusal`` and
       ``o_status``, then ``o_upd`` and ``o_cmd``), where the chip-port budgets leave 4.887 ns.
       Hold met at both corners. 34,826 cells after global route, 44.7 % utilization, die 1,088 µm
       square with the 64x64 macro of the working sums.

Worst setup and hold slack in ns after each stage:

.. list-table::
   :header-rows: 1
   :widths: 14 12 14 14 14 14

   * - Unit
     - Stage
     - Setup, slow
     - Setup, fast
     - Hold, slow
     - Hold, fast
   * - ``mrl_time``
     - floorplan
     - 0.798
     - 3.159
     - 0.075
     - −0.082
   * - ``mrl_time``
     - place
     - −0.681
     - 2.582
     - 0.193
     - −0.032
   * - ``mrl_time``
     - cts
     - −0.076
     - 2.860
     - 0.362
     - 0.200
   * - ``mrl_time``
     - grt
     - −0.142
     - 2.875
     - 0.374
     - 0.207
   * - ``mrl_ffe``
     - floorplan
     - 0.977
     - 3.270
     - −0.601
     - −0.220
   * - ``mrl_ffe``
     - place
     - −0.767
     - 2.535
     - −0.135
     - −0.031
   * - ``mrl_ffe``
     - cts
     - 0.003
     - 2.803
     - 0.235
     - 0.200
   * - ``mrl_ffe``
     - grt
     - −0.291
     - 2.701
     - 0.270
     - 0.198

The stages took 123 s of synthesis, 34 s of floorplan, 339 s of placement, 76 s of clock tree
synthesis and 912 s of global route for ``mrl_time``, and 127 s, 70 s, 379 s, 149 s and 1,223 s
for ``mrl_ffe``. The failing endpoints were read from the global route database with
``report_checks`` at the slow corner.

What was not run
----------------

``mrl_corr`` and ``mrl_acq`` were not laid out alone, ``mrl_loop``, ``mrl_fft``, ``mrl_time`` and
``mrl_ffe`` were not routed to the end, and the whole design has no clock tree or routed timing. KLayout DRC and LVS, the gate-level test of the netlist, and the reset
check of the netlist in Icarus were not run on any unit.
