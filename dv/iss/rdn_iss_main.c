/* =============================================================================
 * rdn_iss_main.c : standalone runner for hex images
 * ============================================================================= */
#include "rdn_iss.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MMIO_WORDS      0x4000u
#define MMIO_FIRST_ABSENT_WINDOW 0xAu
#define MAX_DUMPS       16

typedef struct {
  uint32_t regs[MMIO_WORDS];
  int      verbose;
} mmio_space_t;

/* plain register array; windows past the last unit answer with an error */
static int mmio_access(void *user, int write, uint32_t addr, uint32_t wdata, uint32_t *rdata) {
  mmio_space_t *space = (mmio_space_t *)user;
  if (space->verbose) printf("mmio %s %05x %08x\n", write ? "wr" : "rd", addr, write ? wdata : space->regs[(addr >> 2) % MMIO_WORDS]);
  if ((addr >> 12) >= MMIO_FIRST_ABSENT_WINDOW) return 1;
  if (write) {
    space->regs[(addr >> 2) % MMIO_WORDS] = wdata;
  } else {
    *rdata = space->regs[(addr >> 2) % MMIO_WORDS];
  }
  return 0;
}

static void print_record(const rdn_commit_t *rec) {
  int i;
  printf("%08x", rec->pc);
  if (rec->exc) {
    printf(" exc %d badaddr %08x\n", rec->cause, rec->badaddr);
    return;
  }
  for (i = 0; i < rec->gpr_n; i++) printf(" r%d=%08x", rec->gpr_idx[i], rec->gpr_data[i]);
  for (i = 0; i < rec->acc_n; i++) {
    printf(" a%d=%02x%016llx", rec->acc_idx[i], (unsigned)rec->acc_data[i].hi,
           (unsigned long long)rec->acc_data[i].lo);
  }
  for (i = 0; i < rec->areg_n; i++) {
    printf(" %c%d=%08x", "pmbl"[rec->areg_idx[i] >> 3], rec->areg_idx[i] & 7, rec->areg_data[i]);
  }
  for (i = 0; i < rec->st_n; i++) {
    printf(" st%d[%08x]=%llx", rec->st_size[i], rec->st_addr[i], (unsigned long long)rec->st_data[i]);
  }
  if (rec->sr_we) printf(" sr%d=%08x", rec->sr_idx, rec->sr_data);
  if (rec->div_we) printf(" div r%d=%08x", rec->div_idx, rec->div_data);
  printf("\n");
}

static void dump_state(rdn_iss_t *iss) {
  int i;
  int kind;
  for (i = 0; i < 32; i++) printf("r%d %08x\n", i, rdn_iss_gpr(iss, i));
  for (i = 0; i < 8; i++) {
    rdn_acc_t value = rdn_iss_acc(iss, i);
    printf("a%d %02x%016llx\n", i, (unsigned)value.hi, (unsigned long long)value.lo);
  }
  for (kind = 0; kind < 4; kind++) {
    for (i = 0; i < 8; i++) printf("%c%d %08x\n", "pmbl"[kind], i, rdn_iss_areg(iss, kind, i));
  }
  for (i = 0; i < RDN_SR_COUNT; i++) printf("sr%d %08x\n", i, rdn_iss_sr(iss, i));
}

static void usage(void) {
  fprintf(stderr, "usage: rdn_iss [--data HEX] [--boot ADDR] [--id N] [--max N] [--trace] [--dump] "
                  "[--dmem ADDR,WORDS] [--irq-at N] [--force N,CAUSE] [--code-fault ADDR,BYTES,CAUSE,COUNT] "
                  "[--poison ADDR] CODE_HEX\n");
}

int main(int argc, char **argv) {
  const char *code = NULL;
  const char *data = NULL;
  uint32_t boot = 0;
  int id = 0;
  long max_bundles = 1000000;
  long irq_at = -1;
  long force_at = -1;
  int force_cause = 0;
  int trace = 0;
  int dump = 0;
  uint32_t dmem_addr[MAX_DUMPS];
  uint32_t dmem_words[MAX_DUMPS];
  int dumps = 0;
  uint32_t code_fault[MAX_DUMPS][4];
  int code_faults = 0;
  uint32_t poison[MAX_DUMPS];
  int poisons = 0;
  int j;
  long steps;
  int result = 2;
  int i;
  rdn_iss_t *iss;
  static mmio_space_t space;

  for (i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--data") && i + 1 < argc) {
      data = argv[++i];
    } else if (!strcmp(argv[i], "--boot") && i + 1 < argc) {
      boot = (uint32_t)strtoul(argv[++i], NULL, 0);
    } else if (!strcmp(argv[i], "--id") && i + 1 < argc) {
      id = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--max") && i + 1 < argc) {
      max_bundles = atol(argv[++i]);
    } else if (!strcmp(argv[i], "--force") && i + 1 < argc) {
      char *comma;
      force_at = strtol(argv[++i], &comma, 0);
      force_cause = *comma == ',' ? atoi(comma + 1) : RDN_CAUSE_DATA_MC;
    } else if (!strcmp(argv[i], "--code-fault") && i + 1 < argc && code_faults < MAX_DUMPS) {
      unsigned long fields[4] = {0, 64, RDN_CAUSE_FETCH_MC, 1};
      char *text = argv[++i];
      for (j = 0; j < 4 && *text; j++) {
        fields[j] = strtoul(text, &text, 0);
        if (*text == ',') text++;
      }
      code_fault[code_faults][0] = (uint32_t)fields[0];
      code_fault[code_faults][1] = (uint32_t)fields[1];
      code_fault[code_faults][2] = (uint32_t)fields[2];
      code_fault[code_faults][3] = (uint32_t)fields[3];
      code_faults++;
    } else if (!strcmp(argv[i], "--poison") && i + 1 < argc && poisons < MAX_DUMPS) {
      poison[poisons++] = (uint32_t)strtoul(argv[++i], NULL, 0);
    } else if (!strcmp(argv[i], "--irq-at") && i + 1 < argc) {
      irq_at = atol(argv[++i]);
    } else if (!strcmp(argv[i], "--dmem") && i + 1 < argc && dumps < MAX_DUMPS) {
      char *comma;
      dmem_addr[dumps] = (uint32_t)strtoul(argv[++i], &comma, 0);
      dmem_words[dumps] = *comma == ',' ? (uint32_t)strtoul(comma + 1, NULL, 0) : 1;
      dumps++;
    } else if (!strcmp(argv[i], "--trace")) {
      trace = 1;
    } else if (!strcmp(argv[i], "--dump")) {
      dump = 1;
    } else if (argv[i][0] != '-' && !code) {
      code = argv[i];
    } else {
      usage();
      return 2;
    }
  }
  if (!code) {
    usage();
    return 2;
  }

  iss = rdn_iss_new(id);
  if (!iss) return 2;
  if (rdn_iss_load_hex(iss, code, 0) || (data && rdn_iss_load_hex(iss, data, 1))) {
    fprintf(stderr, "rdn_iss: cannot read image\n");
    return 2;
  }
  space.verbose = trace;
  rdn_iss_set_mmio(iss, mmio_access, &space);
  rdn_iss_reset(iss, boot);
  for (j = 0; j < code_faults; j++) {
    rdn_iss_code_fault(iss, code_fault[j][0], code_fault[j][1], (int)code_fault[j][2], (int)code_fault[j][3]);
  }
  for (j = 0; j < poisons; j++) rdn_iss_poison(iss, poison[j], 1);

  /* run to the end trap */
  for (steps = 0; steps < max_bundles; steps++) {
    rdn_commit_t rec;
    if (steps == irq_at && (rdn_iss_sr(iss, RDN_SR_STATUS) & 1u)) {
      rdn_iss_interrupt(iss, &rec);
    } else {
      if (steps == force_at) rdn_iss_force_exception(iss, force_cause, 0);
      rdn_iss_step(iss, &rec);
    }
    if (trace) print_record(&rec);
    if (rec.exc && rec.cause == RDN_CAUSE_TRAP &&
        (rec.badaddr == RDN_TEST_PASS_CODE || rec.badaddr == RDN_TEST_FAIL_CODE)) {
      result = rec.badaddr == RDN_TEST_PASS_CODE ? 0 : 1;
      break;
    }
  }
  printf("end %s after %ld bundles at %08x\n", result == 0 ? "pass" : result == 1 ? "fail" : "timeout",
         steps, rdn_iss_pc(iss));
  if (dump) dump_state(iss);
  for (j = 0; j < dumps; j++) {
    for (i = 0; i < (int)dmem_words[j]; i++) {
      uint32_t addr = dmem_addr[j] + 4u * (uint32_t)i;
      printf("m%05x %08x\n", addr, rdn_iss_dmem_read(iss, addr));
    }
  }
  rdn_iss_free(iss);
  return result;
}
