`default_nettype none
// esk_msi_ingress_addr_dec: IMSIC aperture address decoder.
//
// Function: maps one beat address to the interrupt file whose 4 KiB page holds it, following the
// architecture specification, section "Address map": the machine region (file 0 of hart h) and
// the supervisor region (file 1 + k for page index k of hart h, k = 0 the supervisor file). The
// hart number is {group, hart_in_group}. hole_o is set for an address outside both regions and
// for an address inside a region that maps to no file (hart number NumHarts or above, page index
// above NumGuests, a non-zero bit between the hart field and the group field). word0_o is set
// when the beat's 8-byte word is at offset 0 of its page (seteipnum_le and seteipnum_be).
// hart_o and file_o are valid only when hole_o is low.
// Timing: every field compare (region match against the base, gap bits zero, hart number below
// NumHarts, page index at most NumGuests) is one comparator tree on the address, all in
// parallel; one AND level combines them and one 2:1 multiplexer level picks the region's fields.
// Latency: combinational, no clock.
// Handshakes: none.
module esk_msi_ingress_addr_dec #(
    parameter  esk_pkg::esk_cfg_t Cfg   = esk_pkg::EskCfgTensorArray,
    // Derived, do not override: field widths of the result.
    localparam int unsigned       HartW = esk_pkg::hart_w(Cfg),
    localparam int unsigned       FileW = esk_pkg::file_w(Cfg)
) (
    // Beat address
    input  esk_pkg::axi_addr_t             addr_i,
    // Decoded file
    output logic                           hole_o,   // maps to no file: DECERR
    output logic                           word0_o,  // word at page offset 0
    output logic               [HartW-1:0] hart_o,
    output logic               [FileW-1:0] file_o
);

  localparam int unsigned AddrW = esk_pkg::AxiAddrW;
  localparam int unsigned PageW = 12;  // one 4 KiB page per interrupt file
  localparam int unsigned WordW = 3;  // 8-byte beat word within a page
  localparam int unsigned HartIdxBits = Cfg.HartIdxBits;
  localparam int unsigned GroupBits = Cfg.GroupBits;
  localparam int unsigned GuestSelW = esk_pkg::guest_sel_w(Cfg);
  // Address bit where the group field starts.
  localparam int unsigned GroupPos = Cfg.GroupShift + 24;
  // Address bit where the hart-within-group field starts in each region.
  localparam int unsigned MHartPos = PageW;
  localparam int unsigned SHartPos = PageW + GuestSelW;
  // Width of a hart number {group, hart_in_group} as the address carries it.
  localparam int unsigned HartNumW = 32;

  // Region spans and the address bits that select each region.
  localparam esk_pkg::axi_addr_t MSpan = esk_pkg::imsic_region_span(Cfg, 1'b0);
  localparam esk_pkg::axi_addr_t SSpan = esk_pkg::imsic_region_span(Cfg, 1'b1);
  localparam esk_pkg::axi_addr_t MRegionMask = ~(MSpan - AddrW'(1));
  localparam esk_pkg::axi_addr_t SRegionMask = ~(SSpan - AddrW'(1));
  // Field masks, in place in the address.
  localparam esk_pkg::axi_addr_t HartFieldMask = (AddrW'(1) << HartIdxBits) - AddrW'(1);
  localparam esk_pkg::axi_addr_t GroupFieldMask = (AddrW'(1) << GroupBits) - AddrW'(1);
  localparam esk_pkg::axi_addr_t GuestFieldMask = (AddrW'(1) << GuestSelW) - AddrW'(1);
  // Bits between the hart field and the group field; they must be zero. Without a group field
  // the region ends at the top of the hart field and there is no gap.
  localparam esk_pkg::axi_addr_t BelowGroupMask = (AddrW'(1) << GroupPos) - AddrW'(1);
  localparam esk_pkg::axi_addr_t MGapMask = (GroupBits == 0) ? '0 :
      BelowGroupMask & ~((AddrW'(1) << (MHartPos + HartIdxBits)) - AddrW'(1));
  localparam esk_pkg::axi_addr_t SGapMask = (GroupBits == 0) ? '0 :
      BelowGroupMask & ~((AddrW'(1) << (SHartPos + HartIdxBits)) - AddrW'(1));

  // Region match: the bits above the region span equal the base.
  logic                m_region;
  logic                s_region;
  // No non-zero bit between the hart field and the group field.
  logic                m_gap_zero;
  logic                s_gap_zero;
  // Fields of each region.
  logic [HartNumW-1:0] group_num;
  logic [HartNumW-1:0] m_hart_num;
  logic [HartNumW-1:0] s_hart_num;
  logic [HartNumW-1:0] s_guest;
  // The region's page maps to a file.
  logic                m_file_ok;
  logic                s_file_ok;

  assign m_region = ((addr_i ^ Cfg.ImsicMBase) & MRegionMask) == '0;
  assign s_region = ((addr_i ^ Cfg.ImsicSBase) & SRegionMask) == '0;
  assign m_gap_zero = (addr_i & MGapMask) == '0;
  assign s_gap_zero = (addr_i & SGapMask) == '0;

  assign group_num = HartNumW'((addr_i >> GroupPos) & GroupFieldMask) << HartIdxBits;
  assign m_hart_num = HartNumW'((addr_i >> MHartPos) & HartFieldMask) | group_num;
  assign s_hart_num = HartNumW'((addr_i >> SHartPos) & HartFieldMask) | group_num;
  assign s_guest = HartNumW'((addr_i >> PageW) & GuestFieldMask);

  assign m_file_ok = m_region && m_gap_zero && (m_hart_num < HartNumW'(Cfg.NumHarts));
  assign s_file_ok  = s_region && s_gap_zero && (s_hart_num < HartNumW'(Cfg.NumHarts))
      && (s_guest <= HartNumW'(Cfg.NumGuests));

  // The regions do not overlap (esk_pkg::cfg_error), so at most one of the two matches.
  assign hole_o = !(m_file_ok || s_file_ok);
  assign word0_o = addr_i[PageW-1:WordW] == '0;
  assign hart_o = s_region ? HartW'(s_hart_num) : HartW'(m_hart_num);
  assign file_o = s_region ? FileW'(esk_pkg::FileS + s_guest) : FileW'(esk_pkg::FileM);

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_ingress_addr_dec %m: illegal configuration: %s", CfgError);
    end
    if (HartIdxBits + GroupBits > 31) begin
      $fatal(1, "esk_msi_ingress_addr_dec %m: hart number wider than 31 bits");
    end
    if (GuestSelW + PageW + HartIdxBits > AddrW) begin
      $fatal(1, "esk_msi_ingress_addr_dec %m: supervisor region fields exceed the address");
    end
  end

`ifndef SYNTHESIS
  // Combinational checks, deferred so that they see settled values.
  always_comb begin : p_assert
    if (!$isunknown(addr_i)) begin
      a_regions_disjoint : assert final (!(m_region && s_region));
      a_file_in_range : assert final (hole_o || 32'(file_o) < esk_pkg::files_per_hart(Cfg));
      a_hart_in_range : assert final (hole_o || 32'(hart_o) < Cfg.NumHarts);
    end
  end
`endif

endmodule

`default_nettype wire
