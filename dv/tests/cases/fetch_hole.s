// =============================================================================
// fetch_hole.s : a call into a line outside every code aperture
// =============================================================================
// plusargs: +axi_hole=5000 +axi_hole_taken=1
.include "rdn_test.inc"

.equ HOLE, 0x5000

// The bundle at the hole takes the instruction bus error once, the fill is
// logged once as a bus error, and the handler resumes after the call.
.org 0
    li r1, handler
    mtsr evec, r1
    addi r24, r0, 0
    li r25, back
    li r14, HOLE
    callr r14
back:
    addi r5, r0, 1
    bne r24, r5, fail
    addi r5, r0, 3
    bne r20, r5, fail
    li r5, HOLE
    bne r21, r5, fail
    bne r22, r5, fail

// time for a second event to reach the error window
    addi r5, r0, 0
    loop 0, 200, settle_end
    addi r5, r5, 1
settle_end:
    addi r5, r0, 1
    bne r24, r5, fail
    trap TEST_PASS
fail:
    trap TEST_FAIL

.include "rdn_handler.inc"
