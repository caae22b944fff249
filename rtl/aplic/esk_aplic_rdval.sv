`default_nettype none
// esk_aplic_rdval: read values and the stored target form of the APLIC register access pipeline.
//
// Function: for the access in the Exec stage, the value a read of its register returns, for the
// registers outside the target RAM (domaincfg, sourcecfg from esk_aplic_srccfg, the msiaddrcfg
// registers as the domain's level shows them, the setip, in_clrip and setie words from the
// Select stage, genmsi, zero elsewhere); the form in which a written target is stored (the
// fields of the domain's delivery mode at the write: MSI mode hart index, guest index in a
// supervisor-level domain and EIID; direct mode hart index and bits 7:0, zero as 1); and a
// stored target as a read in the domain's current delivery mode shows it (direct mode: bits
// 17:8 zero and the IPRIO's implemented bits, zero as 1).
// Latency: combinational (one multiplexer level over registers of the pipeline).
// Handshakes: none.
module esk_aplic_rdval #(
    parameter  esk_pkg::esk_cfg_t Cfg        = esk_pkg::EskCfgTensorArray,
    // Derived, do not override.
    localparam int unsigned       NumDomains = Cfg.NumDomains,
    localparam int unsigned       DomW       = esk_pkg::dom_w(Cfg),
    localparam int unsigned       HartIdxW   = esk_pkg::HartIndexW,
    localparam int unsigned       EiidW      = esk_pkg::EiidW
) (
    // The access in Exec: register, domain, index in range, written value
    input  esk_pkg::esk_aplic_reg_e                                reg_i,
    input  logic                    [      DomW-1:0]               dom_i,
    input  logic                                                   ok_i,
    input  logic                    [          31:0]               wdata_i,
    // Values read in earlier stages: the 32-source word, the sourcecfg value
    input  logic                    [          31:0]               word_view_i,
    input  logic                    [          31:0]               srccfg_i,
    // Domain registers (esk_aplic_dom)
    input  logic                    [NumDomains-1:0]               dom_ie_i,
    input  logic                    [NumDomains-1:0]               dom_dm_i,
    input  esk_pkg::msi_addr_cfg_t                                 msi_addr_cfg_i,
    input  logic                                                   msi_lock_i,
    input  logic                    [NumDomains-1:0]               genmsi_busy_i,
    input  logic                    [NumDomains-1:0][HartIdxW-1:0] genmsi_hart_i,
    input  logic                    [NumDomains-1:0][   EiidW-1:0] genmsi_eiid_i,
    // Read value; stored form of a written target
    output logic                    [          31:0]               rdata_o,
    output logic                    [          31:0]               target_o,
    // A target read from the RAM as the domain's delivery mode shows it
    input  logic                    [          31:0]               ram_rdata_i,
    output logic                    [          31:0]               ram_view_o
);

  import esk_pkg::*;

  // Register field positions.
  localparam int unsigned TgtHartLsb = 18;
  localparam int unsigned TgtGuestLsb = 12;
  localparam int unsigned MsiLockBit = 31;
  localparam int unsigned GenmsiBusyBit = 12;
  localparam logic [7:0] DomaincfgTop = 8'h80;
  // Implemented bits of a direct-mode IPRIO.
  localparam logic [7:0] IprioMask = 8'((1 << Cfg.IprioBits) - 1);

  // Direct-mode IPRIO: the implemented bits of the value; zero becomes 1.
  function automatic logic [7:0] iprio_warl(logic [7:0] v);
    return ((v & IprioMask) == '0) ? 8'd1 : (v & IprioMask);
  endfunction

  logic dom_is_root;
  logic dom_is_machine;
  // Bit 11 of a target lies between the EIID and the Guest Index: no field.
  logic unused_wdata;

  assign unused_wdata   = wdata_i[EiidW];

  assign dom_is_root    = dom_i == '0;
  assign dom_is_machine = Cfg.DomainIsMachine[esk_pkg::DomIdxW'(dom_i)];

  always_comb begin : p_read_value
    rdata_o = '0;
    unique case (reg_i)
      RegDomaincfg: begin
        rdata_o[31:24] = DomaincfgTop;
        rdata_o[8]     = dom_ie_i[dom_i];
        rdata_o[2]     = dom_dm_i[dom_i];
      end
      RegSourcecfg: rdata_o = srccfg_i;
      RegMmsiaddrcfg: begin
        if (dom_is_machine) begin
          rdata_o = msi_addr_cfg_i.m_ppn[31:0];
        end
      end
      RegMmsiaddrcfgh: begin
        if (dom_is_machine) begin
          // A machine-level child reads L as 1 (it cannot write the registers).
          rdata_o[MsiLockBit] = msi_lock_i | ~dom_is_root;
          rdata_o[28:24]      = msi_addr_cfg_i.hhxs;
          rdata_o[22:20]      = msi_addr_cfg_i.m_lhxs;
          rdata_o[18:16]      = msi_addr_cfg_i.hhxw;
          rdata_o[15:12]      = msi_addr_cfg_i.lhxw;
          rdata_o[11:0]       = msi_addr_cfg_i.m_ppn[43:32];
        end
      end
      // The supervisor registers are the root's; a machine-level child reads them, a
      // supervisor-level domain has none of the four.
      RegSmsiaddrcfg: begin
        if (dom_is_machine) begin
          rdata_o = msi_addr_cfg_i.s_ppn[31:0];
        end
      end
      RegSmsiaddrcfgh: begin
        if (dom_is_machine) begin
          rdata_o[22:20] = msi_addr_cfg_i.s_lhxs;
          rdata_o[11:0]  = msi_addr_cfg_i.s_ppn[43:32];
        end
      end
      RegSetip, RegInClrip, RegSetie: begin
        if (ok_i) begin
          rdata_o = word_view_i;
        end
      end
      // genmsi belongs to MSI delivery mode: it reads zero while the domain is in direct mode.
      RegGenmsi: begin
        if (dom_dm_i[dom_i]) begin
          rdata_o[31:TgtHartLsb] = genmsi_hart_i[dom_i];
          rdata_o[GenmsiBusyBit] = genmsi_busy_i[dom_i];
          rdata_o[EiidW-1:0]     = genmsi_eiid_i[dom_i];
        end
      end
      default:      rdata_o = '0;
    endcase
  end

  // Target value as stored: the fields of the domain's delivery mode at the time of the write.
  always_comb begin : p_target_value
    target_o                = '0;
    target_o[31:TgtHartLsb] = wdata_i[31:TgtHartLsb];
    if (dom_dm_i[dom_i]) begin
      if (!dom_is_machine) begin
        target_o[TgtGuestLsb+:GuestIndexW] = wdata_i[TgtGuestLsb+:GuestIndexW];
      end
      target_o[EiidW-1:0] = wdata_i[EiidW-1:0];
    end else begin
      // Bits 7:0 are kept as written (0 as 1); reads and the IDCs see them through the IPRIO
      // rule, so the unimplemented IPRIO bits never show in direct mode.
      target_o[7:0] = (wdata_i[7:0] == 8'd0) ? 8'd1 : wdata_i[7:0];
    end
  end

  // A target as the domain's current delivery mode shows it. The RAM holds the value stored
  // under the mode of its write; in direct mode bits 17:8 read zero and IPRIO as the IDC uses
  // it (so a target stored in MSI mode, or never written, reads a legal IPRIO).
  assign ram_view_o = dom_dm_i[dom_i] ? ram_rdata_i :
      {ram_rdata_i[31:TgtHartLsb], 10'd0, iprio_warl(
      ram_rdata_i[7:0]
  )};

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_aplic_rdval %m: illegal configuration: %s", CfgError);
    end
    if (Cfg.IprioBits < 1 || Cfg.IprioBits > 8) begin
      $fatal(1, "esk_aplic_rdval %m: IprioBits must be 1 to 8");
    end
  end

endmodule
`default_nettype wire
