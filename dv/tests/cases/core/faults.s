# =============================================================================
# faults.s : data, register-space and fetch exceptions
# =============================================================================
# The handler logs CAUSE, EPC and BADADDR at 0x1000 + 16 x n and returns to
# r29. Bundles between a fault and its return label must not commit.
# inject uncorr 0x3010
# inject poison pline
# inject buserr bline
    .include "common.inc"
    .text
    .org 0
start:
    li r1, handler
    mtsr evec, r1
    li r1, 0x1000
    movar p6, r1
    li r1, 0x3000
    movar p0, r1
    li r1, 0x40000
    movar p2, r1
    li r1, TB_ERR
    movar p3, r1
    li r1, TB_SCRATCH
    movar p7, r1
    addi r1, r0, 1

    # EX1: alignment and address range
    li r29, n1
f1: ldw r2, [p0+2]
n1: li r29, n2
f2: ldd r2, [p0+4]
n2: li r29, n3
f3: sth r1, [p0+1]
n3: li r29, n4
f4: ldw r2, [p2+0]
n4: li r29, n5
f5: ldh r2, [p7+0]
n5: li r29, n6
f6: ldw r2, [p7+0] || ldw r3, [p7+4]
n6: li r29, n7
f7: ldw r2, [p2+0] || ldw r3, [p0+2]
n7: li r29, n8

    # EX3: uncorrectable data
f8: ldw r2, [p0+16]
n8: li r29, n9

    # WB: register-space error response
f9: ldw r2, [p3+0]
n9: li r29, n10
f10: stw r1, [p3+0]
n10: li r29, n11

    # a store in a faulting bundle is dropped
f11: stw r1, [p0+0x20] || ldw r2, [p0+2]
n11: li r29, n12

    # older bundles commit and younger ones do not
    addi r8, r0, 8
f12: ldw r2, [p0+2]
    addi r9, r0, 9
    addi r9, r9, 9
n12: li r29, n13

    # fault right behind a taken branch
    beq r0, r0, f13
    addi r9, r0, 1
f13: ldw r2, [p0+2]
n13: li r29, n15

    # fault inside a loop body on every pass
    addi r14, r0, 0
    loop 0, 3, l15_end
f15: ldw r2, [p0+2]
n15: addi r14, r14, 1
l15_end:

    # fetch faults
    li r29, n16
    j pline
n16: li r29, n17
    j bline
n17: addi r7, r0, 7
    li r30, TB_DONE
    movar p7, r30
    stw r0, [p7+0]
halt:
    j halt

handler:
    mfsr r10, cause
    mfsr r11, epc
    mfsr r12, badaddr
    stw r10, [p6] += 4
    stw r11, [p6] += 4
    stw r12, [p6] += 4
    stw r0, [p6] += 4
    addi r28, r28, 1
    jr r29

    .org 0x800
pline:
    addi r9, r0, 2
    .org 0x840
bline:
    addi r9, r0, 3

    .data
    .org 0x3000
    .word 0x01010101, 0x02020202, 0x03030303, 0x04040404
    .word 0x05050505, 0x06060606

# expect exc misalign at f1
# expect exc misalign at f2
# expect exc misalign at f3
# expect exc access at f4
# expect exc access at f5
# expect exc access at f6
# expect exc misalign at f7
# expect exc data_mc at f8
# expect exc mmio at f9
# expect exc mmio at f10
# expect exc misalign at f11
# expect exc misalign at f12
# expect exc misalign at f13
# expect exc misalign at f15
# expect exc misalign at f15
# expect exc misalign at f15
# expect exc fetch_mc at pline
# expect exc fetch_bus at bline
# expect r28 = 18
# expect r14 = 3
# expect r8 = 8
# expect r9 = 0
# expect r7 = 7
# expect r2 = 0
# expect r3 = 0
# expect mem 0x3020 = 0
# expect mem 0x1008 = 0x3002
# expect mem 0x1018 = 0x3004
# expect mem 0x1028 = 0x3001
# expect mem 0x1038 = 0x40000
# expect mem 0x1048 = 0x40000F14
# expect mem 0x1068 = 0x3002
# expect mem 0x1078 = 0x3010
# expect mem 0x1088 = 0x40000F10
# expect mem 0x1098 = 0x40000F10
# expect mem 0x1100 = 4
# expect mem 0x1104 = pline
# expect mem 0x1108 = pline
# expect mem 0x1110 = 3
# expect mem 0x1118 = bline
