// esk_test_driver: the bare-metal driver of sw/ run on the block, on both configurations.
//
// Function: the driver (sw/esk_aia_drv.c) runs in a coroutine of the DPI-C bridge
// (dv/sw/esk_drv_dpi.c); this test steps it. Each MMIO access of the driver is performed as a
// single-beat 32-bit AXI access on the APLIC port (addresses from AplicBase to the end of the
// control and status page) or the IMSIC aperture port (all others); each CSR access through the
// hart's CSR agent; so the scoreboard compares every response with the reference model. The
// driver's interrupt handler is reported back and must name the identity that the claim it
// came from returned at the hart port.
// Sequence: the driver's configuration from the configuration struct; the root's msiaddrcfg
// aimed at the block's own files and every domain IE 1, DM 1 (MSI mode); a set of sources, each
// owned by the root (aimed at a machine file) or delegated to a child domain (aimed at the
// supervisor or a guest file of a hart of that domain), Edge1 or Edge0, each with its own
// (hart, file, identity), configured and enabled by the driver; every used file initialised by
// the driver (eidelivery, eithreshold 0, every identity enabled) and hgeie of the used guests.
// Then random edges on the wires, each on a source whose previous interrupt has been claimed,
// while a service process runs the driver's claim loop on every file whose line is high at the
// hart port. Then genmsi from the root and aperture MSIs sent by the driver, each claimed by the
// driver. Then a last claim loop on every file, topei of every used file and every setip word
// of every domain read at the ports.
// Checks: every edge, genmsi and aperture MSI claimed exactly once, with its identity, at the
// hart port; no other claim; no driver access answered an error; every driver job returned
// ESK_OK (or its claim count); the run ends with topei 0 in every used file and every setip
// word 0; the scoreboard checks B, R, CSR responses and line levels against the model.
// Not exercised: the driver's direct mode, IDC claim loop, hwcfg read and cluster sleep/wake,
// since the block has no IDCs yet and does not yet steer control and status page accesses.

import "DPI-C" function int esk_dpi_set_cfg(
  input longint aplic_base,
  input longint imsic_m_base,
  input longint imsic_s_base,
  input int     num_harts,
  input int     num_guests,
  input int     num_ids,
  input int     num_sources,
  input int     num_domains,
  input int     num_idc_harts,
  input int     num_clusters,
  input int     harts_per_cluster,
  input int     hart_xlen,
  input int     lhxw,
  input int     hhxw,
  input int     hhxs,
  input int     s_lhxs,
  input int     machine_domains,
  input int     poll_limit
);
import "DPI-C" function int esk_dpi_start(
  input int job,
  input int a0,
  input int a1,
  input int a2,
  input int a3,
  input int a4,
  input int a5
);
import "DPI-C" function int esk_dpi_step(
  input  longint result,
  input  int     error,
  output int     hart,
  output longint addr,
  output longint data,
  output int     op,
  output int     csr_reg,
  output int     priv,
  output int     vgein,
  output int     sel
);

class esk_test_driver extends esk_test_base;

  // Access kinds and jobs of the bridge (dv/sw/esk_drv_dpi.c)
  localparam int KindDone = 0;
  localparam int KindRead32 = 1;
  localparam int KindWrite32 = 2;
  localparam int KindCsr = 3;
  localparam int KindHandler = 4;
  localparam int JobMsiOwn = 1;
  localparam int JobDomain = 2;
  localparam int JobSource = 3;
  localparam int JobEnable = 4;
  localparam int JobDelegate = 5;
  localparam int JobFileInit = 6;
  localparam int JobHgeie = 7;
  localparam int JobClaim = 8;
  localparam int JobGenmsi = 9;
  localparam int JobSend = 10;
  localparam int ClaimMax = 64;  // claims per claim-loop call

  int unsigned     num_src;  // sources used
  int unsigned     num_edges;
  int unsigned     srcs                                                                      [$];
  int unsigned     src_dom[int unsigned];
  int unsigned     src_hart[int unsigned];
  int unsigned     src_file[int unsigned];
  int unsigned     src_id[int unsigned];
  bit              src_rising[int unsigned];  // Edge1 (rising wire) or Edge0
  bit              src_busy[int unsigned];  // an edge not yet claimed
  int unsigned     key_src[int unsigned];  // (hart, file, identity) key to its source
  int unsigned     expected[int unsigned];  // interrupts sent, per key
  int unsigned     claimed[int unsigned];  // claims seen at the hart port, per key
  int unsigned     last_claim[int unsigned];  // per (hart, file): identity of the last claim
  bit              used_files[int unsigned];  // (hart, file) keys of the files in use
  bit              file_edging[int unsigned];  // an edge to the file is being driven
  bit              file_claiming[int unsigned];  // the driver's claim loop runs on the file
  longint unsigned file_quiet_at[int unsigned];  // no MSI to the file in flight from then on
  longint unsigned quiet_ps;
  int unsigned     errors;
  int unsigned     accesses;
  bit              edges_done;
  bit              gave_up;  // the service process stopped waiting for a claim

  function new(esk_env env_in);
    super.new(env_in, "driver");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
    errors   = 0;
    accesses = 0;
    if (cfg.NumSources >= 64) begin
      num_src   = 40;
      num_edges = 80;
    end else begin
      num_src   = cfg.NumSources;
      num_edges = 160;
    end
  endfunction

  static function int unsigned file_key(int unsigned hart, int unsigned file);
    return hart * 64 + file;
  endfunction

  static function int unsigned id_key(int unsigned hart, int unsigned file, int unsigned id);
    return file_key(hart, file) * 4096 + id;
  endfunction

  function void note_error(string msg);
    errors++;
    $display("[%0t ps] driver test error: %s", $time, msg);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Performing the driver's accesses
  // ---------------------------------------------------------------------------------------------
  function esk_axi_port_e mmio_port(esk_pkg::axi_addr_t a);
    esk_pkg::axi_addr_t aplic_end;
    aplic_end = cfg.AplicBase + 64'(esk_pkg::CspOffset) + 64'(esk_pkg::CspSize);
    return (a >= cfg.AplicBase && a < aplic_end) ? PortAplic : PortImsic;
  endfunction

  task mmio_read(esk_pkg::axi_addr_t a, output longint value);
    esk_axi_item it;
    it = esk_axi_item::new_read(env.rand_id(), a, 8'd0, 3'd2, esk_pkg::AxiBurstIncr);
    env.axi(mmio_port(a), it);
    value = longint'({32'd0, a[2] ? it.rdata[0][63:32] : it.rdata[0][31:0]});
    if (it.rresp[0] != esk_pkg::AxiRespOkay) begin
      note_error($sformatf("driver read of 0x%0h answered %0d", a, it.rresp[0]));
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

  // The file a CSR access reaches (esk_pkg::FileM, FileS, 1 + g)
  static function int unsigned csr_file(int priv, int vgein);
    if (priv == int'(esk_pkg::PrivM)) return esk_pkg::FileM;
    if (priv == int'(esk_pkg::PrivS)) return esk_pkg::FileS;
    return esk_pkg::FileS + 32'(vgein);
  endfunction

  task csr_perform(int hart, int op, int csr_reg, int priv, int vgein, int sel, longint data,
                   output longint value, output int err);
    esk_pkg::csr_rsp_t rsp;
    int unsigned       file;
    int unsigned       id;
    int unsigned       k;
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
    if (rsp.error) begin
      note_error(
          $sformatf(
          "driver CSR access answered error (hart %0d, reg %0d, sel 0x%0h)", hart, csr_reg, sel));
      return;
    end
    if (csr_reg != int'(esk_pkg::CsrRegTopei) || op == int'(esk_pkg::CsrOpRead)) return;
    // A claim: the identity the hart port returned.
    file                                  = csr_file(priv, vgein);
    id                                    = 32'(rsp.rdata[26:16]);
    last_claim[file_key(32'(hart), file)] = id;
    if (id == 0) return;
    k = id_key(32'(hart), file, id);
    if (!claimed.exists(k)) claimed[k] = 0;
    claimed[k]++;
    if (!expected.exists(k) || claimed[k] > expected[k]) begin
      note_error($sformatf(
                 "claim of identity %0d of hart %0d file %0d that was not sent", id, hart, file));
    end
    if (key_src.exists(k)) src_busy[key_src[k]] = 1'b0;
  endtask

  // Runs one driver job to its end; rc is its return value.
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
      accesses++;
      case (kind)
        KindDone: begin
          rc = int'(data);
          return;
        end
        KindRead32:  mmio_read(esk_pkg::axi_addr_t'(addr), result);
        KindWrite32: mmio_write(esk_pkg::axi_addr_t'(addr), 32'(data));
        KindCsr:     csr_perform(hart, op, csr_reg, priv, vgein, sel, data, result, err);
        KindHandler: begin
          // The handler is called right after the claim it reports, with its identity.
          if (!last_claim.exists(
                  file_key(32'(hart), 32'(sel))
              ) || last_claim[file_key(
                  32'(hart), 32'(sel)
              )] != 32'(data)) begin
            note_error($sformatf(
                       "handler got identity %0d of hart %0d file %0d, not the claimed one",
                       data,
                       hart,
                       sel
                       ));
          end
          last_claim[file_key(32'(hart), 32'(sel))] = 0;
        end
        default: begin
          note_error($sformatf("driver posted access kind %0d", kind));
          return;
        end
      endcase
    end
  endtask

  task drv_ok(string what, int job, input int a0 = 0, input int a1 = 0, input int a2 = 0,
              input int a3 = 0, input int a4 = 0, input int a5 = 0);
    int rc;
    drv(job, rc, a0, a1, a2, a3, a4, a5);
    if (rc != 0) note_error($sformatf("driver %s returned %0d", what, rc));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Plan
  // ---------------------------------------------------------------------------------------------
  // A random hart of domain d's hart set.
  function int unsigned rand_hart_of(int unsigned d);
    int unsigned h;
    do h = rnd(cfg.NumHarts - 1); while (!cfg.DomainHarts[d][h]);
    return h;
  endfunction

  // A free identity of file (hart, file).
  function int unsigned free_id(int unsigned hart, int unsigned file);
    int unsigned id;
    do id = rand_id(); while (expected.exists(id_key(hart, file, id)));
    expected[id_key(hart, file, id)] = 0;
    return id;
  endfunction

  task plan_and_configure();
    int unsigned pool[$];
    int unsigned s;
    int unsigned d;
    int unsigned h;
    int unsigned f;
    for (int unsigned i = 1; i <= cfg.NumSources; i++) pool.push_back(i);
    pool.shuffle();
    for (int unsigned i = 0; i < num_src; i++) begin
      s = pool[i];
      d = rnd(cfg.NumDomains - 1);
      h = rand_hart_of(d);
      if (cfg.DomainIsMachine[d]) f = esk_pkg::FileM;
      else f = esk_pkg::FileS + rnd(cfg.NumGuests);
      srcs.push_back(s);
      src_dom[s]                       = d;
      src_hart[s]                      = h;
      src_file[s]                      = f;
      src_id[s]                        = free_id(h, f);
      src_rising[s]                    = 1'(rnd(1));
      src_busy[s]                      = 1'b0;
      key_src[id_key(h, f, src_id[s])] = s;
      used_files[file_key(h, f)]       = 1'b1;
      file_edging[file_key(h, f)]      = 1'b0;
      file_claiming[file_key(h, f)]    = 1'b0;
      file_quiet_at[file_key(h, f)]    = 0;
    end
    // The scoreboard's APLIC latency bound (40 F + 6 H plus 4 F per sendable source), doubled
    // in its fixed part.
    quiet_ps = (80 + 4 * longint'(num_src)) * env.fabric_ps + 8 * env.hart_ps;
    foreach (srcs[i]) begin
      s = srcs[i];
      d = src_dom[s];
      if (d != 0) drv_ok("delegate", JobDelegate, 0, int'(s), int'(child_index(d)));
      drv_ok("source config", JobSource, int'(d), int'(s),
             src_rising[s] ? int'(esk_pkg::SmEdge1) : int'(esk_pkg::SmEdge0), int'(src_hart[s]),
             int'(src_file[s] > esk_pkg::FileS ? src_file[s] - esk_pkg::FileS : 0),
             int'(src_id[s]));
      drv_ok("source enable", JobEnable, int'(d), int'(s), 1);
    end
  endtask

  task init_files();
    logic [31:0] hgeie[int unsigned];
    foreach (used_files[k]) begin
      drv_ok("file init", JobFileInit, int'(k / 64), int'(k % 64), 0, 1, int'(cfg.NumIds));
      if (k % 64 > esk_pkg::FileS) begin
        if (!hgeie.exists(k / 64)) hgeie[k/64] = '0;
        hgeie[k/64][k%64-esk_pkg::FileS] = 1'b1;
      end
    end
    foreach (hgeie[h]) drv_ok("hgeie", JobHgeie, int'(h), int'(hgeie[h]));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Traffic and service
  // ---------------------------------------------------------------------------------------------
  function bit line_high(int unsigned fk);
    int unsigned h;
    int unsigned f;
    h = fk / 64;
    f = fk % 64;
    if (f == esk_pkg::FileM) return env.lines_vifs[h].meip;
    if (f == esk_pkg::FileS) return env.lines_vifs[h].seip;
    return env.lines_vifs[h].geip[f-esk_pkg::FileS-1];
  endfunction

  function bit any_busy();
    foreach (src_busy[s]) if (src_busy[s]) return 1'b1;
    return 1'b0;
  endfunction

  // Edges: each on a source whose previous interrupt has been claimed and whose file is not
  // being claimed; the file is then not claimed until the scoreboard's APLIC latency bound has
  // passed, since the model takes an MSI at once and a claim racing it in the block's message
  // path is a window the scoreboard does not follow.
  task drive_edges();
    int unsigned s;
    int unsigned fk;
    int unsigned tries;
    for (int unsigned n = 0; n < num_edges; n++) begin
      tries = 0;
      forever begin
        s  = srcs[rnd(srcs.size()-1)];
        fk = file_key(src_hart[s], src_file[s]);
        if (!src_busy[s] && !file_claiming[fk]) break;
        tries++;
        if (tries % 16 == 0) env.wait_fabric(8);
        if (gave_up) return;
      end
      src_busy[s]     = 1'b1;
      file_edging[fk] = 1'b1;
      expected[id_key(src_hart[s], src_file[s], src_id[s])]++;
      env.wire_edge(s, src_rising[s]);
      file_edging[fk]   = 1'b0;
      file_quiet_at[fk] = $time + quiet_ps;
      env.wait_fabric(rnd(24));
    end
    edges_done = 1'b1;
  endtask

  // Runs the driver's claim loop on every file whose line is high at the hart port and that no
  // edge can be racing, until every edge has been claimed (bounded).
  task service();
    int unsigned idle;
    int          rc;
    bit          found;
    idle = 0;
    while (!(edges_done && !any_busy())) begin
      found = 1'b0;
      foreach (used_files[k]) begin
        if (line_high(k) && !file_edging[k] && $time >= file_quiet_at[k]) begin
          file_claiming[k] = 1'b1;
          drv(JobClaim, rc, int'(k / 64), int'(k % 64), ClaimMax);
          file_claiming[k] = 1'b0;
          if (rc < 0) note_error($sformatf("driver claim loop returned %0d", rc));
          found = 1'b1;
        end
      end
      if (found) idle = 0;
      else begin
        env.wait_fabric(8);
        idle++;
      end
      if (idle > 4000) begin
        note_error("edges not claimed: no line high for 32,000 fabric cycles");
        gave_up = 1'b1;
        break;
      end
    end
  endtask

  // genmsi of the root to machine files, and aperture MSIs sent by the driver to every used
  // file; each claimed by the driver's claim loop at once.
  task genmsi_and_send();
    int unsigned h;
    int unsigned id;
    int          rc;
    for (int unsigned n = 0; n < 4; n++) begin
      h  = rand_hart_of(0);
      id = free_id(h, esk_pkg::FileM);
      if (!used_files.exists(file_key(h, esk_pkg::FileM))) begin
        used_files[file_key(h, esk_pkg::FileM)] = 1'b1;
        drv_ok("file init", JobFileInit, int'(h), int'(esk_pkg::FileM), 0, 1, int'(cfg.NumIds));
      end
      expected[id_key(h, esk_pkg::FileM, id)]++;
      drv_ok("genmsi", JobGenmsi, 0, int'(h), int'(id));
      drv(JobClaim, rc, int'(h), int'(esk_pkg::FileM), ClaimMax);
      if (rc < 1) note_error($sformatf("claim loop after genmsi returned %0d", rc));
    end
    foreach (used_files[k]) begin
      id = free_id(k / 64, k % 64);
      expected[id_key(k/64, k%64, id)]++;
      drv_ok("send", JobSend, int'(k / 64), int'(k % 64), int'(id));
      // The B of the aperture write leaves after the file update: the claim sees it.
      drv(JobClaim, rc, int'(k / 64), int'(k % 64), ClaimMax);
      if (rc < 1) note_error($sformatf("claim loop after an aperture MSI returned %0d", rc));
    end
  endtask

  task final_checks();
    int                 rc;
    int unsigned        got;
    logic        [31:0] v;
    env.wait_quiet();
    foreach (used_files[k]) begin
      drv(JobClaim, rc, int'(k / 64), int'(k % 64), ClaimMax);
      if (rc != 0)
        note_error($sformatf("final claim loop of hart %0d file %0d claimed %0d", k / 64, k % 64, rc
                   ));
      env.topei(k / 64, k % 64, 1'b0, got);
      if (got != 0)
        note_error($sformatf("hart %0d file %0d ends with topei %0d", k / 64, k % 64, got));
    end
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      for (int unsigned w = 0; w <= cfg.NumSources / 32; w++) begin
        env.aplic_read(d, OffSetip + 4 * w, v);
        if (v != 0) note_error($sformatf("domain %0d setip[%0d] ends 0x%0h", d, w, v));
      end
    end
    foreach (expected[k]) begin
      got = claimed.exists(k) ? claimed[k] : 0;
      if (got != expected[k]) begin
        note_error($sformatf(
                   "hart %0d file %0d identity %0d: %0d sent, %0d claimed",
                   k / 4096 / 64,
                   (k / 4096) % 64,
                   k % 4096,
                   expected[k],
                   got
                   ));
      end
    end
  endtask

  virtual task body();
    int rc;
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
        64
    );
    if (rc != 0) note_error($sformatf("driver init returned %0d", rc));
    drv_ok("msiaddrcfg", JobMsiOwn, 0);
    for (int unsigned d = 0; d < cfg.NumDomains; d++) drv_ok("domaincfg", JobDomain, int'(d), 1, 1);
    plan_and_configure();
    init_files();
    env.wait_quiet();
    edges_done = 1'b0;
    gave_up    = 1'b0;
    fork
      drive_edges();
      service();
    join
    genmsi_and_send();
    final_checks();
    $display("DRIVER: %0d sources, %0d edges, %0d files, %0d driver steps, %0d errors", num_src,
             num_edges, used_files.size(), accesses, errors);
    if (errors != 0) begin
      $display("FAIL: the driver test found %0d errors", errors);
      $fatal(1, "FAIL");
    end
  endtask

endclass
