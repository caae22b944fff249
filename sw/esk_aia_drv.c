/*
 * esk_aia_drv.c: bare-metal driver of the Esker-AIA interrupt subsystem (see esk_aia_drv.h).
 *
 * Every register access goes through the caller's accessors; nothing is cached from the block
 * except the configuration. Ordering: the driver relies on the accessors completing each access
 * before returning (device memory, in program order), as the block's bus rules assume; an MSI
 * made eligible by a write is sent after that write.
 */
#include "esk_aia_drv.h"

static uint32_t rd32(const esk_aia_t *d, uint64_t addr) {
  return d->ops->mmio_read32(d->ctx, addr);
}

static void wr32(const esk_aia_t *d, uint64_t addr, uint32_t value) {
  d->ops->mmio_write32(d->ctx, addr, value);
}

/* Bits needed to index 0..n (n + 1 values), at least 1 */
static unsigned bits_for_count(unsigned n) {
  unsigned b = 1;
  while ((1u << b) < n + 1u) b++;
  return b;
}

static bool file_ok(const esk_aia_t *d, unsigned hart, unsigned file) {
  return hart < d->cfg.num_harts && file <= ESK_FILE_GUEST(d->cfg.num_guests);
}

/* The privilege level and VGEIN that reach a file */
static esk_priv_t file_priv(unsigned file) {
  if (file == ESK_FILE_M) return ESK_PRIV_M;
  if (file == ESK_FILE_S) return ESK_PRIV_S;
  return ESK_PRIV_VS;
}

static unsigned file_vgein(unsigned file) { return (file > ESK_FILE_S) ? file - ESK_FILE_S : 0u; }

static int csr(esk_aia_t *d, unsigned hart, unsigned file, esk_csr_op_t op, esk_csr_reg_t reg,
               unsigned sel, uint64_t operand, uint64_t *value) {
  uint64_t v = 0;
  if (d->ops->csr(d->ctx, hart, op, reg, file_priv(file), file_vgein(file), sel, operand, &v) !=
      0) {
    return ESK_ERR_CSR;
  }
  if (value != NULL) *value = v;
  return ESK_OK;
}

/* ------------------------------------------------------------------------------------------ */
/* Handle and configuration                                                                    */
/* ------------------------------------------------------------------------------------------ */
int esk_aia_init(esk_aia_t *d, const esk_aia_ops_t *ops, void *ctx, const esk_aia_cfg_t *cfg) {
  if (d == NULL || ops == NULL || cfg == NULL || ops->mmio_read32 == NULL ||
      ops->mmio_write32 == NULL || ops->csr == NULL) {
    return ESK_ERR_ARG;
  }
  if (cfg->hart_xlen != 32u && cfg->hart_xlen != 64u) return ESK_ERR_ARG;
  if (cfg->poll_limit == 0u) return ESK_ERR_ARG;
  d->ops = ops;
  d->ctx = ctx;
  d->cfg = *cfg;
  return ESK_OK;
}

int esk_aia_read_hwcfg(esk_aia_t *d, esk_aia_cfg_t *cfg) {
  uint32_t h0;
  uint32_t h1;
  uint32_t h2;
  if (rd32(d, esk_csp_reg(d, ESK_CSP_BLKID)) >> ESK_CSP_BLKID_PART_SHIFT != ESK_CSP_BLKID_PART) {
    return ESK_ERR_HW;
  }
  h0 = rd32(d, esk_csp_reg(d, ESK_CSP_HWCFG0));
  h1 = rd32(d, esk_csp_reg(d, ESK_CSP_HWCFG1));
  h2 = rd32(d, esk_csp_reg(d, ESK_CSP_HWCFG2));
  cfg->num_harts = (h0 >> ESK_CSP_HWCFG0_HARTS_SHIFT) & ESK_CSP_HWCFG0_HARTS_MASK;
  cfg->num_guests = (h0 >> ESK_CSP_HWCFG0_GUESTS_SHIFT) & ESK_CSP_HWCFG0_GUESTS_MASK;
  cfg->num_domains = (h0 >> ESK_CSP_HWCFG0_DOMAINS_SHIFT) & ESK_CSP_HWCFG0_DOMAINS_MASK;
  cfg->num_idc_harts = (h0 >> ESK_CSP_HWCFG0_IDC_HARTS_SHIFT) & ESK_CSP_HWCFG0_IDC_HARTS_MASK;
  cfg->num_clusters = (h0 >> ESK_CSP_HWCFG0_CLUSTERS_SHIFT) & ESK_CSP_HWCFG0_CLUSTERS_MASK;
  cfg->num_ids = (h1 >> ESK_CSP_HWCFG1_IDS_SHIFT) & ESK_CSP_HWCFG1_IDS_MASK;
  cfg->num_sources = (h1 >> ESK_CSP_HWCFG1_SOURCES_SHIFT) & ESK_CSP_HWCFG1_SOURCES_MASK;
  cfg->harts_per_cluster =
      (h2 >> ESK_CSP_HWCFG2_HARTS_PER_CLUSTER_SHIFT) & ESK_CSP_HWCFG2_HARTS_PER_CLUSTER_MASK;
  cfg->hart_xlen = (h2 >> ESK_CSP_HWCFG2_XLEN_SHIFT) & ESK_CSP_HWCFG2_XLEN_MASK;
  cfg->s_lhxs = bits_for_count(cfg->num_guests);
  if (cfg->hart_xlen != 32u && cfg->hart_xlen != 64u) return ESK_ERR_HW;
  return ESK_OK;
}

uint64_t esk_aplic_reg(const esk_aia_t *d, unsigned dom, uint32_t off) {
  return ESK_APLIC_DOMAIN(d->cfg.aplic_base, dom) + off;
}

uint64_t esk_csp_reg(const esk_aia_t *d, uint32_t off) {
  return d->cfg.aplic_base + ESK_CSP_OFFSET + off;
}

uint64_t esk_imsic_page(const esk_aia_t *d, unsigned hart, unsigned file) {
  if (file == ESK_FILE_M) {
    return ESK_IMSIC_M_PAGE(d->cfg.imsic_m_base, hart, d->cfg.lhxw, d->cfg.hhxs);
  }
  return ESK_IMSIC_S_PAGE(d->cfg.imsic_s_base, hart, file - ESK_FILE_S, d->cfg.lhxw, d->cfg.hhxs,
                          d->cfg.s_lhxs);
}

/* ------------------------------------------------------------------------------------------ */
/* APLIC                                                                                       */
/* ------------------------------------------------------------------------------------------ */
int esk_aplic_msi_own(esk_aia_t *d, bool lock) {
  const esk_aia_cfg_t *c = &d->cfg;
  uint32_t mh;
  uint32_t sh;
  uint32_t m;
  uint32_t s;
  m = (uint32_t)(c->imsic_m_base >> ESK_IMSIC_PAGE_SHIFT);
  s = (uint32_t)(c->imsic_s_base >> ESK_IMSIC_PAGE_SHIFT);
  mh = ESK_APLIC_MMSIADDRCFGH_VALUE(c->lhxw, c->hhxw, 0u, c->hhxs, c->imsic_m_base >> 44);
  sh = ESK_APLIC_SMSIADDRCFGH_VALUE(c->s_lhxs, c->imsic_s_base >> 44);
  /* The high word of the machine pair holds L: written last, so a lock covers all four. */
  wr32(d, esk_aplic_reg(d, 0, ESK_APLIC_MMSIADDRCFG), m);
  wr32(d, esk_aplic_reg(d, 0, ESK_APLIC_SMSIADDRCFG), s);
  wr32(d, esk_aplic_reg(d, 0, ESK_APLIC_SMSIADDRCFGH), sh);
  wr32(d, esk_aplic_reg(d, 0, ESK_APLIC_MMSIADDRCFGH), mh | (lock ? ESK_APLIC_MSIADDRCFGH_L : 0u));
  if (rd32(d, esk_aplic_reg(d, 0, ESK_APLIC_MMSIADDRCFG)) != m ||
      (rd32(d, esk_aplic_reg(d, 0, ESK_APLIC_MMSIADDRCFGH)) & ~ESK_APLIC_MSIADDRCFGH_L) != mh ||
      rd32(d, esk_aplic_reg(d, 0, ESK_APLIC_SMSIADDRCFG)) != s ||
      rd32(d, esk_aplic_reg(d, 0, ESK_APLIC_SMSIADDRCFGH)) != sh) {
    return ESK_ERR_HW; /* locked earlier with other values */
  }
  return ESK_OK;
}

int esk_aplic_domain_init(esk_aia_t *d, unsigned dom, bool msi_mode, bool enable) {
  uint32_t v = 0;
  if (dom >= d->cfg.num_domains) return ESK_ERR_ARG;
  if (msi_mode) v |= ESK_APLIC_DOMAINCFG_DM;
  if (enable) v |= ESK_APLIC_DOMAINCFG_IE;
  wr32(d, esk_aplic_reg(d, dom, ESK_APLIC_DOMAINCFG), v);
  return ESK_OK;
}

/* The file whose eidelivery hands a hart's line to domain dom's IDC: M for a machine-level
 * domain (the root always), S otherwise. */
static unsigned direct_file(const esk_aia_t *d, unsigned dom) {
  if (dom == 0u || ((d->cfg.machine_domains >> dom) & 1u) != 0u) return ESK_FILE_M;
  return ESK_FILE_S;
}

int esk_imsic_direct_handoff(esk_aia_t *d, unsigned dom, unsigned hart) {
  unsigned file;
  uint64_t v = 0;
  int rc;
  if (dom >= d->cfg.num_domains || hart >= d->cfg.num_idc_harts || hart >= d->cfg.num_harts) {
    return ESK_ERR_ARG;
  }
  file = direct_file(d, dom);
  rc = csr(d, hart, file, ESK_CSR_OP_WRITE, ESK_CSR_IREG, ESK_ISEL_EIDELIVERY,
           ESK_EIDELIVERY_APLIC, NULL);
  if (rc != ESK_OK) return rc;
  rc = csr(d, hart, file, ESK_CSR_OP_READ, ESK_CSR_IREG, ESK_ISEL_EIDELIVERY, 0u, &v);
  if (rc != ESK_OK) return rc;
  return (v == ESK_EIDELIVERY_APLIC) ? ESK_OK : ESK_ERR_HW;
}

int esk_aplic_direct_init(esk_aia_t *d, unsigned dom, uint32_t idc_mask, unsigned threshold) {
  unsigned h;
  uint64_t idc;
  int rc;
  if (dom >= d->cfg.num_domains) return ESK_ERR_ARG;
  if (d->cfg.num_idc_harts < 32u && (idc_mask >> d->cfg.num_idc_harts) != 0u) return ESK_ERR_ARG;
  /* DM = 0 before the IDCs open, IE last: no interrupt is signalled half-configured. */
  wr32(d, esk_aplic_reg(d, dom, ESK_APLIC_DOMAINCFG), 0u);
  if ((rd32(d, esk_aplic_reg(d, dom, ESK_APLIC_DOMAINCFG)) & ESK_APLIC_DOMAINCFG_DM) != 0u) {
    return ESK_ERR_HW; /* a domain without IDC harts has DM read-only 1 */
  }
  for (h = 0; h < d->cfg.num_idc_harts; h++) {
    if ((idc_mask & (1u << h)) == 0u) continue;
    idc = esk_aplic_reg(d, dom, ESK_APLIC_IDC(h));
    wr32(d, idc + ESK_APLIC_IDC_IFORCE, 0u);
    wr32(d, idc + ESK_APLIC_IDC_ITHRESHOLD, threshold & ESK_APLIC_TOPI_PRIO_MASK);
    wr32(d, idc + ESK_APLIC_IDC_IDELIVERY, 1u);
    /* The hart's line follows the IDC only once its file hands it over. */
    rc = esk_imsic_direct_handoff(d, dom, h);
    if (rc != ESK_OK) return rc;
  }
  wr32(d, esk_aplic_reg(d, dom, ESK_APLIC_DOMAINCFG), ESK_APLIC_DOMAINCFG_IE);
  return ESK_OK;
}

int esk_aplic_source_config(esk_aia_t *d, unsigned dom, unsigned src, unsigned sm,
                            uint32_t target) {
  if (dom >= d->cfg.num_domains || src < 1u || src > d->cfg.num_sources) return ESK_ERR_ARG;
  if ((sm & ESK_APLIC_SOURCECFG_SM_MASK) != sm) return ESK_ERR_ARG;
  /* The mode first: the target of an inactive source is not stored. */
  wr32(d, esk_aplic_reg(d, dom, ESK_APLIC_SOURCECFG(src)), sm);
  if (sm != ESK_APLIC_SM_INACTIVE) wr32(d, esk_aplic_reg(d, dom, ESK_APLIC_TARGET(src)), target);
  return ESK_OK;
}

int esk_aplic_source_enable(esk_aia_t *d, unsigned dom, unsigned src, bool enable) {
  if (dom >= d->cfg.num_domains || src < 1u || src > d->cfg.num_sources) return ESK_ERR_ARG;
  wr32(d, esk_aplic_reg(d, dom, enable ? ESK_APLIC_SETIENUM : ESK_APLIC_CLRIENUM), src);
  return ESK_OK;
}

int esk_aplic_delegate(esk_aia_t *d, unsigned dom, unsigned src, unsigned child) {
  if (dom >= d->cfg.num_domains || src < 1u || src > d->cfg.num_sources) return ESK_ERR_ARG;
  if (child > ESK_APLIC_SOURCECFG_CHILD_MASK) return ESK_ERR_ARG;
  wr32(d, esk_aplic_reg(d, dom, ESK_APLIC_SOURCECFG(src)), ESK_APLIC_SOURCECFG_D | child);
  if (rd32(d, esk_aplic_reg(d, dom, ESK_APLIC_SOURCECFG(src))) != (ESK_APLIC_SOURCECFG_D | child)) {
    return ESK_ERR_HW; /* no such child: the write was ignored */
  }
  return ESK_OK;
}

int esk_aplic_set_pending(esk_aia_t *d, unsigned dom, unsigned src) {
  if (dom >= d->cfg.num_domains || src < 1u || src > d->cfg.num_sources) return ESK_ERR_ARG;
  wr32(d, esk_aplic_reg(d, dom, ESK_APLIC_SETIPNUM), src);
  return ESK_OK;
}

static int genmsi_wait_idle(esk_aia_t *d, uint64_t reg) {
  uint32_t n;
  for (n = 0; n < d->cfg.poll_limit; n++) {
    if ((rd32(d, reg) & ESK_APLIC_GENMSI_BUSY) == 0u) return ESK_OK;
  }
  return ESK_ERR_TIMEOUT;
}

int esk_aplic_genmsi(esk_aia_t *d, unsigned dom, unsigned hart, unsigned eiid) {
  uint64_t reg;
  int rc;
  if (dom >= d->cfg.num_domains || hart > ESK_APLIC_GENMSI_HART_MASK ||
      eiid > ESK_APLIC_GENMSI_EIID_MASK) {
    return ESK_ERR_ARG;
  }
  reg = esk_aplic_reg(d, dom, ESK_APLIC_GENMSI);
  /* A write while Busy is ignored: wait for the previous one first. */
  rc = genmsi_wait_idle(d, reg);
  if (rc != ESK_OK) return rc;
  wr32(d, reg, ESK_APLIC_GENMSI_VALUE(hart, eiid));
  return genmsi_wait_idle(d, reg);
}

int esk_idc_claim_loop(esk_aia_t *d, unsigned dom, unsigned idc_hart, esk_irq_handler_t handler,
                       void *arg, unsigned max) {
  uint64_t reg;
  unsigned n;
  unsigned src;
  if (dom >= d->cfg.num_domains || idc_hart >= d->cfg.num_idc_harts) return ESK_ERR_ARG;
  reg = esk_aplic_reg(d, dom, ESK_APLIC_IDC(idc_hart) + ESK_APLIC_IDC_CLAIMI);
  for (n = 0; n < max; n++) {
    src = ESK_APLIC_TOPI_ID(rd32(d, reg));
    if (src == 0u) break;
    if (handler != NULL) handler(arg, idc_hart, dom, src);
  }
  return (int)n;
}

/* ------------------------------------------------------------------------------------------ */
/* IMSIC interrupt files                                                                       */
/* ------------------------------------------------------------------------------------------ */
int esk_imsic_file_init(esk_aia_t *d, unsigned hart, unsigned file, unsigned threshold,
                        unsigned first, unsigned last) {
  unsigned id;
  unsigned sel;
  uint64_t bits;
  int rc;
  if (!file_ok(d, hart, file) || threshold > d->cfg.num_ids) return ESK_ERR_ARG;
  if (first < 1u || last > d->cfg.num_ids || first > last) return ESK_ERR_ARG;
  /* Delivery stays off while the enables change, so no half-configured state is signalled. */
  rc = csr(d, hart, file, ESK_CSR_OP_WRITE, ESK_CSR_IREG, ESK_ISEL_EIDELIVERY, ESK_EIDELIVERY_OFF,
           NULL);
  if (rc != ESK_OK) return rc;
  rc = csr(d, hart, file, ESK_CSR_OP_WRITE, ESK_CSR_IREG, ESK_ISEL_EITHRESHOLD, threshold, NULL);
  if (rc != ESK_OK) return rc;
  /* One csrrs per eie register: collect the register's bits of first..last. */
  id = first;
  while (id <= last) {
    if (d->cfg.hart_xlen == 64u) {
      sel = ESK_ISEL_EIE(ESK_ISEL_REG64(id));
      bits = 0;
      do {
        bits |= ESK_ISEL_BIT64(id);
        id++;
      } while (id <= last && (id & 63u) != 0u);
    } else {
      sel = ESK_ISEL_EIE(ESK_ISEL_REG32(id));
      bits = 0;
      do {
        bits |= ESK_ISEL_BIT32(id);
        id++;
      } while (id <= last && (id & 31u) != 0u);
    }
    rc = csr(d, hart, file, ESK_CSR_OP_SET, ESK_CSR_IREG, sel, bits, NULL);
    if (rc != ESK_OK) return rc;
  }
  return csr(d, hart, file, ESK_CSR_OP_WRITE, ESK_CSR_IREG, ESK_ISEL_EIDELIVERY, ESK_EIDELIVERY_ON,
             NULL);
}

int esk_imsic_enable(esk_aia_t *d, unsigned hart, unsigned file, unsigned id, bool enable) {
  unsigned sel;
  uint64_t bit;
  if (!file_ok(d, hart, file) || id < 1u || id > d->cfg.num_ids) return ESK_ERR_ARG;
  if (d->cfg.hart_xlen == 64u) {
    sel = ESK_ISEL_EIE(ESK_ISEL_REG64(id));
    bit = ESK_ISEL_BIT64(id);
  } else {
    sel = ESK_ISEL_EIE(ESK_ISEL_REG32(id));
    bit = ESK_ISEL_BIT32(id);
  }
  return csr(d, hart, file, enable ? ESK_CSR_OP_SET : ESK_CSR_OP_CLEAR, ESK_CSR_IREG, sel, bit,
             NULL);
}

int esk_imsic_hgeie_write(esk_aia_t *d, unsigned hart, uint64_t mask) {
  if (hart >= d->cfg.num_harts) return ESK_ERR_ARG;
  return csr(d, hart, ESK_FILE_M, ESK_CSR_OP_WRITE, ESK_CSR_HGEIE, 0u, mask, NULL);
}

int esk_imsic_claim_loop(esk_aia_t *d, unsigned hart, unsigned file, esk_irq_handler_t handler,
                         void *arg, unsigned max) {
  unsigned n;
  unsigned id;
  uint64_t v;
  int rc;
  if (!file_ok(d, hart, file)) return ESK_ERR_ARG;
  for (n = 0; n < max; n++) {
    /* csrrw topei, zero: read and claim in one atomic access */
    rc = csr(d, hart, file, ESK_CSR_OP_WRITE, ESK_CSR_TOPEI, 0u, 0u, &v);
    if (rc != ESK_OK) return rc;
    id = ESK_TOPEI_ID(v);
    if (id == 0u) break;
    if (handler != NULL) handler(arg, hart, file, id);
  }
  return (int)n;
}

int esk_imsic_send(esk_aia_t *d, unsigned hart, unsigned file, unsigned id) {
  if (!file_ok(d, hart, file) || id < 1u || id > d->cfg.num_ids) return ESK_ERR_ARG;
  wr32(d, esk_imsic_page(d, hart, file) + ESK_IMSIC_SETEIPNUM_LE, id);
  return ESK_OK;
}

/* ------------------------------------------------------------------------------------------ */
/* Cluster power                                                                               */
/* ------------------------------------------------------------------------------------------ */
static int cluster_poll(esk_aia_t *d, unsigned cluster, bool asleep) {
  uint32_t n;
  uint32_t want = asleep ? ESK_CSP_CLSTATUS_ASLEEP : 0u;
  for (n = 0; n < d->cfg.poll_limit; n++) {
    if ((rd32(d, esk_csp_reg(d, ESK_CSP_CLSTATUS(cluster))) & ESK_CSP_CLSTATUS_ASLEEP) == want) {
      return ESK_OK;
    }
  }
  return ESK_ERR_TIMEOUT;
}

int esk_cluster_sleep(esk_aia_t *d, unsigned cluster) {
  if (cluster >= d->cfg.num_clusters) return ESK_ERR_ARG;
  wr32(d, esk_csp_reg(d, ESK_CSP_CLCTRL(cluster)), ESK_CSP_CLCTRL_SLEEP);
  return cluster_poll(d, cluster, true);
}

int esk_cluster_wake(esk_aia_t *d, unsigned cluster) {
  if (cluster >= d->cfg.num_clusters) return ESK_ERR_ARG;
  wr32(d, esk_csp_reg(d, ESK_CSP_CLCTRL(cluster)), 0u);
  return cluster_poll(d, cluster, false);
}
