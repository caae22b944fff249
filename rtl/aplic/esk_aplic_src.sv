`default_nettype none
// esk_aplic_src: per-source state of the APLIC domain block.
//
// Function: for every source 1..NumSources the owner domain, the source mode (SM), the pending
// bit and the enable bit, in flops; the pending rules of every source mode and delivery mode;
// the eligibility vectors msi_pend_o; a read port that returns the state of one 32-source word
// to the register read path. Source 0 does not exist: its state is constant zero.
// Latency: every update takes one cycle. A register operation (op_*_i, driven from a register
// by esk_aplic_regs), rect_rise_i/rect_level_i and msi_sent in cycle t change the state at the
// end of cycle t. msi_pend_o is registered and computed from the next state, so it changes at
// the same clock edge as pending, enable, owner, SM and the domain's IE and DM.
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
    localparam int unsigned       WordW      = esk_pkg::bits_for(NumWords)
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
    // Notifier: eligibility and sent messages
    output logic             [NumDomains-1:0][NumSources:0] msi_pend_o,
    input  logic                                            msi_sent_valid_i,
    input  logic             [      SrcW-1:0]               msi_sent_src_i,
    // Domain IE and DM, current and next state (esk_aplic_dom)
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
    // Per-source state for the direct-mode delivery controllers
    output logic             [  NumSources:0]               pending_o,
    output logic             [  NumSources:0]               enable_o,
    output logic             [  NumSources:0][    DomW-1:0] owner_o
);

  import esk_pkg::*;

  // Padded width of the read port's source range.
  localparam int unsigned PadSources = NumWords * 32;
  localparam int unsigned DomPad = 1 << DomW;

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

  // ---------------------------------------------------------------------------------------------
  // Per-source decode of the inputs
  // ---------------------------------------------------------------------------------------------
  logic    [  NumSources:0]               op_hit;  // the operation's word and mask select it
  logic    [  NumSources:0]               op_mine;  // owned by the access's domain and active
  logic    [  NumSources:0]               sent;  // msi_sent names it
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

  // The notifier commits one message per cycle at most: a comparator per source.
  always_comb begin : p_sent_decode
    sent = '0;
    for (int unsigned i = 1; i <= NumSources; i++) begin
      sent[i] = msi_sent_valid_i & (msi_sent_src_i == SrcW'(i));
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
  // Pending rules (register specification, section "Interpretations", items 3, 5 and 20).
  // A new edge in the cycle of a clear or a send wins: the event is newer than the clear.
  // A sourcecfg operation that changes the SM or the owner clears pending last.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_pending_next
    logic set_req;
    logic clr_req;
    logic keep;
    pending_d = '0;
    for (int unsigned i = 1; i <= NumSources; i++) begin
      set_req = op_set_ip_i & op_hit[i] & op_mine[i];
      clr_req = op_clr_ip_i & op_hit[i] & op_mine[i];
      keep    = pending_q[i] & ~clr_req & ~sent[i];
      if (is_detached[i]) begin
        pending_d[i] = set_req | keep;
      end else if (is_edge[i]) begin
        pending_d[i] = rect_rise[i] | set_req | keep;
      end else if (is_level[i] && direct[i]) begin
        pending_d[i] = rect_lvl[i];
      end else if (is_level[i]) begin
        pending_d[i] = rect_lvl[i] & (rect_rise[i] | set_req | keep);
      end
      if (op_cfg_i && op_hit[i] && op_clr_pending_i) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_state_reg
    if (!rst_ni) begin
      owner_q    <= '0;
      sm_q       <= {(NumSources + 1) {SmInactive}};
      pending_q  <= '0;
      enable_q   <= '0;
      mode_chg_q <= '0;
      msi_pend_q <= '0;
    end else begin
      owner_q    <= owner_d;
      sm_q       <= sm_d;
      pending_q  <= pending_d;
      enable_q   <= enable_d;
      mode_chg_q <= mode_chg_d;
      msi_pend_q <= msi_pend_d;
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
  assign rd_owner_o     = rd_owner_q;
  assign rd_sm_o        = rd_sm_q;
  assign rd_pending_o   = rd_pending_q;
  assign rd_enable_o    = rd_enable_q;
  assign rd_rect_o      = rd_rect_q;
  assign pending_o      = pending_q;
  assign enable_o       = enable_q;
  assign owner_o        = owner_q;

  initial begin : p_param_check
    if (esk_pkg::cfg_error(Cfg) != "") begin
      $fatal(1, "esk_aplic_src %m: illegal configuration: %s", esk_pkg::cfg_error(Cfg));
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
    for (int unsigned d = 0; d < NumDomains; d++) begin
      for (int unsigned e = d + 1; e < NumDomains; e++) begin
        chk_pend_overlap = chk_pend_overlap | (msi_pend_q[d] & msi_pend_q[e]);
      end
    end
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
  assert property (!$isunknown({owner_q, sm_q, pending_q, enable_q, mode_chg_q, msi_pend_q}));
`endif

endmodule
`default_nettype wire
