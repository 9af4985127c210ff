.. ===========================================================================
.. ctrl.rst : control unit, register bus, interrupts, watchdog, errors
.. ===========================================================================

Control Unit
============

.. sectnum::

``rdn_ctrl`` is the APB4 slave of the subsystem. It arbitrates APB and the
core's MMIO port onto the internal register bus, answers the CTRL (0) and
ERR (1) windows itself, and holds the core control, interrupt controller,
watchdog and error logs. It runs on ``clk`` with the synchronous reset
``rst_n``. The register offsets and fields are in ``rtl/include/rdn_ctrl_regs.vh``.

Ports
=====

The parameter ``WIN_PRESENT[15:0]`` (default ``16'h03FF``) marks the
register windows that have a unit. The ports are listed below.

=======================  =====  ===  ==============================================
Port                     Width  Dir  Description
=======================  =====  ===  ==============================================
clk                      1      in   core clock
rst_n                    1      in   synchronous reset, active low
instance_id              2      in   strapped instance ID
s_apb_paddr              20     in   APB4 slave
s_apb_psel               1      in
s_apb_penable            1      in
s_apb_pwrite             1      in
s_apb_pwdata             32     in
s_apb_pstrb              4      in   byte strobes of writes
s_apb_pprot              3      in   not used, every access is allowed
s_apb_prdata             32     out  zero unless ``s_apb_pready``
s_apb_pready             1      out
s_apb_pslverr            1      out
mmio_req                 1      in   core register-space request, held until ack
mmio_write               1      in
mmio_addr                20     in
mmio_wdata               32     in
mmio_wstrb               4      in
mmio_ack                 1      out  one-cycle completion
mmio_rdata               32     out  zero unless ``mmio_ack``
mmio_err                 1      out
rb_req                   1      out  register bus, to every unit
rb_write                 1      out
rb_addr                  20     out
rb_wdata                 32     out
rb_wstrb                 4      out
rb_unit_ack              16     in   acknowledge of window ``w`` in bit ``w``
rb_unit_rdata            512    in   read data of window ``w`` in bits
                                     ``32w+31:32w``
rb_unit_err              16     in   error of window ``w``
core_run                 1      out  core may fetch
core_soft_reset          1      out  level, core pipeline held in reset
core_boot_addr           32     out  first fetch address
core_irq                 1      out  level, an interrupt for the core
irq_src                  32     in   one-cycle events of ``RDN_IRQ_*``
irq_host                 1      out  level, an interrupt for the host
err_valid                16     in   one-cycle error events of ``RDN_ERR_*``
err_uncorr               16     in   the event is uncorrectable
err_synd                 128    in   syndrome of source ``s`` in bits ``8s+7:8s``
err_addr                 512    in   address of source ``s`` in bits
                                     ``32s+31:32s``
fault_correctable        1      out  level until cleared
fault_uncorrectable      1      out  level until cleared
=======================  =====  ===  ==============================================

The CTRL and ERR slots of the ``rb_unit_*`` vectors are not used.

Register bus
============

Requests from APB and MMIO are served one at a time. An APB transfer is
taken in its access phase, and an MMIO request in any cycle where
``mmio_req`` is high. When both wait in the same cycle, the one that was not
served last goes first (round robin), and APB goes first after reset. The
address decides who answers, as listed below.

==============================  ======  =====================================
Address                         Window  Answered by
==============================  ======  =====================================
``0x00000`` to ``0x00FFF``      0       ``rdn_ctrl`` (CTRL registers)
``0x01000`` to ``0x01FFF``      1       ``rdn_ctrl`` (ERR registers)
``0x0w000`` to ``0x0wFFF``      w       the unit, if ``WIN_PRESENT[w]``,
                                        else an error from ``rdn_ctrl``
``0x40000`` to ``0x7FFFF``      3       the DMEM unit
``0x10000`` to ``0x3FFFF``,     none    an error from ``rdn_ctrl``
``0x80000`` and above
==============================  ======  =====================================

``rb_req`` is raised only for a present unit window, in the cycle after the
grant, and falls in the cycle after the unit's ``rb_ack``. A unit must not
acknowledge again while ``rb_req`` is still high in its acknowledge cycle.
When no acknowledge comes within 64 cycles, ``rdn_ctrl`` drops ``rb_req`` and
answers the access with an error. A unit that keeps to the 32-cycle rule of
the register bus never meets this timeout.

The reply is registered. The number of wait states is given below.

================================  ===================================
Access                            Reply
================================  ===================================
CTRL or ERR register, or error    third cycle of the APB access phase,
from ``rdn_ctrl``                 or the third cycle of ``mmio_req``
Unit window                       the cycle after the unit's ``rb_ack``
================================  ===================================

The third cycle is counted from the cycle in which the register bus takes
the access. APB and MMIO are served one at a time, so an access that meets
another in service is taken in that access's reply cycle at the earliest.

A write to a CTRL or ERR register takes effect at the clock edge that starts
its reply cycle. A write with no strobe set changes nothing. Reads ignore
the strobes.

When APB and MMIO reach for one register in the same cycle, both accesses
complete, in the round-robin order above. Two writes leave the value of the
second. A read served second returns the value written by the first.

Registers
=========

Every register is 32 bits. Reserved bits read 0 and ignore writes. A write
to a read-only register is ignored and answered without error, and an
access to an offset not listed is answered with an error. RW registers honour
the byte strobes.

The CTRL window registers (base ``0x00000``) are listed below.

======  ==================  ======  ===========  ====================================
Offset  Name                Access  Reset        Contents
======  ==================  ======  ===========  ====================================
0x000   ID                  RO      0x5244_01xx  31:16 block ``0x5244``, 15:8
                                                 version ``0x01``, 1:0 instance ID
0x004   CORE_CTRL           RW      0x0          0 RUN, 1 SOFT_RESET
0x008   BOOT_ADDR           RW      0x0          31:2 boot address, 1:0 read 0
0x010   IRQ_PENDING         W1C     0x0          pending bit per source
0x014   IRQ_ENABLE          RW      0x0          enable per source
0x018   IRQ_CORE_MASK       RW      0x0          1 routes the source to ``core_irq``
0x01C   IRQ_HOST_MASK       RW      0x0          1 routes the source to ``irq_host``
0x020   IRQ_PRIO_LO         RW      0x0          priority of source ``s`` (0 to 15)
                                                 in bits ``2s+1:2s``
0x024   IRQ_PRIO_HI         RW      0x0          priority of source ``s`` (16 to 31)
                                                 in bits ``2(s-16)+1:2(s-16)``
0x028   IRQ_CLAIM           RO      0x0          31 VALID, 4:0 source for the core
0x02C   IRQ_STATUS          RO      0x0          0 ``core_irq``, 1 ``irq_host``
0x030   HOST_DOORBELL       W1S     0x0          0 rings source 24, reads its
                                                 pending bit
0x034   CORE_DOORBELL       W1S     0x0          0 rings source 25, reads its
                                                 pending bit
0x040   WDT_LOAD            RW      0x00FF_FFFF  watchdog load value
0x044   WDT_CTRL            RW      0x0          0 ENABLE
0x048   WDT_KICK            WO      0x0          any write with a strobe reloads
                                                 the watchdog, reads 0
0x04C   WDT_COUNT           RO      0x00FF_FFFF  watchdog counter
0x050   WDT_STATUS          W1C     0x0          0 FIRST, 1 SECOND timeout
======  ==================  ======  ===========  ====================================

The ERR window registers (base ``0x01000``) are listed below. Source ``s``
has its log at ``0x100 + 8s``.

===========  ==========  ======  =====  ========================================
Offset       Name        Access  Reset  Contents
===========  ==========  ======  =====  ========================================
0x000        FAULT       W1C     0x0    0 CORR, 1 UNCORR (the fault outputs)
0x004        VALID       RO      0x0    15:0 VALID bit of each log
0x100 + 8s   LOG_STATUS  W1C     0x0    0 VALID (a one clears the whole log),
                                        1 UNCORR, 2 OVERFLOW, 15:8 SYND,
                                        23:16 COUNT
0x104 + 8s   LOG_ADDR    RO      0x0    address of the first error
===========  ==========  ======  =====  ========================================

Core control
============

``core_run`` is CORE_CTRL.RUN and ``core_boot_addr`` is BOOT_ADDR.
``core_soft_reset`` is high while CORE_CTRL.SOFT_RESET is set and during the
watchdog's core reset. RUN is cleared whenever ``core_soft_reset`` is high
and can't be set then, so the core always leaves a soft reset stopped, and a
write of RUN and SOFT_RESET together leaves RUN clear.

The soft reset does not touch ``rdn_ctrl``. A core register-space request
that is raised when ``core_soft_reset`` rises stays on ``mmio_req`` until it
is acknowledged, so the register bus serves it like any other request. This
holds for the core's own write of SOFT_RESET, which is acknowledged in the
cycle the reset takes effect.

Interrupt controller
====================

An event on ``irq_src[s]`` sets the pending bit of source ``s`` in the next
cycle. Sources 21 (watchdog), 22 and 23 (error unit), 24 and 25 (doorbells)
are raised inside ``rdn_ctrl`` as well. A source event in the cycle of its
write-one-to-clear leaves it pending.

``core_irq`` is high when any source is pending, enabled and set in
IRQ_CORE_MASK, and ``irq_host`` likewise with IRQ_HOST_MASK. Both outputs,
IRQ_STATUS and IRQ_CLAIM follow the pending bits one cycle later. IRQ_CLAIM gives, for the core, the pending,
enabled and core-routed source of the highest priority (3 highest), and of
those the lowest-numbered. VALID is clear when there is none. Reading
IRQ_CLAIM changes nothing, and the handler clears the source in
IRQ_PENDING.

Watchdog
========

The counter holds WDT_LOAD while the watchdog is disabled. Once enabled it
counts down once a cycle, and a write to WDT_KICK reloads it. When it
reaches zero the watchdog times out and reloads. A kick in the cycle of a
timeout wins. Every timeout raises source 21.

A timeout with WDT_STATUS.FIRST clear sets FIRST. A timeout with FIRST
still set is the second timeout. It sets SECOND, pulses ``core_soft_reset``
for 8 cycles, clears RUN and WDT_CTRL.ENABLE, and sets FAULT.UNCORR and so
``fault_uncorrectable``. Software that clears FIRST after the first
timeout starts the sequence again.

The timing seen at the ports is given below, counted from the reply cycle of
the write that enables or kicks the watchdog.

=====================================================  ==================
Event                                                  Cycle
=====================================================  ==================
timeout                                                WDT_LOAD
reply of the last kick that holds off the timeout      WDT_LOAD + 1
``core_soft_reset`` rises after a second timeout        WDT_LOAD + 1
``core_irq`` rises for source 21, if routed            WDT_LOAD + 3
=====================================================  ==================

Error unit
==========

Each error source ``s`` has a log. An event with the log empty records its
syndrome, address and UNCORR, sets VALID and sets COUNT to 1. An event with
the log valid sets OVERFLOW and increments COUNT, which stops at 255. Writing
one to VALID clears the whole log. An event in the cycle of that clear
starts a new log, so no event is lost.

Every correctable event sets FAULT.CORR and raises source 22, and every
uncorrectable event sets FAULT.UNCORR and raises source 23, in the next
cycle. ``fault_correctable`` and ``fault_uncorrectable`` are the two FAULT
bits, held until cleared by writing one. An event in the cycle of the clear
leaves the bit set.

Reset
=====

``rst_n`` resets every register of ``rdn_ctrl`` to the values in the tables
above. While it is low, ``s_apb_pready``, ``mmio_ack`` and ``rb_req`` stay
low, so no transfer is accepted and an APB master waits. An access that was
in progress is dropped. An APB transfer or MMIO request in the first cycle
after reset is served normally.

Verification
============

``dv/ctrl/tb_ctrl`` runs ``rdn_ctrl`` with ``WIN_PRESENT`` of ``16'h02FF``
against a register model written from this section, with unit models on the
register bus that answer after 1 to 6 cycles. ``rdn_ctrl_sva`` is bound to
the design and checks the APB, MMIO and register-bus handshakes. The test
covers the items below.

* Every register read after reset and in the first cycle after it.
* Random reads and writes with random strobes from both ports, alone and
  together, on local registers, unit windows, the DMEM window, unmapped
  offsets and addresses, an absent window and a unit that answers errors.
* A unit that never answers, timed out with an error after 64 cycles.
* Forty rounds of APB and MMIO writing, or writing and reading, BOOT_ADDR in
  the same cycle, checked against the round-robin rule.
* Random enables, masks, priorities, events, clears and doorbells, with the
  outputs and IRQ_CLAIM checked after each step, and an event in the cycle
  of its clear.
* Both watchdog timeouts at their exact cycles, kicks that hold off the
  second, the length of the core reset, RUN, ENABLE and the fault.
* Error events on up to 16 sources at once, overflow, saturation of COUNT,
  clears with an event in the same cycle, the fault outputs and sources 22
  and 23.
* Six resets in the middle of traffic on both ports, each followed by an APB
  transfer and an MMIO request in the first cycle after reset.

The test passes in Verilator and in the four-state simulator, also from a
random initial state, at seeds 1 to 5. Coverage was not measured.
Timing of the unit within the whole design is given in Redondo-DSP Synthesis, as measured by ``make synth``.
