/*
 * esk_drv_dpi.c: runs the bare-metal driver (sw/esk_aia_drv.c) against the top-level
 * testbench through DPI-C.
 *
 * Function: the driver runs in a coroutine (ucontext) on a static stack. Its accessors do not
 * touch hardware: each one posts the access (kind, hart, address, data, CSR fields) and switches
 * back to the SystemVerilog caller, which performs it through the environment's AXI and CSR
 * agents (so the scoreboard checks it against the reference model) and resumes the coroutine
 * with the result. The driver's interrupt handler posts a handler event the same way, so the
 * test sees every identity the driver was handed.
 * Protocol: esk_dpi_set_cfg once; esk_dpi_start(job, args) starts one driver job; then
 * esk_dpi_step(result of the previous access) until it returns 0, which means the job finished
 * with its return value in *data. One job at a time.
 * Timing: none here; the SystemVerilog side consumes simulated time for each access.
 */
#define _XOPEN_SOURCE 700 /* ucontext */
#include <ucontext.h>

#include "../../sw/esk_aia_drv.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Access kinds posted to the SystemVerilog side (esk_test_driver.svh uses the same values). */
enum { KIND_DONE = 0, KIND_READ32 = 1, KIND_WRITE32 = 2, KIND_CSR = 3, KIND_HANDLER = 4 };

/* Jobs (esk_test_driver.svh uses the same values). */
enum {
  JOB_MSI_OWN = 1,     /* a0: lock */
  JOB_DOMAIN = 2,      /* a0: domain, a1: MSI mode, a2: enable */
  JOB_SOURCE = 3,      /* a0: domain, a1: source, a2: mode, a3: hart, a4: guest, a5: EIID */
  JOB_ENABLE = 4,      /* a0: domain, a1: source, a2: enable */
  JOB_DELEGATE = 5,    /* a0: domain, a1: source, a2: child */
  JOB_FILE_INIT = 6,   /* a0: hart, a1: file, a2: threshold, a3: first, a4: last identity */
  JOB_HGEIE = 7,       /* a0: hart, a1: mask */
  JOB_CLAIM = 8,       /* a0: hart, a1: file, a2: max */
  JOB_GENMSI = 9,      /* a0: domain, a1: hart, a2: EIID */
  JOB_SEND = 10,       /* a0: hart, a1: file, a2: identity */
  JOB_SET_PENDING = 11, /* a0: domain, a1: source */
  /* Direct delivery and the control and status page (esk_test_direct_driver.svh). */
  JOB_DIRECT_INIT = 12,   /* a0: domain, a1: IDC hart mask, a2: threshold */
  JOB_SOURCE_DIRECT = 13, /* a0: domain, a1: source, a2: mode, a3: hart, a4: IPRIO */
  JOB_IDC_CLAIM = 14,     /* a0: domain, a1: IDC hart, a2: max; handler (hart, domain, source) */
  JOB_HWCFG = 15,         /* the hwcfg counts against the configuration: 0 or a field mask */
  JOB_CLUSTER_SLEEP = 16, /* a0: cluster */
  JOB_CLUSTER_WAKE = 17,  /* a0: cluster */
  JOB_DIRECT_HANDOFF = 18 /* a0: domain, a1: hart */
};

/* The posted access and its result */
typedef struct {
  int kind;
  int hart;
  long long addr;
  long long data;
  int op;
  int reg;
  int priv;
  int vgein;
  int sel;
  long long result;
  int error;
} access_t;

static esk_aia_t drv;
static ucontext_t sv_ctx;
static ucontext_t drv_ctx;
static long long drv_stack[32768]; /* 256 KiB */
static access_t acc;
static int job;
static int job_arg[6];
static int job_running;

/* Posts the access in acc and waits for the SystemVerilog side to perform it. */
static void post(void) { swapcontext(&drv_ctx, &sv_ctx); }

static uint32_t dpi_read32(void *ctx, uint64_t addr) {
  (void)ctx;
  acc.kind = KIND_READ32;
  acc.addr = (long long)addr;
  acc.data = 0;
  post();
  return (uint32_t)acc.result;
}

static void dpi_write32(void *ctx, uint64_t addr, uint32_t value) {
  (void)ctx;
  acc.kind = KIND_WRITE32;
  acc.addr = (long long)addr;
  acc.data = (long long)value;
  post();
}

static int dpi_csr(void *ctx, unsigned hart, esk_csr_op_t op, esk_csr_reg_t reg, esk_priv_t priv,
                   unsigned vgein, unsigned sel, uint64_t operand, uint64_t *value) {
  (void)ctx;
  acc.kind = KIND_CSR;
  acc.hart = (int)hart;
  acc.op = (int)op;
  acc.reg = (int)reg;
  acc.priv = (int)priv;
  acc.vgein = (int)vgein;
  acc.sel = (int)sel;
  acc.data = (long long)operand;
  post();
  *value = (uint64_t)acc.result;
  return acc.error;
}

static void dpi_handler(void *arg, unsigned hart, unsigned file, unsigned id) {
  (void)arg;
  acc.kind = KIND_HANDLER;
  acc.hart = (int)hart;
  acc.sel = (int)file;
  acc.data = (long long)id;
  post();
}

static const esk_aia_ops_t dpi_ops = {dpi_read32, dpi_write32, dpi_csr};

/* hwcfg read by the driver against the configuration it was given: a negative driver code, 0
 * when every count matches, else a mask with one bit per mismatching field. */
static int hwcfg_check(void) {
  esk_aia_cfg_t c = drv.cfg;
  int rc = esk_aia_read_hwcfg(&drv, &c);
  int mask = 0;
  if (rc != ESK_OK) return rc;
  if (c.num_harts != drv.cfg.num_harts) mask |= 1 << 0;
  if (c.num_guests != drv.cfg.num_guests) mask |= 1 << 1;
  if (c.num_domains != drv.cfg.num_domains) mask |= 1 << 2;
  if (c.num_idc_harts != drv.cfg.num_idc_harts) mask |= 1 << 3;
  if (c.num_clusters != drv.cfg.num_clusters) mask |= 1 << 4;
  if (c.num_ids != drv.cfg.num_ids) mask |= 1 << 5;
  if (c.num_sources != drv.cfg.num_sources) mask |= 1 << 6;
  if (c.harts_per_cluster != drv.cfg.harts_per_cluster) mask |= 1 << 7;
  if (c.hart_xlen != drv.cfg.hart_xlen) mask |= 1 << 8;
  if (c.s_lhxs != drv.cfg.s_lhxs) mask |= 1 << 9;
  return mask;
}

static int run_job(void) {
  const int *a = job_arg;
  switch (job) {
    case JOB_MSI_OWN:
      return esk_aplic_msi_own(&drv, a[0] != 0);
    case JOB_DOMAIN:
      return esk_aplic_domain_init(&drv, (unsigned)a[0], a[1] != 0, a[2] != 0);
    case JOB_SOURCE:
      return esk_aplic_source_config(
          &drv, (unsigned)a[0], (unsigned)a[1], (unsigned)a[2],
          ESK_APLIC_TARGET_MSI((unsigned)a[3], (unsigned)a[4], (unsigned)a[5]));
    case JOB_ENABLE:
      return esk_aplic_source_enable(&drv, (unsigned)a[0], (unsigned)a[1], a[2] != 0);
    case JOB_DELEGATE:
      return esk_aplic_delegate(&drv, (unsigned)a[0], (unsigned)a[1], (unsigned)a[2]);
    case JOB_FILE_INIT:
      return esk_imsic_file_init(&drv, (unsigned)a[0], (unsigned)a[1], (unsigned)a[2],
                                 (unsigned)a[3], (unsigned)a[4]);
    case JOB_HGEIE:
      return esk_imsic_hgeie_write(&drv, (unsigned)a[0], (uint64_t)(unsigned)a[1]);
    case JOB_CLAIM:
      return esk_imsic_claim_loop(&drv, (unsigned)a[0], (unsigned)a[1], dpi_handler, NULL,
                                  (unsigned)a[2]);
    case JOB_GENMSI:
      return esk_aplic_genmsi(&drv, (unsigned)a[0], (unsigned)a[1], (unsigned)a[2]);
    case JOB_SEND:
      return esk_imsic_send(&drv, (unsigned)a[0], (unsigned)a[1], (unsigned)a[2]);
    case JOB_SET_PENDING:
      return esk_aplic_set_pending(&drv, (unsigned)a[0], (unsigned)a[1]);
    case JOB_DIRECT_INIT:
      return esk_aplic_direct_init(&drv, (unsigned)a[0], (uint32_t)(unsigned)a[1],
                                   (unsigned)a[2]);
    case JOB_SOURCE_DIRECT:
      return esk_aplic_source_config(&drv, (unsigned)a[0], (unsigned)a[1], (unsigned)a[2],
                                     ESK_APLIC_TARGET_DIRECT((unsigned)a[3], (unsigned)a[4]));
    case JOB_IDC_CLAIM:
      return esk_idc_claim_loop(&drv, (unsigned)a[0], (unsigned)a[1], dpi_handler, NULL,
                                (unsigned)a[2]);
    case JOB_HWCFG:
      return hwcfg_check();
    case JOB_CLUSTER_SLEEP:
      return esk_cluster_sleep(&drv, (unsigned)a[0]);
    case JOB_CLUSTER_WAKE:
      return esk_cluster_wake(&drv, (unsigned)a[0]);
    case JOB_DIRECT_HANDOFF:
      return esk_imsic_direct_handoff(&drv, (unsigned)a[0], (unsigned)a[1]);
    default:
      return ESK_ERR_ARG;
  }
}

static void job_entry(void) {
  int rc = run_job();
  acc.kind = KIND_DONE;
  acc.data = rc;
  job_running = 0;
  swapcontext(&drv_ctx, &sv_ctx); /* never resumed */
}

/* The configuration the caller fills (esk_aia_cfg_t); returns the driver's esk_aia_init code. */
int esk_dpi_set_cfg(long long aplic_base, long long imsic_m_base, long long imsic_s_base,
                    int num_harts, int num_guests, int num_ids, int num_sources, int num_domains,
                    int num_idc_harts, int num_clusters, int harts_per_cluster, int hart_xlen,
                    int lhxw, int hhxw, int hhxs, int s_lhxs, int machine_domains,
                    int poll_limit) {
  esk_aia_cfg_t c;
  c.aplic_base = (uint64_t)aplic_base;
  c.imsic_m_base = (uint64_t)imsic_m_base;
  c.imsic_s_base = (uint64_t)imsic_s_base;
  c.num_harts = (unsigned)num_harts;
  c.num_guests = (unsigned)num_guests;
  c.num_ids = (unsigned)num_ids;
  c.num_sources = (unsigned)num_sources;
  c.num_domains = (unsigned)num_domains;
  c.num_idc_harts = (unsigned)num_idc_harts;
  c.num_clusters = (unsigned)num_clusters;
  c.harts_per_cluster = (unsigned)harts_per_cluster;
  c.hart_xlen = (unsigned)hart_xlen;
  c.lhxw = (unsigned)lhxw;
  c.hhxw = (unsigned)hhxw;
  c.hhxs = (unsigned)hhxs;
  c.s_lhxs = (unsigned)s_lhxs;
  c.machine_domains = (uint32_t)(unsigned)machine_domains;
  c.poll_limit = (uint32_t)poll_limit;
  return esk_aia_init(&drv, &dpi_ops, NULL, &c);
}

/* Starts a job; returns 0, or -1 while another job runs or the stack cannot be set up. */
int esk_dpi_start(int job_in, int a0, int a1, int a2, int a3, int a4, int a5) {
  if (job_running) return -1;
  job = job_in;
  job_arg[0] = a0;
  job_arg[1] = a1;
  job_arg[2] = a2;
  job_arg[3] = a3;
  job_arg[4] = a4;
  job_arg[5] = a5;
  if (getcontext(&drv_ctx) != 0) return -1;
  drv_ctx.uc_stack.ss_sp = drv_stack;
  drv_ctx.uc_stack.ss_size = sizeof drv_stack;
  drv_ctx.uc_link = NULL;
  makecontext(&drv_ctx, job_entry, 0);
  job_running = 1;
  acc.kind = KIND_DONE;
  return 0;
}

/*
 * Hands the result of the previous access to the driver (ignored on the first step) and runs
 * it to its next access. Returns the access kind; 0 (done) when the job finished, with its
 * return value in *data. Outputs that the kind does not use are zero.
 */
int esk_dpi_step(long long result, int error, int *hart, long long *addr, long long *data,
                 int *op, int *reg, int *priv, int *vgein, int *sel) {
  if (!job_running) {
    *hart = 0;
    *addr = 0;
    *data = -1;
    *op = 0;
    *reg = 0;
    *priv = 0;
    *vgein = 0;
    *sel = 0;
    return KIND_DONE;
  }
  acc.result = result;
  acc.error = error;
  acc.hart = 0;
  acc.addr = 0;
  acc.op = 0;
  acc.reg = 0;
  acc.priv = 0;
  acc.vgein = 0;
  acc.sel = 0;
  swapcontext(&sv_ctx, &drv_ctx);
  *hart = acc.hart;
  *addr = acc.addr;
  *data = acc.data;
  *op = acc.op;
  *reg = acc.reg;
  *priv = acc.priv;
  *vgein = acc.vgein;
  *sel = acc.sel;
  return acc.kind;
}

#ifdef __cplusplus
}
#endif
