// esk_aperture_map: decode of an address against the block's IMSIC aperture.
//
// Function: maps an address to a hart and an interrupt file, a hole, or "outside", by the region
// layout of the register specification, section "IMSIC aperture": machine files at
// ImsicMBase + (group << (GroupShift + 24)) + (hart_in_group << 12), supervisor and guest files
// at ImsicSBase + (group << (GroupShift + 24)) + (hart_in_group << (guest_sel_w + 12)) +
// (k << 12). The offset within the page is not decoded here.
// Used by the aperture write and read methods and by the APLIC model's route check.
class esk_aperture_map;

  // The configuration is kept whole; the decode reads only its address-layout fields.
  /* verilator lint_off UNUSEDSIGNAL */
  esk_pkg::esk_cfg_t        cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  int unsigned              guest_bits;  // guest_sel_w: page-index bits of a hart in the S region
  logic              [63:0] m_span;
  logic              [63:0] s_span;

  function new(esk_pkg::esk_cfg_t cfg_in);
    cfg        = cfg_in;
    guest_bits = m_guest_sel_w(cfg_in);
    m_span     = m_region_span(cfg_in, 1'b0);
    s_span     = m_region_span(cfg_in, 1'b1);
  endfunction

  // Returns ApOutside, ApHole or ApFile; for ApFile, hart is the hart number and file the file
  // index within the hart (MFileM, MFileS, or 1 + g for guest g).
  function esk_ap_kind_e decode(logic [63:0] addr, output int unsigned hart,
                                output int unsigned file);
    logic        [63:0] off;
    logic        [63:0] page;
    logic        [63:0] sel;
    logic        [63:0] hart_in_group;
    logic        [63:0] group;
    logic        [63:0] mid;
    logic        [63:0] h;
    int unsigned        sel_bits;
    int unsigned        mid_lsb;
    bit                 supervisor;
    hart = 0;
    file = 0;
    if (addr >= cfg.ImsicMBase && addr < cfg.ImsicMBase + m_span) begin
      off        = addr - cfg.ImsicMBase;
      supervisor = 1'b0;
      sel_bits   = 0;
    end else if (addr >= cfg.ImsicSBase && addr < cfg.ImsicSBase + s_span) begin
      off        = addr - cfg.ImsicSBase;
      supervisor = 1'b1;
      sel_bits   = guest_bits;
    end else begin
      return ApOutside;
    end
    page          = off >> MPageBits;
    sel           = page & ((64'd1 << sel_bits) - 64'd1);
    hart_in_group = (page >> sel_bits) & ((64'd1 << cfg.HartIdxBits) - 64'd1);
    if (cfg.GroupBits == 0) begin
      // The region span is exactly the hart and guest fields: no other bit can be set.
      group = 64'd0;
    end else begin
      group   = off >> (cfg.GroupShift + 24);
      mid_lsb = cfg.HartIdxBits + sel_bits + MPageBits;
      mid     = (off >> mid_lsb) & ((64'd1 << (cfg.GroupShift + 24 - mid_lsb)) - 64'd1);
      if (mid != 64'd0) return ApHole;
    end
    h = (group << cfg.HartIdxBits) | hart_in_group;
    if (h >= 64'(cfg.NumHarts)) return ApHole;
    if (supervisor) begin
      if (sel > 64'(cfg.NumGuests)) return ApHole;
      file = MFileS + int'(sel);
    end else begin
      file = MFileM;
    end
    hart = int'(h);
    return ApFile;
  endfunction

endclass
