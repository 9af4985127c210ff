// =============================================================================
// fetch_error.s : bus error on an instruction fill, retried by the handler
// =============================================================================
// plusargs: +axi_error=4040 +axi_error_count=2
.include "rdn_test.inc"

.org 0
    li r1, retry
    mtsr evec, r1
    // Without next-line prefetch every fill of the far line is a demand
    // fill, so each SLVERR reaches a bundle.
    li r1, MMIO_CACHE
    movar p0, r1
    stw r0, [p0]
    addi r2, r0, 5
    call far
    addi r4, r3, 1
    addi r5, r0, 3
    bne r20, r5, fail
    addi r5, r0, 2
    bne r24, r5, fail
    trap TEST_PASS
fail:
    trap TEST_FAIL

// Retries the faulting bundle; the testbench answers two fills with SLVERR.
retry:
    mfsr r20, cause
    mfsr r21, epc
    addi r24, r24, 1
    reti

.org 0x4000
far:
    addi r3, r2, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    jr r31
