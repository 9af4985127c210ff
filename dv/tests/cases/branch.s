// =============================================================================
// branch.s : conditional branches, jumps, calls and predictor training
// =============================================================================
.include "rdn_test.inc"

.org 0
    li r1, handler
    mtsr evec, r1

    addi r1, r0, -1 || addi r2, r0, 1

// every condition, taken and not taken
    beq r1, r1, t1
    addi r10, r10, 1
t1: beq r1, r2, t2
    addi r10, r10, 2
t2: bne r1, r2, t3
    addi r10, r10, 4
t3: bne r1, r1, t4
    addi r10, r10, 8
t4: blt r1, r2, t5
    addi r10, r10, 16
t5: blt r2, r1, t6
    addi r10, r10, 32
t6: bge r2, r1, t7
    addi r10, r10, 64
t7: bge r1, r2, t8
    addi r10, r10, 128
t8: bltu r2, r1, t9
    addi r10, r10, 256
t9: bltu r1, r2, t10
    addi r10, r10, 512
t10: bgeu r1, r2, t11
    addi r10, r10, 1024
t11: bgeu r2, r1, t12
    addi r10, r10, 2048
t12:

// branch in a bundle with other work, which still commits
    addi r3, r0, 5 || addi r4, r0, 6 || beq r0, r0, t13
    addi r3, r0, 99
t13: add r5, r3, r4 || std r2, [p0+256] || bne r0, r0, t13

// backward branch loop, taken 20 times then not: trains the predictor
    addi r7, r0, 20
back:
    addi r7, r7, -1 || addi r8, r8, 3
    bne r7, r0, back

// alternating direction inside a counted loop
    addi r7, r0, 16
alt:
    andi r9, r7, 1
    beq r9, r0, even
    addi r11, r11, 1
    j join
even:
    addi r12, r12, 1
join:
    addi r7, r7, -1
    bne r7, r0, alt

// jumps and calls, direct and through registers
    j forward
    addi r13, r0, 1
forward:
    call sub1
    li r14, sub2 + 2
    callr r14
    li r15, done
    jr r15
    addi r13, r0, 2

sub1:
    add r16, r31, r0 || addi r17, r17, 1
    jr r31
sub2:
    add r18, r31, r0 || addi r17, r17, 1
    call sub3
    jr r18
sub3:
    addi r17, r17, 1
    jr r31

// call to the next bundle, and a jump to itself broken by the count
done:
    call next
next:
    add r19, r31, r0
    addi r20, r0, 3
self:
    addi r20, r20, -1
    bne r20, r0, self

    trap TEST_PASS

.include "rdn_handler.inc"
