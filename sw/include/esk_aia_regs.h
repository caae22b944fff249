/*
 * esk_aia_regs.h: register map of the Esker-AIA interrupt subsystem for C software.
 *
 * Offsets, field masks and shifts, and address macros for the APLIC domain regions (with the
 * IDC structures), the IMSIC interrupt-file pages, the IMSIC indirect-register selects, the hart
 * CSR numbers of "The RISC-V Advanced Interrupt Architecture", and the block's control and
 * status page. Typed by hand from the project's register specification (sections "IMSIC
 * aperture", "Hart CSR port", "APLIC domain registers" and "Control and status page").
 *
 * Addresses are byte addresses; every register is 32 bits wide and is accessed with 32-bit
 * loads and stores. Per-source macros take the source number i (1..NumSources); per-word macros
 * take the word index k (sources 32k..32k+31). Bases and counts of a configuration are not in
 * this file: the driver's configuration struct holds them (or hwcfg0..2 report them).
 */
#ifndef ESK_AIA_REGS_H
#define ESK_AIA_REGS_H

/* ------------------------------------------------------------------------------------------ */
/* APLIC domain regions: domain d at aplic_base + d * ESK_APLIC_DOMAIN_SIZE                    */
/* ------------------------------------------------------------------------------------------ */
#define ESK_APLIC_DOMAIN_SIZE 0x8000u
#define ESK_APLIC_DOMAIN(aplic_base, d) \
  ((aplic_base) + (unsigned long long)(d) * ESK_APLIC_DOMAIN_SIZE)

/* domaincfg */
#define ESK_APLIC_DOMAINCFG 0x0000u
#define ESK_APLIC_DOMAINCFG_RO80_SHIFT 24u /* bits 31:24 read 0x80 */
#define ESK_APLIC_DOMAINCFG_RO80_MASK 0xFFu
#define ESK_APLIC_DOMAINCFG_RO80 0x80u
#define ESK_APLIC_DOMAINCFG_IE (1u << 8)
#define ESK_APLIC_DOMAINCFG_DM (1u << 2) /* 1: MSI delivery mode, 0: direct */
#define ESK_APLIC_DOMAINCFG_BE (1u << 0) /* read-only zero here */

/* sourcecfg[i], i = 1..1023 */
#define ESK_APLIC_SOURCECFG(i) (0x0004u + 4u * ((unsigned)(i) - 1u))
#define ESK_APLIC_SOURCECFG_D (1u << 10)
#define ESK_APLIC_SOURCECFG_CHILD_MASK 0x3FFu /* D = 1: child index 9:0 */
#define ESK_APLIC_SOURCECFG_SM_MASK 0x7u      /* D = 0: source mode 2:0 */
#define ESK_APLIC_SM_INACTIVE 0u
#define ESK_APLIC_SM_DETACHED 1u
#define ESK_APLIC_SM_EDGE1 4u
#define ESK_APLIC_SM_EDGE0 5u
#define ESK_APLIC_SM_LEVEL1 6u
#define ESK_APLIC_SM_LEVEL0 7u

/* MSI address configuration (held by the root domain) */
#define ESK_APLIC_MMSIADDRCFG 0x1BC0u
#define ESK_APLIC_MMSIADDRCFGH 0x1BC4u
#define ESK_APLIC_SMSIADDRCFG 0x1BC8u
#define ESK_APLIC_SMSIADDRCFGH 0x1BCCu
#define ESK_APLIC_MSIADDRCFGH_L (1u << 31)
#define ESK_APLIC_MSIADDRCFGH_HHXS_SHIFT 24u
#define ESK_APLIC_MSIADDRCFGH_HHXS_MASK 0x1Fu
#define ESK_APLIC_MSIADDRCFGH_LHXS_SHIFT 20u
#define ESK_APLIC_MSIADDRCFGH_LHXS_MASK 0x7u
#define ESK_APLIC_MSIADDRCFGH_HHXW_SHIFT 16u
#define ESK_APLIC_MSIADDRCFGH_HHXW_MASK 0x7u
#define ESK_APLIC_MSIADDRCFGH_LHXW_SHIFT 12u
#define ESK_APLIC_MSIADDRCFGH_LHXW_MASK 0xFu
#define ESK_APLIC_MSIADDRCFGH_PPN_MASK 0xFFFu /* PPN[43:32] */
#define ESK_APLIC_MMSIADDRCFGH_VALUE(lhxw, hhxw, lhxs, hhxs, ppn_hi)                      \
  ((((unsigned)(hhxs) & ESK_APLIC_MSIADDRCFGH_HHXS_MASK) << ESK_APLIC_MSIADDRCFGH_HHXS_SHIFT) | \
   (((unsigned)(lhxs) & ESK_APLIC_MSIADDRCFGH_LHXS_MASK) << ESK_APLIC_MSIADDRCFGH_LHXS_SHIFT) | \
   (((unsigned)(hhxw) & ESK_APLIC_MSIADDRCFGH_HHXW_MASK) << ESK_APLIC_MSIADDRCFGH_HHXW_SHIFT) | \
   (((unsigned)(lhxw) & ESK_APLIC_MSIADDRCFGH_LHXW_MASK) << ESK_APLIC_MSIADDRCFGH_LHXW_SHIFT) | \
   ((unsigned)(ppn_hi) & ESK_APLIC_MSIADDRCFGH_PPN_MASK))
#define ESK_APLIC_SMSIADDRCFGH_VALUE(lhxs, ppn_hi)                                         \
  ((((unsigned)(lhxs) & ESK_APLIC_MSIADDRCFGH_LHXS_MASK) << ESK_APLIC_MSIADDRCFGH_LHXS_SHIFT) | \
   ((unsigned)(ppn_hi) & ESK_APLIC_MSIADDRCFGH_PPN_MASK))

/* Pending and enable families; word k covers sources 32k..32k+31, k = 0..31 */
#define ESK_APLIC_SETIP(k) (0x1C00u + 4u * (unsigned)(k))
#define ESK_APLIC_SETIPNUM 0x1CDCu
#define ESK_APLIC_IN_CLRIP(k) (0x1D00u + 4u * (unsigned)(k))
#define ESK_APLIC_CLRIPNUM 0x1DDCu
#define ESK_APLIC_SETIE(k) (0x1E00u + 4u * (unsigned)(k))
#define ESK_APLIC_SETIENUM 0x1EDCu
#define ESK_APLIC_CLRIE(k) (0x1F00u + 4u * (unsigned)(k))
#define ESK_APLIC_CLRIENUM 0x1FDCu
#define ESK_APLIC_SETIPNUM_LE 0x2000u
#define ESK_APLIC_SETIPNUM_BE 0x2004u /* the value byte-swapped */
#define ESK_APLIC_SRC_WORD(i) ((unsigned)(i) >> 5)
#define ESK_APLIC_SRC_BIT(i) (1u << ((unsigned)(i) & 31u))

/* genmsi */
#define ESK_APLIC_GENMSI 0x3000u
#define ESK_APLIC_GENMSI_HART_SHIFT 18u
#define ESK_APLIC_GENMSI_HART_MASK 0x3FFFu
#define ESK_APLIC_GENMSI_BUSY (1u << 12)
#define ESK_APLIC_GENMSI_EIID_MASK 0x7FFu
#define ESK_APLIC_GENMSI_VALUE(hart, eiid)                                          \
  ((((unsigned)(hart) & ESK_APLIC_GENMSI_HART_MASK) << ESK_APLIC_GENMSI_HART_SHIFT) | \
   ((unsigned)(eiid) & ESK_APLIC_GENMSI_EIID_MASK))

/* target[i], i = 1..1023; the format follows the domain's DM at the time of the write */
#define ESK_APLIC_TARGET(i) (0x3004u + 4u * ((unsigned)(i) - 1u))
#define ESK_APLIC_TARGET_HART_SHIFT 18u
#define ESK_APLIC_TARGET_HART_MASK 0x3FFFu
#define ESK_APLIC_TARGET_GUEST_SHIFT 12u /* MSI mode; read-only zero in a machine-level domain */
#define ESK_APLIC_TARGET_GUEST_MASK 0x3Fu
#define ESK_APLIC_TARGET_EIID_MASK 0x7FFu  /* MSI mode */
#define ESK_APLIC_TARGET_IPRIO_MASK 0xFFu  /* direct mode; 0 is stored as 1 */
#define ESK_APLIC_TARGET_MSI(hart, guest, eiid)                                        \
  ((((unsigned)(hart) & ESK_APLIC_TARGET_HART_MASK) << ESK_APLIC_TARGET_HART_SHIFT) |    \
   (((unsigned)(guest) & ESK_APLIC_TARGET_GUEST_MASK) << ESK_APLIC_TARGET_GUEST_SHIFT) | \
   ((unsigned)(eiid) & ESK_APLIC_TARGET_EIID_MASK))
#define ESK_APLIC_TARGET_DIRECT(hart, iprio)                                        \
  ((((unsigned)(hart) & ESK_APLIC_TARGET_HART_MASK) << ESK_APLIC_TARGET_HART_SHIFT) | \
   ((unsigned)(iprio) & ESK_APLIC_TARGET_IPRIO_MASK))

/* Interrupt delivery controllers: the 32-byte structure of hart index h */
#define ESK_APLIC_IDC_BASE 0x4000u
#define ESK_APLIC_IDC_STRIDE 32u
#define ESK_APLIC_IDC(h) (ESK_APLIC_IDC_BASE + ESK_APLIC_IDC_STRIDE * (unsigned)(h))
#define ESK_APLIC_IDC_IDELIVERY 0x00u /* bit 0 */
#define ESK_APLIC_IDC_IFORCE 0x04u    /* bit 0 */
#define ESK_APLIC_IDC_ITHRESHOLD 0x08u /* bits 7:0, 0 = no threshold */
#define ESK_APLIC_IDC_TOPI 0x18u
#define ESK_APLIC_IDC_CLAIMI 0x1Cu /* a read claims */
#define ESK_APLIC_TOPI_ID_SHIFT 16u
#define ESK_APLIC_TOPI_ID_MASK 0x3FFu
#define ESK_APLIC_TOPI_PRIO_MASK 0xFFu
#define ESK_APLIC_TOPI_ID(v) (((unsigned)(v) >> ESK_APLIC_TOPI_ID_SHIFT) & ESK_APLIC_TOPI_ID_MASK)

/* ------------------------------------------------------------------------------------------ */
/* IMSIC interrupt-file pages                                                                  */
/* ------------------------------------------------------------------------------------------ */
#define ESK_IMSIC_PAGE_SIZE 0x1000u
#define ESK_IMSIC_PAGE_SHIFT 12u
#define ESK_IMSIC_SETEIPNUM_LE 0x000u
#define ESK_IMSIC_SETEIPNUM_BE 0x004u /* the identity byte-swapped */

/*
 * Page of a hart's machine file, and of its supervisor file (guest 0) or guest file g: the hart
 * index h is {group, hart_in_group} with lhxw low bits; the group field starts at address bit
 * hhxs + 24; in the supervisor region each hart has 2^lhxs pages (lhxs = the bits needed for
 * 0..NumGuests). These are the addresses the AIA's MSI address formula gives with
 * msiaddrcfg aimed at the regions.
 */
#define ESK_IMSIC_HART_IN_GROUP(h, lhxw) \
  ((unsigned long long)(h) & ((1ull << (unsigned)(lhxw)) - 1ull))
#define ESK_IMSIC_GROUP(h, lhxw) ((unsigned long long)(h) >> (unsigned)(lhxw))
#define ESK_IMSIC_M_PAGE(m_base, h, lhxw, hhxs)                          \
  ((m_base) + (ESK_IMSIC_GROUP(h, lhxw) << ((unsigned)(hhxs) + 24u)) + \
   (ESK_IMSIC_HART_IN_GROUP(h, lhxw) << ESK_IMSIC_PAGE_SHIFT))
#define ESK_IMSIC_S_PAGE(s_base, h, guest, lhxw, hhxs, lhxs)                                  \
  ((s_base) + (ESK_IMSIC_GROUP(h, lhxw) << ((unsigned)(hhxs) + 24u)) +                      \
   (ESK_IMSIC_HART_IN_GROUP(h, lhxw) << ((unsigned)(lhxs) + ESK_IMSIC_PAGE_SHIFT)) +        \
   ((unsigned long long)(guest) << ESK_IMSIC_PAGE_SHIFT))

/* Indirect-register selects (miselect, siselect, vsiselect) */
#define ESK_ISEL_EIDELIVERY 0x70u
#define ESK_ISEL_EITHRESHOLD 0x72u
#define ESK_ISEL_EIP(k) (0x80u + (unsigned)(k)) /* k = 0..63 */
#define ESK_ISEL_EIE(k) (0xC0u + (unsigned)(k)) /* k = 0..63 */
#define ESK_EIDELIVERY_OFF 0u
#define ESK_EIDELIVERY_ON 1u
/* eidelivery of the M or S file of an IDC hart (harts 0..NumIdcHarts-1): the hart's meip or
 * seip comes from the APLIC's direct-mode domains of that level (the IDC lines) instead of the
 * file. Any other file stores bit 0 of the value written, so it reads back 0 there. The reset
 * value is 0 (ESK_EIDELIVERY_OFF): a direct-mode domain reaches a hart only after this value
 * is written to its file. */
#define ESK_EIDELIVERY_APLIC 0x40000000u
/* eip/eie register of identity id at XLEN 32 and 64 (at XLEN 64 only even k exist) */
#define ESK_ISEL_REG32(id) ((unsigned)(id) >> 5)
#define ESK_ISEL_BIT32(id) (1ull << ((unsigned)(id) & 31u))
#define ESK_ISEL_REG64(id) (((unsigned)(id) >> 6) << 1)
#define ESK_ISEL_BIT64(id) (1ull << ((unsigned)(id) & 63u))

/* topei value: identity 26:16 and, as its priority, 10:0 */
#define ESK_TOPEI_ID_SHIFT 16u
#define ESK_TOPEI_ID_MASK 0x7FFu
#define ESK_TOPEI_PRIO_MASK 0x7FFu
#define ESK_TOPEI_ID(v) ((unsigned)((v) >> ESK_TOPEI_ID_SHIFT) & ESK_TOPEI_ID_MASK)

/* Hart CSR numbers ("The RISC-V Advanced Interrupt Architecture", chapter on the CSRs) */
#define ESK_CSRNUM_MISELECT 0x350u
#define ESK_CSRNUM_MIREG 0x351u
#define ESK_CSRNUM_MTOPEI 0x35Cu
#define ESK_CSRNUM_MTOPI 0xFB0u
#define ESK_CSRNUM_SISELECT 0x150u
#define ESK_CSRNUM_SIREG 0x151u
#define ESK_CSRNUM_STOPEI 0x15Cu
#define ESK_CSRNUM_STOPI 0xDB0u
#define ESK_CSRNUM_VSISELECT 0x250u
#define ESK_CSRNUM_VSIREG 0x251u
#define ESK_CSRNUM_VSTOPEI 0x25Cu
#define ESK_CSRNUM_VSTOPI 0xEB0u
#define ESK_CSRNUM_HGEIE 0x607u
#define ESK_CSRNUM_HGEIP 0xE12u

/* ------------------------------------------------------------------------------------------ */
/* Control and status page at aplic_base + ESK_CSP_OFFSET                                      */
/* ------------------------------------------------------------------------------------------ */
#define ESK_CSP_OFFSET 0x20000u
#define ESK_CSP_SIZE 0x1000u

#define ESK_CSP_BLKID 0x000u
#define ESK_CSP_BLKID_VALUE 0xE5A10100u
#define ESK_CSP_BLKID_PART_SHIFT 16u
#define ESK_CSP_BLKID_PART_MASK 0xFFFFu
#define ESK_CSP_BLKID_PART 0xE5A1u
#define ESK_CSP_BLKID_MAJOR_SHIFT 8u
#define ESK_CSP_BLKID_MAJOR_MASK 0xFFu
#define ESK_CSP_BLKID_MINOR_MASK 0xFFu

#define ESK_CSP_HWCFG0 0x004u
#define ESK_CSP_HWCFG0_HARTS_SHIFT 0u
#define ESK_CSP_HWCFG0_HARTS_MASK 0xFFu
#define ESK_CSP_HWCFG0_GUESTS_SHIFT 8u
#define ESK_CSP_HWCFG0_GUESTS_MASK 0xFFu
#define ESK_CSP_HWCFG0_DOMAINS_SHIFT 16u
#define ESK_CSP_HWCFG0_DOMAINS_MASK 0xFu
#define ESK_CSP_HWCFG0_IDC_HARTS_SHIFT 20u /* saturates at 15 */
#define ESK_CSP_HWCFG0_IDC_HARTS_MASK 0xFu
#define ESK_CSP_HWCFG0_CLUSTERS_SHIFT 24u
#define ESK_CSP_HWCFG0_CLUSTERS_MASK 0xFFu

#define ESK_CSP_HWCFG1 0x008u
#define ESK_CSP_HWCFG1_IDS_SHIFT 0u
#define ESK_CSP_HWCFG1_IDS_MASK 0x7FFu
#define ESK_CSP_HWCFG1_SOURCES_SHIFT 16u
#define ESK_CSP_HWCFG1_SOURCES_MASK 0x3FFu
#define ESK_CSP_HWCFG1_IPRIO_BITS_SHIFT 28u
#define ESK_CSP_HWCFG1_IPRIO_BITS_MASK 0xFu

#define ESK_CSP_HWCFG2 0x00Cu
#define ESK_CSP_HWCFG2_HARTS_PER_CLUSTER_SHIFT 0u
#define ESK_CSP_HWCFG2_HARTS_PER_CLUSTER_MASK 0xFFu
#define ESK_CSP_HWCFG2_XLEN_SHIFT 8u
#define ESK_CSP_HWCFG2_XLEN_MASK 0xFFu

#define ESK_CSP_PWRSTATUS 0x010u
#define ESK_CSP_PWRSTATUS_QSTATE_MASK 0x7u /* 0 run, 1 request, 2 stopped, 3 exit, 4 denied, */
                                           /* 5 continue */
#define ESK_CSP_PWRSTATUS_LIGHT_IDLE (1u << 4)
#define ESK_CSP_PWRSTATUS_DENIED (1u << 8)
#define ESK_CSP_PWRSTATUS_CAUSE_SHIFT 12u
#define ESK_CSP_PWRSTATUS_CAUSE_MASK 0xFu

#define ESK_CSP_PWRCTRL 0x014u
#define ESK_CSP_PWRCTRL_LIGHT_IDLE_EN (1u << 0)

#define ESK_CSP_MSIERRSTATUS 0x020u /* write 1 to V to clear the record */
#define ESK_CSP_MSIERRSTATUS_V (1u << 0)
#define ESK_CSP_MSIERRSTATUS_OVF (1u << 1)
#define ESK_CSP_MSIERRSTATUS_TO (1u << 2)
#define ESK_CSP_MSIERRSTATUS_GENMSI (1u << 3)
#define ESK_CSP_MSIERRSTATUS_RESP_SHIFT 4u
#define ESK_CSP_MSIERRSTATUS_RESP_MASK 0x3u
#define ESK_CSP_MSIERRSTATUS_DOM_SHIFT 8u
#define ESK_CSP_MSIERRSTATUS_DOM_MASK 0x3u
#define ESK_CSP_MSIERRSTATUS_SRC_SHIFT 16u
#define ESK_CSP_MSIERRSTATUS_SRC_MASK 0x7FFu
#define ESK_CSP_MSIERRADDRLO 0x024u
#define ESK_CSP_MSIERRADDRHI 0x028u
#define ESK_CSP_MSIERRCOUNT 0x02Cu
#define ESK_CSP_MSITIMEOUT 0x030u
#define ESK_CSP_MSITIMEOUT_MASK 0xFFFFFFu
#define ESK_CSP_MSIAXATTR 0x034u
#define ESK_CSP_MSIAXATTR_PROT_SHIFT 0u
#define ESK_CSP_MSIAXATTR_PROT_MASK 0x7u
#define ESK_CSP_MSIAXATTR_CACHE_SHIFT 4u
#define ESK_CSP_MSIAXATTR_CACHE_MASK 0xFu
#define ESK_CSP_MSIAXATTR_QOS_SHIFT 8u
#define ESK_CSP_MSIAXATTR_QOS_MASK 0xFu
#define ESK_CSP_ROUTEERRCOUNT 0x040u
#define ESK_CSP_ROUTEERRLAST 0x044u
#define ESK_CSP_ROUTEERRLAST_V (1u << 0)
#define ESK_CSP_ROUTEERRLAST_GENMSI (1u << 3)
#define ESK_CSP_ROUTEERRLAST_DOM_SHIFT 8u
#define ESK_CSP_ROUTEERRLAST_DOM_MASK 0x3u
#define ESK_CSP_ROUTEERRLAST_SRC_SHIFT 16u
#define ESK_CSP_ROUTEERRLAST_SRC_MASK 0x7FFu

/* Cluster c (below NumClusters): control, then status 4 bytes above */
#define ESK_CSP_CLUSTER_BASE 0x100u
#define ESK_CSP_CLUSTER_STRIDE 8u
#define ESK_CSP_CLCTRL(c) (ESK_CSP_CLUSTER_BASE + ESK_CSP_CLUSTER_STRIDE * (unsigned)(c))
#define ESK_CSP_CLSTATUS(c) (ESK_CSP_CLCTRL(c) + 4u)
#define ESK_CSP_CLCTRL_SLEEP (1u << 0)
#define ESK_CSP_CLSTATUS_ASLEEP (1u << 0)
#define ESK_CSP_CLSTATUS_WAKE (1u << 1)
#define ESK_CSP_CLSTATUS_PENDING (1u << 2)

#endif /* ESK_AIA_REGS_H */
