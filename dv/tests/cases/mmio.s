// =============================================================================
// mmio.s : register-space loads and stores from the core
// =============================================================================
.include "rdn_test.inc"

.org 0
    li r1, handler
    mtsr evec, r1
    li r26, 0x1000
    li r27, 0x100
    call clear_dmem

// cache window range registers written and read back
    li r1, MMIO_CACHE
    movar p1, r1
    li r2, 0x00012340
    li r3, 0x00012FC0
    stw r2, [p1+L2_START]
    stw r3, [p1+L2_END]
    ldw r4, [p1+L2_START]
    ldw r5, [p1+L2_END]
    ldw r6, [p1+L2_STATUS]

// a register-space access next to DMEM traffic in the same bundle
    li r1, 0x1000
    movar p2, r1
    ldw r7, [p1+L2_START] || stw r2, [p2]
    stw r3, [p1+L2_END] || ldw r8, [p2]
    stw r4, [p2+4] || ldw r9, [p1+L2_END]

// a doorbell write must not pass older stores
    std r2, [p2+8]
    std r4, [p2+16]
    stw r2, [p1+L2_START]
    ldw r10, [p2+8] || ldw r11, [p1+L2_START]

// control window reads
    li r1, MMIO_CTRL
    movar p3, r1
    ldw r12, [p3]
    ldw r13, [p3+4]

// error response from an absent window
    li r1, MMIO_ABSENT
    movar p4, r1
    li r25, e1
    ldw r14, [p4]
e1: addi r15, r0, 8
    bne r20, r15, fail

    trap TEST_PASS
fail:
    trap TEST_FAIL

.include "rdn_handler.inc"
