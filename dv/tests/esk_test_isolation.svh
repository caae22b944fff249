// esk_test_isolation: one hart's claims and next top identity are not held up by other harts'
// CSR traffic or by the aperture's load (requirements' targets: claim response at most 8 hart
// cycles, next top identity valid within 12 fabric cycles; they must hold under load).
//
// Load, through the scoreboard: the aperture runs one write per cycle of MSIs to random files of
// the other harts, and every other hart issues back-to-back CSR accesses (eie reads and writes
// of its own files, which MSIs never touch, so the model agrees whatever their order).
// Measured at the ports of the claiming hart (hart 0, then the last hart; machine, supervisor and
// first guest file), NumClaims times each: two identities pending and enabled, then a claim; the
// claim response counts from the request handshake to the response handshake (response ready
// held high) in hart cycles; a topei read issued in the next hart cycle must answer the next
// identity, and its answer counts from the claim's response as the next top at the port.
// Bounds: at tensor-array the claim must answer within 8 hart cycles and the read within 8
// hart cycles plus 12 fabric cycles of the claim's answer (the two targets' sum: the block
// accepts the hart's next access once the claim's clear and rescan are done); at bring-up the
// figures are printed only (the targets are stated at tensor-array). At both configurations a
// cycle watchdog on each access (LoadWatchdog fabric cycles) fails the test when an access is
// held without bound. PERF lines: claim_response_loaded (H), next_top_at_port_loaded (F).
class esk_test_isolation extends esk_test_base;

  localparam int unsigned NumClaims = 12;
  localparam int unsigned LoadWatchdog = 400;  // fabric cycles per access

  bit              load_on;
  int unsigned     claim_hart;
  int unsigned     load_msis;
  int unsigned     load_csrs;
  longint unsigned worst_claim_ps;
  longint unsigned worst_next_ps;
  int unsigned     n_claims;
  bit              enforce;  // the targets are stated at tensor-array

  function new(esk_env env_in);
    super.new(env_in, "isolation");
    claim(ChkAxiB);
    claim(ChkCsr);
    claim(ChkLine);
    watchdog_cycles = 3000000;
    enforce         = (cfg == esk_pkg::EskCfgTensorArray);
  endfunction

  task msi_load();
    int unsigned h;
    esk_axi_item it;
    while (load_on) begin
      if (env.imsic.drv.aw_q.size() < 2) begin
        do h = rnd(cfg.NumHarts - 1); while (h == claim_hart && cfg.NumHarts > 1);
        it = esk_axi_item::new_write1(
            env.rand_id(),
            env.file_addr(
                h, rnd(files_per_hart() - 1)
            ),
            3'd2,
            {
              32'd0, 32'(rand_id())
            },
            8'h0F
        );
        env.axi_send(PortImsic, it);
        load_msis++;
      end
      env.wait_fabric(1);
    end
  endtask

  task csr_load(int unsigned h);
    esk_pkg::csr_rsp_t rsp;
    int unsigned       f;
    while (load_on) begin
      if (h == claim_hart) begin
        env.wait_fabric(1);
        continue;
      end
      f = rnd(files_per_hart() - 1);
      if (rnd(3) == 0) begin
        env.csr_access(h, esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, esk_env::file_priv(f),
                       esk_env::file_vgein(f), ireg_sel(rand_id(), 1'b1), {$urandom(), $urandom()},
                       rsp);
      end else begin
        env.csr_access(h, esk_pkg::CsrOpRead, esk_pkg::CsrRegIreg, esk_env::file_priv(f),
                       esk_env::file_vgein(f), ireg_sel(rand_id(), 1'b1), '0, rsp);
      end
      load_csrs++;
    end
  endtask

  // One access with a watchdog: a mismatch when it has not answered within LoadWatchdog fabric
  // cycles (the access still completes; the test's own watchdog ends a hang).
  task timed_access(int unsigned h, esk_csr_item it, string what);
    bit done;
    done = 1'b0;
    fork
      begin
        env.csr[h].access(it);
        done = 1'b1;
      end
      begin
        env.wait_fabric(LoadWatchdog);
        if (!done) begin
          env.sb.mismatch($sformatf(
                          "isolation: hart %0d %s not answered within %0d fabric cycles under load",
                          h,
                          what,
                          LoadWatchdog
                          ));
        end
      end
    join_any
    wait (done);
    env.sb.checks[ChkCsr]++;
  endtask

  task one_claim(int unsigned h, int unsigned f);
    int unsigned     i1;
    int unsigned     i2;
    esk_csr_item     clm;
    esk_csr_item     rd;
    longint unsigned claim_ps;
    longint unsigned next_ps;
    int unsigned     got;
    i1 = 1 + rnd(cfg.NumIds / 2 - 1);
    i2 = i1 + 1 + rnd(cfg.NumIds - i1 - 1);
    env.imsic_msi(h, f, 32'(i1));
    env.imsic_msi(h, f, 32'(i2));
    env.wait_fabric(20);
    clm = new(
        esk_pkg::CsrOpWrite,
        esk_pkg::CsrRegTopei,
        esk_env::file_priv(
            f
        ),
        esk_env::file_vgein(
            f
        ),
        '0,
        '0
    );
    rd = new(
        esk_pkg::CsrOpRead,
        esk_pkg::CsrRegTopei,
        esk_env::file_priv(
            f
        ),
        esk_env::file_vgein(
            f
        ),
        '0,
        '0
    );
    timed_access(h, clm, "claim");
    timed_access(h, rd, "topei read after a claim");
    got = 32'(rd.rsp.rdata[26:16]);
    if (got != i2) begin
      env.sb.mismatch($sformatf(
                      {
                        "isolation: hart %0d file %0d: topei after the ",
                        "claim of %0d is %0d, expected %0d"
                      },
                      h,
                      f,
                      i1,
                      got,
                      i2
                      ));
    end
    claim_ps = clm.rsp_time - clm.req_time;
    next_ps  = rd.rsp_time - clm.rsp_time;
    if (claim_ps > worst_claim_ps) worst_claim_ps = claim_ps;
    if (next_ps > worst_next_ps) worst_next_ps = next_ps;
    n_claims++;
    if (enforce && claim_ps > 8 * env.hart_ps) begin
      env.sb.mismatch($sformatf(
                      {
                        "isolation: hart %0d file %0d: claim answered after %0d ",
                        "ps (%0d hart cycles of %0d ps), target 8"
                      },
                      h,
                      f,
                      claim_ps,
                      (claim_ps + env.hart_ps - 1) / env.hart_ps,
                      env.hart_ps
                      ));
    end
    if (enforce && next_ps > 8 * env.hart_ps + 12 * env.fabric_ps) begin
      env.sb.mismatch($sformatf(
                      {
                        "isolation: hart %0d file %0d: next top answered %0d ps ",
                        "after the claim, bound 8 H + 12 F = %0d ps"
                      },
                      h,
                      f,
                      next_ps,
                      8 * env.hart_ps + 12 * env.fabric_ps
                      ));
    end
    env.claim_all(h, f, cfg.NumIds + 1);
  endtask

  virtual task body();
    int unsigned       harts[2];
    int unsigned       files[3];
    esk_pkg::csr_rsp_t rsp;
    harts[0]                 = 0;
    harts[1]                 = cfg.NumHarts - 1;
    files[0]                 = esk_pkg::FileM;
    files[1]                 = esk_pkg::FileS;
    files[2]                 = esk_pkg::FileS + 1;
    worst_claim_ps           = 0;
    worst_next_ps            = 0;
    n_claims                 = 0;
    load_msis                = 0;
    load_csrs                = 0;
    env.imsic.drv.gap_pct    = 0;
    env.imsic.drv.bready_pct = 100;
    foreach (env.csr[h]) begin
      env.csr[h].drv.think_max     = 0;
      env.csr[h].drv.rsp_ready_pct = 100;
    end
    foreach (harts[i]) begin
      foreach (files[j]) begin
        env.ireg_write(harts[i], files[j], 12'h070, 64'd1);
        enable_all_ids(harts[i], files[j]);
        if (files[j] > esk_pkg::FileS) begin
          env.csr_access(harts[i], esk_pkg::CsrOpSet, esk_pkg::CsrRegHgeie, esk_pkg::PrivM, 0, '0,
                         64'd1 << (files[j] - esk_pkg::FileS), rsp);
        end
      end
    end
    env.wait_quiet();
    foreach (harts[i]) begin
      claim_hart = harts[i];
      // The load went to this hart's files while the other hart claimed (MSIs and eie writes):
      // enable every identity again, then claim the files empty.
      foreach (files[j]) begin
        enable_all_ids(harts[i], files[j]);
        env.claim_all(harts[i], files[j], cfg.NumIds + 1);
      end
      load_on = 1'b1;
      fork
        msi_load();
      join_none
      for (int unsigned h = 0; h < cfg.NumHarts; h++) begin
        if (h != claim_hart) begin
          fork
            automatic int unsigned hh = h;
            csr_load(hh);
          join_none
        end
      end
      env.wait_fabric(50);
      foreach (files[j]) repeat (NumClaims) one_claim(harts[i], files[j]);
      load_on = 1'b0;
      env.wait_quiet();
      foreach (files[j]) env.claim_all(harts[i], files[j], cfg.NumIds + 1);
    end
    $display("PERF claim_response_loaded %0d H target 8 (%0d claims, hart %0d ps)",
             (worst_claim_ps + env.hart_ps - 1) / env.hart_ps, n_claims, env.hart_ps);
    $display("%s",
             $sformatf(
                 {"PERF next_top_at_port_loaded %0d F bound %0d (8 H + 12 F from ",
                  "the claim's answer to the next topei answer)"},
                   (worst_next_ps + env.fabric_ps - 1) / env.fabric_ps,
                   (8 * env.hart_ps + 12 * env.fabric_ps + env.fabric_ps - 1) / env.fabric_ps));
    $display("TEST isolation: load %0d MSIs, %0d CSR accesses", load_msis, load_csrs);
  endtask

endclass
