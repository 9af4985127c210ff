# =============================================================================
# mmio.s : doorbells behind stores, register-space loads and BARRIER
# =============================================================================
# Each pass stores four words at A and rings the doorbell with A; the
# testbench checks that memory holds (A + 4 x i) ^ 0x5A5A0000 when the ring
# arrives. Loads keep both DMEM ports busy meanwhile.
    .include "common.inc"
    .text
    .org 0
start:
    li r1, TB_DONE
    movar p7, r1
    li r1, TB_SCRATCH
    movar p5, r1
    li r1, 0x2000
    movar p2, r1
    li r1, 0x1000
    movar p0, r1
    li r20, 0x5A5A0000
    li r1, 0x4000
    movar p1, r1
    addi r5, r0, 0

    loop 0, 16, bell_end
    xor r2, r1, r20 || addi r3, r1, 4 || ldw r10, [p2+0]
    xor r3, r3, r20 || addi r4, r1, 8 || ldw r11, [p2+8]
    xor r4, r4, r20 || addi r6, r1, 12 || ldw r12, [p2] += 16
    xor r6, r6, r20 || stw r2, [p1] += 4 || ldw r13, [p2+4]
    stw r3, [p1] += 4 || ldw r15, [p2+12]
    stw r4, [p1] += 8 || stw r6, [p1+4]
    stw r1, [p7+0xC]
    addi r1, r1, 16 || add r5, r5, r10
bell_end:

    # register-space load consumed at once, then stored
    addi r7, r0, 0x5C
    stw r7, [p5+0]
    ldw r14, [p5+0]
    addi r16, r14, 1
    stw r16, [p0+0] || ldw r17, [p5+0]
    stw r17, [p0+4]

    # BARRIER waits for the store buffer
    stw r7, [p0+8]
    barrier
    addi r18, r0, 18
    stw r0, [p7+0]
halt:
    j halt

    .data
    .org 0x2000
    .word 3, 0, 0, 0

# expect r5 = 3
# expect r14 = 0x5C
# expect r16 = 0x5D
# expect r18 = 18
# expect mem 0x1000 = 0x5D
# expect mem 0x1004 = 0x5C
# expect mem 0x1008 = 0x5C
# expect p1 = 0x4100
# expect mem 0x40F0 = 0x5A5A40F0
# expect mem 0x40FC = 0x5A5A40FC
