// =============================================================================
// alu.s : every ALU and immediate operation on corner operands
// =============================================================================
.include "rdn_test.inc"

.org 0
    li r1, handler
    mtsr evec, r1

// operands
    li r1, 0x7FFFFFFF
    li r2, 0x80000000
    addi r3, r0, -1 || addi r4, r0, 1
    li r5, 0x12345678
    addi r6, r0, 31 || addi r7, r0, 32

// add and subtract, plain and saturating, both slots
    add r8, r1, r4 || adds r9, r1, r4
    sub r10, r2, r4 || subs r11, r2, r4
    adds r12, r2, r3 || subs r13, r1, r3
    add r14, r5, r5 || sub r15, r0, r5

// logic
    and r8, r5, r3 || or r9, r5, r0
    xor r10, r5, r3 || andn r11, r5, r5
    andn r12, r3, r5 || xor r13, r2, r1

// shifts by register, amount from rb[4:0]
    sll r8, r5, r6 || srl r9, r5, r6
    sra r10, r2, r6 || sra r11, r5, r7
    sll r12, r5, r7 || slls r13, r5, r4
    slls r14, r3, r6 || slls r15, r2, r4

// shifts by immediate
    slli r8, r5, 4 || srli r9, r2, 1
    srai r10, r2, 1 || sllsi r11, r5, 3
    sllsi r12, r2, 0 || srai r13, r5, 0

// minimum and maximum
    min r8, r2, r1 || max r9, r2, r1
    minu r10, r2, r1 || maxu r11, r2, r1
    min r12, r3, r0 || maxu r13, r3, r0

// abs, negate, count leading sign bits
    abs r8, r2 || abs r9, r3
    negs r10, r2 || negs r11, r1
    cls r12, r0 || cls r13, r3
    cls r14, r5 || cls r15, r2

// set on compare
    slt r8, r2, r1 || sltu r9, r2, r1
    seq r10, r5, r5 || sne r11, r5, r5
    slt r12, r1, r1 || sltu r13, r0, r3

// immediates
    addi r8, r1, 1 || addi r9, r0, -32768
    andi r10, r3, 0x8001 || ori r11, r2, 0xFFFF
    xori r12, r5, 0xFFFF || lui r13, 0x8000
    slti r14, r2, 0 || sltiu r15, r4, -1
    slti r16, r4, 1 || sltiu r17, r3, 5

// dependent chain through both slots
    add r8, r4, r4
    add r9, r8, r8 || sub r10, r8, r4
    add r11, r9, r10 || xor r12, r9, r10
    sub r13, r11, r12
    addi r14, r13, 100
    slli r15, r14, 2
    add r16, r15, r14 || and r17, r15, r14

// r0 ignores writes, also as a pair partner
    addi r0, r0, 123 || add r18, r0, r0
    seq r19, r18, r0

    trap TEST_PASS

.include "rdn_handler.inc"
