`default_nettype none
// esk_idc_lint_top: elaboration top for the standalone lint of the IDC unit (lint/lint.sh). It
// declares the configuration's structs and instantiates esk_idc with every port connected to a
// port of this module, so that Verilator and slang check the unit in each shipped configuration
// before the top level instantiates it. No logic.
`include "esk_typedef.svh"
`include "esk_cfg_default.svh"

module esk_idc_lint_top #(
    parameter  esk_pkg::esk_cfg_t Cfg         = `ESK_DEFAULT_CFG,
    // Derived, do not override.
    localparam int unsigned       NumSrc      = Cfg.NumSources,
    localparam int unsigned       IdcW        = esk_pkg::idc_hart_w(Cfg),
    localparam int unsigned       SrcW        = esk_pkg::src_w(Cfg),
    localparam int unsigned       NumIdcPorts = (Cfg.NumIdcHarts > 0) ? Cfg.NumIdcHarts : 1
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // APLIC to IDC
    input  logic [             Cfg.NumDomains-1:0][         NumSrc:0] idc_pend_i,
    input  logic [                       NumSrc:0][         IdcW-1:0] idc_hart_i,
    input  logic [                       NumSrc:0][Cfg.IprioBits-1:0] idc_prio_i,
    input  logic [             Cfg.NumDomains-1:0]                    dom_ie_i,
    input  logic                                                      src_cfg_wr_valid_i,
    input  logic [                       SrcW-1:0]                    src_cfg_wr_src_i,
    input  logic [             Cfg.NumDomains-1:0]                    dom_cfg_wr_i,
    // Register access (packed esk_idc_req_t / esk_idc_rsp_t)
    input  logic [esk_pkg::dom_w(Cfg)+IdcW+36-1:0]                    req_i,
    input  logic                                                      req_valid_i,
    output logic                                                      req_ready_o,
    output logic [                           31:0]                    rsp_o,
    output logic                                                      rsp_valid_o,
    // Claim, lines, idle
    output logic                                                      claim_valid_o,
    output logic [                       SrcW-1:0]                    claim_src_o,
    output logic [                NumIdcPorts-1:0]                    idc_meip_o,
    output logic [                NumIdcPorts-1:0]                    idc_seip_o,
    output logic                                                      idle_o
);

  `ESK_TYPEDEF_ALL(Cfg)

  esk_idc_req_t req;
  esk_idc_rsp_t rsp;

  assign req   = req_i;
  assign rsp_o = rsp;

  esk_idc #(
      .Cfg      (Cfg),
      .idc_req_t(esk_idc_req_t),
      .idc_rsp_t(esk_idc_rsp_t)
  ) i_idc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .idc_pend_i        (idc_pend_i),
      .idc_hart_i        (idc_hart_i),
      .idc_prio_i        (idc_prio_i),
      .dom_ie_i          (dom_ie_i),
      .src_cfg_wr_valid_i(src_cfg_wr_valid_i),
      .src_cfg_wr_src_i  (src_cfg_wr_src_i),
      .dom_cfg_wr_i      (dom_cfg_wr_i),
      .req_i             (req),
      .req_valid_i       (req_valid_i),
      .req_ready_o       (req_ready_o),
      .rsp_o             (rsp),
      .rsp_valid_o       (rsp_valid_o),
      .claim_valid_o     (claim_valid_o),
      .claim_src_o       (claim_src_o),
      .idc_meip_o        (idc_meip_o),
      .idc_seip_o        (idc_seip_o),
      .idle_o            (idle_o)
  );

endmodule
`default_nettype wire
