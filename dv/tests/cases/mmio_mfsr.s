// =============================================================================
// mmio_mfsr.s : register-space load and MFSR in one bundle
// =============================================================================
.include "rdn_test.inc"

.org 0
    li r1, handler
    mtsr evec, r1
    li r1, MMIO_CTRL
    movar p3, r1

// both results land at commit, into different registers
    ldw r2, [p3+CTRL_ID] || mfsr r3, id
    ldw r4, [p3+CTRL_BOOT_ADDR] || mfsr r5, bundles
    mfsr r6, macs || ldw r7, [p3+CTRL_ID] || addi r8, r0, 1
    add r9, r2, r3

    trap TEST_PASS

.include "rdn_handler.inc"
