// esk_test_claim_race: a claim in the same cycle as an MSI that re-sets the claimed identity
// (architecture specification, section "Hart CSR channel and claims", atomicity of a claim).
//
// For each offset -3..+3 (set-port handshake of the MSI minus the CSR row port handshake of the
// claim's Clear, both of the same hart, file and row, measured on the design's handshakes by
// esk_race_monitor): the identity is made pending by an MSI (checked as usual); then a claim
// (topei write) and a second MSI of the same identity are launched d fabric cycles apart. The
// launch distance d adapts until the measured offset is the wanted one (at most MaxTries
// attempts per offset; an offset never reached fails the test). Each attempt runs with the
// scoreboard holding the hart's CSR port, the aperture and the hart's lines; the test then
// applies the two accesses to the reference model in the order in which the file bank wrote
// them back (the row events of the set and of the Clear): set first, the claim consumes both;
// Clear first, the set makes the identity pending again. The claim's response and the MSI's B
// are compared with the model's; then topei is read and the file claimed empty through the
// scoreboard, which checks the identity left pending (at most once, no update lost) and the
// lines against the model.
// Files: the machine, supervisor and first guest file of hart 0 and of the last hart, in turn.
class esk_test_claim_race extends esk_test_base;

  localparam int MaxTries = 24;
  localparam int Span = esk_race_monitor::Window;

  int unsigned reached  [2*Span+1];
  int unsigned attempts;

  function new(esk_env env_in);
    super.new(env_in, "claim_race");
    claim(ChkAxiB);
    claim(ChkCsr);
    claim(ChkLine);
    watchdog_cycles = 2000000;
  endfunction

  // One attempt; returns the measured offset (or a value outside -Span..Span, Span + 100 when a
  // handshake was not seen).
  task attempt(int unsigned hart, int unsigned file, int unsigned id, int d, output int offset);
    esk_axi_item               msi;
    esk_csr_item               clm;
    longint unsigned           t0;
    int                        set_row_cycle;
    int                        clr_row_cycle;
    int                        set_cycle;
    int                        clr_cycle;
    int unsigned               row;
    int unsigned               got;
    logic               [ 1:0] b_exp;
    esk_pkg::csr_rsp_t         rsp_exp;
    esk_pkg::axi_addr_t        a;
    logic               [63:0] dq            [$];
    logic               [ 7:0] sq            [$];
    // The identity pending first, through the scoreboard.
    env.imsic_msi(hart, file, id);
    env.check_lines();
    env.wait_quiet(16);
    row                     = id / 64;
    // Held window
    env.sb.hold_imsic       = 1'b1;
    env.sb.hold_csr[hart]   = 1'b1;
    env.sb.hold_lines[hart] = 1'b1;
    env.race.rows.delete();
    a = env.file_addr(hart, file);
    dq.push_back({32'd0, 32'(id)});
    sq.push_back(8'h0F);
    msi = esk_axi_item::new_write1(env.rand_id(), a, 3'd2, {32'd0, 32'(id)}, 8'h0F);
    clm = new(
        esk_pkg::CsrOpWrite,
        esk_pkg::CsrRegTopei,
        esk_env::file_priv(
            file
        ),
        esk_env::file_vgein(
            file
        ),
        '0,
        '0
    );
    t0 = env.race.cycle;
    fork
      begin
        if (d > 0) env.wait_fabric(d);
        env.csr[hart].access(clm);
      end
      begin
        if (d < 0) env.wait_fabric(-d);
        env.imsic.drv.run_item(msi);
      end
    join
    env.wait_fabric(24);
    // Measured handshakes after t0
    set_cycle = -1;
    clr_cycle = -1;
    foreach (env.race.sets[k]) begin
      if (env.race.sets[k].cycle > t0 && env.race.sets[k].hart == hart &&
          env.race.sets[k].file == file && env.race.sets[k].id == id) begin
        set_cycle = int'(env.race.sets[k].cycle);
      end
    end
    foreach (env.race.clears[k]) begin
      if (env.race.clears[k].cycle > t0 && env.race.clears[k].hart == hart &&
          env.race.clears[k].file == file) begin
        clr_cycle = int'(env.race.clears[k].cycle);
      end
    end
    // Write-back order of the bank
    set_row_cycle = -1;
    clr_row_cycle = -1;
    foreach (env.race.rows[k]) begin
      if (env.race.rows[k].hart == hart && env.race.rows[k].file == file &&
          env.race.rows[k].row == row && !env.race.rows[k].rescan) begin
        if (env.race.rows[k].csr && clr_row_cycle < 0) clr_row_cycle = int'(env.race.rows[k].cycle);
        if (!env.race.rows[k].csr && set_row_cycle < 0) begin
          set_row_cycle = int'(env.race.rows[k].cycle);
        end
      end
    end
    if (set_cycle < 0 || clr_cycle < 0 || set_row_cycle < 0 || clr_row_cycle < 0) begin
      env.sb.mismatch($sformatf(
                      {
                        "claim race hart %0d file %0d id %0d: handshakes not seen (set %0d, ",
                        "Clear %0d, set write-back %0d, Clear write-back %0d)"
                      },
                      hart,
                      file,
                      id,
                      set_cycle,
                      clr_cycle,
                      set_row_cycle,
                      clr_row_cycle
                      ));
      offset = Span + 100;
    end else begin
      offset = set_cycle - clr_cycle;
    end
    // The model in the bank's order
    if (set_row_cycle >= 0 && set_row_cycle < clr_row_cycle) begin
      b_exp   = env.sb.model.imsic_write(a, dq, sq, esk_pkg::AxiBurstIncr, 0, 2);
      rsp_exp = env.sb.model.csr_access(hart, clm.req);
    end else begin
      rsp_exp = env.sb.model.csr_access(hart, clm.req);
      b_exp   = env.sb.model.imsic_write(a, dq, sq, esk_pkg::AxiBurstIncr, 0, 2);
    end
    if (clm.rsp != rsp_exp) begin
      env.sb.mismatch($sformatf(
                      {
                        "claim race hart %0d file %0d offset %0d: claim rdata 0x%0h error %0d, ",
                        "expected 0x%0h error %0d"
                      },
                      hart,
                      file,
                      offset,
                      clm.rsp.rdata,
                      clm.rsp.error,
                      rsp_exp.rdata,
                      rsp_exp.error
                      ));
    end
    if (msi.bresp != b_exp) begin
      env.sb.mismatch($sformatf(
                      "claim race hart %0d file %0d offset %0d: MSI B %0d, expected %0d",
                      hart,
                      file,
                      offset,
                      msi.bresp,
                      b_exp
                      ));
    end
    env.sb.checks[ChkCsr]++;
    env.sb.checks[ChkAxiB]++;
    env.sb.hold_imsic     = 1'b0;
    env.sb.hold_csr[hart] = 1'b0;
    env.sb.release_lines(hart, env.sb.csr_bound());
    // The state left behind, through the scoreboard
    env.check_lines();
    env.topei(hart, file, 1'b0, got);
    env.claim_all(hart, file);
    env.check_lines();
    attempts++;
  endtask

  virtual task body();
    int unsigned       harts   [2];
    int unsigned       files   [3];
    int                d;
    int                off;
    int unsigned       id;
    int unsigned       n;
    esk_pkg::csr_rsp_t rsp;
    string             missing;
    harts[0] = 0;
    harts[1] = cfg.NumHarts - 1;
    files[0] = esk_pkg::FileM;
    files[1] = esk_pkg::FileS;
    files[2] = esk_pkg::FileS + 1;
    foreach (reached[k]) reached[k] = 0;
    attempts                 = 0;
    // Deterministic launch: no idle cycles on the aperture, no think time on the CSR port.
    env.imsic.drv.gap_pct    = 0;
    env.imsic.drv.bready_pct = 100;
    foreach (env.csr[h]) begin
      env.csr[h].drv.think_max     = 0;
      env.csr[h].drv.rsp_ready_pct = 100;
    end
    foreach (harts[i]) begin
      foreach (files[j]) begin
        id = rand_id();
        open_file(harts[i], files[j], id);
        enable_all_ids(harts[i], files[j]);
        if (files[j] > esk_pkg::FileS) begin
          env.csr_access(harts[i], esk_pkg::CsrOpSet, esk_pkg::CsrRegHgeie, esk_pkg::PrivM, 0, '0,
                         64'd1 << (files[j] - esk_pkg::FileS), rsp);
        end
      end
    end
    n = 0;
    for (int target = -Span; target <= Span; target++) begin
      // Start from a launch distance that reached a neighbouring offset, else 0.
      d = 0;
      for (int tries = 0; tries < MaxTries; tries++) begin
        id = rand_id();
        n++;
        attempt(harts[n%2], files[n%3], id, d, off);
        if (off >= -Span && off <= Span) reached[off+Span]++;
        if (off == target) break;
        if (off > Span + 50) d += rnd(6) - 3;  // not measured: move at random
        else if (off > target) d += 1 + rnd(1) * (off - target - 1);
        else d -= 1 + rnd(1) * (target - off - 1);
        if (d > 60) d = 60;
        if (d < -60) d = -60;
      end
    end
    missing = "";
    foreach (reached[k]) if (reached[k] == 0) missing = {missing, $sformatf(" %0d", k - Span)};
    $display("TEST claim_race: %0d attempts; offsets reached:%s", attempts, offsets_str());
    if (missing != "") begin
      env.sb.mismatch($sformatf(
                      "claim race: offsets never reached in %0d tries each:%s", MaxTries, missing));
    end
  endtask

  function string offsets_str();
    string s;
    s = "";
    foreach (reached[k]) s = {s, $sformatf(" %0d:%0d", k - Span, reached[k])};
    return s;
  endfunction

endclass
