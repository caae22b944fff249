// esk_test_level_drop: a level source that drops after the notifier's scan but before the
// message commits (architecture specification, section "APLIC-to-file message path": a level
// source that drops before the issue stage sends nothing, one that drops after the issue sends
// the one message).
//
// Setup: the root's msiaddrcfg aimed at the block's own files, the root domain IE 1 and DM 1, a
// source in Level1 (or Level0) aimed at an identity of hart 0's machine file.
// Calibration: a long level pulse; esk_race_monitor measures, in fabric cycles from the
// rectified level's rise at the APLIC, the scan read (first) and the issue (P) of its message
// (placement of the sweep only).
// Sweep: pulses of w fabric cycles at the input, w over 1..max(P, EdgeToCommit) + 3, so that the
// fall lands before the scan, between scan and issue, at the issue and after it; each width twice,
// once against each fabric clock phase of the hart clock. Each pulse runs with the scoreboard
// holding the wired inputs and hart 0's lines.
// Oracle, at the ports only: the pulse's width is the time between the first synchronizer
// samples of its rise and of its fall (the wire monitor's edges). A pulse wider than the
// edge-to-commit budget (esk_race_window::EdgeToCommit: its message committed before the fall
// was sampled, and both pass the same synchronizer) must send its message: the identity pending
// in the file. A narrower one may send it or not. The identity's eip bit, read at hart 0's CSR
// port with the scoreboard holding that access, decides; the test applies the pulse to the
// reference model in that order (sent: the rise, which sends, then the fall; not sent: nothing,
// as the fall has already cleared pending). Then, through the scoreboard: the eip word, the
// source's pending and input words, topei, claims until the file is empty, and the lines; an
// identity delivered twice would be left pending after the first claim.
// Extra assertions from the design's internal notices (esk_race_monitor), beside the port
// oracle: no message issued in a cycle where the source's pending bit was already clear, and at
// most one message per pulse.
// Checks: the sweep must have placed at least one fall between scan and issue and one after the
// issue (the race monitor's view, coverage of the corner case), and must have had pulses within
// the budget that sent and that did not, and one beyond it, else the test fails.
class esk_test_level_drop extends esk_test_base;

  int unsigned src;
  int unsigned eiid;
  esk_pkg::esk_sm_e mode;
  int unsigned phases[3];
  // Pulses: [0] within the budget, not sent; [1] within the budget, sent; [2] beyond the budget
  int unsigned outcome[3];

  function new(esk_env env_in);
    super.new(env_in, "level_drop");
    claim(ChkAxiB);
    claim(ChkAxiR);
    claim(ChkCsr);
    claim(ChkLine);
    watchdog_cycles = 2000000;
  endfunction

  // One pulse of width fabric edges at the input; returns the cycles (relative to the rectified
  // rise at the APLIC, from the race monitor, for the sweep's placement) of the fall, the last
  // scan and the issue (-1: none), and the messages the block delivered (by the port).
  task pulse(int unsigned width, output int fall, output int scan, output int issue,
             output int unsigned sent);
    longint unsigned        t0;
    longint unsigned        t_rise;
    longint unsigned        t_fall;
    int unsigned            sent0;
    int unsigned            unpend0;
    int unsigned            issued;
    logic            [31:0] v;
    logic            [63:0] v64;
    int unsigned            got;
    bit                     eip;
    bit                     beyond;
    env.sb.hold_wires    = 1'b1;
    env.sb.hold_lines[0] = 1'b1;
    sent0                = env.race.sent_count[src];
    unpend0              = env.race.sent_unpending[src];
    t0                   = env.race.cycle;
    // Active level: 1 for Level1, 0 for Level0 (the idle level is its opposite)
    env.wires.pulse(src, width);
    env.wait_fabric(80);
    env.wait_fabric(32'(env.sb.aplic_bound() / env.fabric_ps));
    // The width at the port: first synchronizer samples of the rise and of the fall
    t_rise = env.sb.wire_prev_ps[src];
    t_fall = env.sb.wire_ps[src];
    beyond = t_fall > t_rise + esk_race_window::edge_budget(env.fabric_ps);
    eip_bit_unchecked(0, esk_pkg::FileM, eiid, eip);
    sent = eip ? 1 : 0;
    if (beyond && !eip) begin
      env.sb.mismatch($sformatf(
                      {
                        "level drop source %0d width %0d: the fall was sampled %0d fabric cycles ",
                        "after the rise (budget %0d), yet identity %0d was not delivered"
                      },
                      src,
                      width,
                      (t_fall - t_rise) / env.fabric_ps,
                      esk_race_window::EdgeToCommit,
                      eiid
                      ));
    end
    outcome[beyond?2 : (eip?1 : 0)]++;
    // The race monitor's view, for the sweep's placement and the extra assertions
    issued = env.race.sent_count[src] - sent0;
    if (env.race.last_rise[src] <= t0) begin
      fall  = -1;
      scan  = -1;
      issue = -1;
    end else begin
      fall = int'(env.race.last_fall[src] - env.race.last_rise[src]);
      scan  = (env.race.last_scan[src] > env.race.last_rise[src]) ?
          int'(env.race.last_scan[src] - env.race.last_rise[src]) : -1;
      issue = (issued != 0) ? int'(env.race.last_sent[src] - env.race.last_rise[src]) : -1;
    end
    if (env.race.sent_unpending[src] != unpend0) begin
      env.sb.mismatch($sformatf(
                      {
                        "level drop source %0d width %0d: message issued %0d cycles after the ",
                        "rectified rise in a cycle where the source's pending bit was already ",
                        "clear (fall at %0d): a level source that drops before the issue stage ",
                        "sends nothing (issue handshake at %0d ps, fabric cycle %0d)"
                      },
                      src,
                      width,
                      issue,
                      fall,
                      env.race.last_sent_ps[src],
                      env.race.last_sent[src]
                      ));
    end
    if (issued > 1) begin
      env.sb.mismatch(
          $sformatf(
          "level drop source %0d width %0d: %0d messages issued for one pulse", src, width, issued
          ));
    end
    // The model in the order the port decided
    if (eip) begin
      env.sb.model.wire_set(src, mode == esk_pkg::SmLevel1);
      env.sb.model.wire_set(src, mode != esk_pkg::SmLevel1);
    end
    env.sb.hold_wires = 1'b0;
    env.sb.update_all(env.sb.aplic_bound());
    env.sb.release_lines(0, env.sb.aplic_bound());
    env.wait_quiet(16);
    env.check_lines();
    env.ireg_read(0, esk_pkg::FileM, ireg_sel(eiid, 1'b0), v64);
    env.aplic_read(0, OffSetip, v);
    env.aplic_read(0, OffInClrip, v);
    env.topei(0, esk_pkg::FileM, 1'b0, got);
    env.claim_all(0, esk_pkg::FileM);
    env.check_lines();
  endtask

  virtual task body();
    int          fall;
    int          scan;
    int          issue;
    int unsigned sent;
    int          p;
    int          first_scan;
    int          w_last;
    foreach (phases[k]) phases[k] = 0;
    foreach (outcome[k]) outcome[k] = 0;
    src = 1 + rnd(cfg.NumSources - 1);
    if (src > 63) src = 1 + rnd(62);  // within the first setip word
    eiid = rand_id();
    mode = (rnd(1) != 0) ? esk_pkg::SmLevel1 : esk_pkg::SmLevel0;
    $display("TEST level_drop: source %0d %s to identity %0d", src,
             mode == esk_pkg::SmLevel1 ? "Level1" : "Level0", eiid);
    // Idle level first (Level0 idles high), then the source's configuration.
    env.wire_set(src, mode == esk_pkg::SmLevel0);
    env.wait_quiet(8);
    env.msiaddr_own();
    domaincfg(0, 1'b1, 1'b1);
    open_file(0, esk_pkg::FileM, eiid);
    setup_source(0, src, mode, 0, 0, eiid);
    env.wait_quiet(16);
    // Calibration
    pulse(120, fall, scan, issue, sent);
    if (sent != 1 || issue < 0) begin
      env.sb.mismatch($sformatf("level drop: a 120-cycle pulse issued %0d messages", sent));
      return;
    end
    p = issue;
    first_scan = scan;
    w_last = ((p > int'(esk_race_window::EdgeToCommit)) ? p : esk_race_window::EdgeToCommit) + 3;
    $display("TEST level_drop: rise to scan %0d, rise to issue %0d fabric cycles", scan, issue);
    // Sweep the fall over the notifier's pipeline
    for (int unsigned rep = 0; rep < 2; rep++) begin
      for (int unsigned w = 1; w <= 32'(w_last); w++) begin
        if (rep == 1) env.wait_fabric(1 + rnd(3));  // another phase against the hart clock
        pulse(w, fall, scan, issue, sent);
        if (fall < 0) continue;  // too short to be seen
        if (sent != 0 && issue >= 0 && issue < fall) phases[esk_race_monitor::PhInFlight]++;
        else if (sent != 0 || (scan >= 0 && scan <= fall)) phases[esk_race_monitor::PhScanned]++;
        else phases[esk_race_monitor::PhIdle]++;
        $display("TEST level_drop: width %0d: fall %0d, scan %0d, issue %0d, sent %0d", w, fall,
                 scan, issue, sent);
      end
    end
    $display(
        "TEST level_drop: falls before the scan %0d, between scan and issue %0d, after issue %0d",
        phases[0], phases[1], phases[2]);
    if (phases[esk_race_monitor::PhScanned] == 0 || phases[esk_race_monitor::PhInFlight] == 0) begin
      env.sb.mismatch({
                      "level drop: the sweep did not place a fall both between scan and issue ",
                      "and after the issue"
                      });
    end
    $display("TEST level_drop: within the budget %0d not sent and %0d sent, beyond it %0d",
             outcome[0], outcome[1], outcome[2]);
    if (outcome[0] == 0 || outcome[1] == 0 || outcome[2] == 0) begin
      env.sb.mismatch({
                      "level drop: the sweep did not reach pulses within the budget that sent and ",
                      "that did not, and one beyond it"
                      });
    end
    if (first_scan < 0) env.sb.mismatch("level drop: no scan read seen in the calibration");
  endtask

endclass
