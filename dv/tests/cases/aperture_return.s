// =============================================================================
// aperture_return.s : return at the last line of code, wrong-path bus error
// =============================================================================
// plusargs: +axi_error=5040 +axi_error_count=2 +axi_error_flushed=2
.include "rdn_test.inc"

// Line 0x5040 is past the end of the code and answers SLVERR twice. The
// demand of line 0x5000 prefetches it, which takes the first answer. The
// return of edge ends line 0x5000, so fetch runs on into line 0x5040 before
// the return is resolved, and that demand, joined to the prefetch or after
// it, takes the second. No bundle takes either, so the run must log no
// event and take no exception.
.org 0
    li r1, handler
    mtsr evec, r1
    addi r3, r0, 0
    addi r7, r0, 0
again:
    call edge
    addi r7, r7, 1
    addi r6, r0, 3
    bne r7, r6, again
    addi r6, r0, 45
    bne r3, r6, fail
    bne r24, r0, fail
    trap TEST_PASS
fail:
    trap TEST_FAIL

handler:
    addi r24, r24, 1
    trap TEST_FAIL

.org 0x5000
edge:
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
