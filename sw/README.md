# Software for Esker-AIA

Where software sees the block: a register header and a small bare-metal driver in C.

| file                    | contents                                                          |
|-------------------------|-------------------------------------------------------------------|
| `include/esk_aia_regs.h` | register map: APLIC domain registers and IDC structures, IMSIC page offsets and page-address macros, indirect-register selects, the AIA CSR numbers, the control and status page |
| `esk_aia_drv.h`, `esk_aia_drv.c` | the driver                                        |

The header is typed by hand from the register specification (`doc/registers.rst`); the driver
uses only `<stdint.h>`, `<stddef.h>` and `<stdbool.h>`, allocates nothing and keeps no state
beyond its handle. `make lint` compiles both with the host C compiler (`$CC`, default `cc`)
under `-std=c11 -Wall -Wextra -Werror -pedantic`, hosted and with `-ffreestanding`, and checks
that the driver object needs no library symbol.

## Using the driver

The caller supplies the accessors and the configuration:

```c
static const esk_aia_ops_t ops = {my_read32, my_write32, my_csr};
esk_aia_cfg_t cfg = { .aplic_base = 0x0C000000, .imsic_m_base = 0x20000000,
                      .imsic_s_base = 0x24000000, /* counts and LHXW/HHXW/HHXS as in
                      esk_pkg::esk_cfg_t; s_lhxs = bits for 0..NumGuests */ .poll_limit = 1000 };
esk_aia_t aia;
esk_aia_init(&aia, &ops, NULL, &cfg);
```

* `mmio_read32`/`mmio_write32`: 32-bit device loads and stores, complete on return.
* `csr`: one access of the hart's AIA CSRs: with `ESK_CSR_IREG` write the select to
  miselect/siselect/vsiselect (by privilege) and access mireg/sireg/vsireg; `ESK_CSR_TOPEI`
  is mtopei/stopei/vstopei (a write claims); hgeip and hgeie. It returns the old value and
  nonzero when the access trapped. The CSR numbers are `ESK_CSRNUM_*` in the header.

Bring-up order in MSI mode (the order the top-level test `driver` runs on the RTL):

1. `esk_aplic_msi_own`: the root's msiaddrcfg aimed at the block's own interrupt files.
2. `esk_aplic_domain_init(dom, true, true)` for each domain (DM 1, IE 1).
3. Per source: `esk_aplic_delegate` down to its domain, `esk_aplic_source_config` (mode and
   `ESK_APLIC_TARGET_MSI(hart, guest, eiid)`), `esk_aplic_source_enable`.
4. Per hart and file: `esk_imsic_file_init` (eidelivery, eithreshold, enables), and
   `esk_imsic_hgeie_write` for the guest files.
5. On meip, seip or a guest line: `esk_imsic_claim_loop` with a handler.

Bring-up of a domain in direct mode (the order the top-level test `direct_driver` runs):

1. `esk_aplic_direct_init(dom, idc_mask, threshold)`: DM 0, each IDC of `idc_mask` (iforce 0,
   ithreshold, idelivery 1), the hand-off of each of those harts, IE 1. The hand-off,
   `esk_imsic_direct_handoff(dom, hart)`, writes eidelivery = `ESK_EIDELIVERY_APLIC`
   (0x40000000) into the hart's M file (machine-level domain) or S file (supervisor-level
   domain) and reads it back: eidelivery resets to 0, and without the hand-off the domain never
   interrupts the hart. It is a CSR access on that hart; firmware whose accessor reaches only
   its own hart calls `esk_imsic_direct_handoff` on each hart (integration guide, section
   "Direct-mode hand-off", also for a domain run by an operating system's own APLIC driver).
   `cfg.machine_domains` names the machine-level domains (the root always is).
2. Per source: `esk_aplic_delegate`, `esk_aplic_source_config` with
   `ESK_APLIC_TARGET_DIRECT(hart, iprio)`, `esk_aplic_source_enable`.
3. On meip or seip: `esk_idc_claim_loop`.

Also: `esk_aplic_genmsi` (waits for Busy to clear before and after), `esk_imsic_send` (an MSI
through the aperture, for example an inter-processor interrupt), `esk_aplic_set_pending`.

## Run on the design

The test `driver` (`dv/tests/esk_test_driver.svh`) runs the MSI-mode functions above on the
block. The test `direct_driver` (`dv/tests/esk_test_direct_driver.svh`) runs
`esk_aia_read_hwcfg` (its counts compared with the configuration), `esk_aplic_direct_init`
(with the hand-off), `esk_imsic_direct_handoff` on a hart without an IDC (refused),
`esk_aplic_source_config` with `ESK_APLIC_TARGET_DIRECT(hart, iprio)`, `esk_aplic_delegate`,
`esk_aplic_source_enable`, `esk_idc_claim_loop` on the hart lines, and `esk_cluster_sleep` and
`esk_cluster_wake` (README, known issues, for its tensor-array seed 2).
