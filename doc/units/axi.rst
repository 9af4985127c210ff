.. ===========================================================================
.. axi.rst : AXI4 master shared by the L2 and the DMA
.. ===========================================================================

AXI Master
==========

.. sectnum::

Design
------

``rdn_axi_master`` joins the L2 line reads and the DMA reads and writes onto
one 128-bit AXI4 master. Each of the five channels passes a two-entry
register slice, so every ``m_axi_*`` output comes from a flop and every
ready returned to the system is registered. A request is taken from L2 or
the DMA only when the slice has room and fewer than eight transactions are
outstanding. Reads and writes share that budget. A transaction counts from
the cycle its request enters the master until its last R beat or its B
response leaves it.

The L2 and the DMA take turns on the read address channel when both are
waiting. The write channels carry the DMA alone. Read data and write
responses are routed by ID bit 2, and responses of different IDs may arrive
in any order and interleaved beat by beat. Within one ID the order is kept.

The IDs are assigned as below.

========  =================  =========================================
AXI ID    Owner              Use
========  =================  =========================================
0 to 3    L2 MSHR 0 to 3     line reads, one outstanding per ID
4 to 7    DMA local ID 0-3   reads and writes, several per ID allowed
========  =================  =========================================

The master drives the attribute values below. Address and length come from
the requester.

=================  ==========  ==================================================
Signal             Value       Meaning
=================  ==========  ==================================================
``arsize``,        3'b100      16-byte beats
``awsize``
``arburst``,       2'b01       INCR
``awburst``
``arlen``          3 (L2),     four beats for a line, the DMA's own length
                   DMA value
``arlock``,        0           normal access
``awlock``
``arcache``,       4'b0010     normal, non-cacheable, non-bufferable
``awcache``
``arprot``         3'b110      L2: instruction, non-secure, unprivileged
``arprot``,        3'b010      DMA: data, non-secure, unprivileged
``awprot``
=================  ==========  ==================================================

Every burst must be aligned to 16 bytes and stay inside one 4 KiB page. L2
bursts are aligned to 64 bytes by construction. The DMA must keep its own
bursts inside a page, and the bound checker asserts it.

Timing of the unit within the whole design is given in Redondo-DSP Synthesis, as measured by ``make synth``.

Backpressure
------------

Every channel is correct under any backpressure on either side. A valid
output never waits for its ready, and its payload is held until the
transfer. The master takes a new request only when its slice has a free
entry, so L2 and the DMA see ``*_ready`` only in a cycle where their request
is transferred. R and B are held in their slices while the owner is not
ready, and ``m_axi_rready`` or ``m_axi_bready`` falls when the slice is full.

Reset
-----

``rst_n`` empties the slices and clears the outstanding count. Every ready
and valid output is low during reset and in the first cycle after it, so no
transfer is taken while the master is in reset. Transactions that were
outstanding are forgotten, and responses that arrive for them later would be
routed to requesters that no longer expect them. The system must therefore
reset the interconnect and its slaves together with ``rst_n``, and must not
release ``rst_n`` before the interconnect has dropped every response of the
old transactions.

Verification
------------

The master is tested inside ``dv/l2/tb_l2`` with random L2 and DMA traffic
against a memory model that stalls every channel at random, sends write data
before its address, and returns reads out of order across IDs. The DMA
checks every read beat against memory and every write against the memory
model's store. The bound checker ``rdn_axi_sva`` asserts on all five
channels that valid is held and the payload stable until ready, that bursts
are 16-byte INCR inside a page, that L2 reads are four beats at a 64-byte
boundary on an idle ID, that writes carry DMA IDs, that RLAST falls on the
last beat of each burst, that every R and B matches an open transaction, and
that no more than eight are outstanding.
