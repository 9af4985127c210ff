// =============================================================================
// divide.s : divide, remainder and square root with corners and hazards
// =============================================================================
.include "rdn_test.inc"

.org 0
    li r1, handler
    mtsr evec, r1

    li r1, 0x80000000
    addi r2, r0, -1 || addi r3, r0, 7
    addi r4, r0, -7 || addi r5, r0, 2
    li r6, 0x7FFFFFFF
    li r7, 0xFFFFFFFF

// signed and unsigned, every sign combination
    div r8, r3, r5
    div r9, r4, r5
    div r10, r3, r4
    div r11, r4, r4
    rem r12, r3, r5
    rem r13, r4, r5
    rem r14, r3, r4
    divu r15, r7, r5
    remu r16, r7, r3
    divu r17, r3, r7

// zero divisor and the most negative dividend
    div r8, r3, r0
    divu r9, r3, r0
    rem r10, r4, r0
    remu r11, r7, r0
    div r12, r1, r2
    rem r13, r1, r2
    divu r14, r1, r2
    div r15, r1, r5
    rem r16, r1, r3

// square root
    sqrt r8, r0
    addi r17, r0, 1
    sqrt r9, r17
    sqrt r10, r5
    sqrt r11, r7
    sqrt r12, r1
    sqrt r13, r6

// result used at once, and a younger independent chain meanwhile
    li r18, 1000000
    addi r19, r0, 37
    div r20, r18, r19
    add r21, r20, r20
    div r22, r18, r19
    addi r23, r0, 1 || addi r24, r0, 2
    add r23, r23, r24
    add r23, r23, r24
    add r25, r22, r23

// a long run of independent bundles while a divide is in flight
    div r26, r18, r19
    addi r1, r1, 1
    addi r2, r2, 2
    addi r3, r3, 3
    addi r4, r4, 4
    addi r5, r5, 5
    addi r6, r6, 6
    addi r7, r7, 7
    addi r8, r8, 8
    addi r1, r1, 9
    addi r2, r2, 10
    addi r3, r3, 11
    addi r4, r4, 12
    addi r5, r5, 13
    addi r6, r6, 14
    addi r7, r7, 15
    addi r8, r8, 16
    addi r1, r1, 17
    addi r2, r2, 18
    addi r3, r3, 19
    addi r4, r4, 20
    addi r5, r5, 21
    addi r6, r6, 22
    addi r7, r7, 23
    addi r8, r8, 24
    add r27, r26, r1

// back-to-back divides, the second overwriting the first one's source
    div r26, r18, r19
    remu r18, r26, r19
    sqrt r27, r18
    mul r28, r27, r27

// divide committed just before an exception: it still writes back
    li r25, after_trap
    div r29, r18, r19
    trap 0x123
after_trap:
    add r30, r29, r0

    trap TEST_PASS

.include "rdn_handler.inc"
