// =============================================================================
// audio_fir.s : TDM in, 64-tap FIR, TDM out, with DMA ordering
// =============================================================================
.include "rdn_test.inc"

// -----------------------------------------------------------------------------
// data memory layout
// -----------------------------------------------------------------------------
.equ COEF_H,       0x1000      // h[0..71], zero from h[64]
.equ COEF_G,       0x1200      // g[j] = h[j-1], g[0] = 0
.equ HIST,         0x2000      // 16 channels x 33 sample pairs
.equ HIST_BYTES,   264
.equ RX_RING,      0x4000      // two descriptors, ping-pong
.equ TX_RING,      0x4100      // four descriptors
.equ ORD_RING,     0x4200      // eight descriptors
.equ RX_BUF,       0x5000      // two buffers of two frames
.equ TX_BUF,       0x5200      // four buffers of two frames
.equ ORD_BUF,      0x5400      // eight buffers of one 8-sample frame
.equ NOISE,        0x6000      // load traffic, 2 KiB plus one overrun line
.equ NOISE_BYTES,  2048

.equ BLOCKS,       8           // blocks of two frames through the filter
.equ TX_START,     3           // block after which the TX channel starts

// -----------------------------------------------------------------------------
// registers
// -----------------------------------------------------------------------------
.equ MMIO_TDM0,    0x40004000
.equ MMIO_TDM1,    0x40005000
.equ MMIO_TDM2,    0x40006000
.equ MMIO_DMA,     0x40008000

.equ TDM_CTRL,     0x000
.equ TDM_CFG,      0x004
.equ TDM_DIV,      0x008
.equ TDM_RX_EN,    0x010
.equ TDM_TX_EN,    0x014
.equ TDM_RX_MAP0,  0x018
.equ TDM_RX_MAP1,  0x01C
.equ TDM_TX_MAP0,  0x020
.equ TDM_TX_MAP1,  0x024

// slave, FSYNC one bit early, 16 x 32-bit slots, 16 RX positions
.equ CFG_PORT0,    0x0000FBC4
// master, 16 x 32-bit slots, 16 TX positions
.equ CFG_PORT1,    0x000F0BC1
// master, FSYNC one slot wide, 16 x 32-bit slots, 8 TX positions
.equ CFG_PORT2,    0x00070BC9

// RX slot s to position 3s + 1 mod 16, TX slot s from position s + 4 mod 16
.equ RX_MAP_LO,    0x630DA741
.equ RX_MAP_HI,    0xEB852FC9
.equ TX_MAP_LO,    0xBA987654
.equ TX_MAP_HI,    0x3210FEDC

.equ CH0_CTRL,     0x100
.equ CH0_RING,     0x104
.equ CH1_CTRL,     0x120
.equ CH1_RING,     0x124
.equ CH2_CTRL,     0x140
.equ CH2_RING,     0x144

// channel 0 RX from port 0, channel 1 TX to port 1, channel 2 TX to port 2
.equ CH0_SETUP,    0x00000F00
.equ CH1_SETUP,    0x00000F14
.equ CH2_SETUP,    0x00000724
.equ CH_ENABLE,    1

// descriptor word 1: LEN, WIDTH, WRAP (29), IRQ (30), OWN (31)
.equ DESC_RX,      0xC00F0002
.equ DESC_TX,      0x800F0002
.equ DESC_ORD,     0x80070001
.equ DESC_WRAP,    0x20000000

.equ LCG_MUL,      1103515245
.equ LCG_ADD,      12345

.org 0
    li r1, handler
    mtsr evec, r1
    addi r28, r0, 0 || addi r29, r0, 0
    li r30, LCG_MUL
    li r10, 0x2545F491

// =============================================================================
// Clear every word that is read or written in part
// =============================================================================
    li r1, COEF_H
    addi r2, r0, 64
    call clear
    li r1, RX_RING
    addi r2, r0, 48
    call clear
    li r1, RX_BUF
    addi r2, r0, 80
    call clear
    li r1, NOISE
    addi r2, r0, 144
    call clear

// =============================================================================
// Ports
// =============================================================================
    li r1, MMIO_TDM0
    movar p5, r1
    call wait_serial_reset
    li r2, CFG_PORT0
    stw r2, [p5+TDM_CFG]
    li r2, 0xFFFF
    stw r2, [p5+TDM_RX_EN]
    stw r0, [p5+TDM_TX_EN]
    li r2, RX_MAP_LO
    stw r2, [p5+TDM_RX_MAP0]
    li r2, RX_MAP_HI
    stw r2, [p5+TDM_RX_MAP1]

    li r1, MMIO_TDM1
    movar p5, r1
    call wait_serial_reset
    li r2, CFG_PORT1
    stw r2, [p5+TDM_CFG]
    stw r0, [p5+TDM_DIV]
    stw r0, [p5+TDM_RX_EN]
    li r2, 0xFFFF
    stw r2, [p5+TDM_TX_EN]
    li r2, TX_MAP_LO
    stw r2, [p5+TDM_TX_MAP0]
    li r2, TX_MAP_HI
    stw r2, [p5+TDM_TX_MAP1]

    li r1, MMIO_TDM2
    movar p5, r1
    call wait_serial_reset
    li r2, CFG_PORT2
    stw r2, [p5+TDM_CFG]
    stw r0, [p5+TDM_DIV]
    stw r0, [p5+TDM_RX_EN]
    addi r2, r0, 0xFF
    stw r2, [p5+TDM_TX_EN]
    li r2, 0x76543210
    stw r2, [p5+TDM_TX_MAP0]
    stw r0, [p5+TDM_TX_MAP1]

// =============================================================================
// DMA channels and rings
// =============================================================================
    li r1, MMIO_DMA
    movar p6, r1
    li r1, MMIO_CTRL
    movar p7, r1

// ring registers and channel settings come before any descriptor
    li r2, RX_RING
    stw r2, [p6+CH0_RING]
    li r2, TX_RING
    stw r2, [p6+CH1_RING]
    li r2, ORD_RING
    stw r2, [p6+CH2_RING]
    addi r2, r0, CH0_SETUP
    stw r2, [p6+CH0_CTRL]
    addi r2, r0, CH1_SETUP
    stw r2, [p6+CH1_CTRL]
    addi r2, r0, CH2_SETUP
    stw r2, [p6+CH2_CTRL]

// buffer addresses in word 0 of every descriptor
    li r1, TX_RING
    movar p1, r1
    li r2, TX_BUF
    loop 0, 4, tx_ring_end
    stw r2, [p1] += 16 || addi r2, r2, 128
tx_ring_end:

// stale contents for the ordering case, so a read that comes too early shows
    li r1, ORD_BUF
    movar p1, r1
    li r4, 0x5A5A0000
    addi r5, r4, 1
    loop 0, 32, ord_stale_end
    std r4, [p1] += 8 || addi r4, r4, 2
    addi r5, r5, 2
ord_stale_end:

// both RX descriptors owned before the channel starts
    li r1, RX_RING
    movar p1, r1
    li r2, RX_BUF
    li r3, DESC_RX
    li r4, DESC_RX | DESC_WRAP
    stw r2, [p1]
    addi r2, r2, 128
    stw r2, [p1+16]
    stw r3, [p1+4]
    stw r4, [p1+20]
    addi r2, r0, CH0_SETUP | CH_ENABLE
    stw r2, [p6+CH0_CTRL]

// ports out of reset
    li r1, MMIO_TDM0
    movar p5, r1
    call release_port
    li r1, MMIO_TDM1
    movar p5, r1
    call release_port
    li r1, MMIO_TDM2
    movar p5, r1
    call release_port

// =============================================================================
// Coefficients and filter history
// =============================================================================
    li r1, COEF_H
    movar p1, r1
    li r1, COEF_G + 4
    movar p2, r1
    loop 0, 64, coef_end
    mul r10, r10, r30
    addi r10, r10, LCG_ADD
    srai r4, r10, 6
    stw r4, [p1] += 4 || stw r4, [p2] += 4
coef_end:

    li r1, HIST
    movar p1, r1
    loop 0, 528, hist_end
    mul r4, r10, r30
    addi r4, r4, LCG_ADD
    mul r5, r4, r30
    addi r5, r5, LCG_ADD
    std r4, [p1] += 8 || addi r10, r5, 0
hist_end:

// =============================================================================
// Ordering case on channel 2
// =============================================================================
// Each descriptor gets word 0, its samples and then word 1 with OWN, while
// two loads a bundle keep the banks busy. Word 0 and word 1 share a 64-bit
// word, so a store buffer that merged word 1 into the older entry would
// publish OWN ahead of the samples.
    li r1, NOISE
    movar p3, r1 || movar b3, r1
    li r2, NOISE_BYTES
    addi r3, r0, 8
    movar l3, r2 || movar m3, r3
    li r1, ORD_RING
    movar p1, r1
    li r13, ORD_BUF
    movar p2, r13
    li r12, DESC_ORD

// first descriptor, then the doorbell
    call ord_fill
    addi r2, r0, CH2_SETUP | CH_ENABLE
    stw r2, [p6+CH2_CTRL] || ldd r14, [p3] circ

// the other seven by OWN alone, the last one wraps
    addi r23, r0, 6
ord_next:
    call ord_fill
    addi r23, r23, -1
    bne r23, r0, ord_next
    li r12, DESC_ORD | DESC_WRAP
    call ord_fill

// =============================================================================
// Filter blocks
// =============================================================================
    addi r1, r0, -8
    addi r2, r0, HIST_BYTES
    movar m0, r1 || movar l0, r2
    addi r26, r0, 0 || addi r27, r0, 0

block:
    ldw r1, [p7+CTRL_IRQ_PEND]
    andi r1, r1, 1
    beq r1, r0, block
    addi r1, r0, 1
    stw r1, [p7+CTRL_IRQ_PEND]

// buffers and descriptors of this block
    andi r2, r26, 1 || andi r3, r26, 3
    slli r4, r2, 7 || slli r5, r3, 7
    slli r6, r2, 4 || slli r7, r3, 4
    li r8, RX_BUF
    add r8, r8, r4
    li r9, TX_BUF
    add r9, r9, r5
    movar p3, r8 || movar p4, r9
    li r8, RX_RING
    add r22, r8, r6
    li r9, TX_RING
    add r23, r9, r7

// a TX buffer is reused only after the DMA has handed it back
    movar p5, r23
    ldw r4, [p5+4]
    blt r4, r0, fail

    call fir_block

// results to the TX channel, then the RX descriptor back to the DMA
    movar p5, r23 || movar p1, r22
    andi r3, r26, 3 || addi r4, r0, 3
    seq r5, r3, r4
    slli r5, r5, 29
    li r6, DESC_TX
    or r6, r6, r5
    stw r6, [p5+4]
    andi r2, r26, 1
    slli r5, r2, 29
    li r6, DESC_RX
    or r6, r6, r5
    stw r6, [p1+4]

// the TX channel starts once four blocks are waiting
    addi r4, r0, TX_START
    bne r26, r4, block_next
    addi r2, r0, CH1_SETUP | CH_ENABLE
    stw r2, [p6+CH1_CTRL]

block_next:
    addi r26, r26, 1 || addi r27, r27, 8
    addi r4, r0, HIST_BYTES
    bne r27, r4, block_wrap
    addi r27, r0, 0
block_wrap:
    addi r4, r0, BLOCKS
    bne r26, r4, block

    li r25, park
    trap TEST_PASS
park:
    j park
fail:
    trap TEST_FAIL

// =============================================================================
// Two outputs of every channel from one block
// =============================================================================
// p3 RX buffer, p4 TX buffer, r27 byte offset of the newest sample pair.
// Pair i of the history is (x[n-2i], x[n-2i+1]); y[n] takes h[2i] and
// h[2i-1] from it, y[n+1] takes h[2i+1] and h[2i]. G pairs hold
// (h[2i-1], h[2i]) and H pairs (h[2i], h[2i+1]). Loads run one pass ahead.
fir_block:
    li r20, HIST
    add r21, r20, r27
    addi r18, r0, HIST_BYTES
    li r28, COEF_G
    li r29, COEF_H
    loop 1, 16, chan_end
    movar b0, r20 || movar p0, r21
    movar p1, r28 || movar p2, r29
    ldw r7, [p3+64] || ldw r6, [p3] += 4
    std r6, [p0]
    aclr a0 || aclr a1 || ldd r2, [p0] circ || ldd r12, [p2] += 8
    ldd r10, [p1] += 8 || ldd r16, [p2] += 8
    ldd r4, [p0] circ
    loop 0, 17, tap_end
    mac.frac a0, r12, r2 || mac.frac a1, r13, r2 || ldd r12, [p2] += 8 || ldd r14, [p1] += 8
    mac.frac a0, r10, r3 || mac.frac a1, r11, r3 || ldd r2, [p0] circ
    mac.frac a0, r16, r4 || mac.frac a1, r17, r4 || ldd r10, [p1] += 8 || ldd r16, [p2] += 8
    mac.frac a0, r14, r5 || mac.frac a1, r15, r5 || ldd r4, [p0] circ
tap_end:
    aext.rnd.sat r8, a0, 32 || aext.rnd.sat r9, a1, 32
    stw r9, [p4+64] || stw r8, [p4] += 4
    add r20, r20, r18 || add r21, r21, r18
chan_end:
    jr r31

// =============================================================================
// One ordering descriptor: p1 descriptor, p2 buffer, r13 buffer address,
// r12 word 1, r10 sample seed
// =============================================================================
ord_fill:
    mul r4, r10, r30 || ldd r14, [p3] circ || ldd r16, [p3+64]
    addi r4, r4, LCG_ADD || ldd r14, [p3] circ || ldd r16, [p3+64]
    mul r5, r4, r30 || ldd r14, [p3] circ || ldd r16, [p3+64]
    addi r5, r5, LCG_ADD || ldd r14, [p3] circ || ldd r16, [p3+64]
    mul r6, r5, r30 || ldd r14, [p3] circ || ldd r16, [p3+64]
    addi r6, r6, LCG_ADD || ldd r14, [p3] circ || ldd r16, [p3+64]
    mul r7, r6, r30 || ldd r14, [p3] circ || ldd r16, [p3+64]
    addi r7, r7, LCG_ADD || ldd r14, [p3] circ || ldd r16, [p3+64]
    mul r8, r7, r30 || ldd r14, [p3] circ || ldd r16, [p3+64]
    addi r8, r8, LCG_ADD || ldd r14, [p3] circ || ldd r16, [p3+64]
    mul r9, r8, r30 || ldd r14, [p3] circ || ldd r16, [p3+64]
    addi r9, r9, LCG_ADD || ldd r14, [p3] circ || ldd r16, [p3+64]
    mul r18, r9, r30 || ldd r14, [p3] circ || ldd r16, [p3+64]
    addi r18, r18, LCG_ADD || ldd r14, [p3] circ || ldd r16, [p3+64]
    mul r19, r18, r30 || ldd r14, [p3] circ || ldd r16, [p3+64]
    addi r10, r19, LCG_ADD || ldd r14, [p3] circ || ldd r16, [p3+64]
    addi r19, r10, 0 || ldd r14, [p3] circ || ldd r16, [p3+64]
    stw r13, [p1] || ldd r14, [p3] circ
    std r4, [p2] || ldd r14, [p3] circ
    std r6, [p2+8] || ldd r16, [p3] circ
    std r8, [p2+16] || ldd r14, [p3] circ
    std r18, [p2+24] || ldd r16, [p3] circ
    stw r12, [p1+4] || ldd r14, [p3] circ
    aaddi p1, 16 || aaddi p2, 32
    addi r13, r13, 32 || ldd r14, [p3] circ || ldd r16, [p3+64]
    jr r31

// =============================================================================
// Port helpers, p5 is the port window
// =============================================================================
wait_serial_reset:
    ldw r1, [p5+TDM_CTRL]
    andi r1, r1, 4
    beq r1, r0, wait_serial_reset
    jr r31

release_port:
    stw r0, [p5+TDM_CTRL]
release_wait:
    ldw r1, [p5+TDM_CTRL]
    andi r1, r1, 2
    bne r1, r0, release_wait
    jr r31

// r2 lines of 16 bytes from r1, with r28 and r29 zero
clear:
    movar p1, r1
    loop 0, r2, clear_end
    std r28, [p1+8] || std r28, [p1] += 16
clear_end:
    jr r31

.include "rdn_handler.inc"
