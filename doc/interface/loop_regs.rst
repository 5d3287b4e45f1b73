Loop registers
==============

The loop region holds four loop profiles, the lock detector and bit-sync settings, the data-bit
FIFO, the starting rates of a tracking run and a status window per channel. Offsets are relative to
the base of the loop region in the register map. Every register is 32 bits wide, and unlisted bits
read as zero and ignore writes. The settings reach ``mrl_loop`` through ``i_cfg`` (type
``mrl_loop_pkg::loop_cfg_t``). The arithmetic behind every field is given in the loop
specification (Tracking loop arithmetic).

Register summary
----------------

=========== ==================== ====== ========== ==================================================
Offset      Name                 Access Reset      Use
=========== ==================== ====== ========== ==================================================
0x000+0x20p PROFILEp_ORDER       RW     0x00010000 loop orders and dump length of profile p (p = 0..3)
0x004+0x20p PROFILEp_PLL_C0      RW     0          PLL proportional gain
0x008+0x20p PROFILEp_PLL_C1      RW     0          PLL gain into the frequency integrator
0x00C+0x20p PROFILEp_PLL_C2      RW     0          PLL gain into the rate integrator
0x010+0x20p PROFILEp_FLL_C1      RW     0          FLL gain into the frequency integrator
0x014+0x20p PROFILEp_FLL_C2      RW     0          FLL gain into the rate integrator
0x018+0x20p PROFILEp_DLL_C0      RW     0          DLL proportional gain
0x01C+0x20p PROFILEp_DLL_C1      RW     0          DLL gain into the code integrator
0x080       PROFILE_COMMIT       W      0          copy all four profile shadows into use
0x084       LOCK_CONFIG          RW     0x593C0014 phase lock window and threshold
0x088       CN0_CONFIG           RW     0xDE820014 C/N0 window and threshold
0x08C       BITSYNC_CONFIG       RW     0          bit-sync threshold and margin
0x090       BIT_FIFO_CONFIG      RW     0          data-bit FIFO interrupt level
0x094       BIT_FIFO_POP         R      0          pop one data bit
0x098       BIT_FIFO_INDEX_LO    R      0          end sample index of the popped bit, low word
0x09C       BIT_FIFO_INDEX_HI    R      0          end sample index of the popped bit, high word
0x0A0       BIT_FIFO_STATUS      R      0          FIFO level
0x0A4       BIT_FIFO_DROPPED     RW     0          count of dropped bits
0x0A8       BIT_FIFO_FLUSH       W      0          empty the FIFO
0x0AC       INIT_CARRIER_STEP    RW     0          starting carrier step of a run
0x0B0       INIT_CODE_STEP       RW     0          starting code step of a run
0x0B4       INIT_COMMIT          W      0          hand the starting rates to one channel
0x0C0       LOSE_CONFIG          RW     0xBCEC27AD lose thresholds of both lock detectors
0x100+0x20c CHc_STATUS           R      0          lock flags and bit sync of channel c (c = 0..15)
0x104+0x20c CHc_LOCK_SUM         R      0          phase lock sum of the last window
0x108+0x20c CHc_CN0_SUM          R      0          C/N0 ratio sum of the last window
0x10C+0x20c CHc_PROMPT_I         R      0          prompt I of the last dump
0x110+0x20c CHc_PROMPT_Q         R      0          prompt Q of the last dump
0x114+0x20c CHc_CARRIER_STEP     R      0          carrier step last sent to the channel
0x118+0x20c CHc_CODE_STEP        R      0          code step last sent to the channel
=========== ==================== ====== ========== ==================================================

The region spans 0x000 to 0x2FF. The last word of each channel window (0x11C+0x20c) and offsets
0x0B8 and 0x0BC are not mapped, so an access to them is refused like one to any other offset that
this table does not list.

Loop profiles
-------------

Each profile register is written into a shadow copy. A write of 1 to PROFILE_COMMIT bit 0 copies
the shadows of all four profiles into ``i_cfg.profile`` in one cycle, so a dump is never served
with half a profile. Reads return the shadow. Note that an edit applies to every channel on that
profile, so you retune one channel alone by moving it to another profile with a channel command.

PROFILEp_ORDER

===== ========= ================================================================
Bits  Field     Description
===== ========= ================================================================
1:0   pll_order PLL order, 1 to 3
5:4   fll_order FLL order, 0 (off), 1 or 2
9:8   dll_order DLL order, 1 or 2
20:16 dump_ms   dump length K after bit sync, one of 1, 2, 4, 5, 10 or 20
===== ========= ================================================================

``dump_ms`` of every committed profile is also wired to ``mrl_corr`` (``i_profile_dump_ms``).

The C header names the gain fields ``MRL_LOOP_COEF_MANT`` and ``MRL_LOOP_COEF_SHIFT``.
PROFILEp_PLL_C0 to PROFILEp_DLL_C1 share one layout. The gain is ``mant * 2^-shift``.

===== ===== ========================================
Bits  Field Description
===== ===== ========================================
15:0  mant  unsigned mantissa
20:16 shift right shift, 0 to 31
===== ===== ========================================

Lock and bit-sync settings
--------------------------

These registers take effect on the write. They hold no shadow.

============== ===== ============== ===================================================
Register       Bits  Field          Description
============== ===== ============== ===================================================
LOCK_CONFIG    7:0   lock_window    dumps per phase lock window, 1 to 255
LOCK_CONFIG    31:16 lock_threshold signed Q15 threshold at which phase lock is declared
CN0_CONFIG     7:0   cn0_window     dump pairs per C/N0 window, 1 to 255
CN0_CONFIG     31:16 cn0_threshold  unsigned Q15 threshold at which code lock is declared
LOSE_CONFIG    15:0  lock_lose      signed Q15 threshold below which phase lock is lost
LOSE_CONFIG    31:16 cn0_lose       unsigned Q15 threshold below which code lock is lost
BITSYNC_CONFIG 7:0   threshold      sign changes the leading bin must reach, 1 to 255
BITSYNC_CONFIG 15:8  margin         lead over the runner-up bin, 0 to 255
============== ===== ============== ===================================================

A window length of 0 is treated as 1. A flag that is clear is set when the mean ratio of a window
reaches the declare threshold, and a flag that is set is cleared when the mean ratio falls below the
lose threshold. A lose threshold below the declare threshold gives the flags hysteresis.

The lock detector settings reset to values for the reset profile, which dumps every millisecond.
Both windows are 20 dumps long. Each declare threshold is the mean ratio of a signal at 35 dB-Hz,
and each lose threshold the mean ratio of a signal 6 dB weaker, so a channel that was declared keeps
its flags down to about 29 dB-Hz and loses them when its signal disappears.

========================== ========== ===== ======================================
Field                      Reset      Ratio Level
========================== ========== ===== ======================================
lock_window, cn0_window    20               20 dumps or dump pairs
lock_threshold             22,844     0.697 phase lock ratio at 35 dB-Hz
lock_lose                  10,157     0.310 phase lock ratio at 29 dB-Hz
cn0_threshold              56,962     1.738 power ratio at 35 dB-Hz
cn0_lose                   48,364     1.476 power ratio at 29 dB-Hz
========================== ========== ===== ======================================

The means are taken for a carrier in phase lock with Gaussian noise on the prompt sums. With
x = (C/N0)·T, the ratio of the signal power to the noise power of one complex prompt sum over T =
1 ms, the phase lock ratio has the mean 1 − (1 − e^−x)/x. The power ratio has no closed form because
of the sign wipe, so ``scripts/lock_thresholds.py`` computes its mean from 10^7 seeded pairs of
dumps. Noise alone gives a mean phase lock ratio of 0 and a mean power ratio of 43,199, both under
the lose thresholds. ``make lint`` runs the script and fails if the reset values in
``include/mrl_regs.h`` differ from its results. The ratios depend on the dump length K only through
x, so with K ms dumps the same thresholds stand for levels 10·log10(K) dB lower. You should
therefore write both registers when you commit profiles with longer dumps.

Data-bit FIFO
-------------

The FIFO holds 32 entries of ``mrl_loop_pkg::data_bit_t``. ``o_bit_valid`` and ``o_bit`` show the
oldest entry, and ``i_bit_pop`` removes it.

================= ===== ========= ======================================================
Register          Bits  Field     Description
================= ===== ========= ======================================================
BIT_FIFO_CONFIG   7:0   level     the data-bit interrupt is raised while the FIFO level
                                  is at least this value (0 disables it)
BIT_FIFO_POP      31    valid     1 if a bit was popped, 0 if the FIFO was empty
BIT_FIFO_POP      19:16 channel   channel of the bit
BIT_FIFO_POP      0     sign      1 if the summed prompt I of the bit was negative
BIT_FIFO_INDEX_LO 31:0  index     end sample index of the popped bit, bits 31:0
BIT_FIFO_INDEX_HI 31:0  index     end sample index of the popped bit, bits 63:32
BIT_FIFO_STATUS   7:0   level     entries in the FIFO (``o_bit_level``)
BIT_FIFO_DROPPED  15:0  count     bits dropped because the FIFO was full, saturating
BIT_FIFO_FLUSH    0     flush     write 1 to empty the FIFO (``i_bit_flush``)
================= ===== ========= ======================================================

A read of BIT_FIFO_POP asserts ``i_bit_pop`` for one cycle, returns ``o_bit_valid`` and ``o_bit``
of that cycle and latches ``o_bit.end_index`` into BIT_FIFO_INDEX_LO and BIT_FIFO_INDEX_HI. A pop
of an empty FIFO returns valid 0 and leaves the index registers unchanged. The register block
counts ``o_bit_overflow`` pulses in BIT_FIFO_DROPPED and sets the sticky overflow status bit, and a
write of any value to BIT_FIFO_DROPPED clears the count.

Starting rates
--------------

Write INIT_CARRIER_STEP (signed carrier NCO step) and INIT_CODE_STEP (code NCO step) with the
rates the channel was started with, then write the channel number to INIT_COMMIT bits 3:0. The
register block sends one ``loop_init_t`` on ``i_init`` with those rates and the channel's current
run tag from ``mrl_corr``. The loop engine takes the rates at the first dump of that run. Write
INIT_COMMIT after the start command and before the channel's first dump is served, because a
tracking run without starting rates begins from a carrier step of zero.

Channel status
--------------

The register block requests the status word from ``mrl_loop`` in the setup phase of the read,
with channel c and item ``(offset - 0x100 - 0x20c) / 4``, and returns ``o_stat`` in the access
phase without a wait state. The word therefore shows the channel as it stands in the setup cycle.
A read whose setup cycle has ``i_rst_n`` low returns 0, the reset value of every status word.
A dump whose update leaves the engine in the setup cycle or earlier is included, and a dump that
has not passed its commit cycle is not.

============ ===== ============ ================================================================
Register     Bits  Field        Description
============ ===== ============ ================================================================
CHc_STATUS   0     carrier_lock phase lock flag of the last window
CHc_STATUS   1     code_lock    C/N0 flag of the last window
CHc_STATUS   2     bitsync_done the alignment command was sent
CHc_STATUS   12:8  bitsync_bin  winning histogram bin, valid when bitsync_done is 1
CHc_LOCK_SUM 24:0  lock_sum     signed sum of the phase lock ratios (Q15), sign extended
CHc_CN0_SUM  24:0  cn0_sum      sum of the narrow-band to wide-band power ratios (Q15)
============ ===== ============ ================================================================

CHc_PROMPT_I and CHc_PROMPT_Q are the signed prompt sums of the last dump served for the channel.
CHc_CARRIER_STEP and CHc_CODE_STEP are the rates of the last rate update sent. Loss of lock
(``o_lock_lost``) sets the per-channel loss-of-lock status bit in the interrupt status.
