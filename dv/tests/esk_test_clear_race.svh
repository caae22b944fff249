// esk_test_clear_race: clears of sources the MSI notifier still holds behind others (architecture
// specification, "APLIC-to-file message path": a change before the issue stage cancels the
// message, one issued is delivered and no further one is sent; MSI notifier unit page, "Scan"
// and "Commit point and cancel rules").
// Setup: root domain in MSI mode, msiaddrcfg LHXW 3 (HHXW GroupBits + 2 with group bits), so the
// block's harts name their machine files and larger hart indices external addresses; Detached
// sources 1..31, one in three aimed at a distinct identity of a machine file (the highest of them
// alone at the last hart's, the others at hart 0's), the rest external with distinct EIIDs (one
// AW each; the target always ready).
// Attempt: IE = 0, setip of every source, IE = 1 (the release), and d fabric cycles after the
// release's write handshake (d = 0 to the scoreboard's APLIC bound + 8, each d for every kind, at
// tensor-array for one kind in turn unless +all_kinds) one clear aimed at the last sources in
// scan order, internal and external in turn: clripnum; in_clrip of three; clrie of two or
// clrienum; domaincfg IE = 0; sourcecfg (delegation or Inactive).
// Oracle, the scoreboard's clear window: untouched sources sent exactly once; a cleared source at
// most once, an external one's AW at most ClearToAw cycles after the clear's B (else cancelled;
// a later AW fails), an internal one resolved from its eip bit at the hart port, and one whose
// file's line shows it (the last hart's) and that was sent must have raised that line at the hart
// port within the scoreboard's ClearToLine bound after the clear's B. Then restore
// (setie, IE = 1, sourcecfg), and setip, setie, sourcecfg, target, claims, lines against the
// model; a topei read once the last send's bound has passed (no second delivery).
// Coverage: the race monitor's count of clears that landed while a cleared source was eligible
// and not yet issued; the test fails when it is 0, or when no cleared source was sent or none was
// cancelled, or when no internal record was judged by the line. Summary line "TEST clear_race:
// sweep: ...".
class esk_test_clear_race extends esk_test_base;

  typedef enum int unsigned {
    KClripnum = 0,
    KInClrip  = 1,
    KClrie    = 2,
    KDomIe0   = 3,
    KSrcCfg   = 4
  } kind_e;
  localparam int unsigned NumKinds = 5;
  localparam int unsigned Lhxw = 3;

  int unsigned n_src;
  bit internal[];  // per source: aimed at a file of the block
  int unsigned hart_index[];  // per source: the target's hart index
  int unsigned eiid[];
  int unsigned int_harts[2];
  int unsigned attempts;
  int unsigned withdrawn_total;
  int unsigned withdrawn_kind[NumKinds];
  int unsigned sent_total;
  int unsigned cancelled_total;
  int unsigned turn;  // alternates the cleared sources and the kind variants

  function new(esk_env env_in);
    super.new(env_in, "clear_race");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkMsiOut);
    claim(ChkLine);
    watchdog_cycles = 8000000;
  endfunction

  // The root's msiaddrcfg: machine PPN at ImsicMBase, LHXW 3, HHXW for the group field.
  function int unsigned hhxw();
    return (cfg.GroupBits == 0) ? 0 : cfg.GroupBits + 2;
  endfunction

  task msiaddr_mixed();
    logic [31:0] h;
    h = {
      1'b0,
      2'b00,
      5'(cfg.GroupShift),
      1'b0,
      3'd0,
      1'b0,
      3'(hhxw()),
      4'(Lhxw),
      12'(cfg.ImsicMBase >> 44)
    };
    env.aplic_write(0, OffMmsiaddrcfg, 32'(cfg.ImsicMBase >> 12));
    env.aplic_write(0, OffMmsiaddrcfgh, h);
  endtask

  // Hart index of hart h under LHXW 3: group above, hart within the group below.
  function int unsigned own_index(int unsigned h);
    return ((h >> cfg.HartIdxBits) << Lhxw) | (h & ((1 << cfg.HartIdxBits) - 1));
  endfunction

  // An external hart index, k-th of a few: above the block's harts in the hart field (no group
  // field), or in a group beyond both regions of the aperture.
  function int unsigned ext_index(int unsigned k);
    if (cfg.GroupBits == 0) return (1 << cfg.HartIdxBits) + (k % ((1 << Lhxw) - cfg.NumHarts));
    return ((2 << cfg.GroupBits) + (k % 4)) << Lhxw | (k % (1 << Lhxw));
  endfunction

  task configure(int unsigned s);
    setup_source(0, s, esk_pkg::SmDetached, hart_index[s], 0, eiid[s]);
  endtask

  // The late sources: the highest-numbered ones, the last in the scan order.
  function void late_sources(int unsigned count, bit want_internal, output int unsigned q[$]);
    q.delete();
    // first one of the wanted target kind, then the others from the top down
    for (int unsigned s = n_src; s >= 1 && q.size() == 0; s--) begin
      if (internal[s] == want_internal) q.push_back(s);
    end
    for (int unsigned s = n_src; s >= 1 && q.size() < count; s--) begin
      if (s != q[0]) q.push_back(s);
    end
  endfunction

  // Source words (setip, in_clrip, setie, clrie) that hold sources 1..n_src.
  function int unsigned num_words();
    return (n_src + 1 + 31) / 32;
  endfunction

  function logic [31:0] word_mask(int unsigned w, int unsigned q[$]);
    logic [31:0] m;
    m = '0;
    foreach (q[k]) if (q[k] / 32 == w) m[q[k]%32] = 1'b1;
    return m;
  endfunction

  function logic [31:0] all_mask(int unsigned w);
    logic [31:0] m;
    m = '0;
    for (int unsigned s = 1; s <= n_src; s++) if (s / 32 == w) m[s%32] = 1'b1;
    return m;
  endfunction

  // The clear of an attempt: one 32-bit write item and the sources it is aimed at.
  function esk_axi_item clear_item(kind_e kind, output int unsigned q[$]);
    logic        [31:0] value;
    int unsigned        off;
    bit                 want_int;
    want_int = turn[0];
    q.delete();
    case (kind)
      KClripnum: begin
        late_sources(1, want_int, q);
        off   = OffClripnum;
        value = 32'(q[0]);
      end
      KInClrip: begin
        late_sources(3, want_int, q);
        off   = OffInClrip + 4 * (q[0] / 32);
        value = word_mask(q[0] / 32, q);
      end
      KClrie: begin
        if (turn[1]) begin
          late_sources(1, want_int, q);
          off   = OffClrienum;
          value = 32'(q[0]);
        end else begin
          late_sources(2, want_int, q);
          off   = OffClrie + 4 * (q[0] / 32);
          value = word_mask(q[0] / 32, q);
        end
      end
      KDomIe0: begin
        for (int unsigned s = 1; s <= n_src; s++) q.push_back(s);
        off   = OffDomaincfg;
        value = 32'h0000_0004;  // IE 0, DM 1
      end
      default: begin
        late_sources(1, want_int, q);
        off   = OffSourcecfg + 4 * (q[0] - 1);
        value = turn[1] ? 32'(esk_pkg::SmInactive) : (32'h400 | 32'(child_index(1)));
      end
    endcase
    return write_item(off, value);
  endfunction

  function esk_axi_item write_item(int unsigned off, logic [31:0] value);
    esk_pkg::axi_addr_t a;
    a = env.aplic_addr(0, off);
    return esk_axi_item::new_write1(
        env.rand_id(), a, 3'd2, a[2] ? {value, 32'd0} : {32'd0, value}, a[2] ? 8'hF0 : 8'h0F
    );
  endfunction

  // Waits until the scoreboard no longer remembers a message of the last release.
  task wait_window_closed();
    longint unsigned t_end;
    t_end = 0;
    foreach (env.sb.recent_due[s]) if (env.sb.recent_due[s] > t_end) t_end = env.sb.recent_due[s];
    while (longint'($time) <= t_end) env.wait_fabric(1);
  endtask

  // No second delivery: once no message of the last attempt can still be on its way (the
  // scoreboard's bound of the last send has passed), topei of both files, through the model,
  // which holds nothing there after the last claims.
  task recheck_files();
    int unsigned got;
    wait_window_closed();
    foreach (int_harts[k]) env.topei(int_harts[k], esk_pkg::FileM, 1'b0, got);
  endtask

  // Every model MSI matched (or resolved as cancelled) within limit fabric cycles.
  task wait_ext(string what, int unsigned limit);
    for (int unsigned n = 0; n < limit && env.sb.ext_msis_pending() != 0; n++) env.wait_fabric(1);
    if (env.sb.ext_msis_pending() != 0) begin
      env.sb.mismatch($sformatf(
                      "clear race %s: %0d model MSIs never reached the MSI port",
                      what,
                      env.sb.ext_msis_pending()
                      ));
    end
  endtask

  // One attempt: the release, the clear of the given kind d cycles after it, resolution,
  // restoration and the checks.
  task attempt(kind_e kind, int unsigned d, output int unsigned bound_cycles);
    esk_axi_item                          rel;
    esk_axi_item                          clr;
    int unsigned                          q      [ $];
    int unsigned                          open   [ $];
    int unsigned                          wd0    [];
    int unsigned                          open0;
    int unsigned                          sent0;
    int unsigned                          canc0;
    int unsigned                          landed;
    bit                                   p;
    logic                          [31:0] v;
    esk_model_pkg::esk_model_msg_t        msg;
    string                                what;
    what = $sformatf("kind %0d d %0d", kind, d);
    recheck_files();
    // Everything pending behind IE = 0
    domaincfg(0, 1'b0, 1'b1);
    for (int unsigned w = 0; w < num_words(); w++)
      env.aplic_write(0, OffSetip + 4 * w, all_mask(w));
    foreach (env.sb.hold_lines[h]) env.sb.hold_lines[h] = 1'b1;
    wd0 = new[n_src + 1];
    foreach (wd0[s]) wd0[s] = env.race.withdrawn[s];
    open0 = env.sb.maybe_opened;
    sent0 = env.sb.maybe_sent;
    canc0 = env.sb.maybe_cancelled;
    rel   = write_item(OffDomaincfg, 32'h0000_0104);  // IE 1, DM 1
    clr   = clear_item(kind, q);
    fork
      env.aplic.drv.run_item(rel);
      begin
        while (rel.accept_time() == 0) env.wait_fabric(1);
        bound_cycles = int'(env.sb.aplic_bound() / env.fabric_ps);
        env.wait_fabric(d);
        env.aplic.drv.run_item(clr);
      end
    join
    if (rel.bresp != esk_pkg::AxiRespOkay || clr.bresp != esk_pkg::AxiRespOkay) begin
      env.sb.mismatch($sformatf(
                      "clear race %s: B %0d and %0d, expected OKAY", what, rel.bresp, clr.bresp));
    end
    // The traffic: every message out by the bound after the clear, external ones resolved
    env.wait_fabric(int'(env.sb.aplic_bound() / env.fabric_ps) + 1);
    wait_ext(what, 4000);
    // Internal cleared sources: the identity's pending bit at the hart port
    env.sb.maybe_internal(open);
    foreach (open[k]) begin
      void'(env.sb.maybe_msg(open[k], msg));
      eip_bit_unchecked(msg.hart, msg.file, msg.id, p);
      env.sb.maybe_resolve(open[k], p);
    end
    foreach (env.sb.hold_lines[h]) env.sb.release_lines(h, env.sb.aplic_bound());
    // Coverage of the window
    landed = 0;
    foreach (q[k]) if (env.race.withdrawn[q[k]] != wd0[q[k]]) landed++;
    withdrawn_total += landed;
    withdrawn_kind[kind] += landed;
    sent_total += env.sb.maybe_sent - sent0;
    cancelled_total += env.sb.maybe_cancelled - canc0;
    if (env.sb.trace || landed != 0 || env.sb.maybe_opened != open0) begin
      $display("TEST clear_race: %s: %0d cleared, %0d withdrawn while eligible, sent %0d, %s %0d",
               what, q.size(), landed, env.sb.maybe_sent - sent0, "cancelled",
               env.sb.maybe_cancelled - canc0);
    end
    // Restore; a cancelled source that stayed pending is sent now
    case (kind)
      KClrie:  foreach (q[k]) env.aplic_write(0, OffSetienum, 32'(q[k]));
      KDomIe0: domaincfg(0, 1'b1, 1'b1);
      KSrcCfg: configure(q[0]);
      default: ;
    endcase
    env.wait_quiet(16);
    wait_ext(what, 1000);
    env.check_lines();
    // The state left behind, through the model
    for (int unsigned w = 0; w < num_words(); w++) begin
      env.aplic_read(0, OffSetip + 4 * w, v);
      env.aplic_read(0, OffSetie + 4 * w, v);
    end
    if (kind == KSrcCfg) begin
      env.aplic_read(0, OffSourcecfg + 4 * (q[0] - 1), v);
      env.aplic_read(0, OffTarget + 4 * (q[0] - 1), v);
    end
    foreach (int_harts[k]) env.claim_all(int_harts[k], esk_pkg::FileM, n_src + 2);
    env.check_lines();
    attempts++;
    turn++;
  endtask

  virtual task body();
    int unsigned                   n_int;
    int unsigned                   bound_cycles;
    int unsigned                   last;
    int unsigned                   first_kind;
    bit                            all_kinds;
    string                         how;
    esk_model_pkg::esk_model_msg_t m;
    all_kinds       = cfg.NumSources <= 64 || $test$plusargs("all_kinds");
    n_src           = 31;  // sources 1..31: one 32-bit source word, one summary word
    internal        = new[n_src + 1];
    hart_index      = new[n_src + 1];
    eiid            = new[n_src + 1];
    int_harts       = '{0, cfg.NumHarts - 1};
    attempts        = 0;
    turn            = rnd(3);
    withdrawn_total = 0;
    sent_total      = 0;
    cancelled_total = 0;
    foreach (withdrawn_kind[k]) withdrawn_kind[k] = 0;
    env.aplic.drv.gap_pct    = 0;
    env.aplic.drv.bready_pct = 100;
    env.msi.drv.awready_pct  = 100;
    env.msi.drv.wready_pct   = 100;
    env.sb.clear_window      = 1'b1;

    // Targets: every third source internal, so that the late sources hold both kinds; the
    // highest internal source alone aimed at the last hart's file, so that the file's line at
    // the hart port shows its message (the scoreboard's line rule of internal records)
    n_int                    = 0;
    for (int unsigned s = 1; s <= n_src; s++) begin
      internal[s] = (s % 3 == 0);
      if (internal[s]) begin
        hart_index[s] = own_index(int_harts[(s+3>n_src)?1 : 0]);
        eiid[s]       = s;
        n_int++;
      end else begin
        hart_index[s] = ext_index(s);
        eiid[s]       = 100 + s;
      end
    end
    $display("TEST clear_race: %0d sources, %0d internal (harts %0d and %0d), the rest external",
             n_src, n_int, int_harts[0], int_harts[1]);
    env.msiaddr_own();
    msiaddr_mixed();
    foreach (int_harts[k]) begin
      env.ireg_write(int_harts[k], esk_pkg::FileM, esk_pkg::IselEidelivery, 64'd1);
      enable_all_ids(int_harts[k], esk_pkg::FileM);
    end
    domaincfg(0, 1'b0, 1'b1);
    for (int unsigned s = 1; s <= n_src; s++) configure(s);
    // The targets as the model routes them must be what the test meant
    for (int unsigned s = 1; s <= n_src; s++) begin
      if (!env.sb.model.aplic.route_msi(
              0, 14'(hart_index[s]), 6'd0, 11'(eiid[s]), m
          ) || m.internal != internal[s]) begin
        env.sb.mismatch($sformatf("clear race setup: source %0d does not route as intended", s));
      end
    end
    env.wait_quiet(16);
    // A release with the clear long after it gives the bound; then the sweep: every offset once
    // per kind, or at tensor-array (to stay within the runner's limit) every offset once with
    // the kinds in turn, unless +all_kinds
    attempt(KClripnum, 400, bound_cycles);
    last = bound_cycles + 8;
    how  = all_kinds ? "every kind" : "the kinds in turn";
    $display("TEST clear_race: APLIC bound at the release %0d fabric cycles; sweep d 0..%0d, %s",
             bound_cycles, last, how);
    if (all_kinds) begin
      for (int unsigned kind = 0; kind < NumKinds; kind++) begin
        for (int unsigned d = 0; d <= last; d++) attempt(kind_e'(kind), d, bound_cycles);
      end
    end else begin
      first_kind = rnd(NumKinds - 1);
      for (int unsigned d = 0; d <= last; d++) begin
        attempt(kind_e'((first_kind + d) % NumKinds), d, bound_cycles);
      end
    end
    recheck_files();
    env.sb.clear_window = 1'b0;
    $display("%s",
             $sformatf(
                 {"TEST clear_race: sweep: %0d attempts, %0d clears landed in the window ",
                  "(withdrawn while eligible; per kind %0d %0d %0d %0d %0d), cleared sources ",
                  "sent %0d (external, the AW after the clear's B: %0d), cancelled %0d"}, attempts,
                   withdrawn_total, withdrawn_kind[0], withdrawn_kind[1], withdrawn_kind[2],
                   withdrawn_kind[3], withdrawn_kind[4], sent_total, env.sb.maybe_sent_after_b,
                   cancelled_total));
    $display("TEST clear_race: %0d internal records judged by the line at the hart port",
             env.sb.maybe_line_judged);
    if (env.sb.maybe_line_judged == 0) begin
      env.sb.mismatch("clear race: no internal record was judged by the line at the hart port");
    end
    if (withdrawn_total == 0) env.sb.mismatch("clear race: no clear landed in the window");
    if (sent_total == 0 || cancelled_total == 0) begin
      env.sb.mismatch("clear race: the sweep did not both send and cancel a cleared source");
    end
  endtask

endclass
