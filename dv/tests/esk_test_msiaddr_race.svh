// esk_test_msiaddr_race: an msiaddrcfg write with a message between scan and issue (architecture
// specification, section "APLIC-to-file message path": a domaincfg or msiaddrcfg change before
// the issue stage cancels the message, which is formed again from the new fields; a message
// already issued is delivered to the address it was formed for; MSI notifier unit page, section
// "Commit point and cancel rules": a dom_cfg_wr of the message's domain in its issue cycle
// cancels it, and an msiaddrcfg write pulses dom_cfg_wr of every domain).
//
// Variants, in turn: 0, a root source in Edge1 aimed at the machine file of a random hart of the
// root domain, and an mmsiaddrcfg write moving the machine base from the block's own files to
// 0x8000_0000 (outside the aperture: the MSI manager port); 1, a source delegated to the first
// child (supervisor level) aimed at the supervisor file of a random hart of that domain, and an
// smsiaddrcfg write moving the supervisor base to 0x9000_0000. Every other field keeps the
// block's own layout (register specification, section "IMSIC aperture").
// Sweep: a rising edge on the source's wire, and the write launched d fabric cycles after it, d
// over -(L + 4)..max(P, EdgeToCommit) + 8, where L is the write's launch-to-B latency and P the
// edge-to-issue latency of a calibration attempt (the write long after the edge; both only place
// the sweep). Each attempt runs with the scoreboard holding the APLIC port, the wires, every
// hart's lines and the MSI manager port's writes (their B held at the responder until the model
// has the message).
// Oracle, at the ports only (esk_race_window): the edge's first synchronizer sample against the
// write's AW and B handshakes. A write whose B came no later than that sample must win (the
// message at the new address); an edge sampled more than the edge-to-commit budget before the
// write's AW must go to the old address; in between either is legal, and the ports decide: the
// writes seen at the MSI manager port and the identity's eip bit in the target file, read at the
// hart port with the scoreboard holding that access. Exactly one message (one of the two, never
// both, never none):
//   * old address: no write at the MSI manager port, and the identity pending in the target file;
//   * new address: exactly one write at the MSI manager port, at the address of the
//     specification's formula from the new base (computed here from the fields), with data the
//     identity; the identity not pending in the file.
// The test then applies the edge and the write to the reference model in the order the ports
// decided (old address: the edge, then the write; new address: the write, then the edge) and
// the scoreboard compares the write's B, the external write (against the model), the eip word,
// topei and claims, and the lines. The base is restored after each attempt.
// Extra assertions from the design's internal notices (esk_race_monitor), beside the port
// oracle: exactly one message issued, never in the cycle of the write's notice to the notifier.
// Checks: each variant must have had attempts in each of the classes write first and edge first
// and open attempts decided each way, and one message at the new address whose issue came later
// than the calibration's (the race monitor's view: the write's notice met it between scan and
// issue, so it was cancelled and formed again; coverage of the corner case only).
class esk_test_msiaddr_race extends esk_test_base;

  localparam logic [31:0] NewMPpn = 32'h0008_0000;  // 0x8000_0000
  localparam logic [31:0] NewSPpn = 32'h0009_0000;  // 0x9000_0000

  int unsigned src;
  int unsigned eiid;
  int unsigned hart[2];  // target hart per variant
  int unsigned n_old[2];
  int unsigned n_new[2];
  int unsigned n_cancelled[2];  // new address, later than the calibration's issue: cancelled
  // Attempts per variant: [0] write first by the ports, [1] open and decided write first (new
  // address), [2] open and decided edge first (old address), [3] edge first by the ports
  int unsigned outcome[2][4];
  int p_issue;  // the calibration's edge-to-issue latency

  function new(esk_env env_in);
    super.new(env_in, "msiaddr_race");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
    claim(ChkMsiOut);
    watchdog_cycles = 3000000;
  endfunction

  function int unsigned dom_of(int unsigned variant);
    return (variant == 0) ? 0 : 1;
  endfunction

  function int unsigned file_of(int unsigned variant);
    return (variant == 0) ? esk_pkg::FileM : esk_pkg::FileS;
  endfunction

  // A random hart of domain d's hart set.
  function int unsigned pick_dom_hart(int unsigned d);
    int unsigned h;
    do h = rnd(cfg.NumHarts - 1); while (!cfg.DomainHarts[d][h]);
    return h;
  endfunction

  // The MSI address after the write, by the address formula of the architecture specification
  // (section "MSI address") with the block's own LHXW, HHXW, HHXS and LHXS: group g = hart index
  // bits above LHXW, hart h = the low LHXW bits; machine level PPN | g << (HHXS + 12) | h << LHXS,
  // supervisor level the same with the supervisor LHXS and the guest index (0 here) in the low
  // bits; the address is the PPN shifted by 12.
  function logic [63:0] new_addr(int unsigned variant);
    logic        [63:0] g;
    logic        [63:0] h;
    logic        [63:0] ppn;
    int unsigned        lhxs;
    g    = 64'(hart[variant] >> cfg.HartIdxBits) & ((64'd1 << cfg.GroupBits) - 1);
    h    = 64'(hart[variant]) & ((64'd1 << cfg.HartIdxBits) - 1);
    lhxs = (variant == 0) ? 0 : esk_pkg::guest_sel_w(cfg);
    ppn  = (variant == 0) ? 64'(NewMPpn) : 64'(NewSPpn);
    ppn  = ppn | (g << (cfg.GroupShift + 12)) | (h << lhxs);
    return ppn << 12;
  endfunction

  // The source in Edge1 in the variant's domain, aimed at its file, enabled; the domain IE 1.
  task setup_variant(int unsigned variant);
    if (variant == 0) begin
      env.aplic_write(0, OffSourcecfg + 4 * (src - 1), 32'(esk_pkg::SmEdge1));
    end else begin
      delegate(src, 1);
      env.aplic_write(1, OffSourcecfg + 4 * (src - 1), 32'(esk_pkg::SmEdge1));
      domaincfg(1, 1'b1, 1'b1);
    end
    env.aplic_write(dom_of(variant), OffTarget + 4 * (src - 1), msi_target(hart[variant], 0, eiid));
    env.aplic_write(dom_of(variant), OffSetienum, 32'(src));
    open_file(hart[variant], file_of(variant), eiid);
    env.wait_quiet(16);
  endtask

  // The variant's write: the new base of its level.
  function esk_axi_item cfg_item(int unsigned variant, output logic [63:0] a,
                                 output logic [31:0] value);
    esk_axi_item it;
    a = env.aplic_addr(0, (variant == 0) ? OffMmsiaddrcfg : OffSmsiaddrcfg);
    value = (variant == 0) ? NewMPpn : NewSPpn;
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
    longint unsigned              t0;
    longint unsigned              t_launch;
    longint unsigned              t_sample;
    longint unsigned              notice;
    longint unsigned              issue;
    int unsigned                  sent0;
    int unsigned                  sent;
    int unsigned                  dom;
    int unsigned                  got;
    int unsigned                  n_ext;
    bit                           old_addr;
    bit                           eip;
    logic                  [31:0] data;
    logic                  [31:0] v;
    logic                  [63:0] v64;
    esk_race_window::win_e        win;
    dom = dom_of(variant);
    env.wire_set(src, 1'b0);
    env.wait_quiet(8);
    env.sb.hold_aplic   = 1'b1;
    env.sb.hold_wires   = 1'b1;
    env.sb.hold_msi_out = 1'b1;
    env.sb.held_msi_writes.delete();
    env.sb.held_msi_data.delete();
    env.msi.drv.hold_b = 1'b1;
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
    env.wait_fabric(32'(env.sb.aplic_bound() / env.fabric_ps));
    b_lat = int'((it.resp_time - t_launch) / env.fabric_ps);
    // The ports decide: the MSI manager port's writes and the identity in the target file
    t_sample = env.sb.wire_ps[src];
    win = esk_race_window::classify(t_sample, it.aw_time, it.resp_time,
                                    esk_race_window::edge_budget(env.fabric_ps));
    n_ext = env.sb.held_msi_writes.size();
    eip_bit_unchecked(hart[variant], file_of(variant), eiid, eip);
    old_addr = eip;
    if (n_ext + (eip ? 1 : 0) != 1) begin
      env.sb.mismatch($sformatf(
                      {
                        "msiaddr race variant %0d d %0d: %0d writes at the MSI manager port and ",
                        "identity %0d %s in the target file: expected exactly one message"
                      },
                      variant,
                      d,
                      n_ext,
                      eiid,
                      eip ? "pending" : "not pending"
                      ));
      old_addr = (n_ext == 0);
    end
    if (win == esk_race_window::WinWrite && old_addr) begin
      env.sb.mismatch($sformatf(
                      {
                        "msiaddr race variant %0d d %0d: the write's B came %0d ps before the ",
                        "edge's first synchronizer sample, yet the message went to the old address"
                      },
                      variant,
                      d,
                      t_sample - it.resp_time
                      ));
    end
    if (win == esk_race_window::WinEdge && !old_addr) begin
      env.sb.mismatch($sformatf(
                      {
                        "msiaddr race variant %0d d %0d: the edge was sampled %0d fabric cycles ",
                        "before the write's AW (budget %0d), yet the message went to the new ",
                        "address"
                      },
                      variant,
                      d,
                      (it.aw_time - t_sample) / env.fabric_ps,
                      esk_race_window::EdgeToCommit
                      ));
    end
    case (win)
      esk_race_window::WinWrite: outcome[variant][0]++;
      esk_race_window::WinEdge:  outcome[variant][3]++;
      default:                   outcome[variant][old_addr?2 : 1]++;
    endcase
    // Extra assertions from the design's internal notices
    sent     = env.race.sent_count[src] - sent0;
    notice   = env.race.last_dom_wr[dom];
    issue    = env.race.last_sent[src];
    issue_at = (sent != 0) ? int'(issue - t0) : -1;
    if (notice <= t0) begin
      env.sb.mismatch($sformatf("msiaddr race variant %0d d %0d: no write notice seen", variant, d
                      ));
    end
    if (sent != 1) begin
      env.sb.mismatch($sformatf(
                      "msiaddr race variant %0d d %0d: %0d messages issued, expected exactly one",
                      variant,
                      d,
                      sent
                      ));
    end
    if (sent != 0 && issue == notice) begin
      env.sb.mismatch($sformatf(
                      {
                        "msiaddr race variant %0d d %0d: message issued in the cycle of the ",
                        "write notice (a configuration change in the issue cycle cancels it)"
                      },
                      variant,
                      d
                      ));
    end
    if (old_addr) n_old[variant]++;
    else n_new[variant]++;
    if (sent != 0 && !old_addr && issue_at - ((d < 0) ? -d : 0) > p_issue) n_cancelled[variant]++;
    // The model in the order the ports decided
    if (old_addr) begin
      env.sb.model.wire_set(src, 1'b1);
      b_exp = env.sb.model.aplic_write32(a, value);
    end else begin
      b_exp = env.sb.model.aplic_write32(a, value);
      env.sb.model.wire_set(src, 1'b1);
    end
    if (it.bresp != b_exp) begin
      env.sb.mismatch(
          $sformatf(
          "msiaddr race variant %0d d %0d: B %0d, expected %0d", variant, d, it.bresp, b_exp));
    end
    env.sb.checks[ChkAxiB]++;
    // The MSI manager port's writes: the test's own address from the formula, then the
    // scoreboard's match against the model's message.
    foreach (env.sb.held_msi_writes[k]) begin
      a    = env.sb.held_msi_writes[k].addr;
      data = a[2] ? env.sb.held_msi_data[k].data[63:32] : env.sb.held_msi_data[k].data[31:0];
      if (a != new_addr(variant) || data != 32'(eiid)) begin
        env.sb.mismatch($sformatf(
                        {
                          "msiaddr race variant %0d d %0d: external write to 0x%0h data 0x%0h, ",
                          "expected 0x%0h data 0x%0h"
                        },
                        variant,
                        d,
                        a,
                        data,
                        new_addr(
                            variant
                        ),
                        eiid
                        ));
      end
      env.sb.match_external_msi(env.sb.held_msi_writes[k], env.sb.held_msi_data[k]);
    end
    env.sb.hold_msi_out = 1'b0;
    env.msi.drv.hold_b  = 1'b0;
    env.sb.hold_aplic   = 1'b0;
    env.sb.hold_wires   = 1'b0;
    env.sb.update_all(env.sb.aplic_bound());
    foreach (env.sb.hold_lines[h]) env.sb.release_lines(h, env.sb.aplic_bound());
    env.wait_quiet(16);
    env.check_lines();
    // The state left behind, through the scoreboard, and the target file at the hart port
    env.ireg_read(hart[variant], file_of(variant), ireg_sel(eiid, 1'b0), v64);
    env.aplic_read(dom, OffSetip, v);
    env.aplic_read(0, OffMmsiaddrcfg, v);
    env.aplic_read(0, OffSmsiaddrcfg, v);
    env.topei(hart[variant], file_of(variant), 1'b0, got);
    if (got != (old_addr ? eiid : 0)) begin
      env.sb.mismatch($sformatf(
                      {
                        "msiaddr race variant %0d d %0d: topei of hart %0d file %0d %0d, ",
                        "expected %0d"
                      },
                      variant,
                      d,
                      hart[variant],
                      file_of(
                          variant
                      ),
                      got,
                      old_addr ? eiid : 0
                      ));
    end
    env.claim_all(hart[variant], file_of(variant));
    // Back to the block's own base
    env.wire_set(src, 1'b0);
    env.msiaddr_own();
    env.wait_quiet(16);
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
    foreach (hart[k]) begin
      hart[k]        = pick_dom_hart(dom_of(k));
      n_old[k]       = 0;
      n_new[k]       = 0;
      n_cancelled[k] = 0;
      for (int unsigned c = 0; c < 4; c++) outcome[k][c] = 0;
    end
    $display("TEST msiaddr_race: source %0d to identity %0d of hart %0d (M) and hart %0d (S)", src,
             eiid, hart[0], hart[1]);
    env.aplic.drv.gap_pct    = 0;
    env.aplic.drv.bready_pct = 100;
    env.wire_set(src, 1'b0);
    env.msiaddr_own();
    domaincfg(0, 1'b1, 1'b1);
    for (int unsigned variant = 0; variant < 2; variant++) begin
      setup_variant(variant);
      // Calibration: the write long after the edge
      p_issue = 1 << 30;
      attempt(variant, 200, issue_at, b_lat);
      if (issue_at < 0) begin
        env.sb.mismatch($sformatf(
                        "msiaddr race variant %0d: the edge alone sent no message", variant));
        continue;
      end
      p       = issue_at;
      p_issue = p;
      d_first = -(b_lat + 4);
      d_last  = ((p > int'(esk_race_window::EdgeToCommit)) ? p : esk_race_window::EdgeToCommit) + 8;
      $display("TEST msiaddr_race: variant %0d: edge to issue %0d, write to B %0d fabric cycles",
               variant, p, b_lat);
      for (int d = d_first; d <= d_last; d++) begin
        attempt(variant, d, issue_at, b_lat);
        $display("TEST msiaddr_race: variant %0d d %0d: issue %0d", variant, d, issue_at);
      end
      $display("%s",
               $sformatf(
                   {"TEST msiaddr_race: variant %0d: messages to the old address %0d, to the new ",
                    "%0d (%0d of them cancelled between scan and issue and formed again)"},
                     variant, n_old[variant], n_new[variant], n_cancelled[variant]));
      $display(
          "%s",
          $sformatf(
              {"TEST msiaddr_race: variant %0d: write first %0d, open %0d (decided new address) ",
               "and %0d (old address), edge first %0d"}, variant, outcome[variant][0],
                outcome[variant][1], outcome[variant][2], outcome[variant][3]));
      if (outcome[variant][0] == 0 || outcome[variant][1] == 0 || outcome[variant][2] == 0 ||
          outcome[variant][3] == 0) begin
        env.sb.mismatch($sformatf(
                        {
                          "msiaddr race variant %0d: the sweep did not reach both certain orders ",
                          "and both outcomes of the open window"
                        },
                        variant
                        ));
      end
      if (n_old[variant] < 2 || n_new[variant] == 0 || n_cancelled[variant] == 0) begin
        env.sb.mismatch($sformatf(
                        {
                          "msiaddr race variant %0d: the sweep did not send to the old and to ",
                          "the new address, or cancelled no message between scan and issue"
                        },
                        variant
                        ));
      end
    end
  endtask

endclass
