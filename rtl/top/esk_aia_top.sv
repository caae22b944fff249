// esk_aia_top: the Esker-AIA interrupt subsystem.
//
// Function: a four-domain APLIC for the wired sources, per-hart IMSIC interrupt files held in
//   the block (machine, supervisor and guest files), an AXI4 MSI aperture, an AXI4 MSI master
//   for targets outside the block, and a direct internal channel from the APLIC to the block's
//   own files. See the architecture specification for every unit and interface.
// Clocks: clk_fabric_i (all units), clk_hart_i[c] (cluster c's CSR crossings and line
//   synchronizers), clk_aon_i (always-on slice: input activity, Q-channel, wake). All three are
//   asynchronous; each reset is asserted asynchronously and released in its own domain.
// Latency (tensor-array, idle): MSI handshake to meip/seip within 6 fabric + 3 hart cycles;
//   wired edge to IMSIC pending within 14 fabric cycles; claim response within 8 hart cycles.
//   Each AXI port passes an AXI4 register slice: one fabric cycle in each direction, included.
// Handshakes: AXI4 on the three AXI ports; valid/ready both ways on each hart's CSR port with
//   one access outstanding; AMBA Low Power Interface Q-channel; a four-phase wake request /
//   acknowledge pair per cluster.
`default_nettype none

`include "esk_cfg_default.svh"
`include "esk_typedef.svh"

module esk_aia_top #(
    parameter esk_pkg::esk_cfg_t Cfg       = `ESK_DEFAULT_CFG,
    parameter type               axi_req_t = esk_pkg::axi_req_t,
    parameter type               axi_rsp_t = esk_pkg::axi_rsp_t,
    parameter type               csr_req_t = esk_pkg::csr_req_t,
    parameter type               csr_rsp_t = esk_pkg::csr_rsp_t
) (
    // Clocks and resets
    input logic                       clk_fabric_i,   // fabric clock
    input logic                       rst_fabric_ni,  // fabric reset, asynchronous
    input logic [Cfg.NumClusters-1:0] clk_hart_i,     // each cluster's hart clock
    // Also sampled by the reset synchronizers' assertions (the CSR channel's own synchronizer of
    // each cluster reset), which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic [Cfg.NumClusters-1:0] rst_hart_ni,    // each cluster's reset, asynchronous
    /* verilator lint_on SYNCASYNCNET */
    input logic                       clk_aon_i,      // always-on clock
    input logic                       rst_aon_ni,     // always-on reset, asynchronous
    input logic                       test_en_i,      // scan test: clock gates open

    // IMSIC aperture: AXI4 subordinate, 64-bit, 8-bit IDs
    input  axi_req_t imsic_axi_req_i,
    output axi_rsp_t imsic_axi_rsp_o,

    // APLIC domain regions: AXI4 subordinate, 64-bit
    input  axi_req_t aplic_axi_req_i,
    output axi_rsp_t aplic_axi_rsp_o,

    // MSIs to targets outside the block: AXI4 manager, 64-bit
    output axi_req_t msi_axi_req_o,
    input  axi_rsp_t msi_axi_rsp_i,

    // Wired interrupt sources: irq_i[k] is source k + 1, asynchronous
    input logic [Cfg.NumSources-1:0] irq_i,

    // Hart ports, each in its cluster's hart clock
    input csr_req_t hart_csr_req_i[Cfg.NumHarts],
    input logic [Cfg.NumHarts-1:0] hart_csr_req_valid_i,
    output logic [Cfg.NumHarts-1:0] hart_csr_req_ready_o,
    output csr_rsp_t hart_csr_rsp_o[Cfg.NumHarts],
    output logic [Cfg.NumHarts-1:0] hart_csr_rsp_valid_o,
    input logic [Cfg.NumHarts-1:0] hart_csr_rsp_ready_i,
    output logic [Cfg.NumHarts-1:0] hart_meip_o,  // machine external interrupt
    output logic [Cfg.NumHarts-1:0] hart_seip_o,  // supervisor external interrupt
    output logic [Cfg.NumGuests-1:0] hart_geip_o[Cfg.NumHarts],  // hgeip[NumGuests:1]
    output logic [Cfg.NumHarts-1:0] hart_sgeip_o,  // |(hgeip & hgeie)

    // Q-channel of the block, asynchronous (AMBA Low Power Interface)
    input  logic qreqn_i,
    output logic qacceptn_o,
    output logic qdeny_o,
    output logic qactive_o,

    // Wake request / acknowledge per cluster, always-on domain
    output logic [Cfg.NumClusters-1:0] wake_req_o,
    input  logic [Cfg.NumClusters-1:0] wake_ack_i
);

  `ESK_TYPEDEF_ALL(Cfg)

  localparam int unsigned NumHarts = Cfg.NumHarts;
  localparam int unsigned NumBanks = Cfg.NumBanks;
  localparam int unsigned FilesPerHart = esk_pkg::files_per_hart(Cfg);
  localparam int unsigned IdW = esk_pkg::id_w(Cfg);
  localparam int unsigned SrcW = esk_pkg::src_w(Cfg);
  localparam int unsigned SetTags = esk_pkg::set_tags(Cfg);

  // ---------------------------------------------------------------------------------------------
  // Resets: asynchronous assertion, release synchronized in each domain
  // ---------------------------------------------------------------------------------------------
  logic rst_fabric_n;
  logic rst_aon_n;

  esk_rst_sync i_rst_sync_fabric (
      .clk_i (clk_fabric_i),
      .rst_ni(rst_fabric_ni),
      .rst_no(rst_fabric_n)
  );

  esk_rst_sync i_rst_sync_aon (
      .clk_i (clk_aon_i),
      .rst_ni(rst_aon_ni),
      .rst_no(rst_aon_n)
  );

  // The hart-domain resets are synchronized inside the CSR channel, per cluster.

  // Light-idle gated clocks of the file bank and the MSI notifier (power controller).
  logic     clk_bank;
  logic     clk_notifier;

  // ---------------------------------------------------------------------------------------------
  // AXI port register slices: every AXI port output comes from a flop and no input reaches an
  // output through logic. The units see the ports one cycle later in each direction.
  // ---------------------------------------------------------------------------------------------
  axi_req_t imsic_axi_req;
  axi_rsp_t imsic_axi_rsp;
  axi_req_t aplic_axi_req;
  axi_rsp_t aplic_axi_rsp;
  axi_req_t msi_axi_req;
  axi_rsp_t msi_axi_rsp;
  // Port hold and status of the slices, for the power controller: the two slave ports are held
  // while the controller decides a quiesce request; a transfer still in a slice keeps the
  // quiesce from being accepted.
  logic     port_hold;
  logic     imsic_req_pending;
  logic     aplic_req_pending;
  logic     imsic_port_idle;
  logic     aplic_port_idle;
  logic     msi_port_idle;

  /* verilator lint_off PINCONNECTEMPTY */
  esk_axi_slice #(
      .axi_req_t   (axi_req_t),
      .axi_rsp_t   (axi_rsp_t),
      .ReadChannels(1'b1)
  ) i_imsic_axi_slice (
      .clk_i        (clk_fabric_i),
      .rst_ni       (rst_fabric_n),
      .slv_req_i    (imsic_axi_req_i),
      .slv_rsp_o    (imsic_axi_rsp_o),
      .mst_req_o    (imsic_axi_req),
      .mst_rsp_i    (imsic_axi_rsp),
      .hold_i       (port_hold),
      .req_pending_o(imsic_req_pending),
      .idle_o       (imsic_port_idle)
  );

  esk_axi_slice #(
      .axi_req_t   (axi_req_t),
      .axi_rsp_t   (axi_rsp_t),
      .ReadChannels(1'b1)
  ) i_aplic_axi_slice (
      .clk_i        (clk_fabric_i),
      .rst_ni       (rst_fabric_n),
      .slv_req_i    (aplic_axi_req_i),
      .slv_rsp_o    (aplic_axi_rsp_o),
      .mst_req_o    (aplic_axi_req),
      .mst_rsp_i    (aplic_axi_rsp),
      .hold_i       (port_hold),
      .req_pending_o(aplic_req_pending),
      .idle_o       (aplic_port_idle)
  );

  // The MSI manager port never reads: its read channels are constant ties.
  esk_axi_slice #(
      .axi_req_t   (axi_req_t),
      .axi_rsp_t   (axi_rsp_t),
      .ReadChannels(1'b0)
  ) i_msi_axi_slice (
      .clk_i        (clk_fabric_i),
      .rst_ni       (rst_fabric_n),
      .slv_req_i    (msi_axi_req),
      .slv_rsp_o    (msi_axi_rsp),
      .mst_req_o    (msi_axi_req_o),
      .mst_rsp_i    (msi_axi_rsp_i),
      .hold_i       (1'b0),
      .req_pending_o(),
      .idle_o       (msi_port_idle)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------------------------
  // Inter-unit signals
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumSources = Cfg.NumSources;
  localparam int unsigned NumDomains = Cfg.NumDomains;
  localparam int unsigned NumGuests = Cfg.NumGuests;
  localparam int unsigned MsiInFlight = Cfg.MsiInFlight;

  // MSI ingress (the heads of its per-bank set queues) to file bank port 0, per bank
  logic [SetTags-1:0] ingress_set_done;
  logic ingress_idle;
  esk_set_req_t bank_set0_req[NumBanks];
  logic [NumBanks-1:0] bank_set0_valid;
  logic [NumBanks-1:0] bank_set0_ready;

  // Delivery router to file bank port 1 (direct channel)
  esk_set_req_t direct_set_req;
  logic direct_set_valid;
  logic direct_set_credit;
  logic [SetTags-1:0] direct_set_done;

  // CSR channel to file bank and top-identity engine
  esk_bank_csr_req_t bank_csr_req[NumBanks];
  logic [NumBanks-1:0] bank_csr_valid;
  logic [NumBanks-1:0] bank_csr_ready;
  esk_claim_req_t bank_claim_req;
  logic bank_claim_valid;
  logic [NumBanks-1:0] bank_claim_ready;
  logic [NumHarts-1:0] bank_claim_done;
  esk_bank_csr_rsp_t bank_csr_rsp;
  logic bank_csr_rsp_valid;
  esk_ireg_req_t ireg_req;
  logic ireg_valid;
  esk_ireg_rsp_t ireg_rsp;
  logic ireg_rsp_valid;
  logic claim_valid;
  logic [esk_pkg::hart_w(Cfg)-1:0] claim_hart;
  logic [esk_pkg::file_w(Cfg)-1:0] claim_file;
  logic [Cfg.NumClusters-1:0] cluster_idle;
  // Power hooks of the file bank and the CSR channel: clock requests, gated clocks, the cluster
  // quiesce handshake and the fabric-domain SGEIP of each hart for the wake rule.
  logic bank_clk_req;
  logic bank_clk_busy;  // the file bank's registered clock need
  logic [Cfg.NumClusters-1:0] clk_cluster;
  logic [Cfg.NumClusters-1:0] cluster_clk;  // the power controller's gated cluster clocks
  logic [Cfg.NumClusters-1:0] cluster_clk_req;
  logic [Cfg.NumClusters-1:0] cluster_quiesce_req;
  logic [Cfg.NumClusters-1:0] cluster_quiesce_ack;
  logic [NumHarts-1:0] fab_sgeip;
  logic [NumHarts-1:0] hart_req_active;  // hart clock: request valid with its port open

  localparam int unsigned NumIdcPorts = (Cfg.NumIdcHarts > 0) ? Cfg.NumIdcHarts : 1;
  // IDC lines of the IDC harts, for the top-identity engine's eidelivery hand-off
  logic [NumIdcPorts-1:0] idc_meip;
  logic [NumIdcPorts-1:0] idc_seip;

  // File bank and top-identity engine
  esk_row_evt_t row_evt[NumBanks];
  logic row_evt_valid[NumBanks];
  esk_row_evt_t [NumBanks-1:0] row_evt_packed;
  logic [NumBanks-1:0] row_evt_valid_packed;
  esk_rescan_req_t rescan_req;
  logic rescan_valid;
  logic rescan_ready;
  logic [NumBanks-1:0] rescan_free;
  logic bank_init_done;
  logic bank_idle;
  logic [NumHarts-1:0][FilesPerHart-1:0][IdW-1:0] top_id;
  logic [NumHarts-1:0][FilesPerHart-1:0] top_busy;
  logic [NumHarts-1:0] fab_meip;
  logic [NumHarts-1:0] fab_seip;
  logic [NumHarts-1:0][NumGuests-1:0] fab_geip;
  logic [FilesPerHart-1:0][IdW-1:0] top_id_per_hart[NumHarts];
  logic [FilesPerHart-1:0] top_busy_per_hart[NumHarts];
  logic [NumGuests-1:0] fab_geip_per_hart[NumHarts];
  logic top_idle;

  // Gateway and APLIC
  esk_pkg::esk_sm_e src_mode[NumSources:0];
  logic [NumSources:0] src_mode_chg;
  logic [NumSources:0] rect_level;
  logic [NumSources:0] rect_rise;
  logic gw_arm;
  logic gw_freeze;
  logic gw_activity;
  logic gw_activity_next;
  logic gw_recording;
  logic gw_resume;
  logic gw_wait_resume;

  // APLIC and MSI notifier
  logic [NumSources:0] msi_pend[NumDomains];
  esk_tgt_rd_req_t tgt_rd_req;
  logic tgt_rd_valid;
  logic tgt_rd_ready;
  esk_tgt_rd_rsp_t tgt_rd_rsp;
  logic tgt_rd_rsp_valid;
  esk_pkg::msi_addr_cfg_t msi_addr_cfg;
  logic [NumDomains-1:0] dom_ie;
  logic [NumDomains-1:0] dom_dm;
  logic src_cfg_wr_valid;
  logic [SrcW-1:0] src_cfg_wr_src;
  logic [NumDomains-1:0] dom_cfg_wr;
  esk_genmsi_req_t genmsi_req;
  logic genmsi_valid;
  logic genmsi_ready;
  logic [NumDomains-1:0] genmsi_done;
  logic [NumDomains-1:0] msi_pend_any;
  logic msi_offer_valid;
  logic [SrcW-1:0] msi_offer_src;
  logic [NumSources:0] msi_offer_src_onehot;
  logic [NumDomains-1:0] msi_offer_dom_onehot;
  logic msi_sent_valid;
  logic [SrcW-1:0] msi_sent_src;
  logic aplic_init_done;
  logic aplic_idle;
  // Per-source state of the APLIC, unused: the IDCs take their eligibility from idc_pend_o.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumSources:0] aplic_pending;
  logic [NumSources:0] aplic_enable;
  logic [esk_pkg::dom_w(Cfg)-1:0] aplic_owner[NumSources:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // MSI notifier and delivery router
  esk_msg_t msg;
  logic msg_valid;
  logic msg_int_ready;
  logic msg_ext_ready;
  logic [MsiInFlight-1:0] msg_done;
  logic notifier_idle;
  esk_msg_t ext_msg;
  logic ext_valid;
  logic ext_ready;
  logic router_idle;
  logic msi_master_idle;
  // AXI MSI master to notifier: completions and timeouts of external messages
  logic ext_cpl_valid;
  logic [esk_pkg::msi_tag_w(Cfg)-1:0] ext_cpl_tag;
  logic [1:0] ext_cpl_resp;
  logic ext_to_valid;
  logic [esk_pkg::msi_tag_w(Cfg)-1:0] ext_to_tag;
  // Notifier records for the control and status page, re-pend for the APLIC, clock request
  logic msi_err_valid;
  esk_msi_err_t msi_err;
  logic route_err_valid;
  esk_route_err_t route_err;
  logic msi_repend_valid;
  logic [SrcW-1:0] msi_repend_src;
  logic [esk_pkg::dom_w(Cfg)-1:0] msi_repend_dom;
  // AXI MSI master to notifier: write slots whose two AXI IDs are held by retired writes
  logic [Cfg.AxiMstOutstanding-1:0] ext_blocked;
  logic notifier_clk_req_state;
  logic notifier_clk_req;
  // Control and status page inputs of the MSI master, at their reset values until the page is
  // built: the configuration's write attributes and no timeout.
  esk_pkg::msi_axattr_t msi_axattr;
  logic [esk_pkg::MsiTimeoutW-1:0] msi_timeout;
  logic gateway_resume_done;

  // ---------------------------------------------------------------------------------------------
  // MSI ingress
  // ---------------------------------------------------------------------------------------------
  esk_msi_ingress #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .set_req_t(esk_set_req_t)
  ) i_msi_ingress (
      .clk_i       (clk_fabric_i),
      .rst_ni      (rst_fabric_n),
      .axi_req_i   (imsic_axi_req),
      .axi_rsp_o   (imsic_axi_rsp),
      .bank_req_o  (bank_set0_req),
      .bank_valid_o(bank_set0_valid),
      .bank_ready_i(bank_set0_ready),
      .set_done_i  (ingress_set_done),
      .idle_o      (ingress_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Interrupt file bank
  // ---------------------------------------------------------------------------------------------
  esk_file_bank #(
      .Cfg           (Cfg),
      .set_req_t     (esk_set_req_t),
      .bank_csr_req_t(esk_bank_csr_req_t),
      .bank_csr_rsp_t(esk_bank_csr_rsp_t),
      .claim_req_t   (esk_claim_req_t),
      .row_evt_t     (esk_row_evt_t),
      .rescan_req_t  (esk_rescan_req_t)
  ) i_file_bank (
      .clk_i          (clk_bank),
      .rst_ni         (rst_fabric_n),
      .set0_req_i     (bank_set0_req),
      .set0_valid_i   (bank_set0_valid),
      .set0_ready_o   (bank_set0_ready),
      .set0_done_o    (ingress_set_done),
      .set1_req_i     (direct_set_req),
      .set1_valid_i   (direct_set_valid),
      .set1_credit_o  (direct_set_credit),
      .set1_done_o    (direct_set_done),
      .claim_req_i    (bank_claim_req),
      .claim_valid_i  (bank_claim_valid),
      .claim_ready_o  (bank_claim_ready),
      .claim_done_o   (bank_claim_done),
      .csr_req_i      (bank_csr_req),
      .csr_valid_i    (bank_csr_valid),
      .csr_ready_o    (bank_csr_ready),
      .csr_rsp_o      (bank_csr_rsp),
      .csr_rsp_valid_o(bank_csr_rsp_valid),
      .rescan_req_i   (rescan_req),
      .rescan_valid_i (rescan_valid),
      .rescan_ready_o (rescan_ready),
      .rescan_free_o  (rescan_free),
      .row_evt_o      (row_evt),
      .row_evt_valid_o(row_evt_valid),
      .cluster_idle_i (cluster_idle),
      .init_done_o    (bank_init_done),
      .idle_o         (bank_idle),
      .clk_req_o      (bank_clk_busy)
  );

  // The file bank's clock request: its registered need, and the valid registers of its senders
  // (set ports 0 and 1, the CSR ports, the rescan port) and the CSR channel's cluster busy
  // levels, which stand for its claims; a request opens the gate in its own cycle.
  assign bank_clk_req = bank_clk_busy | (|bank_set0_valid) | direct_set_valid |
      (|bank_csr_valid) | rescan_valid | ~(&cluster_idle);

  for (genvar b = 0; b < NumBanks; b++) begin : gen_row_evt
    assign row_evt_packed[b]       = row_evt[b];
    assign row_evt_valid_packed[b] = row_evt_valid[b];
  end

  // ---------------------------------------------------------------------------------------------
  // Top-identity engine
  // ---------------------------------------------------------------------------------------------
  esk_top_identity #(
      .Cfg         (Cfg),
      .row_evt_t   (esk_row_evt_t),
      .rescan_req_t(esk_rescan_req_t),
      .ireg_req_t  (esk_ireg_req_t),
      .ireg_rsp_t  (esk_ireg_rsp_t)
  ) i_top_identity (
      .clk_i           (clk_fabric_i),
      .rst_ni          (rst_fabric_n),
      .row_evt_i       (row_evt_packed),
      .row_evt_valid_i (row_evt_valid_packed),
      .rescan_req_o    (rescan_req),
      .rescan_valid_o  (rescan_valid),
      .rescan_ready_i  (rescan_ready),
      .rescan_free_i   (rescan_free),
      .claim_valid_i   (claim_valid),
      .claim_hart_i    (claim_hart),
      .claim_file_i    (claim_file),
      .ireg_req_i      (ireg_req),
      .ireg_valid_i    (ireg_valid),
      .ireg_rsp_o      (ireg_rsp),
      .ireg_rsp_valid_o(ireg_rsp_valid),
      // The IDC lines: tied low until the IDC unit is wired to the APLIC's direct-mode ports
      // (known issue); eidelivery 0x40000000 then gives a line that stays low.
      .idc_meip_i      (idc_meip),
      .idc_seip_i      (idc_seip),
      .top_id_o        (top_id),
      .top_busy_o      (top_busy),
      .meip_o          (fab_meip),
      .seip_o          (fab_seip),
      .geip_o          (fab_geip),
      .idle_o          (top_idle)
  );

  for (genvar h = 0; h < NumHarts; h++) begin : gen_per_hart
    assign top_id_per_hart[h]   = top_id[h];
    assign top_busy_per_hart[h] = top_busy[h];
    assign fab_geip_per_hart[h] = fab_geip[h];
  end

  // ---------------------------------------------------------------------------------------------
  // Hart CSR channel
  // ---------------------------------------------------------------------------------------------
  esk_csr_channel #(
      .Cfg           (Cfg),
      .csr_req_t     (csr_req_t),
      .csr_rsp_t     (csr_rsp_t),
      .bank_csr_req_t(esk_bank_csr_req_t),
      .bank_csr_rsp_t(esk_bank_csr_rsp_t),
      .claim_req_t   (esk_claim_req_t),
      .ireg_req_t    (esk_ireg_req_t),
      .ireg_rsp_t    (esk_ireg_rsp_t)
  ) i_csr_channel (
      .clk_i                (clk_fabric_i),
      .rst_ni               (rst_fabric_n),
      .clk_cluster_i        (clk_cluster),
      .cluster_clk_req_o    (cluster_clk_req),
      .rst_fabric_ni        (rst_fabric_ni),
      .clk_hart_i           (clk_hart_i),
      .rst_hart_ni          (rst_hart_ni),
      .hart_req_i           (hart_csr_req_i),
      .hart_req_valid_i     (hart_csr_req_valid_i),
      .hart_req_ready_o     (hart_csr_req_ready_o),
      .hart_rsp_o           (hart_csr_rsp_o),
      .hart_rsp_valid_o     (hart_csr_rsp_valid_o),
      .hart_rsp_ready_i     (hart_csr_rsp_ready_i),
      .hart_meip_o          (hart_meip_o),
      .hart_seip_o          (hart_seip_o),
      .hart_geip_o          (hart_geip_o),
      .hart_sgeip_o         (hart_sgeip_o),
      .bank_req_o           (bank_csr_req),
      .bank_valid_o         (bank_csr_valid),
      .bank_ready_i         (bank_csr_ready),
      .bank_rsp_i           (bank_csr_rsp),
      .bank_rsp_valid_i     (bank_csr_rsp_valid),
      .claim_req_o          (bank_claim_req),
      .claim_req_valid_o    (bank_claim_valid),
      .claim_ready_i        (bank_claim_ready),
      .claim_done_i         (bank_claim_done),
      .ireg_req_o           (ireg_req),
      .ireg_valid_o         (ireg_valid),
      .ireg_rsp_i           (ireg_rsp),
      .ireg_rsp_valid_i     (ireg_rsp_valid),
      .claim_valid_o        (claim_valid),
      .claim_hart_o         (claim_hart),
      .claim_file_o         (claim_file),
      .top_id_i             (top_id_per_hart),
      .top_busy_i           (top_busy_per_hart),
      .meip_i               (fab_meip),
      .seip_i               (fab_seip),
      .geip_i               (fab_geip_per_hart),
      .fab_sgeip_o          (fab_sgeip),
      .cluster_idle_o       (cluster_idle),
      .cluster_quiesce_req_i(cluster_quiesce_req),
      .cluster_quiesce_ack_o(cluster_quiesce_ack),
      .hart_req_active_o    (hart_req_active)
  );

  // Each cluster's engines run on the power controller's gated clock of the cluster; the
  // cluster quiesce handshake is the power controller's (below).
  assign clk_cluster = cluster_clk;

  // ---------------------------------------------------------------------------------------------
  // Wired-source gateway
  // ---------------------------------------------------------------------------------------------
  esk_gateway #(
      .Cfg(Cfg)
  ) i_gateway (
      .clk_i              (clk_fabric_i),
      .rst_ni             (rst_fabric_n),
      .clk_aon_i          (clk_aon_i),
      .rst_aon_ni         (rst_aon_n),
      .irq_i              (irq_i),
      .src_mode_i         (src_mode),
      .src_mode_chg_i     (src_mode_chg),
      .rect_level_o       (rect_level),
      .rect_rise_o        (rect_rise),
      .aon_arm_i          (gw_arm),
      .aon_freeze_i       (gw_freeze),
      .aon_activity_o     (gw_activity),
      .aon_activity_next_o(gw_activity_next),
      .aon_recording_o    (gw_recording),
      .fab_resume_i       (gw_resume),
      .fab_resume_done_o  (gateway_resume_done),
      .fab_wait_resume_o  (gw_wait_resume)
  );

  // ---------------------------------------------------------------------------------------------
  // APLIC domain block
  // ---------------------------------------------------------------------------------------------
  // Direct-mode outputs and inputs of the APLIC, its IDC register port and its control and
  // status page port: they connect the APLIC to the IDC unit and to the page, both below.
  logic         [                NumSources:0] aplic_idc_pend        [  NumDomains];
  logic         [esk_pkg::idc_hart_w(Cfg)-1:0] aplic_idc_hart        [NumSources:0];
  logic         [           Cfg.IprioBits-1:0] aplic_idc_prio        [NumSources:0];
  esk_idc_req_t                                aplic_idc_req;
  esk_csp_req_t                                aplic_csp_req;
  logic                                        aplic_idc_valid;
  logic                                        aplic_idc_ready;
  esk_idc_rsp_t                                aplic_idc_rsp;
  logic                                        aplic_idc_rsp_valid;
  logic                                        aplic_idc_claim_valid;
  logic         [                    SrcW-1:0] aplic_idc_claim_src;
  logic                                        aplic_csp_valid;
  logic                                        aplic_csp_ready;
  esk_csp_rsp_t                                aplic_csp_rsp;
  logic                                        aplic_csp_rsp_valid;

  esk_aplic #(
      .Cfg         (Cfg),
      .axi_req_t   (axi_req_t),
      .axi_rsp_t   (axi_rsp_t),
      .tgt_rd_req_t(esk_tgt_rd_req_t),
      .tgt_rd_rsp_t(esk_tgt_rd_rsp_t),
      .genmsi_req_t(esk_genmsi_req_t),
      .idc_req_t   (esk_idc_req_t),
      .idc_rsp_t   (esk_idc_rsp_t),
      .csp_req_t   (esk_csp_req_t),
      .csp_rsp_t   (esk_csp_rsp_t)
  ) i_aplic (
      .clk_i                 (clk_fabric_i),
      .rst_ni                (rst_fabric_n),
      .axi_req_i             (aplic_axi_req),
      .axi_rsp_o             (aplic_axi_rsp),
      .rect_level_i          (rect_level),
      .rect_rise_i           (rect_rise),
      .src_mode_o            (src_mode),
      .src_mode_chg_o        (src_mode_chg),
      .msi_pend_o            (msi_pend),
      .msi_pend_any_o        (msi_pend_any),
      .tgt_rd_req_i          (tgt_rd_req),
      .tgt_rd_valid_i        (tgt_rd_valid),
      .tgt_rd_ready_o        (tgt_rd_ready),
      .tgt_rd_rsp_o          (tgt_rd_rsp),
      .tgt_rd_rsp_valid_o    (tgt_rd_rsp_valid),
      .msi_addr_cfg_o        (msi_addr_cfg),
      .dom_ie_o              (dom_ie),
      .dom_dm_o              (dom_dm),
      .src_cfg_wr_valid_o    (src_cfg_wr_valid),
      .src_cfg_wr_src_o      (src_cfg_wr_src),
      .dom_cfg_wr_o          (dom_cfg_wr),
      .genmsi_req_o          (genmsi_req),
      .genmsi_valid_o        (genmsi_valid),
      .genmsi_ready_i        (genmsi_ready),
      .genmsi_done_i         (genmsi_done),
      .msi_offer_valid_i     (msi_offer_valid),
      .msi_offer_src_i       (msi_offer_src),
      .msi_offer_src_onehot_i(msi_offer_src_onehot),
      .msi_offer_dom_onehot_i(msi_offer_dom_onehot),
      .msi_sent_valid_i      (msi_sent_valid),
      .msi_sent_src_i        (msi_sent_src),
      // The notifier re-pends the source of an external message the MSI master could not deliver.
      .msi_repend_valid_i    (msi_repend_valid),
      .msi_repend_src_i      (msi_repend_src),
      .msi_repend_dom_i      (msi_repend_dom),
      .idc_pend_o            (aplic_idc_pend),
      .idc_hart_o            (aplic_idc_hart),
      .idc_prio_o            (aplic_idc_prio),
      .idc_req_o             (aplic_idc_req),
      .idc_valid_o           (aplic_idc_valid),
      .idc_ready_i           (aplic_idc_ready),
      .idc_rsp_i             (aplic_idc_rsp),
      .idc_rsp_valid_i       (aplic_idc_rsp_valid),
      .idc_claim_valid_i     (aplic_idc_claim_valid),
      .idc_claim_src_i       (aplic_idc_claim_src),
      .csp_req_o             (aplic_csp_req),
      .csp_valid_o           (aplic_csp_valid),
      .csp_ready_i           (aplic_csp_ready),
      .csp_rsp_i             (aplic_csp_rsp),
      .csp_rsp_valid_i       (aplic_csp_rsp_valid),
      .pending_o             (aplic_pending),
      .enable_o              (aplic_enable),
      .owner_o               (aplic_owner),
      .init_done_o           (aplic_init_done),
      .idle_o                (aplic_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Interrupt delivery controllers of the direct-mode domains
  // ---------------------------------------------------------------------------------------------

  logic [NumDomains-1:0][                NumSources:0] idc_pend;
  logic [  NumSources:0][esk_pkg::idc_hart_w(Cfg)-1:0] idc_hart;
  logic [  NumSources:0][           Cfg.IprioBits-1:0] idc_prio;
  logic                                                idc_idle;

  for (genvar d = 0; d < NumDomains; d++) begin : gen_idc_pend
    assign idc_pend[d] = aplic_idc_pend[d];
  end
  for (genvar i = 0; i <= NumSources; i++) begin : gen_idc_src
    assign idc_hart[i] = aplic_idc_hart[i];
    assign idc_prio[i] = aplic_idc_prio[i];
  end

  esk_idc #(
      .Cfg      (Cfg),
      .idc_req_t(esk_idc_req_t),
      .idc_rsp_t(esk_idc_rsp_t)
  ) i_idc (
      .clk_i             (clk_fabric_i),
      .rst_ni            (rst_fabric_n),
      .idc_pend_i        (idc_pend),
      .idc_hart_i        (idc_hart),
      .idc_prio_i        (idc_prio),
      .dom_ie_i          (dom_ie),
      .dom_dm_i          (dom_dm),
      .src_cfg_wr_valid_i(src_cfg_wr_valid),
      .src_cfg_wr_src_i  (src_cfg_wr_src),
      .dom_cfg_wr_i      (dom_cfg_wr),
      .req_i             (aplic_idc_req),
      .req_valid_i       (aplic_idc_valid),
      .req_ready_o       (aplic_idc_ready),
      .rsp_o             (aplic_idc_rsp),
      .rsp_valid_o       (aplic_idc_rsp_valid),
      .claim_valid_o     (aplic_idc_claim_valid),
      .claim_src_o       (aplic_idc_claim_src),
      .idc_meip_o        (idc_meip),
      .idc_seip_o        (idc_seip),
      .idle_o            (idc_idle)
  );

  // The APLIC slave's control and status page port goes to the page (esk_csp, below).

  // ---------------------------------------------------------------------------------------------
  // MSI notifier
  // ---------------------------------------------------------------------------------------------
  esk_msi_notifier #(
      .Cfg         (Cfg),
      .tgt_rd_req_t(esk_tgt_rd_req_t),
      .tgt_rd_rsp_t(esk_tgt_rd_rsp_t),
      .genmsi_req_t(esk_genmsi_req_t),
      .msg_t       (esk_msg_t),
      .msi_err_t   (esk_msi_err_t),
      .route_err_t (esk_route_err_t)
  ) i_msi_notifier (
      .clk_i                 (clk_notifier),
      .rst_ni                (rst_fabric_n),
      .msi_pend_i            (msi_pend),
      .tgt_rd_req_o          (tgt_rd_req),
      .tgt_rd_valid_o        (tgt_rd_valid),
      .tgt_rd_ready_i        (tgt_rd_ready),
      .tgt_rd_rsp_i          (tgt_rd_rsp),
      .tgt_rd_rsp_valid_i    (tgt_rd_rsp_valid),
      .msi_addr_cfg_i        (msi_addr_cfg),
      .dom_ie_i              (dom_ie),
      .dom_dm_i              (dom_dm),
      .src_cfg_wr_valid_i    (src_cfg_wr_valid),
      .src_cfg_wr_src_i      (src_cfg_wr_src),
      .dom_cfg_wr_i          (dom_cfg_wr),
      .genmsi_req_i          (genmsi_req),
      .genmsi_valid_i        (genmsi_valid),
      .genmsi_ready_o        (genmsi_ready),
      .genmsi_done_o         (genmsi_done),
      .msi_offer_valid_o     (msi_offer_valid),
      .msi_offer_src_o       (msi_offer_src),
      .msi_offer_src_onehot_o(msi_offer_src_onehot),
      .msi_offer_dom_onehot_o(msi_offer_dom_onehot),
      .msi_sent_valid_o      (msi_sent_valid),
      .msi_sent_src_o        (msi_sent_src),
      .msg_o                 (msg),
      .msg_valid_o           (msg_valid),
      .msg_int_ready_i       (msg_int_ready),
      .msg_ext_ready_i       (msg_ext_ready),
      .msg_done_i            (msg_done),
      .ext_cpl_valid_i       (ext_cpl_valid),
      .ext_cpl_tag_i         (ext_cpl_tag),
      .ext_cpl_resp_i        (ext_cpl_resp),
      .ext_to_valid_i        (ext_to_valid),
      .ext_to_tag_i          (ext_to_tag),
      .ext_blocked_i         (ext_blocked),
      .msi_err_valid_o       (msi_err_valid),
      .msi_err_o             (msi_err),
      .route_err_valid_o     (route_err_valid),
      .route_err_o           (route_err),
      .msi_repend_valid_o    (msi_repend_valid),
      .msi_repend_src_o      (msi_repend_src),
      .msi_repend_dom_o      (msi_repend_dom),
      .clk_req_o             (notifier_clk_req_state),
      .idle_o                (notifier_idle)
  );

  // The notifier's light-idle clock request: its registered need, and the registered valids of
  // the work that can reach it while it is idle, each a flop of its sender in the ungated fabric
  // clock: the APLIC's per-domain any-eligible flags, genmsi and src_cfg_wr registers and its
  // idle level (which is low in every cycle with a dom_cfg_wr pulse, decoded too late for the
  // gate), the router's done register and the AXI master's completion and time-out registers.
  // An OR of flops reaches the gate's latch; a request arriving while the gate is closed opens
  // it in its own cycle (MSI notifier unit page, section "Clock request").
  assign notifier_clk_req = notifier_clk_req_state | (|msi_pend_any) | genmsi_valid |
      src_cfg_wr_valid | ~aplic_idle | (|msg_done) | ext_cpl_valid | ext_to_valid;

  // ---------------------------------------------------------------------------------------------
  // Delivery router
  // ---------------------------------------------------------------------------------------------
  esk_delivery_router #(
      .Cfg      (Cfg),
      .msg_t    (esk_msg_t),
      .set_req_t(esk_set_req_t)
  ) i_delivery_router (
      .clk_i          (clk_fabric_i),
      .rst_ni         (rst_fabric_n),
      .msg_i          (msg),
      .msg_valid_i    (msg_valid),
      .msg_int_ready_o(msg_int_ready),
      .msg_ext_ready_o(msg_ext_ready),
      .msg_done_o     (msg_done),
      .set_req_o      (direct_set_req),
      .set_valid_o    (direct_set_valid),
      .set_credit_i   (direct_set_credit),
      .set_done_i     (direct_set_done),
      .ext_msg_o      (ext_msg),
      .ext_valid_o    (ext_valid),
      .ext_ready_i    (ext_ready),
      .idle_o         (router_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // AXI MSI master
  // ---------------------------------------------------------------------------------------------
  esk_axi_master #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .msg_t    (esk_msg_t)
  ) i_axi_master (
      .clk_i        (clk_fabric_i),
      .rst_ni       (rst_fabric_n),
      .msg_i        (ext_msg),
      .msg_valid_i  (ext_valid),
      .msg_ready_o  (ext_ready),
      .msi_axattr_i (msi_axattr),
      .msi_timeout_i(msi_timeout),
      .cpl_valid_o  (ext_cpl_valid),
      .cpl_tag_o    (ext_cpl_tag),
      .cpl_resp_o   (ext_cpl_resp),
      .to_valid_o   (ext_to_valid),
      .to_tag_o     (ext_to_tag),
      .blocked_o    (ext_blocked),
      .axi_req_o    (msi_axi_req),
      .axi_rsp_i    (msi_axi_rsp),
      .idle_o       (msi_master_idle)
  );

  // The MSI write attributes and the B timeout come from the control and status page (below);
  // the notifier's error and route records go to the page, its re-pend to the APLIC and its
  // clock request to the power controller.

  // ---------------------------------------------------------------------------------------------
  // Power and quiesce controller and the control and status page
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumClusters = Cfg.NumClusters;

  logic                                   light_idle_en;
  logic                 [NumClusters-1:0] cluster_sleep_wr;
  logic                                   cluster_sleep_wdata;
  logic                 [NumClusters-1:0] cluster_sleep;
  logic                 [NumClusters-1:0] cluster_asleep;
  logic                 [NumClusters-1:0] cluster_wake;
  logic                 [NumClusters-1:0] cluster_pending;
  esk_pkg::esk_qstate_e                   pwr_qstate;
  logic                                   pwr_light_idle;
  logic                                   pwr_denied;
  esk_pkg::esk_qdeny_e                    pwr_deny_cause;
  logic                 [           23:0] csp_msi_timeout;
  logic                 [            2:0] csp_msi_awprot;
  logic                 [            3:0] csp_msi_awcache;
  logic                 [            3:0] csp_msi_awqos;

  esk_power #(
      .Cfg(Cfg)
  ) i_power (
      .clk_fabric_i         (clk_fabric_i),
      .rst_fabric_ni        (rst_fabric_n),
      .clk_aon_i            (clk_aon_i),
      .rst_aon_ni           (rst_aon_n),
      .test_en_i            (test_en_i),
      .qreqn_i              (qreqn_i),
      .qacceptn_o           (qacceptn_o),
      .qdeny_o              (qdeny_o),
      .qactive_o            (qactive_o),
      .wake_req_o           (wake_req_o),
      .wake_ack_i           (wake_ack_i),
      .imsic_axi_valid_i    ({imsic_axi_req_i.ar_valid, imsic_axi_req_i.aw_valid}),
      .aplic_axi_valid_i    ({aplic_axi_req_i.ar_valid, aplic_axi_req_i.aw_valid}),
      .hart_req_valid_i     (hart_req_active),
      .gw_arm_o             (gw_arm),
      .gw_freeze_o          (gw_freeze),
      .gw_activity_next_i   (gw_activity_next),
      .gw_recording_i       (gw_recording),
      .gw_resume_o          (gw_resume),
      .gw_wait_resume_i     (gw_wait_resume),
      .gw_resume_done_i     (gateway_resume_done),
      .ingress_idle_i       (ingress_idle && imsic_port_idle),
      .aplic_idle_i         (aplic_idle && aplic_port_idle),
      .notifier_idle_i      (notifier_idle),
      .router_idle_i        (router_idle),
      .msi_master_idle_i    (msi_master_idle && msi_port_idle),
      .bank_idle_i          (bank_idle),
      .top_idle_i           (top_idle),
      .idc_idle_i           (idc_idle),
      .cluster_idle_i       (cluster_idle),
      .hold_o               (port_hold),
      .imsic_req_pending_i  (imsic_req_pending),
      .aplic_req_pending_i  (aplic_req_pending),
      .bank_clk_req_i       (bank_clk_req),
      .notifier_clk_req_i   (notifier_clk_req),
      .cluster_clk_req_i    (cluster_clk_req),
      .clk_bank_o           (clk_bank),
      .clk_notifier_o       (clk_notifier),
      .clk_cluster_o        (cluster_clk),
      .light_idle_en_i      (light_idle_en),
      .sleep_wr_i           (cluster_sleep_wr),
      .sleep_wdata_i        (cluster_sleep_wdata),
      .cl_sleep_o           (cluster_sleep),
      .cluster_quiesce_req_o(cluster_quiesce_req),
      .cluster_quiesce_ack_i(cluster_quiesce_ack),
      .fab_meip_i           (fab_meip),
      .fab_seip_i           (fab_seip),
      .fab_sgeip_i          (fab_sgeip),
      .pwr_qstate_o         (pwr_qstate),
      .pwr_light_idle_o     (pwr_light_idle),
      .pwr_denied_o         (pwr_denied),
      .pwr_deny_cause_o     (pwr_deny_cause),
      .cl_asleep_o          (cluster_asleep),
      .cl_wake_o            (cluster_wake),
      .cl_pending_o         (cluster_pending)
  );

  esk_csp #(
      .Cfg        (Cfg),
      .csp_req_t  (esk_csp_req_t),
      .csp_rsp_t  (esk_csp_rsp_t),
      .msi_err_t  (esk_msi_err_t),
      .route_err_t(esk_route_err_t)
  ) i_csp (
      .clk_i             (clk_fabric_i),
      .rst_ni            (rst_fabric_n),
      // The page's bus port is the APLIC slave's page port.
      .req_i             (aplic_csp_req),
      .req_valid_i       (aplic_csp_valid),
      .req_ready_o       (aplic_csp_ready),
      .rsp_o             (aplic_csp_rsp),
      .rsp_valid_o       (aplic_csp_rsp_valid),
      .pwr_qstate_i      (pwr_qstate),
      .pwr_light_idle_i  (pwr_light_idle),
      .pwr_denied_i      (pwr_denied),
      .pwr_deny_cause_i  (pwr_deny_cause),
      .light_idle_en_o   (light_idle_en),
      .sleep_wr_o        (cluster_sleep_wr),
      .sleep_wdata_o     (cluster_sleep_wdata),
      .cl_sleep_i        (cluster_sleep),
      .cl_asleep_i       (cluster_asleep),
      .cl_wake_i         (cluster_wake),
      .cl_pending_i      (cluster_pending),
      .msi_err_valid_i   (msi_err_valid),
      .msi_err_i         (msi_err),
      .route_err_valid_i (route_err_valid),
      .route_err_i       (route_err),
      .msi_timeout_o     (csp_msi_timeout),
      .msi_axattr_prot_o (csp_msi_awprot),
      .msi_axattr_cache_o(csp_msi_awcache),
      .msi_axattr_qos_o  (csp_msi_awqos)
  );

  // The page's MSI write attributes and B timeout, for the AXI master.
  always_comb begin : p_msi_axattr
    msi_axattr       = '0;
    msi_axattr.prot  = csp_msi_awprot;
    msi_axattr.cache = csp_msi_awcache;
    msi_axattr.qos   = csp_msi_awqos;
  end
  assign msi_timeout = csp_msi_timeout;

  // Unused: the gateway's registered activity (its own testbench reads it) and the reset-sweep
  // flags (status only).
  logic unused_power;
  assign unused_power = ^{gw_activity, bank_init_done, aplic_init_done};

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_check_cfg
    if (CfgError != "") $fatal(1, "%m: %s", CfgError);
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Light idle, on the ungated fabric clock: no work reaches a gated unit. In every cycle in
  // which an input valid or pulse of the file bank or the notifier is high, or the unit is not
  // idle, its clock gate's enable (clock request, light idle disabled or scan test) is high.
  // The units' own assertions run on their gated clocks and cannot see a gated cycle.
  // ---------------------------------------------------------------------------------------------
  logic bank_gate_en;
  logic notifier_gate_en;
  logic bank_work;
  logic notifier_work;
  logic any_msi_pend;

  always_comb begin : p_chk_gate_terms
    any_msi_pend = 1'b0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      any_msi_pend = any_msi_pend | (|msi_pend[d]);
    end
    bank_gate_en = bank_clk_req || !light_idle_en || test_en_i;
    notifier_gate_en = notifier_clk_req || !light_idle_en || test_en_i;
    bank_work = (|bank_set0_valid) || direct_set_valid || bank_claim_valid || (|bank_csr_valid) ||
        rescan_valid || !bank_idle;
    notifier_work = any_msi_pend || genmsi_valid || src_cfg_wr_valid || (|dom_cfg_wr) ||
        (|msg_done) || ext_cpl_valid || ext_to_valid || tgt_rd_rsp_valid || !notifier_idle;
  end

  a_bank_gate_open :
  assert property (@(posedge clk_fabric_i) disable iff (!rst_fabric_n) bank_work |-> bank_gate_en);
  // The rescan issue register is loaded only for a bank whose holding register is free, so the
  // file bank takes every read in the cycle it is offered: no read waits for a busy bank.
  a_rescan_taken :
  assert property (@(posedge clk_fabric_i) disable iff (!rst_fabric_n)
                   rescan_valid |-> rescan_ready);
  a_notifier_gate_open :
  assert property (@(posedge clk_fabric_i) disable iff (!rst_fabric_n)
                   notifier_work |-> notifier_gate_en);
  // The environment rule behind the notifier's idle-level term: a dom_cfg_wr pulse only while
  // the APLIC is busy.
  a_dom_cfg_wr_aplic_busy :
  assert property (@(posedge clk_fabric_i) disable iff (!rst_fabric_n)
                   (|dom_cfg_wr) |-> !aplic_idle);
  // The APLIC's any-eligible flags are the OR of its eligibility registers.
  a_msi_pend_any :
  assert property (@(posedge clk_fabric_i) disable iff (!rst_fabric_n)
                   (|msi_pend_any) == any_msi_pend);
`endif

endmodule

`default_nettype wire
