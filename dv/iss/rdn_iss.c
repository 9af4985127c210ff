/* =============================================================================
 * rdn_iss.c : Redondo-DSP instruction-set simulator
 * ============================================================================= */
#include "rdn_iss.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* =============================================================================
 * Encoding
 * ============================================================================= */
enum {
  OP_ALU    = 0x00,
  OP_ADDI   = 0x01,
  OP_ANDI   = 0x02,
  OP_ORI    = 0x03,
  OP_XORI   = 0x04,
  OP_LUI    = 0x05,
  OP_SHIFTI = 0x06,
  OP_SLTI   = 0x07,
  OP_SLTIU  = 0x08,
  OP_MUL    = 0x09,
  OP_MAC    = 0x0A,
  OP_ACC    = 0x0B,
  OP_LD     = 0x10,
  OP_ST     = 0x11,
  OP_AGU    = 0x12,
  OP_BR     = 0x18,
  OP_J      = 0x19,
  OP_CALL   = 0x1A,
  OP_JR     = 0x1B,
  OP_LOOP   = 0x1C,
  OP_SYS    = 0x1D,
  OP_DIV    = 0x1E
};

enum {
  CLASS_NONE = 0,
  CLASS_ALU,
  CLASS_LS,
  CLASS_CTRL
};

enum {
  LS_B  = 0,
  LS_BU = 1,
  LS_H  = 2,
  LS_HU = 3,
  LS_W  = 4,
  LS_D  = 5
};

#define IMEM_PAGE_BITS  16
#define IMEM_PAGES      (1u << (32 - IMEM_PAGE_BITS))
#define MAX_SYLLABLES   4
#define MMIO_ADDR_MASK  0xFFFFFu

struct rdn_iss {
  uint32_t  pc;
  uint32_t  gpr[32];
  rdn_acc_t acc[8];
  uint32_t  areg[4][8];
  uint32_t  sr[RDN_SR_COUNT];
  int       instance_id;

  uint32_t **imem;
  uint8_t   *dmem;

  rdn_mmio_fn mmio;
  void       *mmio_user;

  int      forced_cause;
  uint32_t forced_badaddr;

  /* injected faults, as the testbench placed them */
  rdn_code_fault_t code_faults[RDN_CODE_FAULTS];
  uint8_t         *dmem_poison;
};

/* =============================================================================
 * Bit helpers
 * ============================================================================= */
static uint32_t bits(uint32_t word, int high, int low) {
  return (word >> low) & ((high - low == 31) ? 0xFFFFFFFFu : ((1u << (high - low + 1)) - 1u));
}

static int32_t sext(uint32_t value, int width) {
  uint32_t sign = 1u << (width - 1);
  return (int32_t)((value ^ sign) - sign);
}

static int64_t asr64(int64_t value, int shift) {
  if (value >= 0) return value >> shift;
  return ~((~value) >> shift);
}

static uint32_t sat32(int64_t value) {
  if (value > INT32_MAX) return 0x7FFFFFFFu;
  if (value < INT32_MIN) return 0x80000000u;
  return (uint32_t)value;
}

static uint32_t rev32(uint32_t value) {
  uint32_t result = 0;
  int i;
  for (i = 0; i < 32; i++) {
    result = (result << 1) | ((value >> i) & 1u);
  }
  return result;
}

/* =============================================================================
 * 72-bit accumulator arithmetic
 * ============================================================================= */
static rdn_acc_t acc_make(uint64_t lo, uint64_t hi) {
  rdn_acc_t value;
  value.lo = lo;
  value.hi = hi & 0xFFu;
  return value;
}

static rdn_acc_t acc_from_s64(int64_t value) {
  return acc_make((uint64_t)value, value < 0 ? 0xFFu : 0u);
}

static rdn_acc_t acc_add(rdn_acc_t a, rdn_acc_t b) {
  uint64_t lo = a.lo + b.lo;
  uint64_t carry = lo < a.lo ? 1u : 0u;
  return acc_make(lo, a.hi + b.hi + carry);
}

static rdn_acc_t acc_neg(rdn_acc_t a) {
  return acc_add(acc_make(~a.lo, ~a.hi), acc_make(1u, 0u));
}

static rdn_acc_t acc_shl1(rdn_acc_t a) {
  return acc_make(a.lo << 1, (a.hi << 1) | (a.lo >> 63));
}

static int acc_negative(rdn_acc_t a) {
  return (int)((a.hi >> 7) & 1u);
}

/* true when the 72-bit value equals the sign extension of its low 64 bits */
static int acc_fits64(rdn_acc_t a) {
  return a.hi == ((a.lo >> 63) ? 0xFFu : 0u);
}

static rdn_acc_t acc_sat64(rdn_acc_t a) {
  if (acc_fits64(a)) return a;
  if (acc_negative(a)) return acc_make(0x8000000000000000ull, 0xFFu);
  return acc_make(0x7FFFFFFFFFFFFFFFull, 0u);
}

static rdn_acc_t acc_asr(rdn_acc_t a, int shift) {
  int64_t high = (int64_t)(int8_t)(uint8_t)a.hi;
  if (shift == 0) return a;
  return acc_make((a.lo >> shift) | ((uint64_t)high << (64 - shift)),
                  (uint64_t)asr64(high, shift));
}

/* =============================================================================
 * Memories
 * ============================================================================= */
rdn_iss_t *rdn_iss_new(int instance_id) {
  rdn_iss_t *iss = (rdn_iss_t *)calloc(1, sizeof(rdn_iss_t));
  if (!iss) return NULL;
  iss->imem = (uint32_t **)calloc(IMEM_PAGES, sizeof(uint32_t *));
  iss->dmem = (uint8_t *)calloc(RDN_DMEM_BYTES, 1);
  iss->dmem_poison = (uint8_t *)calloc(RDN_DMEM_BYTES / 8, 1);
  if (!iss->imem || !iss->dmem || !iss->dmem_poison) {
    rdn_iss_free(iss);
    return NULL;
  }
  iss->instance_id = instance_id & 3;
  rdn_iss_reset(iss, 0);
  return iss;
}

void rdn_iss_free(rdn_iss_t *iss) {
  uint32_t page;
  if (!iss) return;
  if (iss->imem) {
    for (page = 0; page < IMEM_PAGES; page++) free(iss->imem[page]);
    free(iss->imem);
  }
  free(iss->dmem);
  free(iss->dmem_poison);
  free(iss);
}

void rdn_iss_reset(rdn_iss_t *iss, uint32_t boot_pc) {
  memset(iss->gpr, 0, sizeof(iss->gpr));
  memset(iss->acc, 0, sizeof(iss->acc));
  memset(iss->areg, 0, sizeof(iss->areg));
  memset(iss->sr, 0, sizeof(iss->sr));
  iss->sr[RDN_SR_ID] = (uint32_t)iss->instance_id;
  iss->pc = boot_pc;
  iss->forced_cause = 0;
  iss->forced_badaddr = 0;
}

void rdn_iss_chip_reset(rdn_iss_t *iss, uint32_t boot_pc) {
  int i;
  rdn_iss_reset(iss, boot_pc);
  memset(iss->dmem, 0, RDN_DMEM_BYTES);
  memset(iss->dmem_poison, 0, RDN_DMEM_BYTES / 8);
  for (i = 0; i < RDN_CODE_FAULTS; i++) {
    if (iss->code_faults[i].cause == RDN_CAUSE_FETCH_MC) iss->code_faults[i].count = 0;
  }
}

void rdn_iss_set_mmio(rdn_iss_t *iss, rdn_mmio_fn fn, void *user) {
  iss->mmio = fn;
  iss->mmio_user = user;
}

void rdn_iss_imem_write(rdn_iss_t *iss, uint32_t addr, uint32_t word) {
  uint32_t page = addr >> IMEM_PAGE_BITS;
  if (!iss->imem[page]) {
    iss->imem[page] = (uint32_t *)calloc((1u << IMEM_PAGE_BITS) / 4, sizeof(uint32_t));
    if (!iss->imem[page]) return;
  }
  iss->imem[page][(addr & ((1u << IMEM_PAGE_BITS) - 1)) >> 2] = word;
}

uint32_t rdn_iss_imem_read(rdn_iss_t *iss, uint32_t addr) {
  uint32_t page = addr >> IMEM_PAGE_BITS;
  if (!iss->imem[page]) return 0;
  return iss->imem[page][(addr & ((1u << IMEM_PAGE_BITS) - 1)) >> 2];
}

void rdn_iss_dmem_write(rdn_iss_t *iss, uint32_t addr, uint32_t word) {
  int i;
  if (addr >= RDN_DMEM_BYTES) return;
  addr &= ~3u;
  for (i = 0; i < 4; i++) iss->dmem[addr + i] = (uint8_t)(word >> (8 * i));
}

uint32_t rdn_iss_dmem_read(rdn_iss_t *iss, uint32_t addr) {
  uint32_t word = 0;
  int i;
  if (addr >= RDN_DMEM_BYTES) return 0;
  addr &= ~3u;
  for (i = 3; i >= 0; i--) word = (word << 8) | iss->dmem[addr + i];
  return word;
}

int rdn_iss_load_hex(rdn_iss_t *iss, const char *path, int data) {
  FILE *file = fopen(path, "r");
  char line[256];
  uint32_t addr = 0;
  if (!file) return -1;
  while (fgets(line, sizeof(line), file)) {
    char *text = line;
    while (*text == ' ' || *text == '\t') text++;
    if (*text == '\0' || *text == '\n' || *text == '/' || *text == '#') continue;
    if (*text == '@') {
      addr = (uint32_t)strtoul(text + 1, NULL, 16) << 2;
      continue;
    }
    if (data) {
      rdn_iss_dmem_write(iss, addr, (uint32_t)strtoul(text, NULL, 16));
    } else {
      rdn_iss_imem_write(iss, addr, (uint32_t)strtoul(text, NULL, 16));
    }
    addr += 4;
  }
  fclose(file);
  return 0;
}

/* =============================================================================
 * Decode
 * ============================================================================= */
typedef struct {
  uint32_t word;
  int      op;
  int      klass;
  int      slot;
  int      legal;
  /* destinations for the illegal-bundle check */
  int      gpr_dest[2];
  int      gpr_dest_n;
  int      acc_dest;
  int      areg_dest; /* {kind, n} or -1 */
} syllable_t;

static int op_class(int op) {
  if (op <= 0x0B) return CLASS_ALU;
  if (op >= 0x10 && op <= 0x12) return CLASS_LS;
  if (op >= 0x18 && op <= 0x1E) return CLASS_CTRL;
  return CLASS_NONE;
}

static void add_gpr_dest(syllable_t *syl, uint32_t index) {
  if (index != 0) syl->gpr_dest[syl->gpr_dest_n++] = (int)index;
}

static int loop_end_ok(uint32_t word, uint32_t pc, uint32_t next_pc) {
  uint32_t end = pc + 4u * bits(word, 11, 0);
  return end > next_pc;
}

static void decode(syllable_t *syl, uint32_t word, uint32_t pc, uint32_t next_pc) {
  int func6 = (int)bits(word, 5, 0);
  int func4 = (int)bits(word, 3, 0);
  uint32_t rd = bits(word, 25, 21);

  memset(syl, 0, sizeof(*syl));
  syl->word = word;
  syl->op = (int)bits(word, 30, 26);
  syl->klass = op_class(syl->op);
  syl->acc_dest = -1;
  syl->areg_dest = -1;
  syl->legal = 1;

  switch (syl->op) {
    case OP_ALU:
      syl->legal = func6 <= 0x16;
      add_gpr_dest(syl, rd);
      break;
    case OP_ADDI:
    case OP_ANDI:
    case OP_ORI:
    case OP_XORI:
    case OP_LUI:
    case OP_SLTI:
    case OP_SLTIU:
      add_gpr_dest(syl, rd);
      break;
    case OP_SHIFTI:
      syl->legal = func6 >= 0x08 && func6 <= 0x0B;
      add_gpr_dest(syl, rd);
      break;
    case OP_MUL:
      syl->legal = func6 <= 0x03;
      add_gpr_dest(syl, rd);
      break;
    case OP_MAC:
      syl->acc_dest = (int)bits(word, 25, 23);
      break;
    case OP_ACC:
      syl->legal = func4 <= 0x7;
      if (func4 == 0x0 || func4 >= 0x5) {
        syl->acc_dest = (int)bits(word, 25, 23);
      } else {
        add_gpr_dest(syl, rd);
      }
      break;
    case OP_LD:
    case OP_ST: {
      int size = (int)bits(word, 15, 13);
      int mode = (int)bits(word, 20, 19);
      if (size >= 6) syl->legal = 0;
      if (syl->op == OP_ST && (size == LS_BU || size == LS_HU)) syl->legal = 0;
      if (size == LS_D && (rd & 1u)) syl->legal = 0;
      if (syl->op == OP_LD) {
        add_gpr_dest(syl, rd);
        if (size == LS_D) add_gpr_dest(syl, rd + 1);
      }
      if (mode != 0) syl->areg_dest = (RDN_AREG_P << 3) | (int)bits(word, 18, 16);
      break;
    }
    case OP_AGU: {
      int func = (int)bits(word, 1, 0);
      syl->legal = func <= 2;
      if (func == 1) {
        add_gpr_dest(syl, rd);
      } else {
        syl->areg_dest = (int)bits(word, 20, 16);
      }
      break;
    }
    case OP_BR:
      syl->legal = bits(word, 15, 13) <= 5;
      break;
    case OP_J:
      break;
    case OP_CALL:
      add_gpr_dest(syl, 31);
      break;
    case OP_JR: {
      int func = (int)bits(word, 1, 0);
      syl->legal = func <= 2;
      if (func == 1) add_gpr_dest(syl, 31);
      break;
    }
    case OP_LOOP:
      syl->legal = loop_end_ok(word, pc, next_pc);
      break;
    case OP_SYS:
      syl->legal = func4 <= 0x7;
      if (func4 == 0x4) {
        syl->legal = bits(word, 20, 16) < RDN_SR_COUNT;
        add_gpr_dest(syl, rd);
      } else if (func4 == 0x5) {
        syl->legal = bits(word, 20, 16) < RDN_SR_COUNT;
      }
      break;
    case OP_DIV:
      syl->legal = bits(word, 2, 0) <= 4;
      add_gpr_dest(syl, rd);
      break;
    default:
      syl->legal = 0;
      break;
  }

  if (!syl->legal) {
    syl->klass = CLASS_NONE;
    syl->gpr_dest_n = 0;
    syl->acc_dest = -1;
    syl->areg_dest = -1;
  }
}

/* true if the bundle breaks a slot or destination rule */
static int bundle_illegal(syllable_t *syl, int count, int nostop) {
  int alu = 0;
  int ls = 0;
  int ctrl = 0;
  int i;
  int j;
  int a;
  int b;

  for (i = 0; i < count; i++) {
    if (syl[i].klass == CLASS_ALU) syl[i].slot = alu++;
    if (syl[i].klass == CLASS_LS) syl[i].slot = 2 + ls++;
    if (syl[i].klass == CLASS_CTRL) {
      syl[i].slot = 3;
      ctrl++;
    }
  }
  if (nostop) return 1;
  if (alu > 2 || ls > 2 || ctrl > 1 || (ls == 2 && ctrl == 1)) return 1;

  for (i = 0; i < count; i++) {
    for (j = i + 1; j < count; j++) {
      for (a = 0; a < syl[i].gpr_dest_n; a++) {
        for (b = 0; b < syl[j].gpr_dest_n; b++) {
          if (syl[i].gpr_dest[a] == syl[j].gpr_dest[b]) return 1;
        }
      }
      if (syl[i].acc_dest >= 0 && syl[i].acc_dest == syl[j].acc_dest) return 1;
      if (syl[i].areg_dest >= 0 && syl[i].areg_dest == syl[j].areg_dest) return 1;
    }
  }
  return 0;
}

/* =============================================================================
 * Execution helpers
 * ============================================================================= */
static uint32_t alu_op(int func, uint32_t a, uint32_t b) {
  int32_t sa = (int32_t)a;
  int32_t sb = (int32_t)b;
  int shift = (int)(b & 31u);
  int count;
  int i;

  switch (func) {
    case 0x00: return a + b;
    case 0x01: return a - b;
    case 0x02: return sat32((int64_t)sa + sb);
    case 0x03: return sat32((int64_t)sa - sb);
    case 0x04: return a & b;
    case 0x05: return a | b;
    case 0x06: return a ^ b;
    case 0x07: return a & ~b;
    case 0x08: return a << shift;
    case 0x09: return a >> shift;
    case 0x0A: return (uint32_t)asr64(sa, shift);
    case 0x0B: return sat32((int64_t)sa * ((int64_t)1 << shift));
    case 0x0C: return sa < sb ? a : b;
    case 0x0D: return sa > sb ? a : b;
    case 0x0E: return a < b ? a : b;
    case 0x0F: return a > b ? a : b;
    case 0x10: return sat32(sa < 0 ? -(int64_t)sa : sa);
    case 0x11: return sat32(-(int64_t)sa);
    case 0x12:
      count = 0;
      for (i = 30; i >= 0; i--) {
        if (((a >> i) & 1u) != (a >> 31)) break;
        count++;
      }
      return (uint32_t)count;
    case 0x13: return sa < sb;
    case 0x14: return a < b;
    case 0x15: return a == b;
    case 0x16: return a != b;
    default: return 0;
  }
}

static uint32_t mul_op(int func, uint32_t a, uint32_t b) {
  int64_t product = (int64_t)(int32_t)a * (int64_t)(int32_t)b;
  uint64_t uproduct = (uint64_t)a * (uint64_t)b;
  switch (func) {
    case 0: return (uint32_t)uproduct;
    case 1: return (uint32_t)(uint64_t)asr64(product, 32);
    case 2: return (uint32_t)(uproduct >> 32);
    case 3: return sat32(asr64(product + ((int64_t)1 << 30), 31));
    default: return 0;
  }
}

static rdn_acc_t mac_op(uint32_t flags, rdn_acc_t acc, uint32_t a, uint32_t b) {
  rdn_acc_t product;
  int uns = (int)((flags >> 5) & 1u);

  if ((flags >> 3) & 1u) {
    if (uns) {
      uint64_t sum = (uint64_t)(a & 0xFFFFu) * (b & 0xFFFFu) + (uint64_t)(a >> 16) * (b >> 16);
      product = acc_make(sum, 0);
    } else {
      int64_t sum = (int64_t)(int16_t)(uint16_t)a * (int16_t)(uint16_t)b +
                    (int64_t)(int16_t)(uint16_t)(a >> 16) * (int16_t)(uint16_t)(b >> 16);
      product = acc_from_s64(sum);
    }
  } else if (uns) {
    product = acc_make((uint64_t)a * (uint64_t)b, 0);
  } else {
    product = acc_from_s64((int64_t)(int32_t)a * (int64_t)(int32_t)b);
  }

  if ((flags >> 1) & 1u) product = acc_shl1(product);
  if (flags & 1u) product = acc_neg(product);
  if ((flags >> 2) & 1u) {
    acc = product;
  } else {
    rdn_acc_t sum = acc_add(acc, product);
    /* SAT clamps the exact sum: a carry out of 72 bits saturates by the
       operands' common sign */
    if (((flags >> 4) & 1u) && acc_negative(acc) == acc_negative(product) &&
        acc_negative(sum) != acc_negative(acc)) {
      return acc_negative(acc) ? acc_make(0x8000000000000000ull, 0xFFu)
                               : acc_make(0x7FFFFFFFFFFFFFFFull, 0u);
    }
    acc = sum;
  }
  if ((flags >> 4) & 1u) acc = acc_sat64(acc);
  return acc;
}

static uint32_t acc_extract(rdn_acc_t acc, int shift, int round, int saturate) {
  if (round && shift > 0) {
    acc = acc_add(acc, acc_make(1ull << (shift - 1), 0));
  }
  acc = acc_asr(acc, shift);
  if (!saturate) return (uint32_t)acc.lo;
  if (!acc_fits64(acc)) return acc_negative(acc) ? 0x80000000u : 0x7FFFFFFFu;
  return sat32((int64_t)acc.lo);
}

static uint32_t isqrt64(uint64_t value) {
  uint64_t root = 0;
  uint64_t bit = 1ull << 62;
  while (bit > value) bit >>= 2;
  while (bit != 0) {
    if (value >= root + bit) {
      value -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  return (uint32_t)root;
}

static uint32_t div_op(int func, uint32_t a, uint32_t b) {
  int32_t sa = (int32_t)a;
  int32_t sb = (int32_t)b;
  switch (func) {
    case 0:
      if (b == 0) return 0xFFFFFFFFu;
      if (a == 0x80000000u && sb == -1) return 0x80000000u;
      return (uint32_t)(sa / sb);
    case 1:
      if (b == 0) return 0xFFFFFFFFu;
      return a / b;
    case 2:
      if (b == 0) return a;
      if (a == 0x80000000u && sb == -1) return 0;
      return (uint32_t)(sa % sb);
    case 3:
      if (b == 0) return a;
      return a % b;
    case 4:
      return isqrt64((uint64_t)a << 32);
    default:
      return 0;
  }
}

static int branch_taken(int cond, uint32_t a, uint32_t b) {
  switch (cond) {
    case 0: return a == b;
    case 1: return a != b;
    case 2: return (int32_t)a < (int32_t)b;
    case 3: return (int32_t)a >= (int32_t)b;
    case 4: return a < b;
    case 5: return a >= b;
    default: return 0;
  }
}

static uint32_t circular(uint32_t p, uint32_t m, uint32_t base, uint32_t length) {
  uint32_t q = p + m;
  if (length == 0) return q;
  if ((int32_t)m >= 0) {
    if (q >= base + length) return q - length;
  } else if (q < base) {
    return q + length;
  }
  return q;
}

static int access_bytes(int size) {
  switch (size) {
    case LS_B:
    case LS_BU: return 1;
    case LS_H:
    case LS_HU: return 2;
    case LS_W: return 4;
    default: return 8;
  }
}

static int in_dmem(uint32_t ea) {
  return ea < RDN_DMEM_BASE + RDN_DMEM_BYTES;
}

static int in_mmio(uint32_t ea) {
  return ea >= RDN_MMIO_BASE && ea < RDN_MMIO_BASE + RDN_MMIO_BYTES;
}

/* loop end rule on sequential next PC; returns the next PC */
static uint32_t loop_step(uint32_t *sr, uint32_t seq_pc) {
  if (sr[RDN_SR_LC0] != 0 && seq_pc == sr[RDN_SR_LE0]) {
    uint32_t count = sr[RDN_SR_LC0];
    sr[RDN_SR_LC0] = count - 1;
    if (count != 1) return sr[RDN_SR_LS0];
  }
  /* loop 1 is checked unless loop 0 branched back, so a shared end also
     counts the last pass of loop 0 as a pass of loop 1 */
  if (sr[RDN_SR_LC1] != 0 && seq_pc == sr[RDN_SR_LE1]) {
    uint32_t count = sr[RDN_SR_LC1];
    sr[RDN_SR_LC1] = count - 1;
    if (count != 1) return sr[RDN_SR_LS1];
  }
  return seq_pc;
}

static void record_gpr(rdn_commit_t *rec, uint32_t index, uint32_t data, int free_value) {
  if (index == 0 || rec->gpr_n >= RDN_REC_GPR_MAX) return;
  rec->gpr_idx[rec->gpr_n] = (int)index;
  rec->gpr_data[rec->gpr_n] = data;
  rec->gpr_free[rec->gpr_n] = free_value;
  rec->gpr_n++;
}

static void take_exception(rdn_iss_t *iss, rdn_commit_t *rec, int cause, uint32_t badaddr) {
  uint32_t status = iss->sr[RDN_SR_STATUS];
  memset(rec, 0, sizeof(*rec));
  rec->pc = iss->pc;
  rec->exc = 1;
  rec->cause = cause;
  rec->badaddr = badaddr;
  iss->sr[RDN_SR_STATUS] = (status & 1u) << 1;
  iss->sr[RDN_SR_EPC] = iss->pc;
  iss->sr[RDN_SR_CAUSE] = (uint32_t)cause;
  if (cause != RDN_CAUSE_IRQ) iss->sr[RDN_SR_BADADDR] = badaddr;
  iss->pc = iss->sr[RDN_SR_EVEC];
  rec->next_pc = iss->pc;
}

/* =============================================================================
 * One bundle
 * ============================================================================= */
typedef struct {
  int      active;
  int      store;
  int      mmio;
  int      size;
  int      reg;
  uint32_t ea;
  int      slot;
  uint32_t rdata;
} access_t;

/* the first fault region with a count left that the bundle's syllables touch */
static rdn_code_fault_t *code_fault_hit(rdn_iss_t *iss, uint32_t pc, uint32_t next_pc) {
  int i;
  for (i = 0; i < RDN_CODE_FAULTS; i++) {
    rdn_code_fault_t *fault = &iss->code_faults[i];
    if (fault->count > 0 && pc < fault->base + fault->bytes && fault->base < next_pc) return fault;
  }
  return NULL;
}

int rdn_iss_code_fault(rdn_iss_t *iss, uint32_t base, uint32_t bytes, int cause, int count) {
  int i;
  for (i = 0; i < RDN_CODE_FAULTS; i++) {
    rdn_code_fault_t *fault = &iss->code_faults[i];
    if (fault->count <= 0) {
      fault->base = base;
      fault->bytes = bytes;
      fault->cause = cause;
      fault->count = count;
      return 0;
    }
  }
  return 1;
}

int rdn_iss_code_faults_left(const rdn_iss_t *iss) {
  int i;
  int left = 0;
  for (i = 0; i < RDN_CODE_FAULTS; i++) {
    if (iss->code_faults[i].count > 0) left += iss->code_faults[i].count;
  }
  return left;
}

void rdn_iss_poison(rdn_iss_t *iss, uint32_t addr, int poisoned) {
  if (addr >= RDN_DMEM_BYTES) return;
  iss->dmem_poison[addr >> 3] = poisoned ? 1 : 0;
}

int rdn_iss_poisoned(const rdn_iss_t *iss, uint32_t addr) {
  if (addr >= RDN_DMEM_BYTES) return 0;
  return iss->dmem_poison[addr >> 3];
}

void rdn_iss_force_exception(rdn_iss_t *iss, int cause, uint32_t badaddr) {
  iss->forced_cause = cause;
  iss->forced_badaddr = badaddr;
}

int rdn_iss_interrupt(rdn_iss_t *iss, rdn_commit_t *rec) {
  int was_enabled = (int)(iss->sr[RDN_SR_STATUS] & 1u);
  take_exception(iss, rec, RDN_CAUSE_IRQ, 0);
  return was_enabled ? 0 : 1;
}

void rdn_iss_step(rdn_iss_t *iss, rdn_commit_t *rec) {
  syllable_t syl[MAX_SYLLABLES];
  access_t   access[MAX_SYLLABLES];
  uint32_t   words[MAX_SYLLABLES];
  uint32_t   pc = iss->pc;
  uint32_t   next_pc;
  uint32_t   new_pc;
  uint32_t   sr_next[RDN_SR_COUNT];
  int        count = 0;
  int        nostop = 1;
  int        taken = 0;
  int        loop_instr = 0;
  int        cause = 0;
  uint32_t   badaddr = 0;
  int        best_priority = 100;
  int        best_slot = 100;
  int        mmio_seen = 0;
  int        i;
  rdn_code_fault_t *code_fault;

  /* gather the bundle */
  while (count < MAX_SYLLABLES) {
    words[count] = rdn_iss_imem_read(iss, pc + 4u * (uint32_t)count);
    count++;
    if (words[count - 1] >> 31) {
      nostop = 0;
      break;
    }
  }
  next_pc = pc + 4u * (uint32_t)count;
  for (i = 0; i < count; i++) decode(&syl[i], words[i], pc, next_pc);

  /* ranked exceptions: (priority, slot) */
#define RAISE(prio, code, addr, slotnum)                                   \
  do {                                                                     \
    if ((prio) < best_priority || ((prio) == best_priority && (slotnum) < best_slot)) { \
      best_priority = (prio);                                              \
      best_slot = (slotnum);                                               \
      cause = (code);                                                      \
      badaddr = (addr);                                                    \
    }                                                                      \
  } while (0)

  if (iss->forced_cause == RDN_CAUSE_FETCH_BUS) RAISE(1, RDN_CAUSE_FETCH_BUS, pc, 0);
  if (iss->forced_cause == RDN_CAUSE_FETCH_MC) RAISE(2, RDN_CAUSE_FETCH_MC, pc, 0);
  code_fault = code_fault_hit(iss, pc, next_pc);
  if (code_fault) RAISE(code_fault->cause == RDN_CAUSE_FETCH_BUS ? 1 : 2, code_fault->cause, pc, 0);
  if (bundle_illegal(syl, count, nostop)) RAISE(3, RDN_CAUSE_BUNDLE, pc, 0);
  for (i = 0; i < count; i++) {
    if (!syl[i].legal) RAISE(4, RDN_CAUSE_ILLEGAL, pc, syl[i].slot);
  }

  /* trap and address checks */
  memset(access, 0, sizeof(access));
  for (i = 0; i < count; i++) {
    uint32_t word = syl[i].word;
    if (!syl[i].legal) continue;
    if (syl[i].op == OP_SYS && bits(word, 3, 0) == 0x1) {
      RAISE(5, RDN_CAUSE_TRAP, bits(word, 15, 4), syl[i].slot);
    }
    if (syl[i].op == OP_LD || syl[i].op == OP_ST) {
      int n = (int)bits(word, 18, 16);
      uint32_t p = iss->areg[RDN_AREG_P][n];
      access_t *acc = &access[i];
      acc->active = 1;
      acc->store = syl[i].op == OP_ST;
      acc->size = (int)bits(word, 15, 13);
      acc->reg = (int)bits(word, 25, 21);
      acc->slot = syl[i].slot;
      acc->ea = bits(word, 20, 19) == 0 ? p + (uint32_t)sext(bits(word, 12, 0), 13) : p;
      if (acc->ea & (uint32_t)(access_bytes(acc->size) - 1)) {
        RAISE(6, RDN_CAUSE_MISALIGN, acc->ea, acc->slot);
      } else if (in_mmio(acc->ea)) {
        acc->mmio = 1;
        if (acc->size != LS_W || mmio_seen) RAISE(7, RDN_CAUSE_ACCESS, acc->ea, acc->slot);
        mmio_seen = 1;
      } else if (!in_dmem(acc->ea)) {
        RAISE(7, RDN_CAUSE_ACCESS, acc->ea, acc->slot);
      } else if (!acc->store && iss->forced_cause == RDN_CAUSE_DATA_MC) {
        RAISE(8, RDN_CAUSE_DATA_MC, acc->ea, acc->slot);
      } else if (iss->dmem_poison[acc->ea >> 3] && (!acc->store || acc->size != LS_D)) {
        /* loads and partial stores read the word first */
        RAISE(8, RDN_CAUSE_DATA_MC, acc->ea, acc->slot);
      }
    }
  }
  if (iss->forced_cause == RDN_CAUSE_MMIO) RAISE(9, RDN_CAUSE_MMIO, iss->forced_badaddr, 0);
  iss->forced_cause = 0;

  if (cause) {
    /* a fetch fault is used up by the bundle that takes it */
    if (code_fault && cause == code_fault->cause) code_fault->count--;
    take_exception(iss, rec, cause, badaddr);
    return;
  }

  /* register-space access, at commit */
  memset(rec, 0, sizeof(*rec));
  for (i = 0; i < count; i++) {
    if (access[i].active && access[i].mmio) {
      uint32_t rdata = 0;
      uint32_t wdata = iss->gpr[access[i].reg];
      int err = 1;
      if (iss->mmio) {
        err = iss->mmio(iss->mmio_user, access[i].store, access[i].ea - RDN_MMIO_BASE, wdata, &rdata);
      }
      if (err) {
        take_exception(iss, rec, RDN_CAUSE_MMIO, access[i].ea);
        return;
      }
      access[i].rdata = rdata;
    }
  }

  /* every syllable reads the state before the bundle */
  rec->pc = pc;
  rec->syllables = count;
  memcpy(sr_next, iss->sr, sizeof(sr_next));
  new_pc = next_pc;

  {
    uint32_t  gpr_old[32];
    rdn_acc_t acc_old[8];
    uint32_t  areg_old[4][8];
    uint8_t   store_bytes[MAX_SYLLABLES][8];
    int       store_len[MAX_SYLLABLES];

    memcpy(gpr_old, iss->gpr, sizeof(gpr_old));
    memcpy(acc_old, iss->acc, sizeof(acc_old));
    memcpy(areg_old, iss->areg, sizeof(areg_old));
    memset(store_len, 0, sizeof(store_len));

    for (i = 0; i < count; i++) {
      uint32_t word = syl[i].word;
      uint32_t rd = bits(word, 25, 21);
      uint32_t a = gpr_old[bits(word, 20, 16)];
      uint32_t b = gpr_old[bits(word, 15, 11)];
      uint32_t imm16 = bits(word, 15, 0);

      switch (syl[i].op) {
        case OP_ALU:
          record_gpr(rec, rd, alu_op((int)bits(word, 5, 0), a, b), 0);
          break;
        case OP_ADDI:
          record_gpr(rec, rd, a + (uint32_t)sext(imm16, 16), 0);
          break;
        case OP_ANDI:
          record_gpr(rec, rd, a & imm16, 0);
          break;
        case OP_ORI:
          record_gpr(rec, rd, a | imm16, 0);
          break;
        case OP_XORI:
          record_gpr(rec, rd, a ^ imm16, 0);
          break;
        case OP_LUI:
          record_gpr(rec, rd, imm16 << 16, 0);
          break;
        case OP_SHIFTI:
          record_gpr(rec, rd, alu_op((int)bits(word, 5, 0), a, bits(word, 15, 11)), 0);
          break;
        case OP_SLTI:
          record_gpr(rec, rd, (int32_t)a < sext(imm16, 16), 0);
          break;
        case OP_SLTIU:
          record_gpr(rec, rd, a < (uint32_t)sext(imm16, 16), 0);
          break;
        case OP_MUL:
          record_gpr(rec, rd, mul_op((int)bits(word, 5, 0), a, b), 0);
          break;
        case OP_MAC: {
          int index = (int)bits(word, 25, 23);
          rec->acc_idx[rec->acc_n] = index;
          rec->acc_data[rec->acc_n] = mac_op(bits(word, 5, 0), acc_old[index], a, b);
          rec->acc_n++;
          rec->macs++;
          break;
        }
        case OP_ACC: {
          int func = (int)bits(word, 3, 0);
          int target = (int)bits(word, 25, 23);
          rdn_acc_t source = acc_old[bits(word, 20, 18)];
          rdn_acc_t value = acc_old[target];
          switch (func) {
            case 0x0: value = acc_make(0, 0); break;
            case 0x1:
              record_gpr(rec, rd, acc_extract(source, (int)bits(word, 17, 12), (int)bits(word, 11, 11),
                                              (int)bits(word, 10, 10)), 0);
              break;
            case 0x2: record_gpr(rec, rd, (uint32_t)source.lo, 0); break;
            case 0x3: record_gpr(rec, rd, (uint32_t)(source.lo >> 32), 0); break;
            case 0x4: record_gpr(rec, rd, (uint32_t)sext((uint32_t)source.hi, 8), 0); break;
            case 0x5: value.lo = (value.lo & 0xFFFFFFFF00000000ull) | a; break;
            case 0x6: value.lo = (value.lo & 0xFFFFFFFFull) | ((uint64_t)a << 32); break;
            case 0x7: value.hi = a & 0xFFu; break;
            default: break;
          }
          if (func == 0x0 || func >= 0x5) {
            rec->acc_idx[rec->acc_n] = target;
            rec->acc_data[rec->acc_n] = value;
            rec->acc_n++;
          }
          break;
        }
        case OP_LD:
        case OP_ST: {
          int n = (int)bits(word, 18, 16);
          int mode = (int)bits(word, 20, 19);
          uint32_t p = areg_old[RDN_AREG_P][n];
          uint32_t m = areg_old[RDN_AREG_M][n];
          uint32_t p_new = p;
          access_t *acc = &access[i];
          int bytes = access_bytes(acc->size);

          if (mode == 1) p_new = p + (uint32_t)sext(bits(word, 12, 0), 13);
          if (mode == 2) p_new = circular(p, m, areg_old[RDN_AREG_B][n], areg_old[RDN_AREG_L][n]);
          if (mode == 3) p_new = rev32(rev32(p) + rev32(m));
          if (mode != 0) {
            rec->areg_idx[rec->areg_n] = (RDN_AREG_P << 3) | n;
            rec->areg_data[rec->areg_n] = p_new;
            rec->areg_n++;
          }

          if (syl[i].op == OP_LD) {
            uint64_t value = 0;
            int k;
            if (acc->mmio) {
              value = acc->rdata;
            } else {
              for (k = bytes - 1; k >= 0; k--) value = (value << 8) | iss->dmem[acc->ea + (uint32_t)k];
            }
            switch (acc->size) {
              case LS_B: value = (uint32_t)sext((uint32_t)value, 8); break;
              case LS_H: value = (uint32_t)sext((uint32_t)value, 16); break;
              default: break;
            }
            if (acc->size == LS_D) {
              record_gpr(rec, rd, (uint32_t)value, 0);
              record_gpr(rec, rd + 1, (uint32_t)(value >> 32), 0);
            } else {
              record_gpr(rec, rd, (uint32_t)value, 0);
            }
          } else {
            uint64_t value = gpr_old[rd];
            int k;
            if (acc->size == LS_D) value |= (uint64_t)gpr_old[(rd + 1) & 31u] << 32;
            if (bytes < 8) value &= (1ull << (8 * bytes)) - 1;
            rec->st_addr[rec->st_n] = acc->ea;
            rec->st_data[rec->st_n] = value;
            rec->st_size[rec->st_n] = acc->size;
            rec->st_n++;
            if (!acc->mmio) {
              for (k = 0; k < bytes; k++) store_bytes[i][k] = (uint8_t)(value >> (8 * k));
              store_len[i] = bytes;
            }
          }
          break;
        }
        case OP_AGU: {
          int func = (int)bits(word, 1, 0);
          int kind = (int)bits(word, 20, 19);
          int n = (int)bits(word, 18, 16);
          if (func == 1) {
            record_gpr(rec, rd, areg_old[kind][n], 0);
          } else {
            uint32_t value = func == 0 ? gpr_old[rd] : areg_old[kind][n] + (uint32_t)sext(bits(word, 15, 2), 14);
            rec->areg_idx[rec->areg_n] = (kind << 3) | n;
            rec->areg_data[rec->areg_n] = value;
            rec->areg_n++;
          }
          break;
        }
        case OP_BR:
          if (branch_taken((int)bits(word, 15, 13), gpr_old[bits(word, 25, 21)], gpr_old[bits(word, 20, 16)])) {
            taken = 1;
            new_pc = pc + ((uint32_t)sext(bits(word, 12, 0), 13) << 2);
          }
          break;
        case OP_J:
        case OP_CALL:
          taken = 1;
          new_pc = pc + ((uint32_t)sext(bits(word, 25, 0), 26) << 2);
          if (syl[i].op == OP_CALL) record_gpr(rec, 31, next_pc, 0);
          break;
        case OP_JR: {
          int func = (int)bits(word, 1, 0);
          taken = 1;
          if (func == 2) {
            new_pc = iss->sr[RDN_SR_EPC] & ~3u;
            sr_next[RDN_SR_STATUS] = (iss->sr[RDN_SR_STATUS] & 2u) | ((iss->sr[RDN_SR_STATUS] >> 1) & 1u);
          } else {
            new_pc = a & ~3u;
            if (func == 1) record_gpr(rec, 31, next_pc, 0);
          }
          break;
        }
        case OP_LOOP: {
          int n = (int)bits(word, 25, 25);
          uint32_t loop_count = bits(word, 24, 24) ? bits(word, 23, 12) : gpr_old[bits(word, 16, 12)];
          uint32_t end = pc + 4u * bits(word, 11, 0);
          int base = n ? RDN_SR_LS1 : RDN_SR_LS0;
          loop_instr = 1;
          sr_next[base] = next_pc;
          sr_next[base + 1] = end;
          sr_next[base + 2] = loop_count;
          new_pc = loop_count ? next_pc : end;
          break;
        }
        case OP_SYS: {
          int func = (int)bits(word, 3, 0);
          int index = (int)bits(word, 20, 16);
          if (func == 0x4) {
            record_gpr(rec, rd, iss->sr[index], index == RDN_SR_CYCLE);
          } else if (func == 0x5) {
            uint32_t value = gpr_old[bits(word, 15, 11)];
            rec->sr_we = 1;
            rec->sr_idx = index;
            rec->sr_data = value;
            switch (index) {
              case RDN_SR_STATUS: value &= 3u; break;
              case RDN_SR_CAUSE: value &= 0x1Fu; break;
              case RDN_SR_ID: value = iss->sr[RDN_SR_ID]; break;
              default: break;
            }
            sr_next[index] = value;
          } else if (func == 0x6) {
            sr_next[RDN_SR_STATUS] |= 1u;
          } else if (func == 0x7) {
            sr_next[RDN_SR_STATUS] &= ~1u;
          }
          break;
        }
        case OP_DIV:
          if (rd != 0) {
            rec->div_we = 1;
            rec->div_idx = (int)rd;
            rec->div_data = div_op((int)bits(word, 2, 0), a, b);
          }
          break;
        default:
          break;
      }
    }

    /* writes, in slot order for memory */
    for (i = 0; i < rec->gpr_n; i++) iss->gpr[rec->gpr_idx[i]] = rec->gpr_data[i];
    if (rec->div_we) iss->gpr[rec->div_idx] = rec->div_data;
    for (i = 0; i < rec->acc_n; i++) iss->acc[rec->acc_idx[i]] = rec->acc_data[i];
    for (i = 0; i < rec->areg_n; i++) iss->areg[rec->areg_idx[i] >> 3][rec->areg_idx[i] & 7] = rec->areg_data[i];
    {
      int slot;
      for (slot = 2; slot <= 3; slot++) {
        for (i = 0; i < count; i++) {
          int k;
          if (access[i].slot != slot || !access[i].active || !access[i].store || access[i].mmio) continue;
          for (k = 0; k < store_len[i]; k++) iss->dmem[access[i].ea + (uint32_t)k] = store_bytes[i][k];
          if (store_len[i] == 8) iss->dmem_poison[access[i].ea >> 3] = 0;
        }
      }
    }
  }

  /* loop end rule, counters, next PC */
  if (!taken && !loop_instr) {
    uint32_t loop_sr[RDN_SR_COUNT];
    memcpy(loop_sr, iss->sr, sizeof(loop_sr));
    new_pc = loop_step(loop_sr, next_pc);
    if (!(rec->sr_we && rec->sr_idx == RDN_SR_LC0)) sr_next[RDN_SR_LC0] = loop_sr[RDN_SR_LC0];
    if (!(rec->sr_we && rec->sr_idx == RDN_SR_LC1)) sr_next[RDN_SR_LC1] = loop_sr[RDN_SR_LC1];
  }
  if (!(rec->sr_we && rec->sr_idx == RDN_SR_BUNDLES)) sr_next[RDN_SR_BUNDLES] = iss->sr[RDN_SR_BUNDLES] + 1;
  if (!(rec->sr_we && rec->sr_idx == RDN_SR_MACS)) sr_next[RDN_SR_MACS] = iss->sr[RDN_SR_MACS] + (uint32_t)rec->macs;
  memcpy(iss->sr, sr_next, sizeof(sr_next));
  iss->gpr[0] = 0;
  iss->pc = new_pc;
  rec->next_pc = new_pc;
#undef RAISE
}

/* =============================================================================
 * State access
 * ============================================================================= */
uint32_t rdn_iss_pc(const rdn_iss_t *iss) {
  return iss->pc;
}

uint32_t rdn_iss_gpr(const rdn_iss_t *iss, int index) {
  return iss->gpr[index & 31];
}

void rdn_iss_set_gpr(rdn_iss_t *iss, int index, uint32_t value) {
  if ((index & 31) != 0) iss->gpr[index & 31] = value;
}

rdn_acc_t rdn_iss_acc(const rdn_iss_t *iss, int index) {
  return iss->acc[index & 7];
}

uint32_t rdn_iss_areg(const rdn_iss_t *iss, int kind, int index) {
  return iss->areg[kind & 3][index & 7];
}

uint32_t rdn_iss_sr(const rdn_iss_t *iss, int index) {
  if (index < 0 || index >= RDN_SR_COUNT) return 0;
  return iss->sr[index];
}

void rdn_iss_set_sr(rdn_iss_t *iss, int index, uint32_t value) {
  if (index >= 0 && index < RDN_SR_COUNT && index != RDN_SR_ID) iss->sr[index] = value;
}
