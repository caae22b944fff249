// esk_test_claim_race: a claim racing an MSI that re-sets the claimed identity, under load
// (register specification, section "topei": a claim reads and clears in one atomic step).
//
// Load, through the scoreboard: one aperture write per cycle to other harts' files in the same
// file-bank bank as the raced row; up to six other harts' back-to-back CSR accesses (eie reads
// and writes) to their files of that bank (at bring-up the other race hart, reads only).
// Each attempt on file f of race hart h: identity i made pending (checked as usual), then a
// claim of f and a second MSI of i launched d fabric cycles apart: d swept from before the
// claim request to after its answer (4 sweeps per file at bring-up, 1 at tensor-array, where
// every cycle of the loaded block simulates many times slower), then 64 attempts (16 at
// tensor-array) steered to an MSI accepted 0..2 fabric cycles after the hart took the answer,
// then 8 attempts (4) whose claim is launched 0..2 fabric cycles after the MSI's B (the edge of
// the early class, which the sweep's earliest launch no longer reaches when the B takes longer
// than its lead under load); +sweeps=<n>, +focus=<n> and +early_focus=<n> set the three
// counts. The claim and the B are checked at the ports; the model takes the claim at
// its response handshake.
// Port-level oracle:
//   * late:    the MSI was accepted (AW and W) after the hart took the claim answer: i must
//              stay pending (the set must not be erased);
//   * early:   the MSI's B came before the claim request's handshake: the claim consumed it,
//              i must not be pending (no doubled delivery);
//   * between: either; the model takes the outcome read at the port.
// eip is read at the port after the B and the answer; then the file is claimed empty through
// the scoreboard. Files: M, S, first and last guest of hart 0 and the last hart; at
// tensor-array in one run the kinds are shared between the two (hart 0: M and the first guest;
// the last hart: S and the last guest), or all of them with +all_files. With +shards=<n> each
// (race hart, file) pair runs in shard (pair index) % n, every pair with the bring-up counts:
// the tensor-array entries of dv/tests.list run the whole bring-up density so, one pair a
// shard. Every class must be reached (in each shard).
class esk_test_claim_race extends esk_test_base;

  localparam int unsigned MaxCsrLoadHarts = 6;
  int unsigned sweeps;  // sweeps of the launch distance per file
  int unsigned focus;  // attempts per file just after the answer
  int unsigned early_focus;  // attempts per file with the claim just after the B
  bit          all_files;  // every race file on both race harts

  int unsigned n_early;
  int unsigned n_between;
  int unsigned n_late;
  int unsigned n_erased;  // late sets erased
  int unsigned n_doubled;  // early sets left pending
  int unsigned n_between_pending;
  int unsigned load_bank;  // the bank the load is aimed at
  int unsigned race_hart;  // the load leaves this hart alone
  bit          load_on;
  int unsigned load_msis;
  int unsigned load_csrs;
  int          d_min;
  int          d_max;

  function new(esk_env env_in);
    super.new(env_in, "claim_race");
    claim(ChkAxiB);
    claim(ChkCsr);
    claim(ChkLine);
    watchdog_cycles = 3000000;
    // Shorter at tensor-array in one run, where every cycle of the loaded block simulates
    // slower; every launch distance is still swept on every file. Split over shards (+shards),
    // each race file of each race hart in one shard, the sweep has the bring-up density.
    sweeps          = (cfg.NumHarts > 2 && shards == 1) ? 1 : 4;
    focus           = (cfg.NumHarts > 2 && shards == 1) ? 16 : 64;
    early_focus     = (cfg.NumHarts > 2 && shards == 1) ? 4 : 8;
    void'($value$plusargs("sweeps=%d", sweeps));
    void'($value$plusargs("focus=%d", focus));
    void'($value$plusargs("early_focus=%d", early_focus));
    if (sweeps == 0) sweeps = 1;
    all_files = (cfg.NumHarts <= 2) || shards > 1 || $test$plusargs("all_files");
  endfunction

  // Whether race hart i (0: hart 0, 1: the last hart) races file f.
  function bit races(int unsigned i, int unsigned f);
    if (all_files) return 1'b1;
    if (i == 0) return f == esk_pkg::FileM || f == esk_pkg::FileS + 1;
    return f == esk_pkg::FileS || f == esk_pkg::FileS + cfg.NumGuests;
  endfunction

  // A file and identity of another hart than race_hart in load_bank (none found: any).
  task pick_load_target(output int unsigned h, output int unsigned f, output int unsigned id);
    for (int unsigned tries = 0; tries < 64; tries++) begin
      do h = rnd(cfg.NumHarts - 1); while (h == race_hart);
      f  = rnd(files_per_hart() - 1);
      id = rand_id();
      if (bank_of(h, f, id) == load_bank) return;
    end
  endtask

  // One MSI per cycle at the aperture while load_on: the driver's queue is kept two deep so
  // that a race MSI queued behind it waits at most two cycles.
  task msi_load();
    int unsigned h;
    int unsigned f;
    int unsigned id;
    esk_axi_item it;
    while (load_on) begin
      if (env.imsic.drv.aw_q.size() < 2) begin
        pick_load_target(h, f, id);
        it = esk_axi_item::new_write1(env.rand_id(), env.file_addr(h, f), 3'd2, {32'd0, 32'(id)},
                                      8'h0F);
        env.axi_send(PortImsic, it);
        load_msis++;
      end
      env.wait_fabric(1);
    end
  endtask

  // Back-to-back CSR accesses of hart h to its files in load_bank: eie reads and writes (the
  // files' eidelivery stays 0, so no line moves; eie is never touched by MSIs, so the model
  // and the block agree whatever the order of these accesses and the load MSIs).
  task csr_load(int unsigned h);
    esk_pkg::csr_rsp_t rsp;
    int unsigned       f;
    int unsigned       id;
    while (load_on) begin
      if (h == race_hart) begin
        env.wait_fabric(1);
        continue;
      end
      f  = rnd(files_per_hart() - 1);
      id = rand_id();
      for (int unsigned tries = 0; tries < 16 && bank_of(h, f, id) != load_bank; tries++) begin
        f  = rnd(files_per_hart() - 1);
        id = rand_id();
      end
      // The race harts' own files stay fully enabled: they take reads only.
      if (!is_race_hart(h) && rnd(3) == 0) begin
        env.csr_access(h, esk_pkg::CsrOpWrite, esk_pkg::CsrRegIreg, esk_env::file_priv(f),
                       esk_env::file_vgein(f), ireg_sel(id, 1'b1), {$urandom(), $urandom()}, rsp);
      end else begin
        env.csr_access(h, esk_pkg::CsrOpRead, esk_pkg::CsrRegIreg, esk_env::file_priv(f),
                       esk_env::file_vgein(f), ireg_sel(id, 1'b1), '0, rsp);
      end
      load_csrs++;
    end
  endtask

  function bit is_race_hart(int unsigned h);
    return h == 0 || h == cfg.NumHarts - 1;
  endfunction

  // One attempt: claim of file f of hart h and an MSI of identity id launched d fabric cycles
  // after the claim (d < 0: before it); with after_b, the claim is launched d fabric cycles
  // after the MSI's B instead (d >= 0).
  task attempt(int unsigned h, int unsigned f, int unsigned id, int d, output int after_f,
               input bit after_b = 1'b0);
    esk_axi_item                        msi;
    esk_csr_item                        clm;
    esk_pkg::csr_rsp_t                  rsp_exp;
    bit                                 pending;
    bit                                 model_pending;
    esk_model_pkg::esk_imsic_file_model fm;
    longint unsigned                    accepted;
    string                              what;
    load_bank            = bank_of(h, f, id);
    env.sb.hold_lines[h] = 1'b1;
    // The identity pending first, through the scoreboard (B means committed).
    env.imsic_msi(h, f, 32'(id));
    env.wait_fabric(4);
    msi =
        esk_axi_item::new_write1(env.rand_id(), env.file_addr(h, f), 3'd2, {32'd0, 32'(id)}, 8'h0F);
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
    env.sb.hold_csr[h] = 1'b1;
    fork
      begin
        if (after_b) begin
          while (!msi.done) @(posedge env.imsic_vif.clk_i);
          if (d > 0) env.wait_fabric(d);
        end else if (d < 0) begin
          env.wait_fabric(-d);
        end
        env.csr[h].access(clm);
        // The claim takes effect for the model when the hart takes its answer.
        rsp_exp = env.sb.model.csr_access(h, clm.req);
      end
      begin
        if (d > 0 && !after_b) env.wait_fabric(d);
        env.axi(PortImsic, msi);
      end
    join
    env.sb.hold_csr[h] = 1'b0;
    if (clm.rsp != rsp_exp) begin
      env.sb.mismatch($sformatf(
                      "claim race hart %0d file %0d id %0d d %0d: claim rdata 0x%0h %s",
                      h,
                      f,
                      id,
                      d,
                      clm.rsp.rdata,
                      $sformatf(
                          "error %0d, expected 0x%0h error %0d",
                          clm.rsp.error,
                          rsp_exp.rdata,
                          rsp_exp.error
                      )
                      ));
    end
    env.sb.checks[ChkCsr]++;
    // The block's outcome at the port.
    eip_bit_unchecked(h, f, id, pending);
    fm = env.sb.model.file_of(h, f);
    model_pending = fm.eip[id];
    accepted = msi.accept_time();
    // Fabric cycles from the hart's taking the answer to the MSI's acceptance.
    after_f = (int'(accepted) - int'(clm.rsp_time)) / int'(env.fabric_ps);
    what = $sformatf(
        {
          "claim race hart %0d file %0d id %0d d %0d: MSI accepted at %0d ps, B ",
          "at %0d ps, claim request at %0d ps, answer at %0d ps"
        },
        h,
        f,
        id,
        d,
        accepted,
        msi.resp_time,
        clm.req_time,
        clm.rsp_time
    );
    if (accepted > clm.rsp_time) begin
      n_late++;
      if (!pending) begin
        n_erased++;
        env.sb.mismatch({what, ": the set came after the answer and was erased"});
      end
    end else if (msi.resp_time < clm.req_time) begin
      n_early++;
      if (pending) begin
        n_doubled++;
        env.sb.mismatch({what, ": the set came before the claim and is still pending"});
      end
    end else begin
      n_between++;
      if (pending) n_between_pending++;
    end
    // The model follows the outcome read at the port (in the window either is legal; after a
    // mismatch this keeps the later checks meaningful).
    if (pending != model_pending) model_put_eip(h, f, id, pending);
    // Clean up through the scoreboard: the identity is claimed if pending.
    env.sb.release_lines(h, env.sb.csr_bound());
    env.claim_all(h, f);
  endtask

  virtual task body();
    int unsigned       harts     [2];
    int unsigned       files     [$];
    int unsigned       csr_harts;
    esk_pkg::csr_rsp_t rsp;
    int                claim_f;
    int                after;
    int                d;
    harts[0] = 0;
    harts[1] = cfg.NumHarts - 1;
    files.push_back(esk_pkg::FileM);
    files.push_back(esk_pkg::FileS);
    files.push_back(esk_pkg::FileS + 1);
    if (cfg.NumGuests > 1) files.push_back(esk_pkg::FileS + cfg.NumGuests);
    n_early                  = 0;
    n_between                = 0;
    n_late                   = 0;
    n_erased                 = 0;
    n_doubled                = 0;
    n_between_pending        = 0;
    load_msis                = 0;
    load_csrs                = 0;
    // The claim answer takes up to about 8 hart cycles and an MSI's B about 10 fabric cycles
    // under this load: sweep the MSI's launch from 14 fabric cycles before the claim's to 4
    // fabric cycles after the latest answer.
    claim_f                  = int'((8 * env.hart_ps + env.fabric_ps - 1) / env.fabric_ps);
    d_min                    = -14;
    d_max                    = claim_f + 4;
    env.imsic.drv.gap_pct    = 0;
    env.imsic.drv.bready_pct = 100;
    foreach (env.csr[h]) begin
      env.csr[h].drv.think_max     = 0;
      env.csr[h].drv.rsp_ready_pct = 100;
    end
    foreach (harts[i]) begin
      foreach (files[j]) begin
        env.ireg_write(harts[i], files[j], esk_pkg::IselEidelivery, 64'd1);
        enable_all_ids(harts[i], files[j]);
        if (files[j] > esk_pkg::FileS) begin
          env.csr_access(harts[i], esk_pkg::CsrOpSet, esk_pkg::CsrRegHgeie, esk_pkg::PrivM, 0, '0,
                         64'd1 << (files[j] - esk_pkg::FileS), rsp);
        end
      end
    end
    env.wait_quiet();
    load_on   = 1'b1;
    race_hart = harts[0];
    load_bank = 0;
    fork
      msi_load();
    join_none
    csr_harts = 0;
    for (int unsigned h = 0; h < cfg.NumHarts && csr_harts < MaxCsrLoadHarts; h++) begin
      // Every hart but the one racing loads the CSR row port; at bring-up that is the other
      // race hart, with reads only.
      if (!is_race_hart(h) || cfg.NumHarts <= 2) begin
        csr_harts++;
        fork
          automatic int unsigned hh = h;
          csr_load(hh);
        join_none
      end
    end
    foreach (harts[i]) begin
      race_hart = harts[i];
      // The load MSIs went to the other harts' files while the previous race hart raced: this
      // hart's race files are claimed empty first (no load MSI reaches them now).
      foreach (files[j]) env.claim_all(harts[i], files[j], cfg.NumIds + 1);
      foreach (files[j]) begin
        if (!races(i, files[j]) || !in_shard(i * files.size() + j)) continue;
        repeat (sweeps) begin
          for (d = d_min; d <= d_max; d++) attempt(harts[i], files[j], rand_id(), d, after);
        end
        // Then the launch distance follows the MSI's acceptance to 0..2 fabric cycles after the
        // answer, where a late Clear would erase it.
        d = 0;
        repeat (focus) begin
          attempt(harts[i], files[j], rand_id(), d, after);
          if (after < 0) d++;
          else if (after > 2) d--;
          else d += rnd(2) - 1;
          if (d < d_min) d = d_min;
          if (d > d_max) d = d_max;
        end
        // Last, the claim launched just after the MSI's B: the set committed before the claim's
        // request, so the claim must consume it.
        repeat (early_focus) attempt(harts[i], files[j], rand_id(), int'(rnd(2)), after, 1'b1);
        $display("[%0t ps] claim_race hart %0d file %0d done: early %0d, between %0d, late %0d",
                 $time, harts[i], files[j], n_early, n_between, n_late);
      end
    end
    load_on = 1'b0;
    env.wait_quiet();
    $display("%s", $sformatf({"TEST claim_race: %0d attempts (d %0d..%0d fabric ",
                              "cycles), load %0d MSIs and %0d CSR accesses"},
                               n_early + n_between + n_late, d_min, d_max, load_msis, load_csrs));
    $display("%s", $sformatf({"TEST claim_race: early %0d (left pending %0d), between %0d ",
                              "(left pending %0d), late %0d (erased %0d)"}, n_early, n_doubled,
                               n_between, n_between_pending, n_late, n_erased));
    if (n_early == 0 || n_between == 0 || n_late == 0) begin
      env.sb.mismatch($sformatf(
                      "claim race: a class was never reached (early %0d, between %0d, late %0d)",
                      n_early,
                      n_between,
                      n_late
                      ));
    end
  endtask

endclass
