// =============================================================================
// inject_straddle.s : a loop end bundle that straddles a missing line
// =============================================================================
// plusargs: +axi_error=2400 +axi_error_count=2 +axi_error_either
.include "rdn_test.inc"
.include "rdn_inject.inc"

.org 0
    li r1, inject_handler
    mtsr evec, r1
    li r1, MAILBOX
    movar p3, r1
    // the mailbox is written in halves, so it needs its check bits first
    addi r4, r0, 0 || addi r5, r0, 0
    std r4, [p3]
    // Line 0x2400 answers SLVERR twice. The prefetch armed by the demand
    // of line 0x23C0 and fetches on the path flushed by the loop set-up
    // may take either answer before the loop end bundle asks for the line,
    // so that bundle takes at most one bus error.

// cold line: a bus error lands on the loop end bundle, which is retried
    call looper
    beq r24, r0, cold_done
    addi r5, r0, 1
    bne r24, r5, fail
    li r5, straddle
    bne r21, r5, fail
cold_done:
    addi r24, r0, 0

// parity error in the line's first packet and a poisoned L2 copy: the
// loop end bundle takes the machine check on the first pass
    li r4, MARK + INJ_LOCKED_PAIR
    li r5, 0x2400
    stw r4, [p3] || stw r5, [p3+4]
    call gap
    call looper
    call inject_settle
    addi r5, r0, 1
    bne r24, r5, fail
    addi r5, r0, 4
    bne r20, r5, fail

// double-bit tag error: the line goes missing and is fetched again
    li r4, MARK + INJ_L1_TAG2
    li r5, 0x2400
    stw r4, [p3] || stw r5, [p3+4]
    call gap
    call looper
    call inject_settle
    addi r5, r0, 1
    bne r24, r5, fail
    trap TEST_PASS
fail:
    trap TEST_FAIL

gap:
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    jr r31

.org 0x600
.include "rdn_inject_handler.inc"

// The body ends with a two-syllable bundle whose second syllable is the
// first word of line 0x2400.
.org 0x23B8
looper:
    addi r9, r0, 0 || addi r10, r0, 0
    loop 0, 5, looper_end
    addi r10, r10, 3 || xor r11, r11, r10
    addi r10, r10, 3 || xor r11, r11, r10
    addi r10, r10, 3 || xor r11, r11, r10
    addi r10, r10, 3 || xor r11, r11, r10
    addi r10, r10, 3 || xor r11, r11, r10
    addi r10, r10, 3 || xor r11, r11, r10
    addi r10, r10, 3 || xor r11, r11, r10
straddle:
    addi r9, r9, 1 || sub r12, r11, r9
looper_end:
    jr r31
