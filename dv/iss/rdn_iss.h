/* =============================================================================
 * rdn_iss.h : Redondo-DSP instruction-set simulator interface
 * ============================================================================= */
#ifndef RDN_ISS_H
#define RDN_ISS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Architectural constants
 * ============================================================================= */
#define RDN_DMEM_BASE        0x00000000u
#define RDN_DMEM_BYTES       0x00040000u
#define RDN_MMIO_BASE        0x40000000u
#define RDN_MMIO_BYTES       0x00010000u

#define RDN_CAUSE_NONE       0
#define RDN_CAUSE_ILLEGAL    1
#define RDN_CAUSE_BUNDLE     2
#define RDN_CAUSE_FETCH_BUS  3
#define RDN_CAUSE_FETCH_MC   4
#define RDN_CAUSE_MISALIGN   5
#define RDN_CAUSE_ACCESS     6
#define RDN_CAUSE_DATA_MC    7
#define RDN_CAUSE_MMIO       8
#define RDN_CAUSE_TRAP       9
#define RDN_CAUSE_IRQ        16

#define RDN_SR_STATUS        0
#define RDN_SR_EPC           1
#define RDN_SR_CAUSE         2
#define RDN_SR_BADADDR       3
#define RDN_SR_EVEC          4
#define RDN_SR_CYCLE         5
#define RDN_SR_BUNDLES       6
#define RDN_SR_MACS          7
#define RDN_SR_LS0           8
#define RDN_SR_LE0           9
#define RDN_SR_LC0           10
#define RDN_SR_LS1           11
#define RDN_SR_LE1           12
#define RDN_SR_LC1           13
#define RDN_SR_ID            14
#define RDN_SR_COUNT         15

#define RDN_AREG_P           0
#define RDN_AREG_M           1
#define RDN_AREG_B           2
#define RDN_AREG_L           3

/* test end codes carried by TRAP */
#define RDN_TEST_PASS_CODE   0xFF0u
#define RDN_TEST_FAIL_CODE   0xFF1u

/* =============================================================================
 * Values
 * ============================================================================= */
typedef struct {
  uint64_t lo;
  uint64_t hi; /* bits 71:64 in 7:0 */
} rdn_acc_t;

/* register-space access; returns 0 for OKAY, 1 for an error response */
typedef int (*rdn_mmio_fn)(void *user, int write, uint32_t addr, uint32_t wdata,
                           uint32_t *rdata);

/* =============================================================================
 * Commit record
 * ============================================================================= */
#define RDN_REC_GPR_MAX      6
#define RDN_REC_ACC_MAX      2
#define RDN_REC_AREG_MAX     2
#define RDN_REC_ST_MAX       2

typedef struct {
  uint32_t pc;
  uint32_t next_pc;
  int      syllables;
  int      exc;
  int      cause;
  uint32_t badaddr;

  int      gpr_n;
  int      gpr_idx[RDN_REC_GPR_MAX];
  uint32_t gpr_data[RDN_REC_GPR_MAX];
  int      gpr_free[RDN_REC_GPR_MAX]; /* value not modelled (CYCLE) */

  int       acc_n;
  int       acc_idx[RDN_REC_ACC_MAX];
  rdn_acc_t acc_data[RDN_REC_ACC_MAX];

  int      areg_n;
  int      areg_idx[RDN_REC_AREG_MAX]; /* {kind, n} */
  uint32_t areg_data[RDN_REC_AREG_MAX];

  int      st_n;
  uint32_t st_addr[RDN_REC_ST_MAX];
  uint64_t st_data[RDN_REC_ST_MAX];
  int      st_size[RDN_REC_ST_MAX];

  int      sr_we;
  int      sr_idx;
  uint32_t sr_data;

  int      div_we;
  int      div_idx;
  uint32_t div_data;

  int      macs;
} rdn_commit_t;

/* =============================================================================
 * Injected faults
 * ============================================================================= */
/* code bytes whose next count fetches end in cause (bus error or poison) */
#define RDN_CODE_FAULTS      16

typedef struct {
  uint32_t base;
  uint32_t bytes;
  int      cause;
  int      count;
} rdn_code_fault_t;

/* =============================================================================
 * Simulator
 * ============================================================================= */
typedef struct rdn_iss rdn_iss_t;

rdn_iss_t *rdn_iss_new(int instance_id);
void       rdn_iss_free(rdn_iss_t *iss);
void       rdn_iss_reset(rdn_iss_t *iss, uint32_t boot_pc);
/* rst_n: the core reset, DMEM zeroed by the walk with its poison, and the
   poisoned code copies lost with the caches */
void       rdn_iss_chip_reset(rdn_iss_t *iss, uint32_t boot_pc);
void       rdn_iss_set_mmio(rdn_iss_t *iss, rdn_mmio_fn fn, void *user);

/* memories: code in system memory, data in DMEM */
void       rdn_iss_imem_write(rdn_iss_t *iss, uint32_t addr, uint32_t word);
uint32_t   rdn_iss_imem_read(rdn_iss_t *iss, uint32_t addr);
void       rdn_iss_dmem_write(rdn_iss_t *iss, uint32_t addr, uint32_t word);
uint32_t   rdn_iss_dmem_read(rdn_iss_t *iss, uint32_t addr);
int        rdn_iss_load_hex(rdn_iss_t *iss, const char *path, int data);

/* one bundle; returns the record of its commit or exception */
void       rdn_iss_step(rdn_iss_t *iss, rdn_commit_t *rec);
/* take the interrupt before the next bundle; returns 1 if IE was clear */
int        rdn_iss_interrupt(rdn_iss_t *iss, rdn_commit_t *rec);
/* make the next bundle raise an externally detected fault */
void       rdn_iss_force_exception(rdn_iss_t *iss, int cause, uint32_t badaddr);

/* injected faults: a bundle that uses a code fault region raises its cause
   and uses up one count; a load or partial store to a poisoned DMEM word
   raises the data machine check, and a 64-bit store clears the poison */
int        rdn_iss_code_fault(rdn_iss_t *iss, uint32_t base, uint32_t bytes, int cause, int count);
int        rdn_iss_code_faults_left(const rdn_iss_t *iss);
void       rdn_iss_poison(rdn_iss_t *iss, uint32_t addr, int poisoned);
int        rdn_iss_poisoned(const rdn_iss_t *iss, uint32_t addr);

/* state access */
uint32_t   rdn_iss_pc(const rdn_iss_t *iss);
uint32_t   rdn_iss_gpr(const rdn_iss_t *iss, int index);
void       rdn_iss_set_gpr(rdn_iss_t *iss, int index, uint32_t value);
rdn_acc_t  rdn_iss_acc(const rdn_iss_t *iss, int index);
uint32_t   rdn_iss_areg(const rdn_iss_t *iss, int kind, int index);
uint32_t   rdn_iss_sr(const rdn_iss_t *iss, int index);
void       rdn_iss_set_sr(rdn_iss_t *iss, int index, uint32_t value);

#ifdef __cplusplus
}
#endif

#endif
