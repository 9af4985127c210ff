// =============================================================================
// inject_dmem.s : DMEM single and double errors under loads and partial stores
// =============================================================================
.include "rdn_test.inc"
.include "rdn_inject.inc"

.equ BLOCK, 0x10000

.org 0
    li r1, inject_handler
    mtsr evec, r1
    li r26, BLOCK
    li r27, 0x100
    call clear_dmem
    li r1, BLOCK
    movar p0, r1
    li r1, MAILBOX
    movar p3, r1
    // the mailbox is written in halves, so it needs its check bits first
    addi r4, r0, 0 || addi r5, r0, 0
    std r4, [p3]
    li r2, 0x11223344
    li r3, 0x55667788
    std r2, [p0+0x00]
    std r2, [p0+0x08]
    std r2, [p0+0x10]
    std r2, [p0+0x18]
    std r2, [p0+0x28]
    std r2, [p0+0x30]
    std r2, [p0+0x38]
    barrier

// single-bit error under a load: corrected data
    li r4, MARK + INJ_DMEM
    li r5, BLOCK + 0x00
    stw r4, [p3] || stw r5, [p3+4]
    call gap
    ldw r6, [p0+0x00] || addi r1, r0, 1
    ldw r7, [p0+0x04]
    call inject_settle

// double-bit error under a load: data machine check, word healed, retried
    li r4, MARK + INJ_DMEM2
    li r5, BLOCK + 0x08
    stw r4, [p3] || stw r5, [p3+4]
    call gap
    ldw r8, [p0+0x0C] || addi r1, r0, 2
    call inject_settle

// double-bit error under a halfword store: machine check at WB
    li r4, MARK + INJ_DMEM2
    li r5, BLOCK + 0x10
    stw r4, [p3] || stw r5, [p3+4]
    call gap
    sth r2, [p0+0x12] || addi r1, r0, 3
    ldw r9, [p0+0x10]
    call inject_settle

// single-bit error under a byte store: merged and corrected
    li r4, MARK + INJ_DMEM
    li r5, BLOCK + 0x18
    stw r4, [p3] || stw r5, [p3+4]
    call gap
    stb r3, [p0+0x19] || addi r1, r0, 4
    ldd r10, [p0+0x18]
    call inject_settle

// double-bit error met by the second load of a bundle
    li r4, MARK + INJ_DMEM2
    li r5, BLOCK + 0x28
    stw r4, [p3] || stw r5, [p3+4]
    call gap
    ldw r12, [p0+0x00] || ldw r13, [p0+0x2C] || addi r1, r0, 5
    call inject_settle

// double-bit error under a word store to the other half
    li r4, MARK + INJ_DMEM2
    li r5, BLOCK + 0x30
    stw r4, [p3] || stw r5, [p3+4]
    call gap
    stw r3, [p0+0x34] || addi r1, r0, 6
    ldd r14, [p0+0x30]
    call inject_settle

// double-bit error under a halfword store, hidden by an older 64-bit store
// to the word; option 1 tells the testbench that the event is optional
    li r4, MARK + INJ_DMEM2 + 0x100
    li r5, BLOCK + 0x20
    stw r4, [p3] || stw r5, [p3+4]
    call gap
    std r2, [p0+0x20] || addi r1, r0, 8
    sth r3, [p0+0x22]
    ldd r18, [p0+0x20]
    call inject_settle

// double-bit error under a 64-bit load
    li r4, MARK + INJ_DMEM2
    li r5, BLOCK + 0x38
    stw r4, [p3] || stw r5, [p3+4]
    call gap
    ldd r16, [p0+0x38] || addi r1, r0, 7

    call inject_settle
    addi r5, r0, 5
    bne r24, r5, fail
    trap TEST_PASS
fail:
    trap TEST_FAIL

// sixteen bundles between a mark and the access it prepares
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
.include "rdn_handler.inc"
