// esk_test_direct_driver: the register sequence of an operating system's direct-mode driver,
// run by the sw/ driver on the block, on both configurations.
//
// Function: the driver (sw/esk_aia_drv.c) runs in the DPI-C bridge's coroutine (dv/sw) as in
// the test `driver`; each MMIO access is a single-beat 32-bit AXI access (APLIC port up to the
// end of the control and status page, else the aperture), each CSR access goes through the
// hart's CSR agent, so the scoreboard compares every response with the reference model.
// Sequence: the driver's hwcfg read (blkid, hwcfg0..2) against the configuration; per domain
// that can run in direct mode, esk_aplic_direct_init (DM 0, each IDC's iforce, ithreshold 0 and
// idelivery, the hand-off of each IDC hart: eidelivery 0x40000000 in its M file for the root, S
// file for a supervisor-level domain, written and read back by the driver through the hart's CSR
// port, IE last); esk_imsic_direct_handoff on a hart that has no IDC returns ESK_ERR_ARG and makes
// no access; sources owned by those domains (delegated by the driver), Edge1 or
// Edge0, each aimed by esk_aplic_source_config at a random IDC hart with a random IPRIO, and
// enabled by the driver. Then random edges on the wires, each on a source whose previous
// interrupt has been claimed, while a service process runs esk_idc_claim_loop (claimi until it
// returns 0) on every IDC whose line is high at the hart port. Last, a claim loop on every IDC,
// and the driver's cluster sleep and wake of the last cluster.
// Checks: every edge claimed exactly once, by its source number, through the driver's handler
// at the IDC its target names; no other claim; no driver access answered an error; every job
// returned ESK_OK (or its count); topi 0 in every IDC at the end; responses and line levels
// against the model (scoreboard).
// Races held out: an IDC is not claimed while an edge to it may still be on its way through
// the gateway and APLIC (the model takes a wire change at once, the block a few cycles later).
class esk_test_direct_driver extends esk_test_idc_base;

  localparam int KindDone = 0;
  localparam int KindRead32 = 1;
  localparam int KindWrite32 = 2;
  localparam int KindCsr = 3;
  localparam int KindHandler = 4;
  localparam int JobDelegate = 5;
  localparam int JobEnable = 4;
  localparam int JobDirectInit = 12;
  localparam int JobSourceDirect = 13;
  localparam int JobIdcClaim = 14;
  localparam int JobHwcfg = 15;
  localparam int JobClusterSleep = 16;
  localparam int JobClusterWake = 17;
  localparam int JobDirectHandoff = 18;
  localparam int ClaimMax = 64;

  int unsigned num_edges;
  int unsigned srcs[$];
  int unsigned src_dom[int unsigned];
  int unsigned src_hart[int unsigned];
  bit src_rising[int unsigned];
  bit src_busy[int unsigned];
  int unsigned expected[int unsigned];
  int unsigned claimed[int unsigned];
  int unsigned idcs[$];  // d * 64 + h
  bit idc_edging[int unsigned];
  bit idc_claiming[int unsigned];
  longint unsigned idc_quiet_at[int unsigned];
  longint unsigned quiet_ps;
  int unsigned last_claimi[int unsigned];  // per IDC: source of the last claimi read
  int unsigned errors;
  bit edges_done;

  function new(esk_env env_in);
    super.new(env_in, "direct_driver");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
    num_edges = (cfg.NumSources >= 256) ? 60 : 120;
    errors    = 0;
  endfunction

  function void note_error(string msg);
    errors++;
    env.sb.mismatch($sformatf("direct_driver: %s", msg));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Performing the driver's accesses
  // ---------------------------------------------------------------------------------------------
  function esk_axi_port_e mmio_port(esk_pkg::axi_addr_t a);
    esk_pkg::axi_addr_t aplic_end;
    aplic_end = cfg.AplicBase + 64'h2_1000;  // the control and status page ends the APLIC space
    return (a >= cfg.AplicBase && a < aplic_end) ? PortAplic : PortImsic;
  endfunction

  task mmio_read(esk_pkg::axi_addr_t a, output longint value);
    esk_axi_item               it;
    esk_pkg::axi_addr_t        rel;
    logic               [31:0] v;
    it = esk_axi_item::new_read(env.rand_id(), a, 8'd0, 3'd2, esk_pkg::AxiBurstIncr);
    env.axi(mmio_port(a), it);
    v     = a[2] ? it.rdata[0][63:32] : it.rdata[0][31:0];
    value = longint'({32'd0, v});
    if (it.rresp[0] != esk_pkg::AxiRespOkay) begin
      note_error($sformatf("driver read of 0x%0h answered %0d", a, it.rresp[0]));
    end
    // A claimi read: remember the source the port returned for the handler check
    rel = a - cfg.AplicBase;
    if (a >= cfg.AplicBase && rel < 64'(cfg.NumDomains) * 64'h8000 && rel[14:0] >= 15'h4000 &&
        rel[4:0] == 5'h1C) begin
      last_claimi[32'(rel>>15)*64+(32'(rel[14:0])-32'h4000)/32] = 32'(v[25:16]);
    end
  endtask

  task mmio_write(esk_pkg::axi_addr_t a, logic [31:0] value);
    esk_axi_item it;
    it = esk_axi_item::new_write1(env.rand_id(), a, 3'd2, a[2] ? {value, 32'd0} : {32'd0, value},
                                  a[2] ? 8'hF0 : 8'h0F);
    env.axi(mmio_port(a), it);
    if (it.bresp != esk_pkg::AxiRespOkay) begin
      note_error($sformatf("driver write of 0x%0h answered %0d", a, it.bresp));
    end
  endtask

  task csr_perform(int hart, int op, int csr_reg, int priv, int vgein, int sel, longint data,
                   output longint value, output int err);
    esk_pkg::csr_rsp_t rsp;
    if (hart < 0 || hart >= int'(cfg.NumHarts)) begin
      note_error($sformatf("driver CSR access on hart %0d", hart));
      value = 0;
      err   = 1;
      return;
    end
    env.csr_access(32'(hart), esk_pkg::esk_csr_op_e'(op), esk_pkg::esk_csr_reg_e'(csr_reg),
                   esk_pkg::esk_priv_e'(priv), 32'(vgein), 12'(sel), 64'(data), rsp);
    value = longint'(rsp.rdata);
    err   = int'(rsp.error);
    if (rsp.error) note_error($sformatf("driver CSR access answered error (reg %0d)", csr_reg));
  endtask

  // The driver's handler for an IDC claim: (IDC hart, domain, source)
  function void handler(int unsigned h, int unsigned d, int unsigned s);
    int unsigned k;
    k = d * 64 + h;
    if (!last_claimi.exists(k) || last_claimi[k] != s) begin
      note_error($sformatf(
                 "handler got source %0d of domain %0d IDC %0d, not the claimed one", s, d, h));
      return;
    end
    last_claimi[k] = 0;
    if (!claimed.exists(s)) claimed[s] = 0;
    claimed[s]++;
    if (!src_dom.exists(s) || src_dom[s] != d || src_hart[s] != h) begin
      note_error($sformatf(
                 "domain %0d IDC %0d claimed source %0d, which does not target it", d, h, s));
      return;
    end
    if (!expected.exists(s) || claimed[s] > expected[s]) begin
      note_error($sformatf(
                 "source %0d claimed %0d times for %0d edges",
                 s,
                 claimed[s],
                 expected.exists(
                     s
                 ) ? expected[s] : 0
                 ));
    end
    src_busy[s] = 1'b0;
  endfunction

  task drv(int job, output int rc, input int a0 = 0, input int a1 = 0, input int a2 = 0,
           input int a3 = 0, input int a4 = 0, input int a5 = 0);
    int     kind;
    int     hart;
    longint addr;
    longint data;
    int     op;
    int     csr_reg;
    int     priv;
    int     vgein;
    int     sel;
    longint result;
    int     err;
    rc = -100;
    if (esk_dpi_start(job, a0, a1, a2, a3, a4, a5) != 0) begin
      note_error($sformatf("driver job %0d could not start", job));
      return;
    end
    result = 0;
    err    = 0;
    forever begin
      kind   = esk_dpi_step(result, err, hart, addr, data, op, csr_reg, priv, vgein, sel);
      result = 0;
      err    = 0;
      case (kind)
        KindDone: begin
          rc = int'(data);
          return;
        end
        KindRead32:  mmio_read(esk_pkg::axi_addr_t'(addr), result);
        KindWrite32: mmio_write(esk_pkg::axi_addr_t'(addr), 32'(data));
        KindCsr:     csr_perform(hart, op, csr_reg, priv, vgein, sel, data, result, err);
        KindHandler: handler(32'(hart), 32'(sel), 32'(data));
        default: begin
          note_error($sformatf("driver posted access kind %0d", kind));
          return;
        end
      endcase
    end
  endtask

  task drv_ok(string what, int job, input int a0 = 0, input int a1 = 0, input int a2 = 0,
              input int a3 = 0, input int a4 = 0);
    int rc;
    drv(job, rc, a0, a1, a2, a3, a4);
    if (rc != 0) note_error($sformatf("driver %s returned %0d", what, rc));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  virtual task body();
    int          rc;
    int unsigned mask;
    rc = esk_dpi_set_cfg(
        longint'(cfg.AplicBase),
        longint'(cfg.ImsicMBase),
        longint'(cfg.ImsicSBase),
        int'(cfg.NumHarts),
        int'(cfg.NumGuests),
        int'(cfg.NumIds),
        int'(cfg.NumSources),
        int'(cfg.NumDomains),
        int'(cfg.NumIdcHarts),
        int'(cfg.NumClusters),
        int'(cfg.HartsPerCluster),
        int'(cfg.HartXlen),
        int'(cfg.HartIdxBits),
        int'(cfg.GroupBits),
        int'(cfg.GroupShift),
        int'(esk_pkg::guest_sel_w(
            cfg
        )),
        int'(machine_domains()),
        1000
    );
    if (rc != 0) note_error($sformatf("esk_dpi_set_cfg returned %0d", rc));
    drv_ok("hwcfg read and compare", JobHwcfg);
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      if (!has_idc(d)) continue;
      mask = 0;
      for (int unsigned h = 0; h < cfg.NumIdcHarts; h++) begin
        if (!is_idc_hart(d, h)) continue;
        mask |= 32'd1 << h;
        idcs.push_back(d * 64 + h);
        idc_edging[d*64+h]   = 1'b0;
        idc_claiming[d*64+h] = 1'b0;
        idc_quiet_at[d*64+h] = 0;
      end
      drv_ok("direct init", JobDirectInit, int'(d), int'(mask), 0);
      // A hart beyond the IDC harts has no hand-off: refused before any access.
      if (cfg.NumIdcHarts < cfg.NumHarts) begin
        drv(JobDirectHandoff, rc, int'(d), int'(cfg.NumIdcHarts));
        checks_done++;
        if (rc != -1) begin
          note_error($sformatf(
                     "hand-off of hart %0d (no IDC) returned %0d, expected ESK_ERR_ARG",
                     cfg.NumIdcHarts,
                     rc
                     ));
        end
      end
    end
    configure_sources();
    quiet_ps   = (80 + 4 * longint'(srcs.size())) * env.fabric_ps + 8 * env.hart_ps;
    edges_done = 1'b0;
    fork
      drive_edges();
      service();
    join
    foreach (idcs[k]) begin
      drv(JobIdcClaim, rc, int'(idcs[k] / 64), int'(idcs[k] % 64), ClaimMax);
      if (rc != 0) note_error($sformatf("last claim loop of IDC %0d found %0d", idcs[k], rc));
      idc_expect(idcs[k] / 64, idcs[k] % 64, IdcTopi, 32'd0, "topi at the end");
    end
    foreach (expected[s]) begin
      checks_done++;
      if (!claimed.exists(s) || claimed[s] != expected[s]) begin
        note_error(
            $sformatf(
            "source %0d: %0d edges, %0d claims", s, expected[s], claimed.exists(s) ? claimed[s] : 0
            ));
      end
    end
    drv_ok("cluster sleep", JobClusterSleep, int'(cfg.NumClusters - 1));
    drv_ok("cluster wake", JobClusterWake, int'(cfg.NumClusters - 1));
    mask = 0;
    foreach (claimed[s]) mask += claimed[s];
    $display("direct_driver: %0d sources, %0d edges, %0d claims through the driver, %0d errors",
             srcs.size(), num_edges, mask, errors);
  endtask

  task configure_sources();
    int unsigned pool[$];
    int unsigned s;
    int unsigned d;
    int unsigned h;
    int unsigned n;
    n = (cfg.NumSources >= 256) ? 32 : 16;
    for (int unsigned i = 1; i <= cfg.NumSources; i++) pool.push_back(i);
    pool.shuffle();
    for (int unsigned i = 0; i < n; i++) begin
      s = pool[i];
      do d = rnd(cfg.NumDomains - 1); while (!has_idc(d));
      do h = rnd(cfg.NumIdcHarts - 1); while (!is_idc_hart(d, h));
      srcs.push_back(s);
      src_dom[s]    = d;
      src_hart[s]   = h;
      src_rising[s] = 1'(rnd(1));
      src_busy[s]   = 1'b0;
      expected[s]   = 0;
      if (d != 0) drv_ok("delegate", JobDelegate, 0, int'(s), int'(child_index(d)));
      drv_ok("source config", JobSourceDirect, int'(d), int'(s),
             src_rising[s] ? int'(esk_pkg::SmEdge1) : int'(esk_pkg::SmEdge0), int'(h), int'(rnd(255
             )));
      drv_ok("source enable", JobEnable, int'(d), int'(s), 1);
    end
  endtask

  function bit any_busy();
    foreach (src_busy[s]) if (src_busy[s]) return 1'b1;
    return 1'b0;
  endfunction

  task drive_edges();
    int unsigned s;
    int unsigned k;
    int unsigned tries;
    for (int unsigned n = 0; n < num_edges; n++) begin
      tries = 0;
      forever begin
        s = srcs[rnd(srcs.size()-1)];
        k = src_dom[s] * 64 + src_hart[s];
        if (!src_busy[s] && !idc_claiming[k]) break;
        tries++;
        if (tries % 16 == 0) env.wait_fabric(8);
      end
      src_busy[s]   = 1'b1;
      idc_edging[k] = 1'b1;
      expected[s]++;
      env.wire_edge(s, src_rising[s]);
      idc_edging[k]   = 1'b0;
      idc_quiet_at[k] = $time + quiet_ps;
      env.wait_fabric(rnd(24));
    end
    edges_done = 1'b1;
  endtask

  task service();
    int          rc;
    bit          found;
    int unsigned idle;
    idle = 0;
    while (!(edges_done && !any_busy())) begin
      found = 1'b0;
      foreach (idcs[i]) begin
        automatic int unsigned k = idcs[i];
        if (port_line(
                k % 64, is_machine(k / 64)
            ) && !idc_edging[k] && $time >= idc_quiet_at[k]) begin
          idc_claiming[k] = 1'b1;
          drv(JobIdcClaim, rc, int'(k / 64), int'(k % 64), ClaimMax);
          idc_claiming[k] = 1'b0;
          if (rc < 0) note_error($sformatf("driver claim loop returned %0d", rc));
          found = 1'b1;
        end
      end
      if (found) idle = 0;
      else begin
        env.wait_fabric(8);
        idle++;
        if (idle > 20000) begin
          note_error("service: edges left unclaimed with no line high");
          return;
        end
      end
    end
  endtask

endclass
