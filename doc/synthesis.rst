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

Two settings depart from the defaults:

* ``syn/canonicalize.tcl`` sets ``fsm_encoding`` to ``none`` on every wire. Yosys 0.69 stops on an
  internal assertion in ``fsm_extract`` for this design, and the hierarchical flow runs the FSM pass
  without the ``SYNTH_ARGS`` options. State registers therefore keep the encoding of the RTL.
* ``SYNTH_MEMORY_MAX_BITS`` is 16,384 instead of 4,096. The FFT twiddle tables (512 × 31 bits each)
  are constant and become logic. The same limit admits the flop array that is listed under the
  open issues below, which would otherwise be refused.

Constraints
-----------

``syn/constraint.sdc`` holds one clock and the port budgets. The same file is meant for layout.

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

The figures below were measured with the three steps of ``make synth``, run one after the other, on
the sources of 20 December 2026 at 08:17 UTC. The flow step took 30 min 49 s of wall time on 8 cores
shared with other jobs (load average about 22), which is over the 20 min aimed for. The netlist
timing took 1 min and the buffered timing about 7 min.

Cells by unit (local cells of every module under each top-level instance, macros excluded):

.. list-table::
   :header-rows: 1
   :widths: 30 20 20

   * - Unit
     - Cells
     - Flops
   * - ``u_acq`` (with both FFTs)
     - 338,235
     - 26,558
   * - ``u_corr``
     - 159,980
     - 24,923
   * - ``u_loop``
     - 155,955
     - 17,792
   * - ``u_ffe``
     - 45,260
     - 5,145
   * - ``u_time``
     - 23,169
     - 1,846
   * - ``u_csr``
     - 15,865
     - 2,962
   * - ``u_fe``
     - 3,086
     - 339
   * - ``mrl_top`` and small modules
     - 2,534
     - 713
   * - Total
     - 744,084
     - 80,278

Every flop is ``sg13g2_dfrbpq_1``. The ten FFT twiddle multipliers alone hold about 125,000 cells,
most of them in their constant tables.

SRAM macros:

.. list-table::
   :header-rows: 1
   :widths: 40 15 25

   * - Macro
     - Count
     - Size (µm)
   * - ``RM_IHPSG13_1P_2048x64_c2_bm_bist``
     - 1
     - 784.48 × 626.70
   * - ``RM_IHPSG13_1P_1024x64_c2_bm_bist``
     - 1
     - 784.48 × 336.46
   * - ``RM_IHPSG13_1P_1024x32_c2_bm_bist``
     - 4
     - 416.64 × 336.46
   * - ``RM_IHPSG13_1P_512x64_c2_bm_bist``
     - 1
     - 784.48 × 191.34
   * - ``RM_IHPSG13_2P_1024x32_c2_bm_bist``
     - 4
     - 685.49 × 385.37
   * - ``RM_IHPSG13_2P_512x32_c2_bm_bist``
     - 2
     - 685.49 × 219.77
   * - ``RM_IHPSG13_2P_256x32_c2_bm_bist``
     - 5
     - 702.83 × 136.97
   * - ``RM_IHPSG13_2P_64x32_c2``
     - 2
     - 702.83 × 74.87

Slow corner timing of the netlist as mapped:

.. list-table::
   :header-rows: 1
   :widths: 50 20

   * - Figure
     - Value
   * - Worst setup slack
     - −318.849 ns
   * - Total negative setup slack
     - −243,031 ns
   * - Failing setup endpoints
     - 883
   * - Setup endpoints under 1.222 ns
     - 916
   * - Worst hold slack
     - −0.728 ns
   * - Failing hold endpoints
     - 980

Slow corner timing after ``repair_design -pre_placement``, which inserted 53,593 buffers and left no
slew, load or fanout violation:

.. list-table::
   :header-rows: 1
   :widths: 50 20

   * - Figure
     - Value
   * - Worst setup slack
     - −0.762 ns
   * - Total negative setup slack
     - −4.602 ns
   * - Failing setup endpoints
     - 18
   * - Setup endpoints under 1.222 ns
     - 77
   * - Instances after buffering
     - 797,677

The 20 worst endpoints after buffering all lie in the drift multiplier of the acquisition
controller:

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Endpoint (``u_acq.u_ctrl/u_drift/``)
     - Slack (ns)
   * - ``low_r[40]``
     - −0.76
   * - ``low_r[38]``
     - −0.43
   * - ``low_r[41]``
     - −0.42
   * - ``high_r[32]``
     - −0.35
   * - ``low_r[39]``
     - −0.31
   * - ``high_r[38]``
     - −0.30
   * - ``high_r[34]``
     - −0.29
   * - ``low_r[36]``
     - −0.29
   * - ``high_r[39]``
     - −0.28
   * - ``high_r[37]``
     - −0.26
   * - ``high_r[40]``
     - −0.23
   * - ``low_r[35]``
     - −0.16
   * - ``high_r[33]``
     - −0.13
   * - ``high_r[36]``
     - −0.13
   * - ``high_r[30]``
     - −0.11
   * - ``high_r[27]``
     - −0.09
   * - ``high_r[28]``
     - −0.03
   * - ``high_r[35]``
     - −0.01
   * - ``low_r[34]``
     - 0.08
   * - ``low_r[37]``
     - 0.10

Open timing issues
------------------

Each entry below comes from the buffered timing. No other endpoint has a setup slack under
1.222 ns.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Path
     - Logic
     - Suggested cut
   * - ``u_acq.u_ctrl/state_r`` to ``u_acq.u_ctrl/u_drift/low_r`` and ``high_r`` (worst −0.762 ns,
       18 failing and 45 tight endpoints)
     - The state decode selects the peek PRN (``o_issue_peek_prn``), the result table returns the
       frequency through a 32-way read, ``refine_freq`` adds the refine step, and the operand
       multiplexer feeds the first stage of ``mrl_acq_mul``. All of it is in one cycle.
     - Cut since this run. The operand is registered in ``mrl_acq_ctrl`` and the table is an SRAM.
       ``make synth-acq`` measures the result, but the full design has not been synthesized again.
   * - ``i_paddr`` to ``o_prdata`` (0.885 ns, 32 tight endpoints)
     - The APB address decodes and selects the read data in ``mrl_csr`` with no register between
       the two ports, so the path gets only the 4.887 ns left between the input and output budgets.
     - Register the read data and take one wait state through ``o_pready``.

Outside timing, ``mrl_loop`` keeps its channel state in a 16 × 667 flop array (10,672 bits), which
is above the 4,096-bit limit of the flow and passes only because of the raised
``SYNTH_MEMORY_MAX_BITS``. The acquisition result table has moved into an SRAM macro since the run
above (see the acquisition engine section).

Hold at the macro inputs fails by up to 0.728 ns before clock tree synthesis (for example
``A_DIN`` of the ``u_acq.u_spectrum`` code RAM), as explained above.

Acquisition engine alone
------------------------

``make synth-acq`` runs the same three steps on ``mrl_acq`` alone and writes into
``build/synth_acq``::

   make synth-acq

``syn/acq.mk`` includes ``syn/config.mk`` and changes only the top module and the file list
(``rtl/acq/mrl_acq.f``). The clock and the port budgets come from ``syn/constraint.sdc``, so the
ports of ``mrl_acq`` get the budgets of chip ports.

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
     - 2 × 4 × 8 × 14 = 896
     - Four groups of eight folded points ahead of the forward engine
   * - Tag line of ``mrl_acq_power``
     - 5 × 79 = 395
     - Tag of each accumulator pipeline stage
   * - Tag queues (``mrl_acq_tag_fifo``, two instances)
     - 4 × 79 = 316 each
     - Tags beside the forward and inverse engines
   * - Peak list of ``mrl_acq_peak``
     - 6 × 44 = 264
     - Sorted list compared with every power point
   * - Read stage tags of ``mrl_acq_feed``
     - 3 × 79 = 237
     - Tag of each snapshot read stage
   * - Kept entries of ``mrl_acq_results``
     - 4 × 251 + 32
     - Register, handover and peek entries, the peek output register and the issue frequency

The snapshot (2,560 × 64), the code buffer, the reorder buffer, the accumulator and the result table
are SRAM macros.
