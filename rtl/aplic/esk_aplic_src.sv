`default_nettype none
// esk_aplic_src: per-source state of the APLIC domain block.
//
// Function: for every source 1..NumSources the owner domain, the source mode (SM), the pending
// bit and the enable bit, in flops; the pending rules of every source mode and delivery mode;
// the eligibility vectors msi_pend_o (MSI mode) and idc_pend_o (direct mode); a read port that
// returns the state of one 32-source word to the register read path. Source 0 does not exist.
// Latency: every update takes one cycle. A register operation (op_*_i, driven from a register
// by esk_aplic_regs), rect_rise_i/rect_level_i, the notifier's offer, msi_repend and idc_claim
// in cycle t change the state at the end of cycle t. msi_pend_o, msi_pend_any_o and idc_pend_o
// are registered and computed from the next state, so they change at the same clock edge as
// pending, enable, owner, SM and IE and DM (idc_pend_o from the current direct-mode target view).
// The offered source commits, and clears its pending bit, where it is still eligible in the
// offered domain and no configuration pulse of it or of that domain comes in the cycle.
// The read port returns the word selected in cycle t (rd_en_i) in cycle t + 1.
// Handshakes: none; every input is taken in the cycle it is valid. src_mode_chg_o is high in
// the first cycle in which src_mode_o shows a new SM or owner; in that cycle the source's
// rect_level_i and rect_rise_i are ignored (the gateway rectified them with the old mode).
module esk_aplic_src #(
    parameter  esk_pkg::esk_cfg_t Cfg        = esk_pkg::EskCfgTensorArray,
    // Derived, do not override.
    localparam int unsigned       NumSources = Cfg.NumSources,
    localparam int unsigned       NumDomains = Cfg.NumDomains,
    localparam int unsigned       SrcW       = esk_pkg::src_w(Cfg),
    localparam int unsigned       DomW       = esk_pkg::dom_w(Cfg),
    localparam int unsigned       NumWords   = (NumSources + 32) / 32,
    localparam int unsigned       WordW      = esk_pkg::bits_for(NumWords),
    localparam int unsigned       IdcW       = esk_pkg::idc_hart_w(Cfg)
) (
    input  logic                                            clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Gateway: rectified level and rising-edge pulse per source
    input  logic             [  NumSources:0]               rect_level_i,
    input  logic             [  NumSources:0]               rect_rise_i,
    output esk_pkg::esk_sm_e [  NumSources:0]               src_mode_o,
    output logic             [  NumSources:0]               src_mode_chg_o,
    // Notifier: eligibility per domain, and per domain whether any source is eligible
    output logic             [NumDomains-1:0][NumSources:0] msi_pend_o,
    output logic             [NumDomains-1:0]               msi_pend_any_o,
    // Notifier: the issue stage's offer (registers there): valid, source, one-hot source and
    // domain; the registered notice of the commit one cycle later (assertions only)
    input  logic                                            msi_offer_valid_i,
    input  logic             [      SrcW-1:0]               msi_offer_src_i,
    input  logic             [  NumSources:0]               msi_offer_src_onehot_i,
    input  logic             [NumDomains-1:0]               msi_offer_dom_onehot_i,
    input  logic                                            msi_sent_valid_i,
    input  logic             [      SrcW-1:0]               msi_sent_src_i,
    // Configuration-change pulses to the notifier, which cancel the offer of their cycle
    input  logic                                            src_cfg_wr_valid_i,
    input  logic             [      SrcW-1:0]               src_cfg_wr_src_i,
    input  logic             [NumDomains-1:0]               dom_cfg_wr_i,
    // Notifier: an external message of the domain was not delivered; set pending again as a
    // setipnum write of that domain would, only while the domain owns the source in MSI mode
    input  logic                                            msi_repend_valid_i,
    input  logic             [      SrcW-1:0]               msi_repend_src_i,
    input  logic             [      DomW-1:0]               msi_repend_dom_i,
    // IDCs: eligibility for direct delivery, the claimed source (clears pending by the
    // direct-mode rules)
    output logic             [NumDomains-1:0][NumSources:0] idc_pend_o,
    input  logic                                            idc_claim_valid_i,
    input  logic             [      SrcW-1:0]               idc_claim_src_i,
    // Direct-mode view of the targets (esk_aplic_target): hart index low bits and whether the
    // hart index is below NumIdcHarts
    input  logic             [  NumSources:0][    IdcW-1:0] idc_hart_i,
    input  logic             [  NumSources:0]               idc_fits_i,
    // Domain IE and DM, current and next state (esk_aplic_dom)
    input  logic             [NumDomains-1:0]               dom_ie_i,
    input  logic             [NumDomains-1:0]               dom_dm_i,
    input  logic             [NumDomains-1:0]               dom_ie_nxt_i,
    input  logic             [NumDomains-1:0]               dom_dm_nxt_i,
    // Register operation, one per cycle at most (esk_aplic_regs): set or clear pending (setip,
    // setipnum, in_clrip, clripnum), set or clear enable (setie, setienum, clrie, clrienum), or
    // sourcecfg of one source; the domain of the access; the sources as a one-hot 32-source word
    // and a mask within it; for sourcecfg the new owner and SM, whether pending and enable are
    // cleared and whether the SM or the owner changes.
    input  logic                                            op_set_ip_i,
    input  logic                                            op_clr_ip_i,
    input  logic                                            op_set_ie_i,
    input  logic                                            op_clr_ie_i,
    input  logic                                            op_cfg_i,
    input  logic             [      DomW-1:0]               op_dom_i,
    input  logic             [  NumWords-1:0]               op_word_sel_i,
    input  logic             [          31:0]               op_mask_i,
    input  logic             [      DomW-1:0]               op_owner_i,
    input  esk_pkg::esk_sm_e                                op_sm_i,
    input  logic                                            op_clr_pending_i,
    input  logic                                            op_clr_enable_i,
    input  logic                                            op_chg_i,
    // Read port: the state of one 32-source word, registered
    input  logic                                            rd_en_i,
    input  logic             [     WordW-1:0]               rd_word_i,
    output logic             [          31:0][    DomW-1:0] rd_owner_o,
    output esk_pkg::esk_sm_e [          31:0]               rd_sm_o,
    output logic             [          31:0]               rd_pending_o,
    output logic             [          31:0]               rd_enable_o,
    output logic             [          31:0]               rd_rect_o,
    // Per-source state for status units (the IDCs use idc_pend_o)
    output logic             [  NumSources:0]               pending_o,
    output logic             [  NumSources:0]               enable_o,
    output logic             [  NumSources:0][    DomW-1:0] owner_o
);

  import esk_pkg::*;

  // Padded width of the read port's source range.
  localparam int unsigned PadSources = NumWords * 32;
  localparam int unsigned DomPad = 1 << DomW;

  // The configuration reads only its domain and IDC fields here.
  /* verilator lint_off UNUSEDSIGNAL */
  // [d][h]: hart index h is an IDC hart (below NumIdcHarts) in the hart set of domain d.
  function automatic logic [DomPad-1:0][(1<<IdcW)-1:0] idc_table(esk_cfg_t cfg);
    logic [DomPad-1:0][(1<<IdcW)-1:0] t;
    t = '0;
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      for (int unsigned h = 0; h < cfg.NumIdcHarts; h++) begin
        t[d][h] = cfg.DomainHarts[d][h];
      end
    end
    return t;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [DomPad-1:0][(1<<IdcW)-1:0] IsIdcHart = idc_table(Cfg);

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  logic    [  NumSources:0][    DomW-1:0] owner_d;
  logic    [  NumSources:0][    DomW-1:0] owner_q;
  esk_sm_e [  NumSources:0]               sm_d;
  esk_sm_e [  NumSources:0]               sm_q;
  logic    [  NumSources:0]               pending_d;
  logic    [  NumSources:0]               pending_q;
  logic    [  NumSources:0]               enable_d;
  logic    [  NumSources:0]               enable_q;
  logic    [  NumSources:0]               mode_chg_d;
  logic    [  NumSources:0]               mode_chg_q;
  logic    [NumDomains-1:0][NumSources:0] msi_pend_d;
  logic    [NumDomains-1:0][NumSources:0] msi_pend_q;
  logic    [NumDomains-1:0]               msi_pend_any_d;
  logic    [NumDomains-1:0]               msi_pend_any_q;
  logic    [NumDomains-1:0][NumSources:0] idc_pend_d;
  logic    [NumDomains-1:0][NumSources:0] idc_pend_q;

  // ---------------------------------------------------------------------------------------------
  // Per-source decode of the inputs
  // ---------------------------------------------------------------------------------------------
  logic    [  NumSources:0]               op_hit;  // the operation's word and mask select it
  logic    [  NumSources:0]               op_mine;  // owned by the access's domain and active
  logic    [  NumSources:0]               sent;  // the notifier's offer commits it
  logic    [  NumSources:0]               repend;  // msi_repend names it
  logic    [  NumSources:0]               claim;  // idc_claim names it
  logic    [  NumSources:0]               set_any;  // a set request of the owner domain
  logic    [  NumSources:0]               clr_any;  // a clear request or a claim
  logic    [  NumSources:0]               cfg_clr;  // a sourcecfg operation clears pending
  logic    [  NumSources:0]               is_edge;
  logic    [  NumSources:0]               is_level;
  logic    [  NumSources:0]               is_detached;
  logic    [  NumSources:0]               direct;  // owner domain in direct delivery mode
  logic    [  NumSources:0]               rect_lvl;  // rectified level, valid for this mode
  logic    [  NumSources:0]               rect_rise;  // rising rectified edge, valid for this mode
  logic    [    DomPad-1:0]               dm_pad;

  assign dm_pad = DomPad'(dom_dm_i);

  always_comb begin : p_op_decode
    op_hit  = '0;
    op_mine = '0;
    for (int unsigned i = 1; i <= NumSources; i++) begin
      op_hit[i]  = op_word_sel_i[i>>5] & op_mask_i[i&31];
      op_mine[i] = (owner_q[i] == op_dom_i) & (sm_q[i] != SmInactive);
    end
  end

  // The notifier offers one source per cycle at most. The offer commits where the notifier's
  // re-check passes, evaluated here per source with the same terms: the offered domain's IE and
  // DM, no configuration pulse of the source or the domain in this cycle (one comparator and a
  // NumDomains-wide AND-OR, shared), and the source's own eligibility bit in that domain. Each
  // source clears itself from the registered offer and its own flops, so no tree over the
  // sources closes the loop; the notifier registers the same decision and sends one cycle later.
  logic offer_hit;
  logic offer_go;

  always_comb begin : p_offer_decode
    offer_hit = (src_cfg_wr_valid_i & (src_cfg_wr_src_i == msi_offer_src_i)) |
        (|(dom_cfg_wr_i & msi_offer_dom_onehot_i));
    offer_go = msi_offer_valid_i & ~offer_hit & (|(msi_offer_dom_onehot_i & dom_ie_i & dom_dm_i));
  end

  // The notifier re-pends one source per cycle at most, an IDC claims one source per cycle at
  // most: a comparator per source and input. A re-pend acts only in the domain that sent the
  // message, while it owns the source and is in MSI delivery mode.
  logic repend_dom_msi;

  assign repend_dom_msi = msi_repend_valid_i & dm_pad[msi_repend_dom_i];

  always_comb begin : p_sent_decode
    logic dom_elig;
    sent   = '0;
    repend = '0;
    claim  = '0;
    for (int unsigned i = 1; i <= NumSources; i++) begin
      dom_elig = 1'b0;
      for (int unsigned d = 0; d < NumDomains; d++) begin
        dom_elig = dom_elig | (msi_offer_dom_onehot_i[d] & msi_pend_q[d][i]);
      end
      sent[i] = offer_go & msi_offer_src_onehot_i[i] & dom_elig;
      repend[i] = repend_dom_msi & (msi_repend_src_i == SrcW'(i)) &
          (owner_q[i] == msi_repend_dom_i);
      claim[i] = idc_claim_valid_i & (idc_claim_src_i == SrcW'(i));
    end
  end

  // Requests on the pending bit: setip/setipnum of the owner domain or a re-pend (the rule of a
  // setipnum write); in_clrip/clripnum of the owner domain or a claim (the rules below decide
  // what a claim of a level source does); the sourcecfg operation's clear.
  always_comb begin : p_req_decode
    set_any = '0;
    clr_any = '0;
    cfg_clr = '0;
    for (int unsigned i = 1; i <= NumSources; i++) begin
      set_any[i] = (op_set_ip_i & op_hit[i] & op_mine[i]) | repend[i];
      clr_any[i] = (op_clr_ip_i & op_hit[i] & op_mine[i]) | claim[i];
      cfg_clr[i] = op_cfg_i & op_hit[i] & op_clr_pending_i;
    end
  end

  always_comb begin : p_mode_decode
    is_edge     = '0;
    is_level    = '0;
    is_detached = '0;
    direct      = '0;
    for (int unsigned i = 1; i <= NumSources; i++) begin
      is_edge[i]     = (sm_q[i] == SmEdge1) | (sm_q[i] == SmEdge0);
      is_level[i]    = (sm_q[i] == SmLevel1) | (sm_q[i] == SmLevel0);
      is_detached[i] = sm_q[i] == SmDetached;
      direct[i]      = ~dm_pad[owner_q[i]];
    end
  end

  // In the cycle after an SM or owner change the gateway's outputs still follow the old mode.
  assign rect_lvl  = rect_level_i & ~mode_chg_q & (is_edge | is_level);
  assign rect_rise = rect_rise_i & ~mode_chg_q & (is_edge | is_level);

  // ---------------------------------------------------------------------------------------------
  // Pending rules (register specification, section "Interpretations"). Edge sources: set by a
  // rising rectified edge or a set request, cleared by a clear request, a claim or a sent MSI.
  // Level sources in MSI mode: pending only while the rectified input is high; set by a rising
  // edge, or by a set request while the input is high; cleared when the input falls, by a
  // clear request or by a sent MSI, and not set again by the input staying high. Detached
  // sources: set by set requests, cleared by clear requests, claims and sent MSIs. A new edge
  // or set in the cycle of a clear, a claim or a send wins: the event is newer. A level source
  // in direct mode follows its rectified input: sets, clears and claims do not change it. A
  // sourcecfg operation that changes the SM or the owner clears pending last.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_pending_next
    logic keep;
    pending_d = '0;
    for (int unsigned i = 1; i <= NumSources; i++) begin
      keep = pending_q[i] & ~clr_any[i] & ~sent[i];
      if (is_detached[i]) begin
        pending_d[i] = set_any[i] | keep;
      end else if (is_edge[i]) begin
        pending_d[i] = rect_rise[i] | set_any[i] | keep;
      end else if (is_level[i] && direct[i]) begin
        pending_d[i] = rect_lvl[i];
      end else if (is_level[i]) begin
        pending_d[i] = rect_lvl[i] & (rect_rise[i] | set_any[i] | keep);
      end
      if (cfg_clr[i]) begin
        pending_d[i] = 1'b0;
      end
    end
  end

  always_comb begin : p_enable_next
    enable_d = '0;
    for (int unsigned i = 1; i <= NumSources; i++) begin
      enable_d[i] = enable_q[i];
      if (op_set_ie_i && op_hit[i] && op_mine[i]) begin
        enable_d[i] = 1'b1;
      end
      if (op_clr_ie_i && op_hit[i] && op_mine[i]) begin
        enable_d[i] = 1'b0;
      end
      if (op_cfg_i && op_hit[i] && op_clr_enable_i) begin
        enable_d[i] = 1'b0;
      end
    end
  end

  always_comb begin : p_cfg_next
    owner_d    = '0;
    sm_d       = {(NumSources + 1) {SmInactive}};
    mode_chg_d = '0;
    for (int unsigned i = 1; i <= NumSources; i++) begin
      owner_d[i]    = owner_q[i];
      sm_d[i]       = sm_q[i];
      mode_chg_d[i] = op_cfg_i & op_hit[i] & op_chg_i;
      if (op_cfg_i && op_hit[i]) begin
        owner_d[i] = op_owner_i;
        sm_d[i]    = op_sm_i;
      end
    end
  end

  // Eligibility from the next state: active in d, pending, enabled, IE and DM of d.
  always_comb begin : p_msi_pend_next
    msi_pend_d = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned i = 1; i <= NumSources; i++) begin
        msi_pend_d[d][i] = (owner_d[i] == DomW'(d)) & (sm_d[i] != SmInactive) & pending_d[i] &
            enable_d[i] & dom_ie_nxt_i[d] & dom_dm_nxt_i[d];
      end
    end
  end

  // Per domain, any source eligible, registered with msi_pend: the notifier's light-idle clock
  // request takes this flop instead of an OR over msi_pend_o, so its path to the gate's latch
  // starts at a register.
  always_comb begin : p_msi_pend_any_next
    for (int unsigned d = 0; d < NumDomains; d++) begin
      msi_pend_any_d[d] = |msi_pend_d[d];
    end
  end

  // Direct-mode eligibility from the next state: active in d, pending, enabled, d in direct mode
  // (DM = 0; only a domain with IDC harts has it), and the target's hart index an IDC hart of
  // d. IE is applied by the IDC's line.
  always_comb begin : p_idc_pend_next
    logic idc_ok;
    idc_pend_d = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned i = 1; i <= NumSources; i++) begin
        idc_ok = idc_fits_i[i] & IsIdcHart[d][idc_hart_i[i]];
        idc_pend_d[d][i] = (owner_d[i] == DomW'(d)) & (sm_d[i] != SmInactive) & pending_d[i] &
            enable_d[i] & ~dom_dm_nxt_i[d] & idc_ok;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_state_reg
    if (!rst_ni) begin
      owner_q        <= '0;
      sm_q           <= {(NumSources + 1) {SmInactive}};
      pending_q      <= '0;
      enable_q       <= '0;
      mode_chg_q     <= '0;
      msi_pend_q     <= '0;
      msi_pend_any_q <= '0;
      idc_pend_q     <= '0;
    end else begin
      owner_q        <= owner_d;
      sm_q           <= sm_d;
      pending_q      <= pending_d;
      enable_q       <= enable_d;
      mode_chg_q     <= mode_chg_d;
      msi_pend_q     <= msi_pend_d;
      msi_pend_any_q <= msi_pend_any_d;
      idc_pend_q     <= idc_pend_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read port: first level of the register read multiplexer (NumWords to 1), registered.
  // ---------------------------------------------------------------------------------------------
  logic    [PadSources-1:0][DomW-1:0] owner_pad;
  esk_sm_e [PadSources-1:0]           sm_pad;
  logic    [PadSources-1:0]           pending_pad;
  logic    [PadSources-1:0]           enable_pad;
  logic    [PadSources-1:0]           rect_pad;
  logic    [          31:0][DomW-1:0] rd_owner_d;
  logic    [          31:0][DomW-1:0] rd_owner_q;
  esk_sm_e [          31:0]           rd_sm_d;
  esk_sm_e [          31:0]           rd_sm_q;
  logic    [          31:0]           rd_pending_d;
  logic    [          31:0]           rd_pending_q;
  logic    [          31:0]           rd_enable_d;
  logic    [          31:0]           rd_enable_q;
  logic    [          31:0]           rd_rect_d;
  logic    [          31:0]           rd_rect_q;

  always_comb begin : p_rd_pad
    owner_pad   = '0;
    sm_pad      = {PadSources{SmInactive}};
    pending_pad = '0;
    enable_pad  = '0;
    rect_pad    = '0;
    for (int unsigned i = 1; i <= NumSources; i++) begin
      owner_pad[i]   = owner_q[i];
      sm_pad[i]      = sm_q[i];
      pending_pad[i] = pending_q[i];
      enable_pad[i]  = enable_q[i];
      rect_pad[i]    = rect_level_i[i];
    end
  end

  always_comb begin : p_rd_mux
    rd_owner_d   = '0;
    rd_sm_d      = {32{SmInactive}};
    rd_pending_d = '0;
    rd_enable_d  = '0;
    rd_rect_d    = '0;
    for (int unsigned w = 0; w < NumWords; w++) begin
      if (rd_word_i == WordW'(w)) begin
        for (int unsigned j = 0; j < 32; j++) begin
          rd_owner_d[j]   = owner_pad[w*32+j];
          rd_sm_d[j]      = sm_pad[w*32+j];
          rd_pending_d[j] = pending_pad[w*32+j];
          rd_enable_d[j]  = enable_pad[w*32+j];
          rd_rect_d[j]    = rect_pad[w*32+j];
        end
      end
    end
  end

  // Datapath register: loaded only when the register path asks.
  always_ff @(posedge clk_i) begin : p_rd_reg
    if (rd_en_i) begin
      rd_owner_q   <= rd_owner_d;
      rd_sm_q      <= rd_sm_d;
      rd_pending_q <= rd_pending_d;
      rd_enable_q  <= rd_enable_d;
      rd_rect_q    <= rd_rect_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign src_mode_o     = sm_q;
  assign src_mode_chg_o = mode_chg_q;
  assign msi_pend_o     = msi_pend_q;
  assign msi_pend_any_o = msi_pend_any_q;
  assign idc_pend_o     = idc_pend_q;
  assign rd_owner_o     = rd_owner_q;
  assign rd_sm_o        = rd_sm_q;
  assign rd_pending_o   = rd_pending_q;
  assign rd_enable_o    = rd_enable_q;
  assign rd_rect_o      = rd_rect_q;
  assign pending_o      = pending_q;
  assign enable_o       = enable_q;
  assign owner_o        = owner_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_aplic_src %m: illegal configuration: %s", CfgError);
    end
    if (NumWords > 32) begin
      $fatal(1, "esk_aplic_src %m: at most 1023 sources (32 words of 32)");
    end
  end

`ifndef SYNTHESIS
  // Checker view of the state, vector-wide.
  logic [NumSources:0] chk_inactive;
  logic [NumSources:0] chk_reserved;
  logic [NumSources:0] chk_owner_bad;
  logic [NumSources:0] chk_pend_overlap;
  logic [NumSources:0] chk_idc_overlap;
  logic [NumSources:0] chk_idc_msi;
  logic [NumSources:0] chk_lvl_direct;  // level source of a direct-mode domain, mode settled
  logic [NumSources:0] chk_claim_clr;  // a claim that clears an edge or detached source
  logic [NumSources:0] chk_repend_set;  // a re-pend that sets an edge or detached source
  logic [NumSources:0] chk_idc_not_direct;

  always_comb begin : p_chk
    chk_inactive     = '0;
    chk_reserved     = '0;
    chk_owner_bad    = '0;
    chk_pend_overlap = '0;
    for (int unsigned i = 0; i <= NumSources; i++) begin
      chk_inactive[i]  = sm_q[i] == SmInactive;
      chk_reserved[i]  = (sm_q[i] == SmReserved2) | (sm_q[i] == SmReserved3);
      chk_owner_bad[i] = 32'(owner_q[i]) >= NumDomains;
    end
    chk_idc_overlap    = '0;
    chk_idc_msi        = '0;
    chk_idc_not_direct = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned e = d + 1; e < NumDomains; e++) begin
        chk_pend_overlap = chk_pend_overlap | (msi_pend_q[d] & msi_pend_q[e]);
        chk_idc_overlap  = chk_idc_overlap | (idc_pend_q[d] & idc_pend_q[e]);
      end
      for (int unsigned e = 0; e < NumDomains; e++) begin
        chk_idc_msi = chk_idc_msi | (idc_pend_q[d] & msi_pend_q[e]);
      end
      if (dom_dm_i[d]) begin
        chk_idc_not_direct = chk_idc_not_direct | idc_pend_q[d];
      end
    end
    chk_lvl_direct = is_level & direct & ~mode_chg_q & ~cfg_clr;
    chk_claim_clr  = claim & (is_edge | is_detached) & ~rect_rise & ~set_any & ~cfg_clr;
    chk_repend_set = repend & (is_edge | is_detached) & ~cfg_clr;
  end

  // The committed source of the previous cycle, by a first-set search over the commits.
  logic [NumDomains-1:0] chk_pend_any;
  logic [      SrcW-1:0] sent_src_d;
  logic [      SrcW-1:0] sent_src_q;

  always_comb begin : p_chk_sent
    sent_src_d = '0;
    for (int unsigned i = 1; i <= NumSources; i++) begin
      if (sent[i]) begin
        sent_src_d = SrcW'(i);
      end
    end
    for (int unsigned d = 0; d < NumDomains; d++) begin
      chk_pend_any[d] = |msi_pend_q[d];
    end
  end

  always_ff @(posedge clk_i) begin : p_chk_sent_reg
    sent_src_q <= sent_src_d;
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // At most one register operation per cycle, on one word.
  a_op_onehot0 :
  assert property ($onehot0({op_set_ip_i, op_clr_ip_i, op_set_ie_i, op_clr_ie_i, op_cfg_i}));
  a_op_word_onehot0 :
  assert property ((op_set_ip_i | op_clr_ip_i | op_set_ie_i | op_clr_ie_i) |-> $onehot0(
      op_word_sel_i
  ));
  a_op_cfg_one_source :
  assert property (op_cfg_i |-> $onehot(op_word_sel_i) && $onehot(op_mask_i));
  a_op_cfg_legal_sm :
  assert property (op_cfg_i |-> (op_sm_i != SmReserved2) && (op_sm_i != SmReserved3));
  a_op_cfg_legal_owner :
  assert property (op_cfg_i |-> 32'(op_owner_i) < NumDomains);
  a_sent_in_range :
  assert property (msi_sent_valid_i |-> (msi_sent_src_i != '0) &&
                   (32'(msi_sent_src_i) <= NumSources));
  // The notifier's registered decision is this block's commit of the cycle before: the same
  // source, and no commit without its notice.
  a_offer_commit_agrees :
  assert property (msi_sent_valid_i == $past(|sent));
  a_offer_commit_src :
  assert property (msi_sent_valid_i |-> sent_src_q == msi_sent_src_i);
  a_offer_onehot :
  assert property (msi_offer_valid_i |-> $onehot(
      msi_offer_src_onehot_i
  ) && $onehot(
      msi_offer_dom_onehot_i
  ) && !msi_offer_src_onehot_i[0]);
  a_sent_onehot0 :
  assert property ($onehot0(sent));
  // The registered any-eligible flags are the OR of the eligibility registers, and a domain
  // has eligible sources only with IE and DM set.
  a_pend_any :
  assert property (msi_pend_any_q == chk_pend_any);
  a_pend_ie_dm :
  assert property ((msi_pend_any_q & ~(dom_ie_i & dom_dm_i)) == '0);
  a_repend_in_range :
  assert property (msi_repend_valid_i |-> (msi_repend_src_i != '0) &&
                   (32'(msi_repend_src_i) <= NumSources) &&
                   (32'(msi_repend_dom_i) < NumDomains));
  // No re-pend reaches a source owned by another domain than the one that sent the message:
  // the notifier drops the re-pend of a message whose source or domain was configured after
  // its issue, and every owner change comes with such a configuration write.
  a_repend_owner :
  assert property (msi_repend_valid_i |-> owner_q[msi_repend_src_i] == msi_repend_dom_i);
  a_claim_in_range :
  assert property (idc_claim_valid_i |-> (idc_claim_src_i != '0) &&
                   (32'(idc_claim_src_i) <= NumSources));
  // Pending rules: a level source of a direct-mode domain is pending exactly while its
  // rectified input is high; a claim clears an edge or detached source unless a new edge or
  // set comes with it; a re-pend sets an active edge or detached source.
  a_level_direct_follows :
  assert property ((($past(chk_lvl_direct) & (pending_q ^ $past(rect_level_i)))) == '0);
  a_claim_clears :
  assert property (($past(chk_claim_clr) & pending_q) == '0);
  a_repend_sets :
  assert property (($past(chk_repend_set) & ~pending_q) == '0);
  // Direct-mode eligibility: one domain at most, never also MSI-eligible, only in direct mode.
  a_idc_pend_one_domain :
  assert property (chk_idc_overlap == '0);
  a_idc_pend_not_msi :
  assert property (chk_idc_msi == '0);
  a_idc_pend_direct :
  assert property (chk_idc_not_direct == '0);
  // Ownership consistency: each source has one valid owner; at most one domain sees it eligible.
  a_owner_in_range :
  assert property (chk_owner_bad == '0);
  a_pend_one_domain :
  assert property (chk_pend_overlap == '0);
  // Inactive sources hold no pending or enable bit; reserved modes are never stored.
  a_inactive_clear :
  assert property (((pending_q | enable_q) & chk_inactive) == '0);
  a_no_reserved_sm :
  assert property (chk_reserved == '0);
  // Source 0 does not exist.
  a_src0_zero :
  assert property (!pending_q[0] && !enable_q[0] && (owner_q[0] == '0) &&
                   (sm_q[0] == SmInactive) && !mode_chg_q[0]);
  a_known :
  assert property (!$isunknown(
      {owner_q, sm_q, pending_q, enable_q, mode_chg_q, msi_pend_q, idc_pend_q}
  ));
`endif

endmodule
`default_nettype wire
