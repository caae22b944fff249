// tb_aia_perf_ext_stall: internal delivery while the external MSI target stalls, for
// tb_aia_perf (included in its module body); +scenario=ext_stall.
//
// The root domain sends to the block's machine files; the first child domain's supervisor
// messages go to an external address (smsiaddrcfg outside the aperture) through the MSI master
// port, answered by the responder of this testbench. Measured at the ports: an Edge1 wired
// source of the root aimed at a hart's machine file (eidelivery 1, identity enabled), from the
// input change to the hart clock edge setting meip at the hart port, in ps, with +reps=<n> (8)
// repetitions at random phase in each phase:
//   wired_to_meip_idle           no external message;
//   wired_to_meip_ext_b_stalled  the responder takes every write and returns no B: more
//                                external messages are pending than there are external
//                                entries, and the port shows AxiMstOutstanding writes taken
//                                and unanswered (every entry in use) for the whole phase;
//   wired_to_meip_ext_aw_stalled the responder then answers those B and takes no AW: the
//                                deferred messages take the entries again, one waits at the
//                                port with AW valid held for the whole phase.
// Bound (the same for all three): the requirements' wired edge to IMSIC pending, 14 F, plus the
// top-identity cache and line stages after the pending write (2 F) and the hart synchronizer
// (3 H), architecture specification, section "Latency budgets": 16 F + 3 H.
// At the end the stall ends: every external message must appear once at the MSI master port,
// at the address of the MSI address formula, and every B is taken.

localparam logic [14:0] OffSetipnum = 15'h1CDC;
localparam logic [31:0] SourcecfgDelegate = 32'h0000_0400;  // D (bit 10), child index 0
localparam logic [31:0] SmDetachedCode = 32'd1;
localparam logic [43:0] ExtPpn = 44'h9_0000;  // external page: address 0x9000_0000
localparam int unsigned NumWiredSrcs = 8;  // sources 1..8 are the root's wired edges

// -------------------------------------------------------------------------------------------------
// The MSI master responder: takes AW and W when msi_take, answers B oldest first when
// msi_answer; with neither it never answers (the default of the other scenarios).
// -------------------------------------------------------------------------------------------------
bit msi_take;
bit msi_answer;
int unsigned msi_n_aw;
int unsigned msi_n_w;
int unsigned msi_n_b;
esk_pkg::axi_id_t msi_b_q[$];
esk_pkg::axi_addr_t msi_addr_q[$];
esk_pkg::axi_data_t msi_data_q[$];

initial begin : p_msi_responder
  esk_pkg::axi_rsp_t  r;
  bit                 aw_fire;
  bit                 w_fire;
  bit                 b_fire;
  esk_pkg::axi_id_t   aw_id;
  esk_pkg::axi_addr_t aw_addr;
  esk_pkg::axi_data_t w_data;
  msi_take   = 1'b0;
  msi_answer = 1'b0;
  msi_n_aw   = 0;
  msi_n_w    = 0;
  msi_n_b    = 0;
  msi_rsp    = '0;
  forever begin
    @(negedge clk_fabric);
    r          = '0;
    r.aw_ready = msi_take;
    r.w_ready  = msi_take;
    // A B only for a write whose data was taken (every MSI write is one beat).
    if (msi_answer && msi_b_q.size() > 0 && msi_n_w > msi_n_b) begin
      r.b_valid = 1'b1;
      r.b.id    = msi_b_q[0];
      r.b.resp  = esk_pkg::AxiRespOkay;
    end
    msi_rsp = r;
    #1;
    aw_fire = rst_fabric_n && r.aw_ready && (msi_req.aw_valid === 1'b1);
    w_fire  = rst_fabric_n && r.w_ready && (msi_req.w_valid === 1'b1);
    b_fire  = rst_fabric_n && r.b_valid && (msi_req.b_ready === 1'b1);
    aw_id   = msi_req.aw.id;
    aw_addr = msi_req.aw.addr;
    w_data  = msi_req.w.data;
    @(posedge clk_fabric);
    if (aw_fire) begin
      msi_n_aw++;
      msi_b_q.push_back(aw_id);
      msi_addr_q.push_back(aw_addr);
    end
    if (w_fire) begin
      msi_n_w++;
      msi_data_q.push_back(w_data);
    end
    if (b_fire) begin
      msi_n_b++;
      void'(msi_b_q.pop_front());
    end
  end
end

// -------------------------------------------------------------------------------------------------
// Set-up and one measurement
// -------------------------------------------------------------------------------------------------
task automatic ext_setup();
  logic [43:0] mbase;
  mbase = 44'(Cfg.ImsicMBase >> 12);
  aplic_write(0, OffDomaincfg, DomaincfgIeDm);
  aplic_write(0, OffMmsiaddrcfg, mbase[31:0]);
  aplic_write(0, OffMmsiaddrcfgh,
              (32'(Cfg.GroupShift) << 24) | (32'(Cfg.GroupBits) << 16) |
              (32'(Cfg.HartIdxBits) << 12) | 32'(mbase[43:32]));
  aplic_write(0, OffSmsiaddrcfg, ExtPpn[31:0]);
  aplic_write(0, OffSmsiaddrcfgh, (32'(GuestSelW) << 20) | 32'(ExtPpn[43:32]));
  aplic_write(1, OffDomaincfg, DomaincfgIeDm);
endtask

// Source s delegated to the first child domain, detached, aimed at hart 0's supervisor file
// (an external address), enabled.
task automatic ext_source(int unsigned s, int unsigned eiid);
  aplic_write(0, OffSourcecfg1 + 15'(4 * (s - 1)), SourcecfgDelegate);
  aplic_write(1, OffSourcecfg1 + 15'(4 * (s - 1)), SmDetachedCode);
  aplic_write(1, OffTarget1 + 15'(4 * (s - 1)), 32'(eiid));
  aplic_write(1, OffSetienum, 32'(s));
endtask

// One wired edge of the root aimed at a random hart's machine file: input change to meip at
// the hart port (ps), then the claim and the input low.
task automatic ext_wired_rep(string label, output longint unsigned ps, output bit ok);
  int unsigned     s;
  int unsigned     h;
  int unsigned     e;
  longint unsigned t_in;
  longint unsigned t_port;
  longint unsigned t_low;
  bit              port_seen;
  bit              low_seen;
  int unsigned     resp_h;
  bit              claim_ok;
  ok = 1'b0;
  ps = 0;
  s  = 1 + $urandom_range(NumWiredSrcs - 1);
  h  = $urandom_range(NumHarts - 1);
  e  = 1 + $urandom_range(NumIds - 1);
  aplic_write(0, OffSourcecfg1 + 15'(4 * (s - 1)), SmEdge1);
  aplic_write(0, OffTarget1 + 15'(4 * (s - 1)), (32'(h) << 18) | 32'(e));
  aplic_write(0, OffSetienum, 32'(s));
  prepare_file(h, 0, e, label);
  fabric_cycles(20);
  if (ports[h].line(1'b0) !== 1'b0) begin
    fail($sformatf("%s: meip of hart %0d high before the edge", label, h));
    return;
  end
  fabric_cycles(20 + $urandom_range(100));  // random hart phase
  fork
    begin : p_edge
      @(posedge clk_fabric);
      #(1 + $urandom_range(FabricPs - 2));
      irq[s-1] = 1'b1;
      t_in     = $time;
    end
    ports[h].wait_line(1'b0, 1'b1, Limit, t_port, port_seen);
  join
  eip_m[h][0][e] = 1'b1;
  if (!port_seen) begin
    fail($sformatf("%s: source %0d: meip of hart %0d not raised", label, s, h));
    irq[s-1] = 1'b0;
    return;
  end
  ps = t_port - t_in;
  $display("perf: %s: wired_to_meip %0d ps (source %0d hart %0d identity %0d)", label, ps, s, h, e);
  claim_port(h, 0, e, label, resp_h, claim_ok);
  irq[s-1] = 1'b0;
  ports[h].wait_line(1'b0, 1'b0, Limit, t_low, low_seen);
  if (!low_seen) fail($sformatf("%s: meip of hart %0d still high after the claim", label, h));
  ok = claim_ok && low_seen;
endtask

// Checks the stall condition of a phase at the MSI master port: 0 idle (no write), 1 B stalled
// (n_taken writes taken, none answered), 2 AW stalled (n_taken taken, a write waiting).
task automatic ext_check_stall(string label, int unsigned mode, int unsigned n_taken);
  if (mode == 0 && msi_n_aw != 0) begin
    fail($sformatf("%s: %0d writes at the MSI master port while idle", label, msi_n_aw));
  end
  if (mode == 1 && (msi_n_aw != n_taken || msi_n_b != 0)) begin
    fail($sformatf(
         "%s: %0d writes taken and %0d answered at the MSI master port, expected %0d %s",
         label,
         msi_n_aw,
         msi_n_b,
         n_taken,
         "taken (every external entry) and none"
         ));
  end
  if (mode == 2 && (msi_req.aw_valid !== 1'b1 || msi_n_aw != n_taken)) begin
    fail($sformatf(
         "%s: no write waiting at the MSI master port (AW valid %0b, %0d taken)",
         label,
         msi_req.aw_valid,
         msi_n_aw
         ));
  end
endtask

task automatic ext_phase(string label, int unsigned reps, int unsigned mode, int unsigned n_taken,
                         output longint unsigned worst, output int unsigned n_ok);
  worst = 0;
  n_ok  = 0;
  for (int unsigned r = 0; r < reps; r++) begin
    longint unsigned ps;
    bit              ok;
    string           l;
    l = $sformatf("%s rep %0d", label, r);
    ext_check_stall(l, mode, n_taken);
    ext_wired_rep(l, ps, ok);
    ext_check_stall(l, mode, n_taken);
    if (!ok) continue;
    n_ok++;
    if (ps > worst) worst = ps;
  end
endtask

task automatic run_ext_stall(int unsigned reps);
  longint unsigned    bound;
  longint unsigned    w_idle;
  longint unsigned    w_b;
  longint unsigned    w_aw;
  int unsigned        n_idle;
  int unsigned        n_b;
  int unsigned        n_aw;
  int unsigned        n_ext;
  int unsigned        ext_eiid [$];
  int unsigned        sent_eiid[$];
  int unsigned        n_wait;
  esk_pkg::axi_addr_t ext_addr;
  bound    = 16 * FabricPsL + 3 * longint'(hart_ps);
  ext_addr = esk_pkg::axi_addr_t'(ExtPpn) << 12;
  n_ext    = Cfg.MsiInFlight + Cfg.AxiMstOutstanding + 2;
  if (NumWiredSrcs + 2 * n_ext > NumSources) begin
    fail("ext_stall: not enough sources in this configuration");
    return;
  end
  ext_setup();
  ext_phase("ext idle", reps, 0, 0, w_idle, n_idle);
  // B held: more external messages than external entries.
  msi_take   = 1'b1;
  msi_answer = 1'b0;
  for (int unsigned n = 0; n < n_ext; n++) begin
    int unsigned s;
    int unsigned eiid;
    s    = NumWiredSrcs + 1 + n;
    eiid = 1 + ((7 * n) % NumIds);
    ext_source(s, eiid);
    aplic_write(1, OffSetipnum, 32'(s));
    ext_eiid.push_back(eiid);
  end
  fabric_cycles(300);
  ext_phase("ext B stalled", reps, 1, Cfg.AxiMstOutstanding, w_b, n_b);
  // AW held: the stalled writes are answered, the deferred messages take the entries again and
  // one waits at the port; the first sources are pended again, so more messages wait than
  // there are entries.
  msi_take   = 1'b0;
  msi_answer = 1'b1;
  for (int unsigned n = 0; n < Cfg.AxiMstOutstanding; n++) begin
    int unsigned s;
    s = NumWiredSrcs + 1 + n_ext + n;
    ext_source(s, ext_eiid[n]);
    aplic_write(1, OffSetipnum, 32'(s));
    ext_eiid.push_back(ext_eiid[n]);
  end
  fabric_cycles(300);
  if (msi_n_b != Cfg.AxiMstOutstanding) begin
    fail($sformatf(
         "ext_stall: %0d of the %0d stalled writes answered", msi_n_b, Cfg.AxiMstOutstanding));
  end
  ext_phase("ext AW stalled", reps, 2, Cfg.AxiMstOutstanding, w_aw, n_aw);
  // The stall ends: every external message once.
  msi_take   = 1'b1;
  msi_answer = 1'b1;
  n_wait     = 0;
  while ((msi_n_aw < ext_eiid.size() || msi_n_b < msi_n_aw) && n_wait < 100 * ext_eiid.size()) begin
    fabric_cycles(10);
    n_wait++;
  end
  fabric_cycles(200);
  if (msi_n_aw != ext_eiid.size() || msi_n_w != ext_eiid.size() || msi_n_b != msi_n_aw) begin
    fail($sformatf(
         "ext_stall: %0d external writes (%0d data beats, %0d answered), expected %0d",
         msi_n_aw,
         msi_n_w,
         msi_n_b,
         ext_eiid.size()
         ));
  end else begin
    foreach (msi_addr_q[i]) begin
      if (msi_addr_q[i] != ext_addr) begin
        fail($sformatf(
             "ext_stall: external write %0d to 0x%0h, expected 0x%0h", i, msi_addr_q[i], ext_addr));
      end
      sent_eiid.push_back(int'(msi_data_q[i][31:0]));
    end
    sent_eiid.sort();
    ext_eiid.sort();
    foreach (ext_eiid[i]) begin
      if (sent_eiid[i] != ext_eiid[i]) begin
        fail($sformatf(
             "ext_stall: external identities sent differ from those made (%0d: %0d, %0d)",
             i,
             sent_eiid[i],
             ext_eiid[i]
             ));
        break;
      end
    end
  end
  report_ps("wired_to_meip_idle", n_idle, w_idle, bound, "16 F + 3 H");
  report_ps("wired_to_meip_ext_b_stalled", n_b, w_b, bound, "16 F + 3 H");
  report_ps("wired_to_meip_ext_aw_stalled", n_aw, w_aw, bound, "16 F + 3 H");
  if (n_idle > 0 && n_b > 0 && n_aw > 0) begin
    $display("perf: ext_stall: worst stalled minus worst idle: B %0d ps, AW %0d ps",
             longint'(w_b) - longint'(w_idle), longint'(w_aw) - longint'(w_idle));
  end
endtask
