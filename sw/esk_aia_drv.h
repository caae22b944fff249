/*
 * esk_aia_drv.h: bare-metal driver of the Esker-AIA interrupt subsystem.
 *
 * The caller supplies the accessors (esk_aia_ops_t: 32-bit MMIO loads and stores, and the hart
 * CSR access of the AIA's indirect registers, topei, hgeip and hgeie) and the configuration
 * (esk_aia_cfg_t, filled by hand or from hwcfg0..2 with esk_aia_read_hwcfg). The driver holds no
 * state beyond the handle, allocates nothing and uses no library beyond <stdint.h>,
 * <stddef.h> and <stdbool.h>. Every polling loop is bounded by cfg.poll_limit reads.
 *
 * Interrupt files are named as in the register specification: ESK_FILE_M (0), ESK_FILE_S (1)
 * and ESK_FILE_GUEST(g) = 1 + g for guest g = 1..NumGuests; a file is reached through the CSR
 * accessor with privilege M, S, or VS with VGEIN g.
 *
 * Functions return ESK_OK (0) or a negative ESK_ERR_* code, or a count where stated.
 */
#ifndef ESK_AIA_DRV_H
#define ESK_AIA_DRV_H

#include <stdbool.h>
#include <stddef.h>
#include <stdint.h>

#include "include/esk_aia_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ESK_OK 0
#define ESK_ERR_ARG (-1)     /* an argument outside the configuration */
#define ESK_ERR_CSR (-2)     /* the CSR access answered error (the core raises an exception) */
#define ESK_ERR_TIMEOUT (-3) /* a bounded poll did not see the expected value */
#define ESK_ERR_HW (-4)      /* blkid does not identify the block, or a register read back wrong */

#define ESK_FILE_M 0u
#define ESK_FILE_S 1u
#define ESK_FILE_GUEST(g) (1u + (unsigned)(g))

/* CSR access of the hart port (register specification, section "Hart CSR port") */
typedef enum {
  ESK_CSR_OP_READ = 0,  /* csrr: no side effect */
  ESK_CSR_OP_WRITE = 1, /* csrrw */
  ESK_CSR_OP_SET = 2,   /* csrrs with a nonzero operand */
  ESK_CSR_OP_CLEAR = 3  /* csrrc with a nonzero operand */
} esk_csr_op_t;

typedef enum {
  ESK_CSR_IREG = 0,  /* mireg, sireg, vsireg through *iselect = sel */
  ESK_CSR_TOPEI = 1, /* mtopei, stopei, vstopei; any write claims */
  ESK_CSR_HGEIP = 2,
  ESK_CSR_HGEIE = 3
} esk_csr_reg_t;

typedef enum { ESK_PRIV_M = 0, ESK_PRIV_S = 1, ESK_PRIV_VS = 2 } esk_priv_t;

/*
 * Accessors. csr runs the access on hart `hart` (on a core, the hart that executes the driver;
 * the accessor may check that it is the current one): with reg ESK_CSR_IREG it writes sel to
 * miselect, siselect or vsiselect (by priv) and accesses the matching *ireg; vgein is the
 * hstatus.VGEIN of a VS access. It stores the old value in *value and returns 0, or returns
 * nonzero when the access raised an exception.
 */
typedef struct {
  uint32_t (*mmio_read32)(void *ctx, uint64_t addr);
  void (*mmio_write32)(void *ctx, uint64_t addr, uint32_t value);
  int (*csr)(void *ctx, unsigned hart, esk_csr_op_t op, esk_csr_reg_t reg, esk_priv_t priv,
             unsigned vgein, unsigned sel, uint64_t operand, uint64_t *value);
} esk_aia_ops_t;

/* The block's configuration, as the integrator set esk_pkg::esk_cfg_t */
typedef struct {
  uint64_t aplic_base;   /* AplicBase: domain d at + d * 0x8000, the status page at + 0x20000 */
  uint64_t imsic_m_base; /* ImsicMBase */
  uint64_t imsic_s_base; /* ImsicSBase */
  unsigned num_harts;
  unsigned num_guests;
  unsigned num_ids;     /* identities per file */
  unsigned num_sources;
  unsigned num_domains;
  unsigned num_idc_harts;
  unsigned num_clusters;
  unsigned harts_per_cluster;
  unsigned hart_xlen;   /* 32 or 64 */
  unsigned lhxw;        /* HartIdxBits */
  unsigned hhxw;        /* GroupBits */
  unsigned hhxs;        /* GroupShift */
  unsigned s_lhxs;      /* supervisor-region page bits per hart: bits for 0..NumGuests */
  uint32_t machine_domains; /* bit d: domain d is machine-level (DomainIsMachine); the root,
                               domain 0, is machine-level whatever bit 0 says */
  uint32_t poll_limit;  /* reads a bounded poll makes before ESK_ERR_TIMEOUT */
} esk_aia_cfg_t;

typedef struct {
  const esk_aia_ops_t *ops;
  void *ctx;
  esk_aia_cfg_t cfg;
} esk_aia_t;

/* Called by a claim loop with each claimed identity (never 0) */
typedef void (*esk_irq_handler_t)(void *arg, unsigned hart, unsigned file, unsigned id);

/* Handle and configuration */
int esk_aia_init(esk_aia_t *d, const esk_aia_ops_t *ops, void *ctx, const esk_aia_cfg_t *cfg);
/* Checks blkid and fills the counts of *cfg from hwcfg0..2 (bases and layout stay as given);
 * s_lhxs is derived from NumGuests. */
int esk_aia_read_hwcfg(esk_aia_t *d, esk_aia_cfg_t *cfg);
uint64_t esk_aplic_reg(const esk_aia_t *d, unsigned dom, uint32_t off);
uint64_t esk_csp_reg(const esk_aia_t *d, uint32_t off);
uint64_t esk_imsic_page(const esk_aia_t *d, unsigned hart, unsigned file);

/* APLIC, MSI delivery mode. esk_aplic_msi_own writes the root's msiaddrcfg registers so that
 * the APLIC's MSIs reach the block's own interrupt files (lock sets L); it reads them back. */
int esk_aplic_msi_own(esk_aia_t *d, bool lock);
/* domaincfg of domain dom: IE = enable, DM = msi_mode. */
int esk_aplic_domain_init(esk_aia_t *d, unsigned dom, bool msi_mode, bool enable);

/* APLIC, direct delivery mode: domaincfg DM = 0; for each IDC hart h in idc_mask (bit h, h
 * below NumIdcHarts) iforce = 0, ithreshold = threshold and idelivery = 1, and the hand-off of
 * esk_imsic_direct_handoff on hart h (the M file for a machine-level domain, the S file for a
 * supervisor-level one); IE = 1 last. The hand-off is a CSR access on hart h through the
 * accessor: firmware whose accessor reaches only the hart it runs on calls
 * esk_imsic_direct_handoff on each hart instead and passes only its own hart here (see the
 * integration guide, section on direct mode). Returns ESK_ERR_HW when DM or a hand-off does
 * not read back. */
int esk_aplic_direct_init(esk_aia_t *d, unsigned dom, uint32_t idc_mask, unsigned threshold);

/* The direct-mode hand-off of hart `hart` for domain dom: eidelivery = ESK_EIDELIVERY_APLIC in
 * the hart's M file (dom machine-level) or S file (dom supervisor-level), read back. Without
 * it the hart's meip or seip follows the file, not the domain's IDC, and the direct-mode
 * domain never interrupts the hart. ESK_ERR_ARG when hart is not an IDC hart; ESK_ERR_HW when
 * the value does not read back. Run on hart `hart` (a CSR access, M-mode for either file). */
int esk_imsic_direct_handoff(esk_aia_t *d, unsigned dom, unsigned hart);

/* Sources. sm is an ESK_APLIC_SM_* value; target a value of ESK_APLIC_TARGET_MSI or
 * ESK_APLIC_TARGET_DIRECT (the domain's DM decides which format is stored). */
int esk_aplic_source_config(esk_aia_t *d, unsigned dom, unsigned src, unsigned sm,
                            uint32_t target);
int esk_aplic_source_enable(esk_aia_t *d, unsigned dom, unsigned src, bool enable);
/* Delegates src from domain dom to dom's child number child (children in increasing index). */
int esk_aplic_delegate(esk_aia_t *d, unsigned dom, unsigned src, unsigned child);
int esk_aplic_set_pending(esk_aia_t *d, unsigned dom, unsigned src);

/* genmsi: waits for Busy = 0, writes hart index and EIID, waits for Busy = 0 again (the MSI and
 * every earlier MSI of the domain have committed). */
int esk_aplic_genmsi(esk_aia_t *d, unsigned dom, unsigned hart, unsigned eiid);

/* IDC claim loop: reads claimi until it returns 0 (at most max claims), calling handler with
 * each source number (file argument: the domain). Returns the number of claims. */
int esk_idc_claim_loop(esk_aia_t *d, unsigned dom, unsigned idc_hart, esk_irq_handler_t handler,
                       void *arg, unsigned max);

/* IMSIC interrupt files, through the CSR accessor of the hart. esk_imsic_file_init writes
 * eidelivery = 1 and eithreshold, and enables identities first..last. */
int esk_imsic_file_init(esk_aia_t *d, unsigned hart, unsigned file, unsigned threshold,
                        unsigned first, unsigned last);
int esk_imsic_enable(esk_aia_t *d, unsigned hart, unsigned file, unsigned id, bool enable);
/* hgeie of the hart: the guest files (bit g) whose lines drive SGEIP */
int esk_imsic_hgeie_write(esk_aia_t *d, unsigned hart, uint64_t mask);
/* Claim loop: claims through topei until it reads 0 (at most max claims), calling handler with
 * each identity. Returns the number of claims. */
int esk_imsic_claim_loop(esk_aia_t *d, unsigned hart, unsigned file, esk_irq_handler_t handler,
                         void *arg, unsigned max);
/* An MSI to a file through the aperture (seteipnum_le), for example an inter-processor
 * interrupt. */
int esk_imsic_send(esk_aia_t *d, unsigned hart, unsigned file, unsigned id);

/* Cluster power (control and status page): sleep writes SLEEP = 1 and polls for ASLEEP = 1;
 * wake writes SLEEP = 0 and polls for ASLEEP = 0. */
int esk_cluster_sleep(esk_aia_t *d, unsigned cluster);
int esk_cluster_wake(esk_aia_t *d, unsigned cluster);

#ifdef __cplusplus
}
#endif

#endif /* ESK_AIA_DRV_H */
