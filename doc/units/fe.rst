Front end
=========

``mrl_fe`` contains the sample path that feeds the channels and the snapshot that feeds the
acquisition engine. The sample path decodes and mixes every accepted sample in a two-stage
pipeline. The snapshot side resamples the baseband during a capture, packs eight outputs a word and
writes them into a 2,560 × 64 RAM, which it hands to ``mrl_acq`` between captures. The interface
specification gives the arithmetic and the handshake bit-exactly. This section describes how the
unit is built and what you must keep in mind when you integrate it.

Structure
---------

====================== ==========================================================================
Module                 Contents
====================== ==========================================================================
``mrl_fe``             top level, ``FE_LATENCY`` = 2
``mrl_fe_mixer``       strobe spacing check, decode, 32-bit IF NCO, mixer and saturation
``mrl_fe_resampler``   phase accumulator, I and Q sums, rounding and clipping
``mrl_fe_snap_ctrl``   request check, start detection, word packing, write address, read grant
``mrl_fe_snap_ram``    2048 × 64 and 512 × 64 single-port RAMs, read multiplexer and read register
====================== ==========================================================================

Sample path
-----------

The spacing check counts the cycles since the last accepted strobe in a 3-bit counter that stops
at 5, so a strobe is accepted when the counter reads 5. The accept and overrun outputs are
combinational from ``i_sample_valid``, because ``mrl_time`` stamps the sample in that cycle.

In the cycle of an accepted strobe, the first stage registers the decoded values, the local
oscillator index p[31:29] and the advanced phase. The second stage forms the two 3-bit by 3-bit
products of each part, adds them in 5 bits, clips to ±7 and registers ``o_bb``. The baseband strobe
therefore comes exactly 2 cycles after the accepted strobe, and ``o_bb`` holds until the next one.

Resampler
---------

An 11-bit phase accumulator adds 128 per input, and when the sum reaches 1023 the output is dumped
and 1023 is taken away. The first input of a capture restarts the phase and both sums at zero,
which gives the fixed windows of the interface specification. The I and Q sums are 7 bits wide
(at most ±56). Rounding and clipping are done on the dumped sums, and the output is registered one
cycle after the baseband strobe that completes it. The resampler runs only while a capture is
running.

The output that sums 7 inputs (one in 128) is left at unit weight on purpose. Its noise power falls
with its signal, so a correction by 8/7 would cost a multiplier in every model of the resampler and
gain nothing. The interface specification gives the loss figures and the ``fe.resampler_loss``
check that measures them.

Snapshot control
----------------

``mrl_fe_snap_ctrl`` has four states: idle, armed, running and closing. ``o_snap_busy`` is high
outside idle. A request is judged in its own cycle. On a baseband strobe the start index is compared
with ``i_bb_index``, and otherwise with a stored copy of the next index, so no adder sits in the
comparison path. The armed state waits for the baseband strobe whose index equals the start index,
and that strobe restarts the resampler. ``i_snap_cancel`` returns the armed state to idle and masks
the start strobe of the same cycle, so the cancel wins over the start. Each resampled output is shifted into a 56-bit word
register, and the eighth output writes the full word one cycle later. The write of the last word
(address 256·L − 1) is the closing state, which drives ``o_snap_done``.

The RAM port is shared by one multiplexer. A pending word write drives it, and otherwise a granted
read does. The grant register is set only from the idle state and a capture is accepted only when
the lock is low and not granted, so the two owners can never meet on the port.

Snapshot RAM
------------

Words 0 to 2047 are placed in a 2048 × 64 RAM and words 2048 to 2559 in a 512 × 64 RAM, selected
by address bit 11. A register remembers which RAM was read last and drives the output multiplexer.

The multiplexer output is registered in the cycle after a read, and ``o_snap_rd_data`` comes from
that register, two cycles after the read. The 2048 × 64 macro needs about 9.0 ns from clock to
output at the slow corner, so a word that left the unit straight from the macro could not meet the
3.666 ns output budget. The register loads only after a read, so the word holds between reads. Note
that ``mrl_acq`` may use the word in logic at once, because it already comes from a flop. The
512 × 64 macro needs about 6.4 ns.

Assertions
----------

========================== ====================== ===============================================
Assertion                  Module                 Checks
========================== ====================== ===============================================
``a_accept_spacing``       ``mrl_fe_mixer``       accepted strobes at least 5 cycles apart
``a_accept_or_overrun``    ``mrl_fe_mixer``       a strobe is never both accepted and dropped
``a_bb_range``             ``mrl_fe_mixer``       baseband parts never −8
``a_phase_range``          ``mrl_fe_resampler``   phase below 1023
``a_output_range``         ``mrl_fe_resampler``   outputs never −8
``a_exclusive``            ``mrl_fe_snap_ctrl``   no grant while a capture is armed or running
``a_write_owner``          ``mrl_fe_snap_ctrl``   writes only while running or closing
``a_write_not_granted``    ``mrl_fe_snap_ctrl``   no write while the reader is granted
``a_read_owner``           ``mrl_fe_snap_ctrl``   RAM reads only under the grant
``a_write_range``          ``mrl_fe_snap_ctrl``   write address below 2560
``a_done_writes``          ``mrl_fe_snap_ctrl``   ``o_snap_done`` comes with the last write
``a_grant_follows_lock``   ``mrl_fe_snap_ctrl``   a grant only after a lock request
``a_capture_unlocked``     ``mrl_fe_snap_ctrl``   a capture is accepted only with the lock low
``a_capture_length``       ``mrl_fe_snap_ctrl``   last word of a capture below 2560
``a_word_in_capture``      ``mrl_fe_snap_ctrl``   word address within the capture
``a_write_in_capture``     ``mrl_fe_snap_ctrl``   write address within the capture
``a_start_not_missed``     ``mrl_fe_snap_ctrl``   an armed start index is never passed
``a_cancel_frees``         ``mrl_fe_snap_ctrl``   a cancel of an armed capture clears busy
``a_read_granted``         ``mrl_fe_snap_ctrl``   ``mrl_acq`` reads only while granted
``a_read_range``           ``mrl_fe_snap_ctrl``   ``mrl_acq`` reads below word 2560
``a_addr_range``           ``mrl_fe_snap_ram``    RAM address below 2560
``a_rdata_hold``           ``mrl_fe_snap_ram``    read data changes only two cycles after a read
``a_latency``              ``mrl_fe``             every baseband strobe has its accepted strobe
``a_latency_forward``      ``mrl_fe``             every accepted strobe gives a baseband strobe
``a_index_step``           ``mrl_fe``             ``i_bb_index`` advances by one per sample
========================== ====================== ===============================================

``a_accept_spacing`` and ``a_index_step`` look back up to five cycles, but never past the last
reset. The first strobe after a reset is accepted however soon it follows a strobe accepted before
the reset, and its index is 0.

Ownership proof
---------------

``formal/fe/snap_ownership.sby`` proves the ownership properties of ``mrl_fe_snap_ctrl`` with
SymbiYosys by k-induction of depth 12. Every input is left free, so the proof holds for any
behaviour of ``mrl_acq`` and of the resampler. The same properties are written once more as the
concurrent assertions listed above, which run in Verilator. ``make formal`` runs the proof.

=========================================================== ===================================
Property                                                    Form
=========================================================== ===================================
no grant while a capture is armed or running                one expression
writes only while running or closing                        one expression
no write while granted                                      one expression
a RAM read only while granted                               one expression
write address below 2560                                    one expression
``o_snap_done`` only with a write                           one expression
grant only in the cycle after a lock request                one expression with ``$past``
a capture accepted only when the lock was low and not held  one expression with ``$past``
=========================================================== ===================================

Three helper invariants (the last word of a capture is below 2560, and the word and write
addresses stay within the capture) make the induction close. ``formal/fe/snap_reach.sby`` shows
within 24 cycles that a word write, a granted read, a refused request and a cancel of an armed
capture can all occur, so the proof does not hold vacuously. ``i_snap_cancel`` is free in both jobs.

RAM wrappers
------------

``mrl_ram_1p`` and ``mrl_ram_2p`` in ``rtl/common`` are the only way the design uses memory. In
simulation they are behavioural. When ``SYNTHESIS`` is defined they are built from IHP SG13G2 SRAM
macros. An array of 1,024 bits or less stays in flip-flops in both cases.

======================== ===================================================================
Wrapper                  Behaviour
======================== ===================================================================
``mrl_ram_1p``           read data one cycle after ``i_en`` with ``i_we`` low, and a write
                         cycle or an idle cycle leaves ``o_rdata`` unchanged
``mrl_ram_2p``           port A writes, port B reads, read data one cycle after ``i_re``,
                         and ``o_rdata`` holds between reads
======================== ===================================================================

For a given depth and width, the wrapper tiles one macro type into banks (depth) and slices
(width) and takes the type whose tiling has the least total area from the datasheets. Banks are
selected by the upper address bits, and a register of the last bank read drives the output
multiplexer. The BIST ports are tied inactive, ``A_DLY`` and ``B_DLY`` are tied to 1 as the
datasheets require, and the bit masks are all ones. The 8192 × 32 macro is not used.

========== ===========================================================================
Type       Sizes (words × bits)
========== ===========================================================================
1P         64×64, 256×8/16/32/48/64, 512×8/16/32/64, 1024×8/16/32/64, 2048×64, 4096×8/16
2P         64×22, 64×32, 256×8/16/32, 512×8/16/32, 1024×16/32
========== ===========================================================================

Note these points when you use the wrappers:

* The dual-port macros have no conflict handling, so a read of the word written in the same cycle
  is undefined in silicon. The behavioural model returns the old word, and you must not rely on it.
* The 2048-word and 4096-word macros need about 9 ns from clock to output at the slow corner, and
  the 1024-word ones about 7.3 ns. Register ``o_rdata`` before any logic.
* To simulate the wrappers against the IHP functional models, define ``MRL_SRAM_MACROS`` and
  ``FUNCTIONAL`` and add the macro models and their behavioural cores from the PDK.
