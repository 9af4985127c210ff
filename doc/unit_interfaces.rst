.. ===========================================================================
.. unit_interfaces.rst : ports and handshakes between Redondo-DSP units
.. ===========================================================================

======================================
Redondo-DSP Unit Interfaces
======================================

.. sectnum::

Hierarchy
=========

The top module ``rdn_dsp_top`` contains the units below. Every unit runs on
``clk`` with a synchronous active-low reset ``rst_n`` from the core-domain
reset synchronizer, except the serial sides of the TDM ports and the ``mclk``
divider. Shared constants are in ``rtl/include/rdn_defs.vh``.

===================  =========================================================
Instance             Contents
===================  =========================================================
``u_ctrl``           ``rdn_ctrl``: APB slave, register bus, interrupts,
                     watchdog, error unit
``u_core``           ``rdn_core``: ``rdn_fetch`` (with ``rdn_l1i``),
                     ``rdn_decode``, ``rdn_issue``, ``rdn_regfile``, two
                     ``rdn_mac_alu``, ``rdn_lsu``
``u_l2``             ``rdn_l2``: L2 cache and the cache control window
``u_axi``            ``rdn_axi_master``
``u_dmem``           ``rdn_dmem``: banks, arbiter, scrubber, APB window
``u_tdm[0..3]``      ``rdn_tdm_port``
``u_dma``            ``rdn_dma``
``u_asrc``           ``rdn_asrc``: sample-rate converter
===================  =========================================================

Every handshake named valid/ready follows the AXI rule: valid never waits for
ready, and the payload is held until the transfer.

Register bus
============

``rdn_ctrl`` arbitrates APB and core MMIO onto one register bus. Units decode
their own window. The request is held until acknowledged; a unit acknowledges
in a later cycle than the one where it first sees the request (never
combinationally), within 32 cycles. ``rb_req`` is still high in the cycle of
``rb_ack`` and falls in the next, so a unit must acknowledge each request
once. ``rdn_ctrl`` ends a request that has had no acknowledgement for 64
cycles with an error.

================  =====  ======  ===========================================
Signal            Width  Dir     Meaning
================  =====  ======  ===========================================
rb_req            1      ctrl>   request valid, held until rb_ack
rb_write          1      ctrl>   write
rb_addr           20     ctrl>   byte address in the APB space
rb_wdata          32     ctrl>   write data
rb_wstrb          4      ctrl>   byte strobes
rb_ack            1      >ctrl   one-cycle completion, from the addressed unit
rb_rdata          32     >ctrl   read data, zero unless rb_ack
rb_err            1      >ctrl   error with rb_ack (maps to PSLVERR)
================  =====  ======  ===========================================

At the top, ``rdn_ctrl`` takes the units' replies as vectors indexed by
window number (``rb_unit_ack[15:0]``, ``rb_unit_rdata[16*32-1:0]``,
``rb_unit_err[15:0]``). The window is ``rb_addr[15:12]`` when
``rb_addr[19:16]`` is zero; the DMEM data window (``0x40000`` to
``0x7FFFF``) answers on index 3 with the DMEM control window. The parameter
``WIN_PRESENT`` of ``rdn_ctrl`` names the windows that exist. A unit whose
logic behind the window is held in reset answers with ``rb_err``, except for
the register that holds that reset. ``rdn_ctrl`` answers an absent window
itself with an error.

Core control and MMIO
=====================

================  =====  ======  ===========================================
Signal            Width  Dir     Meaning
================  =====  ======  ===========================================
core_run          1      ctrl>   core may fetch
core_soft_reset   1      ctrl>   level, core pipeline held in reset
core_boot_addr    32     ctrl>   first fetch address after run rises
core_irq          1      ctrl>   an enabled interrupt is pending for the core
mmio_req          1      >ctrl   core register-space request, held
mmio_write        1      >ctrl
mmio_addr         20     >ctrl   EA minus 0x4000_0000
mmio_wdata        32     >ctrl
mmio_wstrb        4      >ctrl
mmio_ack          1      ctrl>   one-cycle completion
mmio_rdata        32     ctrl>
mmio_err          1      ctrl>
================  =====  ======  ===========================================

Error events and interrupts
===========================

Each error source ``s`` (``RDN_ERR_*``) drives a one-cycle event into the
error unit: ``err_valid[s]``, ``err_uncorr[s]``, ``err_synd[s*8 +: 8]`` and
``err_addr[s*32 +: 32]``. Interrupt sources drive one-cycle events
``irq_src[31:0]`` (``RDN_IRQ_*``); the controller keeps pending bits.

Instruction side
================

L1 to L2
--------

L1 has one request outstanding; L2 answers in request order with two 256-bit
beats, and L1 always accepts them.

================  =====  ======  ===========================================
Signal            Width  Dir     Meaning
================  =====  ======  ===========================================
l1_req_valid      1      L1>     request
l1_req_ready      1      >L1
l1_req_addr       26     L1>     line address (bits 31:6)
l1_req_kind       2      L1>     ``RDN_L1_REQ_*``: demand, refetch, lock
l1_rsp_valid      1      >L1     one beat
l1_rsp_beat       1      >L1     0: bytes 0-31 of the line, 1: bytes 32-63
l1_rsp_data       256    >L1
l1_rsp_status     2      >L1     ``RDN_FILL_*``, same on both beats
l1_fault_valid    1      L1>     one-cycle pulse, a bundle took a bus error
l1_fault_line     26     L1>     line address of that bus error
l1_cmd_valid      1      L2>     cache command from the control window
l1_cmd_ready      1      >L2
l1_cmd_op         3      L2>     ``RDN_L1_CMD_*``
l1_cmd_force      1      L2>     invalidate locked lines too
l1_cmd_addr       26     L2>     line address
l1_cmd_done       1      >L2     one-cycle pulse when the command finished
================  =====  ======  ===========================================

L2 to AXI master
----------------

================  =====  ======  ===========================================
Signal            Width  Dir     Meaning
================  =====  ======  ===========================================
l2_ar_valid       1      L2>     line read, 4 beats of 16 bytes, INCR
l2_ar_ready       1      >L2
l2_ar_id          2      L2>     MSHR number, AXI ID 0 to 3
l2_ar_addr        32     L2>     64-byte aligned
l2_r_valid        1      >L2
l2_r_ready        1      L2>
l2_r_id           2      >L2
l2_r_data         128    >L2
l2_r_resp         2      >L2
l2_r_last         1      >L2
================  =====  ======  ===========================================

DMA to AXI master
-----------------

The DMA uses local IDs 0 to 3 (AXI IDs 4 to 7) for reads and writes. Its
ports are ``dma_ar_*``, ``dma_r_*``, ``dma_aw_*``, ``dma_w_*`` and
``dma_b_*`` with the AXI4 meanings and widths: ``id`` 2, ``addr`` 32,
``len`` 8 (AXI encoding), ``data`` 128, ``strb`` 16, ``resp`` 2,
``last`` 1. The master drives fixed ``size`` 4 and ``burst`` INCR.

Fetch to decode (inside ``rdn_core``)
=====================================

``rdn_fetch`` delivers one aligned bundle a cycle. It also reports the L1
error events (index 0 ``RDN_ERR_L1I_DATA``, index 1 ``RDN_ERR_L1I_TAG``),
which ``rdn_core`` passes to its own error outputs.

==================  =====  =====  ============================================
Signal              Width  Dir    Meaning
==================  =====  =====  ============================================
fd_valid            1      F>     bundle valid
fd_ready            1      >F     decode takes it
fd_pc               32     F>     bundle PC
fd_syl              128    F>     syllable i in bits 32i+31:32i
fd_count            3      F>     1 to 4
fd_nostop           1      F>     four syllables without a stop bit
fd_fault            2      F>     ``RDN_FILL_POISONED`` or ``_BUS_ERROR``
fd_next_pc          32     F>     predicted next PC (BTB, loop or sequential)
fd_pred_taken       1      F>     BTB predicted a taken transfer
fd_loop_state       192    F>     speculative loop state before this bundle
ex_redirect_valid   1      >F     EX1 redirect, kills younger than EX1
ex_redirect_pc      32     >F
ex_redirect_seq     1      >F     apply the loop end rule to ex_redirect_pc
ex_redirect_loop    192    >F     loop state to restore
wb_redirect_valid   1      >F     WB redirect, kills everything in flight
wb_redirect_pc      32     >F
arch_loop_state     192    >F     architectural loop registers
btb_upd_valid       1      >F
btb_upd_pc          32     >F
btb_upd_target      32     >F
btb_upd_taken       1      >F
==================  =====  =====  ============================================

At EX1 the issue unit checks each bundle. A control bundle whose transfer is
taken redirects to its target (``seq`` 0, the bundle's own loop state) when
``fd_next_pc`` differs or ``fd_pred_taken`` is clear; in the second case
fetch applied the loop end rule to the bundle, so the loop state carried by
younger bundles is wrong even when the address matches. A bundle with no taken transfer but
``fd_pred_taken`` set redirects to PC plus its size with ``seq`` 1. A LOOP
redirects with the new loop state and ``seq`` 0. A WB redirect wins over an
EX1 redirect in the same cycle. The loop end rule is the function in
``rtl/include/rdn_loop_func.vh``, used by fetch and by the commit logic.

Execution slots (inside ``rdn_core``)
=====================================

MAC/ALU slots
-------------

``rdn_mac_alu`` decodes its own syllable. The issue unit supplies bypassed
operands and collects results by latency class.

================  =====  =====  ==============================================
Signal            Width  Dir    Meaning
================  =====  =====  ==============================================
ex1_en            1      >      EX1 to EX2 registers load
ex2_en            1      >      EX2 to EX3 registers load
ex1_syl           32     >      syllable in EX1
ex1_a, ex1_b      32     >      GPR ra, rb
ex1_acc           72     >      accumulator read at IS (AEXT, AMOV)
ex3_acc           72     >      accumulator value at EX3 (MAC, ASET)
ex1_result        32     <      ALU, AMOVLO/HI/G (latency 1)
ex2_result        32     <      MUL, AEXT (latency 3)
ex3_acc_result    72     <      MAC, ACLR, ASET (written at WB)
================  =====  =====  ==============================================

Load-store unit
---------------

``rdn_lsu`` serves LS slots 2 and 3 (index k = 0, 1, flattened). It keeps its
own EX2, EX3 and WB copies of each access.

==================  =====  =====  ============================================
Signal              Width  Dir    Meaning
==================  =====  =====  ============================================
ex1_valid           2      >      LS syllable in EX1
ex1_syl             2x32   >
ex1_p, ex1_m,       2x32   >      address registers n = syl[18:16], bypassed
ex1_b, ex1_l
ex1_gpr             2x32   >      GPR[25:21] (MOVAR source)
ex1_sdata           2x64   >      store data, {GPR[rs+1], GPR[rs]}
adv_ex2, adv_ex3,   1      >      stage moves (EX1>EX2, EX2>EX3, EX3>WB)
adv_wb
flush_all           1      >      WB flush: drop everything in flight
wb_commit           1      >      bundle at WB commits; stores enter buffer
ex1_aux_we          2      <      address-register write (post-modify, AGU)
ex1_aux_idx         2x5    <      {kind, n}
ex1_aux_data        2x32   <
ex1_gpr_data        2x32   <      MOVRA result
ex1_exc             2x5    <      ``RDN_CAUSE_MISALIGN``/``_ACCESS`` or 0
ex1_badaddr         2x32   <      EA
ex1_mmio            2      <      register-space access (lands at WB)
stall_ex2           1      <      hold IS to EX2, bubble into EX3
ex3_ld_data         2x64   <      aligned and extended load data
ex3_mc              2      <      uncorrectable data
wb_mmio_go          1      >      bundle at WB may perform its MMIO access
wb_stall            1      <      MMIO access in progress
wb_mmio_rdata       32     <
wb_mmio_err         1      <
sb_empty            1      <      store buffer and DMEM writes drained
==================  =====  =====  ============================================

The LSU handshakes follow these rules:

* ``wb_stall`` is high while an MMIO access is in progress and while the
  stores of the WB bundle do not fit in the store buffer; the bundle commits
  in the first cycle it is low after ``wb_mmio_go``;
* ``sb_req_urgent`` is also high while WB waits for room or for the buffer
  to empty;
* ``adv_ex2`` and ``adv_ex3`` are low while ``stall_ex2`` is high, and
  ``flush_all`` overrides the advance signals and ``wb_stall``;
* a bundle never takes an interrupt after ``wb_mmio_go``, and a store in the
  same bundle as an MMIO access reaches memory after it;
* ``mmio_wstrb`` is zero for reads.

Data memory ports
=================

Word addresses are DMEM byte address bits 17:3; the bank is bits 2:0 of the
word address.

Load ports (k = 0, 1): ``ld_req_valid[k]``, ``ld_req_addr[k]`` (15) and the
same-cycle grant ``ld_gnt[k]``. A granted load returns
``ld_rsp_data[k]`` (64, corrected) and ``ld_rsp_err[k]``
(``RDN_DMEM_ERR_*``) with ``ld_rsp_valid[k]`` exactly one cycle after the
grant; the requester must capture it even while stalled.

Store-buffer drain: ``sb_req_valid``, ``sb_req_ready``, ``sb_req_addr``
(15), ``sb_req_data`` (64), ``sb_req_mask`` (8, byte enables; 0xFF is a
plain write, anything else a read-modify-write), ``sb_req_urgent`` (buffer
full). A write accepted by ``sb_req_ready`` is seen by every request accepted
after it.

DMA port: ``dma_req_valid``, ``dma_req_ready``, ``dma_req_write``,
``dma_req_addr`` (15), ``dma_req_wdata`` (64), ``dma_req_mask`` (8); reads
return ``dma_rsp_valid``, ``dma_rsp_data`` (64) and ``dma_rsp_err`` (2) in
request order.

Converter
=========

``rdn_asrc`` takes the frame events of the four ports and serves DMA
endpoints 4 to 7 as four group endpoints in each direction. Its ports,
besides ``clk``, ``rst_n``, the register bus (``rb_*``) and the error
event (``err_*``), are listed below. Group ``g`` uses bit ``g`` or bits
``32g + 31`` to ``32g``.

================  =====  ======  ===========================================
Signal            Width  Dir     Meaning
================  =====  ======  ===========================================
frame_event       4      >       port ``p`` frame event, one cycle
frame_time        4x32   >       timestamp of that event, core cycles
s_in_valid        4      >       DMA offers an input sample to group ``g``
s_in_ready        4      <       group ``g`` takes it (high for whole frames)
s_in_data         4x32   >       sample, left-aligned
s_in_par          4      >       even parity of the sample
s_in_last         4      >       fourth sample of the frame
m_out_valid       4      <       group ``g`` offers an output sample
m_out_ready       4      >       DMA takes it
m_out_data        4x32   <       sample, left-aligned
m_out_par         4      <       even parity of the sample
m_out_last        4      <       fourth sample of the frame
irq               1      <       converter interrupt pulse (source 20)
================  =====  ======  ===========================================

The stream rules are those of the DMA endpoints (Audio DMA, section Stream
endpoints). Because the DMA drives one sink payload for all sinks, the top
level connects the same ``data``, ``par`` and ``last`` to every group, and
a group reads them only while its ``s_in_valid`` is high.

Commit trace
============

``rdn_core`` exposes the commit of each bundle on ``trace_*`` outputs for the
testbench. They are left unconnected at the top. Entries of the GPR,
accumulator and address-register groups come in no set order; stores come
in slot order. A bundle is committed exactly when ``trace_valid`` is high
and ``trace_exc`` low. ``trace_valid`` stays low while ``rst_n`` or
``core_soft_reset`` is asserted.

==================  =======  =================================================
Signal              Width    Meaning
==================  =======  =================================================
trace_valid         1        a bundle committed or raised an exception
trace_pc            32       its PC
trace_exc           1        exception or interrupt taken instead
trace_cause         5        cause code when ``trace_exc``
trace_gpr_we        6        GPR writes
trace_gpr_idx       6x5
trace_gpr_data      6x32
trace_acc_we        2
trace_acc_idx       2x3
trace_acc_data      2x72
trace_areg_we       2        address-register writes
trace_areg_idx      2x5      {kind, n}
trace_areg_data     2x32
trace_st_we         2        stores (slot order)
trace_st_addr       2x32
trace_st_data       2x64     data in the low bytes, by size
trace_st_size       2x3      ``RDN_LS_*``
trace_sr_we         1        MTSR
trace_sr_idx        5
trace_sr_data       32
trace_div_we        1        late divide write, not tied to a bundle;
                             never also in ``trace_gpr_*``
trace_div_idx       5
trace_div_data      32
==================  =======  =================================================

Common cells
============

Units reach storage, synchronizers and clock cells only through the wrappers
in ``rtl/common``. Their ports are fixed as below; parameters are given
in parentheses.

=====================  =======================================================
Module                 Ports
=====================  =======================================================
``rdn_ram_sp``         (DEPTH, WIDTH, ADDR_W) clk, en, we, addr, wdata, rdata;
                       read data registered, valid the cycle after en
                       without we; a write does not update rdata
``rdn_ram_1r1w``       (DEPTH, WIDTH, ADDR_W) clk, rd_en, rd_addr, rd_data,
                       wr_en, wr_addr, wr_data; read registered; a read of
                       the address written in the same cycle returns the
                       old data
``rdn_secded_enc``     data (64), check (8)
``rdn_secded_dec``     data (64), check (8), data_corrected (64),
                       syndrome (8), err_single, err_double, err_poison
                       (syndrome equals ``RDN_POISON_MASK``; err_double is
                       also set)
``rdn_parity``         (WIDTH) data, parity (even: XOR of all bits)
``rdn_sync``           (WIDTH, STAGES=2) clk, rst_n, d, q
``rdn_pulse_sync``     src_clk, src_rst_n, src_pulse, dst_clk, dst_rst_n,
                       dst_pulse
``rdn_reset_sync``     clk, rst_in_n (asynchronous), rst_out_n
``rdn_clk_mux``        clk0, clk1, rst0_n, rst1_n, sel, clear, force_clk0,
                       clk_out
``rdn_clk_gate``       clk, en, test_en, gclk
=====================  =======================================================
