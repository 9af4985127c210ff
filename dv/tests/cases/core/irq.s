# =============================================================================
# irq.s : interrupts at swept positions, WAIT, EI and DI
# =============================================================================
# The handler clears the request, counts it and re-arms it one cycle later
# each time, so the 40 interrupts land on every position of the loop body.
# Registers r20 to r27 and p7 belong to the handler.
    .include "common.inc"
    .text
    .org 0
start:
    li r1, handler
    mtsr evec, r1
    li r1, TB_DONE
    movar p7, r1
    li r1, TB_SCRATCH
    movar p5, r1
    li r1, 0x3000
    movar p0, r1
    li r1, 0x5000
    movar p6, r1
    addi r1, r0, 0x77
    stw r1, [p5+0]
    addi r1, r0, 0
    addi r2, r0, 1
    addi r8, r0, 0
    addi r9, r0, 0
    addi r26, r0, 1
    addi r27, r0, 0
    ei
    stw r26, [p7+4]

    # sum of x + x * x for x = 1 to 200, with stores read back and a
    # register-space load in every pass
    addi r4, r0, 200
    loop 0, r4, body_end
    add r1, r1, r2 || mac a0, r2, r2
    mul r5, r2, r2
    add r1, r1, r5
    stw r1, [p0] += 4
    ldw r6, [p0-4] || ldw r12, [p5+0]
    sub r7, r6, r1 || xori r13, r12, 0x77
    or r8, r8, r7 || beq r0, r0, skip
    addi r9, r9, 1
skip:
    or r8, r8, r13
    addi r2, r2, 1
body_end:

    # WAIT commits first, so the interrupt is taken on the next bundle
    addi r26, r0, 20
    stw r26, [p7+4]
    wait
after_wait:
    addi r10, r0, 1

    # with IE clear no interrupt is taken, and WAIT still wakes
    di
    mfsr r11, status
    addi r26, r0, 5
    stw r26, [p7+4]
    wait
    stw r0, [p7+8]
    nop
    nop
    stw r0, [p7+0]
halt:
    j halt

handler:
    mfsr r20, cause
    mfsr r24, epc
    stw r0, [p7+8]
    addi r27, r27, 1
    addi r26, r26, 1
    slti r23, r27, 40
    beq r23, r0, h_done
    stw r26, [p7+4]
h_done:
    stw r27, [p6+0] || reti

# expect r1 = 0x294D70
# expect a0 = 0x28FEEC
# expect r8 = 0
# expect r9 = 0
# expect r20 = 16
# expect r27 = 41
# expect r24 = after_wait
# expect r10 = 1
# expect r11 = 2
# expect p0 = 0x3320
# expect mem 0x5000 = 41
