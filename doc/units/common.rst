.. ===========================================================================
.. common.rst : storage, code, synchronizer and clock cells
.. ===========================================================================

Common Cells
============

.. sectnum::

Units reach storage, error codes, clock-domain crossings and clock cells
only through the modules in ``rtl/common``. Their ports are fixed in the
Common cells section of the Redondo-DSP Unit Interfaces. Every module runs
from synchronous resets, except the clock-mux clears described in section
Clock mux.

RAM wrappers
============

``rdn_ram_sp`` (one port) and ``rdn_ram_1r1w`` (one read and one write port
on one clock) keep arrays of at most 4,096 bits in flops. A larger array is
built from ASAP7 macros. The wrapper picks the macro with the lowest cost,
counting each tile as its bits plus 2,048 bits of periphery, and tiles it in
depth and in width. Of equal costs the one with fewer tiles wins. Unused
width of the last column is written with zeros, and the upper address bits
select the tile row. The one-port wrapper chooses from the one-port SRAM
macros, which have no write mask. The 1R1W wrapper chooses from the register
file macros and drives their write mask with all ones.

The macros the wrappers can choose are listed below.

=====================  ============  =====  ================================
Macro                  Words x bits  Ports  Used by
=====================  ============  =====  ================================
fakeram7_256x256       256 x 256     1RW    L1 data (256 x 256, one tile)
fakeram7_64x256        64 x 256      1RW
fakeram7_2048x39       2048 x 39     1RW    L2 data (2048 x 72, two wide),
                                            DMEM (4096 x 72, two by two)
fakeram_256x128        256 x 128     1RW
fakeram_256x64         256 x 64      1RW
fakeram7_128x64        128 x 64      1RW
fakeram7_256x32        256 x 32      1RW
fakeram7_256x34        256 x 34      1RW
fakeregfile_128x64     128 x 64      1R1W
fakeregfile_64x64      64 x 64       1R1W
fakeregfile_32x46      32 x 46       1R1W
=====================  ============  =====  ================================

The read behaviour seen at the wrapper ports is the same for flops and
macros, and is given below.

=====================  ==================================================
Case                   Behaviour
=====================  ==================================================
``rdn_ram_sp`` read    ``rdata`` holds the word in the cycle after ``en``
                       without ``we``, and keeps it until the next read
``rdn_ram_sp`` write   ``rdata`` is unchanged
``rdn_ram_1r1w`` read  ``rd_data`` holds the word in the cycle after
                       ``rd_en`` and keeps it until the next read
Read and write of one  the read returns the old word
address in one cycle
Before the first read  the read data is unknown
=====================  ==================================================

The SRAM macros drive unknown data after a write. The one-port wrapper
therefore keeps the last read word in a holding register. The simulation
models in ``rtl/common/macros`` (file list ``rtl/common/macros.f``) stand in
for the kit's macros. The file list ``rtl/common/common.f`` includes them,
and synthesis leaves ``macros.f`` out and reads the kit's views instead.

Every wrapper instance has a task ``flip_bit(word, bit)`` that inverts one
stored bit, whichever way the array is mapped. A testbench calls it
hierarchically, for example ``dut.u_l2.u_bank0.flip_bit(12, 70)``. Several
flips in one time step all take effect, in the same time step.

SECDED code
===========

``rdn_secded_enc`` and ``rdn_secded_dec`` implement a (72,64) Hsiao code.
Check bit ``i`` is the even parity of the data bits whose column has bit
``i`` set. Data bits 0 to 55 take the 56 weight-3 bytes in ascending order
(``8'h07``, ``8'h0B``, ``8'h0D`` and so on), and data bits 56 to 63 take
``8'h1F`` rotated left by 0 to 7 places. Every check bit then covers 26 data
bits. Check bit ``i`` on its own has column ``1 << i``.

The decoder computes ``syndrome`` as the check bits of the received data
XOR the received check bits. Its outputs are given below.

=====================  ==================================================
Syndrome               Outputs
=====================  ==================================================
zero                   no flag, ``data_corrected`` equals ``data``
a data column          ``err_single``, that data bit is inverted
weight one             ``err_single``, check-bit error, data unchanged
``RDN_POISON_MASK``    ``err_double`` and ``err_poison``, data unchanged
any other              ``err_double``, data unchanged
=====================  ==================================================

A word is poisoned by writing its check bits XOR ``RDN_POISON_MASK``
(``8'h7F``). The mask has weight seven. Every column of the code has odd
weight and no column has weight seven, so a poisoned word decodes as
uncorrectable, and with one more flipped bit anywhere in the word its
syndrome has even weight and still decodes as uncorrectable, never as a
single-bit error. No double-bit error gives the mask's syndrome, because
its syndrome has even weight. A poisoned word with one more flip reports
``err_double`` without ``err_poison``.

``rdn_parity`` gives the XOR of all bits of its input (even parity).

Synchronizers
=============

``rdn_sync`` passes each bit of a level through ``STAGES`` flops (default
two) that reset to zero. A multi-bit value must be Gray coded or held
stable for ``STAGES`` destination cycles by the sender.

``rdn_pulse_sync`` turns each source pulse into a toggle, synchronizes it and
gives a one-cycle pulse in the destination domain two to three destination
cycles later. Pulses must be at least three destination cycles plus one
source cycle apart, or they merge. Both sides must be reset together,
because a reset of the source alone can produce one spurious pulse.

``rdn_reset_sync`` double-flops ``rst_in_n`` into the domain of ``clk``, in
both directions. All flops of the design take their reset synchronously, so
assertion needs no asynchronous path, and the clock must run while reset is
held. ``rst_out_n`` follows ``rst_in_n`` two rising edges later.

Clock mux
=========

``rdn_clk_mux`` switches ``clk_out`` between ``clk0`` (``sel`` low) and
``clk1`` (``sel`` high) without glitches. Each branch has an enable that is
synchronized into its own clock through two rising-edge flops and changes on
the falling edge, and a branch opens only after it has seen the other closed
for two of its own cycles. After any reset each branch assumes the other
open. A switch takes about three cycles of the old clock and three of the
new one. ``clk_out`` stays low between the two.

``force_clk0`` makes the mux move to ``clk0`` when ``clk1`` may have
stopped. It clears the ``clk1`` branch asynchronously, so a high phase of
``clk1`` in progress is cut short, and ``clk0`` opens two ``clk0`` cycles
later without waiting for ``clk1``. This is safe only while the logic on
``clk_out`` is held in reset, as a port reset does. When ``force_clk0`` is
released, ``clk1`` is taken again only through the normal handshake once it
runs.

``clear`` closes both branches asynchronously, so it works with both
clocks stopped, and cuts short a high phase in progress like
``force_clk0``. After it each branch again waits to see the other closed.
``force_clk0`` and ``clear`` reach the ``clk1`` branch through one OR gate,
so ``force_clk0`` must be low while ``clear`` is to act on its rising edge in
simulation. Note that after power-up both branches stay unknown until
``clear`` has risen, or until their clocks have run for two cycles in reset.

Clock gate
==========

``rdn_clk_gate`` wraps ``rdn_clk_gate_cell``, a latch that is transparent
while ``clk`` is low and holds ``en`` or ``test_en``, ANDed with ``clk``.
Synthesis keeps the cell as a black box and maps it to the kit's
integrated clock-gating cell.

Verification
============

The testbenches in ``dv/common`` check the cells against models written from
this section. Their checks are listed below.

================  ========================================================
Testbench         Checks
================  ========================================================
``tb_secded``     check bits of 2,012 words against the code above, every
                  single-bit and double-bit error pattern of 12 words over
                  data and check bits, and the poison mask
``tb_ram``        seven wrappers (flops, one macro, 2 x 2 tiles of
                  2048x39, three rows of 128x64 with a partial last row,
                  256x256, 1R1W flops, 2 x 2 register files) against
                  reference arrays for 20,000 cycles, with read-write
                  collisions, the hold of read data and random bit flips
``tb_cdc``        level and pulse synchronizers, the reset synchronizer
                  and the clock mux at twelve random clock ratios between
                  1:10 and 10:1, resets of both domains in mid-traffic and
                  a pulse in the first cycle after reset, and the forced
                  switch with ``clk1`` stopped
================  ========================================================

The checker ``dv/common/rdn_common_sva.sv`` is bound to every clock mux and
pulse synchronizer by ``dv/common/rdn_common_bind.sv``. It checks that the
two mux branches are never open together, from the first rising edge of
``clear`` on or, before it and with ``clear`` low, while both synchronized
resets are high, that ``force_clk0`` closes the ``clk1`` branch at once,
that ``clear`` holds both closed, and that every synchronized pulse lasts
one cycle. ``tb_cdc`` keeps ``clear`` low. All three testbenches pass in
Verilator, in the four-state simulator and in the four-state simulator from
a random initial state, at seeds 1 to 5. Coverage was not measured, and no
timing run was made of the wrappers with macros.
