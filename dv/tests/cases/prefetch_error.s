// =============================================================================
// prefetch_error.s : bus error on a next-line prefetch, seen by no bundle
// =============================================================================
// plusargs: +axi_error=6040 +axi_error_count=1 +axi_error_prefetched=1 +line_reads=6040 +line_reads_min=2
.include "rdn_test.inc"

// The demand fill of line 0x6000 arms the prefetch of line 0x6040, which
// goes out before L1 can ask for that line, so the single SLVERR answer is
// the prefetch's. It must be dropped without an event, and the line read
// again when a bundle needs it. Any exception ends the test.
.org 0
    li r1, handler
    mtsr evec, r1
    call near

// time for the prefetch to finish
    addi r5, r0, 0
    loop 0, 100, wait_end
    addi r5, r5, 1
wait_end:

    call next
    addi r6, r0, 100
    bne r5, r6, fail
    addi r6, r0, 5
    bne r3, r6, fail
    bne r24, r0, fail
    trap TEST_PASS
fail:
    trap TEST_FAIL

.org 0x6000
near:
    addi r3, r0, 1
    jr r31

.org 0x6040
next:
    addi r3, r3, 2
    addi r3, r3, 2
    jr r31

.include "rdn_handler.inc"
