`default_nettype none
// esk_idc: the interrupt delivery controllers (IDCs) of the APLIC's direct-mode domains.
//
// Function: one esk_idc_dom per domain whose hart set holds an IDC hart (0..NumIdcHarts-1), with
// one IDC per IDC hart of that set: cached top, idelivery, iforce, ithreshold, topi and claimi.
// Decodes the register port, answers it one cycle after acceptance, raises idc_claim for a claimi
// read with a nonzero topi, and ORs the IDC lines of each hart over the machine-level domains
// (idc_meip_o) and over the supervisor-level domains (idc_seip_o).
// Latency: register response exactly 1 cycle after the accepted request; idc_claim in the
// response cycle; idc_pend rise to idc_meip_o/idc_seip_o 6 cycles at an idle domain; claimi to
// the next valid topi NumWords + 4 cycles after the claim (13 at tensor-array, 5 at bring-up).
// Handshakes: req valid/ready. A topi or claimi read is accepted in its first cycle when its
// domain was quiet and its IDC exact in the previous cycle, else when its IDC's rescan ends: at
// most ReadWaitMax = NumWords + 4 cycles after its first cycle; other accesses are always ready.
// ready comes from registers, the claim pulse and the configuration pulses. Lines and idle_o
// are flops; idle_o is high only with no rescan, merge, trigger or claim outstanding.
module esk_idc #(
    parameter  esk_pkg::esk_cfg_t Cfg         = esk_pkg::EskCfgTensorArray,
    parameter  type               idc_req_t   = logic,
    parameter  type               idc_rsp_t   = logic,
    // Derived, do not override.
    localparam int unsigned       NumDomains  = Cfg.NumDomains,
    localparam int unsigned       NumSrc      = Cfg.NumSources,
    localparam int unsigned       NumIdc      = Cfg.NumIdcHarts,
    localparam int unsigned       PrioW       = Cfg.IprioBits,
    localparam int unsigned       IdcW        = esk_pkg::idc_hart_w(Cfg),
    localparam int unsigned       SrcW        = esk_pkg::src_w(Cfg),
    localparam int unsigned       NumIdcPorts = (NumIdc > 0) ? NumIdc : 1,
    // Longest wait of a topi or claimi read, in cycles after its first cycle.
    localparam int unsigned       ReadWaitMax = esk_pkg::src_words(Cfg) + 4
) (
    input  logic                                  clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Direct-mode eligibility per domain, target hart and IPRIO per source (APLIC, registered)
    input  logic     [ NumDomains-1:0][ NumSrc:0] idc_pend_i,
    input  logic     [       NumSrc:0][ IdcW-1:0] idc_hart_i,
    input  logic     [       NumSrc:0][PrioW-1:0] idc_prio_i,
    // domaincfg.IE and domaincfg.DM per domain
    input  logic     [ NumDomains-1:0]            dom_ie_i,
    input  logic     [ NumDomains-1:0]            dom_dm_i,
    // Configuration pulses: a source's sourcecfg or target, a domain's domaincfg or msiaddrcfg
    input  logic                                  src_cfg_wr_valid_i,
    input  logic     [       SrcW-1:0]            src_cfg_wr_src_i,
    input  logic     [ NumDomains-1:0]            dom_cfg_wr_i,
    // Register access from the APLIC register pipeline
    input  idc_req_t                              req_i,
    input  logic                                  req_valid_i,
    output logic                                  req_ready_o,
    output idc_rsp_t                              rsp_o,
    output logic                                  rsp_valid_o,
    // Claim: the APLIC clears the source's pending bit by the direct-mode rules
    output logic                                  claim_valid_o,
    output logic     [       SrcW-1:0]            claim_src_o,
    // Lines per IDC hart (registered), to the top-identity engine
    output logic     [NumIdcPorts-1:0]            idc_meip_o,
    output logic     [NumIdcPorts-1:0]            idc_seip_o,
    // No rescan, merge, trigger or claim outstanding (registered)
    output logic                                  idle_o
);

  localparam int unsigned DomW = esk_pkg::dom_w(Cfg);
  // Register words of the 32-byte IDC structure (byte offset bits 4:2).
  localparam logic [2:0] WordIdelivery = 3'(esk_pkg::IdcIdelivery >> 2);
  localparam logic [2:0] WordIforce = 3'(esk_pkg::IdcIforce >> 2);
  localparam logic [2:0] WordIthreshold = 3'(esk_pkg::IdcIthreshold >> 2);
  localparam logic [2:0] WordTopi = 3'(esk_pkg::IdcTopi >> 2);
  localparam logic [2:0] WordClaimi = 3'(esk_pkg::IdcClaimi >> 2);
  // topi and claimi fields: source number 25:16, IPRIO 7:0.
  localparam int unsigned TopiSrcLsb = 16;
  localparam int unsigned TopiSrcW = 10;
  localparam int unsigned TopiPrioW = 8;

  // A domain has IDCs when its hart set holds an IDC hart.
  function automatic bit dom_has_idc(int unsigned d);
    return (NumIdc != 0) && (d < NumDomains) &&
        ((Cfg.DomainHarts[d] & ((32'd1 << NumIdc) - 32'd1)) != '0);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------------------------
  logic                   top_read;
  logic                   accept;
  logic [ NumDomains-1:0] req_dom_oh;
  logic [NumIdcPorts-1:0] req_idc_oh;

  always_comb begin : p_req_decode
    top_read = !req_i.we && ((req_i.word == WordTopi) || (req_i.word == WordClaimi));
    for (int unsigned d = 0; d < NumDomains; d++) begin
      req_dom_oh[d] = req_i.dom == DomW'(d);
    end
    for (int unsigned k = 0; k < NumIdcPorts; k++) begin
      req_idc_oh[k] = req_i.idc == IdcW'(k);
    end
  end

  // Per domain: read readiness and topi of its IDCs, registers, next lines, idle.
  logic [NumDomains-1:0][NumIdcPorts-1:0]            dom_rd_ready;
  logic [NumDomains-1:0][NumIdcPorts-1:0]            dom_topi_valid;
  logic [NumDomains-1:0][NumIdcPorts-1:0][ SrcW-1:0] dom_topi_src;
  logic [NumDomains-1:0][NumIdcPorts-1:0][PrioW-1:0] dom_topi_prio;
  logic [NumDomains-1:0][NumIdcPorts-1:0]            dom_idel;
  logic [NumDomains-1:0][NumIdcPorts-1:0]            dom_iforce;
  logic [NumDomains-1:0][NumIdcPorts-1:0][PrioW-1:0] dom_ithr;
  logic [NumDomains-1:0][NumIdcPorts-1:0]            dom_line_d;
  logic [NumDomains-1:0]                             dom_idle;

  // The addressed IDC (zero for a domain or IDC that does not exist).
  logic                                              sel_rd_ready;
  logic                                              sel_topi_valid;
  logic [      SrcW-1:0]                             sel_topi_src;
  logic [     PrioW-1:0]                             sel_topi_prio;
  logic                                              sel_idel;
  logic                                              sel_iforce;
  logic [     PrioW-1:0]                             sel_ithr;

  always_comb begin : p_select
    sel_rd_ready   = 1'b0;
    sel_topi_valid = 1'b0;
    sel_topi_src   = '0;
    sel_topi_prio  = '0;
    sel_idel       = 1'b0;
    sel_iforce     = 1'b0;
    sel_ithr       = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned k = 0; k < NumIdcPorts; k++) begin
        if (req_dom_oh[d] && req_idc_oh[k]) begin
          sel_rd_ready   = sel_rd_ready || dom_rd_ready[d][k];
          sel_topi_valid = sel_topi_valid || dom_topi_valid[d][k];
          sel_topi_src   = sel_topi_src | dom_topi_src[d][k];
          sel_topi_prio  = sel_topi_prio | dom_topi_prio[d][k];
          sel_idel       = sel_idel || dom_idel[d][k];
          sel_iforce     = sel_iforce || dom_iforce[d][k];
          sel_ithr       = sel_ithr | dom_ithr[d][k];
        end
      end
    end
  end

  // ready: a topi or claimi read waits for its IDC (esk_idc_dom: the IDC's rescan, from flops);
  // other accesses never wait. The request's first cycle starts the wait in the domain, its
  // acceptance ends it. Control state, reset: the request waited in the previous cycle.
  logic wait_d;
  logic wait_q;
  logic rd_first;

  assign req_ready_o = !top_read || sel_rd_ready;
  assign accept      = req_valid_i && req_ready_o;
  assign rd_first    = req_valid_i && top_read && !wait_q;

  always_comb begin : p_wait_next
    wait_d = req_valid_i && !req_ready_o;
  end

  // ---------------------------------------------------------------------------------------------
  // Register writes, claim, response
  // ---------------------------------------------------------------------------------------------
  logic                   acc_we;
  logic                   acc_claimi;
  // Claim: control, reset; source and IDC, datapath loaded with a claim.
  logic                   claim_d;
  logic                   claim_q;
  logic [       SrcW-1:0] claim_src_q;
  logic [ NumDomains-1:0] claim_dom_oh_q;
  logic [NumIdcPorts-1:0] claim_idc_oh_q;

  assign acc_we     = accept && req_i.we;
  assign acc_claimi = accept && !req_i.we && (req_i.word == WordClaimi);

  always_comb begin : p_claim_next
    claim_d = acc_claimi && sel_topi_valid;
  end

  // Response: valid, reset; data, loaded with an accepted request.
  logic        rsp_valid_q;
  logic [31:0] rdata_d;
  logic [31:0] rdata_q;

  always_comb begin : p_rdata
    rdata_d = '0;
    unique case (req_i.word)
      WordIdelivery:  rdata_d[0] = sel_idel;
      WordIforce:     rdata_d[0] = sel_iforce;
      WordIthreshold: rdata_d[PrioW-1:0] = sel_ithr;
      WordTopi, WordClaimi: begin
        if (sel_topi_valid) begin
          rdata_d[TopiSrcLsb+:TopiSrcW] = TopiSrcW'(sel_topi_src);
          rdata_d[TopiPrioW-1:0]        = TopiPrioW'(sel_topi_prio);
        end
      end
      default:        rdata_d = '0;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Eligibility of the previous cycle, one vector for every direct-mode domain: a source is
  // eligible in one domain at most, so each domain finds its rises against this vector (control
  // state, reset).
  // ---------------------------------------------------------------------------------------------
  logic [NumSrc:0] pend_any;
  logic [NumSrc:0] pend_prev_q;

  always_comb begin : p_pend_any
    pend_any = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (dom_has_idc(d)) begin
        pend_any = pend_any | idc_pend_i[d];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_pend_prev_reg
    if (!rst_ni) begin
      pend_prev_q <= '0;
    end else begin
      pend_prev_q <= pend_any;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Domains
  // ---------------------------------------------------------------------------------------------
  for (genvar d = 0; d < NumDomains; d++) begin : gen_dom
    if (dom_has_idc(d)) begin : gen_idc
      logic [NumIdc-1:0] idel_we;
      logic [NumIdc-1:0] iforce_we;
      logic [NumIdc-1:0] ithr_we;
      logic [NumIdc-1:0] iforce_clr;
      logic [NumIdc-1:0] claim;
      logic [NumIdc-1:0] rd_start;
      logic [NumIdc-1:0] rd_accept;

      always_comb begin : p_dom_writes
        for (int unsigned k = 0; k < NumIdc; k++) begin
          idel_we[k] = acc_we && req_dom_oh[d] && req_idc_oh[k] && (req_i.word == WordIdelivery);
          iforce_we[k] = acc_we && req_dom_oh[d] && req_idc_oh[k] && (req_i.word == WordIforce);
          ithr_we[k] = acc_we && req_dom_oh[d] && req_idc_oh[k] && (req_i.word == WordIthreshold);
          iforce_clr[k] = acc_claimi && !sel_topi_valid && req_dom_oh[d] && req_idc_oh[k];
          claim[k] = claim_q && claim_dom_oh_q[d] && claim_idc_oh_q[k];
          rd_start[k] = rd_first && req_dom_oh[d] && req_idc_oh[k];
          rd_accept[k] = accept && top_read && req_dom_oh[d] && req_idc_oh[k];
        end
      end

      esk_idc_dom #(
          .Cfg(Cfg),
          .Dom(d)
      ) i_dom (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .pend_i      (idc_pend_i[d]),
          .pend_prev_i (pend_prev_q),
          .hart_i      (idc_hart_i),
          .prio_i      (idc_prio_i),
          // A domain in MSI mode signals nothing through its IDCs, iforce included.
          .ie_i        (dom_ie_i[d] && !dom_dm_i[d]),
          .rescan_all_i(src_cfg_wr_valid_i || dom_cfg_wr_i[d]),
          .claim_i     (claim),
          .idel_we_i   (idel_we),
          .iforce_we_i (iforce_we),
          .ithr_we_i   (ithr_we),
          .iforce_clr_i(iforce_clr),
          .wdata_i     (req_i.wdata[PrioW-1:0]),
          .idel_o      (dom_idel[d]),
          .iforce_o    (dom_iforce[d]),
          .ithr_o      (dom_ithr[d]),
          .topi_valid_o(dom_topi_valid[d]),
          .topi_src_o  (dom_topi_src[d]),
          .topi_prio_o (dom_topi_prio[d]),
          .rd_start_i  (rd_start),
          .rd_accept_i (rd_accept),
          .rd_ready_o  (dom_rd_ready[d]),
          .line_d_o    (dom_line_d[d]),
          .idle_o      (dom_idle[d])
      );
    end else begin : gen_no_idc
      // No IDC hart in the hart set: DM is read-only 1 in the APLIC, nothing is ever eligible.
      logic [NumSrc:0] unused_pend;
      logic            unused_ie;
      logic            unused_cfg;
      assign unused_pend       = idc_pend_i[d];
      assign unused_ie         = dom_ie_i[d] ^ dom_dm_i[d];
      assign unused_cfg        = dom_cfg_wr_i[d];
      assign dom_rd_ready[d]   = '0;
      assign dom_topi_valid[d] = '0;
      assign dom_topi_src[d]   = '0;
      assign dom_topi_prio[d]  = '0;
      assign dom_idel[d]       = '0;
      assign dom_iforce[d]     = '0;
      assign dom_ithr[d]       = '0;
      assign dom_line_d[d]     = '0;
      assign dom_idle[d]       = 1'b1;
    end
  end

  // A source's configuration pulse rescans every direct-mode domain: the pulse does not say
  // which domain the source belonged to before the write.
  logic [SrcW-1:0] unused_cfg_src;
  assign unused_cfg_src = src_cfg_wr_src_i;

  // ---------------------------------------------------------------------------------------------
  // Lines: OR over the machine-level and over the supervisor-level domains, registered
  // ---------------------------------------------------------------------------------------------
  logic [NumIdcPorts-1:0] meip_d;
  logic [NumIdcPorts-1:0] meip_q;
  logic [NumIdcPorts-1:0] seip_d;
  logic [NumIdcPorts-1:0] seip_q;
  logic                   idle_d;
  logic                   idle_q;

  always_comb begin : p_lines_next
    meip_d = '0;
    seip_d = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (Cfg.DomainIsMachine[d]) begin
        meip_d = meip_d | dom_line_d[d];
      end else begin
        seip_d = seip_d | dom_line_d[d];
      end
    end
  end

  always_comb begin : p_idle_next
    idle_d = (dom_idle == '1) && !claim_q && !claim_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      wait_q      <= 1'b0;
      claim_q     <= 1'b0;
      rsp_valid_q <= 1'b0;
      meip_q      <= '0;
      seip_q      <= '0;
      idle_q      <= 1'b1;
    end else begin
      wait_q      <= wait_d;
      claim_q     <= claim_d;
      rsp_valid_q <= accept;
      meip_q      <= meip_d;
      seip_q      <= seip_d;
      idle_q      <= idle_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_data_regs
    if (accept) begin
      rdata_q <= rdata_d;
    end
    if (claim_d) begin
      claim_src_q    <= sel_topi_src;
      claim_dom_oh_q <= req_dom_oh;
      claim_idc_oh_q <= req_idc_oh;
    end
  end

  always_comb begin : p_rsp
    rsp_o       = '0;
    rsp_o.rdata = rdata_q;
  end

  assign rsp_valid_o   = rsp_valid_q;
  assign claim_valid_o = claim_q;
  assign claim_src_o   = claim_src_q;
  assign idc_meip_o    = meip_q;
  assign idc_seip_o    = seip_q;
  assign idle_o        = idle_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_idc %m: illegal configuration: %s", CfgError);
    end
    if ($bits(idc_req_t) != DomW + IdcW + 3 + 1 + 32) begin
      $fatal(1, "esk_idc %m: idc_req_t must be esk_idc_req_t of Cfg");
    end
    if ($bits(idc_rsp_t) != 32) begin
      $fatal(1, "esk_idc %m: idc_rsp_t must be esk_idc_rsp_t of Cfg");
    end
    if (SrcW > TopiSrcW || PrioW > TopiPrioW) begin
      $fatal(1, "esk_idc %m: source number or IPRIO wider than the topi fields");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Register port: valid and payload held until ready; the response exactly one cycle after the
  // accepted request; only existing IDCs are addressed; a claim names a nonzero topi.
  a_req_stable :
  assert property (req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i));
  a_rsp_one_cycle :
  assert property (rsp_valid_o == $past(accept));
  a_req_dom_onehot :
  assert property (req_valid_i |-> $onehot(req_dom_oh) && $onehot(req_idc_oh));
  a_req_to_idc :
  assert property (req_valid_i |-> dom_has_idc(
      32'(req_i.dom)
  ) && (32'(req_i.idc) < NumIdc) && Cfg.DomainHarts[req_i.dom][32'(req_i.idc)]);
  a_claim_nonzero :
  assert property (claim_valid_o |-> (claim_src_o != '0) && (32'(claim_src_o) <= NumSrc));
  a_claim_onehot :
  assert property (claim_q |-> $onehot(claim_dom_oh_q) && $onehot(claim_idc_oh_q));
  // The claim pulse names the source the claimi read returned.
  a_claim_is_answer :
  assert property (claim_valid_o |-> rsp_valid_o && (32'(claim_src_o)
                                                     == 32'(rsp_o.rdata[TopiSrcLsb+:TopiSrcW])));
  a_known_after_reset :
  assert property (!$isunknown(
      {req_ready_o, rsp_valid_o, claim_valid_o, idc_meip_o, idc_seip_o, idle_o}
  ));
  a_rsp_known :
  assert property (rsp_valid_o |-> !$isunknown(rsp_o));
  a_claim_known :
  assert property (claim_valid_o |-> !$isunknown(claim_src_o));

  // Read wait bound: a topi or claimi read is accepted at most ReadWaitMax cycles after its first
  // cycle (cycles waited so far, counted in simulation only).
  int unsigned rd_wait_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_rd_wait_count
    if (!rst_ni) begin
      rd_wait_cycles <= 0;
    end else begin
      rd_wait_cycles <= (req_valid_i && !req_ready_o) ? rd_wait_cycles + 1 : 0;
    end
  end

  a_read_wait_bound :
  assert property (req_valid_i && !req_ready_o |-> rd_wait_cycles < ReadWaitMax);
  a_ready_other :
  assert property (req_valid_i && !top_read |-> req_ready_o);
`endif

endmodule
`default_nettype wire
