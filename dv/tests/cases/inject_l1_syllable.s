// =============================================================================
// inject_l1_syllable.s : two flips in one L1 syllable, repaired from L2
// =============================================================================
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
    addi r3, r0, 0

// first pass fills the line into L1
    call body

// two flips in syllable 2 of the first packet: the bundle is refetched from
// L2 and runs as written, with one correctable event and no exception
    li r4, MARK + INJ_L1_SYLLABLE2 + 0x300
    li r5, body
    stw r4, [p3] || stw r5, [p3+4]
    call gap
    call body
    call inject_settle
    bne r24, r0, fail
    addi r5, r0, 30
    bne r3, r5, fail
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

// one line, two packets
.org 0x1000
body:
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
