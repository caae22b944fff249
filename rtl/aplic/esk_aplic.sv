`default_nettype none
// esk_aplic: the APLIC domain block: the root machine domain and its child domains.
//
// Function: AXI4 slave of the domain regions and the control and status page (esk_aplic_axi);
// page accesses go to the csp port, domain accesses to the register pipeline (esk_aplic_regs),
// which forwards IDC registers to the idc port; per-source owner, SM, pending and enable with
// the pending rules of both delivery modes (esk_aplic_src); domaincfg, msiaddrcfg and genmsi
// (esk_aplic_dom); the target array in a RAM shared with the notifier, and the direct-mode
// target view in flops beside it (esk_aplic_target).
// Latency: rect_rise_i in t sets pending, msi_pend_o and idc_pend_o at the end of t; the
// notifier's offer, msi_repend and idc_claim in t act at the end of t. A target read accepted
// in t answers in t + 1. Register reads take 5 cycles (target reads, IDC accesses 7 and more)
// plus the front end's decode and R cycles.
// Handshakes: AXI4 on the slave; tgt_rd valid/ready, in-order responses always accepted;
// genmsi valid/ready; idc valid/ready, response one cycle after acceptance; csp valid/ready,
// one access in flight, response valid a cycle or more later. After src_cfg_wr_valid_o or
// dom_cfg_wr_o in t, msi_pend_o, idc_pend_o, idc_hart_o, idc_prio_o and target reads from t + 1
// on reflect the new configuration. src_mode_chg_o marks the first cycle of a new SM or owner.
module esk_aplic #(
    parameter  esk_pkg::esk_cfg_t Cfg          = esk_pkg::EskCfgTensorArray,
    parameter  type               axi_req_t    = esk_pkg::axi_req_t,
    parameter  type               axi_rsp_t    = esk_pkg::axi_rsp_t,
    parameter  type               tgt_rd_req_t = logic,
    parameter  type               tgt_rd_rsp_t = logic,
    parameter  type               genmsi_req_t = logic,
    parameter  type               idc_req_t    = logic,
    parameter  type               idc_rsp_t    = logic,
    parameter  type               csp_req_t    = logic,
    parameter  type               csp_rsp_t    = logic,
    // Derived, do not override.
    localparam int unsigned       NumSources   = Cfg.NumSources,
    localparam int unsigned       NumDomains   = Cfg.NumDomains,
    localparam int unsigned       SrcW         = esk_pkg::src_w(Cfg),
    localparam int unsigned       DomW         = esk_pkg::dom_w(Cfg),
    localparam int unsigned       IdcW         = esk_pkg::idc_hart_w(Cfg),
    localparam int unsigned       IprioW       = Cfg.IprioBits
) (
    input  logic                                    clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // AXI4 slave of the domain regions
    input  axi_req_t                                axi_req_i,
    output axi_rsp_t                                axi_rsp_o,
    // Gateway: rectified inputs (registered there), the owner's SM and its change pulse
    input  logic                   [  NumSources:0] rect_level_i,
    input  logic                   [  NumSources:0] rect_rise_i,
    output esk_pkg::esk_sm_e                        src_mode_o            [NumSources:0],
    output logic                   [  NumSources:0] src_mode_chg_o,
    // Notifier: eligibility per domain and per domain any source eligible, registered
    output logic                   [  NumSources:0] msi_pend_o            [  NumDomains],
    output logic                   [NumDomains-1:0] msi_pend_any_o,
    // Notifier: target reads
    input  tgt_rd_req_t                             tgt_rd_req_i,
    input  logic                                    tgt_rd_valid_i,
    output logic                                    tgt_rd_ready_o,
    output tgt_rd_rsp_t                             tgt_rd_rsp_o,
    output logic                                    tgt_rd_rsp_valid_o,
    // Notifier: address configuration, domain IE and DM, configuration-change pulses
    output esk_pkg::msi_addr_cfg_t                  msi_addr_cfg_o,
    output logic                   [NumDomains-1:0] dom_ie_o,
    output logic                   [NumDomains-1:0] dom_dm_o,
    output logic                                    src_cfg_wr_valid_o,
    output logic                   [      SrcW-1:0] src_cfg_wr_src_o,
    output logic                   [NumDomains-1:0] dom_cfg_wr_o,
    // Notifier: genmsi
    output genmsi_req_t                             genmsi_req_o,
    output logic                                    genmsi_valid_o,
    input  logic                                    genmsi_ready_i,
    input  logic                   [NumDomains-1:0] genmsi_done_i,
    // Notifier: the issue stage's offer (the commit point): the offered source clears its
    // pending bit where it is still eligible in the offered domain; the registered notice of
    // the commit one cycle later (checked against this block's commit)
    input  logic                                    msi_offer_valid_i,
    input  logic                   [      SrcW-1:0] msi_offer_src_i,
    input  logic                   [  NumSources:0] msi_offer_src_onehot_i,
    input  logic                   [NumDomains-1:0] msi_offer_dom_onehot_i,
    input  logic                                    msi_sent_valid_i,
    input  logic                   [      SrcW-1:0] msi_sent_src_i,
    // Notifier: an external message of a source was not delivered; sets its pending bit again
    input  logic                                    msi_repend_valid_i,
    input  logic                   [      SrcW-1:0] msi_repend_src_i,
    input  logic                   [      DomW-1:0] msi_repend_dom_i,
    // IDCs: direct-mode eligibility per domain and the direct-mode target view per source,
    // registered
    output logic                   [  NumSources:0] idc_pend_o            [  NumDomains],
    output logic                   [      IdcW-1:0] idc_hart_o            [NumSources:0],
    output logic                   [    IprioW-1:0] idc_prio_o            [NumSources:0],
    // IDCs: register access of the IDC area, response one cycle after acceptance
    output idc_req_t                                idc_req_o,
    output logic                                    idc_valid_o,
    input  logic                                    idc_ready_i,
    input  idc_rsp_t                                idc_rsp_i,
    input  logic                                    idc_rsp_valid_i,
    // IDCs: a claimi read took source idc_claim_src_i; clears its pending bit (direct mode)
    input  logic                                    idc_claim_valid_i,
    input  logic                   [      SrcW-1:0] idc_claim_src_i,
    // Control and status page: one access in flight
    output csp_req_t                                csp_req_o,
    output logic                                    csp_valid_o,
    input  logic                                    csp_ready_i,
    input  csp_rsp_t                                csp_rsp_i,
    input  logic                                    csp_rsp_valid_i,
    // Per-source state for status units (the IDCs use idc_pend_o)
    output logic                   [  NumSources:0] pending_o,
    output logic                   [  NumSources:0] enable_o,
    output logic                   [      DomW-1:0] owner_o               [NumSources:0],
    // Status: the target RAM sweep has finished; no register access is in progress
    output logic                                    init_done_o,
    output logic                                    idle_o
);

  localparam int unsigned NumWords = (NumSources + 32) / 32;
  localparam int unsigned WordW = esk_pkg::bits_for(NumWords);
  localparam int unsigned HartIdxW = esk_pkg::HartIndexW;
  localparam int unsigned EiidW = esk_pkg::EiidW;

  // ---------------------------------------------------------------------------------------------
  // AXI front end
  // ---------------------------------------------------------------------------------------------
  logic            acc_valid;
  logic            acc_ready;
  logic            acc_csp;
  logic [DomW-1:0] acc_dom;
  logic            acc_we;
  logic [    12:0] acc_off;
  logic [    31:0] acc_wdata;
  logic            acc_rsp_valid;
  logic [    31:0] acc_rsp_rdata;
  logic            axi_idle;
  logic            regs_idle;
  logic            regs_valid;
  logic            regs_ready;
  logic            regs_rsp_valid;
  logic [    31:0] regs_rsp_rdata;

  esk_aplic_axi #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) i_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axi_req_i      (axi_req_i),
      .axi_rsp_o      (axi_rsp_o),
      .acc_valid_o    (acc_valid),
      .acc_ready_i    (acc_ready),
      .acc_dom_o      (acc_dom),
      .acc_csp_o      (acc_csp),
      .acc_we_o       (acc_we),
      .acc_off_o      (acc_off),
      .acc_wdata_o    (acc_wdata),
      .acc_rsp_valid_i(acc_rsp_valid),
      .acc_rsp_rdata_i(acc_rsp_rdata),
      .idle_o         (axi_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Access steering: the control and status page to the csp port, domain regions to the
  // register pipeline. The front end has one access in flight, so the responses cannot collide.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_csp_req
    csp_req_o       = '0;
    csp_req_o.we    = acc_we;
    csp_req_o.word  = acc_off[esk_pkg::CspWordW-1:0];
    csp_req_o.wdata = acc_wdata;
  end

  assign csp_valid_o   = acc_valid & acc_csp;
  assign regs_valid    = acc_valid & ~acc_csp;
  assign acc_ready     = acc_csp ? csp_ready_i : regs_ready;
  assign acc_rsp_valid = regs_rsp_valid | csp_rsp_valid_i;
  assign acc_rsp_rdata = csp_rsp_valid_i ? csp_rsp_i.rdata : regs_rsp_rdata;

  // ---------------------------------------------------------------------------------------------
  // Register access pipeline
  // ---------------------------------------------------------------------------------------------
  logic                                                  src_rd_en;
  logic                   [     WordW-1:0]               src_rd_word;
  logic                   [          31:0][    DomW-1:0] src_rd_owner;
  esk_pkg::esk_sm_e       [          31:0]               src_rd_sm;
  logic                   [          31:0]               src_rd_pending;
  logic                   [          31:0]               src_rd_enable;
  logic                   [          31:0]               src_rd_rect;
  logic                                                  op_set_ip;
  logic                                                  op_clr_ip;
  logic                                                  op_set_ie;
  logic                                                  op_clr_ie;
  logic                                                  op_cfg;
  logic                   [      DomW-1:0]               op_dom;
  logic                   [  NumWords-1:0]               op_word_sel;
  logic                   [          31:0]               op_mask;
  logic                   [      DomW-1:0]               op_owner;
  esk_pkg::esk_sm_e                                      op_sm;
  logic                                                  op_clr_pending;
  logic                                                  op_clr_enable;
  logic                                                  op_chg;
  logic                                                  dom_wr_domaincfg;
  logic                                                  dom_wr_mmsiaddrcfg;
  logic                                                  dom_wr_mmsiaddrcfgh;
  logic                                                  dom_wr_smsiaddrcfg;
  logic                                                  dom_wr_smsiaddrcfgh;
  logic                                                  dom_wr_genmsi;
  logic                   [      DomW-1:0]               dom_wr_dom;
  logic                   [          31:0]               dom_wr_data;
  logic                   [NumDomains-1:0]               dom_ie;
  logic                   [NumDomains-1:0]               dom_dm;
  logic                   [NumDomains-1:0]               dom_ie_nxt;
  logic                   [NumDomains-1:0]               dom_dm_nxt;
  esk_pkg::msi_addr_cfg_t                                msi_addr_cfg;
  logic                                                  msi_lock;
  logic                   [NumDomains-1:0]               genmsi_busy;
  logic                   [NumDomains-1:0][HartIdxW-1:0] genmsi_hart;
  logic                   [NumDomains-1:0][   EiidW-1:0] genmsi_eiid;
  logic                                                  ram_req;
  logic                                                  ram_we;
  logic                   [      SrcW-1:0]               ram_src;
  logic                   [          31:0]               ram_wdata;
  logic                                                  ram_gnt;
  logic                   [          31:0]               ram_rdata;
  logic                   [      DomW-1:0]               idc_req_dom;
  logic                   [      IdcW-1:0]               idc_req_idc;
  logic                   [           2:0]               idc_req_word;
  logic                                                  idc_req_we;
  logic                   [          31:0]               idc_req_wdata;

  esk_aplic_regs #(
      .Cfg(Cfg)
  ) i_regs (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .acc_valid_i          (regs_valid),
      .acc_ready_o          (regs_ready),
      .acc_dom_i            (acc_dom),
      .acc_we_i             (acc_we),
      .acc_off_i            (acc_off),
      .acc_wdata_i          (acc_wdata),
      .acc_rsp_valid_o      (regs_rsp_valid),
      .acc_rsp_rdata_o      (regs_rsp_rdata),
      .src_rd_en_o          (src_rd_en),
      .src_rd_word_o        (src_rd_word),
      .src_rd_owner_i       (src_rd_owner),
      .src_rd_sm_i          (src_rd_sm),
      .src_rd_pending_i     (src_rd_pending),
      .src_rd_enable_i      (src_rd_enable),
      .src_rd_rect_i        (src_rd_rect),
      .op_set_ip_o          (op_set_ip),
      .op_clr_ip_o          (op_clr_ip),
      .op_set_ie_o          (op_set_ie),
      .op_clr_ie_o          (op_clr_ie),
      .op_cfg_o             (op_cfg),
      .op_dom_o             (op_dom),
      .op_word_sel_o        (op_word_sel),
      .op_mask_o            (op_mask),
      .op_owner_o           (op_owner),
      .op_sm_o              (op_sm),
      .op_clr_pending_o     (op_clr_pending),
      .op_clr_enable_o      (op_clr_enable),
      .op_chg_o             (op_chg),
      .dom_wr_domaincfg_o   (dom_wr_domaincfg),
      .dom_wr_mmsiaddrcfg_o (dom_wr_mmsiaddrcfg),
      .dom_wr_mmsiaddrcfgh_o(dom_wr_mmsiaddrcfgh),
      .dom_wr_smsiaddrcfg_o (dom_wr_smsiaddrcfg),
      .dom_wr_smsiaddrcfgh_o(dom_wr_smsiaddrcfgh),
      .dom_wr_genmsi_o      (dom_wr_genmsi),
      .dom_wr_dom_o         (dom_wr_dom),
      .dom_wr_data_o        (dom_wr_data),
      .dom_ie_i             (dom_ie),
      .dom_dm_i             (dom_dm),
      .msi_addr_cfg_i       (msi_addr_cfg),
      .msi_lock_i           (msi_lock),
      .genmsi_busy_i        (genmsi_busy),
      .genmsi_hart_i        (genmsi_hart),
      .genmsi_eiid_i        (genmsi_eiid),
      .ram_req_o            (ram_req),
      .ram_we_o             (ram_we),
      .ram_src_o            (ram_src),
      .ram_wdata_o          (ram_wdata),
      .ram_gnt_i            (ram_gnt),
      .ram_rdata_i          (ram_rdata),
      .idc_valid_o          (idc_valid_o),
      .idc_ready_i          (idc_ready_i),
      .idc_dom_o            (idc_req_dom),
      .idc_idc_o            (idc_req_idc),
      .idc_word_o           (idc_req_word),
      .idc_we_o             (idc_req_we),
      .idc_wdata_o          (idc_req_wdata),
      .idc_rsp_valid_i      (idc_rsp_valid_i),
      .idc_rsp_rdata_i      (idc_rsp_i.rdata),
      .src_cfg_wr_valid_o   (src_cfg_wr_valid_o),
      .src_cfg_wr_src_o     (src_cfg_wr_src_o),
      .idle_o               (regs_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Per-domain registers
  // ---------------------------------------------------------------------------------------------
  esk_aplic_dom #(
      .Cfg         (Cfg),
      .genmsi_req_t(genmsi_req_t)
  ) i_dom (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_domaincfg_i   (dom_wr_domaincfg),
      .wr_mmsiaddrcfg_i (dom_wr_mmsiaddrcfg),
      .wr_mmsiaddrcfgh_i(dom_wr_mmsiaddrcfgh),
      .wr_smsiaddrcfg_i (dom_wr_smsiaddrcfg),
      .wr_smsiaddrcfgh_i(dom_wr_smsiaddrcfgh),
      .wr_genmsi_i      (dom_wr_genmsi),
      .wr_dom_i         (dom_wr_dom),
      .wr_data_i        (dom_wr_data),
      .dom_ie_o         (dom_ie),
      .dom_dm_o         (dom_dm),
      .dom_ie_nxt_o     (dom_ie_nxt),
      .dom_dm_nxt_o     (dom_dm_nxt),
      .msi_addr_cfg_o   (msi_addr_cfg),
      .msi_lock_o       (msi_lock),
      .genmsi_busy_o    (genmsi_busy),
      .genmsi_hart_o    (genmsi_hart),
      .genmsi_eiid_o    (genmsi_eiid),
      .dom_cfg_wr_o     (dom_cfg_wr_o),
      .genmsi_req_o     (genmsi_req_o),
      .genmsi_valid_o   (genmsi_valid_o),
      .genmsi_ready_i   (genmsi_ready_i),
      .genmsi_done_i    (genmsi_done_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Per-source state
  // ---------------------------------------------------------------------------------------------
  esk_pkg::esk_sm_e [  NumSources:0]               src_mode;
  logic             [NumDomains-1:0][NumSources:0] msi_pend;
  logic             [NumDomains-1:0][NumSources:0] idc_pend;
  logic             [  NumSources:0][    DomW-1:0] owner;
  logic             [  NumSources:0][    IdcW-1:0] idc_hart;
  logic             [  NumSources:0]               idc_fits;
  logic             [  NumSources:0][  IprioW-1:0] idc_prio;

  esk_aplic_src #(
      .Cfg(Cfg)
  ) i_src (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .rect_level_i          (rect_level_i),
      .rect_rise_i           (rect_rise_i),
      .src_mode_o            (src_mode),
      .src_mode_chg_o        (src_mode_chg_o),
      .msi_pend_o            (msi_pend),
      .msi_pend_any_o        (msi_pend_any_o),
      .msi_offer_valid_i     (msi_offer_valid_i),
      .msi_offer_src_i       (msi_offer_src_i),
      .msi_offer_src_onehot_i(msi_offer_src_onehot_i),
      .msi_offer_dom_onehot_i(msi_offer_dom_onehot_i),
      .msi_sent_valid_i      (msi_sent_valid_i),
      .msi_sent_src_i        (msi_sent_src_i),
      .src_cfg_wr_valid_i    (src_cfg_wr_valid_o),
      .src_cfg_wr_src_i      (src_cfg_wr_src_o),
      .dom_cfg_wr_i          (dom_cfg_wr_o),
      .msi_repend_valid_i    (msi_repend_valid_i),
      .msi_repend_src_i      (msi_repend_src_i),
      .msi_repend_dom_i      (msi_repend_dom_i),
      .idc_pend_o            (idc_pend),
      .idc_claim_valid_i     (idc_claim_valid_i),
      .idc_claim_src_i       (idc_claim_src_i),
      .idc_hart_i            (idc_hart),
      .idc_fits_i            (idc_fits),
      .dom_ie_i              (dom_ie),
      .dom_dm_i              (dom_dm),
      .dom_ie_nxt_i          (dom_ie_nxt),
      .dom_dm_nxt_i          (dom_dm_nxt),
      .op_set_ip_i           (op_set_ip),
      .op_clr_ip_i           (op_clr_ip),
      .op_set_ie_i           (op_set_ie),
      .op_clr_ie_i           (op_clr_ie),
      .op_cfg_i              (op_cfg),
      .op_dom_i              (op_dom),
      .op_word_sel_i         (op_word_sel),
      .op_mask_i             (op_mask),
      .op_owner_i            (op_owner),
      .op_sm_i               (op_sm),
      .op_clr_pending_i      (op_clr_pending),
      .op_clr_enable_i       (op_clr_enable),
      .op_chg_i              (op_chg),
      .rd_en_i               (src_rd_en),
      .rd_word_i             (src_rd_word),
      .rd_owner_o            (src_rd_owner),
      .rd_sm_o               (src_rd_sm),
      .rd_pending_o          (src_rd_pending),
      .rd_enable_o           (src_rd_enable),
      .rd_rect_o             (src_rd_rect),
      .pending_o             (pending_o),
      .enable_o              (enable_o),
      .owner_o               (owner)
  );

  // ---------------------------------------------------------------------------------------------
  // Target array
  // ---------------------------------------------------------------------------------------------
  esk_aplic_target #(
      .Cfg         (Cfg),
      .tgt_rd_req_t(tgt_rd_req_t),
      .tgt_rd_rsp_t(tgt_rd_rsp_t)
  ) i_target (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (init_done_o),
      .tgt_rd_req_i      (tgt_rd_req_i),
      .tgt_rd_valid_i    (tgt_rd_valid_i),
      .tgt_rd_ready_o    (tgt_rd_ready_o),
      .tgt_rd_rsp_o      (tgt_rd_rsp_o),
      .tgt_rd_rsp_valid_o(tgt_rd_rsp_valid_o),
      .reg_req_i         (ram_req),
      .reg_we_i          (ram_we),
      .reg_src_i         (ram_src),
      .reg_wdata_i       (ram_wdata),
      .reg_gnt_o         (ram_gnt),
      .reg_rdata_o       (ram_rdata),
      .idc_hart_o        (idc_hart),
      .idc_fits_o        (idc_fits),
      .idc_prio_o        (idc_prio)
  );

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  for (genvar i = 0; i <= NumSources; i++) begin : gen_src_out
    assign src_mode_o[i] = src_mode[i];
    assign owner_o[i]    = owner[i];
    assign idc_hart_o[i] = idc_hart[i];
    assign idc_prio_o[i] = idc_prio[i];
  end

  for (genvar d = 0; d < NumDomains; d++) begin : gen_dom_out
    assign msi_pend_o[d] = msi_pend[d];
    assign idc_pend_o[d] = idc_pend[d];
  end

  always_comb begin : p_idc_req
    idc_req_o       = '0;
    idc_req_o.dom   = idc_req_dom;
    idc_req_o.idc   = idc_req_idc;
    idc_req_o.word  = idc_req_word;
    idc_req_o.we    = idc_req_we;
    idc_req_o.wdata = idc_req_wdata;
  end

  assign msi_addr_cfg_o = msi_addr_cfg;
  assign dom_ie_o       = dom_ie;
  assign dom_dm_o       = dom_dm;
  assign idle_o         = axi_idle & regs_idle;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_aplic %m: illegal configuration: %s", CfgError);
    end
    if ($bits(
            idc_req_o.idc
        ) != IdcW || $bits(
            idc_req_o.dom
        ) != DomW || $bits(
            idc_rsp_i.rdata
        ) != 32) begin
      $fatal(1, "esk_aplic %m: idc_req_t/idc_rsp_t do not match the configuration");
    end
    if ($bits(csp_req_o.word) != esk_pkg::CspWordW || $bits(csp_rsp_i.rdata) != 32) begin
      $fatal(1, "esk_aplic %m: csp_req_t/csp_rsp_t do not match the package");
    end
  end

`ifndef SYNTHESIS
  // Checker view: sources whose SM rectifies the input (edge and level modes); a status page
  // access accepted and not yet answered.
  logic [NumSources:0] chk_rectifying;
  logic                chk_csp_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_csp
    if (!rst_ni) begin
      chk_csp_busy_q <= 1'b0;
    end else if (csp_valid_o && csp_ready_i) begin
      chk_csp_busy_q <= 1'b1;
    end else if (csp_rsp_valid_i) begin
      chk_csp_busy_q <= 1'b0;
    end
  end

  always_comb begin : p_chk
    for (int unsigned i = 0; i <= NumSources; i++) begin
      chk_rectifying[i] = src_mode[i][2];
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // AXI handshakes: valid held and payload stable until ready, on every channel. AW, W and AR
  // check the manager; B and R check this slave.
  esk_axi_handshake_chk #(
      .axi_req_t       (axi_req_t),
      .axi_rsp_t       (axi_rsp_t),
      .CheckManager    (1'b1),
      .CheckSubordinate(1'b1),
      .ReadChannels    (1'b1)
  ) i_axi_chk (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .axi_req_i(axi_req_i),
      .axi_rsp_i(axi_rsp_o)
  );
  // Notifier and genmsi handshakes.
  a_tgt_rd_stable :
  assert property (tgt_rd_valid_i && !tgt_rd_ready_o |=> tgt_rd_valid_i && $stable(tgt_rd_req_i));
  a_genmsi_stable :
  assert property (genmsi_valid_o && !genmsi_ready_i |=> genmsi_valid_o && $stable(genmsi_req_o));
  // Control and status page port: valid held and payload stable until ready; one access in
  // flight; a response only for an accepted access, at least one cycle after it; the two
  // access targets answer one at a time.
  a_csp_stable :
  assert property (csp_valid_o && !csp_ready_i |=> csp_valid_o && $stable(csp_req_o));
  a_csp_one_in_flight :
  assert property (chk_csp_busy_q |-> !csp_valid_o);
  a_csp_rsp_expected :
  assert property (csp_rsp_valid_i |-> chk_csp_busy_q);
  a_rsp_onehot0 :
  assert property ($onehot0({regs_rsp_valid, csp_rsp_valid_i}));
  a_acc_onehot0 :
  assert property ($onehot0({csp_valid_o, regs_valid, idc_valid_o}));
  // IDC claims and notifier re-pends name existing sources (also checked in esk_aplic_src).
  a_idc_claim_known :
  assert property (idc_claim_valid_i |-> !$isunknown(idc_claim_src_i));
  a_repend_known :
  assert property (msi_repend_valid_i |-> !$isunknown({msi_repend_src_i, msi_repend_dom_i}));
  // Gateway contract: no rectified value for a source that does not rectify (Inactive,
  // Detached), outside the first cycle of a new mode. A rising edge may come with a low level:
  // an edge the always-on slice recorded while the fabric clock was stopped is handed over even
  // when the input has fallen again since.
  a_gateway_rect_mode :
  assert property (((rect_level_i | rect_rise_i) & ~src_mode_chg_o & ~chk_rectifying) == '0);
  // Ownership consistency: a source is eligible in one domain at most (also checked per source
  // in esk_aplic_src).
  for (genvar d = 0; d < NumDomains; d++) begin : gen_chk_dom
    for (genvar e = d + 1; e < NumDomains; e++) begin : gen_chk_pair
      a_pend_exclusive :
      assert property ((msi_pend[d] & msi_pend[e]) == '0);
    end
    a_pend_owner :
    assert property ((msi_pend[d] & ~enable_o) == '0);
    a_idc_pend_enabled :
    assert property ((idc_pend[d] & ~(enable_o & pending_o)) == '0);
    // Eligible in direct mode only while the domain's DM is 0.
    a_idc_pend_dm :
    assert property (dom_dm_o[d] |-> idc_pend[d] == '0);
  end
  // Known outputs after reset.
  a_known :
  assert property (!$isunknown(
      {
        axi_rsp_o.aw_ready,
        axi_rsp_o.w_ready,
        axi_rsp_o.b_valid,
        axi_rsp_o.ar_ready,
        axi_rsp_o.r_valid,
        src_mode,
        src_mode_chg_o,
        msi_pend,
        msi_pend_any_o,
        idc_pend,
        idc_hart,
        idc_prio,
        idc_valid_o,
        csp_valid_o,
        tgt_rd_ready_o,
        tgt_rd_rsp_valid_o,
        msi_addr_cfg_o,
        dom_ie_o,
        dom_dm_o,
        src_cfg_wr_valid_o,
        dom_cfg_wr_o,
        genmsi_valid_o,
        pending_o,
        enable_o,
        owner,
        init_done_o,
        idle_o
      }
  ));
  a_cfg_wr_src_known :
  assert property (src_cfg_wr_valid_o |-> !$isunknown(src_cfg_wr_src_o));
  a_tgt_rsp_known :
  assert property (tgt_rd_rsp_valid_o |-> !$isunknown(tgt_rd_rsp_o));
  a_genmsi_known :
  assert property (genmsi_valid_o |-> !$isunknown(genmsi_req_o));
  a_csp_req_known :
  assert property (csp_valid_o |-> !$isunknown(csp_req_o));
  a_csp_rsp_known :
  assert property (csp_rsp_valid_i |-> !$isunknown(csp_rsp_i));
  a_idc_rsp_known :
  assert property (idc_rsp_valid_i |-> !$isunknown(idc_rsp_i));
  a_b_known :
  assert property (axi_rsp_o.b_valid |-> !$isunknown(axi_rsp_o.b));
  a_r_known :
  assert property (axi_rsp_o.r_valid |-> !$isunknown(axi_rsp_o.r));
`endif

endmodule
`default_nettype wire
