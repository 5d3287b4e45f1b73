Register block
==============

``mrl_tts_csr`` is the APB4 slave of ``mrl_tts``. It registers each transfer's address in the setup
phase, decodes the 4 KiB map into five regions, holds the global registers and the interrupt logic
itself, and hands every other access to the unit that owns the registers. The registers and the
interrupt rules are given in the core's interface specification (APB4 slave, Register map, Global
registers). This section describes how the block is built.

Structure
---------

================ =================== ========================================
Region           Owner               Port
================ =================== ========================================
0x000 to 0x0FF   ``mrl_tts_csr``     none, decoded inside the block
0x100 to 0x1FF   ``mrl_tts_tod``     ``o_reg_tod`` and ``i_rsp_tod``
0x200 to 0x2FF   ``mrl_tts_stamp``   ``o_reg_stamp`` and ``i_rsp_stamp``
0x300 to 0x3FF   ``mrl_tts_servo``   ``o_reg_servo`` and ``i_rsp_servo``
0x400 to 0x4FF   ``mrl_tts_dmtd``    ``o_reg_dmtd`` and ``i_rsp_dmtd``
0x500 to 0xFFF   none                every access is refused
================ =================== ========================================

Each region sees one request struct (``tts_reg_req_t``). In the first access cycle of a transfer
to it, ``write`` or ``read`` is high for one cycle with the full byte address and the write data.
The region answers in the same cycle with ``refused`` and ``rdata`` (``tts_reg_rsp_t``) and makes
its side effect at the end of that cycle only when it does not refuse. The strobes of every other
region stay low, and all strobes are low while ``i_rst_n`` is low. A write with ``i_pstrb`` other
than ``4'b1111`` never reaches a region, so a region needs no strobe logic of its own.

APB timing
----------

==================== ============ =============================================================
Access               Wait states  Completion
==================== ============ =============================================================
Write                0            ``o_pready`` in the first access cycle, ``o_pslverr`` from
                                  the region's ``refused`` of that cycle
Read                 1            answer registered in the first access cycle, ``o_pready``,
                                  ``o_pslverr`` and ``o_prdata`` in the second
==================== ============ =============================================================

The address and direction flops have no reset. They load in every setup phase, also during reset,
so a transfer whose setup phase falls in the last reset cycle completes normally after it. A read
wait flag marks the second access cycle, so the region sees the read exactly once. The read data
register is loaded only in the first access cycle of a read that is not refused and is 0 in every
other cycle, so ``o_prdata`` is 0 outside a completing read. It is also gated with ``i_rst_n``.
``o_pready`` is formed from ``i_psel``, ``i_penable`` and ``i_rst_n``, so no transfer completes
in reset.

An access is refused by the block itself when its region is unmapped, when it writes with a
partial strobe, or, in the global region, when its address is not a register or it writes ``ID``,
``VERSION`` or ``INT_PENDING``. Every other refusal comes from the region.

Interrupts
----------

``INT_STATUS`` is updated every cycle as ``(status & ~clear) | events``, where the events are the
one-cycle pulses on ``i_irq_events``, so a bit set and cleared in one cycle stays set and every bit
is set in the cycle after its event. ``o_irq`` is the OR of ``INT_STATUS & INT_ENABLE`` gated with
``i_rst_n``. ``INT_ENABLE`` keeps bits 13:0.

Timing
------

``i_paddr`` and ``i_pwrite`` go only into the setup registers, and ``o_prdata`` comes from the read
data register. Write refusals are not registered, because a write completes without a wait state.
``i_pstrb`` and the region answers (the commit refusal of the time of day unit among them) therefore
reach ``o_pslverr`` through the region multiplexer in the same cycle.

Verification
------------

The block is tested in ``make test-tts_tod`` together with ``mrl_tts_tod`` (see Time of day unit).
The bench checks in every cycle that ``o_pready``, ``o_pslverr`` and ``o_prdata`` match a model of
the APB timing of the specification, and its ``apb``, ``irq`` and ``reset`` tests cover the wait
states, every kind of refusal, forwarding to the other regions with one strobe per access, the
interrupt status and a reset during a transfer.

Assertions
----------

==================================== ===========================================================
Property                             Meaning
==================================== ===========================================================
``p_error_with_ready``               ``o_pslverr`` only with ``o_pready``
``p_ready_in_access``                ``o_pready`` only in an access cycle outside reset
``p_write_no_wait``                  a write completes in its first access cycle
``p_read_one_wait``                  a read waits exactly one cycle
``p_data_only_in_read``              read data only in a completing read
``p_one_region``                     at most one region is strobed
``p_no_strobe_in_reset``             no region strobe in reset
``p_off_in_reset``                   ``o_irq``, ``o_pready`` and ``o_prdata`` are low in reset
``p_enable_after_setup`` (assumed)   the master follows a setup phase with an access phase
``p_setup_first`` (assumed)          every access phase follows a setup phase
``p_stable_in_access`` (assumed)     the master holds address and direction in a wait state
==================================== ===========================================================
