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
// cycles after it, d over -(L + 4)..max(P, EdgeToCommit) + 8, where L is the write's launch-to-B
// latency and P the edge-to-issue latency of a calibration attempt (the write long after the
// edge; both only place the sweep). Each attempt runs with the scoreboard holding the APLIC port,
// the wires and every hart's lines.
// Oracle, at the ports only (esk_race_window): the edge's first synchronizer sample against the
// write's AW and B handshakes. A write whose B came no later than that sample must win (no
// message: the identity's eip bit clear); an edge sampled more than the edge-to-commit budget
// before the write's AW must be sent (eip bit set); in between either order is legal. The
// identity's eip bit, read at hart 0's CSR port with the scoreboard holding that access, decides
// the order; the test applies the edge and the write to the reference model in that order (edge
// first: the edge sends, then the write; write first: the write, then the edge) and compares
// the write's B with the model's. Then, through the scoreboard: the same eip word, pending,
// enable and sourcecfg of the source in both domains, topei and claims on hart 0, and the lines;
// the source is restored (re-enabled domain, or taken back with D = 0).
// Extra assertions from the design's internal notices (esk_race_monitor), beside the port
// oracle: at most one message issued, and none issued after the write's notice to the notifier.
// Checks: each variant must have had at least one attempt in each of the classes write first and
// edge first, and open attempts decided each way.
class esk_test_cfg_race extends esk_test_base;

  int unsigned src;
  int unsigned eiid;
  // Attempts per variant: [0] write first by the ports, [1] open and decided write first, [2]
  // open and decided edge first, [3] edge first by the ports
  int unsigned outcome[2][4];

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

  // One attempt: returns the issue latency from the edge (-1 when none, from the race monitor,
  // for the sweep's placement only) and the write's launch-to-B latency in fabric cycles.
  task attempt(int unsigned variant, int d, output int issue_at, output int b_lat);
    esk_axi_item                  it;
    logic                  [63:0] a;
    logic                  [31:0] value;
    logic                  [ 1:0] b_exp;
    logic                  [63:0] v64;
    longint unsigned              t0;
    longint unsigned              t_launch;
    longint unsigned              notice;
    longint unsigned              t_sample;
    int unsigned                  sent0;
    int unsigned                  sent;
    int unsigned                  got;
    logic                  [31:0] v;
    bit                           eip;
    bit                           edge_first;
    esk_race_window::win_e        win;
    // Input low, then the held window
    env.wire_set(src, 1'b0);
    env.wait_quiet(8);
    env.sb.hold_aplic = 1'b1;
    env.sb.hold_wires = 1'b1;
    foreach (env.sb.hold_lines[h]) env.sb.hold_lines[h] = 1'b1;
    sent0    = env.race.sent_count[src];
    it       = cfg_item(variant, a, value);
    t0       = env.race.cycle;
    t_launch = 0;
    fork
      begin
        if (d < 0) env.wait_fabric(-d);
        env.wires.set(src, 1'b1);
      end
      begin
        if (d > 0) env.wait_fabric(d);
        t_launch = longint'($time);
        env.aplic.drv.run_item(it);
      end
    join
    env.wait_fabric(80);
    b_lat = int'((it.resp_time - t_launch) / env.fabric_ps);
    // The port-level class of the attempt
    t_sample = env.sb.wire_ps[src];
    win = esk_race_window::classify(t_sample, it.aw_time, it.resp_time,
                                    esk_race_window::edge_budget(env.fabric_ps));
    // Both orders open: wait out the APLIC bound, then the identity's eip bit at the hart port
    // decides (edge first: the message was delivered).
    env.wait_fabric(32'(env.sb.aplic_bound() / env.fabric_ps));
    eip_bit_unchecked(0, esk_pkg::FileM, eiid, eip);
    edge_first = eip;
    if (win == esk_race_window::WinWrite && edge_first) begin
      env.sb.mismatch($sformatf(
                      {
                        "cfg race variant %0d d %0d: the write's B came %0d ps before the edge's ",
                        "first synchronizer sample, yet identity %0d was delivered (the write ",
                        "must win)"
                      },
                      variant,
                      d,
                      t_sample - it.resp_time,
                      eiid
                      ));
    end
    if (win == esk_race_window::WinEdge && !edge_first) begin
      env.sb.mismatch($sformatf(
                      {
                        "cfg race variant %0d d %0d: the edge was sampled %0d fabric cycles ",
                        "before the write's AW (budget %0d), yet identity %0d was not delivered"
                      },
                      variant,
                      d,
                      (it.aw_time - t_sample) / env.fabric_ps,
                      esk_race_window::EdgeToCommit,
                      eiid
                      ));
    end
    case (win)
      esk_race_window::WinWrite: outcome[variant][0]++;
      esk_race_window::WinEdge:  outcome[variant][3]++;
      default:                   outcome[variant][edge_first?2 : 1]++;
    endcase
    // Extra assertions from the design's internal notices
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
    // The model in the order the ports decided
    if (edge_first) begin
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
    env.ireg_read(0, esk_pkg::FileM, ireg_sel(eiid, 1'b0), v64);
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
    int d_first;
    int d_last;
    int issue_at;
    int b_lat;
    src = 1 + rnd(cfg.NumSources - 1);
    if (src > 63) src = 1 + rnd(62);
    eiid = rand_id();
    $display("TEST cfg_race: source %0d to identity %0d", src, eiid);
    foreach (outcome[k, c]) outcome[k][c] = 0;
    env.aplic.drv.gap_pct    = 0;
    env.aplic.drv.bready_pct = 100;
    env.wire_set(src, 1'b0);
    env.msiaddr_own();
    open_file(0, esk_pkg::FileM, eiid);
    restore();
    for (int unsigned variant = 0; variant < 2; variant++) begin
      // Calibration: the write long after the edge (edge first by the ports)
      attempt(variant, 200, issue_at, b_lat);
      if (issue_at < 0) begin
        env.sb.mismatch($sformatf("cfg race variant %0d: the edge alone sent no message", variant));
        continue;
      end
      p       = issue_at;
      d_first = -(b_lat + 4);
      d_last  = ((p > int'(esk_race_window::EdgeToCommit)) ? p : esk_race_window::EdgeToCommit) + 8;
      $display("TEST cfg_race: variant %0d: edge to issue %0d, write to B %0d fabric cycles",
               variant, p, b_lat);
      for (int d = d_first; d <= d_last; d++) begin
        attempt(variant, d, issue_at, b_lat);
        $display("TEST cfg_race: variant %0d d %0d: issue %0d", variant, d, issue_at);
      end
      $display("%s",
               $sformatf(
                   {"TEST cfg_race: variant %0d: write first %0d, open %0d (decided write first) ",
                    "and %0d (edge first), edge first %0d"}, variant, outcome[variant][0],
                     outcome[variant][1], outcome[variant][2], outcome[variant][3]));
      if (outcome[variant][0] == 0 || outcome[variant][1] == 0 || outcome[variant][2] == 0 ||
          outcome[variant][3] == 0) begin
        env.sb.mismatch($sformatf(
                        {
                          "cfg race variant %0d: the sweep did not reach both certain orders ",
                          "and both outcomes of the open window"
                        },
                        variant
                        ));
      end
    end
  endtask

endclass
