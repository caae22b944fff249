// esk_model_defs: the constants of the reference model, typed from the specification.
//
// Function: every offset, select, field encoding, response code and address-layout rule that the
// model needs, written here from "The RISC-V Advanced Interrupt Architecture" (Version 1.0,
// ratified), the register specification and the architecture specification of this block, and
// from "AMBA AXI and ACE Protocol Specification". Nothing here is taken from the design's
// package: the model reads only the configuration struct's fields and the port structs, so that
// a fault in any constant or function of the design's package shows up as a mismatch.
// No state; every function is a pure function of the configuration fields it is given.

// The tables below are the specification's, whole; the model does not use every entry, and each
// function reads only the configuration fields it needs.
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNUSEDSIGNAL */

// -----------------------------------------------------------------------------------------------
// AMBA AXI and ACE Protocol Specification: burst types (AxBURST) and responses (xRESP)
// -----------------------------------------------------------------------------------------------
localparam logic [1:0] MBurstFixed = 2'b00;
localparam logic [1:0] MBurstIncr = 2'b01;
localparam logic [1:0] MBurstWrap = 2'b10;
localparam logic [1:0] MRespOkay = 2'b00;
localparam logic [1:0] MRespExokay = 2'b01;
localparam logic [1:0] MRespSlverr = 2'b10;
localparam logic [1:0] MRespDecerr = 2'b11;

// -----------------------------------------------------------------------------------------------
// Limits of the AIA
// -----------------------------------------------------------------------------------------------
localparam int unsigned MMaxGuests = 63;  // GEILEN at most 63: hgeip bits 1..63
localparam int unsigned MPageBits = 12;  // one 4 KiB page per interrupt file

// The model's file index within a hart: 0 machine, 1 supervisor, 1 + g guest file g. It is the
// model's own numbering (the CSR port names files by privilege and VGEIN).
localparam int unsigned MFileM = 0;
localparam int unsigned MFileS = 1;

// -----------------------------------------------------------------------------------------------
// IMSIC: indirect-register selects (miselect, siselect, vsiselect) and eidelivery values
// -----------------------------------------------------------------------------------------------
localparam logic [11:0] MIselEidelivery = 12'h070;
localparam logic [11:0] MIselEithreshold = 12'h072;
localparam logic [11:0] MIselEip0 = 12'h080;
localparam logic [11:0] MIselEip63 = 12'h0BF;
localparam logic [11:0] MIselEie0 = 12'h0C0;
localparam logic [11:0] MIselEie63 = 12'h0FF;
localparam logic [31:0] MEidelivOff = 32'h0000_0000;
localparam logic [31:0] MEidelivOn = 32'h0000_0001;
localparam logic [31:0] MEidelivAplic = 32'h4000_0000;  // the optional APLIC-direct value

// -----------------------------------------------------------------------------------------------
// APLIC: source modes (sourcecfg SM), target and genmsi fields, register offsets
// -----------------------------------------------------------------------------------------------
localparam logic [2:0] MSmInactive = 3'd0;
localparam logic [2:0] MSmDetached = 3'd1;
localparam logic [2:0] MSmReserved2 = 3'd2;
localparam logic [2:0] MSmReserved3 = 3'd3;
localparam logic [2:0] MSmEdge1 = 3'd4;
localparam logic [2:0] MSmEdge0 = 3'd5;
localparam logic [2:0] MSmLevel1 = 3'd6;
localparam logic [2:0] MSmLevel0 = 3'd7;

localparam int unsigned MSrcCfgD = 10;  // sourcecfg delegate bit; child index in 9:0

localparam logic [31:0] MDomainSize = 32'h8000;  // one region of 32 KiB per domain
localparam logic [14:0] MOffDomaincfg = 15'h0000;
localparam logic [14:0] MOffSourcecfg1 = 15'h0004;  // sourcecfg[i] at 0x0004 + 4 * (i - 1)
localparam logic [14:0] MOffSourcecfgEnd = 15'h0FFC;
localparam logic [14:0] MOffMmsiaddrcfg = 15'h1BC0;
localparam logic [14:0] MOffMmsiaddrcfgh = 15'h1BC4;
localparam logic [14:0] MOffSmsiaddrcfg = 15'h1BC8;
localparam logic [14:0] MOffSmsiaddrcfgh = 15'h1BCC;
localparam logic [14:0] MOffSetip = 15'h1C00;  // setip[k] at 0x1C00 + 4 * k, k = 0..31
localparam logic [14:0] MOffSetipEnd = 15'h1C7C;
localparam logic [14:0] MOffSetipnum = 15'h1CDC;
localparam logic [14:0] MOffInClrip = 15'h1D00;
localparam logic [14:0] MOffInClripEnd = 15'h1D7C;
localparam logic [14:0] MOffClripnum = 15'h1DDC;
localparam logic [14:0] MOffSetie = 15'h1E00;
localparam logic [14:0] MOffSetieEnd = 15'h1E7C;
localparam logic [14:0] MOffSetienum = 15'h1EDC;
localparam logic [14:0] MOffClrie = 15'h1F00;
localparam logic [14:0] MOffClrieEnd = 15'h1F7C;
localparam logic [14:0] MOffClrienum = 15'h1FDC;
localparam logic [14:0] MOffSetipnumLe = 15'h2000;
localparam logic [14:0] MOffSetipnumBe = 15'h2004;
localparam logic [14:0] MOffGenmsi = 15'h3000;
localparam logic [14:0] MOffTarget1 = 15'h3004;  // target[i] at 0x3004 + 4 * (i - 1)
localparam logic [14:0] MOffTargetEnd = 15'h3FFC;
localparam logic [14:0] MOffIdc = 15'h4000;  // IDC of hart index h at 0x4000 + 32 * h
localparam logic [14:0] MOffIdcEnd = 15'h7FFC;
localparam int unsigned MIdcStride = 32;

// IDC registers, byte offsets within one 32-byte IDC structure
localparam logic [4:0] MIdcIdelivery = 5'h00;
localparam logic [4:0] MIdcIforce = 5'h04;
localparam logic [4:0] MIdcIthreshold = 5'h08;
localparam logic [4:0] MIdcTopi = 5'h18;
localparam logic [4:0] MIdcClaimi = 5'h1C;

// domaincfg fields
localparam logic [31:0] MDomaincfgFixed = 32'h8000_0000;  // bits 31:24 read 0x80
localparam int unsigned MDomaincfgIe = 8;
localparam int unsigned MDomaincfgDm = 2;

// -----------------------------------------------------------------------------------------------
// Control and status page (register specification, section "Control and status page")
// -----------------------------------------------------------------------------------------------
localparam logic [31:0] MCspOffset = 32'h2_0000;  // from AplicBase, behind four domain regions
localparam logic [31:0] MCspSize = 32'h1000;
localparam logic [11:0] MCspBlkid = 12'h000;
localparam logic [11:0] MCspHwcfg0 = 12'h004;
localparam logic [11:0] MCspHwcfg1 = 12'h008;
localparam logic [11:0] MCspHwcfg2 = 12'h00C;
localparam logic [11:0] MCspPwrstatus = 12'h010;
localparam logic [11:0] MCspPwrctrl = 12'h014;
localparam logic [11:0] MCspMsierrstatus = 12'h020;
localparam logic [11:0] MCspMsierraddrlo = 12'h024;
localparam logic [11:0] MCspMsierraddrhi = 12'h028;
localparam logic [11:0] MCspMsierrcount = 12'h02C;
localparam logic [11:0] MCspMsitimeout = 12'h030;
localparam logic [11:0] MCspMsiaxattr = 12'h034;
localparam logic [11:0] MCspRouteerrcount = 12'h040;
localparam logic [11:0] MCspRouteerrlast = 12'h044;
localparam logic [11:0] MCspClctrl0 = 12'h100;  // clctrl[c] at 0x100 + 8c, clstatus[c] + 4
localparam int unsigned MCspClStride = 8;
localparam logic [31:0] MCspBlkidValue = 32'hE5A1_0100;  // part 0xE5A1, version 1.0

// msierrstatus fields
localparam int unsigned MErrV = 0;
localparam int unsigned MErrOvf = 1;
localparam int unsigned MErrTo = 2;
localparam int unsigned MErrGenmsi = 3;
// clstatus fields
localparam int unsigned MClAsleep = 0;
localparam int unsigned MClWake = 1;
localparam int unsigned MClPending = 2;
// pwrstatus fields: Q-channel state 2:0, light idle active 4, last request denied 8, denial
// cause 15:12
localparam int unsigned MPwrStateLsb = 0;
localparam int unsigned MPwrLightIdle = 4;
localparam int unsigned MPwrDenied = 8;
localparam int unsigned MPwrCauseLsb = 12;
localparam logic [31:0] MPwrCauseMask = 32'h0000_F000;
// Q-channel state encoding of pwrstatus 2:0
localparam int unsigned MQRun = 0;
localparam int unsigned MQRequest = 1;
localparam int unsigned MQStopped = 2;
localparam int unsigned MQExit = 3;
localparam int unsigned MQDenied = 4;
localparam int unsigned MQContinue = 5;
// Denial cause encoding of pwrstatus 15:12 (8 to 15 reserved, never produced)
localparam int unsigned MDenyNone = 0;
localparam int unsigned MDenyEdge = 1;
localparam int unsigned MDenyAxiImsic = 2;
localparam int unsigned MDenyAxiAplic = 3;
localparam int unsigned MDenyCsr = 4;
localparam int unsigned MDenyWake = 5;
localparam int unsigned MDenyBusy = 6;
localparam int unsigned MDenyLate = 7;
localparam int unsigned MNumDenyCauses = 8;

// -----------------------------------------------------------------------------------------------
// Derived values of a configuration (register specification, "IMSIC aperture")
// -----------------------------------------------------------------------------------------------
// Bits needed to hold the values 0..n (at least 1).
function automatic int unsigned m_bits_for_values(int unsigned n);
  int unsigned b;
  b = 1;
  while ((1 << b) <= n) b++;
  return b;
endfunction

function automatic int unsigned m_files_per_hart(esk_pkg::esk_cfg_t cfg);
  return cfg.NumGuests + 2;
endfunction

// guest_sel_w: page-index bits of one hart in the supervisor region (0 = S file, g = guest g).
function automatic int unsigned m_guest_sel_w(esk_pkg::esk_cfg_t cfg);
  return m_bits_for_values(cfg.NumGuests);
endfunction

// Span of the machine (supervisor = 0) or the supervisor region.
function automatic logic [63:0] m_region_span(esk_pkg::esk_cfg_t cfg, bit supervisor);
  int unsigned s;
  s = supervisor ? m_guest_sel_w(cfg) : 0;
  if (cfg.GroupBits == 0) return 64'd1 << (cfg.HartIdxBits + s + MPageBits);
  return 64'd1 << (cfg.GroupShift + 24 + cfg.GroupBits);
endfunction

// Harts 0..NumIdcHarts-1 of domain d's hart set have an IDC in d.
function automatic bit m_idc_hart(esk_pkg::esk_cfg_t cfg, int unsigned d, int unsigned h);
  if (h >= cfg.NumIdcHarts || h >= cfg.NumHarts || d >= cfg.NumDomains) return 1'b0;
  return cfg.DomainHarts[d][h];
endfunction

// The legality rules the model depends on; an empty string when it can model cfg.
function automatic string m_cfg_error(esk_pkg::esk_cfg_t cfg);
  if (cfg.NumHarts < 1 || cfg.NumHarts > 32) return "NumHarts must be 1..32";
  if (cfg.NumClusters < 1 || cfg.NumClusters * cfg.HartsPerCluster != cfg.NumHarts)
    return "NumHarts must be NumClusters * HartsPerCluster";
  if (cfg.NumGuests < 1 || cfg.NumGuests > MMaxGuests) return "NumGuests must be 1..63";
  if ((cfg.NumIds + 1) % 64 != 0 || cfg.NumIds > 2047) return "NumIds must be 64k - 1, <= 2047";
  if (cfg.NumSources < 1 || cfg.NumSources > 1023) return "NumSources must be 1..1023";
  if (cfg.NumDomains < 1 || cfg.NumDomains > 4) return "NumDomains must be 1..4";
  if (cfg.HartXlen != 32 && cfg.HartXlen != 64) return "HartXlen must be 32 or 64";
  if (cfg.IprioBits < 1 || cfg.IprioBits > 8) return "IprioBits must be 1..8";
  if (cfg.NumIdcHarts > cfg.NumHarts) return "NumIdcHarts must be at most NumHarts";
  return "";
endfunction
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNUSEDPARAM */
