// =============================================================================
// reset_dmem.s : data memory reads zero after a mid-run rst_n
// =============================================================================
// plusargs: +reset_at=5000
.include "rdn_test.inc"

// The marker comes from the data image, which is written over APB at the
// first boot only, so it tells the run after rst_n from the first one.
.equ MARKER,   0x3F000
.equ AREA,     0x2000
.equ AREA_END, 0x2400

.org 0
    li r1, handler
    mtsr evec, r1
    li r1, MARKER
    movar p1, r1
    ldw r2, [p1]
    li r1, AREA
    movar p0, r1
    li r3, AREA_END

// every word of the area, read without a write, holds zero in both runs
check_zero:
    ldd r4, [p0] += 8
    or r6, r4, r5
    bne r6, r0, fail
    movra r7, p0
    bne r7, r3, check_zero
    bne r2, r0, first_run

// after rst_n: partial stores merge into the zeroed words
    li r1, AREA
    movar p0, r1
    li r8, 0xA5
    stb r8, [p0+1] || sth r8, [p0+70]
    ldd r10, [p0]
    li r12, 0xA500
    bne r10, r12, fail
    bne r11, r0, fail
    ldd r10, [p0+64]
    bne r10, r0, fail
    li r12, 0x00A50000
    bne r11, r12, fail
    trap TEST_PASS

// first run: fill the area, then keep the store buffer busy until rst_n
first_run:
    li r8, 0x5A5A0000
    li r9, 0x0F0F0F0F
fill:
    li r1, AREA
    movar p0, r1
fill_next:
    std r8, [p0] += 8 || addi r8, r8, 1
    stw r9, [p0+4] || addi r9, r9, 3
    movra r7, p0
    bne r7, r3, fill_next
    addi r13, r13, 1
    addi r14, r0, 200
    bne r13, r14, fill
    // rst_n never came
fail:
    trap TEST_FAIL

.include "rdn_handler.inc"

.data
.org MARKER
.word 0x600DF00D
