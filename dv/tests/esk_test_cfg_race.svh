// esk_test_cfg_race: re-delegation or domain disable with a message in flight (architecture
// specification, section "APLIC-to-file message path": a sourcecfg, target or domaincfg write, or
// a domain disable, before the issue stage cancels the message; with the message already issued,
// that message is delivered and no further one is sent).
//
// Setup: the root's msiaddrcfg aimed at the block's own files; a root source in Edge1 aimed at an
// identity of hart 0's machine file; root IE 1 and DM 1.
// Variants, in turn: a root domaincfg write with IE 0 (domain disable); a root sourcecfg write
// delegating the source to the first child (re-delegation).
// Sweep: a rising edge on the source's wire, and the variant's APLIC write launched d fabric
// cycles after it, d over -4..P + 8 where P is the edge-to-issue latency measured by
// esk_race_monitor in a calibration. Each attempt runs with the scoreboard holding the APLIC
// port, the wires and every hart's lines; the test applies the edge and the write to the
// reference model in the order the block's commit point decided (message issued: the edge, which
// sends, then the write; not issued: the write, then the edge) and compares the write's B with the
// model's. A message issued after the cycle of the APLIC's write notice to the notifier is a
// mismatch (the write came before the issue stage), as is more than one message. Then, through
// the scoreboard: pending, enable and sourcecfg of the source in both domains, topei and claims
// on hart 0, and the lines; the source is restored (re-enabled domain, or taken back with D = 0).
// Checks: each variant must have had at least one write before the issue and one after it.
class esk_test_cfg_race extends esk_test_base;

  int unsigned src;
  int unsigned eiid;
  int unsigned before_issue[2];
  int unsigned after_issue [2];

  function new(esk_env env_in);
    super.new(env_in, "cfg_race");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
    watchdog_cycles = 3000000;
  endfunction

  task restore();
    domaincfg(0, 1'b1, 1'b1);
    setup_source(0, src, esk_pkg::SmEdge1, 0, 0, eiid);
    env.wait_quiet(16);
  endtask

  // The variant's write: domaincfg IE 0 (variant 0) or delegation to the first child (1).
  function esk_axi_item cfg_item(int unsigned variant, output logic [63:0] a,
                                 output logic [31:0] value);
    esk_axi_item it;
    if (variant == 0) begin
      a     = env.aplic_addr(0, OffDomaincfg);
      value = 32'h0000_0004;  // IE 0, DM 1
    end else begin
      a     = env.aplic_addr(0, OffSourcecfg + 4 * (src - 1));
      value = 32'h400 | 32'(child_index(1));
    end
    it = esk_axi_item::new_write1(env.rand_id(), a, 3'd2, a[2] ? {value, 32'd0} : {32'd0, value},
                                  a[2] ? 8'hF0 : 8'h0F);
    return it;
  endfunction

  // One attempt: returns the issue latency from the edge (-1 when none).
  task attempt(int unsigned variant, int d, output int issue_at);
    esk_axi_item            it;
    logic            [63:0] a;
    logic            [31:0] value;
    logic            [ 1:0] b_exp;
    longint unsigned        t0;
    longint unsigned        notice;
    int unsigned            sent0;
    int unsigned            sent;
    int unsigned            got;
    logic            [31:0] v;
    // Input low, then the held window
    env.wire_set(src, 1'b0);
    env.wait_quiet(8);
    env.sb.hold_aplic = 1'b1;
    env.sb.hold_wires = 1'b1;
    foreach (env.sb.hold_lines[h]) env.sb.hold_lines[h] = 1'b1;
    sent0 = env.race.sent_count[src];
    it    = cfg_item(variant, a, value);
    t0    = env.race.cycle;
    fork
      begin
        if (d < 0) env.wait_fabric(-d);
        env.wires.set(src, 1'b1);
      end
      begin
        if (d > 0) env.wait_fabric(d);
        env.aplic.drv.run_item(it);
      end
    join
    env.wait_fabric(80);
    sent     = env.race.sent_count[src] - sent0;
    notice   = (variant == 0) ? env.race.last_dom_wr[0] : env.race.last_src_wr[src];
    issue_at = (sent != 0) ? int'(env.race.last_sent[src] - t0) : -1;
    if (notice <= t0) begin
      env.sb.mismatch($sformatf("cfg race variant %0d d %0d: no write notice seen", variant, d));
    end
    if (sent > 1) begin
      env.sb.mismatch($sformatf("cfg race variant %0d d %0d: %0d messages issued", variant, d, sent
                      ));
    end
    if (sent != 0 && env.race.last_sent[src] > notice && notice > t0) begin
      env.sb.mismatch($sformatf(
                      {
                        "cfg race variant %0d d %0d: message of source %0d issued %0d cycles ",
                        "after the write notice (a write before the issue stage cancels it)"
                      },
                      variant,
                      d,
                      src,
                      env.race.last_sent[src] - notice
                      ));
    end
    if (sent != 0 && env.race.last_sent[src] < notice) after_issue[variant]++;
    if (sent == 0) before_issue[variant]++;
    // The model in the commit point's order
    if (sent != 0) begin
      env.sb.model.wire_set(src, 1'b1);
      b_exp = env.sb.model.aplic_write32(a, value);
    end else begin
      b_exp = env.sb.model.aplic_write32(a, value);
      env.sb.model.wire_set(src, 1'b1);
    end
    if (it.bresp != b_exp) begin
      env.sb.mismatch($sformatf(
                      "cfg race variant %0d d %0d: B %0d, expected %0d", variant, d, it.bresp, b_exp
                      ));
    end
    env.sb.checks[ChkAxiB]++;
    env.sb.hold_aplic = 1'b0;
    env.sb.hold_wires = 1'b0;
    env.sb.update_all(env.sb.aplic_bound());
    foreach (env.sb.hold_lines[h]) env.sb.release_lines(h, env.sb.aplic_bound());
    env.wait_quiet(16);
    env.check_lines();
    // The state left behind, through the scoreboard
    env.aplic_read(0, OffSetip, v);
    env.aplic_read(0, OffSetie, v);
    env.aplic_read(0, OffSourcecfg + 4 * (src - 1), v);
    env.aplic_read(1, OffSetip, v);
    env.aplic_read(1, OffSourcecfg + 4 * (src - 1), v);
    env.topei(0, esk_pkg::FileM, 1'b0, got);
    env.claim_all(0, esk_pkg::FileM);
    // Back to the setup; a message left pending by a disable goes out now.
    env.wire_set(src, 1'b0);
    if (variant == 1) begin
      env.aplic_write(0, OffSourcecfg + 4 * (src - 1), 32'(esk_pkg::SmEdge1));
    end
    restore();
    env.claim_all(0, esk_pkg::FileM);
    env.check_lines();
  endtask

  virtual task body();
    int p;
    int issue_at;
    src = 1 + rnd(cfg.NumSources - 1);
    if (src > 63) src = 1 + rnd(62);
    eiid = rand_id();
    $display("TEST cfg_race: source %0d to identity %0d", src, eiid);
    foreach (before_issue[k]) begin
      before_issue[k] = 0;
      after_issue[k]  = 0;
    end
    env.aplic.drv.gap_pct    = 0;
    env.aplic.drv.bready_pct = 100;
    env.wire_set(src, 1'b0);
    env.msiaddr_own();
    open_file(0, esk_pkg::FileM, eiid);
    restore();
    for (int unsigned variant = 0; variant < 2; variant++) begin
      // Calibration: the write long after the edge
      attempt(variant, 200, issue_at);
      if (issue_at < 0) begin
        env.sb.mismatch($sformatf("cfg race variant %0d: the edge alone sent no message", variant));
        continue;
      end
      p = issue_at;
      $display("TEST cfg_race: variant %0d: edge to issue %0d fabric cycles", variant, p);
      for (int d = -4; d <= p + 8; d++) begin
        attempt(variant, d, issue_at);
        $display("TEST cfg_race: variant %0d d %0d: issue %0d", variant, d, issue_at);
      end
      $display("TEST cfg_race: variant %0d: writes before the issue %0d, after it %0d", variant,
               before_issue[variant], after_issue[variant]);
      if (before_issue[variant] == 0 || after_issue[variant] == 0) begin
        env.sb.mismatch($sformatf(
                        {
                          "cfg race variant %0d: the sweep did not place the write both before ",
                          "and after the issue"
                        },
                        variant
                        ));
      end
    end
  endtask

endclass
