`default_nettype none
// esk_csp: the control and status page: blkid, hwcfg0..2, pwrstatus, pwrctrl, the MSI master's
// error record (msierrstatus, msierraddrlo/hi, msierrcount), msitimeout, msiaxattr, the route
// refusal record (routeerrcount, routeerrlast) and clctrl/clstatus per cluster, at the offsets
// esk_pkg::Csp* (register specification, section "Control and status page").
// Function: decodes the word offset of a page access, updates the addressed register on a write
// and loads the addressed register into the response register on a read; reserved words read
// zero and ignore writes. Records the error and route pulses; counts them, saturating.
// Latency: the response is valid exactly one cycle after the request (one decode and read
// multiplexer stage into the response flop); a write takes effect at the same edge, except
// clctrl, whose SLEEP the power controller holds: the write leaves as a registered pulse.
// Handshakes: req_valid_i/req_ready_o valid/ready with ready always high (the requester keeps at
// most one access in flight); rsp_valid_o valid only. msi_err_valid_i, route_err_valid_i and
// sleep_wr_o are one-cycle pulses with their records or value.
module esk_csp #(
    parameter  esk_pkg::esk_cfg_t Cfg         = esk_pkg::EskCfgTensorArray,
    parameter  type               csp_req_t   = logic,
    parameter  type               csp_rsp_t   = logic,
    parameter  type               msi_err_t   = logic,
    parameter  type               route_err_t = logic,
    // Derived, do not override.
    localparam int unsigned       NumClusters = Cfg.NumClusters
) (
    // Fabric clock (ungated) and reset
    input  logic                                   clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Page access from the APLIC slave: valid/ready request, valid-only response
    input  csp_req_t                               req_i,
    input  logic                                   req_valid_i,
    output logic                                   req_ready_o,
    output csp_rsp_t                               rsp_o,
    output logic                                   rsp_valid_o,
    // Power controller: pwrstatus fields (registered there)
    input  esk_pkg::esk_qstate_e                   pwr_qstate_i,
    input  logic                                   pwr_light_idle_i,
    input  logic                                   pwr_denied_i,
    input  esk_pkg::esk_qdeny_e                    pwr_deny_cause_i,
    // Power controller: pwrctrl light-idle enable (a flop); clctrl write per cluster (a
    // one-cycle pulse per cluster and the written SLEEP, flops) and the SLEEP read value
    output logic                                   light_idle_en_o,
    output logic                 [NumClusters-1:0] sleep_wr_o,
    output logic                                   sleep_wdata_o,
    input  logic                 [NumClusters-1:0] cl_sleep_i,
    // Power controller: clstatus fields per cluster (flops there)
    input  logic                 [NumClusters-1:0] cl_asleep_i,
    input  logic                 [NumClusters-1:0] cl_wake_i,
    input  logic                 [NumClusters-1:0] cl_pending_i,
    // AXI MSI master: a failed external MSI write (pulse and record)
    input  logic                                   msi_err_valid_i,
    input  msi_err_t                               msi_err_i,
    // MSI notifier: a message refused at the route check (pulse and record)
    input  logic                                   route_err_valid_i,
    input  route_err_t                             route_err_i,
    // AXI MSI master: B timeout in fabric cycles (0 off) and the write attributes (flops)
    output logic                 [           23:0] msi_timeout_o,
    output logic                 [            2:0] msi_axattr_prot_o,
    output logic                 [            3:0] msi_axattr_cache_o,
    output logic                 [            3:0] msi_axattr_qos_o
);

  localparam int unsigned WordW = esk_pkg::CspWordW;
  localparam int unsigned SrcFieldW = 11;  // SRC field of msierrstatus and routeerrlast
  localparam int unsigned DomFieldW = 2;  // DOM field
  localparam int unsigned MaxClusterRegs = 32;  // clctrl/clstatus pairs the word area holds
  localparam int unsigned ClusterIdxW = 5;

  // Word offsets of the registers (byte offset / 4)
  localparam logic [WordW-1:0] WBlkid = WordW'(esk_pkg::CspBlkid >> 2);
  localparam logic [WordW-1:0] WHwcfg0 = WordW'(esk_pkg::CspHwcfg0 >> 2);
  localparam logic [WordW-1:0] WHwcfg1 = WordW'(esk_pkg::CspHwcfg1 >> 2);
  localparam logic [WordW-1:0] WHwcfg2 = WordW'(esk_pkg::CspHwcfg2 >> 2);
  localparam logic [WordW-1:0] WPwrStatus = WordW'(esk_pkg::CspPwrStatus >> 2);
  localparam logic [WordW-1:0] WPwrCtrl = WordW'(esk_pkg::CspPwrCtrl >> 2);
  localparam logic [WordW-1:0] WMsiErrStatus = WordW'(esk_pkg::CspMsiErrStatus >> 2);
  localparam logic [WordW-1:0] WMsiErrAddrLo = WordW'(esk_pkg::CspMsiErrAddrLo >> 2);
  localparam logic [WordW-1:0] WMsiErrAddrHi = WordW'(esk_pkg::CspMsiErrAddrHi >> 2);
  localparam logic [WordW-1:0] WMsiErrCount = WordW'(esk_pkg::CspMsiErrCount >> 2);
  localparam logic [WordW-1:0] WMsiTimeout = WordW'(esk_pkg::CspMsiTimeout >> 2);
  localparam logic [WordW-1:0] WMsiAxattr = WordW'(esk_pkg::CspMsiAxattr >> 2);
  localparam logic [WordW-1:0] WRouteErrCount = WordW'(esk_pkg::CspRouteErrCount >> 2);
  localparam logic [WordW-1:0] WRouteErrLast = WordW'(esk_pkg::CspRouteErrLast >> 2);
  // The cluster area: words ClusterArea * 64 to + 63, cluster c at + 2c (ctrl) and + 2c + 1
  localparam logic [WordW-7:0] ClusterArea = (WordW - 6)'(esk_pkg::CspClusterBase >> 8);

  // ---------------------------------------------------------------------------------------------
  // Register layouts (register specification, section "Control and status page")
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0] clusters;
    logic [3:0] idc_harts;
    logic [3:0] domains;
    logic [7:0] guests;
    logic [7:0] harts;
  } hwcfg0_t;
  typedef struct packed {
    logic [3:0]  iprio_bits;
    logic [1:0]  rsvd27;
    logic [9:0]  sources;
    logic [4:0]  rsvd11;
    logic [10:0] ids;
  } hwcfg1_t;
  typedef struct packed {
    logic [15:0] rsvd16;
    logic [7:0]  xlen;
    logic [7:0]  harts_per_cluster;
  } hwcfg2_t;
  typedef struct packed {
    logic [15:0]          rsvd16;
    esk_pkg::esk_qdeny_e  cause;
    logic [2:0]           rsvd9;
    logic                 denied;
    logic [2:0]           rsvd5;
    logic                 light_idle;
    logic                 rsvd3;
    esk_pkg::esk_qstate_e qstate;
  } pwrstatus_t;
  typedef struct packed {
    logic [4:0]           rsvd27;
    logic [SrcFieldW-1:0] src;
    logic [5:0]           rsvd10;
    logic [DomFieldW-1:0] dom;
    logic [1:0]           rsvd6;
    logic [1:0]           resp;
    logic                 genmsi;
    logic                 timeout;
    logic                 ovf;
    logic                 v;
  } msierrstatus_t;
  typedef struct packed {
    logic [4:0]           rsvd27;
    logic [SrcFieldW-1:0] src;
    logic [5:0]           rsvd10;
    logic [DomFieldW-1:0] dom;
    logic [3:0]           rsvd4;
    logic                 genmsi;
    logic [1:0]           rsvd1;
    logic                 v;
  } routeerrlast_t;
  typedef struct packed {
    logic [19:0] rsvd12;
    logic [3:0]  qos;
    logic [3:0]  cache;
    logic        rsvd3;
    logic [2:0]  prot;
  } msiaxattr_t;
  typedef struct packed {
    logic [28:0] rsvd3;
    logic        pending;
    logic        wake;
    logic        asleep;
  } clstatus_t;

  function automatic logic [3:0] sat4(int unsigned n);
    return (n > 15) ? 4'hF : 4'(n);
  endfunction

  localparam hwcfg0_t Hwcfg0 = '{
      clusters: 8'(Cfg.NumClusters),
      idc_harts: sat4(Cfg.NumIdcHarts),
      domains: 4'(Cfg.NumDomains),
      guests: 8'(Cfg.NumGuests),
      harts: 8'(Cfg.NumHarts)
  };
  localparam hwcfg1_t Hwcfg1 = '{
      iprio_bits: 4'(Cfg.IprioBits),
      rsvd27: '0,
      sources: 10'(Cfg.NumSources),
      rsvd11: '0,
      ids: 11'(Cfg.NumIds)
  };
  localparam hwcfg2_t Hwcfg2 = '{
      rsvd16: '0,
      xlen: 8'(Cfg.HartXlen),
      harts_per_cluster: 8'(Cfg.HartsPerCluster)
  };
  localparam msiaxattr_t AxattrReset = '{
      rsvd12: '0,
      qos: Cfg.MsiAwQos,
      cache: Cfg.MsiAwCache,
      rsvd3: 1'b0,
      prot: Cfg.MsiAwProt
  };

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------
  logic                   acc;
  logic                   wr;
  logic [      WordW-1:0] word;
  logic                   cl_hit;  // a clctrl or clstatus word of an existing cluster
  logic [ClusterIdxW-1:0] cl_idx;
  logic                   cl_status;  // the status word of the pair

  always_comb begin : p_decode
    acc       = req_valid_i;
    wr        = req_valid_i && req_i.we;
    word      = req_i.word;
    cl_idx    = word[ClusterIdxW:1];
    cl_status = word[0];
    cl_hit    = (word[WordW-1:6] == ClusterArea) && (32'(cl_idx) < NumClusters);
  end

  // ---------------------------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------------------------
  logic                         light_idle_en_d;
  logic                         light_idle_en_q;
  logic       [NumClusters-1:0] sleep_wr_d;
  logic       [NumClusters-1:0] sleep_wr_q;
  logic                         sleep_wdata_d;
  logic                         sleep_wdata_q;
  logic       [           23:0] timeout_d;
  logic       [           23:0] timeout_q;
  msiaxattr_t                   axattr_d;
  msiaxattr_t                   axattr_q;

  always_comb begin : p_ctrl_next
    light_idle_en_d = light_idle_en_q;
    timeout_d       = timeout_q;
    axattr_d        = axattr_q;
    if (wr && word == WPwrCtrl) light_idle_en_d = req_i.wdata[0];
    if (wr && word == WMsiTimeout) timeout_d = req_i.wdata[23:0];
    if (wr && word == WMsiAxattr) begin
      axattr_d        = msiaxattr_t'(req_i.wdata);
      axattr_d.rsvd3  = 1'b0;
      axattr_d.rsvd12 = '0;
    end
  end

  // clctrl.SLEEP is held in the power controller's always-on domain, where a fabric reset does
  // not reach it: a write is passed on as a registered pulse, and a read returns the power
  // controller's value (the written one while the write is on its way).
  always_comb begin : p_sleep_next
    sleep_wdata_d = wr ? req_i.wdata[0] : sleep_wdata_q;
    for (int unsigned c = 0; c < NumClusters; c++) begin
      sleep_wr_d[c] = wr && cl_hit && !cl_status && 32'(cl_idx) == c;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // MSI error record. A write of 1 to V clears V, OVF and the record first; a pulse in the same
  // cycle is then recorded into the cleared register.
  // ---------------------------------------------------------------------------------------------
  msierrstatus_t                         err_d;
  msierrstatus_t                         err_q;
  logic          [esk_pkg::AxiAddrW-1:0] err_addr_d;
  logic          [esk_pkg::AxiAddrW-1:0] err_addr_q;
  logic                                  err_clear;

  always_comb begin : p_err_next
    err_clear  = wr && (word == WMsiErrStatus) && req_i.wdata[0];
    err_d      = err_q;
    err_addr_d = err_addr_q;
    if (err_clear) begin
      err_d      = '0;
      err_addr_d = '0;
    end
    if (msi_err_valid_i) begin
      if (!err_d.v) begin
        err_d.v       = 1'b1;
        err_d.ovf     = 1'b0;
        err_d.timeout = msi_err_i.timeout;
        err_d.genmsi  = msi_err_i.genmsi;
        err_d.resp    = msi_err_i.timeout ? 2'b00 : msi_err_i.resp;
        err_d.dom     = DomFieldW'(msi_err_i.dom);
        err_d.src     = SrcFieldW'(msi_err_i.src);
        err_addr_d    = msi_err_i.addr;
      end else begin
        err_d.ovf = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counters (saturating) and the route record
  // ---------------------------------------------------------------------------------------------
  logic          [31:0] err_cnt_d;
  logic          [31:0] err_cnt_q;
  logic          [31:0] route_cnt_d;
  logic          [31:0] route_cnt_q;
  routeerrlast_t        route_last_d;
  routeerrlast_t        route_last_q;

  always_comb begin : p_cnt_next
    err_cnt_d   = err_cnt_q;
    route_cnt_d = route_cnt_q;
    if (msi_err_valid_i && !(&err_cnt_q)) err_cnt_d = err_cnt_q + 32'd1;
    if (route_err_valid_i && !(&route_cnt_q)) route_cnt_d = route_cnt_q + 32'd1;
  end

  always_comb begin : p_route_next
    route_last_d = route_last_q;
    if (route_err_valid_i) begin
      route_last_d        = '0;
      route_last_d.v      = 1'b1;
      route_last_d.genmsi = route_err_i.genmsi;
      route_last_d.dom    = DomFieldW'(route_err_i.dom);
      route_last_d.src    = SrcFieldW'(route_err_i.src);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read multiplexer
  // ---------------------------------------------------------------------------------------------
  pwrstatus_t                      pwrstatus;
  logic       [   NumClusters-1:0] sleep_rd;
  logic       [MaxClusterRegs-1:0] sleep_pad;
  clstatus_t                       cl_stat                                        [MaxClusterRegs];
  logic       [              31:0] rdata_fixed;  // the registers at fixed offsets
  logic       [              31:0] rdata_cl;  // the addressed cluster's pair
  logic       [              31:0] rdata;

  always_comb begin : p_status
    pwrstatus            = '0;
    pwrstatus.qstate     = pwr_qstate_i;
    pwrstatus.light_idle = pwr_light_idle_i;
    pwrstatus.denied     = pwr_denied_i;
    pwrstatus.cause      = pwr_deny_cause_i;
    // The cycle of the pulse: the power controller takes the write at the next edge.
    for (int unsigned c = 0; c < NumClusters; c++) begin
      sleep_rd[c] = sleep_wr_q[c] ? sleep_wdata_q : cl_sleep_i[c];
    end
    sleep_pad = MaxClusterRegs'(sleep_rd);
    for (int unsigned c = 0; c < MaxClusterRegs; c++) begin
      cl_stat[c] = '0;
      if (c < NumClusters) begin
        cl_stat[c].asleep  = cl_asleep_i[c];
        cl_stat[c].wake    = cl_wake_i[c];
        cl_stat[c].pending = cl_pending_i[c];
      end
    end
  end

  always_comb begin : p_read_fixed
    unique case (word)
      WBlkid:         rdata_fixed = esk_pkg::CspBlockId;
      WHwcfg0:        rdata_fixed = Hwcfg0;
      WHwcfg1:        rdata_fixed = Hwcfg1;
      WHwcfg2:        rdata_fixed = Hwcfg2;
      WPwrStatus:     rdata_fixed = pwrstatus;
      WPwrCtrl:       rdata_fixed = {31'b0, light_idle_en_q};
      WMsiErrStatus:  rdata_fixed = err_q;
      WMsiErrAddrLo:  rdata_fixed = err_addr_q[31:0];
      WMsiErrAddrHi:  rdata_fixed = err_addr_q[63:32];
      WMsiErrCount:   rdata_fixed = err_cnt_q;
      WMsiTimeout:    rdata_fixed = {8'b0, timeout_q};
      WMsiAxattr:     rdata_fixed = axattr_q;
      WRouteErrCount: rdata_fixed = route_cnt_q;
      WRouteErrLast:  rdata_fixed = route_last_q;
      default:        rdata_fixed = '0;
    endcase
  end

  always_comb begin : p_read
    rdata_cl = cl_status ? cl_stat[cl_idx] : {31'b0, sleep_pad[cl_idx]};
    rdata    = cl_hit ? rdata_cl : rdata_fixed;
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  logic        rsp_valid_q;
  logic [31:0] rsp_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      light_idle_en_q <= 1'b1;
      sleep_wr_q      <= '0;
      sleep_wdata_q   <= 1'b0;
      timeout_q       <= '0;
      axattr_q        <= AxattrReset;
      err_q           <= '0;
      err_addr_q      <= '0;
      err_cnt_q       <= '0;
      route_cnt_q     <= '0;
      route_last_q    <= '0;
      rsp_valid_q     <= 1'b0;
    end else begin
      light_idle_en_q <= light_idle_en_d;
      sleep_wr_q      <= sleep_wr_d;
      sleep_wdata_q   <= sleep_wdata_d;
      timeout_q       <= timeout_d;
      axattr_q        <= axattr_d;
      err_q           <= err_d;
      err_addr_q      <= err_addr_d;
      err_cnt_q       <= err_cnt_d;
      route_cnt_q     <= route_cnt_d;
      route_last_q    <= route_last_d;
      rsp_valid_q     <= acc;
    end
  end

  // Datapath: loaded with every accepted access, read only with rsp_valid_o.
  always_ff @(posedge clk_i) begin : p_rsp_reg
    if (acc) begin
      rsp_rdata_q <= req_i.we ? 32'b0 : rdata;
    end
  end

  assign req_ready_o        = 1'b1;
  assign rsp_valid_o        = rsp_valid_q;
  assign rsp_o              = csp_rsp_t'(rsp_rdata_q);
  assign light_idle_en_o    = light_idle_en_q;
  assign sleep_wr_o         = sleep_wr_q;
  assign sleep_wdata_o      = sleep_wdata_q;
  assign msi_timeout_o      = timeout_q;
  assign msi_axattr_prot_o  = axattr_q.prot;
  assign msi_axattr_cache_o = axattr_q.cache;
  assign msi_axattr_qos_o   = axattr_q.qos;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_csp %m: illegal configuration: %s", CfgError);
    end
    if (NumClusters > MaxClusterRegs) begin
      $fatal(1, "esk_csp %m: the page holds the registers of at most 32 clusters");
    end
    if ($bits(csp_rsp_t) != 32) begin
      $fatal(1, "esk_csp %m: csp_rsp_t must be the 32-bit rdata of esk_csp_rsp_t");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // The response comes exactly one cycle after each accepted request, and only then.
  a_rsp_timing :
  assert property (rsp_valid_o == $past(req_valid_i && req_ready_o));
  a_word_known :
  assert property (req_valid_i |-> !$isunknown({req_i.we, req_i.word}));
  a_err_known :
  assert property (msi_err_valid_i |-> !$isunknown(msi_err_i));
  a_route_known :
  assert property (route_err_valid_i |-> !$isunknown(route_err_i));
  // A clctrl write reaches the power controller as a pulse of one cluster with its value.
  a_sleep_wr_onehot :
  assert property ($onehot0(sleep_wr_o));
  a_sleep_wr_value :
  assert property (|sleep_wr_o |-> sleep_wdata_o == $past(req_i.wdata[0]));
  // OVF is set only while a record is held.
  a_ovf_with_v :
  assert property (err_q.ovf |-> err_q.v);
  // Known outputs after reset.
  a_known :
  assert property (!$isunknown(
      {
        req_ready_o,
        rsp_valid_o,
        light_idle_en_o,
        sleep_wr_o,
        sleep_wdata_o,
        msi_timeout_o,
        msi_axattr_prot_o,
        msi_axattr_cache_o,
        msi_axattr_qos_o
      }
  ));
  a_known_rdata :
  assert property (rsp_valid_o |-> !$isunknown(rsp_o));
`endif

endmodule
`default_nettype wire
