`default_nettype none
// esk_msi_notifier_addr_dec: decode of an MSI address against the block's IMSIC aperture.
//
// Function: tells whether an address lies in the machine region, in the supervisor region or
// outside both (an external target), and for a region address whether it maps to an interrupt
// file: hart number {group, hart_in_group} below NumHarts, page index at most NumGuests in the
// supervisor region, zero bits between the hart field and the group field (register
// specification, section "IMSIC aperture"). hart_o and file_o (FileM, or FileS + k for page
// index k) are meaningful only when file_ok_o is high. The offset within the page is ignored:
// an MSI address formed by the APLIC formula always has page offset zero.
// Every field position comes from the configuration parameter, so the decode is constant
// masks: two region compares, two gap compares, the hart-number and page-index compares, one
// AND level and one 2:1 multiplexer level. The MSI ingress decodes the same layout.
// Latency: combinational, no clock.
// Handshakes: none.
module esk_msi_notifier_addr_dec #(
    parameter  esk_pkg::esk_cfg_t Cfg   = esk_pkg::EskCfgTensorArray,
    // Derived, do not override: field widths of the result.
    localparam int unsigned       HartW = esk_pkg::hart_w(Cfg),
    localparam int unsigned       FileW = esk_pkg::file_w(Cfg)
) (
    // Address
    input  esk_pkg::axi_addr_t             addr_i,
    // Decode
    output logic                           outside_o,   // in neither region: external target
    output logic                           m_region_o,  // in the machine region
    output logic                           file_ok_o,   // maps to an interrupt file
    output logic               [HartW-1:0] hart_o,
    output logic               [FileW-1:0] file_o
);

  localparam int unsigned AddrW = esk_pkg::AxiAddrW;
  localparam int unsigned PageBits = 12;
  localparam int unsigned GuestSelW = esk_pkg::guest_sel_w(Cfg);
  // First address bit of the group field, and of the hart-within-group field per region.
  localparam int unsigned GroupLsb = Cfg.GroupShift + 24;
  localparam int unsigned MHartLsb = PageBits;
  localparam int unsigned SHartLsb = PageBits + GuestSelW;
  // Hart numbers and page indices are compared at this width.
  localparam int unsigned NumW = 32;

  localparam esk_pkg::axi_addr_t One = AddrW'(1);
  localparam esk_pkg::axi_addr_t MSpan = esk_pkg::imsic_region_span(Cfg, 1'b0);
  localparam esk_pkg::axi_addr_t SSpan = esk_pkg::imsic_region_span(Cfg, 1'b1);
  // Address bits above the region span; they must equal the region base.
  localparam esk_pkg::axi_addr_t MBaseMask = ~(MSpan - One);
  localparam esk_pkg::axi_addr_t SBaseMask = ~(SSpan - One);
  // Right-aligned field masks.
  localparam esk_pkg::axi_addr_t HartMask = (One << Cfg.HartIdxBits) - One;
  localparam esk_pkg::axi_addr_t GroupMask = (One << Cfg.GroupBits) - One;
  localparam esk_pkg::axi_addr_t GuestMask = (One << GuestSelW) - One;
  // Gap between the top of the hart field and the group field (none without a group field:
  // the region then ends at the top of the hart field).
  localparam esk_pkg::axi_addr_t MGapMask = (Cfg.GroupBits == 0) ? '0 :
      ((One << GroupLsb) - One) & ~((One << (MHartLsb + Cfg.HartIdxBits)) - One);
  localparam esk_pkg::axi_addr_t SGapMask = (Cfg.GroupBits == 0) ? '0 :
      ((One << GroupLsb) - One) & ~((One << (SHartLsb + Cfg.HartIdxBits)) - One);

  logic            m_base_hit;
  logic            s_base_hit;
  logic            m_gap_clear;
  logic            s_gap_clear;
  logic [NumW-1:0] group;
  logic [NumW-1:0] m_hart;
  logic [NumW-1:0] s_hart;
  logic [NumW-1:0] s_page;
  logic            m_ok;
  logic            s_ok;

  assign m_base_hit = (addr_i & MBaseMask) == (Cfg.ImsicMBase & MBaseMask);
  assign s_base_hit = (addr_i & SBaseMask) == (Cfg.ImsicSBase & SBaseMask);
  assign m_gap_clear = (addr_i & MGapMask) == '0;
  assign s_gap_clear = (addr_i & SGapMask) == '0;

  assign group = NumW'((addr_i >> GroupLsb) & GroupMask) << Cfg.HartIdxBits;
  assign m_hart = group | NumW'((addr_i >> MHartLsb) & HartMask);
  assign s_hart = group | NumW'((addr_i >> SHartLsb) & HartMask);
  assign s_page = NumW'((addr_i >> PageBits) & GuestMask);

  assign m_ok = m_base_hit & m_gap_clear & (m_hart < NumW'(Cfg.NumHarts));
  assign s_ok = s_base_hit & s_gap_clear & (s_hart < NumW'(Cfg.NumHarts)) &
      (s_page <= NumW'(Cfg.NumGuests));

  // The regions do not overlap (esk_pkg::cfg_error), so at most one base compare hits.
  assign outside_o = ~m_base_hit & ~s_base_hit;
  assign m_region_o = m_base_hit;
  assign file_ok_o = m_ok | s_ok;
  assign hart_o = m_base_hit ? HartW'(m_hart) : HartW'(s_hart);
  assign file_o = m_base_hit ? FileW'(esk_pkg::FileM) : FileW'(esk_pkg::FileS + s_page);

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_notifier_addr_dec %m: illegal configuration: %s", CfgError);
    end
    if (Cfg.HartIdxBits + Cfg.GroupBits >= NumW) begin
      $fatal(1, "esk_msi_notifier_addr_dec %m: hart number wider than 31 bits");
    end
  end

`ifndef SYNTHESIS
  // Combinational checks, deferred so that they see settled values.
  always_comb begin : p_assert
    if (!$isunknown(addr_i)) begin
      a_regions_disjoint : assert final (!(m_base_hit && s_base_hit));
      a_outside_no_file : assert final (!(outside_o && file_ok_o));
      a_hart_in_range : assert final (!file_ok_o || 32'(hart_o) < Cfg.NumHarts);
      a_file_in_range : assert final (!file_ok_o || 32'(file_o) < esk_pkg::files_per_hart(Cfg));
    end
  end
`endif

endmodule
`default_nettype wire
