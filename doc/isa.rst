.. ===========================================================================
.. isa.rst : Redondo-DSP instruction set specification
.. ===========================================================================

=====================================
Redondo-DSP Instruction Set
=====================================

.. sectnum::

Programming model
=================

The core is a four-slot VLIW machine. Code is a stream of 32-bit syllables
in little-endian order. A bundle is one to four consecutive syllables, and the
last syllable of a bundle has its stop bit (bit 31) set, so no NOP syllables
are stored. A bundle starts on any 4-byte boundary and may straddle fetch
packets and cache lines. Every syllable of a bundle reads its operands before
any of them writes, so a bundle behaves as if all of its syllables executed at
once. A bundle either commits as a whole or has no architectural effect.

The architectural state is listed in the table below. Every register is zero
after reset.

=====================  ======  ===============================================
State                  Width   Notes
=====================  ======  ===============================================
r0 to r31              32      r0 reads as zero, and writes to it are dropped
a0 to a7               72      accumulators, two's complement
p0 to p7               32      address registers
m0 to m7               32      modifiers
b0 to b7               32      circular buffer bases
l0 to l7               32      circular buffer lengths in bytes, 0 disables
system registers       32      see System registers
PC                     32      address of the current bundle
=====================  ======  ===============================================

Instruction addresses reach system memory through the instruction caches.
The data space holds the local data memory at ``0x0000_0000`` to
``0x0003_FFFF`` and the register space (MMIO) at ``0x4000_0000`` to
``0x4000_FFFF``. Code can't be read as data. Data is little-endian.

Bundles and slots
=================

Syllables are steered to four slots by unit class, in bundle order.

=========  ===============================  =====================
Class      Major opcodes                    Slots
=========  ===============================  =====================
ALU        ``0x00`` to ``0x0B``             0, then 1
LS         ``0x10`` to ``0x12``             2, then 3
CTRL       ``0x18`` to ``0x1E``             3
=========  ===============================  =====================

A bundle raises the illegal-bundle exception when any of these hold:

* more than two ALU syllables, more than two LS syllables or more than one
  CTRL syllable;
* two LS syllables and a CTRL syllable;
* four syllables without a stop bit (the bundle is then taken as four long);
* two syllables write the same general register other than r0, the same
  accumulator or the same address register. A 64-bit load writes both
  registers of its pair, ``CALL`` and ``CALLR`` write r31, and a post-modify
  addressing mode writes its p register.

A syllable whose major opcode, function or size code is not defined below
raises the illegal-instruction exception, and counts towards no class in the
rules above. Fields marked reserved are ignored. When two stores of one
bundle write the same bytes, the store in the higher slot is applied last.

Syllable formats
================

Every syllable has the stop bit in bit 31 and the major opcode in bits 30:26.
The other fields are given per format below.

==========  =======  =======  =====================  ===============================
Format      25:21    20:16    15:0                   Used by
==========  =======  =======  =====================  ===============================
R           rd       ra       rb in 15:11, func in   ALU, MUL, DIV, JR (ra only)
                              10:0
I           rd       ra       imm16                  ADDI, ANDI, ORI, XORI, LUI,
                                                     SLTI, SLTIU
SH          rd       ra       shamt in 15:11, func   SHIFTI
                              in 10:0
B           ra       rb       cond in 15:13, imm13   Bcc
                              in 12:0
==========  =======  =======  =====================  ===============================

The MAC format holds the accumulator in bits 25:23, ra in 20:16, rb in 15:11
and the flags in 5:0. The LS format holds rd or rs in 25:21, the address
mode in 20:19, the p register in 18:16, the size in 15:13 and a signed 13-bit
byte offset in 12:0. Function fields sit in the low bits (5:0 for ALU and MUL,
3:0 for ACC and SYS, 2:0 for DIV, 1:0 for AGU and JR).

ALU instructions
================

ALU instructions write rd one cycle after issue. Saturating forms clamp to
the signed 32-bit range. A register shift amount is rb bits 4:0.

==========  ======  =================================================================
Mnemonic    func    Operation
==========  ======  =================================================================
ADD         0x00    rd = ra + rb
SUB         0x01    rd = ra - rb
ADDS        0x02    rd = sat32(ra + rb)
SUBS        0x03    rd = sat32(ra - rb)
AND         0x04    rd = ra & rb
OR          0x05    rd = ra | rb
XOR         0x06    rd = ra ^ rb
ANDN        0x07    rd = ra & ~rb
SLL         0x08    rd = ra << sh
SRL         0x09    rd = ra >> sh, zero fill
SRA         0x0A    rd = ra >> sh, sign fill
SLLS        0x0B    rd = sat32(ra x 2^sh)
MIN         0x0C    signed minimum
MAX         0x0D    signed maximum
MINU        0x0E    unsigned minimum
MAXU        0x0F    unsigned maximum
ABS         0x10    rd = sat32(abs(ra)), so abs(0x8000_0000) is 0x7FFF_FFFF
NEGS        0x11    rd = sat32(-ra)
CLS         0x12    count of bits below the sign bit equal to it, 0 to 31
SLT         0x13    rd = (ra < rb) signed, 1 or 0
SLTU        0x14    rd = (ra < rb) unsigned
SEQ         0x15    rd = (ra == rb)
SNE         0x16    rd = (ra != rb)
==========  ======  =================================================================

The immediate forms are listed in the next table. ``SHIFTI`` takes the
function codes of SLL, SRL, SRA and SLLS and the amount in bits 15:11; any
other function code is illegal.

==========  ======  =====================================================
Mnemonic    op      Operation
==========  ======  =====================================================
ADDI        0x01    rd = ra + sext(imm16)
ANDI        0x02    rd = ra & zext(imm16)
ORI         0x03    rd = ra | zext(imm16)
XORI        0x04    rd = ra ^ zext(imm16)
LUI         0x05    rd = imm16 << 16
SHIFTI      0x06    shift of ra by shamt, as the function says
SLTI        0x07    rd = (ra < sext(imm16)) signed
SLTIU       0x08    rd = (ra < sext(imm16)) unsigned
==========  ======  =====================================================

Multiply and accumulate
=======================

Multiplies to a general register (op ``0x09``, format R) deliver their result
three cycles after issue, as section Pipeline latencies gives.

==========  ======  ====================================================
Mnemonic    func    Operation
==========  ======  ====================================================
MUL         0x00    low 32 bits of ra x rb
MULH        0x01    high 32 bits of the signed 64-bit product
MULHU       0x02    high 32 bits of the unsigned 64-bit product
MULQ        0x03    sat32((ra x rb + 2^30) >> 31), signed Q31 product
==========  ======  ====================================================

The MAC instruction (op ``0x0A``) updates accumulator ``acc`` from ra and rb
under six flags. The product p is formed first and the accumulator second.

========  =====  =============================================================
Flag      Bit    Effect
========  =====  =============================================================
SUB       0      p = -p
FRAC      1      p = p x 2 (Q31 alignment)
SET       2      acc = p instead of acc + p
DUAL      3      p = ra[15:0] x rb[15:0] + ra[31:16] x rb[31:16]
SAT       4      the new accumulator is clamped to [-2^63, 2^63 - 1]
UNS       5      operands are unsigned (both halves with DUAL)
========  =====  =============================================================

Without DUAL, p is the 64-bit product of ra and rb, extended to 72 bits. The
order is: product, FRAC, SUB, then add (or SET), then SAT. SAT clamps the
exact sum, taken before any wrap to 72 bits. Without SAT the accumulator
wraps modulo 2^72. The new value is available to the next MAC
into the same accumulator with no stall.

The accumulator instructions (op ``0x0B``) move data between accumulators
and general registers. Those that write an accumulator name it in bits 25:23
and take ra from bits 20:16. Those that write a general register take rd from
bits 25:21 and the accumulator from bits 20:18.

========  ======  ===========================================================
Mnemonic  func    Operation
========  ======  ===========================================================
ACLR      0x0     acc = 0
AEXT      0x1     rd = extract(acc, sh, rnd, sat), see below
AMOVLO    0x2     rd = acc[31:0]
AMOVHI    0x3     rd = acc[63:32]
AMOVG     0x4     rd = sext(acc[71:64])
ASETLO    0x5     acc[31:0] = ra, other bits kept
ASETHI    0x6     acc[63:32] = ra, other bits kept
ASETG     0x7     acc[71:64] = ra[7:0], other bits kept
========  ======  ===========================================================

AEXT holds the shift in bits 17:12 (0 to 63), round in bit 11 and saturate in
bit 10. The value v = acc is taken as a signed 72-bit number. With round set
and a shift above zero, 2^(sh-1) is added (modulo 2^72), which rounds halves
up. Then v is shifted right arithmetically by sh. With saturate set, rd is v
clamped to the signed 32-bit range, else rd is v[31:0].

Loads and stores
================

Loads (op ``0x10``) and stores (op ``0x11``) address memory through p
registers. The size field is given below; a store with the BU or HU code, and
the codes ``110`` and ``111``, are illegal.

=====  ========  ============================================================
Code   Name      Access
=====  ========  ============================================================
000    B         8 bits, sign-extended on load
001    BU        8 bits, zero-extended
010    H         16 bits, sign-extended on load
011    HU        16 bits, zero-extended
100    W         32 bits
101    D         64 bits into the pair rd (even) and rd + 1; an odd rd or
                 rs is illegal; the word at the lower address goes to or
                 comes from the even register
=====  ========  ============================================================

The address mode selects the effective address (EA) and the update of p.

======  ==========  ================  ========================================
Code    Mode        EA                p after
======  ==========  ================  ========================================
00      offset      p + sext(imm13)   unchanged
01      post-inc    p                 p + sext(imm13)
10      circular    p                 circ(p, m, b, l)
11      bit-rev     p                 rev32(rev32(p) + rev32(m))
======  ==========  ================  ========================================

``circ`` computes q = p + m. When l is zero the result is q. Otherwise, if m
is not negative and q >= b + l, the result is q - l; if m is negative and
q < b, the result is q + l. Comparisons are unsigned. The program must keep
b <= p < b + l and abs(m) <= l. ``rev32`` reverses the 32 bits of its operand,
so the bit-reversed update adds m with the carry running from the top bit
down; with m set to half the buffer size in bytes this steps through a
power-of-two buffer in bit-reversed order.

The EA must be a multiple of the access size, or the bundle raises the
misaligned exception. An EA outside the data memory and the register space
raises the access fault. In the register space only 32-bit accesses are
allowed; other sizes raise the access fault, and so does a second
register-space access in the same bundle. Register-space accesses are
performed when their bundle commits, with no older store pending, and a
register-space error response raises the MMIO exception. A load whose word
holds an uncorrectable error raises the data machine check. A load that
finds a correctable error returns the corrected data.

Address-register instructions (op ``0x12``) use the kind in bits 20:19
(0 p, 1 m, 2 b, 3 l) and the index in bits 18:16. They write their result
one cycle after issue.

========  ======  ===============================================
Mnemonic  func    Operation
========  ======  ===============================================
MOVAR     0       areg = GPR[25:21]
MOVRA     1       GPR[25:21] = areg
AADDI     2       areg = areg + sext(imm14), imm14 in bits 15:2
========  ======  ===============================================

Control transfer
================

All targets are relative to the PC of the bundle that holds the syllable,
except JR, CALLR and RETI. A taken control transfer replaces the next PC, and
the zero-overhead loop end rule is then not applied to that bundle.

==========  ======  ==========================================================
Mnemonic    op      Operation
==========  ======  ==========================================================
Bcc         0x18    if cond(ra, rb): PC = PC + sext(imm13) x 4; cond in
                    bits 15:13: EQ 000, NE 001, LT 010, GE 011, LTU 100,
                    GEU 101, others illegal
J           0x19    PC = PC + sext(imm26) x 4
CALL        0x1A    r31 = next PC, then as J
JR          0x1B/0  PC = ra with bits 1:0 cleared
CALLR       0x1B/1  r31 = next PC, PC = ra with bits 1:0 cleared
RETI        0x1B/2  PC = EPC with bits 1:0 cleared, STATUS.IE = STATUS.PIE
==========  ======  ==========================================================

"Next PC" is the address after the bundle (PC + 4 x its syllable count).

Zero-overhead loops
===================

Two nested loops are held in LS0, LE0, LC0 (inner) and LS1, LE1, LC1
(outer). LSn is the address of the first bundle of the body, LEn the address
just after the last bundle, and LCn the number of passes still to run,
including the current one. A loop is active while LCn is not zero.

``LOOP`` (op ``0x1C``) sets up loop n = bit 25. With bit 24 set the count is
the unsigned immediate in bits 23:12, else it is the general register in bits
16:12. Bits 11:0 give the end offset in words. The instruction sets LSn to
next PC, LEn to PC + 4 x offset and LCn to the count, then continues at LSn,
or at LEn when the count is zero. An end that does not lie beyond next PC is
an illegal instruction.

When a bundle with no taken control transfer finishes, the loop end rule is
applied to its next PC, called s:

1. if LC0 is not zero and s equals LE0, LC0 is decremented, and when it was
   above one the next PC becomes LS0;
2. unless loop 0 branched back in step 1, if LC1 is not zero and s equals
   LE1, LC1 is decremented, and when it was above one the next PC becomes
   LS1.

So when both loops end on the same bundle, the last pass of loop 0 is also a
pass of loop 1, and loop 1 branches back at once.

A LOOP bundle is a taken control transfer, so the rule is not applied to
it. The back edge costs no cycle. Loop registers can be read and written as
system registers; a write takes effect after its bundle commits, after the
rule has been applied for that bundle, and fetch restarts at the next
bundle.

System instructions
===================

System instructions (op ``0x1D``) use the function in bits 3:0.

==========  ======  ==========================================================
Mnemonic    func    Operation
==========  ======  ==========================================================
NOP         0x0     nothing
TRAP        0x1     raises the trap exception; BADADDR = imm12 (bits 15:4)
WAIT        0x2     the bundle waits until an interrupt is pending, then
                    commits
BARRIER     0x3     the bundle commits once every older store has been
                    written to memory
MFSR        0x4     rd (25:21) = SR (20:16)
MTSR        0x5     SR (20:16) = ra (15:11)
EI          0x6     STATUS.IE = 1
DI          0x7     STATUS.IE = 0
==========  ======  ==========================================================

MFSR and MTSR act when their bundle commits, so MFSR sees every older bundle
and its result lands at commit. The counters count older bundles only; an
MTSR to a counter leaves the written value, and its own bundle is not
counted. STATUS keeps bits 1:0 and CAUSE bits 4:0; their other bits read as
zero. An MTSR to ID is dropped but still appears in the commit trace.

Divide and square root
======================

Divide instructions (op ``0x1E``, format R, function in bits 2:0) write rd up
to 20 cycles after issue. Younger independent bundles go on meanwhile.

==========  ======  ========================================================
Mnemonic    func    Operation
==========  ======  ========================================================
DIV         0       signed quotient, rounded toward zero
DIVU        1       unsigned quotient
REM         2       signed remainder, with the sign of the dividend
REMU        3       unsigned remainder
SQRT        4       floor(sqrt(ra x 2^32)), the 16.16 root of unsigned ra
==========  ======  ========================================================

A zero divisor gives a quotient of ``0xFFFF_FFFF`` and a remainder equal to
the dividend. ``0x8000_0000`` divided by -1 gives ``0x8000_0000`` and a
remainder of zero.

System registers
================

The system registers are listed below. Numbers 15 to 31 are illegal.

=====  ========  ======  =====================================================
No.    Name      Access  Contents
=====  ========  ======  =====================================================
0      STATUS    RW      bit 0 IE (interrupt enable), bit 1 PIE (saved IE)
1      EPC       RW      PC of the interrupted or faulting bundle
2      CAUSE     RW      bits 4:0 cause code
3      BADADDR   RW      faulting address, or the TRAP code
4      EVEC      RW      exception and interrupt entry address
5      CYCLE     RW      core clock count while running
6      BUNDLES   RW      count of committed bundles
7      MACS      RW      count of committed MAC syllables (op 0x0A)
8-10   LS0-LC0   RW      loop 0 start, end, count
11-13  LS1-LC1   RW      loop 1 start, end, count
14     ID        RO      instance ID in bits 1:0; writes are dropped
=====  ========  ======  =====================================================

Exceptions and interrupts
=========================

Exceptions are precise. The faulting bundle has no effect, every older bundle
has committed and no younger one has. On entry STATUS.PIE takes STATUS.IE,
STATUS.IE is cleared, EPC takes the bundle's PC, CAUSE and BADADDR are
written, and execution continues at EVEC. The loop registers are unchanged.

When a bundle raises several exceptions, the one highest in this table is
taken; among equal causes the lowest slot wins.

========  ===========  =========================================  ===========
Priority  Code         Cause                                      BADADDR
========  ===========  =========================================  ===========
1         3            instruction bus error                      bundle PC
2         4            instruction machine check (poisoned)       bundle PC
3         2            illegal bundle                             bundle PC
4         1            illegal instruction                        bundle PC
5         9            trap                                       TRAP code
6         5            misaligned access                          EA
7         6            access fault                               EA
8         7            data machine check                         EA
9         8            MMIO error response                        EA
========  ===========  =========================================  ===========

Interrupts are taken between bundles. When STATUS.IE is set and the
interrupt controller requests the core, the next bundle to commit is not
executed; EPC takes its PC, CAUSE is 16 and BADADDR is unchanged. A bundle
that has waited at WAIT commits first, so its EPC is the following bundle.

Reset and start
===============

After reset and after a core soft reset, every register is zero and the core
is stopped. Setting the run bit starts fetch at the boot address held in the
control registers.

Pipeline latencies
==================

The pipeline is interlocked, so the figures below affect only timing. A
result is ready for a dependent bundle issued that many cycles later.

=====================================  =========
Producer                               Latency
=====================================  =========
ALU, AMOV, address register            1
load, MUL to a general register, AEXT  3
MAC into the same accumulator          1
MAC to AEXT or AMOV of that acc        4
MFSR, register-space load              at commit
divide and square root                 up to 20
=====================================  =========

A mispredicted branch costs four cycles; a correctly predicted taken branch
costs none when the BTB hits. A LOOP instruction costs four cycles once per
loop. After a full sweep of bit-reversed addressing the reversed carry runs
below the element size, so software reloads p before the next sweep.
