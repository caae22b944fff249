`default_nettype none
// esk_aplic_decode: register decode of one access of the APLIC register access pipeline.
//
// Function: from a domain-region access (domain, word offset, written value) the register it
// names (the register map of the register specification, section "APLIC domain registers"),
// the index the register needs and whether that index exists: the source number of sourcecfg
// and target (1..NumSources, 0 is domaincfg or genmsi), the word index of setip, in_clrip, setie
// and clrie (below the configuration's word count), the source number written to a by-number
// register (setipnum_be byte-swapped; 1..NumSources), and {hart index, register word} of the IDC
// area (an IDC hart of the domain's hart set, one of its five registers). Word offsets that name
// no register decode as reserved.
// Latency: combinational (word-offset compares and one range compare; used at the accept, from
// the AXI front end's registers).
// Handshakes: none.
module esk_aplic_decode #(
    parameter esk_pkg::esk_cfg_t Cfg = esk_pkg::EskCfgTensorArray,
    // [d][h]: hart index h is an IDC hart (below NumIdcHarts) in the hart set of domain d
    parameter logic [esk_pkg::MaxDomains-1:0][esk_pkg::MaxHarts-1:0] IsIdcHart = '0,
    // Derived, do not override.
    localparam int unsigned DomW = esk_pkg::dom_w(Cfg)
) (
    // The access
    input  logic                    [DomW-1:0] dom_i,
    input  logic                    [    12:0] off_i,    // byte offset bits 14:2
    input  logic                    [    31:0] wdata_i,
    // The register, its index, and whether the index exists
    output esk_pkg::esk_aplic_reg_e            reg_o,
    output logic                    [     9:0] idx_o,
    output logic                               ok_o
);

  import esk_pkg::*;

  localparam int unsigned NumSources = Cfg.NumSources;
  localparam int unsigned NumWords = (NumSources + 32) / 32;
  // Word offsets (byte offset bits 14:2) of the register map.
  localparam logic [12:0] WDomaincfg = AplicDomaincfg[14:2];
  localparam logic [12:0] WMmsiaddrcfg = AplicMmsiaddrcfg[14:2];
  localparam logic [12:0] WMmsiaddrcfgh = AplicMmsiaddrcfgh[14:2];
  localparam logic [12:0] WSmsiaddrcfg = AplicSmsiaddrcfg[14:2];
  localparam logic [12:0] WSmsiaddrcfgh = AplicSmsiaddrcfgh[14:2];
  localparam logic [12:0] WSetipnum = AplicSetipnum[14:2];
  localparam logic [12:0] WClripnum = AplicClripnum[14:2];
  localparam logic [12:0] WSetienum = AplicSetienum[14:2];
  localparam logic [12:0] WClrienum = AplicClrienum[14:2];
  localparam logic [12:0] WSetipnumLe = AplicSetipnumLe[14:2];
  localparam logic [12:0] WSetipnumBe = AplicSetipnumBe[14:2];
  localparam logic [12:0] WGenmsi = AplicGenmsi[14:2];
  // Arrays of 32 words: the word offset without its low five bits.
  localparam logic [7:0] WSetipBlk = AplicSetip[14:7];
  localparam logic [7:0] WInClripBlk = AplicInClrip[14:7];
  localparam logic [7:0] WSetieBlk = AplicSetie[14:7];
  localparam logic [7:0] WClrieBlk = AplicClrie[14:7];
  // Arrays of 1023 per-source words: the word offset without its low ten bits.
  localparam logic [2:0] WSourcecfgBlk = AplicDomaincfg[14:12];
  localparam logic [2:0] WTargetBlk = AplicGenmsi[14:12];
  // IDC structures: hart index bits of the word offset, and the registers that exist.
  localparam int unsigned IdcHartLsb = 3;
  localparam int unsigned IdcHartMsb = 11;
  localparam logic [7:0] IdcWords = 8'b1100_0111;  // idelivery, iforce, ithreshold, topi, claimi

  // The register of a word offset. The order of the tests matters where ranges overlap:
  // domaincfg is word 0 of the sourcecfg block's range, genmsi word 0 of the target block's.
  function automatic esk_aplic_reg_e decode(logic [12:0] w);
    esk_aplic_reg_e r;
    if (w == WDomaincfg) r = RegDomaincfg;
    else if (w[12:10] == WSourcecfgBlk) r = RegSourcecfg;
    else if (w == WMmsiaddrcfg) r = RegMmsiaddrcfg;
    else if (w == WMmsiaddrcfgh) r = RegMmsiaddrcfgh;
    else if (w == WSmsiaddrcfg) r = RegSmsiaddrcfg;
    else if (w == WSmsiaddrcfgh) r = RegSmsiaddrcfgh;
    else if (w[12:5] == WSetipBlk) r = RegSetip;
    else if (w == WSetipnum) r = RegSetipnum;
    else if (w[12:5] == WInClripBlk) r = RegInClrip;
    else if (w == WClripnum) r = RegClripnum;
    else if (w[12:5] == WSetieBlk) r = RegSetie;
    else if (w == WSetienum) r = RegSetienum;
    else if (w[12:5] == WClrieBlk) r = RegClrie;
    else if (w == WClrienum) r = RegClrienum;
    else if (w == WSetipnumLe) r = RegSetipnumLe;
    else if (w == WSetipnumBe) r = RegSetipnumBe;
    else if (w == WGenmsi) r = RegGenmsi;
    else if (w[12:10] == WTargetBlk) r = RegTarget;
    else if (w[12]) r = RegIdc;
    else r = RegReserved;
    return r;
  endfunction

  function automatic logic [31:0] byte_swap(logic [31:0] v);
    return {v[7:0], v[15:8], v[23:16], v[31:24]};
  endfunction

  esk_aplic_reg_e        cls;
  logic           [31:0] num;

  always_comb begin : p_decode
    cls   = decode(off_i);
    num   = (cls == RegSetipnumBe) ? byte_swap(wdata_i) : wdata_i;
    idx_o = '0;
    ok_o  = 1'b1;
    if (cls == RegSourcecfg || cls == RegTarget) begin
      idx_o = off_i[9:0];
      ok_o  = 32'(off_i[9:0]) <= NumSources;
    end else if (aplic_reg_is_word(cls)) begin
      idx_o = {5'b0, off_i[4:0]};
      ok_o  = 32'(off_i[4:0]) < NumWords;
    end else if (aplic_reg_is_num(cls)) begin
      idx_o = num[9:0];
      ok_o  = (num != '0) && (num <= 32'(NumSources));
    end else if (cls == RegIdc) begin
      // An IDC structure exists for the IDC harts in the domain's hart set; its reserved words
      // and every other structure read zero.
      idx_o = off_i[9:0];
      ok_o  = (32'(off_i[IdcHartMsb:IdcHartLsb]) < Cfg.NumIdcHarts) &&
          IsIdcHart[DomIdxW'(dom_i)][off_i[IdcHartLsb+:5]] && IdcWords[off_i[2:0]];
    end
  end

  assign reg_o = cls;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_aplic_decode %m: illegal configuration: %s", CfgError);
    end
    if (NumWords > 32) begin
      $fatal(1, "esk_aplic_decode %m: at most 1023 sources (32 words of 32)");
    end
  end

endmodule
`default_nettype wire
