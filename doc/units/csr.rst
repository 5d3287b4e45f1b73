Register block
==============

``mrl_csr`` is the APB4 slave of ``mrl_top``. It decodes the 4 KiB map, holds the global and front
end registers and the channel flags itself, and hands the other regions to sub-blocks that share one
simple register port. The event FIFO and the channel command registers sit in two modules of their
own inside the local region. The registers, FIFOs and interrupt rules are given in the interface
specification. This section describes how the block is built.

Structure
---------

==================== ====================== ================================================
Module               Region                 Contents
==================== ====================== ================================================
``mrl_csr``          0x000 to 0x2FF         APB decode, interrupts, front end, late start and
                                            lock-lost flags
``mrl_csr_event``    0x180 to 0x19F         event FIFO
``mrl_csr_channel``  0x200 to 0x27F         channel staging, command issue, busy flags and
                                            channel status (not 0x228 and 0x22C)
``mrl_time``         0x100 to 0x17F         time registers (placed in the time unit)
``mrl_csr_meas``     0x300 to 0x3FF         measurement FIFO, record copy, flush
``mrl_csr_loop``     0x400 to 0x7FF         loop profiles and settings, data-bit FIFO window,
                                            starting rates, loop status window
``mrl_csr_acq``      0x800 to 0xBFF         search settings, start and abort, status,
                                            result window
``mrl_csr_ffe``      0xC00 to 0xDFF         handover target, request, settings, status
==================== ====================== ================================================

Every sub-block sees the same register port: ``i_reg_sel`` is high in the access cycles of a
transfer to its region, up to and including the cycle in which the block raises ``o_reg_ready``,
with the word address, direction and write data. The block answers with ``o_reg_ready``,
``o_reg_error`` and ``o_reg_rdata``, and it performs a write or a read side effect only in the cycle
in which ``i_reg_sel`` and ``o_reg_ready`` are both high and ``o_reg_error`` is low. A refused
access therefore changes nothing. A block may hold ``o_reg_ready`` low for as many cycles as its read
needs (a fixed latency for a status read, for example). ``mrl_csr`` removes sub-word writes before
any block sees them, and ``o_pready`` is gated with ``i_rst_n`` so no transfer completes in reset.

The two local modules have no ready or error of their own, because local registers never wait.
They see the local write and read strobes, which are already free of refusals, with the address and
write data. Each returns its read data (zero outside its registers) and tells ``mrl_csr`` whether it
knows the address and whether that register is read-only. ``mrl_csr_channel`` also reports a
``CMD_ISSUE`` write whose command would be refused, so that ``mrl_csr`` refuses the transfer before
the strobe is formed.

APB timing
----------

The address is registered in the setup phase (``address_r``), and every region decodes that
register, so no path runs from ``i_paddr`` to an output. Read data passes through one more register
before ``o_prdata``. When the addressed block raises ``o_reg_ready`` on a read, ``mrl_csr`` stores
its data and error in ``read_data_r`` and ``read_error_r``, drops ``i_reg_sel`` for the next cycle
so the block never sees the read twice, and raises ``o_pready`` in that next cycle. A read therefore
takes one wait state more than its block asks for. Writes are not registered and complete in the
cycle in which the block raises ``o_reg_ready``.

=================================== ================ ====================================
Access                              Block wait       Wait states at the APB port
=================================== ================ ====================================
Read, except ``MEAS_DATA``          0                1
``MEAS_DATA`` read                  1                2
Write, except the commits           0                0
``PPS_PERIOD_HI`` or                2                2
``PPS_OFFSET_HI`` write
=================================== ================ ====================================

The ``MEAS_DATA`` block wait comes from the 256 × 32 dual-port RAM of the FIFO, which has one cycle
of read latency. The read pointer advances in the first access cycle and the word is returned in
the second. The commit waits come from the guard check of the time unit, which forms the change in
the first access cycle and registers its decision in the second, so the refusal of a commit reaches
``o_pslverr`` from a flop.

Because every read waits for the data register, a block can give its status reads any fixed latency
without a change in ``mrl_csr``. ``o_prdata`` is ``read_data_r`` itself, which is 0 in every cycle
except the completing cycle of a read.

Measurement FIFO
----------------

The FIFO keeps three 9-bit pointers. The write pointer advances with every word written, the commit
pointer jumps to the write pointer when the last word of a record is written, and the read pointer
advances on pops. ``MEAS_LEVEL`` is commit minus read, so firmware sees whole records only, and the
room test for an epoch uses write minus read. The record copy starts on ``o_latch_done`` of
``mrl_corr`` and writes one word per cycle. It reads the latch bank through
``i_latch_rd_channel`` (combinational in ``mrl_corr``) and walks channel and word counters rather
than dividing the word index. ``i_latch_release`` is driven in the cycle of the last word.

A flush during a copy is held in ``FLUSH_PENDING`` and applied in the cycle of the last word, where
the read pointer moves to the new write pointer, so the record being copied is discarded with the
rest.

Event FIFO
----------

The eight entries (64-bit stamp and 8-bit merge count) are kept in flops without reset, because the
4-bit pointers guard them. Full is judged on the level at the start of the cycle. A flush moves the
read pointer to the write pointer of the start of the cycle, so an entry written in the same cycle
stays.

Channel commands
----------------

A write of ``CMD_ISSUE`` is judged in its access cycle against ``o_cmd_busy`` and ``o_ch_status`` of
``mrl_corr``, and when it is accepted ``i_cmd_valid`` is driven in the same cycle with a ``ch_cmd_t``
built from the staging registers. ``mrl_corr`` registers the command, so the path from the APB
inputs to the correlator is one decode and one multiplexer deep.

Starting rates
--------------

``mrl_loop`` has one ``i_init`` port and three sources: the handover unit, a firmware START in
mode TRACK, and ``INIT_COMMIT``. ``mrl_csr_loop`` registers a firmware init in a one-entry queue and
sends it in the next cycle in which the handover unit is not sending, so the handover unit never
waits. A TRACK start queues the staged command steps with the tag of the channel plus one, which is
the tag the START gives the run. A late start adds two to the tag, so ``mrl_loop`` drops that init.
``INIT_COMMIT`` queues the init steps with the current tag and is refused while the channel has a
busy command slot, so you can use it only to override the rates of a running track channel. A
START or an ``INIT_COMMIT`` while the queue is full is refused.

Interrupts
----------

``INT_STATUS`` is updated every cycle as ``(status & ~clear) | set``, so a source that fires in the
cycle of a write-one-to-clear keeps its bit. ``o_irq`` is the OR of ``INT_STATUS & INT_ENABLE``
gated with ``i_rst_n``.

Timing
------

``o_prdata`` comes straight from the read data register, and ``i_paddr`` goes straight into the
address register. Write refusals are not registered, so ``i_pwrite``, ``i_pstrb`` and ``i_pwdata``
still reach ``o_pslverr`` through the refusal rules. The commit refusal of the time unit reaches
``o_pslverr`` through ``o_reg_error`` and the region multiplexer, and it is the worst endpoint of the
reduced synthesis run (see Synthesis and timing).

Assertions
----------

==================================== ===========================================================
Property                             Meaning
==================================== ===========================================================
``p_error_with_ready``               PSLVERR only with PREADY
``p_ready_in_access``                PREADY only in an access cycle outside reset
``p_write_wait``                     a write takes at most two wait states
``p_read_after_block``               a read completes in the cycle after its block answers, once
``p_read_data_held``                 held read data is shown only inside its read transfer
``p_enable_after_setup`` (assumed)   the master follows setup with access
``p_stable_in_access`` (assumed)     the master holds address, direction and data in a wait
``p_event_level``                    the event FIFO never holds more than 8 entries
``p_command_slot_free``              a command other than IDLE is sent only to a free slot
``p_irq_off_in_reset``               interrupt and ready are low in reset
``p_no_overfill``                    the measurement FIFO never holds more than 256 words
``p_commit_between``                 the commit pointer lies between the read and write pointers
``p_latch_done_idle``                a latch completes only when no copy is running
``p_record_atomic``                  a copy writes one word every cycle until its last word
``p_commit_whole_records``           the visible level grows only at the end of a record
``p_pop_one_wait``                   a pop takes exactly one wait state
``p_no_start_while_busy``            no acquisition start while a search runs
==================================== ===========================================================

Proof
-----

``formal/csr/meas_records.sby`` proves the record properties of ``mrl_csr_meas`` by k-induction with
SymbiYosys (depth 12, so the result holds for every reachable state): the FIFO never holds more than
256 words, the visible level never exceeds the written words, the commit pointer moves only with the
last word of a record and then lands exactly on the write pointer, and a copy writes one word in
every cycle. The environment is assumed to raise ``i_latch_done`` only between records and when
``o_room`` is high, which the time unit guarantees. The RAM is replaced by its port list, so read data
is free. ``formal/csr/meas_records_reach.sby`` shows in 92 steps that a whole record, a pop and a
flush held over a copy are reachable, so the proof is not vacuous.
