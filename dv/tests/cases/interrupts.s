// =============================================================================
// interrupts.s : doorbell interrupts, masking, WAIT and loops
// =============================================================================
// plusargs: +host_irq_at=200
.include "rdn_test.inc"

.org 0
    li r1, irq_handler
    mtsr evec, r1
    li r1, MMIO_CTRL
    movar p6, r1
    lui r2, 0x0300
    addi r3, r0, 1
    stw r2, [p6+CTRL_IRQ_EN]
    stw r2, [p6+CTRL_IRQ_CORE]

// doorbell with interrupts enabled: taken between two later bundles
    ei
    stw r3, [p6+CTRL_CORE_BELL]
    addi r11, r0, 1
    addi r11, r11, 1
    addi r11, r11, 1
    addi r11, r11, 1
    addi r11, r11, 1
    addi r11, r11, 1
    addi r11, r11, 1
    addi r11, r11, 1

// masked: the doorbell waits until EI
    di
    stw r3, [p6+CTRL_CORE_BELL]
    addi r4, r0, 1
    addi r4, r4, 1
    ei
    addi r4, r4, 1
    addi r4, r4, 1
    addi r4, r4, 1

// WAIT with interrupts disabled falls through once the doorbell is pending
    di
    stw r3, [p6+CTRL_CORE_BELL]
    wait
    ei
    addi r5, r0, 1
    addi r5, r5, 1

// doorbell inside a zero-overhead loop
    loop 0, 8, l_end
    addi r6, r6, 1
    addi r7, r7, 2 || bne r6, r0, l_ring
l_ring:
    addi r8, r6, -3
    bne r8, r0, l_skip
    stw r3, [p6+CTRL_CORE_BELL]
l_skip:
    addi r12, r12, 1
l_end:
    addi r9, r0, 1
    addi r9, r9, 1
    addi r9, r9, 1
    addi r9, r9, 1

    addi r10, r0, 4
    bltu r23, r10, fail
    trap TEST_PASS
fail:
    trap TEST_FAIL

// Counts interrupts in r23, clears the doorbell and its pending bit.
irq_handler:
    mfsr r20, cause
    mfsr r21, epc
    addi r22, r0, 16
    bne r20, r22, fail
    stw r0, [p6+CTRL_CORE_BELL]
    stw r0, [p6+CTRL_HOST_BELL]
    stw r2, [p6+CTRL_IRQ_PEND]
    addi r23, r23, 1
    reti
