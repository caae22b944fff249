// esk_test_direct_switch: a domain switching between direct and MSI delivery mode under traffic,
// in both directions, on both configurations.
//
// Stimulus: the root's msiaddrcfg aimed at the block's own files; in every domain that can run
// in direct mode, Edge1 sources owned by it, each aimed (target written in MSI mode) at the M or
// S file of one of the domain's IDC harts with its own identity, whose low bits are the source's
// IPRIO in direct mode; the files at eidelivery 1 with those identities enabled, the IDCs
// delivering. Rounds alternate the direction of the switch: a few sources are set pending by
// setipnum before the window (they are pending at the switch), then rising edges on other
// sources at random cycles of a 40-cycle window into which the domaincfg write that changes DM
// also falls. After the window the edges are lowered, and every IDC's claimi loop and every
// used file's topei claim loop drain the domain.
// Checks: every source set pending or edged in a round is claimed exactly once in that round,
// through claimi or through topei (nothing lost or delivered twice), judged at the ports. The
// window itself is held out of the scoreboard (the model is untimed, the notifier is not) and
// judged at the ports (esk_race_window): per edge, its first synchronizer sample against the DM
// write's AW and B handshakes. In a window from MSI to direct mode, an edge whose sample came no
// later than the write's B must not be sent as an MSI (write first), one sampled more than the
// edge-to-commit budget before the write's AW must be (edge first; the budget grows by two
// cycles for each other source edged in the window, esk_race_window), and in between either is
// legal. The ports decide: after the window, once the APLIC bound has passed, the identity's eip
// bit in its file, read at the hart port with the scoreboard holding that access (pending: sent
// as an MSI before the switch). In a window from direct to MSI mode both orders deliver an MSI,
// so the order is not visible at the ports and the port class alone orders the model. The test
// applies the window to the reference model in that order (the edges sent before the switch,
// then the DM write, then the other edges), compares the B of the DM write with the model's and
// re-reads every such eip word through the scoreboard. Everything outside the window
// (responses, claim values, line levels) is checked against the model by the scoreboard.
// Each direction must have placed edges on both sides of the switch in the windows to direct
// mode (by the ports), else the test fails.
// Not exercised: a claimi read racing the switch (the model takes a read at its AR).
class esk_test_direct_switch extends esk_test_idc_base;

  int unsigned rounds;
  int unsigned src_of_key[int unsigned];  // (hart, file, identity) to source
  int unsigned srcs[$];
  int unsigned src_hart[int unsigned];
  int unsigned src_id[int unsigned];
  int unsigned lost;
  int unsigned twice;
  int unsigned delivered_msi;
  int unsigned delivered_idc;
  int unsigned unsent;  // edges of a window to direct mode whose message was not issued before it
  int unsigned sent_before;  // edges of a window to direct mode sent as MSIs before the switch
  int unsigned win_n[3];  // edges of windows to direct mode per port class (esk_race_window)

  function new(esk_env env_in);
    super.new(env_in, "direct_switch");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
    rounds = (cfg.NumSources >= 256) ? 6 : 12;
    void'($value$plusargs("rounds=%d", rounds));
    lost          = 0;
    twice         = 0;
    delivered_msi = 0;
    delivered_idc = 0;
    unsent        = 0;
    sent_before   = 0;
    foreach (win_n[k]) win_n[k] = 0;
  endfunction

  function int unsigned key(int unsigned h, int unsigned file, int unsigned id);
    return (h * 8 + file) * 4096 + id;
  endfunction

  virtual task body();
    env.msiaddr_own();
    for (int unsigned d = 0; d < cfg.NumDomains; d++) begin
      if (has_idc(d)) run_domain(d);
    end
    $display("%s", $sformatf({"direct_switch: %0d delivered as MSIs, %0d through claimi; in the ",
                              "windows to direct mode %0d edges sent before the switch, %0d not ",
                              "(by the ports; port classes: write first %0d, open %0d, edge ",
                              "first %0d)"}, delivered_msi, delivered_idc, sent_before, unsent,
                               win_n[0], win_n[1], win_n[2]));
    if (sent_before == 0 || unsent == 0) begin
      env.sb.mismatch("direct_switch: the windows to direct mode did not fall on both sides");
    end
    if (delivered_msi == 0 || delivered_idc == 0) begin
      env.sb.mismatch("direct_switch: the rounds did not deliver through both paths");
    end
    if (lost != 0 || twice != 0) begin
      env.sb.mismatch($sformatf(
                      "direct_switch: %0d interrupts lost, %0d delivered twice", lost, twice));
    end
  endtask

  task run_domain(int unsigned d);
    bit          m;
    int unsigned file;
    int unsigned nsrc;
    int unsigned src;
    int unsigned h;
    int unsigned id;
    bit          dm;
    m    = is_machine(d);
    file = m ? esk_pkg::FileM : esk_pkg::FileS;
    nsrc = 8;
    srcs.delete();
    src_of_key.delete();
    domaincfg(d, 1'b1, 1'b1);
    for (int unsigned k = 0; k < nsrc; k++) begin
      src = 1 + 8 * d + k;
      if (k == nsrc - 1) src = cfg.NumSources - d;  // the last source word
      do h = rnd(cfg.NumIdcHarts - 1); while (!is_idc_hart(d, h));
      id = 1 + k + 8 * rnd((cfg.NumIds - 9) / 8);  // distinct identities, IPRIO varies with k
      if (d != 0) delegate(src, d);
      setup_source(d, src, esk_pkg::SmEdge1, h, 0, id);
      srcs.push_back(src);
      src_hart[src]                = h;
      src_id[src]                  = id;
      src_of_key[key(h, file, id)] = src;
      open_file(h, file, id);
    end
    for (int unsigned hh = 0; hh < cfg.NumIdcHarts; hh++) begin
      if (is_idc_hart(d, hh)) idc_write(d, hh, IdcIdelivery, 32'd1);
    end
    dm = 1'b1;
    for (int unsigned r = 0; r < rounds; r++) begin
      one_round(d, m, file, dm);
      dm = !dm;
    end
    domaincfg(d, 1'b0, 1'b1);
    foreach (srcs[k]) env.aplic_write(d, OffSourcecfg + 4 * (srcs[k] - 1), 32'd0);
    settle();
  endtask

  // One window: pending sources and edges around the DM write from dm to !dm; then the drain.
  task one_round(int unsigned d, bit m, int unsigned file, bit dm);
    int unsigned                  expect_n  [int unsigned];
    int unsigned                  got_n     [int unsigned];
    int unsigned                  pend_srcs [$];
    int unsigned                  edge_srcs [$];
    esk_axi_item                  it;
    logic                  [63:0] a;
    logic                  [31:0] value;
    logic                  [ 1:0] b_exp;
    logic                  [63:0] v64;
    bit                           eip;
    bit                           edge_first[int unsigned];
    esk_race_window::win_e        win       [int unsigned];
    int unsigned                  got       [$];
    int unsigned                  id;
    int unsigned                  s;
    // Split the sources: about a quarter pending before the window, the others edged in it
    foreach (srcs[k]) begin
      if (rnd(3) == 0) pend_srcs.push_back(srcs[k]);
      else edge_srcs.push_back(srcs[k]);
      expect_n[srcs[k]] = 1;
      got_n[srcs[k]]    = 0;
    end
    if (!dm) begin
      // direct mode: pending sources wait in the IDCs; in MSI mode they would be sent at once
      foreach (pend_srcs[k]) env.aplic_write(d, OffSetipnum, 32'(pend_srcs[k]));
    end else begin
      foreach (pend_srcs[k]) edge_srcs.push_back(pend_srcs[k]);
      pend_srcs.delete();
    end
    settle();
    // The held window
    value = {23'd0, 1'b1, 5'd0, !dm, 2'd0};
    a = env.aplic_addr(d, OffDomaincfg);
    it = esk_axi_item::new_write1(env.rand_id(), a, 3'd2, a[2] ? {value, 32'd0} : {32'd0, value},
                                  a[2] ? 8'hF0 : 8'h0F);
    env.sb.hold_aplic = 1'b1;
    env.sb.hold_wires = 1'b1;
    foreach (env.sb.hold_lines[hh]) env.sb.hold_lines[hh] = 1'b1;
    fork
      begin
        env.wait_fabric(rnd(40));
        env.aplic.drv.run_item(it);
      end
      begin
        foreach (edge_srcs[k]) begin
          automatic int unsigned src_k = edge_srcs[k];
          automatic int unsigned delay = rnd(40);
          fork
            begin
              env.wait_fabric(delay);
              env.wires.set(src_k, 1'b1);
            end
          join_none
        end
        wait fork;
      end
    join
    env.wait_fabric(80);
    env.wait_fabric(32'(env.sb.aplic_bound() / env.fabric_ps));
    // The ports decide each edge's order against the DM write
    foreach (edge_srcs[k]) begin
      s = edge_srcs[k];
      win[s] = esk_race_window::classify(
          env.sb.wire_ps[s],
          it.aw_time,
          it.resp_time,
          esk_race_window::edge_budget(
              env.fabric_ps, edge_srcs.size() - 1)
      );
      if (dm) begin
        eip_bit_unchecked(src_hart[s], file, src_id[s], eip);
        edge_first[s] = eip;
        if (win[s] == esk_race_window::WinWrite && eip) begin
          env.sb.mismatch($sformatf(
                          {
                            "direct_switch: domain %0d source %0d: the DM write's B came %0d ps ",
                            "before the edge's first synchronizer sample, yet it was sent as an MSI"
                          },
                          d,
                          s,
                          env.sb.wire_ps[s] - it.resp_time
                          ));
        end
        if (win[s] == esk_race_window::WinEdge && !eip) begin
          env.sb.mismatch($sformatf(
                          {
                            "direct_switch: domain %0d source %0d: the edge was sampled %0d ",
                            "fabric cycles before the DM write's AW, yet it was not sent as an MSI"
                          },
                          d,
                          s,
                          (it.aw_time - env.sb.wire_ps[s]) / env.fabric_ps
                          ));
        end
        if (eip) sent_before++;
        else unsent++;
        win_n[win[s]]++;
      end else begin
        edge_first[s] = (win[s] == esk_race_window::WinEdge);
      end
    end
    // The model in the order the ports decided
    foreach (edge_srcs[k]) begin
      s = edge_srcs[k];
      if (edge_first[s]) env.sb.model.wire_set(s, 1'b1);
    end
    b_exp = env.sb.model.aplic_write32(a, value);
    foreach (edge_srcs[k]) begin
      s = edge_srcs[k];
      if (!edge_first[s]) env.sb.model.wire_set(s, 1'b1);
    end
    checks_done++;
    if (it.bresp != b_exp) begin
      env.sb.mismatch($sformatf("direct_switch: domaincfg B %0d, expected %0d", it.bresp, b_exp));
    end
    env.sb.checks[ChkAxiB]++;
    env.sb.hold_aplic = 1'b0;
    env.sb.hold_wires = 1'b0;
    env.sb.update_all(env.sb.aplic_bound());
    foreach (env.sb.hold_lines[hh]) env.sb.release_lines(hh, env.sb.aplic_bound());
    settle();
    // The eip words the ports decided by, now through the scoreboard
    if (dm) begin
      foreach (edge_srcs[k]) begin
        s = edge_srcs[k];
        env.ireg_read(src_hart[s], file, ireg_sel(src_id[s], 1'b0), v64);
      end
    end
    foreach (edge_srcs[k]) env.wire_set(edge_srcs[k], 1'b0);
    settle();
    // Drain through both paths
    for (int unsigned hh = 0; hh < cfg.NumIdcHarts; hh++) begin
      if (!is_idc_hart(d, hh)) continue;
      claim_loop(d, hh, got);
      foreach (got[k]) begin
        got_n[got[k]]++;
        delivered_idc++;
      end
      for (int unsigned n = 0; n < 64; n++) begin
        env.topei(hh, file, 1'b1, id);
        if (id == 0) break;
        if (!src_of_key.exists(key(hh, file, id))) begin
          env.sb.mismatch($sformatf(
                          "direct_switch: hart %0d claimed identity %0d of no source", hh, id));
          continue;
        end
        got_n[src_of_key[key(hh, file, id)]]++;
        delivered_msi++;
      end
    end
    foreach (expect_n[src_k]) begin
      checks_done++;
      if (got_n[src_k] < expect_n[src_k]) lost++;
      if (got_n[src_k] > expect_n[src_k]) twice++;
      if (got_n[src_k] != expect_n[src_k]) begin
        env.sb.mismatch($sformatf(
                        {
                          "direct_switch: domain %0d DM %0d to %0d: ",
                          "source %0d claimed %0d times, not %0d"
                        },
                        d,
                        dm,
                        !dm,
                        src_k,
                        got_n[src_k],
                        expect_n[src_k]
                        ));
      end
    end
    settle();
  endtask

endclass
