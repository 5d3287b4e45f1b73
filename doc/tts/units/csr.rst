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
0x100 to 0x1FF   ``mrl_tts_tod``     ``o_setup_tod``, ``o_reg_tod``, ``i_rsp_tod``
0x200 to 0x2FF   ``mrl_tts_stamp``   ``o_setup_stamp``, ``o_reg_stamp``, ``i_rsp_stamp``
0x300 to 0x3FF   ``mrl_tts_servo``   ``o_setup_servo``, ``o_reg_servo``, ``i_rsp_servo``
0x400 to 0x4FF   ``mrl_tts_dmtd``    ``o_setup_dmtd``, ``o_reg_dmtd``, ``i_rsp_dmtd``
0x500 to 0xFFF   none                every access is refused
================ =================== ========================================

Each region sees one request struct (``tts_reg_req_t``). In the first access cycle of a transfer
to it, ``write`` or ``read`` is high for one cycle with the full byte address and the write data.
The region answers in the same cycle with ``refused`` and ``rdata`` (``tts_reg_rsp_t``) and makes
its side effect at the end of that cycle only when it does not refuse. The strobes of every other
region stay low, and all strobes are low while ``i_rst_n`` is low. A write with ``i_pstrb`` other
than ``4'b1111`` never reaches a region, so a region needs no strobe logic of its own.

Each region also sees the transfer on the bus on a second struct of the same type. In every cycle
of a transfer whose address falls in the region, from its setup phase until it completes, ``write``
or ``read`` is high with the word address from ``i_paddr`` and the data on ``i_pwdata``. Because
APB4 holds the address and write data until the transfer completes, the region judges every rule
that depends only on the address and the written value in every cycle and registers the result, so
in the completing cycle the flop holds the judgement of that write. This also holds when a core
reset stretches the access phase over several cycles. In the completing cycle the region adds the
rules that depend on its state, which it judges from flops only. The transfer view is not gated with
``i_rst_n``, for the same reason as the address flops below.

APB timing
----------

==================== ============ =============================================================
Access               Wait states  Completion
==================== ============ =============================================================
Write                0            ``o_pready`` in the first access cycle, ``o_pslverr`` from
                                  the region's ``refused`` of that cycle, which is formed
                                  from flops
Read                 1            answer registered in the first access cycle, ``o_pready``,
                                  ``o_pslverr`` and ``o_prdata`` in the second
==================== ============ =============================================================

The address, direction and strobe flops have no reset. They load in every setup phase, also during
reset, so a transfer whose setup phase falls in reset completes normally after it.
The strobe flop holds whether ``i_pstrb`` of a write differs from ``4'b1111``. A read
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

``i_paddr``, ``i_pwrite``, ``i_pstrb`` and, for the refusals, ``i_pwdata`` go only into flops of the
setup cycle, and ``o_prdata`` comes from the read data register. A write completes without a wait
state, so ``o_pslverr`` of a write is the registered value refusal of its region, or the region's
state refusal, passed through the region multiplexer in the access cycle. The only ports that reach
``o_pslverr`` in the same cycle are ``i_psel``, ``i_penable`` and ``i_rst_n``, through the region
strobes. After the buffering of ``make synth-tts`` the worst of them is ``i_rst_n`` with 0.662 ns
of slack at the slow corner, and no path runs from ``i_pwdata``, ``i_pstrb``, ``i_paddr`` or
``i_pwrite`` to ``o_pslverr``.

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
``p_strobe_judged_in_setup``         the strobe refusal registered in the setup phase equals the
                                     test of ``i_pstrb`` in the access cycle
``p_no_strobe_in_reset``             no region strobe in reset
``p_off_in_reset``                   ``o_irq``, ``o_pready`` and ``o_prdata`` are low in reset
``p_enable_after_setup`` (assumed)   the master follows a setup phase with an access phase
``p_setup_first`` (assumed)          every access phase follows a setup phase
``p_stable_in_access`` (assumed)     the master holds address and direction in a wait state
``p_held_from_setup`` (assumed)      the master holds address, direction, data and strobes from
                                     the setup phase into the access phase
==================================== ===========================================================
