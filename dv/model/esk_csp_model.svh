// esk_csp_model: the block's control and status page.
//
// Function: the registers of the register specification, section "Control and status page":
// blkid and hwcfg0..2 (read only, from the configuration), pwrctrl, the MSI master's error record
// (msierrstatus with its V and OVF rules, msierraddrlo/hi, msierrcount), msitimeout, msiaxattr
// (reset from the configuration's MsiAwProt, MsiAwCache, MsiAwQos), the route-refusal record
// (routeerrcount, routeerrlast) and each cluster's clctrl. clstatus needs the interrupt lines and
// is composed by esk_aia_model. Offsets are byte offsets within the 4 KiB page.
// Reset domains: reset() is the reset of the whole block; fabric_reset() a fabric reset alone,
// which keeps the always-on state (SLEEP, the release phase, the wake state, the denial cause).
// Untimed: a record is made at the event that causes it (esk_aplic_model for a refusal,
// esk_aia_model for an external write's response or timeout).
// Power status: pwrstatus and the ASLEEP and WAKE bits of clstatus follow the power
// controller's timing and handshakes, which a transaction-level model does not have. A test that
// judges them gives the model the Q-channel events it observed at the block's ports: pwr_state_set
// (the state of the Q-channel at the port while the register is read), pwr_answer (an accept,
// or a deny with the set of causes that the stimulus can have provoked, from the register
// specification's list), pwr_idle_known (the block idle, so light idle is active when pwrctrl
// enables it), cl_settle (the cluster's sleep handshake has ended: ASLEEP equals SLEEP) and
// cl_wake_acked (a wake handshake of this sleep period has ended) and cl_released
// (ASLEEP read 0 after SLEEP = 0: the release phase has ended); the register
// specification's rules give the fields from these. pwr_checked and cl_checked[c] say that the
// test keeps them up to date; until then, and from each model reset or SLEEP write until the
// next cl_settle, unchecked_mask() names those bits. A deny whose cause set has more than one
// member leaves the cause field unchecked (pwr_cause_allowed() judges it).
class esk_csp_model;

  // The configuration is kept whole; the page reads only its size and reset-value fields.
  /* verilator lint_off UNUSEDSIGNAL */
  esk_pkg::esk_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  bit light_idle_en;  // pwrctrl bit 0
  logic [23:0] msi_timeout;
  logic [2:0] aw_prot;
  logic [3:0] aw_cache;
  logic [3:0] aw_qos;
  // MSI master error record
  bit err_v;
  bit err_ovf;
  bit err_to;
  bit err_genmsi;
  logic [1:0] err_resp;
  logic [1:0] err_dom;
  logic [10:0] err_src;
  logic [63:0] err_addr;
  logic [31:0] err_count;
  // Route-refusal record
  logic [31:0] route_count;
  bit route_v;
  bit route_genmsi;
  logic [1:0] route_dom;
  logic [10:0] route_src;
  // Cluster sleep requests (clctrl SLEEP)
  bit sleep[];
  // Power status (pwrstatus), from the Q-channel events a test reports
  bit pwr_checked;
  int unsigned pwr_state;  // pwrstatus encoding (MQRun ...)
  bit pwr_denied;
  logic [15:0] pwr_causes;  // one bit per cause the most recent deny may have had
  bit pwr_idle_known;  // the block is idle: light idle active if enabled
  // Cluster status ASLEEP and WAKE, from the handshakes a test reports
  bit cl_checked[];
  bit wake_done[];  // this sleep period's wake ended
  // SLEEP written 0 after 1 and ASLEEP not yet seen 0 by the test (cl_released): the release
  // phase, in which the cluster is still asleep for the wake rule.
  bit releasing[];

  function new(esk_pkg::esk_cfg_t cfg_in);
    cfg        = cfg_in;
    sleep      = new[cfg_in.NumClusters];
    cl_checked = new[cfg_in.NumClusters];
    wake_done  = new[cfg_in.NumClusters];
    releasing  = new[cfg_in.NumClusters];
    reset();
  endfunction

  function void reset();
    light_idle_en = 1'b1;
    msi_timeout   = '0;
    aw_prot       = cfg.MsiAwProt;
    aw_cache      = cfg.MsiAwCache;
    aw_qos        = cfg.MsiAwQos;
    clear_err();
    err_count    = '0;
    route_count  = '0;
    route_v      = 1'b0;
    route_genmsi = 1'b0;
    route_dom    = '0;
    route_src    = '0;
    foreach (sleep[c]) sleep[c] = 1'b0;
    // A reset of the whole block resets the power controller: Q_RUN, nothing denied.
    pwr_checked    = 1'b0;
    pwr_state      = MQRun;
    pwr_denied     = 1'b0;
    pwr_causes     = 16'(1) << MDenyNone;
    pwr_idle_known = 1'b0;
    foreach (cl_checked[c]) cl_checked[c] = 1'b0;
    foreach (wake_done[c]) wake_done[c] = 1'b0;
    foreach (releasing[c]) releasing[c] = 1'b0;
  endfunction

  // A fabric reset alone (architecture specification, "Power and quiesce interfaces": clctrl
  // SLEEP and each cluster's sleep and wake state are held in the always-on domain; register
  // specification, pwrstatus: the denial cause is held there too). Every other register of the
  // page is in the fabric domain and returns to its reset value; pwrstatus and the ASLEEP and
  // WAKE bits are unchecked until the test reports the handshakes again.
  function void fabric_reset();
    bit          keep_sleep    [];
    bit          keep_release  [];
    bit          keep_wake_done[];
    logic [15:0] keep_causes;
    keep_sleep     = sleep;
    keep_release   = releasing;
    keep_wake_done = wake_done;
    keep_causes    = pwr_causes;
    reset();
    sleep      = keep_sleep;
    releasing  = keep_release;
    wake_done  = keep_wake_done;
    pwr_causes = keep_causes;
  endfunction

  // The test has read ASLEEP = 0 after SLEEP = 0: the release has ended.
  function void cl_released(int unsigned c);
    releasing[c] = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Power status events reported by a test (register specification, "Control and status page",
  // pwrstatus and clstatus in detail)
  // ---------------------------------------------------------------------------------------------
  // The Q-channel state at the block's port (pwrstatus encoding) while the register is read.
  function void pwr_state_set(int unsigned state);
    pwr_state = state;
  endfunction

  // An answer to a quiesce request: an accept clears "denied" and keeps the cause; a deny sets
  // "denied" and records a cause, one of the set causes (bit n for cause n).
  function void pwr_answer(bit accepted, logic [15:0] causes = '0);
    if (accepted) begin
      pwr_denied = 1'b0;
      return;
    end
    pwr_denied = 1'b1;
    pwr_causes = causes;
  endfunction

  function bit pwr_cause_allowed(int unsigned cause);
    return cause < 16 && pwr_causes[cause];
  endfunction

  // The lowest cause of the set (the only one when the cause field is compared).
  function int unsigned pwr_cause();
    for (int unsigned k = 0; k < 16; k++) begin
      if (pwr_causes[k]) return k;
    end
    return MDenyNone;
  endfunction

  function logic [31:0] pwrstatus();
    logic [31:0] v;
    v                = 32'(pwr_state) & 32'h7;
    v[MPwrLightIdle] = light_idle_en && pwr_idle_known;
    v[MPwrDenied]    = pwr_denied;
    v                = v | ((32'(pwr_cause()) << MPwrCauseLsb) & MPwrCauseMask);
    return v;
  endfunction

  // The cluster's sleep handshake has ended (ASLEEP equals SLEEP from now on).
  function void cl_settle(int unsigned c);
    cl_checked[c] = 1'b1;
  endfunction

  // A wake handshake of cluster c's present sleep period has ended. A new request follows each
  // acknowledge while the wake condition holds (power controller unit page, "Cluster sleep and
  // wake"), so from now on WAKE reads 0 when nothing is deliverable and either value otherwise.
  function void cl_wake_acked(int unsigned c);
    wake_done[c] = 1'b1;
  endfunction

  function void clear_err();
    err_v      = 1'b0;
    err_ovf    = 1'b0;
    err_to     = 1'b0;
    err_genmsi = 1'b0;
    err_resp   = '0;
    err_dom    = '0;
    err_src    = '0;
    err_addr   = '0;
  endfunction

  // Source and domain numbers are recorded in their field widths (SRC 11 bits, DOM 2 bits).
  /* verilator lint_off UNUSEDSIGNAL */
  // An external MSI write answered SLVERR or DECERR (resp), or timed out (timeout, resp 0).
  function void record_msi_err(int unsigned src, int unsigned dom, bit genmsi, bit timeout,
                               logic [1:0] resp, logic [63:0] addr);
    if (err_count != 32'hFFFF_FFFF) err_count++;
    if (err_v) begin
      err_ovf = 1'b1;
      return;
    end
    err_v      = 1'b1;
    err_to     = timeout;
    err_genmsi = genmsi;
    err_resp   = timeout ? 2'b00 : resp;
    err_dom    = 2'(dom);
    err_src    = genmsi ? 11'd0 : 11'(src);
    err_addr   = addr;
  endfunction

  // A message refused at the route check.
  function void record_route_err(int unsigned src, int unsigned dom, bit genmsi);
    if (route_count != 32'hFFFF_FFFF) route_count++;
    route_v      = 1'b1;
    route_genmsi = genmsi;
    route_dom    = 2'(dom);
    route_src    = genmsi ? 11'd0 : 11'(src);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Cluster c of an offset 0x100 + 8c or 0x104 + 8c; -1 when the offset is no cluster register.
  function int cluster_of(logic [11:0] off);
    int unsigned c;
    if (off < MCspClctrl0) return -1;
    c = (32'(off) - 32'(MCspClctrl0)) / MCspClStride;
    if (c >= cfg.NumClusters) return -1;
    return int'(c);
  endfunction

  function bit is_clstatus(logic [11:0] off);
    return cluster_of(off) >= 0 && off[2];
  endfunction

  function logic [31:0] hwcfg0();
    logic [3:0] idc;  // NumIdcHarts, saturating at 15
    idc = (cfg.NumIdcHarts > 15) ? 4'd15 : 4'(cfg.NumIdcHarts);
    return {8'(cfg.NumClusters), idc, 4'(cfg.NumDomains), 8'(cfg.NumGuests), 8'(cfg.NumHarts)};
  endfunction

  function logic [31:0] hwcfg1();
    return {4'(cfg.IprioBits), 2'b00, 10'(cfg.NumSources), 5'd0, 11'(cfg.NumIds)};
  endfunction

  function logic [31:0] hwcfg2();
    return {16'd0, 8'(cfg.HartXlen), 8'(cfg.HartsPerCluster)};
  endfunction

  // Read of the register at byte offset off (4-byte aligned); clstatus reads zero here.
  function logic [31:0] read(logic [11:0] off);
    int c;
    c = cluster_of(off);
    if (c >= 0) return off[2] ? 32'd0 : 32'(sleep[c]);
    case (off)
      MCspBlkid: return MCspBlkidValue;
      MCspHwcfg0: return hwcfg0();
      MCspHwcfg1: return hwcfg1();
      MCspHwcfg2: return hwcfg2();
      MCspPwrctrl: return 32'(light_idle_en);
      MCspPwrstatus: return pwrstatus();
      MCspMsierrstatus: begin
        return {5'd0, err_src, 6'd0, err_dom, 2'd0, err_resp, err_genmsi, err_to, err_ovf, err_v};
      end
      MCspMsierraddrlo: return err_addr[31:0];
      MCspMsierraddrhi: return err_addr[63:32];
      MCspMsierrcount: return err_count;
      MCspMsitimeout: return {8'd0, msi_timeout};
      MCspMsiaxattr: return {20'd0, aw_qos, aw_cache, 1'b0, aw_prot};
      MCspRouteerrcount: return route_count;
      MCspRouteerrlast:
      return {5'd0, route_src, 6'd0, route_dom, 4'd0, route_genmsi, 2'd0, route_v};
      default: return '0;  // reserved words
    endcase
  endfunction

  function void write(logic [11:0] off, logic [31:0] w);
    int c;
    c = cluster_of(off);
    if (c >= 0) begin
      if (!off[2]) begin
        // ASLEEP follows after the handshake; a new sleep period starts at SLEEP = 0, and the
        // cluster is in its release phase until ASLEEP has fallen.
        if (sleep[c] && !w[0]) releasing[c] = 1'b1;
        if (w[0]) releasing[c] = 1'b0;
        sleep[c]      = w[0];
        cl_checked[c] = 1'b0;
        if (!w[0]) wake_done[c] = 1'b0;
      end
      return;
    end
    case (off)
      MCspPwrctrl: begin
        light_idle_en  = w[0];
        pwr_idle_known = 1'b0;
      end
      MCspMsierrstatus: if (w[MErrV]) clear_err();
      MCspMsitimeout:   msi_timeout = w[23:0];
      MCspMsiaxattr: begin
        aw_prot  = w[2:0];
        aw_cache = w[7:4];
        aw_qos   = w[11:8];
      end
      default:          ;  // read-only and reserved words
    endcase
  endfunction

  // Bits of the register at off that the model does not predict now: pwrstatus until a test
  // reports the Q-channel events (light idle active while enabled and the block not known idle;
  // the cause while more than one is possible), and clstatus ASLEEP and WAKE while the
  // cluster's handshake has not settled (their timing is the power controller's).
  function logic [31:0] unchecked_mask(logic [11:0] off);
    logic [31:0] m;
    if (off == MCspPwrstatus) begin
      if (!pwr_checked) return '1;
      m = '0;
      if (light_idle_en && !pwr_idle_known) m[MPwrLightIdle] = 1'b1;
      if ($countones(pwr_causes) != 1) m = m | MPwrCauseMask;
      return m;
    end
    if (is_clstatus(off) && !cl_checked[cluster_of(off)]) begin
      return (32'd1 << MClAsleep) | (32'd1 << MClWake);
    end
    return '0;
  endfunction

endclass
