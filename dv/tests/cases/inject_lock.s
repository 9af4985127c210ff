// =============================================================================
// inject_lock.s : parity error on a locked L1 line whose L2 copy is poisoned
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

// preload and lock the line in L1, pinned in L2
    li r1, MMIO_CACHE
    movar p4, r1
    li r2, locked
    li r3, locked + 0x3F
    stw r2, [p4+L2_START]
    stw r3, [p4+L2_END]
    addi r2, r0, L2_OP_LOCK_L1
    stw r2, [p4+L2_CMD]
lock_wait:
    ldw r3, [p4+L2_STATUS]
    andi r4, r3, 1
    bne r4, r0, lock_wait
    andi r4, r3, 6
    bne r4, r0, fail
    call locked

// parity error in the second packet, double-bit error in the L2 copy: the
// first bundle of that packet takes the instruction machine check
    li r4, MARK + INJ_LOCKED_PAIR
    li r5, locked + 0x20
    stw r4, [p3] || stw r5, [p3+4]
    call gap
    call locked
    call inject_settle
    addi r5, r0, 1
    bne r24, r5, fail
    li r5, locked + 0x20
    bne r21, r5, fail

// two other lines of the same L1 set, twice each; only the unlocked way
// may take them
    call other_a
    call other_b
    call other_a
    call other_b
    li r4, MARK + INJ_LOCK_CHECK
    li r5, locked
    stw r4, [p3] || stw r5, [p3+4]
    call locked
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
locked:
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
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    jr r31

.org 0x3000
other_a:
    addi r6, r6, 1
    jr r31

.org 0x5000
other_b:
    addi r7, r7, 1
    jr r31
