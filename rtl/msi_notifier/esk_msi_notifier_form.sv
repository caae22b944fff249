`default_nettype none
// esk_msi_notifier_form: MSI address formation and route check of the MSI notifier.
// Function: stage F (address) forms the MSI address of a launched message by the AIA formula
// from a registered copy of the root's msiaddrcfg fields and of the masks and shift amounts
// derived from them (machine PPN and LHXS for a machine-level domain, supervisor PPN and LHXS
// with the guest index for a supervisor-level one), checks that the target fits the formula
// (hart index inside LHXW + HHXW bits; supervisor guest index below 2^LHXS), and registers the
// file the target names in the block's own layout (hart index, FileM or FileS + guest). Stage
// C (check) decodes the address against the aperture (esk_msi_notifier_addr_dec) and applies
// the route check: a target that does not fit is refused; an address outside the aperture is
// external (sent whatever its EIID); an aperture address passes only if it maps to a file, that
// file is the one the target names, the hart is in the domain's hart set, the file level
// matches the domain and the EIID is 1..NumIds. Stage C registers the message, route_ok, and
// the source and domain one-hot, so the issue stage's re-check is an AND-OR over registers.
// Timing: the configuration copy takes every mask, adder and variable shift amount off the
// target path; after the RAM read stage F is one AND level, one 6-bit and one 3-bit barrel
// shifter and an OR level. Stage C's target compare runs beside the hart-number compare.
// Latency: a message accepted in cycle t is at out_* in t + 2; the copy lags msi_addr_cfg_i
// by one cycle.
// Handshakes: in valid/ready and out valid/ready; each stage holds while the next is full and
// not taking; in_ready_o = stage F empty or moving.
module esk_msi_notifier_form #(
    parameter  esk_pkg::esk_cfg_t Cfg        = esk_pkg::EskCfgTensorArray,
    parameter  type               msg_t      = logic,
    // Derived, do not override.
    localparam int unsigned       SrcW       = esk_pkg::src_w(Cfg),
    localparam int unsigned       DomW       = esk_pkg::dom_w(Cfg),
    localparam int unsigned       TagW       = esk_pkg::msi_tag_w(Cfg),
    localparam int unsigned       NumSources = Cfg.NumSources,
    localparam int unsigned       NumDomains = Cfg.NumDomains
) (
    input  logic                                              clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Address configuration (the root's msiaddrcfg fields)
    input  esk_pkg::msi_addr_cfg_t                            msi_addr_cfg_i,
    // Launched message: target fields and context
    input  logic                                              in_valid_i,
    output logic                                              in_ready_o,
    input  logic                                              in_gm_i,
    input  logic                   [                DomW-1:0] in_dom_i,
    input  logic                   [                SrcW-1:0] in_src_i,
    input  logic                   [                TagW-1:0] in_tag_i,
    input  logic                   [ esk_pkg::HartIndexW-1:0] in_hart_index_i,
    input  logic                   [esk_pkg::GuestIndexW-1:0] in_guest_i,
    input  logic                   [      esk_pkg::EiidW-1:0] in_eiid_i,
    // Checked message (the issue stage)
    output logic                                              out_valid_o,
    input  logic                                              out_ready_i,
    output msg_t                                              out_msg_o,
    output logic                                              out_route_ok_o,
    output logic                                              out_gm_o,
    output logic                   [                DomW-1:0] out_dom_o,
    output logic                   [                SrcW-1:0] out_src_o,
    output logic                   [            NumSources:0] out_src_onehot_o,
    output logic                   [          NumDomains-1:0] out_dom_onehot_o,
    // Stage C's next state, for the issue stage's registered offer: valid, a routable source
    // message, internal, and its tag
    output logic                                              next_valid_o,
    output logic                                              next_offerable_o,
    output logic                                              next_internal_o,
    output logic                   [                TagW-1:0] next_tag_o
);

  localparam int unsigned HartW = esk_pkg::hart_w(Cfg);
  localparam int unsigned FileW = esk_pkg::file_w(Cfg);
  localparam int unsigned IdW = esk_pkg::id_w(Cfg);
  localparam int unsigned EiidW = esk_pkg::EiidW;
  // Domain tables, padded to the index widths (entries past NumDomains or NumHarts are zero).
  localparam int unsigned DomPad = 1 << DomW;
  localparam int unsigned HartPad = 1 << HartW;

  function automatic logic [DomPad-1:0] machine_table();
    logic [DomPad-1:0] t;
    t = '0;
    for (int unsigned d = 0; d < Cfg.NumDomains; d++) begin
      t[d] = Cfg.DomainIsMachine[d];
    end
    return t;
  endfunction

  function automatic logic [DomPad-1:0][HartPad-1:0] hart_table();
    logic [DomPad-1:0][HartPad-1:0] t;
    t = '0;
    for (int unsigned d = 0; d < Cfg.NumDomains; d++) begin
      for (int unsigned h = 0; h < Cfg.NumHarts; h++) begin
        t[d][h] = Cfg.DomainHarts[d][h];
      end
    end
    return t;
  endfunction

  localparam logic [DomPad-1:0] DomainIsMachine = machine_table();
  localparam logic [DomPad-1:0][HartPad-1:0] DomainHarts = hart_table();

  // ---------------------------------------------------------------------------------------------
  // Address configuration copy: the fields and the values derived from them, registered. The
  // copy follows msi_addr_cfg_i one cycle later; a message formed in the cycle after a change
  // is stale (dom_cfg_wr) unless it is a genmsi, which the specification forms from the
  // registered fields.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned HartIndexW = esk_pkg::HartIndexW;
  localparam int unsigned GuestIndexW = esk_pkg::GuestIndexW;
  localparam int unsigned PpnW = esk_pkg::PpnW;
  localparam int unsigned AddrW = esk_pkg::AxiAddrW;
  localparam int unsigned GgAmtW = 6;  // HHXS + 15 - LHXW: 0..46
  localparam int unsigned GgBias = 3;  // keeps the shift amount positive for LHXW up to 15
  localparam int unsigned WideW = GgBias + PpnW;  // the group shifter's result
  // The file a target names in the block's own layout: FileM, or FileS + guest index.
  localparam int unsigned ExpFileW = GuestIndexW + 1;

  typedef struct packed {
    logic [PpnW-1:0]        m_ppn;
    logic [PpnW-1:0]        s_ppn;
    logic [2:0]             m_lhxs;
    logic [2:0]             s_lhxs;
    logic [HartIndexW-1:0]  fit_mask;    // hart index bits inside LHXW + HHXW
    logic [HartIndexW-1:0]  hh_mask;     // hart-within-group bits (LHXW)
    logic [HartIndexW-1:0]  gg_mask;     // group bits (HHXW above LHXW), in place
    logic [GgAmtW-1:0]      gg_amt;      // HHXS + 12 - LHXW + GgBias
    logic [GuestIndexW-1:0] guest_mask;  // guest indices below 2^LHXS (supervisor)
  } acfg_t;

  acfg_t acfg_d;
  acfg_t acfg_q;

  function automatic logic [HartIndexW-1:0] low_mask(int unsigned n);
    return (n >= HartIndexW) ? '1 : HartIndexW'((32'd1 << n) - 1);
  endfunction

  always_comb begin : p_acfg_next
    int unsigned lhxw;
    int unsigned hhxw;
    lhxw = 32'(msi_addr_cfg_i.lhxw);
    hhxw = 32'(msi_addr_cfg_i.hhxw);
    acfg_d = '0;
    acfg_d.m_ppn = msi_addr_cfg_i.m_ppn;
    acfg_d.s_ppn = msi_addr_cfg_i.s_ppn;
    acfg_d.m_lhxs = msi_addr_cfg_i.m_lhxs;
    acfg_d.s_lhxs = msi_addr_cfg_i.s_lhxs;
    acfg_d.fit_mask = low_mask(lhxw + hhxw);
    acfg_d.hh_mask = low_mask(lhxw);
    acfg_d.gg_mask = low_mask(lhxw + hhxw) & ~low_mask(lhxw);
    acfg_d.gg_amt = GgAmtW'(32'(msi_addr_cfg_i.hhxs) + 12 + GgBias - lhxw);
    acfg_d.guest_mask = (msi_addr_cfg_i.s_lhxs >= 3'(GuestIndexW)) ? '1 :
        GuestIndexW'((32'd1 << msi_addr_cfg_i.s_lhxs) - 1);
  end

  // A pipeline copy of a configuration input: loaded every cycle, so that it never misses a
  // change; it has no reset because nothing reads it before the first message, which comes many
  // cycles after reset.
  always_ff @(posedge clk_i) begin : p_acfg_reg
    acfg_q <= acfg_d;
  end

  // ---------------------------------------------------------------------------------------------
  // Stage F: address formation and the fit check
  // ---------------------------------------------------------------------------------------------
  logic                                 f_valid_d;
  logic                                 f_valid_q;
  logic                                 f_load;
  logic                                 f_move;
  logic                                 supervisor;
  logic               [GuestIndexW-1:0] guest;
  logic               [ HartIndexW-1:0] hh;
  logic               [ HartIndexW-1:0] gg;
  logic               [      WideW-1:0] gg_wide;
  logic                                 unused_gg_low;
  logic               [       PpnW-1:0] ppn;
  logic                                 fit_d;
  esk_pkg::axi_addr_t                   f_addr_d;
  esk_pkg::axi_addr_t                   f_addr_q;
  logic                                 f_fit_q;
  logic                                 f_gm_q;
  logic               [       DomW-1:0] f_dom_q;
  logic               [       SrcW-1:0] f_src_q;
  logic               [       TagW-1:0] f_tag_q;
  logic               [      EiidW-1:0] f_eiid_q;
  logic               [ HartIndexW-1:0] f_hart_index_q;
  logic               [   ExpFileW-1:0] exp_file_d;
  logic               [   ExpFileW-1:0] f_exp_file_q;
  logic                                 c_valid_d;
  logic                                 c_valid_q;
  logic                                 c_load;

  assign supervisor = ~DomainIsMachine[in_dom_i];

  // PPN = base | group << (HHXS + 12) | hart-within-group << LHXS | guest. The group field
  // sits at bit LHXW of the hart index; one left shift by HHXS + 12 - LHXW + GgBias and a fixed
  // select of GgBias bits up place it.
  always_comb begin : p_form
    guest = supervisor ? in_guest_i : '0;
    hh = in_hart_index_i & acfg_q.hh_mask;
    gg = in_hart_index_i & acfg_q.gg_mask;
    gg_wide = WideW'(gg) << acfg_q.gg_amt;
    ppn     = (supervisor ? acfg_q.s_ppn : acfg_q.m_ppn) | gg_wide[GgBias+:PpnW] |
        (PpnW'(hh) << (supervisor ? acfg_q.s_lhxs : acfg_q.m_lhxs)) | PpnW'(guest);
    f_addr_d = AddrW'({ppn, 12'h000});
    unused_gg_low = ^gg_wide[GgBias-1:0];  // below the PPN: dropped by the formula
    fit_d = ((in_hart_index_i & ~acfg_q.fit_mask) == '0) && ((guest & ~acfg_q.guest_mask) == '0);
    // In parallel with the formula: the file the target names, for the route check's compare
    // with the file the address names.
    exp_file_d = supervisor ? ExpFileW'(esk_pkg::FileS) + ExpFileW'(guest) :
        ExpFileW'(esk_pkg::FileM);
  end

  assign f_move     = f_valid_q & (~c_valid_q | out_ready_i);
  assign in_ready_o = ~f_valid_q | f_move;
  assign f_load     = in_valid_i & in_ready_o;
  assign c_load     = f_move;

  always_comb begin : p_valid_next
    f_valid_d = (f_valid_q & ~f_move) | f_load;
    c_valid_d = (c_valid_q & ~out_ready_i) | c_load;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_reg
    if (!rst_ni) begin
      f_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      f_valid_q <= f_valid_d;
      c_valid_q <= c_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : p_f_data_reg
    if (f_load) begin
      f_addr_q       <= f_addr_d;
      f_fit_q        <= fit_d;
      f_gm_q         <= in_gm_i;
      f_dom_q        <= in_dom_i;
      f_src_q        <= in_src_i;
      f_tag_q        <= in_tag_i;
      f_eiid_q       <= in_eiid_i;
      f_hart_index_q <= in_hart_index_i;
      f_exp_file_q   <= exp_file_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage C: aperture decode and route check
  // ---------------------------------------------------------------------------------------------
  logic                  dec_outside;
  logic                  dec_m_region;
  logic                  dec_file_ok;
  logic [     HartW-1:0] dec_hart;
  logic [     FileW-1:0] dec_file;
  logic                  hart_in_dom;
  logic                  level_ok;
  logic                  eiid_ok;
  logic                  names_target;
  logic                  route_ok;
  msg_t                  msg_d;
  msg_t                  c_msg_q;
  logic                  c_route_ok_q;
  logic                  c_gm_q;
  logic [      DomW-1:0] c_dom_q;
  logic [      SrcW-1:0] c_src_q;
  logic [  NumSources:0] c_src_onehot_d;
  logic [  NumSources:0] c_src_onehot_q;
  logic [NumDomains-1:0] c_dom_onehot_d;
  logic [NumDomains-1:0] c_dom_onehot_q;

  esk_msi_notifier_addr_dec #(
      .Cfg(Cfg)
  ) i_addr_dec (
      .addr_i    (f_addr_q),
      .outside_o (dec_outside),
      .m_region_o(dec_m_region),
      .file_ok_o (dec_file_ok),
      .hart_o    (dec_hart),
      .file_o    (dec_file)
  );

  assign hart_in_dom = DomainHarts[f_dom_q][dec_hart];
  assign level_ok = DomainIsMachine[f_dom_q] == dec_m_region;
  assign eiid_ok = (f_eiid_q != '0) && (32'(f_eiid_q) <= Cfg.NumIds);
  // The block's own files are laid out by its own hart-index layout; a domain's msiaddrcfg may
  // differ from it, so an aperture address can name another hart's or guest's file than the
  // target register does. Such a message is refused, never delivered there.
  assign names_target = (32'(dec_hart) == 32'(f_hart_index_q)) &&
      (32'(dec_file) == 32'(f_exp_file_q));
  assign route_ok    = f_fit_q & (dec_outside |
      (dec_file_ok & hart_in_dom & level_ok & eiid_ok & names_target));

  always_comb begin : p_msg
    msg_d          = '0;
    msg_d.internal = ~dec_outside;
    msg_d.hart     = dec_hart;
    msg_d.file     = dec_file;
    msg_d.id       = IdW'(f_eiid_q);
    msg_d.addr     = f_addr_q;
    msg_d.data     = 32'(f_eiid_q);
    msg_d.tag      = f_tag_q;
  end

  // One-hot source and domain of the message (a genmsi has source 0, which is never eligible).
  always_comb begin : p_onehot
    for (int unsigned i = 0; i <= NumSources; i++) begin
      c_src_onehot_d[i] = f_src_q == SrcW'(i);
    end
    for (int unsigned d = 0; d < NumDomains; d++) begin
      c_dom_onehot_d[d] = f_dom_q == DomW'(d);
    end
  end

  always_ff @(posedge clk_i) begin : p_c_data_reg
    if (c_load) begin
      c_src_onehot_q <= c_src_onehot_d;
      c_dom_onehot_q <= c_dom_onehot_d;
      c_msg_q        <= msg_d;
      c_route_ok_q   <= route_ok;
      c_gm_q         <= f_gm_q;
      c_dom_q        <= f_dom_q;
      c_src_q        <= f_src_q;
    end
  end

  assign out_valid_o      = c_valid_q;
  assign out_msg_o        = c_msg_q;
  assign out_route_ok_o   = c_route_ok_q;
  assign out_gm_o         = c_gm_q;
  assign out_dom_o        = c_dom_q;
  assign out_src_o        = c_src_q;
  assign out_src_onehot_o = c_src_onehot_q;
  assign next_valid_o     = c_valid_d;
  assign next_offerable_o = c_load ? (~f_gm_q & route_ok) : (~c_gm_q & c_route_ok_q);
  assign next_internal_o  = c_load ? ~dec_outside : c_msg_q.internal;
  assign next_tag_o       = c_load ? f_tag_q : c_msg_q.tag;
  assign out_dom_onehot_o = c_dom_onehot_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_notifier_form %m: illegal configuration: %s", CfgError);
    end
    if ($bits(
            out_msg_o.tag
        ) != TagW || $bits(
            out_msg_o.id
        ) != IdW || $bits(
            out_msg_o.hart
        ) != HartW || $bits(
            out_msg_o.file
        ) != FileW) begin
      $fatal(1, "esk_msi_notifier_form %m: msg_t does not match the configuration");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_in_dom_range :
  assert property (in_valid_i |-> 32'(in_dom_i) < Cfg.NumDomains);
  // Output handshake: valid held and payload stable until ready.
  a_out_stable :
  assert property (out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      {out_msg_o, out_route_ok_o, out_gm_o, out_dom_o, out_src_o}
  ));
  // A message that passes the route check names a reachable file and a legal identity.
  a_internal_ok :
  assert property (out_valid_o && out_route_ok_o && out_msg_o.internal |->
                   out_msg_o.id != '0 && 32'(out_msg_o.hart) < Cfg.NumHarts &&
                   32'(out_msg_o.file) < esk_pkg::files_per_hart(
      Cfg
  ));
  a_onehot :
  assert property (out_valid_o |-> $onehot(
      out_src_onehot_o
  ) && $onehot(
      out_dom_onehot_o
  ) && out_src_onehot_o[out_src_o] && out_dom_onehot_o[out_dom_o]);
  a_known :
  assert property (!$isunknown({in_ready_o, out_valid_o}));
  a_out_known :
  assert property (out_valid_o |-> !$isunknown(
      {out_msg_o, out_route_ok_o, out_gm_o, out_dom_o, out_src_o}
  ));
`endif

endmodule
`default_nettype wire
