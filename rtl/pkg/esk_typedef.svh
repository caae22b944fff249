// esk_typedef.svh: the structs between units whose widths follow the configuration.
//
// `ESK_TYPEDEF_ALL(CFG) declares them in the including module, for the esk_pkg::esk_cfg_t
// parameter CFG; the including module passes them to its units as type parameters. Each struct
// and its handshake is described in the architecture specification, section "Interfaces".
`ifndef ESK_TYPEDEF_SVH
`define ESK_TYPEDEF_SVH

`define ESK_TYPEDEF_ALL(CFG) \
  /* One interrupt-file set: hart, file, identity 1..NumIds and the sender's tag. */ \
  typedef struct packed { \
    logic [esk_pkg::hart_w(CFG)-1:0]    hart; \
    logic [esk_pkg::file_w(CFG)-1:0]    file; \
    logic [esk_pkg::id_w(CFG)-1:0]      id; \
    logic [esk_pkg::set_tag_w(CFG)-1:0] tag; \
  } esk_set_req_t; \
  /* One row operation of the CSR path on an eip or eie row: data is one XLEN-bit register, */ \
  /* repeated over the 64-bit row at XLEN 32; half_en[i] lets it change bits 32i+31:32i. */ \
  typedef struct packed { \
    logic [esk_pkg::hart_w(CFG)-1:0] hart; \
    logic [esk_pkg::file_w(CFG)-1:0] file; \
    logic [esk_pkg::row_w(CFG)-1:0]  row; \
    logic                            eie; \
    esk_pkg::esk_bank_func_e         func; \
    logic [(CFG).HartXlen-1:0]       data; \
    logic [1:0]                      half_en; \
  } esk_bank_csr_req_t; \
  typedef struct packed { \
    logic [esk_pkg::hart_w(CFG)-1:0] hart; \
    logic [63:0]                     rdata; \
  } esk_bank_csr_rsp_t; \
  /* A claim: the read-and-clear of identity id of one file, one bank operation. */ \
  typedef struct packed { \
    logic [esk_pkg::hart_w(CFG)-1:0] hart; \
    logic [esk_pkg::file_w(CFG)-1:0] file; \
    logic [esk_pkg::id_w(CFG)-1:0]   id; \
  } esk_claim_req_t; \
  /* A row's pending-and-enabled state after an update or a rescan read. */ \
  typedef struct packed { \
    logic [esk_pkg::hart_w(CFG)-1:0] hart; \
    logic [esk_pkg::file_w(CFG)-1:0] file; \
    logic [esk_pkg::row_w(CFG)-1:0]  row; \
    logic                            rescan; \
    logic                            csr; \
    logic                            nonempty; \
    logic [5:0]                      first; \
  } esk_row_evt_t; \
  /* A rescan read of one row. */ \
  typedef struct packed { \
    logic [esk_pkg::hart_w(CFG)-1:0] hart; \
    logic [esk_pkg::file_w(CFG)-1:0] file; \
    logic [esk_pkg::row_w(CFG)-1:0]  row; \
  } esk_rescan_req_t; \
  /* An eidelivery or eithreshold access. */ \
  typedef struct packed { \
    logic [esk_pkg::hart_w(CFG)-1:0] hart; \
    logic [esk_pkg::file_w(CFG)-1:0] file; \
    esk_pkg::esk_ireg_e              sel; \
    logic                            we; \
    logic [31:0]                     wdata; \
  } esk_ireg_req_t; \
  typedef struct packed { \
    logic [esk_pkg::hart_w(CFG)-1:0] hart; \
    logic [31:0]                     rdata; \
  } esk_ireg_rsp_t; \
  /* An APLIC target-array read by the notifier. */ \
  typedef struct packed { \
    logic [esk_pkg::src_w(CFG)-1:0] src; \
  } esk_tgt_rd_req_t; \
  typedef struct packed { \
    logic [esk_pkg::src_w(CFG)-1:0] src; \
    logic [31:0]                    target; \
  } esk_tgt_rd_rsp_t; \
  /* A genmsi request of one domain. */ \
  typedef struct packed { \
    logic [esk_pkg::dom_w(CFG)-1:0]      dom; \
    logic [esk_pkg::HartIndexW-1:0]      hart_index; \
    logic [esk_pkg::EiidW-1:0]           eiid; \
  } esk_genmsi_req_t; \
  /* A message from the notifier: an internal file set or an external MSI write. */ \
  typedef struct packed { \
    logic                                internal; \
    logic [esk_pkg::hart_w(CFG)-1:0]     hart; \
    logic [esk_pkg::file_w(CFG)-1:0]     file; \
    logic [esk_pkg::id_w(CFG)-1:0]       id; \
    logic [esk_pkg::AxiAddrW-1:0]        addr; \
    logic [31:0]                         data; \
    logic [esk_pkg::msi_tag_w(CFG)-1:0]  tag; \
  } esk_msg_t; \
  /* An IDC register access from the APLIC register pipeline: domain, IDC index (hart index */ \
  /* 0..NumIdcHarts-1), register word (byte offset bits 4:2 in the 32-byte structure). */ \
  typedef struct packed { \
    logic [esk_pkg::dom_w(CFG)-1:0]      dom; \
    logic [esk_pkg::idc_hart_w(CFG)-1:0] idc; \
    logic [2:0]                          word; \
    logic                                we; \
    logic [31:0]                         wdata; \
  } esk_idc_req_t; \
  typedef struct packed { \
    logic [31:0]                         rdata; \
  } esk_idc_rsp_t; \
  /* A control and status page access from the APLIC slave: word offset in the 4 KiB page. */ \
  typedef struct packed { \
    logic                                we; \
    logic [esk_pkg::CspWordW-1:0]        word; \
    logic [31:0]                         wdata; \
  } esk_csp_req_t; \
  typedef struct packed { \
    logic [31:0]                         rdata; \
  } esk_csp_rsp_t; \
  /* An external MSI write that failed: answered SLVERR or DECERR, or its B timed out. */ \
  typedef struct packed { \
    logic [esk_pkg::src_w(CFG)-1:0]      src; \
    logic [esk_pkg::dom_w(CFG)-1:0]      dom; \
    logic                                genmsi; \
    logic                                timeout; \
    logic [1:0]                          resp; \
    logic [esk_pkg::AxiAddrW-1:0]        addr; \
  } esk_msi_err_t; \
  /* A message that the notifier refused at its route check. */ \
  typedef struct packed { \
    logic [esk_pkg::src_w(CFG)-1:0]      src; \
    logic [esk_pkg::dom_w(CFG)-1:0]      dom; \
    logic                                genmsi; \
  } esk_route_err_t;

`endif  // ESK_TYPEDEF_SVH
