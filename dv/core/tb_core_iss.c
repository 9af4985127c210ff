/* =============================================================================
 * tb_core_iss.c : instruction-set simulator calls of the core testbench
 * ============================================================================= */
#include <stdint.h>
#include <string.h>
#include "../iss/rdn_iss.h"

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define MMIO_WORDS    256
#define MMIO_ERR_ADDR 0xF10u

static rdn_iss_t   *iss;
static rdn_commit_t rec;
static uint32_t     mmio_ram[MMIO_WORDS];

/* register space as the testbench models it: plain storage and one error */
static int mmio_access(void *user, int write, uint32_t addr, uint32_t wdata, uint32_t *rdata) {
  (void)user;
  if (addr == MMIO_ERR_ADDR) return 1;
  if (write) mmio_ram[(addr >> 2) % MMIO_WORDS] = wdata;
  else *rdata = mmio_ram[(addr >> 2) % MMIO_WORDS];
  return 0;
}

void core_iss_start(int instance_id) {
  if (iss) rdn_iss_free(iss);
  iss = rdn_iss_new(instance_id);
  rdn_iss_reset(iss, 0);
  rdn_iss_set_mmio(iss, mmio_access, 0);
  memset(mmio_ram, 0, sizeof(mmio_ram));
  memset(&rec, 0, sizeof(rec));
}

void core_iss_imem(int addr, int word) {
  rdn_iss_imem_write(iss, (uint32_t)addr, (uint32_t)word);
}

void core_iss_dmem(int addr, int word) {
  rdn_iss_dmem_write(iss, (uint32_t)addr, (uint32_t)word);
}

/* one commit: 0 step, 1 interrupt, else a cause forced on the bundle */
int core_iss_step(int kind, int badaddr) {
  if (kind == 1) return rdn_iss_interrupt(iss, &rec);
  if (kind > 1) rdn_iss_force_exception(iss, kind, (uint32_t)badaddr);
  rdn_iss_step(iss, &rec);
  return 0;
}

void core_iss_set_gpr(int index, int value) {
  rdn_iss_set_gpr(iss, index, (uint32_t)value);
}

int core_iss_pc(void) { return (int)rec.pc; }
int core_iss_exc(void) { return rec.exc; }
int core_iss_cause(void) { return rec.cause; }
int core_iss_gpr_n(void) { return rec.gpr_n; }
int core_iss_gpr_idx(int i) { return rec.gpr_idx[i]; }
int core_iss_gpr_data(int i) { return (int)rec.gpr_data[i]; }
int core_iss_gpr_free(int i) { return rec.gpr_free[i]; }
int core_iss_acc_n(void) { return rec.acc_n; }
int core_iss_acc_idx(int i) { return rec.acc_idx[i]; }
int core_iss_acc_word(int i, int word) {
  if (word == 0) return (int)(uint32_t)rec.acc_data[i].lo;
  if (word == 1) return (int)(uint32_t)(rec.acc_data[i].lo >> 32);
  return (int)(rec.acc_data[i].hi & 0xFFu);
}
int core_iss_areg_n(void) { return rec.areg_n; }
int core_iss_areg_idx(int i) { return rec.areg_idx[i]; }
int core_iss_areg_data(int i) { return (int)rec.areg_data[i]; }
int core_iss_st_n(void) { return rec.st_n; }
int core_iss_st_addr(int i) { return (int)rec.st_addr[i]; }
int core_iss_st_word(int i, int word) { return (int)(uint32_t)(rec.st_data[i] >> (32 * word)); }
int core_iss_st_size(int i) { return rec.st_size[i]; }
int core_iss_sr_we(void) { return rec.sr_we; }
int core_iss_sr_idx(void) { return rec.sr_idx; }
int core_iss_sr_data(void) { return (int)rec.sr_data; }
int core_iss_div_we(void) { return rec.div_we; }
int core_iss_div_idx(void) { return rec.div_idx; }
int core_iss_div_data(void) { return (int)rec.div_data; }

#ifdef __cplusplus
}
#endif
