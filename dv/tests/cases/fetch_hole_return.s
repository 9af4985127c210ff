// =============================================================================
// fetch_hole_return.s : return at the last line of a code aperture
// =============================================================================
// plusargs: +axi_hole=5000 +axi_hole_lines=4 +axi_hole_reads_min=2
.include "rdn_test.inc"

// Code ends at 0x4FFF and the lines from 0x5000 answer DECERR. Fetch runs
// on past the return into the first of them, but no bundle takes that
// packet, so the run must log nothing and raise neither fault pin. The
// demand fill of 0x4FC0 arms a prefetch of 0x5000 and the sequential miss
// reads it again, hence two reads at least. Any exception ends the test.
.org 0
    li r1, handler
    mtsr evec, r1
    addi r25, r0, 0 || addi r24, r0, 0
    call edge
    addi r5, r0, 7
    bne r3, r5, fail
    bne r24, r0, fail

// time for a late event to reach the error window
    addi r5, r0, 0
    loop 0, 200, settle_end
    addi r5, r5, 1
settle_end:
    trap TEST_PASS
fail:
    trap TEST_FAIL

// The return is the last word of the line and its address waits for the
// divide, so fetch has long passed the end of the line when the return
// redirects it. The return is in no BTB entry and is predicted not taken.
.org 0x4FE4
edge:
    addi r6, r0, 100
    addi r7, r0, 3
    div r8, r6, r7
    addi r3, r0, 7
    sub r9, r8, r8
    add r31, r31, r9
    jr r31

.include "rdn_handler.inc"
