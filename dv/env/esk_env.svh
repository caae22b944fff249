// esk_env: the top-level verification environment of esk_aia_top.
//
// Function: builds, connects and starts the agents (AXI managers of the IMSIC aperture and the
// APLIC regions, the subordinate responder of the MSI manager port, one CSR agent per hart,
// the wire driver and monitor, the line monitor, the race monitor of the design's internal
// handshakes, the reset driver), the scoreboard with the reference model of the configuration,
// and the coverage collector; every monitor reports to the coverage collector first and then
// to the scoreboard. Tests use its methods: aperture and APLIC writes and reads, CSR accesses
// per hart, wire changes, wait_quiet (all traffic answered and every predicted line change and
// external MSI due), check_lines, reset_block (reset of the whole block under traffic), and
// finish (final checks and the verdict).
// Timing: every blocking method returns when its transaction has completed at the block's
// port (B, last R beat, CSR response); the scoreboard has compared it by then.
class esk_env;

  esk_pkg::esk_cfg_t   cfg;
  longint unsigned     fabric_ps;
  longint unsigned     hart_ps;
  virtual esk_axi_if   imsic_vif;
  virtual esk_axi_if   aplic_vif;
  virtual esk_axi_if   msi_vif;
  virtual esk_wires_if wires_vif;
  virtual esk_csr_if   csr_vifs      [];
  virtual esk_lines_if lines_vifs    [];
  virtual esk_probe_if probe_vif;
  virtual esk_rst_if   rst_vif;

  esk_axi_mgr_agent    imsic;
  esk_axi_mgr_agent    aplic;
  esk_axi_sub_agent    msi;
  esk_csr_agent        csr           [];
  esk_wires_driver     wires;
  esk_wires_monitor    wires_mon;
  esk_lines_monitor    lines;
  esk_scoreboard       sb;
  esk_coverage         cov;
  esk_idc_coverage     idc_cov;
  esk_race_monitor     race;
  esk_rst_driver       rst;
  // While set, the stimulus methods (axi, axi_send, csr_access, the wire methods) return at once
  // without driving anything: stimulus processes run out while the block is reset under them.
  bit                  stim_off;

  // Power: the clock controller, the Q-channel agent, the wake responder and their coverage.
  virtual esk_clk_if   clk_vif;
  virtual esk_qch_if   qch_vif;
  virtual esk_wake_if  wake_vif;
  virtual esk_pwr_if   pwr_probe_vif;
  longint unsigned     aon_ps;
  esk_clk_ctrl         clk;
  esk_qch_agent        qch;
  esk_wake_responder   wake;
  esk_pwr_coverage     pwr_cov;

  function new(esk_pkg::esk_cfg_t cfg_in, longint unsigned fabric_ps_in,
               longint unsigned hart_ps_in);
    cfg        = cfg_in;
    fabric_ps  = fabric_ps_in;
    hart_ps    = hart_ps_in;
    stim_off   = 1'b0;
    csr_vifs   = new[cfg_in.NumHarts];
    lines_vifs = new[cfg_in.NumHarts];
  endfunction

  function void set_axi_vifs(virtual esk_axi_if imsic_in, virtual esk_axi_if aplic_in,
                             virtual esk_axi_if msi_in);
    imsic_vif = imsic_in;
    aplic_vif = aplic_in;
    msi_vif   = msi_in;
  endfunction

  function void set_wires_vif(virtual esk_wires_if vif);
    wires_vif = vif;
  endfunction

  function void set_probe_vif(virtual esk_probe_if vif);
    probe_vif = vif;
  endfunction

  function void set_rst_vif(virtual esk_rst_if vif);
    rst_vif = vif;
  endfunction

  function void set_pwr_vifs(virtual esk_clk_if clk_in, virtual esk_qch_if qch_in,
                             virtual esk_wake_if wake_in, virtual esk_pwr_if probe_in,
                             longint unsigned aon_ps_in);
    clk_vif       = clk_in;
    qch_vif       = qch_in;
    wake_vif      = wake_in;
    pwr_probe_vif = probe_in;
    aon_ps        = aon_ps_in;
  endfunction

  function void set_hart_vifs(int unsigned hart, virtual esk_csr_if csr_in,
                              virtual esk_lines_if lines_in);
    csr_vifs[hart]   = csr_in;
    lines_vifs[hart] = lines_in;
  endfunction

  function void build();
    sb        = new(cfg, fabric_ps, hart_ps);
    cov       = new(cfg, sb.model);
    idc_cov   = new(cfg, sb.model);
    imsic     = new(imsic_vif, PortImsic, "imsic");
    aplic     = new(aplic_vif, PortAplic, "aplic");
    msi       = new(msi_vif, PortMsi, "msi");
    wires     = new(wires_vif, cfg.NumSources);
    wires_mon = new(wires_vif, cfg.NumSources);
    lines     = new(cfg.NumHarts);
    race      = new(probe_vif, cov, cfg.NumSources);
    rst       = new(rst_vif, cfg.NumClusters);
    csr       = new[cfg.NumHarts];
    for (int unsigned h = 0; h < cfg.NumHarts; h++) begin
      csr[h] = new(csr_vifs[h], h);
      csr[h].mon.add_subscriber(cov);
      csr[h].mon.add_subscriber(idc_cov);
      csr[h].mon.add_subscriber(sb);
      lines.set_vif(h, lines_vifs[h]);
    end
    imsic.mon.add_subscriber(cov);
    imsic.mon.add_subscriber(sb);
    aplic.mon.add_subscriber(cov);
    aplic.mon.add_subscriber(idc_cov);
    aplic.mon.add_subscriber(sb);
    msi.mon.add_subscriber(cov);
    msi.mon.add_subscriber(sb);
    wires_mon.add_subscriber(cov);
    wires_mon.add_subscriber(idc_cov);
    wires_mon.add_subscriber(sb);
    lines.add_subscriber(sb);
    clk     = new(clk_vif, cfg.NumClusters);
    pwr_cov = new(pwr_probe_vif, cfg.NumClusters, cfg.HartsPerCluster);
    pwr_cov.set_csr(csr);
    pwr_cov.set_ports(imsic.mon, aplic.mon, sb.model);
    imsic.mon.add_subscriber(pwr_cov);
    aplic.mon.add_subscriber(pwr_cov);
    wires_mon.add_subscriber(pwr_cov);
    qch = new(qch_vif, clk, int'(aon_ps));
    qch.mon.set_coverage(pwr_cov);
    qch.mon.add_subscriber(sb);
    wake = new(wake_vif, rst_vif, clk, cfg.NumClusters, cfg.HartsPerCluster, int'(aon_ps),
               int'(hart_ps));
    wake.set_coverage(pwr_cov);
    wake.add_subscriber(sb);
  endfunction

  // Drives every input to its idle value and starts every process.
  task start();
    imsic.start();
    aplic.start();
    msi.start();
    wires.start();
    wires_mon.start();
    lines.start();
    race.start();
    rst.start();
    foreach (csr[h]) csr[h].start();
    clk.start();
    qch.start();
    wake.start();
    pwr_cov.start();
    fork
      fabric_clock_watch();
      q_run_watch();
    join_none
  endtask

  // The block's fabric clock enable, for the scoreboard's deep-idle line rule.
  task fabric_clock_watch();
    forever begin
      @(clk_vif.fabric_en);
      sb.fabric_clock(clk_vif.fabric_en !== 1'b0);
    end
  endtask

  // The Q-channel pins back in Q_RUN (QREQn and QACCEPTn high, QDENY low) after a restart of
  // the fabric clock, sampled on the free-running fabric clock: the line windows reopen.
  task q_run_watch();
    forever begin
      @(posedge imsic_vif.clk_i);
      if (sb.fabric_exiting && qch_vif.qreqn === 1'b1 && qch_vif.qacceptn === 1'b1 &&
          qch_vif.qdeny === 1'b0) begin
        sb.fabric_resumed();
      end
    end
  endtask

  // Waits until every reset is released, then arms the line checks.
  task wait_reset_done();
    while (imsic_vif.rst_ni !== 1'b1) @(posedge imsic_vif.clk_i);
    for (int unsigned h = 0; h < cfg.NumHarts; h++) begin
      while (csr_vifs[h].rst_ni !== 1'b1) @(posedge csr_vifs[h].clk_i);
    end
    repeat (8) @(posedge imsic_vif.clk_i);
    sb.lines_armed = 1'b1;
  endtask

  // Reset of the whole block under traffic: every reset input low at once (not clock aligned),
  // the agents' transactions dropped, the scoreboard's model and expectations reset, then each
  // reset released at its own time. The caller has stopped its stimulus processes first. Returns
  // when the block is out of reset and the line checks are armed again.
  task reset_block(output int unsigned in_flight, input int unsigned hold_ps = 40000,
                   input int unsigned spread_ps = 30000);
    rst.assert_all();
    // Transactions cut by the reset: open at the ports, or accepted and not yet answered.
    in_flight = imsic.drv.wr_out.size() + imsic.drv.rd_out.size() + aplic.drv.wr_out.size() +
        aplic.drv.rd_out.size() + (msi.idle() ? 0 : 1);
    foreach (csr[h]) if (!csr[h].idle()) in_flight++;
    $display("[%0t ps] reset of the block with %0d transactions in flight", $time, in_flight);
    sb.lines_armed = 1'b0;
    repeat (2) @(posedge imsic_vif.clk_i);
    imsic.drv.flush();
    aplic.drv.flush();
    foreach (csr[h]) csr[h].drv.flush();
    sb.reset();
    // The inputs keep their levels through the reset: the model's synchronized inputs follow.
    for (int unsigned s = 1; s <= cfg.NumSources; s++) sb.model.wire_set(s, wires.level(s));
    #(hold_ps + 1);
    rst.release_all(spread_ps);
    wait_reset_done();
  endtask

  task wait_fabric(int unsigned n);
    repeat (n) @(posedge imsic_vif.clk_i);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Addresses (stimulus only: the model decodes them on its own)
  // ---------------------------------------------------------------------------------------------
  // The page of file (esk_pkg::FileM, FileS, or 1 + g for guest g) of a hart, by the layout of
  // the register specification, section "IMSIC aperture".
  function esk_pkg::axi_addr_t file_addr(int unsigned hart, int unsigned file);
    logic [63:0] group;
    logic [63:0] hig;
    group = 64'(hart >> cfg.HartIdxBits);
    hig   = 64'(hart) & ((64'd1 << cfg.HartIdxBits) - 64'd1);
    if (file == esk_pkg::FileM) begin
      return cfg.ImsicMBase + (group << (cfg.GroupShift + 24)) + (hig << 12);
    end
    return cfg.ImsicSBase + (group << (cfg.GroupShift + 24)) + (hig << (esk_pkg::guest_sel_w(
        cfg
    ) + 12)) + (64'(file - esk_pkg::FileS) << 12);
  endfunction

  function esk_pkg::axi_addr_t aplic_addr(int unsigned d, int unsigned off);
    return cfg.AplicBase + 64'(d) * 64'(esk_pkg::AplicDomainSize) + 64'(off);
  endfunction

  function esk_pkg::axi_id_t rand_id();
    return esk_pkg::axi_id_t'($urandom_range(255));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // AXI
  // ---------------------------------------------------------------------------------------------
  task axi(esk_axi_port_e port, esk_axi_item it);
    if (stim_off) begin
      it.aborted = 1'b1;
      it.done    = 1'b1;
      return;
    end
    case (port)
      PortImsic: imsic.drv.run_item(it);
      PortAplic: aplic.drv.run_item(it);
      default:   $fatal(1, "esk_env: no manager on the MSI port");
    endcase
  endtask

  // Queues a transaction without waiting for it.
  function void axi_send(esk_axi_port_e port, esk_axi_item it);
    if (stim_off) return;
    if (port == PortImsic) imsic.drv.send(it);
    else aplic.drv.send(it);
  endfunction

  // seteipnum_le (or seteipnum_be) of one identity: a single 32-bit beat.
  task imsic_msi(int unsigned hart, int unsigned file, logic [31:0] id, bit big_endian = 1'b0);
    esk_axi_item it;
    if (big_endian) begin
      it = esk_axi_item::new_write1(rand_id(), file_addr(hart, file) + 4, 3'd2,
                                    {esk_model_pkg::bswap32(id), 32'd0}, 8'hF0);
    end else begin
      it = esk_axi_item::new_write1(rand_id(), file_addr(hart, file), 3'd2, {32'd0, id}, 8'h0F);
    end
    axi(PortImsic, it);
  endtask

  task imsic_write(esk_pkg::axi_addr_t addr, logic [63:0] data, logic [7:0] strb,
                   output logic [1:0] resp);
    esk_axi_item it;
    it = esk_axi_item::new_write1(rand_id(), addr, 3'd3, data, strb);
    axi(PortImsic, it);
    resp = it.bresp;
  endtask

  task imsic_read(esk_pkg::axi_addr_t addr, output logic [63:0] data, output logic [1:0] resp);
    esk_axi_item it;
    it = esk_axi_item::new_read(rand_id(), addr, 8'd0, 3'd3, esk_pkg::AxiBurstIncr);
    axi(PortImsic, it);
    data = it.rdata[0];
    resp = it.rresp[0];
  endtask

  // One 32-bit APLIC register of domain d at offset off (a size-2 beat on its byte lanes).
  task aplic_write(int unsigned d, int unsigned off, logic [31:0] value);
    esk_axi_item        it;
    esk_pkg::axi_addr_t a;
    a = aplic_addr(d, off);
    it = esk_axi_item::new_write1(rand_id(), a, 3'd2, a[2] ? {value, 32'd0} : {32'd0, value},
                                  a[2] ? 8'hF0 : 8'h0F);
    axi(PortAplic, it);
  endtask

  task aplic_read(int unsigned d, int unsigned off, output logic [31:0] value);
    esk_axi_item        it;
    esk_pkg::axi_addr_t a;
    a  = aplic_addr(d, off);
    it = esk_axi_item::new_read(rand_id(), a, 8'd0, 3'd2, esk_pkg::AxiBurstIncr);
    axi(PortAplic, it);
    value = a[2] ? it.rdata[0][63:32] : it.rdata[0][31:0];
  endtask

  // The root's msiaddrcfg registers so that the APLIC reaches the block's own files (register
  // specification, section "IMSIC aperture": the values for the shipped configurations).
  task msiaddr_own(bit lock = 1'b0);
    logic [31:0] h;
    h = {
      lock,
      2'b00,
      5'(cfg.GroupShift),
      1'b0,
      3'd0,
      1'b0,
      3'(cfg.GroupBits),
      4'(cfg.HartIdxBits),
      12'(cfg.ImsicMBase >> 44)
    };
    aplic_write(0, OffMmsiaddrcfg, 32'(cfg.ImsicMBase >> 12));
    aplic_write(0, OffSmsiaddrcfg, 32'(cfg.ImsicSBase >> 12));
    aplic_write(0, OffSmsiaddrcfgh, {
                9'd0, 3'(esk_pkg::guest_sel_w(cfg)), 8'd0, 12'(cfg.ImsicSBase >> 44)});
    aplic_write(0, OffMmsiaddrcfgh, h);
  endtask

  // ---------------------------------------------------------------------------------------------
  // CSR ports
  // ---------------------------------------------------------------------------------------------
  task csr_access(int unsigned hart, esk_pkg::esk_csr_op_e op, esk_pkg::esk_csr_reg_e r,
                  esk_pkg::esk_priv_e priv, int unsigned vgein, logic [11:0] isel,
                  logic [63:0] wdata, output esk_pkg::csr_rsp_t rsp);
    esk_csr_item it;
    it = new(op, r, priv, vgein, isel, wdata);
    if (stim_off) begin
      rsp = '0;
      return;
    end
    csr[hart].access(it);
    rsp = it.rsp;
  endtask

  // The privilege level and VGEIN that select file (esk_pkg::FileM, FileS, 1 + g).
  static function esk_pkg::esk_priv_e file_priv(int unsigned file);
    if (file == esk_pkg::FileM) return esk_pkg::PrivM;
    if (file == esk_pkg::FileS) return esk_pkg::PrivS;
    return esk_pkg::PrivVs;
  endfunction

  static function int unsigned file_vgein(int unsigned file);
    return (file > esk_pkg::FileS) ? file - esk_pkg::FileS : 0;
  endfunction

  task ireg_write(int unsigned hart, int unsigned file, logic [11:0] isel, logic [63:0] value,
                  esk_pkg::esk_csr_op_e op = esk_pkg::CsrOpWrite);
    esk_pkg::csr_rsp_t rsp;
    csr_access(hart, op, esk_pkg::CsrRegIreg, file_priv(file), file_vgein(file), isel, value, rsp);
  endtask

  task ireg_read(int unsigned hart, int unsigned file, logic [11:0] isel,
                 output logic [63:0] value);
    esk_pkg::csr_rsp_t rsp;
    csr_access(hart, esk_pkg::CsrOpRead, esk_pkg::CsrRegIreg, file_priv(file), file_vgein(file),
               isel, '0, rsp);
    value = rsp.rdata;
  endtask

  // Sets or clears the enable bit of one identity (eie select of its XLEN-wide register).
  task eie_set(int unsigned hart, int unsigned file, int unsigned id, bit value = 1'b1);
    int unsigned k;
    int unsigned bit_idx;
    k       = (cfg.HartXlen == 64) ? 2 * (id / 64) : id / 32;
    bit_idx = (cfg.HartXlen == 64) ? id % 64 : id % 32;
    ireg_write(hart, file, esk_pkg::IselEie0 + 12'(k), 64'd1 << bit_idx,
               value ? esk_pkg::CsrOpSet : esk_pkg::CsrOpClear);
  endtask

  // A topei read (claim 0) or claim (claim 1); returns the identity of the value read.
  task topei(int unsigned hart, int unsigned file, bit claim, output int unsigned id);
    esk_pkg::csr_rsp_t rsp;
    csr_access(hart, claim ? esk_pkg::CsrOpWrite : esk_pkg::CsrOpRead, esk_pkg::CsrRegTopei,
               file_priv(file), file_vgein(file), '0, '0, rsp);
    id = 32'(rsp.rdata[26:16]);
  endtask

  // Claims until topei reads 0 (at most limit claims).
  task claim_all(int unsigned hart, int unsigned file, int unsigned limit = 64);
    int unsigned id;
    for (int unsigned n = 0; n < limit; n++) begin
      topei(hart, file, 1'b1, id);
      if (id == 0) break;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Wires
  // ---------------------------------------------------------------------------------------------
  task wire_set(int unsigned src, bit level, bit use_aon = 1'b0);
    if (stim_off) return;
    wires.set(src, level, use_aon);
  endtask

  task wire_edge(int unsigned src, bit rising = 1'b1, bit use_aon = 1'b0);
    if (stim_off) return;
    wires.make_edge(src, rising, use_aon);
  endtask

  task wire_pulse(int unsigned src, int unsigned width, bit use_aon = 1'b0);
    if (stim_off) return;
    wires.pulse(src, width, use_aon);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Quiesce and final checks
  // ---------------------------------------------------------------------------------------------
  function bit traffic_idle();
    if (!imsic.idle() || !aplic.idle() || !msi.idle()) return 1'b0;
    foreach (csr[h]) if (!csr[h].idle()) return 1'b0;
    return 1'b1;
  endfunction

  // Every queued transaction answered, every predicted line change and external MSI due, then
  // settle fabric cycles more.
  task wait_quiet(int unsigned settle = 64);
    longint unsigned due;
    while (!traffic_idle()) @(posedge imsic_vif.clk_i);
    due = sb.lines_deadline();
    while (longint'($time) <= due && !(sb.lines_settled() && sb.ext_msis_pending() == 0)) begin
      @(posedge imsic_vif.clk_i);
    end
    while (sb.ext_msis_pending() != 0 && longint'($time) <= due + 200 * fabric_ps) begin
      @(posedge imsic_vif.clk_i);
    end
    repeat (settle) @(posedge imsic_vif.clk_i);
    while (!traffic_idle()) @(posedge imsic_vif.clk_i);
  endtask

  // Waits until every line has reached the model's level or its bound has passed; a line that
  // has not is a mismatch.
  task check_lines();
    longint unsigned due;
    due = sb.lines_deadline() + 4 * hart_ps;
    while (!sb.lines_settled() && longint'($time) <= due) @(posedge imsic_vif.clk_i);
    sb.report_unsettled_lines();
  endtask

  // What is still outstanding, for the watchdog's report.
  function void report_hang();
    $display("HANG [%0t ps] aperture: %0d AW, %0d W, %0d AR queued, %0d writes and %0d reads open",
             $time, imsic.drv.aw_q.size(), imsic.drv.w_q.size(), imsic.drv.ar_q.size(),
             imsic.drv.wr_out.size(), imsic.drv.rd_out.size());
    $display("HANG APLIC: %0d AW, %0d W, %0d AR queued, %0d writes and %0d reads open",
             aplic.drv.aw_q.size(), aplic.drv.w_q.size(), aplic.drv.ar_q.size(),
             aplic.drv.wr_out.size(), aplic.drv.rd_out.size());
    $display("HANG MSI port idle %0d; model MSIs not matched %0d", msi.idle(),
             sb.ext_msis_pending());
    foreach (csr[h]) begin
      if (!csr[h].idle()) $display("HANG hart %0d: CSR access outstanding", h);
    end
    $display("HANG lines settled %0d, latest line deadline %0d ps", sb.lines_settled(),
             sb.lines_deadline());
    foreach (sb.model.ext_msis[k]) begin
      if (k < 8) begin
        $display("HANG model MSI %0d: addr 0x%0h data 0x%0h", k, sb.model.ext_msis[k].addr,
                 sb.model.ext_msis[k].data);
      end
    end
  endfunction

  // The verdict: PASS only if nothing mismatched and every check kind in claims happened.
  task finish(bit claims[NumChk]);
    string missing;
    wait_quiet();
    check_lines();
    sb.check_final();
    $display("SCOREBOARD %s", sb.summary());
    $display("LINES deep idle: %0d fabric clock stops, %0d line samples judged by the hold rule",
             sb.fabric_stops_seen, sb.freeze_checks);
    $display("LINES direct: %0d IDC line falls given the IDC bound (no eligible source left)",
             sb.idc_fall_rules);
    missing = "";
    for (int unsigned k = 0; k < NumChk; k++) begin
      if (claims[k] && sb.checks[k] == 0) missing = {missing, " ", chk_name(esk_chk_e'(k))};
    end
    if (sb.mismatches != 0) begin
      $display("FAIL: %0d mismatches against the reference model", sb.mismatches);
      $fatal(1, "FAIL");
    end
    if (missing != "") begin
      $display("FAIL: no check of kind%s happened", missing);
      $fatal(1, "FAIL");
    end
    $display("PASS");
  endtask

endclass
