// =============================================================================
// sysregs.s : system registers, counters, EI/DI, WAIT-free paths
// =============================================================================
.include "rdn_test.inc"

.org 0
    li r1, handler
    mtsr evec, r1

// read every register
    mfsr r2, status
    mfsr r3, epc
    mfsr r4, cause
    mfsr r5, badaddr
    mfsr r6, evec
    mfsr r7, cycle
    mfsr r8, bundles
    mfsr r9, macs
    mfsr r10, ls0
    mfsr r11, le0
    mfsr r12, lc0
    mfsr r13, ls1
    mfsr r14, le1
    mfsr r15, lc1
    mfsr r16, id

// write every writable register with all ones, then read back
    addi r1, r0, -1
    mtsr status, r1
    mfsr r2, status
    mtsr epc, r1
    mfsr r3, epc
    mtsr cause, r1
    mfsr r4, cause
    mtsr badaddr, r1
    mfsr r5, badaddr
    mtsr id, r1
    mfsr r16, id
    mtsr status, r0
    mtsr ls1, r1
    mfsr r13, ls1
    mtsr le1, r1
    mfsr r14, le1
    mtsr lc1, r0
    mfsr r15, lc1
    mtsr ls0, r1
    mtsr le0, r1
    mtsr lc0, r0
    mfsr r10, ls0

// counters: BUNDLES and MACS see every older bundle, CYCLE moves on
    mtsr bundles, r0
    mtsr macs, r0
    addi r17, r0, 3
    mac a0, r17, r17 || mac a1, r17, r17
    mac a0, r17, r17 || add r18, r17, r17
    nop
    mfsr r19, bundles
    mfsr r20, macs
    mfsr r21, cycle
    mfsr r22, cycle
    sub r23, r22, r21
    li r24, 1000
    mtsr cycle, r24
    mfsr r25, cycle
    mtsr bundles, r24
    mfsr r26, bundles

// EI and DI
    ei
    mfsr r27, status
    di
    mfsr r28, status
    ei || addi r29, r0, 1
    di || addi r29, r29, 1
    mfsr r30, status

// EVEC moved: the next exception enters at the new address
    li r1, handler2
    mtsr evec, r1
    li r25, after
    trap 0x9
after:
    li r1, handler
    mtsr evec, r1
    trap TEST_PASS

handler2:
    mfsr r20, cause
    addi r21, r0, 2
    mtsr epc, r25
    reti

.include "rdn_handler.inc"
