// esk_pkg: shared definitions of the Esker-AIA interrupt subsystem.
//
// Holds the one configuration struct (esk_cfg_t), the two shipped configurations, the functions
// that derive every width and address layout from a configuration, the architectural encodings
// (source modes, indirect-register selects, register offsets, AXI codes) and the fixed-width
// structs of the external ports. Structs whose widths depend on the configuration are declared
// by the macros in esk_typedef.svh and passed to units as type parameters.
//
// No logic, no state. Every derived value is a constant function of the configuration.
`default_nettype none

package esk_pkg;

  // ---------------------------------------------------------------------------------------------
  // Architectural limits (the specification's)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned MaxHarts = 32;  // harts served by one block
  localparam int unsigned MaxDomains = 4;  // APLIC domains: the root and up to three children
  localparam int unsigned MaxGuests = 63;  // guest interrupt files per hart (GEILEN)
  localparam int unsigned MaxIds = 2047;  // identities per interrupt file
  localparam int unsigned MaxSources = 1023;  // wired sources
  localparam int unsigned DomIdxW = 2;  // bits of a domain index
  localparam int unsigned RowBits = 64;  // identities per SRAM row
  localparam int unsigned AxiAddrW = 64;  // every AXI port
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 8;
  localparam int unsigned CsrDataW = 64;  // hart CSR port data, XLEN 32 uses the low half
  localparam int unsigned HartIndexW = 14;  // APLIC target hart index field
  localparam int unsigned GuestIndexW = 6;  // APLIC target guest index field, hstatus.VGEIN
  localparam int unsigned EiidW = 11;  // APLIC target and genmsi EIID field
  localparam int unsigned PpnW = 44;  // msiaddrcfg base PPN

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    int unsigned NumHarts;  // harts served, 1..MaxHarts
    int unsigned NumClusters;  // hart clusters: one hart clock and one wake pair each
    int unsigned HartsPerCluster;  // NumHarts = NumClusters * HartsPerCluster; hart h is in
                                   // cluster h / HartsPerCluster
    int unsigned NumGuests;  // guest interrupt files per hart, 1..MaxGuests
    int unsigned NumIds;  // identities per file, 64k - 1 for k = 1..32
    int unsigned NumSources;  // wired sources, numbered 1..NumSources
    int unsigned NumDomains;  // APLIC domains, domain 0 is the root
    logic [MaxDomains-1:0][MaxHarts-1:0] DomainHarts;  // hart set of each domain
    logic [MaxDomains-1:0] DomainIsMachine;  // 1: machine level, 0: supervisor level
    logic [MaxDomains-1:0][DomIdxW-1:0] DomainParent;  // parent of each non-root domain
    int unsigned NumIdcHarts;  // harts 0..NumIdcHarts-1 have an IDC in direct mode
    int unsigned HartXlen;  // 32 or 64: width of the harts' CSR accesses
    int unsigned NumBanks;  // interrupt-file SRAM banks, a power of two
    int unsigned BankQueueDepth;  // per-bank, per-port input queue entries
    int unsigned WriteBufDepth;  // aperture write buffer: outstanding writes
    int unsigned DirectDepth;  // direct channel FIFO entries (the router's credits)
    int unsigned MsiInFlight;  // notifier messages in flight
    int unsigned AxiMstOutstanding;  // MSI master write slots (two AXI IDs each)
    logic [AxiAddrW-1:0] ImsicMBase;  // machine-level IMSIC region base
    logic [AxiAddrW-1:0] ImsicSBase;  // supervisor-level IMSIC region base
    int unsigned HartIdxBits;  // LHXW: hart-within-group bits of a hart index
    int unsigned GroupBits;  // HHXW: group bits of a hart index
    int unsigned GroupShift;  // HHXS: the group field starts at address bit GroupShift + 24
    logic [AxiAddrW-1:0] AplicBase;  // domain d's region at AplicBase + d * AplicDomainSize;
                                     // the control and status page at AplicBase + CspOffset
    int unsigned IprioBits;  // implemented bits of a direct-mode IPRIO and of ithreshold, 1..8
    logic [2:0] MsiAwProt;  // reset value of the MSI master's AWPROT (msi_axattr register)
    logic [3:0] MsiAwCache;  // reset value of the MSI master's AWCACHE
    logic [3:0] MsiAwQos;  // reset value of the MSI master's AWQOS
  } esk_cfg_t;

  // A build elaborates one shipped configuration; the other constant is then unused.
  /* verilator lint_off UNUSEDPARAM */

  // 32 harts in four clusters of eight; the root machine domain over all harts and three
  // supervisor domains: the management partition (harts 0..15) and two tenant partitions.
  localparam esk_cfg_t EskCfgTensorArray = '{
      NumHarts: 32,
      NumClusters: 4,
      HartsPerCluster: 8,
      NumGuests: 4,
      NumIds: 511,
      NumSources: 512,
      NumDomains: 4,
      DomainHarts: {32'hFF00_0000, 32'h00FF_0000, 32'h0000_FFFF, 32'hFFFF_FFFF},
      DomainIsMachine: 4'b0001,
      DomainParent: {2'd0, 2'd0, 2'd0, 2'd0},
      NumIdcHarts: 4,
      HartXlen: 64,
      NumBanks: 8,
      BankQueueDepth: 2,
      WriteBufDepth: 16,
      DirectDepth: 4,
      MsiInFlight: 8,
      AxiMstOutstanding: 8,
      ImsicMBase: 64'h0000_0000_2000_0000,
      ImsicSBase: 64'h0000_0000_2400_0000,
      HartIdxBits: 3,
      GroupBits: 2,
      GroupShift: 0,
      AplicBase: 64'h0000_0000_0C00_0000,
      IprioBits: 4,
      MsiAwProt: 3'b010,
      MsiAwCache: 4'b0000,
      MsiAwQos: 4'h0
  };

  // 2 harts in one cluster; the root machine domain and one supervisor domain over both harts.
  localparam esk_cfg_t EskCfgBringUp = '{
      NumHarts: 2,
      NumClusters: 1,
      HartsPerCluster: 2,
      NumGuests: 1,
      NumIds: 63,
      NumSources: 32,
      NumDomains: 2,
      DomainHarts: {32'h0, 32'h0, 32'h0000_0003, 32'h0000_0003},
      DomainIsMachine: 4'b0001,
      DomainParent: {2'd0, 2'd0, 2'd0, 2'd0},
      NumIdcHarts: 1,
      HartXlen: 32,
      NumBanks: 2,
      BankQueueDepth: 2,
      WriteBufDepth: 2,
      DirectDepth: 2,
      MsiInFlight: 2,
      AxiMstOutstanding: 2,
      ImsicMBase: 64'h0000_0000_2000_0000,
      ImsicSBase: 64'h0000_0000_2400_0000,
      HartIdxBits: 1,
      GroupBits: 0,
      GroupShift: 0,
      AplicBase: 64'h0000_0000_0C00_0000,
      IprioBits: 3,
      MsiAwProt: 3'b010,
      MsiAwCache: 4'b0000,
      MsiAwQos: 4'h0
  };
  /* verilator lint_on UNUSEDPARAM */

  // The configuration functions below each read only the fields they need.
  /* verilator lint_off UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Derived values. A width function never returns 0, so every field has at least one bit.
  // ---------------------------------------------------------------------------------------------
  function automatic int unsigned bits_for(int unsigned n);  // bits to index n items
    return (n <= 1) ? 1 : $clog2(n);
  endfunction

  function automatic int unsigned files_per_hart(esk_cfg_t cfg);  // M, S and the guests
    return cfg.NumGuests + 2;
  endfunction
  function automatic int unsigned num_files(esk_cfg_t cfg);
    return cfg.NumHarts * files_per_hart(cfg);
  endfunction
  function automatic int unsigned hart_w(esk_cfg_t cfg);
    return bits_for(cfg.NumHarts);
  endfunction
  function automatic int unsigned file_w(esk_cfg_t cfg);  // file index within a hart
    return bits_for(files_per_hart(cfg));
  endfunction
  function automatic int unsigned id_w(esk_cfg_t cfg);  // identity 0..NumIds
    return $clog2(cfg.NumIds + 1);
  endfunction
  function automatic int unsigned rows_per_file(esk_cfg_t cfg);
    return (cfg.NumIds + 1) / RowBits;
  endfunction
  function automatic int unsigned row_w(esk_cfg_t cfg);
    return bits_for(rows_per_file(cfg));
  endfunction
  function automatic int unsigned cluster_w(esk_cfg_t cfg);
    return bits_for(cfg.NumClusters);
  endfunction
  function automatic int unsigned src_w(esk_cfg_t cfg);  // source number 0..NumSources
    return $clog2(cfg.NumSources + 1);
  endfunction
  function automatic int unsigned src_words(esk_cfg_t cfg);  // 64-bit words over 0..NumSources
    return (cfg.NumSources + RowBits) / RowBits;
  endfunction
  function automatic int unsigned src_word_w(esk_cfg_t cfg);
    return bits_for(src_words(cfg));
  endfunction
  function automatic int unsigned dom_w(esk_cfg_t cfg);
    return bits_for(cfg.NumDomains);
  endfunction
  function automatic int unsigned bank_w(esk_cfg_t cfg);
    return bits_for(cfg.NumBanks);
  endfunction
  function automatic int unsigned set_tags(esk_cfg_t cfg);  // tag space of a set port
    return (cfg.WriteBufDepth > cfg.MsiInFlight) ? cfg.WriteBufDepth : cfg.MsiInFlight;
  endfunction
  function automatic int unsigned set_tag_w(esk_cfg_t cfg);
    return bits_for(set_tags(cfg));
  endfunction
  // Message tags: internal messages carry a notifier tag (0..MsiInFlight-1), external ones the
  // index of their external entry, which is also their AXI master write slot
  // (0..AxiMstOutstanding-1).
  function automatic int unsigned msi_tag_w(esk_cfg_t cfg);
    return bits_for((cfg.MsiInFlight > cfg.AxiMstOutstanding) ? cfg.MsiInFlight :
                    cfg.AxiMstOutstanding);
  endfunction
  // AXI MSI master IDs: write slot e (external entry e) owns the two AXI IDs {0, e} and {1, e},
  // with e in the low axi_mst_slot_w bits, so that a write retired by a B time-out keeps its ID
  // until its late B while the slot sends again with the other one. The pool holds
  // axi_mst_id_pool IDs for AxiMstOutstanding slots.
  function automatic int unsigned axi_mst_slot_w(esk_cfg_t cfg);
    return bits_for(cfg.AxiMstOutstanding);
  endfunction
  function automatic int unsigned axi_mst_id_pool(esk_cfg_t cfg);
    return 2 * cfg.AxiMstOutstanding;
  endfunction
  function automatic int unsigned idc_hart_w(esk_cfg_t cfg);  // IDC index 0..NumIdcHarts-1
    return bits_for(cfg.NumIdcHarts);
  endfunction
  function automatic int unsigned guest_sel_w(esk_cfg_t cfg);  // guest bits of an S-region page
    return bits_for(cfg.NumGuests + 1);
  endfunction

  // Interrupt-file rows live in NumBanks single-port banks. The row key is
  // {hart, file, row} with the row field padded to a power of two; the bank is the XOR of all
  // BankW-bit fields of the key (the lowest, the next, and so on to the top, the last one
  // narrower when BankW does not divide the key width), and the address within the bank is the
  // key without its lowest BankW bits. For a fixed address the lowest key bits take every value
  // once and the other fields are fixed, so the mapping is a bijection. Every key bit, hart
  // bits included, reaches the bank: consecutive rows of one file, the same row of
  // neighbouring files and the same row of one file kind on neighbouring harts fall in
  // different banks.
  function automatic int unsigned row_pad_w(esk_cfg_t cfg);  // 0 when a file has one row
    return (rows_per_file(cfg) <= 1) ? 0 : $clog2(rows_per_file(cfg));
  endfunction
  function automatic int unsigned row_key_w(esk_cfg_t cfg);
    return ((cfg.NumHarts <= 1) ? 0 : $clog2(cfg.NumHarts)) + file_w(cfg) + row_pad_w(cfg);
  endfunction
  function automatic int unsigned bank_depth(esk_cfg_t cfg);  // rows per bank
    return 1 << (row_key_w(cfg) - $clog2(cfg.NumBanks));
  endfunction
  function automatic int unsigned row_key(esk_cfg_t cfg, int unsigned hart, int unsigned file,
                                          int unsigned row);
    return (((hart << file_w(cfg)) | file) << row_pad_w(cfg)) | row;
  endfunction
  function automatic int unsigned row_bank(esk_cfg_t cfg, int unsigned key);
    int unsigned bank_bits;
    int unsigned bank;
    bank_bits = $clog2(cfg.NumBanks);
    bank      = 0;
    // A constant trip count: the fields of a row_key_w-bit key (one XOR tree per bank bit).
    for (int unsigned lsb = 0; lsb < row_key_w(cfg); lsb += bank_bits) begin
      bank = bank ^ ((key >> lsb) & (cfg.NumBanks - 1));
    end
    return bank;
  endfunction
  // Address of a row within its bank. When the row field has at least BankW bits, the address
  // is {file, hart, row without its lowest BankW bits}: the file field on top, so that the rows
  // of a bank fill addresses 0..bank_rows-1 without a gap whatever the number of files per hart
  // (six at tensor-array, of eight file codes). Otherwise it is the key without its lowest BankW
  // bits. Either way the address is a permutation of every key bit but the lowest BankW, so
  // (row_bank, row_addr) is still a bijection of the key.
  function automatic int unsigned row_addr(esk_cfg_t cfg, int unsigned key);
    int unsigned bank_bits;
    int unsigned hart_bits;
    int unsigned row_hi_w;
    int unsigned row_hi;
    int unsigned file;
    int unsigned hart;
    bank_bits = $clog2(cfg.NumBanks);
    hart_bits = (cfg.NumHarts <= 1) ? 0 : $clog2(cfg.NumHarts);
    if (row_pad_w(cfg) < bank_bits) return key >> bank_bits;
    row_hi_w = row_pad_w(cfg) - bank_bits;
    row_hi   = (key & ((32'd1 << row_pad_w(cfg)) - 32'd1)) >> bank_bits;
    file     = (key >> row_pad_w(cfg)) & ((32'd1 << file_w(cfg)) - 32'd1);
    hart     = key >> (row_pad_w(cfg) + file_w(cfg));
    return (((file << hart_bits) | hart) << row_hi_w) | row_hi;
  endfunction
  // Addresses in use per bank: every address of a row that exists is below this.
  function automatic int unsigned bank_rows(esk_cfg_t cfg);
    int unsigned hart_bits;
    hart_bits = (cfg.NumHarts <= 1) ? 0 : $clog2(cfg.NumHarts);
    if (row_pad_w(cfg) < $clog2(cfg.NumBanks)) return bank_depth(cfg);
    return files_per_hart(cfg) << (hart_bits + row_pad_w(cfg) - $clog2(cfg.NumBanks));
  endfunction

  // RAMs of a bank. The bank_rows addresses are cut into groups of bank_group_rows (a power of
  // two), group g holding addresses g * bank_group_rows and up. The bank has bank_rams RAMs of
  // 2 * bank_group_rows rows (at least two RAMs): RAM i holds the eip rows of group i in its
  // lower half and the eie rows of group i + 1 (group 0 for the last RAM) in its upper half, so
  // the eip and eie rows of one address are always in two different RAMs and are read in one
  // cycle. The group size keeps the unused rows fewest, the larger size on a tie, among the
  // sizes that give RAMs of at least BankRamMinRows rows where the bank has that many: the RAM
  // wrapper keeps arrays of up to 4,096 bits in flops and maps larger ones onto macros of 128
  // or 256 rows. Tensor-array: 192 addresses, groups of 64, three RAMs of 128 x 64 per bank.
  localparam int unsigned BankRamMinRows = 128;
  function automatic int unsigned bank_group_rows(esk_cfg_t cfg);
    int unsigned used;
    int unsigned best;
    int unsigned best_words;
    bit          big_fits;
    used       = bank_rows(cfg);
    // A group size of at least BankRamMinRows / 2 that still gives two groups.
    big_fits   = used > BankRamMinRows / 2;
    best       = 1;
    best_words = 0;
    for (int unsigned size = 1; size < used; size = size * 2) begin
      int unsigned words;
      words = ((used + size - 1) / size) * 2 * size;
      if (!big_fits || 2 * size >= BankRamMinRows) begin
        if (best_words == 0 || words <= best_words) begin
          best       = size;
          best_words = words;
        end
      end
    end
    return best;
  endfunction
  function automatic int unsigned bank_rams(esk_cfg_t cfg);
    int unsigned n;
    n = (bank_rows(cfg) + bank_group_rows(cfg) - 1) / bank_group_rows(cfg);
    return (n < 2) ? 2 : n;
  endfunction
  function automatic int unsigned bank_ram_rows(esk_cfg_t cfg);
    return 2 * bank_group_rows(cfg);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // APLIC domain regions
  localparam int unsigned AplicDomainSize = 32'h8000;  // 32 KiB per domain
  localparam int unsigned AplicIdcBase = 32'h4000;  // IDC structures, 32 bytes per hart index
  localparam int unsigned AplicIdcStride = 32;

  // Control and status page: one 4 KiB page behind the domain regions, served by the APLIC
  // slave (register specification, section "Control and status page").
  localparam int unsigned CspOffset = MaxDomains * AplicDomainSize;  // 0x2_0000 from AplicBase
  localparam int unsigned CspSize = 32'h1000;
  localparam int unsigned CspWordW = 10;  // word offset within the page
  localparam logic [31:0] CspBlockId = 32'hE5A1_0100;  // part 0xE5A1, version 1.0

  // IMSIC region sizes: the M region holds one page per hart, the S region 2^guest_sel_w pages
  // per hart (the supervisor file at guest index 0, guest g at page g).
  function automatic logic [AxiAddrW-1:0] imsic_region_span(esk_cfg_t cfg, bit supervisor);
    int unsigned lhxs;
    lhxs = supervisor ? guest_sel_w(cfg) : 0;
    if (cfg.GroupBits == 0) return AxiAddrW'(1) << (cfg.HartIdxBits + lhxs + 12);
    return AxiAddrW'(1) << (cfg.GroupShift + 24 + cfg.GroupBits);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Encodings
  // ---------------------------------------------------------------------------------------------
  // Interrupt file index within a hart: 0 machine, 1 supervisor, 1 + g guest g (g = 1..NumGuests)
  localparam int unsigned FileM = 0;
  localparam int unsigned FileS = 1;

  // APLIC sourcecfg source modes (SM field)
  typedef enum logic [2:0] {
    SmInactive = 3'd0,
    SmDetached = 3'd1,
    SmReserved2 = 3'd2,
    SmReserved3 = 3'd3,
    SmEdge1 = 3'd4,
    SmEdge0 = 3'd5,
    SmLevel1 = 3'd6,
    SmLevel0 = 3'd7
  } esk_sm_e;

  // Indirect register selects (miselect, siselect, vsiselect)
  localparam logic [11:0] IselEidelivery = 12'h070;
  localparam logic [11:0] IselEithreshold = 12'h072;
  localparam logic [11:0] IselEip0 = 12'h080;
  localparam logic [11:0] IselEip63 = 12'h0BF;
  localparam logic [11:0] IselEie0 = 12'h0C0;
  localparam logic [11:0] IselEie63 = 12'h0FF;

  // IMSIC interrupt-file page offsets
  localparam logic [11:0] ImsicSeteipnumLe = 12'h000;
  localparam logic [11:0] ImsicSeteipnumBe = 12'h004;

  // APLIC domain register offsets (each register 32 bits)
  localparam logic [14:0] AplicDomaincfg = 15'h0000;
  localparam logic [14:0] AplicSourcecfg = 15'h0004;  // sourcecfg[i] at 0x0004 + 4 * (i - 1)
  localparam logic [14:0] AplicMmsiaddrcfg = 15'h1BC0;
  localparam logic [14:0] AplicMmsiaddrcfgh = 15'h1BC4;
  localparam logic [14:0] AplicSmsiaddrcfg = 15'h1BC8;
  localparam logic [14:0] AplicSmsiaddrcfgh = 15'h1BCC;
  localparam logic [14:0] AplicSetip = 15'h1C00;  // setip[k] at 0x1C00 + 4 * k
  localparam logic [14:0] AplicSetipnum = 15'h1CDC;
  localparam logic [14:0] AplicInClrip = 15'h1D00;
  localparam logic [14:0] AplicClripnum = 15'h1DDC;
  localparam logic [14:0] AplicSetie = 15'h1E00;
  localparam logic [14:0] AplicSetienum = 15'h1EDC;
  localparam logic [14:0] AplicClrie = 15'h1F00;
  localparam logic [14:0] AplicClrienum = 15'h1FDC;
  localparam logic [14:0] AplicSetipnumLe = 15'h2000;
  localparam logic [14:0] AplicSetipnumBe = 15'h2004;
  localparam logic [14:0] AplicGenmsi = 15'h3000;
  localparam logic [14:0] AplicTarget = 15'h3004;  // target[i] at 0x3004 + 4 * (i - 1)
  // The register a word offset of a domain region names (APLIC register access pipeline)
  typedef enum logic [4:0] {
    RegReserved,
    RegDomaincfg,
    RegSourcecfg,
    RegMmsiaddrcfg,
    RegMmsiaddrcfgh,
    RegSmsiaddrcfg,
    RegSmsiaddrcfgh,
    RegSetip,
    RegSetipnum,
    RegInClrip,
    RegClripnum,
    RegSetie,
    RegSetienum,
    RegClrie,
    RegClrienum,
    RegSetipnumLe,
    RegSetipnumBe,
    RegGenmsi,
    RegTarget,
    RegIdc
  } esk_aplic_reg_e;
  // The by-number registers (the source number is the written value) and the 32-source word
  // registers (the word index is the low five bits of the word offset).
  function automatic logic aplic_reg_is_num(esk_aplic_reg_e r);
    return (r == RegSetipnum) || (r == RegClripnum) || (r == RegSetienum) ||
        (r == RegClrienum) || (r == RegSetipnumLe) || (r == RegSetipnumBe);
  endfunction
  function automatic logic aplic_reg_is_word(esk_aplic_reg_e r);
    return (r == RegSetip) || (r == RegInClrip) || (r == RegSetie) || (r == RegClrie);
  endfunction
  // IDC registers, offsets within one hart's 32-byte IDC structure
  localparam logic [4:0] IdcIdelivery = 5'h00;
  localparam logic [4:0] IdcIforce = 5'h04;
  localparam logic [4:0] IdcIthreshold = 5'h08;
  localparam logic [4:0] IdcTopi = 5'h18;
  localparam logic [4:0] IdcClaimi = 5'h1C;

  // Control and status page register offsets (bytes within the page)
  localparam logic [11:0] CspBlkid = 12'h000;  // RO block identification
  localparam logic [11:0] CspHwcfg0 = 12'h004;  // RO harts, guests, domains, IDC harts, clusters
  localparam logic [11:0] CspHwcfg1 = 12'h008;  // RO identities, sources, IPRIO bits
  localparam logic [11:0] CspHwcfg2 = 12'h00C;  // RO harts per cluster, hart XLEN
  localparam logic [11:0] CspPwrStatus = 12'h010;  // RO power state and Q-channel record
  localparam logic [11:0] CspPwrCtrl = 12'h014;  // RW light-idle enable
  localparam logic [11:0] CspMsiErrStatus = 12'h020;  // RW1C MSI master error record
  localparam logic [11:0] CspMsiErrAddrLo = 12'h024;  // RO address of the recorded write
  localparam logic [11:0] CspMsiErrAddrHi = 12'h028;
  localparam logic [11:0] CspMsiErrCount = 12'h02C;  // RO saturating error count
  localparam logic [11:0] CspMsiTimeout = 12'h030;  // RW B timeout in fabric cycles, 0 off
  localparam logic [11:0] CspMsiAxattr = 12'h034;  // RW AWPROT, AWCACHE, AWQOS of MSI writes
  localparam logic [11:0] CspRouteErrCount = 12'h040;  // RO saturating refused-message count
  localparam logic [11:0] CspRouteErrLast = 12'h044;  // RO last refused message
  localparam logic [11:0] CspClusterBase = 12'h100;  // cluster c: ctrl at 0x100 + 8c
  localparam int unsigned CspClusterStride = 8;  // ctrl, then status at + 4

  // Q-channel device states (AMBA Low Power Interface Specification, Q-Channel)
  typedef enum logic [2:0] {
    QRun      = 3'd0,
    QRequest  = 3'd1,
    QStopped  = 3'd2,
    QExit     = 3'd3,
    QDenied   = 3'd4,
    QContinue = 3'd5
  } esk_qstate_e;

  // Cause of the most recent quiesce deny (pwrstatus 15:12; power controller unit page)
  typedef enum logic [3:0] {
    QDenyNone     = 4'd0,  // no request denied since reset
    QDenyEdge     = 4'd1,  // a wired-source transition seen by the armed always-on detection
    QDenyAxiImsic = 4'd2,  // an AW or AR waited at the IMSIC aperture port
    QDenyAxiAplic = 4'd3,  // an AW or AR waited at the APLIC port
    QDenyCsr      = 4'd4,  // a CSR request waited at a hart port
    QDenyWake     = 4'd5,  // a cluster wake request was in progress
    QDenyBusy     = 4'd6,  // the units did not become idle within the quiesce timeout
    QDenyLate     = 4'd7   // a unit became busy after the fabric had accepted
  } esk_qdeny_e;

  // AXI
  typedef enum logic [1:0] {
    AxiBurstFixed = 2'b00,
    AxiBurstIncr  = 2'b01,
    AxiBurstWrap  = 2'b10
  } esk_axi_burst_e;
  typedef enum logic [1:0] {
    AxiRespOkay   = 2'b00,
    AxiRespExokay = 2'b01,
    AxiRespSlverr = 2'b10,
    AxiRespDecerr = 2'b11
  } esk_axi_resp_e;

  // File-bank row operations of the CSR path (a claim is a Clear of one eip bit)
  typedef enum logic [1:0] {
    BankFuncRead  = 2'd0,  // no change
    BankFuncWrite = 2'd1,  // row = (row & ~mask) | (data & mask)
    BankFuncSet   = 2'd2,  // row = row | (data & mask)
    BankFuncClear = 2'd3   // row = row & ~(data & mask)
  } esk_bank_func_e;

  // Per-file interrupt registers held in flops
  typedef enum logic [0:0] {
    IregEidelivery  = 1'b0,
    IregEithreshold = 1'b1
  } esk_ireg_e;

  // Hart CSR port
  typedef enum logic [1:0] {
    CsrOpRead  = 2'd0,  // csrr: no side effect
    CsrOpWrite = 2'd1,  // csrrw: returns the old value
    CsrOpSet   = 2'd2,  // csrrs with a nonzero operand
    CsrOpClear = 2'd3   // csrrc with a nonzero operand
  } esk_csr_op_e;
  typedef enum logic [1:0] {
    CsrRegIreg  = 2'd0,  // mireg, sireg, vsireg: the register named by isel
    CsrRegTopei = 2'd1,  // mtopei, stopei, vstopei: any write claims
    CsrRegHgeip = 2'd2,  // hgeip, read only
    CsrRegHgeie = 2'd3   // hgeie
  } esk_csr_reg_e;
  typedef enum logic [1:0] {
    PrivM  = 2'd0,
    PrivS  = 2'd1,
    PrivVs = 2'd2
  } esk_priv_e;

  // ---------------------------------------------------------------------------------------------
  // Fixed-width external port structs
  // ---------------------------------------------------------------------------------------------
  typedef logic [AxiAddrW-1:0] axi_addr_t;
  typedef logic [AxiDataW-1:0] axi_data_t;
  typedef logic [AxiStrbW-1:0] axi_strb_t;
  typedef logic [AxiIdW-1:0] axi_id_t;

  typedef struct packed {
    axi_id_t    id;
    axi_addr_t  addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_chan_t;  // AW and AR
  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
    logic      last;
  } axi_w_chan_t;
  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
  } axi_b_chan_t;
  typedef struct packed {
    axi_id_t    id;
    axi_data_t  data;
    logic [1:0] resp;
    logic       last;
  } axi_r_chan_t;
  typedef struct packed {
    axi_ax_chan_t aw;
    logic         aw_valid;
    axi_w_chan_t  w;
    logic         w_valid;
    logic         b_ready;
    axi_ax_chan_t ar;
    logic         ar_valid;
    logic         r_ready;
  } axi_req_t;  // manager to subordinate
  typedef struct packed {
    logic        aw_ready;
    logic        w_ready;
    axi_b_chan_t b;
    logic        b_valid;
    logic        ar_ready;
    axi_r_chan_t r;
    logic        r_valid;
  } axi_rsp_t;  // subordinate to manager

  // Hart CSR port, in the hart's clock. One access outstanding per hart.
  typedef struct packed {
    esk_csr_op_e            op;
    esk_csr_reg_e           csr;
    esk_priv_e              priv;   // level of the access (Ireg, Topei)
    logic [GuestIndexW-1:0] vgein;  // hstatus.VGEIN for PrivVs
    logic [11:0]            isel;   // *iselect value for Ireg
    logic [CsrDataW-1:0]    wdata;  // operand, XLEN bits in the low end
  } csr_req_t;
  typedef struct packed {
    logic [CsrDataW-1:0] rdata;  // old value, XLEN bits in the low end, upper bits zero
    logic                error;  // illegal or unimplemented: the core raises an exception
  } csr_rsp_t;

  // APLIC MSI address configuration, as held by the root domain
  typedef struct packed {
    logic [PpnW-1:0] m_ppn;   // mmsiaddrcfg/h base PPN
    logic [2:0]      m_lhxs;
    logic [4:0]      hhxs;
    logic [2:0]      hhxw;
    logic [3:0]      lhxw;
    logic [PpnW-1:0] s_ppn;   // smsiaddrcfg/h base PPN
    logic [2:0]      s_lhxs;
  } msi_addr_cfg_t;

  // AWPROT, AWCACHE and AWQOS of every MSI write, from the control and status page (msiaxattr)
  typedef struct packed {
    logic [2:0] prot;
    logic [3:0] cache;
    logic [3:0] qos;
  } msi_axattr_t;
  localparam int unsigned MsiTimeoutW = 24;  // msitimeout: fabric cycles, 0 = no timeout

  // MSI address of a hart index (AIA MSI address formula): for a machine-level domain
  // (PPN | g << (HHXS + 12) | h << LHXS) << 12, for a supervisor-level domain the same with the
  // supervisor PPN and LHXS and the guest index ORed into the PPN. g and h are the group and
  // hart-within-group fields of the hart index, HHXW and LHXW bits wide.
  function automatic axi_addr_t msi_address(msi_addr_cfg_t c, bit supervisor,
                                            logic [HartIndexW-1:0] hart_index,
                                            logic [GuestIndexW-1:0] guest);
    logic [HartIndexW-1:0] g;
    logic [HartIndexW-1:0] h;
    logic [      PpnW-1:0] ppn;
    h = hart_index & ((HartIndexW'(1) << c.lhxw) - 1);
    g = (hart_index >> c.lhxw) & ((HartIndexW'(1) << c.hhxw) - 1);
    if (supervisor) begin
      ppn = c.s_ppn | (PpnW'(g) << (c.hhxs + 12)) | (PpnW'(h) << c.s_lhxs) | PpnW'(guest);
    end else begin
      ppn = c.m_ppn | (PpnW'(g) << (c.hhxs + 12)) | (PpnW'(h) << c.m_lhxs);
    end
    return AxiAddrW'({ppn, 12'h000});
  endfunction


  // Configuration legality: an empty string when cfg is legal, else the first rule it breaks.
  // Every unit holds its result in a localparam (CfgError) that its parameter check reads: a
  // simulator then evaluates it once at elaboration, where a call inside the check's initial
  // block would be compiled and run once per instance.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic string cfg_error(esk_cfg_t cfg);
    if (cfg.NumHarts < 1 || cfg.NumHarts > MaxHarts) return "NumHarts must be 1..32";
    if (cfg.NumClusters < 1 || cfg.NumClusters * cfg.HartsPerCluster != cfg.NumHarts)
      return "NumHarts must equal NumClusters * HartsPerCluster";
    if (cfg.NumGuests < 1 || cfg.NumGuests > MaxGuests) return "NumGuests must be 1..63";
    if ((cfg.NumIds + 1) % RowBits != 0 || cfg.NumIds > MaxIds)
      return "NumIds + 1 must be a multiple of 64 and NumIds at most 2047";
    if (cfg.NumSources < 1 || cfg.NumSources > MaxSources) return "NumSources must be 1..1023";
    if (cfg.NumDomains < 1 || cfg.NumDomains > MaxDomains) return "NumDomains must be 1..4";
    if (!cfg.DomainIsMachine[0]) return "domain 0 (the root) must be machine level";
    for (int unsigned d = 0; d < MaxDomains; d++) begin
      if (d < cfg.NumDomains) begin
        if (cfg.DomainHarts[d] == '0) return "every domain needs at least one hart";
        if ((cfg.DomainHarts[d] >> cfg.NumHarts) != 0) return "a domain names a missing hart";
        if (d > 0 && 32'(cfg.DomainParent[d]) >= d)
          return "a parent domain must have a lower index";
        if (d > 0 && (cfg.DomainHarts[d] & ~cfg.DomainHarts[cfg.DomainParent[d]]) != 0)
          return "a child domain's harts must be harts of its parent";
        if (d > 0 && !cfg.DomainIsMachine[cfg.DomainParent[d]] && cfg.DomainIsMachine[d])
          return "a machine-level domain cannot be the child of a supervisor-level domain";
      end
    end
    if (cfg.NumIdcHarts > cfg.NumHarts) return "NumIdcHarts must be at most NumHarts";
    if (cfg.HartXlen != 32 && cfg.HartXlen != 64) return "HartXlen must be 32 or 64";
    if (cfg.NumBanks < 2 || (cfg.NumBanks & (cfg.NumBanks - 1)) != 0)
      return "NumBanks must be a power of two, at least 2";
    if (row_key_w(cfg) < $clog2(cfg.NumBanks)) return "more banks than interrupt-file rows";
    if (cfg.BankQueueDepth < 1) return "BankQueueDepth must be at least 1";
    if (cfg.WriteBufDepth < 1 || cfg.DirectDepth < 1 || cfg.MsiInFlight < 1)
      return "queue depths must be at least 1";
    if (cfg.AxiMstOutstanding < 1) return "AxiMstOutstanding must be at least 1";
    if (axi_mst_slot_w(cfg) + 1 > AxiIdW)
      return "AxiMstOutstanding too large: the AXI ID pool needs axi_mst_slot_w + 1 ID bits";
    if ((1 << (cfg.HartIdxBits + cfg.GroupBits)) < cfg.NumHarts)
      return "HartIdxBits + GroupBits cannot index every hart";
    if (cfg.HartIdxBits > 15 || cfg.GroupBits > 7 || cfg.GroupShift > 31)
      return "hart-index layout fields exceed the msiaddrcfg field widths";
    if (cfg.GroupBits != 0 && cfg.GroupShift + 24 < cfg.HartIdxBits + guest_sel_w(cfg) + 12)
      return "the group field overlaps the hart field (GroupShift too small)";
    if ((cfg.ImsicMBase & (imsic_region_span(
            cfg, 1'b0
        ) - 1)) != 0 || (cfg.ImsicSBase & (imsic_region_span(
            cfg, 1'b1
        ) - 1)) != 0)
      return "IMSIC region bases must be aligned to their span";
    if ((cfg.ImsicMBase < cfg.ImsicSBase + imsic_region_span(
            cfg, 1'b1
        )) && (cfg.ImsicSBase < cfg.ImsicMBase + imsic_region_span(
            cfg, 1'b0
        )))
      return "the machine and supervisor IMSIC regions overlap";
    if ((cfg.AplicBase & AxiAddrW'(AplicDomainSize - 1)) != 0)
      return "AplicBase must be aligned to the domain region size";
    if (cfg.IprioBits < 1 || cfg.IprioBits > 8) return "IprioBits must be 1..8";
    if (cfg.NumClusters > 32) return "NumClusters must be at most 32";
    return "";
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

`default_nettype wire
