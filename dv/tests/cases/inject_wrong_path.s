// =============================================================================
// inject_wrong_path.s : a poisoned line read only by a flushed fetch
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

// The target line goes into L1 and L2, then out of L1: the lines at 0x5000
// and 0x7000 share its L1 set and lie in other L2 sets.
    call victim
    call evict_a
    call evict_b

// Option 2 poisons the L2 copy for a flushed path: the testbench tells the
// model of no machine check and waits for the event and the refetch.
    li r4, MARK + 0x200 + INJ_L2_DATA2
    li r5, TARGET
    stw r4, [p3] || stw r5, [p3+4]
    call guard
    call inject_settle
    bne r24, r0, fail

// the line that L2 fetched again runs clean
    call victim
    bne r24, r0, fail
    addi r5, r0, 7
    bne r3, r5, fail
    trap TEST_PASS
fail:
    trap TEST_FAIL

.org 0x600
.include "rdn_inject_handler.inc"

guard_out:
    jr r31

// The branch in the last word of the line waits for the divide, so fetch
// runs on into the poisoned line, and the branch then leaves it unused. It
// is not in the BTB, so it is predicted not taken.
.org 0x2FEC
guard:
    addi r6, r0, 100
    addi r7, r0, 3
    div r8, r6, r7
    nop
    bne r8, r0, guard_out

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
