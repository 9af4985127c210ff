// =============================================================================
// inject_tags.s : tag and line state errors of both caches
// =============================================================================
.include "rdn_test.inc"
.include "rdn_inject.inc"

.equ TARGET, 0x3000

.org 0
    li r1, inject_handler
    mtsr evec, r1
    li r1, MAILBOX
    movar p3, r1
    // the mailbox is written in halves, so it needs its check bits first
    addi r4, r0, 0 || addi r5, r0, 0
    std r4, [p3]
    // trains the branch predictor on the delay loop
    call delay

// L2 tag entry of a line held in L2 only
    call victim
    call evict
    li r4, MARK + INJ_L2_TAG
    li r5, TARGET
    stw r4, [p3] || stw r5, [p3+4]
    call delay
    call victim
    call inject_settle
    call evict
    li r4, MARK + INJ_L2_TAG2
    li r5, TARGET
    stw r4, [p3] || stw r5, [p3+4]
    call delay
    call victim
    call inject_settle
    call evict

// L2 line state word of the line's set
    li r4, MARK + INJ_L2_STATE
    li r5, TARGET
    stw r4, [p3] || stw r5, [p3+4]
    call delay
    call victim
    call inject_settle
    call evict
    li r4, MARK + INJ_L2_STATE2
    li r5, TARGET
    stw r4, [p3] || stw r5, [p3+4]
    call delay
    call victim
    call inject_settle

// L1 tag entry of the line, back in L1 after the last call
    call victim
    li r4, MARK + INJ_L1_TAG
    li r5, TARGET
    stw r4, [p3] || stw r5, [p3+4]
    call delay
    call victim
    call inject_settle
    li r4, MARK + INJ_L1_TAG2
    li r5, TARGET
    stw r4, [p3] || stw r5, [p3+4]
    call delay
    call victim
    call inject_settle

// no machine check, and the line ran as written every time
    bne r24, r0, fail
    addi r5, r0, 7
    bne r3, r5, fail
    trap TEST_PASS
fail:
    trap TEST_FAIL

// Once the predictor has seen the loop, its last pass is mispredicted, so
// fetch cannot reach the next call before the mark has committed.
delay:
    addi r9, r0, 40
delay_loop:
    addi r9, r9, -1
    bne r9, r0, delay_loop
    jr r31

// The lines at 0x5000 and 0x7000 share the target's L1 set and lie in other
// L2 sets, so two calls push the target out of both L1 ways.
evict:
    addi r8, r31, 0
    call evict_a
    call evict_b
    addi r31, r8, 0
    jr r31

.org 0x600
.include "rdn_inject_handler.inc"

.org TARGET
victim:
    addi r3, r0, 3
    addi r3, r3, 4
    jr r31

.org 0x5000
evict_a:
    addi r9, r0, 1
    jr r31

.org 0x7000
evict_b:
    addi r9, r0, 2
    jr r31
