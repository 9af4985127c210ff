/* =============================================================================
 * rdn_iss_dpi.c : DPI-C entry points of the instruction-set simulator
 * ============================================================================= */
#include "rdn_iss.h"

#include <stdio.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Record fields, as numbered in the testbench
 * ============================================================================= */
enum {
  REC_PC = 0,
  REC_EXC,
  REC_CAUSE,
  REC_BADADDR,
  REC_GPR_N,
  REC_GPR_IDX,
  REC_GPR_DATA,
  REC_GPR_FREE,
  REC_ACC_N,
  REC_ACC_IDX,
  REC_ACC_LO,
  REC_ACC_MID,
  REC_ACC_HI,
  REC_AREG_N,
  REC_AREG_IDX,
  REC_AREG_DATA,
  REC_ST_N,
  REC_ST_ADDR,
  REC_ST_DATA_LO,
  REC_ST_DATA_HI,
  REC_ST_SIZE,
  REC_SR_WE,
  REC_SR_IDX,
  REC_SR_DATA,
  REC_DIV_WE,
  REC_DIV_IDX,
  REC_DIV_DATA,
  REC_NEXT_PC,
  REC_MACS,
  REC_SYLLABLES
};

#define MMIO_QUEUE 16

typedef struct {
  int      write;
  uint32_t addr;
  uint32_t wdata;
  uint32_t rdata;
  int      err;
} mmio_entry_t;

static rdn_iss_t    *model;
static rdn_commit_t  record;
static mmio_entry_t  queue[MMIO_QUEUE];
static int           queue_head;
static int           queue_count;
static int           mmio_mismatches;
static char          message[256];

/* the DUT has already performed the access; its reply is replayed here */
static int replay_mmio(void *user, int write, uint32_t addr, uint32_t wdata, uint32_t *rdata) {
  mmio_entry_t *entry;
  (void)user;
  if (queue_count == 0) {
    mmio_mismatches++;
    snprintf(message, sizeof(message), "register-space %s at %05x expected, none seen",
             write ? "write" : "read", addr);
    return 1;
  }
  entry = &queue[queue_head];
  queue_head = (queue_head + 1) % MMIO_QUEUE;
  queue_count--;
  if (entry->write != write || entry->addr != addr || (write && entry->wdata != wdata)) {
    mmio_mismatches++;
    snprintf(message, sizeof(message),
             "register-space access expected %s %05x data %08x, seen %s %05x data %08x",
             write ? "write" : "read", addr, wdata, entry->write ? "write" : "read", entry->addr,
             entry->wdata);
  }
  *rdata = entry->rdata;
  return entry->err;
}

int iss_init(int instance_id) {
  if (model) rdn_iss_free(model);
  model = rdn_iss_new(instance_id);
  if (!model) return 1;
  rdn_iss_set_mmio(model, replay_mmio, NULL);
  queue_head = 0;
  queue_count = 0;
  mmio_mismatches = 0;
  message[0] = '\0';
  return 0;
}

int iss_load(const char *path, int data) {
  if (!model) return 1;
  return rdn_iss_load_hex(model, path, data) ? 1 : 0;
}

void iss_reset(int boot_pc) {
  if (model) rdn_iss_reset(model, (uint32_t)boot_pc);
  queue_head = 0;
  queue_count = 0;
}

void iss_chip_reset(int boot_pc) {
  if (model) rdn_iss_chip_reset(model, (uint32_t)boot_pc);
  queue_head = 0;
  queue_count = 0;
}

void iss_step(void) {
  rdn_iss_step(model, &record);
}

int iss_interrupt(void) {
  return rdn_iss_interrupt(model, &record);
}

void iss_force(int cause, int badaddr) {
  rdn_iss_force_exception(model, cause, (uint32_t)badaddr);
}

int iss_imem(int addr) {
  return (int)rdn_iss_imem_read(model, (uint32_t)addr);
}

int iss_code_fault(int base, int bytes, int cause, int count) {
  return rdn_iss_code_fault(model, (uint32_t)base, (uint32_t)bytes, cause, count);
}

int iss_code_faults_left(void) {
  return rdn_iss_code_faults_left(model);
}

void iss_poison(int addr, int poisoned) {
  rdn_iss_poison(model, (uint32_t)addr, poisoned);
}

int iss_poisoned(int addr) {
  return rdn_iss_poisoned(model, (uint32_t)addr);
}

void iss_mmio_push(int write, int addr, int wdata, int rdata, int err) {
  mmio_entry_t *entry;
  if (queue_count == MMIO_QUEUE) {
    mmio_mismatches++;
    snprintf(message, sizeof(message), "register-space queue overflow");
    return;
  }
  entry = &queue[(queue_head + queue_count) % MMIO_QUEUE];
  entry->write = write;
  entry->addr = (uint32_t)addr;
  entry->wdata = (uint32_t)wdata;
  entry->rdata = (uint32_t)rdata;
  entry->err = err;
  queue_count++;
}

int iss_mmio_pending(void) {
  return queue_count;
}

int iss_mmio_mismatches(void) {
  return mmio_mismatches;
}

const char *iss_message(void) {
  return message;
}

int iss_rec(int field, int index) {
  const rdn_commit_t *r = &record;
  int i = index & 7;
  switch (field) {
    case REC_PC: return (int)r->pc;
    case REC_EXC: return r->exc;
    case REC_CAUSE: return r->cause;
    case REC_BADADDR: return (int)r->badaddr;
    case REC_GPR_N: return r->gpr_n;
    case REC_GPR_IDX: return i < RDN_REC_GPR_MAX ? r->gpr_idx[i] : 0;
    case REC_GPR_DATA: return i < RDN_REC_GPR_MAX ? (int)r->gpr_data[i] : 0;
    case REC_GPR_FREE: return i < RDN_REC_GPR_MAX ? r->gpr_free[i] : 0;
    case REC_ACC_N: return r->acc_n;
    case REC_ACC_IDX: return i < RDN_REC_ACC_MAX ? r->acc_idx[i] : 0;
    case REC_ACC_LO: return i < RDN_REC_ACC_MAX ? (int)(uint32_t)r->acc_data[i].lo : 0;
    case REC_ACC_MID: return i < RDN_REC_ACC_MAX ? (int)(uint32_t)(r->acc_data[i].lo >> 32) : 0;
    case REC_ACC_HI: return i < RDN_REC_ACC_MAX ? (int)r->acc_data[i].hi : 0;
    case REC_AREG_N: return r->areg_n;
    case REC_AREG_IDX: return i < RDN_REC_AREG_MAX ? r->areg_idx[i] : 0;
    case REC_AREG_DATA: return i < RDN_REC_AREG_MAX ? (int)r->areg_data[i] : 0;
    case REC_ST_N: return r->st_n;
    case REC_ST_ADDR: return i < RDN_REC_ST_MAX ? (int)r->st_addr[i] : 0;
    case REC_ST_DATA_LO: return i < RDN_REC_ST_MAX ? (int)(uint32_t)r->st_data[i] : 0;
    case REC_ST_DATA_HI: return i < RDN_REC_ST_MAX ? (int)(uint32_t)(r->st_data[i] >> 32) : 0;
    case REC_ST_SIZE: return i < RDN_REC_ST_MAX ? r->st_size[i] : 0;
    case REC_SR_WE: return r->sr_we;
    case REC_SR_IDX: return r->sr_idx;
    case REC_SR_DATA: return (int)r->sr_data;
    case REC_DIV_WE: return r->div_we;
    case REC_DIV_IDX: return r->div_idx;
    case REC_DIV_DATA: return (int)r->div_data;
    case REC_NEXT_PC: return (int)r->next_pc;
    case REC_MACS: return r->macs;
    case REC_SYLLABLES: return r->syllables;
    default: return 0;
  }
}

int iss_pc(void) {
  return (int)rdn_iss_pc(model);
}

int iss_gpr(int index) {
  return (int)rdn_iss_gpr(model, index);
}

void iss_set_gpr(int index, int value) {
  rdn_iss_set_gpr(model, index, (uint32_t)value);
}

int iss_sr(int index) {
  return (int)rdn_iss_sr(model, index);
}

int iss_dmem(int addr) {
  return (int)rdn_iss_dmem_read(model, (uint32_t)addr);
}

void iss_dmem_write(int addr, int word) {
  rdn_iss_dmem_write(model, (uint32_t)addr, (uint32_t)word);
}

#ifdef __cplusplus
}
#endif
