# Murrelet-GNSS

Murrelet-GNSS is a GPS L1 C/A acquisition and tracking baseband written in SystemVerilog for IHP
SG13G2. It runs on one 81.84 MHz clock, takes 2-bit samples at 16.368 Msps, and is controlled
through an APB4 slave. Its first job is exact time: every channel's code and carrier phase is
latched on one common sample, and the 1PPS output lands on a computed cycle with its sub-cycle
residual reported.

The repository also holds the first companion block, the time-transfer and servo core `mrl_tts`,
which is usable alone and described in its own section at the end of this file.

```
 i_sample_*  +--------+  baseband 4+4 bit   +-----------------------------+  dumps  +----------+
 ----------->| mrl_fe |-------------------->| mrl_corr                    |-------->| mrl_loop |
             |        |                     | 16 channels, 4 lanes x 4    |<--------| DLL FLL  |
             | IF mix |  snapshot 2.048 Msps| slots, NCOs, G1/G2, E/P/L,  |  rates  | PLL lock |
             | resamp |------+              | mailboxes, epoch latch bank |         | bit sync |
             +--------+      |              +-----------------------------+         +----------+
                             v                  ^ start / track     | records          | data bits
                      +-------------+  result  +---------+          v                  v
                      | mrl_acq     |--------->| mrl_ffe |     +---------+       +-----------+
                      | 2 x mrl_fft |          | fine    |     | mrl_csr |<----->| APB4 o_irq|
                      | 2048-point  |          | freq    |     | regs,   |       +-----------+
                      +-------------+          +---------+     | FIFOs   |
                                                               +---------+
                      +----------------------------------+          ^
   i_event --sync---->| mrl_time: cycle and sample count |----------+----> o_pps
                      | epochs, 1PPS + residual, events  |
                      +----------------------------------+
```

## Features

- 2-bit sign-magnitude real-IF samples or 2+2-bit complex I/Q, 32-bit IF NCO, one sample in five
  clock cycles, and a sample overrun check.
- 16 channels on 4 time-slotted lanes. Each has a 32-bit carrier NCO with accumulated cycles, a
  32-bit code NCO, a G1/G2 generator seeded by firmware, and early, prompt and late replicas at
  0.5, 0.25 or 0.1 chip. Each replica averages the code over one sample step, so the sums follow the
  code phase in steps of 1/1,024 chip even at exactly 16 samples per chip.
- Channels start on a programmed sample index, carry a run tag against stale updates, and dump
  1, 2, 4, 5, 10 or 20 ms sums aligned to the data-bit edges after bit sync.
- Measurement epochs latched on one sample for all 16 channels (ms, bit, chip, code NCO phase and
  accumulated carrier phase), whole records in a measurement FIFO.
- Hardware tracking loops in one sequenced engine: CORDIC Costas PLL, cross-product FLL,
  normalized early-minus-late DLL, four loop profiles of order 1 to 3, lock and C/N0 detectors
  with separate declare and lose thresholds, bit sync from a 20-bin histogram, and a timestamped
  data-bit FIFO. The channel state of the engine is kept in SRAM.
- FFT acquisition: 2,048-point radix-2² SDF transforms, 1, 2, 5 or 10 ms coherent time, 1 to 64
  non-coherent sums, up to 81 Doppler bins at 250, 500 or 1,000 Hz with sub-bins where the coherent
  time needs them, exact peak and second peak, refinement around the best bin, a cross-correlation
  check that predicts each strong satellite's leak and decides among four candidate cells per PRN,
  and long integrations over successive captures. The result table is kept in SRAM.
- Fine-frequency handover from five 1 ms prompt sums with the median flip rule, then a switch to
  track on a known sample. A weak result returns the channel to idle with a tagged command.
- 1PPS on the first cycle at or after a 16-bit fractional cycle target, with the residual latched,
  period and offset committed atomically, and event timestamps from `i_event`.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, timing, register map, FIFOs, records, and the arithmetic of every unit |
| `doc/units/*.rst` | design of each unit |
| `doc/test_plan.rst` | benches, tests, cover points and the thermal-noise formulas |
| `doc/design_review.rst` | faults found in the plan and the design, with their fixes and tests |
| `doc/synthesis.rst` | synthesis and timing setup and figures |
| `doc/layout.rst` | layout flow, unit by unit, and its figures |
| `doc/coverage.rst` | code coverage setup and figures |
| `doc/known_issues.rst` | failing tests, missed targets and open weaknesses |
| `include/mrl_regs.h` | C register header for firmware |

## Building and testing

The tools are Verilator 5.052, slang, Verible, Yosys 0.69 with `read_slang`, SymbiYosys, Icarus
Verilog 13, Python 3 with NumPy, ccache, and, for `make synth` and `make pnr`,
OpenROAD-flow-scripts with the IHP SG13G2 kit in `$PDK_ROOT`.

| Command | What it does |
|---|---|
| `make test` | every unit and top-level bench, ending with `N passed, N failed` |
| `make lint` | Verilator `-Wall`, slang and the Verible format check on the shipped build, and the check of the C header against the specification's register tables |
| `make elab` | Yosys elaboration, rejecting latches, logic loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of lane-slot delivery, latch and record atomicity, snapshot, reorder and code buffer ownership, the PPS schedule and edges, and the equivalence of two planted faults |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv` against their tests |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points over the benches |
| `make test-acq-stats` | the detection, false-alarm and 1 ms x 10 search-time statistics |
| `make test-ffe-stats` | 1,000 handover trials at 42 dB-Hz with a fresh seed beside `ffe.handover_rate`, with 95% intervals and the summed-product comparison |
| `make synth` | synthesis of the full design and static timing at the slow corner (`make synth-unit UNIT=name` for one unit alone, `make synth-acq` for the acquisition engine) |
| `make gate-sim` | a directed test of the synthesized netlist from X in Icarus |
| `make pnr` | layout of every unit with the stock OpenROAD flow, several at once (`UNIT=name` for one unit alone) |

The test command is `make test`. CI runs `bash .ci/run`, which installs its packages and runs
`make lint`, `make elab`, `make test`, `make formal` and `make mutants`, printing the time of each
step. `make coverage`, `make test-acq-stats`, `make test-ffe-stats`, `make test-tts-long`, `make synth`, `make synth-tts`, `make gate-sim` and `make pnr` are run
by hand.

## Measured results

Each figure below comes from the make target named beside it. A target is the requirements'
figure. The known issues list every missed target and open weakness. The figures were measured on
20 and 21 December 2026, as the paragraph after the table says.

| Use case or check | Target | Measured | Make target |
|---|---|---|---|
| Measurement epochs, 16 channels | bit-exact at 1,000 random epochs | 1,000 records bit-exact, half in closed loop (`top.measure`) | `make test` |
| 1PPS edge and residual | edge on the predicted cycle, residual within 1/16 cycle | edges on the predicted cycle, residual equal to the model in 2^-16 cycle units (`top.pps`); 24 offset commits completing in an edge cycle or the two after it, each accepted with its next edge 36 to 37.75 cycles after the last, and commits beside a pulse held from before a disable refused up to G + 1 cycles after its last high cycle and accepted one 2^-16 cycle past that (`top.pps_commit_beside_pulse`) | `make test` |
| Cold search, 32 PRNs x 21 bins, 1 ms, N = 1 | 40 ms after the snapshot | 35.59 ms (2,912,513 cycles), 8 PRNs detected, check off (`acq.cold_timing`); 36.69 ms with 12 satellites, 11 PRNs detected and the check on (`acq.cold_timing_check`) | `make test` |
| Search at 1 ms x 10, 32 PRNs x 21 bins | reported | 338.3 ms (27,687,169 cycles) (`acq.search_time_10`) | `make test-acq-stats` |
| Detection at 42 dB-Hz, 1 ms x 10 | at least 90% of 40 trials | 40 of 40 (`acq.detect_stats`) | `make test-acq-stats` |
| False alarms on noise-only snapshots | at most 1% | 0 of 100 (`acq.false_alarm_stats`) | `make test-acq-stats` |
| Satellite 20 dB stronger, 10 ms and 1 ms coherent | no leak reported as a PRN, the weak satellite found | leaks demoted at 10 and 1 ms (`acq.strong_xcorr`, `acq.strong_xcorr_1ms`), weak satellite found at 10 ms (`acq.strong_with_weak`) and missed at 1 ms after two attempts (`acq.strong_with_weak_1ms`, listed) | `make test` |
| Acquisition map against NumPy | agreement | peak-normalized difference 0.028 against a bound of 0.05, same peak (`acq.numpy_map`) | `make test` |
| Register map, C header against the specification | every offset, field and reset value equal | 458 header names against 115 registers, no difference | `make lint` |
| Reset in mid-traffic | the strobe in cycle 0 after a reset accepted as sample 0, no assertion fired | 18 resets of 1 to 6 cycles placed 1 to 3 cycles after an accepted strobe, each strobe in cycle 0 counted as sample 0, with assertions on (`top.reset_strobe`) | `make test` |
| Reads across the end of a reset | each read served after its wait states with its reset value, no assertion fired | 84 reads with channels tracking, 14 for each reset of 1 to 6 cycles, each with its setup phase in the last reset cycle; 12 of them loop status words that read non-zero before their reset; every read with its reset value and wait states, and a record matching the model after each (`top.reset_read`) | `make test` |
| Register map at the top | reset values, read-back, refusals and wait states as specified | all pass, including the refusals repeated with channels tracking and epochs and PPS edges running (`top.reg_reset`, `top.reg_readback`, `top.reg_refusal`, `top.reg_refusal_traffic`, `top.reg_wait_states`, `top.reg_pps_commit_wait`) | `make test` |
| Code and carrier jitter, 35 to 45 dB-Hz, 0.5, 0.25 and 0.1 chip | within 25% of the thermal-noise formulas | carrier 1.04 to 1.09, code 0.93 to 1.05 times the formula (`loop.jitter`) | `make test` |
| Handover frequency error at 42 dB-Hz | within 20 Hz in 95 of 100 trials | 94 of 100, RMS 9.5 Hz, missed after two attempts (`ffe.handover_rate`) | `make test` |
| Handover rate over 1,000 trials at 42 dB-Hz, fresh seeds | reported beside the fixed-seed figure | 966 and 968 of 1,000 in two runs (95% intervals 95.3 to 97.6% and 95.5 to 97.7%); the summed-product estimate in the model gave 959 and 958 on the same trials, so the design keeps its estimator (`ffe.handover_stats`) | `make test-ffe-stats` |
| Handover at 35, 38, 40 and 45 dB-Hz | reported | 45, 88, 89 and 100 of 100 within 20 Hz (`ffe.sweep_low`, `ffe.sweep_high`) | `make test` |
| Handover pick in a four-state simulator | every channel picked in round-robin order, no unknown output | all 16 channels picked in order, alone and together, and a five-sum handover on all 16, in Icarus Verilog (`ffe_pick.order_all`, `ffe_pick.single`, `ffe_pick.wrap`, `ffe_pick.handover`) | `make test` |
| Data bits through the whole block, dumps of 1, 2, 4, 5, 10 and 20 ms | bits and end samples as the generator's, no dump across a bit edge | every channel aligned, one whole bit per channel matched in sign and end sample (`top.data_bits_short`, `top.data_bits_long`) | `make test` |
| Code cross-correlation, 32 PRNs | -65, -1 and 63 at 12.5%, 75% and 12.5% | only those values, at 11.72%, 74.99% and 13.29% (`corr.codes`) | `make test` |
| Replica resolution at 0.1 chip, zero Doppler | sums change at every 1/1,024 chip step | no flat step in 63 steps of 1/256 chip (`corr.sweep`) | `make test` |
| FFT against NumPy, 2,048 points | within the derived bound | worst 1.93 LSB (bound 14.52), RMS 0.49 LSB (bound 1.08) (`fft.n2048_random`) | `make test` |
| End to end, 5 satellites, 60 ms of signal | detection, handover, tracking, bit sync, data bits | all found, handover errors within 5.4 Hz, data bits scored (`e2e.cold_start`) | `make test` |
| Line and branch coverage of the RTL | 90% | lines 98.14%, branches 95.92% with 3 listed exclusions (93.61% and 91.02% without), 22 of 22 cover points hit | `make coverage` |
| Formal proofs | pass | 29 SymbiYosys jobs pass on this release's sources in the 2-core CI run below: the baseband's proofs with the PPS commit split into decision, stage and schedule lemmas and the in-pulse test against a held pulse only, the core's handshake, timestamp FIFO and time-of-day step and sums, and the equivalence miters of mutants 7, 13 and 19 | `make formal` |
| Test suite | all pass | 213 passed, 0 failed, with 4 failing tests listed in the known issues (`ffe.handover_rate`, `acq.strong_with_weak_1ms`, `tts.helper_mismatch`, `tts.dmtd_sweep`), in the 2-core CI run below | `make test` |
| Planted faults (30 mutants) | every one killed, at most two waived | 26 killed, 3 proven equivalent by `make formal` (rows 7, 13 and 19, row 19 at a reduced FFT size, listed; rows 7 and 13 judged by their proofs alone), 1 waived as equivalent (row 17) | `make mutants` |
| CI on 2 cores | half an hour (the requirements' aim); 45 minutes is the CI machine's bound | 1,574 s (26 minutes), exit 0, within the aim by 226 s: lint 11 s, elab 7 s, test 997 s, formal 161 s, mutants 395 s, with two simulations on the machine's other cores; the two releases before took 2,200 s and 3,608 s, over the aim (listed) | `taskset -c 0,1 bash .ci/run` |
| Synthesis, IHP SG13G2 slow corner, 81.84 MHz | no negative slack | 461,078 cells, 57,457 flops, 31 SRAM macros, 11.37 mm²; setup met after pre-placement buffering, worst 2.153 ns at `o_pslverr`, no endpoint under the 1.222 ns margin | `make synth` |
| Gate-level netlist from X | every control output known, directed test passes | 5 of 5 tests pass in Icarus on this release's `make synth` netlist, with the PPS edge in the predicted cycle, 1,266 cycles, 323 s with the compile | `make gate-sim` |
| Layout, unit by unit (the correlator at 4 channels on 2 lanes, the core whole) | every net routed, no DRC, no negative setup or hold slack at either corner | `mrl_fe` met every target (setup 1.216 ns, hold 0.170 ns worst); `mrl_csr`, `mrl_time`, `mrl_ffe` and `mrl_loop` met setup and hold at both corners after global route and were stopped in detailed routing; `mrl_corr` missed setup by 0.258 ns after global route; `mrl_tts`, laid out again on this release's sources, missed setup by 0.508 ns after clock tree synthesis and by 1.365 ns after global route, and hold by 1.275 ns at the pulse windows, and was in detailed routing when this was written; `mrl_acq` missed setup by 2.628 ns after clock tree synthesis; `make pnr` as a whole not run (all listed) | `make pnr UNIT=<unit>` |

The test, formal, mutant and CI rows come from one run of `taskset -c 0,1 bash .ci/run` on this
release's RTL, benches and proofs on 21 December 2026, before the document commits. This release
changed only checker code that synthesis does not read, and the sources that synthesis reads
(`slang -E` with `SYNTHESIS` defined) are the same as the previous release's. The `mrl_tts`
synthesis figures come from `make synth-tts` on this release's RTL, the `mrl_top` figures from
`make synth` on the previous release's RTL, and the gate-level figure from
`make gate-sim` on the previous release's netlist, whose cell and flop counts `make synth`
reproduced. The layouts of `mrl_time` and `mrl_ffe` were run on the previous release's sources,
which synthesis reads unchanged, and reached global route. The other layout figures come from `make pnr` runs of earlier releases (see the
layout document, Later runs) and one whole-design run stopped after global placement (listed in
the known issues). The other simulation figures were measured on earlier releases. Their tests
pass on this release's sources, but the figures were not read again. The coverage figure comes from one `make coverage` run on an earlier state, before the
loss-of-lock test, the registered handover port, the candidate-cell check and the area cuts of the
previous release. The statistical acquisition figures come from `make test-acq-stats` before the
candidate-cell check, which those tests leave off.

## Time-transfer and servo core

`mrl_tts` is the first companion block, usable alone: its own top, file list (`rtl/mrl_tts.f`),
APB4 slave with a 4 KiB map, interrupt, register header (`include/mrl_tts_regs.h`) and benches. It
keeps a time of day on the clock it disciplines, measures that clock against a reference with a
digital dual-mixer time-difference (DDMTD) phase detector, stamps link and pulse events, and steers
the oscillator with a PI servo. It shares no logic with the baseband apart from the synchronizer,
handshake and RAM wrappers in `rtl/common`.

```
 i_clk_ref --+------------------------------------------+
             |  helper domain (i_clk_dmtd)              |  reference domain
 i_clk ----+-|->+---------------------------------+     +-> rx toggle <-- i_rx_mark
           | +->| mrl_tts_dmtd: samplers, deglitch|          |
           |    | tags, phase, unwrap, average,   |          | two synchronizers, both edges
           |    | periods, lost beat, mismatch    |          v
           |    +---------------+-----------------+   +--------------+   FIFO (SRAM)
           |        handshake   | results             | mrl_tts_stamp|<-- i_tx_mark, i_pps_in
           |                    v                     | tx, rx, pulse|
           |    +---------------+--+   pulse stamps   +------+-------+
           |    | mrl_tts_servo    |<-----------------------+|
           |    | PI, lock, hold   |--> o_dco_word           | time of day
           |    +--------+---------+                         |
           |      rate, step                          +------+-------+
           |             +--------------------------->| mrl_tts_tod  |--> o_pps, o_pps_fine
           |                                          | set, step,   |--> o_tod_sec, o_tod_ns
           +------------------------------------------| slew, 1PPS   |
                      core domain (i_clk)             +--------------+
                                 mrl_tts_csr: APB4, registers, interrupts
```

### Features

- Three clock domains, each with its own synchronous reset: the disciplined core clock, the helper
  clock at f·N/(N+1) with N = 2^10 to 2^16, and the reference clock, which only toggles the receive
  mark. Results cross in a request and acknowledge handshake that is proven across either reset.
- DDMTD: two-flop samplers, deglitchers with a programmable threshold, edge tags, nearest-edge
  phase in 2^-16 cycle, beat-by-beat unwrapped phase, averages over 1 to 256 beats, both beat
  periods, a helper-ratio check on the reference beat, lost-beat detection.
- Time of day: 48-bit seconds, 30-bit nanoseconds and a 32-bit fraction, a programmable increment,
  signed rate adjust, programmable second length for tests, atomic set and step through a committed
  shadow, bounded slew, 1PPS with programmable width on the first cycle at or after each second,
  and the 20-bit residual on `o_pps_fine`.
- Timestamps: transmit stamps exact to the cycle, receive stamps placed inside the local cycle by
  the extrapolated single-beat DDMTD phase with a fine flag, pulse stamps on both clock edges
  centred in their half cycle with a one-shot firmware correction, per-source delays, and a
  16-entry FIFO popped whole with sequence numbers, loss counts and a sticky overflow.
- Servo: PI with mantissa-and-shift gains on one two-stage multiplier, DDMTD, pulse or firmware
  measurement, DCO word or time-of-day rate actuator, clamps with anti-windup, a one-time step in
  the time modes, lock detection with hysteresis, holdover on faults of the selected source only
  with the averaged output, and resume after a set number of good updates.

### Documents and commands

| Document or command | Contents |
|---|---|
| `doc/tts/interface.rst` | ports, clocks and resets, register map, timestamp records, servo arithmetic |
| `doc/tts/units/*.rst` | design of the DDMTD, time of day, timestamp, servo and register units |
| `make test-tts` | the core's top-level bench (part of `make test`) |
| `make test-tts_dmtd`, `make test-tts_tod`, `make test-tts_stamp`, `make test-tts_servo` | unit benches (part of `make test`) |
| `make test-tts-long` | the pull-in at N = 2^14 |
| `make synth-tts` | synthesis of the core alone at 125 MHz and slow-corner timing |

`make lint`, `make elab`, `make formal` and `make mutants` cover the core as well as the baseband.

### Measured results

Each figure below comes from the make target named beside it. The synthesis figure and the rows of
`tts.reset_held_write`, `tts_dmtd.restart_in_flight` and the servo step were measured on this
release's sources, the planted-fault and proof rows in the CI run named under the baseband's
results, and the others on 21 December 2026 on the sources of that day, whose tests pass on this
release's sources. A target is the requirements' or the plan's figure, as named.

| Check | Target | Measured | Make target |
|---|---|---|---|
| DDMTD phase over a whole cycle, N = 2^10, 10 ps RMS jitter on every clock | sub-nanosecond | 126 phases through the wrap and the synchronizer edges: RMS 8.4 ps, worst 27.0 ps against the true phase (`tts.dmtd_sweep`, which fails its exact beat-period check under jitter, listed) | `make test-tts` |
| DDMTD phase, unit bench | within the resolution T/N | worst 5.56 ps at N = 2^10 (resolution 7.81 ps), 0.024 ps at N = 2^16, averages bit-exact for M = 1 to 256 (`tts_dmtd.phase_sweep`, `tts_dmtd.averaging`) | `make test-tts_dmtd` |
| Pull-in from 10 ppm at N = 2^10 | lock within 50 ms | locked after 1.396 ms, no mismatch flag (`tts.pull_in`) | `make test-tts` |
| Pull-in from 10 ppm at N = 2^14 | reported | locked after 19.685 ms, local beat period 14,077 helper cycles, no mismatch flag (`tts.pull_in_long`) | `make test-tts-long` |
| Helper ratio (T1) | wrong ratio flagged, none at 10 ppm | flagged at reference beat periods 512 and 1,120, clear at 1,024 and 1,056 (`tts.helper_mismatch`, which fails its ±2-cycle check of the period read back under jitter, listed); no flag at ±10 ppm at N = 2^14 (`tts_dmtd.mismatch`) | `make test-tts`, `make test-tts_dmtd` |
| Locked phase error against the true phase | reported | RMS 5.4 ps, worst 13.9 ps at setpoint 0; RMS 16.5 ps, worst 34.6 ps at setpoint 1/4 cycle (`tts.locked_phase`) | `make test-tts` |
| Transmit and receive stamps | within 1 ns of true time (fine flag set) | 200 transmit stamps bit-exact; 200 receive stamps, worst 47.6 ps (`tts.stamps`) | `make test-tts` |
| Receive stamps, 2 ppm free-running clock under the rate actuator (T4) | within 1 ns | 2,273 stamps, all fine, RMS 21.1 ps, worst 96.4 ps (`tts.stamps_rate`) | `make test-tts` |
| Pulse stamps over random arrival phases (T5) | within a quarter cycle (2 ns) | 300 stamps, worst 1.989 ns, mean −0.051 ns (`tts.pulse_stamps`) | `make test-tts` |
| Pulse loop (T5) | mean time error reported | local time at the true second: mean 65.0 ps, RMS 300.7 ps, worst 673.4 ps over 200 seconds (`tts.pulse_loop`) | `make test-tts` |
| Two-way time transfer over an asymmetric link | within 1 ns of the master after convergence | core minus master: mean −3.9 ps, RMS 6.9 ps, worst 15.5 ps over 62,500 samples (`tts.two_way`) | `make test-tts` |
| PPS over many short test seconds (T3) | edge on the predicted cycle, residual bit-exact | 203 edges and 40 skipped carries bit-exact to the model, residuals in every eighth of the cycle (`tts.pps_seconds`), steps and slews meeting pulses and boundaries (`tts.pps_step_slew`) | `make test-tts` |
| Holdover (T2) | entry on faults of the selected source only, exit after R updates | every fault of the DDMTD source with exit after R results, pulse mode with the reference and helper clocks stopped and pulses removed and restored, the pulse and firmware updates checked against the servo model (`tts.hold_dmtd`, `tts.hold_pulse`, `tts.hold_firmware`) | `make test-tts` |
| Registers and interrupts | as specified | reset values, read-back, refusals, wide reads, FIFO, all 14 interrupt sources (`tts.reg_*`, `tts.fifo`, `tts.interrupts`) | `make test-tts` |
| Each reset alone in mid-traffic | as specified, first access after it served | core, helper and reference resets (`tts.reset_core`, `tts.reset_helper`, `tts.reset_ref`) | `make test-tts` |
| Writes held across a core reset | refused values refused in the first cycle after the reset, the register unchanged | 49 writes to every region, 29 of them refused, each held across core resets of 1 to 6 cycles with its setup phase in the cycle before the reset and in each reset cycle, 1,323 writes in all, `o_pslverr` and the register read back checked (`tts.reset_held_write`) | `make test-tts` |
| Core reset as a DDMTD run starts | first access served, no result while disabled, no assertion fired | core resets 0 to 7 cycles after an enable while the helper starts its run, then a new run after the next enable (`tts_dmtd.reset_core_start`) | `make test-tts_dmtd` |
| Enable, disable and enable in back-to-back transfers | no loss counted, no `REF_LOST`, a new run within two beats | 396 trials at `GLITCH` of 1 with both beats in phase, first write at every offset from 16 cycles before to 16 after a local beat edge, gaps of 0 to 2 idle cycles, random helper phases and reference delays of 2 to 5 ps (`tts_dmtd.restart_in_flight`) | `make test-tts_dmtd` |
| New DDMTD fields written right after a disable | every write accepted, no result of a withdrawn run, no assertion fired | new fields two cycles after a disable that follows an enable by two cycles, and after a disable, an enable and a disable 12, 14 and 18 cycles after an enable, each at 40 helper phases over a whole helper cycle; a new run on the new fields checked against the model in every fifth round (`tts_dmtd.fields_after_disable`) | `make test-tts_dmtd` |
| Servo step against second-length writes | step on the specified cycle, a write in the strobe cycle refused, the range test on the S of the strobe cycle | steps in the firmware and pulse modes with T(p+2) checked each cycle, `TOD_SECOND` writes completing 4 cycles before to 4 after the strobe (only the strobe cycle refused), steps at and beside the range limit with S changed just before, and commit steps and sets in the strobe cycle (`tts.servo_step`, `tts.step_second_write`, `tts.step_second_range`, `tts.step_commit`) | `make test-tts` |
| Servo against a floating-point filter | within the bound derived from the loop | worst 0.90 against 5.91 (2^-16 cycle), same settling (`tts_servo.response_dmtd`); every output bit-exact to the fixed-point model (`tts_servo.exact_*`) | `make test-tts_servo` |
| Proofs | pass | handshake across either reset (PDR), timestamp FIFO (k-induction), time-of-day step and its carry-save sums (k-induction) | `make formal` |
| Planted faults | every one killed | 10 of 10 rows of the core killed | `make mutants` |
| Synthesis, slow corner, 125 MHz | no negative slack | 60,360 cells, 5,638 flops, five SRAM macros, 1.02 mm²; setup met after buffering, worst 0.196 ns at the pulse windows, with ideal clocks that leave their clock latencies to the layout (listed); `o_pslverr` 0.93 ns from `i_rst_n`, and no path runs from `i_pwdata` to `o_pslverr` | `make synth-tts` |
