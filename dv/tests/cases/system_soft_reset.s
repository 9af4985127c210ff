// =============================================================================
// system_soft_reset.s : store stream and register writes for a soft reset
// =============================================================================
.include "rdn_test.inc"

.equ STORE_AREA,   0x6000
.equ TDM3_TIMEOUT, 0x4000700C

.org 0
    li r2, TDM3_TIMEOUT
    movar p2, r2
    addi r3, r0, 0

// four stores a pass, then a register write behind them
outer:
    li r1, STORE_AREA
    movar p1, r1
    addi r5, r0, 32
inner:
    addi r3, r3, 1
    stw r3, [p1] += 4
    stw r3, [p1] += 4
    stw r3, [p1] += 4
    stw r3, [p1] += 4
    addi r5, r5, -1
    bne r5, r0, inner
    stw r3, [p2]
    j outer
