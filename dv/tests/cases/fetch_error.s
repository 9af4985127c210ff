// =============================================================================
// fetch_error.s : bus error on an instruction fill, retried by the handler
// =============================================================================
// plusargs: +axi_error=4040 +axi_error_count=3 +axi_error_prefetched=1
.include "rdn_test.inc"

.org 0
    li r1, retry
    mtsr evec, r1
    // The demand fill of line 0x4000 arms the prefetch of line 0x4040,
    // which takes the first SLVERR and is dropped. The demand of line
    // 0x4040 then joins it or misses, and either way its own two reads
    // answer SLVERR, so two bus errors reach the bundle.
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

// Retries the faulting bundle.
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
