Synthesis and timing
====================

The full design (``rtl/mrl_top.f``, top ``mrl_top``) is synthesized for IHP SG13G2 with the stock
OpenROAD flow and timed with OpenSTA at the slow corner. ``SYNTHESIS`` is defined, so the RAM
wrappers instantiate the IHP SRAM macros. You run it with::

   make synth

The target writes everything into ``build/synth``. The flow skips its synthesis step while no source
file is newer than the netlist, so a second run only repeats the timing. The flow does not track
``syn/config.mk`` or ``syn/canonicalize.tcl``, so you must delete ``build/synth/flow`` after you
change either of them.

What is run
-----------

``scripts/synth.sh`` runs three steps and prints a progress line for each.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Step
     - Contents
   * - Flow synthesis
     - ``make synth`` of the OpenROAD flow with ``syn/config.mk``. The netlist is
       ``build/synth/flow/results/ihp-sg13g2/mrl_top/base/1_2_yosys.v`` and the Yosys statistics per
       module are copied to ``build/synth/synth_stat.txt``.
   * - Netlist timing
     - ``sta`` runs ``syn/sta.tcl`` on the netlist as mapped, with the slow standard-cell library
       (``sg13g2_stdcell_slow_1p08V_125C``) and the slow libraries of the macros. Reports go to
       ``build/synth/sta``.
   * - Buffered timing
     - ``openroad`` runs ``syn/repair.tcl``, which buffers the netlist with
       ``repair_design -pre_placement`` and repeats the checks. Reports go to ``build/synth/repair``.

Both timing steps write the same files: ``summary.rpt`` (worst and total slack, counts of failing
and tight endpoints), ``setup_top20.rpt`` (the 20 worst endpoints), ``setup_paths.rpt`` (their
paths), ``tight_endpoints.rpt`` (every endpoint under the margin with its start point) and
``drv.rpt`` (slew, load and fanout violators). ``sta`` also writes ``hold_top20.rpt`` and
``check_setup.rpt``.

Flow settings
-------------

The flow uses the slang front end, ``SYNTH_ARGS = -noabc`` and ``CORNERS = slow fast``. Every
SRAM macro of ``$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram`` is listed in the LEF, GDS and Liberty
variables, so the wrappers can pick any size. Synthesis is hierarchical
(``SYNTH_HIERARCHICAL = 1``) and keeps every module above 2,000 NAND2 equivalents, which gives the
cell count of each unit.

One setting departs from the defaults. ``syn/canonicalize.tcl`` sets ``fsm_encoding`` to ``none``
on every wire. Yosys 0.69 stops on an internal assertion in ``fsm_extract`` for this design, and the
hierarchical flow runs the FSM pass without the ``SYNTH_ARGS`` options. State registers therefore
keep the encoding of the RTL.

``SYNTH_MEMORY_MAX_BITS`` keeps the flow's default of 4,096 bits. Every array above 1,024 bits is an
SRAM macro behind ``mrl_ram_1p`` or ``mrl_ram_2p``, or is listed below with the reason it stays in
flops, and the largest constant table (the 256 × 16 cosine table of the 2,048-point FFT stage) is
exactly at the limit.

Constraints
-----------

``syn/constraint.sdc`` holds one clock and the port budgets. The same file is meant for layout. The
period is set as ``clk_period``, the name from which the flow takes the delay target of ABC, so ABC
maps with ``-D 12219`` (picoseconds). ``dv/fft/synth.sdc`` sets it the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Constraint
     - Value
     - Reason
   * - ``i_clk`` period
     - 12.219 ns
     - 81.84 MHz
   * - Input delay, maximum
     - 3.666 ns
     - Every synchronous input comes from a register on the same clock outside the block. 30 % of
       the period is left for its clock-to-output time and routing, and 70 % for the logic inside.
   * - Input delay, minimum
     - 0.30 ns
     - The fastest external source is a register with no logic after it, so the hold check at the
       first flop uses its clock-to-output time alone.
   * - Output delay, maximum
     - 3.666 ns
     - 30 % of the period for routing and setup at the receiving register.
   * - Output delay, minimum
     - −0.20 ns
     - The receiving register is given a 0.2 ns hold requirement.
   * - Input drive
     - ``sg13g2_buf_4``
     - A typical on-chip driver instead of an ideal source.
   * - Output load
     - 10 fF
     - A few gate inputs and a short route.
   * - ``i_event``
     - false path
     - The event input is asynchronous and enters through the two-flop ``mrl_sync`` wrapper. No
       input delay is set on it.

Note that the reset input ``i_rst_n`` is synchronous and is timed as an ordinary data input.

Reading the figures
-------------------

Before placement there is no clock tree and no wire. The clock is ideal, so only data pins are
timed, and the figures leave out wire delay. In the netlist as mapped, reset and other
high-fanout nets are not buffered, and a net that drives thousands of pins shows a delay of hundreds
of nanoseconds that no layout would keep. The buffered step removes that effect with gain-based
buffering before placement. The buffered figures are therefore the ones to compare with the period.
A path is called tight when its setup slack is under 1.222 ns (10 % of the period).

Hold is reported for the netlist as mapped only. Every SRAM macro asks for about 1 ns of hold on
its inputs at the slow corner, which the flow repairs after clock tree synthesis, so hold failures
at macro pins are expected at this stage.

Measured figures
----------------

The figures below come from one call of ``make synth`` with ``NUM_CORES=2`` on 3 January 2027, on
the sources of this release, which synthesis reads as they are on the release commit (``slang -E``
with ``SYNTHESIS`` defined gives the same text). The machine ran several layouts at the same time
(load average about 18 on 8 cores), and the whole target took 3,046 s of wall time, 2,618 s of them
in the flow's synthesis step.

Cells by unit (local cells of every module under each top-level instance, with the SRAM macros
counted as one cell each), summed from the per-module statistics in ``build/synth/synth_stat.txt``:

.. list-table::
   :header-rows: 1
   :widths: 34 18 16 18

   * - Unit
     - Cells
     - Flops
     - Cell area (mm²)
   * - ``u_acq`` (with both FFTs and the cross-correlation check)
     - 203,289
     - 20,196
     - 2.928
   * - ``u_corr``
     - 137,518
     - 22,751
     - 2.500
   * - ``u_loop``
     - 41,898
     - 6,091
     - 0.728
   * - ``u_ffe``
     - 29,401
     - 2,231
     - 0.374
   * - ``u_time``
     - 25,452
     - 1,772
     - 0.309
   * - ``u_csr``
     - 16,509
     - 3,038
     - 0.297
   * - ``u_fe``
     - 3,173
     - 339
     - 0.044
   * - ``mrl_top`` and small modules
     - 3,838
     - 1,039
     - 0.090
   * - Total
     - 461,078
     - 57,457
     - 7.269

The cell area leaves out the macros. The 31 SRAM macros add 4.103 mm², so the design takes
11.37 mm² before placement, against the area target of 520,000 cells. ``mrl_fe`` and
``mrl_fe_snap_ram`` are below the flow's keep size, so the cells of the snapshot read register are
counted under ``mrl_top``.

SRAM macros:

.. list-table::
   :header-rows: 1
   :widths: 45 15 40

   * - Macro
     - Count
     - Use
   * - ``RM_IHPSG13_1P_2048x64_c2_bm_bist``
     - 1
     - snapshot
   * - ``RM_IHPSG13_1P_512x64_c2_bm_bist``
     - 2
     - snapshot, cross-correlation candidates
   * - ``RM_IHPSG13_1P_1024x64_c2_bm_bist``
     - 1
     - code spectrum
   * - ``RM_IHPSG13_1P_1024x32_c2_bm_bist``
     - 4
     - reorder ping-pong
   * - ``RM_IHPSG13_1P_256x48_c2_bm_bist``
     - 1
     - loop channel state
   * - ``RM_IHPSG13_1P_64x64_c2_bm_bist``
     - 1
     - handover working sums
   * - ``RM_IHPSG13_2P_1024x32_c2_bm_bist``
     - 4
     - FFT delay lines, non-coherent accumulator
   * - ``RM_IHPSG13_2P_512x32_c2_bm_bist``
     - 2
     - FFT delay lines
   * - ``RM_IHPSG13_2P_256x32_c2_bm_bist``
     - 5
     - FFT delay lines, measurement FIFO
   * - ``RM_IHPSG13_2P_64x32_c2``
     - 10
     - FFT delay lines, result table (eight side by side)

Slow corner timing:

.. list-table::
   :header-rows: 1
   :widths: 50 20 20

   * - Figure
     - As mapped
     - After ``repair_design -pre_placement``
   * - Worst setup slack
     - 2.240 ns
     - 2.153 ns
   * - Total negative setup slack
     - 0
     - 0
   * - Failing setup endpoints
     - 0
     - 0
   * - Setup endpoints under 1.222 ns
     - 0
     - 0
   * - Worst hold slack
     - −0.728 ns
     - −0.728 ns
   * - Instances
     - 461,078
     - 504,900

Every setup endpoint has more than the 1.222 ns margin (10% of the period), both as mapped and
after buffering. The worst endpoint after buffering is ``o_pslverr`` at 2.153 ns, reached from
``i_pwdata`` through the register decode and the response multiplexer of ``u_csr``. The next
endpoints, at 2.50 ns, are the command registers of the correlator channels. Hold at the macro inputs fails by up to
0.728 ns before clock tree synthesis (1,425 endpoints as mapped), as explained above, and is left to
the hold repair of the layout.

PPS commit refusal
------------------

A period or offset commit takes two wait states and its decision is registered in the second access
cycle, and the enable refusal is judged one cycle ahead and registered, as the Time unit chapter
describes. The in-pulse test of a commit compares the reach of the new target with the count of a
pulse held from before an enable, with no adder in front of the compare. No endpoint of ``u_time``
is among the 20 worst after buffering in the run above, so each has at least 2.71 ns. The unit
figures are in the Time unit chapter, section Timing.

Loop engine alone
-----------------

``mrl_loop`` is synthesized on its own with the flow's synthesis step and the same
``syn/config.mk``, with ``DESIGN_NAME`` and ``VERILOG_FILES`` replaced on the command line. The
flow defines ``SYNTHESIS``, so ``mrl_ram_1p`` places the IHP macro. You run it from the repository
with::

   mkdir -p build/synth_loop
   TMPDIR=/tmp make -C build/synth_loop -f $FLOW_HOME/Makefile \
       DESIGN_CONFIG=$PWD/syn/config.mk WORK_HOME=$PWD/build/synth_loop \
       DESIGN_NAME=mrl_loop DESIGN_NICKNAME=mrl_loop \
       VERILOG_FILES="$(sed "s|^|$PWD/|" rtl/loop/mrl_loop.f | tr '\n' ' ')" synth

The statistics are in ``build/synth_loop/reports/ihp-sg13g2/mrl_loop/base/synth_stat.txt``. The
flop version was synthesized in the same way from the sources before the change, with the four RAM
wrapper files added in front of its file list. Only synthesis was run, no timing.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Figure
     - Channel state in flops
     - Channel state in SRAM
   * - Cells, whole ``mrl_loop``
     - 156,033
     - 64,551
   * - Flops
     - 17,890
     - 7,349
   * - Cell area, whole ``mrl_loop`` (mm²)
     - 2.308
     - 1.003
   * - SRAM macros
     - none
     - one ``RM_IHPSG13_1P_256x48_c2_bm_bist`` (0.071 mm²)
   * - Cells of the ``mrl_loop`` module itself
     - 99,598
     - 5,965
   * - Cells of ``mrl_loop_engine`` (with its submodules)
     - 48,953
     - 51,098

The engine grows by about 2,100 cells for the word multiplexers of the load and the write-back.

The 32-entry data-bit FIFO (2,208 bits) stays in flops and takes 7,485 cells (0.188 mm²). The
narrowest IHP dual-port macros hold 64 words, so the FIFO would take three 64-word macros (at least
0.145 mm² by their datasheet areas, half of it unused) plus a registered output stage to keep its
combinational head. The saving is under 0.04 mm², and each macro adds a placement blockage and
power-grid straps, so the FIFO is kept in flops. It is below the 4,096-bit limit of the flow.

The loop filters were then moved onto one shared accumulator, the multiplier products are summed as
they arrive instead of being stored, and the negators of the CORDIC and divider operands are shared
(see the loop engine section). The unit was measured before and after this change with
``make synth-unit UNIT=mrl_loop``, which runs the flow's Yosys step and then OpenSTA and
``repair_design`` at the slow corner. Both runs were made on 20 December 2026.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Figure
     - Before
     - After
   * - Cells, whole ``mrl_loop``
     - 64,551
     - 41,975
   * - Flops
     - 7,349
     - 6,086
   * - Cell area without the macro (mm²)
     - 1.003
     - 0.722
   * - Cells of ``mrl_loop_engine`` (with its submodules)
     - 51,098
     - 28,483
   * - Worst setup slack after buffering
     - 2.436 ns
     - 2.436 ns
   * - Failing setup endpoints after buffering
     - 0
     - 0

The ``mrl_loop_engine`` module itself falls from 38,911 cells and 3,269 flops to 11,993 cells and
1,856 flops, and the new ``mrl_loop_filter`` takes 4,265 cells and 152 flops. After buffering the
unit has 46,618 instances, against 70,159 before. A service without status reads now takes at most
180 cycles against the bound of 256, as counted in the loop engine section.

Register read path
------------------

The register block and the time unit were synthesized inside ``mrl_top`` with the five large units
as black boxes, in one flat module, with this command::

   make synth BUILD=build/regs SYNTH_BLACKBOXES="mrl_acq mrl_corr mrl_loop mrl_ffe mrl_fe" SYNTH_HIERARCHICAL=0

The flow's Yosys step writes the netlist, and its next step stops because OpenSTA cannot read the
parameter list of a black box instance. To time the netlist, you remove those parameter lists and
run ``syn/sta.tcl`` on it. ``syn/repair.tcl`` needs a LEF master for every instance, so for the
buffered figures the five black box instances are removed as well, and paths from and to them are
not timed. The flat run maps with ABC, unlike the hierarchical full run, so its figures are close to
but not the same as those of a full ``make synth``. The last two columns were measured on the
sources with the read data register.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Path (slow corner)
     - Before, buffered
     - As mapped
     - Buffered
   * - ``i_paddr`` to ``o_prdata``
     - 0.210 ns
     - no path
     - no path
   * - ``u_time/pps_offset_r`` to ``o_prdata``
     - 0.275 ns
     - no path
     - no path
   * - ``o_pslverr``, worst path
     - 1.040 ns (from ``u_time/pps_offset_r``)
     - 0.674 ns (from ``i_pwdata``)
     - 1.092 ns (from ``u_time.u_pps/commit_delta_r``)
   * - Worst endpoint other than ``o_pslverr``
     - 0.210 ns (``o_prdata``)
     - 2.23 ns (``u_time.u_pps/pps_margin_r``)
     - 2.43 ns (``u_time.u_pps/pps_margin_r``)
   * - Endpoints under 1.222 ns
     - 35
     - 1
     - 1

The first column is the same reduced run on the sources before the read data register and the
split of the time unit. The read data register endpoints (``u_csr/o_prdata``) have 3.87 ns of slack
as mapped, and the address register (``u_csr/o_time_addr``) 8.20 ns. No setup endpoint fails.

Flop arrays of the correlator, time and register units
------------------------------------------------------

Every array of the correlator latch bank and mailboxes, the time unit and the register block that
holds more than 1,024 bits was checked against the IHP macros. None of them fits one, so they stay
in flops. No single array exceeds 4,096 bits.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Storage
     - Bits
     - Reason it stays in flops
   * - Epoch latch bank (``latch_bank_r`` and ``latch_active_r`` of ``mrl_corr``)
     - 16 × 161 = 2,576
     - The four lanes write it in the same cycles, each lane one channel of its own slot, and the
       record copy of ``mrl_csr_meas`` reads one entry in the cycle it asks for it. A macro takes one
       write per port and cycle and returns its data a cycle later, which would change the record
       timing at the ports. Split by lane, each bank would hold 4 entries, against 64 words in the
       smallest macro.
   * - Dump mailboxes (one ``dump_t`` register in each ``mrl_corr_channel``)
     - 16 × 317 = 5,072 in 16 separate registers
     - The four lanes write their channels' mailboxes in the same frame, and the loop engine and the
       handover unit each read any channel in the same cycle. The flow sees 16 registers of 317 bits,
       not one memory.
   * - Measurement FIFO (``mrl_csr_meas``)
     - 256 × 32
     - Already in a 2P 256x32 macro behind ``mrl_ram_2p``.
   * - Event FIFO (``mrl_csr``)
     - 8 × 72 = 576
     - Under 1,024 bits.

The time unit holds no array.

Correlator alone
----------------

The table compares two runs of ``make synth-unit UNIT=mrl_corr`` on 20 December 2026, both on 8 cores
shared with other jobs. The first run used the correlator before its area cuts and the second the
RTL as shipped. On the second, ``make test-corr`` passes with every dump and record bit-exact and
the formal job of the correlator passes. The flop total of the first run was not kept, so its row
gives only the modules that were read.

.. list-table::
   :header-rows: 1
   :widths: 50 20 20

   * - Figure
     - Before
     - After
   * - Cells, every module of ``mrl_corr``
     - 155,931
     - 137,555
   * - Cells of ``mrl_corr`` itself
     - 21,454
     - 21,645
   * - Cells of one ``mrl_corr_channel``
     - 5,260 to 5,459
     - 4,301 to 4,495
   * - Cells of one ``mrl_corr_lane``
     - 12,157 to 12,433
     - 11,160 to 11,481
   * - Flops (``sg13g2_dfrbpq_1``), every module
     - not kept
     - 22,751
   * - Flops of ``mrl_corr`` itself, of channel 0 and of lane 0
     - 2,671, 1,097 and 1,175
     - 2,687, 996 and 1,032
   * - Worst setup slack, as mapped
     - 3.147 ns
     - 2.386 ns
   * - Worst setup slack after buffering
     - 3.379 ns
     - 2.849 ns
   * - Failing setup endpoints after buffering
     - 0
     - 0
   * - Setup endpoints under 1.222 ns after buffering
     - 0
     - 0
   * - Flow synthesis time
     - 335 s
     - 587 s

The largest single cut comes from the reset. The channel state and the rate and align slots were reset as
a whole, and a synchronous reset costs a gate on every flop. Only their control fields are reset now
(the Frame section of the Correlator unit description gives the reasoning). The other cuts remove
stored copies and move work that runs only in a channel's slot into its lane. The start
index is held once beside the command slot instead of in the slot and in the channel state, and it
follows the command input while the channel is idle, which keeps it known without a reset. A run of
``make synth-unit UNIT=mrl_corr`` with a reset on the start index instead gave 142,885 cells. The
first ms and the bit count of a dump are derived at the dump instead of stored. The tags of both
update sources are compared before the source is picked, which takes the data multiplexer out of the
load enables. In the lanes, finished sums are tested against the channel's tag with one bit, the
accumulators restart by a flag instead of being cleared, only the carry and the upper bits of each
replica crossing are registered, and the zeros of an idle channel's record are formed once at the
latch read port.

After buffering, the worst endpoints of the second run are the outputs of the latch read port,
which now clears the record of an idle channel, and those of the first run were the outputs of the
mailbox read ports. Both ports are combinational from the channel select. As mapped, the worst
endpoint of the second run is the registered apply-index compare of the rate slot in each lane
(``rate_due_r``). Nearly half of the cells of ``mrl_corr`` itself are buffers that the mapping puts
behind the latch bank and mailbox flops, which drive the read multiplexers.

One unit alone
--------------

``make synth-unit`` runs the same three steps on one unit alone and writes into
``build/synth_<unit>``. ``make synth-acq`` is the same run for ``mrl_acq``::

   make synth-unit UNIT=mrl_time
   make synth-acq

``syn/unit.mk`` includes ``syn/config.mk`` and changes only the top module and the file list. The
file list is chosen by ``syn/unit_files.mk``, which the layout shares. A unit with its own list
(``rtl/acq/mrl_acq.f``) is built from it, and any other unit from the packages, the common modules
and its own folder in ``rtl/mrl_top.f``. The clock and the port budgets come from
``syn/constraint.sdc``, so the ports of the unit get the budgets of chip ports.

The table compares two runs of ``make synth-acq`` on 20 December 2026 with the same scripts, both on
8 cores shared with other jobs. The first run used the RTL with the result table in flops and the drift multiplier fed
without a register. The second used the RTL with the result table in SRAM, the registered drift
operand, the registered peek port and the snapshot cancel.

.. list-table::
   :header-rows: 1
   :widths: 50 20 20

   * - Figure
     - Before
     - After
   * - Cells, every module of ``mrl_acq`` (macros counted as cells)
     - 339,571
     - 261,835
   * - Cells of ``mrl_acq_results``
     - 82,154
     - 4,100
   * - Flops (``sg13g2_dfrbpq_1``)
     - 27,236
     - 19,831
   * - SRAM macros
     - 17
     - 25
   * - Cell and macro area
     - 7.27 mm²
     - 6.56 mm²
   * - Worst setup slack, as mapped
     - −295.380 ns
     - 2.133 ns
   * - Worst setup slack after buffering
     - −0.966 ns
     - 2.034 ns
   * - Total negative setup slack after buffering
     - −13.360 ns
     - 0
   * - Failing setup endpoints after buffering
     - 29
     - 0
   * - Setup endpoints under 1.222 ns after buffering
     - 51
     - 0
   * - Flow synthesis time
     - 25 min 7 s
     - 19 min 16 s

Before, every failing endpoint ran from ``u_ctrl/state_r`` into ``u_ctrl/u_drift/low_r`` and
``high_r``. The drift operand is now a register in ``mrl_acq_ctrl``, and the frequency comes from a
kept entry instead of a 32-way read. A run between the two, without the register after the RAM on
the peek port, failed by 0.399 ns at 144 endpoints after buffering, all of them from the data
output of the result RAM through the strongest-PRN comparison of ``mrl_acq_xcorr``. The peek port
has been registered since, and no endpoint of ``mrl_acq`` is now under 1.222 ns after buffering.
The worst endpoint is ``u_feed/pending_tag_r``. Hold at the macro inputs fails by up to 0.728 ns
before clock tree synthesis in both runs, as in the full design.

The cross-correlation check was then reduced for area. Its three wide multipliers became one
shift-and-add product in ``mrl_acq_leak``, which compares one bit a cycle, the six wide compares of
``mrl_acq_xcorr`` became two shared ones, and ``mrl_acq_cand`` keeps only the order keys of its
candidates in flops, with each whole candidate in its SRAM slot. The table compares the modules of
the check in the last full ``make synth`` of the design with a run of ``make synth-acq`` on
20 December 2026 after the change, on 8 cores shared with other jobs. Every result entry of
``make test-acq`` still matches the reference model.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Module
     - Before, cells (flops)
     - After, cells (flops)
   * - ``mrl_acq_xcorr``
     - 13,193 (1,840)
     - 11,151 (1,471)
   * - ``mrl_acq_cand``
     - 13,487 (1,106)
     - 4,530 (509)
   * - ``mrl_acq_leak``
     - 8,066 (654)
     - 3,309 (210)
   * - The three together
     - 34,746 (3,600)
     - 18,990 (2,190)

The same run gives 214,218 cells and 22,265 flops for the whole of ``mrl_acq`` and a worst setup
slack of 2.978 ns as mapped. After buffering the worst setup slack is 2.973 ns, and no setup
endpoint fails. Hold at the macro inputs fails by up to 0.728 ns before clock tree synthesis, as
before.

Snapshot read register
----------------------

Two runs of ``make synth-unit UNIT=mrl_fe`` on 20 December 2026 compare the front end before and
after the register on the snapshot read data. Before it, the word went from the SRAM through the
bank multiplexer straight to ``o_snap_rd_data``.

.. list-table::
   :header-rows: 1
   :widths: 50 20 20

   * - Figure
     - Before
     - After
   * - Cells, every module of ``mrl_fe`` (macros counted as cells)
     - 3,735
     - 4,056
   * - Flops (``sg13g2_dfrbpq_1``)
     - 374
     - 439
   * - Worst setup slack after buffering
     - −0.622 ns
     - 2.707 ns
   * - Failing setup endpoints after buffering
     - 64 (``o_snap_rd_data``)
     - 0

After the change the worst endpoint is the read data register itself, fed by the 2048 × 64 macro
through the bank multiplexer. The figures have no wire delay. The layout of the unit with the
register meets setup and still misses hold at macro pins (see the known issues).

Acquisition feeder
------------------

``mrl_acq_feed`` was cut by sharing and narrowing, with its snapshot reads, job handshake and
forward points unchanged cycle for cycle (see the acquisition unit chapter). Two runs of
``make synth-acq`` on 20 December 2026, both on 8 cores shared with other jobs, give the figures
below. The first used the sources before the snapshot read register and the cut, the second the
sources after both. The feeder figures are its local cells, without ``mrl_acq_replica_gen``
(714 cells in both runs), which the flow keeps as a module of its own.

.. list-table::
   :header-rows: 1
   :widths: 50 20 20

   * - Figure
     - Before
     - After
   * - Cells of ``mrl_acq_feed``
     - 23,409
     - 14,746
   * - Flops of ``mrl_acq_feed`` (``sg13g2_dfrbpq_1``)
     - 3,100
     - 1,885
   * - Cell area of ``mrl_acq_feed``
     - 0.365 mm²
     - 0.233 mm²
   * - Cells, every module of ``mrl_acq`` (macros counted as cells)
     - 254,893
     - 246,109
   * - Flops of ``mrl_acq``
     - 24,511
     - 23,296
   * - Worst setup slack after buffering
     - 2.973 ns
     - 2.973 ns
   * - Failing setup endpoints after buffering
     - 0
     - 0
   * - Setup endpoints under 1.222 ns after buffering
     - 0
     - 0
   * - Flow synthesis time
     - 48 min 21 s
     - 50 min 0 s

The cut has four parts:

* The tag of a job (101 bits) is kept from its promotion until its first point leaves, in a
  two-entry queue, instead of in every read stage and queue entry.
* Each group is folded in the queue entry it has reserved, so the separate fold registers are gone.
* The lane phases come from two 39-bit sums and 0 to 3 steps, instead of eight stored lane offsets
  and a pending copy of them.
* The wipe works on magnitudes turned by the phase quadrant, with products of 3 by 5 bits, and the
  wiped values and folds are narrowed to the 10 and 13 bits they need.

Scratch runs of the flow's synthesis step on the feeder alone (a configuration outside the
repository) put most of the saving in the wipe. The feeder fell from 23,146 to 18,500 cells with
the tags, lane phases and widths, to 17,707 with the quadrant turn on signed products, to 15,457
with the magnitude products and one phase sum in place of two, and to 14,780 with the folds in the
queue. The worst endpoints of ``mrl_acq`` are the same result outputs (``o_result``) in both runs.
No endpoint is under 1.222 ns after buffering in either run, including the wipe, which now starts
at the ``i_snap_rd_data`` input with its 3.666 ns input budget.

Flop arrays
-----------

No array in ``rtl/acq`` or ``rtl/fe`` above 1,024 bits is kept in flops. The largest that remain are
listed below. Each is below the 1,408 bits of the smallest IHP macro, and each is read or shifted
at one entry per cycle next to the logic that uses it.

.. list-table::
   :header-rows: 1
   :widths: 35 25 40

   * - Array
     - Bits
     - Use
   * - Fold queue of ``mrl_acq_feed`` (I and Q)
     - 2 × 4 × 8 × 13 = 832
     - Four groups of eight points, folded in place, ahead of the forward engine
   * - Tag line of ``mrl_acq_power``
     - 5 × 79 = 395
     - Tag of each accumulator pipeline stage
   * - Tag queues (``mrl_acq_tag_fifo``, two instances)
     - 4 × 79 = 316 each
     - Tags beside the forward and inverse engines
   * - Peak list of ``mrl_acq_peak``
     - 6 × 44 = 264
     - Sorted list compared with every power point
   * - Job tags of ``mrl_acq_feed``
     - 2 × 101 = 202
     - Tag of each promoted job until its first point leaves the feeder
   * - Kept entries of ``mrl_acq_results``
     - 4 × 251 + 32
     - Register, handover and peek entries, the peek output register and the issue frequency

The snapshot (2,560 × 64), the code buffer, the reorder buffer, the accumulator and the result table
are SRAM macros.

Handover unit alone
-------------------

The table compares two runs of ``make synth-unit UNIT=mrl_ffe`` on 20 December 2026, on 8 cores
shared with other jobs. The first used the RTL with every channel's working sums in flops. The
second used the RTL with the sums in a 64 × 64 single-port macro, the fifth sum's phase steps
corrected in place, and the stale check taken from the strobe's own index.

.. list-table::
   :header-rows: 1
   :widths: 50 20 20

   * - Figure
     - Before
     - After
   * - Cells, every module of ``mrl_ffe`` (macros counted as cells)
     - 45,013
     - 30,354
   * - Cells of ``mrl_ffe`` without its submodules
     - 20,616
     - 6,458
   * - Cells of ``mrl_ffe_dump`` without its CORDIC
     - 11,967
     - 11,585
   * - Cells of ``mrl_ffe_start``
     - 9,596
     - 9,474
   * - Flops (``sg13g2_dfrbpq_1``)
     - 5,145
     - 2,231
   * - SRAM macros
     - 0
     - 1 (``RM_IHPSG13_1P_64x64_c2_bm_bist``)
   * - Cell and macro area
     - 0.651 mm²
     - 0.437 mm²
   * - Worst setup slack, as mapped
     - −0.325 ns
     - 0.993 ns
   * - Worst setup slack after buffering
     - −0.530 ns
     - 0.803 ns
   * - Failing setup endpoints after buffering
     - 4
     - 0
   * - Setup endpoints under 1.222 ns after buffering
     - 4
     - 4
   * - Worst hold slack, as mapped
     - 0.066 ns
     - −0.601 ns

Before, the four failing endpoints ran from ``i_bb_index`` through the 64-bit increment of the next
sample index and the stale check into ``o_status`` and ``o_refusal``. In the second run the check
subtracted from the strobe's index directly, which took the increment off that path, and that path
was still the worst after buffering (``i_bb_index`` to ``o_status``, 0.803 ns). The hold failures of
the second run are all at the inputs of the new macro (66 endpoints), before clock tree synthesis,
as in the full design. The ``u_ffe`` row of the full design above is from the earlier ``make synth``
and was not run again. A later run of the same target on 3 January 2027, on the sources that split
the stale test at bit 26, register the apply index and leave the wide fields of a weak idle to the
start engine, gave 1.693 ns of worst setup slack after buffering, on the path from ``i_result``
through the stale test to ``o_status``, with no endpoint under 1.222 ns and 32,224 instances.

FFT unit
--------

``mrl_fft`` at L = 11 can be synthesized alone, which is how the FFT figures are measured. You run
it with::

   make synth-fft

The target runs the synthesis step of the OpenROAD flow with ``dv/fft/synth.mk``. That file takes
``syn/config.mk`` and replaces the top (``mrl_fft``), the file list (``rtl/fft/mrl_fft.f``), the
constraints (``dv/fft/synth.sdc``, with the clock and port budgets of the full design) and the
memory limit, which is the stock 4,096 bits. The target prints the cells of every module that the
flow keeps, then buffers the netlist and times it at the slow corner with
``dv/fft/synth_timing.tcl``. Everything goes into ``build/synth-fft``, and the flow skips its
synthesis step while the sources are unchanged.

Each table below compares two runs of the same flow step. The first column is from the sources
before the twiddle tables were sized per stage, where every multiplier held the 2,048-point octant
and formed four products. That run needed ``SYNTH_MEMORY_MAX_BITS=16384`` on the command line,
because its 512 × 31 bit tables are over the stock limit. The second column is from the current
sources with the stock limit.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15

   * - Twiddle multiplier
     - Group
     - Cells before
     - Cells now
   * - ``g_stage[1].g_mult.u_mult``
     - 2,048
     - 13,527
     - 9,208
   * - ``g_stage[3].g_mult.u_mult``
     - 512
     - 12,879
     - 8,172
   * - ``g_stage[5].g_mult.u_mult``
     - 128
     - 12,386
     - 7,128
   * - ``g_stage[7].g_mult.u_mult``
     - 32
     - 12,128
     - 7,091
   * - ``g_stage[9].g_mult.u_mult``
     - 8
     - 11,092
     - 2,830
   * - All five
     -
     - 62,012
     - 34,429
   * - ``mrl_fft`` with every submodule
     -
     - 84,559
     - 57,152

Sizing the tables per stage alone brought the five multipliers to 62,112 cells in a run between the
two, so the tables were never the bulk of them. The products are. The multiplier now takes three
Booth-recoded products in carry-save form, and the 8-point group a single constant product, as the
FFT unit chapter describes. ``mrl_acq`` holds two instances of the same ``mrl_fft``, so the twiddle
multipliers of both transforms come to about 68,858 cells. That figure is twice the unit figure,
not a run of the full design, and ABC varies by a few hundred cells per module from one change to
the next.

The flow's memory report for the unit lists no inferred memory over 4,096 bits. The largest is the
cosine table of the 2,048-point group (256 × 16 bits, exactly the limit), and the next the sine
table beside it (256 × 15 bits).

Apart from the constant tables, every array in ``rtl/fft`` over 1,024 bits is in a 2P macro. The
flip-flop arrays that remain are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Array
     - Size
     - Reason it stays in flip-flops
   * - Delay lines of stages 5 to 10 (L = 11)
     - 32, 16, 8, 4, 2 and 1 words of 32 bits, 2,016 bits in all
     - None is over 1,024 bits, which ``mrl_ram_2p`` keeps in flip-flops, and the smallest 2P macro
       has 64 words. The lines cannot share one macro, because each one is read and written on
       every advance.
   * - Tags of each twiddle multiplier
     - 3 × 4 bits
     - Pipeline tags (valid, first, inverse) that move on every advance.

The unit after buffering:

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Figure
     - Value
   * - Worst setup slack (from the 1024-word delay line RAM to its output register)
     - 4.469 ns
   * - Worst setup slack into the carry-save registers of the twiddle products
     - 5.579 ns
   * - Flip-flops
     - 4,221

Time-transfer and servo core
----------------------------

``make synth-tts`` synthesizes ``mrl_tts`` alone (``rtl/mrl_tts.f``) with ``syn/tts/config.mk``,
which takes the baseband's flow settings and SRAM macro lists and retargets them, and times it at
the slow corner with ``syn/tts/constraint.sdc`` and a margin of 0.8 ns (10% of 8 ns). The steps and
reports are those of ``make synth`` and land in ``build/synth_tts``.

The constraints time ``i_clk``, ``i_clk_dmtd`` and ``i_clk_ref`` at 125 MHz. The clocks are
asynchronous, and each ordered pair of them gets ``set_max_delay 8.0 -ignore_clock_latency``, which
bounds every crossing by one period of the receiving clock. Asynchronous clock groups are not
declared, because OpenSTA would drop those bounds. The paths from the ``i_clk`` and ``i_clk_ref``
ports to the helper clock are false paths, since the DDMTD samples those clocks as data. The receive
toggle and ``i_pps_in`` are held to windows of 0 to 1 ns and 0 to 0.4 ns at the first flops of their
synchronizers, with clock latency, setup and hold included (interface specification, Timing
constraints). Every other input has 30% of a period of input delay on its own clock, and every
output 30% of output delay on ``i_clk``.

Both timing steps also write ``windows.rpt`` with the minimum and maximum slack of each window, and
add the count of missed windows to ``summary.rpt``. The constraints stop the run when a window's
first flop is not found, and ``make synth-tts`` fails when a window is missed or has no timed path.

The figures below come from one ``make synth-tts`` on the sources of this release, run on
4 January 2027.

============================== ======== ============ ===========================================
Instance                       Cells    Area (um²)   Contents
============================== ======== ============ ===========================================
``u_dmtd``                     7,256    102,900      samplers, deglitchers, phase and averages
``u_tod``                      16,022   190,000      registers and counter
``u_stamp``                    19,259   482,900      stamp arithmetic, phase extrapolation,
                                                     staging, shared adder, FIFO with 5 macros
``u_servo``                    17,071   228,100      registers and states, filter program and
                                                     multiplier
``mrl_tts`` total              60,360   1,015,500    5,638 flops, five RM_IHPSG13_2P_64x22 macros
                                                     (196,992 um²)
============================== ======== ============ ===========================================

Each row sums the instance with its submodules. The top level adds 752 cells of APB slave and glue.

The worst setup slack is 0.196 ns, both as mapped and after pre-placement buffering, and no endpoint
fails. Four endpoints are inside the 0.8 ns margin: the four stamp windows, whose bounds are far
shorter than a cycle. ``o_pslverr`` has 0.93 ns, from ``i_rst_n`` through the region strobes and
the state refusals, which runs from port to port within one cycle. ``i_pwdata`` does not reach
``o_pslverr``, because every region registers its value refusals a cycle ahead. The
servo makes the range test of a step in the commit cycle and registers it (servo design document,
States), so the step reaches the time of day from flops. Hold misses by up to 0.506 ns after
buffering (121 endpoints as mapped), nearly all at data inputs of the FIFO macros, which the
layout's hold repair fixes (known issues).

Every window is met. The clocks are ideal here, so the slacks cover only the data part of each
window, and the clock latencies are left to the layout, where the pulse windows miss (known issues).

=============== ================================================ =========== ===========
Window          First flop                                       Min slack   Max slack
=============== ================================================ =========== ===========
``rx_rise``     ``u_stamp/u_rx.u_rise_sync.stage_r[0]``          0.327 ns    0.522 ns
``rx_fall``     ``u_stamp/u_rx.u_fall_sync.first_r``             0.327 ns    0.522 ns
``pulse_rise``  ``u_stamp/u_pulse.u_rise_sync.stage_r[0]``       0.061 ns    0.196 ns
``pulse_fall``  ``u_stamp/u_pulse.u_fall_sync.first_r``          0.061 ns    0.196 ns
=============== ================================================ =========== ===========

The slacks are those after buffering, and they are the same as mapped. The first flop of each
synchronizer has no reset, so its D pin is driven by the input net alone.
